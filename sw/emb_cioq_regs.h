/* Embrun-CIOQ register map */

#ifndef EMB_CIOQ_REGS_H
#define EMB_CIOQ_REGS_H

#include <stdint.h>

/* Offsets from the block base, in bytes */
#define EMB_CIOQ_ID_OFFSET             0x000u
#define EMB_CIOQ_BUILD_OFFSET          0x004u
#define EMB_CIOQ_CTRL_OFFSET           0x008u
#define EMB_CIOQ_SLOT_OFFSET           0x00Cu
#define EMB_CIOQ_STATS_PORT_OFFSET     0x010u
#define EMB_CIOQ_IRQ_STATUS_OFFSET     0x014u
#define EMB_CIOQ_IRQ_ENABLE_OFFSET     0x018u
#define EMB_CIOQ_FLUSH_PORTS_OFFSET    0x01Cu
#define EMB_CIOQ_ERR_LOG_OFFSET        0x020u
#define EMB_CIOQ_ERR_ADDR_OFFSET       0x024u
#define EMB_CIOQ_ERR_SYNDROME_OFFSET   0x028u
#define EMB_CIOQ_FLUSH_OUTPUTS_OFFSET  0x02Cu
#define EMB_CIOQ_PLANE_STATUS_OFFSET   0x030u
#define EMB_CIOQ_PORT_DISABLE_OFFSET   0x040u
#define EMB_CIOQ_PORT_DISCARD_OFFSET   0x044u
#define EMB_CIOQ_PORT_IN_DRAINED_OFFSET  0x048u
#define EMB_CIOQ_PORT_OUT_DRAINED_OFFSET 0x04Cu

#define EMB_CIOQ_THRESH_COUNT_OFFSET   0x100u
#define EMB_CIOQ_THRESH0_OFFSET        0x104u
#define EMB_CIOQ_THRESH1_OFFSET        0x108u
#define EMB_CIOQ_THRESH2_OFFSET        0x10Cu
#define EMB_CIOQ_THRESH3_OFFSET        0x110u
#define EMB_CIOQ_CAPS_OFFSET           0x114u
#define EMB_CIOQ_ADMIT_SHIFT_OFFSET    0x118u
#define EMB_CIOQ_CREDIT_RESERVE_OFFSET 0x11Cu
#define EMB_CIOQ_XOFF_LEVEL_OFFSET     0x120u
#define EMB_CIOQ_XON_LEVEL_OFFSET      0x124u
#define EMB_CIOQ_AGE_LIMIT_OFFSET      0x128u
#define EMB_CIOQ_EGRESS_MODE_OFFSET    0x12Cu
#define EMB_CIOQ_QUANTUM_OFFSET        0x130u
#define EMB_CIOQ_PLANE_FENCE_OFFSET    0x134u
#define EMB_CIOQ_WEIGHT_OFFSET         0x138u
#define EMB_CIOQ_WAIT_THRESH0_OFFSET   0x13Cu
#define EMB_CIOQ_WAIT_THRESH1_OFFSET   0x140u
#define EMB_CIOQ_WAIT_THRESH2_OFFSET   0x144u
#define EMB_CIOQ_WAIT_THRESH3_OFFSET   0x148u

/* Active copies keep the shadow layout at this distance */
#define EMB_CIOQ_ACTIVE_DELTA          0x100u
#define EMB_CIOQ_ACTIVE_OFFSET(shadow_offset) ((shadow_offset) + EMB_CIOQ_ACTIVE_DELTA)

#define EMB_CIOQ_THRESH_OFFSET(k)      (EMB_CIOQ_THRESH0_OFFSET + 4u * (uint32_t)(k))
#define EMB_CIOQ_NUM_THRESH            4u
#define EMB_CIOQ_WAIT_THRESH_OFFSET(k) (EMB_CIOQ_WAIT_THRESH0_OFFSET + 4u * (uint32_t)(k))

/* Per-port drop counters */
#define EMB_CIOQ_DROP_BASE             0x400u
#define EMB_CIOQ_DROP_STRIDE           0x20u
#define EMB_CIOQ_DROP_CRC              0x00u
#define EMB_CIOQ_DROP_DEST             0x04u
#define EMB_CIOQ_DROP_FRAMING          0x08u
#define EMB_CIOQ_DROP_ADMIT0           0x0Cu
#define EMB_CIOQ_DROP_ADMIT(cls)       (EMB_CIOQ_DROP_ADMIT0 + 4u * (uint32_t)(cls))
#define EMB_CIOQ_DROP_FLUSH            0x1Cu
#define EMB_CIOQ_NUM_CLASSES           4u

