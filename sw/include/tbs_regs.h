/* Tabernas-UWB register map, field layout and record header */
#ifndef TBS_REGS_H
#define TBS_REGS_H

#include <stdint.h>

#define TBS_BLOCK_ID      0x54425355u
#define TBS_BLOCK_VERSION 0x00010002u

/* VERSION fields: version 1.2 */
#define TBS_VERSION_MAJOR_SHIFT   16u
#define TBS_VERSION_MAJOR_MASK    0xFFFF0000u
#define TBS_VERSION_MINOR_SHIFT   0u
#define TBS_VERSION_MINOR_MASK    0x0000FFFFu

/* Register offsets */
#define TBS_REG_ID                0x000u
#define TBS_REG_VERSION           0x004u
#define TBS_REG_CTRL              0x008u
#define TBS_REG_STATUS            0x00Cu
#define TBS_REG_IRQ_STATUS        0x010u
#define TBS_REG_IRQ_ENABLE        0x014u
#define TBS_REG_RUN_CONTROL       0x018u
#define TBS_REG_CAPTURE_COUNT     0x01Cu
#define TBS_REG_TIME_LO           0x020u
#define TBS_REG_TIME_HI           0x024u
#define TBS_REG_TRIGGER_TIME_LO   0x028u
#define TBS_REG_TRIGGER_TIME_HI   0x02Cu
#define TBS_REG_CAPTURES_STARTED  0x030u
#define TBS_REG_CAPTURES_DROPPED  0x034u
#define TBS_REG_RECORDS_PUBLISHED 0x038u
#define TBS_REG_RECORDS_DISCARDED 0x03Cu
#define TBS_REG_SLIP_TOTAL        0x040u
#define TBS_REG_SLIP_LAST         0x044u
#define TBS_REG_DC_CONTROL        0x048u
#define TBS_REG_STAT_POWER_LO     0x050u
#define TBS_REG_STAT_POWER_HI     0x054u
#define TBS_REG_STAT_PEAK         0x058u
#define TBS_REG_CLIP_TOTAL        0x05Cu
#define TBS_REG_STAT_DC           0x060u
#define TBS_REG_STAT_WINDOW       0x064u
#define TBS_REG_MODE              0x100u
#define TBS_REG_CODE_LENGTH       0x104u
#define TBS_REG_CODE_COUNT        0x108u
#define TBS_REG_PERIODS           0x10Cu
#define TBS_REG_FORMAT            0x110u
#define TBS_REG_FLOOR_REMOVAL     0x114u
#define TBS_REG_BIN_OFFSET        0x118u
#define TBS_REG_NOISE_WINDOW      0x11Cu
#define TBS_REG_CARRIER_FREQ      0x120u
#define TBS_REG_CARRIER_PHASE     0x124u
#define TBS_REG_TIMING_STEP_LO    0x128u
#define TBS_REG_TIMING_STEP_HI    0x12Cu
#define TBS_REG_TIMING_PHASE      0x130u
#define TBS_REG_DC_SHIFT          0x134u
#define TBS_REG_DC_OFFSET         0x138u
#define TBS_REG_FP_CONTROL        0x140u
#define TBS_REG_TAP_SPACING       0x144u
#define TBS_REG_ACQ_CONTROL       0x160u
#define TBS_REG_ACQ_DETECT        0x164u
#define TBS_REG_ACQ_BIT           0x168u
#define TBS_REG_ACQ_COUNTS        0x16Cu
#define TBS_REG_ACQ_STATUS        0x170u
#define TBS_REG_ACQ_PHASE         0x174u
#define TBS_REG_ACQ_NOISE         0x178u
#define TBS_REG_ACQ_DWELLS        0x17Cu
#define TBS_REG_TRACK_CONTROL     0x180u
#define TBS_REG_PLL_GAINS         0x184u
#define TBS_REG_DLL_GAINS         0x188u
#define TBS_REG_FLL_GAIN          0x18Cu
#define TBS_REG_LOCK_THRESHOLD    0x190u
#define TBS_REG_ACQ_EVENTS        0x194u
#define TBS_REG_TRACK_STATUS      0x198u
#define TBS_REG_TRACK_FREQ        0x19Cu
#define TBS_REG_TRACK_RATE        0x1A0u
#define TBS_REG_TRACK_ERRORS      0x1A4u
#define TBS_REG_SCR_CONTROL       0x148u
#define TBS_REG_SCR_BURST         0x14Cu
#define TBS_REG_SCR_WINDOW        0x150u
#define TBS_REG_SCR_MATCH         0x154u
#define TBS_REG_SCR_ANCHOR_LO     0x158u
#define TBS_REG_SCR_ANCHOR_HI     0x15Cu
#define TBS_REG_SCR_KEY(w)        (0x1B0u + 4u * (w))
#define TBS_REG_SCR_KEY0          0x1B0u
#define TBS_REG_SCR_KEY1          0x1B4u
#define TBS_REG_SCR_KEY2          0x1B8u
#define TBS_REG_SCR_KEY3          0x1BCu
#define TBS_REG_SCR_COUNTER(w)    (0x1C0u + 4u * (w))
#define TBS_REG_SCR_COUNTER0      0x1C0u
#define TBS_REG_SCR_COUNTER1      0x1C4u
#define TBS_REG_SCR_COUNTER2      0x1C8u
#define TBS_REG_SCR_COUNTER3      0x1CCu
#define TBS_REG_RUN_PERIOD_LO     0x1D0u
#define TBS_REG_RUN_PERIOD_HI     0x1D4u
#define TBS_REG_MISS_RUN_START_LO 0x1D8u
#define TBS_REG_MISS_RUN_START_HI 0x1DCu
#define TBS_REG_MISS_RUN_LENGTH   0x1E0u
#define TBS_REG_RING_BASE_LO      0x300u
#define TBS_REG_RING_BASE_HI      0x304u
#define TBS_REG_RING_STRIDE       0x308u
#define TBS_REG_RING_COUNT        0x30Cu
#define TBS_REG_RING_PRODUCER     0x310u
#define TBS_REG_RING_CONSUMER     0x314u

