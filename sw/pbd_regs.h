/* ============================================================================
 * pbd_regs.h : Pawcatuck-BDM registers, descriptor and report
 * ============================================================================
 */

#ifndef PBD_REGS_H
#define PBD_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets
 * ============================================================================
 */

#define PBD_REG_ID               0x000u
#define PBD_REG_VERSION          0x004u
#define PBD_REG_CTRL             0x008u
#define PBD_REG_STATUS           0x00Cu
#define PBD_REG_SAMPLE_CNT_LO    0x010u
#define PBD_REG_SAMPLE_CNT_HI    0x014u
#define PBD_REG_SUPERFRAME       0x018u
#define PBD_REG_DESC_BASE_LO     0x020u
#define PBD_REG_DESC_BASE_HI     0x024u
#define PBD_REG_DESC_SIZE        0x028u
#define PBD_REG_DESC_PROD        0x02Cu
#define PBD_REG_DESC_CONS        0x030u
#define PBD_REG_RPT_BASE_LO      0x040u
#define PBD_REG_RPT_BASE_HI      0x044u
#define PBD_REG_PAY_BASE_LO      0x048u
#define PBD_REG_PAY_BASE_HI      0x04Cu
#define PBD_REG_RING_SIZE        0x050u
#define PBD_REG_RPT_PROD         0x054u
#define PBD_REG_RPT_CONS         0x058u
#define PBD_REG_PAY_SLOT         0x05Cu
#define PBD_REG_IRQ_ENABLE       0x060u
#define PBD_REG_IRQ_STATUS       0x064u
#define PBD_REG_IRQ_COALESCE     0x068u
#define PBD_REG_SCRUB_INTERVAL   0x070u
#define PBD_REG_WDOG_LIMIT(s)    (0x080u + 4u * (uint32_t)(s))
#define PBD_REG_SH_MF_SEL        0x100u
#define PBD_REG_SH_DET_THR(p)    (0x104u + 4u * (uint32_t)(p))
#define PBD_REG_SH_COLL_RATIO    0x114u
#define PBD_REG_SH_UW_THR        0x118u
#define PBD_REG_SH_LOOP_GAIN     0x11Cu
#define PBD_REG_SH_APSK_RADII    0x120u
#define PBD_REG_SH_LLR_SCALE     0x124u
#define PBD_REG_SH_DEC_CTRL      0x128u
#define PBD_REG_COMMIT           0x140u
#define PBD_REG_CNT(n)           (0x200u + 4u * (uint32_t)(n))
#define PBD_REG_MF_COEF(s, t)    (0x400u + 0x80u * (uint32_t)(s) + 4u * (uint32_t)(t))

#define PBD_ID_VALUE             0x5042444Du
#define PBD_VERSION_VALUE        0x00010000u

/* ============================================================================
 * Register fields
 * ============================================================================
 */

/* CTRL */
#define PBD_CTRL_ENABLE               (1u << 0)
#define PBD_CTRL_FLUSH                (1u << 1)

/* STATUS */
#define PBD_STATUS_IDLE               (1u << 0)
#define PBD_STATUS_FLUSH_ACTIVE       (1u << 1)
#define PBD_STATUS_INIT_DONE          (1u << 2)
#define PBD_STATUS_PENDING            (1u << 3)
#define PBD_STATUS_EPOCH              (1u << 4)

/* SUPERFRAME */
#define PBD_SUPERFRAME_CURRENT_SHIFT  0u
#define PBD_SUPERFRAME_CURRENT_MASK   0x0000FFFFu
#define PBD_SUPERFRAME_PENDING_SHIFT  16u
#define PBD_SUPERFRAME_PENDING_MASK   0xFFFF0000u

/* Base address high words */
#define PBD_BASE_HI_MASK              0x000000FFu

/* Ring sizes and indices */
#define PBD_INDEX_MASK                0x0000FFFFu
#define PBD_DESC_SIZE_MIN             8u
#define PBD_RING_SIZE_MIN             2u
#define PBD_RING_SIZE_MAX             32768u

/* Base address alignment in bytes, PAY_BASE to the payload slot size */
#define PBD_DESC_BASE_ALIGN           128u
#define PBD_RPT_BASE_ALIGN            32u

