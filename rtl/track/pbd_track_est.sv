// ============================================================================
// pbd_track_est.sv : amplitude, noise and Es/N0 in the log domain
// ============================================================================

`include "pbd_assert.svh"

module pbd_track_est
  import pbd_pkg::*;
  import pbd_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input pbd_pre_e pre_i,
    input logic     start_pre_i,
    input logic     start_end_i,

    input logic [ACC_W-1:0] coherent_i,
    input logic [ACC_W-1:0] noise_long_i,
    input logic [ACC_W-1:0] noise_short_i,
    input logic [      8:0] blocks_long_i,
    input logic [      8:0] blocks_short_i,

    output logic               pre_done_o,
    output logic [ GAIN_W-1:0] gain_mant_o,
    output logic [SHIFT_W-1:0] gain_shift_o,
    output logic [       15:0] nvar_o,

    output logic               end_done_o,
    output logic signed [15:0] esn0_o
);

  localparam int unsigned INV_FRAC = 20;
  localparam logic [17:0] INV_15 = 18'd69905;
  localparam logic [18:0] INV_3 = 19'd349525;
  localparam int unsigned XW = 19;
  localparam int unsigned DBW = XW + 17;
  localparam int unsigned MUL_A_W = ACC_W + 1;
  localparam int unsigned MUL_B_W = 19;
  localparam int unsigned MUL_HI_W = MUL_A_W + 1;

  // log2(16/15) in Q.10, and 10 log10(2) / 4 in Q0.16 (Q.10 log2 to Q7.8 dB)
  localparam logic signed [XW-1:0] LOG_16_15 = XW'(95);
  localparam logic [15:0] DB_SCALE = 16'd49321;
  localparam logic signed [15:0] ESN0_FLOOR = -16'sd7680;

  // log2(P) in Q.10 for P = 32, 64, 96, 128
  function automatic logic [LOG_W-1:0] log2_preamble(input pbd_pre_e pre);
    unique case (pre)
      PRE_32:  return 16'd5120;
      PRE_64:  return 16'd6144;
      PRE_96:  return 16'd6742;
      default: return 16'd7168;
    endcase
  endfunction

  // Values through the logarithm, in the order of their steps. The preamble
  // pass takes the first two, the slot end all four.
  typedef enum logic [1:0] {
    LOG_SIGNAL,
    LOG_NOISE,
    LOG_DOF,
    LOG_COUNT
  } log_value_e;

  localparam int unsigned LOG_LATENCY = 2;
  localparam int unsigned STEP_W = 4;
  localparam logic [STEP_W-1:0] PRE_LOG_LAST = STEP_W'(LOG_NOISE + LOG_LATENCY);
  localparam logic [STEP_W-1:0] END_LOG_LAST = STEP_W'(LOG_COUNT + LOG_LATENCY);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PRE_MUL,
    ST_PRE_SUB,
    ST_PRE_CLAMP,
    ST_PRE_LOG,
    ST_PRE_X1,
    ST_PRE_X2,
    ST_PRE_EXP,
    ST_PRE_OUT,
    ST_PRE_DONE,
    ST_END_MUL,
    ST_END_SUB1,
    ST_END_MUL2,
    ST_END_SUB2,
    ST_END_LOG,
    ST_END_SUM1,
    ST_END_SUM2,
    ST_END_SCALE,
    ST_END_OUT,
    ST_END_DONE
  } state_e;

  // ==========================================================================
  // Logarithm pipeline
  // ==========================================================================

  logic [       ACC_W:0] log_in;
  logic [           5:0] lead_q;
  logic [MANT_IDX_W-1:0] frac_q;
  logic [     LOG_W-1:0] log_q;
  logic [           5:0] lead;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fraction bits below the leading one index the table
  logic [       ACC_W:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lead = '0;
    for (int b = 0; b <= ACC_W; b++) begin
      if (log_in[b]) begin
        lead = 6'(b);
      end
    end
  end

  assign normalized = log_in << (ACC_W - 32'(lead));

  // LOG_LATENCY stages
  always_ff @(posedge clk_i) begin
    lead_q <= lead;
    frac_q <= normalized[ACC_W-1-:MANT_IDX_W];
    log_q  <= {lead_q, 10'(LOG_TABLE[frac_q])};
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  state_e                             state_q;
  logic        [          STEP_W-1:0] step_q;
  logic                               log_read;
  log_value_e                         log_slot;
  logic signed [         MUL_A_W-1:0] mul_a;
  logic        [         MUL_B_W-1:0] mul_b;
  logic signed [MUL_HI_W+MUL_B_W-1:0] prod_q;
  logic signed [        MUL_HI_W-1:0] prod_hi;
  logic                               mul_state;
  logic                               mul_busy_q;
  logic        [                 4:0] mul_count_q;
  logic                               mul_done;
  logic signed [              XW-1:0] exp_x;
  logic        [                15:0] exp_value;
  logic signed [           ACC_W+1:0] signal_q;
  logic        [             ACC_W:0] noise_q;
  logic        [             ACC_W:0] dof_q;
  logic        [             ACC_W:0] count_q;
  logic                               valid_q;
  logic        [           LOG_W-1:0] log_value_q  [4];
  logic signed [              XW-1:0] x_gain_q;
  logic signed [              XW-1:0] x_nvar_q;
  logic signed [              XW-1:0] sum_a_q;
  logic signed [              XW-1:0] sum_b_q;
  logic signed [             DBW-1:0] db;
  logic        [          GAIN_W-1:0] gain_mant_q;
  logic        [         SHIFT_W-1:0] gain_shift_q;
  logic        [                15:0] nvar_q;
  logic signed [                15:0] esn0_q;

  // Mantissa of 2^x for x in Q.10, with the integer part returned separately
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [15:0] exp_mant(input logic signed [XW-1:0] x);
    return EXP_TABLE[x[LOG_FRAC-1-:MANT_IDX_W]];
  endfunction

  function automatic logic signed [XW-LOG_FRAC-1:0] exp_int(input logic signed [XW-1:0] x);
    return x[XW-1:LOG_FRAC];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    log_in = '0;
    unique case (step_q)
      STEP_W'(LOG_SIGNAL): log_in = signal_q[ACC_W:0];
      STEP_W'(LOG_NOISE):  log_in = noise_q;
      STEP_W'(LOG_DOF):    log_in = dof_q;
      STEP_W'(LOG_COUNT):  log_in = count_q;
      default:             log_in = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      step_q       <= '0;
      gain_mant_q  <= '0;
      gain_shift_q <= '0;
      nvar_q       <= '0;
      esn0_q       <= '0;
    end else if (clear_i) begin
      state_q <= ST_IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          step_q <= '0;
          if (start_pre_i) begin
            state_q <= ST_PRE_MUL;
          end else if (start_end_i) begin
            state_q <= ST_END_MUL;
          end
        end

        // Preamble: a^2 and sigma^2 / a^2
        ST_PRE_MUL: begin
          if (mul_done) begin
            state_q <= ST_PRE_SUB;
          end
        end
        ST_PRE_SUB: state_q <= ST_PRE_CLAMP;
        ST_PRE_CLAMP: state_q <= ST_PRE_LOG;
        ST_PRE_LOG: begin
          step_q <= step_q + 1'b1;
          if (step_q == PRE_LOG_LAST) begin
            state_q <= ST_PRE_X1;
          end
        end
        ST_PRE_X1: state_q <= ST_PRE_X2;
        ST_PRE_X2: state_q <= ST_PRE_EXP;
        ST_PRE_EXP: begin
          state_q <= ST_PRE_OUT;
          if (exp_int(x_gain_q) > 9'sd15) begin
            gain_mant_q  <= 16'hFFFF;
            gain_shift_q <= '0;
          end else if (exp_int(x_gain_q) < -9'sd16) begin
            gain_mant_q  <= exp_value;
            gain_shift_q <= 5'd31;
          end else begin
            gain_mant_q  <= exp_value;
            gain_shift_q <= 5'(9'sd15 - exp_int(x_gain_q));
          end
        end
        ST_PRE_OUT: begin
          state_q <= ST_PRE_DONE;
          if (exp_int(x_nvar_q) > 9'sd15) begin
            nvar_q <= 16'hFFFF;
          end else if (exp_int(x_nvar_q) < -9'sd1) begin
            nvar_q <= 16'd1;
          end else begin
            nvar_q <= 16'(exp_value >> (9'sd15 - exp_int(x_nvar_q)));
          end
        end
        ST_PRE_DONE: begin
          step_q <= '0;
          if (start_end_i) begin
            state_q <= ST_END_MUL;
          end
        end

        // Slot end: Es/N0 over every full known block
        ST_END_MUL: begin
          if (mul_done) begin
            state_q <= ST_END_SUB1;
          end
        end
        ST_END_SUB1: state_q <= ST_END_MUL2;
        ST_END_MUL2: begin
          if (mul_done) begin
            state_q <= ST_END_SUB2;
          end
        end
        ST_END_SUB2: state_q <= ST_END_LOG;
        ST_END_LOG: begin
          step_q <= step_q + 1'b1;
          if (step_q == END_LOG_LAST) begin
            state_q <= ST_END_SUM1;
          end
        end
        ST_END_SUM1: state_q <= ST_END_SUM2;
        ST_END_SUM2: state_q <= ST_END_SCALE;
        ST_END_SCALE: begin
          if (mul_done) begin
            state_q <= ST_END_OUT;
          end
        end
        ST_END_OUT: begin
          state_q <= ST_END_DONE;
          if (!valid_q || (db < (DBW'(ESN0_FLOOR) <<< 16))) begin
            esn0_q <= ESN0_FLOOR;
          end else if (db >= (DBW'(16'sh7FFF) <<< 16)) begin
            esn0_q <= 16'sh7FFF;
          end else begin
            esn0_q <= 16'((db + DBW'(32768)) >>> 16);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Arithmetic
  // ==========================================================================

  // One shift-and-add multiplier serves the three products, one multiplier
  // bit per cycle. The totals it reads stay fixed meanwhile, because the next
  // long block lands at least 32 symbols after the preamble.
  always_comb begin
    unique case (state_q)
      ST_END_MUL2: begin
        mul_a = MUL_A_W'(noise_short_i);
        mul_b = INV_3;
      end
      ST_END_SCALE: begin
        mul_a = MUL_A_W'(sum_a_q);
        mul_b = MUL_B_W'(DB_SCALE);
      end
      default: begin
        mul_a = MUL_A_W'(noise_long_i);
        mul_b = MUL_B_W'(INV_15);
      end
    endcase
  end

  assign mul_state = (state_q == ST_PRE_MUL) || (state_q == ST_END_MUL)
                  || (state_q == ST_END_MUL2) || (state_q == ST_END_SCALE);
  assign mul_done = mul_busy_q && (mul_count_q == 5'(MUL_B_W - 1));
  assign prod_hi   = prod_q[0] ? prod_q[MUL_HI_W+MUL_B_W-1-:MUL_HI_W] + MUL_HI_W'(mul_a)
                              : prod_q[MUL_HI_W+MUL_B_W-1-:MUL_HI_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_busy_q  <= 1'b0;
      mul_count_q <= '0;
    end else if (clear_i || !mul_state) begin
      mul_busy_q  <= 1'b0;
      mul_count_q <= '0;
    end else if (!mul_busy_q) begin
      mul_busy_q  <= 1'b1;
      mul_count_q <= '0;
    end else if (mul_done) begin
      mul_busy_q <= 1'b0;
    end else begin
      mul_count_q <= mul_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_state && !mul_busy_q) begin
      prod_q <= {MUL_HI_W'(0), mul_b};
    end else if (mul_busy_q) begin
      prod_q <= {prod_hi[MUL_HI_W-1], prod_hi, prod_q[MUL_B_W-1:1]};
    end

    unique case (state_q)
      ST_PRE_MUL, ST_END_MUL: begin
        dof_q    <= (ACC_W + 1)'({blocks_long_i, 4'd0} - blocks_long_i)
                  + (ACC_W + 1)'({blocks_short_i, 2'd0} - blocks_short_i);
        count_q <= (ACC_W + 1)'({blocks_long_i, 4'd0}) + (ACC_W + 1)'({blocks_short_i, 2'd0});
      end
      ST_PRE_SUB, ST_END_SUB1: begin
        signal_q <= $signed((ACC_W + 2)'(coherent_i)) - $signed((ACC_W + 2)'(prod_q >>> INV_FRAC));
        noise_q  <= (ACC_W + 1)'(noise_long_i) + (ACC_W + 1)'(noise_short_i);
      end
      ST_END_SUB2: begin
        signal_q <= signal_q - $signed((ACC_W + 2)'(prod_q >>> INV_FRAC));
      end
      default: begin
      end
    endcase

    // A preamble with no measurable signal falls back to C / 16 so that the
    // gain stays finite; the slot end reports the Es/N0 floor instead.
    if (state_q == ST_PRE_CLAMP) begin
      if (signal_q < $signed((ACC_W + 2)'(coherent_i >> 4))) begin
        signal_q <= $signed((ACC_W + 2)'(coherent_i >> 4)) | (ACC_W + 2)'(1);
      end
    end
    if (state_q == ST_END_LOG && step_q == STEP_W'(LOG_SIGNAL)) begin
      valid_q <= (signal_q > 0);
    end

    if (log_read) begin
      log_value_q[log_slot] <= log_q;
    end

    // Preamble exponents: gain 2^(10 - (L(S) - L(P)) / 2), nvar 2^(14 + L(N) - L(S))
    if (state_q == ST_PRE_X1) begin
      sum_a_q <= ($signed(XW'(log2_preamble(pre_i))) - $signed(XW'(log_value_q[LOG_SIGNAL]))) >>> 1;
      sum_b_q <= XW'(log_value_q[LOG_NOISE]) - XW'(log_value_q[LOG_SIGNAL]);
    end
    if (state_q == ST_PRE_X2) begin
      x_gain_q <= sum_a_q + XW'(10 << LOG_FRAC);
      x_nvar_q <= sum_b_q + XW'(14 << LOG_FRAC) + LOG_16_15;
    end

    // Es/N0 = L(S) + L(dof) - L(count) - L(N)
    if (state_q == ST_END_SUM1) begin
      sum_a_q <= XW'(log_value_q[LOG_SIGNAL]) - XW'(log_value_q[LOG_NOISE]);
      sum_b_q <= XW'(log_value_q[LOG_DOF]) - XW'(log_value_q[LOG_COUNT]);
    end
    if (state_q == ST_END_SUM2) begin
      sum_a_q <= sum_a_q + sum_b_q;
    end
  end

  // Each logarithm lands LOG_LATENCY steps after its value was selected
  assign log_read     = (state_q == ST_PRE_LOG || state_q == ST_END_LOG) && (step_q >= STEP_W'(LOG_LATENCY));
  assign log_slot = log_value_e'(2'(step_q - STEP_W'(LOG_LATENCY)));

  assign db = DBW'(prod_q);

  // One exponent table serves the gain and then the noise variance
  assign exp_x = (state_q == ST_PRE_EXP) ? x_gain_q : x_nvar_q;
  assign exp_value = exp_mant(exp_x);

  assign pre_done_o = (state_q == ST_PRE_DONE) || (state_q >= ST_END_MUL);
  assign end_done_o = (state_q == ST_END_DONE);
  assign gain_mant_o = gain_mant_q;
  assign gain_shift_o = gain_shift_q;
  assign nvar_o = nvar_q;
  assign esn0_o = esn0_q;

  `PBD_ASSERT(start_idle,
              (start_pre_i || start_end_i) |-> (state_q == ST_IDLE || state_q == ST_PRE_DONE))

endmodule
