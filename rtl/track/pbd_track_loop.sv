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
    input pbd_pre_e               pre_i,
    input logic                   pilots_i,
    input logic     [       15:0] kp_i,
    input logic     [       15:0] ki_i,
    input logic     [       15:0] apsk_r1_i,
    input logic     [       15:0] apsk_r2_i,
    input logic     [ GAIN_W-1:0] gain_mant_i,
    input logic     [SHIFT_W-1:0] gain_shift_i,
    input logic     [       15:0] nvar_i,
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

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned LOOP_STAGES = 10;

  // Acquisition gains without pilots
  localparam logic [15:0] ACQ_KP = 16'h1000;
  localparam logic [15:0] ACQ_KI = 16'h0040;
  localparam int unsigned ACQ_STEP_LOG2 = 8;
  localparam int unsigned ACQ_LAST = 7;

  // Noise variance of 16APSK (Q2.14) above which the schedule starts late,
  // an Es/N0 of 13 dB
  localparam logic [15:0] ACQ_LATE_NVAR = 16'd821;

  typedef struct packed {
    pbd_symbol_t      symbol;
    pbd_trk_kind_e    kind;
    logic [1:0]       ref_bits;
    logic             odd;
    logic [SEG_W-1:0] seg;
  } entry_t;

  typedef struct packed {
    pbd_trk_kind_e kind;
    logic [1:0]    ref_bits;
    logic          odd;
  } info_t;

  // ==========================================================================
  // Cycle schedule
  // ==========================================================================

  // A symbol issues only in phase 0 of a four-cycle frame, and every step of
  // it has a fixed phase, so each multiplier serves one step per phase:
  //   phase 0: issue, rotated Q sum, error products
  //   phase 1: trig tables, output, squares, loop error times kp, gain Q sum
  //   phase 2: first rotation products, |y|^2, loop error times ki, gain intake
  //   phase 3: second rotation products, rotated I sum, loop update, gain I
  typedef enum logic [1:0] {
    PH_ISSUE  = 2'd0,
    PH_OUTPUT = 2'd1,
    PH_ROT_A  = 2'd2,
    PH_ROT_B  = 2'd3
  } phase_e;

  phase_e phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_ISSUE;
    end else begin
      phase_q <= phase_e'(phase_q + 2'd1);
    end
  end

  function automatic logic signed [15:0] saturate16(input logic signed [33:0] value);
    if (value > 34'sd32767) begin
      return 16'sh7FFF;
    end else if (value < -34'sd32768) begin
      return 16'sh8000;
    end
    return value[15:0];
  endfunction

  // Rounds half up a value that carries one fraction bit, and saturates.
  // The fraction is added after the clip, which keeps the wide sum in front
  // of it the only add above 16 bits in the stage.
  localparam logic signed [16:0] HALF_MAX = 17'sh0FFFF;
  localparam logic signed [16:0] HALF_MIN = 17'sh10000;

  function automatic logic signed [15:0] round16(input logic signed [33:0] half);
    logic signed [16:0] clipped;
    if (half > 34'(HALF_MAX)) begin
      clipped = HALF_MAX;
    end else if (half < 34'(HALF_MIN)) begin
      clipped = HALF_MIN;
    end else begin
      clipped = half[16:0];
    end
    if (clipped == HALF_MAX) begin
      return 16'sh7FFF;
    end
    return clipped[16:1] + 16'(clipped[0]);
  endfunction

  // ==========================================================================
  // Gain normalization
  // ==========================================================================

  logic                                   gain_busy_q;
  entry_t                                 gain_entry_q;
  logic signed [                    15:0] gain_i_q;
  logic signed [                    33:0] gain_prod_q;
  logic                                   gain_push;
  entry_t                                 gain_out;
  logic                                   skid_in_ready;
  logic                                   skid_out_valid;
  logic                                   skid_out_ready;
  entry_t                                 skid_out;
  logic        [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  logic                                   ent_take;

  // Entries wait for run_i because the gain of the slot is known only then,
  // and a symbol scaled earlier would carry the previous slot's gain.
  assign ent_ready_o = (phase_q == PH_ROT_A) && !gain_busy_q && (32'(skid_count) < SKID_DEPTH)
                     && run_i && !clear_i;
  assign ent_take = ent_valid_i && ent_ready_o;
  assign gain_push = gain_busy_q && (phase_q == PH_OUTPUT) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_busy_q <= 1'b0;
    end else if (clear_i) begin
      gain_busy_q <= 1'b0;
    end else if (ent_take) begin
      gain_busy_q <= 1'b1;
    end else if (gain_push) begin
      gain_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ent_take) begin
      gain_entry_q <= '{
          symbol: ent_symbol_i,
          kind: ent_kind_i,
          ref_bits: ent_ref_i,
          odd: ent_odd_i,
          seg: ent_seg_i
      };
    end
    if (phase_q == PH_ISSUE) begin
      gain_i_q <= saturate16(gain_prod_q >>> gain_shift_i);
    end
  end

  always_comb begin
    gain_out          = gain_entry_q;
    gain_out.symbol.i = gain_i_q;
    gain_out.symbol.q = saturate16(gain_prod_q >>> gain_shift_i);
  end

  pbd_fifo #(
      .T    (entry_t),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (gain_push),
      .in_ready_o (skid_in_ready),
      .in_data_i  (gain_out),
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
    for (int s = 0; s < 5; s++) begin
      out_inflight = out_inflight + 3'(loop_valid_q[s]);
    end
  end

  assign lag_reached = (32'(issued_q) >= LOOP_LAG);
  assign issue          = skid_out_valid && seg_match && run_i && !clear_i
                        && (phase_q == PH_ISSUE) && (!lag_reached || err_valid)
                        && (4'(out_inflight) < out_free_i);
  assign skid_out_ready = issue;
  assign err_pop = issue && lag_reached;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      loop_valid_q <= '0;
    end else if (clear_i) begin
      issued_q     <= '0;
      loop_valid_q <= '0;
    end else begin
      loop_valid_q <= {loop_valid_q[LOOP_STAGES-2:0], issue};
      if (issue) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Shared multipliers
  // ==========================================================================

  // The pair forms the rotation, the squares and the error products, and
  // one adder sums its two products. The third multiplier takes the loop
  // gains and the symbol gain.
  logic signed [15:0] pair_a_x;
  logic signed [15:0] pair_a_y;
  logic signed [15:0] pair_b_x;
  logic signed [15:0] pair_b_y;
  logic signed [31:0] prod_a_q;
  logic signed [31:0] prod_b_q;
  logic signed [33:0] pair_sum;
  logic signed [15:0] gain_x;
  logic signed [16:0] gain_y;

  pbd_symbol_t        entry_symbol_q;
  info_t              entry_info_q;
  logic               run_q;
  logic signed [15:0] cos_q;
  logic signed [15:0] sin_q;
  logic signed [15:0] rot_i_q;
  logic signed [15:0] rot_q_q;
  logic signed [15:0] dec_i_q;
  logic signed [15:0] dec_q_q;
  logic signed [15:0] ref_i_q;
  logic signed [15:0] ref_q_q;
  logic        [15:0] kp_q;
  logic        [15:0] ki_q;
  logic signed [15:0] ring_half_q;

  // The ring threshold is squared while a registered copy of run_i is low,
  // which keeps the slot control of the unit out of the multiplier path. No
  // symbol is in flight when run_i falls, and one issued as it rises reaches
  // the pair after run_q has risen too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run_i;
    end
  end

  always_comb begin
    unique case (phase_q)
      PH_ISSUE: begin
        pair_a_x = dec_q_q;
        pair_a_y = ref_i_q;
        pair_b_x = dec_i_q;
        pair_b_y = -ref_q_q;
        gain_x   = gain_entry_q.symbol.q;
        gain_y   = {1'b0, gain_mant_i};
      end
      PH_OUTPUT: begin
        pair_a_x = rot_i_q;
        pair_a_y = rot_i_q;
        pair_b_x = rot_q_q;
        pair_b_y = rot_q_q;
        if (!run_q) begin
          pair_a_x = ring_half_q;
          pair_a_y = ring_half_q;
          pair_b_x = '0;
          pair_b_y = '0;
        end
        gain_x = err_q;
        gain_y = {1'b0, kp_q};
      end
      PH_ROT_A: begin
        pair_a_x = entry_symbol_q.i;
        pair_a_y = cos_q;
        pair_b_x = entry_symbol_q.q;
        pair_b_y = sin_q;
        gain_x   = err_q;
        gain_y   = {1'b0, ki_q};
      end
      default: begin
        pair_a_x = entry_symbol_q.q;
        pair_a_y = cos_q;
        pair_b_x = entry_symbol_q.i;
        pair_b_y = -sin_q;
        gain_x   = gain_entry_q.symbol.i;
        gain_y   = {1'b0, gain_mant_i};
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    prod_a_q    <= pair_a_x * pair_a_y;
    prod_b_q    <= pair_b_x * pair_b_y;
    gain_prod_q <= gain_x * gain_y;
  end

  assign pair_sum = 34'(prod_a_q) + 34'(prod_b_q);

  // ==========================================================================
  // Loop filter
  // ==========================================================================

  logic signed [LOOP_W-1:0] phase_acc_q;
  logic signed [LOOP_W-1:0] integ_q;
  logic signed [LOOP_W-1:0] step_sum_q;

  // Without pilots nothing else removes the residual frequency of the
  // preamble estimate, so the loop starts at a natural frequency of 1/32
  // with damping 1 and halves it every 256 symbols, never going below the
  // bank gains. 16APSK below 13 dB starts one stage later per 32 preamble
  // symbols beyond 32, because there the decision noise of the wide loop
  // walks the phase into a slip even without a residual.
  logic                     acq_late;
  logic        [NSYM_W-1:0] acq_first;
  logic        [NSYM_W-1:0] acq_stage_full;
  logic        [       2:0] acq_stage;
  logic        [      15:0] acq_kp;
  logic        [      15:0] acq_ki;

  assign acq_late       = (mod_i == MOD_16APSK) && (nvar_i > ACQ_LATE_NVAR);
  assign acq_first      = acq_late ? NSYM_W'(pre_i) : '0;
  assign acq_stage_full = (issued_q >> ACQ_STEP_LOG2) + acq_first;
  assign acq_stage      = (acq_stage_full > NSYM_W'(ACQ_LAST)) ? 3'(ACQ_LAST) : 3'(acq_stage_full);
  assign acq_kp         = ACQ_KP >> acq_stage;
  assign acq_ki         = ACQ_KI >> {acq_stage, 1'b0};

  // Gains are registered at issue for the products of that frame, which
  // also keeps the bank select out of the multiplier path.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      kp_q  <= (!pilots_i && acq_kp > kp_i) ? acq_kp : kp_i;
      ki_q  <= (!pilots_i && acq_ki > ki_i) ? acq_ki : ki_i;
      err_q <= lag_reached ? err_value : 16'sd0;
    end
  end

  // The loop state wraps at 32 bits, so the product sign bit is dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_acc_q <= '0;
      integ_q     <= '0;
      step_sum_q  <= '0;
    end else if (clear_i) begin
      phase_acc_q <= '0;
      integ_q     <= '0;
      step_sum_q  <= '0;
    end else begin
      if (loop_valid_q[1]) begin
        step_sum_q <= integ_q + gain_prod_q[LOOP_W-1:0];
      end
      if (loop_valid_q[2]) begin
        integ_q     <= integ_q + gain_prod_q[LOOP_W-1:0];
        phase_acc_q <= phase_acc_q + step_sum_q;
      end
    end
  end

  // ==========================================================================
  // Rotation
  // ==========================================================================

  logic        [   PHASE_W-1:0] total_phase_q;
  logic        [           9:0] trig_index;
  logic        [TRIG_IDX_W-1:0] trig_fine;
  logic                         trig_upper;
  logic        [ OCT_IDX_W-1:0] oct_index;
  logic                         oct_point;
  logic signed [          15:0] oct_cos;
  logic signed [          15:0] oct_sin;
  logic signed [          15:0] cos_base;
  logic signed [          15:0] sin_base;
  logic signed [          15:0] rot_sum;
  info_t                        info_q;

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

  assign rot_sum    = round16(pair_sum >>> 13);

  always_ff @(posedge clk_i) begin
    if (phase_q == PH_ISSUE) begin
      entry_symbol_q <= skid_out.symbol;
      entry_info_q   <= '{kind: skid_out.kind, ref_bits: skid_out.ref_bits, odd: skid_out.odd};
      total_phase_q  <= base_q + interp_q[SLOPE_W-1-:PHASE_W] + phase_acc_q[LOOP_W-1-:PHASE_W];
      rot_q_q        <= rot_sum;
      info_q         <= entry_info_q;
    end

    if (phase_q == PH_OUTPUT) begin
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
    end

    if (phase_q == PH_ROT_B) begin
      rot_i_q <= rot_sum;
    end
  end

  // ==========================================================================
  // Output and unique word
  // ==========================================================================

  assign out_valid_o = loop_valid_q[4] && (info_q.kind == KIND_DATA);
  assign out_symbol_o.i = rot_i_q;
  assign out_symbol_o.q = rot_q_q;
  assign uw_valid_o = loop_valid_q[4] && (info_q.kind == KIND_UW);
  assign uw_error_o = (rot_i_q[15] != info_q.ref_bits[0]) || (rot_q_q[15] != info_q.ref_bits[1]);

  // ==========================================================================
  // Decision
  // ==========================================================================

  logic        [15:0] abs_i_q;
  logic        [15:0] abs_q_q;
  logic        [15:0] abs_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sector tests compare the integer part of the products
  logic        [31:0] t22_prod;
  logic        [31:0] t30_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [15:0] i_t22_q;
  logic        [15:0] q_t22_q;
  logic        [15:0] i_t30_q;
  logic        [15:0] q_t30_q;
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
  logic        [31:0] ring_thr_q;
  logic signed [15:0] err_out_q;

  function automatic logic [15:0] magnitude(input logic signed [15:0] value);
    return value[15] ? 16'(-value) : 16'(value);
  endfunction

  function automatic logic signed [15:0] signed_ref(input logic negative,
                                                    input logic signed [15:0] value);
    return negative ? -value : value;
  endfunction

  // APSK ring threshold, the squared mean radius at OUT_AMP. The pair
  // squares it while the loop waits for the preamble estimate (run_q low),
  // since the bank of the slot is fixed from its first cycle.
  always_ff @(posedge clk_i) begin
    ring_half_q <= 16'((17'(apsk_r1_i) + 17'(apsk_r2_i)) >> (14 - OUT_AMP_LOG2 + 1));
    if (phase_q == PH_ROT_A && !run_q) begin
      ring_thr_q <= 32'(pair_sum);
    end
  end

  // The I magnitude is ready a cycle ahead of the Q magnitude, so one
  // multiplier per sector tangent serves both.
  assign abs_in   = (phase_q == PH_OUTPUT) ? abs_i_q : abs_q_q;
  assign t22_prod = abs_in * TAN_22P5;
  assign t30_prod = abs_in * TAN_30;

  // Sector tests
  assign axis     = abs_q_q < i_t22_q;
  assign vert     = abs_i_q < q_t22_q;
  assign near15   = abs_q_q < i_t30_q;
  assign near75   = abs_i_q < q_t30_q;

  always_ff @(posedge clk_i) begin
    if (phase_q == PH_ISSUE) begin
      abs_i_q <= magnitude(rot_i_q);
    end

    if (phase_q == PH_OUTPUT) begin
      dec_i_q   <= rot_i_q;
      dec_q_q   <= rot_q_q;
      abs_q_q   <= magnitude(rot_q_q);
      sum_iq_q  <= 17'(rot_i_q) + 17'(rot_q_q);
      dif_qi_q  <= 17'(rot_q_q) - 17'(rot_i_q);
      i_t22_q   <= t22_prod[31:16];
      i_t30_q   <= t30_prod[31:16];
      err_out_q <= round16(pair_sum >>> (OUT_AMP_LOG2 - 1));
    end

    if (phase_q == PH_ROT_A) begin
      q_t22_q    <= t22_prod[31:16];
      q_t30_q    <= t30_prod[31:16];
      mag2_q     <= 33'(pair_sum);
      bpsk_pos_q <= info_q.odd ? !dif_qi_q[16] : !sum_iq_q[16];
    end

    if (phase_q == PH_ROT_B) begin
      ref_i_q <= signed_ref(dec_i_q[15], REF_DIAG);
      ref_q_q <= signed_ref(dec_q_q[15], REF_DIAG);
      if (info_q.kind != KIND_DATA) begin
        ref_i_q <= signed_ref(info_q.ref_bits[0], REF_DIAG);
        ref_q_q <= signed_ref(info_q.ref_bits[1], REF_DIAG);
      end else begin
        unique case (mod_i)
          MOD_PI2BPSK: begin
            ref_i_q <= signed_ref(info_q.odd ? bpsk_pos_q : !bpsk_pos_q, REF_DIAG);
            ref_q_q <= signed_ref(!bpsk_pos_q, REF_DIAG);
          end
          MOD_8PSK: begin
            if (axis) begin
              ref_i_q <= signed_ref(dec_i_q[15], REF_MAG);
              ref_q_q <= '0;
            end else if (vert) begin
              ref_i_q <= '0;
              ref_q_q <= signed_ref(dec_q_q[15], REF_MAG);
            end
          end
          MOD_16APSK: begin
            if (mag2_q > 33'(ring_thr_q)) begin
              if (near15) begin
                ref_i_q <= signed_ref(dec_i_q[15], REF_C15);
                ref_q_q <= signed_ref(dec_q_q[15], REF_S15);
              end else if (near75) begin
                ref_i_q <= signed_ref(dec_i_q[15], REF_S15);
                ref_q_q <= signed_ref(dec_q_q[15], REF_C15);
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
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

  assign idle_o = !gain_busy_q && !skid_out_valid && (loop_valid_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(skid_no_overflow, gain_push |-> skid_in_ready)
  `PBD_ASSERT(err_no_overflow, loop_valid_q[LOOP_STAGES-1] |-> err_in_ready)
  `PBD_ASSERT(param_in_order, (par_valid_i && par_ready_o) |-> (par_seg_i == skid_out.seg))
  `PBD_ASSERT(issue_in_frame, issue |-> (phase_q == PH_ISSUE))
  `PBD_ASSERT_KNOWN(issue_known, issue)

endmodule
