// ============================================================================
// pbd_mf.sv : root-raised-cosine matched filter, one delay line per requester
// ============================================================================

`include "pbd_assert.svh"

module pbd_mf
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_static_t       cfg_i,
    input pbd_shadow_t [1:0] bank_i,

    input  logic          raw_valid_i,
    output logic          raw_ready_o,
    input  pbd_raw_beat_t raw_i,

    // Filtered samples, valid per requester on one shared bus
    output logic         [1:0] fs_valid_o,
    input  logic         [1:0] fs_ready_i,
    output pbd_fs_beat_t       fs_o
);

  localparam int unsigned REQUESTERS = 2;
  localparam int unsigned PRE_W = SAMPLE_W + 1;
  localparam int unsigned PROD_W = PRE_W + MF_COEF_W;
  localparam int unsigned LEVELS = $clog2(MF_UNIQUE);
  localparam int unsigned ACC_W = PROD_W + LEVELS;
  localparam int unsigned WARM_W = $clog2(MF_TAPS + 1);
  localparam int unsigned PIPE_STAGES = LEVELS + 4;
  localparam int unsigned FIFO_DEPTH = PIPE_STAGES + 3;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Beat information that travels beside the arithmetic
  typedef struct packed {
    logic      requester;
    pbd_rtag_t tag;
    pbd_cnt_t  cnt;
    logic      gap;
    logic      last;
    logic      cancel;
    logic      ecc_corrected;
    logic      ecc_uncorrectable;
  } meta_t;

  typedef struct packed {
    logic         requester;
    pbd_fs_beat_t beat;
  } out_t;

  // Only the coefficient sets are read from the static configuration
  /* verilator lint_off UNUSEDSIGNAL */
  pbd_static_t unused_cfg;
  pbd_shadow_t [1:0] unused_bank;
  assign unused_cfg  = cfg_i;
  assign unused_bank = bank_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Delay lines and warm-up, one per requester
  // ==========================================================================

  logic                                             take;
  logic [REQUESTERS-1:0][MF_TAPS-1:0][SAMPLE_W-1:0] line_i_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0][SAMPLE_W-1:0] line_q_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0]               gap_line_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0]               corr_line_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0]               unc_line_q;
  logic [REQUESTERS-1:0][ WARM_W-1:0]               warm_q;
  logic [    WARM_W-1:0]                            warm_now;
  logic [   MF_TAPS-1:0]                            gap_window;
  logic [   MF_TAPS-1:0]                            corr_window;
  logic [   MF_TAPS-1:0]                            unc_window;
  logic                                             emit;

  assign take        = raw_valid_i && raw_ready_o;

  // Beats held in the line after this one, counting it
  assign warm_now    = raw_i.first ? WARM_W'(1) : warm_q[raw_i.requester] + 1'b1;
  assign emit        = !raw_i.cancel && (warm_now >= WARM_W'(MF_TAPS));
  assign gap_window  = {gap_line_q[raw_i.requester][MF_TAPS-2:0], raw_i.gap};
  assign corr_window = {corr_line_q[raw_i.requester][MF_TAPS-2:0], raw_i.ecc_corrected};
  assign unc_window  = {unc_line_q[raw_i.requester][MF_TAPS-2:0], raw_i.ecc_uncorrectable};

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_line
    logic shift;

    assign shift = take && !raw_i.cancel && (raw_i.requester == 1'(r));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        warm_q[r] <= '0;
      end else if (shift) begin
        warm_q[r] <= (warm_now >= WARM_W'(MF_TAPS)) ? WARM_W'(MF_TAPS) : warm_now;
      end
    end

    // Samples need no reset: a request emits nothing until its own warm-up
    // has filled every tap.
    always_ff @(posedge clk_i) begin
      if (shift) begin
        line_i_q[r] <= {line_i_q[r][MF_TAPS-2:0], raw_i.sample.i};
        line_q_q[r] <= {line_q_q[r][MF_TAPS-2:0], raw_i.sample.q};
        gap_line_q[r] <= gap_window;
        corr_line_q[r] <= corr_window;
        unc_line_q[r] <= unc_window;
      end
    end
  end

  // ==========================================================================
  // Stage 1: beat information and coefficient set
  // ==========================================================================

  logic  [PIPE_STAGES:1] valid_q;
  meta_t                 meta_q  [PIPE_STAGES+1];
  logic  [          1:0] set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PIPE_STAGES-1:1], take && (emit || raw_i.cancel)};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_q[1].requester         <= raw_i.requester;
    meta_q[1].tag               <= raw_i.tag;
    meta_q[1].cnt               <= raw_i.cnt - CNT_W'(MF_HALF);
    meta_q[1].gap               <= |gap_window;
    meta_q[1].last              <= raw_i.last;
    meta_q[1].cancel            <= raw_i.cancel;
    meta_q[1].ecc_corrected     <= |corr_window;
    meta_q[1].ecc_uncorrectable <= |unc_window;
    set_q                       <= bank_i[raw_i.tag.epoch].mf_sel;
    for (int s = 2; s <= PIPE_STAGES; s++) begin
      meta_q[s] <= meta_q[s-1];
    end
  end

  // ==========================================================================
  // Stage 2: symmetric pre-add and coefficients
  // ==========================================================================

  pre_t          pre_i_q[MF_UNIQUE];
  pre_t          pre_q_q[MF_UNIQUE];
  pbd_coef_set_t coef_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < MF_UNIQUE - 1; k++) begin
      pre_i_q[k] <= PRE_W'($signed(
          line_i_q[meta_q[1].requester][k]
      )) + PRE_W'($signed(
          line_i_q[meta_q[1].requester][MF_TAPS-1-k]
      ));
      pre_q_q[k] <= PRE_W'($signed(
          line_q_q[meta_q[1].requester][k]
      )) + PRE_W'($signed(
          line_q_q[meta_q[1].requester][MF_TAPS-1-k]
      ));
    end
    pre_i_q[MF_UNIQUE-1] <= PRE_W'($signed(line_i_q[meta_q[1].requester][MF_HALF]));
    pre_q_q[MF_UNIQUE-1] <= PRE_W'($signed(line_q_q[meta_q[1].requester][MF_HALF]));
    coef_q <= cfg_i.mf_coef[set_q];
  end

  // ==========================================================================
  // Stage 3: products
  // ==========================================================================

  // Line index k holds the sample k beats old, so the oldest sample meets
  // stored tap 0 and index MF_HALF meets the centre tap.
  prod_t prod_i_q[MF_UNIQUE];
  prod_t prod_q_q[MF_UNIQUE];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < MF_UNIQUE - 1; k++) begin
      prod_i_q[k] <= pre_i_q[k] * $signed(coef_q[k]);
      prod_q_q[k] <= pre_q_q[k] * $signed(coef_q[k]);
    end
    prod_i_q[MF_UNIQUE-1] <= pre_i_q[MF_UNIQUE-1] * $signed(coef_q[MF_UNIQUE-1]);
    prod_q_q[MF_UNIQUE-1] <= pre_q_q[MF_UNIQUE-1] * $signed(coef_q[MF_UNIQUE-1]);
  end

  // ==========================================================================
  // Stages 4 to 3 + LEVELS: adder tree, one level per stage
  // ==========================================================================

  function automatic int unsigned level_size(int unsigned level);
    int unsigned size;
    size = MF_UNIQUE;
    for (int unsigned l = 0; l < level; l++) begin
      size = (size + 1) / 2;
    end
    return size;
  endfunction

  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int unsigned SIZE = level_size(l);
    acc_t sum_i[SIZE];
    acc_t sum_q[SIZE];

    if (l == 0) begin : g_leaf
      for (genvar k = 0; k < SIZE; k++) begin : g_tap
        assign sum_i[k] = ACC_W'(prod_i_q[k]);
        assign sum_q[k] = ACC_W'(prod_q_q[k]);
      end
    end else begin : g_node
      localparam int unsigned BELOW = level_size(l - 1);
      for (genvar k = 0; k < SIZE; k++) begin : g_add
        if (2 * k + 1 < BELOW) begin : g_pair
          always_ff @(posedge clk_i) begin
            sum_i[k] <= g_level[l-1].sum_i[2*k] + g_level[l-1].sum_i[2*k+1];
            sum_q[k] <= g_level[l-1].sum_q[2*k] + g_level[l-1].sum_q[2*k+1];
          end
        end else begin : g_pass
          always_ff @(posedge clk_i) begin
            sum_i[k] <= g_level[l-1].sum_i[2*k];
            sum_q[k] <= g_level[l-1].sum_q[2*k];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Last stage: round half up, then shift and saturate
  // ==========================================================================

  localparam acc_t HALF_LSB = acc_t'(1) <<< (MF_COEF_W - 2);
  localparam acc_t OUT_MAX = acc_t'((2 ** (FSAMP_W - 1)) - 1);
  localparam acc_t OUT_MIN = -acc_t'(2 ** (FSAMP_W - 1));

  acc_t         round_i_q;
  acc_t         round_q_q;
  acc_t         scaled_i;
  acc_t         scaled_q;
  pbd_fs_beat_t beat;
  out_t         fifo_in;
  out_t         fifo_out;

  always_ff @(posedge clk_i) begin
    round_i_q <= g_level[LEVELS].sum_i[0] + HALF_LSB;
    round_q_q <= g_level[LEVELS].sum_q[0] + HALF_LSB;
  end

  assign scaled_i = round_i_q >>> (MF_COEF_W - 1);
  assign scaled_q = round_q_q >>> (MF_COEF_W - 1);

  function automatic logic signed [FSAMP_W-1:0] saturate(acc_t value);
    if (value > OUT_MAX) begin
      return OUT_MAX[FSAMP_W-1:0];
    end else if (value < OUT_MIN) begin
      return OUT_MIN[FSAMP_W-1:0];
    end
    return value[FSAMP_W-1:0];
  endfunction

  always_comb begin
    beat        = '0;
    beat.tag    = meta_q[PIPE_STAGES].tag;
    beat.last   = meta_q[PIPE_STAGES].last;
    beat.cancel = meta_q[PIPE_STAGES].cancel;
    if (!meta_q[PIPE_STAGES].cancel) begin
      beat.cnt               = meta_q[PIPE_STAGES].cnt;
      beat.gap               = meta_q[PIPE_STAGES].gap;
      beat.ecc_corrected     = meta_q[PIPE_STAGES].ecc_corrected;
      beat.ecc_uncorrectable = meta_q[PIPE_STAGES].ecc_uncorrectable;
      beat.sample.i          = saturate(scaled_i);
      beat.sample.q          = saturate(scaled_q);
    end
    fifo_in.requester = meta_q[PIPE_STAGES].requester;
    fifo_in.beat      = beat;
  end

  // ==========================================================================
  // Output FIFO with credit for every beat in the pipeline
  // ==========================================================================

  logic [FIFO_CNT_W-1:0] fifo_count;
  logic                  fifo_in_ready;
  logic                  fifo_valid;
  logic                  fifo_pop;

  assign raw_ready_o = (32'(fifo_count) + 32'($countones(valid_q))) < FIFO_DEPTH;

  pbd_fifo #(
      .T    (out_t),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (valid_q[PIPE_STAGES]),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign fifo_pop      = fifo_valid && fs_ready_i[fifo_out.requester];
  assign fs_valid_o[0] = fifo_valid && (fifo_out.requester == 1'b0);
  assign fs_valid_o[1] = fifo_valid && (fifo_out.requester == 1'b1);
  assign fs_o          = fifo_out.beat;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(fifo_never_refuses, valid_q[PIPE_STAGES] |-> fifo_in_ready)
  `PBD_ASSERT(one_requester_valid, !(fs_valid_o[0] && fs_valid_o[1]))
  `PBD_ASSERT_HANDSHAKE(fs_handshake_0, fs_valid_o[0], fs_ready_i[0], fs_o)
  `PBD_ASSERT_HANDSHAKE(fs_handshake_1, fs_valid_o[1], fs_ready_i[1], fs_o)
  `PBD_ASSERT_KNOWN(valid_known, {raw_ready_o, fs_valid_o})

endmodule
