// ============================================================================
// pbd_tb_if.sv : testbench bus interfaces
// ============================================================================

interface pbd_axis_if (
  input logic clk
);
  import pbd_pkg::*;

  logic                  rst_n;
  logic                  tvalid;
  logic                  tready;
  logic [2*SAMPLE_W-1:0] tdata;
  logic [CNT_W-1:0]      tuser;
endinterface

interface pbd_axi_if (
  input logic clk
);
  import pbd_pkg::*;

  logic                  rst_n;

  // write address, data and response
  logic                  awvalid;
  logic                  awready;
  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp;

  // read address and data
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
endinterface

interface pbd_axil_if (
  input logic clk
);
  import pbd_pkg::*;

  logic                     rst_n;
  logic                     awvalid;
  logic                     awready;
  logic [AXIL_ADDR_W-1:0]   awaddr;
  logic                     wvalid;
  logic                     wready;
  logic [AXIL_DATA_W-1:0]   wdata;
  logic [AXIL_DATA_W/8-1:0] wstrb;
  logic                     bvalid;
  logic                     bready;
  logic [1:0]               bresp;
  logic                     arvalid;
  logic                     arready;
  logic [AXIL_ADDR_W-1:0]   araddr;
  logic                     rvalid;
  logic                     rready;
  logic [AXIL_DATA_W-1:0]   rdata;
  logic [1:0]               rresp;
  logic                     irq;
endinterface

// Block job handshakes inside one instance, for the cover monitor
interface pbd_jobs_if (
  input logic clk
);
  import pbd_pkg::*;

  logic          ctx_take;
  pbd_ctx_t      ctx;
  logic          push;
  pbd_dec_job_t  pushed;
  logic          pop;
  pbd_dec_job_t  popped;
  logic          hand;
  pbd_dec_item_t handed;
  logic          flush;
  pbd_drop_t     drop;
endinterface
