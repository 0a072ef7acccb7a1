// ============================================================================
// pbd_tb_tests.svh : top-level test sequences
// ============================================================================

class pbd_tests;
  pbd_env       env[];
  pbd_plan_file plan;
  pbd_mem       mem;

  function new(pbd_plan_file plan, pbd_mem mem);
    this.plan = plan;
    this.mem  = mem;
  endfunction

  function void pass_or_fail();
    foreach (env[n]) env[n].ref_model.final_check(0);
    if (error_count != 0) tb_fail($sformatf("%0d errors", error_count));
    $display("TEST PASSED");
  endfunction

  function pbd_slot_info reject_copy(pbd_slot_info slot, int unsigned tag);
    pbd_slot_info copy = new();
    copy.rel_start  = slot.rel_start;
    copy.nsym       = slot.nsym;
    copy.modulation = slot.modulation;
    copy.pre        = slot.pre;
    copy.a_bits     = slot.a_bits;
    copy.superframe = slot.superframe;
    copy.rv         = 1;
    copy.user_tag   = tag;
    copy.kind       = KIND_NONE;
    return copy;
  endfunction

  task bring_up(pbd_env e, pbd_settings_t set, int unsigned superframe);
    e.reset_instance();
    e.ctrl.start(set, superframe);
  endtask

  // --------------------------------------------------------------------------
  // End to end, QPSK and base graph 2
  // --------------------------------------------------------------------------

  task e2e_qpsk();
    pbd_env e = env[0];
    e.port.set_backpressure(70, 6);
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), 600000, "all slots");
    repeat (2000) @(posedge e.axil.clk);
    if (e.ref_model.outcome_count[OUT_GOOD] != plan.slots.size()) begin
      tb_error($sformatf("%0d of %0d slots good", e.ref_model.outcome_count[OUT_GOOD], plan.slots.size()));
    end
    pass_or_fail();
  endtask

  // Both instances share the memory model, each on its own port and region
  task e2e_dual();
    foreach (env[n]) begin
      automatic pbd_env e = env[n];
      fork
        begin
          e.port.set_backpressure(60 + 20 * n, 6);
          bring_up(e, default_settings(), 1);
          e.chan.running = 1;
          foreach (plan.slots[k]) e.post_slot(plan.slots[k]);
          e.ctrl.doorbell();
        end
      join_none
    end
    wait fork;
    foreach (env[n]) env[n].wait_reports(plan.slots.size(), 600000, "all slots");
    foreach (env[n]) begin
      if (env[n].ref_model.outcome_count[OUT_GOOD] != plan.slots.size()) begin
        tb_error($sformatf("%s: %0d of %0d slots good", env[n].name, env[n].ref_model.outcome_count[OUT_GOOD],
                           plan.slots.size()));
      end
    end
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Reset at each AXI transaction phase
  // --------------------------------------------------------------------------

  task reset_test();
    pbd_env      e = env[0];
    pbd_hold_e   phases[5] = '{HOLD_AR, HOLD_R_HALF, HOLD_AW, HOLD_W_HALF, HOLD_B};
    int unsigned next_slot = 0;
    e.port.set_backpressure(80, 4);
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    foreach (phases[p]) begin
      logic [31:0] id;
      logic [1:0]  resp;
      int unsigned good_before;
      pbd_slot_info clean;

      // traffic up to the phase
      e.port.hold         = phases[p];
      e.port.hold_reached = 0;
      for (int k = 0; k < 3; k++) e.post_slot(reject_copy(plan.slots[0], 16'h7000 + 16 * p + k));
      e.ctrl.doorbell();
      fork
        @(e.port.hold_event);
        begin
          repeat (20000) @(posedge e.axil.clk);
          tb_fail($sformatf("reset phase %s never reached", phases[p].name()));
        end
      join_any
      disable fork;
      repeat (3) @(posedge e.axil.clk);
      tb_info($sformatf("reset at phase %s", phases[p].name()));

      // reset, then a register read in the first cycle after it
      @(posedge e.axil.clk);
      #1;
      e.drive_reset(1'b0);
      e.ctrl.reset();
      repeat (8) @(posedge e.axil.clk);
      e.port.hold = HOLD_NONE;
      #1;
      e.drive_reset(1'b1);
      e.drv.lock.get();
      fork
        e.drv.read_body(REG_ID, id, resp);
        begin
          int unsigned waited = 0;
          do begin
            @(negedge e.axil.clk);
            waited++;
          end while (!(e.axil.arvalid && e.axil.arready) && waited < 64);
          if (waited > 4) tb_error($sformatf("s_axil_arready_o rose %0d cycles after the reset release", waited));
        end
      join
      e.drv.lock.put();
      if (id !== PBD_ID_VALUE || resp !== AXI_RESP_OKAY) begin
        tb_error($sformatf("ID read in the first cycle after reset: %h resp %0d", id, resp));
      end

      // clean decode of the next burst far enough ahead
      e.ctrl.start(default_settings(), 1);
      while (next_slot < plan.slots.size() &&
             plan.slots[next_slot].rel_start < e.chan.sent + 600) next_slot++;
      if (next_slot >= plan.slots.size()) tb_fail("reset test ran out of bursts");
      clean  = plan.slots[next_slot++];
      good_before = e.ref_model.outcome_count[OUT_GOOD];
      e.post_slot(clean);
      e.ctrl.doorbell();
      e.wait_reports(e.ref_model.reports + 1, 60000, $sformatf("clean decode after %s", phases[p].name()));
      if (e.ref_model.outcome_count[OUT_GOOD] != good_before + 1) tb_error("clean decode after reset not good");
    end
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  task expect_read(pbd_env e, logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask,
                   logic [1:0] resp_expected = AXI_RESP_OKAY);
    logic [31:0] data;
    logic [1:0]  resp;
    e.drv.read(addr, data, resp);
    if (resp !== resp_expected) tb_error($sformatf("read %h: resp %0d, expected %0d", addr, resp, resp_expected));
    if ((data & mask) !== (value & mask)) tb_error($sformatf("read %h: %h, expected %h (mask %h)", addr, data, value, mask));
  endtask

  task expect_write(pbd_env e, logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [1:0] resp_expected);
    logic [1:0] resp;
    e.drv.write(addr, value, resp);
    if (resp !== resp_expected) tb_error($sformatf("write %h: resp %0d, expected %0d", addr, resp, resp_expected));
  endtask

  task regs_test();
    pbd_env          e = env[0];
    logic [11:0]     unmapped[] = '{12'h01C, 12'h034, 12'h03C, 12'h05C, 12'h06C, 12'h074, 12'h0A0,
                                    12'h12C, 12'h144, 12'h238, 12'h3FC, 12'h444, 12'h47C,
                                    12'h5C4, 12'h600, 12'hFFC};
    logic [31:0]     low, high, data;
    longint unsigned at_low;

    e.ctrl.service_on = 0;
    e.chan.base       = 64'h1_0000_0000 - 3000;
    e.reset_instance();

    // reset values
    expect_read(e, REG_ID, PBD_ID_VALUE, '1);
    expect_read(e, REG_VERSION, PBD_VERSION_VALUE, '1);
    expect_read(e, REG_CTRL, 0, '1);
    expect_read(e, REG_DESC_PROD, 0, '1);
    expect_read(e, REG_DESC_CONS, 0, '1);
    expect_read(e, REG_RPT_PROD, 0, '1);
    expect_read(e, REG_RPT_CONS, 0, '1);
    expect_read(e, REG_IRQ_ENABLE, 0, '1);
    expect_read(e, REG_IRQ_STATUS, 0, '1);
    expect_read(e, REG_STATUS, 0, 32'h1A);
    for (int n = 0; n < int'(ALL_COUNTERS); n++) expect_read(e, REG_CNT_BASE + 12'(4 * n), 0, '1);
    e.ctrl.wait_init();
    expect_read(e, REG_STATUS, 32'h5, 32'h1F);

    // unmapped addresses
    foreach (unmapped[n]) begin
      expect_read(e, unmapped[n], 0, '1, AXI_RESP_SLVERR);
      expect_write(e, unmapped[n], 32'hFFFF_FFFF, AXI_RESP_SLVERR);
    end

    // read-only registers ignore writes
    expect_write(e, REG_ID, 32'h0, AXI_RESP_OKAY);
    expect_read(e, REG_ID, PBD_ID_VALUE, '1);

    // static registers: writable while disabled, refused while enabled
    e.ctrl.configure();
    expect_write(e, REG_DESC_BASE_LO, 32'h0000_1000, AXI_RESP_OKAY);
    expect_read(e, REG_DESC_BASE_LO, 32'h0000_1000, '1);
    e.ctrl.configure();
    e.ctrl.write_settings(default_settings());
    e.ctrl.commit(1);
    e.ctrl.enable();
    expect_write(e, REG_DESC_BASE_LO, 32'h0000_2000, AXI_RESP_SLVERR);
    expect_read(e, REG_DESC_BASE_LO, 32'(e.ctrl.desc_base), '1);
    expect_write(e, REG_RING_SIZE, 32'h4, AXI_RESP_SLVERR);
    expect_write(e, REG_MF_COEF_BASE, 32'h1234, AXI_RESP_SLVERR);
    expect_write(e, REG_WDOG_BASE, 32'h1000, AXI_RESP_SLVERR);
    expect_write(e, REG_SCRUB_INTERVAL, 32'h100, AXI_RESP_SLVERR);

    // commit pending refuses shadow writes and a second commit
    expect_read(e, REG_STATUS, 32'h8, 32'h8);
    expect_read(e, REG_SUPERFRAME, 32'h0001_0000, 32'hFFFF_0000);
    expect_write(e, REG_SH_LLR_SCALE, 32'h0200, AXI_RESP_SLVERR);
    expect_write(e, REG_SH_DEC_CTRL, 32'h0501, AXI_RESP_SLVERR);
    expect_write(e, REG_COMMIT, 32'h2, AXI_RESP_SLVERR);

    // a rejected entry of superframe 1 applies the set and raises a report
    e.chan.running = 1;
    e.post_slot(reject_copy(plan.slots.size() > 0 ? plan.slots[0] : new_slot(), 16'h7100));
    e.ctrl.doorbell();
    e.wait_reports(1, 20000, "report of the rejected entry");
    repeat (50) @(posedge e.axil.clk);
    expect_read(e, REG_STATUS, 32'h0, 32'h8);
    expect_read(e, REG_SUPERFRAME, 32'h1, 32'hFFFF);
    expect_write(e, REG_SH_LLR_SCALE, 32'h0100, AXI_RESP_OKAY);

    // W1C interrupt status
    expect_read(e, REG_IRQ_STATUS, 32'h1, 32'h1);
    if (e.axil.irq !== 1'b1) tb_error("irq_o low with a pending enabled report event");
    expect_write(e, REG_IRQ_STATUS, 32'h0, AXI_RESP_OKAY);
    expect_read(e, REG_IRQ_STATUS, 32'h1, 32'h1);
    expect_write(e, REG_IRQ_STATUS, 32'h1, AXI_RESP_OKAY);
    expect_read(e, REG_IRQ_STATUS, 32'h0, 32'h1);
    repeat (4) @(posedge e.axil.clk);
    if (e.axil.irq !== 1'b0) tb_error("irq_o high after W1C");
    expect_read(e, REG_CNT_BASE + 4 * CNT_REPORTS, 1, '1);
    expect_read(e, REG_CNT_BASE + 4 * CNT_REJECTED, 1, '1);
    expect_read(e, REG_RPT_PROD, 1, 32'hFFFF);

    // sample counter: reading LO latches HI across a carry into bit 32
    e.wait_counter(64'h1_0000_0000 - 200);
    at_low = e.chan.next_cnt();
    e.drv.read_ok(REG_SAMPLE_CNT_LO, low);
    e.wait_counter(64'h1_0000_0000 + 200);
    e.drv.read_ok(REG_SAMPLE_CNT_HI, high);
    if (high !== 32'(at_low >> 32)) tb_error($sformatf("SAMPLE_CNT_HI %h not latched by the LO read (%h)", high, at_low));
    if ({high, low} > at_low + 16 || {high, low} + 16 < at_low) begin
      tb_error($sformatf("SAMPLE_CNT %h, channelizer at %h", {high, low}, at_low));
    end
    pass_or_fail();
  endtask

  function pbd_slot_info new_slot();
    pbd_slot_info slot = new();
    slot.rel_start  = 64'h1000;
    slot.nsym       = 300;
    slot.modulation = MOD_QPSK;
    slot.pre        = 1;
    slot.a_bits     = 100;
    slot.superframe = 1;
    return slot;
  endfunction

  // --------------------------------------------------------------------------
  // Superframe commits
  // --------------------------------------------------------------------------

  function pbd_settings_t iter_set(int unsigned iterations);
    pbd_settings_t set = default_settings();
    set.early_stop = 0;
    set.max_iter   = iterations;
    return set;
  endfunction

  task post_group(pbd_env e, int unsigned superframe);
    foreach (plan.slots[n]) if (plan.slots[n].group == superframe) e.post_slot(plan.slots[n]);
  endtask

  task commit_test();
    pbd_env e = env[0];
    e.port.set_backpressure(80, 4);
    bring_up(e, iter_set(3), 1);
    e.chan.running = 1;

    // superframe 1 committed at bring-up, 2 before its doorbell
    post_group(e, 1);
    e.ctrl.doorbell();
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 1");
    e.ctrl.write_settings(iter_set(5));
    e.ctrl.commit(2);
    post_group(e, 2);
    e.ctrl.doorbell();
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 2");

    // superframe 3 posted and fetched first, so the set for 4 (no slots) lands at 5
    post_group(e, 3);
    e.ctrl.doorbell();
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 3");
    repeat (100) @(posedge e.axil.clk);
    e.ctrl.write_settings(iter_set(7));
    e.ctrl.commit(4);

    // superframe 6 committed while the fetch is held
    post_group(e, 5);
    e.ctrl.doorbell();
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 5");
    e.wait_reports(4, 200000, "superframes 1 and 2");
    e.port.hold = HOLD_AR;
    e.port.hold_reached = 0;
    post_group(e, 6);
    e.ctrl.doorbell();
    @(e.port.hold_event);
    repeat (50) @(posedge e.axil.clk);
    e.ctrl.write_settings(iter_set(9));
    e.ctrl.commit(6);
    repeat (50) @(posedge e.axil.clk);
    e.port.hold = HOLD_NONE;
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 6");

    // superframe 7 starts with a parity-bad entry
    e.wait_reports(8, 200000, "superframe 5");
    e.ctrl.write_settings(iter_set(11));
    e.ctrl.commit(7);
    post_group(e, 7);
    e.ctrl.doorbell();
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 7");

    // superframe 8 committed only after its prefetch, so it keeps the set of 7
    post_group(e, 8);
    e.ctrl.doorbell();
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 8");
    repeat (100) @(posedge e.axil.clk);
    e.ctrl.write_settings(iter_set(13));
    e.ctrl.commit(8);

    e.wait_reports(plan.slots.size(), 400000, "all superframes");
    expect_read(e, REG_STATUS, 32'h8, 32'h8);
    expect_read(e, REG_SUPERFRAME, 32'h0008_0008, '1);
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Plan validation
  // --------------------------------------------------------------------------

  task reject_test();
    pbd_env          e = env[0];
    int unsigned     posted = 0;
    longint unsigned late_start;
    e.chan.base = ((64'd1 << CNT_W) - plan.wrap_at) & ((64'd1 << CNT_W) - 1);
    e.port.set_backpressure(70, 6);
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) if (plan.slots[n].group == 0) begin
      e.post_slot(plan.slots[n]);
      posted++;
    end
    e.ctrl.doorbell();

    // the late entry goes in once its window has left the buffer
    late_start = 0;
    foreach (plan.slots[n]) if (plan.slots[n].group == 1 && plan.slots[n].kind == KIND_NONE) begin
      late_start = plan.slots[n].rel_start;
    end
    e.wait_counter((e.chan.base + late_start + SBUF_DEPTH + 2000) & ((64'd1 << CNT_W) - 1));
    foreach (plan.slots[n]) if (plan.slots[n].group == 1) begin
      e.post_slot(plan.slots[n]);
      posted++;
    end
    e.ctrl.doorbell();
    e.wait_reports(posted, 400000, "all entries");
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Muted carrier
  // --------------------------------------------------------------------------

  task muted_test();
    pbd_env e = env[0];
    e.port.set_backpressure(80, 4);
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), 300000, "all slots");
    if (e.ref_model.outcome_count[OUT_NOT_DETECTED] != 3) begin
      tb_error($sformatf("%0d slots not detected, expected 3", e.ref_model.outcome_count[OUT_NOT_DETECTED]));
    end
    pass_or_fail();
  endtask

  task run(string name);
    case (name)
      "e2e_qpsk": e2e_qpsk();
      "e2e_dual": e2e_dual();
      "reset":    reset_test();
      "regs":     regs_test();
      "commit":   commit_test();
      "reject":   reject_test();
      "muted":    muted_test();
      default:    tb_fail({"unknown test ", name});
    endcase
  endtask
endclass
