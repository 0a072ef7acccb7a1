// ============================================================================
// pbd_rrec.sv : bit deinterleave and circular-buffer rate recovery
// ============================================================================

`include "pbd_assert.svh"

module pbd_rrec
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_flush_t flush_i,
    input pbd_drop_t  drop_i,

    input  logic     ctx_valid_i,
    output logic     ctx_ready_o,
    input  pbd_ctx_t ctx_i,

    input  logic          llr_valid_i,
    output logic          llr_ready_o,
    input  pbd_llr_beat_t llr_i,

    // LLR store, rate-recovery side
    input  logic         [1:0] owner_i,
    output pbd_llr_rd_t        rd_o,
    input  pbd_llr_rsp_t       rsp_i,
    output pbd_llr_wr_t        wr_o,
    output pbd_release_t       release_o,

    // Decoder queue push: block jobs, then one slot-end item per context
    output logic         job_valid_o,
    input  logic         job_ready_i,
    output pbd_dec_job_t job_o,

    output pbd_stage_stat_t stat_o
);

  localparam int unsigned CURSORS = 4;
  localparam int unsigned LANE_W = $clog2(LANES);

  localparam logic [ROW_W-1:0] CLEAR_LAST = ROW_W'(LLR_ROWS - 1);
  // Cursors wrap after the last LLR row, which is the end of the BG2 circular
  // buffer. pbd_plan refuses any code that would carry bits past that row,
  // so a BG1 block ends before the wrap and never reaches the end of its own
  // buffer of 66 Zc.
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(LLR_ROWS - 1);
  localparam logic [ROW_W-1:0] RESUME_BG1 = ROW_W'(BG1_SYS_COLS);
  localparam logic [ROW_W-1:0] RESUME_BG2 = ROW_W'(BG2_SYS_COLS);
  localparam logic [APP_W-1:0] APP_FILLER = APP_W'(127);

  // Exact quotient by 3 of a multiple of 3, as a product modulo 2^NSYM_W
  localparam logic [NSYM_W-1:0] INVERSE_3 = NSYM_W'(((1 << NSYM_W) + 1) / 3);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_ALLOC,
    ST_CLEAR,
    ST_DATA,
    ST_CLOSE,
    ST_BLOCK,
    ST_DISCARD,
    ST_END
  } state_e;

  function automatic pbd_ctx_t mark_flushed(input pbd_ctx_t ctx);
    pbd_ctx_t marked;
    marked = ctx;
    if (marked.reason == RSN_NONE) begin
      marked.reason = RSN_FLUSH;
    end
    marked.buf_valid = 1'b0;
    marked.buf_idx   = 1'b0;
    return marked;
  endfunction

  state_e   state_q;
  state_e   state_d;
  pbd_ctx_t ctx_q;
  pbd_ctx_t ctx_d;
  logic     flushing;

  assign flushing = flush_i.start || flush_i.active;

  // ==========================================================================
  // Slot geometry
  // ==========================================================================

  logic [  ZC_W-1:0] zc_q;
  logic [   K_W-1:0] kprime_q;
  logic [   K_W-1:0] k_q;
  logic [   K_W-1:0] filler_q;
  logic [       2:0] qm_q;
  logic [   E_W-1:0] e_q;
  logic [NSYM_W-1:0] share_q;
  logic [NSYM_W-1:0] share;
  logic [NSYM_W-1:0] stride;
  logic [ NCB_W-1:0] span_q;
  logic [ NCB_W-1:0] filler_start_q;
  logic [ ROW_W-1:0] resume_row_q;
  logic [ ROW_W-1:0] filler_row_q;
  logic [LANE_W-1:0] filler_lane_q;
  logic [  CB_W-1:0] cb_last_q;
  logic [  CB_W-1:0] e_split_q;
  logic [       3:0] known_q;
  logic              ctx_ready_q;
  logic              accept_ctx;

  assign ctx_ready_o = ctx_ready_q;
  assign accept_ctx  = ctx_valid_i && ctx_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zc_q           <= '0;
      kprime_q       <= '0;
      k_q            <= '0;
      filler_q       <= '0;
      qm_q           <= '0;
      e_q            <= '0;
      span_q         <= '0;
      filler_start_q <= '0;
      resume_row_q   <= '0;
      cb_last_q      <= '0;
      e_split_q      <= '0;
      known_q        <= '0;
    end else if (accept_ctx) begin
      zc_q           <= ctx_i.code.zc;
      kprime_q       <= ctx_i.code.kprime;
      k_q            <= ctx_i.code.k;
      filler_q       <= ctx_i.code.filler;
      qm_q           <= ctx_i.code.qm;
      e_q            <= ctx_i.code.e;
      span_q         <= ctx_i.code.ncb - NCB_W'(ctx_i.code.filler);
      filler_start_q <= NCB_W'(ctx_i.code.kprime) - NCB_W'({ctx_i.code.zc, 1'b0});
      resume_row_q   <= ctx_i.code.bg2 ? RESUME_BG2 : RESUME_BG1;
      cb_last_q      <= ctx_i.code.cb_last;
      e_split_q      <= ctx_i.code.e_split;
      known_q        <= ctx_i.code.known;
    end
  end

  // ==========================================================================
  // Block shares
  // ==========================================================================

  // Symbols of a block before the split: E_r / Qm of block 0
  always_comb begin
    unique case (qm_q)
      3'd2:    share = NSYM_W'(e_q >> 1);
      3'd3:    share = NSYM_W'(e_q[NSYM_W-1:0] * INVERSE_3);
      3'd4:    share = NSYM_W'(e_q >> 2);
      default: share = NSYM_W'(e_q);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '0;
    end else if (state_q == ST_SETUP) begin
      share_q <= share;
    end
  end

  logic [CB_W-1:0] block_q;
  logic [CB_W-1:0] block_d;
  logic            late_q;
  logic            last_block;
  logic            next_block;

  assign last_block = (block_q == cb_last_q);
  assign stride     = share_q + NSYM_W'(late_q);

  always_comb begin
    block_d = block_q;
    if (state_q == ST_SETUP) begin
      block_d = '0;
    end else if (next_block) begin
      block_d = block_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
      late_q  <= 1'b0;
    end else begin
      block_q <= block_d;
      if (state_q == ST_SETUP) begin
        late_q <= (e_split_q == '0);
      end else if (next_block) begin
        late_q <= (block_d >= e_split_q);
      end
    end
  end

  // ==========================================================================
  // Buffer clear
  // ==========================================================================

  logic         [      1:0] buf_free;
  logic                     buf_pick;
  logic                     buf_q;
  logic                     last_buf_q;
  logic                     held_q;
  logic         [ROW_W-1:0] clear_row_q;
  logic         [NCB_W-1:0] clear_base_q;
  logic                     clear_done_q;
  logic                     clear_valid;
  logic         [NCB_W-1:0] base_end;
  logic                     row_has_filler;
  logic                     row_has_kprime;
  logic         [ ZC_W-1:0] kprime_offset;
  logic         [ ZC_W-1:0] filler_from;
  logic                     row_has_known;
  pbd_llr_row_t             clear_data;

  assign buf_free       = ~owner_i;
  assign buf_pick       = buf_free[!last_buf_q] ? !last_buf_q : last_buf_q;

  assign clear_valid    = (state_q == ST_CLEAR) && !clear_done_q;
  assign base_end       = clear_base_q + NCB_W'(zc_q);
  assign row_has_filler = (base_end > NCB_W'(kprime_q)) && (clear_base_q < NCB_W'(k_q));
  assign row_has_kprime = (clear_base_q <= NCB_W'(kprime_q)) && (NCB_W'(kprime_q) < base_end);
  assign kprime_offset  = ZC_W'(NCB_W'(kprime_q) - clear_base_q);
  assign filler_from    = row_has_kprime ? kprime_offset : '0;
  assign row_has_known  = (block_q == '0) && (clear_row_q == '0);

  // Fillers and the known bits at the start of block 0 are zeros, so they
  // start at the largest APP value
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (row_has_filler && (ZC_W'(lane) >= filler_from) && (ZC_W'(lane) < zc_q)) begin
        clear_data[lane] = APP_FILLER;
      end else if (row_has_known && (lane < 32'(known_q))) begin
        clear_data[lane] = APP_FILLER;
      end else begin
        clear_data[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_row_q   <= '0;
      clear_base_q  <= '0;
      clear_done_q  <= 1'b0;
      filler_row_q  <= '0;
      filler_lane_q <= '0;
    end else if (state_q != ST_CLEAR) begin
      clear_row_q  <= '0;
      clear_base_q <= '0;
      clear_done_q <= 1'b0;
    end else if (clear_valid) begin
      clear_row_q  <= clear_row_q + 1'b1;
      clear_base_q <= base_end;
      clear_done_q <= (clear_row_q == CLEAR_LAST);
      if (row_has_kprime) begin
        filler_row_q  <= clear_row_q;
        filler_lane_q <= LANE_W'(filler_from);
      end
    end
  end

  // ==========================================================================
  // Cursor starts
  // ==========================================================================

  logic                           start_go;
  logic                           start_done;
  logic [CURSORS-1:0][ ROW_W-1:0] start_row;
  logic [CURSORS-1:0][LANE_W-1:0] start_lane;
  logic                           kill;
  logic                           load;

  pbd_rrec_start #(
      .CURSORS(CURSORS)
  ) u_start (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_go),
      .kill_i        (kill),
      .cursors_i     (qm_q),
      .stride_i      (stride),
      .span_i        (span_q),
      .filler_start_i(filler_start_q),
      .filler_i      (filler_q),
      .zc_i          (zc_q),
      .done_o        (start_done),
      .row_o         (start_row),
      .lane_o        (start_lane)
  );

  // ==========================================================================
  // Beat slice
  // ==========================================================================

  logic          llr_valid;
  logic          llr_ready;
  pbd_llr_beat_t llr;

  pbd_skid #(
      .T(pbd_llr_beat_t)
  ) u_llr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mark_i     (1'b0),
      .in_valid_i (llr_valid_i),
      .in_ready_o (llr_ready_o),
      .in_data_i  (llr_i),
      .out_valid_o(llr_valid),
      .out_ready_i(llr_ready),
      .out_data_o (llr),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_mark_o ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Write cursors
  // ==========================================================================

  logic [CURSORS-1:0]                       active;
  logic [CURSORS-1:0]                       step;
  logic [CURSORS-1:0]                       seg_end;
  logic [CURSORS-1:0]                       open;
  logic [CURSORS-1:0]                       hold_valid;
  logic [CURSORS-1:0]                       hold_take;
  logic [CURSORS-1:0][ROW_W-1:0]            hold_row;
  logic [CURSORS-1:0][LANES-1:0][LLR_W-1:0] hold_seg;
  logic                                     closing;
  logic                                     data_take;

  assign closing = (state_q == ST_CLOSE) && !flushing;

  for (genvar cursor = 0; cursor < CURSORS; cursor++) begin : g_cursor
    assign active[cursor] = (32'(qm_q) > cursor);
    assign step[cursor]   = data_take && active[cursor];

    pbd_rrec_cursor u_cursor (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .zc_i         (zc_q),
        .filler_row_i (filler_row_q),
        .filler_lane_i(filler_lane_q),
        .resume_row_i (resume_row_q),
        .last_row_i   (LAST_ROW),
        .kill_i       (kill),
        .load_i       (load),
        .load_row_i   (start_row[cursor]),
        .load_lane_i  (start_lane[cursor]),
        .step_i       (step[cursor]),
        .llr_i        (llr.llr[cursor]),
        .close_i      (closing),
        .seg_end_o    (seg_end[cursor]),
        .open_o       (open[cursor]),
        .hold_valid_o (hold_valid[cursor]),
        .hold_take_i  (hold_take[cursor]),
        .hold_row_o   (hold_row[cursor]),
        .hold_seg_o   (hold_seg[cursor])
    );
  end

  // ==========================================================================
  // Read-modify-write
  // ==========================================================================

  logic           rmw_busy;
  pbd_ecc_event_t rmw_ecc;

  pbd_rrec_rmw #(
      .CURSORS(CURSORS)
  ) u_rmw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill),
      .buf_idx_i    (buf_q),
      .seg_valid_i  (hold_valid),
      .seg_take_o   (hold_take),
      .seg_row_i    (hold_row),
      .seg_data_i   (hold_seg),
      .clear_valid_i(clear_valid),
      .clear_row_i  (clear_row_q),
      .clear_data_i (clear_data),
      .rd_o         (rd_o),
      .rsp_i        (rsp_i),
      .wr_o         (wr_o),
      .busy_o       (rmw_busy),
      .ecc_o        (rmw_ecc)
  );

  // ==========================================================================
  // Beat intake
  // ==========================================================================

  logic              drop_beat;
  logic              drop_hit;
  logic              abandoned_q;
  logic              abandon;
  logic              stall;
  logic              beat_take;
  logic              drop_take;
  logic              nonzero_beat;
  logic              nonzero_q;
  logic              nonzero_d;
  logic              zero_block_q;
  logic              zero_block_d;
  logic [NSYM_W-1:0] left_q;
  logic              drained;
  logic              block_push;

  assign drop_beat = llr_valid && llr.last && llr.fin.drop;
  assign stall = ((active & seg_end & hold_valid & ~hold_take) != '0);

  // A drop of the open slot ends its blocks at once, ahead of its last beat
  assign drop_hit  = drop_i.valid && (drop_i.seq == ctx_q.seq) && !abandoned_q
                   && (state_q != ST_IDLE) && (state_q != ST_END);
  assign abandon = abandoned_q || flushing || drop_hit;

  // A dropped slot can end while the buffer is still being prepared
  always_comb begin
    unique case (state_q)
      ST_ALLOC, ST_CLEAR: llr_ready = drop_beat && !flushing && !drop_hit;
      ST_DATA:            llr_ready = !flushing && !drop_hit && (drop_beat || !stall);
      ST_DISCARD:         llr_ready = 1'b1;
      default:            llr_ready = 1'b0;
    endcase
  end

  assign beat_take = llr_valid && llr_ready;
  assign drop_take = beat_take && drop_beat
                   && ((state_q == ST_ALLOC) || (state_q == ST_CLEAR) || (state_q == ST_DATA));
  assign data_take = beat_take && !drop_beat && (state_q == ST_DATA);

  always_comb begin
    nonzero_beat = 1'b0;
    for (int cursor = 0; cursor < CURSORS; cursor++) begin
      if (active[cursor] && (llr.llr[cursor] != '0)) begin
        nonzero_beat = 1'b1;
      end
    end
  end

  assign drained    = (open == '0) && (hold_valid == '0) && !rmw_busy;
  assign block_push = (state_q == ST_BLOCK) && job_ready_i;
  assign next_block = block_push && !last_block && !abandon;

  always_comb begin
    nonzero_d = nonzero_q;
    if (load) begin
      nonzero_d = 1'b0;
    end else if (data_take) begin
      nonzero_d = nonzero_q || nonzero_beat;
    end

    zero_block_d = zero_block_q;
    if (accept_ctx) begin
      zero_block_d = 1'b0;
    end else if (block_push) begin
      zero_block_d = zero_block_q || !nonzero_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonzero_q    <= 1'b0;
      left_q       <= '0;
      zero_block_q <= 1'b0;
    end else begin
      nonzero_q    <= nonzero_d;
      zero_block_q <= zero_block_d;
      if (load) begin
        left_q <= stride;
      end else if (data_take) begin
        left_q <= left_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================

  logic accept_drop;
  logic abandoned_d;

  assign start_go    = (state_q == ST_ALLOC) && (buf_free != '0) && !flushing && !drop_hit
                     && !drop_take;
  assign load        = (state_q == ST_CLEAR) && clear_done_q && start_done && !flushing && !drop_hit
                     && !drop_take;
  assign accept_drop = drop_i.valid && (drop_i.seq == ctx_i.seq);

  always_comb begin
    state_d     = state_q;
    ctx_d       = ctx_q;
    abandoned_d = abandoned_q;
    kill        = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (accept_ctx) begin
          ctx_d           = ctx_i;
          ctx_d.buf_valid = 1'b0;
          ctx_d.buf_idx   = 1'b0;
          ctx_d.llr_zero  = 1'b0;
          abandoned_d     = 1'b0;
          if (flushing) begin
            ctx_d       = mark_flushed(ctx_d);
            abandoned_d = 1'b1;
          end else if (accept_drop && (ctx_i.reason == RSN_NONE)) begin
            ctx_d.reason = drop_i.reason;
            abandoned_d  = 1'b1;
          end
          if (ctx_i.reason != RSN_NONE) begin
            state_d = ST_END;
          end else if (abandoned_d) begin
            state_d = ST_DISCARD;
          end else begin
            state_d = ST_SETUP;
          end
        end
      end

      ST_SETUP: begin
        state_d = ST_ALLOC;
      end

      ST_ALLOC: begin
        if (start_go) begin
          state_d = ST_CLEAR;
        end
      end

      ST_CLEAR: begin
        if (load) begin
          state_d = ST_DATA;
        end
      end

      ST_DATA: begin
        if (data_take && (left_q == NSYM_W'(1))) begin
          state_d = ST_CLOSE;
        end
      end

      ST_CLOSE: begin
        if (drained) begin
          state_d = ST_BLOCK;
        end
      end

      // Blocks after an abandoned one are never filled, so their beats go
      ST_BLOCK: begin
        if (job_ready_i) begin
          if (last_block) begin
            state_d = ST_END;
          end else if (abandon) begin
            state_d = ST_DISCARD;
          end else begin
            state_d = ST_ALLOC;
          end
        end
      end

      ST_DISCARD: begin
        if (beat_take && llr.last) begin
          state_d = ST_END;
        end
      end

      ST_END: begin
        if (job_ready_i) begin
          state_d = ST_IDLE;
        end
      end

      default: state_d = ST_IDLE;
    endcase

    // End-of-slot results ride on the last beat
    if (beat_take && llr.last) begin
      ctx_d.fin               = llr.fin.fin;
      ctx_d.ecc_corrected     = ctx_d.ecc_corrected || llr.fin.ecc_corrected;
      ctx_d.ecc_uncorrectable = ctx_d.ecc_uncorrectable || llr.fin.ecc_uncorrectable;
    end

    if (rmw_ecc.corrected) begin
      ctx_d.ecc_corrected = 1'b1;
    end
    if (rmw_ecc.uncorrectable) begin
      ctx_d.ecc_uncorrectable = 1'b1;
    end

    if (drop_take) begin
      ctx_d.reason = llr.fin.reason;
      kill         = 1'b1;
      state_d      = ST_END;
    end

    // A drop seen on drop_i or a flush abandons the block being filled, and
    // the remaining beats are swallowed up to the last. A block whose beats
    // are all in still goes out, flushed.
    if (drop_hit && (ctx_d.reason == RSN_NONE)) begin
      ctx_d.reason = drop_i.reason;
    end
    if (flushing && (state_q != ST_IDLE)) begin
      ctx_d = mark_flushed(ctx_d);
    end
    if (drop_hit || (flushing && (state_q != ST_IDLE))) begin
      abandoned_d = 1'b1;
      unique case (state_q)
        ST_SETUP, ST_ALLOC, ST_CLEAR, ST_DATA: begin
          kill    = 1'b1;
          state_d = ST_DISCARD;
        end
        ST_CLOSE: begin
          kill    = 1'b1;
          state_d = ST_BLOCK;
        end
        default: ;
      endcase
    end
  end

  logic buf_d;

  assign buf_d = start_go ? buf_pick : buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      ctx_q       <= '0;
      ctx_ready_q <= 1'b1;
      abandoned_q <= 1'b0;
      buf_q       <= 1'b0;
      last_buf_q  <= 1'b1;
      held_q      <= 1'b0;
      release_o   <= '0;
    end else begin
      state_q     <= state_d;
      ctx_q       <= ctx_d;
      ctx_ready_q <= (state_d == ST_IDLE);
      abandoned_q <= abandoned_d;
      buf_q       <= buf_d;
      release_o   <= '0;

      if (start_go) begin
        last_buf_q <= buf_pick;
        held_q     <= 1'b1;
      end else if (flushing || (state_q == ST_IDLE)) begin
        held_q <= 1'b0;
      end else if (drop_take || drop_hit) begin
        held_q            <= 1'b0;
        release_o.valid   <= held_q;
        release_o.buf_idx <= buf_q;
      end else if (block_push) begin
        held_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Decoder queue push
  // ==========================================================================

  // The push is registered, so the item is built from the next state. A
  // block job takes the buffer unless its slot was abandoned. The slot-end
  // item holds none and marks the slot if any block had only zero LLRs.
  //
  // A flush or drop that arrives while an item is offered reaches that item
  // only from the next cycle. The store marks an item pushed in that cycle
  // itself, so the item never carries a buffer into the queue.
  logic         job_valid_d;
  pbd_dec_job_t job_d;
  logic         job_valid_q;
  pbd_dec_job_t job_q;

  always_comb begin
    job_valid_d        = (state_d == ST_BLOCK) || (state_d == ST_END);
    job_d              = '0;
    job_d.ctx          = ctx_d;
    job_d.ctx.llr_zero = zero_block_d;
    job_d.slot_end     = (state_d != ST_BLOCK);
    if (state_d == ST_BLOCK) begin
      job_d.block        = block_d;
      job_d.ctx.llr_zero = !nonzero_d;
      if (abandoned_d) begin
        job_d.flushed = 1'b1;
      end else begin
        job_d.ctx.buf_valid = 1'b1;
        job_d.ctx.buf_idx   = buf_d;
      end
    end
    job_d.buf_idx = job_d.ctx.buf_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
    end else begin
      job_valid_q <= job_valid_d;
      job_q       <= job_d;
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o       = job_q;

  // ==========================================================================
  // Stage status
  // ==========================================================================

  // Waits on the decoder for a buffer or a queue entry are not stalls of this
  // stage, because only the decoder or pbd_out behind it can end them. The
  // status leaves one cycle late, as it does from every stage.
  pbd_stage_stat_t stat;
  pbd_stage_stat_t stat_q;

  assign stat.busy     = (state_q != ST_IDLE) && !((state_q == ST_ALLOC) && (buf_free == '0))
                       && !(job_valid_o && !job_ready_i);
  assign stat.progress = accept_ctx || beat_take || (job_valid_o && job_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat;
    end
  end

  assign stat_o = stat_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Bits and fillers of the largest BG1 block against the LLR rows from row 2
`ifndef SYNTHESIS
  int unsigned bg1_span;
  int unsigned bg1_room;

  assign bg1_span = 32'(ctx_i.code.e) + 32'(ctx_i.code.filler)
                  + ((ctx_i.code.e_split <= ctx_i.code.cb_last) ? 32'(ctx_i.code.qm) : 0);
  assign bg1_room = (LLR_ROWS - 2) * 32'(ctx_i.code.zc);
`endif

  `PBD_ASSERT(job_held, $past(job_valid_o && !job_ready_i && !flushing && !drop_hit)
                        |-> (job_valid_o && $stable(job_o)))
  `PBD_ASSERT(job_matches_state, job_valid_o == ((state_q == ST_BLOCK) || (state_q == ST_END)))
  `PBD_ASSERT(ctx_ready_matches_state, ctx_ready_o == (state_q == ST_IDLE))
  `PBD_ASSERT(write_own_buffer, wr_o.valid |-> !owner_i[wr_o.buf_idx])
  `PBD_ASSERT(read_own_buffer, rd_o.valid |-> !owner_i[rd_o.buf_idx])
  `PBD_ASSERT(beat_width, data_take |-> (llr.count == qm_q))
  `PBD_ASSERT(beats_in_slot, data_take |-> (llr.last == (last_block && (left_q == NSYM_W'(1)))))
  `PBD_ASSERT(last_drop_reason, drop_take |-> (llr.fin.reason != RSN_NONE))
  `PBD_ASSERT(
      filler_after_punctured,
      accept_ctx && (ctx_i.reason == RSN_NONE) |-> (NCB_W'(ctx_i.code.kprime) > NCB_W'({ctx_i.code.zc, 1'b0})))
  `PBD_ASSERT(
      cursor_count,
      accept_ctx && (ctx_i.reason == RSN_NONE) |-> ((ctx_i.code.qm >= 3'd1) && (ctx_i.code.qm <= 3'(CURSORS))))
  `PBD_ASSERT(
      block_count,
      accept_ctx && (ctx_i.reason == RSN_NONE) |-> ((ctx_i.code.cb_last < CB_W'(MAX_CB)) && (ctx_i.code.e_split <= ctx_i.code.cb_last + 1'b1)))
  `PBD_ASSERT(
      known_in_first_row,
      accept_ctx && (ctx_i.reason == RSN_NONE) |-> ((ctx_i.code.known <= ctx_i.code.cb_last) && (ZC_W'(ctx_i.code.known) < ctx_i.code.zc)))
  `PBD_ASSERT(bg1_inside_rows,
              accept_ctx && (ctx_i.reason == RSN_NONE) && !ctx_i.code.bg2 |-> bg1_span <= bg1_room)
  `PBD_ASSERT(share_exact, (state_q == ST_ALLOC) |-> (32'(share_q) * 32'(qm_q) == 32'(e_q)))
  `PBD_ASSERT(single_block_share,
              ((state_q == ST_ALLOC) && (cb_last_q == '0)) |-> (share_q == ctx_q.code.data_syms))
  `PBD_ASSERT(job_buffer_owned, (job_valid_o && job_o.ctx.buf_valid) |-> !owner_i[job_o.buf_idx])
  `PBD_ASSERT(end_holds_no_buffer, (job_valid_o && job_o.slot_end) |-> !job_o.ctx.buf_valid)
  `PBD_COVER(drop_while_filling, drop_hit && (state_q == ST_DATA))
  `PBD_COVER(drop_while_draining, drop_hit && (state_q == ST_CLOSE))
  `PBD_COVER(drop_on_waiting_block, drop_hit && (state_q == ST_BLOCK))
  `PBD_COVER(wait_for_buffer, (state_q == ST_ALLOC) && (buf_free == '0) && (block_q != '0))
  `PBD_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `PBD_ASSERT_KNOWN(llr_ready_known, llr_ready_o)
  `PBD_ASSERT_KNOWN(ctx_ready_known, ctx_ready_o)
  `PBD_ASSERT_KNOWN(access_known, {rd_o.valid, wr_o.valid, release_o.valid})

endmodule
