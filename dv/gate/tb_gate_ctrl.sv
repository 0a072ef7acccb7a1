// ============================================================================
// tb_gate_ctrl.sv : reset and register test of the pbd_ctrl netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_ctrl;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000;
  localparam logic [15:0] DESC_CONS   = 16'h1234;
  localparam logic [15:0] RPT_PROD    = 16'h0042;
  localparam logic [31:0] DESC_PROD   = 32'h0000_0025;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic                                   awvalid;
  logic                                   awready;
  logic            [     AXIL_ADDR_W-1:0] awaddr;
  logic                                   wvalid;
  logic                                   wready;
  logic            [                31:0] wdata;
  logic            [                 3:0] wstrb;
  logic                                   bvalid;
  logic                                   bready;
  logic            [                 1:0] bresp;
  logic                                   arvalid;
  logic                                   arready;
  logic            [     AXIL_ADDR_W-1:0] araddr;
  logic                                   rvalid;
  logic                                   rready;
  logic            [                31:0] rdata;
  logic            [                 1:0] rresp;
  logic                                   irq;
  logic            [$bits(pbd_static_t)-1:0] static_cfg;
  logic            [2*$bits(pbd_shadow_t)-1:0] bank;
  logic                                   epoch;
  logic            [$bits(pbd_flush_t)-1:0] flush;
  logic                                   scrub_tick;
  logic            [                15:0] desc_prod;
  logic            [                15:0] rpt_cons;
  logic                                   sf_ack;

  pbd_ctrl u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_awaddr_i (awaddr),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_bresp_o  (bresp),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_araddr_i (araddr),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .irq_o           (irq),
      .static_o        (static_cfg),
      .bank_o          (bank),
      .epoch_o         (epoch),
      .flush_o         (flush),
      .scrub_tick_o    (scrub_tick),
      .desc_prod_o     (desc_prod),
      .desc_cons_i     (DESC_CONS),
      .rpt_cons_o      (rpt_cons),
      .rpt_prod_i      (RPT_PROD),
      .sf_req_i        ('0),
      .sf_ack_o        (sf_ack),
      .issue_i         ('0),
      .retire_i        ('0),
      .wr_cnt_i        ('0),
      .init_done_i     (1'b1),
      .stage_stat_i    ('0),
      .idle_i          (1'b1),
      .flush_idle_i    (1'b1),
      .counters_i      ('0),
      .ecc_i           ('0),
      .gap_event_i     (1'b0),
      .drop_event_i    (1'b0),
      .report_event_i  (1'b0),
      .error_event_i   (1'b0)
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

  // Read data is qualified by rvalid, every other output is control
  wire [0:0] control_x = ^{awready, wready, bvalid, bresp, arready, rvalid, rresp, irq,
                           static_cfg, bank, epoch, flush, scrub_tick, desc_prod, rpt_cons,
                           sf_ack};

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (rvalid === 1'b1 && ^rdata === 1'bx) fail("read data unknown while valid");
  end

  // ==========================================================================
  // AXI4-Lite manager
  // ==========================================================================

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    bit aw_fire;
    bit w_fire;
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = 4'hF;
    // Ready is sampled at the falling edge, ahead of the transfer edge
    while (awvalid || wvalid) begin
      aw_fire = awvalid && awready === 1'b1;
      w_fire  = wvalid && wready === 1'b1;
      @(negedge clk);
      if (aw_fire) awvalid = 1'b0;
      if (w_fire) wvalid = 1'b0;
    end
    bready = 1'b1;
    while (bvalid !== 1'b1) @(negedge clk);
    if (bresp !== AXI_RESP_OKAY) fail($sformatf("write %h: response %b", addr, bresp));
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic expect_read(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] value);
    arvalid = 1'b1;
    araddr  = addr;
    while (arready !== 1'b1) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (rvalid !== 1'b1) @(negedge clk);
    if (rresp !== AXI_RESP_OKAY) fail($sformatf("read %h: response %b", addr, rresp));
    if (rdata !== value) fail($sformatf("read %h: %h, expected %h", addr, rdata, value));
    @(negedge clk);
    rready = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n   = 1'bx;
    awvalid = 1'b0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    rready  = 1'b0;

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");

    // Identification and ring index
    expect_read(REG_ID, PBD_ID_VALUE);
    expect_read(REG_VERSION, PBD_VERSION_VALUE);
    axil_write(REG_DESC_PROD, DESC_PROD);
    expect_read(REG_DESC_PROD, DESC_PROD);
    if (desc_prod !== DESC_PROD[15:0]) fail($sformatf("desc_prod_o %h", desc_prod));

    repeat (10) @(negedge clk);
    $display("TEST PASSED pbd_ctrl netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
