#!/usr/bin/env python3
# ============================================================================
# pilots_off_points.py : float 10% points of the pilots-off codes
# ============================================================================

import argparse
import math
import multiprocessing
import os
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "targets"))

import pbd_gen  # noqa: E402

sys.modules.setdefault("pbd_gen", pbd_gen)

import campaign  # noqa: E402
import float_rx  # noqa: E402
import pbd_scenarios  # noqa: E402
from pbd_gen import QM  # noqa: E402
from pbd_scenarios_status import pilots_off_burst, pilots_off_codes  # noqa: E402

TABLE = os.path.join(HERE, "pbd_pilots_off_points.py")
STEP_DB = 0.5
COARSE_BURSTS = 5


def error_rate(code, esn0_db, bursts, seed, work):
    """Burst error rate of the float receiver on one code at one Es/N0."""
    def plan(rng):
        slots = [pilots_off_burst(rng, code, esn0_db, 0) for _ in range(bursts)]
        pbd_scenarios.back_to_back(slots, 4000, guard=32)
        return dict(slots=slots, segments=[(0, 6)], floor_esn0_db=min(15.0, esn0_db))

    pbd_scenarios.SCENARIOS["pilots_off_point"] = plan
    pbd_gen.build("pilots_off_point", seed, work, False)
    outcomes = float_rx.run_scenario(work, campaign.settings(early_stop=True))
    return sum(result.outcome != "GOOD" for result in outcomes) / float(bursts)


def first_guess(code):
    modulation, pre, nsym, a_bits = code
    rate = (a_bits + 24) / float((nsym - 32 * (pre + 1) - 16) * QM[modulation])
    return round(2.0 * (10.0 * math.log10(2.0 ** (rate * QM[modulation]) - 1.0) + 3.0)) / 2.0


def ten_percent_point(code, bursts, seed, work):
    """Climbs in 1 dB steps on a few bursts until half of them decode, then
    walks 0.5 dB steps on the full count to the pair of points that brackets
    10%, and interpolates the error rate on a log scale between them."""
    esn0 = first_guess(code)
    for _ in range(20):
        rate = error_rate(code, esn0, COARSE_BURSTS, seed, work)
        print("code {} Es/N0 {:.1f} dB coarse error rate {:.3f}".format(code, esn0, rate), flush=True)
        if rate <= 0.5:
            break
        esn0 += 2 * STEP_DB
    rates = {}
    while True:
        rates[esn0] = error_rate(code, esn0, bursts, seed, work)
        print("code {} Es/N0 {:.1f} dB error rate {:.3f}".format(code, esn0, rates[esn0]), flush=True)
        below = [x for x in rates if rates[x] <= 0.1]
        above = [x for x in rates if rates[x] > 0.1]
        if below and above and min(below) - max(above) <= STEP_DB + 1e-9:
            break
        esn0 = max(above) + STEP_DB if not below else min(below) - STEP_DB
    high, low = min(below), max(above)
    floor = 0.5 / bursts
    upper = math.log10(max(rates[high], floor))
    lower = math.log10(rates[low])
    fraction = (lower - math.log10(0.1)) / (lower - upper) if lower != upper else 1.0
    return round(low + fraction * (high - low), 1)


def measure(job):
    index, code, bursts, seed = job
    with tempfile.TemporaryDirectory() as work:
        point = ten_percent_point(code, bursts, seed + index, work)
    print("code {} 10% point {:.1f} dB".format(code, point), flush=True)
    return code, point


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=12, help="bursts per point")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1, help="codes measured at once")
    parser.add_argument("--only", type=int, nargs="*", help="indices of the codes to measure")
    args = parser.parse_args()
    codes = pilots_off_codes()
    jobs = [(index, code, args.bursts, args.seed) for index, code in enumerate(codes)
            if not args.only or index in args.only]
    with multiprocessing.Pool(args.jobs) as pool:
        points = dict(pool.map(measure, jobs, chunksize=1))
    if args.only:
        return
    with open(TABLE, "w") as fh:
        fh.write("# " + "=" * 76 + "\n")
        fh.write("# pbd_pilots_off_points.py : float 10% points, written by pilots_off_points.py\n")
        fh.write("# " + "=" * 76 + "\n\n")
        fh.write("# (modulation, pre, nsym, a_bits): Es/N0 in dB at which the float receiver\n")
        fh.write("# fails 10% of {} bursts per point (pilots off, up to 0.5% carrier offset)\n".format(args.bursts))
        fh.write("FLOAT_10PCT = {\n")
        for code in codes:
            fh.write("    {}: {:.1f},\n".format(code, points[code]))
        fh.write("}\n")


if __name__ == "__main__":
    main()
