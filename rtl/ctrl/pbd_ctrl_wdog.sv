// ============================================================================
// pbd_ctrl_wdog.sv : stage watchdogs, flush sequencer, scrub ticks
// ============================================================================

`include "pbd_assert.svh"

module pbd_ctrl_wdog
  import pbd_pkg::*;
#(
    parameter int unsigned MIN_FLUSH_CYCLES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            [STAGES-1:0][31:0] limit_i,
    input  pbd_stage_stat_t [STAGES-1:0]       stage_stat_i,
    output logic            [STAGES-1:0]       trip_o,

    input  logic       flush_request_i,
    input  logic       idle_i,
    output pbd_flush_t flush_o,
    output logic       flush_done_o,

    input  logic [31:0] scrub_interval_i,
    output logic        scrub_tick_o
);

  localparam int unsigned MIN_W = $clog2(MIN_FLUSH_CYCLES + 1);

  // ==========================================================================
  // Watchdogs
  // ==========================================================================

  // A counter stops at its limit, so one stall trips once
  logic [STAGES-1:0][31:0] count_q;
  logic [STAGES-1:0]       tripped_q;
  logic [STAGES-1:0]       trip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      tripped_q <= '0;
      trip_q    <= '0;
    end else begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        trip_q[stage] <= 1'b0;
        if (!stage_stat_i[stage].busy || stage_stat_i[stage].progress || limit_i[stage] == '0) begin
          count_q[stage]   <= '0;
          tripped_q[stage] <= 1'b0;
        end else if (count_q[stage] == limit_i[stage]) begin
          trip_q[stage]    <= !tripped_q[stage];
          tripped_q[stage] <= 1'b1;
        end else begin
          count_q[stage] <= count_q[stage] + 32'd1;
        end
      end
    end
  end

  assign trip_o = trip_q;

  // ==========================================================================
  // Flush sequencer
  // ==========================================================================

  // A trip on pbd_out is only reported, since AXI cannot abandon a transaction
  logic             flush_start;
  logic             active_q;
  logic             start_q;
  logic             done_q;
  logic [MIN_W-1:0] held_q;

  assign flush_start = !active_q && (flush_request_i || (|trip_q[int'(STG_LDPC):int'(STG_DETECT)]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      start_q  <= 1'b0;
      done_q   <= 1'b0;
      held_q   <= '0;
    end else begin
      start_q <= flush_start;
      done_q  <= 1'b0;
      if (flush_start) begin
        active_q <= 1'b1;
        held_q   <= '0;
      end else if (active_q) begin
        if (held_q != MIN_W'(MIN_FLUSH_CYCLES)) begin
          held_q <= held_q + 1'b1;
        end else if (idle_i) begin
          active_q <= 1'b0;
          done_q   <= 1'b1;
        end
      end
    end
  end

  assign flush_o.start  = start_q;
  assign flush_o.active = active_q;
  assign flush_done_o   = done_q;

  // ==========================================================================
  // Scrub ticks
  // ==========================================================================

  logic [31:0] scrub_count_q;
  logic        scrub_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_count_q <= 32'd1;
      scrub_tick_q  <= 1'b0;
    end else begin
      scrub_tick_q <= 1'b0;
      if (scrub_interval_i == '0) begin
        scrub_count_q <= 32'd1;
      end else if (scrub_count_q >= scrub_interval_i) begin
        scrub_count_q <= 32'd1;
        scrub_tick_q  <= 1'b1;
      end else begin
        scrub_count_q <= scrub_count_q + 32'd1;
      end
    end
  end

  assign scrub_tick_o = scrub_tick_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(a_start_within_active, flush_o.start |-> flush_o.active)
  `PBD_ASSERT(a_done_after_active, flush_done_o |-> !flush_o.active)

  // Flush bound: twice the longest decode, provided the stages go idle in time
`ifndef SYNTHESIS
  localparam int unsigned FLUSH_BOUND = 32000;

  logic [15:0] flush_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_age_q <= '0;
    end else if (!active_q) begin
      flush_age_q <= '0;
    end else if (flush_age_q != '1) begin
      flush_age_q <= flush_age_q + 16'd1;
    end
  end
`endif

  `PBD_ASSERT(a_flush_bound, active_q |-> flush_age_q < 16'(FLUSH_BOUND))
  `PBD_ASSERT(a_flush_hold,
              active_q |-> held_q == ((flush_age_q > 16'(MIN_FLUSH_CYCLES)) ?
                                      MIN_W'(MIN_FLUSH_CYCLES) : MIN_W'(flush_age_q)))

endmodule
