// Connection manager slice of the execute stages
// Handles everything that is not a segment of a synchronized session: register
// requests, host commands, transmit outcomes, timer expiries and segments that arrive
// in CLOSED or SYN_SENT. E1 decodes and compares, E2 writes the record fields it owns
// and forms the host, reservation and next-sequence effects. The lifecycle timer
// (the TIME_WAIT slot of the timer row) is kept here and in the receive slice: it
// resends the FIN while the FIN is outstanding, ends TIME_WAIT, and raises the idle
// ACK of a timestamp session in the other synchronized states.
module otoe_exec_conn (
    clk,
    rst,
    e1_valid,
    e1_event,
    e1_rec,
    e1_fire,
    cfg_rcv_wscale,
    cfg_keep_on,
    cfg_syn_retries,
    cfg_keep_probes,
    cfg_rto_max,
    cfg_fw2_on,
    e1_open,
    e1_est,
    e1_est_ts,
    e1_close,
    e1_mss,
    e2_rec,
    e2_now,
    e2_rec_out,
    e2_rec_wr,
    e2_close,
    e2_hev_type,
    e2_hev_status,
    e2_hev_tag,
    e2_rel_valid,
    e2_rel_len,
    e2_nsw_valid,
    e2_nsw_seq,
    e2_rs_valid,
    e2_rs_ok
);

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  input wire clk;
  input wire rst;
  input wire e1_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [EV_W-1:0] e1_event;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e1_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TMK_W-1:0] e1_fire;
  input wire [3:0] cfg_rcv_wscale;
  input wire cfg_keep_on;
  input wire [3:0] cfg_syn_retries;
  input wire [3:0] cfg_keep_probes;
  input wire [23:0] cfg_rto_max;
  input wire cfg_fw2_on;
  output wire e1_open;
  output wire e1_est;
  output wire e1_est_ts;
  output wire e1_close;
  output wire [15:0] e1_mss;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e2_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TS_W-1:0] e2_now;
  output reg [REC_W-1:0] e2_rec_out;
  output wire e2_rec_wr;
  output wire e2_close;
  output wire [HEV_W-1:0] e2_hev_type;
  output wire [STATUS_W-1:0] e2_hev_status;
  output wire [15:0] e2_hev_tag;
  output wire e2_rel_valid;
  output wire [LEN_W-1:0] e2_rel_len;
  output wire e2_nsw_valid;
  output wire [SEQ_W-1:0] e2_nsw_seq;
  output wire e2_rs_valid;
  output wire e2_rs_ok;

  localparam SCALE_MAX = 4'd14;
  localparam MSS_DEFAULT = 16'd536;
  localparam MSS_FLOOR = 16'd88;
  localparam TS_OPT_BYTES = 16'd12;
  localparam [TS_W-1:0] IDLE_TICKS = 32'h4000_0000;

  wire [EVS_W-1:0] src = e1_event[EV_SRC+:EVS_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  wire [EV_BODY_W-1:0] body = e1_event[EV_BODY+:EV_BODY_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ST_W-1:0] state = e1_rec[REC_STATE+:ST_W];
  wire closed = (state == ST_CLOSED);
  wire syn_sent = (state == ST_SYN_SENT);
  wire can_send = (state == ST_ESTABLISHED) || (state == ST_CLOSE_WAIT);
  wire synced = (state >= ST_ESTABLISHED) && (state <= ST_LAST_ACK);
  wire fin_state = (state == ST_FIN_WAIT_1) || (state == ST_CLOSING) || (state == ST_LAST_ACK);
  wire abort_rst = can_send || (state == ST_FIN_WAIT_1) || (state == ST_FIN_WAIT_2);
  wire idle_state = (state == ST_ESTABLISHED) || (state == ST_CLOSE_WAIT) || (state == ST_FIN_WAIT_2);
  wire again = e1_rec[REC_CTL_AGAIN];
  wire fin_alone = again && (e1_rec[REC_SND_NXT+:SEQ_W] - e1_rec[REC_SND_UNA+:SEQ_W] == 32'd1);
  wire [SEQ_W-1:0] iss = e1_rec[REC_ISS+:SEQ_W];
  wire [2:0] cfg_opt = e1_rec[REC_CFG_OPT+:3];
  wire [15:0] cfg_mss = e1_rec[REC_CFG_MSS+:16];

  // Register requests
  wire is_reg = e1_valid && (src == EVS_REG);
  wire [ROP_W-1:0] reg_op = e1_event[EV_REG_OP+:ROP_W];
  wire [SCFG_W-1:0] scfg = e1_event[EV_REG_CFG+:SCFG_W];
  wire cfg_ok = is_reg && (reg_op == ROP_CONFIG) && closed;
  wire read_ok = is_reg && (reg_op == ROP_READ);

  // Host commands
  wire is_host = e1_valid && (src == EVS_HOST);
  wire [HOP_W-1:0] host_op = body[HCE_OP+:HOP_W];
  wire [15:0] host_tag = body[HCE_TAG+:16];
  wire [SEQ_W-1:0] host_iss = body[HCE_ISS+:SEQ_W];
  wire open_ok = is_host && (host_op == HOP_OPEN) && closed;

  // Receive scale of the connection, offered in its SYNs and applied once the
  // SYN-ACK agrees. RCV_WSCALE is read here and nowhere else.
  wire [3:0] open_scale = (cfg_rcv_wscale > SCALE_MAX) ? SCALE_MAX : cfg_rcv_wscale;
  wire abort_ok = is_host && (host_op == HOP_ABORT) && !closed;
  wire close_ok = is_host && (host_op == HOP_CLOSE) && can_send;
  reg [STATUS_W-1:0] host_status;

  always @* begin
    case (host_op)
      HOP_OPEN:  host_status = closed ? CPL_OK : CPL_BAD_STATE;
      HOP_ABORT: host_status = closed ? CPL_BAD_STATE : CPL_OK;
      HOP_CLOSE: host_status = can_send ? CPL_OK : CPL_BAD_STATE;
      default:   host_status = CPL_BAD_OPCODE;
    endcase
  end

  // Transmit outcomes
  wire is_tx = e1_valid && (src == EVS_TX);
  wire [TXK_W-1:0] tx_kind = body[TXE_KIND+:TXK_W];
  wire [SEQ_W-1:0] tx_seq = body[TXE_SEQ+:SEQ_W];
  wire [LEN_W-1:0] tx_len = body[TXE_LEN+:LEN_W];
  wire [LEN_W-1:0] tx_rel = body[TXE_REL+:LEN_W];
  wire [SEQ_W-1:0] tx_ack = body[TXE_ACK+:SEQ_W];
  wire [SEQ_W-1:0] tx_end = tx_seq + {16'd0, tx_len};
  wire [SEQ_W-1:0] tx_ahead = tx_end - e1_rec[REC_SND_NXT+:SEQ_W];
  wire tx_extends = !tx_ahead[SEQ_W-1] && (tx_ahead != 32'd0);
  wire tx_ack_cur = (tx_ack == e1_rec[REC_RCV_NXT+:SEQ_W]);
  wire tx_rst_cur = tx_ack_cur &&
      (!e1_rec[REC_RST_ANSWER] || (tx_seq == e1_rec[REC_SND_WL2+:SEQ_W]));

  // Segments before synchronization
  wire is_rx = e1_valid && (src == EVS_RX);
  wire [SEQ_W-1:0] rx_seq = body[RXE_SEQ+:SEQ_W];
  wire [SEQ_W-1:0] rx_ack = body[RXE_ACK+:SEQ_W];
  wire [7:0] rx_flags = body[RXE_FLAGS+:8];
  wire [LEN_W-1:0] rx_plen = body[RXE_PLEN+:LEN_W];
  wire rx_ack_ok = rx_flags[TCPF_ACK] && (rx_ack == iss + 32'd1);
  wire rx_early = is_rx && !synced;
  wire rx_reset = rx_early && syn_sent && rx_flags[TCPF_RST] && rx_ack_ok;
  wire rx_est = rx_early && syn_sent && !rx_flags[TCPF_RST] && rx_flags[TCPF_SYN] && rx_ack_ok;

  // RST answers of RFC 9293 section 3.10.7.1 and 3.10.7.3
  wire rx_bad_ack = syn_sent && rx_flags[TCPF_ACK] && !rx_ack_ok;
  wire rx_answer = rx_early && !rx_flags[TCPF_RST] && (closed || rx_bad_ack);
  wire [SEQ_W-1:0] rx_seg_end = rx_seq + {16'd0, rx_plen} + {31'd0, rx_flags[TCPF_SYN]} +
      {31'd0, rx_flags[TCPF_FIN]};
  wire [SEQ_W-1:0] rx_rst_seq = rx_flags[TCPF_ACK] ? rx_ack : 32'd0;

  // Option negotiation on the SYN-ACK
  wire ws_ok = cfg_opt[RCFG_WS] && body[RXE_WS_V];
  wire ts_ok = cfg_opt[RCFG_TS] && body[RXE_TS_V];
  wire sack_ok = cfg_opt[RCFG_SACK] && body[RXE_SACKP];
  wire [3:0] peer_scale = body[RXE_WS+:4];
  wire [3:0] snd_scale = !ws_ok ? 4'd0 : (peer_scale > SCALE_MAX) ? SCALE_MAX : peer_scale;
  wire [3:0] rcv_scale = ws_ok ? e1_rec[REC_CFG_WSCALE+:4] : 4'd0;
  wire [15:0] peer_mss = body[RXE_MSS_V] ? body[RXE_MSS+:16] : MSS_DEFAULT;
  wire [15:0] mss_base = (peer_mss < cfg_mss) ? peer_mss : cfg_mss;
  wire [15:0] mss_floor = (mss_base < MSS_FLOOR) ? MSS_FLOOR : mss_base;
  wire [15:0] mss_eff = mss_floor - (ts_ok ? TS_OPT_BYTES : 16'd0);

  // Timer requests and the limits
  wire is_timer = e1_valid && (src == EVS_TIMER);
  wire [3:0] keep_sent = e1_rec[REC_KEEP_SENT+:4];
  wire [3:0] keep_limit = (cfg_keep_probes == 4'd0) ? 4'd1 : cfg_keep_probes;
  wire syn_give_up = is_timer && e1_fire[TMK_RTO] && syn_sent &&
      (e1_rec[REC_BACKOFF+:4] >= cfg_syn_retries);
  wire keep_give_up = is_timer && e1_fire[TMK_KEEP] && can_send && cfg_keep_on &&
      (keep_sent >= keep_limit);
  wire tw_end = is_timer && e1_fire[TMK_TW] && (state == ST_TIME_WAIT);
  wire fw2_end = is_timer && e1_fire[TMK_TW] && (state == ST_FIN_WAIT_2) && cfg_fw2_on;

  assign e1_open = open_ok;
  assign e1_est = rx_est;
  assign e1_est_ts = ts_ok;
  assign e1_close = abort_ok || rx_reset || syn_give_up || keep_give_up || tw_end || fw2_end;
  assign e1_mss = mss_eff;

  // FIN resend interval: the RTO doubled per resend, at most RTO_MAX
  wire [3:0] fin_tries = e1_rec[REC_FIN_TRIES+:4];
  wire [38:0] fin_wide = {15'd0, e1_rec[REC_RTO+:24]} << fin_tries;
  wire [SEQ_W-1:0] fin_ivl = (fin_wide > {15'd0, cfg_rto_max}) ? {8'd0, cfg_rto_max} : fin_wide[31:0];

  // E1 to E2
  reg cfg_ok_reg;
  reg cfg_ok_next;
  reg read_ok_reg;
  reg read_ok_next;
  reg is_reg_reg;
  reg is_reg_next;
  reg is_host_reg;
  reg is_host_next;
  reg open_reg;
  reg open_next;
  reg abort_reg;
  reg abort_next;
  reg synced_reg;
  reg synced_next;
  reg abort_rst_reg;
  reg abort_rst_next;
  reg is_tx_reg;
  reg is_tx_next;
  reg can_send_reg;
  reg can_send_next;
  reg syn_sent_reg;
  reg syn_sent_next;
  reg tx_extends_reg;
  reg tx_extends_next;
  reg tx_ack_cur_reg;
  reg tx_ack_cur_next;
  reg tx_rst_cur_reg;
  reg tx_rst_cur_next;
  reg rx_early_reg;
  reg rx_early_next;
  reg rx_reset_reg;
  reg rx_reset_next;
  reg rx_est_reg;
  reg rx_est_next;
  reg ws_ok_reg;
  reg ws_ok_next;
  reg ts_ok_reg;
  reg ts_ok_next;
  reg sack_ok_reg;
  reg sack_ok_next;
  reg is_timer_reg;
  reg is_timer_next;
  reg [TMK_W-1:0] fire_reg;
  reg [TMK_W-1:0] fire_next;
  reg [TXK_W-1:0] tx_kind_reg;
  reg [TXK_W-1:0] tx_kind_next;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] seq_next;
  reg [SEQ_W-1:0] ack_reg;
  reg [SEQ_W-1:0] ack_next;
  reg [SEQ_W-1:0] end_reg;
  reg [SEQ_W-1:0] end_next;
  reg [LEN_W-1:0] len_reg;
  reg [LEN_W-1:0] len_next;
  reg [15:0] wnd_reg;
  reg [15:0] wnd_next;
  reg [TS_W-1:0] tsval_reg;
  reg [TS_W-1:0] tsval_next;
  reg [3:0] snd_scale_reg;
  reg [3:0] snd_scale_next;
  reg [3:0] rcv_scale_reg;
  reg [3:0] rcv_scale_next;
  reg [15:0] mss_reg;
  reg [15:0] mss_next;
  reg [STATUS_W-1:0] status_reg;
  reg [STATUS_W-1:0] status_next;
  reg [15:0] tag_reg;
  reg [15:0] tag_next;
  reg [15:0] cfg_mss_reg;
  reg [15:0] cfg_mss_next;
  reg [3:0] open_scale_reg;
  reg [3:0] open_scale_next;
  reg [2:0] cfg_opt_reg;
  reg [2:0] cfg_opt_next;
  reg keep_on_reg;
  reg keep_on_next;
  reg close_reg;
  reg close_next;
  reg fin_state_reg;
  reg fin_state_next;
  reg idle_state_reg;
  reg idle_state_next;
  reg fin_alone_reg;
  reg fin_alone_next;
  reg ts_on_reg;
  reg ts_on_next;
  reg syn_give_up_reg;
  reg syn_give_up_next;
  reg keep_give_up_reg;
  reg keep_give_up_next;
  reg tw_end_reg;
  reg tw_end_next;
  reg fw2_end_reg;
  reg fw2_end_next;
  reg fw2_hold_reg;
  reg fw2_hold_next;
  reg rx_answer_reg;
  reg rx_answer_next;
  reg [SEQ_W-1:0] rst_seq_reg;
  reg [SEQ_W-1:0] rst_seq_next;
  reg [SEQ_W-1:0] seg_end_reg;
  reg [SEQ_W-1:0] seg_end_next;
  reg [SEQ_W-1:0] rto_ivl_reg;
  reg [SEQ_W-1:0] rto_ivl_next;

  always @* begin
    cfg_ok_next = cfg_ok;
    read_ok_next = read_ok;
    is_reg_next = is_reg;
    is_host_next = is_host;
    open_next = open_ok;
    abort_next = abort_ok;
    synced_next = synced;
    abort_rst_next = abort_rst;
    is_tx_next = is_tx;
    can_send_next = can_send;
    syn_sent_next = syn_sent;
    tx_extends_next = tx_extends;
    tx_ack_cur_next = tx_ack_cur;
    tx_rst_cur_next = tx_rst_cur;
    rx_early_next = rx_early;
    rx_reset_next = rx_reset;
    rx_est_next = rx_est;
    ws_ok_next = ws_ok;
    ts_ok_next = ts_ok;
    sack_ok_next = sack_ok;
    is_timer_next = is_timer;
    fire_next = is_timer ? e1_fire : {TMK_W{1'b0}};
    tx_kind_next = tx_kind;
    keep_on_next = cfg_keep_on;
    close_next = close_ok;
    fin_state_next = fin_state;
    idle_state_next = idle_state;
    fin_alone_next = fin_alone;
    ts_on_next = e1_rec[REC_TS_OK];
    syn_give_up_next = syn_give_up;
    keep_give_up_next = keep_give_up;
    tw_end_next = tw_end;
    fw2_end_next = fw2_end;
    fw2_hold_next = (state == ST_FIN_WAIT_2) && cfg_fw2_on;
    rx_answer_next = rx_answer;
    rst_seq_next = rx_rst_seq;
    seg_end_next = rx_seg_end;
    rto_ivl_next = fin_ivl;

    // Shared holders: the event source decides which fields they carry
    seq_next = is_rx ? rx_seq : is_host ? host_iss : tx_seq;
    ack_next = is_rx ? rx_ack : tx_ack;
    end_next = tx_end;
    len_next = tx_rel;
    wnd_next = body[RXE_WND+:16];
    tsval_next = body[RXE_TSVAL+:TS_W];
    snd_scale_next = snd_scale;
    rcv_scale_next = rcv_scale;
    mss_next = mss_eff;
    status_next = host_status;
    tag_next = host_tag;
    cfg_mss_next = scfg[SCFG_MSS+:16];
    open_scale_next = open_scale;
    cfg_opt_next = {scfg[SCFG_OPT_WS], scfg[SCFG_OPT_SACK], scfg[SCFG_OPT_TS]};
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_ok_reg <= 1'b0;
      read_ok_reg <= 1'b0;
      is_reg_reg <= 1'b0;
      is_host_reg <= 1'b0;
      open_reg <= 1'b0;
      abort_reg <= 1'b0;
      synced_reg <= 1'b0;
      abort_rst_reg <= 1'b0;
      is_tx_reg <= 1'b0;
      can_send_reg <= 1'b0;
      syn_sent_reg <= 1'b0;
      tx_extends_reg <= 1'b0;
      tx_ack_cur_reg <= 1'b0;
      tx_rst_cur_reg <= 1'b0;
      rx_early_reg <= 1'b0;
      rx_reset_reg <= 1'b0;
      rx_est_reg <= 1'b0;
      ws_ok_reg <= 1'b0;
      ts_ok_reg <= 1'b0;
      sack_ok_reg <= 1'b0;
      is_timer_reg <= 1'b0;
      fire_reg <= {TMK_W{1'b0}};
      tx_kind_reg <= {TXK_W{1'b0}};
      keep_on_reg <= 1'b0;
      close_reg <= 1'b0;
      fin_state_reg <= 1'b0;
      idle_state_reg <= 1'b0;
      fin_alone_reg <= 1'b0;
      ts_on_reg <= 1'b0;
      syn_give_up_reg <= 1'b0;
      keep_give_up_reg <= 1'b0;
      tw_end_reg <= 1'b0;
      fw2_end_reg <= 1'b0;
      fw2_hold_reg <= 1'b0;
      rx_answer_reg <= 1'b0;
    end else begin
      cfg_ok_reg <= cfg_ok_next;
      read_ok_reg <= read_ok_next;
      is_reg_reg <= is_reg_next;
      is_host_reg <= is_host_next;
      open_reg <= open_next;
      abort_reg <= abort_next;
      synced_reg <= synced_next;
      abort_rst_reg <= abort_rst_next;
      is_tx_reg <= is_tx_next;
      can_send_reg <= can_send_next;
      syn_sent_reg <= syn_sent_next;
      tx_extends_reg <= tx_extends_next;
      tx_ack_cur_reg <= tx_ack_cur_next;
      tx_rst_cur_reg <= tx_rst_cur_next;
      rx_early_reg <= rx_early_next;
      rx_reset_reg <= rx_reset_next;
      rx_est_reg <= rx_est_next;
      ws_ok_reg <= ws_ok_next;
      ts_ok_reg <= ts_ok_next;
      sack_ok_reg <= sack_ok_next;
      is_timer_reg <= is_timer_next;
      fire_reg <= fire_next;
      tx_kind_reg <= tx_kind_next;
      keep_on_reg <= keep_on_next;
      close_reg <= close_next;
      fin_state_reg <= fin_state_next;
      idle_state_reg <= idle_state_next;
      fin_alone_reg <= fin_alone_next;
      ts_on_reg <= ts_on_next;
      syn_give_up_reg <= syn_give_up_next;
      keep_give_up_reg <= keep_give_up_next;
      tw_end_reg <= tw_end_next;
      fw2_end_reg <= fw2_end_next;
      fw2_hold_reg <= fw2_hold_next;
      rx_answer_reg <= rx_answer_next;
    end
    rst_seq_reg <= rst_seq_next;
    seg_end_reg <= seg_end_next;
    rto_ivl_reg <= rto_ivl_next;
    seq_reg <= seq_next;
    ack_reg <= ack_next;
    end_reg <= end_next;
    len_reg <= len_next;
    wnd_reg <= wnd_next;
    tsval_reg <= tsval_next;
    snd_scale_reg <= snd_scale_next;
    rcv_scale_reg <= rcv_scale_next;
    mss_reg <= mss_next;
    status_reg <= status_next;
    tag_reg <= tag_next;
    cfg_mss_reg <= cfg_mss_next;
    open_scale_reg <= open_scale_next;
    cfg_opt_reg <= cfg_opt_next;
  end

  // E2 record update
  wire tx_data = is_tx_reg && (tx_kind_reg == TXK_DATA);
  wire tx_sent = is_tx_reg && (tx_kind_reg != TXK_DATA_ABORT);
  wire tx_syn = is_tx_reg && (tx_kind_reg == TXK_SYN) && syn_sent_reg;
  wire tx_fin = is_tx_reg && (tx_kind_reg == TXK_FIN) && fin_state_reg;
  // An RST takes its numbers at its first beat, so one whose sequence or ACK number is no
  // longer the answer's left before a later segment rewrote the answer. The answer stays
  // pending for that segment. A release RST is never rewritten but by an answer, so its ACK
  // number alone is compared.
  wire tx_rst = is_tx_reg && (tx_kind_reg == TXK_RST) && tx_rst_cur_reg;
  // The FIN_WAIT_2 timeout keeps the lifecycle slot, and ends the session long
  // before an idle ACK would be due
  wire idle_arm = tx_sent && idle_state_reg && ts_on_reg && !fw2_hold_reg;
  wire [SEQ_W-1:0] fin_end = seq_reg + 32'd1;
  wire [3:0] fin_tries_inc = (e2_rec[REC_FIN_TRIES+:4] == 4'hF) ? 4'hF : e2_rec[REC_FIN_TRIES+:4] + 4'd1;
  wire [3:0] keep_sent_inc = (e2_rec[REC_KEEP_SENT+:4] == 4'hF) ? 4'hF : e2_rec[REC_KEEP_SENT+:4] + 4'd1;
  wire reset_now = rx_reset_reg || keep_give_up_reg;
  // A resend takes rcv_nxt at its first beat, so it settles an owed ACK like new data
  wire ack_settle = tx_ack_cur_reg && ((is_tx_reg && (tx_kind_reg == TXK_ACK)) ||
      (tx_data && (can_send_reg || fin_state_reg)) ||
      (is_tx_reg && (tx_kind_reg == TXK_RTX) && synced_reg) || tx_fin);
  wire [ACK_MORE_W-1:0] more_in = e2_rec[REC_ACK_MORE+:ACK_MORE_W];
  wire more_left = (more_in != {ACK_MORE_W{1'b0}});
  wire ends = abort_reg || reset_now || syn_give_up_reg || tw_end_reg || fw2_end_reg;

  always @* begin
    e2_rec_out = e2_rec;

    // Configuration
    if (cfg_ok_reg) begin
      e2_rec_out[REC_CFG_MSS+:16] = cfg_mss_reg;
      e2_rec_out[REC_CFG_OPT+:3] = cfg_opt_reg;
    end

    // Active open
    if (open_reg) begin
      e2_rec_out[REC_STATE+:ST_W] = ST_SYN_SENT;
      e2_rec_out[REC_ISS+:SEQ_W] = seq_reg;
      e2_rec_out[REC_SND_UNA+:SEQ_W] = seq_reg;
      e2_rec_out[REC_SND_NXT+:SEQ_W] = seq_reg;
      e2_rec_out[REC_SND_WND+:SEQ_W] = 32'd0;
      e2_rec_out[REC_SND_WL1+:SEQ_W] = 32'd0;
      e2_rec_out[REC_SND_WL2+:SEQ_W] = 32'd0;
      e2_rec_out[REC_RST_ANSWER] = 1'b0;
      e2_rec_out[REC_TS_OK] = 1'b0;
      e2_rec_out[REC_SACK_OK] = 1'b0;
      e2_rec_out[REC_WS_OK] = 1'b0;
      e2_rec_out[REC_FIN_RCVD] = 1'b0;
      e2_rec_out[REC_SND_SCALE+:4] = 4'd0;
      e2_rec_out[REC_RCV_SCALE+:4] = 4'd0;
      e2_rec_out[REC_CFG_WSCALE+:4] = open_scale_reg;
      e2_rec_out[REC_DACK_SEGS+:2] = 2'd0;
      e2_rec_out[REC_PROBES+:4] = 4'd0;
      e2_rec_out[REC_CMD_TAG+:16] = tag_reg;
      e2_rec_out[REC_ACK_NOW] = 1'b0;
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      e2_rec_out[REC_CTL+:CTL_W] = {{(CTL_W - 1) {1'b0}}, 1'b1} << CTL_SYN;
      e2_rec_out[REC_CTL_AGAIN] = 1'b0;
      e2_rec_out[REC_KEEP_SENT+:4] = 4'd0;
      e2_rec_out[REC_FIN_TRIES+:4] = 4'd0;
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
    end

    // Close: the FIN follows the data already queued
    if (close_reg) begin
      e2_rec_out[REC_STATE+:ST_W] = (e2_rec[REC_STATE+:ST_W] == ST_CLOSE_WAIT) ? ST_LAST_ACK :
          ST_FIN_WAIT_1;
      e2_rec_out[REC_CTL+CTL_FIN] = 1'b1;
      e2_rec_out[REC_CTL_AGAIN] = 1'b0;
      e2_rec_out[REC_FIN_TRIES+:4] = 4'd0;
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
    end

    // Host abort: RST from the states of RFC 9293 section 3.10.5
    if (abort_reg) begin
      e2_rec_out[REC_STATE+:ST_W] = ST_CLOSED;
      e2_rec_out[REC_ACK_NOW] = 1'b0;
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      e2_rec_out[REC_RST_ANSWER] = 1'b0;
      e2_rec_out[REC_CTL+:CTL_W] = abort_rst_reg ? ({{(CTL_W - 1) {1'b0}}, 1'b1} << CTL_RST) :
          {CTL_W{1'b0}};
    end

    // Transmit outcomes
    if (tx_sent) begin
      e2_rec_out[REC_LAST_SEND+:TS_W] = e2_now;
    end
    if (is_tx_reg && (tx_kind_reg == TXK_SYN)) begin
      e2_rec_out[REC_CTL+CTL_SYN] = 1'b0;
      if (syn_sent_reg) begin
        e2_rec_out[REC_SND_NXT+:SEQ_W] = e2_rec[REC_ISS+:SEQ_W] + 32'd1;
        e2_rec_out[REC_CTL_AGAIN] = 1'b1;
      end
    end
    if (is_tx_reg && (tx_kind_reg == TXK_ACK)) begin
      e2_rec_out[REC_CTL+CTL_PROBE] = 1'b0;
      e2_rec_out[REC_CTL+CTL_KEEP] = 1'b0;
      e2_rec_out[REC_LAST_ACK_SENT+:SEQ_W] = ack_reg;
    end
    // A frame granted before a CLOSE can end after it, and still moves snd_nxt
    if (tx_data && (can_send_reg || fin_state_reg)) begin
      e2_rec_out[REC_CNT_TX_SEG+:32] = e2_rec[REC_CNT_TX_SEG+:32] + 32'd1;
      e2_rec_out[REC_LAST_ACK_SENT+:SEQ_W] = ack_reg;
      if (tx_extends_reg) begin
        e2_rec_out[REC_SND_NXT+:SEQ_W] = end_reg;
      end
    end
    if (is_tx_reg && (tx_kind_reg == TXK_RTX)) begin
      e2_rec_out[REC_CNT_RTX+:32] = e2_rec[REC_CNT_RTX+:32] + 32'd1;
      if (synced_reg) begin
        e2_rec_out[REC_LAST_ACK_SENT+:SEQ_W] = ack_reg;
      end
    end
    if (tx_rst) begin
      e2_rec_out[REC_CTL+CTL_RST] = 1'b0;
      e2_rec_out[REC_RST_ANSWER] = 1'b0;
    end

    // FIN sent: it takes one sequence number, and the resend timer starts
    if (is_tx_reg && (tx_kind_reg == TXK_FIN)) begin
      e2_rec_out[REC_CTL+CTL_FIN] = 1'b0;
    end
    if (tx_fin) begin
      e2_rec_out[REC_SND_NXT+:SEQ_W] = fin_end;
      e2_rec_out[REC_LAST_ACK_SENT+:SEQ_W] = ack_reg;
      e2_rec_out[REC_CTL_AGAIN] = 1'b1;
      e2_rec_out[REC_FIN_TRIES+:4] = fin_tries_inc;
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b1;
      e2_rec_out[REC_TMW+TMW_TW+:TS_W] = e2_now + rto_ivl_reg;
    end

    // A frame that left with the current rcv_nxt settles one owed ACK
    if (ack_settle) begin
      e2_rec_out[REC_DACK_SEGS+:2] = 2'd0;
      if (more_left) begin
        e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = more_in - 1'b1;
      end else begin
        e2_rec_out[REC_ACK_NOW] = 1'b0;
      end
    end

    // Idle ACK deadline, from the last frame sent
    if (idle_arm) begin
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b1;
      e2_rec_out[REC_TMW+TMW_TW+:TS_W] = e2_now + IDLE_TICKS;
    end

    // Segments in CLOSED and SYN_SENT
    if (rx_early_reg) begin
      e2_rec_out[REC_CNT_RX_SEG+:32] = e2_rec[REC_CNT_RX_SEG+:32] + 32'd1;
      if (!rx_est_reg && !rx_reset_reg) begin
        e2_rec_out[REC_CNT_DROP+:32] = e2_rec[REC_CNT_DROP+:32] + 32'd1;
      end
    end
    if (rx_answer_reg) begin
      e2_rec_out[REC_CTL+CTL_RST] = 1'b1;
      e2_rec_out[REC_RCV_NXT+:SEQ_W] = seg_end_reg;
      e2_rec_out[REC_RST_ANSWER] = 1'b1;
      e2_rec_out[REC_SND_WL2+:SEQ_W] = rst_seq_reg;
    end
    if (rx_reset_reg) begin
      e2_rec_out[REC_STATE+:ST_W] = ST_CLOSED;
      e2_rec_out[REC_ACK_NOW] = 1'b0;
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      e2_rec_out[REC_CTL+:CTL_W] = {CTL_W{1'b0}};
    end
    if (rx_est_reg) begin
      e2_rec_out[REC_STATE+:ST_W] = ST_ESTABLISHED;
      e2_rec_out[REC_IRS+:SEQ_W] = seq_reg;
      e2_rec_out[REC_RCV_NXT+:SEQ_W] = seq_reg + 32'd1;
      e2_rec_out[REC_LAST_ACK_SENT+:SEQ_W] = seq_reg + 32'd1;
      e2_rec_out[REC_SND_UNA+:SEQ_W] = ack_reg;
      e2_rec_out[REC_SND_WND+:SEQ_W] = {16'd0, wnd_reg};
      e2_rec_out[REC_SND_WL1+:SEQ_W] = seq_reg;
      e2_rec_out[REC_SND_WL2+:SEQ_W] = ack_reg;
      e2_rec_out[REC_RST_ANSWER] = 1'b0;
      e2_rec_out[REC_WS_OK] = ws_ok_reg;
      e2_rec_out[REC_TS_OK] = ts_ok_reg;
      e2_rec_out[REC_SACK_OK] = sack_ok_reg;
      e2_rec_out[REC_SND_SCALE+:4] = snd_scale_reg;
      e2_rec_out[REC_RCV_SCALE+:4] = rcv_scale_reg;
      e2_rec_out[REC_MSS+:16] = mss_reg;
      if (ts_ok_reg) begin
        e2_rec_out[REC_TS_RECENT+:TS_W] = tsval_reg;
      end
      e2_rec_out[REC_DACK_SEGS+:2] = 2'd0;
      e2_rec_out[REC_ACK_NOW] = 1'b1;
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      e2_rec_out[REC_CTL+:CTL_W] = {CTL_W{1'b0}};
      e2_rec_out[REC_CTL_AGAIN] = 1'b0;
    end

    // Timer expiries
    if (fire_reg[TMK_RTO] && syn_sent_reg && !syn_give_up_reg) begin
      e2_rec_out[REC_CTL+CTL_SYN] = 1'b1;
    end
    if (fire_reg[TMK_RTO] && fin_state_reg && fin_alone_reg) begin
      e2_rec_out[REC_CTL+CTL_FIN] = 1'b1;
    end
    if (fire_reg[TMK_DACK] && synced_reg) begin
      e2_rec_out[REC_ACK_NOW] = 1'b1;
    end
    if (fire_reg[TMK_PERSIST] && can_send_reg) begin
      e2_rec_out[REC_CTL+CTL_PROBE] = 1'b1;
    end
    if (fire_reg[TMK_KEEP] && can_send_reg && keep_on_reg && !keep_give_up_reg) begin
      e2_rec_out[REC_CTL+CTL_KEEP] = 1'b1;
      e2_rec_out[REC_KEEP_SENT+:4] = keep_sent_inc;
    end
    if (fire_reg[TMK_TW]) begin
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
      if (fin_state_reg && fin_alone_reg) begin
        e2_rec_out[REC_CTL+CTL_FIN] = 1'b1;
      end
      if (idle_state_reg && ts_on_reg && !fw2_end_reg) begin
        e2_rec_out[REC_ACK_NOW] = 1'b1;
      end
    end

    // Session ends
    if (keep_give_up_reg) begin
      e2_rec_out[REC_CTL+:CTL_W] = {{(CTL_W - 1) {1'b0}}, 1'b1} << CTL_RST;
    end
    if (ends) begin
      e2_rec_out[REC_STATE+:ST_W] = ST_CLOSED;
      e2_rec_out[REC_ACK_NOW] = 1'b0;
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
    end
    if (syn_give_up_reg || tw_end_reg || fw2_end_reg) begin
      e2_rec_out[REC_CTL+:CTL_W] = {CTL_W{1'b0}};
    end
  end

  // Next-sequence writes: open, a sent SYN or FIN (so that a resend does not
  // move it), and the RST answer and its undo in SYN_SENT
  reg nsw_valid;
  reg [SEQ_W-1:0] nsw_seq;

  always @* begin
    nsw_valid = 1'b0;
    nsw_seq = seq_reg;
    if (open_reg) begin
      nsw_valid = 1'b1;
    end else if (tx_syn) begin
      nsw_valid = 1'b1;
      nsw_seq = e2_rec[REC_ISS+:SEQ_W] + 32'd1;
    end else if (tx_fin) begin
      nsw_valid = 1'b1;
      nsw_seq = fin_end;
    end else if (tx_rst && syn_sent_reg) begin
      nsw_valid = 1'b1;
      nsw_seq = e2_rec[REC_SND_NXT+:SEQ_W];
    end else if (rx_answer_reg) begin
      nsw_valid = 1'b1;
      nsw_seq = rst_seq_reg;
    end
  end

  assign e2_rec_wr = is_tx_reg || rx_early_reg || is_timer_reg || is_host_reg || cfg_ok_reg;
  assign e2_close = ends;
  assign e2_hev_type = is_host_reg ? HEV_COMPLETION : rx_est_reg ? HEV_ESTABLISHED :
      reset_now ? HEV_RESET : syn_give_up_reg ? HEV_OPEN_FAILED : tw_end_reg ? HEV_CLOSED :
      fw2_end_reg ? HEV_FW2_TIMEOUT : HEV_NONE;
  assign e2_hev_status = is_host_reg ? status_reg : CPL_OK;
  assign e2_hev_tag = is_host_reg ? tag_reg : 16'd0;
  assign e2_rel_valid = is_tx_reg && ((tx_kind_reg == TXK_DATA) || (tx_kind_reg == TXK_DATA_ABORT));
  assign e2_rel_len = len_reg;
  assign e2_nsw_valid = nsw_valid;
  assign e2_nsw_seq = nsw_seq;
  assign e2_rs_valid = is_reg_reg;
  assign e2_rs_ok = cfg_ok_reg || read_ok_reg;

endmodule
