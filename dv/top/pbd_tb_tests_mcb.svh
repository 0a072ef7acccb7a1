// ============================================================================
// pbd_tb_tests_mcb.svh : multi-code-block burst tests
// ============================================================================

class pbd_mcb_tests;
  pbd_tests     t;
  pbd_env       e;
  pbd_plan_file plan;

  // Groups of the flush plan
  localparam int unsigned GROUP_FLUSH       = 0;
  localparam int unsigned GROUP_DROP        = 1;
  localparam int unsigned GROUP_AFTER_DROP  = 2;
  localparam int unsigned GROUP_RESET       = 3;
  localparam int unsigned GROUP_AFTER_RESET = 4;
  localparam int unsigned GROUP_HELD        = 5;
  localparam int unsigned GROUP_AFTER_HELD  = 6;

  // Samples after a split burst's span at which its first block decodes, the
  // second waits in the decoder queue and rate recovery waits for a buffer.
  // At 8 Msym/s a sample is 6 cycles, so this is 15,000 cycles: estimation
  // and two blocks of rate recovery take about 10,000, and one 42-layer job
  // of 32 iterations at least 6,300 (197 circulants an iteration).
  localparam int unsigned SPLIT_DELAY = 2500;

  function new(pbd_tests t);
    this.t    = t;
    this.e    = t.env[0];
    this.plan = t.plan;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function void describe_plan();
    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      tb_info($sformatf("tag %0d: mod %0d N %0d A %0d bg2 %0d C %0d known %0d split %0d zc %0d layers %0d fail %0d",
                        slot.user_tag, slot.modulation, slot.nsym, slot.a_bits, slot.bg2, slot.cb, slot.known,
                        slot.e_split, slot.zc, slot.layers, slot.fail_block));
    end
  endfunction

  // Outcome and reason of every multi-block slot of a group that is not the
  // one wanted, so a failing run names the stage that turned it away
  function int unsigned count_outcome(int unsigned group, pbd_outcome_e outcome, string what);
    int unsigned matched = 0;
    foreach (plan.slots[n]) if (plan.slots[n].group == group) begin
      pbd_report_t report;
      if (!t.report_of(e, plan.slots[n], report)) begin
        tb_error($sformatf("%s: no report for tag %0d", what, plan.slots[n].user_tag));
      end else if (report.outcome == outcome) begin
        matched++;
      end else begin
        tb_error($sformatf("%s: tag %0d (C %0d) outcome %0d reason %0d, expected outcome %0d", what,
                           plan.slots[n].user_tag, plan.slots[n].cb, report.outcome, report.reason, outcome));
      end
    end
    return matched;
  endfunction

  task post_all();
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
  endtask

  task start(pbd_settings_t set);
    e.ctrl.pay_slot = plan.pay_slot;
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, set, 1);
    e.chan.running = 1;
  endtask

  // --------------------------------------------------------------------------
  // Block counts, constellations and base graphs
  // --------------------------------------------------------------------------

  task basic_test();
    int unsigned good;
    describe_plan();
    start(default_settings());
    post_all();
    e.wait_reports(plan.slots.size(), 1600000, "multi-block bursts");
    good = count_outcome(0, OUT_GOOD, "multi-block burst");
    tb_info($sformatf("%0d of %0d multi-block bursts good", good, plan.slots.size()));
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // One failing block among good ones
  // --------------------------------------------------------------------------

  // The model checks outcome, flags, cb_failed and the bits of the good
  // blocks of every burst that sends one block as random bits
  task fail_test();
    int unsigned failing = 0;
    describe_plan();
    start(default_settings());
    post_all();
    e.wait_reports(plan.slots.size(), 600000, "bursts with a failing block");
    foreach (plan.slots[n]) begin
      pbd_report_t report;
      if (plan.slots[n].fail_block < 0) begin
        t.expect_outcome(e, plan.slots[n], OUT_GOOD, "burst without a failing block");
      end else begin
        failing++;
        if (!t.report_of(e, plan.slots[n], report)) tb_error($sformatf("no report for tag %0d", plan.slots[n].user_tag));
        else if (report.outcome != OUT_BAD) begin
          tb_error($sformatf("tag %0d with block %0d sent as random bits: outcome %0d reason %0d, expected BAD",
                             plan.slots[n].user_tag, plan.slots[n].fail_block, report.outcome, report.reason));
        end
      end
    end
    if (failing == 0) tb_error("plan holds no burst with a failing block");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Flush, overflow drop and reset with the blocks of one burst split
  // --------------------------------------------------------------------------

  task flush_test();
    pbd_slot_info flushed     = t.group_slot(GROUP_FLUSH, 0);
    pbd_slot_info after_flush = t.group_slot(GROUP_FLUSH, 1);
    pbd_slot_info dropped     = t.group_slot(GROUP_DROP, 0);
    pbd_slot_info reset_slot  = t.group_slot(GROUP_RESET, 0);
    pbd_slot_info held        = t.group_slot(GROUP_HELD, 0);
    pbd_report_t  report;
    int unsigned  drops = 0;
    int unsigned  earlier;
    int unsigned  before_reset;
    logic [31:0]  status;

    describe_plan();
    e.ctrl.ring_size = 2;
    e.ref_model.overflow_watch = 1;
    start(t.iter_set(32));

    // flush
    e.post_slot(flushed);
    e.post_slot(after_flush);
    e.ctrl.doorbell();
    e.wait_counter(t.counter_at(e, t.span_end_of(flushed) + SPLIT_DELAY));
    if (e.ref_model.reports != 0) tb_error($sformatf("%0d reports before the split flush", e.ref_model.reports));
    t.flush_and_wait(e, 1, "flush with the blocks of one burst split");
    e.wait_reports(2, 200000, "split burst and the burst after the flush");
    t.expect_outcome(e, flushed, OUT_FLUSHED, "burst split at the flush");
    t.expect_outcome(e, after_flush, OUT_GOOD, "burst after the flush");

    // Overflow drop. Two rejected entries fill the ring, so the decoder holds
    // the split burst's first block, its second waits and rate recovery waits
    // until the write counter overtakes the burst.
    while (e.ctrl.reports_taken < e.ref_model.reports) @(posedge e.axil.clk);
    repeat (200) @(posedge e.axil.clk);
    e.ctrl.service_on = 0;
    for (int k = 0; k < 2; k++) e.post_slot(t.reject_copy(dropped, 16'h7300 + k));
    e.post_slot(dropped);
    e.ctrl.doorbell();
    e.wait_reports(4, 20000, "reports that fill the ring");
    while (((e.chan.next_cnt() - t.counter_at(e, dropped.rel_start + SBUF_DEPTH + 600)) &
            ((64'd1 << CNT_W) - 1)) >= (64'd1 << 47)) begin
      repeat (128) @(posedge e.axil.clk);
      e.drv.read_ok(REG_IRQ_STATUS, status);
      if (status[IRQ_DROP]) begin
        drops++;
        e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_DROP);
      end
    end
    e.ctrl.service_on = 1;
    e.wait_reports(5, 100000, "report of the burst held past its overwrite point");
    if (drops == 0) tb_error("no drop event while the split burst was held");
    t.expect_outcome(e, dropped, OUT_DROPPED, "burst held past its overwrite point");
    if (t.report_of(e, dropped, report) && report.reason != RSN_OVERFLOW) begin
      tb_error($sformatf("held burst dropped with reason %0d, expected OVERFLOW", report.reason));
    end
    t.post_group(e, GROUP_AFTER_DROP);
    e.ctrl.doorbell();
    e.wait_reports(5 + t.group_size(GROUP_AFTER_DROP), 200000, "bursts after the drop");
    t.expect_group_good(e, GROUP_AFTER_DROP, "burst after the drop");

    // reset, then a clean decode
    e.post_slot(reset_slot);
    e.ctrl.doorbell();
    e.wait_counter(t.counter_at(e, t.span_end_of(reset_slot) + SPLIT_DELAY));
    tb_info("instance reset with the blocks of one burst split");
    before_reset = e.ref_model.reports;
    e.reset_instance();
    e.ctrl.start(t.iter_set(32), 1);
    t.post_group(e, GROUP_AFTER_RESET);
    e.ctrl.doorbell();
    // the group's bursts lie up to 40,000 samples after the reset
    e.wait_counter(t.counter_at(e, t.span_end_of(t.group_slot(GROUP_AFTER_RESET, t.group_size(GROUP_AFTER_RESET) - 1))));
    e.wait_reports(e.ref_model.reports + t.group_size(GROUP_AFTER_RESET), 200000, "bursts after the reset");
    t.expect_group_good(e, GROUP_AFTER_RESET, "burst after the reset");

    // Flush behind a full report ring, with blocks at pbd_out, in the
    // decoder, in its queue and in rate recovery. Only the end of the flush
    // is awaited, because the slot held at pbd_out keeps STATUS.idle at 0.
    // The controller model counts the reports it took from the reset on.
    while (before_reset + e.ctrl.reports_taken < e.ref_model.reports) @(posedge e.axil.clk);
    repeat (200) @(posedge e.axil.clk);
    earlier = e.ref_model.reports;
    e.ctrl.service_on = 0;
    for (int k = 0; k < 2; k++) e.post_slot(t.reject_copy(held, 16'h7400 + k));
    e.post_slot(held);
    e.ctrl.doorbell();
    e.wait_reports(earlier + 2, 20000, "reports that fill the ring");
    e.wait_counter(t.counter_at(e, t.span_end_of(held) + SPLIT_DELAY));
    t.flush_and_wait(e, 0, "flush with the blocks of a held burst split");
    e.wait_reports(earlier + 3, 100000, "report of the burst held at the flush");
    t.expect_outcome(e, held, OUT_FLUSHED, "burst held behind a full ring at the flush");
    t.post_group(e, GROUP_AFTER_HELD);
    e.ctrl.doorbell();
    e.wait_reports(earlier + 3 + t.group_size(GROUP_AFTER_HELD), 200000, "bursts after the held flush");
    t.expect_group_good(e, GROUP_AFTER_HELD, "burst after the held flush");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Decoder overload
  // --------------------------------------------------------------------------

  // Each burst's three jobs take longer than its air time, so slots drop.
  // The design review counts 57 of 120 bursts good when a dropped slot's
  // queued and running jobs still decode, and 100 of 120 when they cost no
  // decoder time. Of the bursts reported after the first drop, at least
  // three in four must be good.
  task overload_test();
    int unsigned good_after   = 0;
    int unsigned total_after  = 0;
    int unsigned dropped      = 0;
    bit          dropped_once = 0;
    describe_plan();
    e.ref_model.overflow_watch = 1;
    start(t.iter_set(32));
    post_all();
    e.wait_reports(plan.slots.size(), 2400000, "overloaded bursts");
    foreach (e.ref_model.history[n]) begin
      pbd_report_t report = e.ref_model.history[n];
      if (report.outcome == OUT_DROPPED) begin
        dropped++;
        dropped_once = 1;
        if (report.reason != RSN_OVERFLOW) tb_error($sformatf("tag %0d dropped with reason %0d", report.user_tag,
                                                              report.reason));
      end else if (dropped_once) begin
        total_after++;
        if (report.outcome == OUT_GOOD) good_after++;
      end
    end
    tb_info($sformatf("%0d of %0d bursts dropped, %0d of %0d good after the first drop", dropped, plan.slots.size(),
                      good_after, total_after));
    if (e.ref_model.outcome_count[OUT_REJECTED] != 0) begin
      tb_error($sformatf("%0d bursts rejected", e.ref_model.outcome_count[OUT_REJECTED]));
    end
    if (dropped == 0) tb_error("no burst dropped under overload");
    if (4 * good_after < 3 * total_after) begin
      tb_error($sformatf("%0d of %0d bursts after the first drop good, at least three in four expected", good_after,
                         total_after));
    end
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Overflow drop with blocks in the decoder queue
  // --------------------------------------------------------------------------

  // Two rejected entries fill a ring of two, and the ring stays full. Of the
  // first burst, pbd_out holds block 0, the decoder output block 1 and the
  // decoder block 2 with one buffer, and its slot end waits in the queue.
  // Block 0 of the second burst takes the other buffer and waits in the
  // queue behind it, and rate recovery waits for a buffer for block 1 until
  // the write counter reaches the second burst's window and drops it. The
  // ring is held 600 samples past that point. The bursts taken afterwards
  // lie three slots apart, so the decoder keeps up with them.
  localparam int unsigned DROP_HOLD     = 600;
  localparam int unsigned DROP_SPACING  = 3;
  localparam int unsigned DROP_RECOVERY = 2;

  task drop_test();
    pbd_slot_info    ahead   = plan.slots[0];
    pbd_slot_info    dropped = plan.slots[1];
    pbd_slot_info    recovery[$];
    pbd_report_t     report;
    pbd_block_track  track;
    int unsigned     drops  = 0;
    int unsigned     waited = 0;
    int unsigned     total;
    longint unsigned deadline;
    logic [31:0]     status;

    describe_plan();
    for (int k = 1; k <= int'(DROP_RECOVERY); k++) recovery.push_back(plan.slots[1 + k * DROP_SPACING]);
    total = 4 + recovery.size();
    e.ctrl.ring_size = 2;
    e.ref_model.overflow_watch = 1;
    start(t.iter_set(32));
    e.ctrl.service_on = 0;

    for (int k = 0; k < 2; k++) e.post_slot(t.reject_copy(ahead, 16'h7500 + k));
    e.post_slot(ahead);
    e.post_slot(dropped);
    foreach (recovery[n]) e.post_slot(recovery[n]);
    e.ctrl.doorbell();
    e.wait_reports(2, 20000, "reports that fill the ring");

    // hold the ring, counting drop events
    deadline = t.counter_at(e, dropped.rel_start - SEARCH_HALF - MF_HALF + SBUF_DEPTH + DROP_HOLD);
    while (((e.chan.next_cnt() - deadline) & ((64'd1 << CNT_W) - 1)) >= (64'd1 << 47)) begin
      repeat (128) @(posedge e.axil.clk);
      e.drv.read_ok(REG_IRQ_STATUS, status);
      if (status[IRQ_DROP]) begin
        drops++;
        tb_info($sformatf("drop event %0d at counter %h", drops, e.chan.next_cnt()));
        e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_DROP);
      end
      if (e.ref_model.reports != 2) tb_fail($sformatf("%0d reports written into a held ring of 2", e.ref_model.reports));
    end
    if (drops != 1) tb_error($sformatf("%0d drop events while the ring was held, expected 1", drops));
    e.ctrl.service_on = 1;
    e.wait_reports(total, 400000, "bursts after the ring was released");

    // The model has checked the reason and the write counter of the drop
    t.expect_outcome(e, ahead, OUT_GOOD, "burst ahead of the dropped one");
    t.expect_outcome(e, dropped, OUT_DROPPED, "burst dropped with a block queued");
    if (t.report_of(e, dropped, report) && report.reason != RSN_OVERFLOW) begin
      tb_error($sformatf("tag %0d dropped with reason %0d, expected OVERFLOW", dropped.user_tag, report.reason));
    end
    foreach (recovery[n]) t.expect_outcome(e, recovery[n], OUT_GOOD, "burst after the drop");

    // Where the blocks were. A burst whose first block never reached the
    // decoder has no payload word written.
    if (!e.cover_mon.dropped_at.exists(dropped.user_tag)) begin
      tb_error($sformatf("no drop of tag %0d seen on the job handshakes", dropped.user_tag));
    end else begin
      track = e.cover_mon.dropped_at[dropped.user_tag];
      tb_info($sformatf("tag %0d dropped with %s", dropped.user_tag, e.cover_mon.split_text(track)));
      if (!e.cover_mon.holds(track, SPLIT_QUEUE)) begin
        tb_error("no block of the dropped burst in the decoder queue at the drop");
      end
      foreach (e.ref_model.history[h]) if (e.ref_model.history[h].user_tag == 15'(dropped.user_tag)) begin
        if (track.popped == 0 && e.ref_model.history_written[h]) begin
          tb_error("payload words written for the dropped burst, none of whose blocks reached the decoder");
        end
      end
    end

    // counters, and both buffers back with rate recovery
    t.expect_counter(e, CNT_DROPPED, 1, "dropped");
    t.expect_counter(e, CNT_REJECTED, 2, "rejected");
    t.expect_counter(e, CNT_GAP, 0, "gap");
    do begin
      repeat (64) @(posedge e.axil.clk);
      waited += 64;
      e.drv.read_ok(REG_STATUS, status);
    end while (!status[0] && waited < 20000);
    if (!status[0]) tb_error($sformatf("STATUS %h, not idle %0d cycles after the last report", status, waited));
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Throughput
  // --------------------------------------------------------------------------

  task throughput_test();
    pbd_settings_t set = default_settings();
    set.early_stop = 0;
    set.max_iter   = 20;
    describe_plan();
    start(set);
    post_all();
    e.wait_reports(plan.slots.size(), 1500000, "back-to-back multi-block bursts");
    void'(count_outcome(0, OUT_GOOD, "4,096-symbol burst"));
    void'(count_outcome(1, OUT_GOOD, "Zc 72 burst"));
    if (e.ref_model.outcome_count[OUT_DROPPED] != 0) begin
      tb_error($sformatf("%0d bursts dropped at 8 Msym/s", e.ref_model.outcome_count[OUT_DROPPED]));
    end
    t.pass_or_fail();
  endtask

  task run(string name, output bit found);
    found = 1;
    case (name)
      "mcb_basic":      basic_test();
      "mcb_high_esn0":  basic_test();
      "mcb_fail":       fail_test();
      "mcb_flush":      flush_test();
      "mcb_overload":   overload_test();
      "mcb_drop":       drop_test();
      "mcb_throughput": throughput_test();
      default:          found = 0;
    endcase
  endtask
endclass
