// ============================================================================
// tb_gate_rrec.sv : reset and one recovered slot of the pbd_rrec netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_rrec;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 5_000;
  // The store shows both buffers taken until its RAM clears end
  localparam int unsigned STORE_CLEAR = LLR_ROWS + 8;
  localparam int unsigned CODE_FIELDS = 21;
  localparam int unsigned SYMBOL_LIMIT = 512;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic                                        ctx_valid;
  logic                                        ctx_ready;
  pbd_ctx_t                                    ctx;
  logic                                        llr_valid;
  logic                                        llr_ready;
  pbd_llr_beat_t                               llr;
  logic          [                        1:0] owner;
  pbd_llr_rd_t                                 rd;
  pbd_llr_rsp_t                                rsp;
  pbd_llr_wr_t                                 wr;
  pbd_release_t                                release_buf;
  logic                                        job_valid;
  logic                                        job_ready;
  pbd_dec_job_t                                job;
  logic          [$bits(pbd_stage_stat_t)-1:0] stat;

  pbd_rrec u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    ('0),
      .drop_i     ('0),
      .ctx_valid_i(ctx_valid),
      .ctx_ready_o(ctx_ready),
      .ctx_i      (ctx),
      .llr_valid_i(llr_valid),
      .llr_ready_o(llr_ready),
      .llr_i      (llr),
      .owner_i    (owner),
      .rd_o       (rd),
      .rsp_i      (rsp),
      .wr_o       (wr),
      .release_o  (release_buf),
      .job_valid_o(job_valid),
      .job_ready_i(job_ready),
      .job_o      (job),
      .stat_o     (stat)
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

  // Row, buffer and job are qualified by their valid
  wire [0:0] control_x = ^{ctx_ready, llr_ready, rd.valid, wr.valid, release_buf.valid, job_valid,
                           stat};

  always @(negedge clk) begin
    if (released) begin
      if (control_x === 1'bx) fail("control output unknown out of reset");
      if (rd.valid === 1'b1 && ^{rd.buf_idx, rd.row} === 1'bx) fail("read address unknown");
      if (wr.valid === 1'b1 && ^{wr.buf_idx, wr.row} === 1'bx) fail("write address unknown");
      if (job_valid === 1'b1 && ^job === 1'bx) fail("job unknown while valid");
      if (release_buf.valid === 1'b1) fail("release without a drop or flush");
    end
  end

  // ==========================================================================
  // LLR store model
  // ==========================================================================

  // Rows start unknown, so a read of a row that the clear missed shows up.
  // A read of the row written in the same cycle is undefined in the macros
  // and returns x here.
  pbd_llr_row_t       store                [2][LLR_ROWS];
  pbd_llr_rsp_t       rsp_stage;
  logic         [1:0] decoder_owns = 2'b00;
  logic               store_ready = 1'b0;

  assign owner = store_ready ? decoder_owns : 2'b11;

  always @(posedge clk) begin
    pbd_llr_row_t word;
    rsp_stage.valid             <= released && (rd.valid === 1'b1);
    rsp_stage.ecc_corrected     <= 1'b0;
    rsp_stage.ecc_uncorrectable <= 1'b0;
    rsp                         <= rsp_stage;
    if (released && rd.valid === 1'b1) begin
      if (owner[rd.buf_idx] !== 1'b0 || rd.row >= LLR_ROWS) begin
        fail($sformatf("read of buffer %0d row %0d not owned", rd.buf_idx, rd.row));
      end
      word = store[rd.buf_idx][rd.row];
      if (wr.valid === 1'b1 && wr.buf_idx == rd.buf_idx && wr.row == rd.row) word = 'x;
      rsp_stage.data <= word;
    end
    if (released && wr.valid === 1'b1) begin
      if (owner[wr.buf_idx] !== 1'b0 || wr.row >= LLR_ROWS) begin
        fail($sformatf("write of buffer %0d row %0d not owned", wr.buf_idx, wr.row));
      end
      store[wr.buf_idx][wr.row] <= wr.data;
    end
  end

  // Icarus keeps no queue of structures, so jobs are queued as vectors.
  // A block job with a buffer passes that buffer to the decoder.
  logic [$bits(pbd_dec_job_t)-1:0] job_seen[$];

  always @(posedge clk) begin
    if (released && job_valid === 1'b1 && job_ready === 1'b1) begin
      job_seen.push_back(job);
      if (!job.slot_end && job.ctx.buf_valid) decoder_owns[job.buf_idx] <= 1'b1;
    end
  end

  // ==========================================================================
  // Slot and expected buffer
  // ==========================================================================

  int          code_field[ CODE_FIELDS];
  int          symbol_llr[SYMBOL_LIMIT] [     4];
  int          expected  [    LLR_ROWS] [ZC_MAX];
  int unsigned symbols;
  int unsigned zc;
  int unsigned qm;

  // Icarus scans into plain variables only, so each value passes through one
  task automatic read_data();
    string path;
    int    file;
    int    value;
    if (!$value$plusargs("data=%s", path)) fail("no +data folder");

    file = $fopen({path, "/rrec_slot.txt"}, "r");
    if (file == 0) fail("no rrec_slot.txt");
    for (int field = 0; field < CODE_FIELDS; field++) begin
      if ($fscanf(file, "%d", value) != 1) fail("short code line");
      code_field[field] = value;
    end
    zc      = code_field[8];
    symbols = code_field[15];
    qm      = code_field[16];
    if (symbols > SYMBOL_LIMIT || qm > 4 || zc > ZC_MAX) fail("slot out of range");
    for (int symbol = 0; symbol < symbols; symbol++) begin
      for (int bit_index = 0; bit_index < qm; bit_index++) begin
        if ($fscanf(file, "%d", value) != 1) fail("short LLR list");
        symbol_llr[symbol][bit_index] = value;
      end
    end
    $fclose(file);

    file = $fopen({path, "/rrec_rows.txt"}, "r");
    if (file == 0) fail("no rrec_rows.txt");
    for (int row = 0; row < LLR_ROWS; row++) begin
      for (int lane = 0; lane < zc; lane++) begin
        if ($fscanf(file, "%d", value) != 1) fail("short row list");
        expected[row][lane] = value;
      end
    end
    $fclose(file);
  endtask

  function automatic pbd_ctx_t slot_ctx();
    pbd_ctx_t value;
    value                 = '0;
    value.seq             = SEQ_W'(code_field[0]);
    value.desc.nsym       = NSYM_W'(code_field[1]);
    value.desc.pre        = pbd_pre_e'(code_field[2]);
    value.desc.modulation = pbd_mod_e'(code_field[3]);
    value.desc.pilots     = code_field[4][0];
    value.desc.a_bits     = A_W'(code_field[5]);
    value.code.bg2        = code_field[6][0];
    value.code.ils        = 3'(code_field[7]);
    value.code.zc         = ZC_W'(code_field[8]);
    value.code.kb         = 5'(code_field[9]);
    value.code.kprime     = K_W'(code_field[10]);
    value.code.k          = K_W'(code_field[11]);
    value.code.filler     = K_W'(code_field[12]);
    value.code.ncb        = NCB_W'(code_field[13]);
    value.code.e          = E_W'(code_field[14]);
    value.code.data_syms  = NSYM_W'(code_field[15]);
    value.code.qm         = 3'(code_field[16]);
    value.code.layers     = LAYER_W'(code_field[17]);
    value.code.cb_last    = CB_W'(code_field[18]);
    value.code.known      = 4'(code_field[19]);
    value.code.e_split    = CB_W'(code_field[20]);
    value.reason          = RSN_NONE;
    return value;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    pbd_ctx_t                   sent;
    pbd_dec_job_t               seen;
    int                         mismatches;
    logic         [  APP_W-1:0] app_value;
    logic         [4*LLR_W-1:0] values;

    rst_n     = 1'bx;
    ctx_valid = 1'b0;
    ctx       = '0;
    llr_valid = 1'b0;
    llr       = '0;
    job_ready = 1'b1;
    read_data();
    sent = slot_ctx();

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n    = 1'b1;
    released = 1'b1;
    if (control_x === 1'bx) fail("control output unknown after reset");
    fork
      begin
        repeat (STORE_CLEAR) @(negedge clk);
        store_ready = 1'b1;
      end
    join_none

    // Context, then one beat per data symbol
    ctx       = sent;
    ctx_valid = 1'b1;
    while (ctx_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    ctx_valid = 1'b0;

    for (int symbol = 0; symbol < symbols; symbol++) begin
      // Icarus takes no variable index into a structure member on the left
      values = '0;
      for (int bit_index = 0; bit_index < qm; bit_index++) begin
        values[bit_index*LLR_W+:LLR_W] = LLR_W'(symbol_llr[symbol][bit_index]);
      end
      llr       = '0;
      llr.llr   = values;
      llr.count = 3'(qm);
      llr.last  = (symbol == symbols - 1);
      llr_valid = 1'b1;
      while (llr_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    llr_valid = 1'b0;
    llr       = '0;

    // Block job with the filled buffer
    while (job_seen.size() == 0) @(negedge clk);
    seen = job_seen.pop_front();
    if (seen.slot_end !== 1'b0 || seen.flushed !== 1'b0 || seen.block !== '0)
      fail("first item not block 0");
    if (seen.ctx.buf_valid !== 1'b1 || seen.buf_idx !== seen.ctx.buf_idx)
      fail("block job without its buffer");
    if (seen.ctx.seq !== sent.seq || seen.ctx.reason !== RSN_NONE || seen.ctx.code !== sent.code) begin
      fail("block job context");
    end
    if (seen.ctx.llr_zero !== 1'b0) fail("llr_zero on a block with LLRs");

    mismatches = 0;
    for (int row = 0; row < LLR_ROWS; row++) begin
      for (int lane = 0; lane < zc; lane++) begin
        app_value = store[seen.buf_idx][row][lane];
        if (app_value !== APP_W'(expected[row][lane])) begin
          if (mismatches < 10) begin
            $display("row %0d lane %0d: %0d, expected %0d", row, lane, $signed(app_value),
                     expected[row][lane]);
          end
          mismatches++;
        end
      end
    end
    if (mismatches != 0) fail($sformatf("%0d buffer positions differ", mismatches));

    // Slot-end item
    while (job_seen.size() == 0) @(negedge clk);
    seen = job_seen.pop_front();
    if (seen.slot_end !== 1'b1 || seen.ctx.buf_valid !== 1'b0) fail("second item not the slot end");
    if (seen.ctx.seq !== sent.seq || seen.ctx.reason !== RSN_NONE) fail("slot-end context");

    repeat (20) @(negedge clk);
    if (job_seen.size() != 0) fail("item left over");
    if (ctx_ready !== 1'b1) fail("not ready for the next slot");
    $display("compared %0d buffer positions of %0d symbols", LLR_ROWS * zc, symbols);
    $display("TEST PASSED pbd_rrec netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
