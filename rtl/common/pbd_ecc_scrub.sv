// ============================================================================
// pbd_ecc_scrub.sv : clear after reset and background scrub of a RAM
// ============================================================================

`include "pbd_assert.svh"

module pbd_ecc_scrub #(
    parameter  int unsigned DATA_W = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic              init_done_o,
    output logic [ADDR_W-1:0] init_addr_o,

    input logic scrub_tick_i,
    input logic read_free_i,
    input logic write_free_i,

    input logic              rd_i,
    input logic [ADDR_W-1:0] rd_addr_i,
    input logic              wr_i,
    input logic [ADDR_W-1:0] wr_addr_i,

    input logic              check_done_i,
    input logic              check_corrected_i,
    input logic              check_uncorrectable_i,
    input logic [DATA_W-1:0] check_data_i,

    output logic              issue_o,
    output logic [ADDR_W-1:0] read_addr_o,
    output logic              write_o,
    output logic [ADDR_W-1:0] write_addr_o,
    output logic [DATA_W-1:0] write_data_o
);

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
  assign init_addr_o = init_addr_q;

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

  // Scrub reads and write-backs take cycles with the port idle. Neither meets
  // a functional access of the same word, because the macros return undefined
  // data for a read of the row written in the same cycle.
  assign scrub_issue = init_done_q && read_free_i && (scrub_state_q == SCRUB_IDLE)
                     && (scrub_pend_q != '0) && !(wr_i && (wr_addr_i == scrub_addr_q));
  assign scrub_write = (scrub_state_q == SCRUB_WRITE) && write_free_i
                     && !(rd_i && (rd_addr_i == scrub_target_q));

  // A functional write between the scrub read and its write-back makes the
  // scrubbed word stale, and the write-back is cancelled.
  assign scrub_wr_hit = wr_i && (scrub_state_q != SCRUB_IDLE) && (wr_addr_i == scrub_target_q);

  always_comb begin
    scrub_state_d = scrub_state_q;
    unique case (scrub_state_q)
      SCRUB_IDLE: begin
        if (scrub_issue) begin
          scrub_state_d = SCRUB_READ;
        end
      end
      SCRUB_READ: begin
        if (check_done_i) begin
          if (check_corrected_i && !check_uncorrectable_i && !scrub_hit_q && !scrub_wr_hit) begin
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
        scrub_hit_q    <= 1'b0;
      end else if (scrub_wr_hit) begin
        scrub_hit_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((scrub_state_q == SCRUB_READ) && check_done_i) begin
      scrub_data_q <= check_data_i;
    end
  end

  assign issue_o      = scrub_issue;
  assign read_addr_o  = scrub_addr_q;
  assign write_o      = scrub_write;
  assign write_addr_o = scrub_target_q;
  assign write_data_o = scrub_data_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(one_scrub_read, (scrub_state_q != SCRUB_IDLE) |-> !scrub_issue)
  `PBD_ASSERT(scrub_write_clean, scrub_write |-> !scrub_hit_q)
  `PBD_ASSERT(scrub_read_unwritten, issue_o |-> !(wr_i && (wr_addr_i == scrub_addr_q)))
  `PBD_ASSERT_KNOWN(init_done_known, init_done_o)

endmodule
