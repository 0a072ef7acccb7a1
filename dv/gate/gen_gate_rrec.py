#!/usr/bin/env python3
# ============================================================================
# gen_gate_rrec.py : slot and expected LLR buffer of the pbd_rrec gate test
# ============================================================================
"""Writes one 16APSK slot for tb_gate_rrec and the LLR buffer that rate
recovery must leave, computed from the rate-recovery rules of the interface
specification (bit selection with k0 = 0, bit deinterleaving, fillers and
combining of repeated bits).

Output files in --out:
  rrec_slot.txt   descriptor and code fields, then one line per symbol
  rrec_rows.txt   52 rows of Zc lanes, the expected buffer of block 0
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from code_params import derive  # noqa: E402

# Slot: 16APSK, N = 113, P = 32, pilots off, A = 6. K' = 30 and Zc = 5 give
# N - F = 230 transmitted positions, so the last 30 of E = 260 bits repeat.
NSYM = 113
PRE = 0
MODULATION = 3
PILOTS = 0
A_BITS = 6
SEQ = 0x35
SEED = 7

LLR_MAX = 31
APP_MAX = 127
FILLER = 127
ROWS = 52
PUNCTURED_COLS = 2


def initial_rows(code):
    """Buffer of one block before its LLRs: fillers and known bits at +127."""
    zc = code["zc"]
    rows = np.zeros((ROWS, zc), dtype=int)
    for position in list(range(code["known"])) + list(range(code["kprime"], code["k"])):
        rows[position // zc, position % zc] = FILLER
    return rows


def selected_positions(code):
    """Code word position c of every bit e_j: e_j is d_(j mod Ncb), fillers skipped."""
    zc, kprime, k, ncb = code["zc"], code["kprime"], code["k"], code["ncb"]
    selected = []
    position = 0
    while len(selected) < code["e"]:
        c_index = position % ncb + PUNCTURED_COLS * zc
        if not kprime <= c_index < k:
            selected.append(c_index)
        position += 1
    return selected


def expected_rows(code, llrs):
    """Buffer of a single block from the channel LLRs of its symbols."""
    zc, qm = code["zc"], code["qm"]
    symbols = code["e"] // qm
    rows = initial_rows(code)
    selected = selected_positions(code)

    # Deinterleaving: bit t of symbol i is f_(i Qm + t) = e_(t E / Qm + i)
    for symbol in range(symbols):
        for bit in range(qm):
            row, lane = divmod(selected[bit * symbols + symbol], zc)
            rows[row, lane] = np.clip(rows[row, lane] + llrs[symbol][bit], -APP_MAX, APP_MAX)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    code = derive(NSYM, PRE, MODULATION, PILOTS, A_BITS)
    if code == "unsupported":
        sys.exit("gen_gate_rrec.py: slot unsupported")
    assert code["cb_last"] == 0 and code["bg2"] == 1
    assert code["e"] + code["filler"] > code["ncb"], "slot has no repeated bits"

    rng = np.random.default_rng(SEED)
    symbols = code["data_syms"]
    llrs = rng.integers(-LLR_MAX, LLR_MAX + 1, (symbols, code["qm"]))
    rows = expected_rows(code, llrs)

    fields = [SEQ, NSYM, PRE, MODULATION, PILOTS, A_BITS]
    fields += [code[name] for name in ("bg2", "ils", "zc", "kb", "kprime", "k", "filler", "ncb",
                                       "e", "data_syms", "qm", "layers", "cb_last", "known",
                                       "e_split")]
    with open(os.path.join(args.out, "rrec_slot.txt"), "w", encoding="ascii") as handle:
        handle.write(" ".join(str(value) for value in fields) + "\n")
        for symbol in range(symbols):
            handle.write(" ".join(str(int(value)) for value in llrs[symbol]) + "\n")
    with open(os.path.join(args.out, "rrec_rows.txt"), "w", encoding="ascii") as handle:
        for row in rows:
            handle.write(" ".join(str(int(value)) for value in row) + "\n")

    repeated = code["e"] + code["filler"] - code["ncb"]
    print(f"gen_gate_rrec.py: A {A_BITS}, Zc {code['zc']}, K' {code['kprime']}, "
          f"F {code['filler']}, E {code['e']}, {symbols} symbols, {repeated} repeated bits")


if __name__ == "__main__":
    main()
