# ============================================================================
# pnr_report.tcl : per-corner slack, routing and area of one block
# ============================================================================

# Runs as the flow's POST_FINAL_REPORT_TCL hook, or alone through the flow's
# run target on the stage named by PBD_STAGE (4_cts or 5_1_grt of a flow
# that has not finished), with parasitics estimated from that stage.
set report pbd_signoff.rpt
if { [ord::get_db_block] eq "NULL" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  set stage $::env(PBD_STAGE)
  load_design $stage.odb $stage.sdc
  set_propagated_clock [all_clocks]
  if { $stage eq "5_1_grt" } {
    estimate_parasitics -global_routing
  } else {
    estimate_parasitics -placement
  }
  set report pbd_signoff_$stage.rpt
}

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set out   [open $::env(REPORTS_DIR)/$report w]

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold  [sta::worst_slack -corner $corner -min]
  puts $out [format "slack %-5s setup %8.3f hold %8.3f" $corner $setup $hold]
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Fill cells are left out of both figures
set cells  0
set macros 0
set area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if { $type eq "BLOCK" } {
    incr macros
  } elseif { $type ne "CORE" } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / $dbu / $dbu }]
puts $out [format "cells %d macros %d area %.0f die %.0f" $cells $macros $area $die_area]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins and no wire was left unrouted
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in { POWER GROUND } } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "nets $nets unrouted $unrouted"

close $out
