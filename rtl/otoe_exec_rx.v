// Receive TCP slice of the execute stages
// E1 classifies a segment of a synchronized session against rcv_nxt, the receive
// window, PAWS and the ACK field, and publishes the flags that the congestion and
// timer slices need in the same cycle. E2 applies the result to the record: snd_una,
// the send window, rcv_nxt, TS.Recent, the delayed-ACK count, RST, FIN and the
// closing states, and it forms the receive verdict.
module otoe_exec_rx (
    clk,
    rst,
    e1_valid,
    e1_event,
    e1_rec,
    cfg_rcv_wnd,
    cfg_tw_ticks,
    cfg_fw2_ticks,
    fin_hold,
    e1_sync,
    e1_adv,
    e1_dup,
    e1_all_acked,
    e1_accept,
    e1_ts_sample,
    e1_close,
    e2_rec,
    e2_now,
    e2_rec_out,
    e2_sync,
    e2_deliver,
    e2_trim,
    e2_len,
    e2_release,
    e2_hev_type,
    e2_fin,
    e2_dack_arm
);

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  input wire clk;
  input wire rst;
  input wire e1_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [EV_W-1:0] e1_event;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e1_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] cfg_rcv_wnd;
  input wire [31:0] cfg_tw_ticks;
  input wire [29:0] cfg_fw2_ticks;
  input wire fin_hold;
  output wire e1_sync;
  output wire e1_adv;
  output wire e1_dup;
  output wire e1_all_acked;
  output wire e1_accept;
  output wire e1_ts_sample;
  output wire e1_close;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e2_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TS_W-1:0] e2_now;
  output reg [REC_W-1:0] e2_rec_out;
  output wire e2_sync;
  output wire e2_deliver;
  output wire [LEN_W-1:0] e2_trim;
  output wire [LEN_W-1:0] e2_len;
  output wire e2_release;
  output wire [HEV_W-1:0] e2_hev_type;
  output wire e2_fin;
  output wire e2_dack_arm;

  localparam WIN_FIELD_MAX = 32'd65535;
  localparam [TS_W-1:0] IDLE_TICKS = 32'h4000_0000;

  // Segment fields
  wire [RXE_W-1:0] body = e1_event[EV_BODY+:RXE_W];
  wire [SEQ_W-1:0] seg_seq = body[RXE_SEQ+:SEQ_W];
  wire [SEQ_W-1:0] seg_ack = body[RXE_ACK+:SEQ_W];
  wire [15:0] seg_wnd = body[RXE_WND+:16];
  wire [7:0] seg_flags = body[RXE_FLAGS+:8];
  wire [LEN_W-1:0] seg_plen = body[RXE_PLEN+:LEN_W];
  wire seg_pay_ok = body[RXE_PAY_OK];
  wire seg_ts_v = body[RXE_TS_V];
  wire [TS_W-1:0] seg_tsval = body[RXE_TSVAL+:TS_W];
  wire seg_fin = seg_flags[TCPF_FIN];
  wire seg_syn = seg_flags[TCPF_SYN];
  wire seg_rst = seg_flags[TCPF_RST];
  wire seg_ackf = seg_flags[TCPF_ACK];

  // Record fields
  wire [ST_W-1:0] state = e1_rec[REC_STATE+:ST_W];
  wire ts_ok = e1_rec[REC_TS_OK];
  wire [SEQ_W-1:0] snd_una = e1_rec[REC_SND_UNA+:SEQ_W];
  wire [SEQ_W-1:0] snd_nxt = e1_rec[REC_SND_NXT+:SEQ_W];
  wire [SEQ_W-1:0] snd_wnd = e1_rec[REC_SND_WND+:SEQ_W];
  wire [SEQ_W-1:0] snd_wl1 = e1_rec[REC_SND_WL1+:SEQ_W];
  wire [SEQ_W-1:0] snd_wl2 = e1_rec[REC_SND_WL2+:SEQ_W];
  wire [3:0] snd_scale = e1_rec[REC_SND_SCALE+:4];
  wire [3:0] rcv_scale = e1_rec[REC_RCV_SCALE+:4];
  wire [SEQ_W-1:0] rcv_nxt = e1_rec[REC_RCV_NXT+:SEQ_W];
  wire [SEQ_W-1:0] last_ack_sent = e1_rec[REC_LAST_ACK_SENT+:SEQ_W];
  wire [TS_W-1:0] ts_recent = e1_rec[REC_TS_RECENT+:TS_W];
  wire [1:0] dack_segs = e1_rec[REC_DACK_SEGS+:2];
  wire ack_now = e1_rec[REC_ACK_NOW];

  wire is_rx = e1_valid && (e1_event[EV_SRC+:EVS_W] == EVS_RX);
  wire synced = (state >= ST_ESTABLISHED) && (state <= ST_LAST_ACK);
  wire takes_data = (state == ST_ESTABLISHED) || (state == ST_FIN_WAIT_1) || (state == ST_FIN_WAIT_2);
  wire fin_out = (state == ST_FIN_WAIT_1) || (state == ST_CLOSING) || (state == ST_LAST_ACK);
  wire fin_sent = e1_rec[REC_CTL_AGAIN];

  // Receive window as advertised, one entry per scale. The table is reloaded every
  // cycle from the register so that the window shifts stay out of the E1 compares.
  reg [16*32-1:0] wnd_tab_reg;
  reg [16*32-1:0] wnd_tab_next;
  reg [31:0] wnd_shift;
  integer scale;

  always @* begin
    for (scale = 0; scale < 16; scale = scale + 1) begin
      wnd_shift = cfg_rcv_wnd >> scale;
      if (wnd_shift > WIN_FIELD_MAX) begin
        wnd_shift = WIN_FIELD_MAX;
      end
      wnd_tab_next[scale*32+:32] = wnd_shift << scale;
    end
  end

  always @(posedge clk) begin
    wnd_tab_reg <= wnd_tab_next;
  end

  wire [31:0] rcv_wnd = wnd_tab_reg[rcv_scale*32+:32];
  wire wnd_zero = (rcv_wnd == 32'd0);

  // Sequence acceptability
  wire [16:0] seg_len = {1'b0, seg_plen} + {16'd0, seg_syn} + {16'd0, seg_fin};
  wire [SEQ_W-1:0] off = seg_seq - rcv_nxt;
  wire [SEQ_W-1:0] end_off = seg_seq + {15'd0, seg_len} - 32'd1 - rcv_nxt;
  wire start_in = off < rcv_wnd;
  wire end_in = end_off < rcv_wnd;
  wire off_zero = (off == 32'd0);
  wire              seq_ok = (seg_len == 17'd0) ? (wnd_zero ? off_zero : start_in) :
                             (!wnd_zero && (start_in || end_in));

  // PAWS and missing timestamps
  wire [TS_W-1:0] ts_diff = seg_tsval - ts_recent;
  wire paws_fail = ts_ok && seg_ts_v && ts_diff[TS_W-1];
  wire ts_missing = ts_ok && !seg_ts_v;

  // ACK field
  wire [SEQ_W-1:0] acked = seg_ack - snd_una;
  wire [SEQ_W-1:0] flight = snd_nxt - snd_una;
  wire [SEQ_W-1:0] ack_ahead = seg_ack - snd_nxt;
  wire ack_too_new = !ack_ahead[SEQ_W-1] && (ack_ahead != 32'd0);
  wire ack_adv = (acked != 32'd0) && (acked <= flight);
  wire ack_same = (acked == 32'd0);
  wire [SEQ_W-1:0] wl1_diff = seg_seq - snd_wl1;
  wire [SEQ_W-1:0] wl2_diff = seg_ack - snd_wl2;
  wire              wl_ok = (!wl1_diff[SEQ_W-1] && (wl1_diff != 32'd0)) ||
                            ((wl1_diff == 32'd0) && !wl2_diff[SEQ_W-1]);
  wire [SEQ_W-1:0] seg_wnd_scaled = {16'd0, seg_wnd} << snd_scale;

  // Processing order of RFC 9293 with the RST and SYN rules of RFC 5961
  wire rst_exact = seg_rst && off_zero;
  wire rst_chal = seg_rst && !off_zero && start_in;
  wire pass_seq = !seg_rst && !ts_missing && seq_ok && !paws_fail;
  wire pass_syn = pass_seq && !seg_syn;
  wire ack_proc = pass_syn && seg_ackf && !ack_too_new;
  wire              dup = ack_proc && ack_same && (seg_plen == 16'd0) && !seg_fin &&
                          (seg_wnd_scaled == snd_wnd) && (flight != 32'd0);

  // Data and FIN
  wire [LEN_W-1:0] back = rcv_nxt[LEN_W-1:0] - seg_seq[LEN_W-1:0];
  wire off_neg = off[SEQ_W-1];
  wire [LEN_W-1:0] trim = off_neg ? back : {LEN_W{1'b0}};
  wire [LEN_W-1:0] rest = seg_plen - trim;
  wire in_order = off_zero || off_neg;
  wire data_ok = ack_proc && in_order && seg_pay_ok && takes_data;
  wire out_of_order = ack_proc && !in_order && ((seg_plen != 16'd0) || seg_fin);
  wire fin_cand = ack_proc && seg_fin && in_order && takes_data;
  wire late_data = ack_proc && in_order && !takes_data && (seg_plen != 16'd0);

  // Our FIN acknowledged, and a repeat of the peer's FIN in TIME_WAIT
  wire fin_acked = ack_proc && fin_out && fin_sent && (seg_ack == snd_nxt);
  wire [SEQ_W-1:0] fin_seq = seg_seq + {16'd0, seg_plen};
  wire fin_again = e1_valid && seg_fin && !seg_rst && (state == ST_TIME_WAIT) &&
      (fin_seq + 32'd1 == rcv_nxt);
  wire [SEQ_W-1:0] las_diff = seg_seq - last_ack_sent;
  wire ts_update = pass_syn && ts_ok && seg_ts_v && ((las_diff == 32'd0) || las_diff[SEQ_W-1]);
  wire              ack_want_e1 = (rst_chal || (!seg_rst && !ts_missing && (!seq_ok || paws_fail)) ||
                                (pass_seq && seg_syn) || (pass_syn && seg_ackf && ack_too_new) ||
                                out_of_order || late_data);
  wire discarded = !rst_exact && !ack_proc;

  assign e1_sync = is_rx && synced;
  assign e1_adv = e1_sync && ack_proc && ack_adv;
  assign e1_dup = e1_sync && dup;
  assign e1_all_acked = (seg_ack == snd_nxt);
  assign e1_accept = e1_sync && pass_seq;
  assign e1_ts_sample = e1_adv && ts_ok && seg_ts_v;
  assign e1_close = e1_sync && rst_exact;

  // E1 to E2
  reg sync_reg;
  reg sync_next;
  reg close_reg;
  reg close_next;
  reg adv_reg;
  reg adv_next;
  reg dup_reg;
  reg dup_next;
  reg wnd_upd_reg;
  reg wnd_upd_next;
  reg ts_upd_reg;
  reg ts_upd_next;
  reg ack_want_reg;
  reg ack_want_next;
  reg fin_reg;
  reg fin_next;
  reg discarded_reg;
  reg discarded_next;
  reg data_ok_reg;
  reg data_ok_next;
  reg ack_proc_reg;
  reg ack_proc_next;
  reg pay_ok_reg;
  reg pay_ok_next;
  reg plen_nz_reg;
  reg plen_nz_next;
  reg ack_now_reg;
  reg ack_now_next;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] seq_next;
  reg [SEQ_W-1:0] ack_reg;
  reg [SEQ_W-1:0] ack_next;
  reg [SEQ_W-1:0] wnd_reg;
  reg [SEQ_W-1:0] wnd_next;
  reg [TS_W-1:0] tsval_reg;
  reg [TS_W-1:0] tsval_next;
  reg [LEN_W-1:0] trim_reg;
  reg [LEN_W-1:0] trim_next;
  reg [LEN_W-1:0] rest_reg;
  reg [LEN_W-1:0] rest_next;
  reg [31:0] rcv_wnd_reg;
  reg [31:0] rcv_wnd_next;
  reg [1:0] dack_reg;
  reg [1:0] dack_next;
  reg fin_acked_reg;
  reg fin_acked_next;
  reg fin_again_reg;
  reg fin_again_next;
  reg accept_reg;
  reg accept_next;
  reg fin_rcvd_reg;
  reg fin_rcvd_next;
  reg [ST_W-1:0] state_reg;
  reg [ST_W-1:0] state_next;

  always @* begin
    sync_next = e1_sync;
    close_next = e1_close;
    adv_next = e1_adv;
    dup_next = e1_dup;
    wnd_upd_next = e1_sync && ack_proc && (ack_adv || ack_same) && wl_ok;
    ts_upd_next = e1_sync && ts_update;
    ack_want_next = e1_sync && ack_want_e1;
    // While rx deliver holds its limit of late FINs, a peer FIN is not taken and the
    // peer sends it again. The rest of the segment is taken as usual.
    fin_next = e1_sync && fin_cand && !fin_hold;
    discarded_next = e1_sync && discarded;
    data_ok_next = e1_sync && data_ok;
    ack_proc_next = ack_proc;
    pay_ok_next = seg_pay_ok;
    plen_nz_next = (seg_plen != 16'd0);
    ack_now_next = ack_now;
    seq_next = seg_seq;
    ack_next = seg_ack;
    wnd_next = seg_wnd_scaled;
    tsval_next = seg_tsval;
    trim_next = trim;
    rest_next = rest;
    rcv_wnd_next = rcv_wnd;
    dack_next = dack_segs;
    fin_acked_next = e1_sync && fin_acked;
    fin_again_next = e1_sync && fin_again;
    accept_next = e1_sync && pass_seq;
    fin_rcvd_next = e1_rec[REC_FIN_RCVD];
    state_next = state;
  end

  always @(posedge clk) begin
    if (rst) begin
      sync_reg <= 1'b0;
      close_reg <= 1'b0;
      adv_reg <= 1'b0;
      dup_reg <= 1'b0;
      wnd_upd_reg <= 1'b0;
      ts_upd_reg <= 1'b0;
      ack_want_reg <= 1'b0;
      fin_reg <= 1'b0;
      discarded_reg <= 1'b0;
      data_ok_reg <= 1'b0;
      fin_acked_reg <= 1'b0;
      fin_again_reg <= 1'b0;
      accept_reg <= 1'b0;
    end else begin
      sync_reg <= sync_next;
      close_reg <= close_next;
      adv_reg <= adv_next;
      dup_reg <= dup_next;
      wnd_upd_reg <= wnd_upd_next;
      ts_upd_reg <= ts_upd_next;
      ack_want_reg <= ack_want_next;
      fin_reg <= fin_next;
      discarded_reg <= discarded_next;
      data_ok_reg <= data_ok_next;
      fin_acked_reg <= fin_acked_next;
      fin_again_reg <= fin_again_next;
      accept_reg <= accept_next;
    end
    fin_rcvd_reg <= fin_rcvd_next;
    state_reg <= state_next;
    seq_reg <= seq_next;
    ack_reg <= ack_next;
    wnd_reg <= wnd_next;
    tsval_reg <= tsval_next;
    trim_reg <= trim_next;
    rest_reg <= rest_next;
    rcv_wnd_reg <= rcv_wnd_next;
    dack_reg <= dack_next;
    ack_proc_reg <= ack_proc_next;
    pay_ok_reg <= pay_ok_next;
    plen_nz_reg <= plen_nz_next;
    ack_now_reg <= ack_now_next;
  end

  // E2: bytes taken, FIN, delayed ACK
  wire rest_fits = ({16'd0, rest_reg} <= rcv_wnd_reg);
  wire [LEN_W-1:0] take = rest_fits ? rest_reg : rcv_wnd_reg[LEN_W-1:0];
  wire [LEN_W-1:0] len2 = data_ok_reg ? take : {LEN_W{1'b0}};
  wire delivered = (len2 != 16'd0);
  wire fin_ok = fin_reg && ((rest_reg == 16'd0) || (pay_ok_reg && rest_fits));
  wire [1:0] dack_inc = (dack_reg == 2'd3) ? dack_reg : dack_reg + 2'd1;
  wire dack_full = delivered && (dack_inc >= 2'd2);
  wire ack_want = ack_want_reg || fin_ok || dack_full;
  wire dropped = discarded_reg || (sync_reg && ack_proc_reg && plen_nz_reg && !delivered);
  wire moved = delivered || fin_ok;
  wire [ACK_MORE_W-1:0] more_in = e2_rec[REC_ACK_MORE+:ACK_MORE_W];
  wire more_full = &more_in;

  // Closing states after this segment
  wire peer_fin = fin_ok && !fin_rcvd_reg;
  reg [ST_W-1:0] state_new;
  always @* begin
    state_new = state_reg;
    case (state_reg)
      ST_ESTABLISHED: if (fin_ok) state_new = ST_CLOSE_WAIT;
      ST_FIN_WAIT_1: begin
        if (fin_ok && fin_acked_reg) begin
          state_new = ST_TIME_WAIT;
        end else if (fin_ok) begin
          state_new = ST_CLOSING;
        end else if (fin_acked_reg) begin
          state_new = ST_FIN_WAIT_2;
        end
      end
      ST_FIN_WAIT_2: if (fin_ok) state_new = ST_TIME_WAIT;
      ST_CLOSING: if (fin_acked_reg) state_new = ST_TIME_WAIT;
      ST_LAST_ACK: if (fin_acked_reg) state_new = ST_CLOSED;
      default: ;
    endcase
  end
  wire to_time_wait = (state_new == ST_TIME_WAIT) && (state_reg != ST_TIME_WAIT);
  wire to_fin_wait_2 = (state_new == ST_FIN_WAIT_2) && (state_reg != ST_FIN_WAIT_2);
  wire last_acked = (state_reg == ST_LAST_ACK) && fin_acked_reg && !close_reg;

  // E2 record update
  always @* begin
    e2_rec_out = e2_rec;
    e2_rec_out[REC_CNT_RX_SEG+:32] = e2_rec[REC_CNT_RX_SEG+:32] + 32'd1;
    if (dropped) begin
      e2_rec_out[REC_CNT_DROP+:32] = e2_rec[REC_CNT_DROP+:32] + 32'd1;
    end
    if (dup_reg) begin
      e2_rec_out[REC_CNT_DUPACK+:32] = e2_rec[REC_CNT_DUPACK+:32] + 32'd1;
    end
    if (adv_reg) begin
      e2_rec_out[REC_SND_UNA+:SEQ_W] = ack_reg;
    end
    if (wnd_upd_reg) begin
      e2_rec_out[REC_SND_WND+:SEQ_W] = wnd_reg;
      e2_rec_out[REC_SND_WL1+:SEQ_W] = seq_reg;
      e2_rec_out[REC_SND_WL2+:SEQ_W] = ack_reg;
    end
    if (ts_upd_reg) begin
      e2_rec_out[REC_TS_RECENT+:TS_W] = tsval_reg;
    end
    e2_rec_out[REC_RCV_NXT+:SEQ_W] = e2_rec[REC_RCV_NXT+:SEQ_W] + {16'd0, len2} + {31'd0, fin_ok};
    e2_rec_out[REC_DACK_SEGS+:2]   = delivered ? dack_inc : dack_reg;
    // Each segment that asks for an ACK is owed a frame of its own. A segment that moves
    // rcv_nxt folds the ACKs owed at the old rcv_nxt into one, which the ACK of the new
    // rcv_nxt answers.
    if (moved) begin
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
    end else if (ack_want && e2_rec[REC_ACK_NOW] && !more_full) begin
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = more_in + 1'b1;
    end
    if (ack_want) begin
      e2_rec_out[REC_ACK_NOW] = 1'b1;
    end
    if (accept_reg) begin
      e2_rec_out[REC_KEEP_SENT+:4] = 4'd0;
    end
    if (fin_ok) begin
      e2_rec_out[REC_FIN_RCVD] = 1'b1;
    end
    e2_rec_out[REC_STATE+:ST_W] = state_new;

    // Lifecycle timer: TIME_WAIT, restarted by a repeated FIN, the FIN_WAIT_2 timeout or
    // the idle ACK in FIN_WAIT_2
    if (fin_acked_reg) begin
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
    end
    if (to_fin_wait_2 && (cfg_fw2_ticks != 30'd0)) begin
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b1;
      e2_rec_out[REC_TMW+TMW_TW+:TS_W] = e2_now + {2'd0, cfg_fw2_ticks};
    end else if (to_fin_wait_2 && e2_rec[REC_TS_OK]) begin
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b1;
      e2_rec_out[REC_TMW+TMW_TW+:TS_W] = e2_rec[REC_LAST_SEND+:TS_W] + IDLE_TICKS;
    end
    if (to_time_wait || fin_again_reg) begin
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b1;
      e2_rec_out[REC_TMW+TMW_TW+:TS_W] = e2_now + cfg_tw_ticks;
    end
    if (last_acked) begin
      e2_rec_out[REC_ACK_NOW] = 1'b0;
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      e2_rec_out[REC_CTL+:CTL_W] = {CTL_W{1'b0}};
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
    end
    if (close_reg) begin
      e2_rec_out[REC_STATE+:ST_W] = ST_CLOSED;
      e2_rec_out[REC_ACK_NOW] = 1'b0;
      e2_rec_out[REC_ACK_MORE+:ACK_MORE_W] = {ACK_MORE_W{1'b0}};
      e2_rec_out[REC_CTL+:CTL_W] = {CTL_W{1'b0}};
      e2_rec_out[REC_TMW+TMW_ARM+TMK_TW] = 1'b0;
    end
  end

  assign e2_sync = sync_reg;
  assign e2_deliver = sync_reg && delivered;
  assign e2_trim = delivered ? trim_reg : {LEN_W{1'b0}};
  assign e2_len = len2;
  assign e2_release = sync_reg && (close_reg || last_acked);
  assign e2_hev_type = !sync_reg ? HEV_NONE : close_reg ? HEV_RESET : last_acked ? HEV_CLOSED :
      HEV_NONE;
  // The peer-closed record is written by rx deliver after the segment's data
  assign e2_fin = sync_reg && peer_fin;
  assign e2_dack_arm = sync_reg && delivered && !ack_want && !ack_now_reg;

endmodule
