// ============================================================================
// tb_gate_out.sv : reset and one report write of the pbd_out netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_out;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT   = 2_000;
  localparam logic [AXI_ADDR_W-1:0] RPT_BASE = 40'h00_1234_5000;
  localparam logic [15:0] RING_SIZE     = 16'd8;
  localparam int unsigned REPORT_BEATS  = 4;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic [$bits(pbd_static_t)-1:0] cfg;
  logic                           ctx_valid;
  logic                           ctx_ready;
  logic [$bits(pbd_dec_item_t)-1:0] ctx;
  logic                           pay_ready;
  logic [15:0]                    rpt_prod;
  logic                           aw_valid;
  logic                           aw_ready;
  pbd_axi_a_t                     aw;
  logic                           w_valid;
  logic                           w_ready;
  pbd_axi_w_t                     w;
  logic                           b_valid;
  logic                           b_ready;
  pbd_axi_b_t                     b;
  logic                           report_event;
  logic                           error_event;
  logic [$bits(pbd_epoch_evt_t)-1:0]  retire;
  logic [$bits(pbd_counters_t)-1:0]   counters;
  logic [$bits(pbd_stage_stat_t)-1:0] stat;

  pbd_out u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .ctx_valid_i   (ctx_valid),
      .ctx_ready_o   (ctx_ready),
      .ctx_i         (ctx),
      .pay_valid_i   (1'b0),
      .pay_ready_o   (pay_ready),
      .pay_i         ('0),
      .rpt_cons_i    (16'd0),
      .rpt_prod_o    (rpt_prod),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready),
      .aw_o          (aw),
      .w_valid_o     (w_valid),
      .w_ready_i     (w_ready),
      .w_o           (w),
      .b_valid_i     (b_valid),
      .b_ready_o     (b_ready),
      .b_i           (b),
      .report_event_o(report_event),
      .error_event_o (error_event),
      .retire_o      (retire),
      .counters_o    (counters),
      .stat_o        (stat)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned cycle = 0;

  task automatic fail(input string message);
    $fatal(1, "TEST FAILED %s (cycle %0d)", message, cycle);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  // Address and data fields are qualified by their valid, the rest is control
  wire [0:0] control_x = ^{ctx_ready, pay_ready, rpt_prod, aw_valid, w_valid, b_ready,
                           report_event, error_event, retire, counters, stat};

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (aw_valid === 1'b1 && ^aw === 1'bx) fail("write address unknown while valid");
    if (w_valid === 1'b1 && ^{w.strb, w.last} === 1'bx) fail("write strobe unknown while valid");
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  pbd_static_t   static_cfg;
  pbd_dec_item_t drop_item;
  pbd_axi_a_t    seen_aw;
  int unsigned   beats;

  initial begin
    rst_n     = 1'bx;
    ctx_valid = 1'b0;
    aw_ready  = 1'b0;
    w_ready   = 1'b0;
    b_valid   = 1'b0;
    b         = '0;

    static_cfg           = '0;
    static_cfg.enable    = 1'b1;
    static_cfg.rpt_base  = RPT_BASE;
    static_cfg.ring_size = RING_SIZE;
    cfg                  = static_cfg;

    // A slot dropped for lateness carries a report and no payload
    drop_item            = '0;
    drop_item.ctx.seq    = 8'd5;
    drop_item.ctx.reason = RSN_LATE;
    drop_item.slot_end   = 1'b1;
    ctx                  = drop_item;

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");
    if (rpt_prod !== 16'd0) fail($sformatf("rpt_prod_o %h after reset", rpt_prod));

    // One context in
    ctx_valid = 1'b1;
    while (ctx_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    ctx_valid = 1'b0;

    // Report burst of 4 beats at the ring base
    while (aw_valid !== 1'b1) @(negedge clk);
    seen_aw  = aw;
    aw_ready = 1'b1;
    @(negedge clk);
    aw_ready = 1'b0;
    if (seen_aw.addr !== RPT_BASE) fail($sformatf("report address %h", seen_aw.addr));
    if (seen_aw.len !== 8'(REPORT_BEATS - 1)) fail($sformatf("report length %0d", seen_aw.len));
    if (seen_aw.id !== AXI_ID_OUT) fail($sformatf("write ID %0d", seen_aw.id));

    w_ready = 1'b1;
    beats   = 0;
    while (beats < REPORT_BEATS) begin
      if (w_valid === 1'b1) begin
        beats++;
        if (w.last !== (beats == REPORT_BEATS)) fail($sformatf("wlast on beat %0d", beats));
      end
      @(negedge clk);
    end
    w_ready = 1'b0;

    b_valid = 1'b1;
    b.id    = AXI_ID_OUT;
    b.resp  = AXI_RESP_OKAY;
    while (b_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    b_valid = 1'b0;

    repeat (20) @(negedge clk);
    if (rpt_prod !== 16'd1) fail($sformatf("rpt_prod_o %h after one report", rpt_prod));
    if (aw_valid !== 1'b0) fail("second write burst");

    $display("TEST PASSED pbd_out netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
