// ============================================================================
// pbd_ctrl_bank.sv : shadow commit, epoch banks, superframe handshake
// ============================================================================

`include "pbd_assert.svh"

module pbd_ctrl_bank
  import pbd_pkg::*;
#(
    parameter pbd_shadow_t DEFAULT_SET = '0,
    parameter int unsigned INFLIGHT_W  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input pbd_shadow_t        shadow_i,
    input logic               commit_i,
    input logic        [15:0] commit_sf_i,

    input  pbd_sf_req_t    sf_req_i,
    output logic           sf_ack_o,
    input  pbd_epoch_evt_t issue_i,
    input  pbd_epoch_evt_t retire_i,

    output pbd_shadow_t [ 1:0] bank_o,
    output logic               epoch_o,
    output logic               pending_o,
    output logic        [15:0] pending_sf_o,
    output logic        [15:0] current_sf_o,
    output logic               kept_o
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_ACK
  } state_e;

  state_e                             state_q;
  pbd_shadow_t [ 1:0]                 bank_q;
  logic                               epoch_q;
  logic                               pending_q;
  logic        [15:0]                 pending_sf_q;
  logic        [15:0]                 current_sf_q;
  logic                               seen_q;
  logic                               kept_q;
  logic        [ 1:0][INFLIGHT_W-1:0] inflight_q;

  // ==========================================================================
  // Contexts in flight per epoch
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        if ((issue_i.valid && issue_i.epoch == 1'(e)) &&
            !(retire_i.valid && retire_i.epoch == 1'(e))) begin
          inflight_q[e] <= inflight_q[e] + 1'b1;
        end else if (!(issue_i.valid && issue_i.epoch == 1'(e)) &&
                     (retire_i.valid && retire_i.epoch == 1'(e))) begin
          inflight_q[e] <= inflight_q[e] - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Superframe change
  // ==========================================================================

  logic        same_sf;
  logic        apply;
  logic [15:0] sf_distance;

  assign same_sf     = seen_q && (sf_req_i.superframe == current_sf_q);
  assign sf_distance = sf_req_i.superframe - pending_sf_q;
  assign apply       = pending_q && (sf_distance < 16'h8000);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      bank_q       <= {DEFAULT_SET, DEFAULT_SET};
      epoch_q      <= 1'b0;
      pending_q    <= 1'b0;
      pending_sf_q <= '0;
      current_sf_q <= '0;
      seen_q       <= 1'b0;
      kept_q       <= 1'b0;
    end else begin
      if (commit_i && !pending_q) begin
        pending_q    <= 1'b1;
        pending_sf_q <= commit_sf_i;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (sf_req_i.valid) begin
            state_q <= same_sf ? ST_ACK : ST_WAIT;
          end
        end

        // The bank being replaced must not serve a context still in flight
        ST_WAIT: begin
          if (inflight_q[!epoch_q] == '0) begin
            bank_q[!epoch_q] <= apply ? shadow_i : bank_q[epoch_q];
            if (apply) begin
              pending_q <= 1'b0;
            end
            kept_q       <= !apply;
            epoch_q      <= !epoch_q;
            current_sf_q <= sf_req_i.superframe;
            seen_q       <= 1'b1;
            state_q      <= ST_ACK;
          end
        end

        ST_ACK:  state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sf_ack_o     = (state_q == ST_ACK);
  assign bank_o       = bank_q;
  assign epoch_o      = epoch_q;
  assign pending_o    = pending_q;
  assign pending_sf_o = pending_sf_q;
  assign current_sf_o = current_sf_q;
  assign kept_o       = kept_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(a_request_held, state_q == ST_WAIT |-> sf_req_i.valid)
  `PBD_ASSERT(a_no_issue_to_target,
              state_q == ST_WAIT |-> !(issue_i.valid && issue_i.epoch != epoch_q))
  `PBD_ASSERT(a_no_commit_when_pending, commit_i |-> !pending_q)

endmodule
