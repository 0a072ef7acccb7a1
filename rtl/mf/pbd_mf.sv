// ============================================================================
// pbd_mf.sv : root-raised-cosine matched filter, one delay line per requester
// ============================================================================

`include "pbd_assert.svh"

module pbd_mf
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_static_t                    cfg_i,
  input  pbd_shadow_t [1:0]              bank_i,

  input  logic                           raw_valid_i,
  output logic                           raw_ready_o,
  input  pbd_raw_beat_t                  raw_i,

  // Filtered samples, valid per requester on one shared bus
  output logic [1:0]                     fs_valid_o,
  input  logic [1:0]                     fs_ready_i,
  output pbd_fs_beat_t                   fs_o
);

endmodule
