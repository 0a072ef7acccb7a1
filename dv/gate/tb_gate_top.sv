// ============================================================================
// tb_gate_top.sv : reset and register test of the pbd_top netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_top;
  import pbd_pkg::*;

  // The clears of the two 8,192-word sample buffer banks take the longest
  localparam int unsigned CYCLE_LIMIT   = 12_000;
  localparam int unsigned PROGRESS      = 1_000;
  localparam int unsigned HOLD_CYCLES   = 200;
  localparam int unsigned STATUS_INIT   = 2;
  localparam logic [31:0] STATUS_READY  = 32'h0000_0005;
  localparam logic [31:0] DESC_PROD     = 32'h0000_0003;
  localparam logic [CNT_W-1:0] FIRST_CNT = 48'hABCD_0123_4567;
  localparam int unsigned CNT_GAPS      = 13;
  localparam int unsigned COUNT_DELAY   = 8;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic                     s_axis_tvalid;
  logic                     s_axis_tready;
  logic [2*SAMPLE_W-1:0]    s_axis_tdata;
  logic [CNT_W-1:0]         s_axis_tuser;
  logic                     awvalid;
  logic [AXI_ID_W-1:0]      awid;
  logic [AXI_ADDR_W-1:0]    awaddr;
  logic [7:0]               awlen;
  logic [2:0]               awsize;
  logic [1:0]               awburst;
  logic                     wvalid;
  logic [AXI_DATA_W-1:0]    wdata;
  logic [AXI_STRB_W-1:0]    wstrb;
  logic                     wlast;
  logic                     bready;
  logic                     arvalid;
  logic [AXI_ID_W-1:0]      arid;
  logic [AXI_ADDR_W-1:0]    araddr;
  logic [7:0]               arlen;
  logic [2:0]               arsize;
  logic [1:0]               arburst;
  logic                     rready;
  logic                     l_awvalid;
  logic                     l_awready;
  logic [AXIL_ADDR_W-1:0]   l_awaddr;
  logic                     l_wvalid;
  logic                     l_wready;
  logic [31:0]              l_wdata;
  logic                     l_bvalid;
  logic                     l_bready;
  logic [1:0]               l_bresp;
  logic                     l_arvalid;
  logic                     l_arready;
  logic [AXIL_ADDR_W-1:0]   l_araddr;
  logic                     l_rvalid;
  logic                     l_rready;
  logic [31:0]              l_rdata;
  logic [1:0]               l_rresp;
  logic                     irq;

  pbd_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tready_o (s_axis_tready),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tuser_i  (s_axis_tuser),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (1'b0),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (1'b0),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (1'b0),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (rready),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .s_axil_awvalid_i(l_awvalid),
      .s_axil_awready_o(l_awready),
      .s_axil_awaddr_i (l_awaddr),
      .s_axil_wvalid_i (l_wvalid),
      .s_axil_wready_o (l_wready),
      .s_axil_wdata_i  (l_wdata),
      .s_axil_wstrb_i  (4'hF),
      .s_axil_bvalid_o (l_bvalid),
      .s_axil_bready_i (l_bready),
      .s_axil_bresp_o  (l_bresp),
      .s_axil_arvalid_i(l_arvalid),
      .s_axil_arready_o(l_arready),
      .s_axil_araddr_i (l_araddr),
      .s_axil_rvalid_o (l_rvalid),
      .s_axil_rready_i (l_rready),
      .s_axil_rdata_o  (l_rdata),
      .s_axil_rresp_o  (l_rresp),
      .irq_o           (irq)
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
    if (cycle % PROGRESS == 0) $display("cycle %0d at %0t", cycle, $realtime);
  end

  // Addresses and data are qualified by their valid
  localparam int unsigned CONTROLS = 16;

  wire [CONTROLS-1:0] controls = {s_axis_tready, awvalid, wvalid, bready, arvalid, rready,
                                  l_awready, l_wready, l_bvalid, l_bresp, l_arready, l_rvalid,
                                  l_rresp, irq};
  wire [0:0] control_x = ^controls;

  function automatic string control_name(input int unsigned index);
    case (index)
      15:      return "s_axis_tready_o";
      14:      return "m_axi_awvalid_o";
      13:      return "m_axi_wvalid_o";
      12:      return "m_axi_bready_o";
      11:      return "m_axi_arvalid_o";
      10:      return "m_axi_rready_o";
      9:       return "s_axil_awready_o";
      8:       return "s_axil_wready_o";
      7:       return "s_axil_bvalid_o";
      6, 5:    return "s_axil_bresp_o";
      4:       return "s_axil_arready_o";
      3:       return "s_axil_rvalid_o";
      2, 1:    return "s_axil_rresp_o";
      default: return "irq_o";
    endcase
  endfunction

  // Outputs seen other than low while rst_ni is low are collected and
  // reported at the end, so that the checks after reset still run.
  bit                  in_reset = 1'b0;
  logic [CONTROLS-1:0] reset_high = '0;

  // Traffic that the instance must hold off until its RAM clears finish
  bit init_traffic = 1'b0;

  always @(negedge clk) begin
    if (in_reset) begin
      for (int unsigned index = 0; index < CONTROLS; index++) begin
        if (controls[index] !== 1'b0) reset_high[index] = 1'b1;
      end
    end
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (rst_n === 1'b1 && (s_axis_tready === 1'b1 || arvalid === 1'b1 || awvalid === 1'b1
                           || wvalid === 1'b1)) begin
      init_traffic = 1'b1;
    end
    if (l_rvalid === 1'b1 && ^l_rdata === 1'bx) fail("register read data unknown while valid");
    if (arvalid === 1'b1 && ^{arid, araddr, arlen, arsize, arburst} === 1'bx) begin
      fail("read address unknown while valid");
    end
    if (awvalid === 1'b1 && ^{awid, awaddr, awlen, awsize, awburst} === 1'bx) begin
      fail("write address unknown while valid");
    end
    if (wvalid === 1'b1 && ^{wstrb, wlast} === 1'bx) fail("write strobes unknown while valid");
  end

  // ==========================================================================
  // AXI4-Lite manager
  // ==========================================================================

  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data);
    bit aw_fire;
    bit w_fire;
    l_awvalid = 1'b1;
    l_awaddr  = addr;
    l_wvalid  = 1'b1;
    l_wdata   = data;
    while (l_awvalid || l_wvalid) begin
      aw_fire = l_awvalid && l_awready === 1'b1;
      w_fire  = l_wvalid && l_wready === 1'b1;
      @(negedge clk);
      if (aw_fire) l_awvalid = 1'b0;
      if (w_fire) l_wvalid = 1'b0;
    end
    l_bready = 1'b1;
    while (l_bvalid !== 1'b1) @(negedge clk);
    if (l_bresp !== AXI_RESP_OKAY) fail($sformatf("write %h: response %b", addr, l_bresp));
    @(negedge clk);
    l_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    l_arvalid = 1'b1;
    l_araddr  = addr;
    while (l_arready !== 1'b1) @(negedge clk);
    @(negedge clk);
    l_arvalid = 1'b0;
    l_rready  = 1'b1;
    while (l_rvalid !== 1'b1) @(negedge clk);
    if (l_rresp !== AXI_RESP_OKAY) fail($sformatf("read %h: response %b", addr, l_rresp));
    data = l_rdata;
    @(negedge clk);
    l_rready = 1'b0;
  endtask

  task automatic expect_read(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] value);
    logic [31:0] data;
    axil_read(addr, data);
    if (data !== value) fail($sformatf("read %h: %h, expected %h", addr, data, value));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [31:0] status;
  int unsigned clear_end;

  // While init_done still reads 0, no sample may have been accepted and no
  // AXI4 request issued before the read started.
  task automatic check_status();
    bit traffic_before = init_traffic;
    axil_read(REG_STATUS, status);
    if (status[STATUS_INIT] === 1'b0 && traffic_before) begin
      fail("sample input open or AXI4 request before init_done");
    end
    $display("STATUS %h at cycle %0d", status, cycle);
  endtask

  initial begin
    rst_n     = 1'bx;
    l_awvalid = 1'b0;
    l_awaddr  = '0;
    l_wvalid  = 1'b0;
    l_wdata   = '0;
    l_bready  = 1'b0;
    l_arvalid = 1'b0;
    l_araddr  = '0;
    l_rready  = 1'b0;

    // One sample, offered from the release on
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = 24'h5A5_3C3;
    s_axis_tuser  = FIRST_CNT;

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    in_reset = 1'b1;
    repeat (4) @(negedge clk);
    in_reset      = 1'b0;
    rst_n         = 1'b1;
    s_axis_tvalid = 1'b1;

    // First register access in the first cycle after the release
    expect_read(REG_ID, PBD_ID_VALUE);
    $display("reset released, control outputs known up to cycle %0d", cycle);
    expect_read(REG_VERSION, PBD_VERSION_VALUE);
    check_status();

    // The doorbell alone starts no fetch, because CTRL.enable is still 0
    axil_write(REG_DESC_PROD, DESC_PROD);
    expect_read(REG_DESC_PROD, DESC_PROD);
    repeat (HOLD_CYCLES) @(negedge clk);
    check_status();

    // RAM clears. The sample has waited with its valid set since the release.
    while (s_axis_tready !== 1'b1) @(negedge clk);
    clear_end = cycle;
    $display("RAM clears ended, s_axis_tready_o high at cycle %0d", clear_end);

    // In the first cycle of the open port, the sample and a STATUS read
    l_arvalid = 1'b1;
    l_araddr  = REG_STATUS;
    #1;
    if (s_axis_tvalid !== 1'b1 || s_axis_tready !== 1'b1) fail("sample not accepted");
    if (l_arready !== 1'b1) fail("STATUS read not accepted in the first cycle after the clears");
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    l_arvalid     = 1'b0;
    l_rready      = 1'b1;
    while (l_rvalid !== 1'b1) @(negedge clk);
    if (l_rresp !== AXI_RESP_OKAY) fail($sformatf("STATUS read: response %b", l_rresp));
    if (l_rdata !== STATUS_READY) begin
      fail($sformatf("STATUS %h in the first cycle after the clears, expected %h", l_rdata,
                     STATUS_READY));
    end
    @(negedge clk);
    l_rready = 1'b0;

    // The write counter moves past the one sample, which is no gap
    repeat (COUNT_DELAY) @(negedge clk);
    expect_read(REG_SAMPLE_CNT_LO, 32'(FIRST_CNT + 1));
    expect_read(REG_SAMPLE_CNT_HI, 32'((FIRST_CNT + 1) >> 32));
    expect_read(REG_CNT_BASE + 4 * CNT_GAPS, 32'd0);
    expect_read(REG_STATUS, STATUS_READY);
    if (s_axis_tready !== 1'b1) fail("s_axis_tready_o low after the clears");

    // Every output is low while rst_ni is low
    if (reset_high != '0) begin
      string names;
      string last;
      names = "";
      last  = "";
      for (int index = CONTROLS - 1; index >= 0; index--) begin
        if (reset_high[index] && control_name(index) != last) begin
          last  = control_name(index);
          names = {names, " ", last};
        end
      end
      fail($sformatf("output not low in reset:%s", names));
    end

    $display("TEST PASSED pbd_top netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
