// ============================================================================
// pbd_tb_util.svh : logging, plan files and code parameters
// ============================================================================

// ----------------------------------------------------------------------------
// Logging
// ----------------------------------------------------------------------------

longint unsigned cycle_count;
int unsigned     error_count;
int unsigned     error_limit = 20;

function automatic void tb_error(string msg);
  error_count++;
  $display("ERROR [%0d] %s", cycle_count, msg);
  if (error_count >= error_limit) begin
    $display("TEST FAILED after %0d errors", error_count);
    $fatal(1, "too many errors");
  end
endfunction

function automatic void tb_fail(string msg);
  $display("TEST FAILED %s", msg);
  $fatal(1, msg);
endfunction

function automatic void tb_info(string msg);
  $display("INFO  [%0d] %s", cycle_count, msg);
endfunction

// ----------------------------------------------------------------------------
// Descriptor parity and packing
// ----------------------------------------------------------------------------

// Even parity over all 128 descriptor bits, parity bit included
function automatic logic desc_parity_ok(pbd_desc_t desc);
  return ~^desc;
endfunction

function automatic pbd_desc_t desc_seal(pbd_desc_t desc, bit corrupt);
  desc.parity = 1'b0;
  desc.parity = ^desc;
  if (corrupt) desc.parity = ~desc.parity;
  return desc;
endfunction

function automatic int unsigned pay_slot_bytes(int unsigned pay_slot);
  return pay_slot == 1 ? 1024 : pay_slot == 2 ? 2048 : 512;
endfunction

// ----------------------------------------------------------------------------
// Code parameters
// ----------------------------------------------------------------------------

localparam int unsigned KCB_BG1_BITS = 2816;
localparam int unsigned KCB_BG2_BITS = 1280;

// e is E_r of block 0, e_last that of the last block, and the blocks from
// e_split on take one symbol more than block 0
typedef struct {
  bit          supported;
  bit          bg2;
  int unsigned zc;
  int unsigned kb;
  int unsigned kprime;
  int unsigned k;
  int unsigned filler;
  int unsigned ncb;
  int          e;
  int          data_syms;
  int unsigned qm;
  int unsigned layers;
  int          g;
  int unsigned cb;
  int unsigned known;
  int unsigned e_split;
  int          e_last;
} code_par_t;

