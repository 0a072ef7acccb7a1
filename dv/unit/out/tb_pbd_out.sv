// ============================================================================
// tb_pbd_out.sv : pbd_out unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_pbd_out;
  import pbd_pkg::*;

  localparam int unsigned RING_SIZE = 8;
  localparam logic [39:0] RPT_BASE = 40'h20_0000_0040;
  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned OUT_BUDGET = 300;
  localparam int unsigned BUDGET_SLOTS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  pbd_static_t            cfg;
  logic                   ctx_valid;
  logic                   ctx_ready;
  pbd_dec_item_t          ctx;
  logic                   pay_valid;
  logic                   pay_ready;
  pbd_pay_beat_t          pay;
  logic            [15:0] rpt_cons;
  logic            [15:0] rpt_prod;
  logic                   aw_valid;
  logic                   aw_ready;
  pbd_axi_a_t             aw;
  logic                   w_valid;
  logic                   w_ready;
  pbd_axi_w_t             w;
  logic                   b_valid;
  logic                   b_ready;
  pbd_axi_b_t             b;
  logic                   report_event;
  logic                   error_event;
  pbd_epoch_evt_t         retire;
  pbd_counters_t          counters;
  pbd_stage_stat_t        stat;

  pbd_out u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .ctx_valid_i   (ctx_valid),
      .ctx_ready_o   (ctx_ready),
      .ctx_i         (ctx),
      .pay_valid_i   (pay_valid),
      .pay_ready_o   (pay_ready),
      .pay_i         (pay),
      .rpt_cons_i    (rpt_cons),
      .rpt_prod_o    (rpt_prod),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready),
      .aw_o          (aw),
      .w_valid_o     (w_valid),
      .w_ready_i     (w_ready),
      .w_o           (w),
      .b_valid_i     (b_valid),
      .b_ready_o     (b_ready),
      .b_i           (b),
      .report_event_o(report_event),
      .error_event_o (error_event),
      .retire_o      (retire),
      .counters_o    (counters),
      .stat_o        (stat)
  );

  // ==========================================================================
  // Failure and watchdog
  // ==========================================================================

  int unsigned cycle;

  task automatic fail(input string msg);
    $display("TEST FAILED %s (cycle %0d)", msg, cycle);
    $fatal(1, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT)
      fail($sformatf("cycle watchdog, %0d reports consumed, pbd_out state %0d", consumed, u_dut.state_q));
  end

  // ==========================================================================
  // Write memory model
  // ==========================================================================

  logic [63:0] mem [logic [39:0]];
  int unsigned aw_ready_pct = 60;
  int unsigned w_ready_pct  = 60;
  int unsigned b_delay_max  = 20;
  int unsigned error_pct    = 0;
  int unsigned open_bursts;
  int unsigned max_open_bursts;
  int unsigned axi_errors;

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    int unsigned sent;
  } burst_t;

  burst_t      aw_queue[$];
  int unsigned b_due   [$];
  bit          b_err   [$];

  always @(posedge clk) begin
    aw_ready <= ($urandom_range(99) < aw_ready_pct);
    w_ready  <= ($urandom_range(99) < w_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (aw_valid && aw_ready) begin
        burst_t bu;
        if (aw.id != AXI_ID_OUT) fail("AW id");
        if (aw.len > 8'd15) fail("AW longer than 16 beats");
        if ((aw.addr & 40'hFFF) + 40'(aw.len) * 8 + 8 > 40'h1000) fail("AW crosses 4 KB");
        bu.addr  = aw.addr;
        bu.beats = int'(aw.len) + 1;
        bu.sent  = 0;
        aw_queue.push_back(bu);
        open_bursts++;
        if (open_bursts > max_open_bursts) max_open_bursts = open_bursts;
      end
      if (w_valid && w_ready) begin
        if (aw_queue.size() == 0) fail("W beat before its AW");
        if (w.strb != 8'hFF) fail("partial strobe");
        mem[aw_queue[0].addr+40'(aw_queue[0].sent*8)] = w.data;
        aw_queue[0].sent++;
        if (w.last != (aw_queue[0].sent == aw_queue[0].beats)) fail("WLAST misplaced");
        if (w.last) begin
          void'(aw_queue.pop_front());
          b_due.push_back(cycle + $urandom_range(b_delay_max));
          b_err.push_back($urandom_range(99) < error_pct);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      if (b_valid && b_ready) begin
        b_valid <= 1'b0;
        open_bursts--;
      end
      if ((!b_valid || b_ready) && b_due.size() > 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        b_valid <= 1'b1;
        b.id    <= AXI_ID_OUT;
        b.resp  <= b_err.pop_front() ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && b_valid && b_ready && b.resp != AXI_RESP_OKAY) axi_errors++;
  end

  // ==========================================================================
  // Slots and their expected results
  // ==========================================================================

  // Payload, CRCs and report results of every slot come from the case file,
  // the remaining context fields are drawn here
  typedef struct {
    bit          decoded;
    bit          syndrome_ok;
    bit          crc_ok;
    int unsigned iterations;
    bit          ecc_corrected;
    bit          ecc_uncorrectable;
    logic [63:0] words[$];
  } block_t;

  typedef struct {
    pbd_ctx_t    ctx;
    int unsigned pay_slot;
    logic [39:0] pay_base;
    int unsigned flip;
    bit          crc_ok;
    bit          syndrome_ok;
    bit          good;
    int unsigned iterations;
    int unsigned cb_failed;
    bit          ecc_corrected;
    bit          ecc_uncorrectable;
    block_t      blocks[$];
    logic [63:0] written[$];
  } item_t;

  item_t       sent[$];
  int unsigned slots_total;

  // Bases aligned to each slot size, the 512-byte one deliberately not
  function automatic logic [39:0] base_of(input int unsigned pay_slot);
    case (pay_slot)
      1:       return 40'h30_0001_0400;
      2:       return 40'h30_0002_0800;
      3:       return 40'h30_0003_0200;
      default: return 40'h30_0000_0078;
    endcase
  endfunction

  function automatic int unsigned slot_bytes(input int unsigned pay_slot);
    return (pay_slot == 1) ? 1024 : (pay_slot == 2) ? 2048 : 512;
  endfunction

  task automatic read_cases();
    string       path;
    int          fd;
    int          fields[14];
    int unsigned words;
    pbd_reason_e reasons[10];
    reasons = '{
        RSN_NONE,
        RSN_PARITY,
        RSN_FETCH,
        RSN_UNSUPPORTED,
        RSN_LATE,
        RSN_OVERLAP,
        RSN_GAP,
        RSN_OVERFLOW,
        RSN_FLUSH,
        RSN_NOT_DETECTED
    };
    if (!$value$plusargs("cases=%s", path)) fail("no +cases file");
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    void'($fscanf(fd, "%d", slots_total));
    for (int unsigned n = 0; n < slots_total; n++) begin
      item_t it;
      for (int field = 0; field < 14; field++) void'($fscanf(fd, "%d", fields[field]));
      it.ctx = '0;
      void'(std::randomize(it.ctx));
      it.ctx.seq               = SEQ_W'(n);
      it.ctx.reason            = reasons[fields[1]];
      it.ctx.llr_zero          = fields[2][0];
      it.ctx.desc.a_bits       = A_W'(fields[3]);
      it.ctx.code.bg2          = fields[4][0];
      it.ctx.code.cb_last      = CB_W'(fields[5]);
      it.ctx.code.known        = 4'(fields[6]);
      it.ctx.code.kprime       = K_W'(fields[7]);
      it.ctx.dec               = '0;
      it.pay_slot              = fields[0];
      it.pay_base              = base_of(fields[0]);
      it.flip                  = fields[8];
      it.crc_ok                = fields[9][0];
      it.syndrome_ok           = fields[10][0];
      it.good                  = fields[11][0];
      it.iterations            = fields[12];
      it.cb_failed             = fields[13];
      it.ecc_corrected         = it.ctx.ecc_corrected;
      it.ecc_uncorrectable     = it.ctx.ecc_uncorrectable;
      if (fields[3] != 0) begin
        for (int unsigned block = 0; block <= fields[5]; block++) begin
          block_t bl;
          int     values[5];
          for (int field = 0; field < 5; field++) void'($fscanf(fd, "%d", values[field]));
          bl.decoded           = values[0][0];
          bl.syndrome_ok       = values[1][0];
          bl.crc_ok            = values[2][0];
          bl.iterations        = values[3];
          bl.ecc_corrected     = ($urandom_range(99) < 5);
          bl.ecc_uncorrectable = ($urandom_range(99) < 3);
          for (int unsigned word = 0; word < values[4]; word++) begin
            logic [63:0] value;
            void'($fscanf(fd, "%h", value));
            bl.words.push_back(value);
          end
          it.ecc_corrected     |= bl.ecc_corrected;
          it.ecc_uncorrectable |= bl.ecc_uncorrectable;
          it.blocks.push_back(bl);
        end
      end
      void'($fscanf(fd, "%d", words));
      for (int unsigned word = 0; word < words; word++) begin
        logic [63:0] value;
        void'($fscanf(fd, "%h", value));
        it.written.push_back(value);
      end
      sent.push_back(it);
    end
    $fclose(fd);
  endtask

  function automatic pbd_outcome_e outcome_of(input pbd_reason_e reason, input bit good);
    case (reason)
      RSN_NONE: return good ? OUT_GOOD : OUT_BAD;
      RSN_PARITY, RSN_FETCH, RSN_UNSUPPORTED, RSN_LATE, RSN_OVERLAP: return OUT_REJECTED;
      RSN_GAP, RSN_OVERFLOW: return OUT_DROPPED;
      RSN_FLUSH: return OUT_FLUSHED;
      RSN_NOT_DETECTED: return OUT_NOT_DETECTED;
      default: return OUT_REJECTED;
    endcase
  endfunction

  int unsigned expect_count[OUT_COUNTERS];

  function automatic logic [255:0] expected_report(input item_t it, input bit axi_error,
                                                   input int unsigned index);
    logic [255:0] rpt;
    pbd_ctx_t c;
    c = it.ctx;
    rpt = '0;
    // word 0
    rpt[47:0] = c.desc.start;
    rpt[62:48] = c.desc.user_tag;
    rpt[63] = c.epoch;
    // word 1
    rpt[79:64] = c.desc.superframe;
    rpt[82:80] = outcome_of(c.reason, it.good);
    rpt[86:83] = c.reason;
    rpt[87] = it.good;
    rpt[88] = it.crc_ok;
    rpt[89] = it.syndrome_ok;
    rpt[90] = c.fin.esn0_valid && c.reason != RSN_NOT_DETECTED;
    rpt[91] = c.det.decision == DET_COLLISION;
    rpt[92] = c.fin.uw_ok;
    rpt[93] = it.ecc_corrected;
    rpt[94] = it.ecc_uncorrectable;
    rpt[95] = axi_error;
    rpt[100:96] = c.fin.uw_errors;
    rpt[106:101] = 6'(it.iterations);
    rpt[108:107] = c.desc.modulation;
    rpt[109] = c.code.bg2;
    rpt[117:110] = c.code.zc;
    if (c.est.drift > 16'sd511) rpt[127:118] = 10'sd511;
    else if (c.est.drift < -16'sd511) rpt[127:118] = -10'sd511;
    else rpt[127:118] = c.est.drift[9:0];
    // word 2
    rpt[143:128] = c.fin.esn0;
    rpt[159:144] = c.est.timing;
    rpt[175:160] = c.est.freq;
    rpt[191:176] = c.est.phase;
    // word 3
    rpt[207:192] = 16'(index);
    rpt[223:208] = c.det.peak;
    rpt[239:224] = c.det.second;
    rpt[243:240] = 4'(it.cb_failed);
    rpt[247:244] = c.code.cb_last;
    return rpt;
  endfunction

  // ==========================================================================
  // Item source
  // ==========================================================================

  int unsigned ctx_gap_pct = 30;
  bit          budget_mode;
  int unsigned drained;

  task automatic send_item(input pbd_dec_item_t item, input logic [63:0] words[$]);
    while ($urandom_range(99) < ctx_gap_pct) @(negedge clk);
    ctx_valid = 1'b1;
    ctx       = item;
    while (!ctx_ready) @(negedge clk);
    @(negedge clk);
    ctx_valid = 1'b0;
    ctx       = '0;
    for (int unsigned wi = 0; wi < words.size(); wi++) begin
      while ($urandom_range(99) < ctx_gap_pct) begin
        pay_valid = 1'b0;
        @(negedge clk);
      end
      pay_valid = 1'b1;
      pay.data  = words[wi];
      pay.last  = (wi + 1 == words.size());
      while (!pay_ready) @(negedge clk);
      @(negedge clk);
    end
    pay_valid = 1'b0;
  endtask

  longint unsigned slot_taken[int unsigned];

  always @(posedge clk) begin
    if (rst_n && ctx_valid && ctx_ready && !slot_taken.exists(int'(ctx.ctx.seq))) begin
      slot_taken[int'(ctx.ctx.seq)] = cycle;
    end
  end

  initial begin
    ctx_valid = 1'b0;
    pay_valid = 1'b0;
    ctx       = '0;
    pay       = '0;
    wait (rst_n);
    // Stimulus changes at the falling edge, a transfer happens at the next rising
    // edge when ready is seen high at the falling edge
    @(negedge clk);
    for (int unsigned n = 0; n < slots_total; n++) begin
      pbd_dec_item_t item;
      logic [63:0]   none[$];

      // Slot size and base are static, so they change only with pbd_out idle
      if ((sent[n].pay_slot != cfg.pay_slot) || (n == slots_total - BUDGET_SLOTS)) begin
        drained = n;
        while (consumed != n || u_dut.state_q != u_dut.ST_IDLE) @(negedge clk);
        cfg.pay_slot = 2'(sent[n].pay_slot);
        cfg.pay_base = sent[n].pay_base;
        if (n == slots_total - BUDGET_SLOTS) begin
          budget_mode  = 1'b1;
          ctx_gap_pct  = 0;
          aw_ready_pct = 100;
          w_ready_pct  = 100;
          b_delay_max  = 0;
          consume_pct  = 100;
        end
        $display("slot %0d: payload slot setting %0d, base %h, backpressure %s", n, cfg.pay_slot,
                 cfg.pay_base, budget_mode ? "off" : "on");
        @(negedge clk);
      end

      for (int unsigned block = 0; block < sent[n].blocks.size(); block++) begin
        item                       = '0;
        item.ctx                   = sent[n].ctx;
        item.ctx.ecc_corrected     = sent[n].blocks[block].ecc_corrected;
        item.ctx.ecc_uncorrectable = sent[n].blocks[block].ecc_uncorrectable;
        item.ctx.buf_valid         = 1'b0;
        item.block                 = CB_W'(block);
        item.decoded               = sent[n].blocks[block].decoded;
        item.ctx.dec.done          = sent[n].blocks[block].decoded;
        item.ctx.dec.syndrome_ok   = sent[n].blocks[block].syndrome_ok;
        item.ctx.dec.crc_ok        = sent[n].blocks[block].crc_ok;
        item.ctx.dec.iterations    = ITER_W'(sent[n].blocks[block].iterations);
        send_item(item, sent[n].blocks[block].words);
      end

      // Flip one payload bit in the staging once it is held behind the ring
      if (sent[n].flip != 0) begin
        int unsigned p;
        while (u_dut.state_q != u_dut.ST_RING && u_dut.state_q != u_dut.ST_ADDR) @(negedge clk);
        p = sent[n].flip - 1;
        u_dut.u_stage.words_q[p/64][p%64] = !u_dut.u_stage.words_q[p/64][p%64];
        $display("staging bit %0d of word %0d flipped", p % 64, p / 64);
      end

      item          = '0;
      item.ctx      = sent[n].ctx;
      item.slot_end = 1'b1;
      send_item(item, none);
    end
  end

  // ==========================================================================
  // Software consumer
  // ==========================================================================

  int unsigned consumed;
  int unsigned consume_pct = 40;
  int unsigned retired;
  int unsigned events;
  bit          saw_full;
  int unsigned worst_single;

  always @(posedge clk) begin
    if (rst_n && retire.valid) retired <= retired + 1;
    if (rst_n && report_event) events <= events + 1;
    if (rst_n && 16'(rpt_prod - rpt_cons) > 16'(RING_SIZE)) fail("ring overrun");
    if (rst_n && 16'(rpt_prod - rpt_cons) == 16'(RING_SIZE)) saw_full <= 1'b1;
  end

  // pbd_out's own time for a slot: first item taken to its report event
  always @(posedge clk) begin
    if (rst_n && report_event && budget_mode) begin
      int unsigned  index;
      longint unsigned own;
      index = int'(rpt_prod);
      own   = cycle - slot_taken[index];
      $display("OUT_BUDGET slot %0d, C = %0d, A = %0d: %0d cycles from the first item to the report",
               index, sent[index].ctx.code.cb_last + 1, sent[index].ctx.desc.a_bits, own);
      if (sent[index].ctx.code.cb_last == '0) begin
        if (own > worst_single) worst_single = int'(own);
        if (own > OUT_BUDGET) fail($sformatf("slot %0d took %0d cycles, budget %0d", index, own,
                                             OUT_BUDGET));
      end
    end
  end

  task automatic check_entry(input int unsigned index);
    item_t it;
    logic [39:0] rpt_addr;
    logic [39:0] pay_addr;
    logic [255:0] got;
    logic [255:0] want;
    int unsigned slot;
    it       = sent[index];
    slot     = index % RING_SIZE;
    rpt_addr = RPT_BASE + 40'(slot * 32);
    pay_addr = it.pay_base + 40'(slot * slot_bytes(it.pay_slot));
    for (int i = 0; i < 4; i++) begin
      if (!mem.exists(rpt_addr + 40'(8 * i)))
        fail($sformatf("report %0d word %0d missing", index, i));
      got[64*i+:64] = mem[rpt_addr+40'(8*i)];
      mem.delete(rpt_addr + 40'(8 * i));
    end
    want = expected_report(it, got[95], index);
    if (got != want) fail($sformatf("report %0d mismatch\n got  %h\n want %h", index, got, want));
    foreach (it.written[wi]) begin
      if (!mem.exists(pay_addr + 40'(8 * wi)))
        fail($sformatf("payload %0d word %0d missing", index, wi));
      if (mem[pay_addr+40'(8*wi)] != it.written[wi])
        fail($sformatf(
             "payload %0d word %0d: %h, expected %h", index, wi, mem[pay_addr+40'(8*wi)],
             it.written[wi]));
      mem.delete(pay_addr + 40'(8 * wi));
    end
    for (int unsigned wi = 0; wi < slot_bytes(it.pay_slot) / 8; wi++) begin
      if (mem.exists(pay_addr + 40'(8 * wi))) fail($sformatf("stray payload word for %0d", index));
    end
    expect_count[CNT_REPORTS]++;
    case (pbd_outcome_e'(got[82:80]))
      OUT_GOOD:         expect_count[CNT_GOOD]++;
      OUT_BAD:          expect_count[CNT_BAD]++;
      OUT_NOT_DETECTED: expect_count[CNT_NOT_DETECTED]++;
      OUT_REJECTED:     expect_count[CNT_REJECTED]++;
      OUT_DROPPED:      expect_count[CNT_DROPPED]++;
      default:          expect_count[CNT_FLUSHED]++;
    endcase
    if (got[91]) expect_count[CNT_COLLISION]++;
    if (got[93] || got[94]) expect_count[CNT_ECC_FLAGGED]++;
    if (got[95]) axi_flagged++;
    if (got[87]) good_slots++;
    if (it.ctx.code.cb_last != '0) multi_slots++;
  endtask

  int unsigned axi_flagged;
  int unsigned good_slots;
  int unsigned multi_slots;
  bit          stall_consumer;

  initial begin
    rpt_cons = '0;
    consumed = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (!stall_consumer && rpt_prod != 16'(consumed) && $urandom_range(99) < consume_pct) begin
        check_entry(consumed);
        consumed++;
        rpt_cons <= 16'(consumed);
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    read_cases();
    cfg            = '0;
    cfg.enable     = 1'b1;
    cfg.rpt_base   = RPT_BASE;
    cfg.pay_base   = sent[0].pay_base;
    cfg.pay_slot   = 2'(sent[0].pay_slot);
    cfg.ring_size  = 16'(RING_SIZE);
    stall_consumer = 1'b1;
    axi_flagged    = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Ring full: the stage holds with a staged payload, then drains
    wait (rpt_prod == 16'(RING_SIZE));
    repeat (2000) @(posedge clk);
    if (rpt_prod != 16'(RING_SIZE)) fail("wrote past a full ring");
    if (stat.busy) fail("busy while waiting for ring space");
    stall_consumer = 1'b0;

    // Error responses and slow responses in the middle part
    wait (consumed >= 15);
    error_pct   = 10;
    b_delay_max = 60;
    wait (consumed >= 35);
    error_pct   = 0;
    b_delay_max = 20;
    wait (consumed == slots_total);
    repeat (100) @(posedge clk);

    if (max_open_bursts < 4) fail($sformatf("at most %0d bursts outstanding", max_open_bursts));
    if (max_open_bursts > 4) fail("more than four bursts outstanding");
    if (retired != slots_total || events != slots_total) fail("retire or report event count");
    expect_count[CNT_AXI_ERROR] = axi_errors;
    for (int i = 0; i < OUT_COUNTERS; i++) begin
      if (counters[i] != 32'(expect_count[i]))
        fail($sformatf("counter %0d is %0d, expected %0d", i, counters[i], expect_count[i]));
    end
    if (axi_errors == 0 || axi_flagged == 0) fail("no AXI error exercised");
    if (worst_single == 0) fail("no single-block slot measured against the budget");
    $display("reports %0d (%0d of several blocks), good %0d, bad %0d, axi errors %0d (%0d flagged), max bursts %0d",
             counters[CNT_REPORTS], multi_slots, counters[CNT_GOOD], counters[CNT_BAD], axi_errors,
             axi_flagged, max_open_bursts);
    $display("OUT_BUDGET worst %0d cycles for a single block without backpressure, budget %0d",
             worst_single, OUT_BUDGET);
    $display("TEST PASSED");
    $finish;
  end

endmodule
