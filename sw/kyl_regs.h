#ifndef KYL_REGS_H
#define KYL_REGS_H

#include <stdint.h>

/* register offsets */
#define KYL_ID                 0x000u
#define KYL_CTRL               0x004u
#define KYL_EPOCH              0x008u
#define KYL_TIME               0x00Cu
#define KYL_IRQ_STATUS         0x010u
#define KYL_IRQ_ENABLE         0x014u
#define KYL_IRQ_COAL_COUNT     0x018u
#define KYL_IRQ_COAL_TIMER     0x01Cu
#define KYL_ERR_STATUS         0x020u
#define KYL_ERR_JOB            0x024u
#define KYL_RING_BASE_LO       0x030u
#define KYL_RING_BASE_HI       0x034u
#define KYL_RING_SIZE          0x038u
#define KYL_RING_HEAD          0x03Cu
#define KYL_RING_TAIL          0x040u
#define KYL_RING_STATUS        0x044u
#define KYL_SLOT_QUOTA         0x050u
#define KYL_SLOT_STATUS        0x054u
#define KYL_TBL_ADDR           0x060u
#define KYL_TBL_DATA0          0x064u
#define KYL_TBL_DATA1          0x068u
#define KYL_TBL_DATA2          0x06Cu
#define KYL_COMMIT             0x070u
#define KYL_BANK_STATUS        0x074u
#define KYL_REFCOUNT           0x078u
#define KYL_CORE_ENABLE        0x080u
#define KYL_CORE_STATUS        0x084u
#define KYL_ABORT              0x090u
#define KYL_CNT_COMPLETIONS    0x0A0u
#define KYL_CNT_REJECTED       0x0A4u
#define KYL_CNT_DUP_ID         0x0A8u
#define KYL_CNT_TAG_DROPS      0x0ACu
#define KYL_CNT_READ_ERRORS    0x0B0u
#define KYL_CNT_MISCORRECTIONS 0x0B4u
#define KYL_CNT_DMA_ERRORS     0x0B8u
#define KYL_CNT_UNCORRECTABLE  0x0BCu
#define KYL_CNT_HARD_DECODES   0x0C0u
#define KYL_CNT_HARD_FAILS     0x0C4u
#define KYL_CNT_SENSE_REQS     0x0C8u
#define KYL_CNT_TRACK_SAMPLES  0x0CCu
#define KYL_CNT_TRACK_STALE    0x0D0u
#define KYL_CNT_SHIFT_CHANGES  0x0D4u
#define KYL_TRACK_CTRL         0x100u
#define KYL_TRACK_WINDOW       0x104u
#define KYL_TRACK_FRACTION     0x108u
#define KYL_TRACK_FLOOR        0x10Cu
#define KYL_TRACK_STEP         0x110u
#define KYL_TRACK_LIMITS       0x114u
#define KYL_TRACK_GROUP        0x118u
#define KYL_TRACK_SHIFT        0x11Cu
#define KYL_TRACK_ACC          0x120u
#define KYL_TRACK_COUNT        0x124u

/* reset values */
#define KYL_ID_VALUE               0x4B594C01u
#define KYL_IRQ_COAL_COUNT_RESET   1u
#define KYL_SLOT_QUOTA_RESET       48u
#define KYL_SLOT_STATUS_RESET      64u
#define KYL_CORE_ENABLE_RESET      0xFFu
#define KYL_CORE_STATUS_RESET      0x00FFu
#define KYL_TRACK_WINDOW_RESET     16u
#define KYL_TRACK_FRACTION_RESET   2u
#define KYL_TRACK_FLOOR_RESET      8u
#define KYL_TRACK_STEP_RESET       1u
#define KYL_TRACK_LIMITS_RESET     0x10F0u

/* register fields */
#define KYL_CTRL_RING_EN           (1u << 0)

#define KYL_EPOCH_MASK             0xFFu

#define KYL_IRQ_CPL                (1u << 0)
#define KYL_IRQ_ERROR              (1u << 1)
#define KYL_IRQ_DRAIN              (1u << 2)
#define KYL_IRQ_TRACK              (1u << 3)

#define KYL_IRQ_COAL_COUNT_MASK    0xFFu
#define KYL_IRQ_COAL_TIMER_MASK    0xFFFFFFu

#define KYL_ERR_DUP_ID             (1u << 0)
#define KYL_ERR_RING               (1u << 1)
#define KYL_ERR_JOB_MASK           0x7Fu

#define KYL_RING_BASE_LO_MASK      0xFFFFFFC0u
#define KYL_RING_INDEX_MASK        0x1FFFFu
#define KYL_RING_SIZE_MIN          2u
#define KYL_RING_SIZE_MAX          65536u
#define KYL_RING_STATUS_STOPPED    (1u << 0)
#define KYL_RING_STATUS_ENTRY_SHIFT 16
#define KYL_RING_STATUS_ENTRY_MASK (0xFFFFu << KYL_RING_STATUS_ENTRY_SHIFT)

