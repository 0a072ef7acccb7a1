// ============================================================================
// tb_secded.sv : SECDED single and double errors at every position
// ============================================================================

module tb_secded_width #(
    parameter int unsigned DATA_W = 25
) (
    output int   errors,
    output int   checks,
    output logic done
);

  import pbd_pkg::*;

  localparam int unsigned CODE_W = DATA_W + secded_check_bits(DATA_W);

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              corrected;
  logic              uncorrectable;

  pbd_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  pbd_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i         (received),
      .data_o         (decoded),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  task automatic check(input string what, input logic exp_corr, input logic exp_unc);
    #1;
    checks++;
    if (corrected !== exp_corr || uncorrectable !== exp_unc || (!exp_unc && decoded !== data)) begin
      errors++;
      if (errors < 10) begin
        $display("W=%0d %s: data %h code %h rx %h -> %h corr %b unc %b", DATA_W, what, data, code,
                 received, decoded, corrected, uncorrectable);
      end
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    done   = 1'b0;
    for (int trial = 0; trial < 6; trial++) begin
      case (trial)
        0: data = '0;
        1: data = '1;
        default: for (int b = 0; b < DATA_W; b++) data[b] = 1'($urandom);
      endcase
      #1;
      if (trial == 0 && code !== '0) begin
        errors++;
        $display("W=%0d: zero data must encode to an all-zero code word", DATA_W);
      end
      received = code;
      check("clean", 1'b0, 1'b0);
      for (int a = 0; a < CODE_W; a++) begin
        received = code;
        received[a] ^= 1'b1;
        check($sformatf("single %0d", a), 1'b1, 1'b0);
        for (int b = a + 1; b < CODE_W; b++) begin
          received = code;
          received[a] ^= 1'b1;
          received[b] ^= 1'b1;
          check($sformatf("double %0d %0d", a, b), 1'b0, 1'b1);
        end
      end
    end
    done = 1'b1;
  end

endmodule

module tb_secded;

  localparam int unsigned WATCHDOG = 1_000_000;

  int   errors[3];
  int   checks[3];
  logic done  [3];

  tb_secded_width #(
      .DATA_W(8)
  ) u_w8 (
      .errors(errors[0]),
      .checks(checks[0]),
      .done  (done[0])
  );

  tb_secded_width #(
      .DATA_W(25)
  ) u_w25 (
      .errors(errors[1]),
      .checks(checks[1]),
      .done  (done[1])
  );

  tb_secded_width #(
      .DATA_W(64)
  ) u_w64 (
      .errors(errors[2]),
      .checks(checks[2]),
      .done  (done[2])
  );

  initial begin
    fork
      wait (done[0] === 1'b1 && done[1] === 1'b1 && done[2] === 1'b1);
      begin
        #WATCHDOG;
        $display("TEST FAILED watchdog after %0d steps", WATCHDOG);
        $fatal(1);
      end
    join_any
    $display("checks: W=8 %0d, W=25 %0d, W=64 %0d", checks[0], checks[1], checks[2]);
    if (errors[0] + errors[1] + errors[2] == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors[0] + errors[1] + errors[2]);
      $fatal(1);
    end
    $finish;
  end

endmodule
