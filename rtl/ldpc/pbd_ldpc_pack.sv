// ============================================================================
// pbd_ldpc_pack.sv : hard-decision packing, block CRC check and output
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc_pack
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic kill_i,

    // Collection of c_0 .. c_{K'-1}, one base-graph column per row
    input  logic             start_i,
    input  logic [  K_W-1:0] kprime_i,
    input  logic [ ZC_W-1:0] zc_i,
    input  logic             crc24b_i,
    input  logic             row_valid_i,
    input  logic [LANES-1:0] row_hard_i,
    output logic             row_pop_o,
    output logic             done_o,
    output logic             crc_ok_o,

    // Hand-over of an item, with the staged payload if it was decoded
    input  logic          send_i,
    input  pbd_dec_item_t send_item_i,
    output logic          busy_o,
    output logic          busy_next_o,

    output logic          ctx_valid_o,
    input  logic          ctx_ready_i,
    output pbd_dec_item_t ctx_o,
    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output pbd_pay_beat_t pay_o
);

  localparam int unsigned ACC_W = LANES + PAY_WORD_W;
  localparam int unsigned FILL_W = 8;
  localparam int unsigned ROW_CNT_W = $clog2(ROW_CREDIT + 1);

  localparam int unsigned CRC_IN_W = CRC_W + PAY_WORD_W;

  // Serial CRC over 64 stream bits, bit 0 first, evaluated only for the
  // constant matrices below
  function automatic logic [CRC_W-1:0] crc_serial(input logic [CRC_W-1:0] poly,
                                                  input logic [CRC_IN_W-1:0] state_bits);
    logic [CRC_W-1:0] state;
    logic             feedback;
    state = state_bits[CRC_IN_W-1:PAY_WORD_W];
    for (int unsigned n = 0; n < PAY_WORD_W; n++) begin
      feedback = state[CRC_W-1] ^ state_bits[n];
      state    = {state[CRC_W-2:0], 1'b0} ^ (feedback ? poly : '0);
    end
    return state;
  endfunction

  // Row i selects the {crc, word} bits whose sum is bit i of the next CRC
  function automatic logic [CRC_W-1:0][CRC_IN_W-1:0] crc_rows(input logic [CRC_W-1:0] poly);
    logic [CRC_W-1:0][CRC_IN_W-1:0] rows;
    logic [CRC_W-1:0]               column;
    rows = '0;
    for (int unsigned j = 0; j < CRC_IN_W; j++) begin
      column = crc_serial(poly, CRC_IN_W'(1) << j);
      for (int unsigned i = 0; i < CRC_W; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  localparam logic [CRC_W-1:0][CRC_IN_W-1:0] CRC24A_ROWS = crc_rows(CRC24A_POLY);
  localparam logic [CRC_W-1:0][CRC_IN_W-1:0] CRC24B_ROWS = crc_rows(CRC24B_POLY);

  // CRC24A for a single block, CRC24B for each block of a segmented burst
  function automatic logic [CRC_W-1:0] crc_word(input logic crc24b, input logic [CRC_W-1:0] crc,
                                                input logic [PAY_WORD_W-1:0] bits);
    logic [CRC_W-1:0] next;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      next[i] = crc24b ? ^(CRC24B_ROWS[i] &{crc, bits}) : ^(CRC24A_ROWS[i] &{crc, bits});
    end
    return next;
  endfunction

  // Stream bit 8j + i goes to bit 7 - i of byte j
  function automatic logic [PAY_WORD_W-1:0] byte_order(input logic [PAY_WORD_W-1:0] bits);
    logic [PAY_WORD_W-1:0] word;
    for (int unsigned n = 0; n < PAY_WORD_W; n++) begin
      word[(n/8)*8+7-(n%8)] = bits[n];
    end
    return word;
  endfunction

  // ==========================================================================
  // Row queue
  // ==========================================================================

  logic                 row_valid;
  logic                 row_in_ready;
  logic [    LANES-1:0] row_head;
  logic [ROW_CNT_W-1:0] row_count;
  logic                 absorb;

  pbd_fifo #(
      .T    (logic [LANES-1:0]),
      .DEPTH(ROW_CREDIT)
  ) u_row_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (kill_i),
      .in_valid_i (row_valid_i),
      .in_ready_o (row_in_ready),
      .in_data_i  (row_hard_i),
      .out_valid_o(row_valid),
      .out_ready_i(absorb),
      .out_data_o (row_head),
      .count_o    (row_count)
  );

  assign row_pop_o = absorb;

  // ==========================================================================
  // Gearbox from rows of Zc bits to 64-bit words
  // ==========================================================================

  logic                                 collect_q;
  logic [    ACC_W-1:0]                 acc_q;
  logic [   FILL_W-1:0]                 fill_q;
  logic [      K_W-1:0]                 remain_q;
  logic [     ZC_W-1:0]                 zc_q;
  logic [PAY_IDX_W-1:0]                 words_q;
  logic [    CRC_W-1:0]                 crc_q;
  logic                                 crc24b_q;
  logic                                 emit;
  logic [     ZC_W-1:0]                 take;
  logic [    LANES-1:0]                 take_mask;
  logic [PAY_WORDS-1:0][PAY_WORD_W-1:0] stage_q;

  assign emit   = collect_q && ((fill_q >= FILL_W'(PAY_WORD_W))
                             || ((remain_q == '0) && (fill_q != '0)));
  assign absorb = collect_q && !emit && row_valid && (remain_q != '0);
  assign take = (remain_q < K_W'(zc_q)) ? ZC_W'(remain_q) : zc_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      take_mask[lane] = (ZC_W'(lane) < take);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_q <= 1'b0;
      fill_q    <= '0;
      remain_q  <= '0;
      zc_q      <= '0;
      words_q   <= '0;
      crc_q     <= '0;
      crc24b_q  <= 1'b0;
    end else if (kill_i) begin
      collect_q <= 1'b0;
    end else if (start_i) begin
      collect_q <= 1'b1;
      fill_q    <= '0;
      remain_q  <= kprime_i;
      zc_q      <= zc_i;
      words_q   <= '0;
      crc_q     <= '0;
      crc24b_q  <= crc24b_i;
    end else if (emit) begin
      fill_q  <= (fill_q >= FILL_W'(PAY_WORD_W)) ? fill_q - FILL_W'(PAY_WORD_W) : '0;
      words_q <= words_q + 1'b1;
      crc_q   <= crc_word(crc24b_q, crc_q, acc_q[PAY_WORD_W-1:0]);
    end else if (absorb) begin
      fill_q   <= fill_q + FILL_W'(take);
      remain_q <= remain_q - K_W'(take);
    end else if (collect_q && (remain_q == '0) && (fill_q == '0)) begin
      collect_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q <= '0;
    end else if (emit) begin
      acc_q            <= acc_q >> PAY_WORD_W;
      stage_q[words_q] <= byte_order(acc_q[PAY_WORD_W-1:0]);
    end else if (absorb) begin
      acc_q <= acc_q | (ACC_W'(row_head & take_mask) << fill_q);
    end
  end

  assign done_o   = !collect_q;
  assign crc_ok_o = (crc_q == '0);

  // ==========================================================================
  // Sender
  // ==========================================================================

  // The item, its valid flags and the current beat sit in registers, so the
  // link to pbd_out leaves the unit straight from flops. Each beat is read
  // from the staging words one cycle ahead, when the one before it is taken.
  logic                          ctx_valid_q;
  logic                          ctx_valid_d;
  logic                          pay_valid_q;
  logic                          pay_valid_d;
  logic          [PAY_IDX_W-1:0] beat_q;
  logic          [PAY_IDX_W-1:0] beat_d;
  logic          [PAY_IDX_W-1:0] beats_q;
  logic                          busy_q;
  logic                          collect_d;
  logic                          load_beat;
  pbd_dec_item_t                 item_q;
  pbd_pay_beat_t                 pay_q;

  always_comb begin
    ctx_valid_d = ctx_valid_q;
    pay_valid_d = pay_valid_q;
    beat_d      = beat_q;
    load_beat   = 1'b0;
    if (send_i) begin
      ctx_valid_d = 1'b1;
    end
    if (ctx_valid_q && ctx_ready_i) begin
      ctx_valid_d = 1'b0;
      pay_valid_d = (beats_q != '0);
      beat_d      = '0;
      load_beat   = 1'b1;
    end
    if (pay_valid_q && pay_ready_i) begin
      pay_valid_d = !pay_q.last;
      beat_d      = beat_q + 1'b1;
      load_beat   = !pay_q.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= 1'b0;
      pay_valid_q <= 1'b0;
      beat_q      <= '0;
      beats_q     <= '0;
      busy_q      <= 1'b0;
    end else begin
      ctx_valid_q <= ctx_valid_d;
      pay_valid_q <= pay_valid_d;
      beat_q      <= beat_d;
      busy_q      <= collect_d || ctx_valid_d || pay_valid_d;
      if (send_i) begin
        beats_q <= send_item_i.decoded ? words_q : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_i) begin
      item_q <= send_item_i;
    end
    if (load_beat) begin
      pay_q.data <= stage_q[beat_d];
      pay_q.last <= (beat_d == beats_q - 1'b1);
    end
  end

  // Next value of collect_q, for the registered busy flag
  always_comb begin
    collect_d = collect_q;
    if (kill_i) begin
      collect_d = 1'b0;
    end else if (start_i) begin
      collect_d = 1'b1;
    end else if (!emit && !absorb && collect_q && (remain_q == '0) && (fill_q == '0)) begin
      collect_d = 1'b0;
    end
  end

  assign ctx_valid_o = ctx_valid_q;
  assign ctx_o       = item_q;
  assign pay_valid_o = pay_valid_q;
  assign pay_o       = pay_q;
  assign busy_o      = busy_q;
  assign busy_next_o = collect_d || ctx_valid_d || pay_valid_d;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(row_no_overflow, row_valid_i |-> row_in_ready)
  `PBD_ASSERT(rows_only_collecting, (row_count != '0) |-> collect_q)
  `PBD_ASSERT(send_when_idle, send_i |-> !ctx_valid_q && !pay_valid_q)
  `PBD_ASSERT(busy_registered, busy_q == (collect_q || ctx_valid_q || pay_valid_q))
  `PBD_ASSERT(start_when_idle, start_i |-> !busy_o)
  `PBD_ASSERT(words_in_range, emit |-> (32'(words_q) < PAY_WORDS))
  `PBD_ASSERT_HANDSHAKE(ctx_stable, ctx_valid_o, ctx_ready_i, ctx_o)
  `PBD_ASSERT_HANDSHAKE(pay_stable, pay_valid_o, pay_ready_i, pay_o)
  `PBD_ASSERT_KNOWN(valids_known, {ctx_valid_o, pay_valid_o})

endmodule
