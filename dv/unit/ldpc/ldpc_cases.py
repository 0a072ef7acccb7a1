#!/usr/bin/env python3
# ============================================================================
# ldpc_cases.py : LDPC unit test cases and bit-true decoder model
# ============================================================================
"""Writes the code blocks and expected decoder results of one LDPC unit test.

Code blocks are encoded with the py3gpp TS 38.212 base graphs, sent as BPSK
over AWGN, quantized to 6-bit channel LLRs and laid out as LLR buffer rows.
Bursts of several code blocks are segmented here by the rules of the
interface specification, and py3gpp is called per block only. The expected
results come from a layered normalized min-sum model written here from the
decoder specification. Usage:
ldpc_cases.py <test> <output file> <ROM file>
"""

import functools
import re
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _lift_basegraph, _load_basegraph

# Decoder figures from the specification
LANES = 128
ROWS = 52
APP_MAX = 127
CHK_MAX = 47
LLR_MAX = 31
FILLER = 127
LLR_SCALE = 6.0
ECC_LANES = 4
LLR_WORD_LANES = 8

KIND_DATA = 0
KIND_EMPTY = 1
KIND_REJECTED = 2
KIND_FLUSHED = 3
KIND_SLOT_END = 4
KIND_FLUSHED_BARE = 5

# Segmentation figures from the interface specification
KCB = {0: 2816, 1: 1280}
CRC_BITS = 24


# ============================================================================
# Code construction
# ============================================================================

def lifting_set(zc):
    for ils, sizes in enumerate(getZarray()):
        if zc in sizes:
            return ils
    raise ValueError(f"no lifting set for {zc}")


def systematic_columns(bg2):
    return 10 if bg2 else 22


@functools.lru_cache(maxsize=None)
def base_graph(bg2, zc):
    matrix = _load_basegraph(lifting_set(zc), 2 if bg2 else 1).astype(int)
    matrix.flags.writeable = False
    return matrix


@functools.lru_cache(maxsize=None)
def encoder_matrices(bg2, zc):
    """py3gpp's encoding submatrices and lifted parity-check matrix."""
    matrix = base_graph(bg2, zc).astype(float)
    submatrices = _gen_submat(matrix, systematic_columns(bg2), zc, 2 if bg2 else 1)
    return submatrices, _lift_basegraph(matrix, zc)


def crc_ok(bits, kind):
    padded = nrCRCEncode(np.asarray(bits[:-24], dtype=int), kind)[:, 0]
    return bool(np.array_equal(padded[-24:], np.asarray(bits[-24:], dtype=int)))


