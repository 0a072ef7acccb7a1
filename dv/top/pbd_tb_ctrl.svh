// ============================================================================
// pbd_tb_ctrl.svh : AXI4-Lite driver and controller model
// ============================================================================

typedef struct {
  int unsigned mf_sel;
  int unsigned det_thr[4];
  int unsigned coll_ratio;
  int unsigned uw_thr;
  int unsigned loop_kp;
  int unsigned loop_ki;
  int unsigned apsk_r1;
  int unsigned apsk_r2;
  int unsigned llr_scale;
  bit          early_stop;
  int unsigned max_iter;
} pbd_settings_t;

// Suggested watchdog limit, used by every stage unless a test sets its own
localparam int unsigned WDOG_LIMIT_DEFAULT = 131072;

// Ring ratio 2.85 at unit average energy: r1 = 0.3971, r2 = 1.1318 (Q2.14)
function automatic pbd_settings_t default_settings();
  pbd_settings_t set;
  set.mf_sel     = 3;
  set.det_thr    = '{16'h4CCC, 16'h4CCC, 16'h4CCC, 16'h4CCC};
  set.coll_ratio = 16'hC000;
  set.uw_thr     = 4;
  set.loop_kp    = 16'h0400;
  set.loop_ki    = 16'h0010;
  set.apsk_r1    = 16'd6506;
  set.apsk_r2    = 16'd18543;
  set.llr_scale  = 16'h0100;
  set.early_stop = 1'b1;
  set.max_iter   = 20;
  return set;
endfunction

// ----------------------------------------------------------------------------
// AXI4-Lite driver
// ----------------------------------------------------------------------------

