# ============================================================================
# pbd_scenarios_status.py : plans of the status, budget and pilots-off tests
# ============================================================================

import numpy as np

from pbd_gen import (KIND_BURST, KIND_EMPTY, MOD_16APSK, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, QM, Slot,
                     code_params)
from pbd_scenarios import back_to_back, channel

# ----------------------------------------------------------------------------
# STATUS.idle through a held payload write
# ----------------------------------------------------------------------------

# A good burst whose payload write is held, then bursts and empty slots that
# pile up behind it in every stage
IDLE_KINDS = (KIND_BURST, KIND_EMPTY, KIND_EMPTY, KIND_BURST, KIND_EMPTY, KIND_BURST, KIND_BURST)


def idle_poll(rng):
    slots = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1, kind=kind)) for kind in IDLE_KINDS]
    end = back_to_back(slots, 4000)

    # after the stall has drained
    tail = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1, group=1)) for _ in range(2)]
    back_to_back(tail, end + 16384 + 6000)
    return dict(slots=slots + tail, segments=[(0, 6)])


# ----------------------------------------------------------------------------
# Simultaneous ECC errors: scrub only, no slot
# ----------------------------------------------------------------------------

def ecc_multi(rng):
    return dict(slots=[], segments=[(0, 6)], tail=64)


# ----------------------------------------------------------------------------
# pbd_out budget: the largest payloads, pairs of slots
# ----------------------------------------------------------------------------

# 16APSK at rate 0.75 on base graph 1 gives 36 payload words, and QPSK on
# base graph 2 gives 19. A pair shares one code, so both are measured.
OUT_CODES = ((900, MOD_16APSK, 1, 1, 2300), (1000, MOD_QPSK, 1, 0, 1200))


def out_budget(rng):
    slots = []
    for phase in range(2):
        slots += [channel(rng, Slot(0, nsym, modulation, pre, pilots, a, superframe=1, group=phase))
                  for n in range(8) for nsym, modulation, pre, pilots, a in [OUT_CODES[n // 2 % 2]]]
    end = back_to_back(slots[:8], 4000)
    back_to_back(slots[8:], end + 4000)
    return dict(slots=slots, segments=[(0, 6)])


# ----------------------------------------------------------------------------
# Back-to-back P = 128 bursts of 192 symbols
# ----------------------------------------------------------------------------

# 48 data symbols after the 128-symbol preamble and the unique word
B2B_CODES = ((MOD_PI2BPSK, 8), (MOD_QPSK, 40), (MOD_8PSK, 64), (MOD_16APSK, 96))
B2B_COUNT = 120


def b2b_p128(rng):
    slots = []
    for n in range(B2B_COUNT):
        modulation, a_bits = B2B_CODES[int(rng.integers(0, len(B2B_CODES)))]
        slots.append(channel(rng, Slot(0, 192, modulation, 3, 0, a_bits, superframe=1)))
    back_to_back(slots, 4000)
    return dict(slots=slots, segments=[(0, 6)])


# ----------------------------------------------------------------------------
# Pilots off near the float receiver's 10% point
# ----------------------------------------------------------------------------

PILOTS_OFF_SEED   = 20261221
PILOTS_OFF_MARGIN = 3.0
PILOTS_OFF_FOFF   = 0.005


def pilots_off_codes():
    """One random pilots-off code per constellation and preamble length, as
    (modulation, pre, nsym, a_bits). The P = 32 codes of each constellation
    take the longest bursts of the draw."""
    rng = np.random.default_rng(PILOTS_OFF_SEED)
    codes = []
    for modulation in (MOD_PI2BPSK, MOD_QPSK, MOD_8PSK, MOD_16APSK):
        for pre in range(4):
            nsym = int(rng.integers(2000, 4097)) if pre == 0 else int(rng.integers(300, 2001))
            e = (nsym - 32 * (pre + 1) - 16) * QM[modulation]
            while True:
                a_bits = int(rng.integers(max(8, min(e // 8, 1000)), min(e * 3 // 4, 2792)))
                par = code_params(Slot(0, nsym, modulation, pre, 0, a_bits))
                if par["supported"] and par["cb"] == 1 and (par["bg2"] or par["zc"] != 104):
                    break
            codes.append((modulation, pre, nsym, a_bits))
    return codes


def pilots_off_burst(rng, code, esn0_db, group):
    modulation, pre, nsym, a_bits = code
    slot = Slot(0, nsym, modulation, pre, 0, a_bits, superframe=1, group=group, esn0_db=esn0_db)
    slot.tau = float(rng.uniform(-0.5, 0.5))
    slot.foff = float(rng.uniform(-PILOTS_OFF_FOFF, PILOTS_OFF_FOFF))
    slot.phase_noise = 0.002
    return slot


def pilots_off(rng):
    from pbd_pilots_off_points import FLOAT_10PCT
    slots = []
    for group, code in enumerate(pilots_off_codes()):
        slots.append(pilots_off_burst(rng, code, FLOAT_10PCT[code] + PILOTS_OFF_MARGIN, group))
    slots = [slots[n] for n in rng.permutation(len(slots))]
    back_to_back(slots, 4000, guard=32)
    return dict(slots=slots, segments=[(0, 6)])


STATUS_SCENARIOS = dict(idle_poll=idle_poll, ecc_multi=ecc_multi, out_budget=out_budget, b2b_p128=b2b_p128,
                        pilots_off=pilots_off)

__all__ = ["STATUS_SCENARIOS"]
