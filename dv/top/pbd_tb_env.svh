// ============================================================================
// pbd_tb_env.svh : models of one instance and their reset
// ============================================================================

class pbd_env;
  string              name;
  virtual pbd_axis_if axis;
  virtual pbd_axi_if  axi;
  virtual pbd_axil_if axil;
  pbd_plan_file       plan;
  pbd_chan            chan;
  pbd_mem_port        port;
  pbd_axil_drv        drv;
  pbd_ctrl_model      ctrl;
  pbd_ref_model       ref_model;
  pbd_monitor         mon;
  pbd_cover_mon       cover_mon;

  function new(string name, virtual pbd_axis_if axis, virtual pbd_axi_if axi, virtual pbd_axil_if axil,
               pbd_plan_file plan, pbd_mem mem, longint unsigned region);
    this.name = name;
    this.axis = axis;
    this.axi  = axi;
    this.axil = axil;
    this.plan = plan;
    chan      = new(axis, plan);
    port      = new({name, ".mem"}, axi, mem);
    drv       = new(axil);
    ctrl      = new({name, ".ctrl"}, drv, mem, plan, region);
    ref_model = new(name, plan, chan, mem);
    mon       = new({name, ".mon"}, axi, axil, ref_model);
    cover_mon = new(name, axi, axil, ref_model, chan);
  endfunction

  function void drive_reset(logic value);
    axis.rst_n <= value;
    axi.rst_n  <= value;
    axil.rst_n <= value;
  endfunction

  task start_threads();
    drv.idle();
    fork
      port.run();
      chan.run();
      mon.run();
      cover_mon.run();
      ctrl.service();
    join_none
  endtask

  // The instance, its memory port and its controller are reset together.
  // Returns at a rising edge plus one step with reset released.
  task reset_instance(int unsigned cycles = 16);
    @(posedge axil.clk);
    #1;
    drive_reset(1'b0);
    ctrl.reset();
    repeat (cycles) @(posedge axil.clk);
    #1;
    drive_reset(1'b1);
  endtask

  task post_slot(pbd_slot_info slot);
    ctrl.post(slot.descriptor(chan.base));
  endtask

  // wait until the model holds this many reports, watchdog aside
  task wait_reports(int unsigned count, int unsigned limit, string what);
    int unsigned waited = 0;
    while (ref_model.reports < count) begin
      @(posedge axil.clk);
      if (++waited > limit) begin
        tb_fail($sformatf("%s: %0d of %0d reports after %0d cycles (%s)", name, ref_model.reports, count,
                          limit, what));
      end
    end
  endtask

  task wait_fetched(int unsigned count, int unsigned limit, string what);
    int unsigned waited = 0;
    while (mon.fetched < count) begin
      @(posedge axil.clk);
      if (++waited > limit) tb_fail($sformatf("%s: %0d of %0d descriptors fetched (%s)", name, mon.fetched, count, what));
    end
  endtask

  // Every statistics and error counter against the model, once the
  // counters have followed the last report the model saw
  task check_counters();
    logic [31:0] value;
    int unsigned expected;
    repeat (200) @(posedge axil.clk);
    for (int unsigned n = 0; n < ALL_COUNTERS; n++) begin
      drv.read_ok(REG_CNT_BASE + 12'(4 * n), value);
      expected = ref_model.tally[n];
      if (n == CNT_ECC_CORRECTED || n == CNT_ECC_UNCORRECTABLE) begin
        if (value < expected || (expected == 0 && value != 0)) begin
          tb_error($sformatf("%s: counter %0d reads %0d for %0d planted errors", name, n, value, expected));
        end
      end else if (value != expected) begin
        tb_error($sformatf("%s: counter %0d reads %0d, model expects %0d", name, n, value, expected));
      end
    end
  endtask

  task wait_counter(longint unsigned counter);
    while (((chan.next_cnt() - counter) & ((64'd1 << CNT_W) - 1)) >= (64'd1 << 47)) @(posedge axil.clk);
  endtask
endclass
