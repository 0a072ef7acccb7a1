// ============================================================================
// pbd_fifo.sv : flip-flop FIFO, first-word fall-through, optional head register
// ============================================================================

`include "pbd_assert.svh"

module pbd_fifo #(
    parameter  type         T       = logic             [7:0],
    parameter  int unsigned DEPTH   = 2,
    // 1 drives out_data_o from a register instead of the read multiplexer
    parameter  bit          REG_OUT = 1'b0,
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o,

    output logic [CNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  // Words are kept in a packed array, so that synthesis builds registers and
  // never infers a memory. The widest use holds two decoder layer records.
  T     [DEPTH-1:0] mem_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic             push;
  logic             pop;

  // Ready does not look at out_ready_i, so a depth of 1 passes one word every
  // other cycle. Full throughput needs a depth of 2 or more.
  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (push && !clear_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ==========================================================================
  // Output word
  // ==========================================================================

  if (REG_OUT) begin : g_reg_out
    T                 head_q;
    T                 held_word;
    T                 next_word;
    logic [PTR_W-1:0] rd_next;

    // An empty queue loads the incoming word whether or not it is pushed.
    // This also refills the head after a clear, which needs no term here.
    assign rd_next   = (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
    assign held_word = out_valid_o ? head_q : in_data_i;
    assign next_word = (count_q > CNT_W'(1)) ? mem_q[rd_next] : in_data_i;

    // out_ready_i can arrive late, so it only picks between the two words
    // formed ahead of it and never passes through the read multiplexer.
    always_ff @(posedge clk_i) begin
      head_q <= out_ready_i ? next_word : held_word;
    end

    assign out_data_o = head_q;

    `PBD_ASSERT(head_matches, out_valid_o |-> (head_q == mem_q[rd_ptr_q]))
  end else begin : g_comb_out
    assign out_data_o = mem_q[rd_ptr_q];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(count_in_range, count_q <= CNT_W'(DEPTH))
  `PBD_ASSERT(out_holds, (out_valid_o && !out_ready_i && !clear_i) |=> out_valid_o)
  `PBD_ASSERT_KNOWN(valid_known, {in_ready_o, out_valid_o})

  // Order and count against push numbers kept beside each word
`ifndef SYNTHESIS
  logic [31:0] push_tag_q[DEPTH];
  logic [31:0] pushed_q;
  logic [31:0] popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else if (clear_i) begin
      popped_q <= pushed_q;
    end else begin
      pushed_q <= pushed_q + 32'(push);
      popped_q <= popped_q + 32'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && !clear_i) begin
      push_tag_q[wr_ptr_q] <= pushed_q;
    end
  end
`endif

  `PBD_ASSERT(a_order, out_valid_o |-> push_tag_q[rd_ptr_q] == popped_q)
  `PBD_ASSERT(a_count, 32'(count_q) == pushed_q - popped_q)

endmodule
