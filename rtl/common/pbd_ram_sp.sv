// ============================================================================
// pbd_ram_sp.sv : single-port array
// ============================================================================

`include "pbd_assert.svh"

module pbd_ram_sp #(
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [DATA_W-1:0] wdata_i,
    output logic [DATA_W-1:0] rdata_o
);

  // Behavioural array. Arrays above 4,096 bits are meant to become SG13G2
  // SRAM macros in synthesis, and that mapping is not done yet.
  logic [DATA_W-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(addr_in_range, en_i |-> (32'(addr_i) < DEPTH))
  `PBD_ASSERT_KNOWN(enables_known, {en_i, we_i})

endmodule
