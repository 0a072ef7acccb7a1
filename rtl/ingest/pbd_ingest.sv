// ============================================================================
// pbd_ingest.sv : sample intake, SECDED sample buffer, read service
// ============================================================================

`include "pbd_assert.svh"

module pbd_ingest
  import pbd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  pbd_static_t cfg_i,
    input  pbd_flush_t  flush_i,
    input  logic        scrub_tick_i,
    output logic        init_done_o,

    // AXI4-Stream samples
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,
    input  logic [2*SAMPLE_W-1:0] s_axis_tdata_i,
    input  logic [     CNT_W-1:0] s_axis_tuser_i,

    // Write counter: every sample below it has been written
    output pbd_cnt_t wr_cnt_o,
    output logic     wr_cnt_valid_o,
    output logic     gap_event_o,

    // Read requests, index REQ_DETECT or REQ_ESTIM
    input  logic        [1:0] rd_req_valid_i,
    output logic        [1:0] rd_req_ready_o,
    input  pbd_rd_req_t [1:0] rd_req_i,
    input  logic        [1:0] rd_cancel_i,

    // Raw samples to the matched filter
    output logic          raw_valid_o,
    input  logic          raw_ready_i,
    output pbd_raw_beat_t raw_o,

    // Protect pointer sources: 0 plan, 1 detect, 2 estim
    input  pbd_protect_t [2:0] protect_i,
    output pbd_drop_t          drop_o,

    output pbd_ecc_event_t [INGEST_ECC_RAMS-1:0] ecc_o
);

  localparam int unsigned WORD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned BANK_DEPTH = SBUF_DEPTH / 2;
  localparam int unsigned REM_W = RD_LEN_W + 1;
  localparam int unsigned AVAIL_W = 15;
  localparam int unsigned READ_LAT = 3;
  localparam int unsigned FIFO_DEPTH = 5;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WARMUP = 2 * MF_HALF;
  localparam int unsigned FIRST_LEN = CHUNK_LEN + WARMUP;
  localparam int unsigned REQUESTERS = 2;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SETUP,
    RD_ARM,
    RD_ACTIVE
  } rd_state_e;

  // Samples are written whether or not the instance is enabled, so the write
  // counter keeps following the stream, and no static field is read. A flush
  // acts through its start pulse alone.
  /* verilator lint_off UNUSEDSIGNAL */
  pbd_static_t unused_cfg;
  logic        unused_flush_active;
  assign unused_cfg          = cfg_i;
  assign unused_flush_active = flush_i.active;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Sample intake
  // ==========================================================================

  logic        [            1:0] bank_init_done;
  logic                          init_done_q;
  logic                          take;
  logic                          gap;
  logic                          wr_valid_q;
  logic                          wr_gap_q;
  logic        [SBUF_ADDR_W-1:0] wr_index_q;
  pbd_sample_t                   wr_sample_q;
  pbd_cnt_t                      expect_cnt_q;
  logic                          expect_valid_q;
  pbd_cnt_t                      wr_cnt_q;
  logic                          wr_cnt_valid_q;
  logic                          gap_event_q;

  assign s_axis_tready_o = init_done_q;
  assign take            = s_axis_tvalid_i && init_done_q;

  // The first sample after reset has no predecessor, so it is not a gap
  assign gap             = expect_valid_q && (s_axis_tuser_i != expect_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q     <= 1'b0;
      expect_valid_q <= 1'b0;
      expect_cnt_q   <= '0;
      wr_cnt_valid_q <= 1'b0;
      wr_cnt_q       <= '0;
      gap_event_q    <= 1'b0;
    end else begin
      wr_valid_q  <= take;
      gap_event_q <= take && gap;
      if (take) begin
        expect_valid_q <= 1'b1;
        expect_cnt_q   <= s_axis_tuser_i + 1'b1;
      end
      // The counter moves once the write has reached the array
      if (wr_valid_q) begin
        wr_cnt_valid_q <= 1'b1;
        wr_cnt_q       <= expect_cnt_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      wr_gap_q    <= gap;
      wr_index_q  <= s_axis_tuser_i[SBUF_ADDR_W-1:0];
      wr_sample_q <= s_axis_tdata_i;
    end
  end

  assign wr_cnt_o       = wr_cnt_q;
  assign wr_cnt_valid_o = wr_cnt_valid_q;
  assign gap_event_o    = gap_event_q;

  // ==========================================================================
  // Request state per requester
  // ==========================================================================

  rd_state_e [REQUESTERS-1:0]              state_q;
  pbd_rtag_t [REQUESTERS-1:0]              tag_q;
  pbd_cnt_t  [REQUESTERS-1:0]              next_cnt_q;
  pbd_cnt_t  [REQUESTERS-1:0]              end_cnt_q;
  logic      [REQUESTERS-1:0][  REM_W-1:0] remaining_q;
  logic      [REQUESTERS-1:0]              first_q;
  logic      [REQUESTERS-1:0][AVAIL_W-1:0] avail_q;
  logic      [REQUESTERS-1:0]              issued_q;
  logic      [REQUESTERS-1:0]              marker_q;
  pbd_rtag_t [REQUESTERS-1:0]              marker_tag_q;
  logic      [REQUESTERS-1:0]              ready_q;

  logic      [REQUESTERS-1:0]              cancel;
  logic      [REQUESTERS-1:0][  REM_W-1:0] chunk_len;
  logic      [REQUESTERS-1:0]              eligible;
  logic      [REQUESTERS-1:0]              issue_for;
  logic                                    marker_issue;
  logic                                    marker_sel;

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_req
    pbd_cnt_t               ahead;
    logic     [AVAIL_W-1:0] avail_now;
    logic                   idle_next;
    logic                   marker_next;

    assign rd_req_ready_o[r] = ready_q[r];

    // Flush start cancels every open request
    assign cancel[r] = (rd_cancel_i[r] || flush_i.start) && (state_q[r] != RD_IDLE);

    // Samples available beyond the next raw counter, saturated. One cycle old,
    // so a beat issued in the previous cycle is taken off.
    assign ahead = wr_cnt_q - next_cnt_q[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        avail_q[r] <= '0;
      end else if (!wr_cnt_valid_q || ahead[CNT_W-1]) begin
        avail_q[r] <= '0;
      end else if (ahead[CNT_W-2:AVAIL_W] != '0) begin
        avail_q[r] <= '1;
      end else begin
        avail_q[r] <= ahead[AVAIL_W-1:0];
      end
    end

    assign avail_now = avail_q[r] - AVAIL_W'(issued_q[r]);

    always_comb begin
      if (first_q[r] && (remaining_q[r] > REM_W'(FIRST_LEN))) begin
        chunk_len[r] = REM_W'(FIRST_LEN);
      end else if (!first_q[r] && (remaining_q[r] > REM_W'(CHUNK_LEN))) begin
        chunk_len[r] = REM_W'(CHUNK_LEN);
      end else begin
        chunk_len[r] = remaining_q[r];
      end
    end

    assign eligible[r] = (state_q[r] == RD_ACTIVE) && !cancel[r]
                       && (REM_W'(avail_now) >= chunk_len[r]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[r]     <= RD_IDLE;
        marker_q[r]    <= 1'b0;
        issued_q[r]    <= 1'b0;
        first_q[r]     <= 1'b0;
        remaining_q[r] <= '0;
      end else begin
        issued_q[r] <= issue_for[r];
        unique case (state_q[r])
          RD_IDLE: begin
            if (rd_req_valid_i[r] && rd_req_ready_o[r]) begin
              state_q[r]     <= RD_SETUP;
              first_q[r]     <= 1'b1;
              remaining_q[r] <= REM_W'(rd_req_i[r].len) + REM_W'(WARMUP);
            end
          end
          RD_SETUP: state_q[r] <= cancel[r] ? RD_IDLE : RD_ARM;
          RD_ARM:   state_q[r] <= cancel[r] ? RD_IDLE : RD_ACTIVE;
          RD_ACTIVE: begin
            if (cancel[r]) begin
              state_q[r] <= RD_IDLE;
            end else if (issue_for[r]) begin
              first_q[r]     <= 1'b0;
              remaining_q[r] <= remaining_q[r] - 1'b1;
              if (remaining_q[r] == REM_W'(1)) begin
                state_q[r] <= RD_IDLE;
              end
            end
          end
          default:  state_q[r] <= RD_IDLE;
        endcase

        if (cancel[r]) begin
          marker_q[r] <= 1'b1;
        end else if (marker_issue && (marker_sel == 1'(r))) begin
          marker_q[r] <= 1'b0;
        end
      end
    end

    // Ready is loaded from the next state and marker, so the port leaves a
    // flop and still reads exactly as idle, unmarked and cleared
    assign idle_next   = (state_q[r] == RD_IDLE) ? !(rd_req_valid_i[r] && rd_req_ready_o[r])
                       : (cancel[r] || ((state_q[r] == RD_ACTIVE) && issue_for[r]
                                        && (remaining_q[r] == REM_W'(1))));
    assign marker_next = cancel[r] || (marker_q[r] && !(marker_issue && (marker_sel == 1'(r))));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[r] <= 1'b0;
      end else begin
        ready_q[r] <= (&bank_init_done) && idle_next && !marker_next;
      end
    end

    `PBD_ASSERT(ready_from_state,
                rd_req_ready_o[r] == (init_done_q && (state_q[r] == RD_IDLE) && !marker_q[r]))

    always_ff @(posedge clk_i) begin
      if (rd_req_valid_i[r] && rd_req_ready_o[r]) begin
        tag_q[r]      <= rd_req_i[r].tag;
        next_cnt_q[r] <= rd_req_i[r].start - CNT_W'(MF_HALF);
        end_cnt_q[r]  <= rd_req_i[r].start + CNT_W'(REM_W'(rd_req_i[r].len) + REM_W'(MF_HALF - 1));
      end else if (issue_for[r]) begin
        next_cnt_q[r] <= next_cnt_q[r] + 1'b1;
      end
      if (cancel[r]) begin
        marker_tag_q[r] <= tag_q[r];
      end
    end
  end

  // ==========================================================================
  // Skipped counter ranges
  // ==========================================================================

  // Counters passed over by a forward jump are never written, so their words
  // still hold an older lap. Each jump is kept as a range [from, to) until
  // its end is a buffer behind the write counter. A request that overlaps a
  // kept range marks every later beat as a gap, so the span is dropped.
  //
  // A jump beyond the table pushes out the oldest range, and the floor then
  // takes its end: every request that still starts below the floor is marked.
  localparam int unsigned JUMPS = 4;
  localparam int unsigned JUMP_CNT_W = $clog2(JUMPS + 1);
  localparam int unsigned SETTLE = 4;

  logic                                 jump_seen_q;
  pbd_cnt_t                             jump_from_q;
  pbd_cnt_t                             jump_to_q;
  pbd_cnt_t                             jump_dist;
  logic                                 push_q;
  pbd_cnt_t                             push_from_q;
  pbd_cnt_t                             push_to_q;
  logic     [    SETTLE-1:0]            settle_q;

  pbd_cnt_t [     JUMPS-1:0]            from_q;
  pbd_cnt_t [     JUMPS-1:0]            to_q;
  logic     [JUMP_CNT_W-1:0]            count_q;
  logic                                 moved_q;
  pbd_cnt_t                             head_age;
  logic                                 head_old_q;
  pbd_cnt_t                             floor_q;
  logic                                 floor_valid_q;
  logic                                 floor_set_q;
  pbd_cnt_t                             floor_age;
  logic                                 floor_old_q;
  logic                                 table_full;
  logic                                 pop;
  logic                                 shift;
  logic                                 evict;
  logic     [JUMP_CNT_W-1:0]            push_slot;

  logic     [REQUESTERS-1:0][JUMPS-1:0] live_q;
  logic     [REQUESTERS-1:0][JUMPS-1:0] below_q;
  logic     [REQUESTERS-1:0][JUMPS-1:0] reach_q;
  logic     [REQUESTERS-1:0]            below_floor_q;
  logic     [REQUESTERS-1:0]            span_gap_q;

  // Jump capture, then its direction in a stage of its own
  assign jump_dist = jump_to_q - jump_from_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_seen_q <= 1'b0;
      push_q      <= 1'b0;
      settle_q    <= '0;
    end else begin
      jump_seen_q <= take && gap;
      push_q      <= jump_seen_q && !jump_dist[CNT_W-1];
      settle_q    <= {settle_q[SETTLE-2:0], take && gap};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && gap) begin
      jump_from_q <= expect_cnt_q;
      jump_to_q   <= s_axis_tuser_i;
    end
    if (jump_seen_q) begin
      push_from_q <= jump_from_q;
      push_to_q   <= jump_to_q;
    end
  end

  // Range table, oldest first. The age of the head is a cycle old, so it is
  // ignored for one cycle after the head changes, by a shift or by a push into
  // an empty table.
  assign table_full = (count_q == JUMP_CNT_W'(JUMPS));
  assign pop        = head_old_q && !moved_q && (count_q != '0);
  assign evict      = push_q && table_full && !pop;
  assign shift      = pop || evict;
  assign push_slot  = count_q - JUMP_CNT_W'(shift);
  assign head_age   = wr_cnt_q - to_q[0];
  assign floor_age  = wr_cnt_q - floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      moved_q       <= 1'b0;
      head_old_q    <= 1'b0;
      floor_valid_q <= 1'b0;
      floor_set_q   <= 1'b0;
      floor_old_q   <= 1'b0;
    end else begin
      count_q     <= count_q - JUMP_CNT_W'(shift) + JUMP_CNT_W'(push_q);
      moved_q     <= shift || (push_q && (push_slot == '0));
      head_old_q  <= !head_age[CNT_W-1] && (head_age[CNT_W-2:SBUF_ADDR_W] != '0);
      floor_set_q <= evict;
      floor_old_q <= !floor_age[CNT_W-1] && (floor_age[CNT_W-2:SBUF_ADDR_W] != '0);
      if (evict) begin
        floor_valid_q <= 1'b1;
      end else if (floor_old_q && !floor_set_q) begin
        floor_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < JUMPS; k++) begin
      if (push_q && (JUMP_CNT_W'(k) == push_slot)) begin
        from_q[k] <= push_from_q;
        to_q[k]   <= push_to_q;
      end else if (shift && (k + 1 < JUMPS)) begin
        from_q[k] <= from_q[k+1];
        to_q[k]   <= to_q[k+1];
      end
    end
    if (evict) begin
      floor_q <= to_q[0];
    end
  end

  // Overlap of each open request with each range, signs in one stage and
  // their combination in the next
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_overlap
    logic     open_now;
    pbd_cnt_t floor_diff;

    assign open_now   = (state_q[r] != RD_IDLE);
    assign floor_diff = next_cnt_q[r] - floor_q;

    for (genvar k = 0; k < JUMPS; k++) begin : g_range
      pbd_cnt_t below_diff;
      pbd_cnt_t reach_diff;

      assign below_diff = next_cnt_q[r] - to_q[k];
      assign reach_diff = end_cnt_q[r] - from_q[k];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          live_q[r][k] <= 1'b0;
        end else begin
          live_q[r][k] <= open_now && (count_q > JUMP_CNT_W'(k));
        end
      end

      always_ff @(posedge clk_i) begin
        below_q[r][k] <= below_diff[CNT_W-1];
        reach_q[r][k] <= !reach_diff[CNT_W-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        below_floor_q[r] <= 1'b0;
        span_gap_q[r]    <= 1'b0;
      end else begin
        below_floor_q[r] <= open_now && floor_valid_q && floor_diff[CNT_W-1];
        if (rd_req_valid_i[r] && rd_req_ready_o[r]) begin
          span_gap_q[r] <= 1'b0;
        end else if (((live_q[r] & below_q[r] & reach_q[r]) != '0) || below_floor_q[r]) begin
          span_gap_q[r] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Chunk arbitration and read issue
  // ==========================================================================

  logic                  chunk_busy_q;
  logic                  owner_q;
  logic [     REM_W-1:0] chunk_left_q;
  logic                  rr_q;
  logic                  pick_valid;
  logic                  pick;
  logic                  cur_valid;
  logic                  cur;
  logic [     REM_W-1:0] cur_left;
  logic                  credit_ok;
  logic                  bank_clash;
  logic                  read_issue;
  logic [FIFO_CNT_W-1:0] fifo_count;
  logic [  READ_LAT-1:0] pipe_valid_q;

  // Round robin at chunk boundaries, starting after the last grant
  always_comb begin
    if (eligible[rr_q]) begin
      pick_valid = 1'b1;
      pick       = rr_q;
    end else begin
      pick_valid = eligible[!rr_q];
      pick       = !rr_q;
    end
  end

  assign cur_valid    = chunk_busy_q ? !cancel[owner_q] : pick_valid;
  assign cur          = chunk_busy_q ? owner_q : pick;
  assign cur_left     = chunk_busy_q ? chunk_left_q : chunk_len[pick];

  // Room in the output FIFO for every read in flight
  assign credit_ok    = (32'(fifo_count) + 32'($countones(pipe_valid_q))) < FIFO_DEPTH;

  // Sample writes never wait, so a read of the bank being written steps aside
  assign bank_clash   = wr_valid_q && (wr_index_q[0] == next_cnt_q[cur][0]);

  // Reads pause for a few cycles after a gap, until its range has reached the
  // overlap check. The skipped counters become readable two cycles after it.
  assign marker_issue = credit_ok && (marker_q != '0);
  assign marker_sel   = !marker_q[0];
  assign read_issue   = credit_ok && !marker_issue && cur_valid && !bank_clash && (settle_q == '0);

  always_comb begin
    issue_for = '0;
    if (read_issue) begin
      issue_for[cur] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_busy_q <= 1'b0;
      owner_q      <= 1'b0;
      chunk_left_q <= '0;
      rr_q         <= 1'b0;
    end else begin
      if (!chunk_busy_q && pick_valid) begin
        chunk_busy_q <= 1'b1;
        owner_q      <= pick;
        chunk_left_q <= chunk_len[pick];
        rr_q         <= !pick;
      end
      if (read_issue) begin
        chunk_busy_q <= (cur_left != REM_W'(1));
        chunk_left_q <= cur_left - 1'b1;
      end
      if (chunk_busy_q && cancel[owner_q]) begin
        chunk_busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sample buffer, two banks by counter parity
  // ==========================================================================

  logic           [       1:0]                  bank_en;
  logic           [       1:0]                  bank_we;
  logic           [       1:0][SBUF_BANK_W-1:0] bank_addr;
  logic           [       1:0]                  bank_rd_valid;
  logic           [       1:0][     WORD_W-1:0] bank_rdata;
  logic           [       1:0]                  bank_unc;
  logic           [       1:0]                  bank_corr;
  logic           [WORD_W-1:0]                  wr_word;
  pbd_ecc_event_t [       1:0]                  bank_ecc;
  pbd_ecc_event_t [       1:0]                  ecc_q;

  assign wr_word = {wr_gap_q, wr_sample_q};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic wr_here;
    logic rd_here;

    assign wr_here      = wr_valid_q && (wr_index_q[0] == 1'(b));
    assign rd_here      = read_issue && (next_cnt_q[cur][0] == 1'(b));
    assign bank_en[b]   = wr_here || rd_here;
    assign bank_we[b]   = wr_here;
    assign bank_addr[b] = wr_here ? wr_index_q[SBUF_ADDR_W-1:1] : next_cnt_q[cur][SBUF_ADDR_W-1:1];

    pbd_ecc_ram_sp #(
        .WORD_W    (WORD_W),
        .WORDS     (1),
        .DEPTH     (BANK_DEPTH),
        .READ_STAGE(1'b1)
    ) u_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .init_done_o       (bank_init_done[b]),
        .en_i              (bank_en[b]),
        .we_i              (bank_we[b]),
        .addr_i            (bank_addr[b]),
        .wdata_i           (wr_word),
        .rd_valid_o        (bank_rd_valid[b]),
        .rdata_o           (bank_rdata[b]),
        .rd_corrected_o    (bank_corr[b]),
        .rd_uncorrectable_o(bank_unc[b]),
        .scrub_tick_i      (scrub_tick_i),
        .ecc_o             (bank_ecc[b])
    );
  end

  // Clear done and ECC events leave through registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      ecc_q       <= '0;
    end else begin
      init_done_q <= &bank_init_done;
      ecc_q       <= bank_ecc;
    end
  end

  assign init_done_o = init_done_q;
  assign ecc_o       = ecc_q;

  // ==========================================================================
  // Read pipeline, output FIFO and output register
  // ==========================================================================

  pbd_raw_beat_t                issue_beat;
  pbd_raw_beat_t [READ_LAT-1:0] pipe_beat_q;
  pbd_raw_beat_t                read_beat;
  pbd_raw_beat_t                out_beat;
  logic                         read_valid;
  logic          [  WORD_W-1:0] read_word;
  logic                         read_corr;
  logic                         read_unc;
  logic                         fifo_in_ready;
  logic                         fifo_out_valid;
  logic                         fifo_out_ready;
  pbd_raw_beat_t                fifo_out;
  logic                         raw_valid_q;
  pbd_raw_beat_t                raw_q;

  always_comb begin
    issue_beat = '0;
    if (marker_issue) begin
      issue_beat.requester = marker_sel;
      issue_beat.tag       = marker_tag_q[marker_sel];
      issue_beat.cancel    = 1'b1;
    end else begin
      issue_beat.requester = cur;
      issue_beat.tag       = tag_q[cur];
      issue_beat.cnt       = next_cnt_q[cur];
      issue_beat.gap       = span_gap_q[cur];
      issue_beat.first     = first_q[cur];
      issue_beat.last      = (remaining_q[cur] == REM_W'(1));
    end
  end

  // Beats wait out the bank read latency, macro output stage included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[READ_LAT-2:0], read_issue || marker_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_beat_q <= {pipe_beat_q[READ_LAT-2:0], issue_beat};
  end

  assign read_valid = pipe_valid_q[READ_LAT-1];
  assign read_beat  = pipe_beat_q[READ_LAT-1];

  // Markers carry no sample and ignore the banks
  assign read_word  = read_beat.cnt[0] ? bank_rdata[1] : bank_rdata[0];
  assign read_corr  = read_beat.cnt[0] ? bank_corr[1] : bank_corr[0];
  assign read_unc   = read_beat.cnt[0] ? bank_unc[1] : bank_unc[0];

  always_comb begin
    out_beat = read_beat;
    if (!read_beat.cancel) begin
      out_beat.sample            = read_word[2*SAMPLE_W-1:0];
      out_beat.gap               = read_word[WORD_W-1] || read_beat.gap;
      out_beat.ecc_corrected     = read_corr;
      out_beat.ecc_uncorrectable = read_unc;
    end
  end

  pbd_fifo #(
      .T    (pbd_raw_beat_t),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (read_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (out_beat),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  // raw_o leaves a register of its own rather than the FIFO read
  // multiplexer. The FIFO refills it in the cycle it is taken, so a beat per
  // cycle still passes.
  assign fifo_out_ready = !raw_valid_q || raw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
    end else if (fifo_out_ready) begin
      raw_valid_q <= fifo_out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_out_valid && fifo_out_ready) begin
      raw_q <= fifo_out;
    end
  end

  assign raw_valid_o = raw_valid_q;
  assign raw_o       = raw_q;

  // ==========================================================================
  // Protect pointer and overflow drop
  // ==========================================================================

  // The oldest holder is estim, then detect, then plan. The distance is taken
  // from the next expected counter, and the threshold sits LOOKAHEAD samples
  // early, so the drop is out no later than the write that reaches the
  // protected start.
  //
  // The selected pointer is registered ahead of the 48-bit subtract for input
  // timing. A slot's start never changes while it is held, and a newly held
  // slot has passed the late check, so the extra cycle cannot delay a drop.
  // The drop is still taken only for a slot that is held in its own cycle.
  localparam int unsigned LOOKAHEAD = 2;
  localparam pbd_cnt_t LIMIT = CNT_W'(SBUF_DEPTH - LOOKAHEAD);

  pbd_protect_t             oldest;
  pbd_protect_t             oldest_q;
  logic                     held;
  pbd_cnt_t                 dist_q;
  logic                     dist_valid_q;
  logic         [SEQ_W-1:0] dist_seq_q;
  logic                     over;
  logic                     dropped_valid_q;
  logic         [SEQ_W-1:0] dropped_seq_q;
  pbd_drop_t                drop_q;

  always_comb begin
    if (protect_i[2].valid) begin
      oldest = protect_i[2];
    end else if (protect_i[1].valid) begin
      oldest = protect_i[1];
    end else begin
      oldest = protect_i[0];
    end
  end

  always_comb begin
    held = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      held = held || (protect_i[k].valid && (protect_i[k].seq == dist_seq_q));
    end
  end

  assign over = dist_valid_q && held && !dist_q[CNT_W-1] && (dist_q >= LIMIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q        <= '0;
      dist_valid_q    <= 1'b0;
      dist_q          <= '0;
      dist_seq_q      <= '0;
      dropped_valid_q <= 1'b0;
      dropped_seq_q   <= '0;
      drop_q          <= '0;
    end else begin
      oldest_q     <= oldest;
      dist_valid_q <= oldest_q.valid && expect_valid_q;
      dist_q       <= expect_cnt_q - oldest_q.start;
      dist_seq_q   <= oldest_q.seq;

      drop_q       <= '0;
      if (over && !(dropped_valid_q && (dropped_seq_q == dist_seq_q))) begin
        drop_q.valid    <= 1'b1;
        drop_q.seq      <= dist_seq_q;
        drop_q.reason   <= RSN_OVERFLOW;
        dropped_valid_q <= 1'b1;
        dropped_seq_q   <= dist_seq_q;
      end else if (dist_valid_q && (dist_seq_q != dropped_seq_q)) begin
        dropped_valid_q <= 1'b0;
      end
    end
  end

  assign drop_o = drop_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  pbd_cnt_t beat_ahead;
  assign beat_ahead = wr_cnt_q - raw_o.cnt - 1'b1;

  `PBD_ASSERT(raw_below_wr_cnt, (raw_valid_o && !raw_o.cancel) |-> !beat_ahead[CNT_W-1])
  `PBD_ASSERT(read_data_present,
              (read_valid && !read_beat.cancel) |-> bank_rd_valid[read_beat.cnt[0]])
  `PBD_ASSERT(fifo_never_refuses, read_valid |-> fifo_in_ready)
  `PBD_ASSERT(one_bank_op, !(read_issue && marker_issue))
  `PBD_ASSERT(jump_table_bounded, count_q <= JUMP_CNT_W'(JUMPS))
  `PBD_ASSERT(range_retired_old, pop |-> (head_age >= CNT_W'(SBUF_DEPTH)))
  `PBD_ASSERT(no_read_while_settling, read_issue |-> (settle_q == '0))
  `PBD_ASSERT(request_len_nonzero,
              (rd_req_valid_i[0] && rd_req_ready_o[0]) |-> (rd_req_i[0].len != '0))
  `PBD_ASSERT(request_len_nonzero_1,
              (rd_req_valid_i[1] && rd_req_ready_o[1]) |-> (rd_req_i[1].len != '0))
  `PBD_ASSERT_HANDSHAKE(raw_handshake, raw_valid_o, raw_ready_i, raw_o)
  `PBD_ASSERT_KNOWN(raw_valid_known, raw_valid_o)
  `PBD_ASSERT_KNOWN(ready_known, {s_axis_tready_o, rd_req_ready_o})

endmodule
