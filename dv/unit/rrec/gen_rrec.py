#!/usr/bin/env python3
# ============================================================================
# gen_rrec.py : rate-recovery stimulus and expected LLR buffers
# ============================================================================
"""Writes slots.txt, beats.hex and expect.hex for one pbd_rrec test case.

The forward direction (circular buffer, filler skip, bit interleaving) comes
from py3gpp's TS 38.212 rate matcher, run on codeword indices instead of bits,
and is cross-checked against a direct NumPy implementation of sections 5.4.2.1
and 5.4.2.2. The recovered buffer is the sum of the channel LLRs of every
transmitted copy of a bit, saturated to +-127, with fillers at +127.

Saturating accumulation depends on the order of the additions when partial
sums leave the APP range. Slots with more than four copies of a bit therefore
give all copies of one bit the same sign, so every order gives the same result.
"""

import argparse
import os
import sys

import numpy as np
from py3gpp import nrRateMatchLDPC

LANES = 128
ROWS = 68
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
# Code parameters, as derived for one code block with CRC24A
# ----------------------------------------------------------------------------

def code_params(a_bits, qm, data_syms):
    e_bits = qm * data_syms
    kprime = a_bits + 24
    bg2 = (a_bits <= 292 or (a_bits <= 3824 and 100 * a_bits <= 67 * e_bits)
           or 4 * a_bits <= e_bits)
    if bg2:
        kb = 10 if kprime > 640 else 9 if kprime > 560 else 8 if kprime > 192 else 6
    else:
        kb = 22
    zc = min(z for z in LIFTING_SIZES if kb * z >= kprime)
    k = (10 if bg2 else 22) * zc
    ncb = (50 if bg2 else 66) * zc
    assert kprime <= e_bits, 'K\' above E is unsupported'
    return dict(zc=zc, kprime=kprime, k=k, filler=k - kprime, ncb=ncb,
                e=e_bits, data_syms=data_syms, qm=qm, bg2=int(bg2))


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
    app = np.zeros(ROWS * zc, dtype=np.int64)
    np.add.at(app, f + 2 * zc, llrs)
    app = np.clip(app, -APP_MAX, APP_MAX)
    app[code['kprime']:code['k']] = APP_MAX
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


CASES = {'offsets': offset_cases, 'cursor': cursor_cases, 'mix': mix_cases,
         'flush': flush_cases, 'rate': rate_cases, 'owner': owner_cases}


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
                code['bg2'], esn0 & 0xFFFF, ecc, a_bits)) + '\n')
            if kind == KIND_EMPTY:
                continue
            f, llrs = make_llrs(code, rng, mode)
            symbols = llrs.reshape(data_syms, qm)
            count = data_syms if kind == KIND_DATA else drop_beat + 1
            for symbol in symbols[:count]:
                beats.write('%06x\n' % beat_word(symbol))
            if kind == KIND_DATA:
                for row in recover(code, f, llrs):
                    expect.write(row_hex(row) + '\n')
    return 0


if __name__ == '__main__':
    sys.exit(main())