/* Return the offset of one drop counter of a port */
static inline uint32_t emb_cioq_drop_offset(uint32_t port, uint32_t counter)
{
    return EMB_CIOQ_DROP_BASE + EMB_CIOQ_DROP_STRIDE * port + counter;
}

/* Disabled-output copy drops of all classes, one counter per input */
#define EMB_CIOQ_DISABLED_DROP_BASE    0x380u
#define EMB_CIOQ_DISABLED_DROP_STRIDE  0x4u

/* Return the offset of the copy drop counter of an input */
static inline uint32_t emb_cioq_disabled_drop_offset(uint32_t port)
{
    return EMB_CIOQ_DISABLED_DROP_BASE + EMB_CIOQ_DISABLED_DROP_STRIDE * port;
}

/* Statistics windows, one 48-bit counter per 8 bytes for the port in STATS_PORT. Counters 0
 * to 31 are in the first window and counters from 32 on in the second. */
#define EMB_CIOQ_STATS_BASE            0x800u
#define EMB_CIOQ_STATS_STRIDE          0x8u
#define EMB_CIOQ_STATS_LOW             0x0u
#define EMB_CIOQ_STATS_HIGH            0x4u
#define EMB_CIOQ_STATS_COUNTERS        32u
#define EMB_CIOQ_STATS_UPPER_BASE      0xA00u
#define EMB_CIOQ_STATS_UPPER_FIRST     32u
#define EMB_CIOQ_STATS_UPPER_COUNTERS  4u
#define EMB_CIOQ_STATS_WAIT_STATES     6u

/* Counter index: kind times 4 plus class, or a classless index from 24 to 31 */
#define EMB_CIOQ_STATS_KIND_ENQUEUED   0u
#define EMB_CIOQ_STATS_KIND_ADMIT      1u
#define EMB_CIOQ_STATS_KIND_DEST       2u
#define EMB_CIOQ_STATS_KIND_TRANSMIT   3u
#define EMB_CIOQ_STATS_KIND_FLUSH      4u
#define EMB_CIOQ_STATS_KIND_OUTPUT_DROP 5u
#define EMB_CIOQ_STATS_KIND_DISABLED_COPY 8u
#define EMB_CIOQ_STATS_INDEX(kind, cls) (4u * (uint32_t)(kind) + (uint32_t)(cls))
#define EMB_CIOQ_STATS_INDEX_CRC       24u
#define EMB_CIOQ_STATS_INDEX_FRAMING   25u
#define EMB_CIOQ_STATS_INDEX_IN_CORRECTED       26u
#define EMB_CIOQ_STATS_INDEX_IN_CELL_ERROR      27u
#define EMB_CIOQ_STATS_INDEX_IN_QUEUE_ERROR     28u
#define EMB_CIOQ_STATS_INDEX_OUT_CORRECTED      29u
#define EMB_CIOQ_STATS_INDEX_OUT_CELL_ERROR     30u
#define EMB_CIOQ_STATS_INDEX_OUT_QUEUE_ERROR    31u
#define EMB_CIOQ_STATS_WIDTH           48u

/* Return the offset of the low word of counter index */
static inline uint32_t emb_cioq_stats_offset(uint32_t index)
{
    if (index >= EMB_CIOQ_STATS_UPPER_FIRST) {
        return EMB_CIOQ_STATS_UPPER_BASE +
               EMB_CIOQ_STATS_STRIDE * (index - EMB_CIOQ_STATS_UPPER_FIRST) + EMB_CIOQ_STATS_LOW;
    }
    return EMB_CIOQ_STATS_BASE + EMB_CIOQ_STATS_STRIDE * index + EMB_CIOQ_STATS_LOW;
}

/* ID */
#define EMB_CIOQ_ID_MINOR_SHIFT        0u
#define EMB_CIOQ_ID_MINOR_MASK         0x000000FFu
#define EMB_CIOQ_ID_MAJOR_SHIFT        8u
#define EMB_CIOQ_ID_MAJOR_MASK         0x0000FF00u
#define EMB_CIOQ_ID_IDENTIFIER_SHIFT   16u
#define EMB_CIOQ_ID_IDENTIFIER_MASK    0xFFFF0000u
#define EMB_CIOQ_ID_MINOR              0x08u
#define EMB_CIOQ_ID_MAJOR              0x01u
#define EMB_CIOQ_ID_IDENTIFIER         0x454Du
#define EMB_CIOQ_ID_VALUE              0x454D0108u

