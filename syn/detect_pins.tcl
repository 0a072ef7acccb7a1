# ============================================================================
# detect_pins.tcl : pin exclusions of pbd_detect
# ============================================================================

# Runs as the flow's PRE_IO_PLACEMENT_TCL hook, after detect_macros.tcl has
# placed the lanes. A pin on the die edge behind a lane would have to reach
# the logic round the lane, so the edge is closed from PBD_DETECT_PIN_CLEAR
# before to PBD_DETECT_PIN_CLEAR after each lane.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]
set clear $::env(PBD_DETECT_PIN_CLEAR)

set die_left  [expr { double([$die xMin]) / $dbu }]
set die_low   [expr { double([$die yMin]) / $dbu }]
set die_right [expr { double([$die xMax]) / $dbu }]
set die_high  [expr { double([$die yMax]) / $dbu }]

set regions 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] ne "pbd_detect_lane" } {
    continue
  }
  set box    [$inst getBBox]
  set x_low  [expr { double([$box xMin]) / $dbu }]
  set y_low  [expr { double([$box yMin]) / $dbu }]
  set x_high [expr { double([$box xMax]) / $dbu }]
  set y_high [expr { double([$box yMax]) / $dbu }]
  set across [format "%.0f-%.0f" [expr { max($x_low - $clear, $die_left) }] \
    [expr { min($x_high + $clear, $die_right) }]]
  set along  [format "%.0f-%.0f" [expr { max($y_low - $clear, $die_low) }] \
    [expr { min($y_high + $clear, $die_high) }]]
  # The lane stands against the nearest die edge
  set edges [list \
    [list [expr { $x_low - $die_left }]   left:$along] \
    [list [expr { $die_right - $x_high }] right:$along] \
    [list [expr { $die_high - $y_high }]  top:$across] \
    [list [expr { $y_low - $die_low }]    bottom:$across]]
  set nearest [lindex [lsort -real -index 0 $edges] 0]
  exclude_io_pin_region -region [lindex $nearest 1]
  incr regions
}
if { $regions != 11 } {
  error "detect_pins: $regions lanes found, 11 expected"
}
