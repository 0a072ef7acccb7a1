// ============================================================================
// pbd_detect_cordic.sv : serial CORDIC magnitude and angle
// ============================================================================

`include "pbd_assert.svh"

// One micro-rotation per cycle. Tables, rounding and saturation follow
// pbd_cordic_vec with the same W and ITER, so both give the same result.
module pbd_detect_cordic #(
    parameter int unsigned W    = 16,
    parameter int unsigned ITER = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                start_i,
    input logic signed [W-1:0] x_i,
    input logic signed [W-1:0] y_i,

    output logic         done_o,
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
  localparam int unsigned ITER_W = $clog2(ITER);

  typedef logic signed [ZW-1:0] angle_t;

  // ==========================================================================
  // Constants
  // ==========================================================================

  function automatic logic signed [GAIN_W-1:0] scale_for(input int unsigned steps);
    real product;
    product = 1.0;
    for (int step = 0; step < steps; step++) begin
      product = product / $sqrt(1.0 + 2.0 ** (-2.0 * step));
    end
    return GAIN_W'($rtoi(product * (2.0 ** GAIN_FRAC) + 0.5));
  endfunction

  function automatic angle_t arctan_step(input int unsigned step);
    return ZW'(
        $rtoi($atan(2.0 ** (-1.0 * step)) / 3.141592653589793 * (2.0 ** (15 + ANG_FRAC_W)) + 0.5));
  endfunction

  localparam logic signed [GAIN_W-1:0] GAIN = scale_for(ITER);
  localparam angle_t ANGLE_PI = angle_t'(1) <<< (ZW - 1);
  localparam angle_t ANGLE_HALF = angle_t'(1) <<< (ANG_FRAC_W - 1);
  localparam logic [PROD_W-1:0] MAG_MAX = PROD_W'((2 ** W) - 1);

  angle_t arctan[ITER];

  for (genvar step = 0; step < ITER; step++) begin : g_arctan
    assign arctan[step] = arctan_step(step);
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  typedef enum logic [1:0] {
    CV_IDLE,
    CV_ROTATE,
    CV_GAIN,
    CV_ROUND
  } cordic_state_e;

  cordic_state_e              state_q;
  logic          [ITER_W-1:0] step_q;
  logic                       done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CV_IDLE;
      step_q  <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= (state_q == CV_ROUND);
      unique case (state_q)
        CV_IDLE: begin
          if (start_i) begin
            state_q <= CV_ROTATE;
            step_q  <= '0;
          end
        end
        CV_ROTATE: begin
          step_q <= step_q + ITER_W'(1);
          if (step_q == ITER_W'(ITER - 1)) begin
            state_q <= CV_GAIN;
          end
        end
        CV_GAIN: begin
          state_q <= CV_ROUND;
        end
        CV_ROUND: begin
          state_q <= CV_IDLE;
        end
        default: begin
          state_q <= CV_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Datapath
  // ==========================================================================

  logic signed [    IW-1:0] x_q;
  logic signed [    IW-1:0] y_q;
  angle_t                   z_q;
  logic signed [    IW-1:0] x_wide;
  logic signed [    IW-1:0] y_wide;
  logic signed [    IW-1:0] x_step;
  logic signed [    IW-1:0] y_step;
  logic signed [PROD_W-1:0] prod_q;
  logic        [PROD_W-1:0] mag_scaled;

  assign x_wide     = IW'(x_i) <<< FRAC_W;
  assign y_wide     = IW'(y_i) <<< FRAC_W;
  assign x_step     = x_q >>> step_q;
  assign y_step     = y_q >>> step_q;
  assign mag_scaled = PROD_W'(prod_q >>> (GAIN_FRAC + FRAC_W));

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      CV_IDLE: begin
        // Half-plane fold
        if (start_i) begin
          if (x_i[W-1]) begin
            x_q <= -x_wide;
            y_q <= -y_wide;
            z_q <= ANGLE_PI + ANGLE_HALF;
          end else begin
            x_q <= x_wide;
            y_q <= y_wide;
            z_q <= ANGLE_HALF;
          end
        end
      end
      CV_ROTATE: begin
        if (y_q[IW-1]) begin
          x_q <= x_q - y_step;
          y_q <= y_q + x_step;
          z_q <= z_q - arctan[step_q];
        end else begin
          x_q <= x_q + y_step;
          y_q <= y_q - x_step;
          z_q <= z_q + arctan[step_q];
        end
      end
      CV_GAIN: begin
        prod_q <= PROD_W'(x_q) * PROD_W'(GAIN);
      end
      CV_ROUND: begin
        if (prod_q[PROD_W-1]) begin
          mag_o <= '0;
        end else if (mag_scaled > MAG_MAX) begin
          mag_o <= '1;
        end else begin
          mag_o <= mag_scaled[W-1:0];
        end
        angle_o <= z_q[ZW-1-:16];
      end
      default: begin
      end
    endcase
  end

  assign done_o = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> state_q == CV_IDLE)
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
