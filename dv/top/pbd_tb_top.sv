// ============================================================================
// pbd_tb_top.sv : top-level testbench with one or two instances
// ============================================================================

module pbd_tb_top;
  import pbd_pkg::*;
  import pbd_tb_pkg::*;

  parameter int unsigned INSTANCES = 1;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  // One binary serves the single- and dual-instance tests. The clock of an
  // instance above +instances= stays low, so the idle instance costs no
  // simulation time. Instance 0 takes clk directly to keep its timing exact.
  int unsigned          active = 1;
  logic [INSTANCES-1:0] inst_on;

  initial begin
    if (!$value$plusargs("instances=%d", active)) active = 1;
    if (active < 1 || active > INSTANCES) begin
      tb_fail($sformatf("+instances=%0d, the bench has %0d", active, INSTANCES));
    end
    for (int n = 0; n < int'(INSTANCES); n++) inst_on[n] = n < int'(active);
  end

  pbd_axis_if axis[INSTANCES] (clk);
  pbd_axi_if  axi[INSTANCES] (clk);
  pbd_axil_if axil[INSTANCES] (clk);

  virtual pbd_axis_if vaxis[INSTANCES];
  virtual pbd_axi_if  vaxi[INSTANCES];
  virtual pbd_axil_if vaxil[INSTANCES];
  virtual pbd_jobs_if vjobs[INSTANCES];

  // ==========================================================================
  // Instances
  // ==========================================================================

  for (genvar n = 0; n < INSTANCES; n++) begin : g_inst
    logic inst_clk;

    if (n == 0) begin : g_clk
      assign inst_clk = clk;
    end else begin : g_clk
      assign inst_clk = clk & inst_on[n];
    end

    pbd_jobs_if jobs (inst_clk);

    initial begin
      vaxis[n] = axis[n];
      vaxi[n]  = axi[n];
      vaxil[n] = axil[n];
      vjobs[n] = jobs;
      axis[n].rst_n = 1'b0;
      axi[n].rst_n  = 1'b0;
      axil[n].rst_n = 1'b0;
    end

    pbd_top u_dut (
      .clk_i            (inst_clk),
      .rst_ni           (axil[n].rst_n),
      .s_axis_tvalid_i  (axis[n].tvalid),
      .s_axis_tready_o  (axis[n].tready),
      .s_axis_tdata_i   (axis[n].tdata),
      .s_axis_tuser_i   (axis[n].tuser),
      .m_axi_awvalid_o  (axi[n].awvalid),
      .m_axi_awready_i  (axi[n].awready),
      .m_axi_awid_o     (axi[n].awid),
      .m_axi_awaddr_o   (axi[n].awaddr),
      .m_axi_awlen_o    (axi[n].awlen),
      .m_axi_awsize_o   (axi[n].awsize),
      .m_axi_awburst_o  (axi[n].awburst),
      .m_axi_wvalid_o   (axi[n].wvalid),
      .m_axi_wready_i   (axi[n].wready),
      .m_axi_wdata_o    (axi[n].wdata),
      .m_axi_wstrb_o    (axi[n].wstrb),
      .m_axi_wlast_o    (axi[n].wlast),
      .m_axi_bvalid_i   (axi[n].bvalid),
      .m_axi_bready_o   (axi[n].bready),
      .m_axi_bid_i      (axi[n].bid),
      .m_axi_bresp_i    (axi[n].bresp),
      .m_axi_arvalid_o  (axi[n].arvalid),
      .m_axi_arready_i  (axi[n].arready),
      .m_axi_arid_o     (axi[n].arid),
      .m_axi_araddr_o   (axi[n].araddr),
      .m_axi_arlen_o    (axi[n].arlen),
      .m_axi_arsize_o   (axi[n].arsize),
      .m_axi_arburst_o  (axi[n].arburst),
      .m_axi_rvalid_i   (axi[n].rvalid),
      .m_axi_rready_o   (axi[n].rready),
      .m_axi_rid_i      (axi[n].rid),
      .m_axi_rdata_i    (axi[n].rdata),
      .m_axi_rresp_i    (axi[n].rresp),
      .m_axi_rlast_i    (axi[n].rlast),
      .s_axil_awvalid_i (axil[n].awvalid),
      .s_axil_awready_o (axil[n].awready),
      .s_axil_awaddr_i  (axil[n].awaddr),
      .s_axil_wvalid_i  (axil[n].wvalid),
      .s_axil_wready_o  (axil[n].wready),
      .s_axil_wdata_i   (axil[n].wdata),
      .s_axil_wstrb_i   (axil[n].wstrb),
      .s_axil_bvalid_o  (axil[n].bvalid),
      .s_axil_bready_i  (axil[n].bready),
      .s_axil_bresp_o   (axil[n].bresp),
      .s_axil_arvalid_i (axil[n].arvalid),
      .s_axil_arready_o (axil[n].arready),
      .s_axil_araddr_i  (axil[n].araddr),
      .s_axil_rvalid_o  (axil[n].rvalid),
      .s_axil_rready_i  (axil[n].rready),
      .s_axil_rdata_o   (axil[n].rdata),
      .s_axil_rresp_o   (axil[n].rresp),
      .irq_o            (axil[n].irq)
    );

    // block jobs for the cover monitor
`ifndef PBD_GATE_NETLIST
    assign jobs.ctx_take = u_dut.dem_ctx_valid && u_dut.dem_ctx_ready;
    assign jobs.ctx      = u_dut.dem_ctx;
    assign jobs.push     = u_dut.rrec_job_valid && u_dut.rrec_job_ready;
    assign jobs.pushed   = u_dut.rrec_job;
    assign jobs.pop      = u_dut.dec_job_valid && u_dut.dec_job_ready;
    assign jobs.popped   = u_dut.dec_job;
    assign jobs.hand     = u_dut.ldpc_ctx_valid && u_dut.ldpc_ctx_ready;
    assign jobs.handed   = u_dut.ldpc_ctx;
    assign jobs.flush    = u_dut.flush.start;
    assign jobs.drop     = u_dut.drop;
`else
    // A netlist keeps none of these nets, and the cover monitor is not read
    // on a netlist, so it sees no jobs there
    assign jobs.ctx_take = 1'b0;
    assign jobs.ctx      = '0;
    assign jobs.push     = 1'b0;
    assign jobs.pushed   = '0;
    assign jobs.pop      = 1'b0;
    assign jobs.popped   = '0;
    assign jobs.hand     = 1'b0;
    assign jobs.handed   = '0;
    assign jobs.flush    = 1'b0;
    assign jobs.drop     = '0;
`endif
  end

  pbd_tb_inject u_inject (.clk(clk));

  // ==========================================================================
  // Test
  // ==========================================================================

  pbd_plan_file plan;
  pbd_mem       mem;
  pbd_tests     tests;

  initial begin
    string           test_name;
    string           gen_dir;
    longint unsigned cnt_base;
    longint unsigned max_cycles;

    if (!$value$plusargs("test=%s", test_name)) tb_fail("no +test=");
    if (!$value$plusargs("gen=%s", gen_dir)) tb_fail("no +gen=");
    if (!$value$plusargs("cnt_base=%h", cnt_base)) cnt_base = 64'h0000_1000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;

    plan = new(gen_dir);
    plan.load();
    plan.cross_check();
    mem   = new();
    tests = new(plan, mem);
    tests.env = new[active];
    #1;
    for (int n = 0; n < int'(active); n++) begin
      tests.env[n] = new($sformatf("inst%0d", n), vaxis[n], vaxi[n], vaxil[n], plan, mem,
                         40'h10_0000_0000 + 40'h100_0000 * n);
      tests.env[n].chan.base = cnt_base;
      tests.env[n].ref_model.instance_index = n;
      tests.env[n].cover_mon.jobs = vjobs[n];
      tests.env[n].start_threads();
    end

    fork
      tests.run(test_name);
      begin
        wait (cycle_count >= max_cycles);
        tb_fail($sformatf("watchdog: %0d cycles", max_cycles));
      end
    join_any
    $finish;
  end
endmodule
