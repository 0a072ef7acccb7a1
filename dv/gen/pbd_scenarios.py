# ============================================================================
# pbd_scenarios.py : slot plans of the top-level tests
# ============================================================================

from pbd_gen import (KIND_BURST, KIND_EMPTY, KIND_MUTED, KIND_NONE, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, Slot)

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
    # A of 625 bytes, above the 512-byte payload slot
    slots.append(none(a=5000, nsym=4000, modulation=3))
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

    # An 8PSK burst on base graph 1 and a pi/2-BPSK entry on base graph 1
    # that starts inside it, so the MODCOD transition between them is
    # rejected on every run. Both codes take A = 300 at a rate above 0.67.
    eight = channel(rng, Slot(0, 225, MOD_8PSK, 1, 0, 300, superframe=1), esn0_db=18.0)
    eight.rel_start = after_wrap.rel_start + 2 * (after_wrap.nsym + GUARD)
    slots.append(eight)
    inside = none(nsym=500, modulation=MOD_PI2BPSK, a=300)
    inside.rel_start = eight.rel_start + 2 * eight.nsym - 100
    slots.append(inside)

    # posted once the counter is far past its start
    late = none(nsym=300, group=1)
    late.rel_start = 0
    slots.append(late)
    follow = good(a=100, nsym=300, group=1)
    follow.rel_start = eight.rel_start + 2 * (eight.nsym + GUARD) + 16000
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


# ----------------------------------------------------------------------------
# Front-end and flush corner cases
# ----------------------------------------------------------------------------

# The channelizer model replays events at a sample index of the stream. A skip
# loses samples and the counter jumps with them. A jump moves only the counter.
EVENT_SKIP, EVENT_JUMP = 0, 1

OVERWRITE = 16384


def span_end(slot):
    return slot.rel_start + 2 * slot.nsym + 32


def b2b_long(rng):
    lengths = [(1000, 1, 600), (4096, 3, 1200), (1000, 1, 600), (4096, 3, 1200)]
    first = [channel(rng, Slot(0, nsym, MOD_QPSK, pre, 0, a, superframe=1)) for nsym, pre, a in lengths]
    start = OVERWRITE + 2400
    end = back_to_back(first, start)

    # after an idle stretch, one more pair
    second = [channel(rng, Slot(0, nsym, MOD_QPSK, pre, 0, a, superframe=1)) for nsym, pre, a in lengths[:2]]
    back_to_back(second, end + 3000)

    # Decoys sit one buffer length earlier and are never posted, so a read served
    # before its samples arrive returns a whole decoy burst with another payload.
    decoys = []
    for slot in first[:3]:
        decoy = channel(rng, Slot(slot.rel_start - OVERWRITE, slot.nsym, MOD_QPSK, slot.pre, 0, slot.a_bits,
                                  superframe=1, group=9))
        decoys.append(decoy)
    return dict(slots=first + second + decoys, segments=[(0, 2), (start - 1500, 6)])


def wrap(rng):
    lengths = [(1000, 600), (400, 200), (1000, 600), (400, 200), (1000, 600)]
    slots = [channel(rng, Slot(0, nsym, MOD_QPSK, 1, 0, a, superframe=1)) for nsym, a in lengths]
    back_to_back(slots, 0)

    # counter zero falls in the guard after slot 1, inside the search window of slot 2
    return dict(slots=slots, segments=[(0, 6)], wrap_at=slots[1].rel_start + 2 * slots[1].nsym + 8)


def overflow(rng):
    held = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1)) for _ in range(10)]
    end = back_to_back(held, 1000)

    # decoded after the ring drains, whatever the release time
    after = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1, group=1)) for _ in range(3)]
    back_to_back(after, end + OVERWRITE + 3000)
    return dict(slots=held + after, segments=[(0, 6)])


