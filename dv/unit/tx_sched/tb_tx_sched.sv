// Transmit scheduler unit testbench
`timescale 1ns / 1ps

module tb_tx_sched;

  /* verilator lint_off UNUSEDPARAM */
`include "otoe_defs.vh"
`include "otoe_rec.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int SESSIONS = 8;
  parameter int CYCLES = 200000;

  localparam int SID_W = $clog2(SESSIONS);
  localparam int DRAIN_CYCLES = 30000;
  localparam int MAX_CYCLES = CYCLES + CYCLES / 4 + 2 * DRAIN_CYCLES + 30000;

  // Request kinds that the mirrors carry
  localparam int RQ_ACK = 0;
  localparam int RQ_SYN = 1;
  localparam int RQ_FIN = 2;
  localparam int RQ_RST = 3;
  localparam int RQ_PROBE = 4;
  localparam int RQ_KEEP = 5;
  localparam int RQ_N = 6;
  localparam int RQ_HOST = 6;
  localparam int RQ_RTX = 7;

  // Class of each request kind, highest priority first
  function automatic int class_of(int rq);
    case (rq)
      RQ_RTX, RQ_PROBE, RQ_KEEP: return 0;
      RQ_RST, RQ_SYN, RQ_FIN: return 1;
      RQ_ACK: return 2;
      default: return 3;
    endcase
  endfunction

  class msg_c;
    int session;
    int len;
    bit raw;
    byte unsigned data[$];
    logic [15:0] sum;
  endclass

  class seg_c;
    logic [31:0] seq;
    int len;
    byte unsigned data[$];
    logic [15:0] sum;
  endclass

  class frame_c;
    logic [TXK_W-1:0] kind;
    logic raw;
    int session;
    logic [31:0] seq;
    logic [15:0] len;
    logic [15:0] rel;
    logic [31:0] ack;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic fin;
    logic store;
    logic [6:0] pay_off;
    longint take_cyc;
    longint fields_cyc;
    int rq;
    msg_c msg;
    seg_c seg;
    logic [31:0] nsq_at_take;
    byte unsigned bytes[$];
  endclass

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.28 clk = ~clk;

  // Builder hold stimulus (+hold=1)
  // Random ACK previews against rows written with random send state, in bursts
  // that keep the hold up past its length limit now and then. The scheduler's
  // checker asserts that nothing but a retransmission starts during the hold and
  // that the hold ends in time, and the traffic checks below still apply.
  logic rxa_look = 1'b0;
  logic [SID_W-1:0] rxa_look_session = '0;
  logic rxa_valid = 1'b0;
  logic [31:0] rxa_ack = '0;
  logic [3:0] rxa_doff = '0;
  logic rxa_pure = 1'b0;
  logic rxa_ended = 1'b0;
  logic rxa_end = 1'b0;
  logic rx_port_last = 1'b0;
  logic ex_out_valid = 1'b0;
  logic [SID_W-1:0] ex_out_session = '0;
  logic [REC_W-1:0] ex_out_rec = '0;
  int hold_on = 0;
  bit hold_active = 0;
  int bhold_up = 0;
  int hold_lifts = 0;
  int hold_gap = 40;

  // Directed previews: a row written from the execute output, then a pure ACK of that
  // session whose ACK number is or is not snd_una. dir_look_cand says what the
  // specification makes of it, and the hold in the preview cycle is checked against that.
  bit dir_row_req = 0;
  int dir_row_session;
  logic [31:0] dir_row_una;
  bit dir_look_req = 0;
  int dir_look_session;
  logic [31:0] dir_look_ack;
  bit dir_look_cand;
  bit dir_look_wait = 0;
  int dir_look_checks = 0;
  bit dir_look_offered;

  // Stream of candidate ACKs for the lift case: a pure ACK of stream_session whose ACK
  // number is snd_una every stream_period cycles, its last beat at the port stream_lead
  // cycles after its preview
  bit stream_on = 0;
  int stream_period;
  int stream_lead;
  int stream_phase = 0;
  int stream_session;
  logic [31:0] stream_ack;
  longint stream_ends[$];

  always @(posedge clk) begin
    rxa_look <= 1'b0;
    rxa_valid <= rxa_look;
    rx_port_last <= 1'b0;
    rxa_end <= rx_port_last;
    ex_out_valid <= 1'b0;
    // Every frame ends, also after the stimulus stops. rx parse sees the port's last beat a
    // cycle later, and no frame is shorter than two beats.
    if (stream_on) begin
      stream_phase <= (stream_phase == stream_period - 1) ? 0 : stream_phase + 1;
      if (stream_phase == 0) begin
        rxa_look <= 1'b1;
        rxa_look_session <= SID_W'(stream_session);
      end
      if (stream_phase == 1) begin
        rxa_ack <= stream_ack;
        rxa_doff <= 4'd5;
        rxa_pure <= 1'b1;
        rxa_ended <= 1'b0;
      end
      if (stream_phase == 1 + stream_lead) rx_port_last <= 1'b1;
    end else if (!rx_port_last && $urandom_range(0, 3) == 0) begin
      rx_port_last <= 1'b1;
    end
    if (dir_row_req) begin
      dir_row_req <= 1'b0;
      ex_out_valid <= 1'b1;
      ex_out_session <= SID_W'(dir_row_session);
      ex_out_rec <= '0;
      ex_out_rec[REC_SND_UNA+:32] <= dir_row_una;
      ex_out_rec[REC_SND_NXT+:32] <= dir_row_una + 32'd1000;
    end
    if (dir_look_req) begin
      dir_look_req <= 1'b0;
      dir_look_wait <= 1'b1;
      rxa_look <= 1'b1;
      rxa_look_session <= SID_W'(dir_look_session);
    end
    if (dir_look_wait && rxa_look) begin
      rxa_ack <= dir_look_ack;
      rxa_doff <= 4'd5;
      rxa_pure <= 1'b1;
      rxa_ended <= 1'b1;
    end
    if (dir_look_wait && rxa_valid) begin
      dir_look_wait <= 1'b0;
      dir_look_checks++;
      if (u_dut.bhold != dir_look_cand)
        fail($sformatf("preview of s%0d with ACK %08x: builder hold %0d in its cycle, expected %0d", dir_look_session,
                       dir_look_ack, u_dut.bhold, dir_look_cand));
      if (dir_look_offered && bf_valid != !dir_look_cand)
        fail($sformatf("preview of s%0d with ACK %08x: host message %s in its cycle", dir_look_session, dir_look_ack,
                       bf_valid ? "offered" : "masked"));
    end
    if (hold_active && !rst) begin
      if ($urandom_range(0, 15) == 0) begin
        ex_out_valid <= 1'b1;
        ex_out_session <= SID_W'($urandom);
        ex_out_rec <= '0;
        ex_out_rec[REC_SND_UNA+:32] <= 32'($urandom_range(0, 3));
        ex_out_rec[REC_SND_NXT+:32] <= 32'($urandom_range(0, 3));
        ex_out_rec[REC_IN_RECOVERY] <= $urandom_range(0, 3) == 0;
        ex_out_rec[REC_SACK_OK] <= $urandom_range(0, 1);
        ex_out_rec[REC_TS_OK] <= $urandom_range(0, 1);
      end
      if ($urandom_range(0, 4999) == 0) hold_gap <= (hold_gap == 40) ? 8 : 40;
      if ($urandom_range(0, hold_gap - 1) == 0) begin
        rxa_look <= 1'b1;
        rxa_look_session <= SID_W'($urandom);
      end
      if (rxa_look) begin
        rxa_ack <= 32'($urandom_range(0, 3));
        rxa_doff <= 4'($urandom_range(5, 15));
        rxa_pure <= $urandom_range(0, 3) != 0;
        rxa_ended <= rx_port_last;
      end
      if (u_dut.bhold) bhold_up++;
      if (u_dut.bhold && u_dut.u_hold.run_reg == 63) hold_lifts++;
    end
  end

  // DUT ports
  logic init_done;
  logic [47:0] cfg_port_mac;
  logic [31:0] cfg_port_ip;
  logic cfg_vlan_en;
  logic [11:0] cfg_vlan_id;
  logic [2:0] cfg_vlan_pcp;
  logic scfg_valid;
  logic [SID_W-1:0] scfg_session;
  logic [SCFG_W-1:0] scfg_data;
  logic hs_wr_valid;
  logic [SID_W-1:0] hs_wr_session;
  logic [HS_W-1:0] hs_wr_data;
  logic [TS_W-1:0] ts_now;
  logic [SESSIONS-1:0] mir_est;
  logic [SESSIONS-1:0] mir_closed;
  logic srel_valid;
  logic [SID_W-1:0] srel_session;
  logic una_valid;
  logic [SID_W-1:0] una_session;
  logic [31:0] una_seq;
  logic hb_valid;
  logic hb_ready;
  logic [SID_W-1:0] hb_session;
  logic [15:0] hb_len;
  int hb_count = 0;
  logic [SESSIONS-1:0] mir_ack_now;
  logic [SESSIONS*CTL_W-1:0] mir_ctl;
  logic [SESSIONS*16-1:0] mir_mss;
  logic wb_valid;
  logic [SID_W-1:0] wb_session;
  logic [EVS_W-1:0] wb_src;
  logic rtq_valid;
  logic [SID_W-1:0] rtq_session;
  logic [SEQ_W-1:0] rtq_seq;
  logic [SEQ_W-1:0] rtq_end;
  logic rtq_afull;
  logic lk_valid;
  logic [SID_W-1:0] lk_session;
  logic [SEQ_W-1:0] lk_seq;
  logic [SESSIONS-1:0] sess_busy;
  logic [SESSIONS-1:0] tb_ok;
  logic tb_take_valid;
  logic [SID_W-1:0] tb_take_session;
  logic nsw_valid;
  logic [SID_W-1:0] nsw_session;
  logic [SEQ_W-1:0] nsw_seq;
  logic [SID_W-1:0] nsq_rd_session;
  logic [SEQ_W-1:0] nsq_rd_seq;
  logic nsq_adv_valid;
  logic [SID_W-1:0] nsq_adv_session;
  logic [LEN_W-1:0] nsq_adv_len;
  logic rr_req_valid;
  logic rr_req_ready;
  logic [SID_W-1:0] rr_req_session;
  logic [SEQ_W-1:0] rr_req_seq;
  logic rr_rsp_valid;
  logic rr_rsp_found;
  logic rr_rsp_skip;
  logic [SEQ_W-1:0] rr_rsp_seq;
  logic [LEN_W-1:0] rr_rsp_len;
  logic [15:0] rr_rsp_sum;
  logic rr_data_valid;
  logic rr_data_ready;
  logic [WORD256_W-1:0] rr_data;
  logic rr_data_last;
  logic rr_stale;
  logic rr_abort;
  logic hm_valid;
  logic hm_ready;
  logic [SID_W-1:0] hm_session;
  logic [LEN_W-1:0] hm_len;
  logic [15:0] hm_sum;
  logic hm_raw;
  logic hd_valid;
  logic hd_ready;
  logic [63:0] hd_data;
  logic [7:0] hd_keep;
  logic hd_last;
  logic bf_valid;
  logic bf_take;
  logic bf_withdraw;
  // The output stage takes a withdrawn frame's bytes back off the projection a cycle later
  logic adj_valid = 1'b0;
  logic [SID_W-1:0] adj_session = '0;
  logic [LEN_W-1:0] adj_len = '0;
  int adj_clear = -1;
  int withdrawals = 0;
  int leads = 0;
  longint start_log_cyc[$];
  int start_log_rq[$];
  int start_log_session[$];
  logic [TXK_W-1:0] bf_kind;
  logic bf_raw;
  logic [SID_W-1:0] bf_session;
  logic [SEQ_W-1:0] bf_seq;
  logic [LEN_W-1:0] bf_len;
  logic [LEN_W-1:0] bf_rel;
  logic [SEQ_W-1:0] bf_ack;
  logic [TS_W-1:0] bf_tsval;
  logic [TS_W-1:0] bf_tsecr;
  logic bf_fin;
  logic bf_store;
  logic [6:0] bf_pay_off;
  logic bf_lead_ok;
  logic [63:0] bf_lead_data;
  logic bf_lead;
  logic lead_en = 1'b0;
  // Directed cases let every frame lead that may
  bit lead_all = 0;
  logic bf_beat_valid;
  logic bf_beat_ready;
  logic [63:0] bf_beat_data;
  logic [7:0] bf_beat_keep;
  logic bf_beat_last;
  logic tx_end;
  logic fo_valid;
  logic [SID_W-1:0] fo_session;

  otoe_tx_sched #(
      .SESSIONS(SESSIONS)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .cfg_port_mac   (cfg_port_mac),
      .cfg_port_ip    (cfg_port_ip),
      .cfg_vlan_en    (cfg_vlan_en),
      .cfg_vlan_id    (cfg_vlan_id),
      .cfg_vlan_pcp   (cfg_vlan_pcp),
      .scfg_valid     (scfg_valid),
      .scfg_session   (scfg_session),
      .scfg_data      (scfg_data),
      .hs_wr_valid    (hs_wr_valid),
      .hs_wr_session  (hs_wr_session),
      .hs_wr_data     (hs_wr_data),
      .ts_now         (ts_now),
      .mir_est        (mir_est),
      .mir_closed     (mir_closed),
      .mir_ack_now    (mir_ack_now),
      .mir_ctl        (mir_ctl),
      .mir_mss        (mir_mss),
      .wb_valid       (wb_valid),
      .wb_session     (wb_session),
      .wb_src         (wb_src),
      .srel_valid     (srel_valid),
      .srel_session   (srel_session),
      .una_valid      (una_valid),
      .una_session    (una_session),
      .una_seq        (una_seq),
      .tx_end         (tx_end),
      .bf_drop        (1'b0),
      .bf_withdraw    (bf_withdraw),
      .fo_valid       (fo_valid),
      .fo_session     (fo_session),
      .rtq_valid      (rtq_valid),
      .rtq_session    (rtq_session),
      .rtq_seq        (rtq_seq),
      .rtq_end        (rtq_end),
      .rtq_afull      (rtq_afull),
      .lk_valid       (lk_valid),
      .lk_session     (lk_session),
      .lk_seq         (lk_seq),
      .rxa_look       (rxa_look),
      .rxa_look_session(rxa_look_session),
      .rxa_valid      (rxa_valid),
      .rxa_ack        (rxa_ack),
      .rxa_doff       (rxa_doff),
      .rxa_pure       (rxa_pure),
      .rxa_ended      (rxa_ended),
      .rxa_end        (rxa_end),
      .rx_port_last   (rx_port_last),
      .ex_out_valid   (ex_out_valid),
      .ex_out_session (ex_out_session),
      .ex_out_rec_wr  (ex_out_valid),
      .ex_out_rec     (ex_out_rec),
      .sess_busy      (sess_busy),
      .tb_ok          (tb_ok),
      .tb_take_valid  (tb_take_valid),
      .tb_take_session(tb_take_session),
      .tb_give_valid  (1'b0),
      .tb_give_session('0),
      .hb_valid       (hb_valid),
      .hb_ready       (hb_ready),
      .hb_session     (hb_session),
      .hb_len         (hb_len),
      .nsw_valid      (nsw_valid),
      .nsw_session    (nsw_session),
      .nsw_seq        (nsw_seq),
      .nsq_rd_session (nsq_rd_session),
      .nsq_rd_seq     (nsq_rd_seq),
      .nsq_adv_valid  (nsq_adv_valid),
      .nsq_adv_session(nsq_adv_session),
      .nsq_adv_len    (nsq_adv_len),
      .nsq_adv_fp     (1'b0),
      .proj_adj_valid (adj_valid),
      .proj_adj_sub   (1'b1),
      .proj_adj_session(adj_session),
      .proj_adj_len   (adj_len),
      .rr_req_valid   (rr_req_valid),
      .rr_req_ready   (rr_req_ready),
      .rr_req_session (rr_req_session),
      .rr_req_seq     (rr_req_seq),
      .rr_rsp_valid   (rr_rsp_valid),
      .rr_rsp_found   (rr_rsp_found),
      .rr_rsp_skip    (rr_rsp_skip),
      .rr_rsp_seq     (rr_rsp_seq),
      .rr_rsp_len     (rr_rsp_len),
      .rr_rsp_sum     (rr_rsp_sum),
      .rr_data_valid  (rr_data_valid),
      .rr_data_ready  (rr_data_ready),
      .rr_data        (rr_data),
      .rr_data_last   (rr_data_last),
      .rr_stale       (rr_stale),
      .rr_abort       (rr_abort),
      .hm_valid       (hm_valid),
      .hm_ready       (hm_ready),
      .hm_session     (hm_session),
      .hm_len         (hm_len),
      .hm_sum         (hm_sum),
      .hm_raw         (hm_raw),
      .hd_valid       (hd_valid),
      .hd_ready       (hd_ready),
      .hd_data        (hd_data),
      .hd_keep        (hd_keep),
      .hd_last        (hd_last),
      .bf_valid       (bf_valid),
      .bf_take        (bf_take),
      .bf_kind        (bf_kind),
      .bf_raw         (bf_raw),
      .bf_session     (bf_session),
      .bf_seq         (bf_seq),
      .bf_len         (bf_len),
      .bf_rel         (bf_rel),
      .bf_ack         (bf_ack),
      .bf_win         (),
      .bf_pure        (),
      .bf_tsval       (bf_tsval),
      .bf_tsecr       (bf_tsecr),
      .bf_fin         (bf_fin),
      .bf_store       (bf_store),
      .bf_pay_off     (bf_pay_off),
      .bf_lead_ok     (bf_lead_ok),
      .bf_lead_data   (bf_lead_data),
      .bf_lead        (bf_lead),
      .bf_beat_valid  (bf_beat_valid),
      .bf_beat_ready  (bf_beat_ready),
      .bf_beat_data   (bf_beat_data),
      .bf_beat_keep   (bf_beat_keep),
      .bf_beat_last   (bf_beat_last)
  );

  // ---------------------------------------------------------------------------
  // Error log

  int errors = 0;
  string first_error = "";
  longint cyc = 0;

  function automatic void fail(string msg);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cyc, msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cyc, msg);
  endfunction

  // Ones' complement sum of bytes, byte 0 in the high half of the first word
  function automatic logic [31:0] sum_bytes(const ref byte unsigned b[$], input int from, input int count);
    logic [31:0] acc = 0;
    for (int i = 0; i < count; i += 2) begin
      logic [15:0] word;
      word = {b[from+i], (i + 1 < count) ? b[from+i+1] : 8'h00};
      acc += word;
    end
    return acc;
  endfunction

  function automatic logic [15:0] fold(logic [31:0] value);
    while (value[31:16] != 0) value = value[15:0] + value[31:16];
    return value[15:0];
  endfunction

  function automatic logic [31:0] get32(const ref byte unsigned b[$], input int at);
    return {b[at], b[at+1], b[at+2], b[at+3]};
  endfunction

  function automatic logic [15:0] get16(const ref byte unsigned b[$], input int at);
    return {b[at], b[at+1]};
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration model

  logic [47:0] st_mac[SESSIONS];
  logic [31:0] st_rip[SESSIONS];
  logic [15:0] st_lport[SESSIONS];
  logic [15:0] st_rport[SESSIONS];
  logic [15:0] st_mss[SESSIONS];
  logic [3:0] st_ws[SESSIONS];
  bit st_ots[SESSIONS];
  bit st_osack[SESSIONS];
  bit st_ows[SESSIONS];
  int tb_period[SESSIONS];
  int tb_burst[SESSIONS];

  // Header shadow versions, each with the edge at which it was written
  typedef struct {
    longint edge_at;
    logic [HS_W-1:0] row;
  } hs_version_t;
  hs_version_t hs_hist[SESSIONS][$];
  bit sess_ts_ok[SESSIONS];

  logic [31:0] ts_log[];
  logic [31:0] nsq_model[SESSIONS];
  int inflight_len[SESSIONS];

  // Mirror requests
  bit armed[SESSIONS][RQ_N];
  bit served_wait[SESSIONS][RQ_N];
  longint arm_cyc[SESSIONS][RQ_N];
  longint max_wait = 0;

  // Host DMA
  msg_c host_q[$];
  msg_c taken_q[$];
  msg_c host_exp[$];
  int hd_pos = 0;
  int host_frames_done = 0;
  int host_msgs_pulled = 0;

  // Retransmission buffer
  seg_c segs[SESSIONS][$];
  // Retransmission requests in the order they were made, and the sequence of
  // the head's next lookup as it moves through the head's range
  typedef struct {
    int s;
    logic [31:0] seq;
    logic [31:0] fin;
  } rtq_t;
  rtq_t req_q[$];
  logic [31:0] head_cur;
  int rtq_issued = 0;
  int rtq_lookups = 0;
  int rtq_ranges = 0;
  int rtq_max_depth = 0;
  seg_c rtx_exp[$];
  int rtx_exp_session[$];
  int rr_state = 0;
  longint rr_due = 0;
  seg_c rr_seg;
  int rr_word = 0;
  int rr_gap = 0;
  int rr_recover = 0;
  logic rr_ready_en;

  // rtq_valid to bf_valid with an idle port: the request leaves in the
  // report's cycle and the header is ready 6 cycles later, when the second
  // word of a 4-cycle lookup arrives
  localparam int RTX_LAT_BOUND = 6;

  // Response time of a plain lookup, and lookup hints, one list per session
  localparam int RR_LOOKUP = 4;
  // The buffer keeps one hint, the last one given
  bit hint_any = 0;
  int hint_session;
  logic [31:0] hint_at_seq;
  longint hint_at_cyc;
  int hints_used = 0;
  bit hint_fast = 1;

  // Stale reads: the segment of the current read acknowledged whole or its
  // session released, at a planned cycle after the response
  longint stale_at = -1;
  bit read_rsp = 0;
  bit read_taken = 0;
  bit read_stale_drop = 0;
  longint read_stale_cyc = 0;
  int stale_drops = 0;
  int stale_late = 0;
  int stale_aborts = 0;
  localparam int STALE_PCT = 8;
  bit hold_take = 0;
  int rtx_not_found = 0;
  int rtx_skipped = 0;
  bit rr_skip = 0;
  logic [31:0] rr_una = '0;
  logic [31:0] rr_req_at = '0;
  longint rtq_cyc[SESSIONS];
  // Lookups of one session below the snd_una of its last ACK, while watched
  bit una_watch = 0;
  int una_watch_s;
  logic [31:0] una_watch_seq;
  int una_below = 0;
  longint rtx_lat_max = 0;
  longint rtx_lat_sum = 0;
  int rtx_lat_n = 0;

  // Output stage
  logic out_active;
  logic take_en;
  frame_c cur;
  int frames_by_kind[8];
  int frames_raw = 0;
  int withdrawn = 0;
  bit offered_last = 0;
  longint fields_cyc_by_session[SESSIONS];

  // Pipeline write-back queue
  typedef struct {
    int session;
    longint due;
    int rq;
    bit fp;
  } outcome_t;
  outcome_t oc_q[$];
  int wb_rq;

  // Frame ends at the MAC, one a cycle. The builder's end goes first, because
  // the scheduler takes the first end after its last beat as that frame's own.
  // A write-back waits until its session has had a frame end for it.
  bit bend_pending = 0;
  int bend_session;
  bit bend_count;
  int fend_q[$];
  int busy_drop_q[$];
  int ends_done[SESSIONS];
  int wbs_done[SESSIONS];

  // Held write-backs: every outcome, or those of one session, come late
  bit slow_wb = 0;
  int hold_session = -1;
  int hold_cycles = 0;
  longint hold_wb_cyc = -1;
  longint hold_end_cyc = -1;
  int held_frames = 0;
  longint fin_take_cyc[SESSIONS];
  int dir_fp[$];
  int fp_acks = 0;

  // Next-sequence advances, in wire order
  typedef struct {
    int session;
    int len;
    bit fp;
    logic [31:0] seq;
    longint due;
  } adv_t;
  adv_t adv_q[$];
  adv_t adv_cur;

  // Fast path stand-in
  int fp_phase[SESSIONS];
  int fp_count[SESSIONS];
  logic [31:0] fp_seq[SESSIONS];
  int fp_commits = 0;
  int fp_aborts = 0;
  int fp_reading = -1;
  longint fp_trig_cyc[SESSIONS];
  bit fp_short[SESSIONS];

  // Token buckets
  int tb_takes[SESSIONS];
  int tb_hold = 0;

  // Directed checks, with stimulus queued for the clocked models
  int dir_arm_session[$];
  int dir_arm_rq[$];
  int dir_rtq_session[$];
  logic [31:0] dir_rtq_seq[$];
  logic [31:0] dir_rtq_fin[$];
  bit rtq_gen_on = 1;
  bit cfg_phase = 1;
  bit [SESSIONS-1:0] tb_ack = '0;
  bit [SESSIONS*CTL_W-1:0] tb_ctl = '0;
  bit fast = 0;
  longint rtq_at = 0;
  longint idle_latency = -1;
  longint valid_latency = -1;
  bit trace = 0;
  int trace_s = -1;
  longint trace_from = 0;
  longint trace_until = 0;
  int take_log_session[$];
  int rtx_log_session[$];
  logic [31:0] rtx_log_seq[$];
  int take_log_class[$];
  bit gen_on = 0;

  assign bf_take = take_en && bf_valid && (!out_active || (bf_beat_ready && bf_beat_valid && bf_beat_last));
  // With nothing on its way the output stage may load the first beat in the take cycle
  assign bf_lead = bf_take && !out_active && bf_lead_ok && lead_en;
  assign rr_req_ready = rr_ready_en && (rr_state == 0);

  // ---------------------------------------------------------------------------
  // Shadow and request helpers

  function automatic logic [HS_W-1:0] random_row(int s);
    logic [HS_W-1:0] row = '0;
    row[HS_RCV_NXT+:SEQ_W] = $urandom;
    row[HS_WIN+:16] = $urandom;
    row[HS_TSECR+:TS_W] = $urandom;
    row[HS_TS_OK] = sess_ts_ok[s];
    row[HS_SACK_OK] = $urandom_range(0, 1);
    row[HS_WSCALE+:4] = st_ws[s];
    return row;
  endfunction

  task automatic arm(int s, int rq);
    if (armed[s][rq] || served_wait[s][rq]) return;
    armed[s][rq]   = 1;
    arm_cyc[s][rq] = cyc;
    if (rq == RQ_ACK) tb_ack[s] = 1'b1;
    else begin
      case (rq)
        RQ_SYN:   tb_ctl[s*CTL_W+CTL_SYN] = 1'b1;
        RQ_FIN:   tb_ctl[s*CTL_W+CTL_FIN] = 1'b1;
        RQ_RST:   tb_ctl[s*CTL_W+CTL_RST] = 1'b1;
        RQ_PROBE: tb_ctl[s*CTL_W+CTL_PROBE] = 1'b1;
        default:  tb_ctl[s*CTL_W+CTL_KEEP] = 1'b1;
      endcase
    end
  endtask

  task automatic disarm_mirror(int s, int rq);
    if (rq == RQ_ACK) tb_ack[s] = 1'b0;
    else begin
      case (rq)
        RQ_SYN:   tb_ctl[s*CTL_W+CTL_SYN] = 1'b0;
        RQ_FIN:   tb_ctl[s*CTL_W+CTL_FIN] = 1'b0;
        RQ_RST:   tb_ctl[s*CTL_W+CTL_RST] = 1'b0;
        RQ_PROBE: tb_ctl[s*CTL_W+CTL_PROBE] = 1'b0;
        default:  tb_ctl[s*CTL_W+CTL_KEEP] = 1'b0;
      endcase
    end
  endtask

  function automatic msg_c new_msg(int s, bit raw, int len);
    msg_c m = new;
    m.session = s;
    m.raw = raw;
    m.len = len;
    for (int i = 0; i < len; i++) m.data.push_back(8'($urandom));
    m.sum = fold(sum_bytes(m.data, 0, len));
    return m;
  endfunction

  function automatic int random_len();
    int pick = $urandom_range(0, 99);
    if (pick < 45) return $urandom_range(1, 64);
    if (pick < 85) return $urandom_range(65, 600);
    return $urandom_range(601, 1460);
  endfunction

  task automatic dir_request(int s, logic [31:0] seq, logic [31:0] fin);
    dir_rtq_session.push_back(s);
    dir_rtq_seq.push_back(seq);
    dir_rtq_fin.push_back(fin);
  endtask

  // A single segment, a range over several stored segments, or a sequence
  // below every stored segment
  task automatic issue_rtq(int s, logic [31:0] forced, logic [31:0] forced_fin, bit use_forced);
    logic [31:0] seq;
    logic [31:0] fin;
    if (use_forced) begin
      seq = forced;
      fin = forced_fin;
    end else if ($urandom_range(0, 99) < 85) begin
      int i = $urandom_range(0, segs[s].size() - 1);
      seg_c g = segs[s][i];
      seq = g.seq + 32'($urandom_range(0, g.len - 1));
      fin = seq + 1;
      if ($urandom_range(0, 99) < 40) begin
        int j = $urandom_range(i, segs[s].size() - 1);
        fin = segs[s][j].seq + 32'($urandom_range(1, segs[s][j].len + 200));
        if (fin - seq > 32'h8000_0000 || fin == seq) fin = seq + 1;
      end
    end else begin
      seq = segs[s][0].seq - 32'($urandom_range(100, 5000));
      fin = seq + 1;
      if ($urandom_range(0, 1) == 1) begin
        seg_c g = segs[s][$urandom_range(0, segs[s].size() - 1)];
        fin = g.seq + 32'($urandom_range(1, g.len));
      end
    end
    rtq_valid <= 1'b1;
    rtq_session <= SID_W'(s);
    rtq_seq <= seq;
    rtq_end <= fin;
    if (req_q.size() == 0) head_cur = seq;
    req_q.push_back('{s, seq, fin});
    if (req_q.size() > rtq_max_depth) rtq_max_depth = req_q.size();
    rtq_issued++;
    if (fin - seq > 1) rtq_ranges++;
    rtq_cyc[s] = cyc;
  endtask

  // ---------------------------------------------------------------------------
  // Frame checker, an independent decoder of Ethernet, IPv4 and TCP

  function automatic bit shadow_match(int s, longint at, logic [31:0] ack, logic [15:0] win, bit has_ts,
                                      logic [31:0] tsecr, bit check_ack, bit ts_allowed);
    // Any version current within one cycle of the read is accepted
    for (int i = hs_hist[s].size() - 1; i >= 0; i--) begin
      hs_version_t v = hs_hist[s][i];
      bit current = v.edge_at <= at && (i == hs_hist[s].size() - 1 || hs_hist[s][i+1].edge_at >= at - 1);
      if (!current) continue;
      if (check_ack && v.row[HS_RCV_NXT+:SEQ_W] != ack) continue;
      if (v.row[HS_WIN+:16] != win) continue;
      if (ts_allowed && (v.row[HS_TS_OK] != has_ts)) continue;
      if (has_ts && v.row[HS_TSECR+:TS_W] != tsecr) continue;
      return 1;
    end
    return 0;
  endfunction

  function automatic void check_frame(frame_c f);
    int n = f.bytes.size();
    int s = f.session;
    int eth;
    int ip;
    int tcp;
    int doff;
    int pay;
    logic [7:0] flags;
    logic [7:0] want_flags;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [15:0] win;
    bit has_ts = 0;
    logic [31:0] tsval = 0;
    logic [31:0] tsecr = 0;
    logic [31:0] psum;
    string tag = $sformatf("frame s%0d kind %0d rq %0d", s, f.kind, f.rq);

    if (f.raw) begin
      if (f.msg == null || !f.msg.raw) begin
        fail({tag, ": raw frame without a raw message"});
        return;
      end
      if (n != f.msg.len) fail($sformatf("%s: raw length %0d, expected %0d", tag, n, f.msg.len));
      for (int i = 0; i < n && i < f.msg.len; i++) begin
        if (f.bytes[i] != f.msg.data[i]) begin
          fail($sformatf("%s: raw byte %0d is %02x, expected %02x", tag, i, f.bytes[i], f.msg.data[i]));
          break;
        end
      end
      return;
    end

    // Ethernet
    eth = cfg_vlan_en ? 18 : 14;
    if (n < eth + 40) begin
      fail($sformatf("%s: %0d bytes is too short", tag, n));
      return;
    end
    for (int i = 0; i < 6; i++) begin
      if (f.bytes[i] != st_mac[s][47-8*i-:8]) fail($sformatf("%s: destination MAC byte %0d", tag, i));
      if (f.bytes[6+i] != cfg_port_mac[47-8*i-:8]) fail($sformatf("%s: source MAC byte %0d", tag, i));
    end
    if (cfg_vlan_en) begin
      if (get16(f.bytes, 12) != 16'h8100) fail({tag, ": VLAN TPID"});
      if (get16(f.bytes, 14) != {cfg_vlan_pcp, 1'b0, cfg_vlan_id}) fail({tag, ": VLAN TCI"});
    end
    if (get16(f.bytes, eth - 2) != 16'h0800) fail({tag, ": ethertype"});

    // IPv4
    ip = eth;
    if (f.bytes[ip] != 8'h45 || f.bytes[ip+1] != 8'h00) fail({tag, ": version, IHL or TOS"});
    if (get16(f.bytes, ip + 2) != 16'(n - eth)) fail($sformatf("%s: IP total length %0d for %0d bytes", tag,
                                                             get16(f.bytes, ip + 2), n - eth));
    if (get16(f.bytes, ip + 4) != 0 || get16(f.bytes, ip + 6) != 16'h4000) fail({tag, ": ID or DF"});
    if (f.bytes[ip+8] != 8'd64 || f.bytes[ip+9] != 8'd6) fail({tag, ": TTL or protocol"});
    if (fold(sum_bytes(f.bytes, ip, 20)) != 16'hffff) fail({tag, ": IPv4 header checksum"});
    if (get32(f.bytes, ip + 12) != cfg_port_ip) fail({tag, ": source IP"});
    if (get32(f.bytes, ip + 16) != st_rip[s]) fail({tag, ": destination IP"});

    // TCP
    tcp = ip + 20;
    if (get16(f.bytes, tcp) != st_lport[s] || get16(f.bytes, tcp + 2) != st_rport[s]) fail({tag, ": ports"});
    seq = get32(f.bytes, tcp + 4);
    ack = get32(f.bytes, tcp + 8);
    doff = f.bytes[tcp+12][7:4] * 4;
    flags = f.bytes[tcp+13];
    win = get16(f.bytes, tcp + 14);
    if (f.bytes[tcp+12][3:0] != 0) fail({tag, ": reserved bits"});
    if (get16(f.bytes, tcp + 18) != 0) fail({tag, ": urgent pointer"});
    if (doff < 20 || tcp + doff > n) begin
      fail($sformatf("%s: data offset %0d", tag, doff));
      return;
    end
    psum = sum_bytes(f.bytes, ip + 12, 8) + 32'd6 + 32'(n - tcp) + sum_bytes(f.bytes, tcp, n - tcp);
    if (fold(psum) != 16'hffff) fail({tag, ": TCP checksum"});
    pay = tcp + doff;

    // Options
    if (f.rq == RQ_SYN) begin
      int at = tcp + 20;
      int nops = 0;
      int kinds[$];
      if (doff % 4 != 0) fail({tag, ": SYN options not padded"});
      while (at < tcp + doff) begin
        byte unsigned kind = f.bytes[at];
        if (kind == 1) begin
          nops++;
          at++;
          continue;
        end
        kinds.push_back(kind);
        case (kind)
          2: if (f.bytes[at+1] != 4 || get16(f.bytes, at + 2) != st_mss[s]) fail({tag, ": MSS option"});
          4: if (f.bytes[at+1] != 2) fail({tag, ": SACK-permitted option"});
          8: begin
            if (f.bytes[at+1] != 10) fail({tag, ": timestamps option length"});
            has_ts = 1;
            tsval  = get32(f.bytes, at + 2);
            if (get32(f.bytes, at + 6) != 0) fail({tag, ": SYN TSecr not zero"});
          end
          3: begin
            if (f.bytes[at+1] != 3 || f.bytes[at+2] != {4'd0, st_ws[s]}) fail({tag, ": window scale option"});
            if (f.bytes[at-1] != 1) fail({tag, ": window scale without NOP before it"});
          end
          default: fail($sformatf("%s: unexpected option kind %0d", tag, kind));
        endcase
        if (kind == 0) break;
        at += f.bytes[at+1];
      end
      begin
        int want[$];
        want.push_back(2);
        if (st_osack[s]) want.push_back(4);
        if (st_ots[s]) want.push_back(8);
        if (st_ows[s]) want.push_back(3);
        if (kinds != want) fail({tag, ": SYN option order"});
        if (nops > 3 + (st_ows[s] ? 1 : 0)) fail({tag, ": too many NOPs"});
      end
    end else if (doff == 32) begin
      if (get32(f.bytes, tcp + 20) != 32'h0101080a) fail({tag, ": timestamp option layout"});
      has_ts = 1;
      tsval  = get32(f.bytes, tcp + 24);
      tsecr  = get32(f.bytes, tcp + 28);
    end else if (doff != 20) begin
      fail($sformatf("%s: data offset %0d", tag, doff));
    end
    if (f.rq == RQ_RST && doff != 20) fail({tag, ": RST carries options"});

    // Flags and sequence by request
    case (f.rq)
      RQ_SYN: want_flags = 8'h02;
      RQ_RST: want_flags = 8'h14;
      RQ_FIN: want_flags = 8'h11;
      RQ_HOST, RQ_RTX: want_flags = 8'h18;
      default: want_flags = 8'h10;
    endcase
    if (flags != want_flags) fail($sformatf("%s: flags %02x, expected %02x", tag, flags, want_flags));

    if (f.rq == RQ_RTX) begin
      if (seq != f.seg.seq) fail($sformatf("%s: seq %08x, expected stored %08x", tag, seq, f.seg.seq));
    end else if (f.rq == RQ_PROBE || f.rq == RQ_KEEP) begin
      if (seq != f.nsq_at_take - 1) fail($sformatf("%s: probe seq %08x, nsq %08x", tag, seq, f.nsq_at_take));
    end else if (seq != f.nsq_at_take) begin
      fail($sformatf("%s: seq %08x, expected nsq %08x", tag, seq, f.nsq_at_take));
    end
    if (f.rq == RQ_SYN && ack != 0) fail({tag, ": SYN with an ACK number"});

    // Header shadow fields
    if (!shadow_match(s, f.fields_cyc, ack, win, has_ts && f.rq != RQ_SYN, tsecr, f.rq != RQ_SYN,
                      f.rq != RQ_SYN && f.rq != RQ_RST)) begin
      fail($sformatf("%s: ack %08x win %04x ts %0d tsecr %08x match no shadow row", tag, ack, win, has_ts, tsecr));
    end
    if (has_ts) begin
      // A SYN carries the TSval of its fields step, and every other frame one at
      // most eight cycles older than its take (two ticks of this testbench)
      logic [31:0] early = (f.rq == RQ_SYN) ? ts_log[f.fields_cyc-2] : ts_log[f.take_cyc-8];
      logic [31:0] late = (f.rq == RQ_SYN) ? ts_log[f.fields_cyc] : ts_log[f.take_cyc];
      if (tsval - early > late - early) fail($sformatf("%s: TSval %08x outside %08x..%08x", tag, tsval, early, late));
      if (f.tsval != tsval) fail({tag, ": bf_tsval differs from the frame"});
    end

    // Payload
    begin
      int want_len = 0;
      if (f.rq == RQ_HOST) want_len = f.msg.len;
      if (f.rq == RQ_RTX) want_len = f.seg.len;
      if (n - pay != want_len) fail($sformatf("%s: payload %0d bytes, expected %0d", tag, n - pay, want_len));
      for (int i = 0; i < want_len && pay + i < n; i++) begin
        byte unsigned want = (f.rq == RQ_HOST) ? f.msg.data[i] : f.seg.data[i];
        if (f.bytes[pay+i] != want) begin
          fail($sformatf("%s: payload byte %0d is %02x, expected %02x", tag, i, f.bytes[pay+i], want));
          break;
        end
      end
    end

    // Descriptor
    begin
      logic [TXK_W-1:0] want_kind;
      case (f.rq)
        RQ_HOST: want_kind = TXK_DATA;
        RQ_RTX:  want_kind = TXK_RTX;
        RQ_SYN:  want_kind = TXK_SYN;
        RQ_FIN:  want_kind = TXK_FIN;
        RQ_RST:  want_kind = TXK_RST;
        default: want_kind = TXK_ACK;
      endcase
      if (f.kind != want_kind) fail({tag, ": bf_kind"});
      if (f.seq != seq) fail({tag, ": bf_seq differs from the frame"});
      if (f.ack != ack) fail({tag, ": bf_ack differs from the frame"});
      if (has_ts && f.rq != RQ_SYN && f.tsecr != tsecr) fail({tag, ": bf_tsecr differs from the frame"});
      if (f.len != 16'(n - pay)) fail({tag, ": bf_len"});
      if (f.rel != ((f.rq == RQ_HOST) ? 16'(f.msg.len) : 16'd0)) fail({tag, ": bf_rel"});
      if (f.store != (f.rq == RQ_HOST)) fail({tag, ": bf_store"});
      if (f.fin != (f.rq == RQ_FIN)) fail({tag, ": bf_fin"});
      if (f.pay_off != 7'(pay)) fail($sformatf("%s: bf_pay_off %0d, payload at %0d", tag, f.pay_off, pay));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle models. Every DUT input is driven with a nonblocking assignment,
  // so the DUT samples the values of the cycle that ends at this edge.

  task automatic output_stage();

    if (offered_last && !bf_valid && !(out_active && !bf_take)) withdrawn++;
    offered_last = bf_valid && !bf_take;

    // A retransmission whose read is stale is never offered
    if (bf_valid && bf_kind == TXK_RTX && rr_stale) fail("retransmission offered with a stale read");
    if (fast && bf_valid && bf_kind == TXK_RTX && valid_latency < 0) valid_latency = cyc - rtq_at;

    // A taken frame that a resend withdraws before its first beat goes back to where it
    // came from: a host message to the head of the taken messages, any other request to
    // its mirror, which still holds it
    if (adj_clear >= 0) inflight_len[adj_clear] = 0;
    adj_clear = -1;
    adj_valid <= 1'b0;
    if (bf_withdraw) begin
      if (!out_active || cur.bytes.size() != 0) fail("withdrawal of a frame that is not waiting for its first beat");
      else begin
        withdrawals++;
        if (cur.rq == RQ_HOST) begin
          host_exp.push_front(cur.msg);
        end else begin
          armed[cur.session][cur.rq] = 1;
          served_wait[cur.session][cur.rq] = 0;
        end
        if (!cur.raw && ((cur.rq == RQ_HOST && cur.len != 0) || cur.rq == RQ_FIN)) begin
          adj_valid <= 1'b1;
          adj_session <= SID_W'(cur.session);
          adj_len <= (cur.rq == RQ_HOST) ? cur.len : 16'd1;
          adj_clear = cur.session;
        end
        take_log_session.pop_back();
        take_log_class.pop_back();
        if (cur.raw) frames_raw--;
        else frames_by_kind[cur.kind]--;
      end
      out_active <= 1'b0;
      bf_beat_ready <= 1'b0;
    end

    if (out_active && bf_beat_ready && !bf_withdraw) begin
      // Only a first beat held for the builder hold or a waiting resend may be missing
      if (!bf_beat_valid && !(cur.bytes.size() == 0 && u_dut.u_builder.first_gate)) fail("beat underrun");
      else if (!bf_beat_valid) begin
      end else begin
        if (cur.bytes.size() == 0) begin
          start_log_cyc.push_back(cyc);
          start_log_rq.push_back(cur.rq);
          start_log_session.push_back(cur.session);
        end
        for (int i = 0; i < 8; i++) if (bf_beat_keep[i]) cur.bytes.push_back(bf_beat_data[8*i+:8]);
        if (bf_beat_last) begin
          adv_t a;
          check_frame(cur);
          if (cur.rq == RQ_HOST) host_frames_done++;

          bend_pending = 1;
          bend_session = cur.session;
          bend_count = !cur.raw;

          // Commit at the MAC a little later, then the outcome reaches the pipeline
          if (!cur.raw && (cur.rq == RQ_HOST || cur.rq == RQ_SYN || cur.rq == RQ_FIN)) begin
            a.session = cur.session;
            a.len = (cur.rq == RQ_HOST) ? int'(cur.len) : 1;
            a.fp = 0;
            a.seq = cur.seq;
            a.due = cyc + $urandom_range(1, 3);
            adv_q.push_back(a);
          end
          if (!cur.raw) begin
            outcome_t o;
            o.session = cur.session;
            o.rq = cur.rq;
            o.fp = 0;
            o.due = cyc + outcome_delay(cur.session, 5, 14);
            if (oc_q.size() > 0 && oc_q[$].due >= o.due) o.due = oc_q[$].due + 1;
            oc_q.push_back(o);
          end
        end
      end
    end

    if (bf_valid && bf_take) begin
      int s = int'(bf_session);
      cur = new;
      cur.kind = bf_kind;
      cur.raw = bf_raw;
      cur.session = s;
      cur.seq = bf_seq;
      cur.len = bf_len;
      cur.rel = bf_rel;
      cur.ack = bf_ack;
      cur.tsval = bf_tsval;
      cur.tsecr = bf_tsecr;
      cur.fin = bf_fin;
      cur.store = bf_store;
      cur.pay_off = bf_pay_off;
      cur.take_cyc = cyc;
      cur.fields_cyc = fields_cyc_by_session[s];
      cur.nsq_at_take = nsq_model[s];

      // Match the frame to the request it serves
      if (bf_raw || bf_kind == TXK_DATA) begin
        cur.rq = RQ_HOST;
        if (host_exp.size() == 0) fail("host frame without a taken message");
        else begin
          cur.msg = host_exp.pop_front();
          if (cur.msg.session != s && !cur.msg.raw) fail("host frame for the wrong session");
          if (cur.msg.raw != bf_raw) fail("raw flag differs from the message");
        end
      end else if (bf_kind == TXK_RTX) begin
        cur.rq = RQ_RTX;
        if (rtx_exp.size() == 0) fail("retransmission without a found segment");
        else begin
          cur.seg = rtx_exp.pop_front();
          if (rtx_exp_session.pop_front() != s) fail("retransmission for the wrong session");
        end
        read_taken = 1;
        if (fast) idle_latency = cyc - rtq_at;
        if (cyc - rtq_cyc[s] > rtx_lat_max) rtx_lat_max = cyc - rtq_cyc[s];
        rtx_lat_sum += cyc - rtq_cyc[s];
        rtx_lat_n++;
      end else begin
        case (bf_kind)
          TXK_SYN: cur.rq = RQ_SYN;
          TXK_FIN: cur.rq = RQ_FIN;
          TXK_RST: cur.rq = RQ_RST;
          default: begin
            if (bf_seq == nsq_model[s] - 1) cur.rq = armed[s][RQ_PROBE] ? RQ_PROBE : RQ_KEEP;
            else cur.rq = RQ_ACK;
          end
        endcase
        if (!armed[s][cur.rq]) fail($sformatf("session %0d request %0d served twice or never made", s, cur.rq));
        armed[s][cur.rq] = 0;
        served_wait[s][cur.rq] = 1;
        if (cyc - arm_cyc[s][cur.rq] > max_wait) max_wait = cyc - arm_cyc[s][cur.rq];
      end

      if (!bf_raw && bf_kind != TXK_RTX && sess_busy[s]) fail("frame taken for a busy session");
      if (!bf_raw && bf_kind != TXK_RTX && fp_owed(s))
        fail($sformatf("frame of s%0d taken before its fast-path outcome was written back", s));
      if (s == hold_session && hold_wb_cyc < 0 && !bf_raw && bf_kind != TXK_RTX) held_frames++;
      if (cur.rq == RQ_FIN) fin_take_cyc[s] = cyc;
      if (!bf_raw && (cur.rq == RQ_HOST || cur.rq == RQ_SYN || cur.rq == RQ_FIN)) begin
        inflight_len[s] = (cur.rq == RQ_HOST) ? int'(bf_len) : 1;
      end
      if (bf_lead) begin
        if (bf_raw) fail("a raw frame leads with its first beat");
        start_log_cyc.push_back(cyc);
        start_log_rq.push_back(cur.rq);
        start_log_session.push_back(s);
        for (int i = 0; i < 8; i++) cur.bytes.push_back(bf_lead_data[8*i+:8]);
        leads++;
      end
      take_log_session.push_back(s);
      take_log_class.push_back(class_of(cur.rq));
      if (cur.rq == RQ_RTX && cur.seg != null) begin
        rtx_log_session.push_back(s);
        rtx_log_seq.push_back(cur.seg.seq);
      end
      if (bf_raw) frames_raw++;
      else frames_by_kind[bf_kind]++;
    end

    if (bf_valid && bf_take) out_active <= 1'b1;
    else if (out_active && bf_beat_ready && bf_beat_valid && bf_beat_last) out_active <= 1'b0;

    if ((bf_valid && bf_take) || (out_active && !bf_withdraw && !(bf_beat_ready && bf_beat_valid && bf_beat_last)))
      bf_beat_ready <= fast || $urandom_range(0, 99) < 80;
    else bf_beat_ready <= 1'b0;
    take_en <= !hold_take && (fast || $urandom_range(0, 99) < 60);
    lead_en <= lead_all || $urandom_range(0, 99) < 50;
  endtask

  task automatic pipeline();
    // Apply the write-back of this cycle
    if (wb_valid && wb_src == EVS_TX && wb_rq >= 0 && wb_rq < RQ_N) begin
      int s = int'(wb_session);
      served_wait[s][wb_rq] = 0;
      disarm_mirror(s, wb_rq);
    end

    wb_valid <= 1'b0;
    wb_rq = -1;
    if (oc_q.size() > 0 && oc_q[0].due <= cyc && wbs_done[oc_q[0].session] < ends_done[oc_q[0].session]) begin
      outcome_t o = oc_q.pop_front();
      wbs_done[o.session]++;
      if (o.session == hold_session && o.fp && hold_wb_cyc < 0) hold_wb_cyc = cyc;
      wb_valid <= 1'b1;
      wb_session <= SID_W'(o.session);
      wb_src <= EVS_TX;
      wb_rq = o.rq;
    end else if ($urandom_range(0, 99) < 4) begin
      wb_valid <= 1'b1;
      wb_session <= SID_W'($urandom_range(0, SESSIONS - 1));
      wb_src <= EVS_RX;
    end
  endtask

  task automatic advances();
    // The table moves in the cycle the advance is presented
    if (nsq_adv_valid) begin
      int s = int'(nsq_adv_session);
      if (adv_cur.seq != nsq_model[s])
        fail($sformatf("%s frame of s%0d committed at %08x, table at %08x", adv_cur.fp ? "fast-path" : "builder", s,
                       adv_cur.seq, nsq_model[s]));
      nsq_model[s] += 32'(nsq_adv_len);
      if (adv_cur.fp) begin
        fp_phase[s] = 3;
      end else begin
        inflight_len[s] = 0;
      end
    end

    nsq_adv_valid <= 1'b0;
    if (adv_q.size() > 0 && adv_q[0].due <= cyc) begin
      adv_cur = adv_q.pop_front();
      nsq_adv_valid <= 1'b1;
      nsq_adv_session <= SID_W'(adv_cur.session);
      nsq_adv_len <= 16'(adv_cur.len);
    end
  endtask

  function automatic int outcome_delay(int s, int lo, int hi);
    if (s == hold_session) return hold_cycles;
    if (slow_wb) return $urandom_range(20, 90);
    return $urandom_range(lo, hi);
  endfunction

  // A fast-path outcome of the session is still in the output FIFO or the pipeline
  function automatic bit fp_owed(int s);
    foreach (oc_q[i]) if (oc_q[i].session == s && oc_q[i].fp) return 1;
    return 0;
  endfunction

  task automatic mac_ends();
    // The slot of a fast-path frame frees in the cycle after its end
    while (busy_drop_q.size() > 0) begin
      int s = busy_drop_q.pop_front();
      sess_busy[s] <= 1'b0;
      fp_phase[s] = 0;
    end

    // Frames that never started still report to the strategy, without a frame end
    fo_valid <= $urandom_range(0, 99) < 3;
    fo_session <= SID_W'($urandom_range(0, SESSIONS - 1));
    tx_end <= 1'b0;
    if (bend_pending) begin
      tx_end <= 1'b1;
      if (bend_count) ends_done[bend_session]++;
      bend_pending = 0;
    end else if (fend_q.size() > 0) begin
      int s = fend_q.pop_front();
      tx_end <= 1'b1;
      fo_valid <= 1'b1;
      fo_session <= SID_W'(s);
      ends_done[s]++;
      busy_drop_q.push_back(s);
    end
  endtask

  task automatic fast_path_read();
    // Every cycle the read port is checked against the table plus the
    // builder frame in flight
    int r = int'(nsq_rd_session);
    logic [31:0] want = nsq_model[r] + 32'(inflight_len[r]);
    if (!cfg_phase && nsq_rd_seq != want)
      fail($sformatf("nsq read of s%0d gave %08x, expected %08x", r, nsq_rd_seq, want));
    if (fp_reading >= 0) begin
      if (r != fp_reading) fail("fast-path read port lost its session");
      fp_seq[r] = nsq_rd_seq;
      fp_phase[r] = 1;
      fp_reading = -1;
    end
  endtask

  task automatic fast_path();
    // A trigger raises sess_busy from the next cycle and reads the sequence then
    int r = $urandom_range(0, SESSIONS - 1);
    bit aimed = 0;

    // Some triggers are aimed at the session whose frame the builder is
    // preparing, with a short commit, so that the session is busy and free
    // again before that frame is offered
    if (gen_on && u_dut.u_builder.ps_reg == 4'd3 && u_dut.u_builder.pr_type_reg != 3'd0 &&
        $urandom_range(0, 99) < 20) begin
      r = int'(u_dut.u_builder.pr_session_reg);
      aimed = 1;
    end
    if (dir_fp.size() > 0 && fp_reading < 0 && fp_phase[dir_fp[0]] == 0 &&
        !(u_dut.first_wait && int'(u_dut.stream_session) == dir_fp[0]) &&
        !(bf_valid && bf_take && int'(bf_session) == dir_fp[0])) begin
      r = dir_fp.pop_front();
      aimed = 1;
    end
    // The fast path reads its sequence when its first beat is presented, later than this
    // model does, so no trigger is aimed at a session whose taken frame may still be withdrawn
    if ((aimed || gen_on) && fp_reading < 0 && fp_phase[r] == 0 && (aimed || $urandom_range(0, 999) < 20) &&
        !(u_dut.first_wait && int'(u_dut.stream_session) == r) && !(bf_valid && bf_take && int'(bf_session) == r)) begin
      fp_phase[r] = 4;
      fp_count[r] = aimed ? 0 : $urandom_range(0, 40);
      fp_short[r] = aimed;
      fp_trig_cyc[r] = cyc;
      fp_reading = r;
      sess_busy[r] <= 1'b1;
      nsq_rd_session <= SID_W'(r);
    end else begin
      nsq_rd_session <= SID_W'($urandom_range(0, SESSIONS - 1));
    end

    for (int s = 0; s < SESSIONS; s++) begin
      // A fast-path frame accepted while a builder frame streams goes out after it
      bit behind = out_active && cur.take_cyc <= fp_trig_cyc[s];
      case (fp_phase[s])
        1: begin
          if (fp_count[s] > 0) fp_count[s]--;
          else if (!fp_short[s] && $urandom_range(0, 99) < 30) begin
            outcome_t o;
            fp_aborts++;
            fp_phase[s] = 0;

            // A frame queued behind a builder frame never started and leaves no
            // transmit outcome, and one that started reports in wire order
            if (behind) begin
              sess_busy[s] <= 1'b0;
            end else begin
              fp_phase[s] = 5;
              o.session = s;
              o.rq = -1;
              o.fp = 1;
              o.due = cyc + outcome_delay(s, 5, 12);
              fend_q.push_back(s);
              if (oc_q.size() > 0 && oc_q[$].due >= o.due) o.due = oc_q[$].due + 1;
              oc_q.push_back(o);
            end
          end else if (inflight_len[s] == 0 && !behind) begin
            adv_t a;
            a.session = s;
            a.len = $urandom_range(1, 300);
            a.fp = 1;
            a.seq = fp_seq[s];
            a.due = cyc;
            adv_q.push_back(a);
            fp_phase[s] = 2;
          end
        end
        3: begin
          // The advance was presented in the cycle that just ended
          outcome_t o;
          fp_commits++;
          fp_phase[s] = 5;
          o.session = s;
          o.rq = -1;
          o.fp = 1;
          o.due = cyc + outcome_delay(s, 4, 12);
          fend_q.push_back(s);

          // A committed data frame carries the ACK that the session wanted
          if (armed[s][RQ_ACK]) begin
            armed[s][RQ_ACK] = 0;
            served_wait[s][RQ_ACK] = 1;
            o.rq = RQ_ACK;
            fp_acks++;
          end
          if (s == hold_session) hold_end_cyc = cyc;
          if (oc_q.size() > 0 && oc_q[$].due >= o.due) o.due = oc_q[$].due + 1;
          oc_q.push_back(o);
        end
        default: ;
      endcase
    end
  endtask

  task automatic host_dma();
    if (hm_valid && hm_ready) begin
      msg_c m = host_q.pop_front();
      taken_q.push_back(m);
      host_exp.push_back(m);
    end
    if (hd_valid && hd_ready) begin
      hd_pos += 8;
      if (hd_pos >= taken_q[0].len) begin
        void'(taken_q.pop_front());
        hd_pos = 0;
        host_msgs_pulled++;
      end
    end

    if (host_msgs_pulled < host_frames_done) fail("host frame ended before its payload was pulled");
    // The streaming frame and the prepared one may both have pulled payload
    if (host_msgs_pulled > host_frames_done + 2) fail("host payload pulled ahead of its frame");

    if (gen_on && host_q.size() < 6 && $urandom_range(0, 999) < 15) begin
      if ($urandom_range(0, 99) < 6) host_q.push_back(new_msg($urandom_range(0, SESSIONS - 1), 1, $urandom_range(60, 300)));
      else host_q.push_back(new_msg($urandom_range(0, SESSIONS - 1), 0, random_len()));
    end

    hm_valid <= host_q.size() > 0;
    if (host_q.size() > 0) begin
      hm_session <= SID_W'(host_q[0].session);
      hm_len <= 16'(host_q[0].len);
      hm_sum <= host_q[0].sum;
      hm_raw <= host_q[0].raw;
    end

    hd_valid <= taken_q.size() > 0;
    if (taken_q.size() > 0) begin
      logic [63:0] word = '0;
      logic [ 7:0] keep = '0;
      for (int i = 0; i < 8; i++) begin
        if (hd_pos + i < taken_q[0].len) begin
          word[8*i+:8] = taken_q[0].data[hd_pos+i];
          keep[i] = 1'b1;
        end
      end
      hd_data <= word;
      hd_keep <= keep;
      hd_last <= hd_pos + 8 >= taken_q[0].len;
    end
  endtask

  // A message of a released session comes back on hb_* instead of being sent
  task automatic hand_backs();
    if (hb_valid && hb_ready) begin
      int k = -1;
      foreach (host_exp[i]) if (k < 0 && !host_exp[i].raw && host_exp[i].session == int'(hb_session)) k = i;
      if (k < 0) fail($sformatf("hand-back of s%0d without a taken message", hb_session));
      else begin
        if (host_exp[k].len != int'(hb_len))
          fail($sformatf("hand-back of s%0d with length %0d, message %0d", hb_session, hb_len, host_exp[k].len));
        host_exp.delete(k);
        host_frames_done++;
        hb_count++;
      end
    end
    hb_ready <= $urandom_range(0, 99) < 70;
  endtask

  task automatic rtx_buffer();
    // The cycle whose values were sampled at this edge
    longint now = cyc - 1;
    bit req_fire = rr_req_valid && rr_req_ready;

    rr_rsp_valid <= 1'b0;

    // Words delivered in the cycle just ended, an abort counts after them
    if (rr_state == 2 && rr_data_valid && rr_data_ready) begin
      rr_word++;
      if (rr_data_last) rr_state = 0;
    end

    if (rr_abort) begin
      if (rr_state != 2) fail("rr_abort without an open read");
      if (read_taken) fail("rr_abort of a retransmission that was taken");
      if (!read_stale_drop) fail("rr_abort of a read that is not stale");
      stale_aborts++;
      rr_state = 3;
      rr_recover = fast ? 2 : $urandom_range(1, 2);
    end else if (rr_state == 3) begin
      if (rr_recover > 1) rr_recover--;
      else rr_state = 0;
    end

    if (req_fire) begin
      int s = int'(rr_req_session);
      int delay = RR_LOOKUP;
      seg_c found = null;
      if (req_q.size() == 0) fail($sformatf("rr request s%0d seq %08x was never asked for", s, rr_req_seq));
      else if (req_q[0].s != s || head_cur != rr_req_seq)
        fail($sformatf("rr request s%0d seq %08x out of order, expected s%0d seq %08x", s, rr_req_seq,
                       req_q[0].s, head_cur));
      rtq_lookups++;
      if (una_watch && s == una_watch_s && rr_req_seq - una_watch_seq >= 32'h8000_0000) begin
        una_below++;
        $display("lookup s%0d %08x below snd_una %08x", s, rr_req_seq, una_watch_seq);
      end
      foreach (segs[s][i]) begin
        if (rr_req_seq - segs[s][i].seq < 32'(segs[s][i].len)) found = segs[s][i];
      end
      // The stored segments start at snd_una. A found segment that starts below a
      // request not at snd_una is marked, and the builder must drop it.
      rr_skip = found != null && rr_req_seq != found.seq && rr_req_seq != segs[s][0].seq;
      rr_una = segs[s][0].seq;
      rr_req_at = rr_req_seq;

      // The last hint, if it is for this session and sequence, lets the
      // answer come sooner
      if (hint_fast && hint_any && hint_session == s && hint_at_seq == rr_req_seq) begin
        delay = fast ? 2 : $urandom_range(1, 2);
        hints_used++;
      end
      if (delay == RR_LOOKUP && !fast) delay += $urandom_range(0, 3);

      rr_seg = found;
      rr_state = 1;
      rr_due = now + delay;
      read_rsp = 0;
      read_taken = 0;
      read_stale_drop = 0;
      rr_stale <= 1'b0;
      stale_at = -1;
      if (found != null && !rr_skip) begin
        rtx_exp.push_back(found);
        rtx_exp_session.push_back(s);
        if (gen_on && $urandom_range(0, 99) < STALE_PCT) stale_at = rr_due + $urandom_range(0, 30);
      end else if (found != null) rtx_skipped++;
      else rtx_not_found++;
    end

    // Every hint names the next lookup of the head request
    if (lk_valid) begin
      if (req_q.size() == 0 || req_q[0].s != int'(lk_session) || head_cur != lk_seq)
        fail($sformatf("hint s%0d seq %08x is not the next lookup", lk_session, lk_seq));
      hint_any = 1;
      hint_session = int'(lk_session);
      hint_at_seq = lk_seq;
      hint_at_cyc = now;
    end

    // Response, which may come in the cycle after the request. The head's
    // range goes on from the end of the segment found, from snd_una when
    // nothing was found below it, or the head is served.
    if (rr_state == 1 && rr_due <= cyc) begin
      logic [31:0] una_gap = rr_una - rr_req_at;
      logic [31:0] resume = (una_gap != 0 && !una_gap[31]) ? rr_una : rr_req_at;
      if (req_q.size() != 0) begin
        logic [31:0] nxt = (rr_seg != null) ? rr_seg.seq + 32'(rr_seg.len) : resume;
        logic [31:0] left = req_q[0].fin - nxt;
        bit on = (rr_seg != null) ? rr_seg.len != 0 : resume != rr_req_at;
        if (on && !left[31] && left != 0) head_cur = nxt;
        else begin
          void'(req_q.pop_front());
          if (req_q.size() != 0) head_cur = req_q[0].seq;
        end
      end
      rr_rsp_valid <= 1'b1;
      rr_rsp_found <= rr_seg != null;
      rr_rsp_skip <= rr_seg != null && rr_skip;
      if (rr_seg != null) begin
        rr_rsp_seq <= rr_seg.seq;
        rr_rsp_len <= 16'(rr_seg.len);
        rr_rsp_sum <= rr_seg.sum;
        rr_word = 0;
        rr_state = 2;
        read_rsp = 1;
        rr_gap = fast ? 1 : ($urandom_range(0, 1) == 1) ? $urandom_range(1, 40) : 0;
        if (rr_skip) begin
          read_stale_drop = 1;
          read_stale_cyc = cyc;
        end
      end else begin
        rr_rsp_seq <= resume;
        rr_rsp_len <= '0;
        rr_rsp_sum <= $urandom;
        rr_state = 0;
      end
    end

    // The read turns stale from the planned cycle on. A frame not taken by
    // then must never be, and a frame already taken streams to its end.
    if (read_rsp && !read_stale_drop && stale_at >= 0 && stale_at <= cyc && !rr_stale) begin
      rr_stale <= 1'b1;
      read_stale_cyc = cyc;
      if (read_taken) stale_late++;
      else begin
        read_stale_drop = 1;
        stale_drops++;
        if (rtx_exp.size() != 1) fail($sformatf("stale read with %0d frames expected", rtx_exp.size()));
        else begin
          void'(rtx_exp.pop_back());
          void'(rtx_exp_session.pop_back());
        end
      end
    end

    // The builder drops a stale frame at once, aborting its read if words are
    // still to come
    if (read_stale_drop && rr_state == 2 && cyc - read_stale_cyc > 4)
      fail("stale retransmission kept its read open");

    rr_data_valid <= 1'b0;
    // The first word can lag the response, and the words then come at least
    // one every four cycles on average, which the prefetch rule relies on
    if (rr_state == 2 && rr_gap > 0) rr_gap--;
    else if (rr_state == 2 && (fast || $urandom_range(0, 99) < 60)) begin
      logic [WORD256_W-1:0] word = '0;
      for (int i = 0; i < 32; i++) begin
        if (32 * rr_word + i < rr_seg.len) word[8*i+:8] = rr_seg.data[32*rr_word+i];
      end
      rr_data_valid <= 1'b1;
      rr_data <= word;
      rr_data_last <= 32 * (rr_word + 1) >= rr_seg.len;
    end
    rr_ready_en <= fast || $urandom_range(0, 99) < 70;
  endtask

  task automatic requests();
    if (!cfg_phase) hs_wr_valid <= 1'b0;
    if (hs_wr_valid) begin
      hs_version_t v;
      v.edge_at = cyc;
      v.row = hs_wr_data;
      hs_hist[int'(hs_wr_session)].push_back(v);
    end
    if (cfg_phase) return;
    rtq_valid <= 1'b0;
    while (dir_arm_session.size() > 0) arm(dir_arm_session.pop_front(), dir_arm_rq.pop_front());
    if (dir_rtq_session.size() > 0) begin
      issue_rtq(dir_rtq_session.pop_front(), dir_rtq_seq.pop_front(), dir_rtq_fin.pop_front(), 1);
      rtq_at = cyc + 1;
    end
    if (!gen_on) return;

    if ($urandom_range(0, 99) < 4) begin
      int s = $urandom_range(0, SESSIONS - 1);
      if ($urandom_range(0, 99) < 3) sess_ts_ok[s] = !sess_ts_ok[s];
      hs_wr_valid <= 1'b1;
      hs_wr_session <= SID_W'(s);
      hs_wr_data <= random_row(s);
    end

    if ($urandom_range(0, 999) < 25) begin
      int s = $urandom_range(0, SESSIONS - 1);
      int pick = $urandom_range(0, 99);
      int rq = RQ_ACK;
      if (pick >= 55 && pick < 63) rq = RQ_SYN;
      else if (pick >= 63 && pick < 71) rq = RQ_FIN;
      else if (pick >= 71 && pick < 79) rq = RQ_RST;
      else if (pick >= 79 && pick < 90) rq = RQ_PROBE;
      else if (pick >= 90) rq = RQ_KEEP;
      arm(s, rq);
    end

    if (rtq_gen_on && !rtq_afull && dir_rtq_session.size() == 0 && $urandom_range(0, 999) < 5)
      issue_rtq($urandom_range(0, SESSIONS - 1), 0, 0, 0);
  endtask

  task automatic token_buckets();
    tb_take_valid <= 1'b0;
    if (tb_hold > 0) tb_hold--;
    else if (tb_ok[0]) begin
      // Session 0 takes every token as soon as it appears
      tb_take_valid <= 1'b1;
      tb_take_session <= '0;
      tb_takes[0]++;
      tb_hold = 1;
    end else if ($urandom_range(0, 99) < 2) begin
      int s = $urandom_range(1, SESSIONS - 1);
      if (tb_ok[s]) begin
        tb_take_valid <= 1'b1;
        tb_take_session <= SID_W'(s);
        tb_takes[s]++;
        tb_hold = 1;
      end
    end
    if (tb_period[1] == 0 && !tb_ok[1]) fail("unlimited bucket reports no token");
  endtask

  // ---------------------------------------------------------------------------
  // Clocked models

  bit was_rst = 1;

  always @(posedge clk) begin
    if (rst) begin
      was_rst = 1;
    end else if (was_rst) begin
      // First cycle out of reset
      was_rst = 0;
      if (bf_valid || bf_beat_valid || rr_req_valid || hm_ready || hd_ready || tb_ok[0] != 1'b1)
        fail("outputs not idle in the first cycle after reset");
    end
    if (!rst) begin
      cyc++;
      ts_log[cyc] = ts_now;
      if (cyc % 4 == 0) ts_now <= ts_now + 1;
      if (u_dut.u_builder.ps_reg == 3'd3) fields_cyc_by_session[u_dut.u_builder.pr_session_reg] = cyc;
      if (trace_s >= 0 && cyc > trace_from && cyc < trace_until)
        $display("[%0d] s%0d nsq %08x proj %08x advw %0d owed %0d model %08x infl %0d | adv %0d/%0d/%0d wb %0d/%0d/%0d take %0d/%0d busy %0d fpmark %0d fp %0d last %0d",
                 cyc, trace_s, u_dut.nsq_reg[trace_s], u_dut.proj_reg[trace_s], u_dut.adv_wait_reg[trace_s],
                 u_dut.owed_reg[trace_s], nsq_model[trace_s], inflight_len[trace_s], nsq_adv_valid, nsq_adv_session,
                 nsq_adv_len, wb_valid, wb_session, wb_src, u_dut.take_fire, u_dut.take_session, sess_busy[trace_s],
                 u_dut.fp_mark_reg[trace_s], fp_phase[trace_s], u_dut.last_fire);
      if (trace && init_done && cyc < trace_until)
        $display("[%0d] ps %0d pick %0d/%0d t%0d slot %0d bfv %0d take %0d act %0d rdy %0d bv %0d last %0d rrq %0d/%0d rsp %0d rrd %0d/%0d",
                 cyc, u_dut.u_builder.ps_reg, u_dut.pick_valid_reg, u_dut.pick_session_reg, u_dut.pick_type_reg,
                 u_dut.slot_session, bf_valid, bf_take, out_active, bf_beat_ready, bf_beat_valid, bf_beat_last,
                 rr_req_valid, rr_req_ready, rr_rsp_valid, rr_data_valid, rr_data_ready);
      if (trace_s >= 0 && cyc > trace_from && cyc < trace_until && trace)
        $display("[%0d] rtxq %0d busy %0d pickv %0d pt %0d ps %0d free %0d direct %0d", cyc, u_dut.rtxq_count_reg,
                 u_dut.rtxq_busy_reg,
                 u_dut.pick_valid_reg, u_dut.pick_type_reg, u_dut.u_builder.ps_reg, u_dut.pick_free, u_dut.rtq_direct);
      if (trace_s >= 0 && cyc > trace_from && cyc < trace_until && rtq_valid && int'(rtq_session) == trace_s)
        $display("[%0d] rtq s%0d seq %08x", cyc, trace_s, rtq_seq);
      if (trace_s >= 0 && cyc > trace_from && cyc < trace_until && rr_req_valid && rr_req_ready)
        $display("[%0d] rr_req s%0d seq %08x", cyc, rr_req_session, rr_req_seq);
      if (stream_on && rx_port_last) stream_ends.push_back(cyc);
      fast_path_read();
      output_stage();
      pipeline();
      advances();
      fast_path();
      mac_ends();
      host_dma();
      hand_backs();
      rtx_buffer();
      requests();
      token_buckets();
      mir_ack_now <= tb_ack;
      mir_ctl <= tb_ctl;
      if (cyc >= MAX_CYCLES) begin
        fail("watchdog: test did not finish");
        finish_test();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence

  task automatic finish_test();
    string name;
    $display("frames: data %0d rtx %0d syn %0d fin %0d rst %0d ack %0d raw %0d", frames_by_kind[TXK_DATA],
             frames_by_kind[TXK_RTX], frames_by_kind[TXK_SYN], frames_by_kind[TXK_FIN], frames_by_kind[TXK_RST],
             frames_by_kind[TXK_ACK], frames_raw);
    $display("withdrawn offers %0d, rtx not found %0d, skipped %0d, fast-path commits %0d aborts %0d", withdrawn,
             rtx_not_found, rtx_skipped, fp_commits, fp_aborts);
    $display("taken frames withdrawn for a resend %0d", withdrawals);
    $display("taken frames that led with their first beat %0d", leads);
    $display("rtx request to take: max %0d mean %0d cycles, longest request wait %0d", rtx_lat_max,
             rtx_lat_n > 0 ? rtx_lat_sum / rtx_lat_n : 0, max_wait);
    $display("stale reads: %0d dropped before the take, %0d aborted, %0d after the take", stale_drops, stale_aborts,
             stale_late);
    $display("retransmission requests %0d (%0d ranges), lookups %0d, hints used %0d, deepest queue %0d", rtq_issued,
             rtq_ranges, rtq_lookups, hints_used, rtq_max_depth);
    name = $sformatf("tx_sched_s%0d", SESSIONS);
    if (cfg_vlan_en) name = {name, "_vlan"};
    if (hold_on != 0) name = {name, "_hold"};
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
    $finish;
  endtask

  function automatic bit quiet_now();
    if (host_q.size() != 0 || taken_q.size() != 0 || host_exp.size() != 0) return 0;
    if (oc_q.size() != 0 || adv_q.size() != 0 || rtx_exp.size() != 0 || out_active || rr_state != 0) return 0;
    if (req_q.size() != 0 || dir_rtq_session.size() != 0) return 0;
    if (bf_valid || sess_busy != 0 || bend_pending || fend_q.size() != 0 || busy_drop_q.size() != 0) return 0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (fp_phase[s] != 0) return 0;
      for (int r = 0; r < RQ_N; r++) if (armed[s][r] || served_wait[s][r]) return 0;
    end
    return 1;
  endfunction

  task automatic wait_quiet(string what, int limit);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!quiet_now() && waited < limit);
    if (!quiet_now()) begin
      fail({"did not drain after ", what});
      $display("host %0d/%0d/%0d oc %0d adv %0d rtx_exp %0d out %0d rr %0d bf_valid %0d busy %b ps %0d rrq %0d open %0d",
               host_q.size(), taken_q.size(), host_exp.size(), oc_q.size(), adv_q.size(), rtx_exp.size(), out_active,
               rr_state, bf_valid, sess_busy, u_dut.u_builder.ps_reg, rr_req_valid, u_dut.u_builder.rr_open_reg);
      for (int s = 0; s < SESSIONS; s++) begin
        $display("s%0d rtq %0d fp %0d armed %0d%0d%0d%0d%0d%0d wait %0d%0d%0d%0d%0d%0d", s, req_q.size(),
                 fp_phase[s], armed[s][0], armed[s][1], armed[s][2], armed[s][3], armed[s][4], armed[s][5],
                 served_wait[s][0], served_wait[s][1], served_wait[s][2], served_wait[s][3], served_wait[s][4],
                 served_wait[s][5]);
      end
    end
  endtask

  // Sessions served within one class must follow round robin order
  function automatic void check_order(int from, string what);
    int last_class = -1;
    int descents[4] = '{default: 0};
    int prev[4] = '{default: -1};
    for (int i = from; i < take_log_class.size(); i++) begin
      int c = take_log_class[i];
      int s = take_log_session[i];
      if (c < last_class) fail($sformatf("%s: class %0d served after class %0d", what, c, last_class));
      last_class = c;
      if (prev[c] >= 0 && s <= prev[c]) descents[c]++;
      prev[c] = s;
    end
    for (int c = 0; c < 4; c++) if (descents[c] > 1) fail($sformatf("%s: class %0d not round robin", what, c));
  endfunction

  // Static configuration, header shadow rows and next sequences, one session
  // a cycle. With now set the first write goes out in the cycle after the call.
  task automatic configure(bit now);
    cfg_phase = 1;
    for (int s = 0; s < SESSIONS; s++) begin
      logic [SCFG_W-1:0] cfg;
      cfg = '0;
      cfg[SCFG_LOCAL_PORT+:16] = st_lport[s];
      cfg[SCFG_REMOTE_PORT+:16] = st_rport[s];
      cfg[SCFG_REMOTE_IP+:32] = st_rip[s];
      cfg[SCFG_NH_MAC+:48] = st_mac[s];
      cfg[SCFG_MSS+:16] = st_mss[s];
      cfg[SCFG_OPT_TS] = st_ots[s];
      cfg[SCFG_OPT_SACK] = st_osack[s];
      cfg[SCFG_OPT_WS] = st_ows[s];
      cfg[SCFG_TB_PERIOD+:16] = 16'(tb_period[s]);
      cfg[SCFG_TB_BURST+:8] = 8'(tb_burst[s]);
      cfg[SCFG_VALID] = 1'b1;
      if (!(now && s == 0)) @(posedge clk);
      scfg_valid <= 1'b1;
      scfg_session <= SID_W'(s);
      scfg_data <= cfg;
      hs_wr_valid <= 1'b1;
      hs_wr_session <= SID_W'(s);
      hs_wr_data <= random_row(s);
      nsw_valid <= 1'b1;
      nsw_session <= SID_W'(s);
      nsw_seq <= nsq_model[s];
    end
    @(posedge clk);
    scfg_valid <= 1'b0;
    nsw_valid <= 1'b0;
    hs_wr_valid <= 1'b0;
    @(posedge clk);
    cfg_phase = 0;
  endtask

  // Every model back to idle, as after an engine reset
  task automatic reset_models();
    host_q.delete();
    taken_q.delete();
    host_exp.delete();
    hd_pos = 0;
    host_frames_done = 0;
    host_msgs_pulled = 0;
    rtx_exp.delete();
    rtx_exp_session.delete();
    rr_state = 0;
    stale_at = -1;
    read_rsp = 0;
    read_taken = 0;
    read_stale_drop = 0;
    hold_take = 0;
    oc_q.delete();
    adv_q.delete();
    fend_q.delete();
    busy_drop_q.delete();
    bend_pending = 0;
    dir_arm_session.delete();
    dir_arm_rq.delete();
    dir_rtq_session.delete();
    dir_rtq_seq.delete();
    dir_rtq_fin.delete();
    req_q.delete();
    hint_any = 0;
    fp_reading = -1;
    offered_last = 0;
    wb_rq = -1;
    for (int s = 0; s < SESSIONS; s++) begin
      hs_hist[s].delete();
      inflight_len[s] = 0;
      ends_done[s] = 0;
      wbs_done[s] = 0;
      fp_phase[s] = 0;
      fp_short[s] = 0;
      tb_takes[s] = 0;
      for (int r = 0; r < RQ_N; r++) begin
        armed[s][r] = 0;
        served_wait[s][r] = 0;
      end
    end
    out_active <= 1'b0;
    take_en <= 1'b0;
    bf_beat_ready <= 1'b0;
    tb_ack = '0;
    tb_ctl = '0;
    mir_ack_now <= '0;
    mir_ctl <= '0;
    wb_valid <= 1'b0;
    tx_end <= 1'b0;
    fo_valid <= 1'b0;
    rtq_valid <= 1'b0;
    sess_busy <= '0;
    tb_take_valid <= 1'b0;
    nsq_adv_valid <= 1'b0;
    rr_rsp_valid <= 1'b0;
    rr_data_valid <= 1'b0;
    rr_stale <= 1'b0;
    rr_ready_en <= 1'b0;
    hm_valid <= 1'b0;
    hd_valid <= 1'b0;
    hs_wr_valid <= 1'b0;
    scfg_valid <= 1'b0;
    nsw_valid <= 1'b0;
  endtask

  // A prepared retransmission turns stale while the output stage is held.
  // It must never be offered again, its read is aborted only when words were
  // still to come, and the builder must go on to the next frames, including a
  // retransmission that reuses the word FIFO.
  task automatic stale_case(int s, int seg, bit expect_abort, string what);
    int drops = stale_drops;
    int aborts = stale_aborts;
    int rtx_before = frames_by_kind[TXK_RTX];
    int ack_before = frames_by_kind[TXK_ACK];
    int waited = 0;
    int other = (s + 1) % SESSIONS;

    hold_take = 1;
    repeat (2) @(posedge clk);
    dir_request(s, segs[s][seg].seq, segs[s][seg].seq + 1);
    do begin
      @(posedge clk);
      waited++;
    end while (!(bf_valid && bf_kind == TXK_RTX && (expect_abort || rr_state == 0)) && waited < 400);
    if (waited >= 400) fail({what, ": retransmission never offered"});
    if (expect_abort && rr_state != 2) fail({what, ": read ended before the ACK, so the case tests nothing"});
    repeat (3) @(posedge clk);
    stale_at = cyc;

    // The builder must offer the next frame while the output stage is still held
    repeat (2) @(posedge clk);
    dir_arm_session.push_back(other);
    dir_arm_rq.push_back(RQ_ACK);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(bf_valid && bf_kind == TXK_ACK) && waited < 400);
    if (waited >= 400) fail({what, ": builder held by the stale retransmission"});
    if (stale_drops != drops + 1) fail({what, ": frame was not counted as stale"});
    if (stale_aborts != aborts + (expect_abort ? 1 : 0))
      fail($sformatf("%s: %0d aborts, expected %0d", what, stale_aborts - aborts, expect_abort ? 1 : 0));
    hold_take = 0;

    // A later retransmission of the session plays its own words
    dir_request(s, segs[s][1].seq, segs[s][1].seq + 1);
    wait_quiet(what, 4000);
    if (frames_by_kind[TXK_RTX] != rtx_before + 1) fail({what, ": retransmission count after the stale frame"});
    if (frames_by_kind[TXK_ACK] != ack_before + 1) fail({what, ": ACK count after the stale frame"});
    $display("%s: stale frame dropped, %0d abort", what, stale_aborts - aborts);
  endtask

  // A fast-path frame of session s commits while s wants an ACK and a FIN, and
  // its write-back is held for 60 cycles, as behind a long same-session stall.
  // The frame carries the ACK, so no pure ACK may follow, and nothing but a
  // retransmission of s may be taken before the write-back. The FIN must then
  // wait no longer than a FIN of an idle session waits after its request.
  task automatic held_case(int s, int ref_s);
    longint ref_wait;
    longint held_wait;
    int acks_before = frames_by_kind[TXK_ACK];
    fast = 1;
    fin_take_cyc[ref_s] = -1;
    dir_arm_session.push_back(ref_s);
    dir_arm_rq.push_back(RQ_FIN);
    wait_quiet("the reference FIN", 4000);
    ref_wait = fin_take_cyc[ref_s] - arm_cyc[ref_s][RQ_FIN];
    acks_before = frames_by_kind[TXK_ACK];

    hold_session = s;
    hold_cycles = 60;
    hold_wb_cyc = -1;
    hold_end_cyc = -1;
    held_frames = 0;
    fin_take_cyc[s] = -1;
    dir_fp.push_back(s);
    while (!sess_busy[s]) @(posedge clk);
    dir_arm_session.push_back(s);
    dir_arm_rq.push_back(RQ_ACK);
    dir_arm_session.push_back(s);
    dir_arm_rq.push_back(RQ_FIN);
    wait_quiet("the held write-back", 4000);
    held_wait = fin_take_cyc[s] - hold_wb_cyc;
    $display("held write-back: outcome held %0d cycles, FIN taken %0d cycles after it (idle session: %0d after its request)",
             hold_wb_cyc - hold_end_cyc, held_wait, ref_wait);
    if (hold_end_cyc < 0 || hold_wb_cyc < 0) fail("held write-back case saw no fast-path commit");
    else if (hold_wb_cyc - hold_end_cyc < 50) fail("held write-back came early, so the case tests nothing");
    if (held_frames != 0) fail($sformatf("%0d frames of the held session taken before its write-back", held_frames));
    if (frames_by_kind[TXK_ACK] != acks_before) fail("pure ACK sent for a request that the fast-path frame served");
    if (fin_take_cyc[s] < 0 || ref_wait < 0) fail("held write-back case lost a FIN");
    else if (held_wait > ref_wait + 1)
      fail($sformatf("FIN waited %0d cycles after the write-back, an idle session waits %0d", held_wait, ref_wait));
    hold_session = -1;
    fast = 0;
  endtask

  // Requests of two sessions on consecutive cycles: a range over three stored
  // segments of a, a single segment of b, a single segment of a. They must be
  // resent in that order, the range segment by segment.
  task automatic order_case(int a, int b);
    int from = rtx_log_session.size();
    int want_s[$];
    logic [31:0] want_seq[$];
    dir_request(a, segs[a][1].seq, segs[a][3].seq + 1);
    dir_request(b, segs[b][2].seq, segs[b][2].seq + 1);
    dir_request(a, segs[a][0].seq, segs[a][0].seq + 1);
    for (int k = 1; k <= 3; k++) begin
      want_s.push_back(a);
      want_seq.push_back(segs[a][k].seq);
    end
    want_s.push_back(b);
    want_seq.push_back(segs[b][2].seq);
    want_s.push_back(a);
    want_seq.push_back(segs[a][0].seq);
    wait_quiet("the request order case", 6000);
    if (rtx_log_session.size() - from != want_s.size()) begin
      fail($sformatf("request order case: %0d resends, expected %0d", rtx_log_session.size() - from, want_s.size()));
      for (int i = from; i < rtx_log_session.size(); i++)
        $display("  resend s%0d %08x", rtx_log_session[i], rtx_log_seq[i]);
      foreach (want_s[i]) $display("  wanted s%0d %08x", want_s[i], want_seq[i]);
    end else begin
      foreach (want_s[i]) begin
        if (rtx_log_session[from+i] != want_s[i] || rtx_log_seq[from+i] != want_seq[i])
          fail($sformatf("request order case: resend %0d is s%0d %08x, expected s%0d %08x", i,
                         rtx_log_session[from+i], rtx_log_seq[from+i], want_s[i], want_seq[i]));
      end
    end
    $display("request order case: %0d resends", rtx_log_session.size() - from);
  endtask

  // Ranges that resume. The first starts below snd_una, where nothing is stored,
  // and must go on from snd_una with segments 0 and 1. The second starts inside
  // segment 1, which the range before it sent whole, and must resend segments 2
  // and 3 only.
  task automatic resume_case(int s);
    int from = rtx_log_session.size();
    logic [31:0] want_seq[$];
    dir_request(s, segs[s][0].seq - 32'd300, segs[s][1].seq + 1);
    dir_request(s, segs[s][1].seq + 32'd5, segs[s][3].seq + 1);
    for (int k = 0; k <= 3; k++) want_seq.push_back(segs[s][k].seq);
    wait_quiet("the range resume case", 6000);
    if (rtx_log_session.size() - from != want_seq.size()) begin
      fail($sformatf("range resume case: %0d resends, expected %0d", rtx_log_session.size() - from, want_seq.size()));
      for (int i = from; i < rtx_log_session.size(); i++)
        $display("  resend s%0d %08x", rtx_log_session[i], rtx_log_seq[i]);
      foreach (want_seq[i]) $display("  wanted s%0d %08x", s, want_seq[i]);
    end else begin
      foreach (want_seq[i]) begin
        if (rtx_log_session[from+i] != s || rtx_log_seq[from+i] != want_seq[i])
          fail($sformatf("range resume case: resend %0d is s%0d %08x, expected s%0d %08x", i,
                         rtx_log_session[from+i], rtx_log_seq[from+i], s, want_seq[i]));
      end
    end
    $display("range resume case: %0d resends", rtx_log_session.size() - from);
  endtask

  // Requests on consecutive cycles, each from segment first[i] to segment
  // last[i] of session req_s[i]. Every segment must be resent once, in the
  // order of the requests.
  task automatic burst_case(string what, int req_s[$], int first[$], int last[$]);
    int from = rtx_log_session.size();
    int want_s[$];
    logic [31:0] want_seq[$];
    foreach (req_s[i]) begin
      int s = req_s[i];
      dir_request(s, segs[s][first[i]].seq, segs[s][last[i]].seq + 1);
      for (int k = first[i]; k <= last[i]; k++) begin
        want_s.push_back(s);
        want_seq.push_back(segs[s][k].seq);
      end
    end
    wait_quiet(what, 8000);
    if (rtx_log_session.size() - from != want_s.size()) begin
      fail($sformatf("%s: %0d resends, expected %0d", what, rtx_log_session.size() - from, want_s.size()));
      for (int i = from; i < rtx_log_session.size(); i++)
        $display("  resend s%0d %08x", rtx_log_session[i], rtx_log_seq[i]);
    end else begin
      foreach (want_s[i]) begin
        if (rtx_log_session[from+i] != want_s[i] || rtx_log_seq[from+i] != want_seq[i])
          fail($sformatf("%s: resend %0d is s%0d %08x, expected s%0d %08x", what, i, rtx_log_session[from+i],
                         rtx_log_seq[from+i], want_s[i], want_seq[i]));
      end
    end
    $display("%s: %0d resends", what, rtx_log_session.size() - from);
  endtask

  // The output stage holds, so the queue fills with single-segment requests of
  // every session on consecutive cycles until rtq_afull rises. As many more
  // follow as the execute stages can still have in flight. None may be lost,
  // and all go out in request order once the output stage takes again.
  task automatic afull_case();
    int from = rtx_log_session.size();
    int want_s[$];
    logic [31:0] want_seq[$];
    int n = 0;
    int waited = 0;
    hold_take = 1;
    while (!rtq_afull && waited < 200) begin
      int s = n % SESSIONS;
      seg_c g = segs[s][n % 4];
      dir_request(s, g.seq, g.seq + 1);
      want_s.push_back(s);
      want_seq.push_back(g.seq);
      n++;
      waited++;
      @(posedge clk);
    end
    if (!rtq_afull) fail("rtq_afull never rose");
    for (int k = 0; k < RTQ_AHEAD - 2; k++) begin
      int s = n % SESSIONS;
      seg_c g = segs[s][n % 4];
      dir_request(s, g.seq, g.seq + 1);
      want_s.push_back(s);
      want_seq.push_back(g.seq);
      n++;
    end
    repeat (RTQ_AHEAD + 4) @(posedge clk);
    if (u_dut.rtxq_count_reg > RTQ_DEPTH) fail("request queue overflow");
    $display("queue full case: rtq_afull after %0d requests, %0d in all, %0d queued", n - (RTQ_AHEAD - 2), n,
             u_dut.rtxq_count_reg);
    hold_take = 0;
    wait_quiet("the queue full case", 20000);
    if (rtx_log_session.size() - from != n)
      fail($sformatf("queue full case: %0d resends, expected %0d", rtx_log_session.size() - from, n));
    else begin
      foreach (want_s[i]) begin
        if (rtx_log_session[from+i] != want_s[i] || rtx_log_seq[from+i] != want_seq[i])
          fail($sformatf("queue full case: resend %0d is s%0d %08x, expected s%0d %08x", i,
                         rtx_log_session[from+i], rtx_log_seq[from+i], want_s[i], want_seq[i]));
      end
    end
  endtask

  // An ACK moves snd_una of s to segment 2 while three requests of s wait behind
  // a resend of another session that the output stage holds: a range over
  // segments 0 and 1, the single segment 1, and a range from segment 0 to
  // segment 3. The ACK covers the first two whole and the third goes on from
  // segment 2, so the resends are the other session's segment and segments 2
  // and 3 of s, and no lookup of s names a sequence below snd_una.
  task automatic ack_trim_case(int s, int other);
    int from = rtx_log_session.size();
    int waited = 0;
    seg_c kept[$] = segs[s];
    logic [31:0] una = segs[s][2].seq;
    int want_s[$] = '{other, s, s};
    logic [31:0] want_seq[$] = '{segs[other][1].seq, segs[s][2].seq, segs[s][3].seq};

    hold_take = 1;
    dir_request(other, segs[other][1].seq, segs[other][1].seq + 1);
    dir_request(s, segs[s][0].seq, segs[s][2].seq);
    dir_request(s, segs[s][1].seq, segs[s][1].seq + 1);
    dir_request(s, segs[s][0].seq, segs[s][3].seq + 1);
    do begin
      @(posedge clk);
      waited++;
    end while (!(bf_valid && bf_kind == TXK_RTX && dir_rtq_session.size() == 0 && u_dut.rtxq_count_reg == 3) &&
               waited < 400);
    if (waited >= 400) fail("ACK trim case: the other session's resend was never offered");
    if (u_dut.rtxq_busy_reg || u_dut.pick_valid_reg) fail("ACK trim case: the head was picked behind a held frame");

    // The ACK, and the buffer and queue as it leaves them
    una_valid <= 1'b1;
    una_session <= SID_W'(s);
    una_seq <= una;
    segs[s] = segs[s][2:$];
    for (int i = req_q.size() - 1; i >= 0; i--) begin
      if (req_q[i].s != s) continue;
      if (una - req_q[i].fin < 32'h8000_0000) req_q.delete(i);
      else if (req_q[i].seq - una >= 32'h8000_0000) req_q[i].seq = una;
    end
    if (req_q.size() != 0) head_cur = req_q[0].seq;
    una_watch = 1;
    una_watch_s = s;
    una_watch_seq = una;
    @(posedge clk);
    una_valid <= 1'b0;
    repeat (4) @(posedge clk);
    hold_take = 0;
    wait_quiet("the ACK trim case", 6000);
    una_watch = 0;
    segs[s] = kept;

    if (una_below != 0) fail($sformatf("ACK trim case: %0d lookups below snd_una", una_below));
    if (rtx_log_session.size() - from != want_s.size()) begin
      fail($sformatf("ACK trim case: %0d resends, expected %0d", rtx_log_session.size() - from, want_s.size()));
      for (int i = from; i < rtx_log_session.size(); i++)
        $display("  resend s%0d %08x", rtx_log_session[i], rtx_log_seq[i]);
    end else begin
      foreach (want_s[i]) begin
        if (rtx_log_session[from+i] != want_s[i] || rtx_log_seq[from+i] != want_seq[i])
          fail($sformatf("ACK trim case: resend %0d is s%0d %08x, expected s%0d %08x", i, rtx_log_session[from+i],
                         rtx_log_seq[from+i], want_s[i], want_seq[i]));
      end
    end
    $display("ACK trim case: %0d resends, %0d lookups below snd_una", rtx_log_session.size() - from, una_below);
  endtask

  // A release of a session whose message is prepared and offered while a second waits in
  // staging: neither is sent, both are drained and handed back with their lengths
  task automatic release_case(int s);
    int hb_before = hb_count;
    int data_before = frames_by_kind[TXK_DATA];
    int waited = 0;
    hold_take = 1;
    host_q.push_back(new_msg(s, 0, 300));
    do begin
      @(posedge clk);
      waited++;
    end while (!(bf_valid && int'(bf_session) == s) && waited < 400);
    if (!(bf_valid && int'(bf_session) == s)) fail("release case: the first message was never offered");
    host_q.push_back(new_msg(s, 0, 200));
    repeat (8) @(posedge clk);
    srel_valid <= 1'b1;
    srel_session <= SID_W'(s);
    @(posedge clk);
    srel_valid <= 1'b0;
    mir_closed[s] <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (bf_valid && int'(bf_session) == s) fail("release case: a frame of the released session was offered");
    end while (hb_count < hb_before + 2 && waited < 2000);
    $display("release: %0d messages of the released session handed back, the last %0d cycles after the release",
             hb_count - hb_before, waited);
    if (hb_count != hb_before + 2) fail("release case: the two messages were not both handed back");
    hold_take = 0;
    repeat (4) @(posedge clk);
    mir_closed[s] <= 1'b0;
    wait_quiet("the release case", 4000);
    if (frames_by_kind[TXK_DATA] != data_before) fail("release case: a message of the released session was sent");
  endtask

  // Builder hold, directed. A pure ACK whose ACK number is not snd_una holds nothing, not
  // even in its preview cycle, and one whose ACK number is snd_una holds from that cycle. A
  // host message taken in the cycle before such a preview has not presented its first beat
  // when the preview comes, so the resend that the ACK reveals goes ahead of it.
  task automatic hold_cases();
    int s = 0;
    int h = 1 % SESSIONS;
    logic [31:0] una = segs[s][1].seq;
    int waited = 0;
    int from;
    longint rtx_start = -1;
    longint host_start = -1;

    fast = 1;
    lead_all = 1;
    hold_take = 1;
    dir_row_session = s;
    dir_row_una = una;
    dir_row_req = 1;
    host_q.push_back(new_msg(h, 0, 1000));
    do begin
      @(posedge clk);
      waited++;
    end while (!(bf_valid && bf_kind == TXK_DATA && int'(bf_session) == h) && waited < 400);
    if (waited >= 400) fail("hold case: host message never offered");

    dir_look_session = s;
    dir_look_ack = una + 32'd7;
    dir_look_cand = 0;
    dir_look_offered = 1;
    dir_look_req = 1;
    repeat (4) @(posedge clk);
    dir_look_ack = una;
    dir_look_cand = 1;
    dir_look_req = 1;
    repeat (4) @(posedge clk);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(bf_valid && !u_dut.bhold) && waited < 400);
    if (waited >= 400) fail("hold case: host message not offered again after the hold");

    // The message is taken in the cycle before the preview, then the resend is requested
    from = start_log_cyc.size();
    dir_look_offered = 0;
    dir_look_req = 1;
    hold_take = 0;
    repeat (6) @(posedge clk);
    valid_latency = -1;
    idle_latency = -1;
    dir_request(s, segs[s][1].seq, segs[s][1].seq + 1);
    wait_quiet("the resend behind a message taken before the preview", 4000);
    // The withdrawal must cost the resend nothing against an idle port
    $display("hold case: rtq_valid to bf_valid of the resend behind the withdrawn message %0d cycles (bound %0d), to bf_take %0d",
             valid_latency, RTX_LAT_BOUND, idle_latency);
    if (valid_latency < 0) fail("hold case: the resend was never offered");
    else if (valid_latency > RTX_LAT_BOUND)
      fail($sformatf("hold case: rtq_valid to bf_valid of the resend took %0d cycles, bound %0d", valid_latency,
                     RTX_LAT_BOUND));
    for (int i = from; i < start_log_cyc.size(); i++) begin
      if (start_log_rq[i] == RQ_RTX && start_log_session[i] == s && rtx_start < 0) rtx_start = start_log_cyc[i];
      if (start_log_rq[i] == RQ_HOST && start_log_session[i] == h && host_start < 0) host_start = start_log_cyc[i];
    end
    if (dir_look_checks != 3) fail($sformatf("hold case: %0d previews checked, 3 sent", dir_look_checks));
    if (rtx_start < 0 || host_start < 0) fail("hold case: the resend or the message never started");
    else if (host_start < rtx_start)
      fail($sformatf("hold case: message taken before the preview started at %0d, ahead of the resend at %0d",
                     host_start, rtx_start));
    $display("hold case: resend started at %0d, the message taken before the preview at %0d", rtx_start, host_start);
    lead_all = 0;
    fast = 0;
  endtask

  // Builder hold lifted under a stream of candidate ACKs. A host message of session h waits
  // while pure ACKs of session s whose ACK number is snd_una arrive every period cycles,
  // previewed lead cycles before their last beat. The hold reaches its length limit and
  // is lifted, but the message may only start where its first beat is on the wire by the
  // last beat of every candidate, so it must not start from one candidate's last beat to
  // 20 cycles after it. With lead 3 and period 12 an earlier candidate is always waiting
  // for its outcome, so the message waits for the stream to end. With lead 10 and period
  // 30 the message must start under the lift, while the stream goes on.
  task automatic lift_case(int period, int lead, int count, bit start_in_stream);
    int s = 0;
    int h = 1 % SESSIONS;
    int waited = 0;
    int from;
    longint stream_stop;
    longint host_start = -1;
    string what = $sformatf("lift case, ACKs %0d cycles apart previewed %0d before their last beat", period, lead);

    fast = 1;
    hold_take = 1;
    dir_row_session = s;
    dir_row_una = segs[s][1].seq;
    dir_row_req = 1;
    host_q.push_back(new_msg(h, 0, 1000));
    do begin
      @(posedge clk);
      waited++;
    end while (!(bf_valid && bf_kind == TXK_DATA && int'(bf_session) == h) && waited < 400);
    if (waited >= 400) fail({what, ": host message never offered"});

    from = start_log_cyc.size();
    stream_ends = {};
    stream_session = s;
    stream_ack = segs[s][1].seq;
    stream_period = period;
    stream_lead = lead;
    stream_phase = 0;
    stream_on = 1;
    repeat (4) @(posedge clk);
    hold_take = 0;
    repeat (period * count - 4) @(posedge clk);
    stream_on = 0;
    stream_stop = cyc;
    wait_quiet(what, 4000);

    for (int i = from; i < start_log_cyc.size(); i++)
      if (start_log_rq[i] == RQ_HOST && start_log_session[i] == h && host_start < 0) host_start = start_log_cyc[i];
    if (host_start < 0) fail({what, ": the message never started"});
    foreach (stream_ends[i])
      if (host_start >= stream_ends[i] && host_start <= stream_ends[i] + 20)
        fail($sformatf("%s: message started at %0d, %0d cycles after the last beat of a candidate at %0d", what,
                       host_start, host_start - stream_ends[i], stream_ends[i]));
    // The hold starts with the first preview
    if (stream_ends.size() == 0 || host_start - (stream_ends[0] - lead) < 64)
      fail($sformatf("%s: message started %0d cycles after the first preview, under the length limit", what,
                     stream_ends.size() ? host_start - (stream_ends[0] - lead) : -1));
    if (start_in_stream && host_start > stream_stop)
      fail($sformatf("%s: message started at %0d, after the stream ended at %0d", what, host_start, stream_stop));
    $display("%s: %0d candidates, message started %0d cycles after the first one's last beat, stream ended at +%0d",
             what, stream_ends.size(), stream_ends.size() ? host_start - stream_ends[0] : -1,
             stream_ends.size() ? stream_stop - stream_ends[0] : -1);
    fast = 0;
  endtask

  // Builder hold with a request or host message of another session arriving from 8 cycles
  // before to 3 cycles after the resend request. That frame is prepared and held, picked and not yet taken, or
  // still waiting in its class when the resend request comes, and in every phase the resend
  // must be offered as soon as on an idle port.
  task automatic arm_other(int s, int rq);
    if (rq == RQ_HOST) host_q.push_back(new_msg(s, 0, 200));
    else begin
      dir_arm_session.push_back(s);
      dir_arm_rq.push_back(rq);
    end
  endtask

  task automatic beside_cases(int rq);
    string names[RQ_HOST+1] = '{"ACK", "SYN", "FIN", "RST", "probe", "keepalive", "host message"};
    int s = 0;
    int other = 2 % SESSIONS;
    int worst = -1;
    int worst_lead = 0;
    string lats = "";
    fast = 1;
    for (int lead = 8; lead >= -3; lead--) begin
      dir_row_session = s;
      dir_row_una = segs[s][1].seq;
      dir_row_req = 1;
      repeat (2) @(posedge clk);
      dir_look_session = s;
      dir_look_ack = segs[s][1].seq;
      dir_look_cand = 1;
      dir_look_offered = 0;
      dir_look_req = 1;
      repeat (3) @(posedge clk);
      valid_latency = -1;
      if (lead > 0) begin
        arm_other(other, rq);
        repeat (lead) @(posedge clk);
      end
      dir_request(s, segs[s][1].seq, segs[s][1].seq + 1);
      if (lead <= 0) begin
        repeat (-lead) @(posedge clk);
        arm_other(other, rq);
      end
      wait_quiet("the resend beside another request", 4000);
      lats = {lats, $sformatf(" %0d", valid_latency)};
      if (valid_latency < 0) fail($sformatf("%s beside a resend, armed %0d cycles ahead: the resend was never offered",
                                            names[rq], lead));
      if (valid_latency > worst) begin
        worst = int'(valid_latency);
        worst_lead = lead;
      end
    end
    $display("hold case, %s of another session armed 8 to -3 cycles ahead of the resend request: rtq_valid to bf_valid%s",
             names[rq], lats);
    if (worst > RTX_LAT_BOUND)
      fail($sformatf("hold case: rtq_valid to bf_valid took %0d cycles with a %s armed %0d cycles ahead, bound %0d",
                     worst, names[rq], worst_lead, RTX_LAT_BOUND));
    fast = 0;
  endtask

  task automatic run_test();
    int vlan = 0;
    void'($value$plusargs("vlan=%d", vlan));
    void'($value$plusargs("hold=%d", hold_on));
    trace = $value$plusargs("trace=%d", trace_until);
    void'($value$plusargs("trace_s=%d", trace_s));
    void'($value$plusargs("trace_from=%d", trace_from));
    if (trace_s >= 0 && trace_from > 0) trace = $test$plusargs("pend");
    ts_log = new[MAX_CYCLES + 8];

    // Reset values of every driven input
    init_done = 1'b0;
    cfg_port_mac = {$urandom, $urandom} & 48'hfeff_ffff_ffff;
    cfg_port_ip = $urandom;
    cfg_vlan_en = vlan != 0;
    cfg_vlan_id = 12'($urandom);
    cfg_vlan_pcp = 3'($urandom);
    scfg_valid = 0;
    scfg_session = '0;
    scfg_data = '0;
    hs_wr_valid = 0;
    hs_wr_session = '0;
    hs_wr_data = '0;
    ts_now = 32'hffff_f000 + $urandom_range(0, 255);
    mir_est = '1;
    mir_closed = '0;
    srel_valid = 0;
    srel_session = '0;
    una_valid = 0;
    una_session = '0;
    una_seq = '0;
    hb_ready = 1;
    mir_ack_now = '0;
    mir_ctl = '0;
    mir_mss = '0;
    wb_valid = 0;
    wb_session = '0;
    wb_src = '0;
    rtq_valid = 0;
    rtq_session = '0;
    rtq_seq = '0;
    rtq_end = '0;
    sess_busy = '0;
    tb_take_valid = 0;
    tb_take_session = '0;
    nsw_valid = 0;
    nsw_session = '0;
    nsw_seq = '0;
    nsq_rd_session = '0;
    nsq_adv_valid = 0;
    nsq_adv_session = '0;
    nsq_adv_len = '0;
    rr_rsp_valid = 0;
    rr_rsp_found = 0;
    rr_rsp_skip = 0;
    rr_rsp_seq = '0;
    rr_rsp_len = '0;
    rr_rsp_sum = '0;
    rr_data_valid = 0;
    rr_data = '0;
    rr_data_last = 0;
    rr_stale = 0;
    rr_ready_en = 0;
    hm_valid = 0;
    hm_session = '0;
    hm_len = '0;
    hm_sum = '0;
    hm_raw = 0;
    hd_valid = 0;
    hd_data = '0;
    hd_keep = '0;
    hd_last = 0;
    bf_beat_ready = 0;
    tx_end = 0;
    fo_valid = 0;
    fo_session = '0;
    out_active = 0;
    take_en = 0;
    wb_rq = -1;

    for (int s = 0; s < SESSIONS; s++) begin
      logic [31:0] base = $urandom;
      st_mac[s] = {$urandom, $urandom};
      st_rip[s] = $urandom;
      st_lport[s] = 16'($urandom);
      st_rport[s] = 16'($urandom);
      st_mss[s] = 16'($urandom_range(536, 1460));
      st_ws[s] = 4'($urandom_range(0, 14));
      st_ots[s] = $urandom_range(0, 1);
      st_osack[s] = $urandom_range(0, 1);
      st_ows[s] = $urandom_range(0, 1);
      sess_ts_ok[s] = $urandom_range(0, 1);
      tb_period[s] = (s == 0) ? 300 : (s == 1) ? 0 : $urandom_range(64, 2000);
      tb_burst[s] = (s == 0) ? 3 : $urandom_range(1, 8);
      nsq_model[s] = $urandom;
      ends_done[s] = 0;
      wbs_done[s] = 0;
      inflight_len[s] = 0;
      fp_phase[s] = 0;
      tb_takes[s] = 0;
      fields_cyc_by_session[s] = 0;
      for (int r = 0; r < RQ_N; r++) begin
        armed[s][r] = 0;
        served_wait[s][r] = 0;
      end
      // Stored segments, contiguous from a random sequence that may wrap. The
      // last one is long enough to keep its read open behind a full word FIFO.
      for (int i = 0; i < 4; i++) begin
        seg_c g = new;
        g.seq = base;
        g.len = (i == 0) ? $urandom_range(1, 40) : (i == 3) ? $urandom_range(700, 1460) : random_len();
        for (int k = 0; k < g.len; k++) g.data.push_back(8'($urandom));
        g.sum = fold(sum_bytes(g.data, 0, g.len));
        segs[s].push_back(g);
        base += 32'(g.len);
      end
    end

    repeat (5) @(posedge clk);
    rst <= 1'b0;

    configure(0);

    // Directed: one request of each class at once, released by init_done
    dir_request(0, segs[0][1].seq + 1, segs[0][1].seq + 1 + 1);
    for (int s = 1; s < 7; s++) begin
      dir_arm_session.push_back(s);
    end
    dir_arm_rq.push_back(RQ_PROBE);
    dir_arm_rq.push_back(RQ_RST);
    dir_arm_rq.push_back(RQ_SYN);
    dir_arm_rq.push_back(RQ_FIN);
    dir_arm_rq.push_back(RQ_ACK);
    dir_arm_rq.push_back(RQ_ACK);
    host_q.push_back(new_msg(7, 0, 100));
    repeat (4) @(posedge clk);
    init_done <= 1'b1;
    wait_quiet("the class order check", 4000);
    check_order(0, "class order");

    // Directed: two sessions ask for an ACK, then every session does, and
    // round robin must start after the last session served
    for (int round = 0; round < 2; round++) begin
      int from = take_log_session.size();
      int asked = 0;
      for (int s = 0; s < SESSIONS; s++) begin
        if (round == 1 || s == 2 || s == 5) begin
          dir_arm_session.push_back(s);
          dir_arm_rq.push_back(RQ_ACK);
          asked++;
        end
      end
      wait_quiet("an ACK round", 4000);
      if (take_log_session.size() - from != asked) fail("ACK round lost a request");
      check_order(from, "ACK round");
      if (round == 1 && take_log_session[from] != (take_log_session[from-1] + 1) % SESSIONS)
        fail("round robin did not continue after the last session served");
    end

    // Directed: retransmission latency with the port idle and an output stage
    // that takes at once, first with a plain lookup, then with one that the
    // hint has started
    fast = 1;
    hint_fast = 0;
    repeat (4) @(posedge clk);
    dir_request(1 % SESSIONS, segs[1%SESSIONS][2].seq, segs[1%SESSIONS][2].seq + 1);
    wait_quiet("the latency check", 4000);
    $display("retransmission request to bf_take with the port idle: %0d cycles", idle_latency);
    $display("retransmission rtq_valid to bf_valid, %0d-cycle lookup: %0d cycles (bound %0d)", RR_LOOKUP,
             valid_latency, RTX_LAT_BOUND);
    if (idle_latency < 0 || valid_latency < 0) fail("latency check saw no retransmission");
    else if (valid_latency > RTX_LAT_BOUND)
      fail($sformatf("rtq_valid to bf_valid took %0d cycles, bound %0d", valid_latency, RTX_LAT_BOUND));
    hint_fast = 1;
    valid_latency = -1;
    dir_request(1 % SESSIONS, segs[1%SESSIONS][3].seq, segs[1%SESSIONS][3].seq + 1);
    wait_quiet("the latency check with the hint", 4000);
    fast = 0;
    $display("retransmission rtq_valid to bf_valid, 2-cycle hinted lookup: %0d cycles (bound %0d)", valid_latency,
             RTX_LAT_BOUND);
    if (valid_latency < 0) fail("hinted latency check saw no retransmission");
    else if (valid_latency > RTX_LAT_BOUND)
      fail($sformatf("hinted rtq_valid to bf_valid took %0d cycles, bound %0d", valid_latency, RTX_LAT_BOUND));

    // DR-20: the segment is acknowledged while its frame waits behind
    // fast-path frames with words still to come, then the session of a short
    // segment is released after its last word is in
    stale_case(2 % SESSIONS, 3, 1, "ACK behind fast-path frames");
    stale_case(3 % SESSIONS, 0, 0, "release after the last word");

    order_case(4 % SESSIONS, 5 % SESSIONS);
    resume_case(6 % SESSIONS);
    burst_case("one-session burst", '{6 % SESSIONS, 6 % SESSIONS, 6 % SESSIONS}, '{2, 0, 1}, '{3, 0, 1});
    burst_case("four-session burst", '{1 % SESSIONS, 6 % SESSIONS, 2 % SESSIONS, 7 % SESSIONS}, '{0, 1, 3, 2},
               '{1, 1, 3, 2});
    afull_case();
    ack_trim_case(5 % SESSIONS, 7 % SESSIONS);
    if (hold_on != 0) hold_cases();
    if (hold_on != 0) begin
      lift_case(12, 3, 40, 0);
      lift_case(30, 10, 20, 1);
    end
    if (hold_on != 0) for (int rq = 0; rq <= RQ_HOST; rq++) beside_cases(rq);

    // Random traffic, then drain
    gen_on = 1;
    hold_active = hold_on != 0;
    repeat (CYCLES) @(posedge clk);
    gen_on = 0;
    hold_active = 0;
    wait_quiet("random traffic", DRAIN_CYCLES);
    if (hold_on != 0) begin
      $display("builder hold: up for %0d cycles, lifted at the length limit %0d times", bhold_up, hold_lifts);
      if (bhold_up == 0 || hold_lifts == 0) fail("hold case: the hold or its length limit was never reached");
      if (withdrawals == 0) fail("hold case: no taken frame was ever withdrawn for a resend");
    end

    // Token buckets: session 0 takes greedily at 300 cycles a token with a burst of 3
    begin
      longint span = cyc;
      int lo = int'(span / 300) - 2;
      int hi = int'(span / 300) + 3 + 2;
      if (tb_takes[0] < lo || tb_takes[0] > hi)
        fail($sformatf("session 0 took %0d tokens in %0d cycles, expected %0d..%0d", tb_takes[0], span, lo, hi));
    end

    // Write-backs held back: one session behind a long stall, then every
    // outcome 20 to 90 cycles late as behind a busy pipeline
    held_case(4 % SESSIONS, 5 % SESSIONS);
    held_case(6 % SESSIONS, 4 % SESSIONS);
    release_case(3 % SESSIONS);
    slow_wb = 1;
    gen_on = 1;
    repeat (CYCLES / 4) @(posedge clk);
    gen_on = 0;
    wait_quiet("random traffic with late write-backs", DRAIN_CYCLES);
    slow_wb = 0;
    $display("fast-path frames that carried a wanted ACK: %0d", fp_acks);

    // Reset in mid-traffic, an access in the first cycle after it, then
    // traffic again from a clean start
    gen_on = 1;
    repeat (3000) @(posedge clk);
    gen_on = 0;
    rst <= 1'b1;
    init_done <= 1'b0;
    @(posedge clk);
    reset_models();
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    configure(1);
    if (bf_valid || bf_beat_valid || rr_req_valid || hm_ready || hd_ready)
      fail("unit not idle after reset and configuration");
    init_done <= 1'b1;
    dir_arm_session.push_back(0);
    dir_arm_rq.push_back(RQ_ACK);
    gen_on = 1;
    repeat (CYCLES / 4) @(posedge clk);
    gen_on = 0;
    wait_quiet("traffic after the reset", DRAIN_CYCLES);
    finish_test();
  endtask

  initial run_test();

endmodule
