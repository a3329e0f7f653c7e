/* Yonne-SLC register map. */
#ifndef YSL_REGS_H
#define YSL_REGS_H

#define YSL_REG_ID             0x000u
#define YSL_REG_CTRL           0x004u
#define YSL_REG_STATUS         0x008u
#define YSL_REG_LANE_STATE     0x00Cu
#define YSL_REG_IRQ_STATUS     0x010u
#define YSL_REG_IRQ_ENABLE     0x014u
#define YSL_REG_LANE_CFG       0x018u
#define YSL_REG_ERR_THRESHOLD  0x01Cu
#define YSL_REG_ACK_TIMEOUT    0x020u
#define YSL_REG_NACK_TIMEOUT   0x024u
#define YSL_REG_FULL_TIMEOUT   0x028u
#define YSL_REG_IDLE_INTERVAL  0x02Cu
#define YSL_REG_ACK_DELAY      0x030u
#define YSL_REG_TX_WAIT        0x034u
#define YSL_REG_CREDIT_LIMIT   0x038u
#define YSL_REG_SLOT_LEN       0x03Cu
#define YSL_REG_WAKE_TIMEOUT   0x040u
#define YSL_REG_WATERMARK      0x044u
#define YSL_REG_HOLD           0x048u
#define YSL_REG_ESC_CFG        0x04Cu
#define YSL_REG_CH_CFG(c)      (0x080u + 4u * (c))
#define YSL_REG_SCHED_LO(c)    (0x0C0u + 8u * (c))
#define YSL_REG_SCHED_HI(c)    (0x0C4u + 8u * (c))
#define YSL_REG_COUNTER(n)     (0x100u + 4u * (n))
#define YSL_REG_LANE_CODE_ERR(i) (0x180u + 4u * (i))
#define YSL_REG_LANE_DOWN(i)   (0x190u + 4u * (i))

#define YSL_ID_VALUE           0x59534C01u

/* CTRL */
#define YSL_CTRL_LINK_RST      (1u << 0)
#define YSL_CTRL_ESC_EN        (1u << 1)

/* STATUS */
#define YSL_STATUS_LINK_UP     (1u << 0)
#define YSL_STATUS_RETRY_HOLD  (1u << 1)
#define YSL_STATUS_TX_MASK(v)  (((v) >> 4) & 0xFu)
#define YSL_STATUS_RX_MASK(v)  (((v) >> 8) & 0xFu)
#define YSL_STATUS_OUTSTANDING(v) (((v) >> 16) & 0x7Fu)
#define YSL_STATUS_SLOT(v)     (((v) >> 24) & 0x3Fu)

/* LANE_STATE, 4 bits per lane */
#define YSL_LANE_STATE(v, i)   (((v) >> (4u * (i))) & 0x7u)
#define YSL_LS_OFF             0u
#define YSL_LS_ALIGN           1u
#define YSL_LS_INIT1           2u
#define YSL_LS_INIT2           3u
#define YSL_LS_INIT3           4u
#define YSL_LS_ACTIVE          5u
#define YSL_LS_STANDBY         6u
#define YSL_LS_WAKE            7u

/* IRQ_STATUS and IRQ_ENABLE */
#define YSL_IRQ_LINK_UP        (1u << 0)
#define YSL_IRQ_LINK_DOWN      (1u << 1)
#define YSL_IRQ_LINK_RESET     (1u << 2)
#define YSL_IRQ_BAD_TKEEP      (1u << 3)
#define YSL_IRQ_FLOW_ERR       (1u << 4)
#define YSL_IRQ_LANE_DOWN      (1u << 5)
#define YSL_IRQ_NACK_RX        (1u << 6)
#define YSL_IRQ_ACK_TIMEOUT    (1u << 7)

/* LANE_CFG */
#define YSL_LANE_CFG_EN(m)     ((m) & 0xFu)
#define YSL_LANE_CFG_MIN(n)    (((n) & 0x7u) << 4)
#define YSL_LANE_CFG_MAX(n)    (((n) & 0x7u) << 12)

/* WATERMARK, HOLD, ESC_CFG */
#define YSL_WATERMARK(high, low) (((high) & 0x7FFu) | (((low) & 0x7FFu) << 16))
#define YSL_HOLD(up, down)     (((up) & 0xFFFFu) | (((down) & 0xFFFFu) << 16))
#define YSL_ESC_CFG(nack_limit, retry_limit, nack_window) \
  (((nack_limit) & 0xFFu) | (((retry_limit) & 0xFFu) << 8) | (((nack_window) & 0xFFFFu) << 16))

/* CH_CFG */
#define YSL_CH_CFG(priority, reservation) (((priority) & 0xFu) | (((reservation) & 0x7Fu) << 8))

/* Counter numbers for YSL_REG_COUNTER */
enum ysl_counter {
  YSL_CNT_FRAMES_TX = 0,
  YSL_CNT_FRAMES_RX,
  YSL_CNT_BC_TX,
  YSL_CNT_BC_RX,
  YSL_CNT_FCT_TX,
  YSL_CNT_FCT_RX,
  YSL_CNT_ACK_TX,
  YSL_CNT_NACK_TX,
  YSL_CNT_ACK_RX,
  YSL_CNT_NACK_RX,
  YSL_CNT_RETRY_TX,
  YSL_CNT_RETRY_RX,
  YSL_CNT_CRC_ERR,
  YSL_CNT_FRAMING_ERR,
  YSL_CNT_SEQ_GAP,
  YSL_CNT_DUPLICATE,
  YSL_CNT_STALE,
  YSL_CNT_FULL_TX,
  YSL_CNT_FULL_RX,
  YSL_CNT_ACK_TIMEOUTS,
  YSL_CNT_FB_IGNORED,
  YSL_CNT_IDLE_TX,
  YSL_CNT_LINK_RESETS,
  YSL_CNT_BAD_TKEEP,
  YSL_CNT_FLOW_ERR,
  YSL_CNT_BOND_BREAK,
  YSL_NUM_COUNTERS
};

#endif
