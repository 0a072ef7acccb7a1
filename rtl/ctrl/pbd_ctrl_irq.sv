// ============================================================================
// pbd_ctrl_irq.sv : interrupt status, coalescing, event counters
// ============================================================================

`include "pbd_assert.svh"

module pbd_ctrl_irq
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                          report_event_i,
    input logic                          error_event_i,
    input pbd_ecc_event_t [ECC_RAMS-1:0] ecc_i,
    input logic                          gap_event_i,
    input logic                          drop_event_i,
    input logic           [  STAGES-1:0] trip_i,
    input logic                          flush_done_i,

    input logic [IRQ_W-1:0] enable_i,
    input logic [     31:0] coalesce_i,
    input logic             clear_i,
    input logic [IRQ_W-1:0] clear_mask_i,

    output logic [                  IRQ_W-1:0]       status_o,
    output logic                                     irq_o,
    output logic [ALL_COUNTERS-1:OUT_COUNTERS][31:0] counters_o
);

  localparam int unsigned PRESCALE_W = 8;
  localparam int unsigned ECC_CNT_W = $clog2(ECC_RAMS + 1);

  // ==========================================================================
  // Report coalescing
  // ==========================================================================

  logic [          15:0] pending_q;
  logic [PRESCALE_W-1:0] prescale_q;
  logic [          15:0] units_q;
  logic [          15:0] threshold;
  logic [          15:0] timeout;
  logic                  report_clear;
  logic [          15:0] pending;
  logic                  report_fire;

  assign threshold    = coalesce_i[15:0];
  assign timeout      = coalesce_i[31:16];

  // A write of 1 to the report bit empties the count whether or not the bit is
  // set. A report in the same cycle counts after the clear.
  assign report_clear = clear_i && clear_mask_i[IRQ_REPORT];
  assign pending      = report_clear ? '0 : pending_q;

  always_comb begin
    report_fire = 1'b0;
    if (report_event_i && (threshold <= 16'd1 || pending + 16'd1 >= threshold)) begin
      report_fire = 1'b1;
    end
    if (timeout != '0 && pending != '0 && units_q >= timeout) begin
      report_fire = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      prescale_q <= '0;
      units_q    <= '0;
    end else begin
      if (report_fire || report_clear) begin
        pending_q  <= report_fire ? '0 : 16'(report_event_i);
        prescale_q <= '0;
        units_q    <= '0;
      end else begin
        if (report_event_i) begin
          pending_q <= pending_q + 16'd1;
        end
        if (pending_q != '0) begin
          prescale_q <= prescale_q + 1'b1;
          if (prescale_q == '1 && units_q != '1) begin
            units_q <= units_q + 16'd1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Status
  // ==========================================================================

  logic [    IRQ_W-1:0] set;
  logic [    IRQ_W-1:0] status_q;
  logic                 irq_q;
  logic                 uncorrectable;
  logic [ECC_CNT_W-1:0] corrected_count;
  logic [ECC_CNT_W-1:0] uncorrectable_count;
  logic [          2:0] trip_count;

  always_comb begin
    uncorrectable       = 1'b0;
    corrected_count     = '0;
    uncorrectable_count = '0;
    trip_count          = '0;
    for (int unsigned ram = 0; ram < ECC_RAMS; ram++) begin
      uncorrectable       = uncorrectable | ecc_i[ram].uncorrectable;
      corrected_count     = corrected_count + ECC_CNT_W'(ecc_i[ram].corrected);
      uncorrectable_count = uncorrectable_count + ECC_CNT_W'(ecc_i[ram].uncorrectable);
    end
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      trip_count = trip_count + 3'(trip_i[stage]);
    end
  end

  always_comb begin
    set               = '0;
    set[IRQ_REPORT]   = report_fire;
    set[IRQ_ERROR]    = error_event_i || uncorrectable;
    set[IRQ_WATCHDOG] = |trip_i;
    set[IRQ_FLUSH]    = flush_done_i;
    set[IRQ_DROP]     = drop_event_i || gap_event_i;
  end

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~(clear_i ? clear_mask_i : '0)) | set;
      irq_q    <= |(status_q & enable_i);
    end
  end

  assign status_o = status_q;
  assign irq_o    = irq_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [ALL_COUNTERS-1:OUT_COUNTERS][31:0] counters_q;
  logic [              ECC_CNT_W-1:0]       corrected_count_q;
  logic [              ECC_CNT_W-1:0]       uncorrectable_count_q;

  // The event sums are registered ahead of the 32-bit adds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_count_q     <= '0;
      uncorrectable_count_q <= '0;
    end else begin
      corrected_count_q     <= corrected_count;
      uncorrectable_count_q <= uncorrectable_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else begin
      counters_q[CNT_ECC_CORRECTED] <= counters_q[CNT_ECC_CORRECTED] + 32'(corrected_count_q);
      counters_q[CNT_ECC_UNCORRECTABLE] <= counters_q[CNT_ECC_UNCORRECTABLE] +
                                           32'(uncorrectable_count_q);
      counters_q[CNT_WATCHDOG] <= counters_q[CNT_WATCHDOG] + 32'(trip_count);
      counters_q[CNT_GAP] <= counters_q[CNT_GAP] + 32'(gap_event_i);
    end
  end

  assign counters_o = counters_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT_KNOWN(a_irq_known, irq_o)

endmodule
