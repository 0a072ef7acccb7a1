// ============================================================================
// pbd_ram_sp.sv : single-port array
// ============================================================================

`include "pbd_assert.svh"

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

`ifdef SYNTHESIS

  // Arrays up to FLOP_BITS stay flip-flops
  localparam int unsigned FLOP_BITS = 4096;

  // ==========================================================================
  // SG13G2 single-port macro selection
  // ==========================================================================

  // Candidate macros with their areas in um2. Rows beyond the last full
  // macro bank are kept in flip-flops when that costs less area than another
  // bank of macros (FLOP_AREA per bit, flop and its write mux).
  localparam int unsigned KINDS = 5;
  localparam int unsigned FLOP_AREA = 60;
  localparam int unsigned KIND_DEPTH[KINDS] = '{1024, 1024, 2048, 4096, 8192};
  localparam int unsigned KIND_WIDTH[KINDS] = '{32, 64, 64, 16, 32};
  localparam int unsigned KIND_AREA[KINDS] = '{140183, 263946, 491634, 257609, 939915};

  function automatic int unsigned kind_cols(input int unsigned kind);
    return (DATA_W + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind];
  endfunction

  function automatic bit tail_in_flops(input int unsigned kind);
    int unsigned full;
    int unsigned rest;
    full = DEPTH / KIND_DEPTH[kind];
    rest = DEPTH % KIND_DEPTH[kind];
    return (full > 0) && (rest > 0)
        && (rest * DATA_W * FLOP_AREA < kind_cols(kind) * KIND_AREA[kind]);
  endfunction

  function automatic int unsigned kind_area(input int unsigned kind);
    int unsigned full;
    int unsigned rest;
    full = DEPTH / KIND_DEPTH[kind];
    rest = DEPTH % KIND_DEPTH[kind];
    if (tail_in_flops(kind)) begin
      return full * kind_cols(kind) * KIND_AREA[kind] + rest * DATA_W * FLOP_AREA;
    end
    return ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) * kind_cols(kind)
         * KIND_AREA[kind];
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
    localparam int unsigned M_W = KIND_WIDTH[KIND];
    localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
    localparam int unsigned COLS = kind_cols(KIND);
    localparam bit TAIL_FLOPS = tail_in_flops(KIND);
    localparam int unsigned BANKS = TAIL_FLOPS ? DEPTH / M_DEPTH
                                               : (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int unsigned TAIL = TAIL_FLOPS ? DEPTH % M_DEPTH : 0;
    localparam int unsigned SEL_W = (BANKS + 1 > 1) ? $clog2(BANKS + 1) : 1;
    localparam int unsigned PAD_W = COLS * M_W;

    logic                rd_en;
    logic [M_ADDR_W-1:0] row;
    logic [   SEL_W-1:0] sel;
    logic [   SEL_W-1:0] rd_sel_q;
    logic [   PAD_W-1:0] wr_pad;
    logic [   PAD_W-1:0] bank_data [BANKS];
    logic [  DATA_W-1:0] tail_data_q;

    // Bank index and row within the bank
    assign rd_en  = en_i && !we_i;
    assign row    = M_ADDR_W'(addr_i);
    assign sel    = SEL_W'(32'(addr_i) >> M_ADDR_W);
    assign wr_pad = PAD_W'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (rd_en) begin
        rd_sel_q <= sel;
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic here;

      assign here = en_i && (sel == SEL_W'(bank));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [M_W-1:0] din;
        logic [M_W-1:0] dout;

        assign din = wr_pad[col*M_W+:M_W];
        assign bank_data[bank][col*M_W+:M_W] = dout;

        if (KIND == 4) begin : g_8192x32
          RM_IHPSG13_1P_8192x32_c4 u_macro (
              .A_CLK (clk_i),
              .A_MEN (here),
              .A_WEN (here && we_i),
              .A_REN (here && !we_i),
              .A_ADDR(row),
              .A_DIN (din),
              .A_DLY (1'b1),
              .A_DOUT(dout)
          );
        end else if (KIND == 3) begin : g_4096x16
          RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (here),
              .A_WEN      (here && we_i),
              .A_REN      (here && !we_i),
              .A_ADDR     (row),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (KIND == 2) begin : g_2048x64
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (here),
              .A_WEN      (here && we_i),
              .A_REN      (here && !we_i),
              .A_ADDR     (row),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (KIND == 1) begin : g_1024x64
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (here),
              .A_WEN      (here && we_i),
              .A_REN      (here && !we_i),
              .A_ADDR     (row),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_1024x32
          RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (here),
              .A_WEN      (here && we_i),
              .A_REN      (here && !we_i),
              .A_ADDR     (row),
              .A_DIN      (din),
              .A_DLY      (1'b1),
              .A_DOUT     (dout),
              .A_BM       ('1),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
    end

    // Tail rows in flip-flops, read registered like the macros. Each row is
    // its own register so that no memory above FLOP_BITS is inferred.
    if (TAIL > 0) begin : g_tail
      logic [DATA_W-1:0] row_q[TAIL];

      for (genvar index = 0; index < TAIL; index++) begin : g_row
        always_ff @(posedge clk_i) begin
          if (en_i && we_i && (sel == SEL_W'(BANKS)) && (row == M_ADDR_W'(index))) begin
            row_q[index] <= wdata_i;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_en && (sel == SEL_W'(BANKS))) begin
          tail_data_q <= row_q[row];
        end
      end
    end else begin : g_no_tail
      assign tail_data_q = '0;
    end

    always_comb begin
      rdata_o = tail_data_q;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (rd_sel_q == SEL_W'(bank)) begin
          rdata_o = bank_data[bank][DATA_W-1:0];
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
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

`ifdef SYNTHESIS
  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(addr_in_range, en_i |-> (32'(addr_i) < DEPTH))
  `PBD_ASSERT_KNOWN(enables_known, {en_i, we_i})

endmodule
