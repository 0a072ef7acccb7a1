# ============================================================================
# pbd_scenarios_err.py : plans of the error and mixed-traffic tests
# ============================================================================

from pbd_gen import (KIND_BURST, KIND_EMPTY, KIND_NONE, MOD_16APSK, MOD_8PSK, MOD_PI2BPSK, MOD_QPSK, Slot,
                     code_params)
from pbd_scenarios import back_to_back, channel, span_end

SLOW_INTERVAL = 192  # 0.25 Msym/s at 96 MHz and two samples per symbol


# ----------------------------------------------------------------------------
# ECC injection: one slot per planted error, decodes far apart
# ----------------------------------------------------------------------------

def ecc(rng):
    slots = []
    for index in range(7):
        slot = channel(rng, Slot(1000 + 7000 * index, 600, MOD_QPSK, 1, 0, 200, superframe=1, group=index))
        slots.append(slot)
    return dict(slots=slots, segments=[(0, 6)])


# ----------------------------------------------------------------------------
# Watchdogs: a flush during a payload burst, then stalls on pbd_out
# ----------------------------------------------------------------------------

def wdog(rng):
    first = channel(rng, Slot(1000, 1000, MOD_QPSK, 1, 0, 1000, superframe=1, group=0))
    held = channel(rng, Slot(span_end(first) + 8000, 600, MOD_QPSK, 1, 0, 200, superframe=1, group=1))
    after = channel(rng, Slot(span_end(held) + 3000, 600, MOD_QPSK, 1, 0, 200, superframe=1, group=2))
    b_stall = channel(rng, Slot(span_end(after) + 9000, 400, MOD_QPSK, 1, 0, 200, superframe=1, group=3))
    w_stall = channel(rng, Slot(span_end(b_stall) + 9000, 800, MOD_QPSK, 1, 0, 1000, superframe=1, group=4))

    # the stream stops inside the search window of the held slot
    hold_at = held.rel_start + 20
    return dict(slots=[first, held, after, b_stall, w_stall],
                segments=[(0, 6), (hold_at, 40000), (hold_at + 1, 6)])


# At 0.25 Msym/s and the suggested limits: a 1,000-symbol burst that must not
# trip pbd_estim while it waits for the unique word, then the stream held
# inside the data region of the next burst, which must
def wdog_slow(rng):
    long = channel(rng, Slot(1000, 1000, MOD_QPSK, 1, 0, 600, superframe=1, group=0))
    held = channel(rng, Slot(span_end(long) + 400, 600, MOD_QPSK, 1, 0, 200, superframe=1, group=1))
    after = channel(rng, Slot(span_end(held) + 400, 300, MOD_QPSK, 1, 0, 100, superframe=1, group=2))
    hold_at = held.rel_start + 800
    return dict(slots=[long, held, after],
                segments=[(0, 6), (long.rel_start - 300, SLOW_INTERVAL), (hold_at, 160000),
                          (hold_at + 1, SLOW_INTERVAL)])


# A watchdog flush while a long decode runs: the stream stops in the data
# region of the next slot about 10,000 cycles after the decoding slot's span
# has been written, and only pbd_estim has a short limit
def wdog_decode(rng):
    decoding = channel(rng, Slot(1000, 444, MOD_PI2BPSK, 0, 0, 20, superframe=1, group=0))
    held = channel(rng, Slot(span_end(decoding) + 700, 300, MOD_QPSK, 1, 0, 100, superframe=1, group=1))
    after = channel(rng, Slot(span_end(held) + 3000, 300, MOD_QPSK, 1, 0, 100, superframe=1, group=2))
    hold_at = held.rel_start + 300
    return dict(slots=[decoding, held, after], segments=[(0, 6), (hold_at, 40000), (hold_at + 1, 6)])


# At 0.25 Msym/s with a short limit on pbd_detect: a burst whose search window
# takes far longer to arrive than the limit, then the stream held inside the
# search window of the next burst
def wdog_detect(rng):
    first = channel(rng, Slot(1000, 240, MOD_QPSK, 3, 0, 60, superframe=1, group=0))
    held = channel(rng, Slot(span_end(first) + 100, 240, MOD_QPSK, 3, 0, 60, superframe=1, group=1))
    after = channel(rng, Slot(span_end(held) + 100, 240, MOD_QPSK, 3, 0, 60, superframe=1, group=2))
    hold_at = held.rel_start + 20
    return dict(slots=[first, held, after],
                segments=[(0, 6), (first.rel_start - 300, SLOW_INTERVAL), (hold_at, 40000),
                          (hold_at + 1, SLOW_INTERVAL)])


