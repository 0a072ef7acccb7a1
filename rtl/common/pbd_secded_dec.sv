// ============================================================================
// pbd_secded_dec.sv : Hamming plus overall parity checker
// ============================================================================

module pbd_secded_dec
  import pbd_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = DATA_W + secded_check_bits(DATA_W)
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  localparam int unsigned PAR_W = secded_check_bits(DATA_W) - 1;

  typedef logic [DATA_W-1:0][PAR_W-1:0] pos_t;

  // Same position assignment as pbd_secded_enc
  function automatic pos_t data_positions();
    pos_t        positions;
    int unsigned position;
    position = 2;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[j] = PAR_W'(position);
    end
    return positions;
  endfunction

  localparam pos_t POSITIONS = data_positions();
  localparam logic [PAR_W-1:0] LAST_POS = POSITIONS[DATA_W-1];

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  logic [PAR_W-1:0] syndrome;
  logic             parity_error;
  logic             position_valid;

  always_comb begin
    syndrome = code_i[DATA_W+:PAR_W];
    for (int unsigned j = 0; j < DATA_W; j++) begin
      syndrome ^= POSITIONS[j] & {PAR_W{code_i[j]}};
    end
  end

  assign parity_error   = ^code_i;
  assign position_valid = (syndrome <= LAST_POS);

  // ==========================================================================
  // Correction
  // ==========================================================================

  // An odd error count whose syndrome names no position is at least three
  // flips, so it is reported as uncorrectable rather than miscorrected.
  always_comb begin
    for (int unsigned j = 0; j < DATA_W; j++) begin
      data_o[j] = code_i[j] ^ (parity_error && (syndrome == POSITIONS[j]));
    end
  end

  assign corrected_o = parity_error && position_valid;
  assign uncorrectable_o = (!parity_error && (syndrome != '0)) || (parity_error && !position_valid);

endmodule
