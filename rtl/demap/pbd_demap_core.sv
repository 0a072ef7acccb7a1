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
    input logic signed [        15:0] weight_i        [4],
    input logic        [METRIC_W-1:0] off_inner_i,
    input logic        [METRIC_W-1:0] off_outer_i,
    input logic        [METRIC_W-1:0] inner_less_one_i,
    input logic        [METRIC_W-1:0] outer_less_one_i,
    input logic        [ SCALE_W-1:0] scale_mant_i,
    input logic        [         5:0] scale_shift_i,

    output logic              ready_o,
    // Ready and symbols in flight of the next cycle, for a registered ready
    output logic              ready_next_o,
    output logic        [3:0] inflight_next_o,
    input  logic              valid_i,
    input  pbd_symbol_t       symbol_i,
    input  logic              odd_i,
    input  logic              last_i,
    input  pbd_end_t          fin_i,

    output logic                valid_o,
    output pbd_llr_beat_t       llr_o,
    output logic          [3:0] inflight_o
);

  localparam int unsigned PHASES = 4;
  localparam int unsigned TREES = 8;
  localparam int unsigned CHAIN = 5;
  localparam int unsigned TAG_DEPTH = 4;
  localparam logic [$clog2(TAG_DEPTH+1)-1:0] TAG_FULL = ($clog2(TAG_DEPTH + 1))'(TAG_DEPTH);
  localparam int unsigned LLR_MAX = 31;

  localparam logic signed [METRIC_W-1:0] METRIC_MIN = {1'b1, {(METRIC_W - 1) {1'b0}}};

  typedef logic signed [METRIC_W-1:0] metric_t;

  typedef struct packed {
    logic     last;
    pbd_mod_e modulation;
    pbd_end_t fin;
  } tag_t;

  // Per-cycle state of the shared arithmetic
  typedef struct packed {
    logic [1:0] phase;
    pbd_mod_e   modulation;
    logic       odd;
  } step_t;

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

  // Metric slots per phase, in the order +2 c_plus, -2 c_plus, +2 c_minus,
  // -2 c_minus
  function automatic int unsigned phase_slot(input logic [1:0] phase, input int unsigned metric);
    unique case (phase)
      2'd0: return (metric % 2) * 2 + metric / 2;
      2'd1: return 4 + (metric % 2) * 2 + metric / 2;
      2'd2: return (metric < 2) ? 8 + 2 * metric : 13 + 2 * (metric - 2);
      default: return (metric < 2) ? 12 + 2 * metric : 9 + 2 * (metric - 2);
    endcase
  endfunction

  // ==========================================================================
  // Symbol intake
  // ==========================================================================

  // A symbol holds the arithmetic for four cycles, one phase each. The next
  // symbol is taken in the last phase, so the symbol register is read before
  // it is replaced.
  logic                                  active_q;
  logic                                  active_d;
  logic        [                    1:0] phase_q;
  logic        [                    1:0] phase_d;
  logic signed [                   15:0] in_i_q;
  logic signed [                   15:0] in_q_q;
  pbd_mod_e                              in_mod_q;
  logic                                  in_odd_q;
  logic                                  tag_ready;
  logic                                  tag_valid;
  tag_t                                  tag_head;
  logic        [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic        [$clog2(TAG_DEPTH+1)-1:0] tag_count_d;
  tag_t                                  tag_in;
  logic                                  take;

  assign ready_o = (!active_q || (phase_q == 2'(PHASES - 1))) && tag_ready;
  assign take    = valid_i && ready_o;

  always_comb begin
    active_d = active_q;
    phase_d  = phase_q;
    if (clear_i) begin
      active_d = 1'b0;
      phase_d  = '0;
    end else if (take) begin
      active_d = 1'b1;
      phase_d  = '0;
    end else if (active_q) begin
      active_d = (phase_q != 2'(PHASES - 1));
      phase_d  = phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
    end else begin
      active_q <= active_d;
      phase_q  <= phase_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      in_i_q   <= symbol_i.i;
      in_q_q   <= symbol_i.q;
      in_mod_q <= mod_i;
      in_odd_q <= odd_i;
    end
  end

  assign tag_in = '{last: last_i, modulation: mod_i, fin: fin_i};

  // Slot end information waits in order for its LLRs
  pbd_fifo #(
      .T    (tag_t),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (take),
      .in_ready_o (tag_ready),
      .in_data_i  (tag_in),
      .out_valid_o(tag_valid),
      .out_ready_i(valid_o),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  assign inflight_o = 4'(tag_count);

  // Next count of the tag FIFO, whose clear wins over a push or pop
  always_comb begin
    tag_count_d = tag_count;
    if (clear_i) begin
      tag_count_d = '0;
    end else if (take && !(tag_valid && valid_o)) begin
      tag_count_d = tag_count + 1'b1;
    end else if (!take && tag_valid && valid_o) begin
      tag_count_d = tag_count - 1'b1;
    end
  end

  assign ready_next_o    = (!active_d || (phase_d == 2'(PHASES - 1))) && (tag_count_d != TAG_FULL);
  assign inflight_next_o = 4'(tag_count_d);

  // ==========================================================================
  // Step chain
  // ==========================================================================

  logic  [CHAIN-1:0] step_valid_q;
  step_t [CHAIN-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= '0;
    end else if (clear_i) begin
      step_valid_q <= '0;
    end else begin
      step_valid_q <= {step_valid_q[CHAIN-2:0], active_q};
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= {step_q[CHAIN-2:0], step_t'{phase: phase_q, modulation: in_mod_q, odd: in_odd_q}};
  end

  // ==========================================================================
  // Correlations and metrics
  // ==========================================================================

  // Phase 0 and 1 correlate with the 45 degree points at weights 2 and 3.
  // Phases 2 and 3 each take one product pair of the 15 and 75 degree
  // families, whose sum serves one family and whose difference the other.
  logic signed [15:0] weight_i_side;
  logic signed [15:0] weight_q_side;
  logic signed [31:0] prod_i_q;
  logic signed [31:0] prod_q_q;
  logic signed [18:0] corr_plus_q;
  logic signed [18:0] corr_minus_q;
  metric_t            metric_q      [4];

  always_comb begin
    unique case (phase_q)
      2'd0: begin
        weight_i_side = weight_i[2];
        weight_q_side = weight_i[2];
      end
      2'd1: begin
        weight_i_side = weight_i[3];
        weight_q_side = weight_i[3];
      end
      2'd2: begin
        weight_i_side = weight_i[0];
        weight_q_side = weight_i[1];
      end
      default: begin
        weight_i_side = weight_i[1];
        weight_q_side = weight_i[0];
      end
    endcase
  end

  function automatic logic signed [18:0] scaled(input logic signed [31:0] value);
    return 19'(value >>> 14);
  endfunction

  // The negated metrics use ~(2 c) - (offset - 1), which equals -2 c - offset
  // and needs one adder instead of a negation and a subtract in series.
  function automatic metric_t metric(input logic signed [18:0] corr, input logic negate,
                                     input logic [METRIC_W-1:0] offset,
                                     input logic [METRIC_W-1:0] less_one);
    metric_t twice;
    twice = METRIC_W'(corr) <<< 1;
    if (negate) begin
      return ~twice - $signed(less_one);
    end
    return twice - $signed(offset);
  endfunction

  always_ff @(posedge clk_i) begin
    prod_i_q     <= in_i_q * weight_i_side;
    prod_q_q     <= in_q_q * weight_q_side;

    corr_plus_q  <= scaled(prod_i_q) + scaled(prod_q_q);
    corr_minus_q <= scaled(prod_q_q) - scaled(prod_i_q);

    for (int m = 0; m < 4; m++) begin
      metric_q[m] <= metric(
          (m < 2) ? corr_plus_q : corr_minus_q,
          1'(m % 2),
          (step_q[1].phase == 2'd1) ? off_inner_i : off_outer_i,
          (step_q[1].phase == 2'd1) ? inner_less_one_i : outer_less_one_i
      );
    end
  end

  // ==========================================================================
  // Max-log search
  // ==========================================================================

  // Tree t covers bit t/2 with value t%2. Four candidates per phase, then a
  // running maximum over the four phases.
  metric_t best_q[TREES];
  metric_t acc_q [TREES];

  function automatic metric_t larger(input metric_t a, input metric_t b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < TREES; t++) begin
      metric_t candidate[4];
      for (int m = 0; m < 4; m++) begin
        logic [4:0] label;
        label = slot_label(step_q[2].modulation, step_q[2].odd, phase_slot(step_q[2].phase, m));
        candidate[m] = (label[4] && label[t/2] == 1'(t % 2)) ? metric_q[m] : METRIC_MIN;
      end
      best_q[t] <= larger(larger(candidate[0], candidate[1]), larger(candidate[2], candidate[3]));
    end

    for (int t = 0; t < TREES; t++) begin
      acc_q[t] <= (step_q[3].phase == 2'd0) ? best_q[t] : larger(acc_q[t], best_q[t]);
    end
  end

  // ==========================================================================
  // Scaling and saturation, one bit per cycle
  // ==========================================================================

  localparam int unsigned PW = METRIC_W + SCALE_W + 2;

  logic                     symbol_done;
  logic signed [METRIC_W:0] diff_q        [4];
  logic                     scale_run_q;
  logic        [       1:0] scale_bit_q;
  logic signed [    PW-1:0] scale_prod_q;
  logic                     round_valid_q;
  logic        [       1:0] round_bit_q;
  logic signed [ LLR_W-1:0] llr_q         [4];
  logic                     out_valid_q;

  assign symbol_done = step_valid_q[CHAIN-1] && (step_q[CHAIN-1].phase == 2'(PHASES - 1));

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_run_q   <= 1'b0;
      scale_bit_q   <= '0;
      round_valid_q <= 1'b0;
      round_bit_q   <= '0;
      out_valid_q   <= 1'b0;
    end else if (clear_i) begin
      scale_run_q   <= 1'b0;
      scale_bit_q   <= '0;
      round_valid_q <= 1'b0;
      round_bit_q   <= '0;
      out_valid_q   <= 1'b0;
    end else begin
      scale_run_q   <= symbol_done || (scale_run_q && (scale_bit_q != 2'd3));
      scale_bit_q   <= symbol_done ? 2'd0 : scale_bit_q + 1'b1;
      round_valid_q <= scale_run_q;
      round_bit_q   <= scale_bit_q;
      out_valid_q   <= round_valid_q && (round_bit_q == 2'd3);
    end
  end

  // The differences are formed in one stage, because the running maxima are
  // replaced by the next symbol's first phase in the following cycle.
  always_ff @(posedge clk_i) begin
    if (symbol_done) begin
      for (int b = 0; b < 4; b++) begin
        diff_q[b] <= (METRIC_W + 1)'(acc_q[2*b]) - (METRIC_W + 1)'(acc_q[2*b+1]);
      end
    end

    scale_prod_q <= diff_q[scale_bit_q] * $signed({1'b0, scale_mant_i});

    if (round_valid_q) begin
      if (scale_shift_i == '0) begin
        llr_q[round_bit_q] <= saturate_llr(scale_prod_q);
      end else begin
        llr_q[round_bit_q] <= saturate_llr(
            (scale_prod_q + $signed(PW'(1) << (scale_shift_i - 1'b1))) >>> scale_shift_i);
      end
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  assign valid_o = out_valid_q;

  always_comb begin
    llr_o       = '0;
    llr_o.count = bits_per_symbol(tag_head.modulation);
    llr_o.last  = tag_head.last;
    llr_o.fin   = tag_head.fin;
    for (int b = 0; b < 4; b++) begin
      if (!tag_head.fin.drop && (3'(b) < bits_per_symbol(tag_head.modulation))) begin
        llr_o.llr[b] = llr_q[b];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(output_has_tag, valid_o |-> tag_valid)
  `PBD_ASSERT(take_between_symbols, take |-> !active_q || (phase_q == 2'(PHASES - 1)))
  `PBD_ASSERT(scale_free_on_done, symbol_done |-> !scale_run_q || (scale_bit_q == 2'd3))
  `PBD_ASSERT(
      phases_in_order,
      step_valid_q[0] && (step_q[0].phase != 2'(PHASES - 1)) && !clear_i |=> step_valid_q[0] && (step_q[0].phase != 2'd0))
  `PBD_ASSERT_KNOWN(valid_known, {ready_o, valid_o})
  `PBD_ASSERT(ready_next, 1'b1 |=> ready_o == $past(ready_next_o))
  `PBD_ASSERT(inflight_next, 1'b1 |=> inflight_o == $past(inflight_next_o))

endmodule
