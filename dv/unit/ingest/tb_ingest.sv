// ============================================================================
// tb_ingest.sv : sample intake and read service against a model
// ============================================================================

module tb_ingest;

  import pbd_pkg::*;

  localparam int unsigned WATCHDOG = 600_000;
  localparam int unsigned REQUESTS = 120;
  localparam int unsigned WARMUP = 2 * MF_HALF;
  localparam int unsigned FIRST_LEN = CHUNK_LEN + WARMUP;
  localparam longint CNT_MASK = (64'd1 << CNT_W) - 1;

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

  pbd_static_t           cfg;
  pbd_flush_t            flush;
  logic                  scrub_tick;
  logic                  init_done;
  logic                  s_valid;
  logic                  s_ready;
  logic           [23:0] s_data;
  logic           [47:0] s_user;
  pbd_cnt_t              wr_cnt;
  logic                  wr_cnt_valid;
  logic                  gap_event;
  logic           [ 1:0] req_valid;
  logic           [ 1:0] req_ready;
  pbd_rd_req_t    [ 1:0] req;
  logic           [ 1:0] cancel;
  logic                  raw_valid;
  logic                  raw_ready;
  pbd_raw_beat_t         raw;
  pbd_protect_t   [ 2:0] protect;
  pbd_drop_t             drop;
  pbd_ecc_event_t        [INGEST_ECC_RAMS-1:0] ecc;

  pbd_ingest u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .flush_i        (flush),
      .scrub_tick_i   (scrub_tick),
      .init_done_o    (init_done),
      .s_axis_tvalid_i(s_valid),
      .s_axis_tready_o(s_ready),
      .s_axis_tdata_i (s_data),
      .s_axis_tuser_i (s_user),
      .wr_cnt_o       (wr_cnt),
      .wr_cnt_valid_o (wr_cnt_valid),
      .gap_event_o    (gap_event),
      .rd_req_valid_i (req_valid),
      .rd_req_ready_o (req_ready),
      .rd_req_i       (req),
      .rd_cancel_i    (cancel),
      .raw_valid_o    (raw_valid),
      .raw_ready_i    (raw_ready),
      .raw_o          (raw),
      .protect_i      (protect),
      .drop_o         (drop),
      .ecc_o          (ecc)
  );

  // ==========================================================================
  // Sample model
  // ==========================================================================

  typedef struct {
    logic [23:0] sample;
    logic                gap;
    logic                corrupt;
    logic                corrected;
  } word_t;

  word_t  written    [longint];
  longint skip_from  [$];
  longint skip_to    [$];
  longint next_cnt;
  longint sent_total;
  longint gap_floor;
  int     gaps_made;
  int     gap_events;
  int     write_pct;
  int     skip_next;
  logic   have_prev;

  function automatic longint wrap(longint value);
    return value & CNT_MASK;
  endfunction

  // Distance a - b modulo 2^48, as a signed number
  function automatic longint distance(longint a, longint b);
    longint d;
    d = wrap(a - b);
    if (d >= (64'd1 << (CNT_W - 1))) d -= (64'd1 << CNT_W);
    return d;
  endfunction

  // Counter passed over by a forward jump
  function automatic logic skipped(longint c);
    foreach (skip_from[k]) begin
      if (distance(c, skip_from[k]) >= 0 && distance(c, skip_to[k]) < 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Counters first to last meet a skipped range
  function automatic logic meets_skip(longint first, longint last);
    foreach (skip_from[k]) begin
      if (distance(first, skip_to[k]) < 0 && distance(last, skip_from[k]) >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Source: random stalls, optional counter jumps
  always @(posedge clk) begin
    if (rst_n && s_valid && s_ready) begin
      word_t w;
      w.sample = s_data;
      w.gap    = have_prev && (longint'(s_user) != next_cnt);
      w.corrupt = 1'b0;
      w.corrected = 1'b0;
      if (w.gap) gaps_made++;
      if (w.gap && distance(longint'(s_user), next_cnt) > 0) begin
        skip_from.push_back(next_cnt);
        skip_to.push_back(longint'(s_user));
      end
      written[longint'(s_user)] = w;
      written.delete(wrap(longint'(s_user) - SBUF_DEPTH));
      have_prev = 1'b1;
      next_cnt  = wrap(longint'(s_user) + 1);
      sent_total++;
    end
    if (rst_n && gap_event) gap_events++;
  end

  always @(negedge clk) begin
    if (rst_n && !(s_valid && !s_ready)) begin
      s_valid = ($urandom_range(99) < write_pct);
      s_data  = 24'($urandom);
      s_user  = 48'(wrap(next_cnt + skip_next));
      if (s_valid && skip_next != 0) begin
        gap_floor = wrap(next_cnt + skip_next);
        skip_next = 0;
      end
    end
  end

  // ==========================================================================
  // Request model and checker
  // ==========================================================================

  typedef struct {
    pbd_rtag_t tag;
    longint    start;
    int        len;
    int        emitted;
    logic      cancelled;
    logic      all_gap;
    logic      marked;
  } request_t;

  request_t open_req       [2] [$];
  int       tag_next;
  int       issued         [2];
  int       completed      [2];
  int       cancel_markers [2];
  int       cancels_sent   [2];
  int       beats;
  int       switches;
  int       last_requester;
  int       unc_beats;
  int       corr_beats;
  int       gap_beats;
  int       skip_beats;
  logic     requester_done [2];

  // Next request for requester r: overlapping windows near the write counter,
  // some ahead of it so that chunks wait for their samples.
  task automatic make_request(int r, output pbd_rd_req_t rq);
    longint base;
    longint low;
    int     len;
    case ($urandom_range(
        9
    ))
      0, 1, 2: len = $urandom_range(1, 40);
      3, 4, 5, 6: len = $urandom_range(41, 200);
      default: len = $urandom_range(201, 700);
    endcase
    base = wrap(next_cnt + $urandom_range(0, 600) - 1200);
    low  = wrap(next_cnt - 9000);
    if (distance(base - WARMUP / 2, low) < 0) base = wrap(low + WARMUP);
    if (have_prev && distance(base - WARMUP / 2, gap_floor) < 0)
      base = wrap(gap_floor + WARMUP / 2);
    rq.tag   = pbd_rtag_t'(tag_next);
    rq.start = 48'(base);
    rq.len   = RD_LEN_W'(len);
    tag_next = (tag_next + 1) % 256;
  endtask

  function automatic logic at_chunk_boundary(int emitted);
    if (emitted == 0) return 1'b1;
    if (emitted < FIRST_LEN) return 1'b0;
    return ((emitted - FIRST_LEN) % CHUNK_LEN) == 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && raw_valid && raw_ready) begin
      int       r;
      request_t h;
      r = int'(raw.requester);
      if (open_req[r].size() == 0) begin
        fail($sformatf(
             "requester %0d: beat with no open request (tag %h cancel %b)", r, raw.tag, raw.cancel
             ));
      end else begin
        h = open_req[r][0];
        if (raw.tag !== h.tag)
          fail($sformatf("requester %0d: tag %h, expected %h", r, raw.tag, h.tag));
        if (raw.cancel) begin
          if (!h.cancelled) fail($sformatf("requester %0d: end marker without a cancel", r));
          cancel_markers[r]++;
          void'(open_req[r].pop_front());
        end else begin
          longint c;
          int     total;
          total = h.len + WARMUP;
          c = wrap(h.start - MF_HALF + h.emitted);
          beats++;

          // Requesters change only at chunk boundaries
          if (last_requester >= 0 && last_requester != r) begin
            switches++;
            if (open_req[last_requester].size() > 0
                && !open_req[last_requester][0].cancelled
                && !at_chunk_boundary(
                    open_req[last_requester][0].emitted
                )) begin
              fail($sformatf(
                   "requester %0d interrupted inside a chunk at beat %0d",
                   last_requester,
                   open_req[last_requester][0].emitted
                   ));
            end
          end
          last_requester = r;

          if (longint'(raw.cnt) != c)
            fail($sformatf("requester %0d: cnt %h, expected %h", r, raw.cnt, c));
          if (raw.first !== (h.emitted == 0))
            fail($sformatf("requester %0d: first %b at beat %0d", r, raw.first, h.emitted));
          if (raw.last !== (h.emitted == total - 1)) begin
            fail($sformatf(
                 "requester %0d: last %b at beat %0d of %0d", r, raw.last, h.emitted, total));
          end
          if (distance(longint'(wr_cnt), c) <= 0 || !wr_cnt_valid) begin
            fail($sformatf("requester %0d: cnt %h not below wr_cnt %h", r, c, wr_cnt));
          end
          // The whole chunk must have been written before its first beat
          if (at_chunk_boundary(h.emitted)) begin
            int chunk;
            chunk = (h.emitted == 0) ? FIRST_LEN : CHUNK_LEN;
            if (chunk > total - h.emitted) chunk = total - h.emitted;
            if (distance(longint'(wr_cnt), c + chunk) < 0) begin
              fail($sformatf(
                   "requester %0d: chunk at %h served before %0d samples were written", r, c, chunk
                   ));
            end
          end
          // A request that meets skipped counters is marked from some beat
          // on, and at the latest from its first skipped counter
          if (raw.gap && !(written.exists(c) && written[c].gap)) open_req[r][0].marked = 1'b1;
          if (h.marked && !raw.gap) fail($sformatf("requester %0d: gap mark cleared at %h", r, c));
          if ((h.all_gap || skipped(c)) && !raw.gap) begin
            fail($sformatf("requester %0d: counter %h not marked as a gap", r, c));
          end
          if (raw.gap && !(written.exists(c) && written[c].gap) && !h.all_gap
              && !meets_skip(wrap(h.start - MF_HALF), wrap(h.start + h.len + MF_HALF - 1))) begin
            fail($sformatf("requester %0d: counter %h marked, but its request meets no jump", r, c));
          end
          if (skipped(c)) begin
            skip_beats++;
          end else if (!written.exists(c)) begin
            fail($sformatf("requester %0d: counter %h was never written", r, c));
          end else if (written[c].corrupt) begin
            unc_beats++;
            if (!raw.ecc_uncorrectable || raw.sample !== '0) begin
              fail($sformatf(
                   "counter %h: double error read as %h gap %b unc %b",
                   c,
                   raw.sample,
                   raw.gap,
                   raw.ecc_uncorrectable
                   ));
            end
          end else begin
            if (raw.sample !== written[c].sample || (!raw.gap && written[c].gap)
                || raw.ecc_uncorrectable !== 1'b0) begin
              fail($sformatf(
                   "counter %h: read %h gap %b unc %b, expected %h gap %b",
                   c,
                   raw.sample,
                   raw.gap,
                   raw.ecc_uncorrectable,
                   written[c].sample,
                   written[c].gap
                   ));
            end
            if (raw.gap) gap_beats++;
            if (written[c].corrected) corr_beats++;
            if (raw.ecc_corrected !== written[c].corrected) begin
              fail($sformatf(
                   "counter %h: corrected flag %b, expected %b",
                   c,
                   raw.ecc_corrected,
                   written[c].corrected
                   ));
            end
          end
          open_req[r][0].emitted++;
          if (raw.last) begin
            completed[r]++;
            void'(open_req[r].pop_front());
          end
        end
      end
    end
  end

  // Requester r: issue requests, sometimes cancel them part way
  task automatic requester(int r);
    for (int n = 0; n < REQUESTS; n++) begin
      pbd_rd_req_t rq;
      request_t    entry;
      int          wait_cycles;
      make_request(r, rq);
      // Driven and sampled at the falling edge, ready depends on state only
      @(negedge clk);
      req[r]       = rq;
      req_valid[r] = 1'b1;
      while (!req_ready[r]) @(negedge clk);
      @(posedge clk);
      entry.tag       = rq.tag;
      entry.start     = longint'(rq.start);
      entry.len       = int'(rq.len);
      entry.emitted   = 0;
      entry.cancelled = 1'b0;
      entry.all_gap   = 1'b0;
      entry.marked    = 1'b0;
      open_req[r].push_back(entry);
      issued[r]++;
      #1;
      req_valid[r] = 1'b0;
      req[r]       = 'x;

      // About one request in six is cancelled at a random point
      if ($urandom_range(5) == 0) begin
        wait_cycles = $urandom_range(0, 300);
        repeat (wait_cycles) @(posedge clk);
        #1;
        if (open_req[r].size() > 0 && open_req[r][$].tag == rq.tag) begin
          open_req[r][$].cancelled = 1'b1;
          cancels_sent[r]++;
          cancel[r] = 1'b1;
          @(posedge clk);
          #1;
          cancel[r] = 1'b0;
        end
      end
      // A request is open in the device until its final beat is issued
      forever begin
        @(negedge clk);
        if (req_ready[r]) break;
      end
    end
    requester_done[r] = 1'b1;
  endtask

  // One request, drained before the task returns
  task automatic one_request(int r, longint start, int len, logic all_gap);
    pbd_rd_req_t rq;
    request_t    entry;
    make_request(r, rq);
    rq.start = 48'(start);
    rq.len   = RD_LEN_W'(len);
    @(negedge clk);
    req[r]       = rq;
    req_valid[r] = 1'b1;
    while (!req_ready[r]) @(negedge clk);
    @(posedge clk);
    entry.tag       = rq.tag;
    entry.start     = start;
    entry.len       = len;
    entry.emitted   = 0;
    entry.cancelled = 1'b0;
    entry.all_gap   = all_gap;
    entry.marked    = 1'b0;
    open_req[r].push_back(entry);
    #1;
    req_valid[r] = 1'b0;
    drain();
    if (open_req[r].size() != 0) fail($sformatf("request at %h left open", start));
  endtask

  // A jump of the given size once the write counter has moved on by lead
  task automatic jump_after(int lead, int size, output longint from);
    repeat (lead) @(posedge clk);
    #1;
    from      = next_cnt;
    skip_next = size;
    @(posedge clk);
    #1;
  endtask

  logic ready_always;

  always @(negedge clk) begin
    raw_ready = ready_always || ($urandom_range(99) < 80);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int     drops;
  int     drop_seq;
  longint drop_wr_cnt;
  longint drop_next_cnt;
  longint drop_margin   [2];

  always @(posedge clk) begin
    if (rst_n && drop.valid) begin
      drops++;
      drop_seq      = int'(drop.seq);
      drop_wr_cnt   = longint'(wr_cnt);
      drop_next_cnt = next_cnt;
      if (drop.reason != RSN_OVERFLOW) fail("drop without the overflow reason");
    end
  end

  // A word read before its flip may still be in the read pipeline or the
  // output FIFO, so words just above a requester's position are left alone.
  function automatic logic in_flight(longint c);
    for (int r = 0; r < 2; r++) begin
      if (open_req[r].size() > 0) begin
        longint position;
        position = wrap(open_req[r][0].start - MF_HALF + open_req[r][0].emitted);
        if (distance(c, position) >= 0 && distance(c, position) < 16) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic flip_double(longint c);
    // Flip two bits of the stored word of counter c
    if (c[0]) begin
      u_dut.g_bank[1].u_bank.u_ram.mem_q[c[13:1]][3] = ~u_dut.g_bank[1].u_bank.u_ram.mem_q[c[13:1]][3];
      u_dut.g_bank[1].u_bank.u_ram.mem_q[c[13:1]][9] = ~u_dut.g_bank[1].u_bank.u_ram.mem_q[c[13:1]][9];
    end else begin
      u_dut.g_bank[0].u_bank.u_ram.mem_q[c[13:1]][3] = ~u_dut.g_bank[0].u_bank.u_ram.mem_q[c[13:1]][3];
      u_dut.g_bank[0].u_bank.u_ram.mem_q[c[13:1]][9] = ~u_dut.g_bank[0].u_bank.u_ram.mem_q[c[13:1]][9];
    end
    written[c].corrupt = 1'b1;
  endtask

  task automatic flip_single(longint c);
    // Flip one bit of the stored word of counter c
    if (c[0]) begin
      u_dut.g_bank[1].u_bank.u_ram.mem_q[c[13:1]][5] = ~u_dut.g_bank[1].u_bank.u_ram.mem_q[c[13:1]][5];
    end else begin
      u_dut.g_bank[0].u_bank.u_ram.mem_q[c[13:1]][5] = ~u_dut.g_bank[0].u_bank.u_ram.mem_q[c[13:1]][5];
    end
    written[c].corrected = 1'b1;
  endtask

  task automatic run_traffic();
    requester_done = '{1'b0, 1'b0};
    fork
      requester(0);
      requester(1);
      begin
        // Counter jumps and double errors while the requesters run
        for (int k = 0; k < 6; k++) begin
          repeat ($urandom_range(3000, 6000)) @(posedge clk);
          skip_next = $urandom_range(1, 50);
        end
      end
      begin
        for (int k = 0; k < 40; k++) begin
          longint c;
          repeat ($urandom_range(200, 800)) @(posedge clk);
          #1;
          c = wrap(next_cnt - $urandom_range(100, 400));
          if (written.exists(c) && !written[c].corrupt && !written[c].corrected && !in_flight(c))
            flip_double(c);
        end
      end
      begin
        // Single errors are corrected and flagged on every read
        for (int k = 0; k < 40; k++) begin
          longint c;
          repeat ($urandom_range(200, 800)) @(posedge clk);
          #1;
          c = wrap(next_cnt - $urandom_range(100, 400));
          if (written.exists(c) && !written[c].corrupt && !written[c].corrected && !in_flight(c))
            flip_single(c);
        end
      end
    join_any
    wait (requester_done[0] && requester_done[1]);
    disable fork;
  endtask

  task automatic drain();
    int n;
    n = 0;
    while ((open_req[0].size() != 0 || open_req[1].size() != 0) && n < 20000) begin
      @(posedge clk);
      n++;
    end
  endtask

  initial begin
    errors         = 0;
    cycles         = 0;
    cfg            = '0;
    flush          = '0;
    scrub_tick     = 1'b0;
    s_valid        = 1'b0;
    s_data         = '0;
    s_user         = '0;
    req_valid      = '0;
    req            = '0;
    cancel         = '0;
    protect        = '0;
    raw_ready      = 1'b0;
    ready_always   = 1'b0;
    have_prev      = 1'b0;
    skip_next      = 0;
    gaps_made      = 0;
    gap_events     = 0;
    sent_total     = 0;
    tag_next       = 0;
    drops          = 0;
    beats          = 0;
    switches       = 0;
    unc_beats      = 0;
    corr_beats     = 0;
    gap_beats      = 0;
    skip_beats     = 0;
    last_requester = -1;
    issued         = '{0, 0};
    completed      = '{0, 0};
    cancel_markers = '{0, 0};
    cancels_sent   = '{0, 0};
    // Counters start close to the 48-bit wrap
    next_cnt       = wrap(-longint'(3 * SBUF_DEPTH / 4));
    gap_floor      = next_cnt;
    write_pct      = 0;
    rst_n          = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n   = 1'b1;

    // No sample is taken during the buffer clear
    s_valid = 1'b1;
    s_user  = 48'(next_cnt);
    for (int n = 0; n < BANK_CLEAR; n++) begin
      @(posedge clk);
      if (s_ready && !init_done) fail("tready before the clear finished");
      if (init_done) break;
    end
    #1;
    s_valid = 1'b0;
    wait (init_done);
    $display("[%0d] sample buffer clear done", cycles);

    // Fill part of the buffer, then two requesters with random stalls
    write_pct = 60;
    repeat (3000) @(posedge clk);
    write_pct = 30;
    run_traffic();
    write_pct = 0;
    drain();
    if (open_req[0].size() != 0 || open_req[1].size() != 0) begin
      fail($sformatf("requests still open: %0d and %0d", open_req[0].size(), open_req[1].size()));
    end

    // Throughput: one requester, samples in place, no backpressure, no writes
    begin
      pbd_rd_req_t rq;
      request_t    entry;
      int          first_cycle;
      int          beats_before;
      make_request(0, rq);
      rq.start = 48'(wrap(next_cnt - 4200));
      rq.len = 4000;
      ready_always = 1'b1;
      @(negedge clk);
      req[0] = rq;
      req_valid[0] = 1'b1;
      while (!req_ready[0]) @(negedge clk);
      @(posedge clk);
      entry.tag = rq.tag;
      entry.start = longint'(rq.start);
      entry.len = 4000;
      entry.emitted = 0;
      entry.cancelled = 1'b0;
      entry.all_gap = 1'b0;
      entry.marked = 1'b0;
      open_req[0].push_back(entry);
      #1;
      req_valid[0] = 1'b0;
      beats_before = beats;
      first_cycle  = cycles;
      drain();
      $display("throughput: %0d beats in %0d cycles from request to last beat",
               beats - beats_before, cycles - first_cycle);
      if (cycles - first_cycle > 4032 + 20) fail("read service slower than one beat per cycle");
      ready_always = 1'b0;
    end

    // Flush with both requests open, one of them waiting for samples
    begin
      pbd_rd_req_t rq;
      for (int r = 0; r < 2; r++) begin
        make_request(r, rq);
        rq.start = 48'(wrap(next_cnt + 200 * r));
        rq.len = 300;
        req[r] = rq;
        req_valid[r] = 1'b1;
      end
      @(posedge clk);
      for (int r = 0; r < 2; r++) begin
        request_t entry;
        entry.tag = req[r].tag;
        entry.start = longint'(req[r].start);
        entry.len = 300;
        entry.emitted = 0;
        entry.cancelled = 1'b1;
        entry.all_gap = 1'b0;
        entry.marked = 1'b0;
        open_req[r].push_back(entry);
      end
      #1;
      req_valid = '0;
      write_pct = 100;
      repeat (250) @(posedge clk);
      #1;
      flush.start  = 1'b1;
      flush.active = 1'b1;
      @(posedge clk);
      #1;
      flush.start = 1'b0;
      repeat (20) @(posedge clk);
      #1;
      flush.active = 1'b0;
      write_pct = 0;
      drain();
      if (open_req[0].size() != 0 || open_req[1].size() != 0) fail("flush left requests open");
      // A cancel with nothing open emits nothing
      cancel = 2'b11;
      @(posedge clk);
      #1;
      cancel = '0;
    end

    // Requests inside the counters skipped by a jump, at full write rate
    begin
      longint from;
      longint first_from[5];
      int     skip_base;
      write_pct = 100;
      jump_after(100, 3000, from);
      repeat (400) @(posedge clk);
      write_pct = 0;
      skip_base = skip_beats;
      one_request(1, wrap(from + 1000), 500, 1'b1);
      if (skip_beats - skip_base != 500 + WARMUP) fail("whole request in a jump not read as skipped");

      // Five jumps push the first range out of the table. Requests that start
      // below its end are marked through the floor, written samples before it
      // included, and the run after it is not.
      write_pct = 100;
      for (int k = 0; k < 5; k++) jump_after(300, 600, first_from[k]);
      repeat (300) @(posedge clk);
      write_pct = 0;
      one_request(0, wrap(first_from[0] + 200), 300, 1'b1);
      one_request(1, wrap(first_from[0] - 250), 150, 1'b1);
      one_request(1, wrap(first_from[0] + 600 + 100), 150, 1'b0);
      one_request(0, wrap(first_from[4] + 600 + 60), 200, 1'b0);
    end

    // Overflow: the oldest holder is estim, then detect, then plan
    begin
      longint start_plan;
      longint start_det;
      int     seen;
      start_det  = wrap(next_cnt - 100);
      start_plan = wrap(next_cnt + 500);
      protect[0] = '{valid: 1'b1, seq: 8'd7, start: 48'(start_plan)};
      protect[1] = '{valid: 1'b1, seq: 8'd3, start: 48'(start_det)};
      protect[2] = '{valid: 1'b1, seq: 8'd2, start: 48'(wrap(next_cnt - 50))};
      #1;
      protect[2].valid = 1'b0;
      drops = 0;
      write_pct = 100;
      seen = 0;
      while (drops == 0 && seen < 2 * SBUF_DEPTH) begin
        @(posedge clk);
        seen++;
      end
      #1;
      if (drops != 1 || drop_seq != 3)
        fail($sformatf("drop %0d, seq %0d, expected seq 3", drops, drop_seq));
      drop_margin[0] = SBUF_DEPTH - distance(drop_wr_cnt, start_det);
      // The write of start + SBUF_DEPTH overwrites the protected start
      if (distance(drop_wr_cnt, start_det) > SBUF_DEPTH) begin
        fail($sformatf(
             "drop after the protected start was overwritten (wr_cnt - start = %0d)",
             distance(
                 drop_wr_cnt, start_det
             )
             ));
      end
      if (distance(drop_next_cnt, start_det) < SBUF_DEPTH - 4) begin
        fail($sformatf(
             "drop long before the limit (next - start = %0d)", distance(drop_next_cnt, start_det)
             ));
      end
      // The holder takes a while to advance: still one pulse
      repeat (40) @(posedge clk);
      #1;
      protect[1].valid = 1'b0;
      if (drops != 1) fail($sformatf("%0d drops for one slot", drops));
      while (drops == 1 && seen < 3 * SBUF_DEPTH) begin
        @(posedge clk);
        seen++;
      end
      #1;
      if (drops != 2 || drop_seq != 7) fail($sformatf("second drop %0d seq %0d", drops, drop_seq));
      drop_margin[1] = SBUF_DEPTH - distance(drop_wr_cnt, start_plan);
      if (distance(drop_wr_cnt, start_plan) > SBUF_DEPTH) begin
        fail($sformatf(
             "plan drop too late (wr_cnt - start = %0d)", distance(drop_wr_cnt, start_plan)));
      end
      protect   = '0;
      write_pct = 0;
    end

    repeat (50) @(posedge clk);
    $display("beats %0d, requester switches %0d, issued %0d/%0d, completed %0d/%0d", beats,
             switches, issued[0], issued[1], completed[0], completed[1]);
    $display("cancels %0d/%0d, end markers %0d/%0d, gap beats %0d, double-error beats %0d",
             cancels_sent[0], cancels_sent[1], cancel_markers[0], cancel_markers[1], gap_beats,
             unc_beats);
    $display("single-error beats %0d", corr_beats);
    $display("drop margins: detect slot %0d, plan slot %0d samples short of the buffer depth",
             drop_margin[0], drop_margin[1]);
    $display("gaps written %0d, gap events %0d, samples %0d, skipped counters read %0d", gaps_made,
             gap_events, sent_total, skip_beats);
    if (gaps_made != gap_events) fail("gap events differ from gaps written");
    if (longint'(wr_cnt) != next_cnt) fail("wr_cnt is not the last counter + 1");
    if (gap_beats == 0 || unc_beats == 0 || corr_beats == 0 || cancel_markers[0] == 0 || cancel_markers[1] == 0
        || switches == 0) begin
      fail("a case was not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  localparam int unsigned BANK_CLEAR = SBUF_DEPTH;

endmodule
