// ============================================================================
// pbd_ctrl.sv : registers, shadow banks, watchdogs, flush, scrub, interrupt
// ============================================================================

`include "pbd_assert.svh"

module pbd_ctrl
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // AXI4-Lite subordinate
  input  logic                           s_axil_awvalid_i,
  output logic                           s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0]         s_axil_awaddr_i,
  input  logic                           s_axil_wvalid_i,
  output logic                           s_axil_wready_o,
  input  logic [AXIL_DATA_W-1:0]         s_axil_wdata_i,
  input  logic [AXIL_DATA_W/8-1:0]       s_axil_wstrb_i,
  output logic                           s_axil_bvalid_o,
  input  logic                           s_axil_bready_i,
  output logic [1:0]                     s_axil_bresp_o,
  input  logic                           s_axil_arvalid_i,
  output logic                           s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0]         s_axil_araddr_i,
  output logic                           s_axil_rvalid_o,
  input  logic                           s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0]         s_axil_rdata_o,
  output logic [1:0]                     s_axil_rresp_o,
  output logic                           irq_o,

  // Configuration
  output pbd_static_t                    static_o,
  output pbd_shadow_t [1:0]              bank_o,
  output logic                           epoch_o,
  output pbd_flush_t                     flush_o,
  output logic                           scrub_tick_o,

  // Rings
  output logic [15:0]                    desc_prod_o,
  input  logic [15:0]                    desc_cons_i,
  output logic [15:0]                    rpt_cons_o,
  input  logic [15:0]                    rpt_prod_i,

  // Superframe and epoch tracking
  input  pbd_sf_req_t                    sf_req_i,
  output logic                           sf_ack_o,
  input  pbd_epoch_evt_t                 issue_i,
  input  pbd_epoch_evt_t                 retire_i,

  // Status from the data path
  input  pbd_cnt_t                       wr_cnt_i,
  input  logic                           init_done_i,
  input  pbd_stage_stat_t [STAGES-1:0]   stage_stat_i,
  input  logic                           idle_i,
  input  pbd_counters_t                  counters_i,
  input  pbd_ecc_event_t [2:0]           ecc_i,
  input  logic                           gap_event_i,
  input  logic                           drop_event_i,
  input  logic                           report_event_i,
  input  logic                           error_event_i
);

endmodule
