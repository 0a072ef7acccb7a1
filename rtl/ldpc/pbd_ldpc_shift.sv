// ============================================================================
// pbd_ldpc_shift.sv : shift values reduced modulo Zc into a table
// ============================================================================

`include "pbd_assert.svh"

module pbd_ldpc_shift
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic kill_i,
    input  logic scrub_tick_i,
    output logic init_done_o,

    // Table fill
    input  logic              start_i,
    input  logic              bg2_i,
    input  logic [       2:0] ils_i,
    input  logic [  ZC_W-1:0] zc_i,
    input  logic [EDGE_W-1:0] edges_i,
    output logic              done_o,

    // Lookup, data two cycles after the request
    input  logic                        rd_en_i,
    input  logic           [EDGE_W-1:0] rd_addr_i,
    output pbd_ldpc_rot_t               rd_rot_o,
    output pbd_ecc_event_t              rd_ecc_o,
    output pbd_ecc_event_t              ecc_o
);

  localparam int unsigned STEPS = 8;
  localparam int unsigned STEPS_PER_PIPE = 1;
  localparam int unsigned PIPES = STEPS / STEPS_PER_PIPE;
  localparam int unsigned WIDE_W = 16;
  localparam int unsigned ROT_W = $bits(pbd_ldpc_rot_t);

  // ==========================================================================
  // Edge walk
  // ==========================================================================

  logic                   walk_q;
  logic [     EDGE_W-1:0] walk_addr_q;
  logic [     EDGE_W-1:0] edges_q;
  logic                   bg2_q;
  logic [            2:0] ils_q;
  logic [       ZC_W-1:0] zc_q;
  logic [SHIFT_RAW_W-1:0] rom_shift;

  // Columns and layer bases of this table instance serve the sequencer only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      COL_W-1:0] rom_col;
  logic                   rom_last;
  logic [     EDGE_W-1:0] rom_base;
  /* verilator lint_on UNUSEDSIGNAL */

  pbd_ldpc_rom u_rom (
      .bg2_i  (bg2_q),
      .ils_i  (ils_q),
      .edge_i (walk_addr_q),
      .col_o  (rom_col),
      .last_o (rom_last),
      .shift_o(rom_shift),
      .layer_i('0),
      .base_o (rom_base)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q      <= 1'b0;
      walk_addr_q <= '0;
      edges_q     <= '0;
      bg2_q       <= 1'b0;
      ils_q       <= '0;
      zc_q        <= '0;
    end else if (kill_i) begin
      walk_q <= 1'b0;
    end else if (start_i) begin
      walk_q      <= 1'b1;
      walk_addr_q <= '0;
      edges_q     <= edges_i;
      bg2_q       <= bg2_i;
      ils_q       <= ils_i;
      zc_q        <= zc_i;
    end else if (walk_q) begin
      walk_addr_q <= walk_addr_q + 1'b1;
      if (walk_addr_q == edges_q - 1'b1) begin
        walk_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Reduction by conditional subtraction of Zc * 2^j, j = 7 down to 0
  // ==========================================================================

  logic [  PIPES:0]             pipe_valid_q;
  logic [  PIPES:0][EDGE_W-1:0] pipe_addr_q;
  logic [  PIPES:0][WIDE_W-1:0] pipe_value_q;
  logic [PIPES-1:0][WIDE_W-1:0] pipe_value_d;

  always_comb begin
    for (int unsigned pipe = 0; pipe < PIPES; pipe++) begin
      pipe_value_d[pipe] = pipe_value_q[pipe];
      for (int unsigned step = 0; step < STEPS_PER_PIPE; step++) begin
        automatic int unsigned power = STEPS - 1 - pipe * STEPS_PER_PIPE - step;
        automatic logic [WIDE_W:0] difference;
        difference = {1'b0, pipe_value_d[pipe]} - ((WIDE_W + 1)'(zc_q) << power);
        if (!difference[WIDE_W]) begin
          pipe_value_d[pipe] = difference[WIDE_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else if (kill_i) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPES-1:0], walk_q};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_addr_q[0]  <= walk_addr_q;
    pipe_value_q[0] <= WIDE_W'(rom_shift);
    for (int unsigned pipe = 0; pipe < PIPES; pipe++) begin
      pipe_addr_q[pipe+1]  <= pipe_addr_q[pipe];
      pipe_value_q[pipe+1] <= pipe_value_d[pipe];
    end
  end

  // ==========================================================================
  // Table
  // ==========================================================================

  pbd_ldpc_rot_t             table_wdata;
  logic          [ROT_W-1:0] table_rdata;
  logic                      table_corrected;
  logic                      table_uncorrectable;
  logic                      table_rd_valid;

  assign table_wdata.a = pipe_value_q[PIPES][SHIFT_W-1:0];
  assign table_wdata.b = zc_q - ZC_W'(pipe_value_q[PIPES]);

  pbd_ecc_ram_1r1w #(
      .WORD_W(ROT_W),
      .WORDS (1),
      .DEPTH (EDGE_MAX)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done_o),
      .rd_en_i           (rd_en_i),
      .rd_addr_i         (rd_addr_i),
      .rd_valid_o        (table_rd_valid),
      .rd_data_o         (table_rdata),
      .rd_corrected_o    (table_corrected),
      .rd_uncorrectable_o(table_uncorrectable),
      .wr_en_i           (pipe_valid_q[PIPES]),
      .wr_addr_i         (pipe_addr_q[PIPES]),
      .wr_data_i         (table_wdata),
      .scrub_tick_i      (scrub_tick_i),
      .ecc_o             (ecc_o)
  );

  assign rd_rot_o               = table_rdata;
  assign rd_ecc_o.corrected     = table_rd_valid && table_corrected;
  assign rd_ecc_o.uncorrectable = table_rd_valid && table_uncorrectable;

  assign done_o                 = !walk_q && (pipe_valid_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(reduced_below_zc, pipe_valid_q[PIPES] |-> (pipe_value_q[PIPES] < WIDE_W'(zc_q)))
  `PBD_ASSERT(start_when_done, start_i |-> done_o)
  `PBD_ASSERT_KNOWN(done_known, done_o)

endmodule
