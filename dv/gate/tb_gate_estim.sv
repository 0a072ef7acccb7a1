// ============================================================================
// tb_gate_estim.sv : reset and two flagged contexts through pbd_estim
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_estim;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000;
  localparam int unsigned CONTEXTS    = 2;
  localparam longint      START       = 48'h0000_0003_2000;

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
  logic              req_valid;
  pbd_rd_req_t       req;
  logic              cancel;
  logic              fs_ready;
  logic              ctx_out_valid;
  pbd_ctx_t          ctx_out;
  logic              sym_valid;
  pbd_sym_beat_t     sym;
  logic [$bits(pbd_protect_t)-1:0]    protect;
  logic [$bits(pbd_stage_stat_t)-1:0] stat;

  pbd_estim u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bank_i        (bank),
      .flush_i       ('0),
      .drop_i        ('0),
      .ctx_valid_i   (ctx_in_valid),
      .ctx_ready_o   (ctx_in_ready),
      .ctx_i         (ctx_in),
      .rd_req_valid_o(req_valid),
      .rd_req_ready_i(1'b1),
      .rd_req_o      (req),
      .rd_cancel_o   (cancel),
      .wr_cnt_i      (CNT_W'(START + 8192)),
      .wr_cnt_valid_i(1'b1),
      .fs_valid_i    (1'b0),
      .fs_ready_o    (fs_ready),
      .fs_i          ('0),
      .ctx_valid_o   (ctx_out_valid),
      .ctx_ready_i   (1'b1),
      .ctx_o         (ctx_out),
      .sym_valid_o   (sym_valid),
      .sym_ready_i   (1'b1),
      .sym_o         (sym),
      .protect_o     (protect),
      .stat_o        (stat)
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

  // The request, the context and the symbol beat are qualified by their valid
  wire [0:0] control_x = ^{ctx_in_ready, req_valid, cancel, fs_ready, ctx_out_valid, sym_valid,
                           protect, stat};

  // A context flagged with a reason is passed on unchanged, with no read and
  // no data beat
  function automatic pbd_ctx_t flagged(input int unsigned seq, input pbd_reason_e reason);
    pbd_ctx_t slot;
    slot                 = '0;
    slot.seq             = SEQ_W'(seq);
    slot.epoch           = seq[0];
    slot.desc.start      = CNT_W'(START + 4096 * seq);
    slot.desc.nsym       = NSYM_W'(200 + seq);
    slot.desc.pre        = PRE_64;
    slot.desc.modulation = MOD_QPSK;
    slot.reason          = reason;
    return slot;
  endfunction

  int unsigned contexts = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (rst_n === 1'b1 && req_valid === 1'b1) fail("read for a flagged context");
    if (rst_n === 1'b1 && sym_valid === 1'b1) fail("data beat for a flagged context");
    if (ctx_out_valid === 1'b1) begin
      pbd_ctx_t expected;
      if (^ctx_out === 1'bx) fail("context unknown while valid");
      expected = flagged(contexts, contexts == 0 ? RSN_NOT_DETECTED : RSN_GAP);
      if (ctx_out !== expected) fail($sformatf("context %0d changed or out of order", contexts));
      contexts++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n        = 1'bx;
    ctx_in_valid = 1'b0;
    ctx_in       = '0;
    bank         = '0;

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");

    // A slot not detected, then one dropped for a gap
    for (int unsigned seq = 0; seq < CONTEXTS; seq++) begin
      ctx_in       = flagged(seq, seq == 0 ? RSN_NOT_DETECTED : RSN_GAP);
      ctx_in_valid = 1'b1;
      while (ctx_in_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    ctx_in_valid = 1'b0;

    repeat (40) @(negedge clk);
    if (contexts != CONTEXTS) fail($sformatf("%0d contexts out", contexts));

    $display("TEST PASSED pbd_estim netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
