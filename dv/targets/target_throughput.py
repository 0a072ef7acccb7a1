#!/usr/bin/env python3
# ============================================================================
# target_throughput.py : back-to-back bursts at the top symbol rate
# ============================================================================

import argparse
import sys

import campaign

ITERATIONS = 20


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--gen", required=True)
    parser.add_argument("--run", required=True, help="simulation folder holding run.log")
    parser.add_argument("--result")
    args = parser.parse_args()

    try:
        slots = campaign.load_slots(args.gen)
        rtl = campaign.parse_runs([args.run], "throughput")
        missing = [s["tag"] for s in slots if s["tag"] not in rtl]
        dropped = [t for t, r in rtl.items() if r["outcome"] == campaign.OUT_DROPPED]
        late = [t for t, r in rtl.items() if r["outcome"] == campaign.OUT_REJECTED and r["reason"] == campaign.RSN_LATE]
        decoded = [r for r in rtl.values() if r["outcome"] in (campaign.OUT_GOOD, campaign.OUT_BAD)]
        short = [r["tag"] for r in decoded if r["iter"] != ITERATIONS]
        good = sum(r["outcome"] == campaign.OUT_GOOD for r in decoded)
        text = ("{} of {} reports, {} dropped, {} late, {} decodes short of {} iterations, {} good "
                "({})").format(len(rtl), len(slots), len(dropped), len(late), len(short), ITERATIONS, good,
                               campaign.sim_status([args.run]))
        passed = not missing and not dropped and not late and not short and len(decoded) == len(slots)
        return campaign.verdict(args.name, passed, text, args.result)
    except campaign.CampaignError as error:
        return campaign.verdict(args.name, False, str(error), args.result)


if __name__ == "__main__":
    sys.exit(main())
