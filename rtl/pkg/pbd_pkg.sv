// ============================================================================
// pbd_pkg.sv : shared types, widths and constants
// ============================================================================

package pbd_pkg;

  // ==========================================================================
  // Sample format and buffer
  // ==========================================================================

  localparam int unsigned CNT_W         = 48;
  localparam int unsigned SAMPLE_W      = 12;
  localparam int unsigned SPS           = 2;
  localparam int unsigned SBUF_DEPTH    = 16384;
  localparam int unsigned SBUF_ADDR_W   = 14;
  localparam int unsigned SBUF_BANK_W   = 13;
  localparam int unsigned LATE_MARGIN   = 2048;
  localparam int unsigned SEARCH_HALF   = 16;
  localparam int unsigned SEARCH_HYP    = 33;
  localparam int unsigned RD_LEN_W      = 14;
  localparam int unsigned CHUNK_LEN     = 64;

  typedef logic [CNT_W-1:0] pbd_cnt_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } pbd_sample_t;

  // ==========================================================================
  // Matched filter
  // ==========================================================================

  localparam int unsigned MF_TAPS       = 33;
  localparam int unsigned MF_HALF       = 16;
  localparam int unsigned MF_UNIQUE     = 17;
  localparam int unsigned MF_SETS       = 4;
  localparam int unsigned MF_COEF_W     = 16;
  localparam int unsigned FSAMP_W       = 14;

  typedef logic signed [MF_COEF_W-1:0] pbd_coef_t;
  typedef pbd_coef_t [MF_UNIQUE-1:0] pbd_coef_set_t;

  typedef struct packed {
    logic signed [FSAMP_W-1:0] q;
    logic signed [FSAMP_W-1:0] i;
  } pbd_fsample_t;

  // ==========================================================================
  // Shared arithmetic
  // ==========================================================================

  // Cycles from a multiplier's operand select to its product, with the
  // operands and the product each registered
  localparam int unsigned MUL_LATENCY   = 2;

  // ==========================================================================
  // Burst format
  // ==========================================================================

  localparam int unsigned NSYM_W        = 13;
  localparam int unsigned MIN_SYMBOLS   = 64;
  localparam int unsigned MAX_SYMBOLS   = 4096;
  localparam int unsigned MAX_PREAMBLE  = 128;
  localparam int unsigned UW_LEN        = 16;
  localparam int unsigned PILOT_PERIOD  = 64;
  localparam int unsigned PILOT_FIRST   = 60;
  localparam int unsigned PILOT_LEN     = 4;
  localparam int unsigned SEGMENT_LEN   = 8;
  localparam int unsigned SYM_W         = 16;
  localparam int unsigned PHASE_W       = 16;

  localparam logic [8:0] PRBS_SEED_PREAMBLE = 9'h1FF;
  localparam logic [8:0] PRBS_SEED_UW       = 9'h0A5;
  localparam logic [8:0] PRBS_SEED_PILOT    = 9'h1C3;

  typedef enum logic [1:0] {
    MOD_PI2BPSK = 2'd0,
    MOD_QPSK    = 2'd1,
    MOD_8PSK    = 2'd2,
    MOD_16APSK  = 2'd3
  } pbd_mod_e;

  typedef enum logic [1:0] {
    PRE_32  = 2'd0,
    PRE_64  = 2'd1,
    PRE_96  = 2'd2,
    PRE_128 = 2'd3
  } pbd_pre_e;

  typedef struct packed {
    logic signed [SYM_W-1:0] q;
    logic signed [SYM_W-1:0] i;
  } pbd_symbol_t;

  // SECDED check bits for a data width: Hamming plus overall parity
  function automatic int unsigned secded_check_bits(input int unsigned data_width);
    int unsigned parity_bits;
    parity_bits = 1;
    while ((1 << parity_bits) < data_width + parity_bits + 1) begin
      parity_bits++;
    end
    return parity_bits + 1;
  endfunction

  // PRBS9 (x^9 + x^5 + 1) bit stream, first output bit in bit 0
  function automatic logic [255:0] prbs9_bits(input logic [8:0] seed, input int unsigned count);
    logic [8:0]   state;
    logic         bit_out;
    logic [255:0] bits;
    state = seed;
    bits  = '0;
    for (int unsigned n = 0; n < 256; n++) begin
      bit_out = state[8] ^ state[4];
      if (n < count) begin
        bits[n] = bit_out;
      end
      state = {state[7:0], bit_out};
    end
    return bits;
  endfunction

  // Known-symbol bit pairs: symbol k uses bits 2k (I) and 2k+1 (Q), 1 means -1
  localparam logic [255:0] PREAMBLE_BITS = prbs9_bits(PRBS_SEED_PREAMBLE, 256);
  localparam logic [31:0]  UW_BITS       = 32'(prbs9_bits(PRBS_SEED_UW, 32));
  localparam logic [7:0]   PILOT_BITS    = 8'(prbs9_bits(PRBS_SEED_PILOT, 8));

  // ==========================================================================
  // Code parameters
  // ==========================================================================

  // PBD_LANES reduces the decoder for its layout only. The largest lifting
  // size follows, because a lifting size never exceeds the lane count.
