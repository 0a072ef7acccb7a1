// ============================================================================
// tb_gate_llr_store.sv : reset and one block handover of the pbd_llr_store netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_llr_store;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000;
  localparam logic BUFFER = 1'b1;
  localparam int unsigned ROWS_USED = 4;
  localparam int unsigned ROW_UNUSED = 30;
  localparam int unsigned SEQ = 'h21;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic                                                       init_done;
  pbd_llr_rd_t                                                rrec_rd;
  pbd_llr_rsp_t                                               rrec_rsp;
  pbd_llr_wr_t                                                rrec_wr;
  pbd_llr_rd_t                                                ldpc_rd;
  pbd_llr_dec_rsp_t                                           ldpc_rsp;
  pbd_release_t                                               ldpc_release;
  logic                                                       job_in_valid;
  logic                                                       job_in_ready;
  pbd_dec_job_t                                               job_in;
  logic                                                       job_out_valid;
  logic                                                       job_out_ready;
  pbd_dec_job_t                                               job_out;
  logic             [                                    1:0] owner;
  logic                                                       idle;
  logic                                                       flush_idle;
  logic             [LLR_ECC_RAMS*$bits(pbd_ecc_event_t)-1:0] ecc;

  pbd_llr_store u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       ('0),
      .drop_i        ('0),
      .scrub_tick_i  (1'b0),
      .init_done_o   (init_done),
      .rrec_rd_i     (rrec_rd),
      .rrec_rsp_o    (rrec_rsp),
      .rrec_wr_i     (rrec_wr),
      .rrec_release_i('0),
      .ldpc_rd_i     (ldpc_rd),
      .ldpc_rsp_o    (ldpc_rsp),
      .ldpc_wr_i     ('0),
      .ldpc_release_i(ldpc_release),
      .job_valid_i   (job_in_valid),
      .job_ready_o   (job_in_ready),
      .job_i         (job_in),
      .job_valid_o   (job_out_valid),
      .job_ready_i   (job_out_ready),
      .job_o         (job_out),
      .owner_o       (owner),
      .idle_o        (idle),
      .flush_idle_o  (flush_idle),
      .ecc_o         (ecc)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Checks start at the release of reset. A two-state RTL run has no
  // unknown reset, so rst_n alone cannot mark the unknown phase there.
  logic        released = 1'b0;
  int unsigned cycle = 0;

  task automatic fail(input string message);
    $fatal(1, "TEST FAILED %s (cycle %0d)", message, cycle);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) fail("cycle watchdog");
  end

  // Response data and the job are qualified by their valid
  wire [0:0] control_x = ^{init_done, rrec_rsp.valid, rrec_rsp.ecc_corrected,
                           rrec_rsp.ecc_uncorrectable, ldpc_rsp.valid, ldpc_rsp.ecc_corrected,
                           ldpc_rsp.ecc_uncorrectable, ldpc_rsp.erased, job_in_ready,
                           job_out_valid, owner, idle, flush_idle, ecc};

  always @(negedge clk) begin
    if (released && control_x === 1'bx) fail("control output unknown out of reset");
    if (job_out_valid === 1'b1 && ^job_out === 1'bx) fail("job unknown while valid");
  end

  // Rows written: the first two, one in the middle and the last
  function automatic int unsigned row_used(input int unsigned index);
    case (index)
      0:       return 0;
      1:       return 1;
      2:       return 25;
      default: return LLR_ROWS - 1;
    endcase
  endfunction

  function automatic pbd_llr_row_t pattern(input int unsigned row);
    pbd_llr_row_t value;
    for (int lane = 0; lane < LANES; lane++) value[lane] = APP_W'(row * 29 + lane * 13 + 7);
    return value;
  endfunction

  // Every read is answered LLR_RD_LAT cycles later on the port that made it
  int unsigned rrec_issued[$];
  int unsigned rrec_rows[$];
  int unsigned ldpc_issued[$];
  int unsigned ldpc_rows[$];
  int unsigned responses = 0;

  task automatic check_row(input string port, input int unsigned row, input pbd_llr_row_t data);
    if (row == ROW_UNUSED) begin
      if ($isunknown(data)) fail($sformatf("%s: cleared row %0d unknown", port, row));
    end else if (data !== pattern(row)) begin
      fail($sformatf("%s: row %0d read back wrong", port, row));
    end
  endtask

  always @(posedge clk) begin
    if (released) begin
      if (rrec_rd.valid === 1'b1) begin
        rrec_issued.push_back(cycle);
        rrec_rows.push_back(rrec_rd.row);
      end
      if (ldpc_rd.valid === 1'b1) begin
        ldpc_issued.push_back(cycle);
        ldpc_rows.push_back(ldpc_rd.row);
      end
      if (rrec_rsp.valid === 1'b1) begin
        if (rrec_issued.size() == 0) fail("rate-recovery response without a read");
        if (cycle - rrec_issued.pop_front() != LLR_RD_LAT) fail("rate-recovery read latency");
        if (rrec_rsp.ecc_corrected !== 1'b0 || rrec_rsp.ecc_uncorrectable !== 1'b0) begin
          fail("rate-recovery read flagged");
        end
        check_row("rate recovery", rrec_rows.pop_front(), rrec_rsp.data);
        responses++;
      end
      if (ldpc_rsp.valid === 1'b1) begin
        if (ldpc_issued.size() == 0) fail("decoder response without a read");
        if (cycle - ldpc_issued.pop_front() != LLR_RD_LAT) fail("decoder read latency");
        if (ldpc_rsp.ecc_corrected !== 1'b0 || ldpc_rsp.ecc_uncorrectable !== 1'b0
            || ldpc_rsp.erased !== '0) begin
          fail("decoder read flagged");
        end
        check_row("decoder", ldpc_rows.pop_front(), ldpc_rsp.data);
        responses++;
      end
    end
  end

  task automatic expect_state(input string step, input logic [1:0] owners, input logic idle_now,
                              input logic flush_idle_now, input logic job_waiting);
    if (owner !== owners || idle !== idle_now || flush_idle !== flush_idle_now
        || job_out_valid !== job_waiting) begin
      fail($sformatf(
           "%s: owner %b idle %b flush_idle %b job_valid %b",
           step,
           owner,
           idle,
           flush_idle,
           job_out_valid
           ));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    pbd_dec_job_t block_job;
    pbd_dec_job_t end_job;

    rst_n                   = 1'bx;
    rrec_rd                 = '0;
    rrec_wr                 = '0;
    ldpc_rd                 = '0;
    ldpc_release            = '0;
    job_in_valid            = 1'b0;
    job_in                  = '0;
    job_out_ready           = 1'b0;

    block_job               = '0;
    block_job.ctx.seq       = SEQ_W'(SEQ);
    block_job.ctx.code.zc   = ZC_W'(ZC_MAX);
    block_job.ctx.reason    = RSN_NONE;
    block_job.ctx.buf_valid = 1'b1;
    block_job.ctx.buf_idx   = BUFFER;
    block_job.buf_idx       = BUFFER;
    end_job                 = block_job;
    end_job.ctx.buf_valid   = 1'b0;
    end_job.slot_end        = 1'b1;

    // Reset from unknown state. Both buffers belong to rate recovery, which
    // sees them taken until the RAM clears end.
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n    = 1'b1;
    released = 1'b1;
    if (control_x === 1'bx) fail("control output unknown after reset");
    expect_state("after reset", 2'b11, 1'b1, 1'b1, 1'b0);
    while (init_done !== 1'b1) begin
      expect_state("during the clear", 2'b11, 1'b1, 1'b1, 1'b0);
      @(negedge clk);
    end
    expect_state("after the clear", 2'b00, 1'b1, 1'b1, 1'b0);
    if (job_in_ready !== 1'b1) fail("queue not ready");

    // Rate recovery writes a few rows and reads one back
    for (int index = 0; index < ROWS_USED; index++) begin
      rrec_wr.valid   = 1'b1;
      rrec_wr.buf_idx = BUFFER;
      rrec_wr.row     = ROW_W'(row_used(index));
      rrec_wr.data    = pattern(row_used(index));
      @(negedge clk);
    end
    rrec_wr         = '0;
    rrec_rd.valid   = 1'b1;
    rrec_rd.buf_idx = BUFFER;
    rrec_rd.row     = ROW_W'(row_used(2));
    @(negedge clk);
    rrec_rd = '0;
    repeat (LLR_RD_LAT + 1) @(negedge clk);
    if (responses != 1) fail("no rate-recovery response");

    // The block job takes the buffer to the decoder side
    job_in       = block_job;
    job_in_valid = 1'b1;
    @(negedge clk);
    job_in_valid = 1'b0;
    expect_state("after the push", {BUFFER, !BUFFER}, 1'b0, 1'b0, 1'b1);
    if (job_out !== block_job) fail("queued job differs");
    job_in       = end_job;
    job_in_valid = 1'b1;
    @(negedge clk);
    job_in_valid  = 1'b0;

    job_out_ready = 1'b1;
    @(negedge clk);
    if (job_out !== end_job) fail("slot-end item not next");
    @(negedge clk);
    job_out_ready = 1'b0;
    expect_state("after the pops", {BUFFER, !BUFFER}, 1'b0, 1'b0, 1'b0);

    // The decoder reads the rows back, and one the block never wrote
    for (int index = 0; index <= ROWS_USED; index++) begin
      ldpc_rd.valid   = 1'b1;
      ldpc_rd.buf_idx = BUFFER;
      ldpc_rd.row     = ROW_W'(index < ROWS_USED ? row_used(index) : ROW_UNUSED);
      @(negedge clk);
    end
    ldpc_rd = '0;
    repeat (LLR_RD_LAT + 1) @(negedge clk);
    if (responses != ROWS_USED + 2) fail($sformatf("%0d responses", responses));

    // Release returns the buffer, and the store is idle again
    ldpc_release.valid   = 1'b1;
    ldpc_release.buf_idx = BUFFER;
    @(negedge clk);
    ldpc_release = '0;
    expect_state("after the release", 2'b00, 1'b1, 1'b1, 1'b0);

    repeat (10) @(negedge clk);
    if (rrec_issued.size() != 0 || ldpc_issued.size() != 0) fail("read left unanswered");
    $display("compared %0d rows read back", responses);
    $display("TEST PASSED pbd_llr_store netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
