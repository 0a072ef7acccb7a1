// ============================================================================
// pbd_demap.sv : max-log soft demapper for the four constellations
// ============================================================================

`include "pbd_assert.svh"

module pbd_demap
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

  output logic                           llr_valid_o,
  input  logic                           llr_ready_i,
  output pbd_llr_beat_t                  llr_o,

  output pbd_stage_stat_t                stat_o
);

endmodule