#define KYL_SLOT_QUOTA_MASK        0x7Fu
#define KYL_SLOT_QUOTA_MIN         3u
#define KYL_SLOT_QUOTA_MAX         64u
#define KYL_SLOT_STATUS_FREE_SHIFT 0
#define KYL_SLOT_STATUS_FREE_MASK  (0x7Fu << KYL_SLOT_STATUS_FREE_SHIFT)
#define KYL_SLOT_STATUS_BG_SHIFT   16
#define KYL_SLOT_STATUS_BG_MASK    (0x7Fu << KYL_SLOT_STATUS_BG_SHIFT)

#define KYL_TBL_ADDR_INDEX_SHIFT   0
#define KYL_TBL_ADDR_INDEX_MASK    (0x3FFu << KYL_TBL_ADDR_INDEX_SHIFT)
#define KYL_TBL_ADDR_BANK_SHIFT    12
#define KYL_TBL_ADDR_BANK_MASK     (1u << KYL_TBL_ADDR_BANK_SHIFT)
#define KYL_TBL_ADDR_TABLE_SHIFT   16
#define KYL_TBL_ADDR_TABLE_MASK    (0x7u << KYL_TBL_ADDR_TABLE_SHIFT)
#define KYL_TBL_ADDR_VALUE(table, bank, index) \
  ((((uint32_t)(table) << KYL_TBL_ADDR_TABLE_SHIFT) & KYL_TBL_ADDR_TABLE_MASK) | \
   (((uint32_t)(bank) << KYL_TBL_ADDR_BANK_SHIFT) & KYL_TBL_ADDR_BANK_MASK) | \
   (((uint32_t)(index) << KYL_TBL_ADDR_INDEX_SHIFT) & KYL_TBL_ADDR_INDEX_MASK))
#define KYL_TBL_DATA2_MASK         0xFFu

#define KYL_COMMIT_TABLE_MASK      0x7u

#define KYL_BANK_STATUS_CURRENT(table) (1u << (table))
#define KYL_BANK_STATUS_VALID(profile) (1u << (8 + (profile)))

#define KYL_REFCOUNT_MASK          0xFFu

#define KYL_CORE_HARD_MASK         0x3Fu
#define KYL_CORE_SOFT_MASK         0xC0u
#define KYL_CORE_BIT(core)         (1u << (core))
#define KYL_CORE_STATUS_ONLINE_SHIFT   0
#define KYL_CORE_STATUS_ONLINE_MASK    (0xFFu << KYL_CORE_STATUS_ONLINE_SHIFT)
#define KYL_CORE_STATUS_DRAINING_SHIFT 8
#define KYL_CORE_STATUS_DRAINING_MASK  (0xFFu << KYL_CORE_STATUS_DRAINING_SHIFT)

#define KYL_ABORT_JOB_MASK         0x7Fu

#define KYL_TRACK_GROUPS           256u
#define KYL_TRACK_CTRL_ENABLE      (1u << 0)
#define KYL_TRACK_CTRL_POLARITY    (1u << 1)
#define KYL_TRACK_WINDOW_MASK      0xFFu
#define KYL_TRACK_WINDOW_MIN       1u
#define KYL_TRACK_WINDOW_MAX       255u
#define KYL_TRACK_FRACTION_MASK    0x1Fu
#define KYL_TRACK_FRACTION_MAX     16u
#define KYL_TRACK_FLOOR_MASK       0xFFFFu
#define KYL_TRACK_STEP_MASK        0xFu
#define KYL_TRACK_STEP_MIN         1u
#define KYL_TRACK_STEP_MAX         15u
#define KYL_TRACK_LIMITS_LOWER_SHIFT 0
#define KYL_TRACK_LIMITS_LOWER_MASK  (0xFFu << KYL_TRACK_LIMITS_LOWER_SHIFT)
#define KYL_TRACK_LIMITS_UPPER_SHIFT 8
#define KYL_TRACK_LIMITS_UPPER_MASK  (0xFFu << KYL_TRACK_LIMITS_UPPER_SHIFT)
#define KYL_TRACK_LIMITS_VALUE(lower, upper) \
  ((((uint32_t)(uint8_t)(lower) << KYL_TRACK_LIMITS_LOWER_SHIFT) & KYL_TRACK_LIMITS_LOWER_MASK) | \
   (((uint32_t)(uint8_t)(upper) << KYL_TRACK_LIMITS_UPPER_SHIFT) & KYL_TRACK_LIMITS_UPPER_MASK))
