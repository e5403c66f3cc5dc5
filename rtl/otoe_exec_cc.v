// Congestion and recovery slice of the execute stages
// Slow start, congestion avoidance by byte counting, fast retransmit, NewReno
// recovery for sessions without SACK, and the cut after a retransmission timeout.
// E1 takes the ACK class from the receive slice, makes every compare and raises the
// retransmission request of a session without SACK at once. E2 writes cwnd,
// ssthresh, bytes_acked, dupacks, recover and the recovery flag. A SACK session
// keeps cwnd at ssthresh through recovery, and the SACK slice makes its requests,
// as it does after an RTO for every session.
module otoe_exec_cc #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    e1_valid,
    e1_session,
    e1_event,
    e1_rec,
    e1_adv,
    e1_dup,
    e1_open,
    e1_est,
    e1_mss,
    e1_rto_fire,
    e1_rto_giveup,
    e1_fr_enter,
    e1_partial,
    e1_hold,
    rtq_valid,
    rtq_session,
    rtq_seq,
    rtq_end,
    e2_rec,
    e2_rec_out
);

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam SSTHRESH_INIT = 32'h3FFF_FFFF;
  localparam [15:0] IW_THREE_MAX = 16'd2190;
  localparam [15:0] IW_FOUR_MAX = 16'd1095;

  input wire clk;
  input wire rst;
  input wire e1_valid;
  input wire [SID_W-1:0] e1_session;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [EV_W-1:0] e1_event;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e1_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire e1_adv;
  input wire e1_dup;
  input wire e1_open;
  input wire e1_est;
  input wire [15:0] e1_mss;
  input wire e1_rto_fire;
  input wire e1_rto_giveup;
  output wire e1_fr_enter;
  output wire e1_partial;
  input wire e1_hold;
  output wire rtq_valid;
  output wire [SID_W-1:0] rtq_session;
  output wire [SEQ_W-1:0] rtq_seq;
  output wire [SEQ_W-1:0] rtq_end;
  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  input wire [REC_W-1:0] e2_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [REC_W-1:0] e2_rec_out;

  /* verilator lint_off UNUSEDSIGNAL */
  // Slices share the whole event and record and read only their own fields
  wire [EV_BODY_W-1:0] body = e1_event[EV_BODY+:EV_BODY_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEQ_W-1:0] seg_ack = body[RXE_ACK+:SEQ_W];
  wire [ST_W-1:0] state = e1_rec[REC_STATE+:ST_W];
  wire synced = (state >= ST_ESTABLISHED) && (state <= ST_LAST_ACK);
  wire [SEQ_W-1:0] snd_una = e1_rec[REC_SND_UNA+:SEQ_W];
  wire [SEQ_W-1:0] snd_nxt = e1_rec[REC_SND_NXT+:SEQ_W];
  wire [SEQ_W-1:0] cwnd = e1_rec[REC_CWND+:SEQ_W];
  wire [SEQ_W-1:0] ssthresh = e1_rec[REC_SSTHRESH+:SEQ_W];
  wire [SEQ_W-1:0] recover = e1_rec[REC_RECOVER+:SEQ_W];
  wire [3:0] dupacks = e1_rec[REC_DUPACKS+:4];
  wire in_recovery = e1_rec[REC_IN_RECOVERY];
  wire sack_on = e1_rec[REC_SACK_OK];
  wire [15:0] smss = e1_rec[REC_MSS+:16];

  // Compares on the incoming record
  wire [SEQ_W-1:0] acked = seg_ack - snd_una;
  wire [SEQ_W-1:0] flight = snd_nxt - snd_una;
  wire [SEQ_W-1:0] half_flight = {1'b0, flight[SEQ_W-1:1]};
  wire [SEQ_W-1:0] two_smss = {15'd0, smss, 1'b0};
  wire [SEQ_W-1:0] ssthresh_cut = (half_flight > two_smss) ? half_flight : two_smss;
  wire acked_ge_smss = (acked >= {16'd0, smss});
  wire [SEQ_W-1:0] ss_inc = acked_ge_smss ? {16'd0, smss} : acked;
  wire slow_start = (cwnd < ssthresh);
  wire [SEQ_W-1:0] ack_recover = seg_ack - recover;
  wire [SEQ_W-1:0] una_recover = snd_una - recover;
  wire full_ack = !ack_recover[SEQ_W-1];
  wire recover_stale = full_ack && (ack_recover != 32'd0);
  wire fr_enter = e1_dup && !in_recovery && (dupacks == 4'd2) && !una_recover[SEQ_W-1];
  wire partial = e1_adv && in_recovery && !full_ack && !sack_on;
  wire rto_loss = e1_rto_fire && synced && (flight != 32'd0) && !e1_rto_giveup;
  wire cwnd_gt_acked = (cwnd > acked);

  // NewReno retransmission request, straight from E1, one segment
  reg rtq_valid_reg;
  reg rtq_valid_next;
  reg [SID_W-1:0] rtq_session_reg;
  reg [SID_W-1:0] rtq_session_next;
  reg [SEQ_W-1:0] rtq_seq_reg;
  reg [SEQ_W-1:0] rtq_seq_next;
  reg [SEQ_W-1:0] rtq_end_next;
  reg [SEQ_W-1:0] rtq_end_reg;

  always @* begin
    rtq_valid_next = e1_valid && (fr_enter || partial) && !sack_on && !e1_hold;
    rtq_session_next = e1_session;
    rtq_seq_next = partial ? seg_ack : snd_una;
    rtq_end_next = partial ? seg_ack + 32'd1 : snd_una + 32'd1;
  end

  // E1 to E2
  reg open_reg;
  reg open_next;
  reg est_reg;
  reg est_next;
  reg rto_loss_reg;
  reg rto_loss_next;
  reg adv_reg;
  reg adv_next;
  reg dup_reg;
  reg dup_next;
  reg fr_enter_reg;
  reg fr_enter_next;
  reg full_reg;
  reg full_next;
  reg stale_reg;
  reg stale_next;
  reg slow_start_reg;
  reg slow_start_next;
  reg gt_acked_reg;
  reg gt_acked_next;
  reg ge_smss_reg;
  reg ge_smss_next;
  reg [SEQ_W-1:0] acked_reg;
  reg [SEQ_W-1:0] acked_next;
  reg [SEQ_W-1:0] inc_reg;
  reg [SEQ_W-1:0] inc_next;
  reg [SEQ_W-1:0] cut_reg;
  reg [SEQ_W-1:0] cut_next;
  reg [SEQ_W-1:0] seq_reg;
  reg [SEQ_W-1:0] seq_next;
  reg [15:0] mss_reg;
  reg [15:0] mss_next;
  reg syn_again_reg;
  reg syn_again_next;
  reg sack_reg;
  reg sack_next;

  always @* begin
    open_next = e1_open;
    est_next = e1_est;
    rto_loss_next = e1_valid && rto_loss;
    adv_next = e1_adv;
    dup_next = e1_dup;
    fr_enter_next = fr_enter;
    full_next = full_ack;
    stale_next = recover_stale;
    slow_start_next = slow_start;
    gt_acked_next = cwnd_gt_acked;
    ge_smss_next = acked_ge_smss;
    acked_next = acked;
    inc_next = ss_inc;
    cut_next = ssthresh_cut;
    seq_next = e1_open ? body[HCE_ISS+:SEQ_W] : e1_rec[REC_ISS+:SEQ_W];
    mss_next = e1_mss;
    syn_again_next = (e1_rec[REC_BACKOFF+:4] != 4'd0);
    sack_next = sack_on;
  end

  always @(posedge clk) begin
    if (rst) begin
      rtq_valid_reg <= 1'b0;
      open_reg <= 1'b0;
      est_reg <= 1'b0;
      rto_loss_reg <= 1'b0;
      adv_reg <= 1'b0;
      dup_reg <= 1'b0;
      fr_enter_reg <= 1'b0;
    end else begin
      rtq_valid_reg <= rtq_valid_next;
      open_reg <= open_next;
      est_reg <= est_next;
      rto_loss_reg <= rto_loss_next;
      adv_reg <= adv_next;
      dup_reg <= dup_next;
      fr_enter_reg <= fr_enter_next;
    end
    rtq_session_reg <= rtq_session_next;
    rtq_seq_reg <= rtq_seq_next;
    rtq_end_reg <= rtq_end_next;
    full_reg <= full_next;
    stale_reg <= stale_next;
    slow_start_reg <= slow_start_next;
    gt_acked_reg <= gt_acked_next;
    ge_smss_reg <= ge_smss_next;
    acked_reg <= acked_next;
    inc_reg <= inc_next;
    cut_reg <= cut_next;
    seq_reg <= seq_next;
    mss_reg <= mss_next;
    syn_again_reg <= syn_again_next;
    sack_reg <= sack_next;
  end

  assign e1_fr_enter = fr_enter;
  assign e1_partial = partial;
  assign rtq_valid = rtq_valid_reg;
  assign rtq_session = rtq_session_reg;
  assign rtq_seq = rtq_seq_reg;
  assign rtq_end = rtq_end_reg;

  // E2 update
  wire [SEQ_W-1:0] cwnd2 = e2_rec[REC_CWND+:SEQ_W];
  wire [SEQ_W-1:0] ssthresh2 = e2_rec[REC_SSTHRESH+:SEQ_W];
  wire [SEQ_W-1:0] smss2 = {16'd0, e2_rec[REC_MSS+:16]};
  wire [SEQ_W-1:0] bytes_acked2 = e2_rec[REC_BYTES_ACKED+:SEQ_W];
  wire [3:0] dupacks2 = e2_rec[REC_DUPACKS+:4];
  wire [SEQ_W-1:0] ba_sum = bytes_acked2 + acked_reg;
  wire [SEQ_W-1:0] ba_over = bytes_acked2 + acked_reg - cwnd2;
  wire [SEQ_W-1:0] deflated = (gt_acked_reg ? cwnd2 - acked_reg : 32'd0) +
      (ge_smss_reg ? smss2 : 32'd0);

  // Initial window of RFC 5681 section 3.1. A SYN that was resent means the SYN
  // or the SYN-ACK was lost, and the window is then one segment.
  wire [17:0] iw_one = {2'b00, mss_reg};
  wire [17:0] iw_two = {1'b0, mss_reg, 1'b0};
  wire [17:0] iw_three = iw_two + iw_one;
  wire [17:0] iw_four = {mss_reg, 2'b00};
  wire [17:0] iw = syn_again_reg ? iw_one : (mss_reg > IW_THREE_MAX) ? iw_two :
      (mss_reg > IW_FOUR_MAX) ? iw_three : iw_four;

  always @* begin
    e2_rec_out = e2_rec;
    if (open_reg) begin
      e2_rec_out[REC_CWND+:SEQ_W] = 32'd0;
      e2_rec_out[REC_SSTHRESH+:SEQ_W] = SSTHRESH_INIT;
      e2_rec_out[REC_BYTES_ACKED+:SEQ_W] = 32'd0;
      e2_rec_out[REC_DUPACKS+:4] = 4'd0;
      e2_rec_out[REC_IN_RECOVERY] = 1'b0;
      e2_rec_out[REC_RECOVER+:SEQ_W] = seq_reg;
    end
    if (est_reg) begin
      e2_rec_out[REC_CWND+:SEQ_W] = {14'd0, iw};
      e2_rec_out[REC_SSTHRESH+:SEQ_W] = SSTHRESH_INIT;
      e2_rec_out[REC_BYTES_ACKED+:SEQ_W] = 32'd0;
      e2_rec_out[REC_DUPACKS+:4] = 4'd0;
      e2_rec_out[REC_IN_RECOVERY] = 1'b0;
      e2_rec_out[REC_RECOVER+:SEQ_W] = seq_reg;
    end

    // Retransmission timeout: one cut per loss, held while backing off
    if (rto_loss_reg) begin
      if (e2_rec[REC_BACKOFF+:4] == 4'd0) begin
        e2_rec_out[REC_SSTHRESH+:SEQ_W] = cut_reg;
      end
      e2_rec_out[REC_CWND+:SEQ_W] = smss2;
      e2_rec_out[REC_BYTES_ACKED+:SEQ_W] = 32'd0;
      e2_rec_out[REC_DUPACKS+:4] = 4'd0;
      e2_rec_out[REC_IN_RECOVERY] = 1'b0;
      e2_rec_out[REC_RECOVER+:SEQ_W] = e2_rec[REC_SND_NXT+:SEQ_W];
    end

    // New data acknowledged
    if (adv_reg) begin
      e2_rec_out[REC_DUPACKS+:4] = 4'd0;
      if (e2_rec[REC_IN_RECOVERY]) begin
        if (full_reg) begin
          e2_rec_out[REC_IN_RECOVERY] = 1'b0;
          e2_rec_out[REC_CWND+:SEQ_W] = ssthresh2;
          e2_rec_out[REC_BYTES_ACKED+:SEQ_W] = 32'd0;
        end else if (!sack_reg) begin
          e2_rec_out[REC_CWND+:SEQ_W] = deflated;
        end
      end else begin
        if (stale_reg) begin
          e2_rec_out[REC_RECOVER+:SEQ_W] = e2_rec[REC_SND_UNA+:SEQ_W] + acked_reg;
        end
        if (slow_start_reg) begin
          e2_rec_out[REC_CWND+:SEQ_W] = cwnd2 + inc_reg;
          e2_rec_out[REC_BYTES_ACKED+:SEQ_W] = 32'd0;
        end else if (ba_sum >= cwnd2) begin
          e2_rec_out[REC_CWND+:SEQ_W] = cwnd2 + smss2;
          e2_rec_out[REC_BYTES_ACKED+:SEQ_W] = ba_over;
        end else begin
          e2_rec_out[REC_BYTES_ACKED+:SEQ_W] = ba_sum;
        end
      end
    end

    // Duplicate ACK
    if (dup_reg) begin
      e2_rec_out[REC_DUPACKS+:4] = (dupacks2 == 4'hF) ? dupacks2 : dupacks2 + 4'd1;
      if (fr_enter_reg) begin
        e2_rec_out[REC_IN_RECOVERY] = 1'b1;
        e2_rec_out[REC_SSTHRESH+:SEQ_W] = cut_reg;
        e2_rec_out[REC_CWND+:SEQ_W] = sack_reg ? cut_reg :
            cut_reg + smss2 + {smss2[SEQ_W-2:0], 1'b0};
        e2_rec_out[REC_RECOVER+:SEQ_W] = e2_rec[REC_SND_NXT+:SEQ_W];
      end else if (e2_rec[REC_IN_RECOVERY] && !sack_reg) begin
        e2_rec_out[REC_CWND+:SEQ_W] = cwnd2 + smss2;
      end
    end
  end

endmodule
