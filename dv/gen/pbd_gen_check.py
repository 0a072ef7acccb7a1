#!/usr/bin/env python3
# ============================================================================
# pbd_gen_check.py : generator self-check of code-block segmentation
# ============================================================================

import os
import sys

import numpy as np
from py3gpp.nrLDPCEncode import _check_cw, _encode_thangaraj

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from pbd_gen import (LIFT_SETS, MOD_16APSK, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, PILOT_FIRST,  # noqa: E402
                     PILOT_PERIOD, ZC_MAX, Slot, _load_basegraph, burst_symbols, code_params, crc24a,
                     crc24b, encode_slot, map_symbols, syndrome_ok)

# ----------------------------------------------------------------------------
# Hand-worked parameters
# ----------------------------------------------------------------------------

# Each row was worked by hand from the segmentation rules of the interface
# specification, not from the generator. Inputs are N, P code, pilots,
# modulation, A and PAY_SLOT. G is the data symbols times Qm, B = A + 24.
#
#   B = 1,281: 920 data symbols, G = 3,680. 100 A = 125,700 <= 67 G =
#     246,560, so base graph 2 and Kcb = 1,280. C = ceil(1281 / 1256) = 2,
#     K' = ceil(1329 / 2) = 665, known = 1330 - 1329 = 1. Kb = 10, Zc = 72
#     (10 Zc >= 665), F = 720 - 665 = 55. 920 / 2 = 460 symbols each.
#     cols = 2 + ceil(1895 / 72) = 29, layers 19.
#   B = 1,392: 953 symbols of data region with 56 pilots, 897 data symbols,
#     G = 2,691, base graph 2 (136,800 <= 180,297). C = 2, K' = 1440 / 2 =
#     720, known 0, Zc = 72, F = 0. 897 = 2 x 448 + 1, so block 0 gets 448
#     symbols and block 1 gets 449. cols = 2 + ceil(1347 / 72) = 21, layers 11.
#   B = 2,513 (base graph 2): G = 4,084 (248,900 <= 273,628). C = 3 (2 x 1256
#     = 2512 < 2513), K' = ceil(2585 / 3) = 862, known = 2586 - 2585 = 1.
#     Zc = 88 (10 Zc >= 862), F = 18. 1021 = 3 x 340 + 1, split at block 2.
#     cols = 2 + ceil(1382 / 88) = 18, layers 8.
#   B = 2,513 (base graph 1): G = 3,600 (248,900 > 241,200). B <= 2,816, so
#     C = 1 and K' = B with no CRC24B. Zc = 120 (22 Zc >= 2513), F = 127.
#     cols = 2 + ceil(3727 / 120) = 34, layers 12.
#   B = 5,025: G = 6,480, base graph 1 (500,100 > 434,160). C = ceil(5025 /
#     2792) = 2, K' = ceil(5073 / 2) = 2537, known 1. Zc = 120, F = 103.
#     810 symbols each. cols = 2 + ceil(3343 / 120) = 30, layers 8. The
#     payload takes 626 bytes, so it needs the 1,024-byte slot.
#   B = 10,824: G = 16,192, base graph 2 (1,080,000 <= 1,084,864). C =
#     ceil(10824 / 1256) = 9, K' = ceil(11040 / 9) = 1227, known = 11043 -
#     11040 = 3, a B + 24 C that is not a multiple of C. Zc = 128, F = 53.
#     4048 = 9 x 449 + 7, so blocks 0 and 1 get 449 symbols and blocks 2 to 8
#     get 450. cols = 2 + ceil(1853 / 128) = 17, layers 7. 1,350 bytes.
#   B = 3,024: G = 3,000, base graph 1, C = 2, K' = 1536 > E_r = 1500, so
#     unsupported.
HAND = [
    # nsym  pre pilots modulation   A      slot  supported bg2 C  K'    known kb  zc   F    E_r                         layers
    (1000,  1,  0,     MOD_16APSK,  1257,  0,    1,        1,  2, 665,  1,    10, 72,  55,  [1840, 1840],               19),
    (1001,  0,  1,     MOD_8PSK,    1368,  0,    1,        1,  2, 720,  0,    10, 72,  0,   [1344, 1347],               11),
    (1101,  1,  0,     MOD_16APSK,  2489,  0,    1,        1,  3, 862,  1,    10, 88,  18,  [1360, 1360, 1364],         8),
    (1880,  1,  0,     MOD_QPSK,    2489,  0,    1,        0,  1, 2513, 0,    22, 120, 127, [3600],                     12),
    (1700,  1,  0,     MOD_16APSK,  5001,  1,    1,        0,  2, 2537, 1,    22, 120, 103, [3240, 3240],               8),
    (1700,  1,  0,     MOD_16APSK,  5001,  0,    0,        0,  0, 0,    0,    0,  0,   0,   [],                         0),
    (1700,  1,  0,     MOD_16APSK,  5001,  3,    0,        0,  0, 0,    0,    0,  0,   0,   [],                         0),
    (4096,  0,  0,     MOD_16APSK,  10800, 2,    1,        1,  9, 1227, 3,    10, 128, 53,  [1796] * 2 + [1800] * 7,    7),
    (1580,  1,  0,     MOD_QPSK,    3000,  0,    0,        0,  2, 1536, 0,    0,  0,   0,   [1500, 1500],               0),
]

