# ============================================================================
# pbd_scenarios.py : slot plans of the top-level tests
# ============================================================================

from pbd_gen import (KIND_BURST, KIND_EMPTY, KIND_MUTED, KIND_NONE, MOD_QPSK, Slot)

GUARD = 8


def back_to_back(slots, first, guard=GUARD):
    position = first
    for slot in slots:
        slot.rel_start = position
        position += 2 * (slot.nsym + guard)
    return position


def channel(rng, slot, esn0_db=15.0, tau_max=0.4, foff_max=0.002, phase_noise=0.002):
    slot.esn0_db = esn0_db
    slot.tau = float(rng.uniform(-tau_max, tau_max))
    slot.foff = float(rng.uniform(-foff_max, foff_max))
    slot.phase_noise = phase_noise
    return slot


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------

def e2e_qpsk(rng):
    fast = [(100, 300, 1), (200, 400, 3), (400, 800, 1), (600, 1200, 3),
            (100, 600, 3), (200, 1000, 1), (400, 500, 1), (600, 1100, 1)]
    slots = [channel(rng, Slot(0, nsym, MOD_QPSK, pre, 0, a, superframe=1)) for a, nsym, pre in fast]
    end = back_to_back(slots, 0)

    # low symbol rate: one sample every 48 cycles (1 Msym/s)
    slow = [channel(rng, Slot(0, nsym, MOD_QPSK, pre, 0, a, superframe=1, group=1))
            for a, nsym, pre in [(200, 400, 1), (100, 300, 3)]]
    slow_start = end + 512
    back_to_back(slow, slow_start)
    slots += slow
    return dict(slots=slots, segments=[(0, 6), (slow_start - 256, 48)])


def reset(rng):
    slots = []
    for index in range(12):
        slot = channel(rng, Slot(4000 * index + 1000, 300, MOD_QPSK, 1, 0, 200, superframe=1))
        slots.append(slot)
    return dict(slots=slots, segments=[(0, 6)])


def regs(rng):
    return dict(slots=[], segments=[(0, 6)], tail=64)


def commit(rng):
    superframes = [1, 1, 2, 2, 3, 3, 5, 5, 6, 6, 7, 7, 8, 8]
    slots = []
    for index, sf in enumerate(superframes):
        slot = channel(rng, Slot(0, 300, MOD_QPSK, 1, 0, 100, superframe=sf, group=sf))
        slots.append(slot)
    back_to_back(slots, 0, guard=600)

    # parity-bad copy of superframe 7's first entry, posted ahead of it
    bad = Slot(slots[10].rel_start - 400, 64, MOD_QPSK, 0, 0, 20, superframe=7, kind=KIND_NONE,
               parity_flip=1, group=7)
    slots.insert(10, bad)
    return dict(slots=slots, segments=[(0, 6)])


def reject(rng):
    slots = []
    good = lambda a=200, nsym=400, group=0: channel(rng, Slot(0, nsym, MOD_QPSK, 1, 0, a, superframe=1,
                                                              group=group))
    none = lambda **kw: Slot(0, kw.pop("nsym", 400), kw.pop("modulation", MOD_QPSK), kw.pop("pre", 1),
                             0, kw.pop("a", 200), superframe=1, kind=KIND_NONE, **kw)

    # plan in ring order, positions filled below
    slots.append(good())
    slots.append(none(parity_flip=1))
    slots.append(none(rv=1))
    slots.append(none(rsvd0=1))
    slots.append(none(rsvd1=5))
    slots.append(none(nsym=63))
    slots.append(none(nsym=4097))
    slots.append(none(a=0))
    slots.append(none(a=400, nsym=200))
    slots.append(none(a=2800, nsym=4000, modulation=3))
    slots.append(none(nsym=112, pre=3))
    slots.append(good())
    position = 0
    for slot in slots:
        slot.rel_start = position
        if slot.kind == KIND_BURST:
            position += 2 * (slot.nsym + GUARD)

    # overlapping, touching and out-of-order entries after the last good one
    last = slots[-1]
    overlap = none(nsym=300)
    overlap.rel_start = last.rel_start + 2 * last.nsym - 100
    slots.append(overlap)
    touching = good(a=100, nsym=300)
    touching.rel_start = last.rel_start + 2 * last.nsym
    slots.append(touching)
    before = none(nsym=300)
    before.rel_start = last.rel_start - 300
    slots.append(before)

    # the sample counter wraps inside this burst
    wrap = good(a=200, nsym=500)
    wrap.rel_start = touching.rel_start + 2 * (touching.nsym + GUARD)
    slots.append(wrap)
    after_wrap = good(a=100, nsym=300)
    after_wrap.rel_start = wrap.rel_start + 2 * (wrap.nsym + GUARD)
    slots.append(after_wrap)

    # posted once the counter is far past its start
    late = none(nsym=300, group=1)
    late.rel_start = 0
    slots.append(late)
    follow = good(a=100, nsym=300, group=1)
    follow.rel_start = after_wrap.rel_start + 2 * (after_wrap.nsym + GUARD) + 16000
    slots.append(follow)
    return dict(slots=slots, segments=[(0, 6)], wrap_at=wrap.rel_start + 500)


def muted(rng):
    slots = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1)),
             Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1, kind=KIND_MUTED),
             channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1)),
             Slot(0, 400, MOD_QPSK, 3, 0, 200, superframe=1, kind=KIND_MUTED),
             Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1, kind=KIND_EMPTY),
             channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1))]
    back_to_back(slots, 0, guard=40)
    return dict(slots=slots, segments=[(0, 6)])


SCENARIOS = dict(e2e_qpsk=e2e_qpsk, reset=reset, regs=regs, commit=commit, reject=reject, muted=muted)
