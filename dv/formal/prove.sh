#!/usr/bin/env bash
# ============================================================================
# prove.sh : runs one SymbiYosys proof and checks every task passed
# ============================================================================
set -uo pipefail
name=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)

command -v sby > /dev/null || { echo "formal $name: FAIL (sby not found)"; exit 1; }
export TMPDIR=/tmp
mkdir -p "$out"
rm -rf "$out/$name" "$out/${name}"_*

# Each proof is cut at 30 minutes, and a cut proof is a failure
cd "$here" && timeout 1800 sby -f --prefix "$out/$name" "$name.sby" > "$out/$name.log" 2>&1
rc=$?

# One status file per task folder, and every one must read PASS
status=()
for dir in "$out/$name" "$out/${name}"_*; do
  [ -d "$dir/model" ] && status+=("$dir/status")
done
verdict=PASS
[ "$rc" -eq 0 ] || verdict=FAIL
[ "${#status[@]}" -gt 0 ] || verdict=FAIL
for file in "${status[@]}"; do
  task=$(basename "$(dirname "$file")")
  result=$(awk '{print $1}' "$file" 2>/dev/null)
  echo "formal $task: ${result:-NO STATUS}"
  [ "$result" = PASS ] || verdict=FAIL
done
[ "$verdict" = PASS ] || { echo "formal $name: FAIL, see $out/$name.log"; exit 1; }