/* PAY_SLOT, the reserved value 3 is used as 512 bytes */
#define PBD_PAY_SLOT_MASK             0x00000003u
#define PBD_PAY_SLOT_512              0u
#define PBD_PAY_SLOT_1024             1u
#define PBD_PAY_SLOT_2048             2u

/* IRQ_ENABLE and IRQ_STATUS */
#define PBD_IRQ_REPORT                (1u << 0)
#define PBD_IRQ_ERROR                 (1u << 1)
#define PBD_IRQ_WATCHDOG              (1u << 2)
#define PBD_IRQ_FLUSH_DONE            (1u << 3)
#define PBD_IRQ_DROP                  (1u << 4)
#define PBD_IRQ_ALL                   0x0000001Fu

/* IRQ_COALESCE */
#define PBD_IRQ_COALESCE_COUNT_SHIFT  0u
#define PBD_IRQ_COALESCE_COUNT_MASK   0x0000FFFFu
#define PBD_IRQ_COALESCE_TIME_SHIFT   16u
#define PBD_IRQ_COALESCE_TIME_MASK    0xFFFF0000u
#define PBD_IRQ_COALESCE_TIME_UNIT    256u

/* SH_MF_SEL */
#define PBD_MF_SEL_MASK               0x00000003u

/* SH_DET_THR and SH_COLL_RATIO, unsigned Q0.16 */
#define PBD_Q16_MASK                  0x0000FFFFu

/* SH_UW_THR */
#define PBD_UW_THR_MASK               0x0000001Fu

/* SH_LOOP_GAIN, unsigned Q0.16 each */
#define PBD_LOOP_KP_SHIFT             0u
#define PBD_LOOP_KP_MASK              0x0000FFFFu
#define PBD_LOOP_KI_SHIFT             16u
#define PBD_LOOP_KI_MASK              0xFFFF0000u

/* SH_APSK_RADII, unsigned Q2.14 each */
#define PBD_APSK_R1_SHIFT             0u
#define PBD_APSK_R1_MASK              0x0000FFFFu
#define PBD_APSK_R2_SHIFT             16u
#define PBD_APSK_R2_MASK              0xFFFF0000u
#define PBD_APSK_FRAC_BITS            14u

/* SH_LLR_SCALE, unsigned Q8.8 */
#define PBD_LLR_SCALE_MASK            0x0000FFFFu
#define PBD_LLR_SCALE_ONE             0x00000100u

/* SH_DEC_CTRL */
#define PBD_DEC_CTRL_EARLY_STOP       (1u << 0)
#define PBD_DEC_CTRL_MAX_ITER_SHIFT   8u
#define PBD_DEC_CTRL_MAX_ITER_MASK    0x00003F00u

/* COMMIT */
#define PBD_COMMIT_SUPERFRAME_MASK    0x0000FFFFu

/* Matched-filter coefficients, signed Q1.15, tap 16 is the centre */
#define PBD_MF_SETS                   4u
#define PBD_MF_TAPS_STORED            17u
#define PBD_MF_COEF_MASK              0x0000FFFFu

/* ============================================================================
 * Watchdog stages and counters
 * ============================================================================
 */

enum pbd_stage {
  PBD_STAGE_DETECT = 0,
  PBD_STAGE_ESTIM  = 1,
  PBD_STAGE_TRACK  = 2,
  PBD_STAGE_DEMAP  = 3,
  PBD_STAGE_RREC   = 4,
  PBD_STAGE_LDPC   = 5,
  PBD_STAGE_OUT    = 6,
  PBD_STAGES       = 7
};

enum pbd_counter {
  PBD_CNT_REPORTS           = 0,
  PBD_CNT_GOOD              = 1,
  PBD_CNT_BAD               = 2,
  PBD_CNT_NOT_DETECTED      = 3,
  PBD_CNT_COLLISION         = 4,
  PBD_CNT_REJECTED          = 5,
  PBD_CNT_DROPPED           = 6,
  PBD_CNT_FLUSHED           = 7,
  PBD_CNT_AXI_ERROR         = 8,
  PBD_CNT_ECC_FLAGGED       = 9,
  PBD_CNT_ECC_CORRECTED     = 10,
  PBD_CNT_ECC_UNCORRECTABLE = 11,
  PBD_CNT_WATCHDOG          = 12,
  PBD_CNT_GAP               = 13,
  PBD_COUNTERS              = 14
};

/* ============================================================================
 * Enumerations
 * ============================================================================
 */

