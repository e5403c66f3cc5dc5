// Session record layout

// Each unit uses a subset of these
/* verilator lint_off UNUSEDPARAM */

localparam REC_STATE       = 0;
localparam REC_TS_OK       = REC_STATE + ST_W;
localparam REC_SACK_OK     = REC_TS_OK + 1;
localparam REC_WS_OK       = REC_SACK_OK + 1;
localparam REC_IN_RECOVERY = REC_WS_OK + 1;
localparam REC_FIN_RCVD    = REC_IN_RECOVERY + 1;
localparam REC_RTT_OK      = REC_FIN_RCVD + 1;
localparam REC_ACK_NOW     = REC_RTT_OK + 1;
localparam REC_CTL         = REC_ACK_NOW + 1;
localparam REC_ISS         = REC_CTL + CTL_W;
localparam REC_IRS         = REC_ISS + SEQ_W;
localparam REC_SND_UNA     = REC_IRS + SEQ_W;
localparam REC_SND_NXT     = REC_SND_UNA + SEQ_W;
localparam REC_SND_WND     = REC_SND_NXT + SEQ_W;
localparam REC_SND_WL1     = REC_SND_WND + SEQ_W;
localparam REC_SND_WL2     = REC_SND_WL1 + SEQ_W;
localparam REC_SND_SCALE   = REC_SND_WL2 + SEQ_W;
localparam REC_RCV_SCALE   = REC_SND_SCALE + 4;
localparam REC_RCV_NXT     = REC_RCV_SCALE + 4;
localparam REC_RCV_ADV     = REC_RCV_NXT + SEQ_W;
localparam REC_LAST_ACK_SENT = REC_RCV_ADV + SEQ_W;
localparam REC_TS_RECENT   = REC_LAST_ACK_SENT + SEQ_W;
localparam REC_MSS         = REC_TS_RECENT + TS_W;
localparam REC_CFG_MSS     = REC_MSS + 16;
localparam REC_CFG_WSCALE  = REC_CFG_MSS + 16;
localparam REC_CFG_OPT     = REC_CFG_WSCALE + 4;
localparam REC_CWND        = REC_CFG_OPT + 3;
localparam REC_SSTHRESH    = REC_CWND + SEQ_W;
localparam REC_BYTES_ACKED = REC_SSTHRESH + SEQ_W;
localparam REC_DUPACKS     = REC_BYTES_ACKED + SEQ_W;
localparam REC_RECOVER     = REC_DUPACKS + 4;
localparam REC_SACK_N      = REC_RECOVER + SEQ_W;
localparam REC_SACK        = REC_SACK_N + 3;
localparam REC_HIGH_RXT    = REC_SACK + 4 * 2 * SEQ_W;
localparam REC_PIPE        = REC_HIGH_RXT + SEQ_W;
localparam REC_SRTT        = REC_PIPE + SEQ_W;
localparam REC_RTTVAR      = REC_SRTT + 24;
localparam REC_RTO         = REC_RTTVAR + 24;
localparam REC_BACKOFF     = REC_RTO + 24;
localparam REC_TMW         = REC_BACKOFF + 4;
localparam REC_DACK_SEGS   = REC_TMW + TMW_W;
localparam REC_LAST_SEND   = REC_DACK_SEGS + 2;
localparam REC_PROBES      = REC_LAST_SEND + TS_W;
localparam REC_CMD_TAG     = REC_PROBES + 4;
localparam REC_CNT_TX_SEG  = REC_CMD_TAG + 16;
localparam REC_CNT_RX_SEG  = REC_CNT_TX_SEG + 32;
localparam REC_CNT_RTX     = REC_CNT_RX_SEG + 32;
localparam REC_CNT_DROP    = REC_CNT_RTX + 32;
localparam REC_CNT_DUPACK  = REC_CNT_DROP + 32;
// Connection lifecycle
localparam REC_CTL_AGAIN   = REC_CNT_DUPACK + 32;
localparam REC_KEEP_SENT   = REC_CTL_AGAIN + 1;
localparam REC_FIN_TRIES   = REC_KEEP_SENT + 4;
// Loss recovery: go-back-N after an RTO
localparam REC_LR_GBN      = REC_FIN_TRIES + 4;
// The pending RST answers a segment. REC_SND_WL2, which has no use before the
// connection is synchronized, then holds the answer's sequence number.
localparam REC_RST_ANSWER  = REC_LR_GBN + 1;
// Owed ACKs: REC_ACK_NOW marks the first, and REC_ACK_MORE counts those beyond it
localparam ACK_MORE_W      = 4;
localparam REC_ACK_MORE    = REC_RST_ANSWER + 1;
localparam REC_W           = REC_ACK_MORE + ACK_MORE_W;

// Bits of REC_CFG_OPT
localparam RCFG_TS   = 0;
localparam RCFG_SACK = 1;
localparam RCFG_WS   = 2;

/* verilator lint_on UNUSEDPARAM */
