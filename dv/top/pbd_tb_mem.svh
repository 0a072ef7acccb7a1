// ============================================================================
// pbd_tb_mem.svh : AXI4 memory model with one port per instance
// ============================================================================

class pbd_mem;
  logic [63:0] words[longint unsigned];

  function logic [63:0] read(longint unsigned addr);
    longint unsigned key = addr >> 3;
    return words.exists(key) ? words[key] : 64'h0;
  endfunction

  function void write(longint unsigned addr, logic [63:0] data, logic [7:0] strb = 8'hFF);
    longint unsigned key = addr >> 3;
    logic [63:0]     old = read(addr);
    for (int b = 0; b < 8; b++) if (strb[b]) old[8*b +: 8] = data[8*b +: 8];
    words[key] = old;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Port
// ----------------------------------------------------------------------------

typedef enum int {
  HOLD_NONE,
  HOLD_AR,
  HOLD_R_HALF,
  HOLD_AW,
  HOLD_W_HALF,
  HOLD_B
} pbd_hold_e;

class pbd_burst;
  longint unsigned addr;
  int unsigned     len;
  int unsigned     id;
  int unsigned     beat;
  int unsigned     delay;
  logic [1:0]      resp;
endclass

class pbd_mem_port;
  virtual pbd_axi_if vif;
  pbd_mem            mem;
  string             name;

  // backpressure in percent of cycles with ready or valid asserted
  int unsigned       ar_ready_pct = 100;
  int unsigned       r_valid_pct  = 100;
  int unsigned       aw_ready_pct = 100;
  int unsigned       w_ready_pct  = 100;
  int unsigned       b_valid_pct  = 100;
  int unsigned       latency_max  = 0;

  // error responses on these address windows
  longint unsigned   err_lo[$];
  longint unsigned   err_hi[$];

  pbd_hold_e         hold = HOLD_NONE;
  bit                hold_reached;
  event              hold_event;

  pbd_burst          rd_q[$];
  pbd_burst          aw_q[$];
  pbd_burst          b_q[$];
  logic [63:0]       w_data_q[$];
  logic [7:0]        w_strb_q[$];
  logic              w_last_q[$];
  int unsigned       w_beats_in_burst;
  int unsigned       reads;
  int unsigned       writes;
  int unsigned       max_outstanding_writes;

  // handshakes sampled at the falling edge
  bit                ar_fire, r_fire, aw_fire, w_fire, b_fire;
  pbd_burst          ar_new, aw_new;
  logic [63:0]       w_data;
  logic [7:0]        w_strb;
  logic              w_last;

  // manager side of each channel in the previous cycle
  bit                aw_waiting, w_waiting, ar_waiting;
  logic [63:0]       aw_held, ar_held;
  logic [72:0]       w_held;
  int unsigned       axi_rule_errors;

  function new(string name, virtual pbd_axi_if vif, pbd_mem mem);
    this.name = name;
    this.vif  = vif;
    this.mem  = mem;
  endfunction

  function void set_backpressure(int unsigned pct, int unsigned latency);
    ar_ready_pct = pct;
    r_valid_pct  = pct;
    aw_ready_pct = pct;
    w_ready_pct  = pct;
    b_valid_pct  = pct;
    latency_max  = latency;
  endfunction

  function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function logic [1:0] resp_for(longint unsigned addr);
    foreach (err_lo[n]) if (addr >= err_lo[n] && addr < err_hi[n]) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  function void clear();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    w_beats_in_burst = 0;
    ar_fire = 0;
    r_fire  = 0;
    aw_fire = 0;
    w_fire  = 0;
    b_fire  = 0;
    aw_waiting = 0;
    w_waiting  = 0;
    ar_waiting = 0;
  endfunction

  function void rule_error(string msg);
    axi_rule_errors++;
    tb_error({name, " ", msg});
  endfunction

  // A valid stays asserted with a stable payload until its handshake, and
  // no burst of either direction leaves more than four writes outstanding
  function void check_rules();
    logic [63:0] aw_now = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, 1'b0};
    logic [63:0] ar_now = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, 1'b0};
    logic [72:0] w_now  = {vif.wdata, vif.wstrb, vif.wlast};
    if ($isunknown({vif.wvalid, vif.bready, vif.rready})) rule_error("wvalid, bready or rready unknown");
    if (aw_waiting && !vif.awvalid) rule_error("AWVALID dropped before AWREADY");
    if (aw_waiting && vif.awvalid && aw_now !== aw_held) rule_error("AW payload changed while waiting");
    if (ar_waiting && !vif.arvalid) rule_error("ARVALID dropped before ARREADY");
    if (ar_waiting && vif.arvalid && ar_now !== ar_held) rule_error("AR payload changed while waiting");
    if (w_waiting && !vif.wvalid) rule_error("WVALID dropped before WREADY");
    if (w_waiting && vif.wvalid && w_now !== w_held) rule_error("W payload changed while waiting");
    if (vif.awvalid && $isunknown(aw_now)) rule_error("AW payload unknown");
    if (vif.arvalid && $isunknown(ar_now)) rule_error("AR payload unknown");
    if (vif.wvalid && $isunknown(w_now)) rule_error("W payload unknown");
    aw_waiting = vif.awvalid && !vif.awready;
    ar_waiting = vif.arvalid && !vif.arready;
    w_waiting  = vif.wvalid && !vif.wready;
    aw_held    = aw_now;
    ar_held    = ar_now;
    w_held     = w_now;
    if (aw_q.size() + b_q.size() + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0) > 4) begin
      rule_error($sformatf("%0d write bursts outstanding", aw_q.size() + b_q.size() + 1));
    end
  endfunction

  function void drive_idle();
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
  endfunction

  function void check_burst(string kind, int unsigned id, int unsigned expected_id, longint unsigned addr,
                            int unsigned len, int unsigned size, int unsigned burst);
    if (id != expected_id) tb_error($sformatf("%s %s id %0d, expected %0d", name, kind, id, expected_id));
    if (len >= AXI_MAX_BEATS) tb_error($sformatf("%s %s len %0d above 16 beats", name, kind, len + 1));
    if (size != 3) tb_error($sformatf("%s %s size %0d", name, kind, size));
    if (burst != 2'b01) tb_error($sformatf("%s %s burst type %0d", name, kind, burst));
    if (addr[2:0] != 0) tb_error($sformatf("%s %s address %h unaligned", name, kind, addr));
    if ((addr & 64'hFFF) + 8 * (len + 1) > 4096) begin
      tb_error($sformatf("%s %s at %h len %0d crosses 4 KB", name, kind, addr, len + 1));
    end
  endfunction

  // Falling edge: everything settled, so valid and ready now are what the
  // next rising edge will see
  function void sample();
    ar_fire = vif.arvalid && vif.arready;
    r_fire  = vif.rvalid && vif.rready;
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
    b_fire  = vif.bvalid && vif.bready;
    check_rules();
    if (ar_fire) begin
      ar_new      = new();
      ar_new.addr = vif.araddr;
      ar_new.len  = vif.arlen;
      ar_new.id   = vif.arid;
      check_burst("AR", vif.arid, AXI_ID_PLAN, vif.araddr, vif.arlen, vif.arsize, vif.arburst);
    end
    if (aw_fire) begin
      aw_new      = new();
      aw_new.addr = vif.awaddr;
      aw_new.len  = vif.awlen;
      aw_new.id   = vif.awid;
      check_burst("AW", vif.awid, AXI_ID_OUT, vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
    end
    if (w_fire) begin
      w_data = vif.wdata;
      w_strb = vif.wstrb;
      w_last = vif.wlast;
    end
    if ((hold == HOLD_AR && vif.arvalid) || (hold == HOLD_AW && vif.awvalid)) reach_hold();
  endfunction

  function void reach_hold();
    if (!hold_reached) begin
      hold_reached = 1;
      ->hold_event;
    end
  endfunction

  // Rising edge plus one step: apply the handshakes and drive new values
  function void update();
    if (ar_fire) begin
      ar_new.delay = latency_max ? $urandom % (latency_max + 1) : 0;
      rd_q.push_back(ar_new);
      reads++;
    end
    if (r_fire) begin
      rd_q[0].beat++;
      if (rd_q[0].beat > rd_q[0].len) void'(rd_q.pop_front());
    end
    if (aw_fire) begin
      aw_new.resp = AXI_RESP_OKAY;
      aw_q.push_back(aw_new);
    end
    if (w_fire) begin
      w_data_q.push_back(w_data);
      w_strb_q.push_back(w_strb);
      w_last_q.push_back(w_last);
      w_beats_in_burst++;
    end
    if (b_fire) void'(b_q.pop_front());
    apply_writes();

    foreach (rd_q[n]) if (rd_q[n].delay > 0 && n == 0) rd_q[n].delay--;
    foreach (b_q[n]) if (b_q[n].delay > 0 && n == 0) b_q[n].delay--;
    if (aw_q.size() + b_q.size() > max_outstanding_writes) max_outstanding_writes = aw_q.size() + b_q.size();

    drive_ready();
    drive_r();
    drive_b();
  endfunction

  function void apply_writes();
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      pbd_burst        burst = aw_q[0];
      longint unsigned addr  = burst.addr + 8 * burst.beat;
      logic            last  = w_last_q.pop_front();
      mem.write(addr, w_data_q.pop_front(), w_strb_q.pop_front());
      if (resp_for(addr) != AXI_RESP_OKAY) burst.resp = AXI_RESP_SLVERR;
      if (last != (burst.beat == burst.len)) begin
        tb_error($sformatf("%s WLAST %0d on beat %0d of %0d at %h", name, last, burst.beat + 1,
                           burst.len + 1, burst.addr));
      end
      burst.beat++;
      if (burst.beat > burst.len) begin
        burst.delay = latency_max ? $urandom % (latency_max + 1) : 0;
        b_q.push_back(aw_q.pop_front());
        writes++;
        w_beats_in_burst = 0;
        if (hold == HOLD_B) reach_hold();
      end
    end
  endfunction

  function void drive_ready();
    bit ar_ok = chance(ar_ready_pct);
    bit aw_ok = chance(aw_ready_pct);
    bit w_ok  = chance(w_ready_pct);
    if (hold == HOLD_AR) ar_ok = 0;
    if (hold == HOLD_AW) begin
      aw_ok = 0;
      w_ok  = 0;
    end
    if (hold == HOLD_W_HALF && w_beats_in_burst >= 2) begin
      w_ok = 0;
      reach_hold();
    end
    vif.arready <= ar_ok;
    vif.awready <= aw_ok;
    vif.wready  <= w_ok;
  endfunction

  function void drive_r();
    // a valid beat stays until taken
    if (vif.rvalid && !r_fire) return;
    if (rd_q.size() > 0 && rd_q[0].delay == 0 && chance(r_valid_pct)) begin
      pbd_burst        burst = rd_q[0];
      longint unsigned addr  = burst.addr + 8 * burst.beat;
      if (hold == HOLD_R_HALF && burst.beat >= (burst.len + 1) / 2) begin
        vif.rvalid <= 1'b0;
        reach_hold();
        return;
      end
      vif.rvalid <= 1'b1;
      vif.rid    <= AXI_ID_W'(burst.id);
      vif.rdata  <= mem.read(addr);
      vif.rresp  <= resp_for(addr);
      vif.rlast  <= burst.beat == burst.len;
    end else begin
      vif.rvalid <= 1'b0;
      vif.rlast  <= 1'b0;
    end
  endfunction

  function void drive_b();
    if (vif.bvalid && !b_fire) return;
    if (b_q.size() > 0 && b_q[0].delay == 0 && hold != HOLD_B && chance(b_valid_pct)) begin
      vif.bvalid <= 1'b1;
      vif.bid    <= AXI_ID_W'(b_q[0].id);
      vif.bresp  <= b_q[0].resp;
    end else begin
      vif.bvalid <= 1'b0;
    end
  endfunction

  task run();
    drive_idle();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        clear();
        drive_idle();
        continue;
      end
      if (vif.arvalid !== 1'b1 && vif.arvalid !== 1'b0) tb_error({name, " arvalid unknown"});
      if (vif.awvalid !== 1'b1 && vif.awvalid !== 1'b0) tb_error({name, " awvalid unknown"});
      sample();
      @(posedge vif.clk);
      #1;
      if (!vif.rst_n) continue;
      update();
    end
  endtask
endclass
