#!/usr/bin/env python3
# ============================================================================
# detect_gen.py : preamble search cases and expected results
# ============================================================================
"""Writes samples.hex (filtered samples from counter BASE on) and slots.txt
(one slot per line) for the pbd_detect testbench."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fe_model as fm  # noqa: E402

SPACING = 1200
FIRST = 600
THR = [0.25, 0.20, 0.17, 0.15]
COLL_RATIO = 0.5

# flags: 1 contention, 2 gap, 4 ecc, 8 drop, 16 flush, 32 reject, 64 loose,
# 128 flush after the written stream is held, 256 writes paced at 0.25 Msym/s
F_CONT, F_GAP, F_ECC, F_DROP, F_FLUSH, F_REJECT, F_LOOSE = 1, 2, 4, 8, 16, 32, 64
F_HOLD, F_SLOW = 128, 256


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = []
    # every hypothesis at 10 dB, integer half-symbol offsets
    for i, h in enumerate(range(-16, 17)):
        cases.append(dict(kind="burst", h=h / 2, pre=i % 4, esn0=10.0, flags=0))
    # fractional offsets at the low operating point
    for _ in range(6):
        cases.append(dict(kind="burst", h=rng.uniform(-8, 8), pre=3, esn0=-3.0, flags=0))
    for _ in range(4):
        cases.append(dict(kind="noise", pre=int(rng.integers(0, 4)), esn0=-3.0, flags=0))
    for pre in (1, 3):
        cases.append(dict(kind="muted", pre=pre, flags=0))
    # contention: two terminals, then one
    cases.append(dict(kind="pair", h=-6.0, h2=3.0, pre=3, esn0=10.0, flags=F_CONT))
    cases.append(dict(kind="pair", h=2.5, h2=-4.0, pre=1, esn0=10.0, flags=F_CONT, gain2=0.8))
    cases.append(dict(kind="burst", h=1.0, pre=3, esn0=10.0, flags=F_CONT))
    # protocol cases
    cases.append(dict(kind="burst", h=0.0, pre=3, esn0=10.0, flags=F_REJECT))
    cases.append(dict(kind="burst", h=0.0, pre=3, esn0=10.0, flags=F_GAP))
    cases.append(dict(kind="burst", h=-2.0, pre=2, esn0=10.0, flags=F_ECC))
    cases.append(dict(kind="burst", h=3.0, pre=3, esn0=10.0, flags=F_DROP))
    cases.append(dict(kind="burst", h=0.5, pre=3, esn0=10.0, flags=F_FLUSH))
    cases.append(dict(kind="burst", h=0.5, pre=0, esn0=10.0, flags=0))
    # samples written at 0.25 Msym/s, then a stream held inside the window
    cases.append(dict(kind="burst", h=1.5, pre=1, esn0=10.0, flags=F_SLOW))
    cases.append(dict(kind="burst", h=-1.0, pre=3, esn0=10.0, flags=F_FLUSH | F_HOLD))
    cases.append(dict(kind="burst", h=2.0, pre=0, esn0=10.0, flags=0))
    cases.append(dict(kind="burst", h=-3.5, pre=2, esn0=10.0, flags=0))

    total = FIRST + SPACING * len(cases) + 600
    clean = np.zeros(total, complex)
    noisy = np.zeros(total, bool)
    esn0 = np.full(total, 99.0)
    starts = []
    for n, c in enumerate(cases):
        start = FIRST + SPACING * n
        starts.append(start)
        pre_len = 32 * (c["pre"] + 1)
        nsym = pre_len + 64
        seg = slice(start - 500, start + SPACING - 500)
        if c["kind"] in ("burst", "pair"):
            fm.add_burst(clean, rng, start, nsym, pre_len, c["h"],
                         rng.uniform(-0.02, 0.02), rng.uniform(-np.pi, np.pi))
        if c["kind"] == "pair":
            fm.add_burst(clean, rng, start, nsym, pre_len, c["h2"],
                         rng.uniform(-0.02, 0.02), rng.uniform(-np.pi, np.pi),
                         level=fm.NOMINAL_LEVEL * c.get("gain2", 1.0))
        if c["kind"] != "muted":
            noisy[seg] = True
            esn0[seg] = c["esn0"]

    raw = clean.copy()
    for level in np.unique(esn0[noisy]):
        sel = noisy & (esn0 == level)
        sigma2 = fm.NOMINAL_LEVEL ** 2 / 10 ** (level / 10)
        raw[sel] += np.sqrt(sigma2 / 2) * (rng.standard_normal(sel.sum())
                                           + 1j * rng.standard_normal(sel.sum()))
    raw = np.clip(np.round(raw.real), -2048, 2047) + 1j * np.clip(np.round(raw.imag), -2048, 2047)
    fs = fm.matched_filter(raw)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "samples.hex"), "w") as f:
        for v in fs:
            word = ((int(v.imag) & 0x3FFF) << 14) | (int(v.real) & 0x3FFF)
            f.write(f"{word:07x}\n")

    with open(os.path.join(args.out, "slots.txt"), "w") as f:
        for n, c in enumerate(cases):
            pre = c["pre"]
            pre_len = 32 * (pre + 1)
            flags = c["flags"]
            r = fm.detect(fs, starts[n], pre_len, THR[pre], COLL_RATIO, flags & F_CONT)
            metric = np.sort(r["metric"])[::-1]
            near_best = metric[1] > 0.98 * metric[0]
            near_thr = abs(r["peak"] - THR[pre]) < 0.02 * THR[pre]
            near_coll = (flags & F_CONT) and (
                abs(r["second"] - COLL_RATIO * r["peak"]) < 0.02 * r["peak"]
                or abs(r["second"] - THR[pre]) < 0.02 * THR[pre])
            if near_best or near_thr or near_coll:
                flags |= F_LOOSE
            true_h = round(2 * c["h"]) if "h" in c else 0
            f.write(f"{starts[n]} {pre} {pre_len + 64} {flags} {r['decision']} "
                    f"{r['timing']} {int(round(r['peak'] * 65536))} "
                    f"{int(round(r['second'] * 65536))} {int(round(r['freq'] * 65536))} "
                    f"{true_h} {int(round(THR[pre] * 65536))}\n")
    print(f"detect_gen: {len(cases)} slots, {total} samples")


if __name__ == "__main__":
    main()
