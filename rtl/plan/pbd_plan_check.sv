// ============================================================================
// pbd_plan_check.sv : descriptor checks, superframe handshake, context build
// ============================================================================

`include "pbd_assert.svh"

module pbd_plan_check
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input pbd_cnt_t       wr_cnt_i,
    input logic           wr_cnt_valid_i,
    input logic     [1:0] pay_slot_i,

    // Oldest unchecked queue entry
    input  logic      check_valid_i,
    input  pbd_desc_t check_desc_i,
    input  logic      check_error_i,
    output logic      check_done_o,
    output pbd_ctx_t  check_ctx_o,
    output pbd_cnt_t  check_window_o,

    output pbd_sf_req_t    sf_req_o,
    input  logic           sf_ack_i,
    input  logic           epoch_i,
    output pbd_epoch_evt_t issue_o
);

  localparam pbd_cnt_t WINDOW_LEAD = CNT_W'(SEARCH_HALF + MF_HALF);
  localparam pbd_cnt_t LATE_LIMIT = CNT_W'(SBUF_DEPTH - LATE_MARGIN);
  localparam pbd_cnt_t KEEP_LIMIT = CNT_W'(SBUF_DEPTH);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_PARITY,
    ST_SUPERFRAME,
    ST_CODE,
    ST_BOUNDS,
    ST_DISTANCE,
    ST_DECIDE,
    ST_WRITE
  } state_e;

  state_e                  state_q;
  pbd_desc_t               desc_q;
  logic                    fetch_error_q;
  logic                    epoch_q;
  logic                    code_start_q;
  pbd_reason_e             reason_q;
  pbd_cnt_t                window_q;
  pbd_cnt_t                end_q;
  pbd_cnt_t                order_diff_q;
  pbd_cnt_t                late_diff_q;
  logic                    late_valid_q;
  logic        [SEQ_W-1:0] seq_q;

  pbd_cnt_t                prev_end_q;
  logic                    prev_valid_q;
  logic                    prev_fresh_q;
  pbd_cnt_t                prev_age_q;
  logic                    prev_age_valid_q;

  logic                    code_done;
  logic                    code_unsupported;
  pbd_code_t               code;

  pbd_plan_code u_code (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (code_start_q),
      .desc_i       (desc_q),
      .pay_slot_i   (pay_slot_i),
      .done_o       (code_done),
      .unsupported_o(code_unsupported),
      .code_o       (code)
  );

  // ==========================================================================
  // Check sequence
  // ==========================================================================

  logic accept;
  logic late;
  logic overlap;

  assign late    = late_valid_q && (late_diff_q > LATE_LIMIT) && !late_diff_q[CNT_W-1];
  assign overlap = prev_valid_q && order_diff_q[CNT_W-1];
  assign accept  = (state_q == ST_WRITE) && (reason_q == RSN_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      desc_q        <= '0;
      fetch_error_q <= 1'b0;
      epoch_q       <= 1'b0;
      code_start_q  <= 1'b0;
      reason_q      <= RSN_NONE;
      window_q      <= '0;
      end_q         <= '0;
      order_diff_q  <= '0;
      late_diff_q   <= '0;
      late_valid_q  <= 1'b0;
      seq_q         <= '0;
    end else begin
      code_start_q <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (check_valid_i) begin
            state_q <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          desc_q        <= check_desc_i;
          fetch_error_q <= check_error_i;
          state_q       <= ST_PARITY;
        end

        // Fetch error and parity error skip the superframe handshake
        ST_PARITY: begin
          reason_q <= RSN_NONE;
          if (fetch_error_q) begin
            reason_q <= RSN_FETCH;
            epoch_q  <= epoch_i;
            state_q  <= ST_WRITE;
          end else if (^desc_q) begin
            reason_q <= RSN_PARITY;
            epoch_q  <= epoch_i;
            state_q  <= ST_WRITE;
          end else begin
            state_q <= ST_SUPERFRAME;
          end
        end

        ST_SUPERFRAME: begin
          if (sf_ack_i) begin
            epoch_q      <= epoch_i;
            code_start_q <= 1'b1;
            state_q      <= ST_CODE;
          end
        end

        ST_CODE: begin
          if (code_done) begin
            window_q <= desc_q.start - WINDOW_LEAD;
            end_q    <= desc_q.start + CNT_W'({desc_q.nsym, 1'b0});
            state_q  <= ST_BOUNDS;
          end
        end

        ST_BOUNDS: begin
          order_diff_q <= desc_q.start - prev_end_q;
          late_diff_q  <= wr_cnt_i - window_q;
          late_valid_q <= wr_cnt_valid_i;
          state_q      <= ST_DISTANCE;
        end

        ST_DISTANCE: begin
          state_q <= ST_DECIDE;
        end

        ST_DECIDE: begin
          if (code_unsupported) begin
            reason_q <= RSN_UNSUPPORTED;
          end else if (late) begin
            reason_q <= RSN_LATE;
          end else if (overlap) begin
            reason_q <= RSN_OVERLAP;
          end
          state_q <= ST_WRITE;
        end

        ST_WRITE: begin
          seq_q   <= seq_q + 1'b1;
          state_q <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Previous accepted end
  // ==========================================================================

  // The age of the stored end is recomputed every cycle in its own stage; a
  // result computed before the end changed is ignored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_end_q       <= '0;
      prev_valid_q     <= 1'b0;
      prev_fresh_q     <= 1'b0;
      prev_age_q       <= '0;
      prev_age_valid_q <= 1'b0;
    end else begin
      prev_age_q       <= wr_cnt_i - prev_end_q;
      prev_age_valid_q <= wr_cnt_valid_i && !accept;
      prev_fresh_q     <= accept;
      if (accept) begin
        prev_end_q   <= end_q;
        prev_valid_q <= 1'b1;
      end else if (prev_age_valid_q && !prev_fresh_q && (prev_age_q > KEEP_LIMIT) &&
                   !prev_age_q[CNT_W-1]) begin
        prev_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign check_done_o   = (state_q == ST_WRITE);
  assign check_window_o = window_q;

  always_comb begin
    check_ctx_o        = '0;
    check_ctx_o.seq    = seq_q;
    check_ctx_o.epoch  = epoch_q;
    check_ctx_o.desc   = desc_q;
    check_ctx_o.reason = reason_q;
    // Entries refused before or by the support check carry no code parameters
    if (reason_q inside {RSN_NONE, RSN_LATE, RSN_OVERLAP}) begin
      check_ctx_o.code = code;
    end
  end

  assign sf_req_o.valid      = (state_q == ST_SUPERFRAME);
  assign sf_req_o.superframe = desc_q.superframe;
  assign issue_o.valid       = (state_q == ST_WRITE);
  assign issue_o.epoch       = epoch_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(a_sf_ack_on_request, sf_ack_i |-> sf_req_o.valid)
  `PBD_ASSERT(a_sf_request_stable, sf_req_o.valid && !sf_ack_i |=> $stable(sf_req_o))
  `PBD_ASSERT(a_accepted_in_order, accept && prev_valid_q |-> !order_diff_q[CNT_W-1])
  `PBD_ASSERT(a_write_when_entry, check_done_o |-> check_valid_i)

endmodule
