# ============================================================================
# grt_hold_pre.tcl : extra hold margin for global-route repair
# ============================================================================

source [file join [file dirname [info script]] grt_clock_delay.tcl]

set ::env(PBD_OUTPUT_HOLD_MARGIN) 0.3
# The flow clears SDC_FILE before this stage, so the path is taken from here
read_sdc [file join [file dirname [info script]] pbd.sdc]
set_propagated_clock [all_clocks]

# SRAM macro inputs
#
# The hold check at an SRAM input gets PBD_MACRO_HOLD_MARGIN on top of the
# flow's margin, as hold uncertainty on the macro's clock pins, because the
# routed parasitics took more than the flow's margin off the address and
# data inputs of the pbd_ingest banks. grt_hold_post.tcl removes it again.
proc ::pbd_macro_clock_pins { } {
  set pins {}
  foreach inst [[ord::get_db_block] getInsts] {
    if { [string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
      foreach pin { A_CLK B_CLK } {
        if { [$inst findITerm $pin] ne "NULL" } {
          lappend pins [get_pins [$inst getName]/$pin]
        }
      }
    }
  }
  return $pins
}

set macro_clock_pins [::pbd_macro_clock_pins]
if { [llength $macro_clock_pins] > 0 } {
  set_clock_uncertainty -hold $::env(PBD_MACRO_HOLD_MARGIN) $macro_clock_pins
  puts "grt_hold_pre: hold margin $::env(PBD_MACRO_HOLD_MARGIN) ns more on [llength $macro_clock_pins] SRAM clock pins"
}
