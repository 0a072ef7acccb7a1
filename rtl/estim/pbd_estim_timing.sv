// ============================================================================
// pbd_estim_timing.sv : correlation peak timing and interpolated segments
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_timing
  import pbd_pkg::*;
#(
    localparam int unsigned SEG_W   = 21,
    localparam int unsigned SEGS    = MAX_PREAMBLE / SEGMENT_LEN,
    localparam int unsigned CW      = 16,
    localparam int unsigned TAU_W   = 16,
    localparam int unsigned MUL_A_W = 27,
    localparam int unsigned MUL_B_W = 24,
    localparam int unsigned PROD_W  = 33
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              clear_i,
    input logic              start_i,
    input logic              uw_i,
    input logic     [   1:0] set_i,
    input pbd_pre_e          pre_i,
    input logic     [   3:0] segs_i,
    input logic     [CW-1:0] mag_i  [3],

    input logic [2:0][SEGS-1:0][SEG_W-1:0] seg_re_i,
    input logic [2:0][SEGS-1:0][SEG_W-1:0] seg_im_i,
    input logic [4:0]                      shift_i,

    output logic signed [MUL_A_W-1:0] mul_a_o,
    output logic signed [MUL_B_W-1:0] mul_b_o,
    input  logic signed [ PROD_W-1:0] mul_i,

    output logic                    done_o,
    output logic signed [TAU_W-1:0] tau_o,
    output logic signed [   CW-1:0] si_re_o[SEGS],
    output logic signed [   CW-1:0] si_im_o[SEGS]
);

  localparam int unsigned WEIGHT_W = 17;
  localparam int unsigned ONE_Q14 = 16384;
  localparam logic signed [TAU_W-1:0] TAU_ONE = TAU_W'(ONE_Q14);

  typedef logic signed [CW-1:0] word_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;

  typedef enum logic [2:0] {
    TM_IDLE,
    TM_DIVIDE,
    TM_SHAPE,
    TM_WEIGHT,
    TM_INTERP
  } timing_state_e;

  // ==========================================================================
  // Step schedules
  // ==========================================================================

  // Steps count from 0 on entry to a state. A product requested at one step
  // is read MUL_LATENCY steps later.
  typedef logic [4:0] step_t;

  localparam int unsigned QUOT_W = 15;
  localparam logic [2:0] LAST_PRODUCT = 3'd5;
  localparam step_t MUL_STEPS = step_t'(MUL_LATENCY);

  // Restoring division of the ratio, one quotient bit a step
  localparam step_t DIVIDE_ABS = step_t'(0);
  localparam step_t DIVIDE_RANGE = DIVIDE_ABS + step_t'(1);
  localparam step_t DIVIDE_FIRST = DIVIDE_RANGE + step_t'(1);
  localparam step_t DIVIDE_LAST = DIVIDE_FIRST + step_t'(QUOT_W - 1);
  localparam step_t DIVIDE_END = DIVIDE_LAST + step_t'(1);

  // Table lookup and interpolation between entries
  localparam step_t SHAPE_POSITION = step_t'(0);
  localparam step_t SHAPE_LOOKUP = SHAPE_POSITION + step_t'(1);
  localparam step_t SHAPE_REQUEST = SHAPE_LOOKUP + step_t'(1);
  localparam step_t SHAPE_READ = SHAPE_REQUEST + MUL_STEPS;
  localparam step_t SHAPE_END = SHAPE_READ + step_t'(1);
  localparam step_t SHAPE_UW_DONE = SHAPE_END + step_t'(1);

  // Lagrange weights from the square of the timing
  localparam step_t WEIGHT_REQUEST = step_t'(0);
  localparam step_t WEIGHT_READ = WEIGHT_REQUEST + MUL_STEPS;
  localparam step_t WEIGHT_END = WEIGHT_READ + step_t'(1);

  function automatic word_t seg_word(input logic [SEG_W-1:0] value, input logic [4:0] shift);
    return word_t'($signed(value) >>> shift);
  endfunction

  function automatic word_t saturate(input logic signed [WEIGHT_W+CW+1:0] value);
    if (value > 32767) begin
      return 16'sh7FFF;
    end else if (value < -32767) begin
      return -16'sh7FFF;
    end
    return word_t'(value);
  endfunction

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  timing_state_e       state_q;
  step_t               step_q;
  logic                uw_q;
  logic                interp_run_q;
  logic          [3:0] interp_m_q;
  logic          [2:0] interp_k_q;
  logic                write_valid_q;
  logic          [3:0] write_m_q;
  logic                interp_done;

  assign interp_done = write_valid_q && write_m_q == segs_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= TM_IDLE;
      step_q       <= '0;
      uw_q         <= 1'b0;
      interp_run_q <= 1'b0;
    end else if (clear_i) begin
      state_q      <= TM_IDLE;
      step_q       <= '0;
      uw_q         <= 1'b0;
      interp_run_q <= 1'b0;
    end else begin
      step_q <= step_q + step_t'(1);
      unique case (state_q)
        TM_IDLE: begin
          if (start_i) begin
            state_q <= TM_DIVIDE;
            step_q  <= '0;
            uw_q    <= uw_i;
          end
        end
        TM_DIVIDE: begin
          if (step_q == DIVIDE_END) begin
            state_q <= TM_SHAPE;
            step_q  <= '0;
          end
        end
        // The unique word needs the timing only, one step after it is held
        TM_SHAPE: begin
          if (step_q == SHAPE_END && !uw_q) begin
            state_q <= TM_WEIGHT;
            step_q  <= '0;
          end else if (step_q == SHAPE_UW_DONE && uw_q) begin
            state_q <= TM_IDLE;
          end
        end
        TM_WEIGHT: begin
          if (step_q == WEIGHT_END) begin
            state_q      <= TM_INTERP;
            interp_run_q <= 1'b1;
          end
        end
        default: begin
          if (interp_run_q && interp_m_q == segs_i && interp_k_q == LAST_PRODUCT) begin
            interp_run_q <= 1'b0;
          end
          if (interp_done) begin
            state_q <= TM_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Timing ratio
  // ==========================================================================

  // Ratio q = (c - a) / (2 b) of the magnitudes a, b and c at offsets -1, 0
  // and +1, in Q2.14. It stays finite and monotonic while the peak moves onto
  // an outer offset, which the unique word reaches at 50 ppm on the longest
  // burst. The preamble ratio is held to 1, the unique word's to 2.
  logic signed [    CW+2:0] num_q;
  logic signed [    CW+2:0] den_q;
  logic        [    CW+2:0] rem_q;
  logic        [    CW+3:0] rem_shift;
  logic        [QUOT_W-1:0] quot_q;
  logic                     neg_q;
  logic                     sat_q;
  logic                     div_bit;
  logic signed [ TAU_W-1:0] p_q;

  assign rem_shift = {rem_q, 1'b0};
  assign div_bit   = (rem_shift >= (CW + 4)'(den_q));

  always_ff @(posedge clk_i) begin
    if (state_q == TM_IDLE && start_i) begin
      num_q <= (CW + 3)'(mag_i[2]) - (CW + 3)'(mag_i[0]);
      den_q <= (CW + 3)'(mag_i[1]) <<< 1;
    end
    if (state_q == TM_DIVIDE) begin
      if (step_q == DIVIDE_ABS) begin
        neg_q <= num_q[CW+2];
        rem_q <= num_q[CW+2] ? (CW + 3)'(-num_q) : (CW + 3)'(num_q);
      end else if (step_q == DIVIDE_RANGE) begin
        sat_q  <= uw_q ? ((CW + 4)'(rem_q) >= (CW + 4)'(den_q) <<< 1) : (rem_q >= (CW + 3)'(den_q));
        quot_q <= '0;
      end else if (step_q == DIVIDE_FIRST) begin
        if (rem_q >= (CW + 3)'(den_q)) begin
          rem_q  <= rem_q - (CW + 3)'(den_q);
          quot_q <= QUOT_W'(1);
        end
      end else if (step_q <= DIVIDE_LAST) begin
        rem_q  <= div_bit ? (CW + 3)'(rem_shift - (CW + 4)'(den_q)) : rem_shift[CW+2:0];
        quot_q <= {quot_q[QUOT_W-2:0], div_bit};
      end else if (den_q <= 0) begin
        p_q <= '0;
      end else if (sat_q) begin
        p_q <= uw_q ? (neg_q ? -TAU_W'(2 * ONE_Q14 - 1) : TAU_W'(2 * ONE_Q14 - 1))
                    : (neg_q ? -TAU_W'(ONE_Q14) : TAU_W'(ONE_Q14));
      end else begin
        p_q <= neg_q ? -TAU_W'(quot_q) : TAU_W'(quot_q);
      end
    end
  end

  // ==========================================================================
  // Timing and interpolation weights
  // ==========================================================================

  logic        [TAU_W-1:0] shape_pos_q;
  logic signed [TAU_W-1:0] shape_low;
  logic signed [TAU_W-1:0] shape_high;
  logic signed [TAU_W-1:0] shape_base_q;
  logic        [TAU_W-1:0] shape_step_q;
  logic        [      9:0] shape_frac_q;
  logic        [     25:0] shape_prod;
  logic signed [TAU_W-1:0] tau_sum_q;
  logic signed [TAU_W-1:0] tau_q;
  logic signed [     31:0] square;
  logic signed [  TAU_W:0] tau_square_q;
  weight_t                 weight_q     [3];
  logic        [      6:0] shape_index;

  // Products of the shared multiplier
  assign shape_prod = 26'(mul_i);
  assign square     = 32'(mul_i);

  logic  [1:0] interp_d;
  word_t       interp_seg;

  // Product k of a segment is weight k / 2 times the real part of the
  // segment at that offset for even k, and its imaginary part for odd k
  assign interp_d = 2'(interp_k_q >> 1);
  assign interp_seg = interp_k_q[0] ? seg_word(
      seg_im_i[interp_d][interp_m_q], shift_i
  ) : seg_word(
      seg_re_i[interp_d][interp_m_q], shift_i
  );

  always_comb begin
    unique case (state_q)
      TM_WEIGHT: begin
        mul_a_o = MUL_A_W'(tau_q);
        mul_b_o = MUL_B_W'(tau_q);
      end
      TM_INTERP: begin
        mul_a_o = MUL_A_W'(weight_q[interp_d]);
        mul_b_o = MUL_B_W'(interp_seg);
      end
      default: begin
        mul_a_o = MUL_A_W'(signed'({1'b0, shape_step_q}));
        mul_b_o = MUL_B_W'(signed'({1'b0, shape_frac_q}));
      end
    endcase
  end

  // Entry i of the table of the slot's coefficient set is the offset at
  // ratio -2 + i / 16
  assign shape_index = 7'(shape_pos_q[TAU_W-1:10]);

  pbd_estim_shape u_shape_low (
      .set_i   (set_i),
      .uw_i    (uw_q),
      .pre_i   (pre_i),
      .index_i (shape_index),
      .offset_o(shape_low)
  );

  pbd_estim_shape u_shape_high (
      .set_i   (set_i),
      .uw_i    (uw_q),
      .pre_i   (pre_i),
      .index_i (shape_index + 7'd1),
      .offset_o(shape_high)
  );

  always_ff @(posedge clk_i) begin
    // tau from the table, interpolated between entries. The preamble is held
    // to one sample, which the burst read start allows.
    if (state_q == TM_SHAPE) begin
      unique case (step_q)
        SHAPE_POSITION: shape_pos_q <= TAU_W'(p_q + TAU_W'(2 * ONE_Q14));
        SHAPE_LOOKUP: begin
          shape_base_q <= shape_low;
          shape_step_q <= TAU_W'(shape_high - shape_low);
          shape_frac_q <= shape_pos_q[9:0];
        end
        SHAPE_READ: tau_sum_q <= shape_base_q + TAU_W'(shape_prod >> 10);
        SHAPE_END: begin
          if (!uw_q && tau_sum_q > TAU_ONE) begin
            tau_q <= TAU_ONE;
          end else if (!uw_q && tau_sum_q < -TAU_ONE) begin
            tau_q <= -TAU_ONE;
          end else begin
            tau_q <= tau_sum_q;
          end
        end
        default: begin
        end
      endcase
    end

    // quadratic Lagrange weights at tau for offsets -1, 0 and +1
    if (state_q == TM_WEIGHT) begin
      unique case (step_q)
        WEIGHT_READ: tau_square_q <= (TAU_W + 1)'(square >>> 14);
        WEIGHT_END: begin
          weight_q[0] <= WEIGHT_W'((tau_square_q - (TAU_W + 1)'(tau_q)) >>> 1);
          weight_q[1] <= WEIGHT_W'(ONE_Q14) - WEIGHT_W'(tau_square_q);
          weight_q[2] <= WEIGHT_W'((tau_square_q + (TAU_W + 1)'(tau_q)) >>> 1);
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Interpolated segments
  // ==========================================================================

  // Interpolated segment m is the sum over d of weight d times segment d, m,
  // formed from six products of the shared multiplier
  localparam int unsigned ACC_W = WEIGHT_W + CW + 2;

  typedef logic signed [ACC_W-1:0] acc_t;

  // Each request carries its segment and product index along
  localparam int unsigned LAT = MUL_LATENCY;

  logic  [LAT-1:0] tag_valid_q;
  logic  [    3:0] tag_m_q     [ LAT];
  logic  [    2:0] tag_k_q     [ LAT];
  logic  [    3:0] back_m;
  logic  [    2:0] back_k;
  acc_t            product;
  acc_t            acc_re_q;
  acc_t            acc_im_q;
  word_t           si_re_q     [SEGS];
  word_t           si_im_q     [SEGS];
  word_t           write_re;
  word_t           write_im;

  assign back_m   = tag_m_q[LAT-1];
  assign back_k   = tag_k_q[LAT-1];
  assign product  = ACC_W'(mul_i);
  assign write_re = saturate(acc_re_q >>> 14);
  assign write_im = saturate(acc_im_q >>> 14);

  always_ff @(posedge clk_i) begin
    if (state_q == TM_WEIGHT) begin
      interp_m_q <= '0;
      interp_k_q <= '0;
    end else if (interp_run_q) begin
      if (interp_k_q == LAST_PRODUCT) begin
        interp_k_q <= '0;
        interp_m_q <= interp_m_q + 4'd1;
      end else begin
        interp_k_q <= interp_k_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q   <= '0;
      write_valid_q <= 1'b0;
    end else if (clear_i) begin
      tag_valid_q   <= '0;
      write_valid_q <= 1'b0;
    end else begin
      tag_valid_q   <= LAT'({tag_valid_q, interp_run_q});
      write_valid_q <= tag_valid_q[LAT-1] && back_k == LAST_PRODUCT;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_m_q[0] <= interp_m_q;
    tag_k_q[0] <= interp_k_q;
    for (int stage = 1; stage < LAT; stage++) begin
      tag_m_q[stage] <= tag_m_q[stage-1];
      tag_k_q[stage] <= tag_k_q[stage-1];
    end
    write_m_q <= back_m;
    if (tag_valid_q[LAT-1]) begin
      unique case (back_k)
        3'd0:       acc_re_q <= product;
        3'd1:       acc_im_q <= product;
        3'd2, 3'd4: acc_re_q <= acc_re_q + product;
        default:    acc_im_q <= acc_im_q + product;
      endcase
    end
    if (write_valid_q) begin
      si_re_q[write_m_q] <= write_re;
      si_im_q[write_m_q] <= write_im;
    end
  end

  assign done_o  = ((state_q == TM_INTERP) && interp_done)
                   || ((state_q == TM_SHAPE) && (step_q == SHAPE_UW_DONE) && uw_q);
  assign tau_o = tau_q;
  assign si_re_o = si_re_q;
  assign si_im_o = si_im_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> state_q == TM_IDLE)
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
