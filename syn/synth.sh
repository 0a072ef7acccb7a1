#!/usr/bin/env bash
# ============================================================================
# synth.sh : Yosys synthesis and OpenSTA timing of one top
# ============================================================================
set -uo pipefail
root=${PBD_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
export PBD_ROOT=$root
export TMPDIR=/tmp

top=${1:-pbd_top}
build=${SYN_BUILD:-${BUILD:-$root/build}/synth}/$top
period_ps=10417
max_mem_bits=4096
syn_timeout=${SYN_TIMEOUT:-3600}

fail() {
  echo "synth $top: FAILED ($1)"
  exit 1
}

# ----------------------------------------------------------------------------
# Tools and libraries
# ----------------------------------------------------------------------------

for tool in yosys sta timeout bc; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[[ -n "${PDK_ROOT:-}" ]] || fail "PDK_ROOT not set"

stdcell_lib=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
sdc=$root/syn/pbd.sdc
for file in "$stdcell_lib" "$sdc"; do
  [[ -f "$file" ]] || fail "$file missing"
done
mapfile -t sram_libs < <(ls "$sram_dir"/RM_IHPSG13_*_slow_1p08V_125C.lib 2> /dev/null)
((${#sram_libs[@]} > 0)) || fail "no SRAM Liberty files in $sram_dir"

rm -rf "$build"
mkdir -p "$build/reports"

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# A unit is read with the package, the common blocks and its own folder (its
# .f list where there is one). The instance top adds its own file list.
units=()
unit_dir=
if [[ "$top" == pbd_top ]]; then
  units=("$root/rtl/pbd_top.f" "$root"/rtl/*/*.f)
else
  source_file=$(grep -lE "^\s*module\s+$top\b" "$root"/rtl/*/*.sv | head -1)
  [[ -n "$source_file" ]] || fail "no module $top under rtl/"
  unit_dir=$(dirname "$source_file")
  mapfile -t unit_lists < <(ls "$unit_dir"/*.f 2> /dev/null)
  if ((${#unit_lists[@]} > 0)); then
    units=("${unit_lists[@]}")
  fi
fi

{
  echo "$root/rtl/pkg/pbd_pkg.sv"
  if [[ -n "${unit_dir:-}" ]]; then
    ls "$unit_dir"/*_pkg.sv 2> /dev/null || true
  fi
  "$root/syn/flist.sh" "$root/rtl/common/common.f"
  for list in "${units[@]}"; do
    "$root/syn/flist.sh" "$list"
  done
  if ((${#units[@]} == 0)); then
    ls "$unit_dir"/*.sv
  fi
} | awk '!seen[$0]++' > "$build/sources.txt" || fail "file list could not be expanded"

mapfile -t files < "$build/sources.txt"
for file in "${files[@]}"; do
  [[ -f "$file" ]] || fail "source $file missing"
done
includes="-I $root/rtl/common"
for dir in $(dirname "${files[@]}" | sort -u); do
  includes+=" -I $dir"
done

# ----------------------------------------------------------------------------
# Yosys
# ----------------------------------------------------------------------------

cat > "$build/abc.constr" << CONSTR
set_driving_cell sg13g2_buf_4
set_load 6.0
CONSTR

# Yosys's default mapping script without the SAT sweeps (&fraig, scorr),
# which did not finish within an hour on the comparator trees of pbd_demap.
abc_script="+strash;dc2;&get,-n;&dch,-f;&nf,{D};&put;buffer;upsize,{D};dnsize,{D};stime,-p"

cat > "$build/synth.tcl" << YOSYS
yosys -import
set lib $stdcell_lib
set dont_use {-dont_use sg13g2_lgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_slgcp_1 -dont_use sg13g2_dfrbp_2}

read_liberty -lib \$lib
foreach sram_lib {${sram_libs[*]}} {
  read_liberty -lib \$sram_lib
}
read_slang -DSYNTHESIS $includes --top $top ${files[*]}
hierarchy -check -top $top
synth -top $top -booth -noabc -run :fine -extra-map +/choices/kogge-stone.v

# Memories left after the stand-ins must fit the flop limit
set report [open $build/reports/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\\\$mem_v2]] "\n"] {
  if {\$path eq ""} { continue }
  set slash [string first "/" \$path]
  set module [string range \$path 0 [expr {\$slash - 1}]]
  set cell [string range \$path [expr {\$slash + 1}] end]
  set width [rtlil::get_param -uint \$module \$cell WIDTH]
  set size [rtlil::get_param -uint \$module \$cell SIZE]
  set bits [expr {\$width * \$size}]
  set verdict [expr {\$bits > $max_mem_bits ? "OVER" : "ok"}]
  puts \$report "\$verdict \$cell \$size x \$width = \$bits bits"
}
close \$report

synth -top $top -booth -noabc -run fine: -extra-map +/choices/kogge-stone.v
opt -purge
yosys rename -wire -suffix _reg {t:\$_*DFF*}

# Mapping runs module by module, which keeps abc fast on the whole
# instance, and the netlist is flattened once mapped.
dfflibmap -liberty \$lib {*}\$dont_use
opt
setundef -zero
abc -script "$abc_script" -D $period_ps -liberty \$lib {*}\$dont_use -constr $build/abc.constr
flatten
splitnets
opt_clean -purge

hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
insbuf -buf sg13g2_buf_1 A X

tee -o $build/reports/check.txt check -mapped
tee -o $build/reports/stat.txt stat -liberty \$lib
write_verilog -noattr -noexpr -nohex -nodec $build/$top.v
YOSYS

start=$(date +%s)
timeout "$syn_timeout" yosys -q -l "$build/synth.log" -c "$build/synth.tcl" > /dev/null 2>&1
status=$?
if ((status == 124)); then
  fail "yosys timed out after $syn_timeout s"
elif ((status != 0)); then
  grep -iE "error" "$build/synth.log" | head -20
  fail "yosys error, see $build/synth.log"
fi
echo "synth $top: yosys took $(($(date +%s) - start)) s"

# ----------------------------------------------------------------------------
# Synthesis results
# ----------------------------------------------------------------------------

[[ -s "$build/$top.v" ]] || fail "no netlist written"
cells=$(awk '/cells$/ && !found {print $1; found=1}' "$build/reports/stat.txt")
area=$(awk '/Chip area for (top )?module/ {print $NF}' "$build/reports/stat.txt" | tail -1)
flops=$(grep -E "sg13g2_(s)?df" "$build/reports/stat.txt" | awk '{sum += $1} END {print sum + 0}')
[[ -n "$cells" && -n "$area" ]] || fail "cell count or area missing from $build/reports/stat.txt"
echo "synth $top: $cells cells ($flops flops), $area um2 of standard cells"

# SRAM macros by type, with their Liberty areas
grep -oE "^\s*RM_IHPSG13_[A-Za-z0-9_]+ " "$build/$top.v" | tr -d ' ' | sort | uniq -c \
  > "$build/reports/macro_count.txt"
: > "$build/reports/macros.txt"
macros=0
macro_area=0
while read -r count type; do
  type_lib=$sram_dir/${type}_slow_1p08V_125C.lib
  type_area=$(awk '/^[ \t]*area[ \t]*:/ {gsub(/[;]/, "", $3); print $3; exit}' "$type_lib")
  [[ -n "$type_area" ]] || fail "no area for $type in $type_lib"
  printf "%4d x %-36s %12.0f um2\n" "$count" "$type" "$(echo "$count * $type_area" | bc -l)" \
    >> "$build/reports/macros.txt"
  macros=$((macros + count))
  macro_area=$(echo "$macro_area + $count * $type_area" | bc -l)
done < "$build/reports/macro_count.txt"
printf "synth %s: %d SRAM macros, %.0f um2\n" "$top" "$macros" "$macro_area"
sed 's/^/  /' "$build/reports/macros.txt"

problems=$(awk '/^Found and reported/ {print $4}' "$build/reports/check.txt")
[[ -n "$problems" ]] || fail "check summary missing from $build/reports/check.txt"
if ((problems > 0)); then
  echo "synth $top: yosys check reported $problems problems, see $build/reports/check.txt"
  grep "^Warning" "$build/reports/check.txt" | head -5 | sed 's/^/  /'
fi

mem_status=0
if grep -q "^OVER" "$build/reports/memories.txt"; then
  echo "synth $top: arrays above $max_mem_bits bits outside the RAM wrappers (the layout flow refuses them):"
  grep "^OVER" "$build/reports/memories.txt" | sed 's/^/  /'
  mem_status=1
fi

# ----------------------------------------------------------------------------
# Static timing
# ----------------------------------------------------------------------------

export PBD_STA_TOP=$top
export PBD_STA_NETLIST=$build/$top.v
export PBD_STA_SDC=$sdc
export PBD_STA_LIBS="$stdcell_lib ${sram_libs[*]}"
export PBD_STA_REPORTS=$build/reports
timeout "$syn_timeout" sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$build/sta.log" 2>&1
sta_status=$?
grep -E "^(sta:|  )" "$build/sta.log"
if ! grep -qE "^sta: (setup met|FAILED)" "$build/sta.log"; then
  tail -20 "$build/sta.log"
  fail "sta did not finish, see $build/sta.log"
fi
((sta_status == 0)) || fail "timing, see $build/reports"
((mem_status == 0)) || fail "memory above the flop limit"
echo "synth $top: setup met at 96 MHz, slow corner"
