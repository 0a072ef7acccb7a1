// ============================================================================
// tb_pbd_out.sv : pbd_out unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_pbd_out;
  import pbd_pkg::*;

  localparam int unsigned RING_SIZE = 8;
  localparam logic [39:0] RPT_BASE = 40'h20_0000_0040;
  localparam logic [39:0] PAY_BASE = 40'h30_0000_0078;
  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned CONTEXTS = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  pbd_static_t            cfg;
  logic                   ctx_valid;
  logic                   ctx_ready;
  pbd_ctx_t               ctx;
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
    if (cycle > CYCLE_LIMIT) fail($sformatf("cycle watchdog, %0d reports consumed", consumed));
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
  // Reference model
  // ==========================================================================

  typedef struct {
    pbd_ctx_t    ctx;
    bit          has_payload;
    logic [63:0] words[$];
    int unsigned words_a;
    bit          recheck_ok;
    bit          flip;
    int unsigned flip_bit;
  } item_t;

  item_t items[$];

  function automatic logic [23:0] crc24a(input bit bits[$]);
    logic [23:0] crc;
    crc = '0;
    foreach (bits[i]) begin
      bit fb;
      fb  = crc[23] ^ bits[i];
      crc = {crc[22:0], 1'b0};
      if (fb) crc = crc ^ 24'h864CFB;
    end
    return crc;
  endfunction

  // Bit n lands in byte n/8 at bit 7 - n mod 8 of the little-endian word
  function automatic int unsigned bit_pos(input int unsigned n);
    return (n / 64) * 64 + ((n % 64) / 8) * 8 + 7 - (n % 8);
  endfunction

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
    bit good;
    pbd_ctx_t c;
    c = it.ctx;
    good = it.has_payload && c.dec.syndrome_ok && c.dec.crc_ok && it.recheck_ok && !c.llr_zero;
    rpt = '0;
    // word 0
    rpt[47:0] = c.desc.start;
    rpt[62:48] = c.desc.user_tag;
    rpt[63] = c.epoch;
    // word 1
    rpt[79:64] = c.desc.superframe;
    rpt[82:80] = outcome_of(c.reason, good);
    rpt[86:83] = c.reason;
    rpt[87] = good;
    rpt[88] = c.dec.crc_ok;
    rpt[89] = c.dec.syndrome_ok;
    rpt[90] = c.fin.esn0_valid && c.reason != RSN_NOT_DETECTED;
    rpt[91] = c.det.decision == DET_COLLISION;
    rpt[92] = c.fin.uw_ok;
    rpt[93] = c.ecc_corrected;
    rpt[94] = c.ecc_uncorrectable;
    rpt[95] = axi_error;
    rpt[100:96] = c.fin.uw_errors;
    rpt[106:101] = c.dec.iterations;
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
    rpt[251:240] = c.desc.a_bits;
    return rpt;
  endfunction

  // ==========================================================================
  // Context source
  // ==========================================================================

  int unsigned ctx_gap_pct = 30;
  int unsigned flip_at = 8;

  function automatic item_t make_item(input int unsigned n);
    item_t it;
    bit bits[$];
    logic [23:0] crc;
    int unsigned a_bits;
    int unsigned kprime;
    int unsigned words_k;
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
    it.ctx = '0;
    void'(std::randomize(it.ctx));
    it.ctx.reason = ($urandom_range(99) < 55) ? RSN_NONE : reasons[$urandom_range(9)];
    if (n == flip_at) it.ctx.reason = RSN_NONE;
    it.has_payload  = (it.ctx.reason == RSN_NONE);
    it.ctx.dec.done = it.has_payload;
    it.flip         = 0;
    it.recheck_ok   = 1;
    it.words_a      = 0;
    if (it.has_payload) begin
      a_bits                 = (n % 5 == 0) ? 2792 : $urandom_range(1, 2792);
      kprime                 = a_bits + 24;
      it.ctx.desc.a_bits     = A_W'(a_bits);
      it.ctx.code.kprime     = K_W'(kprime);
      it.ctx.dec.crc_ok      = ($urandom_range(99) < 85);
      it.ctx.dec.syndrome_ok = ($urandom_range(99) < 85);
      it.ctx.llr_zero        = ($urandom_range(99) < 5);
      for (int unsigned i = 0; i < a_bits; i++) bits.push_back(1'($urandom_range(1)));
      crc = crc24a(bits);
      for (int i = 23; i >= 0; i--) bits.push_back(crc[i]);
      // Some decoder outputs whose CRC bits do not match, as after an upset
      if ($urandom_range(99) < 5) begin
        bits[a_bits+$urandom_range(23)] ^= 1'b1;
        it.recheck_ok = 0;
      end
      words_k = (kprime + 63) / 64;
      it.words_a = (a_bits + 63) / 64;
      for (int unsigned wi = 0; wi < words_k; wi++) it.words.push_back('0);
      foreach (bits[i]) begin
        int unsigned p;
        p = bit_pos(i);
        it.words[p/64][p%64] = bits[i];
      end
      if (n == flip_at) begin
        it.flip       = 1;
        it.flip_bit   = $urandom_range(a_bits - 1);
        it.recheck_ok = 0;
      end
    end
    return it;
  endfunction

  item_t sent[$];

  initial begin
    ctx_valid = 1'b0;
    pay_valid = 1'b0;
    ctx       = '0;
    pay       = '0;
    wait (rst_n);
    // Stimulus changes at the falling edge, a transfer happens at the next rising
    // edge when ready is seen high at the falling edge
    @(negedge clk);
    for (int unsigned n = 0; n < CONTEXTS; n++) begin
      item_t it;
      it = make_item(n);
      sent.push_back(it);
      while ($urandom_range(99) < ctx_gap_pct) @(negedge clk);
      ctx_valid = 1'b1;
      ctx       = it.ctx;
      while (!ctx_ready) @(negedge clk);
      @(negedge clk);
      ctx_valid = 1'b0;
      ctx       = '0;
      if (it.has_payload) begin
        for (int unsigned wi = 0; wi < it.words.size(); wi++) begin
          while ($urandom_range(
              99
          ) < ctx_gap_pct) begin
            pay_valid = 1'b0;
            @(negedge clk);
          end
          pay_valid = 1'b1;
          pay.data  = it.words[wi];
          pay.last  = (wi + 1 == it.words.size());
          while (!pay_ready) @(negedge clk);
          @(negedge clk);
        end
        pay_valid = 1'b0;
      end
      // Flip one payload bit in the staging once it is held behind the ring
      if (it.flip) begin
        int unsigned p;
        while (u_dut.state_q != u_dut.ST_RING && u_dut.state_q != u_dut.ST_ADDR) @(negedge clk);
        p = bit_pos(it.flip_bit);
        u_dut.u_stage.words_q[p/64][p%64] = !u_dut.u_stage.words_q[p/64][p%64];
        sent[n].words[p/64][p%64] = !sent[n].words[p/64][p%64];
        $display("staging bit %0d of word %0d flipped", p % 64, p / 64);
      end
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

  always @(posedge clk) begin
    if (rst_n && retire.valid) retired <= retired + 1;
    if (rst_n && report_event) events <= events + 1;
    if (rst_n && 16'(rpt_prod - rpt_cons) > 16'(RING_SIZE)) fail("ring overrun");
    if (rst_n && 16'(rpt_prod - rpt_cons) == 16'(RING_SIZE)) saw_full <= 1'b1;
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
    pay_addr = PAY_BASE + 40'(slot * 512);
    for (int i = 0; i < 4; i++) begin
      if (!mem.exists(rpt_addr + 40'(8 * i)))
        fail($sformatf("report %0d word %0d missing", index, i));
      got[64*i+:64] = mem[rpt_addr+40'(8*i)];
      mem.delete(rpt_addr + 40'(8 * i));
    end
    want = expected_report(it, got[95], index);
    if (got != want) fail($sformatf("report %0d mismatch\n got  %h\n want %h", index, got, want));
    if (it.has_payload) begin
      for (int unsigned wi = 0; wi < it.words_a; wi++) begin
        logic [63:0] word;
        word = it.words[wi];
        // Bits past A are written as zero
        for (int unsigned t = 0; t < 64; t++) begin
          if (wi * 64 + t >= it.ctx.desc.a_bits) word[bit_pos(t)] = 1'b0;
        end
        if (!mem.exists(pay_addr + 40'(8 * wi)))
          fail($sformatf("payload %0d word %0d missing", index, wi));
        if (mem[pay_addr+40'(8*wi)] != word)
          fail($sformatf(
               "payload %0d word %0d: %h, expected %h", index, wi, mem[pay_addr+40'(8*wi)], word));
        mem.delete(pay_addr + 40'(8 * wi));
      end
      if (it.flip && got[87]) fail("flipped staging bit not marked bad");
    end
    for (int unsigned wi = 0; wi < 64; wi++) begin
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
  endtask

  int unsigned axi_flagged;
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
    cfg            = '0;
    cfg.enable     = 1'b1;
    cfg.rpt_base   = RPT_BASE;
    cfg.pay_base   = PAY_BASE;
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
    wait (consumed >= 100);
    error_pct   = 10;
    b_delay_max = 60;
    wait (consumed >= 250);
    error_pct    = 0;
    b_delay_max  = 20;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    wait (consumed == CONTEXTS);
    repeat (100) @(posedge clk);

    if (max_open_bursts < 4) fail($sformatf("at most %0d bursts outstanding", max_open_bursts));
    if (max_open_bursts > 4) fail("more than four bursts outstanding");
    if (retired != CONTEXTS || events != CONTEXTS) fail("retire or report event count");
    expect_count[CNT_AXI_ERROR] = axi_errors;
    for (int i = 0; i < OUT_COUNTERS; i++) begin
      if (counters[i] != 32'(expect_count[i]))
        fail($sformatf("counter %0d is %0d, expected %0d", i, counters[i], expect_count[i]));
    end
    if (axi_errors == 0 || axi_flagged == 0) fail("no AXI error exercised");
    $display("reports %0d, good %0d, bad %0d, axi errors %0d (%0d flagged), max bursts %0d",
             counters[CNT_REPORTS], counters[CNT_GOOD], counters[CNT_BAD], axi_errors, axi_flagged,
             max_open_bursts);
    $display("TEST PASSED");
    $finish;
  end

endmodule
