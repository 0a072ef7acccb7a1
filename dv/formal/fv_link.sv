// ============================================================================
// fv_link.sv : formal harness, stage link rule on pbd_demap
// ============================================================================

module fv_link
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_shadow_t   [1:0] bank_i,
    input pbd_flush_t          flush_i,
    input logic                ctx_valid_i,
    input pbd_ctx_t            ctx_i,
    input logic                sym_valid_i,
    input pbd_sym_beat_t       sym_i,
    input logic                ctx_ready_i,
    input logic                llr_ready_i
);

  logic            ctx_ready;
  logic            sym_ready;
  logic            ctx_valid;
  pbd_ctx_t        ctx;
  logic            llr_valid;
  pbd_llr_beat_t   llr;
  pbd_stage_stat_t stat;

  pbd_demap u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bank_i     (bank_i),
      .flush_i    (flush_i),
      .ctx_valid_i(ctx_valid_i),
      .ctx_ready_o(ctx_ready),
      .ctx_i      (ctx_i),
      .sym_valid_i(sym_valid_i),
      .sym_ready_o(sym_ready),
      .sym_i      (sym_i),
      .ctx_valid_o(ctx_valid),
      .ctx_ready_i(ctx_ready_i),
      .ctx_o      (ctx),
      .llr_valid_o(llr_valid),
      .llr_ready_i(llr_ready_i),
      .llr_o      (llr),
      .stat_o     (stat)
  );

  // ==========================================================================
  // Link counters
  // ==========================================================================

  // Contexts are numbered on arrival. Per link, the harness counts contexts
  // that carry data and last beats, so every beat can be charged to a context
  // handed over before it.
  logic [SEQ_W-1:0] in_seq_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic [      3:0] in_data_q;
  logic [      3:0] in_last_q;
  logic [      3:0] out_data_q;
  logic [      3:0] out_last_q;
  logic             in_take;
  logic             sym_take;
  logic             out_give;
  logic             llr_give;

  assign in_take  = ctx_valid_i && ctx_ready;
  assign sym_take = sym_valid_i && sym_ready;
  assign out_give = ctx_valid && ctx_ready_i;
  assign llr_give = llr_valid && llr_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q   <= '0;
      out_seq_q  <= '0;
      in_data_q  <= '0;
      in_last_q  <= '0;
      out_data_q <= '0;
      out_last_q <= '0;
    end else begin
      in_seq_q   <= in_seq_q + SEQ_W'(in_take);
      out_seq_q  <= out_seq_q + SEQ_W'(out_give);
      in_data_q  <= in_data_q + 4'(in_take && ctx_i.reason == RSN_NONE);
      in_last_q  <= in_last_q + 4'(sym_take && sym_i.last);
      out_data_q <= out_data_q + 4'(out_give && ctx.reason == RSN_NONE);
      out_last_q <= out_last_q + 4'(llr_give && llr.last);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The upstream link obeys the same rule: a beat taken belongs to a data
  // context already taken, and a drop ends the slot on its last beat. A flush
  // starts with its active flag.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (ctx_i.seq == in_seq_q);
      assume (!sym_take || in_data_q != in_last_q);
      assume (!sym_i.fin.drop || sym_i.last);
      assume (!flush_i.start || flush_i.active);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [3:0] out_open;

  assign out_open = out_data_q - out_last_q;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_order      : assert (!ctx_valid || ctx.seq == out_seq_q);
      p_no_extra   : assert (out_seq_q == in_seq_q || out_seq_q + 1'b1 == in_seq_q);
      p_beat_owned : assert (!llr_valid || out_open != '0);
      p_one_last   : assert (stat.busy || out_open == '0);
    end
  end

endmodule
