// ============================================================================
// pbd_estim_seg.sv : preamble segment sums at three half-symbol offsets
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_seg
  import pbd_pkg::*;
#(
    localparam int unsigned SEG_W = 21,
    localparam int unsigned SEGS  = MAX_PREAMBLE / SEGMENT_LEN
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               clear_i,
    input pbd_pre_e           pre_i,
    input logic               uw_i,
    input logic signed [15:0] freq_i,

    input logic         sample_valid_i,
    input pbd_fsample_t sample_i,

    // Rotations of pbd_estim_solve, only while the segments are full
    input  logic               item_valid_i,
    input  logic signed [15:0] item_x_i,
    input  logic signed [15:0] item_y_i,
    input  logic        [15:0] item_angle_i,
    output logic               result_valid_o,
    output logic signed [15:0] result_x_o,
    output logic signed [15:0] result_y_o,

    // Collected samples, for the on-time pass
    output logic               store_valid_o,
    output logic        [ 8:0] store_addr_o,
    output logic signed [15:0] store_x_o,
    output logic signed [15:0] store_y_o,

    output logic                            full_o,
    output logic [2:0][SEGS-1:0][SEG_W-1:0] seg_re_o,
    output logic [2:0][SEGS-1:0][SEG_W-1:0] seg_im_o,
    output logic [4:0]                      shift_o
);

  localparam int unsigned CW = 16;
  localparam int unsigned POS_W = 9;
  localparam int unsigned ROT_ITER = 14;
  localparam int unsigned ROT_LATENCY = ROT_ITER + 2;

  // The first unique-word symbols are left out of its sums, because the data
  // symbols ahead of them leak into the outer offsets and jitter the timing
  localparam int unsigned UW_SKIP = 2;
  localparam int unsigned UW_TAIL = 2;

  typedef logic signed [SEG_W-1:0] seg_t;
  typedef logic signed [CW-1:0] word_t;

  // ==========================================================================
  // Coarse derotation of the preamble samples
  // ==========================================================================

  logic  [POS_W-1:0] pos_in_q;
  logic  [     16:0] rot_acc_q;
  logic              rot_valid;
  word_t             rot_x;
  word_t             rot_y;
  logic              in_valid_q;
  word_t             in_x_q;
  word_t             in_y_q;
  logic  [     15:0] in_angle_q;
  logic  [POS_W-1:0] last_pos;
  logic  [POS_W-1:0] read_last;
  logic              in_item_q;

  // The unique word is read as a 16-symbol preamble of its own, with two
  // more samples at its end for the window of its last on-time point
  assign last_pos  = uw_i ? POS_W'(2 * UW_LEN) : POS_W'(64 * (int'(pre_i) + 1));
  assign read_last = uw_i ? last_pos + POS_W'(UW_TAIL) : last_pos;

  // Sample n = j - 1 is turned by -pi f n; the accumulator counts f / 2 cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_in_q   <= '0;
      rot_acc_q  <= '0;
      in_valid_q <= 1'b0;
      in_item_q  <= 1'b0;
    end else if (clear_i) begin
      pos_in_q   <= '0;
      rot_acc_q  <= -17'(freq_i);
      in_valid_q <= 1'b0;
      in_item_q  <= 1'b0;
    end else begin
      in_valid_q <= sample_valid_i || item_valid_i;
      in_item_q  <= item_valid_i;
      if (sample_valid_i) begin
        pos_in_q  <= pos_in_q + POS_W'(1);
        rot_acc_q <= rot_acc_q + 17'(freq_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_i) begin
      in_x_q     <= item_x_i;
      in_y_q     <= item_y_i;
      in_angle_q <= item_angle_i;
    end else if (sample_valid_i) begin
      in_x_q     <= CW'(sample_i.i) <<< 1;
      in_y_q     <= CW'(sample_i.q) <<< 1;
      in_angle_q <= -rot_acc_q[16:1];
    end
  end

  pbd_cordic_rot #(
      .W   (CW),
      .ITER(ROT_ITER)
  ) u_rot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .x_i    (in_x_q),
      .y_i    (in_y_q),
      .angle_i(in_angle_q),
      .valid_o(rot_valid),
      .x_o    (rot_x),
      .y_o    (rot_y)
  );

  // ==========================================================================
  // Items in flight
  // ==========================================================================

  // Every entry to the CORDIC is tracked along its pipeline, whether it is a
  // rotation of the solver and whether it entered after the last clear.
  // Samples of an aborted read that leave after the clear never reach the
  // next read's sums, and solver items never reach them at all.
  logic [ROT_LATENCY-1:0] flight_valid_q;
  logic [ROT_LATENCY-1:0] flight_live_q;
  logic [ROT_LATENCY-1:0] flight_item_q;
  logic                   result_live;
  logic                   result_item;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_live_q  <= '0;
    end else begin
      flight_valid_q <= ROT_LATENCY'({flight_valid_q, in_valid_q});
      flight_live_q  <= clear_i ? '0 : ROT_LATENCY'({flight_live_q, in_valid_q});
    end
  end

  always_ff @(posedge clk_i) begin
    flight_item_q <= ROT_LATENCY'({flight_item_q, in_item_q});
  end

  assign result_live    = rot_valid && flight_live_q[ROT_LATENCY-1];
  assign result_item    = result_live && flight_item_q[ROT_LATENCY-1];

  assign result_valid_o = result_item;
  assign result_x_o     = rot_x;
  assign result_y_o     = rot_y;

  // ==========================================================================
  // Segment sums at three half-symbol offsets
  // ==========================================================================

  logic        [POS_W-1:0] pos_out_q;
  seg_t                    acc_re_q   [3];
  seg_t                    acc_im_q   [3];
  seg_t                    seg_re_q   [3] [SEGS];
  seg_t                    seg_im_q   [3] [SEGS];
  seg_t                    closed_re_q[3];
  seg_t                    closed_im_q[3];
  logic        [      2:0] closed_q;
  logic        [SEG_W-1:0] seg_or_q   [3];
  logic                    collect;
  word_t                   x_q;
  word_t                   y_q;
  logic signed [     CW:0] sum_xy_q;
  logic signed [     CW:0] diff_xy_q;

  // Sign sums of the derotated sample, so that every lane needs one adder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect <= 1'b0;
    end else begin
      collect <= result_live && !result_item && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    x_q       <= rot_x;
    y_q       <= rot_y;
    sum_xy_q  <= (CW + 1)'(rot_x) + (CW + 1)'(rot_y);
    diff_xy_q <= (CW + 1)'(rot_x) - (CW + 1)'(rot_y);
  end

  for (genvar d = 0; d < 3; d++) begin : g_offset
    // Offset d - 1: sample n = 2k + d - 1 belongs to symbol k
    logic signed [POS_W:0] n;
    logic signed [POS_W:0] twice_k;
    logic        [    6:0] k;
    logic                  hit;
    logic                  bit_i;
    logic                  bit_q;
    seg_t                  term_re;
    seg_t                  term_im;
    seg_t                  next_re;
    seg_t                  next_im;

    assign n = signed'({1'b0, pos_out_q}) - (POS_W + 1)'(1);
    assign twice_k = n - (POS_W + 1)'(d - 1);
    assign k = twice_k[7:1];
    assign hit = collect && !twice_k[0] && !twice_k[POS_W] && (twice_k < (POS_W + 1)'(last_pos))
                 && !(uw_i && k < 7'(UW_SKIP));
    assign bit_i = uw_i ? UW_BITS[{k[3:0], 1'b0}] : PREAMBLE_BITS[{k, 1'b0}];
    assign bit_q = uw_i ? UW_BITS[{k[3:0], 1'b1}] : PREAMBLE_BITS[{k, 1'b1}];

    // y * conj(p) for p = (1 - 2 bit_i) + j (1 - 2 bit_q)
    assign term_re = (bit_i ^ bit_q) ? seg_t'(diff_xy_q) : seg_t'(sum_xy_q);
    assign term_im = (bit_i ^ bit_q) ? seg_t'(sum_xy_q) : seg_t'(diff_xy_q);
    assign next_re = bit_i ? acc_re_q[d] - term_re : acc_re_q[d] + term_re;
    assign next_im = bit_q ? acc_im_q[d] + term_im : acc_im_q[d] - term_im;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        closed_q[d] <= 1'b0;
      end else begin
        closed_q[d] <= hit && (k[2:0] == 3'd7) && !clear_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (clear_i) begin
        acc_re_q[d] <= '0;
        acc_im_q[d] <= '0;
        seg_or_q[d] <= '0;
      end else begin
        if (hit) begin
          if (k[2:0] == 3'd7) begin
            acc_re_q[d]         <= '0;
            acc_im_q[d]         <= '0;
            seg_re_q[d][k[6:3]] <= next_re;
            seg_im_q[d][k[6:3]] <= next_im;
            closed_re_q[d]      <= next_re;
            closed_im_q[d]      <= next_im;
          end else begin
            acc_re_q[d] <= next_re;
            acc_im_q[d] <= next_im;
          end
        end
        if (closed_q[d]) begin
          seg_or_q[d] <= seg_or_q[d] | (closed_re_q[d][SEG_W-1] ? -closed_re_q[d] : closed_re_q[d])
                         | (closed_im_q[d][SEG_W-1] ? -closed_im_q[d] : closed_im_q[d]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      pos_out_q <= '0;
    end else if (collect) begin
      pos_out_q <= pos_out_q + POS_W'(1);
    end
  end

  assign store_valid_o = collect;
  assign store_addr_o  = pos_out_q;
  assign store_x_o     = x_q;
  assign store_y_o     = y_q;

  // Running OR of segment magnitudes sets one shift for every segment
  logic [SEG_W-1:0] seg_or;

  assign seg_or = seg_or_q[0] | seg_or_q[1] | seg_or_q[2];

  always_comb begin
    shift_o = '0;
    for (int b = 14; b < SEG_W; b++) begin
      if (seg_or[b]) begin
        shift_o = 5'(b - 13);
      end
    end
  end

  // The last segment magnitude joins the OR one cycle after it closes
  logic full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else begin
      full_q <= (pos_out_q == read_last + POS_W'(1)) && !clear_i;
    end
  end

  assign full_o = full_q;

  for (genvar d = 0; d < 3; d++) begin : g_out
    for (genvar m = 0; m < SEGS; m++) begin : g_seg
      assign seg_re_o[d][m] = seg_re_q[d][m];
      assign seg_im_o[d][m] = seg_im_q[d][m];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_KNOWN(full_known, full_o)
  `PBD_ASSERT(item_when_full, item_valid_i |-> full_q && !sample_valid_i)
  `PBD_ASSERT(flight_aligned, flight_valid_q[ROT_LATENCY-1] == rot_valid)
  `PBD_ASSERT(collect_in_read, collect |-> pos_out_q <= read_last)

endmodule
