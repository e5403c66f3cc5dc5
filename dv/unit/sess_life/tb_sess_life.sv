// Directed connection lifecycle cases of the execute stages, with expectations from RFC 9293
module tb_sess_life;

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  parameter int SESSIONS = 64;
  localparam int SID_W = $clog2(SESSIONS);

  typedef logic [REC_W-1:0] rec_t;
  typedef logic [FX_W-1:0] fx_t;
  typedef logic [EV_W-1:0] ev_t;

  localparam logic [7:0] F_FIN = 8'h01;
  localparam logic [7:0] F_SYN = 8'h02;
  localparam logic [7:0] F_RST = 8'h04;
  localparam logic [7:0] F_ACK = 8'h10;

  localparam logic [31:0] ISS = 32'h1000_0000;
  localparam logic [31:0] IRS = 32'h8000_0000;
  localparam logic [31:0] TW_TICKS = 32'd5000;
  localparam logic [31:0] IDLE_ACK_TICKS = 32'h4000_0000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic in_valid = 1'b0;
  logic [SID_W-1:0] in_session = '0;
  ev_t in_event = '0;
  rec_t in_rec = '0;
  logic out_valid;
  logic [SID_W-1:0] out_session;
  logic out_wr;
  rec_t out_rec;
  fx_t out_fx;
  logic rtq_valid;
  logic [SID_W-1:0] rtq_session;
  logic [31:0] rtq_seq;
  logic [31:0] ts_now = 32'd100;
  logic [31:0] cfg_keep_ticks = 32'd0;
  logic [3:0] cfg_syn_retries = 4'd2;
  logic [3:0] cfg_keep_probes = 4'd2;
  logic [3:0] cfg_rto_limit = 4'd0;
  logic [29:0] cfg_fw2_ticks = 30'd0;

  otoe_sess_exec #(
      .SESSIONS(SESSIONS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .ex_in_valid    (in_valid),
      .ex_in_session  (in_session),
      .ex_in_event    (in_event),
      .ex_in_rec      (in_rec),
      .ex_out_valid   (out_valid),
      .ex_out_session (out_session),
      .ex_out_rec_wr  (out_wr),
      .ex_out_rec     (out_rec),
      .ex_out_fx      (out_fx),
      .rtq_valid      (rtq_valid),
      .rtq_session    (rtq_session),
      .rtq_seq        (rtq_seq),
      .ts_now         (ts_now),
      .cfg_rcv_wnd    (32'd65535),
      .cfg_rcv_wscale (4'd0),
      .cfg_rto_min    (24'd200),
      .cfg_rto_max    (24'd60000),
      .cfg_rto_init   (24'd1000),
      .cfg_dack_ticks (16'd40),
      .cfg_keep_ticks (cfg_keep_ticks),
      .cfg_tw_ticks   (TW_TICKS),
      .cfg_syn_retries(cfg_syn_retries),
      .cfg_keep_probes(cfg_keep_probes),
      .cfg_rto_limit  (cfg_rto_limit),
      .cfg_fw2_ticks  (cfg_fw2_ticks),
      .fin_hold       (1'b0)
  );

  // Event builders
  function automatic ev_t ev_host(logic [2:0] op, logic [15:0] tag, logic [31:0] iss);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_HOST;
    e[EV_BODY+HCE_OP+:HOP_W] = op;
    e[EV_BODY+HCE_TAG+:16] = tag;
    e[EV_BODY+HCE_ISS+:32] = iss;
    return e;
  endfunction

  function automatic ev_t ev_tx(logic [2:0] kind, logic [31:0] seq, logic [15:0] len, logic [31:0] ack);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_TX;
    e[EV_BODY+TXE_KIND+:TXK_W] = kind;
    e[EV_BODY+TXE_SEQ+:32] = seq;
    e[EV_BODY+TXE_LEN+:16] = len;
    e[EV_BODY+TXE_REL+:16] = len;
    e[EV_BODY+TXE_ACK+:32] = ack;
    e[EV_BODY+TXE_TSVAL+:32] = ts_now;
    return e;
  endfunction

  function automatic ev_t ev_timer(logic [4:0] mask);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_TIMER;
    e[EV_BODY+TME_KIND+:TMK_W] = mask;
    return e;
  endfunction

  function automatic ev_t ev_rx(logic [31:0] seq, logic [31:0] ack, logic [7:0] flags, logic [15:0] plen,
                                bit ts_v, logic [31:0] tsval);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_RX;
    e[EV_BODY+RXE_SEQ+:32] = seq;
    e[EV_BODY+RXE_ACK+:32] = ack;
    e[EV_BODY+RXE_WND+:16] = 16'd65535;
    e[EV_BODY+RXE_FLAGS+:8] = flags;
    e[EV_BODY+RXE_PLEN+:16] = plen;
    e[EV_BODY+RXE_PAY_OK] = 1'b1;
    e[EV_BODY+RXE_TS_V] = ts_v;
    e[EV_BODY+RXE_TSVAL+:32] = tsval;
    e[EV_BODY+RXE_TSECR+:32] = ts_now;
    return e;
  endfunction

  // One event through the stages, the record carried to the next
  rec_t rec;
  fx_t fx;
  int errors = 0;
  int checks = 0;
  string case_name;

  task automatic step(ev_t ev);
    in_valid = 1'b1;
    in_session = 5;
    in_event = ev;
    in_rec = rec;
    @(negedge clk);
    in_valid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (out_valid !== 1'b1) begin
      errors++;
      $display("ERROR %s: no result", case_name);
    end
    fx = out_fx;
    if (out_wr) rec = out_rec;
  endtask

  task automatic expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("ERROR %s: %s is %0h, expected %0h", case_name, what, got, want);
    end
  endtask

  function automatic logic [3:0] state();
    return rec[REC_STATE+:ST_W];
  endfunction
  function automatic logic [3:0] hev_type();
    return fx[FX_HEV_TYPE+:HEV_W];
  endfunction

  // Open a session and take it to ESTABLISHED, with or without timestamps
  task automatic establish(bit ts, logic [31:0] peer_tsval = 32'd7);
    rec = '0;
    rec[REC_CFG_MSS+:16] = 16'd1460;
    rec[REC_CFG_OPT+:3] = ts ? 3'b001 : 3'b000;
    step(ev_host(HOP_OPEN, 16'h11, ISS));
    expect_eq("state after OPEN", state(), ST_SYN_SENT);
    step(ev_tx(TXK_SYN, ISS, 0, 0));
    step(ev_rx(IRS, ISS + 1, F_SYN | F_ACK, 0, ts, peer_tsval));
    expect_eq("state after SYN-ACK", state(), ST_ESTABLISHED);
    expect_eq("established event", hev_type(), HEV_ESTABLISHED);
    expect_eq("again flag after establishment", rec[REC_CTL_AGAIN], 0);
  endtask

  // Release of the session's cells goes with every entry into CLOSED
  task automatic expect_closed(logic [3:0] event_code);
    expect_eq("state", state(), ST_CLOSED);
    expect_eq("event", hev_type(), event_code);
    expect_eq("cell release", fx[FX_RBU_OP+:RBU_W], RBU_RELEASE);
    expect_eq("closed mirror", fx[FX_MIR_CLOSED], 1);
    expect_eq("timers", rec[REC_TMW+TMW_ARM+:TMK_W], 0);
  endtask

  // Our FIN after 100 data bytes: FIN at ISS + 101, acknowledged by ISS + 102
  localparam logic [31:0] FIN_SEQ = ISS + 32'd101;

  task automatic send_data_and_close(bit from_close_wait);
    logic [31:0] peer_ack = from_close_wait ? IRS + 2 : IRS + 1;
    step(ev_tx(TXK_DATA, ISS + 1, 16'd100, peer_ack));
    step(ev_rx(peer_ack, ISS + 101, F_ACK, 0, rec[REC_TS_OK], 32'd8));
    step(ev_host(HOP_CLOSE, 16'h22, 0));
    expect_eq("CLOSE completion", hev_type(), HEV_COMPLETION);
    expect_eq("CLOSE status", fx[FX_HEV_STATUS+:STATUS_W], CPL_OK);
    expect_eq("CLOSE tag", fx[FX_HEV_TAG+:16], 16'h22);
    expect_eq("state after CLOSE", state(), from_close_wait ? ST_LAST_ACK : ST_FIN_WAIT_1);
    expect_eq("FIN request", fx[FX_MIR_CTL+CTL_FIN], 1);
    expect_eq("no credit after CLOSE", fx[FX_MIR_EST], 0);
    step(ev_tx(TXK_FIN, FIN_SEQ, 0, peer_ack));
    expect_eq("FIN request after the FIN", fx[FX_MIR_CTL+CTL_FIN], 0);
    expect_eq("snd_nxt after the FIN", rec[REC_SND_NXT+:32], FIN_SEQ + 1);
    expect_eq("next-sequence write", fx[FX_NSW_VALID], 1);
    expect_eq("next sequence", fx[FX_NSW_SEQ+:32], FIN_SEQ + 1);
    expect_eq("resend flag in the header shadow", fx[FX_HS+HS_AGAIN], 1);
    expect_eq("FIN resend timer", rec[REC_TMW+TMW_ARM+TMK_TW], 1);
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);

    // Active close through FIN_WAIT_2 and TIME_WAIT
    case_name = "active_close";
    establish(1'b0);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_ACK, 0, 0, 0));
    expect_eq("state after the ACK of our FIN", state(), ST_FIN_WAIT_2);
    expect_eq("no event", hev_type(), HEV_NONE);
    expect_eq("no FIN_WAIT_2 timeout by default", rec[REC_TMW+TMW_ARM+TMK_TW], 0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_ACK, 16'd20, 0, 0));
    expect_eq("data taken in FIN_WAIT_2", fx[FX_RXV_LEN+:16], 20);
    step(ev_rx(IRS + 21, FIN_SEQ + 1, F_FIN | F_ACK, 0, 0, 0));
    expect_eq("state after the peer's FIN", state(), ST_TIME_WAIT);
    expect_eq("peer closed record", fx[FX_RXV_FIN], 1);
    expect_eq("rcv_nxt past the FIN", rec[REC_RCV_NXT+:32], IRS + 22);
    expect_eq("ACK of the peer's FIN", fx[FX_MIR_ACK_NOW], 1);
    expect_eq("TIME_WAIT timer", rec[REC_TMW+TMW_ARM+TMK_TW], 1);
    expect_eq("TIME_WAIT deadline", rec[REC_TMW+TMW_TW+:32], 32'(ts_now + TW_TICKS));
    step(ev_tx(TXK_ACK, FIN_SEQ + 1, 0, IRS + 22));
    ts_now = ts_now + 1000;
    step(ev_rx(IRS + 21, FIN_SEQ + 1, F_FIN | F_ACK, 0, 0, 0));
    expect_eq("state after a repeated FIN", state(), ST_TIME_WAIT);
    expect_eq("ACK of a repeated FIN", fx[FX_MIR_ACK_NOW], 1);
    expect_eq("no second peer closed record", fx[FX_RXV_FIN], 0);
    expect_eq("TIME_WAIT restarted", rec[REC_TMW+TMW_TW+:32], 32'(ts_now + TW_TICKS));
    step(ev_tx(TXK_ACK, FIN_SEQ + 1, 0, IRS + 22));
    ts_now = ts_now + TW_TICKS - 1;
    step(ev_timer(5'd1 << TMK_TW));
    expect_eq("TIME_WAIT before its deadline", state(), ST_TIME_WAIT);
    ts_now = ts_now + 1;
    step(ev_timer(5'd1 << TMK_TW));
    expect_closed(HEV_CLOSED);
    expect_eq("no RST after TIME_WAIT", fx[FX_MIR_CTL+CTL_RST], 0);

    // A segment in CLOSED gets the RST of RFC 9293 3.10.7.1
    case_name = "closed_rst";
    step(ev_rx(32'h5555_0000, 32'h7777_0000, F_ACK, 16'd10, 0, 0));
    expect_eq("state", state(), ST_CLOSED);
    expect_eq("RST request", fx[FX_MIR_CTL+CTL_RST], 1);
    expect_eq("RST sequence (SEG.ACK)", fx[FX_NSW_SEQ+:32], 32'h7777_0000);
    expect_eq("RST sequence write", fx[FX_NSW_VALID], 1);
    expect_eq("RST ACK number (SEG.SEQ + SEG.LEN)", fx[FX_HS+HS_RCV_NXT+:32], 32'h5555_000A);
    step(ev_tx(TXK_RST, 32'h7777_0000, 0, 32'h5555_000A));
    step(ev_rx(32'h6666_0000, 0, F_SYN, 0, 0, 0));
    expect_eq("RST sequence without ACK", fx[FX_NSW_SEQ+:32], 0);
    expect_eq("RST ACK number of a SYN", fx[FX_HS+HS_RCV_NXT+:32], 32'h6666_0001);
    step(ev_tx(TXK_RST, 0, 0, 32'h6666_0001));
    step(ev_rx(32'h6666_0000, 0, F_RST, 0, 0, 0));
    expect_eq("no RST for an RST", fx[FX_MIR_CTL+CTL_RST], 0);
    step(ev_host(HOP_CLOSE, 16'h33, 0));
    expect_eq("CLOSE in CLOSED", fx[FX_HEV_STATUS+:STATUS_W], CPL_BAD_STATE);

    // Passive close: CLOSE_WAIT still sends, then LAST_ACK
    case_name = "passive_close";
    establish(1'b0);
    step(ev_rx(IRS + 1, ISS + 1, F_FIN | F_ACK, 16'd30, 0, 0));
    expect_eq("state after the peer's FIN", state(), ST_CLOSE_WAIT);
    expect_eq("peer closed record", fx[FX_RXV_FIN], 1);
    expect_eq("data before the FIN", fx[FX_RXV_LEN+:16], 30);
    expect_eq("rcv_nxt", rec[REC_RCV_NXT+:32], IRS + 32);
    expect_eq("may still send", fx[FX_MIR_EST], 1);
    step(ev_tx(TXK_ACK, ISS + 1, 0, IRS + 32));
    step(ev_rx(IRS + 32, ISS + 1, F_ACK, 16'd5, 0, 0));
    expect_eq("no data after the FIN", fx[FX_RXV_DELIVER], 0);
    expect_eq("ACK for data after the FIN", fx[FX_MIR_ACK_NOW], 1);
    step(ev_tx(TXK_ACK, ISS + 1, 0, IRS + 32));
    rec[REC_RCV_NXT+:32] = IRS + 2;
    send_data_and_close(1'b1);
    step(ev_rx(IRS + 2, FIN_SEQ + 1, F_ACK, 0, 0, 0));
    expect_closed(HEV_CLOSED);

    // Simultaneous close through CLOSING
    case_name = "simultaneous_close";
    establish(1'b0);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ, F_FIN | F_ACK, 0, 0, 0));
    expect_eq("state after crossing FINs", state(), ST_CLOSING);
    expect_eq("peer closed record", fx[FX_RXV_FIN], 1);
    step(ev_rx(IRS + 2, FIN_SEQ + 1, F_ACK, 0, 0, 0));
    expect_eq("state after the ACK of our FIN", state(), ST_TIME_WAIT);
    expect_eq("TIME_WAIT timer", rec[REC_TMW+TMW_ARM+TMK_TW], 1);

    // A FIN that also acknowledges ours goes from FIN_WAIT_1 to TIME_WAIT
    case_name = "fin_wait_1_to_time_wait";
    establish(1'b0);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_FIN | F_ACK, 0, 0, 0));
    expect_eq("state", state(), ST_TIME_WAIT);

    // FIN resend from the lifecycle timer and from the RTO, then an RST in FIN_WAIT_1
    case_name = "fin_resend";
    establish(1'b0);
    send_data_and_close(1'b0);
    expect_eq("first resend interval (RTO)", 32'(rec[REC_TMW+TMW_TW+:32] - ts_now), 1000);
    ts_now = rec[REC_TMW+TMW_TW+:32];
    step(ev_timer(5'd1 << TMK_TW));
    expect_eq("FIN requested again", fx[FX_MIR_CTL+CTL_FIN], 1);
    expect_eq("state", state(), ST_FIN_WAIT_1);
    step(ev_tx(TXK_FIN, FIN_SEQ, 0, IRS + 1));
    expect_eq("snd_nxt unchanged by the resend", rec[REC_SND_NXT+:32], FIN_SEQ + 1);
    expect_eq("second resend interval doubled", 32'(rec[REC_TMW+TMW_TW+:32] - ts_now), 2000);
    rec[REC_TMW+TMW_ARM+TMK_RTO] = 1'b1;
    rec[REC_TMW+TMW_RTO+:32] = ts_now;
    step(ev_timer(5'd1 << TMK_RTO));
    expect_eq("FIN requested on RTO", fx[FX_MIR_CTL+CTL_FIN], 1);
    step(ev_rx(IRS + 1, 0, F_RST, 0, 0, 0));
    expect_closed(HEV_RESET);

    // FIN resends count towards RTO_LIMIT: with 3, the FIN is sent once, resent three
    // times, and the fourth expiry resets the session with an RST
    case_name = "fin_resend_limit";
    cfg_rto_limit = 4'd3;
    establish(1'b0);
    send_data_and_close(1'b0);
    for (int resend = 0; resend < 3; resend++) begin
      ts_now = rec[REC_TMW+TMW_TW+:32];
      step(ev_timer(5'd1 << TMK_TW));
      expect_eq("FIN resent below the limit", fx[FX_MIR_CTL+CTL_FIN], 1);
      expect_eq("state below the limit", state(), ST_FIN_WAIT_1);
      expect_eq("no event below the limit", hev_type(), HEV_NONE);
      step(ev_tx(TXK_FIN, FIN_SEQ, 0, IRS + 1));
    end
    ts_now = rec[REC_TMW+TMW_TW+:32];
    step(ev_timer(5'd1 << TMK_TW));
    expect_closed(HEV_RESET);
    expect_eq("RST at the limit", fx[FX_MIR_CTL+CTL_RST], 1);
    expect_eq("no FIN at the limit", fx[FX_MIR_CTL+CTL_FIN], 0);

    // The same limit in LAST_ACK
    case_name = "fin_resend_limit_last_ack";
    cfg_rto_limit = 4'd1;
    establish(1'b0);
    step(ev_rx(IRS + 1, ISS + 1, F_FIN | F_ACK, 0, 0, 0));
    step(ev_tx(TXK_ACK, ISS + 1, 0, IRS + 2));
    rec[REC_RCV_NXT+:32] = IRS + 2;
    send_data_and_close(1'b1);
    ts_now = rec[REC_TMW+TMW_TW+:32];
    step(ev_timer(5'd1 << TMK_TW));
    expect_eq("one resend allowed", fx[FX_MIR_CTL+CTL_FIN], 1);
    step(ev_tx(TXK_FIN, FIN_SEQ, 0, IRS + 2));
    ts_now = rec[REC_TMW+TMW_TW+:32];
    step(ev_timer(5'd1 << TMK_TW));
    expect_closed(HEV_RESET);
    expect_eq("RST at the limit in LAST_ACK", fx[FX_MIR_CTL+CTL_RST], 1);

    // RTO_LIMIT 0 leaves FIN resends unlimited
    case_name = "fin_resend_no_limit";
    cfg_rto_limit = 4'd0;
    establish(1'b0);
    send_data_and_close(1'b0);
    for (int resend = 0; resend < 20; resend++) begin
      ts_now = rec[REC_TMW+TMW_TW+:32];
      step(ev_timer(5'd1 << TMK_TW));
      expect_eq("FIN resent without a limit", fx[FX_MIR_CTL+CTL_FIN], 1);
      step(ev_tx(TXK_FIN, FIN_SEQ, 0, IRS + 1));
    end
    expect_eq("still FIN_WAIT_1", state(), ST_FIN_WAIT_1);

    // FIN_WAIT_2 timeout: FW2_TICKS after the ACK of our FIN the session is released
    // with event 7 and no RST. A frame sent meanwhile does not move the deadline.
    case_name = "fin_wait_2_timeout";
    cfg_fw2_ticks = 30'd700;
    establish(1'b1);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_ACK, 0, 1, 32'd9));
    expect_eq("state", state(), ST_FIN_WAIT_2);
    expect_eq("timeout armed", rec[REC_TMW+TMW_ARM+TMK_TW], 1);
    expect_eq("timeout deadline", rec[REC_TMW+TMW_TW+:32], 32'(ts_now + 700));
    step(ev_tx(TXK_ACK, FIN_SEQ + 1, 0, IRS + 1));
    expect_eq("deadline kept after an ACK", rec[REC_TMW+TMW_TW+:32], 32'(ts_now + 700));
    ts_now = ts_now + 699;
    step(ev_timer(5'd1 << TMK_TW));
    expect_eq("FIN_WAIT_2 before the deadline", state(), ST_FIN_WAIT_2);
    ts_now = ts_now + 1;
    step(ev_timer(5'd1 << TMK_TW));
    expect_closed(4'd7);
    expect_eq("no RST on the timeout", fx[FX_MIR_CTL+CTL_RST], 0);

    // The peer's FIN before the timeout goes to TIME_WAIT as usual
    case_name = "fin_wait_2_fin_first";
    establish(1'b0);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_ACK, 0, 0, 0));
    expect_eq("timeout armed without timestamps", rec[REC_TMW+TMW_ARM+TMK_TW], 1);
    ts_now = ts_now + 100;
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_FIN | F_ACK, 0, 0, 0));
    expect_eq("TIME_WAIT", state(), ST_TIME_WAIT);
    expect_eq("TIME_WAIT deadline replaces the timeout", rec[REC_TMW+TMW_TW+:32],
              32'(ts_now + TW_TICKS));
    cfg_fw2_ticks = 30'd0;

    // RSTs in TIME_WAIT: challenge ACK in window, reset at rcv_nxt
    case_name = "time_wait_rst";
    establish(1'b0);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_FIN | F_ACK, 0, 0, 0));
    step(ev_tx(TXK_ACK, FIN_SEQ + 1, 0, IRS + 2));
    step(ev_rx(IRS + 100, 0, F_RST, 0, 0, 0));
    expect_eq("challenge ACK", fx[FX_MIR_ACK_NOW], 1);
    expect_eq("state", state(), ST_TIME_WAIT);
    step(ev_tx(TXK_ACK, FIN_SEQ + 1, 0, IRS + 2));
    step(ev_rx(IRS + 2, 0, F_RST, 0, 0, 0));
    expect_closed(HEV_RESET);

    // ABORT sends an RST from FIN_WAIT_2 but not from TIME_WAIT (RFC 9293 3.10.5)
    case_name = "abort_states";
    establish(1'b0);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_ACK, 0, 0, 0));
    step(ev_host(HOP_ABORT, 16'h55, 0));
    expect_eq("ABORT status", fx[FX_HEV_STATUS+:STATUS_W], CPL_OK);
    expect_eq("RST from FIN_WAIT_2", fx[FX_MIR_CTL+CTL_RST], 1);
    expect_eq("state", state(), ST_CLOSED);
    expect_eq("cell release", fx[FX_RBU_OP+:RBU_W], RBU_RELEASE);
    establish(1'b0);
    send_data_and_close(1'b0);
    step(ev_rx(IRS + 1, FIN_SEQ + 1, F_FIN | F_ACK, 0, 0, 0));
    step(ev_host(HOP_ABORT, 16'h56, 0));
    expect_eq("no RST from TIME_WAIT", fx[FX_MIR_CTL+CTL_RST], 0);
    expect_eq("state", state(), ST_CLOSED);

    // A data frame that ends after the CLOSE still moves snd_nxt
    case_name = "data_after_close";
    establish(1'b0);
    step(ev_host(HOP_CLOSE, 16'h57, 0));
    step(ev_tx(TXK_DATA, ISS + 1, 16'd50, IRS + 1));
    expect_eq("snd_nxt after the late data", rec[REC_SND_NXT+:32], ISS + 51);
    expect_eq("FIN still requested", fx[FX_MIR_CTL+CTL_FIN], 1);

    // SYN retries: with two allowed, the third expiry fails the open
    case_name = "syn_retries";
    rec = '0;
    rec[REC_CFG_MSS+:16] = 16'd1460;
    step(ev_host(HOP_OPEN, 16'h44, ISS));
    for (int attempt = 0; attempt < 3; attempt++) begin
      step(ev_tx(TXK_SYN, ISS, 0, 0));
      expect_eq("SYN_SENT", state(), ST_SYN_SENT);
      expect_eq("next sequence after a SYN", fx[FX_NSW_SEQ+:32], ISS + 1);
      expect_eq("resend flag after a SYN", fx[FX_HS+HS_AGAIN], 1);
      ts_now = rec[REC_TMW+TMW_RTO+:32];
      step(ev_timer(5'd1 << TMK_RTO));
      if (attempt < 2) expect_eq("SYN requested again", fx[FX_MIR_CTL+CTL_SYN], 1);
    end
    expect_closed(HEV_OPEN_FAILED);

    // SYN_SENT: an unacceptable ACK gets an RST at SEG.ACK, then the SYN sequence is restored
    case_name = "syn_sent_bad_ack";
    rec = '0;
    step(ev_host(HOP_OPEN, 16'h45, ISS));
    step(ev_tx(TXK_SYN, ISS, 0, 0));
    step(ev_rx(IRS, 32'h0BAD_0000, F_SYN | F_ACK, 0, 0, 0));
    expect_eq("state", state(), ST_SYN_SENT);
    expect_eq("RST request", fx[FX_MIR_CTL+CTL_RST], 1);
    expect_eq("RST sequence", fx[FX_NSW_SEQ+:32], 32'h0BAD_0000);
    expect_eq("RST ACK number", fx[FX_HS+HS_RCV_NXT+:32], IRS + 1);
    step(ev_tx(TXK_RST, 32'h0BAD_0000, 0, IRS + 1));
    expect_eq("next sequence restored", fx[FX_NSW_SEQ+:32], ISS + 1);
    expect_eq("still SYN_SENT", state(), ST_SYN_SENT);

    // Keepalive limit: two probes without an answer, then RST and reset
    case_name = "keepalive_limit";
    cfg_keep_ticks = 32'd300;
    establish(1'b0);
    for (int probe = 0; probe < 2; probe++) begin
      ts_now = rec[REC_TMW+TMW_KEEP+:32];
      step(ev_timer(5'd1 << TMK_KEEP));
      expect_eq("keepalive probe", fx[FX_MIR_CTL+CTL_KEEP], 1);
      step(ev_tx(TXK_ACK, ISS, 0, IRS + 1));
    end
    ts_now = rec[REC_TMW+TMW_KEEP+:32];
    step(ev_timer(5'd1 << TMK_KEEP));
    expect_closed(HEV_RESET);
    expect_eq("RST on the keepalive limit", fx[FX_MIR_CTL+CTL_RST], 1);

    // An answer to a probe clears the count
    case_name = "keepalive_answer";
    establish(1'b0);
    for (int probe = 0; probe < 5; probe++) begin
      ts_now = rec[REC_TMW+TMW_KEEP+:32];
      step(ev_timer(5'd1 << TMK_KEEP));
      expect_eq("keepalive probe", fx[FX_MIR_CTL+CTL_KEEP], 1);
      step(ev_tx(TXK_ACK, ISS, 0, IRS + 1));
      step(ev_rx(IRS + 1, ISS + 1, F_ACK, 0, 0, 0));
    end
    expect_eq("still established", state(), ST_ESTABLISHED);
    cfg_keep_ticks = 32'd0;

    // Idle ACK of a timestamp session
    case_name = "idle_ack";
    ts_now = 32'hFFFF_F000;
    establish(1'b1);
    step(ev_tx(TXK_ACK, ISS + 1, 0, IRS + 1));
    expect_eq("idle ACK armed", rec[REC_TMW+TMW_ARM+TMK_TW], 1);
    expect_eq("idle ACK deadline", rec[REC_TMW+TMW_TW+:32], 32'(ts_now + IDLE_ACK_TICKS));
    ts_now = ts_now + IDLE_ACK_TICKS - 1;
    step(ev_timer(5'd1 << TMK_TW));
    expect_eq("no ACK before 2^30 ticks", fx[FX_MIR_ACK_NOW], 0);
    ts_now = ts_now + 1;
    step(ev_timer(5'd1 << TMK_TW));
    expect_eq("idle ACK", fx[FX_MIR_ACK_NOW], 1);

    // PAWS across the clock's wrap: TSval 0x10 is newer than 0xFFFFFFF0
    case_name = "paws_wrap";
    establish(1'b1, 32'hFFFF_FF00);
    step(ev_rx(IRS + 1, ISS + 1, F_ACK, 16'd10, 1, 32'hFFFF_FFF0));
    expect_eq("taken before the wrap", fx[FX_RXV_LEN+:16], 10);
    step(ev_tx(TXK_ACK, ISS + 1, 0, IRS + 11));
    step(ev_rx(IRS + 11, ISS + 1, F_ACK, 16'd10, 1, 32'h0000_0010));
    expect_eq("taken after the wrap", fx[FX_RXV_LEN+:16], 10);
    expect_eq("TS.Recent after the wrap", rec[REC_TS_RECENT+:32], 32'h0000_0010);
    step(ev_rx(IRS + 21, ISS + 1, F_ACK, 16'd10, 1, 32'hFFFF_FFF8));
    expect_eq("PAWS drops the old TSval", fx[FX_RXV_DELIVER], 0);
    expect_eq("PAWS answers with an ACK", fx[FX_MIR_ACK_NOW], 1);

    if (dut.u_chk.errors != 0) begin
      errors += dut.u_chk.errors;
      $display("ERROR sess_life: %0d checker failures", dut.u_chk.errors);
    end
    if (errors == 0) $display("PASS sess_life: %0d checks", checks);
    else $display("FAIL sess_life: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
