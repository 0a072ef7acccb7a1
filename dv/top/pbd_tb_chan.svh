// ============================================================================
// pbd_tb_chan.svh : channelizer model replaying the generated stream
// ============================================================================

class pbd_chan;
  virtual pbd_axis_if vif;
  pbd_plan_file       plan;
  longint unsigned    base;
  longint unsigned    sent;
  longint unsigned    sent_cycle[$];
  bit                 running;

  function new(virtual pbd_axis_if vif, pbd_plan_file plan);
    this.vif  = vif;
    this.plan = plan;
  endfunction

  // counter of the next sample to leave, modulo 2^48
  function longint unsigned next_cnt();
    return (base + sent) & ((64'd1 << CNT_W) - 1);
  endfunction

  function int unsigned interval_at(longint unsigned index);
    int unsigned value = 6;
    foreach (plan.seg_where[n]) if (index >= plan.seg_where[n]) value = plan.seg_interval[n];
    return value;
  endfunction

  // Samples past the end of the file are zero, so the counter keeps running.
  // The interval must be two cycles or more.
  task run();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
    wait (running);
    forever begin
      @(posedge vif.clk);
      #1;
      vif.tvalid <= 1'b1;
      vif.tdata  <= sent < plan.samples.size() ? plan.samples[sent] : '0;
      vif.tuser  <= CNT_W'(next_cnt());
      do @(negedge vif.clk); while (!(vif.tready === 1'b1));
      sent_cycle.push_back(cycle_count);
      sent++;
      @(posedge vif.clk);
      #1;
      vif.tvalid <= 1'b0;
      repeat (interval_at(sent) - 2) @(posedge vif.clk);
    end
  endtask
endclass
