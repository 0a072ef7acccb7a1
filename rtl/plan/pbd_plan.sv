// ============================================================================
// pbd_plan.sv : descriptor fetch, checks, code parameters, slot queue
// ============================================================================

`include "pbd_assert.svh"

module pbd_plan
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_static_t                    cfg_i,
  input  pbd_flush_t                     flush_i,
  input  pbd_drop_t                      drop_i,
  input  pbd_cnt_t                       wr_cnt_i,
  input  logic                           wr_cnt_valid_i,

  input  logic [15:0]                    desc_prod_i,
  output logic [15:0]                    desc_cons_o,

  // AXI4 read channels
  output logic                           ar_valid_o,
  input  logic                           ar_ready_i,
  output pbd_axi_a_t                     ar_o,
  input  logic                           r_valid_i,
  output logic                           r_ready_o,
  input  pbd_axi_r_t                     r_i,

  // Superframe change handshake with pbd_ctrl
  output pbd_sf_req_t                    sf_req_o,
  input  logic                           sf_ack_i,
  input  logic                           epoch_i,
  output pbd_epoch_evt_t                 issue_o,

  output logic                           ctx_valid_o,
  input  logic                           ctx_ready_i,
  output pbd_ctx_t                       ctx_o,

  output pbd_protect_t                   protect_o,
  output logic                           idle_o
);

endmodule