def flush(rng):
    slots = [channel(rng, Slot(0, 1000, MOD_QPSK, 1, 0, 200, superframe=1))]
    back_to_back(slots, 1000)

    # slot 1 is decoding and slot 2 is in the front end when the flush starts
    pair = [channel(rng, Slot(0, 1000, MOD_QPSK, 1, 0, 200, superframe=1)) for _ in range(2)]
    back_to_back(pair, span_end(slots[0]) + 3000)
    slots += pair

    # windows begin later than the longest flush (32,000 cycles, 5,334 samples)
    flush_at = span_end(pair[0]) + 1500
    late = [channel(rng, Slot(0, 1000, MOD_QPSK, 1, 0, 600, superframe=1)) for _ in range(2)]
    back_to_back(late, flush_at + 5334 + 700)
    slots += late

    # flushed while its payload burst is held, then one more slot
    written = channel(rng, Slot(0, 1000, MOD_QPSK, 1, 0, 1000, superframe=1, group=1))
    back_to_back([written], span_end(late[1]) + 3000)
    final = channel(rng, Slot(0, 1000, MOD_QPSK, 1, 0, 600, superframe=1, group=2))
    back_to_back([final], span_end(written) + 9000)
    return dict(slots=slots + [written, final], segments=[(0, 6)])


def gap(rng):
    slots = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1)) for _ in range(9)]
    end = back_to_back(slots[:6], 1000)
    back_to_back(slots[6:7], end + 1000)
    back_to_back(slots[7:], span_end(slots[6]) + 200)
    events = [
        (EVENT_SKIP, slots[1].rel_start + 400, 24),         # inside the data of slot 1
        (EVENT_SKIP, slots[3].rel_start + 2 * 400 + 4, 4),  # where the spans of 3 and 4 overlap
        (EVENT_SKIP, end + 400, 8),                         # idle, in no span
        (EVENT_SKIP, slots[7].rel_start - 24, 6),           # search window of slot 7, ahead of its burst
    ]
    return dict(slots=slots, segments=[(0, 6)], events=events)


def skip(rng):
    first = channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1))
    back_to_back([first], 1000)

    # The whole span of the second slot lies in counters skipped by a jump. A
    # decoy one buffer earlier, never posted, leaves a whole burst of the same
    # code in their words, so a stale read would decode another payload.
    inside = channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1))
    back_to_back([inside], span_end(first) + OVERWRITE + 200)
    decoy = channel(rng, Slot(inside.rel_start - OVERWRITE, 400, MOD_QPSK, 1, 0, 200, superframe=1, group=9))

    # The third loses the end of its burst to a jump whose gap lies past its span
    partial = channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1))
    back_to_back([partial], span_end(inside) + 1200)
    last = channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1))
    back_to_back([last], span_end(partial) + 1500)
    events = [
        (EVENT_SKIP, inside.rel_start - 332, 2 * inside.nsym + 664),
        (EVENT_SKIP, partial.rel_start + partial.nsym, partial.nsym + 300),
    ]
    return dict(slots=[first, inside, partial, last, decoy], segments=[(0, 6)], events=events)


def idle_overlap(rng):
    first = channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1))
    back_to_back([first], 1000)

    # Counter moved on by 20,000 with no samples lost, then a slot posted after
    # the jump. The jump waits until the first slot has decoded, because a jump
    # past a slot still being read drops it for overflow.
    jumped = channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1, group=1))
    back_to_back([jumped], span_end(first) + 3800)

    # a long idle stretch of real samples, then two slots posted after it
    idle = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1, group=2)) for _ in range(2)]
    back_to_back(idle, span_end(jumped) + OVERWRITE + 1200)
    events = [(EVENT_JUMP, span_end(first) + 3000, 20000)]
    return dict(slots=[first, jumped] + idle, events=events,
                segments=[(0, 6), (span_end(jumped) + 500, 2), (idle[0].rel_start - 1500, 6)])


# ----------------------------------------------------------------------------
# Random reset regression
# ----------------------------------------------------------------------------

# Roles of the regression entries, held in the group field
REGRESS_SLOT, REGRESS_REJECT, REGRESS_OVERLAP, REGRESS_LATE, REGRESS_FLUSH = 0, 1, 2, 3, 4


