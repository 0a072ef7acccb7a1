#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration with latch, loop and driver checks
# ============================================================================
set -uo pipefail
root=${PBD_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
export PBD_ROOT=$root
export TMPDIR=/tmp

command -v yosys > /dev/null || { echo "elab: yosys not found"; exit 1; }

# The RAM wrappers instantiate SG13G2 SRAM macros in the synthesis view, so
# their Liberty views are read as black boxes.
[[ -n "${PDK_ROOT:-}" ]] || { echo "elab: FAILED (PDK_ROOT not set, SRAM macro views needed)"; exit 1; }
mapfile -t sram_libs < <(ls "$PDK_ROOT"/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib 2> /dev/null)
((${#sram_libs[@]} > 0)) || { echo "elab: FAILED (no SRAM Liberty files under PDK_ROOT)"; exit 1; }

# ELAB_TOP and ELAB_DEFINES check one unit, for example the reduced decoder
# of the layout (ELAB_TOP=pbd_ldpc ELAB_DEFINES=-DPBD_LANES=16)
top=${ELAB_TOP:-pbd_top}
defines=${ELAB_DEFINES:-}
build=${BUILD:-$root/build}/elab/$top
mkdir -p "$build"
mapfile -t files < <("$root/syn/flist.sh" "$root/rtl/pbd_top.f")

{
  for lib in "${sram_libs[@]}"; do
    echo "read_liberty -lib $lib"
  done
} > "$build/elab.ys"
cat >> "$build/elab.ys" <<YOSYS
read_slang -DSYNTHESIS $defines -I $root/rtl/common --top $top ${files[*]}
hierarchy -check -top $top
proc
opt_clean
tee -o $build/check.txt check
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
stat
YOSYS

if ! yosys -q -l "$build/elab.log" -s "$build/elab.ys" > /dev/null 2>&1; then
  echo "elab $top: FAILED (yosys error or latch found), see $build/elab.log"
  grep -iE "error|latch|assert" "$build/elab.log" | head -20
  exit 1
fi

# check reports loops, undriven and multiply driven nets as warnings
problems=$(grep -ciE "found logic loop|multiple conflicting drivers|is used but has no driver|undriven" "$build/check.txt" || true)
if [[ "$problems" != "0" ]]; then
  echo "elab $top: FAILED ($problems problems)"
  grep -iE "loop|driver|undriven" "$build/check.txt" | head -20
  exit 1
fi
if ! grep -q "Found and reported 0 problems" "$build/check.txt"; then
  echo "elab $top: FAILED (check summary missing or problems reported)"
  tail -20 "$build/check.txt"
  exit 1
fi
echo "elab $top: clean (no latch, loop, undriven or multiply driven net)"
