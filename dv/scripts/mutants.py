#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL faults
# ============================================================================
"""Mutation runs on copies of the tree.

draw: picks RTL lines at random (fixed seed, shuf) and a fault for each from
the fixed operator list, and appends rows to the table. Rows are never
rewritten; a row leaves the table only if it does not build or its line is
gone.

run: applies each row to a copy of the tree and runs the row's test there. A
mutant is killed when the test fails through its checks or its cycle
watchdog; a build failure is reported as such and is not a kill.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNIT_TESTS = ROOT / "dv" / "mutants" / "unit_tests.tsv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"!\s*(?=[A-Za-z_(])", ""),
    (r"~\s*(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|last|busy|owner|flush|drop|full|empty|count)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|input|output|logic|localparam|parameter|typedef|module|endmodule|import|\.|assert|\w+\s*:\s*assert)")


def read_units():
    units = {}
    with open(UNIT_TESTS) as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and not row[0].startswith("#"):
                units[row[0]] = row[1]
    return units


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return [row for row in csv.DictReader(lines, delimiter="\t")]


def write_table(rows):
    # The comment lines at the head of the table are kept
    notes = []
    if TABLE.exists():
        notes = [line for line in TABLE.read_text().splitlines(keepends=True) if line.startswith("#")]
    with open(TABLE, "w", newline="") as handle:
        handle.writelines(notes)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def candidates(units):
    lines = []
    for unit in sorted(units):
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            text = path.read_text().splitlines()
            # Generated constant tables are not hand-written logic
            if any("generated" in line.lower() for line in text[:12]):
                continue
            for number, line in enumerate(text, 1):
                code = line.split("//")[0]
                if not code.strip() or SKIP.match(code):
                    continue
                if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                    lines.append(f"{path.relative_to(ROOT)}:{number}")
    return lines


def draw(count, seed):
    units = read_units()
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates(units)
    source = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
        input=b"\0" * 65536, capture_output=True, check=True).stdout
    source_path = ROOT / "build" / "mutants" / "random_source"
    source_path.parent.mkdir(parents=True, exist_ok=True)
    source_path.write_bytes(source)
    shuffled = subprocess.run(
        ["shuf", f"--random-source={source_path}"], input="\n".join(pool),
        capture_output=True, text=True, check=True).stdout.split()
    want = {"control": count // 2, "data": count - count // 2}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for entry in shuffled:
        if not any(want.values()):
            break
        file_name, number = entry.rsplit(":", 1)
        if (file_name, number) in taken:
            continue
        line = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        kind = "control" if CONTROL_WORDS.search(line.split("//")[0]) else "data"
        if want[kind] == 0:
            continue
        for pattern, replacement in OPERATORS:
            match = re.search(pattern, line.split("//")[0])
            if match:
                new = line[:match.start()] + replacement + line[match.end():]
                break
        unit = Path(file_name).parts[1]
        rows.append({"id": str(next_id), "file": file_name, "line": number, "kind": kind,
                     "old": line.strip(), "new": new.strip(), "test": units[unit]})
        next_id += 1
        want[kind] -= 1
    write_table(rows)
    print(f"table has {len(rows)} rows")


# Stimulus files of make test are copied with their times, so the copy's make
# regenerates only those whose generator or input the mutant changed
STIMULUS = ("gen_demap", "gen_detect", "gen_estim", "gen_estim_set3", "gen_ldpc", "gen_track", "rrec_data",
            "plan_vectors.txt")


def reuse_stimulus(build):
    build.mkdir(parents=True, exist_ok=True)
    for name in STIMULUS:
        source = ROOT / "build" / name
        if source.is_dir():
            shutil.copytree(source, build / name)
        elif source.is_file():
            shutil.copy2(source, build / name)


def run_one(row, build, passing):
    name = f"mutant_{row['id']}"
    if row["test"] not in passing:
        return row["id"], "not run", f"test {row['test']} does not pass on the unchanged tree"
    copy = build / name
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    reuse_stimulus(copy / "build")
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it, so take the matching line nearest to
        # where it was drawn
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return row["id"], "line gone", "the drawn line no longer matches"
        index = min(matches, key=lambda n: abs(n - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    # One compile job per mutant, as the mutants already run side by side.
    # The compiler cache of make test is shared, so the unchanged part of the
    # unit is not compiled again.
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    result = subprocess.run(
        ["make", "-C", str(copy), f"run-{row['test']}", f"BUILD={copy}/build", "JOBS=1"],
        capture_output=True, text=True, timeout=3600, env=environment)
    log = result.stdout + result.stderr
    if "build failed" in log:
        return row["id"], "no build", "the mutant does not compile"
    verdict = (copy / "build" / "results" / row["test"]).read_text().strip() \
        if (copy / "build" / "results" / row["test"]).exists() else "missing"
    if verdict == "FAIL":
        return row["id"], "killed", row["test"]
    if verdict == "PASS":
        return row["id"], "survived", row["test"]
    return row["id"], "error", "no result file"


def read_listing(name):
    listing = ROOT / "dv" / "mutants" / name
    entries = {}
    if listing.exists():
        for line in listing.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant_id, _, reason = line.partition("\t")
                entries[mutant_id.strip()] = reason.strip()
    return entries


def read_known():
    # Open survivors stand in the known-failure list as mutant_<id>
    known = set()
    listing = ROOT / "dv" / "known_failures.txt"
    if listing.exists():
        for line in listing.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name = line.split()[0]
                if name.startswith("mutant_"):
                    known.add(name[len("mutant_"):])
    return known


def run(jobs, passing_file, ids):
    rows = read_table()
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    if not rows or (ids and len(rows) != len(ids)):
        print(f"mutants: {len(rows)} rows found for the {len(ids) or 'whole'} asked for")
        return 1
    passing = set()
    if passing_file and Path(passing_file).exists():
        passing = {line.split()[0] for line in Path(passing_file).read_text().splitlines() if line.strip()}
    build = ROOT / "build" / "mutants"
    build.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, build, passing), rows))

    # A survivor passes only when it is waived (at most two, each with a
    # reason), listed as proved by make mutants-equiv with a setup there, or
    # listed as a known failure. A mutant that did not run, build or leave a
    # result fails the target.
    waived = read_listing("waivers.tsv")
    proved = read_listing("equivalent.tsv")
    known = read_known()
    bad = 0
    if len(waived) > 2:
        print(f"mutants: {len(waived)} waivers, at most 2 are allowed")
        bad += 1
    for mutant_id, reason in waived.items():
        if not reason:
            print(f"mutant {mutant_id:>3}: waived without a reason")
            bad += 1
    for mutant_id in proved:
        if not (ROOT / "dv" / "mutants" / "equiv" / f"mutant_{mutant_id}.eqy").exists():
            print(f"mutant {mutant_id:>3}: listed as proved but has no proof setup")
            bad += 1
    counts = {}
    for mutant_id, status, detail in results:
        if status == "survived" and mutant_id in waived:
            status, detail = "waived", waived[mutant_id]
        elif status == "survived" and mutant_id in proved:
            status, detail = "proved", "equivalent, make mutants-equiv"
        elif status == "survived" and mutant_id in known:
            status, detail = "open", "known failure, listed in the known issues"
        elif status == "survived":
            status, detail = "SURVIVED", f"{detail}, neither waived, proved nor listed"
        if status not in ("killed", "waived", "proved", "open"):
            bad += 1
        counts[status] = counts.get(status, 0) + 1
        print(f"mutant {mutant_id:>3}: {status:9s} {detail}")
    order = ["killed", "proved", "waived", "open"]
    order += sorted(status for status in counts if status not in order)
    print(f"mutants: {len(results)} rows, " + ", ".join(f"{counts.get(status, 0)} {status}" for status in order))
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="pawcatuck")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("--passing", help="file listing the tests that pass on the unchanged tree")
    run_parser.add_argument("ids", nargs="*", help="rows to run, all when none are given")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    return run(args.jobs, args.passing, set(args.ids))


if __name__ == "__main__":
    sys.exit(main())
