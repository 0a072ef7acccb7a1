# ============================================================================
# ingest_macros.tcl : sample buffer bank placement of pbd_ingest
# ============================================================================

# Both banks sit in one column at the left core edge, periphery down, so
# the logic and the pins share the free right and upper parts of the core.
set bank_pitch 680.0
set banks {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
    lappend banks [$inst getName]
  }
}
set row 0
foreach name [lsort $banks] {
  place_macro -macro_name $name -location [list 60.0 [expr { 60.0 + $row * $bank_pitch }]] \
    -orientation R0
  incr row
}
