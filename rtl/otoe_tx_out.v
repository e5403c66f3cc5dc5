// Output stage to the MAC
//
// One output register feeds m_axis_tx. The next frame is chosen in the cycle
// before its first beat is loaded, and a fast-path frame always wins over the
// builder's. A builder frame chosen while no frame feeds the register loads its
// first beat in the same cycle, from the prepared header. As beats transfer, the
// payload of every stored frame is summed and realigned into 32-byte words for
// the retransmission buffer, one 8-byte chunk a beat, and each frame end leaves
// a transmit outcome in a small FIFO.
module otoe_tx_out #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    m_axis_tx_tdata,
    m_axis_tx_tkeep,
    m_axis_tx_tvalid,
    m_axis_tx_tready,
    m_axis_tx_tlast,
    m_axis_tx_tuser,
    fp_valid,
    fp_session,
    fp_accept,
    fp_take,
    fp_cancel,
    fp_beat_valid,
    fp_beat_data,
    fp_beat_keep,
    fp_beat_last,
    fp_beat_user,
    fp_load,
    fp_room,
    fp_or_last,
    fp_or_user,
    out_fresh,
    out_fp,
    out_last,
    fp_end,
    fp_end_commit,
    fp_wire_session,
    fp_wire_seq,
    fp_wire_len,
    fp_wire_ack,
    fp_wire_tsval,
    fp_wire_pay_off,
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
    hs_wr_valid,
    hs_wr_session,
    hs_wr_data,
    srel_valid,
    srel_session,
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
    nsq_adv_valid,
    nsq_adv_session,
    nsq_adv_len,
    tx_frame,
    ts_now,
    nsq_adv_fp,
    proj_adj_valid,
    proj_adj_sub,
    proj_adj_session,
    proj_adj_len
);

  `include "otoe_defs.vh"
  `include "otoe_csum.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam FEED_NONE = 2'd0;
  localparam FEED_FP = 2'd1;
  localparam FEED_BF = 2'd2;
  localparam FEED_DROP = 2'd3;
  localparam TXQ_DEPTH = 4;
  localparam TXQ_W = SID_W + TXE_W;
  localparam ACC_W = 28;
  localparam BEAT_SUM_W = 18;
  localparam CWQ_DEPTH = 4;
  localparam CWQ_W = 2 + 256;
  localparam CW_START = 2'd1;
  localparam CW_WORD = 2'd2;
  localparam CW_END = 2'd3;

  // Lanes of the TCP checksum in its beat, untagged and tagged
  localparam CSUM_LANE = TCP_CSUM_OFF % 8;
  localparam CSUM_LANE_VLAN = (TCP_CSUM_OFF + VLAN_TAG_BYTES) % 8;
  localparam TCP_TSECR_OFF = TCP_TSVAL_OFF + 4;

  input wire clk;
  input wire rst;

  // MAC transmit
  output wire [63:0] m_axis_tx_tdata;
  output wire [7:0] m_axis_tx_tkeep;
  output wire m_axis_tx_tvalid;
  input wire m_axis_tx_tready;
  output wire m_axis_tx_tlast;
  output wire m_axis_tx_tuser;

  // Fast-path frames
  input wire fp_valid;
  input wire [SID_W-1:0] fp_session;
  input wire fp_accept;
  output wire fp_take;
  input wire fp_cancel;
  input wire fp_beat_valid;
  input wire [63:0] fp_beat_data;
  input wire [7:0] fp_beat_keep;
  input wire fp_beat_last;
  input wire fp_beat_user;
  output wire fp_load;
  output wire fp_room;
  input wire fp_or_last;
  input wire fp_or_user;
  output wire out_fresh;
  output wire out_fp;
  output wire out_last;
  output wire fp_end;
  output wire fp_end_commit;
  input wire [SID_W-1:0] fp_wire_session;
  input wire [SEQ_W-1:0] fp_wire_seq;
  input wire [LEN_W-1:0] fp_wire_len;
  input wire [SEQ_W-1:0] fp_wire_ack;
  input wire [TS_W-1:0] fp_wire_tsval;
  input wire [6:0] fp_wire_pay_off;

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

  // Header shadow writes, for the fields a builder frame takes at its first beat
  input wire hs_wr_valid;
  input wire [SID_W-1:0] hs_wr_session;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only rcv_nxt and TS.Recent of the row are taken
  input wire [HS_W-1:0] hs_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Session release, the entry into CLOSED
  input wire srel_valid;
  input wire [SID_W-1:0] srel_session;

  // Cell writes
  output wire cw_start_valid;
  output wire [SID_W-1:0] cw_start_session;
  output wire [SEQ_W-1:0] cw_start_seq;
  output wire [LEN_W-1:0] cw_start_len;
  output wire cw_word_valid;
  output wire [WORD256_W-1:0] cw_word_data;
  output wire cw_end_valid;
  output wire cw_end_commit;
  output wire [15:0] cw_end_sum;

  // Transmit outcomes and next-sequence advance
  output wire txo_valid;
  input wire txo_ready;
  output wire [SID_W-1:0] txo_session;
  output wire [TXE_W-1:0] txo_data;
  output wire nsq_adv_valid;
  output wire [SID_W-1:0] nsq_adv_session;
  output wire [LEN_W-1:0] nsq_adv_len;
  output wire tx_frame;
  input wire [TS_W-1:0] ts_now;

  // Projection of a held builder data frame
  output wire nsq_adv_fp;
  output wire proj_adj_valid;
  output wire proj_adj_sub;
  output wire [SID_W-1:0] proj_adj_session;
  output wire [LEN_W-1:0] proj_adj_len;

  // Output register
  reg     [                                    63:0] out_data_reg;
  reg     [                                    63:0] out_data_next;
  reg     [                                     7:0] out_keep_reg;
  reg     [                                     7:0] out_keep_next;
  reg                                                out_valid_reg;
  reg                                                out_valid_next;
  reg                                                out_last_reg;
  reg                                                out_last_next;
  reg                                                out_user_reg;
  reg                                                out_user_next;
  reg                                                out_fresh_reg;
  reg                                                out_fresh_next;
  reg                                                out_fp_reg;
  reg                                                out_fp_next;

  // Feed and builder descriptors
  reg     [                                     1:0] feed_reg;
  reg     [                                     1:0] feed_next;
  reg                                                feed_first_reg;
  reg                                                feed_first_next;
  reg     [TXK_W+SID_W+SEQ_W*2+LEN_W*2+TS_W+3+7-1:0] feed_bf_reg;
  reg     [TXK_W+SID_W+SEQ_W*2+LEN_W*2+TS_W+3+7-1:0] feed_bf_next;
  reg     [TXK_W+SID_W+SEQ_W*2+LEN_W*2+TS_W+3+7-1:0] wire_bf_reg;
  reg     [TXK_W+SID_W+SEQ_W*2+LEN_W*2+TS_W+3+7-1:0] wire_bf_next;

  // Cell writer
  reg     [                                     8:0] wbeat_reg;
  reg     [                                     8:0] wbeat_next;
  reg     [                                    63:0] prev_reg;
  reg     [                                    63:0] prev_next;
  reg     [                                   255:0] word_reg;
  reg     [                                   255:0] word_next;
  reg                                                dirty_reg;
  reg                                                dirty_next;
  reg     [                                     1:0] flush_pipe_reg;
  reg     [                                     1:0] flush_pipe_next;
  reg                                                bs_valid_reg;
  reg                                                bs_valid_next;
  reg                                                bs_first_reg;
  reg                                                bs_first_next;
  reg                                                bs_swap_reg;
  reg                                                bs_swap_next;
  reg     [                          BEAT_SUM_W-1:0] bs_sum_reg;
  reg     [                          BEAT_SUM_W-1:0] bs_sum_next;
  reg     [                               ACC_W-1:0] acc_reg;
  reg     [                               ACC_W-1:0] acc_next;
  reg     [                                    16:0] fold_reg;
  reg     [                                    16:0] fold_next;
  reg                                                swap_reg;
  reg                                                swap_next;
  reg     [                                     3:0] end_pipe_reg;
  reg     [                                     3:0] end_pipe_next;
  reg     [                                     3:0] commit_pipe_reg;
  reg     [                                     3:0] commit_pipe_next;
  reg     [                                     3:0] hold_pipe_reg;
  reg     [                                     3:0] hold_pipe_next;
  reg                                                end_held_reg;
  reg                                                end_held_next;
  reg                                                held_push;
  reg     [                                    15:0] end_held_sum_reg;
  reg     [                                    15:0] end_sum_reg;
  reg     [                                    15:0] end_sum_next;
  reg     [                                     3:0] start_pend_reg;
  reg     [                                     3:0] start_pend_next;
  reg     [               4*(SID_W+SEQ_W+LEN_W)-1:0] start_info_reg;
  reg     [               4*(SID_W+SEQ_W+LEN_W)-1:0] start_info_next;
  reg                                                word_pend_reg;
  reg                                                word_pend_next;
  reg     [                                   255:0] word_data_reg;
  reg     [                                   255:0] word_data_next;

  // Cell-write event FIFO, two pushes a cycle
  reg     [                     CWQ_DEPTH*CWQ_W-1:0] cwq_reg;
  reg     [                     CWQ_DEPTH*CWQ_W-1:0] cwq_next;
  reg     [                                     1:0] cwq_rd_reg;
  reg     [                                     1:0] cwq_rd_next;
  reg     [                                     1:0] cwq_wr_reg;
  reg     [                                     1:0] cwq_wr_next;
  reg     [                                     2:0] cwq_count_reg;
  reg     [                                     2:0] cwq_count_next;
  reg                                                cw_push_a;
  reg     [                               CWQ_W-1:0] cw_entry_a;
  reg                                                cw_push_b;
  reg     [                               CWQ_W-1:0] cw_entry_b;
  wire    [                               CWQ_W-1:0] cw_head;

  // Transmit outcome FIFO
  reg     [                     TXQ_DEPTH*TXQ_W-1:0] txq_reg;
  reg     [                     TXQ_DEPTH*TXQ_W-1:0] txq_next;
  reg     [                                     1:0] txq_rd_reg;
  reg     [                                     1:0] txq_rd_next;
  reg     [                                     1:0] txq_wr_reg;
  reg     [                                     1:0] txq_wr_next;
  reg     [                                     2:0] txq_count_reg;
  reg     [                                     2:0] txq_count_next;

  // Combinational
  wire                                               load_ok;
  wire                                               choose_ok;
  wire                                               fp_load_w;
  wire                                               bf_load_w;
  wire                                               tlast_w;
  wire                                               tuser_w;
  wire                                               transfer;
  wire                                               frame_end;
  wire                                               take_fp;
  wire                                               take_bf;
  wire                                               lead_w;
  wire                                               fp_late_end;
  wire    [TXK_W+SID_W+SEQ_W*2+LEN_W*2+TS_W+3+7-1:0] bf_desc;

  // Builder frame taken but held behind a fast-path frame
  localparam BF_FIN_BIT = 8;
  localparam BF_TSVAL_LSB = BF_FIN_BIT + 1;
  localparam BF_ACK_LSB = BF_TSVAL_LSB + TS_W;
  localparam BF_LEN_LSB = BF_ACK_LSB + SEQ_W + LEN_W;
  localparam BF_SEQ_LSB = BF_LEN_LSB + LEN_W;
  localparam BF_SESSION_LSB = BF_SEQ_LSB + SEQ_W;
  localparam BF_RAW_BIT = BF_SESSION_LSB + SID_W;
  localparam BF_KIND_LSB = BF_RAW_BIT + 1;
  reg                                                bf_held_reg;
  reg                                                bf_held_next;
  wire                                               bf_yield;
  wire                                               bf_resume;
  wire                                               bf_ordered;
  wire                                               bf_projected;
  wire                                               held_first;
  wire                                               withdraw_now;

  // Pure ACK of the taken frame, and whether a committed fast-path frame passed it
  reg                                                feed_pure_reg;
  reg                                                pass_ack_hit_reg;
  reg                                                pass_ack_hit_next;
  reg                                                last_hit;
  wire                                               bf_keep_w;
  reg                                                feed_dead_reg;
  wire                                               feed_dead;
  wire                                               drop_now;
  wire                                               drop_last;

  // Builder frame on the wire at its session's release
  reg                                                cut_reg;
  reg                                                cut_next;
  reg                                                cut_held_reg;
  wire                                               cut_now;
  wire                                               cut_end;
  wire                                               cut_hold;
  wire                                               end_report;

  // Header refresh of a builder frame passed by a fast-path frame of its session
  reg                                                pass_hit_reg;
  reg                                                pass_hit_next;
  reg     [                               SEQ_W-1:0] pass_add_reg;
  reg     [                               SEQ_W-1:0] pass_add_next;
  reg                                                fix_start_reg;
  reg                                                fix_on_reg;
  reg                                                fix_on_next;
  reg                                                fix_vlan_reg;
  reg                                                fix_ts_reg;
  reg     [                               SEQ_W-1:0] fix_seq_reg;
  reg     [                               SEQ_W-1:0] fix_seq_next;
  reg     [                                TS_W-1:0] fix_tsval_reg;
  reg     [                                TS_W-1:0] fix_tsval_next;
  reg     [                               SEQ_W-1:0] fix_ack_reg;
  reg     [                               SEQ_W-1:0] fix_ack_next;
  reg     [                                TS_W-1:0] fix_tsecr_reg;
  reg     [                                TS_W-1:0] fix_tsecr_next;
  reg     [                               SEQ_W-1:0] old_seq_reg;
  reg     [                                TS_W-1:0] old_tsval_reg;
  reg     [                               SEQ_W-1:0] old_ack_reg;
  reg     [                                TS_W-1:0] old_tsecr_reg;
  reg     [                                    17:0] delta_seq_reg;
  reg     [                                    17:0] delta_ts_reg;
  reg     [                                    17:0] delta_ack_reg;
  reg     [                                    17:0] delta_tsecr_reg;
  reg     [                                    19:0] delta_sum_reg;
  reg     [                                    15:0] delta_reg;
  reg     [                                     3:0] bbeat_reg;
  reg     [                                     3:0] bbeat_next;
  reg     [                                    63:0] bf_data_fixed;
  reg     [                                    15:0] csum_old;
  reg     [                                    16:0] csum_sum;
  reg     [                                    15:0] csum_new;
  reg     [                                     7:0] hdr_byte;
  wire                                               pass_now;

  // rcv_nxt and TS.Recent of the taken builder frame's session, kept current until its first
  // beat from a copy of the header shadow
  localparam LIVE_W = SEQ_W + TS_W;
  wire    [                              LIVE_W-1:0] hs_live;
  wire    [                              LIVE_W-1:0] live_rdata;
  wire    [                              LIVE_W-1:0] live_now;
  wire                                               live_hit;
  reg                                                live_rd_reg;
  reg                                                live_byp_reg;
  reg     [                              LIVE_W-1:0] live_byp_data_reg;
  reg     [                              LIVE_W-1:0] live_reg;
  reg     [                              LIVE_W-1:0] live_next;
  reg     [                                TS_W-1:0] feed_tsecr_reg;

  // Projection change, registered to keep the frame choice off the scheduler's table. It
  // lands a cycle before the fast-path frame that caused the yield reads its sequence.
  reg                                                adj_valid_reg;
  reg                                                adj_sub_reg;
  reg     [                               SID_W-1:0] adj_session_reg;
  reg     [                               LEN_W-1:0] adj_len_reg;
  wire                                               bf_seq_fix;

  // Wire-frame fields
  wire    [                               TXK_W-1:0] w_kind;
  wire                                               w_raw;
  wire    [                               SID_W-1:0] w_session;
  wire    [                               SEQ_W-1:0] w_seq;
  wire    [                               LEN_W-1:0] w_len;
  wire    [                               LEN_W-1:0] w_rel;
  wire    [                               SEQ_W-1:0] w_ack;
  wire    [                                TS_W-1:0] w_tsval;
  wire                                               w_fin;
  wire                                               w_store;
  wire    [                                     6:0] w_pay_off;
  reg     [                               TXE_W-1:0] txe;
  reg     [                               LEN_W-1:0] adv_len;
  reg                                                adv_valid;
  reg                                                push;

  // Payload extraction
  reg     [                                     6:0] sum_off_reg;
  reg     [                                    16:0] sum_end_reg;
  reg     [                                    16:0] lane_byte;
  reg     [                                    12:0] chunk_base;
  reg     [                                    12:0] tail_base;
  reg     [                                   127:0] chunk_pair;
  reg     [                                    63:0] chunk_data;
  reg     [                                    63:0] tail_data;
  reg                                                chunk_live;
  reg                                                tail_live;
  reg     [                                   255:0] word_fill;
  reg     [                                   255:0] word_rest;
  reg     [                                     7:0] lane_in;
  reg                                                wrote_high;
  reg                                                wrote_any;
  reg                                                word_done;
  reg     [                                    15:0] pair_word;
  reg     [                          BEAT_SUM_W-1:0] beat_sum;
  reg     [                                    16:0] fold_a;
  reg                                                dirty_base;
  integer                                            lane;

  assign load_ok = !out_valid_reg || m_axis_tx_tready;
  assign fp_load_w = feed_reg == FEED_FP && fp_beat_valid && load_ok;
  assign bf_load_w = feed_reg == FEED_BF && bf_beat_valid && load_ok;
  assign tlast_w = out_last_reg || (out_fresh_reg && out_fp_reg && fp_or_last);
  assign tuser_w = out_user_reg || (out_fresh_reg && out_fp_reg && fp_or_user);
  assign transfer = out_valid_reg && m_axis_tx_tready;
  assign frame_end = transfer && tlast_w;

  // Choice of the next frame
  assign choose_ok = feed_reg == FEED_NONE ||
                     (fp_load_w && fp_beat_last) ||
                     (bf_load_w && bf_beat_last) || drop_last ||
                     (feed_reg == FEED_FP && fp_cancel);
  // A builder frame whose first beat waits behind a held last beat gives way to a fast-path
  // frame queued meanwhile. A SYN does not for a frame of its own session, and a held one
  // goes first. The bytes and FIN of a held frame leave the projected next sequence, so that
  // a fast-path frame of its session takes the sequence ahead of it.
  assign bf_ordered = feed_bf_reg[BF_KIND_LSB+:TXK_W] == TXK_SYN;
  assign bf_projected = !feed_bf_reg[BF_RAW_BIT] &&
                   (feed_bf_reg[BF_KIND_LSB+:TXK_W] == TXK_DATA ||
                    feed_bf_reg[BF_KIND_LSB+:TXK_W] == TXK_FIN) &&
                   (feed_bf_reg[BF_LEN_LSB+:LEN_W] != {LEN_W{1'b0}} || feed_bf_reg[BF_FIN_BIT]);
  assign bf_yield = feed_reg == FEED_BF && feed_first_reg && !bf_load_w && fp_valid &&
                    (fp_session != feed_bf_reg[BF_SESSION_LSB+:SID_W] || !bf_ordered);
  assign held_first = bf_held_reg && bf_ordered && fp_valid &&
                      fp_session == feed_bf_reg[BF_SESSION_LSB+:SID_W];
  assign take_fp = (choose_ok && fp_valid && !held_first) || bf_yield;
  // A trigger accepted in this cycle keeps the builder waiting, so that its frame wins the
  // choice in the next cycle
  assign bf_resume = choose_ok && bf_held_reg && ((!fp_valid && !fp_accept) || held_first) && !bf_withdraw;

  // The builder withdraws a taken frame before its first beat so that a resend goes first.
  // A frame held for a fast-path frame already left the projection when it yielded.
  assign withdraw_now = bf_withdraw && feed_reg == FEED_BF;
  // A fast-path frame aborted at a beat shown for the first time ends with that beat, and no
  // beat of it loads in that cycle, so a builder frame may be chosen then as well
  assign fp_late_end = feed_reg == FEED_FP && out_fresh_reg && out_fp_reg && fp_or_last && !fp_load_w;
  assign take_bf = (choose_ok || fp_late_end) && !fp_valid && !fp_accept && bf_valid && !bf_held_reg;

  // A builder frame taken in a cycle in which no beat loads loads its first beat at once, from
  // the prepared header, so that a frame offered a cycle after the last beat of the one before
  // still follows it without a gap. That cycle is one with no feed, the cancel of a taken
  // fast-path frame or the late end of an aborted one.
  assign lead_w = take_bf && load_ok && bf_lead_ok &&
                  (feed_reg == FEED_NONE || (feed_reg == FEED_FP && fp_cancel) || fp_late_end);
  assign bf_desc = {
    bf_kind, bf_raw, bf_session, bf_seq, bf_len, bf_rel, bf_ack, bf_tsval, bf_fin, bf_store, bf_pay_off
  };

  // A pure ACK passed by a committed fast-path frame of its session is dropped at its first beat,
  // and the rest of its beats are taken without loading. That frame started after the ACK was
  // prepared, so it carried the ACK number and window that the ACK would leave with. The pass in
  // the cycle of that beat counts, because the frame that passed it usually ends in that cycle.
  always @* begin
    last_hit = pass_ack_hit_reg || (pass_now && fp_end_commit);
  end

  // A taken builder frame of a released session that has not presented its first beat is
  // dropped the same way, also when the release comes in the cycle of that beat
  assign feed_dead = feed_dead_reg || (srel_valid && srel_session == feed_bf_reg[BF_SESSION_LSB+:SID_W]);
  assign drop_now = bf_load_w && feed_first_reg &&
                    (feed_dead || (feed_pure_reg && last_hit));
  assign drop_last = feed_reg == FEED_DROP && bf_beat_valid && bf_beat_last;
  assign bf_keep_w = bf_load_w && !drop_now;

  // A builder frame that has started on the wire when its session is released ends with tuser
  // at its next beat, and the rest of its beats are taken without loading. Its end is reported
  // to the scheduler and the outcome FIFO only once the builder has let go of the frame, a cycle
  // after its last beat, because the scheduler pairs the builder's last beat with the next frame
  // end. The release's own RST and raw frames are left whole.
  assign cut_now = feed_reg == FEED_BF && !feed_first_reg && feed_dead && !feed_bf_reg[BF_RAW_BIT] &&
                   feed_bf_reg[BF_KIND_LSB+:TXK_W] != TXK_RST;
  assign cut_end = frame_end && !out_fp_reg && tuser_w;
  assign cut_hold = cut_end && cut_reg;
  assign end_report = (frame_end && !cut_hold) || (cut_held_reg && !cut_reg);

  assign {w_kind, w_raw, w_session, w_seq, w_len, w_rel, w_ack, w_tsval, w_fin, w_store, w_pay_off} =
      out_fp_reg ? {TXK_DATA, 1'b0, fp_wire_session, fp_wire_seq, fp_wire_len, fp_wire_len,
                    fp_wire_ack, fp_wire_tsval, 1'b0, 1'b1, fp_wire_pay_off} : wire_bf_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      out_fresh_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
      out_user_reg   <= 1'b0;
      out_fp_reg     <= 1'b0;
      feed_reg       <= FEED_NONE;
      feed_first_reg <= 1'b0;
      bf_held_reg    <= 1'b0;
      pass_hit_reg   <= 1'b0;
      pass_ack_hit_reg <= 1'b0;
      cut_reg        <= 1'b0;
      cut_held_reg   <= 1'b0;
      fix_start_reg  <= 1'b0;
      fix_on_reg     <= 1'b0;
      live_rd_reg    <= 1'b0;
      adj_valid_reg  <= 1'b0;
      wbeat_reg      <= 9'd0;
      word_reg       <= 256'd0;
      dirty_reg      <= 1'b0;
      flush_pipe_reg <= 2'd0;
      end_pipe_reg   <= 4'd0;
      hold_pipe_reg  <= 4'd0;
      end_held_reg   <= 1'b0;
      start_pend_reg <= 4'd0;
      bs_valid_reg   <= 1'b0;
      word_pend_reg  <= 1'b0;
      cwq_rd_reg     <= 2'd0;
      cwq_wr_reg     <= 2'd0;
      cwq_count_reg  <= 3'd0;
      txq_rd_reg     <= 2'd0;
      txq_wr_reg     <= 2'd0;
      txq_count_reg  <= 3'd0;
    end else begin
      out_valid_reg  <= out_valid_next;
      out_fresh_reg  <= out_fresh_next;
      out_last_reg   <= out_last_next;
      out_user_reg   <= out_user_next;
      out_fp_reg     <= out_fp_next;
      feed_reg       <= feed_next;
      feed_first_reg <= feed_first_next;
      bf_held_reg    <= bf_held_next;
      pass_hit_reg   <= pass_hit_next;
      cut_reg        <= cut_next;
      cut_held_reg   <= cut_hold || (cut_held_reg && cut_reg);
      fix_start_reg  <= (bf_keep_w && feed_first_reg) || lead_w;
      pass_ack_hit_reg <= pass_ack_hit_next;
      fix_on_reg     <= fix_on_next;
      live_rd_reg    <= take_bf;
      adj_valid_reg  <= (bf_yield || bf_resume || withdraw_now) && bf_projected;
      wbeat_reg      <= wbeat_next;
      word_reg       <= word_next;
      dirty_reg      <= dirty_next;
      flush_pipe_reg <= flush_pipe_next;
      end_pipe_reg   <= end_pipe_next;
      hold_pipe_reg  <= hold_pipe_next;
      end_held_reg   <= end_held_next;
      start_pend_reg <= start_pend_next;
      bs_valid_reg   <= bs_valid_next;
      word_pend_reg  <= word_pend_next;
      cwq_rd_reg     <= cwq_rd_next;
      cwq_wr_reg     <= cwq_wr_next;
      cwq_count_reg  <= cwq_count_next;
      txq_rd_reg     <= txq_rd_next;
      txq_wr_reg     <= txq_wr_next;
      txq_count_reg  <= txq_count_next;
    end
    out_data_reg    <= out_data_next;
    out_keep_reg    <= out_keep_next;
    feed_bf_reg     <= feed_bf_next;
    wire_bf_reg     <= wire_bf_next;
    pass_add_reg    <= pass_add_next;
    adj_sub_reg     <= bf_yield || withdraw_now;
    adj_session_reg <= feed_bf_reg[BF_SESSION_LSB+:SID_W];
    adj_len_reg     <= feed_bf_reg[BF_LEN_LSB+:LEN_W] + {{(LEN_W - 1) {1'b0}}, feed_bf_reg[BF_FIN_BIT]};
    bbeat_reg       <= bbeat_next;
    fix_seq_reg     <= fix_seq_next;
    fix_tsval_reg   <= fix_tsval_next;
    fix_ack_reg     <= fix_ack_next;
    fix_tsecr_reg   <= fix_tsecr_next;
    live_reg        <= live_next;
    live_byp_reg    <= take_bf && hs_wr_valid && hs_wr_session == bf_session;
    live_byp_data_reg <= hs_live;
    if (take_bf) begin
      feed_pure_reg  <= bf_pure;
      feed_tsecr_reg <= bf_tsecr;
    end
    if (rst) begin
      feed_dead_reg <= 1'b0;
    end else if (take_bf) begin
      feed_dead_reg <= 1'b0;
    end else if ((bf_held_reg || feed_reg == FEED_BF) && feed_dead) begin
      feed_dead_reg <= 1'b1;
    end
    if (fix_start_reg) begin
      fix_vlan_reg  <= w_pay_off == PAYLOAD_OFF_VLAN || w_pay_off == PAYLOAD_OFF_VLAN_TS;
      fix_ts_reg    <= w_pay_off == PAYLOAD_OFF_TS || w_pay_off == PAYLOAD_OFF_VLAN_TS;
      old_seq_reg   <= w_seq;
      old_tsval_reg <= w_tsval;
      old_ack_reg   <= w_ack;
      old_tsecr_reg <= feed_tsecr_reg;
    end
    delta_seq_reg   <= csum_diff32(old_seq_reg, fix_seq_reg);
    delta_ts_reg    <= csum_diff32(old_tsval_reg, fix_tsval_reg);
    delta_ack_reg   <= csum_diff32(old_ack_reg, fix_ack_reg);
    delta_tsecr_reg <= csum_diff32(old_tsecr_reg, fix_tsecr_reg);
    delta_sum_reg   <= {2'd0, delta_seq_reg} + {2'd0, delta_ts_reg} + {2'd0, delta_ack_reg} +
                       {2'd0, delta_tsecr_reg};
    delta_reg       <= csum_fold({2'd0, delta_sum_reg});
    bs_first_reg    <= bs_first_next;
    bs_swap_reg     <= bs_swap_next;
    bs_sum_reg      <= bs_sum_next;
    sum_off_reg     <= w_pay_off;
    sum_end_reg     <= {10'd0, w_pay_off} + {1'b0, w_len};
    acc_reg         <= acc_next;
    prev_reg        <= prev_next;
    fold_reg        <= fold_next;
    swap_reg        <= swap_next;
    commit_pipe_reg <= commit_pipe_next;
    end_sum_reg     <= end_sum_next;
    if (!end_held_reg) begin
      end_held_sum_reg <= end_sum_reg;
    end
    start_info_reg  <= start_info_next;
    word_data_reg   <= word_data_next;
    cwq_reg         <= cwq_next;
    txq_reg         <= txq_next;
  end

  // Output register and feed
  always @* begin
    out_data_next   = out_data_reg;
    out_keep_next   = out_keep_reg;
    out_valid_next  = out_valid_reg;
    out_last_next   = out_last_reg;
    out_user_next   = out_user_reg;
    out_fresh_next  = 1'b0;
    out_fp_next     = out_fp_reg;
    feed_next       = feed_reg;
    feed_first_next = feed_first_reg;
    feed_bf_next    = feed_bf_reg;
    wire_bf_next    = wire_bf_reg;
    bf_held_next    = bf_held_reg;

    // The outcome reports the refreshed fields
    if (fix_start_reg && fix_on_next) begin
      wire_bf_next[BF_SEQ_LSB+:SEQ_W]  = fix_seq_next;
      wire_bf_next[BF_ACK_LSB+:SEQ_W]  = fix_ack_next;
      wire_bf_next[BF_TSVAL_LSB+:TS_W] = fix_tsval_next;
    end

    if (fp_load_w || bf_keep_w) begin
      out_valid_next  = 1'b1;
      out_fresh_next  = 1'b1;
      out_fp_next     = fp_load_w;
      out_data_next   = fp_load_w ? fp_beat_data : bf_data_fixed;
      out_keep_next   = fp_load_w ? fp_beat_keep : bf_beat_keep;
      out_last_next   = fp_load_w ? fp_beat_last : bf_beat_last;
      out_user_next   = fp_load_w && fp_beat_user;
      feed_first_next = 1'b0;
      if (bf_keep_w && feed_first_reg) begin
        wire_bf_next = feed_bf_reg;
      end
      if ((fp_load_w && fp_beat_last) || (bf_keep_w && bf_beat_last)) begin
        feed_next = FEED_NONE;
      end
    end else if (lead_w) begin
      out_valid_next = 1'b1;
      out_fresh_next = 1'b1;
      out_fp_next    = 1'b0;
      out_data_next  = bf_lead_data;
      out_keep_next  = 8'hff;
      out_last_next  = 1'b0;
      out_user_next  = 1'b0;
      wire_bf_next   = bf_desc;
    end else if (transfer) begin
      out_valid_next = 1'b0;
    end else begin
      // A held beat keeps what the MAC saw in its first cycle
      out_last_next = tlast_w;
      out_user_next = tuser_w;
    end

    if (feed_reg == FEED_FP && (fp_cancel || (out_fresh_reg && out_fp_reg && fp_or_last))) begin
      feed_next = FEED_NONE;
    end

    if (drop_now) begin
      feed_next       = bf_beat_last ? FEED_NONE : FEED_DROP;
      feed_first_next = 1'b0;
    end

    // Truncation at a release
    cut_next = cut_reg;
    if (bf_load_w && cut_now) begin
      out_last_next = 1'b1;
      out_user_next = 1'b1;
      feed_next     = bf_beat_last ? FEED_NONE : FEED_DROP;
      cut_next      = !bf_beat_last;
    end

    if (drop_last) begin
      feed_next = FEED_NONE;
      cut_next  = 1'b0;
    end

    if (take_fp) begin
      feed_next       = FEED_FP;
      feed_first_next = 1'b1;
      if (bf_yield) begin
        bf_held_next = 1'b1;
      end
    end else if (bf_resume) begin
      feed_next       = FEED_BF;
      feed_first_next = 1'b1;
      bf_held_next    = 1'b0;
    end else if (withdraw_now) begin
      feed_next = FEED_NONE;
    end else if (take_bf) begin
      feed_next       = FEED_BF;
      feed_first_next = !lead_w;
      feed_bf_next    = bf_desc;
    end
    if (bf_withdraw) begin
      bf_held_next = 1'b0;
    end
  end

  // Header refresh
  // Every taken builder frame but a SYN or raw frame leaves with the rcv_nxt, TS.Recent and TSval
  // of the cycle before its first beat is presented. A frame that a fast-path frame of its
  // session passed also takes the sequence number behind that frame, unless it is a
  // retransmission. An RST that no fast-path frame passed keeps the numbers it was prepared
  // with, because its outcome tells the pipeline which segment it answered. The TCP checksum
  // is updated by RFC 1624.
  // The header layout follows from the payload offset (66 and 70 carry the timestamp option,
  // 58 and 70 a VLAN tag).
  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(LIVE_W)
  ) u_live_shadow (
      .clk  (clk),
      .wen  (hs_wr_valid),
      .waddr(hs_wr_session),
      .wdata(hs_live),
      .ren  (take_bf),
      .raddr(bf_session),
      .rdata(live_rdata)
  );

  // The memory misses a write in its read cycle, so that write is kept aside
  assign hs_live  = {hs_wr_data[HS_TSECR+:TS_W], hs_wr_data[HS_RCV_NXT+:SEQ_W]};
  assign live_hit = hs_wr_valid && hs_wr_session == feed_bf_reg[BF_SESSION_LSB+:SID_W];

  // A frame that led with its first beat starts its refresh in the cycle after its take, as
  // the row read returns, and takes the row as it stood in the take cycle
  assign live_now = live_rd_reg ? (live_byp_reg ? live_byp_data_reg : live_rdata) : live_reg;

  always @* begin
    live_next = live_now;
    if (live_hit) begin
      live_next = hs_live;
    end
  end

  assign pass_now = fp_end && fp_wire_session == feed_bf_reg[BF_SESSION_LSB+:SID_W] &&
                    (bf_held_reg || (feed_reg == FEED_BF && feed_first_reg));
  assign bf_seq_fix = w_kind != TXK_SYN && w_kind != TXK_RTX;

  always @* begin
    pass_hit_next  = pass_hit_reg || pass_now;
    pass_add_next  = pass_add_reg;
    pass_ack_hit_next = last_hit;
    fix_on_next    = fix_on_reg;
    fix_seq_next   = fix_seq_reg;
    fix_tsval_next = fix_tsval_reg;
    fix_ack_next   = fix_ack_reg;
    fix_tsecr_next = fix_tsecr_reg;
    bbeat_next     = bbeat_reg;

    if (pass_now && fp_end_commit) begin
      pass_add_next = pass_add_reg + {{(SEQ_W - LEN_W) {1'b0}}, fp_wire_len};
    end
    if (take_bf) begin
      pass_hit_next     = 1'b0;
      pass_add_next     = {SEQ_W{1'b0}};
      fix_on_next       = 1'b0;
      pass_ack_hit_next = 1'b0;
    end

    if (fix_start_reg) begin
      fix_on_next    = !w_raw && w_kind != TXK_SYN && (w_kind != TXK_RST || pass_hit_reg);
      fix_seq_next   = w_seq + (bf_seq_fix ? pass_add_reg : {SEQ_W{1'b0}});
      fix_ack_next   = live_now[0+:SEQ_W];
      fix_tsecr_next = feed_tsecr_reg;
      fix_tsval_next = w_tsval;
      if (w_pay_off == PAYLOAD_OFF_TS || w_pay_off == PAYLOAD_OFF_VLAN_TS) begin
        fix_tsecr_next = live_now[SEQ_W+:TS_W];
        fix_tsval_next = ts_now;
      end
    end

    if (take_bf || bf_resume) begin
      bbeat_next = {3'd0, lead_w};
    end else if (bf_load_w && bbeat_reg != 4'd15) begin
      bbeat_next = bbeat_reg + 4'd1;
    end

    // RFC 1624 update of the checksum, with the difference ready before its beat
    csum_old = fix_vlan_reg ? {bf_beat_data[CSUM_LANE_VLAN*8+:8], bf_beat_data[CSUM_LANE_VLAN*8+8+:8]} :
                              {bf_beat_data[CSUM_LANE*8+:8], bf_beat_data[CSUM_LANE*8+8+:8]};
    csum_sum = {1'b0, ~csum_old} + {1'b0, delta_reg};
    csum_new = ~(csum_sum[15:0] + {15'd0, csum_sum[16]});

    // Fields by their byte in the frame, big-endian, behind the tag if there is one
    bf_data_fixed = bf_beat_data;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      hdr_byte = {1'b0, bbeat_reg, 3'd0} + lane[7:0] - (fix_vlan_reg ? VLAN_TAG_BYTES[7:0] : 8'd0);
      if (fix_on_reg && hdr_byte >= TCP_SEQ_OFF && hdr_byte < TCP_SEQ_OFF + 4) begin
        bf_data_fixed[lane*8+:8] = fix_seq_reg[(TCP_SEQ_OFF+3-hdr_byte)*8+:8];
      end
      if (fix_on_reg && hdr_byte >= TCP_ACK_OFF && hdr_byte < TCP_ACK_OFF + 4) begin
        bf_data_fixed[lane*8+:8] = fix_ack_reg[(TCP_ACK_OFF+3-hdr_byte)*8+:8];
      end
      if (fix_on_reg && hdr_byte >= TCP_CSUM_OFF && hdr_byte < TCP_CSUM_OFF + 2) begin
        bf_data_fixed[lane*8+:8] = csum_new[(TCP_CSUM_OFF+1-hdr_byte)*8+:8];
      end
      if (fix_on_reg && fix_ts_reg && hdr_byte >= TCP_TSVAL_OFF && hdr_byte < TCP_TSVAL_OFF + 4) begin
        bf_data_fixed[lane*8+:8] = fix_tsval_reg[(TCP_TSVAL_OFF+3-hdr_byte)*8+:8];
      end
      if (fix_on_reg && fix_ts_reg && hdr_byte >= TCP_TSECR_OFF && hdr_byte < TCP_TSECR_OFF + 4) begin
        bf_data_fixed[lane*8+:8] = fix_tsecr_reg[(TCP_TSECR_OFF+3-hdr_byte)*8+:8];
      end
    end
  end

  // Payload of the beat that transfers
  // The payload bounds are taken from registers a cycle late, to keep the frame
  // choice off the path into the beat sum. They change only with a frame's first
  // beat, and that beat never carries payload of a summed frame (the payload
  // offset is at least 54), so its lanes are simply left out.
  always @* begin
    beat_sum  = {BEAT_SUM_W{1'b0}};
    lane_byte = 17'd0;
    lane_in   = 8'd0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      lane_byte = {5'd0, wbeat_reg, 3'd0} + lane[16:0];
      lane_in[lane] = wbeat_reg != 9'd0 && lane_byte >= {10'd0, sum_off_reg} &&
          lane_byte < sum_end_reg;
    end
    for (lane = 0; lane < 8; lane = lane + 2) begin
      pair_word = {
        lane_in[lane] ? out_data_reg[lane*8+:8] : 8'd0,
        lane_in[lane+1] ? out_data_reg[lane*8+8+:8] : 8'd0
      };
      beat_sum = beat_sum + {{(BEAT_SUM_W - 16) {1'b0}}, pair_word};
    end
  end

  // Payload chunks
  // The payload offset is fixed for a frame, so each 8-byte chunk is the upper
  // lanes of one beat and the lower lanes of the next, turned by the offset. A
  // frame's last beat also gives the chunk that starts in it.
  always @* begin
    chunk_base = {1'b0, wbeat_reg, 3'd0} - {6'd0, w_pay_off[6:3], 3'd0} - 13'd8;
    tail_base  = chunk_base + 13'd8;
    chunk_pair = {out_data_reg, prev_reg};
    chunk_data = chunk_pair[{1'b0, w_pay_off[2:0], 3'd0}+:64];
    tail_data  = out_data_reg >> {w_pay_off[2:0], 3'd0};
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (chunk_base[12] || {3'd0, chunk_base + lane[12:0]} >= w_len) begin
        chunk_data[lane*8+:8] = 8'd0;
      end
      if (tail_base[12] || {3'd0, tail_base + lane[12:0]} >= w_len) begin
        tail_data[lane*8+:8] = 8'd0;
      end
    end
    chunk_live = w_store && !w_raw && !chunk_base[12] && {3'd0, chunk_base} < w_len;
    tail_live  = w_store && !w_raw && tlast_w && !tail_base[12] && {3'd0, tail_base} < w_len;
    word_done  = chunk_live && chunk_base[4:3] == 2'd3;

    word_fill  = word_reg;
    if (chunk_live) begin
      word_fill[chunk_base[4:3]*64+:64] = chunk_data;
    end
    word_rest = word_done ? 256'd0 : word_fill;
    if (tail_live) begin
      word_rest[tail_base[4:3]*64+:64] = tail_data;
    end
    wrote_any  = chunk_live || tail_live;
    wrote_high = word_done && tail_live;
  end

  // Cell writer
  always @* begin
    wbeat_next       = wbeat_reg;
    word_next        = word_reg;
    prev_next        = prev_reg;
    dirty_next       = dirty_reg;
    acc_next         = acc_reg;
    swap_next        = swap_reg;
    flush_pipe_next  = {flush_pipe_reg[0], 1'b0};
    end_pipe_next    = {end_pipe_reg[2:0], 1'b0};
    commit_pipe_next = {commit_pipe_reg[2:0], 1'b0};
    hold_pipe_next   = {hold_pipe_reg[2:0], 1'b0};
    start_pend_next  = {start_pend_reg[2:0], 1'b0};
    start_info_next  = {start_info_reg[0+:3*(SID_W+SEQ_W+LEN_W)], {(SID_W + SEQ_W + LEN_W) {1'b0}}};
    bs_valid_next    = 1'b0;
    bs_first_next    = wbeat_reg == 9'd0;
    bs_swap_next     = w_pay_off[0];
    bs_sum_next      = beat_sum;
    word_pend_next   = 1'b0;
    word_data_next   = word_data_reg;
    fold_a           = {1'b0, acc_reg[15:0]} + {5'd0, acc_reg[ACC_W-1:16]};
    fold_next        = fold_a;
    end_sum_next     = fold_reg[15:0] + {15'd0, fold_reg[16]};
    if (swap_reg) begin
      end_sum_next = {end_sum_next[7:0], end_sum_next[15:8]};
    end

    // The beat sum is added a cycle after the beat transfers
    if (bs_valid_reg) begin
      acc_next = bs_first_reg ? {{(ACC_W - BEAT_SUM_W) {1'b0}}, bs_sum_reg} :
                 acc_reg + {{(ACC_W - BEAT_SUM_W) {1'b0}}, bs_sum_reg};
      if (bs_first_reg) begin
        swap_next = bs_swap_reg;
      end
    end

    // The previous frame's tail may still be waiting to leave
    dirty_base = wbeat_reg != 9'd0 && dirty_reg;

    if (transfer && w_store && !w_raw) begin
      wbeat_next    = wbeat_reg + 9'd1;
      bs_valid_next = 1'b1;
      prev_next     = out_data_reg;
      word_next     = word_rest;
      if (wbeat_reg == 9'd0) begin
        start_pend_next[0]                    = 1'b1;
        start_info_next[0+:SID_W+SEQ_W+LEN_W] = {w_session, w_seq, w_len};
        if (fix_start_reg && fix_on_next) begin
          start_info_next[LEN_W+:SEQ_W] = fix_seq_next;
        end
      end
      if (word_done) begin
        word_pend_next = 1'b1;
        word_data_next = word_fill;
        dirty_next     = wrote_high;
      end else begin
        dirty_next = dirty_base || wrote_any;
      end
      if (tlast_w) begin
        flush_pipe_next[0]  = word_done ? wrote_high : (dirty_base || wrote_any);
        end_pipe_next[0]    = 1'b1;
        commit_pipe_next[0] = !tuser_w;
        hold_pipe_next[0]   = cut_hold;
        wbeat_next          = 9'd0;
      end
    end else if (transfer && tlast_w) begin
      wbeat_next = 9'd0;
    end else if (transfer) begin
      wbeat_next = wbeat_reg + 9'd1;
    end

    // The tail word leaves two cycles after the last beat, then the word is cleared
    if (end_pipe_reg[1]) begin
      word_next  = 256'd0;
      dirty_next = 1'b0;
    end
  end

  // Cell-write events in frame order
  always @* begin
    cw_push_a = 1'b0;
    cw_entry_a = {CW_WORD, word_data_reg};
    held_push = 1'b0;
    cw_push_b = start_pend_reg[3];
    cw_entry_b = {
      CW_START,
      {(256 - SID_W - SEQ_W - LEN_W) {1'b0}},
      start_info_reg[3*(SID_W+SEQ_W+LEN_W)+:SID_W+SEQ_W+LEN_W]
    };
    if (word_pend_reg) begin
      cw_push_a = 1'b1;
    end else if (flush_pipe_reg[1]) begin
      cw_push_a  = 1'b1;
      cw_entry_a = {CW_WORD, word_reg};
    end else if (end_pipe_reg[3] && !(hold_pipe_reg[3] && cut_reg)) begin
      cw_push_a  = 1'b1;
      cw_entry_a = {CW_END, 239'd0, commit_pipe_reg[3], end_sum_reg};
    end else if (end_held_reg && !cut_reg) begin
      cw_push_a  = 1'b1;
      cw_entry_a = {CW_END, 239'd0, 1'b0, end_held_sum_reg};
      held_push  = 1'b1;
    end

    // A cut frame hands its cells back only once the builder has let go of it, because the
    // session's next OPEN waits for those cells and must stay behind the release's RST
    end_held_next = end_held_reg;
    if (end_pipe_reg[3] && hold_pipe_reg[3] && cut_reg) begin
      end_held_next = 1'b1;
    end else if (held_push) begin
      end_held_next = 1'b0;
    end

    cwq_next = cwq_reg;
    cwq_wr_next = cwq_wr_reg;
    // A start waits four cycles so that the previous frame's end is always ahead of it, and
    // it goes ahead of an event of its own frame in the same cycle
    if (cw_push_b) begin
      cwq_next[cwq_wr_next*CWQ_W+:CWQ_W] = cw_entry_b;
      cwq_wr_next = cwq_wr_next + 2'd1;
    end
    if (cw_push_a) begin
      cwq_next[cwq_wr_next*CWQ_W+:CWQ_W] = cw_entry_a;
      cwq_wr_next = cwq_wr_next + 2'd1;
    end
    cwq_rd_next = cwq_rd_reg + {1'b0, cwq_count_reg != 3'd0};
    cwq_count_next = cwq_count_reg + {2'd0, cw_push_a} + {2'd0, cw_push_b} -
                     {2'd0, cwq_count_reg != 3'd0};
  end

  assign cw_head = cwq_reg[cwq_rd_reg*CWQ_W+:CWQ_W];

  // Outcome of each frame
  always @* begin
    txe                  = {TXE_W{1'b0}};
    adv_valid            = 1'b0;
    adv_len              = w_len;
    push                 = end_report && !w_raw;
    txe[TXE_KIND+:TXK_W] = (tuser_w || cut_held_reg) ? TXK_DATA_ABORT : out_fp_reg ? TXK_DATA : w_kind;
    txe[TXE_SEQ+:SEQ_W]  = w_seq;
    txe[TXE_LEN+:LEN_W]  = w_len;
    txe[TXE_REL+:LEN_W]  = w_rel;
    txe[TXE_ACK+:SEQ_W]  = w_ack;
    txe[TXE_TSVAL+:TS_W] = w_tsval;
    txe[TXE_FIN]         = w_fin;
    if (frame_end && !tuser_w && !w_raw) begin
      if (out_fp_reg || w_kind == TXK_DATA || w_kind == TXK_FIN) begin
        adv_valid = 1'b1;
        adv_len   = w_len + {{(LEN_W - 1) {1'b0}}, w_fin};
      end else if (w_kind == TXK_SYN) begin
        adv_valid = 1'b1;
        adv_len   = {{(LEN_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @* begin
    txq_next       = txq_reg;
    txq_rd_next    = txq_rd_reg;
    txq_wr_next    = txq_wr_reg;
    txq_count_next = txq_count_reg;
    if (push) begin
      txq_next[txq_wr_reg*TXQ_W+:TXQ_W] = {w_session, txe};
      txq_wr_next = txq_wr_reg + 2'd1;
    end
    if (txo_valid && txo_ready) begin
      txq_rd_next = txq_rd_reg + 2'd1;
    end
    txq_count_next = txq_count_reg + {2'd0, push} - {2'd0, txo_valid && txo_ready};
  end

  assign m_axis_tx_tdata = out_data_reg;
  assign m_axis_tx_tkeep = out_keep_reg;
  assign m_axis_tx_tvalid = out_valid_reg;
  assign m_axis_tx_tlast = tlast_w;
  assign m_axis_tx_tuser = tuser_w;

  assign fp_take = take_fp;
  assign fp_load = fp_load_w;
  assign fp_room = feed_reg == FEED_FP && load_ok;
  assign bf_take = take_bf;
  assign bf_lead = lead_w;
  assign bf_beat_ready = (feed_reg == FEED_BF && load_ok) || feed_reg == FEED_DROP;
  assign bf_drop = (drop_now || (feed_reg == FEED_DROP && !cut_reg)) && bf_beat_valid && bf_beat_last;
  assign out_fresh = out_fresh_reg;
  assign out_fp = out_fp_reg;
  assign out_last = out_last_reg;
  assign fp_end = frame_end && out_fp_reg;
  assign fp_end_commit = !tuser_w;

  assign cw_start_valid = cwq_count_reg != 3'd0 && cw_head[257:256] == CW_START;
  assign {cw_start_session, cw_start_seq, cw_start_len} = cw_head[SID_W+SEQ_W+LEN_W-1:0];
  assign cw_word_valid = cwq_count_reg != 3'd0 && cw_head[257:256] == CW_WORD;
  assign cw_word_data = cw_head[255:0];
  assign cw_end_valid = cwq_count_reg != 3'd0 && cw_head[257:256] == CW_END;
  assign cw_end_commit = cw_head[16];
  assign cw_end_sum = cw_head[15:0];

  assign txo_valid = txq_count_reg != 3'd0;
  assign {txo_session, txo_data} = txq_reg[txq_rd_reg*TXQ_W+:TXQ_W];

  assign nsq_adv_valid = adv_valid;
  assign nsq_adv_session = w_session;
  assign nsq_adv_len = adv_len;
  assign tx_frame = end_report;

  assign nsq_adv_fp = out_fp_reg;
  assign proj_adj_valid = adj_valid_reg;
  assign proj_adj_sub = adj_sub_reg;
  assign proj_adj_session = adj_session_reg;
  assign proj_adj_len = adj_len_reg;

endmodule
