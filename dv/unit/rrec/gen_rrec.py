#!/usr/bin/env python3
# ============================================================================
# gen_rrec.py : rate-recovery stimulus and expected LLR buffers
# ============================================================================
"""Writes slots.txt, beats.hex and expect.hex for one pbd_rrec test case.

Code parameters follow the multi-code-block rules of the interface
specification: segmentation with Kcb of 2,816 (BG1) and 1,280 (BG2), known
bits at the start of block 0, and the E_r split of TS 38.212 section
5.4.2.1. The forward direction of each block (circular buffer, filler skip,
bit interleaving) comes from py3gpp's TS 38.212 rate matcher, run on codeword
indices instead of bits, and is cross-checked against a direct NumPy
implementation of sections 5.4.2.1 and 5.4.2.2. A recovered block buffer is
the sum of the channel LLRs of every transmitted copy of a bit, saturated to
+-127, with fillers and known bits at +127.

Saturating accumulation depends on the order of the additions when partial
sums leave the APP range. Blocks with more than four copies of a bit therefore
give all copies of one bit the same sign, so every order gives the same result.
"""

import argparse
import os
import sys

import numpy as np
from py3gpp import nrRateMatchLDPC

LANES = 128
ROWS = 52
APP_MAX = 127
LLR_MAX = 31

LIFTING_SIZES = sorted({a * (1 << j) for a in (2, 3, 5, 7, 9, 11, 13, 15)
                        for j in range(8) if a * (1 << j) <= 128})

RSN_NONE = 0
RSN_OVERFLOW = 7
RSN_GAP = 6
RSN_LATE = 4
RSN_NOT_DETECTED = 9

KIND_EMPTY = 0
KIND_DATA = 1
KIND_DROP = 2

MODULATION = {1: 'pi/2-BPSK', 2: 'QPSK', 4: '16QAM'}


# ----------------------------------------------------------------------------
# Code parameters: segmentation, base graph and E_r split
# ----------------------------------------------------------------------------

KCB_BG1 = 2816
KCB_BG2 = 1280


