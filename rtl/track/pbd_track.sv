// ============================================================================
// pbd_track.sv : pilot and decision-directed phase tracking, Es/N0, UW check
// ============================================================================

`include "pbd_assert.svh"

module pbd_track
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_shadow_t [1:0]              bank_i,
  input  pbd_flush_t                     flush_i,

  input  logic                           ctx_valid_i,
  output logic                           ctx_ready_o,
  input  pbd_ctx_t                       ctx_i,

  input  logic                           sym_valid_i,
  output logic                           sym_ready_o,
  input  pbd_sym_beat_t                  sym_i,

  output logic                           ctx_valid_o,
  input  logic                           ctx_ready_i,
  output pbd_ctx_t                       ctx_o,

  // Data symbols only, phase corrected
  output logic                           sym_valid_o,
  input  logic                           sym_ready_i,
  output pbd_sym_beat_t                  sym_o,

  output pbd_stage_stat_t                stat_o
);

endmodule
