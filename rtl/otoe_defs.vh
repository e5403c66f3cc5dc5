// Orewa-TOE shared constants

// Each unit uses a subset of these
/* verilator lint_off UNUSEDPARAM */

// Widths that do not scale with parameters
localparam DATA_W       = 64;
localparam KEEP_W       = 8;
localparam SEQ_W        = 32;
localparam TS_W         = 32;
localparam LEN_W        = 16;
localparam RX_TAG_W     = 3;
localparam TID_W        = 8;
localparam TAG_W        = 4;
localparam TAG_GEN_W    = 3;
localparam REASON_W     = 4;
localparam STATUS_W     = 4;
localparam CREDIT_W     = 17;
localparam CELL_BYTES   = 64;
localparam WORD256_W    = 256;
localparam TPL_BYTES    = 128;
localparam LATE_FIELDS  = 4;
localparam AXIL_ADDR_W  = 16;
localparam AXIL_DATA_W  = 32;
localparam AXI_ADDR_W   = 64;
localparam AXI_ID_W     = 4;
localparam EXEC_LAT     = 3;

// Ethernet, IPv4 and TCP
localparam ETHERTYPE_IPV4 = 16'h0800;
localparam ETHERTYPE_ARP  = 16'h0806;
localparam ETHERTYPE_VLAN = 16'h8100;
localparam IP_PROTO_TCP   = 8'd6;
localparam IP_PROTO_ICMP  = 8'd1;
localparam ETH_HDR_BYTES  = 14;
localparam VLAN_TAG_BYTES = 4;
localparam IPV4_HDR_BYTES = 20;
localparam TCP_HDR_BYTES  = 20;
localparam TCP_TS_HDR_BYTES = 32;
localparam PAYLOAD_OFF_PLAIN     = 54;
localparam PAYLOAD_OFF_TS        = 66;
localparam PAYLOAD_OFF_VLAN      = 58;
localparam PAYLOAD_OFF_VLAN_TS   = 70;
localparam TCP_CSUM_BEAT         = 6;

// Byte offsets of TCP header fields in an untagged frame (a VLAN tag adds VLAN_TAG_BYTES)
localparam TCP_HDR_OFF           = ETH_HDR_BYTES + IPV4_HDR_BYTES;
localparam TCP_SEQ_OFF           = TCP_HDR_OFF + 4;
localparam TCP_ACK_OFF           = TCP_HDR_OFF + 8;
localparam TCP_WIN_OFF           = TCP_HDR_OFF + 14;
localparam TCP_CSUM_OFF          = TCP_HDR_OFF + 16;
localparam TCP_TSVAL_OFF         = TCP_HDR_OFF + TCP_HDR_BYTES + 4;

// TCP flag bits in the flags byte
localparam TCPF_FIN = 0;
localparam TCPF_SYN = 1;
localparam TCPF_RST = 2;
localparam TCPF_PSH = 3;
localparam TCPF_ACK = 4;
localparam TCPF_URG = 5;
localparam TCPF_ECE = 6;
localparam TCPF_CWR = 7;

// TCP options
localparam TCPOPT_EOL   = 8'd0;
localparam TCPOPT_NOP   = 8'd1;
localparam TCPOPT_MSS   = 8'd2;
localparam TCPOPT_WS    = 8'd3;
localparam TCPOPT_SACKP = 8'd4;
localparam TCPOPT_SACK  = 8'd5;
localparam TCPOPT_TS    = 8'd8;

// TCP states
localparam ST_W           = 4;
localparam ST_CLOSED      = 4'd0;
localparam ST_SYN_SENT    = 4'd1;
localparam ST_ESTABLISHED = 4'd2;
localparam ST_FIN_WAIT_1  = 4'd3;
localparam ST_FIN_WAIT_2  = 4'd4;
localparam ST_CLOSING     = 4'd5;
localparam ST_TIME_WAIT   = 4'd6;
localparam ST_CLOSE_WAIT  = 4'd7;
localparam ST_LAST_ACK    = 4'd8;

