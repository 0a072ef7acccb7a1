// ============================================================================
// pbd_ecc_ram_sp.sv : SECDED single-port RAM with clear and scrub
// ============================================================================

`include "pbd_assert.svh"

module pbd_ecc_ram_sp
  import pbd_pkg::*;
#(
    parameter  int unsigned WORD_W = 64,
    parameter  int unsigned WORDS  = 1,
    parameter  int unsigned DEPTH  = 256,
    // 1 registers the array output before the check, one cycle more latency
    parameter  bit          READ_STAGE = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned DATA_W = WORDS * WORD_W
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [DATA_W-1:0] wdata_i,
    output logic              rd_valid_o,
    output logic [DATA_W-1:0] rdata_o,
    output logic [ WORDS-1:0] rd_corrected_o,
    output logic [ WORDS-1:0] rd_uncorrectable_o,

    input  logic           scrub_tick_i,
    output pbd_ecc_event_t ecc_o
);

  localparam int unsigned CODE_W = WORD_W + secded_check_bits(WORD_W);
  localparam int unsigned RAM_W = WORDS * CODE_W;

  logic              init_done;
  logic [ADDR_W-1:0] init_addr;
  logic              rd_fn;
  logic              wr_fn;

  logic              scrub_issue;
  logic [ADDR_W-1:0] scrub_addr;
  logic              scrub_write;
  logic [ADDR_W-1:0] scrub_target;
  logic [DATA_W-1:0] scrub_data;

  logic              chk_valid;
  logic              chk_scrub;
  logic [DATA_W-1:0] chk_data;
  logic [ WORDS-1:0] chk_corrected;
  logic [ WORDS-1:0] chk_uncorrectable;

  assign rd_fn = en_i && !we_i && init_done;
  assign wr_fn = en_i && we_i && init_done;

  // ==========================================================================
  // Clear and scrub
  // ==========================================================================

  pbd_ecc_scrub #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
  ) u_scrub (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_o          (init_done),
      .init_addr_o          (init_addr),
      .scrub_tick_i         (scrub_tick_i),
      .read_free_i          (!en_i),
      .write_free_i         (!en_i),
      .rd_i                 (rd_fn),
      .rd_addr_i            (addr_i),
      .wr_i                 (wr_fn),
      .wr_addr_i            (addr_i),
      .check_done_i         (chk_valid && chk_scrub),
      .check_corrected_i    (chk_corrected != '0),
      .check_uncorrectable_i(chk_uncorrectable != '0),
      .check_data_i         (chk_data),
      .issue_o              (scrub_issue),
      .read_addr_o          (scrub_addr),
      .write_o              (scrub_write),
      .write_addr_o         (scrub_target),
      .write_data_o         (scrub_data)
  );

  assign init_done_o = init_done;

  // ==========================================================================
  // Array
  // ==========================================================================

  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [DATA_W-1:0] ram_wdata;
  logic [ RAM_W-1:0] ram_wcode;
  logic              ram_re;
  logic [ RAM_W-1:0] ram_rcode;

  assign ram_we    = !init_done || wr_fn || scrub_write;
  assign ram_re    = rd_fn || scrub_issue;
  assign ram_en    = ram_we || ram_re;
  assign ram_wdata = !init_done ? '0 : (wr_fn ? wdata_i : scrub_data);

  always_comb begin
    if (!init_done) begin
      ram_addr = init_addr;
    end else if (en_i) begin
      ram_addr = addr_i;
    end else if (scrub_write) begin
      ram_addr = scrub_target;
    end else begin
      ram_addr = scrub_addr;
    end
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_enc
    pbd_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data_i(ram_wdata[w*WORD_W+:WORD_W]),
        .code_o(ram_wcode[w*CODE_W+:CODE_W])
    );
  end

  pbd_ram_sp #(
      .DATA_W(RAM_W),
      .DEPTH (DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wcode),
      .rdata_o(ram_rcode)
  );

  // ==========================================================================
  // Check stage
  // ==========================================================================

  pbd_ecc_check #(
      .WORD_W    (WORD_W),
      .WORDS     (WORDS),
      .READ_STAGE(READ_STAGE)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_i         (ram_re),
      .scrub_i        (!rd_fn),
      .code_i         (ram_rcode),
      .valid_o        (chk_valid),
      .scrub_o        (chk_scrub),
      .data_o         (chk_data),
      .corrected_o    (chk_corrected),
      .uncorrectable_o(chk_uncorrectable)
  );

  assign rd_valid_o          = chk_valid && !chk_scrub;
  assign rdata_o             = chk_data;
  assign rd_corrected_o      = chk_corrected;
  assign rd_uncorrectable_o  = chk_uncorrectable;

  assign ecc_o.corrected     = chk_valid && (chk_corrected != '0);
  assign ecc_o.uncorrectable = chk_valid && (chk_uncorrectable != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(no_read_write_clash, !(ram_re && ram_we))
  `PBD_ASSERT_KNOWN(rd_valid_known, rd_valid_o)

endmodule
