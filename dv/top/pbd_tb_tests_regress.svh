// ============================================================================
// pbd_tb_tests_regress.svh : random reset regression on two instances
// ============================================================================

  // Roles of plan entries, held in their group field by the generator
  localparam int unsigned REGRESS_SLOT    = 0;
  localparam int unsigned REGRESS_REJECT  = 1;
  localparam int unsigned REGRESS_OVERLAP = 2;
  localparam int unsigned REGRESS_LATE    = 3;
  localparam int unsigned REGRESS_FLUSH   = 4;

  // Posting window ahead of the write counter, in samples
  localparam longint REGRESS_NEAR     = 800;
  localparam longint REGRESS_FAR      = 8000;
  localparam longint REGRESS_LATE_MIN = SBUF_DEPTH - LATE_MARGIN + 1500;

  // Flushes start this many samples before the first window of a flushed run
  // and go on until the write counter is this far past its last span
  localparam longint REGRESS_FLUSH_LEAD = 200;
  localparam longint REGRESS_FLUSH_TAIL = 100;

  int unsigned regress_state[];
  int unsigned regress_resets[];
  int unsigned regress_flushes[];
  int unsigned regress_posted[];
  int unsigned regress_skipped[];

  // Each instance draws from its own xorshift state, so that its choices do
  // not depend on how the threads of the two instances interleave
  function int unsigned regress_draw(int n, int unsigned below);
    int unsigned x = regress_state[n];
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    regress_state[n] = x;
    return x % below;
  endfunction

  // Window start less the write counter, sign-extended from 48 bits
  function longint regress_lead(pbd_env e, pbd_slot_info slot);
    longint unsigned diff = (counter_at(e, slot.rel_start) - SEARCH_HALF - MF_HALF - e.chan.next_cnt())
                            & ((64'd1 << CNT_W) - 1);
    return longint'(diff << (64 - CNT_W)) >>> (64 - CNT_W);
  endfunction

  function pbd_settings_t regress_settings(int n);
    pbd_settings_t set = default_settings();
    int unsigned   limits[4] = '{12, 20, 32, 0};
    set.early_stop = regress_draw(n, 4) != 0;
    set.max_iter   = limits[regress_draw(n, 4)];
    return set;
  endfunction

  // --------------------------------------------------------------------------
  // Posting
  // --------------------------------------------------------------------------

  // Entries are taken in plan order. A slot too close to the write counter
  // is passed over, an overlap entry goes in only right behind the slot it
  // overlaps, and a late entry only once its window is surely behind the
  // buffer.
  task regress_post(int n, ref int unsigned next, ref int last_posted);
    pbd_env      e = env[n];
    int unsigned posted = 0;
    while (next < plan.slots.size() && ((e.ctrl.desc_prod - e.mon.fetched) & 16'hFFFF) < 12) begin
      pbd_slot_info slot = plan.slots[next];
      longint       lead = regress_lead(e, slot);
      bit           take;
      case (slot.group)
        REGRESS_SLOT, REGRESS_FLUSH: begin
          if (lead > REGRESS_FAR) break;
          take = lead >= REGRESS_NEAR;
        end
        REGRESS_REJECT:  take = 1;
        REGRESS_OVERLAP: take = last_posted == int'(next) - 1;
        REGRESS_LATE:    take = lead < -REGRESS_LATE_MIN;
        default:         tb_fail($sformatf("regression plan entry %0d has role %0d", next, slot.group));
      endcase
      if (take) begin
        e.post_slot(slot);
        last_posted = next;
        posted++;
        regress_posted[n]++;
      end else begin
        regress_skipped[n]++;
      end
      next++;
    end
    if (posted != 0) e.ctrl.doorbell();
  endtask

  // --------------------------------------------------------------------------
  // Flushed runs
  // --------------------------------------------------------------------------

  // Stream positions from the first window to the last span end of each run
  // of flushed slots
  longint unsigned flush_run_first[$];
  longint unsigned flush_run_last[$];

  function void regress_flush_runs();
    bit in_run = 0;
    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      if (slot.group == REGRESS_FLUSH) begin
        if (!in_run) flush_run_first.push_back(slot.rel_start - SEARCH_HALF - MF_HALF - REGRESS_FLUSH_LEAD);
        else void'(flush_run_last.pop_back());
        flush_run_last.push_back(span_end_of(slot) + REGRESS_FLUSH_TAIL);
        in_run = 1;
      end else if (slot.group == REGRESS_SLOT) begin
        in_run = 0;
      end
    end
  endfunction

  function bit regress_in_flush_run(pbd_env e);
    longint unsigned position = e.chan.sent;
    foreach (flush_run_first[n]) begin
      if (position >= flush_run_first[n] && position <= flush_run_last[n]) return 1;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // One instance
  // --------------------------------------------------------------------------

  // Each episode starts with a reset of the instance, its memory port and its
  // controller model, so every episode after the first resets in mid-traffic
  task regress_instance(int n, longint unsigned stop_at, int unsigned drain_limit);
    pbd_env          e           = env[n];
    int unsigned     next        = 0;
    int              last_posted = -1;
    int unsigned     waited;
    longint unsigned reset_at;

    e.ref_model.overflow_watch = 1;
    e.ref_model.check_arrival  = 1;
    while (cycle_count < stop_at && next < plan.slots.size()) begin
      e.port.set_backpressure(40 + regress_draw(n, 61), regress_draw(n, 9));
      e.reset_instance(1 + regress_draw(n, 64));
      regress_resets[n]++;
      e.ctrl.start(regress_settings(n), 1);
      e.chan.running = 1;
      last_posted = -1;

      // entries lost in the reset go in again while their windows are ahead
      while (next > 0 && (plan.slots[next - 1].group != REGRESS_SLOT ||
                          regress_lead(e, plan.slots[next - 1]) >= REGRESS_NEAR)) begin
        next--;
      end
      reset_at = cycle_count + 60000 + regress_draw(n, 240000);
      if (reset_at > stop_at) reset_at = stop_at;
      tb_info($sformatf("%s: episode %0d until cycle %0d, plan entry %0d", e.name, regress_resets[n], reset_at,
                        next));
      while (cycle_count < reset_at && next < plan.slots.size()) begin
        regress_post(n, next, last_posted);

        // back-to-back flushes while a flushed run passes
        if (regress_in_flush_run(e)) begin
          flush_and_wait(e, 0, $sformatf("%s flush in a flushed run", e.name));
          regress_flushes[n]++;
          repeat (20 + regress_draw(n, 300)) @(posedge e.axil.clk);
          continue;
        end
        repeat (100 + regress_draw(n, 1500)) @(posedge e.axil.clk);
      end
    end

    // every fetched descriptor reported, none left in the ring
    waited = 0;
    while (e.mon.fetched != e.ctrl.desc_prod || e.ref_model.expected.size() != 0) begin
      @(posedge e.axil.clk);
      if (++waited > drain_limit) begin
        tb_error($sformatf("%s: %0d of %0d descriptors fetched, %0d reports owed after %0d cycles", e.name,
                           e.mon.fetched, e.ctrl.desc_prod, e.ref_model.expected.size(), drain_limit));
        break;
      end
    end
  endtask

  task regress_test();
    int unsigned     seed;
    longint unsigned cycles;
    if (!$value$plusargs("regress_seed=%d", seed)) seed = 1;
    if (!$value$plusargs("regress_cycles=%d", cycles)) cycles = 400000;
    if (env.size() != 2) tb_fail("the regression needs two instances");
    error_limit = 500;
    regress_state   = new[env.size()];
    regress_resets  = new[env.size()];
    regress_flushes = new[env.size()];
    regress_posted  = new[env.size()];
    regress_skipped = new[env.size()];
    foreach (env[n]) regress_state[n] = 32'h9E37_79B9 * (seed + 1) ^ (32'h85EB_CA6B * (n + 1));
    regress_flush_runs();
    load_events();

    // skipped counters inside the bursts meant to be dropped, on both streams
    foreach (env[n]) begin
      automatic int k = n;
      fork
        play_events(env[k]);
      join_none
    end

    fork
      begin
        foreach (env[n]) begin
          automatic int k = n;
          fork
            regress_instance(k, cycles, 150000);
          join_none
        end
        wait fork;
      end
    join

    foreach (env[n]) begin
      pbd_ref_model m = env[n].ref_model;
      tb_info($sformatf("%s: %0d resets, %0d flushes, %0d entries posted, %0d passed over, %0d reports",
                        env[n].name, regress_resets[n], regress_flushes[n], regress_posted[n],
                        regress_skipped[n], m.reports));
      tb_info($sformatf("%s: good %0d bad %0d not detected %0d rejected %0d dropped %0d flushed %0d", env[n].name,
                        m.outcome_count[OUT_GOOD], m.outcome_count[OUT_BAD], m.outcome_count[OUT_NOT_DETECTED],
                        m.outcome_count[OUT_REJECTED], m.outcome_count[OUT_DROPPED],
                        m.outcome_count[OUT_FLUSHED]));
    end

    // A failed run ends through $finish, so that its coverage database with
    // the transition cross is still written
    foreach (env[n]) env[n].ref_model.final_check(0);
    if (error_count != 0) $display("TEST FAILED %0d errors", error_count);
    else $display("TEST PASSED");
    $finish;
  endtask
