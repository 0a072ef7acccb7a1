// ============================================================================
// pbd_cordic_iter.sv : iterative CORDIC, rotation or vectoring
// ============================================================================

`include "pbd_assert.svh"

module pbd_cordic_iter #(
    parameter int unsigned W    = 16,
    parameter int unsigned ITER = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                start_i,
    input  logic                vector_i,
    input  logic signed [W-1:0] x_i,
    input  logic signed [W-1:0] y_i,
    input  logic        [ 15:0] angle_i,
    output logic                ready_o,

    output logic                done_o,
    output logic signed [W-1:0] x_o,
    output logic signed [W-1:0] y_o,
    output logic        [W-1:0] mag_o,
    output logic        [ 15:0] angle_o
);

  // Guard bits and gain as in pbd_cordic_rot and pbd_cordic_vec, so that
  // both modes give the same bits as those pipelines
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned ANG_FRAC_W = 4;
  localparam int unsigned IW = W + 2 + FRAC_W;
  localparam int unsigned ZW = 16 + ANG_FRAC_W;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned GAIN_FRAC = GAIN_W - 2;
  localparam int unsigned PROD_W = IW + GAIN_W;
  localparam int unsigned STEP_W = $clog2(ITER + 1);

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
  localparam logic signed [GAIN_W-1:0] GAIN_NEG = -GAIN;
  localparam atan_table_t ATAN = atan_table();
  localparam angle_t ANGLE_PI = angle_t'(1) <<< (ZW - 1);
  localparam angle_t ANGLE_HALF = angle_t'(1) <<< (ANG_FRAC_W - 1);

  typedef enum logic [2:0] {
    CI_IDLE,
    CI_GAIN_X,
    CI_GAIN_Y,
    CI_LOAD,
    CI_ITERATE,
    CI_SCALE,
    CI_OUTPUT
  } cordic_state_e;

  cordic_state_e              state_q;
  logic                       vector_q;
  logic          [STEP_W-1:0] step_q;
  logic signed   [    IW-1:0] x_q;
  logic signed   [    IW-1:0] y_q;
  angle_t                     z_q;
  logic signed   [     W-1:0] in_x_q;
  logic signed   [     W-1:0] in_y_q;
  logic          [      15:0] in_angle_q;
  logic signed   [PROD_W-1:0] prod_q;
  logic signed   [     W-1:0] res_x_q;
  logic signed   [     W-1:0] res_y_q;
  logic                       done_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= CI_IDLE;
      vector_q <= 1'b0;
      step_q   <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        CI_IDLE: begin
          if (start_i) begin
            vector_q <= vector_i;
            state_q  <= vector_i ? CI_LOAD : CI_GAIN_X;
          end
        end
        CI_GAIN_X: state_q <= CI_GAIN_Y;
        CI_GAIN_Y: state_q <= CI_LOAD;
        CI_LOAD: begin
          step_q  <= '0;
          state_q <= CI_ITERATE;
        end
        CI_ITERATE: begin
          step_q <= step_q + STEP_W'(1);
          if (step_q == STEP_W'(ITER - 1)) begin
            state_q <= vector_q ? CI_SCALE : CI_OUTPUT;
          end
        end
        CI_SCALE:  state_q <= CI_OUTPUT;
        default: begin
          done_q  <= 1'b1;
          state_q <= CI_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Quadrant rotation and gain
  // ==========================================================================

  // The rotation splits its angle into a multiple of pi/2, applied by a swap
  // and the sign of the gain, and a residual in [-pi/4, pi/4). One multiplier
  // applies the gain to x, then to y, and at the end of a vectoring to the
  // magnitude.
  logic        [       1:0] quadrant;
  logic signed [      15:0] residual;
  logic signed [     W-1:0] sel_x;
  logic signed [     W-1:0] sel_y;
  logic signed [GAIN_W-1:0] gain_x;
  logic signed [GAIN_W-1:0] gain_y;
  logic signed [    IW-1:0] mul_a;
  logic signed [GAIN_W-1:0] mul_b;

  assign quadrant = in_angle_q[15:14] + 2'(in_angle_q[13]);
  assign residual = {{2{in_angle_q[13]}}, in_angle_q[13:0]};

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        sel_x  = in_x_q;
        sel_y  = in_y_q;
        gain_x = GAIN;
        gain_y = GAIN;
      end
      2'd1: begin
        sel_x  = in_y_q;
        sel_y  = in_x_q;
        gain_x = GAIN_NEG;
        gain_y = GAIN;
      end
      2'd2: begin
        sel_x  = in_x_q;
        sel_y  = in_y_q;
        gain_x = GAIN_NEG;
        gain_y = GAIN_NEG;
      end
      default: begin
        sel_x  = in_y_q;
        sel_y  = in_x_q;
        gain_x = GAIN;
        gain_y = GAIN_NEG;
      end
    endcase
  end

  always_comb begin
    unique case (state_q)
      CI_GAIN_X: begin
        mul_a = IW'(sel_x);
        mul_b = gain_x;
      end
      CI_GAIN_Y: begin
        mul_a = IW'(sel_y);
        mul_b = gain_y;
      end
      default: begin
        mul_a = x_q;
        mul_b = GAIN;
      end
    endcase
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================

  logic signed [IW-1:0] x_shift;
  logic signed [IW-1:0] y_shift;
  logic                 turn_up;

  assign x_shift = x_q >>> step_q;
  assign y_shift = y_q >>> step_q;

  // Rotation drives z to zero, vectoring drives y to zero
  assign turn_up = vector_q ? y_q[IW-1] : !z_q[ZW-1];

  always_ff @(posedge clk_i) begin
    if (state_q == CI_IDLE && start_i) begin
      in_x_q     <= x_i;
      in_y_q     <= y_i;
      in_angle_q <= angle_i;
    end
    if (state_q inside {CI_GAIN_X, CI_GAIN_Y, CI_SCALE}) begin
      prod_q <= mul_a * PROD_W'(mul_b);
    end

    unique case (state_q)
      CI_GAIN_Y: x_q <= IW'(prod_q >>> (GAIN_FRAC - FRAC_W));
      CI_LOAD: begin
        if (!vector_q) begin
          y_q <= IW'(prod_q >>> (GAIN_FRAC - FRAC_W));
          z_q <= angle_t'(residual) <<< ANG_FRAC_W;
        end else if (in_x_q[W-1]) begin
          x_q <= -(IW'(in_x_q) <<< FRAC_W);
          y_q <= -(IW'(in_y_q) <<< FRAC_W);
          z_q <= ANGLE_PI + ANGLE_HALF;
        end else begin
          x_q <= IW'(in_x_q) <<< FRAC_W;
          y_q <= IW'(in_y_q) <<< FRAC_W;
          z_q <= ANGLE_HALF;
        end
      end
      CI_ITERATE: begin
        if (turn_up) begin
          x_q <= x_q - y_shift;
          y_q <= y_q + x_shift;
          z_q <= z_q - ATAN[step_q];
        end else begin
          x_q <= x_q + y_shift;
          y_q <= y_q - x_shift;
          z_q <= z_q + ATAN[step_q];
        end
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Round, saturate and scale
  // ==========================================================================

  localparam logic signed [IW-1:0] HALF = IW'(1) <<< (FRAC_W - 1);
  localparam logic signed [IW-1:0] OUT_MAX = IW'((2 ** (W - 1)) - 1);
  localparam logic signed [IW-1:0] OUT_MIN = -IW'(2 ** (W - 1));
  localparam logic [PROD_W-1:0] MAG_MAX = PROD_W'((2 ** W) - 1);

  logic signed [    IW-1:0] round_x;
  logic signed [    IW-1:0] round_y;
  logic        [PROD_W-1:0] mag_scaled;

  assign round_x    = (x_q + HALF) >>> FRAC_W;
  assign round_y    = (y_q + HALF) >>> FRAC_W;
  assign mag_scaled = PROD_W'(prod_q >>> (GAIN_FRAC + FRAC_W));

  always_ff @(posedge clk_i) begin
    if (state_q == CI_OUTPUT) begin
      if (vector_q) begin
        if (prod_q[PROD_W-1]) begin
          res_x_q <= '0;
        end else if (mag_scaled > MAG_MAX) begin
          res_x_q <= '1;
        end else begin
          res_x_q <= mag_scaled[W-1:0];
        end
        res_y_q <= z_q[ZW-1-:16];
      end else begin
        if (round_x > OUT_MAX) begin
          res_x_q <= OUT_MAX[W-1:0];
        end else if (round_x < OUT_MIN) begin
          res_x_q <= OUT_MIN[W-1:0];
        end else begin
          res_x_q <= round_x[W-1:0];
        end
        if (round_y > OUT_MAX) begin
          res_y_q <= OUT_MAX[W-1:0];
        end else if (round_y < OUT_MIN) begin
          res_y_q <= OUT_MIN[W-1:0];
        end else begin
          res_y_q <= round_y[W-1:0];
        end
      end
    end
  end

  assign ready_o = (state_q == CI_IDLE);
  assign done_o  = done_q;
  assign x_o     = res_x_q;
  assign y_o     = res_y_q;
  assign mag_o   = res_x_q;
  assign angle_o = res_y_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_ready, start_i |-> ready_o)
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
