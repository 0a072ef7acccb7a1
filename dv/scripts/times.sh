#!/usr/bin/env bash
# ============================================================================
# times.sh : build, generator and run times of the last make test
# ============================================================================
set -u
build=$1
shopt -s nullglob

# One line per step: wall seconds, processor seconds, kind, name
{
  for file in "$build"/*/build.time; do
    name=$(basename "$(dirname "$file")")
    awk -v name="$name" 'NF == 3 { printf "%8.1f %8.1f build %s\n", $1, $2 + $3, name }' "$file"
  done
  for file in "$build"/gen/*/gen.time; do
    name=$(basename "$(dirname "$file")")
    awk -v name="$name" 'NF == 3 { printf "%8.1f %8.1f gen   %s\n", $1, $2 + $3, name }' "$file"
  done
  for file in "$build"/*/run.time; do
    name=$(basename "$(dirname "$file")")
    awk -v name="$name" 'NF == 3 { printf "%8.1f %8.1f run   %s\n", $1, $2 + $3, name }' "$file"
  done
} | sort -rn > "$build/times.txt"

if [[ ! -s "$build/times.txt" ]]; then
  echo "times: no timed step in $build"
  exit 1
fi
printf '%8s %8s %-5s %s\n' wall cpu step name
cat "$build/times.txt"
awk '{ wall += $1; cpu += $2 } END { printf "%8.1f %8.1f total of %d steps\n", wall, cpu, NR }' "$build/times.txt"
