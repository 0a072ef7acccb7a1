// ============================================================================
// pbd_out_stage.sv : block staging, bit merge and CRC24A recheck
// ============================================================================

`include "pbd_assert.svh"

module pbd_out_stage
  import pbd_pkg::*;
#(
    parameter int unsigned WORDS   = MAX_KPRIME / PAY_WORD_W,
    parameter int unsigned WORDS_W = 7,
    parameter int unsigned POS_W   = A_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill from the decoder, one word of a block per beat
    input logic                  clear_i,
    input logic                  fill_i,
    input logic [PAY_WORD_W-1:0] fill_data_i,

    // Slot and block bookkeeping
    input  logic               slot_start_i,
    input  logic               block_start_i,
    input  logic [        3:0] lead_i,
    input  logic [    K_W-1:0] bits_i,
    input  logic               block_end_i,
    output logic [WORDS_W-1:0] words_o,
    output logic [  POS_W-7:0] word_base_o,
    output logic               partial_o,

    // Read port shared by the write path, the carry and the CRC tail
    input  logic                  tail_i,
    input  logic [   WORDS_W-1:0] read_index_i,
    input  logic                  read_fire_i,
    input  logic [       A_W-1:0] a_bits_i,
    output logic [PAY_WORD_W-1:0] read_data_o,

    output logic crc_ok_o,
    output logic crc_busy_o
);

  localparam int unsigned BIT_IDX_W = $clog2(PAY_WORD_W);
  localparam int unsigned INDEX_W = $clog2(WORDS);
  localparam int unsigned WORD_POS_W = POS_W - BIT_IDX_W;

  // ==========================================================================
  // Bit order
  // ==========================================================================

  // Stream bit t of a word sits in byte t/8 at bit 7 - t mod 8. The swap is
  // its own inverse, so it serves both directions.
  function automatic logic [PAY_WORD_W-1:0] byte_order(input logic [PAY_WORD_W-1:0] bits);
    logic [PAY_WORD_W-1:0] word;
    for (int unsigned n = 0; n < PAY_WORD_W; n++) begin
      word[(n/8)*8+7-(n%8)] = bits[n];
    end
    return word;
  endfunction

  function automatic logic [PAY_WORD_W-1:0] low_mask(input logic [BIT_IDX_W-1:0] count);
    return (PAY_WORD_W'(1) << count) - 1'b1;
  endfunction

  // ==========================================================================
  // CRC24A over stream-order words
  // ==========================================================================

  function automatic logic [CRC_W-1:0] crc_serial(input logic [CRC_W-1:0] crc_in,
                                                  input logic [PAY_WORD_W-1:0] word);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = crc_in;
    for (int unsigned t = 0; t < PAY_WORD_W; t++) begin
      feedback = crc[CRC_W-1] ^ word[t];
      crc      = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC24A_POLY : '0);
    end
    return crc;
  endfunction

  // The CRC step is linear, so each next-state bit is a balanced XOR over a
  // constant selection of state and data bits, built at elaboration from unit
  // vectors. This keeps the 64-bit step out of a 64-deep serial chain.
  localparam int unsigned STEP_IN_W = CRC_W + PAY_WORD_W;

  typedef logic [CRC_W-1:0][STEP_IN_W-1:0] crc_matrix_t;

  function automatic crc_matrix_t crc_matrix_build();
    crc_matrix_t                 matrix;
    logic        [    CRC_W-1:0] column;
    logic        [STEP_IN_W-1:0] unit;
    for (int unsigned input_bit = 0; input_bit < STEP_IN_W; input_bit++) begin
      unit   = STEP_IN_W'(1) << input_bit;
      column = crc_serial(unit[STEP_IN_W-1:PAY_WORD_W], unit[PAY_WORD_W-1:0]);
      for (int unsigned out_bit = 0; out_bit < CRC_W; out_bit++) begin
        matrix[out_bit][input_bit] = column[out_bit];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix_build();

  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] crc_in,
                                                input logic [PAY_WORD_W-1:0] word);
    logic [CRC_W-1:0] crc;
    for (int unsigned out_bit = 0; out_bit < CRC_W; out_bit++) begin
      crc[out_bit] = ^({crc_in, word} & CRC_MATRIX[out_bit]);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic [PAY_WORD_W-1:0] words_q      [WORDS];
  logic [   WORDS_W-1:0] fill_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_index_q <= '0;
    end else if (clear_i) begin
      fill_index_q <= '0;
    end else if (fill_i) begin
      fill_index_q <= fill_index_q + 1'b1;
    end
  end

  // Payload words carry no reset, like the RAM they stand in for. They are
  // kept in stream order.
  always_ff @(posedge clk_i) begin
    if (fill_i && !clear_i) begin
      words_q[INDEX_W'(fill_index_q)] <= byte_order(fill_data_i);
    end
  end

  // ==========================================================================
  // Slot position and block alignment
  // ==========================================================================

  // pos_q counts the stream bits merged so far. The bits of the last word
  // that is not yet full wait in carry_q until the next block or the tail.
  logic        [     POS_W-1:0] pos_q;
  logic        [     POS_W-1:0] end_q;
  logic        [PAY_WORD_W-1:0] carry_q;
  logic        [PAY_WORD_W-1:0] raw_word;
  logic                         behind_q;
  logic        [ BIT_IDX_W-1:0] shift_q;
  logic        [   WORDS_W-1:0] block_words_q;
  logic        [ BIT_IDX_W-1:0] carry_bits;
  logic        [     POS_W-1:0] block_end;
  logic signed [ BIT_IDX_W+1:0] offset;

  assign carry_bits = pos_q[BIT_IDX_W-1:0];
  assign block_end = pos_q + POS_W'(bits_i);

  // Block bit (64 j + offset + t) lands on bit t of output word j
  assign offset = $signed({4'b0000, lead_i}) - $signed({2'b00, carry_bits});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q         <= '0;
      end_q         <= '0;
      carry_q       <= '0;
      behind_q      <= 1'b0;
      shift_q       <= '0;
      block_words_q <= '0;
    end else if (slot_start_i) begin
      pos_q   <= '0;
      carry_q <= '0;
    end else if (block_start_i) begin
      end_q         <= block_end;
      behind_q      <= offset < 0;
      shift_q       <= offset[BIT_IDX_W-1:0];
      block_words_q <= WORDS_W'(block_end[POS_W-1:BIT_IDX_W] - pos_q[POS_W-1:BIT_IDX_W]);
    end else if (block_end_i) begin
      pos_q   <= end_q;
      carry_q <= raw_word & low_mask(end_q[BIT_IDX_W-1:0]);
    end
  end

  assign words_o     = block_words_q;
  assign word_base_o = pos_q[POS_W-1:BIT_IDX_W];
  assign partial_o   = (carry_bits != '0);

  // ==========================================================================
  // Merge read
  // ==========================================================================

  logic [     WORDS_W:0] low_index;
  logic [PAY_WORD_W-1:0] low_word;
  logic [PAY_WORD_W-1:0] high_word;
  logic [PAY_WORD_W-1:0] merged;

  // A negative offset takes the word before, which is the carry for j = 0
  assign low_index = {1'b0, read_index_i} - (WORDS_W + 1)'(behind_q);

  always_comb begin
    low_word  = '0;
    high_word = '0;
    if (!low_index[WORDS_W] && (low_index < (WORDS_W + 1)'(WORDS))) begin
      low_word = words_q[INDEX_W'(low_index)];
    end
    if ((low_index + 1'b1) < (WORDS_W + 1)'(WORDS)) begin
      high_word = words_q[INDEX_W'(low_index+1'b1)];
    end
    merged = PAY_WORD_W'({high_word, low_word} >> shift_q);
    if (read_index_i == '0) begin
      merged = (merged & ~low_mask(carry_bits)) | carry_q;
    end
    raw_word = tail_i ? carry_q : merged;
  end

  // Bits past A are written as zero
  logic [WORD_POS_W-1:0] word_abs;
  logic [WORD_POS_W-1:0] a_word;
  logic [PAY_WORD_W-1:0] a_mask;

  assign word_abs = word_base_o + WORD_POS_W'(read_index_i);
  assign a_word   = WORD_POS_W'(a_bits_i >> BIT_IDX_W);

  always_comb begin
    if (word_abs < a_word) begin
      a_mask = '1;
    end else if (word_abs == a_word) begin
      a_mask = low_mask(a_bits_i[BIT_IDX_W-1:0]);
    end else begin
      a_mask = '0;
    end
  end

  assign read_data_o = byte_order(raw_word & a_mask);

  // ==========================================================================
  // Recheck
  // ==========================================================================

  // The step has a register of its own ahead of it, off the merge path
  logic [PAY_WORD_W-1:0] crc_word_q;
  logic                  crc_fire_q;
  logic [     CRC_W-1:0] crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_fire_q <= 1'b0;
      crc_q      <= '0;
    end else begin
      crc_fire_q <= read_fire_i && !slot_start_i;
      if (slot_start_i) begin
        crc_q <= '0;
      end else if (crc_fire_q) begin
        crc_q <= crc_step(crc_q, crc_word_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire_i) begin
      crc_word_q <= raw_word;
    end
  end

  // Padding zeros past B keep a zero remainder zero
  assign crc_ok_o   = (crc_q == '0);
  assign crc_busy_o = crc_fire_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(a_fill_in_range, fill_i |-> fill_index_q < WORDS_W'(WORDS))
  `PBD_ASSERT(a_one_step, $onehot0({slot_start_i, block_start_i, block_end_i}))
  `PBD_ASSERT(a_read_in_block, (read_fire_i && !tail_i) |-> read_index_i < block_words_q)

endmodule
