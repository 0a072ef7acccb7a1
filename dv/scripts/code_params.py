#!/usr/bin/env python3
# ============================================================================
# code_params.py : code parameters of a slot descriptor
# ============================================================================
"""Code parameter derivation for one code block (TS 38.212, CRC24A, k0 = 0).

derive() returns None for a supported entry's parameters or the string
"unsupported". Run as a script it writes random test vectors for the pbd_plan
unit test: one line per descriptor with the inputs followed by the expected
fields in the order of VECTOR_FIELDS (unsupported entries carry zeros).
"""

import argparse
import math
import random

# TS 38.212 Table 5.3.2-1, lifting sizes up to 128
LIFT_SETS = {
    0: [2, 4, 8, 16, 32, 64, 128],
    1: [3, 6, 12, 24, 48, 96],
    2: [5, 10, 20, 40, 80],
    3: [7, 14, 28, 56, 112],
    4: [9, 18, 36, 72],
    5: [11, 22, 44, 88],
    6: [13, 26, 52, 104],
    7: [15, 30, 60, 120],
}

UW_LEN = 16
PILOT_PERIOD = 64
PILOT_FIRST = 60
CRC_LEN = 24
CORE_LAYERS = 4

VECTOR_FIELDS = ["supported", "bg2", "ils", "zc", "kb", "kprime", "k", "filler",
                 "ncb", "e", "data_syms", "qm", "layers"]


def pilot_count(region):
    full, tail = divmod(region, PILOT_PERIOD)
    return 4 * full + max(0, tail - PILOT_FIRST)


def derive(nsym, pre, modulation, pilots, a_bits, rv=0, reserved=0):
    """Return a dict of code parameters, or "unsupported"."""
    if nsym < 64 or nsym > 4096 or rv != 0 or reserved != 0 or a_bits == 0:
        return "unsupported"
    preamble = 32 * (pre + 1)
    region = nsym - preamble - UW_LEN
    if region <= 0:
        return "unsupported"
    pil = pilot_count(region) if pilots else 0
    data_syms = region - pil
    if data_syms <= 0:
        return "unsupported"
    qm = modulation + 1
    e = data_syms * qm
    kprime = a_bits + CRC_LEN
    if kprime > e:
        return "unsupported"
    bg2 = a_bits <= 292 or (a_bits <= 3824 and 100 * a_bits <= 67 * e) or 4 * a_bits <= e
    if not bg2:
        kb = 22
    elif kprime > 640:
        kb = 10
    elif kprime > 560:
        kb = 9
    elif kprime > 192:
        kb = 8
    else:
        kb = 6
    candidates = sorted((z, s) for s, zs in LIFT_SETS.items() for z in zs if kb * z >= kprime)
    if not candidates:
        return "unsupported"
    zc, ils = candidates[0]
    k = (10 if bg2 else 22) * zc
    filler = k - kprime
    ncb = (50 if bg2 else 66) * zc
    cols_tx = 2 + math.ceil(min(e + filler, ncb) / zc)
    layers = max(CORE_LAYERS, cols_tx - (10 if bg2 else 22))
    layers = min(layers, 42 if bg2 else 46)
    return dict(bg2=int(bg2), ils=ils, zc=zc, kb=kb, kprime=kprime, k=k, filler=filler,
                ncb=ncb, e=e, data_syms=data_syms, qm=qm, layers=layers)


def vector_line(nsym, pre, modulation, pilots, a_bits):
    res = derive(nsym, pre, modulation, pilots, a_bits)
    inputs = [nsym, pre, modulation, pilots, a_bits]
    if res == "unsupported":
        return " ".join(str(v) for v in inputs + [0] * len(VECTOR_FIELDS))
    values = [1] + [res[f] for f in VECTOR_FIELDS[1:]]
    return " ".join(str(v) for v in inputs + values)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=600)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = []
    # Edges: shortest and longest bursts, the BG1 threshold, Zc limit
    directed = [(64, 0, 1, 0, 1), (64, 0, 0, 0, 8), (4096, 3, 3, 1, 2792),
                (4096, 0, 3, 1, 2793), (1000, 3, 1, 0, 292), (1000, 3, 1, 0, 293),
                (1000, 0, 3, 0, 2000), (128, 3, 0, 1, 1), (240, 3, 0, 1, 8),
                (1000, 1, 2, 1, 640), (1000, 1, 2, 1, 537), (1000, 1, 2, 1, 536),
                (4096, 3, 0, 1, 3824), (300, 0, 3, 1, 700), (63, 0, 1, 0, 8),
                (4097, 0, 1, 0, 8),
                # Kb steps of base graph 2 at K' = 192, 560 and 640
                (1000, 1, 1, 0, 168), (1000, 1, 1, 0, 169), (1000, 1, 1, 0, 616),
                (1000, 1, 1, 0, 617)]
    for d in directed:
        lines.append(vector_line(*d))
    while len(lines) < args.count:
        nsym = rng.choice([rng.randint(64, 4096), rng.randint(64, 400), rng.randint(3000, 4096)])
        pre = rng.randint(0, 3)
        modulation = rng.randint(0, 3)
        pilots = rng.randint(0, 1)
        a_bits = rng.choice([rng.randint(1, 4095), rng.randint(1, 300), rng.randint(250, 2800)])
        lines.append(vector_line(nsym, pre, modulation, pilots, a_bits))
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
