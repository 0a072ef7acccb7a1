// ============================================================================
// fv_link.sv : formal harness, stage link rule on pbd_demap
// ============================================================================

module fv_link
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_shadow_t   [1:0] bank_i,
    input pbd_flush_t          flush_i,
    input logic                ctx_valid_i,
    input pbd_ctx_t            ctx_i,
    input logic                sym_valid_i,
    input pbd_sym_beat_t       sym_i,
    input logic                ctx_ready_i,
    input logic                llr_ready_i
);

  logic            ctx_ready;
  logic            sym_ready;
  logic            ctx_valid;
  pbd_ctx_t        ctx;
  logic            llr_valid;
  pbd_llr_beat_t   llr;
  pbd_stage_stat_t stat;
  logic            flush_wait;

  pbd_demap u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bank_i     (bank_i),
      .flush_i    (flush_i),
      .ctx_valid_i(ctx_valid_i),
      .ctx_ready_o(ctx_ready),
      .ctx_i      (ctx_i),
      .sym_valid_i(sym_valid_i),
      .sym_ready_o(sym_ready),
      .sym_i      (sym_i),
      .ctx_valid_o(ctx_valid),
      .ctx_ready_i(ctx_ready_i),
      .ctx_o      (ctx),
      .llr_valid_o(llr_valid),
      .llr_ready_i(llr_ready_i),
      .llr_o      (llr),
      .stat_o     (stat),
      .flush_wait_o(flush_wait)
  );

  // ==========================================================================
  // Link counters
  // ==========================================================================

  // Contexts are numbered on arrival. Per link, the harness counts contexts
  // that carry data and last beats, so every beat can be charged to a context
  // handed over before it.
  // Eight output FIFO words, two port queue words and four core tags can
  // each hold the last beat of a different context, so the open count needs
  // five bits.
  localparam int unsigned OPEN_W = 5;

  logic [ SEQ_W-1:0] in_seq_q;
  logic [ SEQ_W-1:0] out_seq_q;
  logic [OPEN_W-1:0] in_data_q;
  logic [OPEN_W-1:0] in_last_q;
  logic [OPEN_W-1:0] out_data_q;
  logic [OPEN_W-1:0] out_last_q;
  logic              in_take;
  logic              sym_take;
  logic              out_give;
  logic              llr_give;

  assign in_take  = ctx_valid_i && ctx_ready;
  assign sym_take = sym_valid_i && sym_ready;
  assign out_give = ctx_valid && ctx_ready_i;
  assign llr_give = llr_valid && llr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q   <= '0;
      out_seq_q  <= '0;
      in_data_q  <= '0;
      in_last_q  <= '0;
      out_data_q <= '0;
      out_last_q <= '0;
    end else begin
      in_seq_q   <= in_seq_q + SEQ_W'(in_take);
      out_seq_q  <= out_seq_q + SEQ_W'(out_give);
      in_data_q  <= in_data_q + OPEN_W'(in_take && ctx_i.reason == RSN_NONE);
      in_last_q  <= in_last_q + OPEN_W'(sym_take && sym_i.last);
      out_data_q <= out_data_q + OPEN_W'(out_give && ctx.reason == RSN_NONE);
      out_last_q <= out_last_q + OPEN_W'(llr_give && llr.last);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The flush of the cycle before, which the registered flush wait follows
  logic flush_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_past_q <= 1'b0;
    end else begin
      flush_past_q <= flush_i.active;
    end
  end

  // The upstream link obeys the same rule: a beat taken belongs to a data
  // context already taken, and a drop ends the slot on its last beat. A flush
  // starts with its active flag.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (ctx_i.seq == in_seq_q);
      assume (!sym_take || in_data_q != in_last_q);
      assume (!sym_i.fin.drop || sym_i.last);
      assume (!flush_i.start || flush_i.active);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [OPEN_W-1:0] out_open;

  assign out_open = out_data_q - out_last_q;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_order : assert (!ctx_valid || ctx.seq == out_seq_q);
      p_no_extra : assert (out_seq_q == in_seq_q || out_seq_q + 1'b1 == in_seq_q);
      p_beat_owned : assert (!llr_valid || out_open != '0);
      p_one_last : assert (stat.busy || out_open == '0);
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  // State codes of pbd_demap and the depths of its FIFOs, which must follow
  // the RTL by hand because they are local to those modules
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_SETUP = 3'd1;
  localparam logic [2:0] ST_CTX = 3'd2;
  localparam logic [2:0] ST_RUN = 3'd3;
  localparam logic [2:0] ST_WAIT = 3'd4;
  localparam logic [2:0] ST_ABORT = 3'd5;
  localparam logic [2:0] ST_DRAIN = 3'd6;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned TAG_DEPTH = 4;

  // A symbol in the core has a position from -4 (first phase) to 10 (LLR
  // out), counted as index + 4 here. Every position moves by one per cycle.
  localparam int unsigned POSITIONS = 15;

  logic     [          2:0] state;
  logic                     held;
  pbd_ctx_t                 held_ctx;
  logic                     core_busy;
  logic     [          3:0] fifo_count;
  logic     [          2:0] fifo_read;
  logic     [          2:0] fifo_write;
  logic     [          2:0] fifo_offset;
  logic     [   OPEN_W-1:0] fifo_lasts;
  logic                     fifo_tail_last;
  logic                     port_head;
  logic                     port_spare;
  pbd_llr_beat_t            port_head_beat;
  pbd_llr_beat_t            port_spare_beat;
  logic     [   OPEN_W-1:0] held_lasts;
  logic                     held_empty;
  logic                     youngest_last;
  logic                     credit;
  logic     [          2:0] tag_count;
  logic     [          1:0] tag_read;
  logic     [          1:0] tag_write;
  logic     [          1:0] tag_offset;
  logic     [   OPEN_W-1:0] core_lasts;
  logic                     core_youngest_last;
  logic     [POSITIONS-1:0] occupied;
  logic     [          3:0] symbols;
  logic                     spaced;
  logic                     run_open;
  logic                     tail_closed;

  assign state      = u_dut.state_q;
  assign held       = u_dut.ctx_out_valid_q;
  assign held_ctx   = u_dut.ctx_out_q;
  assign fifo_count = u_dut.u_out.count_q;
  assign fifo_read  = u_dut.u_out.rd_ptr_q;
  assign fifo_write = u_dut.u_out.wr_ptr_q;
  assign tag_count  = u_dut.u_core.u_tags.count_q;
  assign tag_read   = u_dut.u_core.u_tags.rd_ptr_q;
  assign tag_write  = u_dut.u_core.u_tags.wr_ptr_q;
  assign core_busy  = (tag_count != '0);

  assign port_head       = u_dut.u_port.head_valid_q;
  assign port_spare      = u_dut.u_port.spare_valid_q;
  assign port_head_beat  = u_dut.u_port.head_q;
  assign port_spare_beat = u_dut.u_port.spare_q;
  assign credit          = 32'(u_dut.core_inflight) + 32'(fifo_count) < FIFO_DEPTH - 1;

  // Last beats held in the output FIFO and in the core's tag FIFO
  always_comb begin
    fifo_lasts     = '0;
    fifo_tail_last = 1'b0;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      fifo_offset = 3'(entry) - fifo_read;
      if (4'(fifo_offset) < fifo_count && u_dut.u_out.mem_q[entry].last) begin
        fifo_lasts = fifo_lasts + 1'b1;
      end
      if (3'(entry) == fifo_write - 3'd1) begin
        fifo_tail_last = u_dut.u_out.mem_q[entry].last;
      end
    end
    core_lasts         = '0;
    core_youngest_last = 1'b0;
    for (int entry = 0; entry < TAG_DEPTH; entry++) begin
      tag_offset = 2'(entry) - tag_read;
      if (3'(tag_offset) < tag_count && u_dut.u_core.u_tags.mem_q[entry].last) begin
        core_lasts = core_lasts + 1'b1;
      end
      if (2'(entry) == tag_write - 2'd1) begin
        core_youngest_last = u_dut.u_core.u_tags.mem_q[entry].last;
      end
    end
  end

  // Positions of the symbols in the core, at least four apart
  always_comb begin
    occupied = '0;
    if (u_dut.u_core.active_q) begin
      occupied[u_dut.u_core.phase_q] = 1'b1;
    end
    for (int stage = 0; stage < 5; stage++) begin
      if (u_dut.u_core.step_valid_q[stage] && u_dut.u_core.step_q[stage].phase == 2'd3) begin
        occupied[4+stage] = 1'b1;
      end
    end
    if (u_dut.u_core.scale_run_q) begin
      occupied[9+u_dut.u_core.scale_bit_q] = 1'b1;
    end
    if (u_dut.u_core.round_valid_q && u_dut.u_core.round_bit_q == 2'd3) begin
      occupied[13] = 1'b1;
    end
    if (u_dut.u_core.out_valid_q) begin
      occupied[14] = 1'b1;
    end
    symbols = '0;
    spaced  = 1'b1;
    for (int position = 0; position < POSITIONS; position++) begin
      symbols = symbols + 4'(occupied[position]);
      for (int next = position + 1; next < position + 4 && next < POSITIONS; next++) begin
        if (occupied[position] && occupied[next]) begin
          spaced = 1'b0;
        end
      end
    end
  end

  // LLR beats held for the port: the port queue, older, then the FIFO. The
  // youngest is the FIFO tail, or the newest queue word when the FIFO is empty.
  assign held_lasts = fifo_lasts + OPEN_W'(port_head && port_head_beat.last) +
                      OPEN_W'(port_spare && port_spare_beat.last);
  assign held_empty = (fifo_count == '0) && !port_head;
  assign youngest_last = (fifo_count != '0) ? fifo_tail_last :
                         port_spare ? port_spare_beat.last : port_head_beat.last;

  // A data context handed over whose last beat has not yet entered the core
  // or the FIFO, and the states in which every FIFO word belongs to a context
  // whose last beat is already in the FIFO
  assign run_open = (state == ST_RUN) || (state == ST_ABORT && !held);
  assign tail_closed = (state == ST_IDLE) || (state == ST_SETUP) || (state == ST_CTX) ||
                       (state == ST_DRAIN) || (state == ST_ABORT && held) ||
                       (state == ST_WAIT && !core_busy);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      l_state : assert (state != 3'd7);
      l_pending : assert (in_seq_q - out_seq_q == SEQ_W'(held || state == ST_SETUP));
      l_held_seq : assert (!held || held_ctx.seq == out_seq_q);
      l_slot :
      assert (state != ST_SETUP ||
                            (u_dut.slot_q.seq == out_seq_q && u_dut.slot_q.reason == RSN_NONE));
      l_not_held : assert (!(state == ST_SETUP || state == ST_RUN || state == ST_WAIT) || !held);
      l_ctx_held : assert (state != ST_CTX || (held && held_ctx.reason == RSN_NONE));
      l_abort_held : assert (state != ST_ABORT || !held || held_ctx.reason == RSN_NONE);
      l_data_held :
      assert (!(held && held_ctx.reason == RSN_NONE) || state == ST_CTX || state == ST_ABORT);
      l_fifo_ptr :
      assert (fifo_write == fifo_read + 3'(fifo_count) && fifo_count <= 4'(FIFO_DEPTH));
      l_tag_ptr : assert (tag_write == tag_read + 2'(tag_count) && tag_count <= 3'(TAG_DEPTH));
      l_symbols : assert (symbols == 4'(tag_count) && spaced);
      l_core_idle : assert (state == ST_RUN || state == ST_WAIT || state == ST_ABORT || !core_busy);
      l_core_room :
      assert (u_dut.core_inflight == '0 || 32'(fifo_count) + 32'(u_dut.core_inflight) < FIFO_DEPTH);
      l_core_last : assert (!(state == ST_RUN || state == ST_ABORT) || core_lasts == '0);
      l_wait_last :
      assert (state != ST_WAIT ||
                            (core_lasts == OPEN_W'(core_busy) &&
                             (!core_busy || core_youngest_last)));
      l_open : assert (out_open == held_lasts + core_lasts + OPEN_W'(run_open));
      l_tail : assert (held_empty || !tail_closed || youngest_last);
      l_port : assert (!port_spare || port_head);
      l_ctx_ready : assert (ctx_ready == (state == ST_IDLE && !held));
      l_sym_ready :
      assert (sym_ready == ((state == ST_RUN && u_dut.core_ready && credit) || state == ST_DRAIN));
      l_busy : assert (stat.busy == (state != ST_IDLE || held || !held_empty));
      l_flush_wait :
      assert (flush_wait == (flush_past_q && stat.busy && (state == ST_IDLE || state == ST_ABORT)));
    end
  end

  // ==========================================================================
  // Flush wait
  // ==========================================================================

  // A stage that the flush end no longer waits for is busy, was flushing in
  // the cycle before, takes no symbol, offers a data context only in
  // ST_ABORT, whose end beat is still to come, and owes no beat except that
  // end beat: in ST_IDLE the last beat of every context handed over is
  // already held for the port, and in ST_ABORT the context handed over lacks
  // only the end beat.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_flush_wait_busy : assert (!flush_wait || (stat.busy && flush_past_q));
      p_flush_wait_state : assert (!flush_wait || state == ST_IDLE || state == ST_ABORT);
      p_flush_wait_no_take : assert (!flush_wait || !sym_ready);
      p_flush_wait_marked :
      assert (!(flush_wait && ctx_valid) || ctx.reason != RSN_NONE || state == ST_ABORT);
      p_flush_wait_closed : assert (!(flush_wait && state == ST_IDLE) || out_open == held_lasts);
      p_flush_wait_abort :
      assert (!(flush_wait && state == ST_ABORT) || out_open == held_lasts + OPEN_W'(!held));
    end
  end

endmodule
