# ============================================================================
# grt_hold_pre.tcl : output hold margin for global-route repair
# ============================================================================

set ::env(PBD_OUTPUT_HOLD_MARGIN) 0.3
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
