# ============================================================================
# pbd_scenarios_rate.py : plans on both sides of the rate cap
# ============================================================================

from pbd_gen import KIND_NONE, MOD_16APSK, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, Slot, code_params
from pbd_scenarios import channel

GUARD = 8
CAP_ESN0 = 30.0

# Modulation, preamble code, pilots and A of each pair. The first two sit at
# Zc = 5 and 15, the smallest lifting sizes of each base graph at the cap.
CAP_PAIRS = ((MOD_QPSK, 0, 0, 6),
             (MOD_QPSK, 0, 0, 306),
             (MOD_PI2BPSK, 1, 1, 40),
             (MOD_8PSK, 1, 1, 1000),
             (MOD_16APSK, 0, 0, 3000),
             (MOD_16APSK, 3, 1, 600))


# The shortest burst that carries the code, and the same code one symbol
# shorter, which only the rate cap refuses
def cap_pair(modulation, pre, pilots, a_bits):
    for nsym in range(65, 4097):
        below = Slot(0, nsym, modulation, pre, pilots, a_bits, superframe=1)
        if not code_params(below)["supported"]:
            continue
        above = Slot(0, nsym - 1, modulation, pre, pilots, a_bits, superframe=1, kind=KIND_NONE)
        loose = code_params(above, rate_cap=False)
        if (code_params(above)["supported"] or not loose["supported"]
                or loose["bg2"] != code_params(below)["bg2"]):
            raise RuntimeError("N {} A {}: the shorter burst is refused by another rule".format(nsym - 1, a_bits))
        return above, below
    raise RuntimeError("no burst carries A = {} for modulation {}".format(a_bits, modulation))


# Each refused entry gets air of its own, so that a design that accepts it
# still decodes the neighbour. Every other pair is posted the other way round.
def rate_cap(rng):
    slots = []
    position = 1000
    for index, code in enumerate(CAP_PAIRS):
        above, below = cap_pair(*code)
        channel(rng, below, esn0_db=CAP_ESN0)
        pair = [above, below] if index % 2 == 0 else [below, above]
        for slot in pair:
            slot.group = index
            slot.rel_start = position
            position += 2 * (slot.nsym + GUARD)
        slots += pair
    return dict(slots=slots, segments=[(0, 6)])


# Codes at the cap with K' + 2 Zc = E_0: base graph 2 at Zc = 5 to 8 with
# K' = 6 Zc, where four core layers recover the punctured columns from the
# fewest bits, and base graph 1 at Zc = 15 and 16 with K' = 22 Zc, the
# highest rate that the rule accepts (11/12)
DECODE_CODES = ((MOD_QPSK, 5, 1), (MOD_PI2BPSK, 5, 1), (MOD_QPSK, 6, 1), (MOD_QPSK, 7, 1), (MOD_QPSK, 8, 1),
                (MOD_QPSK, 15, 0), (MOD_QPSK, 16, 0))


def rate_cap_decode(rng):
    slots = []
    position = 1000
    for modulation, zc, bg2 in DECODE_CODES:
        a_bits = (6 if bg2 else 22) * zc - 24
        slot = cap_pair(modulation, 0, 0, a_bits)[1]
        par = code_params(slot)
        if par["zc"] != zc or par["bg2"] != bg2 or par["kprime"] + 2 * zc != par["e"]:
            raise RuntimeError("A {}: Zc {}, K' {}, E_0 {} is not a code at the cap".format(
                a_bits, par["zc"], par["kprime"], par["e"]))
        channel(rng, slot, esn0_db=CAP_ESN0)
        slot.rel_start = position
        position += 2 * (slot.nsym + GUARD)
        slots.append(slot)
    return dict(slots=slots, segments=[(0, 6)])


RATE_SCENARIOS = dict(rate_cap=rate_cap, rate_cap_decode=rate_cap_decode)

__all__ = ["RATE_SCENARIOS"]