/*
 * TIME, TRIGGER_TIME, STAT_POWER, RUN_PERIOD and MISS_RUN_START are read low word first, which
 * latches the high word. The key registers are write-only and read as 0.
 */

/* Code slots s = 0..3 */
#define TBS_SLOTS                 4u
#define TBS_REG_SLOT_KIND(s)      (0x200u + 0x10u * (s))
#define TBS_REG_SLOT_LFSR_A(s)    (0x204u + 0x10u * (s))
#define TBS_REG_SLOT_LFSR_B(s)    (0x208u + 0x10u * (s))
#define TBS_REG_SLOT_MEM_BASE(s)  (0x20Cu + 0x10u * (s))

/* Code memory: 64 words of 16 two-bit chips */
#define TBS_CODE_MEM_WORDS        64u
#define TBS_CODE_MEM_CHIPS        1024u
#define TBS_REG_CODE_MEM(w)       (0x1000u + 4u * (w))
#define TBS_CODE_CHIP_SHIFT(c)    (2u * ((c) % 16u))
#define TBS_CODE_CHIP_MASK        0x3u
#define TBS_CODE_CHIP_ZERO        0x0u
#define TBS_CODE_CHIP_PLUS        0x1u
#define TBS_CODE_CHIP_MINUS       0x3u

/* CTRL, write 1 to act */
#define TBS_CTRL_START            (1u << 0)
#define TBS_CTRL_STOP             (1u << 1)
#define TBS_CTRL_ABORT            (1u << 2)
#define TBS_CTRL_COMMIT           (1u << 3)
#define TBS_CTRL_ARM              (1u << 4)
#define TBS_CTRL_DISARM           (1u << 5)
#define TBS_CTRL_RING_INIT        (1u << 6)

