// ============================================================================
// pbd_track_anchor.sv : anchor phases and interpolation segments
// ============================================================================

`include "pbd_assert.svh"

module pbd_track_anchor
  import pbd_pkg::*;
  import pbd_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic pilots_i,

    input logic                       anchor_valid_i,
    input logic signed [        15:0] anchor_x_i,
    input logic signed [        15:0] anchor_y_i,
    input logic        [CENTRE_W-1:0] anchor_centre_i,

    output logic               par_valid_o,
    input  logic               par_ready_i,
    output logic [  SEG_W-1:0] par_seg_o,
    output logic [PHASE_W-1:0] par_base_o,
    output logic [SLOPE_W-1:0] par_acc_o,
    output logic [SLOPE_W-1:0] par_step_o,

    output logic idle_o
);

  // Offset from the anchor centre to the first symbol of its segment, in
  // half symbols: 17 behind the preamble block, 5 behind a pilot block
  localparam logic [4:0] OFFSET_PREAMBLE = 5'd17;
  localparam logic [4:0] OFFSET_PILOT = 5'd5;

  typedef struct packed {
    logic [SEG_W-1:0]   seg;
    logic [PHASE_W-1:0] base;
    logic [SLOPE_W-1:0] acc;
    logic [SLOPE_W-1:0] step;
  } param_t;

  // ==========================================================================
  // Block phase
  // ==========================================================================

  logic                angle_valid;
  logic                take;
  logic [        15:0] angle;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the block phase is used
  logic [        15:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                centre_valid;
  logic [CENTRE_W-1:0] centre;
  logic                centre_in_ready;
  logic [         1:0] centre_count;

  pbd_cordic_vec #(
      .W   (16),
      .ITER(14)
  ) u_vec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(anchor_valid_i),
      .x_i    (anchor_x_i),
      .y_i    (anchor_y_i),
      .valid_o(angle_valid),
      .mag_o  (magnitude),
      .angle_o(angle)
  );

  pbd_fifo #(
      .T    (logic [CENTRE_W-1:0]),
      .DEPTH(2)
  ) u_centre (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (anchor_valid_i),
      .in_ready_o (centre_in_ready),
      .in_data_i  (anchor_centre_i),
      .out_valid_o(centre_valid),
      .out_ready_i(take),
      .out_data_o (centre),
      .count_o    (centre_count)
  );

  // ==========================================================================
  // Chained phases
  // ==========================================================================

  // Anchors of a cleared slot still leave the CORDIC, so they are counted
  // out before the next slot's anchors are taken.
  logic        [         4:0] stale_q;
  logic        [         4:0] inflight_q;
  logic        [         4:0] inflight_d;
  logic                       have_prev_q;
  logic        [        15:0] prev_angle_q;
  logic        [CENTRE_W-1:0] prev_centre_q;
  logic        [   SEG_W-1:0] seg_q;
  logic        [         2:0] calc_valid_q;
  logic        [   SEG_W-1:0] calc_seg_q    [3];
  logic        [        15:0] calc_base_q   [3];
  logic signed [        15:0] delta_q;
  logic        [  DIST_W-1:0] dist_q;
  logic        [         4:0] offset_q      [2];
  logic signed [        33:0] slope_q;
  logic signed [ SLOPE_W-1:0] acc_q;
  logic signed [ SLOPE_W-1:0] step_q;
  logic                       push;
  logic                       par_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Flow control uses the ready output only
  logic        [         2:0] par_count;
  /* verilator lint_on UNUSEDSIGNAL */
  param_t                     par_in;
  param_t                     par_out;
  logic                       direct_q;
  logic        [CENTRE_W-1:0] dist_full;
  logic        [        16:0] recip;

  assign take       = angle_valid && (stale_q == '0) && !clear_i;
  assign inflight_d = inflight_q + 5'(anchor_valid_i) - 5'(angle_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end
  assign dist_full = centre - prev_centre_q;
  assign recip     = (dist_q == DIST_W'(1)) ? 17'h10000 : {1'b0, RECIP_TABLE[dist_q]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q      <= '0;
      have_prev_q  <= 1'b0;
      seg_q        <= '0;
      calc_valid_q <= '0;
      direct_q     <= 1'b0;
    end else if (clear_i) begin
      stale_q      <= inflight_d;
      have_prev_q  <= 1'b0;
      seg_q        <= '0;
      calc_valid_q <= '0;
      direct_q     <= 1'b0;
    end else begin
      if (angle_valid && (stale_q != '0)) begin
        stale_q <= stale_q - 1'b1;
      end
      calc_valid_q <= {calc_valid_q[1:0], take && have_prev_q && pilots_i};
      direct_q     <= take && !have_prev_q && !pilots_i;
      if (take) begin
        have_prev_q <= 1'b1;
      end
      if (take && have_prev_q && pilots_i) begin
        seg_q <= seg_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      prev_angle_q  <= angle;
      prev_centre_q <= centre;
    end

    calc_seg_q[0]  <= seg_q;
    calc_base_q[0] <= prev_angle_q;
    delta_q        <= $signed(angle - prev_angle_q);
    dist_q         <= DIST_W'(dist_full);
    offset_q[0]    <= (seg_q == '0) ? OFFSET_PREAMBLE : OFFSET_PILOT;

    calc_seg_q[1]  <= calc_seg_q[0];
    calc_base_q[1] <= calc_base_q[0];
    offset_q[1]    <= offset_q[0];
    slope_q        <= delta_q * $signed({1'b0, recip});

    calc_seg_q[2]  <= calc_seg_q[1];
    calc_base_q[2] <= calc_base_q[1];
    acc_q          <= SLOPE_W'(slope_q * $signed({1'b0, offset_q[1]}));
    step_q         <= SLOPE_W'(slope_q <<< 1);
  end

  // ==========================================================================
  // Segment queue
  // ==========================================================================

  always_comb begin
    push   = calc_valid_q[2] || direct_q;
    par_in = '{seg: calc_seg_q[2], base: calc_base_q[2], acc: acc_q, step: step_q};
    if (direct_q) begin
      par_in = '{seg: '0, base: prev_angle_q, acc: '0, step: '0};
    end
  end

  pbd_fifo #(
      .T    (param_t),
      .DEPTH(4)
  ) u_param (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push),
      .in_ready_o (par_in_ready),
      .in_data_i  (par_in),
      .out_valid_o(par_valid_o),
      .out_ready_i(par_ready_i),
      .out_data_o (par_out),
      .count_o    (par_count)
  );

  assign par_seg_o  = par_out.seg;
  assign par_base_o = par_out.base;
  assign par_acc_o  = par_out.acc;
  assign par_step_o = par_out.step;
  assign idle_o     = (centre_count == '0) && (calc_valid_q == '0) && !direct_q;

  `PBD_ASSERT(centre_present, take |-> centre_valid)
  `PBD_ASSERT(centre_no_overflow, anchor_valid_i |-> centre_in_ready)
  `PBD_ASSERT(param_no_overflow, push |-> par_in_ready)
  `PBD_ASSERT(anchor_distance,
              (take && have_prev_q && pilots_i) |-> (dist_full < CENTRE_W'(DIST_SIZE)))

endmodule
