// ============================================================================
// pbd_out.sv : payload and report writer, rings, counters
// ============================================================================

`include "pbd_assert.svh"

module pbd_out
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_static_t                    cfg_i,

  input  logic                           ctx_valid_i,
  output logic                           ctx_ready_o,
  input  pbd_ctx_t                       ctx_i,
  input  logic                           pay_valid_i,
  output logic                           pay_ready_o,
  input  pbd_pay_beat_t                  pay_i,

  input  logic [15:0]                    rpt_cons_i,
  output logic [15:0]                    rpt_prod_o,

  // AXI4 write channels
  output logic                           aw_valid_o,
  input  logic                           aw_ready_i,
  output pbd_axi_a_t                     aw_o,
  output logic                           w_valid_o,
  input  logic                           w_ready_i,
  output pbd_axi_w_t                     w_o,
  input  logic                           b_valid_i,
  output logic                           b_ready_o,
  input  pbd_axi_b_t                     b_i,

  output logic                           report_event_o,
  output logic                           error_event_o,
  output pbd_epoch_evt_t                 retire_o,
  output pbd_counters_t                  counters_o,
  output pbd_stage_stat_t                stat_o
);

endmodule
