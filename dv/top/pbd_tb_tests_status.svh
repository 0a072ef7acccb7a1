// ============================================================================
// pbd_tb_tests_status.svh : idle status, ECC counts, budgets, pilots off
// ============================================================================

// ----------------------------------------------------------------------------
// Write-side timing of pbd_out
// ----------------------------------------------------------------------------

// Marks the cycle of every report's write response, and counts the cycles in
// which the memory model holds the write path: a valid refused, or a burst
// whose beats are all sent waiting for a response that the model has not
// yet presented. A B hold can be raised again at a given report count, so
// that the next payload waits for its responses.
class pbd_out_watch;
  virtual pbd_axi_if axi;
  pbd_ctrl_model     ctrl;
  pbd_mem_port       port;

  bit                is_report[$];
  int unsigned       bursts_sent;
  int unsigned       responses;
  longint unsigned   stall_cycles;
  longint unsigned   done_at[$];
  longint unsigned   stalls_at[$];
  int unsigned       rehold_at;

  function new(virtual pbd_axi_if axi, pbd_ctrl_model ctrl, pbd_mem_port port);
    this.axi  = axi;
    this.ctrl = ctrl;
    this.port = port;
  endfunction

  task run();
    forever begin
      @(negedge axi.clk);
      if (!axi.rst_n) continue;
      if ((axi.awvalid && !axi.awready) || (axi.wvalid && !axi.wready) ||
          (bursts_sent > responses && !axi.bvalid && !axi.awvalid && !axi.wvalid)) begin
        stall_cycles++;
      end
      if (axi.awvalid && axi.awready) begin
        is_report.push_back(axi.awaddr >= ctrl.rpt_base && axi.awaddr < ctrl.rpt_base + 32 * ctrl.ring_size);
      end
      if (axi.wvalid && axi.wready && axi.wlast) bursts_sent++;
      if (axi.bvalid && axi.bready) begin
        responses++;
        if (is_report.size() == 0) tb_error("write response with no write address");
        else if (is_report.pop_front()) begin
          done_at.push_back(cycle_count);
          stalls_at.push_back(stall_cycles);
          if (rehold_at != 0 && done_at.size() == rehold_at) begin
            port.hold = HOLD_B;
            rehold_at = 0;
          end
        end
      end
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

