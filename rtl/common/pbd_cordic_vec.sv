// ============================================================================
// pbd_cordic_vec.sv : pipelined CORDIC magnitude and angle
// ============================================================================

`include "pbd_assert.svh"

module pbd_cordic_vec #(
    parameter int unsigned W    = 16,
    parameter int unsigned ITER = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                valid_i,
    input logic signed [W-1:0] x_i,
    input logic signed [W-1:0] y_i,

    output logic         valid_o,
    output logic [W-1:0] mag_o,
    output logic [ 15:0] angle_o
);

  localparam int unsigned FRAC_W = 4;
  localparam int unsigned ANG_FRAC_W = 4;
  localparam int unsigned IW = W + 2 + FRAC_W;
  localparam int unsigned ZW = 16 + ANG_FRAC_W;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned GAIN_FRAC = GAIN_W - 2;
  localparam int unsigned PROD_W = IW + GAIN_W;

  typedef logic signed [ZW-1:0] angle_t;
  typedef angle_t [ITER-1:0] atan_table_t;

  function automatic logic signed [GAIN_W-1:0] inverse_gain();
    real gain;
    gain = 1.0;
    for (int i = 0; i < ITER; i++) begin
      gain = gain / $sqrt(1.0 + 2.0 ** (-2.0 * i));
    end
    return GAIN_W'($rtoi(gain * (2.0 ** GAIN_FRAC) + 0.5));
  endfunction

  function automatic atan_table_t atan_table();
    atan_table_t table_value;
    for (int i = 0; i < ITER; i++) begin
      table_value[i] = ZW
          '($rtoi($atan(2.0 ** (-1.0 * i)) / 3.141592653589793 * (2.0 ** (15 + ANG_FRAC_W)) + 0.5));
    end
    return table_value;
  endfunction

  localparam logic signed [GAIN_W-1:0] GAIN = inverse_gain();
  localparam atan_table_t ATAN = atan_table();

  // Start angle carries half an output LSB, so the final truncation rounds
  localparam angle_t ANGLE_PI = angle_t'(1) <<< (ZW - 1);
  localparam angle_t ANGLE_HALF = angle_t'(1) <<< (ANG_FRAC_W - 1);

  // ==========================================================================
  // Half-plane fold
  // ==========================================================================

  logic                 valid_q[ITER+2];
  logic signed [IW-1:0] x_q    [ITER+1];
  logic signed [IW-1:0] y_q    [ITER+1];
  angle_t               z_q    [ITER+1];
  logic signed [IW-1:0] x_wide;
  logic signed [IW-1:0] y_wide;

  assign x_wide = IW'(x_i) <<< FRAC_W;
  assign y_wide = IW'(y_i) <<< FRAC_W;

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
    if (x_i[W-1]) begin
      x_q[0] <= -x_wide;
      y_q[0] <= -y_wide;
      z_q[0] <= ANGLE_PI + ANGLE_HALF;
    end else begin
      x_q[0] <= x_wide;
      y_q[0] <= y_wide;
      z_q[0] <= ANGLE_HALF;
    end
  end

  // ==========================================================================
  // Micro-rotations toward the x axis
  // ==========================================================================

  for (genvar i = 0; i < ITER; i++) begin : g_iter
    always_ff @(posedge clk_i) begin
      if (y_q[i][IW-1]) begin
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
  // Gain and output
  // ==========================================================================

  localparam logic [PROD_W-1:0] MAG_MAX = PROD_W'((2 ** W) - 1);

  logic signed [PROD_W-1:0] mag_prod;
  logic        [PROD_W-1:0] mag_scaled;

  assign mag_prod   = PROD_W'(x_q[ITER]) * PROD_W'(GAIN);
  assign mag_scaled = PROD_W'(mag_prod >>> (GAIN_FRAC + FRAC_W));

  always_ff @(posedge clk_i) begin
    if (mag_prod[PROD_W-1]) begin
      mag_o <= '0;
    end else if (mag_scaled > MAG_MAX) begin
      mag_o <= '1;
    end else begin
      mag_o <= mag_scaled[W-1:0];
    end
    angle_o <= z_q[ITER][ZW-1-:16];
  end

  assign valid_o = valid_q[ITER+1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_KNOWN(valid_known, valid_o)

endmodule
