#!/usr/bin/env python3
# ============================================================================
# rrc_coefs.py : matched-filter coefficient sets in Q1.15
# ============================================================================
"""Matched-filter coefficient sets for pbd_mf.

Each set has 33 taps at two samples per symbol. Only taps 0 to 16 are
stored, tap 16 being the centre and tap k equal to tap 32 - k. Sets 2 and 3
are the RRC of their roll-off cut to 33 taps. The RRC of roll-off 0.05 or
0.1 is too long for 33 taps, so sets 0 and 1 instead minimize the
intersymbol interference of the transmit RRC through the filter, plus
ISI_WEIGHT times the filter energy, for the largest output at the symbol
time. The taps are scaled to unit energy in Q1.15, so the sum of squares of
all 33 integer taps is close to 2^30, and rounded to the nearest integer.
The largest output for 12-bit input is the peak gain (sum of absolute taps
over 2^15, at most 2.69) times 2048, which stays inside the 14-bit filtered
sample, so this scale never saturates pbd_mf.

Run as a script, it prints one comment line and one line per set: the set
index followed by taps 0 to 16.
"""

import math
import sys

import numpy as np

TAPS = 33
HALF = 16
SPS = 2
SCALE = 2 ** 15
ROLLOFFS = (0.05, 0.1, 0.2, 0.35)
ISI_SETS = (0, 1)
ISI_WEIGHT = 0.01
ISI_REACH = 60


def rrc(t, beta):
    """Unit-symbol-period RRC impulse response at time t (symbols)."""
    if abs(t) < 1e-12:
        return 1.0 - beta + 4.0 * beta / math.pi
    if abs(abs(t) - 1.0 / (4.0 * beta)) < 1e-12:
        return (beta / math.sqrt(2.0)) * (
            (1.0 + 2.0 / math.pi) * math.sin(math.pi / (4.0 * beta))
            + (1.0 - 2.0 / math.pi) * math.cos(math.pi / (4.0 * beta)))
    num = (math.sin(math.pi * t * (1.0 - beta))
           + 4.0 * beta * t * math.cos(math.pi * t * (1.0 + beta)))
    den = math.pi * t * (1.0 - (4.0 * beta * t) ** 2)
    return num / den


def rrc_set(rolloff):
    """Taps 0..16 (16 = centre) as Q1.15 integers, unit energy over 33 taps."""
    taps = [rrc((n - HALF) / SPS, rolloff) for n in range(TAPS)]
    norm = math.sqrt(sum(h * h for h in taps))
    coefs = [int(round(h / norm * SCALE)) for h in taps[:HALF + 1]]
    if max(abs(c) for c in coefs) >= SCALE:
        raise ValueError(f"roll-off {rolloff}: a tap does not fit Q1.15")
    return coefs


def isi_set(rolloff):
    """Taps 0..16 of the 33-tap filter of least ISI after the transmit RRC."""
    delays = (np.arange(TAPS) - HALF) / SPS
    symbols = np.arange(-ISI_REACH, ISI_REACH + 1)
    pulse = np.array([[rrc(k - d, rolloff) for d in delays] for k in symbols]) / math.sqrt(SPS)
    main = pulse[ISI_REACH]
    rest = np.delete(pulse, ISI_REACH, axis=0)
    taps = np.linalg.solve(rest.T @ rest + ISI_WEIGHT * np.eye(TAPS), main)
    taps = taps / np.sqrt(np.sum(taps ** 2))
    coefs = [int(round(h * SCALE)) for h in taps[:HALF + 1]]
    if max(abs(c) for c in coefs) >= SCALE:
        raise ValueError(f"roll-off {rolloff}: a tap does not fit Q1.15")
    return coefs


def mf_set(index):
    """Stored taps of coefficient set index."""
    if index in ISI_SETS:
        return isi_set(ROLLOFFS[index])
    return rrc_set(ROLLOFFS[index])


def full_taps(coefs):
    """All 33 taps from the 17 stored ones."""
    return coefs + coefs[-2::-1]


def main():
    for index, rolloff in enumerate(ROLLOFFS):
        coefs = mf_set(index)
        taps = full_taps(coefs)
        energy = sum(c * c for c in taps) / 2 ** 30
        gain = sum(abs(c) for c in taps) / SCALE
        print(f"# set {index} roll-off {rolloff}: energy {energy:.5f} of 2^30, "
              f"peak gain {gain:.3f}")
        print(f"{index} " + " ".join(str(c) for c in coefs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
