// ============================================================================
// pbd_tb_tests_flush.svh : flushes behind a held report ring
// ============================================================================

class pbd_flush_tests;
  pbd_tests     t;
  pbd_env       e;
  pbd_plan_file plan;

  localparam int unsigned FLUSH_BOUND   = 32000;
  localparam int unsigned DETECT_WDOG   = 4000;
  localparam int unsigned IN_FLIGHT_MIN = 8;
  localparam int unsigned RELEASE_LIMIT = 300000;
  localparam int unsigned POLL          = 16;

  // groups of the plan
  localparam int unsigned GROUP_HELD   = 0;
  localparam int unsigned GROUP_QUEUED = 1;
  localparam int unsigned GROUP_FRESH  = 2;

  function new(pbd_tests t);
    this.t    = t;
    this.e    = t.env[0];
    this.plan = t.plan;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Accepted descriptors without a report whose search window has begun
  function int unsigned begun_in_flight();
    int unsigned count = 0;
    foreach (e.ref_model.expected[n]) begin
      pbd_expect exp = e.ref_model.expected[n];
      if (exp.accepted && e.ref_model.not_before(e.chan.next_cnt(), e.ref_model.window_of(exp.desc))) count++;
    end
    return count;
  endfunction

  task read_status(output logic [31:0] status);
    e.drv.read_ok(REG_STATUS, status);
  endtask

  // Polls STATUS until flush_active clears, for at most limit cycles, and
  // returns the cycle of the poll that saw it clear, or 0
  task wait_flush_clear(int unsigned limit, output longint unsigned ended);
    logic [31:0]     status;
    longint unsigned from = cycle_count;
    ended = 0;
    while (cycle_count - from < limit) begin
      repeat (POLL) @(posedge e.axil.clk);
      read_status(status);
      if (!status[1]) begin
        ended = cycle_count;
        return;
      end
    end
  endtask

  // The ring is released and the flush is awaited without a bound, so that
  // the model learns where the flush really ended and the later checks hold
  task release_late(longint unsigned begun, string what);
    longint unsigned ended;
    longint unsigned released = cycle_count;
    e.ctrl.service_on = 1;
    wait_flush_clear(RELEASE_LIMIT, ended);
    if (ended == 0) tb_fail($sformatf("%s: flush still active %0d cycles after the ring was released", what,
                                      RELEASE_LIMIT));
    tb_info($sformatf("%s: flush ended %0d cycles after its start, %0d cycles after the ring was released", what,
                      ended - begun, ended - released));
  endtask

  // --------------------------------------------------------------------------
  // Flush behind a held report ring
  // --------------------------------------------------------------------------

  // Two rejected entries fill a ring of two and the controller takes no
  // report, so the short slots of group 0 pile up in the stages behind
  // pbd_out. The flush meets the last of them in its search window, by a
  // CTRL.flush write or, with watchdog set, by the pbd_detect watchdog while
  // the stream is held there.
  task flush_held_test(bit watchdog);
    string           what = watchdog ? "watchdog flush behind a held ring" : "register flush behind a held ring";
    pbd_strobe_check strobes;
    int unsigned     held   = t.group_size(GROUP_HELD);
    int unsigned     queued = t.group_size(GROUP_QUEUED);
    int unsigned     fresh  = t.group_size(GROUP_FRESH);
    pbd_slot_info    last   = t.group_slot(GROUP_HELD, held - 1);
    longint unsigned flush_at = last.rel_start + 20;
    longint unsigned stopped;
    longint unsigned begun = 0;
    longint unsigned ended = 0;
    longint unsigned watchdog_seen = 0;
    int unsigned     in_flight;
    int unsigned     flushed = 0;
    int unsigned     early_expiries = 0;
    bit              early_open = 0;
    bit              in_time;
    logic [31:0]     status;
    logic [31:0]     value;

    strobes = new({e.name, ".strobes"}, e.axi, e.ctrl, plan);
    fork
      strobes.run();
    join_none
    e.ctrl.ring_size = 2;
    if (watchdog) e.ctrl.wdog_limit[0] = DETECT_WDOG;
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, default_settings(), 1);
    e.ctrl.service_on = 0;
    e.chan.running    = 1;

    for (int k = 0; k < 2; k++) e.post_slot(t.reject_copy(plan.slots[0], 16'h7300 + k));
    t.post_group(e, GROUP_HELD);
    t.post_group(e, GROUP_QUEUED);
    e.ctrl.doorbell();
    e.wait_reports(2, 20000, "reports that fill the ring");
    e.drv.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // Behind the held ring every stage waits on its output or for samples
    // that keep arriving, so nothing may expire before the flush point. An
    // early expiry is an error, and the flush it starts is followed so that
    // the model still places every slot.
    while (e.chan.sent < flush_at) begin
      repeat (64) @(posedge e.axil.clk);
      e.drv.read_ok(REG_IRQ_STATUS, value);
      if (value[IRQ_WATCHDOG]) begin
        tb_error($sformatf("%s: watchdog expiry at stream position %0d, before the flush point %0d", what,
                           e.chan.sent, flush_at));
        early_expiries++;
        if (!early_open) begin
          e.ref_model.note_flush_start(e.chan.next_cnt());
          early_open = 1;
          begun      = cycle_count;
        end
      end
      if (value[IRQ_FLUSH]) begin
        if (early_open) begin
          e.ref_model.note_flush_end(e.chan.next_cnt());
          tb_info($sformatf("%s: early flush ended at stream position %0d", what, e.chan.sent));
          early_open = 0;
          begun      = 0;
        end else begin
          tb_error($sformatf("%s: IRQ_STATUS.flush_done at stream position %0d with no flush started", what,
                             e.chan.sent));
        end
      end
      if (value[IRQ_WATCHDOG] || value[IRQ_FLUSH]) e.drv.write_ok(REG_IRQ_STATUS, value);
    end
    stopped   = cycle_count;
    in_flight = begun_in_flight();
    tb_info($sformatf("%s: %0d accepted slots in flight with their windows begun, %0d reports", what, in_flight,
                      e.ref_model.reports));
    if (in_flight < IN_FLIGHT_MIN) begin
      tb_error($sformatf("%s: %0d slots in flight at the flush, the test needs %0d", what, in_flight, IN_FLIGHT_MIN));
    end
    if (e.ref_model.reports != 2) tb_error($sformatf("%s: %0d reports in a held ring of 2", what, e.ref_model.reports));
    if (begun == 0) e.ref_model.note_flush_start(e.chan.next_cnt());

    // Flush start and end. A watchdog flush that started before the stream
    // stopped is timed from the first poll that saw its expiry.
    if (!watchdog) begin
      e.drv.write_ok(REG_CTRL, 32'h3);
      begun = cycle_count;
      wait_flush_clear(FLUSH_BOUND, ended);
    end else begin
      while (ended == 0 && cycle_count - stopped < DETECT_WDOG + FLUSH_BOUND + 2000) begin
        repeat (POLL) @(posedge e.axil.clk);
        e.drv.read_ok(REG_IRQ_STATUS, value);
        if (value[IRQ_WATCHDOG] && begun == 0) begin
          watchdog_seen = cycle_count;
          begun         = cycle_count;
        end
        if (begun != 0 && cycle_count - begun > FLUSH_BOUND) break;
        read_status(status);
        if (begun != 0 && !status[1]) ended = cycle_count;
      end
      if (watchdog_seen != 0) begin
        tb_info($sformatf("%s: watchdog seen %0d cycles after the stream stopped", what, watchdog_seen - stopped));
        if (watchdog_seen - stopped < DETECT_WDOG) begin
          tb_error($sformatf("%s: watchdog expired %0d cycles after the stream stopped, limit %0d", what,
                             watchdog_seen - stopped, DETECT_WDOG));
        end
      end else if (early_expiries != 0) begin
        tb_info($sformatf("%s: no expiry while the stream was held, the slots of the early flush can fill the stages",
                          what));
      end else begin
        tb_error($sformatf("%s: no watchdog expiry while the stream was held in the search window of tag %0d",
                           what, last.user_tag));
      end
      if (begun == 0) begun = stopped;
      if (ended != 0 && e.chan.sent != flush_at) tb_error($sformatf("%s: stream resumed before the flush ended", what));
    end

    in_time = ended != 0 && ended - begun <= FLUSH_BOUND;
    if (watchdog && watchdog_seen == 0 && !early_open) begin
      tb_info($sformatf("%s: no flush to time, the ring is released", what));
      release_late(cycle_count, what);
    end else if (in_time) begin
      tb_info($sformatf("%s: flush ended %0d cycles after its start", what, ended - begun));
    end else begin
      tb_error($sformatf("%s: flush still active %0d cycles after its start with the report ring held (bound %0d)",
                         what, cycle_count - begun, FLUSH_BOUND));
      release_late(begun, what);
    end
    e.ref_model.note_flush_end(e.chan.next_cnt());

    // status after the flush
    e.drv.read_ok(REG_CTRL, value);
    if (value[1]) tb_error($sformatf("%s: CTRL.flush reads 1 after the flush ended", what));
    read_status(status);
    if (status[1]) tb_error($sformatf("%s: STATUS %h, flush_active after the flush ended", what, status));
    if (in_time) begin
      e.drv.read_ok(REG_IRQ_STATUS, value);
      if (!value[IRQ_FLUSH]) tb_error($sformatf("%s: IRQ_STATUS.flush_done not set", what));
      if (e.ref_model.reports != 2) begin
        tb_error($sformatf("%s: %0d reports written with the ring held", what, e.ref_model.reports));
      end
      e.drv.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
      e.ctrl.service_on = 1;
    end

    // software drains the ring
    e.wait_reports(2 + held + queued, 200000, "held and queued slots once the ring drains");
    foreach (plan.slots[n]) if (plan.slots[n].group == GROUP_HELD) begin
      pbd_report_t report;
      if (!t.report_of(e, plan.slots[n], report)) begin
        tb_error($sformatf("%s: no report for tag %0d", what, plan.slots[n].user_tag));
        continue;
      end
      tb_info($sformatf("%s: tag %0d outcome %0d reason %0d ring index %0d", what, report.user_tag, report.outcome,
                        report.reason, report.ring_index));
      if (report.outcome == OUT_FLUSHED) flushed++;
      else if (flushed != 0 && early_expiries == 0) begin
        tb_error($sformatf("%s: tag %0d outcome %0d after a flushed slot, finished slots must come first", what,
                           report.user_tag, report.outcome));
      end
    end
    tb_info($sformatf("%s: %0d of %0d held slots flushed", what, flushed, held));
    if (early_expiries != 0) begin
      tb_info($sformatf("%s: order of finished and flushed slots not judged, an early flush split the group", what));
    end
    t.expect_outcome(e, last, OUT_FLUSHED, "slot in its search window at the flush");
    if (in_time) t.expect_group_good(e, GROUP_QUEUED, "slot queued across the flush");
    else tb_info($sformatf("%s: slots queued across the flush not judged, the flush was not timed within the bound", what));

    // processing restarts with new slots
    t.post_group(e, GROUP_FRESH);
    e.ctrl.doorbell();
    e.wait_reports(2 + held + queued + fresh, 200000, "slots posted after the ring drained");
    t.expect_group_good(e, GROUP_FRESH, "slot posted after the ring drained");
    repeat (2000) @(posedge e.axil.clk);
    read_status(status);
    if (!status[0]) tb_error($sformatf("%s: STATUS %h with every slot reported, not idle", what, status));
    if (e.port.aw_q.size() != 0 || e.port.b_q.size() != 0 || e.port.w_data_q.size() != 0) begin
      tb_error($sformatf("%s: write bursts left unfinished", what));
    end
    e.ref_model.tally[CNT_WATCHDOG] = (watchdog ? 1 : 0) + early_expiries;
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task run(string name, output bit found);
    found = 1;
    case (name)
      "flush_held":      flush_held_test(0);
      "flush_held_wdog": flush_held_test(1);
      default:           found = 0;
    endcase
  endtask
endclass