enum pbd_modulation {
  PBD_MOD_PI2BPSK = 0,
  PBD_MOD_QPSK    = 1,
  PBD_MOD_8PSK    = 2,
  PBD_MOD_16APSK  = 3
};

/* Preamble length is 32 * (code + 1) symbols */
enum pbd_preamble {
  PBD_PRE_32  = 0,
  PBD_PRE_64  = 1,
  PBD_PRE_96  = 2,
  PBD_PRE_128 = 3
};

enum pbd_outcome {
  PBD_OUT_GOOD         = 0,
  PBD_OUT_BAD          = 1,
  PBD_OUT_NOT_DETECTED = 2,
  PBD_OUT_REJECTED     = 3,
  PBD_OUT_DROPPED      = 4,
  PBD_OUT_FLUSHED      = 5
};

enum pbd_reason {
  PBD_RSN_NONE         = 0,
  PBD_RSN_PARITY       = 1,
  PBD_RSN_FETCH        = 2,
  PBD_RSN_UNSUPPORTED  = 3,
  PBD_RSN_LATE         = 4,
  PBD_RSN_OVERLAP      = 5,
  PBD_RSN_GAP          = 6,
  PBD_RSN_OVERFLOW     = 7,
  PBD_RSN_FLUSH        = 8,
  PBD_RSN_NOT_DETECTED = 9
};

/* ============================================================================
 * Descriptor, 128 bits as two little-endian 64-bit words
 * ============================================================================
 */

#define PBD_DESC_BYTES              16u
#define PBD_DESC_WORDS              2u

/* Each field lies in one word: word index, shift within the word, width */
#define PBD_DESC_START_WORD         0u
#define PBD_DESC_START_SHIFT        0u
#define PBD_DESC_START_WIDTH        48u
#define PBD_DESC_NSYM_WORD          0u
#define PBD_DESC_NSYM_SHIFT         48u
#define PBD_DESC_NSYM_WIDTH         13u
#define PBD_DESC_RSVD0_WORD         0u
#define PBD_DESC_RSVD0_SHIFT        61u
#define PBD_DESC_RSVD0_WIDTH        3u
#define PBD_DESC_MODULATION_WORD    1u
#define PBD_DESC_MODULATION_SHIFT   0u
#define PBD_DESC_MODULATION_WIDTH   2u
#define PBD_DESC_PRE_WORD           1u
#define PBD_DESC_PRE_SHIFT          2u
#define PBD_DESC_PRE_WIDTH          2u
#define PBD_DESC_PILOTS_WORD        1u
#define PBD_DESC_PILOTS_SHIFT       4u
#define PBD_DESC_PILOTS_WIDTH       1u
#define PBD_DESC_CONTENTION_WORD    1u
#define PBD_DESC_CONTENTION_SHIFT   5u
#define PBD_DESC_CONTENTION_WIDTH   1u
#define PBD_DESC_RV_WORD            1u
#define PBD_DESC_RV_SHIFT           6u
#define PBD_DESC_RV_WIDTH           2u
#define PBD_DESC_A_BITS_WORD        1u
#define PBD_DESC_A_BITS_SHIFT       8u
#define PBD_DESC_A_BITS_WIDTH       14u
#define PBD_DESC_RSVD1_WORD         1u
#define PBD_DESC_RSVD1_SHIFT        22u
#define PBD_DESC_RSVD1_WIDTH        10u
#define PBD_DESC_SUPERFRAME_WORD    1u
#define PBD_DESC_SUPERFRAME_SHIFT   32u
#define PBD_DESC_SUPERFRAME_WIDTH   16u
#define PBD_DESC_USER_TAG_WORD      1u
#define PBD_DESC_USER_TAG_SHIFT     48u
#define PBD_DESC_USER_TAG_WIDTH     15u
#define PBD_DESC_PARITY_WORD        1u
#define PBD_DESC_PARITY_SHIFT       63u
#define PBD_DESC_PARITY_WIDTH       1u

/* ============================================================================
 * Report, 256 bits as four little-endian 64-bit words
 * ============================================================================
 */

#define PBD_RPT_BYTES                  32u
#define PBD_RPT_WORDS                  4u