/* STATUS */
#define TBS_STATUS_READY          (1u << 0)
#define TBS_STATUS_COMMIT_PENDING (1u << 1)
#define TBS_STATUS_COMMIT_ERROR   (1u << 2)
#define TBS_STATUS_ARMED          (1u << 3)
#define TBS_STATUS_RING_HALTED    (1u << 4)
#define TBS_STATUS_READOUT_BUSY   (1u << 5)
#define TBS_STATUS_CODE_LOCK      (1u << 6)
#define TBS_STATUS_CARRIER_LOCK   (1u << 7)
#define TBS_STATUS_CORRELATING    (1u << 8)
#define TBS_STATUS_STATE_SHIFT    12u
#define TBS_STATUS_STATE_MASK     0x00007000u

/* Sequencer states in STATUS */
#define TBS_STATE_CLEAR           0u
#define TBS_STATE_IDLE            1u
#define TBS_STATE_PENDING         2u
#define TBS_STATE_ACQUIRE         3u
#define TBS_STATE_PULL_IN         4u
#define TBS_STATE_RUN             5u
#define TBS_STATE_STOPPING        6u
#define TBS_STATE_RESTART         7u

/* IRQ_STATUS and IRQ_ENABLE */
#define TBS_IRQ_RECORD            (1u << 0)
#define TBS_IRQ_DISCARD           (1u << 1)
#define TBS_IRQ_DROP              (1u << 2)
#define TBS_IRQ_BUS_ERROR         (1u << 3)
#define TBS_IRQ_FATAL             (1u << 4)
#define TBS_IRQ_LOCK_LOST         (1u << 5)
#define TBS_IRQ_SLIP              (1u << 6)
#define TBS_IRQ_COMMIT_ERROR      (1u << 7)
#define TBS_IRQ_TRIGGER           (1u << 8)
#define TBS_IRQ_RUN_DONE          (1u << 9)
#define TBS_IRQ_MISS_RUN          (1u << 10)
#define TBS_IRQ_ALL               0x000007FFu

/* RUN_CONTROL */
#define TBS_RUN_KIND_SHIFT        0u
#define TBS_RUN_KIND_MASK         0x00000003u
#define TBS_RUN_SINGLE            0u
#define TBS_RUN_COUNTED           1u
#define TBS_RUN_CONTINUOUS        2u

/* SLIP_LAST */
#define TBS_SLIP_LAST_BIN_SHIFT    0u
#define TBS_SLIP_LAST_BIN_MASK     0x000003FFu
#define TBS_SLIP_LAST_PERIOD_SHIFT 10u
#define TBS_SLIP_LAST_PERIOD_MASK  0x07FFFC00u

/* DC_CONTROL */
#define TBS_DC_CONTROL_MEASURE    (1u << 0)

/* STAT_POWER_HI, STAT_PEAK, STAT_DC and STAT_WINDOW */
#define TBS_STAT_POWER_HI_MASK    0x000000FFu
#define TBS_STAT_PEAK_MASK        0x000000FFu
#define TBS_STAT_DC_I_SHIFT       0u
#define TBS_STAT_DC_I_MASK        0x00000FFFu
#define TBS_STAT_DC_Q_SHIFT       16u
#define TBS_STAT_DC_Q_MASK        0x0FFF0000u
#define TBS_STAT_WINDOW_MASK      0x0000001Fu

/* MODE */
#define TBS_MODE_MASK             0x00000001u
#define TBS_MODE_SHARED_REF       0u
#define TBS_MODE_TRACKING         1u

/* CODE_LENGTH, CODE_COUNT, PERIODS, FORMAT, FLOOR_REMOVAL and BIN_OFFSET */
#define TBS_CODE_LENGTH_MASK      0x000007FFu
#define TBS_CODE_LENGTH_MIN       15u
#define TBS_CODE_LENGTH_MAX       1024u
#define TBS_CODE_COUNT_MASK       0x00000007u
#define TBS_CODE_COUNT_MAX        4u
#define TBS_PERIODS_MASK          0x0001FFFFu
#define TBS_PERIODS_MAX           65536u
#define TBS_FORMAT_MASK           0x00000003u
#define TBS_FLOOR_REMOVAL_MASK    0x0000000Fu
#define TBS_BIN_OFFSET_MASK       0x000003FFu

