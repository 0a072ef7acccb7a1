# ============================================================================
# grt_hold_post.tcl : real output bounds after global-route repair
# ============================================================================

set ::env(PBD_OUTPUT_HOLD_MARGIN) 0.0
# The flow clears SDC_FILE before this stage, so the path is taken from here
read_sdc [file join [file dirname [info script]] pbd.sdc]
set_propagated_clock [all_clocks]
