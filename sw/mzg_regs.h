/* Register map of the Merzig-BDT trigger decision block, byte offsets from its APB base. */
#ifndef MZG_REGS_H
#define MZG_REGS_H

#include <stdint.h>

/* BLOCK */
#define MZG_ID                      0x0000u
#define MZG_ID_VALUE                0x4D5A4742u
#define MZG_VERSION                 0x0004u
#define MZG_VERSION_VALUE           0x00010004u
#define MZG_VERSION_MAJOR_SHIFT     16u
#define MZG_VERSION_MINOR_MASK      0x0000FFFFu
#define MZG_LATENCY                 0x0008u
#define MZG_LATENCY_L_MASK          0x000000FFu
#define MZG_LATENCY_D_SHIFT         8u
#define MZG_LATENCY_D_MASK          0x0000FF00u

/* TIMING */
#define MZG_ORBIT_LEN               0x0010u
#define MZG_ORBIT_LEN_RESET         3564u
#define MZG_ALIGN_DEPTH             0x0014u
#define MZG_ALIGN_DEPTH_MAX         8u
#define MZG_TIMING_STATUS           0x0018u
#define MZG_TIMING_STATUS_RUNNING   (1u << 0)
#define MZG_TIMING_STATUS_ARMED     (1u << 1)
#define MZG_TIMING_STATUS_DEPTH_SHIFT 4u
#define MZG_TIMING_STATUS_DEPTH_MASK  0x000000F0u
#define MZG_TIMING_STATUS_ORBIT_SHIFT 16u
#define MZG_TIMING_STATUS_ORBIT_MASK  0x0FFF0000u
#define MZG_CROSSING                0x001Cu
#define MZG_ORBIT_COUNT             0x0020u

/* LANES */
#define MZG_LANE_MASK0              0x0030u
#define MZG_LANE_MASK1              0x0034u
#define MZG_LANE_LOCK0              0x0038u
#define MZG_LANE_LOCK1              0x003Cu
#define MZG_LANE_SKEW_ERR0          0x0040u
#define MZG_LANE_SKEW_ERR1          0x0044u
#define MZG_LANE_SKEW(w)            (0x0050u + 4u * (uint32_t)(w))

/* THRESHOLDS */
#define MZG_SEED_THR                0x0070u
#define MZG_NOISE_THR               0x0074u
#define MZG_HT_THR                  0x0078u
#define MZG_WP_SEL                  0x007Cu

/* SECOND LIST AND OBJECT SPLIT */
#define MZG_WP_MASK1                0x00C0u
#define MZG_WP_MASK1_MASK           0x0000000Fu
#define MZG_OBJ_SPLIT               0x00C4u
#define MZG_OBJ_SPLIT_MASK          0x0000000Fu
#define MZG_OBJ_SPLIT_MAX           12u

/* JETS */
#define MZG_JET_SEED_THR            0x00C8u
#define MZG_JET_SEED_THR_MASK       0x00000FFFu
#define MZG_JET_SEED_THR_RESET      1u
#define MZG_JET_PU_EN               0x00CCu
#define MZG_JET_PU_EN_ON            (1u << 0)
#define MZG_JET_PU_EN_RESET         0u
#define MZG_JET_HT_THR              0x00D0u
#define MZG_JET_HT_THR_MASK         0x0000FFFFu
#define MZG_JET_HT_THR_RESET        0u

/* PILEUP */
#define MZG_PU_TOWER_THR            0x00D4u
#define MZG_PU_TOWER_THR_MASK       0x000003FFu
#define MZG_PU_TOWER_THR_RESET      1u
#define MZG_PU_RING_MASK            0x00D8u
#define MZG_PU_RING_MASK_MASK       0x00FFFFFFu
#define MZG_PU_RING_MASK_RESET      0x00FFFFFFu

