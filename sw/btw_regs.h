#ifndef BTW_REGS_H
#define BTW_REGS_H

/* host port register map */
#define BTW_ID                  0x000u
#define BTW_BUILD               0x004u
#define BTW_STATUS              0x008u
#define BTW_STATUS_CLEAR        0x00Cu
#define BTW_GAP_TIMER           0x010u
#define BTW_SCRUB_INTERVAL      0x014u
#define BTW_CLORDID             0x018u
#define BTW_SIDE_CODES          0x01Cu
#define BTW_TPL_LENGTH          0x020u
#define BTW_FIELD_SIDE          0x024u
#define BTW_FIELD_QTY           0x028u
#define BTW_FIELD_CLORDID       0x02Cu
#define BTW_FIELD_INSTRUMENT    0x030u
#define BTW_SESSION_STATE       0x034u
#define BTW_CMD_ARG(i)          (0x040u + 4u * (i))
#define BTW_CMD_OP              0x060u
#define BTW_CMD_PENDING         0x064u
#define BTW_CMD_DONE            0x068u
#define BTW_CMD_RESULT          0x06Cu
#define BTW_RESULT(i)           (0x070u + 4u * (i))
#define BTW_EVQ_COUNT           0x090u
#define BTW_EVQ_W(i)            (0x094u + 4u * (i))
#define BTW_EVQ_POP             0x0A4u
#define BTW_LINE_IP(l, s)       (0x100u + 0x40u * (l) + 8u * (s))
#define BTW_LINE_PORT(l, s)     (0x104u + 0x40u * (l) + 8u * (s))
#define BTW_SESSION_ID(s)       (0x180u + 4u * (s))
#define BTW_COUNTER(i)          (0x200u + 4u * (i))
#define BTW_TEMPLATE(j)         (0x400u + 4u * (j))

#define BTW_ID_VALUE            0x42545701u

/* BUILD bits */
#define BTW_BUILD_LINE_B        (1u << 0)
#define BTW_BUILD_COALESCE      (1u << 1)

/* STATUS bits */
#define BTW_STATUS_INIT_BUSY      (1u << 0)
#define BTW_STATUS_ARMED          (1u << 1)
#define BTW_STATUS_INHIBIT        (1u << 2)
#define BTW_STATUS_GAP_INHIBIT    (1u << 3)
#define BTW_STATUS_EVQ_OVERFLOW   (1u << 4)
#define BTW_STATUS_OPT_INDEX_LOST (1u << 5)
#define BTW_STATUS_MSG_IN_FLIGHT  (1u << 6)
#define BTW_STATUS_CMDQ_FULL      (1u << 7)

/* field registers */
#define BTW_FIELD_OFFSET_MASK   0x7Fu
#define BTW_FIELD_LITTLE        (1u << 8)
#define BTW_FIELD_ENABLE        (1u << 31)

/* session states */
#define BTW_SES_DISABLED        0u
#define BTW_SES_LIVE            1u
#define BTW_SES_GAP             2u
#define BTW_SES_STALE           3u

/* command op codes */
#define BTW_OP_OPT_WRITE        0x01u
#define BTW_OP_OPT_READ         0x02u
#define BTW_OP_LOT_WRITE        0x03u
#define BTW_OP_LOT_READ         0x04u
#define BTW_OP_ADJUST           0x05u
#define BTW_OP_IOC_REMAINDER    0x06u
#define BTW_OP_POS_WRITE        0x07u
#define BTW_OP_POS_READ         0x08u
#define BTW_OP_UNFREEZE         0x09u
#define BTW_OP_EVALUATE         0x0Au
#define BTW_OP_SESSION_ENABLE   0x0Bu
#define BTW_OP_SESSION_DISABLE  0x0Cu
#define BTW_OP_SESSION_RESYNC   0x0Du
#define BTW_OP_ARM              0x0Eu
#define BTW_OP_KILL             0x0Fu

#define BTW_CMD_RESULT_DONE     0u
#define BTW_CMD_RESULT_REJECTED 1u

/* option write argument 1 */
#define BTW_OPT_VALID           (1u << 31)
#define BTW_OPT_UND_MASK        0x3FFu

/* lot write argument 1 */
#define BTW_LOT_MASK            0xFFFFu
#define BTW_LOT_MODE_SHIFT      16
#define BTW_ROUND_ZERO          0u
#define BTW_ROUND_NEAREST       1u
#define BTW_ROUND_AWAY          2u

