// ============================================================================
// fv_plan_queue.sv : formal harness, slot queue order and count
// ============================================================================

module fv_plan_queue
  import pbd_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input pbd_cnt_t                  wr_cnt_i,
    input logic                      wr_cnt_valid_i,
    input logic                      flushing_i,
    input pbd_drop_t                 drop_i,
    input logic                      beat_valid_i,
    input logic                      beat_high_i,
    input logic     [AXI_DATA_W-1:0] beat_data_i,
    input logic                      beat_error_i,
    input logic                      check_done_i,
    input pbd_ctx_t                  check_ctx_i,
    input pbd_cnt_t                  check_window_i,
    input logic                      ctx_ready_i
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic     [  COUNT_W-1:0] count;
  logic                     check_valid;
  pbd_desc_t                check_desc;
  logic                     check_error;
  logic                     ctx_valid;
  pbd_ctx_t                 ctx;
  pbd_protect_t             protect;

  pbd_plan_queue #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_cnt_i      (wr_cnt_i),
      .wr_cnt_valid_i(wr_cnt_valid_i),
      .flushing_i    (flushing_i),
      .drop_i        (drop_i),
      .beat_valid_i  (beat_valid_i),
      .beat_high_i   (beat_high_i),
      .beat_data_i   (beat_data_i),
      .beat_error_i  (beat_error_i),
      .count_o       (count),
      .check_valid_o (check_valid),
      .check_desc_o  (check_desc),
      .check_error_o (check_error),
      .check_done_i  (check_done_i),
      .check_ctx_i   (check_ctx_i),
      .check_window_i(check_window_i),
      .ctx_valid_o   (ctx_valid),
      .ctx_ready_i   (ctx_ready_i),
      .ctx_o         (ctx),
      .protect_o     (protect)
  );

  // ==========================================================================
  // Sequence tags
  // ==========================================================================

  // Descriptors are counted as their high halves arrive, checked contexts get
  // consecutive sequence numbers, and the output must return those numbers in
  // order, each once.
  logic [SEQ_W-1:0] fetched_q;
  logic [SEQ_W-1:0] checked_q;
  logic [SEQ_W-1:0] issued_q;
  logic             issue;

  assign issue = ctx_valid && ctx_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= '0;
      checked_q <= '0;
      issued_q  <= '0;
    end else begin
      fetched_q <= fetched_q + SEQ_W'(beat_valid_i && beat_high_i);
      checked_q <= checked_q + SEQ_W'(check_done_i);
      issued_q  <= issued_q + SEQ_W'(issue);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The fetch writes only into free entries, and the check finishes only an
  // entry that is waiting for it
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!beat_valid_i || count < COUNT_W'(DEPTH));
      assume (!check_done_i || check_valid);
      assume (check_ctx_i.seq == checked_q);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [SEQ_W-1:0] waiting;
  logic [SEQ_W-1:0] unchecked;

  assign waiting   = checked_q - issued_q;
  assign unchecked = fetched_q - checked_q;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_order     : assert (!ctx_valid || ctx.seq == issued_q);
      p_no_early  : assert (!ctx_valid || waiting != '0);
      p_count     : assert (SEQ_W'(count) == fetched_q - issued_q);
      p_check     : assert (check_valid == (unchecked != '0));
      p_bounded   : assert (waiting <= SEQ_W'(DEPTH + 1));
    end
  end

endmodule
