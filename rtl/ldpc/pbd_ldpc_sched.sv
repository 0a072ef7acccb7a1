// ============================================================================
// pbd_ldpc_sched.sv : layer scheduler and column scoreboard
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc_sched
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Walk control from the job state
    input logic           walk_i,
    input logic           restart_i,
    input pbd_ldpc_mode_e mode_i,

    // Code of the current job
    input  logic [            2:0] ils_i,
    input  logic                   bg2_i,
    input  logic [       ZC_W-1:0] zc_i,
    input  logic [        K_W-1:0] kprime_i,
    input  logic [LAYER_CNT_W-1:0] layers_i,
    input  logic [     ITER_W-1:0] max_iter_i,
    output logic [     EDGE_W-1:0] edges_o,

    // Returned credits
    input logic             pop_i,
    input logic             layer_done_i,
    input logic             clear_valid_i,
    input logic [COL_W-1:0] clear_col_i,
    input logic             row_pop_i,

    output logic                       issue_o,
    output pbd_ldpc_edge_t             issue_edge_o,
    output logic           [ROW_W-1:0] issue_row_o,
    output logic                       walk_done_o,
    output logic                       rows_done_o
);

  localparam int unsigned LAYERS_IN_FLIGHT_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned ROW_CNT_W = $clog2(ROW_CREDIT + 1);

  // ==========================================================================
  // Base-graph table
  // ==========================================================================

  logic [     EDGE_W-1:0] seq_edge_q;
  logic [LAYER_CNT_W-1:0] seq_layer_q;
  logic [      POS_W-1:0] seq_pos_q;
  logic [     ITER_W-1:0] seq_iter_q;
  logic                   seq_done_q;
  logic [      COL_W-1:0] rom_col;
  logic                   rom_last;

  // The shifts of this table instance are not used, the shift unit reads its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHIFT_RAW_W-1:0] rom_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  pbd_ldpc_rom u_rom (
      .bg2_i  (bg2_i),
      .ils_i  (ils_i),
      .edge_i (seq_edge_q),
      .col_o  (rom_col),
      .last_o (rom_last),
      .shift_o(rom_shift),
      .layer_i(layers_i),
      .base_o (edges_o)
  );

  // ==========================================================================
  // Read issue
  // ==========================================================================

  logic [              COLS-1:0]            pending_q;
  logic [              COLS-1:0]            pending_set;
  logic [              COLS-1:0]            pending_clear;
  logic [        QBUF_CNT_W-1:0]            inflight_q;
  logic [LAYERS_IN_FLIGHT_W-1:0]            layers_inflight_q;
  logic [         ROW_CNT_W-1:0]            rows_out_q;
  logic [             ROW_W-1:0]            row_q;
  logic [               K_W-1:0]            row_base_q;
  logic                                     issue;
  logic                                     seq_first;
  logic                                     seq_iter_last;
  logic [             RAW_GAP:0]            clear_valid_q;
  logic [             RAW_GAP:0][COL_W-1:0] clear_col_q;

  assign seq_first     = (seq_pos_q == '0);
  assign seq_iter_last = rom_last && (seq_layer_q == layers_i - 1'b1);

  always_comb begin
    issue = 1'b0;
    if (walk_i) begin
      unique case (mode_i)
        MODE_DECODE: begin
          issue = !seq_done_q && !pending_q[rom_col]
                && (inflight_q < QBUF_CNT_W'(QBUF_DEPTH))
                && (!seq_first || (layers_inflight_q < LAYERS_IN_FLIGHT_W'(REC_DEPTH)));
        end
        MODE_CHECK: begin
          issue = !seq_done_q;
        end
        MODE_COLLECT: begin
          issue = (row_base_q < kprime_i) && (rows_out_q < ROW_CNT_W'(ROW_CREDIT));
        end
        default: issue = 1'b0;
      endcase
    end
  end

  always_comb begin
    issue_edge_o.mode      = mode_i;
    issue_edge_o.edge_addr = seq_edge_q;
    issue_edge_o.layer     = seq_layer_q;
    issue_edge_o.pos       = seq_pos_q;
    issue_edge_o.first     = seq_first;
    issue_edge_o.last      = rom_last;
    issue_edge_o.iter_last = seq_iter_last;
    issue_edge_o.iter_odd  = seq_iter_q[0];
    issue_edge_o.fresh     = (seq_iter_q == ITER_W'(1));
    issue_row_o            = (mode_i == MODE_COLLECT) ? row_q : ROW_W'(rom_col);
    issue_edge_o.col       = COL_W'(issue_row_o);
  end

  assign issue_o     = issue;
  assign walk_done_o = seq_done_q;
  assign rows_done_o = (row_base_q >= kprime_i) && (rows_out_q == '0);

  // Sequencer walk over layers and iterations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_edge_q  <= '0;
      seq_layer_q <= '0;
      seq_pos_q   <= '0;
      seq_iter_q  <= '0;
      seq_done_q  <= 1'b0;
      row_q       <= '0;
      row_base_q  <= '0;
    end else if (restart_i) begin
      seq_edge_q  <= '0;
      seq_layer_q <= '0;
      seq_pos_q   <= '0;
      seq_iter_q  <= ITER_W'(1);
      seq_done_q  <= 1'b0;
      row_q       <= '0;
      row_base_q  <= '0;
    end else if (issue) begin
      if (mode_i == MODE_COLLECT) begin
        row_q      <= row_q + 1'b1;
        row_base_q <= row_base_q + K_W'(zc_i);
      end else if (seq_iter_last) begin
        seq_edge_q  <= '0;
        seq_layer_q <= '0;
        seq_pos_q   <= '0;
        seq_iter_q  <= seq_iter_q + 1'b1;
        if ((mode_i == MODE_CHECK) || (seq_iter_q == max_iter_i)) begin
          seq_done_q <= 1'b1;
        end
      end else begin
        seq_edge_q <= seq_edge_q + 1'b1;
        if (rom_last) begin
          seq_layer_q <= seq_layer_q + 1'b1;
          seq_pos_q   <= '0;
        end else begin
          seq_pos_q <= seq_pos_q + 1'b1;
        end
      end
    end
  end

  // Column scoreboard and credits. A pending bit clears RAW_GAP cycles after the
  // update stage of its write, so the next read of the column reaches the store
  // RAW_GAP + 1 cycles after the write. Reads run on into the next iteration,
  // and an early stop kills them with the rest of the pipeline.
  always_comb begin
    pending_set   = '0;
    pending_clear = '0;
    if (issue && (mode_i == MODE_DECODE)) begin
      pending_set[rom_col] = 1'b1;
    end
    if (clear_valid_q[RAW_GAP]) begin
      pending_clear[clear_col_q[RAW_GAP]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= '0;
      inflight_q        <= '0;
      layers_inflight_q <= '0;
      rows_out_q        <= '0;
      clear_valid_q     <= '0;
      clear_col_q       <= '0;
    end else if (kill_i) begin
      pending_q         <= '0;
      inflight_q        <= '0;
      layers_inflight_q <= '0;
      rows_out_q        <= '0;
      clear_valid_q     <= '0;
    end else begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
      clear_valid_q <= $bits(clear_valid_q)'({clear_valid_q, clear_valid_i});
      clear_col_q <= $bits(clear_col_q)'({clear_col_q, clear_col_i});
      inflight_q <= inflight_q + QBUF_CNT_W'(issue && (mode_i == MODE_DECODE)) - QBUF_CNT_W'(pop_i);
      layers_inflight_q <= layers_inflight_q
                         + LAYERS_IN_FLIGHT_W'(issue && (mode_i == MODE_DECODE) && seq_first)
                         - LAYERS_IN_FLIGHT_W'(layer_done_i);
      rows_out_q <= rows_out_q + ROW_CNT_W'(issue && (mode_i == MODE_COLLECT))
                  - ROW_CNT_W'(row_pop_i);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(credit_in_range, inflight_q <= QBUF_CNT_W'(QBUF_DEPTH))
  `PBD_ASSERT(layers_in_range, layers_inflight_q <= LAYERS_IN_FLIGHT_W'(REC_DEPTH))
  `PBD_ASSERT(rows_in_range, rows_out_q <= ROW_CNT_W'(ROW_CREDIT))
  `PBD_ASSERT(column_in_range, (issue && (mode_i != MODE_COLLECT)) |-> (32'(rom_col) < COLS))
  `PBD_ASSERT_KNOWN(issue_known, issue_o)

endmodule
