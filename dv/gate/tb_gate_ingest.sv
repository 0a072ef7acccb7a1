// ============================================================================
// tb_gate_ingest.sv : reset, write and read back of the pbd_ingest netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_ingest;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 40_000;
  localparam longint      FIRST_CNT   = 1000;
  localparam int unsigned SAMPLES     = 400;
  localparam longint      READ_START  = 1200;
  localparam int unsigned READ_LEN    = 40;
  localparam int unsigned READ_BEATS  = READ_LEN + 2 * MF_HALF;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic [$bits(pbd_static_t)-1:0] cfg;
  logic                           init_done;
  logic                           s_valid;
  logic                           s_ready;
  logic [2*SAMPLE_W-1:0]          s_data;
  logic [CNT_W-1:0]               s_user;
  pbd_cnt_t                       wr_cnt;
  logic                           wr_cnt_valid;
  logic                           gap_event;
  logic [1:0]                     req_valid;
  logic [1:0]                     req_ready;
  pbd_rd_req_t [1:0]              req;
  logic                           raw_valid;
  pbd_raw_beat_t                  raw;
  logic [$bits(pbd_drop_t)-1:0]       drop;
  logic [INGEST_ECC_RAMS*$bits(pbd_ecc_event_t)-1:0] ecc;

  pbd_ingest u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .flush_i        ('0),
      .scrub_tick_i   (1'b0),
      .init_done_o    (init_done),
      .s_axis_tvalid_i(s_valid),
      .s_axis_tready_o(s_ready),
      .s_axis_tdata_i (s_data),
      .s_axis_tuser_i (s_user),
      .wr_cnt_o       (wr_cnt),
      .wr_cnt_valid_o (wr_cnt_valid),
      .gap_event_o    (gap_event),
      .rd_req_valid_i (req_valid),
      .rd_req_ready_o (req_ready),
      .rd_req_i       (req),
      .rd_cancel_i    (2'b00),
      .raw_valid_o    (raw_valid),
      .raw_ready_i    (1'b1),
      .raw_o          (raw),
      .protect_i      ('0),
      .drop_o         (drop),
      .ecc_o          (ecc)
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

  // The counter and the beat are qualified by their valid
  wire [0:0] control_x = ^{init_done, s_ready, wr_cnt_valid, gap_event, req_ready, raw_valid,
                           drop, ecc};

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (raw_valid === 1'b1 && ^raw === 1'bx) fail("raw beat unknown while valid");
  end

  function automatic pbd_sample_t sample_at(input longint count);
    pbd_sample_t sample;
    sample.i = SAMPLE_W'(count * 7);
    sample.q = SAMPLE_W'(~count);
    return sample;
  endfunction

  // Read beats start MF_HALF samples ahead of the request
  int unsigned beats = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && raw_valid === 1'b1) begin
      longint expected;
      expected = READ_START - MF_HALF + beats;
      if (raw.requester !== 1'b0) fail("beat for the wrong requester");
      if (raw.cnt !== CNT_W'(expected)) fail($sformatf("beat %0d: cnt %0d", beats, raw.cnt));
      if (raw.sample !== sample_at(expected)) fail($sformatf("beat %0d: sample %h", beats, raw.sample));
      if (raw.first !== (beats == 0)) fail($sformatf("beat %0d: first %b", beats, raw.first));
      if (raw.last !== (beats == READ_BEATS - 1)) fail($sformatf("beat %0d: last %b", beats, raw.last));
      if (raw.ecc_uncorrectable !== 1'b0) fail($sformatf("beat %0d: uncorrectable", beats));
      beats++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n     = 1'bx;
    cfg       = '0;
    s_valid   = 1'b0;
    s_data    = '0;
    s_user    = '0;
    req_valid = 2'b00;
    req       = '0;

    // Reset from unknown state, then the RAM clear
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");
    while (init_done !== 1'b1) @(negedge clk);

    // Samples with consecutive counters
    for (int k = 0; k < SAMPLES; k++) begin
      s_valid = 1'b1;
      s_user  = CNT_W'(FIRST_CNT + k);
      s_data  = sample_at(FIRST_CNT + k);
      while (s_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    s_valid = 1'b0;
    if (gap_event === 1'b1) fail("gap on consecutive counters");

    // One detector read inside the written span
    req_valid[REQ_DETECT]       = 1'b1;
    req[REQ_DETECT].tag         = '0;
    req[REQ_DETECT].start       = CNT_W'(READ_START);
    req[REQ_DETECT].len         = RD_LEN_W'(READ_LEN);
    while (req_ready[REQ_DETECT] !== 1'b1) @(negedge clk);
    @(negedge clk);
    req_valid = 2'b00;

    while (beats < READ_BEATS) @(negedge clk);
    repeat (20) @(negedge clk);
    if (beats != READ_BEATS) fail($sformatf("%0d beats", beats));

    $display("TEST PASSED pbd_ingest netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
