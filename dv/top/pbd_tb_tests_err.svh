// ============================================================================
// pbd_tb_tests_err.svh : error, watchdog, interrupt and mixed-traffic tests
// ============================================================================

// ----------------------------------------------------------------------------
// Requests to the injection module
// ----------------------------------------------------------------------------

localparam int unsigned INJECT_W = 2304;

localparam int unsigned RAM_SAMPLE0 = 0;
localparam int unsigned RAM_SAMPLE1 = 1;
localparam int unsigned RAM_LLR0    = 2;
localparam int unsigned RAM_LLR1    = 3;
localparam int unsigned RAM_SIGN    = 4;
localparam int unsigned RAM_REC     = 5;
localparam int unsigned RAM_SHIFT   = 6;
localparam int unsigned RAM_QBUF    = 7;
localparam int unsigned RAM_COUNT   = 8;

localparam int unsigned INJ_SNAP = 0;
localparam int unsigned INJ_DIFF = 1;
localparam int unsigned INJ_FLIP = 2;
localparam int unsigned INJ_PEEK = 3;
localparam int unsigned INJ_FLIP_WRITTEN = 4;

class pbd_inject_cmd;
  int unsigned           op;
  int unsigned           ram;
  int unsigned           addr;
  int unsigned           bit0;
  int                    bit1 = -1;
  int unsigned           count;
  int unsigned           depth;
  int unsigned           width;
  logic [INJECT_W-1:0]   word;
  bit                    done;
  bit                    cancel;
endclass

pbd_inject_cmd inject_q[$];

// Scrub reads, write-backs and meetings of the two-port RAMs, by memory
class pbd_scrub_watch;
  bit                  on;
  bit                  plant;
  int unsigned         plant_gap   = 128;
  int unsigned         open_window = 4096;
  int unsigned         met_window  = 1024;

  int unsigned         ticks[RAM_COUNT];
  int unsigned         reads[RAM_COUNT];
  int unsigned         writes[RAM_COUNT];
  int unsigned         plants[RAM_COUNT];
  int unsigned         meetings[RAM_COUNT];
  int unsigned         repaired[RAM_COUNT];
  int unsigned         unresolved[RAM_COUNT];
  int unsigned         stale[RAM_COUNT];
  longint unsigned     offset_max;

  // open plant per memory, last plant per unit
  bit                  active[RAM_COUNT];
  bit                  met[RAM_COUNT];
  int unsigned         addr[RAM_COUNT];
  logic [INJECT_W-1:0] original[RAM_COUNT];
  longint unsigned     read_at[RAM_COUNT];
  longint unsigned     last_plant[2];
  int unsigned         dirty[$];

  function int unsigned total(int unsigned counts[RAM_COUNT]);
    int unsigned sum = 0;
    foreach (counts[n]) sum += counts[n];
    return sum;
  endfunction
endclass

pbd_scrub_watch scrub_watch;

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

