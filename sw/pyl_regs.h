/* =============================================================================
 * pyl_regs.h : Poissy-LL register offsets, fields and reset values
 * ============================================================================= */

#ifndef PYL_REGS_H
#define PYL_REGS_H

/* Offsets from the block base address; every register is 32 bits */
#define PYL_ID                      0x000u
#define PYL_CTRL                    0x004u
#define PYL_STATUS                  0x008u
#define PYL_IRQ_STATUS              0x00Cu
#define PYL_IRQ_ENABLE              0x010u
#define PYL_HOLD                    0x014u
#define PYL_ACK_BOUND               0x018u
#define PYL_REPLAY_TIMEOUT          0x01Cu
#define PYL_NAK_TIMEOUT             0x020u
#define PYL_IDLE_COUNT              0x024u
#define PYL_INIT_PERIOD             0x028u
#define PYL_WIDTH_TIMEOUT           0x02Cu
#define PYL_CREDIT_TIMEOUT          0x030u
#define PYL_QUIET                   0x034u
#define PYL_COUNTER_BASE            0x100u
#define PYL_COUNTER(k)              (PYL_COUNTER_BASE + 4u * (unsigned)(k))

/* Reset values */
#define PYL_ID_VALUE                0x504C4C01u
#define PYL_CTRL_RESET              0x00000102u
#define PYL_IRQ_STATUS_RESET        0x00000000u
#define PYL_IRQ_ENABLE_RESET        0x00000000u
#define PYL_HOLD_RESET              0x00000028u
#define PYL_ACK_BOUND_RESET         0x00100040u
#define PYL_REPLAY_TIMEOUT_RESET    0x00000200u
#define PYL_NAK_TIMEOUT_RESET       0x00000100u
#define PYL_IDLE_COUNT_RESET        0x00000100u
#define PYL_INIT_PERIOD_RESET       0x00000080u
#define PYL_WIDTH_TIMEOUT_RESET     0x00000200u
#define PYL_CREDIT_TIMEOUT_RESET    0x00000200u
#define PYL_QUIET_RESET             0x00000200u
#define PYL_COUNTER_RESET           0x00000000u

/* CTRL, WAKE reads as 0 */
#define PYL_CTRL_TARGET_WIDTH_SHIFT 0u
#define PYL_CTRL_TARGET_WIDTH_MASK  0x00000003u
#define PYL_CTRL_STANDBY_EN_SHIFT   8u
#define PYL_CTRL_STANDBY_EN_MASK    0x00000100u
#define PYL_CTRL_WAKE_SHIFT         9u
#define PYL_CTRL_WAKE_MASK          0x00000200u

/* Width codes of TARGET_WIDTH, TX_WIDTH and RX_WIDTH */
#define PYL_WIDTH_X2                0u
#define PYL_WIDTH_X4                1u
#define PYL_WIDTH_X8                2u

/* STATUS. WIDTH_BUSY is set from the cycle after a write of CTRL.TARGET_WIDTH that differs
 * from the width in force until that width is in force, and clears if a narrower request
 * from the peer discards the write. */
#define PYL_STATUS_LINK_STATE_SHIFT   0u
#define PYL_STATUS_LINK_STATE_MASK    0x00000007u
#define PYL_STATUS_TX_WIDTH_SHIFT     4u
#define PYL_STATUS_TX_WIDTH_MASK      0x00000030u
#define PYL_STATUS_RX_WIDTH_SHIFT     6u
#define PYL_STATUS_RX_WIDTH_MASK      0x000000C0u
#define PYL_STATUS_LANE_EN_SHIFT      8u
#define PYL_STATUS_LANE_EN_MASK       0x0000FF00u
#define PYL_STATUS_LANE_READY_SHIFT   16u
#define PYL_STATUS_LANE_READY_MASK    0x00FF0000u
#define PYL_STATUS_EIDLE_REQ_SHIFT    24u
#define PYL_STATUS_EIDLE_REQ_MASK     0x01000000u
#define PYL_STATUS_EIDLE_ACK_SHIFT    25u
#define PYL_STATUS_EIDLE_ACK_MASK     0x02000000u
#define PYL_STATUS_WIDTH_BUSY_SHIFT   26u
#define PYL_STATUS_WIDTH_BUSY_MASK    0x04000000u
#define PYL_STATUS_REPLAY_EMPTY_SHIFT 27u
#define PYL_STATUS_REPLAY_EMPTY_MASK  0x08000000u
#define PYL_STATUS_RXBUF_EMPTY_SHIFT  28u
#define PYL_STATUS_RXBUF_EMPTY_MASK   0x10000000u

/* Link states of LINK_STATE */
#define PYL_LINK_QUIET              0u
#define PYL_LINK_INIT               1u
#define PYL_LINK_UP                 2u
#define PYL_LINK_RETRAIN            3u
#define PYL_LINK_STANDBY            4u
#define PYL_LINK_WAKE               5u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define PYL_IRQ_LINK_UP             (1u << 0)
#define PYL_IRQ_PEER_RESET          (1u << 1)
#define PYL_IRQ_RETRAIN             (1u << 2)
#define PYL_IRQ_MALFORMED           (1u << 3)
#define PYL_IRQ_PROTO_ERR           (1u << 4)
#define PYL_IRQ_WIDTH_CHANGE        (1u << 5)
#define PYL_IRQ_FRAME_ERR           (1u << 6)
#define PYL_IRQ_ALL                 0x0000007Fu

/* Timer registers, a value of 0 acts as 1 */
#define PYL_TIMER_SHIFT             0u
#define PYL_TIMER_MASK              0x0000FFFFu
#define PYL_ACK_BOUND_CYCLES_SHIFT  0u
#define PYL_ACK_BOUND_CYCLES_MASK   0x0000FFFFu
#define PYL_ACK_BOUND_FLITS_SHIFT   16u
#define PYL_ACK_BOUND_FLITS_MASK    0x00FF0000u

/* Counter indices, counter k at PYL_COUNTER(k) */
#define PYL_CNT_FEC_CORR0           0u
#define PYL_CNT_FEC_CORR1           1u
#define PYL_CNT_FEC_CORR2           2u
#define PYL_CNT_FEC_UNCORR          3u
#define PYL_CNT_CRC_FAIL            4u
#define PYL_CNT_FRAME_ERR           5u
#define PYL_CNT_DUP                 6u
#define PYL_CNT_PROTO_DROP          7u
#define PYL_CNT_ACK_BAD             8u
#define PYL_CNT_MALFORMED           9u
#define PYL_CNT_FIRST_MISMATCH      10u
#define PYL_CNT_TX_PAYLOAD          11u
#define PYL_CNT_TX_CONTROL          12u
#define PYL_CNT_TX_INIT             13u
#define PYL_CNT_TX_REPLAY           14u
#define PYL_CNT_RX_PAYLOAD          15u
#define PYL_CNT_RX_CONTROL          16u
#define PYL_CNT_RX_INIT             17u
#define PYL_CNT_REPLAY_TIMEOUT      18u
#define PYL_CNT_RETRAIN             19u
#define PYL_CNT_PEER_RESET          20u
#define PYL_CNT_WIDTH_CHANGE        21u
#define PYL_CNT_CREDIT_REQ          22u
#define PYL_CNT_LINK_UP             23u
#define PYL_COUNTERS                24u

#endif