/* STATUS AND INTERRUPTS */
#define MZG_STATUS                  0x0080u
#define MZG_IRQ_ENABLE              0x0084u
#define MZG_STATUS_TAG_ERR          (1u << 0)
#define MZG_STATUS_MISPLACED_MARKER (1u << 1)
#define MZG_STATUS_BAD_FRAME        (1u << 2)
#define MZG_STATUS_LOCK_LOST        (1u << 3)
#define MZG_STATUS_CLUSTER_OVERFLOW (1u << 4)
#define MZG_STATUS_SORTER_OVERFLOW  (1u << 5)
#define MZG_STATUS_SKEW_ERR         (1u << 6)
#define MZG_STATUS_SEAL_FAIL        (1u << 7)
#define MZG_STATUS_SWAP_FIRED       (1u << 8)
#define MZG_STATUS_CAPTURE_DONE     (1u << 9)
#define MZG_STATUS_PLAYBACK_DONE    (1u << 10)
#define MZG_STATUS_TEST_ENABLE_IGNORED (1u << 11)
#define MZG_STATUS_SEAL_FAIL1       (1u << 12)
#define MZG_STATUS_SWAP_FIRED1      (1u << 13)
#define MZG_STATUS_SORTER_OVERFLOW1 (1u << 14)
#define MZG_STATUS_JET_OVERFLOW     (1u << 15)
#define MZG_STATUS_MODEL_CORRECTED  (1u << 16)
#define MZG_STATUS_MODEL_CORRECTED1 (1u << 17)
#define MZG_STATUS_ALL              0x0003FFFFu
#define MZG_TAG_ERR_COUNT           0x0088u
#define MZG_MISPLACED_MARKER_COUNT  0x008Cu
#define MZG_COUNTER_CLEAR           0x0090u
#define MZG_COUNTER_CLEAR_LANE      (1u << 0)
#define MZG_COUNTER_CLEAR_TAG       (1u << 1)
#define MZG_COUNTER_CLEAR_RATE      (1u << 2)
#define MZG_RATE_COUNTS             8u
#define MZG_RATE_COUNT(k)           (0x00A0u + 4u * (uint32_t)(k))
#define MZG_RATE_COUNT1(k)          MZG_RATE_COUNT(4u + (uint32_t)(k))

/* CALIBRATION WINDOW */
#define MZG_CALIB_FACTOR(ring, bin) (0x1000u + 4u * (16u * (uint32_t)(ring) + (uint32_t)(bin)))
#define MZG_CALIB_FACTOR_ONE        512u
#define MZG_BIN_EDGE(i)             (0x1800u + 4u * (uint32_t)(i))

/* PILEUP WINDOW */
#define MZG_PU_EDGES                7u
#define MZG_PU_EDGE(i)              (0x3000u + 4u * (uint32_t)(i))
#define MZG_PU_EDGE_MASK            0x000003FFu
#define MZG_PU_EDGE_RESET(i)        (96u * ((uint32_t)(i) + 1u))
#define MZG_PU_LAST                 0x3020u
#define MZG_PU_LAST_N_SHIFT         0u
#define MZG_PU_LAST_N_MASK          0x000003FFu
#define MZG_PU_LAST_BIN_SHIFT       12u
#define MZG_PU_LAST_BIN_MASK        0x00007000u
#define MZG_PU_LAST_CROSSING_SHIFT  16u
#define MZG_PU_LAST_CROSSING_MASK   0x0FFF0000u
#define MZG_PU_RINGS                24u
#define MZG_PU_BINS                 8u
#define MZG_PU_OFFSET(ring, bin)    (0x3400u + 4u * (8u * (uint32_t)(ring) + (uint32_t)(bin)))
#define MZG_PU_OFFSET_MASK          0x000000FFu
#define MZG_PU_OFFSET_RESET         0u

/* COUNTER WINDOW */
#define MZG_CLASS_LOST              0u
#define MZG_CLASS_SLIPPED           1u
#define MZG_CLASS_STALE             2u
#define MZG_CLASS_REPEATED          3u
#define MZG_CLASS_CORRUPTED         4u
#define MZG_LANE_ERR_COUNT(lane, c) (0x2000u + 4u * (8u * (uint32_t)(lane) + (uint32_t)(c)))

