// ============================================================================
// pbd_llr_store.sv : two SECDED LLR buffers, owner bits, decoder queue
// ============================================================================

`include "pbd_assert.svh"

module pbd_llr_store
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_flush_t                     flush_i,
  input  logic                           scrub_tick_i,
  output logic                           init_done_o,

  // Rate-recovery port
  input  pbd_llr_rd_t                    rrec_rd_i,
  output pbd_llr_rsp_t                   rrec_rsp_o,
  input  pbd_llr_wr_t                    rrec_wr_i,
  input  pbd_release_t                   rrec_release_i,

  // Decoder port
  input  pbd_llr_rd_t                    ldpc_rd_i,
  output pbd_llr_rsp_t                   ldpc_rsp_o,
  input  pbd_llr_wr_t                    ldpc_wr_i,
  input  pbd_release_t                   ldpc_release_i,

  // Decoder queue, two entries
  input  logic                           job_valid_i,
  output logic                           job_ready_o,
  input  pbd_dec_job_t                   job_i,
  output logic                           job_valid_o,
  input  logic                           job_ready_i,
  output pbd_dec_job_t                   job_o,

  // Owner per buffer: 0 rate recovery, 1 decoder
  output logic [1:0]                     owner_o,
  output logic                           idle_o,
  output pbd_ecc_event_t                 ecc_o
);

endmodule
