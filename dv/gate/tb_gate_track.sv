// ============================================================================
// tb_gate_track.sv : reset and one noise-free burst of the pbd_track netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_track;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 3_000;
  localparam real         SQRT_HALF   = 0.7071067811865476;
  localparam real         DEGREE      = 3.141592653589793 / 180.0;

  // QPSK burst of 64 symbols, P = 32, pilots off, so 16 data symbols
  localparam int unsigned SYMBOLS     = 64;
  localparam int unsigned PREAMBLE    = 32;
  localparam int unsigned DATA        = SYMBOLS - PREAMBLE - UW_LEN;

  // Channel gain and phase, and the output scale of a unit-energy point
  localparam real         GAIN        = 5000.0;
  localparam real         PHASE       = 30.0;
  localparam real         UNIT_AMP    = 4096.0;
  localparam real         TOLERANCE   = 0.02 * UNIT_AMP;
  localparam int unsigned NVAR_MAX    = 16;

  // Known-symbol bit streams, c_0 in the most significant bit
  localparam logic [63:0] PREAMBLE_HEX = 64'h07BE2E64129DA3CF;
  localparam logic [31:0] UW_HEX       = 32'h7977039D;

  // Reset values of the shadow set
  localparam logic [15:0] LOOP_KP     = 16'h0100;
  localparam logic [15:0] LOOP_KI     = 16'h0001;
  localparam logic [15:0] APSK_R1     = 16'd6506;
  localparam logic [15:0] APSK_R2     = 16'd18542;
  localparam logic [4:0]  UW_THR      = 5'd2;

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
  logic              sym_in_valid;
  logic              sym_in_ready;
  pbd_sym_beat_t     sym_in;
  logic              ctx_out_valid;
  pbd_ctx_t          ctx_out;
  logic              sym_out_valid;
  pbd_sym_beat_t     sym_out;
  logic [$bits(pbd_stage_stat_t)-1:0] stat;

  pbd_track u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .bank_i     (bank),
      .flush_i    ('0),
      .ctx_valid_i(ctx_in_valid),
      .ctx_ready_o(ctx_in_ready),
      .ctx_i      (ctx_in),
      .sym_valid_i(sym_in_valid),
      .sym_ready_o(sym_in_ready),
      .sym_i      (sym_in),
      .ctx_valid_o(ctx_out_valid),
      .ctx_ready_i(1'b1),
      .ctx_o      (ctx_out),
      .sym_valid_o(sym_out_valid),
      .sym_ready_i(1'b1),
      .sym_o      (sym_out),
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

  // The context and the symbol beat are qualified by their valid
  wire [0:0] control_x = ^{ctx_in_ready, sym_in_ready, ctx_out_valid, sym_out_valid, stat};

  // ==========================================================================
  // Burst
  // ==========================================================================

  // PRBS9 of x^9 + x^5 + 1, first output bit in bit 0
  function automatic logic [255:0] prbs9(input logic [8:0] seed);
    logic [8:0]   state;
    logic         bit_out;
    logic [255:0] bits;
    state = seed;
    for (int n = 0; n < 256; n++) begin
      bit_out = state[8] ^ state[4];
      bits[n] = bit_out;
      state   = {state[7:0], bit_out};
    end
    return bits;
  endfunction

  logic [255:0] preamble_bits;
  logic [255:0] uw_bits;

  // Transmitted point of burst symbol k, a 1 bit giving a negative component
  function automatic real symbol_part(input int unsigned k, input bit imaginary);
    logic [1:0] bits;
    if (k < PREAMBLE) begin
      bits = {preamble_bits[2*k+1], preamble_bits[2*k]};
    end else if (k >= PREAMBLE + DATA) begin
      bits = {uw_bits[2*(k-PREAMBLE-DATA)+1], uw_bits[2*(k-PREAMBLE-DATA)]};
    end else begin
      // Data label (b0 b1) = 3 m + 1 modulo 4
      bits = 2'(3 * (k - PREAMBLE) + 1);
      bits = {bits[0], bits[1]};
    end
    if (imaginary) return bits[1] ? -SQRT_HALF : SQRT_HALF;
    return bits[0] ? -SQRT_HALF : SQRT_HALF;
  endfunction

  // Received symbol, rounded to the input width
  function automatic int received(input int unsigned k, input bit imaginary);
    real re;
    real im;
    real value;
    re    = symbol_part(k, 1'b0);
    im    = symbol_part(k, 1'b1);
    value = imaginary ? GAIN * (re * $sin(PHASE * DEGREE) + im * $cos(PHASE * DEGREE))
                      : GAIN * (re * $cos(PHASE * DEGREE) - im * $sin(PHASE * DEGREE));
    return $rtoi(value + (value < 0.0 ? -0.5 : 0.5));
  endfunction

  // ==========================================================================
  // Output monitor
  // ==========================================================================

  int unsigned contexts = 0;
  int unsigned symbols  = 0;
  real         worst    = 0.0;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");

    if (ctx_out_valid === 1'b1) begin
      if (^ctx_out === 1'bx) fail("context unknown while valid");
      if (ctx_out.seq !== SEQ_W'(7) || ctx_out.reason !== RSN_NONE) fail("context seq or reason");
      if (ctx_out.trk.amp !== 16'(int'(UNIT_AMP))) fail($sformatf("amp %0d", ctx_out.trk.amp));
      if (ctx_out.trk.nvar > NVAR_MAX) fail($sformatf("nvar %0d", ctx_out.trk.nvar));
      $display("context: amp %0d nvar %0d", ctx_out.trk.amp, ctx_out.trk.nvar);
      contexts++;
    end

    if (sym_out_valid === 1'b1) begin
      real expected_i;
      real expected_q;
      real error_i;
      real error_q;
      real error;
      logic signed [SYM_W-1:0] out_i;
      logic signed [SYM_W-1:0] out_q;
      if (^sym_out === 1'bx) fail("symbol beat unknown while valid");
      if (contexts != 1) fail("symbol ahead of its context");
      if (sym_out.index !== NSYM_W'(symbols)) fail($sformatf("index %0d", sym_out.index));
      if (sym_out.last !== (symbols == DATA - 1)) fail($sformatf("last on symbol %0d", symbols));
      if (sym_out.fin.drop !== 1'b0) fail("drop beat");
      expected_i = UNIT_AMP * symbol_part(PREAMBLE + symbols, 1'b0);
      expected_q = UNIT_AMP * symbol_part(PREAMBLE + symbols, 1'b1);
      out_i      = sym_out.symbol.i;
      out_q      = sym_out.symbol.q;
      error_i    = real'(out_i) - expected_i;
      error_q    = real'(out_q) - expected_q;
      error      = $sqrt(error_i * error_i + error_q * error_q);
      if (symbols == 0) begin
        $display("first data symbol %0d %0d, expected %0.1f %0.1f", out_i, out_q, expected_i,
                 expected_q);
      end
      if (error > worst) worst = error;
      if (error > TOLERANCE) begin
        fail($sformatf("data symbol %0d: %0d %0d, expected %0.1f %0.1f", symbols, out_i, out_q,
                       expected_i, expected_q));
      end
      if (sym_out.last === 1'b1) begin
        if (sym_out.fin.fin.esn0_valid !== 1'b1) fail("esn0 not valid");
        if (sym_out.fin.fin.uw_errors !== 5'd0 || sym_out.fin.fin.uw_ok !== 1'b1) begin
          fail($sformatf("unique word: %0d errors, ok %b", sym_out.fin.fin.uw_errors,
                         sym_out.fin.fin.uw_ok));
        end
        $display("last beat: esn0 %0.2f dB", real'($signed(sym_out.fin.fin.esn0)) / 256.0);
      end
      symbols++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n        = 1'bx;
    ctx_in_valid = 1'b0;
    ctx_in       = '0;
    sym_in_valid = 1'b0;
    sym_in       = '0;

    bank            = '0;
    bank[0].loop_kp = LOOP_KP;
    bank[0].loop_ki = LOOP_KI;
    bank[0].apsk_r1 = APSK_R1;
    bank[0].apsk_r2 = APSK_R2;
    bank[0].uw_thr  = UW_THR;
    bank[1]         = bank[0];

    // The bench's own streams must match the tables of the burst format
    preamble_bits = prbs9(9'h1FF);
    uw_bits       = prbs9(9'h0A5);
    for (int n = 0; n < 64; n++) begin
      if (preamble_bits[n] !== PREAMBLE_HEX[63-n]) fail("preamble stream");
    end
    for (int n = 0; n < 32; n++) begin
      if (uw_bits[n] !== UW_HEX[31-n]) fail("unique-word stream");
    end

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");

    // Context, then every burst symbol
    ctx_in                 = '0;
    ctx_in.seq             = SEQ_W'(7);
    ctx_in.desc.nsym       = NSYM_W'(SYMBOLS);
    ctx_in.desc.pre        = PRE_32;
    ctx_in.desc.pilots     = 1'b0;
    ctx_in.desc.modulation = MOD_QPSK;
    ctx_in.code.data_syms  = NSYM_W'(DATA);
    ctx_in.code.qm         = 3'd2;
    ctx_in_valid           = 1'b1;
    while (ctx_in_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    ctx_in_valid = 1'b0;

    for (int unsigned k = 0; k < SYMBOLS; k++) begin
      sym_in          = '0;
      sym_in.index    = NSYM_W'(k);
      sym_in.last     = (k == SYMBOLS - 1);
      sym_in.symbol.i = 16'(received(k, 1'b0));
      sym_in.symbol.q = 16'(received(k, 1'b1));
      sym_in_valid    = 1'b1;
      while (sym_in_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    sym_in_valid = 1'b0;

    while (symbols < DATA) @(negedge clk);
    repeat (20) @(negedge clk);
    if (contexts != 1 || symbols != DATA) begin
      fail($sformatf("%0d contexts and %0d symbols out", contexts, symbols));
    end

    $display("worst symbol error %0.1f against %0.1f", worst, TOLERANCE);
    $display("TEST PASSED pbd_track netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