/* MODEL WINDOW */
#define MZG_MODEL_TREES             32u
#define MZG_MODEL_NODES_PER_TREE    31u
#define MZG_MODEL_LEAVES_PER_TREE   32u
#define MZG_MODEL_IMAGE_WORDS       2020u
#define MZG_MODEL_NODE(t, n)        (0x4000u + 4u * (31u * (uint32_t)(t) + (uint32_t)(n)))
#define MZG_MODEL_WP(k)             (0x4F80u + 4u * (uint32_t)(k))
#define MZG_MODEL_LEAF(t, l)        (0x5000u + 4u * (32u * (uint32_t)(t) + (uint32_t)(l)))
#define MZG_MODEL_STATUS            0x6000u
#define MZG_MODEL_STATUS_ACTIVE_BANK  (1u << 0)
#define MZG_MODEL_STATUS_ACTIVE_VALID (1u << 1)
#define MZG_MODEL_STATUS_SEALED       (1u << 2)
#define MZG_MODEL_STATUS_CHECK_BUSY   (1u << 3)
#define MZG_MODEL_STATUS_CHECK_PASS   (1u << 4)
#define MZG_MODEL_STATUS_CHECK_FAIL   (1u << 5)
#define MZG_MODEL_STATUS_SWAP_PENDING (1u << 6)
#define MZG_MODEL_STATUS_WRITE_LOCK   (1u << 7)
#define MZG_MODEL_EXPECTED_CRC      0x6004u
#define MZG_MODEL_CHECK             0x6008u
#define MZG_MODEL_COMPUTED_CRC      0x600Cu
#define MZG_MODEL_SWAP              0x6010u
#define MZG_MODEL_SWAP_CROSSING_MASK  0x00000FFFu
#define MZG_MODEL_SWAP_ENSEMBLE0      (1u << 16)
#define MZG_MODEL_SWAP_ENSEMBLE1      (1u << 17)
#define MZG_MODEL_SWAP_CANCEL         (1u << 31)
#define MZG_MODEL_CANCEL            0x6014u
#define MZG_MODEL_SCRUB             0x6020u
#define MZG_MODEL_SCRUB_ENABLE        (1u << 0)
#define MZG_MODEL_SCRUB_WORD_SHIFT    16u
#define MZG_MODEL_SCRUB_WORD_MASK     0x07FF0000u
#define MZG_MODEL_SCRUB_BANK          (1u << 27)
#define MZG_MODEL_SCRUB_RESET         0x00000001u
#define MZG_MODEL_SCRUB_COUNT       0x6024u
#define MZG_MODEL_SCRUB_COUNT_MASK    0x0000FFFFu
#define MZG_MODEL_SCRUB_LAST        0x6028u
#define MZG_MODEL_SCRUB_LAST_ITEM_MASK    0x000007FFu
#define MZG_MODEL_SCRUB_LAST_BANK         (1u << 11)
#define MZG_MODEL_SCRUB_LAST_STATE        (1u << 12)
#define MZG_MODEL_SCRUB_LAST_COPIES_SHIFT 16u
#define MZG_MODEL_SCRUB_LAST_COPIES_MASK  0x00070000u
#define MZG_MODEL_SCRUB_LAST_EVENT        (1u << 30)
#define MZG_MODEL_SCRUB_LAST_MORE         (1u << 31)
#define MZG_MODEL_INJECT            0x602Cu
#define MZG_MODEL_INJECT_ITEM_MASK    0x000007FFu
#define MZG_MODEL_INJECT_BANK         (1u << 11)
#define MZG_MODEL_INJECT_BIT_SHIFT    16u
#define MZG_MODEL_INJECT_BIT_MASK     0x001F0000u
#define MZG_MODEL_INJECT_COPY_SHIFT   24u
#define MZG_MODEL_INJECT_COPY_MASK    0x03000000u
#define MZG_MODEL_INJECT_STATE        (1u << 31)
#define MZG_MODEL_INJECT_WORD(bank, word, bit, copy) \
  (((uint32_t)(bank) != 0u ? MZG_MODEL_INJECT_BANK : 0u) | ((uint32_t)(word) & 0x7FFu) | \
   (((uint32_t)(bit) & 0x1Fu) << 16) | (((uint32_t)(copy) & 0x3u) << 24))
