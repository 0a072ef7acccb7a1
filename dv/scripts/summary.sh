#!/usr/bin/env bash
# ============================================================================
# summary.sh : count results, known failures do not fail the run
# ============================================================================
set -u
results=$1
known=$2
tests=$3
passed=0
failed=0
known_failed=0

[[ -s "$tests" ]] || { echo "summary: test list $tests missing or empty"; echo "0 passed, 1 failed"; exit 1; }

# A test without a result file never ran or never finished, and fails
while read -r name; do
  [[ -z "$name" ]] && continue
  file=$results/$name
  if [[ -f "$file" && "$(cat "$file")" == PASS ]]; then
    passed=$((passed + 1))
    continue
  fi
  [[ -f "$file" ]] || echo "no result: $name"
  if grep -qx "$name" <(grep -v '^#' "$known" 2>/dev/null | awk '{print $1}'); then
    known_failed=$((known_failed + 1))
    echo "known failure: $name"
  else
    failed=$((failed + 1))
    echo "failed: $name"
  fi
done < "$tests"

# Result files of tests outside the list point at a stale or misnamed rule
for file in "$results"/*; do
  [[ -e "$file" ]] || continue
  if ! grep -qx "$(basename "$file")" "$tests"; then
    failed=$((failed + 1))
    echo "failed: $(basename "$file") has a result but is not in the test list"
  fi
done

echo "known failures (listed in doc/known_issues.rst): $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
