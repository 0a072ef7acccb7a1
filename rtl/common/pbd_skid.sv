// ============================================================================
// pbd_skid.sv : two-entry register slice with registered ready
// ============================================================================

`include "pbd_assert.svh"

module pbd_skid #(
    parameter type T = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    // Flags every word held or taken in while high
    input logic mark_i,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,
    output logic out_mark_o
);

  // ==========================================================================
  // Control
  // ==========================================================================

  // Every output comes straight from a register. A word taken while the
  // output register is held goes to the skid register, and ready drops until
  // the skid register has moved on, so the slice runs at full rate.
  logic in_ready_q;
  logic out_valid_q;
  logic skid_valid_q;
  logic out_mark_q;
  logic skid_mark_q;
  T     out_data_q;
  T     skid_data_q;
  logic push;
  logic pop;
  logic out_load;
  logic skid_load;
  logic skid_move;
  logic out_valid_d;
  logic skid_valid_d;

  assign push         = in_valid_i && in_ready_q;
  assign pop          = out_valid_q && out_ready_i;
  assign skid_move    = skid_valid_q && pop;
  assign out_load     = push && (!out_valid_q || pop);
  assign skid_load    = push && out_valid_q && !pop;

  assign out_valid_d  = skid_valid_q || push || (out_valid_q && !pop);
  assign skid_valid_d = skid_load || (skid_valid_q && !pop);

  // Ready stays low in reset and rises in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      out_mark_q   <= 1'b0;
      skid_mark_q  <= 1'b0;
    end else begin
      in_ready_q   <= !skid_valid_d;
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;

      if (skid_move) begin
        out_mark_q <= skid_mark_q || mark_i;
      end else if (out_load) begin
        out_mark_q <= mark_i;
      end else begin
        out_mark_q <= out_valid_d && (out_mark_q || mark_i);
      end

      if (skid_load) begin
        skid_mark_q <= mark_i;
      end else begin
        skid_mark_q <= skid_valid_d && (skid_mark_q || mark_i);
      end
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (skid_move) begin
      out_data_q <= skid_data_q;
    end else if (out_load) begin
      out_data_q <= in_data_i;
    end
    if (skid_load) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign out_mark_o  = out_mark_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(skid_behind_output, skid_valid_q |-> out_valid_q)
  `PBD_ASSERT(ready_only_skid_free, in_ready_q |-> !skid_valid_q)
  `PBD_ASSERT_HANDSHAKE(out_hold, out_valid_o, out_ready_i, out_data_o)
  `PBD_ASSERT_KNOWN(valid_known, {in_ready_o, out_valid_o})
  `PBD_COVER(skid_used, skid_load)

endmodule
