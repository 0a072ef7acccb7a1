// ============================================================================
// pbd_ram_1r1w.sv : one-read one-write array
// ============================================================================

`include "pbd_assert.svh"

module pbd_ram_1r1w #(
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [DATA_W-1:0] rd_data_o,

    input logic              wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [DATA_W-1:0] wr_data_i
);

  // Behavioural array. Arrays above 4,096 bits are meant to become SG13G2
  // SRAM macros in synthesis, and that mapping is not done yet.
  logic [DATA_W-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // Read of the address written in the same cycle returns the old word
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(rd_addr_in_range, rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  `PBD_ASSERT(wr_addr_in_range, wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  `PBD_ASSERT_KNOWN(enables_known, {rd_en_i, wr_en_i})

endmodule
