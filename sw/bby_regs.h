/* Banbury-JB register map */
#ifndef BBY_REGS_H
#define BBY_REGS_H

#include <stdint.h>

/* ID: "BBJ" in bits 31:8, release major.minor in bits 7:4 and 3:0 */
#define BBY_ID_VALUE 0x42424A14u

/* Global registers */
#define BBY_ID             0x0000u
#define BBY_FRAME_PERIOD   0x0004u
#define BBY_FRAME_LOAD     0x0008u
#define BBY_FRAME_NOW      0x000Cu
/* ToD: read TOD_SEC_LO first, it latches the high word and the nanoseconds */
#define BBY_TOD_SEC_LO     0x0010u
#define BBY_TOD_SEC_HI     0x0014u
#define BBY_TOD_NSEC       0x0018u
#define BBY_STATUS         0x001Cu
#define BBY_FREE_CELLS     0x0020u
#define BBY_HIGH_WATER     0x0024u
#define BBY_IRQ_STATUS     0x0028u
#define BBY_IRQ_ENABLE     0x002Cu
#define BBY_STREAM_STOPPED 0x0030u
#define BBY_ECC_LOG        0x0034u
#define BBY_ECC_INJECT     0x0038u
#define BBY_ECC_STATUS     0x003Cu
#define BBY_REASSEMBLY     0x0040u
#define BBY_REASSEMBLY_TIMEOUT 0x0044u

/* Global reset values other than 0 */
#define BBY_FRAME_PERIOD_RESET   4915200u
#define BBY_FRAME_NOW_RESET      0x0000FFFFu
#define BBY_FREE_CELLS_RESET     8192u
#define BBY_STREAM_STOPPED_RESET 0x000000FFu
#define BBY_REASSEMBLY_TIMEOUT_RESET 49152u

#define BBY_FRAME_PERIOD_MIN   1024u
#define BBY_FRAME_PERIOD_MASK  0x00FFFFFFu
#define BBY_FRAME_LOAD_MASK    0x0000FFFFu
#define BBY_FRAME_NOW_MASK     0x0000FFFFu
#define BBY_TOD_SEC_HI_MASK    0x0000FFFFu
#define BBY_FREE_CELLS_MASK    0x00003FFFu
#define BBY_HIGH_WATER_MASK    0x00003FFFu
#define BBY_STREAM_STOPPED_MASK 0x000000FFu

/* STATUS */
#define BBY_STATUS_BUSY   (1u << 0)
#define BBY_STATUS_UPDATE (1u << 1)

/* IRQ_STATUS and IRQ_ENABLE */
#define BBY_IRQ_RADIO_RESET (1u << 0)
#define BBY_IRQ_ALIGN_ERROR (1u << 1)
#define BBY_IRQ_ARM_MISSED  (1u << 2)
#define BBY_IRQ_NO_CELL     (1u << 3)
#define BBY_IRQ_SATURATION  (1u << 4)
#define BBY_IRQ_LAST_GUARD  (1u << 5)
#define BBY_IRQ_UNCORRECTABLE (1u << 6)
#define BBY_IRQ_CORRECTED   (1u << 7)
#define BBY_IRQ_SWITCH_DONE (1u << 8)
#define BBY_IRQ_REASSEMBLY_DROP (1u << 9)
#define BBY_IRQ_ALL         0x3FFu

/* ECC_LOG: write BBY_ECC_LOG_VALID to clear, cell number = 2 x row + group */
#define BBY_ECC_LOG_SYNDROME_MASK 0x000001FFu
#define BBY_ECC_LOG_WORD_SHIFT    9
#define BBY_ECC_LOG_WORD_MASK     0x00000600u
#define BBY_ECC_LOG_ROW_SHIFT     11
#define BBY_ECC_LOG_ROW_MASK      0x007FF800u
#define BBY_ECC_LOG_GROUP         (1u << 23)
#define BBY_ECC_LOG_VALID         (1u << 31)

