# ============================================================================
# pbd_scenarios_acc.py : slot plans of the measurement accuracy tests
# ============================================================================

from pbd_gen import MOD_16APSK, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, Slot

GUARD         = 8
PPM           = 1.0e-6
PAY_SLOT_2048 = 2


def place(slots, first=0, guard=GUARD):
    position = first
    for slot in slots:
        slot.rel_start = position
        position += 2 * (slot.nsym + guard)
    return position


def burst(rng, nsym, modulation, pre, pilots, a_bits, esn0_db=15.0, tau=None, foff=None, drift=0.0):
    slot = Slot(0, nsym, modulation, pre, pilots, a_bits, superframe=1, esn0_db=esn0_db)
    slot.tau = float(rng.uniform(-0.4, 0.4)) if tau is None else float(tau)
    slot.foff = float(rng.uniform(-0.002, 0.002)) if foff is None else float(foff)
    slot.drift = drift
    slot.phase_noise = 0.002
    return slot


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------

# 4,096-symbol bursts at both ends of the symbol-rate offset range and at zero
def drift(rng):
    cases = [(MOD_16APSK, 50), (MOD_8PSK, -50), (MOD_16APSK, 0), (MOD_8PSK, 50), (MOD_16APSK, -50), (MOD_8PSK, 0)]
    slots = [burst(rng, 4096, modulation, 3, 1, 1200, esn0_db=20.0, drift=ppm * PPM) for modulation, ppm in cases]
    place(slots, 1000)
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=FLOOR_ESN0)


# Timing offsets at the edges of the search window. Neighbours sit at
# 8-symbol guards, so a burst late by 8 symbols touches the next slot's start.
WINDOW_OFFSETS = (0.0, -8.0, -8.25, -7.75, 7.75, 8.0, 8.25, 8.0, 0.0, -8.0, 8.0, 0.0)
WINDOW_CODES = ((400, MOD_QPSK, 1, 0, 200), (600, MOD_16APSK, 1, 1, 800), (800, MOD_8PSK, 3, 0, 800))


def window(rng):
    slots = []
    for n, offset in enumerate(WINDOW_OFFSETS):
        nsym, modulation, pre, pilots, a_bits = WINDOW_CODES[n % len(WINDOW_CODES)]
        slots.append(burst(rng, nsym, modulation, pre, pilots, a_bits, tau=offset))
    place(slots, 1000)
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=FLOOR_ESN0)


# Carrier offset at plus and minus 2% of the symbol rate
def corner_offset(rng):
    slots = []
    for modulation, a_bits in ((MOD_QPSK, 576), (MOD_16APSK, 2592)):
        for pre in (1, 3):
            for pilots in (1, 0):
                for sign in (1, -1):
                    slots.append(burst(rng, 1000, modulation, pre, pilots, a_bits, foff=0.02 * sign))
    for sign in (1, -1):
        slots.append(burst(rng, 300, MOD_QPSK, 0, 0, 200, foff=0.02 * sign))
        slots.append(burst(rng, 4096, MOD_16APSK, 3, 0, 1200, foff=0.02 * sign))
    slots = [slots[n] for n in rng.permutation(len(slots))]
    place(slots, 1000)
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=FLOOR_ESN0)


# Carrier offset of plus and minus 2% with a 32-symbol preamble and no
# pilots. The postamble cannot refine the frequency at 15 dB with P = 32, so
# the loop alone carries the phase across the data. Every constellation runs
# at a code rate near 0.47, which needs the 2,048-byte payload slot. The
# sign alternates over the constellations and flips every four bursts, so
# each length holds both signs equally often.
PHASE_CODES  = {1000: ((MOD_PI2BPSK, 450), (MOD_QPSK, 900), (MOD_8PSK, 1350), (MOD_16APSK, 1800)),
                4096: ((MOD_PI2BPSK, 1900), (MOD_QPSK, 3800), (MOD_8PSK, 5700), (MOD_16APSK, 7600))}
PHASE_BURSTS = {1000: 16, 4096: 12}


def phase(rng):
    slots = []
    for nsym, count in PHASE_BURSTS.items():
        codes = PHASE_CODES[nsym]
        for n in range(count):
            modulation, a_bits = codes[n % len(codes)]
            sign = 1 if (n + n // len(codes)) % 2 == 0 else -1
            slots.append(burst(rng, nsym, modulation, 0, 0, a_bits, foff=0.02 * sign))
    slots = [slots[n] for n in rng.permutation(len(slots))]
    place(slots, 1000)
    return dict(slots=slots, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


# Nearly noise-free bursts of every coefficient set, timed across one sample
# (tau from -0.23 to +0.19 symbol in steps of 1/12), so that the interpolation
# error alone sets the reported Es/N0. The group is the coefficient set. The
# noise between bursts is as low as in them, because the matched filter lets
# it into the symbols at the burst edges.
FLOOR_ESN0  = 60.0
FLOOR_STEPS = 6
FLOOR_KINDS = ((1000, MOD_QPSK, 0, 0), (1000, MOD_QPSK, 1, 0), (1000, MOD_QPSK, 3, 1))


def floor_burst(rng, kind, step, mf_sel, whole=0, foff=None):
    nsym, modulation, pre, pilots = kind
    slot = burst(rng, nsym, modulation, pre, pilots, 800, esn0_db=FLOOR_ESN0,
                 tau=whole + 0.02 + (step - FLOOR_STEPS / 2) / (2 * FLOOR_STEPS), foff=foff)
    slot.mf_sel = mf_sel
    return slot


def esn0_floor(rng):
    slots = []
    for mf_sel in range(4):
        for kind in FLOOR_KINDS:
            for step in range(FLOOR_STEPS):
                slot = floor_burst(rng, kind, step, mf_sel)
                slot.group = mf_sel
                slots.append(slot)
    place(slots, 1000)
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=FLOOR_ESN0)


# The same bursts and a 16APSK burst at one carrier offset for the whole
# plan, 24 per set, each late or early by a whole number of symbols up to
# EDGE_WHOLE. Set s runs in superframe s + 1, as in bounds_sweep, which
# replays the plan on the RTL. A set's bursts must fit the descriptor ring of
# that test, so each carrier offset has a plan of its own.
EDGE_KINDS   = FLOOR_KINDS + ((534, MOD_16APSK, 1, 1),)
EDGE_FOFF    = 0.02
EDGE_WHOLE   = 7
EDGE_GUARD   = 64
EDGE_SET_GAP = 3000


def esn0_edge(rng, foff):
    slots = []
    position = 1000
    for mf_sel in range(4):
        group = []
        for kind in EDGE_KINDS:
            for step in range(FLOOR_STEPS):
                whole = int(rng.integers(-EDGE_WHOLE, EDGE_WHOLE + 1))
                slot = floor_burst(rng, kind, step, mf_sel, whole, foff)
                slot.superframe = mf_sel + 1
                slot.group = mf_sel + 1
                group.append(slot)
        group = [group[n] for n in rng.permutation(len(group))]
        position = place(group, position, EDGE_GUARD) + EDGE_SET_GAP
        slots += group
    for tag, slot in enumerate(slots):
        slot.user_tag = tag
    return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=FLOOR_ESN0)


ACCURACY_SCENARIOS = dict(drift=drift, window=window, corner_offset=corner_offset, phase=phase,
                          esn0_floor=esn0_floor,
                          esn0_edge_plus=lambda rng: esn0_edge(rng, EDGE_FOFF),
                          esn0_edge_minus=lambda rng: esn0_edge(rng, -EDGE_FOFF),
                          esn0_edge_zero=lambda rng: esn0_edge(rng, 0.0))
