# ============================================================================
# grt_hold_post.tcl : real output bounds after global-route repair
# ============================================================================

set ::env(PBD_OUTPUT_HOLD_MARGIN) 0.0
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
