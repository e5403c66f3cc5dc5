// Receive parser: Ethernet, 802.1Q, IPv4 and TCP at one beat a cycle
// We realign the stream twice, once so that the IPv4 header starts in lane 0 and
// once so that the TCP header does, and parse each header from its aligned words.
// The TCP checksum is summed from the raw beats. A copy of the raw beats runs six
// cycles behind and goes to rx deliver, whole until the four-tuple has matched and
// then cut down to the TCP payload. A segment without payload issues its receive
// event as soon as its checks are in. Every other verdict is taken eight cycles
// after the last beat, when the frame descriptor goes out.
// The four-tuple is looked up from the raw beats too, so that the ACK preview for
// the builder hold leaves with the beat that completes the ACK number.
module otoe_rx_parse #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    init_done,
    s_axis_rx_tdata,
    s_axis_rx_tkeep,
    s_axis_rx_tvalid,
    s_axis_rx_tready,
    s_axis_rx_tlast,
    s_axis_rx_tuser,
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    scfg_valid,
    scfg_session,
    scfg_data,
    rxe_valid,
    rxe_ready,
    rxe_session,
    rxe_data,
    rxd_valid,
    rxd_session,
    rxh_valid,
    rxh_session,
    rxh_seq,
    rxa_look,
    rxa_look_session,
    rxa_valid,
    rxa_ack,
    rxa_doff,
    rxa_pure,
    rxa_ended,
    rxa_end,
    pb_frame_start,
    pbw_valid,
    pbw_data,
    pbw_keep,
    pfd_valid,
    pfd_kind,
    pfd_session,
    pfd_len,
    pfd_stored,
    cnt_rxp,
    evq_drop
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  `include "otoe_rx_parse.vh"

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire [63:0] s_axis_rx_tdata;
  input wire [7:0] s_axis_rx_tkeep;
  input wire s_axis_rx_tvalid;
  output wire s_axis_rx_tready;
  input wire s_axis_rx_tlast;
  input wire s_axis_rx_tuser;
  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_W-1:0] scfg_data;
  output wire rxe_valid;
  input wire rxe_ready;
  output wire [SID_W-1:0] rxe_session;
  output wire [RXE_W-1:0] rxe_data;
  output wire rxd_valid;
  output wire [SID_W-1:0] rxd_session;
  output wire rxh_valid;
  output wire [SID_W-1:0] rxh_session;
  output wire [SEQ_W-1:0] rxh_seq;
  output wire rxa_look;
  output wire [SID_W-1:0] rxa_look_session;
  output wire rxa_valid;
  output wire [SEQ_W-1:0] rxa_ack;
  output wire [3:0] rxa_doff;
  output wire rxa_pure;
  output wire rxa_ended;
  output wire rxa_end;
  output wire pb_frame_start;
  output wire pbw_valid;
  output wire [63:0] pbw_data;
  output wire [7:0] pbw_keep;
  output wire pfd_valid;
  output wire [1:0] pfd_kind;
  output wire [SID_W-1:0] pfd_session;
  output wire [LEN_W-1:0] pfd_len;
  input wire pfd_stored;
  output wire [CNT_RXP_W-1:0] cnt_rxp;
  output wire evq_drop;

  assign s_axis_rx_tready = init_done;

  // Only the checker bind and the unit testbench read these
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] pay_off;
  wire eval;
  wire [FTAG_W-1:0] eval_tag;
  wire [EA_W-1:0] ev_ea;
  wire [FA_W-1:0] ev_fa;
  wire [IA_W-1:0] ev_ia;
  wire [DA_W-1:0] ev_da;
  wire ev_cand;
  wire ev_tcp_here;
  wire opt_done;
  wire opt_bad;
  wire [FTAG_W-1:0] pfd_tag_reg;
  wire [EVQ_AW:0] evq_count;
  wire early_fire;
  wire [CNT_RXP_W-1:0] cnt_eval;
  wire ev_push;
  wire push_here;
  wire [31:0] cam_ip_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Between the stages
  wire in_fire;
  wire r1_valid_reg;
  wire [63:0] r1_data_reg;
  wire [7:0] r1_keep_reg;
  wire r1_last_reg;
  wire r1_user_reg;
  wire [7:0] r1_beat_reg;
  wire [FTAG_W-1:0] r1_tag_reg;
  wire [7:0] beat_reg;
  wire [FTAG_W-1:0] tag_reg;
  wire [15:0] in_flen_reg;
  wire r1_first;
  wire [FTAGS*EA_W-1:0] ea_reg;
  wire [FTAGS-1:0] ea_valid_reg;
  wire [FTAGS*FA_W-1:0] fa_reg;
  wire [FTAG_W-1:0] tcs_tag_reg;
  wire tcs_end_reg;
  wire tcs_sum_ok;
  wire [FTAGS-1:0] tcs_ok_reg;
  wire [FTAGS-1:0] tcs_valid_reg;
  wire [3:0] ver_reg;
  wire [15:0] totlen_reg;
  wire frag_reg;
  wire [7:0] proto_reg;
  wire [31:0] dst_ip_reg;
  wire [16:0] tcp_len_reg;
  wire ipfin_reg;
  wire [FTAG_W-1:0] ipfin_tag_reg;
  wire [FTAGS*IA_W-1:0] ia_reg;
  wire [FTAGS-1:0] ia_valid_reg;
  wire [5:0] hl;
  wire ipsum_ok;
  wire ihl_ok;
  wire tcp_lane6;
  wire tcp_extra;
  wire tcp_ihl_ok;
  wire [7:0] tcp_beat1_reg;
  wire flush4_reg;
  wire l4_valid_reg;
  wire [63:0] l4_data_reg;
  wire [63:0] l4_data_next;
  wire l4_last_reg;
  wire [7:0] l4_idx_reg;
  wire [FTAG_W-1:0] l4_tag_reg;
  wire [31:0] cam_ip_next;
  wire [63:16] hold_data_reg;
  wire tagged_reg;
  wire [7:0] tcp_beat;
  wire [3:0] raw_ihl_reg;
  wire [15:0] raw_totlen_reg;
  wire [3:0] doff_reg;
  wire [31:0] seq_reg;
  wire [31:0] ack_reg;
  wire [7:0] tflags_reg;
  wire [15:0] wnd_reg;
  wire [FTAG_W-1:0] tcp_tag_reg;
  wire tcp_seen_reg;
  wire [FTAGS*DA_W-1:0] da_reg;
  wire [FTAGS*DA_W-1:0] da_next;
  wire [FTAGS-1:0] da_valid_reg;
  wire hdr_word1;
  wire cand_now;
  wire len_bad_now;
  wire [FTAGS-1:0] cut_valid;
  wire [FTAGS*8-1:0] cut_poff;
  wire [FTAGS*16-1:0] cut_plen;

  // Beats, Ethernet, IPv4 and the TCP words
  otoe_rx_hdr #(
      .SESSIONS(SESSIONS)
  ) u_hdr (
      .clk             (clk),
      .rst             (rst),
      .cfg_port_ip     (cfg_port_ip),
      .cfg_port_mac    (cfg_port_mac),
      .cfg_vlan_en     (cfg_vlan_en),
      .cfg_vlan_id     (cfg_vlan_id),
      .init_done       (init_done),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .in_fire         (in_fire),
      .r1_valid_reg    (r1_valid_reg),
      .r1_data_reg     (r1_data_reg),
      .r1_keep_reg     (r1_keep_reg),
      .r1_last_reg     (r1_last_reg),
      .r1_user_reg     (r1_user_reg),
      .r1_beat_reg     (r1_beat_reg),
      .r1_tag_reg      (r1_tag_reg),
      .beat_reg        (beat_reg),
      .tag_reg         (tag_reg),
      .in_flen_reg     (in_flen_reg),
      .r1_first        (r1_first),
      .ea_reg          (ea_reg),
      .ea_valid_reg    (ea_valid_reg),
      .fa_reg          (fa_reg),
      .tcs_tag_reg     (tcs_tag_reg),
      .tcs_end_reg     (tcs_end_reg),
      .tcs_sum_ok      (tcs_sum_ok),
      .tcs_ok_reg      (tcs_ok_reg),
      .tcs_valid_reg   (tcs_valid_reg),
      .ver_reg         (ver_reg),
      .totlen_reg      (totlen_reg),
      .frag_reg        (frag_reg),
      .proto_reg       (proto_reg),
      .dst_ip_reg      (dst_ip_reg),
      .tcp_len_reg     (tcp_len_reg),
      .ipfin_reg       (ipfin_reg),
      .ipfin_tag_reg   (ipfin_tag_reg),
      .ia_reg          (ia_reg),
      .ia_valid_reg    (ia_valid_reg),
      .hl              (hl),
      .ipsum_ok        (ipsum_ok),
      .ihl_ok          (ihl_ok),
      .tcp_lane6       (tcp_lane6),
      .tcp_extra       (tcp_extra),
      .tcp_ihl_ok      (tcp_ihl_ok),
      .tcp_beat1_reg   (tcp_beat1_reg),
      .flush4_reg      (flush4_reg),
      .l4_valid_reg    (l4_valid_reg),
      .l4_data_reg     (l4_data_reg),
      .l4_data_next    (l4_data_next),
      .l4_last_reg     (l4_last_reg),
      .l4_idx_reg      (l4_idx_reg),
      .l4_tag_reg      (l4_tag_reg),
      .cam_ip_reg      (cam_ip_reg),
      .cam_ip_next     (cam_ip_next),
      .hold_data_reg   (hold_data_reg),
      .tagged_reg      (tagged_reg),
      .tcp_beat        (tcp_beat),
      .raw_ihl_reg     (raw_ihl_reg),
      .raw_totlen_reg  (raw_totlen_reg)
  );

  // Four-tuple CAM
  wire cam_hit;
  wire [SID_W-1:0] cam_sid;
  wire look_hit;
  wire [SID_W-1:0] look_sid;
  wire cam_lookup;
  wire [15:0] cam_remote_port;
  wire [15:0] cam_local_port;

  otoe_rx_cam #(
      .SESSIONS(SESSIONS)
  ) u_cam (
      .clk         (clk),
      .rst         (rst),
      .scfg_valid  (scfg_valid),
      .scfg_session(scfg_session),
      .scfg_data   (scfg_data),
      .src_ip      (cam_ip_next),
      .lookup      (cam_lookup),
      .remote_port (cam_remote_port),
      .local_port  (cam_local_port),
      .cam_hit     (cam_hit),
      .cam_sid     (cam_sid),
      .look_hit    (look_hit),
      .look_sid    (look_sid)
  );

  // TCP header and payload decision
  otoe_rx_match #(
      .SESSIONS(SESSIONS)
  ) u_match (
      .clk         (clk),
      .rst         (rst),
      .cam_hit     (cam_hit),
      .cam_sid     (cam_sid),
      .cfg_port_ip (cfg_port_ip),
      .dst_ip_reg  (dst_ip_reg),
      .ea_reg      (ea_reg),
      .frag_reg    (frag_reg),
      .hl          (hl),
      .l4_data_reg (l4_data_reg),
      .l4_idx_reg  (l4_idx_reg),
      .l4_tag_reg  (l4_tag_reg),
      .l4_valid_reg(l4_valid_reg),
      .proto_reg   (proto_reg),
      .r1_first    (r1_first),
      .r1_tag_reg  (r1_tag_reg),
      .tcp_len_reg (tcp_len_reg),
      .ver_reg     (ver_reg),
      .doff_reg    (doff_reg),
      .seq_reg     (seq_reg),
      .ack_reg     (ack_reg),
      .tflags_reg  (tflags_reg),
      .wnd_reg     (wnd_reg),
      .tcp_tag_reg (tcp_tag_reg),
      .tcp_seen_reg(tcp_seen_reg),
      .da_reg      (da_reg),
      .da_next     (da_next),
      .da_valid_reg(da_valid_reg),
      .pay_off     (pay_off),
      .hdr_word1   (hdr_word1),
      .cand_now    (cand_now),
      .len_bad_now (len_bad_now),
      .cut_valid   (cut_valid),
      .cut_poff    (cut_poff),
      .cut_plen    (cut_plen)
  );

  // Options
  wire walk_done;
  wire walk_bad;
  wire walk_mss_valid;
  wire [15:0] walk_mss;
  wire walk_ws_valid;
  wire [3:0] walk_ws;
  wire walk_sackp;
  wire walk_ts_valid;
  wire [31:0] walk_tsval;
  wire [31:0] walk_tsecr;
  wire [2:0] walk_sack_count;
  wire [255:0] walk_sack;
  wire [383:0] walk_words_next;

  otoe_rx_opt u_opt (
      .clk           (clk),
      .rst           (rst),
      .word_valid    (l4_valid_reg),
      .word_data     (l4_data_reg),
      .word_idx      (l4_idx_reg),
      .word_last     (l4_last_reg),
      .walk_done     (walk_done),
      .walk_bad      (walk_bad),
      .walk_mss_valid(walk_mss_valid),
      .walk_mss      (walk_mss),
      .walk_ws_valid (walk_ws_valid),
      .walk_ws       (walk_ws),
      .walk_sackp    (walk_sackp),
      .walk_ts_valid (walk_ts_valid),
      .walk_tsval    (walk_tsval),
      .walk_tsecr    (walk_tsecr),
      .walk_sack_count(walk_sack_count),
      .walk_sack     (walk_sack),
      .walk_words_next(walk_words_next)
  );

  // Verdicts, events, hint and hold
  otoe_rx_event #(
      .SESSIONS(SESSIONS)
  ) u_event (
      .clk            (clk),
      .rst            (rst),
      .ack_reg        (ack_reg),
      .beat_reg       (beat_reg),
      .cam_sid        (cam_sid),
      .cand_now       (cand_now),
      .da_next        (da_next),
      .da_reg         (da_reg),
      .da_valid_reg   (da_valid_reg),
      .doff_reg       (doff_reg),
      .ea_reg         (ea_reg),
      .ea_valid_reg   (ea_valid_reg),
      .fa_reg         (fa_reg),
      .flush4_reg     (flush4_reg),
      .hdr_word1      (hdr_word1),
      .ia_reg         (ia_reg),
      .ia_valid_reg   (ia_valid_reg),
      .ihl_ok         (ihl_ok),
      .in_fire        (in_fire),
      .in_flen_reg    (in_flen_reg),
      .ipfin_reg      (ipfin_reg),
      .ipfin_tag_reg  (ipfin_tag_reg),
      .ipsum_ok       (ipsum_ok),
      .l4_data_next   (l4_data_next),
      .l4_data_reg    (l4_data_reg),
      .l4_idx_reg     (l4_idx_reg),
      .l4_tag_reg     (l4_tag_reg),
      .l4_valid_reg   (l4_valid_reg),
      .len_bad_now    (len_bad_now),
      .pfd_stored     (pfd_stored),
      .r1_beat_reg    (r1_beat_reg),
      .r1_data_reg    (r1_data_reg),
      .r1_first       (r1_first),
      .r1_last_reg    (r1_last_reg),
      .r1_tag_reg     (r1_tag_reg),
      .r1_user_reg    (r1_user_reg),
      .r1_valid_reg   (r1_valid_reg),
      .rxe_ready      (rxe_ready),
      .s_axis_rx_tlast(s_axis_rx_tlast),
      .seq_reg        (seq_reg),
      .tag_reg        (tag_reg),
      .tcp_beat1_reg  (tcp_beat1_reg),
      .tcp_extra      (tcp_extra),
      .tcp_ihl_ok     (tcp_ihl_ok),
      .tcp_lane6      (tcp_lane6),
      .tcp_len_reg    (tcp_len_reg),
      .tcp_seen_reg   (tcp_seen_reg),
      .tcp_tag_reg    (tcp_tag_reg),
      .tcs_end_reg    (tcs_end_reg),
      .tcs_ok_reg     (tcs_ok_reg),
      .tcs_sum_ok     (tcs_sum_ok),
      .tcs_tag_reg    (tcs_tag_reg),
      .tcs_valid_reg  (tcs_valid_reg),
      .tflags_reg     (tflags_reg),
      .totlen_reg     (totlen_reg),
      .ver_reg        (ver_reg),
      .walk_bad       (walk_bad),
      .walk_done      (walk_done),
      .walk_mss       (walk_mss),
      .walk_mss_valid (walk_mss_valid),
      .walk_sack      (walk_sack),
      .walk_sack_count(walk_sack_count),
      .walk_sackp     (walk_sackp),
      .walk_ts_valid  (walk_ts_valid),
      .walk_tsecr     (walk_tsecr),
      .walk_tsval     (walk_tsval),
      .walk_words_next(walk_words_next),
      .walk_ws        (walk_ws),
      .walk_ws_valid  (walk_ws_valid),
      .wnd_reg        (wnd_reg),
      .cnt_rxp        (cnt_rxp),
      .evq_drop       (evq_drop),
      .pfd_kind       (pfd_kind),
      .pfd_len        (pfd_len),
      .pfd_session    (pfd_session),
      .pfd_valid      (pfd_valid),
      .rxd_session    (rxd_session),
      .rxd_valid      (rxd_valid),
      .rxe_data       (rxe_data),
      .rxe_session    (rxe_session),
      .rxe_valid      (rxe_valid),
      .rxh_seq        (rxh_seq),
      .rxh_session    (rxh_session),
      .rxh_valid      (rxh_valid),
      .eval           (eval),
      .eval_tag       (eval_tag),
      .ev_ea          (ev_ea),
      .ev_fa          (ev_fa),
      .ev_ia          (ev_ia),
      .ev_da          (ev_da),
      .ev_cand        (ev_cand),
      .ev_tcp_here    (ev_tcp_here),
      .opt_done       (opt_done),
      .opt_bad        (opt_bad),
      .pfd_tag_reg    (pfd_tag_reg),
      .evq_count      (evq_count),
      .early_fire     (early_fire),
      .cnt_eval       (cnt_eval),
      .ev_push        (ev_push),
      .push_here      (push_here)
  );

  // ACK preview and the CAM lookup
  otoe_rx_preview #(
      .SESSIONS(SESSIONS)
  ) u_preview (
      .clk             (clk),
      .rst             (rst),
      .cfg_port_ip     (cfg_port_ip),
      .r1_valid_reg    (r1_valid_reg),
      .r1_data_reg     (r1_data_reg),
      .r1_beat_reg     (r1_beat_reg),
      .r1_last_reg     (r1_last_reg),
      .r1_tag_reg      (r1_tag_reg),
      .r1_first        (r1_first),
      .hold_data       (hold_data_reg),
      .vlan_tagged     (tagged_reg),
      .tcp_lane6       (tcp_lane6),
      .tcp_beat        (tcp_beat),
      .tcp_ihl_ok      (tcp_ihl_ok),
      .raw_ihl         (raw_ihl_reg),
      .raw_totlen      (raw_totlen_reg),
      .ea_reg          (ea_reg),
      .ver_reg         (ver_reg),
      .frag_reg        (frag_reg),
      .proto_reg       (proto_reg),
      .look_hit        (look_hit),
      .look_sid        (look_sid),
      .cam_sid         (cam_sid),
      .cam_lookup      (cam_lookup),
      .cam_remote_port (cam_remote_port),
      .cam_local_port  (cam_local_port),
      .rxa_look        (rxa_look),
      .rxa_look_session(rxa_look_session),
      .rxa_valid       (rxa_valid),
      .rxa_ack         (rxa_ack),
      .rxa_doff        (rxa_doff),
      .rxa_pure        (rxa_pure),
      .rxa_ended       (rxa_ended),
      .rxa_end         (rxa_end)
  );

  // Delayed raw beats and the stream to rx deliver
  otoe_rx_cut #(
      .FTAG_W   (FTAG_W),
      .RAW_DELAY(RAW_DELAY)
  ) u_cut (
      .clk           (clk),
      .rst           (rst),
      .beat_valid    (r1_valid_reg),
      .beat_data     (r1_data_reg),
      .beat_keep     (r1_keep_reg),
      .beat_last     (r1_last_reg),
      .beat_index    (r1_beat_reg),
      .beat_tag      (r1_tag_reg),
      .cut_valid     (cut_valid),
      .cut_poff      (cut_poff),
      .cut_plen      (cut_plen),
      .pb_frame_start(pb_frame_start),
      .pbw_valid     (pbw_valid),
      .pbw_data      (pbw_data),
      .pbw_keep      (pbw_keep)
  );

endmodule
