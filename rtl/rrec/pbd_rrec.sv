// ============================================================================
// pbd_rrec.sv : bit deinterleave and circular-buffer rate recovery
// ============================================================================

`include "pbd_assert.svh"

module pbd_rrec
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_flush_t                     flush_i,

  input  logic                           ctx_valid_i,
  output logic                           ctx_ready_o,
  input  pbd_ctx_t                       ctx_i,

  input  logic                           llr_valid_i,
  output logic                           llr_ready_o,
  input  pbd_llr_beat_t                  llr_i,

  // LLR store, rate-recovery side
  input  logic [1:0]                     owner_i,
  output pbd_llr_rd_t                    rd_o,
  input  pbd_llr_rsp_t                   rsp_i,
  output pbd_llr_wr_t                    wr_o,
  output pbd_release_t                   release_o,

  // Decoder queue push, every context in order
  output logic                           job_valid_o,
  input  logic                           job_ready_i,
  output pbd_dec_job_t                   job_o,

  output pbd_stage_stat_t                stat_o
);

endmodule