/* Record formats */
#define TBS_FORMAT_RAW            0u
#define TBS_FORMAT_TAP_FLOAT      1u
#define TBS_FORMAT_BLOCK_FLOAT    2u

/* NOISE_WINDOW */
#define TBS_NOISE_START_SHIFT     0u
#define TBS_NOISE_START_MASK      0x000003FFu
#define TBS_NOISE_LOG2_SHIFT      16u
#define TBS_NOISE_LOG2_MASK       0x000F0000u

/* TIMING_STEP_HI, DC_SHIFT and DC_OFFSET */
#define TBS_TIMING_STEP_HI_MASK   0x00000007u
#define TBS_DC_SHIFT_MASK         0x0000000Fu
#define TBS_DC_OFFSET_I_SHIFT     0u
#define TBS_DC_OFFSET_I_MASK      0x00000FFFu
#define TBS_DC_OFFSET_Q_SHIFT     16u
#define TBS_DC_OFFSET_Q_MASK      0x0FFF0000u

/* FP_CONTROL */
#define TBS_FP_THRESHOLD_SHIFT    0u
#define TBS_FP_THRESHOLD_MASK     0x0000FFFFu
#define TBS_FP_WINDOW_SHIFT       16u
#define TBS_FP_WINDOW_MASK        0x007F0000u

/* TAP_SPACING */
#define TBS_TAP_SPACING_MASK      0x00000001u
#define TBS_TAP_SPACING_CHIP      0u
#define TBS_TAP_SPACING_HALF      1u

/* SCR_CONTROL, SCR_BURST, SCR_WINDOW, SCR_MATCH and SCR_ANCHOR_HI */
#define TBS_SCR_ENABLE              (1u << 0)
#define TBS_SCR_PERIODIC_SHIFT      8u
#define TBS_SCR_PERIODIC_MASK       0x0000FF00u
#define TBS_SCR_BURST_MASK          0x0001FFFFu
#define TBS_SCR_BURST_MIN           1u
#define TBS_SCR_BURST_MAX           65536u
#define TBS_SCR_WINDOW_START_SHIFT  0u
#define TBS_SCR_WINDOW_START_MASK   0x000003FFu
#define TBS_SCR_NOISE_START_SHIFT   16u
#define TBS_SCR_NOISE_START_MASK    0x003F0000u
#define TBS_SCR_NOISE_LOG2_SHIFT    24u
#define TBS_SCR_NOISE_LOG2_MASK     0x07000000u
#define TBS_SCR_WINDOW_TAPS         64u
#define TBS_SCR_MATCH_MASK          0x0000FFFFu
#define TBS_SCR_ANCHOR_HI_MASK      0x0000FFFFu
#define TBS_SCR_HOLD_CYCLES        128u

/* Key and counter: byte 4w + i of the key or counter block in bits [31 - 8i : 24 - 8i] of word w */
#define TBS_SCR_KEY_WORDS           4u
#define TBS_SCR_BYTE_SHIFT(i)       (24u - 8u * (i))

/* RUN_PERIOD_HI, MISS_RUN_START_HI and MISS_RUN_LENGTH */
#define TBS_RUN_PERIOD_HI_MASK      0x0000FFFFu
#define TBS_MISS_RUN_LENGTH_SHIFT   0u
#define TBS_MISS_RUN_LENGTH_MASK    0x0000FFFFu
#define TBS_MISS_RUN_COUNT_SHIFT    16u
#define TBS_MISS_RUN_COUNT_MASK     0xFFFF0000u

