# ============================================================================
# pbd.sdc : clock and port constraints of one instance
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clk_period 10.417

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Earliest clock tree insertion delay and the shortest clock to output time
# of a flop, both at the fast corner (sg13g2_dfrbp_1 and sg13g2_dfrbpq_1,
# smallest load and slew of the fast Liberty tables)
set insertion_fast   0.5
set clock_to_q_fast  0.09

# Extra output hold margin, zero except while the layout flow repairs hold
# on global-route parasitics
set out_hold_margin 0.0
if {[info exists ::env(PBD_OUTPUT_HOLD_MARGIN)]} {
  set out_hold_margin $::env(PBD_OUTPUT_HOLD_MARGIN)
}

# The flops on the far side of every port sit on the same clock tree, so
# they launch and capture one insertion delay after the ideal edge. The
# minimum bounds carry that delay, or hold repair would pad every port path
# by the full insertion. One SDC serves both corners, so both minimum bounds
# take the fast corner, where the far flop launches earliest. At the slow
# corner the input bound is then early, which only adds hold margin.
#
# Every port of a unit meets a port of another unit or of the instance, so
# the two minimum bounds are one time: an input is timed as changing no
# earlier than port_change_min after the ideal edge, and an output must not
# change before it. pnr_check.sh confirms that the earliest fast-corner clock
# arrival at a register of each routed unit is at least insertion_fast.
#
# The maximum bounds are one time as well. An input is timed as settling by
# port_settle_max, so an output must settle by then, which leaves it the rest
# of the period as external delay.
set port_change_min [expr {$insertion_fast + $clock_to_q_fast}]
set port_settle_max [expr {0.30 * $clk_period}]
set in_delay_max    $port_settle_max
set in_delay_min    $port_change_min
set out_delay_max   [expr {$clk_period - $port_settle_max}]
set out_delay_min   [expr {-$port_change_min - $out_hold_margin}]

set clock_port     [get_ports clk_i]
set input_ports    [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay  -clock clk_i -max $in_delay_max  $input_ports
set_input_delay  -clock clk_i -min $in_delay_min  $input_ports
set_output_delay -clock clk_i -max $out_delay_max [all_outputs]
set_output_delay -clock clk_i -min $out_delay_min [all_outputs]

# ----------------------------------------------------------------------------
# Ports of a part
# ----------------------------------------------------------------------------

# A part of a unit (syn/blocks.mk) meets only the logic of its unit, whose
# layout times every path through the part with the part's timing model. Its
# ports therefore take the bounds of that logic, given per port in
# syn/ports/<part>.tcl where the defaults above do not fit. A unit has no
# such file, because its ports meet other units.
#
# The layout flow reads a copy of this file from its results folder, so
# syn/config.mk names the part's file in PBD_PORT_FILE; a named file that is
# missing stops the flow. Read from its own folder (make synth, syn/sta.tcl),
# this file finds the part's file beside it.
if {[info exists ::env(PBD_PORT_FILE)] && $::env(PBD_PORT_FILE) ne ""} {
  source $::env(PBD_PORT_FILE)
} else {
  set port_file [file join [file dirname [info script]] ports [current_design].tcl]
  if {[file exists $port_file]} {
    source $port_file
  }
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.006 [all_outputs]
