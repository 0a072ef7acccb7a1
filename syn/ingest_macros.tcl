# ============================================================================
# ingest_macros.tcl : sample buffer bank placement of pbd_ingest
# ============================================================================

# Bank 0 is mirrored so that the pins of both banks face one logic band
# between them, which opens onto the free strip at the right core edge. With
# both peripheries down, the cells at bank 1's pins were boxed in between the
# banks and their nets crossed a bank, where no routing layer has a track.
set bank_sites {
  {60.0   60.0 MX}
  {60.0 1220.0 R0}
}

set banks {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
    lappend banks [$inst getName]
  }
}

foreach name [lsort $banks] site $bank_sites {
  lassign $site x y orientation
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
