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
    localparam int unsigned ENERGY_W = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                            clear_i,
    input logic                                            start_i,
    input pbd_pre_e                                        pre_i,
    input logic signed [        15:0]                      det_freq_i,
    input logic        [         2:0][SEGS-1:0][SEG_W-1:0] seg_re_i,
    input logic        [         2:0][SEGS-1:0][SEG_W-1:0] seg_im_i,
    input logic        [         4:0]                      shift_i,
    input logic        [ENERGY_W-1:0]                      energy_i,
    input logic        [  NSYM_W-1:0]                      nsym_i,

    output logic                     done_o,
    output logic signed [       1:0] uw_offset_o,
    output logic signed [FREQ_W-1:0] freq_o,
    output logic signed [ TAU_W-1:0] tau_o,
    output logic signed [      15:0] phase_o,
    output logic signed [      15:0] drift_o
);

  localparam int unsigned CW = 16;
  localparam int unsigned LAG_W = 36;
  localparam int unsigned CORR_W = 21;
  localparam int unsigned WEIGHT_W = 17;
  localparam int unsigned ONE_Q14 = 16384;
  localparam int unsigned SHAPE_N = 33;

  typedef logic signed [CW-1:0] word_t;
  typedef logic signed [LAG_W-1:0] lag_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;

  typedef enum logic [4:0] {
    SV_IDLE,
    SV_LAG,
    SV_LAG_VEC,
    SV_FREQ,
    SV_ROT,
    SV_CORR_VEC,
    SV_DIVIDE,
    SV_SHAPE,
    SV_WEIGHT,
    SV_INTERP,
    SV_LAG2,
    SV_LAG2_VEC,
    SV_FREQ2,
    SV_ROT2,
    SV_PHASE_VEC,
    SV_PHASE,
    SV_SNR,
    SV_DONE,
    SV_UW_SETUP,
    SV_UW_INTERP,
    SV_UW_VEC,
    SV_REFINE
  } solve_state_e;

  solve_state_e              state_q;
  logic         [       4:0] step_q;
  logic                      uw_q;

  // Results shared across the steps below
  logic                      gate_start;
  logic                      gate_done;
  logic                      fix_start;
  logic                      fix_done;
  logic signed  [FREQ_W-1:0] fix_dfreq;
  logic signed  [      15:0] fix_back;
  logic signed  [      15:0] fix_drift;
  logic                      refine;
  corr_t                     uw_sum_re_q;
  corr_t                     uw_sum_im_q;
  logic signed  [FREQ_W-1:0] dfreq_q;
  logic signed  [FREQ_W-1:0] dfreq2_q;
  logic signed  [FREQ_W-1:0] freq_q;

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
  // Burst shape constants
  // ==========================================================================

  logic [ 3:0] segs;
  logic [ 3:0] lag_a;
  logic [ 3:0] lag_b;
  logic [21:0] recip;
  logic [ 6:0] pre_last;

  // The unique word is two segments long
  assign segs = uw_q ? 4'd1 : 4'(4 * (int'(pre_i) + 1) - 1);
  assign lag_a = 4'(int'(pre_i) + 1);
  assign lag_b = 4'(2 * (int'(pre_i) + 1));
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

  // ==========================================================================
  // Vertex to timing table
  // ==========================================================================

  typedef logic [SHAPE_N-1:0][TAU_W-2:0] shape_table_t;

  // Raised cosine of roll-off 0.2, as seen after the matched filter
  function automatic real pulse(input real t);
    real x;
    real value;
    x = 3.141592653589793 * t;
    value = 1.0;
    if (t != 0.0) begin
      value = $sin(x) / x * $cos(0.2 * x) / (1.0 - 0.16 * t * t);
    end
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real vertex(input real offset);
    real a;
    real b;
    real c;
    a = pulse((-1.0 - offset) / 2.0);
    b = pulse(-offset / 2.0);
    c = pulse((1.0 - offset) / 2.0);
    return (c - a) / (2.0 * (2.0 * b - a - c));
  endfunction

  // Entry i holds the offset in Q14 samples whose vertex is i / 16, by
  // bisection over one sample
  function automatic shape_table_t shape_table();
    shape_table_t table_value;
    real low;
    real high;
    real middle;
    for (int i = 0; i < SHAPE_N; i++) begin
      low  = 0.0;
      high = 1.0;
      for (int n = 0; n < 40; n++) begin
        middle = (low + high) / 2.0;
        if (vertex(middle) < real'(i) / 16.0) begin
          low = middle;
        end else begin
          high = middle;
        end
      end
      table_value[i] = (TAU_W - 1)'($rtoi((low + high) / 2.0 * 16384.0 + 0.5));
    end
    return table_value;
  endfunction

  localparam shape_table_t SHAPE = shape_table();

  // ==========================================================================
  // Interpolated segments
  // ==========================================================================

  word_t                  si_re_q      [SEGS];
  word_t                  si_im_q      [SEGS];

  // ==========================================================================
  // Lag products
  // ==========================================================================

  logic                   lag_run_q;
  logic        [     1:0] lag_sel_q;
  logic        [     3:0] lag_m_q;
  logic        [     3:0] lag_len;
  logic        [     3:0] lag_m_back;
  word_t                  lead_re;
  word_t                  lead_im;
  word_t                  back_re;
  word_t                  back_im;
  logic                   mul_valid_q;
  logic        [     1:0] mul_sel_q;
  word_t                  a_re_q;
  word_t                  a_im_q;
  word_t                  b_re_q;
  word_t                  b_im_q;
  logic                   prod_valid_q;
  logic        [     1:0] prod_sel_q;
  logic signed [2*CW-1:0] prod_rr_q;
  logic signed [2*CW-1:0] prod_ii_q;
  logic signed [2*CW-1:0] prod_ir_q;
  logic signed [2*CW-1:0] prod_ri_q;
  logic                   term_valid_q;
  logic        [     1:0] term_sel_q;
  logic signed [  2*CW:0] term_re_q;
  logic signed [  2*CW:0] term_im_q;
  lag_t                   lag_re_q     [   4];
  lag_t                   lag_im_q     [   4];
  logic                   lag_busy;
  logic                   lag_start;
  logic                   lag2_start;

  always_comb begin
    unique case (lag_sel_q)
      2'd0:    lag_len = 4'd1;
      2'd1:    lag_len = lag_a;
      default: lag_len = lag_b;
    endcase
  end

  assign lag_m_back = lag_m_q - lag_len;

  // Lag sets 0 to 2 use the on-time segments, set 3 the interpolated ones
  always_comb begin
    if (lag_sel_q == 2'd3) begin
      lead_re = si_re_q[lag_m_q];
      lead_im = si_im_q[lag_m_q];
      back_re = si_re_q[lag_m_back];
      back_im = si_im_q[lag_m_back];
    end else begin
      lead_re = seg_word(seg_re_i[1][lag_m_q], shift_i);
      lead_im = seg_word(seg_im_i[1][lag_m_q], shift_i);
      back_re = seg_word(seg_re_i[1][lag_m_back], shift_i);
      back_im = seg_word(seg_im_i[1][lag_m_back], shift_i);
    end
  end

  assign lag_busy = lag_run_q || mul_valid_q || prod_valid_q || term_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_run_q    <= 1'b0;
      lag_sel_q    <= '0;
      lag_m_q      <= '0;
      mul_valid_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      term_valid_q <= 1'b0;
    end else if (clear_i) begin
      lag_run_q    <= 1'b0;
      lag_sel_q    <= '0;
      lag_m_q      <= '0;
      mul_valid_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      term_valid_q <= 1'b0;
    end else begin
      mul_valid_q  <= lag_run_q;
      prod_valid_q <= mul_valid_q;
      term_valid_q <= prod_valid_q;
      if (lag_start) begin
        lag_run_q <= 1'b1;
        lag_sel_q <= 2'd0;
        lag_m_q   <= 4'd1;
      end else if (lag2_start) begin
        lag_run_q <= 1'b1;
        lag_sel_q <= 2'd3;
        lag_m_q   <= lag_b;
      end else if (lag_run_q) begin
        if (lag_m_q != segs) begin
          lag_m_q <= lag_m_q + 4'd1;
        end else if (lag_sel_q == 2'd0) begin
          lag_sel_q <= 2'd1;
          lag_m_q   <= lag_a;
        end else if (lag_sel_q == 2'd1) begin
          lag_sel_q <= 2'd2;
          lag_m_q   <= lag_b;
        end else begin
          lag_run_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    mul_sel_q  <= lag_sel_q;
    a_re_q     <= lead_re;
    a_im_q     <= lead_im;
    b_re_q     <= back_re;
    b_im_q     <= back_im;
    prod_sel_q <= mul_sel_q;
    prod_rr_q  <= a_re_q * b_re_q;
    prod_ii_q  <= a_im_q * b_im_q;
    prod_ir_q  <= a_im_q * b_re_q;
    prod_ri_q  <= a_re_q * b_im_q;
    term_sel_q <= prod_sel_q;
    term_re_q  <= (2 * CW + 1)'(prod_rr_q) + (2 * CW + 1)'(prod_ii_q);
    term_im_q  <= (2 * CW + 1)'(prod_ir_q) - (2 * CW + 1)'(prod_ri_q);
    if (clear_i) begin
      for (int l = 0; l < 4; l++) begin
        lag_re_q[l] <= '0;
        lag_im_q[l] <= '0;
      end
    end else if (term_valid_q) begin
      lag_re_q[term_sel_q] <= lag_re_q[term_sel_q] + LAG_W'(term_re_q);
      lag_im_q[term_sel_q] <= lag_im_q[term_sel_q] + LAG_W'(term_im_q);
    end
  end

  // ==========================================================================
  // Shared vectoring CORDIC
  // ==========================================================================

  logic              vec_in_valid_q;
  word_t             vec_x_q;
  word_t             vec_y_q;
  logic              vec_valid;
  logic  [   CW-1:0] vec_mag;
  logic  [     15:0] vec_angle;
  logic  [      1:0] vec_issue_q;
  logic  [      1:0] vec_collect_q;
  logic  [      1:0] vec_items;
  logic              vec_state;
  logic              vec_last;
  lag_t              vec_src_re;
  lag_t              vec_src_im;
  logic  [      5:0] vec_shift;
  logic  [     15:0] lag_angle_q    [4];
  logic  [   CW-1:0] corr_mag_q     [3];
  logic  [     15:0] sum_angle_q;
  logic  [     15:0] base_angle_q;
  corr_t             corr_re_q      [3];
  corr_t             corr_im_q      [3];
  corr_t             sum_re_q;
  corr_t             sum_im_q;
  logic  [LAG_W-1:0] corr_or;

  assign vec_state = (state_q inside {SV_LAG_VEC, SV_CORR_VEC, SV_LAG2_VEC, SV_PHASE_VEC,
                                      SV_UW_VEC});
  assign vec_items = (state_q inside {SV_LAG_VEC, SV_CORR_VEC}) ? 2'd3 : 2'd1;
  assign vec_last = vec_valid && (vec_collect_q == vec_items - 2'd1);

  always_comb begin
    corr_or = '0;
    for (int d = 0; d < 3; d++) begin
      corr_or = corr_or | magnitude(LAG_W'(corr_re_q[d])) | magnitude(LAG_W'(corr_im_q[d]));
    end
  end

  // The three correlations share one shift so their magnitudes compare
  always_comb begin
    vec_src_re = LAG_W'(sum_re_q);
    vec_src_im = LAG_W'(sum_im_q);
    vec_shift  = norm_shift(magnitude(vec_src_re) | magnitude(vec_src_im));
    unique case (state_q)
      SV_LAG_VEC: begin
        vec_src_re = lag_re_q[vec_issue_q];
        vec_src_im = lag_im_q[vec_issue_q];
        vec_shift  = norm_shift(magnitude(vec_src_re) | magnitude(vec_src_im));
      end
      SV_CORR_VEC: begin
        vec_src_re = LAG_W'(corr_re_q[vec_issue_q]);
        vec_src_im = LAG_W'(corr_im_q[vec_issue_q]);
        vec_shift  = norm_shift(corr_or);
      end
      SV_UW_VEC: begin
        vec_src_re = LAG_W'(uw_sum_re_q);
        vec_src_im = LAG_W'(uw_sum_im_q);
        vec_shift  = norm_shift(magnitude(vec_src_re) | magnitude(vec_src_im));
      end
      SV_LAG2_VEC: begin
        vec_src_re = lag_re_q[3];
        vec_src_im = lag_im_q[3];
        vec_shift  = norm_shift(magnitude(vec_src_re) | magnitude(vec_src_im));
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_in_valid_q <= 1'b0;
      vec_issue_q    <= '0;
      vec_collect_q  <= '0;
    end else if (clear_i || !vec_state) begin
      vec_in_valid_q <= 1'b0;
      vec_issue_q    <= '0;
      vec_collect_q  <= '0;
    end else begin
      vec_in_valid_q <= (vec_issue_q < vec_items);
      if (vec_issue_q < vec_items) begin
        vec_issue_q <= vec_issue_q + 2'd1;
      end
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
        SV_LAG_VEC:   lag_angle_q[vec_collect_q] <= vec_angle;
        SV_CORR_VEC:  corr_mag_q[vec_collect_q] <= vec_mag;
        SV_LAG2_VEC:  lag_angle_q[3] <= vec_angle;
        SV_PHASE_VEC: base_angle_q <= vec_angle;
        default:      sum_angle_q <= vec_angle;
      endcase
    end
  end

  pbd_cordic_vec #(
      .W   (CW),
      .ITER(14)
  ) u_vec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(vec_in_valid_q),
      .x_i    (vec_x_q),
      .y_i    (vec_y_q),
      .valid_o(vec_valid),
      .mag_o  (vec_mag),
      .angle_o(vec_angle)
  );

  // ==========================================================================
  // Segment rotation
  // ==========================================================================

  // Segment m is turned back by df (8 m + 3.5) symbols of phase
  logic                     rot_in_valid_q;
  word_t                    rot_x_q;
  word_t                    rot_y_q;
  logic        [      15:0] rot_angle_q;
  logic                     rot_valid;
  word_t                    rot_x;
  word_t                    rot_y;
  logic                     rot_run_q;
  logic        [       1:0] rot_d_q;
  logic        [       3:0] rot_m_q;
  logic        [       1:0] rot_out_d_q;
  logic        [       3:0] rot_out_m_q;
  logic signed [      31:0] rot_phase_q;
  logic signed [      31:0] phase_step;
  logic signed [      31:0] phase_first;
  logic signed [      31:0] phase_half_q;
  logic signed [      31:0] phase_first_q;
  logic signed [FREQ_W-1:0] rot_freq;
  logic                     rot_second;
  logic        [       1:0] rot_last_d;
  logic                     rot_done;

  assign rot_second  = (state_q == SV_ROT2);
  assign rot_freq    = uw_q ? '0 : (rot_second ? dfreq2_q : dfreq_q);
  assign phase_step  = 32'(rot_freq) <<< 3;
  assign phase_first = phase_first_q;

  // 3.5 df in two registered adds; df is steady for three cycles before use
  always_ff @(posedge clk_i) begin
    phase_half_q  <= 32'(rot_freq) + (32'(rot_freq) >>> 1);
    phase_first_q <= (32'(rot_freq) <<< 1) + phase_half_q;
  end
  assign rot_last_d = rot_second ? 2'd0 : 2'd2;
  assign rot_done   = rot_valid && rot_out_d_q == rot_last_d && rot_out_m_q == segs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_in_valid_q <= 1'b0;
    end else begin
      rot_in_valid_q <= rot_run_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rot_second) begin
      rot_x_q <= si_re_q[rot_m_q];
      rot_y_q <= si_im_q[rot_m_q];
    end else begin
      rot_x_q <= seg_word(seg_re_i[rot_d_q][rot_m_q], shift_i);
      rot_y_q <= seg_word(seg_im_i[rot_d_q][rot_m_q], shift_i);
    end
    rot_angle_q <= -rot_phase_q[23:8];
  end

  pbd_cordic_rot #(
      .W   (CW),
      .ITER(14)
  ) u_rot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rot_in_valid_q),
      .x_i    (rot_x_q),
      .y_i    (rot_y_q),
      .angle_i(rot_angle_q),
      .valid_o(rot_valid),
      .x_o    (rot_x),
      .y_o    (rot_y)
  );

  // ==========================================================================
  // Frequency
  // ==========================================================================

  logic signed [      19:0] phi_a_q;
  logic signed [      19:0] phi_b_q;
  logic signed [      19:0] pred_a_q;
  logic signed [      15:0] wrap_a;
  logic signed [      15:0] wrap_b;
  logic signed [      41:0] dfreq_prod_q;
  logic signed [FREQ_W+3:0] pred2_prod_q;
  logic signed [      19:0] pred2;
  logic signed [      15:0] wrap2;

  assign wrap_a = 16'(20'(signed'(lag_angle_q[1])) - pred_a_q);
  assign wrap_b = 16'(20'(signed'(lag_angle_q[2])) - (phi_a_q <<< 1));
  assign pred2  = 20'(pred2_prod_q >>> 4);
  assign wrap2  = 16'(20'(signed'(lag_angle_q[3])) - pred2);

  // ==========================================================================
  // Parabola peak, shape correction and interpolation weights
  // ==========================================================================

  logic signed [   CW+2:0] num_q;
  logic signed [   CW+2:0] den_q;
  logic signed [   CW+2:0] den_part_q;
  logic        [   CW-1:0] last_mag_q;
  logic        [   CW+2:0] rem_q;
  logic        [   CW+3:0] rem_shift;
  logic        [     14:0] quot_q;
  logic                    neg_q;
  logic                    sat_q;
  logic                    div_bit;
  logic signed [TAU_W-1:0] p_q;
  logic        [TAU_W-2:0] p_abs_q;
  logic        [TAU_W-2:0] shape_base_q;
  logic        [TAU_W-2:0] shape_step_q;
  logic        [      9:0] shape_frac_q;
  logic        [     24:0] shape_prod_q;
  logic        [TAU_W-2:0] tau_abs_q;
  logic signed [     31:0] square_q;
  logic signed [TAU_W-1:0] tau_q;
  logic signed [  TAU_W:0] tau_square_q;
  weight_t                 weight_q     [3];
  logic        [      4:0] shape_index;

  assign rem_shift = {rem_q, 1'b0};
  assign div_bit = (rem_shift >= (CW + 4)'(den_q));
  assign shape_index = p_abs_q[TAU_W-2:10];

  logic                          interp_run_q;
  logic        [            3:0] interp_m_q;
  logic                          interp1_valid_q;
  logic        [            3:0] interp1_m_q;
  logic signed [WEIGHT_W+CW-1:0] interp1_re_q      [3];
  logic signed [WEIGHT_W+CW-1:0] interp1_im_q      [3];
  logic                          interp2_valid_q;
  logic        [            3:0] interp2_m_q;
  logic signed [  WEIGHT_W+CW:0] interp2_re_q;
  logic signed [  WEIGHT_W+CW:0] interp2_im_q;
  logic signed [WEIGHT_W+CW-1:0] interp2_re_last_q;
  logic signed [WEIGHT_W+CW-1:0] interp2_im_last_q;
  logic signed [WEIGHT_W+CW+1:0] interp_sum_re;
  logic signed [WEIGHT_W+CW+1:0] interp_sum_im;

  assign interp_sum_re = (WEIGHT_W + CW + 2)'(interp2_re_q) + (WEIGHT_W + CW + 2)'(interp2_re_last_q);
  assign interp_sum_im = (WEIGHT_W + CW + 2)'(interp2_im_q) + (WEIGHT_W + CW + 2)'(interp2_im_last_q);

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic [3:0] interp_last;

  assign interp_last = segs;
  assign lag_start   = (state_q == SV_IDLE) && start_i;
  assign lag2_start  = (state_q == SV_INTERP) && interp2_valid_q && interp2_m_q == segs;

  logic signed [FREQ_W+TAU_W-1:0] phase_prod_q;
  logic signed [            15:0] phase_q;
  logic signed [       TAU_W-1:0] tau_pre_q;
  logic signed [       TAU_W-1:0] tau_ref;
  logic signed [       TAU_W-1:0] tau_start_q;
  logic signed [             1:0] uw_offset_q;
  logic signed [         TAU_W:0] delta_part_q;
  logic signed [       TAU_W+1:0] delta_q;
  logic signed [            15:0] drift_q;
  logic signed [            23:0] drift_prod_q;
  logic signed [     FREQ_W+15:0] freq_drift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SV_IDLE;
      step_q       <= '0;
      rot_run_q    <= 1'b0;
      interp_run_q <= 1'b0;
      uw_q         <= 1'b0;
    end else if (clear_i) begin
      state_q      <= SV_IDLE;
      step_q       <= '0;
      rot_run_q    <= 1'b0;
      interp_run_q <= 1'b0;
      uw_q         <= 1'b0;
    end else begin
      step_q <= step_q + 5'd1;
      unique case (state_q)
        SV_IDLE: begin
          if (start_i) begin
            state_q <= SV_LAG;
          end
        end
        SV_LAG: begin
          if (!lag_busy) begin
            state_q <= SV_LAG_VEC;
          end
        end
        SV_LAG_VEC: begin
          if (vec_last) begin
            state_q <= SV_FREQ;
            step_q  <= '0;
          end
        end
        SV_FREQ: begin
          if (step_q == 5'd7) begin
            state_q   <= SV_ROT;
            rot_run_q <= 1'b1;
          end
        end
        SV_ROT, SV_ROT2: begin
          if (rot_run_q && rot_m_q == segs && rot_d_q == rot_last_d) begin
            rot_run_q <= 1'b0;
          end
          if (rot_done) begin
            state_q <= rot_second ? SV_PHASE_VEC : SV_CORR_VEC;
          end
        end
        SV_CORR_VEC: begin
          if (vec_last) begin
            state_q <= SV_DIVIDE;
            step_q  <= '0;
          end
        end
        SV_DIVIDE: begin
          if (step_q == 5'd17) begin
            state_q <= SV_SHAPE;
            step_q  <= '0;
          end
        end
        SV_SHAPE: begin
          if (step_q == 5'd4) begin
            state_q <= SV_WEIGHT;
            step_q  <= '0;
          end
        end
        SV_WEIGHT: begin
          if (step_q == 5'd2) begin
            state_q      <= uw_q ? SV_UW_INTERP : SV_INTERP;
            interp_run_q <= 1'b1;
          end
        end
        SV_INTERP: begin
          if (interp_run_q && interp_m_q == segs) begin
            interp_run_q <= 1'b0;
          end
          if (lag2_start) begin
            state_q <= SV_LAG2;
          end
        end
        SV_LAG2: begin
          if (!lag_busy) begin
            state_q <= SV_LAG2_VEC;
          end
        end
        SV_LAG2_VEC: begin
          if (vec_last) begin
            state_q <= SV_FREQ2;
            step_q  <= '0;
          end
        end
        SV_FREQ2: begin
          if (step_q == 5'd7) begin
            state_q   <= SV_ROT2;
            rot_run_q <= 1'b1;
          end
        end
        SV_PHASE_VEC: begin
          if (vec_last) begin
            state_q <= SV_PHASE;
            step_q  <= '0;
          end
        end
        SV_PHASE: begin
          if (step_q == 5'd3) begin
            state_q <= uw_q ? SV_DONE : SV_SNR;
            step_q  <= '0;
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
            step_q  <= '0;
          end
        end
        SV_UW_SETUP: begin
          if (step_q == 5'd3) begin
            state_q   <= SV_ROT;
            rot_run_q <= 1'b1;
          end
        end
        SV_UW_INTERP: begin
          if (interp_run_q && interp_m_q == interp_last) begin
            interp_run_q <= 1'b0;
          end
          if (interp2_valid_q && interp2_m_q == interp_last) begin
            state_q <= SV_UW_VEC;
          end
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

  always_ff @(posedge clk_i) begin
    // rotation issue and collection
    if (clear_i || (state_q inside {SV_FREQ, SV_FREQ2, SV_UW_SETUP})) begin
      rot_d_q     <= '0;
      rot_m_q     <= '0;
      rot_out_d_q <= '0;
      rot_out_m_q <= '0;
      rot_phase_q <= phase_first;
      for (int d = 0; d < 3; d++) begin
        if (state_q != SV_FREQ2) begin
          corr_re_q[d] <= '0;
          corr_im_q[d] <= '0;
        end
      end
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else begin
      if (rot_run_q) begin
        if (rot_m_q == segs) begin
          rot_m_q     <= '0;
          rot_d_q     <= rot_d_q + 2'd1;
          rot_phase_q <= phase_first;
        end else begin
          rot_m_q     <= rot_m_q + 4'd1;
          rot_phase_q <= rot_phase_q + phase_step;
        end
      end
      if (rot_valid) begin
        if (rot_second) begin
          sum_re_q <= sum_re_q + CORR_W'(rot_x);
          sum_im_q <= sum_im_q + CORR_W'(rot_y);
        end else begin
          corr_re_q[rot_out_d_q] <= corr_re_q[rot_out_d_q] + CORR_W'(rot_x);
          corr_im_q[rot_out_d_q] <= corr_im_q[rot_out_d_q] + CORR_W'(rot_y);
        end
        if (rot_out_m_q == segs) begin
          rot_out_m_q <= '0;
          rot_out_d_q <= rot_out_d_q + 2'd1;
        end else begin
          rot_out_m_q <= rot_out_m_q + 4'd1;
        end
      end
    end

    // frequency from lags 1, P/32 and P/16 segments, each unwrapped by the last
    if (state_q == SV_FREQ) begin
      unique case (step_q)
        5'd0: pred_a_q <= 20'(signed'(lag_angle_q[0])) * 20'(signed'({1'b0, lag_a}));
        5'd1: phi_a_q <= pred_a_q + 20'(wrap_a);
        5'd2: phi_b_q <= (phi_a_q <<< 1) + 20'(wrap_b);
        5'd3: dfreq_prod_q <= 42'(phi_b_q) * 42'(signed'({1'b0, recip}));
        5'd4: dfreq_q <= FREQ_W'(dfreq_prod_q >>> 16);
        default: begin
        end
      endcase
    end

    // refined frequency from the interpolated segments, unwrapped by dfreq
    if (state_q == SV_FREQ2) begin
      unique case (step_q)
        5'd0: pred2_prod_q <= (FREQ_W + 4)'(dfreq_q) * (FREQ_W + 4)'(signed'({1'b0, lag_a}));
        5'd1: phi_b_q <= pred2 + 20'(wrap2);
        5'd2: dfreq_prod_q <= 42'(phi_b_q) * 42'(signed'({1'b0, recip}));
        5'd3: dfreq2_q <= FREQ_W'(dfreq_prod_q >>> 16);
        5'd4: freq_q <= (FREQ_W'(det_freq_i) <<< 8) + dfreq2_q;
        default: begin
        end
      endcase
    end

    // Parabola p = (c - a) / (2 (2 b - a - c)) in Q2.14. The preamble lies
    // within half a sample of its lane, so its vertex is held to one sample;
    // the unique word may have drifted further and is allowed two.
    if (state_q == SV_CORR_VEC && vec_last) begin
      num_q      <= (CW + 3)'(vec_mag) - (CW + 3)'(corr_mag_q[0]);
      den_part_q <= ((CW + 3)'(corr_mag_q[1]) <<< 2) - ((CW + 3)'(corr_mag_q[0]) <<< 1);
      last_mag_q <= vec_mag;
    end
    if (state_q == SV_DIVIDE) begin
      if (step_q == 5'd0) begin
        den_q <= den_part_q - ((CW + 3)'(last_mag_q) <<< 1);
        neg_q <= num_q[CW+2];
        rem_q <= num_q[CW+2] ? (CW + 3)'(-num_q) : (CW + 3)'(num_q);
      end else if (step_q == 5'd1) begin
        sat_q  <= uw_q ? ((CW + 4)'(rem_q) >= (CW + 4)'(den_q) <<< 1) : (rem_q >= (CW + 3)'(den_q));
        quot_q <= '0;
      end else if (step_q == 5'd2) begin
        if (rem_q >= (CW + 3)'(den_q)) begin
          rem_q  <= rem_q - (CW + 3)'(den_q);
          quot_q <= 15'd1;
        end
      end else if (step_q <= 5'd16) begin
        rem_q  <= div_bit ? (CW + 3)'(rem_shift - (CW + 4)'(den_q)) : rem_shift[CW+2:0];
        quot_q <= {quot_q[13:0], div_bit};
      end else if (den_q <= 0) begin
        p_q <= '0;
      end else if (sat_q) begin
        p_q <= uw_q ? (neg_q ? -TAU_W'(2 * ONE_Q14 - 1) : TAU_W'(2 * ONE_Q14 - 1))
                    : (neg_q ? -TAU_W'(ONE_Q14) : TAU_W'(ONE_Q14));
      end else begin
        p_q <= neg_q ? -TAU_W'(quot_q) : TAU_W'(quot_q);
      end
    end

    // tau from the vertex table, interpolated between entries
    if (state_q == SV_SHAPE) begin
      unique case (step_q)
        5'd0: p_abs_q <= p_q[TAU_W-1] ? (TAU_W - 1)'(-p_q) : (TAU_W - 1)'(p_q);
        5'd1: begin
          shape_base_q <= SHAPE[shape_index];
          shape_step_q <= SHAPE[6'(shape_index)+6'd1] - SHAPE[shape_index];
          shape_frac_q <= p_abs_q[9:0];
        end
        5'd2: shape_prod_q <= 25'(shape_step_q) * 25'(shape_frac_q);
        5'd3: tau_abs_q <= shape_base_q + (TAU_W - 1)'(shape_prod_q >> 10);
        default: tau_q <= p_q[TAU_W-1] ? -TAU_W'(tau_abs_q) : TAU_W'(tau_abs_q);
      endcase
    end

    // quadratic Lagrange weights at tau for offsets -1, 0 and +1
    if (state_q == SV_WEIGHT) begin
      unique case (step_q)
        5'd0: square_q <= 32'(tau_q) * 32'(tau_q);
        5'd1: tau_square_q <= (TAU_W + 1)'(square_q >>> 14);
        default: begin
          weight_q[0] <= WEIGHT_W'((tau_square_q - (TAU_W + 1)'(tau_q)) >>> 1);
          weight_q[1] <= WEIGHT_W'(ONE_Q14) - WEIGHT_W'(tau_square_q);
          weight_q[2] <= WEIGHT_W'((tau_square_q + (TAU_W + 1)'(tau_q)) >>> 1);
        end
      endcase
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

    // preamble timing and the unique-word read offset, rounded to a sample
    if (state_q == SV_SNR) begin
      tau_pre_q   <= tau_q;
      uw_offset_q <= 2'((tau_q + TAU_W'(ONE_Q14 / 2)) >>> 14);
    end

    // unique-word timing against the preamble, in Q14 samples
    delta_part_q <= (TAU_W + 1)'(tau_q) - (TAU_W + 1)'(tau_pre_q);
    delta_q      <= (TAU_W + 2)'(delta_part_q) + ((TAU_W + 2)'(uw_offset_q) <<< 14);

    // Timing moved back from the preamble centre to symbol 0 by the drift,
    // then the phase at that instant. Symbols are counted, not timed, so the
    // frequency per symbol grows by the drift.
    if (state_q == SV_PHASE) begin
      unique case (step_q)
        5'd0: drift_prod_q <= 24'(drift_q) * 24'(signed'({1'b0, pre_last}));
        5'd1: tau_start_q <= tau_ref - TAU_W'(drift_prod_q >>> 8);
        5'd2: begin
          phase_prod_q <= (FREQ_W + TAU_W)'(freq_q) * (FREQ_W + TAU_W)'(tau_start_q);
          freq_drift_q <= (FREQ_W + 16)'(freq_q) * (FREQ_W + 16)'(drift_q);
        end
        default: begin
          phase_q <= signed'(base_angle_q) + 16'(phase_prod_q >>> 23);
          freq_q  <= freq_q + FREQ_W'(freq_drift_q >>> 22);
        end
      endcase
    end
  end

  // Interpolated segment m: sum over d of weight d times segment d, m
  always_ff @(posedge clk_i) begin
    if (state_q == SV_WEIGHT || state_q == SV_DONE) begin
      interp_m_q <= '0;
    end else if (interp_run_q) begin
      interp_m_q <= interp_m_q + 4'd1;
    end
    interp1_valid_q <= interp_run_q && !clear_i;
    interp1_m_q     <= interp_m_q;
    for (int d = 0; d < 3; d++) begin
      interp1_re_q[d] <= (WEIGHT_W + CW)'(weight_q[d]) * (WEIGHT_W + CW)'(seg_word(
          seg_re_i[d][interp_m_q], shift_i
      ));
      interp1_im_q[d] <= (WEIGHT_W + CW)'(weight_q[d]) * (WEIGHT_W + CW)'(seg_word(
          seg_im_i[d][interp_m_q], shift_i
      ));
    end
    interp2_valid_q <= interp1_valid_q && !clear_i;
    interp2_m_q <= interp1_m_q;
    interp2_re_q <= (WEIGHT_W + CW + 1)'(interp1_re_q[0]) + (WEIGHT_W + CW + 1)'(interp1_re_q[1]);
    interp2_im_q <= (WEIGHT_W + CW + 1)'(interp1_im_q[0]) + (WEIGHT_W + CW + 1)'(interp1_im_q[1]);
    interp2_re_last_q <= interp1_re_q[2];
    interp2_im_last_q <= interp1_im_q[2];
    if (interp2_valid_q) begin
      si_re_q[interp2_m_q] <= saturate(interp_sum_re >>> 14);
      si_im_q[interp2_m_q] <= saturate(interp_sum_im >>> 14);
    end
    if (state_q == SV_DONE) begin
      uw_sum_re_q <= '0;
      uw_sum_im_q <= '0;
    end else if (interp2_valid_q && uw_q) begin
      uw_sum_re_q <= uw_sum_re_q + CORR_W'(saturate(interp_sum_re >>> 14));
      uw_sum_im_q <= uw_sum_im_q + CORR_W'(saturate(interp_sum_im >>> 14));
    end
  end

  // ==========================================================================
  // Unique-word gate and correction
  // ==========================================================================

  assign gate_start = (state_q == SV_PHASE) && (step_q == 5'd3) && !uw_q;
  assign tau_ref    = uw_q ? tau_pre_q : tau_q;
  assign fix_start  = (state_q == SV_UW_VEC) && vec_last;

  pbd_estim_uw u_uw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .pre_i       (pre_i),
      .nsym_i      (nsym_i),
      .gate_start_i(gate_start),
      .sum_re_i    (sum_re_q),
      .sum_im_i    (sum_im_q),
      .shift_i     (shift_i),
      .energy_i    (energy_i),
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
      .drift_o     (fix_drift)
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
  `PBD_ASSERT(lag_when_asked, lag_run_q |-> state_q inside {SV_LAG, SV_INTERP, SV_LAG2})
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
