// ============================================================================
// pbd_track_pkg.sv : tracking constants and lookup tables
// ============================================================================

package pbd_track_pkg;

  import pbd_pkg::*;

  // ==========================================================================
  // Symbol kinds behind the preamble
  // ==========================================================================

  typedef enum logic [1:0] {
    KIND_DATA  = 2'd0,
    KIND_PILOT = 2'd1,
    KIND_UW    = 2'd2
  } pbd_trk_kind_e;

  localparam int unsigned SEG_W = 7;
  localparam int unsigned CENTRE_W = NSYM_W + 1;
  localparam int unsigned SLOPE_W = 32;
  localparam int unsigned LOOP_W = 32;
  localparam int unsigned LOG_W = 16;
  localparam int unsigned LOG_FRAC = 10;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SHIFT_W = 5;

  // Unit-energy points on sym_o sit at this magnitude (ctx.trk.amp)
  localparam int unsigned OUT_AMP_LOG2 = 12;
  localparam logic [15:0] OUT_AMP = 16'(1 << OUT_AMP_LOG2);

  // Decision reference magnitude, 2^27 / (pi * OUT_AMP) so that the phase
  // error product shifted by OUT_AMP_LOG2 comes out in phase units (pi = 2^15)
  localparam logic signed [15:0] REF_MAG = 16'sd10430;
  localparam logic signed [15:0] REF_DIAG = 16'sd7375;
  localparam logic signed [15:0] REF_C15 = 16'sd10075;
  localparam logic signed [15:0] REF_S15 = 16'sd2699;

  // Sector boundaries in Q0.16
  localparam logic [15:0] TAN_22P5 = 16'd27146;
  localparam logic [15:0] TAN_30 = 16'd37837;

  // Error symbols folded into the loop state after this many later symbols
  localparam int unsigned LOOP_LAG = 3;

  // ==========================================================================
  // Sine and cosine tables, first octant, Q1.14
  // ==========================================================================

  // A quarter wave holds 1 << TRIG_IDX_W steps. Both tables cover the first
  // octant, and the octant point itself (cos = sin) is a constant.
  localparam int unsigned TRIG_IDX_W = 8;
  localparam int unsigned OCT_IDX_W = TRIG_IDX_W - 1;
  localparam int unsigned OCT_SIZE = 1 << OCT_IDX_W;
  localparam logic signed [15:0] TRIG_OCTANT = 16'sd11585;

  typedef logic signed [15:0] trig_table_t[OCT_SIZE];

  // The sine is taken as the cosine of the complement so that every entry
  // rounds exactly as in a quarter-wave cosine table.
  function automatic trig_table_t build_trig_table(input bit sine);
    trig_table_t table_value;
    for (int unsigned i = 0; i < OCT_SIZE; i++) begin
      int unsigned step;
      step = sine ? (1 << TRIG_IDX_W) - i : i;
      table_value[i] = 16'(int'($cos(3.141592653589793 * real'(step) / 512.0) * 16384.0));
    end
    return table_value;
  endfunction

  localparam trig_table_t COS_TABLE = build_trig_table(1'b0);
  localparam trig_table_t SIN_TABLE = build_trig_table(1'b1);

  // ==========================================================================
  // Logarithm and power of two, mantissa tables
  // ==========================================================================

  localparam int unsigned MANT_IDX_W = 7;
  localparam int unsigned MANT_SIZE = 1 << MANT_IDX_W;

  typedef logic [15:0] mant_table_t[MANT_SIZE];

  // Fraction of log2(1.m) in Q0.10 at the bin centre
  function automatic mant_table_t build_log_table();
    mant_table_t table_value;
    for (int unsigned i = 0; i < MANT_SIZE; i++) begin
      table_value[i] = 16
          '(int'($ln(1.0 + (real'(i) + 0.5) / real'(MANT_SIZE)) / $ln(2.0) * real'(1 << LOG_FRAC)));
    end
    return table_value;
  endfunction

  // 2^f in Q1.15 at the bin centre, f in [0, 1)
  function automatic mant_table_t build_exp_table();
    mant_table_t table_value;
    for (int unsigned i = 0; i < MANT_SIZE; i++) begin
      table_value[i] = 16'(int'($pow(2.0, (real'(i) + 0.5) / real'(MANT_SIZE)) * 32768.0));
    end
    return table_value;
  endfunction

  localparam mant_table_t LOG_TABLE = build_log_table();
  localparam mant_table_t EXP_TABLE = build_exp_table();

  // ==========================================================================
  // Reciprocal of anchor distances in half symbols, Q0.16
  // ==========================================================================

  localparam int unsigned DIST_W = 8;
  localparam int unsigned DIST_SIZE = 1 << DIST_W;

  // Entry 1 would need a 17th bit, so the anchor unit substitutes 1.0 there
  typedef logic [15:0] recip_table_t[DIST_SIZE];

  function automatic recip_table_t build_recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    table_value[1] = '0;
    for (int unsigned i = 2; i < DIST_SIZE; i++) begin
      table_value[i] = 16'((65536 + i / 2) / i);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP_TABLE = build_recip_table();

endpackage
