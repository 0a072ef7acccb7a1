// ============================================================================
// pbd_tb_tests_acc.svh : measurement accuracy and offset corner tests
// ============================================================================

  // Every burst is sent at 15 dB or more, so the model requires each one to
  // decode and checks its measurements against the accuracy bounds
  task accuracy_run(string what, int unsigned limit);
    pbd_env e = env[0];
    e.port.set_backpressure(80, 4);
    bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), limit, what);
    repeat (2000) @(posedge e.axil.clk);
    if (e.ref_model.outcome_count[OUT_GOOD] != plan.slots.size()) begin
      tb_error($sformatf("%s: %0d of %0d bursts good", what, e.ref_model.outcome_count[OUT_GOOD], plan.slots.size()));
    end
    foreach (e.ref_model.history[n]) begin
      pbd_report_t report = e.ref_model.history[n];
      tb_info($sformatf("%s tag %0d timing %0d freq %0d drift %0d esn0 %0d uw %0d iter %0d", what,
                        report.user_tag, int'(report.timing), int'(report.freq), int'(report.drift),
                        int'(report.esn0), report.uw_errors, report.iterations));
    end
    pass_or_fail();
  endtask

  task drift_test();
    accuracy_run("symbol-rate offset", 500000);
  endtask

  task window_test();
    accuracy_run("timing window edges", 300000);
  endtask

  task corner_offset_test();
    accuracy_run("carrier offset at 2%", 500000);
  endtask

  // Bursts of 1,000 and 4,096 symbols with P = 32 and pilots off, which
  // carry payloads that need the 2,048-byte payload slot
  task phase_test();
    env[0].ctrl.pay_slot = plan.pay_slot;
    accuracy_run("phase across the data without pilots", 950000);
  endtask
