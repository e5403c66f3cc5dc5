// RTT and timer slice of the execute stages
// Keeps SRTT, RTTVAR and RTO with shifts only, and owns every timer deadline and armed
// bit. E1 checks timer hints against the record and decides what each timer does,
// E2 forms the candidate deadlines and the smoothed estimates, and E3 clamps the new
// RTO, arms the RTO deadline from it and applies the persist rule to the final record.
module otoe_exec_rtt (
    clk,
    rst,
    e1_valid,
    e1_event,
    e1_rec,
    e1_now,
    cfg_rto_min,
    cfg_rto_max,
    cfg_rto_init,
    cfg_dack_ticks,
    cfg_keep_ticks,
    cfg_rto_limit,
    e1_rx_sync,
    e1_rx_adv,
    e1_rx_all_acked,
    e1_rx_accept,
    e1_rx_ts_sample,
    e1_rx_close,
    e1_open,
    e1_est,
    e1_est_ts,
    e1_conn_close,
    e1_fire,
    e1_rto_giveup,
    e2_rec,
    e2_rx_dack_arm,
    e3_rec,
    e3_rec_out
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
  input wire [TS_W-1:0] e1_now;
  input wire [23:0] cfg_rto_min;
  input wire [23:0] cfg_rto_max;
  input wire [23:0] cfg_rto_init;
  input wire [15:0] cfg_dack_ticks;
  input wire [31:0] cfg_keep_ticks;
  input wire [3:0] cfg_rto_limit;
  input wire e1_rx_sync;
  input wire e1_rx_adv;
  input wire e1_rx_all_acked;
  input wire e1_rx_accept;
  input wire e1_rx_ts_sample;
  input wire e1_rx_close;
  input wire e1_open;
  input wire e1_est;
  input wire e1_est_ts;
  input wire e1_conn_close;
  output wire [TMK_W-1:0] e1_fire;
  output wire e1_rto_giveup;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e2_rec;
  input wire e2_rx_dack_arm;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e3_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [REC_W-1:0] e3_rec_out;

  // RTO source
  localparam RS_KEEP = 2'd0;
  localparam RS_INIT = 2'd1;
  localparam RS_DOUBLE = 2'd2;
  localparam RS_SAMPLE = 2'd3;

  // Timer action
  localparam TA_KEEP = 2'd0;
  localparam TA_DISARM = 2'd1;
  localparam TA_ARM = 2'd2;

  localparam RTT_MAX = 24'hFF_FFFF;

  wire [EVS_W-1:0] src = e1_event[EV_SRC+:EVS_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  wire [EV_BODY_W-1:0] body = e1_event[EV_BODY+:EV_BODY_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ST_W-1:0] state = e1_rec[REC_STATE+:ST_W];
  wire syn_sent = (state == ST_SYN_SENT);
  wire synced = (state >= ST_ESTABLISHED) && (state <= ST_LAST_ACK);
  wire can_send = (state == ST_ESTABLISHED) || (state == ST_CLOSE_WAIT);
  wire flight_nz = (e1_rec[REC_SND_NXT+:SEQ_W] != e1_rec[REC_SND_UNA+:SEQ_W]);
  wire [TMW_W-1:0] tmw = e1_rec[REC_TMW+:TMW_W];
  wire [TMK_W-1:0] armed = tmw[TMW_ARM+:TMK_W];
  wire [23:0] rto = e1_rec[REC_RTO+:24];
  wire [3:0] backoff = e1_rec[REC_BACKOFF+:4];
  wire [3:0] probes = e1_rec[REC_PROBES+:4];
  wire keep_on = (cfg_keep_ticks != 32'd0);

  // Deadlines that have passed, in the timestamp clock's own wrap
  wire [TS_W-1:0] since_rto = e1_now - tmw[TMW_RTO+:TS_W];
  wire [TS_W-1:0] since_dack = e1_now - tmw[TMW_DACK+:TS_W];
  wire [TS_W-1:0] since_persist = e1_now - tmw[TMW_PERSIST+:TS_W];
  wire [TS_W-1:0] since_keep = e1_now - tmw[TMW_KEEP+:TS_W];
  wire [TS_W-1:0] since_tw = e1_now - tmw[TMW_TW+:TS_W];
  wire [TMK_W-1:0] passed;
  assign passed[TMK_RTO] = !since_rto[TS_W-1];
  assign passed[TMK_DACK] = !since_dack[TS_W-1];
  assign passed[TMK_PERSIST] = !since_persist[TS_W-1];
  assign passed[TMK_KEEP] = !since_keep[TS_W-1];
  assign passed[TMK_TW] = !since_tw[TS_W-1];
  wire is_timer = e1_valid && (src == EVS_TIMER);
  wire [TMK_W-1:0] fire = is_timer ? (body[TME_KIND+:TMK_W] & armed & passed) : {TMK_W{1'b0}};
  assign e1_fire = fire;

  // Consecutive expiries without progress reset the session. A FIN that went out
  // alone is resent by the lifecycle timer, and those resends count as RTOs.
  wire fin_state = (state == ST_FIN_WAIT_1) || (state == ST_CLOSING) || (state == ST_LAST_ACK);
  wire fin_alone = e1_rec[REC_CTL_AGAIN] &&
      (e1_rec[REC_SND_NXT+:SEQ_W] == e1_rec[REC_SND_UNA+:SEQ_W] + 32'd1);
  wire fin_expiry = fire[TMK_TW] && fin_state && fin_alone;
  wire rto_expiry = fire[TMK_RTO] && synced && flight_nz;
  wire giveup = (rto_expiry || fin_expiry) && (cfg_rto_limit != 4'd0) && (backoff >= cfg_rto_limit);
  assign e1_rto_giveup = giveup;

  // Transmit outcomes that arm or clear timers
  wire is_tx = e1_valid && (src == EVS_TX);
  wire [TXK_W-1:0] tx_kind = body[TXE_KIND+:TXK_W];
  wire tx_ack_cur = (body[TXE_ACK+:SEQ_W] == e1_rec[REC_RCV_NXT+:SEQ_W]);
  wire tx_syn_arm = is_tx && (tx_kind == TXK_SYN) && syn_sent;
  wire tx_data_arm = is_tx && (tx_kind == TXK_DATA) && can_send && !armed[TMK_RTO];
  wire tx_rtx_arm = is_tx && (tx_kind == TXK_RTX) && synced && flight_nz;
  // Every frame that settles an owed ACK in the connection slice also stops the delayed-ACK
  // timer, because its expiry would ask for a pure ACK that repeats that frame's ACK number
  wire tx_dack_clear = is_tx && tx_ack_cur &&
      (((tx_kind == TXK_DATA) && (can_send || fin_state)) || (tx_kind == TXK_ACK) ||
       ((tx_kind == TXK_FIN) && fin_state) || ((tx_kind == TXK_RTX) && synced));

  // RTO doubling and the persist backoff
  wire [24:0] rto_twice = {rto, 1'b0};
  wire [23:0] rto_double = (rto_twice > {1'b0, cfg_rto_max}) ? cfg_rto_max : rto_twice[23:0];
  wire [3:0] backoff_inc = (backoff == 4'hF) ? backoff : backoff + 4'd1;
  wire [3:0] probes_inc = (probes == 4'hF) ? probes : probes + 4'd1;
  wire [38:0] persist_wide = {15'd0, rto} << probes_inc;
  wire [23:0] persist_ivl = (persist_wide > {15'd0, cfg_rto_max}) ? cfg_rto_max :
      persist_wide[23:0];

  // RTT sample from the echoed timestamp
  wire [TS_W-1:0] rtt_wide = e1_now - body[RXE_TSECR+:TS_W];
  wire [23:0] rtt_sample = (rtt_wide[TS_W-1:24] != 8'd0) ? RTT_MAX : rtt_wide[23:0];

  // Decisions
  reg [1:0] rto_src;
  reg [1:0] rto_act;
  reg [1:0] dack_act;
  reg [1:0] keep_act;
  reg [1:0] persist_act;
  reg clear_backoff;
  reg bump_backoff;
  reg bump_probes;
  wire closing = e1_rx_close || e1_conn_close || giveup;

  always @* begin
    rto_src = RS_KEEP;
    rto_act = TA_KEEP;
    dack_act = TA_KEEP;
    keep_act = TA_KEEP;
    persist_act = TA_KEEP;
    clear_backoff = 1'b0;
    bump_backoff = 1'b0;
    bump_probes = 1'b0;

    if (e1_open) begin
      rto_src = RS_INIT;
      clear_backoff = 1'b1;
    end
    if (e1_est) begin
      rto_src = e1_est_ts ? RS_SAMPLE : RS_INIT;
      rto_act = TA_DISARM;
      clear_backoff = 1'b1;
      if (keep_on) begin
        keep_act = TA_ARM;
      end
    end

    // Segments of a synchronized session
    if (e1_rx_adv) begin
      clear_backoff = 1'b1;
      if (e1_rx_ts_sample) begin
        rto_src = RS_SAMPLE;
      end else if (!e1_rec[REC_TS_OK]) begin
        rto_src = RS_INIT;
      end
      rto_act = e1_rx_all_acked ? TA_DISARM : TA_ARM;
    end
    if (e1_rx_sync && e1_rx_accept && keep_on) begin
      keep_act = TA_ARM;
    end

    // Transmit outcomes
    if (tx_syn_arm || tx_data_arm || tx_rtx_arm) begin
      rto_act = TA_ARM;
    end
    if (tx_dack_clear) begin
      dack_act = TA_DISARM;
    end

    // Timer expiries
    if (fire[TMK_RTO]) begin
      if (syn_sent) begin
        rto_src = RS_DOUBLE;
        bump_backoff = 1'b1;
        rto_act = TA_DISARM;
      end else if (giveup) begin
        rto_act = TA_DISARM;
      end else if (synced && flight_nz) begin
        rto_src = RS_DOUBLE;
        bump_backoff = 1'b1;
        rto_act = TA_ARM;
      end else begin
        rto_act = TA_DISARM;
      end
    end
    if (fin_expiry && !giveup) begin
      bump_backoff = 1'b1;
    end
    if (giveup) begin
      rto_act = TA_DISARM;
    end
    if (fire[TMK_DACK]) begin
      dack_act = TA_DISARM;
    end
    if (fire[TMK_PERSIST]) begin
      if (can_send) begin
        bump_probes = 1'b1;
        persist_act = TA_ARM;
      end else begin
        persist_act = TA_DISARM;
      end
    end
    if (fire[TMK_KEEP]) begin
      keep_act = (can_send && keep_on) ? TA_ARM : TA_DISARM;
    end
  end

  // E1 to E2
  reg [1:0] rto_src_reg;
  reg [1:0] rto_src_next;
  reg [1:0] rto_act_reg;
  reg [1:0] rto_act_next;
  reg [1:0] dack_act_reg;
  reg [1:0] dack_act_next;
  reg [1:0] keep_act_reg;
  reg [1:0] keep_act_next;
  reg [1:0] persist_act_reg;
  reg [1:0] persist_act_next;
  reg clear_all_reg;
  reg clear_all_next;
  reg [3:0] backoff_reg;
  reg [3:0] backoff_next;
  reg [3:0] probes_reg;
  reg [3:0] probes_next;
  reg [23:0] rto_val_reg;
  reg [23:0] rto_val_next;
  reg [23:0] persist_ivl_reg;
  reg [23:0] persist_ivl_next;
  reg [23:0] rto_in_reg;
  reg [23:0] rto_in_next;
  reg [23:0] rtt_reg;
  reg [23:0] rtt_next;
  reg [TS_W-1:0] now2_reg;
  reg [TS_W-1:0] now2_next;
  reg open_reg;
  reg open_next;
  reg keep_on_reg;
  reg keep_on_next;
  reg [15:0] dack_ticks_reg;
  reg [15:0] dack_ticks_next;
  reg [31:0] keep_ticks_reg;
  reg [31:0] keep_ticks_next;
  reg [23:0] rto_min_reg;
  reg [23:0] rto_min_next;
  reg [23:0] rto_max_reg;
  reg [23:0] rto_max_next;

  always @* begin
    rto_src_next = rto_src;
    rto_act_next = rto_act;
    dack_act_next = dack_act;
    keep_act_next = keep_act;
    persist_act_next = persist_act;
    clear_all_next = e1_open || closing;
    backoff_next = clear_backoff ? 4'd0 : bump_backoff ? backoff_inc : backoff;
    probes_next = bump_probes ? probes_inc : probes;
    case (rto_src)
      RS_INIT:   rto_val_next = cfg_rto_init;
      RS_DOUBLE: rto_val_next = rto_double;
      default:   rto_val_next = rto;
    endcase
    persist_ivl_next = persist_ivl;
    rto_in_next = rto;
    rtt_next = rtt_sample;
    now2_next = e1_now;
    open_next = e1_open;
    keep_on_next = keep_on;
    dack_ticks_next = cfg_dack_ticks;
    keep_ticks_next = cfg_keep_ticks;
    rto_min_next = cfg_rto_min;
    rto_max_next = cfg_rto_max;
  end

  always @(posedge clk) begin
    if (rst) begin
      rto_src_reg <= RS_KEEP;
      rto_act_reg <= TA_KEEP;
      dack_act_reg <= TA_KEEP;
      keep_act_reg <= TA_KEEP;
      persist_act_reg <= TA_KEEP;
      clear_all_reg <= 1'b0;
      open_reg <= 1'b0;
      keep_on_reg <= 1'b0;
    end else begin
      rto_src_reg <= rto_src_next;
      rto_act_reg <= rto_act_next;
      dack_act_reg <= dack_act_next;
      keep_act_reg <= keep_act_next;
      persist_act_reg <= persist_act_next;
      clear_all_reg <= clear_all_next;
      open_reg <= open_next;
      keep_on_reg <= keep_on_next;
    end
    backoff_reg <= backoff_next;
    probes_reg <= probes_next;
    rto_val_reg <= rto_val_next;
    persist_ivl_reg <= persist_ivl_next;
    rto_in_reg <= rto_in_next;
    rtt_reg <= rtt_next;
    now2_reg <= now2_next;
    dack_ticks_reg <= dack_ticks_next;
    keep_ticks_reg <= keep_ticks_next;
    rto_min_reg <= rto_min_next;
    rto_max_reg <= rto_max_next;
  end

  // E2: smoothed estimates and candidate deadlines
  wire [23:0] srtt_in = e2_rec[REC_SRTT+:24];
  wire [23:0] rttvar_in = e2_rec[REC_RTTVAR+:24];
  wire rtt_ok_in = e2_rec[REC_RTT_OK];
  wire [TMW_W-1:0] tmw_in = e2_rec[REC_TMW+:TMW_W];
  wire [23:0] err_pos = srtt_in - rtt_reg;
  wire [23:0] err_neg = rtt_reg - srtt_in;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the quarter of the error is used
  wire [23:0] err_abs = (srtt_in >= rtt_reg) ? err_pos : err_neg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [23:0] srtt_new = !rtt_ok_in ? rtt_reg :
      srtt_in - {3'd0, srtt_in[23:3]} + {3'd0, rtt_reg[23:3]};
  wire [23:0] rttvar_new = !rtt_ok_in ? {1'b0, rtt_reg[23:1]} :
      rttvar_in - {2'd0, rttvar_in[23:2]} + {2'd0, err_abs[23:2]};
  wire sample2 = (rto_src_reg == RS_SAMPLE);

  reg sample3_reg;
  reg sample3_next;
  reg [1:0] rto_act3_reg;
  reg [1:0] rto_act3_next;
  reg keep_on3_reg;
  reg keep_on3_next;
  reg [TMW_W-1:0] tmw3_reg;
  reg [TMW_W-1:0] tmw3_next;
  reg [3:0] backoff3_reg;
  reg [3:0] backoff3_next;
  reg [3:0] probes3_reg;
  reg [3:0] probes3_next;
  reg [23:0] rto3_reg;
  reg [23:0] rto3_next;
  reg [23:0] srtt3_reg;
  reg [23:0] srtt3_next;
  reg [23:0] rttvar3_reg;
  reg [23:0] rttvar3_next;
  reg rtt_ok3_reg;
  reg rtt_ok3_next;
  reg [TS_W-1:0] dl_rto_reg;
  reg [TS_W-1:0] dl_rto_next;
  reg [TS_W-1:0] dl_min_reg;
  reg [TS_W-1:0] dl_min_next;
  reg [TS_W-1:0] dl_max_reg;
  reg [TS_W-1:0] dl_max_next;
  reg [TS_W-1:0] dl_persist_reg;
  reg [TS_W-1:0] dl_persist_next;
  reg [TS_W-1:0] now3_reg;
  reg [TS_W-1:0] now3_next;
  reg [23:0] rto_min3_reg;
  reg [23:0] rto_min3_next;
  reg [23:0] rto_max3_reg;
  reg [23:0] rto_max3_next;

  always @* begin
    sample3_next = sample2;
    rto_act3_next = rto_act_reg;
    keep_on3_next = keep_on_reg;
    backoff3_next = backoff_reg;
    probes3_next = probes_reg;
    rto3_next = rto_val_reg;
    srtt3_next = sample2 ? srtt_new : srtt_in;
    rttvar3_next = sample2 ? rttvar_new : rttvar_in;
    rtt_ok3_next = sample2 || rtt_ok_in;
    if (open_reg) begin
      srtt3_next   = 24'd0;
      rttvar3_next = 24'd0;
      rtt_ok3_next = 1'b0;
    end
    dl_rto_next = now2_reg + {8'd0, rto_val_reg};
    dl_min_next = now2_reg + {8'd0, rto_min_reg};
    dl_max_next = now2_reg + {8'd0, rto_max_reg};
    dl_persist_next = now2_reg + {8'd0, rto_in_reg};
    now3_next = now2_reg;
    rto_min3_next = rto_min_reg;
    rto_max3_next = rto_max_reg;

    // Every timer but the RTO and the persist rule is settled here
    tmw3_next = tmw_in;
    if ((dack_act_reg == TA_ARM) || (e2_rx_dack_arm && !tmw_in[TMW_ARM+TMK_DACK])) begin
      tmw3_next[TMW_ARM+TMK_DACK] = 1'b1;
      tmw3_next[TMW_DACK+:TS_W]   = now2_reg + {16'd0, dack_ticks_reg};
    end else if (dack_act_reg == TA_DISARM) begin
      tmw3_next[TMW_ARM+TMK_DACK] = 1'b0;
    end
    if (keep_act_reg == TA_ARM) begin
      tmw3_next[TMW_ARM+TMK_KEEP] = 1'b1;
      tmw3_next[TMW_KEEP+:TS_W]   = now2_reg + keep_ticks_reg;
    end else if (keep_act_reg == TA_DISARM) begin
      tmw3_next[TMW_ARM+TMK_KEEP] = 1'b0;
    end
    if (persist_act_reg == TA_ARM) begin
      tmw3_next[TMW_ARM+TMK_PERSIST] = 1'b1;
      tmw3_next[TMW_PERSIST+:TS_W]   = now2_reg + {8'd0, persist_ivl_reg};
    end else if (persist_act_reg == TA_DISARM) begin
      tmw3_next[TMW_ARM+TMK_PERSIST] = 1'b0;
    end
    if (clear_all_reg) begin
      tmw3_next[TMW_ARM+:TMK_W] = {TMK_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sample3_reg  <= 1'b0;
      rto_act3_reg <= TA_KEEP;
      keep_on3_reg <= 1'b0;
    end else begin
      sample3_reg  <= sample3_next;
      rto_act3_reg <= rto_act3_next;
      keep_on3_reg <= keep_on3_next;
    end
    tmw3_reg <= tmw3_next;
    backoff3_reg <= backoff3_next;
    probes3_reg <= probes3_next;
    rto3_reg <= rto3_next;
    srtt3_reg <= srtt3_next;
    rttvar3_reg <= rttvar3_next;
    rtt_ok3_reg <= rtt_ok3_next;
    dl_rto_reg <= dl_rto_next;
    dl_min_reg <= dl_min_next;
    dl_max_reg <= dl_max_next;
    dl_persist_reg <= dl_persist_next;
    now3_reg <= now3_next;
    rto_min3_reg <= rto_min3_next;
    rto_max3_reg <= rto_max3_next;
  end

  // E3: RTO from the new estimates, clamped, and its deadline
  wire [25:0] var_term = (rttvar3_reg == 24'd0) ? 26'd1 : {rttvar3_reg, 2'b00};
  wire [26:0] rto_raw = {3'd0, srtt3_reg} + {1'b0, var_term};
  wire [TS_W-1:0] dl_raw = now3_reg + {8'd0, srtt3_reg} + {6'd0, var_term};
  wire raw_low = (rto_raw < {3'd0, rto_min3_reg});
  wire raw_high = (rto_raw > {3'd0, rto_max3_reg});
  wire [23:0] rto_fit = raw_low ? rto_min3_reg : raw_high ? rto_max3_reg : rto_raw[23:0];
  wire [TS_W-1:0] dl_fit = raw_low ? dl_min_reg : raw_high ? dl_max_reg : dl_raw;
  wire [23:0] rto_final = sample3_reg ? rto_fit : rto3_reg;
  wire [TS_W-1:0] dl_final = sample3_reg ? dl_fit : dl_rto_reg;

  // Persist runs while nothing is in flight and the peer's window is below one MSS
  wire [ST_W-1:0] state3 = e3_rec[REC_STATE+:ST_W];
  wire can_send3 = (state3 == ST_ESTABLISHED) || (state3 == ST_CLOSE_WAIT);
  wire idle3 = (e3_rec[REC_SND_NXT+:SEQ_W] == e3_rec[REC_SND_UNA+:SEQ_W]);
  wire small_wnd3 = (e3_rec[REC_SND_WND+:SEQ_W] < {16'd0, e3_rec[REC_MSS+:16]});
  wire persist_need = can_send3 && idle3 && small_wnd3;

  always @* begin
    e3_rec_out = e3_rec;
    e3_rec_out[REC_SRTT+:24] = srtt3_reg;
    e3_rec_out[REC_RTTVAR+:24] = rttvar3_reg;
    e3_rec_out[REC_RTT_OK] = rtt_ok3_reg;
    e3_rec_out[REC_RTO+:24] = rto_final;
    e3_rec_out[REC_BACKOFF+:4] = backoff3_reg;
    e3_rec_out[REC_PROBES+:4] = probes3_reg;
    e3_rec_out[REC_TMW+:TMW_W] = tmw3_reg;
    if (rto_act3_reg == TA_ARM) begin
      e3_rec_out[REC_TMW+TMW_ARM+TMK_RTO] = 1'b1;
      e3_rec_out[REC_TMW+TMW_RTO+:TS_W]   = dl_final;
    end else if (rto_act3_reg == TA_DISARM) begin
      e3_rec_out[REC_TMW+TMW_ARM+TMK_RTO] = 1'b0;
    end
    if (!persist_need) begin
      e3_rec_out[REC_TMW+TMW_ARM+TMK_PERSIST] = 1'b0;
      e3_rec_out[REC_PROBES+:4] = 4'd0;
    end else if (!tmw3_reg[TMW_ARM+TMK_PERSIST]) begin
      e3_rec_out[REC_TMW+TMW_ARM+TMK_PERSIST] = 1'b1;
      e3_rec_out[REC_TMW+TMW_PERSIST+:TS_W]   = dl_persist_reg;
    end
    if (!keep_on3_reg) begin
      e3_rec_out[REC_TMW+TMW_ARM+TMK_KEEP] = 1'b0;
    end
    e3_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
    if (state3 == ST_CLOSED) begin
      e3_rec_out[REC_TMW+TMW_ARM+:TMK_W] = {TMK_W{1'b0}};
    end
  end

endmodule
