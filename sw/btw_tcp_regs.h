#ifndef BTW_TCP_REGS_H
#define BTW_TCP_REGS_H

/* host port register map */
#define BTW_TCP_ID                  0x000u
#define BTW_TCP_STATUS              0x004u
#define BTW_TCP_TICK                0x008u
#define BTW_TCP_MAX_FRAME           0x00Cu
#define BTW_TCP_IRQ_ENABLE          0x010u
#define BTW_TCP_COMMAND             0x014u
#define BTW_TCP_EVT_HEAD            0x018u
#define BTW_TCP_EVT_VALUE           0x01Cu
#define BTW_TCP_EVT_POP             0x020u
#define BTW_TCP_COUNTER(i)          (0x100u + 4u * (i))
#define BTW_TCP_CONN_BASE(c)        (0x400u + 0x80u * (c))
#define BTW_TCP_CONN_REG(c, r)      (BTW_TCP_CONN_BASE(c) + (r))

#define BTW_TCP_ID_VALUE            0x42545443u

/* connection register offsets, added to BTW_TCP_CONN_BASE(c) */
#define BTW_TCP_LOCAL_MAC_HI        0x00u
#define BTW_TCP_LOCAL_MAC_LO        0x04u
#define BTW_TCP_REMOTE_MAC_HI       0x08u
#define BTW_TCP_REMOTE_MAC_LO       0x0Cu
#define BTW_TCP_TAG                 0x10u
#define BTW_TCP_LOCAL_IP            0x14u
#define BTW_TCP_REMOTE_IP           0x18u
#define BTW_TCP_PORTS               0x1Cu
#define BTW_TCP_ISS                 0x20u
#define BTW_TCP_WINDOW              0x24u
#define BTW_TCP_RTO                 0x28u
#define BTW_TCP_RETRY               0x2Cu
#define BTW_TCP_STATE               0x40u
#define BTW_TCP_SND_UNA             0x44u
#define BTW_TCP_SND_MAX             0x48u
#define BTW_TCP_SND_SCH             0x4Cu
#define BTW_TCP_SND_NXT             0x50u
#define BTW_TCP_SND_SPEC            0x54u
#define BTW_TCP_SND_WND             0x58u
#define BTW_TCP_RCV_NXT             0x5Cu
#define BTW_TCP_RETRIES             0x60u

/* STATUS bits, write one to clear */
#define BTW_TCP_STATUS_EVQ_OVERFLOW (1u << 0)

/* TICK */
#define BTW_TCP_TICK_MASK           0xFFFFu
#define BTW_TCP_TICK_RESET          390u

/* MAX_FRAME */
#define BTW_TCP_MAX_FRAME_MASK      0x3FFFu
#define BTW_TCP_MAX_FRAME_MIN       64u
#define BTW_TCP_MAX_FRAME_MAX       16383u
#define BTW_TCP_MAX_FRAME_RESET     1514u

/* IRQ_ENABLE bits */
#define BTW_TCP_IRQ_EVQ_NOT_EMPTY   (1u << 0)
#define BTW_TCP_IRQ_EVQ_OVERFLOW    (1u << 1)

/* COMMAND */
#define BTW_TCP_CMD_CONN_MASK       0x7u
#define BTW_TCP_CMD_SHIFT           8
#define BTW_TCP_CMD_MASK            0x3u
#define BTW_TCP_CMD_OPEN            1u
#define BTW_TCP_CMD_CLOSE           2u
#define BTW_TCP_CMD_ABORT           3u
#define BTW_TCP_COMMAND_WORD(c, cmd) \
    ((((cmd) & BTW_TCP_CMD_MASK) << BTW_TCP_CMD_SHIFT) | ((c) & BTW_TCP_CMD_CONN_MASK))

/* EVT_HEAD fields */
#define BTW_TCP_EVT_VALID           (1u << 31)
#define BTW_TCP_EVT_CODE(w)         (((w) >> 24) & 0xFu)
#define BTW_TCP_EVT_CONN(w)         (((w) >> 16) & 0x7u)
#define BTW_TCP_EVT_REASON(w)       ((w) & 0xFu)

/* event codes */
#define BTW_TCP_EVT_ESTABLISHED     1u
#define BTW_TCP_EVT_CLOSED          2u
#define BTW_TCP_EVT_PEER_FIN        3u
#define BTW_TCP_EVT_SYN_REFUSED     4u

