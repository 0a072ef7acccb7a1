# ============================================================================
# pnr_clock.tcl : fast-corner clock arrival of one routed block
# ============================================================================

# Only the fast corner is read. With both corners, OpenSTA takes the pin
# capacitances and the internal clock latency of a part read as a macro from
# the library read first, the slow one, even at the fast scene.
set ::env(CORNERS) fast

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] clock_latency.tcl]
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set insertion_fast [::pbd_insertion_fast $::env(SDC_FILE)]
lassign [::pbd_fast_clock_latency] earliest latest earliest_pin

set out [open $::env(REPORTS_DIR)/pbd_clock.rpt w]
puts $out [format "clock fast earliest %.4f latest %.4f insertion_fast %.4f pin %s" \
  $earliest $latest $insertion_fast $earliest_pin]
close $out
