#!/usr/bin/env python3
# ============================================================================
# float_rx.py : floating-point reference receiver
# ============================================================================

import argparse
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))
from pbd_gen import (KIND_NONE, MOD_8PSK, MOD_16APSK, MOD_PI2BPSK, MOD_QPSK, PILOT, PILOT_FIRST,  # noqa: E402
                     PILOT_PERIOD, PREAMBLE, QM, UW, UW_LEN, _load_basegraph, block_lengths, crc24a, crc24b,
                     segment)

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

SEGMENT      = 8
SEARCH_HALF  = 16
PUNCT_COLS   = 2
FILLER_LLR   = 1.0e4
OUTCOMES     = ("GOOD", "BAD", "NOT_DETECTED", "REJECTED", "DROPPED", "FLUSHED")

# Postamble refinement from a preamble Es/N0, held at 20 dB, of REFINE_GATE
# D^2 / P^3, and the accuracy bound that counts the postamble from
# REFINED_BOUND D^2 / P^3
REFINE_GATE   = 48.0
REFINED_BOUND = 192.0
GATE_ESN0_MAX = 100.0

# Loop gains without pilots: acquisition gains halved in natural frequency
# every ACQ_STEP symbols after the preamble, never below the register gains.
# 16APSK whose preamble Es/N0 is below ACQ_LATE_ESN0 starts the schedule one
# stage later per 32 preamble symbols beyond 32.
ACQ_KP        = 0x1000
ACQ_KI        = 0x0040
ACQ_STEP      = 256
ACQ_LAST      = 7
ACQ_LATE_ESN0 = 10 ** 1.3


@dataclass
class Settings:
    mf_sel: int = 3
    det_thr: list = field(default_factory=lambda: [0x4CCC, 0x4CCC, 0x4CCC, 0x4CCC])
    uw_thr: int = 4
    loop_kp: int = 0x0400
    loop_ki: int = 0x0010
    apsk_r1: int = 6506
    apsk_r2: int = 18543
    early_stop: bool = True
    max_iter: int = 20

    def iterations(self):
        return self.max_iter if self.max_iter else 32


# ----------------------------------------------------------------------------
# Scenario files
# ----------------------------------------------------------------------------

def signed(value, bits):
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


@dataclass
class SlotFile:
    index: int
    start: int
    nsym: int
    modulation: int
    pre: int
    pilots: int
    a_bits: int
    user_tag: int
    kind: int
    esn0_db: float
    tau: float
    foff: float
    supported: int
    bg2: int
    zc: int
    e: int
    kprime: int
    filler: int
    layers: int
    group: int
    payload: list


def load_scenario(folder):
    with open(os.path.join(folder, "stream.hex")) as fh:
        words = np.array([int(w, 16) for w in fh.read().split()], dtype=np.int64)
    i_part = ((words & 0xFFF) ^ 0x800) - 0x800
    q_part = (((words >> 12) & 0xFFF) ^ 0x800) - 0x800
    samples = i_part.astype(float) + 1j * q_part.astype(float)

    with open(os.path.join(folder, "mf_coef.hex")) as fh:
        taps = [signed(int(w, 16), 16) for w in fh.read().split()]
    coef_sets = [np.array(taps[17 * s:17 * s + 17], dtype=float) / 32768.0 for s in range(4)]

    payloads = {}
    with open(os.path.join(folder, "payload.hex")) as fh:
        for line in fh:
            fields = line.split()
            if fields:
                payloads[int(fields[0], 16)] = [int(w, 16) for w in fields[1:]]

    slots = []
    with open(os.path.join(folder, "slots.hex")) as fh:
        count = int(fh.readline(), 16)
        for _ in range(count):
            f = [int(w, 16) for w in fh.readline().split()]
            slots.append(SlotFile(
                index=f[0], start=f[1], nsym=f[2], modulation=f[3], pre=f[4], pilots=f[5],
                a_bits=f[10], user_tag=f[12], kind=f[14], esn0_db=signed(f[15], 16) / 256.0,
                tau=signed(f[16], 16) / 256.0, foff=signed(f[17], 16) / 65536.0, supported=f[18],
                bg2=f[19], zc=f[20], e=f[21], kprime=f[22], filler=f[23], layers=f[24], group=f[25],
                payload=payloads.get(f[0], [])))
    return samples, coef_sets, slots


# ----------------------------------------------------------------------------
# Constellations
# ----------------------------------------------------------------------------

