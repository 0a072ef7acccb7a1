#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator -Wall and slang on every shipped build
# ============================================================================
set -uo pipefail
root=${PBD_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
export PBD_ROOT=$root
build=${BUILD:-$root/build}/lint
mkdir -p "$build"
status=0

for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "lint: $tool not found"; exit 1; }
done

# Shipped builds: the instance top level
for top in pbd_top; do
  list=$root/rtl/$top.f
  if verilator --lint-only -Wall -Wno-fatal "$root/syn/lint_waivers.vlt" \
      -f "$list" --top-module "$top" > "$build/$top.verilator.log" 2>&1 \
      && ! grep -qE "^%(Warning|Error)" "$build/$top.verilator.log"; then
    echo "lint verilator $top: clean"
  else
    echo "lint verilator $top: FAILED"
    grep -E "^%(Warning|Error)" "$build/$top.verilator.log" | head -40
    status=1
  fi

  mapfile -t files < <("$root/syn/flist.sh" "$list")
  if slang --top "$top" -I "$root/rtl/common" "${files[@]}" \
      > "$build/$top.slang.log" 2>&1 \
      && grep -q "0 errors, 0 warnings" "$build/$top.slang.log"; then
    echo "lint slang $top: clean"
  else
    echo "lint slang $top: FAILED"
    grep -E "warning|error" "$build/$top.slang.log" | head -40
    status=1
  fi
done

exit $status
