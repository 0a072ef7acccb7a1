// ============================================================================
// fv_fifo.sv : formal harness, pbd_fifo order and occupancy
// ============================================================================

module fv_fifo #(
    parameter int unsigned DEPTH   = 3,
    parameter bit          REG_OUT = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic in_valid_i,
    input logic out_ready_i
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAG_W = 8;

  // ==========================================================================
  // Tagged traffic
  // ==========================================================================

  // Each word carries its push number, so a lost, repeated or reordered word
  // shows up as a wrong tag at the output.
  logic [TAG_W-1:0] pushed_q;
  logic [TAG_W-1:0] popped_q;
  logic             in_ready;
  logic             out_valid;
  logic [TAG_W-1:0] out_data;
  logic [CNT_W-1:0] count;
  logic             push;
  logic             pop;

  pbd_fifo #(
      .T      (logic [TAG_W-1:0]),
      .DEPTH  (DEPTH),
      .REG_OUT(REG_OUT)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (pushed_q),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else if (clear_i) begin
      popped_q <= pushed_q;
    end else begin
      pushed_q <= pushed_q + TAG_W'(push);
      popped_q <= popped_q + TAG_W'(pop);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [TAG_W-1:0] held;

  assign held = pushed_q - popped_q;

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_order : assert (!out_valid || out_data == popped_q);
      p_count : assert (held == TAG_W'(count));
      p_bound : assert (held <= TAG_W'(DEPTH));
      p_ready : assert (in_ready == (held != TAG_W'(DEPTH)));
      p_valid : assert (out_valid == (held != '0));
    end
  end

endmodule
