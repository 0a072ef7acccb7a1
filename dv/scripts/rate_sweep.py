#!/usr/bin/env python3
# ============================================================================
# rate_sweep.py : noiseless decode sweep around the rate cap
# ============================================================================
"""Noiseless decodes of the single-block codes around the rate cap.

Every K' of base graph 2 up to A = 292 and of base graph 1 is decoded by the
bit-true model of the pbd_ldpc unit test at every E_0 from K' + 2 Zc to
K' + (2 + width) Zc, which the cap accepts, and each of them must decode.
For the first and last K' of every lifting size it also finds the smallest
E_0 that decodes below the cap. Usage:
rate_sweep.py <ROM file> [--jobs N] [--width W] [--step S]
"""

import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "ldpc"))
import ldpc_cases as model  # noqa: E402

LLR_MAX = 31
MAX_ITER = 20
LIFT_SIZES = sorted({z for sizes in model.getZarray() for z in sizes if z <= 128})

# Single-block K' of each graph near rate 1, from A = 1 and A = 293
KPRIME_RANGE = {1: (25, 316), 0: (317, 2816)}


def lifting_size(bg2, kprime):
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
    return min(z for z in LIFT_SIZES if kb * z >= kprime)


def sent_counts(bg2, zc, kprime, e_bits):
    """Times that each position of c is sent, bit selection with k0 = 0."""
    n_bits = (50 if bg2 else 66) * zc
    k_bits = (10 if bg2 else 22) * zc
    counts = np.zeros(n_bits, dtype=int)
    position = 2 * zc
    sent = 0
    while sent < e_bits:
        if not kprime <= position < k_bits:
            counts[position] += 1
            sent += 1
        position = position + 1 if position + 1 < n_bits else 2 * zc
    return counts


def decodes(bg2, kprime, e_bits, order):
    """True when the all-zero block ends with every bit of the run layers'
    columns above zero after every iteration is run.

    The decoder treats every code word alike, so this holds for every payload.
    A tie at zero would be read as bit 0 and pass by luck, so it counts as a
    failure, and early stop is off because it would end at such ties.
    """
    zc = lifting_size(bg2, kprime)
    sys_cols = model.systematic_columns(bg2)
    filler = sys_cols * zc - kprime
    columns = 2 + -(-min(e_bits + filler, (50 if bg2 else 66) * zc) // zc)
    layers = max(4, columns - sys_cols)
    counts = sent_counts(bg2, zc, kprime, e_bits)
    span = (sys_cols + layers) * zc
    llr = np.minimum(counts * LLR_MAX, model.APP_MAX)
    llr[kprime:sys_cols * zc] = model.FILLER
    rows = np.zeros((model.ROWS, model.LANES), dtype=int)
    for row in range(model.ROWS):
        rows[row, :zc] = llr[row * zc:(row + 1) * zc] if row * zc < llr.size else 0
    app = model.decode(rows, bg2, zc, layers, MAX_ITER, 0, order, with_app=True)[3]
    return bool(np.all(app[:span] > 0))


def sweep_one(job):
    bg2, kprime, width, threshold, rom = job
    order = model.rom_order(rom)
    zc = lifting_size(bg2, kprime)
    cap = kprime + 2 * zc
    failures = [e for e in range(cap, cap + width * zc + 1)
                if not decodes(bg2, kprime, e, order)]
    lowest = None
    if threshold:
        lowest = cap
        for e_bits in range(cap - 1, kprime - 1, -1):
            if not decodes(bg2, kprime, e_bits, order):
                break
            lowest = e_bits
    return bg2, kprime, zc, width * zc + 1, failures, lowest


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("rom")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--width", type=int, default=2)
    parser.add_argument("--step", type=int, default=1)
    args = parser.parse_args()

    jobs = []
    for bg2, (low, high) in KPRIME_RANGE.items():
        edges = set()
        for kprime in range(low, high + 1):
            if kprime in (low, high) or lifting_size(bg2, kprime) != lifting_size(bg2, kprime - 1):
                edges |= {kprime, kprime - 1}
        edges = {k for k in edges if low <= k <= high}
        for kprime in range(low, high + 1):
            if (kprime - low) % args.step == 0 or kprime in edges:
                jobs.append((bg2, kprime, args.width, kprime in edges, args.rom))

    decoded = 0
    failed = []
    best_rate = (0.0, None)
    slack = (0.0, None)
    tight = (float("inf"), None)
    with multiprocessing.Pool(args.jobs) as pool:
        for bg2, kprime, zc, count, failures, lowest in pool.imap_unordered(sweep_one, jobs):
            decoded += count
            failed += [(bg2, kprime, e) for e in failures]
            if kprime / (kprime + 2 * zc) > best_rate[0]:
                best_rate = (kprime / (kprime + 2 * zc), (bg2, kprime, zc))
            if lowest is not None:
                shortfall = (kprime + 2 * zc - lowest) / zc
                if shortfall > slack[0]:
                    slack = (shortfall, (bg2, kprime, zc, lowest))
                if shortfall < tight[0]:
                    tight = (shortfall, (bg2, kprime, zc, lowest))

    for bg2, kprime, e_bits in sorted(failed):
        print(f"rate_sweep: BG{2 if bg2 else 1} K' = {kprime} E_0 = {e_bits} fails")
    graph, kprime, zc = best_rate[1]
    print(f"rate_sweep: {len(jobs)} values of K', {decoded} codes at or above the cap, "
          f"{len(failed)} fail")
    print(f"rate_sweep: highest accepted K' / E_0 = {best_rate[0]:.4f} "
          f"(BG{2 if graph else 1}, K' = {kprime}, Zc = {zc})")
    for name, (shortfall, found) in (("largest", slack), ("smallest", tight)):
        if found is not None:
            graph, kprime, zc, lowest = found
            print(f"rate_sweep: {name} decodable shortfall below the cap {shortfall:.3f} Zc "
                  f"(BG{2 if graph else 1}, K' = {kprime}, Zc = {zc}, lowest E_0 = {lowest})")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
