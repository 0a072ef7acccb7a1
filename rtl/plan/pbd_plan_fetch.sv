// ============================================================================
// pbd_plan_fetch.sv : descriptor ring read bursts
// ============================================================================

`include "pbd_assert.svh"

module pbd_plan_fetch
  import pbd_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter int unsigned BURST_DESCS = 8,
    localparam int unsigned COUNT_W    = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  enable_i,
    input  logic [AXI_ADDR_W-1:0] desc_base_i,
    input  logic [          15:0] desc_size_i,
    input  logic [          15:0] desc_prod_i,
    output logic [          15:0] desc_cons_o,

    // Entries held in the slot queue
    input logic [COUNT_W-1:0] queue_count_i,

    output logic       ar_valid_o,
    input  logic       ar_ready_i,
    output pbd_axi_a_t ar_o,
    input  logic       r_valid_i,
    output logic       r_ready_o,
    // The ID is only checked by an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input  pbd_axi_r_t r_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Descriptor halves to the slot queue
    output logic                  beat_valid_o,
    output logic                  beat_high_o,
    output logic [AXI_DATA_W-1:0] beat_data_o,
    output logic                  beat_error_o,

    output logic idle_o
);

  localparam int unsigned DESC_BYTES_LOG = 4;
  localparam int unsigned BURST_W = $clog2(BURST_DESCS + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ADDR,
    ST_REQUEST,
    ST_DATA
  } state_e;

  state_e                  state_q;
  logic   [          15:0] index_q;
  logic   [   BURST_W-1:0] descs_q;
  logic   [           4:0] beats_left_q;
  logic                    beat_high_q;
  logic   [AXI_ADDR_W-1:0] addr_q;
  logic   [           7:0] len_q;
  logic                    idle_q;

  // ==========================================================================
  // Burst size
  // ==========================================================================

  logic   [          15:0] ring_mask;
  logic   [          15:0] ring_offset;
  logic   [          15:0] available;
  logic   [          16:0] to_ring_end;
  logic   [           3:0] to_group_end;
  logic   [   COUNT_W-1:0] room;
  logic   [   BURST_W-1:0] burst_descs;

  assign ring_mask    = desc_size_i - 16'd1;
  assign ring_offset  = index_q & ring_mask;
  assign available    = desc_prod_i - index_q;
  assign to_ring_end  = {(desc_size_i == '0), desc_size_i} - {1'b0, ring_offset};
  assign to_group_end = 4'(BURST_DESCS) - {1'b0, ring_offset[2:0]};
  assign room         = COUNT_W'(QUEUE_DEPTH) - queue_count_i;

  // Eight-entry groups keep a burst inside one 128-byte block, hence inside 4 KB
  always_comb begin
    burst_descs = BURST_W'(to_group_end);
    if (available < 16'(burst_descs)) begin
      burst_descs = BURST_W'(available);
    end
    if (to_ring_end < 17'(burst_descs)) begin
      burst_descs = BURST_W'(to_ring_end);
    end
    if (COUNT_W'(room) < COUNT_W'(burst_descs)) begin
      burst_descs = BURST_W'(room);
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      index_q      <= '0;
      descs_q      <= '0;
      beats_left_q <= '0;
      beat_high_q  <= 1'b0;
      addr_q       <= '0;
      len_q        <= '0;
      idle_q       <= 1'b1;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (enable_i && burst_descs != '0) begin
            descs_q <= burst_descs;
            state_q <= ST_ADDR;
          end
        end

        ST_ADDR: begin
          addr_q       <= desc_base_i + AXI_ADDR_W'({ring_offset, DESC_BYTES_LOG'(0)});
          len_q        <= 8'({descs_q, 1'b0} - 1);
          beats_left_q <= 5'({descs_q, 1'b0});
          beat_high_q  <= 1'b0;
          idle_q       <= 1'b0;
          state_q      <= ST_REQUEST;
        end

        ST_REQUEST: begin
          if (ar_ready_i) begin
            state_q <= ST_DATA;
          end
        end

        ST_DATA: begin
          if (r_valid_i) begin
            beats_left_q <= beats_left_q - 5'd1;
            beat_high_q  <= !beat_high_q;
            if (beats_left_q == 5'd1) begin
              index_q <= index_q + 16'(descs_q);
              idle_q  <= 1'b1;
              state_q <= ST_IDLE;
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign ar_valid_o   = (state_q == ST_REQUEST);
  assign ar_o.id      = AXI_ID_PLAN;
  assign ar_o.addr    = addr_q;
  assign ar_o.len     = len_q;
  assign r_ready_o    = (state_q == ST_DATA);

  assign beat_valid_o = (state_q == ST_DATA) && r_valid_i;
  assign beat_high_o  = beat_high_q;
  assign beat_data_o  = r_i.data;
  assign beat_error_o = (r_i.resp != AXI_RESP_OKAY) && (r_i.resp != AXI_RESP_EXOKAY);

  assign desc_cons_o  = index_q;
  assign idle_o       = idle_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_HANDSHAKE(a_ar_stable, ar_valid_o, ar_ready_i, ar_o)
  `PBD_ASSERT(a_r_id, r_valid_i |-> r_i.id == AXI_ID_PLAN)
  `PBD_ASSERT(a_r_only_when_expected, r_valid_i |-> state_q == ST_DATA)
  `PBD_ASSERT(a_last_on_final_beat,
              (r_valid_i && r_ready_o) |-> (r_i.last == (beats_left_q == 5'd1)))
  `PBD_ASSERT(a_no_4k_cross,
              ar_valid_o |-> (13'(ar_o.addr[11:0]) + 13'({ar_o.len, 3'b000})) < 13'h1000)
  `PBD_ASSERT(a_idle_state, idle_o == ((state_q != ST_REQUEST) && (state_q != ST_DATA)))
  `PBD_ASSERT(a_room,
              state_q == ST_ADDR |-> queue_count_i + COUNT_W'(descs_q) <= COUNT_W'(QUEUE_DEPTH))

endmodule
