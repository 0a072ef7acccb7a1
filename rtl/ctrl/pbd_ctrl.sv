// ============================================================================
// pbd_ctrl.sv : registers, shadow banks, watchdogs, flush, scrub, interrupt
// ============================================================================

`include "pbd_assert.svh"

module pbd_ctrl
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb_i,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    output logic [              1:0] s_axil_bresp_o,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr_i,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,
    output logic                     irq_o,

    // Configuration
    output pbd_static_t       static_o,
    output pbd_shadow_t [1:0] bank_o,
    output logic              epoch_o,
    output pbd_flush_t        flush_o,
    output logic              scrub_tick_o,

    // Rings
    output logic [15:0] desc_prod_o,
    input  logic [15:0] desc_cons_i,
    output logic [15:0] rpt_cons_o,
    input  logic [15:0] rpt_prod_i,

    // Superframe and epoch tracking
    input  pbd_sf_req_t    sf_req_i,
    output logic           sf_ack_o,
    input  pbd_epoch_evt_t issue_i,
    input  pbd_epoch_evt_t retire_i,

    // Status from the data path
    input pbd_cnt_t                       wr_cnt_i,
    input logic                           init_done_i,
    input pbd_stage_stat_t [  STAGES-1:0] stage_stat_i,
    input logic                           idle_i,
    input logic                           flush_idle_i,
    input pbd_counters_t                  counters_i,
    input pbd_ecc_event_t  [ECC_RAMS-1:0] ecc_i,
    input logic                           gap_event_i,
    input logic                           drop_event_i,
    input logic                           report_event_i,
    input logic                           error_event_i
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned STATIC_STAGES = STAGES;
  localparam int unsigned MF_SETS_W = $clog2(MF_SETS);
  localparam int unsigned STAGE_W = $clog2(STAGES);
  localparam logic [AXIL_ADDR_W-1:0] REG_MF_COEF_END = REG_MF_COEF_BASE +
                                                       AXIL_ADDR_W'(MF_SETS * REG_MF_COEF_STRIDE);

  localparam pbd_shadow_t DEFAULT_SET = '{
      mf_sel: 2'd0,
      det_thr: {16'h228F, 16'h28F6, 16'h35C3, 16'h451F},
      coll_ratio: 16'h8000,
      uw_thr: 5'd2,
      loop_ki: 16'h0001,
      loop_kp: 16'h0100,
      apsk_r2: 16'h486E,
      apsk_r1: 16'h196A,
      llr_scale: 16'h0100,
      max_iter: ITER_W'(20),
      early_stop: 1'b1
  };

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] value;
    value = old_value;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        value[8*lane+:8] = data[8*lane+:8];
      end
    end
    return value;
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                                               enable_q;
  logic        [ AXI_ADDR_W-1:0]                      desc_base_q;
  logic        [           15:0]                      desc_size_q;
  logic        [           15:0]                      desc_prod_q;
  logic        [ AXI_ADDR_W-1:0]                      rpt_base_q;
  logic        [ AXI_ADDR_W-1:0]                      pay_base_q;
  logic        [           15:0]                      ring_size_q;
  logic        [            1:0]                      pay_slot_q;
  logic        [           15:0]                      rpt_cons_q;
  logic        [      IRQ_W-1:0]                      irq_enable_q;
  logic        [           31:0]                      irq_coalesce_q;
  logic        [           31:0]                      scrub_interval_q;
  logic        [     STAGES-1:0][         31:0]       wdog_limit_q;
  logic        [    MF_SETS-1:0][MF_UNIQUE-1:0][15:0] mf_coef_q;
  pbd_shadow_t                                        shadow_q;
  logic        [           15:0]                      cnt_hi_q;

  // ==========================================================================
  // AXI4-Lite front end
  // ==========================================================================

  logic                                               aw_held_q;
  logic        [AXIL_ADDR_W-1:0]                      aw_addr_q;
  logic                                               w_held_q;
  logic        [AXIL_DATA_W-1:0]                      w_data_q;
  logic        [            3:0]                      w_strb_q;
  logic                                               b_valid_q;
  logic        [            1:0]                      b_resp_q;
  logic                                               r_valid_q;
  logic        [AXIL_DATA_W-1:0]                      r_data_q;
  logic        [            1:0]                      r_resp_q;
  logic                                               write_en;
  logic                                               read_en;

  // Ready stays low until the first cycle out of reset, so no transfer is
  // taken while the register logic is still held in reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign s_axil_awready_o = active_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready_o = active_q && !w_held_q && !b_valid_q;
  assign s_axil_arready_o = active_q && !r_valid_q;
  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  assign write_en = aw_held_q && w_held_q && !b_valid_q;
  assign read_en = s_axil_arvalid_i && s_axil_arready_o;

  // ==========================================================================
  // Write decode
  // ==========================================================================

  logic                 pending;
  logic                 write_error;
  logic                 write_static;
  logic                 write_shadow;
  logic                 write_commit;
  logic                 flush_write;
  logic                 irq_clear;
  logic [MF_SETS_W-1:0] coef_set;
  logic [          4:0] coef_tap;
  logic                 coef_hit;
  logic [  STAGE_W-1:0] wdog_stage;
  logic                 wdog_hit;

  assign coef_set = MF_SETS_W'((aw_addr_q - REG_MF_COEF_BASE) >> $clog2(REG_MF_COEF_STRIDE));
  assign coef_tap = aw_addr_q[6:2];
  assign coef_hit   = (aw_addr_q >= REG_MF_COEF_BASE) && (aw_addr_q < REG_MF_COEF_END) &&
                      (coef_tap < 5'(MF_UNIQUE)) && (aw_addr_q[1:0] == 2'b00);
  assign wdog_stage = STAGE_W'((aw_addr_q - REG_WDOG_BASE) >> 2);
  assign wdog_hit   = (aw_addr_q >= REG_WDOG_BASE) &&
                      (aw_addr_q < REG_WDOG_BASE + AXIL_ADDR_W'(4 * STATIC_STAGES)) &&
                      (aw_addr_q[1:0] == 2'b00);

  always_comb begin
    write_error  = 1'b0;
    write_static = 1'b0;
    write_shadow = 1'b0;
    write_commit = 1'b0;
    unique case (aw_addr_q)
      REG_ID, REG_VERSION, REG_STATUS, REG_SAMPLE_CNT_LO, REG_SAMPLE_CNT_HI, REG_SUPERFRAME,
      REG_DESC_CONS, REG_RPT_PROD, REG_CTRL, REG_DESC_PROD, REG_RPT_CONS, REG_IRQ_ENABLE,
      REG_IRQ_STATUS, REG_IRQ_COALESCE:
      ;
      REG_DESC_BASE_LO, REG_DESC_BASE_HI, REG_DESC_SIZE, REG_RPT_BASE_LO, REG_RPT_BASE_HI,
      REG_PAY_BASE_LO, REG_PAY_BASE_HI, REG_RING_SIZE, REG_PAY_SLOT, REG_SCRUB_INTERVAL:
      write_static = 1'b1;
      REG_SH_MF_SEL, REG_SH_DET_THR, REG_SH_DET_THR + 12'h004, REG_SH_DET_THR + 12'h008,
      REG_SH_DET_THR + 12'h00C, REG_SH_COLL_RATIO, REG_SH_UW_THR, REG_SH_LOOP_GAIN,
      REG_SH_APSK_RADII, REG_SH_LLR_SCALE, REG_SH_DEC_CTRL:
      write_shadow = 1'b1;
      REG_COMMIT: write_commit = 1'b1;
      default: begin
        if (wdog_hit || coef_hit) begin
          write_static = 1'b1;
        end else if (!((aw_addr_q >= REG_CNT_BASE) &&
                       (aw_addr_q < REG_CNT_BASE + AXIL_ADDR_W'(4 * ALL_COUNTERS)) &&
                       (aw_addr_q[1:0] == 2'b00))) begin
          write_error = 1'b1;
        end
      end
    endcase
    if ((write_static && enable_q) || ((write_shadow || write_commit) && pending)) begin
      write_error = 1'b1;
    end
  end

  assign flush_write = write_en && (aw_addr_q == REG_CTRL) && w_strb_q[0] && w_data_q[1];
  assign irq_clear   = write_en && (aw_addr_q == REG_IRQ_STATUS);

  // ==========================================================================
  // Register writes
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q        <= 1'b0;
      aw_addr_q        <= '0;
      w_held_q         <= 1'b0;
      w_data_q         <= '0;
      w_strb_q         <= '0;
      b_valid_q        <= 1'b0;
      b_resp_q         <= AXI_RESP_OKAY;
      enable_q         <= 1'b0;
      desc_base_q      <= '0;
      desc_size_q      <= '0;
      desc_prod_q      <= '0;
      rpt_base_q       <= '0;
      pay_base_q       <= '0;
      ring_size_q      <= '0;
      pay_slot_q       <= '0;
      rpt_cons_q       <= '0;
      irq_enable_q     <= '0;
      irq_coalesce_q   <= '0;
      scrub_interval_q <= '0;
      wdog_limit_q     <= '0;
      mf_coef_q        <= '0;
      shadow_q         <= DEFAULT_SET;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (s_axil_bvalid_o && s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end

      if (write_en) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end

      if (write_en && !write_error) begin
        unique case (aw_addr_q)
          REG_CTRL: if (w_strb_q[0]) enable_q <= w_data_q[0];
          REG_DESC_BASE_LO: desc_base_q[31:0] <= merge(desc_base_q[31:0], w_data_q, w_strb_q);
          REG_DESC_BASE_HI: begin
            desc_base_q[AXI_ADDR_W-1:32] <=
                8'(merge(32'(desc_base_q[AXI_ADDR_W-1:32]), w_data_q, w_strb_q));
          end
          REG_DESC_SIZE: desc_size_q <= 16'(merge(32'(desc_size_q), w_data_q, w_strb_q));
          REG_DESC_PROD: desc_prod_q <= 16'(merge(32'(desc_prod_q), w_data_q, w_strb_q));
          REG_RPT_BASE_LO: rpt_base_q[31:0] <= merge(rpt_base_q[31:0], w_data_q, w_strb_q);
          REG_RPT_BASE_HI: begin
            rpt_base_q[AXI_ADDR_W-1:32] <=
                8'(merge(32'(rpt_base_q[AXI_ADDR_W-1:32]), w_data_q, w_strb_q));
          end
          REG_PAY_BASE_LO: pay_base_q[31:0] <= merge(pay_base_q[31:0], w_data_q, w_strb_q);
          REG_PAY_BASE_HI: begin
            pay_base_q[AXI_ADDR_W-1:32] <=
                8'(merge(32'(pay_base_q[AXI_ADDR_W-1:32]), w_data_q, w_strb_q));
          end
          REG_RING_SIZE: ring_size_q <= 16'(merge(32'(ring_size_q), w_data_q, w_strb_q));
          REG_PAY_SLOT: pay_slot_q <= 2'(merge(32'(pay_slot_q), w_data_q, w_strb_q));
          REG_RPT_CONS: rpt_cons_q <= 16'(merge(32'(rpt_cons_q), w_data_q, w_strb_q));
          REG_IRQ_ENABLE: begin
            irq_enable_q <= IRQ_W'(merge(32'(irq_enable_q), w_data_q, w_strb_q));
          end
          REG_IRQ_COALESCE: irq_coalesce_q <= merge(irq_coalesce_q, w_data_q, w_strb_q);
          REG_SCRUB_INTERVAL: scrub_interval_q <= merge(scrub_interval_q, w_data_q, w_strb_q);
          REG_SH_MF_SEL: shadow_q.mf_sel <= 2'(merge(32'(shadow_q.mf_sel), w_data_q, w_strb_q));
          REG_SH_DET_THR: begin
            shadow_q.det_thr[0] <= 16'(merge(32'(shadow_q.det_thr[0]), w_data_q, w_strb_q));
          end
          REG_SH_DET_THR + 12'h004: begin
            shadow_q.det_thr[1] <= 16'(merge(32'(shadow_q.det_thr[1]), w_data_q, w_strb_q));
          end
          REG_SH_DET_THR + 12'h008: begin
            shadow_q.det_thr[2] <= 16'(merge(32'(shadow_q.det_thr[2]), w_data_q, w_strb_q));
          end
          REG_SH_DET_THR + 12'h00C: begin
            shadow_q.det_thr[3] <= 16'(merge(32'(shadow_q.det_thr[3]), w_data_q, w_strb_q));
          end
          REG_SH_COLL_RATIO: begin
            shadow_q.coll_ratio <= 16'(merge(32'(shadow_q.coll_ratio), w_data_q, w_strb_q));
          end
          REG_SH_UW_THR: shadow_q.uw_thr <= 5'(merge(32'(shadow_q.uw_thr), w_data_q, w_strb_q));
          REG_SH_LOOP_GAIN: begin
            {shadow_q.loop_ki, shadow_q.loop_kp} <=
                merge({shadow_q.loop_ki, shadow_q.loop_kp}, w_data_q, w_strb_q);
          end
          REG_SH_APSK_RADII: begin
            {shadow_q.apsk_r2, shadow_q.apsk_r1} <=
                merge({shadow_q.apsk_r2, shadow_q.apsk_r1}, w_data_q, w_strb_q);
          end
          REG_SH_LLR_SCALE: begin
            shadow_q.llr_scale <= 16'(merge(32'(shadow_q.llr_scale), w_data_q, w_strb_q));
          end
          REG_SH_DEC_CTRL: begin
            if (w_strb_q[0]) shadow_q.early_stop <= w_data_q[0];
            if (w_strb_q[1]) shadow_q.max_iter <= w_data_q[8+:ITER_W];
          end
          default: begin
            if (wdog_hit) begin
              wdog_limit_q[wdog_stage] <= merge(wdog_limit_q[wdog_stage], w_data_q, w_strb_q);
            end
            if (coef_hit) begin
              mf_coef_q[coef_set][coef_tap] <=
                  16'(merge(32'(mf_coef_q[coef_set][coef_tap]), w_data_q, w_strb_q));
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Shadow banks and epoch
  // ==========================================================================

  logic [15:0] pending_sf;
  logic [15:0] current_sf;
  logic        kept;

  pbd_ctrl_bank #(
      .DEFAULT_SET(DEFAULT_SET)
  ) u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .shadow_i    (shadow_q),
      .commit_i    (write_en && write_commit && !write_error),
      .commit_sf_i (w_data_q[15:0]),
      .sf_req_i    (sf_req_i),
      .sf_ack_o    (sf_ack_o),
      .issue_i     (issue_i),
      .retire_i    (retire_i),
      .bank_o      (bank_o),
      .epoch_o     (epoch_o),
      .pending_o   (pending),
      .pending_sf_o(pending_sf),
      .current_sf_o(current_sf),
      .kept_o      (kept)
  );

  // ==========================================================================
  // Watchdogs, flush and scrub
  // ==========================================================================

  logic [STAGES-1:0] trip;
  logic              flush_done;

  pbd_ctrl_wdog u_wdog (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .limit_i         (wdog_limit_q),
      .stage_stat_i    (stage_stat_i),
      .trip_o          (trip),
      .flush_request_i (flush_write),
      .idle_i          (flush_idle_i),
      .flush_o         (flush_o),
      .flush_done_o    (flush_done),
      .scrub_interval_i(scrub_interval_q),
      .scrub_tick_o    (scrub_tick_o)
  );

  // ==========================================================================
  // Interrupt and counters
  // ==========================================================================

  logic [                  IRQ_W-1:0]       irq_status;
  logic [ALL_COUNTERS-1:OUT_COUNTERS][31:0] ctrl_counters;

  pbd_ctrl_irq u_irq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .report_event_i(report_event_i),
      .error_event_i (error_event_i),
      .ecc_i         (ecc_i),
      .gap_event_i   (gap_event_i),
      .drop_event_i  (drop_event_i),
      .trip_i        (trip),
      .flush_done_i  (flush_done),
      .enable_i      (irq_enable_q),
      .coalesce_i    (irq_coalesce_q),
      .clear_i       (irq_clear),
      .clear_mask_i  (IRQ_W'(w_data_q & {4{w_strb_q[0] ? 8'hFF : 8'h00}})),
      .status_o      (irq_status),
      .irq_o         (irq_o),
      .counters_o    (ctrl_counters)
  );

  // ==========================================================================
  // Read decode
  // ==========================================================================

  logic [AXIL_DATA_W-1:0] read_data;
  logic                   read_error;
  logic [  MF_SETS_W-1:0] read_set;
  logic [            4:0] read_tap;
  logic [    STAGE_W-1:0] read_stage;
  logic [            4:0] read_counter;

  assign read_set = MF_SETS_W'((s_axil_araddr_i - REG_MF_COEF_BASE) >> $clog2(REG_MF_COEF_STRIDE));
  assign read_tap = s_axil_araddr_i[6:2];
  assign read_stage = STAGE_W'((s_axil_araddr_i - REG_WDOG_BASE) >> 2);
  assign read_counter = 5'((s_axil_araddr_i - REG_CNT_BASE) >> 2);

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    unique case (s_axil_araddr_i)
      REG_ID: read_data = PBD_ID_VALUE;
      REG_VERSION: read_data = PBD_VERSION_VALUE;
      REG_CTRL: read_data = {30'd0, flush_o.active, enable_q};
      REG_STATUS: read_data = {26'd0, kept, epoch_o, pending, init_done_i, flush_o.active, idle_i};
      REG_SAMPLE_CNT_LO: read_data = wr_cnt_i[31:0];
      REG_SAMPLE_CNT_HI: read_data = {16'd0, cnt_hi_q};
      REG_SUPERFRAME: read_data = {pending_sf, current_sf};
      REG_DESC_BASE_LO: read_data = desc_base_q[31:0];
      REG_DESC_BASE_HI: read_data = 32'(desc_base_q[AXI_ADDR_W-1:32]);
      REG_DESC_SIZE: read_data = 32'(desc_size_q);
      REG_DESC_PROD: read_data = 32'(desc_prod_q);
      REG_DESC_CONS: read_data = 32'(desc_cons_i);
      REG_RPT_BASE_LO: read_data = rpt_base_q[31:0];
      REG_RPT_BASE_HI: read_data = 32'(rpt_base_q[AXI_ADDR_W-1:32]);
      REG_PAY_BASE_LO: read_data = pay_base_q[31:0];
      REG_PAY_BASE_HI: read_data = 32'(pay_base_q[AXI_ADDR_W-1:32]);
      REG_RING_SIZE: read_data = 32'(ring_size_q);
      REG_PAY_SLOT: read_data = 32'(pay_slot_q);
      REG_RPT_PROD: read_data = 32'(rpt_prod_i);
      REG_RPT_CONS: read_data = 32'(rpt_cons_q);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      REG_IRQ_STATUS: read_data = 32'(irq_status);
      REG_IRQ_COALESCE: read_data = irq_coalesce_q;
      REG_SCRUB_INTERVAL: read_data = scrub_interval_q;
      REG_SH_MF_SEL: read_data = 32'(shadow_q.mf_sel);
      REG_SH_DET_THR: read_data = 32'(shadow_q.det_thr[0]);
      REG_SH_DET_THR + 12'h004: read_data = 32'(shadow_q.det_thr[1]);
      REG_SH_DET_THR + 12'h008: read_data = 32'(shadow_q.det_thr[2]);
      REG_SH_DET_THR + 12'h00C: read_data = 32'(shadow_q.det_thr[3]);
      REG_SH_COLL_RATIO: read_data = 32'(shadow_q.coll_ratio);
      REG_SH_UW_THR: read_data = 32'(shadow_q.uw_thr);
      REG_SH_LOOP_GAIN: read_data = {shadow_q.loop_ki, shadow_q.loop_kp};
      REG_SH_APSK_RADII: read_data = {shadow_q.apsk_r2, shadow_q.apsk_r1};
      REG_SH_LLR_SCALE: read_data = 32'(shadow_q.llr_scale);
      REG_SH_DEC_CTRL: begin
        read_data = {18'd0, shadow_q.max_iter, 7'd0, shadow_q.early_stop};
      end
      REG_COMMIT: read_data = {15'd0, pending, pending_sf};
      default: begin
        if (s_axil_araddr_i[1:0] != 2'b00) begin
          read_error = 1'b1;
        end else if (s_axil_araddr_i >= REG_WDOG_BASE &&
                     s_axil_araddr_i < REG_WDOG_BASE + AXIL_ADDR_W'(4 * STATIC_STAGES)) begin
          read_data = wdog_limit_q[read_stage];
        end else if (s_axil_araddr_i >= REG_CNT_BASE &&
                     s_axil_araddr_i < REG_CNT_BASE + AXIL_ADDR_W'(4 * ALL_COUNTERS)) begin
          if (read_counter < 5'(OUT_COUNTERS)) begin
            read_data = counters_i[read_counter[3:0]];
          end else begin
            read_data = ctrl_counters[read_counter[3:0]];
          end
        end else if (s_axil_araddr_i >= REG_MF_COEF_BASE && s_axil_araddr_i < REG_MF_COEF_END &&
                     read_tap < 5'(MF_UNIQUE)) begin
          read_data = 32'(mf_coef_q[read_set][read_tap]);
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AXI_RESP_OKAY;
      cnt_hi_q  <= '0;
    end else begin
      if (s_axil_rvalid_o && s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
      if (read_en) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
        r_resp_q  <= read_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (s_axil_araddr_i == REG_SAMPLE_CNT_LO) begin
          cnt_hi_q <= wr_cnt_i[CNT_W-1:32];
        end
      end
    end
  end

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================

  always_comb begin
    static_o                = '0;
    static_o.enable         = enable_q;
    static_o.desc_base      = desc_base_q;
    static_o.desc_size      = desc_size_q;
    static_o.rpt_base       = rpt_base_q;
    static_o.pay_base       = pay_base_q;
    static_o.ring_size      = ring_size_q;
    static_o.pay_slot       = pay_slot_q;
    static_o.mf_coef        = mf_coef_q;
    static_o.wdog_limit     = wdog_limit_q;
    static_o.scrub_interval = scrub_interval_q;
  end

  assign desc_prod_o = desc_prod_q;
  assign rpt_cons_o  = rpt_cons_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_HANDSHAKE(a_b_handshake, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `PBD_ASSERT_HANDSHAKE(a_r_handshake, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o,
                                                                          s_axil_rresp_o})
  `PBD_ASSERT(a_flush_pulse, flush_o.start |=> !flush_o.start)

endmodule
