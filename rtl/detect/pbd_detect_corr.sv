// ============================================================================
// pbd_detect_corr.sv : segment correlation lanes for 33 hypotheses
// ============================================================================

`include "pbd_assert.svh"

module pbd_detect_corr
  import pbd_pkg::*;
#(
    localparam int unsigned LANES_N = SEARCH_HYP,
    localparam int unsigned LANE_W = $clog2(LANES_N),
    localparam int unsigned POS_W = 9,
    localparam int unsigned SUM_W = 19,
    localparam int unsigned PROD_W = 2 * SUM_W,
    localparam int unsigned DIFF_W = 44,
    localparam int unsigned ENERGY_W = 36
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     clear_i,
    input pbd_pre_e pre_i,

    input  logic         sample_valid_i,
    output logic         sample_ready_o,
    input  pbd_fsample_t sample_i,
    output logic         busy_o,

    input  logic        [  LANE_W-1:0] rd_lane_i,
    output logic signed [  DIFF_W-1:0] rd_diff_re_o,
    output logic signed [  DIFF_W-1:0] rd_diff_im_o,
    output logic        [ENERGY_W-1:0] rd_energy_o
);

  localparam int unsigned SLOTS = 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic [LANE_W-1:0] lane;
    sum_t              new_re;
    sum_t              new_im;
    sum_t              old_re;
    sum_t              old_im;
  } stage_t;

  // ==========================================================================
  // Sample phase
  // ==========================================================================

  // One sample every three cycles leaves one cycle per segment that can close
  logic [      1:0] phase_q;
  logic [POS_W-1:0] count_q;
  logic [POS_W-1:0] last_pos;
  logic             accept;

  assign last_pos       = POS_W'(64 * (int'(pre_i) + 1) - 2);
  assign sample_ready_o = (phase_q == 2'd0);
  assign accept         = sample_valid_i && sample_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      phase_q <= '0;
      count_q <= '0;
    end else begin
      phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 2'd1;
      if (accept) begin
        count_q <= count_q + POS_W'(1);
      end
    end
  end

  // ==========================================================================
  // Sample stage: sign sums and power
  // ==========================================================================

  logic                        lane_step_q;
  logic        [    POS_W-1:0] lane_pos_q;
  logic signed [    FSAMP_W:0] sum_iq_q;
  logic signed [    FSAMP_W:0] diff_iq_q;
  logic        [2*FSAMP_W-1:0] power_i_q;
  logic        [2*FSAMP_W-1:0] power_q_q;
  logic                        power_step_q;
  logic        [    POS_W-1:0] power_pos_q;
  logic        [  2*FSAMP_W:0] power_q2;
  logic                        energy_step_q;
  logic        [    POS_W-1:0] energy_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_step_q   <= 1'b0;
      power_step_q  <= 1'b0;
      energy_step_q <= 1'b0;
    end else begin
      lane_step_q   <= accept && !clear_i;
      power_step_q  <= lane_step_q && !clear_i;
      energy_step_q <= power_step_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      lane_pos_q <= count_q;
      sum_iq_q   <= (FSAMP_W + 1)'(sample_i.i) + (FSAMP_W + 1)'(sample_i.q);
      diff_iq_q  <= (FSAMP_W + 1)'(sample_i.i) - (FSAMP_W + 1)'(sample_i.q);
      power_i_q  <= $unsigned((2 * FSAMP_W)'(sample_i.i) * (2 * FSAMP_W)'(sample_i.i));
      power_q_q  <= $unsigned((2 * FSAMP_W)'(sample_i.q) * (2 * FSAMP_W)'(sample_i.q));
    end
    power_pos_q  <= lane_pos_q;
    power_q2     <= (2 * FSAMP_W + 1)'(power_i_q) + (2 * FSAMP_W + 1)'(power_q_q);
    energy_pos_q <= power_pos_q;
  end

  // ==========================================================================
  // Hypothesis lanes
  // ==========================================================================

  // Lane i holds hypothesis h = i - 16; window position n carries its
  // preamble symbol k = (n - i) / 2.
  function automatic logic lane_match(input logic [POS_W-1:0] pos, input logic [POS_W-1:0] lane,
                                      input logic [POS_W-1:0] last);
    logic [POS_W-1:0] offset;
    offset = pos - lane;
    return (pos >= lane) && !offset[0] && (offset <= last);
  endfunction

  sum_t                  acc_re_q     [LANES_N];
  sum_t                  acc_im_q     [LANES_N];
  sum_t                  prev_re_q    [LANES_N];
  sum_t                  prev_im_q    [LANES_N];
  logic   [ LANES_N-1:0] has_prev_q;
  logic   [ENERGY_W-1:0] energy_q     [LANES_N];
  sum_t                  next_re      [LANES_N];
  sum_t                  next_im      [LANES_N];
  stage_t [   SLOTS-1:0] slot_q;
  logic   [   SLOTS-1:0] slot_valid_q;
  logic   [   SLOTS-1:0] slot_take;

  for (genvar lane = 0; lane < LANES_N; lane++) begin : g_lane
    logic [6:0] symbol;
    logic       bit_i;
    logic       bit_q;
    logic       hit;
    logic       seg_end;
    sum_t       term_re;
    sum_t       term_im;

    assign symbol        = 7'((lane_pos_q - POS_W'(lane)) >> 1);
    assign bit_i         = PREAMBLE_BITS[{symbol, 1'b0}];
    assign bit_q         = PREAMBLE_BITS[{symbol, 1'b1}];
    assign hit           = lane_step_q && lane_match(lane_pos_q, POS_W'(lane), last_pos);
    assign seg_end       = (symbol[2:0] == 3'd7);

    // r * conj(p) for p = (1 - 2 bit_i) + j (1 - 2 bit_q): each part adds or
    // subtracts I + Q or I - Q, so one adder per part
    assign term_re       = (bit_i ^ bit_q) ? SUM_W'(diff_iq_q) : SUM_W'(sum_iq_q);
    assign term_im       = (bit_i ^ bit_q) ? SUM_W'(sum_iq_q) : SUM_W'(diff_iq_q);
    assign next_re[lane] = bit_i ? acc_re_q[lane] - term_re : acc_re_q[lane] + term_re;
    assign next_im[lane] = bit_q ? acc_im_q[lane] + term_im : acc_im_q[lane] - term_im;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        has_prev_q[lane] <= 1'b0;
      end else if (clear_i) begin
        has_prev_q[lane] <= 1'b0;
      end else if (hit && seg_end) begin
        has_prev_q[lane] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        acc_re_q[lane] <= '0;
        acc_im_q[lane] <= '0;
        energy_q[lane] <= '0;
      end else begin
        if (hit) begin
          if (seg_end) begin
            acc_re_q[lane]  <= '0;
            acc_im_q[lane]  <= '0;
            prev_re_q[lane] <= next_re[lane];
            prev_im_q[lane] <= next_im[lane];
          end else begin
            acc_re_q[lane] <= next_re[lane];
            acc_im_q[lane] <= next_im[lane];
          end
        end
        if (energy_step_q && lane_match(energy_pos_q, POS_W'(lane), last_pos)) begin
          energy_q[lane] <= energy_q[lane] + ENERGY_W'(power_q2);
        end
      end
    end
  end

  // ==========================================================================
  // Closed segments
  // ==========================================================================

  // Segments close on lanes i, i + 16 and i + 32 with i = (n - 14) mod 16,
  // one per slot, so no slot is written twice by one sample.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic [LANE_W-1:0] lane;
    logic              closes;

    assign lane = LANE_W'({2'(slot), 4'(lane_pos_q - POS_W'(14))});

    assign closes = lane_step_q && (lane <= LANE_W'(LANES_N - 1)) && has_prev_q[lane] && lane_match(
        lane_pos_q, POS_W'(lane), last_pos
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[slot] <= 1'b0;
      end else if (clear_i) begin
        slot_valid_q[slot] <= 1'b0;
      end else if (closes) begin
        slot_valid_q[slot] <= 1'b1;
      end else if (slot_take[slot]) begin
        slot_valid_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (closes) begin
        slot_q[slot].lane   <= lane;
        slot_q[slot].new_re <= next_re[lane];
        slot_q[slot].new_im <= next_im[lane];
        slot_q[slot].old_re <= prev_re_q[lane];
        slot_q[slot].old_im <= prev_im_q[lane];
      end
    end
  end

  // ==========================================================================
  // Differential products
  // ==========================================================================

  logic                     mul_valid_q;
  logic        [LANE_W-1:0] mul_lane_q;
  sum_t                     a_re_q;
  sum_t                     a_im_q;
  sum_t                     b_re_q;
  sum_t                     b_im_q;
  logic                     prod_valid_q;
  logic        [LANE_W-1:0] prod_lane_q;
  logic signed [PROD_W-1:0] prod_rr_q;
  logic signed [PROD_W-1:0] prod_ii_q;
  logic signed [PROD_W-1:0] prod_ir_q;
  logic signed [PROD_W-1:0] prod_ri_q;
  logic                     term_valid_q;
  logic        [LANE_W-1:0] term_lane_q;
  logic signed [  PROD_W:0] term_re_q;
  logic signed [  PROD_W:0] term_im_q;
  logic signed [DIFF_W-1:0] diff_re_q    [LANES_N];
  logic signed [DIFF_W-1:0] diff_im_q    [LANES_N];
  logic        [       1:0] take_slot;

  // Slot 2 is read in the cycle of the next lane update, before that update
  // can overwrite it.
  always_comb begin
    unique case (phase_q)
      2'd2:    take_slot = 2'd0;
      2'd0:    take_slot = 2'd1;
      default: take_slot = 2'd2;
    endcase
    slot_take            = '0;
    slot_take[take_slot] = slot_valid_q[take_slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q  <= 1'b0;
      prod_valid_q <= 1'b0;
      term_valid_q <= 1'b0;
    end else begin
      mul_valid_q  <= |slot_take && !clear_i;
      prod_valid_q <= mul_valid_q && !clear_i;
      term_valid_q <= prod_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_lane_q  <= slot_q[take_slot].lane;
    a_re_q      <= slot_q[take_slot].new_re;
    a_im_q      <= slot_q[take_slot].new_im;
    b_re_q      <= slot_q[take_slot].old_re;
    b_im_q      <= slot_q[take_slot].old_im;
    prod_lane_q <= mul_lane_q;
    prod_rr_q   <= a_re_q * b_re_q;
    prod_ii_q   <= a_im_q * b_im_q;
    prod_ir_q   <= a_im_q * b_re_q;
    prod_ri_q   <= a_re_q * b_im_q;
    term_lane_q <= prod_lane_q;
    term_re_q   <= (PROD_W + 1)'(prod_rr_q) + (PROD_W + 1)'(prod_ii_q);
    term_im_q   <= (PROD_W + 1)'(prod_ir_q) - (PROD_W + 1)'(prod_ri_q);
  end

  for (genvar lane = 0; lane < LANES_N; lane++) begin : g_diff
    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        diff_re_q[lane] <= '0;
        diff_im_q[lane] <= '0;
      end else if (term_valid_q && term_lane_q == LANE_W'(lane)) begin
        diff_re_q[lane] <= diff_re_q[lane] + DIFF_W'(term_re_q);
        diff_im_q[lane] <= diff_im_q[lane] + DIFF_W'(term_im_q);
      end
    end
  end

  assign busy_o = lane_step_q || power_step_q || energy_step_q || (|slot_valid_q) || mul_valid_q || prod_valid_q
                  || term_valid_q;

  // ==========================================================================
  // Result read port
  // ==========================================================================

  assign rd_diff_re_o = diff_re_q[rd_lane_i];
  assign rd_diff_im_o = diff_im_q[rd_lane_i];
  assign rd_energy_o = energy_q[rd_lane_i];

endmodule