/* ECC_INJECT: an ARM write is refused while ARM reads 1 */
#define BBY_ECC_INJECT_BIT_A_SHIFT 0
#define BBY_ECC_INJECT_BIT_A_MASK  0x000000FFu
#define BBY_ECC_INJECT_BIT_B_SHIFT 8
#define BBY_ECC_INJECT_BIT_B_MASK  0x0000FF00u
#define BBY_ECC_INJECT_DOUBLE      (1u << 16)
#define BBY_ECC_INJECT_WORD_SHIFT  17
#define BBY_ECC_INJECT_WORD_MASK   0x00060000u
#define BBY_ECC_INJECT_CELL_SHIFT  19
#define BBY_ECC_INJECT_CELL_MASK   0x00F80000u
#define BBY_ECC_INJECT_PORT        (1u << 24)
#define BBY_ECC_INJECT_ARM         (1u << 31)
#define BBY_ECC_INJECT_BIT_MAX     136u
#define BBY_ECC_INJECT_CELL_MAX    23u

/* ECC_STATUS, write 1 to clear */
#define BBY_ECC_STATUS_INJECTED (1u << 0)
#define BBY_ECC_STATUS_MISSED   (1u << 1)

/* REASSEMBLY, written only while every stream is stopped */
#define BBY_REASSEMBLY_ENABLE (1u << 0)

/* REASSEMBLY_TIMEOUT in radio cycles */
#define BBY_REASSEMBLY_TIMEOUT_MIN  1024u
#define BBY_REASSEMBLY_TIMEOUT_MASK 0x00FFFFFFu

/* eAxC tables */
#define BBY_EAXC_PORTS   2u
#define BBY_EAXC_ENTRIES 16u
#define BBY_EAXC(port, entry) (0x0100u + 0x40u * (port) + 4u * (entry))

#define BBY_EAXC_ID_SHIFT     0
#define BBY_EAXC_ID_MASK      0x0000FFFFu
#define BBY_EAXC_STREAM_SHIFT 16
#define BBY_EAXC_STREAM_MASK  0x00070000u
#define BBY_EAXC_VALID        (1u << 31)

/* Coefficient sets */
#define BBY_COEF_SETS 8u
#define BBY_TAPS_MAX  48u
#define BBY_TAP_COUNT(set)  (0x0200u + 4u * (set))
#define BBY_COEF(set, tap)  (0x1000u + 0x100u * (set) + 4u * (tap))
#define BBY_TAP_COUNT_MASK  0x0000003Fu
#define BBY_COEF_MASK       0x0003FFFFu
#define BBY_COEF_SIGN       (1u << 17)

/* Stream registers */
#define BBY_STREAMS 8u
#define BBY_STREAM(stream, offset) (0x0400u + 0x40u * (stream) + (offset))

#define BBY_CFG            0x00u
#define BBY_EARLY_LIMIT    0x04u
#define BBY_LATE_LIMIT     0x08u
#define BBY_TIMING_ADVANCE 0x0Cu
#define BBY_ARM_FRAME      0x10u
#define BBY_GAIN           0x14u
#define BBY_ENABLE         0x18u
#define BBY_SSTATUS        0x1Cu
#define BBY_PENDING_CFG    0x20u
#define BBY_PENDING_GAIN   0x24u
#define BBY_SWITCH         0x28u

#define BBY_CFG_RESET          0x00000110u
#define BBY_CFG_RATE_SHIFT     0
#define BBY_CFG_RATE_MASK      0x00000003u
#define BBY_CFG_PACKING_SHIFT  2
#define BBY_CFG_PACKING_MASK   0x0000000Cu
#define BBY_CFG_L_SHIFT        4
#define BBY_CFG_L_MASK         0x000000F0u
#define BBY_CFG_M_SHIFT        8
#define BBY_CFG_M_MASK         0x00000F00u
#define BBY_CFG_COEF_SET_SHIFT 12
#define BBY_CFG_COEF_SET_MASK  0x00007000u
#define BBY_CFG_K_SHIFT        16
#define BBY_CFG_K_MASK         0x003F0000u
#define BBY_CFG_PHASE_SHIFT    24
#define BBY_CFG_PHASE_MASK     0x07000000u

#define BBY_RATE_122M88 0u
#define BBY_RATE_61M44  1u
#define BBY_RATE_30M72  2u

