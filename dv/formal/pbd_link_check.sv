// ============================================================================
// pbd_link_check.sv : stage link rule assertions, bound into pbd_demap
// ============================================================================

`include "pbd_assert.svh"

module pbd_link_check
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     in_ctx_valid_i,
    input logic     in_ctx_ready_i,
    input pbd_ctx_t in_ctx_i,
    input logic     in_beat_valid_i,
    input logic     in_beat_ready_i,
    input logic     in_beat_last_i,

    input logic     out_ctx_valid_i,
    input logic     out_ctx_ready_i,
    input pbd_ctx_t out_ctx_i,
    input logic     out_beat_valid_i,
    input logic     out_beat_ready_i,
    input logic     out_beat_last_i,

    input logic busy_i
);

  // ==========================================================================
  // Link counters
  // ==========================================================================

  // Sequence numbers of contexts taken, kept until they leave, and per link
  // the counts of data contexts and last beats handed over
  logic [SEQ_W-1:0] seq_q     [16];
  logic [      3:0] in_count_q;
  logic [      3:0] out_count_q;
  logic [      7:0] in_data_q;
  logic [      7:0] in_last_q;
  logic [      7:0] out_data_q;
  logic [      7:0] out_last_q;
  logic             in_take;
  logic             in_beat;
  logic             out_give;
  logic             out_beat;

  assign in_take  = in_ctx_valid_i && in_ctx_ready_i;
  assign in_beat  = in_beat_valid_i && in_beat_ready_i;
  assign out_give = out_ctx_valid_i && out_ctx_ready_i;
  assign out_beat = out_beat_valid_i && out_beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
      in_data_q   <= '0;
      in_last_q   <= '0;
      out_data_q  <= '0;
      out_last_q  <= '0;
    end else begin
      in_count_q  <= in_count_q + 4'(in_take);
      out_count_q <= out_count_q + 4'(out_give);
      in_data_q   <= in_data_q + 8'(in_take && in_ctx_i.reason == RSN_NONE);
      in_last_q   <= in_last_q + 8'(in_beat && in_beat_last_i);
      out_data_q  <= out_data_q + 8'(out_give && out_ctx_i.reason == RSN_NONE);
      out_last_q  <= out_last_q + 8'(out_beat && out_beat_last_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      seq_q[in_count_q] <= in_ctx_i.seq;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [7:0] out_open;

  assign out_open = out_data_q - out_last_q;

  `PBD_ASSERT(a_in_beat_owned, in_beat |-> in_data_q != in_last_q)
  `PBD_ASSERT(a_out_order, out_ctx_valid_i |-> (out_count_q != in_count_q &&
                                                out_ctx_i.seq == seq_q[out_count_q]))
  `PBD_ASSERT(a_out_beat_owned, out_beat_valid_i |-> out_open != '0)
  `PBD_ASSERT(a_out_one_last, !busy_i |-> out_open == '0)

endmodule

bind pbd_demap pbd_link_check u_link_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .in_ctx_valid_i  (ctx_valid_i),
    .in_ctx_ready_i  (ctx_ready_o),
    .in_ctx_i        (ctx_i),
    .in_beat_valid_i (sym_valid_i),
    .in_beat_ready_i (sym_ready_o),
    .in_beat_last_i  (sym_i.last),
    .out_ctx_valid_i (ctx_valid_o),
    .out_ctx_ready_i (ctx_ready_i),
    .out_ctx_i       (ctx_o),
    .out_beat_valid_i(llr_valid_o),
    .out_beat_ready_i(llr_ready_i),
    .out_beat_last_i (llr_o.last),
    .busy_i          (stat_o.busy)
);
