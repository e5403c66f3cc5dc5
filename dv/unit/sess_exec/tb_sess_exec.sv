// Unit testbench of the execute stages, checked against a reference model of the TCP rules
module tb_sess_exec;

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  parameter int SESSIONS = 64;
  parameter int RANDOM_EVENTS = 200000;
  localparam int SID_W = $clog2(SESSIONS);
  localparam int WATCHDOG = 2000000;

  typedef logic [REC_W-1:0] rec_t;
  typedef logic [FX_W-1:0] fx_t;
  typedef logic [EV_W-1:0] ev_t;

  // Engine conventions the model shares with the design
  localparam logic [31:0] SSTHRESH_INIT = 32'h3FFF_FFFF;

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
  logic [31:0] rtq_end;
  logic rtq_afull = 1'b0;
  logic [31:0] ts_now = 32'd0;
  logic [31:0] cfg_rcv_wnd = 32'd262144;
  logic [3:0] cfg_rcv_wscale = 4'd7;
  logic [23:0] cfg_rto_min = 24'd200;
  logic [23:0] cfg_rto_max = 24'd60000;
  logic [23:0] cfg_rto_init = 24'd1000;
  logic [15:0] cfg_dack_ticks = 16'd40;
  logic [31:0] cfg_keep_ticks = 32'd0;
  logic [31:0] cfg_tw_ticks = 32'd60000;
  logic [3:0] cfg_syn_retries = 4'd6;
  logic [3:0] cfg_keep_probes = 4'd9;
  logic [3:0] cfg_rto_limit = 4'd8;
  logic fin_hold = 1'b0;
  logic [CNT_LR_W-1:0] cnt_lr;

  otoe_sess_exec #(
      .SESSIONS(SESSIONS)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .ex_in_valid   (in_valid),
      .ex_in_session (in_session),
      .ex_in_event   (in_event),
      .ex_in_rec     (in_rec),
      .ex_out_valid  (out_valid),
      .ex_out_session(out_session),
      .ex_out_rec_wr (out_wr),
      .ex_out_rec    (out_rec),
      .ex_out_fx     (out_fx),
      .rtq_valid     (rtq_valid),
      .rtq_session   (rtq_session),
      .rtq_seq       (rtq_seq),
      .rtq_end       (rtq_end),
      .rtq_afull     (rtq_afull),
      .cnt_lr        (cnt_lr),
      .ts_now        (ts_now),
      .cfg_rcv_wnd   (cfg_rcv_wnd),
      .cfg_rcv_wscale(cfg_rcv_wscale),
      .cfg_rto_min   (cfg_rto_min),
      .cfg_rto_max   (cfg_rto_max),
      .cfg_rto_init  (cfg_rto_init),
      .cfg_dack_ticks(cfg_dack_ticks),
      .cfg_keep_ticks(cfg_keep_ticks),
      .cfg_tw_ticks  (cfg_tw_ticks),
      .cfg_syn_retries(cfg_syn_retries),
      .cfg_keep_probes(cfg_keep_probes),
      .cfg_rto_limit (cfg_rto_limit),
      .cfg_fw2_ticks (30'd0),
      .fin_hold      (fin_hold)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Unpacked session, the model's own view of the record
  typedef struct {
    logic [3:0]  st;
    logic        ts_ok, sack_ok, ws_ok, in_rec, fin_rcvd, rtt_ok, ack_now;
    logic [4:0]  ctl;
    logic [31:0] iss, irs, una, nxt, swnd, wl1, wl2;
    logic [3:0]  sscale, rscale;
    logic [31:0] rnxt, las, tsrec;
    logic [15:0] mss, cfg_mss;
    logic [3:0]  cfg_ws;
    logic [2:0]  cfg_opt;
    logic [31:0] cwnd, ssth, ba;
    logic [3:0]  dupacks;
    logic [31:0] recover;
    logic [23:0] srtt, rttvar, rto;
    logic [3:0]  backoff;
    logic [4:0]  arm;
    logic [31:0] dl [5];
    logic [1:0]  dack_segs;
    logic [31:0] last_send;
    logic [3:0]  probes;
    logic [15:0] cmd_tag;
    logic [31:0] c_tx, c_rx, c_rtx, c_drop, c_dup;
    logic        again;
    logic [3:0]  keep_sent, fin_tries;
    logic [2:0]  sack_n;
    logic [31:0] sl[4], sr[4];
    logic [31:0] hrxt, pipe;
    logic        lr_gbn;
    logic        rst_answer;
    logic [3:0]  ack_more;
  } sess_t;

  function automatic sess_t unpack_rec(rec_t r);
    sess_t s;
    s.st = r[REC_STATE+:4];
    s.ts_ok = r[REC_TS_OK];
    s.sack_ok = r[REC_SACK_OK];
    s.ws_ok = r[REC_WS_OK];
    s.in_rec = r[REC_IN_RECOVERY];
    s.fin_rcvd = r[REC_FIN_RCVD];
    s.rtt_ok = r[REC_RTT_OK];
    s.ack_now = r[REC_ACK_NOW];
    s.ack_more = r[REC_ACK_MORE+:4];
    s.ctl = r[REC_CTL+:5];
    s.iss = r[REC_ISS+:32];
    s.irs = r[REC_IRS+:32];
    s.una = r[REC_SND_UNA+:32];
    s.nxt = r[REC_SND_NXT+:32];
    s.swnd = r[REC_SND_WND+:32];
    s.wl1 = r[REC_SND_WL1+:32];
    s.wl2 = r[REC_SND_WL2+:32];
    s.sscale = r[REC_SND_SCALE+:4];
    s.rscale = r[REC_RCV_SCALE+:4];
    s.rnxt = r[REC_RCV_NXT+:32];
    s.las = r[REC_LAST_ACK_SENT+:32];
    s.tsrec = r[REC_TS_RECENT+:32];
    s.mss = r[REC_MSS+:16];
    s.cfg_mss = r[REC_CFG_MSS+:16];
    s.cfg_ws = r[REC_CFG_WSCALE+:4];
    s.cfg_opt = r[REC_CFG_OPT+:3];
    s.cwnd = r[REC_CWND+:32];
    s.ssth = r[REC_SSTHRESH+:32];
    s.ba = r[REC_BYTES_ACKED+:32];
    s.dupacks = r[REC_DUPACKS+:4];
    s.recover = r[REC_RECOVER+:32];
    s.srtt = r[REC_SRTT+:24];
    s.rttvar = r[REC_RTTVAR+:24];
    s.rto = r[REC_RTO+:24];
    s.backoff = r[REC_BACKOFF+:4];
    s.arm = r[REC_TMW+TMW_ARM+:5];
    s.dl[TMK_RTO] = r[REC_TMW+TMW_RTO+:32];
    s.dl[TMK_DACK] = r[REC_TMW+TMW_DACK+:32];
    s.dl[TMK_PERSIST] = r[REC_TMW+TMW_PERSIST+:32];
    s.dl[TMK_KEEP] = r[REC_TMW+TMW_KEEP+:32];
    s.dl[TMK_TW] = r[REC_TMW+TMW_TW+:32];
    s.dack_segs = r[REC_DACK_SEGS+:2];
    s.last_send = r[REC_LAST_SEND+:32];
    s.probes = r[REC_PROBES+:4];
    s.cmd_tag = r[REC_CMD_TAG+:16];
    s.c_tx = r[REC_CNT_TX_SEG+:32];
    s.c_rx = r[REC_CNT_RX_SEG+:32];
    s.c_rtx = r[REC_CNT_RTX+:32];
    s.c_drop = r[REC_CNT_DROP+:32];
    s.c_dup = r[REC_CNT_DUPACK+:32];
    s.again = r[REC_CTL_AGAIN];
    s.keep_sent = r[REC_KEEP_SENT+:4];
    s.fin_tries = r[REC_FIN_TRIES+:4];
    s.sack_n = r[REC_SACK_N+:3];
    for (int k = 0; k < 4; k++) begin
      s.sl[k] = r[REC_SACK+64*k+:32];
      s.sr[k] = r[REC_SACK+64*k+32+:32];
    end
    s.hrxt = r[REC_HIGH_RXT+:32];
    s.pipe = r[REC_PIPE+:32];
    s.lr_gbn = r[REC_LR_GBN];
    s.rst_answer = r[REC_RST_ANSWER];
    return s;
  endfunction

  // Fields the model does not touch are carried over from the input record
  function automatic rec_t pack_rec(sess_t s, rec_t base);
    rec_t r = base;
    r[REC_STATE+:4] = s.st;
    r[REC_TS_OK] = s.ts_ok;
    r[REC_SACK_OK] = s.sack_ok;
    r[REC_WS_OK] = s.ws_ok;
    r[REC_IN_RECOVERY] = s.in_rec;
    r[REC_FIN_RCVD] = s.fin_rcvd;
    r[REC_RTT_OK] = s.rtt_ok;
    r[REC_ACK_NOW] = s.ack_now;
    r[REC_ACK_MORE+:4] = s.ack_more;
    r[REC_CTL+:5] = s.ctl;
    r[REC_ISS+:32] = s.iss;
    r[REC_IRS+:32] = s.irs;
    r[REC_SND_UNA+:32] = s.una;
    r[REC_SND_NXT+:32] = s.nxt;
    r[REC_SND_WND+:32] = s.swnd;
    r[REC_SND_WL1+:32] = s.wl1;
    r[REC_SND_WL2+:32] = s.wl2;
    r[REC_SND_SCALE+:4] = s.sscale;
    r[REC_RCV_SCALE+:4] = s.rscale;
    r[REC_RCV_NXT+:32] = s.rnxt;
    r[REC_LAST_ACK_SENT+:32] = s.las;
    r[REC_TS_RECENT+:32] = s.tsrec;
    r[REC_MSS+:16] = s.mss;
    r[REC_CFG_MSS+:16] = s.cfg_mss;
    r[REC_CFG_WSCALE+:4] = s.cfg_ws;
    r[REC_CFG_OPT+:3] = s.cfg_opt;
    r[REC_CWND+:32] = s.cwnd;
    r[REC_SSTHRESH+:32] = s.ssth;
    r[REC_BYTES_ACKED+:32] = s.ba;
    r[REC_DUPACKS+:4] = s.dupacks;
    r[REC_RECOVER+:32] = s.recover;
    r[REC_SRTT+:24] = s.srtt;
    r[REC_RTTVAR+:24] = s.rttvar;
    r[REC_RTO+:24] = s.rto;
    r[REC_BACKOFF+:4] = s.backoff;
    r[REC_TMW+TMW_ARM+:5] = s.arm;
    r[REC_TMW+TMW_RTO+:32] = s.dl[TMK_RTO];
    r[REC_TMW+TMW_DACK+:32] = s.dl[TMK_DACK];
    r[REC_TMW+TMW_PERSIST+:32] = s.dl[TMK_PERSIST];
    r[REC_TMW+TMW_KEEP+:32] = s.dl[TMK_KEEP];
    r[REC_TMW+TMW_TW+:32] = s.dl[TMK_TW];
    r[REC_DACK_SEGS+:2] = s.dack_segs;
    r[REC_LAST_SEND+:32] = s.last_send;
    r[REC_PROBES+:4] = s.probes;
    r[REC_CMD_TAG+:16] = s.cmd_tag;
    r[REC_CNT_TX_SEG+:32] = s.c_tx;
    r[REC_CNT_RX_SEG+:32] = s.c_rx;
    r[REC_CNT_RTX+:32] = s.c_rtx;
    r[REC_CNT_DROP+:32] = s.c_drop;
    r[REC_CNT_DUPACK+:32] = s.c_dup;
    r[REC_CTL_AGAIN] = s.again;
    r[REC_KEEP_SENT+:4] = s.keep_sent;
    r[REC_FIN_TRIES+:4] = s.fin_tries;
    r[REC_SACK_N+:3] = s.sack_n;
    for (int k = 0; k < 4; k++) begin
      r[REC_SACK+64*k+:32] = s.sl[k];
      r[REC_SACK+64*k+32+:32] = s.sr[k];
    end
    r[REC_HIGH_RXT+:32] = s.hrxt;
    r[REC_PIPE+:32] = s.pipe;
    r[REC_LR_GBN] = s.lr_gbn;
    r[REC_RST_ANSWER] = s.rst_answer;
    return r;
  endfunction

  // Sequence-space order (RFC 9293 3.4), modulo 2^32
  function automatic bit seq_lt(logic [31:0] a, logic [31:0] b);
    logic [31:0] d = a - b;
    return d[31];
  endfunction
  function automatic bit seq_le(logic [31:0] a, logic [31:0] b);
    return (a == b) || seq_lt(a, b);
  endfunction
  function automatic bit seq_gt(logic [31:0] a, logic [31:0] b);
    return !seq_le(a, b);
  endfunction
  function automatic bit seq_ge(logic [31:0] a, logic [31:0] b);
    return !seq_lt(a, b);
  endfunction

  function automatic logic [31:0] umin32(logic [31:0] a, logic [31:0] b);
    return (a < b) ? a : b;
  endfunction
  function automatic logic [31:0] umax32(logic [31:0] a, logic [31:0] b);
    return (a > b) ? a : b;
  endfunction
  function automatic logic [3:0] sat4(logic [3:0] a);
    return (a == 4'hF) ? a : a + 4'd1;
  endfunction

  function automatic bit synced_state(logic [3:0] st);
    return (st >= ST_ESTABLISHED) && (st <= ST_LAST_ACK);
  endfunction
  function automatic bit sending_state(logic [3:0] st);
    return (st == ST_ESTABLISHED) || (st == ST_CLOSE_WAIT);
  endfunction
  // Lifecycle groups: our FIN outstanding, the idle ACK, data still taken
  function automatic bit fin_state(logic [3:0] st);
    return (st == ST_FIN_WAIT_1) || (st == ST_CLOSING) || (st == ST_LAST_ACK);
  endfunction
  function automatic bit idle_state(logic [3:0] st);
    return (st == ST_ESTABLISHED) || (st == ST_CLOSE_WAIT) || (st == ST_FIN_WAIT_2);
  endfunction
  function automatic bit data_state(logic [3:0] st);
    return (st == ST_ESTABLISHED) || (st == ST_FIN_WAIT_1) || (st == ST_FIN_WAIT_2);
  endfunction
  localparam logic [31:0] IDLE_ACK_TICKS = 32'h4000_0000;

  // RFC 6298 with RFC 7323 samples, all in ticks
  function automatic void rtt_sample(inout sess_t s, input logic [31:0] now, input logic [31:0] tsecr);
    logic [31:0] r32 = now - tsecr;
    logic [23:0] r = (r32 > 32'h00FF_FFFF) ? 24'hFF_FFFF : r32[23:0];
    logic [23:0] err;
    logic [26:0] raw;
    logic [25:0] k_var;
    if (!s.rtt_ok) begin
      s.srtt = r;
      s.rttvar = r / 2;
    end else begin
      err = (s.srtt > r) ? s.srtt - r : r - s.srtt;
      s.rttvar = s.rttvar - s.rttvar / 4 + err / 4;
      s.srtt = s.srtt - s.srtt / 8 + r / 8;
    end
    s.rtt_ok = 1'b1;
    k_var = 26'(s.rttvar) * 4;
    if (k_var == 0) k_var = 1;
    raw = 27'(s.srtt) + 27'(k_var);
    if (raw < 27'(cfg_rto_min)) s.rto = cfg_rto_min;
    else if (raw > 27'(cfg_rto_max)) s.rto = cfg_rto_max;
    else s.rto = raw[23:0];
  endfunction

  function automatic logic [23:0] rto_doubled(logic [23:0] rto);
    logic [24:0] d = 25'(rto) * 2;
    return (d > 25'(cfg_rto_max)) ? cfg_rto_max : d[23:0];
  endfunction

  // A frame that left with the current rcv_nxt answers one owed ACK
  function automatic void ack_settle(inout sess_t s);
    s.dack_segs = 0;
    s.arm[TMK_DACK] = 0;
    if (s.ack_more != 0) s.ack_more = s.ack_more - 1;
    else s.ack_now = 0;
  endfunction

  function automatic void go_closed(inout sess_t s);
    s.st = ST_CLOSED;
    s.ack_now = 1'b0;
    s.ack_more = '0;
    s.arm = '0;
  endfunction

  function automatic logic [31:0] loss_ssthresh(sess_t s);
    logic [31:0] flight = s.nxt - s.una;
    return umax32(flight / 2, 32'(s.mss) * 2);
  endfunction

  // Loss recovery (RFC 6675 with RFC 2883 D-SACK, go-back-N after an RTO). Facts
  // of one event taken on the record as it came in.
  typedef struct {
    bit          sb_ack;
    bit          adv;
    logic [31:0] ack;
    bit          rtx_out;
    logic [31:0] rtx_end;
    bit          clr;
    bit          rto;
    bit          giveup;
    bit          fr;
    bit          partial;
    bit          fr_req;
    logic [31:0] fr_len;
  } lr_in_t;

  typedef struct {
    logic [31:0] l;
    logic [31:0] r;
  } span_t;

  localparam logic [31:0] FLIGHT_LIMIT = 32'h0002_0000;
  localparam logic [31:0] OFF_MASK = 32'h0003_FFFF;

  // Union of the stored ranges and the acceptable blocks, trimmed at the new
  // snd_una, as offsets from it, lowest four kept
  function automatic void sb_union(input sess_t s0, input logic [EV_BODY_W-1:0] b,
                                   input lr_in_t f, output span_t u[$]);
    logic [31:0] una0 = s0.una;
    logic [31:0] flight0 = s0.nxt - s0.una;
    logic [31:0] acked = f.adv ? f.ack - una0 : 32'd0;
    bit fits = flight0 < FLIGHT_LIMIT;
    span_t iv[$];
    span_t t[$];
    span_t cur;
    u = {};
    if (fits) begin
      for (int k = 0; k < 4 && k < int'(s0.sack_n); k++) iv.push_back('{s0.sl[k] - una0, s0.sr[k] - una0});
    end
    if (f.sb_ack && s0.sack_ok && fits) begin
      int nb = int'(b[RXE_SACK_N+:3]);
      logic [31:0] l0 = b[RXE_SACK+:32], r0 = b[RXE_SACK+32+:32];
      logic [31:0] l1 = b[RXE_SACK+64+:32], r1 = b[RXE_SACK+96+:32];
      bit dsack = seq_lt(l0, f.ack) ||
          (nb >= 2 && (l0 - una0) >= (l1 - una0) && (r0 - una0) <= (r1 - una0));
      for (int k = 0; k < 4 && k < nb; k++) begin
        logic [31:0] dl = b[RXE_SACK+64*k+:32] - una0;
        logic [31:0] dr = b[RXE_SACK+64*k+32+:32] - una0;
        if (dl != 0 && dl < dr && dr <= flight0 && !(k == 0 && dsack)) iv.push_back('{dl, dr});
      end
    end
    foreach (iv[i]) begin
      if (!f.adv) t.push_back(iv[i]);
      else if (iv[i].r > acked) t.push_back('{(iv[i].l < acked) ? 32'd0 : iv[i].l - acked, iv[i].r - acked});
    end
    t.sort with (item.l);
    foreach (t[i]) begin
      if (i == 0) cur = t[i];
      else if (t[i].l <= cur.r) begin
        if (t[i].r > cur.r) cur.r = t[i].r;
      end else begin
        u.push_back(cur);
        cur = t[i];
      end
    end
    if (t.size() != 0) u.push_back(cur);
    while (u.size() > 4) void'(u.pop_back());
  endfunction

  // Requests of one event: up to two ranges, absolute sequence and end
  typedef struct {
    int          n;
    logic [31:0] seq[2];
    logic [31:0] fin[2];
  } req_t;

  // Scoreboard, pipe, NextSeg and the requests on the final record. A request
  // covers whole holes while cwnd less pipe holds them, however long, the first
  // hole cut to whole SMSS (at most four) otherwise, and nothing is asked while
  // held.
  function automatic void loss_recovery(inout sess_t s, input sess_t s0,
                                        input logic [EV_BODY_W-1:0] b, input lr_in_t f,
                                        input bit wr, input bit hold, output bit pipe_on,
                                        output logic [31:0] pipe, output longint req_bytes,
                                        output req_t rq, output bit entry);
    span_t u[$];
    logic [31:0] una0 = s0.una;
    logic [31:0] flight0 = s0.nxt - s0.una;
    bit fits = flight0 < FLIGHT_LIMIT;
    logic [31:0] acked = f.adv ? f.ack - una0 : 32'd0;
    logic [31:0] hoff, h, cut;
    logic [31:0] una3 = s.una;
    logic [31:0] flight3 = s.nxt - s.una;
    logic [31:0] smss = 32'(s.mss);
    logic [31:0] smss2 = 2 * smss;
    bit synced3 = synced_state(s.st);
    bit rec_ahead = seq_gt(s.recover, una3);
    logic [31:0] rec_off = 0;
    logic [31:0] sacked = 0, lost_bytes = 0, below_h = 0, above_loss, next_off, limit;
    logic [31:0] start, hole_end, open_end, allow, len1, len2, end1, take1, end_last;
    logic [31:0] right2, left2;
    int n;
    int k1;
    bit recovering, next_go, bare, fr_sack, from_una, one_seg, whole1, second;
    longint room, room_req;

    sb_union(s0, b, f, u);
    n = u.size();
    rq.n = 0;
    rq.seq = '{0, 0};
    rq.fin = '{0, 0};
    req_bytes = 0;

    hoff = s0.hrxt - una0;
    if (hoff[31] || !fits) hoff = 0;
    else if (hoff > flight0) hoff = flight0;
    h = !f.adv ? hoff : (hoff <= acked) ? 32'd0 : hoff - acked;
    cut = umax32(flight0 / 2, 2 * 32'(s0.mss));

    // Go-back-N runs up to the recovery point as the event found it
    begin
      logic [31:0] una1 = f.adv ? f.ack : una0;
      if (fits && seq_gt(s0.recover, una1)) rec_off = umin32(s0.recover - una1, s0.nxt - una1);
    end

    // IsLost: three ranges or more than 2 SMSS SACKed above a hole
    for (int k = 0; k < n; k++) begin
      logic [31:0] above = 0;
      logic [31:0] gap = u[k].l - ((k == 0) ? 32'd0 : u[k-1].r);
      for (int j = k; j < n; j++) above += u[j].r - u[j].l;
      sacked += u[k].r - u[k].l;
      if ((n - k) >= 3 || above > smss2) lost_bytes += gap;
      if (h >= u[k].r) below_h += u[k].r - u[k].l;
      else if (h > u[k].l) below_h += h - u[k].l;
    end
    next_off = h;
    for (int k = 0; k < n; k++) if (h >= u[k].l && h < u[k].r) next_off = u[k].r;
    above_loss = s.lr_gbn ? flight3 - rec_off : flight3 - sacked - lost_bytes;
    pipe = (above_loss + h - below_h) & OFF_MASK;

    // Entry when the first hole is lost, that is IsLost(snd_una)
    entry = wr && f.sb_ack && s.sack_ok && synced3 && !s.in_rec && !rec_ahead && n > 0 &&
        (n >= 3 || sacked > smss2) && u[0].l != 0 && !f.giveup;
    recovering = ((s.sack_ok && s.in_rec) || s.lr_gbn) && synced3 && rec_ahead;
    room = longint'(s.cwnd) - longint'(pipe);
    room_req = entry ? longint'(cut) - longint'(pipe) : room;
    limit = s.lr_gbn ? rec_off : (n > 0) ? u[n-1].l : 32'd0;
    next_go = wr && recovering && !f.fr && !f.rto && !f.giveup && next_off < limit &&
        room >= longint'(smss);
    fr_sack = wr && f.fr && s.sack_ok && synced3 && !f.giveup;
    // A partial ACK with an empty scoreboard resends from snd_una (NewReno)
    bare = wr && f.adv && s.sack_ok && s.in_rec && synced3 && rec_ahead && n == 0 && !f.giveup;
    from_una = entry || f.rto || bare;
    one_seg = f.rto || bare;
    pipe_on = synced3 && !f.clr && !f.giveup && !f.rto &&
        ((s.sack_ok && (s.in_rec || entry)) || (s.lr_gbn && rec_ahead));

    // The hole from the start up to the next range above it
    start = from_una ? 32'd0 : next_off;
    open_end = s.lr_gbn ? rec_off : flight3;
    hole_end = open_end;
    k1 = -1;
    for (int k = 0; k < n; k++) if (k1 < 0 && u[k].l > start) k1 = k;
    if (k1 >= 0) begin
      hole_end = (s.lr_gbn && u[k1].l > rec_off) ? rec_off : u[k1].l;
      right2 = u[k1].r;
      left2 = (k1 + 1 < n) ? u[k1+1].l : s.lr_gbn ? rec_off : limit;
    end
    if (one_seg) allow = smss;
    else if (room_req >= 4 * longint'(smss)) allow = 4 * smss;
    else if (room_req >= 3 * longint'(smss)) allow = 3 * smss;
    else if (room_req >= 2 * longint'(smss)) allow = 2 * smss;
    else allow = smss;
    allow &= OFF_MASK;
    len1 = (hole_end - start) & OFF_MASK;
    whole1 = hole_end > start && (len1 <= smss || (!one_seg && longint'(len1) <= room_req));
    end1 = whole1 ? hole_end : (start + allow) & OFF_MASK;
    take1 = whole1 ? len1 : allow;
    len2 = (k1 >= 0) ? (left2 - right2) & OFF_MASK : 0;
    second = k1 >= 0 && whole1 && !one_seg && right2 < left2 && left2 <= limit &&
        room_req >= longint'(len1) + longint'(len2);
    if (from_una || next_go) begin
      if (!hold) begin
        rq.n = second ? 2 : 1;
        rq.seq[0] = una3 + start;
        rq.fin[0] = una3 + end1;
        if (second) begin
          rq.seq[1] = una3 + right2;
          rq.fin[1] = una3 + left2;
        end
        req_bytes = second ? longint'(len1) + longint'(len2) : longint'(take1);
      end
    end
    end_last = (rq.n == 2) ? left2 : end1;
    if (f.fr_req) req_bytes = longint'(f.fr_len & OFF_MASK);
    if (!wr) return;

    for (int k = 0; k < 4; k++) begin
      s.sl[k] = (k < n) ? una3 + u[k].l : 32'd0;
      s.sr[k] = (k < n) ? una3 + u[k].r : 32'd0;
    end
    s.sack_n = 3'(n);
    s.hrxt = una3 + h;
    s.pipe = pipe_on ? ((pipe + 32'(req_bytes)) & 32'h0007_FFFF) : 32'd0;
    s.lr_gbn = s.lr_gbn && rec_ahead;
    if (entry) begin
      s.in_rec = 1;
      s.ssth = cut;
      s.cwnd = cut;
      s.ba = 0;
      s.recover = s.nxt;
    end
    if (rq.n != 0) s.hrxt = una3 + end_last;
    else if (f.fr_req) s.hrxt = una3 + (f.fr_len & OFF_MASK);
    else if (from_una || fr_sack) s.hrxt = una3;
    // A range above snd_nxt drops the whole scoreboard
    begin
      bit beyond = 0;
      for (int k = 0; k < n; k++) if (u[k].r > s.nxt - una3) beyond = 1;
      if (beyond) begin
        s.sack_n = 0;
        for (int k = 0; k < 4; k++) begin
          s.sl[k] = 0;
          s.sr[k] = 0;
        end
      end
    end
    if (f.rto) begin
      s.sack_n = 0;
      for (int k = 0; k < 4; k++) begin
        s.sl[k] = 0;
        s.sr[k] = 0;
      end
      s.lr_gbn = 1;
    end
    if (f.clr || f.giveup) begin
      s.sack_n = 0;
      for (int k = 0; k < 4; k++) begin
        s.sl[k] = 0;
        s.sr[k] = 0;
      end
      s.hrxt = una3;
      s.pipe = 0;
      s.lr_gbn = 0;
    end
  endfunction

  typedef struct {
    bit          wr;
    fx_t         fx;
    rec_t        rec;
    bit          rtq;
    logic [31:0] rtq_seq;
    logic [31:0] rtq_fin;
    req_t        rtq3;
    logic [CNT_LR_W-1:0] cnt;
  } result_t;

  function automatic result_t model(ev_t ev, rec_t rin, logic [31:0] now, bit hold1, bit hold3);
    result_t res;
    sess_t s = unpack_rec(rin);
    logic [EV_BODY_W-1:0] b = ev[EV_BODY+:EV_BODY_W];
    logic [2:0] src = ev[EV_SRC+:EVS_W];
    logic [23:0] rto_in = s.rto;
    bit keep_on = (cfg_keep_ticks != 0);
    // side effects
    logic [1:0] rbu_op = 0;
    logic [31:0] rbu_seq = 0;
    bit rxv_valid = 0, rxv_del = 0, rxv_fin = 0;
    logic [15:0] rxv_trim = 0, rxv_len = 0;
    logic [3:0] hev = HEV_NONE, hev_status = 0;
    logic [15:0] hev_tag = 0;
    bit rel_v = 0;
    logic [15:0] rel_len = 0;
    bit nsw_v = 0;
    logic [31:0] nsw_seq = 0;
    bit rs_v = 0, rs_ok = 0;
    sess_t s0 = s;
    lr_in_t f = '{default: 0};
    bit pipe_on, entry;
    logic [31:0] pipe;
    longint req_bytes;
    res.wr = 1;
    res.rtq = 0;
    res.rtq_seq = 0;
    res.rtq_fin = 0;

    case (src)
      EVS_REG: begin
        logic [1:0] op = ev[EV_REG_OP+:ROP_W];
        logic [SCFG_W-1:0] c = ev[EV_REG_CFG+:SCFG_W];
        rs_v = 1;
        res.wr = 0;
        if (op == ROP_READ) rs_ok = 1;
        if (op == ROP_CONFIG && s.st == ST_CLOSED) begin
          rs_ok = 1;
          res.wr = 1;
          s.cfg_mss = c[SCFG_MSS+:16];
          s.cfg_opt = {c[SCFG_OPT_WS], c[SCFG_OPT_SACK], c[SCFG_OPT_TS]};
        end
      end

      EVS_HOST: begin
        logic [2:0] op = b[HCE_OP+:HOP_W];
        logic [15:0] tag = b[HCE_TAG+:16];
        logic [31:0] iss = b[HCE_ISS+:32];
        hev = HEV_COMPLETION;
        hev_tag = tag;
        if (op == HOP_OPEN) begin
          if (s.st == ST_CLOSED) begin
            hev_status = CPL_OK;
            s.st = ST_SYN_SENT;
            s.iss = iss;
            s.cfg_ws = (cfg_rcv_wscale > 14) ? 4'd14 : cfg_rcv_wscale;
            s.una = iss;
            s.nxt = iss;
            s.swnd = 0;
            s.wl1 = 0;
            s.wl2 = 0;
            s.rst_answer = 0;
            s.ts_ok = 0;
            s.sack_ok = 0;
            s.ws_ok = 0;
            s.fin_rcvd = 0;
            s.sscale = 0;
            s.rscale = 0;
            s.dack_segs = 0;
            s.probes = 0;
            s.cmd_tag = tag;
            s.ack_now = 0;
            s.ack_more = 0;
            s.ctl = 5'd1 << CTL_SYN;
            s.cwnd = 0;
            s.ssth = SSTHRESH_INIT;
            s.ba = 0;
            s.dupacks = 0;
            s.in_rec = 0;
            s.recover = iss;
            s.rto = cfg_rto_init;
            s.backoff = 0;
            s.srtt = 0;
            s.rttvar = 0;
            s.rtt_ok = 0;
            s.arm = 0;
            s.again = 0;
            s.keep_sent = 0;
            s.fin_tries = 0;
            nsw_v = 1;
            nsw_seq = iss;
            f.clr = 1;
          end else hev_status = CPL_BAD_STATE;
        end else if (op == HOP_ABORT) begin
          if (s.st != ST_CLOSED) begin
            hev_status = CPL_OK;
            // RFC 9293 3.10.5: no RST from CLOSING, LAST_ACK or TIME_WAIT
            s.ctl = (sending_state(s.st) || s.st == ST_FIN_WAIT_1 || s.st == ST_FIN_WAIT_2) ?
                (5'd1 << CTL_RST) : 5'd0;
            s.rst_answer = 0;
            go_closed(s);
            rbu_op = RBU_RELEASE;
          end else hev_status = CPL_BAD_STATE;
        end else if (op == HOP_CLOSE) begin
          if (sending_state(s.st)) begin
            hev_status = CPL_OK;
            s.st = (s.st == ST_CLOSE_WAIT) ? ST_LAST_ACK : ST_FIN_WAIT_1;
            s.ctl[CTL_FIN] = 1;
            s.again = 0;
            s.fin_tries = 0;
            s.arm[TMK_TW] = 0;
          end else hev_status = CPL_BAD_STATE;
        end
        else hev_status = CPL_BAD_OPCODE;
      end

      EVS_TX: begin
        logic [2:0] kind = b[TXE_KIND+:TXK_W];
        logic [31:0] seq = b[TXE_SEQ+:32];
        logic [15:0] len = b[TXE_LEN+:16];
        logic [31:0] ack = b[TXE_ACK+:32];
        if (kind != TXK_DATA_ABORT) s.last_send = now;
        if (kind != TXK_DATA_ABORT && idle_state(s.st) && s.ts_ok) begin
          s.arm[TMK_TW] = 1;
          s.dl[TMK_TW] = now + IDLE_ACK_TICKS;
        end
        case (kind)
          TXK_SYN: begin
            s.ctl[CTL_SYN] = 0;
            if (s.st == ST_SYN_SENT) begin
              s.again = 1;
              nsw_v = 1;
              nsw_seq = s.iss + 1;
              s.nxt = s.iss + 1;
              s.arm[TMK_RTO] = 1;
              s.dl[TMK_RTO] = now + 32'(s.rto);
            end
          end
          TXK_ACK: begin
            s.ctl[CTL_PROBE] = 0;
            s.ctl[CTL_KEEP] = 0;
            s.las = ack;
            if (ack == s.rnxt) ack_settle(s);
          end
          TXK_DATA: begin
            rel_v = 1;
            rel_len = b[TXE_REL+:16];
            if (fin_state(s.st)) begin
              // granted before the CLOSE, ended after it
              s.c_tx++;
              s.las = ack;
              if (seq_gt(seq + 32'(len), s.nxt)) s.nxt = seq + 32'(len);
              if (ack == s.rnxt) ack_settle(s);
            end
            if (sending_state(s.st)) begin
              s.c_tx++;
              s.las = ack;
              if (seq_gt(seq + 32'(len), s.nxt)) s.nxt = seq + 32'(len);
              if (ack == s.rnxt) ack_settle(s);
              if (!s.arm[TMK_RTO]) begin
                s.arm[TMK_RTO] = 1;
                s.dl[TMK_RTO] = now + 32'(s.rto);
              end
            end
          end
          TXK_DATA_ABORT: begin
            rel_v = 1;
            rel_len = b[TXE_REL+:16];
          end
          TXK_RTX: begin
            f.rtx_out = 1;
            f.rtx_end = seq + 32'(len);
            s.c_rtx++;
            if (synced_state(s.st) && s.nxt != s.una) begin
              s.arm[TMK_RTO] = 1;
              s.dl[TMK_RTO] = now + 32'(s.rto);
            end
            // a resend carries the ACK number of its first beat
            if (synced_state(s.st)) begin
              s.las = ack;
              if (ack == s.rnxt) ack_settle(s);
            end
          end
          // An RST that answered an older segment leaves the answer to the newest one pending.
          // Before synchronization wl2 holds the pending answer's sequence number.
          TXK_RST: begin
            if (ack == s.rnxt && (!s.rst_answer || seq == s.wl2)) begin
              s.ctl[CTL_RST] = 0;
              s.rst_answer = 0;
              if (s.st == ST_SYN_SENT) begin
                nsw_v = 1;
                nsw_seq = s.nxt;
              end
            end
          end
          TXK_FIN: begin
            s.ctl[CTL_FIN] = 0;
            if (fin_state(s.st)) begin
              logic [38:0] ivl = 39'(rto_in) << s.fin_tries;
              if (ivl > 39'(cfg_rto_max)) ivl = 39'(cfg_rto_max);
              s.nxt = seq + 1;
              s.las = ack;
              s.again = 1;
              s.fin_tries = sat4(s.fin_tries);
              s.arm[TMK_TW] = 1;
              s.dl[TMK_TW] = now + ivl[31:0];
              if (ack == s.rnxt) ack_settle(s);
              nsw_v = 1;
              nsw_seq = seq + 1;
            end
          end
          default: ;
        endcase
      end

      EVS_TIMER: begin
        logic [4:0] fire = 0;
        bit fin_expiry;
        for (int k = 0; k < 5; k++) begin
          fire[k] = b[TME_KIND+k] && s.arm[k] && !seq_lt(now, s.dl[k]);
        end
        // A lifecycle resend of a lone FIN counts towards RTO_LIMIT like an RTO
        fin_expiry = fire[TMK_TW] && fin_state(s.st) && s.again && (s.nxt - s.una == 1);
        if (fin_expiry && cfg_rto_limit != 0 && s.backoff >= cfg_rto_limit) f.giveup = 1;
        if (fire[TMK_RTO]) begin
          if (s.st == ST_SYN_SENT) begin
            if (s.backoff >= cfg_syn_retries) begin
              s.ctl = 0;
              go_closed(s);
              hev = HEV_OPEN_FAILED;
              rbu_op = RBU_RELEASE;
            end else s.ctl[CTL_SYN] = 1;
            s.rto = rto_doubled(s.rto);
            s.backoff = sat4(s.backoff);
            s.arm[TMK_RTO] = 0;
          end else if (synced_state(s.st) && s.nxt != s.una && cfg_rto_limit != 0 &&
                       s.backoff >= cfg_rto_limit) begin
            // Too many expiries in a row
            f.giveup = 1;
            s.arm[TMK_RTO] = 0;
          end else if (synced_state(s.st) && s.nxt != s.una) begin
            if (fin_state(s.st) && s.again && (s.nxt - s.una == 1)) s.ctl[CTL_FIN] = 1;
            f.rto = 1;
            if (s.backoff == 0) s.ssth = loss_ssthresh(s);
            s.cwnd = 32'(s.mss);
            s.ba = 0;
            s.dupacks = 0;
            s.in_rec = 0;
            s.recover = s.nxt;
            s.rto = rto_doubled(s.rto);
            s.backoff = sat4(s.backoff);
            s.arm[TMK_RTO] = 1;
            s.dl[TMK_RTO] = now + 32'(s.rto);
          end else s.arm[TMK_RTO] = 0;
        end
        if (fire[TMK_DACK]) begin
          if (synced_state(s.st)) s.ack_now = 1;
          s.arm[TMK_DACK] = 0;
        end
        if (fire[TMK_PERSIST]) begin
          if (sending_state(s.st)) begin
            logic [38:0] ivl;
            s.ctl[CTL_PROBE] = 1;
            s.probes = sat4(s.probes);
            ivl = 39'(rto_in) << s.probes;
            if (ivl > 39'(cfg_rto_max)) ivl = 39'(cfg_rto_max);
            s.arm[TMK_PERSIST] = 1;
            s.dl[TMK_PERSIST] = now + ivl[31:0];
          end else s.arm[TMK_PERSIST] = 0;
        end
        if (fire[TMK_KEEP]) begin
          if (sending_state(s.st) && keep_on) begin
            s.ctl[CTL_KEEP] = 1;
            s.keep_sent = sat4(s.keep_sent);
            s.arm[TMK_KEEP] = 1;
            s.dl[TMK_KEEP] = now + cfg_keep_ticks;
          end else s.arm[TMK_KEEP] = 0;
        end
        if (fire[TMK_TW]) begin
          s.arm[TMK_TW] = 0;
          if (fin_expiry && !f.giveup && !fire[TMK_RTO]) s.backoff = sat4(s.backoff);
          if (fin_state(s.st) && s.again && (s.nxt - s.una == 1)) s.ctl[CTL_FIN] = 1;
          if (idle_state(s.st) && s.ts_ok) s.ack_now = 1;
        end

        // Ends of a session: keepalive limit, TIME_WAIT over
        if (fire[TMK_KEEP] && sending_state(s.st) && keep_on &&
            (unpack_rec(rin).keep_sent >= ((cfg_keep_probes == 0) ? 4'd1 : cfg_keep_probes))) begin
          s.ctl = 5'd1 << CTL_RST;
          s.keep_sent = unpack_rec(rin).keep_sent;
          go_closed(s);
          hev = HEV_RESET;
          rbu_op = RBU_RELEASE;
        end
        if (fire[TMK_TW] && s.st == ST_TIME_WAIT) begin
          s.ctl = 0;
          go_closed(s);
          hev = HEV_CLOSED;
          rbu_op = RBU_RELEASE;
        end
        if (f.giveup) begin
          s.ctl = 5'd1 << CTL_RST;
          go_closed(s);
          hev = HEV_RESET;
          hev_status = CPL_OK;
          rbu_op = RBU_RELEASE;
        end
      end

      EVS_RX: begin
        logic [31:0] seq = b[RXE_SEQ+:32];
        logic [31:0] ack = b[RXE_ACK+:32];
        logic [15:0] wnd = b[RXE_WND+:16];
        logic [7:0] fl = b[RXE_FLAGS+:8];
        logic [15:0] plen = b[RXE_PLEN+:16];
        bit pay_ok = b[RXE_PAY_OK];
        bit ts_v = b[RXE_TS_V];
        logic [31:0] tsval = b[RXE_TSVAL+:32];
        logic [31:0] tsecr = b[RXE_TSECR+:32];
        bit f_fin = fl[TCPF_FIN], f_syn = fl[TCPF_SYN], f_rst = fl[TCPF_RST], f_ack = fl[TCPF_ACK];
        rxv_valid = 1;
        s.c_rx++;
        if (s.st == ST_SYN_SENT) begin
          // RFC 9293 3.10.7.3
          bit ack_ok = f_ack && (ack == s.iss + 1);
          if (f_rst && ack_ok) begin
            s.ctl = 0;
            go_closed(s);
            hev = HEV_RESET;
            rbu_op = RBU_RELEASE;
          end else if (f_syn && ack_ok && !f_rst) begin
            bit ws = s.cfg_opt[RCFG_WS] && b[RXE_WS_V];
            bit ts = s.cfg_opt[RCFG_TS] && ts_v;
            logic [15:0] peer_mss = b[RXE_MSS_V] ? b[RXE_MSS+:16] : 16'd536;
            logic [15:0] base;
            logic [31:0] iw;
            s.ws_ok = ws;
            s.ts_ok = ts;
            s.sack_ok = s.cfg_opt[RCFG_SACK] && b[RXE_SACKP];
            s.sscale = ws ? ((b[RXE_WS+:4] > 14) ? 4'd14 : b[RXE_WS+:4]) : 4'd0;
            s.rscale = ws ? s.cfg_ws : 4'd0;
            base = (peer_mss < s.cfg_mss) ? peer_mss : s.cfg_mss;
            if (base < 88) base = 88;
            s.mss = base - (ts ? 16'd12 : 16'd0);
            s.irs = seq;
            s.rnxt = seq + 1;
            s.las = seq + 1;
            s.una = ack;
            s.swnd = 32'(wnd);
            s.wl1 = seq;
            s.wl2 = ack;
            s.rst_answer = 0;
            if (ts) s.tsrec = tsval;
            s.dack_segs = 0;
            s.ack_now = 1;
            s.ack_more = 0;
            s.ctl = 0;
            s.again = 0;
            s.st = ST_ESTABLISHED;
            // RFC 5681 section 3.1, one segment after a resent SYN
            if (s.backoff != 0) iw = 32'(s.mss);
            else if (s.mss > 2190) iw = 2 * 32'(s.mss);
            else if (s.mss > 1095) iw = 3 * 32'(s.mss);
            else iw = 4 * 32'(s.mss);
            s.cwnd = iw;
            s.ssth = SSTHRESH_INIT;
            s.ba = 0;
            s.dupacks = 0;
            s.in_rec = 0;
            s.recover = s.iss;
            s.arm[TMK_RTO] = 0;
            s.backoff = 0;
            if (ts) rtt_sample(s, now, tsecr);
            else s.rto = cfg_rto_init;
            if (keep_on) begin
              s.arm[TMK_KEEP] = 1;
              s.dl[TMK_KEEP] = now + cfg_keep_ticks;
            end
            hev = HEV_ESTABLISHED;
            f.clr = 1;
          end else begin
            s.c_drop++;
            // RFC 9293 3.10.7.3: an unacceptable ACK gets <SEQ=SEG.ACK><CTL=RST>
            if (!f_rst && f_ack && !ack_ok) begin
              s.ctl[CTL_RST] = 1;
              s.rnxt = seq + 32'(plen) + 32'(f_syn) + 32'(f_fin);
              nsw_v = 1;
              nsw_seq = ack;
              s.rst_answer = 1;
              s.wl2 = ack;
            end
          end
        end else if (!synced_state(s.st)) begin
          s.c_drop++;
          // RFC 9293 3.10.7.1
          if (!f_rst) begin
            s.ctl[CTL_RST] = 1;
            s.rnxt = seq + 32'(plen) + 32'(f_syn) + 32'(f_fin);
            nsw_v = 1;
            nsw_seq = f_ack ? ack : 32'd0;
            s.rst_answer = 1;
            s.wl2 = nsw_seq;
          end
        end else begin : synced_rx
          logic [31:0] field = cfg_rcv_wnd >> s.rscale;
          logic [31:0] rwnd;
          logic [31:0] seglen = 32'(plen) + 32'(f_syn) + 32'(f_fin);
          bit acceptable;
          logic [3:0] st_in = s.st;
          bit fin_acked = 0, fin_taken = 0;
          // Each segment that asks for an ACK is owed one of its own, until rcv_nxt moves
          bit want = 0;
          logic [31:0] rnxt_in = s.rnxt;
          if (field > 65535) field = 65535;
          rwnd = field << s.rscale;
          // A repeat of the peer's FIN restarts TIME_WAIT
          if (!f_rst && f_fin && s.st == ST_TIME_WAIT && (seq + 32'(plen) + 1 == s.rnxt)) begin
            s.arm[TMK_TW] = 1;
            s.dl[TMK_TW] = now + cfg_tw_ticks;
          end
          // Segment acceptability table of RFC 9293 3.10.7.4
          if (seglen == 0) begin
            if (rwnd == 0) acceptable = (seq == s.rnxt);
            else acceptable = (seq - s.rnxt) < rwnd;
          end else begin
            if (rwnd == 0) acceptable = 0;
            else acceptable = ((seq - s.rnxt) < rwnd) || ((seq + seglen - 1 - s.rnxt) < rwnd);
          end

          if (f_rst) begin
            // RFC 5961 3.2
            if (seq == s.rnxt) begin
              s.ctl = 0;
              go_closed(s);
              hev = HEV_RESET;
              rbu_op = RBU_RELEASE;
            end else begin
              if ((seq - s.rnxt) < rwnd) want = 1;
              s.c_drop++;
            end
          end else if (s.ts_ok && !ts_v) begin
            s.c_drop++;
          end else if (!acceptable || (s.ts_ok && seq_lt(tsval, s.tsrec))) begin
            want = 1;
            s.c_drop++;
          end else begin : accepted
            logic [31:0] flight = s.nxt - s.una;
            logic [31:0] acked = ack - s.una;
            bit adv, dup, wupd;
            s.keep_sent = 0;
            if (keep_on) begin
              s.arm[TMK_KEEP] = 1;
              s.dl[TMK_KEEP] = now + cfg_keep_ticks;
            end
            if (f_syn) begin
              // RFC 5961 4.2
              want = 1;
              s.c_drop++;
            end else begin
              if (s.ts_ok && seq_le(seq, s.las)) s.tsrec = tsval;
              if (!f_ack) s.c_drop++;
              else if (seq_gt(ack, s.nxt)) begin
                want = 1;
                s.c_drop++;
              end else begin : ack_ok
                logic [31:0] rcv_in = s.rnxt;
                fin_acked = fin_state(st_in) && s.again && (ack == s.nxt);
                adv = (acked != 0) && (acked <= flight);
                dup = (acked == 0) && (plen == 0) && !f_fin && ((32'(wnd) << s.sscale) == s.swnd) &&
                    (flight != 0);
                wupd = (adv || acked == 0) &&
                    (seq_gt(seq, s.wl1) || (seq == s.wl1 && seq_ge(ack, s.wl2)));
                f.sb_ack = (acked <= flight);
                f.adv = adv;
                f.ack = ack;
                if (adv) begin
                  s.una = ack;
                  rbu_op = RBU_ACK;
                  rbu_seq = ack;
                  s.dupacks = 0;
                  if (s.in_rec) begin
                    // RFC 6582 full and partial acknowledgments
                    if (seq_ge(ack, s.recover)) begin
                      s.in_rec = 0;
                      s.cwnd = s.ssth;
                      s.ba = 0;
                    end else if (!s.sack_ok) begin
                      s.cwnd = ((s.cwnd > acked) ? s.cwnd - acked : 0) +
                          ((acked >= 32'(s.mss)) ? 32'(s.mss) : 0);
                      res.rtq = !hold1;
                      res.rtq_seq = ack;
                      res.rtq_fin = ack + 1;
                      f.partial = 1;
                    end
                  end else begin
                    logic [31:0] cw = s.cwnd;
                    if (seq_gt(ack, s.recover)) s.recover = ack;
                    if (cw < s.ssth) begin
                      s.cwnd = cw + umin32(acked, 32'(s.mss));
                      s.ba = 0;
                    end else begin
                      s.ba = s.ba + acked;
                      if (s.ba >= cw) begin
                        s.cwnd = cw + 32'(s.mss);
                        s.ba = s.ba - cw;
                      end
                    end
                  end
                  s.backoff = 0;
                  if (s.ts_ok && ts_v) rtt_sample(s, now, tsecr);
                  else if (!s.ts_ok) s.rto = cfg_rto_init;
                  if (ack == s.nxt) s.arm[TMK_RTO] = 0;
                  else begin
                    s.arm[TMK_RTO] = 1;
                    s.dl[TMK_RTO] = now + 32'(s.rto);
                  end
                end
                if (dup) begin
                  logic [3:0] prior = s.dupacks;
                  s.c_dup++;
                  s.dupacks = sat4(s.dupacks);
                  if (!s.in_rec && prior == 2 && seq_ge(s.una, s.recover)) begin
                    s.in_rec = 1;
                    s.ssth = loss_ssthresh(s);
                    // RFC 6675 keeps cwnd at ssthresh, RFC 6582 inflates it
                    s.cwnd = s.sack_ok ? s.ssth : s.ssth + 3 * 32'(s.mss);
                    s.recover = s.nxt;
                    // With SACK the request runs up to the first stored range,
                    // at most one SMSS
                    res.rtq = !hold1;
                    res.rtq_seq = s.una;
                    res.rtq_fin = s.una + 1;
                    if (s.sack_ok) begin
                      logic [31:0] hole0 = (s0.sack_n != 0 && (s0.nxt - s0.una) < FLIGHT_LIMIT) ?
                          s0.sl[0] - s0.una : s0.nxt - s0.una;
                      f.fr_len = (hole0 != 0 && hole0 < 32'(s0.mss)) ? hole0 : 32'(s0.mss);
                      f.fr_req = !hold1;
                      res.rtq_fin = s.una + f.fr_len;
                    end
                    f.fr = 1;
                  end else if (s.in_rec && !s.sack_ok) s.cwnd = s.cwnd + 32'(s.mss);
                end
                if (wupd) begin
                  s.swnd = 32'(wnd) << s.sscale;
                  s.wl1 = seq;
                  s.wl2 = ack;
                end

                // Data and FIN, in order only
                if (plen != 0 || f_fin) begin
                  if (seq_gt(seq, rcv_in)) begin
                    want = 1;
                    if (plen != 0) s.c_drop++;
                  end else if (!data_state(st_in)) begin
                    // Nothing is taken after the peer's FIN
                    if (plen != 0) begin
                      want = 1;
                      s.c_drop++;
                    end
                  end else begin
                    logic [31:0] skip = rcv_in - seq;
                    logic [15:0] rest = plen - skip[15:0];
                    logic [15:0] take = (32'(rest) > rwnd) ? rwnd[15:0] : rest;
                    logic [15:0] got = pay_ok ? take : 16'd0;
                    bit ack_pending_in = s.ack_now;
                    // rx deliver's late-FIN limit leaves the FIN for the peer to resend
                    fin_taken = f_fin && !fin_hold && (rest == 0 || (pay_ok && 32'(rest) <= rwnd));
                    if (got != 0) begin
                      rxv_del = 1;
                      rxv_trim = skip[15:0];
                      rxv_len = got;
                      s.rnxt = s.rnxt + 32'(got);
                      s.dack_segs = (s.dack_segs == 3) ? 2'd3 : s.dack_segs + 2'd1;
                      if (s.dack_segs >= 2) want = 1;
                      else if (!fin_taken && !ack_pending_in && !s.arm[TMK_DACK]) begin
                        s.arm[TMK_DACK] = 1;
                        s.dl[TMK_DACK] = now + 32'(cfg_dack_ticks);
                      end
                    end else if (plen != 0) s.c_drop++;
                    if (fin_taken) begin
                      s.rnxt = s.rnxt + 1;
                      if (!s.fin_rcvd) rxv_fin = 1;
                      s.fin_rcvd = 1;
                      want = 1;
                    end
                  end
                end

                // Closing states (RFC 9293 3.10.7.4, eighth step and the ACK of our FIN)
                case (st_in)
                  ST_ESTABLISHED: if (fin_taken) s.st = ST_CLOSE_WAIT;
                  ST_FIN_WAIT_1:
                  if (fin_taken && fin_acked) s.st = ST_TIME_WAIT;
                  else if (fin_taken) s.st = ST_CLOSING;
                  else if (fin_acked) s.st = ST_FIN_WAIT_2;
                  ST_FIN_WAIT_2: if (fin_taken) s.st = ST_TIME_WAIT;
                  ST_CLOSING: if (fin_acked) s.st = ST_TIME_WAIT;
                  ST_LAST_ACK: if (fin_acked) s.st = ST_CLOSED;
                  default: ;
                endcase
                if (fin_acked) s.arm[TMK_TW] = 0;
                if (s.st == ST_FIN_WAIT_2 && st_in != ST_FIN_WAIT_2 && s.ts_ok) begin
                  s.arm[TMK_TW] = 1;
                  s.dl[TMK_TW] = s.last_send + IDLE_ACK_TICKS;
                end
                if (s.st == ST_TIME_WAIT && st_in != ST_TIME_WAIT) begin
                  s.arm[TMK_TW] = 1;
                  s.dl[TMK_TW] = now + cfg_tw_ticks;
                end
                if (s.st == ST_CLOSED) begin
                  s.ctl = 0;
                  go_closed(s);
                  hev = HEV_CLOSED;
                  rbu_op = RBU_RELEASE;
                end
              end
            end
          end
          if (s.st != ST_CLOSED) begin
            if (s.rnxt != rnxt_in) s.ack_more = 0;
            else if (want && s.ack_now && s.ack_more != 4'hF) s.ack_more = s.ack_more + 1;
            if (want) s.ack_now = 1;
          end
        end
      end

      default: res.wr = 0;
    endcase

    // Rules that hold after every record write
    if (res.wr) begin
      bit need = sending_state(s.st) && s.una == s.nxt && s.swnd < 32'(s.mss);
      if (!need) begin
        s.arm[TMK_PERSIST] = 0;
        s.probes = 0;
      end else if (!s.arm[TMK_PERSIST]) begin
        s.arm[TMK_PERSIST] = 1;
        s.dl[TMK_PERSIST] = now + 32'(rto_in);
      end
      if (!keep_on) s.arm[TMK_KEEP] = 0;
      if (s.st == ST_CLOSED) s.arm = 0;
      loss_recovery(s, s0, b, f, 1'b1, hold3, pipe_on, pipe, req_bytes, res.rtq3, entry);
      res.rec = pack_rec(s, rin);
    end else begin
      res.rec = rin;
      s = unpack_rec(rin);
      loss_recovery(s, s0, b, f, 1'b0, hold3, pipe_on, pipe, req_bytes, res.rtq3, entry);
    end
    res.cnt[CNT_LR_FAST] = f.fr || f.partial || (res.rtq3.n != 0 && !f.rto);
    res.cnt[CNT_LR_RTO] = f.rto || f.giveup;
    res.cnt[CNT_LR_EPISODE] = f.fr || entry;
    res.cnt[CNT_LR_RTX] = f.rtx_out;

    // Mirrors and side effects
    begin
      bit est = sending_state(s.st);
      logic [31:0] flight = s.nxt - s.una;
      longint w = longint'(s.swnd) - longint'(flight);
      longint c = longint'(s.cwnd) - (pipe_on ? longint'(pipe) + req_bytes : longint'(flight));
      longint m = (c < w) ? c : w;
      logic [16:0] credit;
      logic [31:0] field = cfg_rcv_wnd >> s.rscale;
      if (field > 65535) field = 65535;
      if (!est || m < 0) credit = 0;
      else if (m > 131071) credit = 17'h1FFFF;
      else credit = 17'(m);
      res.fx = '0;
      res.fx[FX_MIR_EST] = est;
      res.fx[FX_MIR_CLOSED] = (s.st == ST_CLOSED);
      res.fx[FX_MIR_CREDIT+:CREDIT_W] = credit;
      res.fx[FX_MIR_ACK_NOW] = s.ack_now;
      res.fx[FX_MIR_CTL+:CTL_W] = s.ctl;
      res.fx[FX_MIR_MSS+:16] = s.mss;
      res.fx[FX_MIR_CWND_LIM] = est && (c < w);
      res.fx[FX_HS_WR] = res.wr;
      res.fx[FX_HS+HS_RCV_NXT+:32] = s.rnxt;
      res.fx[FX_HS+HS_WIN+:16] = field[15:0];
      res.fx[FX_HS+HS_TSECR+:32] = s.tsrec;
      res.fx[FX_HS+HS_TS_OK] = s.ts_ok;
      res.fx[FX_HS+HS_SACK_OK] = s.sack_ok;
      res.fx[FX_HS+HS_AGAIN] = s.again;
      res.fx[FX_HS+HS_WSCALE+:4] = s.cfg_ws;
      res.fx[FX_TMW_WR] = res.wr;
      res.fx[FX_TMW+:TMW_W] = res.rec[REC_TMW+:TMW_W];
      res.fx[FX_RBU_OP+:RBU_W] = rbu_op;
      res.fx[FX_RBU_SEQ+:32] = rbu_seq;
      res.fx[FX_RXV_VALID] = rxv_valid;
      res.fx[FX_RXV_DELIVER] = rxv_del;
      res.fx[FX_RXV_TRIM+:16] = rxv_trim;
      res.fx[FX_RXV_LEN+:16] = rxv_len;
      res.fx[FX_RXV_TAG+:RX_TAG_W] = b[RXE_TAG+:RX_TAG_W];
      res.fx[FX_RXV_FIN] = rxv_fin;
      res.fx[FX_HEV_TYPE+:HEV_W] = hev;
      res.fx[FX_HEV_STATUS+:STATUS_W] = hev_status;
      res.fx[FX_HEV_TAG+:16] = hev_tag;
      res.fx[FX_REL_VALID] = rel_v;
      res.fx[FX_REL_LEN+:16] = rel_len;
      res.fx[FX_NSW_VALID] = nsw_v;
      res.fx[FX_NSW_SEQ+:32] = nsw_seq;
      res.fx[FX_RS_VALID] = rs_v;
      res.fx[FX_RS_OK] = rs_ok;
    end
    return res;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  localparam int RING = 8;
  bit exp_valid[RING];
  logic [SID_W-1:0] exp_session[RING];
  result_t exp_res[RING];
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int rtq_seen = 0;
  int two_ranges = 0;
  string test_name = "reset";

  // Field names for readable mismatches
  typedef struct {
    string name;
    int off;
    int w;
  } field_t;
  field_t rec_fields[$];
  field_t fx_fields[$];

  initial begin
    rec_fields = '{'{"STATE", REC_STATE, 4}, '{"TS_OK", REC_TS_OK, 1}, '{"SACK_OK", REC_SACK_OK, 1},
        '{"WS_OK", REC_WS_OK, 1}, '{"IN_RECOVERY", REC_IN_RECOVERY, 1}, '{"FIN_RCVD", REC_FIN_RCVD, 1},
        '{"RTT_OK", REC_RTT_OK, 1}, '{"ACK_NOW", REC_ACK_NOW, 1}, '{"CTL", REC_CTL, 5},
        '{"ISS", REC_ISS, 32}, '{"IRS", REC_IRS, 32}, '{"SND_UNA", REC_SND_UNA, 32},
        '{"SND_NXT", REC_SND_NXT, 32}, '{"SND_WND", REC_SND_WND, 32}, '{"SND_WL1", REC_SND_WL1, 32},
        '{"SND_WL2", REC_SND_WL2, 32}, '{"SND_SCALE", REC_SND_SCALE, 4},
        '{"RCV_SCALE", REC_RCV_SCALE, 4}, '{"RCV_NXT", REC_RCV_NXT, 32}, '{"RCV_ADV", REC_RCV_ADV, 32},
        '{"LAST_ACK_SENT", REC_LAST_ACK_SENT, 32}, '{"TS_RECENT", REC_TS_RECENT, 32},
        '{"MSS", REC_MSS, 16}, '{"CFG_MSS", REC_CFG_MSS, 16}, '{"CFG_WSCALE", REC_CFG_WSCALE, 4},
        '{"CFG_OPT", REC_CFG_OPT, 3}, '{"CWND", REC_CWND, 32}, '{"SSTHRESH", REC_SSTHRESH, 32},
        '{"BYTES_ACKED", REC_BYTES_ACKED, 32}, '{"DUPACKS", REC_DUPACKS, 4},
        '{"RECOVER", REC_RECOVER, 32}, '{"SACK_N", REC_SACK_N, 3}, '{"SACK", REC_SACK, 256},
        '{"HIGH_RXT", REC_HIGH_RXT, 32}, '{"PIPE", REC_PIPE, 32}, '{"SRTT", REC_SRTT, 24},
        '{"RTTVAR", REC_RTTVAR, 24}, '{"RTO", REC_RTO, 24}, '{"BACKOFF", REC_BACKOFF, 4},
        '{"TMW_ARM", REC_TMW + TMW_ARM, 5}, '{"TMW_RTO", REC_TMW + TMW_RTO, 32},
        '{"TMW_DACK", REC_TMW + TMW_DACK, 32}, '{"TMW_PERSIST", REC_TMW + TMW_PERSIST, 32},
        '{"TMW_KEEP", REC_TMW + TMW_KEEP, 32}, '{"TMW_TW", REC_TMW + TMW_TW, 32},
        '{"DACK_SEGS", REC_DACK_SEGS, 2}, '{"LAST_SEND", REC_LAST_SEND, 32},
        '{"PROBES", REC_PROBES, 4}, '{"CMD_TAG", REC_CMD_TAG, 16}, '{"CNT_TX_SEG", REC_CNT_TX_SEG, 32},
        '{"CNT_RX_SEG", REC_CNT_RX_SEG, 32}, '{"CNT_RTX", REC_CNT_RTX, 32},
        '{"CNT_DROP", REC_CNT_DROP, 32}, '{"CNT_DUPACK", REC_CNT_DUPACK, 32}};
    fx_fields = '{'{"MIR_EST", FX_MIR_EST, 1}, '{"MIR_CLOSED", FX_MIR_CLOSED, 1},
        '{"MIR_CREDIT", FX_MIR_CREDIT, CREDIT_W}, '{"MIR_ACK_NOW", FX_MIR_ACK_NOW, 1},
        '{"MIR_CTL", FX_MIR_CTL, CTL_W}, '{"MIR_MSS", FX_MIR_MSS, 16},
        '{"MIR_CWND_LIM", FX_MIR_CWND_LIM, 1}, '{"HS_WR", FX_HS_WR, 1}, '{"HS", FX_HS, HS_W},
        '{"TMW_WR", FX_TMW_WR, 1}, '{"TMW", FX_TMW, TMW_W}, '{"RBU_OP", FX_RBU_OP, RBU_W},
        '{"RBU_SEQ", FX_RBU_SEQ, 32}, '{"RXV_VALID", FX_RXV_VALID, 1},
        '{"RXV_DELIVER", FX_RXV_DELIVER, 1}, '{"RXV_TRIM", FX_RXV_TRIM, 16},
        '{"RXV_LEN", FX_RXV_LEN, 16}, '{"RXV_TAG", FX_RXV_TAG, RX_TAG_W},
        '{"HEV_TYPE", FX_HEV_TYPE, HEV_W},
        '{"HEV_STATUS", FX_HEV_STATUS, STATUS_W}, '{"HEV_TAG", FX_HEV_TAG, 16},
        '{"REL_VALID", FX_REL_VALID, 1}, '{"REL_LEN", FX_REL_LEN, 16},
        '{"NSW_VALID", FX_NSW_VALID, 1}, '{"NSW_SEQ", FX_NSW_SEQ, 32}, '{"RS_VALID", FX_RS_VALID, 1},
        '{"RS_OK", FX_RS_OK, 1}};
  end

  function automatic logic [255:0] slice_of(logic [REC_W-1:0] v, int off, int w);
    logic [255:0] x = '0;
    for (int i = 0; i < w; i++) x[i] = v[off+i];
    return x;
  endfunction
  function automatic logic [255:0] fslice_of(logic [FX_W-1:0] v, int off, int w);
    logic [255:0] x = '0;
    for (int i = 0; i < w; i++) x[i] = v[off+i];
    return x;
  endfunction

  task automatic report_diff(int slot);
    int shown = 0;
    foreach (rec_fields[i]) begin
      logic [255:0] a = slice_of(out_rec, rec_fields[i].off, rec_fields[i].w);
      logic [255:0] e = slice_of(exp_res[slot].rec, rec_fields[i].off, rec_fields[i].w);
      if (a != e && shown < 8) begin
        $display("  rec %s: got %0h expected %0h", rec_fields[i].name, a, e);
        shown++;
      end
    end
    foreach (fx_fields[i]) begin
      logic [255:0] a = fslice_of(out_fx, fx_fields[i].off, fx_fields[i].w);
      logic [255:0] e = fslice_of(exp_res[slot].fx, fx_fields[i].off, fx_fields[i].w);
      if (a != e && shown < 12) begin
        $display("  fx %s: got %0h expected %0h", fx_fields[i].name, a, e);
        shown++;
      end
    end
  endtask

  // Compare every result with the model's, and the retransmission requests. A
  // request from E1 leaves one cycle after its event and one from E3 three cycles
  // after. When they meet, the E1 request goes first and the other waits its turn.
  typedef struct {
    logic [SID_W-1:0] session;
    logic [31:0]      seq;
    logic [31:0]      fin;
  } rtq_t;
  rtq_t rtq_expect[$];
  rtq_t rtq_log[$];

  always @(negedge clk) begin
    if (!rst) begin
      int slot;
      int rslot;
      rtq_t want;
      slot = (cycle + RING - 3) % RING;
      rslot = (cycle + RING - 1) % RING;
      if (out_valid !== exp_valid[slot]) begin
        errors++;
        $display("ERROR %s cycle %0d: out_valid %b expected %b", test_name, cycle, out_valid,
                 exp_valid[slot]);
      end else if (exp_valid[slot]) begin
        checked++;
        if (out_session !== exp_session[slot] || out_wr !== exp_res[slot].wr ||
            out_rec !== exp_res[slot].rec || out_fx !== exp_res[slot].fx ||
            cnt_lr !== exp_res[slot].cnt) begin
          errors++;
          if (errors < 20) begin
            $display("ERROR %s cycle %0d: result differs from the model (wr %b/%b, counts %b/%b)",
                     test_name, cycle, out_wr, exp_res[slot].wr, cnt_lr, exp_res[slot].cnt);
            report_diff(slot);
          end
        end
      end else if (cnt_lr !== '0) begin
        errors++;
        $display("ERROR %s cycle %0d: counter pulse without a result", test_name, cycle);
      end
      if (exp_valid[rslot] && exp_res[rslot].rtq)
        rtq_expect.push_back('{exp_session[rslot], exp_res[rslot].rtq_seq, exp_res[rslot].rtq_fin});
      if (exp_valid[slot]) begin
        for (int i = 0; i < exp_res[slot].rtq3.n; i++)
          rtq_expect.push_back('{exp_session[slot], exp_res[slot].rtq3.seq[i], exp_res[slot].rtq3.fin[i]});
      end
      if (rtq_valid !== (rtq_expect.size() != 0)) begin
        errors++;
        if (errors < 20)
          $display("ERROR %s cycle %0d: rtq_valid %b expected %b", test_name, cycle, rtq_valid,
                   rtq_expect.size() != 0);
        rtq_expect = {};
      end else if (rtq_valid) begin
        rtq_seen++;
        want = rtq_expect.pop_front();
        rtq_log.push_back('{rtq_session, rtq_seq, rtq_end});
        if (rtq_seq !== want.seq || rtq_end !== want.fin || rtq_session !== want.session) begin
          errors++;
          if (errors < 20)
            $display("ERROR %s cycle %0d: rtq %0d/%h-%h expected %0d/%h-%h", test_name, cycle,
                     rtq_session, rtq_seq, rtq_end, want.session, want.seq, want.fin);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst) cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL sess_exec: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Paths the random events must reach
  typedef enum int {
    H_RTQ,
    H_DELIVER,
    H_TRIM,
    H_ESTABLISH,
    H_ADVANCE,
    H_DUPACK,
    H_RESET,
    H_CLOSE_WAIT,
    H_RTT_SAMPLE,
    H_CWND_LIMIT,
    H_CREDIT_SAT,
    H_PROBE,
    H_KEEP,
    H_DACK_ARM,
    H_CONFIG,
    H_OPEN,
    H_SACK_MERGE,
    H_SACK_ENTRY,
    H_NEXTSEG,
    H_GIVEUP,
    H_PIPE,
    H_NUM
  } hit_t;
  int hits[H_NUM];
  string hit_names[H_NUM] = '{"rtq", "deliver", "trim", "establish", "advance", "dupack", "reset",
      "close_wait", "rtt_sample", "cwnd_limit", "credit_sat", "probe", "keep", "dack_arm", "config",
      "open", "sack_merge", "sack_entry", "nextseg", "giveup", "pipe"};

  function automatic void tally(result_t r, rec_t rin);
    if (r.rtq) hits[H_RTQ]++;
    if (r.fx[FX_RXV_DELIVER]) hits[H_DELIVER]++;
    if (r.fx[FX_RXV_TRIM+:16] != 0) hits[H_TRIM]++;
    if (r.fx[FX_HEV_TYPE+:4] == HEV_ESTABLISHED) hits[H_ESTABLISH]++;
    if (r.fx[FX_RBU_OP+:2] == RBU_ACK) hits[H_ADVANCE]++;
    if (r.rec[REC_CNT_DUPACK+:32] != rin[REC_CNT_DUPACK+:32]) hits[H_DUPACK]++;
    if (r.fx[FX_HEV_TYPE+:4] == HEV_RESET) hits[H_RESET]++;
    if (r.rec[REC_STATE+:4] == ST_CLOSE_WAIT && rin[REC_STATE+:4] == ST_ESTABLISHED) hits[H_CLOSE_WAIT]++;
    if (r.rec[REC_SRTT+:24] != rin[REC_SRTT+:24]) hits[H_RTT_SAMPLE]++;
    if (r.fx[FX_MIR_CWND_LIM]) hits[H_CWND_LIMIT]++;
    if (r.fx[FX_MIR_CREDIT+:17] == 17'h1FFFF) hits[H_CREDIT_SAT]++;
    if (r.rec[REC_CTL+CTL_PROBE] && !rin[REC_CTL+CTL_PROBE]) hits[H_PROBE]++;
    if (r.rec[REC_CTL+CTL_KEEP] && !rin[REC_CTL+CTL_KEEP]) hits[H_KEEP]++;
    if (r.rec[REC_TMW+TMW_ARM+TMK_DACK] && !rin[REC_TMW+TMW_ARM+TMK_DACK]) hits[H_DACK_ARM]++;
    if (r.fx[FX_RS_OK] && r.wr) hits[H_CONFIG]++;
    if (r.fx[FX_NSW_VALID]) hits[H_OPEN]++;
    if (r.wr && r.rec[REC_SACK_N+:3] < rin[REC_SACK_N+:3] && r.rec[REC_SACK_N+:3] != 0) hits[H_SACK_MERGE]++;
    if (r.cnt[CNT_LR_EPISODE] && r.rtq3.n != 0) hits[H_SACK_ENTRY]++;
    if (r.rtq3.n != 0 && !r.cnt[CNT_LR_EPISODE]) hits[H_NEXTSEG]++;
    if (r.rtq3.n == 2) two_ranges++;
    if (r.cnt[CNT_LR_RTO] && r.fx[FX_HEV_TYPE+:4] == HEV_RESET) hits[H_GIVEUP]++;
    if (r.wr && r.rec[REC_PIPE+:32] != 0) hits[H_PIPE]++;
  endfunction

  // The model runs in this one process, so that its code is generated once and
  // not again at every place that drives an event.
  int          model_slot;
  ev_t         model_ev;
  rec_t        model_rec;
  logic [31:0] model_now;
  bit          model_busy = 0;

  // The execute stages' request queue, modelled per cycle: requests arriving in
  // each cycle (E1 one cycle after its event, E3 three), one leaving a cycle, and
  // the hold that a nearly full queue or rtq_afull raises
  int q_in[int];
  int q_count[int];
  int q_known = 0;
  bit afull_at[int];
  localparam int EXQ_HOLD = RTQ_EXQ_DEPTH - 2 * RTQ_PUSH_MAX + 2;

  function automatic int queue_at(int c);
    if (c <= 0) return 0;
    if (q_known == 0) q_count[0] = 0;
    while (q_known < c) begin
      int n = q_count[q_known] + (q_in.exists(q_known) ? q_in[q_known] : 0) - 1;
      q_known++;
      q_count[q_known] = (n < 0) ? 0 : n;
    end
    return q_count[c];
  endfunction

  function automatic bit hold_at(int c);
    return (afull_at.exists(c) && afull_at[c]) || queue_at(c) > EXQ_HOLD;
  endfunction

  int model_cycle;
  int queue_holds = 0;

  always begin
    bit hold1;
    bit hold3;
    wait (model_busy);
    hold1 = hold_at(model_cycle);
    exp_res[model_slot] = model(model_ev, model_rec, model_now, hold1, 1'b0);
    if (exp_res[model_slot].rtq) q_in[model_cycle+1] = (q_in.exists(model_cycle + 1) ? q_in[model_cycle+1] : 0) + 1;
    hold3 = hold_at(model_cycle + 2);
    if (queue_at(model_cycle) > EXQ_HOLD || queue_at(model_cycle + 2) > EXQ_HOLD) queue_holds++;
    exp_res[model_slot] = model(model_ev, model_rec, model_now, hold1, hold3);
    if (exp_res[model_slot].rtq3.n != 0)
      q_in[model_cycle+3] = (q_in.exists(model_cycle + 3) ? q_in[model_cycle+3] : 0) + exp_res[model_slot].rtq3.n;
    tally(exp_res[model_slot], model_rec);
    model_busy = 0;
  end

  // Drive one event (or none) for the current cycle, at the negative edge
  task automatic drive(bit valid, logic [SID_W-1:0] session, ev_t ev, rec_t rec);
    int slot = cycle % RING;
    in_valid = valid;
    in_session = session;
    in_event = ev;
    in_rec = rec;
    rtq_afull = afull_at.exists(cycle) && afull_at[cycle];
    exp_valid[slot] = valid;
    exp_session[slot] = session;
    if (valid) begin
      model_slot = slot;
      model_ev   = ev;
      model_rec  = rec;
      model_now  = ts_now;
      model_cycle = cycle;
      model_busy = 1;
      wait (!model_busy);
    end else begin
      exp_res[slot].rtq = 0;
      exp_res[slot].rtq3.n = 0;
    end
    @(negedge clk);
  endtask

  task automatic idle(int n);
    repeat (n) drive(0, '0, '0, '0);
  endtask

  // One event on a chained session: returns the written record
  task automatic step(ev_t ev, inout rec_t rec, output fx_t fx);
    drive(1, 5, ev, rec);
    idle(2);
    fx = out_fx;
    if (out_wr) rec = out_rec;
    idle(1);
  endtask

  // ---------------------------------------------------------------------------
  // Event builders
  // ---------------------------------------------------------------------------

  function automatic ev_t ev_reg(logic [1:0] op, logic [15:0] mss, bit ts, bit sack, bit wsen);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_REG;
    e[EV_REG_OP+:ROP_W] = op;
    e[EV_REG_CFG+SCFG_MSS+:16] = mss;
    e[EV_REG_CFG+SCFG_OPT_TS] = ts;
    e[EV_REG_CFG+SCFG_OPT_SACK] = sack;
    e[EV_REG_CFG+SCFG_OPT_WS] = wsen;
    return e;
  endfunction

  function automatic ev_t ev_host(logic [2:0] op, logic [15:0] tag, logic [31:0] iss);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_HOST;
    e[EV_BODY+HCE_OP+:HOP_W] = op;
    e[EV_BODY+HCE_TAG+:16] = tag;
    e[EV_BODY+HCE_ISS+:32] = iss;
    return e;
  endfunction

  function automatic ev_t ev_tx(logic [2:0] kind, logic [31:0] seq, logic [15:0] len,
                                logic [15:0] rel, logic [31:0] ack);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_TX;
    e[EV_BODY+TXE_KIND+:TXK_W] = kind;
    e[EV_BODY+TXE_SEQ+:32] = seq;
    e[EV_BODY+TXE_LEN+:16] = len;
    e[EV_BODY+TXE_REL+:16] = rel;
    e[EV_BODY+TXE_ACK+:32] = ack;
    return e;
  endfunction

  function automatic ev_t ev_timer(logic [4:0] mask);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_TIMER;
    e[EV_BODY+TME_KIND+:TMK_W] = mask;
    return e;
  endfunction

  function automatic ev_t ev_rx(logic [31:0] seq, logic [31:0] ack, logic [15:0] wnd,
                                logic [7:0] flags, logic [15:0] plen, bit ts_v,
                                logic [31:0] tsval, logic [31:0] tsecr);
    ev_t e = '0;
    e[EV_SRC+:EVS_W] = EVS_RX;
    e[EV_BODY+RXE_SEQ+:32] = seq;
    e[EV_BODY+RXE_ACK+:32] = ack;
    e[EV_BODY+RXE_WND+:16] = wnd;
    e[EV_BODY+RXE_FLAGS+:8] = flags;
    e[EV_BODY+RXE_PLEN+:16] = plen;
    e[EV_BODY+RXE_PAY_OK] = 1'b1;
    e[EV_BODY+RXE_TS_V] = ts_v;
    e[EV_BODY+RXE_TSVAL+:32] = tsval;
    e[EV_BODY+RXE_TSECR+:32] = tsecr;
    return e;
  endfunction

  localparam logic [7:0] F_ACK = 8'h10;
  localparam logic [7:0] F_SYNACK = 8'h12;
  localparam logic [7:0] F_RST = 8'h04;
  localparam logic [7:0] F_FINACK = 8'h11;

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  int case_errors;
  int results_failed = 0;

  task automatic expect_eq(string what, logic [63:0] got, logic [63:0] want);
    if (got !== want) begin
      errors++;
      $display("ERROR %s: %s is %0h, expected %0h", test_name, what, got, want);
    end
  endtask

  task automatic begin_case(string name);
    test_name = name;
    case_errors = errors;
  endtask

  task automatic end_case();
    idle(4);
    if (errors == case_errors) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d mismatches", test_name, errors - case_errors);
      results_failed++;
    end
  endtask

  // Brings a fresh session to ESTABLISHED and returns its record
  task automatic open_session(inout rec_t rec, input logic [31:0] iss, input logic [31:0] irs,
                              input logic [3:0] peer_ws, input bit ts, input logic [31:0] peer_ts);
    fx_t fx;
    ev_t e;
    rec = '0;
    step(ev_reg(ROP_CONFIG, 16'd1460, ts, 1'b1, 1'b1), rec, fx);
    step(ev_host(HOP_OPEN, 16'h00A5, iss), rec, fx);
    step(ev_tx(TXK_SYN, iss, 16'd0, 16'd0, 32'd0), rec, fx);
    e = ev_rx(irs, iss + 1, 16'd65535, F_SYNACK, 16'd0, ts, peer_ts, ts_now - 32'd5);
    e[EV_BODY+RXE_MSS_V] = 1'b1;
    e[EV_BODY+RXE_MSS+:16] = 16'd1460;
    e[EV_BODY+RXE_WS_V] = 1'b1;
    e[EV_BODY+RXE_WS+:4] = peer_ws;
    e[EV_BODY+RXE_SACKP] = 1'b1;
    step(e, rec, fx);
    step(ev_tx(TXK_ACK, iss + 1, 16'd0, 16'd0, irs + 1), rec, fx);
  endtask

  task automatic run_directed();
    rec_t rec;
    fx_t fx;
    ev_t e;
    logic [31:0] iss, irs, una, rnxt;

    // Handshake, host data and its ACK
    begin_case("sess_exec_handshake");
    ts_now = 32'd5000;
    rec = '0;
    step(ev_reg(ROP_CONFIG, 16'd1460, 1'b1, 1'b1, 1'b1), rec, fx);
    expect_eq("config answer", {fx[FX_RS_VALID], fx[FX_RS_OK]}, 2'b11);
    step(ev_host(HOP_OPEN, 16'h0042, 32'hABCD_0000), rec, fx);
    expect_eq("state after open", rec[REC_STATE+:4], ST_SYN_SENT);
    expect_eq("SYN request", fx[FX_MIR_CTL+CTL_SYN], 1);
    expect_eq("next sequence write", {fx[FX_NSW_VALID], fx[FX_NSW_SEQ+:32]}, {1'b1, 32'hABCD_0000});
    expect_eq("open completion", {fx[FX_HEV_TYPE+:4], fx[FX_HEV_STATUS+:4], fx[FX_HEV_TAG+:16]},
              {HEV_COMPLETION, CPL_OK, 16'h0042});
    step(ev_tx(TXK_SYN, 32'hABCD_0000, 16'd0, 16'd0, 32'd0), rec, fx);
    expect_eq("snd_nxt after SYN", rec[REC_SND_NXT+:32], 32'hABCD_0001);
    expect_eq("RTO armed", rec[REC_TMW+TMW_ARM+TMK_RTO], 1);
    expect_eq("RTO deadline", rec[REC_TMW+TMW_RTO+:32], 32'd5000 + 32'd1000);
    ts_now = 32'd5020;
    e = ev_rx(32'h1000_0000, 32'hABCD_0001, 16'd1000, F_SYNACK, 16'd0, 1'b1, 32'h7777, 32'd5000);
    e[EV_BODY+RXE_MSS_V] = 1'b1;
    e[EV_BODY+RXE_MSS+:16] = 16'd1400;
    e[EV_BODY+RXE_WS_V] = 1'b1;
    e[EV_BODY+RXE_WS+:4] = 4'd9;
    e[EV_BODY+RXE_SACKP] = 1'b1;
    step(e, rec, fx);
    expect_eq("state", rec[REC_STATE+:4], ST_ESTABLISHED);
    expect_eq("established event", fx[FX_HEV_TYPE+:4], HEV_ESTABLISHED);
    expect_eq("rcv_nxt", rec[REC_RCV_NXT+:32], 32'h1000_0001);
    expect_eq("effective MSS", fx[FX_MIR_MSS+:16], 16'd1388);
    expect_eq("initial cwnd", rec[REC_CWND+:32], 32'd4164);
    expect_eq("send window (SYN not scaled)", rec[REC_SND_WND+:32], 32'd1000);
    expect_eq("scales", {rec[REC_SND_SCALE+:4], rec[REC_RCV_SCALE+:4]}, {4'd9, 4'd7});
    expect_eq("ACK now", fx[FX_MIR_ACK_NOW], 1);
    expect_eq("credit", fx[FX_MIR_CREDIT+:17], 17'd1000);
    expect_eq("window field", fx[FX_HS+HS_WIN+:16], 16'd2048);
    expect_eq("TS.Recent", fx[FX_HS+HS_TSECR+:32], 32'h7777);
    expect_eq("first RTT sample SRTT", rec[REC_SRTT+:24], 24'd20);
    expect_eq("RTO from first sample (clamped to min)", rec[REC_RTO+:24], 24'd200);
    expect_eq("RTO disarmed", rec[REC_TMW+TMW_ARM+TMK_RTO], 0);
    step(ev_tx(TXK_ACK, 32'hABCD_0001, 16'd0, 16'd0, 32'h1000_0001), rec, fx);
    expect_eq("ACK now cleared", fx[FX_MIR_ACK_NOW], 0);
    // Window opens, host data goes out and is acknowledged
    e = ev_rx(32'h1000_0001, 32'hABCD_0001, 16'd100, F_ACK, 16'd0, 1'b1, 32'h7778, 32'd5010);
    step(e, rec, fx);
    expect_eq("scaled window", rec[REC_SND_WND+:32], 32'd100 << 9);
    expect_eq("credit limited by cwnd", {fx[FX_MIR_CWND_LIM], fx[FX_MIR_CREDIT+:17]},
              {1'b1, 17'd4164});
    step(ev_tx(TXK_DATA, 32'hABCD_0001, 16'd500, 16'd500, 32'h1000_0001), rec, fx);
    expect_eq("snd_nxt after data", rec[REC_SND_NXT+:32], 32'hABCD_0001 + 500);
    expect_eq("reservation release", {fx[FX_REL_VALID], fx[FX_REL_LEN+:16]}, {1'b1, 16'd500});
    expect_eq("credit after data", fx[FX_MIR_CREDIT+:17], 17'd3664);
    ts_now = 32'd5050;
    e = ev_rx(32'h1000_0001, 32'hABCD_0001 + 500, 16'd100, F_ACK, 16'd0, 1'b1, 32'h7779, 32'd5030);
    step(e, rec, fx);
    expect_eq("snd_una", rec[REC_SND_UNA+:32], 32'hABCD_0001 + 500);
    expect_eq("buffer ACK", {fx[FX_RBU_OP+:2], fx[FX_RBU_SEQ+:32]}, {RBU_ACK, 32'hABCD_0001 + 500});
    expect_eq("slow start cwnd", rec[REC_CWND+:32], 32'd4664);
    end_case();

    // In-order segment, overlap trim, out-of-order
    begin_case("sess_exec_data");
    ts_now = 32'd100;
    open_session(rec, 32'd1000, 32'd50000, 4'd2, 1'b1, 32'd900);
    rnxt = rec[REC_RCV_NXT+:32];
    step(ev_rx(rnxt, 32'd1001, 16'd4000, F_ACK, 16'd300, 1'b1, 32'd901, 32'd90), rec, fx);
    expect_eq("in-order verdict", {fx[FX_RXV_VALID], fx[FX_RXV_DELIVER], fx[FX_RXV_TRIM+:16],
              fx[FX_RXV_LEN+:16]}, {2'b11, 16'd0, 16'd300});
    expect_eq("rcv_nxt", rec[REC_RCV_NXT+:32], rnxt + 300);
    expect_eq("delayed ACK armed", rec[REC_TMW+TMW_ARM+TMK_DACK], 1);
    step(ev_rx(rnxt + 200, 32'd1001, 16'd4000, F_ACK, 16'd300, 1'b1, 32'd902, 32'd90), rec, fx);
    expect_eq("overlap verdict", {fx[FX_RXV_DELIVER], fx[FX_RXV_TRIM+:16], fx[FX_RXV_LEN+:16]},
              {1'b1, 16'd100, 16'd200});
    expect_eq("second segment asks for an ACK", fx[FX_MIR_ACK_NOW], 1);
    step(ev_tx(TXK_ACK, 32'd1001, 16'd0, 16'd0, rnxt + 500), rec, fx);
    step(ev_rx(rnxt + 1500, 32'd1001, 16'd4000, F_ACK, 16'd100, 1'b1, 32'd903, 32'd90), rec, fx);
    expect_eq("out-of-order verdict", {fx[FX_RXV_VALID], fx[FX_RXV_DELIVER], fx[FX_RXV_LEN+:16]},
              {2'b10, 16'd0});
    expect_eq("out-of-order ACK now", fx[FX_MIR_ACK_NOW], 1);
    expect_eq("rcv_nxt unchanged", rec[REC_RCV_NXT+:32], rnxt + 500);
    end_case();

    // PAWS with the timestamp clock wrapped
    begin_case("sess_exec_paws_wrap");
    ts_now = 32'hFFFF_FFF0;
    open_session(rec, 32'd7, 32'd9, 4'd0, 1'b1, 32'hFFFF_FF00);
    rnxt = rec[REC_RCV_NXT+:32];
    // TSval wrapped past zero is newer than TS.Recent
    step(ev_rx(rnxt, 32'd8, 16'd4000, F_ACK, 16'd10, 1'b1, 32'h0000_0010, 32'hFFFF_FFE0), rec, fx);
    expect_eq("wrapped TSval accepted", fx[FX_RXV_DELIVER], 1);
    expect_eq("TS.Recent after wrap", rec[REC_TS_RECENT+:32], 32'h0000_0010);
    step(ev_tx(TXK_ACK, 32'd8, 16'd0, 16'd0, rnxt + 10), rec, fx);
    // TSval from before the wrap is now old
    step(ev_rx(rnxt + 10, 32'd8, 16'd4000, F_ACK, 16'd10, 1'b1, 32'hFFFF_FFF8, 32'hFFFF_FFE0), rec,
         fx);
    expect_eq("PAWS drop", fx[FX_RXV_DELIVER], 0);
    expect_eq("PAWS ACK now", fx[FX_MIR_ACK_NOW], 1);
    expect_eq("rcv_nxt held", rec[REC_RCV_NXT+:32], rnxt + 10);
    end_case();

    // Three duplicate ACKs and NewReno recovery
    begin_case("sess_exec_dupack");
    ts_now = 32'd1000;
    open_session(rec, 32'd100, 32'd200, 4'd0, 1'b0, 32'd0);
    // NewReno applies to a session without SACK
    rec[REC_SACK_OK] = 1'b0;
    rec[REC_CWND+:32] = 32'd20000;
    step(ev_tx(TXK_DATA, 32'd101, 16'd1000, 16'd1000, 32'd201), rec, fx);
    step(ev_tx(TXK_DATA, 32'd1101, 16'd1000, 16'd1000, 32'd201), rec, fx);
    step(ev_tx(TXK_DATA, 32'd2101, 16'd1000, 16'd1000, 32'd201), rec, fx);
    step(ev_tx(TXK_DATA, 32'd3101, 16'd1000, 16'd1000, 32'd201), rec, fx);
    step(ev_tx(TXK_DATA, 32'd4101, 16'd1000, 16'd1000, 32'd201), rec, fx);
    rtq_seen = 0;
    for (int k = 0; k < 3; k++) begin
      step(ev_rx(32'd201, 32'd101, 16'd65535, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    end
    expect_eq("one retransmission request", rtq_seen, 1);
    expect_eq("in recovery", rec[REC_IN_RECOVERY], 1);
    expect_eq("ssthresh (2 MSS floor)", rec[REC_SSTHRESH+:32], 32'd2920);
    expect_eq("cwnd", rec[REC_CWND+:32], 32'd2920 + 3 * 1460);
    expect_eq("recover", rec[REC_RECOVER+:32], 32'd5101);
    // Partial ACK asks for the next hole
    rtq_seen = 0;
    step(ev_rx(32'd201, 32'd2101, 16'd65535, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("partial ACK request", rtq_seen, 1);
    expect_eq("still in recovery", rec[REC_IN_RECOVERY], 1);
    // Full ACK ends it
    step(ev_rx(32'd201, 32'd5101, 16'd65535, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("recovery over", rec[REC_IN_RECOVERY], 0);
    expect_eq("cwnd = ssthresh", rec[REC_CWND+:32], 32'd2920);
    end_case();

    // Sequence wrap at 2^32 with window scale 14
    begin_case("sess_exec_wrap_ws14");
    ts_now = 32'd300;
    open_session(rec, 32'hFFFF_FF00, 32'hFFFF_FFF0, 4'd14, 1'b0, 32'd0);
    expect_eq("scale capped", rec[REC_SND_SCALE+:4], 4'd14);
    rnxt = rec[REC_RCV_NXT+:32];
    step(ev_rx(rnxt, 32'hFFFF_FF01, 16'd2, F_ACK, 16'd100, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("data across the wrap", {fx[FX_RXV_DELIVER], fx[FX_RXV_LEN+:16]}, {1'b1, 16'd100});
    expect_eq("rcv_nxt wrapped", rec[REC_RCV_NXT+:32], 32'h0000_0055);
    expect_eq("window 2 << 14", rec[REC_SND_WND+:32], 32'd32768);
    step(ev_tx(TXK_DATA, 32'hFFFF_FF01, 16'd1000, 16'd1000, rec[REC_RCV_NXT+:32]), rec, fx);
    expect_eq("snd_nxt wrapped", rec[REC_SND_NXT+:32], 32'h0000_02E9);
    step(ev_rx(rec[REC_RCV_NXT+:32], 32'hFFFF_FF01 + 1000, 16'd2, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0),
         rec, fx);
    expect_eq("snd_una wrapped", rec[REC_SND_UNA+:32], 32'h0000_02E9);
    expect_eq("RTO disarmed when all acked", rec[REC_TMW+TMW_ARM+TMK_RTO], 0);
    end_case();

    // RST rules of RFC 5961 and host abort
    begin_case("sess_exec_rst");
    ts_now = 32'd50;
    open_session(rec, 32'd10, 32'd20, 4'd0, 1'b0, 32'd0);
    rnxt = rec[REC_RCV_NXT+:32];
    step(ev_rx(rnxt + 5, 32'd0, 16'd0, F_RST, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("in-window RST: challenge ACK", {rec[REC_STATE+:4], fx[FX_MIR_ACK_NOW]},
              {ST_ESTABLISHED, 1'b1});
    step(ev_rx(rnxt, 32'd0, 16'd0, F_RST, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("exact RST closes", rec[REC_STATE+:4], ST_CLOSED);
    expect_eq("reset event", fx[FX_HEV_TYPE+:4], HEV_RESET);
    expect_eq("buffer release", fx[FX_RBU_OP+:2], RBU_RELEASE);
    open_session(rec, 32'd10, 32'd20, 4'd0, 1'b0, 32'd0);
    step(ev_host(HOP_ABORT, 16'd9, 32'd0), rec, fx);
    expect_eq("abort closes and asks for RST", {rec[REC_STATE+:4], fx[FX_MIR_CTL+CTL_RST]},
              {ST_CLOSED, 1'b1});
    end_case();

    // Peer FIN while rx deliver holds its limit of late FINs: the data is taken, the FIN is
    // not, and the peer's resend of the FIN is taken once the hold is down
    begin_case("sess_exec_fin_hold");
    ts_now = 32'd70;
    open_session(rec, 32'd3000, 32'd4000, 4'd0, 1'b0, 32'd0);
    rnxt = rec[REC_RCV_NXT+:32];
    fin_hold = 1'b1;
    step(ev_rx(rnxt, 32'd3001, 16'd4000, F_FINACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("held FIN: state, rcv_nxt", {rec[REC_STATE+:4], rec[REC_RCV_NXT+:32]},
              {ST_ESTABLISHED, rnxt});
    expect_eq("held FIN: no peer-closed verdict", {fx[FX_RXV_VALID], fx[FX_RXV_FIN]}, 2'b10);
    step(ev_rx(rnxt, 32'd3001, 16'd4000, F_FINACK, 16'd20, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("held FIN with data: data taken",
              {fx[FX_RXV_DELIVER], fx[FX_RXV_LEN+:16], fx[FX_RXV_FIN]}, {1'b1, 16'd20, 1'b0});
    expect_eq("held FIN with data: state, rcv_nxt", {rec[REC_STATE+:4], rec[REC_RCV_NXT+:32]},
              {ST_ESTABLISHED, rnxt + 20});
    fin_hold = 1'b0;
    step(ev_rx(rnxt + 20, 32'd3001, 16'd4000, F_FINACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("resent FIN taken", {rec[REC_STATE+:4], rec[REC_RCV_NXT+:32], fx[FX_RXV_FIN]},
              {ST_CLOSE_WAIT, rnxt + 21, 1'b1});
    expect_eq("resent FIN acknowledged", fx[FX_MIR_ACK_NOW], 1);
    end_case();

    // Of two segments to a CLOSED session the last one is answered: an RST that left with the
    // first one's numbers keeps the answer pending, and the RST with the last one's numbers clears it
    begin_case("sess_exec_closed_rst_last");
    rec = '0;
    step(ev_reg(ROP_CONFIG, 16'd1460, 1'b0, 1'b0, 1'b0), rec, fx);
    step(ev_rx(32'h1111_0000, 32'h2222_0000, 16'd100, F_ACK, 16'd40, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("first answer", {fx[FX_MIR_CTL+CTL_RST], fx[FX_NSW_VALID], fx[FX_NSW_SEQ+:32],
              rec[REC_RCV_NXT+:32]}, {2'b11, 32'h2222_0000, 32'h1111_0028});
    step(ev_rx(32'h3333_0000, 32'h4444_0000, 16'd100, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("last answer", {fx[FX_MIR_CTL+CTL_RST], fx[FX_NSW_VALID], fx[FX_NSW_SEQ+:32],
              rec[REC_RCV_NXT+:32]}, {2'b11, 32'h4444_0000, 32'h3333_0000});
    step(ev_tx(TXK_RST, 32'h2222_0000, 16'd0, 16'd0, 32'h1111_0028), rec, fx);
    expect_eq("RST of the first segment leaves the answer pending",
              {rec[REC_CTL+CTL_RST], fx[FX_MIR_CTL+CTL_RST]}, 2'b11);
    step(ev_tx(TXK_RST, 32'h4444_0000, 16'd0, 16'd0, 32'h3333_0000), rec, fx);
    expect_eq("RST of the last segment clears it", {rec[REC_CTL+CTL_RST], fx[FX_MIR_CTL+CTL_RST]},
              2'b00);
    // The same in SYN_SENT, where the RST's outcome gives the SYN its sequence back
    rec = '0;
    step(ev_reg(ROP_CONFIG, 16'd1460, 1'b0, 1'b0, 1'b0), rec, fx);
    step(ev_host(HOP_OPEN, 16'd7, 32'h5000_0000), rec, fx);
    step(ev_tx(TXK_SYN, 32'h5000_0000, 16'd0, 16'd0, 32'd0), rec, fx);
    step(ev_rx(32'h6000_0000, 32'h7000_0000, 16'd100, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    step(ev_rx(32'h6100_0000, 32'h7100_0000, 16'd100, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("last answer in SYN_SENT", {fx[FX_NSW_VALID], fx[FX_NSW_SEQ+:32], rec[REC_RCV_NXT+:32]},
              {1'b1, 32'h7100_0000, 32'h6100_0000});
    step(ev_tx(TXK_RST, 32'h7000_0000, 16'd0, 16'd0, 32'h6000_0000), rec, fx);
    expect_eq("older RST in SYN_SENT: answer pending, sequence kept",
              {rec[REC_CTL+CTL_RST], fx[FX_NSW_VALID]}, 2'b10);
    step(ev_tx(TXK_RST, 32'h7100_0000, 16'd0, 16'd0, 32'h6100_0000), rec, fx);
    expect_eq("last RST in SYN_SENT: cleared, SYN sequence back",
              {rec[REC_CTL+CTL_RST], fx[FX_NSW_VALID], fx[FX_NSW_SEQ+:32]}, {2'b01, 32'h5000_0001});
    end_case();

    // Two segments with the same SEG.SEQ and different SEG.ACK leave rcv_nxt as it was, so
    // only its sequence number tells the first segment's RST from the answer to the second
    begin_case("sess_exec_closed_rst_same_seq");
    rec = '0;
    step(ev_reg(ROP_CONFIG, 16'd1460, 1'b0, 1'b0, 1'b0), rec, fx);
    step(ev_rx(32'h1111_0000, 32'h2222_0000, 16'd100, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    step(ev_rx(32'h1111_0000, 32'h2233_0000, 16'd100, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    expect_eq("last answer", {fx[FX_MIR_CTL+CTL_RST], fx[FX_NSW_VALID], fx[FX_NSW_SEQ+:32],
              rec[REC_RCV_NXT+:32]}, {2'b11, 32'h2233_0000, 32'h1111_0000});
    step(ev_tx(TXK_RST, 32'h2222_0000, 16'd0, 16'd0, 32'h1111_0000), rec, fx);
    expect_eq("RST of the first segment leaves the answer pending",
              {rec[REC_CTL+CTL_RST], fx[FX_MIR_CTL+CTL_RST]}, 2'b11);
    step(ev_tx(TXK_RST, 32'h2233_0000, 16'd0, 16'd0, 32'h1111_0000), rec, fx);
    expect_eq("RST of the last segment clears it", {rec[REC_CTL+CTL_RST], fx[FX_MIR_CTL+CTL_RST]},
              2'b00);
    // The same in SYN_SENT, where only the last RST gives the SYN its sequence back
    rec = '0;
    step(ev_reg(ROP_CONFIG, 16'd1460, 1'b0, 1'b0, 1'b0), rec, fx);
    step(ev_host(HOP_OPEN, 16'd7, 32'h5000_0000), rec, fx);
    step(ev_tx(TXK_SYN, 32'h5000_0000, 16'd0, 16'd0, 32'd0), rec, fx);
    step(ev_rx(32'h6000_0000, 32'h7000_0000, 16'd100, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    step(ev_rx(32'h6000_0000, 32'h7100_0000, 16'd100, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0), rec, fx);
    step(ev_tx(TXK_RST, 32'h7000_0000, 16'd0, 16'd0, 32'h6000_0000), rec, fx);
    expect_eq("older RST in SYN_SENT: answer pending, sequence kept",
              {rec[REC_CTL+CTL_RST], fx[FX_NSW_VALID]}, 2'b10);
    step(ev_tx(TXK_RST, 32'h7100_0000, 16'd0, 16'd0, 32'h6000_0000), rec, fx);
    expect_eq("last RST in SYN_SENT: cleared, SYN sequence back",
              {rec[REC_CTL+CTL_RST], fx[FX_NSW_VALID], fx[FX_NSW_SEQ+:32]}, {2'b01, 32'h5000_0001});
    // A release RST is cleared by its own outcome whatever sequence number it took
    open_session(rec, 32'd10, 32'd20, 4'd0, 1'b0, 32'd0);
    rnxt = rec[REC_RCV_NXT+:32];
    step(ev_host(HOP_ABORT, 16'd9, 32'd0), rec, fx);
    step(ev_tx(TXK_RST, 32'd911, 16'd0, 16'd0, rnxt), rec, fx);
    expect_eq("abort RST cleared by its outcome", {rec[REC_CTL+CTL_RST], fx[FX_MIR_CTL+CTL_RST]},
              2'b00);
    end_case();

    // RTO expiry with data outstanding
    begin_case("sess_exec_rto");
    ts_now = 32'd10;
    open_session(rec, 32'd10, 32'd20, 4'd0, 1'b0, 32'd0);
    step(ev_tx(TXK_DATA, 32'd11, 16'd1000, 16'd1000, rec[REC_RCV_NXT+:32]), rec, fx);
    ts_now = 32'd5000;
    rtq_seen = 0;
    rtq_log = {};
    step(ev_timer(5'b00001), rec, fx);
    idle(2);
    expect_eq("RTO request", rtq_seen, 1);
    expect_eq("RTO resends the flight up to one SMSS", {rtq_log[0].seq, rtq_log[0].fin}, {32'd11, 32'd1011});
    expect_eq("cwnd one MSS", rec[REC_CWND+:32], 32'd1460);
    expect_eq("RTO doubled", rec[REC_RTO+:24], 24'd2000);
    expect_eq("RTO rearmed", {rec[REC_TMW+TMW_ARM+TMK_RTO], rec[REC_TMW+TMW_RTO+:32]},
              {1'b1, 32'd7000});
    // A stale hint does nothing
    rtq_seen = 0;
    step(ev_timer(5'b00001), rec, fx);
    idle(2);
    expect_eq("stale hint ignored", rtq_seen, 0);
    end_case();

    // RCV_WSCALE is taken at the OPEN, and the SYN-ACK applies what the SYN offered
    begin_case("sess_exec_wscale_at_open");
    cfg_rcv_wnd = 32'd1 << 20;
    for (int peer = 0; peer < 2; peer++) begin
      ts_now = 32'd100;
      rec = '0;
      cfg_rcv_wscale = 4'd0;
      step(ev_reg(ROP_CONFIG, 16'd1460, 1'b0, 1'b1, 1'b1), rec, fx);
      cfg_rcv_wscale = 4'd9;
      step(ev_host(HOP_OPEN, 16'h0051, 32'h0300_0000), rec, fx);
      expect_eq("scale kept at the open", rec[REC_CFG_WSCALE+:4], 4'd9);
      expect_eq("scale offered by the SYN", fx[FX_HS+HS_WSCALE+:4], 4'd9);
      step(ev_tx(TXK_SYN, 32'h0300_0000, 16'd0, 16'd0, 32'd0), rec, fx);
      cfg_rcv_wscale = 4'd2;
      e = ev_rx(32'h0400_0000, 32'h0300_0001, 16'd1000, F_SYNACK, 16'd0, 1'b0, 32'd0, 32'd0);
      e[EV_BODY+RXE_WS_V] = (peer == 1);
      e[EV_BODY+RXE_WS+:4] = 4'd5;
      e[EV_BODY+RXE_SACKP] = 1'b1;
      step(e, rec, fx);
      expect_eq("state", rec[REC_STATE+:4], ST_ESTABLISHED);
      if (peer == 1) begin
        expect_eq("receive scale is the one offered", rec[REC_RCV_SCALE+:4], 4'd9);
        expect_eq("window field", fx[FX_HS+HS_WIN+:16], 16'd2048);
      end else begin
        expect_eq("no scaling without the peer's option", rec[REC_RCV_SCALE+:4], 4'd0);
        expect_eq("window field saturated", fx[FX_HS+HS_WIN+:16], 16'hFFFF);
      end
    end
    cfg_rcv_wscale = 4'd7;
    cfg_rcv_wnd = 32'd262144;
    end_case();

    // Initial window of RFC 5681 section 3.1 at the SMSS bounds, and one segment
    // when the SYN was resent
    begin_case("sess_exec_initial_window");
    begin
      // SESS_MSS, timestamps, SYN resends, expected cwnd
      int cases[][4] = '{'{1250, 1, 0, 3714}, '{1460, 1, 0, 4344}, '{1460, 0, 0, 4380},
                         '{1095, 0, 0, 4380}, '{1096, 0, 0, 3288}, '{1107, 1, 0, 4380},
                         '{2190, 0, 0, 6570}, '{2191, 0, 0, 4382}, '{9000, 1, 0, 17976},
                         '{536, 0, 0, 2144}, '{1460, 1, 1, 1448}, '{1250, 0, 2, 1250},
                         '{1000, 0, 1, 1000}};
      foreach (cases[i]) begin
        logic [31:0] iss = 32'h0500_0000 + 32'(i) * 32'h10000;
        ts_now = 32'd100;
        rec = '0;
        step(ev_reg(ROP_CONFIG, 16'(cases[i][0]), cases[i][1][0], 1'b1, 1'b1), rec, fx);
        step(ev_host(HOP_OPEN, 16'h0060, iss), rec, fx);
        step(ev_tx(TXK_SYN, iss, 16'd0, 16'd0, 32'd0), rec, fx);
        for (int r = 0; r < cases[i][2]; r++) begin
          ts_now = ts_now + 32'd20000;
          step(ev_timer(5'b00001), rec, fx);
          step(ev_tx(TXK_SYN, iss, 16'd0, 16'd0, 32'd0), rec, fx);
        end
        e = ev_rx(32'h0600_0000, iss + 1, 16'd65535, F_SYNACK, 16'd0, cases[i][1][0], 32'h10,
                  ts_now - 32'd1);
        e[EV_BODY+RXE_MSS_V] = 1'b1;
        e[EV_BODY+RXE_MSS+:16] = 16'(cases[i][0]);
        step(e, rec, fx);
        expect_eq($sformatf("state, SESS_MSS %0d", cases[i][0]), rec[REC_STATE+:4], ST_ESTABLISHED);
        expect_eq($sformatf("initial cwnd, SESS_MSS %0d timestamps %0d resends %0d", cases[i][0],
                            cases[i][1], cases[i][2]), rec[REC_CWND+:32], 32'(cases[i][3]));
      end
    end
    end_case();
  endtask

  // ACK without data carrying up to four SACK blocks, offsets from base
  function automatic ev_t ev_sack(logic [31:0] rnxt, logic [31:0] ack, logic [31:0] base,
                                  int nb, int l0, int r0, int l1 = 0, int r1 = 0,
                                  int l2 = 0, int r2 = 0, int l3 = 0, int r3 = 0);
    ev_t e = ev_rx(rnxt, ack, 16'd65535, F_ACK, 16'd0, 1'b0, 32'd0, 32'd0);
    int l[4] = '{l0, l1, l2, l3};
    int r[4] = '{r0, r1, r2, r3};
    e[EV_BODY+RXE_SACK_N+:3] = 3'(nb);
    for (int k = 0; k < 4; k++) begin
      e[EV_BODY+RXE_SACK+64*k+:32] = base + 32'(l[k]);
      e[EV_BODY+RXE_SACK+64*k+32+:32] = base + 32'(r[k]);
    end
    return e;
  endfunction

  // Scoreboard as offsets from base, for compact checks
  function automatic logic [63:0] sb_range(rec_t rec, int k, logic [31:0] base);
    return {rec[REC_SACK+64*k+:32] - base, rec[REC_SACK+64*k+32+:32] - base};
  endfunction

  // An established session with count segments of len bytes in flight
  task automatic sack_session(inout rec_t rec, input bit sack, input int count, input int len,
                              output logic [31:0] una, output logic [31:0] rnxt);
    fx_t fx;
    open_session(rec, 32'd5000, 32'd9000, 4'd0, 1'b0, 32'd0);
    rec[REC_SACK_OK] = sack;
    rec[REC_CWND+:32] = 32'd200000;
    una = rec[REC_SND_UNA+:32];
    rnxt = rec[REC_RCV_NXT+:32];
    for (int k = 0; k < count; k++) begin
      step(ev_tx(TXK_DATA, una + 32'(k * len), 16'(len), 16'(len), rnxt), rec, fx);
    end
  endtask

  task automatic run_loss_directed();
    rec_t rec;
    fx_t fx;
    logic [31:0] una, rnxt;
    localparam int SEG = 1448;

    // Validation, merge, D-SACK, trim and the fifth range
    begin_case("sess_exec_sack_scoreboard");
    ts_now = 32'd100;
    sack_session(rec, 1'b1, 10, 1000, una, rnxt);
    step(ev_sack(rnxt, una, una, 1, 2000, 3000), rec, fx);
    expect_eq("one range", rec[REC_SACK_N+:3], 3'd1);
    expect_eq("range 0", sb_range(rec, 0, una), {32'd2000, 32'd3000});
    step(ev_sack(rnxt, una, una, 1, 3000, 4000), rec, fx);
    expect_eq("adjacent block merged", sb_range(rec, 0, una), {32'd2000, 32'd4000});
    expect_eq("still one range", rec[REC_SACK_N+:3], 3'd1);
    // D-SACK below the ACK, then a D-SACK inside the second block
    step(ev_sack(rnxt, una, una, 2, -500, 0, 5000, 6000), rec, fx);
    expect_eq("D-SACK below snd_una ignored", rec[REC_SACK_N+:3], 3'd2);
    expect_eq("second block taken", sb_range(rec, 1, una), {32'd5000, 32'd6000});
    step(ev_sack(rnxt, una, una, 2, 7000, 7200, 6900, 7500), rec, fx);
    expect_eq("D-SACK inside the second block ignored", sb_range(rec, 2, una), {32'd6900, 32'd7500});
    // Blocks that are not above snd_una, beyond snd_nxt, or empty
    step(ev_sack(rnxt, una, una, 3, 0, 100, 9500, 10500, 8200, 8200), rec, fx);
    expect_eq("invalid blocks ignored", rec[REC_SACK_N+:3], 3'd3);
    // Overlap of two ranges by one block
    step(ev_sack(rnxt, una, una, 1, 3500, 5500), rec, fx);
    expect_eq("bridging block", sb_range(rec, 0, una), {32'd2000, 32'd6000});
    expect_eq("two ranges after bridging", rec[REC_SACK_N+:3], 3'd2);
    step(ev_sack(rnxt, una, una, 2, 8000, 8500, 9000, 9500), rec, fx);
    expect_eq("four ranges", rec[REC_SACK_N+:3], 3'd4);
    // A fifth range below the others pushes out the highest
    step(ev_sack(rnxt, una, una, 1, 500, 800), rec, fx);
    expect_eq("four ranges kept", rec[REC_SACK_N+:3], 3'd4);
    expect_eq("new lowest range", sb_range(rec, 0, una), {32'd500, 32'd800});
    expect_eq("fourth range", sb_range(rec, 3, una), {32'd8000, 32'd8500});
    // A fifth range above the others is dropped
    step(ev_sack(rnxt, una, una, 1, 9000, 9500), rec, fx);
    expect_eq("fifth range dropped", sb_range(rec, 3, una), {32'd8000, 32'd8500});
    // Cumulative ACK in the middle of a range trims it
    step(ev_sack(rnxt, una + 2500, una, 0, 0, 0), rec, fx);
    una = una + 2500;
    expect_eq("trimmed ranges", rec[REC_SACK_N+:3], 3'd3);
    expect_eq("range at snd_una", sb_range(rec, 0, una), {32'd0, 32'd3500});
    end_case();

    // The DR-15 case: one ACK acknowledges 1 to 20 and SACKs 22 to 24 of 30
    begin_case("sess_exec_sack_recovery");
    ts_now = 32'd200;
    sack_session(rec, 1'b1, 30, SEG, una, rnxt);
    rtq_seen = 0;
    step(ev_sack(rnxt, una + 20 * SEG, una, 1, 21 * SEG, 24 * SEG), rec, fx);
    idle(2);
    expect_eq("entry request", rtq_seen, 1);
    expect_eq("in recovery", rec[REC_IN_RECOVERY], 1);
    expect_eq("ssthresh half the flight", rec[REC_SSTHRESH+:32], 32'(15 * SEG));
    expect_eq("cwnd = ssthresh", rec[REC_CWND+:32], 32'(15 * SEG));
    expect_eq("recovery point", rec[REC_RECOVER+:32], una + 30 * SEG);
    // The hole is segment 21 alone, and 25 to 30 lie above the last range
    expect_eq("pipe (25 to 30 and the resend)", rec[REC_PIPE+:32], 32'(7 * SEG));
    expect_eq("HighRxt at the end of the hole", rec[REC_HIGH_RXT+:32], una + 21 * SEG);
    una = una + 20 * SEG;
    // The retransmission's outcome moves nothing
    step(ev_tx(TXK_RTX, una, 16'(SEG), 16'd0, rnxt), rec, fx);
    expect_eq("HighRxt after the outcome", rec[REC_HIGH_RXT+:32], una + SEG);
    expect_eq("pipe with the retransmission", rec[REC_PIPE+:32], 32'(7 * SEG));
    // A far hole: 22 to 24 and 26 to 30 SACKed, 25 lost
    rtq_seen = 0;
    step(ev_sack(rnxt, una, una, 2, 5 * SEG, 10 * SEG, SEG, 4 * SEG), rec, fx);
    idle(2);
    expect_eq("far hole request", rtq_seen, 1);
    expect_eq("HighRxt past the far hole", rec[REC_HIGH_RXT+:32], una + 5 * SEG);
    step(ev_tx(TXK_RTX, una + 4 * SEG, 16'(SEG), 16'd0, rnxt), rec, fx);
    expect_eq("pipe, both retransmissions", rec[REC_PIPE+:32], 32'(2 * SEG));
    // Nothing more to resend
    rtq_seen = 0;
    step(ev_sack(rnxt, una, una, 2, 5 * SEG, 10 * SEG, SEG, 4 * SEG), rec, fx);
    idle(2);
    expect_eq("no request without a hole", rtq_seen, 0);
    // The full ACK ends recovery
    step(ev_sack(rnxt, una + 10 * SEG, una, 0, 0, 0), rec, fx);
    expect_eq("recovery over", rec[REC_IN_RECOVERY], 0);
    expect_eq("cwnd at ssthresh", rec[REC_CWND+:32], 32'(15 * SEG));
    expect_eq("scoreboard empty", rec[REC_SACK_N+:3], 3'd0);
    expect_eq("pipe cleared", rec[REC_PIPE+:32], 32'd0);
    end_case();

    // Three duplicate ACKs with SACK, then NextSeg by rule 1 as the outcomes arrive
    begin_case("sess_exec_sack_dupack");
    ts_now = 32'd300;
    sack_session(rec, 1'b1, 10, 1000, una, rnxt);
    rtq_seen = 0;
    step(ev_sack(rnxt, una, una, 1, 1000, 2000), rec, fx);
    step(ev_sack(rnxt, una, una, 1, 3000, 4000), rec, fx);
    expect_eq("no entry on two ranges of 1000", rec[REC_IN_RECOVERY], 0);
    step(ev_sack(rnxt, una, una, 1, 4000, 9000), rec, fx);
    idle(2);
    // The third duplicate ACK asks from E1 for snd_una up to the first stored
    // range, and the next event of the session asks for the second hole
    expect_eq("third duplicate ACK enters", rec[REC_IN_RECOVERY], 1);
    expect_eq("one request from E1", rtq_seen, 1);
    expect_eq("cwnd = ssthresh = flight/2", rec[REC_CWND+:32], 32'd5000);
    expect_eq("pipe, the last segment and the resend", rec[REC_PIPE+:32], 32'd2000);
    expect_eq("HighRxt past the first hole", rec[REC_HIGH_RXT+:32], una + 1000);
    step(ev_tx(TXK_RTX, una, 16'd1000, 16'd0, rnxt), rec, fx);
    idle(2);
    expect_eq("second hole on the next event", rtq_seen, 2);
    expect_eq("HighRxt past the second hole", rec[REC_HIGH_RXT+:32], una + 3000);
    step(ev_tx(TXK_RTX, una + 2000, 16'd1000, 16'd0, rnxt), rec, fx);
    step(ev_sack(rnxt, una, una, 1, 4000, 9000), rec, fx);
    idle(2);
    expect_eq("no request once the holes are resent", rtq_seen, 2);
    expect_eq("pipe", rec[REC_PIPE+:32], 32'd3000);
    end_case();

    // NewReno with two losses in one window
    begin_case("sess_exec_newreno_two_losses");
    ts_now = 32'd400;
    sack_session(rec, 1'b0, 8, 1000, una, rnxt);
    rtq_seen = 0;
    for (int k = 0; k < 3; k++) step(ev_sack(rnxt, una, una, 0, 0, 0), rec, fx);
    expect_eq("fast retransmit", rtq_seen, 1);
    expect_eq("inflated cwnd", rec[REC_CWND+:32], 32'd4000 + 3 * 1460);
    step(ev_sack(rnxt, una + 3000, una, 0, 0, 0), rec, fx);
    idle(2);
    expect_eq("partial ACK resends", rtq_seen, 2);
    expect_eq("still in recovery", rec[REC_IN_RECOVERY], 1);
    step(ev_sack(rnxt, una + 8000, una, 0, 0, 0), rec, fx);
    idle(2);
    expect_eq("no request on the full ACK", rtq_seen, 2);
    expect_eq("recovery over", rec[REC_IN_RECOVERY], 0);
    end_case();

    // RTO backoff to RTO_MAX, go-back-N, then the reset limit
    begin_case("sess_exec_rto_limit");
    cfg_rto_max = 24'd4000;
    cfg_rto_limit = 4'd3;
    ts_now = 32'd500;
    sack_session(rec, 1'b1, 4, 1000, una, rnxt);
    for (int k = 0; k < 3; k++) begin
      logic [23:0] want = (k == 0) ? 24'd2000 : 24'd4000;
      ts_now = rec[REC_TMW+TMW_RTO+:32];
      rtq_seen = 0;
      step(ev_timer(5'b00001), rec, fx);
      idle(2);
      expect_eq("request per expiry", rtq_seen, 1);
      expect_eq("RTO doubled to RTO_MAX", rec[REC_RTO+:24], want);
      expect_eq("backoff", rec[REC_BACKOFF+:4], 4'(k + 1));
      expect_eq("go-back-N", rec[REC_LR_GBN], 1);
    end
    ts_now = rec[REC_TMW+TMW_RTO+:32];
    rtq_seen = 0;
    step(ev_timer(5'b00001), rec, fx);
    idle(2);
    expect_eq("no request at the limit", rtq_seen, 0);
    expect_eq("reset", {rec[REC_STATE+:4], fx[FX_MIR_CTL+CTL_RST], fx[FX_HEV_TYPE+:4],
              fx[FX_RBU_OP+:2]}, {ST_CLOSED, 1'b1, HEV_RESET, RBU_RELEASE});
    cfg_rto_max = 24'd60000;
    cfg_rto_limit = 4'd8;
    end_case();

    // Go-back-N after one RTO: each ACK resends from snd_una
    begin_case("sess_exec_rto_gobackn");
    ts_now = 32'd600;
    sack_session(rec, 1'b0, 4, 1000, una, rnxt);
    ts_now = rec[REC_TMW+TMW_RTO+:32];
    step(ev_timer(5'b00001), rec, fx);
    step(ev_tx(TXK_RTX, una, 16'd1000, 16'd0, rnxt), rec, fx);
    rtq_seen = 0;
    step(ev_sack(rnxt, una + 1000, una, 0, 0, 0), rec, fx);
    idle(2);
    // HighRxt was one SMSS past snd_una after the RTO, and cwnd is now 2460
    expect_eq("go-back-N request", rtq_seen, 1);
    expect_eq("HighRxt", rec[REC_HIGH_RXT+:32], una + 1460 + 1460);
    step(ev_tx(TXK_RTX, una + 1000, 16'd1000, 16'd0, rnxt), rec, fx);
    step(ev_sack(rnxt, una + 4000, una, 0, 0, 0), rec, fx);
    expect_eq("go-back-N over", rec[REC_LR_GBN], 0);
    end_case();

    // A resend, data granted before the CLOSE and the FIN settle an owed ACK when they
    // carry rcv_nxt. The delayed-ACK timer stops too, so its hint asks for no pure ACK.
    begin_case("sess_exec_resend_ack");
    ts_now = 32'd300;
    open_session(rec, 32'd1000, 32'd9000, 4'd0, 1'b1, 32'd77);
    rnxt = rec[REC_RCV_NXT+:32];
    step(ev_tx(TXK_DATA, 32'd1001, 16'd600, 16'd600, rnxt), rec, fx);
    step(ev_rx(rnxt, 32'd1001, 16'd4000, F_ACK, 16'd200, 1'b1, 32'd78, 32'd300), rec, fx);
    expect_eq("delayed ACK armed by the peer's data", {rec[REC_DACK_SEGS+:2],
              rec[REC_TMW+TMW_ARM+TMK_DACK]}, 3'b011);
    step(ev_tx(TXK_RTX, 32'd1001, 16'd600, 16'd0, rnxt), rec, fx);
    expect_eq("resend with the older ACK number: ACK still owed", {rec[REC_DACK_SEGS+:2],
              rec[REC_TMW+TMW_ARM+TMK_DACK], rec[REC_LAST_ACK_SENT+:32]}, {3'b011, rnxt});
    step(ev_tx(TXK_RTX, 32'd1001, 16'd600, 16'd0, rnxt + 200), rec, fx);
    expect_eq("resend with rcv_nxt: ACK settled", {fx[FX_MIR_ACK_NOW], rec[REC_DACK_SEGS+:2],
              rec[REC_TMW+TMW_ARM+TMK_DACK]}, 4'b0000);
    expect_eq("Last.ACK.sent after the resend", rec[REC_LAST_ACK_SENT+:32], rnxt + 200);
    ts_now = ts_now + 32'(cfg_dack_ticks) + 32'd10;
    step(ev_timer(5'b00010), rec, fx);
    expect_eq("no pure ACK at the delayed-ACK deadline", {fx[FX_MIR_ACK_NOW], rec[REC_ACK_NOW]}, 2'b00);
    // The same for data that ends after the CLOSE, and for the FIN
    step(ev_rx(rnxt + 200, 32'd1001, 16'd4000, F_ACK, 16'd100, 1'b1, 32'd79, 32'd300), rec, fx);
    step(ev_host(HOP_CLOSE, 16'd3, 32'd0), rec, fx);
    expect_eq("FIN_WAIT_1 with the delayed ACK armed", {rec[REC_STATE+:4],
              rec[REC_TMW+TMW_ARM+TMK_DACK]}, {ST_FIN_WAIT_1, 1'b1});
    step(ev_tx(TXK_DATA, 32'd1601, 16'd50, 16'd50, rnxt + 300), rec, fx);
    expect_eq("data after the CLOSE with rcv_nxt: ACK settled", {fx[FX_MIR_ACK_NOW],
              rec[REC_DACK_SEGS+:2], rec[REC_TMW+TMW_ARM+TMK_DACK]}, 4'b0000);
    step(ev_rx(rnxt + 300, 32'd1001, 16'd4000, F_ACK, 16'd100, 1'b1, 32'd80, 32'd300), rec, fx);
    expect_eq("delayed ACK armed again", rec[REC_TMW+TMW_ARM+TMK_DACK], 1);
    step(ev_tx(TXK_FIN, 32'd1651, 16'd0, 16'd0, rnxt + 400), rec, fx);
    expect_eq("FIN with rcv_nxt: ACK settled", {fx[FX_MIR_ACK_NOW], rec[REC_DACK_SEGS+:2],
              rec[REC_TMW+TMW_ARM+TMK_DACK]}, 4'b0000);
    ts_now = ts_now + 32'(cfg_dack_ticks) + 32'd10;
    step(ev_timer(5'b00010), rec, fx);
    expect_eq("no pure ACK after the FIN", {fx[FX_MIR_ACK_NOW], rec[REC_ACK_NOW]}, 2'b00);
    end_case();

    // DR-22: S2, S3 and S6 of ten lost, and one ACK of S1 SACKs S4 to S5 and S7
    // to S10. Both holes go in one event, S2 and S3 as one range, and a repeat
    // of the ACK asks for nothing.
    begin_case("sess_exec_dr22_two_holes");
    ts_now = 32'd700;
    sack_session(rec, 1'b1, 10, 1000, una, rnxt);
    rtq_seen = 0;
    rtq_log = {};
    step(ev_sack(rnxt, una + 1000, una, 2, 3000, 5000, 6000, 10000), rec, fx);
    idle(2);
    una = una + 1000;
    expect_eq("entry", rec[REC_IN_RECOVERY], 1);
    expect_eq("two ranges", rtq_seen, 2);
    if (rtq_log.size() == 2) begin
      expect_eq("first range S2 to S3", {rtq_log[0].seq, rtq_log[0].fin}, {una, una + 2000});
      expect_eq("second range S6", {rtq_log[1].seq, rtq_log[1].fin}, {una + 4000, una + 5000});
    end
    expect_eq("HighRxt past S6", rec[REC_HIGH_RXT+:32], una + 5000);
    expect_eq("pipe counts the resends at once", rec[REC_PIPE+:32], 32'd3000);
    expect_eq("credit is cwnd less pipe", fx[FX_MIR_CREDIT+:CREDIT_W], 17'd2000);
    step(ev_sack(rnxt, una, una, 2, 2000, 4000, 5000, 9000), rec, fx);
    idle(2);
    expect_eq("nothing asked twice", rtq_seen, 2);
    end_case();

    // cwnd less pipe cuts a long hole at whole SMSS: twelve segments of one
    // SMSS, S1 to S8 lost and S9 to S12 SACKed. cwnd is 6 SMSS and pipe 0, so
    // the entry asks for 4 SMSS (the most per range), the next ACK for 2, and
    // the third for nothing.
    begin_case("sess_exec_cwnd_cut");
    ts_now = 32'd800;
    sack_session(rec, 1'b1, 12, 1460, una, rnxt);
    rtq_seen = 0;
    rtq_log = {};
    step(ev_sack(rnxt, una, una, 1, 8 * 1460, 12 * 1460), rec, fx);
    idle(2);
    expect_eq("entry range", rtq_seen, 1);
    if (rtq_log.size() == 1) expect_eq("S1 to S4", {rtq_log[0].seq, rtq_log[0].fin}, {una, una + 4 * 1460});
    expect_eq("cwnd", rec[REC_CWND+:32], 32'(6 * 1460));
    expect_eq("pipe", rec[REC_PIPE+:32], 32'(4 * 1460));
    step(ev_sack(rnxt, una, una, 1, 8 * 1460, 12 * 1460), rec, fx);
    idle(2);
    expect_eq("second range", rtq_seen, 2);
    if (rtq_log.size() == 2)
      expect_eq("S5 to S6", {rtq_log[1].seq, rtq_log[1].fin}, {una + 4 * 1460, una + 6 * 1460});
    step(ev_sack(rnxt, una, una, 1, 8 * 1460, 12 * 1460), rec, fx);
    idle(2);
    expect_eq("no room left", rtq_seen, 2);
    expect_eq("HighRxt", rec[REC_HIGH_RXT+:32], una + 6 * 1460);
    end_case();

    // A hole longer than four SMSS that fits in cwnd less pipe goes whole: 30
    // segments of 1000 bytes, the second half SACKed. Entry sets cwnd to 15,000
    // with pipe 0, so one range covers the 15 lost segments.
    begin_case("sess_exec_long_hole_whole");
    ts_now = 32'd850;
    sack_session(rec, 1'b1, 30, 1000, una, rnxt);
    rtq_seen = 0;
    rtq_log = {};
    step(ev_sack(rnxt, una, una, 1, 15000, 30000), rec, fx);
    idle(2);
    expect_eq("entry", rec[REC_IN_RECOVERY], 1);
    expect_eq("cwnd", rec[REC_CWND+:32], 32'd15000);
    expect_eq("one range", rtq_seen, 1);
    if (rtq_log.size() == 1) expect_eq("S1 to S15", {rtq_log[0].seq, rtq_log[0].fin}, {una, una + 15000});
    expect_eq("HighRxt at the hole's end", rec[REC_HIGH_RXT+:32], una + 15000);
    expect_eq("pipe", rec[REC_PIPE+:32], 32'd15000);
    step(ev_sack(rnxt, una, una, 1, 15000, 30000), rec, fx);
    idle(2);
    expect_eq("nothing asked again", rtq_seen, 1);
    end_case();

    // rtq_afull holds the request back: recovery starts, HighRxt stays at
    // snd_una, and the next ACK after the queue drains makes the request
    begin_case("sess_exec_rtq_afull");
    ts_now = 32'd900;
    sack_session(rec, 1'b1, 12, 1460, una, rnxt);
    rtq_seen = 0;
    rtq_log = {};
    for (int c = 0; c < 6; c++) afull_at[cycle+c] = 1'b1;
    step(ev_sack(rnxt, una, una, 1, 8 * 1460, 12 * 1460), rec, fx);
    idle(2);
    expect_eq("no request while held", rtq_seen, 0);
    expect_eq("recovery entered", rec[REC_IN_RECOVERY], 1);
    expect_eq("HighRxt at snd_una", rec[REC_HIGH_RXT+:32], una);
    expect_eq("pipe without resends", rec[REC_PIPE+:32], 32'd0);
    step(ev_sack(rnxt, una, una, 1, 8 * 1460, 12 * 1460), rec, fx);
    idle(2);
    expect_eq("request after the hold", rtq_seen, 1);
    if (rtq_log.size() == 1) expect_eq("S1 to S4", {rtq_log[0].seq, rtq_log[0].fin}, {una, una + 4 * 1460});
    // A NewReno third duplicate ACK under the hold asks for nothing
    sack_session(rec, 1'b0, 6, 1000, una, rnxt);
    rtq_seen = 0;
    step(ev_sack(rnxt, una, una, 0, 0, 0), rec, fx);
    step(ev_sack(rnxt, una, una, 0, 0, 0), rec, fx);
    for (int c = 0; c < 6; c++) afull_at[cycle+c] = 1'b1;
    step(ev_sack(rnxt, una, una, 0, 0, 0), rec, fx);
    idle(2);
    expect_eq("NewReno held", rtq_seen, 0);
    expect_eq("NewReno recovery entered", rec[REC_IN_RECOVERY], 1);
    end_case();

    // Requests of several sessions in consecutive cycles: three sessions each
    // reveal two holes in one ACK, on back-to-back events. Every range leaves
    // in order, one a cycle, and the queue holds the rest.
    begin_case("sess_exec_rtq_burst");
    begin
      rec_t recs[3];
      logic [31:0] unas[3];
      logic [31:0] rnxts[3];
      ts_now = 32'd1000;
      for (int k = 0; k < 3; k++) sack_session(recs[k], 1'b1, 10, 1000, unas[k], rnxts[k]);
      rtq_seen = 0;
      rtq_log = {};
      for (int k = 0; k < 3; k++)
        drive(1, SID_W'(k + 1), ev_sack(rnxts[k], unas[k] + 1000, unas[k], 2, 3000, 5000, 6000, 10000),
              recs[k]);
      idle(12);
      expect_eq("six ranges", rtq_seen, 6);
      if (rtq_log.size() == 6) begin
        for (int k = 0; k < 3; k++) begin
          expect_eq("first range", {32'(rtq_log[2*k].session), rtq_log[2*k].seq}, {32'(k + 1), unas[k] + 1000});
          expect_eq("second range", {32'(rtq_log[2*k+1].session), rtq_log[2*k+1].seq},
                    {32'(k + 1), unas[k] + 5000});
        end
      end
    end
    end_case();

    // The execute stages' own queue fills: pairs of two-hole SACK ACKs and
    // pairs of NewReno third duplicate ACKs of twelve sessions on back-to-back
    // events, so that three requests arrive in some cycles. The queue's hold
    // must stop some of them, and the model says which.
    begin_case("sess_exec_rtq_queue_hold");
    begin
      rec_t recs[12];
      logic [31:0] unas[12];
      logic [31:0] rnxts[12];
      int holds_at_start;
      ts_now = 32'd1100;
      for (int k = 0; k < 12; k++) begin
        sack_session(recs[k], (k % 4) < 2, 10, 1000, unas[k], rnxts[k]);
        if ((k % 4) >= 2) begin
          fx_t fx2;
          step(ev_sack(rnxts[k], unas[k], unas[k], 0, 0, 0), recs[k], fx2);
          step(ev_sack(rnxts[k], unas[k], unas[k], 0, 0, 0), recs[k], fx2);
        end
      end
      rtq_seen = 0;
      holds_at_start = queue_holds;
      for (int k = 0; k < 12; k++) begin
        if ((k % 4) < 2)
          drive(1, SID_W'(k + 8), ev_sack(rnxts[k], unas[k] + 1000, unas[k], 2, 3000, 5000, 6000, 10000), recs[k]);
        else drive(1, SID_W'(k + 8), ev_sack(rnxts[k], unas[k], unas[k], 0, 0, 0), recs[k]);
      end
      idle(24);
      $display("  queue hold case: %0d requests, %0d events met the queue's hold", rtq_seen,
               queue_holds - holds_at_start);
      if (queue_holds == holds_at_start) begin
        errors++;
        $display("ERROR %s: the queue's hold was never reached", test_name);
      end
    end
    end_case();
  endtask

  // ---------------------------------------------------------------------------
  // Random events on random records
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] near(logic [31:0] base, int spread);
    int r = $urandom_range(0, 9);
    if (r < 4) return base;
    if (r < 9) return base + 32'($urandom_range(0, 2 * spread)) - 32'(spread);
    return $urandom;
  endfunction

  function automatic rec_t random_rec(logic [31:0] now);
    sess_t s;
    rec_t base;
    logic [REC_W+31:0] wide = '0;
    int r;
    for (int i = 0; i < REC_W; i += 32) wide = {wide[REC_W-1:0], $urandom};
    base = wide[REC_W-1:0];
    s = unpack_rec(base);
    r = $urandom_range(0, 99);
    s.st = (r < 60) ? ST_ESTABLISHED : (r < 68) ? ST_CLOSE_WAIT : (r < 78) ? ST_SYN_SENT :
        (r < 90) ? ST_CLOSED : 4'($urandom_range(3, 8));
    s.mss = 16'($urandom_range(88, 1460));
    s.una = $urandom;
    s.nxt = ($urandom_range(0, 3) == 0) ? s.una : s.una + 32'($urandom_range(1, 40000));
    s.iss = ($urandom_range(0, 3) == 0) ? s.una - 1 : s.una - 32'($urandom_range(0, 100000));
    s.swnd = ($urandom_range(0, 4) == 0) ? 32'($urandom_range(0, 2000)) :
        32'($urandom_range(0, 1 << 20));
    s.sscale = 4'($urandom_range(0, 14));
    if ($urandom_range(0, 1)) s.swnd = (s.swnd >> s.sscale) << s.sscale;
    s.rscale = 4'($urandom_range(0, 14));
    s.rnxt = $urandom;
    s.wl1 = near(s.rnxt, 3000);
    s.wl2 = near(s.una, 3000);
    s.las = near(s.rnxt, 2000);
    s.tsrec = near(now, 1000);
    s.cwnd = 32'($urandom_range(0, 1 << 20));
    s.ssth = ($urandom_range(0, 3) == 0) ? SSTHRESH_INIT : 32'($urandom_range(0, 1 << 20));
    s.ba = 32'($urandom_range(0, 1 << 20));
    s.dupacks = 4'($urandom_range(0, 4));
    s.recover = near(s.una, 20000);
    s.srtt = 24'($urandom_range(0, 1 << 16));
    s.rttvar = 24'($urandom_range(0, 1 << 14));
    s.rto = 24'($urandom_range(1, 70000));
    s.backoff = 4'($urandom_range(0, 3));
    s.probes = 4'($urandom_range(0, 3));
    s.cfg_mss = 16'($urandom_range(0, 3000));
    for (int k = 0; k < 5; k++) s.dl[k] = now + 32'($urandom_range(0, 200)) - 32'd100;
    // A scoreboard that keeps its invariants: ordered ranges above snd_una, apart
    begin
      logic [31:0] flight = s.nxt - s.una;
      logic [31:0] pos = ($urandom_range(0, 9) == 0) ? 32'd0 : 32'($urandom_range(1, 3000));
      int want = $urandom_range(0, 4);
      s.sack_n = 0;
      // Only a synchronized session holds ranges, OPEN and establishment clear them
      if (!synced_state(s.st)) want = 0;
      for (int k = 0; k < 4; k++) begin
        logic [31:0] len = 32'($urandom_range(1, 4000));
        s.sl[k] = 0;
        s.sr[k] = 0;
        if (k < want && pos + len <= flight) begin
          s.sl[k] = s.una + pos;
          s.sr[k] = s.una + pos + len;
          s.sack_n = 3'(k + 1);
          pos = pos + len + 32'($urandom_range(1, 3000));
        end else pos = flight + 1;
      end
      s.hrxt = ($urandom_range(0, 4) == 0) ? $urandom : s.una + 32'($urandom_range(0, 20000));
      s.lr_gbn = ($urandom_range(0, 3) == 0);
      s.rst_answer = !synced_state(s.st) && ($urandom_range(0, 1) == 0);
      s.pipe = $urandom;
      if ($urandom_range(0, 1)) s.in_rec = 1'b1;
      if ($urandom_range(0, 1)) s.sack_ok = 1'b1;
      s.cwnd = ($urandom_range(0, 1)) ? s.cwnd : 32'($urandom_range(0, 60000));
    end
    // ACKs beyond the first are owed only while one is
    if (!s.ack_now || $urandom_range(0, 1)) s.ack_more = 0;
    return pack_rec(s, base);
  endfunction

  function automatic ev_t random_event(rec_t rec, logic [31:0] now);
    sess_t s = unpack_rec(rec);
    ev_t e;
    logic [EV_W+31:0] wide = '0;
    int r = $urandom_range(0, 99);
    for (int i = 0; i < EV_W; i += 32) wide = {wide[EV_W-1:0], $urandom};
    e = wide[EV_W-1:0];
    if (r < 55) begin
      logic [7:0] fl = 8'h10;
      int f = $urandom_range(0, 99);
      logic [31:0] ack;
      if (f < 4) fl = 8'h04;
      else if (f < 7) fl = 8'h14;
      else if (f < 10) fl = 8'h12;
      else if (f < 15) fl = 8'h11;
      else if (f < 18) fl = 8'h00;
      else if (f < 20) fl = 8'($urandom);
      if (s.st == ST_SYN_SENT && $urandom_range(0, 1)) fl = (f < 10) ? 8'h14 : 8'h12;
      case ($urandom_range(0, 5))
        0: ack = s.una;
        1: ack = s.nxt;
        2: ack = s.una + 32'($urandom_range(0, 40000));
        3: ack = s.iss + 1;
        4: ack = near(s.una, 100);
        default: ack = $urandom;
      endcase
      e = ev_rx(near(s.rnxt, 3000), ack, 16'($urandom), fl, 16'($urandom_range(0, 1460)),
                $urandom_range(0, 9) != 0, near(s.tsrec, 50), now - 32'($urandom_range(0, 3000)));
      if ($urandom_range(0, 2) == 0) e[EV_BODY+RXE_PLEN+:16] = 0;
      if ($urandom_range(0, 2) == 0) e[EV_BODY+RXE_WND+:16] = 16'(s.swnd >> s.sscale);
      e[EV_BODY+RXE_PAY_OK] = ($urandom_range(0, 9) != 0);
      e[EV_BODY+RXE_MSS_V] = $urandom_range(0, 1);
      e[EV_BODY+RXE_MSS+:16] = $urandom;
      e[EV_BODY+RXE_WS_V] = $urandom_range(0, 1);
      e[EV_BODY+RXE_WS+:4] = $urandom;
      e[EV_BODY+RXE_SACKP] = $urandom_range(0, 1);
      e[EV_BODY+RXE_SACK_N+:3] = $urandom;
      // Blocks around the flight, now and then a D-SACK or a block at snd_una
      for (int k = 0; k < 4; k++) begin
        if ($urandom_range(0, 4) != 0) begin
          logic [31:0] l = s.una + 32'($urandom_range(0, 44000)) - 32'd2000;
          logic [31:0] r = l + 32'($urandom_range(0, 6000));
          if ($urandom_range(0, 9) == 0) l = s.una;
          if ($urandom_range(0, 9) == 0) r = s.nxt;
          e[EV_BODY+RXE_SACK+64*k+:32] = l;
          e[EV_BODY+RXE_SACK+64*k+32+:32] = r;
        end
      end
      if ($urandom_range(0, 9) == 0) begin
        e[EV_BODY+RXE_SACK+:32] = e[EV_BODY+RXE_SACK+64+:32] + 32'($urandom_range(0, 100));
        e[EV_BODY+RXE_SACK+32+:32] = e[EV_BODY+RXE_SACK+96+:32];
      end
      // Duplicate-ACK shaped segments
      if ($urandom_range(0, 9) == 0) begin
        e[EV_BODY+RXE_SEQ+:32] = s.rnxt;
        e[EV_BODY+RXE_ACK+:32] = s.una;
        e[EV_BODY+RXE_FLAGS+:8] = 8'h10;
        e[EV_BODY+RXE_PLEN+:16] = 0;
        e[EV_BODY+RXE_WND+:16] = 16'(s.swnd >> s.sscale);
        e[EV_BODY+RXE_TS_V] = s.ts_ok;
        e[EV_BODY+RXE_TSVAL+:32] = s.tsrec + 32'($urandom_range(0, 3));
      end
    end else if (r < 75) begin
      logic [31:0] ack = ($urandom_range(0, 2) != 0) ? s.rnxt : $urandom;
      e = ev_tx(3'($urandom_range(0, 7)), near(s.nxt, 2000), 16'($urandom_range(0, 1460)),
                16'($urandom), ack);
      if ($urandom_range(0, 3) == 0) e[EV_BODY+TXE_SEQ+:32] = s.wl2;
    end else if (r < 88) begin
      e = ev_timer(5'($urandom_range(1, 31)));
    end else if (r < 95) begin
      e = ev_host(3'($urandom_range(0, 4)), 16'($urandom), $urandom);
    end else if (r < 99) begin
      e = ev_reg(2'($urandom_range(0, 3)), 16'($urandom), $urandom_range(0, 1),
                 $urandom_range(0, 1), $urandom_range(0, 1));
    end else begin
      e[EV_SRC+:EVS_W] = 3'($urandom_range(5, 7));
    end
    return e;
  endfunction

  task automatic run_random(int count);
    begin_case("sess_exec_random");
    foreach (hits[i]) hits[i] = 0;
    for (int n = 0; n < count; n++) begin
      rec_t rec;
      // The timestamp clock jumps around, wrap included
      if ($urandom_range(0, 999) == 0) ts_now = $urandom;
      else ts_now = ts_now + 32'($urandom_range(0, 3));
      if ($urandom_range(0, 4999) == 0) cfg_keep_ticks = $urandom_range(0, 1) ? 32'd0 : 32'd7200;
      if ($urandom_range(0, 999) == 0) cfg_rto_limit = 4'($urandom_range(0, 4));
      // Idle first, so that no event in flight was modelled with the old scale
      if ($urandom_range(0, 999) == 0) begin
        idle(3);
        cfg_rcv_wscale = 4'($urandom_range(0, 15));
      end
      rec = random_rec(ts_now);
      if ($urandom_range(0, 999) < 3) begin
        int span = $urandom_range(1, 20);
        for (int c = 3; c < 3 + span; c++) afull_at[cycle+c] = 1'b1;
      end
      fin_hold = ($urandom_range(0, 15) == 0);
      if ($urandom_range(0, 3) == 0) drive(0, '0, '0, '0);
      else drive(1, SID_W'($urandom), random_event(rec, ts_now), rec);
    end
    fin_hold = 1'b0;
    idle(4);
    $display("  random events with two ranges: %0d", two_ranges);
    foreach (hits[i]) begin
      $display("  random path %s: %0d", hit_names[i], hits[i]);
      if (hits[i] < count / 10000) begin
        errors++;
        $display("ERROR %s: path %s reached only %0d times", test_name, hit_names[i], hits[i]);
      end
    end
    end_case();
  endtask

  initial begin
    int count = RANDOM_EVENTS;
    void'($value$plusargs("events=%d", count));
    for (int i = 0; i < RING; i++) exp_valid[i] = 0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    run_directed();
    run_loss_directed();
    cfg_keep_ticks = 32'd7200;
    run_random(count);
    idle(4);
    if (dut.u_chk.errors != 0) begin
      $display("FAIL sess_exec_checker: %0d assertion failures", dut.u_chk.errors);
      results_failed++;
    end else $display("PASS sess_exec_checker");
    $display("sess_exec: %0d results compared, %0d mismatches", checked, errors);
    if (results_failed != 0) begin
      $display("FAIL sess_exec: %0d cases failed", results_failed);
      $fatal(1);
    end
    $display("PASS sess_exec");
    $finish;
  end

endmodule
