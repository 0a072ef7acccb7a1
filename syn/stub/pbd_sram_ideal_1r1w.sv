// ============================================================================
// pbd_sram_ideal_1r1w.sv : black box for a one-read one-write macro
// ============================================================================

(* blackbox *)
module pbd_sram_ideal_1r1w #(
    parameter int unsigned DATA_W = 1,
    parameter int unsigned DEPTH  = 1
) (
    input  logic          clk_i,
    input  logic          rd_en_i,
    input  logic [  15:0] rd_addr_i,
    output logic [4095:0] rd_data_o,
    input  logic          wr_en_i,
    input  logic [  15:0] wr_addr_i,
    input  logic [4095:0] wr_data_i
);
endmodule
