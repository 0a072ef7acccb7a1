// ============================================================================
// pbd_out.sv : payload and report writer, rings, counters
// ============================================================================

`include "pbd_assert.svh"

module pbd_out
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only the ring fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pbd_static_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          ctx_valid_i,
    output logic          ctx_ready_o,
    input  pbd_dec_item_t ctx_i,
    input  logic          pay_valid_i,
    output logic          pay_ready_o,
    input  pbd_pay_beat_t pay_i,

    input  logic [15:0] rpt_cons_i,
    output logic [15:0] rpt_prod_o,

    // AXI4 write channels
    output logic       aw_valid_o,
    input  logic       aw_ready_i,
    output pbd_axi_a_t aw_o,
    output logic       w_valid_o,
    input  logic       w_ready_i,
    output pbd_axi_w_t w_o,
    input  logic       b_valid_i,
    output logic       b_ready_o,
    input  pbd_axi_b_t b_i,

    output logic            report_event_o,
    output logic            error_event_o,
    output pbd_epoch_evt_t  retire_o,
    output pbd_counters_t   counters_o,
    output pbd_stage_stat_t stat_o
);

  localparam int unsigned WORDS_W = 7;
  localparam int unsigned STAGE_WORDS = MAX_KPRIME / PAY_WORD_W;
  localparam int unsigned REPORT_WORDS = 4;
  localparam int unsigned WORD_SHIFT = $clog2(PAY_WORD_W);
  localparam int unsigned POS_W = A_W + 1;
  localparam int unsigned WORD_POS_W = POS_W - WORD_SHIFT;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_RING,
    ST_ADDR,
    ST_PAY_START,
    ST_PAY_RUN,
    ST_CARRY,
    ST_TAIL,
    ST_TAIL_START,
    ST_TAIL_RUN,
    ST_REPORT,
    ST_RPT_START,
    ST_RPT_RUN,
    ST_FINISH
  } state_e;

  state_e                         state_q;
  state_e                         state_d;
  // Sequence number, tracking results and the buffer reference are not reported
  /* verilator lint_off UNUSEDSIGNAL */
  pbd_dec_item_t                  item_q;
  pbd_ctx_t                       ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [          15:0] index_q;
  logic          [AXI_ADDR_W-1:0] pay_addr_q;
  logic          [AXI_ADDR_W-1:0] rpt_addr_q;
  logic                           pay_error_q;
  pbd_report_t                    report_q;

  // Slot state across its block items
  logic                           open_q;
  logic                           stopped_q;
  logic          [      CB_W-1:0] blocks_q;
  logic          [      CB_W-1:0] failed_q;
  logic                           syndrome_all_q;
  logic                           crc_all_q;
  logic          [    ITER_W-1:0] iter_max_q;
  logic                           ecc_corrected_q;
  logic                           ecc_uncorrectable_q;

  // ==========================================================================
  // Burst writer and staging
  // ==========================================================================

  logic                           writer_start;
  logic          [AXI_ADDR_W-1:0] writer_addr;
  logic          [   WORDS_W-1:0] writer_words;
  logic                           writer_busy;
  logic                           writer_error;
  logic          [   WORDS_W-1:0] word_index;
  logic                           word_fire;
  logic          [AXI_DATA_W-1:0] word_data;
  logic                           b_error;
  logic                           payload_phase;
  logic                           tail_phase;
  logic                           take;
  logic                           take_block;
  logic          [           3:0] take_lead;
  logic          [       K_W-1:0] take_bits;
  logic                           stage_fire;
  logic          [AXI_DATA_W-1:0] stage_data;
  logic          [   WORDS_W-1:0] stage_words;
  logic          [WORD_POS_W-1:0] stage_base;
  logic                           stage_partial;
  logic                           stage_crc_ok;
  logic                           stage_crc_busy;
  logic          [WORD_POS_W-1:0] a_words;
  logic          [AXI_ADDR_W-1:0] word_addr;
  logic                           tail_written;

  assign payload_phase = (state_q == ST_PAY_START) || (state_q == ST_PAY_RUN);
  assign tail_phase    = (state_q == ST_TAIL) || (state_q == ST_TAIL_START)
                       || (state_q == ST_TAIL_RUN);
  assign writer_start  = (state_q == ST_PAY_START) || (state_q == ST_TAIL_START)
                       || (state_q == ST_RPT_START);
  assign word_addr = pay_addr_q + AXI_ADDR_W'({stage_base, 3'b000});
  assign writer_addr = (state_q == ST_RPT_START) ? rpt_addr_q : word_addr;
  assign writer_words  = (state_q == ST_PAY_START) ? stage_words
                       : (state_q == ST_TAIL_START) ? WORDS_W'(1) : WORDS_W'(REPORT_WORDS);
  assign word_data     = (payload_phase || tail_phase) ? stage_data
                       : report_q[AXI_DATA_W*word_index[1:0]+:AXI_DATA_W];

  // Only the first block of a burst drops known bits, and only a segmented
  // burst has a CRC24B to drop from each block
  assign take = ctx_valid_i && ctx_ready_o;
  assign take_block = take && !ctx_i.slot_end && ctx_i.decoded;
  assign take_lead  = ((ctx_i.ctx.code.cb_last != '0) && (ctx_i.block == '0))
                    ? ctx_i.ctx.code.known : 4'd0;
  assign take_bits  = (ctx_i.ctx.code.cb_last != '0)
                    ? ctx_i.ctx.code.kprime - K_W'(CRC_W) - K_W'(take_lead)
                    : ctx_i.ctx.code.kprime;

  // The last word of the payload may hold only CRC24A bits, which are
  // checked but not written
  assign a_words = WORD_POS_W'((POS_W'(ctx_q.desc.a_bits) + POS_W'(PAY_WORD_W - 1)) >> WORD_SHIFT);
  assign tail_written = stage_base < a_words;

  pbd_out_writer #(
      .MAX_OUTSTANDING(4),
      .WORDS_W        (WORDS_W)
  ) u_writer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (writer_start),
      .addr_i      (writer_addr),
      .words_i     (writer_words),
      .busy_o      (writer_busy),
      .error_o     (writer_error),
      .word_index_o(word_index),
      .word_fire_o (word_fire),
      .word_data_i (word_data),
      .aw_valid_o  (aw_valid_o),
      .aw_ready_i  (aw_ready_i),
      .aw_o        (aw_o),
      .w_valid_o   (w_valid_o),
      .w_ready_i   (w_ready_i),
      .w_o         (w_o),
      .b_valid_i   (b_valid_i),
      .b_ready_o   (b_ready_o),
      .b_i         (b_i),
      .b_error_o   (b_error)
  );

  assign stage_fire = ((payload_phase || tail_phase) && word_fire)
                    || ((state_q == ST_TAIL) && stage_partial && !tail_written);

  pbd_out_stage #(
      .WORDS  (STAGE_WORDS),
      .WORDS_W(WORDS_W),
      .POS_W  (POS_W)
  ) u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (take),
      .fill_i       (pay_valid_i && pay_ready_o),
      .fill_data_i  (pay_i.data),
      .slot_start_i (state_q == ST_FINISH),
      .block_start_i(take_block),
      .lead_i       (take_lead),
      .bits_i       (take_bits),
      .block_end_i  (state_q == ST_CARRY),
      .words_o      (stage_words),
      .word_base_o  (stage_base),
      .partial_o    (stage_partial),
      .tail_i       (tail_phase),
      .read_index_i ((state_q == ST_CARRY) ? stage_words : (tail_phase ? '0 : word_index)),
      .read_fire_i  (stage_fire),
      .a_bits_i     (ctx_q.desc.a_bits),
      .read_data_o  (stage_data),
      .crc_ok_o     (stage_crc_ok),
      .crc_busy_o   (stage_crc_busy)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic                  ring_full;
  logic [          15:0] ring_used;
  logic [          15:0] ring_slot;
  logic [AXI_ADDR_W-1:0] slot_offset;

  assign ring_used = index_q - rpt_cons_i;
  assign ring_full = (cfg_i.ring_size != '0) && (ring_used >= cfg_i.ring_size);
  assign ring_slot = index_q & (cfg_i.ring_size - 16'd1);

  // Slot setting 3 is reserved and takes 512 bytes
  always_comb begin
    unique case (cfg_i.pay_slot)
      2'd1:    slot_offset = AXI_ADDR_W'({ring_slot, 10'd0});
      2'd2:    slot_offset = AXI_ADDR_W'({ring_slot, 11'd0});
      default: slot_offset = AXI_ADDR_W'({ring_slot, 9'd0});
    endcase
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (ctx_valid_i) begin
          if (ctx_i.slot_end) begin
            state_d = open_q ? ST_TAIL : ST_RING;
          end else if (ctx_i.decoded) begin
            state_d = ST_LOAD;
          end
        end
      end
      ST_LOAD: begin
        if (pay_valid_i && pay_i.last) begin
          state_d = stopped_q ? ST_IDLE : (open_q ? ST_PAY_START : ST_RING);
        end
      end
      ST_RING:       state_d = ring_full ? ST_RING : ST_ADDR;
      ST_ADDR:       state_d = item_q.slot_end ? ST_REPORT : ST_PAY_START;
      ST_PAY_START:  state_d = ST_PAY_RUN;
      ST_PAY_RUN:    state_d = writer_busy ? ST_PAY_RUN : ST_CARRY;
      ST_CARRY:      state_d = ST_IDLE;
      ST_TAIL:       state_d = (stage_partial && tail_written) ? ST_TAIL_START : ST_REPORT;
      ST_TAIL_START: state_d = ST_TAIL_RUN;
      ST_TAIL_RUN:   state_d = writer_busy ? ST_TAIL_RUN : ST_REPORT;
      ST_REPORT:     state_d = stage_crc_busy ? ST_REPORT : ST_RPT_START;
      ST_RPT_START:  state_d = ST_RPT_RUN;
      ST_RPT_RUN:    state_d = writer_busy ? ST_RPT_RUN : ST_FINISH;
      ST_FINISH:     state_d = ST_IDLE;
      default:       state_d = ST_IDLE;
    endcase
  end

  // The handshake readies and the report pulse are decoded from the next
  // state into flip-flops, so they follow the state exactly and reach the
  // ports without logic.
  logic ctx_ready_q;
  logic pay_ready_q;
  logic finish_q;
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_ready_q <= 1'b1;
      pay_ready_q <= 1'b0;
      finish_q    <= 1'b0;
      busy_q      <= 1'b0;
    end else begin
      ctx_ready_q <= (state_d == ST_IDLE);
      pay_ready_q <= (state_d == ST_LOAD);
      finish_q    <= (state_d == ST_FINISH);
      busy_q      <= (state_d != ST_IDLE) && (state_d != ST_RING);
    end
  end

  assign ctx_ready_o = ctx_ready_q;
  assign pay_ready_o = pay_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= ST_IDLE;
      item_q              <= '0;
      ctx_q               <= '0;
      index_q             <= '0;
      pay_addr_q          <= '0;
      rpt_addr_q          <= '0;
      pay_error_q         <= 1'b0;
      open_q              <= 1'b0;
      stopped_q           <= 1'b0;
      blocks_q            <= '0;
      failed_q            <= '0;
      syndrome_all_q      <= 1'b1;
      crc_all_q           <= 1'b1;
      iter_max_q          <= '0;
      ecc_corrected_q     <= 1'b0;
      ecc_uncorrectable_q <= 1'b0;
    end else begin
      state_q <= state_d;

      unique case (state_q)
        ST_IDLE: begin
          if (ctx_valid_i) begin
            item_q              <= ctx_i;
            ecc_corrected_q     <= ecc_corrected_q || ctx_i.ctx.ecc_corrected;
            ecc_uncorrectable_q <= ecc_uncorrectable_q || ctx_i.ctx.ecc_uncorrectable;
            if (ctx_i.slot_end) begin
              ctx_q <= ctx_i.ctx;
            end else if (ctx_i.decoded) begin
              if (!open_q) begin
                ctx_q <= ctx_i.ctx;
              end
            end else begin
              stopped_q <= 1'b1;
            end
          end
        end

        // A block after one that was not decoded is taken but not written,
        // so the slot keeps a whole run of blocks from the first
        ST_LOAD: begin
          if (pay_valid_i && pay_i.last && !stopped_q) begin
            blocks_q       <= blocks_q + 1'b1;
            syndrome_all_q <= syndrome_all_q && item_q.ctx.dec.syndrome_ok;
            crc_all_q      <= crc_all_q && item_q.ctx.dec.crc_ok;
            if (!item_q.ctx.dec.syndrome_ok || !item_q.ctx.dec.crc_ok) begin
              failed_q <= failed_q + 1'b1;
            end
            if (item_q.ctx.dec.iterations > iter_max_q) begin
              iter_max_q <= item_q.ctx.dec.iterations;
            end
          end
        end

        ST_ADDR: begin
          pay_addr_q <= cfg_i.pay_base + slot_offset;
          rpt_addr_q <= cfg_i.rpt_base + AXI_ADDR_W'({ring_slot, 5'd0});
          if (!item_q.slot_end) begin
            open_q <= 1'b1;
          end
        end

        ST_PAY_RUN, ST_TAIL_RUN: begin
          if (!writer_busy) begin
            pay_error_q <= pay_error_q || writer_error;
          end
        end

        ST_FINISH: begin
          index_q             <= index_q + 16'd1;
          pay_error_q         <= 1'b0;
          open_q              <= 1'b0;
          stopped_q           <= 1'b0;
          blocks_q            <= '0;
          failed_q            <= '0;
          syndrome_all_q      <= 1'b1;
          crc_all_q           <= 1'b1;
          iter_max_q          <= '0;
          ecc_corrected_q     <= 1'b0;
          ecc_uncorrectable_q <= 1'b0;
        end

        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  localparam int signed DRIFT_MAX = 511;

  pbd_outcome_e       outcome;
  logic               payload_good;
  logic signed  [9:0] drift_sat;

  // Report drift saturated to its field
  always_comb begin
    if (ctx_q.est.drift > 16'(DRIFT_MAX)) begin
      drift_sat = 10'(DRIFT_MAX);
    end else if (ctx_q.est.drift < -16'(DRIFT_MAX)) begin
      drift_sat = -10'(DRIFT_MAX);
    end else begin
      drift_sat = ctx_q.est.drift[9:0];
    end
  end

  // Block results count only for a slot that ended normally with every block
  // written. CRC24A over the whole payload is the decoder's own check for a
  // single block, so there the recheck only guards the staging.
  logic decoded_all;
  logic syndrome_ok;
  logic crc_ok;

  assign decoded_all  = (ctx_q.reason == RSN_NONE) && !stopped_q
                      && (blocks_q == ctx_q.code.cb_last + 1'b1);
  assign syndrome_ok = decoded_all && syndrome_all_q;
  assign crc_ok = decoded_all && crc_all_q && ((ctx_q.code.cb_last == '0) || stage_crc_ok);
  assign payload_good = syndrome_ok && crc_ok && stage_crc_ok && !ctx_q.llr_zero;

  always_comb begin
    unique case (ctx_q.reason)
      RSN_NONE:              outcome = payload_good ? OUT_GOOD : OUT_BAD;
      RSN_GAP, RSN_OVERFLOW: outcome = OUT_DROPPED;
      RSN_FLUSH:             outcome = OUT_FLUSHED;
      RSN_NOT_DETECTED:      outcome = OUT_NOT_DETECTED;
      default:               outcome = OUT_REJECTED;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else if (state_q == ST_REPORT) begin
      report_q                   <= '0;
      report_q.start             <= ctx_q.desc.start;
      report_q.user_tag          <= ctx_q.desc.user_tag;
      report_q.epoch             <= ctx_q.epoch;
      report_q.superframe        <= ctx_q.desc.superframe;
      report_q.outcome           <= outcome;
      report_q.reason            <= ctx_q.reason;
      report_q.payload_good      <= payload_good;
      report_q.crc_ok            <= crc_ok;
      report_q.syndrome_ok       <= syndrome_ok;
      report_q.esn0_valid        <= ctx_q.fin.esn0_valid && (ctx_q.reason != RSN_NOT_DETECTED);
      report_q.collision         <= (ctx_q.det.decision == DET_COLLISION);
      report_q.uw_ok             <= ctx_q.fin.uw_ok;
      report_q.ecc_corrected     <= ecc_corrected_q;
      report_q.ecc_uncorrectable <= ecc_uncorrectable_q;
      report_q.axi_error         <= pay_error_q;
      report_q.uw_errors         <= ctx_q.fin.uw_errors;
      report_q.iterations        <= decoded_all ? iter_max_q : '0;
      report_q.modulation        <= ctx_q.desc.modulation;
      report_q.bg2               <= ctx_q.code.bg2;
      report_q.zc                <= ctx_q.code.zc;
      report_q.esn0              <= ctx_q.fin.esn0;
      report_q.timing            <= ctx_q.est.timing;
      report_q.freq              <= ctx_q.est.freq;
      report_q.phase             <= ctx_q.est.phase;
      report_q.drift             <= drift_sat;
      report_q.ring_index        <= index_q;
      report_q.peak              <= ctx_q.det.peak;
      report_q.second            <= ctx_q.det.second;
      report_q.cb_last           <= ctx_q.code.cb_last;
      report_q.cb_failed         <= decoded_all ? failed_q : '0;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  pbd_counters_t counters_q;
  logic          finish;

  assign finish = (state_q == ST_FINISH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else begin
      if (finish) begin
        counters_q[CNT_REPORTS] <= counters_q[CNT_REPORTS] + 32'd1;
        unique case (report_q.outcome)
          OUT_GOOD:     counters_q[CNT_GOOD] <= counters_q[CNT_GOOD] + 32'd1;
          OUT_BAD:      counters_q[CNT_BAD] <= counters_q[CNT_BAD] + 32'd1;
          OUT_NOT_DETECTED: begin
            counters_q[CNT_NOT_DETECTED] <= counters_q[CNT_NOT_DETECTED] + 32'd1;
          end
          OUT_REJECTED: counters_q[CNT_REJECTED] <= counters_q[CNT_REJECTED] + 32'd1;
          OUT_DROPPED:  counters_q[CNT_DROPPED] <= counters_q[CNT_DROPPED] + 32'd1;
          default:      counters_q[CNT_FLUSHED] <= counters_q[CNT_FLUSHED] + 32'd1;
        endcase
        if (report_q.collision) begin
          counters_q[CNT_COLLISION] <= counters_q[CNT_COLLISION] + 32'd1;
        end
        if (report_q.ecc_corrected || report_q.ecc_uncorrectable) begin
          counters_q[CNT_ECC_FLAGGED] <= counters_q[CNT_ECC_FLAGGED] + 32'd1;
        end
      end
      if (b_error) begin
        counters_q[CNT_AXI_ERROR] <= counters_q[CNT_AXI_ERROR] + 32'd1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic progress;
  logic progress_q;
  logic error_event_q;

  assign progress = (ctx_valid_i && ctx_ready_o) || (pay_valid_i && pay_ready_o) ||
                    (aw_valid_o && aw_ready_i) || word_fire || (b_valid_i && b_ready_o) || finish;

  // Progress and the AXI error pulse are registered and so reach pbd_ctrl
  // one cycle late. The watchdog and the error flag only count them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_q    <= 1'b0;
      error_event_q <= 1'b0;
    end else begin
      progress_q    <= progress;
      error_event_q <= b_error;
    end
  end

  assign rpt_prod_o = index_q;
  assign report_event_o = finish_q;
  assign error_event_o = error_event_q;
  assign retire_o.valid = finish_q;
  assign retire_o.epoch = ctx_q.epoch;
  assign counters_o = counters_q;

  // Waiting for ring space is up to software, so it does not count as busy
  assign stat_o.busy = busy_q;
  assign stat_o.progress = progress_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [WORDS_W-1:0] block_beats;

  assign block_beats = WORDS_W'((item_q.ctx.code.kprime + K_W'(PAY_WORD_W - 1)) >> WORD_SHIFT);

  `PBD_ASSERT(
      a_pay_count,
      (state_q == ST_LOAD && pay_valid_i && pay_i.last) |-> (u_stage.fill_index_q + 1'b1 == block_beats))
  `PBD_ASSERT(a_payload_fits, (state_q == ST_LOAD) |-> block_beats <= WORDS_W'(STAGE_WORDS))
  `PBD_ASSERT(a_ring_not_full, (state_q == ST_ADDR) |-> !ring_full)
  `PBD_ASSERT(a_block_of_slot, (take && !ctx_i.slot_end && open_q) |-> ctx_i.ctx.seq == ctx_q.seq)
  `PBD_ASSERT(a_words_in_payload,
              (state_q == ST_PAY_START) |-> (stage_base + WORD_POS_W'(stage_words) <= a_words))
  `PBD_ASSERT(a_blocks_in_burst, blocks_q <= ctx_q.code.cb_last + 1'b1)
  `PBD_ASSERT(a_ready_state, {ctx_ready_o, pay_ready_o} == {state_q == ST_IDLE, state_q == ST_LOAD})
  `PBD_ASSERT(a_finish_state, finish_q == finish)
  `PBD_ASSERT(a_busy_state, busy_q == ((state_q != ST_IDLE) && (state_q != ST_RING)))
  `PBD_ASSERT_KNOWN(a_aw_valid_known, aw_valid_o)
  `PBD_ASSERT_KNOWN(a_w_valid_known, w_valid_o)

  // One report per context taken, in order, and one index step each
`ifndef SYNTHESIS
  logic [15:0] taken_q;
  logic [15:0] reports_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q   <= '0;
      reports_q <= '0;
    end else begin
      taken_q   <= taken_q + 16'(take && ctx_i.slot_end);
      reports_q <= reports_q + 16'(state_q == ST_RPT_START);
    end
  end
`endif

  `PBD_ASSERT(a_index_once, index_q == taken_q - 16'((state_q != ST_IDLE) && item_q.slot_end))
  `PBD_ASSERT(a_report_once,
              reports_q == index_q + 16'((state_q == ST_RPT_RUN) || (state_q == ST_FINISH)))
  `PBD_ASSERT(
      a_report_slot,
      (state_q == ST_RPT_START) |-> writer_addr == cfg_i.rpt_base + AXI_ADDR_W'({ring_slot, 5'd0}))
  `PBD_ASSERT(
      a_report_tag,
      (state_q == ST_RPT_RUN && word_fire && word_index == '0) |-> word_data[48+:15] == ctx_q.desc.user_tag)

endmodule
