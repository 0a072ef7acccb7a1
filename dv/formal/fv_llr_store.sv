// ============================================================================
// fv_llr_store.sv : formal harness, LLR buffer ownership
// ============================================================================

module fv_llr_store
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_flush_t   flush_i,
    input logic         scrub_tick_i,
    input pbd_llr_rd_t  rrec_rd_i,
    input pbd_llr_wr_t  rrec_wr_i,
    input pbd_release_t rrec_release_i,
    input pbd_llr_rd_t  ldpc_rd_i,
    input pbd_llr_wr_t  ldpc_wr_i,
    input pbd_release_t ldpc_release_i,
    input logic         job_valid_i,
    input pbd_dec_job_t job_i,
    input logic         job_ready_i
);

  logic           init_done;
  pbd_llr_rsp_t   rrec_rsp;
  pbd_llr_dec_rsp_t ldpc_rsp;
  logic           job_ready;
  logic           job_valid;
  pbd_dec_job_t   job;
  logic     [1:0] owner;
  logic           idle;
  pbd_ecc_event_t [LLR_ECC_RAMS-1:0] ecc;

  pbd_llr_store u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .scrub_tick_i  (scrub_tick_i),
      .init_done_o   (init_done),
      .rrec_rd_i     (rrec_rd_i),
      .rrec_rsp_o    (rrec_rsp),
      .rrec_wr_i     (rrec_wr_i),
      .rrec_release_i(rrec_release_i),
      .ldpc_rd_i     (ldpc_rd_i),
      .ldpc_rsp_o    (ldpc_rsp),
      .ldpc_wr_i     (ldpc_wr_i),
      .ldpc_release_i(ldpc_release_i),
      .job_valid_i   (job_valid_i),
      .job_ready_o   (job_ready),
      .job_i         (job_i),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready_i),
      .job_o         (job),
      .owner_o       (owner),
      .idle_o        (idle),
      .ecc_o         (ecc)
  );

  // ==========================================================================
  // Holder model
  // ==========================================================================

  // Each buffer is held by rate recovery, the decoder queue or the decoder.
  // The model moves it on the handshakes at the store's ports only.
  typedef enum logic [1:0] {
    HOLD_RREC,
    HOLD_QUEUE,
    HOLD_LDPC
  } holder_e;

  holder_e [1:0] holder_q;
  logic          flushing;
  logic          push;
  logic          pop;
  logic          flushed_q;

  assign flushing = flush_i.start || flush_i.active;
  assign push     = job_valid_i && job_ready;
  assign pop      = job_valid && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holder_q  <= {HOLD_RREC, HOLD_RREC};
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= flush_i.start;
      if (flush_i.start) begin
        holder_q <= {HOLD_RREC, HOLD_RREC};
      end else begin
        if (push && job_i.ctx.buf_valid && !flushing) begin
          holder_q[job_i.buf_idx] <= HOLD_QUEUE;
        end
        if (pop && job.ctx.buf_valid) begin
          holder_q[job.buf_idx] <= HOLD_LDPC;
        end
        if (ldpc_release_i.valid && holder_q[ldpc_release_i.buf_idx] == HOLD_LDPC) begin
          holder_q[ldpc_release_i.buf_idx] <= HOLD_RREC;
        end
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

  // Rate recovery hands over only a buffer it owns, under its own index.
  // Releases and accesses from either side are left free.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && job_valid_i && job_i.ctx.buf_valid) begin
      assume (owner[job_i.buf_idx] == 1'b0);
      assume (job_i.buf_idx == job_i.ctx.buf_idx);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && init_done) begin
      p_owner0     : assert (owner[0] == (holder_q[0] != HOLD_RREC));
      p_owner1     : assert (owner[1] == (holder_q[1] != HOLD_RREC));
      p_job_queued : assert (!(job_valid && job.ctx.buf_valid) ||
                             holder_q[job.buf_idx] == HOLD_QUEUE);
      p_flush_free : assert (!flushed_q || owner == 2'b00);
      p_flush_jobs : assert (!(flushed_q && job_valid) || !job.ctx.buf_valid);
      p_idle       : assert (!idle || owner == 2'b00);
    end
    if (rst_ni) begin
      p_holder0    : assert (holder_q[0] != 2'd3);
      p_holder1    : assert (holder_q[1] != 2'd3);
    end
  end

endmodule