class pbd_status_tests;
  pbd_tests     t;
  pbd_env       e;
  pbd_plan_file plan;

  localparam int unsigned SCRUB_STEP  = 256;
  localparam int unsigned LLR_DEPTH   = 52;
  localparam int unsigned OUT_BUDGET  = 300;

  function new(pbd_tests t);
    this.t    = t;
    this.e    = t.env[0];
    this.plan = t.plan;
  endfunction

  task read_status(output logic [31:0] status);
    e.drv.read_ok(REG_STATUS, status);
  endtask

  task read_counter(int unsigned index, output int unsigned value);
    logic [31:0] data;
    e.drv.read_ok(REG_CNT_BASE + 12'(4 * index), data);
    value = data;
  endtask

  // --------------------------------------------------------------------------
  // STATUS.idle through a held payload write
  // --------------------------------------------------------------------------

  // Slots of the group whose window began at least 400 samples ago, so
  // every one has left the slot queue
  function int unsigned slots_begun(int unsigned group);
    int unsigned count = 0;
    foreach (plan.slots[n]) begin
      if (plan.slots[n].group == group && e.chan.sent >= plan.slots[n].rel_start - SEARCH_HALF - MF_HALF + 400) count++;
    end
    return count;
  endfunction

  task expect_idle(int unsigned limit, string what);
    logic [31:0]     status;
    longint unsigned began = cycle_count;
    do begin
      repeat (16) @(posedge e.axil.clk);
      read_status(status);
    end while (!status[0] && cycle_count - began < limit);
    if (!status[0]) tb_error($sformatf("%s: STATUS %h, idle still 0 after %0d cycles", what, status, limit));
    else tb_info($sformatf("%s: idle after %0d cycles", what, cycle_count - began));
  endtask

  // pbd_out works on one slot at a time. Allowing one more slot on its way
  // into pbd_out, three or more slots past their window and unreported put
  // at least one in a stage from pbd_detect to pbd_ldpc, and idle must read
  // 0. The count is taken before the read and the reports after it, so it
  // never runs ahead.
  task idle_poll_test();
    logic [31:0]     status;
    pbd_slot_info    last = t.group_slot(0, t.group_size(0) - 1);
    int unsigned     posted = t.group_size(0);
    int unsigned     polls = 0;
    int unsigned     busy_polls = 0;
    int unsigned     wrong = 0;
    int unsigned     held_max = 0;
    int unsigned     wrong_held_max = 0;
    longint unsigned first_wrong = 0;

    e.port.set_backpressure(80, 4);
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    expect_idle(2000, "enabled, nothing posted");

    // the first payload burst stops after two beats
    e.port.hold         = HOLD_W_HALF;
    e.port.hold_reached = 0;
    t.post_group(e, 0);
    e.ctrl.doorbell();
    fork
      begin
        fork
          @(e.port.hold_event);
          begin
            repeat (100000) @(posedge e.axil.clk);
            tb_fail("payload burst never reached its third beat");
          end
        join_any
        disable fork;
      end
    join
    tb_info($sformatf("payload write held at counter %h", e.chan.next_cnt()));

    while (e.chan.sent < t.span_end_of(last) + 3000) begin
      int unsigned begun = slots_begun(0);
      int          held;
      read_status(status);
      held = int'(begun) - int'(e.ref_model.reports);
      polls++;
      if (held > int'(held_max)) held_max = held;
      if (held >= 3) begin
        busy_polls++;
        if (status[0]) begin
          if (wrong == 0) first_wrong = cycle_count;
          if (held > int'(wrong_held_max)) wrong_held_max = held;
          wrong++;
          if (wrong <= 4) begin
            tb_error($sformatf("STATUS.idle reads 1 with %0d slots past their window and unreported (counter %h)",
                               held, e.chan.next_cnt()));
          end
        end
      end
      repeat (24) @(posedge e.axil.clk);
    end
    tb_info($sformatf("stall: %0d polls, %0d with three or more slots held (at most %0d), idle 1 on %0d of them%s",
                      polls, busy_polls, held_max, wrong,
                      wrong ? $sformatf(", first at cycle %0d, with up to %0d slots held", first_wrong,
                                        wrong_held_max) : ""));
    if (busy_polls == 0) tb_error("the stall never held three slots");

    // drained, then two more slots
    e.port.hold = HOLD_NONE;
    e.wait_reports(posted, 100000, "slots behind the held payload");
    expect_idle(4000, "every slot reported");
    t.post_group(e, 1);
    e.ctrl.doorbell();
    e.wait_reports(posted + t.group_size(1), 150000, "slots after the stall");
    expect_idle(4000, "slots after the stall reported");
    t.expect_group_good(e, 1, "slots after the stall");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // SECDED errors planted in both LLR buffers in one cycle
  // --------------------------------------------------------------------------

  // Both commands are queued in one time step, so the injection module
  // flips both words at the same falling edge
  task flip_pair(int unsigned word, int bit0[2], int bit1[2]);
    pbd_inject_cmd cmd[2];
    foreach (cmd[n]) begin
      cmd[n]      = new();
      cmd[n].op   = INJ_FLIP;
      cmd[n].ram  = RAM_LLR0 + n;
      cmd[n].addr = word;
      cmd[n].bit0 = bit0[n];
      cmd[n].bit1 = bit1[n];
    end
    foreach (cmd[n]) inject_q.push_back(cmd[n]);
    while (!(cmd[0].done && cmd[1].done)) @(posedge e.axil.clk);
  endtask

  task peek(int unsigned ram, int unsigned word, output logic [INJECT_W-1:0] value);
    pbd_inject_cmd cmd = new();
    cmd.op   = INJ_PEEK;
    cmd.ram  = ram;
    cmd.addr = word;
    inject_q.push_back(cmd);
    while (!cmd.done) @(posedge e.axil.clk);
    value = cmd.word;
  endtask

  task expect_ecc_counts(int unsigned corrected_before, int unsigned uncorrectable_before, int unsigned corrected,
                         int unsigned uncorrectable, string what);
    int unsigned now_corrected;
    int unsigned now_uncorrectable;
    read_counter(CNT_ECC_CORRECTED, now_corrected);
    read_counter(CNT_ECC_UNCORRECTABLE, now_uncorrectable);
    tb_info($sformatf("%s: %0d corrected and %0d uncorrectable counted, expected %0d and %0d", what,
                      now_corrected - corrected_before, now_uncorrectable - uncorrectable_before, corrected,
                      uncorrectable));
    if (now_corrected - corrected_before != corrected || now_uncorrectable - uncorrectable_before != uncorrectable) begin
      tb_error($sformatf("%s: ECC counters moved by %0d and %0d, expected %0d and %0d", what,
                         now_corrected - corrected_before, now_uncorrectable - uncorrectable_before, corrected,
                         uncorrectable));
    end
  endtask

  // The scrub reads the same word of the two buffers, which have the same
  // depth. A double-bit word is not written back, so it is flipped back
  // once its scrub read has been counted and before the next pass.
  task ecc_multi_test();
    localparam int unsigned WORD = 40;
    localparam longint unsigned PASS = LLR_DEPTH * SCRUB_STEP;
    logic [INJECT_W-1:0] original[2];
    logic [INJECT_W-1:0] value;
    longint unsigned     planted;
    longint unsigned     restored[2];
    longint unsigned     offset;
    int unsigned         corrected;
    int unsigned         uncorrectable;
    int unsigned         count;
    int                  single[2] = '{-1, -1};
    int                  double_bit[2] = '{40, 40};
    int                  mixed[2] = '{-1, 40};

    e.ctrl.scrub_interval = SCRUB_STEP;
    e.port.set_backpressure(80, 4);
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    repeat (2000) @(posedge e.axil.clk);
    foreach (original[n]) peek(RAM_LLR0 + n, WORD, original[n]);

    // single-bit errors, repaired by the scrub write-back
    read_counter(CNT_ECC_CORRECTED, corrected);
    read_counter(CNT_ECC_UNCORRECTABLE, uncorrectable);
    flip_pair(WORD, '{11, 11}, single);
    planted     = cycle_count;
    restored    = '{0, 0};
    while ((restored[0] == 0 || restored[1] == 0) && cycle_count - planted < 2 * PASS + 2000) begin
      foreach (restored[n]) if (restored[n] == 0) begin
        peek(RAM_LLR0 + n, WORD, value);
        if (value === original[n]) restored[n] = cycle_count;
      end
    end
    if (restored[0] == 0 || restored[1] == 0) tb_fail("a single-bit error was not written back within two scrub passes");
    offset = restored[0] > restored[1] ? restored[0] - restored[1] : restored[1] - restored[0];
    tb_info($sformatf("scrub wrote back word %0d of LLR buffer 0 at cycle %0d and of buffer 1 at cycle %0d", WORD,
                      restored[0], restored[1]));
    if (offset > 2) tb_info("the two scrub reads were not in one cycle");
    repeat (200) @(posedge e.axil.clk);
    expect_ecc_counts(corrected, uncorrectable, 2, 0, "single-bit errors in both buffers");

    // double-bit errors, then one of each
    for (int step = 0; step < 2; step++) begin
      int              bit0[2] = '{3, 3};
      int              bit1[2];
      int unsigned     now;
      longint unsigned seen;
      if (step == 0) bit1 = double_bit;
      else bit1 = mixed;
      read_counter(CNT_ECC_CORRECTED, corrected);
      read_counter(CNT_ECC_UNCORRECTABLE, uncorrectable);
      flip_pair(WORD, bit0, bit1);
      planted = cycle_count;
      do begin
        repeat (32) @(posedge e.axil.clk);
        read_counter(CNT_ECC_UNCORRECTABLE, now);
      end while (now == uncorrectable && cycle_count - planted < PASS + 4000);
      seen = cycle_count;
      repeat (offset + 200) @(posedge e.axil.clk);
      foreach (bit1[n]) if (bit1[n] >= 0) begin
        pbd_inject_cmd cmd = new();
        cmd.op   = INJ_FLIP;
        cmd.ram  = RAM_LLR0 + n;
        cmd.addr = WORD;
        cmd.bit0 = bit0[n];
        cmd.bit1 = bit1[n];
        inject_q.push_back(cmd);
        while (!cmd.done) @(posedge e.axil.clk);
      end
      if (cycle_count - seen > PASS - 1000) tb_error("double-bit words restored too late to rule out a second scrub read");
      foreach (original[n]) begin
        peek(RAM_LLR0 + n, WORD, value);
        if (value !== original[n]) tb_error($sformatf("LLR buffer %0d word %0d not restored", n, WORD));
      end
      repeat (200) @(posedge e.axil.clk);
      if (step == 0) expect_ecc_counts(corrected, uncorrectable, 0, 2, "double-bit errors in both buffers");
      else expect_ecc_counts(corrected, uncorrectable, 1, 1, "single-bit error in buffer 0, double-bit in buffer 1");
    end
    repeat (600) @(posedge e.axil.clk);
    if (!e.ctrl.irq_seen_bits[IRQ_ERROR]) tb_error("IRQ_STATUS.error never set after uncorrectable errors");
    e.ref_model.tally[CNT_ECC_CORRECTED]     = 3;
    e.ref_model.tally[CNT_ECC_UNCORRECTABLE] = 3;
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // pbd_out budget
  // --------------------------------------------------------------------------

  // Slots come in pairs. Write responses are held while the first slot of a
  // pair is in pbd_out, until the second has long been decoded and waits for
  // pbd_out. On release, the time from the first report's response to the
  // second's is the whole per-slot work of pbd_out, from taking the decoded
  // slot to its report, less the cycles the memory model held it.
  task out_budget_test();
    pbd_out_watch watch = new(e.axi, e.ctrl, e.port);
    int unsigned  pct[2] = '{100, 60};
    int unsigned  latency[2] = '{0, 8};
    int unsigned  worst[2] = '{0, 0};

    fork
      watch.run();
    join_none
    t.bring_up(e, default_settings(), 1);
    e.port.hold    = HOLD_B;
    e.chan.running = 1;
    t.post_group(e, 0);
    t.post_group(e, 1);
    e.ctrl.doorbell();

    for (int phase = 0; phase < 2; phase++) begin
      e.port.set_backpressure(pct[phase], latency[phase]);
      for (int pair = 0; pair < 4; pair++) begin
        pbd_slot_info    first    = t.group_slot(phase, 2 * pair);
        pbd_slot_info    measured = t.group_slot(phase, 2 * pair + 1);
        pbd_report_t     report;
        int unsigned     reports  = watch.done_at.size();
        longint unsigned interval;
        longint unsigned stalls;
        longint unsigned own;

        wait (e.chan.sent >= t.span_end_of(measured));
        repeat (20000) @(posedge e.axil.clk);
        if (reports != 8 * phase + 2 * pair) begin
          tb_error($sformatf("%0d reports before pair %0d of phase %0d, expected %0d", reports, pair, phase,
                             8 * phase + 2 * pair));
        end
        watch.rehold_at = reports + 2;
        e.port.hold     = HOLD_NONE;
        e.wait_reports(reports + 2, 20000, "reports of the released pair");
        while (watch.done_at.size() < reports + 2) @(posedge e.axil.clk);
        interval = watch.done_at[reports + 1] - watch.done_at[reports];
        stalls   = watch.stalls_at[reports + 1] - watch.stalls_at[reports];
        own      = interval - stalls;
        void'(t.report_of(e, measured, report));
        $display("OUT_BUDGET backpressure %0d%% latency %0d tag %0d words %0d: %0d cycles between reports, %0d held by memory, %0d in pbd_out (budget %0d)",
                 pct[phase], latency[phase], measured.user_tag, measured.payload.size(), interval, stalls, own,
                 OUT_BUDGET);
        if (own > worst[phase]) worst[phase] = own;
        if (own > OUT_BUDGET) begin
          tb_error($sformatf("tag %0d: pbd_out took %0d cycles of its own, budget %0d", measured.user_tag, own,
                             OUT_BUDGET));
        end
        if (report.outcome != OUT_GOOD) tb_error($sformatf("tag %0d measured with outcome %0d", measured.user_tag,
                                                           report.outcome));
        if (first.user_tag != e.ref_model.history[reports].user_tag) begin
          tb_error($sformatf("report %0d is tag %0d, expected the first of the pair (tag %0d)", reports,
                             e.ref_model.history[reports].user_tag, first.user_tag));
        end
      end
    end
    e.port.hold = HOLD_NONE;
    $display("OUT_BUDGET worst %0d cycles without backpressure, %0d with, budget %0d", worst[0], worst[1], OUT_BUDGET);
    e.wait_reports(plan.slots.size(), 20000, "every slot");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Back-to-back P = 128 bursts
  // --------------------------------------------------------------------------

  // Posted as the descriptor ring allows. The lag of each report behind the
  // end of its burst is printed, in samples, to show whether it grows.
  task b2b_p128_test();
    int unsigned     total  = plan.slots.size();
    int unsigned     posted = 0;
    int unsigned     dropped;
    longint unsigned lag[$];
    longint unsigned first_max = 0;
    longint unsigned last_max  = 0;

    error_limit = total * 8 + 20;
    e.port.set_backpressure(80, 4);
    t.bring_up(e, default_settings(), 1);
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
      while (lag.size() < total) begin
        @(posedge e.axil.clk);
        while (lag.size() < e.ref_model.reports) lag.push_back(e.chan.sent - t.span_end_of(plan.slots[lag.size()]));
      end
    join
    foreach (lag[n]) begin
      if (n < 10 && lag[n] > first_max) first_max = lag[n];
      if (n >= total - 10 && lag[n] > last_max) last_max = lag[n];
    end
    tb_info($sformatf("report lag behind the burst end: at most %0d samples over the first 10, %0d over the last 10",
                      first_max, last_max));
    dropped = e.ref_model.outcome_count[OUT_DROPPED];
    foreach (e.ref_model.history[n]) if (e.ref_model.history[n].outcome == OUT_DROPPED) begin
      tb_info($sformatf("first drop: report %0d, tag %0d, reason %0d, lag %0d samples", n,
                        e.ref_model.history[n].user_tag, e.ref_model.history[n].reason, lag[n]));
      break;
    end
    if (dropped != 0) tb_error($sformatf("%0d of %0d bursts dropped", dropped, total));
    if (e.ref_model.outcome_count[OUT_GOOD] != total) begin
      tb_error($sformatf("%0d of %0d bursts good", e.ref_model.outcome_count[OUT_GOOD], total));
    end
    repeat (200) @(posedge e.axil.clk);
    t.expect_counter(e, CNT_DROPPED, 0, "dropped");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Pilots off, 3 dB above the float receiver's 10% point
  // --------------------------------------------------------------------------

  // The unique-word limit is raised, because near the operating point a
  // decodable burst can have more than four unique-word symbols in error
  task pilots_off_test();
    pbd_settings_t set = t.target_settings(1);
    set.uw_thr = 16;
    error_limit = plan.slots.size() * 8 + 20;
    e.ref_model.good_min_esn0_q8 = -32768;
    e.port.set_backpressure(80, 4);
    t.bring_up(e, set, 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), 420000, "pilots-off bursts");
    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      pbd_report_t  report;
      shortint      esn0;
      shortint      freq;
      if (t.report_of(e, slot, report)) begin
        esn0 = report.esn0;
        freq = report.freq;
        tb_info($sformatf("tag %0d modulation %0d P %0d N %0d A %0d sent at %0.2f dB: outcome %0d, %0d iterations, esn0 %0.2f dB, freq %0d",
                          slot.user_tag, slot.modulation, 32 * (slot.pre + 1), slot.nsym, slot.a_bits,
                          real'(slot.esn0_q8) / 256.0, report.outcome, report.iterations, real'(esn0) / 256.0,
                          int'(freq)));
      end
    end
    if (e.ref_model.outcome_count[OUT_GOOD] != plan.slots.size()) begin
      tb_error($sformatf("%0d of %0d pilots-off bursts good", e.ref_model.outcome_count[OUT_GOOD], plan.slots.size()));
    end
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task run(string name, output bit found);
    found = 1;
    case (name)
      "idle_poll":  idle_poll_test();
      "ecc_multi":  ecc_multi_test();
      "out_budget": out_budget_test();
      "b2b_p128":   b2b_p128_test();
      "pilots_off": pilots_off_test();
      default:      found = 0;
    endcase
  endtask
endclass
