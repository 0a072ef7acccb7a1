// ============================================================================
// tb_estim_interp.sv : pbd_estim_interp unit testbench
// ============================================================================

module tb_estim_interp;
  import pbd_pkg::*;

  localparam int unsigned SLOTS = 60;
  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned RATE_SYMBOLS = 1000;
  localparam int unsigned MU_W = 14;
  localparam int unsigned FREQ_W = 24;
  localparam int unsigned ITER = 14;
  localparam int unsigned MAX_BEATS = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                     clear;
  logic        [  MU_W-1:0] mu;
  logic signed [      15:0] drift;
  logic signed [FREQ_W-1:0] freq;
  logic signed [      15:0] phase;
  logic        [NSYM_W-1:0] nsym;
  logic                     ecc;
  logic                     corrected;
  logic                     sample_valid;
  logic                     sample_ready;
  pbd_fsample_t             sample;
  logic                     end_valid;
  pbd_reason_e              end_reason;
  logic                     idle;
  logic                     sym_valid;
  logic                     sym_ready;
  pbd_sym_beat_t            sym;

  pbd_estim_interp u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .mu_i          (mu),
      .drift_i       (drift),
      .freq_i        (freq),
      .phase_i       (phase),
      .nsym_i        (nsym),
      .ecc_i         (ecc),
      .corrected_i   (corrected),
      .sample_valid_i(sample_valid),
      .sample_ready_o(sample_ready),
      .sample_i      (sample),
      .end_valid_i   (end_valid),
      .end_reason_i  (end_reason),
      .idle_o        (idle),
      .sym_valid_o   (sym_valid),
      .sym_ready_i   (sym_ready),
      .sym_o         (sym)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Bit-true model of the interpolator arithmetic: sample positions with
  // 21 fraction bits, the cubic in u = mu - 1/2 scaled by 32 in Horner form
  // with a floor after every product, and a 14-step CORDIC with its gain
  // applied first. The CORDIC register widths wrap as stated.
  function automatic longint wrap(longint value, int bits);
    longint m;
    m = value & ((64'sd1 <<< bits) - 1);
    if (m >= (64'sd1 <<< (bits - 1))) begin
      m -= (64'sd1 <<< bits);
    end
    return m;
  endfunction

  int clipped = 0;

  function automatic longint clip(longint value, longint low, longint high);
    if (value > high || value < low) begin
      clipped++;
    end
    return (value > high) ? high : ((value < low) ? low : value);
  endfunction

  // Sub-filter constants in 1/32 of the inner and outer window pairs, for
  // the powers 0 to 3 of u = mu - 1/2
  localparam int INNER[4] = '{18, 35, -11, -21};
  localparam int OUTER[4] = '{-3, -2, 12, 8};

  function automatic longint farrow(longint xm, longint x0, longint x1, longint x2, longint m);
    longint v[4];
    longint u, h;
    u = m - (64'sd1 <<< (MU_W - 1));
    for (int p = 0; p < 4; p++) begin
      v[p] = (p % 2 == 0) ? INNER[p] * (x0 + x1) + OUTER[p] * (xm + x2)
                          : INNER[p] * (x1 - x0) + OUTER[p] * (x2 - xm);
    end
    h = ((v[3] * u) >>> MU_W) + v[2];
    h = ((h * u) >>> MU_W) + v[1];
    h = ((h * u) >>> MU_W) + v[0];
    return clip(h >>> 3, -32767, 32767);
  endfunction

  longint gain;
  longint atan[ITER];

  initial begin
    real g;
    g = 1.0;
    for (int i = 0; i < ITER; i++) begin
      g = g / $sqrt(1.0 + 2.0 ** (-2.0 * i));
      atan[i] = longint'($rtoi($atan(2.0 ** (-1.0 * i)) / 3.141592653589793 * 524288.0 + 0.5));
    end
    gain = longint'($rtoi(g * 65536.0 + 0.5));
  end

  // Rotation by angle (pi is 2^15), outputs rounded and saturated to 16 bits
  task automatic rotate(input longint xi, input longint yi, input int angle, output longint xo,
                        output longint yo);
    int     quadrant;
    longint x, y, z, xn, yn, gx, gy;
    quadrant = (((angle >> 14) & 3) + ((angle >> 13) & 1)) & 3;
    z = wrap(angle & 16'h3FFF, 14) * 16;
    unique case (quadrant)
      0: begin
        gx = xi * gain;
        gy = yi * gain;
      end
      1: begin
        gx = -yi * gain;
        gy = xi * gain;
      end
      2: begin
        gx = -xi * gain;
        gy = -yi * gain;
      end
      default: begin
        gx = yi * gain;
        gy = -xi * gain;
      end
    endcase
    x = wrap(gx >>> 12, 22);
    y = wrap(gy >>> 12, 22);
    for (int i = 0; i < ITER; i++) begin
      if (z >= 0) begin
        xn = wrap(x - (y >>> i), 22);
        yn = wrap(y + (x >>> i), 22);
        z  = wrap(z - atan[i], 20);
      end else begin
        xn = wrap(x + (y >>> i), 22);
        yn = wrap(y - (x >>> i), 22);
        z  = wrap(z + atan[i], 20);
      end
      x = xn;
      y = yn;
    end
    xo = clip(wrap(x + 8, 22) >>> 4, -32768, 32767);
    yo = clip(wrap(y + 8, 22) >>> 4, -32768, 32767);
  endtask

  // ==========================================================================
  // Slot plan and expected beats
  // ==========================================================================

  typedef struct {
    int     nsym;
    int     samples;
    bit     abort;
    bit     full_rate;
    int     mu;
    int     drift;
    int     freq;
    int     phase;
    bit     ecc;
    bit     corrected;
    int     reason;
  } slot_t;

  typedef struct {
    longint i;
    longint q;
    int     index;
    bit     last;
    bit     drop;
    int     reason;
    bit     ecc;
    bit     corrected;
  } beat_t;

  slot_t  plan       [SLOTS];
  beat_t  expected   [$];
  int     errors;
  longint cycle;
  int     rate_slot;
  longint rate_first;
  longint rate_last;
  bit     sink_always;

  task automatic fail(string msg);
    $display("TEST FAILED: %s", msg);
    errors++;
  endtask

  function automatic int draw_sample();
    // Mostly moderate values, with full-scale runs to reach saturation
    if ($urandom_range(0, 19) == 0) begin
      return $urandom_range(0, 1) ? 8191 - $urandom_range(0, 3) : -8192 + $urandom_range(0, 3);
    end
    return $urandom_range(0, 8191) - 4096;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors       = 0;
    clear        = 1'b0;
    mu           = '0;
    drift        = '0;
    freq         = '0;
    phase        = '0;
    nsym         = '0;
    ecc          = 1'b0;
    corrected    = 1'b0;
    sample_valid = 1'b0;
    sample       = '0;
    end_valid    = 1'b0;
    end_reason   = RSN_NONE;
    rate_slot    = 1;
    sink_always  = 1'b0;

    // Short bursts with random rates, one long burst at full rate for the
    // throughput figure, and aborted streams closed by an end marker
    for (int s = 0; s < SLOTS; s++) begin
      plan[s].nsym      = (s == rate_slot) ? RATE_SYMBOLS : $urandom_range(64, 300);
      plan[s].abort     = (s != rate_slot) && ($urandom_range(0, 4) == 0);
      plan[s].full_rate = (s == rate_slot) || ($urandom_range(0, 3) == 0);
      plan[s].samples   = 2 * plan[s].nsym + 3;
      if (plan[s].abort) begin
        plan[s].samples = $urandom_range(0, plan[s].samples - 1);
      end
      plan[s].mu        = $urandom_range(0, (1 << MU_W) - 1);
      plan[s].drift     = $urandom_range(0, 3) == 0 ? ($urandom_range(0, 1) ? 511 : -511)
                                                    : int'($urandom_range(0, 1022)) - 511;
      plan[s].freq      = int'($urandom_range(0, (1 << FREQ_W) - 1)) - (1 << (FREQ_W - 1));
      plan[s].phase     = int'($urandom_range(0, 65535)) - 32768;
      plan[s].ecc       = ($urandom_range(0, 7) == 0);
      plan[s].corrected = ($urandom_range(0, 7) == 0);
      plan[s].reason    = $urandom_range(0, 1) ? int'(RSN_FLUSH) : int'(RSN_GAP);
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (int s = 0; s < SLOTS; s++) begin
      int     xi[$];
      int     xq[$];
      longint pos;
      longint step;
      int     index;
      longint acc;

      // Clear held for a few cycles with the slot's parameters, as pbd_estim
      // holds it while its context waits
      @(negedge clk);
      mu        = MU_W'(plan[s].mu);
      drift     = 16'(plan[s].drift);
      freq      = FREQ_W'(plan[s].freq);
      phase     = 16'(plan[s].phase);
      nsym      = NSYM_W'(plan[s].nsym);
      ecc       = plan[s].ecc;
      corrected = plan[s].corrected;
      clear     = 1'b1;
      repeat ($urandom_range(1, 4)) @(negedge clk);
      clear = 1'b0;

      // Expected symbols of the samples that will be sent
      for (int n = 0; n < plan[s].samples; n++) begin
        xi.push_back(draw_sample());
        xq.push_back(draw_sample());
      end
      pos   = (longint'(3) <<< 21) + (longint'(plan[s].mu) <<< 7);
      step  = (longint'(2) <<< 21) + longint'(plan[s].drift);
      index = 0;
      acc   = longint'(plan[s].phase & 16'hFFFF) <<< 8;
      for (int n = 0; n < plan[s].samples; n++) begin
        if (n == int'(pos >>> 21) && index != plan[s].nsym) begin
          beat_t  b;
          longint yi, yq;
          int     m;
          m  = int'((pos >>> 7) & ((1 << MU_W) - 1));
          yi = farrow(xi[n-3], xi[n-2], xi[n-1], xi[n], m);
          yq = farrow(xq[n-3], xq[n-2], xq[n-1], xq[n], m);
          rotate(yi, yq, int'((-(acc >>> 8)) & 16'hFFFF), b.i, b.q);
          acc         = (acc + longint'(plan[s].freq)) & ((64'sd1 <<< FREQ_W) - 1);
          b.index     = index;
          b.last      = (index == plan[s].nsym - 1);
          b.drop      = 1'b0;
          b.reason    = int'(RSN_NONE);
          b.ecc       = b.last && plan[s].ecc;
          b.corrected = b.last && plan[s].corrected;
          expected.push_back(b);
          index++;
          pos += step;
        end
      end
      if (plan[s].abort) begin
        beat_t b;
        b = '{i: 0, q: 0, index: 0, last: 1'b1, drop: 1'b1, reason: plan[s].reason,
              ecc: plan[s].ecc, corrected: plan[s].corrected};
        expected.push_back(b);
      end

      // Samples, at full rate or with random gaps
      for (int n = 0; n < plan[s].samples; n++) begin
        sample_valid = plan[s].full_rate || ($urandom_range(0, 2) != 0);
        while (!sample_valid) begin
          @(negedge clk);
          sample_valid = ($urandom_range(0, 2) != 0);
        end
        sample.i = FSAMP_W'(xi[n]);
        sample.q = FSAMP_W'(xq[n]);
        do @(posedge clk); while (!sample_ready);
        @(negedge clk);
        sample_valid = 1'b0;
      end

      // The stream ends once the interpolator is idle, with an end marker
      // after an abort
      while (!idle) @(negedge clk);
      if (plan[s].abort) begin
        end_reason = pbd_reason_e'(plan[s].reason);
        end_valid  = 1'b1;
        @(negedge clk);
        end_valid = 1'b0;
      end
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  always @(posedge clk) begin
    sym_ready <= sink_always || ($urandom_range(0, 4) != 0);
  end

  int     received;
  int     slot_seen;

  initial begin
    cycle     = 0;
    received  = 0;
    slot_seen = 0;
    rate_first = 0;
    rate_last = 0;
  end

  // The sink never stalls during the throughput slot
  always @(posedge clk) begin
    sink_always <= (slot_seen == rate_slot);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (rst_n && sym_valid && sym_ready) begin
      beat_t b;
      if (expected.size() == 0) begin
        fail($sformatf("beat %0d not expected", received));
      end else begin
        b = expected.pop_front();
        if (sym.last != b.last || sym.fin.drop != b.drop || int'(sym.index) != b.index
            || int'(sym.fin.reason) != b.reason || sym.fin.ecc_uncorrectable != b.ecc
            || sym.fin.ecc_corrected != b.corrected
            || (!b.drop && (longint'(sym.symbol.i) != b.i || longint'(sym.symbol.q) != b.q))) begin
          fail($sformatf("slot %0d beat %0d: got %0d %0d index %0d last %0b drop %0b reason %0d ecc %0b/%0b, expected %0d %0d index %0d last %0b drop %0b reason %0d ecc %0b/%0b",
                         slot_seen, received, sym.symbol.i, sym.symbol.q, sym.index, sym.last,
                         sym.fin.drop, sym.fin.reason, sym.fin.ecc_uncorrectable,
                         sym.fin.ecc_corrected, b.i, b.q, b.index, b.last, b.drop, b.reason, b.ecc,
                         b.corrected));
        end
        if (b.drop && sym.symbol != '0) begin
          fail($sformatf("slot %0d: end marker carries a symbol", slot_seen));
        end
      end
      if (slot_seen == rate_slot && !sym.fin.drop) begin
        if (sym.index == '0) begin
          rate_first = cycle;
        end
        rate_last = cycle;
      end
      received++;
      if (sym.last) begin
        slot_seen++;
        if (slot_seen == SLOTS) begin
          finish_test();
        end
      end
    end
  end

  // Summary and throughput
  task automatic finish_test();
    real per_symbol;
    if (expected.size() != 0) begin
      fail($sformatf("%0d beats missing", expected.size()));
    end
    per_symbol = real'(rate_last - rate_first) / real'(RATE_SYMBOLS - 1);
    $display("%0d beats in %0d slots, %0d saturations in the model, %0d symbols at full rate in %0d cycles (%5.3f cycles per symbol)",
             received, SLOTS, clipped, RATE_SYMBOLS, rate_last - rate_first, per_symbol);
    if (per_symbol > 4.0) begin
      fail("more than 4 cycles per symbol at full sample rate");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

endmodule
