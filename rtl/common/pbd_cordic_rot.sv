// ============================================================================
// pbd_cordic_rot.sv : pipelined CORDIC rotation with unity gain
// ============================================================================

`include "pbd_assert.svh"

module pbd_cordic_rot #(
    parameter int unsigned W    = 16,
    parameter int unsigned ITER = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                valid_i,
    input logic signed [W-1:0] x_i,
    input logic signed [W-1:0] y_i,
    input logic        [ 15:0] angle_i,

    output logic                valid_o,
    output logic signed [W-1:0] x_o,
    output logic signed [W-1:0] y_o
);

  // Guard bits: FRAC_W below the sample LSB, ANG_FRAC_W below the angle LSB
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned ANG_FRAC_W = 4;
  localparam int unsigned IW = W + 2 + FRAC_W;
  localparam int unsigned ZW = 16 + ANG_FRAC_W;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned GAIN_FRAC = GAIN_W - 2;

  typedef logic signed [ZW-1:0] angle_t;
  typedef angle_t [ITER-1:0] atan_table_t;

  // Inverse CORDIC gain in Q1.16, pre-applied so the output has unity gain
  function automatic logic signed [GAIN_W-1:0] inverse_gain();
    real gain;
    gain = 1.0;
    for (int i = 0; i < ITER; i++) begin
      gain = gain / $sqrt(1.0 + 2.0 ** (-2.0 * i));
    end
    return GAIN_W'($rtoi(gain * (2.0 ** GAIN_FRAC) + 0.5));
  endfunction

  // atan(2^-i) with pi = 2^(15 + ANG_FRAC_W)
  function automatic atan_table_t atan_table();
    atan_table_t table_value;
    for (int i = 0; i < ITER; i++) begin
      table_value[i] = ZW
          '($rtoi($atan(2.0 ** (-1.0 * i)) / 3.141592653589793 * (2.0 ** (15 + ANG_FRAC_W)) + 0.5));
    end
    return table_value;
  endfunction

  localparam logic signed [GAIN_W-1:0] GAIN = inverse_gain();
  localparam logic signed [GAIN_W-1:0] GAIN_NEG = -GAIN;
  localparam atan_table_t ATAN = atan_table();

  // ==========================================================================
  // Quadrant rotation and gain
  // ==========================================================================

  // The angle is split into a multiple of pi/2, applied by swapping and
  // sign-selecting the gain constant, and a residual in [-pi/4, pi/4).
  logic        [         1:0] quadrant;
  logic signed [       W-1:0] sel_x;
  logic signed [       W-1:0] sel_y;
  logic signed [  GAIN_W-1:0] gain_x;
  logic signed [  GAIN_W-1:0] gain_y;
  logic signed [W+GAIN_W-1:0] prod_x;
  logic signed [W+GAIN_W-1:0] prod_y;
  logic signed [        15:0] residual;

  assign quadrant = angle_i[15:14] + 2'(angle_i[13]);
  assign residual = {{2{angle_i[13]}}, angle_i[13:0]};

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        sel_x  = x_i;
        sel_y  = y_i;
        gain_x = GAIN;
        gain_y = GAIN;
      end
      2'd1: begin
        sel_x  = y_i;
        sel_y  = x_i;
        gain_x = GAIN_NEG;
        gain_y = GAIN;
      end
      2'd2: begin
        sel_x  = x_i;
        sel_y  = y_i;
        gain_x = GAIN_NEG;
        gain_y = GAIN_NEG;
      end
      default: begin
        sel_x  = y_i;
        sel_y  = x_i;
        gain_x = GAIN;
        gain_y = GAIN_NEG;
      end
    endcase
  end

  assign prod_x = sel_x * gain_x;
  assign prod_y = sel_y * gain_y;

  // ==========================================================================
  // Micro-rotations
  // ==========================================================================

  logic                 valid_q[ITER+2];
  logic signed [IW-1:0] x_q    [ITER+1];
  logic signed [IW-1:0] y_q    [ITER+1];
  angle_t               z_q    [ITER+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < ITER + 2; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int s = 1; s < ITER + 2; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    x_q[0] <= IW'(prod_x >>> (GAIN_FRAC - FRAC_W));
    y_q[0] <= IW'(prod_y >>> (GAIN_FRAC - FRAC_W));
    z_q[0] <= angle_t'(residual) <<< ANG_FRAC_W;
  end

  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk_i) begin
      if (!z_q[i][ZW-1]) begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - ATAN[i];
      end else begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + ATAN[i];
      end
    end
  end

  // ==========================================================================
  // Round and saturate
  // ==========================================================================

  localparam logic signed [IW-1:0] HALF = IW'(1) <<< (FRAC_W - 1);
  localparam logic signed [IW-1:0] OUT_MAX = IW'((2 ** (W - 1)) - 1);
  localparam logic signed [IW-1:0] OUT_MIN = -IW'(2 ** (W - 1));

  logic signed [IW-1:0] round_x;
  logic signed [IW-1:0] round_y;

  assign round_x = (x_q[ITER] + HALF) >>> FRAC_W;
  assign round_y = (y_q[ITER] + HALF) >>> FRAC_W;

  always_ff @(posedge clk_i) begin
    if (round_x > OUT_MAX) begin
      x_o <= OUT_MAX[W-1:0];
    end else if (round_x < OUT_MIN) begin
      x_o <= OUT_MIN[W-1:0];
    end else begin
      x_o <= round_x[W-1:0];
    end
    if (round_y > OUT_MAX) begin
      y_o <= OUT_MAX[W-1:0];
    end else if (round_y < OUT_MIN) begin
      y_o <= OUT_MIN[W-1:0];
    end else begin
      y_o <= round_y[W-1:0];
    end
  end

  assign valid_o = valid_q[ITER+1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_KNOWN(valid_known, valid_o)

endmodule
