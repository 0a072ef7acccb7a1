// ============================================================================
// tb_gate_ldpc.sv : reset and two block decodes of the pbd_ldpc netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_ldpc;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 5_000;
  localparam int unsigned BLOCKS = 2;
  localparam int unsigned FIELDS = 29;
  localparam int unsigned CODE_FIELDS = 15;
  localparam int unsigned MAX_WORDS = MAX_KPRIME / PAY_WORD_W;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  pbd_shadow_t      [                                     1:0] bank;
  logic                                                        init_done;
  logic                                                        job_valid;
  logic                                                        job_ready;
  pbd_dec_job_t                                                job;
  pbd_llr_rd_t                                                 rd;
  pbd_llr_dec_rsp_t                                            rsp;
  pbd_llr_wr_t                                                 wr;
  pbd_release_t                                                release_buf;
  logic                                                        item_valid;
  pbd_dec_item_t                                               item;
  logic                                                        pay_valid;
  pbd_pay_beat_t                                               pay;
  logic             [LDPC_ECC_RAMS*$bits(pbd_ecc_event_t)-1:0] ecc;
  logic             [             $bits(pbd_stage_stat_t)-1:0] stat;
  logic                                                        idle;

  pbd_ldpc u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .bank_i      (bank),
      .flush_i     ('0),
      .drop_i      ('0),
      .scrub_tick_i(1'b0),
      .init_done_o (init_done),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .rd_o        (rd),
      .rsp_i       (rsp),
      .wr_o        (wr),
      .release_o   (release_buf),
      .ctx_valid_o (item_valid),
      .ctx_ready_i (1'b1),
      .ctx_o       (item),
      .pay_valid_o (pay_valid),
      .pay_ready_i (1'b1),
      .pay_o       (pay),
      .ecc_o       (ecc),
      .stat_o      (stat),
      .idle_o      (idle)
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

  // Addresses, items and beats are qualified by their valid
  wire [0:0] control_x = ^{init_done, job_ready, rd.valid, wr.valid, release_buf.valid, item_valid,
                           pay_valid, ecc, stat, idle};

  // Icarus keeps no queue of structures, so items and beats are queued as vectors
  logic [$bits(pbd_dec_item_t)-1:0] item_seen[$];
  logic [$bits(pbd_pay_beat_t)-1:0] beat_seen[$];

  always @(negedge clk) begin
    if (released) begin
      if (control_x === 1'bx) fail("control output unknown out of reset");
      if (rd.valid === 1'b1 && ^{rd.buf_idx, rd.row} === 1'bx) fail("read address unknown");
      if (wr.valid === 1'b1 && ^{wr.buf_idx, wr.row} === 1'bx) fail("write address unknown");
      if (release_buf.valid === 1'b1 && ^release_buf === 1'bx) fail("release unknown");
    end
  end

  always @(posedge clk) begin
    if (released && item_valid === 1'b1) begin
      if (^item === 1'bx) fail("item unknown while valid");
      item_seen.push_back(item);
    end
    if (released && pay_valid === 1'b1) begin
      if (^pay === 1'bx) fail("payload beat unknown while valid");
      beat_seen.push_back(pay);
    end
  end

  // ==========================================================================
  // LLR store model
  // ==========================================================================

  // A read of the row written in the same cycle is undefined in the macros
  // and returns x here
  pbd_llr_row_t           store        [2][LLR_ROWS];
  logic             [1:0] held = 2'b00;
  pbd_llr_dec_rsp_t       rsp_stage;
  int unsigned            releases = 0;
  int unsigned            reads = 0;
  int unsigned            writes = 0;

  always @(posedge clk) begin
    pbd_llr_row_t word;
    rsp_stage.valid             <= released && (rd.valid === 1'b1);
    rsp_stage.ecc_corrected     <= 1'b0;
    rsp_stage.ecc_uncorrectable <= 1'b0;
    rsp_stage.erased            <= '0;
    rsp                         <= rsp_stage;
    if (released && rd.valid === 1'b1) begin
      if (held[rd.buf_idx] !== 1'b1 || rd.row >= LLR_ROWS) begin
        fail($sformatf("read of buffer %0d row %0d not held", rd.buf_idx, rd.row));
      end
      word = store[rd.buf_idx][rd.row];
      if (wr.valid === 1'b1 && wr.buf_idx == rd.buf_idx && wr.row == rd.row) word = 'x;
      rsp_stage.data <= word;
      reads++;
    end
    if (released && wr.valid === 1'b1) begin
      if (held[wr.buf_idx] !== 1'b1 || wr.row >= LLR_ROWS) begin
        fail($sformatf("write of buffer %0d row %0d not held", wr.buf_idx, wr.row));
      end
      store[wr.buf_idx][wr.row] <= wr.data;
      writes++;
    end
    if (released && release_buf.valid === 1'b1) begin
      if (held[release_buf.buf_idx] !== 1'b1) fail("release of a buffer not held");
      held[release_buf.buf_idx] <= 1'b0;
      releases++;
    end
  end

  // ==========================================================================
  // Code blocks and expected decodes
  // ==========================================================================

  // One line of fields per block in the case file
  localparam int unsigned F_SEQ = 0;
  localparam int unsigned F_EPOCH = 1;
  localparam int unsigned F_BUFFER = 2;
  localparam int unsigned F_NSYM = 3;
  localparam int unsigned F_CODE = 8;
  localparam int unsigned F_MAX_ITER = 23;
  localparam int unsigned F_EARLY_STOP = 24;
  localparam int unsigned F_ITERATIONS = 25;
  localparam int unsigned F_SYNDROME = 26;
  localparam int unsigned F_CRC = 27;
  localparam int unsigned F_WORDS = 28;

  int                    field        [BLOCKS][   FIELDS];
  logic [PAY_WORD_W-1:0] expected_word[BLOCKS][MAX_WORDS];

  // Icarus scans into plain variables only, so each value passes through one
  task automatic read_data();
    string                   path;
    int                      file;
    int                      value;
    logic  [LANES*APP_W-1:0] row_bits;
    logic  [ PAY_WORD_W-1:0] word;
    if (!$value$plusargs("data=%s", path)) fail("no +data folder");
    file = $fopen({path, "/ldpc_case.txt"}, "r");
    if (file == 0) fail("no ldpc_case.txt");
    if ($fscanf(file, "%d", value) != 1 || value != BLOCKS) fail("block count");
    for (int block = 0; block < BLOCKS; block++) begin
      for (int index = 0; index < FIELDS; index++) begin
        if ($fscanf(file, "%d", value) != 1) fail("short field line");
        field[block][index] = value;
      end
      if (field[block][F_WORDS] < 1 || field[block][F_WORDS] > MAX_WORDS) fail("payload size");
      if (field[block][F_BUFFER] != block) fail("block and buffer differ");
      for (int row = 0; row < LLR_ROWS; row++) begin
        if ($fscanf(file, "%h", row_bits) != 1) fail("short row list");
        store[block][row] = row_bits;
      end
      for (int index = 0; index < field[block][F_WORDS]; index++) begin
        if ($fscanf(file, "%h", word) != 1) fail("short payload list");
        expected_word[block][index] = word;
      end
    end
    $fclose(file);
  endtask

  function automatic pbd_dec_job_t block_job(input int block);
    pbd_dec_job_t value;
    int           code  [CODE_FIELDS];
    for (int index = 0; index < CODE_FIELDS; index++) code[index] = field[block][F_CODE+index];
    value                     = '0;
    value.ctx.seq             = SEQ_W'(field[block][F_SEQ]);
    value.ctx.epoch           = 1'(field[block][F_EPOCH]);
    value.ctx.desc.nsym       = NSYM_W'(field[block][F_NSYM]);
    value.ctx.desc.pre        = pbd_pre_e'(field[block][F_NSYM+1]);
    value.ctx.desc.modulation = pbd_mod_e'(field[block][F_NSYM+2]);
    value.ctx.desc.pilots     = 1'(field[block][F_NSYM+3]);
    value.ctx.desc.a_bits     = A_W'(field[block][F_NSYM+4]);
    value.ctx.code.bg2        = 1'(code[0]);
    value.ctx.code.ils        = 3'(code[1]);
    value.ctx.code.zc         = ZC_W'(code[2]);
    value.ctx.code.kb         = 5'(code[3]);
    value.ctx.code.kprime     = K_W'(code[4]);
    value.ctx.code.k          = K_W'(code[5]);
    value.ctx.code.filler     = K_W'(code[6]);
    value.ctx.code.ncb        = NCB_W'(code[7]);
    value.ctx.code.e          = E_W'(code[8]);
    value.ctx.code.data_syms  = NSYM_W'(code[9]);
    value.ctx.code.qm         = 3'(code[10]);
    value.ctx.code.layers     = LAYER_W'(code[11]);
    value.ctx.code.cb_last    = CB_W'(code[12]);
    value.ctx.code.known      = 4'(code[13]);
    value.ctx.code.e_split    = CB_W'(code[14]);
    value.ctx.reason          = RSN_NONE;
    value.ctx.buf_valid       = 1'b1;
    value.ctx.buf_idx         = 1'(field[block][F_BUFFER]);
    value.buf_idx             = 1'(field[block][F_BUFFER]);
    return value;
  endfunction

  function automatic pbd_dec_job_t end_item(input int block);
    pbd_dec_job_t value;
    value               = block_job(block);
    value.ctx.buf_valid = 1'b0;
    value.slot_end      = 1'b1;
    return value;
  endfunction

  task automatic send(input pbd_dec_job_t value);
    job       = value;
    job_valid = 1'b1;
    while (job_ready !== 1'b1) @(negedge clk);
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  task automatic check_block(input int block);
    pbd_dec_job_t  sent;
    pbd_dec_item_t seen;
    pbd_pay_beat_t beat;
    pbd_ctx_t      got;
    int            words;

    // Decoded block item and its payload
    sent = block_job(block);
    while (item_seen.size() == 0) @(negedge clk);
    seen = item_seen.pop_front();
    got  = seen.ctx;
    if (seen.slot_end !== 1'b0 || seen.decoded !== 1'b1 || seen.block !== '0) begin
      fail($sformatf(
           "block %0d item: slot_end %b decoded %b block %0d",
           block,
           seen.slot_end,
           seen.decoded,
           seen.block
           ));
    end
    if (got.seq !== sent.ctx.seq || got.epoch !== sent.ctx.epoch || got.desc !== sent.ctx.desc
        || got.code !== sent.ctx.code || got.reason !== RSN_NONE) begin
      fail($sformatf("block %0d item context", block));
    end
    if (got.ecc_corrected !== 1'b0 || got.ecc_uncorrectable !== 1'b0) begin
      fail($sformatf("block %0d item ECC flags", block));
    end
    if (got.dec.done !== 1'b1 || got.dec.iterations !== ITER_W'(field[block][F_ITERATIONS])
        || got.dec.syndrome_ok !== 1'(field[block][F_SYNDROME])
        || got.dec.crc_ok !== 1'(field[block][F_CRC])) begin
      fail($sformatf(
           "block %0d decode: done %b, %0d iterations, syndrome %b, crc %b",
           block,
           got.dec.done,
           got.dec.iterations,
           got.dec.syndrome_ok,
           got.dec.crc_ok
           ));
    end
    words = field[block][F_WORDS];
    for (int index = 0; index < words; index++) begin
      while (beat_seen.size() == 0) @(negedge clk);
      beat = beat_seen.pop_front();
      if (beat.data !== expected_word[block][index]) begin
        fail($sformatf(
             "block %0d payload word %0d: %h, expected %h",
             block,
             index,
             beat.data,
             expected_word[block][index]
             ));
      end
      if (beat.last !== (index == words - 1)) fail($sformatf("block %0d last flag", block));
    end
    $display("block %0d: %0d iterations, syndrome %b, crc %b, payload %h", block,
             got.dec.iterations, got.dec.syndrome_ok, got.dec.crc_ok, expected_word[block][0]);

    // Slot end passed on unchanged
    while (item_seen.size() == 0) @(negedge clk);
    seen = item_seen.pop_front();
    sent = end_item(block);
    if (seen.slot_end !== 1'b1 || seen.decoded !== 1'b0 || seen.ctx !== sent.ctx) begin
      fail($sformatf("block %0d slot-end item", block));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n     = 1'bx;
    job_valid = 1'b0;
    job       = '0;
    read_data();

    // Each block takes the limit and early stop of its own epoch
    bank = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      if (field[block][F_EPOCH] == 0) begin
        bank[0].max_iter   = ITER_W'(field[block][F_MAX_ITER]);
        bank[0].early_stop = 1'(field[block][F_EARLY_STOP]);
      end else begin
        bank[1].max_iter   = ITER_W'(field[block][F_MAX_ITER]);
        bank[1].early_stop = 1'(field[block][F_EARLY_STOP]);
      end
    end

    // Reset from unknown state, then the RAM clears
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n    = 1'b1;
    released = 1'b1;
    if (control_x === 1'bx) fail("control output unknown after reset");
    while (init_done !== 1'b1) @(negedge clk);
    if (idle !== 1'b1) fail("not idle after the RAM clears");
    $display("RAM clears done at cycle %0d", cycle);

    // Each block job with its buffer, then its slot end
    fork
      for (int block = 0; block < BLOCKS; block++) begin
        held[block] = 1'b1;
        send(block_job(block));
        send(end_item(block));
      end
      for (int block = 0; block < BLOCKS; block++) check_block(block);
    join

    repeat (20) @(negedge clk);
    if (item_seen.size() != 0 || beat_seen.size() != 0) fail("output left over");
    if (releases != BLOCKS || held != 2'b00) fail($sformatf("%0d releases", releases));
    if (idle !== 1'b1) fail("not idle after the decodes");
    $display("%0d row reads, %0d row writes", reads, writes);
    $display("TEST PASSED pbd_ldpc netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
