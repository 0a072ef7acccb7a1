// ============================================================================
// pbd_ldpc_update.sv : Q buffer, APP update and write-back
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc_update
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic kill_i,
    input  logic scrub_tick_i,
    output logic init_done_o,

    // Job parameters
    input logic             buf_idx_i,
    input logic [LANES-1:0] lane_mask_i,

    // Q values and layer records
    input logic                       q_valid_i,
    input pbd_ldpc_qctl_t             q_ctl_i,
    input pbd_ldpc_app_t              q_data_i,
    input logic           [LANES-1:0] q_old_i,
    input logic                       rec_valid_i,
    input pbd_ldpc_rec_t              rec_i,

    // Progress towards the sequencer
    output logic             pop_o,
    output logic             layer_done_o,
    output logic             clear_valid_o,
    output logic [COL_W-1:0] clear_col_o,
    output logic             iter_done_o,
    output logic             iter_clean_o,

    // APP write-back
    output pbd_llr_wr_t wr_o,

    output pbd_ecc_event_t rd_ecc_o,
    output pbd_ecc_event_t ecc_o
);

  localparam int unsigned QWORD_W = ECC_WORD_W;
  localparam int unsigned QDATA_W = LANES * APP_W + LANES;
  localparam int unsigned QWORDS = QDATA_W / QWORD_W;
  localparam int unsigned QPTR_W = $clog2(QBUF_DEPTH);
  localparam int unsigned SUM_W = APP_W + 1;
  localparam logic signed [SUM_W-1:0] APP_HIGH = SUM_W'(127);
  localparam logic signed [SUM_W-1:0] APP_LOW = -SUM_W'(127);

  // ==========================================================================
  // Q buffer
  // ==========================================================================

  logic           [              QPTR_W-1:0] wr_ptr_q;
  logic           [              QPTR_W-1:0] rd_ptr_q;
  logic           [             QDATA_W-1:0] qbuf_wdata;
  logic           [             QDATA_W-1:0] qbuf_rdata;
  logic                                      qbuf_rd_valid;
  logic           [              QWORDS-1:0] qbuf_corrected;
  logic           [              QWORDS-1:0] qbuf_uncorrectable;
  logic                                      qbuf_init_done;
  logic                                      ctl_valid;
  logic                                      ctl_ready;
  pbd_ldpc_qctl_t                            ctl_head;
  logic                                      rec_valid;
  logic                                      rec_ready;
  pbd_ldpc_rec_t                             rec_head;
  logic                                      rec_in_ready;
  logic           [$clog2(QBUF_DEPTH+1)-1:0] ctl_count;
  logic           [ $clog2(REC_DEPTH+1)-1:0] rec_count;
  logic           [ $clog2(REC_DEPTH+1)-1:0] layers_ready_q;
  logic                                      pop;

  assign qbuf_wdata = {q_old_i, q_data_i};

  pbd_ecc_ram_1r1w #(
      .WORD_W(QWORD_W),
      .WORDS (QWORDS),
      .DEPTH (QBUF_DEPTH)
  ) u_qbuf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (qbuf_init_done),
      .rd_en_i           (pop),
      .rd_addr_i         (rd_ptr_q),
      .rd_valid_o        (qbuf_rd_valid),
      .rd_data_o         (qbuf_rdata),
      .rd_corrected_o    (qbuf_corrected),
      .rd_uncorrectable_o(qbuf_uncorrectable),
      .wr_en_i           (q_valid_i),
      .wr_addr_i         (wr_ptr_q),
      .wr_data_i         (qbuf_wdata),
      .scrub_tick_i      (scrub_tick_i),
      .ecc_o             (ecc_o)
  );

  assign init_done_o            = qbuf_init_done;

  assign rd_ecc_o.corrected     = qbuf_rd_valid && (qbuf_corrected != '0);
  assign rd_ecc_o.uncorrectable = qbuf_rd_valid && (qbuf_uncorrectable != '0);

  pbd_fifo #(
      .T    (pbd_ldpc_qctl_t),
      .DEPTH(QBUF_DEPTH)
  ) u_ctl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (kill_i),
      .in_valid_i (q_valid_i),
      .in_ready_o (ctl_ready),
      .in_data_i  (q_ctl_i),
      .out_valid_o(ctl_valid),
      .out_ready_i(pop),
      .out_data_o (ctl_head),
      .count_o    (ctl_count)
  );

  pbd_fifo #(
      .T    (pbd_ldpc_rec_t),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (kill_i),
      .in_valid_i (rec_valid_i),
      .in_ready_o (rec_in_ready),
      .in_data_i  (rec_i),
      .out_valid_o(rec_valid),
      .out_ready_i(rec_ready),
      .out_data_o (rec_head),
      .count_o    (rec_count)
  );

  // An entry is read once the record of its layer is queued
  assign pop = ctl_valid && (layers_ready_q != '0) && !kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      layers_ready_q <= '0;
    end else if (kill_i) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      layers_ready_q <= '0;
    end else begin
      if (q_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      layers_ready_q <= layers_ready_q + $bits(
          layers_ready_q
      )'(rec_valid_i) - $bits(
          layers_ready_q
      )'(pop && ctl_head.last);
    end
  end

  // ==========================================================================
  // Read-ahead stages
  // ==========================================================================

  logic           ahead_valid_q;
  pbd_ldpc_qctl_t ahead_ctl_q;
  logic           upd_valid_q;
  pbd_ldpc_qctl_t upd_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_valid_q <= 1'b0;
      upd_valid_q   <= 1'b0;
    end else if (kill_i) begin
      ahead_valid_q <= 1'b0;
      upd_valid_q   <= 1'b0;
    end else begin
      ahead_valid_q <= pop;
      upd_valid_q   <= ahead_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      ahead_ctl_q <= ctl_head;
    end
    if (ahead_valid_q) begin
      upd_ctl_q <= ahead_ctl_q;
    end
  end

  // ==========================================================================
  // APP update
  // ==========================================================================

  pbd_ldpc_app_t    q_word;
  logic [LANES-1:0] old_word;
  pbd_ldpc_app_t    app_d;

  assign q_word   = qbuf_rdata[LANES*APP_W-1:0];
  assign old_word = qbuf_rdata[QDATA_W-1:LANES*APP_W];

  // The lane temporaries are block variables, written before they are read
  // in every lane, so they hold no state between lanes or cycles.
  always_comb begin : p_app_lanes
    logic        [MAG_W-1:0] mag;
    logic signed [SUM_W-1:0] message;
    logic signed [SUM_W-1:0] sum;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mag = (rec_head[lane].pos == upd_ctl_q.pos) ? rec_head[lane].min2 : rec_head[lane].min1;
      if (rec_head[lane].sign ^ q_word[lane][APP_W-1]) begin
        message = -SUM_W'(mag);
      end else begin
        message = SUM_W'(mag);
      end
      sum = SUM_W'(signed'(q_word[lane])) + message;
      if (sum > APP_HIGH) begin
        sum = APP_HIGH;
      end else if (sum < APP_LOW) begin
        sum = APP_LOW;
      end
      app_d[lane] = sum[APP_W-1:0];
    end
  end

  assign rec_ready    = upd_valid_q && upd_ctl_q.last;
  assign layer_done_o = upd_valid_q && upd_ctl_q.last;

  // ==========================================================================
  // Hard-decision checks and rotation back
  // ==========================================================================

  logic                      app_valid_q;
  logic          [COL_W-1:0] app_col_q;
  pbd_ldpc_rot_t             app_back_q;
  logic                      app_first_q;
  logic                      app_last_q;
  logic                      app_iter_last_q;
  pbd_ldpc_app_t             app_q;
  logic          [LANES-1:0] app_old_q;
  logic          [LANES-1:0] parity_q;
  logic          [LANES-1:0] parity_d;
  logic          [LANES-1:0] hard;
  logic                      clean_q;
  logic                      clean_d;
  logic                      iter_done_q;
  logic                      iter_clean_q;
  pbd_ldpc_app_t             app_back;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      hard[lane] = app_q[lane][APP_W-1];
    end
    parity_d = app_first_q ? hard : (parity_q ^ hard);
    clean_d  = clean_q && (((hard ^ app_old_q) & lane_mask_i) == '0);
    if (app_last_q && ((parity_d & lane_mask_i) != '0)) begin
      clean_d = 1'b0;
    end
  end

  // An iteration is clean when it changed no hard decision and met every
  // layer check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_valid_q  <= 1'b0;
      clean_q      <= 1'b1;
      iter_done_q  <= 1'b0;
      iter_clean_q <= 1'b0;
    end else if (kill_i) begin
      app_valid_q  <= 1'b0;
      clean_q      <= 1'b1;
      iter_done_q  <= 1'b0;
      iter_clean_q <= 1'b0;
    end else begin
      app_valid_q <= upd_valid_q;
      iter_done_q <= 1'b0;
      if (app_valid_q) begin
        clean_q <= app_iter_last_q ? 1'b1 : clean_d;
        if (app_iter_last_q) begin
          iter_done_q  <= 1'b1;
          iter_clean_q <= clean_d;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_valid_q) begin
      app_col_q       <= upd_ctl_q.col;
      app_back_q      <= upd_ctl_q.back;
      app_first_q     <= upd_ctl_q.first;
      app_last_q      <= upd_ctl_q.last;
      app_iter_last_q <= upd_ctl_q.iter_last;
      app_q           <= app_d;
      app_old_q       <= old_word;
    end
    if (app_valid_q) begin
      parity_q <= parity_d;
    end
  end

  pbd_ldpc_rotate #(
      .W(APP_W)
  ) u_rotate_back (
      .data_i(app_q),
      .rot_i (app_back_q),
      .data_o(app_back)
  );

  logic                     wr_valid_q;
  logic                     wr_buf_q;
  logic         [ROW_W-1:0] wr_row_q;
  pbd_llr_row_t             wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (kill_i) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= app_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (app_valid_q) begin
      wr_buf_q  <= buf_idx_i;
      wr_row_q  <= ROW_W'(app_col_q);
      wr_data_q <= app_back;
    end
  end

  assign wr_o.valid    = wr_valid_q;
  assign wr_o.buf_idx  = wr_buf_q;
  assign wr_o.row      = wr_row_q;
  assign wr_o.data     = wr_data_q;

  assign clear_valid_o = app_valid_q;
  assign clear_col_o   = app_col_q;
  assign iter_done_o   = iter_done_q;
  assign iter_clean_o  = iter_clean_q;
  assign pop_o         = pop;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(ctl_no_overflow, q_valid_i |-> ctl_ready)
  `PBD_ASSERT(ctl_matches_buffer, QPTR_W'(ctl_count) == QPTR_W'(wr_ptr_q - rd_ptr_q))
  `PBD_ASSERT(ctl_count_in_range, 32'(ctl_count) <= QBUF_DEPTH)
  `PBD_ASSERT(ready_layers_queued, layers_ready_q <= rec_count)
  `PBD_ASSERT(rec_no_overflow, rec_valid_i |-> rec_in_ready)
  `PBD_ASSERT(record_present, upd_valid_q |-> rec_valid)
  `PBD_ASSERT(qbuf_data_ready, upd_valid_q |-> qbuf_rd_valid)
  `PBD_ASSERT_KNOWN(wr_valid_known, wr_valid_q)

endmodule
