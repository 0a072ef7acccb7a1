// ============================================================================
// pbd_ldpc_pkg.sv : decoder-local widths and types
// ============================================================================

package pbd_ldpc_pkg;

  import pbd_pkg::*;

  // ==========================================================================
  // Graph and memory sizes
  // ==========================================================================

  localparam int unsigned EDGE_MAX = 197;
  localparam int unsigned EDGE_W = 8;
  // One LLR row per column. The decoded BG1 layers end at column 42.
  localparam int unsigned COLS = LLR_ROWS;
  localparam int unsigned COL_W = ROW_W;
  localparam int unsigned SHIFT_RAW_W = 9;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned LAYER_CNT_W = 6;
  localparam int unsigned LAYER_RAM_MAX = 42;
  localparam int unsigned BG1_LAYER_MAX = 21;
  localparam int unsigned BG2_LAYER_MAX = 42;
  localparam int unsigned POS_W = 5;
  localparam int unsigned MAG_W = CHK_W - 1;
  // Check magnitudes saturate well below the APP limit, so that a saturated
  // APP value keeps saturated check messages after normalization
  // (0.75 x (127 - 47) = 60). With the full 63 a decode that runs on after
  // convergence loses its APP values and can fail.
  localparam logic [MAG_W-1:0] MAG_MAX = MAG_W'(CHK_MAX);

  // SECDED word of the message and Q memories. A reduced build below 64
  // lanes takes one lane-count word, so that every memory splits evenly.
  localparam int unsigned ECC_WORD_W = (LANES < 64) ? LANES : 64;

  // Q buffer and record queue depths
  localparam int unsigned QBUF_DEPTH = 32;
  localparam int unsigned QBUF_CNT_W = 6;
  localparam int unsigned REC_DEPTH = 2;

  // Columns with a hard-decision snapshot for early stop. Base graph 1 has
  // 26 core columns and base graph 2 has 14, and every column after them is
  // in one layer only.
  localparam int unsigned SNAP_COLS = 26;

  // Extra cycles between a column write and its next read, a margin for a
  // registered write path in the LLR store
  localparam int unsigned RAW_GAP = 1;

  // Hard-decision staging
  localparam int unsigned PAY_WORDS = MAX_KPRIME / PAY_WORD_W;
  localparam int unsigned PAY_IDX_W = 6;
  localparam int unsigned ROW_CREDIT = 4;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [SHIFT_W-1:0] pbd_ldpc_shift_t;

  // Rotation by a within the first a + b lanes
  typedef struct packed {
    logic [SHIFT_W-1:0] a;
    logic [ZC_W-1:0]    b;
  } pbd_ldpc_rot_t;

  // Compressed check messages of one lane, magnitudes already normalized
  typedef struct packed {
    logic             sign;
    logic [POS_W-1:0] pos;
    logic [MAG_W-1:0] min2;
    logic [MAG_W-1:0] min1;
  } pbd_ldpc_rec_lane_t;

  localparam int unsigned REC_LANE_W = $bits(pbd_ldpc_rec_lane_t);

  typedef pbd_ldpc_rec_lane_t [LANES-1:0] pbd_ldpc_rec_t;

  typedef enum logic [1:0] {
    MODE_DECODE  = 2'd0,
    MODE_CHECK   = 2'd1,
    MODE_COLLECT = 2'd2
  } pbd_ldpc_mode_e;

  // One circulant moving down the read pipeline
  typedef struct packed {
    pbd_ldpc_mode_e         mode;
    logic [EDGE_W-1:0]      edge_addr;
    logic [LAYER_CNT_W-1:0] layer;
    logic [POS_W-1:0]       pos;
    logic [COL_W-1:0]       col;
    logic                   first;
    logic                   last;
    logic                   iter_last;
    logic                   iter_odd;
    logic                   fresh;
  } pbd_ldpc_edge_t;

  // Control part of a Q buffer entry
  typedef struct packed {
    logic [COL_W-1:0] col;
    pbd_ldpc_rot_t    back;
    logic [POS_W-1:0] pos;
    logic             first;
    logic             last;
    logic             iter_last;
  } pbd_ldpc_qctl_t;

  typedef logic [LANES-1:0][APP_W-1:0] pbd_ldpc_app_t;

endpackage
