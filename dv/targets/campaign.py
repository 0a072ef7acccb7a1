# ============================================================================
# campaign.py : shared parsing and settings of the target campaigns
# ============================================================================

import math
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import float_rx  # noqa: E402

# Register settings of every campaign, the same values as target_settings() of
# the top-level tests. Each detection threshold (P = 32, 64, 96 and 128, Q0.16)
# sits near a noise-only false-alarm rate of 1e-5 per slot. The loop gains are
# lower than the testbench default (0x0400, 0x0010) because the float receiver,
# with its phase error in radians, slips cycles at the default near 0 dB.
TARGET_THR     = (0x5C29, 0x3D71, 0x30A4, 0x28F6)
TARGET_LOOP_KP = 0x0100
TARGET_LOOP_KI = 0x0001

OUT_GOOD, OUT_BAD, OUT_NOT_DETECTED, OUT_REJECTED, OUT_DROPPED, OUT_FLUSHED = range(6)
RSN_LATE, RSN_OVERFLOW = 4, 7

LINE = re.compile(
    r"^TARGET (?P<campaign>\w+) tag (?P<tag>\d+) group (?P<group>\d+) esn0_set (?P<esn0_set>-?\d+) "
    r"outcome (?P<outcome>\d+) reason (?P<reason>\d+) valid (?P<valid>\d+) esn0 (?P<esn0>-?\d+) "
    r"iter (?P<iter>\d+) timing (?P<timing>-?\d+) freq (?P<freq>-?\d+) peak (?P<peak>\d+) uw (?P<uw>\d+)$")
DONE = re.compile(r"^TARGET (?P<campaign>\w+) done reports (?P<count>\d+)$")


class CampaignError(Exception):
    pass


def settings(early_stop=True, mf_sel=3):
    return float_rx.Settings(mf_sel=mf_sel, det_thr=list(TARGET_THR), loop_kp=TARGET_LOOP_KP,
                             loop_ki=TARGET_LOOP_KI, early_stop=early_stop, max_iter=20)


def load_slots(folder):
    path = os.path.join(folder, "slots.hex")
    if not os.path.exists(path):
        raise CampaignError("no generated plan at {}".format(folder))
    slots = []
    with open(path) as fh:
        count = int(fh.readline(), 16)
        for _ in range(count):
            f = [int(w, 16) for w in fh.readline().split()]
            slots.append(dict(tag=f[12], kind=f[14], pre=f[4], group=f[25], superframe=f[11],
                              esn0_db=float_rx.signed(f[15], 16) / 256.0, foff=float_rx.signed(f[17], 16) / 65536.0))
    return slots


def parse_log(path, campaign):
    """Per-tag report lines of one campaign run. Any TARGET line that does not parse fails."""
    if not os.path.exists(path):
        raise CampaignError("no simulation log at {}".format(path))
    reports = {}
    done = None
    with open(path, errors="replace") as fh:
        for raw in fh:
            line = raw.rstrip("\n")
            if not line.startswith("TARGET "):
                continue
            match = LINE.match(line)
            if match:
                if match["campaign"] != campaign:
                    raise CampaignError("line of campaign {} in a {} run".format(match["campaign"], campaign))
                fields = {k: (v if k == "campaign" else int(v)) for k, v in match.groupdict().items()}
                if fields["tag"] in reports:
                    raise CampaignError("second report for tag {}".format(fields["tag"]))
                reports[fields["tag"]] = fields
                continue
            match = DONE.match(line)
            if match and match["campaign"] == campaign:
                done = int(match["count"])
                continue
            raise CampaignError("unparsed line: {}".format(line))
    if done is None:
        raise CampaignError("{}: run did not finish (no 'TARGET {} done' line)".format(path, campaign))
    if done != len(reports):
        raise CampaignError("{}: {} reports counted by the run, {} lines".format(path, done, len(reports)))
    return reports


def parse_runs(folders, campaign):
    """Reports of every part run of a campaign, by tag. A part without a finished log fails."""
    if not folders:
        raise CampaignError("no simulation folder given")
    reports = {}
    for folder in folders:
        for tag, fields in parse_log(os.path.join(folder, "run.log"), campaign).items():
            if tag in reports:
                raise CampaignError("tag {} reported by two parts".format(tag))
            reports[tag] = fields
    return reports


def sim_status(folders):
    """Outcome of the simulations of a campaign, naming the parts that failed."""
    failed = []
    for folder in folders:
        rc_path = os.path.join(folder, "rc")
        rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
        log = os.path.join(folder, "run.log")
        passed = os.path.exists(log) and any(l.startswith("TEST PASSED") for l in open(log, errors="replace"))
        if not passed or rc != "0":
            failed.append("{} rc {}".format(os.path.basename(os.path.normpath(folder)), rc))
    if len(folders) == 1:
        return "simulation {} (rc {})".format("failed" if failed else "passed", rc)
    if failed:
        return "{} of {} simulations failed: {}".format(len(failed), len(folders), ", ".join(failed))
    return "{} simulations passed".format(len(folders))


def write_result(path, passed):
    if path:
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "w") as fh:
            fh.write("PASS\n" if passed else "FAIL\n")


def verdict(name, passed, text, result_path):
    print("{}: {}: {}".format(name, text, "PASS" if passed else "FAIL"))
    write_result(result_path, passed)
    return 0 if passed else 1


def ten_percent_point(points):
    """Es/N0 above which every measured burst error rate stays below 10%.

    Takes (esn0, errors, bursts) sorted by Es/N0 and interpolates linearly in
    log10 of the rate between the last point at or above 10% and the next one,
    so an error floor above 10% moves the point up. Returns None when the
    crossing lies outside the measured range.
    """
    rates = [errors / bursts for _, errors, bursts in points]
    high = [n for n, rate in enumerate(rates) if rate >= 0.1]
    if not high or high[-1] == len(points) - 1:
        return None
    n = high[-1]
    floor = 0.5 / points[n + 1][2]
    l1, l2 = math.log10(rates[n]), math.log10(max(rates[n + 1], floor))
    x1, x2 = points[n][0], points[n + 1][0]
    return x1 + (math.log10(0.1) - l1) * (x2 - x1) / (l2 - l1)
