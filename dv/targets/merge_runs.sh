#!/usr/bin/env bash
# ============================================================================
# merge_runs.sh : judge the part runs of a split campaign as one test
# ============================================================================
set -u
dir=$1
name=$2
parts=$3
results=$(dirname "$dir")/results
mkdir -p "$results" "$dir/results"

# Each part by the judge of every simulation run
failed=()
rc=0
for ((part = 0; part < parts; part++)); do
  run=$dir/part$part
  verdict=$("$PBD_ROOT/dv/scripts/result.sh" "$run" "part$part" 2>&1)
  if [[ "$(cat "$dir/results/part$part" 2>/dev/null)" != PASS ]]; then
    failed+=("part$part")
    echo "$verdict"
  fi
  part_rc=$(cat "$run/rc" 2>/dev/null || echo missing)
  [[ "$rc" == 0 && "$part_rc" != 0 ]] && rc=$part_rc
done
echo "$rc" > "$dir/rc"

# Processor and wall seconds summed over the parts, for make times
cat "$dir"/part*/run.time 2>/dev/null \
  | awk 'NF == 3 { wall += $1; user += $2; sys += $3; n++ } END { if (n) printf "%.2f %.2f %.2f\n", wall, user, sys }' \
  > "$dir/run.time"
[[ -s "$dir/run.time" ]] || rm -f "$dir/run.time"

# One coverage database for make coverage
rm -f "$dir/coverage.dat"
databases=("$dir"/part*/coverage.dat)
if [[ -e "${databases[0]}" ]]; then
  verilator_coverage --write "$dir/coverage.dat" "${databases[@]}" > "$dir/coverage.log" 2>&1 \
    || { failed+=("coverage"); echo "coverage merge failed, see $dir/coverage.log"; }
fi

if [[ ${#failed[@]} -eq 0 ]]; then
  echo PASS > "$results/$name"
  echo "PASS $name ($parts parts)"
else
  echo FAIL > "$results/$name"
  echo "FAIL $name (${failed[*]} failed, of $parts parts)"
fi
