// ============================================================================
// pbd_rrec_cursor.sv : one interleaver-row write cursor
// ============================================================================

`include "pbd_assert.svh"

module pbd_rrec_cursor
  import pbd_pkg::*;
#(
    localparam int unsigned LANE_W = $clog2(LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Code geometry, stable while the slot runs
    input logic [  ZC_W-1:0] zc_i,
    input logic [ ROW_W-1:0] filler_row_i,
    input logic [LANE_W-1:0] filler_lane_i,
    input logic [ ROW_W-1:0] resume_row_i,
    input logic [ ROW_W-1:0] last_row_i,

    input logic              kill_i,
    input logic              load_i,
    input logic [ ROW_W-1:0] load_row_i,
    input logic [LANE_W-1:0] load_lane_i,

    // One channel LLR per step
    input  logic             step_i,
    input  logic [LLR_W-1:0] llr_i,
    input  logic             close_i,
    output logic             seg_end_o,
    output logic             open_o,

    // Completed row segment
    output logic                        hold_valid_o,
    input  logic                        hold_take_i,
    output logic [ROW_W-1:0]            hold_row_o,
    output logic [LANES-1:0][LLR_W-1:0] hold_seg_o
);

  localparam logic [ROW_W-1:0] FIRST_ROW = ROW_W'(2);

  // A step from this position closes a segment at the end of the row or
  // where the filler bits start
  function automatic logic ends_segment(
      input logic [ROW_W-1:0] row, input logic [LANE_W-1:0] lane, input logic [ZC_W-1:0] zc,
      input logic [ROW_W-1:0] filler_row, input logic [LANE_W-1:0] filler_lane);
    logic [  ZC_W-1:0] lane_inc;
    logic              last_lane;
    logic [ ROW_W-1:0] next_row;
    logic [LANE_W-1:0] next_lane;
    lane_inc  = ZC_W'(lane) + 1'b1;
    last_lane = (lane_inc == zc);
    next_row  = last_lane ? row + 1'b1 : row;
    next_lane = last_lane ? '0 : lane_inc[LANE_W-1:0];
    return last_lane || ((next_row == filler_row) && (next_lane == filler_lane));
  endfunction

  // ==========================================================================
  // Position step
  // ==========================================================================

  logic [ ROW_W-1:0] row_q;
  logic [LANE_W-1:0] lane_q;
  logic [  ZC_W-1:0] lane_inc;
  logic              row_end;
  logic [ ROW_W-1:0] row_step;
  logic [LANE_W-1:0] lane_step;
  logic              filler_jump;
  logic              wrap;
  logic [ ROW_W-1:0] row_next;
  logic [LANE_W-1:0] lane_next;

  assign lane_inc    = ZC_W'(lane_q) + 1'b1;
  assign row_end     = (lane_inc == zc_i);
  assign row_step    = row_end ? row_q + 1'b1 : row_q;
  assign lane_step   = row_end ? '0 : lane_inc[LANE_W-1:0];

  // Position K' starts the filler bits, which run to the end of row K / Zc - 1
  assign filler_jump = (row_step == filler_row_i) && (lane_step == filler_lane_i);
  assign wrap        = row_step > last_row_i;

  always_comb begin
    row_next  = row_step;
    lane_next = lane_step;
    if (filler_jump) begin
      row_next  = resume_row_i;
      lane_next = '0;
    end else if (wrap) begin
      row_next  = FIRST_ROW;
      lane_next = '0;
    end
  end

  // The segment end of the current position is kept in a register, so the
  // unit reads it straight from a flop. The geometry inputs are stable from
  // the load to the last step of a block.
  logic seg_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_end_q <= 1'b0;
    end else if (load_i) begin
      seg_end_q <= ends_segment(load_row_i, load_lane_i, zc_i, filler_row_i, filler_lane_i);
    end else if (step_i && !kill_i) begin
      seg_end_q <= ends_segment(row_next, lane_next, zc_i, filler_row_i, filler_lane_i);
    end
  end

  assign seg_end_o = seg_end_q;

  // ==========================================================================
  // Segment assembly and hold
  // ==========================================================================

  logic [LANES-1:0][LLR_W-1:0] seg_q;
  logic [LANES-1:0][LLR_W-1:0] seg_written;
  logic                        open_q;
  logic                        hold_valid_q;
  logic [ROW_W-1:0]            hold_row_q;
  logic [LANES-1:0][LLR_W-1:0] hold_seg_q;
  logic                        hold_free;
  logic                        move_step;
  logic                        move_close;

  always_comb begin
    seg_written         = seg_q;
    seg_written[lane_q] = llr_i;
  end

  assign hold_free  = !hold_valid_q || hold_take_i;
  assign move_step  = step_i && seg_end_o;
  assign move_close = close_i && !step_i && open_q && hold_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q        <= FIRST_ROW;
      lane_q       <= '0;
      seg_q        <= '0;
      open_q       <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_row_q   <= '0;
    end else if (kill_i || load_i) begin
      seg_q        <= '0;
      open_q       <= 1'b0;
      hold_valid_q <= 1'b0;
      if (load_i) begin
        row_q  <= load_row_i;
        lane_q <= load_lane_i;
      end
    end else begin
      if (hold_take_i) begin
        hold_valid_q <= 1'b0;
      end

      if (step_i) begin
        row_q  <= row_next;
        lane_q <= lane_next;
        if (seg_end_o) begin
          seg_q  <= '0;
          open_q <= 1'b0;
        end else begin
          seg_q  <= seg_written;
          open_q <= 1'b1;
        end
      end else if (move_close) begin
        seg_q  <= '0;
        open_q <= 1'b0;
      end

      if (move_step || move_close) begin
        hold_valid_q <= 1'b1;
        hold_row_q   <= row_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_step) begin
      hold_seg_q <= seg_written;
    end else if (move_close) begin
      hold_seg_q <= seg_q;
    end
  end

  assign open_o       = open_q;
  assign hold_valid_o = hold_valid_q;
  assign hold_row_o   = hold_row_q;
  assign hold_seg_o   = hold_seg_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(segment_end_current, step_i |-> (seg_end_q == (row_end || filler_jump)))
  `PBD_ASSERT(step_into_free_hold, (step_i && seg_end_o && !kill_i && !load_i) |-> hold_free)
  `PBD_ASSERT(lane_inside_lifting, step_i |-> (ZC_W'(lane_q) < zc_i))
  `PBD_ASSERT(row_inside_graph, (row_q >= FIRST_ROW) && (row_q <= ROW_W'(LLR_ROWS - 1)))
  `PBD_ASSERT_KNOWN(hold_valid_known, hold_valid_o)

endmodule
