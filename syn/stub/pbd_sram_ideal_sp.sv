// ============================================================================
// pbd_sram_ideal_sp.sv : black box for a single-port macro
// ============================================================================

(* blackbox *)
module pbd_sram_ideal_sp #(
    parameter int unsigned DATA_W = 1,
    parameter int unsigned DEPTH  = 1
) (
    input  logic          clk_i,
    input  logic          en_i,
    input  logic          we_i,
    input  logic [  15:0] addr_i,
    input  logic [4095:0] wdata_i,
    output logic [4095:0] rdata_o
);
endmodule
