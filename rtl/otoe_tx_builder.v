// Frame builder for every frame that is not a template frame.
// One frame is prepared (shadow read, fields, header and checksums) while the
// previous one streams. The header of a retransmission is built while its
// descriptor is read, and the frame is offered once its first payload words
// are in, unless the buffer has marked its read stale, in which case the frame
// is dropped. Host payload is pulled into a small buffer as soon as its
// message is taken, and the beats themselves come from otoe_tx_stream. When a
// session is released, its frames that have not been taken are dropped, and a
// host message among them is drained from the buffer and handed back.
module otoe_tx_builder #(
    parameter SESSIONS     = 64,
    parameter RTX_PREFETCH = 1
) (
    clk,
    rst,
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    cfg_vlan_pcp,
    scfg_valid,
    scfg_session,
    scfg_data,
    hs_wr_valid,
    hs_wr_session,
    hs_wr_data,
    ts_now,
    sess_busy,
    srel_valid,
    srel_session,
    pick_valid,
    pick_type,
    pick_session,
    pick_seq,
    pick_dead,
    pick_accept,
    rtx_wait,
    hold,
    slot_yield,
    park_valid,
    park_session,
    slot_valid,
    slot_session,
    slot_nsq,
    slot_quiet,
    take_fire,
    take_session,
    take_adv,
    take_adv_len,
    last_fire,
    bf_drop,
    hb_valid,
    hb_ready,
    hb_session,
    hb_len,
    stream_active,
    stream_session,
    stream_count,
    first_wait,
    first_fire,
    withdraw,
    withdraw_adv,
    rr_req_valid,
    rr_req_ready,
    rr_req_session,
    rr_req_seq,
    rr_rsp_valid,
    rr_rsp_found,
    rr_rsp_seq,
    rr_rsp_len,
    rr_rsp_sum,
    rr_data_valid,
    rr_data_ready,
    rr_data,
    rr_data_last,
    rr_stale,
    rr_abort,
    hm_ready,
    hm_len,
    hm_sum,
    hm_raw,
    hd_valid,
    hd_ready,
    hd_data,
    bf_valid,
    bf_take,
    bf_kind,
    bf_raw,
    bf_session,
    bf_seq,
    bf_len,
    bf_rel,
    bf_ack,
    bf_win,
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
    bf_beat_last
);

  // Shared constants, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SID_W = $clog2(SESSIONS);

  input wire clk;
  input wire rst;

  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire [2:0] cfg_vlan_pcp;

  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_FRAME_EN-1:0] scfg_data;

  input wire hs_wr_valid;
  input wire [SID_W-1:0] hs_wr_session;
  input wire [HS_W-1:0] hs_wr_data;

  input wire [TS_W-1:0] ts_now;

  input wire [SESSIONS-1:0] sess_busy;

  // Session release, the entry into CLOSED
  input wire srel_valid;
  input wire [SID_W-1:0] srel_session;

  // Pick from the scheduler
  input wire pick_valid;
  input wire [2:0] pick_type;
  input wire [SID_W-1:0] pick_session;
  input wire [SEQ_W-1:0] pick_seq;
  input wire pick_dead;
  output wire pick_accept;

  // Preemption by a waiting retransmission
  input wire rtx_wait;
  input wire hold;
  output wire slot_yield;
  output wire park_valid;
  output wire [SID_W-1:0] park_session;

  // Slot and stream state for request masking
  output wire slot_valid;
  output wire [SID_W-1:0] slot_session;
  input wire [SEQ_W-1:0] slot_nsq;
  input wire slot_quiet;
  output wire take_fire;
  output wire [SID_W-1:0] take_session;
  output wire take_adv;
  output wire [LEN_W-1:0] take_adv_len;
  output wire last_fire;
  input wire bf_drop;
  output wire stream_active;
  output wire [SID_W-1:0] stream_session;
  output wire stream_count;
  output wire first_wait;
  output wire first_fire;
  output wire withdraw;
  output wire withdraw_adv;

  // Hand-back of a dropped host message's bytes, cells, index entry and token
  output wire hb_valid;
  input wire hb_ready;
  output wire [SID_W-1:0] hb_session;
  output wire [LEN_W-1:0] hb_len;

  // Retransmission buffer reads
  output wire rr_req_valid;
  input wire rr_req_ready;
  output wire [SID_W-1:0] rr_req_session;
  output wire [SEQ_W-1:0] rr_req_seq;
  input wire rr_rsp_valid;
  input wire rr_rsp_found;
  input wire [SEQ_W-1:0] rr_rsp_seq;
  input wire [LEN_W-1:0] rr_rsp_len;
  input wire [15:0] rr_rsp_sum;
  input wire rr_data_valid;
  output wire rr_data_ready;
  input wire [WORD256_W-1:0] rr_data;
  input wire rr_data_last;
  input wire rr_stale;
  output wire rr_abort;

  // Host messages
  output wire hm_ready;
  input wire [LEN_W-1:0] hm_len;
  input wire [15:0] hm_sum;
  input wire hm_raw;
  input wire hd_valid;
  output wire hd_ready;
  input wire [63:0] hd_data;

  // Builder frames
  output wire bf_valid;
  input wire bf_take;
  output wire [TXK_W-1:0] bf_kind;
  output wire bf_raw;
  output wire [SID_W-1:0] bf_session;
  output wire [SEQ_W-1:0] bf_seq;
  output wire [LEN_W-1:0] bf_len;
  output wire [LEN_W-1:0] bf_rel;
  output wire [SEQ_W-1:0] bf_ack;
  output wire [15:0] bf_win;
  output wire bf_pure;
  output wire [TS_W-1:0] bf_tsval;
  output wire [TS_W-1:0] bf_tsecr;
  output wire bf_fin;
  output wire bf_store;
  output wire [6:0] bf_pay_off;
  output wire bf_lead_ok;
  output wire [63:0] bf_lead_data;
  input wire bf_lead;
  output wire bf_beat_valid;
  input wire bf_beat_ready;
  output wire [63:0] bf_beat_data;
  output wire [7:0] bf_beat_keep;
  output wire bf_beat_last;

  // Frame types, shared with otoe_tx_sched
  localparam FT_RTX = 3'd0;
  localparam FT_PROBE = 3'd1;
  localparam FT_KEEP = 3'd2;
  localparam FT_RST = 3'd3;
  localparam FT_SYN = 3'd4;
  localparam FT_FIN = 3'd5;
  localparam FT_ACK = 3'd6;
  localparam FT_HOST = 3'd7;

  // Prepare states
  localparam PS_W = 4;
  localparam PS_IDLE = 4'd0;
  localparam PS_RWAIT = 4'd1;
  localparam PS_FIX = 4'd2;
  localparam PS_FIELDS = 4'd3;
  localparam PS_SUM1 = 4'd4;
  localparam PS_SUM2 = 4'd5;
  localparam PS_READY = 4'd6;
  localparam PS_WAIT = 4'd7;
  localparam PS_SUM3 = 4'd8;
  localparam PS_TS1 = 4'd9;
  localparam PS_TS2 = 4'd10;
  localparam PS_DRAIN = 4'd11;

  // The static shadow is the leading part of the session configuration
  localparam SS_W = SCFG_FRAME_EN;

  localparam HDR_BYTES = 80;
  localparam HDR_W = HDR_BYTES * 8;
  localparam OPT_W = 160;
  localparam WORDS_W = LEN_W - 5;
  localparam FIFO_CNT_W = 4;

  // Unfolded sums, wide enough for the five header groups plus the four
  // retransmission terms added before the fold
  localparam SUM_W = 22;

  `include "otoe_csum.vh"

  // Prepare state
  reg  [   PS_W-1:0] ps_reg;
  reg  [   PS_W-1:0] ps_next;
  reg  [        2:0] pr_type_reg;
  reg  [        2:0] pr_type_next;
  reg  [  SID_W-1:0] pr_session_reg;
  reg  [  SID_W-1:0] pr_session_next;
  reg  [  SEQ_W-1:0] pr_req_seq_reg;
  reg  [  SEQ_W-1:0] pr_req_seq_next;
  reg                pr_raw_reg;
  reg                pr_raw_next;
  reg  [  LEN_W-1:0] pr_hm_len_reg;
  reg  [  LEN_W-1:0] pr_hm_len_next;
  reg  [       15:0] pr_hm_sum_reg;
  reg  [       15:0] pr_hm_sum_next;
  reg  [  SEQ_W-1:0] pr_rsp_seq_reg;
  reg  [  SEQ_W-1:0] pr_rsp_seq_next;
  reg  [  LEN_W-1:0] pr_rsp_len_reg;
  reg  [  LEN_W-1:0] pr_rsp_len_next;
  reg  [       15:0] pr_rsp_sum_reg;
  reg  [       15:0] pr_rsp_sum_next;
  reg                rsp_wait_reg;
  reg                rsp_wait_next;
  reg                rsp_done_reg;
  reg                rsp_done_next;
  reg                rsp_found_reg;
  reg                rsp_found_next;
  reg  [  SUM_W-1:0] tcp_sum_reg;
  reg  [  SUM_W-1:0] tcp_sum_next;
  reg  [  SUM_W-1:0] ip_sum_reg;
  reg  [  SUM_W-1:0] ip_sum_next;
  reg                rr_req_valid_reg;
  reg                rr_req_valid_next;
  reg                bypass_valid_reg;
  reg                bypass_valid_next;
  reg  [   HS_W-1:0] bypass_data_reg;
  reg  [   HS_W-1:0] bypass_data_next;

  // Host message displaced by a retransmission, rebuilt after it
  reg                park_valid_reg;
  reg                park_valid_next;
  reg  [  SID_W-1:0] park_session_reg;
  reg  [  SID_W-1:0] park_session_next;
  reg                park_raw_reg;
  reg                park_raw_next;
  reg  [  LEN_W-1:0] park_hm_len_reg;
  reg  [  LEN_W-1:0] park_hm_len_next;
  reg  [       15:0] park_hm_sum_reg;
  reg  [       15:0] park_hm_sum_next;
  reg                park_dead_reg;
  reg                park_dead_next;

  // Frame in the stream, and the hand-back owed when it ends without reaching the MAC
  reg  [  SID_W-1:0] st_hb_session_reg;
  reg  [  LEN_W-1:0] st_hb_len_reg;

  // What a frame in the stream needs to be set aside before its first beat
  reg  [        2:0] st_type_reg;
  reg                st_raw_reg;
  reg  [  LEN_W-1:0] st_hm_len_reg;
  reg  [       15:0] st_hm_sum_reg;
  reg                st_adv_reg;
  reg                st_dead_reg;
  reg                hb_valid_reg;
  reg  [  SID_W-1:0] hb_session_reg;
  reg  [  LEN_W-1:0] hb_len_reg;

  // Frame fields
  reg  [  SEQ_W-1:0] f_seq_reg;
  reg  [  SEQ_W-1:0] f_seq_next;
  reg  [  SEQ_W-1:0] f_ack_reg;
  reg  [  SEQ_W-1:0] f_ack_next;
  reg  [       15:0] f_win_reg;
  reg  [       15:0] f_win_next;
  reg  [        7:0] f_flags_reg;
  reg  [        7:0] f_flags_next;
  reg  [        5:0] f_tcp_hlen_reg;
  reg  [        5:0] f_tcp_hlen_next;
  reg  [  LEN_W-1:0] f_pay_len_reg;
  reg  [  LEN_W-1:0] f_pay_len_next;
  reg  [       15:0] f_pay_sum_reg;
  reg  [       15:0] f_pay_sum_next;
  reg  [   TS_W-1:0] f_tsval_reg;
  reg  [   TS_W-1:0] f_tsval_next;
  reg  [  OPT_W-1:0] f_opt_reg;
  reg  [  OPT_W-1:0] f_opt_next;
  reg  [        6:0] f_pay_off_reg;
  reg  [        6:0] f_pay_off_next;
  reg  [  LEN_W-1:0] f_frame_len_reg;
  reg  [  LEN_W-1:0] f_frame_len_next;
  reg  [       15:0] f_ip_total_reg;
  reg  [       15:0] f_ip_total_next;
  reg  [       15:0] f_tcp_len_reg;
  reg  [       15:0] f_tcp_len_next;
  reg                f_vlan_reg;
  reg                f_vlan_next;
  reg  [  TXK_W-1:0] f_kind_reg;
  reg  [  TXK_W-1:0] f_kind_next;
  reg                f_again_reg;
  reg                f_again_next;

  // TSval refresh of a prepared frame that waits past a timestamp tick
  reg                f_ts_live_reg;
  reg                f_ts_live_next;
  reg                ts_stale_reg;
  reg  [   TS_W-1:0] ts_new_reg;
  reg  [   TS_W-1:0] ts_new_next;

  // Header and partial sums
  reg  [  HDR_W-1:0] pr_hdr_reg;
  reg  [  HDR_W-1:0] pr_hdr_next;
  reg  [       18:0] tcp_group_reg     [0:4];
  reg  [       18:0] tcp_group_next    [0:4];
  reg  [       18:0] ip_group_reg      [0:1];
  reg  [       18:0] ip_group_next     [0:1];

  // Retransmission read
  wire               rr_open_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the words still in the stream FIFO matter when a read is dropped
  wire [WORDS_W-1:0] pr_words_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               words_ok_reg;
  wire               words_near_reg;

  // Shadow memories
  wire [   SS_W-1:0] static_rdata;
  wire [   HS_W-1:0] dyn_rdata;
  reg                shadow_ren;
  reg  [  SID_W-1:0] shadow_raddr;

  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(SS_W)
  ) u_static_shadow (
      .clk  (clk),
      .wen  (scfg_valid),
      .waddr(scfg_session),
      .wdata(scfg_data),
      .ren  (shadow_ren),
      .raddr(shadow_raddr),
      .rdata(static_rdata)
  );

  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(HS_W)
  ) u_dyn_shadow (
      .clk  (clk),
      .wen  (hs_wr_valid),
      .waddr(hs_wr_session),
      .wdata(hs_wr_data),
      .ren  (shadow_ren),
      .raddr(shadow_raddr),
      .rdata(dyn_rdata)
  );

  // Type decode
  wire pr_rtx = pr_type_reg == FT_RTX;
  wire pr_host = pr_type_reg == FT_HOST;
  wire pr_syn = pr_type_reg == FT_SYN;
  wire pr_rst = pr_type_reg == FT_RST;
  wire pr_fin = pr_type_reg == FT_FIN;
  wire pr_probe = (pr_type_reg == FT_PROBE) || (pr_type_reg == FT_KEEP);
  wire pr_exempt = pr_rtx || (pr_host && pr_raw_reg);

  // Offer rules
  wire rsp_take = rr_rsp_valid && (rsp_wait_reg || (rr_req_valid && rr_req_ready));
  wire fifo_push = rr_data_valid && rr_data_ready;
  wire hold_busy = sess_busy[pr_session_reg] && !pr_exempt;
  wire hold_quiet = slot_quiet && !pr_exempt;

  // The word that arrives in this cycle counts, because the header beats go
  // out first and the word is in the FIFO long before its first beat
  wire rtx_go = !pr_rtx || words_ok_reg || (words_near_reg && fifo_push);

  // A stale read is dropped in any prepare state, so that a frame held back
  // by fast-path frames never keeps the builder
  wire stale_drop = pr_rtx && rsp_done_reg && rr_stale && (ps_reg != PS_IDLE);

  wire stream_free;
  wire stream_raw;
  wire drain_end;

  // Release of the slot's session. A raw frame is not part of the connection and
  // stays. A retransmission is only held back in this cycle, because the buffer
  // marks its read stale from the next one. A pick of the released session never
  // arrives in the release cycle, because the scheduler cancels it.
  wire rel_slot = srel_valid && srel_session == pr_session_reg;
  wire slot_kill = rel_slot && ps_reg != PS_IDLE && ps_reg != PS_DRAIN && !pr_rtx &&
      !(pr_host && pr_raw_reg);

  // A frame stays offered with its old TSval while the new one is prepared
  wire ready = (ps_reg == PS_READY) || (ps_reg == PS_TS1) || (ps_reg == PS_TS2);
  wire offer = ready && stream_free && !hold_busy && !hold_quiet && rtx_go && !stale_drop && !rel_slot;
  wire take = offer && bf_take;

  // A drained message enters the stream once it is free and the last hand-back has gone. It
  // plays out as a raw frame of its payload alone, so exactly its beats leave the buffer.
  wire drain_take = ps_reg == PS_DRAIN && stream_free && !hb_valid_reg;

  // A host message of the stream that ends without reaching the MAC, drained here or
  // dropped by the output stage at its first beat, hands back what its grant reserved
  wire hb_event = (drain_end || (last_fire && bf_drop)) && st_hb_len_reg != {LEN_W{1'b0}};

  // A retransmission goes ahead of any other prepared frame that has not been taken. A host
  // message is set aside with what it needs to be rebuilt, and keeps its payload in the
  // buffer and its reservation. Any other frame is dropped, and its request comes back.
  wire displace = rtx_wait && ps_reg != PS_IDLE && ps_reg != PS_DRAIN && !pr_rtx && !take;

  // The slot frees in this cycle, whether its frame is taken or displaced, so a loss report
  // that arrives now is picked in its own cycle, as with an idle builder
  wire yield = rtx_wait && ps_reg != PS_IDLE && ps_reg != PS_DRAIN && !pr_rtx;

  // Taken frame before its first beat
  // A retransmission also goes ahead of a taken frame whose first beat has not been
  // presented. Its first beat waits while the hold is up or a resend waits, and a waiting
  // resend withdraws it from the stream. A host message is then set aside as above, so the
  // park must be free and no other host message may be in the slot, which the scheduler
  // sees to by picking no host message meanwhile. SYN and RST go out as taken, because the
  // projection does not follow them back.
  wire stream_first;
  wire st_host = st_type_reg == FT_HOST;
  wire st_withdrawable = st_type_reg != FT_RTX && st_type_reg != FT_SYN && st_type_reg != FT_RST;
  wire first_wait_w = stream_first && st_withdrawable;

  // The output stage may load the first beat of an offered frame in the cycle it takes it, when
  // the port would otherwise go idle. That beat comes from the prepared header, so a raw frame
  // never leads, and neither does a frame whose first beat would now wait for the hold or a resend.
  wire pr_withdrawable = !pr_rtx && !pr_syn && !pr_rst;
  wire park_busy = park_valid_reg || (ps_reg != PS_IDLE && pr_host);
  wire withdraw_w = first_wait_w && rtx_wait && !(st_host && park_busy);
  wire first_gate = first_wait_w && (hold || rtx_wait) && !(rtx_wait && !withdraw_w);
  wire st_dead_now = !st_raw_reg && (st_dead_reg || (srel_valid && srel_session == st_hb_session_reg));
  wire stream_beat_valid;
  wire drain_load = pick_valid && pick_dead && (ps_reg == PS_IDLE || yield);

  integer i;

  // Header fields, bytes and checksum groups
  reg [HS_W-1:0] dyn_row;
  wire ts_layout;
  wire [OPT_W-1:0] syn_opt;
  wire [5:0] tcp_hlen;
  wire [LEN_W-1:0] pay_len;
  wire [6:0] pay_off;
  wire [HDR_W-1:0] hdr_lanes;
  wire [5*19-1:0] tcp_groups;
  wire [2*19-1:0] ip_groups;

  always @* begin
    dyn_row = bypass_valid_reg ? bypass_data_reg : dyn_rdata;
  end

  otoe_tx_bld_hdr #(
      .SS_W(SS_W)
  ) u_hdr (
      .cfg_port_mac(cfg_port_mac),
      .cfg_port_ip (cfg_port_ip),
      .cfg_vlan_en (cfg_vlan_en),
      .cfg_vlan_id (cfg_vlan_id),
      .cfg_vlan_pcp(cfg_vlan_pcp),
      .ts_now      (ts_now),
      .static_row  (static_rdata),
      .dyn_ts_ok   (dyn_row[HS_TS_OK]),
      .dyn_wscale  (dyn_row[HS_WSCALE+:4]),
      .pr_syn      (pr_syn),
      .pr_rst      (pr_rst),
      .pr_host     (pr_host),
      .pr_hm_len   (pr_hm_len_reg),
      .ts_layout   (ts_layout),
      .syn_opt     (syn_opt),
      .tcp_hlen    (tcp_hlen),
      .pay_len     (pay_len),
      .pay_off     (pay_off),
      .f_seq       (f_seq_reg),
      .f_ack       (f_ack_reg),
      .f_win       (f_win_reg),
      .f_flags     (f_flags_reg),
      .f_data_off  (f_tcp_hlen_reg[5:2]),
      .f_pay_sum   (f_pay_sum_reg),
      .f_opt       (f_opt_reg),
      .f_ip_total  (f_ip_total_reg),
      .f_tcp_len   (f_tcp_len_reg),
      .f_vlan      (f_vlan_reg),
      .hdr_lanes   (hdr_lanes),
      .tcp_groups  (tcp_groups),
      .ip_groups   (ip_groups)
  );

  // Checksums and the retransmission fields that arrive with the descriptor
  reg              fix_found;
  reg  [SEQ_W-1:0] fix_seq;
  reg  [LEN_W-1:0] fix_len;
  reg  [     15:0] fix_sum;
  reg  [     15:0] fix_ip_total;
  reg  [     15:0] tcp_csum;
  reg  [     15:0] ip_csum;

  // TSval and TCP checksum bytes of the header, and the sum terms that swap
  // the fields-step TSval of a retransmission for the current one
  wire [    9:0] ts_byte = f_vlan_reg ? 10'd496 : 10'd464;
  wire [    9:0] csum_byte = f_vlan_reg ? 10'd432 : 10'd400;
  wire [SUM_W-1:0] ts_swap = f_ts_live_reg ? {4'd0, csum_diff32(f_tsval_reg, ts_now)} : {SUM_W{1'b0}};

  always @* begin
    tcp_csum = ~csum_fold(tcp_sum_reg);
    ip_csum = ~csum_fold(ip_sum_reg);
    fix_found = rsp_take ? rr_rsp_found : rsp_found_reg;
    fix_seq = rsp_take ? rr_rsp_seq : pr_rsp_seq_reg;
    fix_len = rsp_take ? rr_rsp_len : pr_rsp_len_reg;
    fix_sum = rsp_take ? rr_rsp_sum : pr_rsp_sum_reg;
    fix_ip_total = f_ip_total_reg + fix_len;
  end

  // Prepare sequence
  always @* begin
    ps_next           = ps_reg;
    pr_type_next      = pr_type_reg;
    pr_session_next   = pr_session_reg;
    pr_req_seq_next   = pr_req_seq_reg;
    pr_raw_next       = pr_raw_reg;
    pr_hm_len_next    = pr_hm_len_reg;
    pr_hm_sum_next    = pr_hm_sum_reg;
    pr_rsp_seq_next   = pr_rsp_seq_reg;
    pr_rsp_len_next   = pr_rsp_len_reg;
    pr_rsp_sum_next   = pr_rsp_sum_reg;
    rr_req_valid_next = rr_req_valid_reg;
    rsp_wait_next     = rsp_wait_reg;
    rsp_done_next     = rsp_done_reg;
    rsp_found_next    = rsp_found_reg;
    tcp_sum_next      = tcp_sum_reg;
    ip_sum_next       = ip_sum_reg;
    shadow_ren        = 1'b0;
    shadow_raddr      = pr_session_reg;

    f_seq_next        = f_seq_reg;
    f_ack_next        = f_ack_reg;
    f_win_next        = f_win_reg;
    f_flags_next      = f_flags_reg;
    f_tcp_hlen_next   = f_tcp_hlen_reg;
    f_pay_len_next    = f_pay_len_reg;
    f_pay_sum_next    = f_pay_sum_reg;
    f_tsval_next      = f_tsval_reg;
    f_opt_next        = f_opt_reg;
    f_pay_off_next    = f_pay_off_reg;
    f_frame_len_next  = f_frame_len_reg;
    f_ip_total_next   = f_ip_total_reg;
    f_tcp_len_next    = f_tcp_len_reg;
    f_vlan_next       = f_vlan_reg;
    f_kind_next       = f_kind_reg;
    f_again_next      = f_again_reg;
    f_ts_live_next    = f_ts_live_reg;
    ts_new_next       = ts_new_reg;
    pr_hdr_next       = pr_hdr_reg;
    for (i = 0; i < 5; i = i + 1) begin
      tcp_group_next[i] = tcp_group_reg[i];
    end
    for (i = 0; i < 2; i = i + 1) begin
      ip_group_next[i] = ip_group_reg[i];
    end

    case (ps_reg)
      PS_IDLE: begin
        if (pick_valid && !pick_dead) begin
          pr_type_next    = pick_type;
          pr_session_next = pick_session;
          pr_req_seq_next = pick_seq;
          pr_raw_next     = (pick_type == FT_HOST) && hm_raw;
          pr_hm_len_next  = hm_len;
          pr_hm_sum_next  = hm_sum;
          shadow_raddr    = pick_session;
          shadow_ren      = 1'b1;
          ps_next         = PS_FIELDS;
          if (pick_type == FT_RTX) begin
            rr_req_valid_next = 1'b1;
            rsp_done_next     = 1'b0;
          end
        end else if (!pick_valid && park_valid_reg && !rtx_wait) begin
          pr_type_next    = FT_HOST;
          pr_session_next = park_session_reg;
          pr_raw_next     = park_raw_reg;
          pr_hm_len_next  = park_hm_len_reg;
          pr_hm_sum_next  = park_hm_sum_reg;
          ps_next         = park_dead_reg ? PS_DRAIN : PS_WAIT;
        end
      end

      PS_DRAIN: begin
        if (drain_take) begin
          ps_next = PS_IDLE;
        end
      end

      // The header of a retransmission is built while its descriptor is read,
      // and sequence, length and payload sum join the sums when it arrives
      PS_RWAIT: begin
        if ((rsp_done_reg || rsp_take) && !fix_found) begin
          ps_next = PS_IDLE;
        end else if (rsp_done_reg || rsp_take) begin
          f_seq_next = fix_seq;
          f_pay_len_next = fix_len;
          f_frame_len_next = {9'd0, f_pay_off_reg} + fix_len;
          f_ip_total_next = fix_ip_total;
          tcp_sum_next = tcp_sum_reg + {6'd0, fix_seq[31:16]} + {6'd0, fix_seq[15:0]} + {6'd0, fix_len} +
              {6'd0, fix_sum} + ts_swap;
          if (f_ts_live_reg) begin
            f_tsval_next = ts_now;
            f_opt_next[96+:TS_W] = ts_now;
            pr_hdr_next[ts_byte+:32] = {ts_now[7:0], ts_now[15:8], ts_now[23:16], ts_now[31:24]};
          end
          ip_sum_next = ip_sum_reg + {6'd0, fix_len};
          if (f_vlan_reg) begin
            pr_hdr_next[8*20+:16] = {fix_ip_total[7:0], fix_ip_total[15:8]};
            pr_hdr_next[8*42+:32] = {fix_seq[7:0], fix_seq[15:8], fix_seq[23:16], fix_seq[31:24]};
          end else begin
            pr_hdr_next[8*16+:16] = {fix_ip_total[7:0], fix_ip_total[15:8]};
            pr_hdr_next[8*38+:32] = {fix_seq[7:0], fix_seq[15:8], fix_seq[23:16], fix_seq[31:24]};
          end
          ps_next = PS_FIX;
        end
      end

      PS_FIX: begin
        if (f_vlan_reg) begin
          pr_hdr_next[8*28+:16] = {ip_csum[7:0], ip_csum[15:8]};
          pr_hdr_next[8*54+:16] = {tcp_csum[7:0], tcp_csum[15:8]};
        end else begin
          pr_hdr_next[8*24+:16] = {ip_csum[7:0], ip_csum[15:8]};
          pr_hdr_next[8*50+:16] = {tcp_csum[7:0], tcp_csum[15:8]};
        end
        ps_next = PS_READY;
      end

      PS_FIELDS: begin
        // A resent SYN or FIN takes the sequence number it had and does not advance
        f_again_next = dyn_row[HS_AGAIN] && (pr_syn || pr_fin);
        if (pr_rtx) begin
          f_seq_next = 32'd0;
        end else if (pr_probe || (dyn_row[HS_AGAIN] && (pr_syn || pr_fin))) begin
          f_seq_next = slot_nsq - 32'd1;
        end else begin
          f_seq_next = slot_nsq;
        end
        f_ack_next = pr_syn ? 32'd0 : dyn_row[HS_RCV_NXT+:SEQ_W];
        f_win_next = dyn_row[HS_WIN+:16];

        if (pr_syn) begin
          f_flags_next = 8'h01 << TCPF_SYN;
        end else if (pr_rst) begin
          f_flags_next = (8'h01 << TCPF_RST) | (8'h01 << TCPF_ACK);
        end else if (pr_fin) begin
          f_flags_next = (8'h01 << TCPF_FIN) | (8'h01 << TCPF_ACK);
        end else if (pr_host || pr_rtx) begin
          f_flags_next = (8'h01 << TCPF_PSH) | (8'h01 << TCPF_ACK);
        end else begin
          f_flags_next = 8'h01 << TCPF_ACK;
        end

        if (pr_syn) begin
          f_opt_next = syn_opt;
        end else if (ts_layout) begin
          f_opt_next = {16'h0101, 16'h080a, ts_now, dyn_row[HS_TSECR+:TS_W], 64'd0};
        end else begin
          f_opt_next = {OPT_W{1'b0}};
        end

        f_tcp_hlen_next = tcp_hlen;
        f_pay_len_next  = pay_len;
        f_pay_sum_next  = pr_host ? pr_hm_sum_reg : 16'd0;
        f_tsval_next    = ts_now;
        f_ts_live_next  = ts_layout && !pr_syn && !(pr_host && pr_raw_reg);
        f_vlan_next     = cfg_vlan_en;
        f_ip_total_next = 16'd20 + {10'd0, tcp_hlen} + pay_len;
        f_tcp_len_next  = {10'd0, tcp_hlen} + pay_len;

        if (pr_host && pr_raw_reg) begin
          f_pay_off_next   = 7'd0;
          f_frame_len_next = pr_hm_len_reg;
        end else begin
          f_pay_off_next   = pay_off;
          f_frame_len_next = {9'd0, pay_off} + pay_len;
        end

        case (pr_type_reg)
          FT_HOST: f_kind_next = TXK_DATA;
          FT_RTX:  f_kind_next = TXK_RTX;
          FT_SYN:  f_kind_next = TXK_SYN;
          FT_FIN:  f_kind_next = TXK_FIN;
          FT_RST:  f_kind_next = TXK_RST;
          FT_ACK:  f_kind_next = TXK_ACK;
          default: f_kind_next = TXK_ACK;
        endcase

        ps_next = (pr_host && pr_raw_reg) ? PS_READY : PS_SUM1;
      end

      PS_SUM1: begin
        pr_hdr_next = hdr_lanes;
        for (i = 0; i < 5; i = i + 1) begin
          tcp_group_next[i] = tcp_groups[i*19+:19];
        end
        for (i = 0; i < 2; i = i + 1) begin
          ip_group_next[i] = ip_groups[i*19+:19];
        end
        ps_next = PS_SUM2;
      end

      // A retransmission keeps its sum unfolded and folds it once, after the
      // descriptor terms are added
      PS_SUM2: begin
        tcp_sum_next = {3'd0, tcp_group_reg[0]} + {3'd0, tcp_group_reg[1]} + {3'd0, tcp_group_reg[2]} +
            {3'd0, tcp_group_reg[3]} + {3'd0, tcp_group_reg[4]};
        ip_sum_next = {3'd0, ip_group_reg[0]} + {3'd0, ip_group_reg[1]};
        ps_next = pr_rtx ? PS_RWAIT : PS_SUM3;
      end

      PS_SUM3: begin
        if (f_vlan_reg) begin
          pr_hdr_next[8*28+:16] = {ip_csum[7:0], ip_csum[15:8]};
          pr_hdr_next[8*54+:16] = {tcp_csum[7:0], tcp_csum[15:8]};
        end else begin
          pr_hdr_next[8*24+:16] = {ip_csum[7:0], ip_csum[15:8]};
          pr_hdr_next[8*50+:16] = {tcp_csum[7:0], tcp_csum[15:8]};
        end
        ps_next = PS_READY;
      end

      // A frame of a busy session is dropped, except a host message, which
      // has already left the host queue and is rebuilt once the session is free.
      // Picks wait out the quiet time, so quiet here means the session was busy
      // after this frame read its sequence.
      PS_READY: begin
        if (take) begin
          ps_next = PS_IDLE;
        end else if (hold_busy || hold_quiet) begin
          ps_next = pr_host ? PS_WAIT : PS_IDLE;
        end else if (ts_stale_reg) begin
          ps_next = PS_TS1;
        end
      end

      // A frame that waits past a timestamp tick takes the new TSval, so that
      // TSval never goes backwards on the wire behind a newer frame. The TCP sum
      // is updated by RFC 1624 while the old header stays offered, and TSval and
      // checksum change together in the next step.
      PS_TS1: begin
        ts_new_next  = ts_now;
        tcp_sum_next = {6'd0, csum_fold(tcp_sum_reg)} + {4'd0, csum_diff32(f_tsval_reg, ts_now)};
        if (take) begin
          ps_next = PS_IDLE;
        end else if (hold_busy || hold_quiet) begin
          ps_next = pr_host ? PS_WAIT : PS_IDLE;
        end else begin
          ps_next = PS_TS2;
        end
      end

      PS_TS2: begin
        f_tsval_next = ts_new_reg;
        f_opt_next[96+:TS_W] = ts_new_reg;
        pr_hdr_next[ts_byte+:32] = {ts_new_reg[7:0], ts_new_reg[15:8], ts_new_reg[23:16], ts_new_reg[31:24]};
        pr_hdr_next[csum_byte+:16] = {tcp_csum[7:0], tcp_csum[15:8]};
        if (take) begin
          ps_next = PS_IDLE;
        end else if (hold_busy || hold_quiet) begin
          ps_next = pr_host ? PS_WAIT : PS_IDLE;
        end else begin
          ps_next = PS_READY;
        end
      end

      PS_WAIT: begin
        if (!hold_busy && !hold_quiet) begin
          shadow_ren = 1'b1;
          ps_next    = PS_FIELDS;
        end
      end

      default: begin
        ps_next = PS_IDLE;
      end
    endcase

    if (stale_drop) begin
      ps_next = PS_IDLE;
    end

    // A released session's host message keeps its place in the payload buffer and is drained
    if (slot_kill && !displace) begin
      ps_next = pr_host ? PS_DRAIN : PS_IDLE;
    end

    park_valid_next = park_valid_reg;
    park_dead_next  = park_dead_reg;
    if (srel_valid && park_valid_reg && park_session_reg == srel_session && !park_raw_reg) begin
      park_dead_next = 1'b1;
    end
    park_session_next = park_session_reg;
    park_raw_next     = park_raw_reg;
    park_hm_len_next  = park_hm_len_reg;
    park_hm_sum_next  = park_hm_sum_reg;
    // Only retransmission-class frames are picked while a message is set aside
    if (withdraw_w && st_host) begin
      park_valid_next   = 1'b1;
      park_session_next = st_hb_session_reg;
      park_raw_next     = st_raw_reg;
      park_hm_len_next  = st_hm_len_reg;
      park_hm_sum_next  = st_hm_sum_reg;
      park_dead_next    = st_dead_now;
    end else if (displace && !park_valid_reg) begin
      park_valid_next   = pr_host;
      park_session_next = pr_session_reg;
      park_raw_next     = pr_raw_reg;
      park_hm_len_next  = pr_hm_len_reg;
      park_hm_sum_next  = pr_hm_sum_reg;
      park_dead_next    = slot_kill;
    end
    if (displace) begin
      ps_next = PS_IDLE;
    end
    // A pick of a released session, in an idle or a freed slot, is drained
    if (drain_load) begin
      pr_type_next    = FT_HOST;
      pr_session_next = pick_session;
      pr_raw_next     = 1'b0;
      pr_hm_len_next  = hm_len;
      ps_next         = PS_DRAIN;
    end else if (yield && pick_valid) begin
      pr_type_next    = pick_type;
      pr_session_next = pick_session;
      pr_req_seq_next = pick_seq;
      pr_raw_next     = 1'b0;
      shadow_raddr    = pick_session;
      shadow_ren      = 1'b1;
      ps_next         = PS_FIELDS;
      if (pick_type == FT_RTX) begin
        rr_req_valid_next = 1'b1;
        rsp_done_next     = 1'b0;
      end
    end else if (ps_reg == PS_IDLE && !pick_valid && !rtx_wait) begin
      park_valid_next = 1'b0;
    end

    // Only one read is in flight, so the words that follow a response are its own
    if (rr_req_valid && rr_req_ready) begin
      rr_req_valid_next = 1'b0;
      rsp_wait_next     = 1'b1;
    end
    if (rsp_take) begin
      rsp_wait_next   = 1'b0;
      rsp_done_next   = 1'b1;
      rsp_found_next  = rr_rsp_found;
      pr_rsp_seq_next = rr_rsp_seq;
      pr_rsp_len_next = rr_rsp_len;
      pr_rsp_sum_next = rr_rsp_sum;
    end

    // Catch a shadow write in the read cycle, which the memory would miss
    bypass_valid_next = bypass_valid_reg;
    bypass_data_next  = bypass_data_reg;
    if (shadow_ren) begin
      bypass_valid_next = hs_wr_valid && (hs_wr_session == shadow_raddr);
      bypass_data_next  = hs_wr_data;
    end
  end

  // Retransmission words received for the prepared frame
  otoe_tx_bld_words #(
      .RTX_PREFETCH(RTX_PREFETCH)
  ) u_words (
      .clk       (clk),
      .rst       (rst),
      .req_fire  (rr_req_valid && rr_req_ready),
      .rsp_take  (rsp_take),
      .rsp_found (rr_rsp_found),
      .rsp_len   (rr_rsp_len),
      .word_push (fifo_push),
      .word_last (rr_data_last),
      .drop      (stale_drop),
      .rr_open   (rr_open_reg),
      .words     (pr_words_reg),
      .words_ok  (words_ok_reg),
      .words_near(words_near_reg)
  );

  // Host payload is pulled as soon as its message is taken, so that staging
  // offers the next message while this frame's header beats still stream
  wire        hbuf_valid;
  wire        hbuf_ready;
  wire [63:0] hbuf_data;

  otoe_tx_bld_hbuf #(
      .DEPTH(16)
  ) u_hbuf (
      .clk      (clk),
      .rst      (rst),
      .msg_take (hm_ready),
      .msg_len  (hm_len),
      .hd_valid (hd_valid),
      .hd_ready (hd_ready),
      .hd_data  (hd_data),
      .buf_valid(hbuf_valid),
      .buf_ready(hbuf_ready),
      .buf_data (hbuf_data)
  );

  otoe_tx_stream #(
      .SESSIONS(SESSIONS)
  ) u_stream (
      .clk           (clk),
      .rst           (rst),
      .take          (take || drain_take),
      .take_lead     (take && bf_lead),
      .take_drain    (drain_take),
      .take_session  (pr_session_reg),
      .take_raw      (pr_raw_reg || drain_take),
      .take_rtx      (pr_rtx && !drain_take),
      .take_frame_len(drain_take ? pr_hm_len_reg : f_frame_len_reg),
      .take_pay_len  (drain_take ? pr_hm_len_reg : f_pay_len_reg),
      .take_pay_off  (f_pay_off_reg),
      .take_hdr      (pr_hdr_reg),
      .abort         (withdraw_w),
      .rr_open       (rr_open_reg),
      .drop          (stale_drop),
      .drop_words    (pr_words_reg[FIFO_CNT_W-1:0]),
      .stream_free   (stream_free),
      .stream_active (stream_active),
      .stream_first  (stream_first),
      .stream_session(stream_session),
      .stream_raw    (stream_raw),
      .last_fire     (last_fire),
      .drain_end     (drain_end),
      .rr_data_valid (rr_data_valid),
      .rr_data_ready (rr_data_ready),
      .rr_data       (rr_data),
      .hd_valid      (hbuf_valid),
      .hd_ready      (hbuf_ready),
      .hd_data       (hbuf_data),
      .bf_beat_valid (stream_beat_valid),
      .bf_beat_ready (bf_beat_ready && !first_gate),
      .bf_beat_data  (bf_beat_data),
      .bf_beat_keep  (bf_beat_keep),
      .bf_beat_last  (bf_beat_last)
  );

  always @(posedge clk) begin
    if (rst) begin
      ps_reg           <= PS_IDLE;
      rr_req_valid_reg <= 1'b0;
      rsp_wait_reg     <= 1'b0;
      rsp_done_reg     <= 1'b0;
      bypass_valid_reg <= 1'b0;
      ts_stale_reg     <= 1'b0;
      park_valid_reg   <= 1'b0;
      park_dead_reg    <= 1'b0;
      hb_valid_reg     <= 1'b0;
      st_dead_reg      <= 1'b0;
    end else begin
      ps_reg           <= ps_next;
      rr_req_valid_reg <= rr_req_valid_next;
      rsp_wait_reg     <= rsp_wait_next;
      rsp_done_reg     <= rsp_done_next;
      bypass_valid_reg <= bypass_valid_next;
      ts_stale_reg     <= f_ts_live_next && (f_tsval_next != ts_now);
      park_valid_reg   <= park_valid_next;
      park_dead_reg    <= park_dead_next;
      hb_valid_reg     <= hb_event || (hb_valid_reg && !hb_ready);
      st_dead_reg      <= !(take || drain_take) && st_dead_now;
    end
  end

  // Datapath registers, qualified by the control state above
  always @(posedge clk) begin
    pr_type_reg     <= pr_type_next;
    pr_session_reg  <= pr_session_next;
    pr_req_seq_reg  <= pr_req_seq_next;
    pr_raw_reg      <= pr_raw_next;
    pr_hm_len_reg   <= pr_hm_len_next;
    pr_hm_sum_reg   <= pr_hm_sum_next;
    pr_rsp_seq_reg  <= pr_rsp_seq_next;
    pr_rsp_len_reg  <= pr_rsp_len_next;
    pr_rsp_sum_reg  <= pr_rsp_sum_next;
    bypass_data_reg <= bypass_data_next;
    rsp_found_reg   <= rsp_found_next;
    tcp_sum_reg     <= tcp_sum_next;
    ip_sum_reg      <= ip_sum_next;
    f_seq_reg       <= f_seq_next;
    f_ack_reg       <= f_ack_next;
    f_win_reg       <= f_win_next;
    f_flags_reg     <= f_flags_next;
    f_tcp_hlen_reg  <= f_tcp_hlen_next;
    f_pay_len_reg   <= f_pay_len_next;
    f_pay_sum_reg   <= f_pay_sum_next;
    f_tsval_reg     <= f_tsval_next;
    f_opt_reg       <= f_opt_next;
    f_pay_off_reg   <= f_pay_off_next;
    f_frame_len_reg <= f_frame_len_next;
    f_ip_total_reg  <= f_ip_total_next;
    f_tcp_len_reg   <= f_tcp_len_next;
    f_vlan_reg      <= f_vlan_next;
    f_kind_reg      <= f_kind_next;
    f_again_reg     <= f_again_next;
    f_ts_live_reg   <= f_ts_live_next;
    ts_new_reg      <= ts_new_next;
    pr_hdr_reg      <= pr_hdr_next;
    park_session_reg <= park_session_next;
    park_raw_reg     <= park_raw_next;
    park_hm_len_reg  <= park_hm_len_next;
    park_hm_sum_reg  <= park_hm_sum_next;
    if (take || drain_take) begin
      st_hb_session_reg <= pr_session_reg;
      st_hb_len_reg     <= (pr_host && !pr_raw_reg) ? pr_hm_len_reg : {LEN_W{1'b0}};
      st_type_reg       <= pr_type_reg;
      st_raw_reg        <= pr_raw_reg;
      st_hm_len_reg     <= pr_hm_len_reg;
      st_hm_sum_reg     <= pr_hm_sum_reg;
      st_adv_reg        <= take_adv;
    end
    if (hb_event) begin
      hb_session_reg <= st_hb_session_reg;
      hb_len_reg     <= st_hb_len_reg;
    end
    for (i = 0; i < 5; i = i + 1) begin
      tcp_group_reg[i] <= tcp_group_next[i];
    end
    for (i = 0; i < 2; i = i + 1) begin
      ip_group_reg[i] <= ip_group_next[i];
    end
  end

  // Outputs
  assign pick_accept = (ps_reg == PS_IDLE || yield) && pick_valid;
  assign hb_valid = hb_valid_reg;
  assign hb_session = hb_session_reg;
  assign hb_len = hb_len_reg;
  assign slot_yield = yield;
  assign hm_ready = pick_accept && (pick_type == FT_HOST);
  assign slot_valid = ps_reg != PS_IDLE;
  assign park_valid = park_valid_reg;
  assign park_session = park_session_reg;
  assign slot_session = pr_session_reg;
  assign take_fire = take;
  assign take_session = pr_session_reg;
  assign take_adv = ((pr_syn || pr_fin) && !f_again_reg) ||
      (pr_host && !pr_raw_reg && pr_hm_len_reg != {LEN_W{1'b0}});
  assign take_adv_len = pr_host ? pr_hm_len_reg : {{(LEN_W - 1) {1'b0}}, 1'b1};
  assign stream_count = !stream_raw;
  assign first_wait = first_wait_w;
  assign first_fire = (first_wait_w && bf_beat_valid && bf_beat_ready) || (take && bf_lead && !pr_rtx);
  assign withdraw = withdraw_w;
  assign withdraw_adv = withdraw_w && st_adv_reg;

  // The request leaves in the cycle the pick is accepted
  wire req_now = pick_accept && (pick_type == FT_RTX);
  assign rr_req_valid = (rr_req_valid_reg || req_now) && !rr_open_reg;
  assign rr_req_session = req_now ? pick_session : pr_session_reg;
  assign rr_req_seq = req_now ? pick_seq : pr_req_seq_reg;
  // A read whose last word arrives in this cycle has ended and is not aborted
  assign rr_abort = stale_drop && rr_open_reg && !(fifo_push && rr_data_last);

  assign bf_valid = offer;
  assign bf_lead_ok = !pr_raw_reg && !(pr_withdrawable && (hold || rtx_wait));
  assign bf_lead_data = pr_hdr_reg[63:0];
  assign bf_beat_valid = stream_beat_valid && !first_gate;
  assign bf_kind = f_kind_reg;
  assign bf_raw = pr_raw_reg;
  assign bf_session = pr_session_reg;
  assign bf_seq = f_seq_reg;
  assign bf_len = f_pay_len_reg;
  assign bf_rel = (pr_host && !pr_raw_reg) ? pr_hm_len_reg : {LEN_W{1'b0}};
  assign bf_ack = f_ack_reg;
  assign bf_win = f_win_reg;
  assign bf_pure = pr_type_reg == FT_ACK;
  assign bf_tsval = f_tsval_reg;
  assign bf_tsecr = f_opt_reg[64+:TS_W];
  assign bf_fin = pr_fin && !f_again_reg;
  assign bf_store = pr_host && !pr_raw_reg;
  assign bf_pay_off = f_pay_off_reg;

endmodule
