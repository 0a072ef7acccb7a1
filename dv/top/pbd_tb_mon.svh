// ============================================================================
// pbd_tb_mon.svh : passive monitor of one instance
// ============================================================================

class pbd_monitor;
  virtual pbd_axi_if  axi;
  virtual pbd_axil_if axil;
  pbd_ref_model       ref_model;
  string              name;

  // writes seen on the bus, not the memory model's copy
  pbd_mem             seen;
  bit                 pay_written[int unsigned];
  int unsigned        pay_extent[int unsigned];

  // AXI4 write pairing
  pbd_burst           aw_q[$];
  pbd_burst           done_q[$];
  logic [63:0]        w_data_q[$];
  logic [7:0]         w_strb_q[$];
  logic [63:0]        rpt_words[longint unsigned][4];

  // descriptor fetch
  pbd_burst           ar_q[$];
  logic [63:0]        r_low;
  bit                 r_half;
  logic [1:0]         r_resp;
  int unsigned        fetched;

  // AXI4-Lite pairing
  logic [AXIL_ADDR_W-1:0] l_aw_q[$];
  logic [31:0]            l_w_q[$];
  logic [AXIL_ADDR_W-1:0] l_pending_addr[$];
  logic [31:0]            l_pending_data[$];

  // ring registers as written
  longint unsigned    desc_base;
  longint unsigned    rpt_base;
  longint unsigned    pay_base;
  int unsigned        desc_size = 1;
  int unsigned        ring_size = 1;
  int unsigned        slot_bytes = 512;

  function new(string name, virtual pbd_axi_if axi, virtual pbd_axil_if axil, pbd_ref_model ref_model);
    this.name      = name;
    this.axi       = axi;
    this.axil      = axil;
    this.ref_model = ref_model;
    seen           = new();
  endfunction

  function void reset();
    aw_q.delete();
    done_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    ar_q.delete();
    r_half  = 0;
    fetched = 0;
    l_aw_q.delete();
    l_w_q.delete();
    l_pending_addr.delete();
    l_pending_data.delete();
    pay_written.delete();
    pay_extent.delete();
  endfunction

  function bit in_ring(longint unsigned addr, longint unsigned base, int unsigned bytes);
    return addr >= base && addr < base + bytes;
  endfunction

  // ------------------------------------------------------------------------
  // AXI4 side
  // ------------------------------------------------------------------------

  function void sample_axi();
    if (axi.awvalid && axi.awready) begin
      pbd_burst burst = new();
      burst.addr = axi.awaddr;
      burst.len  = axi.awlen;
      aw_q.push_back(burst);
    end
    if (axi.wvalid && axi.wready) begin
      w_data_q.push_back(axi.wdata);
      w_strb_q.push_back(axi.wstrb);
    end
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      longint unsigned addr = aw_q[0].addr + 8 * aw_q[0].beat;
      seen.write(addr, w_data_q[0], w_strb_q[0]);
      if (in_ring(addr, pay_base, slot_bytes * ring_size)) note_payload(addr);
      void'(w_data_q.pop_front());
      void'(w_strb_q.pop_front());
      aw_q[0].beat++;
      if (aw_q[0].beat > aw_q[0].len) done_q.push_back(aw_q.pop_front());
    end
    if (axi.bvalid && axi.bready) begin
      if (done_q.size() == 0) tb_error({name, ": B response without a finished write burst"});
      else begin
        pbd_burst burst = done_q.pop_front();
        if (axi.bresp != AXI_RESP_OKAY) ref_model.note_write_error(burst.addr);
        if (in_ring(burst.addr, rpt_base, 32 * ring_size)) report_done(burst);
      end
    end

    if (axi.arvalid && axi.arready) begin
      pbd_burst burst = new();
      burst.addr = axi.araddr;
      burst.len  = axi.arlen;
      ar_q.push_back(burst);
    end
    if (axi.rvalid && axi.rready) begin
      if (ar_q.size() == 0) tb_error({name, ": R beat without a read request"});
      else begin
        if (!r_half) begin
          r_low  = axi.rdata;
          r_resp = axi.rresp;
          r_half = 1;
        end else begin
          longint unsigned expected = desc_base + 16 * (fetched % desc_size);
          longint unsigned addr     = ar_q[0].addr + 8 * (ar_q[0].beat - 1);
          if (addr != expected) begin
            tb_error($sformatf("%s: descriptor %0d fetched from %h, expected %h", name, fetched, addr, expected));
          end
          if (axi.rresp != AXI_RESP_OKAY) r_resp = axi.rresp;
          ref_model.on_fetch(fetched, {axi.rdata, r_low}, r_resp);
          fetched++;
          r_half = 0;
        end
        ar_q[0].beat++;
        if (axi.rlast != (ar_q[0].beat > ar_q[0].len)) tb_error({name, ": RLAST out of place"});
        if (ar_q[0].beat > ar_q[0].len) void'(ar_q.pop_front());
      end
    end
  endfunction

  // Words from the slot start up to the highest one written
  function void note_payload(longint unsigned addr);
    int unsigned slot = int'((addr - pay_base) / slot_bytes);
    int unsigned word = int'((addr - pay_base) % slot_bytes / 8);
    pay_written[slot] = 1;
    if (!pay_extent.exists(slot) || pay_extent[slot] <= word) pay_extent[slot] = word + 1;
  endfunction

  // A report counts once its write response has arrived
  function void report_done(pbd_burst burst);
    pbd_report_t     report;
    int unsigned     slot;
    logic [63:0]     payload[$];
    bit              written;
    int unsigned     extent;
    if (burst.len != 3 || (burst.addr - rpt_base) % 32 != 0) begin
      tb_error($sformatf("%s: report written as %0d beats at %h", name, burst.len + 1, burst.addr));
      return;
    end
    slot = int'((burst.addr - rpt_base) / 32);
    for (int w = 0; w < 4; w++) report[64 * w +: 64] = seen.read(burst.addr + 8 * w);
    for (int w = 0; w < int'(ref_model.payload_words()); w++) begin
      payload.push_back(seen.read(pay_base + slot_bytes * slot + 8 * w));
    end
    written = pay_written.exists(slot) && pay_written[slot];
    extent  = pay_extent.exists(slot) ? pay_extent[slot] : 0;
    pay_written[slot] = 0;
    pay_extent[slot]  = 0;
    ref_model.on_report(slot, report, payload, written, extent);
  endfunction

  // ------------------------------------------------------------------------
  // AXI4-Lite side
  // ------------------------------------------------------------------------

  function void sample_axil();
    if (axil.awvalid && axil.awready) l_aw_q.push_back(axil.awaddr);
    if (axil.wvalid && axil.wready) l_w_q.push_back(axil.wdata);
    while (l_aw_q.size() > 0 && l_w_q.size() > 0) begin
      l_pending_addr.push_back(l_aw_q.pop_front());
      l_pending_data.push_back(l_w_q.pop_front());
    end
    if (axil.bvalid && axil.bready) begin
      if (l_pending_addr.size() == 0) tb_error({name, ": register B without a write"});
      else begin
        logic [AXIL_ADDR_W-1:0] addr = l_pending_addr.pop_front();
        logic [31:0]            data = l_pending_data.pop_front();
        if (axil.bresp == AXI_RESP_OKAY) note_register(addr, data);
        ref_model.on_reg_write(addr, data, axil.bresp);
      end
    end
  endfunction

  function void note_register(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    case (addr)
      REG_DESC_BASE_LO: desc_base[31:0]  = data;
      REG_DESC_BASE_HI: desc_base[63:32] = data;
      REG_RPT_BASE_LO:  rpt_base[31:0]   = data;
      REG_RPT_BASE_HI:  rpt_base[63:32]  = data;
      REG_PAY_BASE_LO:  pay_base[31:0]   = data;
      REG_PAY_BASE_HI:  pay_base[63:32]  = data;
      REG_DESC_SIZE:    desc_size        = data == 0 ? 1 : data;
      REG_RING_SIZE: begin
        ring_size = data == 0 ? 1 : data;
        ref_model.ring_size_seen = ring_size;
      end
      REG_PAY_SLOT:     slot_bytes       = pay_slot_bytes(data[1:0]);
      default: ;
    endcase
  endfunction

  task run();
    forever begin
      @(negedge axi.clk);
      if (!axi.rst_n) begin
        if (axi.awvalid === 1'b1 || axi.wvalid === 1'b1 || axi.arvalid === 1'b1) begin
          tb_error({name, ": AXI valid driven during reset"});
        end
        reset();
        ref_model.on_reset();
        continue;
      end
      sample_axi();
      sample_axil();
    end
  endtask
endclass
