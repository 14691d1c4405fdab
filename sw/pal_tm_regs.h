/* Palau traffic manager registers */

#ifndef PAL_TM_REGS_H
#define PAL_TM_REGS_H

/* Control, status and interrupt */
#define PAL_TM_REG_CTRL            0x000u
#define PAL_TM_REG_STATUS          0x004u
#define PAL_TM_REG_IRQ_STATUS      0x008u
#define PAL_TM_REG_IRQ_ENABLE      0x00Cu

/* Block settings and pool status */
#define PAL_TM_REG_SHARED          0x010u
#define PAL_TM_REG_MAX_LEN         0x014u
#define PAL_TM_REG_LOSSLESS        0x018u
#define PAL_TM_REG_SP              0x01Cu
#define PAL_TM_REG_POOL            0x020u

/* Per-queue window, queue chosen by QUEUE_SEL */
#define PAL_TM_REG_QUEUE_SEL       0x030u
#define PAL_TM_REG_QUEUE_RATE      0x034u
#define PAL_TM_REG_QUEUE_BURST     0x038u
#define PAL_TM_REG_QUEUE_CELLS     0x03Cu
#define PAL_TM_REG_QUEUE_BYTES     0x040u

/* Per-class arrays */
#define PAL_TM_REG_MIN(c)          (0x080u + 4u * (c))
#define PAL_TM_REG_ALPHA(c)        (0x0A0u + 4u * (c))
#define PAL_TM_REG_HEADROOM(c)     (0x0C0u + 4u * (c))
#define PAL_TM_REG_XON_DELTA(c)    (0x0E0u + 4u * (c))
#define PAL_TM_REG_QUANTUM(c)      (0x100u + 4u * (c))
#define PAL_TM_REG_CLASS_USE(c)    (0x120u + 4u * (c))

/* Per-port arrays */
#define PAL_TM_REG_PORT_RATE(p)    (0x140u + 4u * (p))
#define PAL_TM_REG_PORT_BURST(p)   (0x160u + 4u * (p))

/* Counters, 32 bits, wrapping; a write clears */
#define PAL_TM_REG_TAKEN(c)        (0x200u + 4u * (c))
#define PAL_TM_REG_DROPPED(c)      (0x220u + 4u * (c))
#define PAL_TM_REG_SENT_PKTS(p)    (0x240u + 4u * (p))
#define PAL_TM_REG_SENT_BYTES(p)   (0x260u + 4u * (p))
#define PAL_TM_REG_CUTS(i)         (0x280u + 4u * (i))
#define PAL_TM_CNT_ABORT           0u
#define PAL_TM_CNT_OVERSIZE        1u
#define PAL_TM_CNT_KEEP_FAULT      2u
#define PAL_TM_CNT_LOSSY_CUT       3u
#define PAL_TM_CNT_OVERRUN         4u
#define PAL_TM_CNT_RESET_DROP      5u
#define PAL_TM_CUT_COUNTERS        6u

/* CTRL */
#define PAL_TM_CTRL_ENABLE         (1u << 0)

/* STATUS */
#define PAL_TM_STATUS_XOFF_SHIFT   0u
#define PAL_TM_STATUS_XOFF_MASK    0xFFu

/* POOL */
#define PAL_TM_POOL_FREE_SHIFT         0u
#define PAL_TM_POOL_SHARED_USED_SHIFT  16u

/* QUEUE_CELLS and CLASS_USE */
#define PAL_TM_QUEUE_CELLS_SHIFT       0u
#define PAL_TM_QUEUE_PKTS_SHIFT        16u
#define PAL_TM_CLASS_USE_CELLS_SHIFT   0u
#define PAL_TM_CLASS_USE_HEADROOM_SHIFT 16u

/* IRQ_STATUS and IRQ_ENABLE */
#define PAL_TM_IRQ_OVERRUN         (1u << 0)
#define PAL_TM_IRQ_KEEP_FAULT      (1u << 1)
#define PAL_TM_IRQ_OVERSIZE        (1u << 2)
#define PAL_TM_IRQ_MASK            0x7u

/* Field widths */
#define PAL_TM_CELLS_MASK          0x1FFFu
#define PAL_TM_MAX_LEN_MASK        0x3FFFu
#define PAL_TM_ALPHA_MASK          0xFu
#define PAL_TM_QUEUE_SEL_MASK      0x3Fu
#define PAL_TM_QUEUE_BYTES_MASK    0x7FFFFu
#define PAL_TM_RATE_MASK           0xFFFFu
#define PAL_TM_BURST_MASK          0xFFFFu
#define PAL_TM_QUANTUM_MASK        0xFFFFu

/* Sizes and limits */
#define PAL_TM_CELLS               4096u
#define PAL_TM_RESERVED            72u
#define PAL_TM_CELL_BYTES          64u
#define PAL_TM_MAX_LEN_MAX         9216u
#define PAL_TM_HEADROOM_MIN        9u
#define PAL_TM_ALPHA_ONE           6u
#define PAL_TM_ALPHA_MAX           9u

/* Reset values */
#define PAL_TM_RST_SHARED          2808u
#define PAL_TM_RST_MAX_LEN         9216u
#define PAL_TM_RST_LOSSLESS        0x3Fu
#define PAL_TM_RST_SP              0x00u
#define PAL_TM_RST_MIN_LOSSLESS    144u
#define PAL_TM_RST_MIN_LOSSY       16u
#define PAL_TM_RST_ALPHA           6u
#define PAL_TM_RST_HEADROOM        16u
#define PAL_TM_RST_XON_DELTA       16u
#define PAL_TM_RST_QUANTUM         2048u
#define PAL_TM_RST_RATE            0u
#define PAL_TM_RST_BURST           9216u

#endif
