// SACK scoreboard and loss recovery slice of the execute stages
// E1 checks the incoming SACK blocks, turns them and the stored ranges into offsets
// from snd_una, compares the pairs of edges and finds the edges of the union. E2
// ranks them, keeps the lowest four ranges and already decides which holes are
// lost. E3 forms pipe and cwnd less pipe and requests up to two holes from NextSeg as
// sequence ranges, for SACK recovery and after an RTO. pipe, HighRxt after a
// request and the room left for new data are finished in the output cycle.
module otoe_exec_sack #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    e1_valid,
    e1_session,
    e1_event,
    e1_rec,
    e1_adv,
    e1_accept,
    e1_open,
    e1_est,
    e1_rto_fire,
    e1_rto_giveup,
    e1_fr_enter,
    e1_partial,
    e1_hold,
    e2_rtq_valid,
    e2_rtq_seq,
    e2_rtq_end,
    e3_wr,
    e3_hold,
    e3_rec,
    e3_flight,
    e3_rec_ahead,
    e3_rec_out,
    e3_pipe_on,
    e3_rtq_valid,
    e3_rtq_session,
    e3_rtq_seq,
    e3_rtq_end,
    e3_count,
    o_pipe,
    o_high_rxt_set,
    o_high_rxt,
    o_cwnd_room
);

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);

  // Offsets from snd_una. A session's flight never exceeds the retransmission
  // buffer (2^17 bytes at full size), so 18 bits hold every edge.
  localparam OFF_W = 18;
  localparam EDGES = 8;
  localparam RANGES = 4;

  input wire clk;
  input wire rst;
  input wire e1_valid;
  input wire [SID_W-1:0] e1_session;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [EV_W-1:0] e1_event;
  input wire [REC_W-1:0] e1_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire e1_adv;
  input wire e1_accept;
  input wire e1_open;
  input wire e1_est;
  input wire e1_rto_fire;
  input wire e1_rto_giveup;
  input wire e1_fr_enter;
  input wire e1_partial;
  input wire e1_hold;
  output wire e2_rtq_valid;
  output wire [SEQ_W-1:0] e2_rtq_seq;
  output wire [SEQ_W-1:0] e2_rtq_end;
  input wire e3_wr;
  input wire e3_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REC_W-1:0] e3_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SEQ_W-1:0] e3_flight;
  input wire e3_rec_ahead;
  output reg [REC_W-1:0] e3_rec_out;
  output wire e3_pipe_on;
  output wire [LR_HOLES-1:0] e3_rtq_valid;
  output wire [SID_W-1:0] e3_rtq_session;
  output wire [LR_HOLES*SEQ_W-1:0] e3_rtq_seq;
  output wire [LR_HOLES*SEQ_W-1:0] e3_rtq_end;
  output wire [CNT_LR_W-1:0] e3_count;
  output wire [SEQ_W-1:0] o_pipe;
  output wire o_high_rxt_set;
  output wire [SEQ_W-1:0] o_high_rxt;
  output wire [SEQ_W+1:0] o_cwnd_room;

  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  wire [EV_BODY_W-1:0] body = e1_event[EV_BODY+:EV_BODY_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVS_W-1:0] src = e1_event[EV_SRC+:EVS_W];
  wire [SEQ_W-1:0] snd_una = e1_rec[REC_SND_UNA+:SEQ_W];
  wire [SEQ_W-1:0] snd_nxt = e1_rec[REC_SND_NXT+:SEQ_W];
  wire [SEQ_W-1:0] high_rxt = e1_rec[REC_HIGH_RXT+:SEQ_W];
  wire [2:0] sack_n = e1_rec[REC_SACK_N+:3];
  wire sack_on = e1_rec[REC_SACK_OK];
  wire [SEQ_W-1:0] seg_ack = body[RXE_ACK+:SEQ_W];
  wire [7:0] seg_flags = body[RXE_FLAGS+:8];
  wire [2:0] blk_n = body[RXE_SACK_N+:3];
  wire [SEQ_W-1:0] flight = snd_nxt - snd_una;
  wire [ST_W-1:0] state = e1_rec[REC_STATE+:ST_W];
  wire synced = (state >= ST_ESTABLISHED) && (state <= ST_LAST_ACK);
  wire rto_loss = e1_rto_fire && synced && (flight != 32'd0) && !e1_rto_giveup;
  wire [SEQ_W-1:0] acked = seg_ack - snd_una;

  // ACKs that update the scoreboard
  wire ack_ok = !acked[SEQ_W-1] || (acked == 32'd0);
  wire ack_in = (acked <= flight) && ack_ok;
  wire sb_ack = e1_valid && (src == EVS_RX) && e1_accept && seg_flags[TCPF_ACK] &&
      !seg_flags[TCPF_SYN] && ack_in;
  wire flight_fits = (flight[SEQ_W-1:OFF_W-1] == {(SEQ_W - OFF_W + 1) {1'b0}});
  wire blk_take = sb_ack && sack_on && flight_fits;

  // Transmit outcome of a retransmission, only counted
  wire is_rtx = e1_valid && (src == EVS_TX) && (body[TXE_KIND+:TXK_W] == TXK_RTX);

  // HighRxt as an offset, clamped to the flight
  wire [SEQ_W-1:0] hr_rec32 = high_rxt - snd_una;
  wire [OFF_W-1:0] hr_off = (hr_rec32[SEQ_W-1] || !flight_fits) ? {OFF_W{1'b0}} :
      (hr_rec32 > flight) ? flight[OFF_W-1:0] : hr_rec32[OFF_W-1:0];
  wire [OFF_W-1:0] acked_off = acked[OFF_W-1:0];

  // Recovery point as the event found it, for go-back-N
  wire [SEQ_W-1:0] rp_off32 = e1_rec[REC_RECOVER+:SEQ_W] - snd_una;
  wire rp_ahead = !rp_off32[SEQ_W-1] && (rp_off32 != 32'd0) && flight_fits;
  wire [OFF_W-1:0] rp_off = !rp_ahead ? {OFF_W{1'b0}} :
      (rp_off32 > flight) ? flight[OFF_W-1:0] : rp_off32[OFF_W-1:0];

  // ssthresh and cwnd on entry, from the flight before this ACK
  wire [15:0] smss = e1_rec[REC_MSS+:16];
  wire [SEQ_W-1:0] half_flight = {1'b0, flight[SEQ_W-1:1]};
  wire [SEQ_W-1:0] two_smss1 = {15'd0, smss, 1'b0};
  wire [SEQ_W-1:0] cut = (half_flight > two_smss1) ? half_flight : two_smss1;

  // Edges: stored ranges 0 to 3, then the blocks 0 to 3
  reg [SEQ_W-1:0] edge_l[0:EDGES-1];
  reg [SEQ_W-1:0] edge_r[0:EDGES-1];
  reg [EDGES-1:0] edge_in;
  reg [SEQ_W-1:0] dl32[0:EDGES-1];
  reg [SEQ_W-1:0] dr32[0:EDGES-1];
  reg [EDGES-1:0] edge_fit;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < RANGES; i = i + 1) begin
      edge_l[i] = e1_rec[REC_SACK+64*i+:SEQ_W];
      edge_r[i] = e1_rec[REC_SACK+64*i+32+:SEQ_W];
      edge_in[i] = (i < sack_n) && flight_fits;
      edge_l[RANGES+i] = body[RXE_SACK+64*i+:SEQ_W];
      edge_r[RANGES+i] = body[RXE_SACK+64*i+32+:SEQ_W];
      edge_in[RANGES+i] = blk_take && (i < blk_n);
    end
    for (i = 0; i < EDGES; i = i + 1) begin
      dl32[i] = edge_l[i] - snd_una;
      dr32[i] = edge_r[i] - snd_una;
      edge_fit[i] = edge_in[i];

      // A block counts only when the flight fits in 17 bits, and then only
      // with both edges inside it, so the low 17 bits decide its order
      if (i >= RANGES) begin
        edge_fit[i] = (i - RANGES < blk_n) && (dl32[i][SEQ_W-1:OFF_W-1] == 15'd0) &&
            (dr32[i][SEQ_W-1:OFF_W-1] == 15'd0) && (dl32[i][OFF_W-2:0] != 17'd0) &&
            (dl32[i][OFF_W-2:0] < dr32[i][OFF_W-2:0]) &&
            (dr32[i][OFF_W-2:0] <= flight[OFF_W-2:0]);
      end
    end
  end

  // The third duplicate ACK resends from snd_una at once, up to the first
  // stored range and at most one SMSS, so that the request leaves from E1
  wire [SEQ_W-1:0] hole0 = edge_in[0] ? dl32[0] : flight;
  wire [SEQ_W-1:0] smss32 = {16'd0, smss};
  wire fr_hole = (hole0 != 32'd0) && (hole0 < smss32);
  wire [OFF_W-1:0] fr_len = fr_hole ? hole0[OFF_W-1:0] : {2'b00, smss};
  // Its end, snd_una + fr_len, without an adder behind the compare: a hole
  // shorter than an SMSS ends at the first range's left edge or at snd_nxt
  wire [SEQ_W-1:0] fr_end = fr_hole ? (edge_in[0] ? edge_l[0] : snd_nxt) : snd_una + smss32;
  wire fr_req = e1_valid && e1_fr_enter && sack_on && !e1_hold;

  // D-SACK (RFC 2883): a first block below the ACK or inside the second block
  wire [SEQ_W-1:0] first_below = body[RXE_SACK+:SEQ_W] - seg_ack;
  wire first_inside = (blk_n >= 3'd2) && (dl32[RANGES] >= dl32[RANGES+1]) &&
      (dr32[RANGES] <= dr32[RANGES+1]);
  wire dsack = first_below[SEQ_W-1] || first_inside;

  // Offsets from the old snd_una and, trimmed, from the ACK
  reg [EDGES-1:0] base_old;
  reg [EDGES-1:0] base_adv;
  reg [OFF_W-1:0] ol_next[0:EDGES-1];
  reg [OFF_W-1:0] or_next[0:EDGES-1];
  reg [OFF_W-1:0] al_next[0:EDGES-1];
  reg [OFF_W-1:0] ar_next[0:EDGES-1];
  reg [OFF_W-1:0] el_next[0:EDGES-1];
  reg [OFF_W-1:0] er_next[0:EDGES-1];
  reg [EDGES*EDGES-1:0] lr_next;
  reg [EDGES*EDGES-1:0] rr_next;
  reg [EDGES*EDGES-1:0] ll_next;
  reg [OFF_W-1:0] left_trim;
  reg [OFF_W-1:0] right_trim;

  always @* begin
    for (i = 0; i < EDGES; i = i + 1) begin
      base_old[i] = edge_fit[i] && !((i == RANGES) && dsack);
      ol_next[i] = dl32[i][OFF_W-1:0];
      or_next[i] = dr32[i][OFF_W-1:0];
      left_trim = ol_next[i] - acked_off;
      right_trim = or_next[i] - acked_off;
      al_next[i] = (ol_next[i] < acked_off) ? {OFF_W{1'b0}} : left_trim;
      ar_next[i] = right_trim;
      base_adv[i] = base_old[i] && (or_next[i] > acked_off);
      el_next[i] = e1_adv ? al_next[i] : ol_next[i];
      er_next[i] = e1_adv ? ar_next[i] : or_next[i];
    end

    // Edge order: lr (i, j) is left j at or below right i, rr (i, j) is right i
    // below right j, ll (i, j) is left j below left i. Each pair of lefts and
    // of rights is compared once, and equality gives the mirrored bit.
    lr_next = {EDGES * EDGES{1'b0}};
    rr_next = {EDGES * EDGES{1'b0}};
    ll_next = {EDGES * EDGES{1'b0}};
    for (i = 0; i < EDGES; i = i + 1) begin
      for (j = 0; j < EDGES; j = j + 1) begin
        if (j != i) lr_next[i*EDGES+j] = (ol_next[j] <= or_next[i]);
        if (j < i) begin
          ll_next[i*EDGES+j] = (ol_next[j] < ol_next[i]);
          ll_next[j*EDGES+i] = !ll_next[i*EDGES+j] && (ol_next[j] != ol_next[i]);
          rr_next[j*EDGES+i] = (or_next[j] < or_next[i]);
          rr_next[i*EDGES+j] = !rr_next[j*EDGES+i] && (or_next[j] != or_next[i]);
        end
      end
    end
  end

  // Edges of the union, for both ACK classes. A left edge inside or just after
  // another range is not an edge of the union, nor a right edge inside or just
  // before one. Equal edges keep the lowest index.

  // One edge of one set of intervals. Whether the ACK takes its blocks is known
  // last, so that flag joins at the end.
  function automatic union_edge;
    input [EDGES-1:0] base;
    input [EDGES-1:0] covers;
    input take;
    input is_block;
    input self;
    reg by_range;
    reg by_block;
    begin
      by_range = (base[RANGES-1:0] & covers[RANGES-1:0]) != {RANGES{1'b0}};
      by_block = (base[EDGES-1:RANGES] & covers[EDGES-1:RANGES]) != {(EDGES - RANGES) {1'b0}};
      union_edge = self && (take || !is_block) && !by_range && !(take && by_block);
    end
  endfunction

  reg [EDGES*EDGES-1:0] cover_l;
  reg [EDGES*EDGES-1:0] cover_r;
  reg [EDGES-1:0] lb_old;
  reg [EDGES-1:0] rb_old;
  reg [EDGES-1:0] lb_adv;
  reg [EDGES-1:0] rb_adv;
  reg [EDGES-1:0] lb_next;
  reg [EDGES-1:0] rb_next;

  always @* begin
    for (i = 0; i < EDGES; i = i + 1) begin
      for (j = 0; j < EDGES; j = j + 1) begin
        cover_l[i*EDGES+j] = (j != i) && ((ll_next[i*EDGES+j] && lr_next[j*EDGES+i]) ||
            ((j < i) && !ll_next[i*EDGES+j] && !ll_next[j*EDGES+i]));
        cover_r[i*EDGES+j] = (j != i) && ((lr_next[i*EDGES+j] && rr_next[i*EDGES+j]) ||
            ((j < i) && !rr_next[i*EDGES+j] && !rr_next[j*EDGES+i]));
      end
    end
    for (i = 0; i < EDGES; i = i + 1) begin
      lb_old[i] = union_edge(base_old, cover_l[i*EDGES+:EDGES], blk_take, i >= RANGES, base_old[i]);
      rb_old[i] = union_edge(base_old, cover_r[i*EDGES+:EDGES], blk_take, i >= RANGES, base_old[i]);
      lb_adv[i] = union_edge(base_adv, cover_l[i*EDGES+:EDGES], blk_take, i >= RANGES, base_adv[i]);
      rb_adv[i] = union_edge(base_adv, cover_r[i*EDGES+:EDGES], blk_take, i >= RANGES, base_adv[i]);
    end
    lb_next = e1_adv ? lb_adv : lb_old;
    rb_next = e1_adv ? rb_adv : rb_old;
  end

  // E1 to E2
  reg valid2_reg;
  reg [SID_W-1:0] session2_reg;
  reg adv2_reg;
  reg sb_ack2_reg;
  reg rtx2_reg;
  reg open2_reg;
  reg rto2_reg;
  reg giveup2_reg;
  reg fr2_reg;
  reg partial2_reg;
  reg [EDGES-1:0] lb2_reg;
  reg [EDGES-1:0] rb2_reg;
  reg [OFF_W-1:0] el2_reg[0:EDGES-1];
  reg [OFF_W-1:0] er2_reg[0:EDGES-1];
  reg [EDGES*EDGES-1:0] rr2_reg;
  reg [EDGES*EDGES-1:0] ll2_reg;
  reg [OFF_W-1:0] hr2_reg;
  reg [OFF_W-1:0] acked2_reg;
  reg [SEQ_W-1:0] cut2_reg;
  reg [15:0] smss2_reg;
  reg [OFF_W-1:0] rp2_reg;
  reg frq2_reg;
  reg [SEQ_W-1:0] frq_seq2_reg;
  reg [OFF_W-1:0] frq_len2_reg;
  reg [SEQ_W-1:0] frq_end2_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid2_reg <= 1'b0;
      adv2_reg <= 1'b0;
      sb_ack2_reg <= 1'b0;
      rtx2_reg <= 1'b0;
      open2_reg <= 1'b0;
      rto2_reg <= 1'b0;
      giveup2_reg <= 1'b0;
      fr2_reg <= 1'b0;
      partial2_reg <= 1'b0;
      frq2_reg <= 1'b0;
    end else begin
      frq2_reg <= fr_req;
      valid2_reg <= e1_valid;
      adv2_reg <= e1_adv;
      sb_ack2_reg <= sb_ack && sack_on;
      rtx2_reg <= is_rtx;
      open2_reg <= e1_open || e1_est;
      rto2_reg <= e1_valid && rto_loss;
      giveup2_reg <= e1_valid && e1_rto_giveup;
      fr2_reg <= e1_valid && e1_fr_enter;
      partial2_reg <= e1_valid && e1_partial;
    end
    session2_reg <= e1_session;
    lb2_reg <= lb_next;
    rb2_reg <= rb_next;
    for (i = 0; i < EDGES; i = i + 1) begin
      el2_reg[i] <= el_next[i];
      er2_reg[i] <= er_next[i];
    end
    rr2_reg <= rr_next;
    ll2_reg <= ll_next;
    hr2_reg <= hr_off;
    acked2_reg <= acked_off;
    cut2_reg <= cut;
    smss2_reg <= smss;
    rp2_reg <= rp_off;
    frq_seq2_reg <= snd_una;
    frq_len2_reg <= fr_len;
    frq_end2_reg <= fr_end;
  end

  assign e2_rtq_valid = frq2_reg;
  assign e2_rtq_seq = frq_seq2_reg;
  assign e2_rtq_end = frq_end2_reg;

  // E2: ranks of the union edges and the lowest four ranges

  // At least one to four of four flags set
  function automatic [3:0] count_four;
    input [3:0] f;
    begin
      count_four[0] = |f;
      count_four[1] = (f[0] && (f[1] || f[2] || f[3])) || (f[1] && (f[2] || f[3])) ||
          (f[2] && f[3]);
      count_four[2] = (f[0] && f[1] && (f[2] || f[3])) || (f[2] && f[3] && (f[0] || f[1]));
      count_four[3] = &f;
    end
  endfunction

  // Which of the ranks 0 to 3 an edge has, from the flags of the edges below it.
  // Counts of two halves are merged as thermometer codes, which needs no adder.
  function automatic [RANGES-1:0] rank_hot;
    input [EDGES-1:0] f;
    reg [3:0] lo;
    reg [3:0] hi;
    reg [4:0] at_least;
    begin
      lo = count_four(f[3:0]);
      hi = count_four(f[7:4]);
      at_least[0] = 1'b1;
      at_least[1] = lo[0] || hi[0];
      at_least[2] = lo[1] || hi[1] || (lo[0] && hi[0]);
      at_least[3] = lo[2] || hi[2] || (lo[1] && hi[0]) || (lo[0] && hi[1]);
      at_least[4] = lo[3] || hi[3] || (lo[2] && hi[0]) || (lo[1] && hi[1]) || (lo[0] && hi[2]);
      rank_hot = at_least[3:0] & ~at_least[4:1];
    end
  endfunction

  reg [EDGES-1:0] lb;
  reg [EDGES-1:0] rb;
  reg [OFF_W-1:0] el[0:EDGES-1];
  reg [OFF_W-1:0] er[0:EDGES-1];
  reg [RANGES-1:0] rank_l[0:EDGES-1];
  reg [RANGES-1:0] rank_r[0:EDGES-1];
  reg [EDGES-1:0] below_l;
  reg [EDGES-1:0] below_r;
  reg [OFF_W-1:0] sel_l[0:RANGES-1];
  reg [OFF_W-1:0] sel_r[0:RANGES-1];
  reg [RANGES-1:0] sel_v;
  reg [OFF_W-1:0] size_next[0:RANGES-1];
  reg [OFF_W+2:0] over1[0:RANGES-1];
  reg [OFF_W+2:0] over2[0:RANGES-2];
  reg [RANGES-1:0] big1;
  reg [RANGES-2:0] big2;
  reg [2:0] lost_next;
  reg [2:0] n_next;
  reg [OFF_W-1:0] hr_sel;
  wire hr_passed = (hr2_reg <= acked2_reg);
  wire rp_passed = (rp2_reg <= acked2_reg);
  reg [OFF_W-1:0] next_sel;
  reg [RANGES-1:0] hr_inside;
  reg [RANGES-1:0] above_next;
  reg [RANGES-1:0] past_rp_next;
  wire [OFF_W-1:0] rp_sel = !adv2_reg ? rp2_reg : rp_passed ? {OFF_W{1'b0}} : rp2_reg - acked2_reg;
  reg [OFF_W-1:0] below_next[0:RANGES-1];
  reg [OFF_W-1:0] top_next;
  integer k;

  always @* begin
    lb = lb2_reg;
    rb = rb2_reg;
    for (i = 0; i < EDGES; i = i + 1) begin
      el[i] = el2_reg[i];
      er[i] = er2_reg[i];
    end

    // Ranks up to four, one-hot, from the edges of the union below each edge
    for (i = 0; i < EDGES; i = i + 1) begin
      for (j = 0; j < EDGES; j = j + 1) begin
        below_l[j] = lb[j] && ll2_reg[i*EDGES+j];
        below_r[j] = rb[j] && rr2_reg[j*EDGES+i];
      end
      rank_l[i] = rank_hot(below_l);
      rank_r[i] = rank_hot(below_r);
    end

    // A fifth range and above are dropped, highest first
    for (k = 0; k < RANGES; k = k + 1) begin
      sel_l[k] = {OFF_W{1'b0}};
      sel_r[k] = {OFF_W{1'b0}};
      sel_v[k] = 1'b0;
      for (i = 0; i < EDGES; i = i + 1) begin
        if (lb[i] && rank_l[i][k]) begin
          sel_l[k] = sel_l[k] | el[i];
          sel_v[k] = 1'b1;
        end
        if (rb[i] && rank_r[i][k]) sel_r[k] = sel_r[k] | er[i];
      end
    end

    n_next = 3'd0;
    for (k = 0; k < RANGES; k = k + 1) begin
      if (sel_v[k]) n_next = k[2:0] + 3'd1;
      size_next[k] = sel_v[k] ? sel_r[k] - sel_l[k] : {OFF_W{1'b0}};
    end

    // Holes below a range count as lost when three ranges lie above them or more
    // than two SMSS are SACKed above them (IsLost with DupThresh 3). Only the top
    // two holes can fail the count, so the lost holes are always the lowest ones.
    // The sizes are summed from the edges in one tree, because a range of the
    // union always ends above its start and only ranges below the count are read.
    for (k = 0; k < RANGES; k = k + 1) begin
      over1[k] = {4'd0, smss2_reg, 1'b0} + {3'd0, sel_l[k]} - {3'd0, sel_r[k]};
      big1[k] = over1[k][OFF_W+2];
    end
    for (k = 0; k < RANGES - 1; k = k + 1) begin
      over2[k] = {4'd0, smss2_reg, 1'b0} + {3'd0, sel_l[k]} + {3'd0, sel_l[k+1]} -
          {3'd0, sel_r[k]} - {3'd0, sel_r[k+1]};
      big2[k] = over2[k][OFF_W+2];
    end
    case (n_next)
      3'd1: lost_next = big1[0] ? 3'd1 : 3'd0;
      3'd2: lost_next = big1[1] ? 3'd2 : big2[0] ? 3'd1 : 3'd0;
      3'd3: lost_next = big1[2] ? 3'd3 : big2[1] ? 3'd2 : 3'd1;
      3'd4: lost_next = big1[3] ? 3'd4 : big2[2] ? 3'd3 : 3'd2;
      default: lost_next = 3'd0;
    endcase

    // SACKed bytes of each range below HighRxt, and the first unsacked byte at or
    // above HighRxt
    hr_sel = !adv2_reg ? hr2_reg : hr_passed ? {OFF_W{1'b0}} : hr2_reg - acked2_reg;
    next_sel = hr_sel;
    for (k = 0; k < RANGES; k = k + 1) begin
      below_next[k] = {OFF_W{1'b0}};
      if (sel_v[k] && (hr_sel >= sel_r[k])) below_next[k] = size_next[k];
      else if (sel_v[k] && (hr_sel > sel_l[k])) below_next[k] = hr_sel - sel_l[k];
      hr_inside[k] = sel_v[k] && (hr_sel >= sel_l[k]) && (hr_sel < sel_r[k]);
      if (hr_inside[k]) next_sel = sel_r[k];
    end

    // Ranges above NextSeg's start, for its hole search in E3. The ranges of the
    // union are apart, so when HighRxt is inside one the ranges above it are
    // those of a higher index.
    for (k = 0; k < RANGES; k = k + 1) begin
      above_next[k] = sel_v[k] && ((hr_inside == {RANGES{1'b0}}) ? !(hr_sel >= sel_l[k]) :
          ((hr_inside & ((1 << k) - 1)) != {RANGES{1'b0}}));
      past_rp_next[k] = sel_l[k] > rp_sel;
    end
    top_next = sel_v[3] ? sel_l[3] : sel_v[2] ? sel_l[2] : sel_v[1] ? sel_l[1] :
        {OFF_W{1'b0}};
    if (!sel_v[1]) top_next = sel_l[0];
  end

  // E2 to E3
  reg valid3_reg;
  reg [SID_W-1:0] session3_reg;
  reg sb_ack3_reg;
  reg rtx3_reg;
  reg open3_reg;
  reg rto3_reg;
  reg giveup3_reg;
  reg fr3_reg;
  reg partial3_reg;
  reg adv3_reg;
  reg [2:0] n3_reg;
  reg [OFF_W-1:0] l3_reg[0:RANGES-1];
  reg [OFF_W-1:0] r3_reg[0:RANGES-1];
  reg [2:0] lost3_reg;
  reg [OFF_W-1:0] size3_reg[0:RANGES-1];
  reg [OFF_W-1:0] hr3_reg;
  reg [SEQ_W-1:0] cut3_reg;
  reg [OFF_W-1:0] below3_reg[0:RANGES-1];
  reg [OFF_W-1:0] next3_reg;
  reg [RANGES-1:0] above3_reg;
  reg [RANGES-1:0] past_rp3_reg;
  reg [OFF_W-1:0] top3_reg;
  reg [OFF_W-1:0] rp3_reg;
  reg frq3_reg;
  reg [OFF_W-1:0] frq_len3_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid3_reg <= 1'b0;
      sb_ack3_reg <= 1'b0;
      rtx3_reg <= 1'b0;
      open3_reg <= 1'b0;
      rto3_reg <= 1'b0;
      giveup3_reg <= 1'b0;
      fr3_reg <= 1'b0;
      partial3_reg <= 1'b0;
      frq3_reg <= 1'b0;
    end else begin
      frq3_reg <= frq2_reg;
      valid3_reg <= valid2_reg;
      sb_ack3_reg <= sb_ack2_reg;
      rtx3_reg <= rtx2_reg;
      open3_reg <= open2_reg;
      rto3_reg <= rto2_reg;
      giveup3_reg <= giveup2_reg;
      fr3_reg <= fr2_reg;
      partial3_reg <= partial2_reg;
    end
    session3_reg <= session2_reg;
    adv3_reg <= adv2_reg;
    n3_reg <= n_next;
    lost3_reg <= lost_next;
    for (k = 0; k < RANGES; k = k + 1) begin
      size3_reg[k] <= size_next[k];
    end
    for (k = 0; k < RANGES; k = k + 1) begin
      l3_reg[k] <= sel_l[k];
      r3_reg[k] <= sel_r[k];
    end
    hr3_reg <= hr_sel;
    cut3_reg <= cut2_reg;
    for (k = 0; k < RANGES; k = k + 1) begin
      below3_reg[k] <= below_next[k];
    end
    next3_reg <= next_sel;
    top3_reg <= top_next;
    rp3_reg <= rp_sel;
    above3_reg <= above_next;
    past_rp3_reg <= past_rp_next;
    frq_len3_reg <= frq_len2_reg;
  end

  // E3: pipe, cwnd less pipe and NextSeg on the merged scoreboard
  localparam ROOM_W = SEQ_W + 2;
  wire [SEQ_W-1:0] una3 = e3_rec[REC_SND_UNA+:SEQ_W];
  wire [SEQ_W-1:0] cwnd3 = e3_rec[REC_CWND+:SEQ_W];
  wire [15:0] smss3 = e3_rec[REC_MSS+:16];
  wire sack_on3 = e3_rec[REC_SACK_OK];
  wire in_rec3 = e3_rec[REC_IN_RECOVERY];
  wire gbn_in3 = e3_rec[REC_LR_GBN];
  wire [ST_W-1:0] state3 = e3_rec[REC_STATE+:ST_W];
  wire synced3 = (state3 >= ST_ESTABLISHED) && (state3 <= ST_LAST_ACK);
  wire [OFF_W-1:0] flight3 = e3_flight[OFF_W-1:0];
  wire [SEQ_W-1:0] cut3 = cut3_reg;

  // Events that request from snd_una: entry by SACK, an RTO, and a partial ACK
  // that leaves no SACK information, which resends from snd_una as NewReno does
  // because NextSeg finds nothing without a range above. The third duplicate ACK
  // made its request in E1.
  wire rec_done = !e3_rec_ahead;
  wire entry = valid3_reg && e3_wr && sb_ack3_reg && sack_on3 && synced3 && !in_rec3 &&
      rec_done && (lost3_reg != 3'd0) && (l3_reg[0] != {OFF_W{1'b0}}) && !giveup3_reg;
  wire active = sack_on3 ? in_rec3 : 1'b0;
  wire recovering = (active || gbn_in3) && synced3 && !rec_done;
  wire fr_sack = valid3_reg && e3_wr && fr3_reg && sack_on3 && synced3 && !giveup3_reg;
  wire rto_go = valid3_reg && rto3_reg;
  wire partial_bare = valid3_reg && e3_wr && adv3_reg && sack_on3 && in_rec3 && synced3 &&
      !rec_done && (n3_reg == 3'd0) && !giveup3_reg;
  wire from_una = entry || rto_go || partial_bare;
  wire one_seg = rto_go || partial_bare;
  wire [OFF_W-1:0] next_limit = gbn_in3 ? rp3_reg : top3_reg;

  // pipe of RFC 6675: unsacked bytes not lost, plus unsacked bytes below HighRxt.
  // The SACKed bytes plus the lost holes telescope to the right edge of the top
  // lost hole's range plus the sizes of the ranges above it. After an RTO the
  // bytes from the recovery point up count instead of the scoreboard.
  reg [OFF_W-1:0] held_top;
  reg [OFF_W-1:0] held_size[0:RANGES-1];

  always @* begin
    held_top = {OFF_W{1'b0}};
    for (k = 0; k < RANGES; k = k + 1) begin
      if (({29'd0, lost3_reg} == k + 1) && (k < n3_reg)) held_top = r3_reg[k];
      held_size[k] = (!gbn_in3 && ({29'd0, lost3_reg} <= k)) ? size3_reg[k] : {OFF_W{1'b0}};
    end
    if (gbn_in3) held_top = rp3_reg;
  end

  // pipe in carry-save form, modulo 2^18 as the offsets are. Each subtrahend
  // goes in inverted and the nine carry-ins are one constant.
  localparam PIPE_OPS = 12;
  reg [OFF_W-1:0] pipe_op[0:PIPE_OPS-1];
  reg [OFF_W-1:0] csa1[0:7];
  reg [OFF_W-1:0] csa2[0:5];
  reg [OFF_W-1:0] csa3[0:3];
  reg [OFF_W-1:0] csa4[0:2];
  reg [OFF_W-1:0] pipe_s;
  reg [OFF_W-1:0] pipe_c;

  function automatic [2*OFF_W-1:0] csa;
    input [OFF_W-1:0] a;
    input [OFF_W-1:0] b;
    input [OFF_W-1:0] c;
    reg [OFF_W-2:0] carry;
    begin
      carry = (a[OFF_W-2:0] & b[OFF_W-2:0]) | (a[OFF_W-2:0] & c[OFF_W-2:0]) |
          (b[OFF_W-2:0] & c[OFF_W-2:0]);
      csa = {carry, 1'b0, a ^ b ^ c};
    end
  endfunction

  always @* begin
    pipe_op[0] = flight3;
    pipe_op[1] = hr3_reg;
    pipe_op[2] = 18'd9;
    pipe_op[3] = ~held_top;
    for (k = 0; k < RANGES; k = k + 1) begin
      pipe_op[4+k] = ~below3_reg[k];
      pipe_op[8+k] = ~held_size[k];
    end
    for (k = 0; k < 4; k = k + 1) begin
      {csa1[2*k+1], csa1[2*k]} = csa(pipe_op[3*k], pipe_op[3*k+1], pipe_op[3*k+2]);
    end
    for (k = 0; k < 2; k = k + 1) begin
      {csa2[2*k+1], csa2[2*k]} = csa(csa1[3*k], csa1[3*k+1], csa1[3*k+2]);
    end
    csa2[4] = csa1[6];
    csa2[5] = csa1[7];
    for (k = 0; k < 2; k = k + 1) begin
      {csa3[2*k+1], csa3[2*k]} = csa(csa2[3*k], csa2[3*k+1], csa2[3*k+2]);
    end
    {csa4[1], csa4[0]} = csa(csa3[0], csa3[1], csa3[2]);
    csa4[2] = csa3[3];
    {pipe_c, pipe_s} = csa(csa4[0], csa4[1], csa4[2]);
  end

  // The two halves can carry past bit 17, which the 18-bit pipe drops. A sum
  // that takes them then is short by 2^18, so it passes when it is not below
  // -2^18.
  wire [OFF_W:0] pipe_full = {1'b0, pipe_s} + {1'b0, pipe_c};
  wire [OFF_W-1:0] pipe = pipe_full[OFF_W-1:0];
  wire pipe_wrap = pipe_full[OFF_W];

  // cwnd less pipe against whole SMSS. Entry measures against the new ssthresh.
  // pipe, four SMSS and the two holes are each below 2^18, so a cwnd of 2^20 or
  // more always fits and the compares need only its low 20 bits. The limits are
  // formed from both cwnd values while entry is still being decided.
  localparam FIT_W = 23;
  wire [SEQ_W-1:0] cwnd_use = entry ? cut3 : cwnd3;
  wire [OFF_W-1:0] smss_off = {2'b00, smss3};
  wire [OFF_W-1:0] smss_2 = {1'b0, smss3, 1'b0};
  wire [OFF_W-1:0] smss_4 = {smss3, 2'b00};
  wire [FIT_W-1:0] smss_fit[1:4];
  assign smss_fit[1] = {{(FIT_W - OFF_W) {1'b0}}, smss_off};
  assign smss_fit[2] = {{(FIT_W - OFF_W) {1'b0}}, smss_2};
  assign smss_fit[3] = {{(FIT_W - OFF_W) {1'b0}}, smss_2} + {{(FIT_W - OFF_W) {1'b0}}, smss_off};
  assign smss_fit[4] = {{(FIT_W - OFF_W) {1'b0}}, smss_4};
  wire [FIT_W-1:0] cwnd_low = {3'b000, cwnd3[19:0]};
  wire [FIT_W-1:0] cut_low = {3'b000, cut3[19:0]};
  wire cwnd_big = (cwnd3[SEQ_W-1:20] != 12'd0);
  wire cut_big = (cut3[SEQ_W-1:20] != 12'd0);
  wire use_big = entry ? cut_big : cwnd_big;
  wire [FIT_W-1:0] use_low = entry ? cut_low : cwnd_low;
  wire [FIT_W-1:0] pipe_s_f = {{(FIT_W - OFF_W) {1'b0}}, pipe_s};
  wire [FIT_W-1:0] pipe_c_f = {{(FIT_W - OFF_W) {1'b0}}, pipe_c};
  reg [FIT_W-1:0] limit_n[1:4];
  reg [FIT_W-1:0] fit_s[1:4];
  reg [FIT_W-1:0] fit_c[1:4];
  reg [FIT_W-1:0] fit_sum[1:4];
  reg [4:1] fit_n;
  integer f;

  // Carry-save adder of the compares, with a carry-in in the free low bit
  function automatic [2*FIT_W-1:0] csa_fit;
    input [FIT_W-1:0] a;
    input [FIT_W-1:0] b;
    input [FIT_W-1:0] c;
    input carry_in;
    reg [FIT_W-2:0] carry;
    begin
      carry = (a[FIT_W-2:0] & b[FIT_W-2:0]) | (a[FIT_W-2:0] & c[FIT_W-2:0]) |
          (b[FIT_W-2:0] & c[FIT_W-2:0]);
      csa_fit = {carry, carry_in, a ^ b ^ c};
    end
  endfunction

  // The limits take one of the two carry-ins of the inverted halves, and the
  // halves come last, as they are the latest
  always @* begin
    for (f = 1; f <= 4; f = f + 1) begin
      limit_n[f] = entry ? cut_low - smss_fit[f] + 1'b1 : cwnd_low - smss_fit[f] + 1'b1;
      {fit_c[f], fit_s[f]} = csa_fit(limit_n[f], ~pipe_s_f, ~pipe_c_f, 1'b1);
      fit_sum[f] = fit_s[f] + fit_c[f];
      fit_n[f] = use_big || !fit_sum[f][FIT_W-1] ||
          (pipe_wrap && (&fit_sum[f][FIT_W-1:OFF_W]));
    end
  end

  wire fit1 = fit_n[1];
  wire fit2 = fit_n[2];
  wire fit3 = fit_n[3];
  wire fit4 = fit_n[4];

  // Room for new data, cwnd less pipe. Only the low bits of cwnd meet the halves,
  // in a signed sum that the wrap of the halves moves up by 2^18, and the borrow
  // out of it picks the upper bits of cwnd or one less. This keeps the long carry
  // of the upper bits off the pipe path.
  wire [OFF_W+1:0] low_sum = {2'b00, cwnd_use[OFF_W-1:0]} - {2'b00, pipe_s} - {2'b00, pipe_c};
  wire low_borrow = pipe_wrap ? (low_sum[OFF_W+1] && !low_sum[OFF_W]) : low_sum[OFF_W+1];
  wire [ROOM_W-OFF_W-1:0] high_cwnd = {2'b00, cwnd_use[SEQ_W-1:OFF_W]};
  wire [ROOM_W-OFF_W-1:0] high_less = high_cwnd - 1'b1;
  wire [ROOM_W-1:0] room = {low_borrow ? high_less : high_cwnd, low_sum[OFF_W-1:0]};

  // Entry needs the recovery point reached and NextSeg needs it ahead, so the
  // two never meet and fit1 serves NextSeg with cwnd itself
  wire next_go = valid3_reg && e3_wr && recovering && !fr3_reg && !rto3_reg && !giveup3_reg &&
      (next3_reg < next_limit) && fit1;
  wire req_any = from_una || next_go;
  wire req_first = req_any && !e3_hold;

  // Bytes a range may cover: whole multiples of SMSS that cwnd less pipe
  // holds, up to LR_SEGS, and one SMSS for a request that must go regardless
  wire allow4 = !one_seg && fit4;
  wire allow3 = !one_seg && !fit4 && fit3;
  wire allow2 = !one_seg && !fit4 && !fit3 && fit2;
  wire allow1 = !allow4 && !allow3 && !allow2;

  // The hole search, from snd_una or from NextSeg. A hole runs up to the next
  // range above its start, or to the limit. The recovery point and snd_nxt
  // bound it when no range lies above. The ranges above NextSeg come from E2,
  // so the start is picked first and one search serves both.
  wire [OFF_W-1:0] open_end = gbn_in3 ? rp3_reg : flight3;
  wire pick = !from_una;
  wire [OFF_W-1:0] start1 = pick ? next3_reg : {OFF_W{1'b0}};
  wire [FIT_W-1:0] start_fit = {{(FIT_W - OFF_W) {1'b0}}, start1};
  reg [OFF_W-1:0] hole_end;
  reg [OFF_W-1:0] next_left;
  reg [OFF_W-1:0] next_right;
  reg next_any;
  reg hole_ok;
  reg pair_ok;
  reg [OFF_W+2:0] short_sum;
  reg [FIT_W-1:0] both_s[0:4];
  reg [FIT_W-1:0] both_c[0:4];
  reg [FIT_W-1:0] both_sum;
  reg both_fit;
  reg [FIT_W-1:0] one_s[0:2];
  reg [FIT_W-1:0] one_c[0:2];
  reg [FIT_W-1:0] one_sum;
  reg one_fit;
  reg [RANGES-1:0] above;
  reg found;

  always @* begin
    for (k = 0; k < RANGES; k = k + 1) begin
      above[k] = pick ? above3_reg[k] : ((k < n3_reg) && (l3_reg[k] != {OFF_W{1'b0}}));
    end
    hole_end = open_end;
    next_right = {OFF_W{1'b0}};
    next_left = next_limit;
    next_any = 1'b0;
    found = 1'b0;
    for (k = 0; k < RANGES; k = k + 1) begin
      if (above[k] && !found) begin
        found = 1'b1;
        hole_end = (gbn_in3 && past_rp3_reg[k]) ? rp3_reg : l3_reg[k];
        next_right = r3_reg[k];
        next_any = 1'b1;
        if ((k + 1 < RANGES) && (k + 1 < n3_reg)) next_left = l3_reg[(k+1)%RANGES];
      end
    end
    hole_ok = hole_end > start1;
    pair_ok = next_any && (next_right < next_left) && (next_left <= next_limit);

    // The hole fits in one SMSS
    short_sum = {3'b000, smss_off} + {3'b000, start1} - {3'b000, hole_end};

    // The first hole fits in cwnd less pipe
    {one_c[0], one_s[0]} = csa_fit(use_low, ~{{(FIT_W - OFF_W) {1'b0}}, hole_end}, start_fit, 1'b1);
    {one_c[1], one_s[1]} = csa_fit(one_c[0], one_s[0], ~pipe_s_f, 1'b1);
    {one_c[2], one_s[2]} = csa_fit(one_c[1], one_s[1], ~pipe_c_f, 1'b1);
    one_sum = one_s[2] + one_c[2];
    one_fit = use_big || !one_sum[FIT_W-1] || (pipe_wrap && (&one_sum[FIT_W-1:OFF_W]));

    // Both holes fit in cwnd less pipe. The terms known early are reduced
    // first, and the halves of pipe join in the last two levels.
    {both_c[0], both_s[0]} = csa_fit(use_low, ~{{(FIT_W - OFF_W) {1'b0}}, hole_end}, start_fit,
                                     1'b1);
    {both_c[1], both_s[1]} = csa_fit(~{{(FIT_W - OFF_W) {1'b0}}, next_left},
                                     {{(FIT_W - OFF_W) {1'b0}}, next_right}, both_s[0], 1'b1);
    {both_c[2], both_s[2]} = csa_fit(both_c[0], both_c[1], both_s[1], 1'b1);
    {both_c[3], both_s[3]} = csa_fit(both_c[2], both_s[2], ~pipe_s_f, 1'b1);
    {both_c[4], both_s[4]} = csa_fit(both_c[3], both_s[3], ~pipe_c_f, 1'b0);
    both_sum = both_s[4] + both_c[4];
    both_fit = use_big || !both_sum[FIT_W-1] || (pipe_wrap && (&both_sum[FIT_W-1:OFF_W]));
  end

  wire [OFF_W-1:0] len1 = hole_end - start1;
  wire [OFF_W-1:0] len2 = next_left - next_right;
  wire [OFF_W:0] both = {1'b0, len1} + {1'b0, len2};

  // The hole goes whole when it fits in cwnd less pipe, however many SMSS it
  // holds. A hole of one SMSS or less also goes whole for a request that must
  // go regardless.
  wire hole_in1 = !short_sum[OFF_W+2];
  wire whole1 = hole_ok && (hole_in1 || (!one_seg && one_fit));
  wire [OFF_W-1:0] allow = allow4 ? smss_4 : allow3 ? smss_2 + smss_off : allow2 ? smss_2 :
      smss_off;
  wire [OFF_W-1:0] take1 = whole1 ? len1 : allow;

  // Second hole, only when the first goes whole and both fit in cwnd less pipe
  wire second_ok = whole1 && !one_seg && pair_ok && both_fit;
  wire req_second = req_first && second_ok;
  wire rtq3 = req_first;

  // snd_una plus an offset. Above the offset bits a sum only takes a carry, so
  // that increment is formed once for all of them.
  wire [SEQ_W-OFF_W-1:0] una3_hi1 = una3[SEQ_W-1:OFF_W] + 1'b1;

  function automatic [SEQ_W-1:0] una_plus;
    input [OFF_W-1:0] off;
    reg [OFF_W:0] low;
    begin
      low = {1'b0, una3[OFF_W-1:0]} + {1'b0, off};
      una_plus = {low[OFF_W] ? una3_hi1 : una3[SEQ_W-1:OFF_W], low[OFF_W-1:0]};
    end
  endfunction

  // Sequence numbers of the ranges. Each end the first range can take is
  // summed beside the decision, which then only selects.
  wire [SEQ_W-1:0] start_seq = una_plus(start1);
  wire [SEQ_W-1:0] hole_seq = una_plus(hole_end);
  wire [SEQ_W-1:0] cut1_seq = start_seq + {{(SEQ_W - OFF_W) {1'b0}}, smss_off};
  wire [SEQ_W-1:0] cut2_seq = start_seq + {{(SEQ_W - OFF_W) {1'b0}}, smss_2};
  wire [SEQ_W-1:0] cut3_seq = start_seq + {{(SEQ_W - FIT_W) {1'b0}}, smss_fit[3]};
  wire [SEQ_W-1:0] cut4_seq = start_seq + {{(SEQ_W - OFF_W) {1'b0}}, smss_4};
  wire [SEQ_W-1:0] end1_seq = ({SEQ_W{whole1}} & hole_seq) |
      ({SEQ_W{!whole1 && allow4}} & cut4_seq) | ({SEQ_W{!whole1 && allow3}} & cut3_seq) |
      ({SEQ_W{!whole1 && allow2}} & cut2_seq) | ({SEQ_W{!whole1 && allow1}} & cut1_seq);
  wire [SEQ_W-1:0] rtq_seq3b = una_plus(next_right);
  wire [SEQ_W-1:0] rtq_end3b = una_plus(next_left);

  // A range above snd_nxt can only follow a move of snd_nxt back (a resent FIN
  // or SYN), and the scoreboard is dropped then
  reg beyond3;
  integer range_index;

  always @* begin
    beyond3 = 1'b0;
    for (range_index = 0; range_index < RANGES; range_index = range_index + 1) begin
      if ((range_index < n3_reg) &&
          ({{(SEQ_W - OFF_W) {1'b0}}, r3_reg[range_index]} > e3_flight)) begin
        beyond3 = 1'b1;
      end
    end
  end

  // pipe is written in the output cycle
  always @* begin
    e3_rec_out = e3_rec;
    for (k = 0; k < RANGES; k = k + 1) begin
      e3_rec_out[REC_SACK+64*k+:SEQ_W] = (k < n3_reg) ?
          una_plus(l3_reg[k]) : {SEQ_W{1'b0}};
      e3_rec_out[REC_SACK+64*k+32+:SEQ_W] = (k < n3_reg) ?
          una_plus(r3_reg[k]) : {SEQ_W{1'b0}};
    end
    e3_rec_out[REC_SACK_N+:3] = n3_reg;
    e3_rec_out[REC_HIGH_RXT+:SEQ_W] = una_plus(hr3_reg);
    e3_rec_out[REC_PIPE+:SEQ_W] = 32'd0;
    e3_rec_out[REC_LR_GBN] = gbn_in3 && !rec_done;

    if (entry) begin
      e3_rec_out[REC_IN_RECOVERY] = 1'b1;
      e3_rec_out[REC_SSTHRESH+:SEQ_W] = cut3;
      e3_rec_out[REC_CWND+:SEQ_W] = cut3;
      e3_rec_out[REC_BYTES_ACKED+:SEQ_W] = 32'd0;
      e3_rec_out[REC_RECOVER+:SEQ_W] = e3_rec[REC_SND_NXT+:SEQ_W];
    end

    // HighRxt moves to the end of the last range requested, which is written in
    // the output cycle. A request from snd_una that the full scheduler queue
    // holds back starts NextSeg there.
    if (frq3_reg) begin
      e3_rec_out[REC_HIGH_RXT+:SEQ_W] = una_plus(frq_len3_reg);
    end else if (from_una || fr_sack) begin
      e3_rec_out[REC_HIGH_RXT+:SEQ_W] = una3;
    end

    if (beyond3) begin
      e3_rec_out[REC_SACK_N+:3] = 3'd0;
      e3_rec_out[REC_SACK+:4*2*SEQ_W] = {4 * 2 * SEQ_W{1'b0}};
    end

    // RTO: scoreboard cleared, go-back-N from snd_una up to the recovery point
    if (rto3_reg) begin
      e3_rec_out[REC_SACK_N+:3] = 3'd0;
      e3_rec_out[REC_SACK+:4*2*SEQ_W] = {4 * 2 * SEQ_W{1'b0}};
      e3_rec_out[REC_LR_GBN] = 1'b1;
    end

    if (open3_reg || giveup3_reg) begin
      e3_rec_out[REC_SACK_N+:3] = 3'd0;
      e3_rec_out[REC_SACK+:4*2*SEQ_W] = {4 * 2 * SEQ_W{1'b0}};
      e3_rec_out[REC_HIGH_RXT+:SEQ_W] = una3;
      e3_rec_out[REC_LR_GBN] = 1'b0;
    end
  end

  assign e3_pipe_on = synced3 && !open3_reg && !giveup3_reg && !rto3_reg &&
      ((sack_on3 && (in_rec3 || entry)) || (gbn_in3 && !rec_done));
  assign e3_rtq_valid = {req_second, rtq3};
  assign e3_rtq_session = session3_reg;
  assign e3_rtq_seq = {rtq_seq3b, start_seq};
  assign e3_rtq_end = {rtq_end3b, end1_seq};
  assign e3_count[CNT_LR_FAST] = fr3_reg || partial3_reg || (rtq3 && !rto_go);
  assign e3_count[CNT_LR_RTO] = rto3_reg || giveup3_reg;
  assign e3_count[CNT_LR_EPISODE] = fr3_reg || entry;
  assign e3_count[CNT_LR_RTX] = rtx3_reg;

  // E3 to the output cycle. The bytes requested count in pipe at once.
  reg pipe_on_o_reg;
  reg [OFF_W-1:0] pipe_o_reg;
  reg [ROOM_W-1:0] room_o_reg;
  reg [OFF_W:0] first_bytes_o_reg;
  reg [OFF_W:0] both_o_reg;
  reg second_o_reg;
  reg high_rxt_set_o_reg;
  reg [SEQ_W-1:0] high_rxt_o_reg;

  always @(posedge clk) begin
    if (rst) begin
      second_o_reg <= 1'b0;
      high_rxt_set_o_reg <= 1'b0;
    end else begin
      second_o_reg <= req_second && !frq3_reg;
      high_rxt_set_o_reg <= rtq3 && !open3_reg && !giveup3_reg;
    end
    pipe_on_o_reg <= e3_pipe_on;
    pipe_o_reg <= pipe;
    room_o_reg <= room;
    first_bytes_o_reg <= frq3_reg ? {1'b0, frq_len3_reg} : !req_first ? {(OFF_W + 1) {1'b0}} :
        {1'b0, take1};
    both_o_reg <= both;
    high_rxt_o_reg <= req_second ? rtq_end3b : end1_seq;
  end

  wire [OFF_W:0] req_bytes = second_o_reg ? both_o_reg : first_bytes_o_reg;
  assign o_pipe = pipe_on_o_reg ?
      {{(SEQ_W - OFF_W - 1) {1'b0}}, {1'b0, pipe_o_reg} + req_bytes} : {SEQ_W{1'b0}};
  assign o_high_rxt_set = high_rxt_set_o_reg;
  assign o_high_rxt = high_rxt_o_reg;
  assign o_cwnd_room = room_o_reg - {{(ROOM_W - OFF_W - 1) {1'b0}}, req_bytes};

endmodule