/* BUILD */
#define EMB_CIOQ_BUILD_NUM_PORTS_SHIFT 0u
#define EMB_CIOQ_BUILD_NUM_PORTS_MASK  0x000000FFu
#define EMB_CIOQ_BUILD_MCAST_EN_SHIFT  8u
#define EMB_CIOQ_BUILD_MCAST_EN_MASK   0x00000100u
#define EMB_CIOQ_BUILD_STATS_EN_SHIFT  9u
#define EMB_CIOQ_BUILD_STATS_EN_MASK   0x00000200u
#define EMB_CIOQ_BUILD_ECC_EN_SHIFT    10u
#define EMB_CIOQ_BUILD_ECC_EN_MASK     0x00000400u
/* Field holds VOQ_CELLS / 4 */
#define EMB_CIOQ_BUILD_VOQ_QUARTER_SHIFT 16u
#define EMB_CIOQ_BUILD_VOQ_QUARTER_MASK  0x0FFF0000u

/* CTRL */
#define EMB_CIOQ_CTRL_COMMIT_SHIFT     0u
#define EMB_CIOQ_CTRL_COMMIT_MASK      0x00000001u
#define EMB_CIOQ_CTRL_RESET            0x00000000u

/* SLOT */
#define EMB_CIOQ_SLOT_SHIFT            0u
#define EMB_CIOQ_SLOT_MASK             0x0000FFFFu
#define EMB_CIOQ_SLOT_RESET            0x00000000u

/* STATS_PORT */
#define EMB_CIOQ_STATS_PORT_SHIFT      0u
#define EMB_CIOQ_STATS_PORT_MASK       0x0000001Fu
#define EMB_CIOQ_STATS_PORT_RESET      0x00000000u

/* IRQ_STATUS and IRQ_ENABLE, one bit per event; write 1 to a status bit to clear it */
#define EMB_CIOQ_IRQ_CORRECTED             0x00000001u
#define EMB_CIOQ_IRQ_POISONED              0x00000002u
#define EMB_CIOQ_IRQ_EGRESS_UNCORRECTABLE  0x00000004u
#define EMB_CIOQ_IRQ_INGRESS_DROP          0x00000008u
#define EMB_CIOQ_IRQ_FLUSH                 0x00000010u
#define EMB_CIOQ_IRQ_OUTPUT_FLUSH          0x00000020u
#define EMB_CIOQ_IRQ_PLANE_DRAINED         0x00000040u
#define EMB_CIOQ_IRQ_FENCED_BEAT           0x00000080u
#define EMB_CIOQ_IRQ_PORT_DRAINED          0x00000100u
#define EMB_CIOQ_IRQ_MASK                  0x000001FFu
#define EMB_CIOQ_IRQ_FATAL_MASK            0x00000030u
#define EMB_CIOQ_IRQ_STATUS_RESET          0x00000000u
#define EMB_CIOQ_IRQ_ENABLE_RESET          0x00000030u

/* FLUSH_PORTS, bit p for input p; write 1 to clear */
#define EMB_CIOQ_FLUSH_PORTS_BIT(port) (1u << (uint32_t)(port))
#define EMB_CIOQ_FLUSH_PORTS_RESET     0x00000000u

/* FLUSH_OUTPUTS, bit p for output p; write 1 to clear */
#define EMB_CIOQ_FLUSH_OUTPUTS_BIT(port) (1u << (uint32_t)(port))
#define EMB_CIOQ_FLUSH_OUTPUTS_RESET   0x00000000u

/* ERR_LOG; write 1 to VALID to clear the whole log */
#define EMB_CIOQ_ERR_LOG_VALID_SHIFT         0u
#define EMB_CIOQ_ERR_LOG_VALID_MASK          0x00000001u
#define EMB_CIOQ_ERR_LOG_OVERFLOW_SHIFT      1u
#define EMB_CIOQ_ERR_LOG_OVERFLOW_MASK       0x00000002u
#define EMB_CIOQ_ERR_LOG_UNCORRECTABLE_SHIFT 2u
#define EMB_CIOQ_ERR_LOG_UNCORRECTABLE_MASK  0x00000004u
#define EMB_CIOQ_ERR_LOG_MEM_SHIFT           4u
#define EMB_CIOQ_ERR_LOG_MEM_MASK            0x00000070u
#define EMB_CIOQ_ERR_LOG_PORT_SHIFT          8u
#define EMB_CIOQ_ERR_LOG_PORT_MASK           0x00001F00u
#define EMB_CIOQ_ERR_LOG_BANK_SHIFT          16u
#define EMB_CIOQ_ERR_LOG_BANK_MASK           0x00010000u
#define EMB_CIOQ_ERR_LOG_RESET               0x00000000u

