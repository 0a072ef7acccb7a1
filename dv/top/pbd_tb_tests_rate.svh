// ============================================================================
// pbd_tb_tests_rate.svh : entries on both sides of the rate cap
// ============================================================================

class pbd_rate_tests;
  pbd_tests     t;
  pbd_env       e;
  pbd_plan_file plan;

  function new(pbd_tests t);
    this.t    = t;
    this.e    = t.env[0];
    this.plan = t.plan;
  endfunction

  task start_and_post();
    e.port.set_backpressure(80, 4);
    e.ref_model.check_arrival = 1;
    t.bring_up(e, default_settings(), 1);
    e.chan.running = 1;
    foreach (plan.slots[n]) e.post_slot(plan.slots[n]);
    e.ctrl.doorbell();
    e.wait_reports(plan.slots.size(), 200000, "entries around the rate cap");
  endtask

  function string code_text(pbd_slot_info slot);
    code_par_t par = derive_code(slot.descriptor(0), plan.pay_slot);
    return $sformatf("mod %0d N %0d P %0d pilots %0d A %0d: K' %0d E_0 %0d", slot.modulation, slot.nsym,
                     32 * (slot.pre + 1), slot.pilots, slot.a_bits, par.kprime, par.e);
  endfunction

  // --------------------------------------------------------------------------
  // One symbol either side of the cap
  // --------------------------------------------------------------------------

  // Each group holds one code in the shortest burst that the cap allows and
  // in a burst one symbol shorter, which passes every other rule. The model
  // derives the code parameters and checks the reject reason, the fields of
  // the refused entry, the ring order and the payload of the decoded one.
  task rate_cap_test();
    int unsigned refused = 0;
    start_and_post();
    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      code_par_t    par  = derive_code(slot.descriptor(0), plan.pay_slot);
      pbd_report_t  report;
      if (!t.report_of(e, slot, report)) begin
        tb_error($sformatf("no report for tag %0d", slot.user_tag));
        continue;
      end
      tb_info($sformatf("tag %0d (%s, Zc %0d): outcome %0d reason %0d ring index %0d", slot.user_tag,
                        code_text(slot), report.zc, report.outcome, report.reason, report.ring_index));
      if (par.supported) begin
        t.expect_outcome(e, slot, OUT_GOOD, "entry at the rate cap");
      end else begin
        refused++;
        if (report.outcome != OUT_REJECTED || report.reason != RSN_UNSUPPORTED) begin
          tb_error($sformatf("tag %0d one symbol short of the cap (%s): outcome %0d reason %0d, expected REJECTED and UNSUPPORTED",
                             slot.user_tag, code_text(slot), report.outcome, report.reason));
        end
      end
    end
    if (refused != plan.slots.size() / 2) begin
      tb_error($sformatf("%0d of %0d entries refused by the model, the plan holds pairs", refused, plan.slots.size()));
    end
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Highest accepted rates at the smallest lifting sizes
  // --------------------------------------------------------------------------

  task rate_cap_decode_test();
    start_and_post();
    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      pbd_report_t  report;
      if (t.report_of(e, slot, report)) begin
        tb_info($sformatf("tag %0d (%s, Zc %0d): outcome %0d after %0d iterations", slot.user_tag, code_text(slot),
                          report.zc, report.outcome, report.iterations));
      end
      t.expect_outcome(e, slot, OUT_GOOD, "code at the rate cap");
    end
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task run(string name, output bit found);
    found = 1;
    case (name)
      "rate_cap":        rate_cap_test();
      "rate_cap_decode": rate_cap_decode_test();
      default:           found = 0;
    endcase
  endtask
endclass
