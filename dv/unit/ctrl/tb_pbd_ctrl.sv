// ============================================================================
// tb_pbd_ctrl.sv : pbd_ctrl unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_pbd_ctrl;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                              awvalid;
  logic                              awready;
  logic            [AXIL_ADDR_W-1:0] awaddr;
  logic                              wvalid;
  logic                              wready;
  logic            [           31:0] wdata;
  logic            [            3:0] wstrb;
  logic                              bvalid;
  logic                              bready;
  logic            [            1:0] bresp;
  logic                              arvalid;
  logic                              arready;
  logic            [AXIL_ADDR_W-1:0] araddr;
  logic                              rvalid;
  logic                              rready;
  logic            [           31:0] rdata;
  logic            [            1:0] rresp;
  logic                              irq;
  pbd_static_t                       static_cfg;
  pbd_shadow_t     [            1:0] bank;
  logic                              epoch;
  pbd_flush_t                        flush;
  logic                              scrub_tick;
  logic            [           15:0] desc_prod;
  logic            [           15:0] rpt_cons;
  pbd_sf_req_t                       sf_req;
  logic                              sf_ack;
  pbd_epoch_evt_t                    issue;
  pbd_epoch_evt_t                    retire;
  pbd_cnt_t                          wr_cnt;
  logic                              init_done;
  pbd_stage_stat_t [     STAGES-1:0] stage_stat;
  logic                              idle;
  logic                              flush_idle;
  pbd_counters_t                     counters;
  pbd_ecc_event_t  [   ECC_RAMS-1:0] ecc;
  logic                              gap_event;
  logic                              drop_event;
  logic                              report_event;
  logic                              error_event;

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
      .desc_cons_i     (16'h1234),
      .rpt_cons_o      (rpt_cons),
      .rpt_prod_i      (16'h0042),
      .sf_req_i        (sf_req),
      .sf_ack_o        (sf_ack),
      .issue_i         (issue),
      .retire_i        (retire),
      .wr_cnt_i        (wr_cnt),
      .init_done_i     (init_done),
      .stage_stat_i    (stage_stat),
      .idle_i          (idle),
      .flush_idle_i    (flush_idle),
      .counters_i      (counters),
      .ecc_i           (ecc),
      .gap_event_i     (gap_event),
      .drop_event_i    (drop_event),
      .report_event_i  (report_event),
      .error_event_i   (error_event)
  );

  // ==========================================================================
  // Failure and watchdog
  // ==========================================================================

  int unsigned cycle;
  int unsigned checks;

  task automatic fail(input string msg);
    $display("TEST FAILED %s (cycle %0d)", msg, cycle);
    $fatal(1, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  // ==========================================================================
  // AXI4-Lite manager
  // ==========================================================================

  // Stimulus changes at the falling edge; ready seen high there means the
  // transfer happens at the next rising edge.
  typedef enum int {
    ORDER_TOGETHER,
    ORDER_AW_FIRST,
    ORDER_W_FIRST
  } order_e;

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [1:0] expect_resp = AXI_RESP_OKAY,
                            input order_e order = ORDER_TOGETHER, input logic [3:0] strb = 4'hF);
    bit aw_done;
    bit w_done;
    int unsigned delay;
    aw_done = 0;
    w_done  = 0;
    delay   = $urandom_range(1, 4);
    if (order != ORDER_W_FIRST) begin
      awvalid = 1'b1;
      awaddr  = addr;
    end
    if (order != ORDER_AW_FIRST) begin
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strb;
    end
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      @(negedge clk);
      if (aw_fire) begin
        aw_done = 1;
        awvalid = 1'b0;
      end
      if (w_fire) begin
        w_done = 1;
        wvalid = 1'b0;
      end
      if (delay > 0) delay--;
      if (delay == 0 && !aw_done && !awvalid) begin
        awvalid = 1'b1;
        awaddr  = addr;
      end
      if (delay == 0 && !w_done && !wvalid) begin
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
      end
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    if (bresp != expect_resp)
      fail($sformatf("write %h: response %0d, expected %0d", addr, bresp, expect_resp));
    @(negedge clk);
    bready = 1'b0;
    checks++;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           input logic [1:0] expect_resp = AXI_RESP_OKAY);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    if (rresp != expect_resp)
      fail($sformatf("read %h: response %0d, expected %0d", addr, rresp, expect_resp));
    @(negedge clk);
    rready = 1'b0;
    checks++;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic [1:0] expect_resp = AXI_RESP_OKAY);
    logic [31:0] data;
    axil_read(addr, data, expect_resp);
    if (data != value) fail($sformatf("read %h: %h, expected %h", addr, data, value));
  endtask

  // ==========================================================================
  // Superframe requests (pbd_plan side)
  // ==========================================================================

  task automatic sf_request(input logic [15:0] number, input int unsigned max_wait,
                            output int unsigned waited);
    sf_req.valid      = 1'b1;
    sf_req.superframe = number;
    waited            = 0;
    while (!sf_ack) begin
      @(negedge clk);
      waited++;
      if (waited > max_wait) fail($sformatf("no ack for superframe %0d", number));
    end
    @(negedge clk);
    sf_req = '0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [31:0] data;
  int unsigned waited;
  int unsigned ticks;
  int unsigned flush_starts;
  int unsigned flush_cycles;
  pbd_shadow_t defaults;
  pbd_shadow_t committed;

  always @(posedge clk) begin
    if (rst_n && scrub_tick) ticks <= ticks + 1;
    if (rst_n && flush.start) flush_starts <= flush_starts + 1;
    if (rst_n && flush.active) flush_cycles <= flush_cycles + 1;
  end

  initial begin
    awvalid = 0;
    awaddr = '0;
    wvalid = 0;
    wdata = '0;
    wstrb = '0;
    bready = 0;
    arvalid = 0;
    araddr = '0;
    rready = 0;
    sf_req = '0;
    issue = '0;
    retire = '0;
    wr_cnt = 48'hABCD_1234_5678;
    init_done = 1'b1;
    stage_stat = '0;
    idle = 1'b1;
    flush_idle = 1'b1;
    ecc = '0;
    gap_event = 0;
    drop_event = 0;
    report_event = 0;
    error_event = 0;
    for (int i = 0; i < OUT_COUNTERS; i++) counters[i] = 32'h1000_0000 + 32'(i);
    ticks = 0;
    flush_starts = 0;
    flush_cycles = 0;
    checks = 0;

    // ------------------------------------------------------------------------
    // Access in the first cycle after reset
    // ------------------------------------------------------------------------
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    arvalid = 1'b1;
    araddr  = REG_ID;
    awvalid = 1'b1;
    awaddr  = REG_IRQ_ENABLE;
    wvalid  = 1'b1;
    wdata   = 32'h1F;
    wstrb   = 4'hF;
    // Presented in the first cycle after reset, accepted within two cycles
    #1;
    if (arready || awready || wready) fail("ready while the register logic is in reset");
    @(negedge clk);
    #1;
    if (!arready || !awready || !wready) fail("not ready one cycle after reset");
    @(negedge clk);
    arvalid = 0;
    awvalid = 0;
    wvalid  = 0;
    rready  = 1;
    bready  = 1;
    while (!rvalid) @(negedge clk);
    if (rdata != PBD_ID_VALUE || rresp != AXI_RESP_OKAY) fail("first-cycle read");
    while (!bvalid) @(negedge clk);
    if (bresp != AXI_RESP_OKAY) fail("first-cycle write");
    @(negedge clk);
    rready = 0;
    bready = 0;
    expect_read(REG_IRQ_ENABLE, 32'h1F);

    // ------------------------------------------------------------------------
    // Reset values, read-only and read-write registers
    // ------------------------------------------------------------------------
    defaults = bank[0];
    if (bank[1] != defaults || defaults.det_thr[2] != 16'h28F6 || defaults.coll_ratio != 16'h8000 ||
        defaults.uw_thr != 5'd2 || defaults.loop_kp != 16'h0100 || defaults.loop_ki != 16'h0001 ||
        defaults.apsk_r1 != 16'h196A || defaults.apsk_r2 != 16'h486E ||
        defaults.llr_scale != 16'h0100 || defaults.max_iter != 6'd20 || !defaults.early_stop ||
        defaults.mf_sel != 2'd0)
      fail("bank reset values");
    expect_read(REG_VERSION, PBD_VERSION_VALUE);
    expect_read(REG_STATUS, 32'h0000_0005);
    expect_read(REG_DESC_CONS, 32'h1234);
    expect_read(REG_RPT_PROD, 32'h42);
    expect_read(REG_SH_DET_THR + 12'h8, 32'h28F6);
    expect_read(REG_SH_DEC_CTRL, 32'h0000_1401);
    axil_write(REG_ID, 32'hFFFF_FFFF);
    expect_read(REG_ID, PBD_ID_VALUE);
    axil_write(REG_DESC_BASE_LO, 32'hCAFE_0080, AXI_RESP_OKAY, ORDER_W_FIRST);
    axil_write(REG_DESC_BASE_HI, 32'h0000_0012, AXI_RESP_OKAY, ORDER_AW_FIRST);
    axil_write(REG_DESC_SIZE, 32'h0000_0040);
    axil_write(REG_RPT_BASE_LO, 32'h1000_0000, AXI_RESP_OKAY, ORDER_W_FIRST);
    axil_write(REG_PAY_BASE_HI, 32'h0000_0034);
    axil_write(REG_RING_SIZE, 32'h0000_0010);
    axil_write(REG_DESC_PROD, 32'h0000_0007);
    axil_write(REG_RPT_CONS, 32'h0000_0003);
    axil_write(REG_MF_COEF_BASE + 12'(REG_MF_COEF_STRIDE) * 12'd3 + 12'd64, 32'h0000_7FFF);
    axil_write(REG_MF_COEF_BASE + 12'd4, 32'h0000_8001);
    axil_write(REG_WDOG_BASE + 12'd24, 32'h0000_0100);
    // byte strobes
    axil_write(REG_IRQ_COALESCE, 32'h1122_3344);
    axil_write(REG_IRQ_COALESCE, 32'hAABB_CCDD, AXI_RESP_OKAY, ORDER_TOGETHER, 4'b0100);
    expect_read(REG_IRQ_COALESCE, 32'h11BB_3344);
    axil_write(REG_IRQ_COALESCE, 32'h0000_0000);
    if (static_cfg.desc_base != 40'h12_CAFE_0080 || static_cfg.desc_size != 16'h40 ||
        static_cfg.rpt_base != 40'h00_1000_0000 || static_cfg.pay_base != 40'h34_0000_0000 ||
        static_cfg.ring_size != 16'h10 || desc_prod != 16'h7 || rpt_cons != 16'h3 ||
        static_cfg.mf_coef[3][16] != 16'h7FFF || static_cfg.mf_coef[0][1] != 16'h8001 ||
        static_cfg.wdog_limit[STG_OUT] != 32'h100)
      fail("configuration outputs");
    expect_read(REG_DESC_BASE_LO, 32'hCAFE_0080);

    // Payload slot: reset value, the reserved setting reads back, bits above
    // [1:0] are dropped, and a write without its low byte lane leaves it
    expect_read(REG_PAY_SLOT, 32'h0);
    if (static_cfg.pay_slot != 2'd0) fail("payload slot reset value");
    axil_write(REG_PAY_SLOT, 32'h0000_0003);
    expect_read(REG_PAY_SLOT, 32'h3);
    if (static_cfg.pay_slot != 2'd3) fail("payload slot output, reserved setting");
    axil_write(REG_PAY_SLOT, 32'hFFFF_FFFE);
    expect_read(REG_PAY_SLOT, 32'h2);
    axil_write(REG_PAY_SLOT, 32'h0000_0001, AXI_RESP_OKAY, ORDER_TOGETHER, 4'b1110);
    expect_read(REG_PAY_SLOT, 32'h2);
    axil_write(REG_PAY_SLOT, 32'h0000_0001, AXI_RESP_OKAY, ORDER_W_FIRST);
    expect_read(REG_PAY_SLOT, 32'h1);
    if (static_cfg.pay_slot != 2'd1) fail("payload slot output");
    expect_read(REG_MF_COEF_BASE + 12'(REG_MF_COEF_STRIDE) * 12'd3 + 12'd64, 32'h0000_7FFF);
    expect_read(REG_WDOG_BASE + 12'd24, 32'h100);

    // Sample counter: LO latches HI
    expect_read(REG_SAMPLE_CNT_LO, 32'h1234_5678);
    wr_cnt = 48'h0001_0000_0000;
    expect_read(REG_SAMPLE_CNT_HI, 32'h0000_ABCD);

    // ------------------------------------------------------------------------
    // SLVERR cases
    // ------------------------------------------------------------------------
    expect_read(12'h01C, 32'h0, AXI_RESP_SLVERR);
    expect_read(12'h0A0, 32'h0, AXI_RESP_SLVERR);
    expect_read(12'h011, 32'h0, AXI_RESP_SLVERR);
    expect_read(REG_MF_COEF_BASE + 12'd68, 32'h0, AXI_RESP_SLVERR);
    expect_read(REG_CNT_BASE + 12'(4 * ALL_COUNTERS), 32'h0, AXI_RESP_SLVERR);
    expect_read(12'hFFC, 32'h0, AXI_RESP_SLVERR);
    axil_write(12'h01C, 32'h1, AXI_RESP_SLVERR);
    axil_write(12'h700, 32'h1, AXI_RESP_SLVERR, ORDER_W_FIRST);
    axil_write(REG_CNT_BASE, 32'h1);
    expect_read(REG_CNT_BASE, 32'h1000_0000);
    // static registers are locked while enabled
    axil_write(REG_CTRL, 32'h1);
    axil_write(REG_DESC_BASE_LO, 32'h0, AXI_RESP_SLVERR);
    axil_write(REG_RING_SIZE, 32'h0, AXI_RESP_SLVERR);
    axil_write(REG_PAY_SLOT, 32'h2, AXI_RESP_SLVERR);
    axil_write(REG_SCRUB_INTERVAL, 32'h0, AXI_RESP_SLVERR);
    axil_write(REG_WDOG_BASE, 32'h5, AXI_RESP_SLVERR);
    axil_write(REG_MF_COEF_BASE, 32'h5, AXI_RESP_SLVERR);
    axil_write(REG_DESC_PROD, 32'h9);
    expect_read(REG_DESC_BASE_LO, 32'hCAFE_0080);
    expect_read(REG_PAY_SLOT, 32'h1);
    if (static_cfg.pay_slot != 2'd1) fail("payload slot written while enabled");
    expect_read(REG_CTRL, 32'h1);
    if (!static_cfg.enable || desc_prod != 16'h9) fail("enable or doorbell");
    axil_write(REG_CTRL, 32'h0);

    // ------------------------------------------------------------------------
    // Counters
    // ------------------------------------------------------------------------
    for (int i = 0; i < OUT_COUNTERS; i++) expect_read(REG_CNT_BASE + 12'(4 * i), counters[i]);
    // Both LLR buffers and two decoder RAMs in one cycle, each counted
    @(negedge clk);
    ecc[0].corrected = 1;
    ecc[INGEST_ECC_RAMS].uncorrectable = 1;
    ecc[INGEST_ECC_RAMS+1].uncorrectable = 1;
    ecc[ECC_RAMS-1].corrected = 1;
    ecc[ECC_RAMS-2].corrected = 1;
    gap_event = 1;
    @(negedge clk);
    ecc = '0;
    gap_event = 0;
    // ECC events reach their counters two cycles after the event
    @(negedge clk);
    expect_read(REG_CNT_BASE + 12'(4 * CNT_ECC_CORRECTED), 32'd3);
    expect_read(REG_CNT_BASE + 12'(4 * CNT_ECC_UNCORRECTABLE), 32'd2);

    // Every RAM with both flags, then the two sample banks in two cycles
    @(negedge clk);
    ecc = '1;
    @(negedge clk);
    ecc = '0;
    ecc[0].uncorrectable = 1;
    ecc[1].uncorrectable = 1;
    @(negedge clk);
    ecc[1].uncorrectable = 0;
    ecc[1].corrected = 1;
    @(negedge clk);
    ecc = '0;
    @(negedge clk);
    expect_read(REG_CNT_BASE + 12'(4 * CNT_ECC_CORRECTED), 32'd3 + 32'(ECC_RAMS) + 32'd1);
    expect_read(REG_CNT_BASE + 12'(4 * CNT_ECC_UNCORRECTABLE), 32'd2 + 32'(ECC_RAMS) + 32'd3);
    expect_read(REG_CNT_BASE + 12'(4 * CNT_GAP), 32'd1);

    // ------------------------------------------------------------------------
    // Interrupt status, W1C and the interrupt line
    // ------------------------------------------------------------------------
    expect_read(REG_IRQ_STATUS, 32'h12);
    if (!irq) fail("irq low with error and drop pending");
    axil_write(REG_IRQ_STATUS, 32'h02);
    expect_read(REG_IRQ_STATUS, 32'h10);
    axil_write(REG_IRQ_ENABLE, 32'h0F);
    repeat (3) @(negedge clk);
    if (irq) fail("irq high with only a masked bit");
    axil_write(REG_IRQ_STATUS, 32'h1F);
    expect_read(REG_IRQ_STATUS, 32'h0);
    @(negedge clk);
    error_event = 1;
    @(negedge clk);
    error_event = 0;
    drop_event  = 1;
    @(negedge clk);
    drop_event = 0;
    expect_read(REG_IRQ_STATUS, 32'h12);
    axil_write(REG_IRQ_STATUS, 32'h1F);

    // Coalescing: four reports per interrupt
    axil_write(REG_IRQ_COALESCE, 32'h0000_0004);
    for (int i = 0; i < 3; i++) begin
      report_event = 1;
      @(negedge clk);
      report_event = 0;
      @(negedge clk);
    end
    expect_read(REG_IRQ_STATUS, 32'h0);
    report_event = 1;
    @(negedge clk);
    report_event = 0;
    @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_STATUS, 32'h1);
    // Timeout of two units of 256 cycles with one report pending
    axil_write(REG_IRQ_COALESCE, 32'h0002_0064);
    report_event = 1;
    @(negedge clk);
    report_event = 0;
    repeat (400) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h0);
    repeat (200) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_STATUS, 32'h1);

    // Writing 1 to a clear report bit still clears the pending count
    axil_write(REG_IRQ_COALESCE, 32'h0000_0004);
    for (int i = 0; i < 3; i++) begin
      report_event = 1;
      @(negedge clk);
      report_event = 0;
      @(negedge clk);
    end
    expect_read(REG_IRQ_STATUS, 32'h0);
    axil_write(REG_IRQ_STATUS, 32'h1);
    report_event = 1;
    @(negedge clk);
    report_event = 0;
    repeat (3) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h0);
    if (irq) fail("irq high one report after the pending count was cleared");
    for (int i = 0; i < 2; i++) begin
      report_event = 1;
      @(negedge clk);
      report_event = 0;
      @(negedge clk);
    end
    expect_read(REG_IRQ_STATUS, 32'h0);
    report_event = 1;
    @(negedge clk);
    report_event = 0;
    @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_STATUS, 32'h1);

    // A timeout armed after such a clear runs its full length
    axil_write(REG_IRQ_COALESCE, 32'h0000_0010);
    for (int i = 0; i < 3; i++) begin
      report_event = 1;
      @(negedge clk);
      report_event = 0;
      @(negedge clk);
    end
    repeat (600) @(negedge clk);
    axil_write(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_COALESCE, 32'h0002_0010);
    repeat (100) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h0);
    report_event = 1;
    @(negedge clk);
    report_event = 0;
    repeat (400) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h0);
    repeat (200) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_STATUS, 32'h1);

    // A timeout set below the time already waited expires at once
    axil_write(REG_IRQ_COALESCE, 32'h0000_0010);
    report_event = 1;
    @(negedge clk);
    report_event = 0;
    repeat (1000) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h0);
    axil_write(REG_IRQ_COALESCE, 32'h0002_0010);
    repeat (3) @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_COALESCE, 32'h0);
    report_event = 1;
    @(negedge clk);
    report_event = 0;
    @(negedge clk);
    expect_read(REG_IRQ_STATUS, 32'h1);
    axil_write(REG_IRQ_STATUS, 32'h1F);

    // ------------------------------------------------------------------------
    // Flush by register
    // ------------------------------------------------------------------------
    idle = 1'b0;
    flush_idle = 1'b0;
    axil_write(REG_CTRL, 32'h2);
    if (flush_starts != 1 || !flush.active) fail("flush did not start");
    expect_read(REG_CTRL, 32'h2);
    expect_read(REG_STATUS, 32'h0000_0006);
    repeat (50) @(negedge clk);
    if (!flush.active) fail("flush ended while not idle");
    idle = 1'b1;
    flush_idle = 1'b1;
    repeat (3) @(negedge clk);
    if (flush.active) fail("flush did not end when idle");
    if (flush_starts != 1) fail("more than one flush start");
    expect_read(REG_IRQ_STATUS, 32'h08);
    axil_write(REG_IRQ_STATUS, 32'h08);
    // minimum length when already idle
    flush_cycles = 0;
    axil_write(REG_CTRL, 32'h2);
    repeat (20) @(negedge clk);
    if (flush_cycles < 4) fail($sformatf("flush only %0d cycles", flush_cycles));
    axil_write(REG_IRQ_STATUS, 32'h08);

    // Slots held for pbd_out keep STATUS.idle low but let a flush end
    idle = 1'b0;
    expect_read(REG_STATUS, 32'h0000_0004);
    axil_write(REG_CTRL, 32'h2);
    repeat (20) @(negedge clk);
    if (flush.active) fail("flush waited for STATUS.idle");
    expect_read(REG_STATUS, 32'h0000_0004);
    idle = 1'b1;
    expect_read(REG_STATUS, 32'h0000_0005);
    axil_write(REG_IRQ_STATUS, 32'h08);

    // ------------------------------------------------------------------------
    // Watchdogs
    // ------------------------------------------------------------------------
    axil_write(REG_WDOG_BASE + 12'(4 * STG_TRACK), 32'd50);
    axil_write(REG_WDOG_BASE + 12'(4 * STG_OUT), 32'd30);
    flush_starts = 0;
    // progress pulses keep it quiet
    stage_stat[STG_TRACK].busy = 1'b1;
    for (int i = 0; i < 200; i++) begin
      stage_stat[STG_TRACK].progress = (i % 40 == 39);
      @(negedge clk);
    end
    if (flush_starts != 0) fail("watchdog tripped despite progress");
    stage_stat[STG_TRACK].progress = 1'b0;
    repeat (48) @(negedge clk);
    if (flush_starts != 0) fail("watchdog tripped early");
    repeat (5) @(negedge clk);
    if (flush_starts != 1) fail("watchdog did not trip at its limit");
    stage_stat[STG_TRACK].busy = 1'b0;
    repeat (10) @(negedge clk);
    expect_read(REG_CNT_BASE + 12'(4 * CNT_WATCHDOG), 32'd1);
    expect_read(REG_IRQ_STATUS, 32'h0C);
    axil_write(REG_IRQ_STATUS, 32'h0C);
    // pbd_out trips are counted and reported only
    stage_stat[STG_OUT].busy = 1'b1;
    repeat (100) @(negedge clk);
    stage_stat[STG_OUT].busy = 1'b0;
    if (flush_starts != 1) fail("pbd_out watchdog started a flush");
    expect_read(REG_CNT_BASE + 12'(4 * CNT_WATCHDOG), 32'd2);
    expect_read(REG_IRQ_STATUS, 32'h04);
    axil_write(REG_IRQ_STATUS, 32'h1F);
    // a limit of zero is off
    axil_write(REG_WDOG_BASE + 12'(4 * STG_TRACK), 32'd0);
    stage_stat[STG_TRACK].busy = 1'b1;
    repeat (200) @(negedge clk);
    stage_stat[STG_TRACK].busy = 1'b0;
    expect_read(REG_CNT_BASE + 12'(4 * CNT_WATCHDOG), 32'd2);

    // ------------------------------------------------------------------------
    // Scrub ticks
    // ------------------------------------------------------------------------
    axil_write(REG_SCRUB_INTERVAL, 32'd10);
    ticks = 0;
    repeat (1000) @(negedge clk);
    if (ticks < 99 || ticks > 101) fail($sformatf("%0d scrub ticks in 1000 cycles", ticks));
    axil_write(REG_SCRUB_INTERVAL, 32'd0);
    ticks = 0;
    repeat (100) @(negedge clk);
    if (ticks != 0) fail("scrub ticks while off");

    // ------------------------------------------------------------------------
    // Commit before the superframe, first descriptor after reset
    // ------------------------------------------------------------------------
    committed = defaults;
    committed.det_thr[1] = 16'h1234;
    committed.max_iter = 6'd8;
    committed.early_stop = 1'b0;
    axil_write(REG_SH_DET_THR + 12'h4, 32'h1234);
    axil_write(REG_SH_DEC_CTRL, 32'h0000_0800);
    axil_write(REG_COMMIT, 32'd10);
    expect_read(REG_STATUS, 32'h0000_000D);
    expect_read(REG_SUPERFRAME, 32'h000A_0000);
    axil_write(REG_SH_MF_SEL, 32'h1, AXI_RESP_SLVERR);
    axil_write(REG_COMMIT, 32'd11, AXI_RESP_SLVERR);
    if (epoch != 1'b0) fail("epoch after reset");
    // superframe 5 is before the pending 10: current bank copied, flagged
    sf_request(16'd5, 20, waited);
    if (epoch != 1'b1 || bank[1] != defaults) fail("first change did not flip to a copy");
    expect_read(REG_STATUS, 32'h0000_003D);
    expect_read(REG_SUPERFRAME, 32'h000A_0005);
    // same superframe: ack at once, nothing changes
    sf_request(16'd5, 3, waited);
    if (epoch != 1'b1) fail("same superframe changed the epoch");
    // superframe 12 passes the pending 10 (no slot in 10 or 11): applied
    sf_request(16'd12, 20, waited);
    if (epoch != 1'b0 || bank[0] != committed || bank[1] != defaults)
      fail("pending set not applied");
    expect_read(REG_STATUS, 32'h0000_0005);
    expect_read(REG_SUPERFRAME, 32'h000A_000C);

    // ------------------------------------------------------------------------
    // Commit during: a change while contexts of the target epoch are in flight
    // ------------------------------------------------------------------------
    @(negedge clk);
    for (int i = 0; i < 3; i++) begin
      issue.valid = 1'b1;
      issue.epoch = 1'b0;
      @(negedge clk);
    end
    issue = '0;
    axil_write(REG_SH_LLR_SCALE, 32'h0200);
    axil_write(REG_COMMIT, 32'd14);
    committed.llr_scale = 16'h0200;
    // 13 flips to epoch 1; bank 1 had nothing in flight
    sf_request(16'd13, 20, waited);
    if (epoch != 1'b1 || bank[1] != bank[0]) fail("change to 13");
    // 14 targets bank 0, which still serves three contexts
    fork
      sf_request(16'd14, 2000, waited);
      begin
        repeat (200) @(negedge clk);
        if (sf_ack || epoch != 1'b1) fail("bank replaced while in use");
        for (int i = 0; i < 3; i++) begin
          retire.valid = 1'b1;
          retire.epoch = 1'b0;
          @(negedge clk);
          retire = '0;
          repeat (20) @(negedge clk);
        end
      end
    join
    if (waited < 240) fail($sformatf("ack after %0d cycles, before the retires", waited));
    if (epoch != 1'b0 || bank[0] != committed) fail("set for 14 not applied");
    // Commit after its superframe has begun applies at the next change only
    axil_write(REG_SH_UW_THR, 32'd7);
    axil_write(REG_COMMIT, 32'd14);
    sf_request(16'd14, 3, waited);
    if (epoch != 1'b0) fail("same superframe after commit flipped");
    expect_read(REG_STATUS, 32'h0000_000D);
    committed.uw_thr = 5'd7;
    sf_request(16'd15, 20, waited);
    if (epoch != 1'b1 || bank[1] != committed) fail("late commit not applied at 15");
    // A pending number ahead of the new superframe is not applied yet
    axil_write(REG_SH_UW_THR, 32'd3);
    axil_write(REG_COMMIT, 32'h0100);
    sf_request(16'd16, 20, waited);
    if (epoch != 1'b0 || bank[0] != committed) fail("far pending applied");
    expect_read(REG_STATUS, 32'h0000_002D);

    $display("%0d register accesses checked", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
