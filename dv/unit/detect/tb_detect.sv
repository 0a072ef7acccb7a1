// ============================================================================
// tb_detect.sv : pbd_detect unit testbench
// ============================================================================

module tb_detect;
  import pbd_pkg::*;

  localparam int unsigned MAX_SLOTS = 256;
  localparam int unsigned WATCHDOG  = 3_000_000;
  localparam pbd_cnt_t    BASE      = 48'h7FFF_FFFF_0000;

  // slot flags from detect_gen.py
  localparam int F_CONT   = 1;
  localparam int F_GAP    = 2;
  localparam int F_ECC    = 4;
  localparam int F_DROP   = 8;
  localparam int F_FLUSH  = 16;
  localparam int F_REJECT = 32;
  localparam int F_LOOSE  = 64;
  localparam int F_HOLD   = 128;
  localparam int F_SLOW   = 256;

  // Writes paced at 0.25 Msym/s, and the watchdog model's limits
  localparam int unsigned PACE        = 192;
  localparam int unsigned PACE_LEAD   = 64;
  localparam int unsigned HOLD_AFTER  = 40;
  localparam longint      STALL_BOUND = 2 * PACE;
  localparam longint      STALL_LIMIT = 4000;
  localparam longint      OUT_HOLD    = 5000;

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
  pbd_protect_t      protect;
  pbd_stage_stat_t   stat;

  pbd_detect u_dut (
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
    .wr_cnt_i       (u_server.written),
    .wr_cnt_valid_i (rst_n),
    .fs_valid_i     (fs_valid),
    .fs_ready_o     (fs_ready),
    .fs_i           (fs),
    .fs_held_i      (1'b0),
    .ctx_valid_o    (ctx_out_valid),
    .ctx_ready_i    (ctx_out_ready),
    .ctx_o          (ctx_out),
    .protect_o      (protect),
    .stat_o         (stat)
  );

  tb_fs_server u_server (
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
  // Slot table
  // ==========================================================================

  int          slots;
  longint      start     [MAX_SLOTS];
  int          pre       [MAX_SLOTS];
  int          nsym      [MAX_SLOTS];
  int          flags     [MAX_SLOTS];
  int          exp_dec   [MAX_SLOTS];
  int          exp_tim   [MAX_SLOTS];
  int          exp_peak  [MAX_SLOTS];
  int          exp_sec   [MAX_SLOTS];
  int          exp_freq  [MAX_SLOTS];
  int          true_tim  [MAX_SLOTS];
  int          thr       [MAX_SLOTS];
  int          errors;
  int          checked;
  longint      cycle;
  longint      last_beat_cycle;
  longint      max_stall  [MAX_SLOTS];
  longint      stall;
  longint      out_held;
  longint      max_search [4];
  longint      sum_search [4];
  int          count_search [4];
  int          current;

  function automatic int iabs(int x);
    return (x < 0) ? -x : x;
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED: %s", msg);
    errors++;
  endtask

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
      n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d\n", start[slots], pre[slots],
                  nsym[slots], flags[slots], exp_dec[slots], exp_tim[slots], exp_peak[slots],
                  exp_sec[slots], exp_freq[slots], true_tim[slots], thr[slots]);
      if (n == 11) begin
        slots++;
      end else if (n > 0) begin
        $display("TEST FAILED: unparsed slot line %0d", slots);
        $fatal(1);
      end
    end
    $fclose(fd);
    if (slots == 0) begin
      $display("TEST FAILED: no slots");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d slots checked", cycle, checked,
               slots);
      $fatal(1);
    end
    if (fs_valid && fs_ready && fs.last && fs.tag == rd_req.tag) begin
      last_beat_cycle <= cycle;
    end
  end

  initial begin
    cycle         = 0;
    out_held      = 0;
    errors        = 0;
    checked       = 0;
    flush         = '0;
    drop          = '0;
    ctx_in_valid  = 1'b0;
    ctx_in        = '0;
    bank          = '0;
    for (int p = 0; p < 4; p++) begin
      max_search[p]   = 0;
      sum_search[p]   = 0;
      count_search[p] = 0;
    end
    u_server.base    = BASE;
    u_server.written = BASE + pbd_cnt_t'(u_server.DEPTH);
    for (int s = 0; s < MAX_SLOTS; s++) begin
      max_stall[s] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    for (int s = 0; s < slots; s++) begin
      pbd_ctx_t ctx;
      for (int p = 0; p < 4; p++) begin
        if (pre[s] == p) begin
          bank[s % 2].det_thr[p] = 16'(thr[s]);
        end
      end
      bank[s % 2].coll_ratio = 16'd32768;
      if ((flags[s] & F_GAP) != 0) begin
        u_server.gap_cnt = BASE + pbd_cnt_t'(start[s] + 40);
      end
      if ((flags[s] & F_ECC) != 0) begin
        u_server.ecc_cnt = BASE + pbd_cnt_t'(start[s] + 10);
      end
      ctx                 = '0;
      ctx.seq             = 8'(s + 200);
      ctx.epoch           = 1'(s % 2);
      ctx.desc.start      = BASE + pbd_cnt_t'(start[s]);
      ctx.desc.nsym       = NSYM_W'(nsym[s]);
      ctx.desc.pre        = pbd_pre_e'(pre[s]);
      ctx.desc.modulation = MOD_QPSK;
      ctx.desc.contention = ((flags[s] & F_CONT) != 0);
      if ((flags[s] & F_REJECT) != 0) begin
        ctx.reason = RSN_LATE;
      end
      while (!ctx_in_ready) @(posedge clk);
      @(negedge clk);
      current = s;
      if ((flags[s] & (F_SLOW | F_HOLD)) != 0) begin
        u_server.written    = BASE + pbd_cnt_t'(start[s] - SEARCH_HALF - PACE_LEAD);
        u_server.write_hold = 1'b0;
        u_server.pace       = PACE;
      end else begin
        u_server.pace    = 0;
        u_server.written = BASE + pbd_cnt_t'(u_server.DEPTH);
      end
      ctx_in       = ctx;
      ctx_in_valid = 1'b1;
      do @(posedge clk); while (!ctx_in_ready);
      @(negedge clk);
      ctx_in_valid = 1'b0;
      if (flush.active && (s == 0 || (flags[s-1] & F_FLUSH) != 0)) begin
        repeat (5) @(negedge clk);
        flush.active = 1'b0;
      end
      if ((flags[s] & F_HOLD) != 0) begin
        longint held_at;
        wait (u_server.written == BASE + pbd_cnt_t'(start[s] - SEARCH_HALF + HOLD_AFTER));
        @(negedge clk);
        u_server.write_hold = 1'b1;
        held_at = cycle;
        if (max_stall[s] > STALL_BOUND) begin
          fail($sformatf("slot %0d: %0d cycles without progress before the hold", s,
                         max_stall[s]));
        end
        while (stall < STALL_LIMIT && cycle - held_at < 4 * STALL_LIMIT) @(posedge clk);
        if (stall < STALL_LIMIT) begin
          fail($sformatf("slot %0d: held stream left no stall of %0d cycles", s, STALL_LIMIT));
        end else begin
          $display("held stream: stall limit reached %0d cycles after the hold", cycle - held_at);
        end
        @(negedge clk);
        flush = '{start: 1'b1, active: 1'b1};
        @(negedge clk);
        flush.start = 1'b0;
      end else if ((flags[s] & (F_DROP | F_FLUSH)) != 0) begin
        do @(posedge clk); while (!(rd_req_valid && rd_req_ready));
        repeat (200) @(posedge clk);
        @(negedge clk);
        if ((flags[s] & F_DROP) != 0) begin
          drop = '{valid: 1'b1, seq: ctx.seq, reason: RSN_OVERFLOW};
        end else begin
          flush = '{start: 1'b1, active: 1'b1};
        end
        @(negedge clk);
        drop        = '0;
        flush.start = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  // The slot written at 0.25 Msym/s then waits at the output, which is no
  // stall of this stage
  always @(posedge clk) begin
    ctx_out_ready <= ($urandom_range(0, 3) != 0);
    if ((flags[current] & F_SLOW) != 0 && out_held < OUT_HOLD) begin
      ctx_out_ready <= 1'b0;
      if (ctx_out_valid) begin
        out_held <= out_held + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ctx_out_valid && ctx_out_ready) begin
      int s;
      int want_reason;
      s = int'(ctx_out.seq) - 200;
      if (s < 0) begin
        s += 256;
      end
      if (s != checked) begin
        fail($sformatf("slot order: got %0d expected %0d", s, checked));
      end
      want_reason = int'(RSN_NONE);
      if ((flags[s] & F_REJECT) != 0) begin
        want_reason = int'(RSN_LATE);
      end else if ((flags[s] & F_GAP) != 0) begin
        want_reason = int'(RSN_GAP);
      end else if ((flags[s] & F_DROP) != 0) begin
        want_reason = int'(RSN_OVERFLOW);
      end else if ((flags[s] & F_FLUSH) != 0 || (s > 0 && (flags[s-1] & F_FLUSH) != 0)) begin
        want_reason = int'(RSN_FLUSH);
      end else if (exp_dec[s] == int'(DET_EMPTY) && (flags[s] & F_LOOSE) == 0) begin
        want_reason = int'(RSN_NOT_DETECTED);
      end
      if (want_reason != int'(RSN_NONE) || (flags[s] & F_LOOSE) == 0) begin
        if (int'(ctx_out.reason) != want_reason) begin
          fail($sformatf("slot %0d: reason %0d expected %0d", s, ctx_out.reason, want_reason));
        end
      end
      if (((flags[s] & F_ECC) != 0) != ctx_out.ecc_uncorrectable) begin
        fail($sformatf("slot %0d: ecc flag %0b", s, ctx_out.ecc_uncorrectable));
      end
      if (want_reason == int'(RSN_NONE) || want_reason == int'(RSN_NOT_DETECTED)) begin
        int tol_peak;
        $display("slot %0d: decision %0d timing %0d peak %0d second %0d freq %0d", s,
                 int'(ctx_out.det.decision), int'(ctx_out.det.timing), int'(ctx_out.det.peak),
                 int'(ctx_out.det.second), int'(ctx_out.det.freq));
        tol_peak = 64 + exp_peak[s] / 100;
        if ((flags[s] & F_LOOSE) == 0 && int'(ctx_out.det.decision) != exp_dec[s]) begin
          fail($sformatf("slot %0d: decision %0d expected %0d", s, ctx_out.det.decision,
                         exp_dec[s]));
        end
        if (iabs(int'(ctx_out.det.peak) - exp_peak[s]) > tol_peak) begin
          fail($sformatf("slot %0d: peak %0d expected %0d", s, ctx_out.det.peak, exp_peak[s]));
        end
        if (iabs(int'(ctx_out.det.second) - exp_sec[s]) > 64 + exp_sec[s] / 50
            && (flags[s] & F_LOOSE) == 0) begin
          fail($sformatf("slot %0d: second %0d expected %0d", s, ctx_out.det.second,
                         exp_sec[s]));
        end
        if (ctx_out.det.decision != DET_EMPTY && exp_dec[s] != int'(DET_EMPTY)) begin
          if (int'(ctx_out.det.timing) != exp_tim[s]
              && !((flags[s] & F_LOOSE) != 0 && iabs(int'(ctx_out.det.timing) - exp_tim[s]) <= 1)) begin
            fail($sformatf("slot %0d: timing %0d expected %0d", s, ctx_out.det.timing,
                           exp_tim[s]));
          end
          if (s < 33 && int'(ctx_out.det.timing) != true_tim[s]) begin
            fail($sformatf("slot %0d: timing %0d, burst at %0d", s, ctx_out.det.timing,
                           true_tim[s]));
          end
          if (iabs(int'(ctx_out.det.freq) - exp_freq[s]) > 24) begin
            fail($sformatf("slot %0d: freq %0d expected %0d", s, ctx_out.det.freq,
                           exp_freq[s]));
          end
        end
        // The slot written at 0.25 Msym/s is held at the output, so it is
        // left out of the search time
        if (want_reason == int'(RSN_NONE) && ctx_out.reason == RSN_NONE
            && (flags[s] & F_SLOW) == 0) begin
          longint search;
          search = cycle - last_beat_cycle;
          sum_search[pre[s]] += search;
          count_search[pre[s]]++;
          if (search > max_search[pre[s]]) begin
            max_search[pre[s]] = search;
          end
        end
      end
      checked++;
      if (checked == slots) begin
        for (int p = 0; p < 4; p++) begin
          if (count_search[p] > 0) begin
            $display("search cycles P=%0d: max %0d mean %0d over %0d slots", 32 * (p + 1),
                     max_search[p], sum_search[p] / count_search[p], count_search[p]);
          end
        end
        $display("server: %0d requests, %0d cancels", u_server.requests, u_server.cancels);
        begin
          longint longest;
          longest = 0;
          for (int slot = 0; slot < slots; slot++) begin
            if ((flags[slot] & F_HOLD) == 0 && max_stall[slot] > longest) begin
              longest = max_stall[slot];
            end
          end
          $display("longest stall without progress: %0d cycles, bound %0d", longest,
                   STALL_BOUND);
          if (out_held < OUT_HOLD) begin
            fail($sformatf("output held %0d cycles, %0d planned", out_held, OUT_HOLD));
          end
          if (longest > STALL_BOUND) begin
            fail($sformatf("%0d cycles without progress, bound %0d", longest, STALL_BOUND));
          end
        end
        if (max_search[3] > 2000) begin
          fail($sformatf("search took %0d cycles, budget 2000", max_search[3]));
        end
        if (errors == 0) begin
          $display("TEST PASSED");
          $finish;
        end else begin
          $display("TEST FAILED: %0d errors", errors);
          $fatal(1);
        end
      end
    end
  end

  // ==========================================================================
  // Watchdog model
  // ==========================================================================

  // Cycles the stage has held a slot without progress, kept per slot
  always @(posedge clk) begin
    if (!rst_n || !stat.busy || stat.progress) begin
      stall <= 0;
    end else begin
      stall <= stall + 1;
      if (stall + 1 > max_stall[current]) begin
        max_stall[current] <= stall + 1;
      end
    end
  end

  // Protect and busy follow the slot held
  always @(posedge clk) begin
    if (rst_n && protect.valid && protect.start != ctx_out.desc.start - 48'd32) begin
      fail("protect start does not match the held slot");
    end
  end

endmodule