// Trigger refusal reasons (s_trig_reason) and host reservation reasons
localparam RSN_OK           = 4'd0;
localparam RSN_NOT_READY    = 4'd1;
localparam RSN_NOT_EST      = 4'd2;
localparam RSN_NO_WINDOW    = 4'd3;
localparam RSN_NO_CWND      = 4'd4;
localparam RSN_RATE_LIMITED = 4'd5;
localparam RSN_BUSY         = 4'd6;
localparam RSN_TPL_INVALID  = 4'd7;
localparam RSN_BUFFER_FULL  = 4'd8;
localparam RSN_TOO_LONG     = 4'd9;

// Trigger outcome status (m_outcome_status)
localparam OUT_COMMITTED     = 4'd0;
localparam OUT_ABORT_STRAT   = 4'd1;
localparam OUT_ABORT_LATE    = 4'd2;
localparam OUT_ABORT_NODEC   = 4'd3;
localparam OUT_ABORT_RESET   = 4'd4;

// Submission ring opcodes
localparam SQ_OP_NOP   = 8'd0;
localparam SQ_OP_OPEN  = 8'd1;
localparam SQ_OP_CLOSE = 8'd2;
localparam SQ_OP_ABORT = 8'd3;
localparam SQ_OP_SEND  = 8'd4;
localparam SQ_OP_RAW   = 8'd5;

// Command completion status
localparam CPL_OK            = 4'd0;
localparam CPL_BAD_STATE     = 4'd1;
localparam CPL_TOO_LONG      = 4'd2;
localparam CPL_NOT_SUPPORTED = 4'd3;
localparam CPL_DMA_ERROR     = 4'd4;
localparam CPL_BAD_OPCODE    = 4'd5;
localparam CPL_RESET         = 4'd6;

// Receive ring record types
localparam RQ_REC_PAD     = 8'd0;
localparam RQ_REC_MSG     = 8'd1;
localparam RQ_REC_RAW     = 8'd2;
localparam RQ_REC_EVENT   = 8'd3;
localparam RQ_REC_CPL     = 8'd4;

// Session events in event records
localparam HEV_W           = 4;
localparam HEV_NONE        = 4'd0;
localparam HEV_ESTABLISHED = 4'd1;
localparam HEV_RESET       = 4'd2;
localparam HEV_CLOSED      = 4'd3;
localparam HEV_OPEN_FAILED = 4'd4;
localparam HEV_COMPLETION  = 4'd5;
localparam HEV_FW2_TIMEOUT = 4'd7;

// Pipeline requesters
localparam EVS_W     = 3;
localparam EVS_TX    = 3'd0;
localparam EVS_RX    = 3'd1;
localparam EVS_TIMER = 3'd2;
localparam EVS_HOST  = 3'd3;
localparam EVS_REG   = 3'd4;
localparam EVS_INIT  = 3'd7;

// Transmit outcome kinds
localparam TXK_W          = 3;
localparam TXK_DATA       = 3'd1;
localparam TXK_DATA_ABORT = 3'd2;
localparam TXK_SYN        = 3'd3;
localparam TXK_FIN        = 3'd4;
localparam TXK_ACK        = 3'd5;
localparam TXK_RTX        = 3'd6;
localparam TXK_RST        = 3'd7;

// Timer kinds, one bit each
localparam TMK_W       = 5;
localparam TMK_RTO     = 0;
localparam TMK_DACK    = 1;
localparam TMK_PERSIST = 2;
localparam TMK_KEEP    = 3;
localparam TMK_TW      = 4;

// Control-frame requests in the mirrors, one bit each
localparam CTL_W     = 5;
localparam CTL_SYN   = 0;
localparam CTL_FIN   = 1;
localparam CTL_RST   = 2;
localparam CTL_PROBE = 3;
localparam CTL_KEEP  = 4;

// Host command ops into the pipeline
localparam HOP_W     = 3;
localparam HOP_OPEN  = 3'd1;
localparam HOP_CLOSE = 3'd2;
localparam HOP_ABORT = 3'd3;

// Register requests into the pipeline
localparam ROP_W      = 2;
localparam ROP_READ   = 2'd1;
localparam ROP_CONFIG = 2'd2;