`ifdef PBD_LANES
  localparam int unsigned LANES         = `PBD_LANES;
`else
  localparam int unsigned LANES         = 128;
`endif
  localparam int unsigned ZC_MAX        = LANES;
  localparam int unsigned ZC_W          = 8;
  localparam int unsigned LLR_W         = 6;
  localparam int unsigned APP_W         = 8;
  localparam int unsigned CHK_W         = 7;
  localparam int unsigned CHK_MAX       = 47;
  // Base graph 1 runs only above rate 0.67 and so at most 21 layers, which
  // reach column 42. The LLR buffers hold the columns of BG2 only.
  localparam int unsigned LLR_ROWS      = 52;
  localparam int unsigned ROW_W         = 6;
  localparam int unsigned BG1_COLS      = 68;
  localparam int unsigned BG2_COLS      = 52;
  localparam int unsigned BG1_ROWS      = 46;
  localparam int unsigned BG2_ROWS      = 42;
  localparam int unsigned BG1_SYS_COLS  = 22;
  localparam int unsigned BG2_SYS_COLS  = 10;
  localparam int unsigned CORE_LAYERS   = 4;
  localparam int unsigned MAX_LAYERS    = 46;
  localparam int unsigned LAYER_W       = 6;
  localparam int unsigned MAX_ITER      = 32;
  localparam int unsigned ITER_W        = 6;
  localparam int unsigned A_W           = 14;
  localparam int unsigned K_W           = 12;
  localparam int unsigned NCB_W         = 14;
  localparam int unsigned E_W           = 15;
  localparam int unsigned CRC_W         = 24;
  localparam logic [CRC_W-1:0] CRC24A_POLY = 24'h864CFB;
  localparam int unsigned MAX_KPRIME    = 2816;
  localparam int unsigned CB_W          = 4;
  localparam int unsigned MAX_CB        = 9;
  localparam int unsigned KCB_BG1       = 2816;
  localparam int unsigned KCB_BG2       = 1280;
  localparam int unsigned PAY_WORD_W    = 64;
  localparam int unsigned PAY_SLOT_BYTES = 512;
  localparam int unsigned LLR_RD_LAT    = 2;
  localparam int unsigned LLR_WORDS     = LANES * APP_W / 64;

  typedef logic [LANES-1:0][APP_W-1:0] pbd_llr_row_t;

  typedef struct packed {
    logic              bg2;
    logic [2:0]        ils;
    logic [ZC_W-1:0]   zc;
    logic [4:0]        kb;
    logic [K_W-1:0]    kprime;
    logic [K_W-1:0]    k;
    logic [K_W-1:0]    filler;
    logic [NCB_W-1:0]  ncb;
    logic [E_W-1:0]    e;
    logic [NSYM_W-1:0] data_syms;
    logic [2:0]        qm;
    logic [LAYER_W-1:0] layers;
    logic [CB_W-1:0]    cb_last;
    logic [3:0]         known;
    logic [CB_W-1:0]    e_split;
  } pbd_code_t;

  // ==========================================================================
  // Descriptor (128 bits, word 0 in bits 63:0)
  // ==========================================================================

  typedef struct packed {
    logic              parity;
    logic [14:0]       user_tag;
    logic [15:0]       superframe;
    logic [9:0]        rsvd1;
    logic [A_W-1:0]    a_bits;
    logic [1:0]        rv;
    logic              contention;
    logic              pilots;
    pbd_pre_e          pre;
    pbd_mod_e          modulation;
    logic [2:0]        rsvd0;
    logic [NSYM_W-1:0] nsym;
    pbd_cnt_t          start;
  } pbd_desc_t;

  // ==========================================================================
  // Status and outcome
  // ==========================================================================

  typedef enum logic [3:0] {
    RSN_NONE         = 4'd0,
    RSN_PARITY       = 4'd1,
    RSN_FETCH        = 4'd2,
    RSN_UNSUPPORTED  = 4'd3,
    RSN_LATE         = 4'd4,
    RSN_OVERLAP      = 4'd5,
    RSN_GAP          = 4'd6,
    RSN_OVERFLOW     = 4'd7,
    RSN_FLUSH        = 4'd8,
    RSN_NOT_DETECTED = 4'd9
  } pbd_reason_e;

  typedef enum logic [2:0] {
    OUT_GOOD         = 3'd0,
    OUT_BAD          = 3'd1,
    OUT_NOT_DETECTED = 3'd2,
    OUT_REJECTED     = 3'd3,
    OUT_DROPPED      = 3'd4,
    OUT_FLUSHED      = 3'd5
  } pbd_outcome_e;

  typedef enum logic [1:0] {
    DET_EMPTY     = 2'd0,
    DET_SINGLE    = 2'd1,
    DET_COLLISION = 2'd2
  } pbd_decision_e;

  // ==========================================================================
  // Per-stage results carried on the context
  // ==========================================================================

  typedef struct packed {
    pbd_decision_e      decision;
    logic signed [5:0]  timing;
    logic [15:0]        peak;
    logic [15:0]        second;
    logic signed [15:0] freq;
  } pbd_det_res_t;

  typedef struct packed {
    logic signed [15:0] timing;
    logic signed [15:0] drift;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
  } pbd_est_res_t;

  typedef struct packed {
    logic [15:0] amp;
    logic [15:0] nvar;
  } pbd_trk_res_t;

  typedef struct packed {
    logic               esn0_valid;
    logic signed [15:0] esn0;
    logic [4:0]         uw_errors;
    logic               uw_ok;
  } pbd_fin_res_t;

  typedef struct packed {
    logic              done;
    logic              syndrome_ok;
    logic              crc_ok;
    logic [ITER_W-1:0] iterations;
  } pbd_dec_res_t;

  // ==========================================================================
  // Slot context
  // ==========================================================================

  localparam int unsigned SEQ_W = 8;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             epoch;
    pbd_desc_t        desc;
    pbd_code_t        code;
    pbd_reason_e      reason;
    logic             ecc_corrected;
    logic             ecc_uncorrectable;
    pbd_det_res_t     det;
    pbd_est_res_t     est;
    pbd_trk_res_t     trk;
    pbd_fin_res_t     fin;
    pbd_dec_res_t     dec;
    logic             llr_zero;
    logic             buf_valid;
    logic             buf_idx;
  } pbd_ctx_t;

  // End-of-slot results on the last beat of a link
  typedef struct packed {
    logic         drop;
    pbd_reason_e  reason;
    logic         ecc_corrected;
    logic         ecc_uncorrectable;
    pbd_fin_res_t fin;
  } pbd_end_t;

  // ==========================================================================
  // Link beats
  // ==========================================================================

  typedef struct packed {
    pbd_symbol_t        symbol;
    logic [NSYM_W-1:0]  index;
    logic               last;
    pbd_end_t           fin;
  } pbd_sym_beat_t;

  typedef struct packed {
    logic [3:0][LLR_W-1:0] llr;
    logic [2:0]            count;
    logic                  last;
    pbd_end_t              fin;
  } pbd_llr_beat_t;

  typedef struct packed {
    logic [PAY_WORD_W-1:0] data;
    logic                  last;
  } pbd_pay_beat_t;

  typedef struct packed {
    pbd_ctx_t        ctx;
    logic            buf_idx;
    logic [CB_W-1:0] block;
    logic            slot_end;
    logic            flushed;
  } pbd_dec_job_t;

  // ==========================================================================
  // Sample read requests
  // ==========================================================================

  localparam int unsigned REQ_DETECT = 0;
  localparam int unsigned REQ_ESTIM  = 1;

  typedef struct packed {
    logic       epoch;
    logic [3:0] slot;
    logic       pass;
    logic [1:0] req;
  } pbd_rtag_t;

  typedef struct packed {
    pbd_rtag_t           tag;
    pbd_cnt_t            start;
    logic [RD_LEN_W-1:0] len;
  } pbd_rd_req_t;

  typedef struct packed {
    logic      requester;
    pbd_rtag_t tag;
    pbd_cnt_t  cnt;
    pbd_sample_t sample;
    logic      gap;
    logic      first;
    logic      last;
    logic      cancel;
    logic      ecc_corrected;
    logic      ecc_uncorrectable;
  } pbd_raw_beat_t;

  typedef struct packed {
    pbd_rtag_t    tag;
    pbd_cnt_t     cnt;
    pbd_fsample_t sample;
    logic         gap;
    logic         last;
    logic         cancel;
    logic         ecc_corrected;
    logic         ecc_uncorrectable;
  } pbd_fs_beat_t;

  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
    pbd_cnt_t         start;
  } pbd_protect_t;

  typedef struct packed {
    logic             valid;
    logic [SEQ_W-1:0] seq;
    pbd_reason_e      reason;
  } pbd_drop_t;

  // ==========================================================================
  // LLR store ports
  // ==========================================================================

  typedef struct packed {
    logic             valid;
    logic             buf_idx;
    logic [ROW_W-1:0] row;
  } pbd_llr_rd_t;

  typedef struct packed {
    logic             valid;
    logic             buf_idx;
    logic [ROW_W-1:0] row;
    pbd_llr_row_t     data;
  } pbd_llr_wr_t;

  typedef struct packed {
    logic         valid;
    pbd_llr_row_t data;
    logic         ecc_corrected;
    logic         ecc_uncorrectable;
  } pbd_llr_rsp_t;

  // The decoder's response also marks the code words that read as zero
  typedef struct packed {
    logic                 valid;
    pbd_llr_row_t         data;
    logic                 ecc_corrected;
    logic                 ecc_uncorrectable;
    logic [LLR_WORDS-1:0] erased;
  } pbd_llr_dec_rsp_t;

  typedef struct packed {
    logic valid;
    logic buf_idx;
  } pbd_release_t;

  // ==========================================================================
  // AXI
  // ==========================================================================

  localparam int unsigned AXI_ADDR_W   = 40;
  localparam int unsigned AXI_DATA_W   = 64;
  localparam int unsigned AXI_STRB_W   = 8;
  localparam int unsigned AXI_ID_W     = 4;
  localparam int unsigned AXI_MAX_BEATS = 16;
  localparam logic [AXI_ID_W-1:0] AXI_ID_PLAN = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_OUT  = 4'd1;
  localparam int unsigned AXIL_ADDR_W  = 12;
  localparam int unsigned AXIL_DATA_W  = 32;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } pbd_axi_resp_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } pbd_axi_a_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    pbd_axi_resp_e         resp;
    logic                  last;
  } pbd_axi_r_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } pbd_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    pbd_axi_resp_e       resp;
  } pbd_axi_b_t;

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  localparam logic [AXIL_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION       = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL          = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS        = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_CNT_LO = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_SAMPLE_CNT_HI = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_SUPERFRAME    = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE_LO  = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_BASE_HI  = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_SIZE     = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_PROD     = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_CONS     = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_RPT_BASE_LO   = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_RPT_BASE_HI   = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAY_BASE_LO   = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAY_BASE_HI   = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_SIZE     = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_RPT_PROD      = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_RPT_CONS      = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_PAY_SLOT      = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE    = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS    = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_COALESCE  = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_WDOG_BASE     = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_MF_SEL     = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_DET_THR    = 12'h104;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_COLL_RATIO = 12'h114;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_UW_THR     = 12'h118;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_LOOP_GAIN  = 12'h11C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_APSK_RADII = 12'h120;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_LLR_SCALE  = 12'h124;
  localparam logic [AXIL_ADDR_W-1:0] REG_SH_DEC_CTRL   = 12'h128;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT        = 12'h140;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_BASE      = 12'h200;
  localparam logic [AXIL_ADDR_W-1:0] REG_MF_COEF_BASE  = 12'h400;
  // 17 taps per set need more than 64 bytes, so each set takes 128
  localparam int unsigned            REG_MF_COEF_STRIDE = 128;

  localparam logic [31:0] PBD_ID_VALUE      = 32'h5042_444D;
  localparam logic [31:0] PBD_VERSION_VALUE = 32'h0001_0000;

  // Interrupt status bits
  localparam int unsigned IRQ_REPORT   = 0;
  localparam int unsigned IRQ_ERROR    = 1;
  localparam int unsigned IRQ_WATCHDOG = 2;
  localparam int unsigned IRQ_FLUSH    = 3;
  localparam int unsigned IRQ_DROP     = 4;
  localparam int unsigned IRQ_W        = 5;

  // ==========================================================================
  // Configuration from pbd_ctrl
  // ==========================================================================

  typedef struct packed {
    logic [1:0]       mf_sel;
    logic [3:0][15:0] det_thr;
    logic [15:0]      coll_ratio;
    logic [4:0]       uw_thr;
    logic [15:0]      loop_ki;
    logic [15:0]      loop_kp;
    logic [15:0]      apsk_r2;
    logic [15:0]      apsk_r1;
    logic [15:0]      llr_scale;
    logic [ITER_W-1:0] max_iter;
    logic             early_stop;
  } pbd_shadow_t;

  typedef enum logic [2:0] {
    STG_DETECT = 3'd0,
    STG_ESTIM  = 3'd1,
    STG_TRACK  = 3'd2,
    STG_DEMAP  = 3'd3,
    STG_RREC   = 3'd4,
    STG_LDPC   = 3'd5,
    STG_OUT    = 3'd6
  } pbd_stage_e;

  localparam int unsigned STAGES = 7;

  typedef struct packed {
    logic                          enable;
    logic [AXI_ADDR_W-1:0]         desc_base;
    logic [15:0]                   desc_size;
    logic [AXI_ADDR_W-1:0]         rpt_base;
    logic [AXI_ADDR_W-1:0]         pay_base;
    logic [15:0]                   ring_size;
    logic [1:0]                    pay_slot;
    logic [MF_SETS-1:0][MF_UNIQUE-1:0][MF_COEF_W-1:0] mf_coef;
    logic [STAGES-1:0][31:0]       wdog_limit;
    logic [31:0]                   scrub_interval;
  } pbd_static_t;

  typedef struct packed {
    logic start;
    logic active;
  } pbd_flush_t;

  typedef struct packed {
    logic busy;
    logic progress;
  } pbd_stage_stat_t;

  // Statistics counters kept by pbd_out, in register order
  localparam int unsigned CNT_REPORTS      = 0;
  localparam int unsigned CNT_GOOD         = 1;
  localparam int unsigned CNT_BAD          = 2;
  localparam int unsigned CNT_NOT_DETECTED = 3;
  localparam int unsigned CNT_COLLISION    = 4;
  localparam int unsigned CNT_REJECTED     = 5;
  localparam int unsigned CNT_DROPPED      = 6;
  localparam int unsigned CNT_FLUSHED      = 7;
  localparam int unsigned CNT_AXI_ERROR    = 8;
  localparam int unsigned CNT_ECC_FLAGGED  = 9;
  localparam int unsigned OUT_COUNTERS     = 10;

  // Counters kept by pbd_ctrl, following those of pbd_out
  localparam int unsigned CNT_ECC_CORRECTED     = 10;
  localparam int unsigned CNT_ECC_UNCORRECTABLE = 11;
  localparam int unsigned CNT_WATCHDOG          = 12;
  localparam int unsigned CNT_GAP               = 13;
  localparam int unsigned ALL_COUNTERS          = 14;

  typedef logic [OUT_COUNTERS-1:0][31:0] pbd_counters_t;

  typedef struct packed {
    logic valid;
    logic epoch;
  } pbd_epoch_evt_t;

  typedef struct packed {
    logic        valid;
    logic [15:0] superframe;
  } pbd_sf_req_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
  } pbd_ecc_event_t;

  // SECDED RAMs per unit, one event each per cycle
  localparam int unsigned INGEST_ECC_RAMS = 2;
  localparam int unsigned LLR_ECC_RAMS    = 2;
  localparam int unsigned LDPC_ECC_RAMS   = 4;
  localparam int unsigned ECC_RAMS        = INGEST_ECC_RAMS + LLR_ECC_RAMS + LDPC_ECC_RAMS;

  // ==========================================================================
  // Decoder to output stage
  // ==========================================================================

  // Per-block CRC of a segmented burst
  localparam logic [CRC_W-1:0] CRC24B_POLY = 24'h800063;

  // One item per block job, then one per slot end. A block item carries the
  // block's own results in ctx.dec and its ECC flags in ctx, and is followed
  // by ceil(K' / 64) payload beats only if it was decoded.
  typedef struct packed {
    pbd_ctx_t        ctx;
    logic [CB_W-1:0] block;
    logic            slot_end;
    logic            decoded;
  } pbd_dec_item_t;

  // ==========================================================================
  // Report (256 bits, word 0 in bits 63:0)
  // ==========================================================================

  typedef struct packed {
    // word 3
    logic [7:0]         rsvd3;
    logic [CB_W-1:0]    cb_last;
    logic [CB_W-1:0]    cb_failed;
    logic [15:0]        second;
    logic [15:0]        peak;
    logic [15:0]        ring_index;
    // word 2
    logic signed [15:0] phase;
    logic signed [15:0] freq;
    logic signed [15:0] timing;
    logic signed [15:0] esn0;
    // word 1
    logic signed [9:0]  drift;
    logic [ZC_W-1:0]    zc;
    logic               bg2;
    pbd_mod_e           modulation;
    logic [ITER_W-1:0]  iterations;
    logic [4:0]         uw_errors;
    logic               axi_error;
    logic               ecc_uncorrectable;
    logic               ecc_corrected;
    logic               uw_ok;
    logic               collision;
    logic               esn0_valid;
    logic               syndrome_ok;
    logic               crc_ok;
    logic               payload_good;
    pbd_reason_e        reason;
    pbd_outcome_e       outcome;
    logic [15:0]        superframe;
    // word 0
    logic               epoch;
    logic [14:0]        user_tag;
    pbd_cnt_t           start;
  } pbd_report_t;

endpackage
