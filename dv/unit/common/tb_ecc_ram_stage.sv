// ============================================================================
// tb_ecc_ram_stage.sv : SECDED RAM tests with the macro read stage
// ============================================================================

module tb_ecc_ram_stage;

  tb_ecc_ram #(
      .READ_STAGE(1'b1)
  ) u_tb ();

endmodule
