// ============================================================================
// pbd_detect.sv : preamble search, threshold and collision decision
// ============================================================================

`include "pbd_assert.svh"

module pbd_detect
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_shadow_t [1:0] bank_i,
    input pbd_flush_t        flush_i,
    input pbd_drop_t         drop_i,

    input  logic     ctx_valid_i,
    output logic     ctx_ready_o,
    input  pbd_ctx_t ctx_i,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output pbd_rd_req_t rd_req_o,
    output logic        rd_cancel_o,

    input pbd_cnt_t wr_cnt_i,
    input logic     wr_cnt_valid_i,

    input  logic         fs_valid_i,
    output logic         fs_ready_o,
    input  pbd_fs_beat_t fs_i,
    input  logic         fs_held_i,

    output logic     ctx_valid_o,
    input  logic     ctx_ready_i,
    output pbd_ctx_t ctx_o,

    output pbd_protect_t    protect_o,
    output pbd_stage_stat_t stat_o
);

  localparam int unsigned UNIT_W = $clog2(SEARCH_HYP / 3);
  localparam int unsigned DIFF_W = 40;
  localparam int unsigned ENERGY_W = 36;
  localparam pbd_cnt_t WINDOW_LEAD = pbd_cnt_t'(SEARCH_HALF) + pbd_cnt_t'(MF_HALF);
  localparam int unsigned SAMPLE_QUEUE = 32;

  function automatic logic [RD_LEN_W-1:0] window_len(input pbd_pre_e pre);
    return RD_LEN_W'(64 * (int'(pre) + 1) + 2 * SEARCH_HALF);
  endfunction

  typedef enum logic [2:0] {
    DT_IDLE,
    DT_REQUEST,
    DT_RECEIVE,
    DT_CANCEL,
    DT_DRAIN,
    DT_SEARCH,
    DT_OUTPUT
  } detect_state_e;

  detect_state_e state_q;
  pbd_ctx_t      ctx_q;
  pbd_rtag_t     tag;
  logic          abort_q;
  pbd_reason_e   abort_reason_q;
  pbd_cnt_t      read_start_q;
  pbd_cnt_t      read_end_q;
  pbd_cnt_t      guard_q;

  // ==========================================================================
  // Read tag and abort sources
  // ==========================================================================

  assign tag = '{epoch: ctx_q.epoch, slot: ctx_q.seq[3:0], pass: 1'b0, req: 2'(REQ_DETECT)};

  logic        hit_drop;
  logic        abort_now;
  pbd_reason_e abort_reason;

  assign hit_drop  = drop_i.valid && (drop_i.seq == ctx_q.seq);
  assign abort_now = flush_i.start || hit_drop;

  always_comb begin
    abort_reason = drop_i.reason;
    if (flush_i.start) begin
      abort_reason = RSN_FLUSH;
    end
  end

  // ==========================================================================
  // Sample intake
  // ==========================================================================

  logic                                      own_beat;
  logic                                      take_beat;
  logic                                      slot_clear;
  logic                                      sample_valid;
  logic                                      sample_ready;
  logic                                      corr_busy;

  logic                                      data_beat;
  logic                                      queue_ready;
  logic                                      queue_empty;
  pbd_fsample_t                              queue_sample;
  logic         [$clog2(SAMPLE_QUEUE+1)-1:0] queue_count;

  assign own_beat = fs_valid_i && (fs_i.tag == tag);
  assign data_beat = (state_q == DT_RECEIVE) && own_beat && !fs_i.cancel && !fs_i.gap && !abort_now;
  assign fs_ready_o = !data_beat || queue_ready;
  assign take_beat = fs_valid_i && fs_ready_o && (fs_i.tag == tag);

  // The correlator takes one sample every three cycles and pbd_mf offers one
  // every two. Samples are queued here so that a chunk of this read leaves the
  // shared filter output at the filter rate and never holds the estimator's
  // samples behind it.
  pbd_fifo #(
      .T    (pbd_fsample_t),
      .DEPTH(SAMPLE_QUEUE)
  ) u_sample_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (slot_clear),
      .in_valid_i (data_beat),
      .in_ready_o (queue_ready),
      .in_data_i  (fs_i.sample),
      .out_valid_o(sample_valid),
      .out_ready_i(sample_ready),
      .out_data_o (queue_sample),
      .count_o    (queue_count)
  );

  assign queue_empty = (queue_count == '0);

  // ==========================================================================
  // Correlation and peak search
  // ==========================================================================

  logic         [  UNIT_W-1:0] rd_unit;
  logic         [         1:0] rd_phase;
  logic signed  [  DIFF_W-1:0] rd_diff_re;
  logic signed  [  DIFF_W-1:0] rd_diff_im;
  logic         [ENERGY_W-1:0] rd_energy;
  logic                        search_start;
  logic                        search_done;
  logic                        search_step;
  pbd_det_res_t                search_result;
  pbd_shadow_t                 bank;

  assign bank = bank_i[ctx_q.epoch];

  // Only the threshold fields of the bank and the sample of a beat are read
  logic unused_inputs;
  assign unused_inputs = ^{fs_i.cnt, bank};
  assign slot_clear = (state_q == DT_IDLE);
  assign search_start = (state_q == DT_DRAIN) && queue_empty && !corr_busy && !abort_now;

  pbd_detect_corr u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (slot_clear),
      .pre_i         (ctx_q.desc.pre),
      .sample_valid_i(sample_valid),
      .sample_ready_o(sample_ready),
      .sample_i      (queue_sample),
      .busy_o        (corr_busy),
      .rd_unit_i     (rd_unit),
      .rd_phase_o    (rd_phase),
      .rd_diff_re_o  (rd_diff_re),
      .rd_diff_im_o  (rd_diff_im),
      .rd_energy_o   (rd_energy)
  );

  pbd_detect_peak u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (search_start),
      .clear_i     (slot_clear),
      .thr_i       (bank.det_thr[ctx_q.desc.pre]),
      .coll_ratio_i(bank.coll_ratio),
      .contention_i(ctx_q.desc.contention),
      .rd_unit_o   (rd_unit),
      .rd_phase_i  (rd_phase),
      .rd_diff_re_i(rd_diff_re),
      .rd_diff_im_i(rd_diff_im),
      .rd_energy_i (rd_energy),
      .step_o      (search_step),
      .done_o      (search_done),
      .result_o    (search_result)
  );

  // ==========================================================================
  // Slot sequencer
  // ==========================================================================

  logic real_slot;

  // A drop for the context on offer lands in the cycle it is taken as well
  logic take_drop;

  assign take_drop = drop_i.valid && (drop_i.seq == ctx_i.seq);
  assign real_slot = (ctx_i.reason == RSN_NONE) && !flush_i.start && !flush_i.active && !take_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= DT_IDLE;
      ctx_q          <= '0;
      abort_q        <= 1'b0;
      abort_reason_q <= RSN_NONE;
      read_start_q   <= '0;
      read_end_q     <= '0;
      guard_q        <= '0;
    end else begin
      unique case (state_q)
        DT_IDLE: begin
          abort_q <= 1'b0;
          if (ctx_valid_i) begin
            ctx_q <= ctx_i;
            read_start_q <= ctx_i.desc.start - pbd_cnt_t'(SEARCH_HALF);
            read_end_q <= ctx_i.desc.start + pbd_cnt_t'(window_len(
                ctx_i.desc.pre
            )) + pbd_cnt_t'(MF_HALF) - pbd_cnt_t'(SEARCH_HALF);
            guard_q <= ctx_i.desc.start - WINDOW_LEAD;
            if (real_slot) begin
              state_q <= DT_REQUEST;
            end else begin
              if ((flush_i.start || flush_i.active) && ctx_i.reason == RSN_NONE) begin
                ctx_q.reason <= RSN_FLUSH;
              end else if (take_drop && ctx_i.reason == RSN_NONE) begin
                ctx_q.reason <= drop_i.reason;
              end
              state_q <= DT_OUTPUT;
            end
          end
        end

        // An abort before the handshake still completes it, then cancels
        DT_REQUEST: begin
          if (abort_now) begin
            abort_q        <= 1'b1;
            abort_reason_q <= abort_reason;
          end
          if (rd_req_ready_i) begin
            state_q <= (abort_now || abort_q) ? DT_CANCEL : DT_RECEIVE;
            if (abort_now || abort_q) begin
              ctx_q.reason <= abort_now ? abort_reason : abort_reason_q;
            end
          end
        end

        DT_RECEIVE: begin
          if (abort_now) begin
            ctx_q.reason <= abort_reason;
            state_q      <= (take_beat && (fs_i.last || fs_i.cancel)) ? DT_OUTPUT : DT_CANCEL;
          end else if (take_beat) begin
            if (fs_i.ecc_uncorrectable) begin
              ctx_q.ecc_uncorrectable <= 1'b1;
            end
            if (fs_i.ecc_corrected) begin
              ctx_q.ecc_corrected <= 1'b1;
            end
            if (fs_i.cancel) begin
              ctx_q.reason <= RSN_FLUSH;
              state_q      <= DT_OUTPUT;
            end else if (fs_i.gap) begin
              ctx_q.reason <= RSN_GAP;
              state_q      <= fs_i.last ? DT_OUTPUT : DT_CANCEL;
            end else if (fs_i.last) begin
              state_q <= DT_DRAIN;
            end
          end
        end

        DT_CANCEL: begin
          if (take_beat && (fs_i.cancel || fs_i.last)) begin
            state_q <= DT_OUTPUT;
          end
        end

        DT_DRAIN: begin
          if (abort_now) begin
            ctx_q.reason <= abort_reason;
            state_q      <= DT_OUTPUT;
          end else if (queue_empty && !corr_busy) begin
            state_q <= DT_SEARCH;
          end
        end

        DT_SEARCH: begin
          if (abort_now) begin
            ctx_q.reason <= abort_reason;
            state_q      <= DT_OUTPUT;
          end else if (search_done) begin
            ctx_q.det <= search_result;
            if (search_result.decision == DET_EMPTY) begin
              ctx_q.reason <= RSN_NOT_DETECTED;
            end
            state_q <= DT_OUTPUT;
          end
        end

        // A drop or flush that meets the context in the output register still
        // marks it, so the next stage never reads a slot that is gone.
        DT_OUTPUT: begin
          if (abort_now && ctx_q.reason == RSN_NONE) begin
            ctx_q.reason <= abort_reason;
          end
          if (ctx_ready_i) begin
            state_q <= DT_IDLE;
          end
        end

        default: begin
          state_q <= DT_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ctx_ready_o = (state_q == DT_IDLE);
  assign ctx_valid_o = (state_q == DT_OUTPUT);
  assign ctx_o = ctx_q;
  assign rd_req_valid_o = (state_q == DT_REQUEST);
  assign rd_cancel_o    = (state_q == DT_RECEIVE && abort_now
                           && !(take_beat && (fs_i.last || fs_i.cancel)))
                          || (state_q == DT_RECEIVE && take_beat && fs_i.gap && !fs_i.last
                              && !fs_i.cancel)
                          || (state_q == DT_REQUEST && rd_req_ready_i && (abort_now || abort_q));

  always_comb begin
    rd_req_o.tag   = tag;
    rd_req_o.start = read_start_q;
    rd_req_o.len   = window_len(ctx_q.desc.pre);
  end

  assign protect_o.valid = (state_q != DT_IDLE) && (state_q != DT_OUTPUT)
                           || (state_q == DT_OUTPUT && ctx_q.reason == RSN_NONE);
  assign protect_o.seq = ctx_q.seq;
  assign protect_o.start = guard_q;

  // ==========================================================================
  // Watchdog progress
  // ==========================================================================

  // While the open read waits for samples not yet written, each written
  // sample counts as progress, so a slow carrier never trips the watchdog
  // and a held stream still does. A slot waiting at the output stays busy,
  // because STATUS.idle must see it, but counts as progress, because the
  // stage that stopped is further down.
  //
  // The filter output is one queue in read order, so a beat that pbd_estim
  // holds at its head also holds this read. That wait is taken as a wait for
  // samples, and each written sample counts, so a pile-up behind a held
  // pbd_out never trips here while the stream flows and a held stream does.
  pbd_cnt_t unwritten;
  pbd_cnt_t last_wr_cnt_q;
  logic     waiting_q;
  logic     written_q;
  logic     write_progress;

  assign unwritten = read_end_q - wr_cnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_wr_cnt_q <= '0;
      waiting_q     <= 1'b0;
      written_q     <= 1'b0;
    end else begin
      last_wr_cnt_q <= wr_cnt_i;
      waiting_q     <= !unwritten[CNT_W-1] && (unwritten != '0);
      written_q     <= wr_cnt_valid_i && (wr_cnt_i != last_wr_cnt_q);
    end
  end

  logic read_waits;

  assign read_waits = (state_q inside {DT_REQUEST, DT_RECEIVE}) && (waiting_q || fs_held_i);
  assign write_progress = read_waits && written_q;
  assign stat_o.busy = protect_o.valid;
  assign stat_o.progress = (sample_valid && sample_ready) || write_progress || search_step
                           || (state_q == DT_OUTPUT);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_HANDSHAKE(rd_req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `PBD_ASSERT(ctx_hold, ctx_valid_o && !ctx_ready_i |=> ctx_valid_o)
  `PBD_ASSERT(ctx_seq_hold, ctx_valid_o && !ctx_ready_i |=> $stable(ctx_o.seq))
  `PBD_ASSERT(no_cancel_idle, rd_cancel_o |-> state_q inside {DT_REQUEST, DT_RECEIVE})
  `PBD_ASSERT_KNOWN(ctx_valid_known, ctx_valid_o)
  `PBD_ASSERT_KNOWN(rd_req_valid_known, rd_req_valid_o)
  `PBD_ASSERT(held_filter_not_own, fs_held_i |-> !fs_valid_i)

endmodule
