// ============================================================================
// tb_gate_plan.sv : reset and one descriptor fetch of the pbd_plan netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_plan;
  import pbd_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 2_000;
  localparam logic [AXI_ADDR_W-1:0] DESC_BASE = 40'h00_0040_2000;
  localparam logic [15:0] DESC_SIZE   = 16'd8;
  localparam int unsigned DESC_BEATS  = 2;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  logic [$bits(pbd_static_t)-1:0] cfg;
  logic [15:0]                    desc_prod;
  logic [15:0]                    desc_cons;
  logic                           ar_valid;
  logic                           ar_ready;
  pbd_axi_a_t                     ar;
  logic                           r_valid;
  logic                           r_ready;
  pbd_axi_r_t                     r;
  logic [$bits(pbd_sf_req_t)-1:0]     sf_req;
  logic [$bits(pbd_epoch_evt_t)-1:0]  issue;
  logic                           ctx_valid;
  pbd_ctx_t                       ctx;
  logic [$bits(pbd_protect_t)-1:0]    protect;
  logic                           idle;

  pbd_plan u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .flush_i       ('0),
      .drop_i        ('0),
      .wr_cnt_i      ('0),
      .wr_cnt_valid_i(1'b1),
      .desc_prod_i   (desc_prod),
      .desc_cons_o   (desc_cons),
      .ar_valid_o    (ar_valid),
      .ar_ready_i    (ar_ready),
      .ar_o          (ar),
      .r_valid_i     (r_valid),
      .r_ready_o     (r_ready),
      .r_i           (r),
      .sf_req_o      (sf_req),
      .sf_ack_i      (1'b0),
      .epoch_i       (1'b0),
      .issue_o       (issue),
      .ctx_valid_o   (ctx_valid),
      .ctx_ready_i   (1'b1),
      .ctx_o         (ctx),
      .protect_o     (protect),
      .idle_o        (idle)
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

  // The address and the context are qualified by their valid
  wire [0:0] control_x = ^{desc_cons, ar_valid, r_ready, sf_req, issue, ctx_valid, protect,
                           idle};

  always @(negedge clk) begin
    if (rst_n === 1'b1 && control_x === 1'bx) fail("control output unknown out of reset");
    if (ar_valid === 1'b1 && ^ar === 1'bx) fail("read address unknown while valid");
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  pbd_static_t static_cfg;
  pbd_axi_a_t  seen_ar;
  pbd_ctx_t    seen_ctx;
  bit          ctx_seen;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && ctx_valid === 1'b1) begin
      if (ctx_seen) fail("second context");
      ctx_seen = 1'b1;
      seen_ctx = ctx;
    end
  end

  initial begin
    rst_n     = 1'bx;
    desc_prod = 16'd0;
    ar_ready  = 1'b0;
    r_valid   = 1'b0;
    r         = '0;
    ctx_seen  = 1'b0;

    static_cfg           = '0;
    static_cfg.enable    = 1'b1;
    static_cfg.desc_base = DESC_BASE;
    static_cfg.desc_size = DESC_SIZE;
    cfg                  = static_cfg;

    // Reset from unknown state
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    if (control_x === 1'bx) fail("control output unknown after reset");
    if (ar_valid !== 1'b0) fail("fetch with an empty ring");

    // One descriptor posted
    desc_prod = 16'd1;
    while (ar_valid !== 1'b1) @(negedge clk);
    seen_ar  = ar;
    ar_ready = 1'b1;
    @(negedge clk);
    ar_ready = 1'b0;
    if (seen_ar.addr !== DESC_BASE) fail($sformatf("fetch address %h", seen_ar.addr));
    if (seen_ar.len !== 8'(DESC_BEATS - 1)) fail($sformatf("fetch length %0d", seen_ar.len));
    if (seen_ar.id !== AXI_ID_PLAN) fail($sformatf("read ID %0d", seen_ar.id));

    // The descriptor has odd parity, so it comes back rejected
    for (int beat = 0; beat < DESC_BEATS; beat++) begin
      r_valid = 1'b1;
      r.id    = AXI_ID_PLAN;
      r.data  = (beat == 0) ? 64'h0000_0000_0000_0001 : 64'h0;
      r.resp  = AXI_RESP_OKAY;
      r.last  = (beat == DESC_BEATS - 1);
      while (r_ready !== 1'b1) @(negedge clk);
      @(negedge clk);
    end
    r_valid = 1'b0;

    repeat (50) @(negedge clk);
    if (desc_cons !== 16'd1) fail($sformatf("desc_cons_o %h after one descriptor", desc_cons));
    if (!ctx_seen) fail("no context for the descriptor");
    if (seen_ctx.reason !== RSN_PARITY) fail($sformatf("reason %0d", seen_ctx.reason));

    $display("TEST PASSED pbd_plan netlist, %0d cycles", cycle);
    $finish(0);
  end

endmodule
