// ============================================================================
// pbd_ldpc.sv : 128-lane layered min-sum LDPC decoder with CRC24A
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_shadow_t [1:0]              bank_i,
  input  pbd_flush_t                     flush_i,
  input  logic                           scrub_tick_i,
  output logic                           init_done_o,

  input  logic                           job_valid_i,
  output logic                           job_ready_o,
  input  pbd_dec_job_t                   job_i,

  // LLR store, decoder side
  output pbd_llr_rd_t                    rd_o,
  input  pbd_llr_rsp_t                   rsp_i,
  output pbd_llr_wr_t                    wr_o,
  output pbd_release_t                   release_o,

  // Context with decode results, then payload beats
  output logic                           ctx_valid_o,
  input  logic                           ctx_ready_i,
  output pbd_ctx_t                       ctx_o,
  output logic                           pay_valid_o,
  input  logic                           pay_ready_i,
  output pbd_pay_beat_t                  pay_o,

  output pbd_ecc_event_t                 ecc_o,
  output pbd_stage_stat_t                stat_o
);

endmodule