/* Acquisition and tracking */
#define TBS_ACQ_SEGMENTS_MASK       0x0000000Fu
#define TBS_ACQ_DETECT_MASK         0x0000FFFFu
#define TBS_ACQ_BIT_MASK            0x0000FFFFu
#define TBS_ACQ_LOCK_COUNT_SHIFT    0u
#define TBS_ACQ_LOCK_COUNT_MASK     0x000000FFu
#define TBS_ACQ_LOSS_COUNT_SHIFT    8u
#define TBS_ACQ_LOSS_COUNT_MASK     0x0000FF00u
#define TBS_ACQ_NOISE_SHIFT_SHIFT   16u
#define TBS_ACQ_NOISE_SHIFT_MASK    0x000F0000u
#define TBS_TRACK_LOG2_PERIODS_MASK 0x0000000Fu
#define TBS_TRACK_FLL_ENABLE        (1u << 4)
#define TBS_GAIN_PROPORTIONAL_SHIFT 0u
#define TBS_GAIN_PROPORTIONAL_MASK  0x0000001Fu
#define TBS_GAIN_INTEGRAL_SHIFT     8u
#define TBS_GAIN_INTEGRAL_MASK      0x00001F00u
#define TBS_FLL_SHIFT_MASK          0x0000001Fu
#define TBS_LOCK_CARRIER_SHIFT      0u
#define TBS_LOCK_CARRIER_MASK       0x0000FFFFu
#define TBS_LOCK_CODE_SHIFT         16u
#define TBS_LOCK_CODE_MASK          0xFFFF0000u

/* ACQ_STATUS, ACQ_PHASE and ACQ_EVENTS */
#define TBS_ACQ_STATE_SHIFT         0u
#define TBS_ACQ_STATE_MASK          0x00000003u
#define TBS_ACQ_IDLE                0u
#define TBS_ACQ_SEARCH              1u
#define TBS_ACQ_VERIFY              2u
#define TBS_ACQ_LOCKED              3u
#define TBS_ACQ_RUN_COUNT_SHIFT     8u
#define TBS_ACQ_RUN_COUNT_MASK      0x0000FF00u
#define TBS_ACQ_PHASE_MASK          0x000007FFu
#define TBS_ACQ_DETECTIONS_SHIFT    0u
#define TBS_ACQ_DETECTIONS_MASK     0x0000FFFFu
#define TBS_ACQ_MISSES_SHIFT        16u
#define TBS_ACQ_MISSES_MASK         0xFFFF0000u

/* TRACK_STATUS and TRACK_ERRORS */
#define TBS_TRACK_STAGE_SHIFT       0u
#define TBS_TRACK_STAGE_MASK        0x00000003u
#define TBS_TRACK_OFF               0u
#define TBS_TRACK_FLL               1u
#define TBS_TRACK_PULL              2u
#define TBS_TRACK_LOCKED            3u
#define TBS_TRACK_CARRIER_LOCK      (1u << 2)
#define TBS_TRACK_CODE_LOCK         (1u << 3)
#define TBS_TRACK_PHASE_ERROR_SHIFT 0u
#define TBS_TRACK_PHASE_ERROR_MASK  0x0000FFFFu
#define TBS_TRACK_CODE_ERROR_SHIFT  16u
#define TBS_TRACK_CODE_ERROR_MASK   0xFFFF0000u

/* SLOT_KIND */
#define TBS_SLOT_KIND_MASK        0x00000003u
#define TBS_SLOT_MSEQ             0u
#define TBS_SLOT_GOLD             1u
#define TBS_SLOT_MEMORY           2u
#define TBS_SLOT_UNUSED           3u

/* SLOT_LFSR_A and SLOT_LFSR_B */
#define TBS_LFSR_TAPS_SHIFT       0u
#define TBS_LFSR_TAPS_MASK        0x000003FFu
#define TBS_LFSR_SEED_SHIFT       10u
#define TBS_LFSR_SEED_MASK        0x000FFC00u
#define TBS_LFSR_DEGREE_SHIFT     24u
#define TBS_LFSR_DEGREE_MASK      0x0F000000u
#define TBS_LFSR_DEGREE_MIN       4u
#define TBS_LFSR_DEGREE_MAX       10u

