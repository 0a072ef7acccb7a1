// ============================================================================
// pbd_estim_uw.sv : unique-word gate and frequency correction
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_uw
  import pbd_pkg::*;
#(
    localparam int unsigned FREQ_W   = 24,
    localparam int unsigned CORR_W   = 21,
    localparam int unsigned ENERGY_W = 40,
    localparam int unsigned DELTA_W  = 18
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
    output logic signed [       15:0] drift_o
);

  typedef enum logic [1:0] {
    UW_IDLE,
    UW_GATE_RATIO,
    UW_GATE_RULE,
    UW_FIX
  } uw_state_e;

  localparam logic [15:0] RATIO_MAX = 16'd64881;
  localparam int unsigned DRIFT_MAX = 511;

  uw_state_e state_q;
  logic [4:0] step_q;

  logic signed [FREQ_W-1:0] uw_dfreq_q;
  logic signed [FREQ_W+8:0] uw_back_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UW_IDLE;
      step_q  <= '0;
    end else if (clear_i) begin
      state_q <= UW_IDLE;
      step_q  <= '0;
    end else begin
      step_q <= step_q + 5'd1;
      unique case (state_q)
        UW_IDLE: begin
          step_q <= '0;
          if (gate_start_i) begin
            state_q <= UW_GATE_RATIO;
          end else if (fix_start_i) begin
            state_q <= UW_FIX;
          end
        end
        UW_GATE_RATIO: begin
          if (step_q == 5'd20) begin
            state_q <= UW_GATE_RULE;
            step_q  <= '0;
          end
        end
        UW_GATE_RULE: begin
          if (step_q == 5'd4) begin
            state_q <= UW_IDLE;
          end
        end
        default: begin
          if (step_q == 5'd29) begin
            state_q <= UW_IDLE;
          end
        end
      endcase
    end
  end

  assign gate_done_o = (state_q == UW_GATE_RULE) && (step_q == 5'd4);
  assign fix_done_o  = (state_q == UW_FIX) && (step_q == 5'd29);

  // ==========================================================================
  // Postamble gate: signal fraction r = |sum|^2 / (2 P E)
  // ==========================================================================

  // The unique word may refine the frequency only if four standard
  // deviations of the preamble estimate turn the phase across the distance D
  // by less than half a cycle: SNR > 29.2 D^2 / P^3, with r / (1 - r) for SNR.
  logic [43:0] sum_power_q;
  logic [43:0] sum_square_re_q;
  logic [43:0] sum_square_im_q;
  logic [59:0] snr_num_q;
  logic [59:0] snr_den_q;
  logic [20:0] div_rem_q;
  logic [20:0] div_den_q;
  logic [15:0] ratio_q;
  logic        ratio_sat_q;
  logic [12:0] distance;
  logic [25:0] distance_square_q;
  logic [14:0] gate_const;
  logic [40:0] gate_q24_q;
  logic [40:0] gate_one_q;
  logic [57:0] gate_lhs_q;
  logic [57:0] gate_rhs_q;
  logic        refine_q;
  logic [ 5:0] snr_shift;
  logic [ 8:0] twice_p;

  assign distance = 13'(nsym_i) - 13'(SEGMENT_LEN) - 13'(16 * (int'(pre_i) + 1));
  assign twice_p  = 9'(64 * (int'(pre_i) + 1));

  always_comb begin
    unique case (pre_i)
      PRE_32:  gate_const = 15'd14950;
      PRE_64:  gate_const = 15'd1869;
      PRE_96:  gate_const = 15'd554;
      default: gate_const = 15'd234;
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
    if (state_q == UW_GATE_RATIO) begin
      unique case (step_q)
        5'd0: begin
          sum_square_re_q <= 44'($signed(sum_re_i) * $signed(sum_re_i));
          sum_square_im_q <= 44'($signed(sum_im_i) * $signed(sum_im_i));
        end
        5'd1: sum_power_q <= sum_square_re_q + sum_square_im_q;
        5'd2: begin
          snr_num_q <= 60'(sum_power_q) << {shift_i, 1'b0};
          snr_den_q <= 60'(energy_i) * 60'(twice_p);
        end
        5'd3: begin
          div_rem_q <= 21'(snr_num_q >> snr_shift);
          div_den_q <= 21'(snr_den_q >> snr_shift);
          ratio_q   <= '0;
        end
        5'd4: begin
          ratio_sat_q <= (21'(snr_num_q >> snr_shift) >= 21'(snr_den_q >> snr_shift))
                         || (snr_num_q >> snr_shift) > 60'h1F_FFFF;
          if ({div_rem_q, 1'b0} >= {1'b0, div_den_q}) begin
            div_rem_q <= 21'({div_rem_q, 1'b0} - {1'b0, div_den_q});
            ratio_q   <= {ratio_q[14:0], 1'b1};
          end else begin
            div_rem_q <= {div_rem_q[19:0], 1'b0};
            ratio_q   <= {ratio_q[14:0], 1'b0};
          end
        end
        // Estimates above 20 dB are held at 20 dB, the top of the operating
        // range, because the on-time energy reads low at high Es/N0.
        5'd20: begin
          if (div_den_q == '0) begin
            ratio_q <= '0;
          end else if (ratio_sat_q || ratio_q > RATIO_MAX) begin
            ratio_q <= RATIO_MAX;
          end
        end
        default: begin
          if ({div_rem_q, 1'b0} >= {1'b0, div_den_q}) begin
            div_rem_q <= 21'({div_rem_q, 1'b0} - {1'b0, div_den_q});
            ratio_q   <= {ratio_q[14:0], 1'b1};
          end else begin
            div_rem_q <= {div_rem_q[19:0], 1'b0};
            ratio_q   <= {ratio_q[14:0], 1'b0};
          end
        end
      endcase
    end
    if (state_q == UW_GATE_RULE) begin
      unique case (step_q)
        5'd0: distance_square_q <= 26'(distance) * 26'(distance);
        5'd1: gate_q24_q <= 41'(distance_square_q) * 41'(gate_const);
        5'd2: begin
          gate_one_q <= 41'(gate_q24_q) + 41'(1 << 24);
          gate_rhs_q <= 58'(gate_q24_q) << 16;
        end
        5'd3: gate_lhs_q <= 58'(ratio_q) * 58'(gate_one_q);
        default: begin
        end
      endcase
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
  logic signed [38:0] uw_pred_prod_q;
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
      if (step_q == 5'd0) begin
        uw_pred_prod_q <= 39'(freq_i) * 39'(signed'({1'b0, uw_span_q}));
      end else if (step_q == 5'd1) begin
        uw_error_q  <= signed'(uw_angle_i) - signed'(base_angle_i) - 16'(uw_pred_prod_q >>> 9);
        uw_rem_q    <= '0;
        uw_quot_q   <= '0;
        drift_rem_q <= '0;
        drift_neg_q <= delta_i[DELTA_W-1];
        drift_quot_q <= {delta_abs, 8'h00};
      end else if (step_q == 5'd2) begin
        uw_neg_q  <= uw_error_q[15];
        uw_quot_q <= {(uw_error_q[15] ? 16'(-uw_error_q) : 16'(uw_error_q)), 8'h00};
      end else if (step_q <= 5'd26) begin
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
      end else if (step_q == 5'd27) begin
        uw_dfreq_q  <= uw_neg_q ? -FREQ_W'(uw_quot_q) : FREQ_W'(uw_quot_q);
        drift_abs_q <= 23'((drift_quot_q + 24'd1) >> 1);
      end else if (step_q == 5'd28) begin
        uw_back_q <= (FREQ_W + 9)'(uw_dfreq_q) * (FREQ_W + 9)'(signed'({1'b0, twice_p}) - 10'sd2);
        // Held to the report range, which also keeps the interpolator
        // within one sample of its start over the longest burst
        if (drift_abs_q > 23'(DRIFT_MAX)) begin
          drift_q <= drift_neg_q ? -16'(DRIFT_MAX) : 16'(DRIFT_MAX);
        end else begin
          drift_q <= drift_neg_q ? -16'(drift_abs_q) : 16'(drift_abs_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refine_q <= 1'b0;
    end else if (clear_i || gate_start_i) begin
      refine_q <= 1'b0;
    end else if (state_q == UW_GATE_RULE && step_q == 5'd4) begin
      refine_q <= (gate_lhs_q > gate_rhs_q);
    end
  end

  assign refine_o = refine_q;
  assign dfreq_o  = uw_dfreq_q;
  assign back_o   = 16'(uw_back_q >>> 10);
  assign drift_o  = drift_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, (gate_start_i || fix_start_i) |-> state_q == UW_IDLE)
  `PBD_ASSERT_KNOWN(done_known, {gate_done_o, fix_done_o})

endmodule
