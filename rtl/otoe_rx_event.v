// Receive parser, verdicts and events
// A segment without payload is decided as soon as its checks, options and match are
// in, and its receive event is queued then. Every other verdict is taken eight
// cycles after the last beat, when the frame descriptor goes out. We also offer the
// ACK number as a lookup hint and name the session that the pipeline must hold.
module otoe_rx_event #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    ack_reg,
    beat_reg,
    cam_sid,
    cand_now,
    da_next,
    da_reg,
    da_valid_reg,
    doff_reg,
    ea_reg,
    ea_valid_reg,
    fa_reg,
    flush4_reg,
    hdr_word1,
    ia_reg,
    ia_valid_reg,
    ihl_ok,
    in_fire,
    in_flen_reg,
    ipfin_reg,
    ipfin_tag_reg,
    ipsum_ok,
    l4_data_next,
    l4_data_reg,
    l4_idx_reg,
    l4_tag_reg,
    l4_valid_reg,
    len_bad_now,
    pfd_stored,
    r1_beat_reg,
    r1_data_reg,
    r1_first,
    r1_last_reg,
    r1_tag_reg,
    r1_user_reg,
    r1_valid_reg,
    rxe_ready,
    s_axis_rx_tlast,
    seq_reg,
    tag_reg,
    tcp_beat1_reg,
    tcp_extra,
    tcp_ihl_ok,
    tcp_lane6,
    tcp_len_reg,
    tcp_seen_reg,
    tcp_tag_reg,
    tcs_end_reg,
    tcs_ok_reg,
    tcs_sum_ok,
    tcs_tag_reg,
    tcs_valid_reg,
    tflags_reg,
    totlen_reg,
    ver_reg,
    walk_bad,
    walk_done,
    walk_mss,
    walk_mss_valid,
    walk_sack,
    walk_sack_count,
    walk_sackp,
    walk_ts_valid,
    walk_tsecr,
    walk_tsval,
    walk_words_next,
    walk_ws,
    walk_ws_valid,
    wnd_reg,
    cnt_rxp,
    evq_drop,
    pfd_kind,
    pfd_len,
    pfd_session,
    pfd_valid,
    rxd_session,
    rxd_valid,
    rxe_data,
    rxe_session,
    rxe_valid,
    rxh_seq,
    rxh_session,
    rxh_valid,
    eval,
    eval_tag,
    ev_ea,
    ev_fa,
    ev_ia,
    ev_da,
    ev_cand,
    ev_tcp_here,
    opt_done,
    opt_bad,
    pfd_tag_reg,
    evq_count,
    early_fire,
    cnt_eval,
    ev_push,
    push_here
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  `include "otoe_rx_parse.vh"

  input wire clk;
  input wire rst;
  input wire [31:0] ack_reg;
  input wire [7:0] beat_reg;
  input wire [SID_W-1:0] cam_sid;
  input wire cand_now;
  input wire [FTAGS*DA_W-1:0] da_next;
  input wire [FTAGS*DA_W-1:0] da_reg;
  input wire [FTAGS-1:0] da_valid_reg;
  input wire [3:0] doff_reg;
  input wire [FTAGS*EA_W-1:0] ea_reg;
  input wire [FTAGS-1:0] ea_valid_reg;
  input wire [FTAGS*FA_W-1:0] fa_reg;
  input wire flush4_reg;
  input wire hdr_word1;
  input wire [FTAGS*IA_W-1:0] ia_reg;
  input wire [FTAGS-1:0] ia_valid_reg;
  input wire ihl_ok;
  input wire in_fire;
  input wire [15:0] in_flen_reg;
  input wire ipfin_reg;
  input wire [FTAG_W-1:0] ipfin_tag_reg;
  input wire ipsum_ok;
  input wire [63:0] l4_data_next;
  input wire [63:0] l4_data_reg;
  input wire [7:0] l4_idx_reg;
  input wire [FTAG_W-1:0] l4_tag_reg;
  input wire l4_valid_reg;
  input wire len_bad_now;
  input wire pfd_stored;
  input wire [7:0] r1_beat_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the upper lanes are cut here
  input wire [63:0] r1_data_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire r1_first;
  input wire r1_last_reg;
  input wire [FTAG_W-1:0] r1_tag_reg;
  input wire r1_user_reg;
  input wire r1_valid_reg;
  input wire rxe_ready;
  input wire s_axis_rx_tlast;
  input wire [31:0] seq_reg;
  input wire [FTAG_W-1:0] tag_reg;
  input wire [7:0] tcp_beat1_reg;
  input wire tcp_extra;
  input wire tcp_ihl_ok;
  input wire tcp_lane6;
  input wire [16:0] tcp_len_reg;
  input wire tcp_seen_reg;
  input wire [FTAG_W-1:0] tcp_tag_reg;
  input wire tcs_end_reg;
  input wire [FTAGS-1:0] tcs_ok_reg;
  input wire tcs_sum_ok;
  input wire [FTAG_W-1:0] tcs_tag_reg;
  input wire [FTAGS-1:0] tcs_valid_reg;
  input wire [7:0] tflags_reg;
  input wire [15:0] totlen_reg;
  input wire [3:0] ver_reg;
  input wire walk_bad;
  input wire walk_done;
  input wire [15:0] walk_mss;
  input wire walk_mss_valid;
  input wire [255:0] walk_sack;
  input wire [2:0] walk_sack_count;
  input wire walk_sackp;
  input wire walk_ts_valid;
  input wire [31:0] walk_tsecr;
  input wire [31:0] walk_tsval;
  input wire [383:0] walk_words_next;
  input wire [3:0] walk_ws;
  input wire walk_ws_valid;
  input wire [15:0] wnd_reg;
  output wire [CNT_RXP_W-1:0] cnt_rxp;
  output wire evq_drop;
  output wire [1:0] pfd_kind;
  output wire [LEN_W-1:0] pfd_len;
  output wire [SID_W-1:0] pfd_session;
  output wire pfd_valid;
  output wire [SID_W-1:0] rxd_session;
  output wire rxd_valid;
  output wire [RXE_W-1:0] rxe_data;
  output wire [SID_W-1:0] rxe_session;
  output wire rxe_valid;
  output wire [SEQ_W-1:0] rxh_seq;
  output wire [SID_W-1:0] rxh_session;
  output wire rxh_valid;
  output eval;
  output [FTAG_W-1:0] eval_tag;
  output [EA_W-1:0] ev_ea;
  output [FA_W-1:0] ev_fa;
  output [IA_W-1:0] ev_ia;
  output [DA_W-1:0] ev_da;
  output ev_cand;
  output ev_tcp_here;
  output opt_done;
  output opt_bad;
  output [FTAG_W-1:0] pfd_tag_reg;
  output [EVQ_AW:0] evq_count;
  output early_fire;
  output [CNT_RXP_W-1:0] cnt_eval;
  output ev_push;
  output push_here;

  // TCP header word 1, as the match stage cuts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] d0 = l4_data_reg[7:0];
  wire [7:0] d1 = l4_data_reg[15:8];
  wire [7:0] d2 = l4_data_reg[23:16];
  wire [7:0] d3 = l4_data_reg[31:24];
  wire [7:0] d4 = l4_data_reg[39:32];
  wire [7:0] d5 = l4_data_reg[47:40];
  wire [7:0] d6 = l4_data_reg[55:48];
  wire [7:0] d7 = l4_data_reg[63:56];
  /* verilator lint_on UNUSEDSIGNAL */

  // Header of the current segment as an event body, without length and tag
  reg [RXE_W-1:0] hdr_body;

  always @* begin
    hdr_body = {RXE_W{1'b0}};
    hdr_body[RXE_SEQ+:SEQ_W] = seq_reg;
    hdr_body[RXE_ACK+:SEQ_W] = ack_reg;
    hdr_body[RXE_WND+:16] = wnd_reg;
    hdr_body[RXE_FLAGS+:8] = tflags_reg;
    hdr_body[RXE_MSS_V] = walk_mss_valid;
    hdr_body[RXE_MSS+:16] = walk_mss;
    hdr_body[RXE_WS_V] = walk_ws_valid;
    hdr_body[RXE_WS+:4] = walk_ws;
    hdr_body[RXE_SACKP] = walk_sackp;
    hdr_body[RXE_TS_V] = walk_ts_valid;
    hdr_body[RXE_TSVAL+:TS_W] = walk_tsval;
    hdr_body[RXE_TSECR+:TS_W] = walk_tsecr;
    hdr_body[RXE_SACK_N+:3] = walk_sack_count;
    hdr_body[RXE_SACK+:256] = walk_sack;
  end

  // Header copy for the fixed verdict
  // The walked header stays in the match and option registers until the next header
  // starts, and we copy it then. A frame's verdict and its late push read whichever of
  // the two holds its tag. One copy is enough, because the header after next starts no
  // sooner than four cycles after the push, even behind a one-beat frame.
  reg hs_valid_reg;
  reg hs_valid_next;
  reg [FTAG_W-1:0] hs_tag_reg;
  reg [FTAG_W-1:0] hs_tag_next;
  reg hs_bad_reg;
  reg hs_bad_next;
  reg [RXE_W-1:0] hs_body_reg;
  reg [RXE_W-1:0] hs_body_next;
  reg live_done_reg;
  reg [FTAG_W-1:0] live_tag_reg;

  wire hdr_complete = tcp_seen_reg && walk_done;
  wire hdr_next = l4_valid_reg && (l4_idx_reg == 8'd0);

  always @* begin
    hs_valid_next = hs_valid_reg;
    hs_tag_next = hs_tag_reg;
    hs_bad_next = hs_bad_reg;
    hs_body_next = hs_body_reg;
    if (r1_first && (hs_tag_reg == r1_tag_reg)) begin
      hs_valid_next = 1'b0;
    end
    if (hdr_complete && hdr_next) begin
      hs_valid_next = 1'b1;
      hs_tag_next = tcp_tag_reg;
      hs_bad_next = walk_bad;
      hs_body_next = hdr_body;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hs_valid_reg  <= 1'b0;
      live_done_reg <= 1'b0;
    end else begin
      hs_valid_reg  <= hs_valid_next;
      live_done_reg <= hdr_complete;
    end
    live_tag_reg <= tcp_tag_reg;
    hs_tag_reg  <= hs_tag_next;
    hs_bad_reg  <= hs_bad_next;
    hs_body_reg <= hs_body_next;
  end

  // ---------------------------------------------------------------------------
  // Frame verdict, eight cycles after the last beat
  reg [EVAL_DELAY-1:0] et_valid_reg;
  reg [EVAL_DELAY*FTAG_W-1:0] et_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      et_valid_reg <= {EVAL_DELAY{1'b0}};
    end else begin
      et_valid_reg <= {et_valid_reg[EVAL_DELAY-2:0], r1_valid_reg && r1_last_reg};
    end
    et_tag_reg <= {et_tag_reg[(EVAL_DELAY-1)*FTAG_W-1:0], r1_tag_reg};
  end

  wire eval = et_valid_reg[EVAL_DELAY-1];
  wire [FTAG_W-1:0] eval_tag = et_tag_reg[(EVAL_DELAY-1)*FTAG_W+:FTAG_W];
  wire [EA_W-1:0] ev_ea = ea_reg[eval_tag*EA_W+:EA_W];
  wire [FA_W-1:0] ev_fa = fa_reg[eval_tag*FA_W+:FA_W];
  wire [IA_W-1:0] ev_ia = ia_reg[eval_tag*IA_W+:IA_W];
  wire [DA_W-1:0] ev_da = da_reg[eval_tag*DA_W+:DA_W];
  wire [15:0] ev_flen = ev_fa[FA_LEN+:16];
  wire [15:0] ev_totlen = ev_ia[IA_TOTLEN+:16];
  wire [16:0] ev_ip_end = {1'b0, ev_totlen} + (ev_ea[EA_TAGGED] ? 17'd18 : 17'd14);
  wire ev_cand = da_valid_reg[eval_tag] && ev_da[DA_CAND];
  // A header counts for the verdict from the cycle after it completes, as a copy would
  wire ev_tcp_here = (live_done_reg && (live_tag_reg == eval_tag)) ||
      (hs_valid_reg && (hs_tag_reg == eval_tag));
  /* verilator lint_off UNUSEDSIGNAL */
  // Kept under its old name for the checker bind
  wire opt_done = ev_tcp_here;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ev_live = hdr_complete && (tcp_tag_reg == eval_tag);
  wire opt_bad = ev_live ? walk_bad : hs_bad_reg;

  // Early verdict of the newest TCP header
  // A segment without payload does not wait for rx deliver, so it is decided as soon as
  // its checksums, options and match are in. Anything that does not pass here, or finds
  // the queue full, is left to the fixed verdict above, which then sees the same frame.
  reg [FTAGS-1:0] late_wait_reg;
  reg [FTAGS-1:0] late_wait_next;
  reg [FTAGS-1:0] early_done_reg;
  reg [FTAGS-1:0] early_done_next;
  reg [FTAGS-1:0] match_pend_reg;
  reg [FTAGS-1:0] match_pend_next;
  reg [FTAG_W-1:0] pfd_tag_reg;

  wire [FTAG_W-1:0] early_tag = tcp_tag_reg;
  wire [FTAG_W-1:0] early_prev = tcp_tag_reg - 1'b1;
  wire [EA_W-1:0] early_ea = ea_reg[early_tag*EA_W+:EA_W];
  wire [FA_W-1:0] early_fa = fa_reg[early_tag*FA_W+:FA_W];
  wire [IA_W-1:0] early_ia = ia_reg[early_tag*IA_W+:IA_W];
  wire [DA_W-1:0] early_da = da_reg[early_tag*DA_W+:DA_W];
  // The frame's last beat can be in r1 in this very cycle
  wire last_now = r1_valid_reg && r1_last_reg && (r1_tag_reg == early_tag);
  wire [15:0] early_flen = last_now ? in_flen_reg : early_fa[FA_LEN+:16];
  wire early_fcs_bad = last_now ? r1_user_reg : early_fa[FA_FCS_BAD];
  // The IPv4 header summary can also be taken in the cycle it is made
  wire ia_now = ipfin_reg && (ipfin_tag_reg == early_tag);
  wire early_ip_ok = ia_now ? ((ver_reg == 4'd4) && ihl_ok && ipsum_ok) :
      (ia_valid_reg[early_tag] && early_ia[IA_VER_OK] && early_ia[IA_IHL_OK] &&
       early_ia[IA_CSUM_OK]);
  wire [15:0] early_totlen = ia_now ? totlen_reg : early_ia[IA_TOTLEN+:16];
  wire [16:0] early_ip_end = {1'b0, early_totlen} +
                             (early_ea[EA_TAGGED] ? 17'd18 : 17'd14);

  wire [EVQ_AW:0] evq_count;
  reg ev_pend_reg;
  reg ev_pend_next;

  // The TCP checksum and a header without options are taken in the cycle they are known
  wire tcs_now = tcs_end_reg && (tcs_tag_reg == early_tag);
  wire early_tcs_ok = tcs_now ? tcs_sum_ok : (tcs_valid_reg[early_tag] && tcs_ok_reg[early_tag]);
  wire seg_now = hdr_word1 && (l4_tag_reg == early_tag) && cand_now && !len_bad_now &&
      (d4[7:4] == 4'd5) && (tcp_len_reg == 17'd20);

  wire early_frame_ok = (late_wait_reg[early_tag] || last_now) &&
      (tcs_now || tcs_valid_reg[early_tag]) && early_tcs_ok && !early_fcs_bad &&
      (early_flen >= MIN_FRAME) && ea_valid_reg[early_tag] &&
      early_ip_ok && (early_ip_end <= {1'b0, early_flen});
  wire seg_done = tcp_seen_reg && walk_done && !walk_bad && da_valid_reg[early_tag] &&
      early_da[DA_CAND] && !early_da[DA_LEN_BAD] && (early_da[DA_PLEN+:16] == 16'd0);

  // Usual option layouts
  // Pure and duplicate ACKs mostly carry NOP, NOP, timestamp and then NOP, NOP and one to
  // three SACK blocks, and end in the last beat. For these we read the options at their
  // fixed places from the kept words, the word in l4 and the one being cut, and decide
  // without waiting for the option walk. n is the number of SACK blocks, fin the last
  // header word.
  reg [2:0] usual_n;
  reg [3:0] usual_fin;
  reg usual_doff;

  always @* begin
    usual_doff = 1'b1;
    usual_n = 3'd0;
    usual_fin = 4'd3;
    case (doff_reg)
      4'd8: begin
        usual_n = 3'd0;
        usual_fin = 4'd3;
      end
      4'd11: begin
        usual_n = 3'd1;
        usual_fin = 4'd5;
      end
      4'd13: begin
        usual_n = 3'd2;
        usual_fin = 4'd6;
      end
      4'd15: begin
        usual_n = 3'd3;
        usual_fin = 4'd7;
      end
      default: usual_doff = 1'b0;
    endcase
  end

  // Header words 2 to 7 as they stand in this cycle
  // The word in l4 is written to the kept words in this cycle, so the next state of the kept
  // words already holds it. In a gap the kept word is the same as the one in l4.
  wire [7:0] cut_idx = r1_beat_reg - tcp_beat1_reg;
  wire cut_upper = r1_last_reg && tcp_extra;
  wire [63:0] r1_upper = tcp_lane6 ? {48'd0, r1_data_reg[63:48]} : {16'd0, r1_data_reg[63:16]};
  wire [7:0] fin_idx = cut_upper ? cut_idx + 8'd1 : cut_idx;
  reg [383:0] hdr_words;
  integer w;

  always @* begin
    for (w = 2; w < 8; w = w + 1) begin
      if (cut_upper && (cut_idx + 8'd1 == w[7:0])) begin
        hdr_words[64*(w-2)+:64] = r1_upper;
      end else if (cut_idx == w[7:0]) begin
        hdr_words[64*(w-2)+:64] = l4_data_next;
      end else begin
        hdr_words[64*(w-2)+:64] = walk_words_next[64*(w-2)+:64];
      end
    end
  end

  function automatic [31:0] word_be;
    input [383:0] words;
    input integer at;
    begin
      word_be = {words[8*at+:8], words[8*(at+1)+:8], words[8*(at+2)+:8], words[8*(at+3)+:8]};
    end
  endfunction

  // Byte k of TCP header is at hdr_words[8*(k-16)]
  wire [7:0] usual_sack_len = {2'b00, usual_n, 3'b010};
  wire usual_ts = (hdr_words[32+:32] == 32'h0A080101);
  wire usual_sack = (usual_n == 3'd0) ||
      (hdr_words[128+:32] == {usual_sack_len, 8'h05, 8'h01, 8'h01});
  wire usual_now = last_now && (r1_beat_reg >= tcp_beat1_reg) && tcp_ihl_ok && !flush4_reg &&
      usual_doff && (fin_idx == {4'd0, usual_fin}) && usual_ts && usual_sack;
  wire seg_usual = usual_now && tcp_seen_reg && da_valid_reg[early_tag] &&
      early_da[DA_CAND] && !early_da[DA_LEN_BAD] && (early_da[DA_PLEN+:16] == 16'd0);

  reg [255:0] usual_blocks;
  integer blk;

  always @* begin
    usual_blocks = 256'd0;
    for (blk = 0; blk < 3; blk = blk + 1) begin
      if (blk < usual_n) begin
        usual_blocks[64*blk+:32] = word_be(hdr_words, 20 + 8 * blk);
        usual_blocks[64*blk+32+:32] = word_be(hdr_words, 24 + 8 * blk);
      end
    end
  end

  wire early_seg_ok = seg_now || seg_usual || seg_done;

  // Order: the frame before must not still be able to queue an event of its own, and
  // this one must not be at its fixed verdict already. Older frames than the one before
  // are past their fixed verdict by now.
  wire early_in_order = !early_done_reg[early_tag] && !match_pend_reg[early_prev] &&
      !(eval && (eval_tag == early_tag));
  wire early_room = ({1'b0, evq_count} + {{EVQ_AW{1'b0}}, ev_pend_reg}) < EVQ_DEPTH;
  wire early_fire = early_frame_ok && early_seg_ok && early_in_order && early_room;
  wire [SID_W-1:0] early_sid = seg_now ? cam_sid : early_da[DA_SID+:SID_W];

  reg [1:0] kind;
  reg [CNT_RXP_W-1:0] cnt_eval;
  reg [RXE_W-1:0] early_body;
  reg pfd_valid_reg;
  reg [1:0] pfd_kind_reg;
  reg [SID_W-1:0] pfd_session_reg;
  reg [LEN_W-1:0] pfd_len_reg;
  reg [CNT_RXP_W-1:0] pfd_cnt_reg;

  wire evq_room = ({1'b0, evq_count} + {{EVQ_AW{1'b0}}, ev_pend_reg}) < EVQ_DEPTH;

  always @* begin
    kind = PFD_DROP;
    cnt_eval = {CNT_RXP_W{1'b0}};
    cnt_eval[CNT_RXP_FRAMES] = 1'b1;
    if (early_done_reg[eval_tag]) begin
      kind = PFD_TCP;
    end else if (ev_fa[FA_FCS_BAD]) begin
      cnt_eval[CNT_RXP_BAD_FCS] = 1'b1;
    end else if ((ev_flen < MIN_FRAME) || !ea_valid_reg[eval_tag]) begin
      cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
    end else if (!ev_ea[EA_VLAN_OK] || !(ev_ea[EA_MAC] || ev_ea[EA_GROUP])) begin
      kind = PFD_DROP;
    end else if (ev_ea[EA_IPV4]) begin
      if (!ia_valid_reg[eval_tag] || !ev_ia[IA_VER_OK] || !ev_ia[IA_IHL_OK] ||
          (ev_ip_end > {1'b0, ev_flen})) begin
        cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
      end else if (!ev_ia[IA_CSUM_OK]) begin
        cnt_eval[CNT_RXP_BAD_IPCSUM] = 1'b1;
      end else if (ev_cand) begin
        if (ev_da[DA_LEN_BAD] || !ev_tcp_here) begin
          cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
        end else if (!tcs_ok_reg[eval_tag]) begin
          cnt_eval[CNT_RXP_BAD_TCPCSUM] = 1'b1;
        end else if (opt_bad) begin
          cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
        end else if (!evq_room) begin
          cnt_eval[CNT_RXP_PAY_FULL] = 1'b1;
        end else begin
          kind = PFD_TCP;
        end
      end else begin
        kind = PFD_RAW;
      end
    end else begin
      kind = PFD_RAW;
    end

    ev_pend_next = eval && (kind == PFD_TCP) && !early_done_reg[eval_tag];

    early_body = hdr_body;
    early_body[RXE_PAY_OK] = 1'b1;
    early_body[RXE_TAG+:RX_TAG_W] = early_tag;
    if (seg_usual) begin
      early_body[RXE_MSS_V] = 1'b0;
      early_body[RXE_WS_V] = 1'b0;
      early_body[RXE_SACKP] = 1'b0;
      early_body[RXE_TS_V] = 1'b1;
      early_body[RXE_TSVAL+:TS_W] = word_be(hdr_words, 8);
      early_body[RXE_TSECR+:TS_W] = word_be(hdr_words, 12);
      early_body[RXE_SACK_N+:3] = usual_n;
      early_body[RXE_SACK+:256] = usual_blocks;
    end
    if (seg_now) begin
      early_body[RXE_ACK+:SEQ_W] = {d0, d1, d2, d3};
      early_body[RXE_WND+:16] = {d6, d7};
      early_body[RXE_FLAGS+:8] = d5;
      early_body[RXE_MSS_V] = 1'b0;
      early_body[RXE_WS_V] = 1'b0;
      early_body[RXE_SACKP] = 1'b0;
      early_body[RXE_TS_V] = 1'b0;
      early_body[RXE_SACK_N+:3] = 3'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pfd_valid_reg <= 1'b0;
      ev_pend_reg   <= 1'b0;
      pfd_cnt_reg   <= {CNT_RXP_W{1'b0}};
    end else begin
      pfd_valid_reg <= eval;
      ev_pend_reg   <= ev_pend_next;
      pfd_cnt_reg   <= eval ? cnt_eval : {CNT_RXP_W{1'b0}};
    end
    pfd_kind_reg <= kind;
    pfd_session_reg <= ev_da[DA_SID+:SID_W];
    pfd_len_reg <= (kind == PFD_TCP) ? ev_da[DA_PLEN+:16] : ev_flen;
    pfd_tag_reg <= eval_tag;
  end

  assign pfd_valid = pfd_valid_reg;
  assign pfd_kind = pfd_kind_reg;
  assign pfd_session = pfd_session_reg;
  assign pfd_len = pfd_len_reg;

  // Frame state per tag
  // late_wait: last beat seen, descriptor not yet out. match_pend: four-tuple matched,
  // event neither queued nor refused.
  always @* begin
    late_wait_next = late_wait_reg;
    early_done_next = early_done_reg;
    match_pend_next = match_pend_reg;
    if (r1_first) begin
      early_done_next[r1_tag_reg] = 1'b0;
      match_pend_next[r1_tag_reg] = 1'b0;
    end
    if (r1_valid_reg && r1_last_reg) begin
      late_wait_next[r1_tag_reg] = 1'b1;
    end
    if (l4_valid_reg && (l4_idx_reg == 8'd1)) begin
      match_pend_next[l4_tag_reg] = da_next[l4_tag_reg*DA_W+DA_CAND] &&
                                    !da_next[l4_tag_reg*DA_W+DA_LEN_BAD];
    end
    if (early_fire) begin
      early_done_next[early_tag] = 1'b1;
      match_pend_next[early_tag] = 1'b0;
    end
    if (pfd_valid_reg) begin
      late_wait_next[pfd_tag_reg]  = 1'b0;
      match_pend_next[pfd_tag_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      late_wait_reg  <= {FTAGS{1'b0}};
      early_done_reg <= {FTAGS{1'b0}};
      match_pend_reg <= {FTAGS{1'b0}};
    end else begin
      late_wait_reg  <= late_wait_next;
      early_done_reg <= early_done_next;
      match_pend_reg <= match_pend_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive events and counters
  reg [CNT_RXP_W-1:0] cnt_reg;
  reg [CNT_RXP_W-1:0] cnt_next;
  reg [RXE_W-1:0] push_body;

  wire ev_push = pfd_valid_reg && ev_pend_reg;
  wire push_live = hdr_complete && (tcp_tag_reg == pfd_tag_reg);
  wire push_here = push_live || (hs_valid_reg && (hs_tag_reg == pfd_tag_reg));
  wire ev_pay_ok = pfd_stored || (pfd_len_reg == {LEN_W{1'b0}});

  // The late event takes its header a cycle after the verdict, and its length from the
  // descriptor, which is the payload length for every pushed segment.
  always @* begin
    push_body = push_live ? hdr_body : hs_body_reg;
    push_body[RXE_PLEN+:LEN_W] = pfd_len_reg;
    push_body[RXE_TAG+:RX_TAG_W] = pfd_tag_reg;
    push_body[RXE_PAY_OK] = ev_pay_ok;

    cnt_next = pfd_cnt_reg;
    if (pfd_valid_reg && (pfd_kind_reg == PFD_RAW)) begin
      cnt_next[CNT_RXP_TO_HOST] = pfd_stored;
    end
    if (pfd_valid_reg && (pfd_kind_reg == PFD_TCP)) begin
      cnt_next[CNT_RXP_SEGMENTS] = 1'b1;
      cnt_next[CNT_RXP_PAY_FULL] = !ev_pay_ok;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cnt_reg <= {CNT_RXP_W{1'b0}};
    end else begin
      cnt_reg <= cnt_next;
    end
  end

  // The order rule above keeps the two pushes in separate cycles
  otoe_rx_evq #(
      .SESSIONS(SESSIONS)
  ) u_evq (
      .clk         (clk),
      .rst         (rst),
      .push        (ev_push || early_fire),
      .push_session(early_fire ? early_sid : pfd_session_reg),
      .push_data   (early_fire ? early_body : push_body),
      .push_late   (!early_fire),
      .count       (evq_count),
      .rxe_valid   (rxe_valid),
      .rxe_ready   (rxe_ready),
      .rxe_session (rxe_session),
      .rxe_data    (rxe_data)
  );

  assign cnt_rxp = cnt_reg;

  // Segment refused for want of an event queue entry
  reg evq_drop_reg;

  always @(posedge clk) begin
    if (rst) begin
      evq_drop_reg <= 1'b0;
    end else begin
      evq_drop_reg <= pfd_valid_reg && (pfd_kind_reg != PFD_TCP) && pfd_cnt_reg[CNT_RXP_PAY_FULL];
    end
  end

  assign evq_drop = evq_drop_reg;

  // Lookup hint for the retransmission buffer
  // A segment without payload names in its ACK number the segment that a duplicate or partial
  // ACK would have resent, so the buffer's index reads can start while its event is still ahead
  // of the pipeline.
  reg rxh_valid_reg;
  reg rxh_valid_next;
  reg [SID_W-1:0] rxh_session_reg;
  reg [SID_W-1:0] rxh_session_next;
  reg [SEQ_W-1:0] rxh_seq_reg;
  reg [SEQ_W-1:0] rxh_seq_next;

  always @* begin
    rxh_valid_next   = early_fire;
    rxh_session_next = early_sid;
    rxh_seq_next     = early_body[RXE_ACK+:SEQ_W];
  end

  always @(posedge clk) begin
    if (rst) begin
      rxh_valid_reg <= 1'b0;
    end else begin
      rxh_valid_reg <= rxh_valid_next;
    end
    rxh_session_reg <= rxh_session_next;
    rxh_seq_reg     <= rxh_seq_next;
  end

  assign rxh_valid   = rxh_valid_reg;
  assign rxh_session = rxh_session_reg;
  assign rxh_seq     = rxh_seq_reg;

  // ---------------------------------------------------------------------------
  // Session hold towards the pipeline
  // We name the oldest matched frame up to its acceptance, which is the next event the
  // pipeline will be offered: the queue head if there is one, since queued events are
  // always older than frames still waiting for a verdict. Otherwise the oldest matched
  // frame, searched from the tag after the one being received.
  // We name a frame only from its last beat, which still comes two cycles before its
  // earliest event. Named from the match, a full-size frame would keep its session's
  // timer events out for longer than a short delayed-ACK timer.
  wire open_now = (beat_reg != 8'd0) && !(in_fire && s_axis_rx_tlast);
  wire [FTAGS-1:0] open_mask = open_now ? ({{(FTAGS - 1) {1'b0}}, 1'b1} << tag_reg) :
      {FTAGS{1'b0}};
  wire [FTAGS-1:0] named_pend = match_pend_reg & ~open_mask;
  reg [FTAG_W-1:0] hold_tag;
  reg [FTAG_W-1:0] hold_probe;
  integer k;

  always @* begin
    hold_tag = tag_reg;
    for (k = FTAGS; k >= 1; k = k - 1) begin
      hold_probe = tag_reg + k[FTAG_W-1:0];
      if (named_pend[hold_probe]) begin
        hold_tag = hold_probe;
      end
    end
  end

  // A frame matched in this cycle is the newest, named only when nothing else is held.
  // It can be decided in the same cycle, so waiting for its pending bit would raise the
  // hold together with the event.
  wire evq_busy = (evq_count != {(EVQ_AW + 1) {1'b0}});
  wire match_now = hdr_word1 && cand_now && !len_bad_now &&
      !(open_now && (l4_tag_reg == tag_reg));

  assign rxd_valid = evq_busy || (|named_pend) || match_now;
  assign rxd_session = evq_busy ? rxe_session :
                       (|named_pend) ? da_reg[hold_tag*DA_W+DA_SID+:SID_W] : cam_sid;

endmodule
