// ============================================================================
// pbd_estim_blocks.sv : on-time correlation summed in 8-symbol blocks
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_blocks
  import pbd_pkg::*;
#(
    localparam int unsigned TERM_W  = 21,
    localparam int unsigned BLOCK_W = 24,
    localparam int unsigned BLOCKS  = MAX_PREAMBLE / SEGMENT_LEN
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,
    input logic start_i,

    // Term z conj(p) of each on-time point, in symbol order from symbol 1
    input logic                     term_valid_i,
    input logic signed [TERM_W-1:0] term_re_i,
    input logic signed [TERM_W-1:0] term_im_i,

    // Block b sums symbols 8b to 8b + 7, held until the next start
    output logic [BLOCKS-1:0][BLOCK_W-1:0] block_re_o,
    output logic [BLOCKS-1:0][BLOCK_W-1:0] block_im_o,
    output logic [       4:0]              shift_o
);

  localparam int unsigned SYMBOL_W = 7;
  localparam int unsigned INDEX_W = $clog2(BLOCKS);

  typedef logic signed [BLOCK_W-1:0] block_t;

  // ==========================================================================
  // Block sums
  // ==========================================================================

  logic   [SYMBOL_W-1:0] symbol_q;
  logic   [ INDEX_W-1:0] index;
  logic                  block_first;
  block_t                sum_re;
  block_t                sum_im;
  block_t                acc_re_q;
  block_t                acc_im_q;
  block_t                block_re_q  [BLOCKS];
  block_t                block_im_q  [BLOCKS];

  // The first point is symbol 1, so block 0 holds seven symbols
  assign index       = symbol_q[SYMBOL_W-1:SYMBOL_W-INDEX_W];
  assign block_first = (symbol_q[2:0] == 3'd0) || (symbol_q == SYMBOL_W'(1));
  assign sum_re      = (block_first ? block_t'(0) : acc_re_q) + block_t'(term_re_i);
  assign sum_im      = (block_first ? block_t'(0) : acc_im_q) + block_t'(term_im_i);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      symbol_q <= SYMBOL_W'(1);
    end else if (term_valid_i) begin
      symbol_q <= symbol_q + SYMBOL_W'(1);
    end
    if (term_valid_i) begin
      acc_re_q          <= sum_re;
      acc_im_q          <= sum_im;
      block_re_q[index] <= sum_re;
      block_im_q[index] <= sum_im;
    end
  end

  // ==========================================================================
  // Common shift
  // ==========================================================================

  // The OR takes every partial sum, not only the final ones, so the shift
  // may be one step larger than needed but never too small. The magnitudes
  // are one's complement, one below the true value for negative sums, which
  // the headroom of the CORDIC words covers.
  logic               written_q;
  logic [BLOCK_W-1:0] or_q;

  function automatic logic [BLOCK_W-1:0] magnitude(input block_t value);
    return value ^ {BLOCK_W{value[BLOCK_W-1]}};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else begin
      written_q <= term_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      or_q <= '0;
    end else if (written_q) begin
      or_q <= or_q | magnitude(acc_re_q) | magnitude(acc_im_q);
    end
  end

  // Shift that brings every block below 2^14
  always_comb begin
    shift_o = '0;
    for (int b = 14; b < BLOCK_W; b++) begin
      if (or_q[b]) begin
        shift_o = 5'(b - 13);
      end
    end
  end

  for (genvar m = 0; m < BLOCKS; m++) begin : g_out
    assign block_re_o[m] = block_re_q[m];
    assign block_im_o[m] = block_im_q[m];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(no_start_in_pass, start_i |-> !term_valid_i)
  `PBD_ASSERT(symbol_in_range, term_valid_i |-> symbol_q < SYMBOL_W'(MAX_PREAMBLE - 1))
  `PBD_ASSERT_KNOWN(written_known, written_q)

endmodule
