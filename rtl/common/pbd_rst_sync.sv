// ============================================================================
// pbd_rst_sync.sv : asynchronous assert, synchronous release reset
// ============================================================================

module pbd_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // The input is ANDed in so that reset reaches the design while the clock is
  // stopped, and from time zero in simulation where no falling edge occurs
  assign rst_no = sync_q[1] & rst_ni;

endmodule