// Retransmission buffer updates from write-back
localparam RBU_W       = 2;
localparam RBU_ACK     = 2'd1;
localparam RBU_RELEASE = 2'd2;

// Receive event from rx parse (one valid TCP segment of a matched session)
localparam RXE_SEQ      = 0;
localparam RXE_ACK      = RXE_SEQ + SEQ_W;
localparam RXE_WND      = RXE_ACK + SEQ_W;
localparam RXE_FLAGS    = RXE_WND + 16;
localparam RXE_PLEN     = RXE_FLAGS + 8;
localparam RXE_PAY_OK   = RXE_PLEN + LEN_W;
localparam RXE_MSS_V    = RXE_PAY_OK + 1;
localparam RXE_MSS      = RXE_MSS_V + 1;
localparam RXE_WS_V     = RXE_MSS + 16;
localparam RXE_WS       = RXE_WS_V + 1;
localparam RXE_SACKP    = RXE_WS + 4;
localparam RXE_TS_V     = RXE_SACKP + 1;
localparam RXE_TSVAL    = RXE_TS_V + 1;
localparam RXE_TSECR    = RXE_TSVAL + TS_W;
localparam RXE_SACK_N   = RXE_TSECR + TS_W;
localparam RXE_SACK     = RXE_SACK_N + 3;
localparam RXE_TAG      = RXE_SACK + 4 * 2 * SEQ_W;
localparam RXE_W        = RXE_TAG + RX_TAG_W;

// Transmit outcome from tx out
localparam TXE_KIND   = 0;
localparam TXE_SEQ    = TXE_KIND + TXK_W;
localparam TXE_LEN    = TXE_SEQ + SEQ_W;
localparam TXE_REL    = TXE_LEN + LEN_W;
localparam TXE_ACK    = TXE_REL + LEN_W;
localparam TXE_TSVAL  = TXE_ACK + SEQ_W;
localparam TXE_FIN    = TXE_TSVAL + TS_W;
localparam TXE_W      = TXE_FIN + 1;

// Timer expiry hint
localparam TME_KIND   = 0;
localparam TME_W      = TMK_W;

// Host command from host DMA
localparam HCE_OP     = 0;
localparam HCE_TAG    = HCE_OP + HOP_W;
localparam HCE_ISS    = HCE_TAG + 16;
localparam HCE_W      = HCE_ISS + SEQ_W;

// Session static configuration, staged in registers and broadcast on commit
localparam SCFG_LOCAL_PORT  = 0;
localparam SCFG_REMOTE_PORT = SCFG_LOCAL_PORT + 16;
localparam SCFG_REMOTE_IP   = SCFG_REMOTE_PORT + 16;
localparam SCFG_NH_MAC      = SCFG_REMOTE_IP + 32;
localparam SCFG_MSS         = SCFG_NH_MAC + 48;
localparam SCFG_OPT_TS      = SCFG_MSS + 16;
localparam SCFG_OPT_SACK    = SCFG_OPT_TS + 1;
localparam SCFG_OPT_WS      = SCFG_OPT_SACK + 1;
localparam SCFG_FRAME_EN    = SCFG_OPT_WS + 1;
localparam SCFG_FRAME_TPL   = SCFG_FRAME_EN + 1;
localparam SCFG_TB_PERIOD   = SCFG_FRAME_TPL + TID_W;
localparam SCFG_TB_BURST    = SCFG_TB_PERIOD + 16;
localparam SCFG_QUOTA       = SCFG_TB_BURST + 8;
localparam SCFG_VALID       = SCFG_QUOTA + 12;
localparam SCFG_W           = SCFG_VALID + 1;

