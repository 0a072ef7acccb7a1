// ============================================================================
// pbd_out_writer.sv : AXI4 write bursts with four outstanding
// ============================================================================

`include "pbd_assert.svh"

module pbd_out_writer
  import pbd_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 4,
    parameter int unsigned WORDS_W         = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // One job: a run of words at an address
    input  logic                  start_i,
    input  logic [AXI_ADDR_W-1:0] addr_i,
    input  logic [   WORDS_W-1:0] words_i,
    output logic                  busy_o,
    output logic                  error_o,

    // Word source, indexed within the job
    output logic [   WORDS_W-1:0] word_index_o,
    output logic                  word_fire_o,
    input  logic [AXI_DATA_W-1:0] word_data_i,

    output logic       aw_valid_o,
    input  logic       aw_ready_i,
    output pbd_axi_a_t aw_o,
    output logic       w_valid_o,
    input  logic       w_ready_i,
    output pbd_axi_w_t w_o,
    input  logic       b_valid_i,
    output logic       b_ready_o,
    input  pbd_axi_b_t b_i,

    output logic b_error_o
);

  localparam int unsigned BEATS_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned OUT_W = $clog2(MAX_OUTSTANDING + 1);

  // ==========================================================================
  // Address channel
  // ==========================================================================

  // A burst never crosses a 128-byte block, which keeps it inside 4 KB
  typedef enum logic [1:0] {
    AW_IDLE,
    AW_SIZE,
    AW_ISSUE
  } aw_state_e;

  aw_state_e                   aw_state_q;
  aw_state_e                   aw_state_d;
  logic       [AXI_ADDR_W-1:0] aw_addr_q;
  logic       [   WORDS_W-1:0] aw_left_q;
  logic       [   BEATS_W-1:0] aw_beats_q;
  logic       [           7:0] aw_len_q;
  logic                        aw_valid_q;
  logic       [     OUT_W-1:0] outstanding_q;
  logic       [     OUT_W-1:0] outstanding_d;
  logic                        b_ready_q;
  logic                        error_q;

  logic       [   BEATS_W-1:0] block_beats;
  logic       [   BEATS_W-1:0] size_beats;
  logic                        len_push;
  logic                        len_ready;
  logic                        len_valid;
  logic       [   BEATS_W-1:0] len_head;
  logic                        aw_fire;
  logic                        b_fire;
  logic                        w_fire;
  pbd_axi_w_t                  w_beat;

  assign block_beats = BEATS_W'(AXI_MAX_BEATS) - BEATS_W'(aw_addr_q[6:3]);
  assign size_beats  = (WORDS_W'(block_beats) < aw_left_q) ? block_beats : BEATS_W'(aw_left_q);
  assign aw_fire     = aw_valid_o && aw_ready_i;
  assign b_fire      = b_valid_i && b_ready_o;
  assign len_push    = aw_fire;

  always_comb begin
    aw_state_d = aw_state_q;
    unique case (aw_state_q)
      AW_IDLE: begin
        if (start_i && words_i != '0) begin
          aw_state_d = AW_SIZE;
        end
      end
      AW_SIZE: aw_state_d = AW_ISSUE;
      AW_ISSUE: begin
        if (aw_fire) begin
          aw_state_d = (aw_left_q == WORDS_W'(aw_beats_q)) ? AW_IDLE : AW_SIZE;
        end
      end
      default: aw_state_d = AW_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_state_q <= AW_IDLE;
      aw_addr_q  <= '0;
      aw_left_q  <= '0;
      aw_beats_q <= '0;
      aw_len_q   <= '0;
    end else begin
      aw_state_q <= aw_state_d;
      unique case (aw_state_q)
        AW_IDLE: begin
          if (start_i) begin
            aw_addr_q <= addr_i;
            aw_left_q <= words_i;
          end
        end

        AW_SIZE: begin
          aw_beats_q <= size_beats;
          aw_len_q   <= 8'(size_beats - 1'b1);
        end

        AW_ISSUE: begin
          if (aw_fire) begin
            aw_addr_q <= aw_addr_q + AXI_ADDR_W'({aw_beats_q, 3'b000});
            aw_left_q <= aw_left_q - WORDS_W'(aw_beats_q);
          end
        end

        default: ;
      endcase
    end
  end

  // The valid is set from the next state and the next count, so that the
  // port is a flip-flop. The length FIFO never holds more entries than there
  // are bursts outstanding, so its ready needs no term of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else begin
      aw_valid_q <= (aw_state_d == AW_ISSUE) && (outstanding_d < OUT_W'(MAX_OUTSTANDING));
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o.id    = AXI_ID_OUT;
  assign aw_o.addr  = aw_addr_q;
  assign aw_o.len   = aw_len_q;

  // ==========================================================================
  // Data channel
  // ==========================================================================

  pbd_fifo #(
      .T    (logic [BEATS_W-1:0]),
      .DEPTH(MAX_OUTSTANDING)
  ) u_lengths (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (len_push),
      .in_ready_o (len_ready),
      .in_data_i  (aw_beats_q),
      .out_valid_o(len_valid),
      .out_ready_i(w_fire && w_beat.last),
      .out_data_o (len_head),
      // The occupancy is not needed, ready already bounds it
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  logic [BEATS_W-1:0] w_beat_q;
  logic [WORDS_W-1:0] word_index_q;
  logic               w_queue_ready;
  logic               w_queue_valid;

  assign w_fire      = len_valid && w_queue_ready;
  assign w_beat.data = word_data_i;
  assign w_beat.strb = '1;
  assign w_beat.last = (w_beat_q == len_head - 1'b1);

  // Beats pass through a two-word queue so that the staging read and its mask
  // end at a register and not at the W port
  pbd_slice #(
      .T(pbd_axi_w_t)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (len_valid),
      .in_ready_o (w_queue_ready),
      .in_data_i  (w_beat),
      .out_valid_o(w_queue_valid),
      .out_ready_i(w_ready_i),
      .out_data_o (w_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_valid_o = w_queue_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q     <= '0;
      word_index_q <= '0;
    end else begin
      if (start_i) begin
        word_index_q <= '0;
      end else if (w_fire) begin
        word_index_q <= word_index_q + 1'b1;
      end
      if (w_fire) begin
        w_beat_q <= w_beat.last ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  assign word_index_o = word_index_q;
  assign word_fire_o  = w_fire;

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Held low in reset, as every output of the instance, then always ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign b_ready_o = b_ready_q;
  assign b_error_o = b_fire && (b_i.resp != AXI_RESP_OKAY) && (b_i.resp != AXI_RESP_EXOKAY);

  always_comb begin
    outstanding_d = outstanding_q;
    if (aw_fire && !b_fire) begin
      outstanding_d = outstanding_q + 1'b1;
    end else if (b_fire && !aw_fire) begin
      outstanding_d = outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      error_q       <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      if (start_i) begin
        error_q <= 1'b0;
      end else if (b_error_o) begin
        error_q <= 1'b1;
      end
    end
  end

  assign busy_o  = (aw_state_q != AW_IDLE) || (outstanding_q != '0) || len_valid || w_queue_valid;
  assign error_o = error_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_HANDSHAKE(a_aw_handshake, aw_valid_o, aw_ready_i, aw_o)
  `PBD_ASSERT_HANDSHAKE(a_w_handshake, w_valid_o, w_ready_i, w_o)
  `PBD_ASSERT(a_start_when_idle, start_i |-> !busy_o)
  `PBD_ASSERT(a_b_expected, b_valid_i |-> outstanding_q != '0)
  `PBD_ASSERT(a_b_id, b_valid_i |-> b_i.id == AXI_ID_OUT)
  `PBD_ASSERT(a_aw_in_block, aw_valid_o |-> (8'(aw_o.addr[6:3]) + aw_o.len) < 8'd16)
  `PBD_ASSERT(a_outstanding_limit, outstanding_q <= OUT_W'(MAX_OUTSTANDING))
  `PBD_ASSERT(a_aw_valid_state,
              aw_valid_o == ((aw_state_q == AW_ISSUE) && (outstanding_q < OUT_W'(MAX_OUTSTANDING))))
  `PBD_ASSERT(a_aw_length_room, aw_valid_o |-> len_ready)
  `PBD_ASSERT(a_aw_len, aw_valid_o |-> aw_o.len == 8'(aw_beats_q - 1'b1))

endmodule
