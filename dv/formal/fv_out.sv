// ============================================================================
// fv_out.sv : formal harness, one report per slot end in ring order
// ============================================================================

module fv_out
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          ctx_valid_i,
    input pbd_dec_item_t ctx_i,
    input logic          pay_valid_i,
    input pbd_pay_beat_t pay_i,
    input logic          cons_step_i,
    input logic          aw_ready_i,
    input logic          w_ready_i,
    input logic          b_valid_i,
    input pbd_axi_b_t    b_i
);

  localparam int unsigned TAG_W = 3;
  localparam int unsigned RING = 4;
  localparam logic [AXI_ADDR_W-1:0] RPT_BASE = 40'h00_0000_1000;
  localparam logic [AXI_ADDR_W-1:0] PAY_BASE = 40'h00_0010_0000;

  pbd_static_t     cfg;
  logic            ctx_ready;
  logic            pay_ready;
  logic     [15:0] rpt_cons_q;
  logic     [15:0] rpt_prod;
  logic            aw_valid;
  pbd_axi_a_t      aw;
  logic            w_valid;
  pbd_axi_w_t      w;
  logic            b_ready;
  logic            report_event;
  logic            error_event;
  pbd_epoch_evt_t  retire;
  pbd_counters_t   counters;
  pbd_stage_stat_t stat;

  always_comb begin
    cfg           = '0;
    cfg.enable    = 1'b1;
    cfg.rpt_base  = RPT_BASE;
    cfg.pay_base  = PAY_BASE;
    cfg.ring_size = 16'(RING);
  end

  pbd_out u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .ctx_valid_i   (ctx_valid_i),
      .ctx_ready_o   (ctx_ready),
      .ctx_i         (ctx_i),
      .pay_valid_i   (pay_valid_i),
      .pay_ready_o   (pay_ready),
      .pay_i         (pay_i),
      .rpt_cons_i    (rpt_cons_q),
      .rpt_prod_o    (rpt_prod),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready_i),
      .aw_o          (aw),
      .w_valid_o     (w_valid),
      .w_ready_i     (w_ready_i),
      .w_o           (w),
      .b_valid_i     (b_valid_i),
      .b_ready_o     (b_ready),
      .b_i           (b_i),
      .report_event_o(report_event),
      .error_event_o (error_event),
      .retire_o      (retire),
      .counters_o    (counters),
      .stat_o        (stat)
  );

  // ==========================================================================
  // Traffic counters
  // ==========================================================================

  // Items carry the arrival number of their slot end, modulo 8, in the user
  // tag. The harness follows which job the W beats belong to, because a
  // job's beats follow its own address bursts and the writer takes a new job
  // only when idle.
  logic [TAG_W-1:0] taken_q;
  logic [TAG_W-1:0] rpt_aw_q;
  logic [TAG_W-1:0] rpt_done_q;
  logic [      1:0] rpt_beat_q;
  logic             job_report_q;
  logic [      2:0] w_bursts_q;
  logic [      2:0] b_seen_q;
  logic             take;
  logic             aw_fire;
  logic             w_fire;
  logic             aw_report;

  assign take      = ctx_valid_i && ctx_ready;
  assign aw_fire   = aw_valid && aw_ready_i;
  assign w_fire    = w_valid && w_ready_i;
  assign aw_report = (aw.addr < PAY_BASE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= '0;
      rpt_aw_q     <= '0;
      rpt_done_q   <= '0;
      rpt_beat_q   <= '0;
      job_report_q <= 1'b0;
      w_bursts_q   <= '0;
      b_seen_q     <= '0;
      rpt_cons_q   <= '0;
    end else begin
      taken_q <= taken_q + TAG_W'(take && ctx_i.slot_end);
      if (aw_fire) begin
        job_report_q <= aw_report;
        rpt_aw_q     <= rpt_aw_q + TAG_W'(aw_report);
      end
      if (w_fire && job_report_q) begin
        rpt_beat_q <= rpt_beat_q + 1'b1;
        if (rpt_beat_q == 2'd3) begin
          rpt_done_q <= rpt_done_q + 1'b1;
        end
      end
      w_bursts_q <= w_bursts_q + 3'(w_fire && w.last);
      b_seen_q   <= b_seen_q + 3'(b_valid_i);
      if (cons_step_i && rpt_cons_q != rpt_prod) begin
        rpt_cons_q <= rpt_cons_q + 16'd1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Blocks of one staging word, one beat each, in slots of one or two
  // blocks or none, all zero to keep the CRC recheck out of the search. A
  // response follows the last beat of its burst.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (ctx_i.ctx.desc.user_tag[TAG_W-1:0] == taken_q);
      assume (ctx_i.ctx.desc.a_bits != '0 && ctx_i.ctx.desc.a_bits <= A_W'(PAY_WORD_W - CRC_W));
      assume (ctx_i.ctx.code.kprime == K_W'(ctx_i.ctx.desc.a_bits) + K_W'(CRC_W));
      assume (ctx_i.ctx.code.cb_last <= CB_W'(1) && ctx_i.block <= ctx_i.ctx.code.cb_last);
      assume (ctx_i.ctx.code.known == '0);
      assume (pay_i.last);
      assume (pay_i.data == '0);
      assume (!b_valid_i || b_seen_q != w_bursts_q);
      assume (b_i.id == AXI_ID_OUT);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [TAG_W-1:0] busy;

  assign busy = TAG_W'(!ctx_ready && u_dut.item_q.slot_end);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_index     : assert (TAG_W'(rpt_prod) == taken_q - busy);
      p_reports   : assert (rpt_done_q == TAG_W'(rpt_prod) || rpt_done_q == taken_q);
      p_report_aw : assert (!(aw_fire && aw_report) ||
                            aw.addr == RPT_BASE + AXI_ADDR_W'({rpt_aw_q[1:0], 5'd0}));
      p_report_tag: assert (!(w_fire && job_report_q && rpt_beat_q == 2'd0) ||
                            w.data[48+:TAG_W] == rpt_done_q);
      p_one_burst : assert (!(aw_fire && aw_report) || rpt_aw_q == rpt_done_q);
      p_aw_order  : assert (rpt_aw_q == rpt_done_q || rpt_aw_q == rpt_done_q + 1'b1);
      p_event     : assert (!report_event || rpt_done_q == taken_q);
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================

  // State codes of pbd_out and of its writer's address channel, which must
  // follow the RTL by hand because they are local to those modules
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_LOAD = 4'd1;
  localparam logic [3:0] ST_PAY_START = 4'd4;
  localparam logic [3:0] ST_PAY_RUN = 4'd5;
  localparam logic [3:0] ST_CARRY = 4'd6;
  localparam logic [3:0] ST_TAIL = 4'd7;
  localparam logic [3:0] ST_TAIL_START = 4'd8;
  localparam logic [3:0] ST_TAIL_RUN = 4'd9;
  localparam logic [3:0] ST_REPORT = 4'd10;
  localparam logic [3:0] ST_RPT_START = 4'd11;
  localparam logic [3:0] ST_RPT_RUN = 4'd12;
  localparam logic [3:0] ST_FINISH = 4'd13;
  localparam logic [1:0] AW_IDLE = 2'd0;
  localparam logic [1:0] AW_ISSUE = 2'd2;

  logic [      3:0] state;
  logic [     15:0] index;
  logic [      1:0] slot;
  logic [      1:0] aw_state;
  logic [      2:0] outstanding;
  logic [      2:0] lengths;
  logic [      4:0] length_head;
  logic [      4:0] beat;
  logic [      6:0] word;
  logic             slot_end;
  logic             payload_job;
  logic             report_job;
  logic             report_sent;
  logic             report_done;
  logic [TAG_W-1:0] index_tag;
  logic [      1:0] queued;
  pbd_axi_w_t       queue_beat [2];
  logic [      1:0] queued_last;
  logic [      2:0] queued_beats;

  assign state       = u_dut.state_q;
  assign index       = u_dut.index_q;
  assign slot        = index[1:0];
  assign aw_state    = u_dut.u_writer.aw_state_q;
  assign outstanding = u_dut.u_writer.outstanding_q;
  assign lengths     = u_dut.u_writer.u_lengths.count_q;
  assign length_head = u_dut.u_writer.u_lengths.mem_q[u_dut.u_writer.u_lengths.rd_ptr_q];
  assign beat        = u_dut.u_writer.w_beat_q;
  assign word        = u_dut.u_writer.word_index_q;
  assign index_tag   = index[TAG_W-1:0];
  assign slot_end    = u_dut.item_q.slot_end;

  // W queue contents, head first
  assign queued        = 2'(u_dut.u_writer.u_w_queue.head_valid_q) +
                         2'(u_dut.u_writer.u_w_queue.spare_valid_q);
  assign queue_beat[0] = u_dut.u_writer.u_w_queue.head_q;
  assign queue_beat[1] = u_dut.u_writer.u_w_queue.spare_q;
  assign queued_last   = 2'(queued != '0 && queue_beat[0].last) +
                         2'(queued == 2'd2 && queue_beat[1].last);
  assign queued_beats  = 3'(rpt_beat_q) + 3'(queued);

  // A payload job is a block's whole words or the tail word. The report
  // burst counts as sent once its address has gone and as done once its
  // four beats have left the W queue.
  assign payload_job = (state == ST_PAY_RUN) || (state == ST_TAIL_RUN);
  assign report_job  = (state == ST_RPT_RUN);
  assign report_sent = (report_job && aw_state == AW_IDLE) || (state == ST_FINISH);
  assign report_done = (report_job && aw_state == AW_IDLE && lengths == '0 && queued == '0) ||
                       (state == ST_FINISH);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      l_state      : assert (state <= ST_FINISH && aw_state != 2'd3);
      l_taken      : assert (taken_q == index_tag + TAG_W'(state != ST_IDLE && slot_end));
      l_item_tag   : assert (state == ST_IDLE || u_dut.item_q.ctx.desc.user_tag[TAG_W-1:0] == index_tag);
      l_ctx_tag    : assert (!(state != ST_IDLE && slot_end) ||
                             u_dut.ctx_q.desc.user_tag[TAG_W-1:0] == index_tag);
      l_slot_end   : assert (!(state >= ST_TAIL) || slot_end);
      l_block      : assert (!(state == ST_LOAD || (state >= ST_PAY_START && state <= ST_CARRY)) ||
                             !slot_end);
      l_open       : assert (!(state >= ST_PAY_START && state <= ST_TAIL_RUN) || u_dut.open_q);
      l_words      : assert (u_dut.u_stage.block_words_q <= 7'd1);
      l_report_tag : assert (!(state >= ST_RPT_START && state <= ST_FINISH) ||
                             u_dut.report_q[48+:TAG_W] == index_tag);
      l_addresses  : assert (!(u_dut.open_q || state >= ST_REPORT) ||
                             (u_dut.rpt_addr_q == RPT_BASE + AXI_ADDR_W'({slot, 5'd0}) &&
                              u_dut.pay_addr_q == PAY_BASE + AXI_ADDR_W'({slot, 9'd0})));
      l_rpt_aw     : assert (rpt_aw_q == index_tag + TAG_W'(report_sent));
      l_rpt_done   : assert (rpt_done_q == index_tag + TAG_W'(report_done));
      l_writer_idle: assert (payload_job || report_job ||
                             (aw_state == AW_IDLE && outstanding == '0 && lengths == '0 &&
                              queued == '0));
      l_one_burst  : assert (4'(lengths) + 4'(queued_last) <= 4'(outstanding) &&
                             outstanding <= 3'd1);
      l_responses  : assert (w_bursts_q - b_seen_q == outstanding - lengths - 3'(queued_last));
      l_lengths_ptr: assert (u_dut.u_writer.u_lengths.wr_ptr_q ==
                             u_dut.u_writer.u_lengths.rd_ptr_q + 2'(lengths));
      l_queue_fill : assert (!u_dut.u_writer.u_w_queue.spare_valid_q ||
                             u_dut.u_writer.u_w_queue.head_valid_q);
      l_flags      : assert (ctx_ready == (state == ST_IDLE) &&
                             u_dut.pay_ready_q == (state == ST_LOAD) &&
                             u_dut.finish_q == (state == ST_FINISH));
      l_aw_valid   : assert (aw_valid == (aw_state == AW_ISSUE && outstanding < 3'd4));
      l_aw_len     : assert (aw_state != AW_ISSUE ||
                             u_dut.u_writer.aw_len_q == 8'(u_dut.u_writer.aw_beats_q - 1'b1));
      l_address    : assert (aw_state == AW_IDLE || (outstanding == '0 &&
                             (report_job ? (u_dut.u_writer.aw_addr_q == u_dut.rpt_addr_q)
                                         : (u_dut.u_writer.aw_addr_q >= PAY_BASE)) &&
                             u_dut.u_writer.aw_left_q == (report_job ? 7'd4 : 7'd1)));
      l_issue      : assert (aw_state != AW_ISSUE ||
                             7'(u_dut.u_writer.aw_beats_q) == u_dut.u_writer.aw_left_q);
      l_head       : assert (lengths == '0 || length_head == (report_job ? 5'd4 : 5'd1));
      l_job_kind   : assert ((lengths == '0 && queued == '0) || job_report_q == report_job);
      l_beats      : assert ((report_job && lengths != '0) ?
                             (beat == 5'(queued_beats) && word == 7'(queued_beats) &&
                              queued_beats < 3'd4) :
                             (beat == '0 && ((report_job && queued != '0) || rpt_beat_q == '0)));
      l_beats_tail : assert (!(report_job && lengths == '0 && queued != '0) ||
                             (word == 7'd4 && queued_beats == 3'd4));
      l_first_word : assert (!report_job || aw_state == AW_IDLE || (word == '0 && queued == '0));
      l_pay_queue  : assert (report_job || (4'(lengths) + 4'(queued) <= 4'd1 &&
                                            (queued == '0 || queue_beat[0].last)));
    end
  end

  // Each queued report beat holds its word of the report, and only the
  // fourth is last
  for (genvar k = 0; k < 2; k++) begin : g_queued
    logic [1:0] position;

    assign position = rpt_beat_q + 2'(k);

    always @(posedge clk_i) begin
      if (rst_ni) begin
        l_queue_beat: assert (!(report_job && queued > 2'(k)) ||
                              (queue_beat[k].data ==
                               u_dut.report_q[AXI_DATA_W*position+:AXI_DATA_W] &&
                               queue_beat[k].last == (position == 2'd3)));
      end
    end
  end

endmodule
