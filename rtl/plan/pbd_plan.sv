// ============================================================================
// pbd_plan.sv : descriptor fetch, checks, code parameters, slot queue
// ============================================================================

`include "pbd_assert.svh"

module pbd_plan
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only the enable, the descriptor ring and the payload slot are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pbd_static_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input pbd_flush_t  flush_i,
    input pbd_drop_t   drop_i,
    input pbd_cnt_t    wr_cnt_i,
    input logic        wr_cnt_valid_i,

    input  logic [15:0] desc_prod_i,
    output logic [15:0] desc_cons_o,

    // AXI4 read channels
    output logic       ar_valid_o,
    input  logic       ar_ready_i,
    output pbd_axi_a_t ar_o,
    input  logic       r_valid_i,
    output logic       r_ready_o,
    input  pbd_axi_r_t r_i,

    // Superframe change handshake with pbd_ctrl
    output pbd_sf_req_t    sf_req_o,
    input  logic           sf_ack_i,
    input  logic           epoch_i,
    output pbd_epoch_evt_t issue_o,

    output logic     ctx_valid_o,
    input  logic     ctx_ready_i,
    output pbd_ctx_t ctx_o,

    output pbd_protect_t protect_o,
    output logic         idle_o
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned BURST_DESCS = 8;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic      [   COUNT_W-1:0] queue_count;
  logic                       beat_valid;
  logic                       beat_high;
  logic      [AXI_DATA_W-1:0] beat_data;
  logic                       beat_error;
  logic                       check_valid;
  pbd_desc_t                  check_desc;
  logic                       check_error;
  logic                       check_done;
  pbd_ctx_t                   check_ctx;
  pbd_cnt_t                   check_window;

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  // The ring settings are registered before the 40-bit address add because the
  // port carries most of a cycle of input delay. They only change while the
  // instance is disabled, so the extra cycle is not seen.
  logic                       enable_q;
  logic      [AXI_ADDR_W-1:0] desc_base_q;
  logic      [          15:0] desc_size_q;
  logic      [           1:0] pay_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= 1'b0;
      desc_base_q <= '0;
      desc_size_q <= '0;
      pay_slot_q  <= '0;
    end else begin
      enable_q    <= cfg_i.enable;
      desc_base_q <= cfg_i.desc_base;
      desc_size_q <= cfg_i.desc_size;
      pay_slot_q  <= cfg_i.pay_slot;
    end
  end

  pbd_plan_fetch #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .BURST_DESCS(BURST_DESCS)
  ) u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_q),
      .desc_base_i  (desc_base_q),
      .desc_size_i  (desc_size_q),
      .desc_prod_i  (desc_prod_i),
      .desc_cons_o  (desc_cons_o),
      .queue_count_i(queue_count),
      .ar_valid_o   (ar_valid_o),
      .ar_ready_i   (ar_ready_i),
      .ar_o         (ar_o),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready_o),
      .r_i          (r_i),
      .beat_valid_o (beat_valid),
      .beat_high_o  (beat_high),
      .beat_data_o  (beat_data),
      .beat_error_o (beat_error),
      .idle_o       (idle_o)
  );

  // ==========================================================================
  // Slot queue
  // ==========================================================================

  pbd_plan_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_cnt_i      (wr_cnt_i),
      .wr_cnt_valid_i(wr_cnt_valid_i),
      .flushing_i    (flush_i.start || flush_i.active),
      .drop_i        (drop_i),
      .beat_valid_i  (beat_valid),
      .beat_high_i   (beat_high),
      .beat_data_i   (beat_data),
      .beat_error_i  (beat_error),
      .count_o       (queue_count),
      .check_valid_o (check_valid),
      .check_desc_o  (check_desc),
      .check_error_o (check_error),
      .check_done_i  (check_done),
      .check_ctx_i   (check_ctx),
      .check_window_i(check_window),
      .ctx_valid_o   (ctx_valid_o),
      .ctx_ready_i   (ctx_ready_i),
      .ctx_o         (ctx_o),
      .protect_o     (protect_o)
  );

  // ==========================================================================
  // Checks and code parameters
  // ==========================================================================

  pbd_plan_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_cnt_i      (wr_cnt_i),
      .wr_cnt_valid_i(wr_cnt_valid_i),
      .pay_slot_i    (pay_slot_q),
      .check_valid_i (check_valid),
      .check_desc_i  (check_desc),
      .check_error_i (check_error),
      .check_done_o  (check_done),
      .check_ctx_o   (check_ctx),
      .check_window_o(check_window),
      .sf_req_o      (sf_req_o),
      .sf_ack_i      (sf_ack_i),
      .epoch_i       (epoch_i),
      .issue_o       (issue_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_HANDSHAKE(a_ar_handshake, ar_valid_o, ar_ready_i, ar_o)
  `PBD_ASSERT_KNOWN(a_ctx_valid_known, ctx_valid_o)
  `PBD_ASSERT_KNOWN(a_ar_valid_known, ar_valid_o)

endmodule
