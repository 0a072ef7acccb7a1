#!/usr/bin/env bash
# ============================================================================
# result.sh : judge one simulation run
# ============================================================================
set -u
dir=$1
name=$2
rc=$(cat "$dir/rc" 2>/dev/null || echo missing)
mkdir -p "$(dirname "$dir")/results"
if [[ "$rc" == "0" ]] && grep -q "^TEST PASSED" "$dir/run.log" \
   && ! grep -qE "^TEST FAILED|%Error|Assertion failed|assertion .* failed" "$dir/run.log"; then
  echo PASS > "$(dirname "$dir")/results/$name"
  echo "PASS $name"
else
  echo FAIL > "$(dirname "$dir")/results/$name"
  echo "FAIL $name (rc=$rc), see $dir/run.log"
  grep -E "TEST FAILED|%Error|rror|failed" "$dir/run.log" | head -5
fi