/* SLOT_MEM_BASE */
#define TBS_SLOT_MEM_BASE_MASK    0x000003FFu

/* Ring registers */
#define TBS_RING_BASE_LO_MASK     0xFFFFFFF0u
#define TBS_RING_BASE_HI_MASK     0x000000FFu
#define TBS_RING_STRIDE_MASK      0x00FFFFF0u
#define TBS_RING_COUNT_MASK       0x0000FFFFu
#define TBS_RING_INDEX_MASK       0x0000FFFFu

/* Record size in 16-byte beats, for a code of t taps: N in chip spacing, 2N in half-chip spacing */
#define TBS_BEAT_BYTES            16u
#define TBS_HEADER_BEATS(k)       (2u + (k))
#define TBS_CODE_TAPS(n, spacing) ((n) << (spacing))
#define TBS_RAW_BEATS(t)          (9u * (((t) + 15u) / 16u))
#define TBS_TAP_FLOAT_BEATS(t)    (((t) + 3u) / 4u)
#define TBS_BLOCK_FLOAT_BEATS(t)  (4u * (((t) + 15u) / 16u))

/* A scrambled record: three fixed header beats, one code beat and a window of 64 taps, or 128 */
#define TBS_SCR_HEADER_BEATS      4u
#define TBS_SCR_TAPS(spacing)     (64u << (spacing))

/* Record header, as 32-bit words from the start of the slot */
#define TBS_HDR_SEQUENCE_WORD          0u
#define TBS_HDR_N_WORD                 1u
#define TBS_HDR_N_SHIFT                0u
#define TBS_HDR_N_MASK                 0x000007FFu
#define TBS_HDR_K_WORD                 1u
#define TBS_HDR_K_SHIFT                16u
#define TBS_HDR_K_MASK                 0x00070000u
#define TBS_HDR_FORMAT_WORD            1u
#define TBS_HDR_FORMAT_SHIFT           20u
#define TBS_HDR_FORMAT_MASK            0x00300000u
#define TBS_HDR_MODE_WORD              1u
#define TBS_HDR_MODE_SHIFT             24u
#define TBS_HDR_MODE_MASK              0x01000000u
#define TBS_HDR_SPACING_WORD           1u
#define TBS_HDR_SPACING_SHIFT          25u
#define TBS_HDR_SPACING_MASK           0x02000000u
#define TBS_HDR_PERIODS_WORD           2u
#define TBS_HDR_PERIODS_MASK           0x0001FFFFu
#define TBS_HDR_MISSED_WORD            2u
#define TBS_HDR_MISSED_SHIFT           17u
#define TBS_HDR_MISSED_MASK            0xFFFE0000u
#define TBS_HDR_FLAGS_WORD             3u
#define TBS_HDR_FLAGS_SHIFT            0u
#define TBS_HDR_FLAGS_MASK             0x000001FFu
#define TBS_HDR_DROPPED_WORD           3u
#define TBS_HDR_DROPPED_SHIFT          16u
#define TBS_HDR_DROPPED_MASK           0xFFFF0000u
#define TBS_HDR_TIMESTAMP_LO_WORD      4u
#define TBS_HDR_TIMESTAMP_HI_WORD      5u
#define TBS_HDR_SLIPS_WORD             6u
#define TBS_HDR_SLIPS_SHIFT            0u
#define TBS_HDR_SLIPS_MASK             0x0000FFFFu
#define TBS_HDR_DISCARDED_WORD         6u
#define TBS_HDR_DISCARDED_SHIFT        16u
#define TBS_HDR_DISCARDED_MASK         0xFFFF0000u
#define TBS_HDR_CLIPS_WORD             7u
#define TBS_HDR_TOA_LO_WORD(k)         (8u + 4u * (k))
#define TBS_HDR_TOA_HI_WORD(k)         (9u + 4u * (k))
#define TBS_HDR_NOISE_MEAN_WORD(k)     (10u + 4u * (k))
#define TBS_HDR_PEAK_POWER_WORD(k)     (11u + 4u * (k))

