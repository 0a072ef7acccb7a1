// ============================================================================
// pbd_detect_peak.sv : normalized metric, peak search and decision
// ============================================================================

`include "pbd_assert.svh"

module pbd_detect_peak
  import pbd_pkg::*;
#(
    localparam int unsigned LANES_N  = SEARCH_HYP,
    localparam int unsigned LANE_W   = $clog2(LANES_N),
    localparam int unsigned RING_N   = 3,
    localparam int unsigned UNITS_N  = LANES_N / RING_N,
    localparam int unsigned UNIT_W   = $clog2(UNITS_N),
    localparam int unsigned DIFF_W   = 40,
    localparam int unsigned ENERGY_W = 36
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        start_i,
    input logic        clear_i,
    input logic [15:0] thr_i,
    input logic [15:0] coll_ratio_i,
    input logic        contention_i,

    output logic        [  UNIT_W-1:0] rd_unit_o,
    input  logic        [         1:0] rd_phase_i,
    input  logic signed [  DIFF_W-1:0] rd_diff_re_i,
    input  logic signed [  DIFF_W-1:0] rd_diff_im_i,
    input  logic        [ENERGY_W-1:0] rd_energy_i,

    output logic         step_o,
    output logic         done_o,
    output pbd_det_res_t result_o
);

  localparam int unsigned NORM_W = ENERGY_W + 4;
  localparam int unsigned DEN_W = 14;
  localparam int unsigned CORDIC_W = 16;
  localparam int unsigned QUOT_W = 16;
  localparam int unsigned COARSE_SHIFT = 4;
  localparam int unsigned FAR_LANES = 4;
  localparam int unsigned DIV_STEPS = QUOT_W;
  localparam int unsigned DIV_STEP_W = $clog2(DIV_STEPS + 1);

  // Step 0 tests the range, and steps 1 to DIV_STEPS each form a quotient bit
  localparam logic [DIV_STEP_W-1:0] DIV_RANGE = '0;
  localparam logic [DIV_STEP_W-1:0] DIV_LAST = DIV_STEP_W'(DIV_STEPS);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES_N - 1);

  typedef enum logic [2:0] {
    FR_IDLE,
    FR_FETCH,
    FR_NORM,
    FR_VECTOR,
    FR_HAND
  } front_state_e;

  typedef enum logic [2:0] {
    BK_IDLE,
    BK_DIVIDE,
    BK_TRACK,
    BK_LEVEL,
    BK_DECIDE,
    BK_DONE
  } back_state_e;

  front_state_e                front_q;
  back_state_e                 back_q;

  // ==========================================================================
  // Front: fetch, normalization and CORDIC, one lane at a time
  // ==========================================================================

  logic         [  LANE_W-1:0] lane_q;
  logic         [  UNIT_W-1:0] unit_q;
  logic         [         1:0] member_q;
  logic signed  [  DIFF_W-1:0] norm_re_q;
  logic signed  [  DIFF_W-1:0] norm_im_q;
  logic         [  NORM_W-1:0] norm_den_q;
  logic                        norm_zero_q;
  logic                        fetch;
  logic                        coarse;
  logic                        fine;
  logic                        hand;
  logic                        cordic_start;
  logic                        cordic_ready;
  logic                        cordic_own_q;
  logic                        cordic_done;
  logic         [CORDIC_W-1:0] cordic_mag;
  logic         [        15:0] cordic_angle;

  // A lane can be read only while it sits at the head of its unit's ring
  assign rd_unit_o    = unit_q;
  assign fetch        = (front_q == FR_FETCH) && (rd_phase_i == member_q);

  // Both |D| and 16 E are shifted until 16 E sits below 2^14, four bits a
  // cycle while that cannot pass it. |D| never exceeds 16 E, so it ends
  // below 2^14 too.
  assign coarse       = |norm_den_q[NORM_W-1:DEN_W+COARSE_SHIFT-1];
  assign fine         = |norm_den_q[NORM_W-1:DEN_W];
  assign cordic_start = (front_q == FR_NORM) && !fine && cordic_ready;
  assign hand         = (front_q == FR_HAND) && (back_q == BK_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q  <= FR_IDLE;
      lane_q   <= '0;
      unit_q   <= '0;
      member_q <= '0;
    end else if (clear_i) begin
      front_q  <= FR_IDLE;
      lane_q   <= '0;
      unit_q   <= '0;
      member_q <= '0;
    end else begin
      unique case (front_q)
        FR_IDLE: begin
          if (start_i) begin
            front_q  <= FR_FETCH;
            lane_q   <= '0;
            unit_q   <= '0;
            member_q <= '0;
          end
        end
        FR_FETCH: begin
          if (fetch) begin
            front_q <= FR_NORM;
          end
        end
        FR_NORM: begin
          if (!fine && cordic_ready) begin
            front_q <= FR_VECTOR;
          end
        end
        FR_VECTOR: begin
          if (cordic_done) begin
            front_q <= FR_HAND;
          end
        end
        FR_HAND: begin
          if (back_q == BK_IDLE && lane_q == LAST_LANE) begin
            front_q  <= FR_IDLE;
            lane_q   <= '0;
            unit_q   <= '0;
            member_q <= '0;
          end else if (back_q == BK_IDLE) begin
            front_q <= FR_FETCH;
            lane_q  <= lane_q + LANE_W'(1);
            if (member_q == 2'(RING_N - 1)) begin
              member_q <= '0;
              unit_q   <= unit_q + UNIT_W'(1);
            end else begin
              member_q <= member_q + 2'd1;
            end
          end
        end
        default: begin
          front_q <= FR_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      norm_re_q   <= rd_diff_re_i;
      norm_im_q   <= rd_diff_im_i;
      norm_den_q  <= {rd_energy_i, 4'b0000};
      norm_zero_q <= (rd_energy_i == '0);
    end else if (front_q == FR_NORM) begin
      if (coarse) begin
        norm_re_q  <= norm_re_q >>> COARSE_SHIFT;
        norm_im_q  <= norm_im_q >>> COARSE_SHIFT;
        norm_den_q <= norm_den_q >> COARSE_SHIFT;
      end else if (fine) begin
        norm_re_q  <= norm_re_q >>> 1;
        norm_im_q  <= norm_im_q >>> 1;
        norm_den_q <= norm_den_q >> 1;
      end
    end
  end

  // Vectoring only, so the rotation outputs stay unused
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic                       unused_cordic;

  assign unused_cordic = ^{cordic_x, cordic_y};

  // A clear leaves the CORDIC running to its end, so a new search starts it
  // only once it is idle again and ignores the done of the abandoned one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_own_q <= 1'b0;
    end else if (clear_i) begin
      cordic_own_q <= 1'b0;
    end else if (cordic_start) begin
      cordic_own_q <= 1'b1;
    end else if (cordic_done) begin
      cordic_own_q <= 1'b0;
    end
  end

  pbd_cordic_iter #(
      .W   (CORDIC_W),
      .ITER(14)
  ) u_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (cordic_start),
      .vector_i(1'b1),
      .x_i     (CORDIC_W'(norm_re_q)),
      .y_i     (CORDIC_W'(norm_im_q)),
      .angle_i ('0),
      .ready_o (cordic_ready),
      .done_o  (cordic_done),
      .x_o     (cordic_x),
      .y_o     (cordic_y),
      .mag_o   (cordic_mag),
      .angle_o (cordic_angle)
  );

  // ==========================================================================
  // Back: restoring division, 16 quotient bits per hypothesis
  // ==========================================================================

  logic [    LANE_W-1:0] div_lane_q;
  logic [     DEN_W-1:0] div_den_q;
  logic                  div_zero_q;
  logic [          15:0] div_angle_q;
  logic [     DEN_W+1:0] rem_q;
  logic [    QUOT_W-1:0] quot_q;
  logic [DIV_STEP_W-1:0] div_step_q;
  logic [     DEN_W+2:0] rem_shift;
  logic                  div_bit;

  assign rem_shift = {rem_q, 1'b0};
  assign div_bit   = (rem_shift >= (DEN_W + 3)'(div_den_q));

  // ==========================================================================
  // Peak and second peak
  // ==========================================================================

  // The second peak is the larger of the best quotient at least four lanes
  // below the peak and the best at least four lanes above it. The first is
  // the running maximum as it stood four lanes before the peak was taken,
  // the second is gathered after it.
  logic                                     is_best;
  logic         [   LANE_W-1:0]             best_lane_q;
  logic         [   QUOT_W-1:0]             best_val_q;
  logic         [         15:0]             best_angle_q;
  logic                                     best_zero_q;
  logic         [   QUOT_W-1:0]             below_max_q;
  logic         [   QUOT_W-1:0]             above_max_q;
  logic         [FAR_LANES-1:0][QUOT_W-1:0] running_max_q;
  logic         [   QUOT_W-1:0]             running_max;
  logic         [   QUOT_W-1:0]             second_q;
  logic         [ 2*QUOT_W-1:0]             coll_level_q;
  pbd_det_res_t                             result_q;

  assign is_best     = (div_lane_q == '0) || (quot_q > best_val_q);
  assign running_max = (quot_q > running_max_q[0]) ? quot_q : running_max_q[0];

  // ==========================================================================
  // Back sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q <= BK_IDLE;
    end else if (clear_i) begin
      back_q <= BK_IDLE;
    end else begin
      unique case (back_q)
        BK_IDLE: begin
          if (hand) begin
            back_q <= BK_DIVIDE;
          end
        end
        BK_DIVIDE: begin
          if (div_step_q == DIV_RANGE) begin
            if (div_den_q == '0 || rem_q >= (DEN_W + 2)'(div_den_q)) begin
              back_q <= BK_TRACK;
            end
          end else if (div_step_q == DIV_LAST) begin
            back_q <= BK_TRACK;
          end
        end
        BK_TRACK: begin
          back_q <= (div_lane_q == LAST_LANE) ? BK_LEVEL : BK_IDLE;
        end
        BK_LEVEL: begin
          back_q <= BK_DECIDE;
        end
        BK_DECIDE: begin
          back_q <= BK_DONE;
        end
        BK_DONE: begin
          back_q <= BK_IDLE;
        end
        default: begin
          back_q <= BK_IDLE;
        end
      endcase
    end
  end

  // Division step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_step_q <= DIV_RANGE;
    end else if (back_q == BK_IDLE) begin
      div_step_q <= DIV_RANGE;
    end else if (back_q == BK_DIVIDE) begin
      div_step_q <= div_step_q + DIV_STEP_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      running_max_q <= '0;
    end

    unique case (back_q)
      BK_IDLE: begin
        if (hand) begin
          div_lane_q  <= lane_q;
          div_den_q   <= norm_den_q[DEN_W-1:0];
          div_zero_q  <= norm_zero_q;
          div_angle_q <= cordic_angle;
          rem_q       <= (DEN_W + 2)'(cordic_mag);
        end
      end

      // A zero denominator gives a zero metric and a numerator at or above
      // it saturates. Anything else takes 16 steps.
      BK_DIVIDE: begin
        if (div_step_q == DIV_RANGE) begin
          if (div_den_q == '0) begin
            quot_q <= '0;
          end else if (rem_q >= (DEN_W + 2)'(div_den_q)) begin
            quot_q <= '1;
          end
        end else begin
          rem_q  <= (DEN_W + 2)'(div_bit ? rem_shift - (DEN_W + 3)'(div_den_q) : rem_shift);
          quot_q <= {quot_q[QUOT_W-2:0], div_bit};
        end
      end

      BK_TRACK: begin
        running_max_q <= {running_max_q[FAR_LANES-2:0], running_max};
        if (is_best) begin
          best_lane_q  <= div_lane_q;
          best_val_q   <= quot_q;
          best_angle_q <= div_angle_q;
          best_zero_q  <= div_zero_q;
          below_max_q  <= running_max_q[FAR_LANES-1];
          above_max_q  <= '0;
        end else if (div_lane_q >= best_lane_q + LANE_W'(FAR_LANES) && quot_q > above_max_q) begin
          above_max_q <= quot_q;
        end
      end

      BK_LEVEL: begin
        coll_level_q <= coll_ratio_i * best_val_q;
        second_q     <= (below_max_q > above_max_q) ? below_max_q : above_max_q;
      end

      // ======================================================================
      // Decision
      // ======================================================================

      BK_DECIDE: begin
        result_q.timing <= 6'(signed'({1'b0, best_lane_q}) - 7'sd16);
        result_q.peak   <= best_val_q;
        result_q.second <= second_q;
        result_q.freq   <= $signed(best_angle_q) >>> 3;
        if (best_val_q == '0 || best_zero_q || best_val_q < thr_i) begin
          result_q.decision <= DET_EMPTY;
        end else if (contention_i && second_q >= thr_i
                     && {second_q, 16'h0000} >= coll_level_q) begin
          result_q.decision <= DET_COLLISION;
        end else begin
          result_q.decision <= DET_SINGLE;
        end
      end

      default: begin
      end
    endcase
  end

  assign step_o   = hand;
  assign done_o   = (back_q == BK_DONE);
  assign result_o = result_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(start_when_idle, start_i |-> front_q == FR_IDLE && back_q == BK_IDLE)
  `PBD_ASSERT(cordic_done_expected, cordic_done |-> (front_q == FR_VECTOR) == cordic_own_q)
  `PBD_ASSERT(lane_order, hand |-> back_q == BK_IDLE)
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
