// ============================================================================
// tb_estim.sv : pbd_estim unit testbench
// ============================================================================

module tb_estim;
  import pbd_pkg::*;

  localparam int unsigned MAX_SLOTS = 1024;
  localparam int unsigned GROUPS    = 20;
  localparam int unsigned WATCHDOG  = 20_000_000;
  localparam int unsigned DEPTH     = 4_194_304;
  localparam pbd_cnt_t    BASE      = 48'hFFFF_FFFF_8000;

  localparam int F_GAP   = 2;
  localparam int F_DROP  = 8;
  localparam int F_FLUSH = 16;
  localparam int F_SKIP  = 32;

  localparam int END_SYMBOLS  = 64;
  localparam int ESTIM_BUDGET = 1500;

  // P = 32 bursts that only the efficiency check reads, and the RMS frequency
  // error allowed against the floating-point receiver on the same bursts
  localparam int  EFFICIENCY_GROUP = GROUPS + 1;
  localparam real EFFICIENCY_RATIO = 1.1;

  // High Es/N0 bursts checked one by one against the bounds of freq, timing
  // and drift, with +BOUNDS, and bursts at the threshold of the refinement
  // rule, checked the same way
  localparam int BOUNDS_GROUP = 40;
  localparam int GATE_GROUP   = 41;

  // Refinement rule codes of the generator
  localparam int RULE_REFINE   = 1;
  localparam int RULE_PREAMBLE = 2;

  // The gate decision may differ from the model's where the model's
  // preamble Es/N0 lies within this many dB of the threshold. The RTL and
  // the model differ by at most 0.08 dB below 22 dB on the bursts of
  // estim_accuracy.
  localparam real GATE_TOLERANCE = 0.25;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test and sample server
  // ==========================================================================

  pbd_shadow_t [1:0] bank;
  pbd_flush_t        flush;
  pbd_drop_t         drop;
  logic              ctx_in_valid;
  logic              ctx_in_ready;
  pbd_ctx_t          ctx_in;
  logic              rd_req_valid;
  logic              rd_req_ready;
  pbd_rd_req_t       rd_req;
  logic              rd_cancel;
  logic              fs_valid;
  logic              fs_ready;
  pbd_fs_beat_t      fs;
  logic              ctx_out_valid;
  logic              ctx_out_ready;
  pbd_ctx_t          ctx_out;
  logic              sym_valid;
  logic              sym_ready;
  pbd_sym_beat_t     sym;
  pbd_protect_t      protect;
  pbd_stage_stat_t   stat;
  logic              flush_wait;
  // +hold=1: the next stage takes nothing from the flush start until after
  // the flush has ended, as behind a held pbd_out
  int                hold;
  bit                hold_q = 1'b0;
  int                held_busy_ends = 0;

  pbd_estim u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .bank_i         (bank),
    .flush_i        (flush),
    .drop_i         (drop),
    .ctx_valid_i    (ctx_in_valid),
    .ctx_ready_o    (ctx_in_ready),
    .ctx_i          (ctx_in),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready),
    .rd_req_o       (rd_req),
    .rd_cancel_o    (rd_cancel),
    .wr_cnt_i       ('0),
    .wr_cnt_valid_i (1'b0),
    .fs_valid_i     (fs_valid),
    .fs_ready_o     (fs_ready),
    .fs_i           (fs),
    .ctx_valid_o    (ctx_out_valid),
    .ctx_ready_i    (ctx_out_ready),
    .ctx_o          (ctx_out),
    .sym_valid_o    (sym_valid),
    .sym_ready_i    (sym_ready),
    .sym_o          (sym),
    .protect_o      (protect),
    .stat_o         (stat),
    .flush_wait_o   (flush_wait)
  );

  tb_fs_server #(
    .DEPTH(DEPTH)
  ) u_server (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .req_valid_i (rd_req_valid),
    .req_ready_o (rd_req_ready),
    .req_i       (rd_req),
    .cancel_i    (rd_cancel),
    .fs_valid_o  (fs_valid),
    .fs_ready_i  (fs_ready),
    .fs_o        (fs)
  );

  // ==========================================================================
  // Rotation unit out of reset
  // ==========================================================================

  // Inside pbd_estim the solver clear is asserted on the first edge after
  // reset and hides the reset state of pbd_estim_rot. This second copy has
  // clear and start tied low and must stay idle after its own reset.
  localparam int unsigned ROT_SEGS = MAX_PREAMBLE / SEGMENT_LEN;

  logic                    rot_item_valid;
  logic signed [     15:0] rot_item_x;
  logic signed [     15:0] rot_item_y;
  logic        [     15:0] rot_item_angle;
  logic                    rot_done;
  logic signed [     20:0] rot_corr_re   [3];
  logic signed [     20:0] rot_corr_im   [3];
  logic signed [     20:0] rot_sum_re;
  logic signed [     20:0] rot_sum_im;
  logic signed [     15:0] rot_si        [ROT_SEGS];

  assign rot_si = '{default: '0};

  pbd_estim_rot u_rot_idle (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .clear_i        (1'b0),
    .start_i        (1'b0),
    .second_i       (1'b0),
    .gate_i         (1'b0),
    .freq_i         ('0),
    .segs_i         (4'(ROT_SEGS - 1)),
    .seg_re_i       ('0),
    .seg_im_i       ('0),
    .shift_i        ('0),
    .si_re_i        (rot_si),
    .si_im_i        (rot_si),
    .block_re_i     ('0),
    .block_im_i     ('0),
    .block_shift_i  ('0),
    .item_valid_o   (rot_item_valid),
    .item_x_o       (rot_item_x),
    .item_y_o       (rot_item_y),
    .item_angle_o   (rot_item_angle),
    .result_valid_i (1'b0),
    .result_x_i     ('0),
    .result_y_i     ('0),
    .done_o         (rot_done),
    .corr_re_o      (rot_corr_re),
    .corr_im_o      (rot_corr_im),
    .sum_re_o       (rot_sum_re),
    .sum_im_o       (rot_sum_im)
  );

  logic rot_reported = 1'b0;

  always @(posedge clk) begin
    if (rst_n && (rot_item_valid || rot_done) && !rot_reported) begin
      fail($sformatf("rotation unit never started issues an item at %0t", $time));
      rot_reported <= 1'b1;
    end
  end

  // ==========================================================================
  // Slot table
  // ==========================================================================

  int     slots;
  longint start [MAX_SLOTS];
  int     pre [MAX_SLOTS], nsym [MAX_SLOTS], flags [MAX_SLOTS], group [MAX_SLOTS];
  int     esn0 [MAX_SLOTS], refined [MAX_SLOTS];
  int     det_tim [MAX_SLOTS], det_freq [MAX_SLOTS], det_dec [MAX_SLOTS];
  int     true_tim [MAX_SLOTS], true_freq [MAX_SLOTS], true_phase [MAX_SLOTS];
  int     mod_tim [MAX_SLOTS], mod_freq [MAX_SLOTS], mod_phase [MAX_SLOTS];
  int     true_drift [MAX_SLOTS], mod_drift [MAX_SLOTS], mod_end [MAX_SLOTS];
  int     drift_bound [MAX_SLOTS], recv_freq [MAX_SLOTS];
  int     coef_set [MAX_SLOTS];
  real    exact_tim [MAX_SLOTS], exact_drift [MAX_SLOTS];
  real    bound_tim [MAX_SLOTS], bound_freq [MAX_SLOTS], exact_freq [MAX_SLOTS];
  int     rule [MAX_SLOTS];
  int     other_freq [MAX_SLOTS], other_phase [MAX_SLOTS];
  real    margin [MAX_SLOTS];
  string  symbols [MAX_SLOTS];
  int     errors;
  longint cycle;

  int ctx_seen;

  // Sequence numbers are 8 bits wide, so a slot is found as the one nearest
  // the next context expected at the output
  function automatic int slot_of(logic [7:0] seq);
    return ctx_seen + int'(signed'(8'(seq - 8'(ctx_seen + 100))));
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED: %s", msg);
    errors++;
  endtask

  function automatic int wrap16(int x);
    int y;
    y = x % 65536;
    if (y >= 32768) y -= 65536;
    if (y < -32768) y += 65536;
    return y;
  endfunction

  initial begin
    int    fd;
    int    n;
    string dir;
    if (!$value$plusargs("GEN=%s", dir)) begin
      dir = ".";
    end
    $readmemh({dir, "/samples.hex"}, u_server.samples);
    fd = $fopen({dir, "/slots.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/slots.txt", dir);
      $fatal(1);
    end
    slots = 0;
    while (!$feof(fd)) begin
      n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %f %f %d %f %f %f %d %d %d %f\n",
                  start[slots], pre[slots], nsym[slots], flags[slots], group[slots],
                  esn0[slots], det_tim[slots], det_freq[slots], det_dec[slots],
                  true_tim[slots], true_freq[slots], true_phase[slots], mod_tim[slots],
                  mod_freq[slots], mod_phase[slots], refined[slots], true_drift[slots],
                  mod_drift[slots], mod_end[slots], drift_bound[slots], coef_set[slots],
                  exact_tim[slots], exact_drift[slots], recv_freq[slots], bound_tim[slots],
                  bound_freq[slots], exact_freq[slots], rule[slots], other_freq[slots],
                  other_phase[slots], margin[slots]);
      if (n == 31) begin
        slots++;
      end else if (n > 0) begin
        $display("TEST FAILED: unparsed slot line %0d", slots);
        $fatal(1);
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/symbols.txt"}, "r");
    for (int s = 0; s < slots; s++) begin
      n = $fgets(symbols[s], fd);
    end
    $fclose(fd);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  longint pre_last_cycle [MAX_SLOTS];
  longint pre_end_cycle  [MAX_SLOTS];
  longint est_cycle      [MAX_SLOTS];
  longint first_last_cycle;
  longint preamble_max;
  int     uw_reads;
  longint ctx_cycle      [MAX_SLOTS];
  longint first_sym      [MAX_SLOTS];
  longint last_sym       [MAX_SLOTS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (fs_valid && fs_ready && fs.last && fs.tag == rd_req.tag && !fs.tag.pass) begin
      pre_last_cycle[slot_of(u_dut.ctx_q.seq)] <= cycle;
      first_last_cycle <= cycle;
      if (fs.tag.req != 2'd2) begin
        pre_end_cycle[slot_of(u_dut.ctx_q.seq)] <= cycle;
      end
    end
    // Preamble estimate, from the last preamble sample to the unique-word read
    if (rd_req_valid && rd_req_ready && rd_req.tag.req == 2'd2) begin
      uw_reads++;
      if (cycle - first_last_cycle > preamble_max) begin
        preamble_max <= cycle - first_last_cycle;
      end
    end
  end

  initial begin
    cycle        = 0;
    uw_reads     = 0;
    preamble_max = 0;
    errors       = 0;
    flush        = '0;
    drop         = '0;
    ctx_in_valid = 1'b0;
    ctx_in       = '0;
    bank         = '0;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    u_server.base = BASE;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    for (int s = 0; s < slots; s++) begin
      pbd_ctx_t ctx;
      if ((flags[s] & F_GAP) != 0) begin
        u_server.gap_cnt = BASE + pbd_cnt_t'(start[s] + 2 * nsym[s] - 100);
      end
      ctx                 = '0;
      ctx.seq             = 8'(s + 100);
      ctx.epoch           = 1'(s % 2);
      ctx.desc.start      = BASE + pbd_cnt_t'(start[s]);
      ctx.desc.nsym       = NSYM_W'(nsym[s]);
      ctx.desc.pre        = pbd_pre_e'(pre[s]);
      ctx.desc.modulation = MOD_QPSK;
      ctx.det.decision    = pbd_decision_e'(det_dec[s]);
      ctx.det.timing      = 6'(det_tim[s]);
      ctx.det.freq        = 16'(det_freq[s]);
      if ((flags[s] & F_SKIP) != 0) begin
        ctx.reason = RSN_NOT_DETECTED;
      end
      @(negedge clk);
      bank[ctx.epoch].mf_sel = 2'(coef_set[s]);
      ctx_in       = ctx;
      ctx_in_valid = 1'b1;
      do @(posedge clk); while (!ctx_in_ready);
      @(negedge clk);
      ctx_in_valid = 1'b0;
      if ((flags[s] & F_DROP) != 0) begin
        do @(posedge clk); while (!(rd_req_valid && rd_req_ready));
        repeat (60) @(posedge clk);
        @(negedge clk);
        drop = '{valid: 1'b1, seq: ctx.seq, reason: RSN_OVERFLOW};
        @(negedge clk);
        drop = '0;
      end
      if ((flags[s] & F_FLUSH) != 0) begin
        do @(posedge clk); while (!(sym_valid && sym_ready && sym.index == 13'd100));
        @(negedge clk);
        flush = '{start: 1'b1, active: 1'b1};
        hold_q = (hold != 0);
        @(negedge clk);
        flush.start = 1'b0;
        if (hold == 0) begin
          repeat (50) @(negedge clk);
        end else begin
          // The flush ends once the stage has been idle, or busy only with
          // flushed or finished items for the held next stage, for 16 cycles
          int idle_run, waited;
          idle_run = 0;
          waited   = 0;
          while (idle_run < 16) begin
            @(negedge clk);
            idle_run = (stat.busy && !flush_wait) ? 0 : idle_run + 1;
            waited++;
            if (waited == 5000) begin
              fail($sformatf("slot %0d: not idle 5000 cycles into the held flush", s));
              break;
            end
          end
          if (stat.busy) held_busy_ends++;
        end
        flush.active = 1'b0;
        if (hold != 0) begin
          repeat (50) @(negedge clk);
          hold_q = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  int     sym_slot;
  int     sym_count;
  int     sym_errors;
  int     sym_hash;
  int     open_slot;
  real    evm_acc;
  real    end_power;
  real    end_cross_re;
  real    end_cross_im;
  real    sq_drift [GROUPS + 1], msq_drift [GROUPS + 1];
  real    sq_tim [GROUPS + 1], sq_freq [GROUPS + 1], sq_phase [GROUPS + 1];
  real    msq_tim [GROUPS + 1], msq_freq [GROUPS + 1], msq_phase [GROUPS + 1];
  int     group_n [GROUPS + 1];
  int     freq_diff_sum;
  real    efficiency_sq;
  real    efficiency_model_sq;
  int     efficiency_n;
  longint estim_max;
  longint latency_max [4];
  int     latency_n [4];
  real    stream_max;
  int     timing_diff_sum;
  int     diff_count;
  logic   expect_stream [MAX_SLOTS];

  // Errors against the truth per preamble length (index P / 32 - 1), and
  // the summed Cramer-Rao variances of the bursts, in report steps squared
  localparam int unsigned QUANTITIES = 3;
  localparam real PI = 3.14159265358979;
  real    bias_sum [4][QUANTITIES];
  real    bias_sq [4][QUANTITIES];
  real    bias_var [4][QUANTITIES];
  int     bias_n [4];

  function automatic real rolloff(int set);
    return (set == 3) ? 0.35 : (set == 2) ? 0.2 : (set == 1) ? 0.1 : 0.05;
  endfunction

  // Count, mean index and spread of the known symbols: the preamble, and
  // the postamble when it is used
  task automatic known_spread(int preamble, int symbols, bit postamble, output real count,
                              output real mean, output real spread);
    real mean_pre;
    real mean_post;
    real spread_pre;
    real spread_post;
    mean_pre    = (preamble - 1) / 2.0;
    spread_pre  = preamble * (real'(preamble) * preamble - 1.0) / 12.0;
    mean_post   = symbols - UW_LEN + (UW_LEN - 1) / 2.0;
    spread_post = UW_LEN * (real'(UW_LEN) * UW_LEN - 1.0) / 12.0;
    if (!postamble) begin
      count  = preamble;
      mean   = mean_pre;
      spread = spread_pre;
    end else begin
      count  = preamble + UW_LEN;
      mean   = (preamble * mean_pre + UW_LEN * mean_post) / count;
      spread = spread_pre + spread_post + preamble * (mean_pre - mean) * (mean_pre - mean)
               + UW_LEN * (mean_post - mean) * (mean_post - mean);
    end
  endtask

  // ==========================================================================
  // Accuracy campaign
  // ==========================================================================

  // Groups past GROUPS + 1 hold the campaign bursts, three rows per roll-off.
  // Each error is taken against the unrounded value sent and divided by the
  // standard deviation behind the bound of its burst, with the variance of
  // the report rounding (one step squared over 12) added. A group fails when
  // the RMS of these ratios exceeds RATIO_MARGIN, or when a burst exceeds its
  // bound of five Cramer-Rao deviations plus one step.
  localparam int  CAMPAIGN_ROWS   = 3;
  localparam int  CAMPAIGN_GROUPS = 4 * CAMPAIGN_ROWS;
  localparam real RATIO_MARGIN    = 1.25;

  int  camp_n      [CAMPAIGN_GROUPS];
  real camp_tim    [CAMPAIGN_GROUPS];
  real camp_drift  [CAMPAIGN_GROUPS];
  real camp_mtim   [CAMPAIGN_GROUPS];
  real camp_mdrift [CAMPAIGN_GROUPS];
  real camp_sigt   [CAMPAIGN_GROUPS];
  real camp_sigd   [CAMPAIGN_GROUPS];
  int  camp_tmiss  [CAMPAIGN_GROUPS];
  int  camp_dmiss  [CAMPAIGN_GROUPS];
  int  camp_slot   [CAMPAIGN_GROUPS];

  task automatic campaign_add(int s);
    int  g;
    real rho;
    real xi;
    real count;
    real mean;
    real spread;
    real sigma_t;
    real sigma_d;
    real eff_t;
    real eff_d;
    real e_t;
    real e_d;
    g      = group[s] - GROUPS - 2;
    rho    = $pow(10.0, esn0[s] / 10.0);
    xi     = 1.0 / 12.0 + rolloff(coef_set[s]) * rolloff(coef_set[s]) * (0.25 - 2.0 / (PI * PI));
    known_spread(32 * (pre[s] + 1), nsym[s], 1'b1, count, mean, spread);
    sigma_t = 256.0 * $sqrt((1.0 / count + mean * mean / spread) / (8.0 * PI * PI * xi * rho));
    sigma_d = 4194304.0 * $sqrt(1.0 / (8.0 * PI * PI * xi * rho * spread));
    eff_t   = sigma_t * sigma_t + 1.0 / 12.0;
    eff_d   = sigma_d * sigma_d + 1.0 / 12.0;

    e_t = real'(int'(shortint'(ctx_out.est.timing))) - exact_tim[s];
    e_d = real'(int'(shortint'(ctx_out.est.drift))) - exact_drift[s];
    camp_n[g]++;
    camp_slot[g] = s;
    camp_tim[g] += e_t * e_t / eff_t;
    camp_drift[g] += e_d * e_d / eff_d;
    camp_sigt[g] += sigma_t * sigma_t;
    camp_sigd[g] += sigma_d * sigma_d;
    if (e_t > 5.0 * sigma_t + 1.0 || -e_t > 5.0 * sigma_t + 1.0) begin
      camp_tmiss[g]++;
    end
    if (e_d > 5.0 * sigma_d + 1.0 || -e_d > 5.0 * sigma_d + 1.0) begin
      camp_dmiss[g]++;
    end
    if ($test$plusargs("VERBOSE")) begin
      $display("slot %0d: set %0d timing %0d/%0d/%.2f drift %0d/%0d/%.2f, deviations %.2f and %.1f",
               s, coef_set[s], int'(shortint'(ctx_out.est.timing)), mod_tim[s], exact_tim[s],
               int'(shortint'(ctx_out.est.drift)), mod_drift[s], exact_drift[s], sigma_t, sigma_d);
    end

    e_t = real'(mod_tim[s]) - exact_tim[s];
    e_d = real'(mod_drift[s]) - exact_drift[s];
    camp_mtim[g] += e_t * e_t / eff_t;
    camp_mdrift[g] += e_d * e_d / eff_d;
  endtask

  task automatic campaign_report();
    for (int g = 0; g < CAMPAIGN_GROUPS; g++) begin
      int  s;
      real rt;
      real rd;
      if (camp_n[g] == 0) begin
        fail($sformatf("no bursts in campaign group %0d", g));
        continue;
      end
      s  = camp_slot[g];
      rt = $sqrt(camp_tim[g] / camp_n[g]);
      rd = $sqrt(camp_drift[g] / camp_n[g]);
      $display("roll-off %4.2f %0d dB P=%0d N=%0d n=%0d: timing rms/sigma %5.2f (model %5.2f, sigma %5.2f/256) drift rms/sigma %5.2f (model %5.2f, sigma %6.1f) beyond bound %0d and %0d",
               rolloff(coef_set[s]), esn0[s], 32 * (pre[s] + 1), nsym[s], camp_n[g], rt,
               $sqrt(camp_mtim[g] / camp_n[g]), $sqrt(camp_sigt[g] / camp_n[g]), rd,
               $sqrt(camp_mdrift[g] / camp_n[g]), $sqrt(camp_sigd[g] / camp_n[g]),
               camp_tmiss[g], camp_dmiss[g]);
      if (rt > RATIO_MARGIN || rd > RATIO_MARGIN) begin
        fail($sformatf("roll-off %4.2f %0d dB P=%0d N=%0d: rms over %4.2f deviations", rolloff(coef_set[s]),
                       esn0[s], 32 * (pre[s] + 1), nsym[s], RATIO_MARGIN));
      end
      if (camp_tmiss[g] + camp_dmiss[g] > 0) begin
        fail($sformatf("roll-off %4.2f %0d dB P=%0d N=%0d: %0d timing and %0d drift reports beyond the bound",
                       rolloff(coef_set[s]), esn0[s], 32 * (pre[s] + 1), nsym[s], camp_tmiss[g],
                       camp_dmiss[g]));
      end
    end
  endtask

  // ==========================================================================
  // Refinement rule
  // ==========================================================================

  // The decision of the postamble gate is read inside the design, because
  // the ports show it only through freq. Section 4.5 gives the postamble to
  // every burst whose freq bound counts it, at least 6 dB above the
  // threshold, and to none whose threshold lies above 20 dB. Close to the
  // threshold the decision may differ from the model's, and the model's
  // estimates of the branch the design took are then used. The preamble
  // Es/N0 of the gate is printed for the bound and threshold bursts.
  int rule_refine_n;
  int rule_preamble_n;
  int rule_miss;
  int model_near;

  task automatic rule_check(int s);
    bit  used;
    real ratio;
    used  = u_dut.u_solve.refine;
    ratio = real'(u_dut.u_solve.u_uw.ratio_q) / 65536.0;
    if (used != (refined[s] != 0)) begin
      if (margin[s] > GATE_TOLERANCE || margin[s] < -GATE_TOLERANCE) begin
        fail($sformatf("slot %0d: gate decision %0b against the model's %0d, %.3f dB from the threshold",
                       s, used, refined[s], margin[s]));
      end else begin
        model_near++;
        $display("slot %0d: gate decision %0b against the model's %0d, %.3f dB from the threshold, model taken on the other branch",
                 s, used, refined[s], margin[s]);
      end
      mod_freq[s]  = other_freq[s];
      mod_phase[s] = other_phase[s];
      refined[s]   = int'(used);
    end
    if (group[s] == BOUNDS_GROUP || group[s] == GATE_GROUP) begin
      real   distance;
      string estimate;
      distance = nsym[s] - 16 * (pre[s] + 1) - 8;
      estimate = (ratio < 1.0) ? $sformatf("%.2f dB", 10.0 * $log10(ratio / (1.0 - ratio))) : "saturated";
      $display("slot %0d: set %0d %0d dB P=%0d N=%0d threshold %.2f dB, preamble estimate %s, %s",
               s, coef_set[s], esn0[s], 32 * (pre[s] + 1), nsym[s],
               10.0 * $log10(48.0 * distance * distance / $pow(32.0 * (pre[s] + 1), 3.0)), estimate,
               used ? "postamble used" : "preamble only");
    end
    if (rule[s] == RULE_REFINE) begin
      rule_refine_n++;
      if (!used) begin
        rule_miss++;
        fail($sformatf("slot %0d: postamble not used where the freq bound counts it", s));
      end
    end else if (rule[s] == RULE_PREAMBLE) begin
      rule_preamble_n++;
      if (used) begin
        rule_miss++;
        fail($sformatf("slot %0d: postamble used with its threshold above 20 dB", s));
      end
    end
  endtask

  // ==========================================================================
  // Bound bursts
  // ==========================================================================

  int bounds_n;
  int bounds_miss;

  task automatic bounds_check(int s);
    real e_t;
    real e_f;
    real e_d;
    bit  miss;
    e_t  = real'(int'(shortint'(ctx_out.est.timing))) - exact_tim[s];
    e_f  = real'(int'(shortint'(ctx_out.est.freq))) - exact_freq[s];
    e_d  = real'(int'(shortint'(ctx_out.est.drift))) - exact_drift[s];
    miss = (e_t > bound_tim[s] || -e_t > bound_tim[s] || e_f > bound_freq[s] || -e_f > bound_freq[s]
            || e_d > drift_bound[s] || -e_d > drift_bound[s]);
    bounds_n++;
    $display("slot %0d: set %0d %0d dB P=%0d N=%0d timing %0d for %.2f (bound %.2f) freq %0d for %.2f (bound %.2f) drift %0d for %.2f (bound %0d)%s",
             s, coef_set[s], esn0[s], 32 * (pre[s] + 1), nsym[s], int'(shortint'(ctx_out.est.timing)),
             exact_tim[s], bound_tim[s], int'(shortint'(ctx_out.est.freq)), exact_freq[s],
             bound_freq[s], int'(shortint'(ctx_out.est.drift)), exact_drift[s], drift_bound[s],
             miss ? " BEYOND" : "");
    if (miss) begin
      bounds_miss++;
      fail($sformatf("slot %0d: report beyond the bounds of the specification", s));
    end
  endtask

  // Frequency, timing at symbol 0 and phase at symbol 0, each in steps of
  // its report field
  task automatic add_bias(int s, int e_t, int e_f, int e_p);
    int  p;
    real rho;
    real alpha;
    real xi;
    real count;
    real mean;
    real spread;
    p     = int'(pre[s]);
    rho   = $pow(10.0, esn0[s] / 10.0);
    alpha = rolloff(coef_set[s]);
    xi    = 1.0 / 12.0 + alpha * alpha * (0.25 - 2.0 / (PI * PI));
    bias_n[p]++;
    bias_sum[p][0] += e_f;
    bias_sq[p][0] += real'(e_f) * e_f;
    bias_sum[p][1] += e_t;
    bias_sq[p][1] += real'(e_t) * e_t;
    bias_sum[p][2] += e_p;
    bias_sq[p][2] += real'(e_p) * e_p;
    known_spread(32 * (p + 1), nsym[s], refined[s] != 0, count, mean, spread);
    bias_var[p][0] += 65536.0 * 65536.0 / (8.0 * PI * PI * rho * spread);
    bias_var[p][2] += (32768.0 / PI) * (32768.0 / PI) * (1.0 / count + mean * mean / spread)
                      / (2.0 * rho);
    known_spread(32 * (p + 1), nsym[s], 1'b1, count, mean, spread);
    bias_var[p][1] += 256.0 * 256.0 * (1.0 / count + mean * mean / spread)
                      / (8.0 * PI * PI * xi * rho);
  endtask

  initial begin
    ctx_seen  = 0;
    rule_refine_n   = 0;
    rule_preamble_n = 0;
    rule_miss       = 0;
    model_near      = 0;
    bounds_n  = 0;
    bounds_miss = 0;
    sym_slot  = 0;
    sym_count = 0;
    open_slot = -1;
    freq_diff_sum = 0;
    efficiency_sq = 0;
    efficiency_model_sq = 0;
    efficiency_n = 0;
    estim_max = 0;
    stream_max = 0;
    for (int p = 0; p < 4; p++) begin
      latency_max[p] = 0;
      latency_n[p]   = 0;
    end
    for (int s = 0; s < MAX_SLOTS; s++) begin
      est_cycle[s] = 0;
    end
    timing_diff_sum = 0;
    diff_count = 0;
    for (int g = 0; g <= GROUPS; g++) begin
      sq_tim[g] = 0; sq_freq[g] = 0; sq_phase[g] = 0;
      msq_tim[g] = 0; msq_freq[g] = 0; msq_phase[g] = 0;
      sq_drift[g] = 0; msq_drift[g] = 0;
      group_n[g] = 0;
    end
    for (int g = 0; g < CAMPAIGN_GROUPS; g++) begin
      camp_n[g]      = 0;
      camp_tim[g]    = 0;
      camp_drift[g]  = 0;
      camp_mtim[g]   = 0;
      camp_mdrift[g] = 0;
      camp_sigt[g]   = 0;
      camp_sigd[g]   = 0;
      camp_tmiss[g]  = 0;
      camp_dmiss[g]  = 0;
    end
    for (int p = 0; p < 4; p++) begin
      bias_n[p] = 0;
      for (int q = 0; q < QUANTITIES; q++) begin
        bias_sum[p][q] = 0;
        bias_sq[p][q]  = 0;
        bias_var[p][q] = 0;
      end
    end
  end

  always @(posedge clk) begin
    ctx_out_ready <= !hold_q && ($urandom_range(0, 3) != 0);
    sym_ready     <= !hold_q && ($urandom_range(0, 4) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && ctx_out_valid && ctx_out_ready) begin
      int s;
      s = slot_of(ctx_out.seq);
      ctx_cycle[s] = cycle;
      if (s != ctx_seen) begin
        fail($sformatf("context order: got %0d expected %0d", s, ctx_seen));
      end
      expect_stream[s] = (ctx_out.reason == RSN_NONE);
      if (ctx_out.reason == RSN_NONE && flags[s] == 0) begin
        rule_check(s);
      end
      if (ctx_out.reason == RSN_NONE && pre[s] == 0 && refined[s] == 0 && esn0[s] >= 0
          && (group[s] < GROUPS || group[s] == EFFICIENCY_GROUP)) begin
        int e_f;
        e_f = int'(shortint'(ctx_out.est.freq)) - true_freq[s];
        efficiency_sq += real'(e_f * e_f);
        e_f = recv_freq[s] - true_freq[s];
        efficiency_model_sq += real'(e_f * e_f);
        efficiency_n++;
      end
      if ((flags[s] & F_SKIP) != 0) begin
        if (ctx_out.reason != RSN_NOT_DETECTED) begin
          fail($sformatf("slot %0d: not passed through", s));
        end
      end else if ((flags[s] & F_DROP) != 0) begin
        if (ctx_out.reason != RSN_OVERFLOW) begin
          fail($sformatf("slot %0d: reason %0d, dropped slot", s, ctx_out.reason));
        end
      end else if (ctx_out.reason != RSN_NONE) begin
        fail($sformatf("slot %0d: reason %0d", s, ctx_out.reason));
      end else if (group[s] == BOUNDS_GROUP || group[s] == GATE_GROUP) begin
        bounds_check(s);
      end else if (group[s] > EFFICIENCY_GROUP) begin
        campaign_add(s);
      end else if (group[s] < GROUPS) begin
        int g;
        int e_t, e_f, e_p, e_d;
        g = group[s];
        e_d = int'(shortint'(ctx_out.est.drift)) - true_drift[s];
        sq_drift[g] += real'(e_d * e_d);
        if (drift_bound[s] > 0 && (e_d > drift_bound[s] || -e_d > drift_bound[s])) begin
          fail($sformatf("slot %0d: drift error %0d beyond the bound %0d", s, e_d, drift_bound[s]));
        end
        e_d = mod_drift[s] - true_drift[s];
        msq_drift[g] += real'(e_d * e_d);
        e_t = int'(shortint'(ctx_out.est.timing)) - true_tim[s];
        e_f = int'(shortint'(ctx_out.est.freq)) - true_freq[s];
        e_p = wrap16(int'(shortint'(ctx_out.est.phase)) - true_phase[s]);
        sq_tim[g] += real'(e_t * e_t);
        sq_freq[g] += real'(e_f * e_f);
        sq_phase[g] += real'(e_p) * real'(e_p);
        if (esn0[s] >= 0) begin
          add_bias(s, e_t, e_f, e_p);
        end
        e_t = mod_tim[s] - true_tim[s];
        e_f = mod_freq[s] - true_freq[s];
        e_p = wrap16(mod_phase[s] - true_phase[s]);
        msq_tim[g] += real'(e_t * e_t);
        msq_freq[g] += real'(e_f * e_f);
        msq_phase[g] += real'(e_p) * real'(e_p);
        group_n[g]++;
        freq_diff_sum += int'(shortint'(ctx_out.est.freq)) - mod_freq[s];
        timing_diff_sum += int'(shortint'(ctx_out.est.timing)) - mod_tim[s];
        diff_count++;
        if ($test$plusargs("VERBOSE")) begin
          $display("slot %0d: timing %0d/%0d/%0d freq %0d/%0d/%0d phase %0d/%0d/%0d drift %0d/%0d/%0d",
                   s, int'(shortint'(ctx_out.est.timing)), mod_tim[s], true_tim[s],
                   int'(shortint'(ctx_out.est.freq)), mod_freq[s], true_freq[s],
                   int'(shortint'(ctx_out.est.phase)), mod_phase[s], true_phase[s],
                   int'(shortint'(ctx_out.est.drift)), mod_drift[s], true_drift[s]);
        end
      end
      ctx_seen++;
    end
  end

  // ==========================================================================
  // Busy flag
  // ==========================================================================

  // A slot is held from the cycle after its context is taken until its
  // context leaves without a stream, or until the last beat of its stream.
  // The tail of one stream can still be queued when the next context is
  // taken, so the held slots are counted. The busy flag must be high on
  // every cycle with a slot held, also while a context without a stream
  // waits at the output.
  int     held;
  longint held_cycles;
  longint held_output_waits;
  longint held_tail_waits;

  initial begin
    held              = 0;
    held_cycles       = 0;
    held_output_waits = 0;
    held_tail_waits   = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      if (held > 0) begin
        held_cycles++;
        if (ctx_out_valid && ctx_out.reason != RSN_NONE) begin
          held_output_waits++;
        end
        if (held > 1) begin
          held_tail_waits++;
        end
        if (!stat.busy) begin
          fail($sformatf("%0d slots held at cycle %0d with busy low", held, cycle));
        end
      end
      held <= held + int'(ctx_in_valid && ctx_in_ready)
              - int'(ctx_out_valid && ctx_out_ready && ctx_out.reason != RSN_NONE)
              - int'(sym_valid && sym_ready && sym.last);
    end
  end

  // The estimate is complete when its context first shows at the output
  always @(posedge clk) begin
    if (rst_n && ctx_out_valid && est_cycle[slot_of(ctx_out.seq)] == 0) begin
      est_cycle[slot_of(ctx_out.seq)] = cycle;
    end
  end

  // Symbol stream: order, count, end flags and decisions at high Es/N0
  always @(posedge clk) begin
    if (rst_n && sym_valid && sym_ready) begin
      int s;
      s = open_slot;
      if (s < 0) begin
        while (sym_slot < ctx_seen && !expect_stream[sym_slot]) begin
          sym_slot++;
        end
        s = sym_slot;
        open_slot = s;
        sym_count = 0;
        sym_errors = 0;
        sym_hash = 0;
        evm_acc = 0;
        end_power = 0;
        end_cross_re = 0;
        end_cross_im = 0;
        first_sym[s] = cycle;
        if (s >= ctx_seen) begin
          fail("symbol before its context");
        end
      end
      if (!(sym.last && sym.fin.drop)) begin
        if (int'(sym.index) != sym_count) begin
          fail($sformatf("slot %0d: index %0d expected %0d", s, sym.index, sym_count));
        end
        begin
          int  code;
          real ei, eq;
          code = symbols[s].getc(sym_count) - 48;
          ei = real'(sym.symbol.i) / 4096.0 * 1.41421356 - ((code % 2) != 0 ? -1.0 : 1.0);
          eq = real'(sym.symbol.q) / 4096.0 * 1.41421356 - ((code / 2) != 0 ? -1.0 : 1.0);
          evm_acc += ei * ei + eq * eq;
          if (sym_count >= nsym[s] - END_SYMBOLS) begin
            real yi, yq, si, sq;
            yi = real'(sym.symbol.i) / 4096.0 * 1.41421356;
            yq = real'(sym.symbol.q) / 4096.0 * 1.41421356;
            si = ((code % 2) != 0) ? -1.0 : 1.0;
            sq = ((code / 2) != 0) ? -1.0 : 1.0;
            end_power += yi * yi + yq * yq + si * si + sq * sq;
            end_cross_re += yi * si + yq * sq;
            end_cross_im += yq * si - yi * sq;
          end
          if (((sym.symbol.i < 0) != ((code % 2) != 0)) || ((sym.symbol.q < 0) != ((code / 2) != 0))) begin
            sym_errors++;
          end
        end
        sym_hash = sym_hash * 31 + int'({sym.symbol.i, sym.symbol.q});
        sym_count++;
      end
      if (sym.last) begin
        last_sym[s] = cycle;
        if ((flags[s] & F_FLUSH) != 0 || (flags[s] & F_GAP) != 0) begin
          if (!sym.fin.drop) begin
            fail($sformatf("slot %0d: stream not ended by a drop", s));
          end
          if (sym.fin.reason != (((flags[s] & F_FLUSH) != 0) ? RSN_FLUSH : RSN_GAP)) begin
            fail($sformatf("slot %0d: end reason %0d", s, sym.fin.reason));
          end
        end else begin
          real evm;
          real end_error;
          real end_bound;
          if (sym.fin.drop || sym_count != nsym[s]) begin
            fail($sformatf("slot %0d: %0d symbols, drop %0b", s, sym_count, sym.fin.drop));
          end
          evm = $sqrt(evm_acc / real'(sym_count) / 2.0);
          // The residual frequency left to tracking turns the last of 300
          // symbols by up to 0.3 rad, hence the error bound at 20 dB.
          if (group[s] == 0 || group[s] == 4 || group[s] == GROUPS) begin
            if (sym_errors != 0 || evm > 0.25) begin
              fail($sformatf("slot %0d: %0d symbol errors, rms error %f", s, sym_errors, evm));
            end
          end
          // Error of the last symbols after the best common rotation, against
          // the float model sampling at its own timing and drift
          end_error = $sqrt((end_power - 2.0 * $sqrt(end_cross_re * end_cross_re
                                                     + end_cross_im * end_cross_im))
                            / real'(END_SYMBOLS) / 2.0);
          end_bound = 1.2 * real'(mod_end[s]) / 1.0e6 + 0.02;
          if (group[s] < GROUPS && end_error > end_bound) begin
            fail($sformatf("slot %0d: rms error %f over the last %0d symbols, model %f", s,
                           end_error, END_SYMBOLS, real'(mod_end[s]) / 1.0e6));
          end
          if ($test$plusargs("VERBOSE")) begin
            $display("slot %0d: %0d symbol errors, rms error %f, end %f (model %f), %0d cycles for %0d symbols, hash %08x",
                     s, sym_errors, evm, end_error, real'(mod_end[s]) / 1.0e6,
                     last_sym[s] - first_sym[s], sym_count, sym_hash);
          end
          if (ctx_cycle[s] - pre_last_cycle[s] > estim_max) begin
            estim_max = ctx_cycle[s] - pre_last_cycle[s];
          end
          if (nsym[s] >= 1000
              && real'(last_sym[s] - first_sym[s]) / real'(nsym[s]) > stream_max) begin
            stream_max = real'(last_sym[s] - first_sym[s]) / real'(nsym[s]);
          end
          if (est_cycle[s] - pre_end_cycle[s] > latency_max[pre[s]]) begin
            latency_max[pre[s]] = est_cycle[s] - pre_end_cycle[s];
          end
          latency_n[pre[s]]++;
          if (nsym[s] == 1000 && group[s] < GROUPS) begin
            $display("slot %0d (P=%0d, 1000 symbols, %0d dB, %s): estimation %0d cycles after the last %s sample, stream %0d cycles",
                     s, 32 * (pre[s] + 1), esn0[s], refined[s] ? "unique word used" : "preamble only",
                     ctx_cycle[s] - pre_last_cycle[s], refined[s] ? "unique-word" : "preamble",
                     last_sym[s] - first_sym[s]);
          end
        end
        open_slot = -1;
        sym_slot = s + 1;
        if (sym_slot >= slots || (sym_slot == slots - 1 && !expect_stream[slots-1] && ctx_seen == slots)) begin
          finish_test();
        end
      end
    end
    if (ctx_seen == slots && open_slot < 0 && sym_slot >= slots) begin
      finish_test();
    end
  end

  // RMS bounds: 1.25 times the float model plus one report LSB step, and
  // for phase 1.1 times the model plus 20, about 0.1 degree
  task automatic finish_test();
    string names [GROUPS];
    int    refined_n [GROUPS];
    for (int s = 0; s < slots; s++) begin
      if (group[s] < GROUPS) begin
        names[group[s]] = $sformatf("%0d dB P=%0d N=%0d %0d ppm", esn0[s], 32 * (pre[s] + 1),
                                    nsym[s], $rtoi($floor(real'(true_drift[s]) / 4.194304 + 0.5)));
        refined_n[group[s]] += refined[s];
      end
    end
    $display("unique-word reads: %0d, preamble estimate at most %0d cycles after the last preamble sample",
             uw_reads, preamble_max);
    $display("estimation at most %0d cycles after the last unique-word sample, stream at most %4.2f cycles per symbol on bursts of 1000 symbols or more",
             estim_max, stream_max);

    // Every sample is already written when a read starts, so the postamble
    // is there when the preamble read ends, the worst case for the budget
    for (int p = 0; p < 4; p++) begin
      $display("P=%0d: estimate at most %0d cycles after the end of the preamble read over %0d bursts, budget %0d",
               32 * (p + 1), latency_max[p], latency_n[p], ESTIM_BUDGET);
      if (latency_n[p] == 0) begin
        fail($sformatf("P=%0d: no burst for the estimation budget", 32 * (p + 1)));
      end else if (latency_max[p] > ESTIM_BUDGET) begin
        fail($sformatf("P=%0d: estimation over the %0d-cycle budget", 32 * (p + 1), ESTIM_BUDGET));
      end
    end

    $display("busy high on %0d held cycles, %0d of them with a context waiting at the output without a stream, %0d with the tail of a stream queued behind the next slot",
             held_cycles, held_output_waits, held_tail_waits);
    if (held_output_waits == 0) begin
      fail("no context waited at the output without a stream");
    end
    for (int g = 0; g < GROUPS; g++) begin
      real rt, rf, rp, rd, mt, mf, mp, md;
      if (group_n[g] == 0) continue;
      rt = $sqrt(sq_tim[g] / group_n[g]);
      rf = $sqrt(sq_freq[g] / group_n[g]);
      rp = $sqrt(sq_phase[g] / group_n[g]);
      mt = $sqrt(msq_tim[g] / group_n[g]);
      mf = $sqrt(msq_freq[g] / group_n[g]);
      mp = $sqrt(msq_phase[g] / group_n[g]);
      rd = $sqrt(sq_drift[g] / group_n[g]);
      md = $sqrt(msq_drift[g] / group_n[g]);
      $display("%-28s n=%0d (refined %0d)  timing rms %6.2f (model %6.2f) 1/256 sym  freq rms %6.2f (model %6.2f) 2^-16 cyc/sym  phase rms %7.1f (model %7.1f) pi/32768  drift rms %6.1f (model %6.1f) 2^-22",
               names[g], group_n[g], refined_n[g], rt, mt, rf, mf, rp, mp, rd, md);
      if (rt > 1.25 * mt + 2.0 || rf > 1.25 * mf + 2.0 || rp > 1.1 * mp + 20.0
          || rd > 1.25 * md + 2.0) begin
        fail($sformatf("group %s outside the model bound", names[g]));
      end
    end

    // Mean error against the truth per preamble length. An unbiased
    // estimator at the Cramer-Rao bound has a mean over n bursts with
    // standard deviation sqrt(sum of variances) / n, and five of those plus
    // one report step are allowed.
    for (int p = 0; p < 4; p++) begin
      string names [QUANTITIES] = '{"freq", "timing", "phase"};
      string units [QUANTITIES] = '{"2^-16 cyc/sym", "1/256 sym", "pi/32768"};
      if (bias_n[p] == 0) begin
        $display("P=%0d: no bursts at 0 dB or more", 32 * (p + 1));
        continue;
      end
      for (int q = 0; q < QUANTITIES; q++) begin
        real mean;
        real rms;
        real bound;
        mean  = bias_sum[p][q] / bias_n[p];
        rms   = $sqrt(bias_sq[p][q] / bias_n[p]);
        bound = 5.0 * $sqrt(bias_var[p][q]) / bias_n[p] + 1.0;
        $display("P=%0d n=%0d %-6s mean error %8.2f rms %8.2f %s, mean bound %6.2f", 32 * (p + 1),
                 bias_n[p], names[q], mean, rms, units[q], bound);
        if (mean > bound || -mean > bound) begin
          fail($sformatf("P=%0d: mean %s error %.2f beyond %.2f", 32 * (p + 1), names[q], mean,
                         bound));
        end
      end
    end
    if (bias_n[0] + bias_n[1] + bias_n[2] + bias_n[3] == 0) begin
      fail("no bursts for the mean error check");
    end

    if ($test$plusargs("ACCURACY")) begin
      campaign_report();
    end
    if ($test$plusargs("BOUNDS")) begin
      $display("bound bursts: %0d checked, %0d beyond a bound", bounds_n, bounds_miss);
      if (bounds_n == 0) begin
        fail("no bound bursts");
      end
    end

    $display("refinement rule: %0d bursts that must use the postamble, %0d that must not, %0d wrong, %0d decisions against the model within %.2f dB of the threshold",
             rule_refine_n, rule_preamble_n, rule_miss, model_near, GATE_TOLERANCE);
    if (rule_refine_n == 0 || rule_preamble_n == 0) begin
      fail("refinement rule not reached both ways");
    end

    // Preamble frequency at P = 32 against the floating-point receiver
    if (efficiency_n == 0) begin
      fail("no P = 32 bursts for the efficiency check");
    end else begin
      real rms;
      real model_rms;
      rms       = $sqrt(efficiency_sq / efficiency_n);
      model_rms = $sqrt(efficiency_model_sq / efficiency_n);
      $display("P=32 preamble frequency over %0d bursts: rms %6.2f, floating-point receiver %6.2f 2^-16 cyc/sym, ratio %5.3f, limit %4.2f",
               efficiency_n, rms, model_rms, rms / model_rms, EFFICIENCY_RATIO);
      if (rms > EFFICIENCY_RATIO * model_rms) begin
        fail($sformatf("P=32 preamble frequency rms %.2f above %.2f times the receiver's %.2f",
                       rms, EFFICIENCY_RATIO, model_rms));
      end
    end

    // Both round to the report LSB, so the mean difference stays near zero
    if (diff_count == 0) begin
      fail("no estimates for the bias check");
    end else begin
      real bias;
      bias = real'(freq_diff_sum) / real'(diff_count);
      $display("freq bias against the model %5.2f 2^-16 cyc/sym over %0d slots", bias, diff_count);
      if (bias > 0.25 || bias < -0.25) begin
        fail($sformatf("freq bias %f against the model", bias));
      end
      bias = real'(timing_diff_sum) / real'(diff_count);
      $display("timing bias against the model %5.2f / 256 sym over %0d slots", bias, diff_count);
      if (bias > 0.25 || bias < -0.25) begin
        fail($sformatf("timing bias %f against the model", bias));
      end
    end

    if (hold != 0) begin
      $display("held flushes ended with the stage busy for the next stage: %0d", held_busy_ends);
      if (held_busy_ends == 0) fail("no held flush ended with the stage busy");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  endtask

endmodule
