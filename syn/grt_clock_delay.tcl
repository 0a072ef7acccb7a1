# ============================================================================
# grt_clock_delay.tcl : clock insertion delay up to the port bounds
# ============================================================================

# The minimum port bounds of pbd.sdc assume that the clock reaches every
# register and SRAM macro of a unit no earlier than insertion_fast after the
# edge at its clock pin, at the fast corner. A small unit builds a shorter
# tree than that. Delay cells are put between the clock port and the root of
# the built tree, one at a time, until the earliest fast arrival is at least
# insertion_fast. The cells add the same delay to every sink, so the skew of
# the tree is unchanged, and they are marked do-not-touch.
#
# The arrival is timed with ideal wires, before any parasitics are estimated.
# Wires only add load and resistance, so the routed arrival is never earlier.
# The estimates of placement and global route are no help here, because
# they put the clock arrival of pbd_ctrl at 0.52 ns where the extracted
# parasitics give 0.26 ns. The flow's global route then routes the new nets,
# and its repair times the unit with the new arrivals.

source [file join [file dirname [info script]] clock_latency.tcl]

set clock_target [::pbd_insertion_fast [file join [file dirname [info script]] pbd.sdc]]
set clock_block  [ord::get_db_block]
set clock_dbu    [$clock_block getDbUnitsPerMicron]

# Delay cells, shortest first, with their fast-corner delay into the input
# of a large clock buffer
set clock_delay_cells {
  {sg13g2_dlygate4sd1_1 0.10}
  {sg13g2_dlygate4sd2_1 0.14}
  {sg13g2_dlygate4sd3_1 0.29}
}

# A unit with SRAM macros gets one tree for the macros and one for the
# registers, both driven by the port. A delay cell of drive strength one
# then drives both roots and their wire, which took 1.09 ns at the slow
# corner in pbd_ingest, so such a unit first gets one clock buffer that
# drives the roots, and the delay cells go ahead of it.
set clock_split_buffer sg13g2_buf_16

# Insert a cell after the clock port, at the centre of the port's loads,
# and return it
proc ::pbd_clock_insert { cell } {
  set block [ord::get_db_block]
  set dbu   [$block getDbUnitsPerMicron]
  set bterm [$block findBTerm clk_i]
  if { $bterm eq "NULL" } {
    error "grt_clock_delay: no clock port clk_i"
  }

  set port_net [$bterm getNet]
  set iterms [$port_net getITerms]
  if { [llength $iterms] == 0 } {
    error "grt_clock_delay: clk_i drives no pin"
  }
  set x 0.0
  set y 0.0
  foreach iterm $iterms {
    lassign [[$iterm getInst] getLocation] load_x load_y
    set x [expr {$x + $load_x}]
    set y [expr {$y + $load_y}]
  }
  set x [expr {$x / [llength $iterms] / $dbu}]
  set y [expr {$y / [llength $iterms] / $dbu}]
  insert_buffer -buffer_cell $cell -net [$port_net getName] -location [list $x $y] \
    -buffer_name pbd_clock_delay

  # The port may keep its net or get the new one, so the net is looked up again
  set iterms [[$bterm getNet] getITerms]
  if { [llength $iterms] != 1 } {
    error "grt_clock_delay: clk_i drives [llength $iterms] pins after the insertion"
  }
  set inst [[lindex $iterms 0] getInst]
  if { [[$inst getMaster] getName] ne $cell } {
    error "grt_clock_delay: clk_i does not drive the inserted $cell"
  }
  $inst setDoNotTouch 1
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if { $net ne "NULL" && [$net getSigType] eq "SIGNAL" } {
      $net setSigType CLOCK
    }
  }
  puts "grt_clock_delay: added [$inst getName] ($cell)"
  detailed_placement
  return $inst
}

set_propagated_clock [all_clocks]

# The placer must be set up before a cell can be inserted at a location
detailed_placement

set clock_added 0
while { 1 } {
  lassign [::pbd_fast_clock_latency] earliest latest earliest_pin
  puts [format "grt_clock_delay: earliest %.4f latest %.4f target %.4f after %d cells" \
    $earliest $latest $clock_target $clock_added]
  set deficit [expr {$clock_target - $earliest}]
  if { $deficit <= 0 } {
    break
  }
  if { $clock_added >= $::env(PBD_CLOCK_DELAY_MAX_CELLS) } {
    error "grt_clock_delay: earliest arrival $earliest below $clock_target after $clock_added cells"
  }

  set port_loads [llength [[[$clock_block findBTerm clk_i] getNet] getITerms]]
  if { $clock_added == 0 && $port_loads > 1 } {
    ::pbd_clock_insert $clock_split_buffer
    incr clock_added
    continue
  }

  # The shortest cell that covers the deficit, or the longest one
  set cell [lindex $clock_delay_cells end 0]
  foreach entry $clock_delay_cells {
    if { [lindex $entry 1] >= $deficit } {
      set cell [lindex $entry 0]
      break
    }
  }
  ::pbd_clock_insert $cell
  incr clock_added
}
check_placement -verbose
