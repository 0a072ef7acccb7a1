# ============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# ============================================================================

# Inputs come from the environment (PBD_STA_TOP, PBD_STA_NETLIST,
# PBD_STA_SDC, PBD_STA_LEFS, PBD_STA_LIBS, PBD_STA_REPORTS), as set by
# synth.sh. Runs in OpenROAD, which buffers the netlist before timing.

proc fail {message} {
  puts "sta: FAILED ($message)"
  exit 1
}

proc strip_bits {name} {
  regsub -all {\[[0-9]+\]} $name {} name
  regsub -all {_reg$} $name {} name
  return $name
}

foreach var {PBD_STA_TOP PBD_STA_NETLIST PBD_STA_SDC PBD_STA_LEFS PBD_STA_LIBS PBD_STA_REPORTS} {
  if {![info exists ::env($var)]} {
    fail "$var not set"
  }
}
set top     $::env(PBD_STA_TOP)
set reports $::env(PBD_STA_REPORTS)
file mkdir $reports

# Two threads, the share of one run on the shared build machine
set_thread_count 2

if {[catch {

  # --------------------------------------------------------------------------
  # Design
  # --------------------------------------------------------------------------

  foreach lef $::env(PBD_STA_LEFS) {
    read_lef $lef
  }
  foreach lib $::env(PBD_STA_LIBS) {
    read_liberty $lib
  }
  read_verilog $::env(PBD_STA_NETLIST)
  link_design $top
  read_sdc $::env(PBD_STA_SDC)

  # Recovery and removal checks are left to the layout flow, which places the
  # reset tree, so only data pins are timed here.
  set sta_recovery_removal_checks_enabled 0
  puts "sta: recovery and removal checks off (reset tree not yet placed)"

  # --------------------------------------------------------------------------
  # Linking and constraint checks
  # --------------------------------------------------------------------------

  set unmapped 0
  set macros {}
  set known {}
  foreach inst [get_cells *] {
    set cell [get_property $inst ref_name]
    if {![dict exists $known $cell]} {
      dict set known $cell [expr {[get_lib_cells -quiet */$cell] ne ""}]
    }
    if {![dict get $known $cell]} {
      incr unmapped
      puts "sta: no Liberty cell for [get_full_name $inst] ($cell)"
    }
    if {[string match RM_IHPSG13_* $cell]} {
      lappend macros $inst
    }
  }
  if {$unmapped > 0} {
    fail "$unmapped instances without a Liberty cell"
  }

  check_setup -verbose -no_clock -loops -generated_clocks > $reports/check_setup.rpt
  set handle [open $reports/check_setup.rpt]
  set problems [string trim [read $handle]]
  close $handle
  if {$problems ne ""} {
    puts [join [lrange [split $problems "\n"] 0 19] "\n"]
    fail "check_setup reported unclocked registers or loops, see $reports/check_setup.rpt"
  }

  # --------------------------------------------------------------------------
  # Buffering
  # --------------------------------------------------------------------------

  # abc sees no load on a net into macro pins, so an address bit may drive
  # 36 macros from one small gate, and the reset net reaches every flop.
  # Without placement, plain repair_design only resizes the driver of such a
  # net, so the pre-placement mode is used, which builds buffer trees against
  # the Liberty slew, capacitance and fanout limits from gain alone. The
  # layout flow does the same repair after placement with wire parasitics.
  puts "sta: buffering with repair_design -pre_placement, no wire parasitics"
  repair_design -pre_placement

  # --------------------------------------------------------------------------
  # Setup and hold
  # --------------------------------------------------------------------------

  set setup_paths [find_timing_paths -path_delay max -group_path_count 1]
  if {[llength $setup_paths] == 0} {
    fail "no constrained setup path"
  }
  set wns [get_property [lindex $setup_paths 0] slack]
  set whs [worst_slack -min]

  report_checks -path_delay max -group_path_count 10 -fields {slew capacitance fanout} \
    -digits 3 > $reports/setup_paths.rpt
  report_checks -path_delay min -group_path_count 10 -digits 3 > $reports/hold_paths.rpt
  report_tns -digits 3 > $reports/tns.rpt
  report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/drv.rpt

  puts [format "sta: worst setup slack %.3f ns, worst hold slack %.3f ns (slow corner, %s)" \
    $wns $whs [file tail [lindex $::env(PBD_STA_LIBS) 0]]]
  puts "sta: [string trim [exec cat $reports/tns.rpt]]"

  # --------------------------------------------------------------------------
  # Ten worst paths
  # --------------------------------------------------------------------------

  # Paths that differ only in a bus bit are listed once, worst first.
  set seen {}
  set listed 0
  puts "sta: ten worst setup paths, one per start and end register group"
  puts [format "  %9s  %6s  %-60s  %s" slack levels startpoint endpoint]
  foreach path [find_timing_paths -path_delay max -group_path_count 10000 -sort_by_slack] {
    set start [get_full_name [get_property $path startpoint]]
    set end   [get_full_name [get_property $path endpoint]]
    set key   "[strip_bits $start] [strip_bits $end]"
    if {[dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    set levels [expr {[llength [get_property $path points]] / 2}]
    puts [format "  %9.3f  %6d  %-60s  %s" [get_property $path slack] $levels $start $end]
    if {[incr listed] == 10} {
      break
    }
  }

  # --------------------------------------------------------------------------
  # SRAM macro ports
  # --------------------------------------------------------------------------

  if {[llength $macros] > 0} {
    set macro_out [get_pins -of_objects $macros -filter "direction == output"]
    set macro_in  [get_pins -of_objects $macros -filter "direction == input"]
    puts "sta: [llength $macros] SRAM macros timed from their slow-corner Liberty views"
    # Each search frees the paths of the one before, so every result is
    # read before the next search starts.
    set from_paths [find_timing_paths -from $macro_out -path_delay max -group_path_count 1]
    if {[llength $from_paths] > 0} {
      set path [lindex $from_paths 0]
      puts [format "sta: worst slack from macro read data %.3f ns to %s" \
        [get_property $path slack] [get_full_name [get_property $path endpoint]]]
    }
    set to_paths [find_timing_paths -to $macro_in -path_delay max -group_path_count 1]
    if {[llength $to_paths] > 0} {
      set path [lindex $to_paths 0]
      puts [format "sta: worst slack into macro inputs %.3f ns from %s" \
        [get_property $path slack] [get_full_name [get_property $path startpoint]]]
    }
    report_checks -from $macro_out -path_delay max -group_path_count 5 -digits 3 \
      > $reports/macro_read_paths.rpt
  }

} message]} {
  fail $message
}

puts "sta: reports in $reports"
if {$wns < 0} {
  puts [format "sta: FAILED (negative setup slack %.3f ns)" $wns]
  exit 1
}
puts "sta: setup met"
exit 0
