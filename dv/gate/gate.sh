#!/usr/bin/env bash
# ============================================================================
# gate.sh : Icarus test of one laid-out netlist
# ============================================================================
# Usage: gate.sh <unit> <pnr build folder> <output folder> [netlist]
set -uo pipefail
unit=$1
pnr=$2
out=$3
root=${PBD_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
name=${unit#pbd_}
bench=$root/dv/gate/tb_gate_$name.sv
results=$pnr/$unit/results/ihp-sg13g2/$unit/base
cells=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

fail() {
  echo "gate $unit: FAILED ($1)"
  exit 1
}

for tool in iverilog vvp timeout /usr/bin/time; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -n "${PDK_ROOT:-}" && -d $cells ]] || fail "standard cell models not found"
[[ -f $bench ]] || fail "no testbench $bench"

# The routed netlist, unless one is named. A unit whose layout has not
# finished fails here, and never falls back to its synthesized netlist.
if [[ -n ${4:-} ]]; then
  netlist=$4
  [[ -f $netlist ]] || fail "no netlist $netlist"
else
  netlist=$results/6_final.v
  [[ -f $netlist ]] || fail "no routed netlist $netlist, make pnr-$unit has not finished"
fi

# Parts of a unit laid out in parts (GATE_PARTS, from syn/blocks.mk) are
# read from their own routed netlists. A part that the unit's netlist
# instantiates and whose layout has not finished fails the test.
netlists=("$netlist")
for part in ${GATE_PARTS:-}; do
  grep -qE "^\s*$part\s" "$netlist" || continue
  part_netlist=$pnr/$part/results/ihp-sg13g2/$part/base/6_final.v
  [[ -f $part_netlist ]] || fail "no routed netlist $part_netlist of part $part, make pnr-$part has not finished"
  netlists+=("$part_netlist")
done

# SRAM macros use the kit's behavioural models
macros=()
for macro in $(cat "${netlists[@]}" | grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' | sort -u); do
  model=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/$macro.v
  [[ -f $model ]] || fail "no model for $macro"
  macros+=("$model")
  core=${macro:0:13}_core_behavioral
  [[ $macro == *_bm_bist ]] && core+=_bm_bist
  [[ $macro == RM_IHPSG13_2P_* ]] && core+=_ideal
  macros+=("$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/$core.v")
done
mapfile -t macros < <(printf '%s\n' "${macros[@]}" | awk 'NF && !seen[$0]++')

mkdir -p "$out"

# Defines of a unit laid out at reduced size (GATE_DEFINES, NAME=VALUE
# pairs) reach the testbench and its generator alike
defines=()
generator_defines=()
for define in ${GATE_DEFINES:-}; do
  defines+=("-D$define")
  generator_defines+=(--define "$define")
done

# Stimulus and expected values from the testbench's own generator
generator=$root/dv/gate/gen_gate_$name.py
plusargs=()
if [[ -f $generator ]]; then
  command -v python3 > /dev/null || fail "python3 not found"
  timeout "${GATE_STEP_TIMEOUT:-600}" python3 "$generator" --out "$out" ${generator_defines[@]+"${generator_defines[@]}"} > "$out/gen.log" 2>&1 \
    || fail "$(basename "$generator"), see $out/gen.log"
  plusargs+=("+data=$out")
fi

# An optional address-space limit keeps the whole instance from starving
# other jobs on a shared machine. Hitting it fails the run.
[[ -z ${GATE_MEM_KB:-} ]] || ulimit -v "$GATE_MEM_KB" || fail "memory limit"

/usr/bin/time -f "build: %e s wall, %M kB peak" -o "$out/build.time" \
  iverilog -g2012 -gno-specify ${defines[@]+"${defines[@]}"} -o "$out/sim.vvp" -s "tb_gate_$name" \
  -I "$root/rtl/common" "$root/rtl/pkg/pbd_pkg.sv" "$bench" "${netlists[@]}" \
  "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" ${macros[@]+"${macros[@]}"} > "$out/build.log" 2>&1 || {
  grep -v "sorry: ifnone" "$out/build.log" | tail -20
  fail "iverilog, see $out/build.log"
}
/usr/bin/time -f "run: %e s wall, %M kB peak" -o "$out/run.time" \
  timeout "${GATE_TIMEOUT:-600}" vvp -n "$out/sim.vvp" ${plusargs[@]+"${plusargs[@]}"} \
  > "$out/run.log" 2>&1
status=$?
cat "$out/build.time" "$out/run.time" | sed "s|^|gate $unit: |"
grep -E "TEST (PASSED|FAILED)" "$out/run.log" | sed "s|^|gate $unit: |"
if ((status != 0)) || ! grep -q "^TEST PASSED" "$out/run.log"; then
  fail "vvp exit $status on $(basename "$netlist"), see $out/run.log"
fi
echo "gate $unit: PASS on ${netlists[*]}"
