#ifndef BRG_REGS_H
#define BRG_REGS_H

/* Bergamo-RTR register offsets, byte addresses on the AXI4-Lite port */

#define BRG_ID                0x0000u
#define BRG_VERSION           0x0004u
#define BRG_CONTROL           0x0008u
#define BRG_LOCAL_NID         0x000Cu
#define BRG_CLASS_VC          0x0010u
#define BRG_ADAPT_WEIGHT      0x0014u
#define BRG_PORT_ENABLE       0x0018u
#define BRG_PORT_STATUS       0x001Cu
#define BRG_TIMEOUT           0x0020u
#define BRG_QUIET             0x0024u
#define BRG_ACK_TIMER         0x0028u
#define BRG_EVENT_ENABLE      0x002Cu
#define BRG_IRQ_CAUSE         0x0030u
#define BRG_IRQ_ENABLE        0x0034u
#define BRG_ID_STATUS         0x0038u
#define BRG_STORE_STATUS      0x003Cu
#define BRG_STALE_ACK         0x0040u
#define BRG_CLASS_BUSY        0x0044u
#define BRG_ORD_COUNT(c)      (0x0080u + 4u * (c))
#define BRG_PORT_CNT(p, c)    (0x0100u + 0x40u * (p) + 4u * (c))
#define BRG_ERR_COUNT         0x0200u
#define BRG_ERR_LAST(w)       (0x0210u + 4u * (w))
#define BRG_CTX_SELECT        0x0300u
#define BRG_CTX_STATE         0x0304u
#define BRG_CTX_NEXT_SEQ      0x0308u
#define BRG_CTX_CNT(c)        (0x0320u + 4u * (c))

#define BRG_ID_VALUE          0x42524754u
#define BRG_VERSION_VALUE     0x00010001u

/* CONTROL */
#define BRG_CONTROL_ENABLE    (1u << 0)

/* CLASS_VC: bit c set puts class c on the response VC; CLASS_BUSY: bit c set
   while class c has ordered packets outstanding; ORD_COUNT: count in 12:0 */
#define BRG_CLASS_VC_RESET    0xF0u
#define BRG_CLASS_RSP(c)      (1u << (c))
#define BRG_ORD_COUNT_MASK    0x1FFFu

/* ADAPT_WEIGHT */
#define BRG_WEIGHT_QUEUE(w)   ((w) & 0xFu)
#define BRG_WEIGHT_CREDIT(w)  (((w) & 0xFu) << 4)
#define BRG_WEIGHT_HINT(w)    (((w) & 0xFu) << 8)

/* port counters, index c of BRG_PORT_CNT */
#define BRG_CNT_RX_PKT        0u
#define BRG_CNT_RX_ACK        1u
#define BRG_CNT_CRC_ERR       2u
#define BRG_CNT_NID_ERR       3u
#define BRG_CNT_OVERRUN       4u
#define BRG_CNT_FRAMING       5u
#define BRG_CNT_TX_PKT        6u
#define BRG_CNT_TX_ACK        7u
#define BRG_CNT_TX_CTRL       8u
#define BRG_CNT_DISCARD       9u
#define BRG_CNT_EVT_LOST      10u

/* CTX_SELECT: context in bits 7:0; a write with CLEAR zeroes its counters */
#define BRG_CTX_SELECT_CLEAR  (1u << 31)

/* context counters, index c of BRG_CTX_CNT */
#define BRG_CTX_CNT_POST         0u
#define BRG_CTX_CNT_MSG          1u
#define BRG_CTX_CNT_MSG_MATCH    2u
#define BRG_CTX_CNT_POST_MATCH   3u
#define BRG_CTX_CNT_UNEXP        4u
#define BRG_CTX_CNT_NOT_MATCHED  5u
#define BRG_CTX_CNT_HANDOFF      6u
#define BRG_CTX_CNT_CANCEL       7u
#define BRG_CTX_CNT_REJECT       8u

/* CTX_STATE */
#define BRG_CTX_DISABLED      0u
#define BRG_CTX_ACTIVE        1u
#define BRG_CTX_PURGING       2u
#define BRG_CTX_SOFTWARE      3u

/* event types, bits 127:124 of an event record and bits of EVENT_ENABLE,
   IRQ_CAUSE and IRQ_ENABLE */
#define BRG_EVT_ACK           0u
#define BRG_EVT_TIMEOUT       1u
#define BRG_EVT_MATCH         2u
#define BRG_EVT_HANDOFF       3u
#define BRG_EVT_HANDOFF_DONE  4u
#define BRG_EVT_DISABLE_DONE  5u
#define BRG_EVT_RESUME_DONE   6u
#define BRG_EVT_POST_REJECTED 7u
#define BRG_EVT_CANCEL_DONE   8u
#define BRG_EVT_CANCEL_MISS   9u
#define BRG_EVT_PORT_DOWN     10u
#define BRG_EVT_PORT_UP       11u
#define BRG_EVT_ERROR         12u

/* IRQ_CAUSE and IRQ_ENABLE bit without an event type: a port lost an event */
#define BRG_IRQ_EVT_LOST      15u

/* error codes, bits 7:0 of an ERROR event body */
#define BRG_ERR_HDR_CRC       1u
#define BRG_ERR_DST_NID       2u
#define BRG_ERR_OVERRUN       3u
#define BRG_ERR_FRAMING       4u
#define BRG_ERR_LEN_MISMATCH  5u
#define BRG_ERR_FROZEN_DROP   6u
#define BRG_ERR_PIN_DOWN_DROP 7u
#define BRG_ERR_BAD_OPCODE    8u
#define BRG_ERR_BAD_COMMAND   9u
#define BRG_ERR_CTX_STATE     10u
#define BRG_ERR_BAD_LENGTH    11u
#define BRG_ERR_CLASS_VC_BUSY 12u

/* ERROR event source, bits 11:8: a stream or port number, or one of these */
#define BRG_ERR_SRC_CSR       14u
#define BRG_ERR_SRC_RCMD      15u

/* receive command opcodes, bits 2:0 of a receive command */
#define BRG_RCMD_POST         0u
#define BRG_RCMD_CANCEL       1u
#define BRG_RCMD_CTX_ENABLE   2u
#define BRG_RCMD_CTX_DISABLE  3u
#define BRG_RCMD_RESUME_CTX   4u
#define BRG_RCMD_RESUME_FLOW  5u

/* receive command fields, as bit positions of the 256-bit command;
   a field of w bits at position p sits in bits p+w-1:p */
#define BRG_RCMD_WIDTH        256u
#define BRG_RCMD_OP_POS       0u
#define BRG_RCMD_COOKIE_POS   3u
#define BRG_RCMD_TAG_POS      35u
#define BRG_RCMD_RANK_POS     67u
#define BRG_RCMD_CTX_POS      91u
#define BRG_RCMD_ANY_TAG_POS  107u
#define BRG_RCMD_ANY_SRC_POS  108u
#define BRG_RCMD_REPIN_POS    109u
#define BRG_RCMD_MASK_POS     128u

/* HANDOFF event reasons, bits 19:16 of the event record */
#define BRG_HOFF_CHAIN        1u
#define BRG_HOFF_POSTED       2u
#define BRG_HOFF_UNEXP        3u
#define BRG_HOFF_AGE_WALK     4u

/* match status, bits 258:256 of the ejection header beat */
#define BRG_MST_NONE          0u
#define BRG_MST_MATCHED       1u
#define BRG_MST_UNEXPECTED    2u
#define BRG_MST_HANDED_OFF    3u
#define BRG_MST_NOT_MATCHED   4u

#endif