#define BBY_PACKING_16BIT 0u
#define BBY_PACKING_BFP9  1u
#define BBY_PACKING_BFP12 2u

#define BBY_LIMIT_MASK      0x00FFFFFFu
#define BBY_TIMING_ADVANCE_MASK 0x00FFFFFFu
#define BBY_LATE_MIN        2048u
#define BBY_D_ALIGN         64u
#define BBY_ARM_FRAME_MASK  0x0000FFFFu
#define BBY_GAIN_MASK       0x0003FFFFu
#define BBY_GAIN_UNITY      0x00020000u
#define BBY_GAIN_RESET      BBY_GAIN_UNITY

#define BBY_ENABLE_ON (1u << 0)

#define BBY_SSTATUS_RESET       0x00000001u
#define BBY_SSTATUS_STOPPED     (1u << 0)
#define BBY_SSTATUS_ALIGN_ERROR (1u << 1)
#define BBY_SSTATUS_ARM_MISSED  (1u << 2)
#define BBY_SSTATUS_SWITCH_DONE      (1u << 3)
#define BBY_SSTATUS_SWITCH_CANCELLED (1u << 4)

/* Hitless switch: PENDING_CFG uses the rate, L, M, coefficient set and phase fields of CFG */
#define BBY_PENDING_CFG_RESET  0x00000110u
#define BBY_PENDING_CFG_MASK   (BBY_CFG_RATE_MASK | BBY_CFG_L_MASK | BBY_CFG_M_MASK | \
                                BBY_CFG_COEF_SET_MASK | BBY_CFG_PHASE_MASK)
#define BBY_PENDING_GAIN_RESET BBY_GAIN_UNITY
#define BBY_SWITCH_FRAME_MASK  0x0000FFFFu
#define BBY_SWITCH_ARM         (1u << 31)

/* Counters, 48 bits: read the low word first, it latches the high word */
#define BBY_STREAM_COUNTER(stream, counter) (0x2000u + 0x100u * (stream) + 8u * (counter))
#define BBY_PORT_COUNTER(port, outcome)     (0x2800u + 0x40u * (port) + 8u * (outcome))
#define BBY_COUNTER_HIGH 4u
#define BBY_COUNTER_HIGH_MASK 0x0000FFFFu

#define BBY_COUNT_ON_TIME    0u
#define BBY_COUNT_EARLY      1u
#define BBY_COUNT_LATE       2u
#define BBY_COUNT_DUPLICATE  3u
#define BBY_COUNT_OUTSIDE    4u
#define BBY_COUNT_DISABLED   5u
#define BBY_COUNT_MISPLACED  6u
#define BBY_COUNT_ZERO_FILL  7u
#define BBY_COUNT_DISCARDED  8u
#define BBY_COUNT_LAST_GUARD 9u
#define BBY_COUNT_SATURATED  10u
#define BBY_COUNT_ALIGN      11u
#define BBY_COUNT_ECC_ZEROED 12u
#define BBY_COUNT_REASSEMBLED 13u
#define BBY_COUNT_FRAGMENTS_DROPPED 14u
#define BBY_COUNT_ENTRIES_DROPPED 15u
#define BBY_STREAM_COUNTERS  16u

#define BBY_OUTCOME_ACCEPTED     0u
#define BBY_OUTCOME_BAD_FCS      1u
#define BBY_OUTCOME_MALFORMED    2u
#define BBY_OUTCOME_UNKNOWN_EAXC 3u
#define BBY_OUTCOME_FRAGMENTED   4u
#define BBY_OUTCOME_NO_CELL      5u
#define BBY_OUTCOME_NOT_ECPRI    6u
#define BBY_PORT_COUNTERS        7u

/* Buffer words read with a corrected or an uncorrectable error */
#define BBY_CORRECTED     0x2900u
#define BBY_UNCORRECTABLE 0x2908u

/* Coefficient as a signed value */
static inline int32_t bby_coef_value(uint32_t word)
{
    word &= BBY_COEF_MASK;
    return (int32_t)(word ^ BBY_COEF_SIGN) - (int32_t)BBY_COEF_SIGN;
}

#endif
