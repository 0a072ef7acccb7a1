# ============================================================================
# pbd_scenarios_mcb.py : plans of the multi-code-block tests
# ============================================================================

from pbd_gen import (KCB_BG1, KCB_BG2, MOD_16APSK, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, PILOT_FIRST, QM, Slot,
                     code_params)
from pbd_scenarios import back_to_back, channel

# Every plan here uses the 2,048-byte payload slot
PAY_SLOT_2048 = 2

# Es/N0 far above the decode threshold of each constellation at the rates used
MCB_ESN0 = {MOD_PI2BPSK: 15.0, MOD_QPSK: 15.0, MOD_8PSK: 19.0, MOD_16APSK: 22.0}

# Highest code rate K' / E_r drawn for each base graph
RATE_MAX = {0: 0.85, 1: 0.67}

# Es/N0 of the base-graph-1 code above that rate (K' / E_r of 0.87)
HIGH_RATE_ESN0 = 22.0

# The same code far above the accuracy range, where the reported Es/N0
# fell 3.2 dB short
HIGH_RATE_ESN0_TOP = 28.0


# ----------------------------------------------------------------------------
# Code search
# ----------------------------------------------------------------------------

def block_starts(par):
    """First data symbol of every block after block 0."""
    starts = []
    first = 0
    for e_len in par["e_blocks"][:-1]:
        first += e_len // par["qm"]
        starts.append(first)
    return starts


# Data symbol m follows a pilot block when m is a multiple of the data
# symbols per pilot period
def boundary_in_pilots(par):
    return any(m % PILOT_FIRST == 0 for m in block_starts(par))


def multi_block_code(rng, modulation, blocks, bg2, pilot_boundary=False, tries=4000):
    """A decodable code of the given constellation, block count and base
    graph, with known bits and an uneven E_r split where the draw finds one."""
    qm = QM[modulation]
    kcb = KCB_BG2 if bg2 else KCB_BG1
    a_low = (blocks - 1) * (kcb - 24) - 24 + 1
    a_high = blocks * (kcb - 24) - 24
    best = None
    for attempt in range(tries):
        pre = int(rng.integers(0, 4))
        pilots = 1 if pilot_boundary else int(rng.integers(0, 2))
        nsym = int(rng.integers(400, 4097))
        a_bits = int(rng.integers(a_low, a_high + 1))
        slot = Slot(0, nsym, modulation, pre, pilots, a_bits, superframe=1)
        par = code_params(slot, PAY_SLOT_2048)
        if not par["supported"] or par["cb"] != blocks or par["bg2"] != bg2:
            continue
        if par["kprime"] > RATE_MAX[bg2] * par["e"] or (not bg2 and par["zc"] == 104):
            continue
        if pilot_boundary and not boundary_in_pilots(par):
            continue
        wanted = par["known"] > 0 and par["e_split"] < blocks
        if wanted or attempt == tries - 1:
            return slot
        if best is None:
            best = slot
    if best is None:
        raise RuntimeError("no {}-block code for {} on base graph {}".format(blocks, qm, 2 if bg2 else 1))
    return best


# The lowest code rate with the given block count on base graph 1 in a
# 4,096-symbol burst without pilots
def high_rate_code(modulation, blocks):
    best = None
    for a_bits in range((blocks - 1) * (KCB_BG1 - 24), blocks * (KCB_BG1 - 24)):
        slot = Slot(0, 4096, modulation, 0, 0, a_bits, superframe=1)
        par = code_params(slot, PAY_SLOT_2048)
        if not par["supported"] or par["cb"] != blocks or par["bg2"] or par["zc"] == 104:
            continue
        if best is None or par["kprime"] / par["e"] < best[0]:
            best = (par["kprime"] / par["e"], slot)
    if best is None:
        raise RuntimeError("no {}-block code on base graph 1 for modulation {}".format(blocks, modulation))
    return best[1]


