// Fast path: frame slots, late fields, decisions and outcomes
//
// A trigger is decided in its own cycle from flops and, when accepted, takes
// one of two frame slots. The head slot is handed to the output stage, which
// starts it in the cycle after the choice. The sequence number is read when
// the first beat is presented, and late fields and decisions are matched to
// their slot by tag, with the RFC 1624 difference kept per slot.
module otoe_fast_path #(
    parameter SESSIONS  = 64,
    parameter CELLS     = 2048,
    parameter TEMPLATES = 256
) (
    clk,
    rst,
    init_done,
    s_trig_valid,
    s_trig_session,
    s_trig_template,
    s_trig_accept,
    s_trig_reason,
    s_trig_tag,
    s_late_valid,
    s_late_tag,
    s_late_index,
    s_late_data,
    s_decide_valid,
    s_decide_tag,
    s_decide_commit,
    m_outcome_valid,
    m_outcome_tag,
    m_outcome_status,
    m_outcome_seq,
    m_outcome_session,
    m_axis_tx_tdata,
    m_axis_tx_tkeep,
    m_axis_tx_tvalid,
    m_axis_tx_tready,
    m_axis_tx_tlast,
    m_axis_tx_tuser,
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    cfg_vlan_pcp,
    scfg_valid,
    scfg_session,
    scfg_data,
    tw_valid,
    tw_template,
    tw_word,
    tw_data,
    td_valid,
    td_template,
    td_data,
    tpl_busy,
    hs_wr_valid,
    hs_wr_session,
    hs_wr_data,
    ts_now,
    mir_est,
    mir_credit,
    mir_mss,
    mir_cwnd_lim,
    rel_valid,
    rel_session,
    rel_len,
    srel_valid,
    srel_session,
    tb_ok,
    tb_take_valid,
    tb_take_session,
    sess_busy,
    cells_avail,
    cells_room,
    rsv_valid,
    rsv_session,
    rsv_len,
    rsv_rel_valid,
    rsv_rel_session,
    rsv_rel_len,
    hr_valid,
    hr_session,
    hr_len,
    hr_grant,
    hr_reason,
    hrel_valid,
    hrel_session,
    hrel_len,
    nsq_rd_session,
    nsq_rd_seq,
    nsq_adv_valid,
    nsq_adv_session,
    nsq_adv_len,
    nsq_adv_fp,
    proj_adj_valid,
    proj_adj_sub,
    proj_adj_session,
    proj_adj_len,
    bf_valid,
    bf_take,
    bf_kind,
    bf_raw,
    bf_session,
    bf_seq,
    bf_len,
    bf_rel,
    bf_ack,
    bf_pure,
    bf_tsval,
    bf_tsecr,
    bf_fin,
    bf_store,
    bf_pay_off,
    bf_lead_ok,
    bf_lead_data,
    bf_lead,
    bf_beat_valid,
    bf_beat_ready,
    bf_beat_data,
    bf_beat_keep,
    bf_beat_last,
    bf_drop,
    bf_withdraw,
    tx_end,
    cw_start_valid,
    cw_start_session,
    cw_start_seq,
    cw_start_len,
    cw_word_valid,
    cw_word_data,
    cw_end_valid,
    cw_end_commit,
    cw_end_sum,
    txo_valid,
    txo_ready,
    txo_session,
    txo_data,
    cnt_fp
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam CCNT_W = $clog2(CELLS) + 1;

  localparam PH_QUEUED = 3'd0;
  localparam PH_TAKEN = 3'd1;
  localparam PH_LOAD = 3'd2;
  localparam PH_DRAIN = 3'd3;
  localparam PH_DONE = 3'd4;

  input wire clk;
  input wire rst;
  input wire init_done;

  // Trigger, late fields, decisions and outcomes
  input wire s_trig_valid;
  input wire [SID_W-1:0] s_trig_session;
  input wire [TPL_W-1:0] s_trig_template;
  output wire s_trig_accept;
  output wire [3:0] s_trig_reason;
  output wire [3:0] s_trig_tag;
  input wire s_late_valid;
  input wire [3:0] s_late_tag;
  input wire [1:0] s_late_index;
  input wire [63:0] s_late_data;
  input wire s_decide_valid;
  input wire [3:0] s_decide_tag;
  input wire s_decide_commit;
  output wire m_outcome_valid;
  output wire [3:0] m_outcome_tag;
  output wire [3:0] m_outcome_status;
  output wire [31:0] m_outcome_seq;
  output wire [SID_W-1:0] m_outcome_session;

  // MAC transmit
  output wire [63:0] m_axis_tx_tdata;
  output wire [7:0] m_axis_tx_tkeep;
  output wire m_axis_tx_tvalid;
  input wire m_axis_tx_tready;
  output wire m_axis_tx_tlast;
  output wire m_axis_tx_tuser;

  // Configuration and shadows
  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire [2:0] cfg_vlan_pcp;
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_W-1:0] scfg_data;
  input wire tw_valid;
  input wire [TPL_W-1:0] tw_template;
  input wire [1:0] tw_word;
  input wire [WORD256_W-1:0] tw_data;
  input wire td_valid;
  input wire [TPL_W-1:0] td_template;
  input wire [TDESC_W-1:0] td_data;
  output wire tpl_busy;
  input wire hs_wr_valid;
  input wire [SID_W-1:0] hs_wr_session;
  input wire [HS_W-1:0] hs_wr_data;
  input wire [TS_W-1:0] ts_now;

  // Mirrors and reservations
  input wire [SESSIONS-1:0] mir_est;
  input wire [SESSIONS*CREDIT_W-1:0] mir_credit;
  input wire [SESSIONS*16-1:0] mir_mss;
  input wire [SESSIONS-1:0] mir_cwnd_lim;
  input wire rel_valid;
  input wire [SID_W-1:0] rel_session;
  input wire [LEN_W-1:0] rel_len;
  input wire srel_valid;
  input wire [SID_W-1:0] srel_session;
  input wire [SESSIONS-1:0] tb_ok;
  output wire tb_take_valid;
  output wire [SID_W-1:0] tb_take_session;
  output wire [SESSIONS-1:0] sess_busy;
  input wire [CCNT_W-1:0] cells_avail;
  input wire [SESSIONS*CCNT_W-1:0] cells_room;
  output wire rsv_valid;
  output wire [SID_W-1:0] rsv_session;
  output wire [LEN_W-1:0] rsv_len;
  output wire rsv_rel_valid;
  output wire [SID_W-1:0] rsv_rel_session;
  output wire [LEN_W-1:0] rsv_rel_len;
  input wire hr_valid;
  input wire [SID_W-1:0] hr_session;
  input wire [LEN_W-1:0] hr_len;
  output wire hr_grant;
  output wire [REASON_W-1:0] hr_reason;
  input wire hrel_valid;
  input wire [SID_W-1:0] hrel_session;
  input wire [LEN_W-1:0] hrel_len;

  // Next-sequence table
  output wire [SID_W-1:0] nsq_rd_session;
  input wire [SEQ_W-1:0] nsq_rd_seq;
  output wire nsq_adv_valid;
  output wire [SID_W-1:0] nsq_adv_session;
  output wire [LEN_W-1:0] nsq_adv_len;
  output wire nsq_adv_fp;
  output wire proj_adj_valid;
  output wire proj_adj_sub;
  output wire [SID_W-1:0] proj_adj_session;
  output wire [LEN_W-1:0] proj_adj_len;

  // Builder frames
  input wire bf_valid;
  output wire bf_take;
  input wire [TXK_W-1:0] bf_kind;
  input wire bf_raw;
  input wire [SID_W-1:0] bf_session;
  input wire [SEQ_W-1:0] bf_seq;
  input wire [LEN_W-1:0] bf_len;
  input wire [LEN_W-1:0] bf_rel;
  input wire [SEQ_W-1:0] bf_ack;
  input wire bf_pure;
  input wire [TS_W-1:0] bf_tsval;
  input wire [TS_W-1:0] bf_tsecr;
  input wire bf_fin;
  input wire bf_store;
  input wire [6:0] bf_pay_off;
  input wire bf_lead_ok;
  input wire [63:0] bf_lead_data;
  output wire bf_lead;
  input wire bf_beat_valid;
  output wire bf_beat_ready;
  input wire [63:0] bf_beat_data;
  input wire [7:0] bf_beat_keep;
  input wire bf_beat_last;
  output wire bf_drop;
  input wire bf_withdraw;

  // Frame end on the MAC, in the order of the transmit outcomes
  output wire tx_end;

  // Cell writes and transmit outcomes
  output wire cw_start_valid;
  output wire [SID_W-1:0] cw_start_session;
  output wire [SEQ_W-1:0] cw_start_seq;
  output wire [LEN_W-1:0] cw_start_len;
  output wire cw_word_valid;
  output wire [WORD256_W-1:0] cw_word_data;
  output wire cw_end_valid;
  output wire cw_end_commit;
  output wire [15:0] cw_end_sum;
  output wire txo_valid;
  input wire txo_ready;
  output wire [SID_W-1:0] txo_session;
  output wire [TXE_W-1:0] txo_data;
  output wire [CNT_FP_W-1:0] cnt_fp;

  `include "otoe_csum.vh"

  // Slot state
  reg [1:0] occ_reg;
  reg [1:0] occ_next;
  reg [2:0] phase_reg[0:1];
  reg [2:0] phase_next[0:1];
  reg [TAG_GEN_W-1:0] gen_reg[0:1];
  reg [TAG_GEN_W-1:0] gen_next[0:1];
  reg [SID_W-1:0] sess_reg[0:1];
  reg [SID_W-1:0] sess_next[0:1];
  reg [TPL_W-1:0] tpl_reg[0:1];
  reg [TPL_W-1:0] tpl_next[0:1];
  reg [7:0] len_reg[0:1];
  reg [7:0] len_next[0:1];
  reg [1:0] open_reg;
  reg [1:0] open_next;
  reg [1:0] decided_reg;
  reg [1:0] decided_next;
  reg [1:0] pend_abort_reg;
  reg [1:0] pend_abort_next;
  reg [STATUS_W-1:0] status_reg[0:1];
  reg [STATUS_W-1:0] status_next[0:1];
  reg order_reg;
  reg order_next;

  // Slot descriptor copies
  reg [47:0] late_desc_reg[0:1];
  reg [47:0] late_desc_next[0:1];
  reg [1:0] comp_en_reg;
  reg [1:0] comp_en_next;
  reg [6:0] comp_off_reg[0:1];
  reg [6:0] comp_off_next[0:1];
  reg [15:0] pay_sum_reg[0:1];
  reg [15:0] pay_sum_next[0:1];
  reg [15:0] comp_sum_reg[0:1];
  reg [15:0] comp_sum_next[0:1];
  reg desc_pend_reg;
  reg desc_slot_reg;

  // Late fields per slot
  reg [255:0] late_data_reg[0:1];
  reg [255:0] late_data_next[0:1];
  reg [3:0] late_got_reg[0:1];
  reg [3:0] late_got_next[0:1];
  reg [63:0] late_sum_reg[0:1];
  reg [63:0] late_sum_next[0:1];
  reg [15:0] delta_reg[0:1];
  reg [15:0] delta_next[0:1];

  // Late-field sum pipeline
  reg lp_valid_reg;
  reg lp_valid_next;
  reg lp_slot_reg;
  reg lp_slot_next;
  reg [1:0] lp_index_reg;
  reg [1:0] lp_index_next;
  reg [TAG_GEN_W-1:0] lp_gen_reg;
  reg [TAG_GEN_W-1:0] lp_gen_next;
  reg [63:0] lp_data_reg;
  reg [63:0] lp_data_next;
  reg lp_odd_reg;
  reg lp_odd_next;
  reg up_valid_reg;
  reg up_valid_next;
  reg up_slot_reg;
  reg up_slot_next;
  reg [TAG_GEN_W-1:0] up_gen_reg;
  reg [TAG_GEN_W-1:0] up_gen_next;
  reg [15:0] up_old_reg;
  reg [15:0] up_old_next;
  reg [15:0] up_new_reg;
  reg [15:0] up_new_next;

  // Frame on the wire and the one being loaded
  reg act_valid_reg;
  reg act_valid_next;
  reg act_slot_reg;
  reg act_slot_next;
  reg wire_slot_reg;
  reg wire_slot_next;
  reg s1_reg;
  reg hdr_ok_reg;
  reg hdr_ok_next;
  reg r_pend_reg;
  reg [4:0] beat_reg;
  reg [4:0] beat_next;

  // Per-slot frame values
  reg [SEQ_W-1:0] seq_reg[0:1];
  reg [SEQ_W-1:0] seq_next[0:1];
  reg [SEQ_W-1:0] ack_reg[0:1];
  reg [SEQ_W-1:0] ack_next[0:1];
  reg [TS_W-1:0] tsval_reg[0:1];
  reg [TS_W-1:0] tsval_next[0:1];
  reg [6:0] pay_off_reg[0:1];
  reg [6:0] pay_off_next[0:1];

  // Decision
  wire [TEMPLATES-1:0] tpl_valid;
  wire [TEMPLATES*8-1:0] tpl_len;
  wire trig_ok;
  wire [3:0] trig_reason;
  wire trig_slot;
  wire [7:0] trig_len;
  wire trig_accept;
  wire [3:0] host_reason;
  wire host_grant;

  // Per-cycle events
  reg [1:0] late_live;
  reg [1:0] dec_live;
  reg [1:0] late_hit;
  reg [1:0] late_miss;
  reg [1:0] late_take;
  reg [1:0] dec_hit;
  reg [1:0] strat_abort;
  reg [1:0] commit_now;
  reg [1:0] reset_abort;
  reg [1:0] nodec_abort;
  reg [1:0] abort_now;
  reg [STATUS_W-1:0] abort_status[0:1];
  reg late_stale;
  reg dec_stale;
  reg [1:0] fresh_slot;
  reg [1:0] fresh_last_slot;
  reg [6:0] miss_off;
  reg [9:0] miss_first;
  reg [1:0] late_en;

  // Beat assembly
  wire fp_take;
  wire fp_load;
  wire fp_room;
  wire out_fresh;
  wire out_fp;
  wire out_last;
  wire fp_end;
  wire fp_end_commit;
  reg fp_valid;
  reg q_slot;
  reg fp_cancel;
  reg fp_beat_valid;
  wire [63:0] fp_beat_data;
  wire [7:0] fp_beat_keep;
  wire beat_last;
  reg fp_beat_last;
  reg fp_beat_user;
  reg fp_or_last;
  reg fp_or_user;
  reg [SEQ_W-1:0] wire_seq;

  // Frame being loaded
  wire [6:0] pay_off_cur;
  wire [SEQ_W-1:0] start_ack;
  wire [5:0] tpl_chunk;
  wire [63:0] tpl_data;

  // Late-field sum
  reg [15:0] late_word;
  reg [17:0] late_acc;
  reg [47:0] lp_desc;
  reg [3:0] lp_width;

  // Outcome
  reg out_valid;
  reg [3:0] out_tag;
  reg [3:0] out_status;
  reg [31:0] out_seq;
  reg [SID_W-1:0] out_session;
  reg done_emit;
  reg done_slot;
  reg [SESSIONS-1:0] busy_vec;
  reg [CNT_FP_W-1:0] cnt;

  wire desc_rd_en;
  wire [47:0] desc_late;
  wire desc_comp_en;
  wire [6:0] desc_comp_off;
  wire [15:0] desc_pay_sum;
  wire [63:0] desc_orig_sum;
  wire [15:0] desc_comp_sum;
  wire br_en;
  wire [TPL_W+1:0] br_addr;
  wire [255:0] br_data;
  wire tx_frame;

  integer k;
  integer l;

  otoe_tpl_store #(
      .TEMPLATES(TEMPLATES)
  ) u_tpl_store (
      .clk(clk),
      .rst(rst),
      .tw_valid(tw_valid),
      .tw_template(tw_template),
      .tw_word(tw_word),
      .tw_data(tw_data),
      .td_valid(td_valid),
      .td_template(td_template),
      .td_data(td_data),
      .tpl_busy(tpl_busy),
      .tpl_valid(tpl_valid),
      .tpl_len(tpl_len),
      .desc_rd_en(desc_rd_en),
      .desc_rd_template(s_trig_template),
      .desc_late(desc_late),
      .desc_comp_en(desc_comp_en),
      .desc_comp_off(desc_comp_off),
      .desc_pay_sum(desc_pay_sum),
      .desc_orig_sum(desc_orig_sum),
      .desc_comp_sum(desc_comp_sum),
      .slot_occ(occ_reg),
      .slot_template({tpl_reg[1], tpl_reg[0]}),
      .br_en(br_en),
      .br_addr(br_addr),
      .br_data(br_data)
  );

  assign desc_rd_en = trig_accept;

  // Template chunks
  otoe_fp_reader #(
      .TEMPLATES(TEMPLATES)
  ) u_reader (
      .clk       (clk),
      .rst       (rst),
      .start     (s1_reg),
      .take      (s1_reg || (fp_load && beat_reg != 5'd0)),
      .template  (tpl_reg[act_slot_reg]),
      .chunk     (tpl_chunk),
      .rd_en     (br_en),
      .rd_addr   (br_addr),
      .rd_data   (br_data),
      .chunk_data(tpl_data)
  );

  // Beats of the frame being loaded
  otoe_fp_beat #(
      .SESSIONS(SESSIONS)
  ) u_beat (
      .clk          (clk),
      .rst          (rst),
      .cfg_port_mac (cfg_port_mac),
      .cfg_port_ip  (cfg_port_ip),
      .cfg_vlan_en  (cfg_vlan_en),
      .cfg_vlan_id  (cfg_vlan_id),
      .cfg_vlan_pcp (cfg_vlan_pcp),
      .scfg_valid   (scfg_valid),
      .scfg_session (scfg_session),
      .scfg_data    (scfg_data),
      .hs_wr_valid  (hs_wr_valid),
      .hs_wr_session(hs_wr_session),
      .hs_wr_data   (hs_wr_data),
      .rd_en        (fp_take),
      .rd_session   (sess_reg[q_slot]),
      .start        (s1_reg),
      .hdr_live     (act_valid_reg && beat_reg == 5'd0),
      .load         (fp_load),
      .beat         (beat_reg),
      .seq_pend     (r_pend_reg),
      .act_len      (len_reg[act_slot_reg]),
      .act_seq      (seq_reg[act_slot_reg]),
      .act_ack      (ack_reg[act_slot_reg]),
      .act_tsval    (tsval_reg[act_slot_reg]),
      .act_pay_sum  (pay_sum_reg[act_slot_reg]),
      .wire_seq     (seq_reg[wire_slot_reg]),
      .act_late_desc(late_desc_reg[act_slot_reg]),
      .act_comp_en  (comp_en_reg[act_slot_reg]),
      .act_comp_off (comp_off_reg[act_slot_reg]),
      .act_comp_sum (comp_sum_reg[act_slot_reg]),
      .act_delta    (delta_reg[act_slot_reg]),
      .act_late_data(late_data_reg[act_slot_reg]),
      .act_late_got (late_got_reg[act_slot_reg]),
      .late_bypass  (up_valid_reg && up_slot_reg == act_slot_reg),
      .late_old     (up_old_reg),
      .late_new     (up_new_reg),
      .pay_off      (pay_off_cur),
      .start_ack    (start_ack),
      .tpl_chunk    (tpl_chunk),
      .tpl_data     (tpl_data),
      .beat_data    (fp_beat_data),
      .beat_keep    (fp_beat_keep),
      .beat_last    (beat_last)
  );

  // Trigger and host decisions
  otoe_fp_decide #(
      .SESSIONS (SESSIONS),
      .CELLS    (CELLS),
      .TEMPLATES(TEMPLATES)
  ) u_decide (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .s_trig_valid   (s_trig_valid),
      .s_trig_session (s_trig_session),
      .s_trig_template(s_trig_template),
      .tpl_valid      (tpl_valid),
      .tpl_len        (tpl_len),
      .slots_full     (occ_reg == 2'b11),
      .mir_est        (mir_est),
      .mir_credit     (mir_credit),
      .mir_mss        (mir_mss),
      .mir_cwnd_lim   (mir_cwnd_lim),
      .tb_ok          (tb_ok),
      .cells_avail    (cells_avail),
      .cells_room     (cells_room),
      .hr_valid       (hr_valid),
      .hr_session     (hr_session),
      .hr_len         (hr_len),
      .rel_valid      (rel_valid),
      .rel_session    (rel_session),
      .rel_len        (rel_len),
      .drop_valid     (done_emit),
      .drop_session   (sess_reg[done_slot]),
      .drop_len       (len_reg[done_slot]),
      .hrel_valid     (hrel_valid),
      .hrel_session   (hrel_session),
      .hrel_len       (hrel_len),
      .trig_ok        (trig_ok),
      .trig_reason    (trig_reason),
      .trig_accept    (trig_accept),
      .trig_len       (trig_len),
      .host_grant     (host_grant),
      .host_reason    (host_reason)
  );

  assign trig_slot = occ_reg[0];

  // Late fields, decisions and aborts
  always @* begin
    late_stale = 1'b0;
    dec_stale  = 1'b0;
    miss_off   = 7'd0;
    miss_first = 10'd0;
    late_en    = 2'b00;
    for (k = 0; k < 2; k = k + 1) begin
      fresh_slot[k] = out_fresh && out_fp && wire_slot_reg == k[0];
      fresh_last_slot[k] = fresh_slot[k] && out_last;
      late_live[k] = s_late_valid && s_late_tag[0] == k[0] && occ_reg[k] &&
                     s_late_tag[3:1] == gen_reg[k];
      dec_live[k] = s_decide_valid && s_decide_tag[0] == k[0] && occ_reg[k] &&
                    s_decide_tag[3:1] == gen_reg[k];
      late_hit[k] = late_live[k] && open_reg[k];
      // A commit is final only at the last beat, so an abort after a commit
      // still hits, and a second commit changes nothing
      dec_hit[k] = dec_live[k] && open_reg[k];

      // A field whose first beat is loaded now or earlier has missed
      miss_off = late_desc_reg[k][s_late_index*TD_LATE_W+TD_LATE_OFF+:7];
      miss_first = {3'd0, pay_off_reg[k]} + {3'd0, miss_off};
      late_en[k] = late_desc_reg[k][s_late_index*TD_LATE_W+TD_LATE_EN];
      late_miss[k]  = late_hit[k] && late_en[k] &&
                      (phase_reg[k] == PH_DRAIN ||
                       (phase_reg[k] == PH_LOAD &&
                        (miss_first[9:3] < {2'd0, beat_reg} ||
                         (miss_first[9:3] == {2'd0, beat_reg} && fp_room))));
      strat_abort[k] = dec_hit[k] && !s_decide_commit;
      commit_now[k] = dec_hit[k] && s_decide_commit;
      // A release ends every open frame of the session, committed or not. A trigger
      // accepted in the release cycle still sees the old mirror and is caught by
      // mir_est in the next cycle, before it can be chosen.
      reset_abort[k] = occ_reg[k] && open_reg[k] &&
                       ((!decided_reg[k] && !mir_est[sess_reg[k]]) ||
                        (srel_valid && srel_session == sess_reg[k]));
      nodec_abort[k] = fresh_last_slot[k] && open_reg[k] && !decided_reg[k] && !commit_now[k];
      late_take[k] = late_hit[k] && !late_miss[k] && !strat_abort[k];

      abort_status[k] = OUT_ABORT_NODEC;
      if (late_miss[k]) begin
        abort_status[k] = OUT_ABORT_LATE;
      end else if (strat_abort[k]) begin
        abort_status[k] = OUT_ABORT_STRAT;
      end else if (reset_abort[k]) begin
        abort_status[k] = OUT_ABORT_RESET;
      end
      abort_now[k] = strat_abort[k] || late_miss[k] || reset_abort[k] || nodec_abort[k];
    end
    // A slot holds its frame until the outcome, so a field or decision that comes
    // after the frame closed but before the outcome is dropped without counting
    late_stale = s_late_valid && init_done && late_live == 2'b00;
    dec_stale  = s_decide_valid && init_done && dec_live == 2'b00;
  end

  // Frame handed to the output stage
  always @* begin
    q_slot = (occ_reg[order_reg] && phase_reg[order_reg] == PH_QUEUED && !abort_now[order_reg]) ?
        order_reg : !order_reg;
    fp_valid = occ_reg[q_slot] && phase_reg[q_slot] == PH_QUEUED && !abort_now[q_slot];
  end

  // Beat to the output stage, with aborts
  always @* begin
    fp_beat_last  = beat_last;
    fp_beat_user  = 1'b0;
    fp_cancel     = 1'b0;
    fp_or_last    = 1'b0;
    fp_or_user    = 1'b0;
    fp_beat_valid = act_valid_reg && hdr_ok_reg;
    if (act_valid_reg && abort_now[act_slot_reg]) begin
      if (phase_reg[act_slot_reg] == PH_TAKEN) begin
        fp_cancel     = 1'b1;
        fp_beat_valid = 1'b0;
      end else if (fresh_slot[act_slot_reg]) begin
        fp_beat_valid = 1'b0;
      end else begin
        fp_beat_last = 1'b1;
        fp_beat_user = 1'b1;
      end
    end
    if (act_valid_reg && pend_abort_reg[act_slot_reg]) begin
      fp_beat_last = 1'b1;
      fp_beat_user = 1'b1;
    end

    // Aborts and missing decisions on a beat shown for the first time
    for (k = 0; k < 2; k = k + 1) begin
      if (fresh_slot[k] && abort_now[k]) begin
        fp_or_user = 1'b1;
        if (!out_last) begin
          fp_or_last = 1'b1;
        end
      end
    end
  end

  // Outcomes
  always @* begin
    wire_seq = r_pend_reg ? nsq_rd_seq : seq_reg[wire_slot_reg];
    done_emit = 1'b0;
    done_slot = order_reg;
    out_valid = 1'b0;
    out_tag = {gen_reg[wire_slot_reg], wire_slot_reg};
    out_session = sess_reg[wire_slot_reg];
    out_seq = wire_seq;
    out_status  = fp_end_commit ? OUT_COMMITTED :
                  (abort_now[wire_slot_reg] ? abort_status[wire_slot_reg] :
                   status_reg[wire_slot_reg]);
    if (fp_end) begin
      out_valid = 1'b1;
    end else begin
      if (occ_reg[order_reg] && phase_reg[order_reg] == PH_DONE) begin
        done_emit = 1'b1;
        done_slot = order_reg;
      end else if (occ_reg[!order_reg] && phase_reg[!order_reg] == PH_DONE) begin
        done_emit = 1'b1;
        done_slot = !order_reg;
      end
      if (done_emit) begin
        out_valid   = 1'b1;
        out_tag     = {gen_reg[done_slot], done_slot};
        out_session = sess_reg[done_slot];
        out_seq     = 32'd0;
        out_status  = status_reg[done_slot];
      end
    end

    busy_vec = {SESSIONS{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      if (occ_reg[k]) begin
        busy_vec[sess_reg[k]] = 1'b1;
      end
    end

    cnt = {CNT_FP_W{1'b0}};
    cnt[CNT_FP_ACCEPT] = trig_accept;
    cnt[CNT_FP_REFUSE] = s_trig_valid && !trig_ok;
    cnt[CNT_FP_COMMIT] = out_valid && out_status == OUT_COMMITTED;
    cnt[CNT_FP_ABORT] = out_valid && out_status != OUT_COMMITTED;
    cnt[CNT_FP_LATE_MISS] = late_miss[0] || late_miss[1];
    cnt[CNT_FP_NO_DECISION] = (nodec_abort[0] && !strat_abort[0] && !late_miss[0] &&
                               !reset_abort[0]) ||
                              (nodec_abort[1] && !strat_abort[1] && !late_miss[1] &&
                               !reset_abort[1]);
    cnt[CNT_FP_STALE_TAG] = late_stale;
    cnt[CNT_FP_STALE_TAG2] = dec_stale;
  end

  // Late field masked to its width as it arrives
  // A field can arrive in the cycle its slot copies the descriptor, so that copy
  // is taken directly from the descriptor RAM.
  always @* begin
    lp_desc = (desc_pend_reg && desc_slot_reg == s_late_tag[0]) ? desc_late :
        late_desc_reg[s_late_tag[0]];
    lp_width = lp_desc[s_late_index*TD_LATE_W+TD_LATE_WIDTH+:4];
    lp_odd_next = lp_desc[s_late_index*TD_LATE_W+TD_LATE_OFF];
    lp_data_next = 64'd0;
    for (l = 0; l < 8; l = l + 1) begin
      if (l[3:0] < lp_width) begin
        lp_data_next[l*8+:8] = s_late_data[l*8+:8];
      end
    end
  end

  // Late-field sums
  always @* begin
    late_acc = 18'd0;
    for (l = 0; l < 8; l = l + 2) begin
      late_word = {lp_data_reg[l*8+:8], lp_data_reg[l*8+8+:8]};
      late_acc  = late_acc + {2'd0, late_word};
    end
    late_word = csum_fold({4'd0, late_acc});
    if (lp_odd_reg) begin
      late_word = {late_word[7:0], late_word[15:8]};
    end
  end

  // Next state
  always @* begin
    occ_next        = occ_reg;
    open_next       = open_reg;
    decided_next    = decided_reg;
    pend_abort_next = pend_abort_reg;
    order_next      = order_reg;
    comp_en_next    = comp_en_reg;
    act_valid_next  = act_valid_reg;
    act_slot_next   = act_slot_reg;
    wire_slot_next  = wire_slot_reg;
    hdr_ok_next     = hdr_ok_reg;
    beat_next       = beat_reg;
    lp_valid_next   = 1'b0;
    lp_slot_next    = s_late_tag[0];
    lp_index_next   = s_late_index;
    lp_gen_next     = s_late_tag[3:1];
    up_valid_next   = 1'b0;
    up_slot_next    = lp_slot_reg;
    up_gen_next     = lp_gen_reg;
    up_old_next     = late_sum_reg[lp_slot_reg][lp_index_reg*16+:16];
    up_new_next     = late_word;
    for (k = 0; k < 2; k = k + 1) begin
      phase_next[k]     = phase_reg[k];
      gen_next[k]       = gen_reg[k];
      sess_next[k]      = sess_reg[k];
      tpl_next[k]       = tpl_reg[k];
      len_next[k]       = len_reg[k];
      status_next[k]    = status_reg[k];
      late_desc_next[k] = late_desc_reg[k];
      comp_off_next[k]  = comp_off_reg[k];
      pay_sum_next[k]   = pay_sum_reg[k];
      comp_sum_next[k]  = comp_sum_reg[k];
      late_data_next[k] = late_data_reg[k];
      late_got_next[k]  = late_got_reg[k];
      late_sum_next[k]  = late_sum_reg[k];
      delta_next[k]     = delta_reg[k];
      seq_next[k]       = seq_reg[k];
      ack_next[k]       = ack_reg[k];
      tsval_next[k]     = tsval_reg[k];
      pay_off_next[k]   = pay_off_reg[k];
    end

    // Late data and its sum
    for (k = 0; k < 2; k = k + 1) begin
      if (late_take[k]) begin
        late_data_next[k][s_late_index*64+:64] = s_late_data;
        late_got_next[k][s_late_index] = 1'b1;
        lp_valid_next = 1'b1;
      end
    end
    // The enable is read here because a field can arrive before the descriptor copy
    if (lp_valid_reg && occ_reg[lp_slot_reg] && gen_reg[lp_slot_reg] == lp_gen_reg &&
        late_desc_reg[lp_slot_reg][lp_index_reg*TD_LATE_W+TD_LATE_EN]) begin
      late_sum_next[lp_slot_reg][lp_index_reg*16+:16] = late_word;
      up_valid_next = 1'b1;
    end
    // Old and new are swapped on purpose: the compensation field takes the
    // late bytes' difference back out of the sum
    if (up_valid_reg && occ_reg[up_slot_reg] && gen_reg[up_slot_reg] == up_gen_reg) begin
      delta_next[up_slot_reg] = csum_patch(delta_reg[up_slot_reg], up_new_reg, up_old_reg);
    end

    // Descriptor copy the cycle after the accept
    if (desc_pend_reg) begin
      late_desc_next[desc_slot_reg] = desc_late;
      comp_en_next[desc_slot_reg]   = desc_comp_en;
      comp_off_next[desc_slot_reg]  = desc_comp_off;
      pay_sum_next[desc_slot_reg]   = desc_pay_sum;
      comp_sum_next[desc_slot_reg]  = desc_comp_sum;
      late_sum_next[desc_slot_reg]  = desc_orig_sum;
    end

    // Decisions
    for (k = 0; k < 2; k = k + 1) begin
      if (commit_now[k] && !abort_now[k]) begin
        decided_next[k] = 1'b1;
      end
      if (abort_now[k]) begin
        open_next[k]    = 1'b0;
        decided_next[k] = 1'b1;
        status_next[k]  = abort_status[k];
        case (phase_reg[k])
          PH_QUEUED: begin
            phase_next[k] = PH_DONE;
          end
          PH_TAKEN: begin
            phase_next[k]  = PH_DONE;
            act_valid_next = 1'b0;
            hdr_ok_next    = 1'b0;
          end
          PH_LOAD: begin
            if (!fresh_slot[k] && !(fp_load && act_slot_reg == k[0])) begin
              pend_abort_next[k] = 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
      if (fresh_last_slot[k]) begin
        open_next[k] = 1'b0;
      end
    end

    // Frame start, loads and end
    // The ACK number follows rcv_nxt until the first beat loads
    if (act_valid_reg && beat_reg == 5'd0) begin
      ack_next[act_slot_reg] = start_ack;
    end
    if (s1_reg) begin
      tsval_next[act_slot_reg]   = ts_now;
      pay_off_next[act_slot_reg] = pay_off_cur;
    end
    if (fp_load) begin
      beat_next = beat_reg + 5'd1;
      if (beat_reg == 5'd0) begin
        phase_next[act_slot_reg] = PH_LOAD;
        wire_slot_next           = act_slot_reg;
      end
      if (fp_beat_last) begin
        phase_next[act_slot_reg]      = PH_DRAIN;
        pend_abort_next[act_slot_reg] = 1'b0;
        act_valid_next                = 1'b0;
        hdr_ok_next                   = 1'b0;
      end
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (fresh_slot[k] && abort_now[k] && !out_last) begin
        phase_next[k]  = PH_DRAIN;
        act_valid_next = 1'b0;
        hdr_ok_next    = 1'b0;
      end
    end
    if (fp_take) begin
      phase_next[q_slot] = PH_TAKEN;
      act_valid_next     = 1'b1;
      act_slot_next      = q_slot;
      hdr_ok_next        = 1'b1;
      beat_next          = 5'd0;
    end
    if (r_pend_reg) begin
      seq_next[wire_slot_reg] = nsq_rd_seq;
    end
    if (fp_end) begin
      occ_next[wire_slot_reg] = 1'b0;
      order_next = !wire_slot_reg;
    end
    if (done_emit) begin
      occ_next[done_slot] = 1'b0;
      order_next = !done_slot;
      seq_next[done_slot] = 32'd0;
    end

    // Accept
    if (trig_accept) begin
      occ_next[trig_slot]        = 1'b1;
      phase_next[trig_slot]      = PH_QUEUED;
      gen_next[trig_slot]        = gen_reg[trig_slot] + 3'd1;
      sess_next[trig_slot]       = s_trig_session;
      tpl_next[trig_slot]        = s_trig_template;
      len_next[trig_slot]        = trig_len;
      open_next[trig_slot]       = 1'b1;
      decided_next[trig_slot]    = 1'b0;
      pend_abort_next[trig_slot] = 1'b0;
      late_got_next[trig_slot]   = 4'd0;
      delta_next[trig_slot]      = 16'd0;
      status_next[trig_slot]     = OUT_COMMITTED;
      if (occ_reg[!trig_slot] && !(fp_end && wire_slot_reg != trig_slot) &&
          !(done_emit && done_slot != trig_slot)) begin
        order_next = !trig_slot;
      end else begin
        order_next = trig_slot;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      occ_reg        <= 2'b00;
      open_reg       <= 2'b00;
      decided_reg    <= 2'b00;
      pend_abort_reg <= 2'b00;
      order_reg      <= 1'b0;
      act_valid_reg  <= 1'b0;
      act_slot_reg   <= 1'b0;
      wire_slot_reg  <= 1'b0;
      hdr_ok_reg     <= 1'b0;
      s1_reg         <= 1'b0;
      r_pend_reg     <= 1'b0;
      beat_reg       <= 5'd0;
      desc_pend_reg  <= 1'b0;
      lp_valid_reg   <= 1'b0;
      up_valid_reg   <= 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        phase_reg[k]     <= PH_QUEUED;
        gen_reg[k]       <= {TAG_GEN_W{1'b0}};
        late_got_reg[k]  <= 4'd0;
        status_reg[k]    <= OUT_COMMITTED;
      end
    end else begin
      occ_reg        <= occ_next;
      open_reg       <= open_next;
      decided_reg    <= decided_next;
      pend_abort_reg <= pend_abort_next;
      order_reg      <= order_next;
      act_valid_reg  <= act_valid_next;
      act_slot_reg   <= act_slot_next;
      wire_slot_reg  <= wire_slot_next;
      hdr_ok_reg     <= hdr_ok_next;
      s1_reg         <= fp_take;
      r_pend_reg     <= fp_load && beat_reg == 5'd0;
      beat_reg       <= beat_next;
      desc_pend_reg  <= trig_accept;
      lp_valid_reg   <= lp_valid_next;
      up_valid_reg   <= up_valid_next;
      for (k = 0; k < 2; k = k + 1) begin
        phase_reg[k]     <= phase_next[k];
        gen_reg[k]       <= gen_next[k];
        late_got_reg[k]  <= late_got_next[k];
        status_reg[k]    <= status_next[k];
      end
    end

    // Slot data
    for (k = 0; k < 2; k = k + 1) begin
      sess_reg[k]      <= sess_next[k];
      tpl_reg[k]       <= tpl_next[k];
      len_reg[k]       <= len_next[k];
      late_desc_reg[k] <= late_desc_next[k];
      comp_off_reg[k]  <= comp_off_next[k];
      pay_sum_reg[k]   <= pay_sum_next[k];
      comp_sum_reg[k]  <= comp_sum_next[k];
      late_data_reg[k] <= late_data_next[k];
      late_sum_reg[k]  <= late_sum_next[k];
      delta_reg[k]     <= delta_next[k];
      seq_reg[k]       <= seq_next[k];
      ack_reg[k]       <= ack_next[k];
      tsval_reg[k]     <= tsval_next[k];
      pay_off_reg[k]   <= pay_off_next[k];
    end
    comp_en_reg   <= comp_en_next;
    desc_slot_reg <= trig_slot;
    lp_slot_reg   <= lp_slot_next;
    lp_index_reg  <= lp_index_next;
    lp_gen_reg    <= lp_gen_next;
    lp_data_reg   <= lp_data_next;
    lp_odd_reg    <= lp_odd_next;
    up_slot_reg   <= up_slot_next;
    up_gen_reg    <= up_gen_next;
    up_old_reg    <= up_old_next;
    up_new_reg    <= up_new_next;
  end

  otoe_tx_out #(
      .SESSIONS(SESSIONS)
  ) u_tx_out (
      .clk             (clk),
      .rst             (rst),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .m_axis_tx_tuser (m_axis_tx_tuser),
      .fp_valid        (fp_valid),
      .fp_session      (sess_reg[q_slot]),
      .fp_accept       (trig_accept),
      .fp_take         (fp_take),
      .fp_cancel       (fp_cancel),
      .fp_beat_valid   (fp_beat_valid),
      .fp_beat_data    (fp_beat_data),
      .fp_beat_keep    (fp_beat_keep),
      .fp_beat_last    (fp_beat_last),
      .fp_beat_user    (fp_beat_user),
      .fp_load         (fp_load),
      .fp_room         (fp_room),
      .fp_or_last      (fp_or_last),
      .fp_or_user      (fp_or_user),
      .out_fresh       (out_fresh),
      .out_fp          (out_fp),
      .out_last        (out_last),
      .fp_end          (fp_end),
      .fp_end_commit   (fp_end_commit),
      .fp_wire_session (sess_reg[wire_slot_reg]),
      .fp_wire_seq     (wire_seq),
      .fp_wire_len     ({8'd0, len_reg[wire_slot_reg]}),
      .fp_wire_ack     (ack_reg[wire_slot_reg]),
      .fp_wire_tsval   (tsval_reg[wire_slot_reg]),
      .fp_wire_pay_off (pay_off_reg[wire_slot_reg]),
      .bf_valid        (bf_valid),
      .bf_take         (bf_take),
      .bf_kind         (bf_kind),
      .bf_raw          (bf_raw),
      .bf_session      (bf_session),
      .bf_seq          (bf_seq),
      .bf_len          (bf_len),
      .bf_rel          (bf_rel),
      .bf_ack          (bf_ack),
      .bf_pure         (bf_pure),
      .bf_tsval        (bf_tsval),
      .bf_tsecr        (bf_tsecr),
      .bf_fin          (bf_fin),
      .bf_store        (bf_store),
      .bf_pay_off      (bf_pay_off),
      .bf_lead_ok      (bf_lead_ok),
      .bf_lead_data    (bf_lead_data),
      .bf_lead         (bf_lead),
      .bf_beat_valid   (bf_beat_valid),
      .bf_beat_ready   (bf_beat_ready),
      .bf_beat_data    (bf_beat_data),
      .bf_beat_keep    (bf_beat_keep),
      .bf_beat_last    (bf_beat_last),
      .bf_drop         (bf_drop),
      .bf_withdraw     (bf_withdraw),
      .hs_wr_valid     (hs_wr_valid),
      .hs_wr_session   (hs_wr_session),
      .hs_wr_data      (hs_wr_data),
      .srel_valid      (srel_valid),
      .srel_session    (srel_session),
      .cw_start_valid  (cw_start_valid),
      .cw_start_session(cw_start_session),
      .cw_start_seq    (cw_start_seq),
      .cw_start_len    (cw_start_len),
      .cw_word_valid   (cw_word_valid),
      .cw_word_data    (cw_word_data),
      .cw_end_valid    (cw_end_valid),
      .cw_end_commit   (cw_end_commit),
      .cw_end_sum      (cw_end_sum),
      .txo_valid       (txo_valid),
      .txo_ready       (txo_ready),
      .txo_session     (txo_session),
      .txo_data        (txo_data),
      .nsq_adv_valid   (nsq_adv_valid),
      .nsq_adv_session (nsq_adv_session),
      .nsq_adv_len     (nsq_adv_len),
      .tx_frame        (tx_frame),
      .ts_now          (ts_now),
      .nsq_adv_fp      (nsq_adv_fp),
      .proj_adj_valid  (proj_adj_valid),
      .proj_adj_sub    (proj_adj_sub),
      .proj_adj_session(proj_adj_session),
      .proj_adj_len    (proj_adj_len)
  );

  assign s_trig_accept     = trig_accept;
  assign s_trig_reason     = trig_ok ? RSN_OK : trig_reason;
  assign s_trig_tag        = {gen_reg[trig_slot] + 3'd1, trig_slot};
  assign hr_grant          = host_grant;
  assign hr_reason         = host_reason;
  assign tb_take_valid     = trig_accept || host_grant;
  assign tb_take_session   = trig_accept ? s_trig_session : hr_session;
  assign rsv_valid         = trig_accept || host_grant;
  assign rsv_session       = trig_accept ? s_trig_session : hr_session;
  assign rsv_len           = trig_accept ? {8'd0, trig_len} : hr_len;
  assign rsv_rel_valid     = done_emit;
  assign rsv_rel_session   = sess_reg[done_slot];
  assign rsv_rel_len       = {8'd0, len_reg[done_slot]};
  assign sess_busy         = busy_vec;
  assign nsq_rd_session    = sess_reg[wire_slot_reg];

  assign m_outcome_valid   = out_valid;
  assign m_outcome_tag     = out_tag;
  assign m_outcome_status  = out_status;
  assign m_outcome_seq     = out_seq;
  assign m_outcome_session = out_session;
  assign tx_end            = tx_frame;
  assign cnt_fp            = {cnt[CNT_FP_STALE_TAG2], tx_frame, cnt[CNT_FP_STALE_TAG:0]};

  // Fields of the shared bundles that the fast path has no use for
  wire unused_bits = &{1'b0, miss_first[2:0]};

endmodule
