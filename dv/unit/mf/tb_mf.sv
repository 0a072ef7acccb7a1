// ============================================================================
// tb_mf.sv : matched filter against a reference convolution
// ============================================================================

module tb_mf;

  import pbd_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned LATENCY_LIMIT = 64;
  localparam int unsigned WARMUP = 2 * MF_HALF;
  localparam int unsigned FIRST_LEN = CHUNK_LEN + WARMUP;

  logic clk;
  logic rst_n;
  int   cycles;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string msg);
    errors++;
    if (errors < 30) $display("[%0d] ERROR %s", cycles, msg);
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  pbd_static_t         cfg;
  pbd_shadow_t   [1:0] bank;
  logic                raw_valid;
  logic                raw_ready;
  pbd_raw_beat_t       raw;
  logic          [1:0] fs_valid;
  logic          [1:0] fs_ready;
  pbd_fs_beat_t        fs;

  pbd_mf u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .bank_i     (bank),
      .raw_valid_i(raw_valid),
      .raw_ready_o(raw_ready),
      .raw_i      (raw),
      .fs_valid_o (fs_valid),
      .fs_ready_i (fs_ready),
      .fs_o       (fs)
  );

  // ==========================================================================
  // Reference model: one request at a time, straight from the definition
  // ==========================================================================

  typedef struct {
    int          requester;
    pbd_rtag_t   tag;
    longint      start;
    int          len;
    int          cut;        // raw beats sent before a cancel, or -1
    pbd_sample_t raw[$];
    logic        gap[$];
    logic        unc[$];
    logic        corr[$];
  } request_t;

  pbd_fs_beat_t expected     [2]  [$];
  pbd_fs_beat_t recorded     [int][$];
  int           outputs;
  int           corr_outputs;

  function automatic int round_shift(longint acc);
    // round(acc / 2^15), half up
    return int'((acc + 64'sd16384) >>> 15);
  endfunction

  function automatic logic signed [FSAMP_W-1:0] sat(int value);
    if (value > 8191) return 14'sd8191;
    if (value < -8192) return -14'sd8192;
    return FSAMP_W'(value);
  endfunction

  task automatic model(request_t rq);
    int beats;
    int set;
    set   = int'(bank[rq.tag.epoch].mf_sel);
    beats = (rq.cut < 0) ? rq.len + WARMUP : rq.cut;
    for (int k = 0; k + WARMUP < beats; k++) begin
      pbd_fs_beat_t b;
      longint       acc_i;
      longint       acc_q;
      b     = '0;
      acc_i = 0;
      acc_q = 0;
      for (int n = 0; n < MF_TAPS; n++) begin
        int tap;
        tap = (n <= MF_HALF) ? n : MF_TAPS - 1 - n;
        acc_i += longint'($signed(cfg.mf_coef[set][tap])) * longint'(rq.raw[k+n].i);
        acc_q += longint'($signed(cfg.mf_coef[set][tap])) * longint'(rq.raw[k+n].q);
        b.gap |= rq.gap[k+n];
        b.ecc_uncorrectable |= rq.unc[k+n];
        b.ecc_corrected |= rq.corr[k+n];
      end
      b.tag      = rq.tag;
      b.cnt      = 48'(rq.start + k);
      b.sample.i = sat(round_shift(acc_i));
      b.sample.q = sat(round_shift(acc_q));
      b.last     = (rq.cut < 0) && (k == rq.len - 1);
      expected[rq.requester].push_back(b);
    end
    if (rq.cut >= 0) begin
      pbd_fs_beat_t b;
      b        = '0;
      b.tag    = rq.tag;
      b.cancel = 1'b1;
      expected[rq.requester].push_back(b);
    end
  endtask

  // ==========================================================================
  // Raw beat source
  // ==========================================================================

  typedef struct {
    logic          valid;
    pbd_raw_beat_t beat;
  } slot_t;

  pbd_raw_beat_t send_q          [$];
  int            valid_pct;
  int            first_raw_cycle;
  int            first_out_cycle;
  int            last_out_cycle;

  always @(negedge clk) begin
    if (rst_n) begin
      if (!(raw_valid && !raw_ready)) begin
        if (send_q.size() > 0 && $urandom_range(99) < valid_pct) begin
          raw       = send_q.pop_front();
          raw_valid = 1'b1;
        end else begin
          raw_valid = 1'b0;
          raw       = 'x;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && raw_valid && raw_ready && first_raw_cycle < 0) first_raw_cycle = cycles;
  end

  // Beats of one request from beat from to beat to - 1
  function automatic void queue_beats(request_t rq, int from, int to);
    for (int n = from; n < to; n++) begin
      pbd_raw_beat_t b;
      b                   = '0;
      b.requester         = 1'(rq.requester);
      b.tag               = rq.tag;
      b.cnt               = 48'(rq.start - MF_HALF + n);
      b.sample            = rq.raw[n];
      b.gap               = rq.gap[n];
      b.ecc_uncorrectable = rq.unc[n];
      b.ecc_corrected     = rq.corr[n];
      b.first             = (n == 0);
      b.last              = (n == rq.len + WARMUP - 1);
      send_q.push_back(b);
    end
  endfunction

  function automatic void queue_cancel(request_t rq);
    pbd_raw_beat_t b;
    b           = '0;
    b.requester = 1'(rq.requester);
    b.tag       = rq.tag;
    b.cancel    = 1'b1;
    send_q.push_back(b);
  endfunction

  int tag_next;

  function automatic request_t make_request(int r, int len, int cut);
    request_t rq;
    rq.requester = r;
    rq.tag       = pbd_rtag_t'(tag_next);
    tag_next     = (tag_next + 1) % 256;
    rq.start     = longint'({$urandom, $urandom}) & ((64'd1 << CNT_W) - 1);
    rq.len       = len;
    rq.cut       = cut;
    for (int n = 0; n < len + WARMUP; n++) begin
      pbd_sample_t s;
      s.i = 12'($urandom);
      s.q = 12'($urandom);
      rq.raw.push_back(s);
      rq.gap.push_back($urandom_range(299) == 0);
      rq.unc.push_back($urandom_range(399) == 0);
      rq.corr.push_back($urandom_range(299) == 0);
    end
    return rq;
  endfunction

  // Beats of two requests in chunk order: both together, or interleaved
  function automatic void queue_pair(request_t a, request_t b, logic interleave);
    int pos[2];
    int stop[2];
    int turn;
    request_t rq[2];
    rq[0] = a;
    rq[1] = b;
    pos   = '{0, 0};
    for (int s = 0; s < 2; s++) stop[s] = (rq[s].cut < 0) ? rq[s].len + WARMUP : rq[s].cut;
    if (!interleave) begin
      for (int s = 0; s < 2; s++) begin
        queue_beats(rq[s], 0, stop[s]);
        if (rq[s].cut >= 0) queue_cancel(rq[s]);
      end
      return;
    end
    turn = $urandom_range(1);
    while (pos[0] < stop[0] || pos[1] < stop[1]) begin
      int chunk;
      int upto;
      if (pos[turn] >= stop[turn]) turn = 1 - turn;
      chunk = (pos[turn] == 0) ? FIRST_LEN : CHUNK_LEN;
      upto  = (pos[turn] + chunk < stop[turn]) ? pos[turn] + chunk : stop[turn];
      queue_beats(rq[turn], pos[turn], upto);
      pos[turn] = upto;
      if (pos[turn] >= stop[turn] && rq[turn].cut >= 0) queue_cancel(rq[turn]);
      // Skip a turn now and then, as a requester that is not ready would
      if ($urandom_range(3) != 0) turn = 1 - turn;
    end
  endfunction

  // ==========================================================================
  // Output checker
  // ==========================================================================

  int ready_pct;
  int out_count [2];

  always @(negedge clk) begin
    fs_ready[0] = ($urandom_range(99) < ready_pct);
    fs_ready[1] = ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < 2; r++) begin
        if (fs_valid[r] && fs_ready[r]) begin
          pbd_fs_beat_t e;
          outputs++;
          out_count[r]++;
          if (first_out_cycle < 0) first_out_cycle = cycles;
          last_out_cycle = cycles;
          recorded[int'(fs.tag)].push_back(fs);
          if (fs.ecc_corrected) corr_outputs++;
          if (expected[r].size() == 0) begin
            fail($sformatf("requester %0d: unexpected output tag %h", r, fs.tag));
          end else begin
            e = expected[r].pop_front();
            if (e.cancel) begin
              if (!fs.cancel || fs.tag !== e.tag) begin
                fail($sformatf(
                     "requester %0d: expected end marker for tag %h, got tag %h cancel %b",
                     r,
                     e.tag,
                     fs.tag,
                     fs.cancel
                     ));
              end
            end else if (fs !== e) begin
              fail($sformatf(
                   "requester %0d: got tag %h cnt %h (%0d, %0d) gap %b unc %b corr %b last %b cancel %b",
                   r,
                   fs.tag,
                   fs.cnt,
                   $signed(
                       fs.sample.i
                   ),
                   $signed(
                       fs.sample.q
                   ),
                   fs.gap,
                   fs.ecc_uncorrectable,
                   fs.ecc_corrected,
                   fs.last,
                   fs.cancel
                   ));
              $display("      expected tag %h cnt %h (%0d, %0d) gap %b unc %b corr %b last %b",
                       e.tag, e.cnt, $signed(e.sample.i), $signed(e.sample.q), e.gap,
                       e.ecc_uncorrectable, e.ecc_corrected, e.last);
            end
          end
        end
      end
    end
  end

  task automatic wait_idle();
    int n;
    n = 0;
    while ((send_q.size() != 0 || expected[0].size() != 0 || expected[1].size() != 0)
           && n < 100000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 100000) fail("outputs missing");
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    request_t pairs[$];
    errors          = 0;
    cycles          = 0;
    outputs         = 0;
    corr_outputs    = 0;
    tag_next        = 0;
    out_count       = '{0, 0};
    raw_valid       = 1'b0;
    raw             = '0;
    fs_ready        = '0;
    cfg             = '0;
    bank            = '0;
    first_raw_cycle = -1;
    first_out_cycle = -1;

    // Sets 0 and 1: moderate random taps; sets 2 and 3: full-range taps that saturate
    for (int s = 0; s < MF_SETS; s++) begin
      for (int t = 0; t < MF_UNIQUE; t++) begin
        if (s < 2) cfg.mf_coef[s][t] = 16'($signed($urandom_range(0, 8000)) - 4000);
        else cfg.mf_coef[s][t] = 16'($urandom);
      end
    end

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Every set, both epochs, interleaved and not, with backpressure
    for (int phase = 0; phase < 8; phase++) begin
      bank[0].mf_sel = 2'(phase);
      bank[1].mf_sel = 2'(phase + 1);
      valid_pct = (phase % 2 == 0) ? 100 : 70;
      ready_pct = (phase % 3 == 0) ? 100 : 60;
      for (int n = 0; n < 4; n++) begin
        request_t a;
        request_t b;
        int       len_a;
        int       len_b;
        len_a = $urandom_range(1, 400);
        len_b = $urandom_range(1, 400);
        a = make_request(0, len_a,
                         ($urandom_range(4) == 0) ? $urandom_range(0, len_a + WARMUP - 1) : -1);
        b = make_request(1, len_b,
                         ($urandom_range(4) == 0) ? $urandom_range(0, len_b + WARMUP - 1) : -1);
        model(a);
        model(b);
        queue_pair(a, b, n % 2);
        // The same pair again under new tags, in the other order mode
        if (a.cut < 0 && b.cut < 0) begin
          request_t a2;
          request_t b2;
          a2 = a;
          b2 = b;
          a2.tag = pbd_rtag_t'(tag_next);
          b2.tag = pbd_rtag_t'((tag_next + 1) % 256);
          tag_next = (tag_next + 2) % 256;
          model(a2);
          model(b2);
          queue_pair(a2, b2, !(n % 2));
          pairs.push_back(a);
          pairs.push_back(a2);
          pairs.push_back(b);
          pairs.push_back(b2);
        end
        wait_idle();
      end
    end

    // Interleaved and separate runs of the same data give the same outputs
    for (int p = 0; p + 1 < pairs.size(); p += 2) begin
      pbd_fs_beat_t x[$];
      pbd_fs_beat_t y[$];
      x = recorded[int'(pairs[p].tag)];
      y = recorded[int'(pairs[p+1].tag)];
      if (x.size() != y.size()) fail("interleaved and separate runs differ in length");
      else begin
        for (int k = 0; k < x.size(); k++) begin
          if (x[k].sample !== y[k].sample || x[k].cnt !== y[k].cnt) begin
            fail($sformatf("tags %h and %h differ at output %0d", pairs[p].tag, pairs[p+1].tag, k));
            break;
          end
        end
      end
      recorded.delete(int'(pairs[p].tag));
      recorded.delete(int'(pairs[p+1].tag));
    end

    // Rate from the first output to the last, and latency of the first output
    begin
      request_t a;
      int       span;
      int       latency;
      valid_pct = 100;
      ready_pct = 100;
      a = make_request(0, 2000, -1);
      model(a);
      first_raw_cycle = -1;
      first_out_cycle = -1;
      queue_beats(a, 0, a.len + WARMUP);
      wait_idle();
      span    = last_out_cycle - first_out_cycle;
      latency = first_out_cycle - first_raw_cycle;
      $display(
          "rate: %0d outputs, %0d cycles from the first output to the last, %0.3f cycles per output",
          a.len, span, real'(span) / real'(a.len - 1));
      $display("latency: first output %0d cycles after the first raw beat (limit %0d)", latency,
               LATENCY_LIMIT);
      if (span > 2 * (a.len - 1)) fail("slower than one output per 2 cycles");
      if (latency > LATENCY_LIMIT) fail("first output later than the latency limit");
    end

    $display("outputs checked %0d (requester 0: %0d, requester 1: %0d), same-data pairs %0d",
             outputs, out_count[0], out_count[1], pairs.size() / 2);
    $display("outputs with a corrected error in the window %0d", corr_outputs);
    if (corr_outputs == 0) fail("no corrected error reached an output");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
