// ============================================================================
// pbd_demap.sv : max-log soft demapper for the four constellations
// ============================================================================

`include "pbd_assert.svh"

module pbd_demap
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_shadow_t [1:0] bank_i,
    input pbd_flush_t        flush_i,

    input  logic     ctx_valid_i,
    output logic     ctx_ready_o,
    input  pbd_ctx_t ctx_i,

    input  logic          sym_valid_i,
    output logic          sym_ready_o,
    input  pbd_sym_beat_t sym_i,

    output logic     ctx_valid_o,
    input  logic     ctx_ready_i,
    output pbd_ctx_t ctx_o,

    // One LSB is 0.25 nat at llr_scale 1.0; positive means bit 0
    output logic          llr_valid_o,
    input  logic          llr_ready_i,
    output pbd_llr_beat_t llr_o,

    output pbd_stage_stat_t stat_o,
    // Busy only with flushed or finished items that wait for the next stage
    output logic            flush_wait_o
);

  localparam int unsigned LLR_FRAC = 2;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned METRIC_W = 22;
  localparam int unsigned SCALE_W = 24;
  localparam int unsigned RECIP_IDX_W = 7;
  localparam int unsigned RECIP_SIZE = 1 << RECIP_IDX_W;

  // Point coordinates in Q0.14
  localparam logic [15:0] COS_15 = 16'd15826;
  localparam logic [15:0] SIN_15 = 16'd4241;
  localparam logic [15:0] COS_45 = 16'd11585;
  localparam logic [15:0] UNIT = 16'd16384;

  typedef logic [15:0] recip_table_t[RECIP_SIZE];

  // 2^16 / m at the bin centre for a mantissa m in [1, 2)
  function automatic recip_table_t build_recip_table();
    recip_table_t table_value;
    for (int unsigned i = 0; i < RECIP_SIZE; i++) begin
      table_value[i] = 16'(int'(65536.0 / (1.0 + (real'(i) + 0.5) / real'(RECIP_SIZE))));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP_TABLE = build_recip_table();

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_CTX,
    ST_RUN,
    ST_WAIT,
    ST_ABORT,
    ST_DRAIN
  } state_e;

  state_e            state_q;
  pbd_ctx_t          slot_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The bank also holds settings of other stages
  pbd_shadow_t       cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              flushing;
  logic        [3:0] step_q;

  assign cfg      = bank_i[slot_q.epoch];
  assign flushing = flush_i.start || flush_i.active;

  // ==========================================================================
  // Slot setup
  // ==========================================================================

  // One multiplier serves every setup product. The operands of step k are
  // registered in step k and their product is stored in step k + 1.
  localparam logic [3:0] SETUP_LAST = 4'd10;

  logic        [        15:0] operand_a_q;
  logic        [        15:0] operand_b_q;
  logic        [        31:0] setup_prod;
  logic        [        31:0] amp_nvar_q;
  logic        [        15:0] r1_sq_q;
  logic        [        15:0] r2_sq_q;
  logic        [         4:0] lead;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fraction bits below the leading one index the table
  logic        [        31:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         4:0] lead_q;
  logic        [        15:0] recip_q;
  logic signed [        15:0] weight_q         [4];
  logic        [METRIC_W-1:0] off_inner_q;
  logic        [METRIC_W-1:0] off_outer_q;
  logic        [METRIC_W-1:0] inner_less_one_q;
  logic        [METRIC_W-1:0] outer_less_one_q;
  logic        [ SCALE_W-1:0] scale_mant_q;
  logic        [         5:0] scale_shift_q;
  logic                       is_apsk;

  assign is_apsk    = (slot_q.desc.modulation == MOD_16APSK);
  assign setup_prod = operand_a_q * operand_b_q;

  always_comb begin
    lead = '0;
    for (int b = 0; b < 32; b++) begin
      if (amp_nvar_q[b]) begin
        lead = 5'(b);
      end
    end
  end

  assign normalized = amp_nvar_q << (31 - 32'(lead));

  // LLR = delta metric * llr_scale * 2^(6 + LLR_FRAC) / (amp * nvar), with
  // 1 / (amp * nvar) = recip * 2^-(16 + lead)
  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      unique case (step_q)
        4'd0: begin
          operand_a_q <= slot_q.trk.amp;
          operand_b_q <= slot_q.trk.nvar;
        end
        4'd1: begin
          amp_nvar_q  <= setup_prod;
          operand_a_q <= cfg.apsk_r1;
          operand_b_q <= cfg.apsk_r1;
        end
        4'd2: begin
          r1_sq_q     <= 16'(setup_prod >> 14);
          lead_q      <= lead;
          recip_q     <= RECIP_TABLE[normalized[30-:RECIP_IDX_W]];
          operand_a_q <= cfg.apsk_r2;
          operand_b_q <= cfg.apsk_r2;
        end
        4'd3: begin
          r2_sq_q     <= 16'(setup_prod >> 14);
          operand_a_q <= cfg.apsk_r2;
          operand_b_q <= COS_15;
        end
        4'd4: begin
          weight_q[0] <= (slot_q.desc.modulation == MOD_8PSK) ? UNIT
                       : is_apsk ? 16'(setup_prod >> 14) : '0;
          operand_a_q <= cfg.apsk_r2;
          operand_b_q <= SIN_15;
        end
        4'd5: begin
          weight_q[1] <= is_apsk ? 16'(setup_prod >> 14) : '0;
          operand_a_q <= cfg.apsk_r2;
          operand_b_q <= COS_45;
        end
        4'd6: begin
          weight_q[2] <= is_apsk ? 16'(setup_prod >> 14) : COS_45;
          operand_a_q <= cfg.apsk_r1;
          operand_b_q <= COS_45;
        end
        4'd7: begin
          weight_q[3] <= is_apsk ? 16'(setup_prod >> 14) : '0;
          operand_a_q <= slot_q.trk.amp;
          operand_b_q <= r1_sq_q;
        end
        4'd8: begin
          off_inner_q <= is_apsk ? METRIC_W'(setup_prod >> 14) : '0;
          operand_a_q <= slot_q.trk.amp;
          operand_b_q <= r2_sq_q;
        end
        4'd9: begin
          off_outer_q      <= is_apsk ? METRIC_W'(setup_prod >> 14) : '0;
          inner_less_one_q <= off_inner_q - 1'b1;
          operand_a_q      <= cfg.llr_scale;
          operand_b_q      <= recip_q;
        end
        default: begin
          scale_mant_q     <= SCALE_W'(setup_prod >> 8);
          scale_shift_q    <= 6'(lead_q) + 6'd2 - 6'(LLR_FRAC);
          outer_less_one_q <= off_outer_q - 1'b1;
        end
      endcase
    end
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================

  logic                            sym_take;
  logic                            core_ready;
  logic                            core_ready_next;
  logic                            core_valid;
  pbd_llr_beat_t                   core_llr;
  logic          [            3:0] core_inflight;
  logic          [            3:0] core_inflight_next;
  logic                            core_clear;
  logic                            out_in_ready;
  logic                            out_push;
  pbd_llr_beat_t                   out_beat;
  logic          [OUT_COUNT_W-1:0] out_count;
  logic          [OUT_COUNT_W-1:0] out_count_next;
  logic                            end_beat;
  logic                            fifo_valid;
  pbd_llr_beat_t                   fifo_beat;
  logic                            port_in_ready;
  logic                            port_push;
  logic                            port_pop;
  logic          [            1:0] port_count;
  logic          [            1:0] port_count_next;

  assign sym_take   = sym_valid_i && sym_ready_o && (state_q == ST_RUN);
  assign core_clear = (state_q == ST_ABORT);

  pbd_demap_core u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (core_clear),
      .mod_i           (slot_q.desc.modulation),
      .weight_i        (weight_q),
      .off_inner_i     (off_inner_q),
      .off_outer_i     (off_outer_q),
      .inner_less_one_i(inner_less_one_q),
      .outer_less_one_i(outer_less_one_q),
      .scale_mant_i    (scale_mant_q),
      .scale_shift_i   (scale_shift_q),
      .ready_o         (core_ready),
      .ready_next_o    (core_ready_next),
      .inflight_next_o (core_inflight_next),
      .valid_i         (sym_take),
      .symbol_i        (sym_i.symbol),
      .odd_i           (sym_i.index[0]),
      .last_i          (sym_i.last),
      .fin_i           (sym_i.fin),
      .valid_o         (core_valid),
      .llr_o           (core_llr),
      .inflight_o      (core_inflight)
  );

  // The burst index parity equals the data index parity, because P is even
  // and every pilot block holds four symbols.
  assign end_beat = (state_q == ST_ABORT) && !ctx_valid_o && out_in_ready;

  always_comb begin
    out_push = core_valid && !core_clear;
    out_beat = core_llr;
    if (end_beat) begin
      out_push = 1'b1;
      out_beat = '{
          llr: '0,
          count: 3'(slot_q.desc.modulation) + 3'd1,
          last: 1'b1,
          fin: '{
              drop: 1'b1,
              reason: RSN_FLUSH,
              ecc_corrected: 1'b0,
              ecc_uncorrectable: 1'b0,
              fin: '0
          }
      };
    end
  end

  pbd_fifo #(
      .T    (pbd_llr_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_beat),
      .out_valid_o(fifo_valid),
      .out_ready_i(port_in_ready),
      .out_data_o (fifo_beat),
      .count_o    (out_count)
  );

  // The FIFO read mux stays off the port behind a two-entry register queue.
  // The symbol credit below counts only the FIFO, which the queue can only
  // make more generous.
  pbd_slice #(
      .T(pbd_llr_beat_t)
  ) u_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_valid),
      .in_ready_o (port_in_ready),
      .in_data_i  (fifo_beat),
      .out_valid_o(llr_valid_o),
      .out_ready_i(llr_ready_i),
      .out_data_o (llr_o),
      .count_o    (port_count)
  );

  assign port_push = fifo_valid && port_in_ready;
  assign port_pop  = llr_valid_o && llr_ready_i;

  always_comb begin
    out_count_next  = out_count + OUT_COUNT_W'(out_push) - OUT_COUNT_W'(port_push);
    port_count_next = port_count + 2'(port_push) - 2'(port_pop);
  end

  // ==========================================================================
  // Slot control
  // ==========================================================================

  pbd_ctx_t       ctx_out_q;
  pbd_ctx_t       ctx_out_d;
  logic           ctx_out_valid_q;
  logic           ctx_out_valid_d;
  logic           drain_q;
  logic           drain_d;
  logic           ctx_take;
  logic           ctx_give;
  state_e         state_d;
  pbd_ctx_t       slot_d;
  logic     [3:0] step_d;

  assign ctx_take    = ctx_valid_i && ctx_ready_o;
  assign ctx_give    = ctx_valid_o && ctx_ready_i;
  assign ctx_valid_o = ctx_out_valid_q;
  assign ctx_o       = ctx_out_q;

  always_comb begin
    state_d         = state_q;
    slot_d          = slot_q;
    ctx_out_d       = ctx_out_q;
    ctx_out_valid_d = ctx_out_valid_q;
    drain_d         = drain_q;
    step_d          = step_q;

    if (ctx_give) begin
      ctx_out_valid_d = 1'b0;
    end

    unique case (state_q)
      ST_IDLE: begin
        step_d = '0;
        if (ctx_take) begin
          slot_d = ctx_i;
          if (ctx_i.reason != RSN_NONE || flushing) begin
            ctx_out_d       = ctx_i;
            ctx_out_valid_d = 1'b1;
            if (flushing && ctx_i.reason == RSN_NONE) begin
              ctx_out_d.reason = RSN_FLUSH;
              state_d          = ST_DRAIN;
            end
          end else begin
            state_d = ST_SETUP;
          end
        end
      end

      ST_SETUP: begin
        step_d = step_q + 1'b1;
        if (flushing) begin
          ctx_out_d        = slot_q;
          ctx_out_d.reason = RSN_FLUSH;
          ctx_out_valid_d  = 1'b1;
          state_d          = ST_DRAIN;
        end else if (step_q == SETUP_LAST) begin
          ctx_out_d       = slot_q;
          ctx_out_valid_d = 1'b1;
          state_d         = ST_CTX;
        end
      end

      ST_CTX: begin
        if (flushing) begin
          drain_d = 1'b1;
          state_d = ST_ABORT;
        end else if (ctx_give) begin
          state_d = ST_RUN;
        end
      end

      // A symbol taken in the cycle of a flush start still counts, because
      // the ready was set the cycle before. The abort then clears it from
      // the core, or a last symbol ends the slot as usual.
      ST_RUN: begin
        if (sym_take && (sym_i.last || sym_i.fin.drop)) begin
          state_d = ST_WAIT;
        end else if (flushing) begin
          drain_d = 1'b1;
          state_d = ST_ABORT;
        end
      end

      ST_WAIT: begin
        if (core_inflight == '0) begin
          state_d = ST_IDLE;
        end
      end

      ST_ABORT: begin
        if (end_beat) begin
          state_d = drain_q ? ST_DRAIN : ST_IDLE;
          drain_d = 1'b0;
        end
      end

      ST_DRAIN: begin
        if (sym_valid_i && (sym_i.last || sym_i.fin.drop)) begin
          state_d = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ST_IDLE;
      slot_q          <= '0;
      ctx_out_q       <= '0;
      ctx_out_valid_q <= 1'b0;
      drain_q         <= 1'b0;
      step_q          <= '0;
    end else begin
      state_q         <= state_d;
      slot_q          <= slot_d;
      ctx_out_q       <= ctx_out_d;
      ctx_out_valid_q <= ctx_out_valid_d;
      drain_q         <= drain_d;
      step_q          <= step_d;
    end
  end

  // ==========================================================================
  // Registered outputs
  // ==========================================================================

  // Each port flag is set from the next state. The symbol ready cannot see a
  // flush that starts in its own cycle, which the run state allows for. The
  // flush wait takes the flush of the cycle before, so it is 0 in the first
  // cycle of a flush and can stay 1 for one cycle after its end, when
  // pbd_ctrl does not read it.
  logic ctx_ready_q;
  logic sym_ready_q;
  logic busy_q;
  logic progress_q;
  logic flush_wait_q;
  logic llr_held;
  logic llr_held_d;
  logic sym_credit;
  logic sym_credit_d;
  logic ctx_ready_d;
  logic sym_ready_d;
  logic busy_d;
  logic progress_d;
  logic flush_wait_d;

  assign llr_held     = (out_count != '0) || (port_count != '0);
  assign llr_held_d   = (out_count_next != '0) || (port_count_next != '0);
  assign sym_credit   = 32'(core_inflight) + 32'(out_count) < OUT_DEPTH - 1;
  assign sym_credit_d = 32'(core_inflight_next) + 32'(out_count_next) < OUT_DEPTH - 1;

  assign ctx_ready_d  = (state_d == ST_IDLE) && !ctx_out_valid_d;
  assign sym_ready_d  = (state_d == ST_DRAIN) || (state_d == ST_RUN && core_ready_next && sym_credit_d);
  assign busy_d       = (state_d != ST_IDLE) || ctx_out_valid_d || llr_held_d;
  assign progress_d   = ctx_take || sym_take || ctx_out_valid_d || llr_held_d;
  assign flush_wait_d = flushing && busy_d && (state_d == ST_IDLE || state_d == ST_ABORT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_ready_q  <= 1'b1;
      sym_ready_q  <= 1'b0;
      busy_q       <= 1'b0;
      progress_q   <= 1'b0;
      flush_wait_q <= 1'b0;
    end else begin
      ctx_ready_q  <= ctx_ready_d;
      sym_ready_q  <= sym_ready_d;
      busy_q       <= busy_d;
      progress_q   <= progress_d;
      flush_wait_q <= flush_wait_d;
    end
  end

  assign ctx_ready_o = ctx_ready_q;
  assign sym_ready_o = sym_ready_q;

  // An offered output counts as progress whether pbd_rrec takes it or not.
  // A context or symbol taken counts one cycle late.
  assign stat_o.busy     = busy_q;
  assign stat_o.progress = progress_q;

  // In ST_IDLE and ST_ABORT a flushed stage only waits for pbd_rrec to take
  // marked contexts, the context of an abandoned slot ahead of its end beat,
  // or beats of a slot that pbd_rrec abandons. Neither state reads flush_i,
  // so the flush may end while they wait.
  assign flush_wait_o = flush_wait_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic flushing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushing_q <= 1'b0;
    end else begin
      flushing_q <= flushing;
    end
  end
`endif

  `PBD_ASSERT_HANDSHAKE(ctx_out_hold, ctx_valid_o, ctx_ready_i, ctx_o)
  `PBD_ASSERT_HANDSHAKE(llr_out_hold, llr_valid_o, llr_ready_i, llr_o)
  `PBD_ASSERT(output_wait_progress,
              ((ctx_valid_o && !ctx_ready_i) || (llr_valid_o && !llr_ready_i)) |-> stat_o.progress)
  `PBD_ASSERT_KNOWN(ctx_valid_known, ctx_valid_o)
  `PBD_ASSERT_KNOWN(llr_valid_known, llr_valid_o)
  `PBD_ASSERT(out_no_overflow, out_push |-> out_in_ready)

  // The registered ports equal their decode from the current state
  `PBD_ASSERT(ctx_ready_state, ctx_ready_o == ((state_q == ST_IDLE) && !ctx_out_valid_q))
  `PBD_ASSERT(
      sym_ready_state,
      sym_ready_o == (((state_q == ST_RUN) && core_ready && sym_credit) || (state_q == ST_DRAIN)))
  `PBD_ASSERT(busy_state, stat_o.busy == ((state_q != ST_IDLE) || ctx_out_valid_q || llr_held))
  `PBD_ASSERT(
      flush_wait_state,
      flush_wait_o == (flushing_q && stat_o.busy && (state_q == ST_IDLE || state_q == ST_ABORT)))

  // A stage that waits for the flush end holds no unmarked data context
  // except one whose flushed end beat is still to come, and takes no symbol
  `PBD_ASSERT(flush_wait_busy, flush_wait_o |-> (flushing_q && stat_o.busy))
  `PBD_ASSERT(
      flush_wait_marked,
      (flush_wait_o && ctx_valid_o) |-> ((ctx_o.reason != RSN_NONE) || (state_q == ST_ABORT)))
  `PBD_ASSERT(flush_wait_no_take, flush_wait_o |-> !sym_ready_o)
  `PBD_ASSERT(flush_wait_core_empty,
              (flush_wait_o && (state_q == ST_IDLE)) |-> (core_inflight == '0))
  `PBD_COVER(flush_wait_ctx_held, flush_wait_o && ctx_valid_o && !ctx_ready_i)

endmodule
