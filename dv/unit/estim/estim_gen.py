#!/usr/bin/env python3
# ============================================================================
# estim_gen.py : estimator cases, truth and float-model estimates
# ============================================================================
"""Writes samples.hex, slots.txt and symbols.txt for the pbd_estim testbench.
Each slot line holds the descriptor, the detection result of the float model,
the true offsets and the float-model estimates in the report units."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "detect"))
import fe_model as fm  # noqa: E402

SPACING_MARGIN = 160
THR = [0.25, 0.20, 0.17, 0.15]
F_DROP, F_FLUSH, F_GAP, F_SKIP = 8, 16, 2, 32

# Es/N0 dB, preamble code, symbols, slots and a fixed offset in cycles per
# symbol, or None for a uniform draw within 2%
GROUPS = [
    (20.0, 3, 300, 10, None),
    (10.0, 1, 300, 10, None),
    (3.0, 3, 300, 10, None),
    (-3.0, 3, 300, 10, None),
    (15.0, 3, 1000, 6, None),
    (10.0, 3, 1000, 4, None),
    (20.0, 3, 4096, 2, None),
    (12.0, 1, 1000, 6, -0.01),
    (12.0, 1, 1000, 6, 0.01),
]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=5)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = []
    for group, (esn0, pre, nsym, count, offset) in enumerate(GROUPS):
        for _ in range(count):
            cases.append(dict(group=group, esn0=esn0, pre=pre, nsym=nsym, flags=0, offset=offset))
    cases.append(dict(group=len(GROUPS), esn0=20.0, pre=1, nsym=200, flags=F_DROP))
    cases.append(dict(group=len(GROUPS), esn0=20.0, pre=1, nsym=300, flags=F_FLUSH))
    cases.append(dict(group=len(GROUPS), esn0=20.0, pre=1, nsym=300, flags=F_GAP))
    cases.append(dict(group=len(GROUPS), esn0=20.0, pre=1, nsym=200, flags=F_SKIP))
    cases.append(dict(group=len(GROUPS), esn0=20.0, pre=0, nsym=200, flags=0))

    pos = 600
    starts = []
    for c in cases:
        starts.append(pos)
        pos += 2 * c["nsym"] + 2 * SPACING_MARGIN
    total = pos + 600
    clean = np.zeros(total, complex)
    sigma = np.zeros(total)
    syms = []
    for n, c in enumerate(cases):
        pre_len = 32 * (c["pre"] + 1)
        c["tau"] = rng.uniform(-8, 8)
        c["freq"] = rng.uniform(-0.02, 0.02)
        if c.get("offset") is not None:
            c["freq"] = c["offset"]
        c["phase"] = rng.uniform(-np.pi, np.pi)
        syms.append(fm.add_burst(clean, rng, starts[n], c["nsym"], pre_len, c["tau"],
                                 c["freq"], c["phase"]))
        lo = starts[n] - SPACING_MARGIN
        hi = starts[n] + 2 * c["nsym"] + SPACING_MARGIN
        sigma[lo:hi] = np.sqrt(fm.NOMINAL_LEVEL ** 2 / 10 ** (c["esn0"] / 10) / 2)
    raw = clean + sigma * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    raw = np.clip(np.round(raw.real), -2048, 2047) + 1j * np.clip(np.round(raw.imag), -2048, 2047)
    fs = fm.matched_filter(raw)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "samples.hex"), "w") as f:
        for v in fs:
            f.write(f"{((int(v.imag) & 0x3FFF) << 14) | (int(v.real) & 0x3FFF):07x}\n")

    with open(os.path.join(args.out, "slots.txt"), "w") as f, \
            open(os.path.join(args.out, "symbols.txt"), "w") as g:
        for n, c in enumerate(cases):
            pre_len = 32 * (c["pre"] + 1)
            det = fm.detect(fs, starts[n], pre_len, THR[c["pre"]], 0.5, False)
            det_freq_q = int(np.clip(round(det["freq"] * 65536), -32768, 32767))
            est = fm.estimate(fs, starts[n], pre_len, det["timing"], det_freq_q / 65536, c["nsym"])
            true_phase = c["phase"] + 2 * np.pi * c["freq"] * c["tau"]
            f.write(f"{starts[n]} {c['pre']} {c['nsym']} {c['flags']} {c['group']} "
                    f"{int(round(c['esn0']))} "
                    f"{det['timing']} {det_freq_q} {det['decision']} "
                    f"{round(c['tau'] * 256)} {round(c['freq'] * 65536)} "
                    f"{round(fm._wrap(true_phase) / np.pi * 32768)} "
                    f"{round(est['timing'] * 256)} {round(est['freq'] * 65536)} "
                    f"{round(est['phase'] / np.pi * 32768)} {int(est['refined'])}\n")
            s = syms[n]
            codes = (s.real < 0).astype(int) + 2 * (s.imag < 0).astype(int)
            g.write("".join(str(x) for x in codes) + "\n")
    print(f"estim_gen: {len(cases)} slots, {total} samples")


if __name__ == "__main__":
    main()