def constellation(modulation, settings):
    qm = QM[modulation]
    labels = np.arange(1 << qm)
    bits = (labels[:, None] >> (qm - 1 - np.arange(qm))[None, :]) & 1
    if modulation == MOD_PI2BPSK:
        points = 1.0 - 2.0 * bits[:, 0]
    elif modulation == MOD_QPSK:
        points = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
    elif modulation == MOD_8PSK:
        points = np.zeros(8, dtype=complex)
        for m in range(8):
            points[m ^ (m >> 1)] = np.exp(1j * np.pi / 4 * m)
    else:
        r1 = settings.apsk_r1 / 16384.0
        r2 = settings.apsk_r2 / 16384.0
        points = np.zeros(16, dtype=complex)
        for label, angle in zip((0b0011, 0b0111, 0b1111, 0b1011), (45, 135, 225, 315)):
            points[label] = r1 * np.exp(1j * np.radians(angle))
        outer = (0b0010, 0b0000, 0b0001, 0b0101, 0b0100, 0b0110, 0b1110, 0b1100, 0b1101, 0b1001, 0b1000, 0b1010)
        for n, label in enumerate(outer):
            points[label] = r2 * np.exp(1j * np.radians(15 + 30 * n))
    return np.asarray(points, dtype=complex), bits


def pi2_rotation(k):
    return np.exp(1j * np.pi / 4 * (1 + 2 * (k % 2)))


# ----------------------------------------------------------------------------
# Burst layout
# ----------------------------------------------------------------------------

def layout(slot):
    """Known symbols (zero at data positions), data positions, known blocks and P."""
    preamble = 32 * (slot.pre + 1)
    known = np.zeros(slot.nsym, dtype=complex)
    known[:preamble] = PREAMBLE[:preamble]
    known[slot.nsym - UW_LEN:] = UW
    region = slot.nsym - preamble - UW_LEN
    blocks = [(k, k + SEGMENT) for k in range(0, preamble, SEGMENT)]
    data = []
    pilot_start = None
    for j in range(region):
        k = preamble + j
        if slot.pilots and j % PILOT_PERIOD >= PILOT_FIRST:
            known[k] = PILOT[j % PILOT_PERIOD - PILOT_FIRST]
            if pilot_start is None:
                pilot_start = k
        else:
            data.append(k)
            if pilot_start is not None:
                blocks.append((pilot_start, k))
                pilot_start = None
    if pilot_start is not None:
        blocks.append((pilot_start, preamble + region))
    blocks.append((slot.nsym - UW_LEN, slot.nsym))
    return known, np.array(data, dtype=np.int64), blocks, preamble


# ----------------------------------------------------------------------------
# Front end
# ----------------------------------------------------------------------------

def matched_filter(samples, unique_taps):
    taps = np.concatenate([unique_taps, unique_taps[-2::-1]])
    return np.convolve(samples, taps, mode="same")


# Cubic Farrow interpolator in u = mu - 1/2. Power m weighs the inner samples
# (x0, x1) and the outer ones (xm, x2) of the window, summed for even m and
# differenced for odd m, by the constants below in 1/32.
FARROW_INNER = (18, 35, -11, -21)
FARROW_OUTER = (-3, -2, 12, 8)


def interpolator_weights(mu):
    """Sample offsets and Farrow weights of each fractional position mu."""
    u = np.asarray(mu, dtype=float) - 0.5
    weights = np.zeros(u.shape + (4,))
    for power, (inner, outer) in enumerate(zip(FARROW_INNER, FARROW_OUTER)):
        sign = 1.0 if power % 2 == 0 else -1.0
        row = np.array([sign * outer, sign * inner, inner, outer]) / 32.0
        weights += (u ** power)[..., None] * row
    return np.arange(-1, 3), weights


def interpolate(y, times):
    """Interpolation of y at fractional sample positions."""
    base = np.floor(times).astype(np.int64)
    offsets, weights = interpolator_weights(times - base)
    base = np.clip(base, -offsets[0], len(y) - 1 - offsets[-1])
    return np.sum(weights * y[base[:, None] + offsets[None, :]], axis=1)


