// ============================================================================
// pbd_out_stage.sv : payload staging and CRC24A recheck
// ============================================================================

`include "pbd_assert.svh"

module pbd_out_stage
  import pbd_pkg::*;
#(
    parameter int unsigned WORDS   = MAX_KPRIME / PAY_WORD_W,
    parameter int unsigned WORDS_W = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill from the decoder, one word per beat
    input logic                  clear_i,
    input logic                  fill_i,
    input logic [PAY_WORD_W-1:0] fill_data_i,

    // Read port shared by the write path and the CRC tail
    input  logic [   WORDS_W-1:0] read_index_i,
    input  logic                  read_fire_i,
    input  logic [       A_W-1:0] a_bits_i,
    input  logic [       K_W-1:0] kprime_i,
    output logic [PAY_WORD_W-1:0] read_data_o,

    output logic crc_ok_o
);

  localparam int unsigned BIT_IDX_W = $clog2(PAY_WORD_W);
  localparam int unsigned INDEX_W = $clog2(WORDS);

  logic [PAY_WORD_W-1:0] words_q      [WORDS];
  logic [   WORDS_W-1:0] fill_index_q;
  logic [     CRC_W-1:0] crc_q;

  // ==========================================================================
  // Bit order
  // ==========================================================================

  // Serial bit t of a word sits in byte t/8 at bit 7 - t mod 8
  function automatic logic [PAY_WORD_W-1:0] head_mask(input logic [BIT_IDX_W:0] count);
    logic [PAY_WORD_W-1:0] mask;
    mask = '0;
    for (int unsigned t = 0; t < PAY_WORD_W; t++) begin
      if ((BIT_IDX_W + 1)'(t) < count) begin
        mask[8*(t/8)+7-(t%8)] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [CRC_W-1:0] crc_word(input logic [CRC_W-1:0] crc_in,
                                                input logic [PAY_WORD_W-1:0] word);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = crc_in;
    for (int unsigned t = 0; t < PAY_WORD_W; t++) begin
      feedback = crc[CRC_W-1] ^ word[8*(t/8)+7-(t%8)];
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
      column = crc_word(unit[STEP_IN_W-1:PAY_WORD_W], unit[PAY_WORD_W-1:0]);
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

  // Valid bits in a word: 64 below the last word, the remainder in it
  function automatic logic [BIT_IDX_W:0] valid_bits(input logic [WORDS_W-1:0] index,
                                                    input logic [K_W-1:0] length);
    logic [K_W-1:0] last_word;
    last_word = (length - 1'b1) >> BIT_IDX_W;
    if (K_W'(index) < last_word) begin
      return (BIT_IDX_W + 1)'(PAY_WORD_W);
    end else if (K_W'(index) == last_word) begin
      return (BIT_IDX_W + 1)'(length - K_W'({last_word, BIT_IDX_W'(0)}));
    end
    return '0;
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_index_q <= '0;
    end else if (clear_i) begin
      fill_index_q <= '0;
    end else if (fill_i) begin
      fill_index_q <= fill_index_q + 1'b1;
    end
  end

  // Payload words carry no reset, like the RAM they stand in for
  always_ff @(posedge clk_i) begin
    if (fill_i && !clear_i) begin
      words_q[INDEX_W'(fill_index_q)] <= fill_data_i;
    end
  end

  // ==========================================================================
  // Read and recheck
  // ==========================================================================

  logic [PAY_WORD_W-1:0] raw_word;

  assign raw_word    = words_q[INDEX_W'(read_index_i)];
  assign read_data_o = raw_word & head_mask(valid_bits(read_index_i, K_W'(a_bits_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
    end else if (clear_i) begin
      crc_q <= '0;
    end else if (read_fire_i) begin
      crc_q <= crc_step(crc_q, raw_word & head_mask(valid_bits(read_index_i, kprime_i)));
    end
  end

  // Padding zeros past K' keep a zero remainder zero
  assign crc_ok_o = (crc_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(a_fill_in_range, fill_i |-> fill_index_q < WORDS_W'(WORDS))
  `PBD_ASSERT(a_read_in_range, read_fire_i |-> read_index_i < WORDS_W'(WORDS))

endmodule
