// ============================================================================
// tb_gate_detect.sv : reset and one noise-free preamble search of pbd_detect
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_detect;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 4_000;
  localparam real         DEGREE      = 3.141592653589793 / 180.0;

  // P = 32, so M = 4 segments and a noiseless peak of 3/4
  localparam int unsigned PREAMBLE    = 32;
  localparam int unsigned SEGMENTS    = PREAMBLE / 8;
  localparam longint      START       = 48'h0000_0002_1000;
  localparam int unsigned READ_LEN    = 2 * PREAMBLE + 2 * SEARCH_HALF;
  localparam real         COMPONENT   = 1000.0;
  localparam real         PHASE       = 30.0;

  // Preamble bits, c_0 in the most significant bit
  localparam logic [63:0] PREAMBLE_HEX = 64'h07BE2E64129DA3CF;

  // Reset values of the shadow set
  localparam logic [15:0] DET_THR_32  = 16'h451F;
  localparam logic [15:0] COLL_RATIO  = 16'h8000;

  // The magnitude of C comes from a CORDIC, good to about one part in 2^13
  localparam int          METRIC_TOLERANCE = 16;
  localparam int          FREQ_TOLERANCE   = 2;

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
  logic              req_ready;
  pbd_rd_req_t       req;
  logic              cancel;
  logic              fs_valid;
  logic              fs_ready;
  pbd_fs_beat_t      fs;
  logic              ctx_out_valid;
  logic              ctx_out_ready;
  pbd_ctx_t          ctx_out;
  logic [$bits(pbd_protect_t)-1:0]    protect;
  logic [$bits(pbd_stage_stat_t)-1:0] stat;

  pbd_detect u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bank_i        (bank),
      .flush_i       ('0),
      .drop_i        ('0),
      .ctx_valid_i   (ctx_in_valid),
      .ctx_ready_o   (ctx_in_ready),
      .ctx_i         (ctx_in),
      .rd_req_valid_o(req_valid),
      .rd_req_ready_i(req_ready),
      .rd_req_o      (req),
      .rd_cancel_o   (cancel),
      .wr_cnt_i      (CNT_W'(START + 4096)),
      .wr_cnt_valid_i(1'b1),
      .fs_valid_i    (fs_valid),
      .fs_ready_o    (fs_ready),
      .fs_i          (fs),
      .fs_held_i     (1'b0),
      .ctx_valid_o   (ctx_out_valid),
      .ctx_ready_i   (ctx_out_ready),
      .ctx_o         (ctx_out),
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

  // The request and the context are qualified by their valid
  wire [0:0] control_x = ^{ctx_in_ready, req_valid, cancel, fs_ready, ctx_out_valid, protect,
                           stat};

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (req_valid === 1'b1 && ^req === 1'bx) fail("read request unknown while valid");
    if (ctx_out_valid === 1'b1 && ^ctx_out === 1'bx) fail("context unknown while valid");
    if (rst_n === 1'b1 && cancel === 1'b1) fail("read cancelled");
  end

  // ==========================================================================
  // Matched-filter output and the detection metric
  // ==========================================================================

  // Preamble symbols k at counters START + 2k, zero at every other counter
  function automatic int filtered(input longint count, input bit imaginary);
    longint offset;
    int     k;
    real    re;
    real    im;
    real    value;
    offset = count - START;
    if (offset < 0 || offset >= 2 * PREAMBLE || offset % 2 != 0) return 0;
    k     = int'(offset / 2);
    re    = PREAMBLE_HEX[63-2*k] ? -COMPONENT : COMPONENT;
    im    = PREAMBLE_HEX[62-2*k] ? -COMPONENT : COMPONENT;
    value = imaginary ? re * $sin(PHASE * DEGREE) + im * $cos(PHASE * DEGREE)
                      : re * $cos(PHASE * DEGREE) - im * $sin(PHASE * DEGREE);
    return $rtoi(value + (value < 0.0 ? -0.5 : 0.5));
  endfunction

  // L(h) = |C(h)| / (8 G(h)), zero where G is zero
  function automatic real metric(input int h);
    real seg_re[SEGMENTS];
    real seg_im[SEGMENTS];
    real diff_re;
    real diff_im;
    real energy;
    real y_re;
    real y_im;
    real p_re;
    real p_im;
    energy = 0.0;
    for (int m = 0; m < SEGMENTS; m++) begin
      seg_re[m] = 0.0;
      seg_im[m] = 0.0;
    end
    for (int k = 0; k < PREAMBLE; k++) begin
      y_re = real'(filtered(START + 2 * k + h, 1'b0));
      y_im = real'(filtered(START + 2 * k + h, 1'b1));
      p_re = PREAMBLE_HEX[63-2*k] ? -1.0 : 1.0;
      p_im = PREAMBLE_HEX[62-2*k] ? -1.0 : 1.0;
      seg_re[k/8] += y_re * p_re + y_im * p_im;
      seg_im[k/8] += y_im * p_re - y_re * p_im;
      energy += y_re * y_re + y_im * y_im;
    end
    diff_re = 0.0;
    diff_im = 0.0;
    for (int m = 1; m < SEGMENTS; m++) begin
      diff_re += seg_re[m] * seg_re[m-1] + seg_im[m] * seg_im[m-1];
      diff_im += seg_im[m] * seg_re[m-1] - seg_re[m] * seg_im[m-1];
    end
    // Reference symbols of unit energy carry a factor 1/2 into C
    if (energy == 0.0) return 0.0;
    return $sqrt(diff_re * diff_re + diff_im * diff_im) / 2.0 / (8.0 * energy);
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  real          metrics[2*SEARCH_HALF+1];
  int           peak_h;
  int           expected_peak;
  int           expected_second;
  pbd_rd_req_t  seen_req;
  pbd_ctx_t     seen_ctx;
  logic signed [5:0]  timing;
  logic signed [15:0] freq;

  initial begin
    rst_n         = 1'bx;
    ctx_in_valid  = 1'b0;
    ctx_in        = '0;
    req_ready     = 1'b0;
    fs_valid      = 1'b0;
    fs            = '0;
    ctx_out_ready = 1'b0;

    bank               = '0;
    bank[0].det_thr[0] = DET_THR_32;
    bank[0].coll_ratio = COLL_RATIO;
    bank[1]            = bank[0];

    // Expected peak and second peak at least four steps away
    peak_h = 0;
    for (int h = -int'(SEARCH_HALF); h <= int'(SEARCH_HALF); h++) begin
      metrics[h+SEARCH_HALF] = metric(h);
      if (metrics[h+SEARCH_HALF] > metrics[peak_h+SEARCH_HALF]) peak_h = h;
    end
    expected_peak   = $rtoi(metrics[peak_h+SEARCH_HALF] * 65536.0);
    expected_second = 0;
    for (int h = -int'(SEARCH_HALF); h <= int'(SEARCH_HALF); h++) begin
      if ((h - peak_h >= 4 || peak_h - h >= 4)
          && $rtoi(metrics[h+SEARCH_HALF] * 65536.0) > expected_second) begin
        expected_second = $rtoi(metrics[h+SEARCH_HALF] * 65536.0);
      end
    end
    $display("expected peak %0d at h = %0d, second %0d", expected_peak, peak_h, expected_second);
    if (peak_h != 0) fail("bench metric peak off the true timing");

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");

    // One slot with a 32-symbol preamble
    ctx_in                 = '0;
    ctx_in.seq             = SEQ_W'(5);
    ctx_in.desc.start      = CNT_W'(START);
    ctx_in.desc.nsym       = NSYM_W'(256);
    ctx_in.desc.pre        = PRE_32;
    ctx_in.desc.modulation = MOD_QPSK;
    ctx_in_valid           = 1'b1;
    while (ctx_in_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    ctx_in_valid = 1'b0;

    // The search window as one read
    while (req_valid !== 1'b1) @(negedge clk);
    seen_req  = req;
    req_ready = 1'b1;
    @(negedge clk);
    req_ready = 1'b0;
    if (seen_req.start !== CNT_W'(START - SEARCH_HALF)) fail($sformatf("read start %h", seen_req.start));
    if (seen_req.len !== RD_LEN_W'(READ_LEN)) fail($sformatf("read length %0d", seen_req.len));
    if (seen_req.tag.req !== 2'(REQ_DETECT)) fail("read tag requester");

    for (int unsigned beat = 0; beat < READ_LEN; beat++) begin
      longint count;
      count         = START - SEARCH_HALF + beat;
      fs            = '0;
      fs.tag        = seen_req.tag;
      fs.cnt        = CNT_W'(count);
      fs.sample.i   = FSAMP_W'(filtered(count, 1'b0));
      fs.sample.q   = FSAMP_W'(filtered(count, 1'b1));
      fs.last       = (beat == READ_LEN - 1);
      fs_valid      = 1'b1;
      while (fs_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    fs_valid = 1'b0;

    // Result of the search
    while (ctx_out_valid !== 1'b1) @(negedge clk);
    seen_ctx      = ctx_out;
    ctx_out_ready = 1'b1;
    @(negedge clk);
    ctx_out_ready = 1'b0;
    timing = seen_ctx.det.timing;
    freq   = seen_ctx.det.freq;
    $display("decision %0d timing %0d peak %0d second %0d freq %0d", seen_ctx.det.decision,
             timing, seen_ctx.det.peak, seen_ctx.det.second, freq);
    if (seen_ctx.seq !== SEQ_W'(5)) fail($sformatf("context seq %0d", seen_ctx.seq));
    if (seen_ctx.reason !== RSN_NONE) fail($sformatf("reason %0d", seen_ctx.reason));
    if (seen_ctx.det.decision !== DET_SINGLE) fail("decision");
    if (timing !== 6'(peak_h)) fail($sformatf("timing %0d", timing));
    if (int'(seen_ctx.det.peak) - expected_peak > METRIC_TOLERANCE
        || expected_peak - int'(seen_ctx.det.peak) > METRIC_TOLERANCE) begin
      fail($sformatf("peak %0d, expected %0d", seen_ctx.det.peak, expected_peak));
    end
    if (int'(seen_ctx.det.second) - expected_second > METRIC_TOLERANCE
        || expected_second - int'(seen_ctx.det.second) > METRIC_TOLERANCE) begin
      fail($sformatf("second %0d, expected %0d", seen_ctx.det.second, expected_second));
    end
    if (freq > FREQ_TOLERANCE || freq < -FREQ_TOLERANCE) fail($sformatf("freq %0d", freq));

    repeat (20) @(negedge clk);
    if (ctx_out_valid !== 1'b0) fail("second context");
    $display("TEST PASSED pbd_detect netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
