#!/usr/bin/env python3
# ============================================================================
# target_detect.py : missed bursts and false alarms
# ============================================================================

import argparse
import sys

import campaign

TARGET_BURSTS = 500
TARGET_EMPTY  = 2000
MISS_LIMIT    = 0.01
ALARM_LIMIT   = 2


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--gen", required=True)
    parser.add_argument("--run", nargs="+", help="simulation folders holding run.log, one per part")
    parser.add_argument("--result")
    parser.add_argument("--float-only", action="store_true")
    args = parser.parse_args()

    try:
        slots = campaign.load_slots(args.gen)
        bursts = [s for s in slots if s["kind"] == 0]
        empty = [s for s in slots if s["kind"] == 1]
        if not bursts or not empty:
            raise campaign.CampaignError("plan holds {} bursts and {} noise-only slots".format(len(bursts), len(empty)))
        reduced = len(bursts) < TARGET_BURSTS or len(empty) < TARGET_EMPTY

        # limits scale with the slot counts of a reduced run
        miss_limit = int(MISS_LIMIT * len(bursts))
        alarm_limit = ALARM_LIMIT * len(empty) // TARGET_EMPTY
        size = "{} bursts, {} noise-only slots{}".format(len(bursts), len(empty),
                                                          ", reduced from 500 and 2,000" if reduced else "")

        found = {r.slot.user_tag: r.outcome != "NOT_DETECTED"
                 for r in campaign.float_rx.run_scenario(args.gen, campaign.settings())}
        float_missed = sum(not found.get(s["tag"], False) for s in bursts)
        float_alarms = sum(found.get(s["tag"], False) for s in empty)
        print("{}: float receiver {} missed, {} false alarms".format(args.name, float_missed, float_alarms))
        if args.float_only:
            return 0

        rtl = campaign.parse_runs(args.run, "detect")
        missing = [s["tag"] for s in slots if s["tag"] not in rtl]
        if missing:
            raise campaign.CampaignError("{} slots without a report, first tag {}".format(len(missing), missing[0]))
        missed = sum(rtl[s["tag"]]["outcome"] == campaign.OUT_NOT_DETECTED for s in bursts)
        alarms = sum(rtl[s["tag"]]["outcome"] != campaign.OUT_NOT_DETECTED for s in empty)
        text = "{} missed (limit {}), {} false alarms (limit {}), Es/N0 {:.2f} dB ({}, {})".format(
            missed, miss_limit, alarms, alarm_limit, bursts[0]["esn0_db"], size, campaign.sim_status(args.run))
        return campaign.verdict(args.name, missed <= miss_limit and alarms <= alarm_limit, text, args.result)
    except campaign.CampaignError as error:
        return campaign.verdict(args.name, False, str(error), args.result)


if __name__ == "__main__":
    sys.exit(main())