class pbd_axil_drv;
  virtual pbd_axil_if vif;
  semaphore           lock;
  int unsigned        timeout = 4000;
  bit                 aborted;

  function new(virtual pbd_axil_if vif);
    this.vif = vif;
    lock     = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endfunction

  // Call at a rising edge plus one step; returns there
  task write_body(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                  output logic [1:0] resp);
    bit          aw_done = 0;
    bit          w_done  = 0;
    bit          aw_fire, w_fire;
    int unsigned waited  = 0;
    aborted     = 0;
    resp        = 2'bxx;
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strb;
    vif.bready  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        aborted = 1;
        idle();
        return;
      end
      aw_fire = vif.awvalid && vif.awready;
      w_fire  = vif.wvalid && vif.wready;
      @(posedge vif.clk);
      #1;
      if (aw_fire) begin
        aw_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (w_fire) begin
        w_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (++waited > timeout) tb_fail($sformatf("register write %h: no AW or W ready", addr));
    end
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        aborted = 1;
        idle();
        return;
      end
      if (vif.bvalid) begin
        resp = vif.bresp;
        @(posedge vif.clk);
        #1;
        vif.bready <= 1'b0;
        return;
      end
      @(posedge vif.clk);
      #1;
      if (++waited > timeout) tb_fail($sformatf("register write %h: no B response", addr));
    end
  endtask

  task read_body(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    bit          ar_fire;
    int unsigned waited = 0;
    aborted     = 0;
    data        = 'x;
    resp        = 2'bxx;
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.rready  <= 1'b1;
    do begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        aborted = 1;
        idle();
        return;
      end
      ar_fire = vif.arvalid && vif.arready;
      @(posedge vif.clk);
      #1;
      if (++waited > timeout) tb_fail($sformatf("register read %h: no AR ready", addr));
    end while (!ar_fire);
    vif.arvalid <= 1'b0;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        aborted = 1;
        idle();
        return;
      end
      if (vif.rvalid) begin
        data = vif.rdata;
        resp = vif.rresp;
        @(posedge vif.clk);
        #1;
        vif.rready <= 1'b0;
        return;
      end
      @(posedge vif.clk);
      #1;
      if (++waited > timeout) tb_fail($sformatf("register read %h: no R response", addr));
    end
  endtask

  task write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp,
             input logic [3:0] strb = 4'hF);
    lock.get();
    @(posedge vif.clk);
    #1;
    write_body(addr, data, strb, resp);
    lock.put();
  endtask

  task read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    lock.get();
    @(posedge vif.clk);
    #1;
    read_body(addr, data, resp);
    lock.put();
  endtask

  task write_ok(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (!aborted && resp != AXI_RESP_OKAY) tb_error($sformatf("register write %h = %h: resp %0d", addr, data, resp));
  endtask

  task read_ok(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (!aborted && resp != AXI_RESP_OKAY) tb_error($sformatf("register read %h: resp %0d", addr, resp));
  endtask
endclass

// ----------------------------------------------------------------------------
// Controller model
// ----------------------------------------------------------------------------

class pbd_ctrl_model;
  pbd_axil_drv     drv;
  pbd_mem          mem;
  pbd_plan_file    plan;
  string           name;
  longint unsigned desc_base;
  longint unsigned rpt_base;
  longint unsigned pay_base;
  int unsigned     desc_size = 64;
  int unsigned     ring_size = 16;
  int unsigned     pay_slot;
  int unsigned     desc_prod;
  int unsigned     rpt_cons;
  int unsigned     reports_taken;
  int unsigned     irq_seen;
  bit              service_on = 1;
  int unsigned     poll_cycles = 256;
  int unsigned     consume_delay;
  int unsigned     wdog_limit[STAGES] = '{default: WDOG_LIMIT_DEFAULT};
  int unsigned     scrub_interval;
  logic [31:0]     irq_seen_bits;

  function new(string name, pbd_axil_drv drv, pbd_mem mem, pbd_plan_file plan, longint unsigned region);
    this.name = name;
    this.drv  = drv;
    this.mem  = mem;
    this.plan = plan;
    desc_base = region;
    rpt_base  = region + 40'h1_0000;
    pay_base  = region + 40'h2_0000;
  endfunction

  // Software state is lost with the instance reset
  function void reset();
    desc_prod     = 0;
    rpt_cons      = 0;
    reports_taken = 0;
  endfunction

  task wait_init(int unsigned limit = 40000);
    logic [31:0] status;
    for (int unsigned n = 0; n < limit; n += 64) begin
      drv.read_ok(REG_STATUS, status);
      if (status[2]) return;
      repeat (64) @(posedge drv.vif.clk);
    end
    tb_fail({name, ": STATUS.init_done never set"});
  endtask

  task configure();
    drv.write_ok(REG_DESC_BASE_LO, desc_base[31:0]);
    drv.write_ok(REG_DESC_BASE_HI, 32'(desc_base >> 32));
    drv.write_ok(REG_DESC_SIZE, desc_size);
    drv.write_ok(REG_RPT_BASE_LO, rpt_base[31:0]);
    drv.write_ok(REG_RPT_BASE_HI, 32'(rpt_base >> 32));
    drv.write_ok(REG_PAY_BASE_LO, pay_base[31:0]);
    drv.write_ok(REG_PAY_BASE_HI, 32'(pay_base >> 32));
    drv.write_ok(REG_RING_SIZE, ring_size);
    drv.write_ok(REG_PAY_SLOT, pay_slot);
    for (int s = 0; s < int'(MF_SETS); s++) begin
      for (int t = 0; t < int'(MF_UNIQUE); t++) begin
        drv.write_ok(REG_MF_COEF_BASE + 12'(128 * s + 4 * t), {16'h0, plan.mf_coef[s][t]});
      end
    end
    for (int s = 0; s < int'(STAGES); s++) drv.write_ok(REG_WDOG_BASE + 12'(4 * s), wdog_limit[s]);
    drv.write_ok(REG_SCRUB_INTERVAL, scrub_interval);
    drv.write_ok(REG_IRQ_COALESCE, 32'h0);
    drv.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_REPORT);
  endtask

  task write_settings(pbd_settings_t set);
    drv.write_ok(REG_SH_MF_SEL, set.mf_sel);
    for (int p = 0; p < 4; p++) drv.write_ok(REG_SH_DET_THR + 12'(4 * p), set.det_thr[p]);
    drv.write_ok(REG_SH_COLL_RATIO, set.coll_ratio);
    drv.write_ok(REG_SH_UW_THR, set.uw_thr);
    drv.write_ok(REG_SH_LOOP_GAIN, {16'(set.loop_ki), 16'(set.loop_kp)});
    drv.write_ok(REG_SH_APSK_RADII, {16'(set.apsk_r2), 16'(set.apsk_r1)});
    drv.write_ok(REG_SH_LLR_SCALE, set.llr_scale);
    drv.write_ok(REG_SH_DEC_CTRL, {18'h0, 6'(set.max_iter), 7'h0, set.early_stop});
  endtask

  task commit(int unsigned superframe);
    drv.write_ok(REG_COMMIT, superframe);
  endtask

  task enable(bit on = 1);
    drv.write_ok(REG_CTRL, {31'h0, on});
  endtask

  // Controller bring-up after reset
  task start(pbd_settings_t set, int unsigned superframe);
    reset();
    wait_init();
    configure();
    write_settings(set);
    commit(superframe);
    enable();
  endtask

  task post(pbd_desc_t desc);
    longint unsigned addr = desc_base + 16 * (desc_prod % desc_size);
    mem.write(addr, desc[63:0]);
    mem.write(addr + 8, desc[127:64]);
    desc_prod = (desc_prod + 1) & 16'hFFFF;
  endtask

  task doorbell();
    drv.write_ok(REG_DESC_PROD, desc_prod);
  endtask

  // Reports are handed back after a settable delay, so a full ring can be forced
  task service();
    forever begin
      logic [31:0] prod;
      logic [31:0] status;
      fork
        @(posedge drv.vif.irq);
        repeat (poll_cycles) @(posedge drv.vif.clk);
      join_any
      disable fork;
      if (!drv.vif.rst_n || !service_on) continue;
      drv.read_ok(REG_IRQ_STATUS, status);
      if (drv.aborted) continue;
      if (status != 0) begin
        irq_seen++;
        irq_seen_bits |= status;
        drv.write_ok(REG_IRQ_STATUS, status);
      end
      drv.read_ok(REG_RPT_PROD, prod);
      if (drv.aborted) continue;
      if (prod[15:0] != 16'(rpt_cons)) begin
        repeat (consume_delay) @(posedge drv.vif.clk);
        reports_taken += (prod[15:0] - 16'(rpt_cons)) & 16'hFFFF;
        rpt_cons = prod[15:0];
        drv.write_ok(REG_RPT_CONS, rpt_cons);
      end
    end
  endtask
endclass
