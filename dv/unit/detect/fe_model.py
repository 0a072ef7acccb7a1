# ============================================================================
# fe_model.py : burst generator and float front-end model
# ============================================================================
"""Burst generation at two samples per symbol and a floating-point model of
the preamble search and the feedforward estimators."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl", "estim", "gen"))
import gen_estim_slope as slope  # noqa: E402

SEARCH_HALF = 16
SEGMENT_LEN = 8
UW_LEN = 16
MF_TAPS = 33
ROLL_OFF = 0.2
NOMINAL_LEVEL = 1024.0


# ----------------------------------------------------------------------------
# Known symbols
# ----------------------------------------------------------------------------

def prbs9(seed, count):
    state = seed
    bits = []
    for _ in range(count):
        bit = ((state >> 8) ^ (state >> 4)) & 1
        bits.append(bit)
        state = ((state << 1) | bit) & 0x1FF
    return np.array(bits)


def qpsk(bits):
    b = bits.reshape(-1, 2)
    return ((1 - 2 * b[:, 0]) + 1j * (1 - 2 * b[:, 1])) / np.sqrt(2)


PREAMBLE = qpsk(prbs9(0x1FF, 256))
UW = qpsk(prbs9(0x0A5, 32))


# ----------------------------------------------------------------------------
# Pulse and matched filter
# ----------------------------------------------------------------------------

def rrc(t, beta=ROLL_OFF):
    """Root-raised cosine at t symbols."""
    t = np.asarray(t, float)
    x = np.where(np.abs(t) < 1e-9, 1e-9, t)
    edge = np.abs(np.abs(x) - 1 / (4 * beta)) < 1e-7
    x = np.where(edge, x + 1e-6, x)
    return (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) \
        / (np.pi * x * (1 - (4 * beta * x) ** 2))


def mf_coefs():
    """33 taps at 2 samples per symbol, unit energy, Q1.15, from the project
    coefficient script when it is there."""
    try:
        import sys
        import os
        sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                        "..", "..", "scripts"))
        import rrc_coefs
        half = list(rrc_coefs.mf_set(rrc_coefs.ROLLOFFS.index(ROLL_OFF)))
        return np.array(half + half[-2::-1], dtype=np.int64)
    except (ImportError, AttributeError):
        h = rrc((np.arange(MF_TAPS) - MF_TAPS // 2) / 2.0)
        h = h / np.sqrt(np.sum(h ** 2))
        return np.round(h * 32768).astype(np.int64)


PULSE_NORM = np.sqrt(np.sum(rrc((np.arange(MF_TAPS) - MF_TAPS // 2) / 2.0) ** 2))


def matched_filter(raw):
    """Filtered sample n is centred on raw sample n, 14-bit result."""
    c = mf_coefs()
    half = MF_TAPS // 2
    pad = np.concatenate([np.zeros(half, complex), raw, np.zeros(half, complex)])
    ri = np.convolve(pad.real.astype(np.int64), c, mode="valid")
    rq = np.convolve(pad.imag.astype(np.int64), c, mode="valid")
    fi = np.clip((ri + (1 << 14)) >> 15, -8192, 8191)
    fq = np.clip((rq + (1 << 14)) >> 15, -8192, 8191)
    return fi + 1j * fq


# ----------------------------------------------------------------------------
# Bursts
# ----------------------------------------------------------------------------

def burst_symbols(rng, nsym, pre_len):
    data = qpsk(rng.integers(0, 2, 2 * (nsym - pre_len - UW_LEN)))
    return np.concatenate([PREAMBLE[:pre_len], data, UW[:UW_LEN]])


def add_burst(raw, rng, start, nsym, pre_len, tau, freq, phase, level=NOMINAL_LEVEL):
    """Adds a burst whose symbol k sits at sample start + 2 (k + tau)."""
    syms = burst_symbols(rng, nsym, pre_len)
    first = int(np.floor(start + 2 * tau)) - 40
    last = int(np.ceil(start + 2 * (tau + nsym))) + 40
    first = max(first, 0)
    last = min(last, raw.size)
    n = np.arange(first, last)
    t = (n - start) / 2.0
    sig = np.zeros(n.size, complex)
    for k in range(nsym):
        d = t - k - tau
        sel = np.abs(d) < 12
        sig[sel] += syms[k] * rrc(d[sel])
    sig *= level / PULSE_NORM * np.exp(1j * (phase + 2 * np.pi * freq * t))
    raw[first:last] += sig
    return syms


def quantize(raw, rng, esn0_db, level=NOMINAL_LEVEL, noise=True):
    if noise:
        sigma2 = level ** 2 / 10 ** (esn0_db / 10)
        raw = raw + np.sqrt(sigma2 / 2) * (rng.standard_normal(raw.size)
                                           + 1j * rng.standard_normal(raw.size))
    qi = np.clip(np.round(raw.real), -2048, 2047)
    qq = np.clip(np.round(raw.imag), -2048, 2047)
    return qi + 1j * qq


# ----------------------------------------------------------------------------
# Preamble search
# ----------------------------------------------------------------------------

def detect(fs, start, pre_len, thr, coll_ratio, contention):
    """fs: filtered samples indexed by counter. Returns a dict of results."""
    segs = pre_len // SEGMENT_LEN
    conj_p = np.conj(PREAMBLE[:pre_len]) * np.sqrt(2)
    metric = np.zeros(2 * SEARCH_HALF + 1)
    angle = np.zeros(2 * SEARCH_HALF + 1)
    energy = np.zeros(2 * SEARCH_HALF + 1)
    for i, h in enumerate(range(-SEARCH_HALF, SEARCH_HALF + 1)):
        r = fs[start + h + 2 * np.arange(pre_len)]
        s = (r * conj_p).reshape(segs, SEGMENT_LEN).sum(axis=1)
        d = np.sum(s[1:] * np.conj(s[:-1]))
        e = np.sum(np.abs(r) ** 2)
        energy[i] = e
        metric[i] = abs(d) / (16 * e) if e > 0 else 0.0
        angle[i] = np.angle(d)
    best = int(np.argmax(metric))
    far = [i for i in range(metric.size) if abs(i - best) >= 4]
    second_i = max(far, key=lambda i: metric[i])
    peak = metric[best]
    second = metric[second_i]
    if peak == 0 or energy[best] == 0 or peak < thr:
        decision = 0
    elif contention and second >= thr and second >= coll_ratio * peak:
        decision = 2
    else:
        decision = 1
    return dict(timing=best - SEARCH_HALF, peak=peak, second=second,
                freq=angle[best] / (2 * np.pi * SEGMENT_LEN), decision=decision,
                metric=metric)


# ----------------------------------------------------------------------------
# Feedforward estimation
# ----------------------------------------------------------------------------

def _wrap(x):
    return (x + np.pi) % (2 * np.pi) - np.pi


GATE_K = 48.0


def lag_weights(segs, lags):
    """Weights of the lag angles for the segment phase step. At high Es/N0 the
    angle of lag L moves with (sum of the last L segment phases less the sum
    of the first L) / (segs - L). The weights have the least variance under
    white segment phase noise and sum to one step (sum of w L = 1)."""
    noise = np.zeros((len(lags), segs))
    for row, lag in enumerate(lags):
        noise[row, segs - lag:] += 1.0 / (segs - lag)
        noise[row, :lag] -= 1.0 / (segs - lag)
    target = np.array(lags, float)
    inverse = np.linalg.pinv(noise @ noise.T)
    return inverse @ target / (target @ inverse @ target)
GATE_ESN0_MAX = 100.0  # preamble Es/N0 of the rule held at 20 dB
TIMING_MAX = 1.0  # preamble timing held to one sample


def coefficient_set():
    return slope.rrc_coefs.ROLLOFFS.index(ROLL_OFF)


def gate_margin(ratio, distance, pre_len):
    """Preamble Es/N0 from the signal fraction, held at 20 dB, over the
    threshold 48 D^2 / P^3 of the refinement rule, in dB."""
    esn0 = ratio / (1 - ratio) if ratio < 1 else np.inf
    return 10 * np.log10(max(min(esn0, GATE_ESN0_MAX), 1e-12) / (GATE_K * distance ** 2 / pre_len ** 3))


def refine_rule(ratio, distance, pre_len):
    """Refinement rule of section 4.5 on the signal fraction of the preamble:
    its Es/N0, held at 20 dB, at least 48 D^2 / P^3."""
    esn0 = ratio / (1 - ratio) if ratio < 1 else np.inf
    return bool(min(esn0, GATE_ESN0_MAX) >= GATE_K * distance ** 2 / pre_len ** 3)


def gate_fraction(samples, tau, word, dfreq):
    """Signal fraction of the on-time points of the preamble pass at timing
    tau, with C summed in 8-symbol blocks and block b turned back by dfreq
    times its centre 8 b + 3.5 symbols."""
    h, on_time, _, known, _, _ = slope.layout(word, False, coefficient_set())
    z = slope.farrow(samples, 1 + tau + h[on_time].astype(float))
    blocks = np.zeros(word.size // SEGMENT_LEN, complex)
    np.add.at(blocks, h[on_time] // 2 // SEGMENT_LEN, z * np.conj(known[on_time]))
    c = np.sum(blocks * np.exp(-2j * np.pi * dfreq * (SEGMENT_LEN * np.arange(blocks.size) + 3.5)))
    e = np.sum(np.abs(z) ** 2)
    return abs(c) ** 2 / (2 * z.size * e) if e > 0 else 0.0


def stored_read(fs, first, count, freq):
    """Samples of a read from counter first, each turned by -pi freq n with
    n = 0 on the second sample, as pbd_estim keeps them."""
    n = np.arange(count) - 1
    return fs[first + n + 1] * np.exp(-1j * np.pi * freq * n)


def on_time_step(samples, tau, word, uw, limit):
    """Timing after the on-time step, held to limit, with C, E and the
    on-time count of the pass at the timing it started from."""
    c, _, e, _, count = slope.correlate(samples, 1, tau, word, uw, coefficient_set())
    moved = slope.refine(samples, 1, tau, word, uw, coefficient_set())
    return float(np.clip(moved, -limit, limit)), c, e, count


def estimate(fs, start, pre_len, det_timing, det_freq, nsym=None):
    """Timing in symbols, frequency in cycles per symbol, phase in radians
    at the estimated instant of symbol 0. With nsym given, the unique word
    refines frequency and phase when the preamble estimate is good enough to
    keep the phase branch across the burst unambiguous."""
    s0 = start + det_timing
    segs = pre_len // SEGMENT_LEN
    conj_p = np.conj(PREAMBLE[:pre_len])
    k = np.arange(pre_len)
    seg = {}
    for d in (-1, 0, 1):
        n = 2 * k + d
        y = fs[s0 + n] * np.exp(-1j * np.pi * det_freq * n)
        seg[d] = (y * conj_p).reshape(segs, SEGMENT_LEN).sum(axis=1)

    # coarse frequency: lag 1, then P/32 and P/16 segments, each unwrapped
    # by the last
    s = seg[0]
    lag_a = pre_len // 32
    lag_b = 2 * lag_a

    def lag_angle(x, lag):
        return np.angle(np.sum(x[lag:] * np.conj(x[:-lag])))

    phi1 = lag_angle(s, 1)
    phia = lag_a * phi1 + _wrap(lag_angle(s, lag_a) - lag_a * phi1)
    phib = 2 * phia + _wrap(lag_angle(s, lag_b) - 2 * phia)
    dfreq1 = phib / (2 * np.pi * SEGMENT_LEN * lag_b)

    # timing: coherent correlation at three half-symbol offsets
    centre = SEGMENT_LEN * np.arange(segs) + (SEGMENT_LEN - 1) / 2
    rot = np.exp(-1j * 2 * np.pi * dfreq1 * centre)
    corr = {d: np.sum(seg[d] * rot) for d in (-1, 0, 1)}
    am, b, ap = (abs(corr[d]) for d in (-1, 0, 1))
    q = float(np.clip((ap - am) / (2 * b), -1, 1)) if b > 0 else 0.0
    tau_s = float(np.clip(np.interp(q, *ratio_table(PREAMBLE[:pre_len])), -1, 1))

    # on-time step over the preamble
    stored = stored_read(fs, s0 - 1, 2 * pre_len + 1, det_freq)
    tau_fine, _, _, _ = on_time_step(stored, tau_s, PREAMBLE[:pre_len], False, TIMING_MAX)

    # refined frequency and phase from segments interpolated at tau: the
    # angles of lags 1, P/32 and P/16, each unwrapped about the coarse
    # estimate, in their least-variance unbiased combination
    weight = {-1: tau_s * (tau_s - 1) / 2, 0: 1 - tau_s ** 2, 1: tau_s * (tau_s + 1) / 2}
    si = sum(weight[d] * seg[d] for d in (-1, 0, 1))
    lags = (1, lag_a, lag_b)
    step = 2 * np.pi * SEGMENT_LEN * dfreq1
    phi = sum(w * (lag * step + _wrap(lag_angle(si, lag) - lag * step))
              for w, lag in zip(lag_weights(segs, lags), lags))
    dfreq = phi / (2 * np.pi * SEGMENT_LEN)
    freq = det_freq + dfreq
    total = np.sum(si * np.exp(-1j * 2 * np.pi * dfreq * centre))
    base = np.angle(total)

    # signal fraction of the on-time points with C turned back by the
    # refined frequency, and the branch rule
    ratio = gate_fraction(stored, tau_s, PREAMBLE[:pre_len], dfreq)
    refined = False
    if nsym is not None:
        distance = nsym - SEGMENT_LEN - pre_len / 2
        if refine_rule(ratio, distance, pre_len):
            refined = True
            u0 = s0 + 2 * (nsym - UW_LEN)
            ku = np.arange(UW_LEN)
            useg = {}
            for d in (-1, 0, 1):
                n = 2 * ku + d
                y = fs[u0 + n] * np.exp(-1j * np.pi * freq * n)
                useg[d] = (y * np.conj(UW[:UW_LEN])).reshape(2, SEGMENT_LEN).sum(axis=1)
            usum = np.sum(sum(weight[d] * useg[d] for d in (-1, 0, 1)))
            predicted = base + 2 * np.pi * freq * (nsym - UW_LEN)
            delta = _wrap(np.angle(usum) - predicted) / (2 * np.pi * distance)
            freq += delta
            base -= 2 * np.pi * delta * (pre_len - 1) / 2
    tau_s = tau_fine
    phase = base + 2 * np.pi * freq * tau_s / 2
    return dict(timing=(det_timing + tau_s) / 2, freq=freq, phase=_wrap(phase),
                tau_s=tau_s, ratio=ratio, refined=refined)


def filtered_pulse(t):
    """Transmit RRC through the matched filter taps, t in symbols."""
    c = mf_coefs().astype(float)
    t = np.asarray(t, float)
    delays = (np.arange(MF_TAPS) - MF_TAPS // 2) / 2.0
    return rrc(t[..., None] - delays) @ c


RATIO_REACH = 1.25


_RATIO_TABLES = {}


def ratio_table(word, skip=0):
    """Ratio (c - a) / (2 b) of the correlation magnitudes a, b and c at -1, 0
    and +1 sample against the true peak offset in samples, rising over the
    grid, for the known sequence word alone. The first skip symbols are left
    out of the correlation."""
    key = (word.size, skip, complex(word[0]))
    if key not in _RATIO_TABLES:
        grid = np.linspace(-RATIO_REACH, RATIO_REACH, 1001)
        reference = word * (np.arange(word.size) >= skip)
        # sum over k of conj(reference_k) word_(k - m), for m from 1 - L to L - 1
        corr = np.correlate(word, reference, mode="full")[::-1]
        lags = np.arange(1 - word.size, word.size)
        a, b, c = (np.abs(filtered_pulse(lags[None, :] + (d - grid[:, None]) / 2) @ corr) for d in (-1, 0, 1))
        _RATIO_TABLES[key] = ((c - a) / (2 * b), grid)
    return _RATIO_TABLES[key]


def raised_cosine(t, beta=ROLL_OFF):
    d = 1 - (2 * beta * t) ** 2
    return np.sinc(t) * np.cos(np.pi * beta * t) / (d if abs(d) > 1e-9 else 1e-9)
