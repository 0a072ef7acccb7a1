// ============================================================================
// tb_ldpc.sv : pbd_ldpc unit testbench against the bit-true model
// ============================================================================

module tb_ldpc;
  import pbd_pkg::*;

  localparam int unsigned CODE_W = 72;
  localparam int unsigned MAX_WORDS = 64;
  localparam int unsigned ITER_BUDGET = 500;
  localparam int unsigned JOB_BUDGET = 10400;
  localparam int unsigned DROP_BOUND = 200;
  localparam int unsigned FIELDS = 24;

  typedef enum int {
    KIND_DATA         = 0,
    KIND_EMPTY        = 1,
    KIND_REJECTED     = 2,
    KIND_FLUSHED      = 3,
    KIND_SLOT_END     = 4,
    KIND_FLUSHED_BARE = 5
  } kind_e;

  typedef struct {
    pbd_dec_item_t item;
    pbd_dec_item_t flushed;
    pbd_dec_item_t dropped;
    bit            may_flush;
    bit            must_flush;
    bit            may_drop;
    bit            corrupt;
    bit            refill;
    bit            record_fault;
    bit            data;
    int            words;
    logic [63:0]   payload[MAX_WORDS];
  } expect_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic                                 clk;
  logic                                 rst_n;
  pbd_shadow_t      [              1:0] bank;
  pbd_flush_t                           flush;
  pbd_drop_t                            drop;
  logic                                 init_done;
  logic                                 job_valid;
  logic                                 job_ready;
  pbd_dec_job_t                         job;
  pbd_llr_rd_t                          rd;
  pbd_llr_dec_rsp_t                     rsp;
  pbd_llr_wr_t                          wr;
  pbd_release_t                         release_buf;
  logic                                 ctx_valid;
  logic                                 ctx_ready;
  pbd_dec_item_t                        ctx;
  logic                                 pay_valid;
  logic                                 pay_ready;
  pbd_pay_beat_t                        pay;
  pbd_ecc_event_t   [LDPC_ECC_RAMS-1:0] ecc;
  pbd_stage_stat_t                      stat;
  logic                                 idle;

  logic                                 scrub_tick;
  int                                   scrub_period;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  pbd_ldpc u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .bank_i      (bank),
      .flush_i     (flush),
      .drop_i      (drop),
      .scrub_tick_i(scrub_tick),
      .init_done_o (init_done),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .rd_o        (rd),
      .rsp_i       (rsp),
      .wr_o        (wr),
      .release_o   (release_buf),
      .ctx_valid_o (ctx_valid),
      .ctx_ready_i (ctx_ready),
      .ctx_o       (ctx),
      .pay_valid_o (pay_valid),
      .pay_ready_i (pay_ready),
      .pay_o       (pay),
      .ecc_o       (ecc),
      .stat_o      (stat),
      .idle_o      (idle)
  );

  // Background scrub of the decoder memories every scrub_period cycles
  always @(posedge clk) begin
    scrub_tick <= (scrub_period != 0) && (cycle % scrub_period == 0);
  end

  // ==========================================================================
  // LLR store model
  // ==========================================================================

  pbd_llr_row_t     mem            [2] [LLR_ROWS];
  bit               owned          [2];
  pbd_llr_dec_rsp_t rsp_stage1;
  bit               flag_corrected;
  pbd_llr_dec_rsp_t rsp_stage2;
  longint           cycle;

  bit               erase_armed;
  bit               erase_buf;
  bit               erase_found;
  bit               erase_single;
  logic [SEQ_W-1:0] erase_seq;
  logic [ CB_W-1:0] erase_block;
  int               erase_row;
  int               erase_read;
  int               erase_word;
  int               erase_reads;

  // Plain always: the job source in an initial block also sets flag_corrected
  // and arms the erasure
  always @(posedge clk) begin
    rsp_stage1.valid         <= rd.valid;
    // One read of some jobs reports a corrected LLR word
    rsp_stage1.ecc_corrected <= rd.valid && flag_corrected;
    if (rd.valid) begin
      flag_corrected <= 1'b0;
    end
    rsp_stage1.ecc_uncorrectable <= 1'b0;
    rsp_stage1.erased            <= '0;
    if (rd.valid) begin
      rsp_stage1.data <= mem[rd.buf_idx][rd.row];
    end

    // One read of the chosen row finds an uncorrectable word, which reads as
    // zero, or a single-bit error, which reads as stored. A read count below
    // zero picks the payload collection read of the row.
    if (rd.valid && erase_armed && (rd.buf_idx == erase_buf) && (int'(rd.row) == erase_row)
        && ((erase_read > 0) || (u_dut.state_q == u_dut.ST_COLLECT))) begin
      erase_reads = erase_reads + 1;
      if ((erase_read < 0) || (erase_reads == erase_read)) begin
        if (erase_single) begin
          rsp_stage1.ecc_corrected <= 1'b1;
        end else begin
          for (int lane = 0; lane < LANES / LLR_WORDS; lane++) begin
            rsp_stage1.data[erase_word*(LANES/LLR_WORDS)+lane] <= '0;
          end
          rsp_stage1.ecc_uncorrectable  <= 1'b1;
          rsp_stage1.erased[erase_word] <= 1'b1;
        end
        erase_armed = 1'b0;
        erase_found = 1'b1;
        $display("%s word %0d of row %0d at its read %0d, cycle %0d",
                 erase_single ? "corrected" : "erased", erase_word, erase_row, erase_read, cycle);
      end
    end
    rsp_stage2 <= rsp_stage1;
    if (wr.valid) begin
      mem[wr.buf_idx][wr.row] <= wr.data;
    end
  end

  assign rsp = rsp_stage2;

  task automatic fail(input string message);
    $display("TEST FAILED at cycle %0d: %s", cycle, message);
    $fatal(1, message);
  endtask

  // Ownership: the decoder touches only a buffer it holds. A flush takes both
  // buffers back at the end of its start cycle, as the store does, so an
  // access or a release in that cycle still meets a held buffer.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (rd.valid && (!owned[rd.buf_idx] || (rd.row >= LLR_ROWS))) begin
        fail($sformatf("read of buffer %0d row %0d not held", rd.buf_idx, rd.row));
      end
      if (wr.valid && (!owned[wr.buf_idx] || (wr.row >= LLR_ROWS))) begin
        fail($sformatf("write of buffer %0d row %0d not held", wr.buf_idx, wr.row));
      end
      if (release_buf.valid) begin
        if (!owned[release_buf.buf_idx]) begin
          fail("release of a buffer not held");
        end
        owned[release_buf.buf_idx] = 1'b0;
        // Later reads of a released buffer would return this garbage
        for (int row = 0; row < LLR_ROWS; row++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            mem[release_buf.buf_idx][row][lane] = 8'($urandom);
          end
        end
      end
      if (flush.start) begin
        owned[0] = 1'b0;
        owned[1] = 1'b0;
      end
    end
  end

  // The release of a decoded block follows the end of its collection by one
  // cycle
  logic collected_q;

  always @(posedge clk) begin
    collected_q <= rst_n && u_dut.collect_done;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  expect_t expect_q          [$];
  int      job_drop_at;
  longint  presented_at;
  int      bp_percent;
  int      budget_test;
  int      total_jobs;
  int      checked_jobs;
  int      next_buf;
  int      inject_active;
  int      inject_iter;
  int      inject_layer;
  int      inject_word;
  int      fd;
  int      flush_test;
  bit      presenting;
  bit      accepted;
  bit      accepted_in_flush;

  // Every decoder read that finds an ECC error flags its block, whether or
  // not the decode goes on to use the data
  always @(negedge clk) begin
    if (erase_found) begin
      foreach (expect_q[index]) begin
        if (expect_q[index].data && (expect_q[index].item.ctx.seq == erase_seq)
            && (expect_q[index].item.block == erase_block)) begin
          if (erase_single) begin
            expect_q[index].item.ctx.ecc_corrected = 1'b1;
          end else begin
            expect_q[index].item.ctx.ecc_uncorrectable = 1'b1;
          end
        end
      end
      erase_found = 1'b0;
    end
  end

  always @(posedge clk) begin
    accepted          <= job_valid && job_ready;
    accepted_in_flush <= job_valid && job_ready && (flush.start || flush.active);
  end

  initial begin
    string                   path;
    int                      count;
    int                      fields   [FIELDS];
    logic  [LANES*APP_W-1:0] row_bits;

    if (!$value$plusargs("cases=%s", path)) begin
      fail("no +cases file");
    end
    if (!$value$plusargs("bp=%d", bp_percent)) begin
      bp_percent = 0;
    end
    if (!$value$plusargs("budget=%d", budget_test)) begin
      budget_test = 0;
    end
    if (!$value$plusargs("scrub=%d", scrub_period)) begin
      scrub_period = 0;
    end
    if (!$value$plusargs("flush=%d", flush_test)) begin
      flush_test = 0;
    end

    rst_n         = 1'b0;
    job_valid     = 1'b0;
    job           = '0;
    bank          = '0;
    flush         = '0;
    drop          = '0;
    owned[0]      = 1'b0;
    owned[1]      = 1'b0;
    cycle         = 0;
    next_buf      = 0;
    inject_active = 0;
    erase_armed   = 1'b0;
    erase_found   = 1'b0;
    erase_single  = 1'b0;
    checked_jobs  = 0;

    fd            = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
    end
    void'($fscanf(fd, "%d", total_jobs));

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    @(posedge clk);

    for (int index = 0; index < total_jobs; index++) begin
      expect_t  exp;
      pbd_ctx_t job_ctx;
      int       words;

      for (int field = 0; field < FIELDS; field++) begin
        void'($fscanf(fd, "%d", fields[field]));
      end

      job_ctx               = '0;
      job_ctx.seq           = SEQ_W'(fields[18]);
      job_ctx.epoch         = fields[18][0];
      job_ctx.code.cb_last  = CB_W'(fields[20]);
      job_ctx.code.known    = 4'(fields[21]);
      job_ctx.desc.user_tag = 15'($urandom);
      job_ctx.est.freq      = 16'($urandom);
      job_ctx.reason        = RSN_NONE;
      job_ctx.buf_valid     = 1'b1;
      exp.data              = 1'b0;
      exp.record_fault      = 1'b0;
      exp.words             = 0;

      if (fields[0] == KIND_DATA) begin
        job_ctx.code.bg2    = fields[1][0];
        job_ctx.code.ils    = 3'(fields[2]);
        job_ctx.code.zc     = ZC_W'(fields[3]);
        job_ctx.code.kprime = K_W'(fields[4]);
        job_ctx.code.layers = LAYER_W'(fields[5]);

        // A buffer must be free before it is filled
        while (owned[next_buf]) begin
          @(posedge clk);
        end
        job_ctx.buf_idx = next_buf[0];
        for (int row = 0; row < LLR_ROWS; row++) begin
          void'($fscanf(fd, "%h", row_bits));
          mem[next_buf][row] = row_bits;
        end
        void'($fscanf(fd, "%d", words));
        exp.data  = 1'b1;
        exp.words = words;
        for (int word = 0; word < words; word++) begin
          void'($fscanf(fd, "%h", exp.payload[word]));
        end

        exp.item                       = '0;
        exp.item.ctx                   = job_ctx;
        exp.item.block                 = CB_W'(fields[19]);
        exp.item.decoded               = 1'b1;
        exp.item.ctx.dec.done          = 1'b1;
        exp.item.ctx.dec.iterations    = ITER_W'(fields[12]);
        exp.item.ctx.dec.syndrome_ok   = fields[13][0];
        exp.item.ctx.dec.crc_ok        = fields[14][0];
        exp.item.ctx.ecc_uncorrectable = fields[8][0];
        exp.record_fault               = fields[8][0];
        exp.item.ctx.ecc_corrected     = (index % 4 == 1);

        bank[job_ctx.epoch].max_iter   = ITER_W'(fields[6]);
        bank[job_ctx.epoch].early_stop = fields[7][0];
        owned[next_buf]                = 1'b1;
        next_buf                       = 1 - next_buf;
      end else if (fields[0] == KIND_FLUSHED_BARE) begin
        // The index names a buffer that this job does not hold
        job_ctx.buf_valid = 1'b0;
        job_ctx.buf_idx   = next_buf[0];
        exp.item          = '0;
        exp.item.ctx      = job_ctx;
        exp.item.block    = CB_W'(fields[19]);
      end else if (fields[0] == KIND_FLUSHED) begin
        // Handed back unread, so the buffer contents do not matter
        while (owned[next_buf]) begin
          @(posedge clk);
        end
        job_ctx.buf_idx         = next_buf[0];
        owned[next_buf]         = 1'b1;
        next_buf                = 1 - next_buf;
        exp.item                = '0;
        exp.item.ctx            = job_ctx;
        exp.item.ctx.buf_valid  = 1'b0;
        exp.item.block          = CB_W'(fields[19]);
      end else begin
        job_ctx.buf_valid = 1'b0;
        if (fields[0] == KIND_REJECTED) begin
          job_ctx.reason = RSN_UNSUPPORTED;
        end
        exp.item          = '0;
        exp.item.ctx      = job_ctx;
        exp.item.slot_end = 1'b1;
      end

      exp.flushed                   = exp.item;
      exp.flushed.decoded           = 1'b0;
      exp.flushed.ctx.reason        = (job_ctx.reason == RSN_NONE) ? RSN_FLUSH : job_ctx.reason;
      exp.flushed.ctx.buf_valid     = 1'b0;
      exp.flushed.ctx.dec           = '0;
      exp.flushed.ctx.ecc_corrected = 1'b0;
      exp.flushed.ctx.ecc_uncorrectable = 1'b0;
      exp.dropped                   = exp.flushed;
      exp.dropped.ctx.reason        = job_ctx.reason;
      exp.may_flush                 = 1'b0;
      exp.must_flush                = 1'b0;
      exp.may_drop                  = 1'b0;
      exp.corrupt                   = 1'b0;
      exp.refill                    = 1'b0;
      // Most jobs wait for the end of a flush, the others arrive during it
      if ($urandom_range(3) != 0) begin
        while (flush.active) begin
          @(negedge clk);
        end
      end
      expect_q.push_back(exp);
      @(negedge clk);
      job.ctx      = job_ctx;
      job.buf_idx  = job_ctx.buf_idx;
      job.block    = CB_W'(fields[19]);
      job.slot_end = !(fields[0] inside {KIND_DATA, KIND_FLUSHED, KIND_FLUSHED_BARE});
      job.flushed  = (fields[0] inside {KIND_FLUSHED, KIND_FLUSHED_BARE});
      job_drop_at  = fields[22];
      presented_at = cycle;
      job_valid    = 1'b1;
      presenting   = 1'b1;
      do begin
        @(negedge clk);
      end while (!accepted);
      job_valid  = 1'b0;
      presenting = 1'b0;
      // Armed only now, so the record writes of the previous job do not count
      if (fields[0] == KIND_DATA) begin
        inject_iter = fields[9];
        inject_layer = fields[10];
        inject_word = fields[11];
        inject_active = fields[8];
        flag_corrected = (index % 4 == 1);
        erase_buf = job_ctx.buf_idx;
        erase_seq = job_ctx.seq;
        erase_block = CB_W'(fields[19]);
        erase_row = fields[15];
        erase_read = fields[16];
        erase_word = fields[17];
        erase_reads = 0;
        erase_single = fields[23][0];
        erase_armed = (fields[16] != 0);
      end
      if (accepted_in_flush) begin
        $display("job %0d accepted during a flush at cycle %0d", index, cycle);
        expect_q[$].must_flush = 1'b1;
        owned[job.ctx.buf_idx] = owned[job.ctx.buf_idx] && !job.ctx.buf_valid;
      end
      if (job_drop_at != 0) begin
        fork
          drop_slot(job.ctx.seq, job_drop_at);
        join_none
      end
    end
  end

  // ==========================================================================
  // Drop of a slot while one of its blocks decodes
  // ==========================================================================

  longint           drop_cycle;
  logic [SEQ_W-1:0] drop_seq;
  bit               drop_pending;

  // The store marks the slot's queued job as flushed, as the one offered here
  task automatic drop_slot(input logic [SEQ_W-1:0] seq, input int after);
    repeat (after) @(posedge clk);
    @(negedge clk);
    foreach (expect_q[index]) begin
      if (expect_q[index].item.ctx.seq == seq) begin
        expect_q[index].may_drop = 1'b1;
      end
    end
    if (presenting && (job.ctx.seq == seq) && !job.slot_end) begin
      job.flushed          = 1'b1;
      expect_q[$].item     = expect_q[$].dropped;
      expect_q[$].data     = 1'b0;
    end
    drop.valid   = 1'b1;
    drop.seq     = seq;
    drop.reason  = RSN_OVERFLOW;
    drop_cycle   = cycle;
    drop_seq     = seq;
    drop_pending = (u_dut.state_q != u_dut.ST_IDLE) && (u_dut.state_q != u_dut.ST_PASS)
                 && (u_dut.ctx_q.seq == seq);
    $display("drop of slot %0d at cycle %0d, decoder state %0d", seq, cycle, u_dut.state_q);
    @(negedge clk);
    drop = '0;
  endtask

  // An abandoned job releases its buffer within a layer or so of the drop
  always @(posedge clk) begin
    if (rst_n && drop_pending && release_buf.valid) begin
      drop_pending = 1'b0;
      $display("dropped job released %0d cycles after the drop", cycle - drop_cycle);
      if (cycle - drop_cycle > DROP_BOUND) begin
        fail($sformatf("dropped job released after %0d cycles, bound %0d", cycle - drop_cycle,
                       DROP_BOUND));
      end
    end
  end

  // ==========================================================================
  // Flush at random points of a decode
  // ==========================================================================

  initial begin
    int wait_cycles;
    int active_cycles;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if ((flush_test != 0) && job_valid && job_ready && job.ctx.buf_valid && ($urandom_range(
              1
          ) == 0)) begin
        wait_cycles   = $urandom_range(600, 1);
        active_cycles = $urandom_range(100, 1);
        repeat (wait_cycles) @(posedge clk);
        // Every context in flight may now be reported as flushed; a job still
        // waiting in the queue loses its buffer, as the store does on a flush
        foreach (expect_q[index]) begin
          expect_q[index].may_flush = 1'b1;
        end
        if (presenting) begin
          job.ctx.buf_valid     = 1'b0;
          job.ctx.reason        = RSN_FLUSH;
          job.flushed           = !job.slot_end;
          expect_q[$].item      = expect_q[$].flushed;
          expect_q[$].data      = 1'b0;
        end
        @(negedge clk);
        $display("flush starts at cycle %0d, decoder state %0d", cycle, u_dut.state_q);
        flush.start  = 1'b1;
        flush.active = 1'b1;
        @(negedge clk);
        flush.start = 1'b0;
        repeat (active_cycles) @(negedge clk);
        flush.active = 1'b0;
        $display("flush at cycle %0d for %0d cycles", cycle - active_cycles - 1, active_cycles);
      end
    end
  end

  // ==========================================================================
  // Reset at random points of a decode
  // ==========================================================================

  int reset_test;
  int dropped_jobs;

  initial begin
    int wait_cycles;
    if (!$value$plusargs("reset=%d", reset_test)) begin
      reset_test = 0;
    end
    dropped_jobs = 0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if ((reset_test != 0) && rst_n && job_valid && job_ready && job.ctx.buf_valid
          && ($urandom_range(
              2
          ) == 0)) begin
        wait_cycles = $urandom_range(800, 1);
        repeat (wait_cycles) @(posedge clk);
        // Mid-cycle, so a job accepted at this edge is known from accepted
        #2;
        $display("reset at cycle %0d, decoder state %0d", cycle, u_dut.state_q);
        rst_n = 1'b0;
        // Every accepted job is lost with the reset, a job still offered stays
        while (expect_q.size() > ((presenting && !accepted) ? 1 : 0)) begin
          void'(expect_q.pop_front());
          dropped_jobs++;
        end
        owned[0] = 1'b0;
        owned[1] = 1'b0;
        if (presenting && !accepted && job.ctx.buf_valid) begin
          owned[job.ctx.buf_idx] = 1'b1;
        end
        beat = 0;
        repeat (3) @(posedge clk);
        #2;
        rst_n = 1'b1;
      end
    end
  end

  // No job is taken while the decoder memories clear
  always @(posedge clk) begin
    if (rst_n && job_ready && !init_done) begin
      fail("job_ready while the RAM clear runs");
    end
  end

  // ==========================================================================
  // Double-bit error in the check memory, a deliberate test fault
  // ==========================================================================

  int record_writes;

  always @(negedge clk) begin
    if (rst_n && inject_active != 0) begin
      if (u_dut.u_check.u_rec_ram.wr_en_i
          && (int'(u_dut.u_check.u_rec_ram.wr_addr_i) == inject_layer)) begin
        record_writes = record_writes + 1;
        if (record_writes == inject_iter - 1) begin
          @(posedge clk);
          #1;
          u_dut.u_check.u_rec_ram.u_ram.mem_q[inject_layer][inject_word*CODE_W] ^= 1'b1;
          u_dut.u_check.u_rec_ram.u_ram.mem_q[inject_layer][inject_word*CODE_W+5] ^= 1'b1;
          $display("injected double-bit error: layer %0d word %0d before iteration %0d",
                   inject_layer, inject_word, inject_iter);
          inject_active = 0;
        end
      end
    end else begin
      record_writes = 0;
    end
  end

  // ==========================================================================
  // Double-bit error in the shift table, a deliberate test fault
  // ==========================================================================

  // After the first decoded block the first table entry takes a double-bit
  // error. The next job of the same code reads it, and the job after that
  // must fill the table again and decode as the model does.
  typedef enum int {
    TABLE_OFF,
    TABLE_ARMED,
    TABLE_INJECTED,
    TABLE_CORRUPT,
    TABLE_REFILL,
    TABLE_DONE
  } table_step_e;

  table_step_e table_step;
  int          table_fills;

  initial begin
    int table_fault;
    if (!$value$plusargs("table_fault=%d", table_fault)) begin
      table_fault = 0;
    end
    table_step = (table_fault != 0) ? TABLE_ARMED : TABLE_OFF;
  end

  // One block, so the release and the acceptance of the next job, which can
  // share a cycle, are taken in that order
  bit table_flip;

  always @(posedge clk) begin
    if (rst_n && release_buf.valid && collected_q) begin
      if (table_step == TABLE_ARMED) begin
        table_step = TABLE_INJECTED;
        table_flip = 1'b1;
      end else if (table_step == TABLE_REFILL) begin
        if (table_fills != 1) begin
          fail($sformatf("%0d table fills in the job after the bad entry", table_fills));
        end
        $display("table filled again after the bad entry, cycle %0d", cycle);
        table_step = TABLE_DONE;
      end
    end
    if (rst_n && job_valid && job_ready && (expect_q.size() != 0) && expect_q[$].data) begin
      table_fills = 0;
      if (table_step == TABLE_INJECTED) begin
        expect_q[$].corrupt = 1'b1;
        table_step          = TABLE_CORRUPT;
      end else if (table_step == TABLE_CORRUPT) begin
        table_step = TABLE_REFILL;
      end
    end
    if (rst_n && u_dut.shift_start) begin
      table_fills++;
    end
  end

  always @(negedge clk) begin
    if (table_flip) begin
      u_dut.u_shift.u_table.u_ram.mem_q[0][0] ^= 1'b1;
      u_dut.u_shift.u_table.u_ram.mem_q[0][3] ^= 1'b1;
      $display("injected double-bit error: shift table entry 0, cycle %0d", cycle);
      table_flip = 1'b0;
    end
  end

  // ==========================================================================
  // Output checks
  // ==========================================================================

  longint iter_cycles        [$];
  bit     ecc_event_seen;
  bit     ecc_event_expected;
  longint last_iter_cycle;
  longint job_start;
  longint last_release;
  longint last_decode_start;
  bit     last_was_decode;
  longint worst_cost;
  longint worst_handoff;

  always @(posedge clk) begin
    ctx_ready <= ($urandom_range(99) >= bp_percent);
    pay_ready <= ($urandom_range(99) >= bp_percent);
  end

  // A job's cost runs from its acceptance to the acceptance of the next job,
  // where that one was already waiting when the buffer was released. The
  // next job can be taken in the cycle of the release, so the release is
  // counted first.
  always @(posedge clk) begin
    if (rst_n && (ecc[1].uncorrectable || ecc[0].uncorrectable)) begin
      ecc_event_seen = 1'b1;
    end
    if (rst_n && release_buf.valid && collected_q) begin
      longint total;
      longint worst;
      total = cycle - job_start;
      worst = 0;
      for (int i = 1; i < iter_cycles.size(); i++) begin
        if (iter_cycles[i] > worst) begin
          worst = iter_cycles[i];
        end
      end
      last_release      = cycle;
      last_decode_start = job_start;
      last_was_decode   = 1'b1;
      $display(
          "decode: BG%0d Zc %0d layers %0d, %0d iterations, %0d cycles accept to release, %0d cycles per iteration (worst after the first)",
          u_dut.bg2_q ? 2 : 1, u_dut.zc_q, u_dut.layers_q, iter_cycles.size(), total, worst);
      if (ecc_event_seen != ecc_event_expected) begin
        fail($sformatf(
             "check memory ECC event %0d, expected %0d", ecc_event_seen, ecc_event_expected));
      end
      if (budget_test != 0) begin
        if (total + 1 > JOB_BUDGET) begin
          fail($sformatf("decode took %0d cycles, budget %0d", total + 1, JOB_BUDGET));
        end
        if (u_dut.bg2_q && (worst > ITER_BUDGET)) begin
          fail($sformatf("iteration took %0d cycles, budget %0d", worst, ITER_BUDGET));
        end
      end
    end
    if (rst_n && job_valid && job_ready) begin
      if (last_was_decode && (presented_at <= last_release)) begin
        longint cost;
        longint handoff;
        cost    = cycle - last_decode_start;
        handoff = cycle - last_release;
        $display("back to back: %0d cycles from job to job, handoff %0d cycles", cost, handoff);
        if (cost > worst_cost) worst_cost = cost;
        if (handoff > worst_handoff) worst_handoff = handoff;
        if ((budget_test != 0) && (cost > JOB_BUDGET)) begin
          fail($sformatf("job took %0d cycles to the next, budget %0d", cost, JOB_BUDGET));
        end
      end
      last_was_decode    = 1'b0;
      ecc_event_seen     = 1'b0;
      ecc_event_expected = (expect_q.size() != 0) && expect_q[$].record_fault;
      job_start          = cycle;
      last_iter_cycle    = cycle;
      iter_cycles.delete();
    end
    if (rst_n && u_dut.upd_iter_done) begin
      iter_cycles.push_back(cycle - last_iter_cycle);
      last_iter_cycle = cycle;
    end
  end

  int beat;

  function automatic void show(input string label, input pbd_dec_item_t item);
    $display("%s seq %0d block %0d end %0d decoded %0d reason %0d buf_valid %0d dec %b ecc %b%b",
             label, item.ctx.seq, item.block, item.slot_end, item.decoded, item.ctx.reason,
             item.ctx.buf_valid, item.ctx.dec, item.ctx.ecc_corrected, item.ctx.ecc_uncorrectable);
  endfunction

  task automatic check_item(input pbd_dec_item_t want, input string what);
    if (ctx !== want) begin
      show("got     ", ctx);
      show("expected", want);
      fail($sformatf("item %0d %s", checked_jobs, what));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && ctx_valid && ctx_ready) begin
      if (expect_q.size() == 0) begin
        fail("item without a job");
      end
      if (expect_q[0].must_flush || (expect_q[0].may_flush && (ctx.ctx.reason == RSN_FLUSH))) begin
        check_item(expect_q[0].flushed, "not reported as flushed");
        expect_q[0].data = 1'b0;
      end else if (expect_q[0].may_drop && !ctx.decoded && !ctx.slot_end) begin
        check_item(expect_q[0].dropped, "not reported as abandoned");
        expect_q[0].data = 1'b0;
      end else if (expect_q[0].corrupt) begin
        // Decoded with one shift read as zero, so only the flag is known
        pbd_dec_item_t want;
        want                       = expect_q[0].item;
        want.ctx.dec               = ctx.ctx.dec;
        want.ctx.ecc_uncorrectable = 1'b1;
        check_item(want, "differs outside its decode results");
      end else begin
        check_item(expect_q[0].item, "differs");
      end
      beat = 0;
      $display("item %0d: slot %0d block %0d%s, decoded %0d, reason %0d, iterations %0d, syndrome %0d, crc %0d",
               checked_jobs, ctx.ctx.seq, ctx.block, ctx.slot_end ? " slot end" : "", ctx.decoded,
               ctx.ctx.reason, ctx.ctx.dec.iterations, ctx.ctx.dec.syndrome_ok, ctx.ctx.dec.crc_ok);
      if (!expect_q[0].data) begin
        void'(expect_q.pop_front());
        checked_jobs++;
      end
    end
    if (rst_n && pay_valid && pay_ready) begin
      if ((expect_q.size() == 0) || !expect_q[0].data) begin
        fail("payload beat without a decoded block");
      end
      if (!expect_q[0].corrupt && (pay.data !== expect_q[0].payload[beat])) begin
        fail($sformatf(
             "job %0d payload word %0d: got %h expected %h",
             checked_jobs,
             beat,
             pay.data,
             expect_q[0].payload[beat]
             ));
      end
      if (pay.last !== (beat == expect_q[0].words - 1)) begin
        fail($sformatf("job %0d last flag wrong on word %0d", checked_jobs, beat));
      end
      beat++;
      if (pay.last) begin
        void'(expect_q.pop_front());
        checked_jobs++;
      end
    end
  end

  // ==========================================================================
  // End and watchdog
  // ==========================================================================

  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) begin
      limit = 2_000_000;
    end
    wait (rst_n);
    while ((total_jobs == 0) || (checked_jobs + dropped_jobs < total_jobs)) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf(
             "watchdog: %0d of %0d jobs reported after %0d cycles", checked_jobs, total_jobs, cycle
             ));
      end
    end
    repeat (20) @(posedge clk);
    if (owned[0] || owned[1]) begin
      fail("a buffer was never released");
    end
    if (!idle) begin
      fail("decoder not idle after its last job");
    end
    if ((table_step != TABLE_OFF) && (table_step != TABLE_DONE)) begin
      fail("shift table fault not carried through");
    end
    $display("%0d jobs checked, %0d lost to a reset", checked_jobs, dropped_jobs);
    if (worst_cost != 0) begin
      $display("JOB_BUDGET worst %0d cycles from job to job, worst handoff %0d cycles, budget %0d",
               worst_cost, worst_handoff, JOB_BUDGET);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