# Block counts that the rules allow for each constellation and base graph in
# a 4,096-symbol burst. Base graph 1 stops one short of the rules' limit for
# 16APSK (6 blocks), which needs K' / E_r above 0.85 and is drawn apart by
# high_rate_code. Five 8PSK blocks would need K' + 2 Zc above E_0, so the
# rate cap refuses every such code.
HIGH_RATE_CODES = ((MOD_16APSK, 6),)
def allowed_blocks(modulation, bg2):
    highest = {(MOD_PI2BPSK, 1): 3, (MOD_QPSK, 1): 5, (MOD_8PSK, 1): 7, (MOD_16APSK, 1): 9,
               (MOD_PI2BPSK, 0): 2, (MOD_QPSK, 0): 3, (MOD_8PSK, 0): 4, (MOD_16APSK, 0): 5}
    return range(2, highest[(modulation, bg2)] + 1)


# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------

# Every block count from 2 up for every constellation and base graph. The
# first base-graph-2 code of each constellation puts a block boundary at a
# pilot block.
def mcb_basic(rng):
    slots = []
    for modulation in (MOD_PI2BPSK, MOD_QPSK, MOD_8PSK, MOD_16APSK):
        for bg2 in (1, 0):
            for blocks in allowed_blocks(modulation, bg2):
                pilot_boundary = bg2 == 1 and blocks == 2
                code = multi_block_code(rng, modulation, blocks, bg2, pilot_boundary)
                slots.append(channel(rng, code, esn0_db=MCB_ESN0[modulation]))
    for modulation, blocks in HIGH_RATE_CODES:
        slots.append(channel(rng, high_rate_code(modulation, blocks), esn0_db=HIGH_RATE_ESN0))
    back_to_back(slots, 0)
    return dict(slots=slots, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


# One block sent as random bits in some bursts, good bursts around them
def mcb_fail(rng):
    plan = [(MOD_QPSK, 2, 1, 0), (MOD_16APSK, 3, 1, -1), (MOD_16APSK, 3, 1, 1), (MOD_8PSK, 4, 1, 3),
            (MOD_QPSK, 2, 0, -1), (MOD_16APSK, 5, 0, 2), (MOD_8PSK, 2, 1, -1)]
    slots = []
    for modulation, blocks, bg2, fail in plan:
        code = multi_block_code(rng, modulation, blocks, bg2)
        code.fail_block = fail
        slots.append(channel(rng, code, esn0_db=MCB_ESN0[modulation]))
    back_to_back(slots, 0)
    return dict(slots=slots, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


# Three base-graph-2 blocks of all 42 layers, so that with 32 iterations and
# no early stop the decoder holds one block while the next waits in its queue
# and rate recovery waits for a buffer
def split_burst(rng, group):
    slot = Slot(0, 3270, MOD_16APSK, 0, 0, 2490, superframe=1, group=group)
    return channel(rng, slot, esn0_db=MCB_ESN0[MOD_16APSK])


# Six blocks in a 4,096-symbol burst. Behind a full report ring pbd_out,
# the decoder's output and the decoder each hold a block and the queue a
# fourth, so rate recovery still waits for a buffer and the burst's samples
# stay protected until they are overwritten. Three blocks would all get
# through.
def drop_burst(rng, group):
    slot = Slot(0, 4096, MOD_16APSK, 0, 0, 7000, superframe=1, group=group)
    return channel(rng, slot, esn0_db=MCB_ESN0[MOD_16APSK])


def follow_burst(rng, group):
    code = multi_block_code(rng, MOD_QPSK, 2, 1)
    code.group = group
    return channel(rng, code, esn0_db=MCB_ESN0[MOD_QPSK])


# Groups: 0 flushed burst and the burst after it, 1 burst dropped for
# overflow, 2 burst after the drop, 3 burst under way at a reset, 4 burst
# after the reset, 5 burst flushed behind a full report ring, 6 burst after
# it. The gaps leave room for the flush, the held ring and the controller's
# restart.
def mcb_flush(rng):
    flushed = split_burst(rng, 0)
    after_flush = follow_burst(rng, 0)
    dropped = drop_burst(rng, 1)
    after_drop = follow_burst(rng, 2)
    reset = split_burst(rng, 3)
    after_reset = follow_burst(rng, 4)
    held = drop_burst(rng, 5)
    after_held = follow_burst(rng, 6)
    position = 1000
    for slot, gap in ((flushed, 12000), (after_flush, 6000), (dropped, 24000), (after_drop, 6000),
                      (reset, 40000), (after_reset, 12000), (held, 12000), (after_held, 2000)):
        slot.rel_start = position
        position += 2 * slot.nsym + gap
    slots = [flushed, after_flush, dropped, after_drop, reset, after_reset, held, after_held]
    return dict(slots=slots, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


# Back-to-back bursts of the overload case of the design review: every job
# runs 42 layers, and 32 iterations without early stop take longer than
# the air time, so slots must drop
def mcb_overload(rng, count=40):
    slots = [split_burst(rng, 0) for _ in range(count)]
    back_to_back(slots, 0)
    return dict(slots=slots, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


# Back-to-back multi-block bursts at 8 Msym/s for 20 iterations without
# early stop: 4,096-symbol bursts of every constellation, and 16APSK bursts
# with Zc = 72 (P = 32, pilots off) whose jobs run from 7 to all 42 layers
THROUGHPUT_LONG = ((MOD_PI2BPSK, 1), (MOD_QPSK, 1), (MOD_8PSK, 1), (MOD_16APSK, 1), (MOD_QPSK, 0),
                   (MOD_8PSK, 0), (MOD_16APSK, 0))
THROUGHPUT_ZC72 = ((560, 1260), (700, 1300), (900, 1280), (1100, 1340), (1300, 1260), (1500, 1368),
                   (1786, 1260), (1786, 1300))


def long_burst(rng, modulation, bg2):
    for _ in range(4000):
        pre = int(rng.integers(0, 4))
        pilots = int(rng.integers(0, 2))
        slot = Slot(0, 4096, modulation, pre, pilots, 0, superframe=1)
        g = code_params(slot, PAY_SLOT_2048)["g"]
        rate = rng.uniform(0.45, 0.62) if bg2 else rng.uniform(0.72, 0.82)
        slot.a_bits = int(rate * g) - 24
        par = code_params(slot, PAY_SLOT_2048)
        if (par["supported"] and par["cb"] > 1 and par["bg2"] == bg2 and par["kprime"] <= RATE_MAX[bg2] * par["e"]
                and (bg2 or par["zc"] != 104)):
            return slot
    raise RuntimeError("no 4,096-symbol code for modulation {}".format(modulation))


def throughput_stream(rng, repeats):
    slots = []
    for modulation, bg2 in THROUGHPUT_LONG:
        slots.append(channel(rng, long_burst(rng, modulation, bg2), esn0_db=MCB_ESN0[modulation]))
    for nsym, a_bits in THROUGHPUT_ZC72 * repeats:
        slot = Slot(0, nsym, MOD_16APSK, 0, 0, a_bits, superframe=1, group=1)
        par = code_params(slot, PAY_SLOT_2048)
        if not par["supported"] or par["zc"] != 72 or par["cb"] != 2:
            raise RuntimeError("throughput code N {} A {} is not a two-block Zc 72 code".format(nsym, a_bits))
        slots.append(channel(rng, slot, esn0_db=MCB_ESN0[MOD_16APSK]))
    return [slots[n] for n in rng.permutation(len(slots))]


# The high-rate code of mcb_basic at 28 dB
def mcb_high_esn0(rng):
    slots = [channel(rng, high_rate_code(modulation, blocks), esn0_db=HIGH_RATE_ESN0_TOP)
             for modulation, blocks in HIGH_RATE_CODES]
    back_to_back(slots, 0)
    return dict(slots=slots, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


def mcb_throughput(rng):
    order = throughput_stream(rng, 2)
    back_to_back(order, 0)
    return dict(slots=order, segments=[(0, 6)], pay_slot=PAY_SLOT_2048)


MCB_SCENARIOS = dict(mcb_basic=mcb_basic, mcb_fail=mcb_fail, mcb_flush=mcb_flush, mcb_overload=mcb_overload,
                     mcb_throughput=mcb_throughput, mcb_high_esn0=mcb_high_esn0)