/* Scrambled record: kind, match and keystream bit in beat 0, counter block in beat 2 (word 8 least
 * significant), and the code's TOA, noise mean and peak in beat 3 */
#define TBS_HDR_KIND_WORD              1u
#define TBS_HDR_KIND_SHIFT             26u
#define TBS_HDR_KIND_MASK              0x04000000u
#define TBS_HDR_KIND_PERIODIC          0u
#define TBS_HDR_KIND_SCRAMBLED         1u
#define TBS_HDR_MATCH_WORD             1u
#define TBS_HDR_MATCH_MASK             0x08000000u
#define TBS_HDR_KS_BIT_WORD            3u
#define TBS_HDR_KS_BIT_SHIFT           9u
#define TBS_HDR_KS_BIT_MASK            0x0000FE00u
#define TBS_HDR_KS_BLOCK_WORD(i)       (8u + (i))
#define TBS_HDR_SCR_TOA_LO_WORD        12u
#define TBS_HDR_SCR_TOA_HI_WORD        13u
#define TBS_HDR_SCR_NOISE_MEAN_WORD    14u
#define TBS_HDR_SCR_PEAK_POWER_WORD    15u

/*
 * Payload, code after code. A payload is read here as little-endian 32-bit words, so bit b of a
 * group or beat is bit b % 32 of word b / 32.
 */

/* Raw: 16 taps in 9 beats, each tap I then Q as 36-bit two's complement */
#define TBS_RAW_GROUP_TAPS        16u
#define TBS_RAW_GROUP_BEATS       9u
#define TBS_RAW_GROUP_WORDS       36u
#define TBS_RAW_VALUE_BITS        36u
#define TBS_RAW_TAP_BITS          72u
#define TBS_RAW_TAP_I_BIT(i)      (72u * (i))
#define TBS_RAW_TAP_Q_BIT(i)      (72u * (i) + 36u)

/* Per-tap float: tap 4j+i is word i of beat j, value m * 2^e */
#define TBS_TAP_FLOAT_PER_BEAT    4u
#define TBS_TAP_FLOAT_MI_SHIFT    0u
#define TBS_TAP_FLOAT_MI_MASK     0x00001FFFu
#define TBS_TAP_FLOAT_MQ_SHIFT    13u
#define TBS_TAP_FLOAT_MQ_MASK     0x03FFE000u
#define TBS_TAP_FLOAT_EXP_SHIFT   26u
#define TBS_TAP_FLOAT_EXP_MASK    0x7C000000u
#define TBS_MANTISSA_BITS         13u
#define TBS_EXPONENT_BITS         5u

/* Block float: 16 taps in 4 beats with one exponent, at bits [420:416] of the group */
#define TBS_BLOCK_GROUP_TAPS      16u
#define TBS_BLOCK_GROUP_BEATS     4u
#define TBS_BLOCK_GROUP_WORDS     16u
#define TBS_BLOCK_TAP_BITS        26u
#define TBS_BLOCK_TAP_MI_BIT(i)   (26u * (i))
#define TBS_BLOCK_TAP_MQ_BIT(i)   (26u * (i) + 13u)
#define TBS_BLOCK_EXP_BIT         416u
#define TBS_BLOCK_EXP_WORD        13u
#define TBS_BLOCK_EXP_SHIFT       0u
#define TBS_BLOCK_EXP_MASK        0x0000001Fu

/* Bits [bit + width - 1 : bit] of a payload group, for widths up to 36 */
static inline uint64_t tbs_payload_bits(const uint32_t *words, unsigned bit, unsigned width)
{
    unsigned word = bit / 32u;
    unsigned shift = bit % 32u;
    uint64_t value = words[word] >> shift;

    if (shift + width > 32u) {
        value |= (uint64_t)words[word + 1u] << (32u - shift);
    }
    if (shift + width > 64u) {
        value |= (uint64_t)words[word + 2u] << (64u - shift);
    }
    return value & ((UINT64_C(1) << width) - 1u);
}

