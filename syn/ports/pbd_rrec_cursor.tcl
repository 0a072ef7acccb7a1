# ============================================================================
# pbd_rrec_cursor.tcl : port bounds of a rate-recovery cursor
# ============================================================================

# Every output leaves a flop of the cursor, and the geometry, the load
# position, the segment take and the LLRs come from flops of pbd_rrec, so
# those ports keep the default bounds. The controls below settle later,
# because pbd_rrec derives them from its own input ports.

# Step, load and kill: the slot sequencer gates them with flush_i and with
# the sequence-number compare of drop_i, both input ports of pbd_rrec that
# settle at port_settle_max, and the step also waits for the beat take of
# the LLR slice
set_input_delay -clock clk_i -max 4.4 [get_ports {step_i load_i kill_i}]

# Close: the close state gated by flush_i
set_input_delay -clock clk_i -max 3.5 [get_ports {close_i}]
