/* Bellatrix-OFDM receiver register map, byte offsets from the block's base address */
#ifndef BLX_OFDM_RX_REGS_H
#define BLX_OFDM_RX_REGS_H

#define BLX_ID_VALUE            0x424C5852u
#define BLX_VERSION_VALUE       0x00010000u
#define BLX_MAP_SIZE            0x1000u

/* Global page */
#define BLX_ID                  0x000u
#define BLX_VERSION             0x004u
#define BLX_VERSION_MINOR_MASK  0x0000FFFFu
#define BLX_VERSION_MINOR_SHIFT 0
#define BLX_VERSION_MAJOR_MASK  0xFFFF0000u
#define BLX_VERSION_MAJOR_SHIFT 16

#define BLX_BUILD               0x008u
#define BLX_BUILD_LINKS_MASK    0x000000FFu
#define BLX_BUILD_LINKS_SHIFT   0
#define BLX_BUILD_ANTENNAS_MASK 0x00000300u
#define BLX_BUILD_ANTENNAS_SHIFT 8
#define BLX_BUILD_SINGLE_VALUE  0x00000120u
#define BLX_BUILD_DIVERSITY_VALUE 0x00000210u

#define BLX_SCRATCH             0x00Cu

#define BLX_GLOBAL_STATUS       0x010u
#define BLX_GLOBAL_STATUS_INIT_DONE_MASK  0x00000001u
#define BLX_GLOBAL_STATUS_INIT_DONE_SHIFT 0

/* Bit k is link k */
#define BLX_IRQ_SUMMARY         0x014u

#define BLX_NUM_STREAMS         32u
#define BLX_SAMPLE_COUNT(s)     (0x080u + 4u * (unsigned)(s))

/* Link pages */
#define BLX_LINK_BASE           0x100u
#define BLX_LINK_STRIDE         0x040u
#define BLX_MAX_LINKS           32u
#define BLX_LINK_REG(k, offset) (BLX_LINK_BASE + BLX_LINK_STRIDE * (unsigned)(k) + (offset))

/* Link page offsets */
#define BLX_CFG                 0x00u
#define BLX_GAIN                0x04u
#define BLX_CFG_ACTIVE          0x08u
#define BLX_GAIN_ACTIVE         0x0Cu
#define BLX_BOUNDARY_A          0x10u
#define BLX_BOUNDARY_B          0x14u
#define BLX_START_HOP           0x18u
#define BLX_SEED                0x1Cu
#define BLX_COMMAND             0x20u
#define BLX_STATUS              0x24u
#define BLX_SEARCH_COUNT        0x28u
#define BLX_EVENT_COUNT         0x2Cu
#define BLX_QUALITY             0x30u
#define BLX_IRQ_STATUS          0x34u
#define BLX_IRQ_ENABLE          0x38u
#define BLX_ERASE_CFG           0x3Cu

/* Erasure page, one word per link in each array */
#define BLX_ERASE_ACTIVE(k)     (0x900u + 4u * (unsigned)(k))
#define BLX_ERASE_COUNT(k)      (0x980u + 4u * (unsigned)(k))

/* Hop-set page, one word per link in each array */
#define BLX_NEXT_SET_LO(k)      (0xB80u + 4u * (unsigned)(k))
#define BLX_NEXT_SET_ARM(k)     (0xC00u + 4u * (unsigned)(k))
#define BLX_START_SET_LO(k)     (0xC80u + 4u * (unsigned)(k))
#define BLX_START_SET_HI(k)     (0xD00u + 4u * (unsigned)(k))
#define BLX_ACTIVE_SET_LO(k)    (0xD80u + 4u * (unsigned)(k))
#define BLX_ACTIVE_SET_HI(k)    (0xE00u + 4u * (unsigned)(k))

/* CFG and CFG_ACTIVE */
#define BLX_CFG_MOD16_MASK              0x00000001u
#define BLX_CFG_MOD16_SHIFT             0
#define BLX_CFG_SMOOTH_EN_MASK          0x00000002u
#define BLX_CFG_SMOOTH_EN_SHIFT         1
#define BLX_CFG_SMOOTH_SHIFT_MASK       0x00000070u
#define BLX_CFG_SMOOTH_SHIFT_SHIFT      4
#define BLX_CFG_MISS_LIMIT_MASK         0x00000F00u
#define BLX_CFG_MISS_LIMIT_SHIFT        8
#define BLX_CFG_ACQ_THRESHOLD_MASK      0x00FF0000u
#define BLX_CFG_ACQ_THRESHOLD_SHIFT     16
#define BLX_CFG_TRACK_EN_MASK           0x01000000u
#define BLX_CFG_TRACK_EN_SHIFT          24
#define BLX_CFG_TRACK_SHIFT_MASK        0x70000000u
#define BLX_CFG_TRACK_SHIFT_SHIFT       28
#define BLX_CFG_RESET                   0x00660420u

