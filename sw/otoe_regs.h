/* Orewa-TOE register map, ring formats and codes */
#ifndef OTOE_REGS_H
#define OTOE_REGS_H

#include <stdint.h>

/* Global registers */
#define OTOE_ID               0x0000u
#define OTOE_VERSION          0x0004u
#define OTOE_STATUS           0x0008u
#define OTOE_PORT_MAC_LO      0x0010u
#define OTOE_PORT_MAC_HI      0x0014u
#define OTOE_PORT_IP          0x0018u
#define OTOE_VLAN             0x001Cu
#define OTOE_RCV_WND          0x0020u
#define OTOE_RCV_WSCALE       0x0024u
#define OTOE_TS_TICK          0x0028u
#define OTOE_TS_NOW           0x002Cu
#define OTOE_RTO_MIN          0x0030u
#define OTOE_RTO_MAX          0x0034u
#define OTOE_RTO_INIT         0x0038u
#define OTOE_DACK_TICKS       0x003Cu
#define OTOE_KEEP_TICKS       0x0040u
#define OTOE_TW_TICKS         0x0044u
#define OTOE_SYN_RETRIES      0x00C0u
#define OTOE_KEEP_PROBES      0x00C4u
#define OTOE_RTO_LIMIT        0x0048u
#define OTOE_FW2_TICKS        0x004Cu
#define OTOE_IRQ_CAUSE        0x0050u
#define OTOE_IRQ_MASK         0x0054u
#define OTOE_IRQ_MOD_COUNT    0x0058u
#define OTOE_IRQ_MOD_TIME     0x005Cu
#define OTOE_SQ_BASE_LO       0x0060u
#define OTOE_SQ_BASE_HI       0x0064u
#define OTOE_SQ_SIZE          0x0068u
#define OTOE_SQ_PI            0x006Cu
#define OTOE_SQ_CI            0x0070u
#define OTOE_RQ_BASE_LO       0x0080u
#define OTOE_RQ_BASE_HI       0x0084u
#define OTOE_RQ_SIZE          0x0088u
#define OTOE_RQ_PI            0x008Cu
#define OTOE_RQ_CI            0x0090u
#define OTOE_DMA_CTRL         0x00A0u
#define OTOE_DMA_STATUS       0x00A4u

/* Session staging */
#define OTOE_SESS_SEL         0x0100u
#define OTOE_SESS_CMD         0x0104u
#define OTOE_SESS_LOCAL_PORT  0x0108u
#define OTOE_SESS_REMOTE_PORT 0x010Cu
#define OTOE_SESS_REMOTE_IP   0x0110u
#define OTOE_SESS_NH_MAC_LO   0x0114u
#define OTOE_SESS_NH_MAC_HI   0x0118u
#define OTOE_SESS_MSS         0x011Cu
#define OTOE_SESS_OPT         0x0120u
#define OTOE_SESS_FRAMING     0x0124u
#define OTOE_SESS_TBUCKET     0x0128u
#define OTOE_SESS_QUOTA       0x012Cu
#define OTOE_SESS_ST_STATE    0x0140u
#define OTOE_SESS_ST_SND_UNA  0x0144u
#define OTOE_SESS_ST_SND_NXT  0x0148u
#define OTOE_SESS_ST_RCV_NXT  0x014Cu
#define OTOE_SESS_ST_SND_WND  0x0150u
#define OTOE_SESS_ST_CWND     0x0154u
#define OTOE_SESS_ST_TX_SEGS  0x0158u
#define OTOE_SESS_ST_RX_SEGS  0x015Cu
#define OTOE_SESS_ST_RTX      0x0160u
#define OTOE_SESS_ST_DROPS    0x0164u
#define OTOE_SESS_ST_DUP_ACKS 0x0168u

/* Template staging */
#define OTOE_TPL_SEL          0x0200u
#define OTOE_TPL_CMD          0x0204u
#define OTOE_TPL_WORD         0x0208u
#define OTOE_TPL_DATA(n)      (0x0220u + 4u * (n))
#define OTOE_TPL_LEN          0x0240u
#define OTOE_TPL_LATE(n)      (0x0244u + 4u * (n))
#define OTOE_TPL_COMP         0x0254u
#define OTOE_TPL_MLEN         0x0258u

