// ============================================================================
// pbd_ldpc_rotate.sv : cyclic lane rotation within the lifting size
// ============================================================================

module pbd_ldpc_rotate
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int unsigned W = APP_W
) (
    input  logic          [LANES-1:0][W-1:0] data_i,
    input  pbd_ldpc_rot_t                    rot_i,
    output logic          [LANES-1:0][W-1:0] data_o
);

  // Lane l takes lane l + a while that stays below a + b (= Zc), otherwise
  // lane l - b, which is the wrapped lane l + a - Zc
  logic [LANES-1:0][W-1:0] down;
  logic [LANES-1:0][W-1:0] up;

  assign down = data_i >> (rot_i.a * W);
  assign up   = data_i << (rot_i.b[SHIFT_W-1:0] * W);

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      data_o[lane] = (ZC_W'(lane) < rot_i.b) ? down[lane] : up[lane];
    end
  end

endmodule
