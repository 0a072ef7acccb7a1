# ============================================================================
# pbd_scenarios_flush.py : plans of the held-ring flush tests
# ============================================================================

from pbd_gen import MOD_QPSK, Slot
from pbd_scenarios import back_to_back, channel, span_end

# Longest flush of the interface specification at 6 cycles a sample
FLUSH_SAMPLES = 5334

# The stream stops this many cycles in the search window of the last held
# slot, long enough for a pbd_detect watchdog of 4,000 cycles and the whole
# flush bound after it
WDOG_HOLD = 60000

HELD_SLOTS = 10


def short_burst(rng, group):
    return channel(rng, Slot(0, 200, MOD_QPSK, 1, 0, 100, superframe=1, group=group))


# Group 0 piles up behind the full report ring, and the flush meets the last
# of them in its search window. Group 1 waits in the slot queue across the
# flush and group 2 is posted once the ring has drained.
def flush_held(rng, watchdog=False):
    held = [short_burst(rng, 0) for _ in range(HELD_SLOTS)]
    end = back_to_back(held, 1000)
    flush_at = held[-1].rel_start + 20

    queued = [short_burst(rng, 1) for _ in range(2)]
    back_to_back(queued, max(end, flush_at + FLUSH_SAMPLES + 700))

    fresh = [short_burst(rng, 2) for _ in range(2)]
    back_to_back(fresh, span_end(queued[-1]) + 6000)

    segments = [(0, 6)]
    if watchdog:
        segments += [(flush_at, WDOG_HOLD), (flush_at + 1, 6)]
    return dict(slots=held + queued + fresh, segments=segments)


FLUSH_SCENARIOS = dict(flush_held=flush_held, flush_held_wdog=lambda rng: flush_held(rng, watchdog=True))

__all__ = ["FLUSH_SCENARIOS"]
