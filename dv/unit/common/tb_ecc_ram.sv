// ============================================================================
// tb_ecc_ram.sv : SECDED RAM clear, errors, scrub and scrub cancel
// ============================================================================

module tb_ecc_ram #(
    parameter bit READ_STAGE = 1'b0
);

  import pbd_pkg::*;

  localparam int unsigned WORD_W = 25;
  localparam int unsigned WORDS = 2;
  localparam int unsigned DEPTH = 48;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned DATA_W = WORDS * WORD_W;
  localparam int unsigned CODE_W = WORD_W + secded_check_bits(WORD_W);
  localparam int unsigned WATCHDOG = 200_000;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
      $fatal(1);
    end
  end

  // ==========================================================================
  // Devices
  // ==========================================================================

  logic                        tp_init_done;
  logic                        tp_rd_en;
  logic           [ADDR_W-1:0] tp_rd_addr;
  logic                        tp_rd_valid;
  logic           [DATA_W-1:0] tp_rd_data;
  logic           [ WORDS-1:0] tp_rd_corr;
  logic           [ WORDS-1:0] tp_rd_unc;
  logic                        tp_wr_en;
  logic           [ADDR_W-1:0] tp_wr_addr;
  logic           [DATA_W-1:0] tp_wr_data;
  logic                        tp_scrub;
  pbd_ecc_event_t              tp_ecc;

  pbd_ecc_ram_1r1w #(
      .WORD_W    (WORD_W),
      .WORDS     (WORDS),
      .DEPTH     (DEPTH),
      .READ_STAGE(READ_STAGE)
  ) u_tp (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (tp_init_done),
      .rd_en_i           (tp_rd_en),
      .rd_addr_i         (tp_rd_addr),
      .rd_valid_o        (tp_rd_valid),
      .rd_data_o         (tp_rd_data),
      .rd_corrected_o    (tp_rd_corr),
      .rd_uncorrectable_o(tp_rd_unc),
      .wr_en_i           (tp_wr_en),
      .wr_addr_i         (tp_wr_addr),
      .wr_data_i         (tp_wr_data),
      .scrub_tick_i      (tp_scrub),
      .ecc_o             (tp_ecc)
  );

  logic                        sp_init_done;
  logic                        sp_en;
  logic                        sp_we;
  logic           [ADDR_W-1:0] sp_addr;
  logic           [DATA_W-1:0] sp_wdata;
  logic                        sp_rd_valid;
  logic           [DATA_W-1:0] sp_rdata;
  logic           [ WORDS-1:0] sp_rd_corr;
  logic           [ WORDS-1:0] sp_rd_unc;
  logic                        sp_scrub;
  pbd_ecc_event_t              sp_ecc;

  pbd_ecc_ram_sp #(
      .WORD_W    (WORD_W),
      .WORDS     (WORDS),
      .DEPTH     (DEPTH),
      .READ_STAGE(READ_STAGE)
  ) u_sp (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .init_done_o       (sp_init_done),
      .en_i              (sp_en),
      .we_i              (sp_we),
      .addr_i            (sp_addr),
      .wdata_i           (sp_wdata),
      .rd_valid_o        (sp_rd_valid),
      .rdata_o           (sp_rdata),
      .rd_corrected_o    (sp_rd_corr),
      .rd_uncorrectable_o(sp_rd_unc),
      .scrub_tick_i      (sp_scrub),
      .ecc_o             (sp_ecc)
  );

  // ==========================================================================
  // Models and checkers
  // ==========================================================================

  // The port under test: 0 two-port, 1 single-port
  logic [DATA_W-1:0] model      [2] [DEPTH];
  int                corr_events[2];
  int                unc_events [2];

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [WORDS-1:0]  corr;
    logic [WORDS-1:0]  unc;
    int                due;
  } expect_t;

  expect_t pending[2][$];

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("[%0d] %s", cycles, msg);
  endfunction

  // Checked at the falling edge, after the outputs have settled
  always @(negedge clk) begin
    if (rst_n) begin
      if (tp_ecc.corrected) corr_events[0]++;
      if (tp_ecc.uncorrectable) unc_events[0]++;
      if (sp_ecc.corrected) corr_events[1]++;
      if (sp_ecc.uncorrectable) unc_events[1]++;
      for (int p = 0; p < 2; p++) begin
        logic              valid;
        logic [DATA_W-1:0] data;
        logic [ WORDS-1:0] corr;
        logic [ WORDS-1:0] unc;
        valid = (p == 0) ? tp_rd_valid : sp_rd_valid;
        data  = (p == 0) ? tp_rd_data : sp_rdata;
        corr  = (p == 0) ? tp_rd_corr : sp_rd_corr;
        unc   = (p == 0) ? tp_rd_unc : sp_rd_unc;
        if (pending[p].size() > 0 && pending[p][0].due == cycles) begin
          if (!valid) fail($sformatf("port %0d: read data missing", p));
          else if (data !== pending[p][0].data || corr !== pending[p][0].corr
                   || unc !== pending[p][0].unc) begin
            fail($sformatf(
                 "port %0d: read %h corr %b unc %b, expected %h %b %b",
                 p,
                 data,
                 corr,
                 unc,
                 pending[p][0].data,
                 pending[p][0].corr,
                 pending[p][0].unc
                 ));
          end
          void'(pending[p].pop_front());
        end else if (valid) begin
          fail($sformatf("port %0d: unexpected read data", p));
        end
      end
    end
  end

  // ==========================================================================
  // Access tasks (drive after the clock edge, expect two or three cycles later)
  // ==========================================================================

  task automatic idle();
    tp_rd_en = 1'b0;
    tp_wr_en = 1'b0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    tp_scrub = 1'b0;
    sp_scrub = 1'b0;
  endtask

  task automatic expect_read(int p, int addr, logic [WORDS-1:0] corr, logic [WORDS-1:0] unc);
    expect_t e;
    e.data = model[p][addr];
    for (int w = 0; w < WORDS; w++) begin
      if (unc[w]) e.data[w*WORD_W+:WORD_W] = '0;
    end
    e.corr = corr;
    e.unc  = unc;
    e.due  = cycles + 2 + int'(READ_STAGE);
    pending[p].push_back(e);
  endtask

  task automatic tp_read(int addr, logic [WORDS-1:0] corr = '0, logic [WORDS-1:0] unc = '0);
    tp_rd_en   = 1'b1;
    tp_rd_addr = ADDR_W'(addr);
    expect_read(0, addr, corr, unc);
  endtask

  task automatic tp_write(int addr, logic [DATA_W-1:0] data);
    tp_wr_en = 1'b1;
    tp_wr_addr = ADDR_W'(addr);
    tp_wr_data = data;
    model[0][addr] = data;
  endtask

  task automatic sp_read(int addr, logic [WORDS-1:0] corr = '0, logic [WORDS-1:0] unc = '0);
    sp_en   = 1'b1;
    sp_we   = 1'b0;
    sp_addr = ADDR_W'(addr);
    expect_read(1, addr, corr, unc);
  endtask

  task automatic sp_write(int addr, logic [DATA_W-1:0] data);
    sp_en = 1'b1;
    sp_we = 1'b1;
    sp_addr = ADDR_W'(addr);
    sp_wdata = data;
    model[1][addr] = data;
  endtask

  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      idle();
    end
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int b = 0; b < DATA_W; b++) data[b] = 1'($urandom);
    return data;
  endfunction

  // Flip bits of the stored code word: bit index within word w of the array
  task automatic flip(int p, int addr, int w, int bit_a, int bit_b = -1);
    if (p == 0) begin
      u_tp.u_ram.mem_q[addr][w*CODE_W+bit_a] = ~u_tp.u_ram.mem_q[addr][w*CODE_W+bit_a];
      if (bit_b >= 0)
        u_tp.u_ram.mem_q[addr][w*CODE_W+bit_b] = ~u_tp.u_ram.mem_q[addr][w*CODE_W+bit_b];
    end else begin
      u_sp.u_ram.mem_q[addr][w*CODE_W+bit_a] = ~u_sp.u_ram.mem_q[addr][w*CODE_W+bit_a];
      if (bit_b >= 0)
        u_sp.u_ram.mem_q[addr][w*CODE_W+bit_b] = ~u_sp.u_ram.mem_q[addr][w*CODE_W+bit_b];
    end
  endtask

  task automatic read_both(int addr, logic [WORDS-1:0] corr = '0, logic [WORDS-1:0] unc = '0);
    tp_read(addr, corr, unc);
    sp_read(addr, corr, unc);
    step();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int init_cycles;
  int scrub_next  [2];

  // Advance the scrub pointer of port p by one address with the port idle
  task automatic scrub_one(int p);
    if (p == 0) tp_scrub = 1'b1;
    else sp_scrub = 1'b1;
    step(6);
    scrub_next[p] = (scrub_next[p] + 1) % DEPTH;
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    idle();
    rst_n = 1'b0;
    scrub_next = '{0, 0};
    corr_events = '{0, 0};
    unc_events = '{0, 0};
    repeat (3) @(posedge clk);
    #1;

    // Accesses during the clear are ignored
    rst_n <= 1'b1;
    init_cycles = 0;
    for (int a = 0; a < DEPTH; a++) begin
      model[0][a] = '0;
      model[1][a] = '0;
    end
    tp_wr_en = 1'b1;
    tp_wr_addr = ADDR_W'(DEPTH - 1);
    tp_wr_data = '1;
    sp_en = 1'b1;
    sp_we = 1'b1;
    sp_addr = ADDR_W'(DEPTH - 1);
    sp_wdata = '1;
    repeat (DEPTH / 2) @(posedge clk);
    #1;
    idle();
    while (!(tp_init_done && sp_init_done)) begin
      @(posedge clk);
      #1;
      init_cycles++;
      if (init_cycles > 4 * DEPTH) begin
        $display("TEST FAILED clear did not finish");
        $fatal(1);
      end
    end
    init_cycles += DEPTH / 2;
    $display("clear took %0d cycles for %0d words", init_cycles, DEPTH);

    // Clear after reset: every word reads zero without error
    for (int a = 0; a < DEPTH; a++) read_both(a);
    step(3);

    // Random traffic
    for (int n = 0; n < 3000; n++) begin
      int a;
      a = $urandom_range(DEPTH - 1);
      // Read first: a read of the word written in the same cycle returns the old data
      if ($urandom_range(1)) tp_read(a);
      if ($urandom_range(1)) tp_write($urandom_range(DEPTH - 1), random_data());
      case ($urandom_range(
          2
      ))
        0: sp_write($urandom_range(DEPTH - 1), random_data());
        1: sp_read($urandom_range(DEPTH - 1));
        default: ;
      endcase
      step();
    end
    step(3);

    // Single and double errors at every bit of both words
    for (int w = 0; w < WORDS; w++) begin
      for (int b = 0; b < CODE_W; b++) begin
        int a;
        a = $urandom_range(DEPTH - 1);
        flip(0, a, w, b);
        flip(1, a, w, b);
        read_both(a, WORDS'(1) << w, '0);
        flip(0, a, w, b);
        flip(1, a, w, b);
        flip(0, a, w, b, (b + 1) % CODE_W);
        flip(1, a, w, b, (b + 1) % CODE_W);
        read_both(a, '0, WORDS'(1) << w);
        flip(0, a, w, b, (b + 1) % CODE_W);
        flip(1, a, w, b, (b + 1) % CODE_W);
      end
    end
    step(3);
    if (corr_events[0] != WORDS * CODE_W || unc_events[0] != WORDS * CODE_W
        || corr_events[1] != WORDS * CODE_W || unc_events[1] != WORDS * CODE_W) begin
      fail($sformatf(
           "ecc events %0d/%0d and %0d/%0d, expected %0d each",
           corr_events[0],
           unc_events[0],
           corr_events[1],
           unc_events[1],
           WORDS * CODE_W
           ));
    end

    // Scrub repairs a single error in place
    for (int p = 0; p < 2; p++) begin
      int target;
      target = (scrub_next[p] + 5) % DEPTH;
      flip(p, target, 1, 3);
      repeat (6) scrub_one(p);
      read_both(target, 2'b00, 2'b00);
      step(3);
    end

    // Scrub write-back cancelled by a functional write at each offset
    for (int offset = 0; offset < 6; offset++) begin
      int target;
      logic [DATA_W-1:0] fresh;

      // Two-port: hold the read port busy while the tick is queued, release it,
      // and keep the write port busy so the write-back waits
      target = scrub_next[0];
      flip(0, target, 0, 7);
      fresh = random_data();
      tp_read((target + 1) % DEPTH);
      tp_scrub = 1'b1;
      @(posedge clk);
      #1;
      tp_scrub = 1'b0;
      tp_rd_en = 1'b0;
      for (int k = 0; k < 8; k++) begin
        if (k == offset) tp_write(target, fresh);
        else tp_write((target + 2) % DEPTH, random_data());
        @(posedge clk);
        #1;
      end
      idle();
      scrub_next[0] = (scrub_next[0] + 1) % DEPTH;
      step(4);
      tp_read(target, 2'b00, 2'b00);
      step(4);

      // Single-port: the functional write comes in a cycle after the scrub read
      target = scrub_next[1];
      flip(1, target, 0, 7);
      fresh = random_data();
      sp_read((target + 1) % DEPTH);
      sp_scrub = 1'b1;
      @(posedge clk);
      #1;
      sp_scrub = 1'b0;
      idle();
      @(posedge clk);
      #1;
      for (int k = 0; k < 8; k++) begin
        if (k == offset) sp_write(target, fresh);
        else sp_write((target + 2) % DEPTH, random_data());
        @(posedge clk);
        #1;
      end
      idle();
      scrub_next[1] = (scrub_next[1] + 1) % DEPTH;
      step(4);
      sp_read(target, 2'b00, 2'b00);
      step(4);
    end

    step(5);
    if (pending[0].size() != 0 || pending[1].size() != 0) fail("reads left unanswered");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
