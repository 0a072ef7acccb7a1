// ============================================================================
// pbd_ram_sp.sv : synthesis stand-in with ideal SRAM ports
// ============================================================================

module pbd_ram_sp #(
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [DATA_W-1:0] wdata_i,
    output logic [DATA_W-1:0] rdata_o
);

  localparam int unsigned MACRO_BITS = 4096;
  localparam int unsigned PORT_DATA_W = 4096;
  localparam int unsigned PORT_ADDR_W = 16;

  if (DATA_W * DEPTH > MACRO_BITS) begin : g_macro

    // Arrays above the flop limit become an ideal black box until the
    // wrapper maps them to SG13G2 SRAM macros.
    if (DATA_W > PORT_DATA_W || ADDR_W > PORT_ADDR_W) begin : g_too_wide
      $error("pbd_ram_sp: %0d x %0d exceeds the ideal macro ports", DEPTH, DATA_W);
    end

    logic [PORT_DATA_W-1:0] rdata;

    pbd_sram_ideal_sp #(
        .DATA_W(DATA_W),
        .DEPTH (DEPTH)
    ) u_macro (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (PORT_ADDR_W'(addr_i)),
        .wdata_i(PORT_DATA_W'(wdata_i)),
        .rdata_o(rdata)
    );

    assign rdata_o = rdata[DATA_W-1:0];

  end else begin : g_flops

    logic [DATA_W-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

  end

endmodule
