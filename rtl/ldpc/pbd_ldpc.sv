// ============================================================================
// pbd_ldpc.sv : 128-lane layered min-sum LDPC decoder, one block per job
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  pbd_shadow_t [1:0] bank_i,
    input  pbd_flush_t        flush_i,
    // Only the slot of a drop matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pbd_drop_t         drop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              scrub_tick_i,
    output logic              init_done_o,

    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  pbd_dec_job_t job_i,

    // LLR store, decoder side
    output pbd_llr_rd_t rd_o,
    input pbd_llr_dec_rsp_t rsp_i,
    output pbd_llr_wr_t wr_o,
    output pbd_release_t release_o,

    // Block results and slot ends, a decoded block followed by its beats
    output logic          ctx_valid_o,
    input  logic          ctx_ready_i,
    output pbd_dec_item_t ctx_o,
    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output pbd_pay_beat_t pay_o,

    output pbd_ecc_event_t [LDPC_ECC_RAMS-1:0] ecc_o,
    output pbd_stage_stat_t stat_o,
    output logic idle_o
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_DECODE,
    ST_CHECK,
    ST_COLLECT_WAIT,
    ST_COLLECT,
    ST_PASS
  } state_e;

  // ==========================================================================
  // Job state
  // ==========================================================================

  state_e                     state_q;
  state_e                     state_d;
  pbd_ctx_t                   ctx_q;
  logic                       buf_q;
  logic     [       CB_W-1:0] block_q;
  logic                       slot_end_q;
  logic                       crc24b_q;
  logic                       bg2_q;
  logic     [            2:0] ils_q;
  logic     [       ZC_W-1:0] zc_q;
  logic     [        K_W-1:0] kprime_q;
  logic     [LAYER_CNT_W-1:0] layers_q;
  logic     [     ITER_W-1:0] max_iter_q;
  logic                       early_stop_q;
  logic     [      LANES-1:0] lane_mask_q;
  logic                       setup_started_q;
  logic                       ecc_corrected_q;
  logic                       ecc_uncorrectable_q;
  logic                       syndrome_ok_q;
  logic                       flush_mark_q;
  logic                       drop_mark_q;
  logic     [     ITER_W-1:0] iters_done_q;
  logic                       erase_seen_q;
  logic                       stop_hit;
  logic                       init_done;
  logic                       kill;
  logic                       accept;
  logic                       real_job;
  logic                       job_holds;
  logic                       job_dropped;
  logic                       flushing;
  logic                       drop_hit;
  logic                       abandon;
  logic     [     ITER_W-1:0] job_max_iter;
  logic                       job_early_stop;
  logic     [LAYER_CNT_W-1:0] job_layers;
  logic     [LAYER_CNT_W-1:0] layer_limit;

  assign flushing = flush_i.start || flush_i.active;
  assign accept = job_valid_i && job_ready_o;
  assign job_holds = job_i.ctx.buf_valid && !job_i.slot_end;
  assign job_dropped = drop_i.valid && (drop_i.seq == job_i.ctx.seq);
  assign real_job = job_holds && !job_i.flushed && !job_dropped && (job_i.ctx.reason == RSN_NONE)
                  && !flushing;
  assign drop_hit = drop_i.valid && (drop_i.seq == ctx_q.seq);
  assign job_max_iter = bank_i[job_i.ctx.epoch].max_iter;
  assign job_early_stop = bank_i[job_i.ctx.epoch].early_stop;
  assign layer_limit = job_i.ctx.code.bg2 ? LAYER_CNT_W'(BG2_LAYER_MAX)
                                          : LAYER_CNT_W'(BG1_LAYER_MAX);

  always_comb begin
    job_layers = job_i.ctx.code.layers;
    if (job_layers < LAYER_CNT_W'(CORE_LAYERS)) begin
      job_layers = LAYER_CNT_W'(CORE_LAYERS);
    end else if (job_layers > layer_limit) begin
      job_layers = layer_limit;
    end
  end

  // ==========================================================================
  // Shift table
  // ==========================================================================

  logic                        shift_init_done;
  logic                        shift_done;
  logic                        shift_start;
  pbd_ldpc_rot_t               shift_rot;
  pbd_ecc_event_t              shift_rd_ecc;
  pbd_ecc_event_t              shift_ecc;
  logic           [EDGE_W-1:0] edges;
  logic                        s1_valid_q;
  pbd_ldpc_edge_t              s1_edge_q;

  // The reduced table is kept while the graph, lifting size and layer count
  // stay, so only the first block of a burst waits for it
  typedef struct packed {
    logic                   bg2;
    logic [2:0]             ils;
    logic [ZC_W-1:0]        zc;
    logic [LAYER_CNT_W-1:0] layers;
  } table_key_t;

  table_key_t table_key_q;
  table_key_t job_key;
  logic       table_valid_q;
  logic       table_hit_q;

  assign job_key.bg2    = job_i.ctx.code.bg2;
  assign job_key.ils    = job_i.ctx.code.ils;
  assign job_key.zc     = job_i.ctx.code.zc;
  assign job_key.layers = job_layers;

  assign shift_start    = (state_q == ST_SETUP) && !setup_started_q && !table_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_valid_q <= 1'b0;
      table_hit_q   <= 1'b0;
      table_key_q   <= '0;
    end else begin
      if (accept) begin
        table_hit_q <= table_valid_q && (table_key_q == job_key);
      end
      if (shift_start) begin
        table_valid_q <= 1'b0;
        table_key_q   <= {bg2_q, ils_q, zc_q, layers_q};
      end else if ((state_q == ST_SETUP) && setup_started_q && shift_done && !kill) begin
        table_valid_q <= 1'b1;
      end
      // A flipped entry would stay in the table and flag every later job, so
      // the next job fills the table again after any error a decode reads
      if (shift_rd_ecc.corrected || shift_rd_ecc.uncorrectable || shift_ecc.uncorrectable) begin
        table_valid_q <= 1'b0;
      end
    end
  end

  pbd_ldpc_shift u_shift (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .scrub_tick_i(scrub_tick_i),
      .init_done_o (shift_init_done),
      .start_i     (shift_start),
      .bg2_i       (bg2_q),
      .ils_i       (ils_q),
      .zc_i        (zc_q),
      .edges_i     (edges),
      .done_o      (shift_done),
      .rd_en_i     (s1_valid_q && (s1_edge_q.mode != MODE_COLLECT)),
      .rd_addr_i   (s1_edge_q.edge_addr),
      .rd_rot_o    (shift_rot),
      .rd_ecc_o    (shift_rd_ecc),
      .ecc_o       (shift_ecc)
  );

  // ==========================================================================
  // Layer scheduler
  // ==========================================================================

  logic                       walk;
  pbd_ldpc_mode_e             mode;
  logic                       issue;
  pbd_ldpc_edge_t             issue_edge;
  logic           [ROW_W-1:0] issue_row;
  logic                       walk_done;
  logic                       rows_done;
  logic                       upd_pop;
  logic                       upd_layer_done;
  logic                       upd_clear_valid;
  logic           [COL_W-1:0] upd_clear_col;
  logic                       row_pop;

  assign walk = (state_q == ST_DECODE) || (state_q == ST_CHECK) || (state_q == ST_COLLECT);
  assign mode = (state_q == ST_CHECK)   ? MODE_CHECK
              : (state_q == ST_COLLECT) ? MODE_COLLECT : MODE_DECODE;

  pbd_ldpc_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill),
      .walk_i       (walk),
      .restart_i    (state_q != state_d),
      .mode_i       (mode),
      .ils_i        (ils_q),
      .bg2_i        (bg2_q),
      .zc_i         (zc_q),
      .kprime_i     (kprime_q),
      .layers_i     (layers_q),
      .max_iter_i   (max_iter_q),
      .edges_o      (edges),
      .pop_i        (upd_pop),
      .layer_done_i (upd_layer_done),
      .clear_valid_i(upd_clear_valid),
      .clear_col_i  (upd_clear_col),
      .row_pop_i    (row_pop),
      .issue_o      (issue),
      .issue_edge_o (issue_edge),
      .issue_row_o  (issue_row),
      .walk_done_o  (walk_done),
      .rows_done_o  (rows_done)
  );

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  logic                       s2_valid_q;
  pbd_ldpc_edge_t             s2_edge_q;
  logic                       s3_valid_q;
  pbd_ldpc_edge_t             s3_edge_q;
  logic                       s4_valid_q;
  pbd_ldpc_edge_t             s4_edge_q;
  pbd_ldpc_rot_t              s4_back_q;
  pbd_ldpc_app_t              s4_app_q;
  pbd_ldpc_app_t              s3_rotated;
  pbd_ldpc_rot_t              s3_back;
  logic           [ROW_W-1:0] s1_row_q;
  logic           [LANES-1:0] rsp_hard;
  logic           [LANES-1:0] collect_hard;
  logic           [      1:0] rd_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else if (kill) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q && (s3_edge_q.mode != MODE_COLLECT);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_edge_q <= issue_edge;
      s1_row_q  <= issue_row;
    end
    if (s1_valid_q) begin
      s2_edge_q <= s1_edge_q;
    end
    if (s2_valid_q) begin
      s3_edge_q <= s2_edge_q;
    end
    if (s3_valid_q) begin
      s4_edge_q <= s3_edge_q;
      s4_back_q <= s3_back;
      s4_app_q  <= s3_rotated;
    end
  end

  // A kill clears the pipeline, but reads already issued still return and
  // the store counts their ECC errors, so the slot takes their flags too.
  // A new job clears the track, so late flags stay with the job before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_flight_q <= '0;
    end else if (accept) begin
      rd_flight_q <= '0;
    end else begin
      rd_flight_q <= {rd_flight_q[0], s1_valid_q};
    end
  end

  // A read in a flush start cycle still meets a buffer that the store holds
  // for the decoder, and the kill clears s1 for the next cycle
  assign rd_o.valid   = s1_valid_q;
  assign rd_o.buf_idx = buf_q;
  assign rd_o.row     = s1_row_q;

  pbd_ldpc_rotate #(
      .W(APP_W)
  ) u_rotate (
      .data_i(rsp_i.data),
      .rot_i (shift_rot),
      .data_o(s3_rotated)
  );

  // Rotation by Zc - s undoes the rotation by s
  always_comb begin
    if (shift_rot.a == '0) begin
      s3_back.a = '0;
      s3_back.b = zc_q;
    end else begin
      s3_back.a = shift_rot.b[SHIFT_W-1:0];
      s3_back.b = ZC_W'(shift_rot.a);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rsp_hard
    assign rsp_hard[lane] = rsp_i.data[lane][APP_W-1];
  end

  // ==========================================================================
  // Erased LLR words
  // ==========================================================================

  // The lanes of an uncorrectable word take the layer's previous message as
  // their value, and their old messages are not subtracted until that layer
  // comes round again, so they are rebuilt from check messages alone. Zero
  // alone would keep subtracting messages the value no longer holds.
  localparam int unsigned WORD_LANES = LANES / LLR_WORDS;

  logic                      erase_valid_q;
  logic [    COL_W-1:0]      erase_col_q;
  logic [   EDGE_W-1:0]      erase_edge_q;
  logic [LLR_WORDS-1:0]      erase_words_q;
  logic                      s3_decode;
  logic [LLR_WORDS-1:0]      s3_erased;
  logic                      erase_follow;
  logic                      erase_return;
  logic                      erase_start;
  logic [    LANES-1:0][1:0] s3_marks_row;
  logic [    LANES-1:0][1:0] s3_marks;
  logic [    LANES-1:0]      s4_erased_q;
  logic [    LANES-1:0]      s4_follow_q;

  assign s3_decode    = s3_valid_q && (s3_edge_q.mode == MODE_DECODE);
  assign s3_erased    = s3_decode ? rsp_i.erased : '0;
  assign erase_follow = s3_decode && erase_valid_q && (s3_edge_q.col == erase_col_q);
  assign erase_return = erase_follow && (s3_edge_q.edge_addr == erase_edge_q);
  assign erase_start  = (s3_erased != '0) && (!erase_valid_q || erase_return);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s3_marks_row[lane][0] = s3_erased[lane/WORD_LANES];
      s3_marks_row[lane][1] = erase_follow && !erase_return && erase_words_q[lane/WORD_LANES]
                            && !s3_erased[lane/WORD_LANES];
    end
  end

  pbd_ldpc_rotate #(
      .W(2)
  ) u_rotate_marks (
      .data_i(s3_marks_row),
      .rot_i (shift_rot),
      .data_o(s3_marks)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_valid_q <= 1'b0;
    end else if (kill || accept) begin
      erase_valid_q <= 1'b0;
    end else if (erase_start) begin
      erase_valid_q <= 1'b1;
    end else if (erase_return) begin
      erase_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (erase_start) begin
      erase_col_q   <= s3_edge_q.col;
      erase_edge_q  <= s3_edge_q.edge_addr;
      erase_words_q <= s3_erased;
    end
    if (s3_valid_q) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s4_erased_q[lane] <= s3_marks[lane][0];
        s4_follow_q[lane] <= s3_marks[lane][1];
      end
    end
  end

  // ==========================================================================
  // Check-node and update units
  // ==========================================================================

  logic                       check_init_done;
  logic                       update_init_done;
  logic                       q_valid;
  pbd_ldpc_qctl_t             q_ctl;
  pbd_ldpc_app_t              q_data;
  logic           [LANES-1:0] q_old;
  logic                       rec_valid;
  pbd_ldpc_rec_t              rec;
  logic                       upd_iter_done;
  logic                       upd_iter_clean;
  pbd_llr_wr_t                upd_wr;
  pbd_ecc_event_t             check_rd_ecc;
  pbd_ecc_event_t [      1:0] check_ecc;
  pbd_ecc_event_t             update_rd_ecc;
  pbd_ecc_event_t             update_ecc;

  pbd_ldpc_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .scrub_tick_i(scrub_tick_i),
      .init_done_o (check_init_done),
      .rd_valid_i  (s2_valid_q && (s2_edge_q.mode == MODE_DECODE) && !s2_edge_q.fresh),
      .rd_edge_i   (s2_edge_q.edge_addr),
      .rd_layer_i  (s2_edge_q.layer),
      .in_valid_i  (s4_valid_q),
      .in_edge_i   (s4_edge_q),
      .in_back_i   (s4_back_q),
      .in_app_i    (s4_app_q),
      .in_erased_i (s4_erased_q),
      .in_follow_i (s4_follow_q),
      .q_valid_o   (q_valid),
      .q_ctl_o     (q_ctl),
      .q_data_o    (q_data),
      .q_old_o     (q_old),
      .rec_valid_o (rec_valid),
      .rec_o       (rec),
      .rd_ecc_o    (check_rd_ecc),
      .ecc_o       (check_ecc)
  );

  pbd_ldpc_update u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill),
      .scrub_tick_i (scrub_tick_i),
      .init_done_o  (update_init_done),
      .buf_idx_i    (buf_q),
      .lane_mask_i  (lane_mask_q),
      .q_valid_i    (q_valid),
      .q_ctl_i      (q_ctl),
      .q_data_i     (q_data),
      .q_old_i      (q_old),
      .rec_valid_i  (rec_valid),
      .rec_i        (rec),
      .pop_o        (upd_pop),
      .layer_done_o (upd_layer_done),
      .clear_valid_o(upd_clear_valid),
      .clear_col_o  (upd_clear_col),
      .iter_done_o  (upd_iter_done),
      .iter_clean_o (upd_iter_clean),
      .wr_o         (upd_wr),
      .rd_ecc_o     (update_rd_ecc),
      .ecc_o        (update_ecc)
  );

  assign wr_o = upd_wr;

  // ==========================================================================
  // Final syndrome pass
  // ==========================================================================

  logic [LANES-1:0] check_parity_q;
  logic [LANES-1:0] check_parity_d;
  logic [LANES-1:0] check_hard;
  logic             check_fail_q;
  logic             check_pass;

  assign check_pass = s4_valid_q && (s4_edge_q.mode == MODE_CHECK);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      check_hard[lane] = s4_app_q[lane][APP_W-1];
    end
    check_parity_d = s4_edge_q.first ? check_hard : (check_parity_q ^ check_hard);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_fail_q <= 1'b0;
    end else if (state_q == ST_DECODE) begin
      check_fail_q <= 1'b0;
    end else if (check_pass && s4_edge_q.last && ((check_parity_d & lane_mask_q) != '0)) begin
      check_fail_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_pass) begin
      check_parity_q <= check_parity_d;
    end
  end

  // ==========================================================================
  // Packing and output
  // ==========================================================================

  logic          pack_start;
  logic          pack_done;
  logic          pack_crc_ok;
  logic          pack_busy;
  logic          pack_busy_next;
  logic          send;
  pbd_dec_item_t send_item;
  logic          collect_done;
  logic          read_idle;

  assign read_idle = !s1_valid_q && !s2_valid_q && !s3_valid_q && !s4_valid_q;
  assign pack_start = (state_q == ST_COLLECT_WAIT) && !pack_busy;
  assign collect_done = (state_q == ST_COLLECT) && rows_done && read_idle && pack_done
                      && !flush_i.start;

  pbd_ldpc_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill),
      .start_i    (pack_start),
      .kprime_i   (kprime_q),
      .zc_i       (zc_q),
      .crc24b_i   (crc24b_q),
      .row_valid_i(s3_valid_q && (s3_edge_q.mode == MODE_COLLECT)),
      .row_hard_i (collect_hard),
      .row_pop_o  (row_pop),
      .done_o     (pack_done),
      .crc_ok_o   (pack_crc_ok),
      .send_i     (send),
      .send_item_i(send_item),
      .busy_o     (pack_busy),
      .busy_next_o(pack_busy_next),
      .ctx_valid_o(ctx_valid_o),
      .ctx_ready_i(ctx_ready_i),
      .ctx_o      (ctx_o),
      .pay_valid_o(pay_valid_o),
      .pay_ready_i(pay_ready_i),
      .pay_o      (pay_o)
  );

  always_comb begin
    send_item                       = '0;
    send_item.ctx                   = ctx_q;
    send_item.block                 = block_q;
    send_item.slot_end              = slot_end_q;
    send_item.decoded               = 1'b1;
    send_item.ctx.ecc_corrected     = ctx_q.ecc_corrected || ecc_corrected_q;
    send_item.ctx.ecc_uncorrectable = ctx_q.ecc_uncorrectable || ecc_uncorrectable_q;
    send_item.ctx.dec.done          = 1'b1;
    send_item.ctx.dec.syndrome_ok   = syndrome_ok_q;
    send_item.ctx.dec.crc_ok        = pack_crc_ok;
    send_item.ctx.dec.iterations    = iters_done_q;
    send                            = collect_done;
    if (state_q == ST_PASS) begin
      send_item.ctx     = ctx_q;
      send_item.decoded = 1'b0;
      send              = !pack_busy;
      if (!slot_end_q) begin
        send_item.ctx.dec       = '0;
        send_item.ctx.buf_valid = 1'b0;
      end
      if (flushing || flush_mark_q) begin
        if (ctx_q.reason == RSN_NONE) begin
          send_item.ctx.reason = RSN_FLUSH;
        end
        send_item.ctx.buf_valid = 1'b0;
      end
    end
  end

  // A buffer goes back after its decode, at once for a block that is not
  // decoded, or when a dropped slot's job is abandoned. In a flush the store
  // takes both buffers back itself.
  logic release_unread;
  logic release_valid_q;
  logic release_buf_q;

  assign release_unread = accept && job_holds && !real_job;

  // The release leaves one cycle after its cause. One decided just before a
  // flush therefore reaches the store in the flush start cycle, where the
  // store still counts the buffer as the decoder's and the flush wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= (collect_done || release_unread || abandon) && !flushing;
    end
  end

  always_ff @(posedge clk_i) begin
    release_buf_q <= release_unread ? job_i.buf_idx : buf_q;
  end

  assign release_o.valid   = release_valid_q;
  assign release_o.buf_idx = release_buf_q;

  // ==========================================================================
  // Control
  // ==========================================================================

  logic decode_end;
  logic decode_proven;
  logic dropping;

  // An early stop is found while the next iteration reads, so the iteration
  // count stays with the one that met every check
  assign decode_end = stop_hit || (upd_iter_done && (iters_done_q + 1'b1 == max_iter_q));
  assign decode_proven = stop_hit || (upd_iter_clean && !erase_seen_q);
  assign dropping = drop_mark_q || drop_hit;

  // A dropped slot's job stops at the end of the layer in flight, or at once
  // outside the iterations. The release and the kill share the cycle.
  always_comb begin
    abandon = 1'b0;
    if (dropping && !flush_i.start) begin
      unique case (state_q)
        ST_SETUP, ST_CHECK, ST_COLLECT_WAIT: abandon = 1'b1;
        ST_DECODE:  abandon = upd_layer_done || decode_end;
        ST_COLLECT: abandon = !collect_done;
        default:    abandon = 1'b0;
      endcase
    end
  end

  always_comb begin
    state_d = state_q;
    kill    = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          state_d = real_job ? ST_SETUP : ST_PASS;
        end
      end
      ST_SETUP: begin
        if (table_hit_q || (setup_started_q && shift_done)) begin
          state_d = ST_DECODE;
        end
      end
      ST_DECODE: begin
        if (decode_end) begin
          kill    = 1'b1;
          state_d = decode_proven ? ST_COLLECT_WAIT : ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (walk_done && read_idle) begin
          state_d = ST_COLLECT_WAIT;
        end
      end
      ST_COLLECT_WAIT: begin
        if (pack_start) begin
          state_d = ST_COLLECT;
        end
      end
      ST_COLLECT: begin
        if (collect_done) begin
          state_d = ST_IDLE;
        end
      end
      ST_PASS: begin
        if (send) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase

    if (abandon) begin
      kill    = 1'b1;
      state_d = ST_PASS;
    end

    // Flush abandons the job and reports its context as flushed
    if (flush_i.start) begin
      kill = 1'b1;
      if ((state_q != ST_IDLE) && (state_q != ST_PASS)) begin
        state_d = ST_PASS;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= ST_IDLE;
      setup_started_q     <= 1'b0;
      iters_done_q        <= '0;
      flush_mark_q        <= 1'b0;
      drop_mark_q         <= 1'b0;
      syndrome_ok_q       <= 1'b0;
      ecc_corrected_q     <= 1'b0;
      ecc_uncorrectable_q <= 1'b0;
    end else begin
      state_q         <= state_d;
      setup_started_q <= (state_q == ST_SETUP) && (state_d == ST_SETUP);

      if (accept) begin
        iters_done_q        <= '0;
        flush_mark_q        <= flushing;
        drop_mark_q         <= 1'b0;
        syndrome_ok_q       <= 1'b0;
        ecc_corrected_q     <= 1'b0;
        ecc_uncorrectable_q <= 1'b0;
      end else begin
        if (upd_iter_done && (state_q == ST_DECODE)) begin
          iters_done_q  <= iters_done_q + 1'b1;
          syndrome_ok_q <= upd_iter_clean && !erase_seen_q;
        end
        if (stop_hit && (state_q == ST_DECODE)) begin
          syndrome_ok_q <= 1'b1;
        end
        if (flush_i.start && (state_q != ST_IDLE)) begin
          flush_mark_q <= 1'b1;
        end
        if (drop_hit && (state_q != ST_IDLE) && (state_q != ST_PASS)) begin
          drop_mark_q <= 1'b1;
        end
        if (abandon) begin
          drop_mark_q <= 1'b0;
        end
        if ((state_q == ST_CHECK) && (state_d == ST_COLLECT_WAIT)) begin
          syndrome_ok_q <= !check_fail_q;
        end
        if ((rd_flight_q[1] && ((rsp_i.valid && rsp_i.ecc_corrected) || shift_rd_ecc.corrected))
            || check_rd_ecc.corrected || update_rd_ecc.corrected) begin
          ecc_corrected_q <= 1'b1;
        end
        if ((rd_flight_q[1] && ((rsp_i.valid && rsp_i.ecc_uncorrectable) || shift_rd_ecc.uncorrectable))
            || check_rd_ecc.uncorrectable || update_rd_ecc.uncorrectable) begin
          ecc_uncorrectable_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_q        <= job_i.ctx;
      buf_q        <= job_i.buf_idx;
      block_q      <= job_i.block;
      slot_end_q   <= job_i.slot_end;
      crc24b_q     <= (job_i.ctx.code.cb_last != '0);
      bg2_q        <= job_i.ctx.code.bg2;
      ils_q        <= job_i.ctx.code.ils;
      zc_q         <= job_i.ctx.code.zc;
      kprime_q     <= job_i.ctx.code.kprime;
      layers_q     <= job_layers;
      max_iter_q   <= (job_max_iter == '0) ? ITER_W'(MAX_ITER) : job_max_iter;
      early_stop_q <= job_early_stop;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lane_mask_q[lane] <= (ZC_W'(lane) < job_i.ctx.code.zc);
      end
    end
  end

  assign init_done = shift_init_done && check_init_done && update_init_done;

  // ==========================================================================
  // Registered outputs
  // ==========================================================================

  // Ready, busy and idle are taken from the next state, so they match the
  // state of the cycle they are seen in. Progress and the ECC events leave
  // one cycle late.
  logic                                  init_done_q;
  logic                                  job_ready_q;
  logic                                  idle_q;
  pbd_stage_stat_t                       stat_q;
  pbd_ecc_event_t  [LDPC_ECC_RAMS-1:0]   ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      job_ready_q <= 1'b0;
      idle_q      <= 1'b1;
      stat_q      <= '0;
      ecc_q       <= '0;
    end else begin
      init_done_q <= init_done;
      job_ready_q <= (state_d == ST_IDLE) && init_done;

      // A decoded job that waits for the packer to finish the item before it
      // is held by pbd_out, so it is not a stall here
      stat_q.busy     <= (state_d != ST_IDLE) && (state_d != ST_PASS)
                       && (state_d != ST_COLLECT_WAIT);
      stat_q.progress <= upd_layer_done || (check_pass && s4_edge_q.last) || row_pop;

      // A slot passed towards pbd_out is not busy for the watchdog, because
      // only pbd_out can hold it there, but it keeps the decoder from being
      // idle
      idle_q <= (state_d == ST_IDLE) && !pack_busy_next;

      // Check signs, check records, shift table, Q buffer
      ecc_q <= {update_ecc, shift_ecc, check_ecc};
    end
  end

  assign init_done_o = init_done_q;
  assign job_ready_o = job_ready_q;
  assign stat_o      = stat_q;
  assign idle_o      = idle_q;
  assign ecc_o       = ecc_q;

  // ==========================================================================
  // Early stop
  // ==========================================================================

  pbd_ldpc_stop u_stop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kill_i        (kill),
      .clear_i       (accept),
      .early_stop_i  (early_stop_q),
      .lane_mask_i   (lane_mask_q),
      .rd_valid_i    (s3_valid_q),
      .rd_edge_i     (s3_edge_q),
      .rd_hard_i     (rsp_hard),
      .rd_erased_i   (rsp_i.erased),
      .rd_rot_i      (shift_rot),
      .chk_valid_i   (s4_valid_q),
      .chk_edge_i    (s4_edge_q),
      .stop_o        (stop_hit),
      .collect_hard_o(collect_hard)
  );

  // A clean last iteration skips the final syndrome pass, unless an
  // uncorrectable LLR word was read. Its lanes read as zero while the layers
  // before it had checked the stored value, so clean would not prove the
  // final hard decisions.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_seen_q <= 1'b0;
    end else if (accept) begin
      erase_seen_q <= 1'b0;
    end else if (s3_erased != '0) begin
      erase_seen_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(response_on_time, s3_valid_q |-> rsp_i.valid)
  `PBD_ASSERT(flight_covers_pipeline, s3_valid_q |-> rd_flight_q[1])
  `PBD_ASSERT(no_access_after_flush_start, flush_i.start |=> !wr_o.valid && !rd_o.valid)
  `PBD_ASSERT(no_write_in_flush, (flush_i.active && !flush_i.start) |-> !wr_o.valid)
  `PBD_ASSERT(no_release_after_flush_start, flush_i.start |=> !release_o.valid)
  `PBD_ASSERT(ready_matches_state, job_ready_o == ((state_q == ST_IDLE) && init_done_q))
  `PBD_ASSERT(idle_matches_state, idle_o == ((state_q == ST_IDLE) && !pack_busy))
  `PBD_ASSERT(one_owner_access, wr_o.valid |-> (state_q == ST_DECODE))
  `PBD_ASSERT(idle_holds_nothing, idle_o |-> !stat_o.busy && !ctx_valid_o && !pay_valid_o)
  `PBD_ASSERT(no_access_after_abandon, (state_q == ST_PASS) |-> !wr_o.valid && !rd_o.valid)
  `PBD_ASSERT(flush_leaves_idle, (flush_i.active && !flush_i.start) |-> !stat_o.busy)
  `PBD_ASSERT(slot_end_not_decoded, (state_q != ST_IDLE && state_q != ST_PASS) |-> !slot_end_q)
  `PBD_ASSERT(stop_in_decode, stop_hit |-> (state_q == ST_DECODE) && !upd_iter_done)
  `PBD_ASSERT(block_in_burst, accept && !job_i.slot_end |-> job_i.block <= job_i.ctx.code.cb_last)
  `PBD_ASSERT_KNOWN(outputs_known, {rd_o.valid, wr_o.valid, release_o.valid, ctx_valid_o,
                                    pay_valid_o, job_ready_o, idle_o})

endmodule
