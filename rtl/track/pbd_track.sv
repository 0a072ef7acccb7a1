// ============================================================================
// pbd_track.sv : pilot and decision-directed phase tracking, Es/N0, UW check
// ============================================================================

`include "pbd_assert.svh"

module pbd_track
  import pbd_pkg::*;
  import pbd_track_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_shadow_t [1:0] bank_i,
    input pbd_flush_t        flush_i,

    input  logic     ctx_valid_i,
    output logic     ctx_ready_o,
    input  pbd_ctx_t ctx_i,

    input  logic          sym_valid_i,
    output logic          sym_ready_o,
    input  pbd_sym_beat_t sym_i,

    // ctx.trk.amp: magnitude of a unit-energy point on sym_o (4096)
    // ctx.trk.nvar: noise variance over squared amplitude, Q2.14
    output logic     ctx_valid_o,
    input  logic     ctx_ready_i,
    output pbd_ctx_t ctx_o,

    // Data symbols only, phase corrected
    output logic          sym_valid_o,
    input  logic          sym_ready_i,
    output pbd_sym_beat_t sym_o,

    output pbd_stage_stat_t stat_o,
    // Busy only with flushed or finished items that wait for the next stage
    output logic            flush_wait_o
);

  localparam int unsigned OUT_DEPTH = 4;

  // The loop squares the ring threshold of a new bank only while its run
  // input is low, in a rotation phase after an output phase. After a switch
  // to the next slot the run input is held low long enough for one.
  localparam logic [2:0] LOOP_SETTLE = 3'd6;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RUN,
    ST_ABORT,
    ST_DRAIN
  } state_e;

  state_e      state_q;
  pbd_ctx_t    slot_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The bank also holds settings of other stages
  pbd_shadow_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        flushing;

  assign flushing = flush_i.start || flush_i.active;

  // ==========================================================================
  // Input slices
  // ==========================================================================

  // Both inputs pass a register slice, so that the ready outputs come from
  // flops. A context that waits in its slice during a flush is marked there
  // and is taken as if the flush were still on, because pbd_estim handed it
  // over with its stream still to come.
  logic          in_ctx_valid;
  logic          in_ctx_ready;
  pbd_ctx_t      in_ctx;
  logic          in_ctx_marked;
  logic          in_sym_valid;
  logic          in_sym_ready;
  pbd_sym_beat_t in_sym;

  pbd_skid #(
      .T(pbd_ctx_t)
  ) u_ctx_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mark_i     (flushing),
      .in_valid_i (ctx_valid_i),
      .in_ready_o (ctx_ready_o),
      .in_data_i  (ctx_i),
      .out_valid_o(in_ctx_valid),
      .out_ready_i(in_ctx_ready),
      .out_data_o (in_ctx),
      .out_mark_o (in_ctx_marked)
  );

  pbd_skid #(
      .T(pbd_sym_beat_t)
  ) u_sym_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mark_i     (1'b0),
      .in_valid_i (sym_valid_i),
      .in_ready_o (sym_ready_o),
      .in_data_i  (sym_i),
      .out_valid_o(in_sym_valid),
      .out_ready_i(in_sym_ready),
      .out_data_o (in_sym),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_mark_o ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Next slot
  // ==========================================================================

  // Once the input, the estimates and the anchors of a slot are done, the
  // next context is taken into slot_q, and its preamble goes through the
  // front units (input intake, statistics, estimates, anchors) while the
  // loop and the output finish the slot before. The fields of that slot
  // which the loop and the output read are held in the back registers.
  logic                  next_q;
  logic                  next_drop_q;
  logic                  front_free;
  logic                  early_take;
  logic                  switch_slot;
  logic                  back_start;
  logic                  clear_front;
  logic                  clear_back;
  logic                  back_epoch_q;
  pbd_mod_e              back_mod_q;
  pbd_pre_e              back_pre_q;
  logic                  back_pilots_q;
  logic     [NSYM_W-1:0] back_data_syms_q;

  assign cfg = bank_i[back_epoch_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_epoch_q     <= 1'b0;
      back_mod_q       <= pbd_mod_e'('0);
      back_pre_q       <= PRE_32;
      back_pilots_q    <= 1'b0;
      back_data_syms_q <= '0;
    end else if (back_start) begin
      back_epoch_q     <= switch_slot ? slot_q.epoch : in_ctx.epoch;
      back_mod_q       <= switch_slot ? slot_q.desc.modulation : in_ctx.desc.modulation;
      back_pre_q       <= switch_slot ? slot_q.desc.pre : in_ctx.desc.pre;
      back_pilots_q    <= switch_slot ? slot_q.desc.pilots : in_ctx.desc.pilots;
      back_data_syms_q <= switch_slot ? slot_q.code.data_syms : in_ctx.code.data_syms;
    end
  end

  // ==========================================================================
  // Input
  // ==========================================================================

  logic                         ctx_take;
  logic                         input_done_q;
  logic                         sym_take;
  logic                         sym_drop;
  logic                         sym_end;
  logic                         known_valid;
  logic          [         1:0] known_ref;
  logic                         known_first;
  logic                         known_end;
  logic                         known_long;
  logic                         known_full;
  logic                         known_anchor;
  logic          [CENTRE_W-1:0] known_centre;
  logic                         ent_valid;
  logic                         ent_ready;
  pbd_symbol_t                  ent_symbol;
  pbd_trk_kind_e                ent_kind;
  logic          [         1:0] ent_ref;
  logic                         ent_odd;
  logic          [   SEG_W-1:0] ent_seg;

  pbd_track_input u_input (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_front),
      .head_clear_i  (clear_back),
      .load_i        (ctx_take),
      .head_load_i   (back_start),
      .nsym_i        (in_ctx.desc.nsym),
      .pre_i         (in_ctx.desc.pre),
      .pilots_i      (back_pilots_q),
      .run_i         (state_q == ST_RUN),
      .drain_i       (state_q == ST_DRAIN),
      .done_i        (input_done_q),
      .pre_only_i    (next_q),
      .flushing_i    (flushing),
      .sym_valid_i   (in_sym_valid),
      .sym_ready_o   (in_sym_ready),
      .sym_i         (in_sym),
      .take_o        (sym_take),
      .end_o         (sym_end),
      .known_valid_o (known_valid),
      .known_ref_o   (known_ref),
      .known_first_o (known_first),
      .known_end_o   (known_end),
      .known_long_o  (known_long),
      .known_full_o  (known_full),
      .known_anchor_o(known_anchor),
      .known_centre_o(known_centre),
      .ent_valid_o   (ent_valid),
      .ent_ready_i   (ent_ready),
      .ent_symbol_o  (ent_symbol),
      .ent_kind_o    (ent_kind),
      .ent_ref_o     (ent_ref),
      .ent_odd_o     (ent_odd),
      .ent_seg_o     (ent_seg)
  );

  assign sym_drop = sym_take && in_sym.fin.drop;

  // ==========================================================================
  // Statistics, anchors and estimates
  // ==========================================================================

  logic        [   ACC_W-1:0] coherent;
  logic        [   ACC_W-1:0] noise_long;
  logic        [   ACC_W-1:0] noise_short;
  logic        [         8:0] blocks_long;
  logic        [         8:0] blocks_short;
  logic                       stats_idle;
  logic                       anchor_valid;
  logic signed [        15:0] anchor_x;
  logic signed [        15:0] anchor_y;
  logic        [CENTRE_W-1:0] anchor_centre;
  logic                       par_valid;
  logic                       par_ready;
  logic        [   SEG_W-1:0] par_seg;
  logic        [ PHASE_W-1:0] par_base;
  logic        [ SLOPE_W-1:0] par_acc;
  logic        [ SLOPE_W-1:0] par_step;
  logic                       anchor_idle;
  logic                       pre_done;
  logic                       end_done;
  logic        [  GAIN_W-1:0] gain_mant;
  logic        [ SHIFT_W-1:0] gain_shift;
  logic        [        15:0] nvar;
  logic signed [        15:0] esn0;
  logic                       pre_started_q;
  logic                       end_started_q;
  logic                       start_pre;
  logic                       start_end;

  pbd_track_stats u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_front),
      .valid_i        (known_valid),
      .symbol_i       (in_sym.symbol),
      .ref_i          (known_ref),
      .first_i        (known_first),
      .end_i          (known_end),
      .long_i         (known_long),
      .full_i         (known_full),
      .anchor_i       (known_anchor),
      .centre_i       (known_centre),
      .coherent_o     (coherent),
      .noise_long_o   (noise_long),
      .noise_short_o  (noise_short),
      .blocks_long_o  (blocks_long),
      .blocks_short_o (blocks_short),
      .idle_o         (stats_idle),
      .anchor_valid_o (anchor_valid),
      .anchor_x_o     (anchor_x),
      .anchor_y_o     (anchor_y),
      .anchor_centre_o(anchor_centre)
  );

  pbd_track_anchor u_anchor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_front),
      .pilots_i       (slot_q.desc.pilots),
      .anchor_valid_i (anchor_valid),
      .anchor_x_i     (anchor_x),
      .anchor_y_i     (anchor_y),
      .anchor_centre_i(anchor_centre),
      .par_valid_o    (par_valid),
      .par_ready_i    (par_ready),
      .par_seg_o      (par_seg),
      .par_base_o     (par_base),
      .par_acc_o      (par_acc),
      .par_step_o     (par_step),
      .idle_o         (anchor_idle)
  );

  // The preamble totals are complete once every preamble block has landed,
  // and the first later block lands at least 16 symbols afterwards.
  assign start_pre = (state_q == ST_RUN) && !pre_started_q
                   && (blocks_long == 9'({2'd0, slot_q.desc.pre} + 3'd1) <<< 1);
  assign start_end = (state_q == ST_RUN) && input_done_q && pre_done && !end_started_q
                   && stats_idle && !start_pre && !next_q;

  pbd_track_est u_est (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_front),
      .pre_i         (slot_q.desc.pre),
      .start_pre_i   (start_pre),
      .start_end_i   (start_end),
      .coherent_i    (coherent),
      .noise_long_i  (noise_long),
      .noise_short_i (noise_short),
      .blocks_long_i (blocks_long),
      .blocks_short_i(blocks_short),
      .pre_done_o    (pre_done),
      .gain_mant_o   (gain_mant),
      .gain_shift_o  (gain_shift),
      .nvar_o        (nvar),
      .end_done_o    (end_done),
      .esn0_o        (esn0)
  );

  // ==========================================================================
  // Phase correction
  // ==========================================================================

  logic                                  ctx_sent_q;
  logic                                  loop_out_valid;
  pbd_symbol_t                           loop_out;
  logic                                  uw_valid;
  logic                                  uw_error;
  logic                                  loop_idle;
  logic        [                    3:0] out_free;
  logic                                  out_in_ready;
  logic        [$clog2(OUT_DEPTH+1)-1:0] out_count;

  assign out_free = 4'(OUT_DEPTH) - 4'(out_count);

  // The estimator may already hold the next slot's gain, so the loop reads a
  // copy that stands still while the next slot is in the front units.
  logic [ GAIN_W-1:0] loop_gain_mant_q;
  logic [SHIFT_W-1:0] loop_gain_shift_q;
  logic [       15:0] loop_nvar_q;
  logic [        2:0] settle_q;
  logic               loop_run;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_gain_mant_q  <= '0;
      loop_gain_shift_q <= '0;
      loop_nvar_q       <= '0;
      settle_q          <= '0;
    end else begin
      if (!next_q) begin
        loop_gain_mant_q  <= gain_mant;
        loop_gain_shift_q <= gain_shift;
        loop_nvar_q       <= nvar;
      end
      if (back_start) begin
        settle_q <= LOOP_SETTLE;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 3'd1;
      end
    end
  end

  assign loop_run = next_q || (pre_done && ctx_sent_q && (settle_q == '0));

  pbd_track_loop u_loop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_back),
      .mod_i       (back_mod_q),
      .pre_i       (back_pre_q),
      .pilots_i    (back_pilots_q),
      .kp_i        (cfg.loop_kp),
      .ki_i        (cfg.loop_ki),
      .apsk_r1_i   (cfg.apsk_r1),
      .apsk_r2_i   (cfg.apsk_r2),
      .gain_mant_i (loop_gain_mant_q),
      .gain_shift_i(loop_gain_shift_q),
      .nvar_i      (loop_nvar_q),
      .run_i       (loop_run),
      .ent_valid_i (ent_valid),
      .ent_ready_o (ent_ready),
      .ent_symbol_i(ent_symbol),
      .ent_kind_i  (ent_kind),
      .ent_ref_i   (ent_ref),
      .ent_odd_i   (ent_odd),
      .ent_seg_i   (ent_seg),
      .par_valid_i (par_valid),
      .par_ready_o (par_ready),
      .par_seg_i   (par_seg),
      .par_base_i  (par_base),
      .par_acc_i   (par_acc),
      .par_step_i  (par_step),
      .out_free_i  (out_free),
      .out_valid_o (loop_out_valid),
      .out_symbol_o(loop_out),
      .uw_valid_o  (uw_valid),
      .uw_error_o  (uw_error),
      .idle_o      (loop_idle)
  );

  // ==========================================================================
  // Slot control
  // ==========================================================================

  logic                       ctx_out_valid_q;
  pbd_reason_e                out_reason_q;
  logic                       out_ecc_corrected_q;
  logic                       out_ecc_uncorrectable_q;
  pbd_trk_res_t               out_trk_q;
  logic                       ctx_loaded_q;
  logic                       drain_q;
  pbd_end_t                   fin_q;
  logic          [NSYM_W-1:0] out_index_q;
  logic                       hold_valid_q;
  pbd_symbol_t                hold_q;
  logic          [       4:0] uw_count_q;
  logic          [       4:0] uw_errors_q;
  logic                       out_push;
  pbd_sym_beat_t              out_beat;
  logic                       ctx_give;
  logic                       take_flushed;
  logic                       finish;
  logic                       abort;
  logic                       end_beat;
  pbd_end_t                   flush_fin;
  pbd_fin_res_t               result;
  logic                       loop_last;

  // A marked context is never taken early, since it ends as a flushed one
  assign in_ctx_ready = ((state_q == ST_IDLE) || (front_free && !in_ctx_marked))
                      && !ctx_out_valid_q;
  assign ctx_take = in_ctx_valid && in_ctx_ready;
  assign take_flushed = flushing || in_ctx_marked;
  assign early_take = ctx_take && (state_q == ST_RUN);
  assign ctx_give = ctx_valid_o && ctx_ready_i;
  assign ctx_valid_o = ctx_out_valid_q;

  // The outgoing context is the held slot with the fields that this stage
  // sets. The slot register changes only while no context is presented.
  always_comb begin
    ctx_o                   = slot_q;
    ctx_o.reason            = out_reason_q;
    ctx_o.ecc_corrected     = out_ecc_corrected_q;
    ctx_o.ecc_uncorrectable = out_ecc_uncorrectable_q;
    ctx_o.trk               = out_trk_q;
  end
  assign loop_last = (out_index_q == back_data_syms_q - 1'b1);

  assign flush_fin = '{
          drop: 1'b1,
          reason: RSN_FLUSH,
          ecc_corrected: 1'b0,
          ecc_uncorrectable: 1'b0,
          fin: '0
      };

  assign result = '{
          esn0_valid: 1'b1,
          esn0: esn0,
          uw_errors: uw_errors_q,
          uw_ok: (uw_errors_q <= cfg.uw_thr)
      };

  // A flush in the cycle of the slot end takes the abort path alone, since
  // both would otherwise push a last beat for the same slot.
  assign finish = (state_q == ST_RUN) && (input_done_q || next_q) && (end_done || next_q)
                && (uw_count_q == 5'd16) && hold_valid_q && out_in_ready && loop_idle
                && (anchor_idle || next_q) && !flushing;
  assign abort = (state_q == ST_RUN) && ((sym_drop && !next_q) || flushing);

  assign front_free = (state_q == ST_RUN) && !next_q && input_done_q && end_done && anchor_idle
                    && !par_valid && ctx_sent_q && !flushing && !finish;
  assign switch_slot = finish && next_q;
  assign back_start = (ctx_take && (state_q == ST_IDLE)) || switch_slot;
  assign clear_front = (state_q != ST_RUN) || early_take;
  assign clear_back = (state_q != ST_RUN) || switch_slot;

  // A drop or flush before ctx_o is presented turns into a reason on the
  // context, so the link carries no data for that slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q                 <= ST_IDLE;
      slot_q                  <= '0;
      ctx_out_valid_q         <= 1'b0;
      out_reason_q            <= RSN_NONE;
      out_ecc_corrected_q     <= 1'b0;
      out_ecc_uncorrectable_q <= 1'b0;
      out_trk_q               <= '0;
      ctx_loaded_q            <= 1'b0;
      ctx_sent_q              <= 1'b0;
      drain_q                 <= 1'b0;
      fin_q                   <= '0;
      input_done_q            <= 1'b0;
      pre_started_q           <= 1'b0;
      end_started_q           <= 1'b0;
      next_q                  <= 1'b0;
      next_drop_q             <= 1'b0;
    end else begin
      if (ctx_give) begin
        ctx_out_valid_q <= 1'b0;
        ctx_sent_q      <= 1'b1;
      end

      // New context, with no stream behind it if it carries a reason
      if (ctx_take) begin
        slot_q                  <= in_ctx;
        input_done_q            <= (in_ctx.reason != RSN_NONE);
        pre_started_q           <= 1'b0;
        end_started_q           <= 1'b0;
        out_reason_q            <= in_ctx.reason;
        out_ecc_corrected_q     <= in_ctx.ecc_corrected;
        out_ecc_uncorrectable_q <= in_ctx.ecc_uncorrectable;
        out_trk_q               <= in_ctx.trk;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (ctx_take) begin
            ctx_loaded_q <= 1'b0;
            ctx_sent_q   <= 1'b0;
            if (in_ctx.reason != RSN_NONE || take_flushed) begin
              ctx_out_valid_q <= 1'b1;
              if (take_flushed && in_ctx.reason == RSN_NONE) begin
                out_reason_q <= RSN_FLUSH;
                state_q      <= ST_DRAIN;
              end
            end else begin
              state_q <= ST_RUN;
            end
          end
        end

        ST_RUN: begin
          if (start_pre) begin
            pre_started_q <= 1'b1;
          end
          if (start_end) begin
            end_started_q <= 1'b1;
          end
          if (early_take) begin
            next_q      <= 1'b1;
            next_drop_q <= 1'b0;
          end

          // A next stream can end here only by a drop in its preamble, which
          // becomes the reason on its context.
          if (sym_end && next_q) begin
            input_done_q            <= 1'b1;
            next_drop_q             <= in_sym.fin.drop;
            out_reason_q            <= in_sym.fin.reason;
            out_ecc_corrected_q     <= slot_q.ecc_corrected || in_sym.fin.ecc_corrected;
            out_ecc_uncorrectable_q <= slot_q.ecc_uncorrectable || in_sym.fin.ecc_uncorrectable;
          end else if (sym_end) begin
            input_done_q <= 1'b1;
            fin_q        <= in_sym.fin;
          end

          if (pre_done && !ctx_loaded_q && !abort) begin
            ctx_loaded_q    <= 1'b1;
            out_trk_q       <= '{amp: OUT_AMP, nvar: nvar};
            ctx_out_valid_q <= 1'b1;
          end

          if (abort) begin
            fin_q   <= flushing ? flush_fin : in_sym.fin;
            drain_q <= flushing && !sym_end && !input_done_q && !next_q;
            if (ctx_loaded_q) begin
              state_q <= ST_ABORT;
            end else begin
              out_reason_q <= flushing ? RSN_FLUSH : in_sym.fin.reason;
              out_ecc_corrected_q <= slot_q.ecc_corrected || (!flushing && in_sym.fin.ecc_corrected);
              out_ecc_uncorrectable_q <= slot_q.ecc_uncorrectable
                                       || (!flushing && in_sym.fin.ecc_uncorrectable);
              ctx_out_valid_q <= 1'b1;
              state_q <= (flushing && !sym_end && !input_done_q) ? ST_DRAIN : ST_IDLE;
            end
          end else if (switch_slot) begin
            // The next slot moves to the loop and the output. One that
            // carries a reason or lost its stream is passed on at once.
            next_q       <= 1'b0;
            ctx_loaded_q <= 1'b0;
            ctx_sent_q   <= 1'b0;
            if (slot_q.reason != RSN_NONE || next_drop_q) begin
              ctx_out_valid_q <= 1'b1;
              state_q         <= ST_IDLE;
            end
          end else if (finish) begin
            state_q <= ST_IDLE;
          end
        end

        // A flush that meets a next slot marks it as flushed once the end
        // beat of the slot before has left, unless it already has a reason.
        ST_ABORT: begin
          if (!ctx_out_valid_q && out_in_ready) begin
            state_q <= drain_q ? ST_DRAIN : ST_IDLE;
            if (next_q) begin
              next_q          <= 1'b0;
              ctx_out_valid_q <= 1'b1;
              if (out_reason_q == RSN_NONE) begin
                out_reason_q <= RSN_FLUSH;
              end
              if (!input_done_q) begin
                state_q <= ST_DRAIN;
              end
            end
          end
        end

        ST_DRAIN: begin
          if (in_sym_valid && (in_sym.last || in_sym.fin.drop)) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  assign end_beat = (state_q == ST_ABORT) && !ctx_out_valid_q && out_in_ready;

  always_comb begin
    out_push = 1'b0;
    out_beat = '{symbol: loop_out, index: out_index_q, last: 1'b0, fin: '0};
    if (end_beat) begin
      out_push = 1'b1;
      out_beat = '{symbol: '0, index: out_index_q, last: 1'b1, fin: fin_q};
    end else if (finish) begin
      out_push         = 1'b1;
      out_beat.symbol  = hold_q;
      out_beat.index   = out_index_q - 1'b1;
      out_beat.last    = 1'b1;
      out_beat.fin     = fin_q;
      out_beat.fin.fin = result;
    end else if (loop_out_valid && !loop_last && (state_q == ST_RUN)) begin
      out_push = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q  <= '0;
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
      uw_count_q   <= '0;
      uw_errors_q  <= '0;
    end else if (state_q == ST_IDLE || switch_slot) begin
      out_index_q  <= '0;
      hold_valid_q <= 1'b0;
      uw_count_q   <= '0;
      uw_errors_q  <= '0;
    end else if (state_q == ST_RUN) begin
      if (loop_out_valid) begin
        out_index_q <= out_index_q + 1'b1;
        if (loop_last) begin
          hold_valid_q <= 1'b1;
          hold_q       <= loop_out;
        end
      end
      if (uw_valid) begin
        uw_count_q  <= uw_count_q + 1'b1;
        uw_errors_q <= uw_errors_q + 5'(uw_error);
      end
    end
  end

  logic          queue_valid;
  logic          queue_ready;
  pbd_sym_beat_t queue_beat;

  pbd_fifo #(
      .T    (pbd_sym_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_beat),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_beat),
      .count_o    (out_count)
  );

  // The loop counts its credits against the queue alone, and the slice
  // behind it gives the link a flop on every output
  pbd_skid #(
      .T(pbd_sym_beat_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mark_i     (1'b0),
      .in_valid_i (queue_valid),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_beat),
      .out_valid_o(sym_valid_o),
      .out_ready_i(sym_ready_i),
      .out_data_o (sym_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_mark_o ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Stage status
  // ==========================================================================

  // Items in the slices count as held by this stage. An offered output
  // counts as progress whether pbd_demap takes it or not.
  pbd_stage_stat_t stat;
  logic            flush_wait;
  pbd_stage_stat_t stat_q;
  logic            flush_wait_q;

  assign stat.busy     = (state_q != ST_IDLE) || ctx_out_valid_q || queue_valid || sym_valid_o
                       || in_ctx_valid || in_sym_valid;
  assign stat.progress = ctx_take || sym_take || ctx_valid_o || sym_valid_o;

  // In ST_IDLE and ST_ABORT a flushed stage only waits for pbd_demap to take
  // marked contexts, the context of an abandoned slot ahead of its end beat,
  // or symbols of a slot that pbd_demap abandons. A context in the input
  // slice is marked and waits for the stage. Neither state reads flush_i,
  // so the flush may end while they wait.
  assign flush_wait = flushing && stat.busy && (state_q == ST_IDLE || state_q == ST_ABORT);

  // Both leave one cycle late, as the status of every stage does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q       <= '0;
      flush_wait_q <= 1'b0;
    end else begin
      stat_q       <= stat;
      flush_wait_q <= flush_wait;
    end
  end

  assign stat_o       = stat_q;
  assign flush_wait_o = flush_wait_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_HANDSHAKE(ctx_out_hold, ctx_valid_o, ctx_ready_i, ctx_o)
  `PBD_ASSERT_HANDSHAKE(sym_out_hold, sym_valid_o, sym_ready_i, sym_o)
  `PBD_ASSERT(output_wait_progress,
              ((ctx_valid_o && !ctx_ready_i) || (sym_valid_o && !sym_ready_i)) |-> stat.progress)
  `PBD_ASSERT_KNOWN(ctx_valid_known, ctx_valid_o)
  `PBD_ASSERT_KNOWN(sym_valid_known, sym_valid_o)
  `PBD_ASSERT(out_no_overflow, out_push |-> out_in_ready)
  `PBD_ASSERT(one_end_per_slot, (out_push && out_beat.last) |=> (state_q != ST_ABORT))
  `PBD_ASSERT(scale_after_estimate, (ent_valid && ent_ready) |-> (pre_done || next_q))
  `PBD_ASSERT(next_after_input, early_take |-> (input_done_q && end_done && !next_q))
  `PBD_ASSERT(next_no_ctx_out, next_q |-> !ctx_out_valid_q)

  // A stage that waits for the flush end holds no unmarked data context
  // except one whose flushed end beat is still to come, and takes no symbol
  `PBD_ASSERT(flush_wait_busy, flush_wait |-> (flushing && stat.busy))
  `PBD_ASSERT(flush_wait_marked,
              (flush_wait && ctx_valid_o) |-> ((ctx_o.reason != RSN_NONE) || (state_q == ST_ABORT)))
  `PBD_ASSERT(flush_wait_no_take, flush_wait |-> !in_sym_ready)
  `PBD_ASSERT(marked_taken_flushed, (ctx_take && in_ctx_marked) |-> (state_q == ST_IDLE))
  `PBD_COVER(flush_wait_ctx_held, flush_wait && ctx_valid_o && !ctx_ready_i)
  `PBD_COVER(marked_taken_after_flush, ctx_take && in_ctx_marked && !flushing)

endmodule
