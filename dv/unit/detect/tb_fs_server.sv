// ============================================================================
// tb_fs_server.sv : filtered-sample read server for front-end testbenches
// ============================================================================

module tb_fs_server
  import pbd_pkg::*;
#(
  parameter int unsigned DEPTH = 262144
) (
  input  logic         clk_i,
  input  logic         rst_ni,

  input  logic         req_valid_i,
  output logic         req_ready_o,
  input  pbd_rd_req_t  req_i,
  input  logic         cancel_i,

  output logic         fs_valid_o,
  input  logic         fs_ready_i,
  output pbd_fs_beat_t fs_o
);

  // Test controls, set hierarchically by the testbench. With pace set, one
  // sample is written every pace cycles from written on, unless held, and a
  // chunk is served only once it and its filter tail are written.
  pbd_cnt_t    base;
  pbd_cnt_t    written;
  int unsigned pace;
  logic        write_hold;
  pbd_cnt_t    gap_cnt;
  pbd_cnt_t    ecc_cnt;
  int unsigned idle_percent;
  int unsigned foreign_percent;
  int unsigned requests;
  int unsigned cancels;
  logic [27:0] samples [DEPTH];

  pbd_rd_req_t open_req;
  logic        open_q;
  logic        cancel_pending;
  int unsigned sent;
  int unsigned pace_count;

  initial begin
    base            = '0;
    written         = '0;
    pace            = 0;
    write_hold      = 1'b0;
    pace_count      = 0;
    gap_cnt         = '1;
    ecc_cnt         = '1;
    idle_percent    = 30;
    foreign_percent = 3;
    requests        = 0;
    cancels         = 0;
  end

  function automatic pbd_fs_beat_t sample_beat(pbd_rtag_t tag, pbd_cnt_t cnt, logic last);
    pbd_fs_beat_t beat;
    logic [27:0]  word;
    beat     = '0;
    word     = samples[int'(cnt - base)];
    beat.tag = tag;
    beat.cnt = cnt;
    beat.sample.i = word[13:0];
    beat.sample.q = word[27:14];
    beat.gap  = (cnt == gap_cnt);
    beat.ecc_uncorrectable = (cnt == ecc_cnt);
    beat.last = last;
    return beat;
  endfunction

  function automatic logic chunk_written(pbd_rd_req_t req, int unsigned index);
    int unsigned chunk_end;
    pbd_cnt_t    ahead;
    chunk_end = (index / CHUNK_LEN + 1) * CHUNK_LEN;
    if (chunk_end > int'(req.len)) begin
      chunk_end = int'(req.len);
    end
    ahead = written - (req.start + pbd_cnt_t'(chunk_end + MF_HALF));
    return (pace == 0) || !ahead[CNT_W-1];
  endfunction

  always @(posedge clk_i) begin
    if (pace != 0 && !write_hold) begin
      if (pace_count + 1 >= pace) begin
        written    <= written + 1'b1;
        pace_count <= 0;
      end else begin
        pace_count <= pace_count + 1;
      end
    end
  end

  logic ready_draw_q;

  always @(posedge clk_i) begin
    ready_draw_q <= ($urandom_range(0, 3) != 0);
  end

  assign req_ready_o = !open_q && rst_ni && ready_draw_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      cancel_pending <= 1'b0;
      fs_valid_o     <= 1'b0;
      fs_o           <= '0;
      sent           <= 0;
    end else begin
      if (cancel_i) begin
        if (!open_q) begin
          $display("TEST FAILED: cancel without an open request");
          $fatal(1);
        end
        cancel_pending <= 1'b1;
        cancels        <= cancels + 1;
      end
      if (req_valid_i && req_ready_o) begin
        open_req <= req_i;
        open_q   <= 1'b1;
        sent     <= 0;
        requests <= requests + 1;
      end
      if (fs_valid_o && fs_ready_i) begin
        fs_valid_o <= 1'b0;
        if (fs_o.tag == open_req.tag && open_q && (fs_o.last || fs_o.cancel)) begin
          open_q         <= 1'b0;
          cancel_pending <= 1'b0;
        end
      end
      if ((!fs_valid_o || fs_ready_i) && open_q && !(fs_valid_o && fs_ready_i
          && fs_o.tag == open_req.tag && (fs_o.last || fs_o.cancel))) begin
        if ($urandom_range(0, 99) < foreign_percent) begin
          fs_valid_o    <= 1'b1;
          fs_o          <= sample_beat(open_req.tag, open_req.start, 1'b1);
          fs_o.tag.req  <= 2'd3;
          fs_o.tag.slot <= open_req.tag.slot + 4'd5;
        end else if (cancel_pending || cancel_i) begin
          fs_valid_o  <= 1'b1;
          fs_o        <= '0;
          fs_o.tag    <= open_req.tag;
          fs_o.cancel <= 1'b1;
        end else if (sent < int'(open_req.len) && chunk_written(open_req, sent)
                     && $urandom_range(0, 99) >= idle_percent) begin
          fs_valid_o <= 1'b1;
          fs_o       <= sample_beat(open_req.tag, open_req.start + pbd_cnt_t'(sent),
                                    sent == int'(open_req.len) - 1);
          sent       <= sent + 1;
        end
      end
    end
  end

endmodule
