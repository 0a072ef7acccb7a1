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
  // half symbols, as 2^shift + 1: 17 behind the preamble block, 5 behind a
  // pilot block
  localparam int unsigned OFFSET_SHIFT_PREAMBLE = 4;
  localparam int unsigned OFFSET_SHIFT_PILOT = 2;

  // The queue holds the slope, and the start offset and step are formed
  // from it at the output.
  typedef struct packed {
    logic [SEG_W-1:0]   seg;
    logic [PHASE_W-1:0] base;
    logic [SLOPE_W-1:0] slope;
    logic               preamble;
  } param_t;

  // ==========================================================================
  // Block phase
  // ==========================================================================

  // Anchors arrive at least 16 symbols apart and the CORDIC takes 15 cycles,
  // so one iteration per cycle keeps up without a queue in front. The
  // arithmetic is that of pbd_cordic_vec with 14 iterations, without the
  // magnitude.
  localparam int unsigned VEC_ITER = 14;
  localparam int unsigned VEC_FRAC = 4;
  localparam int unsigned VEC_W = 16 + 2 + VEC_FRAC;
  localparam int unsigned ANGLE_W = 16 + VEC_FRAC;

  typedef logic signed [ANGLE_W-1:0] vec_angle_t;
  typedef vec_angle_t [VEC_ITER-1:0] atan_table_t;

  function automatic atan_table_t build_atan_table();
    atan_table_t table_value;
    for (int i = 0; i < VEC_ITER; i++) begin
      table_value[i] = ANGLE_W'($rtoi(
          $atan(2.0 ** (-1.0 * i)) / 3.141592653589793 * (2.0 ** (15 + VEC_FRAC)) + 0.5));
    end
    return table_value;
  endfunction

  localparam atan_table_t ATAN = build_atan_table();

  // The start angle carries half an output LSB, so the final truncation rounds
  localparam vec_angle_t ANGLE_PI = vec_angle_t'(1) <<< (ANGLE_W - 1);
  localparam vec_angle_t ANGLE_HALF = vec_angle_t'(1) <<< (VEC_FRAC - 1);

  logic                       vec_start;
  logic                       vec_busy_q;
  logic        [         3:0] vec_step_q;
  logic signed [   VEC_W-1:0] vec_x_q;
  logic signed [   VEC_W-1:0] vec_y_q;
  vec_angle_t                 vec_z_q;
  logic        [CENTRE_W-1:0] vec_centre_q;
  logic signed [   VEC_W-1:0] x_wide;
  logic signed [   VEC_W-1:0] y_wide;
  logic signed [   VEC_W-1:0] x_shift;
  logic signed [   VEC_W-1:0] y_shift;
  logic                       angle_valid;
  logic                       take;
  logic        [        15:0] angle;
  logic        [CENTRE_W-1:0] centre;

  assign vec_start = anchor_valid_i && !clear_i;
  assign x_wide    = VEC_W'(anchor_x_i) <<< VEC_FRAC;
  assign y_wide    = VEC_W'(anchor_y_i) <<< VEC_FRAC;
  assign x_shift   = vec_x_q >>> vec_step_q;
  assign y_shift   = vec_y_q >>> vec_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_busy_q <= 1'b0;
      vec_step_q <= '0;
    end else if (clear_i) begin
      vec_busy_q <= 1'b0;
      vec_step_q <= '0;
    end else if (vec_start) begin
      vec_busy_q <= 1'b1;
      vec_step_q <= '0;
    end else if (vec_busy_q) begin
      vec_step_q <= vec_step_q + 1'b1;
      if (vec_step_q == 4'(VEC_ITER - 1)) begin
        vec_busy_q <= 1'b0;
      end
    end
  end

  // Half-plane fold, then micro-rotations toward the x axis
  always_ff @(posedge clk_i) begin
    if (vec_start) begin
      vec_centre_q <= anchor_centre_i;
      if (anchor_x_i[15]) begin
        vec_x_q <= -x_wide;
        vec_y_q <= -y_wide;
        vec_z_q <= ANGLE_PI + ANGLE_HALF;
      end else begin
        vec_x_q <= x_wide;
        vec_y_q <= y_wide;
        vec_z_q <= ANGLE_HALF;
      end
    end else if (vec_busy_q) begin
      if (vec_y_q[VEC_W-1]) begin
        vec_x_q <= vec_x_q - y_shift;
        vec_y_q <= vec_y_q + x_shift;
        vec_z_q <= vec_z_q - ATAN[vec_step_q];
      end else begin
        vec_x_q <= vec_x_q + y_shift;
        vec_y_q <= vec_y_q - x_shift;
        vec_z_q <= vec_z_q + ATAN[vec_step_q];
      end
    end
  end

  logic vec_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_done_q <= 1'b0;
    end else begin
      vec_done_q <= vec_busy_q && (vec_step_q == 4'(VEC_ITER - 1)) && !clear_i;
    end
  end

  assign angle_valid = vec_done_q;
  assign angle       = vec_z_q[ANGLE_W-1-:16];
  assign centre      = vec_centre_q;
  assign take        = angle_valid && !clear_i;

  // ==========================================================================
  // Chained phases
  // ==========================================================================

  logic                       have_prev_q;
  logic        [        15:0] prev_angle_q;
  logic        [CENTRE_W-1:0] prev_centre_q;
  logic        [   SEG_W-1:0] seg_q;
  logic        [         1:0] calc_valid_q;
  logic        [   SEG_W-1:0] calc_seg_q    [2];
  logic        [        15:0] calc_base_q   [2];
  logic signed [        15:0] delta_q;
  logic        [  DIST_W-1:0] dist_q;
  logic                       preamble_q    [2];
  logic signed [ SLOPE_W-1:0] slope_q;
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

  assign dist_full = centre - prev_centre_q;
  assign recip     = (dist_q == DIST_W'(1)) ? 17'h10000 : {1'b0, RECIP_TABLE[dist_q]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_prev_q  <= 1'b0;
      seg_q        <= '0;
      calc_valid_q <= '0;
      direct_q     <= 1'b0;
    end else if (clear_i) begin
      have_prev_q  <= 1'b0;
      seg_q        <= '0;
      calc_valid_q <= '0;
      direct_q     <= 1'b0;
    end else begin
      calc_valid_q <= {calc_valid_q[0], take && have_prev_q && pilots_i};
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
    preamble_q[0]  <= (seg_q == '0);

    calc_seg_q[1]  <= calc_seg_q[0];
    calc_base_q[1] <= calc_base_q[0];
    preamble_q[1]  <= preamble_q[0];
    slope_q        <= SLOPE_W'(delta_q * $signed({1'b0, recip}));
  end

  // ==========================================================================
  // Segment queue
  // ==========================================================================

  always_comb begin
    push   = calc_valid_q[1] || direct_q;
    par_in = '{
        seg: calc_seg_q[1],
        base: calc_base_q[1],
        slope: slope_q,
        preamble: preamble_q[1]
    };
    if (direct_q) begin
      par_in = '{seg: '0, base: prev_angle_q, slope: '0, preamble: 1'b0};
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
  assign par_acc_o  = (par_out.slope << (par_out.preamble ? OFFSET_SHIFT_PREAMBLE
                                                          : OFFSET_SHIFT_PILOT)) + par_out.slope;
  assign par_step_o = par_out.slope << 1;
  assign idle_o     = !vec_busy_q && !vec_done_q && (calc_valid_q == '0) && !direct_q;

  `PBD_ASSERT(anchor_spacing, anchor_valid_i |-> !vec_busy_q)
  `PBD_ASSERT(param_no_overflow, push |-> par_in_ready)
  `PBD_ASSERT(anchor_distance,
              (take && have_prev_q && pilots_i) |-> (dist_full < CENTRE_W'(DIST_SIZE)))

endmodule
