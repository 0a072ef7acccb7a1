#!/usr/bin/env python3
# ============================================================================
# burst_model.py : burst generator and floating-point receiver model
# ============================================================================
"""Known sequences, constellations and the max-log demapper in floating point.

Written from the burst format and bit-mapping rules of the interface
specification, without reference to the RTL.
"""

import numpy as np

UW_LEN = 16
PILOT_PERIOD = 64
PILOT_FIRST = 60


def prbs9(seed, count):
    state = seed
    bits = []
    for _ in range(count):
        bit = ((state >> 8) ^ (state >> 4)) & 1
        bits.append(bit)
        state = ((state << 1) | bit) & 0x1FF
    return np.array(bits, dtype=int)


def qpsk_from_bits(bits):
    b = bits.reshape(-1, 2)
    return ((1 - 2 * b[:, 0]) + 1j * (1 - 2 * b[:, 1])) / np.sqrt(2)


PREAMBLE = qpsk_from_bits(prbs9(0x1FF, 256))
UW = qpsk_from_bits(prbs9(0x0A5, 32))
PILOTS = qpsk_from_bits(prbs9(0x1C3, 8))


def layout(nsym, pre, pilots):
    """Kind per burst symbol: 0 data, 1 pilot, 2 preamble, 3 unique word."""
    p_len = 32 * (pre + 1)
    d_len = nsym - p_len - UW_LEN
    kind = np.zeros(nsym, dtype=int)
    kind[:p_len] = 2
    kind[p_len + d_len:] = 3
    if pilots:
        j = np.arange(d_len)
        kind[p_len + j[(j % PILOT_PERIOD) >= PILOT_FIRST]] = 1
    return kind, p_len, d_len


def apsk_points(r1, r2):
    pts = np.zeros(16, dtype=complex)
    quad_bits = [(0, 0), (0, 1), (1, 1), (1, 0)]
    for q in range(4):
        b0, b1 = quad_bits[q]
        pts[(b0 << 3) | (b1 << 2) | 0b11] = r1 * np.exp(1j * (q + 0.5) * np.pi / 2)
        for p in range(3):
            if q % 2 == 0:
                b2b3 = [0b10, 0b00, 0b01][p]
            else:
                b2b3 = [0b01, 0b00, 0b10][p]
            angle = q * np.pi / 2 + (15 + 30 * p) * np.pi / 180
            pts[(b0 << 3) | (b1 << 2) | b2b3] = r2 * np.exp(1j * angle)
    return pts


def constellation(mod, r1=None, r2=None, odd=False):
    """Points indexed by the label value with b0 as the most significant bit."""
    if mod == 0:
        base = np.exp(1j * (3 if odd else 1) * np.pi / 4)
        return np.array([base, -base]), 1
    if mod == 1:
        return np.array([(1 + 1j), (1 - 1j), (-1 + 1j), (-1 - 1j)]) / np.sqrt(2), 2
    if mod == 2:
        pts = np.zeros(8, dtype=complex)
        for m in range(8):
            pts[m ^ (m >> 1)] = np.exp(1j * m * np.pi / 4)
        return pts, 3
    return apsk_points(r1, r2), 4


def maxlog(y, amp, nvar, pts, qm):
    """Exact max-log LLRs in nats, positive for bit 0."""
    dist = np.abs(y[:, None] - amp * pts[None, :]) ** 2 / nvar
    out = np.zeros((len(y), qm))
    labels = np.arange(len(pts))
    for b in range(qm):
        bit = (labels >> (qm - 1 - b)) & 1
        out[:, b] = np.min(dist[:, bit == 1], axis=1) - np.min(dist[:, bit == 0], axis=1)
    return out


def make_burst(rng, nsym, pre, pilots, mod, esn0_db, amp, freq, phase, pn_std,
               r1=None, r2=None, uw_flips=0):
    """Channel output per burst symbol plus the transmitted data symbols."""
    kind, p_len, d_len = layout(nsym, pre, pilots)
    tx = np.zeros(nsym, dtype=complex)
    tx[:p_len] = PREAMBLE[:p_len]
    uw = UW.copy()
    flip = rng.choice(UW_LEN, size=uw_flips, replace=False) if uw_flips else []
    for u in flip:
        uw[u] = -uw[u]
    tx[p_len + d_len:] = uw
    j = np.arange(d_len)
    pil = (kind[p_len:p_len + d_len] == 1)
    tx[p_len:p_len + d_len][pil] = PILOTS[(j[pil] % PILOT_PERIOD) - PILOT_FIRST]
    data_pos = np.nonzero(kind == 0)[0]
    qm = [1, 2, 3, 4][mod]
    bits = rng.integers(0, 2, size=(len(data_pos), qm))
    labels = np.zeros(len(data_pos), dtype=int)
    for b in range(qm):
        labels = (labels << 1) | bits[:, b]
    data = np.zeros(len(data_pos), dtype=complex)
    for n, k in enumerate(data_pos):
        pts, _ = constellation(mod, r1, r2, odd=bool(k % 2))
        data[n] = pts[labels[n]]
    tx[data_pos] = data
    k = np.arange(nsym)
    theta = phase + 2 * np.pi * freq * k + np.cumsum(rng.normal(0, pn_std, nsym))
    sigma2 = 10 ** (-esn0_db / 10)
    noise = np.sqrt(sigma2 / 2) * (rng.normal(size=nsym) + 1j * rng.normal(size=nsym))
    y = amp * (tx * np.exp(1j * theta) + noise)
    yi = np.clip(np.round(y.real), -32768, 32767).astype(int)
    yq = np.clip(np.round(y.imag), -32768, 32767).astype(int)
    return dict(yi=yi, yq=yq, data=data, data_pos=data_pos, p_len=p_len, d_len=d_len,
                uw_flips=len(flip), theta=theta)
