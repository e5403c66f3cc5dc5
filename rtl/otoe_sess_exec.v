// Execute stages E1 to E3 of the session pipeline
// Each event walks through the five slices with the record it came with. In E2 the
// record from the receive slice (segments of synchronized sessions) or from the
// connection manager (everything else) is merged with the congestion fields, in E3
// the timer slice settles RTO and deadlines and the SACK slice its scoreboard, and
// the mirrors, header shadow and the other side effects are formed from the final
// record. Retransmission requests of E1 and E3 share one port through a short queue,
// and none is made while that queue or the scheduler's is nearly full.
module otoe_sess_exec #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    ex_in_valid,
    ex_in_session,
    ex_in_event,
    ex_in_rec,
    ex_out_valid,
    ex_out_session,
    ex_out_rec_wr,
    ex_out_rec,
    ex_out_fx,
    rtq_valid,
    rtq_session,
    rtq_seq,
    rtq_end,
    rtq_afull,
    cnt_lr,
    ts_now,
    cfg_rcv_wnd,
    cfg_rcv_wscale,
    cfg_rto_min,
    cfg_rto_max,
    cfg_rto_init,
    cfg_dack_ticks,
    cfg_keep_ticks,
    cfg_tw_ticks,
    cfg_syn_retries,
    cfg_keep_probes,
    cfg_rto_limit,
    cfg_fw2_ticks,
    fin_hold
);

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam CREDIT_MAX = {CREDIT_W{1'b1}};

  input wire clk;
  input wire rst;
  input wire ex_in_valid;
  input wire [SID_W-1:0] ex_in_session;
  input wire [EV_W-1:0] ex_in_event;
  input wire [REC_W-1:0] ex_in_rec;
  output wire ex_out_valid;
  output wire [SID_W-1:0] ex_out_session;
  output wire ex_out_rec_wr;
  output wire [REC_W-1:0] ex_out_rec;
  output wire [FX_W-1:0] ex_out_fx;
  output wire rtq_valid;
  output wire [SID_W-1:0] rtq_session;
  output wire [SEQ_W-1:0] rtq_seq;
  output wire [SEQ_W-1:0] rtq_end;
  input wire rtq_afull;
  output wire [CNT_LR_W-1:0] cnt_lr;
  input wire [TS_W-1:0] ts_now;
  input wire [31:0] cfg_rcv_wnd;
  input wire [3:0] cfg_rcv_wscale;
  input wire [23:0] cfg_rto_min;
  input wire [23:0] cfg_rto_max;
  input wire [23:0] cfg_rto_init;
  input wire [15:0] cfg_dack_ticks;
  input wire [31:0] cfg_keep_ticks;
  input wire [3:0] cfg_rto_limit;
  input wire [29:0] cfg_fw2_ticks;
  input wire [31:0] cfg_tw_ticks;
  input wire [3:0] cfg_syn_retries;
  input wire [3:0] cfg_keep_probes;
  input wire fin_hold;

  // E1: slices
  wire rx_sync;
  wire rx_adv;
  wire rx_dup;
  wire rx_all_acked;
  wire rx_accept;
  wire rx_ts_sample;
  wire rx_close;
  wire rx_dack_arm2;
  wire cn_open;
  wire cn_est;
  wire cn_est_ts;
  wire cn_close;
  wire [15:0] cn_mss;
  wire [TMK_W-1:0] tm_fire;
  wire tm_giveup;
  wire cc_fr_enter;
  wire cc_partial;
  wire cc_rtq_valid;
  wire [SID_W-1:0] cc_rtq_session;
  wire [SEQ_W-1:0] cc_rtq_seq;
  wire [SEQ_W-1:0] cc_rtq_end;
  wire sk1_rtq_valid;
  wire [SEQ_W-1:0] sk1_rtq_seq;
  wire [SEQ_W-1:0] sk1_rtq_end;
  reg [SID_W-1:0] rtq_session2_reg;
  wire rtq_hold;
  wire [REC_W-1:0] sk_rec_in;
  wire [REC_W-1:0] sk_rec;
  wire sk_pipe_on;
  wire [SEQ_W-1:0] sk_pipe;
  wire sk_high_rxt_set;
  wire [SEQ_W-1:0] sk_high_rxt;
  wire [SEQ_W+1:0] sk_cwnd_room;
  wire [LR_HOLES-1:0] sk_rtq_valid;
  wire [SID_W-1:0] sk_rtq_session;
  wire [LR_HOLES*SEQ_W-1:0] sk_rtq_seq;
  wire [LR_HOLES*SEQ_W-1:0] sk_rtq_end;
  wire [CNT_LR_W-1:0] sk_count;

  wire [REC_W-1:0] rec2;
  wire [TS_W-1:0] now2;
  wire [REC_W-1:0] rx_rec;
  wire rx_sync2;
  wire rx_deliver2;
  wire [LEN_W-1:0] rx_trim2;
  wire [LEN_W-1:0] rx_len2;
  wire rx_release2;
  wire [HEV_W-1:0] rx_hev_type2;
  wire rx_fin2;
  wire [REC_W-1:0] cn_rec;
  wire cn_rec_wr2;
  wire cn_close2;
  wire [HEV_W-1:0] cn_hev_type2;
  wire [STATUS_W-1:0] cn_hev_status2;
  wire [15:0] cn_hev_tag2;
  wire cn_rel_valid2;
  wire [LEN_W-1:0] cn_rel_len2;
  wire cn_nsw_valid2;
  wire [SEQ_W-1:0] cn_nsw_seq2;
  wire cn_rs_valid2;
  wire cn_rs_ok2;
  wire [REC_W-1:0] cc_rec;
  wire [REC_W-1:0] rec3;
  wire [REC_W-1:0] tm_rec;

  otoe_exec_rx u_rx (
      .clk         (clk),
      .rst         (rst),
      .e1_valid    (ex_in_valid),
      .e1_event    (ex_in_event),
      .e1_rec      (ex_in_rec),
      .cfg_rcv_wnd (cfg_rcv_wnd),
      .cfg_tw_ticks(cfg_tw_ticks),
      .cfg_fw2_ticks(cfg_fw2_ticks),
      .fin_hold    (fin_hold),
      .e1_sync     (rx_sync),
      .e1_adv      (rx_adv),
      .e1_dup      (rx_dup),
      .e1_all_acked(rx_all_acked),
      .e1_accept   (rx_accept),
      .e1_ts_sample(rx_ts_sample),
      .e1_close    (rx_close),
      .e2_rec      (rec2),
      .e2_now      (now2),
      .e2_rec_out  (rx_rec),
      .e2_sync     (rx_sync2),
      .e2_deliver  (rx_deliver2),
      .e2_trim     (rx_trim2),
      .e2_len      (rx_len2),
      .e2_release  (rx_release2),
      .e2_hev_type (rx_hev_type2),
      .e2_fin      (rx_fin2),
      .e2_dack_arm (rx_dack_arm2)
  );

  otoe_exec_conn u_conn (
      .clk           (clk),
      .rst           (rst),
      .e1_valid      (ex_in_valid),
      .e1_event      (ex_in_event),
      .e1_rec        (ex_in_rec),
      .e1_fire       (tm_fire),
      .cfg_rcv_wscale(cfg_rcv_wscale),
      .cfg_keep_on   (cfg_keep_ticks != 32'd0),
      .cfg_syn_retries(cfg_syn_retries),
      .cfg_keep_probes(cfg_keep_probes),
      .cfg_rto_max   (cfg_rto_max),
      .cfg_fw2_on    (cfg_fw2_ticks != 30'd0),
      .e1_open       (cn_open),
      .e1_est        (cn_est),
      .e1_est_ts     (cn_est_ts),
      .e1_close      (cn_close),
      .e1_mss        (cn_mss),
      .e2_rec        (rec2),
      .e2_now        (now2),
      .e2_rec_out    (cn_rec),
      .e2_rec_wr     (cn_rec_wr2),
      .e2_close      (cn_close2),
      .e2_hev_type   (cn_hev_type2),
      .e2_hev_status (cn_hev_status2),
      .e2_hev_tag    (cn_hev_tag2),
      .e2_rel_valid  (cn_rel_valid2),
      .e2_rel_len    (cn_rel_len2),
      .e2_nsw_valid  (cn_nsw_valid2),
      .e2_nsw_seq    (cn_nsw_seq2),
      .e2_rs_valid   (cn_rs_valid2),
      .e2_rs_ok      (cn_rs_ok2)
  );

  otoe_exec_cc #(
      .SESSIONS(SESSIONS)
  ) u_cc (
      .clk        (clk),
      .rst        (rst),
      .e1_valid   (ex_in_valid),
      .e1_session (ex_in_session),
      .e1_event   (ex_in_event),
      .e1_rec     (ex_in_rec),
      .e1_adv     (rx_adv),
      .e1_dup     (rx_dup),
      .e1_open    (cn_open),
      .e1_est     (cn_est),
      .e1_mss     (cn_mss),
      .e1_rto_fire(tm_fire[TMK_RTO]),
      .e1_rto_giveup(tm_giveup),
      .e1_fr_enter(cc_fr_enter),
      .e1_partial (cc_partial),
      .e1_hold    (rtq_hold),
      .rtq_valid  (cc_rtq_valid),
      .rtq_session(cc_rtq_session),
      .rtq_seq    (cc_rtq_seq),
      .rtq_end    (cc_rtq_end),
      .e2_rec     (rec2),
      .e2_rec_out (cc_rec)
  );

  otoe_exec_rtt u_rtt (
      .clk            (clk),
      .rst            (rst),
      .e1_valid       (ex_in_valid),
      .e1_event       (ex_in_event),
      .e1_rec         (ex_in_rec),
      .e1_now         (ts_now),
      .cfg_rto_min    (cfg_rto_min),
      .cfg_rto_max    (cfg_rto_max),
      .cfg_rto_init   (cfg_rto_init),
      .cfg_dack_ticks (cfg_dack_ticks),
      .cfg_keep_ticks (cfg_keep_ticks),
      .cfg_rto_limit  (cfg_rto_limit),
      .e1_rx_sync     (rx_sync),
      .e1_rx_adv      (rx_adv),
      .e1_rx_all_acked(rx_all_acked),
      .e1_rx_accept   (rx_accept),
      .e1_rx_ts_sample(rx_ts_sample),
      .e1_rx_close    (rx_close),
      .e1_open        (cn_open),
      .e1_est         (cn_est),
      .e1_est_ts      (cn_est_ts),
      .e1_conn_close  (cn_close),
      .e1_fire        (tm_fire),
      .e1_rto_giveup  (tm_giveup),
      .e2_rec         (rec2),
      .e2_rx_dack_arm (rx_dack_arm2),
      .e3_rec         (rec3),
      .e3_rec_out     (tm_rec)
  );

  // E1 to E2
  reg valid2_reg;
  reg valid2_next;
  reg [SID_W-1:0] session2_reg;
  reg [SID_W-1:0] session2_next;
  reg is_rx2_reg;
  reg is_rx2_next;
  reg [REC_W-1:0] rec2_reg;
  reg [REC_W-1:0] rec2_next;
  reg [TS_W-1:0] now2_reg;
  reg [TS_W-1:0] now2_next;
  reg [RX_TAG_W-1:0] rx_tag2_reg;
  reg [RX_TAG_W-1:0] rx_tag2_next;
  reg giveup2_reg;
  reg giveup2_next;

  always @* begin
    valid2_next = ex_in_valid;
    session2_next = ex_in_session;
    is_rx2_next = ex_in_valid && (ex_in_event[EV_SRC+:EVS_W] == EVS_RX);
    rec2_next = ex_in_rec;
    now2_next = ts_now;
    rx_tag2_next = ex_in_event[EV_BODY+RXE_TAG+:RX_TAG_W];
    giveup2_next = ex_in_valid && tm_giveup;
  end

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
      is_rx2_reg <= 1'b0;
      giveup2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid2_next;
      is_rx2_reg <= is_rx2_next;
      giveup2_reg <= giveup2_next;
    end
    session2_reg <= session2_next;
    rec2_reg <= rec2_next;
    now2_reg <= now2_next;
    rx_tag2_reg <= rx_tag2_next;
  end

  assign rec2 = rec2_reg;
  assign now2 = now2_reg;

  // E2: merge the slices
  reg [REC_W-1:0] merged;
  wire [SEQ_W-1:0] una_new = rx_rec[REC_SND_UNA+:SEQ_W];
  wire una_moved = rx_sync2 && (una_new != rec2_reg[REC_SND_UNA+:SEQ_W]);
  wire close2 = rx_release2 || cn_close2 || giveup2_reg;

  always @* begin
    merged = rx_sync2 ? rx_rec : cn_rec;
    merged[REC_CWND+:SEQ_W] = cc_rec[REC_CWND+:SEQ_W];
    merged[REC_SSTHRESH+:SEQ_W] = cc_rec[REC_SSTHRESH+:SEQ_W];
    merged[REC_BYTES_ACKED+:SEQ_W] = cc_rec[REC_BYTES_ACKED+:SEQ_W];
    merged[REC_DUPACKS+:4] = cc_rec[REC_DUPACKS+:4];
    merged[REC_IN_RECOVERY] = cc_rec[REC_IN_RECOVERY];
    merged[REC_RECOVER+:SEQ_W] = cc_rec[REC_RECOVER+:SEQ_W];

    // Too many RTOs in a row: reset, as an abort does
    if (giveup2_reg) begin
      merged[REC_STATE+:ST_W] = ST_CLOSED;
      merged[REC_ACK_NOW] = 1'b0;
      merged[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      merged[REC_CTL+:CTL_W] = {CTL_W{1'b0}};
      merged[REC_CTL+CTL_RST] = 1'b1;
    end
  end

  // E2 to E3
  reg valid3_reg;
  reg valid3_next;
  reg [SID_W-1:0] session3_reg;
  reg [SID_W-1:0] session3_next;
  reg wr3_reg;
  reg wr3_next;
  reg [REC_W-1:0] rec3_reg;
  reg [REC_W-1:0] rec3_next;
  reg [RBU_W-1:0] rbu_op3_reg;
  reg [RBU_W-1:0] rbu_op3_next;
  reg [SEQ_W-1:0] rbu_seq3_reg;
  reg [SEQ_W-1:0] rbu_seq3_next;
  reg rxv_valid3_reg;
  reg rxv_valid3_next;
  reg rxv_deliver3_reg;
  reg rxv_deliver3_next;
  reg [LEN_W-1:0] rxv_trim3_reg;
  reg [LEN_W-1:0] rxv_trim3_next;
  reg [LEN_W-1:0] rxv_len3_reg;
  reg [LEN_W-1:0] rxv_len3_next;
  reg [RX_TAG_W-1:0] rxv_tag3_reg;
  reg [RX_TAG_W-1:0] rxv_tag3_next;
  reg rxv_fin3_reg;
  reg rxv_fin3_next;
  reg [HEV_W-1:0] hev_type3_reg;
  reg [HEV_W-1:0] hev_type3_next;
  reg [STATUS_W-1:0] hev_status3_reg;
  reg [STATUS_W-1:0] hev_status3_next;
  reg [15:0] hev_tag3_reg;
  reg [15:0] hev_tag3_next;
  reg rel_valid3_reg;
  reg rel_valid3_next;
  reg [LEN_W-1:0] rel_len3_reg;
  reg [LEN_W-1:0] rel_len3_next;
  reg nsw_valid3_reg;
  reg nsw_valid3_next;
  reg [SEQ_W-1:0] nsw_seq3_reg;
  reg [SEQ_W-1:0] nsw_seq3_next;
  reg rs_valid3_reg;
  reg rs_valid3_next;
  reg rs_ok3_reg;
  reg rs_ok3_next;
  reg [SEQ_W-1:0] flight3_reg;
  reg [SEQ_W-1:0] flight3_next;
  reg rec_ahead3_reg;
  reg rec_ahead3_next;
  reg [SEQ_W-1:0] rec_off;

  always @* begin
    valid3_next = valid2_reg;
    session3_next = session2_reg;
    wr3_next = valid2_reg && (rx_sync2 || cn_rec_wr2);
    rec3_next = merged;
    rbu_op3_next = close2 ? RBU_RELEASE : una_moved ? RBU_ACK : {RBU_W{1'b0}};
    rbu_seq3_next = una_moved ? una_new : {SEQ_W{1'b0}};
    rxv_valid3_next = is_rx2_reg;
    rxv_deliver3_next = rx_sync2 && rx_deliver2;
    rxv_trim3_next = rx_sync2 ? rx_trim2 : {LEN_W{1'b0}};
    rxv_len3_next = rx_sync2 ? rx_len2 : {LEN_W{1'b0}};
    rxv_tag3_next = rx_tag2_reg;
    rxv_fin3_next = rx_fin2;
    hev_type3_next = giveup2_reg ? HEV_RESET : rx_sync2 ? rx_hev_type2 : cn_hev_type2;
    hev_status3_next = (giveup2_reg || rx_sync2) ? CPL_OK : cn_hev_status2;
    hev_tag3_next = (giveup2_reg || rx_sync2) ? 16'd0 : cn_hev_tag2;
    rel_valid3_next = cn_rel_valid2;
    rel_len3_next = cn_rel_valid2 ? cn_rel_len2 : {LEN_W{1'b0}};
    nsw_valid3_next = cn_nsw_valid2;
    nsw_seq3_next = cn_nsw_valid2 ? cn_nsw_seq2 : {SEQ_W{1'b0}};
    rs_valid3_next = cn_rs_valid2;
    rs_ok3_next = cn_rs_valid2 && cn_rs_ok2;
    flight3_next = merged[REC_SND_NXT+:SEQ_W] - merged[REC_SND_UNA+:SEQ_W];
    rec_off = merged[REC_RECOVER+:SEQ_W] - merged[REC_SND_UNA+:SEQ_W];
    rec_ahead3_next = !rec_off[SEQ_W-1] && (rec_off != {SEQ_W{1'b0}});
    if (!valid2_reg) begin
      rbu_op3_next = {RBU_W{1'b0}};
      rxv_valid3_next = 1'b0;
      hev_type3_next = HEV_NONE;
      rel_valid3_next = 1'b0;
      nsw_valid3_next = 1'b0;
      rs_valid3_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid3_reg <= 1'b0;
      wr3_reg <= 1'b0;
      rbu_op3_reg <= {RBU_W{1'b0}};
      rxv_valid3_reg <= 1'b0;
      hev_type3_reg <= HEV_NONE;
      rel_valid3_reg <= 1'b0;
      nsw_valid3_reg <= 1'b0;
      rs_valid3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid3_next;
      wr3_reg <= wr3_next;
      rbu_op3_reg <= rbu_op3_next;
      rxv_valid3_reg <= rxv_valid3_next;
      hev_type3_reg <= hev_type3_next;
      rel_valid3_reg <= rel_valid3_next;
      nsw_valid3_reg <= nsw_valid3_next;
      rs_valid3_reg <= rs_valid3_next;
    end
    session3_reg <= session3_next;
    rec3_reg <= rec3_next;
    rbu_seq3_reg <= rbu_seq3_next;
    rxv_deliver3_reg <= rxv_deliver3_next;
    rxv_trim3_reg <= rxv_trim3_next;
    rxv_len3_reg <= rxv_len3_next;
    rxv_tag3_reg <= rxv_tag3_next;
    rxv_fin3_reg <= rxv_fin3_next;
    hev_status3_reg <= hev_status3_next;
    hev_tag3_reg <= hev_tag3_next;
    rel_len3_reg <= rel_len3_next;
    nsw_seq3_reg <= nsw_seq3_next;
    rs_ok3_reg <= rs_ok3_next;
    flight3_reg <= flight3_next;
    rec_ahead3_reg <= rec_ahead3_next;
  end

  assign rec3 = rec3_reg;

  otoe_exec_sack #(
      .SESSIONS(SESSIONS)
  ) u_sack (
      .clk           (clk),
      .rst           (rst),
      .e1_valid      (ex_in_valid),
      .e1_session    (ex_in_session),
      .e1_event      (ex_in_event),
      .e1_rec        (ex_in_rec),
      .e1_adv        (rx_adv),
      .e1_accept     (rx_accept),
      .e1_open       (cn_open),
      .e1_est        (cn_est),
      .e1_rto_fire   (tm_fire[TMK_RTO]),
      .e1_rto_giveup (tm_giveup),
      .e1_fr_enter   (cc_fr_enter),
      .e1_partial    (cc_partial),
      .e1_hold       (rtq_hold),
      .e2_rtq_valid  (sk1_rtq_valid),
      .e2_rtq_seq    (sk1_rtq_seq),
      .e2_rtq_end    (sk1_rtq_end),
      .e3_wr         (wr3_reg),
      .e3_hold       (rtq_hold),
      .e3_rec        (sk_rec_in),
      .e3_flight     (flight3_reg),
      .e3_rec_ahead  (rec_ahead3_reg),
      .e3_rec_out    (sk_rec),
      .e3_pipe_on    (sk_pipe_on),
      .e3_rtq_valid  (sk_rtq_valid),
      .e3_rtq_session(sk_rtq_session),
      .e3_rtq_seq    (sk_rtq_seq),
      .e3_rtq_end    (sk_rtq_end),
      .e3_count      (sk_count),
      .o_pipe        (sk_pipe),
      .o_high_rxt_set(sk_high_rxt_set),
      .o_high_rxt    (sk_high_rxt),
      .o_cwnd_room   (sk_cwnd_room)
  );

  // E3: final record, credit and mirrors. The lifecycle timer (the TIME_WAIT slot)
  // is set in E2 by the receive slice and the connection manager.
  reg [REC_W-1:0] final_rec;

  assign sk_rec_in = wr3_reg ? tm_rec : rec3_reg;

  always @* begin
    final_rec = wr3_reg ? sk_rec : rec3_reg;
    if (wr3_reg) begin
      final_rec[REC_TMW+TMW_ARM+TMK_TW] = rec3_reg[REC_TMW+TMW_ARM+TMK_TW] &&
          (rec3_reg[REC_STATE+:ST_W] != ST_CLOSED);
      final_rec[REC_TMW+TMW_TW+:TS_W] = rec3_reg[REC_TMW+TMW_TW+:TS_W];
    end
  end
  wire [ST_W-1:0] state3 = rec3_reg[REC_STATE+:ST_W];
  wire may_send = (state3 == ST_ESTABLISHED) || (state3 == ST_CLOSE_WAIT);
  wire [SEQ_W:0] flight_fit = {1'b0, flight3_reg};

  // Window and cwnd room, signed with one spare bit
  wire [SEQ_W+1:0] wnd_room = {2'b00, rec3_reg[REC_SND_WND+:SEQ_W]} - {1'b0, flight_fit};
  wire [SEQ_W+1:0] cwnd_flight = {2'b00, rec3_reg[REC_CWND+:SEQ_W]} - {1'b0, flight_fit};

  // Window field to advertise
  wire [3:0] rcv_scale3 = final_rec[REC_RCV_SCALE+:4];
  wire [31:0] adv_wnd = cfg_rcv_wnd >> rcv_scale3;
  wire [15:0] win_field = (adv_wnd[31:16] != 16'd0) ? 16'hFFFF : adv_wnd[15:0];

  reg [FX_W-1:0] fx;

  always @* begin
    fx = {FX_W{1'b0}};
    fx[FX_MIR_EST] = may_send;
    fx[FX_MIR_CLOSED] = (state3 == ST_CLOSED);
    fx[FX_MIR_ACK_NOW] = final_rec[REC_ACK_NOW];
    fx[FX_MIR_CTL+:CTL_W] = final_rec[REC_CTL+:CTL_W];
    fx[FX_MIR_MSS+:16] = final_rec[REC_MSS+:16];
    fx[FX_HS_WR] = wr3_reg;
    fx[FX_HS+HS_RCV_NXT+:SEQ_W] = final_rec[REC_RCV_NXT+:SEQ_W];
    fx[FX_HS+HS_WIN+:16] = win_field;
    fx[FX_HS+HS_TSECR+:TS_W] = final_rec[REC_TS_RECENT+:TS_W];
    fx[FX_HS+HS_TS_OK] = final_rec[REC_TS_OK];
    fx[FX_HS+HS_SACK_OK] = final_rec[REC_SACK_OK];
    fx[FX_HS+HS_AGAIN] = final_rec[REC_CTL_AGAIN];
    fx[FX_HS+HS_WSCALE+:4] = final_rec[REC_CFG_WSCALE+:4];
    fx[FX_TMW_WR] = wr3_reg;
    fx[FX_TMW+:TMW_W] = final_rec[REC_TMW+:TMW_W];
    fx[FX_RBU_OP+:RBU_W] = rbu_op3_reg;
    fx[FX_RBU_SEQ+:SEQ_W] = rbu_seq3_reg;
    fx[FX_RXV_VALID] = rxv_valid3_reg;
    fx[FX_RXV_DELIVER] = rxv_deliver3_reg;
    fx[FX_RXV_TRIM+:LEN_W] = rxv_trim3_reg;
    fx[FX_RXV_LEN+:LEN_W] = rxv_len3_reg;
    fx[FX_RXV_TAG+:RX_TAG_W] = rxv_tag3_reg;
    fx[FX_RXV_FIN] = rxv_valid3_reg && rxv_fin3_reg;
    fx[FX_HEV_TYPE+:HEV_W] = hev_type3_reg;
    fx[FX_HEV_STATUS+:STATUS_W] = hev_status3_reg;
    fx[FX_HEV_TAG+:16] = hev_tag3_reg;
    fx[FX_REL_VALID] = rel_valid3_reg;
    fx[FX_REL_LEN+:LEN_W] = rel_len3_reg;
    fx[FX_NSW_VALID] = nsw_valid3_reg;
    fx[FX_NSW_SEQ+:SEQ_W] = nsw_seq3_reg;
    fx[FX_RS_VALID] = rs_valid3_reg;
    fx[FX_RS_OK] = rs_ok3_reg;
  end

  // E3 to W
  reg out_valid_reg;
  reg out_valid_next;
  reg [SID_W-1:0] out_session_reg;
  reg [SID_W-1:0] out_session_next;
  reg out_wr_reg;
  reg out_wr_next;
  reg [REC_W-1:0] out_rec_reg;
  reg [REC_W-1:0] out_rec_next;
  reg [FX_W-1:0] out_fx_reg;
  reg [FX_W-1:0] out_fx_next;
  reg [CNT_LR_W-1:0] cnt_lr_reg;
  reg [CNT_LR_W-1:0] cnt_lr_next;
  reg out_may_send_reg;
  reg out_may_send_next;
  reg [SEQ_W+1:0] out_wnd_room_reg;
  reg [SEQ_W+1:0] out_wnd_room_next;
  reg [SEQ_W+1:0] out_cwnd_flight_reg;
  reg [SEQ_W+1:0] out_cwnd_flight_next;
  reg out_pipe_on_reg;
  reg out_pipe_on_next;
  reg [REC_W-1:0] out_rec;
  reg [FX_W-1:0] out_fx;

  always @* begin
    out_may_send_next = valid3_reg && may_send;
    out_wnd_room_next = wnd_room;
    out_cwnd_flight_next = cwnd_flight;
    out_pipe_on_next = sk_pipe_on;
    out_valid_next = valid3_reg;
    out_session_next = session3_reg;
    out_wr_next = valid3_reg && wr3_reg;
    out_rec_next = final_rec;
    out_fx_next = valid3_reg ? fx : {FX_W{1'b0}};
    cnt_lr_next = valid3_reg ? sk_count : {CNT_LR_W{1'b0}};
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_wr_reg <= 1'b0;
      out_fx_reg <= {FX_W{1'b0}};
      cnt_lr_reg <= {CNT_LR_W{1'b0}};
      out_may_send_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
      out_wr_reg <= out_wr_next;
      out_fx_reg <= out_fx_next;
      cnt_lr_reg <= cnt_lr_next;
      out_may_send_reg <= out_may_send_next;
    end
    out_session_reg <= out_session_next;
    out_rec_reg <= out_rec_next;
    out_wnd_room_reg <= out_wnd_room_next;
    out_cwnd_flight_reg <= out_cwnd_flight_next;
    out_pipe_on_reg <= out_pipe_on_next;
  end

  // pipe and the HighRxt of a request, finished in the output cycle
  always @* begin
    out_rec = out_rec_reg;
    if (out_wr_reg) begin
      out_rec[REC_PIPE+:SEQ_W] = sk_pipe;
      if (sk_high_rxt_set) begin
        out_rec[REC_HIGH_RXT+:SEQ_W] = sk_high_rxt;
      end
    end
  end

  // Credit mirror value
  // The window room leaves E3 in flops, and so does cwnd less pipe before the
  // bytes just requested come off it. The smaller room is picked and saturated in
  // the output cycle, and the table registers the result in W.
  wire [SEQ_W+1:0] out_cwnd_room = out_pipe_on_reg ? sk_cwnd_room : out_cwnd_flight_reg;
  wire cwnd_smaller = ($signed(out_cwnd_room) < $signed(out_wnd_room_reg));
  wire [SEQ_W+1:0] room = cwnd_smaller ? out_cwnd_room : out_wnd_room_reg;
  wire room_neg = room[SEQ_W+1];
  wire room_big = !room_neg && (room[SEQ_W:CREDIT_W] != {(SEQ_W + 1 - CREDIT_W) {1'b0}});
  wire [CREDIT_W-1:0] credit = !out_may_send_reg ? {CREDIT_W{1'b0}} :
      room_neg ? {CREDIT_W{1'b0}} : room_big ? CREDIT_MAX : room[CREDIT_W-1:0];

  always @* begin
    out_fx = out_fx_reg;
    out_fx[FX_MIR_CREDIT+:CREDIT_W] = credit;
    out_fx[FX_MIR_CWND_LIM] = out_may_send_reg && cwnd_smaller;
  end

  assign ex_out_valid = out_valid_reg;
  assign ex_out_session = out_session_reg;
  assign ex_out_rec_wr = out_wr_reg;
  assign ex_out_rec = out_rec;
  assign ex_out_fx = out_fx;
  assign cnt_lr = cnt_lr_reg;

  // Retransmission requests. A request from E1 (NewReno duplicate or partial
  // ACK) leaves in the E2 cycle and those from E3 (SACK recovery, RTO and
  // go-back-N) in the write-back cycle, one a cycle in the order they were made.
  // A request that finds the queue empty leaves at once. Decisions stop while
  // the queue could not take two more cycles of them, or the scheduler's queue
  // is nearly full, and a later event retries.
  localparam RTQ_W = SID_W + 2 * SEQ_W;
  localparam EXQ_AW = $clog2(RTQ_EXQ_DEPTH);
  localparam [EXQ_AW:0] EXQ_HOLD = RTQ_EXQ_DEPTH - 2 * RTQ_PUSH_MAX + 2;
  localparam IN_N = 1 + LR_HOLES;

  reg [RTQ_W-1:0] exq_mem[0:RTQ_EXQ_DEPTH-1];
  reg [EXQ_AW-1:0] exq_head_reg;
  reg [EXQ_AW-1:0] exq_head_next;
  reg [EXQ_AW-1:0] exq_tail_reg;
  reg [EXQ_AW-1:0] exq_tail_next;
  reg [EXQ_AW:0] exq_count_reg;
  reg [EXQ_AW:0] exq_count_next;
  reg [LR_HOLES-1:0] sk_pend_reg;
  reg [RTQ_W-1:0] sk_pend_data_reg[0:LR_HOLES-1];
  reg [IN_N-1:0] in_valid;
  reg [RTQ_W-1:0] in_data[0:IN_N-1];
  reg [IN_N-1:0] in_push;
  reg [EXQ_AW-1:0] in_slot[0:IN_N-1];
  reg out_valid;
  reg [RTQ_W-1:0] out_data;
  reg bypassed;
  reg [EXQ_AW:0] pushes;
  integer slot;

  assign rtq_hold = rtq_afull || (exq_count_reg > EXQ_HOLD);

  always @(posedge clk) begin
    if (rst) begin
      sk_pend_reg <= {LR_HOLES{1'b0}};
    end else begin
      sk_pend_reg <= valid3_reg ? sk_rtq_valid : {LR_HOLES{1'b0}};
    end
    for (slot = 0; slot < LR_HOLES; slot = slot + 1) begin
      sk_pend_data_reg[slot] <= {sk_rtq_session, sk_rtq_end[slot*SEQ_W+:SEQ_W],
                                 sk_rtq_seq[slot*SEQ_W+:SEQ_W]};
    end
  end

  // Incoming requests in order, the E1 one first. NewReno requests come from
  // the congestion slice and the SACK third duplicate ACK from the SACK slice.
  always @(posedge clk) begin
    rtq_session2_reg <= ex_in_session;
  end

  always @* begin
    in_valid[0] = cc_rtq_valid || sk1_rtq_valid;
    in_data[0]  = sk1_rtq_valid ? {rtq_session2_reg, sk1_rtq_end, sk1_rtq_seq} :
        {cc_rtq_session, cc_rtq_end, cc_rtq_seq};
    for (slot = 0; slot < LR_HOLES; slot = slot + 1) begin
      in_valid[slot+1] = sk_pend_reg[slot];
      in_data[slot+1]  = sk_pend_data_reg[slot];
    end

    out_valid = exq_count_reg != {(EXQ_AW + 1) {1'b0}};
    out_data = exq_mem[exq_head_reg];
    bypassed = 1'b0;
    pushes = {(EXQ_AW + 1) {1'b0}};
    for (slot = 0; slot < IN_N; slot = slot + 1) begin
      in_push[slot] = 1'b0;
      in_slot[slot] = exq_tail_reg + pushes[EXQ_AW-1:0];
      if (in_valid[slot]) begin
        if (!out_valid && !bypassed) begin
          bypassed = 1'b1;
          out_data = in_data[slot];
        end else begin
          in_push[slot] = 1'b1;
          pushes = pushes + 1'b1;
        end
      end
    end
    out_valid = out_valid || bypassed;

    exq_head_next  = exq_head_reg;
    exq_tail_next  = exq_tail_reg + pushes[EXQ_AW-1:0];
    exq_count_next = exq_count_reg + pushes;
    if (out_valid && !bypassed) begin
      exq_head_next  = exq_head_reg + 1'b1;
      exq_count_next = exq_count_next - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      exq_head_reg  <= {EXQ_AW{1'b0}};
      exq_tail_reg  <= {EXQ_AW{1'b0}};
      exq_count_reg <= {(EXQ_AW + 1) {1'b0}};
    end else begin
      exq_head_reg  <= exq_head_next;
      exq_tail_reg  <= exq_tail_next;
      exq_count_reg <= exq_count_next;
    end
    for (slot = 0; slot < IN_N; slot = slot + 1) begin
      if (in_push[slot]) begin
        exq_mem[in_slot[slot]] <= in_data[slot];
      end
    end
  end

  assign rtq_valid = out_valid;
  assign rtq_session = out_data[2*SEQ_W+:SID_W];
  assign rtq_end = out_data[SEQ_W+:SEQ_W];
  assign rtq_seq = out_data[SEQ_W-1:0];

endmodule