/* Memory numbers in ERR_LOG */
#define EMB_CIOQ_MEM_INPUT_CELL        0u
#define EMB_CIOQ_MEM_INPUT_LINK        1u
#define EMB_CIOQ_MEM_INPUT_FREE        2u
#define EMB_CIOQ_MEM_FANOUT            3u
#define EMB_CIOQ_MEM_EGRESS_CELL       4u
#define EMB_CIOQ_MEM_EGRESS_LINK       5u
#define EMB_CIOQ_MEM_EGRESS_FREE       6u
#define EMB_CIOQ_MEM_FENCED_PLANE      7u

/* ERR_ADDR and ERR_SYNDROME */
#define EMB_CIOQ_ERR_ADDR_SHIFT        0u
#define EMB_CIOQ_ERR_ADDR_MASK         0x00000FFFu
#define EMB_CIOQ_ERR_SYNDROME_SHIFT    0u
#define EMB_CIOQ_ERR_SYNDROME_MASK     0x000007FFu

/* Statistics window high word, bits 47:32 of the counter last read through a low word */
#define EMB_CIOQ_STATS_HIGH_SHIFT      0u
#define EMB_CIOQ_STATS_HIGH_MASK       0x0000FFFFu

/* THRESH_COUNT */
#define EMB_CIOQ_THRESH_COUNT_SHIFT    0u
#define EMB_CIOQ_THRESH_COUNT_MASK     0x00000007u
#define EMB_CIOQ_THRESH_COUNT_RESET    0x00000002u

/* THRESH0 to THRESH3 */
#define EMB_CIOQ_THRESH_SHIFT          0u
#define EMB_CIOQ_THRESH_MASK           0x000007FFu
#define EMB_CIOQ_THRESH0_RESET         0x00000001u
#define EMB_CIOQ_THRESH1_RESET         0x00000002u
#define EMB_CIOQ_THRESH2_RESET         0x00000004u
#define EMB_CIOQ_THRESH3_RESET         0x00000008u

/* CAPS */
#define EMB_CIOQ_CAPS_BAND_SHIFT       0u
#define EMB_CIOQ_CAPS_BAND_MASK        0x0000000Fu
#define EMB_CIOQ_CAPS_TOTAL_SHIFT      8u
#define EMB_CIOQ_CAPS_TOTAL_MASK       0x00000F00u
#define EMB_CIOQ_CAPS_RESET            0x00000804u

/* ADMIT_SHIFT, one field per class */
#define EMB_CIOQ_ADMIT_SHIFT_SHIFT(cls) (4u * (uint32_t)(cls))
#define EMB_CIOQ_ADMIT_SHIFT_MASK(cls)  (0xFu << EMB_CIOQ_ADMIT_SHIFT_SHIFT(cls))
#define EMB_CIOQ_ADMIT_SHIFT_RESET      0x00003333u

/* CREDIT_RESERVE, one field per class, cells per egress bank */
#define EMB_CIOQ_CREDIT_RESERVE_SHIFT(cls) (8u * (uint32_t)(cls))
#define EMB_CIOQ_CREDIT_RESERVE_MASK(cls)  (0x7Fu << EMB_CIOQ_CREDIT_RESERVE_SHIFT(cls))
#define EMB_CIOQ_CREDIT_RESERVE_RESET      0x08080808u

/* XOFF_LEVEL and XON_LEVEL */
#define EMB_CIOQ_LEVEL_SHIFT           0u
#define EMB_CIOQ_LEVEL_MASK            0x000007FFu
#define EMB_CIOQ_XOFF_LEVEL_RESET      0x00000200u
#define EMB_CIOQ_XON_LEVEL_RESET       0x00000180u

/* AGE_LIMIT, in slots; 0 acts as 1 */
#define EMB_CIOQ_AGE_LIMIT_SHIFT       0u
#define EMB_CIOQ_AGE_LIMIT_MASK        0x000003FFu
#define EMB_CIOQ_AGE_LIMIT_RESET       0x00000040u

