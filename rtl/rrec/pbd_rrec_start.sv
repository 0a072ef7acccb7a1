// ============================================================================
// pbd_rrec_start.sv : cursor start positions by shift and subtract
// ============================================================================

`include "pbd_assert.svh"

module pbd_rrec_start
  import pbd_pkg::*;
#(
    parameter  int unsigned CURSORS = 4,
    localparam int unsigned LANE_W  = $clog2(LANES),
    localparam int unsigned INDEX_W = $clog2(CURSORS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              start_i,
    input logic              kill_i,
    input logic [       2:0] cursors_i,
    input logic [NSYM_W-1:0] stride_i,
    input logic [ NCB_W-1:0] span_i,
    input logic [ NCB_W-1:0] filler_start_i,
    input logic [   K_W-1:0] filler_i,
    input logic [  ZC_W-1:0] zc_i,

    output logic                           done_o,
    output logic [CURSORS-1:0][ ROW_W-1:0] row_o,
    output logic [CURSORS-1:0][LANE_W-1:0] lane_o
);

  // Offset plus stride stays below 2^15, and the quotient by the span below
  // 2^14 for any span of one or more.
  localparam int unsigned OFFSET_W = NCB_W + 1;
  localparam int unsigned REDUCE_STEPS = NSYM_W + 1;
  localparam int unsigned DIVISOR_W = NCB_W + REDUCE_STEPS - 1;
  localparam int unsigned DIV_STEPS = ROW_W;
  localparam int unsigned ZDIV_W = ZC_W + DIV_STEPS - 1;
  localparam int unsigned COUNT_W = $clog2(REDUCE_STEPS);

  localparam logic [ROW_W-1:0] FIRST_ROW = ROW_W'(2);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REDUCE,
    ST_PLACE,
    ST_DIVIDE,
    ST_DONE
  } state_e;

  state_e                             state_q;
  logic   [  INDEX_W-1:0]             cursor_q;
  logic   [ OFFSET_W-1:0]             value_q;
  logic   [DIVISOR_W-1:0]             divisor_q;
  logic   [  COUNT_W-1:0]             count_q;
  logic   [    NCB_W-1:0]             rem_q;
  logic   [   ZDIV_W-1:0]             zdiv_q;
  logic   [DIV_STEPS-2:0]             quot_q;
  logic   [  CURSORS-1:0][ ROW_W-1:0] row_q;
  logic   [  CURSORS-1:0][LANE_W-1:0] lane_q;

  // ==========================================================================
  // Step arithmetic
  // ==========================================================================

  logic                               span_fits;
  logic                               zc_fits;
  logic   [    NCB_W-1:0]             rem_next;
  logic   [DIV_STEPS-1:0]             quot_next;
  logic   [    NCB_W-1:0]             position;
  logic                               last_cursor;

  assign span_fits = (divisor_q[DIVISOR_W-1:OFFSET_W] == '0)
                   && (divisor_q[OFFSET_W-1:0] <= value_q);
  assign zc_fits = (NCB_W'(zdiv_q) <= rem_q);
  assign rem_next = zc_fits ? rem_q - NCB_W'(zdiv_q) : rem_q;
  assign quot_next = {quot_q, zc_fits};

  // Offsets past the first filler bit skip the filler run
  assign position = (value_q[NCB_W-1:0] >= filler_start_i)
                  ? value_q[NCB_W-1:0] + NCB_W'(filler_i)
                  : value_q[NCB_W-1:0];

  assign last_cursor = (32'(cursor_q) + 1 >= 32'(cursors_i));

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      cursor_q  <= '0;
      value_q   <= '0;
      divisor_q <= '0;
      count_q   <= '0;
      rem_q     <= '0;
      zdiv_q    <= '0;
      quot_q    <= '0;
      row_q     <= {CURSORS{FIRST_ROW}};
      lane_q    <= '0;
    end else if (kill_i) begin
      state_q <= ST_IDLE;
    end else if (start_i) begin
      cursor_q  <= INDEX_W'(1);
      value_q   <= OFFSET_W'(stride_i);
      divisor_q <= {span_i, (REDUCE_STEPS - 1)'(0)};
      count_q   <= COUNT_W'(REDUCE_STEPS - 1);
      row_q     <= {CURSORS{FIRST_ROW}};
      lane_q    <= '0;
      state_q   <= (cursors_i > 3'd1) ? ST_REDUCE : ST_DONE;
    end else begin
      unique case (state_q)
        ST_REDUCE: begin
          if (span_fits) begin
            value_q <= value_q - divisor_q[OFFSET_W-1:0];
          end
          divisor_q <= divisor_q >> 1;
          count_q   <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= ST_PLACE;
          end
        end

        ST_PLACE: begin
          rem_q   <= position;
          zdiv_q  <= {zc_i, (DIV_STEPS - 1)'(0)};
          quot_q  <= '0;
          count_q <= COUNT_W'(DIV_STEPS - 1);
          state_q <= ST_DIVIDE;
        end

        ST_DIVIDE: begin
          rem_q   <= rem_next;
          quot_q  <= quot_next[DIV_STEPS-2:0];
          zdiv_q  <= zdiv_q >> 1;
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            row_q[cursor_q]  <= FIRST_ROW + quot_next;
            lane_q[cursor_q] <= rem_next[LANE_W-1:0];
            if (last_cursor) begin
              state_q <= ST_DONE;
            end else begin
              cursor_q  <= cursor_q + 1'b1;
              value_q   <= value_q + OFFSET_W'(stride_i);
              divisor_q <= {span_i, (REDUCE_STEPS - 1)'(0)};
              count_q   <= COUNT_W'(REDUCE_STEPS - 1);
              state_q   <= ST_REDUCE;
            end
          end
        end

        default: ;
      endcase
    end
  end

  assign done_o = (state_q == ST_DONE);
  assign row_o  = row_q;
  assign lane_o = lane_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(offset_reduced, (state_q == ST_PLACE) |-> (value_q < OFFSET_W'(span_i)))
  `PBD_ASSERT(lane_reduced,
              ((state_q == ST_DIVIDE) && (count_q == '0)) |-> (rem_next < NCB_W'(zc_i)))
  `PBD_ASSERT(span_nonzero, start_i |-> (span_i != '0))
  `PBD_ASSERT(
      row_inside_buffer,
      ((state_q == ST_DIVIDE) && (count_q == '0)) |-> (32'(FIRST_ROW) + 32'(quot_next) < LLR_ROWS))

endmodule
