// ============================================================================
// pbd_tb_tests_bounds.svh : measurement bounds and early stop at high Es/N0
// ============================================================================

class pbd_bounds_tests;
  pbd_tests     t;
  pbd_env       e;
  pbd_plan_file plan;

  function new(pbd_tests t);
    this.t    = t;
    this.e    = t.env[0];
    this.plan = t.plan;
  endfunction

  // Shadow register values after reset
  function pbd_settings_t reset_settings();
    pbd_settings_t set;
    set.mf_sel     = 0;
    set.det_thr    = '{16'h451F, 16'h35C3, 16'h28F6, 16'h228F};
    set.coll_ratio = 16'h8000;
    set.uw_thr     = 2;
    set.loop_kp    = 16'h0100;
    set.loop_ki    = 16'h0001;
    set.apsk_r1    = 16'h196A;
    set.apsk_r2    = 16'h486E;
    set.llr_scale  = 16'h0100;
    set.early_stop = 1'b1;
    set.max_iter   = 20;
    return set;
  endfunction

  function void report_line(string what, pbd_slot_info slot, pbd_report_t report);
    tb_info($sformatf("%s tag %0d set %0d mod %0d N %0d P %0d pilots %0d A %0d sent %0.2f dB: outcome %0d iter %0d esn0 %0d freq %0d (%0d) timing %0d (%0d) drift %0d (%0d)",
                      what, slot.user_tag, slot.superframe - 1, slot.modulation, slot.nsym, 32 * (slot.pre + 1),
                      slot.pilots, slot.a_bits, real'(slot.esn0_q8) / 256.0, report.outcome, report.iterations,
                      int'(report.esn0), int'(report.freq), slot.foff_q16, int'(report.timing), slot.tau_q8,
                      int'(report.drift), e.chan.drift_of(slot.index)));
  endfunction

  // --------------------------------------------------------------------------
  // Bounds of freq, timing and drift at sets 0 and 1
  // --------------------------------------------------------------------------

  // Superframe 1 runs coefficient set 0 and superframe 2 set 1. The model
  // checks every measurement of every report against its bound.
  task two_sets_run(string what, int unsigned limit);
    pbd_settings_t sets[int unsigned];
    pbd_err_tests  err = new(t);
    for (int unsigned sf = 1; sf <= 2; sf++) begin
      sets[sf]        = default_settings();
      sets[sf].mf_sel = sf - 1;
    end
    e.port.set_backpressure(80, 4);
    t.bring_up(e, sets[1], 1);
    e.chan.running = 1;
    err.post_superframes(sets);
    e.wait_reports(plan.slots.size(), limit, what);
    repeat (2000) @(posedge e.axil.clk);

    foreach (plan.slots[n]) begin
      pbd_report_t report;
      if (t.report_of(e, plan.slots[n], report)) report_line(what, plan.slots[n], report);
      t.expect_outcome(e, plan.slots[n], OUT_GOOD, what);
    end
    t.pass_or_fail();
  endtask

  task freq_gate_test();
    two_sets_run("freq refinement", 400000);
  endtask

  task timing_bounds_test();
    two_sets_run("timing and drift", 350000);
  endtask

  // --------------------------------------------------------------------------
  // Early stop after the first iteration
  // --------------------------------------------------------------------------

  // Every code of the plan decodes in one iteration of a layered min-sum
  // decoder once all its channel LLRs have the right sign, which the
  // generator checked on the float receiver's decoder
  task early_stop_test();
    e.port.set_backpressure(80, 4);
    t.bring_up(e, reset_settings(), 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), 200000, "early stop");
    repeat (2000) @(posedge e.axil.clk);

    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      pbd_report_t  report;
      if (!t.report_of(e, slot, report)) begin
        tb_error($sformatf("early stop: no report for tag %0d", slot.user_tag));
        continue;
      end
      report_line("early stop", slot, report);
      t.expect_outcome(e, slot, OUT_GOOD, "early stop");
      if (report.iterations != 1 || !report.syndrome_ok) begin
        tb_error($sformatf("early stop: tag %0d (mod %0d N %0d A %0d, Zc %0d) ran %0d iterations with syndrome_ok %0d, expected 1 and 1",
                           slot.user_tag, slot.modulation, slot.nsym, slot.a_bits, report.zc, report.iterations,
                           report.syndrome_ok));
      end
    end
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task run(string name, output bit found);
    found = 1;
    case (name)
      "freq_gate":     freq_gate_test();
      "timing_bounds": timing_bounds_test();
      "early_stop":    early_stop_test();
      default:         found = 0;
    endcase
  endtask
endclass
