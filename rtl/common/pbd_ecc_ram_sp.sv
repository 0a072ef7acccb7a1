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
  localparam int unsigned PEND_W = 4;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_WRITE
  } scrub_state_e;

  // ==========================================================================
  // Clear after reset
  // ==========================================================================

  logic              init_done_q;
  logic [ADDR_W-1:0] init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == LAST_ADDR) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ==========================================================================
  // Scrub control
  // ==========================================================================

  scrub_state_e              scrub_state_q;
  scrub_state_e              scrub_state_d;
  logic         [PEND_W-1:0] scrub_pend_q;
  logic         [ADDR_W-1:0] scrub_addr_q;
  logic         [ADDR_W-1:0] scrub_target_q;
  logic                      scrub_hit_q;
  logic         [DATA_W-1:0] scrub_data_q;
  logic                      scrub_issue;
  logic                      scrub_write;
  logic                      scrub_wr_hit;
  logic                      rd_fn;
  logic                      wr_fn;

  logic                      s1_valid_q;
  logic                      s1_scrub_q;
  logic                      s2_valid_q;
  logic                      s2_scrub_q;
  logic         [DATA_W-1:0] s2_data_q;
  logic         [ WORDS-1:0] s2_corrected_q;
  logic         [ WORDS-1:0] s2_uncorrectable_q;

  assign rd_fn = en_i && !we_i && init_done_q;
  assign wr_fn = en_i && we_i && init_done_q;

  // Scrub reads and write-backs take cycles with the port idle
  assign scrub_issue = init_done_q && !en_i && (scrub_state_q == SCRUB_IDLE)
                     && (scrub_pend_q != '0);
  assign scrub_write = (scrub_state_q == SCRUB_WRITE) && !en_i;

  // A functional write between the scrub read and its write-back makes the
  // scrubbed word stale
  assign scrub_wr_hit = wr_fn && (scrub_state_q != SCRUB_IDLE) && (addr_i == scrub_target_q);

  always_comb begin
    scrub_state_d = scrub_state_q;
    unique case (scrub_state_q)
      SCRUB_IDLE: begin
        if (scrub_issue) begin
          scrub_state_d = SCRUB_READ;
        end
      end
      SCRUB_READ: begin
        if (s2_valid_q && s2_scrub_q) begin
          if ((s2_corrected_q != '0) && (s2_uncorrectable_q == '0)
              && !scrub_hit_q && !scrub_wr_hit) begin
            scrub_state_d = SCRUB_WRITE;
          end else begin
            scrub_state_d = SCRUB_IDLE;
          end
        end
      end
      SCRUB_WRITE: begin
        if (scrub_wr_hit || scrub_write) begin
          scrub_state_d = SCRUB_IDLE;
        end
      end
      default: scrub_state_d = SCRUB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state_q  <= SCRUB_IDLE;
      scrub_pend_q   <= '0;
      scrub_addr_q   <= '0;
      scrub_target_q <= '0;
      scrub_hit_q    <= 1'b0;
    end else begin
      scrub_state_q <= scrub_state_d;

      if (scrub_tick_i && !scrub_issue && (scrub_pend_q != '1)) begin
        scrub_pend_q <= scrub_pend_q + 1'b1;
      end else if (!scrub_tick_i && scrub_issue) begin
        scrub_pend_q <= scrub_pend_q - 1'b1;
      end

      if (scrub_issue) begin
        scrub_addr_q   <= (scrub_addr_q == LAST_ADDR) ? '0 : scrub_addr_q + 1'b1;
        scrub_target_q <= scrub_addr_q;
        scrub_hit_q    <= scrub_wr_hit;
      end else if (scrub_wr_hit) begin
        scrub_hit_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((scrub_state_q == SCRUB_READ) && s2_valid_q && s2_scrub_q) begin
      scrub_data_q <= s2_data_q;
    end
  end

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

  assign ram_we    = !init_done_q || wr_fn || scrub_write;
  assign ram_re    = rd_fn || scrub_issue;
  assign ram_en    = ram_we || ram_re;
  assign ram_wdata = !init_done_q ? '0 : (wr_fn ? wdata_i : scrub_data_q);

  always_comb begin
    if (!init_done_q) begin
      ram_addr = init_addr_q;
    end else if (en_i) begin
      ram_addr = addr_i;
    end else if (scrub_write) begin
      ram_addr = scrub_target_q;
    end else begin
      ram_addr = scrub_addr_q;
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

  logic [DATA_W-1:0] dec_data;
  logic [ WORDS-1:0] dec_corrected;
  logic [ WORDS-1:0] dec_uncorrectable;
  logic              chk_valid;
  logic              chk_scrub;
  logic [ RAM_W-1:0] chk_code;

  // The slow-corner clock-to-output of the deeper macros leaves too little of
  // the cycle for the check, so their read data is registered first.
  if (READ_STAGE) begin : g_read_stage
    logic             code_valid_q;
    logic             code_scrub_q;
    logic [RAM_W-1:0] code_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        code_valid_q <= 1'b0;
        code_scrub_q <= 1'b0;
      end else begin
        code_valid_q <= s1_valid_q;
        code_scrub_q <= s1_scrub_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (s1_valid_q) begin
        code_q <= ram_rcode;
      end
    end

    assign chk_valid = code_valid_q;
    assign chk_scrub = code_scrub_q;
    assign chk_code  = code_q;
  end else begin : g_no_read_stage
    assign chk_valid = s1_valid_q;
    assign chk_scrub = s1_scrub_q;
    assign chk_code  = ram_rcode;
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_dec
    pbd_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .code_i         (chk_code[w*CODE_W+:CODE_W]),
        .data_o         (dec_data[w*WORD_W+:WORD_W]),
        .corrected_o    (dec_corrected[w]),
        .uncorrectable_o(dec_uncorrectable[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q         <= 1'b0;
      s1_scrub_q         <= 1'b0;
      s2_valid_q         <= 1'b0;
      s2_scrub_q         <= 1'b0;
      s2_corrected_q     <= '0;
      s2_uncorrectable_q <= '0;
    end else begin
      s1_valid_q <= ram_re;
      s1_scrub_q <= !rd_fn;
      s2_valid_q <= chk_valid;
      s2_scrub_q <= chk_scrub;
      if (chk_valid) begin
        s2_corrected_q     <= dec_corrected;
        s2_uncorrectable_q <= dec_uncorrectable;
      end else begin
        s2_corrected_q     <= '0;
        s2_uncorrectable_q <= '0;
      end
    end
  end

  // An uncorrectable word reads as zero
  always_ff @(posedge clk_i) begin
    if (chk_valid) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        s2_data_q[w*WORD_W+:WORD_W] <= dec_uncorrectable[w] ? '0 : dec_data[w*WORD_W+:WORD_W];
      end
    end
  end

  assign rd_valid_o          = s2_valid_q && !s2_scrub_q;
  assign rdata_o             = s2_data_q;
  assign rd_corrected_o      = s2_corrected_q;
  assign rd_uncorrectable_o  = s2_uncorrectable_q;

  assign ecc_o.corrected     = s2_valid_q && (s2_corrected_q != '0);
  assign ecc_o.uncorrectable = s2_valid_q && (s2_uncorrectable_q != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(one_scrub_read, (scrub_state_q != SCRUB_IDLE) |-> !scrub_issue)
  `PBD_ASSERT(no_read_write_clash, !(ram_re && ram_we))
  `PBD_ASSERT(scrub_write_clean, scrub_write |-> !scrub_hit_q)
  `PBD_ASSERT_KNOWN(rd_valid_known, rd_valid_o)
  `PBD_ASSERT_KNOWN(init_done_known, init_done_o)

endmodule