/* EGRESS_MODE, one bit per class: 1 strict priority, 0 deficit round robin */
#define EMB_CIOQ_EGRESS_MODE_STRICT_SHIFT(cls) ((uint32_t)(cls))
#define EMB_CIOQ_EGRESS_MODE_STRICT_MASK(cls)  (0x1u << EMB_CIOQ_EGRESS_MODE_STRICT_SHIFT(cls))
#define EMB_CIOQ_EGRESS_MODE_RESET             0x0000000Fu

/* QUANTUM, one field per class, in cells; 0 acts as 1 */
#define EMB_CIOQ_QUANTUM_SHIFT(cls)    (8u * (uint32_t)(cls))
#define EMB_CIOQ_QUANTUM_MASK(cls)     (0xFFu << EMB_CIOQ_QUANTUM_SHIFT(cls))
#define EMB_CIOQ_QUANTUM_RESET         0x01010101u

/* PLANE_FENCE: the fenced crossbar plane; a write of 3 is refused */
#define EMB_CIOQ_PLANE_FENCE_SHIFT     0u
#define EMB_CIOQ_PLANE_FENCE_MASK      0x00000003u
#define EMB_CIOQ_PLANE_FENCE_NONE      0u
#define EMB_CIOQ_PLANE_FENCE_PLANE0    1u
#define EMB_CIOQ_PLANE_FENCE_PLANE1    2u

/* WEIGHT: band weight of every queue */
#define EMB_CIOQ_WEIGHT_SHIFT          0u
#define EMB_CIOQ_WEIGHT_MASK           0x00000001u
#define EMB_CIOQ_WEIGHT_OCCUPANCY      0u
#define EMB_CIOQ_WEIGHT_WAIT           1u
#define EMB_CIOQ_WEIGHT_RESET          0x00000000u

/* WAIT_THRESH0..3, in slots */
#define EMB_CIOQ_WAIT_THRESH_SHIFT     0u
#define EMB_CIOQ_WAIT_THRESH_MASK      0x000003FFu
#define EMB_CIOQ_WAIT_THRESH0_RESET    0x00000000u
#define EMB_CIOQ_WAIT_THRESH1_RESET    0x00000004u
#define EMB_CIOQ_WAIT_THRESH2_RESET    0x00000010u
#define EMB_CIOQ_WAIT_THRESH3_RESET    0x00000030u

/* PLANE_STATUS: active fence and drained bit */
#define EMB_CIOQ_PLANE_STATUS_FENCE_SHIFT   0u
#define EMB_CIOQ_PLANE_STATUS_FENCE_MASK    0x00000003u
#define EMB_CIOQ_PLANE_STATUS_DRAINED_SHIFT 8u
#define EMB_CIOQ_PLANE_STATUS_DRAINED_MASK  0x00000100u
#define EMB_CIOQ_PLANE_STATUS_RESET         0x00000100u

/* PORT_DISABLE, bit p disables both directions of port p; applied without a commit */
#define EMB_CIOQ_PORT_DISABLE_BIT(port) (1u << (uint32_t)(port))
#define EMB_CIOQ_PORT_DISABLE_RESET    0x00000000u

/* PORT_DISCARD, bit p makes disabled port p drop its cells; applied without a commit */
#define EMB_CIOQ_PORT_DISCARD_BIT(port) (1u << (uint32_t)(port))
#define EMB_CIOQ_PORT_DISCARD_RESET    0x00000000u

/* PORT_IN_DRAINED and PORT_OUT_DRAINED, bit p for disabled port p drained in that direction */
#define EMB_CIOQ_PORT_DRAINED_BIT(port) (1u << (uint32_t)(port))
#define EMB_CIOQ_PORT_IN_DRAINED_RESET  0x00000000u
#define EMB_CIOQ_PORT_OUT_DRAINED_RESET 0x00000000u

/* Beats discarded on a plane not in use, per output and plane */
#define EMB_CIOQ_FENCED_BEATS_BASE     0x900u
#define EMB_CIOQ_FENCED_BEATS_STRIDE   0x8u

/* Return the offset of the discarded-beat counter of an output and plane */
static inline uint32_t emb_cioq_fenced_beats_offset(uint32_t port, uint32_t plane)
{
    return EMB_CIOQ_FENCED_BEATS_BASE + EMB_CIOQ_FENCED_BEATS_STRIDE * port + 4u * plane;
}

/* Drop counters */
#define EMB_CIOQ_DROP_RESET            0x00000000u

#endif /* EMB_CIOQ_REGS_H */
