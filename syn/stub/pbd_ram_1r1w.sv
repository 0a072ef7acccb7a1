// ============================================================================
// pbd_ram_1r1w.sv : synthesis stand-in with ideal SRAM ports
// ============================================================================

module pbd_ram_1r1w #(
    parameter  int unsigned DATA_W = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [DATA_W-1:0] rd_data_o,

    input logic              wr_en_i,
    input logic [ADDR_W-1:0] wr_addr_i,
    input logic [DATA_W-1:0] wr_data_i
);

  localparam int unsigned MACRO_BITS = 4096;
  localparam int unsigned PORT_DATA_W = 4096;
  localparam int unsigned PORT_ADDR_W = 16;

  if (DATA_W * DEPTH > MACRO_BITS) begin : g_macro

    // Arrays above the flop limit become an ideal black box until the
    // wrapper maps them to SG13G2 SRAM macros.
    if (DATA_W > PORT_DATA_W || ADDR_W > PORT_ADDR_W) begin : g_too_wide
      $error("pbd_ram_1r1w: %0d x %0d exceeds the ideal macro ports", DEPTH, DATA_W);
    end

    logic [PORT_DATA_W-1:0] rd_data;

    pbd_sram_ideal_1r1w #(
        .DATA_W(DATA_W),
        .DEPTH (DEPTH)
    ) u_macro (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(PORT_ADDR_W'(rd_addr_i)),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(PORT_ADDR_W'(wr_addr_i)),
        .wr_data_i(PORT_DATA_W'(wr_data_i))
    );

    assign rd_data_o = rd_data[DATA_W-1:0];

  end else begin : g_flops

    logic [DATA_W-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end

  end

endmodule
