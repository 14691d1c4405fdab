/* Palau-D2D bridge registers */

#ifndef PAL_BRIDGE_REGS_H
#define PAL_BRIDGE_REGS_H

/* Global registers */
#define PAL_REG_CTRL            0x000u
#define PAL_REG_STATUS          0x004u
#define PAL_REG_IRQ_STATUS      0x008u
#define PAL_REG_IRQ_ENABLE      0x00Cu
#define PAL_REG_BE_MAX          0x010u
#define PAL_REG_WINDOW          0x014u
#define PAL_REG_REPLAY_TIMER    0x018u
#define PAL_REG_COAL_BOUND      0x01Cu
#define PAL_REG_REFRESH         0x020u
#define PAL_REG_REPLAY_THRESH   0x024u
#define PAL_REG_RETRAIN_LIMIT   0x028u
#define PAL_REG_RETRAIN_TIMEOUT 0x02Cu
#define PAL_REG_TAGS            0x030u

/* Per-class arrays, class c at base + 4c */
#define PAL_CLASSES             8u
#define PAL_REG_MIN             0x100u
#define PAL_REG_ALPHA           0x120u
#define PAL_REG_CREDIT_CAP      0x140u
#define PAL_REG_QUANTUM         0x160u
#define PAL_REG_RX_ALLOC        0x180u
#define PAL_REG_CREDIT_LIMIT    0x1A0u
#define PAL_REG_CLASS(base, c)  ((base) + 4u * (c))

/* Event counters, counter i at base + 4i */
#define PAL_REG_COUNTERS        0x200u
#define PAL_REG_COUNTER(i)      (PAL_REG_COUNTERS + 4u * (i))
#define PAL_CNT_CRC_ERR         0u
#define PAL_CNT_SEQ_ERR         1u
#define PAL_CNT_HDR_ERR         2u
#define PAL_CNT_DUP             3u
#define PAL_CNT_NAK_SENT        4u
#define PAL_CNT_NAK_RCVD        5u
#define PAL_CNT_REWIND          6u
#define PAL_CNT_TIMER_REPLAY    7u
#define PAL_CNT_RETRAIN         8u
#define PAL_CNT_FLIT_SENT       9u
#define PAL_CNT_FLIT_RCVD       10u
#define PAL_CNT_BE_DROP         11u
#define PAL_CNT_OVERSIZE        12u
#define PAL_CNT_CREDIT_ERR      13u
#define PAL_CNT_LOST_CELLS      14u
#define PAL_COUNTERS            15u

/* CTRL, write one to start */
#define PAL_CTRL_REINIT         (1u << 0)
#define PAL_CTRL_RETRAIN        (1u << 1)

/* STATUS */
#define PAL_STATUS_STATE_SHIFT     0u
#define PAL_STATUS_STATE_MASK      0x7u
#define PAL_STATUS_LINK_UP         (1u << 4)
#define PAL_STATUS_RETRAIN_REQ     (1u << 5)
#define PAL_STATUS_FLUSH           (1u << 6)
#define PAL_STATUS_REWINDS_SHIFT   8u
#define PAL_STATUS_REWINDS_MASK    0xFFu
#define PAL_STATUS_RETRAINS_SHIFT  16u
#define PAL_STATUS_RETRAINS_MASK   0xFFu

/* Link states in STATUS.STATE */
#define PAL_LK_DOWN             0u
#define PAL_LK_INIT             1u
#define PAL_LK_ACTIVE           2u
#define PAL_LK_RETRAIN          3u
#define PAL_LK_FAILED           4u

/* IRQ_STATUS and IRQ_ENABLE */
#define PAL_IRQ_FAILED          (1u << 0)
#define PAL_IRQ_LINK_DOWN       (1u << 1)
#define PAL_IRQ_PEER_INIT       (1u << 2)
#define PAL_IRQ_CREDIT_ERR      (1u << 3)
#define PAL_IRQ_LOST            (1u << 4)
#define PAL_IRQ_MASK            0x1Fu

/* TAGS */
#define PAL_TAGS_OWN_SHIFT      0u
#define PAL_TAGS_OWN_MASK       0x3FFu
#define PAL_TAGS_PEER_SHIFT     16u
#define PAL_TAGS_PEER_MASK      0x3FFu
#define PAL_TAGS_PEER_VALID     (1u << 31)

/* Field widths */
#define PAL_BE_MAX_MASK          0xFFFu
#define PAL_WINDOW_MASK          0x7Fu
#define PAL_TIMER_MASK           0xFFFFu
#define PAL_THRESH_MASK          0xFFu
#define PAL_RETRAIN_TIMEOUT_MASK 0xFFFFFu
#define PAL_MIN_MASK             0xFFFu
#define PAL_ALPHA_MASK           0x7u
#define PAL_CREDIT_CAP_MASK      0xFFFu
#define PAL_QUANTUM_MASK         0xFFu
#define PAL_RX_ALLOC_MASK        0x7FFu
#define PAL_CREDIT_LIMIT_MASK    0x7FFu

/* Limits */
#define PAL_WINDOW_MAX          96u
#define PAL_POOL_CELLS          2048u
#define PAL_RX_CELLS            1024u

/* Reset values */
#define PAL_RST_BE_MAX          32u
#define PAL_RST_WINDOW          96u
#define PAL_RST_REPLAY_TIMER    512u
#define PAL_RST_COAL_BOUND      32u
#define PAL_RST_REFRESH         1024u
#define PAL_RST_REPLAY_THRESH   8u
#define PAL_RST_RETRAIN_LIMIT   4u
#define PAL_RST_RETRAIN_TIMEOUT 8192u
#define PAL_RST_MIN             64u
#define PAL_RST_ALPHA           3u
#define PAL_RST_CREDIT_CAP      64u
#define PAL_RST_QUANTUM         15u
#define PAL_RST_RX_ALLOC        128u
#define PAL_RST_CREDIT_LIMIT    128u

#endif
