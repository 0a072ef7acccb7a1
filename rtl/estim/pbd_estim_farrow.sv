// ============================================================================
// pbd_estim_farrow.sv : cubic Farrow branch on one shared multiplier
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_farrow
  import pbd_pkg::*;
#(
    localparam int unsigned MU_W = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [        1:0] phase_i,
    input logic signed [FSAMP_W-1:0] window_i[4],
    input logic        [   MU_W-1:0] mu_i,

    output logic signed [15:0] y_o
);

  localparam int unsigned WW = FSAMP_W + 5;
  localparam int unsigned AW = WW + 2;
  localparam int unsigned BW = 18;
  localparam int unsigned PROD_W = AW + BW;
  localparam int unsigned KEEP_W = PROD_W - MU_W;
  localparam logic signed [BW-1:0] TWO_THIRDS = 18'sd43691;

  // Frame phases, each named after the multiply it starts
  localparam logic [1:0] PH_SECOND = 2'd0;
  localparam logic [1:0] PH_SCALE = 2'd1;
  localparam logic [1:0] PH_FIRST = 2'd2;
  localparam logic [1:0] PH_THIRD = 2'd3;

  typedef logic signed [WW-1:0] w_t;
  typedef logic signed [AW-1:0] a_t;

  // ==========================================================================
  // Lagrange coefficients
  // ==========================================================================

  // The window is taken at every frame boundary and reduced in place to the
  // cubic scaled by 6: a to w3, c to w2, d to w1 and x to 6 x0.
  w_t a_q;
  w_t b_q;
  w_t c_q;
  w_t d_q;
  w_t e_q;
  w_t x_q;
  w_t xm;
  w_t x0;
  w_t x1;
  w_t x2;

  assign xm = w_t'(window_i[0]);
  assign x0 = w_t'(window_i[1]);
  assign x1 = w_t'(window_i[2]);
  assign x2 = w_t'(window_i[3]);

  always_ff @(posedge clk_i) begin
    unique case (phase_i)
      PH_THIRD: begin
        a_q <= x2 - xm;
        b_q <= x0 - x1;
        c_q <= xm + x1;
        d_q <= (x1 <<< 1) - x0;
        e_q <= (xm <<< 1) + x2;
        x_q <= x0;
      end
      PH_SECOND: begin
        b_q <= (b_q <<< 1) + b_q;
        c_q <= c_q - (x_q <<< 1);
        d_q <= (d_q <<< 1) + d_q;
        x_q <= (x_q <<< 2) + (x_q <<< 1);
      end
      PH_SCALE: begin
        a_q <= a_q + b_q;
        c_q <= (c_q <<< 1) + c_q;
        d_q <= d_q - e_q;
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Horner evaluation
  // ==========================================================================

  // A symbol is in the coefficient frame, then the first and the last
  // Horner frame. Per phase the multiplier and the adder serve:
  //   PH_FIRST   w3 mu (coefficient frame)
  //   PH_THIRD   t1 mu (first frame),  t2 = w3 mu + w2 (coefficient frame)
  //   PH_SECOND  t2 mu (first frame),  y6 = t1 mu + 6 x0 (last frame)
  //   PH_SCALE   y6 2/3 (last frame),  t1 = t2 mu + w1 (first frame)
  // so the sum register holds t1 through PH_FIRST, when the adder is free.
  w_t                       w1_q;
  w_t                       x6_q;
  w_t                       x6_late_q;
  a_t                       sum_q;
  logic signed [KEEP_W-1:0] prod_q;
  a_t                       mul_a;
  logic signed [    BW-1:0] mul_b;
  logic signed [PROD_W-1:0] product;
  a_t                       addend;
  a_t                       sum;

  assign mul_a   = (phase_i == PH_FIRST) ? a_t'(a_q) : sum_q;
  assign mul_b   = (phase_i == PH_SCALE) ? TWO_THIRDS : BW'(signed'({1'b0, mu_i}));
  assign product = PROD_W'(mul_a) * PROD_W'(mul_b);

  always_comb begin
    unique case (phase_i)
      PH_THIRD: addend = a_t'(c_q);
      PH_SCALE: addend = a_t'(w1_q);
      default:  addend = a_t'(x6_late_q);
    endcase
  end

  assign sum = a_t'(prod_q) + addend;

  always_ff @(posedge clk_i) begin
    prod_q <= KEEP_W'(product >>> MU_W);

    // t2 and t1 wrap at the coefficient width like the registers they replace
    unique case (phase_i)
      PH_THIRD, PH_SCALE: sum_q <= a_t'(w_t'(sum));
      PH_SECOND:          sum_q <= sum;
      default: begin
      end
    endcase

    if (phase_i == PH_THIRD) begin
      w1_q      <= d_q;
      x6_q      <= x_q;
      x6_late_q <= x6_q;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  // prod_q holds y6 2/3 >> 14 in PH_FIRST. The output is 4 times the
  // filtered sample, saturated to 16 bits.
  logic signed [WW+2:0] y_scaled;

  assign y_scaled = (WW + 3)'(prod_q >>> 2);

  always_comb begin
    if (y_scaled > 32767) begin
      y_o = 16'sh7FFF;
    end else if (y_scaled < -32767) begin
      y_o = -16'sh7FFF;
    end else begin
      y_o = 16'(y_scaled);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_KNOWN(phase_known, phase_i)

endmodule
