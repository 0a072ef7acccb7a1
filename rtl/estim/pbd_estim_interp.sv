// ============================================================================
// pbd_estim_interp.sv : cubic Farrow interpolator and CORDIC derotation
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_interp
  import pbd_pkg::*;
#(
    localparam int unsigned FREQ_W = 24,
    localparam int unsigned MU_W   = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     clear_i,
    input logic        [  MU_W-1:0] mu_i,
    input logic signed [      15:0] drift_i,
    input logic signed [FREQ_W-1:0] freq_i,
    input logic signed [      15:0] phase_i,
    input logic        [NSYM_W-1:0] nsym_i,
    input logic                     ecc_i,
    input logic                     corrected_i,

    input  logic         sample_valid_i,
    output logic         sample_ready_o,
    input  pbd_fsample_t sample_i,

    input  logic        end_valid_i,
    input  pbd_reason_e end_reason_i,
    output logic        idle_o,

    output logic          sym_valid_o,
    input  logic          sym_ready_i,
    output pbd_sym_beat_t sym_o
);

  localparam int unsigned XW = FSAMP_W;
  localparam int unsigned WW = FSAMP_W + 5;
  localparam int unsigned PW = WW + MU_W + 1;
  localparam int unsigned POS_W = 21;
  localparam int unsigned SPAN_W = NSYM_W + 2 + POS_W;
  localparam int unsigned FARROW_N = 10;
  localparam int unsigned ROT_LAT = 16;
  localparam int unsigned FIFO_N = 32;
  localparam int unsigned FILL_MAX = 12;
  localparam logic signed [17:0] TWO_THIRDS = 18'sd43691;

  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [WW-1:0] w_t;

  typedef struct packed {
    logic [NSYM_W-1:0] index;
    logic              last;
    logic [MU_W-1:0]   mu;
  } meta_t;

  // ==========================================================================
  // Sample window
  // ==========================================================================

  x_t                win_i_q [4];
  x_t                win_q_q [4];
  logic [NSYM_W+1:0] count_q;
  logic [NSYM_W-1:0] index_q;
  logic [SPAN_W-1:0] pos_q;
  logic [SPAN_W-1:0] step_q;
  logic              take;
  logic              emit;

  // Symbol k takes the four samples up to the one at which it is due. Its
  // position, in samples with POS_W fraction bits, starts three samples in
  // and moves by two samples and the drift (2^-21 sample per unit) per
  // symbol. The step is summed while the interpolator is cleared.
  assign take = sample_valid_i && sample_ready_o;
  assign emit = take && (count_q == pos_q[SPAN_W-1:POS_W]) && (index_q != nsym_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      index_q <= '0;
      pos_q   <= '0;
      step_q  <= '0;
    end else if (clear_i) begin
      count_q <= '0;
      index_q <= '0;
      pos_q   <= {(NSYM_W + 2)'(3), mu_i, (POS_W - MU_W)'(0)};
      step_q  <= SPAN_W'(2 << POS_W) + SPAN_W'(drift_i);
    end else begin
      if (take) begin
        count_q <= count_q + 1'b1;
      end
      if (emit) begin
        index_q <= index_q + 1'b1;
        pos_q   <= pos_q + step_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      win_i_q[0] <= win_i_q[1];
      win_i_q[1] <= win_i_q[2];
      win_i_q[2] <= win_i_q[3];
      win_i_q[3] <= sample_i.i;
      win_q_q[0] <= win_q_q[1];
      win_q_q[1] <= win_q_q[2];
      win_q_q[2] <= win_q_q[3];
      win_q_q[3] <= sample_i.q;
    end
  end

  // ==========================================================================
  // Farrow branches and Horner evaluation
  // ==========================================================================

  logic        [FARROW_N-1:0] valid_q;
  meta_t                      meta_q  [FARROW_N+1];
  logic signed [        15:0] out_re;
  logic signed [        15:0] out_im;
  logic                       emit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      emit_q  <= 1'b0;
    end else if (clear_i) begin
      valid_q <= '0;
      emit_q  <= 1'b0;
    end else begin
      emit_q  <= emit;
      valid_q <= {valid_q[FARROW_N-2:0], emit_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      meta_q[0].index <= index_q;
      meta_q[0].last  <= (index_q == nsym_i - NSYM_W'(1));
      meta_q[0].mu    <= pos_q[POS_W-1:POS_W-MU_W];
    end
    for (int s = 1; s <= FARROW_N; s++) begin
      meta_q[s] <= meta_q[s-1];
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_comp
    x_t                    xm;
    x_t                    x0;
    x_t                    x1;
    x_t                    x2;
    w_t                    a_q;
    w_t                    b_q;
    w_t                    c_q;
    w_t                    d_q;
    w_t                    e_q;
    w_t                    a_q_d;
    w_t                    x0_q  [8];
    w_t                    b3_q;
    w_t                    c2_q;
    w_t                    d3_q;
    w_t                    w3_q;
    w_t                    w2_q  [3];
    w_t                    w1_q  [5];
    logic signed [ PW-1:0] m3_q;
    w_t                    t2_q;
    logic signed [ PW-1:0] m2_q;
    w_t                    t1_q;
    logic signed [ PW-1:0] m1_q;
    logic signed [ WW+1:0] y6_q;
    logic signed [WW+18:0] y4_q;
    logic signed [   15:0] y_q;

    assign xm = (c == 0) ? win_i_q[0] : win_q_q[0];
    assign x0 = (c == 0) ? win_i_q[1] : win_q_q[1];
    assign x1 = (c == 0) ? win_i_q[2] : win_q_q[2];
    assign x2 = (c == 0) ? win_i_q[3] : win_q_q[3];

    // Lagrange cubic scaled by 6: w3 = 6 v3, w2 = 6 v2, w1 = 6 v1
    always_ff @(posedge clk_i) begin
      a_q     <= w_t'(x2) - w_t'(xm);
      b_q     <= w_t'(x0) - w_t'(x1);
      c_q     <= w_t'(xm) + w_t'(x1);
      d_q     <= (w_t'(x1) <<< 1) - w_t'(x0);
      e_q     <= (w_t'(xm) <<< 1) + w_t'(x2);
      x0_q[0] <= w_t'(x0);

      a_q_d   <= a_q;
      b3_q    <= (b_q <<< 1) + b_q;
      c2_q    <= c_q - (x0_q[0] <<< 1);
      d3_q    <= (d_q <<< 1) + d_q;
      x0_q[1] <= (x0_q[0] <<< 2) + (x0_q[0] <<< 1);
      w1_q[0] <= e_q;

      w3_q    <= a_q_d + b3_q;
      w2_q[0] <= (c2_q <<< 1) + c2_q;
      w1_q[1] <= d3_q - w1_q[0];
      x0_q[2] <= x0_q[1];

      m3_q    <= PW'(w3_q) * PW'(signed'({1'b0, meta_q[3].mu}));
      w2_q[1] <= w2_q[0];
      w1_q[2] <= w1_q[1];
      x0_q[3] <= x0_q[2];

      t2_q    <= w_t'(m3_q >>> MU_W) + w2_q[1];
      w1_q[3] <= w1_q[2];
      x0_q[4] <= x0_q[3];

      m2_q    <= PW'(t2_q) * PW'(signed'({1'b0, meta_q[5].mu}));
      w1_q[4] <= w1_q[3];
      x0_q[5] <= x0_q[4];

      t1_q    <= w_t'(m2_q >>> MU_W) + w1_q[4];
      x0_q[6] <= x0_q[5];

      m1_q    <= PW'(t1_q) * PW'(signed'({1'b0, meta_q[7].mu}));
      x0_q[7] <= x0_q[6];

      y6_q    <= (WW + 2)'(m1_q >>> MU_W) + (WW + 2)'(x0_q[7]);

      y4_q    <= (WW + 19)'(y6_q) * (WW + 19)'(TWO_THIRDS);
    end


    // Output is 4 times the filtered sample, saturated to 16 bits
    logic signed [WW+2:0] y_scaled;
    assign y_scaled = (WW + 3)'(y4_q >>> 16);
    always_comb begin
      if (y_scaled > 32767) begin
        y_q = 16'sh7FFF;
      end else if (y_scaled < -32767) begin
        y_q = -16'sh7FFF;
      end else begin
        y_q = 16'(y_scaled);
      end
    end

    if (c == 0) begin : g_re
      assign out_re = y_q;
    end else begin : g_im
      assign out_im = y_q;
    end
  end

  // ==========================================================================
  // Derotation
  // ==========================================================================

  logic        [FREQ_W-1:0] phase_acc_q;
  logic                     rot_in_valid_q;
  logic signed [      15:0] rot_in_x_q;
  logic signed [      15:0] rot_in_y_q;
  logic        [      15:0] rot_angle_q;
  logic                     rot_valid;
  logic signed [      15:0] rot_x;
  logic signed [      15:0] rot_y;
  meta_t                    rot_meta_q    [ROT_LAT+1];
  logic                     farrow_valid;

  assign farrow_valid = valid_q[FARROW_N-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_acc_q <= '0;
    end else if (clear_i) begin
      phase_acc_q <= {phase_i, 8'h00};
    end else if (farrow_valid) begin
      phase_acc_q <= phase_acc_q + FREQ_W'(freq_i);
    end
  end

  // The saturated sample and the negated phase are registered, because the
  // first CORDIC stage already holds the gain multiply.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_in_valid_q <= 1'b0;
    end else begin
      rot_in_valid_q <= farrow_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (farrow_valid) begin
      rot_in_x_q  <= out_re;
      rot_in_y_q  <= out_im;
      rot_angle_q <= -phase_acc_q[FREQ_W-1:FREQ_W-16];
    end
  end

  pbd_cordic_rot #(
      .W   (16),
      .ITER(14)
  ) u_rot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rot_in_valid_q),
      .x_i    (rot_in_x_q),
      .y_i    (rot_in_y_q),
      .angle_i(rot_angle_q),
      .valid_o(rot_valid),
      .x_o    (rot_x),
      .y_o    (rot_y)
  );

  always_ff @(posedge clk_i) begin
    rot_meta_q[0] <= meta_q[FARROW_N];
    for (int s = 1; s <= ROT_LAT; s++) begin
      rot_meta_q[s] <= rot_meta_q[s-1];
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  logic                                 push;
  pbd_sym_beat_t                        push_beat;
  logic                                 fifo_ready;
  logic          [$clog2(FIFO_N+1)-1:0] fifo_count;

  always_comb begin
    push_beat = '0;
    push      = rot_valid || end_valid_i;
    if (rot_valid) begin
      push_beat.symbol.i = rot_x;
      push_beat.symbol.q = rot_y;
      push_beat.index    = rot_meta_q[ROT_LAT].index;
      push_beat.last     = rot_meta_q[ROT_LAT].last;
    end else begin
      push_beat.last       = 1'b1;
      push_beat.fin.drop   = 1'b1;
      push_beat.fin.reason = end_reason_i;
    end
    push_beat.fin.ecc_uncorrectable = push_beat.last && ecc_i;
    push_beat.fin.ecc_corrected     = push_beat.last && corrected_i;
  end

  pbd_fifo #(
      .T    (pbd_sym_beat_t),
      .DEPTH(FIFO_N)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_beat),
      .out_valid_o(sym_valid_o),
      .out_ready_i(sym_ready_i),
      .out_data_o (sym_o),
      .count_o    (fifo_count)
  );

  logic [ROT_LAT-1:0] rot_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_pending_q <= '0;
    end else begin
      rot_pending_q <= {rot_pending_q[ROT_LAT-2:0], rot_in_valid_q};
    end
  end

  // Samples in flight hold at most 14 symbols, so 12 queued leaves room
  assign sample_ready_o = (fifo_count < ($clog2(FIFO_N + 1))'(FILL_MAX));
  assign idle_o         = !emit && !emit_q && !(|valid_q) && !rot_in_valid_q && !(|rot_pending_q) &&
                          !rot_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(queue_room, push |-> fifo_ready)
  `PBD_ASSERT(no_symbol_passed, take && index_q != nsym_i |-> count_q <= pos_q[SPAN_W-1:POS_W])
  `PBD_ASSERT(no_end_clash, !(rot_valid && end_valid_i))
  `PBD_ASSERT_HANDSHAKE(sym_hold, sym_valid_o, sym_ready_i, sym_o)

endmodule
