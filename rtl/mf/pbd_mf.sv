// ============================================================================
// pbd_mf.sv : root-raised-cosine matched filter, folded over I and Q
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
  localparam int unsigned PIPE_STAGES = LEVELS + 2;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH) + 1;

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;

  // Phase of a beat in the shared arithmetic
  typedef enum logic {
    PHASE_I = 1'b0,
    PHASE_Q = 1'b1
  } phase_e;

  // Output queue entry, reserved when its beat is taken
  typedef struct packed {
    logic         requester;
    pbd_fs_beat_t beat;
  } entry_t;

  // Only the coefficient sets are read from the static configuration
  /* verilator lint_off UNUSEDSIGNAL */
  pbd_static_t unused_cfg;
  pbd_shadow_t [1:0] unused_bank;
  assign unused_cfg  = cfg_i;
  assign unused_bank = bank_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Intake
  // ==========================================================================

  logic [REQUESTERS-1:0][WARM_W-1:0] warm_q;
  logic                              take;
  logic                              compute;
  logic                              second_q;
  logic                              queue_full;
  logic [    WARM_W-1:0]             warm_now;
  logic                              emit;

  // An output beat holds the arithmetic for two cycles, I then Q. Warm-up
  // beats only shift their line and are taken every cycle.
  assign raw_ready_o = !second_q && !queue_full;
  assign take        = raw_valid_i && raw_ready_o;
  assign warm_now    = raw_i.first ? WARM_W'(1) : warm_q[raw_i.requester] + 1'b1;
  assign emit        = !raw_i.cancel && (warm_now >= WARM_W'(MF_TAPS));
  assign compute     = take && (emit || raw_i.cancel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= compute;
    end
  end

  // ==========================================================================
  // Delay lines and warm-up, one per requester
  // ==========================================================================

  logic [REQUESTERS-1:0][MF_TAPS-1:0][SAMPLE_W-1:0] line_i_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0][SAMPLE_W-1:0] line_q_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0]               gap_line_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0]               corr_line_q;
  logic [REQUESTERS-1:0][MF_TAPS-1:0]               unc_line_q;
  logic [   MF_TAPS-1:0]                            gap_window;
  logic [   MF_TAPS-1:0]                            corr_window;
  logic [   MF_TAPS-1:0]                            unc_window;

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
  // Arithmetic slots, one per stage
  // ==========================================================================

  // A line is read in the two cycles after its beat was taken. The next beat
  // that shifts it is taken in the second of them at the earliest, so both
  // halves see the same window.
  logic   [PIPE_STAGES:0] slot_valid_q;
  phase_e                 slot_phase_q     [PIPE_STAGES+1];
  logic                   line_requester_q;
  logic   [          1:0] line_set_q;
  logic   [          1:0] prod_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= {slot_valid_q[PIPE_STAGES-1:0], compute || second_q};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_phase_q[0] <= second_q ? PHASE_Q : PHASE_I;
    for (int s = 1; s <= PIPE_STAGES; s++) begin
      slot_phase_q[s] <= slot_phase_q[s-1];
    end
    if (compute) begin
      line_requester_q <= raw_i.requester;
      line_set_q       <= bank_i[raw_i.tag.epoch].mf_sel;
    end
    prod_set_q <= line_set_q;
  end

  // ==========================================================================
  // Symmetric pre-add
  // ==========================================================================

  logic [MF_TAPS-1:0][SAMPLE_W-1:0] window;
  pre_t                             pre_q  [MF_UNIQUE];

  assign window = (slot_phase_q[0] == PHASE_Q) ? line_q_q[line_requester_q]
                                                : line_i_q[line_requester_q];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < MF_UNIQUE - 1; k++) begin
      pre_q[k] <= PRE_W'($signed(window[k])) + PRE_W'($signed(window[MF_TAPS-1-k]));
    end
    pre_q[MF_UNIQUE-1] <= PRE_W'($signed(window[MF_HALF]));
  end

  // ==========================================================================
  // Products
  // ==========================================================================

  // Line index k holds the sample k beats old, so the oldest sample meets
  // stored tap 0 and index MF_HALF meets the centre tap. The coefficient
  // sets are static while the instance is enabled and feed the multipliers
  // without a register.
  pbd_coef_set_t coef;
  prod_t         prod_q[MF_UNIQUE];

  assign coef = cfg_i.mf_coef[prod_set_q];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < MF_UNIQUE; k++) begin
      prod_q[k] <= pre_q[k] * $signed(coef[k]);
    end
  end

  // ==========================================================================
  // Adder tree, one level per stage
  // ==========================================================================

  // The rounding constant enters at the unpaired leaf of the first level,
  // which spares a rounding stage. The tree cannot overflow, so the sum is
  // the same as rounding after the tree.
  localparam acc_t HALF_LSB = acc_t'(1) <<< (MF_COEF_W - 2);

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
    acc_t partial[SIZE];

    if (l == 0) begin : g_leaf
      for (genvar k = 0; k < SIZE; k++) begin : g_tap
        assign partial[k] = ACC_W'(prod_q[k]);
      end
    end else begin : g_node
      localparam int unsigned BELOW = level_size(l - 1);
      for (genvar k = 0; k < SIZE; k++) begin : g_add
        if (2 * k + 1 < BELOW) begin : g_pair
          always_ff @(posedge clk_i) begin
            partial[k] <= g_level[l-1].partial[2*k] + g_level[l-1].partial[2*k+1];
          end
        end else if (l == 1) begin : g_round
          always_ff @(posedge clk_i) begin
            partial[k] <= g_level[l-1].partial[2*k] + HALF_LSB;
          end
        end else begin : g_pass
          always_ff @(posedge clk_i) begin
            partial[k] <= g_level[l-1].partial[2*k];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Shift and saturate
  // ==========================================================================

  localparam acc_t OUT_MAX = acc_t'((2 ** (FSAMP_W - 1)) - 1);
  localparam acc_t OUT_MIN = -acc_t'(2 ** (FSAMP_W - 1));

  acc_t                      scaled;
  logic signed [FSAMP_W-1:0] result;
  logic                      done_valid;
  phase_e                    done_phase;

  assign scaled     = g_level[LEVELS].partial[0] >>> (MF_COEF_W - 1);
  assign done_valid = slot_valid_q[PIPE_STAGES];
  assign done_phase = slot_phase_q[PIPE_STAGES];

  always_comb begin
    if (scaled > OUT_MAX) begin
      result = OUT_MAX[FSAMP_W-1:0];
    end else if (scaled < OUT_MIN) begin
      result = OUT_MIN[FSAMP_W-1:0];
    end else begin
      result = scaled[FSAMP_W-1:0];
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  // An entry is reserved with the beat information when its beat is taken,
  // gets I and then Q from the arithmetic in order, and leaves once Q is in.
  entry_t       [QUEUE_DEPTH-1:0] entry_q;
  queue_ptr_t                     reserve_ptr_q;
  queue_ptr_t                     done_ptr_q;
  queue_ptr_t                     read_ptr_q;
  logic                           complete;
  logic                           queue_valid;
  logic                           pop;
  entry_t                         head;
  pbd_fs_beat_t                   reserved;

  assign complete    = done_valid && (done_phase == PHASE_Q);
  assign queue_full  = (reserve_ptr_q - read_ptr_q) == queue_ptr_t'(QUEUE_DEPTH);
  assign queue_valid = (read_ptr_q != done_ptr_q);
  assign head        = entry_q[read_ptr_q[QUEUE_PTR_W-2:0]];
  assign pop         = queue_valid && fs_ready_i[head.requester];

  always_comb begin
    reserved        = '0;
    reserved.tag    = raw_i.tag;
    reserved.last   = raw_i.last;
    reserved.cancel = raw_i.cancel;
    if (!raw_i.cancel) begin
      reserved.cnt               = raw_i.cnt - CNT_W'(MF_HALF);
      reserved.gap               = |gap_window;
      reserved.ecc_corrected     = |corr_window;
      reserved.ecc_uncorrectable = |unc_window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_ptr_q <= '0;
      done_ptr_q    <= '0;
      read_ptr_q    <= '0;
    end else begin
      if (compute) begin
        reserve_ptr_q <= reserve_ptr_q + 1'b1;
      end
      if (complete) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // A cancel marker carries no sample
  always_ff @(posedge clk_i) begin
    if (compute) begin
      entry_q[reserve_ptr_q[QUEUE_PTR_W-2:0]].requester <= raw_i.requester;
      entry_q[reserve_ptr_q[QUEUE_PTR_W-2:0]].beat      <= reserved;
    end
    if (done_valid) begin
      if (entry_q[done_ptr_q[QUEUE_PTR_W-2:0]].beat.cancel) begin
        entry_q[done_ptr_q[QUEUE_PTR_W-2:0]].beat.sample <= '0;
      end else if (done_phase == PHASE_Q) begin
        entry_q[done_ptr_q[QUEUE_PTR_W-2:0]].beat.sample.q <= result;
      end else begin
        entry_q[done_ptr_q[QUEUE_PTR_W-2:0]].beat.sample.i <= result;
      end
    end
  end

  assign fs_valid_o[0] = queue_valid && (head.requester == 1'b0);
  assign fs_valid_o[1] = queue_valid && (head.requester == 1'b1);
  assign fs_o          = head.beat;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(reserve_in_room, compute |-> !queue_full)
  `PBD_ASSERT(done_after_reserve, complete |-> (done_ptr_q != reserve_ptr_q))
  `PBD_ASSERT(queue_order, (done_ptr_q - read_ptr_q) <= (reserve_ptr_q - read_ptr_q))
  `PBD_ASSERT(queue_in_range, (reserve_ptr_q - read_ptr_q) <= queue_ptr_t'(QUEUE_DEPTH))
  `PBD_ASSERT(
      halves_in_turn,
      slot_valid_q[0] && (slot_phase_q[0] == PHASE_I) |=> slot_valid_q[0] && (slot_phase_q[0] == PHASE_Q))
  `PBD_ASSERT(no_take_in_second_half, second_q |-> !take)
  `PBD_ASSERT(one_requester_valid, !(fs_valid_o[0] && fs_valid_o[1]))
  `PBD_ASSERT_HANDSHAKE(fs_handshake_0, fs_valid_o[0], fs_ready_i[0], fs_o)
  `PBD_ASSERT_HANDSHAKE(fs_handshake_1, fs_valid_o[1], fs_ready_i[1], fs_o)
  `PBD_ASSERT_KNOWN(valid_known, {raw_ready_o, fs_valid_o})

endmodule
