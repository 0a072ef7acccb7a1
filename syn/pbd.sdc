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

set in_delay_max   [expr {0.30 * $clk_period}]
set in_delay_min   0.0
set out_delay_max  [expr {0.30 * $clk_period}]
set out_delay_min  0.0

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
