// SACK scoreboard and loss recovery slice of the execute stages
// E1 checks the incoming SACK blocks, turns them and the stored ranges into offsets
// from snd_una and compares every pair of edges. E2 finds the edges of the union by
// flags and ranks and keeps the lowest four ranges. E3 finds the lost holes, forms
// pipe and requests up to two holes from NextSeg as sequence ranges, as far as cwnd
// less pipe allows, for SACK recovery and after an RTO.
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
    e3_rec_out,
    e3_pipe_on,
    e3_cwnd_room,
    e3_rtq_valid,
    e3_rtq_session,
    e3_rtq_seq,
    e3_rtq_end,
    e3_count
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
  /* verilator lint_off UNUSEDSIGNAL */
  // The flight fits in the offset width whenever the scoreboard is in use
  input wire [SEQ_W-1:0] e3_flight;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [REC_W-1:0] e3_rec_out;
  output wire e3_pipe_on;
  output wire [SEQ_W+1:0] e3_cwnd_room;
  output wire [LR_HOLES-1:0] e3_rtq_valid;
  output wire [SID_W-1:0] e3_rtq_session;
  output wire [LR_HOLES*SEQ_W-1:0] e3_rtq_seq;
  output wire [LR_HOLES*SEQ_W-1:0] e3_rtq_end;
  output wire [CNT_LR_W-1:0] e3_count;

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
  reg [EDGES-1:0] edge_ok;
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
      edge_ok[i] = edge_in[i];
      if (i >= RANGES) begin
        edge_ok[i] = edge_in[i] && (dl32[i] != 32'd0) && (dl32[i] < dr32[i]) &&
            (dr32[i] <= flight);
      end
    end
  end

  // The third duplicate ACK resends from snd_una at once, up to the first
  // stored range and at most one SMSS, so that the request leaves from E1
  wire [SEQ_W-1:0] hole0 = edge_in[0] ? dl32[0] : flight;
  wire [SEQ_W-1:0] smss32 = {16'd0, smss};
  wire [OFF_W-1:0] fr_len = ((hole0 != 32'd0) && (hole0 < smss32)) ? hole0[OFF_W-1:0] : {2'b00, smss};
  wire fr_req = e1_valid && e1_fr_enter && sack_on && !e1_hold;

  // D-SACK (RFC 2883): a first block below the ACK or inside the second block
  wire [SEQ_W-1:0] first_below = body[RXE_SACK+:SEQ_W] - seg_ack;
  wire first_inside = (blk_n >= 3'd2) && (dl32[RANGES] >= dl32[RANGES+1]) &&
      (dr32[RANGES] <= dr32[RANGES+1]);
  wire dsack = first_below[SEQ_W-1] || first_inside;

  // Offsets from the old snd_una and, trimmed, from the ACK
  reg [EDGES-1:0] keep_next;
  reg [EDGES-1:0] keep_adv_next;
  reg [OFF_W-1:0] ol_next[0:EDGES-1];
  reg [OFF_W-1:0] or_next[0:EDGES-1];
  reg [OFF_W-1:0] al_next[0:EDGES-1];
  reg [OFF_W-1:0] ar_next[0:EDGES-1];
  reg [EDGES*EDGES-1:0] lr_next;
  reg [EDGES*EDGES-1:0] rr_next;
  reg [EDGES*EDGES-1:0] ll_next;
  reg [OFF_W-1:0] left_trim;
  reg [OFF_W-1:0] right_trim;

  always @* begin
    for (i = 0; i < EDGES; i = i + 1) begin
      keep_next[i] = edge_ok[i] && !((i == RANGES) && dsack);
      ol_next[i] = dl32[i][OFF_W-1:0];
      or_next[i] = dr32[i][OFF_W-1:0];
      left_trim = ol_next[i] - acked_off;
      right_trim = or_next[i] - acked_off;
      al_next[i] = (ol_next[i] < acked_off) ? {OFF_W{1'b0}} : left_trim;
      ar_next[i] = right_trim;
      keep_adv_next[i] = keep_next[i] && (or_next[i] > acked_off);
    end

    // Edge order: lr (i, j) is left j at or below right i, rr (i, j) is right i
    // below right j, ll (i, j) is left j below left i
    for (i = 0; i < EDGES; i = i + 1) begin
      for (j = 0; j < EDGES; j = j + 1) begin
        lr_next[i*EDGES+j] = (ol_next[j] <= or_next[i]);
        rr_next[i*EDGES+j] = (or_next[i] < or_next[j]);
        ll_next[i*EDGES+j] = (ol_next[j] < ol_next[i]);
      end
    end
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
  reg [EDGES-1:0] keep2_reg;
  reg [EDGES-1:0] keep_adv2_reg;
  reg [OFF_W-1:0] ol2_reg[0:EDGES-1];
  reg [OFF_W-1:0] or2_reg[0:EDGES-1];
  reg [OFF_W-1:0] al2_reg[0:EDGES-1];
  reg [OFF_W-1:0] ar2_reg[0:EDGES-1];
  reg [EDGES*EDGES-1:0] lr2_reg;
  reg [EDGES*EDGES-1:0] rr2_reg;
  reg [EDGES*EDGES-1:0] ll2_reg;
  reg [OFF_W-1:0] hr2_reg;
  reg [OFF_W-1:0] acked2_reg;
  reg [SEQ_W-1:0] cut2_reg;
  reg [OFF_W-1:0] rp2_reg;
  reg frq2_reg;
  reg [SEQ_W-1:0] frq_seq2_reg;
  reg [OFF_W-1:0] frq_len2_reg;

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
    keep2_reg <= keep_next;
    keep_adv2_reg <= keep_adv_next;
    for (i = 0; i < EDGES; i = i + 1) begin
      ol2_reg[i] <= ol_next[i];
      or2_reg[i] <= or_next[i];
      al2_reg[i] <= al_next[i];
      ar2_reg[i] <= ar_next[i];
    end
    lr2_reg <= lr_next;
    rr2_reg <= rr_next;
    ll2_reg <= ll_next;
    hr2_reg <= hr_off;
    acked2_reg <= acked_off;
    cut2_reg <= cut;
    rp2_reg <= rp_off;
    frq_seq2_reg <= snd_una;
    frq_len2_reg <= fr_len;
  end

  assign e2_rtq_valid = frq2_reg;
  assign e2_rtq_seq = frq_seq2_reg;
  assign e2_rtq_end = frq_seq2_reg + {{(SEQ_W - OFF_W) {1'b0}}, frq_len2_reg};

  // E2: edges of the union, their ranks and the lowest four ranges
  reg [EDGES-1:0] live;
  reg [EDGES-1:0] lb;
  reg [EDGES-1:0] rb;
  reg [OFF_W-1:0] el[0:EDGES-1];
  reg [OFF_W-1:0] er[0:EDGES-1];
  reg [3:0] rank_l[0:EDGES-1];
  reg [3:0] rank_r[0:EDGES-1];
  reg [OFF_W-1:0] sel_l[0:RANGES-1];
  reg [OFF_W-1:0] sel_r[0:RANGES-1];
  reg [RANGES-1:0] sel_v;
  reg [OFF_W-1:0] size_next[0:RANGES-1];
  reg [OFF_W-1:0] gap_next[0:RANGES-1];
  reg [2:0] n_next;
  reg [OFF_W-1:0] hr_sel;
  wire hr_passed = (hr2_reg <= acked2_reg);
  wire rp_passed = (rp2_reg <= acked2_reg);
  reg [OFF_W-1:0] next_sel;
  reg [OFF_W-1:0] below_next[0:RANGES-1];
  reg [OFF_W-1:0] top_next;
  integer k;

  always @* begin
    for (i = 0; i < EDGES; i = i + 1) begin
      live[i] = adv2_reg ? keep_adv2_reg[i] : keep2_reg[i];
      el[i] = adv2_reg ? al2_reg[i] : ol2_reg[i];
      er[i] = adv2_reg ? ar2_reg[i] : or2_reg[i];
    end

    // A left edge inside or just after another range is not an edge of the union,
    // nor a right edge inside or just before one. Equal edges keep the lowest index.
    for (i = 0; i < EDGES; i = i + 1) begin
      lb[i] = live[i];
      rb[i] = live[i];
      for (j = 0; j < EDGES; j = j + 1) begin
        if (j != i) begin
          if (live[j] && ll2_reg[i*EDGES+j] && lr2_reg[j*EDGES+i]) lb[i] = 1'b0;
          if (live[j] && (j < i) && !ll2_reg[i*EDGES+j] && !ll2_reg[j*EDGES+i]) lb[i] = 1'b0;
          if (live[j] && lr2_reg[i*EDGES+j] && rr2_reg[i*EDGES+j]) rb[i] = 1'b0;
          if (live[j] && (j < i) && !rr2_reg[i*EDGES+j] && !rr2_reg[j*EDGES+i]) rb[i] = 1'b0;
        end
      end
    end

    for (i = 0; i < EDGES; i = i + 1) begin
      rank_l[i] = 4'd0;
      rank_r[i] = 4'd0;
      for (j = 0; j < EDGES; j = j + 1) begin
        if (lb[j] && ll2_reg[i*EDGES+j]) rank_l[i] = rank_l[i] + 4'd1;
        if (rb[j] && rr2_reg[j*EDGES+i]) rank_r[i] = rank_r[i] + 4'd1;
      end
    end

    // A fifth range and above are dropped, highest first
    for (k = 0; k < RANGES; k = k + 1) begin
      sel_l[k] = {OFF_W{1'b0}};
      sel_r[k] = {OFF_W{1'b0}};
      sel_v[k] = 1'b0;
      for (i = 0; i < EDGES; i = i + 1) begin
        if (lb[i] && (rank_l[i] == k[3:0])) begin
          sel_l[k] = sel_l[k] | el[i];
          sel_v[k] = 1'b1;
        end
        if (rb[i] && (rank_r[i] == k[3:0])) sel_r[k] = sel_r[k] | er[i];
      end
    end

    n_next = 3'd0;
    for (k = 0; k < RANGES; k = k + 1) begin
      if (sel_v[k]) n_next = k[2:0] + 3'd1;
      size_next[k] = sel_v[k] ? sel_r[k] - sel_l[k] : {OFF_W{1'b0}};
    end
    gap_next[0] = sel_l[0];
    for (k = 1; k < RANGES; k = k + 1) begin
      gap_next[k] = sel_v[k] ? sel_l[k] - sel_r[k-1] : {OFF_W{1'b0}};
    end

    // SACKed bytes of each range below HighRxt, and the first unsacked byte at or
    // above HighRxt
    hr_sel = !adv2_reg ? hr2_reg : hr_passed ? {OFF_W{1'b0}} : hr2_reg - acked2_reg;
    next_sel = hr_sel;
    for (k = 0; k < RANGES; k = k + 1) begin
      below_next[k] = {OFF_W{1'b0}};
      if (sel_v[k] && (hr_sel >= sel_r[k])) below_next[k] = sel_r[k] - sel_l[k];
      else if (sel_v[k] && (hr_sel > sel_l[k])) below_next[k] = hr_sel - sel_l[k];
      if (sel_v[k] && (hr_sel >= sel_l[k]) && (hr_sel < sel_r[k])) next_sel = sel_r[k];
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
  reg [OFF_W-1:0] size3_reg[0:RANGES-1];
  reg [OFF_W-1:0] gap3_reg[0:RANGES-1];
  reg [OFF_W-1:0] hr3_reg;
  reg [SEQ_W-1:0] cut3_reg;
  reg [OFF_W-1:0] below3_reg[0:RANGES-1];
  reg [OFF_W-1:0] next3_reg;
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
    for (k = 0; k < RANGES; k = k + 1) begin
      l3_reg[k] <= sel_l[k];
      r3_reg[k] <= sel_r[k];
      size3_reg[k] <= size_next[k];
      gap3_reg[k] <= gap_next[k];
    end
    hr3_reg <= hr_sel;
    cut3_reg <= cut2_reg;
    for (k = 0; k < RANGES; k = k + 1) begin
      below3_reg[k] <= below_next[k];
    end
    next3_reg <= next_sel;
    top3_reg <= top_next;
    rp3_reg <= !adv2_reg ? rp2_reg : rp_passed ? {OFF_W{1'b0}} : rp2_reg - acked2_reg;
    frq_len3_reg <= frq_len2_reg;
  end

  // E3: lost holes, pipe and NextSeg on the merged scoreboard
  wire [SEQ_W-1:0] una3 = e3_rec[REC_SND_UNA+:SEQ_W];
  wire [SEQ_W-1:0] recover3 = e3_rec[REC_RECOVER+:SEQ_W];
  wire [SEQ_W-1:0] cwnd3 = e3_rec[REC_CWND+:SEQ_W];
  wire [15:0] smss3 = e3_rec[REC_MSS+:16];
  wire sack_on3 = e3_rec[REC_SACK_OK];
  wire in_rec3 = e3_rec[REC_IN_RECOVERY];
  wire gbn_in3 = e3_rec[REC_LR_GBN];
  wire [ST_W-1:0] state3 = e3_rec[REC_STATE+:ST_W];
  wire synced3 = (state3 >= ST_ESTABLISHED) && (state3 <= ST_LAST_ACK);
  wire [OFF_W-1:0] flight3 = e3_flight[OFF_W-1:0];
  wire [SEQ_W-1:0] rec_off32 = recover3 - una3;
  wire rec_ahead = !rec_off32[SEQ_W-1] && (rec_off32 != 32'd0);
  wire [OFF_W+1:0] two_smss = {3'b000, smss3, 1'b0};
  wire [SEQ_W-1:0] cut3 = cut3_reg;

  // Holes below a range count as lost when three ranges lie above them or more
  // than two SMSS are SACKed above them (IsLost with DupThresh 3). Only the top
  // two holes can fail the count, so the lost holes are always the lowest ones.
  reg [RANGES-1:0] big1;
  reg [RANGES-2:0] big2;
  reg [OFF_W:0] pair;
  reg [2:0] lost_n;

  always @* begin
    for (k = 0; k < RANGES; k = k + 1) begin
      big1[k] = ({2'b00, size3_reg[k]} > two_smss);
    end
    for (k = 0; k < RANGES - 1; k = k + 1) begin
      pair = {1'b0, size3_reg[k]} + {1'b0, size3_reg[k+1]};
      big2[k] = ({1'b0, pair} > two_smss);
    end
    case (n3_reg)
      3'd1: lost_n = big1[0] ? 3'd1 : 3'd0;
      3'd2: lost_n = big1[1] ? 3'd2 : big2[0] ? 3'd1 : 3'd0;
      3'd3: lost_n = big1[2] ? 3'd3 : big2[1] ? 3'd2 : 3'd1;
      3'd4: lost_n = big1[3] ? 3'd4 : big2[2] ? 3'd3 : 3'd2;
      default: lost_n = 3'd0;
    endcase
  end

  // pipe of RFC 6675: unsacked bytes not lost, plus unsacked bytes below HighRxt.
  // Each choice of lost holes has its own sum, formed in parallel with lost_n,
  // and so has cwnd less pipe, so that the choice comes last.
  localparam CAND = RANGES + 2;
  localparam ROOM_W = SEQ_W + 2;
  wire [OFF_W-1:0] gap_sum1 = gap3_reg[0];
  wire [OFF_W-1:0] gap_sum2 = gap3_reg[0] + gap3_reg[1];
  reg [OFF_W-1:0] lost_cand[0:CAND-1];
  reg [OFF_W-1:0] pipe_cand[0:CAND-1];
  reg [ROOM_W-1:0] room_cand[0:CAND-1];
  reg [ROOM_W-1:0] cut_cand[0:CAND-1];
  reg [OFF_W-1:0] pipe;
  reg [ROOM_W-1:0] room_cwnd;
  reg [ROOM_W-1:0] room_cut;
  integer c;

  always @* begin
    lost_cand[0] = {OFF_W{1'b0}};
    lost_cand[1] = gap_sum1;
    lost_cand[2] = gap_sum2;
    lost_cand[3] = gap_sum2 + gap3_reg[2];
    lost_cand[4] = gap_sum2 + gap3_reg[2] + gap3_reg[3];
    for (c = 0; c <= RANGES; c = c + 1) begin
      pipe_cand[c] = flight3 + hr3_reg - size3_reg[0] - size3_reg[1] - size3_reg[2] -
          size3_reg[3] - below3_reg[0] - below3_reg[1] - below3_reg[2] - below3_reg[3] -
          lost_cand[c];
    end
    pipe_cand[CAND-1] = flight3 - rp3_reg + hr3_reg - below3_reg[0] - below3_reg[1] -
        below3_reg[2] - below3_reg[3];
    for (c = 0; c < CAND; c = c + 1) begin
      room_cand[c] = {2'b00, cwnd3} - {{(ROOM_W - OFF_W) {1'b0}}, pipe_cand[c]};
      cut_cand[c] = {2'b00, cut3} - {{(ROOM_W - OFF_W) {1'b0}}, pipe_cand[c]};
    end
    if (gbn_in3) begin
      pipe = pipe_cand[CAND-1];
      room_cwnd = room_cand[CAND-1];
      room_cut = cut_cand[CAND-1];
    end else begin
      pipe = pipe_cand[lost_n];
      room_cwnd = room_cand[lost_n];
      room_cut = cut_cand[lost_n];
    end
  end

  // Entry on SACK information alone, the first hole being lost
  wire rec_done = !rec_ahead;
  wire entry = valid3_reg && e3_wr && sb_ack3_reg && sack_on3 && synced3 && !in_rec3 && rec_done &&
      (lost_n != 3'd0) && (l3_reg[0] != {OFF_W{1'b0}}) && !giveup3_reg;
  wire active = sack_on3 ? in_rec3 : 1'b0;
  wire recovering = (active || gbn_in3) && synced3 && !rec_done;
  wire [OFF_W-1:0] next_off = next3_reg;
  wire [OFF_W-1:0] next_limit = gbn_in3 ? rp3_reg : top3_reg;
  wire room_ok = !room_cwnd[ROOM_W-1] && (room_cwnd[ROOM_W-2:0] >= {17'd0, smss3});
  wire next_go = valid3_reg && e3_wr && recovering && !fr3_reg && !rto3_reg && !giveup3_reg &&
      (next_off < next_limit) && room_ok;

  // Requests from snd_una: entry by SACK, an RTO, and a partial ACK that leaves
  // no SACK information, which resends from snd_una as NewReno does because
  // NextSeg finds nothing without a range above. The third duplicate ACK made
  // its request in E1.
  wire fr_sack = valid3_reg && e3_wr && fr3_reg && sack_on3 && synced3 && !giveup3_reg;
  wire rto_go = valid3_reg && rto3_reg;
  wire partial_bare = valid3_reg && e3_wr && adv3_reg && sack_on3 && in_rec3 && synced3 &&
      !rec_done && (n3_reg == 3'd0) && !giveup3_reg;
  wire from_una = entry || rto_go || partial_bare;
  wire one_seg = rto_go || partial_bare;
  wire req_any = from_una || next_go;
  wire req_first = req_any && !e3_hold;

  // First hole: from its start up to the next range above it, or to the
  // limit. The recovery point and snd_nxt bound it when no range lies above.
  reg [RANGES-1:0] above;
  reg [OFF_W-1:0] hole_end;
  reg [OFF_W-1:0] next_left;
  reg [OFF_W-1:0] next_right;
  reg next_any;
  reg found;
  wire [OFF_W-1:0] start1 = from_una ? {OFF_W{1'b0}} : next_off;
  wire [OFF_W-1:0] open_end = gbn_in3 ? rp3_reg : flight3;

  always @* begin
    for (k = 0; k < RANGES; k = k + 1) begin
      above[k] = (k < n3_reg) && (l3_reg[k] > start1);
    end
    hole_end = open_end;
    next_right = {OFF_W{1'b0}};
    next_left = next_limit;
    next_any = 1'b0;
    found = 1'b0;
    for (k = 0; k < RANGES; k = k + 1) begin
      if (above[k] && !found) begin
        found = 1'b1;
        hole_end = (gbn_in3 && (l3_reg[k] > rp3_reg)) ? rp3_reg : l3_reg[k];
        next_right = r3_reg[k];
        next_any = 1'b1;
        if (k + 1 < RANGES) begin
          if (k + 1 < n3_reg) next_left = l3_reg[k+1];
          else if (gbn_in3) next_left = rp3_reg;
        end else if (gbn_in3) begin
          next_left = rp3_reg;
        end
      end
    end
  end

  // Bytes a range may cover: whole multiples of SMSS that cwnd less pipe
  // holds, up to LR_SEGS, and one SMSS for a request that must go regardless
  wire [OFF_W-1:0] smss_off = {2'b00, smss3};
  wire [OFF_W-1:0] smss_2 = {1'b0, smss3, 1'b0};
  wire [OFF_W-1:0] smss_3 = smss_2 + smss_off;
  wire [OFF_W-1:0] smss_4 = {smss3, 2'b00};
  wire [ROOM_W-1:0] room_abs = entry ? room_cut : room_cwnd;
  wire room_pos = !room_abs[ROOM_W-1];
  wire fit2 = room_pos && (room_abs >= {{(ROOM_W - OFF_W) {1'b0}}, smss_2});
  wire fit3 = room_pos && (room_abs >= {{(ROOM_W - OFF_W) {1'b0}}, smss_3});
  wire fit4 = room_pos && (room_abs >= {{(ROOM_W - OFF_W) {1'b0}}, smss_4});
  wire [OFF_W-1:0] allow = one_seg ? smss_off : fit4 ? smss_4 : fit3 ? smss_3 : fit2 ? smss_2 :
      smss_off;
  wire [OFF_W-1:0] len1 = hole_end - start1;
  wire hole1_ok = hole_end > start1;
  wire whole1 = hole1_ok && (len1 <= allow);
  wire [OFF_W-1:0] end1 = whole1 ? hole_end : start1 + allow;
  wire [OFF_W-1:0] take1 = whole1 ? len1 : allow;

  // Second hole, only when the first goes whole and both fit in cwnd less pipe
  wire [OFF_W-1:0] len2 = next_left - next_right;
  wire [OFF_W:0] both = {1'b0, len1} + {1'b0, len2};
  wire second_ok = next_any && whole1 && !one_seg && (next_right < next_left) && (next_left <= next_limit) &&
      room_pos && (room_abs >= {{(ROOM_W - OFF_W - 1) {1'b0}}, both});
  wire req_second = req_first && second_ok;
  wire [OFF_W-1:0] end_last = req_second ? next_left : end1;
  wire [OFF_W:0] req_bytes = frq3_reg ? {1'b0, frq_len3_reg} : !req_first ? {(OFF_W + 1) {1'b0}} :
      req_second ? both : {1'b0, take1};
  wire rtq3 = req_first;
  wire [SEQ_W-1:0] rtq_seq3 = una3 + {{(SEQ_W - OFF_W) {1'b0}}, start1};
  wire [SEQ_W-1:0] rtq_end3 = una3 + {{(SEQ_W - OFF_W) {1'b0}}, end1};
  wire [SEQ_W-1:0] rtq_seq3b = una3 + {{(SEQ_W - OFF_W) {1'b0}}, next_right};
  wire [SEQ_W-1:0] rtq_end3b = una3 + {{(SEQ_W - OFF_W) {1'b0}}, next_left};

  // A range above snd_nxt can only follow a move of snd_nxt back (a resent FIN
  // or SYN), and the scoreboard is dropped then
  wire [SEQ_W-1:0] nxt_off3 = e3_rec[REC_SND_NXT+:SEQ_W] - una3;
  reg beyond3;
  integer range_index;

  always @* begin
    beyond3 = 1'b0;
    for (range_index = 0; range_index < RANGES; range_index = range_index + 1) begin
      if ((range_index < n3_reg) &&
          ({{(SEQ_W - OFF_W) {1'b0}}, r3_reg[range_index]} > nxt_off3)) begin
        beyond3 = 1'b1;
      end
    end
  end

  always @* begin
    e3_rec_out = e3_rec;
    for (k = 0; k < RANGES; k = k + 1) begin
      e3_rec_out[REC_SACK+64*k+:SEQ_W] = (k < n3_reg) ?
          una3 + {{(SEQ_W - OFF_W) {1'b0}}, l3_reg[k]} : {SEQ_W{1'b0}};
      e3_rec_out[REC_SACK+64*k+32+:SEQ_W] = (k < n3_reg) ?
          una3 + {{(SEQ_W - OFF_W) {1'b0}}, r3_reg[k]} : {SEQ_W{1'b0}};
    end
    e3_rec_out[REC_SACK_N+:3] = n3_reg;
    e3_rec_out[REC_HIGH_RXT+:SEQ_W] = una3 + {{(SEQ_W - OFF_W) {1'b0}}, hr3_reg};
    e3_rec_out[REC_PIPE+:SEQ_W] = e3_pipe_on ?
        {{(SEQ_W - OFF_W - 1) {1'b0}}, {1'b0, pipe} + req_bytes} : 32'd0;
    e3_rec_out[REC_LR_GBN] = gbn_in3 && !rec_done;

    if (entry) begin
      e3_rec_out[REC_IN_RECOVERY] = 1'b1;
      e3_rec_out[REC_SSTHRESH+:SEQ_W] = cut3;
      e3_rec_out[REC_CWND+:SEQ_W] = cut3;
      e3_rec_out[REC_BYTES_ACKED+:SEQ_W] = 32'd0;
      e3_rec_out[REC_RECOVER+:SEQ_W] = e3_rec[REC_SND_NXT+:SEQ_W];
    end

    // HighRxt moves to the end of the last range requested. A request from
    // snd_una that the full scheduler queue holds back starts NextSeg there.
    if (rtq3) begin
      e3_rec_out[REC_HIGH_RXT+:SEQ_W] = una3 + {{(SEQ_W - OFF_W) {1'b0}}, end_last};
    end else if (frq3_reg) begin
      e3_rec_out[REC_HIGH_RXT+:SEQ_W] = una3 + {{(SEQ_W - OFF_W) {1'b0}}, frq_len3_reg};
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
      e3_rec_out[REC_PIPE+:SEQ_W] = 32'd0;
      e3_rec_out[REC_LR_GBN] = 1'b0;
    end
  end

  assign e3_pipe_on = synced3 && !open3_reg && !giveup3_reg && !rto3_reg &&
      ((sack_on3 && (in_rec3 || entry)) || (gbn_in3 && !rec_done));
  assign e3_cwnd_room = (entry ? room_cut : room_cwnd) - {{(ROOM_W - OFF_W - 1) {1'b0}}, req_bytes};
  assign e3_rtq_valid = {req_second, rtq3};
  assign e3_rtq_session = session3_reg;
  assign e3_rtq_seq = {rtq_seq3b, rtq_seq3};
  assign e3_rtq_end = {rtq_end3b, rtq_end3};
  assign e3_count[CNT_LR_FAST] = fr3_reg || partial3_reg || (rtq3 && !rto_go);
  assign e3_count[CNT_LR_RTO] = rto3_reg || giveup3_reg;
  assign e3_count[CNT_LR_EPISODE] = fr3_reg || entry;
  assign e3_count[CNT_LR_RTX] = rtx3_reg;

endmodule