# The draw ignores the rate cap, which keeps the plans as they were. Every
# entry drawn here is parity-bad or breaks a rule checked before the cap.
def random_code(rng, nsym):
    from pbd_gen import code_params
    for _ in range(50):
        slot = Slot(0, nsym, int(rng.integers(0, 4)), int(rng.integers(0, 4)), int(rng.integers(0, 2)), 20,
                    superframe=1)
        e = code_params(slot)["e"]
        if e < 64:
            continue
        rate = rng.uniform(0.68, 0.76) if rng.random() < 0.4 else rng.uniform(0.1, 0.6)
        slot.a_bits = max(1, min(4000, int(rate * e)))
        par = code_params(slot, rate_cap=False)
        # K' close to E leaves too few parity bits to decode at any Es/N0.
        # The generator's encoder fails its own parity check on base graph 1 at Zc 104.
        if (par["supported"] and par["cb"] == 1 and par["kprime"] <= 0.8 * e
                and (par["bg2"] or par["zc"] != 104)):
            return slot
    return Slot(0, nsym, MOD_QPSK, 1, 0, 100, superframe=1)


# Unsupported entries break one rule each, parity-bad entries are otherwise good
def rejected_entry(rng, position):
    slot = random_code(rng, int(rng.integers(200, 900)))
    rule = int(rng.integers(0, 7))
    if rule == 0:
        slot.parity_flip = 1
    elif rule == 1:
        slot.rv = int(rng.integers(1, 4))
    elif rule == 2:
        slot.rsvd0 = int(rng.integers(1, 8))
    elif rule == 3:
        # The draw keeps its old range, so the plan after it is unchanged, and
        # values above the 10-bit field fold into it
        value = int(rng.integers(1, 4096))
        slot.rsvd1 = value if value < 1024 else value % 1023 + 1
    elif rule == 4:
        slot.nsym = int(rng.choice((63, 4097, 5000)))
    elif rule == 5:
        slot.a_bits = 0
    else:
        slot.a_bits = 4000
    slot.rel_start = position
    slot.kind = KIND_NONE
    slot.group = REGRESS_REJECT
    return slot