#define PBD_RPT_START_WORD             0u
#define PBD_RPT_START_SHIFT            0u
#define PBD_RPT_START_WIDTH            48u
#define PBD_RPT_USER_TAG_WORD          0u
#define PBD_RPT_USER_TAG_SHIFT         48u
#define PBD_RPT_USER_TAG_WIDTH         15u
#define PBD_RPT_EPOCH_WORD             0u
#define PBD_RPT_EPOCH_SHIFT            63u
#define PBD_RPT_EPOCH_WIDTH            1u

#define PBD_RPT_SUPERFRAME_WORD        1u
#define PBD_RPT_SUPERFRAME_SHIFT       0u
#define PBD_RPT_SUPERFRAME_WIDTH       16u
#define PBD_RPT_OUTCOME_WORD           1u
#define PBD_RPT_OUTCOME_SHIFT          16u
#define PBD_RPT_OUTCOME_WIDTH          3u
#define PBD_RPT_REASON_WORD            1u
#define PBD_RPT_REASON_SHIFT           19u
#define PBD_RPT_REASON_WIDTH           4u
#define PBD_RPT_PAYLOAD_GOOD_WORD      1u
#define PBD_RPT_PAYLOAD_GOOD_SHIFT     23u
#define PBD_RPT_PAYLOAD_GOOD_WIDTH     1u
#define PBD_RPT_CRC_OK_WORD            1u
#define PBD_RPT_CRC_OK_SHIFT           24u
#define PBD_RPT_CRC_OK_WIDTH           1u
#define PBD_RPT_SYNDROME_OK_WORD       1u
#define PBD_RPT_SYNDROME_OK_SHIFT      25u
#define PBD_RPT_SYNDROME_OK_WIDTH      1u
#define PBD_RPT_ESN0_VALID_WORD        1u
#define PBD_RPT_ESN0_VALID_SHIFT       26u
#define PBD_RPT_ESN0_VALID_WIDTH       1u
#define PBD_RPT_COLLISION_WORD         1u
#define PBD_RPT_COLLISION_SHIFT        27u
#define PBD_RPT_COLLISION_WIDTH        1u
#define PBD_RPT_UW_OK_WORD             1u
#define PBD_RPT_UW_OK_SHIFT            28u
#define PBD_RPT_UW_OK_WIDTH            1u
#define PBD_RPT_ECC_CORRECTED_WORD     1u
#define PBD_RPT_ECC_CORRECTED_SHIFT    29u
#define PBD_RPT_ECC_CORRECTED_WIDTH    1u
#define PBD_RPT_ECC_UNCORR_WORD        1u
#define PBD_RPT_ECC_UNCORR_SHIFT       30u
#define PBD_RPT_ECC_UNCORR_WIDTH       1u
#define PBD_RPT_AXI_ERROR_WORD         1u
#define PBD_RPT_AXI_ERROR_SHIFT        31u
#define PBD_RPT_AXI_ERROR_WIDTH        1u
#define PBD_RPT_UW_ERRORS_WORD         1u
#define PBD_RPT_UW_ERRORS_SHIFT        32u
#define PBD_RPT_UW_ERRORS_WIDTH        5u
#define PBD_RPT_ITERATIONS_WORD        1u
#define PBD_RPT_ITERATIONS_SHIFT       37u
#define PBD_RPT_ITERATIONS_WIDTH       6u
#define PBD_RPT_MODULATION_WORD        1u
#define PBD_RPT_MODULATION_SHIFT       43u
#define PBD_RPT_MODULATION_WIDTH       2u
#define PBD_RPT_BG2_WORD               1u
#define PBD_RPT_BG2_SHIFT              45u
#define PBD_RPT_BG2_WIDTH              1u
#define PBD_RPT_ZC_WORD                1u
#define PBD_RPT_ZC_SHIFT               46u
#define PBD_RPT_ZC_WIDTH               8u
#define PBD_RPT_DRIFT_WORD             1u
#define PBD_RPT_DRIFT_SHIFT            54u
#define PBD_RPT_DRIFT_WIDTH            10u

/* Word 2 fields are signed */
#define PBD_RPT_ESN0_WORD              2u
#define PBD_RPT_ESN0_SHIFT             0u
#define PBD_RPT_ESN0_WIDTH             16u
#define PBD_RPT_TIMING_WORD            2u
#define PBD_RPT_TIMING_SHIFT           16u
#define PBD_RPT_TIMING_WIDTH           16u
#define PBD_RPT_FREQ_WORD              2u
#define PBD_RPT_FREQ_SHIFT             32u
#define PBD_RPT_FREQ_WIDTH             16u
#define PBD_RPT_PHASE_WORD             2u
#define PBD_RPT_PHASE_SHIFT            48u
#define PBD_RPT_PHASE_WIDTH            16u

