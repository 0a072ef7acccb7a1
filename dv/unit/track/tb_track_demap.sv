// ============================================================================
// tb_track_demap.sv : pbd_track into pbd_demap against model LLR signs
// ============================================================================

`timescale 1ns / 1ps

module tb_track_demap;

  import pbd_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;

  // Model LLRs at least this large (one nat) must keep their sign
  localparam real SIGN_MARGIN = 4.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  pbd_shadow_t [1:0] bank;
  pbd_flush_t        flush;
  logic ctx_valid_i, ctx_ready_o, sym_valid_i, sym_ready_o;
  logic link_ctx_valid, link_ctx_ready, link_sym_valid, link_sym_ready;
  logic ctx_valid_o, ctx_ready_i, llr_valid_o, llr_ready_i;
  pbd_ctx_t ctx_i, link_ctx, ctx_o;
  pbd_sym_beat_t sym_i, link_sym;
  pbd_llr_beat_t llr_o;
  pbd_stage_stat_t track_stat, demap_stat;

  pbd_track u_track (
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
      .ctx_valid_o(link_ctx_valid),
      .ctx_ready_i(link_ctx_ready),
      .ctx_o      (link_ctx),
      .sym_valid_o(link_sym_valid),
      .sym_ready_i(link_sym_ready),
      .sym_o      (link_sym),
      .stat_o     (track_stat),
      .flush_wait_o()
  );

  pbd_demap u_demap (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bank_i     (bank),
      .flush_i    (flush),
      .ctx_valid_i(link_ctx_valid),
      .ctx_ready_o(link_ctx_ready),
      .ctx_i      (link_ctx),
      .sym_valid_i(link_sym_valid),
      .sym_ready_o(link_sym_ready),
      .sym_i      (link_sym),
      .ctx_valid_o(ctx_valid_o),
      .ctx_ready_i(ctx_ready_i),
      .ctx_o      (ctx_o),
      .llr_valid_o(llr_valid_o),
      .llr_ready_i(llr_ready_i),
      .llr_o      (llr_o),
      .stat_o     (demap_stat),
      .flush_wait_o()
  );

  // ==========================================================================
  // Stimulus file
  // ==========================================================================

  typedef struct {
    int nsym;
    int pre;
    int pilots;
    int modulation;
    int data_syms;
    int sym_base;
    int data_base;
  } burst_t;

  burst_t bursts[$];
  int in_i[$], in_q[$];
  real ex[$];
  int kp, ki, r1, r2, uw_thr;
  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR: %s", msg);
  endtask

  task automatic load(input string path);
    int fd, code, a, b, unused;
    real l[4];
    string tag;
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
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          unused,
          bt.nsym,
          bt.pre,
          bt.pilots,
          bt.modulation,
          bt.data_syms,
          unused,
          unused,
          unused,
          unused,
          unused
      );
      bt.sym_base = in_i.size();
      bt.data_base = ex.size() / 4;
      for (int k = 0; k < bt.nsym; k++) begin
        code = $fscanf(fd, "%d %d\n", a, b);
        in_i.push_back(a);
        in_q.push_back(b);
      end
      for (int m = 0; m < bt.data_syms; m++) begin
        code = $fscanf(fd, "%d %d %f %f %f %f\n", a, b, l[0], l[1], l[2], l[3]);
        if (code != 6) begin
          $display("TEST FAILED %s has no model LLRs", path);
          $fatal(1);
        end
        for (int n = 0; n < 4; n++) ex.push_back(l[n]);
      end
      bursts.push_back(bt);
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Driver
  // ==========================================================================

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic wait_fire(ref logic valid, ref logic ready);
    forever begin
      @(negedge clk);
      if (valid && ready) break;
    end
    @(posedge clk);
    #1;
  endtask

  task automatic drive();
    for (int n = 0; n < bursts.size(); n++) begin
      pbd_ctx_t c;
      c                 = '0;
      c.seq             = SEQ_W'(n);
      c.desc.nsym       = NSYM_W'(bursts[n].nsym);
      c.desc.pre        = pbd_pre_e'(bursts[n].pre);
      c.desc.pilots     = bursts[n].pilots[0];
      c.desc.modulation = pbd_mod_e'(bursts[n].modulation);
      c.code.data_syms  = NSYM_W'(bursts[n].data_syms);
      c.code.qm         = 3'(bursts[n].modulation + 1);
      ctx_i             = c;
      ctx_valid_i       = 1'b1;
      wait_fire(ctx_valid_i, ctx_ready_o);
      ctx_valid_i = 1'b0;
      for (int k = 0; k < bursts[n].nsym; k++) begin
        pbd_sym_beat_t beat;
        beat          = '0;
        beat.index    = NSYM_W'(k);
        beat.last     = (k == bursts[n].nsym - 1);
        beat.symbol.i = 16'(in_i[bursts[n].sym_base+k]);
        beat.symbol.q = 16'(in_q[bursts[n].sym_base+k]);
        sym_i         = beat;
        sym_valid_i   = 1'b1;
        wait_fire(sym_valid_i, sym_ready_o);
        sym_valid_i = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    #1;
    ctx_ready_i <= ($urandom_range(3) != 0);
    llr_ready_i <= ($urandom_range(2) != 0);
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================

  pbd_ctx_t      ctx_seen [$];
  pbd_llr_beat_t beat_seen[$];
  always @(negedge clk) begin
    if (rst_n && ctx_valid_o && ctx_ready_i) ctx_seen.push_back(ctx_o);
    if (rst_n && llr_valid_o && llr_ready_i) beat_seen.push_back(llr_o);
  end

  int compared = 0;
  int sign_errors = 0;
  int small_flips = 0;

  task automatic monitor();
    for (int n = 0; n < bursts.size(); n++) begin
      pbd_ctx_t c;
      int qm, burst_flips;
      wait (ctx_seen.size() != 0);
      c = ctx_seen.pop_front();
      if (c.seq != SEQ_W'(n)) fail($sformatf("burst %0d: context order", n));
      if (c.reason != RSN_NONE) fail($sformatf("burst %0d: reason %0d", n, c.reason));
      qm = bursts[n].modulation + 1;
      burst_flips = 0;
      for (int m = 0; m < bursts[n].data_syms; m++) begin
        pbd_llr_beat_t beat;
        wait (beat_seen.size() != 0);
        beat = beat_seen.pop_front();
        if (beat.fin.drop) fail($sformatf("burst %0d: drop at symbol %0d", n, m));
        if (int'(beat.count) != qm) fail($sformatf("burst %0d: count %0d", n, beat.count));
        if (beat.last != (m == bursts[n].data_syms - 1))
          fail($sformatf("burst %0d symbol %0d: last flag", n, m));
        if (m == bursts[n].data_syms - 1 && !beat.fin.fin.uw_ok)
          fail($sformatf("burst %0d: unique word not accepted", n));
        for (int b = 0; b < qm; b++) begin
          real e;
          int  got;
          e   = ex[4*(bursts[n].data_base+m)+b];
          got = int'($signed(beat.llr[b]));
          compared++;
          if ((e > 0.0 && got <= 0) || (e < 0.0 && got >= 0)) begin
            if (e >= SIGN_MARGIN || e <= -SIGN_MARGIN) begin
              sign_errors++;
              burst_flips++;
              if (sign_errors < 10)
                $display("burst %0d symbol %0d bit %0d: LLR %0d, model %0.2f", n, m, b, got, e);
            end else begin
              small_flips++;
            end
          end
        end
      end
      $display("burst %0d: mod %0d pilots %0d, %0d sign errors, nvar %0d", n, bursts[n].modulation,
               bursts[n].pilots, burst_flips, c.trk.nvar);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    string path;
    if (!$value$plusargs("stim=%s", path)) path = "chain_stim.txt";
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
    $display("compared %0d LLR signs, %0d errors beyond %0.1f LSB, %0d flips inside it", compared,
             sign_errors, SIGN_MARGIN, small_flips);
    if (compared == 0) fail("no LLR compared");
    if (sign_errors != 0) fail($sformatf("%0d sign errors", sign_errors));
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
