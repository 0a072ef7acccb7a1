#!/usr/bin/env python3
# ============================================================================
# esn0_edge.py : Es/N0 floor at the carrier offset edge
# ============================================================================

import argparse
import os
import re
import sys

import campaign
from pbd_scenarios_acc import EDGE_FOFF

float_rx = campaign.float_rx

SWEEP     = re.compile(
    r"^INFO  \[\d+\] sweep tag (?P<tag>\d+) set (?P<set>\d+) mod \d+ N \d+ P \d+ pilots \d+ A \d+ -?[\d.]+ dB "
    r"tau -?\d+ foff (?P<foff>-?\d+) drift -?\d+ \w+ outcome \d+: esn0 (?P<esn0>-?\d+) "
    r"timing -?\d+ freq -?\d+ drift -?\d+, error/allowed .*$")
FINISHED  = re.compile(r"^INFO  \[\d+\] bounds sweep: \d+ of (?P<count>\d+) bursts GOOD$")
ENDED     = re.compile(r"^TEST (PASSED|FAILED (?P<errors>\d+) errors)$")
BOUND     = re.compile(r"^ERROR \[\d+\] inst0 report \d+ \(tag \d+\): (?P<field>freq|timing|drift|esn0) ")
BORDER    = re.compile(r"=+( +=+)+")
FLOOR_ROW = re.compile(r"(?P<set>\d+) +(?P<roll_off>[\d.]+) +[\d.]+ dB +(?P<rho_i>[\d.]+) dB")
HEADING   = re.compile(r"\d+\.\d+ \S")
UNDERLINE = re.compile(r"-+|=+")

OFFSETS   = (("+2%", 1), ("-2%", -1), ("none", 0))


# ----------------------------------------------------------------------------
# rho_i of section 4.5
# ----------------------------------------------------------------------------

def spec_floors(path):
    """rho_i in dB by coefficient set, from the table of section 4.5 of the interface specification."""
    if not os.path.exists(path):
        raise campaign.CampaignError("no interface specification at {}".format(path))
    lines = open(path).read().splitlines()
    header = [n for n, line in enumerate(lines) if line.split() == ["Set", "Roll-off", "Limit", "rho_i"]]
    if len(header) != 1:
        raise campaign.CampaignError("{}: {} tables of rho_i, expected one".format(path, len(header)))
    first = header[0]
    sections = [line for n, line in enumerate(lines[:first - 1])
                if HEADING.match(line) and UNDERLINE.fullmatch(lines[n + 1])]
    if not sections or not sections[-1].startswith("4.5 "):
        raise campaign.CampaignError("{}: table of rho_i lies outside section 4.5".format(path))
    if first < 1 or not BORDER.fullmatch(lines[first - 1]) or first + 1 >= len(lines) \
            or not BORDER.fullmatch(lines[first + 1]):
        raise campaign.CampaignError("{}: table of rho_i has no border".format(path))

    floors = {}
    for line in lines[first + 2:]:
        if BORDER.fullmatch(line):
            break
        match = FLOOR_ROW.fullmatch(line.strip())
        if not match:
            raise campaign.CampaignError("{}: unparsed row of the rho_i table: {}".format(path, line))
        mf_sel = int(match["set"])
        if mf_sel >= len(float_rx.ROLL_OFFS) or float(match["roll_off"]) != float_rx.ROLL_OFFS[mf_sel]:
            raise campaign.CampaignError("{}: set {} at roll-off {} is not a coefficient set of the generator".format(
                path, mf_sel, match["roll_off"]))
        floors[mf_sel] = float(match["rho_i"])
    if sorted(floors) != list(range(len(float_rx.ROLL_OFFS))):
        raise campaign.CampaignError("{}: rho_i given for sets {}".format(path, sorted(floors)))
    return floors


# ----------------------------------------------------------------------------
# Plans and runs
# ----------------------------------------------------------------------------

def plan_slots(folder):
    """Slots of one plan with their coefficient set and the sign of their carrier offset."""
    slots = [s for s in campaign.load_slots(folder) if s["kind"] == 0]
    if not slots:
        raise campaign.CampaignError("{}: no bursts in the plan".format(folder))
    for slot in slots:
        slot["set"] = slot["superframe"] - 1
        if slot["foff"] == 0.0:
            slot["sign"] = 0
        elif abs(abs(slot["foff"]) - EDGE_FOFF) < 1.0 / 65536:
            slot["sign"] = 1 if slot["foff"] > 0 else -1
        else:
            raise campaign.CampaignError("{}: tag {} has a carrier offset of {:.5f}, expected 0 or {}".format(
                folder, slot["tag"], slot["foff"], EDGE_FOFF))
    return slots


