// ============================================================================
// pbd_rrec_rmw.sv : saturating row read-modify-write with forwarding
// ============================================================================

`include "pbd_assert.svh"

module pbd_rrec_rmw
  import pbd_pkg::*;
#(
    parameter int unsigned CURSORS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic kill_i,
    input logic buf_idx_i,

    // Completed segments from the cursors
    input  logic [CURSORS-1:0]                       seg_valid_i,
    output logic [CURSORS-1:0]                       seg_take_o,
    input  logic [CURSORS-1:0][ROW_W-1:0]            seg_row_i,
    input  logic [CURSORS-1:0][LANES-1:0][LLR_W-1:0] seg_data_i,

    // Buffer clear, one row per cycle
    input logic                     clear_valid_i,
    input logic         [ROW_W-1:0] clear_row_i,
    input pbd_llr_row_t             clear_data_i,

    // LLR store
    output pbd_llr_rd_t  rd_o,
    input  pbd_llr_rsp_t rsp_i,
    output pbd_llr_wr_t  wr_o,

    output logic           busy_o,
    output pbd_ecc_event_t ecc_o
);

  // The read leaves one cycle after its issue, from a register, sees the
  // writes issued before its own cycle and returns LLR_RD_LAT cycles later.
  // It never leaves in the cycle that writes its row (the hold below), so
  // only the sums written in the current and the previous cycle can be
  // missing from the word read, and only those two are forwarded.
  localparam int unsigned HISTORY = LLR_RD_LAT;
  localparam int unsigned READ_STAGES = LLR_RD_LAT + 1;
  localparam int unsigned LAST = READ_STAGES - 1;

  localparam logic signed [APP_W:0] APP_MAX = (APP_W + 1)'(127);
  localparam logic signed [APP_W:0] APP_MIN = -(APP_W + 1)'(127);

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic                                         issue;
  logic                                         row_written;
  logic [    CURSORS-1:0]                       take;
  logic [      ROW_W-1:0]                       pick_row;
  logic [      LANES-1:0][LLR_W-1:0]            pick_seg;

  logic [READ_STAGES-1:0]                       stage_valid_q;
  logic [READ_STAGES-1:0][ROW_W-1:0]            stage_row_q;
  logic [READ_STAGES-1:0][LANES-1:0][LLR_W-1:0] stage_seg_q;

  // The two-port macro leaves a read of the row written in the same cycle
  // undefined, ECC flags included, so such a read waits one cycle. The read
  // leaves in the next cycle, which writes the sum of the last stage.
  assign row_written = stage_valid_q[LAST] && (stage_row_q[LAST] == pick_row);
  assign issue = (seg_valid_i != '0) && !clear_valid_i && !row_written;

  // Lowest cursor first
  always_comb begin
    take     = '0;
    pick_row = '0;
    pick_seg = '0;
    for (int cursor = CURSORS - 1; cursor >= 0; cursor--) begin
      if (seg_valid_i[cursor]) begin
        take         = '0;
        take[cursor] = issue;
        pick_row     = seg_row_i[cursor];
        pick_seg     = seg_data_i[cursor];
      end
    end
  end

  assign seg_take_o = take;

  // ==========================================================================
  // Read stages
  // ==========================================================================

  // Stage 0 is the read cycle, and the word read arrives in the last stage.
  // The rows are reset, so that the read row is known while no read leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_row_q   <= '0;
    end else begin
      stage_row_q <= {stage_row_q[READ_STAGES-2:0], pick_row};
      if (kill_i) begin
        stage_valid_q <= '0;
      end else begin
        stage_valid_q <= {stage_valid_q[READ_STAGES-2:0], issue};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_seg_q <= {stage_seg_q[READ_STAGES-2:0], pick_seg};
  end

  assign rd_o.valid   = stage_valid_q[0];
  assign rd_o.buf_idx = buf_idx_i;
  assign rd_o.row     = stage_row_q[0];

  // ==========================================================================
  // Forwarding and saturating add
  // ==========================================================================

  logic         [HISTORY-1:0]            valid_q;
  logic         [HISTORY-1:0][ROW_W-1:0] row_q;
  pbd_llr_row_t [HISTORY-1:0]            data_q;
  pbd_llr_row_t                          base;
  logic                                  forwarded;
  logic                                  ecc_taken;
  pbd_llr_row_t                          sum;

  // Entry 0 is the write stage, older writes follow
  always_comb begin
    base      = rsp_i.data;
    forwarded = 1'b0;
    for (int age = HISTORY - 1; age >= 0; age--) begin
      if (valid_q[age] && (row_q[age] == stage_row_q[LAST])) begin
        base      = data_q[age];
        forwarded = 1'b1;
      end
    end
  end

  always_comb begin
    logic signed [APP_W:0] lane_sum;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_sum = (APP_W + 1)'($signed(base[lane])) + (APP_W + 1)'($signed(stage_seg_q[LAST][lane]));
      if (lane_sum > APP_MAX) begin
        sum[lane] = APP_W'(APP_MAX);
      end else if (lane_sum < APP_MIN) begin
        sum[lane] = APP_W'(APP_MIN);
      end else begin
        sum[lane] = APP_W'(lane_sum);
      end
    end
  end

  // ==========================================================================
  // Write stage and history
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (kill_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[HISTORY-2:0], clear_valid_i || stage_valid_q[LAST]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_valid_i) begin
      row_q[0]  <= clear_row_i;
      data_q[0] <= clear_data_i;
    end else begin
      row_q[0]  <= stage_row_q[LAST];
      data_q[0] <= sum;
    end
    for (int age = 1; age < HISTORY; age++) begin
      row_q[age]  <= row_q[age-1];
      data_q[age] <= data_q[age-1];
    end
  end

  assign wr_o.valid          = valid_q[0];
  assign wr_o.buf_idx        = buf_idx_i;
  assign wr_o.row            = row_q[0];
  assign wr_o.data           = data_q[0];

  assign busy_o              = (stage_valid_q != '0) || valid_q[0];

  // A forwarded read's word is overwritten unused, so its ECC flags are dropped
  assign ecc_taken           = stage_valid_q[LAST] && rsp_i.valid && !forwarded;
  assign ecc_o.corrected     = ecc_taken && rsp_i.ecc_corrected;
  assign ecc_o.uncorrectable = ecc_taken && rsp_i.ecc_uncorrectable;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(read_answered, stage_valid_q[LAST] |-> rsp_i.valid)
  `PBD_ASSERT(no_read_of_written_row, rd_o.valid |-> !(wr_o.valid && (wr_o.row == rd_o.row)))
  `PBD_ASSERT(clear_alone, clear_valid_i |-> !stage_valid_q[LAST])
  `PBD_ASSERT(one_take, $onehot0(seg_take_o))
  `PBD_ASSERT_KNOWN(write_valid_known, wr_o.valid)

  `PBD_COVER(forward_from_write,
             stage_valid_q[LAST] && valid_q[0] && (row_q[0] == stage_row_q[LAST]))
  `PBD_COVER(
      forward_from_older,
      stage_valid_q[LAST] && valid_q[1] && (row_q[1] == stage_row_q[LAST]) && !(valid_q[0] && (row_q[0] == stage_row_q[LAST])))

endmodule
