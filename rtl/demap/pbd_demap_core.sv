// ============================================================================
// pbd_demap_core.sv : max-log metric and LLR pipeline
// ============================================================================

`include "pbd_assert.svh"

module pbd_demap_core
  import pbd_pkg::*;
#(
    localparam int unsigned METRIC_W = 22,
    localparam int unsigned SCALE_W  = 24
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input pbd_mod_e                   mod_i,
    input logic signed [        15:0] weight_i     [4],
    input logic        [METRIC_W-1:0] off_inner_i,
    input logic        [METRIC_W-1:0] off_outer_i,
    input logic        [ SCALE_W-1:0] scale_mant_i,
    input logic        [         5:0] scale_shift_i,

    input logic        valid_i,
    input pbd_symbol_t symbol_i,
    input logic        odd_i,
    input logic        last_i,
    input pbd_end_t    fin_i,

    output logic                valid_o,
    output pbd_llr_beat_t       llr_o,
    output logic          [3:0] inflight_o
);

  localparam int unsigned SLOTS = 16;
  localparam int unsigned LEVELS = 4;
  localparam int unsigned PIPE_STAGES = 4 + LEVELS + 3;
  localparam int unsigned LLR_MAX = 31;

  localparam logic signed [METRIC_W-1:0] METRIC_MIN = {1'b1, {(METRIC_W - 1) {1'b0}}};

  typedef struct packed {
    logic     odd;
    logic     last;
    pbd_end_t fin;
  } tag_t;

  // Point label per metric slot: valid flag and bits b0..b3 (bit 0 is b0).
  // Slots 0-3 hold the 45 degree family at weight 2, 4-7 the same angles at
  // weight 3, 8-11 the 15 degree family (axes for 8PSK), 12-15 the 75 degree
  // family, each at quadrant 0 to 3.
  function automatic logic [4:0] slot_label(input pbd_mod_e modulation, input logic odd,
                                            input int unsigned slot);
    logic [1:0] quadrant;
    logic [2:0] point;
    logic [2:0] gray;
    logic [1:0] outer_bits;
    quadrant = 2'(slot % 4);
    unique case (modulation)
      MOD_PI2BPSK: begin
        if (slot < 4 && quadrant[0] == odd) begin
          return {1'b1, 3'b000, quadrant[1]};
        end
        return '0;
      end
      MOD_QPSK: begin
        if (slot < 4) begin
          return {1'b1, 2'b00, quadrant[1], quadrant[1] ^ quadrant[0]};
        end
        return '0;
      end
      MOD_8PSK: begin
        if (slot < 4) begin
          point = {quadrant, 1'b1};
        end else if (slot >= 8 && slot < 12) begin
          point = {quadrant, 1'b0};
        end else begin
          return '0;
        end
        gray = point ^ (point >> 1);
        return {1'b1, 1'b0, gray[0], gray[1], gray[2]};
      end
      default: begin
        if (slot >= 4 && slot < 8) begin
          outer_bits = 2'b11;
        end else if (slot < 4) begin
          outer_bits = 2'b00;
        end else if (slot < 12) begin
          outer_bits = quadrant[0] ? 2'b01 : 2'b10;
        end else begin
          outer_bits = quadrant[0] ? 2'b10 : 2'b01;
        end
        // b0 b1 = 00, 01, 11, 10 for quadrants 0 to 3, written as {b3, b2, b1, b0}
        return {1'b1, outer_bits[0], outer_bits[1], quadrant[0] ^ quadrant[1], quadrant[1]};
      end
    endcase
  endfunction

  logic     [PIPE_STAGES-1:0] valid_q;
  tag_t                       tag_q   [PIPE_STAGES];
  pbd_mod_e                   mod_q   [PIPE_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PIPE_STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{odd: odd_i, last: last_i, fin: fin_i};
    mod_q[0] <= mod_i;
    for (int s = 1; s < PIPE_STAGES; s++) begin
      tag_q[s] <= tag_q[s-1];
      mod_q[s] <= mod_q[s-1];
    end
  end

  always_comb begin
    inflight_o = '0;
    for (int s = 0; s < PIPE_STAGES; s++) begin
      inflight_o = inflight_o + 4'(valid_q[s]);
    end
  end

  // ==========================================================================
  // Correlations and metrics
  // ==========================================================================

  logic signed [        15:0] in_i_q;
  logic signed [        15:0] in_q_q;
  logic signed [        31:0] prod_i_q[    4];
  logic signed [        31:0] prod_q_q[    4];
  logic signed [        18:0] corr_q  [    4] [2];
  logic signed [METRIC_W-1:0] metric_q[SLOTS];

  function automatic logic signed [18:0] scaled(input logic signed [31:0] value);
    return 19'(value >>> 14);
  endfunction

  always_ff @(posedge clk_i) begin
    in_i_q <= symbol_i.i;
    in_q_q <= symbol_i.q;

    for (int w = 0; w < 4; w++) begin
      prod_i_q[w] <= in_i_q * weight_i[w];
      prod_q_q[w] <= in_q_q * weight_i[w];
    end

    // Families: 45 degrees at weights 2 and 3, 15 and 75 degrees at 0 and 1
    corr_q[0][0] <= scaled(prod_i_q[2]) + scaled(prod_q_q[2]);
    corr_q[0][1] <= scaled(prod_q_q[2]) - scaled(prod_i_q[2]);
    corr_q[1][0] <= scaled(prod_i_q[3]) + scaled(prod_q_q[3]);
    corr_q[1][1] <= scaled(prod_q_q[3]) - scaled(prod_i_q[3]);
    corr_q[2][0] <= scaled(prod_i_q[0]) + scaled(prod_q_q[1]);
    corr_q[2][1] <= scaled(prod_q_q[0]) - scaled(prod_i_q[1]);
    corr_q[3][0] <= scaled(prod_i_q[1]) + scaled(prod_q_q[0]);
    corr_q[3][1] <= scaled(prod_q_q[1]) - scaled(prod_i_q[0]);

    for (int f = 0; f < 4; f++) begin
      for (int q = 0; q < 4; q++) begin
        logic signed [METRIC_W-1:0] twice;
        twice = METRIC_W'(corr_q[f][q%2]) <<< 1;
        if (q >= 2) begin
          twice = -twice;
        end
        metric_q[4*f+q] <= twice - $signed((f == 1) ? off_inner_i : off_outer_i);
      end
    end
  end

  // ==========================================================================
  // Max-log trees
  // ==========================================================================

  // Packed, so synthesis keeps the tree in flops instead of inferring a memory
  logic [LEVELS-1:0][7:0][SLOTS/2-1:0][METRIC_W-1:0] tree_q;

  function automatic logic signed [METRIC_W-1:0] larger(input logic signed [METRIC_W-1:0] a,
                                                        input logic signed [METRIC_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Tree t covers bit t/2 with value t%2
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 8; t++) begin
      for (int n = 0; n < SLOTS / 2; n++) begin
        logic [4:0] label_a;
        logic [4:0] label_b;
        logic signed [METRIC_W-1:0] value_a;
        logic signed [METRIC_W-1:0] value_b;
        label_a = slot_label(mod_q[3], tag_q[3].odd, 2 * n);
        label_b = slot_label(mod_q[3], tag_q[3].odd, 2 * n + 1);
        value_a = (label_a[4] && label_a[t/2] == 1'(t % 2)) ? metric_q[2*n] : METRIC_MIN;
        value_b = (label_b[4] && label_b[t/2] == 1'(t % 2)) ? metric_q[2*n+1] : METRIC_MIN;
        tree_q[0][t][n] <= larger(value_a, value_b);
      end
      for (int l = 1; l < LEVELS; l++) begin
        for (int n = 0; n < (SLOTS >> (l + 1)); n++) begin
          tree_q[l][t][n] <= larger($signed(tree_q[l-1][t][2*n]), $signed(tree_q[l-1][t][2*n+1]));
        end
      end
    end
  end

  // ==========================================================================
  // Scaling and saturation
  // ==========================================================================

  logic signed [          METRIC_W:0] diff_q[4];
  logic signed [METRIC_W+SCALE_W+1:0] prod_q[4];
  logic signed [           LLR_W-1:0] llr_q [4];
  localparam int unsigned PW = METRIC_W + SCALE_W + 2;

  function automatic logic signed [LLR_W-1:0] saturate_llr(input logic signed [PW-1:0] value);
    if (value > $signed(PW'(LLR_MAX))) begin
      return LLR_W'(LLR_MAX);
    end else if (value < -$signed(PW'(LLR_MAX))) begin
      return -LLR_W'(LLR_MAX);
    end
    return value[LLR_W-1:0];
  endfunction

  function automatic logic [2:0] bits_per_symbol(input pbd_mod_e modulation);
    return 3'(modulation) + 3'd1;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < 4; b++) begin
      logic signed [METRIC_W-1:0] best_zero;
      logic signed [METRIC_W-1:0] best_one;
      best_zero = tree_q[LEVELS-1][2*b][0];
      best_one  = tree_q[LEVELS-1][2*b+1][0];
      diff_q[b] <= (METRIC_W + 1)'(best_zero) - (METRIC_W + 1)'(best_one);
      prod_q[b] <= diff_q[b] * $signed({1'b0, scale_mant_i});
      if (tag_q[PIPE_STAGES-2].fin.drop || (32'(b) >= 32'(bits_per_symbol(
              mod_q[PIPE_STAGES-2]
          )))) begin
        llr_q[b] <= '0;
      end else if (scale_shift_i == '0) begin
        llr_q[b] <= saturate_llr(prod_q[b]);
      end else begin
        llr_q[b] <=
            saturate_llr((prod_q[b] + $signed(PW'(1) << (scale_shift_i - 1'b1))) >>> scale_shift_i);
      end
    end
  end

  assign valid_o = valid_q[PIPE_STAGES-1];
  always_comb begin
    llr_o       = '0;
    llr_o.count = bits_per_symbol(mod_q[PIPE_STAGES-1]);
    llr_o.last  = tag_q[PIPE_STAGES-1].last;
    llr_o.fin   = tag_q[PIPE_STAGES-1].fin;
    for (int b = 0; b < 4; b++) begin
      llr_o.llr[b] = llr_q[b];
    end
  end

endmodule
