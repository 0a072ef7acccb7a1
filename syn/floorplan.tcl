# ============================================================================
# floorplan.tcl : die size from cell area and pin count
# ============================================================================

# Runs as the flow's PRE_FLOORPLAN_TCL hook. A unit laid out alone has
# every bit of its interface as a pin, which can crowd the edge of a die
# sized for utilization alone. The die is therefore grown until the pins
# take at most one track in PBD_PIN_TRACKS along the edge, on the mean
# pitch of the two pin layers. A fixed DIE_AREA is left as it is.
if { [env_var_exists_and_non_empty DIE_AREA] } {
  return
}

set block [ord::get_db_block]
set tech  [[ord::get_db] getTech]
set dbu   [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Pins and cell area
# ----------------------------------------------------------------------------

set pins 0
foreach bterm [$block getBTerms] {
  if { [[$bterm getNet] getSigType] ni { POWER GROUND } } {
    incr pins
  }
}

set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

set pitch_sum 0.0
foreach layer $::env(PBD_PIN_LAYERS) {
  set pitch_sum [expr { $pitch_sum + double([[$tech findLayer $layer] getPitch]) / $dbu }]
}
set pin_pitch [expr { $pitch_sum / [llength $::env(PBD_PIN_LAYERS)] }]

# ----------------------------------------------------------------------------
# Die side
# ----------------------------------------------------------------------------

set margin    $::env(CORE_MARGIN)
set core_side [expr { sqrt($cell_area / ($::env(CORE_UTILIZATION) / 100.0)) }]
set area_side [expr { $core_side + 2 * $margin }]
set pin_side  [expr { $pins * $::env(PBD_PIN_TRACKS) * $pin_pitch / 4 }]

puts [format "floorplan: %d pins, %.0f um2 of cells, die side %.0f um by area, %.0f um by pins" \
  $pins $cell_area $area_side $pin_side]

if { $pin_side > $area_side } {
  set side [expr { ceil($pin_side) }]
  set ::env(DIE_AREA)  "0 0 $side $side"
  set ::env(CORE_AREA) "$margin $margin [expr { $side - $margin }] [expr { $side - $margin }]"
  unset ::env(CORE_UTILIZATION)
  puts "floorplan: die set by the pins, $::env(DIE_AREA)"
}
