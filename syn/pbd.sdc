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

# Earliest clock tree insertion delay at each corner, and the clock to
# output time of a flop at the slow corner
set insertion_slow   1.0
set insertion_fast   0.5
set clock_to_q_slow  0.3

# Extra output hold margin, zero except while the layout flow repairs hold
# on global-route parasitics
set out_hold_margin 0.0
if {[info exists ::env(PBD_OUTPUT_HOLD_MARGIN)]} {
  set out_hold_margin $::env(PBD_OUTPUT_HOLD_MARGIN)
}

# The flops on the far side of every port sit on the same clock tree, so
# they launch and capture one insertion delay after the ideal edge. The
# minimum bounds carry that delay, or hold repair would pad every port path
# by the full insertion. One SDC serves both corners, so each bound takes
# the corner where its hold check is tightest: the slow one for inputs and
# the fast one for outputs.
set in_delay_max   [expr {0.30 * $clk_period}]
set in_delay_min   [expr {$insertion_slow + $clock_to_q_slow}]
set out_delay_max  [expr {0.30 * $clk_period}]
set out_delay_min  [expr {-$insertion_fast - $out_hold_margin}]

set clock_port     [get_ports clk_i]
set input_ports    [lsearch -inline -all -not -exact [all_inputs] $clock_port]

set_input_delay  -clock clk_i -max $in_delay_max  $input_ports
set_input_delay  -clock clk_i -min $in_delay_min  $input_ports
set_output_delay -clock clk_i -max $out_delay_max [all_outputs]
set_output_delay -clock clk_i -min $out_delay_min [all_outputs]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $input_ports
set_load 0.006 [all_outputs]