# Round trips, one or more per constellation, with block boundaries next to
# and inside pilot blocks
ROUND_TRIPS = [
    (1000, 1, 0, MOD_16APSK, 1257, 0),
    (1001, 0, 1, MOD_8PSK, 1368, 0),
    (1101, 1, 0, MOD_16APSK, 2489, 0),
    (4096, 0, 0, MOD_16APSK, 10800, 2),
    (1700, 1, 0, MOD_16APSK, 5001, 1),
    (4096, 3, 1, MOD_QPSK, 2800, 0),
    (4096, 0, 1, MOD_PI2BPSK, 1300, 0),
    (1880, 1, 0, MOD_QPSK, 2489, 0),
]

errors = []


def check(condition, message):
    print("{} {}".format("ok  " if condition else "FAIL", message))
    if not condition:
        errors.append(message)


def check_table():
    for row in HAND:
        nsym, pre, pilots, modulation, a_bits, pay_slot = row[:6]
        supported, bg2, blocks, kprime, known, kb, zc, filler, e_blocks, layers = row[6:]
        par = code_params(Slot(0, nsym, modulation, pre, pilots, a_bits), pay_slot)
        name = "N {} A {} slot {}".format(nsym, a_bits, pay_slot)
        check(par["supported"] == supported, "{}: supported {}".format(name, supported))
        if not supported:
            if blocks:
                check(par["cb"] == blocks and par["kprime"] == kprime and par["e_blocks"] == e_blocks,
                      "{}: C {} K' {} E_r {} before the K' > E_r rejection".format(name, blocks, kprime, e_blocks))
            continue
        got = (par["bg2"], par["cb"], par["kprime"], par["known"], par["kb"], par["zc"], par["filler"],
               par["e_blocks"], par["layers"])
        want = (bg2, blocks, kprime, known, kb, zc, filler, e_blocks, layers)
        check(got == want, "{}: (bg2, C, K', known, Kb, Zc, F, E_r, layers) {}{}".format(
            name, want, "" if got == want else ", generator gives {}".format(got)))
        split = next((r for r, e in enumerate(e_blocks) if e != e_blocks[0]), blocks)
        check(par["e"] == e_blocks[0] and par["e_split"] == split,
              "{}: e {} and e_split {}".format(name, e_blocks[0], split))


# ----------------------------------------------------------------------------
# Parity check against py3gpp
# ----------------------------------------------------------------------------

# At every lifting size up to 128 the parity check must give py3gpp's result
# on py3gpp's code word of a random message, and fail it with one bit flipped
def check_parity():
    rng = np.random.default_rng(38212)
    differ = []
    for bg in (1, 2):
        for ils, sizes in enumerate(LIFT_SETS):
            for z in sizes:
                if z > ZC_MAX:
                    continue
                bm = _load_basegraph(ils, bg)
                msg = rng.integers(0, 2, (bm.shape[1] - bm.shape[0]) * z)
                codeword = np.array(_encode_thangaraj(bm, z, msg), dtype=np.int64) % 2
                flipped = codeword.copy()
                flipped[int(rng.integers(0, len(flipped)))] ^= 1
                if syndrome_ok(ils, bg, z, codeword) != _check_cw(bm, z, codeword) or syndrome_ok(ils, bg, z, flipped):
                    differ.append((bg, z))
    check(not differ, "LDPC parity check agrees with py3gpp's at every Zc{}".format(
        "" if not differ else ", except (base graph, Zc) {}".format(differ)))


# ----------------------------------------------------------------------------
# Ideal-channel decode
# ----------------------------------------------------------------------------

def hard_decisions(slot, par, symbols):
    qm = par["qm"]
    preamble = 32 * (slot.pre + 1)
    labels = [np.array([(label >> (qm - 1 - t)) & 1 for t in range(qm)]) for label in range(1 << qm)]
    bits = []
    for j in range(par["region"]):
        if slot.pilots and j % PILOT_PERIOD >= PILOT_FIRST:
            continue
        k = preamble + j
        points = np.array([map_symbols(label, slot.modulation, k)[0] for label in labels])
        bits.extend(labels[int(np.argmin(np.abs(points - symbols[k])))])
    return np.array(bits, dtype=np.int64)


