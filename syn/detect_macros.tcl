# ============================================================================
# detect_macros.tcl : lane ring of pbd_detect
# ============================================================================

# The eleven correlator lanes stand in one ring along the core edge, three
# on the west, north and east sides and two on the south side, so that one
# face of every lane looks onto the open centre where the logic that feeds
# and reads them sits. Every lane has pins on all four faces, so each one
# stands PBD_DETECT_LANE_BAND in from the core edge, and that band behind it
# is kept free of cells, which could reach only the pins of its back face.
# syn/detect_pins.tcl keeps the unit's own pins off the edge behind a lane.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set lanes {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] eq "pbd_detect_lane" } {
    lappend lanes [$inst getName]
  }
}
if { [llength $lanes] != 11 } {
  error "detect_macros: [llength $lanes] lanes found, 11 expected"
}
set lanes [lsort -dictionary $lanes]

set master [[$block findInst [lindex $lanes 0]] getMaster]
set width  [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
set band   $::env(PBD_DETECT_LANE_BAND)

set core_left  [expr { double([$core xMin]) / $dbu }]
set core_low   [expr { double([$core yMin]) / $dbu }]
set core_right [expr { double([$core xMax]) / $dbu }]
set core_high  [expr { double([$core yMax]) / $dbu }]
set core_w     [expr { $core_right - $core_left }]
set core_h     [expr { $core_high - $core_low }]

# ----------------------------------------------------------------------------
# Sites
# ----------------------------------------------------------------------------

# The sides turn like a pinwheel. Each side owns the corner at its start,
# going clockwise, and stops one lane and band short of the corner at its
# end, which the next side owns. Lanes on one side are spread evenly along
# that span, with equal gaps at its ends and between them. Order runs
# clockwise from the south-west.
set corner [expr { $band + $height }]
set span_h [expr { $core_h - $corner }]
set span_w [expr { $core_w - $corner }]

proc ::detect_gap { count length size } {
  return [expr { ($length - $count * $size) / ($count + 1) }]
}

set sites {}
set gaps  {}

set gap [::detect_gap 3 $span_h $height]
lappend gaps $gap
for { set index 0 } { $index < 3 } { incr index } {
  lappend sites [list [expr { $core_left + $band }]     [expr { $core_low + $gap + $index * ($gap + $height) }]]
}

set gap [::detect_gap 3 $span_w $width]
lappend gaps $gap
for { set index 0 } { $index < 3 } { incr index } {
  lappend sites [list [expr { $core_left + $gap + $index * ($gap + $width) }]     [expr { $core_high - $band - $height }]]
}

set gap [::detect_gap 3 $span_h $height]
lappend gaps $gap
for { set index 0 } { $index < 3 } { incr index } {
  lappend sites [list [expr { $core_right - $band - $width }]     [expr { $core_high - ($index + 1) * ($gap + $height) }]]
}

set gap [::detect_gap 2 $span_w $width]
lappend gaps $gap
for { set index 0 } { $index < 2 } { incr index } {
  lappend sites [list [expr { $core_right - ($index + 1) * ($gap + $width) }]     [expr { $core_low + $band }]]
}

# Every gap must at least pass the back-face wires of the lanes beside it
foreach gap $gaps {
  if { $gap < 2 * $band } {
    error [format "detect_macros: gap of %.1f um between lanes, %.1f um needed" $gap [expr { 2 * $band }]]
  }
}
puts [format "detect_macros: lanes %.1f by %.1f um, gaps %s um" $width $height \
  [join [lmap gap $gaps { format %.1f $gap }] ", "]]

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------

foreach name $lanes site $sites {
  lassign $site x y
  place_macro -macro_name $name -location [list $x $y] -orientation R0
}

# Cells stay out of the band between a lane and the core edge
foreach name $lanes {
  set box    [[$block findInst $name] getBBox]
  set x_low  [expr { double([$box xMin]) / $dbu }]
  set y_low  [expr { double([$box yMin]) / $dbu }]
  set x_high [expr { double([$box xMax]) / $dbu }]
  set y_high [expr { double([$box yMax]) / $dbu }]
  if { $x_low - $core_left <= $band + 1.0 } {
    create_blockage -region [list $core_left $y_low $x_low $y_high]
  } elseif { $core_right - $x_high <= $band + 1.0 } {
    create_blockage -region [list $x_high $y_low $core_right $y_high]
  } elseif { $core_high - $y_high <= $band + 1.0 } {
    create_blockage -region [list $x_low $y_high $x_high $core_high]
  } else {
    create_blockage -region [list $x_low $core_low $x_high $y_low]
  }
}
