// ============================================================================
// tb_demap.sv : pbd_demap testbench against exact max-log LLRs
// ============================================================================

`timescale 1ns / 1ps

module tb_demap;

  import pbd_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;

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
      .stat_o     (stat)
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
  } slot_t;

  slot_t slots[$];
  int in_i[$], in_q[$];
  real ex[$];
  int r1, r2, llr_scale;
  int  backpressure;
  int  errors = 0;
  int  sign_errors = 0;
  int  compared = 0;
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

  task automatic drive();
    for (int n = 0; n < slots.size(); n++) begin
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
      ctx_i             = c;
      ctx_valid_i       = 1'b1;
      wait_fire(ctx_valid_i, ctx_ready_o);
      ctx_valid_i = 1'b0;
      for (int m = 0; m < slots[n].data_syms; m++) begin
        pbd_sym_beat_t beat;
        while (backpressure != 0 && $urandom_range(
            3
        ) == 0) begin
          sym_valid_i = 1'b0;
          @(posedge clk);
          #1;
        end
        beat          = '0;
        beat.index    = NSYM_W'(m);
        beat.last     = (m == slots[n].data_syms - 1);
        beat.symbol.i = 16'(in_i[slots[n].base+m]);
        beat.symbol.q = 16'(in_q[slots[n].base+m]);
        sym_i         = beat;
        sym_valid_i   = 1'b1;
        wait_fire(sym_valid_i, sym_ready_o);
        sym_valid_i = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    #1;
    ctx_ready_i <= (backpressure == 0) || ($urandom_range(3) != 0);
    llr_ready_i <= (backpressure == 0) || ($urandom_range(2) != 0);
  end

  // Contexts may leave ahead of the previous slot's last beat
  pbd_ctx_t ctx_seen[$];
  always @(negedge clk) begin
    if (rst_n && ctx_valid_o && ctx_ready_i) ctx_seen.push_back(ctx_o);
  end

  task automatic monitor();
    for (int n = 0; n < slots.size(); n++) begin
      int qm;
      wait (ctx_seen.size() != 0);
      if (ctx_seen[0].seq != SEQ_W'(n)) fail($sformatf("slot %0d: context order", n));
      void'(ctx_seen.pop_front());
      qm = slots[n].modulation + 1;
      for (int m = 0; m < slots[n].data_syms; m++) begin
        pbd_llr_beat_t beat;
        do @(negedge clk); while (!(llr_valid_o && llr_ready_i));
        beat = llr_o;
        @(posedge clk);
        if (first_out < 0) first_out = cycle;
        last_out = cycle;
        beats_out++;
        if (int'(beat.count) != qm) fail($sformatf("slot %0d: count %0d", n, beat.count));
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
    end
  endtask

  initial begin
    string path;
    if (!$value$plusargs("stim=%s", path)) path = "demap_stim.txt";
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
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
    $display("compared %0d LLRs, worst error %0.2f LSB, sign errors %0d", compared, worst,
             sign_errors);
    $display("cycles: %0d LLR beats from cycle %0d to %0d", beats_out, first_out, last_out);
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
