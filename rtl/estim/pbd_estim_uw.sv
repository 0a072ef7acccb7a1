// ============================================================================
// pbd_estim_uw.sv : unique-word gate and frequency correction
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_uw
  import pbd_pkg::*;
#(
    localparam int unsigned FREQ_W   = 24,
    localparam int unsigned CORR_W   = 21,
    localparam int unsigned ENERGY_W = 60,
    localparam int unsigned DELTA_W  = 18,
    localparam int unsigned MUL_A_W  = 27,
    localparam int unsigned MUL_B_W  = 24,
    localparam int unsigned MUL_W    = MUL_A_W + MUL_B_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  clear_i,
    input pbd_pre_e              pre_i,
    input logic     [NSYM_W-1:0] nsym_i,

    input  logic                       gate_start_i,
    input  logic signed [  CORR_W-1:0] sum_re_i,
    input  logic signed [  CORR_W-1:0] sum_im_i,
    input  logic        [         4:0] shift_i,
    input  logic        [ENERGY_W-1:0] energy_i,
    output logic                       gate_done_o,
    output logic                       refine_o,

    input  logic                      fix_start_i,
    input  logic signed [ FREQ_W-1:0] freq_i,
    input  logic        [       15:0] uw_angle_i,
    input  logic        [       15:0] base_angle_i,
    input  logic signed [        1:0] uw_offset_i,
    input  logic signed [DELTA_W-1:0] delta_i,
    output logic                      fix_done_o,
    output logic signed [ FREQ_W-1:0] dfreq_o,
    output logic signed [       15:0] back_o,
    output logic signed [       15:0] drift_o,

    output logic signed [MUL_A_W-1:0] mul_a_o,
    output logic signed [MUL_B_W-1:0] mul_b_o,
    input  logic signed [  MUL_W-1:0] mul_i
);

  typedef enum logic [1:0] {
    UW_IDLE,
    UW_GATE,
    UW_FIX
  } uw_state_e;

  localparam int unsigned DRIFT_MAX = 511;
  localparam int unsigned RATIO_BITS = 16;
  localparam int unsigned RATIO_W = RATIO_BITS + 1;
  localparam logic [RATIO_W-1:0] RATIO_ONE = RATIO_W'(1 << RATIO_BITS);
  localparam int unsigned QUOTIENT_BITS = 24;

  // ==========================================================================
  // Step schedules
  // ==========================================================================

  // Postamble gate
  localparam int unsigned GATE_RE_REQ = 0;
  localparam int unsigned GATE_IM_REQ = GATE_RE_REQ + 1;
  localparam int unsigned GATE_DSQ_REQ = GATE_IM_REQ + 1;
  localparam int unsigned GATE_RE_READ = GATE_RE_REQ + MUL_LATENCY;
  localparam int unsigned GATE_IM_READ = GATE_IM_REQ + MUL_LATENCY;
  localparam int unsigned GATE_DSQ_READ = GATE_DSQ_REQ + MUL_LATENCY;
  localparam int unsigned GATE_POWER = GATE_IM_READ + 1;
  localparam int unsigned GATE_SCALE = GATE_POWER + 1;
  localparam int unsigned GATE_HOLD = GATE_DSQ_READ + 1;
  localparam int unsigned GATE_NORM = GATE_SCALE + 1;
  localparam int unsigned GATE_DIV_FIRST = GATE_NORM + 1;
  localparam int unsigned GATE_DIV_LAST = GATE_DIV_FIRST + RATIO_BITS - 1;
  localparam int unsigned GATE_CLAMP = GATE_DIV_LAST + 1;
  localparam int unsigned GATE_SIGNAL_REQ = GATE_CLAMP + 1;
  localparam int unsigned GATE_REST = GATE_CLAMP + 1;
  localparam int unsigned GATE_NOISE_REQ = GATE_REST + 1;
  localparam int unsigned GATE_SIGNAL_READ = GATE_SIGNAL_REQ + MUL_LATENCY;
  localparam int unsigned GATE_NOISE_READ = GATE_NOISE_REQ + MUL_LATENCY;
  localparam int unsigned GATE_NOISE_SCALE = GATE_NOISE_READ + 1;
  localparam int unsigned GATE_DONE = GATE_NOISE_SCALE + 1;

  // Unique-word refinement
  localparam int unsigned FIX_SPAN_REQ = 0;
  localparam int unsigned FIX_SPAN_READ = FIX_SPAN_REQ + MUL_LATENCY;
  localparam int unsigned FIX_SIGN = FIX_SPAN_READ + 1;
  localparam int unsigned FIX_DIV_FIRST = FIX_SIGN + 1;
  localparam int unsigned FIX_DIV_LAST = FIX_DIV_FIRST + QUOTIENT_BITS - 1;
  localparam int unsigned FIX_QUOTIENT = FIX_DIV_LAST + 1;
  localparam int unsigned FIX_BACK_REQ = FIX_QUOTIENT + 1;
  localparam int unsigned FIX_DRIFT = FIX_QUOTIENT + 1;
  localparam int unsigned FIX_BACK_READ = FIX_BACK_REQ + MUL_LATENCY;
  localparam int unsigned FIX_DONE = FIX_BACK_READ + 1;

  uw_state_e state_q;
  logic [5:0] step_q;
  int unsigned step;

  logic signed [FREQ_W-1:0] uw_dfreq_q;
  logic signed [FREQ_W+8:0] uw_back_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic gate_step_done;
  logic fix_step_done;

  assign step = 32'(step_q);

  assign gate_step_done = (state_q == UW_GATE) && (step == GATE_DONE);
  assign fix_step_done = (state_q == UW_FIX) && (step == FIX_DONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UW_IDLE;
      step_q  <= '0;
    end else if (clear_i) begin
      state_q <= UW_IDLE;
      step_q  <= '0;
    end else begin
      step_q <= step_q + 6'd1;
      unique case (state_q)
        UW_IDLE: begin
          step_q <= '0;
          if (gate_start_i) begin
            state_q <= UW_GATE;
          end else if (fix_start_i) begin
            state_q <= UW_FIX;
          end
        end
        default: begin
          if (gate_step_done || fix_step_done) begin
            state_q <= UW_IDLE;
          end
        end
      endcase
    end
  end

  assign gate_done_o = gate_step_done;
  assign fix_done_o  = fix_step_done;

  // ==========================================================================
  // Postamble gate: signal fraction r = |C|^2 / (2 L E)
  // ==========================================================================

  // C and E come from the L on-time preamble points of pbd_estim_pass, C
  // turned back block by block by the refined frequency, and energy_i holds
  // 2 L E. The preamble Es/N0 r / (1 - r), held at 100 (20 dB), must reach
  // G = 48 D^2 / P^3. With r = R / 2^16 this is R P^3 >= 48 D^2 (2^16 - R)
  // together with D^2 <= 100 P^3 / 48, both exact in integers.
  localparam int unsigned DSQ_W = 26;
  localparam int unsigned CUBE_W = 22;
  localparam int unsigned SIGNAL_W = RATIO_W + CUBE_W;
  localparam int unsigned NOISE_W = DSQ_W + RATIO_W;
  localparam int unsigned NOISE48_W = NOISE_W + 6;

  logic [         43:0] sum_power_q;
  logic [         43:0] sum_square_re_q;
  logic [         43:0] sum_square_im_q;
  logic [         59:0] snr_num_q;
  logic [         59:0] snr_den_q;
  logic [         20:0] div_rem_q;
  logic [         20:0] div_den_q;
  logic [  RATIO_W-1:0] ratio_q;
  logic                 ratio_sat_q;
  logic [  RATIO_W-1:0] rest_q;
  logic [         12:0] distance;
  logic [   CUBE_W-1:0] cube;
  logic [    DSQ_W-1:0] dsq_max;
  logic [    DSQ_W-1:0] dsq_q;
  logic                 dsq_held_q;
  logic [ SIGNAL_W-1:0] signal_q;
  logic [  NOISE_W-1:0] noise_q;
  logic [NOISE48_W-1:0] noise48_q;
  logic                 refine_q;
  logic [          5:0] snr_shift;
  logic [          8:0] twice_p;

  assign distance = 13'(nsym_i) - 13'(SEGMENT_LEN) - 13'(16 * (int'(pre_i) + 1));
  assign twice_p  = 9'(64 * (int'(pre_i) + 1));

  // P^3, and the largest D^2 for which 48 D^2 / P^3 is at most 100
  always_comb begin
    unique case (pre_i)
      PRE_32: begin
        cube    = CUBE_W'(32768);
        dsq_max = DSQ_W'(68266);
      end
      PRE_64: begin
        cube    = CUBE_W'(262144);
        dsq_max = DSQ_W'(546133);
      end
      PRE_96: begin
        cube    = CUBE_W'(884736);
        dsq_max = DSQ_W'(1843200);
      end
      default: begin
        cube    = CUBE_W'(2097152);
        dsq_max = DSQ_W'(4369066);
      end
    endcase
  end

  always_comb begin
    snr_shift = '0;
    for (int b = 20; b < 60; b++) begin
      if (snr_den_q[b]) begin
        snr_shift = 6'(b - 19);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == UW_GATE) begin
      if (step == GATE_RE_READ) begin
        sum_square_re_q <= 44'(mul_i);
      end
      if (step == GATE_IM_READ) begin
        sum_square_im_q <= 44'(mul_i);
      end
      if (step == GATE_DSQ_READ) begin
        dsq_q <= DSQ_W'(mul_i);
      end
      if (step == GATE_POWER) begin
        sum_power_q <= sum_square_re_q + sum_square_im_q;
      end
      if (step == GATE_HOLD) begin
        dsq_held_q <= (dsq_q <= dsq_max);
      end
      if (step == GATE_SCALE) begin
        snr_num_q <= 60'(sum_power_q) << {shift_i, 1'b0};
        snr_den_q <= energy_i;
      end
      if (step == GATE_NORM) begin
        div_rem_q <= 21'(snr_num_q >> snr_shift);
        div_den_q <= 21'(snr_den_q >> snr_shift);
        ratio_q   <= '0;
      end
      if (step == GATE_DIV_FIRST) begin
        ratio_sat_q <= (21'(snr_num_q >> snr_shift) >= 21'(snr_den_q >> snr_shift))
                       || (snr_num_q >> snr_shift) > 60'h1F_FFFF;
      end

      // restoring division, one ratio bit per step
      if (step >= GATE_DIV_FIRST && step <= GATE_DIV_LAST) begin
        if ({div_rem_q, 1'b0} >= {1'b0, div_den_q}) begin
          div_rem_q <= 21'({div_rem_q, 1'b0} - {1'b0, div_den_q});
          ratio_q   <= {ratio_q[RATIO_BITS-1:0], 1'b1};
        end else begin
          div_rem_q <= {div_rem_q[19:0], 1'b0};
          ratio_q   <= {ratio_q[RATIO_BITS-1:0], 1'b0};
        end
      end

      // r of 1 or more is a noise-free preamble
      if (step == GATE_CLAMP) begin
        if (div_den_q == '0) begin
          ratio_q <= '0;
        end else if (ratio_sat_q) begin
          ratio_q <= RATIO_ONE;
        end
      end

      // the two sides of the test
      if (step == GATE_REST) begin
        rest_q <= RATIO_ONE - ratio_q;
      end
      if (step == GATE_SIGNAL_READ) begin
        signal_q <= SIGNAL_W'(mul_i);
      end
      if (step == GATE_NOISE_READ) begin
        noise_q <= NOISE_W'(mul_i);
      end
      if (step == GATE_NOISE_SCALE) begin
        noise48_q <= (NOISE48_W'(noise_q) << 5) + (NOISE48_W'(noise_q) << 4);
      end
    end
  end

  // ==========================================================================
  // Unique-word refinement
  // ==========================================================================

  // Phase error e at the unique word over D symbols gives df = e / D, and the
  // preamble phase moves back by df (P - 1) / 2. The unique word is read
  // uw_offset samples off the preamble timing, which the predicted phase
  // includes. The timing difference t over the same D, in Q14 samples, gives
  // the drift t 2^7 / D in 2^-22, by a second division in step with the first.
  logic signed [15:0] uw_error_q;
  logic               uw_neg_q;
  logic        [22:0] uw_rem_q;
  logic        [23:0] uw_quot_q;
  logic        [15:0] delta_abs;
  logic               drift_neg_q;
  logic        [22:0] drift_rem_q;
  logic        [23:0] drift_quot_q;
  logic        [22:0] drift_abs_q;
  logic signed [15:0] drift_q;
  logic        [14:0] uw_span_q;

  always_comb begin
    delta_abs = 16'hFFFF;
    if (delta_i > -DELTA_W'(65536) && delta_i < DELTA_W'(65536)) begin
      delta_abs = delta_i[DELTA_W-1] ? 16'(-delta_i) : 16'(delta_i);
    end
  end

  // Half symbols from the preamble read to the unique-word read
  always_ff @(posedge clk_i) begin
    uw_span_q <= 15'({nsym_i - NSYM_W'(UW_LEN), 1'b0}) + 15'(signed'(uw_offset_i));
  end

  always_ff @(posedge clk_i) begin
    if (state_q == UW_FIX) begin
      if (step == FIX_SPAN_READ) begin
        uw_error_q  <= signed'(uw_angle_i) - signed'(base_angle_i) - 16'(39'(mul_i) >>> 9);
        uw_rem_q    <= '0;
        uw_quot_q   <= '0;
        drift_rem_q <= '0;
        drift_neg_q <= delta_i[DELTA_W-1];
        drift_quot_q <= {delta_abs, 8'h00};
      end else if (step == FIX_SIGN) begin
        uw_neg_q  <= uw_error_q[15];
        uw_quot_q <= {(uw_error_q[15] ? 16'(-uw_error_q) : 16'(uw_error_q)), 8'h00};
      end else if (step >= FIX_DIV_FIRST && step <= FIX_DIV_LAST) begin
        // restoring divisions by D, quotients shifted in from the right
        if ({uw_rem_q, uw_quot_q[23]} >= 24'(distance)) begin
          uw_rem_q  <= 23'({uw_rem_q, uw_quot_q[23]} - 24'(distance));
          uw_quot_q <= {uw_quot_q[22:0], 1'b1};
        end else begin
          uw_rem_q  <= {uw_rem_q[21:0], uw_quot_q[23]};
          uw_quot_q <= {uw_quot_q[22:0], 1'b0};
        end
        if ({drift_rem_q, drift_quot_q[23]} >= 24'(distance)) begin
          drift_rem_q  <= 23'({drift_rem_q, drift_quot_q[23]} - 24'(distance));
          drift_quot_q <= {drift_quot_q[22:0], 1'b1};
        end else begin
          drift_rem_q  <= {drift_rem_q[21:0], drift_quot_q[23]};
          drift_quot_q <= {drift_quot_q[22:0], 1'b0};
        end
      end else if (step == FIX_QUOTIENT) begin
        uw_dfreq_q  <= uw_neg_q ? -FREQ_W'(uw_quot_q) : FREQ_W'(uw_quot_q);
        drift_abs_q <= 23'((drift_quot_q + 24'd1) >> 1);
      end else if (step == FIX_DRIFT) begin
        // Held to the report range, which also keeps the interpolator
        // within one sample of its start over the longest burst
        if (drift_abs_q > 23'(DRIFT_MAX)) begin
          drift_q <= drift_neg_q ? -16'(DRIFT_MAX) : 16'(DRIFT_MAX);
        end else begin
          drift_q <= drift_neg_q ? -16'(drift_abs_q) : 16'(drift_abs_q);
        end
      end else if (step == FIX_BACK_READ) begin
        uw_back_q <= (FREQ_W + 9)'(mul_i);
      end
    end
  end

  // ==========================================================================
  // Multiplier requests
  // ==========================================================================

  // Operands for the shared multiplier of pbd_estim_solve, whose product
  // returns on mul_i MUL_LATENCY cycles after the request. Outside its
  // request steps the multiplier forms the preamble phase step df (2P - 2),
  // which the refinement reads at FIX_BACK_READ.
  always_comb begin
    mul_a_o = MUL_A_W'(uw_dfreq_q);
    mul_b_o = MUL_B_W'(signed'({1'b0, twice_p}) - 10'sd2);
    unique case (state_q)
      UW_GATE: begin
        if (step == GATE_RE_REQ) begin
          mul_a_o = MUL_A_W'(sum_re_i);
          mul_b_o = MUL_B_W'(sum_re_i);
        end else if (step == GATE_IM_REQ) begin
          mul_a_o = MUL_A_W'(sum_im_i);
          mul_b_o = MUL_B_W'(sum_im_i);
        end else if (step == GATE_DSQ_REQ) begin
          mul_a_o = MUL_A_W'(signed'({1'b0, distance}));
          mul_b_o = MUL_B_W'(signed'({1'b0, distance}));
        end else if (step == GATE_SIGNAL_REQ) begin
          mul_a_o = MUL_A_W'(signed'({1'b0, ratio_q}));
          mul_b_o = MUL_B_W'(signed'({1'b0, cube}));
        end else if (step == GATE_NOISE_REQ) begin
          mul_a_o = MUL_A_W'(signed'({1'b0, dsq_q}));
          mul_b_o = MUL_B_W'(signed'({1'b0, rest_q}));
        end
      end
      UW_FIX: begin
        if (step == FIX_SPAN_REQ) begin
          mul_a_o = MUL_A_W'(freq_i);
          mul_b_o = MUL_B_W'(signed'({1'b0, uw_span_q}));
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refine_q <= 1'b0;
    end else if (clear_i || gate_start_i) begin
      refine_q <= 1'b0;
    end else if (gate_step_done) begin
      refine_q <= dsq_held_q && (NOISE48_W'(signal_q) >= noise48_q);
    end
  end

  // Every product of this unit fits 44 bits
  logic unused_product;

  assign unused_product = ^mul_i[MUL_W-1:44];

  assign refine_o = refine_q;
  assign dfreq_o = uw_dfreq_q;
  assign back_o = 16'(uw_back_q >>> 10);
  assign drift_o = drift_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, (gate_start_i || fix_start_i) |-> state_q == UW_IDLE)
  `PBD_ASSERT_KNOWN(done_known, {gate_done_o, fix_done_o})

endmodule