/* GAIN and GAIN_ACTIVE, unsigned Q4.8 */
#define BLX_GAIN_A_MASK                 0x00000FFFu
#define BLX_GAIN_A_SHIFT                0
#define BLX_GAIN_B_MASK                 0x0FFF0000u
#define BLX_GAIN_B_SHIFT                16
#define BLX_GAIN_ONE                    0x100u
#define BLX_GAIN_RESET                  0x01000100u

/* ERASE_CFG and ERASE_ACTIVE */
#define BLX_ERASE_EN_MASK               0x00000001u
#define BLX_ERASE_EN_SHIFT              0
#define BLX_ERASE_BIN_SHIFT_MASK        0x00000070u
#define BLX_ERASE_BIN_SHIFT_SHIFT       4
#define BLX_ERASE_BURST_SHIFT_MASK      0x00000700u
#define BLX_ERASE_BURST_SHIFT_SHIFT     8
#define BLX_ERASE_CFG_RESET             0x00000340u

/* START_HOP */
#define BLX_START_HOP_HOP_MASK          0x0000FFFFu
#define BLX_START_HOP_HOP_SHIFT         0

/* COMMAND */
#define BLX_COMMAND_CMD_MASK            0x00000003u
#define BLX_COMMAND_CMD_SHIFT           0
#define BLX_CMD_NONE                    0u
#define BLX_CMD_START                   1u
#define BLX_CMD_STOP                    2u
#define BLX_CMD_COLD                    3u

/* STATUS */
#define BLX_STATUS_IDLE_MASK            0x00000001u
#define BLX_STATUS_IDLE_SHIFT           0
#define BLX_STATUS_RUNNING_MASK         0x00000002u
#define BLX_STATUS_RUNNING_SHIFT        1
#define BLX_STATUS_LOCKED_MASK          0x00000004u
#define BLX_STATUS_LOCKED_SHIFT         2
#define BLX_STATUS_COLD_MASK            0x00000008u
#define BLX_STATUS_COLD_SHIFT           3
#define BLX_STATUS_SKEW_ERROR_MASK      0x00000010u
#define BLX_STATUS_SKEW_ERROR_SHIFT     4
#define BLX_STATUS_TRK_LOCKED_MASK      0x00000020u
#define BLX_STATUS_TRK_LOCKED_SHIFT     5
#define BLX_STATUS_BUSY_MASK            0x00000040u
#define BLX_STATUS_BUSY_SHIFT           6
#define BLX_STATUS_EPOCH_MASK           0x00000F00u
#define BLX_STATUS_EPOCH_SHIFT          8
#define BLX_STATUS_HOP_MASK             0xFFFF0000u
#define BLX_STATUS_HOP_SHIFT            16

/* SEARCH_COUNT */
#define BLX_SEARCH_COUNT_HITS_MASK      0x0000FFFFu
#define BLX_SEARCH_COUNT_HITS_SHIFT     0
#define BLX_SEARCH_COUNT_MISSES_MASK    0xFFFF0000u
#define BLX_SEARCH_COUNT_MISSES_SHIFT   16

/* Counters stop here until a start clears them */
#define BLX_COUNTER_MAX                 0xFFFFu

/* EVENT_COUNT */
#define BLX_EVENT_COUNT_DROPPED_MASK    0x0000FFFFu
#define BLX_EVENT_COUNT_DROPPED_SHIFT   0
#define BLX_EVENT_COUNT_LATE_MASK       0xFFFF0000u
#define BLX_EVENT_COUNT_LATE_SHIFT      16

/* ERASE_COUNT */
#define BLX_ERASE_COUNT_BINS_MASK       0x0000FFFFu
#define BLX_ERASE_COUNT_BINS_SHIFT      0
#define BLX_ERASE_COUNT_BURSTS_MASK     0xFFFF0000u
#define BLX_ERASE_COUNT_BURSTS_SHIFT    16

