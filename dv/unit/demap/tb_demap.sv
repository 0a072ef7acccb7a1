// ============================================================================
// tb_demap.sv : pbd_demap testbench against exact max-log LLRs
// ============================================================================

`timescale 1ns / 1ps

module tb_demap;

  import pbd_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned ABANDON_LIMIT = 100;
  localparam int unsigned IDLE_LIMIT = 5000;
  localparam int unsigned CYCLES_PER_SYMBOL = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  pbd_shadow_t [1:0] bank;
  pbd_flush_t        flush;
  logic ctx_valid_i, ctx_ready_o, ctx_valid_o, ctx_ready_i;
  pbd_ctx_t ctx_i, ctx_o;
  logic sym_valid_i, sym_ready_o, llr_valid_o, llr_ready_i;
  pbd_sym_beat_t   sym_i;
  pbd_llr_beat_t   llr_o;
  pbd_stage_stat_t stat;
  logic            flush_wait;

  pbd_demap dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bank_i     (bank),
      .flush_i    (flush),
      .ctx_valid_i(ctx_valid_i),
      .ctx_ready_o(ctx_ready_o),
      .ctx_i      (ctx_i),
      .sym_valid_i(sym_valid_i),
      .sym_ready_o(sym_ready_o),
      .sym_i      (sym_i),
      .ctx_valid_o(ctx_valid_o),
      .ctx_ready_i(ctx_ready_i),
      .ctx_o      (ctx_o),
      .llr_valid_o(llr_valid_o),
      .llr_ready_i(llr_ready_i),
      .llr_o      (llr_o),
      .stat_o     (stat),
      .flush_wait_o(flush_wait)
  );

  // ==========================================================================
  // Stimulus file
  // ==========================================================================

  typedef struct {
    int modulation;
    int nvar;
    int data_syms;
    int pre;
    int pilots;
    int base;
    // Flush plan and what the driver did
    bit has_flush;
    int flush_at;
    int flush_delay;
    int flush_extra;
    int flush_rx_count;
    bit flush_touch;
    bit flush_full;
    bit flush_rx;
    longint flush_cycle;
  } slot_t;

  slot_t slots[$];
  int in_i[$], in_q[$];
  real ex[$];
  int r1, r2, llr_scale;
  int  backpressure;
  // +hold=1: pbd_rrec takes nothing from the flush start until after the
  // flush has ended, as behind a held pbd_out
  int  hold;
  bit  hold_q = 1'b0;
  int  held_flushes = 0;
  int  held_busy_ends = 0;
  int  errors = 0;
  int  sign_errors = 0;
  int  compared = 0;
  int  flush_drops = 0;
  real worst = 0.0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR: %s", msg);
  endtask

  task automatic load(input string path);
    int fd, code, a, b;
    real l[4];
    string tag;
    slot_t st;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", path);
      $fatal(1);
    end
    code = $fscanf(fd, "C %d %d %d\n", r1, r2, llr_scale);
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "F") begin
        code = $fscanf(fd, "%d %d %d %d\n", st.flush_at, st.flush_delay, st.flush_extra,
                       st.flush_rx_count);
        st.has_flush = 1'b1;
        slots[$] = st;
        continue;
      end
      st = '{default: 0};
      code =
          $fscanf(fd, "%d %d %d %d %d\n", st.modulation, st.nvar, st.data_syms, st.pre, st.pilots);
      st.base = in_i.size();
      for (int m = 0; m < st.data_syms; m++) begin
        code = $fscanf(fd, "%d %d %f %f %f %f\n", a, b, l[0], l[1], l[2], l[3]);
        in_i.push_back(a);
        in_q.push_back(b);
        for (int n = 0; n < 4; n++) ex.push_back(l[n]);
      end
      slots.push_back(st);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================

  longint cycle = 0;
  longint first_out = -1;
  longint last_out = 0;
  int     beats_out = 0;
  int     rate_slots = 0;
  real    worst_rate = 0.0;
  always @(posedge clk) cycle <= cycle + 1;

  // Handshakes are judged at the falling edge, where both sides are settled
  task automatic wait_fire(ref logic valid, ref logic ready);
    forever begin
      @(negedge clk);
      if (valid && ready) break;
    end
    @(posedge clk);
    #1;
  endtask

  task automatic send_beat(input pbd_sym_beat_t beat);
    while (backpressure != 0 && $urandom_range(
        3
    ) == 0) begin
      sym_valid_i = 1'b0;
      @(posedge clk);
      #1;
    end
    sym_i       = beat;
    sym_valid_i = 1'b1;
    wait_fire(sym_valid_i, sym_ready_o);
    sym_valid_i = 1'b0;
  endtask

  function automatic pbd_sym_beat_t data_beat(input int n, input int m);
    pbd_sym_beat_t beat;
    beat          = '0;
    beat.index    = NSYM_W'(m);
    beat.last     = (m == slots[n].data_syms - 1);
    beat.symbol.i = 16'(in_i[slots[n].base+m]);
    beat.symbol.q = 16'(in_q[slots[n].base+m]);
    return beat;
  endfunction

  function automatic pbd_sym_beat_t drop_beat(input int m);
    pbd_sym_beat_t beat;
    beat            = '0;
    beat.index      = NSYM_W'(m);
    beat.last       = 1'b1;
    beat.fin.drop   = 1'b1;
    beat.fin.reason = RSN_FLUSH;
    return beat;
  endfunction

  task automatic send_ctx(input int n, input pbd_reason_e reason);
    pbd_ctx_t c;
    c                 = '0;
    c.seq             = SEQ_W'(n);
    c.desc.modulation = pbd_mod_e'(slots[n].modulation);
    c.desc.pre        = pbd_pre_e'(slots[n].pre);
    c.desc.pilots     = slots[n].pilots[0];
    c.code.data_syms  = NSYM_W'(slots[n].data_syms);
    c.code.qm         = 3'(slots[n].modulation + 1);
    c.trk.amp         = 16'd4096;
    c.trk.nvar        = 16'(slots[n].nvar);
    c.reason          = reason;
    ctx_i             = c;
    ctx_valid_i       = 1'b1;
    wait_fire(ctx_valid_i, ctx_ready_o);
    ctx_valid_i = 1'b0;
  endtask

  // The upstream stage ends a stream cut by the flush with a drop beat, and
  // offers later contexts either still unmarked, followed by a short stream
  // and a drop beat, or already marked as flushed.
  task automatic flush_rest(input int n);
    if (!slots[n].flush_full) begin
      int m;
      m = slots[n].flush_at + 1;
      for (int e = 0; e < slots[n].flush_extra && m < slots[n].data_syms - 1; e++) begin
        send_beat(data_beat(n, m));
        m++;
      end
      send_beat(drop_beat(m));
    end
    for (int r = 1; r <= slots[n].flush_rx_count; r++) begin
      slots[n+r].flush_rx = 1'b1;
      // Behind a held output the upstream stage holds only marked contexts
      if (r % 2 == 1 && hold == 0) begin
        send_ctx(n + r, RSN_NONE);
        send_beat(data_beat(n + r, 0));
        send_beat(drop_beat(1));
      end else begin
        send_ctx(n + r, RSN_FLUSH);
      end
    end
  endtask

  // The flush ends once the stage has been idle for 16 cycles. With +hold=1
  // the next stage takes nothing until after the flush end, and a stage busy
  // only with flushed or finished items for it (flush_wait_o) counts as idle.
  // The items are then checked as in every other run.
  task automatic flush_slot(input int n);
    int idle_run, waited;
    bit sent;
    repeat (slots[n].flush_delay) @(posedge clk);
    #1;
    slots[n].flush_touch = 1'b1;
    slots[n].flush_full  = (slots[n].flush_at >= slots[n].data_syms - 1);
    slots[n].flush_cycle = cycle;
    flush                = '{start: 1'b1, active: 1'b1};
    hold_q               = (hold != 0);
    @(posedge clk);
    #1;
    flush.start = 1'b0;
    sent        = 1'b0;
    fork
      begin
        flush_rest(n);
        sent = 1'b1;
      end
    join_none
    idle_run = 0;
    waited   = 0;
    while (idle_run < 16 || (hold == 0 && !sent)) begin
      @(posedge clk);
      #1;
      idle_run = (stat.busy && (hold == 0 || !flush_wait)) ? 0 : idle_run + 1;
      waited++;
      if (waited == IDLE_LIMIT) begin
        fail($sformatf("slot %0d: not idle %0d cycles into the flush", n, IDLE_LIMIT));
        break;
      end
    end
    if (hold != 0) begin
      held_flushes++;
      if (stat.busy) held_busy_ends++;
    end
    flush = '0;
    if (hold != 0) begin
      // The items wait on past the flush end, then go out in order, and a
      // stream cut by the flush must end soon after the release
      repeat (50) @(posedge clk);
      #1;
      slots[n].flush_cycle = cycle;
      hold_q = 1'b0;
    end
    wait (sent);
  endtask

  task automatic drive();
    int n;
    n = 0;
    while (n < slots.size()) begin
      int stop;
      send_ctx(n, RSN_NONE);
      stop = slots[n].data_syms - 1;
      if (slots[n].has_flush && slots[n].flush_at < stop) stop = slots[n].flush_at;
      for (int m = 0; m <= stop; m++) send_beat(data_beat(n, m));
      if (slots[n].has_flush) begin
        flush_slot(n);
        n += slots[n].flush_rx_count;
      end
      n++;
    end
  endtask

  always @(posedge clk) begin
    #1;
    ctx_ready_i <= !hold_q && ((backpressure == 0) || ($urandom_range(3) != 0));
    llr_ready_i <= !hold_q && ((backpressure == 0) || ($urandom_range(2) != 0));
  end

  // Contexts may leave ahead of the previous slot's last beat. Every beat is
  // recorded, so a beat that belongs to no stream is seen by the next one.
  pbd_ctx_t      ctx_seen  [$];
  pbd_llr_beat_t beat_seen [$];
  longint        beat_cycle[$];
  always @(negedge clk) begin
    if (rst_n && ctx_valid_o && ctx_ready_i) ctx_seen.push_back(ctx_o);
    if (rst_n && llr_valid_o && llr_ready_i) begin
      beat_seen.push_back(llr_o);
      beat_cycle.push_back(cycle);
    end
  end

  task automatic monitor();
    for (int n = 0; n < slots.size(); n++) begin
      longint slot_first;
      int qm;
      pbd_ctx_t c;
      wait (ctx_seen.size() != 0);
      c = ctx_seen.pop_front();
      if (c.seq != SEQ_W'(n)) fail($sformatf("slot %0d: context order", n));
      if (slots[n].flush_rx) begin
        if (c.reason != RSN_FLUSH)
          fail($sformatf("slot %0d: reason %0d for a context taken in a flush", n, c.reason));
        continue;
      end
      if (c.reason != RSN_NONE) begin
        if (!(slots[n].flush_touch && c.reason == RSN_FLUSH))
          fail($sformatf("slot %0d: unexpected reason %0d", n, c.reason));
        continue;
      end
      qm = slots[n].modulation + 1;
      slot_first = -1;
      for (int m = 0; m < slots[n].data_syms; m++) begin
        pbd_llr_beat_t beat;
        wait (beat_seen.size() != 0);
        beat = beat_seen.pop_front();
        last_out = beat_cycle.pop_front();
        if (first_out < 0) first_out = last_out;
        if (slot_first < 0) slot_first = last_out;
        beats_out++;
        if (int'(beat.count) != qm) fail($sformatf("slot %0d: count %0d", n, beat.count));
        if (beat.fin.drop) begin
          if (!slots[n].flush_touch) fail($sformatf("slot %0d: unexpected drop", n));
          if (!beat.last) fail($sformatf("slot %0d: drop beat without last", n));
          if (beat.fin.reason != RSN_FLUSH)
            fail($sformatf("slot %0d: drop reason %0d", n, beat.fin.reason));
          if (last_out - slots[n].flush_cycle > ABANDON_LIMIT)
            fail($sformatf(
                 "slot %0d: ended %0d cycles after the flush", n, last_out - slots[n].flush_cycle));
          flush_drops++;
          break;
        end
        if (beat.last && slots[n].flush_touch && !slots[n].flush_full)
          fail($sformatf("slot %0d: stream cut by the flush ended without a drop", n));
        if (beat.last != (m == slots[n].data_syms - 1))
          fail($sformatf("slot %0d symbol %0d: last flag", n, m));
        for (int b = 0; b < 4; b++) begin
          real e, clipped, got, err;
          e = ex[4*(slots[n].base+m)+b];
          clipped = (e > 31.0) ? 31.0 : (e < -31.0) ? -31.0 : e;
          got = real'($signed(beat.llr[b]));
          err = (got > clipped) ? got - clipped : clipped - got;
          if (b >= qm) begin
            if (beat.llr[b] != '0) fail($sformatf("slot %0d: unused LLR %0d nonzero", n, b));
            continue;
          end
          compared++;
          if (err > worst) worst = err;
          if ((e >= 1.0 && got <= 0.0) || (e <= -1.0 && got >= 0.0)) sign_errors++;
          if (err > 1.0 + 0.02 * (clipped < 0.0 ? -clipped : clipped))
            fail($sformatf(
                 "slot %0d (mod %0d nvar %0d) symbol %0d bit %0d: LLR %0d, model %0.2f",
                 n,
                 slots[n].modulation,
                 slots[n].nvar,
                 m,
                 b,
                 $signed(
                     beat.llr[b]
                 ),
                 e
                 ));
        end
      end
      // Rate within a slot, from its first LLR beat to its last
      if (backpressure == 0 && !slots[n].flush_touch && slots[n].data_syms > 1) begin
        real rate;
        rate = real'(last_out - slot_first) / real'(slots[n].data_syms - 1);
        rate_slots++;
        if (rate > worst_rate) worst_rate = rate;
        if (last_out - slot_first > CYCLES_PER_SYMBOL * (slots[n].data_syms - 1))
          fail($sformatf("slot %0d: %0.3f cycles per symbol", n, rate));
      end
    end
  endtask

  initial begin
    string path;
    if (!$value$plusargs("stim=%s", path)) path = "demap_stim.txt";
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    load(path);
    bank = '0;
    for (int e = 0; e < 2; e++) begin
      bank[e].apsk_r1   = 16'(r1);
      bank[e].apsk_r2   = 16'(r2);
      bank[e].llr_scale = 16'(llr_scale);
    end
    flush       = '0;
    ctx_valid_i = 1'b0;
    sym_valid_i = 1'b0;
    ctx_i       = '0;
    sym_i       = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    fork
      drive();
      monitor();
    join
    repeat (200) @(posedge clk);
    if (beat_seen.size() != 0 || ctx_seen.size() != 0)
      fail($sformatf("%0d beats and %0d contexts left over", beat_seen.size(), ctx_seen.size()));
    if (flush_drops != 0) $display("streams ended by a flush drop: %0d", flush_drops);
    $display("compared %0d LLRs, worst error %0.2f LSB, sign errors %0d", compared, worst,
             sign_errors);
    $display("cycles: %0d LLR beats from cycle %0d to %0d", beats_out, first_out, last_out);
    if (backpressure == 0)
      $display(
          "rate: at most %0.3f cycles per symbol within %0d slots (limit %0d)",
          worst_rate,
          rate_slots,
          CYCLES_PER_SYMBOL
      );
    if (sign_errors != 0) fail($sformatf("%0d sign errors", sign_errors));
    if (hold != 0) begin
      $display("held flushes: %0d, ended with the stage busy for the next stage: %0d",
               held_flushes, held_busy_ends);
      if (held_busy_ends == 0) fail("no held flush ended with the stage busy");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
