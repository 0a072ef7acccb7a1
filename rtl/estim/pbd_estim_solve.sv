// ============================================================================
// pbd_estim_solve.sv : timing, frequency and phase from segment sums
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_solve
  import pbd_pkg::*;
#(
    localparam int unsigned SEG_W = 21,
    localparam int unsigned SEGS = MAX_PREAMBLE / SEGMENT_LEN,
    localparam int unsigned FREQ_W = 24,
    localparam int unsigned TAU_W = 16,
    localparam int unsigned ENERGY_W = 60,
    localparam int unsigned CW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                          clear_i,
    input logic                                          start_i,
    input pbd_pre_e                                      pre_i,
    input logic        [       1:0]                      set_i,
    input logic signed [      15:0]                      det_freq_i,
    input logic        [       2:0][SEGS-1:0][SEG_W-1:0] seg_re_i,
    input logic        [       2:0][SEGS-1:0][SEG_W-1:0] seg_im_i,
    input logic        [       4:0]                      shift_i,
    input logic        [NSYM_W-1:0]                      nsym_i,

    // Derotated samples of the reads, kept for the on-time pass
    input logic               store_valid_i,
    input logic        [ 8:0] store_addr_i,
    input logic signed [15:0] store_x_i,
    input logic signed [15:0] store_y_i,

    // Rotations on the pipelined CORDIC of pbd_estim_seg
    output logic                 item_valid_o,
    output logic signed [CW-1:0] item_x_o,
    output logic signed [CW-1:0] item_y_o,
    output logic        [  15:0] item_angle_o,
    input  logic                 result_valid_i,
    input  logic signed [CW-1:0] result_x_i,
    input  logic signed [CW-1:0] result_y_i,

    output logic                     done_o,
    output logic signed [       1:0] uw_offset_o,
    output logic signed [FREQ_W-1:0] freq_o,
    output logic signed [ TAU_W-1:0] tau_o,
    output logic signed [      15:0] phase_o,
    output logic signed [      15:0] drift_o
);

  localparam int unsigned LAG_W = 36;
  localparam int unsigned CORR_W = 21;
  localparam int unsigned ONE_Q14 = 16384;
  localparam int unsigned MUL_A_W = 27;
  localparam int unsigned MUL_B_W = 24;
  localparam int unsigned MUL_W = MUL_A_W + MUL_B_W;
  localparam int unsigned BLOCK_W = 24;

  typedef logic signed [CW-1:0] word_t;
  typedef logic signed [LAG_W-1:0] lag_t;
  typedef logic signed [CORR_W-1:0] corr_t;

  typedef enum logic [4:0] {
    SV_IDLE,
    SV_LAG,
    SV_LAG_VEC,
    SV_FREQ,
    SV_ROT,
    SV_CORR_VEC,
    SV_TIMING,
    SV_LAG2,
    SV_LAG2_VEC,
    SV_FREQ2,
    SV_ROT2,
    SV_PHASE_VEC,
    SV_PHASE,
    SV_PASS,
    SV_GATE_ROT,
    SV_SNR,
    SV_DONE,
    SV_UW_SETUP,
    SV_UW_PASS,
    SV_UW_VEC,
    SV_REFINE
  } solve_state_e;

  // ==========================================================================
  // Step schedules
  // ==========================================================================

  // Steps count from 0 on entry to a state. A product requested at one step
  // is read MUL_LATENCY steps later.
  typedef logic [4:0] step_t;

  localparam step_t MUL_STEPS = step_t'(MUL_LATENCY);

  // Frequency from the three lags
  localparam step_t FREQ_PRED_REQUEST = step_t'(0);
  localparam step_t FREQ_PRED_READ = FREQ_PRED_REQUEST + MUL_STEPS;
  localparam step_t FREQ_PHI_A = FREQ_PRED_READ + step_t'(1);
  localparam step_t FREQ_PHI_B = FREQ_PHI_A + step_t'(1);
  localparam step_t FREQ_SCALE_REQUEST = FREQ_PHI_B + step_t'(1);
  localparam step_t FREQ_SCALE_READ = FREQ_SCALE_REQUEST + MUL_STEPS;
  localparam step_t FREQ_END = FREQ_SCALE_READ + step_t'(1);

  // Frequency from the interpolated segments, three lags in turn
  localparam step_t FREQ2_PRED_REQUEST = step_t'(0);
  localparam step_t FREQ2_PRED_READ = FREQ2_PRED_REQUEST + MUL_STEPS;
  localparam step_t FREQ2_PHI = FREQ2_PRED_READ + step_t'(3);
  localparam step_t FREQ2_WEIGHT_REQUEST = FREQ2_PHI + step_t'(1);
  localparam step_t FREQ2_WEIGHT_READ = FREQ2_WEIGHT_REQUEST + MUL_STEPS;
  localparam step_t FREQ2_SCALE = FREQ2_WEIGHT_READ + step_t'(3);
  localparam step_t FREQ2_END = FREQ2_SCALE + step_t'(1);

  // Timing and phase at symbol 0, frequency per symbol index
  localparam step_t PHASE_DRIFT_REQUEST = step_t'(0);
  localparam step_t PHASE_DRIFT_READ = PHASE_DRIFT_REQUEST + MUL_STEPS;
  localparam step_t PHASE_START = PHASE_DRIFT_READ + step_t'(1);
  localparam step_t PHASE_TURN_REQUEST = PHASE_START + step_t'(1);
  localparam step_t PHASE_GROWTH_REQUEST = PHASE_TURN_REQUEST + step_t'(1);
  localparam step_t PHASE_TURN_READ = PHASE_TURN_REQUEST + MUL_STEPS;
  localparam step_t PHASE_GROWTH_READ = PHASE_GROWTH_REQUEST + MUL_STEPS;
  localparam step_t PHASE_END = PHASE_GROWTH_READ + step_t'(1);

  solve_state_e                             state_q;
  step_t                                    step_q;
  logic                                     uw_q;

  // Results shared across the steps below
  logic                                     pass_start;
  logic                                     pass_done;
  logic signed  [   TAU_W-1:0]              pass_tau;
  logic signed  [        15:0]              pass_turn;
  logic                                     pass_ready_q;
  logic signed  [  CORR_W-1:0]              pass_corr_re;
  logic signed  [  CORR_W-1:0]              pass_corr_im;
  logic         [ENERGY_W-1:0]              pass_energy;
  logic         [    SEGS-1:0][BLOCK_W-1:0] pass_block_re;
  logic         [    SEGS-1:0][BLOCK_W-1:0] pass_block_im;
  logic         [         4:0]              pass_block_shift;
  logic                                     gate_rot_start;
  logic                                     gate_start;
  logic                                     gate_done;
  logic                                     fix_start;
  logic                                     fix_done;
  logic signed  [  FREQ_W-1:0]              fix_dfreq;
  logic signed  [        15:0]              fix_back;
  logic signed  [        15:0]              fix_drift;
  logic                                     refine;
  logic signed  [  FREQ_W-1:0]              dfreq_q;
  logic signed  [  FREQ_W-1:0]              dfreq2_q;
  logic signed  [  FREQ_W-1:0]              freq_q;
  logic signed  [   MUL_W-1:0]              mul_q;
  logic signed  [ MUL_A_W-1:0]              timing_mul_a;
  logic signed  [ MUL_B_W-1:0]              timing_mul_b;
  logic signed  [ MUL_A_W-1:0]              uw_mul_a;
  logic signed  [ MUL_A_W-1:0]              lag_mul_a;
  logic signed  [ MUL_B_W-1:0]              lag_mul_b;
  logic signed  [ MUL_B_W-1:0]              uw_mul_b;

  // Shift that brings a magnitude below 2^14
  function automatic logic [5:0] norm_shift(input logic [LAG_W-1:0] magnitude);
    logic [5:0] shift;
    shift = '0;
    for (int b = 14; b < LAG_W; b++) begin
      if (magnitude[b]) begin
        shift = 6'(b - 13);
      end
    end
    return shift;
  endfunction

  function automatic logic [LAG_W-1:0] magnitude(input lag_t value);
    return value[LAG_W-1] ? LAG_W'(-value) : LAG_W'(value);
  endfunction

  // ==========================================================================
  // Burst shape constants
  // ==========================================================================

  logic [ 3:0] segs;
  logic [ 3:0] lag_a;
  logic [ 3:0] lag_b;
  logic [21:0] recip;
  logic [21:0] lag_weight[3];
  logic [ 6:0] pre_last;

  // The unique word is two segments long
  assign segs     = uw_q ? 4'd1 : 4'(4 * (int'(pre_i) + 1) - 1);
  assign lag_a    = 4'(int'(pre_i) + 1);
  assign lag_b    = 4'(2 * (int'(pre_i) + 1));
  assign pre_last = 7'(32 * (int'(pre_i) + 1) - 1);

  // 32 * 2^16 / lag_b turns a lag_b angle into 2^-24 cycles per symbol
  always_comb begin
    unique case (pre_i)
      PRE_32:  recip = 22'd1048576;
      PRE_64:  recip = 22'd524288;
      PRE_96:  recip = 22'd349525;
      default: recip = 22'd262144;
    endcase
  end

  // Weights of the lag 1, P/32 and P/16 angles in 2^-21, scaled by 32 so the
  // sum comes out in 2^-24 cycles per symbol. They are the least-variance
  // unbiased combination for white segment phase noise, and each set sums
  // w1 + w2 P/32 + w3 P/16 to exactly 2^21, so the estimate has no gain
  // error. At P = 32 the first two lags are both 1 and share its weight.
  always_comb begin
    unique case (pre_i)
      PRE_32: begin
        lag_weight[0] = 22'd629146;
        lag_weight[1] = 22'd629146;
        lag_weight[2] = 22'd419430;
      end
      PRE_64: begin
        lag_weight[0] = 22'd358052;
        lag_weight[1] = 22'd460350;
        lag_weight[2] = 22'd204600;
      end
      PRE_96: begin
        lag_weight[0] = 22'd250745;
        lag_weight[1] = 22'd341927;
        lag_weight[2] = 22'd136771;
      end
      default: begin
        lag_weight[0] = 22'd192988;
        lag_weight[1] = 22'd270185;
        lag_weight[2] = 22'd102928;
      end
    endcase
  end

  // ==========================================================================
  // Lag products, segment rotation and timing
  // ==========================================================================

  logic                     lag_busy;
  logic                     lag_start;
  logic                     lag2_start;
  lag_t                     lag_re       [   3];
  lag_t                     lag_im       [   3];
  logic                     rot_start;
  logic                     rot_done;
  logic signed [FREQ_W-1:0] rot_freq;
  corr_t                    corr_re      [   3];
  corr_t                    corr_im      [   3];
  corr_t                    sum_re;
  corr_t                    sum_im;
  logic                     timing_start;
  logic                     timing_done;
  logic        [    CW-1:0] timing_mag   [   3];
  logic signed [ TAU_W-1:0] tau;
  word_t                    si_re        [SEGS];
  word_t                    si_im        [SEGS];
  logic                     cordic_done;

  assign lag_start = (state_q == SV_IDLE) && start_i;
  assign lag2_start = (state_q == SV_TIMING) && timing_done && !uw_q;
  assign rot_start  = (state_q == SV_FREQ && step_q == FREQ_END)
                      || (state_q == SV_FREQ2 && step_q == FREQ2_END) || (state_q == SV_UW_SETUP)
                      || gate_rot_start;
  assign rot_freq = uw_q ? '0 : ((state_q inside {SV_FREQ, SV_ROT}) ? dfreq_q : dfreq2_q);

  pbd_estim_lag u_lag (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .start_i       (lag_start),
      .refine_start_i(lag2_start),
      .segs_i        (segs),
      .lag_a_i       (lag_a),
      .lag_b_i       (lag_b),
      .seg_re_i      (seg_re_i[1]),
      .seg_im_i      (seg_im_i[1]),
      .shift_i       (shift_i),
      .si_re_i       (si_re),
      .si_im_i       (si_im),
      .mul_a_o       (lag_mul_a),
      .mul_b_o       (lag_mul_b),
      .mul_i         (mul_q[2*CW-1:0]),
      .busy_o        (lag_busy),
      .lag_re_o      (lag_re),
      .lag_im_o      (lag_im)
  );

  pbd_estim_rot u_rot (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .start_i       (rot_start),
      .second_i      (state_q == SV_FREQ2),
      .gate_i        (gate_rot_start),
      .freq_i        (rot_freq),
      .segs_i        (segs),
      .seg_re_i      (seg_re_i),
      .seg_im_i      (seg_im_i),
      .shift_i       (shift_i),
      .si_re_i       (si_re),
      .si_im_i       (si_im),
      .block_re_i    (pass_block_re),
      .block_im_i    (pass_block_im),
      .block_shift_i (pass_block_shift),
      .item_valid_o  (item_valid_o),
      .item_x_o      (item_x_o),
      .item_y_o      (item_y_o),
      .item_angle_o  (item_angle_o),
      .result_valid_i(result_valid_i),
      .result_x_i    (result_x_i),
      .result_y_i    (result_y_i),
      .done_o        (rot_done),
      .corr_re_o     (corr_re),
      .corr_im_o     (corr_im),
      .sum_re_o      (sum_re),
      .sum_im_o      (sum_im)
  );

  pbd_estim_timing u_timing (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clear_i (clear_i),
      .start_i (timing_start),
      .uw_i    (uw_q),
      .set_i   (set_i),
      .pre_i   (pre_i),
      .segs_i  (segs),
      .mag_i   (timing_mag),
      .seg_re_i(seg_re_i),
      .seg_im_i(seg_im_i),
      .shift_i (shift_i),
      .mul_a_o (timing_mul_a),
      .mul_b_o (timing_mul_b),
      .mul_i   (mul_q[32:0]),
      .done_o  (timing_done),
      .tau_o   (tau),
      .si_re_o (si_re),
      .si_im_o (si_im)
  );

  // ==========================================================================
  // Shared CORDIC
  // ==========================================================================

  // One iterative CORDIC serves every vectoring step below, one item at a
  // time. The rotations of pbd_estim_rot go to pbd_estim_seg instead.
  logic              vec_started_q;
  logic              vec_load_q;
  logic              vec_in_valid_q;
  word_t             vec_x_q;
  word_t             vec_y_q;
  logic              vec_valid;
  logic  [   CW-1:0] vec_mag;
  logic  [     15:0] vec_angle;
  logic  [      1:0] vec_collect_q;
  logic  [      1:0] vec_items;
  logic              vec_state;
  logic              vec_last;
  lag_t              vec_src_re;
  lag_t              vec_src_im;
  logic  [      5:0] vec_shift;
  logic  [     15:0] lag_angle_q    [3];
  logic  [   CW-1:0] corr_mag_q     [3];
  logic  [     15:0] sum_angle_q;
  logic  [     15:0] base_angle_q;
  logic  [LAG_W-1:0] corr_or;
  logic              cordic_ready;

  assign vec_state = (state_q inside {SV_LAG_VEC, SV_CORR_VEC, SV_LAG2_VEC, SV_PHASE_VEC,
                                      SV_UW_VEC});
  assign vec_items = (state_q inside {SV_LAG_VEC, SV_LAG2_VEC, SV_CORR_VEC}) ? 2'd3 : 2'd1;
  assign vec_valid = vec_state && vec_started_q && cordic_done;
  assign vec_last = vec_valid && (vec_collect_q == vec_items - 2'd1);

  always_comb begin
    corr_or = '0;
    for (int d = 0; d < 3; d++) begin
      corr_or = corr_or | magnitude(LAG_W'(corr_re[d])) | magnitude(LAG_W'(corr_im[d]));
    end
  end

  // The three correlations share one shift so their magnitudes compare
  always_comb begin
    vec_src_re = LAG_W'(sum_re);
    vec_src_im = LAG_W'(sum_im);
    vec_shift  = norm_shift(magnitude(vec_src_re) | magnitude(vec_src_im));
    unique case (state_q)
      SV_LAG_VEC, SV_LAG2_VEC: begin
        vec_src_re = lag_re[vec_collect_q];
        vec_src_im = lag_im[vec_collect_q];
        vec_shift  = norm_shift(magnitude(vec_src_re) | magnitude(vec_src_im));
      end
      SV_CORR_VEC: begin
        vec_src_re = LAG_W'(corr_re[vec_collect_q]);
        vec_src_im = LAG_W'(corr_im[vec_collect_q]);
        vec_shift  = norm_shift(corr_or);
      end
      SV_UW_VEC: begin
        vec_src_re = LAG_W'(pass_corr_re);
        vec_src_im = LAG_W'(pass_corr_im);
        vec_shift  = norm_shift(magnitude(vec_src_re) | magnitude(vec_src_im));
      end
      default: begin
      end
    endcase
  end

  // An item is loaded on entry and after each result, and issued a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_started_q  <= 1'b0;
      vec_load_q     <= 1'b0;
      vec_in_valid_q <= 1'b0;
      vec_collect_q  <= '0;
    end else if (clear_i || !vec_state) begin
      vec_started_q  <= 1'b0;
      vec_load_q     <= 1'b0;
      vec_in_valid_q <= 1'b0;
      vec_collect_q  <= '0;
    end else begin
      vec_started_q  <= 1'b1;
      vec_load_q     <= !vec_started_q || (vec_valid && !vec_last);
      vec_in_valid_q <= vec_load_q;
      if (vec_valid) begin
        vec_collect_q <= vec_collect_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    vec_x_q <= word_t'(vec_src_re >>> vec_shift);
    vec_y_q <= word_t'(vec_src_im >>> vec_shift);
    if (state_q == SV_REFINE && fix_done && refine) begin
      base_angle_q <= base_angle_q - fix_back;
    end
    if (vec_valid) begin
      unique case (state_q)
        SV_LAG_VEC, SV_LAG2_VEC: lag_angle_q[vec_collect_q] <= vec_angle;
        SV_CORR_VEC:             corr_mag_q[vec_collect_q] <= vec_mag;
        SV_PHASE_VEC:            base_angle_q <= vec_angle;
        default:                 sum_angle_q <= vec_angle + pass_turn;
      endcase
    end
  end

  // Vectoring only, so the rotation outputs stay unused
  word_t cordic_x;
  word_t cordic_y;
  logic  unused_cordic;

  assign unused_cordic = ^{cordic_x, cordic_y};

  pbd_cordic_iter #(
      .W   (CW),
      .ITER(14)
  ) u_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (vec_in_valid_q),
      .vector_i(1'b1),
      .x_i     (vec_x_q),
      .y_i     (vec_y_q),
      .angle_i ('0),
      .ready_o (cordic_ready),
      .done_o  (cordic_done),
      .x_o     (cordic_x),
      .y_o     (cordic_y),
      .mag_o   (vec_mag),
      .angle_o (vec_angle)
  );

  // The timing starts on the last correlation magnitude
  assign timing_start  = (state_q == SV_CORR_VEC) && vec_last;
  assign timing_mag[0] = corr_mag_q[0];
  assign timing_mag[1] = corr_mag_q[1];
  assign timing_mag[2] = vec_mag;

  // ==========================================================================
  // Frequency
  // ==========================================================================

  logic signed [19:0] phi_a_q;
  logic signed [19:0] phi_b_q;
  logic signed [19:0] pred_a_q;
  logic signed [15:0] wrap_a;
  logic signed [15:0] wrap_b;
  logic signed [19:0] pred2_q     [3];
  logic signed [15:0] wrap2       [3];
  logic signed [19:0] phi2_q      [3];
  logic signed [43:0] freq2_sum_q;
  logic        [ 1:0] pred2_set;
  logic        [ 1:0] weight2_set;
  logic        [ 3:0] lag2_len;

  assign wrap_a = 16'(20'(signed'(lag_angle_q[1])) - pred_a_q);
  assign wrap_b = 16'(20'(signed'(lag_angle_q[2])) - (phi_a_q <<< 1));

  // Lag set of the prediction and weight steps
  assign pred2_set = 2'(step_q - FREQ2_PRED_REQUEST);
  assign weight2_set = 2'(step_q - FREQ2_WEIGHT_REQUEST);

  always_comb begin
    unique case (pred2_set)
      2'd0:    lag2_len = 4'd1;
      2'd1:    lag2_len = lag_a;
      default: lag2_len = lag_b;
    endcase
  end

  for (genvar l = 0; l < 3; l++) begin : g_wrap2
    assign wrap2[l] = 16'(20'(signed'(lag_angle_q[l])) - pred2_q[l]);
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SV_IDLE;
      step_q  <= '0;
      uw_q    <= 1'b0;
    end else if (clear_i) begin
      state_q <= SV_IDLE;
      step_q  <= '0;
      uw_q    <= 1'b0;
    end else begin
      step_q <= step_q + step_t'(1);
      unique case (state_q)
        SV_IDLE: begin
          if (start_i) begin
            state_q <= SV_LAG;
          end
        end
        SV_LAG, SV_LAG2: begin
          if (!lag_busy) begin
            state_q <= (state_q == SV_LAG) ? SV_LAG_VEC : SV_LAG2_VEC;
          end
        end
        SV_LAG_VEC, SV_LAG2_VEC: begin
          if (vec_last) begin
            state_q <= (state_q == SV_LAG_VEC) ? SV_FREQ : SV_FREQ2;
            step_q  <= '0;
          end
        end
        SV_FREQ: begin
          if (step_q == FREQ_END) begin
            state_q <= SV_ROT;
          end
        end
        SV_FREQ2: begin
          if (step_q == FREQ2_END) begin
            state_q <= SV_ROT2;
          end
        end
        SV_ROT, SV_ROT2: begin
          if (rot_done) begin
            state_q <= (state_q == SV_ROT2) ? SV_PHASE_VEC : SV_CORR_VEC;
          end
        end
        SV_CORR_VEC: begin
          if (vec_last) begin
            state_q <= SV_TIMING;
          end
        end
        SV_TIMING: begin
          if (timing_done) begin
            state_q <= uw_q ? SV_UW_PASS : SV_LAG2;
          end
        end
        SV_UW_PASS: begin
          if (pass_done) begin
            state_q <= SV_UW_VEC;
          end
        end
        SV_PHASE_VEC: begin
          if (vec_last) begin
            state_q <= SV_PHASE;
            step_q  <= '0;
          end
        end
        SV_PHASE: begin
          if (step_q == PHASE_END) begin
            state_q <= uw_q ? SV_DONE : SV_PASS;
            step_q  <= '0;
          end
        end
        SV_PASS: begin
          if (pass_done || pass_ready_q) begin
            state_q <= SV_GATE_ROT;
          end
        end
        SV_GATE_ROT: begin
          if (rot_done) begin
            state_q <= SV_SNR;
          end
        end
        SV_SNR: begin
          if (gate_done) begin
            state_q <= SV_DONE;
          end
        end
        SV_DONE: begin
          if (start_i) begin
            state_q <= SV_UW_SETUP;
            uw_q    <= 1'b1;
          end
        end
        SV_UW_SETUP: begin
          state_q <= SV_ROT;
        end
        SV_UW_VEC: begin
          if (vec_last) begin
            state_q <= SV_REFINE;
            step_q  <= '0;
          end
        end
        SV_REFINE: begin
          if (fix_done) begin
            state_q <= SV_PHASE;
            step_q  <= '0;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Datapath steps
  // ==========================================================================

  logic signed [FREQ_W+TAU_W-1:0] phase_prod_q;
  logic signed [            15:0] phase_q;
  logic signed [       TAU_W-1:0] tau_pre_q;
  logic signed [       TAU_W-1:0] tau_uw_q;
  logic signed [       TAU_W-1:0] tau_ref;
  logic signed [       TAU_W-1:0] tau_start_q;
  logic signed [             1:0] uw_offset_q;
  logic signed [         TAU_W:0] delta_part_q;
  logic signed [       TAU_W+1:0] delta_q;
  logic signed [            15:0] drift_q;
  logic signed [            23:0] drift_prod_q;
  logic signed [     FREQ_W+15:0] freq_drift_q;

  assign tau_ref = uw_q ? tau_pre_q : tau;

  always_ff @(posedge clk_i) begin
    // frequency from lags 1, P/32 and P/16 segments, each unwrapped by the last
    if (state_q == SV_FREQ) begin
      unique case (step_q)
        FREQ_PRED_READ:  pred_a_q <= 20'(mul_q);
        FREQ_PHI_A:      phi_a_q <= pred_a_q + 20'(wrap_a);
        FREQ_PHI_B:      phi_b_q <= (phi_a_q <<< 1) + 20'(wrap_b);
        FREQ_SCALE_READ: dfreq_q <= FREQ_W'(mul_q >>> 16);
        default: begin
        end
      endcase
    end

    // Refined frequency from the interpolated segments. Each lag angle is
    // unwrapped about dfreq times its length, then the weighted angles are
    // summed one product per step.
    if (state_q == SV_FREQ2) begin
      if (step_q >= FREQ2_PRED_READ && step_q < FREQ2_PHI) begin
        pred2_q[2'(step_q-FREQ2_PRED_READ)] <= 20'(mul_q >>> 5);
      end
      if (step_q == FREQ2_PHI) begin
        for (int l = 0; l < 3; l++) begin
          phi2_q[l] <= pred2_q[l] + 20'(wrap2[l]);
        end
      end
      if (step_q == FREQ2_WEIGHT_READ) begin
        freq2_sum_q <= 44'(mul_q);
      end else if (step_q > FREQ2_WEIGHT_READ && step_q < FREQ2_SCALE) begin
        freq2_sum_q <= freq2_sum_q + 44'(mul_q);
      end
      if (step_q == FREQ2_SCALE) begin
        dfreq2_q <= FREQ_W'(freq2_sum_q >>> 16);
      end
      if (step_q == FREQ2_END) begin
        freq_q <= (FREQ_W'(det_freq_i) <<< 8) + dfreq2_q;
      end
    end

    // refined frequency, and the drift in every case
    if (clear_i) begin
      drift_q <= '0;
    end else if (state_q == SV_REFINE && fix_done) begin
      drift_q <= fix_drift;
      if (refine) begin
        freq_q <= freq_q + fix_dfreq;
      end
    end

    // preamble timing after the on-time step and the unique-word read
    // offset, rounded to a sample
    if (state_q == SV_PASS && (pass_done || pass_ready_q)) begin
      tau_pre_q   <= pass_tau;
      uw_offset_q <= 2'((pass_tau + TAU_W'(ONE_Q14 / 2)) >>> 14);
    end
    if (state_q == SV_UW_PASS && pass_done) begin
      tau_uw_q <= pass_tau;
    end

    // unique-word timing against the preamble, in Q14 samples
    delta_part_q <= (TAU_W + 1)'(tau_uw_q) - (TAU_W + 1)'(tau_pre_q);
    delta_q      <= (TAU_W + 2)'(delta_part_q) + ((TAU_W + 2)'(uw_offset_q) <<< 14);

    // Timing moved back from the preamble centre to symbol 0 by the drift,
    // then the phase at that instant. Symbols are counted, not timed, so the
    // frequency per symbol grows by the drift.
    if (state_q == SV_PHASE) begin
      unique case (step_q)
        PHASE_DRIFT_READ:  drift_prod_q <= 24'(mul_q);
        PHASE_START:       tau_start_q <= tau_ref - TAU_W'(drift_prod_q >>> 8);
        PHASE_TURN_READ:   phase_prod_q <= (FREQ_W + TAU_W)'(mul_q);
        PHASE_GROWTH_READ: freq_drift_q <= (FREQ_W + 16)'(mul_q);
        PHASE_END: begin
          phase_q <= signed'(base_angle_q) + 16'(phase_prod_q >>> 23);
          freq_q  <= freq_q + FREQ_W'(freq_drift_q >>> 22);
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================

  // Every product of the estimate, of pbd_estim_timing and of pbd_estim_uw
  // comes from this multiplier. A step requests a product by its operands,
  // which are registered, and reads it from mul_q MUL_LATENCY cycles
  // later. The operand selects below and the steps of every user follow that
  // constant.
  logic signed [MUL_A_W-1:0] own_a;
  logic signed [MUL_B_W-1:0] own_b;
  logic signed [MUL_A_W-1:0] mul_a_q;
  logic signed [MUL_B_W-1:0] mul_b_q;
  logic signed [  MUL_W-1:0] product_q[MUL_LATENCY-1];

  always_comb begin
    own_a = '0;
    own_b = '0;
    unique case (state_q)
      SV_FREQ: begin
        if (step_q == FREQ_PRED_REQUEST) begin
          own_a = MUL_A_W'(signed'(lag_angle_q[0]));
          own_b = MUL_B_W'(signed'({1'b0, lag_a}));
        end else begin
          own_a = MUL_A_W'(phi_b_q);
          own_b = MUL_B_W'(signed'({1'b0, recip}));
        end
      end
      SV_FREQ2: begin
        if (step_q < FREQ2_PRED_REQUEST + step_t'(3)) begin
          own_a = MUL_A_W'(dfreq_q);
          own_b = MUL_B_W'(signed'({1'b0, lag2_len}));
        end else if (step_q >= FREQ2_WEIGHT_REQUEST && step_q < FREQ2_WEIGHT_REQUEST + step_t'(3)) begin
          own_a = MUL_A_W'(phi2_q[weight2_set]);
          own_b = MUL_B_W'(signed'({1'b0, lag_weight[weight2_set]}));
        end
      end
      SV_PHASE: begin
        if (step_q == PHASE_DRIFT_REQUEST) begin
          own_a = MUL_A_W'(drift_q);
          own_b = MUL_B_W'(signed'({1'b0, pre_last}));
        end else if (step_q == PHASE_TURN_REQUEST) begin
          own_a = MUL_A_W'(freq_q);
          own_b = MUL_B_W'(tau_start_q);
        end else begin
          own_a = MUL_A_W'(freq_q);
          own_b = MUL_B_W'(drift_q);
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      SV_LAG, SV_LAG2: begin
        mul_a_q <= lag_mul_a;
        mul_b_q <= lag_mul_b;
      end
      SV_TIMING: begin
        mul_a_q <= timing_mul_a;
        mul_b_q <= timing_mul_b;
      end
      SV_SNR, SV_REFINE: begin
        mul_a_q <= uw_mul_a;
        mul_b_q <= uw_mul_b;
      end
      default: begin
        mul_a_q <= own_a;
        mul_b_q <= own_b;
      end
    endcase
    product_q[0] <= MUL_W'(mul_a_q) * MUL_W'(mul_b_q);
    for (int stage = 1; stage < MUL_LATENCY - 1; stage++) begin
      product_q[stage] <= product_q[stage-1];
    end
  end

  assign mul_q = product_q[MUL_LATENCY-2];

  // ==========================================================================
  // On-time pass
  // ==========================================================================

  // The preamble pass starts with the ratio timing and runs beside the
  // refined frequency and phase, and its outputs hold until the next pass.
  // The phase of the unique-word pass is turned over to its new timing.
  assign pass_start = (state_q == SV_TIMING) && timing_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_ready_q <= 1'b0;
    end else if (clear_i || state_q == SV_SNR || state_q == SV_UW_SETUP) begin
      pass_ready_q <= 1'b0;
    end else if (pass_done && !uw_q && state_q != SV_PASS) begin
      pass_ready_q <= 1'b1;
    end
  end

  pbd_estim_pass u_pass (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .store_valid_i(store_valid_i),
      .store_addr_i (store_addr_i),
      .store_x_i    (store_x_i),
      .store_y_i    (store_y_i),
      .start_i      (pass_start),
      .uw_i         (uw_q),
      .set_i        (set_i),
      .pre_i        (pre_i),
      .tau_i        (tau),
      .done_o       (pass_done),
      .tau_o        (pass_tau),
      .turn_o       (pass_turn),
      .corr_re_o    (pass_corr_re),
      .corr_im_o    (pass_corr_im),
      .energy_o     (pass_energy),
      .block_re_o   (pass_block_re),
      .block_im_o   (pass_block_im),
      .block_shift_o(pass_block_shift)
  );

  // ==========================================================================
  // Unique-word gate and correction
  // ==========================================================================

  // The gate takes C from the pass blocks turned back by the refined
  // frequency, because the stored samples are turned by the detection
  // frequency only
  assign gate_rot_start = (state_q == SV_PASS) && (pass_done || pass_ready_q);
  assign gate_start     = (state_q == SV_GATE_ROT) && rot_done;
  assign fix_start      = (state_q == SV_UW_VEC) && vec_last;

  pbd_estim_uw u_uw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .pre_i       (pre_i),
      .nsym_i      (nsym_i),
      .gate_start_i(gate_start),
      .sum_re_i    (sum_re),
      .sum_im_i    (sum_im),
      .shift_i     (pass_block_shift),
      .energy_i    (pass_energy),
      .gate_done_o (gate_done),
      .refine_o    (refine),
      .fix_start_i (fix_start),
      .freq_i      (freq_q),
      .uw_angle_i  (sum_angle_q),
      .base_angle_i(base_angle_q),
      .uw_offset_i (uw_offset_q),
      .delta_i     (delta_q),
      .fix_done_o  (fix_done),
      .dfreq_o     (fix_dfreq),
      .back_o      (fix_back),
      .drift_o     (fix_drift),
      .mul_a_o     (uw_mul_a),
      .mul_b_o     (uw_mul_b),
      .mul_i       (mul_q)
  );

  assign done_o      = (state_q == SV_DONE);
  assign uw_offset_o = uw_offset_q;
  assign freq_o      = freq_q;
  assign tau_o       = tau_start_q;
  assign phase_o     = phase_q;
  assign drift_o     = drift_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> state_q inside {SV_IDLE, SV_DONE})
  `PBD_ASSERT(lag_when_asked, lag_busy |-> state_q inside {SV_LAG, SV_LAG2})
  `PBD_ASSERT(rot_when_asked, rot_done |-> state_q inside {SV_ROT, SV_ROT2, SV_GATE_ROT})
  `PBD_ASSERT(cordic_free, vec_in_valid_q |-> cordic_ready)
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
