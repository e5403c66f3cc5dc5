// Fast path and output stage unit testbench
`timescale 1ns / 1ps

// One accepted trigger and what happened to it
class fp_rec;
  int id;
  int tag;
  int session;
  int tpl;
  int len;
  byte unsigned tbytes[128];
  int late_en[4];
  int late_off[4];
  int late_w[4];
  int comp_en;
  int comp_off;
  longint accept;
  // strategy events
  longint dec_cyc[$];
  int dec_commit[$];
  longint late_cyc[$];
  int late_idx[$];
  longint unsigned late_val[$];
  // wire
  bit started;
  longint pres[$];
  longint xfer[$];
  byte unsigned bytes[$];
  bit outcome_seen;
  bit outcome_done;
  longint outcome_cyc;
  bit idle;
  bit void_rec;
  int releases;
  int cw_seen;
  longint seq_at_start;
endclass

// A builder frame
class bf_frame;
  int kind;
  bit raw;
  int session;
  int unsigned seq;
  int len;
  int rel;
  int unsigned ack;
  int unsigned tsval;
  int unsigned tsecr;
  bit fin;
  bit store;
  int pay_off;
  byte unsigned bytes[$];
  int beat;
  // next sequence of its session when its first beat was presented
  // fast-path frames of its session that passed it between its take and its first beat
  bit passed;
  int unsigned pass_add;
  longint take_cyc;
  longint start_cyc;
  // the builder lets its first beat go in the take cycle
  bit lead_ok;
  // taken with the port free, so its first beat is due in the next cycle
  longint lead_due;
  // on the wire when its session was released, so cut short with tuser
  bit cut;
endclass

// A frame whose payload goes to cells
class cw_exp;
  int session;
  int unsigned seq;
  int len;
  bit ended;
  bit commit;
  byte unsigned payload[$];
  bit fp;
  fp_rec rec;
endclass

module otoe_fast_path_tb;
  parameter int SESSIONS = 8;
  parameter int CELLS = 256;
  parameter int TEMPLATES = 8;

`include "otoe_defs.vh"

  localparam int SID_W = $clog2(SESSIONS);
  localparam int TPL_W = $clog2(TEMPLATES);
  localparam int CCNT_W = $clog2(CELLS) + 1;
  localparam int QUOTA = CELLS / SESSIONS / 2 < 4 ? 4 : CELLS / SESSIONS / 2;
  localparam longint BF_MAC = 48'h02bfbfbfbfbf;
  // Templates the run writes and triggers name, with an occasional one beyond
  localparam int TPL_USED = TEMPLATES < 16 ? TEMPLATES : 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_done;

  logic s_trig_valid;
  logic [SID_W-1:0] s_trig_session;
  logic [TPL_W-1:0] s_trig_template;
  logic s_trig_accept;
  logic [3:0] s_trig_reason;
  logic [3:0] s_trig_tag;
  logic s_late_valid;
  logic [3:0] s_late_tag;
  logic [1:0] s_late_index;
  logic [63:0] s_late_data;
  logic s_decide_valid;
  logic [3:0] s_decide_tag;
  logic s_decide_commit;
  logic m_outcome_valid;
  logic [3:0] m_outcome_tag;
  logic [3:0] m_outcome_status;
  logic [31:0] m_outcome_seq;
  logic [SID_W-1:0] m_outcome_session;
  logic [63:0] m_axis_tx_tdata;
  logic [7:0] m_axis_tx_tkeep;
  logic m_axis_tx_tvalid;
  logic m_axis_tx_tready;
  logic m_axis_tx_tlast;
  logic m_axis_tx_tuser;
  logic [47:0] cfg_port_mac;
  logic [31:0] cfg_port_ip;
  logic cfg_vlan_en;
  logic [11:0] cfg_vlan_id;
  logic [2:0] cfg_vlan_pcp;
  logic scfg_valid;
  logic [SID_W-1:0] scfg_session;
  logic [SCFG_W-1:0] scfg_data;
  logic tw_valid;
  logic [TPL_W-1:0] tw_template;
  logic [1:0] tw_word;
  logic [255:0] tw_data;
  logic td_valid;
  logic [TPL_W-1:0] td_template;
  logic [TDESC_W-1:0] td_data;
  logic tpl_busy;
  logic hs_wr_valid;
  logic [SID_W-1:0] hs_wr_session;
  logic [HS_W-1:0] hs_wr_data;
  logic [31:0] ts_now;
  logic [SESSIONS-1:0] mir_est;
  logic [SESSIONS*CREDIT_W-1:0] mir_credit;
  logic [SESSIONS*16-1:0] mir_mss;
  logic [SESSIONS-1:0] mir_cwnd_lim;
  logic rel_valid;
  logic [SID_W-1:0] rel_session;
  logic [LEN_W-1:0] rel_len;
  logic [SESSIONS-1:0] tb_ok;
  logic tb_take_valid;
  logic [SID_W-1:0] tb_take_session;
  logic [SESSIONS-1:0] sess_busy;
  logic [CCNT_W-1:0] cells_avail;
  logic [SESSIONS*CCNT_W-1:0] cells_room;
  logic rsv_valid;
  logic [SID_W-1:0] rsv_session;
  logic [LEN_W-1:0] rsv_len;
  logic rsv_rel_valid;
  logic [SID_W-1:0] rsv_rel_session;
  logic [LEN_W-1:0] rsv_rel_len;
  logic hr_valid;
  logic [SID_W-1:0] hr_session;
  logic [LEN_W-1:0] hr_len;
  logic hr_grant;
  logic [REASON_W-1:0] hr_reason;
  logic srel_valid;
  logic [SID_W-1:0] srel_session;
  logic hrel_valid = 1'b0;
  logic [SID_W-1:0] hrel_session = '0;
  logic [LEN_W-1:0] hrel_len = '0;
  logic [SID_W-1:0] nsq_rd_session;
  logic [SEQ_W-1:0] nsq_rd_seq;
  logic nsq_adv_valid;
  logic [SID_W-1:0] nsq_adv_session;
  logic [LEN_W-1:0] nsq_adv_len;
  logic nsq_adv_fp;
  logic proj_adj_valid;
  logic proj_adj_sub;
  logic [SID_W-1:0] proj_adj_session;
  logic [LEN_W-1:0] proj_adj_len;
  logic bf_valid;
  logic bf_take;
  logic [TXK_W-1:0] bf_kind;
  logic bf_raw;
  logic [SID_W-1:0] bf_session;
  logic [SEQ_W-1:0] bf_seq;
  logic [LEN_W-1:0] bf_len;
  logic [LEN_W-1:0] bf_rel;
  logic [SEQ_W-1:0] bf_ack;
  logic [15:0] bf_win = '0;
  logic bf_pure = 1'b0;
  logic bf_drop;
  logic bf_withdraw = 1'b0;
  logic tx_end;
  logic [TS_W-1:0] bf_tsval;
  logic [TS_W-1:0] bf_tsecr;
  logic bf_fin;
  logic bf_store;
  logic [6:0] bf_pay_off;
  logic bf_lead_ok;
  logic [63:0] bf_lead_data;
  logic bf_lead;
  logic bf_beat_valid;
  logic bf_beat_ready;
  logic [63:0] bf_beat_data;
  logic [7:0] bf_beat_keep;
  logic bf_beat_last;
  logic cw_start_valid;
  logic [SID_W-1:0] cw_start_session;
  logic [SEQ_W-1:0] cw_start_seq;
  logic [LEN_W-1:0] cw_start_len;
  logic cw_word_valid;
  logic [WORD256_W-1:0] cw_word_data;
  logic cw_end_valid;
  logic cw_end_commit;
  logic [15:0] cw_end_sum;
  logic txo_valid;
  logic txo_ready;
  logic [SID_W-1:0] txo_session;
  logic [TXE_W-1:0] txo_data;
  logic [CNT_FP_W-1:0] cnt_fp;

  otoe_fast_path #(
      .SESSIONS (SESSIONS),
      .CELLS    (CELLS),
      .TEMPLATES(TEMPLATES)
  ) dut (
      .*
  );

  always #1 clk = ~clk;

  // Run control
  longint cycle = 0;
  longint max_cycles = 20000;
  int seed = 1;
  int errors = 0;
  string first_error = "";

  task automatic fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // Session configuration and shadows
  longint unsigned nh_mac[SESSIONS];
  int unsigned remote_ip[SESSIONS];
  int unsigned local_port[SESSIONS];
  int unsigned remote_port[SESSIONS];
  bit ts_ok[SESSIONS];
  longint hs_cyc[SESSIONS][$];
  int unsigned hs_ack[SESSIONS][$];
  int unsigned hs_win[SESSIONS][$];
  int unsigned hs_tsecr[SESSIONS][$];
  longint ts_cyc[$];
  int unsigned ts_val[$];
  longint est_cyc[SESSIONS][$];
  bit est_val[SESSIONS][$];
  longint srel_cyc[SESSIONS][$];
  int srel_pend = -1;

  // Templates as the engine holds them
  byte unsigned tpl_bytes[TEMPLATES][128];
  int tpl_len_m[TEMPLATES];
  int tpl_late_en[TEMPLATES][4];
  int tpl_late_off[TEMPLATES][4];
  int tpl_late_w[TEMPLATES][4];
  int tpl_comp_en[TEMPLATES];
  int tpl_comp_off[TEMPLATES];
  bit tpl_valid_m[TEMPLATES];

  // Models of the neighbours
  int unsigned nsq[SESSIONS];
  int reserved[SESSIONS];
  int res_cells[SESSIONS];
  int used_cells[SESSIONS];
  int res_total;
  int bg_cells = 0;
  int bg_room[SESSIONS];
  int used_total;
  longint free_at[$];
  int free_sess[$];
  int free_cells[$];
  longint rel_at[$];
  int rel_sess[$];
  int rel_bytes[$];
  bit [2:0] slot_gen[2];
  bit slot_busy[2];

  // Trigger records
  fp_rec recs[$];
  fp_rec active[$];
  cw_exp wire_cw;
  bit drain = 0;
  longint base = 0;
  longint reset_at = -1;
  bit pre_reset = 0;
  int resets = 0;
  fp_rec by_tag[16];
  fp_rec wire_rec;
  int next_id = 0;

  // Strategy event plans
  longint plan_dec_cyc[$];
  fp_rec plan_dec_rec[$];
  int plan_dec_commit[$];
  longint plan_late_cyc[$];
  fp_rec plan_late_rec[$];
  int plan_late_idx[$];

  // Builder
  bf_frame bf_offer;
  bf_frame bf_stream[$];
  bf_frame bf_wire[$];
  bf_frame wire_bf;

  // MAC monitor
  bit beat_held = 0;
  bit in_frame = 0;
  bit frame_is_fp = 0;
  longint frame_first_pres;
  longint last_end_cyc = -100;
  byte unsigned frame_bytes[$];
  longint frame_pres[$];
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  logic held_user;

  // Expected side effects
  cw_exp cw_q[$];
  cw_exp cw_cur;
  byte unsigned cw_words[$];
  int cw_state = 0;
  int txo_kind_q[$];
  int txo_sess_q[$];
  longint unsigned txo_seq_q[$];
  int txo_len_q[$];
  int txo_rel_q[$];
  longint unsigned txo_ack_q[$];
  longint unsigned txo_tsval_q[$];
  int txo_fin_q[$];

  // Counts
  int exp_accept, exp_refuse, exp_commit, exp_abort, exp_miss, exp_nodec, exp_stale, exp_frames;
  int got_cnt[CNT_FP_W];
  int cov_reason[16];
  int cov_host[16];
  int cov_status[8];
  int cov_cut, cov_held, cov_prestart, cov_idle_lat, cov_busy_lat, cov_bf, cov_bf_store;
  int cov_bf_pass;
  int cov_bf_lead;
  int cov_bf_free;
  int cov_lead_idle, cov_lead_cancel, cov_lead_late;
  int cov_bf_cut;
  int cov_srel;
  int cov_stale_late, cov_comp;
  bit [31:0] cov_end_beat;
  int cov_same_cycle;
  int cov_tpl_wait;
  int cov_eng_yield;
  int cov_hot_tpl;
  int tpl_phase = 0;
  int tpl_target = 0;
  longint tpl_next_cyc = 0;
  int tpl_word = 0;
  // Mean cycles between random shadow writes (+hs_busy makes them frequent)
  int hs_period = 300;
  bit tpl_setup_done = 0;
  bit quiet = 0;

  // Helpers
  function automatic int cells_of(input int len);
    return (len + 63) / 64;
  endfunction

  function automatic int csum16(input byte unsigned b[$], input int from, input int count,
                                input int start);
    int unsigned acc;
    acc = start;
    for (int j = 0; j < count; j++) begin
      if (j % 2 == 0) acc += 32'(b[from+j]) << 8;
      else acc += 32'(b[from+j]);
    end
    while (acc > 32'hffff) acc = (acc & 32'hffff) + (acc >> 16);
    return int'(acc);
  endfunction

  // Every builder frame but a SYN or raw frame leaves with the rcv_nxt and TS.Recent of its
  // session and a current TSval when its first beat is presented. One that a fast-path frame of
  // its session passed also takes, unless it is a retransmission, the sequence number behind
  // those frames, and an RST takes the next sequence of its session. The TCP checksum follows
  // by RFC 1624 from the offered fields.
  task automatic bf_refresh(input bf_frame f, input byte unsigned got[$],
                            output byte unsigned want[$], output int unsigned seq,
                            output longint unsigned tsval, output longint unsigned ack);
    bit vlan = f.pay_off == 58 || f.pay_off == 70;
    bit has_ts = f.pay_off == 66 || f.pay_off == 70;
    int so = vlan ? 42 : 38;
    int ao = so + 4;
    int co = vlan ? 54 : 50;
    int to = vlan ? 62 : 58;
    int eo = to + 4;
    int unsigned tsecr;
    int unsigned acc;
    int unsigned old_csum;
    want = f.bytes;
    seq = f.seq;
    tsval = f.tsval;
    ack = f.ack;
    tsecr = f.tsecr;
    if (f.raw || f.kind == TXK_SYN || (f.kind == TXK_RST && !f.passed)) return;
    if (f.passed && f.kind != TXK_RTX) seq = f.seq + f.pass_add;
    if (got.size() >= ao + 4) ack = {got[ao], got[ao+1], got[ao+2], got[ao+3]};
    if (has_ts && got.size() >= to + 4) begin
      tsval = {got[to], got[to+1], got[to+2], got[to+3]};
      if (!ts_seen(f.take_cyc, f.start_cyc + 1, tsval))
        fail($sformatf("refreshed builder frame TSval %0d not current", tsval));
    end
    if (has_ts && got.size() >= eo + 4) tsecr = {got[eo], got[eo+1], got[eo+2], got[eo+3]};
    // A frame cut inside its TSecr shows part of it, so the rest comes from the shadow row
    // whose ACK number the frame carries
    else if (has_ts && got.size() > eo && got.size() >= ao + 4)
      tsecr = shadow_tsecr(f.session, f.start_cyc - 1, ack[31:0], tsecr);
    if (got.size() >= ao + 4 && !ack_seen(f.session, f.start_cyc - 1, ack[31:0],
                                          has_ts && got.size() >= eo + 4, tsecr)) begin
      foreach (hs_cyc[f.session][j])
        if (hs_cyc[f.session][j] < f.start_cyc + 5 &&
            (j + 1 == hs_cyc[f.session].size() || hs_cyc[f.session][j+1] > f.take_cyc - 20))
          $display("  shadow row at %0d: ACK %08x TSecr %08x (taken %0d)", hs_cyc[f.session][j],
                   hs_ack[f.session][j], hs_tsecr[f.session][j], f.take_cyc);
      fail($sformatf("builder frame s%0d kind %0d first shown at %0d: ACK %08x TSecr %08x not the shadow's then",
                     f.session, f.kind, f.start_cyc, ack, tsecr));
    end
    old_csum = {f.bytes[co], f.bytes[co+1]};
    acc = (~old_csum & 32'hffff) + (~f.seq >> 16 & 32'hffff) + (~f.seq & 32'hffff) +
          (seq >> 16) + (seq & 32'hffff) + (~f.tsval >> 16 & 32'hffff) + (~f.tsval & 32'hffff) +
          (tsval[31:16]) + (tsval[15:0]) + (~f.ack >> 16 & 32'hffff) + (~f.ack & 32'hffff) +
          (ack[31:16]) + (ack[15:0]) + (~f.tsecr >> 16 & 32'hffff) + (~f.tsecr & 32'hffff) +
          (tsecr >> 16) + (tsecr & 32'hffff);
    while (acc > 32'hffff) acc = (acc & 32'hffff) + (acc >> 16);
    acc = ~acc & 32'hffff;
    for (int j = 0; j < 4; j++) want[so+j] = byte'(seq >> (24 - 8 * j));
    for (int j = 0; j < 4; j++) want[ao+j] = byte'(ack >> (24 - 8 * j));
    want[co]   = byte'(acc >> 8);
    want[co+1] = byte'(acc);
    if (has_ts) for (int j = 0; j < 4; j++) want[to+j] = byte'(tsval >> (24 - 8 * j));
    if (has_ts) for (int j = 0; j < 4; j++) want[eo+j] = byte'(tsecr >> (24 - 8 * j));
    // A frame cut before its timestamps were shown leaves with fields the testbench has not
    // seen, so neither its checksum nor those fields of its outcome are predicted
    if (has_ts && got.size() >= co + 2 && got.size() < eo + 4) begin
      want[co]   = got[co];
      want[co+1] = got[co+1];
    end
    if (got.size() < ao + 4) ack = 64'hffffffffffffffff;
    if (has_ts && got.size() < to + 4) tsval = 64'hffffffffffffffff;
  endtask

  // The shadow row of the session in cycle at (or the one written in that cycle) has this
  // ACK number and, if asked, this TSecr
  function automatic bit ack_seen(input int s, input longint at, input int unsigned ack,
                                  input bit check_tsecr, input int unsigned tsecr);
    for (int j = 0; j < hs_cyc[s].size(); j++) begin
      longint valid_to = (j + 1 < hs_cyc[s].size()) ? hs_cyc[s][j+1] : 64'h7fffffffffffffff;
      if (valid_to >= at && hs_cyc[s][j] <= at && hs_ack[s][j] == ack &&
          (!check_tsecr || hs_tsecr[s][j] == tsecr))
        return 1;
    end
    return 0;
  endfunction

  // TSecr of the shadow row of the session in cycle at with this ACK number, or dflt
  function automatic int unsigned shadow_tsecr(input int s, input longint at, input int unsigned ack,
                                               input int unsigned dflt);
    for (int j = 0; j < hs_cyc[s].size(); j++) begin
      longint valid_to = (j + 1 < hs_cyc[s].size()) ? hs_cyc[s][j+1] : 64'h7fffffffffffffff;
      if (valid_to >= at && hs_cyc[s][j] <= at && hs_ack[s][j] == ack) return hs_tsecr[s][j];
    end
    return dflt;
  endfunction

  function automatic bit ts_seen(input longint from, input longint to, input int unsigned v);
    for (int j = 0; j < ts_cyc.size(); j++) begin
      longint valid_to = (j + 1 < ts_cyc.size()) ? ts_cyc[j+1] : 64'h7fffffffffffffff;
      if (valid_to >= from && ts_cyc[j] <= to && ts_val[j] == v) return 1;
    end
    return 0;
  endfunction

  function automatic bit est_at(input int s, input longint c);
    bit v = 1;
    for (int j = 0; j < est_cyc[s].size(); j++) if (est_cyc[s][j] <= c) v = est_val[s][j];
    return v;
  endfunction

  // A release of the frame's session after its take, up to cycle c
  function automatic bit bf_released(input bf_frame f, input longint c);
    foreach (srel_cyc[f.session][j])
      if (srel_cyc[f.session][j] > f.take_cyc && srel_cyc[f.session][j] <= c) return 1;
    return 0;
  endfunction

  // Release pulse of the session in that cycle (entry into CLOSED)
  function automatic bit srel_at(input int s, input longint c);
    foreach (srel_cyc[s][j]) if (srel_cyc[s][j] == c) return 1;
    return 0;
  endfunction

  // Template generator within the descriptor rules
  task automatic make_template(input int t);
    int len, nf, pos, last_end, beat_end0, beat_end1, cbeat0, cbeat1, ok;
    len = ($urandom % 4 == 0) ? 1 + $urandom % 16 : 16 + $urandom % 113;
    for (int j = 0; j < 128; j++) tpl_bytes[t][j] = byte'($urandom);
    tpl_len_m[t] = len;
    for (int i = 0; i < 4; i++) begin
      tpl_late_en[t][i] = 0;
      tpl_late_off[t][i] = 0;
      tpl_late_w[t][i] = 1;
    end
    tpl_comp_en[t] = 0;
    tpl_comp_off[t] = 0;
    if (len >= 24 && $urandom % 5 != 0) begin
      nf = 1 + $urandom % 4;
      pos = $urandom % 3;
      last_end = 0;
      for (int i = 0; i < nf; i++) begin
        int w = 1 + $urandom % 8;
        if (pos + w > len - 12) break;
        tpl_late_en[t][i] = 1;
        tpl_late_off[t][i] = pos;
        tpl_late_w[t][i] = w;
        last_end = pos + w - 1;
        pos = pos + w + $urandom % 3;
      end
      // Compensation in a later beat for both alignments
      ok = 0;
      for (int c = last_end + 1; c + 2 <= len; c++) begin
        beat_end0 = (last_end + 54) / 8;
        beat_end1 = (last_end + 58) / 8;
        cbeat0 = (c + 54) / 8;
        cbeat1 = (c + 58) / 8;
        if (tpl_late_en[t][0] && cbeat0 > beat_end0 && cbeat1 > beat_end1) begin
          if (!ok || $urandom % 4 == 0) begin
            tpl_comp_off[t] = c;
            ok = 1;
          end
          if ($urandom % 3 == 0) break;
        end
      end
      if (ok) tpl_comp_en[t] = 1;
      else for (int i = 0; i < 4; i++) tpl_late_en[t][i] = 0;
    end else if (len >= 2 && $urandom % 3 == 0) begin
      tpl_comp_en[t] = 1;
      tpl_comp_off[t] = $urandom % (len - 1);
    end
  endtask

  function automatic logic [TDESC_W-1:0] tdesc(input int t, input bit valid);
    logic [TDESC_W-1:0] d = '0;
    d[TD_VALID] = valid;
    d[TD_LEN+:8] = 8'(tpl_len_m[t]);
    for (int i = 0; i < 4; i++) begin
      d[TD_LATE+i*TD_LATE_W+TD_LATE_EN] = tpl_late_en[t][i][0];
      d[TD_LATE+i*TD_LATE_W+TD_LATE_OFF+:7] = 7'(tpl_late_off[t][i]);
      d[TD_LATE+i*TD_LATE_W+TD_LATE_WIDTH+:4] = 4'(tpl_late_w[t][i]);
    end
    d[TD_COMP_EN] = tpl_comp_en[t][0];
    d[TD_COMP_OFF+:7] = 7'(tpl_comp_off[t]);
    return d;
  endfunction

  // Model of the abort rules for one frame, given what the wire showed
  task automatic judge(input fp_rec r, input longint upto, input int full_beats,
                       output int status, output longint at, output int stale);
    bit decided = 0;
    bit closed = 0;
    int di = 0;
    longint plast;
    status = -1;
    at = -1;
    stale = 0;
    plast = (r.pres.size() == full_beats) ? r.pres[full_beats-1] : -1;
    for (longint c = r.accept + 1; c <= upto && !closed; c++) begin
      bit strat = 0, commit = 0, miss = 0, rst_now = 0;
      for (int j = 0; j < r.dec_cyc.size(); j++) begin
        // A commit is final only at the last beat, so an abort after it still counts
        if (r.dec_cyc[j] == c) begin
          if (r.dec_commit[j]) commit = 1;
          else strat = 1;
        end
      end
      for (int j = 0; j < r.late_cyc.size(); j++) begin
        int i = r.late_idx[j];
        if (r.late_cyc[j] == c && r.late_en[i]) begin
          int k = late_first_byte(r, i) / 8;
          // Beat k is loaded in the cycle beat k-1 transfers
          if (k >= 1 && k - 1 < r.xfer.size() && c >= r.xfer[k-1]) miss = 1;
        end
      end
      rst_now = (!est_at(r.session, c) && !decided) || srel_at(r.session, c);
      if (miss) begin
        status = OUT_ABORT_LATE;
      end else if (strat) begin
        status = OUT_ABORT_STRAT;
      end else if (rst_now) begin
        status = OUT_ABORT_RESET;
      end else if (c == plast && !decided && !commit) begin
        status = OUT_ABORT_NODEC;
      end
      if (status >= 0) begin
        at = c;
        closed = 1;
      end else if (commit) begin
        decided = 1;
      end
      if (c == plast) closed = 1;
    end
  endtask

  function automatic int pay_off_of(input fp_rec r);
    return 54 + r_vlan(r) + r_ts(r);
  endfunction

  int rec_vlan[int];
  function automatic int r_vlan(input fp_rec r);
    return rec_vlan.exists(r.id) ? rec_vlan[r.id] : 0;
  endfunction
  function automatic int r_ts(input fp_rec r);
    return ts_ok[r.session] ? 12 : 0;
  endfunction
  function automatic int late_first_byte(input fp_rec r, input int i);
    return pay_off_of(r) + r.late_off[i];
  endfunction

  // Checks at the end of a fast-path frame on the wire
  task automatic check_fp_frame(input fp_rec r, input bit tuser);
    int off, full_beats, status, stale, nb;
    longint at;
    byte unsigned b[$];
    byte unsigned exp_pay[$];
    int e, tl, thl, sum_t, sum_w, ip_ok, tcp_sum;
    int unsigned seq, ack, tsval, tsecr, win;
    b = r.bytes;
    off = pay_off_of(r);
    full_beats = (off + r.len + 7) / 8;
    nb = r.pres.size();
    judge(r, cycle, full_beats, status, at, stale);

    // Header
    e = r_vlan(r) ? 18 : 14;
    seq = r.seq_at_start[31:0];
    ack = 0;
    tsval = 0;
    tsecr = 0;
    if (b.size() >= off) begin
    if ({b[0], b[1], b[2], b[3], b[4], b[5]} != nh_mac[r.session][47:0])
      fail($sformatf("rec %0d: destination MAC", r.id));
    if ({b[6], b[7], b[8], b[9], b[10], b[11]} != cfg_port_mac)
      fail($sformatf("rec %0d: source MAC", r.id));
    if (r_vlan(r) && {b[12], b[13], b[14], b[15]} != {16'h8100, cfg_vlan_pcp, 1'b0, cfg_vlan_id})
      fail($sformatf("rec %0d: VLAN tag", r.id));
    if ({b[e-2], b[e-1]} != 16'h0800) fail($sformatf("rec %0d: ethertype", r.id));
    thl = ts_ok[r.session] ? 32 : 20;
    tl = 20 + thl + r.len;
    if (b[e] != 8'h45 || b[e+1] != 0 || {b[e+2], b[e+3]} != 16'(tl) || {b[e+4], b[e+5]} != 0 ||
        {b[e+6], b[e+7]} != 16'h4000 || b[e+8] != 64 || b[e+9] != 6)
      fail($sformatf("rec %0d: IPv4 fixed fields", r.id));
    if ({b[e+12], b[e+13], b[e+14], b[e+15]} != cfg_port_ip ||
        {b[e+16], b[e+17], b[e+18], b[e+19]} != remote_ip[r.session])
      fail($sformatf("rec %0d: IPv4 addresses", r.id));
    ip_ok = csum16(b, e, 20, 0);
    if (ip_ok != 16'hffff) fail($sformatf("rec %0d: IPv4 checksum", r.id));
    if ({b[e+20], b[e+21]} != 16'(local_port[r.session]) ||
        {b[e+22], b[e+23]} != 16'(remote_port[r.session]))
      fail($sformatf("rec %0d: ports", r.id));
    ack = {b[e+28], b[e+29], b[e+30], b[e+31]};
    win = {b[e+34], b[e+35]};
    if ({b[e+24], b[e+25], b[e+26], b[e+27]} != r.seq_at_start[31:0])
      fail($sformatf("rec %0d: sequence %0h, table had %0h", r.id,
                     {b[e+24], b[e+25], b[e+26], b[e+27]}, r.seq_at_start));
    if (b[e+32] != (ts_ok[r.session] ? 8'h80 : 8'h50) || b[e+33] != 8'h18 ||
        {b[e+38], b[e+39]} != 0)
      fail($sformatf("rec %0d: TCP offset, flags or urgent", r.id));
    if (ts_ok[r.session]) begin
      if ({b[e+40], b[e+41], b[e+42], b[e+43]} != 32'h0101080a)
        fail($sformatf("rec %0d: timestamp option", r.id));
      tsval = {b[e+44], b[e+45], b[e+46], b[e+47]};
      tsecr = {b[e+48], b[e+49], b[e+50], b[e+51]};
      if (!ts_seen(r.accept, r.pres[0], tsval)) fail($sformatf("rec %0d: TSval", r.id));
    end
    if (!hs_seen_win(r.session, r.accept - 2, r.pres[0], win))
      fail($sformatf("rec %0d: window not from the shadow", r.id));
    // ACK number and TSecr are those of the shadow when the first beat is presented
    if (!ack_seen(r.session, r.pres[0] - 1, ack, ts_ok[r.session], tsecr))
      fail($sformatf("rec %0d: ACK %08x TSecr %08x not the shadow's at the first beat (%0d)",
                     r.id, ack, tsecr, r.pres[0]));
    end else if (status < 0) begin
      fail($sformatf("rec %0d: committed frame of %0d bytes", r.id, b.size()));
    end

    // Ending
    if (status >= 0) begin
      int endb = -1;
      for (int k = 0; k < nb; k++) if (r.pres[k] <= at) endb = k;
      if (endb < 0) fail($sformatf("rec %0d: aborted at %0d before its first beat", r.id, at));
      else if (r.pres[endb] != at) endb++;
      if (nb != endb + 1)
        fail($sformatf("rec %0d: aborted at %0d (status %0d) but ended on beat %0d, expected %0d",
                       r.id, at, status, nb - 1, endb));
      if (!tuser) fail($sformatf("rec %0d: aborted frame without tuser", r.id));
      if (endb < nb && r.pres[endb] == at) cov_cut++;
      else cov_held++;
      if (endb >= 0 && endb < 32) cov_end_beat[endb] = 1;
    end else begin
      if (tuser) fail($sformatf("rec %0d: committed frame with tuser", r.id));
      if (nb != full_beats) fail($sformatf("rec %0d: %0d beats, expected %0d", r.id, nb, full_beats));
      // Payload: template with the late fields that met their deadline
      for (int j = 0; j < r.len; j++) exp_pay.push_back(r.tbytes[j]);
      for (int j = 0; j < r.late_cyc.size(); j++) begin
        int i = r.late_idx[j];
        if (r.late_en[i] && r.late_cyc[j] <= r.pres[full_beats-1]) begin
          for (int m = 0; m < r.late_w[i]; m++)
            exp_pay[r.late_off[i]+m] = byte'(r.late_val[j] >> (8 * m));
        end
      end
      begin
        byte unsigned tp[$];
        for (int j = 0; j < r.len; j++) tp.push_back(r.tbytes[j]);
        sum_t = csum16(tp, 0, r.len, 0);
      end
      if (b.size() != off + r.len) fail($sformatf("rec %0d: frame length %0d", r.id, b.size()));
      else begin
        for (int j = 0; j < r.len; j++) begin
          bit in_comp = r.comp_en && (j == r.comp_off || j == r.comp_off + 1);
          if (!in_comp && b[off+j] != exp_pay[j])
            fail($sformatf("rec %0d: payload byte %0d is %02x, expected %02x", r.id, j, b[off+j],
                           exp_pay[j]));
        end
        sum_w = csum16(b, off, r.len, 0);
        if (r.comp_en) begin
          cov_comp++;
          if ((sum_w % 65535) != (sum_t % 65535))
            fail($sformatf("rec %0d: payload sum %04x, template %04x", r.id, sum_w, sum_t));
        end
        // TCP checksum over pseudo header and segment
        tcp_sum = csum16(b, e + 20, thl + r.len, 0);
        tcp_sum += cfg_port_ip[31:16] + cfg_port_ip[15:0] + remote_ip[r.session][31:16] +
                   remote_ip[r.session][15:0] + 6 + thl + r.len;
        while (tcp_sum > 16'hffff) tcp_sum = (tcp_sum & 16'hffff) + (tcp_sum >> 16);
        if (tcp_sum != 16'hffff) fail($sformatf("rec %0d: TCP checksum", r.id));
      end
    end
    if (status < 0) status = OUT_COMMITTED;
    cov_status[status]++;
    if (status == OUT_ABORT_LATE) exp_miss++;
    if (status == OUT_ABORT_NODEC) exp_nodec++;
    if (status == OUT_COMMITTED) exp_commit++;
    else exp_abort++;

    // Outcome in this cycle
    if (m_outcome_status != 4'(status) && errors < 5) begin
      $display("  rec %0d accept %0d pay_off %0d len %0d", r.id, r.accept, off, r.len);
      foreach (r.pres[k]) $display("  beat %0d presented %0d", k, r.pres[k]);
      foreach (r.late_cyc[j]) $display("  late %0d at %0d idx %0d off %0d en %0d", j, r.late_cyc[j],
                                       r.late_idx[j], r.late_off[r.late_idx[j]],
                                       r.late_en[r.late_idx[j]]);
      foreach (r.dec_cyc[j]) $display("  decision at %0d commit %0d", r.dec_cyc[j], r.dec_commit[j]);
    end
    if (!m_outcome_valid || m_outcome_tag != 4'(r.tag) || m_outcome_status != 4'(status) ||
        m_outcome_seq != seq || m_outcome_session != SID_W'(r.session))
      fail($sformatf("rec %0d: outcome v%0d tag %0d status %0d seq %0h, expected tag %0d status %0d seq %0h",
                     r.id, m_outcome_valid, m_outcome_tag, m_outcome_status, m_outcome_seq,
                     r.tag, status, seq));
    r.outcome_seen = 1;

    // Transmit outcome and sequence advance
    txo_kind_q.push_back(status == OUT_COMMITTED ? TXK_DATA : TXK_DATA_ABORT);
    txo_sess_q.push_back(r.session);
    txo_seq_q.push_back(seq);
    txo_len_q.push_back(r.len);
    txo_rel_q.push_back(r.len);
    txo_ack_q.push_back(b.size() >= off ? 64'(ack) : 64'hffffffffffffffff);
    txo_tsval_q.push_back(b.size() >= off ? 64'(tsval) : 64'hffffffffffffffff);
    txo_fin_q.push_back(0);
    if (status == OUT_COMMITTED) begin
      if (!nsq_adv_valid || nsq_adv_session != SID_W'(r.session) || nsq_adv_len != 16'(r.len))
        fail($sformatf("rec %0d: nsq advance missing or wrong", r.id));
      nsq[r.session] <= nsq[r.session] + r.len;
    end else if (nsq_adv_valid) begin
      fail($sformatf("rec %0d: nsq advanced by an aborted frame", r.id));
    end
  endtask

  function automatic bit hs_seen_win(input int s, input longint from, input longint to,
                                     input int unsigned win);
    for (int j = 0; j < hs_cyc[s].size(); j++) begin
      longint valid_to = (j + 1 < hs_cyc[s].size()) ? hs_cyc[s][j+1] : 64'h7fffffffffffffff;
      if (valid_to >= from && hs_cyc[s][j] <= to && hs_win[s][j] == win) return 1;
    end
    return 0;
  endfunction

  // Outcome of a frame that never started
  task automatic check_prestart(input fp_rec r);
    int status, stale;
    longint at;
    judge(r, cycle - 1, 1000, status, at, stale);
    if (status < 0 || at < cycle - 2 || at > cycle - 1)
      fail($sformatf("rec %0d: outcome without a frame at %0d, model abort %0d at %0d", r.id,
                     cycle, status, at));
    else if (m_outcome_status != 4'(status) || m_outcome_seq != 0 ||
             m_outcome_session != SID_W'(r.session))
      fail($sformatf("rec %0d: pre-start outcome status %0d seq %0h, expected %0d", r.id,
                     m_outcome_status, m_outcome_seq, status));
    if (!rsv_rel_valid || rsv_rel_session != SID_W'(r.session) || rsv_rel_len != 16'(r.len))
      fail($sformatf("rec %0d: cells of a frame that never started not returned", r.id));
    r.releases++;
    r.outcome_seen = 1;
    cov_prestart++;
    cov_status[status]++;
    exp_abort++;
  endtask

  // Decision reference for triggers and host requests
  task automatic expect_decision(output bit acc, output int reason, output bit hgrant,
                                 output int hreason);
    int s, t, len, held, cells, credit;
    s = int'(s_trig_session);
    t = int'(s_trig_template);
    len = tpl_len_m[t];
    held = int'(slot_busy[0]) + int'(slot_busy[1]);
    cells = cells_of(len);
    credit = int'(mir_credit[s*CREDIT_W+:CREDIT_W]) - reserved[s];
    acc = 0;
    if (!init_done) reason = RSN_NOT_READY;
    else if (!mir_est[s]) reason = RSN_NOT_EST;
    else if (!tpl_valid_m[t]) reason = RSN_TPL_INVALID;
    else if (held >= 2) reason = RSN_BUSY;
    else if (!tb_ok[s]) reason = RSN_RATE_LIMITED;
    else if (cells > int'(cells_avail) || cells > int'(cells_room[s*CCNT_W+:CCNT_W]))
      reason = RSN_BUFFER_FULL;
    else if (credit < len) reason = mir_cwnd_lim[s] ? RSN_NO_CWND : RSN_NO_WINDOW;
    else begin
      reason = RSN_OK;
      acc = s_trig_valid;
    end
    s = int'(hr_session);
    len = int'(hr_len);
    cells = cells_of(len);
    credit = int'(mir_credit[s*CREDIT_W+:CREDIT_W]) - reserved[s];
    hgrant = 0;
    if (!init_done) hreason = RSN_NOT_READY;
    else if (acc) hreason = RSN_BUSY;
    else if (!mir_est[s]) hreason = RSN_NOT_EST;
    else if (len > int'(mir_mss[s*16+:16])) hreason = RSN_TOO_LONG;
    else if (!tb_ok[s]) hreason = RSN_RATE_LIMITED;
    else if (cells > int'(cells_avail) || cells > int'(cells_room[s*CCNT_W+:CCNT_W]))
      hreason = RSN_BUFFER_FULL;
    else if (credit < len) hreason = mir_cwnd_lim[s] ? RSN_NO_CWND : RSN_NO_WINDOW;
    else begin
      hreason = RSN_OK;
      hgrant = hr_valid;
    end
  endtask

  // Builder frame generator
  function automatic bf_frame make_bf();
    bf_frame f = new();
    int r = $urandom % 8;
    int plen;
    f.session = $urandom % SESSIONS;
    f.seq = $urandom;
    f.ack = $urandom;
    f.tsval = $urandom;
    f.tsecr = $urandom;
    f.fin = 0;
    f.raw = 0;
    f.store = 0;
    f.rel = 0;
    f.pay_off = ($urandom % 2) ? 66 : 54;
    if (r < 3) begin
      f.kind = TXK_ACK;
      f.len = 0;
    end else if (r < 6) begin
      f.kind = TXK_DATA;
      f.len = 1 + $urandom % 300;
      f.store = 1;
      f.fin = ($urandom % 8 == 0);
    end else if (r < 7) begin
      f.kind = TXK_RST;
      f.len = 0;
      f.pay_off = 54;
    end else begin
      f.kind = TXK_ACK;
      f.raw = 1;
      f.len = 0;
    end
    plen = f.raw ? 60 + $urandom % 60 : f.pay_off + f.len;
    for (int j = 0; j < plen; j++) f.bytes.push_back(byte'($urandom));
    for (int j = 0; j < 6; j++) f.bytes[j] = byte'(BF_MAC >> (8 * (5 - j)));
    f.beat = 0;
    f.lead_ok = !f.raw && ($urandom % 4 != 0);
    f.lead_due = 0;
    return f;
  endfunction

  // Reset and configuration
  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    if ($value$plusargs("cycles=%d", max_cycles)) begin
    end
    if ($test$plusargs("hs_busy")) hs_period = 3;
    if ($test$plusargs("midreset")) reset_at = max_cycles / 2 + $urandom % 100;
    void'($urandom(seed));
    init_done = 0;
    s_trig_valid = 0;
    s_trig_session = 0;
    s_trig_template = 0;
    s_late_valid = 0;
    s_late_tag = 0;
    s_late_index = 0;
    s_late_data = 0;
    s_decide_valid = 0;
    s_decide_tag = 0;
    s_decide_commit = 0;
    m_axis_tx_tready = 1;
    cfg_port_mac = 48'h0a0b0c0d0e0f;
    cfg_port_ip = 32'h0a000001;
    cfg_vlan_en = 0;
    cfg_vlan_id = 12'h123;
    cfg_vlan_pcp = 3'd5;
    scfg_valid = 0;
    scfg_session = 0;
    scfg_data = 0;
    tw_valid = 0;
    tw_template = 0;
    tw_word = 0;
    tw_data = 0;
    td_valid = 0;
    td_template = 0;
    td_data = 0;
    hs_wr_valid = 0;
    hs_wr_session = 0;
    hs_wr_data = 0;
    ts_now = $urandom;
    mir_est = 0;
    mir_credit = 0;
    mir_mss = 0;
    mir_cwnd_lim = 0;
    rel_valid = 0;
    rel_session = 0;
    rel_len = 0;
    srel_valid = 0;
    srel_session = 0;
    tb_ok = '1;
    cells_avail = CCNT_W'(CELLS);
    for (int s = 0; s < SESSIONS; s++) cells_room[s*CCNT_W+:CCNT_W] = CCNT_W'(QUOTA);
    hr_valid = 0;
    hr_session = 0;
    hr_len = 0;
    bf_valid = 0;
    bf_kind = 0;
    bf_raw = 0;
    bf_session = 0;
    bf_seq = 0;
    bf_len = 0;
    bf_rel = 0;
    bf_ack = 0;
    bf_tsval = 0;
    bf_tsecr = 0;
    bf_fin = 0;
    bf_store = 0;
    bf_pay_off = 0;
    txo_ready = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      nsq[s] = $urandom;
      reserved[s] = 0;
      res_cells[s] = 0;
      used_cells[s] = 0;
      bg_room[s] = 0;
      nh_mac[s] = {16'h0200, 32'($urandom)} + 48'(s);
      remote_ip[s] = $urandom;
      local_port[s] = $urandom % 65536;
      remote_port[s] = $urandom % 65536;
      ts_ok[s] = $urandom % 2;
      est_cyc[s].push_back(0);
      est_val[s].push_back(0);
    end
    res_total = 0;
    used_total = 0;
    slot_gen[0] = 0;
    slot_gen[1] = 0;
    ts_cyc.push_back(0);
    ts_val.push_back(ts_now);
    for (int t = 0; t < TEMPLATES; t++) tpl_valid_m[t] = 0;
    repeat (5) @(posedge clk);
    rst <= 0;
  end

  assign nsq_rd_seq = nsq[nsq_rd_session];

  // Main loop: sample, check, drive
  always @(posedge clk) step();

  task automatic step();
    bit exp_acc, exp_grant;
    int exp_reason, exp_hreason;
    cycle++;

    // Reset in mid-traffic, with no strategy events in the ten cycles before it
    pre_reset = reset_at > 0 && cycle + 10 >= reset_at && cycle < reset_at;
    // Wait for traffic to cut into, for a while
    if (cycle == reset_at && !rst && active.size() == 0 && !in_frame &&
        cycle < max_cycles / 2 + 400) begin
      reset_at++;
      pre_reset = 1;
    end
    if (cycle == reset_at) begin
      rst <= 1;
      init_done <= 0;
      mir_est <= '0;
      s_trig_valid <= 0;
      s_late_valid <= 0;
      s_decide_valid <= 0;
      hr_valid <= 0;
      bf_valid <= 0;
      bf_beat_valid <= 0;
      rel_valid <= 0;
      srel_valid <= 0;
      srel_pend = -1;
      tw_valid <= 0;
      td_valid <= 0;
      scfg_valid <= 0;
      hs_wr_valid <= 0;
      void_all();
      resets++;
      return;
    end
    if (cycle > reset_at && cycle < reset_at + 4) return;
    if (cycle == reset_at + 4) begin
      rst <= 0;
      base = cycle - 5;
      return;
    end
    if (!rst) begin
      // Template validity as the engine sees it in this cycle
      if (tpl_phase == 3 && cycle >= tpl_next_cyc && !tpl_busy) begin
        tpl_valid_m[tpl_target] = 1;
        tpl_phase = 0;
        if (!tpl_setup_done) begin
          tpl_target++;
          if (tpl_target == TPL_USED) begin
            tpl_setup_done = 1;
            tpl_target = 0;
          end
        end
      end

      // Decision reference
      expect_decision(exp_acc, exp_reason, exp_grant, exp_hreason);
      if (s_trig_valid) begin
        cov_reason[exp_reason]++;
        if (s_trig_accept != exp_acc || (!exp_acc && s_trig_reason != 4'(exp_reason)))
          fail($sformatf("trigger s%0d t%0d: accept %0d reason %0d, expected %0d reason %0d",
                         s_trig_session, s_trig_template, s_trig_accept, s_trig_reason, exp_acc,
                         exp_reason));
      end
      if (hr_valid) begin
        cov_host[exp_hreason]++;
        if (hr_grant != exp_grant || (!exp_grant && hr_reason != 4'(exp_hreason)))
          fail($sformatf("host request s%0d len %0d: grant %0d reason %0d, expected %0d reason %0d",
                         hr_session, hr_len, hr_grant, hr_reason, exp_grant, exp_hreason));
      end

      // Reservations, tokens, cells
      if (rsv_valid != (s_trig_accept || hr_grant) ||
          tb_take_valid != (s_trig_accept || hr_grant))
        fail("reservation or token without a grant");
      if (s_trig_accept) begin
        fp_rec r = new();
        int slot = slot_busy[0] ? 1 : 0;
        if (slot_busy[0] && slot_busy[1]) fail("accept with both slots held");
        slot_gen[slot] = slot_gen[slot] + 1;
        r.id = next_id++;
        r.tag = {slot_gen[slot], slot[0]};
        r.session = int'(s_trig_session);
        r.tpl = int'(s_trig_template);
        r.len = tpl_len_m[r.tpl];
        for (int j = 0; j < 128; j++) r.tbytes[j] = tpl_bytes[r.tpl][j];
        for (int i = 0; i < 4; i++) begin
          r.late_en[i] = tpl_late_en[r.tpl][i];
          r.late_off[i] = tpl_late_off[r.tpl][i];
          r.late_w[i] = tpl_late_w[r.tpl][i];
        end
        r.comp_en = tpl_comp_en[r.tpl];
        r.comp_off = tpl_comp_off[r.tpl];
        r.accept = cycle;
        rec_vlan[r.id] = cfg_vlan_en ? 4 : 0;
        r.idle = (!in_frame || (m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast)) &&
                 bf_stream.size() == 0 && active.size() == 0;
        if (s_trig_tag != 4'(r.tag)) fail($sformatf("tag %0d, expected %0d", s_trig_tag, r.tag));
        if (rsv_session != s_trig_session || rsv_len != 16'(r.len) ||
            tb_take_session != s_trig_session)
          fail("trigger reservation fields");
        recs.push_back(r);
        active.push_back(r);
        by_tag[r.tag] = r;
        exp_accept++;
        reserved[r.session] += r.len;
        res_cells[r.session] += cells_of(r.len);
        res_total += cells_of(r.len);
        // Plans for decisions and late fields
        begin
          int p = $urandom % 100;
          longint d = r.accept + 1 + (($urandom % 3 == 0) ? $urandom % 4 : $urandom % 30);
          if (p < 72) begin
            plan_dec_cyc.push_back(d); plan_dec_rec.push_back(r); plan_dec_commit.push_back(1);
          end else if (p < 88) begin
            plan_dec_cyc.push_back(d); plan_dec_rec.push_back(r); plan_dec_commit.push_back(0);
          end else if (p < 95) begin
          end else begin
            plan_dec_cyc.push_back(d); plan_dec_rec.push_back(r); plan_dec_commit.push_back(1);
            plan_dec_cyc.push_back(d + 1 + $urandom % 5); plan_dec_rec.push_back(r);
            plan_dec_commit.push_back($urandom % 2);
          end
          // Now and then a decision and a late field in one cycle, near the field's deadline
          if (r.late_en[0] && $urandom % 12 == 0) begin
            longint c2 = r.accept + 7 + $urandom % 8;
            plan_dec_cyc.push_back(c2); plan_dec_rec.push_back(r);
            plan_dec_commit.push_back($urandom % 2);
            plan_late_cyc.push_back(c2); plan_late_rec.push_back(r); plan_late_idx.push_back(0);
          end
          for (int i = 0; i < 4; i++) begin
            if (r.late_en[i]) begin
              int n = ($urandom % 6 == 0) ? 0 : 1 + ($urandom % 4 == 0);
              for (int q = 0; q < n; q++) begin
                plan_late_cyc.push_back(r.accept + 1 + (($urandom % 4 == 0) ? $urandom % 20 :
                                                        $urandom % 6));
                plan_late_rec.push_back(r);
                plan_late_idx.push_back(i);
              end
            end
          end
        end
      end else if (s_trig_valid) begin
        exp_refuse++;
      end
      if (hr_grant) begin
        if (rsv_session != hr_session || rsv_len != hr_len || tb_take_session != hr_session)
          fail("host reservation fields");
        reserved[hr_session] += int'(hr_len);
        res_cells[hr_session] += cells_of(int'(hr_len));
        res_total += cells_of(int'(hr_len));
        // The host frame goes out later and its bytes come back through the pipeline
        rel_at.push_back(cycle + 20 + $urandom % 60);
        rel_sess.push_back(int'(hr_session));
        rel_bytes.push_back(int'(hr_len));
        free_at.push_back(cycle + 20 + $urandom % 60);
        free_sess.push_back(-1 - int'(hr_session));
        free_cells.push_back(cells_of(int'(hr_len)));
      end
      if (rel_valid) reserved[rel_session] -= int'(rel_len);
      if (td_valid && !td_data[TD_VALID]) tpl_valid_m[td_template] = 0;

      // Strategy events as driven. A slot holds its frame until the outcome, so only an
      // event for a free slot or another generation is stale, also after the frame closed.
      if (s_late_valid) begin
        fp_rec r = by_tag[s_late_tag];
        if (r != null && !r.outcome_seen && r.accept < cycle) begin
          r.late_cyc.push_back(cycle);
          r.late_idx.push_back(int'(s_late_index));
          r.late_val.push_back(s_late_data);
        end else if (init_done) begin
          exp_stale++;
          cov_stale_late++;
        end
      end
      if (s_decide_valid && s_late_valid && s_decide_tag == s_late_tag) cov_same_cycle++;
      // Cycles in which a builder frame leads: no feed, a cancelled or late-ending fast-path
      // frame
      if (bf_lead === 1'b1) begin
        if (dut.u_tx_out.feed_reg == 2'd0) cov_lead_idle++;
        else if (dut.u_tx_out.fp_cancel) cov_lead_cancel++;
        else if (dut.u_tx_out.fp_late_end) cov_lead_late++;
        else fail("builder frame leads in a cycle in which a beat loads");
      end
      if (dut.u_tpl_store.pend_valid_reg && dut.u_tpl_store.write_blocked) cov_tpl_wait++;
      if (dut.u_tpl_store.eng_state_reg == 2'd1 && !dut.u_tpl_store.eng_wait_reg && dut.br_en)
        cov_eng_yield++;
      if (s_decide_valid) begin
        fp_rec r = by_tag[s_decide_tag];
        if (r != null && !r.outcome_seen && r.accept < cycle) begin
          r.dec_cyc.push_back(cycle);
          r.dec_commit.push_back(int'(s_decide_commit));
        end else if (init_done) exp_stale++;
      end

      // MAC monitor
      if (m_axis_tx_tvalid) begin
        if (beat_held) begin
          if (m_axis_tx_tdata != held_data || m_axis_tx_tkeep != held_keep ||
              m_axis_tx_tlast != held_last || m_axis_tx_tuser != held_user)
            fail("beat changed while waiting for tready");
        end else begin
          // First presentation of a beat
          if (!in_frame) begin
            in_frame = 1;
            frame_bytes.delete();
            frame_pres.delete();
            frame_first_pres = cycle;
            frame_is_fp = {m_axis_tx_tdata[7:0], m_axis_tx_tdata[15:8], m_axis_tx_tdata[23:16],
                           m_axis_tx_tdata[31:24], m_axis_tx_tdata[39:32],
                           m_axis_tx_tdata[47:40]} != BF_MAC[47:0];
            if (frame_is_fp) begin
              wire_rec = null;
              foreach (active[j]) begin
                if (wire_rec == null && !active[j].started && !active[j].outcome_seen)
                  wire_rec = active[j];
              end
              if (wire_rec == null) fail("fast-path frame with no accepted trigger");
              else begin
                longint lim;
                bit idle;
                wire_rec.started = 1;
                if ($test$plusargs("trace"))
                  $display("@%0d frame of rec %0d s%0d len %0d starts", cycle, wire_rec.id,
                           wire_rec.session, wire_rec.len);
                wire_rec.seq_at_start = nsq[wire_rec.session];
                // Latency: 3 cycles on an idle port, else 3 after the previous frame
                lim = wire_rec.accept + 3;
                if (last_end_cyc + 3 > lim) lim = last_end_cyc + 3;
                if (cycle > lim)
                  fail($sformatf("rec %0d: first beat at %0d, accepted %0d, previous end %0d",
                                 wire_rec.id, cycle, wire_rec.accept, last_end_cyc));
                idle = wire_rec.idle;
                if (idle && cycle != wire_rec.accept + 3)
                  fail($sformatf("rec %0d: idle port, first beat %0d cycles after the trigger",
                                 wire_rec.id, cycle - wire_rec.accept));
                if (idle) cov_idle_lat++;
                else cov_busy_lat++;
                begin
                  cw_exp c = new();
                  c.session = wire_rec.session;
                  c.seq = nsq[wire_rec.session];
                  c.len = wire_rec.len;
                  c.fp = 1;
                  c.rec = wire_rec;
                  cw_q.push_back(c);
                  wire_cw = c;
                end
              end
            end else begin
              // Taken frames whose session was released before their first beat loaded
              // were dropped
              while (bf_wire.size() != 0 && bf_released(bf_wire[0], cycle - 1)) void'(bf_wire.pop_front());
              if (bf_wire.size() == 0) fail("builder frame that was never taken");
              else begin
                wire_bf = bf_wire.pop_front();
                wire_bf.start_cyc = cycle;
                if (wire_bf.lead_due != 0 && cycle != wire_bf.lead_due)
                  fail($sformatf("builder frame s%0d taken at %0d with the port free, first beat at %0d",
                                 wire_bf.session, wire_bf.take_cyc, cycle));
                if ($test$plusargs("trace"))
                  $display("@%0d builder frame s%0d kind %0d starts", cycle, wire_bf.session, wire_bf.kind);
                if (wire_bf.store && !wire_bf.raw) begin
                  cw_exp c = new();
                  c.session = wire_bf.session;
                  c.seq = (wire_bf.passed && wire_bf.kind != TXK_RTX && wire_bf.kind != TXK_SYN) ?
                      wire_bf.seq + wire_bf.pass_add : wire_bf.seq;
                  c.len = wire_bf.len;
                  c.fp = 0;
                  cw_q.push_back(c);
                  wire_cw = c;
                end
              end
            end
          end
          if (frame_is_fp && wire_rec != null) wire_rec.pres.push_back(cycle);
          frame_pres.push_back(cycle);
        end
        // A builder frame on the wire at its session's release ends at its next beat
        if (srel_valid && !frame_is_fp && wire_bf != null && in_frame && !m_axis_tx_tlast &&
            wire_bf.session == int'(srel_session) && !wire_bf.raw && wire_bf.kind != TXK_RST)
          wire_bf.cut = 1;
        if (m_axis_tx_tready) begin
          if (frame_is_fp && wire_rec != null) wire_rec.xfer.push_back(cycle);
          for (int l = 0; l < 8; l++) if (m_axis_tx_tkeep[l]) frame_bytes.push_back(m_axis_tx_tdata[l*8+:8]);
          beat_held = 0;
          if (m_axis_tx_tlast) begin
            in_frame = 0;
            last_end_cyc = cycle;
            exp_frames++;
            if (frame_is_fp && wire_rec != null) begin
              foreach (bf_wire[j])
              if (bf_wire[j].session == wire_rec.session) begin
                bf_wire[j].passed = 1;
                if (!m_axis_tx_tuser) bf_wire[j].pass_add += wire_rec.len;
              end
              wire_rec.bytes = frame_bytes;
              check_fp_frame(wire_rec, m_axis_tx_tuser);
              if (wire_cw != null && wire_cw.rec == wire_rec) begin
                wire_cw.ended = 1;
                wire_cw.commit = !m_axis_tx_tuser;
                for (int j = pay_off_of(wire_rec); j < frame_bytes.size(); j++)
                  wire_cw.payload.push_back(frame_bytes[j]);
              end else fail("stored frame lost its cell record");
            end else if (!frame_is_fp && wire_bf != null) begin
              byte unsigned want[$];
              int unsigned want_seq;
              longint unsigned want_tsval;
              longint unsigned want_ack;
              bf_refresh(wire_bf, frame_bytes, want, want_seq, want_tsval, want_ack);
              if (wire_bf.passed) cov_bf_pass++;
              if (wire_bf.cut) begin
                cov_bf_cut++;
                if (!m_axis_tx_tuser) fail("builder frame on the wire at a release ended without tuser");
                if (frame_bytes.size() > want.size()) fail("cut builder frame longer than the frame");
                else
                  foreach (frame_bytes[k])
                  if (frame_bytes[k] != want[k]) begin
                    fail("cut builder frame changed on the way");
                    break;
                  end
                txo_kind_q.push_back(TXK_DATA_ABORT);
                txo_sess_q.push_back(wire_bf.session);
                txo_seq_q.push_back(want_seq);
                txo_len_q.push_back(wire_bf.len);
                txo_rel_q.push_back(wire_bf.rel);
                txo_ack_q.push_back(want_ack);
                txo_tsval_q.push_back(want_tsval);
                txo_fin_q.push_back(wire_bf.fin);
                if (nsq_adv_valid) fail("nsq advanced by a cut builder frame");
                if (wire_bf.store) begin
                  if (wire_cw == null || wire_cw.fp) fail("builder frame lost its cell record");
                  else begin
                    wire_cw.ended  = 1;
                    wire_cw.commit = 0;
                  end
                end
              end else begin
                if (frame_bytes != want) begin
                  int k = 0;
                  while (k < want.size() && k < frame_bytes.size() && frame_bytes[k] == want[k]) k++;
                  fail($sformatf("builder frame s%0d kind %0d changed on the way at byte %0d of %0d (%0d sent)",
                                 wire_bf.session, wire_bf.kind, k, want.size(), frame_bytes.size()));
                end
                if (m_axis_tx_tuser) fail("builder frame with tuser");
                if (!wire_bf.raw) begin
                  txo_kind_q.push_back(wire_bf.kind);
                  txo_sess_q.push_back(wire_bf.session);
                  txo_seq_q.push_back(want_seq);
                  txo_len_q.push_back(wire_bf.len);
                  txo_rel_q.push_back(wire_bf.rel);
                  txo_ack_q.push_back(want_ack);
                  txo_tsval_q.push_back(want_tsval);
                  txo_fin_q.push_back(wire_bf.fin);
                end
                if (!wire_bf.raw && (wire_bf.kind == TXK_DATA || wire_bf.kind == TXK_FIN)) begin
                  if (!nsq_adv_valid || nsq_adv_session != SID_W'(wire_bf.session) ||
                      nsq_adv_len != 16'(wire_bf.len + wire_bf.fin))
                    fail("builder data frame did not advance nsq");
                  nsq[wire_bf.session] <= nsq[wire_bf.session] + wire_bf.len + wire_bf.fin;
                end else if (nsq_adv_valid) fail("nsq advanced by a builder control frame");
                if (wire_bf.store && !wire_bf.raw) begin
                  if (wire_cw == null || wire_cw.fp) fail("builder frame lost its cell record");
                  else begin
                    wire_cw.ended = 1;
                    wire_cw.commit = 1;
                    for (int k = wire_bf.pay_off; k < frame_bytes.size(); k++)
                      wire_cw.payload.push_back(frame_bytes[k]);
                  end
                end
                cov_bf++;
                if (wire_bf.store) cov_bf_store++;
              end
            end
          end
        end else begin
          beat_held = 1;
          held_data = m_axis_tx_tdata;
          held_keep = m_axis_tx_tkeep;
          held_last = m_axis_tx_tlast;
          held_user = m_axis_tx_tuser;
        end
      end else if (nsq_adv_valid) begin
        fail("nsq advanced with no frame ending");
      end
      if (m_axis_tx_tvalid && !(m_axis_tx_tready && m_axis_tx_tlast) && nsq_adv_valid)
        fail("nsq advanced before the last beat transferred");

      // Outcomes of frames that never started
      if (m_outcome_valid) begin
        fp_rec r = by_tag[m_outcome_tag];
        if (r == null) fail("outcome for an unknown tag");
        else if (!r.outcome_seen) begin
          if (r.started) fail($sformatf("rec %0d: outcome before its frame ended", r.id));
          else check_prestart(r);
        end
        if (r != null && r.outcome_done) begin
          fail($sformatf("rec %0d: second outcome", r.id));
        end else if (r != null) begin
          r.outcome_done = 1;
          r.outcome_cyc = cycle;
          slot_busy[r.tag & 1] = 0;
          if (!r.started) begin
            reserved[r.session] -= r.len;
            res_cells[r.session] -= cells_of(r.len);
            res_total -= cells_of(r.len);
          end
        end
      end else if (rsv_rel_valid) begin
        fail("cells returned without an outcome");
      end
      if (s_trig_accept) slot_busy[s_trig_tag[0]] = 1;

      // Sessions with fast-path frames are held
      foreach (active[j]) begin
        if (active[j].accept < cycle && !active[j].outcome_seen && !sess_busy[active[j].session])
          fail($sformatf("rec %0d: sess_busy low while its frame is pending", active[j].id));
      end

      // Cell writes
      if (cw_start_valid || cw_end_valid || m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast)
        if ($test$plusargs("trace")) $display("@%0d cw start %0d s%0d end %0d lastxfer %0d fp %0d user %0d",
            cycle, cw_start_valid, cw_start_session, cw_end_valid, m_axis_tx_tvalid && m_axis_tx_tready && m_axis_tx_tlast,
            frame_is_fp, m_axis_tx_tuser);
      if (cw_start_valid) begin
        if (cw_state != 0) fail("cell start inside a frame");
        if (cw_q.size() == 0) fail("cell start with no stored frame");
        else begin
          cw_cur = cw_q.pop_front();
          if (cw_start_session != SID_W'(cw_cur.session) || cw_start_seq != cw_cur.seq ||
              cw_start_len != 16'(cw_cur.len))
            fail($sformatf("cell start s%0d seq %0h len %0d, expected s%0d seq %0h len %0d",
                           cw_start_session, cw_start_seq, cw_start_len, cw_cur.session,
                           cw_cur.seq, cw_cur.len));
        end
        cw_words.delete();
        cw_state = 1;
      end
      if (cw_word_valid) begin
        if (cw_state != 1) fail("cell word outside a frame");
        for (int j = 0; j < 32; j++) cw_words.push_back(cw_word_data[j*8+:8]);
      end
      if (cw_end_valid) begin
        if (cw_state != 1 || cw_cur == null) fail("cell end outside a frame");
        else begin
          if (!cw_cur.ended) fail("cell end before the frame ended");
          if (cw_end_commit != cw_cur.commit) fail("cell end commit flag");
          if (cw_cur.commit) begin
            int want = (cw_cur.len + 31) / 32 * 32;
            if (cw_words.size() != want)
              fail($sformatf("cell words %0d bytes, expected %0d", cw_words.size(), want));
            else begin
              for (int j = 0; j < want; j++) begin
                byte unsigned e = (j < cw_cur.len) ? cw_cur.payload[j] : 8'd0;
                if (cw_words[j] != e) begin
                  fail($sformatf("cell byte %0d is %02x, expected %02x", j, cw_words[j], e));
                  break;
                end
              end
              if (16'(csum16(cw_cur.payload, 0, cw_cur.len, 0)) != cw_end_sum &&
                  !(cw_end_sum == 16'hffff && csum16(cw_cur.payload, 0, cw_cur.len, 0) == 0) &&
                  !(cw_end_sum == 16'h0000 && csum16(cw_cur.payload, 0, cw_cur.len, 0) == 16'hffff))
                fail($sformatf("cell sum %04x, expected %04x", cw_end_sum,
                               csum16(cw_cur.payload, 0, cw_cur.len, 0)));
            end
          end
          if (cw_cur.fp) begin
            fp_rec r = cw_cur.rec;
            r.releases++;
            r.cw_seen++;
            res_cells[r.session] -= cells_of(r.len);
            res_total -= cells_of(r.len);
            if (cw_cur.commit) begin
              used_cells[r.session] += cells_of(r.len);
              used_total += cells_of(r.len);
              free_at.push_back(cycle + 30 + $urandom % 600);
              free_sess.push_back(r.session);
              free_cells.push_back(cells_of(r.len));
            end
          end
        end
        cw_state = 0;
      end

      // Transmit outcomes
      if (txo_valid && txo_ready) begin
        if (txo_kind_q.size() == 0) fail("transmit outcome with no frame");
        else begin
          int k = txo_kind_q.pop_front();
          int s = txo_sess_q.pop_front();
          longint unsigned sq = txo_seq_q.pop_front();
          int ln = txo_len_q.pop_front();
          int rl = txo_rel_q.pop_front();
          longint unsigned ak = txo_ack_q.pop_front();
          longint unsigned tv = txo_tsval_q.pop_front();
          int fn = txo_fin_q.pop_front();
          if (txo_session != SID_W'(s) || txo_data[TXE_KIND+:TXK_W] != 3'(k) ||
              txo_data[TXE_SEQ+:SEQ_W] != sq[31:0] || txo_data[TXE_LEN+:LEN_W] != 16'(ln) ||
              txo_data[TXE_REL+:LEN_W] != 16'(rl) ||
              (ak[63:32] == 0 && txo_data[TXE_ACK+:SEQ_W] != ak[31:0]) ||
              (tv[63:32] == 0 && (ts_ok[s] || !(k == TXK_DATA || k == TXK_DATA_ABORT)) &&
               txo_data[TXE_TSVAL+:TS_W] != tv[31:0]) || txo_data[TXE_FIN] != fn[0])
            fail($sformatf("transmit outcome kind %0d s%0d differs", k, s));
          if (rl > 0) begin
            rel_at.push_back(cycle + 1 + $urandom % 6);
            rel_sess.push_back(s);
            rel_bytes.push_back(rl);
          end
        end
      end

      // Counter pulses
      for (int j = 0; j < CNT_FP_W; j++) if (cnt_fp[j]) got_cnt[j]++;
    end

    // Drive the next cycle
    if (!rst) begin
      bit started_now;
      // Init sequence
      if (cycle - base == 40) begin
        init_done <= 1;
        for (int s = 0; s < SESSIONS; s++) begin
          est_cyc[s].push_back(cycle + 1);
          est_val[s].push_back(1);
        end
        mir_est <= '1;
      end

      // Session configuration and shadows during the init period
      scfg_valid <= 0;
      hs_wr_valid <= 0;
      if (cycle - base >= 6 && cycle - base < 6 + SESSIONS) begin
        int s = int'(cycle - base) - 6;
        logic [SCFG_W-1:0] d = '0;
        d[SCFG_NH_MAC+:48] = nh_mac[s][47:0];
        d[SCFG_REMOTE_IP+:32] = remote_ip[s];
        d[SCFG_LOCAL_PORT+:16] = 16'(local_port[s]);
        d[SCFG_REMOTE_PORT+:16] = 16'(remote_port[s]);
        scfg_valid <= 1;
        scfg_session <= SID_W'(s);
        scfg_data <= d;
      end
      if ((cycle - base >= 6 && cycle - base < 6 + SESSIONS) ||
          (cycle - base > 60 && $urandom % hs_period == 0)) begin
        int s = (cycle - base < 6 + SESSIONS) ? int'(cycle - base) - 6 : $urandom % SESSIONS;
        logic [HS_W-1:0] h = '0;
        int unsigned a = $urandom, w = $urandom % 65536, e = $urandom;
        h[HS_RCV_NXT+:32] = a;
        h[HS_WIN+:16] = 16'(w);
        h[HS_TSECR+:32] = e;
        h[HS_TS_OK] = ts_ok[s];
        hs_wr_valid <= 1;
        hs_wr_session <= SID_W'(s);
        hs_wr_data <= h;
        hs_cyc[s].push_back(cycle + 1);
        hs_ack[s].push_back(a);
        hs_win[s].push_back(w);
        hs_tsecr[s].push_back(e);
      end

      // Timestamp clock
      if (cycle % 7 == 0) begin
        ts_now <= ts_now + 1;
        ts_cyc.push_back(cycle + 1);
        ts_val.push_back(ts_now + 1);
      end

      // Templates: written once, then now and then invalidated and rewritten
      tw_valid <= 0;
      td_valid <= 0;
      if (cycle >= tpl_next_cyc) begin
        case (tpl_phase)
          0: begin
            // Sometimes the template a trigger has just taken, written again at once
            bit hot = tpl_setup_done && s_trig_accept && $urandom % 6 == 0;
            if (!tpl_setup_done || $urandom % 200 == 0 || hot) begin
              tpl_target = hot ? int'(s_trig_template) :
                           tpl_setup_done ? $urandom % TPL_USED : tpl_target;
              td_valid <= 1;
              td_template <= TPL_W'(tpl_target);
              td_data <= tdesc(tpl_target, 0);
              tpl_word = 0;
              tpl_phase = 1;
              tpl_next_cyc = hot ? cycle + 2 : cycle + 6;
              if (hot) cov_hot_tpl++;
            end
          end
          1: begin
            // A word write waits for TPL_BUSY, as the host must
            if (!tpl_busy) begin
              logic [255:0] w = '0;
              if (tpl_word == 0) make_template(tpl_target);
              for (int j = 0; j < 32; j++) w[j*8+:8] = tpl_bytes[tpl_target][tpl_word*32+j];
              tw_valid <= 1;
              tw_template <= TPL_W'(tpl_target);
              tw_word <= 2'(tpl_word);
              tw_data <= w;
              tpl_word++;
              if (tpl_word == 4) tpl_phase = 2;
              tpl_next_cyc = cycle + 10;
            end
          end
          2: begin
            if (!tpl_busy) begin
              td_valid <= 1;
              td_template <= TPL_W'(tpl_target);
              td_data <= tdesc(tpl_target, 1);
              tpl_phase = 3;
              tpl_next_cyc = cycle + 2;
            end
          end
          default: begin
          end
        endcase
      end

      // Mirrors
      if (cycle > 40 && $urandom % 40 == 0) begin
        int s = $urandom % SESSIONS;
        int r = $urandom % 10;
        mir_credit[s*CREDIT_W+:CREDIT_W] <= (r < 6) ? 17'(2000 + $urandom % 60000) :
                                              (r < 9) ? 17'($urandom % 400) : 17'd0;
        mir_cwnd_lim[s] <= $urandom % 2;
        mir_mss[s*16+:16] <= 16'(100 + $urandom % 1400);
      end
      if (cycle - base == 41) begin
        for (int s = 0; s < SESSIONS; s++) begin
          mir_credit[s*CREDIT_W+:CREDIT_W] <= 17'(20000 + $urandom % 40000);
          mir_mss[s*16+:16] <= 16'(1460);
        end
      end
      // A release pulse comes from W and the mirror follows a cycle later
      srel_valid <= 0;
      if (srel_pend >= 0) begin
        mir_est[srel_pend] <= 0;
        est_cyc[srel_pend].push_back(cycle + 1);
        est_val[srel_pend].push_back(0);
        srel_pend = -1;
      end else if (cycle - base > 60 && !drain && $urandom % 250 == 0) begin
        // Mostly a session that has a frame pending, as an RST would find it
        int s = (active.size() != 0 && $urandom % 2 == 0) ? active[0].session :
                                                              $urandom % SESSIONS;
        if (mir_est[s] && $urandom % 2 == 0) begin
          srel_valid <= 1;
          srel_session <= SID_W'(s);
          srel_cyc[s].push_back(cycle + 1);
          srel_pend = s;
          cov_srel++;
        end else if (mir_est[s]) begin
          mir_est[s] <= 0;
          est_cyc[s].push_back(cycle + 1);
          est_val[s].push_back(0);
        end
      end
      for (int s = 0; s < SESSIONS; s++) begin
        if (!mir_est[s] && cycle - base > 60 && $urandom % 60 == 0) begin
          mir_est[s] <= 1;
          est_cyc[s].push_back(cycle + 1);
          est_val[s].push_back(1);
        end
      end
      if ($urandom % 15 == 0) begin
        int s = $urandom % SESSIONS;
        tb_ok[s] <= ($urandom % 8 != 0);
      end

      // Releases from the pipeline
      rel_valid <= 0;
      for (int j = 0; j < rel_at.size(); j++) begin
        if (rel_at[j] <= cycle) begin
          rel_valid <= 1;
          rel_session <= SID_W'(rel_sess[j]);
          rel_len <= 16'(rel_bytes[j]);
          rel_at.delete(j);
          rel_sess.delete(j);
          rel_bytes.delete(j);
          break;
        end
      end
      txo_ready <= ($urandom % 4 != 0);

      // Retransmission cells
      for (int j = free_at.size() - 1; j >= 0; j--) begin
        if (free_at[j] <= cycle) begin
          if (free_sess[j] < 0) begin
            int s = -1 - free_sess[j];
            res_cells[s] -= free_cells[j];
            res_total -= free_cells[j];
          end else begin
            used_cells[free_sess[j]] -= free_cells[j];
            used_total -= free_cells[j];
          end
          free_at.delete(j);
          free_sess.delete(j);
          free_cells.delete(j);
        end
      end
      if (cycle % 500 == 0) begin
        int p = $urandom % 10;
        bg_cells = (p < 5) ? 0 : (p < 8) ? $urandom % CELLS : CELLS - 1 - $urandom % 3;
        for (int s = 0; s < SESSIONS; s++) bg_room[s] = ($urandom % 4 == 0) ? QUOTA - 1 : 0;
      end
      begin
        int a = CELLS - used_total - res_total - bg_cells;
        cells_avail <= CCNT_W'(a < 0 ? 0 : a);
        for (int s = 0; s < SESSIONS; s++) begin
          int q = QUOTA - used_cells[s] - res_cells[s] - bg_room[s];
          cells_room[s*CCNT_W+:CCNT_W] <= CCNT_W'(q < 0 ? 0 : q);
        end
      end

      // Drain before the end
      drain = cycle + 500 >= max_cycles;
      for (int j = active.size() - 1; j >= 0; j--) if (active[j].outcome_seen) active.delete(j);

      // Quiet period for a VLAN change
      quiet = (cycle % 4000) > 3700;
      if (cycle % 4000 == 3999 && recs.size() != 0) begin
        bit busy = in_frame || bf_stream.size() != 0 || bf_offer != null;
        foreach (recs[j]) if (!recs[j].outcome_seen) busy = 1;
        if (!busy) cfg_vlan_en <= !cfg_vlan_en;
      end

      // Triggers
      s_trig_valid <= 0;
      if ((cycle - base < 60 || tpl_setup_done) && !quiet && !drain &&
          ($urandom % 5 == 0 || cycle - base == 40)) begin
        s_trig_valid <= 1;
        s_trig_session <= SID_W'($urandom % SESSIONS);
        s_trig_template <= TPL_W'(($urandom % 10 == 0) ? $urandom % TEMPLATES : $urandom % TPL_USED);
      end
      hr_valid <= 0;
      if (!quiet && !drain && $urandom % 20 == 0) begin
        hr_valid <= 1;
        hr_session <= SID_W'($urandom % SESSIONS);
        hr_len <= 16'(($urandom % 4 == 0) ? $urandom % 1600 + 1 : $urandom % 200 + 1);
      end

      // Decisions: planned ones, and now and then a random tag
      s_decide_valid <= 0;
      started_now = 0;
      for (int j = 0; j < plan_dec_cyc.size(); j++) begin
        if (plan_dec_cyc[j] <= cycle + 1 && !pre_reset) begin
          s_decide_valid <= 1;
          s_decide_tag <= 4'(plan_dec_rec[j].tag);
          s_decide_commit <= plan_dec_commit[j][0];
          plan_dec_cyc.delete(j);
          plan_dec_rec.delete(j);
          plan_dec_commit.delete(j);
          started_now = 1;
          break;
        end
      end
      if (!started_now && !drain && !pre_reset && $urandom % 150 == 0) begin
        s_decide_valid <= 1;
        s_decide_tag <= 4'($urandom);
        s_decide_commit <= $urandom % 2;
      end
      s_late_valid <= 0;
      started_now = 0;
      for (int j = 0; j < plan_late_cyc.size(); j++) begin
        if (plan_late_cyc[j] <= cycle + 1 && !pre_reset) begin
          s_late_valid <= 1;
          s_late_tag <= 4'(plan_late_rec[j].tag);
          s_late_index <= 2'(plan_late_idx[j]);
          s_late_data <= {$urandom, $urandom};
          plan_late_cyc.delete(j);
          plan_late_rec.delete(j);
          plan_late_idx.delete(j);
          started_now = 1;
          break;
        end
      end
      if (!started_now && !drain && !pre_reset && $urandom % 150 == 0) begin
        s_late_valid <= 1;
        s_late_tag <= 4'($urandom);
        s_late_index <= 2'($urandom);
        s_late_data <= {$urandom, $urandom};
      end

      // Builder: offer, take and stream
      // Fill: with the port free and no fast-path frame waiting, an offered frame that may lead
      // is taken at once
      if (bf_valid && bf_lead_ok && !bf_take && !in_frame && !(m_axis_tx_tvalid && !m_axis_tx_tready) &&
          bf_stream.size() == 0 && !dut.fp_valid && !s_trig_accept) begin
        bit fp_waiting = 0;
        foreach (active[j]) if (!active[j].started && !active[j].outcome_seen) fp_waiting = 1;
        if (!fp_waiting) fail($sformatf("builder frame s%0d offered with the port free and not taken",
                                        bf_offer.session));
      end
      if (bf_take) begin
        if (bf_offer == null) fail("bf_take with nothing offered");
        else begin
          bf_offer.take_cyc = cycle;
          // Fill: a frame taken with the port free (no beat held, nothing on its way) and
          // free to lead is presented in the next cycle, so no slot goes idle before it
          if (bf_offer.lead_ok && !in_frame && !(m_axis_tx_tvalid && !m_axis_tx_tready) &&
              bf_stream.size() == 0) begin
            bf_offer.lead_due = cycle + 1;
            cov_bf_free++;
          end
          if (bf_lead === 1'b1) begin
            if (!bf_offer.lead_ok) fail("first beat taken from a frame that may not lead");
            bf_offer.beat = 1;
            cov_bf_lead++;
          end
          if ($test$plusargs("trace"))
            $display("@%0d builder frame s%0d kind %0d raw %0d pure-like %0d taken", cycle,
                     bf_offer.session, bf_offer.kind, bf_offer.raw, bf_offer.len);
          bf_stream.push_back(bf_offer);
          bf_wire.push_back(bf_offer);
          // A queued fast-path frame goes first unless it is being aborted
          foreach (active[j]) begin
            fp_rec r = active[j];
            if (r.accept <= cycle && !r.started && !r.outcome_seen) begin
              bit excuse = 0;
              for (longint c = r.accept + 1; c <= cycle; c++)
                if (!est_at(r.session, c) || srel_at(r.session, c)) excuse = 1;
              foreach (r.dec_cyc[q]) if (r.dec_cyc[q] <= cycle && !r.dec_commit[q]) excuse = 1;
              if (!excuse) begin
                fail($sformatf("builder frame taken ahead of rec %0d accepted %0d", r.id, r.accept));
                foreach (active[q]) $display("  active rec %0d accept %0d started %0d tag %0d",
                                             active[q].id, active[q].accept, active[q].started,
                                             active[q].tag);
              end
            end
          end
          bf_offer = null;
        end
      end
      if (bf_beat_valid && bf_beat_ready) begin
        bf_stream[0].beat++;
        // A frame cut at a release holds the port until its last beat is drained
        if (bf_stream[0].beat * 8 >= bf_stream[0].bytes.size()) begin
          if (bf_stream[0].cut && cycle > last_end_cyc) last_end_cyc = cycle;
          void'(bf_stream.pop_front());
        end
      end
      if (bf_offer == null && !quiet && !drain && cycle - base > 60 && $urandom % 25 == 0)
        bf_offer = make_bf();
      bf_beat_valid <= bf_stream.size() != 0;
      bf_beat_data <= 0;
      bf_beat_keep <= 0;
      bf_beat_last <= 0;
      if (bf_stream.size() != 0) begin
        bf_frame f = bf_stream[0];
        logic [63:0] d = 0;
        logic [7:0] m = 0;
        for (int l = 0; l < 8; l++) begin
          if (f.beat * 8 + l < f.bytes.size()) begin
            d[l*8+:8] = f.bytes[f.beat*8+l];
            m[l] = 1;
          end
        end
        bf_beat_data <= d;
        bf_beat_keep <= m;
        bf_beat_last <= (f.beat + 1) * 8 >= f.bytes.size();
      end
      bf_valid <= bf_offer != null;
      bf_lead_ok <= bf_offer != null && bf_offer.lead_ok;
      for (int l = 0; l < 8; l++) bf_lead_data[l*8+:8] <= bf_offer != null ? bf_offer.bytes[l] : 8'd0;
      if (bf_offer != null) begin
        bf_kind <= 3'(bf_offer.kind);
        bf_raw <= bf_offer.raw;
        bf_session <= SID_W'(bf_offer.session);
        bf_seq <= bf_offer.seq;
        bf_len <= 16'(bf_offer.len);
        bf_rel <= 16'(bf_offer.rel);
        bf_ack <= bf_offer.ack;
        bf_tsval <= bf_offer.tsval;
        bf_tsecr <= bf_offer.tsecr;
        bf_fin <= bf_offer.fin;
        bf_store <= bf_offer.store;
        bf_pay_off <= 7'(bf_offer.pay_off);
      end

      // MAC ready: mostly high, with stalls
      m_axis_tx_tready <= ($urandom % 5 != 0);
    end

    // End of run
    if (cycle >= max_cycles) begin
      finish_run();
    end
  endtask

  // Everything in flight is gone after a reset, and the neighbours start over
  task automatic void_all();
    $display("reset at %0d with %0d triggers pending and %s on the wire", cycle,
             active.size(), in_frame ? "a frame" : "no frame");
    if (active.size() == 0 && !in_frame) fail("the reset found no traffic");
    foreach (active[j]) active[j].void_rec = 1;
    active.delete();
    // A frame that ended just before the reset loses its cell end
    foreach (cw_q[j]) if (cw_q[j].fp) cw_q[j].rec.void_rec = 1;
    if (cw_cur != null && cw_cur.fp && cw_state == 1) cw_cur.rec.void_rec = 1;
    plan_dec_cyc.delete();
    plan_dec_rec.delete();
    plan_dec_commit.delete();
    plan_late_cyc.delete();
    plan_late_rec.delete();
    plan_late_idx.delete();
    for (int t = 0; t < 16; t++) by_tag[t] = null;
    rel_at.delete();
    rel_sess.delete();
    rel_bytes.delete();
    free_at.delete();
    free_sess.delete();
    free_cells.delete();
    for (int s = 0; s < SESSIONS; s++) begin
      reserved[s] = 0;
      res_cells[s] = 0;
      used_cells[s] = 0;
      est_cyc[s].push_back(cycle + 1);
      est_val[s].push_back(0);
    end
    res_total = 0;
    used_total = 0;
    slot_busy[0] = 0;
    slot_busy[1] = 0;
    slot_gen[0] = 0;
    slot_gen[1] = 0;
    bf_offer = null;
    bf_stream.delete();
    bf_wire.delete();
    in_frame = 0;
    beat_held = 0;
    wire_rec = null;
    wire_bf = null;
    wire_cw = null;
    cw_q.delete();
    cw_cur = null;
    cw_state = 0;
    txo_kind_q.delete();
    txo_sess_q.delete();
    txo_seq_q.delete();
    txo_len_q.delete();
    txo_rel_q.delete();
    txo_ack_q.delete();
    txo_tsval_q.delete();
    txo_fin_q.delete();
    for (int t = 0; t < TEMPLATES; t++) tpl_valid_m[t] = 0;
    tpl_setup_done = 0;
    tpl_target = 0;
    tpl_phase = 0;
    tpl_next_cyc = 0;
  endtask

  // Drain and final checks
  task automatic finish_run();
    int open = 0;
    foreach (recs[j]) begin
      if (recs[j].void_rec) continue;
      if (!recs[j].outcome_seen) open++;
      else if (recs[j].releases != 1)
        fail($sformatf("rec %0d: released %0d times", recs[j].id, recs[j].releases));
    end
    if (open != 0) fail($sformatf("%0d triggers without an outcome", open));
    for (int s = 0; s < SESSIONS; s++) begin
      if (reserved[s] != 0 || dut.u_decide.reserved_reg[s*CREDIT_W+:CREDIT_W] != 0)
        fail($sformatf("session %0d: reserved bytes model %0d engine %0d after the drain", s,
                       reserved[s], dut.u_decide.reserved_reg[s*CREDIT_W+:CREDIT_W]));
      if (res_cells[s] != 0) fail($sformatf("session %0d: %0d cells still reserved", s, res_cells[s]));
    end
    if (got_cnt[CNT_FP_ACCEPT] != exp_accept) fail("accept count");
    if (got_cnt[CNT_FP_REFUSE] != exp_refuse) fail("refuse count");
    if (got_cnt[CNT_FP_COMMIT] != exp_commit) fail("commit count");
    if (got_cnt[CNT_FP_ABORT] != exp_abort) fail("abort count");
    if (got_cnt[CNT_FP_LATE_MISS] != exp_miss) fail("late-miss count");
    if (got_cnt[CNT_FP_NO_DECISION] != exp_nodec) fail("no-decision count");
    if (got_cnt[CNT_FP_TX_FRAMES] != exp_frames) fail("frame count");
    if (got_cnt[CNT_FP_STALE_TAG] + got_cnt[CNT_FP_STALE_TAG2] != exp_stale)
      fail($sformatf("stale count %0d, expected %0d",
                     got_cnt[CNT_FP_STALE_TAG] + got_cnt[CNT_FP_STALE_TAG2], exp_stale));
    // Coverage of the cases this test exists for
    if (max_cycles >= 20000) begin
      foreach (cov_reason[j]) if (j <= 8 && cov_reason[j] == 0)
        fail($sformatf("no trigger saw reason %0d", j));
      if (cov_host[RSN_OK] == 0 || cov_host[RSN_TOO_LONG] == 0 || cov_host[RSN_BUSY] == 0)
        fail("host reasons not covered");
      for (int j = 0; j <= 4; j++) if (cov_status[j] == 0)
        fail($sformatf("no outcome with status %0d", j));
      if (cov_cut == 0 || cov_held == 0 || cov_prestart == 0 || cov_idle_lat == 0 ||
          cov_busy_lat == 0 || cov_bf_store == 0 || cov_comp == 0 || $countones(cov_end_beat) < 6 ||
          cov_same_cycle == 0 || cov_hot_tpl == 0 || cov_tpl_wait == 0 || cov_eng_yield == 0)
        fail($sformatf("coverage cut %0d held %0d prestart %0d idle %0d busy %0d store %0d comp %0d end beats %b",
                       cov_cut, cov_held, cov_prestart, cov_idle_lat, cov_busy_lat,
                       cov_bf_store, cov_comp, cov_end_beat));
    end
    if (max_cycles >= 20000 && (cov_bf_free == 0 || cov_lead_idle == 0 || cov_lead_late == 0))
      fail("no builder frame taken with the port free, or none led with no feed or at a late end");
    if (reset_at > 0 && resets == 0) fail("the reset in mid-traffic did not happen");
    $display("resets in mid-traffic %0d", resets);
    $display("template writes held %0d cycles, sum reads behind beat reads %0d", cov_tpl_wait,
             cov_eng_yield);
    $display("builder frames passed by a fast-path frame of their session %0d", cov_bf_pass);
    $display("builder frames cut short by a release of their session %0d", cov_bf_cut);
    $display("builder frames taken with the port free %0d, leading with their first beat %0d",
             cov_bf_free, cov_bf_lead);
    $display("leads with no feed %0d, at a fast-path cancel %0d, at a late fast-path end %0d",
             cov_lead_idle, cov_lead_cancel, cov_lead_late);
    $display("session releases %0d", cov_srel);
    $display("cycles %0d accepted %0d refused %0d committed %0d aborted %0d (cut %0d held %0d before start %0d, ending beats %b) misses %0d no-decision %0d reset %0d stale %0d builder %0d idle starts %0d decision with late %0d",
             cycle, exp_accept, exp_refuse, exp_commit, exp_abort, cov_cut, cov_held,
             cov_prestart, cov_end_beat, exp_miss, exp_nodec, cov_status[OUT_ABORT_RESET],
             exp_stale, cov_bf, cov_idle_lat, cov_same_cycle);
    if (errors == 0) begin
      $display("PASS fast_path_seed%0d", seed);
      $finish;
    end else begin
      $display("FAIL fast_path_seed%0d: %s", seed, first_error);
      $fatal(1);
    end
  endtask

  // Watchdog: the run must end, and outcomes must keep coming
  initial begin
    #(64'd2 * (max_cycles + 100000));
    $display("FAIL fast_path_seed%0d: watchdog", seed);
    $fatal(1);
  end

  always @(posedge clk) begin
    if ($test$plusargs("dbg"))
      $display("dbg @%0d fpv %0d take %0d feed %0d occ %b ph0 %0d ph1 %0d act %0d/%0d s1 %0d hok %0d load %0d ov %0d rdy %0d bft %0d ord %0d trig %0d acc %0d",
               cycle + 1, dut.fp_valid, dut.fp_take, dut.u_tx_out.feed_reg, dut.occ_reg,
               dut.phase_reg[0], dut.phase_reg[1], dut.act_valid_reg, dut.act_slot_reg, dut.s1_reg,
               dut.hdr_ok_reg, dut.fp_load, m_axis_tx_tvalid, m_axis_tx_tready, bf_take,
               dut.order_reg, s_trig_valid, s_trig_accept);
  end

endmodule
