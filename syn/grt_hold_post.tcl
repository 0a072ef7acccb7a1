# ============================================================================
# grt_hold_post.tcl : real constraints after global-route repair
# ============================================================================

set ::env(PBD_OUTPUT_HOLD_MARGIN) 0.0
# The flow clears SDC_FILE before this stage, so the path is taken from here
read_sdc [file join [file dirname [info script]] pbd.sdc]
set_propagated_clock [all_clocks]

# SRAM clock pins lose the margin of grt_hold_pre.tcl
if { [llength [info procs ::pbd_macro_clock_pins]] > 0 } {
  set macro_clock_pins [::pbd_macro_clock_pins]
  if { [llength $macro_clock_pins] > 0 } {
    unset_clock_uncertainty -hold $macro_clock_pins
  }
}
