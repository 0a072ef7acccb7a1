#!/usr/bin/env bash
# ============================================================================
# gate_sim.sh : top-level test on the pbd_top netlist in Verilator
# ============================================================================
# Usage: gate_sim.sh <netlist> <output folder> [test] [cycle limit]
set -uo pipefail
netlist=$1
out=$2
test=${3:-wrap}
max_cycles=${4:-200000}
root=${PBD_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
seed=${SEED:-1}
jobs=${GATE_JOBS:-4}
opt=${GATE_OPT:--O0}
step_timeout=${GATE_STEP_TIMEOUT:-600}
build_timeout=${GATE_BUILD_TIMEOUT:-3600}
run_timeout=${GATE_RUN_TIMEOUT:-5400}
liberty=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

fail() {
  echo "gate-top $test: FAILED ($1)"
  exit 1
}

# One step under a wall-clock limit, timed
step() {
  local name=$1 limit=$2 log=$3
  shift 3
  /usr/bin/time -f "$name: %e s wall, %M kB peak" -o "$out/$name.time" \
    timeout "$limit" "$@" >> "$log" 2>&1
  local status=$?
  [[ -f $out/$name.time ]] && tail -1 "$out/$name.time"
  if ((status == 124)); then
    fail "$name passed its limit of $limit s, see $log"
  elif ((status != 0)); then
    tail -20 "$log"
    fail "$name exit $status, see $log"
  fi
}

for tool in "${VERILATOR:-verilator}" "${PYTHON:-python3}" make stdbuf /usr/bin/time timeout; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -n "${PDK_ROOT:-}" && -f $liberty && -d $sram ]] || fail "kit Liberty or SRAM models not found"
[[ -f $netlist ]] || fail "no netlist $netlist, run make synth first"
rm -rf "$out"
mkdir -p "$out"

# ----------------------------------------------------------------------------
# Stimulus and models
# ----------------------------------------------------------------------------

# Stimulus first, so that a missing package fails before the long build
gen=$out/gen
mkdir -p "$gen"
step gen "$step_timeout" "$out/gen.log" "${PYTHON:-python3}" "$root/dv/gen/pbd_gen.py" "$test" \
  --seed "$seed" --out "$gen" --check-py3gpp

# Verilator reads no UDP, so every standard cell is written out as the logic
# of its Liberty pin functions. With a library of small cell modules instead,
# Verilator passed 7 GB on the whole instance without finishing. The SRAM
# macros keep the kit's own models, in their functional form.
step cells "$step_timeout" "$out/cells.log" "${PYTHON:-python3}" "$root/dv/gate/cells.py" \
  --liberty "$liberty" --netlist "$netlist" --out "$out/netlist.v"
cat "$out/cells.log"

macros=()
for macro in $(grep -oE '^\s*RM_IHPSG13_[A-Za-z0-9_]+' "$netlist" | sort -u); do
  core=${macro:0:13}_core_behavioral
  [[ $macro == *_bm_bist ]] && core+=_bm_bist
  [[ $macro == RM_IHPSG13_2P_* ]] && core+=_ideal
  for model in "$sram/$macro.v" "$sram/$core.v"; do
    [[ -f $model ]] || fail "no model $model"
    macros+=("$model")
  done
done
mapfile -t macros < <(printf '%s\n' "${macros[@]}" | awk 'NF && !seen[$0]++')

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

cat > "$out/files.f" << LIST
+incdir+$root/rtl/common
+incdir+$root/dv/top
+incdir+$root/dv/model
+define+FUNCTIONAL
+define+PBD_GATE_NETLIST
--timescale 1ns/100ps
$root/rtl/pkg/pbd_pkg.sv
$root/dv/top/pbd_tb_if.sv
$root/dv/top/pbd_tb_pkg.sv
$root/dv/gate/gate_inject.sv
$root/dv/top/pbd_tb_top.sv
$out/netlist.v
$(printf '%s\n' "${macros[@]}")
LIST

# Verilator runs apart from the C++ build, because it holds about 6 GB on
# the whole instance until its own build step ends. The 360 MB of C++ are
# compiled at -O0 by default: -O1 took about 22 CPU seconds per MB against 5,
# which is hours on a shared machine, for a simulation that is faster by
# less than that.
echo "gate-top $test: building $(basename "$netlist") in Verilator, log in $out/build.log"
step verilate "$build_timeout" "$out/build.log" "${VERILATOR:-verilator}" --main --exe --timing \
  --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -j "$jobs" \
  -CFLAGS "$opt" +define+PBD_SIM -f "$out/files.f" --top-module pbd_tb_top -Mdir "$out/obj" \
  -o "$out/sim"
step compile "$build_timeout" "$out/build.log" make -C "$out/obj" -f Vpbd_tb_top.mk -j "$jobs" \
  OPT_FAST="$opt" OPT_SLOW="$opt" OPT_GLOBAL="$opt"
[[ -x $out/sim ]] || fail "no simulation binary after the C++ build"

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

# The cycle limit of the testbench ends a hung run. The wall-clock limit is
# only a guard against a stalled host, and reaching it fails the run. Output
# is line buffered so that a stopped run still shows the reports it checked.
cd "$out" || fail "no folder $out"
/usr/bin/time -f "run: %e s wall, %M kB peak" -o "$out/run.time" \
  timeout "$run_timeout" stdbuf -oL "$out/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +test="$test" +gen="$gen" +max_cycles="$max_cycles" > "$out/run.log" 2>&1
rc=$?
[[ -f $out/run.time ]] && tail -1 "$out/run.time"
((rc != 124)) || fail "run passed its limit of $run_timeout s, see $out/run.log"
if ((rc == 0)) && grep -q "^TEST PASSED" "$out/run.log" \
  && ! grep -qE "^TEST FAILED|%Error|Assertion failed|assertion .* failed" "$out/run.log"; then
  echo "gate-top $test: PASS on $netlist ($(grep -c '^INFO.* report ' "$out/run.log") reports)"
else
  grep -E "TEST FAILED|%Error|ERROR" "$out/run.log" | head -5
  fail "exit $rc, see $out/run.log"
fi
