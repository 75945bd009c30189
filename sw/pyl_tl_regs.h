/* =============================================================================
 * pyl_tl_regs.h : Poissy-LL transaction layer register map
 * ============================================================================= */

#ifndef PYL_TL_REGS_H
#define PYL_TL_REGS_H

/* Offsets from the block base address; every register is 32 bits */
#define PYL_TL_ID                       0x000u
#define PYL_TL_CTRL                     0x004u
#define PYL_TL_STATUS                   0x008u
#define PYL_TL_IRQ_STATUS               0x00Cu
#define PYL_TL_IRQ_ENABLE               0x010u
#define PYL_TL_CPL_TIMEOUT              0x014u
#define PYL_TL_COUNTER_BASE             0x100u
#define PYL_TL_COUNTER(k)               (PYL_TL_COUNTER_BASE + 4u * (unsigned)(k))

/* Reset values */
#define PYL_TL_ID_VALUE                 0x504C5401u
#define PYL_TL_CTRL_RESET               0x00000001u
#define PYL_TL_STATUS_RESET             0x00000000u
#define PYL_TL_IRQ_STATUS_RESET         0x00000000u
#define PYL_TL_IRQ_ENABLE_RESET         0x00000000u
#define PYL_TL_CPL_TIMEOUT_RESET        0x00100000u
#define PYL_TL_COUNTER_RESET            0x00000000u

/* CTRL */
#define PYL_TL_CTRL_ENABLE_SHIFT        0u
#define PYL_TL_CTRL_ENABLE_MASK         0x00000001u

/* STATUS, a snapshot one cycle old */
#define PYL_TL_STATUS_LINK_UP_SHIFT         0u
#define PYL_TL_STATUS_LINK_UP_MASK          0x00000001u
#define PYL_TL_STATUS_SESSION_UP_SHIFT      1u
#define PYL_TL_STATUS_SESSION_UP_MASK       0x00000002u
#define PYL_TL_STATUS_INIT_SENT_SHIFT       2u
#define PYL_TL_STATUS_INIT_SENT_MASK        0x00000004u
#define PYL_TL_STATUS_INIT_RECEIVED_SHIFT   3u
#define PYL_TL_STATUS_INIT_RECEIVED_MASK    0x00000008u
#define PYL_TL_STATUS_DRAINING_SHIFT        4u
#define PYL_TL_STATUS_DRAINING_MASK         0x00000010u
#define PYL_TL_STATUS_TAGS_USED_SHIFT       8u
#define PYL_TL_STATUS_TAGS_USED_MASK        0x0000FF00u
#define PYL_TL_STATUS_MGR_OUTSTANDING_SHIFT 16u
#define PYL_TL_STATUS_MGR_OUTSTANDING_MASK  0x00FF0000u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define PYL_TL_IRQ_SESSION_UP           (1u << 0)
#define PYL_TL_IRQ_SESSION_END          (1u << 1)
#define PYL_TL_IRQ_TIMEOUT              (1u << 2)
#define PYL_TL_IRQ_P_FAILED             (1u << 3)
#define PYL_TL_IRQ_PROTO_ERR            (1u << 4)
#define PYL_TL_IRQ_P_LOST               (1u << 5)
#define PYL_TL_IRQ_ALL                  0x0000003Fu

/* CPL_TIMEOUT in cycles, 0 turns the timer off */
#define PYL_TL_CPL_TIMEOUT_SHIFT        0u
#define PYL_TL_CPL_TIMEOUT_MASK         0x00FFFFFFu

/* Counter indices, counter k at PYL_TL_COUNTER(k) */
#define PYL_TL_CNT_P_SENT               0u
#define PYL_TL_CNT_NP_SENT              1u
#define PYL_TL_CNT_CPL_SENT             2u
#define PYL_TL_CNT_P_RECEIVED           3u
#define PYL_TL_CNT_NP_RECEIVED          4u
#define PYL_TL_CNT_CPL_RECEIVED         5u
#define PYL_TL_CNT_TXN_DONE             6u
#define PYL_TL_CNT_SLVERR               7u
#define PYL_TL_CNT_DECERR               8u
#define PYL_TL_CNT_TIMEOUT              9u
#define PYL_TL_CNT_UNEXPECTED           10u
#define PYL_TL_CNT_NO_SESSION           11u
#define PYL_TL_CNT_ABORTED              12u
#define PYL_TL_CNT_MALFORMED            13u
#define PYL_TL_CNT_P_FAILED             14u
#define PYL_TL_CNT_P_LOST               15u
#define PYL_TL_CNT_OVERDRAW             16u
#define PYL_TL_CNT_SESSION_START        17u
#define PYL_TL_CNT_SESSION_END          18u
#define PYL_TL_COUNTERS                 19u

#endif
