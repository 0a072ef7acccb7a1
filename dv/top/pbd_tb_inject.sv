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

  // ==========================================================================
  // Array access by memory
  // ==========================================================================

  function automatic int unsigned depth_of(int unsigned ram);
    case (ram)
      RAM_SAMPLE0: return $size(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q);
      RAM_SAMPLE1: return $size(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q);
      RAM_LLR0:    return $size(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.u_ram.mem_q);
      RAM_LLR1:    return $size(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.u_ram.mem_q);
      RAM_SIGN:    return $size(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q);
      RAM_REC:     return $size(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q);
      default:     return 0;
    endcase
  endfunction

  function automatic logic [WIDE-1:0] peek(int unsigned ram, int unsigned addr);
    case (ram)
      RAM_SAMPLE0: return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[addr]);
      RAM_SAMPLE1: return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q[addr]);
      RAM_LLR0:    return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.u_ram.mem_q[addr]);
      RAM_LLR1:    return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.u_ram.mem_q[addr]);
      RAM_SIGN:    return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[addr]);
      RAM_REC:     return WIDE'(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[addr]);
      default:     return '0;
    endcase
  endfunction

  function automatic void poke(int unsigned ram, int unsigned addr, logic [WIDE-1:0] word);
    case (ram)
      RAM_SAMPLE0: pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[0])'(word);
      RAM_SAMPLE1: pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[1].u_bank.u_ram.mem_q[0])'(word);
      RAM_LLR0:    pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.u_ram.mem_q[0])'(word);
      RAM_LLR1:    pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.u_ram.mem_q[0])'(word);
      RAM_SIGN:    pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[0])'(word);
      RAM_REC:     pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[addr] =
                   $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[0])'(word);
      default: ;
    endcase
  endfunction

  function automatic int unsigned width_of(int unsigned ram);
    case (ram)
      RAM_SAMPLE0, RAM_SAMPLE1:
        return $bits(pbd_tb_top.g_inst[0].u_dut.u_ingest.g_bank[0].u_bank.u_ram.mem_q[0]);
      RAM_LLR0, RAM_LLR1:
        return $bits(pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.u_ram.mem_q[0]);
      RAM_SIGN: return $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_sign_ram.u_ram.mem_q[0]);
      RAM_REC:  return $bits(pbd_tb_top.g_inst[0].u_dut.u_ldpc.u_check.u_rec_ram.u_ram.mem_q[0]);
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
      default:     return '0;
    endcase
  endfunction

  // ==========================================================================
  // Commands from the test
  // ==========================================================================

  function automatic void serve(pbd_inject_cmd cmd);
    cmd.depth = depth_of(cmd.ram);
    cmd.width = width_of(cmd.ram);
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
  // Plant after a write of an LLR row
  // ==========================================================================

  // Requests presented now are carried out at the next rising edge, so a
  // row flipped at this falling edge is seen by a read requested now.
  function automatic void llr_requests(int unsigned ram, output bit rd_en, output int unsigned rd_addr,
                                       output bit wr_en, output int unsigned wr_addr);
    if (ram == RAM_LLR0) begin
      rd_en   = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.rd_en_i;
      rd_addr = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.rd_addr_i;
      wr_en   = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.wr_en_i;
      wr_addr = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[0].u_ram.wr_addr_i;
    end else begin
      rd_en   = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.rd_en_i;
      rd_addr = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.rd_addr_i;
      wr_en   = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.wr_en_i;
      wr_addr = pbd_tb_top.g_inst[0].u_dut.u_llr_store.g_buf[1].u_ram.wr_addr_i;
    end
  endfunction

  typedef enum int {
    WATCH_WRITE,
    WATCH_PLANT,
    WATCH_READ
  } watch_e;

  pbd_inject_cmd watch_cmd;
  watch_e        watch_state;

  // The row is flipped in the cycle after a write of it, and again after
  // every later write that comes before a read, so that the error is read
  // rather than overwritten unseen. count holds the number of flips.
  function automatic void watch_step();
    bit              rd_en;
    bit              wr_en;
    int unsigned     rd_addr;
    int unsigned     wr_addr;
    logic [WIDE-1:0] word;
    llr_requests(watch_cmd.ram, rd_en, rd_addr, wr_en, wr_addr);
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

  always @(negedge clk) begin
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
