// ============================================================================
// pbd_estim_rot.sv : segment rotation into correlations and phase sums
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_rot
  import pbd_pkg::*;
#(
    localparam int unsigned SEG_W      = 21,
    localparam int unsigned SEGS       = MAX_PREAMBLE / SEGMENT_LEN,
    localparam int unsigned CW         = 16,
    localparam int unsigned CORR_W     = 21,
    localparam int unsigned FREQ_W     = 24,
    localparam int unsigned BLOCK_W    = 24,
    localparam int unsigned PHASE_LEAD = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     clear_i,
    input logic                     start_i,
    input logic                     second_i,
    input logic                     gate_i,
    input logic signed [FREQ_W-1:0] freq_i,
    input logic        [       3:0] segs_i,

    input logic        [     2:0][   SEGS-1:0][SEG_W-1:0] seg_re_i,
    input logic        [     2:0][   SEGS-1:0][SEG_W-1:0] seg_im_i,
    input logic        [     4:0]                         shift_i,
    input logic signed [  CW-1:0]                         si_re_i      [SEGS],
    input logic signed [  CW-1:0]                         si_im_i      [SEGS],
    input logic        [SEGS-1:0][BLOCK_W-1:0]            block_re_i,
    input logic        [SEGS-1:0][BLOCK_W-1:0]            block_im_i,
    input logic        [     4:0]                         block_shift_i,

    output logic                 item_valid_o,
    output logic signed [CW-1:0] item_x_o,
    output logic signed [CW-1:0] item_y_o,
    output logic        [  15:0] item_angle_o,
    input  logic                 result_valid_i,
    input  logic signed [CW-1:0] result_x_i,
    input  logic signed [CW-1:0] result_y_i,

    output logic                     done_o,
    output logic signed [CORR_W-1:0] corr_re_o[3],
    output logic signed [CORR_W-1:0] corr_im_o[3],
    output logic signed [CORR_W-1:0] sum_re_o,
    output logic signed [CORR_W-1:0] sum_im_o
);

  typedef logic signed [CW-1:0] word_t;
  typedef logic signed [CORR_W-1:0] corr_t;

  function automatic word_t seg_word(input logic [SEG_W-1:0] value, input logic [4:0] shift);
    return word_t'($signed(value) >>> shift);
  endfunction

  function automatic word_t block_word(input logic [BLOCK_W-1:0] value, input logic [4:0] shift);
    return word_t'($signed(value) >>> shift);
  endfunction

  // ==========================================================================
  // Phase steps
  // ==========================================================================

  // Segment m is turned back by df (8 m + 3.5) symbols of phase
  logic signed [31:0] phase_step;
  logic signed [31:0] phase_half_q;
  logic signed [31:0] phase_first_q;

  assign phase_step = 32'(freq_i) <<< 3;

  // 3.5 df in two registered adds, so the walk starts PHASE_LEAD cycles late
  always_ff @(posedge clk_i) begin
    phase_half_q  <= 32'(freq_i) + (32'(freq_i) >>> 1);
    phase_first_q <= (32'(freq_i) <<< 1) + phase_half_q;
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  // The on-time segments at the three offsets give three correlations, the
  // interpolated segments one sum for the phase, and the blocks of the
  // on-time pass one sum for the postamble gate. One item a cycle goes to the
  // pipelined CORDIC of pbd_estim_seg, and results keep order.
  logic                         rot_run_q;
  logic                         second_q;
  logic                         gate_q;
  logic                         one_sum;
  logic        [PHASE_LEAD-1:0] lead_q;
  logic                         load_q;
  logic                         issue_q;
  logic        [           1:0] rot_d_q;
  logic        [           3:0] rot_m_q;
  logic        [           1:0] rot_last_d;
  logic signed [          31:0] rot_phase_q;
  word_t                        rot_x_q;
  word_t                        rot_y_q;
  logic        [          15:0] rot_angle_q;
  logic        [           1:0] res_d_q;
  logic        [           3:0] res_m_q;
  logic                         item_done;
  logic                         item_last;

  assign one_sum    = second_q || gate_q;
  assign rot_last_d = one_sum ? 2'd0 : 2'd2;
  assign item_done  = rot_run_q && result_valid_i;
  assign item_last  = res_m_q == segs_i && res_d_q == rot_last_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_run_q <= 1'b0;
      second_q  <= 1'b0;
      gate_q    <= 1'b0;
      load_q    <= 1'b0;
      lead_q    <= '0;
      issue_q   <= 1'b0;
    end else if (clear_i) begin
      rot_run_q <= 1'b0;
      second_q  <= 1'b0;
      gate_q    <= 1'b0;
      load_q    <= 1'b0;
      lead_q    <= '0;
      issue_q   <= 1'b0;
    end else begin
      lead_q  <= PHASE_LEAD'({lead_q, start_i});
      issue_q <= load_q;
      if (lead_q[PHASE_LEAD-1]) begin
        load_q <= 1'b1;
      end else if (load_q && rot_m_q == segs_i && rot_d_q == rot_last_d) begin
        load_q <= 1'b0;
      end
      if (start_i) begin
        rot_run_q <= 1'b1;
        second_q  <= second_i;
        gate_q    <= gate_i;
      end else if (item_done && item_last) begin
        rot_run_q <= 1'b0;
      end
    end
  end

  // Each offset restarts from phase_first_q, so the frequency must hold from
  // the start to the last item
  always_ff @(posedge clk_i) begin
    if (lead_q[PHASE_LEAD-1]) begin
      rot_d_q     <= '0;
      rot_m_q     <= '0;
      rot_phase_q <= phase_first_q;
    end else if (load_q) begin
      if (rot_m_q == segs_i) begin
        rot_m_q     <= '0;
        rot_d_q     <= rot_d_q + 2'd1;
        rot_phase_q <= phase_first_q;
      end else begin
        rot_m_q     <= rot_m_q + 4'd1;
        rot_phase_q <= rot_phase_q + phase_step;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gate_q) begin
      rot_x_q <= block_word(block_re_i[rot_m_q], block_shift_i);
      rot_y_q <= block_word(block_im_i[rot_m_q], block_shift_i);
    end else if (second_q) begin
      rot_x_q <= si_re_i[rot_m_q];
      rot_y_q <= si_im_i[rot_m_q];
    end else begin
      rot_x_q <= seg_word(seg_re_i[rot_d_q][rot_m_q], shift_i);
      rot_y_q <= seg_word(seg_im_i[rot_d_q][rot_m_q], shift_i);
    end
    rot_angle_q <= -rot_phase_q[23:8];
  end

  assign item_valid_o = issue_q;
  assign item_x_o     = rot_x_q;
  assign item_y_o     = rot_y_q;
  assign item_angle_o = rot_angle_q;

  // Results in walk order
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      res_d_q <= '0;
      res_m_q <= '0;
    end else if (item_done) begin
      if (res_m_q == segs_i) begin
        res_m_q <= '0;
        res_d_q <= res_d_q + 2'd1;
      end else begin
        res_m_q <= res_m_q + 4'd1;
      end
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================

  corr_t corr_re_q[3];
  corr_t corr_im_q[3];
  corr_t sum_re_q;
  corr_t sum_im_q;

  always_ff @(posedge clk_i) begin
    if (clear_i || start_i) begin
      for (int d = 0; d < 3; d++) begin
        if (clear_i || !(second_i || gate_i)) begin
          corr_re_q[d] <= '0;
          corr_im_q[d] <= '0;
        end
      end
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (item_done) begin
      if (one_sum) begin
        sum_re_q <= sum_re_q + CORR_W'(result_x_i);
        sum_im_q <= sum_im_q + CORR_W'(result_y_i);
      end else begin
        corr_re_q[res_d_q] <= corr_re_q[res_d_q] + CORR_W'(result_x_i);
        corr_im_q[res_d_q] <= corr_im_q[res_d_q] + CORR_W'(result_y_i);
      end
    end
  end

  assign done_o    = item_done && item_last;
  assign corr_re_o = corr_re_q;
  assign corr_im_o = corr_im_q;
  assign sum_re_o  = sum_re_q;
  assign sum_im_o  = sum_im_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> !rot_run_q)
  `PBD_ASSERT(issue_when_running, issue_q |-> rot_run_q)
  `PBD_ASSERT(one_mode, start_i |-> !(second_i && gate_i))
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
