#!/usr/bin/env python3
# ============================================================================
# gen_estim_shape.py : writes the timing tables of pbd_estim
# ============================================================================
"""Writes pbd_estim_shape.sv, the ratio-to-timing tables of pbd_estim_timing.

The timing ratio is q = (c - a) / (2 b) for the correlation magnitudes a, b
and c at offsets of -1, 0 and +1 sample. Entry i of a table holds the offset
in Q14 samples whose ratio is -2 + i / 16. The pulse is the transmit RRC
filtered by the 33 stored taps of the coefficient set (roll-off 0.05, 0.1,
0.2 and 0.35, sets 0 and 1 being the filters of least ISI of rrc_coefs.py). Each set has one table per preamble length and one for the
unique word, each computed for that sequence alone, so that its sidelobes do
not bias the timing. The first UW_SKIP unique-word symbols are left out of
its correlation.
Usage: gen_estim_shape.py [output file].
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "dv", "scripts"))
import rrc_coefs  # noqa: E402

ENTRIES = 65
STEP = 16
REACH = 1.25
UW_LEN = 16
UW_SKIP = 2
UW_SEED = 0x0A5
PREAMBLE_SEED = 0x1FF
PREAMBLE_MAX = 128
ONE_Q14 = 16384


def prbs9(seed, count):
    state = seed
    bits = []
    for _ in range(count):
        bit = ((state >> 8) ^ (state >> 4)) & 1
        bits.append(bit)
        state = ((state << 1) | bit) & 0x1FF
    return bits


def qpsk(bits):
    pairs = np.array(bits).reshape(-1, 2)
    return (1 - 2 * pairs[:, 0]) + 1j * (1 - 2 * pairs[:, 1])


def rrc(t, rolloff):
    """Unit-period RRC at t symbols, with the limits at 0 and 1 / (4 beta)."""
    t = np.asarray(t, float)
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * rolloff)) < 1e-9
    centre = np.abs(t) < 1e-9
    x = np.where(edge | centre, 0.5, t)
    value = (np.sin(np.pi * x * (1.0 - rolloff)) + 4.0 * rolloff * x * np.cos(np.pi * x * (1.0 + rolloff))) \
        / (np.pi * x * (1.0 - (4.0 * rolloff * x) ** 2))
    edge_value = rolloff / np.sqrt(2.0) * ((1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * rolloff))
                                           + (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * rolloff)))
    value = np.where(edge, edge_value, value)
    return np.where(centre, 1.0 - rolloff + 4.0 * rolloff / np.pi, value)


def filtered_pulse(index, rolloff):
    """Transmit RRC through the stored matched filter, t in symbols."""
    taps = np.array(rrc_coefs.full_taps(rrc_coefs.mf_set(index)), float)
    delays = (np.arange(taps.size) - rrc_coefs.HALF) / 2.0

    def pulse(t):
        t = np.asarray(t, float)
        return rrc(t[..., None] - delays, rolloff) @ taps

    return pulse


def ratio(pulse, offsets, word, reference):
    """Ratio over offsets for a sequence alone, from its correlation with the
    reference at every lag."""
    lags = np.arange(-(word.size - 1), word.size)
    corr = np.array([np.sum(reference[max(m, 0):word.size + min(m, 0)]
                            * word[max(-m, 0):word.size - max(m, 0)]) for m in lags])
    a, b, c = (np.abs(pulse(lags[None, :] + (d - offsets[:, None]) / 2.0) @ corr) for d in (-1, 0, 1))
    return (c - a) / (2.0 * b)


def table(ratio):
    """Offsets whose ratio is -2 + i / STEP, inverted on a fine grid within
    REACH, and clamped to REACH beyond its ends."""
    grid = np.linspace(-REACH, REACH, 1001)
    values = ratio(grid)
    if np.any(np.diff(values) <= 0):
        raise RuntimeError("ratio is not monotonic within the reach")
    targets = -2.0 + np.arange(ENTRIES) / STEP
    offsets = np.interp(targets, values, grid)
    return [int(round(x * ONE_Q14)) for x in offsets]


def format_table(name, entries):
    lines = [f"  localparam shape_t {name}[SHAPE_N] = '{{"]
    for start in range(0, ENTRIES, 8):
        chunk = entries[start:start + 8]
        text = ", ".join(f"{v:7d}" for v in chunk)
        comma = "," if start + 8 < ENTRIES else ""
        lines.append(f"      {text}{comma}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "..", "pbd_estim_shape.sv")
    uw = qpsk(prbs9(UW_SEED, 2 * UW_LEN))
    preamble = qpsk(prbs9(PREAMBLE_SEED, 2 * PREAMBLE_MAX))
    tables = []
    select = []
    for index, rolloff in enumerate(rrc_coefs.ROLLOFFS):
        pulse = filtered_pulse(index, rolloff)
        for kind in range(5):
            if kind < 4:
                word = preamble[:32 * (kind + 1)]
                reference = np.conj(word)
                name = f"SET{index}_PRE{32 * (kind + 1)}"
            else:
                word = uw
                reference = np.conj(word) * (np.arange(UW_LEN) >= UW_SKIP)
                name = f"SET{index}_UW"
            tables.append(format_table(name, table(lambda x: ratio(pulse, x, word, reference))))
            select.append(f"      5'd{8 * index + kind}: offset_o = {name}[index_i];")

    text = f"""// ============================================================================
// pbd_estim_shape.sv : ratio-to-timing tables per coefficient set, generated
// ============================================================================

// Generated by rtl/estim/gen/gen_estim_shape.py. Do not edit by hand.

module pbd_estim_shape
  import pbd_pkg::*;
#(
    localparam int unsigned SHAPE_N = {ENTRIES}
) (
    input  logic        [ 1:0] set_i,
    input  logic               uw_i,
    input  pbd_pre_e           pre_i,
    input  logic        [ 6:0] index_i,
    output logic signed [15:0] offset_o
);

  typedef logic signed [15:0] shape_t;

  // ==========================================================================
  // Tables, offset in Q14 samples for ratio -2 + i / {STEP}
  // ==========================================================================

  // verilog_format: off
{chr(10).join(tables)}
  // verilog_format: on

  // ==========================================================================
  // Select
  // ==========================================================================

  // Set in the upper bits, then the preamble length or 4 for the unique word
  logic [4:0] table_sel;

  assign table_sel = {{set_i, uw_i ? 3'd4 : {{1'b0, pre_i}}}};

  always_comb begin
    offset_o = '0;
    if (index_i < 7'(SHAPE_N)) begin
      unique case (table_sel)
{chr(10).join("  " + line for line in select)}
        default: offset_o = '0;
      endcase
    end
  end

endmodule
"""
    with open(out, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
