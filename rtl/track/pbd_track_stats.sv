// ============================================================================
// pbd_track_stats.sv : known-symbol block sums and energy totals
// ============================================================================

`include "pbd_assert.svh"

module pbd_track_stats
  import pbd_pkg::*;
  import pbd_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                       valid_i,
    input pbd_symbol_t                symbol_i,
    input logic        [         1:0] ref_i,
    input logic                       first_i,
    input logic                       end_i,
    input logic                       long_i,
    input logic                       full_i,
    input logic                       anchor_i,
    input logic        [CENTRE_W-1:0] centre_i,

    output logic [ACC_W-1:0] coherent_o,
    output logic [ACC_W-1:0] noise_long_o,
    output logic [ACC_W-1:0] noise_short_o,
    output logic [      8:0] blocks_long_o,
    output logic [      8:0] blocks_short_o,
    output logic             idle_o,

    output logic                       anchor_valid_o,
    output logic signed [        15:0] anchor_x_o,
    output logic signed [        15:0] anchor_y_o,
    output logic        [CENTRE_W-1:0] anchor_centre_o
);

  // Stages after the input register. One squarer takes the block's I sum
  // and then its Q sum in the next cycle, and the power is formed once the
  // second square has left it.
  localparam int unsigned SQUARE_LATENCY = 1;
  localparam int unsigned STAGE_ACC = 2;
  localparam int unsigned STAGE_SUM = STAGE_ACC + 1;
  localparam int unsigned STAGE_SQUARE_Q = STAGE_SUM + 1;
  localparam int unsigned STAGE_POWER = STAGE_SQUARE_Q + SQUARE_LATENCY;
  localparam int unsigned STAGE_BLOCK = STAGE_POWER + 1;
  localparam int unsigned STAGE_TOTAL = STAGE_BLOCK + 1;
  localparam int unsigned DEPTH = STAGE_TOTAL + 1;

  typedef struct packed {
    logic                first;
    logic                last;
    logic                long_block;
    logic                full;
    logic                anchor;
    logic [CENTRE_W-1:0] centre;
  } tag_t;

  logic [DEPTH-1:0] valid_q;
  tag_t             tag_q   [DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{
        first: first_i,
        last: end_i,
        long_block: long_i,
        full: full_i,
        anchor: anchor_i,
        centre: centre_i
    };
    for (int s = 1; s < DEPTH; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // ==========================================================================
  // Known-symbol removal
  // ==========================================================================

  logic signed [13:0] in_i_q;
  logic signed [13:0] in_q_q;
  logic        [ 1:0] ref_q;
  logic signed [14:0] z_i_q    [1:2];
  logic signed [14:0] z_q_q    [1:2];
  logic        [27:0] sq_i_q;
  logic        [27:0] sq_q_q;
  logic        [28:0] energy_q;

  function automatic logic signed [14:0] signed_term(input logic negative,
                                                     input logic signed [13:0] value);
    return negative ? -15'(value) : 15'(value);
  endfunction

  // z = y conj(p) sqrt(2) with p a unit-energy QPSK point
  always_ff @(posedge clk_i) begin
    in_i_q <= 14'(symbol_i.i >>> 2);
    in_q_q <= 14'(symbol_i.q >>> 2);
    ref_q <= ref_i;

    z_i_q[1] <= signed_term(ref_q[0], in_i_q) + signed_term(ref_q[1], in_q_q);
    z_q_q[1] <= signed_term(ref_q[0], in_q_q) - signed_term(ref_q[1], in_i_q);
    sq_i_q <= in_i_q * in_i_q;
    sq_q_q <= in_q_q * in_q_q;

    z_i_q[2] <= z_i_q[1];
    z_q_q[2] <= z_q_q[1];
    energy_q <= 29'(sq_i_q) + 29'(sq_q_q);
  end

  // ==========================================================================
  // Block accumulation
  // ==========================================================================

  logic signed [     18:0] sum_i_q;
  logic signed [     18:0] sum_q_q;
  logic signed [     18:0] sum_q_hold_q;
  logic        [     32:0] block_energy_q;
  logic signed [     18:0] square_in;
  logic signed [     37:0] square_q;
  logic signed [     37:0] sq_sum_i_q;
  logic        [     32:0] energy_blk_q   [STAGE_SQUARE_Q:STAGE_BLOCK];
  logic        [     38:0] power_q;
  logic        [ACC_W-1:0] coherent_blk_q;
  logic        [ACC_W-1:0] noise_blk_q;
  logic                    sum_end;
  logic                    square_end;

  // Block ends are at least two cycles apart, so one multiplier squares the
  // I sum and then the held Q sum.
  assign sum_end    = valid_q[STAGE_SUM] && tag_q[STAGE_SUM].last;
  assign square_end = valid_q[STAGE_SQUARE_Q] && tag_q[STAGE_SQUARE_Q].last;
  assign square_in  = square_end ? sum_q_hold_q : sum_i_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[STAGE_ACC]) begin
      sum_i_q <= tag_q[STAGE_ACC].first ? 19'(z_i_q[2]) : sum_i_q + 19'(z_i_q[2]);
      sum_q_q <= tag_q[STAGE_ACC].first ? 19'(z_q_q[2]) : sum_q_q + 19'(z_q_q[2]);
      block_energy_q <= tag_q[STAGE_ACC].first ? 33'(energy_q) : block_energy_q + 33'(energy_q);
    end

    sum_q_hold_q <= sum_q_q;
    square_q <= square_in * square_in;
    energy_blk_q[STAGE_SQUARE_Q] <= block_energy_q;
    for (int s = STAGE_SQUARE_Q + 1; s <= STAGE_BLOCK; s++) begin
      energy_blk_q[s] <= energy_blk_q[s-1];
    end

    // I squared waits one cycle for Q squared
    sq_sum_i_q <= square_q;
    power_q <= 39'(sq_sum_i_q) + 39'(square_q);

    // Coherent power |S|^2 / (2 B) for blocks of 16 and 4 symbols
    coherent_blk_q <= ACC_W'(power_q >> (tag_q[STAGE_BLOCK].long_block ? 5 : 3));
    noise_blk_q <= ACC_W'(energy_blk_q[STAGE_BLOCK])
                 - ACC_W'(power_q >> (tag_q[STAGE_BLOCK].long_block ? 5 : 3));
  end

  // ==========================================================================
  // Totals
  // ==========================================================================

  logic [ACC_W-1:0] coherent_q;
  logic [ACC_W-1:0] noise_long_q;
  logic [ACC_W-1:0] noise_short_q;
  logic [      8:0] blocks_long_q;
  logic [      8:0] blocks_short_q;
  logic             total_en;

  assign total_en = valid_q[STAGE_TOTAL] && tag_q[STAGE_TOTAL].last && tag_q[STAGE_TOTAL].full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coherent_q     <= '0;
      noise_long_q   <= '0;
      noise_short_q  <= '0;
      blocks_long_q  <= '0;
      blocks_short_q <= '0;
    end else if (clear_i) begin
      coherent_q     <= '0;
      noise_long_q   <= '0;
      noise_short_q  <= '0;
      blocks_long_q  <= '0;
      blocks_short_q <= '0;
    end else if (total_en) begin
      coherent_q <= coherent_q + coherent_blk_q;
      if (tag_q[STAGE_TOTAL].long_block) begin
        noise_long_q  <= noise_long_q + noise_blk_q;
        blocks_long_q <= blocks_long_q + 1'b1;
      end else begin
        noise_short_q  <= noise_short_q + noise_blk_q;
        blocks_short_q <= blocks_short_q + 1'b1;
      end
    end
  end

  assign coherent_o     = coherent_q;
  assign noise_long_o   = noise_long_q;
  assign noise_short_o  = noise_short_q;
  assign blocks_long_o  = blocks_long_q;
  assign blocks_short_o = blocks_short_q;
  assign idle_o         = (valid_q == '0);

  // ==========================================================================
  // Anchor block sums
  // ==========================================================================

  function automatic logic signed [15:0] clip16(input logic signed [18:0] value);
    if (value > 19'sd32767) begin
      return 16'sh7FFF;
    end else if (value < -19'sd32767) begin
      return -16'sh7FFF;
    end
    return value[15:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_valid_o <= 1'b0;
    end else begin
      anchor_valid_o <= sum_end && tag_q[STAGE_SUM].anchor && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    anchor_x_o      <= clip16(sum_i_q >>> (tag_q[STAGE_SUM].long_block ? 3 : 1));
    anchor_y_o      <= clip16(sum_q_q >>> (tag_q[STAGE_SUM].long_block ? 3 : 1));
    anchor_centre_o <= tag_q[STAGE_SUM].centre;
  end

  `PBD_ASSERT(block_rate, square_end |-> !sum_end)

endmodule