def interpolate_sinc(y, times, half=8):
    """Windowed-sinc interpolation, for the timing search only."""
    base = np.floor(times).astype(np.int64)
    mu = times - base
    taps = np.arange(-half + 1, half + 1)
    distance = taps[None, :] - mu[:, None]
    weights = np.sinc(distance) * (0.5 + 0.5 * np.cos(np.pi * distance / half))
    index = np.clip(base[:, None] + taps[None, :], 0, len(y) - 1)
    return np.sum(weights * y[index], axis=1)


@dataclass
class Detection:
    found: bool
    hyp: int
    peak: float
    second: float
    coarse_freq: float


def detect(y, start, preamble_len, threshold):
    hyps = np.arange(-SEARCH_HALF, SEARCH_HALF + 1)
    k = np.arange(preamble_len)
    window = y[start + hyps[:, None] + 2 * k[None, :]]
    products = window * np.conj(PREAMBLE[:preamble_len])[None, :]
    segments = products.reshape(len(hyps), preamble_len // SEGMENT, SEGMENT).sum(axis=2)
    corr = np.sum(segments[:, 1:] * np.conj(segments[:, :-1]), axis=1)
    energy = np.sum(np.abs(window) ** 2, axis=1)
    metric = np.where(energy > 0, np.abs(corr) / (8 * np.maximum(energy, 1e-30)), 0.0)
    best = int(np.argmax(metric))
    far = np.abs(hyps - hyps[best]) >= 4
    second = float(np.max(metric[far])) if np.any(far) else 0.0
    found = metric[best] >= threshold and abs(corr[best]) > 0 and energy[best] > 0
    coarse = float(np.angle(corr[best]) / (2 * np.pi * SEGMENT))
    return Detection(bool(found), int(hyps[best]), float(metric[best]), second, coarse)


def timing_metric(y, origin, offsets, known, blocks):
    values = []
    for offset in offsets:
        total = 0.0
        for lo, hi in blocks:
            z = interpolate_sinc(y, origin + offset + 2.0 * np.arange(lo, hi)) * np.conj(known[lo:hi])
            total += np.abs(np.sum(z)) ** 2
        values.append(total)
    return np.array(values)


def fine_timing(y, origin, known, blocks):
    """Fractional timing in samples from the preamble segments and the postamble.

    The search interpolates with a long windowed sinc, because the cubic
    interpolator droops near the band edge at two samples per symbol and would
    pull the estimate towards the sample grid.
    """
    offsets = np.arange(-8, 9) / 8.0
    values = timing_metric(y, origin, offsets, known, blocks)
    best = int(np.clip(np.argmax(values), 1, len(offsets) - 2))
    left, mid, right = values[best - 1:best + 2]
    denom = left - 2 * mid + right
    step = 0.5 * (left - right) / denom if denom < 0 else 0.0
    return offsets[best] + np.clip(step, -1, 1) / 8.0


def tone_search(z, k, centre, span, points=64):
    grid = centre + np.linspace(-span, span, points)
    values = np.abs(np.exp(-2j * np.pi * grid[:, None] * k[None, :]) @ z)
    best = int(np.clip(np.argmax(values), 1, points - 2))
    left, mid, right = values[best - 1:best + 2]
    denom = left - 2 * mid + right
    step = 0.5 * (left - right) / denom if denom < 0 else 0.0
    return grid[best] + np.clip(step, -1, 1) * (grid[1] - grid[0])


def block_esn0(r, known, blocks):
    """Data-aided Es and noise variance, signal power taken block by block."""
    power = 0.0
    noise = 0.0
    count = 0
    dof = 0
    used = 0
    for lo, hi in blocks:
        length = hi - lo
        if length < 2:
            continue
        z = r[lo:hi] * np.conj(known[lo:hi])
        mean = np.mean(z)
        used += 1
        residual = np.sum(np.abs(z - mean) ** 2)
        noise += residual
        dof += length - 1
        power += length * np.abs(mean) ** 2
        count += length
    nvar = noise / max(dof, 1)
    es = (power - nvar * used) / max(count, 1)
    return es, nvar


# ----------------------------------------------------------------------------
# Demodulation of one burst
# ----------------------------------------------------------------------------

@dataclass
class Demod:
    detection: Detection
    llr: np.ndarray = None
    esn0_db: float = float("nan")
    timing: float = 0.0
    freq: float = 0.0
    uw_errors: int = 0
    symbols: np.ndarray = None


def demodulate(y, slot, settings):
    known, data, blocks, preamble_len = layout(slot)
    threshold = settings.det_thr[slot.pre] / 65536.0
    det = detect(y, slot.start, preamble_len, threshold)
    result = Demod(det)
    if not det.found:
        return result

    # timing from preamble and postamble
    origin = slot.start + det.hyp
    uw_blocks = [(slot.nsym - UW_LEN, slot.nsym - SEGMENT), (slot.nsym - SEGMENT, slot.nsym)]
    offset = fine_timing(y, origin, known, blocks[:preamble_len // SEGMENT] + uw_blocks)
    k_all = np.arange(slot.nsym)
    r = interpolate(y, origin + offset + 2.0 * k_all)
    result.timing = (det.hyp + offset) / 2.0

    # frequency and phase from the whole preamble
    k_pre = np.arange(preamble_len)
    z_pre = r[:preamble_len] * np.conj(known[:preamble_len])
    freq = tone_search(z_pre, k_pre, det.coarse_freq, 1.0 / (2 * SEGMENT))
    freq = tone_search(z_pre, k_pre, freq, 2.0 / preamble_len)
    es, nvar = block_esn0(r, known, blocks[:preamble_len // SEGMENT])
    snr = max(es / max(nvar, 1e-30), 1e-3)
    centre_pre = (preamble_len - 1) / 2.0
    phase_pre = np.angle(np.sum(z_pre * np.exp(-2j * np.pi * freq * (k_pre - centre_pre))))

    # postamble refinement only while the branch stays unambiguous, judged
    # on the preamble Es/N0 after derotation by the preamble frequency
    turned = r[:preamble_len] * np.exp(-2j * np.pi * freq * k_pre)
    es_gate, nvar_gate = block_esn0(turned, known, blocks[:preamble_len // SEGMENT])
    snr_gate = max(es_gate / max(nvar_gate, 1e-30), 1e-3)
    span = slot.nsym - UW_LEN / 2.0 - 0.5 - centre_pre
    if min(snr_gate, GATE_ESN0_MAX) >= REFINE_GATE * span ** 2 / preamble_len ** 3:
        k_uw = np.arange(slot.nsym - UW_LEN, slot.nsym)
        z_uw = r[k_uw] * np.conj(known[k_uw])
        centre_uw = k_uw.mean()
        phase_uw = np.angle(np.sum(z_uw * np.exp(-2j * np.pi * freq * (k_uw - centre_uw))))
        predicted = phase_pre + 2 * np.pi * freq * span
        freq += np.angle(np.exp(1j * (phase_uw - predicted))) / (2 * np.pi * span)
    result.freq = freq
    r = r * np.exp(-1j * (2 * np.pi * freq * (k_all - centre_pre) + phase_pre))

    # chained known-block phases, interpolated over the data
    theta = np.zeros(slot.nsym)
    if slot.pilots:
        anchors = [(centre_pre, 0.0)]
        for lo, hi in blocks[preamble_len // SEGMENT:]:
            centre = (lo + hi - 1) / 2.0
            measured = np.angle(np.sum(r[lo:hi] * np.conj(known[lo:hi])))
            last_centre, last_phase = anchors[-1]
            slope = 0.0
            if len(anchors) >= 3:
                slope = (last_phase - anchors[-3][1]) / (last_centre - anchors[-3][0])
            predicted = last_phase + slope * (centre - last_centre)
            anchors.append((centre, predicted + np.angle(np.exp(1j * (measured - predicted)))))
        xs = np.array([a[0] for a in anchors])
        ys = np.array([a[1] for a in anchors])
        theta = np.interp(k_all, xs, ys)
    r = r * np.exp(-1j * theta)

    # amplitude and noise variance
    es, nvar = block_esn0(r, known, blocks)
    result.esn0_db = 10 * np.log10(es / nvar) if es > 0 and nvar > 0 else -20.0
    amplitude = np.sqrt(max(es, 1e-12))
    r = r / amplitude
    nvar_norm = nvar / max(es, 1e-12)

    # decision-directed second-order loop
    points, bits = constellation(slot.modulation, settings)
    kp = settings.loop_kp / 65536.0
    ki = settings.loop_ki / 65536.0
    is_data = np.zeros(slot.nsym, dtype=bool)
    is_data[data] = True
    psi = 0.0
    nu = 0.0
    out = np.zeros(slot.nsym, dtype=complex)
    acq_first = slot.pre if slot.modulation == MOD_16APSK and snr < ACQ_LATE_ESN0 else 0
    for k in range(preamble_len, slot.nsym):
        if not slot.pilots:
            stage = min(acq_first + (k - preamble_len) // ACQ_STEP, ACQ_LAST)
            kp = max(settings.loop_kp, ACQ_KP >> stage) / 65536.0
            ki = max(settings.loop_ki, ACQ_KI >> (2 * stage)) / 65536.0
        x = r[k] * np.exp(-1j * psi)
        out[k] = x
        if is_data[k]:
            if slot.modulation == MOD_PI2BPSK:
                rot = pi2_rotation(k)
                decision = points[np.argmin(np.abs(x * np.conj(rot) - points))] * rot
            else:
                decision = points[np.argmin(np.abs(x - points))]
        else:
            decision = known[k]
        error = np.imag(x * np.conj(decision)) / max(np.abs(decision) ** 2, 1e-6)
        nu += ki * error
        psi += kp * error + nu

    result.symbols = out
    uw_hard = out[slot.nsym - UW_LEN:]
    sent = known[slot.nsym - UW_LEN:]
    result.uw_errors = int(np.sum((np.sign(uw_hard.real) != np.sign(sent.real)) |
                                  (np.sign(uw_hard.imag) != np.sign(sent.imag))))

    # max-log LLRs, positive for bit 0
    x = out[data]
    if slot.modulation == MOD_PI2BPSK:
        x = x * np.conj(pi2_rotation(data))
    dist = np.abs(x[:, None] - points[None, :]) ** 2
    qm = QM[slot.modulation]
    llr = np.zeros((len(data), qm))
    for t in range(qm):
        zero = dist[:, bits[:, t] == 0].min(axis=1)
        one = dist[:, bits[:, t] == 1].min(axis=1)
        llr[:, t] = (one - zero) / nvar_norm
    result.llr = llr.ravel()
    return result


# ----------------------------------------------------------------------------
# Rate recovery
# ----------------------------------------------------------------------------

def code_blocks(slot, data_count):
    """Known bits of block 0 and E_r of every block, from A, G and the base graph."""
    qm = QM[slot.modulation]
    blocks, kprime, known = segment(slot.a_bits + 24, slot.bg2)
    e_blocks, _ = block_lengths(qm * data_count, qm, blocks)
    if kprime != slot.kprime or e_blocks[0] != slot.e:
        raise ValueError("slot {}: K' {} and E_0 {} of the plan, {} and {} from the segmentation".format(
            slot.index, slot.kprime, slot.e, kprime, e_blocks[0]))
    return known, e_blocks


def recover(llr, slot, e_len, known=0):
    z = slot.zc
    qm = QM[slot.modulation]
    columns = 52 if slot.bg2 else 68
    k = (10 if slot.bg2 else 22) * z
    ncb = (50 if slot.bg2 else 66) * z
    e = llr.reshape(e_len // qm, qm).T.ravel()
    filler = np.arange(slot.kprime - 2 * z, k - 2 * z)
    valid = np.setdiff1d(np.arange(ncb), filler)
    d = np.zeros(ncb)
    positions = valid[np.arange(e_len) % len(valid)]
    np.add.at(d, positions, e)
    d[filler] = FILLER_LLR
    app = np.concatenate([np.zeros(PUNCT_COLS * z), d, np.zeros((columns - PUNCT_COLS) * z - ncb)])

    # known bits of block 0 sit in the punctured columns
    app[:known] = FILLER_LLR
    return app


# ----------------------------------------------------------------------------
# Layered normalized min-sum decoder
# ----------------------------------------------------------------------------

ILS_OF = {}
for _set, _sizes in enumerate(((2, 4, 8, 16, 32, 64, 128), (3, 6, 12, 24, 48, 96), (5, 10, 20, 40, 80),
                               (7, 14, 28, 56, 112), (9, 18, 36, 72), (11, 22, 44, 88),
                               (13, 26, 52, 104), (15, 30, 60, 120))):
    for _z in _sizes:
        ILS_OF[_z] = _set

_GRAPHS = {}


def layer_indices(bg2, z, layers):
    key = (bg2, z, layers)
    if key not in _GRAPHS:
        bm = _load_basegraph(ILS_OF[z], 2 if bg2 else 1)
        lanes = np.arange(z)
        rows = []
        for row in range(layers):
            index = [c * z + (lanes + int(bm[row, c]) % z) % z for c in range(bm.shape[1]) if bm[row, c] >= 0]
            rows.append(np.array(index))
        _GRAPHS[key] = rows
    return _GRAPHS[key]


def decode(app, bg2, z, layers, settings, alpha=0.75):
    """app is (codewords, columns * z). Returns hard bits, syndrome flags, iterations."""
    rows = layer_indices(bg2, z, layers)
    app = app.copy()
    count = app.shape[0]
    messages = [np.zeros((count, len(r), z)) for r in rows]
    iterations = np.full(count, settings.iterations())
    active = np.arange(count)
    for iteration in range(1, settings.iterations() + 1):
        for row, index in enumerate(rows):
            q = app[active][:, index] - messages[row][active]
            sign = np.where(q < 0, -1.0, 1.0)
            magnitude = np.abs(q)
            order = np.argsort(magnitude, axis=1)
            first = np.take_along_axis(magnitude, order[:, :1], axis=1)
            second = np.take_along_axis(magnitude, order[:, 1:2], axis=1)
            is_first = np.zeros_like(magnitude, dtype=bool)
            np.put_along_axis(is_first, order[:, :1], True, axis=1)
            total_sign = np.prod(sign, axis=1, keepdims=True)
            new = alpha * total_sign * sign * np.where(is_first, second, first)
            messages[row][active] = new
            block = app[active]
            block[:, index] = q + new
            app[active] = block
        hard = (app[active] < 0).astype(np.int64)
        ok = np.ones(len(active), dtype=bool)
        for index in rows:
            ok &= ~np.any(np.sum(hard[:, index], axis=1) % 2, axis=1)
        if settings.early_stop:
            finished = active[ok]
            iterations[finished] = iteration
            active = active[~ok]
            if len(active) == 0:
                break
    hard = (app < 0).astype(np.int64)
    syndrome = np.ones(count, dtype=bool)
    for index in rows:
        syndrome &= ~np.any(np.sum(hard[:, index], axis=1) % 2, axis=1)
    return hard, syndrome, iterations


# ----------------------------------------------------------------------------
# Measurement accuracy bounds
# ----------------------------------------------------------------------------

ACCURACY_SIGMAS = 5.0
ROLL_OFFS       = (0.05, 0.1, 0.2, 0.35)

# Limit of the esn0 bound and Es/N0 of the interpolation error per set, in dB
ESN0_LIMIT_DB   = (15.0, 15.0, 15.0, 15.0)
ESN0_FLOOR_DB   = (30.0, 30.0, 30.0, 30.0)


def known_indices(nsym, preamble, postamble):
    k = np.arange(preamble)
    return np.concatenate([k, np.arange(nsym - UW_LEN, nsym)]) if postamble else k


def walk_slope_var(k, nsym, walk_var):
    """Variance of the least-squares phase slope over indices k under a phase random walk."""
    if walk_var == 0.0:
        return 0.0
    weights = np.zeros(nsym)
    weights[k] = (k - k.mean()) / np.sum((k - k.mean()) ** 2)
    tail = np.cumsum(weights[::-1])[::-1][1:]
    return walk_var * float(np.sum(tail ** 2))


def accuracy_limits(slot, mf_sel=3, phase_noise=0.0):
    """Allowed errors of freq (Q0.16), timing (1/256 symbol), drift (2^-22) and esn0 (Q7.8) in LSB."""
    rho = 10 ** (slot.esn0_db / 10.0)
    preamble = 32 * (slot.pre + 1)
    alpha = ROLL_OFFS[mf_sel]
    xi = 1.0 / 12.0 + alpha ** 2 * (0.25 - 2.0 / np.pi ** 2)
    distance = slot.nsym - preamble / 2.0 - 8.0
    reach = distance ** 2 / preamble ** 3
    refined = rho >= REFINED_BOUND * reach and REFINE_GATE * reach <= GATE_ESN0_MAX

    k = known_indices(slot.nsym, preamble, refined)
    spread = np.sum((k - k.mean()) ** 2)
    freq_var = 1.0 / (8 * np.pi ** 2 * rho * spread) + \
        walk_slope_var(k, slot.nsym, 2.0 * phase_noise ** 2) / (4 * np.pi ** 2)

    k = known_indices(slot.nsym, preamble, True)
    spread = np.sum((k - k.mean()) ** 2)
    timing_var = (1.0 / len(k) + k.mean() ** 2 / spread) / (8 * np.pi ** 2 * xi * rho)
    drift_var = 1.0 / (8 * np.pi ** 2 * xi * rho * spread)

    known = preamble + UW_LEN + (4 * ((slot.nsym - preamble - UW_LEN) // PILOT_PERIOD) if slot.pilots else 0)
    esn0_sigma = 10.0 / np.log(10.0) * np.sqrt((1.0 + 2.0 / rho) / known)
    scale = ACCURACY_SIGMAS
    return dict(freq=scale * np.sqrt(freq_var) * 65536 + 1, timing=scale * np.sqrt(timing_var) * 256 + 1,
                drift=scale * np.sqrt(drift_var) * 2 ** 22 + 1, esn0=scale * esn0_sigma * 256 + 1)


def load_channel(folder):
    """Phase noise per sample of every slot index, zero where the file is absent."""
    path = os.path.join(folder, "channel.hex")
    noise = {}
    if os.path.exists(path):
        with open(path) as fh:
            count = int(fh.readline(), 16)
            for _ in range(count):
                f = [int(w, 16) for w in fh.readline().split()]
                noise[f[0]] = f[2] * 1e-6
    return noise


def accuracy_errors(result, mf_sel=3, phase_noise=0.0):
    """Fields of one detected burst outside the bounds, as (field, error, limit) in LSB."""
    slot = result.slot
    limits = accuracy_limits(slot, mf_sel, phase_noise)
    errors = dict(freq=(result.freq - slot.foff) * 65536, timing=(result.timing - slot.tau) * 256,
                  esn0=(result.esn0_db - slot.esn0_db) * 256)

    # Above the limit the report may fall to the Es/N0 seen through the
    # interpolation error
    if slot.esn0_db > ESN0_LIMIT_DB[mf_sel]:
        rho = 10 ** (slot.esn0_db / 10.0)
        rho_i = 10 ** (ESN0_FLOOR_DB[mf_sel] / 10.0)
        low_db = 10 * np.log10(rho * rho_i / (rho + rho_i))
        errors["esn0"] = max(result.esn0_db - slot.esn0_db, min(result.esn0_db - low_db, 0.0)) * 256
    return [(name, value, limits[name]) for name, value in errors.items() if abs(value) > limits[name]]


# ----------------------------------------------------------------------------
# Burst outcomes
# ----------------------------------------------------------------------------

def payload_bits(words, count):
    bits = []
    for word in words:
        for byte in range(8):
            octet = (word >> (8 * byte)) & 0xFF
            bits.extend((octet >> (7 - b)) & 1 for b in range(8))
    return np.array(bits[:count], dtype=np.int64)


@dataclass
class Outcome:
    slot: SlotFile
    outcome: str
    esn0_db: float = float("nan")
    iterations: int = 0
    peak: float = 0.0
    timing: float = 0.0
    freq: float = 0.0
    uw_errors: int = 0
    payload_match: bool = False
    bit_errors: int = -1
    blocks: int = 1
    blocks_failed: int = 0


@dataclass
class BlockResult:
    hard: np.ndarray
    syndrome: bool
    iterations: int


def judge(result, known, decoded):
    """Outcome of a decoded burst from its code blocks (interface specification, section 6.6)."""
    slot = result.slot
    kprime = slot.kprime
    if len(decoded) == 1:
        c = decoded[0].hard[:kprime]
        payload = c[:slot.a_bits]
        crc_ok = not np.any(crc24a(payload) != c[slot.a_bits:])
        syndrome_ok = decoded[0].syndrome
        failed = int(not (syndrome_ok and crc_ok))
    else:
        parts = []
        failed = 0
        crc_ok = True
        for r, block in enumerate(decoded):
            c = block.hard[:kprime]
            block_crc = not np.any(crc24b(c[:kprime - 24]) != c[kprime - 24:])
            crc_ok &= block_crc
            failed += not (block.syndrome and block_crc)
            parts.append(c[(known if r == 0 else 0):kprime - 24])
        u = np.concatenate(parts)
        payload = u[:slot.a_bits]
        crc_ok &= not np.any(crc24a(payload) != u[slot.a_bits:])
        syndrome_ok = all(block.syndrome for block in decoded)
    result.outcome = "GOOD" if syndrome_ok and crc_ok else "BAD"
    result.iterations = max(block.iterations for block in decoded)
    result.blocks = len(decoded)
    result.blocks_failed = failed
    sent = payload_bits(slot.payload, slot.a_bits)
    result.bit_errors = int(np.sum(payload != sent))
    result.payload_match = result.bit_errors == 0


def run_scenario(folder, settings, tags=None):
    samples, coef_sets, slots = load_scenario(folder)
    y = matched_filter(samples, coef_sets[settings.mf_sel])
    outcomes = []
    pending = {}
    decoded = {}
    for slot in slots:
        if tags is not None and slot.user_tag not in tags:
            continue
        if slot.kind == KIND_NONE or not slot.supported:
            continue
        demod = demodulate(y, slot, settings)
        result = Outcome(slot, "NOT_DETECTED", peak=demod.detection.peak)
        if demod.detection.found:
            result.esn0_db = demod.esn0_db
            result.timing = demod.timing
            result.freq = demod.freq
            result.uw_errors = demod.uw_errors
            known, e_blocks = code_blocks(slot, len(demod.llr) // QM[slot.modulation])
            decoded[slot.index] = (result, known, [None] * len(e_blocks))

            # block r takes the next E_r LLRs of the burst
            key = (slot.bg2, slot.zc, slot.layers)
            first = 0
            for r, e_len in enumerate(e_blocks):
                app = recover(demod.llr[first:first + e_len], slot, e_len, known if r == 0 else 0)
                pending.setdefault(key, []).append((slot.index, r, app))
                first += e_len
        outcomes.append(result)

    for (bg2, z, layers), items in pending.items():
        for first in range(0, len(items), 64):
            chunk = items[first:first + 64]
            hard, syndrome, iterations = decode(np.array([a for _, _, a in chunk]), bg2, z, layers, settings)
            for n, (index, r, _) in enumerate(chunk):
                decoded[index][2][r] = BlockResult(hard[n], bool(syndrome[n]), int(iterations[n]))
    for result, known, blocks in decoded.values():
        judge(result, known, blocks)
    return outcomes


def format_outcome(result):
    slot = result.slot
    return ("FLOAT tag {} group {} kind {} esn0_set {:.2f} outcome {} esn0 {:.2f} iter {} peak {:.4f} "
            "timing {:.3f} freq {:.6f} uw {} bit_errors {} match {}").format(
                slot.user_tag, slot.group, slot.kind, slot.esn0_db, result.outcome, result.esn0_db,
                result.iterations, result.peak, result.timing, result.freq, result.uw_errors,
                result.bit_errors, int(result.payload_match)) + (
                    " blocks {} failed {}".format(result.blocks, result.blocks_failed) if result.blocks > 1 else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="generated scenario folder")
    parser.add_argument("--det-thr", type=lambda v: int(v, 0), nargs=4, help="Q0.16 thresholds for P = 32 to 128")
    parser.add_argument("--max-iter", type=int, default=20)
    parser.add_argument("--no-early-stop", action="store_true")
    parser.add_argument("--mf-sel", type=int, default=3)
    parser.add_argument("--loop-gain", type=lambda v: int(v, 0), nargs=2, metavar=("KP", "KI"),
                        help="Q0.16 proportional and integral gains")
    parser.add_argument("--accuracy", action="store_true", help="check measurements against the accuracy bounds")
    args = parser.parse_args()
    settings = Settings(mf_sel=args.mf_sel, max_iter=args.max_iter, early_stop=not args.no_early_stop)
    if args.det_thr:
        settings.det_thr = list(args.det_thr)
    if args.loop_gain:
        settings.loop_kp, settings.loop_ki = args.loop_gain
    outcomes = run_scenario(args.folder, settings)
    counts = {name: 0 for name in OUTCOMES}
    noise = load_channel(args.folder)
    checked = 0
    outside = 0
    for result in outcomes:
        print(format_outcome(result))
        counts[result.outcome] += 1
        if args.accuracy and result.outcome != "NOT_DETECTED" and result.slot.esn0_db >= 0:
            checked += 1
            errors = accuracy_errors(result, settings.mf_sel, noise.get(result.slot.index, 0.0))
            outside += bool(errors)
            for name, value, limit in errors:
                print("FLOAT accuracy tag {} {} off by {:.1f} LSB, {:.1f} allowed".format(
                    result.slot.user_tag, name, value, limit))
    print("FLOAT summary " + " ".join("{} {}".format(k, v) for k, v in counts.items()))
    if args.accuracy:
        print("FLOAT accuracy {} bursts checked, {} outside the bounds".format(checked, outside))


if __name__ == "__main__":
    main()
