#!/usr/bin/env bash
# ============================================================================
# owner_check.sh : accept only the expected ownership assertion failures
# ============================================================================
# Reads probe.log in the run folder and writes run.log for result.sh. Each
# named assertion must have fired, and its messages are taken out of run.log.
# Any other assertion message stays in run.log and fails the test there.
set -u
dir=$1
shift
log="$dir/probe.log"
out="$dir/run.log"
pattern=""
for name in "$@"; do
  pattern="${pattern:+$pattern|}Assertion failed in .*\\.$name:"
done
grep -Ev "$pattern|ignored due to \\+verilator\\+error\\+limit" "$log" > "$out"
for name in "$@"; do
  if ! grep -Eq "Assertion failed in .*\\.$name:" "$log"; then
    echo "TEST FAILED expected assertion $name did not fire" >> "$out"
  fi
done
