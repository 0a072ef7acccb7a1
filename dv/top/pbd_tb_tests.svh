// ============================================================================
// pbd_tb_tests.svh : top-level test sequences
// ============================================================================

// ----------------------------------------------------------------------------
// Write strobe checker
// ----------------------------------------------------------------------------

// Payload beats without strobes are legal only at the tail of a burst whose
// slot was flushed after the burst began, and then its report must say FLUSHED.
class pbd_strobe_check;
  virtual pbd_axi_if axi;
  pbd_ctrl_model     ctrl;
  pbd_plan_file      plan;
  string             name;

  longint unsigned   aw_addr[$];
  int unsigned       aw_len[$];
  logic [63:0]       w_data[$];
  logic [7:0]        w_strb[$];
  int unsigned       beat;
  bit                blank;
  bit                interrupted[int unsigned];
  logic [63:0]       partial[int unsigned][int unsigned];
  logic [63:0]       report_word[4];
  int unsigned       interrupted_payloads;
  int unsigned       blank_beats;

  function new(string name, virtual pbd_axi_if axi, pbd_ctrl_model ctrl, pbd_plan_file plan);
    this.name = name;
    this.axi  = axi;
    this.ctrl = ctrl;
    this.plan = plan;
  endfunction

  function void clear();
    aw_addr.delete();
    aw_len.delete();
    w_data.delete();
    w_strb.delete();
    beat  = 0;
    blank = 0;
    interrupted.delete();
    partial.delete();
  endfunction

  function void on_beat(longint unsigned addr, logic [63:0] data, logic [7:0] strb);
    int unsigned     slot_bytes = pay_slot_bytes(ctrl.pay_slot);
    longint unsigned pay_end = ctrl.pay_base + slot_bytes * ctrl.ring_size;
    longint unsigned rpt_end = ctrl.rpt_base + 32 * ctrl.ring_size;
    int unsigned     slot;
    if (strb != 8'hFF && strb != 8'h00) tb_error($sformatf("%s: write beat at %h with strobes %h", name, addr, strb));
    if (addr >= ctrl.pay_base && addr < pay_end) begin
      slot = int'((addr - ctrl.pay_base) / slot_bytes);
      if (strb == 8'h00) begin
        blank = 1;
        blank_beats++;
        interrupted[slot] = 1;
      end else begin
        if (blank) tb_error($sformatf("%s: payload beat at %h has strobes after a blank beat of its burst", name, addr));
        partial[slot][int'((addr - ctrl.pay_base) % slot_bytes / 8)] = data;
      end
    end else if (addr >= ctrl.rpt_base && addr < rpt_end) begin
      slot = int'((addr - ctrl.rpt_base) / 32);
      if (strb != 8'hFF) tb_error($sformatf("%s: report beat at %h without strobes", name, addr));
      report_word[int'((addr - ctrl.rpt_base) % 32 / 8)] = data;
      if ((addr - ctrl.rpt_base) % 32 == 24) report_seen(slot);
    end
  endfunction

  function void report_seen(int unsigned slot);
    pbd_report_t report;
    for (int w = 0; w < 4; w++) report[64 * w +: 64] = report_word[w];
    if (interrupted.exists(slot) && interrupted[slot]) begin
      if (report.outcome != OUT_FLUSHED) begin
        tb_error($sformatf("%s: payload of ring slot %0d has blank beats, report outcome %0d (tag %0d)", name, slot,
                           report.outcome, report.user_tag));
      end
      interrupted_payloads++;

      // the strobed part must be the start of the right payload
      foreach (plan.slots[n]) if (plan.slots[n].user_tag == report.user_tag) begin
        foreach (partial[slot][w]) begin
          if (w >= plan.slots[n].payload.size() || partial[slot][w] !== plan.slots[n].payload[w]) begin
            tb_error($sformatf("%s: partial payload word %0d of tag %0d is %h", name, w, report.user_tag,
                               partial[slot][w]));
          end
        end
      end
    end
    interrupted[slot] = 0;
    partial.delete(slot);
  endfunction

  task run();
    forever begin
      @(negedge axi.clk);
      if (!axi.rst_n) begin
        clear();
        continue;
      end
      if (axi.awvalid && axi.awready) begin
        aw_addr.push_back(axi.awaddr);
        aw_len.push_back(axi.awlen);
      end
      if (axi.wvalid && axi.wready) begin
        w_data.push_back(axi.wdata);
        w_strb.push_back(axi.wstrb);
      end
      while (aw_addr.size() > 0 && w_data.size() > 0) begin
        on_beat(aw_addr[0] + 8 * beat, w_data.pop_front(), w_strb.pop_front());
        if (beat == aw_len[0]) begin
          void'(aw_addr.pop_front());
          void'(aw_len.pop_front());
          beat  = 0;
          blank = 0;
        end else begin
          beat++;
        end
      end
    end
  endtask
endclass

class pbd_tests;
  pbd_env       env[];
  pbd_plan_file plan;
  pbd_mem       mem;

  function new(pbd_plan_file plan, pbd_mem mem);
    this.plan = plan;
    this.mem  = mem;
  endfunction

  task pass_or_fail();
    foreach (env[n]) env[n].ref_model.final_check(0);
    foreach (env[n]) env[n].check_counters();
    if (error_count != 0) tb_fail($sformatf("%0d errors", error_count));
    $display("TEST PASSED");
  endtask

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
    logic [11:0]     unmapped[] = '{12'h01C, 12'h034, 12'h03C, 12'h06C, 12'h074, 12'h0A0,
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

    // payload slot size, code 3 reads back
    expect_read(e, REG_PAY_SLOT, 0, '1);
    expect_write(e, REG_PAY_SLOT, 32'h3, AXI_RESP_OKAY);
    expect_read(e, REG_PAY_SLOT, 32'h3, '1);
    expect_write(e, REG_PAY_SLOT, 32'h0, AXI_RESP_OKAY);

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
    expect_write(e, REG_PAY_SLOT, 32'h1, AXI_RESP_SLVERR);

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

  task wait_superframe(pbd_env e, int unsigned superframe, int unsigned limit);
    logic [31:0] value;
    for (int unsigned waited = 0; waited < limit; waited += 64) begin
      e.ctrl.drv.read_ok(REG_SUPERFRAME, value);
      if (value[15:0] == 16'(superframe)) return;
      repeat (64) @(posedge e.axil.clk);
    end
    tb_fail($sformatf("superframe %0d never became current", superframe));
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

    // superframe 8 committed only after its change has taken effect, so it
    // keeps the set of 7. The change can wait for older slots to retire, so
    // the current superframe number is polled rather than the fetch.
    post_group(e, 8);
    e.ctrl.doorbell();
    e.wait_fetched(e.ctrl.desc_prod, 20000, "superframe 8");
    wait_superframe(e, 8, 400000);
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

  // --------------------------------------------------------------------------
  // Channelizer events
  // --------------------------------------------------------------------------

  localparam int unsigned EVENT_SKIP = 0;
  localparam int unsigned EVENT_JUMP = 1;

  int unsigned     event_kind[$];
  longint unsigned event_where[$];
  longint unsigned event_count[$];
  int unsigned     events_done;

  function void load_events();
    int          fd;
    int          got;
    int unsigned count;
    int unsigned kind;
    int unsigned where;
    int unsigned samples;
    fd  = plan.open_file("events.hex");
    got = $fscanf(fd, "%h", count);
    if (got != 1) tb_fail("events.hex unreadable");
    for (int n = 0; n < int'(count); n++) begin
      got = $fscanf(fd, "%h %h %h", kind, where, samples);
      if (got != 3) tb_fail($sformatf("events.hex line %0d unreadable", n));
      event_kind.push_back(kind);
      event_where.push_back(where);
      event_count.push_back(samples);
    end
    $fclose(fd);
  endfunction

  // A skip loses samples, so the counter stays tied to the stream position.
  // A jump moves the counter alone, so later slots are posted after it.
  task play_events(pbd_env e);
    foreach (event_kind[n]) begin
      longint unsigned first;
      wait (e.chan.sent >= event_where[n]);
      first = e.chan.next_cnt();
      if (event_kind[n] == EVENT_SKIP) e.chan.sent += event_count[n];
      else if (event_kind[n] == EVENT_JUMP) e.chan.base = (e.chan.base + event_count[n]) & ((64'd1 << CNT_W) - 1);
      else tb_fail($sformatf("events.hex: unknown event kind %0d", event_kind[n]));
      e.ref_model.note_gap(first, event_count[n]);
      events_done++;
      tb_info($sformatf("counter %h: %s of %0d samples", first, event_kind[n] == EVENT_SKIP ? "skip" : "jump",
                        event_count[n]));
    end
  endtask

  // --------------------------------------------------------------------------
  // Helpers for the corner cases
  // --------------------------------------------------------------------------

  function longint unsigned counter_at(pbd_env e, longint unsigned position);
    return (e.chan.base + position) & ((64'd1 << CNT_W) - 1);
  endfunction

  function longint unsigned span_end_of(pbd_slot_info slot);
    return slot.rel_start + 2 * slot.nsym + SEARCH_HALF + MF_HALF;
  endfunction

  function int unsigned group_size(int unsigned group);
    int unsigned count = 0;
    foreach (plan.slots[n]) if (plan.slots[n].group == group) count++;
    return count;
  endfunction

  function pbd_slot_info group_slot(int unsigned group, int unsigned position);
    int unsigned seen = 0;
    foreach (plan.slots[n]) if (plan.slots[n].group == group) begin
      if (seen == position) return plan.slots[n];
      seen++;
    end
    tb_fail($sformatf("plan has no slot %0d in group %0d", position, group));
    return null;
  endfunction

  function bit report_of(pbd_env e, pbd_slot_info slot, output pbd_report_t report);
    foreach (e.ref_model.history[n]) if (e.ref_model.history[n].user_tag == 15'(slot.user_tag)) begin
      report = e.ref_model.history[n];
      return 1;
    end
    return 0;
  endfunction

  function void expect_outcome(pbd_env e, pbd_slot_info slot, pbd_outcome_e outcome, string what);
    pbd_report_t report;
    if (!report_of(e, slot, report)) tb_error($sformatf("%s: no report for tag %0d", what, slot.user_tag));
    else if (report.outcome != outcome) begin
      tb_error($sformatf("%s: tag %0d outcome %0d, expected %0d", what, slot.user_tag, report.outcome, outcome));
    end
  endfunction

  function void expect_group_good(pbd_env e, int unsigned group, string what);
    foreach (plan.slots[n]) if (plan.slots[n].group == group) expect_outcome(e, plan.slots[n], OUT_GOOD, what);
  endfunction

  task expect_counter(pbd_env e, int unsigned index, int unsigned value, string what);
    logic [31:0] data;
    e.drv.read_ok(REG_CNT_BASE + 12'(4 * index), data);
    if (data != value) tb_error($sformatf("%s counter %0d reads %0d, expected %0d", what, index, data, value));
  endtask

  // Where a dropped slot was, judged from the report fields of the stages it reached
  function string drop_stage(pbd_report_t report);
    if (report.peak == 0 && report.second == 0) return "queued or in detection (no search result)";
    if (report.timing == 0 && report.freq == 0 && report.phase == 0) return "detected, no estimates";
    return "in estimation or later (estimates present)";
  endfunction

  // --------------------------------------------------------------------------
  // Back-to-back long bursts after an idle stretch
  // --------------------------------------------------------------------------

  task b2b_long_test();
    pbd_env      e = env[0];
    int unsigned posted = group_size(0);
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;

    // the decoys of group 9 stay unposted
    post_group(e, 0);
    e.ctrl.doorbell();
    e.wait_reports(posted, 380000, "back-to-back long bursts");
    expect_group_good(e, 0, "back-to-back long bursts");
    expect_counter(e, CNT_GAP, 0, "gap");
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Sample counter wrap
  // --------------------------------------------------------------------------

  task wrap_test();
    pbd_env      e = env[0];
    int unsigned posted = group_size(0);
    e.chan.base = ((64'd1 << CNT_W) - plan.wrap_at) & ((64'd1 << CNT_W) - 1);
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    post_group(e, 0);
    e.ctrl.doorbell();
    e.wait_reports(posted, 150000, "bursts across the counter wrap");
    expect_group_good(e, 0, "bursts across the counter wrap");
    expect_counter(e, CNT_GAP, 0, "gap");
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Overflow behind a full report ring
  // --------------------------------------------------------------------------

  task overflow_test();
    pbd_env          e = env[0];
    int unsigned     hold_drops;
    int unsigned     drops = 0;
    int unsigned     posted;
    bit              written_while_full = 0;
    longint unsigned deadline;
    pbd_slot_info    last_held;
    logic [31:0]     status;

    // 0 holds the ring until every held slot is past its overwrite point
    if (!$value$plusargs("hold_drops=%d", hold_drops)) hold_drops = 0;
    e.ctrl.ring_size = 2;
    e.ref_model.overflow_watch = 1;
    e.ref_model.check_arrival  = 1;
    e.port.set_backpressure(80, 4);
    bring_up(e, default_settings(), 1);
    e.ctrl.service_on = 0;
    e.chan.running    = 1;

    // two rejected entries fill the ring, which then stays full
    for (int k = 0; k < 2; k++) e.post_slot(reject_copy(plan.slots[0], 16'h7200 + k));
    post_group(e, 0);
    post_group(e, 1);
    posted = 2 + group_size(0) + group_size(1);
    e.ctrl.doorbell();
    e.wait_reports(2, 20000, "reports that fill the ring");

    // no slot can have been dropped yet, so a drop event here is false
    e.drv.read_ok(REG_IRQ_STATUS, status);
    if (status[IRQ_DROP]) begin
      tb_error($sformatf("IRQ_STATUS.drop set at counter %h before any slot could be dropped", e.chan.next_cnt()));
      e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_DROP);
    end

    last_held = group_slot(0, group_size(0) - 1);
    deadline  = counter_at(e, last_held.rel_start - SEARCH_HALF - MF_HALF + SBUF_DEPTH + 600);
    while (!(hold_drops != 0 && drops >= hold_drops) &&
           ((e.chan.next_cnt() - deadline) & ((64'd1 << CNT_W) - 1)) >= (64'd1 << 47)) begin
      repeat (128) @(posedge e.axil.clk);
      e.drv.read_ok(REG_IRQ_STATUS, status);
      if (status[IRQ_DROP]) begin
        drops++;
        tb_info($sformatf("drop event %0d at counter %h", drops, e.chan.next_cnt()));
        e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_DROP);
      end
      if (e.ref_model.reports != 2 && !written_while_full) begin
        written_while_full = 1;
        tb_error($sformatf("%0d reports written into a ring of 2 with no entry handed back", e.ref_model.reports));
      end
    end
    if (drops == 0) tb_error("no drop event while the report ring was held full");
    tb_info($sformatf("ring released after %0d drop events at counter %h", drops, e.chan.next_cnt()));
    e.ctrl.service_on = 1;

    e.wait_reports(posted, 200000, "every slot once the ring drains");
    if (e.ref_model.dropped_reports.size() < drops) begin
      tb_error($sformatf("%0d drop events but %0d slots reported dropped for overflow", drops,
                         e.ref_model.dropped_reports.size()));
    end
    foreach (e.ref_model.dropped_reports[n]) begin
      pbd_report_t report = e.ref_model.dropped_reports[n];
      tb_info($sformatf("tag %0d dropped for overflow: %s (peak %0d, timing %0d, freq %0d, phase %0d)",
                        report.user_tag, drop_stage(report), report.peak, report.timing, report.freq,
                        report.phase));
    end
    expect_group_good(e, 1, "slots after the ring drained");
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------

  localparam int unsigned FLUSH_LIMIT = 32000;

  // The controller service is paused so that it cannot clear flush_done first
  task flush_and_wait(pbd_env e, bit need_idle, string what);
    logic [31:0]     status;
    logic [31:0]     value;
    longint unsigned begun;
    e.ctrl.service_on = 0;
    repeat (200) @(posedge e.axil.clk);
    e.ref_model.note_flush_start(e.chan.next_cnt());
    e.drv.write_ok(REG_CTRL, 32'h3);
    begun = cycle_count;
    forever begin
      repeat (16) @(posedge e.axil.clk);
      e.drv.read_ok(REG_STATUS, status);
      if (!status[1] && (status[0] || !need_idle)) break;
      if (cycle_count - begun > FLUSH_LIMIT) begin
        tb_error($sformatf("%s: STATUS %h %0d cycles after the flush", what, status, cycle_count - begun));
        break;
      end
    end
    e.ref_model.note_flush_end(e.chan.next_cnt());
    tb_info($sformatf("%s: STATUS %h after %0d cycles", what, status, cycle_count - begun));
    e.drv.read_ok(REG_CTRL, value);
    if (value[1]) tb_error($sformatf("%s: CTRL.flush reads 1 after the flush ended", what));
    e.drv.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_FLUSH]) tb_error($sformatf("%s: IRQ_STATUS.flush_done not set", what));
    e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_FLUSH);
    e.ctrl.service_on = 1;
  endtask

  task flush_test();
    pbd_env          e = env[0];
    pbd_strobe_check strobes;
    pbd_slot_info    decoding;
    pbd_slot_info    front;
    pbd_slot_info    written;
    pbd_slot_info    last;
    pbd_report_t     report;
    int unsigned     first = group_size(0);
    longint unsigned pay_end;

    decoding = group_slot(0, 1);
    front    = group_slot(0, 2);
    written  = group_slot(1, 0);
    last     = group_slot(2, 0);
    strobes  = new({e.name, ".strobes"}, e.axi, e.ctrl, plan);
    fork
      strobes.run();
    join_none
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;

    // long decodes: 32 iterations, no early stop
    bring_up(e, iter_set(32), 1);
    e.chan.running = 1;
    post_group(e, 0);
    e.ctrl.doorbell();

    // flush while slot 1 decodes, slot 2 is in the front end and slot 3 waits
    e.wait_counter(counter_at(e, span_end_of(decoding) + 1500));
    if (e.ref_model.reports != 1) begin
      tb_error($sformatf("%0d reports before the decode flush, expected 1", e.ref_model.reports));
    end
    flush_and_wait(e, 0, "flush during a decode");
    e.wait_reports(first, 150000, "slots around the decode flush");
    if (report_of(e, decoding, report) && report.outcome != OUT_FLUSHED) begin
      tb_error($sformatf("tag %0d outcome %0d: its decode was not under way at the flush", decoding.user_tag,
                         report.outcome));
    end
    expect_outcome(e, front, OUT_FLUSHED, "slot in the front end at the flush");
    expect_outcome(e, group_slot(0, 3), OUT_GOOD, "slot queued across the flush");

    // flush while the payload burst of the next slot is held after two beats
    e.port.hold         = HOLD_W_HALF;
    e.port.hold_reached = 0;
    e.post_slot(written);
    e.ctrl.doorbell();

    // nested, so that disable fork leaves the strobe checker running
    fork
      begin
        fork
          @(e.port.hold_event);
          begin
            repeat (80000) @(posedge e.axil.clk);
            tb_fail("payload burst never reached its third beat");
          end
        join_any
        disable fork;
      end
    join
    pay_end = e.ctrl.pay_base + pay_slot_bytes(e.ctrl.pay_slot) * e.ctrl.ring_size;
    if (e.port.aw_q.size() == 0 || e.port.aw_q[0].addr < e.ctrl.pay_base || e.port.aw_q[0].addr >= pay_end) begin
      tb_error("held write burst is not a payload burst");
    end
    // The held slot's slot-end item waits at the decoder output until pbd_out
    // has written its block, and a slot held there keeps STATUS.idle at 0, so
    // only the end of the flush is awaited
    flush_and_wait(e, 0, "flush during a payload burst");
    repeat (500) @(posedge e.axil.clk);
    e.port.hold = HOLD_NONE;
    e.wait_reports(first + 1, 60000, "report of the slot flushed during its payload");
    repeat (200) @(posedge e.axil.clk);
    expect_read(e, REG_STATUS, 32'h1, 32'h1);
    if (report_of(e, written, report)) begin
      tb_info($sformatf("slot flushed during its payload burst: outcome %0d, %0d blank beats", report.outcome,
                        strobes.blank_beats));
    end

    // processing restarts
    e.post_slot(last);
    e.ctrl.doorbell();
    e.wait_reports(first + 2, 100000, "slot after the payload flush");
    expect_outcome(e, last, OUT_GOOD, "slot after the payload flush");
    repeat (2000) @(posedge e.axil.clk);
    if (e.port.aw_q.size() != 0 || e.port.b_q.size() != 0 || e.port.w_data_q.size() != 0) begin
      tb_error("write bursts left unfinished after the flushes");
    end
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Sample counter gaps
  // --------------------------------------------------------------------------

  task gap_test(int unsigned limit);
    pbd_env      e = env[0];
    int unsigned posted = group_size(0);
    int unsigned dropped = 0;
    load_events();
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    post_group(e, 0);
    e.ctrl.doorbell();
    fork
      play_events(e);
    join_none
    e.wait_reports(posted, limit, "slots around the gaps");
    if (events_done != event_kind.size()) tb_error($sformatf("%0d of %0d gaps played", events_done, event_kind.size()));
    foreach (plan.slots[n]) if (e.ref_model.span_has_gap(plan.slots[n].descriptor(e.chan.base))) dropped++;
    tb_info($sformatf("%0d slots hold a gap in their read span", dropped));
    if (dropped == 0) tb_error("no slot holds a gap in its read span");
    expect_counter(e, CNT_GAP, event_kind.size(), "gap");
    expect_counter(e, CNT_DROPPED, dropped, "dropped");
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Entries after an idle carrier
  // --------------------------------------------------------------------------

  task idle_overlap_test();
    pbd_env      e = env[0];
    int unsigned posted = group_size(0) + group_size(1) + group_size(2);
    load_events();
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    post_group(e, 0);
    e.ctrl.doorbell();
    fork
      play_events(e);
    join_none

    // posted once the counter has jumped on
    wait (events_done == 1);
    post_group(e, 1);
    e.ctrl.doorbell();

    // posted once the counter is more than a buffer past the previous end
    e.wait_counter(counter_at(e, span_end_of(group_slot(1, 0)) + SBUF_DEPTH + 200));
    post_group(e, 2);
    e.ctrl.doorbell();
    e.wait_reports(posted, 120000, "entries after the idle stretches");
    if (e.ref_model.outcome_count[OUT_REJECTED] != 0) tb_error("an entry after an idle stretch was rejected");
    expect_group_good(e, 0, "slot before the idle stretches");
    expect_group_good(e, 1, "slot after the counter jump");
    expect_group_good(e, 2, "slots after the long idle stretch");
    expect_counter(e, CNT_GAP, 1, "gap");
    pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Target campaigns
  // --------------------------------------------------------------------------

  // Detection thresholds for P = 32, 64, 96 and 128 and loop gains of the
  // campaigns. dv/targets/campaign.py holds the same values for the float run.
  // A campaign at another roll-off names its coefficient set with +mf_sel.
  function pbd_settings_t target_settings(bit early_stop);
    pbd_settings_t set = default_settings();
    int unsigned   mf_sel;
    if ($value$plusargs("mf_sel=%d", mf_sel)) set.mf_sel = mf_sel;
    set.det_thr    = '{16'h5C29, 16'h3D71, 16'h30A4, 16'h28F6};
    set.loop_kp    = 16'h0100;
    set.loop_ki    = 16'h0001;
    set.early_stop = early_stop;
    set.max_iter   = 20;
    return set;
  endfunction

  function void target_line(pbd_env e, string campaign, int unsigned index);
    pbd_report_t     report;
    pbd_slot_info    slot;
    longint unsigned addr = e.ctrl.rpt_base + 32 * (index % e.ctrl.ring_size);
    for (int w = 0; w < 4; w++) report[64 * w +: 64] = e.mon.seen.read(addr + 8 * w);
    slot = null;
    foreach (plan.slots[n]) if (plan.slots[n].user_tag == report.user_tag) slot = plan.slots[n];
    if (slot == null) begin
      tb_error($sformatf("%s: report %0d carries unknown tag %0d", campaign, index, report.user_tag));
      return;
    end
    $display("TARGET %s tag %0d group %0d esn0_set %0d outcome %0d reason %0d valid %0d esn0 %0d iter %0d timing %0d freq %0d peak %0d uw %0d",
             campaign, report.user_tag, slot.group, slot.esn0_q8, report.outcome, report.reason,
             report.esn0_valid, int'(report.esn0), report.iterations, int'(report.timing), int'(report.freq), report.peak,
             report.uw_errors);
  endfunction

  // Posts the whole plan as ring room allows and prints one line per report.
  // A stall of stall_limit cycles without a report ends the run. Scoreboard
  // errors still fail the run, but they no longer stop it, so that the
  // campaign's figure is measured on every burst.
  task target_run(string campaign, pbd_settings_t set, int unsigned stall_limit);
    pbd_env      e       = env[0];
    int unsigned total   = plan.slots.size();
    int unsigned posted  = 0;
    int unsigned printed = 0;
    error_limit = total * 8 + 20;
    e.ctrl.pay_slot = plan.pay_slot;
    e.port.set_backpressure(90, 4);
    bring_up(e, set, 1);
    e.chan.running = 1;
    fork
      while (posted < total) begin
        while (posted < total && posted - e.mon.fetched < e.ctrl.desc_size - 4) begin
          e.post_slot(plan.slots[posted]);
          posted++;
        end
        e.ctrl.doorbell();
        repeat (1000) @(posedge e.axil.clk);
      end
      begin
        int unsigned waited = 0;
        while (printed < total) begin
          @(posedge e.axil.clk);
          waited++;
          while (printed < e.ref_model.reports) begin
            target_line(e, campaign, printed);
            printed++;
            waited = 0;
          end
          if (waited > stall_limit) begin
            tb_fail($sformatf("%s: %0d of %0d reports, none for %0d cycles", campaign, printed, total,
                              stall_limit));
          end
        end
      end
    join
    $display("TARGET %s done reports %0d", campaign, printed);
    pass_or_fail();
  endtask

  // Burst error rate near the threshold, so no outcome is expected of any burst
  task target_loss();
    env[0].ref_model.good_min_esn0_q8 = 32767;
    target_run("loss", target_settings(1), 200000);
  endtask

  // The campaign script counts false alarms on noise-only slots against the
  // target's limit, so the model takes them as bursts without an expected outcome.
  task target_detect();
    env[0].ref_model.good_min_esn0_q8 = 32767;
    foreach (plan.slots[n]) if (plan.slots[n].kind == KIND_EMPTY) plan.slots[n].kind = KIND_BURST;
    target_run("detect", target_settings(1), 200000);
  endtask

  task target_throughput();
    target_run("throughput", target_settings(0), 200000);
  endtask

  task target_esn0();
    target_run("esn0", target_settings(1), 200000);
  endtask

  `include "pbd_tb_tests_acc.svh"
  `include "pbd_tb_tests_regress.svh"

  task run(string name);
    case (name)
      "e2e_qpsk": e2e_qpsk();
      "e2e_dual": e2e_dual();
      "reset":    reset_test();
      "regs":     regs_test();
      "commit":   commit_test();
      "reject":   reject_test();
      "muted":    muted_test();
      "b2b_long":       b2b_long_test();
      "wrap":           wrap_test();
      "overflow", "overflow_early", "overflow_mid":
                        overflow_test();
      "flush":          flush_test();
      "gap":            gap_test(150000);
      "skip":           gap_test(300000);
      "idle_overlap":   idle_overlap_test();
      "drift":          drift_test();
      "window":         window_test();
      "corner_offset":  corner_offset_test();
      "phase":          phase_test();
      "regress":        regress_test();
      "target_loss_qpsk", "target_loss_apsk", "target_loss_qpsk_full", "target_loss_apsk_full",
      "target_loss_mcb", "target_loss_mcb_full", "target_loss_apsk_r005", "target_loss_apsk_full_r005":
        target_loss();
      "target_detect", "target_detect_full": target_detect();
      "target_throughput":                   target_throughput();
      "target_esn0", "target_esn0_full", "target_esn0_r005", "target_esn0_full_r005", "target_esn0_full_r010",
          "target_esn0_full_r020":
        target_esn0();
      default: begin
        pbd_err_tests    err = new(this);
        pbd_status_tests status = new(this);
        pbd_mcb_tests    mcb = new(this);
        pbd_flush_tests  flush = new(this);
        pbd_rate_tests   rate = new(this);
        pbd_bounds_tests bounds = new(this);
        bit              found;
        err.run(name, found);
        if (!found) status.run(name, found);
        if (!found) mcb.run(name, found);
        if (!found) flush.run(name, found);
        if (!found) rate.run(name, found);
        if (!found) bounds.run(name, found);
        if (!found) tb_fail({"unknown test ", name});
      end
    endcase
  endtask
endclass
