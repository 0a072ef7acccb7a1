#!/usr/bin/env python3
# ============================================================================
# equiv.py : eqy proofs that surviving mutants are equivalent
# ============================================================================
"""Runs one eqy proof per mutant that has a mutant_<id>.eqy setup here.

The gold tree is a copy of rtl/ and the gate tree a copy with the mutant row
applied, found the same way as in mutants.py. Where the recorded line no
longer holds the drawn text and the text occurs more than once, the
occurrence nearest the recorded line is taken, because edits above a line
move it by a few lines only. A proof passes only when eqy exits
with status 0 and reports PASS; anything else, a missing tool included, fails.
A setup that names @PDK_ROOT@ reads SRAM macro views from the PDK, and fails
when PDK_ROOT is not set.

A control_<id>.eqy setup names a mutant that a test kills, or a deliberate
test bug of controls.tsv. Its proof must fail on a non-equivalent partition,
which shows that the setup can tell a real fault from an equivalent one. The
first such partition ends the run.
"""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
TABLES = [ROOT / "dv" / "mutants" / "mutants.tsv", HERE / "controls.tsv"]


def read_rows():
    rows = {}
    for table in TABLES:
        with open(table) as handle:
            lines = [line for line in handle if not line.startswith("#")]
        rows.update({row["id"]: row for row in csv.DictReader(lines, delimiter="\t")})
    return rows


def candidate_lines(row, lines):
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return [index]
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    return sorted(matches, key=lambda n: abs(n - index))[:1]


def prove(row, index, work, setup, jobs, stop_at_difference):
    gold = work / "gold"
    gate = work / "gate"
    for tree in (gold, gate):
        if tree.exists():
            shutil.rmtree(tree)
        shutil.copytree(ROOT / "rtl", tree / "rtl")

    # Gate tree
    path = gate / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # Configuration
    template = setup.read_text()
    if "@PDK_ROOT@" in template:
        if not os.environ.get("PDK_ROOT"):
            print(f"{setup.name}: PDK_ROOT not set, SRAM macro views needed")
            return "error"
        template = template.replace("@PDK_ROOT@", os.environ["PDK_ROOT"])
    config = work / "proof.eqy"
    config.write_text(template.replace("@GOLD@", str(gold)).replace("@GATE@", str(gate)))

    # Run
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(config)]
    refuted = False
    with open(work / "eqy.log", "w") as log:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, start_new_session=True)
        output = []
        for line in process.stdout:
            log.write(line)
            log.flush()
            output.append(line)
            # One non-equivalent partition refutes a control, so the rest are not run
            if stop_at_difference and "partitions not equivalent" in line:
                refuted = True
                os.killpg(process.pid, signal.SIGTERM)
                break
        process.wait()
    text = "".join(output)
    if refuted or re.search(r"partitions not equivalent", text):
        return "different"
    if process.returncode == 0 and re.search(r"DONE \(PASS", text):
        return "pass"
    return "error"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants_equiv"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()
    if shutil.which("eqy") is None:
        print("mutants-equiv: eqy not found")
        return 1

    rows = read_rows()
    setups = sorted(HERE.glob("mutant_*.eqy")) + sorted(HERE.glob("control_*.eqy"))
    if args.ids:
        setups = [p for p in setups if p.stem.split("_")[1] in args.ids]
    failed = 0

    # Every survivor listed as proved has a setup here, and every setup is listed
    listed = set()
    with open(ROOT / "dv" / "mutants" / "equivalent.tsv") as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                listed.add(line.split("\t")[0].strip())
    present = {p.stem.split("_")[1] for p in HERE.glob("mutant_*.eqy")}
    for mutant_id in sorted(listed - present, key=int):
        print(f"mutant {mutant_id:>3}: listed in equivalent.tsv without a proof setup")
        failed += 1
    for mutant_id in sorted(present - listed, key=int):
        print(f"mutant {mutant_id:>3}: proof setup not listed in equivalent.tsv")
        failed += 1

    for setup in setups:
        kind, mutant_id = setup.stem.split("_")
        row = rows.get(mutant_id)
        if row is None:
            print(f"mutant {mutant_id:>3}: no row or no proof setup")
            failed += 1
            continue
        lines = (ROOT / row["file"]).read_text().splitlines()
        targets = candidate_lines(row, lines)
        if not targets:
            print(f"mutant {mutant_id:>3}: line gone")
            failed += 1
            continue
        for index in targets:
            work = Path(args.build) / f"{kind}_{mutant_id}_line{index + 1}"
            work.mkdir(parents=True, exist_ok=True)
            outcome = prove(row, index, work, setup, args.jobs, kind == "control")
            if kind == "control":
                verdict = "control ok" if outcome == "different" else "CONTROL NOT REFUTED"
            else:
                verdict = "equivalent" if outcome == "pass" else "NOT PROVED"
            if verdict not in ("equivalent", "control ok"):
                failed += 1
            print(f"mutant {mutant_id:>3}: {verdict:10s} {row['file']}:{index + 1} (log {work}/eqy.log)")
    print(f"mutants-equiv: {len(setups)} setups, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
