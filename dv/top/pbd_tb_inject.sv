// ============================================================================
// pbd_tb_inject.sv : error injection into the RAM arrays of instance 0
// ============================================================================

module pbd_tb_inject (
  input logic clk
);
  import pbd_tb_pkg::*;

  localparam int unsigned WIDE = INJECT_W;

  logic [63:0]     snap_sample0[8192];
  logic [63:0]     snap_sample1[8192];
  logic [WIDE-1:0] snap_llr0[68];
  logic [WIDE-1:0] snap_llr1[68];
  logic [WIDE-1:0] snap_sign[197];
  logic [WIDE-1:0] snap_rec[42];
  logic [WIDE-1:0] snap_shift[197];
  logic [WIDE-1:0] snap_qbuf[32];

  `define PBD_INST pbd_tb_top.g_inst[0].u_dut
  `define PBD_SHIFT_RAM `PBD_INST.u_ldpc.u_shift.u_table
  `define PBD_QBUF_RAM `PBD_INST.u_ldpc.u_update.u_qbuf

  // ==========================================================================
  // Array access by memory
  // ==========================================================================

  function automatic int unsigned depth_of(int unsigned ram);
    case (ram)
      RAM_SAMPLE0: return $size(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q);
      RAM_SAMPLE1: return $size(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q);
      RAM_LLR0:    return $size(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_buffer.u_ram.u_ram.mem_q);
      RAM_LLR1:    return $size(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_buffer.u_ram.u_ram.mem_q);
      RAM_SIGN:    return $size(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q);
      RAM_REC:     return $size(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q);
      RAM_SHIFT:   return $size(`PBD_SHIFT_RAM.u_ram.mem_q);
      RAM_QBUF:    return $size(`PBD_QBUF_RAM.u_ram.mem_q);
      default:     return 0;
    endcase
  endfunction

  function automatic logic [WIDE-1:0] peek(int unsigned ram, int unsigned addr);
    case (ram)
      RAM_SAMPLE0: return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[addr]);
      RAM_SAMPLE1: return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q[addr]);
      RAM_LLR0:    return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_buffer.u_ram.u_ram.mem_q[addr]);
      RAM_LLR1:    return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_buffer.u_ram.u_ram.mem_q[addr]);
      RAM_SIGN:    return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[addr]);
      RAM_REC:     return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[addr]);
      RAM_SHIFT:   return WIDE'(`PBD_SHIFT_RAM.u_ram.mem_q[addr]);
      RAM_QBUF:    return WIDE'(`PBD_QBUF_RAM.u_ram.mem_q[addr]);
      default:     return '0;
    endcase
  endfunction

  function automatic void poke(int unsigned ram, int unsigned addr, logic [WIDE-1:0] word);
    case (ram)
      RAM_SAMPLE0: pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[0])'(word);
      RAM_SAMPLE1: pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q[0])'(word);
      RAM_LLR0:    pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_buffer.u_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_buffer.u_ram.u_ram.mem_q[0])'(word);
      RAM_LLR1:    pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_buffer.u_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_buffer.u_ram.u_ram.mem_q[0])'(word);
      RAM_SIGN:    pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[0])'(word);
      RAM_REC:     pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[0])'(word);
      RAM_SHIFT:   `PBD_SHIFT_RAM.u_ram.mem_q[addr] = $bits(`PBD_SHIFT_RAM.u_ram.mem_q[0])'(word);
      RAM_QBUF:    `PBD_QBUF_RAM.u_ram.mem_q[addr] = $bits(`PBD_QBUF_RAM.u_ram.mem_q[0])'(word);
      default: ;
    endcase
  endfunction

  function automatic int unsigned width_of(int unsigned ram);
    case (ram)
      RAM_SAMPLE0, RAM_SAMPLE1:
        return $bits(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[0]);
      RAM_LLR0, RAM_LLR1:
        return $bits(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_buffer.u_ram.u_ram.mem_q[0]);
      RAM_SIGN: return $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[0]);
      RAM_REC:  return $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[0]);
      RAM_SHIFT: return $bits(`PBD_SHIFT_RAM.u_ram.mem_q[0]);
      RAM_QBUF:  return $bits(`PBD_QBUF_RAM.u_ram.mem_q[0]);
      default:  return 0;
    endcase
  endfunction

  function automatic logic [WIDE-1:0] snap_word(int unsigned ram, int unsigned addr);
    case (ram)
      RAM_SAMPLE0: return snap_sample0[addr];
      RAM_SAMPLE1: return snap_sample1[addr];
      RAM_LLR0:    return snap_llr0[addr];
      RAM_LLR1:    return snap_llr1[addr];
      RAM_SIGN:    return snap_sign[addr];
      RAM_REC:     return snap_rec[addr];
      RAM_SHIFT:   return snap_shift[addr];
      RAM_QBUF:    return snap_qbuf[addr];
      default:     return '0;
    endcase
  endfunction

  // ==========================================================================
  // Commands from the test
  // ==========================================================================

  function automatic void serve(pbd_inject_cmd cmd);
    cmd.depth = depth_of(cmd.ram);
    cmd.width = width_of(cmd.ram);
    // A word past the array would be read as X and written nowhere
    if ((cmd.op inside {INJ_FLIP, INJ_PEEK}) && (cmd.addr >= cmd.depth)) begin
      tb_fail($sformatf("memory %0d has %0d words, no word %0d", cmd.ram, cmd.depth, cmd.addr));
    end
    case (cmd.op)
      INJ_SNAP: begin
        for (int unsigned a = 0; a < cmd.depth; a++) begin
          case (cmd.ram)
            RAM_SAMPLE0: snap_sample0[a] = peek(cmd.ram, a);
            RAM_SAMPLE1: snap_sample1[a] = peek(cmd.ram, a);
            RAM_LLR0:    snap_llr0[a] = peek(cmd.ram, a);
            RAM_LLR1:    snap_llr1[a] = peek(cmd.ram, a);
            RAM_SIGN:    snap_sign[a] = peek(cmd.ram, a);
            RAM_REC:     snap_rec[a] = peek(cmd.ram, a);
            RAM_SHIFT:   snap_shift[a] = peek(cmd.ram, a);
            RAM_QBUF:    snap_qbuf[a] = peek(cmd.ram, a);
            default: ;
          endcase
        end
      end
      INJ_DIFF: begin
        cmd.count = 0;
        cmd.addr  = 0;
        for (int unsigned a = 0; a < cmd.depth; a++) begin
          if (peek(cmd.ram, a) !== snap_word(cmd.ram, a)) begin
            if (cmd.count == 0) cmd.addr = a;
            cmd.count++;
          end
        end
      end
      INJ_FLIP: begin
        logic [WIDE-1:0] word = peek(cmd.ram, cmd.addr);
        cmd.word = word;
        word[cmd.bit0] = ~word[cmd.bit0];
        if (cmd.bit1 >= 0) word[cmd.bit1] = ~word[cmd.bit1];
        poke(cmd.ram, cmd.addr, word);
      end
      INJ_PEEK: cmd.word = peek(cmd.ram, cmd.addr);
      default: ;
    endcase
    cmd.done = 1;
  endfunction

  // ==========================================================================
  // Port requests of the two-port RAMs
  // ==========================================================================

  // Requests presented now are carried out at the next rising edge, so a
  // word flipped at this falling edge is seen by a read requested now. The
  // outer requests are the functional ones, the array requests also carry
  // the scrub.
  typedef struct {
    bit              rd_en;
    int unsigned     rd_addr;
    bit              wr_en;
    int unsigned     wr_addr;
    bit              tick;
    bit              array_rd_en;
    int unsigned     array_rd_addr;
    bit              array_wr_en;
    int unsigned     array_wr_addr;
    logic [WIDE-1:0] array_wr_data;
  } ram_requests_t;

  `define PBD_REQUESTS(ram_path) \
    begin \
      req.rd_en         = ram_path.rd_en_i; \
      req.rd_addr       = ram_path.rd_addr_i; \
      req.wr_en         = ram_path.wr_en_i; \
      req.wr_addr       = ram_path.wr_addr_i; \
      req.tick          = ram_path.scrub_tick_i; \
      req.array_rd_en   = ram_path.u_ram.rd_en_i; \
      req.array_rd_addr = ram_path.u_ram.rd_addr_i; \
      req.array_wr_en   = ram_path.u_ram.wr_en_i; \
      req.array_wr_addr = ram_path.u_ram.wr_addr_i; \
      req.array_wr_data = WIDE'(ram_path.u_ram.wr_data_i); \
    end

  function automatic ram_requests_t requests(int unsigned ram);
    ram_requests_t req;
    req = '{default: '0};
    case (ram)
      RAM_LLR0:  `PBD_REQUESTS(`PBD_INST.u_llr_store.g_buf[0].u_buffer.u_ram)
      RAM_LLR1:  `PBD_REQUESTS(`PBD_INST.u_llr_store.g_buf[1].u_buffer.u_ram)
      RAM_SIGN:  `PBD_REQUESTS(`PBD_INST.u_ldpc.u_check.u_sign_ram)
      RAM_REC:   `PBD_REQUESTS(`PBD_INST.u_ldpc.u_check.u_rec_ram)
      RAM_SHIFT: `PBD_REQUESTS(`PBD_SHIFT_RAM)
      RAM_QBUF:  `PBD_REQUESTS(`PBD_QBUF_RAM)
      default: ;
    endcase
    return req;
  endfunction

  // ==========================================================================
  // Plant after a functional write
  // ==========================================================================

  typedef enum int {
    WATCH_WRITE,
    WATCH_PLANT,
    WATCH_READ
  } watch_e;

  pbd_inject_cmd watch_cmd;
  watch_e        watch_state;

  // The word is flipped in the cycle after a write of it, and again after
  // every later write that comes before a read, so that the error is read
  // rather than overwritten unseen. count holds the number of flips.
  function automatic void watch_step();
    bit              rd_en;
    bit              wr_en;
    int unsigned     rd_addr;
    int unsigned     wr_addr;
    logic [WIDE-1:0] word;
    ram_requests_t   req;
    req     = requests(watch_cmd.ram);
    rd_en   = req.rd_en;
    rd_addr = req.rd_addr;
    wr_en   = req.wr_en;
    wr_addr = req.wr_addr;
    if (watch_state == WATCH_WRITE) begin
      if (wr_en) begin
        watch_cmd.addr = wr_addr;
        watch_state    = WATCH_PLANT;
      end
      return;
    end
    if (watch_state == WATCH_PLANT) begin
      word           = peek(watch_cmd.ram, watch_cmd.addr);
      watch_cmd.word = word;
      word[watch_cmd.bit0] = ~word[watch_cmd.bit0];
      if (watch_cmd.bit1 >= 0) word[watch_cmd.bit1] = ~word[watch_cmd.bit1];
      poke(watch_cmd.ram, watch_cmd.addr, word);
      watch_cmd.count++;
      watch_state = WATCH_READ;
    end
    if (rd_en && rd_addr == watch_cmd.addr) begin
      watch_cmd.done = 1;
      watch_cmd      = null;
    end else if (wr_en && wr_addr == watch_cmd.addr) begin
      watch_state = WATCH_PLANT;
    end
  endfunction

  // ==========================================================================
  // Scrub against functional writes
  // ==========================================================================

  // A scrub read is an array read that no functional read asked for, and a
  // scrub write-back an array write that no functional write asked for.
  // Each scrub read may get a single-bit error planted just before it, so
  // that the scrub has a word to write back. A functional write of that
  // word before the write-back is a meeting, after which no write-back of
  // the word may follow.
  function automatic bit is_dirty(int unsigned key);
    foreach (scrub_watch.dirty[n]) if (scrub_watch.dirty[n] == key) return 1;
    return 0;
  endfunction

  function automatic void scrub_step();
    pbd_scrub_watch  w = scrub_watch;
    ram_requests_t   req;
    bit              scrub_read;
    bit              scrub_write;
    int unsigned     unit;
    int unsigned     position;
    logic [WIDE-1:0] word;
    longint unsigned age;

    for (int unsigned ram = RAM_LLR0; ram <= RAM_QBUF; ram++) begin
      req         = requests(ram);
      scrub_read  = req.array_rd_en && !(req.rd_en && req.rd_addr == req.array_rd_addr);
      scrub_write = req.array_wr_en && !(req.wr_en && req.wr_addr == req.array_wr_addr);
      unit        = ram <= RAM_LLR1 ? 0 : 1;
      if (req.tick) w.ticks[ram]++;
      if (scrub_read) w.reads[ram]++;
      if (scrub_write) w.writes[ram]++;

      // follow the open plant
      if (w.active[ram]) begin
        age = cycle_count - w.read_at[ram];
        if (scrub_write && req.array_wr_addr == w.addr[ram]) begin
          if (w.met[ram]) begin
            w.stale[ram]++;
            tb_error($sformatf("memory %0d word %0d: scrub write-back %0d cycles after its read, after a functional write",
                               ram, w.addr[ram], age));
          end else if (req.array_wr_data !== w.original[ram]) begin
            tb_error($sformatf("memory %0d word %0d: scrub write-back is not the corrected word", ram, w.addr[ram]));
          end else w.repaired[ram]++;
          w.active[ram] = 0;
        end else if (req.wr_en && req.wr_addr == w.addr[ram] && !w.met[ram]) begin
          w.met[ram] = 1;
          w.meetings[ram]++;
          if (age > w.offset_max) w.offset_max = age;
        end else if (age > (w.met[ram] ? w.met_window : w.open_window)) begin
          if (!w.met[ram]) begin
            w.unresolved[ram]++;
            w.dirty.push_back(65536 * ram + w.addr[ram]);
          end
          w.active[ram] = 0;
        end
      end

      // plant before a scrub read, at most one per unit within the gap
      if (scrub_read && w.plant && !w.active[ram] && cycle_count - w.last_plant[unit] >= w.plant_gap &&
          !is_dirty(65536 * ram + req.array_rd_addr)) begin
        w.addr[ram]      = req.array_rd_addr;
        word             = peek(ram, w.addr[ram]);
        w.original[ram]  = word;
        position         = $urandom % width_of(ram);
        word[position]   = ~word[position];
        poke(ram, w.addr[ram], word);
        w.active[ram]    = 1;
        w.met[ram]       = 0;
        w.read_at[ram]   = cycle_count;
        w.last_plant[unit] = cycle_count;
        w.plants[ram]++;
        if (req.wr_en && req.wr_addr == w.addr[ram]) begin
          w.met[ram] = 1;
          w.meetings[ram]++;
        end
      end
    end
  endfunction

  always @(negedge clk) begin
    if (scrub_watch != null && scrub_watch.on) scrub_step();
    if (watch_cmd != null) begin
      if (watch_cmd.cancel) watch_cmd = null;
      else watch_step();
    end
    while (inject_q.size() > 0) begin
      pbd_inject_cmd cmd;
      cmd = inject_q.pop_front();
      if (cmd.op == INJ_FLIP_WRITTEN) begin
        cmd.depth   = depth_of(cmd.ram);
        cmd.width   = width_of(cmd.ram);
        cmd.count   = 0;
        watch_cmd   = cmd;
        watch_state = WATCH_WRITE;
      end else serve(cmd);
    end
  end
endmodule