class pbd_err_tests;
  pbd_tests     t;
  pbd_env       e;
  pbd_plan_file plan;

  // limits of the watchdog and stall tests, in cycles
  localparam int unsigned SHORT_WDOG  = 8000;
  localparam int unsigned STALL_HOLD  = 14000;
  localparam int unsigned FLUSH_BOUND = 32000;
  localparam int unsigned DETECT_WDOG = 4000;
  localparam int unsigned ESTIM_WDOG  = 4000;
  localparam int unsigned SCRUB_STEP  = 256;

  // depth of the check record memory, one record per layer
  localparam int unsigned LAYER_RECORDS = 42;

  function new(pbd_tests t);
    this.t    = t;
    this.e    = t.env[0];
    this.plan = t.plan;
  endfunction

  // --------------------------------------------------------------------------
  // Injection helpers
  // --------------------------------------------------------------------------

  task inject(int unsigned op, int unsigned ram, int unsigned addr, int unsigned bit0, int bit1,
              output pbd_inject_cmd cmd);
    cmd      = new();
    cmd.op   = op;
    cmd.ram  = ram;
    cmd.addr = addr;
    cmd.bit0 = bit0;
    cmd.bit1 = bit1;
    inject_q.push_back(cmd);
    while (!cmd.done) @(posedge e.axil.clk);
  endtask

  // Snapshot, wait and compare, so the word found is one written in between
  task changed_word(int unsigned ram, int unsigned cycles, output int unsigned count, output int unsigned addr);
    pbd_inject_cmd cmd;
    inject(INJ_SNAP, ram, 0, 0, -1, cmd);
    repeat (cycles) @(posedge e.axil.clk);
    inject(INJ_DIFF, ram, 0, 0, -1, cmd);
    count = cmd.count;
    addr  = cmd.addr;
  endtask

  task flip(int unsigned ram, int unsigned addr, int unsigned bit0, int bit1, output logic [INJECT_W-1:0] original);
    pbd_inject_cmd cmd;
    inject(INJ_FLIP, ram, addr, bit0, bit1, cmd);
    original = cmd.word;
    tb_info($sformatf("flipped bit %0d%s of memory %0d word %0d", bit0, bit1 >= 0 ? $sformatf(" and %0d", bit1) : "",
                      ram, addr));
  endtask

  // The double-bit error goes into the next LLR row the decoder writes, and
  // again after each write of that row until the decoder reads it, because a
  // row flipped between the decoder's read and write of it loses the error
  // unseen.
  task flip_after_write(int unsigned ram, int unsigned bit0, int bit1, int unsigned reports);
    pbd_inject_cmd cmd = new();
    cmd.op   = INJ_FLIP_WRITTEN;
    cmd.ram  = ram;
    cmd.bit0 = bit0;
    cmd.bit1 = bit1;
    inject_q.push_back(cmd);
    while (!cmd.done && e.ref_model.reports == reports) @(posedge e.axil.clk);
    if (!cmd.done) begin
      cmd.cancel = 1;
      tb_error($sformatf("memory %0d: no word written and then read before the report", ram));
      return;
    end
    tb_info($sformatf("flipped bit %0d%s of memory %0d word %0d after a write, %0d plants until read", bit0,
                      bit1 >= 0 ? $sformatf(" and %0d", bit1) : "", ram, cmd.addr, cmd.count));
  endtask

  // A sample word written just after the channelizer reaches position
  task plant_sample(int unsigned position, bit double_bit);
    int unsigned         count;
    int unsigned         addr;
    logic [INJECT_W-1:0] original;
    wait (e.chan.sent >= position);
    for (int unsigned ram = RAM_SAMPLE0; ram <= RAM_SAMPLE1; ram++) begin
      changed_word(ram, 40, count, addr);
      if (count != 0) begin
        flip(ram, addr, 4, double_bit ? 17 : -1, original);
        return;
      end
    end
    tb_error($sformatf("no sample word written near stream position %0d", position));
  endtask

  // The slot's LLR buffer is the one rate recovery fills after the burst
  // ends. Once it has been quiet for a while the decoder owns it, and at
  // high Es/N0 the decoder rewrites its rows with values that no longer
  // change, so the plant waits a few iterations more and relies on the long
  // decode (32 iterations) to be still running.
  task wait_decoding(pbd_slot_info slot, output int unsigned llr_ram, output int unsigned row);
    int unsigned count;
    int unsigned addr;
    int unsigned quiet = 0;
    int unsigned reports;
    bit          filled = 0;
    llr_ram = RAM_LLR0;
    row     = 0;
    wait (e.chan.sent >= span_end_of(slot));
    reports = e.ref_model.reports;
    while (!(filled && quiet >= 600)) begin
      bit changed = 0;
      for (int unsigned ram = RAM_LLR0; ram <= RAM_LLR1; ram++) begin
        changed_word(ram, 100, count, addr);
        if (count != 0) begin
          filled  = 1;
          changed = 1;
          llr_ram = ram;
          row     = addr;
        end
      end
      quiet = changed ? 0 : quiet + 200;
      if (e.ref_model.reports != reports) begin
        tb_error($sformatf("tag %0d reported before its LLR buffer was seen filled", slot.user_tag));
        return;
      end
    end
    repeat (1500) @(posedge e.axil.clk);
    tb_info($sformatf("tag %0d decoding from LLR buffer %0d", slot.user_tag, llr_ram - RAM_LLR0));
  endtask

  function longint unsigned span_end_of(pbd_slot_info slot);
    return slot.rel_start + 2 * slot.nsym + SEARCH_HALF + MF_HALF;
  endfunction

  // --------------------------------------------------------------------------
  // Counter and interrupt checks
  // --------------------------------------------------------------------------

  task read_counter(int unsigned index, output int unsigned value);
    logic [31:0] data;
    e.drv.read_ok(REG_CNT_BASE + 12'(4 * index), data);
    value = data;
  endtask

  task read_status(output logic [31:0] status);
    e.drv.read_ok(REG_STATUS, status);
  endtask

  task wait_not_pending(int unsigned limit);
    logic [31:0] status;
    for (int unsigned waited = 0; waited < limit; waited += 64) begin
      read_status(status);
      if (!status[3]) return;
      repeat (64) @(posedge e.axil.clk);
    end
    tb_fail("committed set still pending");
  endtask

  task wait_hold(int unsigned limit, string what);
    fork
      begin
        fork
          @(e.port.hold_event);
          begin
            repeat (limit) @(posedge e.axil.clk);
            tb_fail($sformatf("%s never reached", what));
          end
        join_any
        disable fork;
      end
    join
  endtask

  function pbd_slot_info slot_of(int unsigned group);
    return t.group_slot(group, 0);
  endfunction

  // Posts each superframe's group after committing its set
  task post_superframes(pbd_settings_t sets[int unsigned]);
    int unsigned first = 1;
    foreach (sets[sf]) begin
      if (sf != first) begin
        wait_not_pending(400000);
        e.ctrl.write_settings(sets[sf]);
        e.ctrl.commit(sf);
      end
      t.post_group(e, sf);
      e.ctrl.doorbell();
    end
  endtask

  // --------------------------------------------------------------------------
  // ECC errors planted in the sample buffer, LLR buffers and check memory
  // --------------------------------------------------------------------------

  task ecc_test();
    int unsigned         llr_ram;
    int unsigned         row;
    int unsigned         reports;
    longint unsigned     planted;
    logic [INJECT_W-1:0] original;
    pbd_slot_info        slot[7];
    pbd_report_t         report;

    foreach (slot[n]) slot[n] = slot_of(n);
    e.ref_model.ecc_corr_expected[slot[0].user_tag]   = 1;
    e.ref_model.ecc_uncorr_expected[slot[1].user_tag] = 1;
    e.ref_model.ecc_uncorr_expected[slot[2].user_tag] = 1;
    e.ref_model.ecc_corr_expected[slot[3].user_tag]   = 1;
    e.ref_model.ecc_corr_expected[slot[4].user_tag]   = 1;
    e.ref_model.ecc_uncorr_expected[slot[5].user_tag] = 1;

    // long decodes: 32 iterations, no early stop
    e.port.set_backpressure(80, 4);
    t.bring_up(e, t.iter_set(32), 1);
    e.chan.running = 1;
    t.post_group(e, 0);
    for (int n = 1; n < 7; n++) t.post_group(e, n);
    e.ctrl.doorbell();

    for (int n = 0; n < 7; n++) begin
      int unsigned corrected[2];
      int unsigned uncorrectable[2];
      read_counter(CNT_ECC_CORRECTED, corrected[0]);
      read_counter(CNT_ECC_UNCORRECTABLE, uncorrectable[0]);

      // sample buffer inside the data region, the others while the decoder runs
      if (n < 2) plant_sample(slot[n].rel_start + 600, n == 1);
      else if (n < 6) begin
        wait_decoding(slot[n], llr_ram, row);
        reports = e.ref_model.reports;
        planted = cycle_count;
        case (n)
          2: flip_after_write(llr_ram, 3, 40, reports);
          // every row, because a row written before its next read loses the error unseen
          3: for (int unsigned r = 0; r < LLR_ROWS; r++) flip(llr_ram, r, 11, -1, original);
          // every layer record, so the next layer read meets one
          4: for (int unsigned a = 0; a < LAYER_RECORDS; a++) flip(RAM_REC, a, 5 + 72 * (a % 4), -1, original);
          // The sign word of an edge is rewritten one layer after its read, so
          // a flip at a fixed time can fall in between and never be read
          default: flip_after_write(RAM_SIGN, 2, 30, reports);
        endcase
        e.wait_reports(reports + 1, 200000, $sformatf("report of tag %0d", slot[n].user_tag));
        tb_info($sformatf("tag %0d reported %0d cycles after the planted error", slot[n].user_tag,
                          cycle_count - planted));
      end
      e.wait_reports(n + 1, 200000, $sformatf("report of tag %0d", slot[n].user_tag));
      read_counter(CNT_ECC_CORRECTED, corrected[1]);
      read_counter(CNT_ECC_UNCORRECTABLE, uncorrectable[1]);
      void'(t.report_of(e, slot[n], report));
      tb_info($sformatf("tag %0d: outcome %0d after %0d iterations, %0d corrected and %0d uncorrectable reads counted",
                        slot[n].user_tag, report.outcome, report.iterations, corrected[1] - corrected[0],
                        uncorrectable[1] - uncorrectable[0]));
    end

    // Eight erased values of one LLR row are rebuilt from check messages
    t.expect_outcome(e, slot[2], OUT_GOOD, "slot with an uncorrectable LLR word");
    repeat (500) @(posedge e.axil.clk);
    if (!e.ctrl.irq_seen_bits[IRQ_ERROR]) tb_error("IRQ_STATUS.error never set after uncorrectable errors");
    e.ref_model.tally[CNT_ECC_CORRECTED]     = 3;
    e.ref_model.tally[CNT_ECC_UNCORRECTABLE] = 3;
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // ECC errors planted in the shift table and the Q buffer
  // --------------------------------------------------------------------------

  // The shift table is written at the setup of the first decode and again
  // after a decode has read an error from it, and the Q buffer during every
  // decode, so each plant goes in after the first write of the slot's
  // decode and stays until that word is read.
  task ecc_ldpc_test();
    int unsigned  ram[4]  = '{RAM_SHIFT, RAM_SHIFT, RAM_QBUF, RAM_QBUF};
    int unsigned  bit0[4] = '{5, 2, 11, 3};
    int           bit1[4] = '{-1, 9, -1, 40};
    pbd_slot_info slot[7];
    pbd_report_t  report;

    foreach (slot[n]) slot[n] = slot_of(n);
    foreach (ram[n]) begin
      if (bit1[n] < 0) e.ref_model.ecc_corr_expected[slot[n].user_tag] = 1;
      else e.ref_model.ecc_uncorr_expected[slot[n].user_tag] = 1;
    end

    // long decodes, and the scrub watch only counts, so it must see no scrub
    scrub_watch = new();
    e.port.set_backpressure(80, 4);
    t.bring_up(e, t.iter_set(32), 1);
    scrub_watch.on = 1;
    e.chan.running = 1;
    for (int n = 0; n < 7; n++) t.post_group(e, n);
    e.ctrl.doorbell();

    foreach (ram[n]) begin
      int unsigned corrected[2];
      int unsigned uncorrectable[2];
      e.wait_reports(n, 200000, $sformatf("slots before tag %0d", slot[n].user_tag));
      read_counter(CNT_ECC_CORRECTED, corrected[0]);
      read_counter(CNT_ECC_UNCORRECTABLE, uncorrectable[0]);
      if (ram[n] == RAM_SHIFT) wait (e.chan.sent >= slot[n].rel_start);
      else wait (e.chan.sent >= span_end_of(slot[n]));
      flip_after_write(ram[n], bit0[n], bit1[n], n);
      e.wait_reports(n + 1, 200000, $sformatf("report of tag %0d", slot[n].user_tag));
      read_counter(CNT_ECC_CORRECTED, corrected[1]);
      read_counter(CNT_ECC_UNCORRECTABLE, uncorrectable[1]);
      void'(t.report_of(e, slot[n], report));
      tb_info($sformatf("tag %0d: outcome %0d after %0d iterations, %0d corrected and %0d uncorrectable reads counted",
                        slot[n].user_tag, report.outcome, report.iterations, corrected[1] - corrected[0],
                        uncorrectable[1] - uncorrectable[0]));
    end
    e.wait_reports(plan.slots.size(), 200000, "clean slots after the plants");
    repeat (500) @(posedge e.axil.clk);
    scrub_watch.on = 0;
    if (!e.ctrl.irq_seen_bits[IRQ_ERROR]) tb_error("IRQ_STATUS.error never set after uncorrectable errors");
    if (scrub_watch.total(scrub_watch.reads) != 0 || scrub_watch.total(scrub_watch.writes) != 0) begin
      tb_error($sformatf("%0d scrub reads and %0d write-backs seen with the scrub off",
                         scrub_watch.total(scrub_watch.reads), scrub_watch.total(scrub_watch.writes)));
    end
    e.ref_model.tally[CNT_ECC_CORRECTED]     = 2;
    e.ref_model.tally[CNT_ECC_UNCORRECTABLE] = 2;
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Scrub write-backs against functional writes under traffic
  // --------------------------------------------------------------------------

  // A single-bit error is planted just before scrub reads of the LLR buffers
  // and the decoder memories, one per unit at a time, so every plant is
  // counted at least once by its scrub read. Functional reads may find a
  // plant too, so ecc_corrected is left open on every slot.
  task scrub_meet_test();
    pbd_scrub_watch  w;
    string           names[RAM_COUNT] = '{"", "", "LLR buffer 0", "LLR buffer 1", "check signs", "check records",
                                          "shift table", "Q buffer"};
    longint unsigned began;
    longint unsigned elapsed;
    int unsigned     plants;
    int unsigned     meetings;

    scrub_watch = new();
    w = scrub_watch;
    w.plant = 1;
    foreach (plan.slots[n]) e.ref_model.ecc_corr_free[plan.slots[n].user_tag] = 1;
    e.ctrl.scrub_interval = SCRUB_STEP;
    e.port.set_backpressure(70, 6);
    t.bring_up(e, t.iter_set(32), 1);
    w.on  = 1;
    began = cycle_count;
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), 300000, "slots with the scrub on");

    // open plants are settled before the counters are read
    w.plant = 0;
    repeat (w.open_window + 16) @(posedge e.axil.clk);
    w.on    = 0;
    elapsed = cycle_count - began;

    for (int unsigned ram = RAM_LLR0; ram <= RAM_QBUF; ram++) begin
      tb_info($sformatf("%-13s ticks %5d  scrub reads %5d  write-backs %4d  plants %4d  repaired %4d  met %4d  unresolved %3d",
                        names[ram], w.ticks[ram], w.reads[ram], w.writes[ram], w.plants[ram], w.repaired[ram],
                        w.meetings[ram], w.unresolved[ram]));
      if (w.reads[ram] > w.ticks[ram] + 16 || w.reads[ram] + 16 < w.ticks[ram]) begin
        tb_error($sformatf("%s: %0d scrub reads for %0d ticks", names[ram], w.reads[ram], w.ticks[ram]));
      end
      if (w.writes[ram] > w.plants[ram]) begin
        tb_error($sformatf("%s: %0d scrub write-backs for %0d planted errors", names[ram], w.writes[ram],
                           w.plants[ram]));
      end
    end
    plants   = w.total(w.plants);
    meetings = w.total(w.meetings);
    tb_info($sformatf("%0d meetings of a scrub write-back and a functional write in %0d cycles (%.1f per million cycles), latest %0d cycles after the scrub read",
                      meetings, elapsed, 1.0e6 * meetings / elapsed, w.offset_max));
    if (meetings == 0) tb_error("no scrub write-back met a functional write of its word");
    e.ref_model.tally[CNT_ECC_CORRECTED] = plants;
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Watchdog flush during a payload burst, then stalls on pbd_out
  // --------------------------------------------------------------------------

  task expect_watchdogs(int unsigned count, string what);
    int unsigned value;
    read_counter(CNT_WATCHDOG, value);
    if (value != count) tb_error($sformatf("%s: %0d watchdog expiries counted, expected %0d", what, value, count));
  endtask

  // pbd_out stalled on one AXI channel: counted and signalled, never flushed
  task out_stall(pbd_slot_info slot, pbd_hold_e hold, int unsigned watchdogs, string what);
    logic [31:0] status;
    int unsigned reports = e.ref_model.reports;
    e.ctrl.irq_seen_bits = 0;
    e.port.hold         = hold;
    e.port.hold_reached = 0;
    e.post_slot(slot);
    e.ctrl.doorbell();
    wait_hold(200000, what);
    for (int unsigned waited = 0; waited < STALL_HOLD; waited += 256) begin
      repeat (256) @(posedge e.axil.clk);
      read_status(status);
      if (status[1]) tb_error($sformatf("%s: flush started by a pbd_out watchdog", what));
    end
    if (e.ref_model.reports != reports) tb_error($sformatf("%s: report written during the stall", what));
    expect_watchdogs(watchdogs, what);
    e.port.hold = HOLD_NONE;
    e.wait_reports(reports + 1, 100000, what);
    repeat (600) @(posedge e.axil.clk);
    if (!e.ctrl.irq_seen_bits[IRQ_WATCHDOG]) tb_error($sformatf("%s: IRQ_STATUS.watchdog not set", what));
    if (e.ctrl.irq_seen_bits[IRQ_FLUSH]) tb_error($sformatf("%s: IRQ_STATUS.flush_done set", what));
    t.expect_outcome(e, slot, OUT_GOOD, what);
  endtask

  task wdog_test();
    pbd_strobe_check strobes;
    pbd_slot_info    written = slot_of(0);
    pbd_slot_info    held    = slot_of(1);
    pbd_slot_info    after   = slot_of(2);
    longint unsigned stopped;
    longint unsigned watchdog_seen = 0;
    longint unsigned ended = 0;
    longint unsigned pay_end;
    logic [31:0]     status;
    pbd_report_t     report;

    strobes = new({e.name, ".strobes"}, e.axi, e.ctrl, plan);
    fork
      strobes.run();
    join_none
    foreach (e.ctrl.wdog_limit[s]) e.ctrl.wdog_limit[s] = SHORT_WDOG;
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;

    // the payload burst of the first slot is held after two beats
    e.port.hold         = HOLD_W_HALF;
    e.port.hold_reached = 0;
    e.post_slot(written);
    e.post_slot(held);
    e.ctrl.doorbell();
    wait_hold(200000, "payload burst of the first slot");

    // W beats may lead their address, so the AW of the held burst can come later
    for (int unsigned waited = 0; e.port.aw_q.size() == 0 && waited < 2000; waited++) @(posedge e.axil.clk);
    pay_end = e.ctrl.pay_base + pay_slot_bytes(e.ctrl.pay_slot) * e.ctrl.ring_size;
    if (e.port.aw_q.size() == 0 || e.port.aw_q[0].addr < e.ctrl.pay_base || e.port.aw_q[0].addr >= pay_end) begin
      tb_error("held write burst is not a payload burst");
    end

    // The stream stops inside the search window of the next slot. The
    // controller service pauses so that the flush events stay readable.
    e.ctrl.service_on = 0;
    e.drv.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    wait (e.chan.sent >= held.rel_start + 20);
    stopped = cycle_count;
    e.ref_model.note_flush_start(e.chan.next_cnt());
    while (cycle_count - stopped < SHORT_WDOG + FLUSH_BOUND + 2000) begin
      repeat (16) @(posedge e.axil.clk);
      e.drv.read_ok(REG_IRQ_STATUS, status);
      if (status[IRQ_WATCHDOG] && watchdog_seen == 0) watchdog_seen = cycle_count;
      if (status[IRQ_FLUSH]) begin
        ended = cycle_count;
        break;
      end
    end
    if (watchdog_seen == 0) tb_error("no watchdog event while the sample stream was held");
    if (ended == 0) tb_error("no flush_done event within the bound after the stream stopped");
    else begin
      tb_info($sformatf("watchdog seen %0d cycles after the stream stopped, flush ended %0d cycles after that",
                        watchdog_seen - stopped, ended - watchdog_seen));
      if (ended - stopped > SHORT_WDOG + FLUSH_BOUND) begin
        tb_error($sformatf("flush ended %0d cycles after the stream stopped, bound %0d", ended - stopped,
                           SHORT_WDOG + FLUSH_BOUND));
      end
    end
    if (e.chan.sent != held.rel_start + 20) tb_error("sample stream resumed before the flush ended");
    e.ref_model.note_flush_end(e.chan.next_cnt());
    read_status(status);
    if (status[1]) tb_error($sformatf("STATUS %h: flush active after flush_done", status));
    e.ctrl.service_on = 1;

    // the burst completes once released, and every slot reports in order
    e.port.hold = HOLD_NONE;
    e.wait_reports(2, 100000, "slots around the watchdog flush");
    if (t.report_of(e, written, report)) begin
      tb_info($sformatf("slot written during the flush: outcome %0d, %0d blank beats", report.outcome,
                        strobes.blank_beats));
    end
    t.expect_outcome(e, held, OUT_FLUSHED, "slot in detection at the watchdog flush");
    expect_watchdogs(2, "detection stall with pbd_out held");

    // processing restarts with the next slot
    e.post_slot(after);
    e.ctrl.doorbell();
    e.wait_reports(3, 400000, "slot after the watchdog flush");
    t.expect_outcome(e, after, OUT_GOOD, "slot after the watchdog flush");

    // pbd_out stalls on withheld responses and on withheld write ready
    out_stall(slot_of(3), HOLD_B, 3, "withheld B responses");
    out_stall(slot_of(4), HOLD_W_HALF, 4, "withheld W ready");
    if (e.port.aw_q.size() != 0 || e.port.b_q.size() != 0 || e.port.w_data_q.size() != 0) begin
      tb_error("write bursts left unfinished");
    end
    e.ref_model.tally[CNT_WATCHDOG] = 4;
    t.pass_or_fail();
  endtask

  // At 0.25 Msym/s with the suggested limits, pbd_estim waits about 360,000
  // cycles for the unique word of a 1,000-symbol burst without expiring, and
  // expires once the stream is held inside the next burst
  task wdog_slow_test();
    pbd_slot_info    long_slot = slot_of(0);
    pbd_slot_info    held      = slot_of(1);
    pbd_slot_info    after     = slot_of(2);
    longint unsigned hold_at   = held.rel_start + 800;
    longint unsigned stopped;
    longint unsigned watchdog_seen = 0;
    longint unsigned ended = 0;
    logic [31:0]     status;

    e.ref_model.check_arrival = 1;
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    e.post_slot(long_slot);
    e.post_slot(held);
    e.ctrl.doorbell();
    e.wait_reports(1, 800000, "1,000-symbol burst at 0.25 Msym/s");
    t.expect_outcome(e, long_slot, OUT_GOOD, "1,000-symbol burst at 0.25 Msym/s");
    expect_watchdogs(0, "1,000-symbol burst at 0.25 Msym/s");

    // the stream stops in the data region of the held burst
    e.ctrl.service_on = 0;
    e.drv.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    wait (e.chan.sent >= hold_at);
    stopped = cycle_count;
    e.ref_model.note_flush_start(e.chan.next_cnt());
    while (cycle_count - stopped < WDOG_LIMIT_DEFAULT + FLUSH_BOUND + 2000) begin
      repeat (16) @(posedge e.axil.clk);
      e.drv.read_ok(REG_IRQ_STATUS, status);
      if (status[IRQ_WATCHDOG] && watchdog_seen == 0) watchdog_seen = cycle_count;
      if (status[IRQ_FLUSH]) begin
        ended = cycle_count;
        break;
      end
    end
    if (watchdog_seen == 0) tb_error("no watchdog event while the sample stream was held");
    else begin
      tb_info($sformatf("watchdog seen %0d cycles after the stream stopped", watchdog_seen - stopped));
      if (watchdog_seen - stopped < WDOG_LIMIT_DEFAULT - 400) begin
        tb_error($sformatf("watchdog expired %0d cycles after the stream stopped, limit %0d",
                           watchdog_seen - stopped, WDOG_LIMIT_DEFAULT));
      end
    end
    if (ended == 0) tb_error("no flush_done event within the bound after the stream stopped");
    if (e.chan.sent != hold_at) tb_error("sample stream resumed before the flush ended");
    e.ref_model.note_flush_end(e.chan.next_cnt());
    e.ctrl.service_on = 1;

    // the held burst is flushed and the next one decodes
    e.wait_reports(2, 400000, "held burst");
    t.expect_outcome(e, held, OUT_FLUSHED, "burst held in pbd_estim");
    e.post_slot(after);
    e.ctrl.doorbell();
    e.wait_reports(3, 600000, "burst after the watchdog flush");
    t.expect_outcome(e, after, OUT_GOOD, "burst after the watchdog flush");
    expect_watchdogs(1, "stream held at 0.25 Msym/s");
    e.ref_model.tally[CNT_WATCHDOG] = 1;
    t.pass_or_fail();
  endtask

  // Polls IRQ_STATUS after the sample stream stopped at cycle stopped, until
  // flush_done or the bound, and returns the cycles of both events
  task watch_flush(longint unsigned stopped, int unsigned bound, output longint unsigned watchdog_seen,
                   output longint unsigned ended);
    logic [31:0] status;
    watchdog_seen = 0;
    ended         = 0;
    while (cycle_count - stopped < bound + 2000) begin
      repeat (16) @(posedge e.axil.clk);
      e.drv.read_ok(REG_IRQ_STATUS, status);
      if (status[IRQ_WATCHDOG] && watchdog_seen == 0) watchdog_seen = cycle_count;
      if (status[IRQ_FLUSH]) begin
        ended = cycle_count;
        break;
      end
    end
  endtask

  // pbd_estim holds the next slot in its data region while the stream is
  // held, and its watchdog flushes the slot whose decode is running
  task wdog_decode_test();
    pbd_settings_t   set      = default_settings();
    pbd_slot_info    decoding = slot_of(0);
    pbd_slot_info    held     = slot_of(1);
    pbd_slot_info    after    = slot_of(2);
    longint unsigned hold_at  = held.rel_start + 300;
    longint unsigned stopped;
    longint unsigned watchdog_seen;
    longint unsigned ended;
    logic [31:0]     status;

    set.early_stop = 0;
    set.max_iter   = 32;
    e.ctrl.wdog_limit[1] = ESTIM_WDOG;
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, set, 1);
    e.chan.running = 1;

    // Write addresses are held until the flush has been seen, so the reports
    // of the flushed slots are still owed when the cover monitor places them
    e.port.hold         = HOLD_AW;
    e.port.hold_reached = 0;
    e.post_slot(decoding);
    e.post_slot(held);
    e.post_slot(after);
    e.ctrl.doorbell();

    e.ctrl.service_on = 0;
    e.drv.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    wait (e.chan.sent >= hold_at);
    stopped = cycle_count;
    if (e.ref_model.reports != 0) tb_error("decoding slot reported before the stream stopped");
    e.ref_model.note_flush_start(e.chan.next_cnt());
    watch_flush(stopped, ESTIM_WDOG + FLUSH_BOUND, watchdog_seen, ended);
    if (watchdog_seen == 0) tb_error("no watchdog event while the sample stream was held");
    if (ended == 0) tb_error("no flush_done event within the bound after the watchdog");
    if (watchdog_seen != 0 && ended != 0) begin
      tb_info($sformatf("watchdog seen %0d cycles after the stream stopped, flush ended %0d cycles after that",
                        watchdog_seen - stopped, ended - watchdog_seen));
      if (watchdog_seen - stopped < ESTIM_WDOG) begin
        tb_error($sformatf("watchdog expired %0d cycles after the stream stopped, limit %0d",
                           watchdog_seen - stopped, ESTIM_WDOG));
      end
      if (ended - stopped > ESTIM_WDOG + FLUSH_BOUND) begin
        tb_error($sformatf("flush ended %0d cycles after the stream stopped, bound %0d", ended - stopped,
                           ESTIM_WDOG + FLUSH_BOUND));
      end
    end
    // The flushed slots still wait for the held pbd_out, so STATUS.idle is
    // judged only once every slot has been reported
    read_status(status);
    if (status[1]) tb_error($sformatf("STATUS %h: flush active after flush_done", status));
    if (e.chan.sent != hold_at) tb_error("sample stream resumed before the flush ended");
    e.ref_model.note_flush_end(e.chan.next_cnt());
    e.port.hold = HOLD_NONE;
    e.ctrl.service_on = 1;

    // both slots flushed, and the next one decodes
    e.wait_reports(2, 100000, "slots around the watchdog flush");
    t.expect_outcome(e, decoding, OUT_FLUSHED, "slot decoding at the watchdog flush");
    t.expect_outcome(e, held, OUT_FLUSHED, "slot in pbd_estim at the watchdog flush");
    e.wait_reports(3, 400000, "slot after the watchdog flush");
    t.expect_outcome(e, after, OUT_GOOD, "slot after the watchdog flush");
    read_status(status);
    if (!status[0]) tb_error($sformatf("STATUS %h with every slot reported: not idle", status));
    expect_watchdogs(1, "pbd_estim stall during a decode");
    e.ref_model.tally[CNT_WATCHDOG] = 1;
    t.pass_or_fail();
  endtask

  // At 0.25 Msym/s a search window takes far longer to arrive than the
  // pbd_detect limit. Every sample written is progress, so only the held
  // stream may trip the watchdog.
  task wdog_detect_test();
    pbd_slot_info    first   = slot_of(0);
    pbd_slot_info    held    = slot_of(1);
    pbd_slot_info    after   = slot_of(2);
    longint unsigned hold_at = held.rel_start + 20;
    longint unsigned stopped;
    longint unsigned watchdog_seen;
    longint unsigned ended;
    logic [31:0]     status;

    e.ctrl.wdog_limit[0] = DETECT_WDOG;
    e.ref_model.check_arrival = 1;
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    e.post_slot(first);
    e.post_slot(held);
    e.ctrl.doorbell();
    e.wait_reports(1, 800000, "burst at 0.25 Msym/s");
    t.expect_outcome(e, first, OUT_GOOD, "burst whose search window arrives slowly");
    expect_watchdogs(0, "search window arriving at 0.25 Msym/s");

    e.ctrl.service_on = 0;
    e.drv.write_ok(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    wait (e.chan.sent >= hold_at);
    stopped = cycle_count;
    e.ref_model.note_flush_start(e.chan.next_cnt());
    watch_flush(stopped, DETECT_WDOG + FLUSH_BOUND, watchdog_seen, ended);
    if (watchdog_seen == 0) tb_error("no watchdog event while the sample stream was held");
    if (ended == 0) tb_error("no flush_done event within the bound after the stream stopped");
    if (watchdog_seen != 0 && ended != 0) begin
      tb_info($sformatf("watchdog seen %0d cycles after the stream stopped, flush ended %0d cycles after that",
                        watchdog_seen - stopped, ended - watchdog_seen));
      if (watchdog_seen - stopped < DETECT_WDOG) begin
        tb_error($sformatf("watchdog expired %0d cycles after the stream stopped, limit %0d",
                           watchdog_seen - stopped, DETECT_WDOG));
      end
      if (ended - stopped > DETECT_WDOG + FLUSH_BOUND) begin
        tb_error($sformatf("flush ended %0d cycles after the stream stopped, bound %0d", ended - stopped,
                           DETECT_WDOG + FLUSH_BOUND));
      end
    end
    if (e.chan.sent != hold_at) tb_error("sample stream resumed before the flush ended");
    e.ref_model.note_flush_end(e.chan.next_cnt());
    e.ctrl.service_on = 1;

    e.wait_reports(2, 400000, "held burst");
    t.expect_outcome(e, held, OUT_FLUSHED, "burst held in pbd_detect");
    e.post_slot(after);
    e.ctrl.doorbell();
    e.wait_reports(3, 800000, "burst after the watchdog flush");
    t.expect_outcome(e, after, OUT_GOOD, "burst after the watchdog flush");
    expect_watchdogs(1, "stream held at 0.25 Msym/s");
    e.ref_model.tally[CNT_WATCHDOG] = 1;
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------

  // Entry 0 is fetched with an error response. Every other slot is a burst
  // at 16 dB, posted as ring room allows.
  task cover_test();
    longint unsigned fetch_addr = e.ctrl.desc_base;
    int unsigned     total      = plan.slots.size();
    int unsigned     posted     = 0;

    error_limit = 500;

    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    e.port.err_lo.push_back(fetch_addr);
    e.port.err_hi.push_back(fetch_addr + 16);
    e.post_slot(plan.slots[0]);
    e.ctrl.doorbell();
    e.wait_reports(1, 100000, "entry fetched with an error response");
    e.port.err_lo.delete();
    e.port.err_hi.delete();
    posted = 1;
    while (posted < total) begin
      while (posted < total && posted - e.mon.fetched < e.ctrl.desc_size - 4) begin
        e.post_slot(plan.slots[posted]);
        posted++;
      end
      e.ctrl.doorbell();
      repeat (1000) @(posedge e.axil.clk);
    end
    e.wait_reports(total, 600000, "cover slots");
    if (e.ref_model.outcome_count[OUT_REJECTED] != 1) begin
      tb_error($sformatf("%0d entries rejected, expected the one fetched with an error response",
                         e.ref_model.outcome_count[OUT_REJECTED]));
    end

    // A failed run ends through $finish, so that the cover points it reached
    // are still written to its coverage database
    e.ref_model.final_check(0);
    e.check_counters();
    if (error_count != 0) $display("TEST FAILED %0d errors", error_count);
    else $display("TEST PASSED");
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Contention slots
  // --------------------------------------------------------------------------

  task contention_test();
    pbd_settings_t set = default_settings();
    pbd_slot_info  far   = t.group_slot(0, 0);
    pbd_slot_info  close = t.group_slot(0, 1);
    pbd_report_t   report;

    // second terminal 2 dB down: ratio about 0.63 and second metric about 0.33
    set.det_thr    = '{16'h3333, 16'h3333, 16'h3333, 16'h3333};
    set.coll_ratio = 16'h8000;
    e.ref_model.collision_expected[far.user_tag]   = 1;
    e.ref_model.collision_expected[close.user_tag] = 1;
    e.port.set_backpressure(80, 4);
    t.bring_up(e, set, 1);
    e.chan.running = 1;
    t.post_group(e, 0);
    e.ctrl.doorbell();
    e.wait_reports(t.group_size(0), 200000, "contention slots");
    foreach (plan.slots[n]) if (plan.slots[n].group == 0 && t.report_of(e, plan.slots[n], report)) begin
      tb_info($sformatf("contention tag %0d: outcome %0d collision %0d peak %0d second %0d timing %0d",
                        report.user_tag, report.outcome, report.collision, report.peak, report.second,
                        int'(report.timing)));
    end
    t.expect_outcome(e, t.group_slot(0, 2), OUT_GOOD, "one terminal in a contention slot");
    t.expect_outcome(e, t.group_slot(0, 3), OUT_NOT_DETECTED, "empty contention slot");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Interrupt coalescing, masks and write-one-to-clear
  // --------------------------------------------------------------------------

  int unsigned reject_tag = 16'h7400;

  task post_rejects(int unsigned count);
    for (int unsigned k = 0; k < count; k++) e.post_slot(t.reject_copy(plan.slots[0], reject_tag++));
    e.ctrl.doorbell();
  endtask

  task expect_irq(bit status_bit, bit line, string what);
    logic [31:0] status;
    e.drv.read_ok(REG_IRQ_STATUS, status);
    if (status[IRQ_REPORT] !== status_bit) tb_error($sformatf("%s: IRQ_STATUS.report %0d", what, status[IRQ_REPORT]));
    @(posedge e.axil.clk);
    if (e.axil.irq !== line) tb_error($sformatf("%s: irq_o %b", what, e.axil.irq));
  endtask

  task irq_test();
    int unsigned     reports;
    longint unsigned began;
    logic [31:0]     status;

    t.bring_up(e, default_settings(), 1);
    e.ctrl.service_on = 0;
    e.chan.running    = 1;

    // threshold of four reports
    e.drv.write_ok(REG_IRQ_COALESCE, 32'h0000_0004);
    post_rejects(3);
    e.wait_reports(3, 20000, "three reports");
    repeat (300) @(posedge e.axil.clk);
    expect_irq(0, 0, "three of four coalesced reports");
    post_rejects(1);
    e.wait_reports(4, 20000, "fourth report");
    repeat (50) @(posedge e.axil.clk);
    expect_irq(1, 1, "fourth coalesced report");

    // write one to clear, write zero leaves the bit
    e.drv.write_ok(REG_IRQ_STATUS, 32'h0);
    expect_irq(1, 1, "write of zero to IRQ_STATUS");
    e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_REPORT);
    expect_irq(0, 0, "write of one to IRQ_STATUS.report");

    // the clear empties the pending count, also while the bit is clear
    post_rejects(3);
    e.wait_reports(7, 20000, "three more reports");
    repeat (300) @(posedge e.axil.clk);
    expect_irq(0, 0, "three reports after the clear");
    e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_REPORT);
    post_rejects(1);
    e.wait_reports(8, 20000, "one report after a clear of the clear bit");
    repeat (300) @(posedge e.axil.clk);
    expect_irq(0, 0, "one report after a write of one to the clear bit with three pending");
    e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_REPORT);
    e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_REPORT);

    // timeout of two units of 256 cycles from the first pending report
    e.drv.write_ok(REG_IRQ_COALESCE, 32'h0002_0010);
    post_rejects(1);
    e.wait_reports(9, 20000, "report for the timeout");
    began = cycle_count;
    while (!e.axil.irq && cycle_count - began < 2000) @(posedge e.axil.clk);
    tb_info($sformatf("coalescing timeout raised irq_o %0d cycles after the report", cycle_count - began));
    if (cycle_count - began < 256 || cycle_count - began > 2 * 256 + 300) begin
      tb_error($sformatf("coalescing timeout expired %0d cycles after the report, expected 256 to 512",
                         cycle_count - began));
    end
    e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_REPORT);

    // masked: the status bit sets, the line stays low until enabled
    e.drv.write_ok(REG_IRQ_COALESCE, 32'h0);
    e.drv.write_ok(REG_IRQ_ENABLE, 32'h0);
    post_rejects(1);
    e.wait_reports(10, 20000, "masked report");
    repeat (50) @(posedge e.axil.clk);
    expect_irq(1, 0, "masked report event");
    e.drv.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_REPORT);
    expect_irq(1, 1, "report event once enabled");
    e.drv.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    expect_irq(1, 0, "report event with only error enabled");
    e.drv.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_REPORT);
    e.drv.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_REPORT);
    e.drv.read_ok(REG_IRQ_STATUS, status);
    if (status != 0) tb_error($sformatf("IRQ_STATUS %h after every clear", status));

    // the controller model services the rest
    e.ctrl.service_on = 1;
    reports = e.ref_model.reports;
    post_rejects(5);
    e.wait_reports(reports + 5, 20000, "serviced reports");
    repeat (1000) @(posedge e.axil.clk);
    if (e.ctrl.rpt_cons != e.ref_model.reports) tb_error("controller model did not take every report");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Mixed MODCODs and roll-offs, committed per superframe
  // --------------------------------------------------------------------------

  function pbd_settings_t decoder_set(bit early_stop, int unsigned iterations);
    pbd_settings_t set = default_settings();
    set.early_stop = early_stop;
    set.max_iter   = iterations;
    return set;
  endfunction

  task mixed_test();
    pbd_settings_t sets[int unsigned];
    sets[1] = decoder_set(1, 20);
    sets[2] = decoder_set(0, 10);
    sets[3] = decoder_set(1, 6);
    sets[4] = decoder_set(0, 12);
    e.chan.base = ((64'd1 << CNT_W) - plan.wrap_at) & ((64'd1 << CNT_W) - 1);
    e.port.set_backpressure(60, 8);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, sets[1], 1);
    e.chan.running = 1;
    post_superframes(sets);
    e.wait_reports(plan.slots.size(), 500000, "mixed traffic");
    t.pass_or_fail();
  endtask

  task rolloff_test();
    pbd_settings_t sets[int unsigned];
    for (int unsigned sf = 1; sf <= 4; sf++) begin
      sets[sf]        = default_settings();
      sets[sf].mf_sel = sf - 1;
    end
    e.port.set_backpressure(70, 6);
    t.bring_up(e, sets[1], 1);
    e.chan.running = 1;
    post_superframes(sets);
    e.wait_reports(plan.slots.size(), 400000, "roll-off sets");
    foreach (plan.slots[n]) t.expect_outcome(e, plan.slots[n], OUT_GOOD, "16APSK at each roll-off");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Register flushes at random points under traffic
  // --------------------------------------------------------------------------

  task flush_random_test();
    e.port.set_backpressure(70, 6);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    for (int k = 0; k < 5; k++) begin
      repeat (4000 + $urandom % 12000) @(posedge e.axil.clk);
      t.flush_and_wait(e, 0, $sformatf("random flush %0d", k));
    end
    e.wait_reports(plan.slots.size(), 300000, "slots around random flushes");
    tb_info($sformatf("%0d of %0d slots flushed", e.ref_model.outcome_count[OUT_FLUSHED], plan.slots.size()));
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Scrub
  // --------------------------------------------------------------------------

  task scrub_test();
    pbd_inject_cmd       cmd;
    int unsigned         ram[4]  = '{RAM_LLR0, RAM_LLR1, RAM_REC, RAM_SIGN};
    int unsigned         addr[4] = '{50, 51, 40, 190};
    int unsigned         depth_max = 0;
    logic [INJECT_W-1:0] original[4];

    e.ctrl.scrub_interval = SCRUB_STEP;
    e.port.set_backpressure(80, 4);
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    repeat (2000) @(posedge e.axil.clk);

    // words no slot reads while the scrub passes
    foreach (ram[n]) begin
      flip(ram[n], addr[n], 7 + n, -1, original[n]);
      inject(INJ_PEEK, ram[n], 0, 0, -1, cmd);
      if (cmd.depth > depth_max) depth_max = cmd.depth;
    end
    repeat ((depth_max + 8) * SCRUB_STEP) @(posedge e.axil.clk);
    foreach (ram[n]) begin
      inject(INJ_PEEK, ram[n], addr[n], 0, -1, cmd);
      if (cmd.word !== original[n]) tb_error($sformatf("memory %0d word %0d not restored by the scrub", ram[n], addr[n]));
    end
    e.ref_model.tally[CNT_ECC_CORRECTED] = 4;
    e.check_counters();

    // decodes with the scrub running
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), 200000, "slots with the scrub on");
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task run(string name, output bit found);
    found = 1;
    case (name)
      "ecc":          ecc_test();
      "wdog":         wdog_test();
      "wdog_slow":    wdog_slow_test();
      "wdog_decode":  wdog_decode_test();
      "wdog_detect":  wdog_detect_test();
      "cover":        cover_test();
      "contention":   contention_test();
      "irq":          irq_test();
      "mixed":        mixed_test();
      "rolloff":      rolloff_test();
      "flush_random": flush_random_test();
      "scrub":        scrub_test();
      "ecc_ldpc":     ecc_ldpc_test();
      "scrub_meet":   scrub_meet_test();
      default:        found = 0;
    endcase
  endtask
endclass
