// ============================================================================
// pbd_estim_interp_rot.sv : CORDIC derotation folded over four cycles
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_interp_rot #(
    localparam int unsigned W    = 16,
    localparam int unsigned ITER = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [  1:0] phase_i,
    input logic signed [W-1:0] x_i,
    input logic signed [W-1:0] y_i,
    input logic        [ 15:0] angle_i,

    output logic signed [W-1:0] x_o,
    output logic signed [W-1:0] y_o
);

  localparam int unsigned STAGES = 4;
  localparam int unsigned STEPS = 4;
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned ANG_FRAC_W = 4;
  localparam int unsigned IW = W + 2 + FRAC_W;
  localparam int unsigned ZW = 16 + ANG_FRAC_W;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned GAIN_FRAC = GAIN_W - 2;

  // Frame phases: gain products of x and y, then the first micro-rotation
  // of every stage
  localparam logic [1:0] PH_GAIN_X = 2'd3;
  localparam logic [1:0] PH_GAIN_Y = 2'd0;
  localparam logic [1:0] PH_LOAD = 2'd1;

  typedef logic signed [IW-1:0] word_t;
  typedef logic signed [ZW-1:0] angle_t;

  localparam real PI = 3.141592653589793;

  // Inverse gain of the ITER micro-rotations in Q1.16, pre-applied so that
  // the output has unity gain, and atan(2^-i) with pi = 2^(15 + ANG_FRAC_W)
  function automatic real inverse_gain(int count);
    return (count == 0) ? 1.0 : inverse_gain(count - 1) / $sqrt(1.0 + 4.0 ** (1 - count));
  endfunction

  function automatic angle_t atan_step(int i);
    return (i < ITER) ? ZW'($rtoi($atan(2.0 ** (-i)) / PI * (2.0 ** (15 + ANG_FRAC_W)) + 0.5)) : '0;
  endfunction

  localparam logic signed [GAIN_W-1:0] GAIN = GAIN_W'($rtoi(
      inverse_gain(ITER) * 2.0 ** GAIN_FRAC + 0.5
  ));
  localparam logic signed [GAIN_W-1:0] GAIN_NEG = -GAIN;

  // ==========================================================================
  // Quadrant rotation and gain
  // ==========================================================================

  // A multiple of pi/2 is applied by swapping and sign-selecting the gain
  // constant, which leaves a residual in [-pi/4, pi/4). One multiplier takes
  // x in PH_GAIN_X and y in PH_GAIN_Y.
  logic        [         1:0] quadrant;
  logic signed [       W-1:0] sel_x;
  logic signed [       W-1:0] sel_y;
  logic signed [  GAIN_W-1:0] gain_x;
  logic signed [  GAIN_W-1:0] gain_y;
  logic signed [       W-1:0] mul_a;
  logic signed [  GAIN_W-1:0] mul_b;
  logic signed [W+GAIN_W-1:0] product;
  angle_t                     residual;
  word_t                      gain_x_q;
  word_t                      gain_y_q;

  assign quadrant = angle_i[15:14] + 2'(angle_i[13]);
  assign residual = angle_t'($signed({{2{angle_i[13]}}, angle_i[13:0]})) <<< ANG_FRAC_W;

  assign sel_x = quadrant[0] ? y_i : x_i;
  assign sel_y = quadrant[0] ? x_i : y_i;
  assign gain_x = (quadrant[0] ^ quadrant[1]) ? GAIN_NEG : GAIN;
  assign gain_y = quadrant[1] ? GAIN_NEG : GAIN;

  assign mul_a = (phase_i == PH_GAIN_X) ? sel_x : sel_y;
  assign mul_b = (phase_i == PH_GAIN_X) ? gain_x : gain_y;
  assign product = mul_a * mul_b;

  always_ff @(posedge clk_i) begin
    if (phase_i == PH_GAIN_X) begin
      gain_x_q <= IW'(product >>> (GAIN_FRAC - FRAC_W));
    end
    if (phase_i == PH_GAIN_Y) begin
      gain_y_q <= IW'(product >>> (GAIN_FRAC - FRAC_W));
    end
  end

  // ==========================================================================
  // Micro-rotations
  // ==========================================================================

  // Stage s runs rotations 4 s to 4 s + 3 in the four cycles from PH_LOAD,
  // the first on the output of the stage before
  logic   [1:0] step;
  word_t        x_q  [STAGES];
  word_t        y_q  [STAGES];
  angle_t       z_q  [STAGES];

  assign step = phase_i - PH_LOAD;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam angle_t [STEPS-1:0] ATAN = {
      atan_step(STEPS * s + 3),
      atan_step(STEPS * s + 2),
      atan_step(STEPS * s + 1),
      atan_step(STEPS * s)
    };

    word_t  x_in;
    word_t  y_in;
    angle_t z_in;
    word_t  x_src;
    word_t  y_src;
    angle_t z_src;
    word_t  x_shift;
    word_t  y_shift;
    angle_t atan;
    logic   active;

    if (s == 0) begin : g_first
      assign x_in = gain_x_q;
      assign y_in = gain_y_q;
      assign z_in = residual;
    end else begin : g_next
      assign x_in = x_q[s-1];
      assign y_in = y_q[s-1];
      assign z_in = z_q[s-1];
    end

    assign x_src   = (phase_i == PH_LOAD) ? x_in : x_q[s];
    assign y_src   = (phase_i == PH_LOAD) ? y_in : y_q[s];
    assign z_src   = (phase_i == PH_LOAD) ? z_in : z_q[s];
    assign x_shift = (x_src >>> (STEPS * s)) >>> step;
    assign y_shift = (y_src >>> (STEPS * s)) >>> step;
    assign atan    = ATAN[step];
    assign active  = (STEPS * s + int'(step)) < ITER;

    always_ff @(posedge clk_i) begin
      if (active) begin
        if (!z_src[ZW-1]) begin
          x_q[s] <= x_src - y_shift;
          y_q[s] <= y_src + x_shift;
          z_q[s] <= z_src - atan;
        end else begin
          x_q[s] <= x_src + y_shift;
          y_q[s] <= y_src - x_shift;
          z_q[s] <= z_src + atan;
        end
      end
    end
  end

  // ==========================================================================
  // Round and saturate
  // ==========================================================================

  // The last stage holds its result for the two cycles before PH_LOAD, and
  // the output queue takes it in the first
  localparam word_t HALF = IW'(1) <<< (FRAC_W - 1);
  localparam word_t OUT_MAX = IW'((2 ** (W - 1)) - 1);
  localparam word_t OUT_MIN = -IW'(2 ** (W - 1));

  function automatic logic signed [W-1:0] round_word(word_t value);
    word_t rounded;
    rounded = (value + HALF) >>> FRAC_W;
    return (rounded > OUT_MAX) ? OUT_MAX[W-1:0] : ((rounded < OUT_MIN) ? OUT_MIN[W-1:0] : rounded[W-1:0]);
  endfunction

  assign x_o = round_word(x_q[STAGES-1]);
  assign y_o = round_word(y_q[STAGES-1]);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_KNOWN(phase_known, phase_i)

endmodule