function automatic int unsigned lift_size(int unsigned kb, int unsigned kprime);
  int unsigned base[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
  int unsigned best = 0;
  foreach (base[s]) begin
    for (int unsigned z = base[s]; z <= 384; z = z * 2) begin
      if (kb * z >= kprime && (best == 0 || z < best)) best = z;
    end
  end
  return best;
endfunction

function automatic code_par_t derive_code(pbd_desc_t desc, int unsigned pay_slot = 0);
  code_par_t   par;
  int          preamble;
  int          region;
  int          pilots;
  int unsigned a;
  int unsigned b;
  int unsigned kcb;
  int unsigned syms;
  int unsigned cols_tx;
  int unsigned tx_bits;

  par           = '{default: 0};
  par.qm        = int'(desc.modulation) + 1;
  preamble      = 32 * (int'(desc.pre) + 1);
  region        = int'(desc.nsym) - preamble - int'(UW_LEN);
  pilots        = 0;
  if (desc.pilots && region > 0) begin
    pilots = 4 * (region / 64) + ((region % 64) > 60 ? (region % 64) - 60 : 0);
  end
  par.data_syms = region - pilots;
  par.g         = par.data_syms * int'(par.qm);
  par.e         = par.g;
  par.e_last    = par.g;
  par.cb        = 1;
  par.e_split   = 1;
  a             = desc.a_bits;
  b             = a + 24;
  par.kprime    = b;

  if (desc.nsym < MIN_SYMBOLS || desc.nsym > MAX_SYMBOLS) return par;
  if (desc.rv != 0 || desc.rsvd0 != 0 || desc.rsvd1 != 0) return par;
  if (a == 0 || par.data_syms <= 0 || (a + 7) / 8 > pay_slot_bytes(pay_slot)) return par;

  // segmentation
  par.bg2 = (a <= 292) || (100 * a <= 67 * par.g);
  kcb     = par.bg2 ? KCB_BG2_BITS : KCB_BG1_BITS;
  if (b > kcb) begin
    par.cb     = (b + kcb - 25) / (kcb - 24);
    par.kprime = (b + 24 * par.cb + par.cb - 1) / par.cb;
    par.known  = par.cb * par.kprime - b - 24 * par.cb;
  end
  syms        = par.data_syms;
  par.e_split = par.cb - syms % par.cb;
  par.e       = int'(par.qm * (syms / par.cb));
  par.e_last  = par.e_split < par.cb ? par.e + int'(par.qm) : par.e;

  if (par.bg2) par.kb = b > 640 ? 10 : b > 560 ? 9 : b > 192 ? 8 : 6;
  else         par.kb = 22;
  par.zc = lift_size(par.kb, par.kprime);
  if (par.zc > ZC_MAX) return par;

  // rate cap, K' and the two punctured columns within E_0
  if (int'(par.kprime + 2 * par.zc) > par.e) begin
    par.zc = 0;
    return par;
  end

  par.k      = (par.bg2 ? 10 : 22) * par.zc;
  par.ncb    = (par.bg2 ? 50 : 66) * par.zc;
  par.filler = par.k - par.kprime;
  tx_bits    = (par.e_last + par.filler < par.ncb) ? par.e_last + par.filler : par.ncb;
  cols_tx    = 2 + (tx_bits + par.zc - 1) / par.zc;
  par.layers = cols_tx > (par.bg2 ? 14 : 26) ? cols_tx - (par.bg2 ? 10 : 22) : 4;
  if (par.layers > (par.bg2 ? 42 : 46)) par.layers = par.bg2 ? 42 : 46;
  par.supported = 1'b1;
  return par;
endfunction

// First data symbol of block r, counted from the first data symbol
function automatic int unsigned block_first_symbol(code_par_t par, int unsigned block);
  int unsigned short_syms = int'(par.e) / par.qm;
  return block <= par.e_split ? block * short_syms : par.e_split * short_syms + (block - par.e_split) * (short_syms + 1);
endfunction

// Burst symbol index of data symbol m, pilots skipped
function automatic int unsigned data_symbol_index(pbd_desc_t desc, int unsigned m);
  int unsigned preamble = 32 * (int'(desc.pre) + 1);
  if (!desc.pilots) return preamble + m;
  return preamble + 64 * (m / 60) + m % 60;
endfunction

// ----------------------------------------------------------------------------
// Generated plan
// ----------------------------------------------------------------------------

localparam int KIND_BURST   = 0;
localparam int KIND_EMPTY   = 1;
localparam int KIND_MUTED   = 2;
localparam int KIND_NONE    = 3;
localparam int KIND_BAD_CRC = 4;

class pbd_slot_info;
  int unsigned     index;
  longint unsigned rel_start;
  int unsigned     nsym;
  int unsigned     modulation;
  int unsigned     pre;
  int unsigned     pilots;
  int unsigned     contention;
  int unsigned     rv;
  int unsigned     rsvd0;
  int unsigned     rsvd1;
  int unsigned     a_bits;
  int unsigned     superframe;
  int unsigned     user_tag;
  int unsigned     parity_flip;
  int unsigned     kind;
  int              esn0_q8;
  int              tau_q8;
  int              foff_q16;
  int unsigned     supported;
  int unsigned     bg2;
  int unsigned     zc;
  int unsigned     e;
  int unsigned     kprime;
  int unsigned     filler;
  int unsigned     layers;
  int unsigned     group;
  int unsigned     cb;
  int unsigned     known;
  int unsigned     e_split;
  int unsigned     e_last;
  int unsigned     g;
  int              fail_block;
  logic [63:0]     payload[$];

  function pbd_desc_t descriptor(longint unsigned base);
    pbd_desc_t desc;
    desc            = '0;
    desc.start      = CNT_W'(base + rel_start);
    desc.nsym       = NSYM_W'(nsym);
    desc.rsvd0      = 3'(rsvd0);
    desc.modulation = pbd_mod_e'(modulation);
    desc.pre        = pbd_pre_e'(pre);
    desc.pilots     = pilots[0];
    desc.contention = contention[0];
    desc.rv         = 2'(rv);
    desc.superframe = 16'(superframe);
    desc.user_tag   = 15'(user_tag);
    desc.a_bits     = A_W'(a_bits);
    desc.rsvd1      = 10'(rsvd1);
    return desc_seal(desc, parity_flip != 0);
  endfunction
endclass

class pbd_plan_file;
  string           dir;
  pbd_slot_info    slots[$];
  logic [23:0]     samples[];
  int unsigned     seg_where[$];
  int unsigned     seg_interval[$];
  longint unsigned wrap_at;
  int unsigned     pay_slot;
  logic [15:0]     mf_coef[MF_SETS][MF_UNIQUE];

  function new(string dir);
    this.dir = dir;
  endfunction

  function int open_file(string name);
    int fd;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) tb_fail($sformatf("cannot open %s/%s", dir, name));
    return fd;
  endfunction

  function void load();
    int          fd;
    int          count;
    int          segments;
    int          got;
    int unsigned value;
    int unsigned where;
    int unsigned interval;
    int unsigned length;

    fd  = open_file("stream_meta.hex");
    got = $fscanf(fd, "%h %h %h", length, segments, value);
    if (got != 3) tb_fail("stream_meta.hex unreadable");
    wrap_at = value;
    for (int s = 0; s < segments; s++) begin
      got = $fscanf(fd, "%h %h", where, interval);
      if (got != 2) tb_fail("stream_meta.hex segment unreadable");
      seg_where.push_back(where);
      seg_interval.push_back(interval);
    end
    $fclose(fd);

    samples = new[length];
    fd = open_file("stream.hex");
    for (int n = 0; n < int'(length); n++) begin
      got = $fscanf(fd, "%h", value);
      if (got != 1) tb_fail($sformatf("stream.hex short at %0d", n));
      samples[n] = value[23:0];
    end
    $fclose(fd);

    fd = open_file("slots.hex");
    got = $fscanf(fd, "%h", count);
    for (int n = 0; n < count; n++) begin
      pbd_slot_info    slot;
      int unsigned     f[27];
      longint unsigned start;
      slot = new();
      got = $fscanf(fd, "%h %h", f[0], start);
      for (int k = 2; k < 27; k++) got += $fscanf(fd, "%h", f[k]);
      if (got != 27) tb_fail($sformatf("slots.hex line %0d unreadable", n));
      slot.index       = f[0];
      slot.rel_start   = start;
      slot.nsym        = f[2];
      slot.modulation  = f[3];
      slot.pre         = f[4];
      slot.pilots      = f[5];
      slot.contention  = f[6];
      slot.rv          = f[7];
      slot.rsvd0       = f[8];
      slot.rsvd1       = f[9];
      slot.a_bits      = f[10];
      slot.superframe  = f[11];
      slot.user_tag    = f[12];
      slot.parity_flip = f[13];
      slot.kind        = f[14];
      slot.esn0_q8     = int'(16'(f[15]) ^ 16'h8000) - 32768;
      slot.tau_q8      = int'(16'(f[16]) ^ 16'h8000) - 32768;
      slot.foff_q16    = int'(16'(f[17]) ^ 16'h8000) - 32768;
      slot.supported   = f[18];
      slot.bg2         = f[19];
      slot.zc          = f[20];
      slot.e           = f[21];
      slot.kprime      = f[22];
      slot.filler      = f[23];
      slot.layers      = f[24];
      slot.group       = f[25];
      for (int w = 0; w < int'(f[26]); w++) slot.payload.push_back('0);
      slots.push_back(slot);
    end
    $fclose(fd);

    fd = open_file("payload.hex");
    foreach (slots[n]) begin
      logic [63:0] word;
      got = $fscanf(fd, "%h", value);
      if (got != 1 || value != slots[n].index) tb_fail($sformatf("payload.hex out of step at %0d", n));
      foreach (slots[n].payload[w]) begin
        got = $fscanf(fd, "%h", word);
        if (got != 1) tb_fail($sformatf("payload.hex short at slot %0d", n));
        slots[n].payload[w] = word;
      end
    end
    $fclose(fd);

    fd = open_file("blocks.hex");
    got = $fscanf(fd, "%h %h", count, pay_slot);
    if (got != 2 || count != slots.size()) tb_fail("blocks.hex header unreadable");
    foreach (slots[n]) begin
      int unsigned f[7];
      got = 0;
      for (int k = 0; k < 7; k++) got += $fscanf(fd, "%h", f[k]);
      if (got != 7 || f[0] != slots[n].index) tb_fail($sformatf("blocks.hex out of step at %0d", n));
      slots[n].cb         = f[1];
      slots[n].known      = f[2];
      slots[n].e_split    = f[3];
      slots[n].e_last     = f[4];
      slots[n].g          = f[5];
      slots[n].fail_block = f[6] == 15 ? -1 : int'(f[6]);
    end
    $fclose(fd);

    fd = open_file("mf_coef.hex");
    for (int s = 0; s < int'(MF_SETS); s++) begin
      for (int t = 0; t < int'(MF_UNIQUE); t++) begin
        got = $fscanf(fd, "%h", value);
        if (got != 1) tb_fail("mf_coef.hex short");
        mf_coef[s][t] = value[15:0];
      end
    end
    $fclose(fd);
    tb_info($sformatf("plan %s: %0d samples, %0d slots", dir, length, slots.size()));
  endfunction

  // Python and SystemVerilog derivations of the code parameters must agree
  function void cross_check();
    foreach (slots[n]) begin
      code_par_t par;
      par = derive_code(slots[n].descriptor(0), pay_slot);
      if (par.supported != slots[n].supported[0] ||
          (par.supported && (par.bg2 != slots[n].bg2[0] || par.zc != slots[n].zc ||
                             par.e != int'(slots[n].e) || par.filler != slots[n].filler ||
                             par.layers != slots[n].layers || par.kprime != slots[n].kprime ||
                             par.cb != slots[n].cb || par.known != slots[n].known ||
                             par.e_split != slots[n].e_split || par.e_last != int'(slots[n].e_last) ||
                             par.g != int'(slots[n].g)))) begin
        tb_error($sformatf("slot %0d: code parameters differ between generator and model", n));
      end
    end
  endfunction
endclass