/* event types */
#define BTW_EVT_RECORD_REJECTED 0x01u
#define BTW_EVT_FROZEN          0x02u
#define BTW_EVT_LOST            0x03u
#define BTW_EVT_STALE           0x04u
#define BTW_EVT_LOT_REJECTED    0x05u
#define BTW_EVT_OPT_INDEX_LOST  0x06u
#define BTW_EVT_QUEUE_REBUILD   0x07u
#define BTW_EVT_GAP_OPEN        0x10u
#define BTW_EVT_GAP_CLOSE       0x11u
#define BTW_EVT_MSG_COMMIT      0x12u
#define BTW_EVT_MSG_ABORT       0x13u
#define BTW_EVT_TYPE(w0)        (((w0) >> 24) & 0xFFu)
#define BTW_EVT_REASON(w0)      (((w0) >> 20) & 0xFu)
#define BTW_EVT_LINE(w0)        (((w0) >> 19) & 0x1u)
#define BTW_EVT_SESSION(w0)     (((w0) >> 16) & 0x7u)
#define BTW_EVT_UND(w0)         ((w0) & 0x3FFu)
#define BTW_EVT_CRITICAL(w0)    (BTW_EVT_TYPE(w0) < 0x10u)

/* record rejection reasons */
#define BTW_REJ_OPT_ID          1u
#define BTW_REJ_SIDE            2u
#define BTW_REJ_QTY             3u
#define BTW_REJ_OPT_INVALID     4u
#define BTW_REJ_OPT_DATA_ECC    5u
#define BTW_REJ_OPT_UND_ECC     6u

/* freeze reasons */
#define BTW_FRZ_POS_ECC         1u
#define BTW_FRZ_LOT_ECC         2u
#define BTW_FRZ_RESIDUAL_OVF    3u
#define BTW_FRZ_NET_OVF         4u
#define BTW_FRZ_OPT_ECC         5u

/* lot rejection reasons */
#define BTW_LOT_REJ_LOT         1u
#define BTW_LOT_REJ_RECIP       2u
#define BTW_LOT_REJ_BAND        3u
#define BTW_LOT_REJ_MODE        4u

/* abort reasons */
#define BTW_ABT_DEP             1u
#define BTW_ABT_KILL            2u

/* counter indices */
#define BTW_CNT_RX_BASE(l)      (16u * (l))
#define BTW_CNT_RX_FRAMES        0u
#define BTW_CNT_RX_RECORDS       1u
#define BTW_CNT_RX_DROP_ETH      2u
#define BTW_CNT_RX_DROP_IP_HDR   3u
#define BTW_CNT_RX_DROP_IP_CSUM  4u
#define BTW_CNT_RX_DROP_NO_MATCH 5u
#define BTW_CNT_RX_DROP_FEED_HDR 6u
#define BTW_CNT_RX_DROP_SHORT    7u
#define BTW_CNT_RX_DROP_INIT     8u
#define BTW_CNT_RX_VRD_MAC_ERR   9u
#define BTW_CNT_RX_VRD_UDP_CSUM  10u
#define BTW_CNT_RX_VRD_LEN       11u
#define BTW_CNT_WIN_ACCEPTED     32u
#define BTW_CNT_WIN_DUPLICATE    33u
#define BTW_CNT_WIN_PARKED       34u
#define BTW_CNT_WIN_REPLAYED     35u
#define BTW_CNT_WIN_LOST         36u
#define BTW_CNT_WIN_STALE        37u
#define BTW_CNT_WIN_DISABLED     38u
#define BTW_CNT_ECC_OPT_CORR     48u
#define BTW_CNT_ECC_OPT_UNCORR   49u
#define BTW_CNT_ECC_POS_CORR     50u
#define BTW_CNT_ECC_POS_UNCORR   51u
#define BTW_CNT_ECC_LOT_CORR     52u
#define BTW_CNT_ECC_LOT_UNCORR   53u
#define BTW_CNT_ECC_ORD_CORR     54u
#define BTW_CNT_ECC_ORD_UNCORR   55u
#define BTW_CNT_ECC_EVQ_CORR     56u
#define BTW_CNT_ECC_EVQ_UNCORR   57u
#define BTW_CNT_PIPE_REJECTED    64u
#define BTW_CNT_PIPE_UNDONE      65u
#define BTW_CNT_PIPE_COMMITTED   66u
#define BTW_CNT_PIPE_ABORTED     67u
#define BTW_CNT_PIPE_EVT_DROP    68u

/* sizes */
#define BTW_NUM_SESSIONS        8u
#define BTW_NUM_OPTIONS         16384u
#define BTW_NUM_UNDERLYINGS     1024u
#define BTW_WINDOW              512u
#define BTW_TPL_BYTES           128u
#define BTW_EVQ_DEPTH           64u
#define BTW_EVQ_CRITICAL_RESERVE 16u
#define BTW_CMDQ_DEPTH          8u

#endif