/* QUALITY */
#define BLX_QUALITY_SNR_MASK            0x0000FFFFu
#define BLX_QUALITY_SNR_SHIFT           0
#define BLX_QUALITY_EVM_MASK            0xFFFF0000u
#define BLX_QUALITY_EVM_SHIFT           16

/* NEXT_SET_ARM, START_SET_HI and ACTIVE_SET_HI */
#define BLX_SET_HI_MASK                 0x000000FFu
#define BLX_SET_HI_SHIFT                0
#define BLX_NEXT_SET_ARM_INSTANT_MASK   0xFFFF0000u
#define BLX_NEXT_SET_ARM_INSTANT_SHIFT  16
#define BLX_ACTIVE_SET_HI_SIZE_MASK     0x00003F00u
#define BLX_ACTIVE_SET_HI_SIZE_SHIFT    8
#define BLX_ACTIVE_SET_HI_ARMED_MASK    0x00010000u
#define BLX_ACTIVE_SET_HI_ARMED_SHIFT   16
#define BLX_ACTIVE_SET_HI_REFUSAL_MASK  0x00060000u
#define BLX_ACTIVE_SET_HI_REFUSAL_SHIFT 17
#define BLX_SET_REFUSAL_NONE            0u
#define BLX_SET_REFUSAL_SIZE            1u
#define BLX_SET_REFUSAL_INSTANT         2u
#define BLX_SET_REFUSAL_START           3u

/* IRQ_STATUS and IRQ_ENABLE */
#define BLX_IRQ_SEARCH_MISS_MASK        0x00000001u
#define BLX_IRQ_SEARCH_MISS_SHIFT       0
#define BLX_IRQ_WENT_COLD_MASK          0x00000002u
#define BLX_IRQ_WENT_COLD_SHIFT         1
#define BLX_IRQ_DROPPED_MASK            0x00000004u
#define BLX_IRQ_DROPPED_SHIFT           2
#define BLX_IRQ_RETUNE_LATE_MASK        0x00000008u
#define BLX_IRQ_RETUNE_LATE_SHIFT       3
#define BLX_IRQ_SKEW_ERROR_MASK         0x00000010u
#define BLX_IRQ_SKEW_ERROR_SHIFT        4
#define BLX_IRQ_BURST_MASK              0x00000020u
#define BLX_IRQ_BURST_SHIFT             5
#define BLX_IRQ_SET_REFUSED_MASK        0x00000040u
#define BLX_IRQ_SET_REFUSED_SHIFT       6
#define BLX_IRQ_ALL_MASK                0x0000007Fu

/* LLR stream TUSER, the same on every beat of a packet */
#define BLX_LLR_USER_LINK_MASK          0x0000001Fu
#define BLX_LLR_USER_LINK_SHIFT         0
#define BLX_LLR_USER_SYMBOL_MASK        0x000001E0u
#define BLX_LLR_USER_SYMBOL_SHIFT       5
#define BLX_LLR_USER_HOP_MASK           0x01FFFE00u
#define BLX_LLR_USER_HOP_SHIFT          9
#define BLX_LLR_USER_MOD16_MASK         0x02000000u
#define BLX_LLR_USER_MOD16_SHIFT        25
#define BLX_LLR_USER_ACQ_MISS_MASK      0x04000000u
#define BLX_LLR_USER_ACQ_MISS_SHIFT     26
#define BLX_LLR_USER_DROPPED_MASK       0x08000000u
#define BLX_LLR_USER_DROPPED_SHIFT      27

/* LLR stream TDATA, LLR i of a beat in bits 6i+5 to 6i */
#define BLX_LLRS_PER_BEAT               10u
#define BLX_LLR_BITS                    6u
#define BLX_LLR_BEATS_QPSK              4u
#define BLX_LLR_BEATS_QAM16             8u
#define BLX_LLR_BEATS_DROPPED           1u

/* Retune stream TDATA */
#define BLX_RETUNE_LINK_MASK            0x0000001Fu
#define BLX_RETUNE_LINK_SHIFT           0
#define BLX_RETUNE_FREQ_MASK            0x000007E0u
#define BLX_RETUNE_FREQ_SHIFT           5
#define BLX_RETUNE_HOP_MASK             0x07FFF800u
#define BLX_RETUNE_HOP_SHIFT            11
#define BLX_RETUNE_FREQ_MHZ(i)          (2402u + 2u * (unsigned)(i))

#endif