def segment(a_bits, bg2):
    """C, K', known bits, Zc and the blocks' share of the B bits."""
    b_bits = a_bits + CRC_BITS
    if b_bits <= KCB[bg2]:
        blocks, kprime, known = 1, b_bits, 0
    else:
        blocks = -(-b_bits // (KCB[bg2] - CRC_BITS))
        kprime = -(-(b_bits + CRC_BITS * blocks) // blocks)
        known = blocks * kprime - b_bits - CRC_BITS * blocks
    if not bg2:
        k_b = 22
    elif blocks > 1 or b_bits > 640:
        k_b = 10
    elif b_bits > 560:
        k_b = 9
    elif b_bits > 192:
        k_b = 8
    else:
        k_b = 6
    sizes = sorted({z for group in getZarray() for z in group if z <= 128})
    zc = min(z for z in sizes if k_b * z >= kprime)
    return blocks, kprime, known, zc


def burst_blocks(a_bits, bg2, rng):
    """Code block bits c_0 .. c_{K'-1} of every block of one burst."""
    blocks, kprime, known, _ = segment(a_bits, bg2)
    sequence = nrCRCEncode(rng.integers(0, 2, a_bits), "24A")[:, 0].astype(int)
    if blocks == 1:
        return [sequence]
    result = []
    start = 0
    for block in range(blocks):
        lead = known if block == 0 else 0
        share = kprime - CRC_BITS - lead
        bits = np.concatenate([np.zeros(lead, dtype=int), sequence[start:start + share]])
        start += share
        result.append(nrCRCEncode(bits, "24B")[:, 0].astype(int))
    assert start == sequence.size
    return result


def encode(bg2, zc, kprime, rng, crc_good=True, block=None):
    """Code block c (all columns) with payload, CRC24A and zero fillers."""
    if block is None:
        payload = rng.integers(0, 2, kprime - 24)
        block = nrCRCEncode(payload, "24A")[:, 0].astype(int)
    block = np.array(block, dtype=int)
    if not crc_good:
        block[-1] ^= 1
    sys_cols = systematic_columns(bg2)
    k = sys_cols * zc
    message = np.zeros(k, dtype=int)
    message[:kprime] = block
    (pcm_a, pcm_b_inv, pcm_c1, pcm_c2), pcm = encoder_matrices(bg2, zc)
    code = _encode(message, pcm_a, pcm_b_inv, pcm_c1, pcm_c2).astype(int)
    assert not np.any((pcm @ code) % 2), "encoder output fails the parity checks"
    return code


def channel_rows(bg2, zc, kprime, layers, code, snr_db, rng, known=0, scale=LLR_SCALE):
    """LLR buffer rows: lane l of row r holds bit r * Zc + l."""
    sys_cols = systematic_columns(bg2)
    cols_tx = sys_cols + layers
    sigma = 10 ** (-snr_db / 20.0)
    symbols = 1.0 - 2.0 * code + sigma * rng.standard_normal(code.size)
    llr = np.clip(np.round(symbols * scale), -LLR_MAX, LLR_MAX).astype(int)
    rows = rng.integers(-128, 128, (ROWS, LANES))
    for row in range(ROWS):
        values = np.zeros(zc, dtype=int)
        if 2 <= row < cols_tx:
            values = llr[row * zc:(row + 1) * zc]
        rows[row, :zc] = values
    for bit in list(range(known)) + list(range(kprime, sys_cols * zc)):
        rows[bit // zc, bit % zc] = FILLER
    return rows


# ============================================================================
# Decoder model
# ============================================================================

def rom_order(rom_path):
    """Layer column order as committed in the generated ROM."""
    pattern = re.compile(r"8'd\d+\s*: bg(\d)_column = \{1'b(\d), \d+'d(\d+)\};")
    order = {0: [[]], 1: [[]]}
    with open(rom_path, encoding="ascii") as handle:
        for line in handle:
            match = pattern.search(line)
            if not match:
                continue
            bg2 = int(match.group(1)) - 1
            order[bg2][-1].append(int(match.group(3)))
            if int(match.group(2)):
                order[bg2].append([])
    return {bg2: layers[:-1] for bg2, layers in order.items()}


def erased_lanes(zc, word):
    lanes = np.zeros(zc, dtype=bool)
    lanes[LLR_WORD_LANES * word:LLR_WORD_LANES * (word + 1)] = True
    return lanes


def syndrome_zero(hard, matrix, zc, layers):
    """True when the hard decisions of all rows meet every decoded check."""
    for layer in range(layers):
        parity = np.zeros(zc, dtype=int)
        for col in np.nonzero(matrix[layer] >= 0)[0]:
            parity ^= np.roll(hard[col * zc:(col + 1) * zc], -(int(matrix[layer, col]) % zc))
        if np.any(parity):
            return False
    return True


def decode(rows, bg2, zc, layers, max_iter, early_stop, order, inject=None, erase=None,
           with_app=False):
    """Layered normalized min-sum, bit-true to the decoder specification.

    inject clears the check record words of one layer in one iteration.
    erase makes one LLR word of a row read as zero at the given decoder read
    of that row (row, read count from 1, word). with_app adds the final LLRs
    of all rows to the result.

    With early stop the decode ends after the first iteration, below the
    limit, whose hard decisions meet every check. They are checked as the
    next iteration reads them, so an erased word read first in that
    iteration takes part as zeros.
    """
    matrix = base_graph(bg2, zc)
    app = [np.array(rows[row, :zc], dtype=int) for row in range(ROWS)]
    messages = {}
    iterations = max_iter
    row_reads = [0] * ROWS
    followed = None

    # lane gathers of np.roll(x, -shift) and np.roll(x, shift)
    lanes = np.arange(zc)
    turns = {}
    for layer in range(layers):
        shifts = [int(matrix[layer, col]) % zc for col in order[bg2][layer]]
        turns[layer] = (shifts, [(lanes + shift) % zc for shift in shifts],
                        [(lanes - shift) % zc for shift in shifts])

    stopped = None
    for iteration in range(1, max_iter + 1):
        for layer in range(layers):
            cols = order[bg2][layer]
            shifts, forward, back = turns[layer]
            reads = np.array([app[col][gather] for col, gather in zip(cols, forward)])
            if iteration == 1:
                old = np.zeros_like(reads)
            else:
                old = messages[layer].copy()
                if inject and inject[0] == iteration and inject[1] == layer:
                    lanes = slice(ECC_LANES * inject[2], ECC_LANES * (inject[2] + 1))
                    old[:, lanes] = 0

            # Erased lanes take their previous message as value, and the
            # followed row skips old messages until its layer comes round
            for edge, (col, shift) in enumerate(zip(cols, shifts)):
                row_reads[col] += 1
                if not erase:
                    continue
                now = np.zeros(zc, dtype=bool)
                if erase and erase[0] == col and erase[1] == row_reads[col]:
                    now = erased_lanes(zc, erase[2])
                follow = np.zeros(zc, dtype=bool)
                returning = followed is not None and followed[:2] == (col, (layer, edge))
                if followed is not None and followed[0] == col and not returning:
                    follow = followed[2] & ~now
                if returning:
                    followed = None
                if now.any() and followed is None:
                    followed = (col, (layer, edge), now)
                now = np.roll(now, -shift)
                follow = np.roll(follow, -shift)
                old[edge, follow] = 0
                reads[edge, now] = 0
                old[edge, now] = -old[edge, now]
            q = np.clip(reads - old, -APP_MAX, APP_MAX)
            mags = np.minimum(CHK_MAX, (3 * np.abs(q)) >> 2)
            signs = (q < 0).astype(int)

            # minimum and sign over the other edges, from the two smallest
            ranked = np.sort(mags, axis=0)
            lowest = mags == ranked[0]
            magnitude = np.where(lowest & (lowest.sum(axis=0) == 1), ranked[1], ranked[0])
            sign = (signs.sum(axis=0) - signs) % 2
            new = np.where(sign == 1, -magnitude, magnitude)
            messages[layer] = new
            updated = np.clip(q + new, -APP_MAX, APP_MAX)
            for edge, (col, gather) in enumerate(zip(cols, back)):
                app[col] = updated[edge][gather]

        if early_stop and iteration < max_iter:
            hard = np.concatenate([(app[row] < 0).astype(int) for row in range(ROWS)])
            if erase and erase[1] == first_read(bg2, zc, layers, erase[0], iteration + 1):
                start = erase[0] * zc
                hard[start:start + zc][erased_lanes(zc, erase[2])] = 0
            if syndrome_zero(hard, matrix, zc, layers):
                stopped = hard
                iterations = iteration
                break
    if stopped is not None:
        hard = stopped
        syndrome_ok = True
    else:
        hard = np.concatenate([(app[row] < 0).astype(int) for row in range(ROWS)])
        syndrome_ok = syndrome_zero(hard, matrix, zc, layers)
    if with_app:
        return hard, iterations, syndrome_ok, np.concatenate(app)
    return hard, iterations, syndrome_ok


def payload_words(bits):
    """c_0 first, MSB first in bytes, bytes little-endian in 64-bit words."""
    words = []
    for start in range(0, len(bits), 64):
        chunk = list(bits[start:start + 64]) + [0] * (64 - len(bits[start:start + 64]))
        word = 0
        for n, bit in enumerate(chunk):
            word |= int(bit) << ((n // 8) * 8 + 7 - (n % 8))
        words.append(word)
    return words


# ============================================================================
# Test lists
# ============================================================================

def sample_sizes(rng, count):
    sizes = sorted({z for sizes in getZarray() for z in sizes if z <= 128})
    picked = [2, 128] + list(rng.choice(sizes, count - 2, replace=False))
    return [int(z) for z in picked]


def kprime_for(bg2, zc, rng):
    sys_cols = systematic_columns(bg2)
    high = sys_cols * zc
    low = max(25, high - zc + 1) if zc > 2 else 25
    low = min(low, high)
    return int(rng.integers(low, high + 1))


def first_read(bg2, zc, layers, row, iteration):
    """Count of the decoder read of a row that opens an iteration."""
    degree = int(np.sum(base_graph(bg2, zc)[:layers, row] >= 0))
    return degree * (iteration - 1) + 1


def case_list(test, rng):
    cases = []

    def add(**fields):
        base = dict(kind=KIND_DATA, bg2=1, zc=16, layers=4, max_iter=8, early_stop=1,
                    snr=4.0, crc_good=True, inject=None, erase=None, kprime=None,
                    slot=len(cases), block=0, cb_last=0, known=0, drop_at=0, bits=None,
                    scale=LLR_SCALE, seed=None, changes_after_stop=False, erase_next=None,
                    correct_next=None, erase_collect=None)
        base.update(fields)
        cases.append(base)

    def add_burst(a_bits, bg2, layers, snr=8.0, max_iter=6, early_stop=1, weak=None,
                  bad_crc=None, flushed_from=None, bare=False, drop_at=0, reason_end=KIND_SLOT_END):
        """Every block job of one burst, then its slot end.

        weak decodes one block at low SNR, bad_crc flips one block's last
        CRC24B bit, flushed_from hands the blocks from there on back unread,
        bare sends those without a buffer, as the LLR store does after a flush
        or a drop, and drop_at drops the slot that many cycles after block 0
        is taken.
        """
        slot = len(cases)
        blocks = burst_blocks(a_bits, bg2, rng)
        count, kprime, known, zc = segment(a_bits, bg2)
        for block, bits in enumerate(blocks):
            if flushed_from is not None and block >= flushed_from:
                add(kind=KIND_FLUSHED_BARE if bare else KIND_FLUSHED, slot=slot, block=block,
                    cb_last=count - 1)
                continue
            add(bg2=bg2, zc=zc, layers=layers, kprime=kprime, bits=bits, slot=slot, block=block,
                cb_last=count - 1, known=known if block == 0 else 0,
                snr=-4.0 if block == weak else snr, max_iter=max_iter, early_stop=early_stop,
                crc_good=block != bad_crc, drop_at=drop_at if block == 0 else 0)
        add(kind=reason_end, slot=slot, cb_last=count - 1)

    if test == "ldpc_basic":
        add(bg2=1, zc=16, layers=8, snr=6.0)
        add(kind=KIND_EMPTY)
        add(bg2=0, zc=24, layers=4, snr=6.0, max_iter=6)
        add(kind=KIND_REJECTED)
        add(bg2=1, zc=40, layers=12, snr=0.0, max_iter=3, early_stop=1)
        add(bg2=1, zc=8, layers=6, snr=6.0, early_stop=0, max_iter=5)
        add(bg2=1, zc=36, layers=10, snr=6.0, crc_good=False)
        add(bg2=1, zc=64, layers=20, snr=5.0, max_iter=6, early_stop=0, inject=(3, 2, 1))
    elif test == "ldpc_sweep":
        for bg2 in (0, 1):
            for ils in range(8):
                # K' of at least 25 bits rules out BG2 with Zc = 2
                sizes = [z for z in getZarray()[ils] if z <= 128 and (bg2 == 0 or z > 2)]
                zc = int(rng.choice(sizes))
                limit = 13 if bg2 == 0 else 42
                add(bg2=bg2, zc=zc, layers=int(rng.integers(4, limit + 1)),
                    snr=float(rng.choice([5.0, 8.0, 10.0] if bg2 == 0 else [-1.0, 1.0, 3.0, 6.0])),
                    max_iter=int(rng.integers(1, 12)), early_stop=int(rng.integers(0, 2)),
                    crc_good=bool(rng.random() > 0.2))
                if rng.random() < 0.3:
                    add(kind=int(rng.choice([KIND_EMPTY, KIND_REJECTED])))
        for zc in sample_sizes(rng, 6):
            add(bg2=int(rng.integers(0, 2)) if zc > 2 else 0, zc=zc, layers=int(rng.integers(4, 14)),
                snr=float(rng.choice([0.0, 3.0, 6.0])), max_iter=int(rng.integers(1, 10)),
                early_stop=1)
        add(bg2=0, zc=96, layers=13, snr=4.0, max_iter=5, early_stop=0, inject=(2, 0, 5))
        add(bg2=1, zc=15, layers=4, snr=2.0, max_iter=0, early_stop=1)
        # One uncorrectable LLR word after convergence, in a parity row and in
        # a systematic row, and one in the first iteration
        add(bg2=1, zc=64, layers=30, snr=6.0, max_iter=16, early_stop=0,
            erase=(20, 9, 2))
        add(bg2=1, zc=96, layers=35, snr=6.0, max_iter=16, early_stop=0,
            erase=(13, first_read(1, 96, 35, 13, 10), 3))
        add(bg2=0, zc=32, layers=12, snr=8.0, max_iter=10, early_stop=0,
            erase=(5, first_read(0, 32, 12, 5, 6), 1))
        add(bg2=1, zc=128, layers=20, snr=6.0, max_iter=12, early_stop=1,
            erase=(4, 1, 15))
        # Blocks handed over without a buffer must not release one
        add_burst(2700, 1, 6, flushed_from=1, bare=True)
    elif test in ("ldpc_flush", "ldpc_reset"):
        for _ in range(24):
            zc = int(rng.choice([6, 10, 16, 24, 32]))
            add(bg2=1, zc=zc, layers=int(rng.integers(4, 20)), snr=float(rng.choice([0.0, 5.0])),
                max_iter=int(rng.integers(2, 8)), early_stop=int(rng.integers(0, 2)))
            if rng.random() < 0.4:
                add(kind=KIND_EMPTY)
        # Bursts whose blocks are split between the queue and the decoder
        for a_bits in (1261, 2700, 3900):
            add_burst(a_bits, 1, int(rng.integers(4, 20)), snr=float(rng.choice([0.0, 5.0])),
                      max_iter=int(rng.integers(2, 8)), early_stop=int(rng.integers(0, 2)))
    elif test == "ldpc_budget":
        # Back-to-back blocks of two-block bursts at Zc = 72 (A = 1,260 and
        # 1,261, the second with a known bit) and Zc = 128 (A = 2,400)
        add_burst(1260, 1, 42, snr=-3.0, max_iter=20, early_stop=0)
        add_burst(1261, 1, 42, snr=-3.0, max_iter=20, early_stop=0)
        add_burst(2400, 1, 42, snr=-9.0, max_iter=20, early_stop=0)
        add(bg2=1, zc=128, layers=42, snr=-3.0, max_iter=20, early_stop=0)
        add(bg2=1, zc=128, layers=42, snr=-9.0, max_iter=20, early_stop=0)
        add(bg2=0, zc=128, layers=13, snr=-3.0, max_iter=20, early_stop=0)
        add(bg2=1, zc=3, layers=42, snr=-3.0, max_iter=20, early_stop=0)
        add(bg2=0, zc=2, layers=13, snr=-3.0, max_iter=20, early_stop=0)
    elif test == "ldpc_blocks":
        # C = 1, then C = 2 to 9 over both graphs with every known-bit count
        # from 0 to 4, one weak block, one bad CRC24B and flushed tails
        add_burst(1000, 1, 6)
        add_burst(1261, 1, 8)
        add_burst(3001, 0, 6, snr=10.0)
        add_burst(2700, 1, 6, weak=1, max_iter=4)
        add_burst(3900, 1, 5, bad_crc=2)
        add_burst(5002, 1, 4, flushed_from=3)
        add_burst(6300, 0, 4, snr=10.0)
        add_burst(7000, 1, 4, flushed_from=0, reason_end=KIND_REJECTED)
        add_burst(8500, 1, 4)
        add_burst(10100, 1, 8)
    elif test == "ldpc_stop":
        # Noiseless blocks with every channel LLR of the right sign meet
        # every check after one iteration. The first is a pi/2-BPSK burst of
        # N = 393, P = 64 with pilots and A = 189, the others QPSK-like codes
        # of both graphs, at the channel limit and below it, and limits of
        # one and two iterations
        add(bg2=1, zc=28, kprime=213, layers=5, snr=30.0, max_iter=20, scale=31.0)
        add(bg2=1, zc=72, kprime=624, layers=18, snr=30.0, max_iter=20)
        add(bg2=0, zc=56, kprime=1224, layers=11, snr=30.0, max_iter=20, scale=31.0)
        add(bg2=1, zc=5, kprime=30, layers=8, snr=30.0, max_iter=20, scale=31.0)
        add(bg2=1, zc=128, layers=42, snr=30.0, max_iter=20)
        add(bg2=0, zc=128, layers=21, snr=30.0, max_iter=32)
        add(bg2=1, zc=28, kprime=213, layers=5, snr=30.0, max_iter=2)
        add(bg2=1, zc=28, kprime=213, layers=5, snr=30.0, max_iter=1)
        add(bg2=1, zc=64, layers=12, snr=30.0, max_iter=6, early_stop=0)
        # A block whose next iteration would change payload bits after the
        # stop, so the payload must be the checked hard decisions. It draws
        # from a generator of its own, seeded where such a block was found.
        add(bg2=1, zc=8, layers=18, snr=1.0, max_iter=20, seed=4638, changes_after_stop=True)
        # Noisy blocks that need a few iterations, with and without a stop
        for _ in range(16):
            bg2 = int(rng.integers(0, 2))
            add(bg2=bg2, zc=int(rng.choice([16, 40, 64, 96, 128])),
                layers=int(rng.integers(4, 43 if bg2 else 22)),
                snr=float(rng.choice([0.0, 1.0, 2.0, 4.0])), max_iter=int(rng.integers(2, 13)))
        # Uncorrectable LLR words read in the iteration that checks the
        # stop, given as (row, reads after its first read of that iteration,
        # word). A first read takes part in the check as zeros, so a word
        # holding a one moves the stop later. A later read must not reach the
        # check or the payload. Rows 12 and 0 sit in several layers, row 20
        # in one.
        add(bg2=0, zc=24, layers=15, snr=2.0, max_iter=12, seed=16, erase_next=(12, 0, 1))
        add(bg2=0, zc=24, layers=15, snr=2.0, max_iter=12, seed=16, erase_next=(12, 1, 1))
        add(bg2=1, zc=40, layers=20, snr=2.0, max_iter=12, seed=1, erase_next=(20, 0, 2))
        add(bg2=1, zc=16, layers=10, snr=2.0, max_iter=12, seed=1, erase_next=(0, 0, 0))
    elif test == "ldpc_stop_ecc":
        # Row 9 (8 layers) is read in the first layer of the iteration after
        # the checking one, and that read is already made when the stop ends
        # the decode. Its uncorrectable word must still flag the block, and
        # the same block after it, without the error, must not be flagged.
        add(bg2=1, zc=13, layers=39, snr=0.0, max_iter=10, seed=1024, erase_next=(9, 8, 0))
        add(bg2=1, zc=13, layers=39, snr=0.0, max_iter=10, seed=1024)
        # The same read with a corrected single-bit error must flag the block
        # as corrected, and leave its results alone
        add(bg2=1, zc=13, layers=39, snr=0.0, max_iter=10, seed=1024, correct_next=(9, 8))
        # An uncorrectable word at the payload collection, given as (row,
        # word), reads as hard decisions of 0, after a stop and after a decode
        # that ran to its limit
        add(bg2=1, zc=13, layers=39, snr=0.0, max_iter=10, seed=1024, erase_collect=(3, 0))
        add(bg2=1, zc=13, layers=39, snr=0.0, max_iter=4, early_stop=0, seed=1024,
            erase_collect=(5, 1))
    elif test == "ldpc_table":
        # One code for every block, so that the table is reused until the
        # double-bit error planted after block 0 is found
        add_burst(5002, 1, 8, max_iter=4)
    elif test == "ldpc_drop":
        # A drop of the running block's slot, its later blocks already
        # flushed by rate recovery, then bursts that must decode
        add_burst(1261, 1, 42, snr=-3.0, max_iter=12, early_stop=0, drop_at=400,
                  flushed_from=1, reason_end=KIND_REJECTED)
        add_burst(2700, 1, 10, max_iter=4)
        add_burst(2500, 1, 42, snr=-3.0, max_iter=12, early_stop=0, drop_at=2500,
                  flushed_from=2, reason_end=KIND_REJECTED)
        add_burst(2000, 1, 30, drop_at=30, reason_end=KIND_REJECTED)
        add_burst(1800, 1, 8)
    else:
        raise ValueError(f"unknown test {test}")
    return cases


# ============================================================================
# Output
# ============================================================================

def main():
    test, out_path, rom_path = sys.argv[1], sys.argv[2], sys.argv[3]
    seeds = {"ldpc_basic": 101, "ldpc_sweep": 202, "ldpc_budget": 303, "ldpc_flush": 404,
             "ldpc_reset": 505, "ldpc_blocks": 606, "ldpc_drop": 707, "ldpc_table": 808,
             "ldpc_stop": 909, "ldpc_stop_ecc": 910}
    rng = np.random.default_rng(seeds[test])
    order = rom_order(rom_path)
    cases = case_list(test, rng)
    lines = [f"{len(cases)}"]
    for case in cases:
        slot_fields = (f"{case['slot']} {case['block']} {case['cb_last']} {case['known']} "
                       f"{case['drop_at']}")
        if case["kind"] != KIND_DATA:
            lines.append(f"{case['kind']} 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 {slot_fields} 0")
            continue
        bg2, zc = case["bg2"], case["zc"]
        ils = lifting_set(zc)
        case_rng = rng if case["seed"] is None else np.random.default_rng(case["seed"])
        kprime = case["kprime"] or kprime_for(bg2, zc, case_rng)
        max_iter = case["max_iter"] if case["max_iter"] else 32
        code = encode(bg2, zc, kprime, case_rng, case["crc_good"], case["bits"])
        rows = channel_rows(bg2, zc, kprime, case["layers"], code, case["snr"], case_rng,
                            case["known"], case["scale"])
        if case["erase_next"] or case["correct_next"]:
            row, later, word = case["erase_next"] or case["correct_next"] + (0,)
            clean_hard, stop = decode(rows, bg2, zc, case["layers"], max_iter, 1, order)[:2]
            if stop >= max_iter:
                sys.exit("ldpc_cases.py: the block for an erased word does not stop")
            flagged = (row, first_read(bg2, zc, case["layers"], row, stop + 1) + later, word)
            if case["erase_next"]:
                case["erase"] = flagged
        hard, iterations, syndrome_ok = decode(rows, bg2, zc, case["layers"], max_iter,
                                               case["early_stop"], order, case["inject"],
                                               case["erase"])
        if case["erase_next"]:
            start = row * zc
            word_bits = clean_hard[start:start + zc][erased_lanes(zc, word)]
            moved = later == 0 and word_bits.any() and iterations > stop
            kept = later > 0 and iterations == stop and np.array_equal(hard, clean_hard)
            if not (moved or kept):
                sys.exit("ldpc_cases.py: the erased word does not test the stop check")
        if case["erase_collect"]:
            # The collection reads each payload row once, after the decode
            row, word = case["erase_collect"]
            start = row * zc
            lanes = erased_lanes(zc, word)
            if not (hard[start:start + zc][lanes].any() and start + LLR_WORD_LANES * word < kprime):
                sys.exit("ldpc_cases.py: the word erased at the collection holds no payload one")
            if case["early_stop"] and iterations >= max_iter:
                sys.exit("ldpc_cases.py: the block for an erased collection read does not stop")
            hard = hard.copy()
            hard[start:start + zc][lanes] = 0
            flagged = (row, -1, word)
        if case["changes_after_stop"]:
            later = decode(rows, bg2, zc, case["layers"], iterations + 1, 0, order)[0]
            if iterations == max_iter or np.array_equal(later[:kprime], hard[:kprime]):
                sys.exit("ldpc_cases.py: the payload does not change after the stop")
        block_crc_ok = crc_ok(hard[:kprime], "24B" if case["cb_last"] else "24A")
        words = payload_words(hard[:kprime])
        inject = case["inject"] or (0, 0, 0)
        erase = case["erase"] or (0, 0, 0)
        if case["correct_next"] or case["erase_collect"]:
            erase = flagged
        lines.append(
            f"{KIND_DATA} {bg2} {ils} {zc} {kprime} {case['layers']} {case['max_iter']} "
            f"{case['early_stop']} {1 if case['inject'] else 0} {inject[0]} {inject[1]} "
            f"{inject[2]} {iterations} {int(syndrome_ok)} {int(block_crc_ok)} "
            f"{erase[0]} {erase[1]} {erase[2]} {slot_fields} {1 if case['correct_next'] else 0}")
        for row in range(ROWS):
            value = 0
            for lane in range(LANES):
                value |= (int(rows[row, lane]) & 0xFF) << (8 * lane)
            lines.append(f"{value:0256x}")
        lines.append(f"{len(words)}")
        lines.extend(f"{word:016x}" for word in words)
        print(f"{test}: slot {case['slot']} block {case['block']} of {case['cb_last'] + 1} "
              f"BG{2 if bg2 else 1} Zc={zc} K'={kprime} known={case['known']} "
              f"layers={case['layers']} iterations={iterations} "
              f"syndrome_ok={int(syndrome_ok)} crc_ok={int(block_crc_ok)}"
              f"{' erase ' + str(erase) if erase[1] else ''}"
              f"{' corrected' if case['correct_next'] else ''}")
    with open(out_path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
