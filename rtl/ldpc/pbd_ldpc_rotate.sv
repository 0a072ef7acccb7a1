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
  // lane l - b, which is the wrapped lane l + a - Zc. The lanes below b are
  // picked by a mask of whole lanes, so the select is one wide AND-OR.
  logic [LANES-1:0][W-1:0] down;
  logic [LANES-1:0][W-1:0] up;
  logic [LANES-1:0][W-1:0] low;

  assign down   = data_i >> (rot_i.a * W);
  assign up     = data_i << (rot_i.b[SHIFT_W-1:0] * W);
  assign low    = ~({(LANES * W) {1'b1}} << (rot_i.b * W));
  assign data_o = (down & low) | (up & ~low);

endmodule
