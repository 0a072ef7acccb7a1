// ============================================================================
// pbd_tb_cover.svh : flush, reset, report ring and code block cover points
// ============================================================================

localparam int unsigned PHASE_AR_WAIT = 0;
localparam int unsigned PHASE_R_BURST = 1;
localparam int unsigned PHASE_AW_WAIT = 2;
localparam int unsigned PHASE_W_BURST = 3;
localparam int unsigned PHASE_B_WAIT  = 4;
localparam int unsigned PHASE_IDLE    = 5;

localparam int unsigned RING_FULL    = 0;
localparam int unsigned RING_FREED   = 1;
localparam int unsigned RING_RESUMED = 2;

localparam int unsigned CAUSE_REGISTER = 0;
localparam int unsigned CAUSE_WATCHDOG = 1;

localparam int unsigned STAGE_DETECT = 0;
localparam int unsigned STAGE_FRONT  = 1;
localparam int unsigned STAGE_DECODE = 2;
localparam int unsigned STAGE_OUTPUT = 3;

// Where the blocks of a multi-block burst are when a flush or a drop of its
// slot meets it. A block is in rate recovery from the slot's context until
// it is pushed, and at pbd_out from its handoff until the slot's report.
localparam int unsigned SPLIT_RATE_RECOVERY = 0;
localparam int unsigned SPLIT_QUEUE         = 1;
localparam int unsigned SPLIT_DECODER       = 2;
localparam int unsigned SPLIT_OUTPUT        = 3;

localparam int unsigned SPLIT_BY_FLUSH = 0;
localparam int unsigned SPLIT_BY_DROP  = 1;

// Block jobs of one multi-block slot between rate recovery and pbd_out
class pbd_block_track;
  int unsigned seq;
  int unsigned blocks;
  int unsigned pushed;
  int unsigned popped;
  int unsigned handed;
  bit          ended;
endclass

// A slot outstanding at a flush start, waiting for its report
class pbd_flush_mark;
  int unsigned cause;
  int unsigned stage;
  int unsigned user_tag;
endclass

