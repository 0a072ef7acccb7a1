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

// Where the blocks of a multi-block burst were when a flush or drop met it,
// as the ports show it: samples still arriving, all samples in but no
// payload written, or payload partly written. The ports cannot tell rate
// recovery, the decoder queue and the decoder apart.
localparam int unsigned SPLIT_ARRIVING = 0;
localparam int unsigned SPLIT_HELD     = 1;
localparam int unsigned SPLIT_WRITING  = 2;

localparam int unsigned SPLIT_BY_FLUSH = 0;
localparam int unsigned SPLIT_BY_DROP  = 1;

// A slot outstanding at a flush start, waiting for its report
class pbd_flush_mark;
  int unsigned cause;
  int unsigned stage;
  int unsigned user_tag;
  int unsigned blocks;
  int unsigned split;
endclass

class pbd_cover_mon;
  string              name;
  virtual pbd_axi_if  axi;
  virtual pbd_axil_if axil;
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
      bins arriving = {SPLIT_ARRIVING};
      bins held     = {SPLIT_HELD};
      bins writing  = {SPLIT_WRITING};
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

  // payload slots with a write burst since their last report
  longint unsigned        pay_base;
  int unsigned            slot_bytes = 512;
  bit                     pay_open[int unsigned];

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
    pay_open.delete();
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
    if (axi.awvalid && axi.awready && axi.awaddr >= pay_base && axi.awaddr < pay_base + slot_bytes * ring_size) begin
      pay_open[int'((axi.awaddr - pay_base) / slot_bytes)] = 1;
    end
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
      REG_PAY_BASE_LO: pay_base[31:0] = data;
      REG_PAY_BASE_HI: pay_base[63:32] = data;
      REG_PAY_SLOT: slot_bytes = pay_slot_bytes(data[1:0]);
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
      mark.blocks   = exp.par.cb;
      if (!reached(written, search_end)) mark.stage = STAGE_DETECT;
      else if (!reached(written, span_end)) mark.stage = STAGE_FRONT;
      else mark.stage = STAGE_DECODE;
      if (!reached(written, span_end)) mark.split = SPLIT_ARRIVING;
      else if (pay_open.exists(exp.index % ring_size) && pay_open[exp.index % ring_size]) mark.split = SPLIT_WRITING;
      else mark.split = SPLIT_HELD;
      marks.push_back(mark);
      marked++;
    end
    tb_info($sformatf("%s: %s flush at write counter %0h, %0d slots under way%s", name,
                      cause == CAUSE_REGISTER ? "register" : "watchdog", written, marked,
                      burst_open ? ", write burst open" : ""));
  endfunction

  // A slot counts for its stage when the flush abandoned it
  function void follow_reports();
    while (history_seen < ref_model.history.size()) begin
      pbd_report_t report  = ref_model.history[history_seen];
      int unsigned count   = ref_model.history_blocks[history_seen];
      bit          written = ref_model.history_written[history_seen];
      history_seen++;
      pay_open[report.ring_index % ring_size] = 0;
      if (report.outcome inside {OUT_GOOD, OUT_BAD}) blocks.sample(count, report.modulation, report.bg2);
      if (report.outcome == OUT_DROPPED && count > 1) begin
        block_split.sample(SPLIT_BY_DROP, written ? SPLIT_WRITING : SPLIT_HELD);
      end
      foreach (marks[n]) if (marks[n].user_tag == int'(report.user_tag)) begin
        if (report.outcome == OUT_FLUSHED) begin
          flush_point.sample(marks[n].cause, marks[n].stage);
          if (marks[n].blocks > 1) block_split.sample(SPLIT_BY_FLUSH, marks[n].split);
        end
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
      follow_reports();
    end
  endtask
endclass
