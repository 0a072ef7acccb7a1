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

  // channel of each slot as sent, by slot index
  int                 drift_q22[int unsigned];
  int unsigned        phase_noise_urad[int unsigned];

  function new(virtual pbd_axis_if vif, pbd_plan_file plan);
    this.vif  = vif;
    this.plan = plan;
    load_channel();
  endfunction

  function void load_channel();
    int          fd;
    int          count;
    int          got;
    int unsigned index;
    int unsigned drift;
    int unsigned noise;
    fd = plan.open_file("channel.hex");
    got = $fscanf(fd, "%h", count);
    if (got != 1) tb_fail("channel.hex unreadable");
    for (int n = 0; n < count; n++) begin
      got = $fscanf(fd, "%h %h %h", index, drift, noise);
      if (got != 3) tb_fail($sformatf("channel.hex line %0d unreadable", n));
      drift_q22[index]        = int'(16'(drift) ^ 16'h8000) - 32768;
      phase_noise_urad[index] = noise;
    end
    $fclose(fd);
  endfunction

  // Symbol-rate offset in 2^-22, time of symbol k at start + 2 (k (1 + d) + tau)
  function int drift_of(int unsigned index);
    if (!drift_q22.exists(index)) tb_fail($sformatf("no channel record for slot %0d", index));
    return drift_q22[index];
  endfunction

  // Phase random walk, standard deviation per sample in radians
  function real phase_noise_of(int unsigned index);
    if (!phase_noise_urad.exists(index)) tb_fail($sformatf("no channel record for slot %0d", index));
    return phase_noise_urad[index] * 1.0e-6;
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
