// ============================================================================
// pbd_estim_pass.sv : on-time timing step over the stored known symbols
// ============================================================================

`include "pbd_assert.svh"

module pbd_estim_pass
  import pbd_pkg::*;
#(
    localparam int unsigned CW       = 16,
    localparam int unsigned TAU_W    = 16,
    localparam int unsigned CORR_W   = 21,
    localparam int unsigned ENERGY_W = 60,
    localparam int unsigned TERM_W   = 21,
    localparam int unsigned BLOCK_W  = 24,
    localparam int unsigned BLOCKS   = MAX_PREAMBLE / SEGMENT_LEN,
    localparam int unsigned ADDR_W   = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // Derotated samples of the read, as pbd_estim_seg collects them
    input logic                     store_valid_i,
    input logic        [ADDR_W-1:0] store_addr_i,
    input logic signed [    CW-1:0] store_x_i,
    input logic signed [    CW-1:0] store_y_i,

    input logic                    start_i,
    input logic                    uw_i,
    input logic        [      1:0] set_i,
    input pbd_pre_e                pre_i,
    input logic signed [TAU_W-1:0] tau_i,

    output logic                                    done_o,
    output logic signed [   TAU_W-1:0]              tau_o,
    // Phase by which C turns when taken at tau_o, for the unique word
    output logic signed [        15:0]              turn_o,
    output logic signed [  CORR_W-1:0]              corr_re_o,
    output logic signed [  CORR_W-1:0]              corr_im_o,
    output logic        [ENERGY_W-1:0]              energy_o,
    // C of the on-time points in 8-symbol blocks, for the postamble gate
    output logic        [  BLOCKS-1:0][BLOCK_W-1:0] block_re_o,
    output logic        [  BLOCKS-1:0][BLOCK_W-1:0] block_im_o,
    output logic        [         4:0]              block_shift_o
);

  localparam int unsigned C_ACC_W = 28;
  localparam int unsigned D_ACC_W = 44;
  localparam int unsigned E_ACC_W = 48;

  // The points and the step are laid out as separate parts of pbd_estim,
  // and the block sums sit beside them
  logic                      step_start;
  logic                      step_done;
  logic                      pass_uw;
  logic        [        1:0] pass_set;
  pbd_pre_e                  pass_pre;
  logic signed [  TAU_W-1:0] pass_tau;
  logic signed [C_ACC_W-1:0] c_re;
  logic signed [C_ACC_W-1:0] c_im;
  logic signed [D_ACC_W-1:0] d_re;
  logic signed [D_ACC_W-1:0] d_im;
  logic        [E_ACC_W-1:0] e_sum;
  logic                      term_valid;
  logic signed [ TERM_W-1:0] term_re;
  logic signed [ TERM_W-1:0] term_im;

  // ==========================================================================
  // Points and sums
  // ==========================================================================

  pbd_estim_points u_points (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .store_valid_i(store_valid_i),
      .store_addr_i (store_addr_i),
      .store_x_i    (store_x_i),
      .store_y_i    (store_y_i),
      .start_i      (start_i),
      .uw_i         (uw_i),
      .set_i        (set_i),
      .pre_i        (pre_i),
      .tau_i        (tau_i),
      .done_o       (done_o),
      .term_valid_o (term_valid),
      .term_re_o    (term_re),
      .term_im_o    (term_im),
      .step_start_o (step_start),
      .step_done_i  (step_done),
      .uw_o         (pass_uw),
      .set_o        (pass_set),
      .pre_o        (pass_pre),
      .tau_o        (pass_tau),
      .c_re_o       (c_re),
      .c_im_o       (c_im),
      .d_re_o       (d_re),
      .d_im_o       (d_im),
      .e_o          (e_sum)
  );

  // ==========================================================================
  // Block sums of the postamble gate
  // ==========================================================================

  pbd_estim_blocks u_blocks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (start_i),
      .term_valid_i(term_valid),
      .term_re_i   (term_re),
      .term_im_i   (term_im),
      .block_re_o  (block_re_o),
      .block_im_o  (block_im_o),
      .shift_o     (block_shift_o)
  );

  // ==========================================================================
  // Timing step
  // ==========================================================================

  pbd_estim_step u_step (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (clear_i),
      .start_i  (step_start),
      .uw_i     (pass_uw),
      .set_i    (pass_set),
      .pre_i    (pass_pre),
      .tau_i    (pass_tau),
      .c_re_i   (c_re),
      .c_im_i   (c_im),
      .d_re_i   (d_re),
      .d_im_i   (d_im),
      .e_i      (e_sum),
      .done_o   (step_done),
      .tau_o    (tau_o),
      .turn_o   (turn_o),
      .corr_re_o(corr_re_o),
      .corr_im_o(corr_im_o),
      .energy_o (energy_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `PBD_ASSERT(done_after_step, done_o |-> $past(step_done))
  `PBD_ASSERT_KNOWN(step_start_known, step_start)

endmodule
