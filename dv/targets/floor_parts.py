#!/usr/bin/env python3
# ============================================================================
# floor_parts.py : parts of the interpolation floor per coefficient set
# ============================================================================
"""Splits the Es/N0 floor of the symbol path into its parts.

For every coefficient set and timing offset mu (in samples) across one sample,
the error is given as a signal-to-error ratio in dB of the symbols leaving the
interpolator, for random data:

* truncation: the transmit RRC through the stored 33 taps, sampled exactly at
  the symbol times
* interpolation: the transmit RRC through a matched filter of 193 taps, taken
  from the samples by the interpolator of float_rx.py
* both: the stored taps and the interpolator together
* bit-true: a noise-free burst of 12-bit samples through the integer filter
  and the bit-true interpolator, against the same burst in floating point.

The pulse figures are exact for random data. The reported Es/N0 of a burst
also carries the estimate's own scatter over its few known symbols, so the
lowest report of ``make float-esn0_floor`` lies some way below the "both"
column.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))

import float_rx  # noqa: E402
import rrc_coefs  # noqa: E402
from pbd_gen import FULL_SCALE, LEVEL, rrc, rrc_norm, shape  # noqa: E402

REACH    = 40
LONG_MF  = 96
MU_STEPS = 8
MU_W     = 14
FSAMP_W  = 14
SYMBOLS  = 3000


def db(ratio):
    return 10.0 * np.log10(ratio) if ratio > 0 else float("inf")


def full_taps(half):
    return np.concatenate([half, half[-2::-1]])


def cascade(beta, taps, t):
    """Transmit RRC through the filter taps at half-symbol spacing, t in symbols."""
    span = (len(taps) - 1) // 2
    delays = np.arange(-span, span + 1) / 2.0
    return (rrc(np.ravel(t)[:, None] - delays[None, :], beta) * rrc_norm(beta)) @ taps


def ser(response):
    """Signal to intersymbol error of a symbol response centred at REACH."""
    main = response[REACH]
    return db(main ** 2 / (np.sum(response ** 2) - main ** 2))


def exact_ser(beta, taps):
    return ser(cascade(beta, taps, np.arange(-REACH, REACH + 1.0)))


def interp_ser(beta, taps, mu, interpolator):
    """Symbol j interpolated at sample 2 j + mu of samples timed mu / 2 symbol early."""
    offsets, weights = interpolator(np.array([mu]))
    j = np.arange(-REACH, REACH + 1)
    t = (2 * j[:, None] + offsets[None, :] - mu) / 2.0
    samples = cascade(beta, taps, t).reshape(t.shape)
    return ser(samples @ weights[0])


def wrap(value, bits):
    return ((value + (1 << (bits - 1))) & ((1 << bits) - 1)) - (1 << (bits - 1))


def farrow_bit_true(y, times):
    """pbd_estim_farrow: four times the sample, the cubic times 32 in Horner form."""
    base = np.floor(times).astype(np.int64)
    u = np.floor((times - base) * (1 << MU_W)).astype(np.int64) - (1 << (MU_W - 1))
    xm, x0, x1, x2 = (y[base + k] for k in (-1, 0, 1, 2))
    pairs = ((x0 + x1, xm + x2), (x1 - x0, x2 - xm))
    branch = [inner * pairs[p % 2][0] + outer * pairs[p % 2][1]
              for p, (inner, outer) in enumerate(zip(float_rx.FARROW_INNER, float_rx.FARROW_OUTER))]
    h = ((branch[3] * u) >> MU_W) + branch[2]
    h = ((h * u) >> MU_W) + branch[1]
    h = ((h * u) >> MU_W) + branch[0]
    return np.clip(h >> 3, -32767, 32767).astype(float)


def bit_true_ser(beta, half_int, mu, rng):
    """Integer filter and bit-true interpolator against the float chain."""
    symbols = (rng.choice([-1.0, 1.0], SYMBOLS) + 1j * rng.choice([-1.0, 1.0], SYMBOLS)) / np.sqrt(2)
    length = 2 * SYMBOLS + 200
    clean = shape(symbols, 50.0 + mu / 2.0, beta, length) * LEVEL
    raw = np.clip(np.round(clean.real), -FULL_SCALE, FULL_SCALE) \
        + 1j * np.clip(np.round(clean.imag), -FULL_SCALE, FULL_SCALE)
    taps_int = full_taps(np.array(half_int, dtype=np.int64))

    # pbd_mf: shift by 15, round half up, saturate to 14 bits
    limit = 2 ** 13 - 1
    filtered = [np.clip((np.convolve(part.astype(np.int64), taps_int, mode="same") + (1 << 14)) >> 15,
                        -limit - 1, limit) for part in (raw.real, raw.imag)]
    float_filtered = np.convolve(clean, taps_int / 32768.0, mode="same")

    times = 100.0 + mu + 2.0 * np.arange(20, SYMBOLS - 20)
    fixed = farrow_bit_true(filtered[0], times) + 1j * farrow_bit_true(filtered[1], times)
    exact = 4.0 * float_rx.interpolate(float_filtered, times)
    error = fixed - exact
    return db(np.mean(np.abs(exact) ** 2) / np.mean(np.abs(error) ** 2))


# ----------------------------------------------------------------------------
# Candidate interpolators
# ----------------------------------------------------------------------------

def raised_cosine_psd(f, beta):
    """Spectrum of the filtered signal, f in cycles per sample at two samples per symbol."""
    edge = np.abs(2.0 * f)
    low, high = (1 - beta) / 2, (1 + beta) / 2
    return np.where(edge <= low, 1.0, np.where(edge <= high, 0.5 * (1 + np.cos(np.pi / beta * (edge - low))), 0.0))


def ls_farrow(points, order):
    """Farrow weights of least squared error against an exact delay, mu from 0 to 1,
    weighted by the sum of the spectra of the four roll-offs."""
    offsets = np.arange(-(points // 2 - 1), points // 2 + 1)
    f = np.linspace(0.0, 0.5, 401)
    weight = np.sqrt(sum(raised_cosine_psd(f, beta) for beta in rrc_coefs.ROLLOFFS))
    rows = []
    for mu in np.linspace(0.0, 1.0, 33):
        phasors = np.exp(2j * np.pi * f[:, None] * (offsets[None, :] - mu))
        block = (phasors[:, :, None] * mu ** np.arange(order + 1)).reshape(len(f), -1) * weight[:, None]
        rows.append((np.vstack([block.real, block.imag]), np.concatenate([weight, 0 * weight])))
    basis = np.linalg.lstsq(np.vstack([r[0] for r in rows]), np.concatenate([r[1] for r in rows]),
                            rcond=None)[0].reshape(points, order + 1)

    def weights(mu):
        return offsets, (mu[:, None, None] ** np.arange(order + 1) * basis[None, :, :]).sum(axis=-1)
    return weights


def lagrange_weights(mu):
    weights = np.stack([-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                        -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6], axis=-1)
    return np.arange(-1, 3), weights


def candidates():
    mus = np.arange(MU_STEPS + 1) / MU_STEPS
    print("{:>6} {:>6} {}".format("points", "order", " ".join("{:>13}".format("set {}".format(s)) for s in range(4))))
    for label, order, interpolator in (("4L", "3", lagrange_weights), ("4", "3", ls_farrow(4, 3)),
                                ("4Q", "3", float_rx.interpolator_weights), ("6", "3", ls_farrow(6, 3)),
                                ("6", "5", ls_farrow(6, 5)), ("8", "3", ls_farrow(8, 3))):
        figures = []
        for index, beta in enumerate(rrc_coefs.ROLLOFFS):
            taps = full_taps(np.array(rrc_coefs.mf_set(index), float) / 32768.0)
            long_taps = rrc(np.arange(-LONG_MF, LONG_MF + 1) / 2.0, beta)
            long_taps = long_taps / np.sqrt(np.sum(long_taps ** 2))
            alone = min(interp_ser(beta, long_taps, mu, interpolator) for mu in mus)
            both = min(interp_ser(beta, taps, mu, interpolator) for mu in mus)
            figures.append("{:5.1f} / {:5.1f}".format(alone, both))
        print("{:>6} {:>6} {}".format(label, order, " ".join(figures)))
    print("interpolation alone / with the stored taps, worst over mu; 4L Lagrange, 4Q least squares in 1/32")
    return 0


# ----------------------------------------------------------------------------
# Parts per set
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--candidates", action="store_true", help="compare interpolators instead")
    args = parser.parse_args()
    if args.candidates:
        return candidates()
    rng = np.random.default_rng(args.seed)
    mus = np.arange(MU_STEPS + 1) / MU_STEPS

    print("{:>4} {:>9} {:>11} {:>14} {:>14} {:>14}".format(
        "set", "roll-off", "truncation", "interpolation", "both", "bit-true"))
    for index, beta in enumerate(rrc_coefs.ROLLOFFS):
        half_int = rrc_coefs.mf_set(index)
        taps = full_taps(np.array(half_int, float) / 32768.0)
        long_taps = rrc(np.arange(-LONG_MF, LONG_MF + 1) / 2.0, beta)
        long_taps = long_taps / np.sqrt(np.sum(long_taps ** 2))
        parts = []
        for label, figures in (
                ("interpolation", [interp_ser(beta, long_taps, mu, float_rx.interpolator_weights) for mu in mus]),
                ("both", [interp_ser(beta, taps, mu, float_rx.interpolator_weights) for mu in mus]),
                ("bit-true", [bit_true_ser(beta, half_int, mu, rng) for mu in mus[:-1]])):
            worst = int(np.argmin(figures))
            parts.append("{:6.1f} ({:4.3f})".format(figures[worst], mus[worst]))
        print("{:4d} {:9.2f} {:11.1f} {}".format(index, beta, exact_ser(beta, taps), " ".join(parts)))
    print("worst case over mu from 0 to 1 in steps of 1/{}, mu of the worst in parentheses".format(MU_STEPS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
