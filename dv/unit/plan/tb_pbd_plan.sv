// ============================================================================
// tb_pbd_plan.sv : pbd_plan unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_pbd_plan;
  import pbd_pkg::*;

  localparam int unsigned RING_SIZE = 16;
  localparam logic [39:0] RING_BASE = 40'h12_3456_7F80;
  localparam int unsigned CYCLE_LIMIT = 3_000_000;
  localparam pbd_cnt_t WINDOW_LEAD = 48'(SEARCH_HALF + MF_HALF);
  localparam int unsigned INPUT_FIELDS = 6;
  localparam int unsigned CODE_FIELDS = 16;
  // One descriptor must be checked within the shortest slot at the top
  // symbol rate: 64 symbols of 12 cycles
  localparam int unsigned CHECK_BUDGET = 64 * 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  pbd_static_t           cfg;
  pbd_flush_t            flush;
  pbd_drop_t             drop;
  pbd_cnt_t              wr_cnt;
  logic                  wr_cnt_valid;
  logic           [15:0] desc_prod;
  logic           [15:0] desc_cons;
  logic                  ar_valid;
  logic                  ar_ready;
  pbd_axi_a_t            ar;
  logic                  r_valid;
  logic                  r_ready;
  pbd_axi_r_t            r;
  pbd_sf_req_t           sf_req;
  logic                  sf_ack;
  logic                  epoch;
  pbd_epoch_evt_t        issue;
  logic                  ctx_valid;
  logic                  ctx_ready;
  pbd_ctx_t              ctx;
  pbd_protect_t          protect;
  logic                  idle;

  pbd_plan u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .flush_i       (flush),
      .drop_i        (drop),
      .wr_cnt_i      (wr_cnt),
      .wr_cnt_valid_i(wr_cnt_valid),
      .desc_prod_i   (desc_prod),
      .desc_cons_o   (desc_cons),
      .ar_valid_o    (ar_valid),
      .ar_ready_i    (ar_ready),
      .ar_o          (ar),
      .r_valid_i     (r_valid),
      .r_ready_o     (r_ready),
      .r_i           (r),
      .sf_req_o      (sf_req),
      .sf_ack_i      (sf_ack),
      .epoch_i       (epoch),
      .issue_o       (issue),
      .ctx_valid_o   (ctx_valid),
      .ctx_ready_i   (ctx_ready),
      .ctx_o         (ctx),
      .protect_o     (protect),
      .idle_o        (idle)
  );

  // ==========================================================================
  // Failure and watchdog
  // ==========================================================================

  int unsigned cycle;
  int unsigned errors;

  task automatic fail(input string msg);
    $display("TEST FAILED %s (cycle %0d)", msg, cycle);
    $fatal(1, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  // ==========================================================================
  // Descriptor memory and read subordinate
  // ==========================================================================

  logic        [63:0] mem             [logic       [39:0]];
  bit                 error_slot      [RING_SIZE];
  bit                 error_high      [RING_SIZE];
  int unsigned        ready_pct = 60;
  int unsigned        rvalid_pct = 70;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
  } burst_t;

  burst_t bursts[$];
  int unsigned max_bursts_open;

  always @(posedge clk) begin
    ar_ready <= ($urandom_range(99) < ready_pct);
    if (ar_valid && ar_ready) begin
      burst_t b;
      if (ar.id != AXI_ID_PLAN) fail("AR id");
      if (ar.len > 8'd15) fail("AR longer than 16 beats");
      if ((ar.addr & 40'hFFF) + 40'(ar.len) * 8 + 8 > 40'h1000) fail("AR crosses 4 KB");
      if (ar.addr < RING_BASE || ar.addr + 40'(ar.len) * 8 + 8 > RING_BASE + RING_SIZE * 16)
        fail("AR outside the ring");
      if (ar.len[0] != 1'b1 || ar.addr[3:0] != 0) fail("AR not whole descriptors");
      b.addr  = ar.addr;
      b.beats = int'(ar.len) + 1;
      bursts.push_back(b);
    end
  end

  int unsigned beat_idx;
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid  <= 1'b0;
      beat_idx <= 0;
    end else begin
      if (r_valid && r_ready) begin
        if (beat_idx + 1 == bursts[0].beats) begin
          void'(bursts.pop_front());
          beat_idx = 0;
        end else begin
          beat_idx = beat_idx + 1;
        end
      end
      if ((!r_valid || r_ready)) begin
        if (bursts.size() > 0 && $urandom_range(99) < rvalid_pct) begin
          logic [39:0] a;
          int unsigned slot;
          a = bursts[0].addr + 40'(beat_idx) * 8;
          slot = int'((a - RING_BASE) >> 4);
          r_valid <= 1'b1;
          r.id <= AXI_ID_PLAN;
          r.data <= mem.exists(a) ? mem[a] : 64'hDEAD_BEEF_DEAD_BEEF;
          r.resp   <= (error_slot[slot] && a[3] == error_high[slot]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          r.last <= (beat_idx + 1 == bursts[0].beats);
        end else begin
          r_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Superframe responder (pbd_ctrl side)
  // ==========================================================================

  int unsigned        sf_requests;
  logic        [15:0] sf_first;
  logic        [15:0] sf_current;
  bit                 sf_seen;

  initial begin
    sf_ack = 1'b0;
    epoch = 1'b0;
    sf_seen = 0;
    sf_requests = 0;
    forever begin
      @(posedge clk);
      sf_ack <= 1'b0;
      if (rst_n && sf_req.valid && !sf_ack) begin
        repeat ($urandom_range(4)) @(posedge clk);
        if (!sf_req.valid) fail("superframe request dropped before ack");
        if (sf_requests == 0) sf_first = sf_req.superframe;
        sf_requests++;
        if (!sf_seen || sf_req.superframe != sf_current) begin
          epoch <= !epoch;
        end
        sf_seen    = 1;
        sf_current = sf_req.superframe;
        sf_ack <= 1'b1;
        @(posedge clk);
        sf_ack <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Expected contexts
  // ==========================================================================

  typedef struct {
    pbd_desc_t   desc;
    pbd_reason_e reason;
    bit          check_code;
    int          code[CODE_FIELDS];
    bit          epoch;
    bit          parity_good;
  } expect_t;

  expect_t            expected           [$];
  int unsigned        received;
  int unsigned        issued;
  bit                 model_epoch;
  bit                 model_sf_seen;
  logic        [15:0] model_sf;
  int unsigned        ready_ctx_pct = 70;

  // Doorbell writes that land while a fetch is in flight
  int unsigned        doorbell_in_fetch;
  logic        [15:0] prod_seen;
  always @(posedge clk) begin
    prod_seen <= desc_prod;
    if (rst_n && desc_prod != prod_seen && !idle) doorbell_in_fetch <= doorbell_in_fetch + 1;
  end

  always @(posedge clk) begin
    if (rst_n && issue.valid) issued <= issued + 1;
  end

  function automatic pbd_desc_t make_desc(input pbd_cnt_t start, input int nsym, input int pre,
                                          input int modulation, input int pilots, input int a_bits,
                                          input logic [15:0] superframe, input int tag);
    pbd_desc_t d;
    d            = '0;
    d.start      = start;
    d.nsym       = NSYM_W'(nsym);
    d.pre        = pbd_pre_e'(pre);
    d.modulation = pbd_mod_e'(modulation);
    d.pilots     = 1'(pilots);
    d.a_bits     = A_W'(a_bits);
    d.superframe = superframe;
    d.user_tag   = 15'(tag);
    d.parity     = ^d;
    return d;
  endfunction

  // Expected epoch in ring order: a parity-good entry with a new number flips it
  function automatic bit next_epoch(input bit parity_good, input logic [15:0] superframe);
    if (parity_good) begin
      if (!model_sf_seen || superframe != model_sf) model_epoch = !model_epoch;
      model_sf_seen = 1;
      model_sf      = superframe;
    end
    return model_epoch;
  endfunction

  int unsigned posted;
  int unsigned parity_good_posted;

  // Post one descriptor: waits for ring space, writes memory, rings the doorbell
  task automatic post(input pbd_desc_t d, input pbd_reason_e reason, input bit fetch_error = 0,
                      input bit check_code = 0, input int code[CODE_FIELDS] = '{default: 0});
    expect_t e;
    int unsigned slot;
    logic [39:0] a;
    while (16'(posted - desc_cons) >= RING_SIZE) @(posedge clk);
    slot             = posted % RING_SIZE;
    a                = RING_BASE + 40'(slot * 16);
    mem[a]           = d[63:0];
    mem[a+8]         = d[127:64];
    error_slot[slot] = fetch_error;
    error_high[slot] = 1'($urandom_range(1));
    e.desc           = d;
    e.reason         = reason;
    e.check_code     = check_code;
    e.code           = code;
    e.parity_good    = !fetch_error && (^d == 1'b0);
    e.epoch          = next_epoch(e.parity_good, d.superframe);
    expected.push_back(e);
    if (e.parity_good) parity_good_posted++;
    posted++;
    // Doorbell rung at a random time, often while a fetch is in flight
    repeat ($urandom_range(3)) @(posedge clk);
    desc_prod <= 16'(posted);
  endtask

  always @(posedge clk) begin
    ctx_ready <= ($urandom_range(99) < ready_ctx_pct);
  end

  always @(posedge clk) begin
    if (rst_n && ctx_valid && ctx_ready) begin
      expect_t e;
      if (expected.size() == 0) fail("context without descriptor");
      e = expected.pop_front();
      if (ctx.seq != SEQ_W'(received)) fail($sformatf("seq %0d, expected %0d", ctx.seq, received));
      if (ctx.desc != e.desc) fail($sformatf("descriptor mismatch on context %0d", received));
      if (ctx.reason != e.reason)
        fail($sformatf(
             "context %0d reason %s, expected %s", received, ctx.reason.name(), e.reason.name()));
      if (ctx.epoch != e.epoch) fail($sformatf("context %0d epoch %0d", received, ctx.epoch));
      if (e.reason == RSN_NONE && wr_cnt_valid &&
          ((wr_cnt - (e.desc.start - WINDOW_LEAD)) >> 47) != 0)
        fail($sformatf("context %0d released before its window", received));
      if (e.reason inside {RSN_PARITY, RSN_FETCH, RSN_UNSUPPORTED} && ctx.code != '0)
        fail($sformatf("context %0d carries code parameters", received));
      if (e.check_code) begin
        if (ctx.code.bg2 != 1'(e.code[1]) || ctx.code.ils != 3'(e.code[2]) ||
            ctx.code.zc != ZC_W'(e.code[3]) || ctx.code.kb != 5'(e.code[4]) ||
            ctx.code.kprime != K_W'(e.code[5]) || ctx.code.k != K_W'(e.code[6]) ||
            ctx.code.filler != K_W'(e.code[7]) || ctx.code.ncb != NCB_W'(e.code[8]) ||
            ctx.code.e != E_W'(e.code[9]) || ctx.code.data_syms != NSYM_W'(e.code[10]) ||
            ctx.code.qm != 3'(e.code[11]) || ctx.code.layers != LAYER_W'(e.code[12]) ||
            ctx.code.cb_last != CB_W'(e.code[13]) || ctx.code.known != 4'(e.code[14]) ||
            ctx.code.e_split != CB_W'(e.code[15]))
          fail($sformatf(
               "code mismatch on context %0d: got %p, expected %p", received, ctx.code, e.code));
      end
      received <= received + 1;
    end
  end

  // Protect pointer: oldest accepted queued context, compared when stable
  always @(posedge clk) begin
    if (rst_n && protect.valid && protect.start == '0) fail("protect pointer without start");
  end

  // ==========================================================================
  // Cycles per descriptor
  // ==========================================================================

  // A check runs from leaving idle to the context write, less the cycles
  // spent waiting for the superframe handshake
  int unsigned check_cycles;
  int unsigned check_max;
  int unsigned checks;
  int unsigned code_start;
  int unsigned code_max     [MAX_CB];
  int unsigned code_min     [MAX_CB];
  int unsigned code_seen    [MAX_CB];

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_dut.u_check.state_q) == 0) begin
        check_cycles <= 0;
      end else if (!sf_req.valid) begin
        check_cycles <= check_cycles + 1;
      end
      if (u_dut.u_check.check_done_o) begin
        checks <= checks + 1;
        if (check_cycles > check_max) check_max <= check_cycles;
        if (check_cycles > CHECK_BUDGET)
          fail($sformatf("descriptor checked in %0d cycles, budget %0d", check_cycles, CHECK_BUDGET
               ));
      end
      if (u_dut.u_check.u_code.start_i) code_start <= cycle;
      if (u_dut.u_check.u_code.done_o && !u_dut.u_check.u_code.unsupported_o) begin
        int unsigned blocks;
        int unsigned spent;
        blocks = int'(u_dut.u_check.u_code.code_o.cb_last);
        spent  = cycle - code_start;
        if (code_seen[blocks] == 0 || spent < code_min[blocks]) code_min[blocks] <= spent;
        if (spent > code_max[blocks]) code_max[blocks] <= spent;
        code_seen[blocks] <= code_seen[blocks] + 1;
      end
    end
  end

  // ==========================================================================
  // Write counter policy for the code phase
  // ==========================================================================

  // Hold the counter just past the window start of the oldest accepted context
  // not yet received, so no entry is ever late and each one is released in turn.
  bit follow_mode;
  always @(posedge clk) begin
    if (follow_mode) begin
      int unsigned k;
      k = 0;
      while (k < expected.size() && expected[k].reason != RSN_NONE) k++;
      if (k < expected.size()) begin
        wr_cnt       <= expected[k].desc.start - WINDOW_LEAD + 48'd5;
        wr_cnt_valid <= 1'b1;
      end
    end
  end

  task automatic wait_drained(input int unsigned limit = 200000);
    int unsigned t;
    t = 0;
    while (expected.size() != 0) begin
      @(posedge clk);
      t++;
      if (t > limit) fail($sformatf("contexts not drained, %0d left", expected.size()));
    end
  endtask

  task automatic wait_issued(input int unsigned count);
    int unsigned t;
    t = 0;
    while (issued < count) begin
      @(posedge clk);
      t++;
      if (t > 50000)
        fail($sformatf(
             "descriptors not checked: %0d of %0d, posted %0d, cons %0d, state %s",
             issued,
             count,
             posted,
             desc_cons,
             u_dut.u_check.state_q.name()
             ));
    end
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  pbd_cnt_t next_start;
  logic [15:0] sf_number;

  // The payload slot is static, so the instance is drained and disabled
  // around a change
  task automatic set_pay_slot(input int unsigned setting);
    wait_drained();
    cfg.enable = 1'b0;
    repeat (4) @(posedge clk);
    cfg.pay_slot = 2'(setting);
    repeat (4) @(posedge clk);
    cfg.enable = 1'b1;
  endtask

  task automatic code_phase(input string path, input bit fetch_errors = 1);
    int fd;
    int values[INPUT_FIELDS+CODE_FIELDS];
    int code[CODE_FIELDS];
    int fields;
    int count;
    pbd_desc_t d;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    follow_mode = 1;
    count = 0;
    forever begin
      fields = 0;
      for (int i = 0; i < INPUT_FIELDS + CODE_FIELDS; i++) begin
        if ($fscanf(fd, "%d", values[i]) == 1) fields++;
      end
      if (fields == 0) break;
      if (fields != INPUT_FIELDS + CODE_FIELDS)
        fail($sformatf("vector %0d has %0d fields", count, fields));
      for (int i = 0; i < CODE_FIELDS; i++) code[i] = values[INPUT_FIELDS+i];
      if (values[5] != int'(cfg.pay_slot)) set_pay_slot(values[5]);
      if (count % 50 == 0) sf_number = sf_number + 1;
      d = make_desc(next_start, values[0], values[1], values[2], values[3], values[4], sf_number,
                    count);
      // A few read error responses among them
      if (fetch_errors && $urandom_range(99) < 3) begin
        post(d, RSN_FETCH, 1);
      end else begin
        post(d, code[0] != 0 ? RSN_NONE : RSN_UNSUPPORTED, 0, code[0] != 0, code);
        if (code[0] != 0) next_start = next_start + 48'(2 * values[0]);
      end
      count++;
    end
    $fclose(fd);
    wait_drained();
    follow_mode = 0;
    $display("code phase: %0d descriptors", count);
  endtask

  task automatic set_count(input pbd_cnt_t value);
    wr_cnt       <= value;
    wr_cnt_valid <= 1'b1;
    @(posedge clk);
  endtask

  string vector_path;
  string guard_path;
  pbd_desc_t d;
  pbd_cnt_t base;
  int unsigned issued_base;

  initial begin
    cfg                = '0;
    cfg.desc_base      = RING_BASE;
    cfg.desc_size      = 16'(RING_SIZE);
    flush              = '0;
    drop               = '0;
    wr_cnt             = '0;
    wr_cnt_valid       = 1'b0;
    desc_prod          = '0;
    follow_mode        = 0;
    posted             = 0;
    parity_good_posted = 0;
    received           = 0;
    issued             = 0;
    model_epoch        = 0;
    model_sf_seen      = 0;
    sf_number          = 16'h0100;
    if (!$value$plusargs("vectors=%s", vector_path)) fail("no +vectors");
    if (!$value$plusargs("guard=%s", guard_path)) fail("no +guard");
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (ar_valid) fail("AR before enable");
    cfg.enable = 1'b1;

    // ------------------------------------------------------------------------
    // Parity-bad first descriptor: no superframe request, epoch unchanged
    // ------------------------------------------------------------------------
    next_start = 48'h0000_0010_0000;
    set_count(next_start - 48'd1000);
    d = make_desc(next_start, 200, 0, 1, 0, 100, 16'h00AA, 1);
    d.parity = !d.parity;
    post(d, RSN_PARITY);
    wait_issued(1);
    if (sf_requests != 0) fail("superframe request for a parity-bad descriptor");
    d = make_desc(next_start, 200, 0, 1, 0, 100, 16'h0055, 2);
    post(d, RSN_NONE);
    wait_issued(2);
    if (sf_requests != 1 || sf_first != 16'h0055) fail("first good descriptor did not commit");
    set_count(next_start);
    wait_drained();
    next_start = next_start + 48'd400;

    // ------------------------------------------------------------------------
    // Code parameters against the Python model, with ring wrap and backpressure
    // ------------------------------------------------------------------------
    code_phase(vector_path);

    // ------------------------------------------------------------------------
    // LLR row rule, base graph 1 forced
    // ------------------------------------------------------------------------
    // No descriptor reaches the rule through the rate rule of the graph
    // choice, so the choice is forced to base graph 1 on entries that it gives
    // to base graph 2. Expected values are those of the Python model under the
    // same force.
    force u_dut.u_check.u_code.bg2_select = 1'b0;
    code_phase(guard_path, 0);
    release u_dut.u_check.u_code.bg2_select;
    set_pay_slot(0);

    // ------------------------------------------------------------------------
    // Reject reasons with a fixed write counter
    // ------------------------------------------------------------------------
    base = next_start + 48'd100000;
    set_count(base);
    issued_base = issued;
    $display("phase start: issued %0d posted %0d received %0d", issued, posted, received);
    // late by one sample past the margin, and exactly at the margin
    d = make_desc(base - 48'(SBUF_DEPTH - LATE_MARGIN) + WINDOW_LEAD - 48'd1, 100, 0, 1, 0, 50,
                  sf_number, 10);
    post(d, RSN_LATE);
    d = make_desc(base - 48'(SBUF_DEPTH - LATE_MARGIN) + WINDOW_LEAD, 100, 0, 1, 0, 50, sf_number,
                  11);
    post(d, RSN_NONE);
    // touching, overlap by one sample, touching, and a slot entirely before
    next_start = base + 48'd2000;
    d = make_desc(next_start, 100, 0, 1, 0, 50, sf_number, 12);
    post(d, RSN_NONE);
    d = make_desc(next_start + 48'd199, 100, 0, 1, 0, 50, sf_number, 13);
    post(d, RSN_OVERLAP);
    d = make_desc(next_start + 48'd200, 100, 0, 1, 0, 50, sf_number, 14);
    post(d, RSN_NONE);
    d = make_desc(next_start - 48'd1000, 100, 0, 1, 0, 50, sf_number, 15);
    post(d, RSN_OVERLAP);
    next_start = next_start + 48'd400;
    // Release the accepted ones so the rejected ones behind them can leave
    wait_issued(issued_base + 6);
    set_count(next_start + 48'd10);
    // fetch error (parity not looked at), parity error
    d = make_desc(next_start, 100, 0, 1, 0, 50, sf_number, 15);
    post(d, RSN_FETCH, 1);
    d = make_desc(next_start, 100, 0, 1, 0, 50, sf_number, 16);
    d.parity = !d.parity;
    post(d, RSN_PARITY);
    // unsupported: short, long, rv, reserved, A = 0, K' > E, no data, K' above the smallest
    // E_r of two blocks, A one bit over the 512-byte slot
    d = make_desc(next_start, 63, 0, 1, 0, 8, sf_number, 17);
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 4097, 0, 1, 0, 8, sf_number, 18);
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 100, 0, 1, 0, 50, sf_number, 19);
    d.rv = 2'd1;
    d.parity = 1'b0;
    d.parity = ^d;
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 100, 0, 1, 0, 50, sf_number, 20);
    d.rsvd0 = 3'd2;
    d.parity = 1'b0;
    d.parity = ^d;
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 100, 0, 1, 0, 50, sf_number, 21);
    d.rsvd1 = 10'h200;
    d.parity = 1'b0;
    d.parity = ^d;
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 100, 0, 1, 0, 0, sf_number, 22);
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 100, 0, 0, 0, 60, sf_number, 23);
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 144, 3, 1, 0, 8, sf_number, 24);
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 415, 0, 3, 0, 2809, sf_number, 25);
    post(d, RSN_UNSUPPORTED);
    d = make_desc(next_start, 4096, 0, 3, 0, 4097, sf_number, 28);
    post(d, RSN_UNSUPPORTED);
    // unsupported and late: unsupported wins
    d = make_desc(base - 48'd20000, 63, 0, 1, 0, 8, sf_number, 26);
    post(d, RSN_UNSUPPORTED);
    // late and overlapping: late wins
    d = make_desc(base - 48'd20000, 100, 0, 1, 0, 50, sf_number, 27);
    post(d, RSN_LATE);
    wait_issued(issued_base + 20);
    set_count(next_start + 48'd10);
    wait_drained();

    // ------------------------------------------------------------------------
    // Entries across the 2^48 counter wrap, touching
    // ------------------------------------------------------------------------
    // Step towards the wrap in moves below 2^47 so the stored end ages out
    set_count(48'h7FFF_0000_0000);
    repeat (40) @(posedge clk);
    next_start = 48'hFFFF_FFFF_FF00;
    set_count(next_start - 48'd100);
    d = make_desc(next_start, 100, 0, 1, 0, 50, sf_number, 30);
    post(d, RSN_NONE);
    d = make_desc(next_start + 48'd200, 100, 0, 1, 0, 50, sf_number, 31);
    post(d, RSN_NONE);
    d = make_desc(next_start + 48'd399, 100, 0, 1, 0, 50, sf_number, 32);
    post(d, RSN_OVERLAP);
    d = make_desc(next_start + 48'd400, 100, 0, 1, 0, 50, sf_number, 33);
    post(d, RSN_NONE);
    wait_issued(issued_base + 24);
    set_count(next_start + 48'd500);
    wait_drained();
    next_start = next_start + 48'd600;

    // ------------------------------------------------------------------------
    // Idle for more than 2^47 samples: the stored end has aged out
    // ------------------------------------------------------------------------
    set_count(next_start + 48'd20000);
    repeat (40) @(posedge clk);
    set_count(next_start + 48'h8000_0000_1000);
    repeat (40) @(posedge clk);
    // This start reads as before the old end modulo 2^48, yet is accepted
    d = make_desc(next_start + 48'h8000_0000_2000, 100, 0, 1, 0, 50, sf_number, 34);
    post(d, RSN_NONE);
    wait_issued(issued_base + 25);
    set_count(next_start + 48'h8000_0000_2000);
    wait_drained();
    next_start = next_start + 48'h8000_0000_3000;

    // ------------------------------------------------------------------------
    // Drop and flush marks on queued contexts, protect pointer
    // ------------------------------------------------------------------------
    ready_ctx_pct = 0;
    repeat (3) @(posedge clk);
    set_count(next_start - 48'd1000);
    issued_base = issued;
    $display("phase start: issued %0d posted %0d received %0d", issued, posted, received);
    for (int i = 0; i < 4; i++) begin
      d = make_desc(next_start + 48'(i * 200), 100, 0, 1, 0, 50, sf_number, 40 + i);
      post(d, (i == 1) ? RSN_OVERFLOW : RSN_NONE);
    end
    wait_issued(issued_base + 4);
    if (!protect.valid || protect.seq != SEQ_W'(received) ||
        protect.start != next_start - WINDOW_LEAD)
      fail("protect pointer does not name the oldest accepted context");
    drop.valid  <= 1'b1;
    drop.seq    <= SEQ_W'(received + 1);
    drop.reason <= RSN_OVERFLOW;
    @(posedge clk);
    drop <= '0;
    // Windows of the first three have begun, the fourth has not
    set_count(next_start + 48'd450);
    repeat (40) @(posedge clk);
    expected[0].reason = RSN_FLUSH;
    expected[2].reason = RSN_FLUSH;
    flush.start  <= 1'b1;
    flush.active <= 1'b1;
    @(posedge clk);
    flush.start <= 1'b0;
    repeat (5) @(posedge clk);
    flush.active <= 1'b0;
    // The flush keeps the stored end: an overlapping entry is still rejected
    d = make_desc(next_start + 48'd500, 100, 0, 1, 0, 50, sf_number, 45);
    post(d, RSN_OVERLAP);
    wait_issued(issued_base + 5);
    ready_ctx_pct = 70;
    set_count(next_start + 48'd700);
    wait_drained();

    repeat (50) @(posedge clk);
    if (!idle) fail("not idle at the end");
    if (issued != posted) fail($sformatf("issued %0d of %0d", issued, posted));
    if (sf_requests != parity_good_posted)
      fail(
          $sformatf(
          "%0d superframe requests for %0d parity-good descriptors", sf_requests, parity_good_posted
          ));
    if (doorbell_in_fetch == 0) fail("no doorbell write during a fetch");
    for (int i = 0; i < MAX_CB; i++) begin
      if (code_seen[i] == 0) fail($sformatf("no supported descriptor with %0d blocks", i + 1));
      $display("code parameters, C = %0d: %0d descriptors, %0d to %0d cycles", i + 1, code_seen[i],
               code_min[i], code_max[i]);
    end
    $display("checks %0d, at most %0d cycles per descriptor, budget %0d", checks, check_max,
             CHECK_BUDGET);
    $display("contexts %0d, superframe requests %0d, doorbells during a fetch %0d", received,
             sf_requests, doorbell_in_fetch);
    $display("TEST PASSED");
    $finish;
  end

endmodule
