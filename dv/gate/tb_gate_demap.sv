// ============================================================================
// tb_gate_demap.sv : reset and two demapped slots of the pbd_demap netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_demap;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000;
  localparam real         SQRT_HALF   = 0.7071067811865476;
  localparam real         DEGREE      = 3.141592653589793 / 180.0;

  // Symbols at the gain that puts a unit-energy point at 4,096
  localparam int unsigned AMP         = 4096;
  localparam logic [15:0] APSK_R1     = 16'd6506;
  localparam logic [15:0] APSK_R2     = 16'd18542;
  localparam logic [15:0] LLR_SCALE   = 16'h0100;
  localparam real         LSB_PER_NAT = 4.0;
  localparam int          LLR_MAX     = 31;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  pbd_shadow_t [1:0] bank;
  logic              ctx_in_valid;
  logic              ctx_in_ready;
  pbd_ctx_t          ctx_in;
  logic              sym_valid;
  logic              sym_ready;
  pbd_sym_beat_t     sym;
  logic              ctx_out_valid;
  pbd_ctx_t          ctx_out;
  logic              llr_valid;
  pbd_llr_beat_t     llr;
  logic [$bits(pbd_stage_stat_t)-1:0] stat;

  pbd_demap u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bank_i     (bank),
      .flush_i    ('0),
      .ctx_valid_i(ctx_in_valid),
      .ctx_ready_o(ctx_in_ready),
      .ctx_i      (ctx_in),
      .sym_valid_i(sym_valid),
      .sym_ready_o(sym_ready),
      .sym_i      (sym),
      .ctx_valid_o(ctx_out_valid),
      .ctx_ready_i(1'b1),
      .ctx_o      (ctx_out),
      .llr_valid_o(llr_valid),
      .llr_ready_i(1'b1),
      .llr_o      (llr),
      .stat_o     (stat)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned cycle = 0;

  task automatic fail(input string message);
    $fatal(1, "TEST FAILED %s (cycle %0d)", message, cycle);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  // The context and the LLR beat are qualified by their valid
  wire [0:0] control_x = ^{ctx_in_ready, sym_ready, ctx_out_valid, llr_valid, stat};

  // Icarus keeps no queue of structures, so beats are queued as vectors
  logic [$bits(pbd_ctx_t)-1:0]      ctx_seen [$];
  logic [$bits(pbd_llr_beat_t)-1:0] beat_seen[$];

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (ctx_out_valid === 1'b1) begin
      if (^ctx_out === 1'bx) fail("context unknown while valid");
      ctx_seen.push_back(ctx_out);
    end
    if (llr_valid === 1'b1) begin
      if (^llr === 1'bx) fail("LLR beat unknown while valid");
      beat_seen.push_back(llr);
    end
  end

  // ==========================================================================
  // Constellations and max-log LLRs
  // ==========================================================================

  // Coordinate of a label at unit average energy, real or imaginary part
  function automatic real point(input pbd_mod_e modulation, input int unsigned label,
                                input bit imaginary);
    real radius;
    real angle;
    case (modulation)
      MOD_QPSK: begin
        if (imaginary) return (label[0] ? -1.0 : 1.0) * SQRT_HALF;
        return (label[1] ? -1.0 : 1.0) * SQRT_HALF;
      end
      default: begin
        // 16APSK: quadrant from b0 b1, ring and position from b2 b3
        radius = real'(APSK_R2) / 16384.0;
        case (label[3:0])
          4'b0011: begin radius = real'(APSK_R1) / 16384.0; angle = 45.0;  end
          4'b0111: begin radius = real'(APSK_R1) / 16384.0; angle = 135.0; end
          4'b1111: begin radius = real'(APSK_R1) / 16384.0; angle = 225.0; end
          4'b1011: begin radius = real'(APSK_R1) / 16384.0; angle = 315.0; end
          4'b0010: angle = 15.0;
          4'b0000: angle = 45.0;
          4'b0001: angle = 75.0;
          4'b0101: angle = 105.0;
          4'b0100: angle = 135.0;
          4'b0110: angle = 165.0;
          4'b1110: angle = 195.0;
          4'b1100: angle = 225.0;
          4'b1101: angle = 255.0;
          4'b1001: angle = 285.0;
          4'b1000: angle = 315.0;
          default: angle = 345.0;
        endcase
        if (imaginary) return radius * $sin(angle * DEGREE);
        return radius * $cos(angle * DEGREE);
      end
    endcase
  endfunction

  // Max-log LLR of bit b (b0 first) in output LSBs, positive for bit 0
  function automatic real maxlog(input pbd_mod_e modulation, input int unsigned qm,
                                 input int y_i, input int y_q, input real nvar,
                                 input int unsigned b);
    real best_zero;
    real best_one;
    real re;
    real im;
    real distance;
    real d_i;
    real d_q;
    int  value;
    best_zero = 1.0e30;
    best_one  = 1.0e30;
    for (int unsigned label = 0; label < (1 << qm); label++) begin
      re    = point(modulation, label, 1'b0);
      im    = point(modulation, label, 1'b1);
      d_i   = real'(y_i) - AMP * re;
      d_q   = real'(y_q) - AMP * im;
      distance = (d_i * d_i + d_q * d_q) / (nvar * AMP * AMP);
      value = (label >> (qm - 1 - b)) & 1;
      if (value == 0 && distance < best_zero) best_zero = distance;
      if (value == 1 && distance < best_one) best_one = distance;
    end
    return (best_one - best_zero) * LSB_PER_NAT * real'(LLR_SCALE) / 256.0;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int unsigned llr_count = 0;
  real         worst     = 0.0;

  task automatic send_ctx(input int unsigned seq, input pbd_mod_e modulation, input int unsigned qm,
                          input logic [15:0] nvar, input int unsigned symbols);
    ctx_in                 = '0;
    ctx_in.seq             = SEQ_W'(seq);
    ctx_in.desc.modulation = modulation;
    ctx_in.code.data_syms  = NSYM_W'(symbols);
    ctx_in.code.qm         = 3'(qm);
    ctx_in.trk.amp         = 16'(AMP);
    ctx_in.trk.nvar        = nvar;
    ctx_in_valid           = 1'b1;
    while (ctx_in_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    ctx_in_valid = 1'b0;
  endtask

  // Every label of the constellation once, without noise
  task automatic run_slot(input int unsigned seq, input pbd_mod_e modulation, input int unsigned qm,
                          input logic [15:0] nvar);
    int unsigned symbols;
    int          y_i[$];
    int          y_q[$];
    real         re;
    real         im;
    pbd_ctx_t    seen;

    symbols = 1 << qm;
    send_ctx(seq, modulation, qm, nvar, symbols);
    while (ctx_seen.size() == 0) @(negedge clk);
    seen = ctx_seen.pop_front();
    if (seen.seq !== SEQ_W'(seq) || seen.reason !== RSN_NONE) begin
      fail($sformatf("slot %0d: context seq %0d reason %0d", seq, seen.seq, seen.reason));
    end

    for (int unsigned label = 0; label < symbols; label++) begin
      re = point(modulation, label, 1'b0);
      im = point(modulation, label, 1'b1);
      y_i.push_back($rtoi(AMP * re + (re < 0.0 ? -0.5 : 0.5)));
      y_q.push_back($rtoi(AMP * im + (im < 0.0 ? -0.5 : 0.5)));
      sym               = '0;
      sym.index         = NSYM_W'(label);
      sym.last          = (label == symbols - 1);
      sym.symbol.i      = 16'(y_i[label]);
      sym.symbol.q      = 16'(y_q[label]);
      sym_valid         = 1'b1;
      while (sym_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    sym_valid = 1'b0;

    for (int unsigned label = 0; label < symbols; label++) begin
      pbd_llr_beat_t         beat;
      logic [4*LLR_W-1:0]    llrs;
      logic signed [LLR_W-1:0] value;
      while (beat_seen.size() == 0) @(negedge clk);
      beat = beat_seen.pop_front();
      llrs = beat.llr;
      if (beat.count !== 3'(qm)) fail($sformatf("slot %0d: count %0d", seq, beat.count));
      if (beat.last !== (label == symbols - 1)) fail($sformatf("slot %0d: last on %0d", seq, label));
      if (beat.fin.drop !== 1'b0) fail($sformatf("slot %0d: drop", seq));
      for (int unsigned b = 0; b < 4; b++) begin
        real expected;
        real got;
        real error;
        value = llrs[b*LLR_W+:LLR_W];
        got   = real'(value);
        if (b >= qm) begin
          if (value !== '0) fail($sformatf("slot %0d: unused LLR %0d nonzero", seq, b));
          continue;
        end
        expected = maxlog(modulation, qm, y_i[label], y_q[label],
                          real'(nvar) / 16384.0, b);
        if (expected > LLR_MAX) expected = LLR_MAX;
        if (expected < -LLR_MAX) expected = -LLR_MAX;
        error = (got > expected) ? got - expected : expected - got;
        if (error > worst) worst = error;
        llr_count++;
        // One LSB and 2% of the value, as for the RTL against its model
        if (error > 1.0 + 0.02 * (expected < 0.0 ? -expected : expected)) begin
          fail($sformatf("slot %0d label %0d bit %0d: LLR %0d, expected %0.2f", seq, label, b,
                         value, expected));
        end
      end
    end
  endtask

  initial begin
    rst_n        = 1'bx;
    ctx_in_valid = 1'b0;
    ctx_in       = '0;
    sym_valid    = 1'b0;
    sym          = '0;
    bank         = '0;
    bank[0].apsk_r1   = APSK_R1;
    bank[0].apsk_r2   = APSK_R2;
    bank[0].llr_scale = LLR_SCALE;
    bank[1]           = bank[0];

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");

    // QPSK at a noise variance of 0.5, then 16APSK at 1.0
    run_slot(1, MOD_QPSK, 2, 16'd8192);
    run_slot(2, MOD_16APSK, 4, 16'd16384);

    repeat (20) @(negedge clk);
    if (beat_seen.size() != 0 || ctx_seen.size() != 0) fail("output left over");
    $display("compared %0d LLRs, worst error %0.2f LSB", llr_count, worst);
    $display("TEST PASSED pbd_demap netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
