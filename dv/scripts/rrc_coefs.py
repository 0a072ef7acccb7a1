#!/usr/bin/env python3
# ============================================================================
# rrc_coefs.py : matched-filter coefficient sets in Q1.15
# ============================================================================
"""Root-raised-cosine coefficient sets for pbd_mf.

Each set is a 33-tap RRC at two samples per symbol. Only taps 0 to 16 are
stored, tap 16 being the centre and tap k equal to tap 32 - k. The taps are
scaled to unit energy in Q1.15, so the sum of squares of all 33 integer taps
is close to 2^30, and rounded to the nearest integer. The largest output for
12-bit input is the peak gain (sum of absolute taps over 2^15, at most 2.64)
times 2048, which stays inside the 14-bit filtered sample, so this scale never
saturates pbd_mf.

Run as a script, it prints one comment line and one line per set: the set
index followed by taps 0 to 16.
"""

import math
import sys

TAPS = 33
HALF = 16
SPS = 2
SCALE = 2 ** 15
ROLLOFFS = (0.05, 0.1, 0.2, 0.35)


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


def mf_set(index):
    """Stored taps of coefficient set index."""
    return rrc_set(ROLLOFFS[index])


def full_taps(coefs):
    """All 33 taps from the 17 stored ones."""
    return coefs + coefs[-2::-1]


def main():
    for index, rolloff in enumerate(ROLLOFFS):
        coefs = rrc_set(rolloff)
        taps = full_taps(coefs)
        energy = sum(c * c for c in taps) / 2 ** 30
        gain = sum(abs(c) for c in taps) / SCALE
        print(f"# set {index} roll-off {rolloff}: energy {energy:.5f} of 2^30, "
              f"peak gain {gain:.3f}")
        print(f"{index} " + " ".join(str(c) for c in coefs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
