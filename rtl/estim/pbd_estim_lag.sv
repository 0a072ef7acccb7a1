// ============================================================================
// pbd_estim_lag.sv : segment lag products for the frequency estimate
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_lag
  import pbd_pkg::*;
#(
    localparam int unsigned SEG_W = 21,
    localparam int unsigned SEGS  = MAX_PREAMBLE / SEGMENT_LEN,
    localparam int unsigned CW    = 16,
    localparam int unsigned LAG_W = 36,
    localparam int unsigned MUL_A_W = 27,
    localparam int unsigned MUL_B_W = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       clear_i,
    input logic       start_i,
    input logic       refine_start_i,
    input logic [3:0] segs_i,
    input logic [3:0] lag_a_i,
    input logic [3:0] lag_b_i,

    input logic        [SEGS-1:0][SEG_W-1:0] seg_re_i,
    input logic        [SEGS-1:0][SEG_W-1:0] seg_im_i,
    input logic        [     4:0]            shift_i,
    input logic signed [  CW-1:0]            si_re_i [SEGS],
    input logic signed [  CW-1:0]            si_im_i [SEGS],

    output logic signed [MUL_A_W-1:0] mul_a_o,
    output logic signed [MUL_B_W-1:0] mul_b_o,
    input  logic signed [   2*CW-1:0] mul_i,

    output logic                    busy_o,
    output logic signed [LAG_W-1:0] lag_re_o[3],
    output logic signed [LAG_W-1:0] lag_im_o[3]
);

  typedef logic signed [CW-1:0] word_t;
  typedef logic signed [LAG_W-1:0] lag_t;

  function automatic word_t seg_word(input logic [SEG_W-1:0] value, input logic [4:0] shift);
    return word_t'($signed(value) >>> shift);
  endfunction

  // ==========================================================================
  // Lag walk
  // ==========================================================================

  // Sets 0 to 2 take lags of 1, P/32 and P/16, over the on-time segments
  // after start_i and over the interpolated ones after refine_start_i
  logic        lag_run_q;
  logic        interp_q;
  logic  [1:0] lag_sel_q;
  logic  [3:0] lag_m_q;
  logic  [3:0] lag_len;
  logic  [3:0] lag_m_back;
  word_t       lead_re;
  word_t       lead_im;
  word_t       back_re;
  word_t       back_im;

  always_comb begin
    unique case (lag_sel_q)
      2'd0:    lag_len = 4'd1;
      2'd1:    lag_len = lag_a_i;
      default: lag_len = lag_b_i;
    endcase
  end

  assign lag_m_back = lag_m_q - lag_len;

  always_comb begin
    if (interp_q) begin
      lead_re = si_re_i[lag_m_q];
      lead_im = si_im_i[lag_m_q];
      back_re = si_re_i[lag_m_back];
      back_im = si_im_i[lag_m_back];
    end else begin
      lead_re = seg_word(seg_re_i[lag_m_q], shift_i);
      lead_im = seg_word(seg_im_i[lag_m_q], shift_i);
      back_re = seg_word(seg_re_i[lag_m_back], shift_i);
      back_im = seg_word(seg_im_i[lag_m_back], shift_i);
    end
  end

  // ==========================================================================
  // Products
  // ==========================================================================

  // Each term lead times conj(back) takes four products of the shared
  // multiplier, which return MUL_LATENCY cycles after their request:
  // real times real and imaginary times imaginary into the real sum, then
  // imaginary times real and, subtracted, real times imaginary into the
  // imaginary sum. Each request carries its set and product index along.
  localparam int unsigned LAT = MUL_LATENCY;

  logic [    1:0] lag_k_q;
  logic [LAT-1:0] tag_valid_q;
  logic [    1:0] tag_sel_q   [LAT];
  logic [    1:0] tag_k_q     [LAT];
  logic [    1:0] back_sel;
  logic [    1:0] back_k;
  lag_t           product;
  lag_t           lag_re_q    [  3];
  lag_t           lag_im_q    [  3];

  assign back_sel = tag_sel_q[LAT-1];
  assign back_k   = tag_k_q[LAT-1];

  assign product  = LAG_W'(mul_i);

  always_comb begin
    unique case (lag_k_q)
      2'd0: begin
        mul_a_o = MUL_A_W'(lead_re);
        mul_b_o = MUL_B_W'(back_re);
      end
      2'd1: begin
        mul_a_o = MUL_A_W'(lead_im);
        mul_b_o = MUL_B_W'(back_im);
      end
      2'd2: begin
        mul_a_o = MUL_A_W'(lead_im);
        mul_b_o = MUL_B_W'(back_re);
      end
      default: begin
        mul_a_o = MUL_A_W'(lead_re);
        mul_b_o = MUL_B_W'(back_im);
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_run_q   <= 1'b0;
      interp_q    <= 1'b0;
      lag_sel_q   <= '0;
      lag_m_q     <= '0;
      lag_k_q     <= '0;
      tag_valid_q <= '0;
    end else if (clear_i) begin
      lag_run_q   <= 1'b0;
      interp_q    <= 1'b0;
      lag_sel_q   <= '0;
      lag_m_q     <= '0;
      lag_k_q     <= '0;
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= LAT'({tag_valid_q, lag_run_q});
      if (start_i || refine_start_i) begin
        lag_run_q <= 1'b1;
        interp_q  <= refine_start_i;
        lag_sel_q <= 2'd0;
        lag_m_q   <= 4'd1;
        lag_k_q   <= '0;
      end else if (lag_run_q) begin
        lag_k_q <= lag_k_q + 2'd1;
        if (lag_k_q == 2'd3) begin
          if (lag_m_q != segs_i) begin
            lag_m_q <= lag_m_q + 4'd1;
          end else if (lag_sel_q == 2'd0) begin
            lag_sel_q <= 2'd1;
            lag_m_q   <= lag_a_i;
          end else if (lag_sel_q == 2'd1) begin
            lag_sel_q <= 2'd2;
            lag_m_q   <= lag_b_i;
          end else begin
            lag_run_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_sel_q[0] <= lag_sel_q;
    tag_k_q[0]   <= lag_k_q;
    for (int stage = 1; stage < LAT; stage++) begin
      tag_sel_q[stage] <= tag_sel_q[stage-1];
      tag_k_q[stage]   <= tag_k_q[stage-1];
    end
    if (clear_i || start_i || refine_start_i) begin
      for (int l = 0; l < 3; l++) begin
        lag_re_q[l] <= '0;
        lag_im_q[l] <= '0;
      end
    end else if (tag_valid_q[LAT-1]) begin
      unique case (back_k)
        2'd0, 2'd1: lag_re_q[back_sel] <= lag_re_q[back_sel] + product;
        2'd2:       lag_im_q[back_sel] <= lag_im_q[back_sel] + product;
        default:    lag_im_q[back_sel] <= lag_im_q[back_sel] - product;
      endcase
    end
  end

  assign busy_o   = lag_run_q || (tag_valid_q != '0);
  assign lag_re_o = lag_re_q;
  assign lag_im_o = lag_im_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, (start_i || refine_start_i) |-> !busy_o)
  `PBD_ASSERT_KNOWN(busy_known, busy_o)

endmodule
