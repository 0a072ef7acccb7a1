#!/usr/bin/env python3
# ============================================================================
# draw_changed.py : draw mutants on RTL lines changed since a commit
# ============================================================================
"""Runs the draw of dv/scripts/mutants.py on a smaller pool.

The pool is the draw's own candidate lines that git reports as added or
changed between --since and the working tree. The seed, operators, kinds and
order are those of the draw. New rows take ids from --first-id, so that rows
drawn on another branch keep theirs.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "scripts"))
import mutants  # noqa: E402


def changed_lines(since):
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, "--", "rtl/"],
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    file_name = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            file_name = text[6:] if text.startswith("+++ b/") else None
            continue
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and file_name:
            start = int(hunk.group(1))
            for number in range(start, start + int(hunk.group(2) or 1)):
                lines.add(f"{file_name}:{number}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--since", required=True)
    parser.add_argument("--first-id", type=int, required=True)
    parser.add_argument("--count", type=int, default=12)
    parser.add_argument("--seed", default="pawcatuck")
    args = parser.parse_args()

    changed = changed_lines(args.since)
    all_candidates = mutants.candidates
    mutants.candidates = lambda units: [entry for entry in all_candidates(units) if entry in changed]

    before = {row["id"] for row in mutants.read_table()}
    mutants.draw(args.count, args.seed)

    # Renumber the new rows
    rows = mutants.read_table()
    next_id = args.first_id
    for row in rows:
        if row["id"] not in before:
            row["id"] = str(next_id)
            next_id += 1
    mutants.write_table(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
