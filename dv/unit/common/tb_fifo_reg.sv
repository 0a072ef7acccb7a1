// ============================================================================
// tb_fifo_reg.sv : FIFO with registered head against a queue model
// ============================================================================

module tb_fifo_reg;

  localparam int unsigned WATCHDOG = 60_000;
  localparam int unsigned PUSHES = 6_000;
  localparam int unsigned FIFOS = 5;
  localparam int unsigned CLEAR_PER_MILLE = 5;

  logic clk;
  logic rst_n;
  logic run;
  int   errors     [FIFOS];
  int   pushes     [FIFOS];
  int   full_seen  [FIFOS];
  int   both_seen  [FIFOS];
  int   single_seen[FIFOS];
  int   cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Depths 3, 5 and 80 wrap short of a power of two, and 80 is that of the
  // look-ahead queue of pbd_track_input
  tb_fifo_depth #(
      .DEPTH          (1),
      .REG_OUT        (1'b1),
      .CLEAR_PER_MILLE(CLEAR_PER_MILLE)
  ) u_d1 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[0]),
      .pushes     (pushes[0]),
      .full_seen  (full_seen[0]),
      .both_seen  (both_seen[0]),
      .single_seen(single_seen[0])
  );

  tb_fifo_depth #(
      .DEPTH          (2),
      .REG_OUT        (1'b1),
      .CLEAR_PER_MILLE(CLEAR_PER_MILLE)
  ) u_d2 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[1]),
      .pushes     (pushes[1]),
      .full_seen  (full_seen[1]),
      .both_seen  (both_seen[1]),
      .single_seen(single_seen[1])
  );

  tb_fifo_depth #(
      .DEPTH          (3),
      .REG_OUT        (1'b1),
      .CLEAR_PER_MILLE(CLEAR_PER_MILLE)
  ) u_d3 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[2]),
      .pushes     (pushes[2]),
      .full_seen  (full_seen[2]),
      .both_seen  (both_seen[2]),
      .single_seen(single_seen[2])
  );

  tb_fifo_depth #(
      .DEPTH          (5),
      .REG_OUT        (1'b1),
      .CLEAR_PER_MILLE(CLEAR_PER_MILLE)
  ) u_d5 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[3]),
      .pushes     (pushes[3]),
      .full_seen  (full_seen[3]),
      .both_seen  (both_seen[3]),
      .single_seen(single_seen[3])
  );

  tb_fifo_depth #(
      .DEPTH          (80),
      .REG_OUT        (1'b1),
      .CLEAR_PER_MILLE(CLEAR_PER_MILLE)
  ) u_d80 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .run_i      (run),
      .errors     (errors[4]),
      .pushes     (pushes[4]),
      .full_seen  (full_seen[4]),
      .both_seen  (both_seen[4]),
      .single_seen(single_seen[4])
  );

  function automatic bit all_pushed();
    foreach (pushes[d]) begin
      if (pushes[d] < PUSHES) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int total;
    rst_n  = 1'b0;
    run    = 1'b0;
    cycles = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run <= 1'b1;
    while (!all_pushed()) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
      end
    end

    // Every queue must fill, and every queue deeper than one must see a push
    // and a pop together, also with one word held
    total = 0;
    for (int d = 0; d < FIFOS; d++) begin
      $display("fifo %0d: pushes %0d, cycles full %0d, push with pop %0d, with one word %0d", d,
               pushes[d], full_seen[d], both_seen[d], single_seen[d]);
      total += errors[d];
      if (full_seen[d] == 0 || (d > 0 && (both_seen[d] == 0 || single_seen[d] == 0))) begin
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
