// ============================================================================
// gate_inject.sv : injection stand-in for netlist runs
// ============================================================================

// The netlist keeps no RAM array by its RTL name, so a test that injects
// errors cannot run on it and ends here instead of passing unchecked.
module pbd_tb_inject (
  input logic clk
);
  import pbd_tb_pkg::*;

  always @(negedge clk) begin
    if (inject_q.size() > 0) tb_fail("error injection is not available on the netlist");
  end
endmodule
