#!/usr/bin/env bash
# ============================================================================
# gate_sim.sh : top-level test on the pbd_top netlist in Verilator
# ============================================================================
# Usage: gate_sim.sh <netlist> <output folder> [test] [cycle limit]
set -uo pipefail
netlist=$1
out=$2
test=${3:-e2e_qpsk}
max_cycles=${4:-1500000}
root=${PBD_ROOT:-$(cd "$(dirname "$0")/../.." && pwd)}
seed=${SEED:-1}
liberty=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

fail() {
  echo "gate-top $test: FAILED ($1)"
  exit 1
}

for tool in "${VERILATOR:-verilator}" "${PYTHON:-python3}" make stdbuf /usr/bin/time timeout; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -n "${PDK_ROOT:-}" && -f $liberty && -d $sram ]] || fail "kit Liberty or SRAM models not found"
[[ -f $netlist ]] || fail "no netlist $netlist, run make synth first"
mkdir -p "$out"

# ----------------------------------------------------------------------------
# Cell and macro models
# ----------------------------------------------------------------------------

# Verilator reads no UDP, so every standard cell is written out as the logic
# of its Liberty pin functions. With a library of small cell modules instead,
# Verilator passed 7 GB on the whole instance without finishing. The SRAM
# macros keep the kit's own models, in their functional form.
"${PYTHON:-python3}" "$root/dv/gate/cells.py" --liberty "$liberty" --netlist "$netlist" \
  --out "$out/netlist.v" || fail "cell logic"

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
/usr/bin/time -f "verilate: %e s wall, %M kB peak" -o "$out/verilate.time" \
  timeout "${GATE_BUILD_TIMEOUT:-5400}" "${VERILATOR:-verilator}" --main --exe --timing --assert \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  -j "${GATE_JOBS:-2}" -CFLAGS "${GATE_OPT:--O0}" +define+PBD_SIM -f "$out/files.f" --top-module pbd_tb_top \
  -Mdir "$out/obj" -o "$out/sim" > "$out/build.log" 2>&1 \
  || {
    tail -20 "$out/build.log"
    fail "Verilator, see $out/build.log"
  }
/usr/bin/time -f "compile: %e s wall, %M kB peak" -o "$out/compile.time" \
  timeout "${GATE_BUILD_TIMEOUT:-5400}" make -C "$out/obj" -f Vpbd_tb_top.mk -j "${GATE_JOBS:-2}" \
  OPT_FAST="${GATE_OPT:--O0}" OPT_SLOW="${GATE_OPT:--O0}" OPT_GLOBAL="${GATE_OPT:--O0}" \
  >> "$out/build.log" 2>&1 \
  || {
    tail -20 "$out/build.log"
    fail "C++ build, see $out/build.log"
  }
cat "$out/verilate.time" "$out/compile.time"

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

gen=$out/gen
mkdir -p "$gen"
"${PYTHON:-python3}" "$root/dv/gen/pbd_gen.py" "$test" --seed "$seed" --out "$gen" --check-py3gpp \
  > "$out/gen.log" 2>&1 || fail "stimulus generation, see $out/gen.log"

# The cycle limit of the testbench ends a hung run. The wall-clock limit is
# only a guard against a stalled host and never counts as a result. Output
# is line buffered so that a stopped run still shows the reports it checked.
(
  cd "$out" && /usr/bin/time -f "run: %e s wall, %M kB peak" -o "$out/run.time" \
    timeout "${GATE_RUN_TIMEOUT:-7200}" stdbuf -oL "$out/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$test" +gen="$gen" +max_cycles="$max_cycles" > "$out/run.log" 2>&1
  echo $? > "$out/rc"
)
cat "$out/run.time"
rc=$(cat "$out/rc")
if [[ $rc == 0 ]] && grep -q "^TEST PASSED" "$out/run.log" \
  && ! grep -qE "^TEST FAILED|%Error|Assertion failed|assertion .* failed" "$out/run.log"; then
  echo "gate-top $test: PASS on $netlist ($(grep -c '^INFO.* report ' "$out/run.log") reports)"
else
  grep -E "TEST FAILED|%Error|ERROR" "$out/run.log" | head -5
  fail "exit $rc, see $out/run.log"
fi
