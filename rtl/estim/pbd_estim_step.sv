// ============================================================================
// pbd_estim_step.sv : on-time timing step from the pass sums
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_step
  import pbd_pkg::*;
#(
    localparam int unsigned CW       = 16,
    localparam int unsigned TAU_W    = 16,
    localparam int unsigned CORR_W   = 21,
    localparam int unsigned ENERGY_W = 60,
    localparam int unsigned C_ACC_W  = 28,
    localparam int unsigned D_ACC_W  = 44,
    localparam int unsigned E_ACC_W  = 48
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // The sums and the pass settings hold from start_i until done_o
    input logic                      start_i,
    input logic                      uw_i,
    input logic        [        1:0] set_i,
    input pbd_pre_e                  pre_i,
    input logic signed [  TAU_W-1:0] tau_i,
    input logic signed [C_ACC_W-1:0] c_re_i,
    input logic signed [C_ACC_W-1:0] c_im_i,
    input logic signed [D_ACC_W-1:0] d_re_i,
    input logic signed [D_ACC_W-1:0] d_im_i,
    input logic        [E_ACC_W-1:0] e_i,

    output logic                       done_o,
    output logic signed [   TAU_W-1:0] tau_o,
    output logic signed [        15:0] turn_o,
    output logic signed [  CORR_W-1:0] corr_re_o,
    output logic signed [  CORR_W-1:0] corr_im_o,
    output logic        [ENERGY_W-1:0] energy_o
);

  localparam int unsigned MU_W = 14;
  localparam int unsigned QUOT_W = 18;
  localparam int unsigned DIV_STEPS = QUOT_W;
  localparam int unsigned SPAN_W = 17;
  localparam logic signed [TAU_W-1:0] PRE_HOLD = TAU_W'(16384);
  localparam logic signed [TAU_W-1:0] UW_HOLD = TAU_W'(20480);

  typedef logic signed [CW-1:0] word_t;

  // ==========================================================================
  // Steps
  // ==========================================================================

  // The step is K Re(D C*) / |C|^2 samples. C and D are brought to 16 bits
  // by shifts sc and sd, the ratio of the reduced terms is divided out in
  // Q16, and K and 2^(sd - sc) are applied to it. The bias of the table at
  // mu is then taken off.
  localparam int unsigned NUM_W = 2 * CW + 1;
  localparam int unsigned REM_W = 2 * CW + 4;
  localparam int unsigned GAIN_W = 25;
  localparam logic [4:0] STEP_NORM = 5'd0;
  localparam logic [4:0] STEP_MUL = 5'd1;
  localparam logic [4:0] STEP_SUM = 5'd2;
  localparam logic [4:0] STEP_MAG = 5'd3;
  localparam logic [4:0] STEP_DIV_LOAD = 5'd4;
  localparam logic [4:0] STEP_DIV_LAST = STEP_DIV_LOAD + 5'(DIV_STEPS);
  localparam logic [4:0] STEP_SIGN = STEP_DIV_LAST + 5'd1;
  localparam logic [4:0] STEP_SCALE = STEP_SIGN + 5'd1;
  localparam logic [4:0] STEP_SHIFT = STEP_SCALE + 5'd1;
  localparam logic [4:0] STEP_MOVE = STEP_SHIFT + 5'd1;
  localparam logic [4:0] STEP_BIAS = STEP_MOVE + 5'd1;
  localparam logic [4:0] STEP_HOLD = STEP_BIAS + 5'd1;
  localparam logic [4:0] STEP_SPAN = STEP_HOLD + 5'd1;
  localparam logic [4:0] STEP_TURN = STEP_SPAN + 5'd1;
  localparam logic [4:0] STEP_END = STEP_TURN + 5'd1;

  logic       busy_q;
  logic [4:0] step_q;
  logic       step_done;

  assign step_done = busy_q && (step_q == STEP_END);
  assign done_o    = step_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      step_q <= step_q + 5'd1;
      if (step_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Table entries and magnitudes
  // ==========================================================================

  logic signed [15:0] bias_low;
  logic signed [15:0] bias_high;
  logic signed [15:0] turn_low;
  logic signed [15:0] turn_high;
  logic        [23:0] gain;
  logic        [ 5:0] bias_index;

  assign bias_index = 6'(tau_i[MU_W-1:MU_W-5]);

  pbd_estim_slope u_slope (
      .set_i      (set_i),
      .uw_i       (uw_i),
      .pre_i      (pre_i),
      .index_i    (bias_index),
      .bias_low_o (bias_low),
      .bias_high_o(bias_high),
      .turn_low_o (turn_low),
      .turn_high_o(turn_high),
      .gain_o     (gain),
      /* verilator lint_off PINCONNECTEMPTY */
      .on_o       (),
      .mid_o      (),
      .mid_used_o ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  function automatic logic [5:0] top_bit(input logic [D_ACC_W-1:0] value);
    logic [5:0] index;
    index = '0;
    for (int b = 0; b < D_ACC_W; b++) begin
      if (value[b]) begin
        index = 6'(b);
      end
    end
    return index;
  endfunction

  function automatic logic [D_ACC_W-1:0] magnitude(input logic signed [D_ACC_W-1:0] value);
    return value[D_ACC_W-1] ? D_ACC_W'(-value) : D_ACC_W'(value);
  endfunction

  // The table entries, E with its count and the magnitudes are taken with
  // the start, ahead of the shifts and products that use them. E is
  // registered because its product would otherwise start at a port of the
  // part.
  logic        [   MU_W-6:0] mu_low_q;
  logic signed [       15:0] bias_low_q;
  logic signed [       15:0] bias_high_q;
  logic signed [       15:0] turn_low_q;
  logic signed [       15:0] turn_high_q;
  logic signed [ SPAN_W-1:0] bias_span_q;
  logic signed [ SPAN_W-1:0] turn_span_q;
  logic        [       23:0] gain_q;
  logic        [        7:0] twice_count;
  logic        [        7:0] twice_count_q;
  logic        [E_ACC_W-1:0] e_q;
  logic        [D_ACC_W-1:0] c_or_q;
  logic        [D_ACC_W-1:0] d_or_q;

  assign twice_count = uw_i ? 8'(2 * (UW_LEN - 1)) : 8'(64 * (int'(pre_i) + 1) - 4);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      mu_low_q      <= tau_i[MU_W-6:0];
      bias_low_q    <= bias_low;
      bias_high_q   <= bias_high;
      turn_low_q    <= turn_low;
      turn_high_q   <= turn_high;
      gain_q        <= gain;
      twice_count_q <= twice_count;
      e_q           <= e_i;
      c_or_q        <= magnitude(D_ACC_W'(c_re_i)) | magnitude(D_ACC_W'(c_im_i));
      d_or_q        <= magnitude(d_re_i) | magnitude(d_im_i);
    end
    if (busy_q && step_q == STEP_NORM) begin
      bias_span_q <= SPAN_W'(bias_high_q) - SPAN_W'(bias_low_q);
      turn_span_q <= SPAN_W'(turn_high_q) - SPAN_W'(turn_low_q);
    end
  end

  // ==========================================================================
  // Ratio, gain and bias
  // ==========================================================================

  logic        [            5:0] c_top;
  logic        [            5:0] d_top;
  logic        [            5:0] c_shift;
  logic        [            5:0] d_shift;
  logic        [            5:0] scale_q;
  word_t                         cn_re_q;
  word_t                         cn_im_q;
  word_t                         dn_re_q;
  word_t                         dn_im_q;
  logic signed [       2*CW-1:0] num_prod_q   [2];
  logic        [       2*CW-1:0] den_prod_q   [2];
  logic signed [      NUM_W-1:0] num_q;
  logic        [      NUM_W-1:0] den_q;
  logic                          neg_q;
  logic        [      NUM_W-1:0] num_mag_q;
  logic        [      REM_W-1:0] rem_q;
  logic        [      REM_W-1:0] den4;
  logic        [        REM_W:0] rem_shift;
  logic        [      REM_W+1:0] rem_diff;
  logic                          div_bit;
  logic        [     QUOT_W-1:0] quot_q;
  logic                          quot_sat_q;
  logic signed [       QUOT_W:0] ratio_q;
  logic signed [QUOT_W+GAIN_W:0] move_prod_q;
  logic signed [           24:0] bias_prod_q;
  logic signed [      TAU_W+1:0] move_q;
  logic signed [      TAU_W+1:0] bias_q;
  logic signed [      TAU_W+1:0] moved_q;
  logic signed [      TAU_W+1:0] fine_q;
  logic signed [      TAU_W-1:0] held_q;
  logic signed [      TAU_W-1:0] hold;
  logic signed [      TAU_W-1:0] hold_neg;
  logic signed [           24:0] slope_prod_q;
  logic signed [           16:0] slope_q;
  logic signed [        TAU_W:0] span_q;
  logic signed [           33:0] turn_prod_q;

  assign c_top     = top_bit(c_or_q);
  assign d_top     = top_bit(d_or_q);
  assign c_shift   = (c_top > 6'd14) ? c_top - 6'd14 : '0;
  assign d_shift   = (d_top > 6'd14) ? d_top - 6'd14 : '0;

  // |num| / den stays below 4 for the reduced C and D, so the division
  // compares against 4 den and its quotient is |num| 2^16 / den
  assign den4      = REM_W'(den_q) << 2;
  assign rem_shift = {rem_q, 1'b0};
  assign rem_diff  = {1'b0, rem_shift} - (REM_W + 2)'(den4);
  assign div_bit   = !rem_diff[REM_W+1];

  assign hold      = uw_i ? UW_HOLD : PRE_HOLD;
  assign hold_neg  = uw_i ? -UW_HOLD : -PRE_HOLD;

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      unique case (step_q)
        // the shift brings the Q16 ratio times the Q30 gain to Q14
        STEP_NORM: begin
          scale_q <= 6'd32 + c_shift - d_shift;
          cn_re_q <= word_t'(D_ACC_W'(c_re_i) >>> c_shift);
          cn_im_q <= word_t'(D_ACC_W'(c_im_i) >>> c_shift);
          dn_re_q <= word_t'(d_re_i >>> d_shift);
          dn_im_q <= word_t'(d_im_i >>> d_shift);
        end
        STEP_MUL: begin
          num_prod_q[0] <= (2 * CW)'(dn_re_q) * (2 * CW)'(cn_re_q);
          num_prod_q[1] <= (2 * CW)'(dn_im_q) * (2 * CW)'(cn_im_q);
          den_prod_q[0] <= $unsigned((2 * CW)'(cn_re_q) * (2 * CW)'(cn_re_q));
          den_prod_q[1] <= $unsigned((2 * CW)'(cn_im_q) * (2 * CW)'(cn_im_q));
        end
        STEP_SUM: begin
          num_q <= NUM_W'(num_prod_q[0]) + NUM_W'(num_prod_q[1]);
          den_q <= NUM_W'(den_prod_q[0]) + NUM_W'(den_prod_q[1]);
        end
        STEP_MAG: begin
          neg_q     <= num_q[NUM_W-1];
          num_mag_q <= num_q[NUM_W-1] ? NUM_W'(-num_q) : NUM_W'(num_q);
        end
        STEP_DIV_LOAD: begin
          rem_q      <= REM_W'(num_mag_q);
          quot_q     <= '0;
          quot_sat_q <= (REM_W'(num_mag_q) >= den4) || (den_q == '0);
        end
        STEP_SIGN: begin
          if (quot_sat_q) begin
            ratio_q <= '0;
          end else begin
            ratio_q <= neg_q ? -(QUOT_W + 1)'(quot_q) : (QUOT_W + 1)'(quot_q);
          end
        end
        STEP_SCALE: begin
          move_prod_q <= (QUOT_W + GAIN_W + 1)'(ratio_q) * (QUOT_W + GAIN_W + 1)'(signed'({1'b0, gain_q}));
          bias_prod_q <= 25'(bias_span_q) * 25'(signed'({1'b0, mu_low_q}));
          slope_prod_q <= 25'(turn_span_q) * 25'(signed'({1'b0, mu_low_q}));
        end
        STEP_SHIFT: begin
          move_q  <= (TAU_W + 2)'(move_prod_q >>> scale_q);
          bias_q  <= (TAU_W + 2)'(bias_low_q) + (TAU_W + 2)'(bias_prod_q >>> (MU_W - 5));
          slope_q <= 17'(turn_low_q) + 17'(slope_prod_q >>> (MU_W - 5));
        end
        STEP_MOVE: begin
          moved_q <= (TAU_W + 2)'(tau_i) - move_q;
        end
        STEP_BIAS: begin
          fine_q <= moved_q - bias_q;
        end
        STEP_HOLD: begin
          if (fine_q > (TAU_W + 2)'(hold)) begin
            held_q <= hold;
          end else if (fine_q < (TAU_W + 2)'(hold_neg)) begin
            held_q <= hold_neg;
          end else begin
            held_q <= TAU_W'(fine_q);
          end
        end
        STEP_SPAN: begin
          span_q <= (TAU_W + 1)'(held_q) - (TAU_W + 1)'(tau_i);
        end
        STEP_TURN: begin
          turn_prod_q <= 34'(span_q) * 34'(slope_q);
        end
        default: begin
        end
      endcase

      // restoring division, one quotient bit a step
      if (step_q > STEP_DIV_LOAD && step_q <= STEP_DIV_LAST) begin
        rem_q  <= div_bit ? rem_diff[REM_W-1:0] : rem_shift[REM_W-1:0];
        quot_q <= {quot_q[QUOT_W-2:0], div_bit};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_done) begin
      tau_o  <= held_q;
      turn_o <= 16'(turn_prod_q >>> 16);
    end
  end

  // ==========================================================================
  // Unique-word phase and postamble gate energy
  // ==========================================================================

  // C brought to 21 bits for its angle, and E times twice the on-time count
  logic [4:0] corr_shift;

  assign corr_shift = (c_top > 6'd19) ? 5'(c_top - 6'd19) : '0;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == STEP_NORM) begin
      corr_re_o <= CORR_W'(c_re_i >>> corr_shift);
      corr_im_o <= CORR_W'(c_im_i >>> corr_shift);
      energy_o  <= ENERGY_W'((E_ACC_W + 8)'(e_q) * (E_ACC_W + 8)'(twice_count_q));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> !busy_q)
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
