#!/usr/bin/env python3
# ============================================================================
# target_loss.py : implementation loss against the float receiver
# ============================================================================

import argparse
import sys

import campaign

LIMIT_DB = 0.4
TARGET_PER_POINT = 300


def bit_error_rate(slots, results):
    """Payload bit error rate per point over the detected bursts."""
    rates = {}
    for slot in slots:
        result = results.get(slot["tag"])
        if result is None or result.bit_errors < 0:
            continue
        errors, bits = rates.get(slot["esn0_db"], (0, 0))
        rates[slot["esn0_db"]] = (errors + result.bit_errors, bits + result.slot.a_bits)
    return {esn0: errors / bits for esn0, (errors, bits) in rates.items()}


def error_points(slots, outcome_of):
    groups = {}
    for slot in slots:
        esn0, errors, bursts = groups.get(slot["group"], (slot["esn0_db"], 0, 0))
        groups[slot["group"]] = (esn0, errors + (outcome_of(slot["tag"]) != "GOOD"), bursts + 1)
    return sorted(groups.values())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--gen", required=True, help="generated scenario folder")
    parser.add_argument("--run", nargs="+", help="simulation folders holding run.log, one per part")
    parser.add_argument("--result", help="file that receives PASS or FAIL")
    parser.add_argument("--float-only", action="store_true", help="measure the float receiver alone")
    parser.add_argument("--mf-sel", type=int, default=3, help="coefficient set of the campaign")
    args = parser.parse_args()

    try:
        slots = [s for s in campaign.load_slots(args.gen) if s["kind"] == 0]
        rtl = None
        if not args.float_only:
            rtl = campaign.parse_runs(args.run, "loss")
            missing = [s["tag"] for s in slots if s["tag"] not in rtl]
            if missing:
                raise campaign.CampaignError("{} bursts without a report, first tag {}".format(len(missing), missing[0]))

        settings = campaign.settings(mf_sel=args.mf_sel)
        results = {r.slot.user_tag: r for r in campaign.float_rx.run_scenario(args.gen, settings)}
        float_points = error_points(slots, lambda tag: results[tag].outcome if tag in results else "NOT_DETECTED")
        float_ber = bit_error_rate(slots, results)
        per_point = min(p[2] for p in float_points)
        size = "{} bursts per point".format(per_point)
        if per_point < TARGET_PER_POINT:
            size += ", reduced from {}".format(TARGET_PER_POINT)

        names = {0: "GOOD"}
        rtl_points = None
        if rtl is not None:
            rtl_points = error_points(slots, lambda tag: names.get(rtl[tag]["outcome"], "ERROR"))
        print("{:>8} {:>8} {:>11} {:>11} {:>10}".format("Es/N0", "bursts", "float BLER", "float BER", "RTL BLER"))
        for n, (esn0, errors, bursts) in enumerate(float_points):
            rtl_rate = "-" if rtl_points is None else "{:.3f}".format(rtl_points[n][1] / bursts)
            print("{:8.2f} {:8d} {:11.3f} {:11.2e} {:>10}".format(esn0, bursts, errors / bursts,
                                                                 float_ber.get(esn0, float("nan")), rtl_rate))

        float_db = campaign.ten_percent_point(float_points)
        if float_db is None:
            raise campaign.CampaignError("float receiver's 10% point lies outside the measured range")
        if rtl_points is None:
            print("{}: float receiver 10% burst error rate at {:.2f} dB ({})".format(args.name, float_db, size))
            return 0
        rtl_db = campaign.ten_percent_point(rtl_points)
        if rtl_db is None:
            return campaign.verdict(args.name, False, "RTL 10% point outside the measured range, float at {:.2f} dB "
                                    "({}, {})".format(float_db, size, campaign.sim_status(args.run)), args.result)
        loss = rtl_db - float_db
        text = "implementation loss {:.2f} dB, RTL 10% at {:.2f} dB, float {:.2f} dB, limit {} dB ({}, {})".format(
            loss, rtl_db, float_db, LIMIT_DB, size, campaign.sim_status(args.run))
        return campaign.verdict(args.name, abs(loss) <= LIMIT_DB, text, args.result)
    except campaign.CampaignError as error:
        return campaign.verdict(args.name, False, str(error), args.result)


if __name__ == "__main__":
    sys.exit(main())
