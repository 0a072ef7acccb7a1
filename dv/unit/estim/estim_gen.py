#!/usr/bin/env python3
# ============================================================================
# estim_gen.py : estimator cases, truth and float-model estimates
# ============================================================================
"""Writes samples.hex, slots.txt and symbols.txt for the pbd_estim testbench.
Each slot line holds the descriptor, the detection result of the float model,
the true offsets and the float-model estimates in the report units, the
model's error at the end of the burst, the drift bound of the specification,
the coefficient set of the slot, the true timing and drift unrounded and the
preamble frequency of the floating-point receiver, and the timing and
frequency bounds of the specification with the frequency sent unrounded,
the refinement rule code of the burst, and the model's frequency and phase
on the other branch of the rule with its margin to the threshold in dB.
With --campaign the accuracy
bursts of every roll-off follow the cases, with --bounds the high Es/N0
bursts checked against every bound, and with --gate the bursts at the
threshold of the refinement rule."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "detect"))
import fe_model as fm  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import float_rx  # noqa: E402

SPACING_MARGIN = 160
THR = [0.25, 0.20, 0.17, 0.15]
F_DROP, F_FLUSH, F_GAP, F_SKIP = 8, 16, 2, 32
DRIFT_SCALE = 2.0 ** 22
DRIFT_MAX = 511
END_SYMBOLS = 64

# Es/N0 dB, preamble code, symbols, slots, carrier offset in cycles per symbol
# (None for a uniform draw within 2%), symbol-rate offset in ppm, and start
# offset in symbols (None for a uniform draw within the 8-symbol window). A
# list gives the offsets of the slots in turn. Starts of 7.74 symbols leave
# the preamble half a sample off its lane, so that a 50 ppm drift takes the
# unique word 0.9 sample from the preamble timing rounded to a sample.
GROUPS = [
    (20.0, 3, 300, 10, None, 0, None),
    (10.0, 1, 300, 10, None, 0, None),
    (3.0, 3, 300, 10, None, 0, None),
    (-3.0, 3, 300, 10, None, 0, None),
    (15.0, 3, 1000, 6, None, 0, None),
    (10.0, 3, 1000, 4, None, 0, None),
    (20.0, 3, 4096, 3, None, 0, None),
    (12.0, 1, 1000, 6, -0.01, 0, None),
    (12.0, 1, 1000, 6, 0.01, 0, None),
    (20.0, 3, 4096, 5, [0.02, None, None, None, None], 50, [7.74, 8.0, None, None, None]),
    (20.0, 3, 4096, 5, [-0.02, None, None, None, None], -50, [-7.74, -8.0, None, None, None]),
    (15.0, 1, 300, 6, None, 50, None),
    (15.0, 1, 300, 6, None, -50, None),
    (20.0, 1, 300, 4, [0.02, -0.02, -0.02, 0.02], 0, [-8.0, 8.0, -8.0, 8.0]),
    (10.0, 3, 1000, 4, [-0.02, 0.02, 0.02, -0.02], 0, [-7.75, 7.75, -8.0, 8.0]),
    (3.0, 3, 300, 4, [0.02, -0.02, -0.02, 0.02], 0, [8.0, -8.0, 8.0, -8.0]),
    (15.0, 0, 1000, 8, None, 0, None),
    (16.0, 0, 200, 6, None, 0, None),
    (16.0, 0, 120, 6, None, 0, None),
    (15.0, 2, 300, 4, None, 0, None),
]

# Accuracy campaign, run at every roll-off: Es/N0 dB, preamble code, symbols,
# slots and symbol-rate offset in ppm (a list alternates, None draws within
# 50 ppm). Carrier offset and start are drawn for every slot.
CAMPAIGN = [
    (20.0, 3, 4096, 48, [50, -50]),
    (30.0, 1, 500, 96, 0),
    (12.0, 3, 1000, 64, None),
]
ROLLOFFS = (0.05, 0.1, 0.2, 0.35)

# High Es/N0 bursts checked one by one against the bounds of ``freq``,
# ``timing`` and ``drift``: roll-off, Es/N0 dB, preamble code, symbols,
# start in symbols, carrier offset in cycles per symbol and symbol-rate
# offset in ppm. Level is the RMS of the burst in input LSB.
BOUNDS_GROUP = 40
BOUNDS_LEVEL = 250.0
BOUNDS = [
    (0.05, 26.6, 1, 572, 7.182, 0.01716, -16.0),
    (0.1, 32.5, 3, 257, -1.773, 0.01351, 0.0),
    (0.1, 30.9, 3, 989, 7.734, 0.01750, -1.8),
    (0.1, 32.0, 1, 269, 5.144, -0.00103, -22.4),
    (0.05, 31.3, 1, 644, -5.203, 0.00625, 0.0),
]
# Random bursts drawn after those: count, Es/N0 range, roll-offs in turn,
# preamble codes and symbol range
BOUNDS_RANDOM = (24, (25.0, 33.0), (0.05, 0.1), (1, 3), (250, 1000))

# Bursts at the threshold of the refinement rule, checked against every bound
# and the rule, at 250 LSB RMS: roll-off, Es/N0 dB, preamble code, symbols,
# start in symbols, carrier offset in cycles per symbol and symbol-rate
# offset in ppm (None draws). The first two are P = 96 bursts with carrier
# offsets near 2%, the next four have 48 D^2 / P^3 between 99 and 100 at
# each preamble length, and the last two just above 100.
GATE_GROUP = 41
GATE_FIXED = [
    (0.05, 26.8, 2, 1338, -5.217, 0.01998, -42.4),
    (0.2, 31.7, 2, 1408, None, 0.014346, None),
    (0.1, 29.0, 0, 285, None, None, None),
    (0.35, 30.0, 1, 779, None, None, None),
    (0.05, 31.0, 2, 1413, None, -0.0195, None),
    (0.2, 28.0, 3, 2162, None, None, None),
    (0.1, 31.0, 1, 780, None, None, None),
    (0.35, 30.0, 2, 1414, None, None, None),
]
# Random P = 96 bursts drawn after those: count, Es/N0 range, roll-offs in
# turn, symbol range (48 D^2 / P^3 from 17.7 to 20 dB) and the range of the
# carrier offset magnitude, with either sign
GATE_RANDOM = (16, (27.0, 31.0), (0.05, 0.1, 0.2, 0.35), (1100, 1413), (0.017, 0.02))

# Refinement rule codes: no requirement, the postamble must refine ``freq``
# (Es/N0 at least 192 D^2 / P^3 and 48 D^2 / P^3 at most 20 dB), and the
# postamble must not refine it (48 D^2 / P^3 above 20 dB)
RULE_FREE, RULE_REFINE, RULE_PREAMBLE = 0, 1, 2

# P = 32 bursts that only the efficiency check reads, as Es/N0 dB, symbols and
# slots. They come from a generator of their own and are placed behind every
# other slot, so that the draw of every other group is unchanged.
EFFICIENCY = (15.0, 400, 46)
EFFICIENCY_SEED = 1000


# ----------------------------------------------------------------------------
# Bursts with a symbol-rate offset
# ----------------------------------------------------------------------------

def add_burst(raw, rng, start, nsym, pre_len, tau, freq, phase, drift, level=fm.NOMINAL_LEVEL):
    """Adds a burst whose symbol k sits at sample start + 2 (k (1 + drift) + tau)."""
    syms = fm.burst_symbols(rng, nsym, pre_len)
    stretch = 1.0 + drift
    first = max(int(np.floor(start + 2 * tau)) - 40, 0)
    last = min(int(np.ceil(start + 2 * (tau + nsym * stretch))) + 40, raw.size)
    n = np.arange(first, last)
    t = (n - start) / 2.0

    # Samples within 12 symbols of each symbol, from a window two samples
    # wider than that on each side
    k = np.arange(nsym)
    lo = np.clip(np.floor(start + 2 * (k * stretch + tau - 12)).astype(np.int64) - 2 - first, 0, n.size)
    hi = np.clip(np.ceil(start + 2 * (k * stretch + tau + 12)).astype(np.int64) + 3 - first, 0, n.size)
    grid = lo[:, None] + np.arange(int((hi - lo).max()))[None, :]
    inside = grid < hi[:, None]
    d = t[grid[inside]] - np.broadcast_to((k * stretch)[:, None], grid.shape)[inside] - tau
    near = np.zeros(grid.shape, dtype=bool)
    near[inside] = np.abs(d) < 12
    terms = np.zeros(grid.shape, dtype=complex)
    terms[near] = np.broadcast_to(syms[:, None], grid.shape)[near] * fm.rrc(d[np.abs(d) < 12])

    # Added symbol by symbol, so every sample sums its terms in the same
    # order. The samples near one symbol are consecutive.
    count = near.sum(axis=1)
    column = near.argmax(axis=1)
    sig = np.zeros(n.size, complex)
    for index in range(nsym):
        a = grid[index, column[index]]
        sig[a:a + count[index]] += terms[index, column[index]:column[index] + count[index]]
    sig *= level / fm.PULSE_NORM * np.exp(1j * (phase + 2 * np.pi * freq * t))
    raw[first:last] += sig
    return syms


# ----------------------------------------------------------------------------
# Float model of the drift estimate
# ----------------------------------------------------------------------------

UW_SKIP = 2
UW_TIMING_MAX = 1.25


def estimate(fs, start, pre_len, det_timing, det_freq, nsym):
    """Preamble estimate of the front-end model, then the unique word read at
    the preamble timing rounded to a sample, its own timing from the ratio
    and the on-time step, the drift over the distance between the two, and
    the unique-word frequency refinement where the preamble estimate allows
    it. The frequency and phase of the other branch of the rule, and the
    held preamble Es/N0 of the rule against its threshold, are returned
    beside them."""
    pre = fm.estimate(fs, start, pre_len, det_timing, det_freq, None)
    tau_s = pre["tau_s"]
    freq = pre["freq"]
    base = pre["phase"] - np.pi * freq * tau_s
    s0 = start + det_timing

    # unique word at its own timing
    shift = int(np.floor(tau_s + 0.5))
    u0 = s0 + 2 * (nsym - fm.UW_LEN) + shift
    ku = np.arange(fm.UW_LEN)
    useg = {}
    for d in (-1, 0, 1):
        n = 2 * ku + d
        y = fs[u0 + n] * np.exp(-1j * np.pi * freq * n)
        useg[d] = np.sum((y * np.conj(fm.UW[:fm.UW_LEN]))[UW_SKIP:])
    am, b, ap = (abs(useg[d]) for d in (-1, 0, 1))
    q = float(np.clip((ap - am) / (2 * b), -2, 2)) if b > 0 else 0.0
    tau_u = float(np.interp(q, *fm.ratio_table(fm.UW[:fm.UW_LEN], UW_SKIP)))

    # on-time step, and the phase of its C turned over to the new timing
    stored = fm.stored_read(fs, u0 - 1, 2 * fm.UW_LEN + 3, freq)
    moved, usum, _, _ = fm.on_time_step(stored, tau_u, fm.UW[:fm.UW_LEN], True, UW_TIMING_MAX)
    usum = usum * np.exp(1j * fm.slope.turn(tau_u, moved, fm.coefficient_set()))
    tau_u = moved

    # drift over the distance between the preamble and unique-word centres
    distance = nsym - fm.SEGMENT_LEN - pre_len / 2
    drift = (shift + tau_u - tau_s) / (2 * distance)
    drift = float(np.clip(drift, -DRIFT_MAX / DRIFT_SCALE, DRIFT_MAX / DRIFT_SCALE))

    # both branches of the frequency refinement, and the one that the branch
    # rule of the front-end model takes
    predicted = base + 2 * np.pi * freq * (nsym - fm.UW_LEN + shift / 2)
    delta = fm._wrap(np.angle(usum) - predicted) / (2 * np.pi * distance)
    tau0 = tau_s - drift * (pre_len - 1)
    branches = []
    for used in (False, True):
        f = freq + delta if used else freq
        b = base - 2 * np.pi * delta * (pre_len - 1) / 2 if used else base
        branches.append((f * (1 + drift), fm._wrap(b + np.pi * f * tau0)))
    refined = fm.refine_rule(pre["ratio"], distance, pre_len)
    return dict(timing=(det_timing + tau0) / 2, freq=branches[refined][0], phase=branches[refined][1],
                drift=drift, refined=refined, other_freq=branches[not refined][0],
                other_phase=branches[not refined][1], margin=fm.gate_margin(pre["ratio"], distance, pre_len))


def end_error(fs, start, est, syms):
    """RMS error per component of the last symbols, sampled by a cubic
    Lagrange interpolator at the model's timing and drift, after the best
    common rotation. Scaled as the testbench scales the estimator output."""
    nsym = syms.size
    k = np.arange(nsym - END_SYMBOLS, nsym)
    x = start + 2 * (est["timing"] + k * (1 + est["drift"]))
    i = np.floor(x).astype(int)
    mu = x - i
    taps = [fs[i - 1], fs[i], fs[i + 1], fs[i + 2]]
    weights = [-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
               -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6]
    y = sum(w * t for w, t in zip(weights, taps))
    y = y * np.exp(-1j * (est["phase"] + 2 * np.pi * est["freq"] * k)) * 4 / 4096 * np.sqrt(2)
    s = syms[k] * np.sqrt(2)
    error = np.sum(np.abs(y) ** 2) + np.sum(np.abs(s) ** 2) - 2 * abs(np.sum(y * np.conj(s)))
    return float(np.sqrt(max(error, 0.0) / END_SYMBOLS / 2))


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------

def drift_bound(esn0, pre_len, nsym):
    """Allowed drift error in 2^-22 for bursts at 0 dB or more, five standard
    deviations of the data-aided bound over preamble and postamble plus one
    step, or 0 where no bound applies."""
    if esn0 < 0:
        return 0
    known = np.concatenate([np.arange(pre_len), np.arange(nsym - fm.UW_LEN, nsym)])
    spread = np.sum((known - known.mean()) ** 2)
    xi = 1 / 12 + fm.ROLL_OFF ** 2 * (1 / 4 - 2 / np.pi ** 2)
    sigma = np.sqrt(1 / (8 * np.pi ** 2 * xi * 10 ** (esn0 / 10) * spread))
    return int(np.floor(5 * sigma * DRIFT_SCALE + 1))


def known_spread(pre_len, nsym, postamble):
    """Count, mean index and spread of the known symbols used."""
    known = np.arange(pre_len)
    if postamble:
        known = np.concatenate([known, np.arange(nsym - fm.UW_LEN, nsym)])
    return known.size, known.mean(), np.sum((known - known.mean()) ** 2)


def timing_bound(esn0, pre_len, nsym):
    """Allowed timing error in 1/256 symbol, or 0 where no bound applies."""
    if esn0 < 0:
        return 0.0
    count, mean, spread = known_spread(pre_len, nsym, True)
    xi = 1 / 12 + fm.ROLL_OFF ** 2 * (1 / 4 - 2 / np.pi ** 2)
    sigma = np.sqrt((1 / count + mean ** 2 / spread) / (8 * np.pi ** 2 * xi * 10 ** (esn0 / 10)))
    return 5 * sigma * 256 + 1


def freq_bound(esn0, pre_len, nsym):
    """Allowed frequency error in 2^-16 cycle per symbol, counting the
    postamble under the refinement rule, or 0 where no bound applies."""
    if esn0 < 0:
        return 0.0
    rho = 10 ** (esn0 / 10)
    distance = nsym - pre_len / 2 - 8
    gate = distance ** 2 / pre_len ** 3
    _, _, spread = known_spread(pre_len, nsym, rho >= 192 * gate and 48 * gate <= 100)
    return 5 * np.sqrt(1 / (8 * np.pi ** 2 * rho * spread)) * 65536 + 1


def gate_rule(esn0, pre_len, nsym):
    """Refinement rule code of section 4.5, with 48 D^2 / P^3 against 20 dB
    compared in integers."""
    distance = nsym - pre_len // 2 - 8
    if 48 * distance ** 2 > 100 * pre_len ** 3:
        return RULE_PREAMBLE
    if 10 ** (esn0 / 10) * pre_len ** 3 >= 192 * distance ** 2:
        return RULE_REFINE
    return RULE_FREE


def set_rolloff(rolloff):
    """Shapes the bursts and filters them with the set of this roll-off. The
    ratio tables are kept per sequence only, so they are cleared."""
    fm.ROLL_OFF = rolloff
    fm.rrc.__defaults__ = (rolloff,)
    fm.PULSE_NORM = np.sqrt(np.sum(fm.rrc((np.arange(fm.MF_TAPS) - fm.MF_TAPS // 2) / 2.0) ** 2))
    fm._RATIO_TABLES.clear()


def pick(value, index):
    return value[index % len(value)] if isinstance(value, list) else value


# ----------------------------------------------------------------------------
# Preamble frequency of the floating-point receiver
# ----------------------------------------------------------------------------

def receiver_freq(fs, start, pre_len):
    """Frequency in cycles per symbol that float_rx.py takes from the preamble
    alone, by its own detection, timing and tone search on the same filtered
    samples."""
    det = float_rx.detect(fs, start, pre_len, 0.0)
    known = fm.PREAMBLE[:pre_len]
    blocks = [(k, k + fm.SEGMENT_LEN) for k in range(0, pre_len, fm.SEGMENT_LEN)]
    origin = start + det.hyp
    offset = float_rx.fine_timing(fs, origin, known, blocks)
    k = np.arange(pre_len)
    z = float_rx.interpolate(fs, origin + offset + 2.0 * k) * np.conj(known)
    freq = float_rx.tone_search(z, k, det.coarse_freq, 1.0 / (2 * fm.SEGMENT_LEN))
    return float_rx.tone_search(z, k, freq, 2.0 / pre_len)


def efficiency_bursts(seed, rolloff, cases, starts, syms, offset):
    """Raw samples of the efficiency bursts, which follow sample offset. Their
    cases, starts and symbols are appended to the lists."""
    esn0, nsym, count = EFFICIENCY
    rng = np.random.default_rng(seed + EFFICIENCY_SEED)
    total = count * (2 * nsym + 2 * SPACING_MARGIN) + 600
    clean = np.zeros(total, complex)
    pos = SPACING_MARGIN
    for _ in range(count):
        c = dict(group=len(GROUPS) + 1, esn0=esn0, pre=0, nsym=nsym, flags=0, drift=0.0,
                 rolloff=rolloff, tau=rng.uniform(-8, 8), freq=rng.uniform(-0.02, 0.02),
                 phase=rng.uniform(-np.pi, np.pi))
        syms.append(add_burst(clean, rng, pos, nsym, 32, c["tau"], c["freq"], c["phase"], 0.0))
        cases.append(c)
        starts.append(offset + pos)
        pos += 2 * nsym + 2 * SPACING_MARGIN
    sigma = np.sqrt(fm.NOMINAL_LEVEL ** 2 / 10 ** (esn0 / 10) / 2)
    return clean + sigma * (rng.standard_normal(total) + 1j * rng.standard_normal(total))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=5)
    ap.add_argument("--rolloff", type=float, default=fm.ROLL_OFF)
    ap.add_argument("--campaign", action="store_true")
    ap.add_argument("--bounds", action="store_true")
    ap.add_argument("--gate", action="store_true")
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = []
    for group, (esn0, pre, nsym, count, offset, ppm, tau) in enumerate(GROUPS):
        for n in range(count):
            cases.append(dict(group=group, esn0=esn0, pre=pre, nsym=nsym, flags=0,
                              offset=pick(offset, n), drift=ppm * 1e-6, start=pick(tau, n),
                              rolloff=args.rolloff))
    extra = dict(group=len(GROUPS), esn0=20.0, pre=1, drift=0.0, rolloff=args.rolloff)
    cases.append(dict(extra, nsym=200, flags=F_DROP))
    cases.append(dict(extra, nsym=300, flags=F_FLUSH))
    cases.append(dict(extra, nsym=300, flags=F_GAP))
    cases.append(dict(extra, nsym=200, flags=F_SKIP))
    cases.append(dict(extra, pre=0, nsym=200, flags=0))

    # Bound bursts follow the flagged slots
    if args.bounds:
        for rolloff, esn0, pre, nsym, tau, freq, ppm in BOUNDS:
            cases.append(dict(group=BOUNDS_GROUP, esn0=esn0, pre=pre, nsym=nsym, flags=0, start=tau,
                              offset=freq, drift=ppm * 1e-6, rolloff=rolloff, level=BOUNDS_LEVEL))
        count, (low, high), rolloffs, pres, (shortest, longest) = BOUNDS_RANDOM
        for n in range(count):
            cases.append(dict(group=BOUNDS_GROUP, esn0=float(rng.uniform(low, high)),
                              pre=int(rng.choice(pres)), nsym=int(rng.integers(shortest, longest + 1)),
                              flags=0, drift=rng.uniform(-50, 50) * 1e-6,
                              rolloff=rolloffs[n % len(rolloffs)], level=BOUNDS_LEVEL))

    # Threshold bursts follow the flagged slots
    if args.gate:
        for rolloff, esn0, pre, nsym, tau, freq, ppm in GATE_FIXED:
            cases.append(dict(group=GATE_GROUP, esn0=esn0, pre=pre, nsym=nsym, flags=0, start=tau,
                              offset=freq, drift=(rng.uniform(-50, 50) if ppm is None else ppm) * 1e-6,
                              rolloff=rolloff, level=BOUNDS_LEVEL))
        count, (low, high), rolloffs, (shortest, longest), (slow, fast) = GATE_RANDOM
        for n in range(count):
            cases.append(dict(group=GATE_GROUP, esn0=float(rng.uniform(low, high)), pre=2,
                              nsym=int(rng.integers(shortest, longest + 1)), flags=0,
                              offset=float(rng.choice((-1, 1)) * rng.uniform(slow, fast)),
                              drift=rng.uniform(-50, 50) * 1e-6, rolloff=rolloffs[n % len(rolloffs)],
                              level=BOUNDS_LEVEL))

    # Campaign groups follow the flagged slots, one group per roll-off and row
    if args.campaign:
        for index, rolloff in enumerate(ROLLOFFS):
            for row, (esn0, pre, nsym, count, ppm) in enumerate(CAMPAIGN):
                for n in range(count):
                    drift = rng.uniform(-50, 50) if ppm is None else pick(ppm, n)
                    cases.append(dict(group=len(GROUPS) + 2 + len(CAMPAIGN) * index + row, esn0=esn0,
                                      pre=pre, nsym=nsym, flags=0, drift=drift * 1e-6, rolloff=rolloff))

    pos = 600
    starts = []
    for c in cases:
        starts.append(pos)
        pos += 2 * c["nsym"] + 2 * SPACING_MARGIN
    total = pos + 600

    # Bursts shaped and noise added per roll-off, each region filtered with
    # the set of its own roll-off. The margins outlast the filter.
    fs = None
    syms = [None] * len(cases)
    for rolloff in sorted(set(c["rolloff"] for c in cases)):
        set_rolloff(rolloff)
        clean = np.zeros(total, complex)
        sigma = np.zeros(total)
        inside = np.zeros(total, dtype=bool)
        for n, c in enumerate(cases):
            if c["rolloff"] != rolloff:
                continue
            pre_len = 32 * (c["pre"] + 1)
            c["tau"] = rng.uniform(-8, 8)
            c["freq"] = rng.uniform(-0.02, 0.02)
            if c.get("offset") is not None:
                c["freq"] = c["offset"]
            if c.get("start") is not None:
                c["tau"] = c["start"]
            c["phase"] = rng.uniform(-np.pi, np.pi)
            level = c.get("level", fm.NOMINAL_LEVEL)
            syms[n] = add_burst(clean, rng, starts[n], c["nsym"], pre_len, c["tau"],
                                c["freq"], c["phase"], c["drift"], level)
            lo = starts[n] - SPACING_MARGIN
            hi = starts[n] + 2 * c["nsym"] + SPACING_MARGIN
            sigma[lo:hi] = np.sqrt(level ** 2 / 10 ** (c["esn0"] / 10) / 2)
            inside[lo:hi] = True
        raw = clean + sigma * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
        raw = np.clip(np.round(raw.real), -2048, 2047) + 1j * np.clip(np.round(raw.imag), -2048, 2047)
        filtered = fm.matched_filter(raw)
        if fs is None:
            fs = filtered
        else:
            fs[inside] = filtered[inside]

    # Efficiency bursts behind every other slot, filtered on their own
    set_rolloff(args.rolloff)
    raw = efficiency_bursts(args.seed, args.rolloff, cases, starts, syms, total)
    raw = np.clip(np.round(raw.real), -2048, 2047) + 1j * np.clip(np.round(raw.imag), -2048, 2047)
    fs = np.concatenate([fs, fm.matched_filter(raw)])

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "samples.hex"), "w") as f:
        f.write("".join(f"{((int(v.imag) & 0x3FFF) << 14) | (int(v.real) & 0x3FFF):07x}\n" for v in fs))

    with open(os.path.join(args.out, "slots.txt"), "w") as f, \
            open(os.path.join(args.out, "symbols.txt"), "w") as g:
        lines = []
        for rolloff in sorted(set(c["rolloff"] for c in cases)):
            set_rolloff(rolloff)
            for n, c in enumerate(cases):
                if c["rolloff"] != rolloff:
                    continue
                pre_len = 32 * (c["pre"] + 1)
                det = fm.detect(fs, starts[n], pre_len, THR[c["pre"]], 0.5, False)
                det_freq_q = int(np.clip(round(det["freq"] * 65536), -32768, 32767))
                est = estimate(fs, starts[n], pre_len, det["timing"], det_freq_q / 65536, c["nsym"])
                error = end_error(fs, starts[n], est, syms[n])
                true_phase = c["phase"] + 2 * np.pi * c["freq"] * c["tau"]
                true_drift = float(np.clip(c["drift"] * DRIFT_SCALE, -DRIFT_MAX, DRIFT_MAX))
                lines.append((n, f"{starts[n]} {c['pre']} {c['nsym']} {c['flags']} {c['group']} "
                                 f"{int(round(c['esn0']))} "
                                 f"{det['timing']} {det_freq_q} {det['decision']} "
                                 f"{round(c['tau'] * 256)} {round(c['freq'] * (1 + c['drift']) * 65536)} "
                                 f"{round(fm._wrap(true_phase) / np.pi * 32768)} "
                                 f"{round(est['timing'] * 256)} {round(est['freq'] * 65536)} "
                                 f"{round(est['phase'] / np.pi * 32768)} {int(est['refined'])} "
                                 f"{round(c['drift'] * DRIFT_SCALE)} {round(est['drift'] * DRIFT_SCALE)} "
                                 f"{round(error * 1e6)} {drift_bound(c['esn0'], pre_len, c['nsym'])} "
                                 f"{ROLLOFFS.index(c['rolloff'])} {c['tau'] * 256:.4f} {true_drift:.4f} "
                                 f"{round(receiver_freq(fs, starts[n], pre_len) * 65536)} "
                                 f"{timing_bound(c['esn0'], pre_len, c['nsym']):.3f} "
                                 f"{freq_bound(c['esn0'], pre_len, c['nsym']):.3f} "
                                 f"{c['freq'] * (1 + c['drift']) * 65536:.3f} "
                                 f"{gate_rule(c['esn0'], pre_len, c['nsym'])} "
                                 f"{round(est['other_freq'] * 65536)} "
                                 f"{round(est['other_phase'] / np.pi * 32768)} {est['margin']:.3f}\n"))
        for n, line in sorted(lines):
            f.write(line)
            s = syms[n]
            codes = (s.real < 0).astype(int) + 2 * (s.imag < 0).astype(int)
            g.write("".join(str(x) for x in codes) + "\n")
    print(f"estim_gen: {len(cases)} slots, {fs.size} samples")


if __name__ == "__main__":
    main()
