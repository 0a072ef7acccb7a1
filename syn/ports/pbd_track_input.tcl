# ============================================================================
# pbd_track_input.tcl : port bounds of the pbd_track symbol intake
# ============================================================================

# Figures come from make synth of pbd_track with its hierarchy kept, at an
# ideal clock. An input driven from a flop of the unit adds 1.2 ns of clock
# insertion and 0.2 ns of wire to its arrival there, and one driven from an
# input port of the unit adds the wire alone. The look-ahead outputs, the
# marks other than the valid, nsym_i and pre_i keep the default bounds.

# Symbol stream and slot state, straight from flops of the unit (the input
# slice, back_pilots_q, input_done_q, next_q, and state_q through a decode)
set_input_delay -clock clk_i -max 1.8 [get_ports {sym_valid_i sym_i*}]
set_input_delay -clock clk_i -max 1.7 [get_ports {pilots_i done_i pre_only_i}]
set_input_delay -clock clk_i -max 2.2 [get_ports {run_i drain_i}]

# Flush, flush_i of the unit through an OR gate
set_input_delay -clock clk_i -max 3.9 [get_ports {flushing_i}]

# Loads and clears, from the context take and the slot end, which wait for
# the flush, the loop and the output queue
set_input_delay -clock clk_i -max 5.7 [get_ports {load_i}]
set_input_delay -clock clk_i -max 5.4 [get_ports {head_load_i}]
set_input_delay -clock clk_i -max 5.9 [get_ports {clear_i}]
set_input_delay -clock clk_i -max 4.8 [get_ports {head_clear_i}]

# Head take, ent_ready_o of pbd_track_loop, which follows its run and clear
set_input_delay -clock clk_i -max 5.6 [get_ports {ent_ready_i}]

# Known-symbol valid, registered at the input of pbd_track_stats behind its
# clear
set_output_delay -clock clk_i -max 0.6 [get_ports {known_valid_o}]
