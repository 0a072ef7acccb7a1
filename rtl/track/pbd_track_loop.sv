// ============================================================================
// pbd_track_loop.sv : gain, phase interpolation and decision-directed loop
// ============================================================================

`include "pbd_assert.svh"

module pbd_track_loop
  import pbd_pkg::*;
  import pbd_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input pbd_mod_e               mod_i,
    input logic     [       15:0] kp_i,
    input logic     [       15:0] ki_i,
    input logic     [       15:0] apsk_r1_i,
    input logic     [       15:0] apsk_r2_i,
    input logic     [ GAIN_W-1:0] gain_mant_i,
    input logic     [SHIFT_W-1:0] gain_shift_i,
    input logic                   run_i,

    input  logic                      ent_valid_i,
    output logic                      ent_ready_o,
    input  pbd_symbol_t               ent_symbol_i,
    input  pbd_trk_kind_e             ent_kind_i,
    input  logic          [      1:0] ent_ref_i,
    input  logic                      ent_odd_i,
    input  logic          [SEG_W-1:0] ent_seg_i,

    input  logic               par_valid_i,
    output logic               par_ready_o,
    input  logic [  SEG_W-1:0] par_seg_i,
    input  logic [PHASE_W-1:0] par_base_i,
    input  logic [SLOPE_W-1:0] par_acc_i,
    input  logic [SLOPE_W-1:0] par_step_i,

    input  logic        [3:0] out_free_i,
    output logic              out_valid_o,
    output pbd_symbol_t       out_symbol_o,
    output logic              uw_valid_o,
    output logic              uw_error_o,

    output logic idle_o
);

  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned GAIN_STAGES = 3;
  localparam int unsigned LOOP_STAGES = 9;

  typedef struct packed {
    pbd_symbol_t      symbol;
    pbd_trk_kind_e    kind;
    logic [1:0]       ref_bits;
    logic             odd;
    logic [SEG_W-1:0] seg;
  } entry_t;

  // ==========================================================================
  // Gain normalization
  // ==========================================================================

  logic        [GAIN_STAGES-1:0] gain_valid_q;
  entry_t                        gain_entry_q   [GAIN_STAGES];
  logic signed [           33:0] gain_prod_i_q;
  logic signed [           33:0] gain_prod_q_q;
  logic                          skid_in_ready;
  logic                          skid_out_valid;
  logic                          skid_out_ready;
  entry_t                        skid_out;
  logic        [            2:0] skid_count;
  logic        [            2:0] gain_inflight;
  logic                          ent_take;

  always_comb begin
    gain_inflight = '0;
    for (int s = 0; s < GAIN_STAGES; s++) begin
      gain_inflight = gain_inflight + 3'(gain_valid_q[s]);
    end
  end

  // Entries wait for run_i because the gain of the slot is known only then,
  // and a symbol scaled earlier would carry the previous slot's gain.
  assign ent_ready_o = (32'(skid_count) + 32'(gain_inflight) < SKID_DEPTH) && run_i && !clear_i;
  assign ent_take    = ent_valid_i && ent_ready_o;

  function automatic logic signed [15:0] saturate16(input logic signed [33:0] value);
    if (value > 34'sd32767) begin
      return 16'sh7FFF;
    end else if (value < -34'sd32768) begin
      return 16'sh8000;
    end
    return value[15:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= '0;
    end else if (clear_i) begin
      gain_valid_q <= '0;
    end else begin
      gain_valid_q <= {gain_valid_q[GAIN_STAGES-2:0], ent_take};
    end
  end

  always_ff @(posedge clk_i) begin
    gain_entry_q[0].symbol   <= ent_symbol_i;
    gain_entry_q[0].kind     <= ent_kind_i;
    gain_entry_q[0].ref_bits <= ent_ref_i;
    gain_entry_q[0].odd      <= ent_odd_i;
    gain_entry_q[0].seg      <= ent_seg_i;

    gain_prod_i_q            <= $signed(gain_entry_q[0].symbol.i) * $signed({1'b0, gain_mant_i});
    gain_prod_q_q            <= $signed(gain_entry_q[0].symbol.q) * $signed({1'b0, gain_mant_i});
    gain_entry_q[1]          <= gain_entry_q[0];

    gain_entry_q[2]          <= gain_entry_q[1];
    gain_entry_q[2].symbol.i <= saturate16(gain_prod_i_q >>> gain_shift_i);
    gain_entry_q[2].symbol.q <= saturate16(gain_prod_q_q >>> gain_shift_i);
  end

  pbd_fifo #(
      .T    (entry_t),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (gain_valid_q[GAIN_STAGES-1]),
      .in_ready_o (skid_in_ready),
      .in_data_i  (gain_entry_q[GAIN_STAGES-1]),
      .out_valid_o(skid_out_valid),
      .out_ready_i(skid_out_ready),
      .out_data_o (skid_out),
      .count_o    (skid_count)
  );

  // ==========================================================================
  // Segment parameters
  // ==========================================================================

  logic               loaded_q;
  logic [  SEG_W-1:0] loaded_seg_q;
  logic [PHASE_W-1:0] base_q;
  logic [SLOPE_W-1:0] interp_q;
  logic [SLOPE_W-1:0] step_q;
  logic               seg_match;
  logic               issue;

  assign seg_match   = loaded_q && (loaded_seg_q == skid_out.seg);
  assign par_ready_o = skid_out_valid && !seg_match && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      loaded_seg_q <= '0;
      base_q       <= '0;
      interp_q     <= '0;
      step_q       <= '0;
    end else if (clear_i) begin
      loaded_q <= 1'b0;
    end else if (par_valid_i && par_ready_o) begin
      loaded_q     <= 1'b1;
      loaded_seg_q <= par_seg_i;
      base_q       <= par_base_i;
      interp_q     <= par_acc_i;
      step_q       <= par_step_i;
    end else if (issue) begin
      interp_q <= interp_q + step_q;
    end
  end

  // ==========================================================================
  // Issue control
  // ==========================================================================

  // The loop state folds in the error of symbol m - LOOP_LAG when symbol m
  // issues, so the error of a symbol corrects the symbol LOOP_LAG + 1 later.
  logic        [LOOP_STAGES-1:0] loop_valid_q;
  logic        [            2:0] update_q;
  logic        [     NSYM_W-1:0] issued_q;
  logic                          err_valid;
  logic                          err_pop;
  logic signed [           15:0] err_value;
  logic                          err_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Flow control uses the valid output only
  logic        [            2:0] err_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            2:0] out_inflight;
  logic                          lag_reached;
  logic signed [           15:0] err_q;

  always_comb begin
    out_inflight = '0;
    for (int s = 0; s < 4; s++) begin
      out_inflight = out_inflight + 3'(loop_valid_q[s]);
    end
  end

  assign lag_reached = (32'(issued_q) >= LOOP_LAG);
  assign issue          = skid_out_valid && seg_match && run_i && !clear_i && (update_q == '0)
                        && (!lag_reached || err_valid) && (4'(out_inflight) < out_free_i);
  assign skid_out_ready = issue;
  assign err_pop = issue && lag_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      update_q <= '0;
    end else if (clear_i) begin
      issued_q <= '0;
      update_q <= '0;
    end else begin
      update_q <= {update_q[1:0], issue};
      if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Loop filter
  // ==========================================================================

  logic signed [LOOP_W-1:0] phase_q;
  logic signed [LOOP_W-1:0] integ_q;
  logic signed [LOOP_W-1:0] step_sum_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The loop state wraps at 32 bits, so the product sign bit is dropped
  logic signed [      32:0] prop_q;
  logic signed [      32:0] int_in_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [      15:0] kp_q;
  logic        [      15:0] ki_q;

  // The bank gains are held for the slot, so they are registered here to
  // keep the bank select out of the multiplier path.
  always_ff @(posedge clk_i) begin
    kp_q <= kp_i;
    ki_q <= ki_i;
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      err_q <= lag_reached ? err_value : 16'sd0;
    end
    prop_q   <= $signed(err_q) * $signed({1'b0, kp_q});
    int_in_q <= $signed(err_q) * $signed({1'b0, ki_q});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= '0;
      integ_q    <= '0;
      step_sum_q <= '0;
    end else if (clear_i) begin
      phase_q    <= '0;
      integ_q    <= '0;
      step_sum_q <= '0;
    end else begin
      if (update_q[1]) begin
        step_sum_q <= integ_q + prop_q[LOOP_W-1:0];
        integ_q    <= integ_q + int_in_q[LOOP_W-1:0];
      end
      if (update_q[2]) begin
        phase_q <= phase_q + step_sum_q;
      end
    end
  end

  // ==========================================================================
  // Rotation
  // ==========================================================================

  entry_t                       stage_entry_q [LOOP_STAGES];
  logic        [   PHASE_W-1:0] total_phase_q;
  logic signed [          15:0] cos_q;
  logic signed [          15:0] sin_q;
  logic signed [          31:0] prod_ic_q;
  logic signed [          31:0] prod_qs_q;
  logic signed [          31:0] prod_qc_q;
  logic signed [          31:0] prod_is_q;
  logic signed [          15:0] rot_i_q;
  logic signed [          15:0] rot_q_q;
  logic        [           9:0] trig_index;
  logic        [TRIG_IDX_W-1:0] trig_fine;
  logic                         trig_upper;
  logic        [ OCT_IDX_W-1:0] oct_index;
  logic                         oct_point;
  logic signed [          15:0] oct_cos;
  logic signed [          15:0] oct_sin;
  logic signed [          15:0] cos_base;
  logic signed [          15:0] sin_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_valid_q <= '0;
    end else if (clear_i) begin
      loop_valid_q <= '0;
    end else begin
      loop_valid_q <= {loop_valid_q[LOOP_STAGES-2:0], issue};
    end
  end

  assign trig_index = 10'((total_phase_q + 16'd32) >> 6);
  assign trig_fine  = trig_index[TRIG_IDX_W-1:0];

  // Octant folding, the upper octant reads the tables mirrored
  assign trig_upper = trig_fine[TRIG_IDX_W-1];
  assign oct_index  = trig_upper ? OCT_IDX_W'(-trig_fine[OCT_IDX_W-1:0])
                                 : trig_fine[OCT_IDX_W-1:0];
  assign oct_point  = trig_upper && (trig_fine[OCT_IDX_W-1:0] == '0);
  assign oct_cos    = oct_point ? TRIG_OCTANT : COS_TABLE[oct_index];
  assign oct_sin    = oct_point ? TRIG_OCTANT : SIN_TABLE[oct_index];
  assign cos_base   = trig_upper ? oct_sin : oct_cos;
  assign sin_base   = trig_upper ? oct_cos : oct_sin;

  always_ff @(posedge clk_i) begin
    stage_entry_q[0] <= skid_out;
    total_phase_q    <= base_q + interp_q[SLOPE_W-1-:PHASE_W] + phase_q[LOOP_W-1-:PHASE_W];

    stage_entry_q[1] <= stage_entry_q[0];
    unique case (trig_index[9:8])
      2'd0: begin
        cos_q <= cos_base;
        sin_q <= sin_base;
      end
      2'd1: begin
        cos_q <= -sin_base;
        sin_q <= cos_base;
      end
      2'd2: begin
        cos_q <= -cos_base;
        sin_q <= -sin_base;
      end
      default: begin
        cos_q <= sin_base;
        sin_q <= -cos_base;
      end
    endcase

    stage_entry_q[2] <= stage_entry_q[1];
    prod_ic_q <= stage_entry_q[1].symbol.i * cos_q;
    prod_qs_q <= stage_entry_q[1].symbol.q * sin_q;
    prod_qc_q <= stage_entry_q[1].symbol.q * cos_q;
    prod_is_q <= stage_entry_q[1].symbol.i * sin_q;

    // Truncated rather than rounded, which keeps one two-input add in the
    // stage. The half-LSB bias lies far below the symbol noise.
    stage_entry_q[3] <= stage_entry_q[2];
    rot_i_q <= saturate16((34'(prod_ic_q) + 34'(prod_qs_q)) >>> 14);
    rot_q_q <= saturate16((34'(prod_qc_q) - 34'(prod_is_q)) >>> 14);
  end

  // ==========================================================================
  // Output and unique word
  // ==========================================================================

  assign out_valid_o = loop_valid_q[3] && (stage_entry_q[3].kind == KIND_DATA);
  assign out_symbol_o.i = rot_i_q;
  assign out_symbol_o.q = rot_q_q;
  assign uw_valid_o = loop_valid_q[3] && (stage_entry_q[3].kind == KIND_UW);
  assign uw_error_o        = (rot_i_q[15] != stage_entry_q[3].ref_bits[0])
                           || (rot_q_q[15] != stage_entry_q[3].ref_bits[1]);

  // ==========================================================================
  // Decision
  // ==========================================================================

  logic signed [15:0] dec_i_q     [4:6];
  logic signed [15:0] dec_q_q     [4:6];
  logic        [15:0] abs_i_q     [4:5];
  logic        [15:0] abs_q_q     [4:5];
  /* verilator lint_off UNUSEDSIGNAL */
  // Sector tests compare the integer part of the products
  logic        [31:0] i_t22_q;
  logic        [31:0] q_t22_q;
  logic        [31:0] i_t30_q;
  logic        [31:0] q_t30_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [31:0] sq_i_q;
  logic        [31:0] sq_q_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sign decides the pi/2-BPSK point
  logic signed [16:0] sum_iq_q;
  logic signed [16:0] dif_qi_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [32:0] mag2_q;
  logic               axis;
  logic               vert;
  logic               near15;
  logic               near75;
  logic               bpsk_pos_q;
  logic        [15:0] ring_half_q;
  logic        [31:0] ring_thr_q;
  logic signed [15:0] ref_i_q;
  logic signed [15:0] ref_q_q;
  logic signed [31:0] err_a_q;
  logic signed [31:0] err_b_q;
  logic signed [15:0] err_out_q;

  function automatic logic [15:0] magnitude(input logic signed [15:0] value);
    return value[15] ? 16'(-value) : 16'(value);
  endfunction

  function automatic logic signed [15:0] signed_ref(input logic negative,
                                                    input logic signed [15:0] value);
    return negative ? -value : value;
  endfunction

  // APSK ring threshold, the squared mean radius at OUT_AMP
  always_ff @(posedge clk_i) begin
    ring_half_q <= 16'((17'(apsk_r1_i) + 17'(apsk_r2_i)) >> (14 - OUT_AMP_LOG2 + 1));
    ring_thr_q  <= ring_half_q * ring_half_q;
  end

  // Sector tests
  assign axis   = abs_q_q[5] < i_t22_q[31:16];
  assign vert   = abs_i_q[5] < q_t22_q[31:16];
  assign near15 = abs_q_q[5] < i_t30_q[31:16];
  assign near75 = abs_i_q[5] < q_t30_q[31:16];

  always_ff @(posedge clk_i) begin
    dec_i_q[4]       <= rot_i_q;
    dec_q_q[4]       <= rot_q_q;
    stage_entry_q[4] <= stage_entry_q[3];
    abs_i_q[4]       <= magnitude(rot_i_q);
    abs_q_q[4]       <= magnitude(rot_q_q);
    sq_i_q           <= rot_i_q * rot_i_q;
    sq_q_q           <= rot_q_q * rot_q_q;
    sum_iq_q         <= 17'(rot_i_q) + 17'(rot_q_q);
    dif_qi_q         <= 17'(rot_q_q) - 17'(rot_i_q);

    dec_i_q[5]       <= dec_i_q[4];
    dec_q_q[5]       <= dec_q_q[4];
    stage_entry_q[5] <= stage_entry_q[4];
    abs_i_q[5]       <= abs_i_q[4];
    abs_q_q[5]       <= abs_q_q[4];
    i_t22_q          <= abs_i_q[4] * TAN_22P5;
    q_t22_q          <= abs_q_q[4] * TAN_22P5;
    i_t30_q          <= abs_i_q[4] * TAN_30;
    q_t30_q          <= abs_q_q[4] * TAN_30;
    mag2_q           <= 33'(sq_i_q) + 33'(sq_q_q);
    bpsk_pos_q       <= stage_entry_q[4].odd ? !dif_qi_q[16] : !sum_iq_q[16];

    dec_i_q[6]       <= dec_i_q[5];
    dec_q_q[6]       <= dec_q_q[5];
    stage_entry_q[6] <= stage_entry_q[5];
    ref_i_q          <= signed_ref(dec_i_q[5][15], REF_DIAG);
    ref_q_q          <= signed_ref(dec_q_q[5][15], REF_DIAG);
    if (stage_entry_q[5].kind != KIND_DATA) begin
      ref_i_q <= signed_ref(stage_entry_q[5].ref_bits[0], REF_DIAG);
      ref_q_q <= signed_ref(stage_entry_q[5].ref_bits[1], REF_DIAG);
    end else begin
      unique case (mod_i)
        MOD_PI2BPSK: begin
          ref_i_q <= signed_ref(stage_entry_q[5].odd ? bpsk_pos_q : !bpsk_pos_q, REF_DIAG);
          ref_q_q <= signed_ref(!bpsk_pos_q, REF_DIAG);
        end
        MOD_8PSK: begin
          if (axis) begin
            ref_i_q <= signed_ref(dec_i_q[5][15], REF_MAG);
            ref_q_q <= '0;
          end else if (vert) begin
            ref_i_q <= '0;
            ref_q_q <= signed_ref(dec_q_q[5][15], REF_MAG);
          end
        end
        MOD_16APSK: begin
          if (mag2_q > 33'(ring_thr_q)) begin
            if (near15) begin
              ref_i_q <= signed_ref(dec_i_q[5][15], REF_C15);
              ref_q_q <= signed_ref(dec_q_q[5][15], REF_S15);
            end else if (near75) begin
              ref_i_q <= signed_ref(dec_i_q[5][15], REF_S15);
              ref_q_q <= signed_ref(dec_q_q[5][15], REF_C15);
            end
          end
        end
        default: begin
        end
      endcase
    end

    stage_entry_q[7] <= stage_entry_q[6];
    err_a_q <= dec_q_q[6] * ref_i_q;
    err_b_q <= dec_i_q[6] * ref_q_q;

    stage_entry_q[8] <= stage_entry_q[7];
    err_out_q <= saturate16((34'(err_a_q) - 34'(err_b_q)) >>> OUT_AMP_LOG2);
  end

  // Phase errors waiting to be folded in
  pbd_fifo #(
      .T    (logic signed [15:0]),
      .DEPTH(4)
  ) u_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (loop_valid_q[LOOP_STAGES-1]),
      .in_ready_o (err_in_ready),
      .in_data_i  (err_out_q),
      .out_valid_o(err_valid),
      .out_ready_i(err_pop),
      .out_data_o (err_value),
      .count_o    (err_count)
  );

  assign idle_o = (gain_valid_q == '0) && !skid_out_valid && (loop_valid_q == '0)
                && (update_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(skid_no_overflow, gain_valid_q[GAIN_STAGES-1] |-> skid_in_ready)
  `PBD_ASSERT(err_no_overflow, loop_valid_q[LOOP_STAGES-1] |-> err_in_ready)
  `PBD_ASSERT(param_in_order, (par_valid_i && par_ready_o) |-> (par_seg_i == skid_out.seg))
  `PBD_ASSERT_KNOWN(issue_known, issue)

endmodule
