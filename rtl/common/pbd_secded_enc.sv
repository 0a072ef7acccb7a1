// ============================================================================
// pbd_secded_enc.sv : Hamming plus overall parity encoder
// ============================================================================

module pbd_secded_enc
  import pbd_pkg::*;
#(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = DATA_W + secded_check_bits(DATA_W)
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  // Code word: {overall parity, Hamming bits, data}. Data bit j sits at the
  // j-th Hamming position that is not a power of two, counting from 3.
  localparam int unsigned PAR_W = secded_check_bits(DATA_W) - 1;

  typedef logic [PAR_W-1:0][DATA_W-1:0] mask_t;

  function automatic mask_t parity_masks();
    mask_t       masks;
    int unsigned position;
    masks    = '0;
    position = 2;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      for (int unsigned p = 0; p < PAR_W; p++) begin
        masks[p][j] = position[p];
      end
    end
    return masks;
  endfunction

  localparam mask_t MASKS = parity_masks();

  logic [PAR_W-1:0] hamming;

  always_comb begin
    for (int unsigned p = 0; p < PAR_W; p++) begin
      hamming[p] = ^(data_i & MASKS[p]);
    end
  end

  assign code_o = {^{hamming, data_i}, hamming, data_i};

endmodule