class pbd_cover_mon;
  string              name;
  virtual pbd_axi_if  axi;
  virtual pbd_axil_if axil;
  virtual pbd_jobs_if jobs;
  pbd_ref_model       ref_model;
  pbd_chan            chan;

  covergroup reset_phase with function sample(int unsigned phase);
    cp_phase: coverpoint phase {
      bins ar_wait = {PHASE_AR_WAIT};
      bins r_burst = {PHASE_R_BURST};
      bins aw_wait = {PHASE_AW_WAIT};
      bins w_burst = {PHASE_W_BURST};
      bins b_wait  = {PHASE_B_WAIT};
      bins idle    = {PHASE_IDLE};
    }
  endgroup

  covergroup report_ring with function sample(int unsigned ring_event);
    cp_event: coverpoint ring_event {
      bins full    = {RING_FULL};
      bins freed   = {RING_FREED};
      bins resumed = {RING_RESUMED};
    }
  endgroup

  covergroup flush_point with function sample(int unsigned cause, int unsigned stage);
    cp_cause: coverpoint cause {
      bins register = {CAUSE_REGISTER};
      bins watchdog = {CAUSE_WATCHDOG};
    }
    cp_stage: coverpoint stage {
      bins detect    = {STAGE_DETECT};
      bins front_end = {STAGE_FRONT};
      bins decode    = {STAGE_DECODE};
      bins writing   = {STAGE_OUTPUT};
    }
    stage_by_cause: cross cp_cause, cp_stage;
  endgroup

  covergroup blocks with function sample(int unsigned count, int unsigned mod, bit bg2);
    cp_count: coverpoint count { bins count[] = {[1:9]}; }
    cp_mod:   coverpoint mod { bins mod[] = {[0:3]}; }
    cp_bg:    coverpoint bg2;
    count_by_modcod: cross cp_count, cp_mod, cp_bg;
  endgroup

  covergroup block_split with function sample(int unsigned split_event, int unsigned split);
    cp_event: coverpoint split_event {
      bins flush = {SPLIT_BY_FLUSH};
      bins drop  = {SPLIT_BY_DROP};
    }
    cp_split: coverpoint split {
      bins rate_recovery = {SPLIT_RATE_RECOVERY};
      bins queue         = {SPLIT_QUEUE};
      bins decoder       = {SPLIT_DECODER};
      bins pbd_out       = {SPLIT_OUTPUT};
    }
    split_by_event: cross cp_event, cp_split;
  endgroup

  // AXI4 phases at the end of the last cycle out of reset
  bit                     ar_wait;
  bit                     aw_wait;
  int unsigned            r_open;
  int unsigned            w_beats;
  int unsigned            b_open;
  bit                     was_running;

  // AXI4-Lite pairing
  logic [AXIL_ADDR_W-1:0] write_addr_q[$];
  logic [31:0]            write_data_q[$];
  logic [AXIL_ADDR_W-1:0] read_addr_q[$];

  // report ring as the controller model sees it
  int unsigned            ring_size = 1;
  int unsigned            consumer;
  bit                     seen_full;
  longint unsigned        freed_at;
  bit                     freed_open;

  // flushes, and status bits already taken into account until cleared
  bit                     flush_open;
  bit                     done_owed;
  bit                     done_seen;
  bit                     watchdog_seen;
  bit                     watchdog_pending;
  longint unsigned        watchdog_at;
  longint unsigned        watchdog_written;
  bit                     watchdog_burst;
  pbd_flush_mark          marks[$];
  int unsigned            history_seen;

  // multi-block slots by user tag, and where the blocks of each were at its
  // first drop cycle
  pbd_block_track         tracks[int unsigned];
  pbd_block_track         dropped_at[int unsigned];
  bit                     flush_was;

  function new(string name, virtual pbd_axi_if axi, virtual pbd_axil_if axil, pbd_ref_model ref_model,
               pbd_chan chan);
    this.name      = name;
    this.axi       = axi;
    this.axil      = axil;
    this.ref_model = ref_model;
    this.chan      = chan;
    reset_phase    = new();
    report_ring    = new();
    flush_point    = new();
    blocks         = new();
    block_split    = new();
  endfunction

  function void clear();
    ar_wait          = 0;
    aw_wait          = 0;
    r_open           = 0;
    w_beats          = 0;
    b_open           = 0;
    write_addr_q.delete();
    write_data_q.delete();
    read_addr_q.delete();
    consumer         = 0;
    seen_full        = 0;
    freed_open       = 0;
    flush_open       = 0;
    done_owed        = 0;
    done_seen        = 0;
    watchdog_seen    = 0;
    watchdog_pending = 0;
    marks.delete();
    tracks.delete();
    dropped_at.delete();
    flush_was        = 0;
  endfunction

  // --------------------------------------------------------------------------
  // AXI4 phases
  // --------------------------------------------------------------------------

  function void follow_axi();
    if (axi.arvalid && axi.arready) r_open++;
    if (axi.rvalid && axi.rready && axi.rlast && r_open > 0) r_open--;
    if (axi.wvalid && axi.wready) begin
      if (axi.wlast) begin
        w_beats = 0;
        b_open++;
      end else w_beats++;
    end
    if (axi.bvalid && axi.bready && b_open > 0) b_open--;
    ar_wait = axi.arvalid && !axi.arready;
    aw_wait = axi.awvalid && !axi.awready;
    if (freed_open && axi.awvalid && axi.awready) begin
      if (cycle_count - freed_at <= 16) report_ring.sample(RING_RESUMED);
      freed_open = 0;
    end
  endfunction

  function void sample_reset();
    bit any = 0;
    if (ar_wait) reset_phase.sample(PHASE_AR_WAIT);
    if (r_open != 0) reset_phase.sample(PHASE_R_BURST);
    if (aw_wait) reset_phase.sample(PHASE_AW_WAIT);
    if (w_beats != 0) reset_phase.sample(PHASE_W_BURST);
    if (b_open != 0) reset_phase.sample(PHASE_B_WAIT);
    any = ar_wait || r_open != 0 || aw_wait || w_beats != 0 || b_open != 0;
    if (!any) reset_phase.sample(PHASE_IDLE);
    tb_info($sformatf("%s: reset with AR %0d, R %0d, AW %0d, W %0d, B %0d open", name, ar_wait, r_open, aw_wait,
                      w_beats, b_open));
  endfunction

  // --------------------------------------------------------------------------
  // Register traffic
  // --------------------------------------------------------------------------

  function void follow_axil();
    if (axil.awvalid && axil.awready) write_addr_q.push_back(axil.awaddr);
    if (axil.wvalid && axil.wready) write_data_q.push_back(axil.wdata);
    while (write_addr_q.size() > 0 && write_data_q.size() > 0) begin
      on_write(write_addr_q.pop_front(), write_data_q.pop_front());
    end
    if (axil.arvalid && axil.arready) read_addr_q.push_back(axil.araddr);
    if (axil.rvalid && axil.rready && read_addr_q.size() > 0) on_read(read_addr_q.pop_front(), axil.rdata);
  endfunction

  function void on_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    case (addr)
      REG_RING_SIZE: ring_size = data == 0 ? 1 : data;
      REG_RPT_CONS: begin
        if (seen_full && data[15:0] != 16'(consumer)) begin
          report_ring.sample(RING_FREED);
          freed_at   = cycle_count;
          freed_open = 1;
        end
        consumer  = data[15:0];
        seen_full = 0;
      end
      REG_CTRL: if (data[1] && !flush_open) flush_started(CAUSE_REGISTER, chan.next_cnt(), w_beats != 0 || b_open != 0);
      REG_IRQ_STATUS: begin
        if (data[IRQ_FLUSH]) done_seen = 0;
        if (data[IRQ_WATCHDOG]) watchdog_seen = 0;
      end
      default: ;
    endcase
  endfunction

  // A watchdog flush shows as IRQ_STATUS.watchdog, as STATUS.flush_active or
  // at the latest as flush_done, whichever software reads first. A pbd_out
  // watchdog sets the same status bit without a flush, so the expiry is only
  // kept as a candidate start, for at most the flush bound.
  function void on_read(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    case (addr)
      REG_RPT_PROD: begin
        if (((data[15:0] - 16'(consumer)) & 16'hFFFF) == ring_size) begin
          if (!seen_full) report_ring.sample(RING_FULL);
          seen_full = 1;
        end
      end
      REG_STATUS: begin
        if (data[1]) watchdog_flush_seen();
        else flush_open = 0;
      end
      REG_IRQ_STATUS: begin
        if (data[IRQ_WATCHDOG] && !watchdog_seen) begin
          watchdog_seen = 1;
          if (!flush_open) begin
            watchdog_pending = 1;
            watchdog_at      = cycle_count;
            watchdog_written = chan.next_cnt();
            watchdog_burst   = w_beats != 0 || b_open != 0;
          end
        end
        if (data[IRQ_FLUSH] && !done_seen) begin
          done_seen = 1;
          if (!done_owed) watchdog_flush_seen();
          done_owed  = 0;
          flush_open = 0;
        end
      end
      default: ;
    endcase
  endfunction

  function void watchdog_flush_seen();
    if (flush_open) return;
    if (watchdog_pending && cycle_count - watchdog_at <= 40000) begin
      flush_started(CAUSE_WATCHDOG, watchdog_written, watchdog_burst);
    end else flush_started(CAUSE_WATCHDOG, chan.next_cnt(), w_beats != 0 || b_open != 0);
  endfunction

  // --------------------------------------------------------------------------
  // Flush position of each outstanding slot
  // --------------------------------------------------------------------------

  function longint unsigned wrap48(longint unsigned value);
    return value & ((64'd1 << CNT_W) - 1);
  endfunction

  function bit reached(longint unsigned counter, longint unsigned mark);
    return wrap48(counter - mark) < (64'd1 << 47);
  endfunction

  // Detection holds a slot while its search window is written, the front
  // end while the rest of its span arrives, and rate recovery, the decoder
  // or pbd_out after that. A payload burst open at the flush puts a slot
  // in pbd_out.
  function void flush_started(int unsigned cause, longint unsigned written, bit burst_open);
    int unsigned marked = 0;
    flush_open       = 1;
    done_owed        = 1;
    watchdog_pending = 0;
    if (burst_open) flush_point.sample(cause, STAGE_OUTPUT);
    foreach (ref_model.expected[n]) begin
      pbd_expect       exp = ref_model.expected[n];
      pbd_flush_mark   mark;
      longint unsigned window;
      longint unsigned search_end;
      longint unsigned span_end;
      if (!exp.accepted) continue;
      window     = wrap48(exp.desc.start - SEARCH_HALF - MF_HALF);
      search_end = wrap48(exp.desc.start + 64 * (longint'(exp.desc.pre) + 1) + SEARCH_HALF + MF_HALF);
      span_end   = wrap48(exp.desc.start + 2 * longint'(exp.desc.nsym) + SEARCH_HALF + MF_HALF);
      if (!reached(written, window)) continue;
      mark          = new();
      mark.cause    = cause;
      mark.user_tag = exp.desc.user_tag;
      if (!reached(written, search_end)) mark.stage = STAGE_DETECT;
      else if (!reached(written, span_end)) mark.stage = STAGE_FRONT;
      else mark.stage = STAGE_DECODE;
      marks.push_back(mark);
      marked++;
    end
    tb_info($sformatf("%s: %s flush at write counter %0h, %0d slots under way%s", name,
                      cause == CAUSE_REGISTER ? "register" : "watchdog", written, marked,
                      burst_open ? ", write burst open" : ""));
  endfunction

  // --------------------------------------------------------------------------
  // Blocks of multi-block slots
  // --------------------------------------------------------------------------

  function bit holds(pbd_block_track track, int unsigned split);
    case (split)
      SPLIT_RATE_RECOVERY: return track.pushed < track.blocks && !track.ended;
      SPLIT_QUEUE:         return track.popped < track.pushed;
      SPLIT_DECODER:       return track.handed < track.popped;
      default:             return track.handed > 0;
    endcase
  endfunction

  function void split_sample(int unsigned split_event, pbd_block_track track);
    for (int unsigned split = SPLIT_RATE_RECOVERY; split <= SPLIT_OUTPUT; split++) begin
      if (holds(track, split)) block_split.sample(split_event, split);
    end
  endfunction

  function string split_text(pbd_block_track track);
    string text = $sformatf("%0d blocks, %0d pushed, %0d taken by the decoder, %0d handed to pbd_out", track.blocks,
                            track.pushed, track.popped, track.handed);
    if (track.ended) text = {text, ", slot end pushed"};
    return text;
  endfunction

  // Flush and drop are sampled before the handshakes of the same cycle
  function void follow_jobs();
    int unsigned tag;
    if (jobs.flush && !flush_was) foreach (tracks[key]) split_sample(SPLIT_BY_FLUSH, tracks[key]);
    flush_was = jobs.flush;
    if (jobs.drop.valid) foreach (tracks[key]) if (tracks[key].seq == jobs.drop.seq) begin
      split_sample(SPLIT_BY_DROP, tracks[key]);
      if (!dropped_at.exists(key)) begin
        pbd_block_track copy = new tracks[key];
        dropped_at[key] = copy;
        tb_info($sformatf("%s: drop of tag %0d with %s", name, key, split_text(copy)));
      end
    end

    if (jobs.ctx_take && jobs.ctx.code.cb_last != 0) begin
      pbd_block_track track = new();
      track.seq    = jobs.ctx.seq;
      track.blocks = jobs.ctx.code.cb_last + 1;
      tracks[jobs.ctx.desc.user_tag] = track;
    end
    tag = jobs.pushed.ctx.desc.user_tag;
    if (jobs.push && tracks.exists(tag)) begin
      if (jobs.pushed.slot_end) tracks[tag].ended = 1;
      else tracks[tag].pushed++;
    end
    tag = jobs.popped.ctx.desc.user_tag;
    if (jobs.pop && !jobs.popped.slot_end && tracks.exists(tag)) tracks[tag].popped++;
    tag = jobs.handed.ctx.desc.user_tag;
    if (jobs.hand && !jobs.handed.slot_end && tracks.exists(tag)) tracks[tag].handed++;
  endfunction

  // A slot counts for its stage when the flush abandoned it
  function void follow_reports();
    while (history_seen < ref_model.history.size()) begin
      pbd_report_t report = ref_model.history[history_seen];
      int unsigned count  = ref_model.history_blocks[history_seen];
      history_seen++;
      if (report.outcome inside {OUT_GOOD, OUT_BAD}) blocks.sample(count, report.modulation, report.bg2);
      if (tracks.exists(report.user_tag)) tracks.delete(report.user_tag);
      foreach (marks[n]) if (marks[n].user_tag == int'(report.user_tag)) begin
        if (report.outcome == OUT_FLUSHED) flush_point.sample(marks[n].cause, marks[n].stage);
        marks.delete(n);
        break;
      end
    end
  endfunction

  task run();
    forever begin
      @(negedge axi.clk);
      if (!axil.rst_n) begin
        if (was_running) sample_reset();
        was_running = 0;
        clear();
        continue;
      end
      was_running = 1;
      follow_axi();
      follow_axil();
      follow_jobs();
      follow_reports();
    end
  endtask
endclass