#define MZG_MODEL_INJECT_STATE_ITEM(code, bit, copy) \
  (MZG_MODEL_INJECT_STATE | ((uint32_t)(code) & 0x7FFu) | (((uint32_t)(bit) & 0x1Fu) << 16) | \
   (((uint32_t)(copy) & 0x3u) << 24))
#define MZG_MODEL_COPIES            3u
#define MZG_MODEL_SCRUB_PASS_CYCLES 4040u
#define MZG_NODE_CLASS              (1u << 20)
#define MZG_WP_THRESHOLD_MASK       0x0001FFFFu
#define MZG_WP_SCORE_SELECT         (1u << 17)

/* STATE CODES OF MODEL_INJECT AND MODEL_SCRUB_LAST */
#define MZG_MODEL_STATE_ACTIVE_BANK   0u
#define MZG_MODEL_STATE_ACTIVE_VALID  1u
#define MZG_MODEL_STATE_SEALED        2u
#define MZG_MODEL_STATE_SWAP_PENDING  3u
#define MZG_MODEL_STATE_TARGET        4u
#define MZG_MODEL_STATE_SCRUB_ENABLE  5u
#define MZG_MODEL_STATE_SCRUB_POINTER 6u

/* ENSEMBLE-1 MODEL WINDOW, same fields as ensemble 0 */
#define MZG_MODEL1_NODE(t, n)       (0xA000u + 4u * (31u * (uint32_t)(t) + (uint32_t)(n)))
#define MZG_MODEL1_WP(k)            (0xAF80u + 4u * (uint32_t)(k))
#define MZG_MODEL1_LEAF(t, l)       (0xB000u + 4u * (32u * (uint32_t)(t) + (uint32_t)(l)))
#define MZG_MODEL1_STATUS           0x7000u
#define MZG_MODEL1_EXPECTED_CRC     0x7004u
#define MZG_MODEL1_CHECK            0x7008u
#define MZG_MODEL1_COMPUTED_CRC     0x700Cu
#define MZG_MODEL1_SCRUB            0x7020u
#define MZG_MODEL1_SCRUB_COUNT      0x7024u
#define MZG_MODEL1_SCRUB_LAST       0x7028u
#define MZG_MODEL1_INJECT           0x702Cu

/* MONITOR WINDOW */
#define MZG_MON_BASE                0x8000u
#define MZG_MON_IN_SLOTS            8u
#define MZG_MON_SLOTS               11u
#define MZG_MON_CROSSINGS           128u
#define MZG_MON_SLOT_WORDS          1152u
#define MZG_MON_MODE                0x8000u
#define MZG_MON_ARM                 0x8004u
#define MZG_MON_ARM_CROSSING_MASK   0x00000FFFu
#define MZG_MON_ARM_SLOTS_SHIFT     16u
#define MZG_MON_ARM_SLOTS_MASK      0x07FF0000u
#define MZG_MON_STOP                0x8008u
#define MZG_MON_WINDOW              0x800Cu
#define MZG_MON_LANE(s)             (0x8020u + 4u * (uint32_t)(s))
#define MZG_MON_SLOT_STATUS(s)      (0x8040u + 4u * (uint32_t)(s))
#define MZG_MON_SLOT_STATE_MASK     0x00000003u
#define MZG_MON_SLOT_IDLE           0u
#define MZG_MON_SLOT_ARMED          1u
#define MZG_MON_SLOT_CAPTURING      2u
#define MZG_MON_SLOT_PLAYING        3u
#define MZG_MON_SLOT_DONE           (1u << 2)
#define MZG_MON_SLOT_COUNT_SHIFT    16u
#define MZG_MON_SLOT_COUNT_MASK     0x07FF0000u
#define MZG_MON_SLOT_WINDOW         0xC000u
#define MZG_MON_DATA(a)             (0xC000u + 8u * (uint32_t)(a))
#define MZG_MON_FLAGS(a)            (0xC004u + 8u * (uint32_t)(a))
#define MZG_MON_FLAGS_VALID         (1u << 0)
#define MZG_MON_FLAGS_SOF           (1u << 1)

#define MZG_NODE_WORD(feature, threshold) ((((uint32_t)(feature) & 0xFu) << 16) | ((uint32_t)(threshold) & 0xFFFFu))

#endif
