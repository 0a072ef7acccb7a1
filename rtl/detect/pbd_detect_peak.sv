// ============================================================================
// pbd_detect_peak.sv : normalized metric, peak search and decision
// ============================================================================

`include "pbd_assert.svh"

module pbd_detect_peak
  import pbd_pkg::*;
#(
    localparam int unsigned LANES_N  = SEARCH_HYP,
    localparam int unsigned LANE_W   = $clog2(LANES_N),
    localparam int unsigned DIFF_W   = 44,
    localparam int unsigned ENERGY_W = 36
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        start_i,
    input logic        clear_i,
    input logic [15:0] thr_i,
    input logic [15:0] coll_ratio_i,
    input logic        contention_i,

    output logic        [  LANE_W-1:0] rd_lane_o,
    input  logic signed [  DIFF_W-1:0] rd_diff_re_i,
    input  logic signed [  DIFF_W-1:0] rd_diff_im_i,
    input  logic        [ENERGY_W-1:0] rd_energy_i,

    output logic         done_o,
    output pbd_det_res_t result_o
);

  localparam int unsigned NORM_W = ENERGY_W + 4;
  localparam int unsigned DEN_W = 14;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned QUOT_W = 16;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES_N - 1);

  typedef enum logic [2:0] {
    PK_IDLE,
    PK_ISSUE,
    PK_WAIT,
    PK_DIVIDE,
    PK_SCAN,
    PK_SETTLE,
    PK_DECIDE,
    PK_DONE
  } peak_state_e;

  peak_state_e                state_q;
  logic        [  LANE_W-1:0] issue_q;
  logic        [  LANE_W-1:0] collect_q;
  logic        [  LANE_W-1:0] index_q;

  // ==========================================================================
  // Block normalization
  // ==========================================================================

  // Both |D| and 16 E are shifted until 16 E sits in [2^13, 2^14), which
  // keeps |D| below 2^14 because |D| never exceeds 16 E.
  logic                       norm_valid_q;
  logic signed [  DIFF_W-1:0] norm_re_q;
  logic signed [  DIFF_W-1:0] norm_im_q;
  logic        [  NORM_W-1:0] norm_den_q;
  logic        [         5:0] norm_shift_q;
  logic        [  LANE_W-1:0] norm_lane_q;
  logic        [         5:0] shift;
  logic        [  NORM_W-1:0] den_full;
  logic                       cordic_in_valid_q;
  logic signed [CORDIC_W-1:0] cordic_x_q;
  logic signed [CORDIC_W-1:0] cordic_y_q;
  logic        [   DEN_W-1:0] den_q             [LANES_N];
  logic        [ LANES_N-1:0] zero_q;
  logic                       cordic_valid;
  logic        [CORDIC_W-1:0] cordic_mag;
  logic        [        15:0] cordic_angle;
  logic        [CORDIC_W-1:0] mag_q             [LANES_N];
  logic        [        15:0] angle_q           [LANES_N];

  assign rd_lane_o = (state_q == PK_ISSUE) ? issue_q : index_q;
  assign den_full  = {rd_energy_i, 4'b0000};

  always_comb begin
    shift = '0;
    for (int b = DEN_W; b < NORM_W; b++) begin
      if (den_full[b]) begin
        shift = 6'(b - DEN_W + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q      <= 1'b0;
      cordic_in_valid_q <= 1'b0;
    end else begin
      norm_valid_q      <= (state_q == PK_ISSUE) && !clear_i;
      cordic_in_valid_q <= norm_valid_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PK_ISSUE) begin
      norm_re_q    <= rd_diff_re_i;
      norm_im_q    <= rd_diff_im_i;
      norm_den_q   <= den_full;
      norm_shift_q <= shift;
      norm_lane_q  <= issue_q;
    end
    cordic_x_q <= CORDIC_W'(norm_re_q >>> norm_shift_q);
    cordic_y_q <= CORDIC_W'(norm_im_q >>> norm_shift_q);
    if (norm_valid_q) begin
      den_q[norm_lane_q]  <= DEN_W'(norm_den_q >> norm_shift_q);
      zero_q[norm_lane_q] <= (norm_den_q == '0);
    end
    if (cordic_valid) begin
      mag_q[collect_q]   <= cordic_mag;
      angle_q[collect_q] <= cordic_angle;
    end
  end

  pbd_cordic_vec #(
      .W   (CORDIC_W),
      .ITER(14)
  ) u_vec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_in_valid_q),
      .x_i    (cordic_x_q),
      .y_i    (cordic_y_q),
      .valid_o(cordic_valid),
      .mag_o  (cordic_mag),
      .angle_o(cordic_angle)
  );

  // ==========================================================================
  // Restoring division, 16 quotient bits per hypothesis
  // ==========================================================================

  logic [         4:0] div_step_q;
  logic [   DEN_W+1:0] rem_q;
  logic [  QUOT_W-2:0] quot_acc_q;
  logic [  QUOT_W-1:0] quot_q       [LANES_N];
  logic [   DEN_W+2:0] rem_shift;
  logic [   DEN_W-1:0] div_den;
  logic [  LANE_W-1:0] best_q;
  logic [  QUOT_W-1:0] best_val_q;
  logic [  QUOT_W-1:0] second_val_q;
  logic [  QUOT_W-1:0] next_quot;
  logic [  LANE_W-1:0] fetch_q;
  logic [   DEN_W-1:0] fetch_den_q;
  logic [   DEN_W-1:0] lane_den_q;
  logic [CORDIC_W-1:0] fetch_mag_q;
  logic [  QUOT_W-1:0] div_result;
  logic                div_finish;
  logic                div_bit;

  // The lane read one cycle ahead keeps the 33-way read muxes and their select
  // fanout off the divider. fetch_q names the lane that starts next.
  always_ff @(posedge clk_i) begin
    fetch_den_q <= den_q[fetch_q];
    fetch_mag_q <= mag_q[fetch_q];
    if (div_step_q == 5'd0) begin
      lane_den_q <= fetch_den_q;
    end
  end

  assign div_den   = (div_step_q == 5'd0) ? fetch_den_q : lane_den_q;
  assign rem_shift = {rem_q, 1'b0};
  assign div_bit   = (rem_shift >= (DEN_W + 3)'(div_den));
  assign next_quot = {quot_acc_q, div_bit};

  // A zero denominator gives a zero metric, a numerator at or above it
  // saturates, anything else takes 16 steps.
  always_comb begin
    div_finish = 1'b0;
    div_result = next_quot;
    if (div_step_q == 5'd0) begin
      if (div_den == '0) begin
        div_finish = 1'b1;
        div_result = '0;
      end else if ((DEN_W + 3)'(fetch_mag_q) >= (DEN_W + 3)'(div_den)) begin
        div_finish = 1'b1;
        div_result = '1;
      end
    end else if (div_step_q == 5'd16) begin
      div_finish = 1'b1;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic                        far;
  logic         [  LANE_W-1:0] distance;
  logic         [2*QUOT_W-1:0] coll_level_q;
  logic                        scan_valid_q;
  logic                        scan_far_q;
  logic         [  QUOT_W-1:0] scan_val_q;
  pbd_det_res_t                result_q;

  assign distance = (index_q > best_q) ? index_q - best_q : best_q - index_q;
  assign far      = (distance >= LANE_W'(4));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= PK_IDLE;
      issue_q      <= '0;
      collect_q    <= '0;
      fetch_q      <= '0;
      scan_valid_q <= 1'b0;
    end else if (clear_i) begin
      state_q      <= PK_IDLE;
      issue_q      <= '0;
      collect_q    <= '0;
      fetch_q      <= '0;
      scan_valid_q <= 1'b0;
    end else begin
      scan_valid_q <= (state_q == PK_SCAN);
      if (cordic_valid) begin
        collect_q <= collect_q + LANE_W'(1);
      end
      unique case (state_q)
        PK_IDLE: begin
          if (start_i) begin
            state_q   <= PK_ISSUE;
            issue_q   <= '0;
            collect_q <= '0;
          end
        end
        PK_ISSUE: begin
          issue_q <= issue_q + LANE_W'(1);
          if (issue_q == LAST_LANE) begin
            state_q <= PK_WAIT;
          end
        end
        PK_WAIT: begin
          if (cordic_valid && collect_q == LAST_LANE) begin
            state_q <= PK_DIVIDE;
            fetch_q <= LANE_W'(1);
          end
        end
        PK_DIVIDE: begin
          if (div_finish) begin
            if (index_q == LAST_LANE) begin
              state_q <= PK_SCAN;
              fetch_q <= '0;
            end else if (fetch_q != LAST_LANE) begin
              fetch_q <= fetch_q + LANE_W'(1);
            end
          end
        end
        PK_SCAN: begin
          if (index_q == LAST_LANE) begin
            state_q <= PK_SETTLE;
          end
        end
        PK_SETTLE: begin
          state_q <= PK_DECIDE;
        end
        PK_DECIDE: begin
          state_q <= PK_DONE;
        end
        PK_DONE: begin
          state_q <= PK_IDLE;
        end
        default: begin
          state_q <= PK_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      PK_WAIT: begin
        if (cordic_valid && collect_q == LAST_LANE) begin
          index_q    <= '0;
          div_step_q <= '0;
          best_q     <= '0;
          best_val_q <= '0;
        end
      end
      PK_DIVIDE: begin
        if (div_step_q == 5'd0) begin
          rem_q      <= (DEN_W + 2)'(fetch_mag_q);
          quot_acc_q <= '0;
        end else begin
          rem_q      <= (DEN_W + 2)'(div_bit ? rem_shift - (DEN_W + 3)'(div_den) : rem_shift);
          quot_acc_q <= next_quot[QUOT_W-2:0];
        end
        div_step_q <= div_step_q + 5'd1;
        if (div_finish) begin
          quot_q[index_q] <= div_result;
          div_step_q      <= '0;
          index_q         <= (index_q == LAST_LANE) ? '0 : index_q + LANE_W'(1);
          second_val_q    <= '0;
          if (div_result > best_val_q || index_q == '0) begin
            best_q     <= index_q;
            best_val_q <= div_result;
          end
        end
      end
      PK_SCAN: begin
        index_q      <= index_q + LANE_W'(1);
        coll_level_q <= coll_ratio_i * best_val_q;
      end
      default: begin
      end
    endcase

    // Second peak, compared one cycle after the lane is read
    if (scan_valid_q && scan_far_q && scan_val_q > second_val_q) begin
      second_val_q <= scan_val_q;
    end
  end

  always_ff @(posedge clk_i) begin
    scan_val_q <= quot_q[index_q];
    scan_far_q <= far;
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (state_q == PK_DECIDE) begin
      result_q.timing <= 6'(signed'({1'b0, best_q}) - 7'sd16);
      result_q.peak   <= best_val_q;
      result_q.second <= second_val_q;
      result_q.freq   <= $signed(angle_q[best_q]) >>> 3;
      if (best_val_q == '0 || zero_q[best_q] || best_val_q < thr_i) begin
        result_q.decision <= DET_EMPTY;
      end else if (contention_i && second_val_q >= thr_i
                   && {second_val_q, 16'h0000} >= coll_level_q) begin
        result_q.decision <= DET_COLLISION;
      end else begin
        result_q.decision <= DET_SINGLE;
      end
    end
  end

  assign done_o   = (state_q == PK_DONE);
  assign result_o = result_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> state_q == PK_IDLE)
  `PBD_ASSERT(fetch_ahead,
              state_q == PK_DIVIDE && index_q != LAST_LANE |-> fetch_q == index_q + LANE_W'(1))
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
