#!/usr/bin/env python3
# ============================================================================
# target_esn0.py : bias of the reported Es/N0
# ============================================================================

import argparse
import sys

import campaign

LIMIT_DB      = 0.5
TARGET_PRE    = (1, 3)
LISTED_PRE    = (0,)
TARGET_COUNT  = 40
TARGET_POINTS = 7


def table(title, slots, estimate):
    """Bias per preamble and point. Returns {(pre, esn0): (bias, valid, bursts)}."""
    cells = {}
    for slot in slots:
        key = (slot["pre"], slot["esn0_db"])
        values, bursts = cells.get(key, ([], 0))
        value = estimate(slot["tag"])
        if value is not None:
            values.append(value - slot["esn0_db"])
        cells[key] = (values, bursts + 1)
    result = {}
    print(title)
    print("{:>4} {:>8} {:>8} {:>8} {:>8}".format("P", "Es/N0", "valid", "bursts", "bias"))
    for (pre, esn0), (values, bursts) in sorted(cells.items()):
        bias = sum(values) / len(values) if values else None
        result[(pre, esn0)] = (bias, len(values), bursts)
        print("{:4d} {:8.2f} {:8d} {:8d} {:>8}".format(32 * (pre + 1), esn0, len(values), bursts,
                                                         "-" if bias is None else "{:+.2f}".format(bias)))
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--gen", required=True)
    parser.add_argument("--run", nargs="+", help="simulation folders holding run.log, one per part")
    parser.add_argument("--result")
    parser.add_argument("--float-only", action="store_true")
    parser.add_argument("--mf-sel", type=int, default=3, help="coefficient set of the campaign")
    args = parser.parse_args()

    try:
        slots = [s for s in campaign.load_slots(args.gen) if s["kind"] == 0]
        settings = campaign.settings(mf_sel=args.mf_sel)
        outcomes = {r.slot.user_tag: r for r in campaign.float_rx.run_scenario(args.gen, settings)}
        float_cells = table("float receiver", slots, lambda tag: outcomes[tag].esn0_db
                            if tag in outcomes and outcomes[tag].outcome != "NOT_DETECTED" else None)
        per_point = min(c[2] for c in float_cells.values())
        points = len({k[1] for k in float_cells})
        size = "{} bursts per point, {} points".format(per_point, points)
        if per_point < TARGET_COUNT or points < TARGET_POINTS:
            size += ", reduced from {} and {}".format(TARGET_COUNT, TARGET_POINTS)
        if args.float_only:
            worst = max(abs(c[0]) for k, c in float_cells.items() if k[0] in TARGET_PRE and c[0] is not None)
            print("{}: float receiver worst bias {:.2f} dB at P = 64 and 128 ({})".format(args.name, worst, size))
            return 0

        rtl = campaign.parse_runs(args.run, "esn0")
        missing = [s["tag"] for s in slots if s["tag"] not in rtl]
        if missing:
            raise campaign.CampaignError("{} bursts without a report, first tag {}".format(len(missing), missing[0]))
        cells = table("RTL", slots, lambda tag: rtl[tag]["esn0"] / 256.0 if rtl[tag]["valid"] else None)
        judged = {k: c for k, c in cells.items() if k[0] in TARGET_PRE}
        unmeasured = [k for k, c in judged.items() if c[0] is None]
        if unmeasured:
            raise campaign.CampaignError("no valid Es/N0 at P = {}, {:.1f} dB".format(32 * (unmeasured[0][0] + 1),
                                                                                      unmeasured[0][1]))
        worst_key = max(judged, key=lambda k: abs(judged[k][0]))
        worst = judged[worst_key][0]
        listed = [c[0] for k, c in cells.items() if k[0] in LISTED_PRE and c[0] is not None]
        listed_missing = [k for k, c in cells.items() if k[0] in LISTED_PRE and c[0] is None]
        if listed:
            listed_worst = max(listed, key=abs)
            listed_text = "P = 32 worst {:+.2f} dB, {}{}, listed only".format(
                listed_worst, "met" if abs(listed_worst) <= LIMIT_DB and not listed_missing else "not met",
                ", no valid Es/N0 at {} points".format(len(listed_missing)) if listed_missing else "")
        else:
            listed_text = "P = 32 not measured"
        covered = " and ".join(str(32 * (pre + 1)) for pre in TARGET_PRE)
        text = "worst bias {:+.2f} dB over P = {} (at P = {}, {:.1f} dB), limit {} dB; {} ({}, {})".format(
            worst, covered, 32 * (worst_key[0] + 1), worst_key[1], LIMIT_DB, listed_text, size,
            campaign.sim_status(args.run))
        return campaign.verdict(args.name, abs(worst) <= LIMIT_DB, text, args.result)
    except campaign.CampaignError as error:
        return campaign.verdict(args.name, False, str(error), args.result)


if __name__ == "__main__":
    sys.exit(main())
