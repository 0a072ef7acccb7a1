// ============================================================================
// pbd_ldpc_stop.sv : early stop on the previous iteration's syndrome
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc_stop
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,
    input logic clear_i,

    // Job parameters
    input logic             early_stop_i,
    input logic [LANES-1:0] lane_mask_i,

    // Read responses, rows in buffer lane order. Only the mode, column and
    // flags of an edge are used.
    input logic                           rd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pbd_ldpc_edge_t                 rd_edge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [    LANES-1:0] rd_hard_i,
    input logic           [LLR_WORDS-1:0] rd_erased_i,
    input pbd_ldpc_rot_t                  rd_rot_i,

    // The same edge one stage later
    input logic           chk_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pbd_ldpc_edge_t chk_edge_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic stop_o,

    // Hard decisions for the payload collection
    output logic [LANES-1:0] collect_hard_o
);

  localparam int unsigned WORD_LANES = LANES / LLR_WORDS;

  // ==========================================================================
  // Snapshot of the previous iteration
  // ==========================================================================

  // The first decode read of a column in an iteration returns the hard
  // decisions the previous iteration ended with. They are kept here, because
  // later layers of the iteration overwrite the column before it is read
  // again. Columns from SNAP_COLS up sit in one layer only.
  logic [SNAP_COLS-1:0][LANES-1:0] snap_q;
  logic [     COLS-1:0]            snap_odd_q;
  logic [    LANES-1:0]            snap_row;
  logic                            snap_taken;
  logic                            snap_write;
  logic                            decode_read;
  logic                            collect_read;
  logic [    LANES-1:0]            prior_row;
  logic                            hit;

  always_comb begin
    snap_row = '0;
    for (int unsigned col = 0; col < SNAP_COLS; col++) begin
      if (rd_edge_i.col == COL_W'(col)) begin
        snap_row = snap_q[col];
      end
    end
  end

  assign decode_read = rd_valid_i && (rd_edge_i.mode == MODE_DECODE);
  assign collect_read = rd_valid_i && (rd_edge_i.mode == MODE_COLLECT);
  assign snap_taken = snap_odd_q[rd_edge_i.col] == rd_edge_i.iter_odd;
  assign prior_row = snap_taken ? snap_row : rd_hard_i;

  // A read of the next iteration that meets the stop must not replace a
  // snapshot, because the collection reads it
  assign snap_write = decode_read && early_stop_i && !snap_taken && !hit && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_odd_q <= '0;
    end else if (clear_i) begin
      snap_odd_q <= '0;
    end else if (snap_write) begin
      snap_odd_q[rd_edge_i.col] <= rd_edge_i.iter_odd;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned col = 0; col < SNAP_COLS; col++) begin
      if (snap_write && (rd_edge_i.col == COL_W'(col))) begin
        snap_q[col] <= rd_hard_i;
      end
    end
  end

  // ==========================================================================
  // Syndrome of the previous iteration
  // ==========================================================================

  logic [LANES-1:0][0:0] prior_rotated;
  logic [LANES-1:0]      prior_q;
  logic [LANES-1:0]      parity_q;
  logic [LANES-1:0]      parity_d;
  logic                  check;
  logic                  layer_fail;
  logic                  fail_q;
  logic                  stop_q;
  logic                  undo_q;
  logic                  undo_odd_q;

  pbd_ldpc_rotate #(
      .W(1)
  ) u_rotate_prior (
      .data_i(prior_row),
      .rot_i (rd_rot_i),
      .data_o(prior_rotated)
  );

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      prior_q <= prior_rotated;
    end
    if (check) begin
      parity_q <= parity_d;
    end
  end

  assign check      = chk_valid_i && (chk_edge_i.mode == MODE_DECODE) && !chk_edge_i.fresh;
  assign parity_d   = chk_edge_i.first ? prior_q : (parity_q ^ prior_q);
  assign layer_fail = chk_edge_i.last && ((parity_d & lane_mask_i) != '0);
  assign hit        = check && chk_edge_i.iter_last && early_stop_i && !fail_q && !layer_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q     <= 1'b0;
      stop_q     <= 1'b0;
      undo_q     <= 1'b0;
      undo_odd_q <= 1'b0;
    end else if (clear_i || kill_i) begin
      fail_q <= 1'b0;
      stop_q <= 1'b0;
      if (clear_i) begin
        undo_q <= 1'b0;
      end
    end else begin
      stop_q <= hit;
      if (check) begin
        fail_q <= !chk_edge_i.iter_last && (fail_q || layer_fail);
      end
      if (hit) begin
        undo_q     <= 1'b1;
        undo_odd_q <= chk_edge_i.iter_odd;
      end
    end
  end

  assign stop_o = stop_q;

  // ==========================================================================
  // Collection
  // ==========================================================================

  // After a stop the buffer holds part of the next iteration, so the payload
  // comes from the snapshot. Uncorrectable words still read as zero.
  logic [LANES-1:0] erased_lanes;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      erased_lanes[lane] = rd_erased_i[lane/WORD_LANES];
    end
  end

  assign collect_hard_o = undo_q ? (snap_row & ~erased_lanes) : rd_hard_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(single_layer_columns_read_once,
              decode_read && early_stop_i && (32'(rd_edge_i.col) >= SNAP_COLS) |-> !snap_taken)
  `PBD_ASSERT(
      collected_rows_in_snapshot,
      collect_read && undo_q |-> (32'(rd_edge_i.col) < SNAP_COLS) && (snap_odd_q[rd_edge_i.col] == undo_odd_q))
  `PBD_ASSERT_KNOWN(stop_known, stop_o)
  `PBD_COVER(collect_after_change,
             collect_read && undo_q && (((snap_row ^ rd_hard_i) & lane_mask_i) != '0))

endmodule
