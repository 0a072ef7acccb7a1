#!/usr/bin/env bash
# ============================================================================
# summary.sh : count results, known failures do not fail the run
# ============================================================================
set -u
results=$1
known=$2
passed=0
failed=0
known_failed=0
for f in "$results"/*; do
  [[ -e "$f" ]] || continue
  name=$(basename "$f")
  if [[ "$(cat "$f")" == PASS ]]; then
    passed=$((passed + 1))
  elif grep -qx "$name" <(grep -v '^#' "$known" 2>/dev/null | awk '{print $1}'); then
    known_failed=$((known_failed + 1))
    echo "known failure: $name"
  else
    failed=$((failed + 1))
    echo "failed: $name"
  fi
done
echo "known failures (listed in doc/known_issues.rst): $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $((passed + known_failed)) -gt 0 ]]