/* reasons of a CLOSED event */
#define BTW_TCP_CLOSE_NORMAL        0u
#define BTW_TCP_CLOSE_RST_IN        1u
#define BTW_TCP_CLOSE_RETRY_LIMIT   2u
#define BTW_TCP_CLOSE_BUF_ERROR     3u
#define BTW_TCP_CLOSE_HOST_ABORT    4u

/* MAC_HI registers hold address bits 47:32 */
#define BTW_TCP_MAC_HI_MASK         0xFFFFu

/* TAG */
#define BTW_TCP_TAG_ENABLE          (1u << 16)
#define BTW_TCP_TAG_TCI_MASK        0xFFFFu

/* PORTS */
#define BTW_TCP_PORTS_LOCAL_SHIFT   16
#define BTW_TCP_PORTS_REMOTE_MASK   0xFFFFu
#define BTW_TCP_PORTS_WORD(local, remote) \
    ((((local) & 0xFFFFu) << BTW_TCP_PORTS_LOCAL_SHIFT) | ((remote) & BTW_TCP_PORTS_REMOTE_MASK))

/* WINDOW */
#define BTW_TCP_WINDOW_MASK         0xFFFFu
#define BTW_TCP_WINDOW_MSS_SHIFT    16

/* RTO */
#define BTW_TCP_RTO_INIT_MASK       0xFFFFu
#define BTW_TCP_RTO_MAX_SHIFT       16

/* RETRY */
#define BTW_TCP_RETRY_LIMIT_MASK    0xFFu
#define BTW_TCP_TIME_WAIT_SHIFT     16

/* STATE */
#define BTW_TCP_STATE_MASK          0xFu
#define BTW_TCP_STATE_TAKES         (1u << 8)
#define BTW_TCP_ST_CLOSED           0u
#define BTW_TCP_ST_SYN_SENT         1u
#define BTW_TCP_ST_ESTABLISHED      2u
#define BTW_TCP_ST_FIN_WAIT_1       3u
#define BTW_TCP_ST_FIN_WAIT_2       4u
#define BTW_TCP_ST_CLOSING          5u
#define BTW_TCP_ST_TIME_WAIT        6u
#define BTW_TCP_ST_CLOSE_WAIT       7u
#define BTW_TCP_ST_LAST_ACK         8u

/* SND_WND */
#define BTW_TCP_SND_WND_MASK        0xFFFFu
#define BTW_TCP_SND_WND_MSS_SHIFT   16

/* RETRIES */
#define BTW_TCP_RETRIES_MASK        0xFFu

/* message outcomes on msg_sts */
#define BTW_TCP_MSG_COMMIT          0u
#define BTW_TCP_MSG_ABORT           1u
#define BTW_TCP_MSG_REJ_CONN        2u
#define BTW_TCP_MSG_REJ_LENGTH      3u
#define BTW_TCP_MSG_REJ_GRAMMAR     4u

/* counter indices */
#define BTW_TCP_CNT_MSG_COMMIT      0u
#define BTW_TCP_CNT_MSG_ABORT       1u
#define BTW_TCP_CNT_MSG_REJ_CONN    2u
#define BTW_TCP_CNT_MSG_REJ_LENGTH  3u
#define BTW_TCP_CNT_MSG_GRAMMAR     4u
#define BTW_TCP_CNT_MSG_LONE_ABORT  5u
#define BTW_TCP_CNT_TX_FRAMES       6u
#define BTW_TCP_CNT_TX_ERROR_FRAMES 7u
#define BTW_TCP_CNT_TX_RETRANS      8u
#define BTW_TCP_CNT_TX_CTL_FRAMES   9u
#define BTW_TCP_CNT_RX_FRAMES       10u
#define BTW_TCP_CNT_RX_DROP_MAC     11u
#define BTW_TCP_CNT_RX_DROP_IP      12u
#define BTW_TCP_CNT_RX_DROP_TCP     13u
#define BTW_TCP_CNT_RX_DROP_MATCH   14u
#define BTW_TCP_CNT_RX_DROP_FIFO    15u
#define BTW_TCP_CNT_RX_DROP_SEQ     16u
#define BTW_TCP_CNT_BUF_CORR        17u
#define BTW_TCP_CNT_BUF_UNCORR      18u
#define BTW_TCP_NUM_COUNTERS        19u

/* sizes */
#define BTW_TCP_NUM_CONNS           8u
#define BTW_TCP_EVQ_DEPTH           16u
#define BTW_TCP_MAX_MSG_BYTES       512u
#define BTW_TCP_BUF_CONN_BYTES      8192u
#define BTW_TCP_DEFAULT_MSS         536u

#endif
