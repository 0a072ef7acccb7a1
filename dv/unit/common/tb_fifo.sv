// ============================================================================
// tb_fifo.sv : FIFO under random traffic against a queue model
// ============================================================================

module tb_fifo_depth #(
    parameter int unsigned DEPTH           = 2,
    parameter int unsigned SEED            = 1,
    parameter bit          REG_OUT         = 1'b0,
    parameter int unsigned CLEAR_PER_MILLE = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors,
    output int   pushes,
    output int   full_seen,
    output int   both_seen,
    output int   single_seen
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             clear;
  logic             in_valid;
  logic             in_ready;
  logic [     15:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [     15:0] out_data;
  logic [CNT_W-1:0] count;
  logic [     15:0] model     [$];
  int               phase;

  pbd_fifo #(
      .T      (logic [15:0]),
      .DEPTH  (DEPTH),
      .REG_OUT(REG_OUT)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Traffic mix changes every 500 cycles: fill-biased, drain-biased, balanced
  always @(negedge clk_i) begin
    int fill;
    int drain;
    phase = (pushes / 500) % 3;
    fill  = (phase == 0) ? 90 : (phase == 1) ? 30 : 100;
    drain = (phase == 0) ? 30 : (phase == 1) ? 90 : 100;
    in_valid  <= run_i && ($urandom_range(99) < fill);
    in_data   <= 16'($urandom);
    out_ready <= run_i && ($urandom_range(99) < drain);
    clear     <= run_i && ($urandom_range(999) < CLEAR_PER_MILLE);
  end

  always @(posedge clk_i) begin
    if (rst_ni && run_i) begin
      if (int'(count) != model.size()) begin
        errors++;
        $display("DEPTH=%0d count %0d, model %0d", DEPTH, count, model.size());
      end
      if (in_ready !== (model.size() < DEPTH)) begin
        errors++;
        $display("DEPTH=%0d in_ready %b with %0d entries", DEPTH, in_ready, model.size());
      end
      if (out_valid !== (model.size() > 0)) begin
        errors++;
        $display("DEPTH=%0d out_valid %b with %0d entries", DEPTH, out_valid, model.size());
      end
      if (model.size() == DEPTH) full_seen++;

      // The head is checked whenever it is offered, not only when taken
      if (out_valid && model.size() > 0 && out_data !== model[0]) begin
        errors++;
        $display("DEPTH=%0d data %h, model %h", DEPTH, out_data, model[0]);
      end

      if (clear) begin
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          void'(model.pop_front());
        end
        if (in_valid && in_ready) begin
          if (out_valid && out_ready) begin
            both_seen++;
            if (model.size() == 0) single_seen++;
          end
          model.push_back(in_data);
          pushes++;
        end
      end
    end
  end

  initial begin
    errors      = 0;
    pushes      = 0;
    full_seen   = 0;
    both_seen   = 0;
    single_seen = 0;
    in_valid    = 1'b0;
    out_ready   = 1'b0;
    clear       = 1'b0;
  end

endmodule

module tb_fifo;

  localparam int unsigned WATCHDOG = 40_000;
  localparam int unsigned PUSHES = 6_000;

  logic clk;
  logic rst_n;
  logic run;
  int   errors   [4];
  int   pushes   [4];
  int   full_seen[4];
  int   both_seen[4];
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_fifo_depth #(
      .DEPTH(1)
  ) u_d1 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[0]),
      .pushes     (pushes[0]),
      .full_seen  (full_seen[0]),
      .both_seen  (both_seen[0]),
      .single_seen()
  );

  tb_fifo_depth #(
      .DEPTH(2)
  ) u_d2 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[1]),
      .pushes     (pushes[1]),
      .full_seen  (full_seen[1]),
      .both_seen  (both_seen[1]),
      .single_seen()
  );

  tb_fifo_depth #(
      .DEPTH(3)
  ) u_d3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[2]),
      .pushes     (pushes[2]),
      .full_seen  (full_seen[2]),
      .both_seen  (both_seen[2]),
      .single_seen()
  );

  tb_fifo_depth #(
      .DEPTH(8)
  ) u_d8 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[3]),
      .pushes     (pushes[3]),
      .full_seen  (full_seen[3]),
      .both_seen  (both_seen[3]),
      .single_seen()
  );

  initial begin
    int total;
    rst_n  = 1'b0;
    run    = 1'b0;
    cycles = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run <= 1'b1;
    while (pushes[0] < PUSHES || pushes[1] < PUSHES || pushes[2] < PUSHES
           || pushes[3] < PUSHES) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
      end
    end
    total = 0;
    for (int d = 0; d < 4; d++) begin
      $display("fifo %0d: pushes %0d, cycles full %0d, push with pop %0d", d, pushes[d],
               full_seen[d], both_seen[d]);
      total += errors[d];
      // Depth 1 takes a push or a pop per cycle, full throughput needs 2
      if (full_seen[d] == 0 || (d > 0 && both_seen[d] == 0)) begin
        total++;
        $display("fifo %0d never full or never pushed and popped together", d);
      end
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", total);
      $fatal(1);
    end
    $finish;
  end

endmodule
