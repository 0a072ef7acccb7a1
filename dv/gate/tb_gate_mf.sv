// ============================================================================
// tb_gate_mf.sv : reset and impulse response of the pbd_mf netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_mf;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000;
  localparam int unsigned SET         = 2;
  localparam longint      CENTRE      = 48'h0000_0001_0040;
  localparam int unsigned OUTPUTS     = MF_TAPS;
  localparam int unsigned BEATS       = OUTPUTS + 2 * MF_HALF;
  localparam int          IMPULSE_I   = 2047;
  localparam int          IMPULSE_Q   = -2048;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  pbd_static_t       cfg;
  pbd_shadow_t [1:0] bank;
  logic              raw_valid;
  logic              raw_ready;
  pbd_raw_beat_t     raw;
  logic [1:0]        fs_valid;
  pbd_fs_beat_t      fs;

  pbd_mf u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .bank_i     (bank),
      .raw_valid_i(raw_valid),
      .raw_ready_o(raw_ready),
      .raw_i      (raw),
      .fs_valid_o (fs_valid),
      .fs_ready_i (2'b11),
      .fs_o       (fs)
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

  // The filtered beat is qualified by its valid
  wire [0:0] control_x = ^{raw_ready, fs_valid};

  // Coefficient of tap t (0 to 16, 16 the centre), signed Q1.15
  function automatic logic signed [MF_COEF_W-1:0] coef(input int unsigned set,
                                                       input int unsigned tap);
    int value;
    value = (tap == MF_HALF) ? 1500 : (tap % 2 == 1 ? -1 : 1) * int'(37 * (tap + 1) + 100 * set);
    return MF_COEF_W'(16 * value);
  endfunction

  // Convolution with the 33 symmetric taps, rounded half up and saturated
  function automatic int filtered(input longint centre, input int impulse);
    longint distance;
    longint sum;
    distance = centre - CENTRE;
    if (distance < 0) distance = -distance;
    if (distance > MF_HALF) return 0;
    sum = longint'(impulse) * longint'(coef(SET, MF_HALF - int'(distance)));
    sum = (sum + (longint'(1) << 14)) >>> 15;
    if (sum > 8191) sum = 8191;
    if (sum < -8192) sum = -8192;
    return int'(sum);
  endfunction

  int unsigned outputs = 0;
  logic [MF_SETS*MF_UNIQUE*MF_COEF_W-1:0] coefs;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (fs_valid[1] === 1'b1) fail("output for the idle requester");
    if (fs_valid[0] === 1'b1) begin
      longint centre;
      int     expected_i;
      int     expected_q;
      if (^fs === 1'bx) fail("filtered beat unknown while valid");
      centre     = CENTRE - MF_HALF + outputs;
      expected_i = filtered(centre, IMPULSE_I);
      expected_q = filtered(centre, IMPULSE_Q);
      if (fs.cnt !== CNT_W'(centre)) fail($sformatf("output %0d: cnt %h", outputs, fs.cnt));
      if (fs.tag !== raw.tag) fail($sformatf("output %0d: tag %h", outputs, fs.tag));
      if ($signed(fs.sample.i) !== expected_i || $signed(fs.sample.q) !== expected_q) begin
        fail($sformatf("output %0d: sample %0d %0d, expected %0d %0d", outputs,
                       $signed(fs.sample.i), $signed(fs.sample.q), expected_i, expected_q));
      end
      if (fs.last !== (outputs == OUTPUTS - 1)) fail($sformatf("output %0d: last", outputs));
      if ({fs.gap, fs.cancel, fs.ecc_corrected, fs.ecc_uncorrectable} !== 4'b0000) begin
        fail($sformatf("output %0d: flags set", outputs));
      end
      outputs++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n     = 1'bx;
    raw_valid = 1'b0;
    raw       = '0;

    // Set 2 in the bank of epoch 0, and other values in every other set
    coefs = '0;
    for (int unsigned set = 0; set < MF_SETS; set++) begin
      for (int unsigned tap = 0; tap < MF_UNIQUE; tap++) begin
        coefs[(set*MF_UNIQUE+tap)*MF_COEF_W+:MF_COEF_W] = coef(set, tap);
      end
    end
    cfg            = '0;
    cfg.mf_coef    = coefs;
    bank           = '0;
    bank[0].mf_sel = 2'(SET);
    bank[1].mf_sel = 2'd0;

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");

    // One request: 32 warm-up beats, then an output per beat
    raw.requester = 1'b0;
    raw.tag.slot  = 4'd9;
    raw.tag.req   = 2'd1;
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      longint count;
      count      = CENTRE - 2 * MF_HALF + beat;
      raw.cnt    = CNT_W'(count);
      raw.first  = (beat == 0);
      raw.last   = (beat == BEATS - 1);
      raw.sample = '0;
      if (count == CENTRE) begin
        raw.sample.i = SAMPLE_W'(IMPULSE_I);
        raw.sample.q = SAMPLE_W'(IMPULSE_Q);
      end
      raw_valid = 1'b1;
      while (raw_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    raw_valid = 1'b0;

    repeat (40) @(negedge clk);
    if (outputs != OUTPUTS) fail($sformatf("%0d outputs, expected %0d", outputs, OUTPUTS));

    $display("TEST PASSED pbd_mf netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
