// ============================================================================
// pbd_ingest.sv : sample intake, SECDED sample buffer, read service
// ============================================================================

`include "pbd_assert.svh"

module pbd_ingest
  import pbd_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  pbd_static_t                    cfg_i,
  input  pbd_flush_t                     flush_i,
  input  logic                           scrub_tick_i,
  output logic                           init_done_o,

  // AXI4-Stream samples
  input  logic                           s_axis_tvalid_i,
  output logic                           s_axis_tready_o,
  input  logic [2*SAMPLE_W-1:0]          s_axis_tdata_i,
  input  logic [CNT_W-1:0]               s_axis_tuser_i,

  // Write counter: every sample below it has been written
  output pbd_cnt_t                       wr_cnt_o,
  output logic                           wr_cnt_valid_o,
  output logic                           gap_event_o,

  // Read requests, index REQ_DETECT or REQ_ESTIM
  input  logic [1:0]                     rd_req_valid_i,
  output logic [1:0]                     rd_req_ready_o,
  input  pbd_rd_req_t [1:0]              rd_req_i,
  input  logic [1:0]                     rd_cancel_i,

  // Raw samples to the matched filter
  output logic                           raw_valid_o,
  input  logic                           raw_ready_i,
  output pbd_raw_beat_t                  raw_o,

  // Protect pointer sources: 0 plan, 1 detect, 2 estim
  input  pbd_protect_t [2:0]             protect_i,
  output pbd_drop_t                      drop_o,

  output pbd_ecc_event_t                 ecc_o
);

endmodule