# ----------------------------------------------------------------------------
# Contention slots
# ----------------------------------------------------------------------------

def contention(rng):
    def terminal(tau, gain_db=0.0, group=0):
        slot = channel(rng, Slot(0, 600, MOD_QPSK, 1, 0, 200, superframe=1, contention=1, group=group))
        slot.tau = tau
        slot.gain_db = gain_db
        return slot

    # The interferers are never posted: each sits 2 dB below the posted
    # terminal of its slot with the same descriptor and another payload.
    far = terminal(-6.2)
    close = terminal(0.3)
    alone = terminal(0.1)
    empty = Slot(0, 600, MOD_QPSK, 1, 0, 200, superframe=1, contention=1, kind=KIND_EMPTY)
    posted = [far, close, alone, empty]
    back_to_back(posted, 1000, guard=600)
    far_other = terminal(5.8, -2.0, group=9)
    close_other = terminal(3.4, -2.0, group=9)
    far_other.rel_start = far.rel_start
    close_other.rel_start = close.rel_start
    return dict(slots=posted + [far_other, close_other], segments=[(0, 6)])


# ----------------------------------------------------------------------------
# Mixed MODCODs with a base-graph and lifting-size change on every slot
# ----------------------------------------------------------------------------

# modulation, symbols, preamble code, pilots, payload bits, superframe
MIXED_FAST = ((MOD_QPSK, 400, 0, 0, 520, 1), (MOD_8PSK, 500, 1, 1, 300, 1), (MOD_16APSK, 600, 2, 1, 1300, 1),
              (MOD_PI2BPSK, 700, 3, 0, 100, 1), (MOD_QPSK, 1000, 1, 1, 1200, 2), (MOD_8PSK, 300, 0, 0, 200, 2),
              (MOD_16APSK, 400, 1, 0, 900, 2), (MOD_QPSK, 800, 2, 1, 400, 3), (MOD_PI2BPSK, 1200, 0, 0, 800, 3),
              (MOD_QPSK, 500, 3, 0, 150, 3))
MIXED_SLOW = ((MOD_16APSK, 160, 0, 0, 320, 4), (MOD_8PSK, 128, 0, 0, 60, 4))


def mixed_slot(rng, entry):
    modulation, nsym, pre, pilots, a_bits, superframe = entry
    esn0 = 18.0 if modulation == MOD_16APSK else 15.0
    return channel(rng, Slot(0, nsym, modulation, pre, pilots, a_bits, superframe=superframe, group=superframe),
                   esn0_db=esn0)


def mixed(rng):
    fast = [mixed_slot(rng, entry) for entry in MIXED_FAST]
    end = back_to_back(fast, 1000)
    slow = [mixed_slot(rng, entry) for entry in MIXED_SLOW]
    slow_start = end + 600
    back_to_back(slow, slow_start)

    # every slot changes base graph and lifting size
    params = [code_params(slot) for slot in fast + slow]
    for before, now in zip(params, params[1:]):
        if not now["supported"] or now["bg2"] == before["bg2"] or now["zc"] == before["zc"]:
            raise RuntimeError("mixed plan: a slot keeps its base graph or lifting size")

    # the sample counter wraps inside the fifth burst
    return dict(slots=fast + slow, segments=[(0, 6), (slow_start - 256, SLOW_INTERVAL)],
                wrap_at=fast[4].rel_start + 700)


# ----------------------------------------------------------------------------
# Roll-off sets switched by superframe
# ----------------------------------------------------------------------------

def rolloff(rng):
    slots = []
    position = 1000
    for mf_sel in range(4):
        group = [channel(rng, Slot(0, 500, MOD_16APSK, 1, 1, 1000, superframe=mf_sel + 1, group=mf_sel + 1,
                                   mf_sel=mf_sel), esn0_db=20.0) for _ in range(2)]
        position = back_to_back(group, position) + 3000
        slots += group
    return dict(slots=slots, segments=[(0, 6)])


# ----------------------------------------------------------------------------
# Flushes under traffic, interrupts and scrub
# ----------------------------------------------------------------------------

def flush_random(rng):
    slots = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1)) for _ in range(14)]
    back_to_back(slots, 1000, guard=200)
    return dict(slots=slots, segments=[(0, 6)])


def irq(rng):
    template = Slot(1000, 300, MOD_QPSK, 1, 0, 100, superframe=1, kind=KIND_NONE)
    return dict(slots=[template], segments=[(0, 6)], tail=64)