#define PBD_RPT_RING_INDEX_WORD        3u
#define PBD_RPT_RING_INDEX_SHIFT       0u
#define PBD_RPT_RING_INDEX_WIDTH       16u
#define PBD_RPT_PEAK_WORD              3u
#define PBD_RPT_PEAK_SHIFT             16u
#define PBD_RPT_PEAK_WIDTH             16u
#define PBD_RPT_SECOND_WORD            3u
#define PBD_RPT_SECOND_SHIFT           32u
#define PBD_RPT_SECOND_WIDTH           16u
#define PBD_RPT_CB_FAILED_WORD         3u
#define PBD_RPT_CB_FAILED_SHIFT        48u
#define PBD_RPT_CB_FAILED_WIDTH        4u
#define PBD_RPT_CB_LAST_WORD           3u
#define PBD_RPT_CB_LAST_SHIFT          52u
#define PBD_RPT_CB_LAST_WIDTH          4u

/* Scales of the measurements */
#define PBD_ESN0_FRAC_BITS             8u
#define PBD_TIMING_PER_SYMBOL          256
#define PBD_FREQ_FRAC_BITS             16u
#define PBD_PHASE_PI                   32768
#define PBD_METRIC_FRAC_BITS           16u

/* ============================================================================
 * Payload slots and code blocks
 * ============================================================================
 */

#define PBD_A_BITS_MAX                 16383u
#define PBD_CODE_BLOCKS_MAX            9u

/* ============================================================================
 * Field access
 * ============================================================================
 */

static inline uint64_t pbd_field_get(const uint64_t *words, unsigned word,
                                     unsigned shift, unsigned width)
{
  uint64_t mask = (width >= 64u) ? ~0ull : ((1ull << width) - 1ull);
  return (words[word] >> shift) & mask;
}

static inline void pbd_field_set(uint64_t *words, unsigned word,
                                 unsigned shift, unsigned width, uint64_t value)
{
  uint64_t mask = (width >= 64u) ? ~0ull : ((1ull << width) - 1ull);
  words[word] = (words[word] & ~(mask << shift)) | ((value & mask) << shift);
}

#define PBD_DESC_GET(words, f) \
  pbd_field_get((words), PBD_DESC_##f##_WORD, PBD_DESC_##f##_SHIFT, PBD_DESC_##f##_WIDTH)
#define PBD_DESC_SET(words, f, v) \
  pbd_field_set((words), PBD_DESC_##f##_WORD, PBD_DESC_##f##_SHIFT, PBD_DESC_##f##_WIDTH, (v))
#define PBD_RPT_GET(words, f) \
  pbd_field_get((words), PBD_RPT_##f##_WORD, PBD_RPT_##f##_SHIFT, PBD_RPT_##f##_WIDTH)

/* Payload slot size in bytes for a PAY_SLOT value */
static inline uint32_t pbd_pay_slot_bytes(uint32_t pay_slot)
{
  switch (pay_slot & PBD_PAY_SLOT_MASK) {
    case PBD_PAY_SLOT_1024: return 1024u;
    case PBD_PAY_SLOT_2048: return 2048u;
    default:                return 512u;
  }
}

/* Whether A payload bits fit the payload slot that PAY_SLOT selects */
static inline int pbd_pay_slot_fits(uint32_t a_bits, uint32_t pay_slot)
{
  return (a_bits + 7u) / 8u <= pbd_pay_slot_bytes(pay_slot);
}

/* Set the parity bit so that the XOR of all 128 descriptor bits is 0 */
static inline void pbd_desc_set_parity(uint64_t *words)
{
  uint64_t folded;

  words[1] &= ~(1ull << PBD_DESC_PARITY_SHIFT);
  folded = words[0] ^ words[1];
  folded ^= folded >> 32;
  folded ^= folded >> 16;
  folded ^= folded >> 8;
  folded ^= folded >> 4;
  folded ^= folded >> 2;
  folded ^= folded >> 1;
  words[1] |= (folded & 1ull) << PBD_DESC_PARITY_SHIFT;
}

#endif /* PBD_REGS_H */
