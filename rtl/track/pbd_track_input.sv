// ============================================================================
// pbd_track_input.sv : symbol intake, known-symbol marks and look-ahead
// ============================================================================

`include "pbd_assert.svh"

module pbd_track_input
  import pbd_pkg::*;
  import pbd_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic head_clear_i,

    input logic                  load_i,
    input logic                  head_load_i,
    input logic     [NSYM_W-1:0] nsym_i,
    input pbd_pre_e              pre_i,
    input logic                  pilots_i,
    input logic                  run_i,
    input logic                  drain_i,
    input logic                  done_i,
    input logic                  pre_only_i,
    input logic                  flushing_i,

    input  logic          sym_valid_i,
    output logic          sym_ready_o,
    input  pbd_sym_beat_t sym_i,
    output logic          take_o,
    output logic          end_o,

    output logic                known_valid_o,
    output logic [         1:0] known_ref_o,
    output logic                known_first_o,
    output logic                known_end_o,
    output logic                known_long_o,
    output logic                known_full_o,
    output logic                known_anchor_o,
    output logic [CENTRE_W-1:0] known_centre_o,

    output logic                      ent_valid_o,
    input  logic                      ent_ready_i,
    output pbd_symbol_t               ent_symbol_o,
    output pbd_trk_kind_e             ent_kind_o,
    output logic          [      1:0] ent_ref_o,
    output logic                      ent_odd_o,
    output logic          [SEG_W-1:0] ent_seg_o
);

  // The queue holds the longest segment that waits for its closing anchor,
  // 59 data symbols and the unique word, plus the anchor latency.
  localparam int unsigned SYM_DEPTH = 80;

  // ==========================================================================
  // Slot geometry
  // ==========================================================================

  logic [  NSYM_W-1:0] pre_len_q;
  logic [  NSYM_W-1:0] uw_start_q;
  logic [  NSYM_W-1:0] last_k_q;
  logic [  NSYM_W-1:0] data_len_q;
  logic [  NSYM_W-1:0] load_len;
  logic [  NSYM_W-1:0] k_q;
  logic [  NSYM_W-1:0] j_q;
  logic [         3:0] u_q;
  logic [   SEG_W-1:0] seg_q;
  logic                in_pre;
  logic                in_uw;
  logic                is_pilot;
  logic                known;
  logic [         1:0] ref_bits;
  logic                blk_first;
  logic                blk_end;
  logic                blk_long;
  logic                blk_full;
  logic                blk_anchor;
  logic [CENTRE_W-1:0] blk_centre;

  assign load_len = nsym_i - NSYM_W'(UW_LEN) - NSYM_W'({pre_i, 5'd0}) - NSYM_W'(32);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_len_q  <= '0;
      uw_start_q <= '0;
      last_k_q   <= '0;
      data_len_q <= '0;
    end else if (load_i) begin
      pre_len_q  <= NSYM_W'({pre_i, 5'd0}) + NSYM_W'(32);
      uw_start_q <= nsym_i - NSYM_W'(UW_LEN);
      last_k_q   <= nsym_i - 1'b1;
      data_len_q <= load_len;
    end
  end

  assign in_pre   = (k_q < pre_len_q);
  assign in_uw    = (k_q >= uw_start_q);
  assign is_pilot = pilots_i && !in_pre && !in_uw && (j_q[5:2] == 4'hF);
  assign known    = in_pre || in_uw || is_pilot;

  always_comb begin
    ref_bits   = '0;
    blk_first  = 1'b0;
    blk_end    = 1'b0;
    blk_long   = 1'b1;
    blk_full   = 1'b1;
    blk_anchor = 1'b0;
    blk_centre = {k_q, 1'b0} - CENTRE_W'(15);
    if (in_pre) begin
      ref_bits   = PREAMBLE_BITS[{k_q[6:0], 1'b0}+:2];
      blk_first  = (k_q[3:0] == 4'd0);
      blk_end    = (k_q[3:0] == 4'd15);
      blk_anchor = (k_q == pre_len_q - 1'b1);
    end else if (in_uw) begin
      ref_bits   = UW_BITS[{u_q, 1'b0}+:2];
      blk_first  = (u_q == 4'd0);
      blk_end    = (u_q == 4'd15);
      blk_anchor = 1'b1;
    end else if (is_pilot) begin
      ref_bits   = PILOT_BITS[{j_q[1:0], 1'b0}+:2];
      blk_first  = (j_q[1:0] == 2'd0);
      blk_end    = (j_q[1:0] == 2'd3) || (j_q == data_len_q - 1'b1);
      blk_long   = 1'b0;
      blk_full   = (j_q[NSYM_W-1:6] != data_len_q[NSYM_W-1:6]);
      blk_anchor = 1'b1;
      blk_centre = {k_q, 1'b0} - CENTRE_W'(j_q[1:0]);
    end
  end

  // ==========================================================================
  // Intake
  // ==========================================================================

  logic                           sym_take;
  logic                           sym_end;
  logic                           fifo_in_ready;
  logic                           fifo_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // Flow control uses the ready output only
  logic [$clog2(SYM_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Preamble symbols go to the statistics alone and never wait on the queue.
  // While the queue still serves the slot before, only they are taken.
  assign sym_ready_o = (run_i && !done_i && (in_pre || (fifo_in_ready && !pre_only_i))) || drain_i;

  assign sym_take = sym_valid_i && sym_ready_o && run_i;
  assign sym_end = sym_take && (sym_i.last || (k_q == last_k_q));
  assign fifo_push = sym_take && !sym_i.fin.drop && !in_pre && !flushing_i;

  assign take_o = sym_take;
  assign end_o = sym_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q <= '0;
      j_q <= '0;
      u_q <= '0;
    end else if (clear_i) begin
      k_q <= '0;
      j_q <= '0;
      u_q <= '0;
    end else if (sym_take && !sym_i.fin.drop) begin
      k_q <= k_q + 1'b1;
      if (in_uw) begin
        u_q <= u_q + 1'b1;
      end else if (!in_pre) begin
        j_q <= j_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Known-symbol marks
  // ==========================================================================

  assign known_valid_o  = sym_take && !sym_i.fin.drop && known && !flushing_i;
  assign known_ref_o    = ref_bits;
  assign known_first_o  = blk_first;
  assign known_end_o    = blk_end;
  assign known_long_o   = blk_long;
  assign known_full_o   = blk_full;
  assign known_anchor_o = blk_anchor;
  assign known_centre_o = blk_centre;

  // ==========================================================================
  // Look-ahead queue
  // ==========================================================================

  // The head word is registered so that ent_symbol_o leaves from a flop.
  // Through the 80:1 read multiplexer it missed the output bound of the part.
  pbd_fifo #(
      .T      (pbd_symbol_t),
      .DEPTH  (SYM_DEPTH),
      .REG_OUT(1'b1)
  ) u_lookahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (head_clear_i),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (sym_i.symbol),
      .out_valid_o(ent_valid_o),
      .out_ready_i(ent_ready_i),
      .out_data_o (ent_symbol_o),
      .count_o    (fifo_count)
  );

  // ==========================================================================
  // Queue head marks
  // ==========================================================================

  // Every symbol after the preamble enters the queue in order, so the marks
  // of the head are counted again here rather than stored with each symbol.
  // The head keeps its own data length, because the intake can load the
  // next slot while the head still serves this one.
  logic [NSYM_W-1:0] head_len_q;
  logic [NSYM_W-1:0] head_q;
  logic [       3:0] head_uw_q;
  logic              head_in_uw;
  logic              head_pilot;
  logic              head_seg_end;

  assign head_in_uw   = (head_q >= head_len_q);
  assign head_pilot   = pilots_i && !head_in_uw && (head_q[5:2] == 4'hF);
  assign head_seg_end = head_pilot && ((head_q[1:0] == 2'd3) || (head_q == head_len_q - 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_len_q <= '0;
    end else if (head_load_i) begin
      head_len_q <= load_i ? load_len : data_len_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      head_uw_q <= '0;
      seg_q     <= '0;
    end else if (head_clear_i) begin
      head_q    <= '0;
      head_uw_q <= '0;
      seg_q     <= '0;
    end else if (ent_valid_o && ent_ready_i) begin
      head_q <= head_q + 1'b1;
      if (head_in_uw) begin
        head_uw_q <= head_uw_q + 1'b1;
      end
      if (head_seg_end) begin
        seg_q <= seg_q + 1'b1;
      end
    end
  end

  always_comb begin
    ent_kind_o = KIND_DATA;
    ent_ref_o  = '0;
    if (head_in_uw) begin
      ent_kind_o = KIND_UW;
      ent_ref_o  = UW_BITS[{head_uw_q, 1'b0}+:2];
    end else if (head_pilot) begin
      ent_kind_o = KIND_PILOT;
      ent_ref_o  = PILOT_BITS[{head_q[1:0], 1'b0}+:2];
    end
  end

  // The preamble length is a multiple of 32, so the parity of the data index
  // is that of the burst index.
  assign ent_odd_o = head_q[0];
  assign ent_seg_o = seg_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(input_index, (sym_take && !sym_i.fin.drop) |-> (sym_i.index == k_q))
  `PBD_ASSERT(input_last, (sym_take && !sym_i.fin.drop) |-> (sym_i.last == (k_q == last_k_q)))
  `PBD_ASSERT(run_or_drain, !(run_i && drain_i))
  `PBD_ASSERT(pre_only_no_push, pre_only_i |-> !fifo_push)

endmodule