# A short code of one modulation and base graph. Base graph 1 needs A above
# 292 at a rate above 0.67, so those bursts are the longest of the plan.
def modcod_code(rng, modulation, bg2):
    from pbd_gen import QM, code_params, data_symbols
    qm = QM[modulation]
    for _ in range(200):
        pre = int(rng.choice(4, p=(0.7, 0.1, 0.1, 0.1)))
        pilots = int(rng.integers(0, 2))
        if bg2:
            syms = int(rng.integers(max(12, 40 // qm), 60 // qm + 24))
            a_bits = max(1, int(rng.uniform(0.1, 0.6) * syms * qm) - 24)
        else:
            a_bits = int(rng.integers(293, 340))
            syms = -(-int(rng.uniform(1.26, 1.45) * (a_bits + 24)) // qm)
        nsym = 32 * (pre + 1) + 16 + syms
        while data_symbols(nsym, pre, pilots)[1] < syms:
            nsym += 1
        slot = Slot(0, max(64, nsym), modulation, pre, pilots, a_bits, superframe=1)
        par = code_params(slot)
        if (par["supported"] and par["bg2"] == bg2 and par["kprime"] <= 0.8 * par["e"]
                and (bg2 or par["zc"] != 104)):
            return slot
    raise RuntimeError("no code for modulation {} base graph {}".format(modulation, 2 if bg2 else 1))


# Random Eulerian circuit through a directed multigraph on the eight MODCODs,
# by Hierholzer's method. edges[a] holds the labelled edges leaving a.
def euler_circuit(rng, edges, first):
    pending = {node: [edges[node][n] for n in rng.permutation(len(edges[node]))] for node in edges}
    stack = [(first, None)]
    circuit = []
    while stack:
        node, label = stack[-1]
        if pending[node]:
            target, next_label = pending[node].pop()
            stack.append((target, next_label))
        else:
            circuit.append(stack.pop())
    circuit.reverse()
    return circuit


OUTCOME_LABELS = ("good", "bad", "not_detected", "rejected", "dropped")


# Every MODCOD-to-MODCOD transition once with every outcome, on each
# instance. The plan walks a random Eulerian circuit over the transitions of
# the first five outcomes, each slot made to give its outcome: a burst at 15
# to 18 dB, a burst sent with its CRC24A inverted, noise alone, an entry that
# overlaps the slot before it or arrives late, and a burst with skipped
# counters. A closed circuit of flushed slots, spliced in between two idle
# stretches, gives the flushed outcome, because the testbench flushes again
# and again while those slots pass.
def regress(rng):
    from pbd_gen import KIND_BAD_CRC
    modcods = [(modulation, bg2) for modulation in range(4) for bg2 in (0, 1)]
    edges = {a: [(b, label) for b in modcods for label in OUTCOME_LABELS] for a in modcods}
    main = euler_circuit(rng, edges, modcods[int(rng.integers(0, 8))])
    splice = int(rng.integers(len(main) // 3, 2 * len(main) // 3))
    flush_edges = {a: [(b, "flushed") for b in modcods] for a in modcods}
    flushed = euler_circuit(rng, flush_edges, main[splice][0])[1:]
    walk = [(main[0][0], "good")] + main[1:splice + 1] + flushed + main[splice + 1:]

    slots = []
    events = []
    position = 1000
    last_air = None
    for index, (modcod, label) in enumerate(walk):
        slot = modcod_code(rng, *modcod)
        if label == "rejected":
            # only behind a slot of the air, so that it has one to overlap
            use_late = last_air is not None and last_air.rel_start > 45000 and rng.random() < 0.5
            if use_late:
                slot.rel_start = last_air.rel_start - 40000
                slot.group = REGRESS_LATE
            else:
                slot.rel_start = last_air.rel_start + int(rng.integers(2, 2 * last_air.nsym))
                slot.group = REGRESS_OVERLAP
            slot.kind = KIND_NONE
            slots.append(slot)
            continue

        if label == "flushed" and walk[index - 1][1] != "flushed":
            position += 4000
        if label != "flushed" and index > 0 and walk[index - 1][1] == "flushed":
            position += 3000
        channel(rng, slot, esn0_db=float(rng.uniform(15.0, 18.0)))
        if label == "bad":
            slot.kind = KIND_BAD_CRC
        elif label == "not_detected":
            slot.kind = KIND_EMPTY
        elif label == "dropped":
            events.append((EVENT_SKIP, position + slot.nsym, int(rng.integers(4, 40))))
        elif label == "flushed":
            slot.group = REGRESS_FLUSH
        slot.rel_start = position
        slots.append(slot)
        last_air = slot
        position += 2 * (slot.nsym + int(rng.integers(8, 40)))

        # unsupported and parity-bad entries stay outside the cross
        if label not in ("flushed",) and rng.random() < 0.06:
            slots.append(rejected_entry(rng, slot.rel_start))
    return dict(slots=slots, segments=[(0, 6)], events=events)


SCENARIOS = dict(e2e_qpsk=e2e_qpsk, reset=reset, regs=regs, commit=commit, reject=reject, muted=muted,
                 b2b_long=b2b_long, wrap=wrap, overflow=overflow, flush=flush, gap=gap, skip=skip,
                 idle_overlap=idle_overlap, regress=regress)

# error, interrupt and mixed-traffic cases
from pbd_scenarios_err import ERR_SCENARIOS  # noqa: E402

SCENARIOS.update(ERR_SCENARIOS)


# ----------------------------------------------------------------------------
# Target campaigns
# ----------------------------------------------------------------------------

from pbd_gen import MOD_16APSK  # noqa: E402

TARGET_GUARD = 32

# Modulation, preamble code, pilots and payload bits of the campaign codes
CODE_QPSK_13 = (MOD_QPSK, 1, 1, 576)
CODE_APSK_34 = (MOD_16APSK, 1, 1, 2592)
CODE_QPSK_15 = (MOD_QPSK, 3, 1, 322)
CODE_QPSK_12 = (MOD_QPSK, 1, 1, 800)

# Five code blocks of base graph 1 at Zc = 112 in a 4,096-symbol burst, at the
# code rate of CODE_APSK_34. Rate 3/4 exactly would give K' = 2,285 and Zc = 104,
# for which the encoder cannot make a base-graph-1 code word.
CODE_APSK_34_MCB = (MOD_16APSK, 1, 1, 11384)
MCB_NSYM         = 4096
PAY_SLOT_2048    = 2

# 10% burst error points of the float receiver (1,000 symbols, pilots on, 1%
# offset for the loss codes and 2% for rate 1/5), measured before any RTL run.
# The loss grid runs from 0.4 dB below to 0.8 dB above them in 0.2 dB steps.
FLOAT_10PCT_QPSK_13 = 0.5
FLOAT_10PCT_APSK_34 = 11.2
FLOAT_10PCT_QPSK_15 = -1.3
FLOAT_10PCT_APSK_34_MCB = 11.8

ESN0_POINTS = (0.0, 2.5, 5.0, 7.5, 10.0, 12.5, 15.0)


def target_burst(rng, code, esn0_db, foff, group=0, nsym=1000):
    modulation, pre, pilots, a_bits = code
    slot = Slot(0, nsym, modulation, pre, pilots, a_bits, superframe=1, group=group, esn0_db=esn0_db)
    slot.tau = float(rng.uniform(-0.5, 0.5))
    slot.foff = float(foff)
    return slot


def shuffled(rng, slots, guard=TARGET_GUARD):
    slots = [slots[n] for n in rng.permutation(len(slots))]
    back_to_back(slots, 0, guard=guard)
    return slots


def target_loss(rng, code, centre, per_point, nsym=1000, pay_slot=0, mf_sel=3):
    points = [round(centre + 0.2 * n, 2) for n in range(-2, 5)]
    slots = [target_burst(rng, code, esn0, 0.01 * rng.choice((-1, 1)), group=p, nsym=nsym)
             for p, esn0 in enumerate(points) for _ in range(per_point)]
    return dict(slots=shuffled(rng, slots), segments=[(0, 6)], floor_esn0_db=points[0], pay_slot=pay_slot,
                mf_sel=mf_sel)


# Burst starts are drawn over the whole timing window of plus or minus 8 symbols
def target_detect(rng, bursts, empty):
    slots = [target_burst(rng, CODE_QPSK_15, FLOAT_10PCT_QPSK_15, 0.02 * rng.choice((-1, 1)))
             for _ in range(bursts)]
    for slot in slots:
        slot.tau = float(rng.uniform(-8.0, 8.0))
    slots += [Slot(0, 200, MOD_QPSK, 3, 0, 20, superframe=1, kind=KIND_EMPTY, group=1,
                   esn0_db=FLOAT_10PCT_QPSK_15) for _ in range(empty)]
    return dict(slots=shuffled(rng, slots), segments=[(0, 6)], floor_esn0_db=FLOAT_10PCT_QPSK_15)


# Early stop is off in this run, so every decode takes 20 iterations. The
# pi/2-BPSK entry decodes all 42 layers of base graph 2. The 1,000-symbol
# bursts are followed by the multi-block stream of top_mcb_throughput, once:
# 4,096-symbol bursts of every constellation and two-block 16APSK bursts
# with Zc = 72 and 7 to 42 layers.
THROUGHPUT_CODES = ((MOD_PI2BPSK, 0, 0, 20), CODE_QPSK_15, CODE_QPSK_13, (MOD_8PSK, 1, 1, 1200), CODE_APSK_34)


def target_throughput(rng, count=50):
    from pbd_scenarios_mcb import PAY_SLOT_2048, throughput_stream
    slots = [target_burst(rng, THROUGHPUT_CODES[n % len(THROUGHPUT_CODES)], 15.0, rng.uniform(-0.005, 0.005))
             for n in range(count)]
    slots += throughput_stream(rng, 1)
    back_to_back(slots, 0)
    return dict(slots=slots, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


# Noise outside every burst stays at the 15 dB floor, and the matched filter
# lets it into the first and last symbols, so the known symbols at the burst
# edges see slightly less noise than the stated Es/N0 at the low points.
def target_esn0(rng, per_point, points=ESN0_POINTS, mf_sel=3):
    slots = []
    for pre in (1, 3, 0):
        code = (CODE_QPSK_12[0], pre, CODE_QPSK_12[2], CODE_QPSK_12[3])
        for p, esn0 in enumerate(points):
            slots += [target_burst(rng, code, esn0, rng.uniform(-0.01, 0.01), group=16 * pre + p)
                      for _ in range(per_point)]
    return dict(slots=shuffled(rng, slots), segments=[(0, 6)], mf_sel=mf_sel)


SCENARIOS.update(
    target_loss_qpsk=lambda rng: target_loss(rng, CODE_QPSK_13, FLOAT_10PCT_QPSK_13, 20),
    target_loss_apsk=lambda rng: target_loss(rng, CODE_APSK_34, FLOAT_10PCT_APSK_34, 20),
    target_loss_qpsk_full=lambda rng: target_loss(rng, CODE_QPSK_13, FLOAT_10PCT_QPSK_13, 300),
    target_loss_apsk_full=lambda rng: target_loss(rng, CODE_APSK_34, FLOAT_10PCT_APSK_34, 300),
    target_loss_mcb=lambda rng: target_loss(rng, CODE_APSK_34_MCB, FLOAT_10PCT_APSK_34_MCB, 12, MCB_NSYM,
                                            PAY_SLOT_2048),
    target_loss_mcb_full=lambda rng: target_loss(rng, CODE_APSK_34_MCB, FLOAT_10PCT_APSK_34_MCB, 300, MCB_NSYM,
                                                 PAY_SLOT_2048),
    target_detect=lambda rng: target_detect(rng, 60, 200),
    target_detect_full=lambda rng: target_detect(rng, 500, 2000),
    target_throughput=target_throughput,
    target_esn0=lambda rng: target_esn0(rng, 12, ESN0_POINTS[::2]),
    target_esn0_full=lambda rng: target_esn0(rng, 40))

# The same campaigns at the other roll-offs. The suffix names the roll-off
# (r005 is 0.05), and the loss grid keeps the 10% point of roll-off 0.35.
SCENARIOS.update(
    target_loss_apsk_r005=lambda rng: target_loss(rng, CODE_APSK_34, FLOAT_10PCT_APSK_34, 20, mf_sel=0),
    target_loss_apsk_full_r005=lambda rng: target_loss(rng, CODE_APSK_34, FLOAT_10PCT_APSK_34, 300, mf_sel=0),
    target_esn0_r005=lambda rng: target_esn0(rng, 12, ESN0_POINTS[::2], mf_sel=0),
    target_esn0_full_r005=lambda rng: target_esn0(rng, 40, mf_sel=0),
    target_esn0_full_r010=lambda rng: target_esn0(rng, 40, mf_sel=1),
    target_esn0_full_r020=lambda rng: target_esn0(rng, 40, mf_sel=2))

from pbd_scenarios_acc import ACCURACY_SCENARIOS  # noqa: E402

SCENARIOS.update(ACCURACY_SCENARIOS)

from pbd_scenarios_status import STATUS_SCENARIOS  # noqa: E402

SCENARIOS.update(STATUS_SCENARIOS)

from pbd_scenarios_mcb import MCB_SCENARIOS  # noqa: E402

SCENARIOS.update(MCB_SCENARIOS)

from pbd_scenarios_flush import FLUSH_SCENARIOS  # noqa: E402

SCENARIOS.update(FLUSH_SCENARIOS)

from pbd_scenarios_rate import RATE_SCENARIOS  # noqa: E402

SCENARIOS.update(RATE_SCENARIOS)

from pbd_scenarios_bounds import BOUNDS_SCENARIOS  # noqa: E402

SCENARIOS.update(BOUNDS_SCENARIOS)
