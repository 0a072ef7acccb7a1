// ============================================================================
// tb_track.sv : pbd_track testbench against the burst model
// ============================================================================

`timescale 1ns / 1ps

module tb_track;

  import pbd_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned ABANDON_LIMIT = 300;
  localparam int unsigned IDLE_LIMIT = 5000;
  // A drop position that stands for a context with a reason and no stream
  localparam int CTX_REASON = -2;
  localparam real PI = 3.141592653589793;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  pbd_shadow_t [1:0] bank;
  pbd_flush_t        flush;
  logic ctx_valid_i, ctx_ready_o, ctx_valid_o, ctx_ready_i;
  pbd_ctx_t ctx_i, ctx_o;
  logic sym_valid_i, sym_ready_o, sym_valid_o, sym_ready_i;
  pbd_sym_beat_t sym_i, sym_o;
  pbd_stage_stat_t stat;
  logic flush_wait;

  pbd_track dut (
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
      .sym_valid_o(sym_valid_o),
      .sym_ready_i(sym_ready_i),
      .sym_o      (sym_o),
      .stat_o     (stat),
      .flush_wait_o(flush_wait)
  );

  // ==========================================================================
  // Stimulus file
  // ==========================================================================

  typedef struct {
    int group;
    int nsym;
    int pre;
    int pilots;
    int modulation;
    int data_syms;
    int drop_at;
    int drop_reason;
    int esn0_q78;
    int uw_errors;
    int check;
    int sym_base;
    int data_base;
    // Flush plan and what the driver did
    int flush_at;
    int flush_delay;
    int flush_extra;
    int flush_rx_count;
    bit flush_touch;
    bit flush_full;
    bit flush_rx;
    longint flush_cycle;
    // Pull-in case: residual frequency and bound of freq in 2^-16
    bit pull_case;
    int pull_residual;
    int pull_bound;
  } burst_t;

  burst_t bursts[$];
  int in_i[$], in_q[$], ex_i[$], ex_q[$];
  int kp, ki, r1, r2, uw_thr;
  int backpressure;
  // +hold=1: pbd_demap takes nothing from the flush start until after the
  // flush has ended, as behind a held pbd_out
  int hold;
  bit hold_q = 1'b0;
  int held_flushes = 0;
  int held_busy_ends = 0;
  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR: %s", msg);
  endtask

  task automatic load(input string path);
    int fd, code, a, b;
    string  tag;
    burst_t bt;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open %s", path);
      $fatal(1);
    end
    code = $fscanf(fd, "C %d %d %d %d %d\n", kp, ki, r1, r2, uw_thr);
    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag == "L") begin
        code = $fscanf(fd, "%d %d\n", bt.pull_residual, bt.pull_bound);
        bt.pull_case = 1'b1;
        bursts[$] = bt;
        continue;
      end
      if (tag == "F") begin
        code = $fscanf(fd, "%d %d %d %d\n", bt.flush_at, bt.flush_delay, bt.flush_extra,
                       bt.flush_rx_count);
        bursts[$] = bt;
        continue;
      end
      bt = '{flush_at: -1, default: 0};
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          bt.group,
          bt.nsym,
          bt.pre,
          bt.pilots,
          bt.modulation,
          bt.data_syms,
          bt.drop_at,
          bt.drop_reason,
          bt.esn0_q78,
          bt.uw_errors,
          bt.check
      );
      bt.sym_base = in_i.size();
      bt.data_base = ex_i.size();
      for (int k = 0; k < bt.nsym; k++) begin
        code = $fscanf(fd, "%d %d\n", a, b);
        in_i.push_back(a);
        in_q.push_back(b);
      end
      for (int m = 0; m < bt.data_syms; m++) begin
        code = $fscanf(fd, "%d %d\n", a, b);
        ex_i.push_back(a);
        ex_q.push_back(b);
      end
      bursts.push_back(bt);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Driver
  // ==========================================================================

  longint first_in_cycle = -1;
  int monitor_n = 0;
  longint cycle = 0;
  logic ctx_in_fire, sym_in_fire, ctx_out_fire, sym_out_fire;
  pbd_ctx_t      ctx_out_seen;
  pbd_sym_beat_t sym_out_seen;

  // Handshakes as sampled at the clock edge
  always @(posedge clk) begin
    cycle        <= cycle + 1;
    ctx_in_fire  <= ctx_valid_i && ctx_ready_o;
    sym_in_fire  <= sym_valid_i && sym_ready_o;
    ctx_out_fire <= ctx_valid_o && ctx_ready_i;
    sym_out_fire <= sym_valid_o && sym_ready_i;
    ctx_out_seen <= ctx_o;
    sym_out_seen <= sym_o;
  end

  function automatic pbd_ctx_t make_ctx(input int n);
    pbd_ctx_t c;
    c                 = '0;
    c.seq             = SEQ_W'(n);
    c.desc.nsym       = NSYM_W'(bursts[n].nsym);
    c.desc.pre        = pbd_pre_e'(bursts[n].pre);
    c.desc.pilots     = bursts[n].pilots[0];
    c.desc.modulation = pbd_mod_e'(bursts[n].modulation);
    c.code.data_syms  = NSYM_W'(bursts[n].data_syms);
    c.code.qm         = 3'(bursts[n].modulation + 1);
    c.reason          = RSN_NONE;
    return c;
  endfunction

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
    if (first_in_cycle < 0) first_in_cycle = cycle;
    sym_valid_i = 1'b0;
  endtask

  function automatic pbd_sym_beat_t data_beat(input int n, input int k);
    pbd_sym_beat_t beat;
    beat          = '0;
    beat.index    = NSYM_W'(k);
    beat.last     = (k == bursts[n].nsym - 1);
    beat.symbol.i = 16'(in_i[bursts[n].sym_base+k]);
    beat.symbol.q = 16'(in_q[bursts[n].sym_base+k]);
    return beat;
  endfunction

  function automatic pbd_sym_beat_t drop_beat(input int k, input pbd_reason_e reason);
    pbd_sym_beat_t beat;
    beat            = '0;
    beat.index      = NSYM_W'(k);
    beat.last       = 1'b1;
    beat.fin.drop   = 1'b1;
    beat.fin.reason = reason;
    return beat;
  endfunction

  task automatic send_ctx(input int n, input pbd_reason_e reason);
    ctx_i        = make_ctx(n);
    ctx_i.reason = reason;
    ctx_valid_i  = 1'b1;
    wait_fire(ctx_valid_i, ctx_ready_o);
    ctx_valid_i = 1'b0;
  endtask

  // The upstream stage ends a stream cut by the flush with a drop beat, and
  // offers later contexts either still unmarked, followed by a short stream
  // and a drop beat, or already marked as flushed.
  task automatic flush_slot(input int n);
    int idle_run, waited;
    longint flush_start;
    bit sent;
    // A complete burst is flushed at an offset from its second to last data
    // symbol at the output, which sweeps the flush across the slot end.
    if (bursts[n].flush_at >= bursts[n].nsym - 1) begin
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!(sym_valid_o && int'(sym_o.index) == bursts[n].data_syms - 2 && !sym_o.last) &&
                 waited < IDLE_LIMIT);
      @(posedge clk);
      #1;
    end
    repeat (bursts[n].flush_delay) @(posedge clk);
    #1;
    // The stage may still hold earlier slots whose output has not ended,
    // and a flush abandons them as well.
    for (int b = monitor_n; b < n; b++) begin
      if (!bursts[b].flush_touch) begin
        bursts[b].flush_touch = 1'b1;
        bursts[b].flush_full  = 1'b1;
        bursts[b].flush_cycle = cycle;
      end
    end
    bursts[n].flush_touch = 1'b1;
    bursts[n].flush_full  = (bursts[n].flush_at >= bursts[n].nsym - 1);
    bursts[n].flush_cycle = cycle;
    flush_start           = cycle;
    flush                 = '{start: 1'b1, active: 1'b1};
    hold_q                = (hold != 0);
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
    // The flush ends once the stage has been idle for 16 cycles. With
    // +hold=1 the next stage takes nothing until after the flush end, and a
    // stage busy only with flushed or finished items for it (flush_wait_o)
    // counts as idle. The items are then checked as in every other run.
    idle_run = 0;
    waited   = 0;
    while (idle_run < 16 || (hold == 0 && !sent)) begin
      @(posedge clk);
      #1;
      idle_run = (stat.busy && (hold == 0 || !flush_wait)) ? 0 : idle_run + 1;
      waited++;
      if (waited == IDLE_LIMIT) begin
        fail($sformatf("burst %0d: not idle %0d cycles into the flush", n, IDLE_LIMIT));
        break;
      end
    end
    if (hold != 0) begin
      held_flushes++;
      if (stat.busy) held_busy_ends++;
    end
    flush = '0;
    if (hold != 0) begin
      // The items wait on past the flush end, then go out in order, and the
      // abandoned slots must end soon after the release
      repeat (50) @(posedge clk);
      #1;
      for (int b = 0; b <= n; b++) begin
        if (bursts[b].flush_touch && bursts[b].flush_cycle == flush_start) bursts[b].flush_cycle = cycle;
      end
      hold_q = 1'b0;
    end
    wait (sent);
  endtask

  // The upstream stage ends a stream cut by the flush with a drop beat, and
  // offers later contexts either still unmarked, followed by a short stream
  // and a drop beat, or already marked as flushed. Behind a held output it
  // holds only marked contexts.
  task automatic flush_rest(input int n);
    if (!bursts[n].flush_full) begin
      int k;
      k = bursts[n].flush_at + 1;
      for (int e = 0; e < bursts[n].flush_extra && k < bursts[n].nsym - 1; e++) begin
        send_beat(data_beat(n, k));
        k++;
      end
      send_beat(drop_beat(k, RSN_FLUSH));
    end
    for (int r = 1; r <= bursts[n].flush_rx_count; r++) begin
      bursts[n+r].flush_rx = 1'b1;
      if (r % 2 == 1 && hold == 0) begin
        send_ctx(n + r, RSN_NONE);
        send_beat(data_beat(n + r, 0));
        send_beat(data_beat(n + r, 1));
        send_beat(drop_beat(2, RSN_FLUSH));
      end else begin
        send_ctx(n + r, RSN_FLUSH);
      end
    end
  endtask

  task automatic drive();
    int n;
    n = 0;
    while (n < bursts.size()) begin
      int stop;
      if (bursts[n].drop_at == CTX_REASON) begin
        send_ctx(n, pbd_reason_e'(bursts[n].drop_reason));
        n++;
        continue;
      end
      send_ctx(n, RSN_NONE);
      stop = bursts[n].nsym - 1;
      if (bursts[n].flush_at >= 0 && bursts[n].flush_at < stop) stop = bursts[n].flush_at;
      for (int k = 0; k <= stop; k++) begin
        if (k == bursts[n].drop_at) begin
          send_beat(drop_beat(k, pbd_reason_e'(bursts[n].drop_reason)));
          break;
        end
        send_beat(data_beat(n, k));
      end
      if (bursts[n].flush_at >= 0) begin
        flush_slot(n);
        n += bursts[n].flush_rx_count;
      end
      n++;
    end
  endtask

  always @(posedge clk) begin
    #1;
    ctx_ready_i <= !hold_q && ((backpressure == 0) || ($urandom_range(3) != 0));
    sym_ready_i <= !hold_q && ((backpressure == 0) || ($urandom_range(2) != 0));
  end

  // ==========================================================================
  // Monitor and checks
  // ==========================================================================

  int flush_drops = 0;
  int trace_fd = 0;
  real budget = 0.0;
  real worst_stream = 0.0;
  int worst_stream_n = -1;
  longint stream_start = -1;
  real group_sum[int];
  int group_count[int];
  longint last_out_cycle, first_out_cycle;

  function automatic real wrap(input real angle);
    while (angle > PI) angle -= 2.0 * PI;
    while (angle < -PI) angle += 2.0 * PI;
    return angle;
  endfunction

  // Contexts may leave ahead of the previous slot's last beat. Every beat is
  // recorded, so a beat that belongs to no stream is seen by the next one.
  pbd_ctx_t      ctx_seen  [$];
  pbd_sym_beat_t beat_seen [$];
  longint        beat_cycle[$];
  always @(negedge clk) begin
    if (rst_n && ctx_valid_o && ctx_ready_i) ctx_seen.push_back(ctx_o);
    if (rst_n && sym_valid_o && sym_ready_i) begin
      beat_seen.push_back(sym_o);
      beat_cycle.push_back(cycle);
    end
  end

  // Every output value in order, for comparing two builds of the unit
  always @(negedge clk) begin
    logic signed [15:0] trace_i, trace_q;
    trace_i = sym_o.symbol.i;
    trace_q = sym_o.symbol.q;
    if (trace_fd != 0 && rst_n && ctx_valid_o && ctx_ready_i)
      $fdisplay(trace_fd, "C %0d %0d %0d %0d", ctx_o.seq, ctx_o.reason, ctx_o.trk.amp,
                ctx_o.trk.nvar);
    if (trace_fd != 0 && rst_n && sym_valid_o && sym_ready_i)
      $fdisplay(trace_fd, "S %0d %0d %0d %0d %h", sym_o.index, trace_i, trace_q, sym_o.last,
                sym_o.fin);
  end

  // A stream takes the cycles from the end of the one before it, or from
  // the first input beat, to its own last output beat.
  task automatic stream_rate(input int n, input int nsym, output real per_symbol);
    if (stream_start < 0) stream_start = first_in_cycle;
    per_symbol = real'(last_out_cycle - stream_start) / real'(nsym);
    if (per_symbol > worst_stream) begin
      worst_stream   = per_symbol;
      worst_stream_n = n;
    end
    if (budget > 0.0 && per_symbol > budget)
      fail($sformatf("burst %0d: %0.3f cycles per symbol against a budget of %0.2f", n,
                     per_symbol, budget));
    stream_start = last_out_cycle;
  endtask

  // ==========================================================================
  // Pull-in range
  // ==========================================================================

  // A pull-in burst is in lock when no 64-symbol block mean phase error after
  // its first PULL_SETTLE data symbols reaches half the decision limit. A
  // slip to a neighbouring point shows as a block mean of twice the limit.
  localparam int PULL_SETTLE = 256;

  int pull_fail_min[int];
  int pull_lock_max[int];
  int pull_bound_of[int];
  real pull_esn0_of[int];

  function automatic int pull_key(input burst_t bt);
    return bt.pre * 100000 + bt.modulation * 1000 + bt.esn0_q78 / 256;
  endfunction

  task automatic pull_result(input burst_t bt, input bit locked, input real settled);
    int key;
    int residual;
    key = pull_key(bt);
    residual = (bt.pull_residual < 0) ? -bt.pull_residual : bt.pull_residual;
    if (!pull_fail_min.exists(key)) begin
      pull_fail_min[key] = 1 << 30;
      pull_lock_max[key] = 0;
      pull_bound_of[key] = bt.pull_bound;
      pull_esn0_of[key]  = real'(bt.esn0_q78) / 256.0;
    end
    if (!locked && residual < pull_fail_min[key]) pull_fail_min[key] = residual;
    if (locked && residual > pull_lock_max[key]) pull_lock_max[key] = residual;
    $display("pull-in: P %0d mod %0d esn0 %0.2f dB residual %0d bound %0d worst settled block %0.2f deg %s",
             32 * (bt.pre + 1), bt.modulation, real'(bt.esn0_q78) / 256.0, bt.pull_residual,
             bt.pull_bound, settled * 180.0 / PI, locked ? "locked" : "NOT LOCKED");
    if (!locked && residual <= bt.pull_bound)
      fail($sformatf("pull-in: P %0d mod %0d esn0 %0.2f dB lost lock at residual %0d within the bound %0d",
                     32 * (bt.pre + 1), bt.modulation, real'(bt.esn0_q78) / 256.0,
                     bt.pull_residual, bt.pull_bound));
  endtask

  task automatic pull_summary();
    foreach (pull_fail_min[key]) begin
      int range;
      range = 0;
      // Largest residual locked below the first one lost
      for (int n = 0; n < bursts.size(); n++) begin
        int residual;
        residual = (bursts[n].pull_residual < 0) ? -bursts[n].pull_residual
                                                 : bursts[n].pull_residual;
        if (bursts[n].pull_case && pull_key(bursts[n]) == key
            && residual < pull_fail_min[key] && residual > range)
          range = residual;
      end
      $display("pull-in range: P %0d mod %0d at %0.1f dB, every burst locked up to %0d, first loss %s, bound %0d (2^-16 cycle per symbol)",
               32 * (key / 100000 + 1), (key % 100000) / 1000, pull_esn0_of[key], range,
               (pull_fail_min[key] == (1 << 30)) ? "none" : $sformatf("%0d", pull_fail_min[key]),
               pull_bound_of[key]);
    end
  endtask

  task automatic monitor();
    for (int n = 0; n < bursts.size(); n++) begin
      burst_t   bt;
      pbd_ctx_t c;
      int count, big, block_n;
      real amp_sum, block_sum, worst_block, settled_block, limit, stream_cycles;
      monitor_n = n;
      wait (ctx_seen.size() != 0);
      c  = ctx_seen.pop_front();
      bt = bursts[n];
      if (c.seq != SEQ_W'(n)) fail($sformatf("burst %0d: context order", n));
      if (bt.flush_rx) begin
        if (c.reason != RSN_FLUSH)
          fail($sformatf("burst %0d: reason %0d for a context taken in a flush", n, c.reason));
        continue;
      end
      if (bt.flush_touch && c.reason != RSN_NONE) begin
        if (c.reason != RSN_FLUSH)
          fail($sformatf("burst %0d: flushed with reason %0d", n, c.reason));
        continue;
      end
      if (c.reason != RSN_NONE) begin
        if (!(bt.drop_at != -1 && c.reason == pbd_reason_e'(bt.drop_reason)))
          fail($sformatf("burst %0d: unexpected reason %0d", n, c.reason));
        continue;
      end
      if (bt.drop_at == CTX_REASON) begin
        fail($sformatf("burst %0d: reason of the context lost", n));
        continue;
      end
      if (c.trk.amp != 16'd4096) fail($sformatf("burst %0d: amp %0d", n, c.trk.amp));
      count = 0;
      big = 0;
      amp_sum = 0.0;
      block_sum = 0.0;
      block_n = 0;
      worst_block = 0.0;
      settled_block = 0.0;
      limit = (bt.modulation == 2) ? PI / 8 : (bt.modulation == 3) ? PI / 12 : PI / 4;
      forever begin
        pbd_sym_beat_t beat;
        wait (beat_seen.size() != 0);
        beat = beat_seen.pop_front();
        last_out_cycle = beat_cycle.pop_front();
        if (first_out_cycle == 0) first_out_cycle = last_out_cycle;
        if (beat.fin.drop && bursts[n].flush_touch) begin
          if (!beat.last) fail($sformatf("burst %0d: drop beat without last", n));
          if (beat.fin.reason != RSN_FLUSH)
            fail($sformatf("burst %0d: flush drop reason %0d", n, beat.fin.reason));
          if (last_out_cycle - bursts[n].flush_cycle > ABANDON_LIMIT)
            fail($sformatf(
                 "burst %0d: ended %0d cycles after the flush",
                 n,
                 last_out_cycle - bursts[n].flush_cycle
                 ));
          flush_drops++;
          stream_start = last_out_cycle;
          break;
        end
        if (beat.fin.drop) begin
          if (!beat.last) fail($sformatf("burst %0d: drop beat without last", n));
          if (bt.drop_at < 0) fail($sformatf("burst %0d: unexpected drop", n));
          if (beat.fin.reason != pbd_reason_e'(bt.drop_reason))
            fail($sformatf("burst %0d: drop reason %0d", n, beat.fin.reason));
          stream_start = last_out_cycle;
          break;
        end
        if (int'(beat.index) != count)
          fail($sformatf("burst %0d: index %0d, expected %0d", n, beat.index, count));
        if (count < bt.data_syms) begin
          real yi, yq, si, sq, err, mag;
          yi  = real'($signed(beat.symbol.i));
          yq  = real'($signed(beat.symbol.q));
          si  = real'(ex_i[bt.data_base+count]);
          sq  = real'(ex_q[bt.data_base+count]);
          err = $atan2(yq * si - yi * sq, yi * si + yq * sq);
          mag = (yi * si + yq * sq) / (si * si + sq * sq);
          amp_sum += mag;
          if ((err > limit || err < -limit) && (si * si + sq * sq > 0.5 * 4096.0 * 4096.0)) big++;
          block_sum += err;
          block_n++;
          if (block_n == 64) begin
            if ((block_sum / 64.0) > worst_block) worst_block = block_sum / 64.0;
            if (-(block_sum / 64.0) > worst_block) worst_block = -block_sum / 64.0;
            if (count >= PULL_SETTLE + 63) begin
              if ((block_sum / 64.0) > settled_block) settled_block = block_sum / 64.0;
              if (-(block_sum / 64.0) > settled_block) settled_block = -block_sum / 64.0;
            end
            block_sum = 0.0;
            block_n   = 0;
          end
        end
        count++;
        if (beat.last) begin
          if (bursts[n].flush_touch && !bursts[n].flush_full)
            fail($sformatf("burst %0d: stream cut by the flush ended without a drop", n));
          if (count != bt.data_syms)
            fail($sformatf("burst %0d: %0d data symbols, expected %0d", n, count, bt.data_syms));
          if (bt.drop_at >= 0) fail($sformatf("burst %0d: missing drop", n));
          if (!beat.fin.fin.esn0_valid) fail($sformatf("burst %0d: esn0 not valid", n));
          if (beat.fin.fin.uw_ok != (int'(beat.fin.fin.uw_errors) <= uw_thr))
            fail($sformatf("burst %0d: uw_ok inconsistent", n));
          if (bt.check != 0 && int'(beat.fin.fin.uw_errors) != bt.uw_errors)
            fail($sformatf(
                 "burst %0d: uw errors %0d, expected %0d", n, beat.fin.fin.uw_errors, bt.uw_errors
                 ));
          if (!group_count.exists(bt.group)) begin
            group_count[bt.group] = 0;
            group_sum[bt.group]   = 0.0;
          end
          group_count[bt.group]++;
          group_sum[bt.group] += real'($signed(beat.fin.fin.esn0) - bt.esn0_q78) / 256.0;
          if (bt.check != 0) begin
            if (big > count / 100)
              fail($sformatf(
                   "burst %0d (mod %0d pilots %0d): %0d of %0d symbols beyond the decision limit",
                   n,
                   bt.modulation,
                   bt.pilots,
                   big,
                   count
                   ));
            if (worst_block > 8.0 * PI / 180.0)
              fail($sformatf("burst %0d: block phase error %0.1f deg", n, worst_block * 180.0 / PI
                   ));
            if (amp_sum / count < 0.9 || amp_sum / count > 1.1)
              fail($sformatf("burst %0d: amplitude %0.3f", n, amp_sum / count));
          end
          if (bt.pull_case) pull_result(bt, settled_block < limit / 2.0, settled_block);
          stream_rate(n, bt.nsym, stream_cycles);
          $display(
              "burst %0d: mod %0d pilots %0d D %0d esn0 %0.2f dB (true %0.2f) uw %0d nvar %0d amp %0.3f worst %0.2f deg, %0.3f cycles per symbol",
              n, bt.modulation, bt.pilots, bt.nsym - 32 * (bt.pre + 1) - 16, real'($signed
              (beat.fin.fin.esn0)) / 256.0, real'(bt.esn0_q78) / 256.0, beat.fin.fin.uw_errors,
              c.trk.nvar, amp_sum / count, worst_block * 180.0 / PI, stream_cycles);
          break;
        end
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string path, trace_path;
    int bias_check;
    real per_symbol;
    if (!$value$plusargs("stim=%s", path)) path = "track_stim.txt";
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("hold=%d", hold)) hold = 0;
    if (!$value$plusargs("bias=%d", bias_check)) bias_check = 0;
    if (!$value$plusargs("budget=%f", budget)) budget = 0.0;
    if ($value$plusargs("trace=%s", trace_path)) trace_fd = $fopen(trace_path, "w");
    load(path);
    bank = '0;
    for (int e = 0; e < 2; e++) begin
      bank[e].loop_kp   = 16'(kp);
      bank[e].loop_ki   = 16'(ki);
      bank[e].apsk_r1   = 16'(r1);
      bank[e].apsk_r2   = 16'(r2);
      bank[e].uw_thr    = 5'(uw_thr);
      bank[e].llr_scale = 16'd256;
    end
    flush           = '0;
    ctx_valid_i     = 1'b0;
    sym_valid_i     = 1'b0;
    ctx_i           = '0;
    sym_i           = '0;
    first_out_cycle = 0;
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
    foreach (group_count[g]) begin
      real bias;
      bias = group_sum[g] / group_count[g];
      $display("group %0d: %0d bursts, Es/N0 bias %0.3f dB", g, group_count[g], bias);
      if (bias_check != 0 && g < 100 && (bias > 0.5 || bias < -0.5))
        fail($sformatf("group %0d: Es/N0 bias %0.3f dB", g, bias));
    end
    if (flush_drops != 0) $display("streams ended by a flush drop: %0d", flush_drops);
    pull_summary();
    $display("cycles: first input %0d, first output %0d, last output %0d, symbols in %0d",
             first_in_cycle, first_out_cycle, last_out_cycle, in_i.size());
    per_symbol = real'(last_out_cycle - first_in_cycle) / real'(in_i.size());
    $display("cycles per symbol: %0.3f", per_symbol);
    if (worst_stream_n >= 0)
      $display("worst stream: burst %0d, %0.3f cycles per symbol", worst_stream_n, worst_stream);
    if (budget > 0.0 && per_symbol > budget)
      fail($sformatf("%0.3f cycles per symbol against a budget of %0.2f", per_symbol, budget));
    if (trace_fd != 0) $fclose(trace_fd);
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

  always @(posedge clk) begin
    if ($test$plusargs("debug") && dut.u_est.state_q == dut.u_est.ST_END_OUT)
      $display(
          "est: signal %0d valid %0d logs %0d %0d %0d %0d sum %0d db %0d",
          dut.u_est.signal_q,
          dut.u_est.valid_q,
          dut.u_est.log_value_q[0],
          dut.u_est.log_value_q[1],
          dut.u_est.log_value_q[2],
          dut.u_est.log_value_q[3],
          dut.u_est.sum_a_q,
          dut.u_est.db
      );
  end

  initial begin
    if ($test$plusargs("debug")) begin
      forever begin
        repeat (50000) @(posedge clk);
        $display(
            "%0d: v %0d r %0d done %0d st %0d k %0d blocks %0d pre_done %0d est %0d ctxv %0d sent %0d fifo %0d par %0d loaded %0d issued %0d",
            cycle, sym_valid_i, sym_ready_o, dut.input_done_q, dut.state_q, dut.u_input.k_q,
            dut.blocks_long, dut.pre_done, dut.u_est.state_q, dut.ctx_out_valid_q, dut.ctx_sent_q,
            dut.u_input.fifo_count, dut.par_valid, dut.u_loop.loaded_q, dut.u_loop.issued_q);
      end
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