#define KYL_TRACK_GROUP_MASK       0xFFu
#define KYL_TRACK_SHIFT_MASK       0xFFu
#define KYL_TRACK_ACC_0TO1_SHIFT   0
#define KYL_TRACK_ACC_0TO1_MASK    (0xFFFFu << KYL_TRACK_ACC_0TO1_SHIFT)
#define KYL_TRACK_ACC_1TO0_SHIFT   16
#define KYL_TRACK_ACC_1TO0_MASK    (0xFFFFu << KYL_TRACK_ACC_1TO0_SHIFT)
#define KYL_TRACK_COUNT_MASK       0xFFu

/* shifts and limits are signed level steps in 8 bits */
static inline int8_t kyl_track_shift(uint32_t value)
{
  return (int8_t)(value & KYL_TRACK_SHIFT_MASK);
}

/* table ids */
enum kyl_table {
  KYL_TABLE_PROFILE0 = 0,
  KYL_TABLE_PROFILE1 = 1,
  KYL_TABLE_PROFILE2 = 2,
  KYL_TABLE_PROFILE3 = 3,
  KYL_TABLE_LLR = 4,
  KYL_TABLE_RETRY = 5,
  KYL_TABLE_SCHED = 6
};

#define KYL_TABLE_PROFILE(profile) ((enum kyl_table)(profile))

/* table sizes in words */
#define KYL_PROFILE_WORDS          1024u
#define KYL_LLR_WORDS              8u
#define KYL_RETRY_WORDS            16u
#define KYL_SCHED_WORDS            2u

/* profile table layout */
#define KYL_PROFILE_HDR0           0u
#define KYL_PROFILE_HDR1           1u
#define KYL_PROFILE_SOFT_BASE      64u
#define KYL_PROFILE_HARD_BASE      512u

/* table words are 72 bits, written as data0 (31:0), data1 (63:32) and data2 (71:64) */
struct kyl_tbl_word {
  uint64_t low;
  uint8_t high;
};

/* field positions inside a 72-bit table word, bit offsets from bit 0 */
#define KYL_HDR0_Z_SEL_LSB         0
#define KYL_HDR0_Z_SEL_WIDTH       2
#define KYL_HDR0_MB_LSB            2
#define KYL_HDR0_MB_WIDTH          5
#define KYL_HDR0_NB_LSB            7
#define KYL_HDR0_NB_WIDTH          8
#define KYL_HDR0_KB_LSB            15
#define KYL_HDR0_KB_WIDTH          8
#define KYL_HDR0_SOFT_COUNT_LSB    23
#define KYL_HDR0_SOFT_COUNT_WIDTH  11
#define KYL_HDR0_HARD_WORDS_LSB    34
#define KYL_HDR0_HARD_WORDS_WIDTH  10
#define KYL_HDR0_USER_BYTES_LSB    44
#define KYL_HDR0_USER_BYTES_WIDTH  13
#define KYL_HDR0_META_BYTES_LSB    57
#define KYL_HDR0_META_BYTES_WIDTH  8

#define KYL_HDR1_MS_OFFSET_LSB     0
#define KYL_HDR1_MS_OFFSET_WIDTH   3
#define KYL_HDR1_BF_WEIGHT_LSB     3
#define KYL_HDR1_BF_WEIGHT_WIDTH   3
#define KYL_HDR1_SWEEP_LIMIT_LSB   6
#define KYL_HDR1_SWEEP_LIMIT_WIDTH 5
#define KYL_HDR1_THRESHOLD_LSB(s)  (11 + 4 * (s))
#define KYL_HDR1_THRESHOLD_WIDTH   4

#define KYL_Z_SEL_64               0u
#define KYL_Z_SEL_128              1u
#define KYL_Z_SEL_256              2u

#define KYL_SOFT_ENTRY_LSB(e)      (17 * (e))
#define KYL_SOFT_ENTRY_COLUMN_LSB  0
#define KYL_SOFT_ENTRY_SHIFT_LSB   8
#define KYL_SOFT_ENTRY_LAST_LSB    16
#define KYL_SOFT_ENTRIES_PER_WORD  4

#define KYL_HARD_CIRC_LSB(c)       (14 * (c))
#define KYL_HARD_CIRC_SHIFT_LSB    0
#define KYL_HARD_CIRC_ROW_LSB      8
#define KYL_HARD_CIRC_VALID_LSB    13
#define KYL_HARD_COLUMN_LSB        56
#define KYL_HARD_COLUMN_WIDTH      8
#define KYL_HARD_LAST_OF_COLUMN_LSB 64
#define KYL_HARD_CIRCS_PER_WORD    4

#define KYL_LLR_ONE_SENSE_LSB(b)   (5 * (b))
#define KYL_LLR_THREE_SENSE_LSB(p) (10 + 5 * (p))
#define KYL_LLR_WIDTH              5