def scrub(rng):
    slots = [channel(rng, Slot(0, 400, MOD_QPSK, 1, 0, 200, superframe=1)) for _ in range(2)]
    back_to_back(slots, 12000, guard=400)
    return dict(slots=slots, segments=[(0, 6)])


# ----------------------------------------------------------------------------
# Cover points that random plans reach only by chance
# ----------------------------------------------------------------------------

LIFTING = (2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 26, 28, 30, 32, 36, 40, 44, 48,
           52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128)


# The shortest slot with pilots whose data region is layout modulo 64 and
# whose code has the given base graph and lifting size
def lifting_code(bg2, zc, layout):
    from pbd_gen import lifting_size
    best = None
    for modulation in (MOD_16APSK, MOD_8PSK, MOD_QPSK):
        qm = (1, 2, 3, 4)[modulation]
        for a_bits in range(1, 2793):
            kprime = a_bits + 24
            if bg2:
                kb = 10 if kprime > 640 else 9 if kprime > 560 else 8 if kprime > 192 else 6
            else:
                kb = 22
            if (bg2 and kprime > 1280) or (not bg2 and a_bits <= 292) or lifting_size(kb, kprime)[0] != zc:
                continue
            e_low = -(-5 * kprime // 4)
            if bg2 and a_bits > 292:
                e_low = max(e_low, -(-100 * a_bits // 67))
            e_high = e_low + 64 * qm if bg2 else -(-100 * a_bits // 67) - 1
            for region in range(layout, 4200, 64):
                slot = Slot(0, 32 + 16 + region, modulation, 0, 1, a_bits, superframe=1)
                par = code_params(slot)
                if par["e"] > e_high:
                    break
                if par["e"] < e_low or slot.nsym < 64 or slot.nsym > 4096:
                    continue
                if par["supported"] and par["bg2"] == bg2 and par["zc"] == zc:
                    if best is None or slot.nsym < best.nsym:
                        best = slot
                    break
            if best is not None and best.modulation == modulation:
                break
    if best is None:
        raise RuntimeError("no code for base graph {} and Zc {}".format(2 if bg2 else 1, zc))
    return best


# QPSK and 16APSK codes with small Zc whose data symbols, S, lie a few
# symbols off the non-filler length of the circular buffer, so that two
# cursors of rate recovery finish the same buffer row that many symbols apart
def cursor_code(modulation, offset):
    for a_bits in range(8, 200):
        for nsym in range(64, 1200):
            slot = Slot(0, nsym, modulation, 0, 0, a_bits, superframe=1)
            par = code_params(slot)
            if not par["supported"] or par["data_syms"] * par["qm"] != par["e"]:
                continue
            span = par["ncb"] - par["filler"]
            if par["data_syms"] == span + offset:
                return slot
            if par["data_syms"] > span + offset:
                break
    raise RuntimeError("no code with cursor offset {}".format(offset))


def cover(rng):
    from pbd_gen import KIND_BAD_CRC
    # entry 0 is fetched with an error response
    slots = [channel(rng, Slot(0, 200, MOD_QPSK, 0, 0, 60, superframe=1, kind=KIND_NONE))]
    targets = [(bg2, zc) for bg2 in (0, 1) for zc in LIFTING if zc >= (5 if bg2 else 15)]
    layouts = list(rng.permutation(64))
    while len(layouts) < len(targets):
        layouts.append(int(rng.integers(0, 64)))
    for index, (bg2, zc) in enumerate(targets):
        slot = channel(rng, lifting_code(bg2, zc, int(layouts[index])), esn0_db=16.0)
        # The generator cannot encode base graph 1 at Zc 104, so that slot
        # carries bits that are no code word and must decode BAD
        if not bg2 and zc == 104:
            slot.kind = KIND_BAD_CRC
        slots.append(slot)
    for layout in layouts[len(targets):]:
        slots.append(channel(rng, lifting_code(1, 8, int(layout)), esn0_db=16.0))
    for modulation in (MOD_QPSK, MOD_16APSK):
        for offset in (-4, -3, -2, -1, 1, 2, 3, 4):
            slots.append(channel(rng, cursor_code(modulation, offset), esn0_db=16.0))
    back_to_back(slots, 1000, guard=24)
    return dict(slots=slots, segments=[(0, 6)])


ERR_SCENARIOS = dict(cover=cover, ecc=ecc, wdog=wdog, wdog_slow=wdog_slow, wdog_decode=wdog_decode,
                     wdog_detect=wdog_detect, contention=contention, mixed=mixed,
                     rolloff=rolloff, flush_random=flush_random, irq=irq, scrub=scrub)

__all__ = ["ERR_SCENARIOS", "KIND_BURST"]