// Template descriptor, broadcast when a template is marked valid or invalid
localparam TD_VALID      = 0;
localparam TD_LEN        = TD_VALID + 1;
localparam TD_LATE       = TD_LEN + 8;
localparam TD_LATE_EN    = 0;
localparam TD_LATE_OFF   = 1;
localparam TD_LATE_WIDTH = 8;
localparam TD_LATE_W     = 12;
localparam TD_COMP_EN    = TD_LATE + LATE_FIELDS * TD_LATE_W;
localparam TD_COMP_OFF   = TD_COMP_EN + 1;
localparam TD_MLEN_EN    = TD_COMP_OFF + 7;
localparam TD_MLEN_OFF   = TD_MLEN_EN + 1;
localparam TD_MLEN_WIDTH = TD_MLEN_OFF + 7;
localparam TD_MLEN_BE    = TD_MLEN_WIDTH + 3;
localparam TD_MLEN_ADJ   = TD_MLEN_BE + 1;
localparam TDESC_W       = TD_MLEN_ADJ + 16;

// Dynamic half of the transmit header shadow, written at write-back
localparam HS_RCV_NXT = 0;
localparam HS_WIN     = HS_RCV_NXT + SEQ_W;
localparam HS_TSECR   = HS_WIN + 16;
localparam HS_TS_OK   = HS_TSECR + TS_W;
localparam HS_SACK_OK = HS_TS_OK + 1;
localparam HS_AGAIN   = HS_SACK_OK + 1;
localparam HS_WSCALE  = HS_AGAIN + 1;
localparam HS_W       = HS_WSCALE + 4;

// Timer row, written at write-back
localparam TMW_ARM     = 0;
localparam TMW_RTO     = TMW_ARM + TMK_W;
localparam TMW_DACK    = TMW_RTO + TS_W;
localparam TMW_PERSIST = TMW_DACK + TS_W;
localparam TMW_KEEP    = TMW_PERSIST + TS_W;
localparam TMW_TW      = TMW_KEEP + TS_W;
localparam TMW_W       = TMW_TW + TS_W;

// Pipeline event, as seen by the execute stages
localparam EV_SRC     = 0;
localparam EV_BODY    = EV_SRC + EVS_W;
localparam EV_BODY_W  = RXE_W;
localparam EV_W       = EV_BODY + EV_BODY_W;
localparam EV_HOST_OP = EV_BODY;
localparam EV_REG_OP  = EV_BODY;
localparam EV_REG_CFG = EV_BODY + ROP_W;

// Write-back side effects produced by the execute stages
localparam FX_MIR_EST     = 0;
localparam FX_MIR_CLOSED  = FX_MIR_EST + 1;
localparam FX_MIR_CREDIT  = FX_MIR_CLOSED + 1;
localparam FX_MIR_ACK_NOW = FX_MIR_CREDIT + CREDIT_W;
localparam FX_MIR_CTL     = FX_MIR_ACK_NOW + 1;
localparam FX_MIR_MSS     = FX_MIR_CTL + CTL_W;
localparam FX_MIR_CWND_LIM = FX_MIR_MSS + 16;
localparam FX_HS_WR       = FX_MIR_CWND_LIM + 1;
localparam FX_HS          = FX_HS_WR + 1;
localparam FX_TMW_WR      = FX_HS + HS_W;
localparam FX_TMW         = FX_TMW_WR + 1;
localparam FX_RBU_OP      = FX_TMW + TMW_W;
localparam FX_RBU_SEQ     = FX_RBU_OP + RBU_W;
localparam FX_RXV_VALID   = FX_RBU_SEQ + SEQ_W;
localparam FX_RXV_DELIVER = FX_RXV_VALID + 1;
localparam FX_RXV_TRIM    = FX_RXV_DELIVER + 1;
localparam FX_RXV_LEN     = FX_RXV_TRIM + LEN_W;
localparam FX_RXV_TAG     = FX_RXV_LEN + LEN_W;
localparam FX_HEV_TYPE    = FX_RXV_TAG + RX_TAG_W;
localparam FX_HEV_STATUS  = FX_HEV_TYPE + HEV_W;
localparam FX_HEV_TAG     = FX_HEV_STATUS + STATUS_W;
localparam FX_REL_VALID   = FX_HEV_TAG + 16;
localparam FX_REL_LEN     = FX_REL_VALID + 1;
localparam FX_NSW_VALID   = FX_REL_LEN + LEN_W;
localparam FX_NSW_SEQ     = FX_NSW_VALID + 1;
localparam FX_RS_VALID    = FX_NSW_SEQ + SEQ_W;
localparam FX_RS_OK       = FX_RS_VALID + 1;
localparam FX_RXV_FIN     = FX_RS_OK + 1;
localparam FX_W           = FX_RXV_FIN + 1;

