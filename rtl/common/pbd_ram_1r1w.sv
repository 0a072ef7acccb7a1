// ============================================================================
// pbd_ram_1r1w.sv : one-read one-write array
// ============================================================================

`include "pbd_assert.svh"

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

`ifdef SYNTHESIS

  // Arrays up to FLOP_BITS stay flip-flops
  localparam int unsigned FLOP_BITS = 4096;

  // ==========================================================================
  // SG13G2 two-port macro selection
  // ==========================================================================

  // Candidate macros, 32 bits wide, with their areas in um2. Rows beyond the
  // last full macro bank are kept in flip-flops when that costs less area
  // than another bank of macros (FLOP_AREA per bit, flop and its write mux).
  localparam int unsigned KINDS = 4;
  localparam int unsigned MACRO_W = 32;
  localparam int unsigned FLOP_AREA = 60;
  localparam int unsigned KIND_DEPTH[KINDS] = '{64, 256, 512, 1024};
  localparam int unsigned KIND_AREA[KINDS] = '{52621, 96267, 150650, 264167};

  localparam int unsigned COLS = (DATA_W + MACRO_W - 1) / MACRO_W;

  function automatic bit tail_in_flops(input int unsigned kind);
    int unsigned full;
    int unsigned rest;
    full = DEPTH / KIND_DEPTH[kind];
    rest = DEPTH % KIND_DEPTH[kind];
    return (full > 0) && (rest > 0) && (rest * DATA_W * FLOP_AREA < COLS * KIND_AREA[kind]);
  endfunction

  function automatic int unsigned kind_area(input int unsigned kind);
    int unsigned full;
    int unsigned rest;
    full = DEPTH / KIND_DEPTH[kind];
    rest = DEPTH % KIND_DEPTH[kind];
    if (tail_in_flops(kind)) begin
      return full * COLS * KIND_AREA[kind] + rest * DATA_W * FLOP_AREA;
    end
    return ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) * COLS * KIND_AREA[kind];
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < KINDS; kind++) begin
      if (kind_area(kind) < kind_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (DATA_W * DEPTH > FLOP_BITS) begin : g_macro
    localparam int unsigned KIND = best_kind();
    localparam int unsigned M_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
    localparam bit TAIL_FLOPS = tail_in_flops(KIND);
    localparam int unsigned BANKS = TAIL_FLOPS ? DEPTH / M_DEPTH
                                               : (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int unsigned TAIL = TAIL_FLOPS ? DEPTH % M_DEPTH : 0;
    localparam int unsigned SEL_W = (BANKS + 1 > 1) ? $clog2(BANKS + 1) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [M_ADDR_W-1:0] rd_row;
    logic [M_ADDR_W-1:0] wr_row;
    logic [   SEL_W-1:0] rd_sel;
    logic [   SEL_W-1:0] wr_sel;
    logic [   SEL_W-1:0] rd_sel_q;
    logic [   PAD_W-1:0] wr_pad;
    logic [   PAD_W-1:0] bank_data [BANKS];
    logic [  DATA_W-1:0] tail_data_q;

    // Bank index and row within the bank
    assign rd_row = M_ADDR_W'(rd_addr_i);
    assign wr_row = M_ADDR_W'(wr_addr_i);
    assign rd_sel = SEL_W'(32'(rd_addr_i) >> M_ADDR_W);
    assign wr_sel = SEL_W'(32'(wr_addr_i) >> M_ADDR_W);
    assign wr_pad = PAD_W'(wr_data_i);

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_sel_q <= rd_sel;
      end
    end

    // Port A writes and port B reads. The macro has no collision handling,
    // so a read of the row written in the same cycle returns undefined data.
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic wr_here;
      logic rd_here;

      assign wr_here = wr_en_i && (wr_sel == SEL_W'(bank));
      assign rd_here = rd_en_i && (rd_sel == SEL_W'(bank));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_W-1:0] din;
        logic [MACRO_W-1:0] dout;

        assign din = wr_pad[col*MACRO_W+:MACRO_W];
        assign bank_data[bank][col*MACRO_W+:MACRO_W] = dout;

        if (KIND == 0) begin : g_64x32
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (clk_i),
              .A_MEN (wr_here),
              .A_WEN (wr_here),
              .A_REN (1'b0),
              .A_ADDR(wr_row),
              .A_DIN (din),
              .A_DLY (1'b1),
              .A_DOUT(),
              .B_CLK (clk_i),
              .B_MEN (rd_here),
              .B_WEN (1'b0),
              .B_REN (rd_here),
              .B_ADDR(rd_row),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(dout)
          );
        end else if (KIND == 1) begin : g_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (wr_here),
              .A_WEN      (wr_here),
              .A_REN      (1'b0),
              .A_ADDR     (wr_row),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (rd_here),
              .B_WEN      (1'b0),
              .B_REN      (rd_here),
              .B_ADDR     (rd_row),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (KIND == 2) begin : g_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (wr_here),
              .A_WEN      (wr_here),
              .A_REN      (1'b0),
              .A_ADDR     (wr_row),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (rd_here),
              .B_WEN      (1'b0),
              .B_REN      (rd_here),
              .B_ADDR     (rd_row),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (wr_here),
              .A_WEN      (wr_here),
              .A_REN      (1'b0),
              .A_ADDR     (wr_row),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (rd_here),
              .B_WEN      (1'b0),
              .B_REN      (rd_here),
              .B_ADDR     (rd_row),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (dout),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
    end

    // Tail rows in flip-flops, read registered like the macros. The rows are
    // a packed array so that no memory above FLOP_BITS is inferred.
    if (TAIL > 0) begin : g_tail
      logic [TAIL-1:0][DATA_W-1:0] row_q;

      for (genvar row = 0; row < TAIL; row++) begin : g_row
        always_ff @(posedge clk_i) begin
          if (wr_en_i && (wr_sel == SEL_W'(BANKS)) && (wr_row == M_ADDR_W'(row))) begin
            row_q[row] <= wr_data_i;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_en_i && (rd_sel == SEL_W'(BANKS))) begin
          tail_data_q <= row_q[rd_row];
        end
      end
    end else begin : g_no_tail
      assign tail_data_q = '0;
    end

    always_comb begin
      rd_data_o = tail_data_q;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (rd_sel_q == SEL_W'(bank)) begin
          rd_data_o = bank_data[bank][DATA_W-1:0];
        end
      end
    end

  end else begin : g_flops

`endif

    // ========================================================================
    // Behavioural array
    // ========================================================================

    logic [DATA_W-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // Read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end

`ifdef SYNTHESIS
  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The macros return undefined data for a read of the row written in the
  // same cycle, while the behavioural array returns the old word.
  `PBD_ASSERT(no_macro_collision,
              (DATA_W * DEPTH > 4096) |-> !(rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i)))
  `PBD_ASSERT(rd_addr_in_range, rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  `PBD_ASSERT(wr_addr_in_range, wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  `PBD_ASSERT_KNOWN(enables_known, {rd_en_i, wr_en_i})

endmodule
