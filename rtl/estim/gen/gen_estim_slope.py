#!/usr/bin/env python3
# ============================================================================
# gen_estim_slope.py : writes the on-time timing tables of pbd_estim
# ============================================================================
"""Writes pbd_estim_slope.sv, the tables of the on-time timing step of
pbd_estim_pass, and holds the floating-point form of that step, which the
unit-test model imports.

The step interpolates the known symbols of a read at the timing of the ratio
estimate with the cubic Farrow interpolator, on time and, for coefficient
sets 2 and 3, also half a symbol off time away from the data. It correlates
them with the known symbols (C) and with the derivative of the known signal
(D), and moves the timing by K Re(D C*) / |C|^2 samples. The derivative
comes from the known symbols within DERIV_REACH symbols, weighted by the
slope of the pulse (the transmit RRC through the stored taps of the set) in
2^-DERIV_FRAC. The Farrow interpolator delays the signal by a little more or
less than its fraction mu, so the step lands off the true timing by a bias
that depends on mu, the set and the sequence. Each table holds that bias in
Q14 samples at mu = i / 32, for the sequence alone without noise. The phase
of the unique-word C moves with the timing it is taken at, so a second
table per set holds that slope at mu = i / 32, which turns the phase of the
pass over to the timing after the step.
Usage: gen_estim_slope.py [output file].
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_estim_shape as shape  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "dv", "scripts"))
import rrc_coefs  # noqa: E402

DERIV_REACH = 4
DERIV_FRAC = 10
MID_SETS = (2, 3)
MID_GUARD = 3
BIAS_N = 33
GAIN_FRAC = 30
TURN_FRAC = 16
SLOPE_STEP = 0.01
ONE_Q14 = 16384
FARROW_INNER = (18, 35, -11, -21)
FARROW_OUTER = (-3, -2, 12, 8)
UW_LEN = 16


# ----------------------------------------------------------------------------
# Pass definition
# ----------------------------------------------------------------------------

def derivative_taps(index):
    """Slopes of the pulse at 1 to DERIV_REACH symbols and at 0.5 to
    DERIV_REACH - 0.5 symbols, per symbol and relative to its peak, in
    2^-DERIV_FRAC."""
    pulse = shape.filtered_pulse(index, rrc_coefs.ROLLOFFS[index])
    step = 1e-4
    peak = float(pulse(np.array(0.0)))

    def slope(t):
        return (float(pulse(np.array(t + step))) - float(pulse(np.array(t - step)))) / (2 * step) / peak

    on = [int(round(slope(n) * 2 ** DERIV_FRAC)) for n in range(1, DERIV_REACH + 1)]
    mid = [int(round(slope(n + 0.5) * 2 ** DERIV_FRAC)) for n in range(DERIV_REACH)]
    return on, mid


def points(uw, length, index):
    """Half-symbol points of the pass as (h, on time, in the derivative sum).
    Point h lies h / 2 symbols after the first known symbol. The first and
    last known symbols of the preamble and the first of the unique word are
    left out, because their windows would need samples outside the read."""
    if uw:
        first, last = 2, 2 * UW_LEN - 2
    else:
        first, last = 2, 2 * length - 4
    rows = []
    for h in range(first, last + 1):
        on_time = h % 2 == 0
        if on_time:
            used = True
        elif index not in MID_SETS:
            used = False
        elif uw:
            used = h >= 2 * MID_GUARD + 1
        else:
            used = h <= 2 * (length - 1 - MID_GUARD) - 1
        rows.append((h, on_time, used))
    return rows


def slope_signal(word, h, taps):
    """Derivative of the known signal at point h in 2^-DERIV_FRAC, from the
    known symbols within reach."""
    on, mid = taps
    total = 0j
    centre = h // 2
    for j in range(centre - DERIV_REACH, centre + DERIV_REACH + 1):
        if j < 0 or j >= word.size:
            continue
        if h % 2 == 0:
            distance = centre - j
            if distance == 0:
                continue
            weight = on[abs(distance) - 1] * np.sign(distance)
        else:
            distance = centre + 0.5 - j
            if abs(distance) > DERIV_REACH:
                continue
            weight = mid[int(abs(distance) - 0.5)] * np.sign(distance)
        total += weight * word[j]
    return total


def farrow(samples, times):
    """Cubic Farrow interpolation of samples at fractional positions."""
    base = np.floor(times).astype(np.int64)
    u = times - base - 0.5
    result = np.zeros(len(times), complex)
    for power, (inner, outer) in enumerate(zip(FARROW_INNER, FARROW_OUTER)):
        sign = 1.0 if power % 2 == 0 else -1.0
        weights = np.array([sign * outer, sign * inner, inner, outer]) / 32.0
        window = sum(w * samples[base + offset] for w, offset in zip(weights, range(-1, 3)))
        result += u ** power * window
    return result


_PASSES = {}


def layout(word, uw, index):
    """Points, on-time and derivative masks, known symbols, derivative of
    the known signal and gain of one pass, kept per sequence and set."""
    key = (word.size, complex(word[0]), uw, index)
    if key not in _PASSES:
        rows = points(uw, word.size, index)
        taps = derivative_taps(index)
        known = word * np.sqrt(2) / np.abs(word)
        h = np.array([r[0] for r in rows])
        on_time = np.array([r[1] for r in rows])
        used = np.array([r[2] for r in rows])
        slopes = np.array([slope_signal(known, point, taps) if use else 0j for point, _, use in rows])
        gain = 4 * np.sum(on_time) * 2 ** DERIV_FRAC / np.sum(np.abs(slopes) ** 2)
        _PASSES[key] = (h, on_time, used, known[h // 2], slopes, gain)
    return _PASSES[key]


def correlate(samples, origin, tau, word, uw, index):
    """C, D and E of one pass, its gain K and its on-time count. Point h is
    interpolated at sample origin + tau + h. Known symbols are unit-energy
    QPSK times sqrt(2)."""
    h, on_time, used, known, slopes, gain = layout(word, uw, index)
    z = farrow(samples, origin + tau + h.astype(float))
    c = np.sum(z[on_time] * np.conj(known[on_time]))
    d = np.sum(z[used] * np.conj(slopes[used]))
    e = float(np.sum(np.abs(z[on_time]) ** 2))
    return c, d, e, gain, int(np.sum(on_time))


def step(samples, origin, tau, word, uw, index):
    """Timing after the step, in samples, before the bias is removed."""
    c, d, _, gain, _ = correlate(samples, origin, tau, word, uw, index)
    return tau - gain * np.real(d * np.conj(c)) / abs(c) ** 2


def bias_table(word, uw, index):
    """Step result less the true timing, in samples, at mu = i / 32 for the
    sequence alone without noise."""
    pulse = shape.filtered_pulse(index, rrc_coefs.ROLLOFFS[index])
    lead = 40
    n = np.arange(2 * word.size + 2 * lead)
    values = []
    for i in range(BIAS_N):
        mu = min(i / (BIAS_N - 1), 1 - 1e-9)
        signal = pulse((n[:, None] - lead - mu - 2 * np.arange(word.size)[None, :]) / 2.0) @ word
        values.append(step(signal, lead, mu, word, uw, index) - mu)
    return np.array(values)


def turn_table(index):
    """Slope of the phase of the unique-word C against the timing it is taken
    at, for the unique word alone without noise, at mu = i / 32, in
    2^-TURN_FRAC phase steps (pi is 32,768) per Q14 sample."""
    pulse = shape.filtered_pulse(index, rrc_coefs.ROLLOFFS[index])
    word = sequences()[4][1]
    lead = 40
    n = np.arange(2 * word.size + 2 * lead)
    values = []
    for i in range(BIAS_N):
        mu = min(i / (BIAS_N - 1), 1 - 1e-9)
        signal = pulse((n[:, None] - lead - mu - 2 * np.arange(word.size)[None, :]) / 2.0) @ word
        # one-sided at the ends, so that the steps stay in the window of mu
        first = min(max(mu - SLOPE_STEP, 0.0), 1 - 1e-9 - 2 * SLOPE_STEP)
        ahead = correlate(signal, lead, first + 2 * SLOPE_STEP, word, True, index)[0]
        behind = correlate(signal, lead, first, word, True, index)[0]
        slope = np.angle(ahead / behind) / (2 * SLOPE_STEP)
        values.append(int(round(slope * 2 / np.pi * 2 ** TURN_FRAC)))
    return values


def sequences():
    """The four preambles and the unique word, as (name, word, uw)."""
    preamble = shape.qpsk(shape.prbs9(shape.PREAMBLE_SEED, 2 * shape.PREAMBLE_MAX))
    uw = shape.qpsk(shape.prbs9(shape.UW_SEED, 2 * UW_LEN))
    rows = [(f"PRE{32 * (kind + 1)}", preamble[:32 * (kind + 1)], False) for kind in range(4)]
    rows.append(("UW", uw, True))
    return rows


_TABLES = {}


def tables(index):
    """Bias tables in Q14 samples and gains in 2^-GAIN_FRAC of one set, per
    sequence in the order of sequences()."""
    if index not in _TABLES:
        rows = []
        for _, word, uw in sequences():
            bias = [int(round(v * ONE_Q14)) for v in bias_table(word, uw, index)]
            gain = correlate(np.zeros(2 * word.size + 80, complex), 40, 0.0, word, uw, index)[3]
            rows.append((bias, int(round(gain * 2 ** GAIN_FRAC))))
        _TABLES[index] = rows
    return _TABLES[index]


def refine(samples, origin, tau, word, uw, index):
    """Timing after the step and the bias removal, in samples, as the RTL
    forms it from the tables."""
    kind = 4 if uw else word.size // 32 - 1
    bias, gain = tables(index)[kind]
    c, d, _, _, _ = correlate(samples, origin, tau, word, uw, index)
    moved = tau - gain / 2 ** GAIN_FRAC * np.real(d * np.conj(c)) / abs(c) ** 2
    mu = (origin + tau) % 1.0
    return moved - np.interp(mu, np.arange(BIAS_N) / (BIAS_N - 1), np.array(bias) / ONE_Q14)


_TURNS = {}


def turn(tau, moved, index):
    """Phase in radians by which the unique-word C at timing tau turns when
    taken at timing moved, both in samples."""
    if index not in _TURNS:
        _TURNS[index] = np.array(turn_table(index), float)
    slope = np.interp(tau % 1.0, np.arange(BIAS_N) / (BIAS_N - 1), _TURNS[index])
    return slope / 2 ** TURN_FRAC * (moved - tau) * ONE_Q14 * np.pi / 32768


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

def format_table(name, entries):
    lines = [f"  localparam bias_t {name}[BIAS_N] = '{{"]
    for start in range(0, len(entries), 8):
        chunk = entries[start:start + 8]
        text = ", ".join(f"{v:6d}" for v in chunk)
        comma = "," if start + 8 < len(entries) else ""
        lines.append(f"      {text}{comma}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "..", "pbd_estim_slope.sv")
    bias_tables = []
    bias_select = []
    turn_select = []
    gain_select = []
    tap_select = []
    for index in range(len(rrc_coefs.ROLLOFFS)):
        on, mid = derivative_taps(index)
        bias_tables.append(format_table(f"SET{index}_TURN", turn_table(index)))
        turn_select.append(f"      2'd{index}: begin\n"
                           f"        turn_low_o  = SET{index}_TURN[index_i];\n"
                           f"        turn_high_o = SET{index}_TURN[index_i+1];\n"
                           f"      end")
        taps = ", ".join(f"{v}" for v in on + mid)
        tap_select.append(f"      2'd{index}: taps = '{{{taps}}};")
        for kind, ((name, _, _), (bias, gain)) in enumerate(zip(sequences(), tables(index))):
            bias_tables.append(format_table(f"SET{index}_{name}", bias))
            bias_select.append(f"      5'd{8 * index + kind}: begin\n"
                               f"        bias_low_o  = SET{index}_{name}[index_i];\n"
                               f"        bias_high_o = SET{index}_{name}[index_i+1];\n"
                               f"      end")
            gain_select.append(f"      5'd{8 * index + kind}: gain_o = 24'd{gain};")
    mid_sets = " || ".join(f"set_i == 2'd{s}" for s in MID_SETS)

    text = f"""// ============================================================================
