// ============================================================================
// tb_cordic_iter.sv : iterative CORDIC against real arithmetic
// ============================================================================

module tb_cordic_iter;

  localparam int unsigned W = 16;
  localparam int unsigned ITER = 14;
  localparam int unsigned VECTORS = 10_000;
  localparam int unsigned WATCHDOG = 50 * VECTORS;
  localparam int unsigned ROT_CYCLES = ITER + 5;
  localparam int unsigned VEC_CYCLES = ITER + 4;
  localparam real PI = 3.141592653589793;

  // Bounds in output LSB, as for the pipelined CORDICs
  localparam real RESIDUAL = 1.0 / (2.0 ** (ITER - 1));
  localparam real ROT_FLOOR = 2.0;
  localparam real MAG_FLOOR = 2.0;
  localparam real ANG_FLOOR = 2.0;

  logic                clk;
  logic                rst_n;
  logic                start;
  logic                vector;
  logic signed [W-1:0] x;
  logic signed [W-1:0] y;
  logic        [ 15:0] angle;
  logic                ready;
  logic                done;
  logic signed [W-1:0] iter_x;
  logic signed [W-1:0] iter_y;
  logic        [W-1:0] iter_mag;
  logic        [ 15:0] iter_angle;
  logic                rot_valid;
  logic signed [W-1:0] rot_x;
  logic signed [W-1:0] rot_y;
  logic                vec_valid;
  logic        [W-1:0] vec_mag;
  logic        [ 15:0] vec_angle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  pbd_cordic_iter #(
      .W   (W),
      .ITER(ITER)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .vector_i(vector),
      .x_i     (x),
      .y_i     (y),
      .angle_i (angle),
      .ready_o (ready),
      .done_o  (done),
      .x_o     (iter_x),
      .y_o     (iter_y),
      .mag_o   (iter_mag),
      .angle_o (iter_angle)
  );

  // The pipelined blocks run the same algorithm. A unit that moves from them
  // to this engine keeps its results only if the bits agree, which is
  // checked as well.
  pbd_cordic_rot #(
      .W   (W),
      .ITER(ITER)
  ) u_rot (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(start && !vector),
      .x_i    (x),
      .y_i    (y),
      .angle_i(angle),
      .valid_o(rot_valid),
      .x_o    (rot_x),
      .y_o    (rot_y)
  );

  pbd_cordic_vec #(
      .W   (W),
      .ITER(ITER)
  ) u_vec (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(start && vector),
      .x_i    (x),
      .y_i    (y),
      .valid_o(vec_valid),
      .mag_o  (vec_mag),
      .angle_o(vec_angle)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int  errors;
  int  checked;
  real worst_rot;
  real worst_mag;
  real worst_ang;

  function automatic real clip(real v);
    real limit;
    limit = 2.0 ** (W - 1);
    if (v > limit - 1.0) return limit - 1.0;
    if (v < -limit) return -limit;
    return v;
  endfunction

  function automatic real abs_r(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 10) $display("%s", msg);
  endtask

  // One operation: returns once the engine reports done
  task automatic run(bit vec, int xi, int yi, int ai);
    real theta;
    real ref_x;
    real ref_y;
    real radius;
    real ref_ang;
    real e;
    int waited;
    logic signed [W-1:0] pipe_x;
    logic signed [W-1:0] pipe_y;

    @(negedge clk);
    if (!ready) fail("engine not ready between operations");
    start  = 1'b1;
    vector = vec;
    x      = W'(xi);
    y      = W'(yi);
    angle  = 16'(ai);
    @(negedge clk);
    start  = 1'b0;
    waited = 1;
    while (!done) begin
      if (rot_valid) begin
        pipe_x = rot_x;
        pipe_y = rot_y;
      end
      if (vec_valid) begin
        pipe_x = vec_mag;
        pipe_y = vec_angle;
      end
      @(negedge clk);
      waited++;
      if (waited > 40) begin
        $display("TEST FAILED: no done after 40 cycles");
        $fatal(1);
      end
    end
    if (waited != (vec ? VEC_CYCLES : ROT_CYCLES)) begin
      fail($sformatf("%0d cycles, expected %0d", waited, vec ? VEC_CYCLES : ROT_CYCLES));
    end

    radius = $sqrt(real'(xi) * real'(xi) + real'(yi) * real'(yi));
    if (!vec) begin
      theta = real'($signed(16'(ai))) * PI / 32768.0;
      ref_x = clip(real'(xi) * $cos(theta) - real'(yi) * $sin(theta));
      ref_y = clip(real'(xi) * $sin(theta) + real'(yi) * $cos(theta));
      e = abs_r(real'(iter_x) - ref_x);
      if (abs_r(real'(iter_y) - ref_y) > e) e = abs_r(real'(iter_y) - ref_y);
      if (e > worst_rot) worst_rot = e;
      if (e > ROT_FLOOR + radius * RESIDUAL) begin
        fail($sformatf(
             "rotate (%0d, %0d) by %0d: got (%0d, %0d), ref (%0.2f, %0.2f)",
             xi,
             yi,
             ai,
             iter_x,
             iter_y,
             ref_x,
             ref_y
             ));
      end
      if (iter_x !== pipe_x || iter_y !== pipe_y) begin
        fail($sformatf(
             "rotate (%0d, %0d) by %0d: (%0d, %0d), pipelined (%0d, %0d)",
             xi,
             yi,
             ai,
             iter_x,
             iter_y,
             pipe_x,
             pipe_y
             ));
      end
    end else begin
      ref_ang = $atan2(real'(yi), real'(xi)) * 32768.0 / PI;
      e = abs_r(real'(iter_mag) - radius);
      if (e > worst_mag) worst_mag = e;
      if (e > MAG_FLOOR + radius * RESIDUAL * RESIDUAL) begin
        fail($sformatf("magnitude (%0d, %0d): got %0d, ref %0.2f", xi, yi, iter_mag, radius));
      end
      if (radius >= 64.0) begin
        e = real'($signed(iter_angle)) - ref_ang;
        if (e > 32768.0) e -= 65536.0;
        if (e < -32768.0) e += 65536.0;
        e = abs_r(e);
        if (e > worst_ang) worst_ang = e;
        if (e > ANG_FLOOR + (RESIDUAL + 8.0 / radius) * 32768.0 / PI) begin
          fail($sformatf(
               "angle (%0d, %0d): got %0d, ref %0.2f", xi, yi, $signed(iter_angle), ref_ang));
        end
      end
      if (iter_mag !== W'(pipe_x) || iter_angle !== 16'(pipe_y)) begin
        fail($sformatf(
             "vector (%0d, %0d): (%0d, %0d), pipelined (%0d, %0d)",
             xi,
             yi,
             iter_mag,
             iter_angle,
             W'(pipe_x),
             16'(pipe_y)
             ));
      end
    end
    checked++;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int full;
    int xi;
    int yi;
    int ai;
    errors    = 0;
    checked   = 0;
    worst_rot = 0.0;
    worst_mag = 0.0;
    worst_ang = 0.0;
    start     = 1'b0;
    vector    = 1'b0;
    x         = '0;
    y         = '0;
    angle     = '0;
    rst_n     = 1'b0;
    full      = 2 ** (W - 1);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < VECTORS; n++) begin
      unique case (n % 4)
        // Corners of the input range and the quadrant boundaries
        0: begin
          xi = (n & 8) ? full - 1 : -full;
          yi = (n & 16) ? full - 1 : -full;
          ai = (n / 4) * 16384 + ((n & 32) ? 1 : 0) - ((n & 64) ? 1 : 0);
        end
        1: begin
          xi = $urandom_range(63) - 32;
          yi = $urandom_range(63) - 32;
          ai = $urandom_range(65535);
        end
        default: begin
          xi = $urandom_range(2 * full - 1) - full;
          yi = $urandom_range(2 * full - 1) - full;
          ai = $urandom_range(65535);
        end
      endcase
      run(1'b0, xi, yi, ai);
      run(1'b1, xi, yi, ai);
    end

    $display("checked %0d operations, worst errors: rotate %0.2f, magnitude %0.2f, angle %0.2f LSB",
             checked, worst_rot, worst_mag, worst_ang);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