/* Counters */
#define OTOE_CNT_RX_FRAMES       0x0300u
#define OTOE_CNT_RX_BAD_FCS      0x0304u
#define OTOE_CNT_RX_BAD_IP_CSUM  0x0308u
#define OTOE_CNT_RX_BAD_TCP_CSUM 0x030Cu
#define OTOE_CNT_RX_MALFORMED    0x0310u
#define OTOE_CNT_RX_TO_HOST      0x0314u
#define OTOE_CNT_RX_PAYLOAD_FULL 0x0318u
#define OTOE_CNT_RX_SEGMENTS     0x031Cu
#define OTOE_CNT_RX_RING_DROP    0x0320u
#define OTOE_CNT_RX_MESSAGES     0x0324u
#define OTOE_CNT_TRIG_ACCEPT     0x0328u
#define OTOE_CNT_TRIG_REFUSE     0x032Cu
#define OTOE_CNT_FP_COMMIT       0x0330u
#define OTOE_CNT_FP_ABORT        0x0334u
#define OTOE_CNT_LATE_MISS       0x0338u
#define OTOE_CNT_NO_DECISION     0x033Cu
#define OTOE_CNT_STALE_TAG       0x0340u
#define OTOE_CNT_TX_FRAMES       0x0344u
#define OTOE_CNT_SQ_ENTRIES      0x0348u
#define OTOE_CNT_RQ_RECORDS      0x034Cu
#define OTOE_CNT_AXI_ERRORS      0x0350u
#define OTOE_CNT_RQ_DROP         0x0354u
#define OTOE_CNT_FAST_RTX        0x0358u
#define OTOE_CNT_RTO_EXPIRED     0x035Cu
#define OTOE_CNT_RECOVERIES      0x0360u
#define OTOE_CNT_RTX_SEGMENTS    0x0364u
#define OTOE_CNT_RX_EVQ_DROP     0x0368u

/* Register fields */
#define OTOE_ID_VALUE            0x4F544F45u
#define OTOE_STATUS_INIT_DONE    (1u << 0)
#define OTOE_STATUS_TPL_BUSY     (1u << 1)
#define OTOE_VLAN_ENABLE         (1u << 16)
#define OTOE_IRQ_RQ              (1u << 0)
#define OTOE_IRQ_SQ_ERROR        (1u << 1)
#define OTOE_IRQ_RQ_ERROR        (1u << 2)
#define OTOE_IRQ_CFG_ERROR       (1u << 3)
#define OTOE_DMA_SQ_ENABLE       (1u << 0)
#define OTOE_DMA_RQ_ENABLE       (1u << 1)
#define OTOE_DMA_SQ_HALTED       (1u << 0)
#define OTOE_DMA_RQ_HALTED       (1u << 1)
#define OTOE_DMA_SQ_ERROR        (1u << 2)
#define OTOE_DMA_RQ_ERROR        (1u << 3)
#define OTOE_SESS_CMD_COMMIT     1u
#define OTOE_SESS_CMD_READ       2u
#define OTOE_SESS_CMD_BUSY       (1u << 0)
#define OTOE_SESS_CMD_REFUSED    (1u << 1)
#define OTOE_SESS_CMD_DUPLICATE  (1u << 2)
#define OTOE_SESS_OPT_TS         (1u << 4)
#define OTOE_SESS_OPT_SACK       (1u << 5)
#define OTOE_SESS_OPT_WS         (1u << 6)
#define OTOE_SESS_FRAMING_ENABLE (1u << 8)
#define OTOE_TPL_CMD_WRITE       1u
#define OTOE_TPL_CMD_VALIDATE    2u
#define OTOE_TPL_CMD_INVALIDATE  3u
#define OTOE_TPL_CMD_REFUSED     (1u << 1)
#define OTOE_TPL_FIELD(en, off, width) \
  ((uint32_t)(en) | ((uint32_t)(off) << 1) | ((uint32_t)(width) << 8))
#define OTOE_TPL_MLEN_FIELD(en, off, width, big_endian, adjust)            \
  ((uint32_t)(en) | ((uint32_t)(off) << 1) | ((uint32_t)(width) << 8) |   \
   ((uint32_t)(big_endian) << 11) | ((uint32_t)(uint16_t)(adjust) << 16))