static inline int64_t tbs_sign_extend(uint64_t value, unsigned width)
{
    uint64_t sign = UINT64_C(1) << (width - 1u);

    return (value & sign) ? (int64_t)value - (int64_t)(sign << 1) : (int64_t)value;
}

/* Raw taps of one group */
static inline int64_t tbs_raw_tap_i(const uint32_t *group, unsigned tap)
{
    uint64_t bits = tbs_payload_bits(group, TBS_RAW_TAP_I_BIT(tap), TBS_RAW_VALUE_BITS);

    return tbs_sign_extend(bits, TBS_RAW_VALUE_BITS);
}

static inline int64_t tbs_raw_tap_q(const uint32_t *group, unsigned tap)
{
    uint64_t bits = tbs_payload_bits(group, TBS_RAW_TAP_Q_BIT(tap), TBS_RAW_VALUE_BITS);

    return tbs_sign_extend(bits, TBS_RAW_VALUE_BITS);
}

/* Fields of a per-tap float word */
static inline int32_t tbs_tap_float_mi(uint32_t word)
{
    return (int32_t)tbs_sign_extend((word & TBS_TAP_FLOAT_MI_MASK) >> TBS_TAP_FLOAT_MI_SHIFT,
                                    TBS_MANTISSA_BITS);
}

static inline int32_t tbs_tap_float_mq(uint32_t word)
{
    return (int32_t)tbs_sign_extend((word & TBS_TAP_FLOAT_MQ_MASK) >> TBS_TAP_FLOAT_MQ_SHIFT,
                                    TBS_MANTISSA_BITS);
}

static inline unsigned tbs_tap_float_exponent(uint32_t word)
{
    return (word & TBS_TAP_FLOAT_EXP_MASK) >> TBS_TAP_FLOAT_EXP_SHIFT;
}

/* Mantissas and exponent of one block-float group */
static inline int32_t tbs_block_tap_mi(const uint32_t *group, unsigned tap)
{
    uint64_t bits = tbs_payload_bits(group, TBS_BLOCK_TAP_MI_BIT(tap), TBS_MANTISSA_BITS);

    return (int32_t)tbs_sign_extend(bits, TBS_MANTISSA_BITS);
}

static inline int32_t tbs_block_tap_mq(const uint32_t *group, unsigned tap)
{
    uint64_t bits = tbs_payload_bits(group, TBS_BLOCK_TAP_MQ_BIT(tap), TBS_MANTISSA_BITS);

    return (int32_t)tbs_sign_extend(bits, TBS_MANTISSA_BITS);
}

static inline unsigned tbs_block_exponent(const uint32_t *group)
{
    return (group[TBS_BLOCK_EXP_WORD] & TBS_BLOCK_EXP_MASK) >> TBS_BLOCK_EXP_SHIFT;
}

/* Header flags */
#define TBS_FLAG_LOCK_LOST          (1u << 0)
#define TBS_FLAG_SAMPLE_GAP         (1u << 1)
#define TBS_FLAG_SLIPS              (1u << 2)
#define TBS_FLAG_CAPTURES_DROPPED   (1u << 3)
#define TBS_FLAG_RECORDS_DISCARDED  (1u << 4)
#define TBS_FLAG_BUS_ERROR          (1u << 5)
#define TBS_FLAG_TOA_NOT_COMPUTED   (1u << 6)
#define TBS_FLAG_FLOOR_NOT_APPLIED  (1u << 7)
#define TBS_FLAG_MISS_RUN           (1u << 8)

/* Time counts 1/64 chip, 128 counts a cycle */
#define TBS_TIME_COUNTS_PER_CHIP  64u
#define TBS_TIME_COUNTS_PER_CYCLE 128u

#endif /* TBS_REGS_H */