def code_params(a_bits, qm, data_syms):
    g_bits = qm * data_syms
    bg2 = a_bits <= 292 or 100 * a_bits <= 67 * g_bits
    kcb = KCB_BG2 if bg2 else KCB_BG1
    b_bits = a_bits + 24
    if b_bits <= kcb:
        blocks, kprime, known = 1, b_bits, 0
    else:
        blocks = -(-b_bits // (kcb - 24))
        kprime = -(-(b_bits + 24 * blocks) // blocks)
        known = blocks * kprime - b_bits - 24 * blocks
    if not bg2:
        kb = 22
    elif blocks > 1 or b_bits > 640:
        kb = 10
    else:
        kb = 9 if b_bits > 560 else 8 if b_bits > 192 else 6
    zc = min(z for z in LIFTING_SIZES if kb * z >= kprime)
    k = (10 if bg2 else 22) * zc
    ncb = (50 if bg2 else 66) * zc
    share, extra = divmod(data_syms, blocks)
    e_split = blocks - extra
    e_list = [qm * (share if r < e_split else share + 1) for r in range(blocks)]
    assert 0 <= known < blocks
    assert kprime <= min(e_list), 'K\' above the smallest E_r is unsupported'
    return dict(zc=zc, kprime=kprime, k=k, filler=k - kprime, ncb=ncb,
                e=e_list[0], e_list=e_list, data_syms=data_syms, qm=qm,
                bg2=int(bg2), blocks=blocks, known=known, e_split=e_split)


# Hand-worked segmentations (base graph 2, G large): B, then C, K', known, Zc
HAND_WORKED = ((1281, 2, 665, 1, 72), (1392, 2, 720, 0, 72), (2513, 3, 862, 1, 88))


def check_segmentation():
    for b_bits, blocks, kprime, known, zc in HAND_WORKED:
        code = code_params(b_bits - 24, 4, 4000)
        got = (code['blocks'], code['kprime'], code['known'], code['zc'])
        if got != (blocks, kprime, known, zc):
            sys.exit('segmentation of B = %d gives %r' % (b_bits, got))


def block_code(code, block):
    """One block's view: its own E_r, and known bits only in block 0."""
    view = dict(code)
    view['e'] = code['e_list'][block]
    view['known'] = code['known'] if block == 0 else 0
    return view


# ----------------------------------------------------------------------------
# Forward rate matching: transmitted position -> d index
# ----------------------------------------------------------------------------

def forward_py3gpp(code):
    zc, ncb, qm, e_bits = code['zc'], code['ncb'], code['qm'], code['e']
    d = np.arange(ncb, dtype=np.int64)
    d[code['kprime'] - 2 * zc:code['k'] - 2 * zc] = -1
    if qm in MODULATION:
        f = nrRateMatchLDPC(d.reshape(-1, 1), e_bits, 0, MODULATION[qm], 1)
    else:
        # 8PSK is not a py3gpp modulation name; the interleaver only uses Qm
        rate_match = sys.modules[nrRateMatchLDPC.__module__]
        f = rate_match._rateMatch(d, e_bits, 0, ncb, qm)
    return np.asarray(f, dtype=np.int64)


def forward_direct(code):
    zc, ncb, qm, e_bits = code['zc'], code['ncb'], code['qm'], code['e']
    filler_lo, filler_hi = code['kprime'] - 2 * zc, code['k'] - 2 * zc
    e = np.empty(e_bits, dtype=np.int64)
    k = j = 0
    while k < e_bits:
        n = j % ncb
        if not filler_lo <= n < filler_hi:
            e[k] = n
            k += 1
        j += 1
    rows = e_bits // qm
    f = np.empty(e_bits, dtype=np.int64)
    for t in range(qm):
        f[t::qm] = e[t * rows:(t + 1) * rows]
    return f


# ----------------------------------------------------------------------------
# Recovery model
# ----------------------------------------------------------------------------

def make_llrs(code, rng, mode):
    f = forward_direct(code)
    ref = forward_py3gpp(code)
    if not np.array_equal(f, ref):
        sys.exit('py3gpp and direct rate matching disagree for %r' % code)
    if mode == 'zero':
        return f, np.zeros(code['e'], dtype=np.int64)
    span = code['ncb'] - code['filler']
    copies = -(-code['e'] // span)
    if mode == 'max' or copies > 4:
        sign = np.where(rng.integers(0, 2, code['ncb']) == 1, 1, -1)
        low = LLR_MAX if mode == 'max' else 0
        return f, sign[f] * rng.integers(low, LLR_MAX + 1, code['e'])
    return f, rng.integers(-LLR_MAX, LLR_MAX + 1, code['e'])


def recover(code, f, llrs):
    zc = code['zc']
    if f.max() + 2 * zc >= ROWS * zc:
        sys.exit('code %r reaches past the %d LLR rows' % (code, ROWS))
    app = np.zeros(ROWS * zc, dtype=np.int64)
    np.add.at(app, f + 2 * zc, llrs)
    app = np.clip(app, -APP_MAX, APP_MAX)
    app[code['kprime']:code['k']] = APP_MAX
    app[:code['known']] = APP_MAX
    buf = np.zeros((ROWS, LANES), dtype=np.int64)
    buf[:, :zc] = app.reshape(ROWS, zc)
    return buf


# ----------------------------------------------------------------------------
# Case lists: (kind, reason, A, Qm, data symbols, llr mode, drop beat)
# ----------------------------------------------------------------------------

def span_of(a_bits, qm, data_syms):
    code = code_params(a_bits, qm, data_syms)
    return code['ncb'] - code['filler']


def offset_cases():
    cases = []
    for a_bits, qm in ((1, 2), (10, 3), (20, 4), (40, 2), (5, 4)):
        # BG2 for these payloads whatever E is, so the span does not move with E
        span = span_of(a_bits, qm, 256)
        for offset in (-1, 0, 1):
            cases.append((KIND_DATA, RSN_NONE, a_bits, qm, span + offset, 'random', 0))
    cases.append((KIND_DATA, RSN_NONE, 72, 2, 736, 'random', 0))
    cases.append((KIND_DATA, RSN_NONE, 1, 3, 2 * span_of(1, 3, 256) + 1, 'random', 0))
    return cases


def cursor_cases():
    # Small lifting sizes and every bit count from 2 to 4, a few symbols either
    # side of the span, so that two cursors finish one row close together
    cases = []
    for a_bits in (1, 8, 20):
        for qm in (2, 3, 4):
            span = span_of(a_bits, qm, 256)
            for offset in range(-4, 5):
                cases.append((KIND_DATA, RSN_NONE, a_bits, qm, span + offset, 'random', 0))
    return cases


def mix_cases():
    return [
        (KIND_DATA, RSN_NONE, 100, 1, 600, 'random', 0),
        (KIND_EMPTY, RSN_NOT_DETECTED, 100, 2, 500, 'random', 0),
        (KIND_DATA, RSN_NONE, 500, 2, 350, 'random', 0),
        (KIND_DATA, RSN_NONE, 1000, 4, 370, 'random', 0),
        (KIND_DATA, RSN_NONE, 1, 4, 1000, 'random', 0),
        (KIND_DROP, RSN_OVERFLOW, 200, 2, 900, 'random', 450),
        (KIND_DATA, RSN_NONE, 2792, 4, 1000, 'random', 0),
        (KIND_EMPTY, RSN_LATE, 50, 1, 300, 'random', 0),
        (KIND_DATA, RSN_NONE, 1000, 2, 1500, 'random', 0),
        (KIND_DROP, RSN_GAP, 60, 3, 400, 'random', 0),
        (KIND_DATA, RSN_NONE, 60, 3, 400, 'zero', 0),
        (KIND_DATA, RSN_NONE, 8, 1, 3000, 'max', 0),
        (KIND_DATA, RSN_NONE, 300, 3, 500, 'random', 0),
        (KIND_DROP, RSN_OVERFLOW, 30, 4, 300, 'random', 299),
        (KIND_DATA, RSN_NONE, 150, 4, 2000, 'random', 0),
        (KIND_DATA, RSN_NONE, 2000, 4, 600, 'random', 0),
        # Four cursors on Zc of 5 and 6 finish their rows on the same beats, so
        # the intake must stall while the writes drain
        (KIND_DATA, RSN_NONE, 1, 4, span_of(1, 4, 256), 'random', 0),
        (KIND_DATA, RSN_NONE, 8, 4, span_of(8, 4, 256), 'random', 0),
        # Slot 18 (C = 3) is dropped on drop_i while its block 1 fills
        (KIND_DATA, RSN_NONE, 2690, 3, 2500, 'random', 0),
        (KIND_DATA, RSN_NONE, 100, 2, 500, 'random', 0),
    ]


def flush_cases():
    cases = []
    for index in range(14):
        qm = 1 + index % 4
        if index == 6:
            cases.append((KIND_EMPTY, RSN_NOT_DETECTED, 100, qm, 400, 'random', 0))
        else:
            cases.append((KIND_DATA, RSN_NONE, 100 + 13 * index, qm, 500, 'random', 0))
    return cases


def rate_cases():
    return [
        (KIND_DATA, RSN_NONE, 200, 1, 1000, 'random', 0),
        (KIND_DATA, RSN_NONE, 200, 2, 1000, 'random', 0),
        (KIND_DATA, RSN_NONE, 200, 3, 1000, 'random', 0),
        (KIND_DATA, RSN_NONE, 200, 4, 1000, 'random', 0),
        (KIND_DATA, RSN_NONE, 40, 4, 1000, 'random', 0),
        (KIND_DATA, RSN_NONE, 2792, 4, 1000, 'random', 0),
    ]


def owner_cases():
    return [
        (KIND_DATA, RSN_NONE, 100, 2, 300, 'random', 0),
        (KIND_DATA, RSN_NONE, 200, 4, 300, 'random', 0),
        (KIND_DATA, RSN_NONE, 300, 3, 300, 'random', 0),
    ]


def block_cases():
    # C of 1 to 9, uneven E_r, known bits, both base graphs and every Qm
    return [
        (KIND_DATA, RSN_NONE, 1000, 2, 1500, 'random', 0),
        (KIND_DATA, RSN_NONE, 1321, 4, 3741, 'random', 0),
        (KIND_DATA, RSN_NONE, 1987, 3, 2003, 'random', 0),
        (KIND_DATA, RSN_NONE, 2000, 1, 3901, 'random', 0),
        (KIND_EMPTY, RSN_NOT_DETECTED, 2000, 4, 1000, 'random', 0),
        (KIND_DATA, RSN_NONE, 2542, 4, 3001, 'random', 0),
        (KIND_DATA, RSN_NONE, 2690, 3, 2500, 'random', 0),
        (KIND_DATA, RSN_NONE, 3763, 4, 3741, 'random', 0),
        (KIND_DATA, RSN_NONE, 11015, 4, 3001, 'random', 0),
        (KIND_DROP, RSN_OVERFLOW, 4000, 2, 3899, 'random', 2400),
        (KIND_DATA, RSN_NONE, 5058, 4, 3001, 'random', 0),
        (KIND_DATA, RSN_NONE, 11829, 4, 3001, 'random', 0),
        (KIND_DATA, RSN_NONE, 6279, 4, 3001, 'random', 0),
        (KIND_DATA, RSN_NONE, 7537, 4, 3900, 'random', 0),
        (KIND_DATA, RSN_NONE, 8795, 4, 3741, 'random', 0),
        (KIND_DATA, RSN_NONE, 10053, 4, 3900, 'random', 0),
        (KIND_DATA, RSN_NONE, 1300, 4, 1006, 'zero1', 0),
        (KIND_DATA, RSN_NONE, 3000, 1, 3901, 'random', 0),
        (KIND_DROP, RSN_GAP, 1500, 2, 1499, 'random', 749),
        (KIND_DATA, RSN_NONE, 100, 2, 500, 'random', 0),
    ]


def split_cases():
    # Slot 1 (C = 3) and slot 2 (C = 2) are the targets of the flush and drop
    # runs, the rest must come through untouched
    return [
        (KIND_DATA, RSN_NONE, 1000, 2, 1500, 'random', 0),
        (KIND_DATA, RSN_NONE, 2542, 4, 3001, 'random', 0),
        (KIND_DATA, RSN_NONE, 1300, 4, 1006, 'random', 0),
        (KIND_DATA, RSN_NONE, 2690, 3, 2500, 'random', 0),
        (KIND_EMPTY, RSN_LATE, 1500, 2, 1499, 'random', 0),
        (KIND_DATA, RSN_NONE, 1500, 2, 1499, 'random', 0),
        (KIND_DATA, RSN_NONE, 100, 2, 500, 'random', 0),
        (KIND_DATA, RSN_NONE, 2600, 4, 1001, 'random', 0),
    ]


def queue_cases():
    # Three slots without data behind slot 0 fill the decoder queue while
    # slot 0 decodes, so slot 4 waits to push its first block
    return [
        (KIND_DATA, RSN_NONE, 1000, 2, 1500, 'random', 0),
        (KIND_EMPTY, RSN_NOT_DETECTED, 1000, 2, 1500, 'random', 0),
        (KIND_EMPTY, RSN_LATE, 1000, 2, 1500, 'random', 0),
        (KIND_EMPTY, RSN_NOT_DETECTED, 1000, 2, 1500, 'random', 0),
        (KIND_DATA, RSN_NONE, 1300, 4, 1006, 'random', 0),
        (KIND_DATA, RSN_NONE, 100, 2, 500, 'random', 0),
    ]


CASES = {'offsets': offset_cases, 'cursor': cursor_cases, 'mix': mix_cases,
         'flush': flush_cases, 'rate': rate_cases, 'owner': owner_cases,
         'blocks': block_cases, 'split': split_cases, 'queue': queue_cases}


# ----------------------------------------------------------------------------
# Output
# ----------------------------------------------------------------------------

def beat_word(llrs):
    word = 0
    for t, value in enumerate(llrs):
        word |= (int(value) & 0x3F) << (6 * t)
    return word


def row_hex(row):
    return ''.join('%02x' % (int(v) & 0xFF) for v in row[::-1])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--case', required=True, choices=sorted(CASES))
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()

    check_segmentation()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, 'slots.txt'), 'w') as slots, \
         open(os.path.join(args.out, 'beats.hex'), 'w') as beats, \
         open(os.path.join(args.out, 'expect.hex'), 'w') as expect:
        for kind, reason, a_bits, qm, data_syms, mode, drop_beat in CASES[args.case]():
            code = code_params(a_bits, qm, data_syms)
            esn0 = int(rng.integers(-512, 4096))
            ecc = int(rng.integers(0, 4)) if kind != KIND_EMPTY else 0
            slots.write(' '.join(str(v) for v in (
                kind, reason, drop_beat, code['zc'], code['kprime'], code['k'],
                code['filler'], code['ncb'], code['e'], code['data_syms'], code['qm'],
                code['bg2'], esn0 & 0xFFFF, ecc, a_bits, code['blocks'] - 1,
                code['known'], code['e_split'])) + '\n')
            if kind == KIND_EMPTY:
                continue
            # Blocks follow one another in the data symbols, block 0 first
            symbols = []
            for block in range(code['blocks']):
                view = block_code(code, block)
                block_mode = mode
                if mode == 'zero1':
                    block_mode = 'zero' if block == 1 else 'random'
                f, llrs = make_llrs(view, rng, block_mode)
                symbols.extend(llrs.reshape(-1, qm))
                for row in recover(view, f, llrs):
                    expect.write(row_hex(row) + '\n')
            assert len(symbols) == data_syms
            count = data_syms if kind == KIND_DATA else drop_beat + 1
            for symbol in symbols[:count]:
                beats.write('%06x\n' % beat_word(symbol))
    return 0


if __name__ == '__main__':
    sys.exit(main())
