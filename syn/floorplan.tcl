# ============================================================================
# floorplan.tcl : die size from kept cell area and pin count
# ============================================================================

# Runs as the flow's PRE_FLOORPLAN_TCL hook, before the floorplan step
# removes the synthesis buffers and gives every tie load a tie cell of its
# own. The die is sized for CORE_UTILIZATION of the cells that step keeps,
# because sizing it from the synthesized area left dies at 22 to 28%. A unit
# laid out alone also has every bit of its interface as a pin, which can
# crowd the edge of a die sized for utilization alone. The die is therefore
# grown until the pins take at most one track in PBD_PIN_TRACKS along the
# edge, on the mean pitch of the two pin layers. A fixed DIE_AREA is left as
# it is.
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

proc master_area { master dbu } {
  return [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

# Buffers go, and a tie cell is counted once per load it will drive
set cell_area   0.0
set buffer_area 0.0
set tie_area    0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [master_area $master $dbu]
  set cell_area [expr { $cell_area + $area }]
  if { [string match sg13g2_buf_* [$master getName]] } {
    set buffer_area [expr { $buffer_area + $area }]
  } elseif { [string match sg13g2_tie* [$master getName]] } {
    set loads 0
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if { $net ne "NULL" && [$iterm isOutputSignal] } {
        set loads [expr { $loads + [llength [$net getITerms]] - 1 }]
      }
    }
    set tie_area [expr { $tie_area + max($loads - 1, 0) * $area }]
  }
}
set kept_area [expr { $cell_area - $buffer_area + $tie_area }]

set pitch_sum 0.0
foreach layer $::env(PBD_PIN_LAYERS) {
  set pitch_sum [expr { $pitch_sum + double([[$tech findLayer $layer] getPitch]) / $dbu }]
}
set pin_pitch [expr { $pitch_sum / [llength $::env(PBD_PIN_LAYERS)] }]

# ----------------------------------------------------------------------------
# Die side
# ----------------------------------------------------------------------------

set margin    $::env(CORE_MARGIN)
set core_side [expr { sqrt($kept_area / ($::env(CORE_UTILIZATION) / 100.0)) }]
set area_side [expr { $core_side + 2 * $margin }]
set pin_side  [expr { $pins * $::env(PBD_PIN_TRACKS) * $pin_pitch / 4 }]

puts [format "floorplan: %d pins, %.0f um2 of cells, %.0f um2 kept after buffer removal" \
  $pins $cell_area $kept_area]
puts [format "floorplan: die side %.0f um by area, %.0f um by pins" $area_side $pin_side]

set side [expr { ceil(max($area_side, $pin_side)) }]
set ::env(DIE_AREA)  "0 0 $side $side"
set ::env(CORE_AREA) "$margin $margin [expr { $side - $margin }] [expr { $side - $margin }]"
unset ::env(CORE_UTILIZATION)
if { $pin_side > $area_side } {
  puts "floorplan: die set by the pins, $::env(DIE_AREA)"
} else {
  puts "floorplan: die set by the kept cell area, $::env(DIE_AREA)"
}
