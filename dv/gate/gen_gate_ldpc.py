#!/usr/bin/env python3
# ============================================================================
# gen_gate_ldpc.py : code block and decode result of the pbd_ldpc gate test
# ============================================================================
"""Writes two noiseless code blocks for tb_gate_ldpc and the decodes they
must give.

Each block is the smallest supported code of base graph 2 (A = 6, K' = 30,
Zc = 5) in a QPSK burst of N = 68 symbols, coded by py3gpp from a payload of
its own. Its LLR buffer follows the rate-recovery rules of the interface
specification with every transmitted bit at the channel limit of +-31. The
iteration count and the syndrome flag come from the layered min-sum model of
the decoder unit test, which must also return the code word. The CRC is
checked with py3gpp.

Output file in --out:
  ldpc_case.txt   the block count, then per block its slot, code and bank
                  fields with the expected results, 52 LLR rows and the
                  payload words, in hex
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))
sys.path.insert(0, os.path.join(HERE, "..", "unit", "ldpc"))
sys.path.insert(0, HERE)
from code_params import derive  # noqa: E402
from gen_gate_rrec import initial_rows, selected_positions  # noqa: E402
from ldpc_cases import base_graph, crc_ok, decode, encode, payload_words  # noqa: E402

# N = 64 gives E = 32, which the four core layers cannot decode even without
# noise, so the burst is four symbols longer
NSYM = 68
PRE = 0
MODULATION = 1
PILOTS = 0
A_BITS = 6
SEED = 11

# Block 0 runs one iteration with early stop on. An iteration is checked for
# early stop while the next one reads, so at a limit of one the decode ends
# by the limit, and the final syndrome pass runs because iteration 1 changes
# the hard decisions of the punctured columns. Block 1 runs three iterations
# without early stop, so its check messages come back from the check RAMs,
# in the other epoch and the other buffer.
BLOCKS = [
    dict(seq=0x4C, epoch=0, buffer=0, max_iter=1, early_stop=1),
    dict(seq=0x4D, epoch=1, buffer=1, max_iter=3, early_stop=0),
]

ROWS = 52
LLR_MAX = 31
APP_MAX = 127
CODE_FIELDS = ("bg2", "ils", "zc", "kb", "kprime", "k", "filler", "ncb", "e", "data_syms", "qm",
               "layers", "cb_last", "known", "e_split")


def block_lines(code, block, rng, lanes):
    """Field line, rows and payload words of one block, and a summary."""
    zc, kprime, layers = code["zc"], code["kprime"], code["layers"]
    codeword = encode(1, zc, kprime, rng)

    # Buffer rows from the transmitted bits, lanes above Zc left random
    rows = rng.integers(-128, 128, (ROWS, lanes))
    llrs = initial_rows(code)
    for position in selected_positions(code):
        row, lane = divmod(position, zc)
        value = -LLR_MAX if codeword[position] else LLR_MAX
        llrs[row, lane] = np.clip(llrs[row, lane] + value, -APP_MAX, APP_MAX)
    rows[:, :zc] = llrs

    # Layer order within a layer does not change a min-sum layer update
    matrix = base_graph(1, zc)
    order = {1: [list(np.nonzero(matrix[layer] >= 0)[0]) for layer in range(layers)]}
    hard, iterations, syndrome_ok = decode(rows, 1, zc, layers, block["max_iter"],
                                           block["early_stop"], order)
    if not np.array_equal(hard[:kprime], codeword[:kprime]):
        sys.exit("gen_gate_ldpc.py: the model does not return the code word")
    block_crc_ok = crc_ok(hard[:kprime], "24A")
    words = payload_words(hard[:kprime])

    fields = [block["seq"], block["epoch"], block["buffer"], NSYM, PRE, MODULATION, PILOTS, A_BITS]
    fields += [code[name] for name in CODE_FIELDS]
    fields += [block["max_iter"], block["early_stop"], iterations, int(syndrome_ok),
               int(block_crc_ok), len(words)]
    lines = [" ".join(str(value) for value in fields)]
    for row in range(ROWS):
        value = 0
        for lane in range(lanes):
            value |= (int(rows[row, lane]) & 0xFF) << (8 * lane)
        lines.append(f"{value:0{2 * lanes}x}")
    lines.extend(f"{word:016x}" for word in words)
    summary = (f"{iterations} of {block['max_iter']} iterations, early stop {block['early_stop']}, "
               f"syndrome {int(syndrome_ok)}, crc {int(block_crc_ok)}, payload "
               f"{' '.join(f'{word:016x}' for word in words)}")
    return lines, summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    # Defines of a reduced layout, PBD_LANES=16 for the decoder
    parser.add_argument("--define", action="append", default=[])
    args = parser.parse_args()
    defines = dict(item.split("=", 1) for item in args.define)
    lanes = int(defines.get("PBD_LANES", 128))

    code = derive(NSYM, PRE, MODULATION, PILOTS, A_BITS)
    if code == "unsupported":
        sys.exit("gen_gate_ldpc.py: burst unsupported")
    assert code["bg2"] == 1 and code["cb_last"] == 0

    rng = np.random.default_rng(SEED)
    lines = [str(len(BLOCKS))]
    for block in BLOCKS:
        block_text, summary = block_lines(code, block, rng, lanes)
        lines.extend(block_text)
        print(f"gen_gate_ldpc.py: {lanes} lanes, BG2 Zc {code['zc']}, K' {code['kprime']}, E {code['e']}, "
              f"{code['layers']} layers, {summary}")
    with open(os.path.join(args.out, "ldpc_case.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
