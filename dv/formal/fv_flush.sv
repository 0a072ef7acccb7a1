// ============================================================================
// fv_flush.sv : formal harness, flush sequencer progress bound
// ============================================================================

module fv_flush
  import pbd_pkg::*;
#(
    parameter int unsigned ACK_BOUND   = 31999,
    parameter int unsigned FLUSH_BOUND = 32000,
    parameter int unsigned MIN_CYCLES  = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            [STAGES-1:0][31:0] limit_i,
    input pbd_stage_stat_t [STAGES-1:0]       stage_stat_i,
    input logic                               flush_request_i,
    input logic                               idle_i,
    input logic            [          31:0]   scrub_interval_i
);

  localparam int unsigned AGE_W = $clog2(FLUSH_BOUND + 2);

  logic [STAGES-1:0] trip;
  pbd_flush_t        flush;
  logic              flush_done;
  logic              scrub_tick;

  pbd_ctrl_wdog #(
      .MIN_FLUSH_CYCLES(MIN_CYCLES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .limit_i         (limit_i),
      .stage_stat_i    (stage_stat_i),
      .trip_o          (trip),
      .flush_request_i (flush_request_i),
      .idle_i          (idle_i),
      .flush_o         (flush),
      .flush_done_o    (flush_done),
      .scrub_interval_i(scrub_interval_i),
      .scrub_tick_o    (scrub_tick)
  );

  // ==========================================================================
  // Flush age
  // ==========================================================================

  // Cycles since the flush became active, 0 in its first cycle
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (!flush.active) begin
      age_q <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Every stage is idle from ACK_BOUND cycles into the flush on
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && flush.active && age_q >= AGE_W'(ACK_BOUND)) begin
      assume (idle_i);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      p_bound : assert (!flush.active || age_q < AGE_W'(FLUSH_BOUND));
      p_start : assert (!flush.start || (flush.active && age_q == '0));
      p_done  : assert (!flush_done || !flush.active);
      // Induction lemma: the minimum-hold count follows the age
      p_held  : assert (!flush.active ||
                        u_dut.held_q == ((age_q > AGE_W'(MIN_CYCLES)) ? MIN_CYCLES : age_q));
    end
  end

endmodule
