// ============================================================================
// tb_cordic.sv : CORDIC rotation and vectoring against real arithmetic
// ============================================================================

module tb_cordic;

  localparam int unsigned W = 16;
  localparam int unsigned ITER = 14;
  localparam int unsigned LATENCY = ITER + 2;
  localparam int unsigned VECTORS = 20_000;
  localparam int unsigned WATCHDOG = VECTORS + 1_000;
  localparam real PI = 3.141592653589793;

  // Error bounds in output LSB. The residual angle after ITER micro-rotations
  // is below atan(2^-(ITER-1)), which gives the term proportional to the radius.
  localparam real RESIDUAL = 1.0 / (2.0 ** (ITER - 1));
  localparam real ROT_FLOOR = 2.0;
  localparam real MAG_FLOOR = 2.0;
  localparam real ANG_FLOOR = 2.0;

  logic                clk;
  logic                rst_n;
  logic                valid;
  logic signed [W-1:0] x;
  logic signed [W-1:0] y;
  logic        [ 15:0] angle;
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

  pbd_cordic_rot #(
      .W   (W),
      .ITER(ITER)
  ) u_rot (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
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
      .valid_i(valid),
      .x_i    (x),
      .y_i    (y),
      .valid_o(vec_valid),
      .mag_o  (vec_mag),
      .angle_o(vec_angle)
  );

  // ==========================================================================
  // Reference and scoreboard
  // ==========================================================================

  typedef struct {
    real x;
    real y;
    real rot_x;
    real rot_y;
    real mag;
    real ang;
    int  sent;
  } ref_t;

  ref_t expected  [$];
  int   errors;
  int   cycles;
  int   checked;
  real  worst_rot;
  real  worst_mag;
  real  worst_ang;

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

  task automatic send(int xi, int yi, int ai);
    ref_t r;
    real  theta;
    x       = W'(xi);
    y       = W'(yi);
    angle   = 16'(ai);
    valid   = 1'b1;
    theta   = real'($signed(16'(ai))) * PI / 32768.0;
    r.x     = real'(xi);
    r.y     = real'(yi);
    r.rot_x = clip(r.x * $cos(theta) - r.y * $sin(theta));
    r.rot_y = clip(r.x * $sin(theta) + r.y * $cos(theta));
    r.mag   = $sqrt(r.x * r.x + r.y * r.y);
    r.ang   = $atan2(r.y, r.x) * 32768.0 / PI;
    r.sent  = cycles;
    expected.push_back(r);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (rot_valid !== vec_valid) begin
        errors++;
        $display("rotation and vectoring valid differ");
      end
      if (rot_valid) begin
        ref_t r;
        real  radius;
        real  e_rot;
        real  e_mag;
        real  e_ang;
        real  bound;
        if (expected.size() == 0) begin
          errors++;
          $display("output without input");
        end else begin
          r = expected.pop_front();
          if (cycles - r.sent != LATENCY) begin
            errors++;
            $display("latency %0d, expected %0d", cycles - r.sent, LATENCY);
          end
          radius = r.mag;
          e_rot  = abs_r(real'(rot_x) - r.rot_x);
          if (abs_r(real'(rot_y) - r.rot_y) > e_rot) e_rot = abs_r(real'(rot_y) - r.rot_y);
          e_mag = abs_r(real'(vec_mag) - r.mag);
          e_ang = real'($signed(vec_angle)) - r.ang;
          if (e_ang > 32768.0) e_ang -= 65536.0;
          if (e_ang < -32768.0) e_ang += 65536.0;
          e_ang = abs_r(e_ang);
          if (e_rot > worst_rot) worst_rot = e_rot;
          if (e_mag > worst_mag) worst_mag = e_mag;
          bound = ROT_FLOOR + radius * RESIDUAL;
          if (e_rot > bound) begin
            errors++;
            if (errors < 10)
              $display(
                  "rotate (%0.0f, %0.0f): got (%0d, %0d), ref (%0.2f, %0.2f)",
                  r.x,
                  r.y,
                  rot_x,
                  rot_y,
                  r.rot_x,
                  r.rot_y
              );
          end
          if (e_mag > MAG_FLOOR + radius * RESIDUAL * RESIDUAL) begin
            errors++;
            if (errors < 10)
              $display("magnitude (%0.0f, %0.0f): got %0d, ref %0.2f", r.x, r.y, vec_mag, r.mag);
          end
          // Angle checked where the input resolution allows it
          if (radius >= 64.0) begin
            if (e_ang > worst_ang) worst_ang = e_ang;
            if (e_ang > ANG_FLOOR + (RESIDUAL + 8.0 / radius) * 32768.0 / PI) begin
              errors++;
              if (errors < 10)
                $display(
                    "angle (%0.0f, %0.0f): got %0d, ref %0.2f", r.x, r.y, $signed(vec_angle), r.ang
                );
            end
          end
          checked++;
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    int full;
    errors    = 0;
    cycles    = 0;
    checked   = 0;
    worst_rot = 0.0;
    worst_mag = 0.0;
    worst_ang = 0.0;
    valid     = 1'b0;
    x         = '0;
    y         = '0;
    angle     = '0;
    rst_n     = 1'b0;
    full      = 2 ** (W - 1);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < VECTORS; n++) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > WATCHDOG) begin
        $display("TEST FAILED watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
      end
      case (n % 8)
        // Corners of the input range and the quadrant boundaries
        0:
        send((n & 16) ? full - 1 : -full, (n & 32) ? full - 1 : -full,
             (n / 8) * 16384 + ((n & 64) ? 1 : 0) - ((n & 128) ? 1 : 0));
        1: send(0, 0, $urandom_range(65535));
        2: send($urandom_range(63) - 32, $urandom_range(63) - 32, $urandom_range(65535));
        // Random gaps in valid
        3: valid = 1'b0;
        default:
        send($urandom_range(2 * full - 1) - full, $urandom_range(2 * full - 1) - full,
             $urandom_range(65535));
      endcase
    end
    @(posedge clk);
    #1;
    cycles++;
    valid = 1'b0;
    repeat (LATENCY + 2) begin
      @(posedge clk);
      #1;
      cycles++;
    end

    $display("checked %0d vectors, worst errors: rotate %0.2f, magnitude %0.2f, angle %0.2f LSB",
             checked, worst_rot, worst_mag, worst_ang);
    if (expected.size() != 0) begin
      errors++;
      $display("%0d inputs without output", expected.size());
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
