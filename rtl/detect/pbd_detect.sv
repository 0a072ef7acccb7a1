// ============================================================================
// pbd_detect.sv : preamble search, threshold and collision decision
// ============================================================================

`include "pbd_assert.svh"

module pbd_detect
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_shadow_t [1:0]              bank_i,
  input  pbd_flush_t                     flush_i,
  input  pbd_drop_t                      drop_i,

  input  logic                           ctx_valid_i,
  output logic                           ctx_ready_o,
  input  pbd_ctx_t                       ctx_i,

  output logic                           rd_req_valid_o,
  input  logic                           rd_req_ready_i,
  output pbd_rd_req_t                    rd_req_o,
  output logic                           rd_cancel_o,

  input  logic                           fs_valid_i,
  output logic                           fs_ready_o,
  input  pbd_fs_beat_t                   fs_i,

  output logic                           ctx_valid_o,
  input  logic                           ctx_ready_i,
  output pbd_ctx_t                       ctx_o,

  output pbd_protect_t                   protect_o,
  output pbd_stage_stat_t                stat_o
);

endmodule
