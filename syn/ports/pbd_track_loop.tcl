# ============================================================================
# pbd_track_loop.tcl : port bounds of the pbd_track phase loop
# ============================================================================

# Figures come from make synth of pbd_track with its hierarchy kept, at an
# ideal clock. An input driven from a flop of the unit adds 1.2 ns of clock
# insertion and 0.2 ns of wire to its arrival there, and one driven from an
# input port of the unit adds the wire alone. Ports not named keep the
# default bounds.

# Run and clear, from the preamble estimate and from the slot end, which
# waits for the flush
set_input_delay -clock clk_i -max 4.6 [get_ports {run_i}]
set_input_delay -clock clk_i -max 4.8 [get_ports {clear_i}]

# Bank gains and ring radii, bank_i of the unit selected by the slot epoch
set_input_delay -clock clk_i -max 3.6 [get_ports {kp_i* ki_i* apsk_r1_i* apsk_r2_i*}]

# Queue heads of pbd_track_input and of the anchor segments, read through
# their multiplexers, and the segment offset formed from the slope by shift
# and add behind the segment queue
set_input_delay -clock clk_i -max 3.7 [get_ports {ent_symbol_i*}]
set_input_delay -clock clk_i -max 3.6 [get_ports {ent_ref_i*}]
set_input_delay -clock clk_i -max 3.4 [get_ports {ent_kind_i*}]
set_input_delay -clock clk_i -max 3.5 [get_ports {par_base_i*}]
set_input_delay -clock clk_i -max 3.4 [get_ports {par_seg_i*}]
set_input_delay -clock clk_i -max 8.1 [get_ports {par_acc_i*}]

# Entry take, into the look-ahead queue and the head counters of
# pbd_track_input
set_output_delay -clock clk_i -max 2.4 [get_ports {ent_ready_o}]

# Segment take, into the segment queue of the anchor unit
set_output_delay -clock clk_i -max 3.3 [get_ports {par_ready_o}]
