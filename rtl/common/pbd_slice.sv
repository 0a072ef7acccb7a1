// ============================================================================
// pbd_slice.sv : two-entry queue with registered head and ready
// ============================================================================

`include "pbd_assert.svh"

module pbd_slice #(
    parameter type T = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [1:0] count_o
);

  // ==========================================================================
  // Head and spare
  // ==========================================================================

  // The head drives the output and the spare takes the word that arrives
  // while the head is held, so both sides see only flip-flops and the queue
  // still passes one word per cycle.
  T     head_q;
  T     spare_q;
  logic head_valid_q;
  logic spare_valid_q;
  logic push;
  logic pop;

  assign in_ready_o  = !spare_valid_q;
  assign out_valid_o = head_valid_q;
  assign out_data_o  = head_q;
  assign count_o     = 2'(head_valid_q) + 2'(spare_valid_q);

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      spare_q       <= '0;
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (pop || !head_valid_q) begin
      if (spare_valid_q) begin
        head_q        <= spare_q;
        head_valid_q  <= 1'b1;
        spare_valid_q <= 1'b0;
      end else begin
        head_valid_q <= push;
        if (push) begin
          head_q <= in_data_i;
        end
      end
    end else if (push) begin
      spare_q       <= in_data_i;
      spare_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(a_spare_behind_head, spare_valid_q |-> head_valid_q)
  `PBD_ASSERT_HANDSHAKE(a_out_hold, out_valid_o, out_ready_i, out_data_o)
  `PBD_ASSERT_KNOWN(a_valid_known, {in_ready_o, out_valid_o})

  // Order and count against push numbers kept beside each word
`ifndef SYNTHESIS
  logic [31:0] head_tag_q;
  logic [31:0] spare_tag_q;
  logic [31:0] pushed_q;
  logic [31:0] popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_tag_q  <= '0;
      spare_tag_q <= '0;
      pushed_q    <= '0;
      popped_q    <= '0;
    end else begin
      pushed_q <= pushed_q + 32'(push);
      popped_q <= popped_q + 32'(pop);
      if (pop || !head_valid_q) begin
        head_tag_q <= spare_valid_q ? spare_tag_q : pushed_q;
      end else if (push) begin
        spare_tag_q <= pushed_q;
      end
    end
  end
`endif

  `PBD_ASSERT(a_order, out_valid_o |-> head_tag_q == popped_q)
  `PBD_ASSERT(a_count, 32'(count_o) == pushed_q - popped_q)

endmodule