// pbd_estim_slope.sv : on-time timing tables per coefficient set, generated
// ============================================================================

// Generated by rtl/estim/gen/gen_estim_slope.py. Do not edit by hand.

module pbd_estim_slope
  import pbd_pkg::*;
#(
    localparam int unsigned BIAS_N = {BIAS_N},
    localparam int unsigned REACH  = {DERIV_REACH}
) (
    input  logic        [ 1:0] set_i,
    input  logic               uw_i,
    input  pbd_pre_e           pre_i,
    input  logic        [ 5:0] index_i,
    output logic signed [15:0] bias_low_o,
    output logic signed [15:0] bias_high_o,
    output logic signed [15:0] turn_low_o,
    output logic signed [15:0] turn_high_o,
    output logic        [23:0] gain_o,
    output logic signed [15:0] on_o       [REACH],
    output logic signed [15:0] mid_o      [REACH],
    output logic               mid_used_o
);

  typedef logic signed [15:0] bias_t;

  // ==========================================================================
  // Bias in Q14 samples, and the unique-word phase turn in 2^-{TURN_FRAC}
  // phase steps per Q14 sample, at mu = i / {BIAS_N - 1}
  // ==========================================================================

  // verilog_format: off
{chr(10).join(bias_tables)}
  // verilog_format: on

  // ==========================================================================
  // Select
  // ==========================================================================

  // Set in the upper bits, then the preamble length or 4 for the unique word
  logic [4:0] table_sel;

  assign table_sel = {{set_i, uw_i ? 3'd4 : {{1'b0, pre_i}}}};

  // Entries index_i and index_i + 1, for index_i up to BIAS_N - 2
  always_comb begin
    bias_low_o  = '0;
    bias_high_o = '0;
    if (index_i < 6'(BIAS_N - 1)) begin
      unique case (table_sel)
{chr(10).join(chr(10).join("  " + part for part in line.split(chr(10))) for line in bias_select)}
        default: begin
          bias_low_o  = '0;
          bias_high_o = '0;
        end
      endcase
    end
  end

  always_comb begin
    turn_low_o  = '0;
    turn_high_o = '0;
    if (index_i < 6'(BIAS_N - 1)) begin
      unique case (set_i)
{chr(10).join(chr(10).join("  " + part for part in line.split(chr(10))) for line in turn_select)}
      endcase
    end
  end

  // Gain of the step in 2^-{GAIN_FRAC}
  always_comb begin
    unique case (table_sel)
{chr(10).join(gain_select)}
      default: gain_o = '0;
    endcase
  end

  // Pulse slopes in 2^-{DERIV_FRAC} at 1 to {DERIV_REACH} symbols, then at 0.5 to {DERIV_REACH - 0.5}
  bias_t taps[2*REACH];

  always_comb begin
    unique case (set_i)
{chr(10).join(tap_select)}
    endcase
  end

  for (genvar n = 0; n < REACH; n++) begin : g_taps
    assign on_o[n]  = taps[n];
    assign mid_o[n] = taps[REACH+n];
  end

  assign mid_used_o = {mid_sets};

endmodule
"""
    with open(out, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
