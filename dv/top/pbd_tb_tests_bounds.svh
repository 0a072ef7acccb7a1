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
  // Bounds at every coefficient set from 12 to 33 dB
  // --------------------------------------------------------------------------

  localparam int SWEEP_FIELDS = 4;
  localparam int FIELD_FREQ   = 0;
  localparam int FIELD_TIMING = 1;
  localparam int FIELD_DRIFT  = 2;
  localparam int FIELD_ESN0   = 3;

  // Es/N0 limit of the esn0 bound and rho_i, the same for every set
  localparam int  ESN0_LIMIT_Q8 = 15 * 256;
  localparam real ESN0_FLOOR    = 1000.0;

  string field_name[SWEEP_FIELDS] = '{"freq", "timing", "drift", "esn0"};
  string regime_name[4]           = '{"never", "below", "gray", "refined"};
  real   worst[4][SWEEP_FIELDS];
  int    worst_tag[4][SWEEP_FIELDS];
  real   square_sum[4][SWEEP_FIELDS];
  int    sweep_count[4];
  real   regime_worst[string];
  int    regime_count[string];

  // Refinement regime of freq by the rule of section 4.5: never refined
  // (threshold above 20 dB), below the threshold, between the threshold and
  // the bound level, or with the postamble in the bound
  function string regime_of(pbd_slot_info slot, real rho);
    real preamble = 32.0 * (slot.pre + 1);
    real distance = slot.nsym - preamble / 2.0 - 8.0;
    real gate     = 48.0 * distance * distance / (preamble * preamble * preamble);
    if (gate > 100.0) return "never";
    if (rho < gate) return "below";
    if (rho < 4.0 * gate) return "gray";
    return "refined";
  endfunction

  // Allowed error of one field in its own steps, and the error seen, from
  // the formulas of section 4.5. These figures are printed for the margin
  // summary only, and the reference model judges every report.
  function void sweep_margin(pbd_slot_info slot, pbd_report_t report, int unsigned set, output real limit[SWEEP_FIELDS],
                             output real error[SWEEP_FIELDS]);
    real pi       = 3.14159265358979;
    real rho      = $pow(10.0, slot.esn0_q8 / 2560.0);
    real roll_off = set == 0 ? 0.05 : set == 1 ? 0.1 : set == 2 ? 0.2 : 0.35;
    real xi       = 1.0 / 12.0 + roll_off * roll_off * (0.25 - 2.0 / (pi * pi));
    int  preamble = 32 * (slot.pre + 1);
    int  region   = int'(slot.nsym) - preamble - 16;
    int  first    = int'(slot.nsym) - 16;
    bit  postamble;
    int  drift;
    real count;
    real mean;
    real spread;
    real freq_spread;
    real known;
    real low;
    real got;

    // preamble and postamble spread, and the preamble alone for freq
    postamble = regime_of(slot, rho) == "refined";
    count     = preamble + 16;
    mean      = ((preamble - 1) * preamble / 2.0 + (first + first + 15) * 8.0) / count;
    spread    = 0.0;
    for (int k = 0; k < preamble; k++) spread += (k - mean) * (k - mean);
    for (int k = first; k < int'(slot.nsym); k++) spread += (k - mean) * (k - mean);
    freq_spread = postamble ? spread : preamble * (preamble * preamble - 1.0) / 12.0;

    limit[FIELD_FREQ]   = 5.0 * 65536.0 / $sqrt(8.0 * pi * pi * rho * freq_spread) + 1.0;
    limit[FIELD_TIMING] = 5.0 * 256.0 * $sqrt((1.0 / count + mean * mean / spread) / (8.0 * pi * pi * xi * rho)) + 1.0;
    limit[FIELD_DRIFT]  = 5.0 * 4194304.0 / $sqrt(8.0 * pi * pi * xi * rho * spread) + 1.0;
    known               = count + (slot.pilots != 0 ? 4 * (region / 64) : 0);
    limit[FIELD_ESN0]   = 5.0 * 256.0 * 10.0 / $ln(10.0) * $sqrt((1.0 + 2.0 / rho) / known) + 1.0;

    drift = e.chan.drift_of(slot.index);
    if (drift > 511) drift = 511;
    if (drift < -511) drift = -511;
    error[FIELD_FREQ]   = int'(report.freq) - slot.foff_q16;
    error[FIELD_TIMING] = int'(report.timing) - slot.tau_q8;
    error[FIELD_DRIFT]  = int'(report.drift) - drift;

    // Above 15 dB the report may fall to the Es/N0 seen through the
    // interpolation error of 30 dB, and only a report below that counts
    got               = int'(report.esn0);
    error[FIELD_ESN0] = got - slot.esn0_q8;
    if (slot.esn0_q8 > ESN0_LIMIT_Q8 && error[FIELD_ESN0] < 0.0) begin
      low               = 2560.0 * $log10(rho * ESN0_FLOOR / (rho + ESN0_FLOOR));
      error[FIELD_ESN0] = 0.0;
      if (got < low) error[FIELD_ESN0] = got - low;
    end
  endfunction

  // Error over allowed error of each field, and the worst of each set and regime
  function void sweep_line(pbd_slot_info slot, pbd_report_t report, int unsigned set);
    real   limit[SWEEP_FIELDS];
    real   error[SWEEP_FIELDS];
    real   ratio[SWEEP_FIELDS];
    string regime = regime_of(slot, $pow(10.0, slot.esn0_q8 / 2560.0));
    string fields = "";

    sweep_margin(slot, report, set, limit, error);
    for (int f = 0; f < SWEEP_FIELDS; f++) begin
      ratio[f] = (error[f] < 0.0 ? -error[f] : error[f]) / limit[f];
      fields   = {fields, $sformatf(" %s %0.0f/%0.1f", field_name[f], error[f], limit[f])};
      if (ratio[f] > worst[set][f]) begin
        worst[set][f]     = ratio[f];
        worst_tag[set][f] = slot.user_tag;
      end

      // Five deviations plus one step make the bound, so the rounding of the
      // report and of the value sent counts in this figure
      if (f != FIELD_ESN0) square_sum[set][f] += $pow(5.0 * error[f] / (limit[f] - 1.0), 2.0);
    end
    sweep_count[set]++;

    if (!regime_count.exists(regime)) begin
      regime_count[regime] = 0;
      regime_worst[regime] = 0.0;
    end
    regime_count[regime]++;
    if (ratio[FIELD_FREQ] > regime_worst[regime]) regime_worst[regime] = ratio[FIELD_FREQ];

    tb_info($sformatf("sweep tag %0d set %0d mod %0d N %0d P %0d pilots %0d A %0d %0.2f dB tau %0d foff %0d drift %0d %s outcome %0d: esn0 %0d timing %0d freq %0d drift %0d, error/allowed%s",
                      slot.user_tag, set, slot.modulation, slot.nsym, 32 * (slot.pre + 1), slot.pilots,
                      slot.a_bits, real'(slot.esn0_q8) / 256.0, slot.tau_q8, slot.foff_q16,
                      e.chan.drift_of(slot.index), regime, report.outcome, int'(report.esn0),
                      int'(report.timing), int'(report.freq), int'(report.drift), fields));
  endfunction

  // Superframe s + 1 runs coefficient set s. Decoding is not judged, so a
  // burst may end GOOD or BAD, but every burst must be decoded with esn0_valid
  // set, because the bounds apply only to such reports. The model checks every
  // measurement of every report against its bound.
  task bounds_sweep_test();
    pbd_settings_t sets[int unsigned];
    pbd_err_tests  err = new(t);
    int unsigned   good;
    int unsigned   limit;

    for (int unsigned sf = 1; sf <= 4; sf++) begin
      sets[sf]        = default_settings();
      sets[sf].mf_sel = sf - 1;
    end
    error_limit                  = plan.slots.size() * 6 + 20;
    e.ref_model.good_min_esn0_q8 = 32767;
    limit                        = 6 * plan.samples.size() + 200000;

    // A set's group fills the slot queue, so the next commit can wait for
    // most of the group to pass
    e.port.set_backpressure(80, 4);
    t.bring_up(e, sets[1], 1);
    e.chan.running = 1;
    foreach (sets[sf]) begin
      if (sf != 1) begin
        err.wait_not_pending(limit);
        e.ctrl.write_settings(sets[sf]);
        e.ctrl.commit(sf);
      end
      t.post_group(e, sf);
      e.ctrl.doorbell();
    end
    e.wait_reports(plan.slots.size(), limit, "bounds sweep");
    repeat (2000) @(posedge e.axil.clk);

    good = 0;
    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      pbd_report_t  report;
      if (!t.report_of(e, slot, report)) begin
        tb_error($sformatf("bounds sweep: no report for tag %0d", slot.user_tag));
        continue;
      end
      if (!(report.outcome inside {OUT_GOOD, OUT_BAD}) || report.reason != RSN_NONE || !report.esn0_valid) begin
        tb_error($sformatf("bounds sweep: tag %0d outcome %0d reason %0d esn0_valid %0d, expected a decode with esn0_valid",
                           slot.user_tag, report.outcome, report.reason, report.esn0_valid));
        continue;
      end
      if (report.outcome == OUT_GOOD) good++;
      sweep_line(slot, report, slot.superframe - 1);
    end

    tb_info($sformatf("bounds sweep: %0d of %0d bursts GOOD", good, plan.slots.size()));
    for (int set = 0; set < 4; set++) begin
      for (int f = 0; f < SWEEP_FIELDS; f++) begin
        tb_info($sformatf("bounds sweep: set %0d %s largest error %0.2f of its bound (tag %0d), RMS %0.2f deviations",
                          set, field_name[f], worst[set][f], worst_tag[set][f],
                          f == FIELD_ESN0 || sweep_count[set] == 0 ? 0.0 : $sqrt(square_sum[set][f] / sweep_count[set])));
      end
    end
    foreach (regime_name[r]) begin
      if (regime_count.exists(regime_name[r])) begin
        tb_info($sformatf("bounds sweep: freq regime %s, %0d bursts, largest error %0.2f of its bound", regime_name[r],
                          regime_count[regime_name[r]], regime_worst[regime_name[r]]));
      end else tb_info($sformatf("bounds sweep: freq regime %s, no burst", regime_name[r]));
    end
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Postamble refinement at P = 96
  // --------------------------------------------------------------------------

  // Threshold 48 D^2 / P^3 of the refinement rule in dB
  function real threshold_db(pbd_slot_info slot);
    real preamble = 32.0 * (slot.pre + 1);
    real distance = slot.nsym - preamble / 2.0 - 8.0;
    return 10.0 * $log10(48.0 * distance * distance / (preamble * preamble * preamble));
  endfunction

  // Superframe s + 1 runs coefficient set s for s of 0 to 2. Every burst must
  // lie where the bound of freq counts the postamble, and each field is held
  // to its bound of section 4.5 here as well as by the model, so that a miss
  // is named with the value sent and the bound.
  task freq_p96_test();
    pbd_settings_t sets[int unsigned];
    pbd_err_tests  err = new(t);
    int unsigned   seed;
    int unsigned   beyond;
    int unsigned   limit;

    if (!$value$plusargs("plan_seed=%d", seed)) tb_fail("freq at P = 96: +plan_seed missing");
    for (int unsigned sf = 1; sf <= 3; sf++) begin
      sets[sf]        = default_settings();
      sets[sf].mf_sel = sf - 1;
    end
    error_limit = plan.slots.size() * 8 + 20;
    limit       = 6 * plan.samples.size() + 200000;

    e.port.set_backpressure(80, 4);
    t.bring_up(e, sets[1], 1);
    e.chan.running = 1;
    err.post_superframes(sets);
    e.wait_reports(plan.slots.size(), limit, "freq at P = 96");
    repeat (2000) @(posedge e.axil.clk);

    beyond = 0;
    foreach (plan.slots[n]) begin
      pbd_slot_info slot = plan.slots[n];
      pbd_report_t  report;
      real          allowed[SWEEP_FIELDS];
      real          error[SWEEP_FIELDS];
      int unsigned  set = slot.superframe - 1;
      bit           miss  = 0;

      if (32 * (slot.pre + 1) != 96 || slot.pilots == 0 ||
          regime_of(slot, $pow(10.0, slot.esn0_q8 / 2560.0)) != "refined") begin
        tb_error($sformatf("freq at P = 96: tag %0d (N %0d P %0d pilots %0d %0.2f dB) lies outside the plan of the test",
                           slot.user_tag, slot.nsym, 32 * (slot.pre + 1), slot.pilots,
                           real'(slot.esn0_q8) / 256.0));
      end
      if (!t.report_of(e, slot, report)) begin
        tb_error($sformatf("freq at P = 96: no report for tag %0d", slot.user_tag));
        continue;
      end
      report_line("freq at P = 96", slot, report);
      t.expect_outcome(e, slot, OUT_GOOD, "freq at P = 96");
      if (!report.esn0_valid) begin
        tb_error($sformatf("freq at P = 96: tag %0d reported without esn0_valid, so no bound applies", slot.user_tag));
        continue;
      end

      sweep_margin(slot, report, set, allowed, error);
      for (int f = 0; f < SWEEP_FIELDS; f++) begin
        if ((error[f] < 0.0 ? -error[f] : error[f]) > allowed[f]) begin
          tb_error($sformatf("freq at P = 96: seed %0d tag %0d (set %0d mod %0d N %0d A %0d %0.2f dB, threshold %0.2f dB): %s off by %0.0f where %0.2f is allowed",
                             seed, slot.user_tag, set, slot.modulation, slot.nsym, slot.a_bits,
                             real'(slot.esn0_q8) / 256.0, threshold_db(slot), field_name[f], error[f], allowed[f]));
          if (f == FIELD_FREQ) miss = 1;
        end
      end
      if (miss) begin
        beyond++;
        tb_info($sformatf("freq at P = 96: seed %0d tag %0d freq expected %0d, got %0d, bound %0.2f",
                          seed, slot.user_tag, slot.foff_q16, int'(report.freq), allowed[FIELD_FREQ]));
      end
    end
    tb_info($sformatf("freq at P = 96: %0d of %0d bursts beyond the freq bound", beyond, plan.slots.size()));
    t.pass_or_fail();
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task run(string name, output bit found);
    found = 1;
    case (name)
      "freq_gate":     freq_gate_test();
      "freq_p96":      freq_p96_test();
      "timing_bounds": timing_bounds_test();
      "early_stop":    early_stop_test();
      "bounds_sweep":  bounds_sweep_test();
      default:         found = 0;
    endcase
  endtask
endclass
