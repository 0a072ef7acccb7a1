#!/usr/bin/env python3
# ============================================================================
# esn0_floor.py : Es/N0 reported through the interpolation error
# ============================================================================

import argparse
import sys

import campaign

float_rx = campaign.float_rx


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gen", required=True)
    args = parser.parse_args()

    try:
        slots = [s for s in campaign.load_slots(args.gen) if s["kind"] == 0]
        print("{:>4} {:>9} {:>8} {:>8} {:>8}".format("set", "roll-off", "bursts", "lowest", "rho_i"))
        met = True
        for mf_sel, roll_off in enumerate(float_rx.ROLL_OFFS):
            tags = {s["tag"] for s in slots if s["group"] == mf_sel}
            settings = campaign.settings()
            settings.mf_sel = mf_sel
            reports = [r.esn0_db for r in float_rx.run_scenario(args.gen, settings, tags)
                       if r.outcome != "NOT_DETECTED"]
            if len(reports) != len(tags):
                raise campaign.CampaignError("set {}: {} of {} bursts detected".format(mf_sel, len(reports),
                                                                                       len(tags)))
            lowest = min(reports)
            met = met and lowest >= float_rx.ESN0_FLOOR_DB[mf_sel]
            print("{:4d} {:9.2f} {:8d} {:8.2f} {:8.1f}".format(mf_sel, roll_off, len(reports), lowest,
                                                              float_rx.ESN0_FLOOR_DB[mf_sel]))
    except campaign.CampaignError as error:
        print("FAIL esn0_floor: {}".format(error))
        return 1
    print("{} esn0_floor: lowest report per set against rho_i".format("PASS" if met else "FAIL"))
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