#define KYL_RETRY_LENGTH_LSB       0
#define KYL_RETRY_LENGTH_WIDTH     4
#define KYL_RETRY_EVEN_OFFSET_LSB(k) (4 + 8 * (k))
#define KYL_RETRY_ODD_OFFSET_LSB(k)  (8 * ((k) - 8))
#define KYL_RETRY_OFFSET_WIDTH     8
#define KYL_RETRY_WORD(list, k)    (2u * (list) + ((k) >= 8 ? 1u : 0u))

#define KYL_SCHED0_WEIGHT_LSB(c)   (8 * (c))
#define KYL_SCHED0_SOFT_SHARE_LSB  32
#define KYL_SCHED0_CREDIT_WINDOW_LSB 40
#define KYL_SCHED0_AGING_SHIFT_LSB 52
#define KYL_SCHED0_AGING_SHIFT_WIDTH 4
#define KYL_SCHED1_MASK_LSB(core)  (4 * (core))
#define KYL_SCHED1_MASK_WIDTH      4

static inline void kyl_tbl_word_set(struct kyl_tbl_word *word, unsigned lsb, unsigned width,
                                    uint64_t value)
{
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint64_t one = (value >> i) & 1u;
    if (bit < 64) {
      word->low = (word->low & ~((uint64_t)1 << bit)) | (one << bit);
    } else {
      word->high = (uint8_t)((word->high & ~(1u << (bit - 64))) | ((unsigned)one << (bit - 64)));
    }
  }
}

/* job classes */
#define KYL_CLASS_HOST             0u
#define KYL_CLASS_RETRY            1u
#define KYL_CLASS_RELOCATE         2u
#define KYL_CLASS_SCAN             3u

/* completion status */
#define KYL_STATUS_OK              0u
#define KYL_STATUS_UNCORRECTABLE   1u
#define KYL_STATUS_REJECTED        2u
#define KYL_STATUS_READ_ERROR      3u
#define KYL_STATUS_DMA_ERROR       4u
#define KYL_STATUS_ABORTED         5u

#define KYL_DECODER_NONE           0u
#define KYL_DECODER_HARD           1u
#define KYL_DECODER_SOFT           2u

/* start steps */
#define KYL_STEP_FIRST             0u
#define KYL_STEP_SOFT              16u

/*
 * Ring record of 64 bytes. Bytes 0 to 19 hold the 154-bit completion as a little-endian
 * integer, bytes 20 to 62 are zero and bit 7 of byte 63 is the phase bit.
 */
#define KYL_RING_RECORD_BYTES      64u
#define KYL_RING_CPL_BYTES         20u
#define KYL_RING_PHASE_BYTE        63u
#define KYL_RING_PHASE_BIT         7u

#define KYL_CPL_EXEC_CYCLES_LSB    0
#define KYL_CPL_EXEC_CYCLES_WIDTH  32
#define KYL_CPL_WAIT_CYCLES_LSB    32
#define KYL_CPL_WAIT_CYCLES_WIDTH  32
#define KYL_CPL_MISCORR_LSB        64
#define KYL_CPL_MISCORR_WIDTH      4
#define KYL_CPL_CORR_1TO0_LSB      68
#define KYL_CPL_CORR_1TO0_WIDTH    16
#define KYL_CPL_CORR_0TO1_LSB      84
#define KYL_CPL_CORR_0TO1_WIDTH    16
#define KYL_CPL_SYNDROME_LSB       100
#define KYL_CPL_SYNDROME_WIDTH     13
#define KYL_CPL_ITERATIONS_LSB     113
#define KYL_CPL_ITERATIONS_WIDTH   5
#define KYL_CPL_FINAL_STEP_LSB     118
#define KYL_CPL_FINAL_STEP_WIDTH   5
#define KYL_CPL_DECODER_LSB        123
#define KYL_CPL_DECODER_WIDTH      2
#define KYL_CPL_CLASS_LSB          125
#define KYL_CPL_CLASS_WIDTH        2
#define KYL_CPL_STATUS_LSB         127
#define KYL_CPL_STATUS_WIDTH       4
#define KYL_CPL_TAG_LSB            131
#define KYL_CPL_TAG_WIDTH          16
#define KYL_CPL_JOB_LSB            147
#define KYL_CPL_JOB_WIDTH          7

static inline uint32_t kyl_ring_field(const uint8_t *record, unsigned lsb, unsigned width)
{
  uint32_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (uint32_t)((record[bit / 8] >> (bit % 8)) & 1u) << i;
  }
  return value;
}

static inline unsigned kyl_ring_phase(const uint8_t *record)
{
  return (record[KYL_RING_PHASE_BYTE] >> KYL_RING_PHASE_BIT) & 1u;
}

#endif
