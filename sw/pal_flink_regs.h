/* Palau-D2D flit link registers */

#ifndef PAL_FLINK_REGS_H
#define PAL_FLINK_REGS_H

/* Control, status and interrupt */
#define PAL_FL_REG_CTRL            0x000u
#define PAL_FL_REG_STATUS          0x004u
#define PAL_FL_REG_IRQ_STATUS      0x008u
#define PAL_FL_REG_IRQ_ENABLE      0x00Cu

/* Settings */
#define PAL_FL_REG_WINDOW          0x010u
#define PAL_FL_REG_REPLAY_TIMER    0x014u
#define PAL_FL_REG_NAK_RETRY       0x018u
#define PAL_FL_REG_ACK_BOUND       0x01Cu
#define PAL_FL_REG_REFRESH         0x020u
#define PAL_FL_REG_RETRAIN_THRESH  0x024u
#define PAL_FL_REG_RETRAIN_LIMIT   0x028u
#define PAL_FL_REG_RETRAIN_TIMEOUT 0x02Cu

/* Read-only state */
#define PAL_FL_REG_TAGS            0x030u
#define PAL_FL_REG_TX_SEQ          0x034u
#define PAL_FL_REG_RX_SEQ          0x038u

/* Event counters, counter i at base + 4i */
#define PAL_FL_REG_COUNTERS        0x100u
#define PAL_FL_REG_COUNTER(i)      (PAL_FL_REG_COUNTERS + 4u * (i))
#define PAL_FL_CNT_CORR_BYTES      0u
#define PAL_FL_CNT_CORR_FLITS      1u
#define PAL_FL_CNT_UNCORR          2u
#define PAL_FL_CNT_CRC_ERR         3u
#define PAL_FL_CNT_HDR_ERR         4u
#define PAL_FL_CNT_CUT             5u
#define PAL_FL_CNT_DUP             6u
#define PAL_FL_CNT_SNAK_SENT       7u
#define PAL_FL_CNT_GNAK_SENT       8u
#define PAL_FL_CNT_SNAK_RCVD       9u
#define PAL_FL_CNT_GNAK_RCVD       10u
#define PAL_FL_CNT_REPLAYED        11u
#define PAL_FL_CNT_TIMER_REWIND    12u
#define PAL_FL_CNT_RETRAIN         13u
#define PAL_FL_CNT_TX_LOST         14u
#define PAL_FL_CNT_RX_LOST         15u
#define PAL_FL_CNT_FRAMING         16u
#define PAL_FL_COUNTERS            17u

/* CTRL, write one to start */
#define PAL_FL_CTRL_REINIT         (1u << 0)
#define PAL_FL_CTRL_RETRAIN        (1u << 1)

/* STATUS */
#define PAL_FL_STATUS_STATE_SHIFT     0u
#define PAL_FL_STATUS_STATE_MASK      0x7u
#define PAL_FL_STATUS_LINK_UP         (1u << 4)
#define PAL_FL_STATUS_RETRAIN_REQ     (1u << 5)
#define PAL_FL_STATUS_REWINDS_SHIFT   8u
#define PAL_FL_STATUS_REWINDS_MASK    0xFFu
#define PAL_FL_STATUS_RETRAINS_SHIFT  16u
#define PAL_FL_STATUS_RETRAINS_MASK   0xFFu

/* Link states in STATUS.STATE */
#define PAL_FL_LK_DOWN             0u
#define PAL_FL_LK_INIT             1u
#define PAL_FL_LK_ACTIVE           2u
#define PAL_FL_LK_RETRAIN          3u
#define PAL_FL_LK_FAILED           4u

/* IRQ_STATUS and IRQ_ENABLE */
#define PAL_FL_IRQ_FAILED          (1u << 0)
#define PAL_FL_IRQ_LOST            (1u << 1)
#define PAL_FL_IRQ_FRAMING         (1u << 2)
#define PAL_FL_IRQ_MASK            0x7u

/* TAGS */
#define PAL_FL_TAGS_LOCAL_SHIFT    0u
#define PAL_FL_TAGS_LOCAL_MASK     0x3FFu
#define PAL_FL_TAGS_PEER_SHIFT     16u
#define PAL_FL_TAGS_PEER_MASK      0x3FFu
#define PAL_FL_TAGS_PEER_VALID     (1u << 31)

/* TX_SEQ and RX_SEQ */
#define PAL_FL_SEQ_MASK               0x3FFu
#define PAL_FL_TX_SEQ_OLDEST_SHIFT    0u
#define PAL_FL_TX_SEQ_NEXT_SHIFT      16u
#define PAL_FL_RX_SEQ_EXPECTED_SHIFT  0u
#define PAL_FL_RX_SEQ_DELIVER_SHIFT   16u

/* Field widths */
#define PAL_FL_WINDOW_MASK          0xFFu
#define PAL_FL_TIMER_MASK           0xFFFFu
#define PAL_FL_THRESH_MASK          0xFFu
#define PAL_FL_RETRAIN_TIMEOUT_MASK 0xFFFFFu

/* Limits */
#define PAL_FL_WINDOW_MAX          128u

/* Reset values */
#define PAL_FL_RST_WINDOW          128u
#define PAL_FL_RST_REPLAY_TIMER    1024u
#define PAL_FL_RST_NAK_RETRY       200u
#define PAL_FL_RST_ACK_BOUND       32u
#define PAL_FL_RST_REFRESH         256u
#define PAL_FL_RST_RETRAIN_THRESH  8u
#define PAL_FL_RST_RETRAIN_LIMIT   4u
#define PAL_FL_RST_RETRAIN_TIMEOUT 8192u

#endif