// Verdict to rx delivery
localparam RXV_DELIVER = 0;
localparam RXV_TRIM    = RXV_DELIVER + 1;
localparam RXV_LEN     = RXV_TRIM + LEN_W;
localparam RXV_TAG     = RXV_LEN + LEN_W;
localparam RXV_FIN     = RXV_TAG + RX_TAG_W;
localparam RXV_W       = RXV_FIN + 1;

// Host event to host DMA
localparam HEVB_TYPE   = 0;
localparam HEVB_STATUS = HEVB_TYPE + HEV_W;
localparam HEVB_TAG    = HEVB_STATUS + STATUS_W;
localparam HEVB_W      = HEVB_TAG + 16;

// Counts of delivery-path entries that order host events behind received data. They
// run free, and an entry never waits long enough for them to drift half their range.
localparam ORD_W       = 12;

// Global event counters, one pulse bit each
localparam CNT_RXP_W          = 8;
localparam CNT_RXP_FRAMES     = 0;
localparam CNT_RXP_BAD_FCS    = 1;
localparam CNT_RXP_BAD_IPCSUM = 2;
localparam CNT_RXP_BAD_TCPCSUM = 3;
localparam CNT_RXP_MALFORMED  = 4;
localparam CNT_RXP_TO_HOST    = 5;
localparam CNT_RXP_PAY_FULL   = 6;
localparam CNT_RXP_SEGMENTS   = 7;
localparam CNT_RXD_W          = 2;
localparam CNT_RXD_RING_DROP  = 0;
localparam CNT_RXD_MESSAGES   = 1;
localparam CNT_FP_W           = 9;
localparam CNT_FP_ACCEPT      = 0;
localparam CNT_FP_REFUSE      = 1;
localparam CNT_FP_COMMIT      = 2;
localparam CNT_FP_ABORT       = 3;
localparam CNT_FP_LATE_MISS   = 4;
localparam CNT_FP_NO_DECISION = 5;
localparam CNT_FP_STALE_TAG   = 6;
localparam CNT_FP_TX_FRAMES   = 7;
localparam CNT_FP_STALE_TAG2  = 8;
localparam CNT_DMA_W          = 4;
localparam CNT_DMA_SQ_ENTRIES = 0;
localparam CNT_DMA_RQ_RECORDS = 1;
localparam CNT_DMA_AXI_ERROR  = 2;
localparam CNT_DMA_RQ_DROP    = 3;

// Loss recovery counter pulses from the execute stages
localparam CNT_LR_FAST    = 0;
localparam CNT_LR_RTO     = 1;
localparam CNT_LR_EPISODE = 2;
localparam CNT_LR_RTX     = 3;
localparam CNT_LR_W       = 4;

// Retransmission requests. One ACK requests at most LR_HOLES ranges, and a range
// that cwnd less pipe cuts covers at most LR_SEGS times SMSS. A cycle can decide
// RTQ_PUSH_MAX requests (one in E1, two in E3), and the scheduler raises
// rtq_afull while it has fewer than RTQ_AHEAD free entries, which covers the
// execute stages' own queue and two cycles of decisions in flight.
localparam LR_HOLES      = 2;
localparam LR_SEGS       = 4;
localparam RTQ_PUSH_MAX  = 3;
localparam RTQ_EXQ_DEPTH = 8;
localparam RTQ_AHEAD     = RTQ_EXQ_DEPTH + 2 * RTQ_PUSH_MAX + 1;
localparam RTQ_DEPTH     = 32;

// Interrupt causes
localparam IRQ_W         = 4;
localparam IRQ_RQ        = 0;
localparam IRQ_SQ_ERROR  = 1;
localparam IRQ_RQ_ERROR  = 2;
localparam IRQ_CFG_ERROR = 3;

// Cells a frame needs, and the bytes in a staged reservation
localparam RSV_CELLS_W = 6;

/* verilator lint_on UNUSEDPARAM */
