// ============================================================================
// pbd_estim_farrow.sv : optimized cubic Farrow branch on one multiplier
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

  localparam int unsigned PAIR_W = FSAMP_W + 1;
  localparam int unsigned COEF_W = 7;
  localparam int unsigned TERM_W = PAIR_W + COEF_W;
  localparam int unsigned SUM_W = TERM_W + 1;
  localparam int unsigned PROD_W = SUM_W + MU_W;
  localparam int unsigned ORDERS = 4;

  // Frame phases, each named after the step it ends
  localparam logic [1:0] PH_TERMS = 2'd0;
  localparam logic [1:0] PH_BRANCHES = 2'd1;
  localparam logic [1:0] PH_FIRST = 2'd2;
  localparam logic [1:0] PH_WINDOW = 2'd3;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Branch m weighs the inner pair (x0, x1) and the outer pair (xm, x2) of
  // the window, as sums for even m and differences for odd m, in 1/32. The
  // constants minimize the squared error over the signal band at every
  // roll-off.
  localparam coef_t INNER[ORDERS] = '{7'sd18, 7'sd35, -7'sd11, -7'sd21};
  localparam coef_t OUTER[ORDERS] = '{-7'sd3, -7'sd2, 7'sd12, 7'sd8};

  // ==========================================================================
  // Window pairs
  // ==========================================================================

  pair_t inner_sum_q;
  pair_t outer_sum_q;
  pair_t inner_diff_q;
  pair_t outer_diff_q;
  logic signed [MU_W-1:0] u_q;
  logic signed [MU_W-1:0] u_late_q;

  always_ff @(posedge clk_i) begin
    if (phase_i == PH_WINDOW) begin
      inner_sum_q  <= pair_t'(window_i[1]) + pair_t'(window_i[2]);
      outer_sum_q  <= pair_t'(window_i[0]) + pair_t'(window_i[3]);
      inner_diff_q <= pair_t'(window_i[2]) - pair_t'(window_i[1]);
      outer_diff_q <= pair_t'(window_i[3]) - pair_t'(window_i[0]);
      u_q          <= {~mu_i[MU_W-1], mu_i[MU_W-2:0]};
      u_late_q     <= u_q;
    end
  end

  // ==========================================================================
  // Sub-filter branches
  // ==========================================================================

  term_t inner_term_q   [ORDERS];
  term_t outer_term_q   [ORDERS];
  sum_t  branch_q       [ORDERS];
  sum_t  branch0_late_q;

  always_ff @(posedge clk_i) begin
    if (phase_i == PH_TERMS) begin
      for (int m = 0; m < ORDERS; m++) begin
        if (m % 2 == 0) begin
          inner_term_q[m] <= term_t'(inner_sum_q) * term_t'(INNER[m]);
          outer_term_q[m] <= term_t'(outer_sum_q) * term_t'(OUTER[m]);
        end else begin
          inner_term_q[m] <= term_t'(inner_diff_q) * term_t'(INNER[m]);
          outer_term_q[m] <= term_t'(outer_diff_q) * term_t'(OUTER[m]);
        end
      end
      branch0_late_q <= branch_q[0];
    end
    if (phase_i == PH_BRANCHES) begin
      for (int m = 0; m < ORDERS; m++) begin
        branch_q[m] <= sum_t'(inner_term_q[m]) + sum_t'(outer_term_q[m]);
      end
    end
  end

  // ==========================================================================
  // Horner evaluation in u = mu - 1/2
  // ==========================================================================

  // A symbol's three Horner products fall in phases 2, 0 and 3 of its next
  // two frames, and each sum in the cycle after its product, so the symbols
  // of three frames share the multiplier and the adder without a clash:
  //   PH_FIRST     v3 u                (frame 0)
  //   PH_WINDOW    h2 = v3 u + v2      (frame 0),  h1 u (frame 1)
  //   PH_TERMS     h2 u                (frame 1),  y = h1 u + v0 (frame 2)
  //   PH_BRANCHES  h1 = h2 u + v1      (frame 1)
  sum_t                     horner_q;
  sum_t                     prod_q;
  sum_t                     out_q;
  sum_t                     mul_a;
  logic signed [  MU_W-1:0] mul_b;
  logic signed [PROD_W-1:0] product;
  sum_t                     addend;
  sum_t                     sum;

  assign mul_a   = (phase_i == PH_FIRST) ? branch_q[3] : horner_q;
  assign mul_b   = (phase_i == PH_FIRST) ? u_q : u_late_q;
  assign product = PROD_W'(mul_a) * PROD_W'(mul_b);

  always_comb begin
    unique case (phase_i)
      PH_WINDOW:   addend = branch_q[2];
      PH_BRANCHES: addend = branch_q[1];
      default:     addend = branch0_late_q;
    endcase
  end

  assign sum = prod_q + addend;

  always_ff @(posedge clk_i) begin
    if (phase_i != PH_BRANCHES) begin
      prod_q <= SUM_W'(product >>> MU_W);
    end
    if (phase_i == PH_WINDOW || phase_i == PH_BRANCHES) begin
      horner_q <= sum;
    end
    if (phase_i == PH_TERMS) begin
      out_q <= sum;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  // out_q holds 32 times the filtered sample from PH_BRANCHES to PH_TERMS.
  // The output is 4 times the filtered sample, saturated to 16 bits.
  logic signed [SUM_W-4:0] y_scaled;

  assign y_scaled = (SUM_W - 3)'(out_q >>> 3);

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