def parse_sweep(folder, slots):
    """RTL esn0 report in dB by tag, and the bound errors of the reference model by field.

    The run must reach the end of bounds_sweep with one line for every burst
    of its plan. Any other scoreboard error fails."""
    path = os.path.join(folder, "run.log")
    if not os.path.exists(path):
        raise campaign.CampaignError("no simulation log at {}".format(path))
    reports = {}
    bounds = {}
    finished = None
    ended = None
    with open(path, errors="replace") as fh:
        for raw in fh:
            line = raw.rstrip("\n")
            if " sweep tag " in line:
                match = SWEEP.match(line)
                if not match:
                    raise campaign.CampaignError("{}: unparsed line: {}".format(path, line))
                tag = int(match["tag"])
                if tag in reports:
                    raise campaign.CampaignError("{}: second report for tag {}".format(path, tag))
                reports[tag] = match
            elif line.startswith("ERROR "):
                match = BOUND.match(line)
                if not match:
                    raise campaign.CampaignError("{}: scoreboard error: {}".format(path, line))
                bounds[match["field"]] = bounds.get(match["field"], 0) + 1
            elif line.startswith("TEST "):
                match = ENDED.match(line)
                if not match:
                    raise campaign.CampaignError("{}: {}".format(path, line))
                ended = int(match["errors"] or 0)
            else:
                match = FINISHED.match(line)
                if match:
                    finished = int(match["count"])
    if finished is None or ended is None:
        raise campaign.CampaignError("{}: run did not finish (no bounds sweep summary or test result)".format(path))
    if ended != sum(bounds.values()):
        raise campaign.CampaignError("{}: {} errors counted by the run, {} lines".format(path, ended,
                                                                                        sum(bounds.values())))
    if finished != len(slots):
        raise campaign.CampaignError("{}: {} bursts run, {} in the plan".format(path, finished, len(slots)))

    esn0 = {}
    for slot in slots:
        match = reports.get(slot["tag"])
        if match is None:
            raise campaign.CampaignError("{}: no report for tag {}".format(path, slot["tag"]))
        if int(match["set"]) != slot["set"] or int(match["foff"]) != round(slot["foff"] * 65536):
            raise campaign.CampaignError("{}: tag {} ran at set {} and foff {}, planned at set {} and {}".format(
                path, slot["tag"], match["set"], match["foff"], slot["set"], round(slot["foff"] * 65536)))
        esn0[slot["tag"]] = int(match["esn0"]) / 256.0
    return esn0, bounds


def float_reports(folder, slots):
    """Float receiver's esn0 report in dB by tag, with the register settings of bounds_sweep."""
    esn0 = {}
    for mf_sel in range(len(float_rx.ROLL_OFFS)):
        tags = {s["tag"] for s in slots if s["set"] == mf_sel}
        if not tags:
            continue
        for result in float_rx.run_scenario(folder, float_rx.Settings(mf_sel=mf_sel), tags):
            if result.outcome != "NOT_DETECTED":
                esn0[result.slot.user_tag] = result.esn0_db
    return esn0


# ----------------------------------------------------------------------------
# Lowest report per set
# ----------------------------------------------------------------------------

def lowest_table(reports, floors):
    """Prints the lowest report of every set at each carrier offset. Returns the sets below rho_i."""
    print("{:>4} {:>9} {:>7} {:>8} {:>8} {:>8} {:>8}".format("set", "roll-off", "bursts", "+2%", "-2%", "none",
                                                              "rho_i"))
    below = []
    for mf_sel, roll_off in enumerate(float_rx.ROLL_OFFS):
        cells = []
        count = 0
        for name, sign in OFFSETS:
            values = [value for s, value in reports if s["set"] == mf_sel and s["sign"] == sign]
            if not values:
                raise campaign.CampaignError("set {}: no report at carrier offset {}".format(mf_sel, name))
            cells.append(min(values))
            count += len(values)
        if min(cells) < floors[mf_sel]:
            below.append(mf_sel)
        print("{:4d} {:9.2f} {:7d} {:8.2f} {:8.2f} {:8.2f} {:8.1f}".format(mf_sel, roll_off, count, *cells,
                                                                          floors[mf_sel]))
    return below


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spec", required=True, help="interface specification that gives rho_i")
    parser.add_argument("--gen", nargs="+", required=True, help="plan folders")
    parser.add_argument("--run", nargs="+", help="simulation folders, one per plan in the same order")
    parser.add_argument("--float-only", action="store_true")
    args = parser.parse_args()

    try:
        floors = spec_floors(args.spec)
        if not args.float_only and len(args.run or []) != len(args.gen):
            raise campaign.CampaignError("{} plans and {} simulation folders".format(len(args.gen),
                                                                                    len(args.run or [])))
        reports = []
        bounds = {}
        for n, folder in enumerate(args.gen):
            slots = plan_slots(folder)
            if args.float_only:
                esn0 = float_reports(folder, slots)
            else:
                esn0, errors = parse_sweep(args.run[n], slots)
                for field, count in errors.items():
                    bounds[field] = bounds.get(field, 0) + count
            missing = [s["tag"] for s in slots if s["tag"] not in esn0]
            if missing:
                raise campaign.CampaignError("{}: {} bursts not detected, first tag {}".format(folder, len(missing),
                                                                                               missing[0]))
            reports += [(s, esn0[s["tag"]]) for s in slots]

        print("{}, lowest esn0 report in dB".format("float receiver" if args.float_only else "RTL"))
        below = lowest_table(reports, floors)
    except campaign.CampaignError as error:
        print("FAIL esn0_edge: {}".format(error))
        return 1

    if args.float_only:
        print("esn0_edge: float receiver, {} sets below rho_i of section 4.5, listed only".format(len(below)))
        return 0
    if bounds:
        print("bound errors of the reference model, not judged here: {}".format(
            ", ".join("{} {}".format(field, bounds[field]) for field in sorted(bounds))))
    passed = not below
    print("{} esn0_edge: lowest RTL report of every set against rho_i of section 4.5{}".format(
        "PASS" if passed else "FAIL", "" if passed else ", below at sets {}".format(below)))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