/* TCP states in SESS_ST_STATE */
enum otoe_tcp_state {
  OTOE_ST_CLOSED = 0,
  OTOE_ST_SYN_SENT = 1,
  OTOE_ST_ESTABLISHED = 2,
  OTOE_ST_FIN_WAIT_1 = 3,
  OTOE_ST_FIN_WAIT_2 = 4,
  OTOE_ST_CLOSING = 5,
  OTOE_ST_TIME_WAIT = 6,
  OTOE_ST_CLOSE_WAIT = 7,
  OTOE_ST_LAST_ACK = 8
};

/* Trigger refusal reasons */
enum otoe_trigger_reason {
  OTOE_RSN_OK = 0,
  OTOE_RSN_NOT_READY = 1,
  OTOE_RSN_NOT_ESTABLISHED = 2,
  OTOE_RSN_NO_WINDOW = 3,
  OTOE_RSN_NO_CWND = 4,
  OTOE_RSN_RATE_LIMITED = 5,
  OTOE_RSN_BUSY = 6,
  OTOE_RSN_TEMPLATE_INVALID = 7,
  OTOE_RSN_BUFFER_FULL = 8
};

/* Trigger outcome status */
enum otoe_outcome {
  OTOE_OUT_COMMITTED = 0,
  OTOE_OUT_ABORT_STRATEGY = 1,
  OTOE_OUT_ABORT_LATE_FIELD = 2,
  OTOE_OUT_ABORT_NO_DECISION = 3,
  OTOE_OUT_ABORT_RESET = 4
};

/* Submission ring entry, 32 bytes */
enum otoe_sq_opcode {
  OTOE_SQ_NOP = 0,
  OTOE_SQ_OPEN = 1,
  OTOE_SQ_CLOSE = 2,
  OTOE_SQ_ABORT = 3,
  OTOE_SQ_SEND = 4,
  OTOE_SQ_RAW = 5
};

struct otoe_sq_entry {
  uint64_t word0; /* [7:0] opcode, [23:16] session, [47:32] length, [63:48] tag */
  uint64_t addr;  /* payload address for SEND and RAW */
  uint64_t iss;   /* [31:0] initial send sequence for OPEN */
  uint64_t reserved;
};

#define OTOE_SQ_WORD0(opcode, session, length, tag)                      \
  ((uint64_t)(uint8_t)(opcode) | ((uint64_t)(uint8_t)(session) << 16) | \
   ((uint64_t)(uint16_t)(length) << 32) | ((uint64_t)(uint16_t)(tag) << 48))

/* Completion status */
enum otoe_completion {
  OTOE_CPL_OK = 0,
  OTOE_CPL_BAD_STATE = 1,
  OTOE_CPL_TOO_LONG = 2,
  OTOE_CPL_NOT_SUPPORTED = 3,
  OTOE_CPL_DMA_ERROR = 4,
  OTOE_CPL_BAD_OPCODE = 5
};

/* Receive ring record header, 8 bytes, then data padded to 8 bytes */
enum otoe_rq_type {
  OTOE_RQ_PAD = 0,
  OTOE_RQ_MESSAGE = 1,
  OTOE_RQ_RAW = 2,
  OTOE_RQ_EVENT = 3,
  OTOE_RQ_COMPLETION = 4
};

enum otoe_rq_event {
  OTOE_EV_ESTABLISHED = 1,
  OTOE_EV_RESET = 2,
  OTOE_EV_CLOSED = 3,
  OTOE_EV_OPEN_FAILED = 4,
  OTOE_EV_PEER_CLOSED = 6,
  OTOE_EV_FW2_TIMEOUT = 7
};

#define OTOE_RQ_MSG_START       (1u << 0)
#define OTOE_RQ_MSG_END         (1u << 1)
#define OTOE_RQ_TYPE(h)         ((unsigned)((h) & 0xFFu))
#define OTOE_RQ_FLAGS(h)        ((unsigned)(((h) >> 8) & 0xFFu))
#define OTOE_RQ_SESSION(h)      ((unsigned)(((h) >> 16) & 0xFFu))
#define OTOE_RQ_CODE(h)         ((unsigned)(((h) >> 24) & 0xFFu))
#define OTOE_RQ_LENGTH(h)       ((unsigned)(((h) >> 32) & 0xFFFFu))
#define OTOE_RQ_TAG(h)          ((unsigned)(((h) >> 48) & 0xFFFFu))
#define OTOE_RQ_RECORD_BYTES(h) (8u + ((OTOE_RQ_LENGTH(h) + 7u) & ~7u))

#endif
