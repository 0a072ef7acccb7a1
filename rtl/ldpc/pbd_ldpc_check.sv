// ============================================================================
// pbd_ldpc_check.sv : check-node messages, Q values and layer minima
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc_check
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic kill_i,
    input  logic scrub_tick_i,
    output logic init_done_o,

    // Message reads, two cycles ahead of the data
    input logic                   rd_valid_i,
    input logic [     EDGE_W-1:0] rd_edge_i,
    input logic [LAYER_CNT_W-1:0] rd_layer_i,

    // Rotated APP row. The iteration parity of an edge serves the stop unit.
    input logic                       in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input pbd_ldpc_edge_t             in_edge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pbd_ldpc_rot_t              in_back_i,
    input pbd_ldpc_app_t              in_app_i,
    input logic           [LANES-1:0] in_erased_i,
    input logic           [LANES-1:0] in_follow_i,

    // Q values towards the update unit
    output logic                       q_valid_o,
    output pbd_ldpc_qctl_t             q_ctl_o,
    output pbd_ldpc_app_t              q_data_o,
    output logic           [LANES-1:0] q_old_o,

    // Layer record, in the cycle its last Q value leaves
    output logic          rec_valid_o,
    output pbd_ldpc_rec_t rec_o,

    output pbd_ecc_event_t       rd_ecc_o,
    output pbd_ecc_event_t [1:0] ecc_o
);

  localparam int unsigned REC_W = LANES * REC_LANE_W;
  localparam int unsigned REC_WORDS = REC_W / ECC_WORD_W;
  localparam int unsigned SIGN_WORDS = LANES / ECC_WORD_W;
  localparam int unsigned DIFF_W = APP_W + 2;
  localparam int unsigned NORM_W = APP_W + 1;
  localparam logic signed [DIFF_W-1:0] APP_HIGH = DIFF_W'(127);
  localparam logic signed [DIFF_W-1:0] APP_LOW = -DIFF_W'(127);

  // ==========================================================================
  // Message memories
  // ==========================================================================

  logic                            msg_rd;
  logic                            sign_wr;
  logic                            rec_wr;
  logic          [     EDGE_W-1:0] sign_waddr;
  logic          [LAYER_CNT_W-1:0] rec_waddr;
  logic          [      LANES-1:0] sign_wdata;
  logic          [      LANES-1:0] sign_rdata;
  logic          [      REC_W-1:0] rec_rdata;
  logic                            sign_rd_valid;
  logic                            rec_rd_valid;
  logic          [ SIGN_WORDS-1:0] sign_corrected;
  logic          [ SIGN_WORDS-1:0] sign_uncorrectable;
  logic          [  REC_WORDS-1:0] rec_corrected;
  logic          [  REC_WORDS-1:0] rec_uncorrectable;
  logic                            sign_init_done;
  logic                            rec_init_done;
  pbd_ldpc_rec_t                   rec_next;

  assign msg_rd = rd_valid_i;

  pbd_ecc_ram_1r1w #(
      .WORD_W(ECC_WORD_W),
      .WORDS (SIGN_WORDS),
      .DEPTH (EDGE_MAX)
  ) u_sign_ram (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (sign_init_done),
      .rd_en_i           (msg_rd),
      .rd_addr_i         (rd_edge_i),
      .rd_valid_o        (sign_rd_valid),
      .rd_data_o         (sign_rdata),
      .rd_corrected_o    (sign_corrected),
      .rd_uncorrectable_o(sign_uncorrectable),
      .wr_en_i           (sign_wr),
      .wr_addr_i         (sign_waddr),
      .wr_data_i         (sign_wdata),
      .scrub_tick_i      (scrub_tick_i),
      .ecc_o             (ecc_o[0])
  );

  pbd_ecc_ram_1r1w #(
      .WORD_W(ECC_WORD_W),
      .WORDS (REC_WORDS),
      .DEPTH (LAYER_RAM_MAX)
  ) u_rec_ram (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (rec_init_done),
      .rd_en_i           (msg_rd),
      .rd_addr_i         (rd_layer_i),
      .rd_valid_o        (rec_rd_valid),
      .rd_data_o         (rec_rdata),
      .rd_corrected_o    (rec_corrected),
      .rd_uncorrectable_o(rec_uncorrectable),
      .wr_en_i           (rec_wr),
      .wr_addr_i         (rec_waddr),
      .wr_data_i         (rec_next),
      .scrub_tick_i      (scrub_tick_i),
      .ecc_o             (ecc_o[1])
  );

  assign init_done_o = sign_init_done && rec_init_done;

  assign rd_ecc_o.corrected     = (sign_rd_valid && (sign_corrected != '0))
                                || (rec_rd_valid && (rec_corrected != '0));
  assign rd_ecc_o.uncorrectable = (sign_rd_valid && (sign_uncorrectable != '0))
                                || (rec_rd_valid && (rec_uncorrectable != '0));

  // ==========================================================================
  // Q stage
  // ==========================================================================

  pbd_ldpc_rec_t                               rec_old;
  pbd_ldpc_app_t                               q_d;
  logic           [      LANES-1:0][APP_W-2:0] mag_d;

  logic                                        q_valid_q;
  pbd_ldpc_qctl_t                              q_ctl_q;
  logic           [     EDGE_W-1:0]            q_edge_q;
  logic           [LAYER_CNT_W-1:0]            q_layer_q;
  pbd_ldpc_app_t                               q_q;
  logic           [      LANES-1:0][APP_W-2:0] mag_q;
  logic           [      LANES-1:0]            old_q;

  assign rec_old = pbd_ldpc_rec_t'(rec_rdata);

  // The lane temporaries are block variables, written before they are read
  // in every lane, so they hold no state between lanes or cycles.
  always_comb begin : p_q_lanes
    logic        [ MAG_W-1:0] mag;
    logic signed [DIFF_W-1:0] message;
    logic signed [DIFF_W-1:0] diff;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mag = (rec_old[lane].pos == in_edge_i.pos) ? rec_old[lane].min2 : rec_old[lane].min1;
      if (in_edge_i.fresh || in_follow_i[lane]) begin
        message = '0;
      end else if (rec_old[lane].sign ^ sign_rdata[lane]) begin
        message = -DIFF_W'(mag);
      end else begin
        message = DIFF_W'(mag);
      end
      // An erased lane takes the previous message as its value
      if (in_erased_i[lane]) begin
        diff = message;
      end else begin
        diff = DIFF_W'(signed'(in_app_i[lane])) - message;
      end
      if (diff > APP_HIGH) begin
        diff = APP_HIGH;
      end else if (diff < APP_LOW) begin
        diff = APP_LOW;
      end
      q_d[lane]   = diff[APP_W-1:0];
      mag_d[lane] = diff[DIFF_W-1] ? (APP_W - 1)'(-diff) : diff[APP_W-2:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= 1'b0;
    end else if (kill_i) begin
      q_valid_q <= 1'b0;
    end else begin
      q_valid_q <= in_valid_i && (in_edge_i.mode == MODE_DECODE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      q_ctl_q.col       <= in_edge_i.col;
      q_ctl_q.back      <= in_back_i;
      q_ctl_q.pos       <= in_edge_i.pos;
      q_ctl_q.first     <= in_edge_i.first;
      q_ctl_q.last      <= in_edge_i.last;
      q_ctl_q.iter_last <= in_edge_i.iter_last;
      q_edge_q          <= in_edge_i.edge_addr;
      q_layer_q         <= in_edge_i.layer;
      q_q               <= q_d;
      mag_q             <= mag_d;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        old_q[lane] <= in_app_i[lane][APP_W-1];
      end
    end
  end

  // ==========================================================================
  // Minimum stage
  // ==========================================================================

  pbd_ldpc_rec_t acc_q;

  // Normalized magnitudes are compared directly. Because 0.75 x is monotonic,
  // the minimum of the normalized values is the normalized minimum.
  always_comb begin : p_min_lanes
    // The two fraction bits of 3x fall away in the normalization
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ NORM_W:0] triple;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MAG_W-1:0] norm;
    logic             sign;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      triple = (NORM_W + 1)'(mag_q[lane]) + ((NORM_W + 1)'(mag_q[lane]) << 1);
      norm   = (triple[NORM_W:2] > (NORM_W - 1)'(MAG_MAX)) ? MAG_MAX : triple[MAG_W+1:2];
      sign   = q_q[lane][APP_W-1];
      if (q_ctl_q.first) begin
        rec_next[lane].min1 = norm;
        rec_next[lane].min2 = MAG_MAX;
        rec_next[lane].pos  = q_ctl_q.pos;
        rec_next[lane].sign = sign;
      end else begin
        rec_next[lane]      = acc_q[lane];
        rec_next[lane].sign = acc_q[lane].sign ^ sign;
        if (norm < acc_q[lane].min1) begin
          rec_next[lane].min1 = norm;
          rec_next[lane].min2 = acc_q[lane].min1;
          rec_next[lane].pos  = q_ctl_q.pos;
        end else if (norm < acc_q[lane].min2) begin
          rec_next[lane].min2 = norm;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_valid_q) begin
      acc_q <= rec_next;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sign
    assign sign_wdata[lane] = q_q[lane][APP_W-1];
  end

  assign sign_wr     = q_valid_q;
  assign sign_waddr  = q_edge_q;
  assign rec_wr      = q_valid_q && q_ctl_q.last;
  assign rec_waddr   = q_layer_q;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign q_valid_o   = q_valid_q;
  assign q_ctl_o     = q_ctl_q;
  assign q_data_o    = q_q;
  assign q_old_o     = old_q;

  assign rec_valid_o = q_valid_q && q_ctl_q.last;
  assign rec_o       = rec_next;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(
      messages_ready,
      in_valid_i && (in_edge_i.mode == MODE_DECODE) && !in_edge_i.fresh |-> (sign_rd_valid && rec_rd_valid))
  `PBD_ASSERT(messages_unread_fresh, in_valid_i && in_edge_i.fresh |-> !sign_rd_valid)
  `PBD_ASSERT_KNOWN(q_valid_known, q_valid_o)

endmodule