def solve_gf2(rows, rhs):
    """Unique solution of rows x = rhs over GF(2), or None."""
    a = np.concatenate([rows, rhs[:, None]], axis=1).astype(np.uint8)
    unknowns = rows.shape[1]
    pivot_row = 0
    for col in range(unknowns):
        hits = np.nonzero(a[pivot_row:, col])[0]
        if len(hits) == 0:
            return None
        a[[pivot_row, pivot_row + hits[0]]] = a[[pivot_row + hits[0], pivot_row]]
        others = np.nonzero(a[:, col])[0]
        others = others[others != pivot_row]
        a[others] ^= a[pivot_row]
        pivot_row += 1
    if a[pivot_row:, unknowns].any():
        return None
    return a[:unknowns, unknowns]


def decode_block(f_bits, par):
    """K' message bits of one block from its hard decisions, or None. The two
    punctured columns are solved from the parity checks whose other bits
    were all received."""
    z, qm = par["zc"], par["qm"]
    e = f_bits.reshape(len(f_bits) // qm, qm).T.ravel()
    ncb, kprime, k = par["ncb"], par["kprime"], par["k"]
    valid = [p for p in range(ncb) if p < kprime - 2 * z or p >= k - 2 * z]
    cw = np.full(ncb + 2 * z, -1, dtype=np.int64)
    cw[kprime:k] = 0
    for j, bit in enumerate(e):
        position = 2 * z + valid[j % len(valid)]
        if cw[position] >= 0 and cw[position] != bit:
            return None
        cw[position] = bit

    bm = _load_basegraph(par["ils"], 2 if par["bg2"] else 1)
    rows, rhs = [], []
    for r in range(bm.shape[0]):
        cols = [c for c in range(bm.shape[1]) if bm[r, c] >= 0]
        if any(c >= 2 and (cw[c * z:(c + 1) * z] < 0).any() for c in cols):
            continue
        for i in range(z):
            row = np.zeros(2 * z, dtype=np.uint8)
            parity = 0
            for c in cols:
                position = c * z + (i + int(bm[r, c])) % z
                if c < 2:
                    row[position] ^= 1
                else:
                    parity ^= int(cw[position])
            rows.append(row)
            rhs.append(parity)
    if not rows:
        return None
    punctured = solve_gf2(np.array(rows), np.array(rhs, dtype=np.uint8))
    if punctured is None:
        return None
    cw[:2 * z] = punctured
    return cw[:kprime]


def round_trip(nsym, pre, pilots, modulation, a_bits, pay_slot, fail_block=-1):
    slot = Slot(0, nsym, modulation, pre, pilots, a_bits, fail_block=fail_block)
    par = code_params(slot, pay_slot)
    name = "round trip N {} {} A {} C {}".format(nsym, ("pi/2-BPSK", "QPSK", "8PSK", "16APSK")[modulation],
                                                  a_bits, par["cb"])
    if not par["supported"]:
        check(False, "{}: entry unsupported".format(name))
        return []
    rng = np.random.default_rng(a_bits + 7 * nsym)
    payload, f_all, _ = encode_slot(slot, par, rng, True)
    bits = hard_decisions(slot, par, burst_symbols(slot, par, f_all))
    check(np.array_equal(bits, f_all), "{}: hard decisions equal the sent bits".format(name))

    failed = []
    sequence = []
    start = 0
    for r, e_len in enumerate(par["e_blocks"]):
        message = decode_block(bits[start:start + e_len], par)
        start += e_len
        if message is None:
            failed.append(r)
            continue
        if par["cb"] == 1:
            sequence.append(message)
            continue
        body = message[:par["kprime"] - 24]
        if not np.array_equal(crc24b(body), message[par["kprime"] - 24:]):
            failed.append(r)
            continue
        known = par["known"] if r == 0 else 0
        if body[:known].any():
            failed.append(r)
        sequence.append(body[known:])
    if fail_block >= 0:
        return failed
    check(not failed, "{}: every block decodes{}".format(name, "" if not failed else ", blocks {} fail".format(failed)))
    if failed:
        return failed
    sequence = np.concatenate(sequence)
    check(len(sequence) == a_bits + 24 and np.array_equal(crc24a(sequence[:a_bits]), sequence[a_bits:]),
          "{}: CRC24A over the payload".format(name))
    check(np.array_equal(sequence[:a_bits], payload), "{}: payload bits".format(name))
    return failed


def main():
    check_table()
    check_parity()
    for case in ROUND_TRIPS:
        round_trip(*case)

    # The decode must see a block sent as random bits
    failed = round_trip(1101, 1, 0, MOD_16APSK, 2489, 0, fail_block=1)
    check(failed == [1], "round trip with block 1 sent as random bits: only block 1 fails (got {})".format(failed))

    if errors:
        print("TEST FAILED {} checks".format(len(errors)))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
