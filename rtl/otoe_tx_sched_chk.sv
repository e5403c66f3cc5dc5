// Assertions for otoe_tx_sched, bound from the testbench
module otoe_tx_sched_chk #(
    parameter SESSIONS = 64
) (
    input logic                        clk,
    input logic                        rst,
    input logic [        SESSIONS-1:0] sess_busy,
    input logic                        bf_valid,
    input logic                        bf_take,
    input logic [                 2:0] bf_kind,
    input logic                        bf_raw,
    input logic [$clog2(SESSIONS)-1:0] bf_session,
    input logic [                31:0] bf_seq,
    input logic [                15:0] bf_len,
    input logic [                15:0] bf_rel,
    input logic [                31:0] bf_ack,
    input logic [                31:0] bf_tsval,
    input logic                        bf_fin,
    input logic                        bf_store,
    input logic [                 6:0] bf_pay_off,
    input logic                        bf_beat_valid,
    input logic                        bf_beat_ready,
    input logic [                 7:0] bf_beat_keep,
    input logic                        bf_beat_last,
    input logic                        stream_active,
    input logic                        rr_req_valid,
    input logic                        rr_req_ready,
    input logic [$clog2(SESSIONS)-1:0] rr_req_session,
    input logic [                31:0] rr_req_seq,
    input logic                        rr_rsp_valid,
    input logic                        rr_rsp_found,
    input logic                        rr_data_valid,
    input logic                        rr_data_ready,
    input logic                        rr_data_last,
    input logic                        rr_stale,
    input logic                        rr_abort,
    input logic                        hm_valid,
    input logic                        hm_ready,
    input logic [                15:0] hm_len,
    input logic                        hd_valid,
    input logic                        hd_ready,
    input logic                        last_fire,
    input logic                        stream_count,
    input logic [$clog2(SESSIONS)-1:0] stream_session,
    input logic                        tx_end,
    input logic                        fo_valid,
    input logic [$clog2(SESSIONS)-1:0] fo_session,
    input logic                        wb_valid,
    input logic [$clog2(SESSIONS)-1:0] wb_session,
    input logic [                 2:0] wb_src,
    input logic [                31:0] ts_now,
    input logic                        take_fire,
    input logic                        take_adv,
    input logic [$clog2(SESSIONS)-1:0] take_session,
    input logic                        proj_adj_valid,
    input logic [$clog2(SESSIONS)-1:0] proj_adj_session,
    input logic                        rtx_wait,
    input logic                        park_valid,
    input logic                        rtq_valid,
    input logic [$clog2(SESSIONS)-1:0] rtq_session,
    input logic [                31:0] rtq_seq,
    input logic [                31:0] rtq_end,
    input logic                        rtq_afull,
    input logic [$clog2(RTQ_DEPTH):0]  rtxq_count_reg,
    input logic                        rtxq_busy_reg,
    input logic                        rtxq_pop,
    input logic                        rtxq_more,
    input logic [                31:0] rtxq_more_seq,
    input logic [$clog2(SESSIONS)-1:0] head_session,
    input logic [                31:0] head_seq,
    input logic [                31:0] head_end,
    input logic                        pick_accept,
    input logic                        bpick_valid,
    input logic [                 2:0] bpick_type,
    input logic [$clog2(SESSIONS)-1:0] bpick_session,
    input logic [                31:0] bpick_seq,
    // A drained message plays through the stream without being offered
    input logic                        drain_take,
    input logic                        drain_end,
    input logic                        srel_valid,
    input logic [$clog2(SESSIONS)-1:0] srel_session,
    input logic                        una_valid,
    input logic [$clog2(SESSIONS)-1:0] una_session,
    input logic [                31:0] una_seq,
    input logic                        bhold,
    input logic                        rxa_ended,
    input logic                        rx_port_last,
    // Candidate test and held frame of the hold
    input logic                        hold_cand,
    input logic                        hold_offer,
    input logic                        first_wait,
    input logic                        first_fire,
    input logic                        withdraw,
    input logic                        first_gate,
    // A host message in the stream that the park cannot take
    input logic                        withdraw_blocked
);

  /* verilator lint_off UNUSEDPARAM */
`include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [2:0] FT_RTX_PICK = 3'd0;
  localparam int OWED_MAX = 15;

  localparam int DESC_W = 3 + 1 + $clog2(SESSIONS) + 32 + 16 + 16 + 32 + 1 + 1 + 7;

  wire [DESC_W-1:0] descriptor = {
    bf_kind,
    bf_raw,
    bf_session,
    bf_seq,
    bf_len,
    bf_rel,
    bf_ack,
    bf_fin,
    bf_store,
    bf_pay_off
  };

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Offer
  a_offer_stable :
  assert property (bf_valid && !bf_take |=> !bf_valid || $stable(descriptor))
  else $error("bf descriptor changed while offered");

  // An offered frame may take a newer TSval after a timestamp tick
  a_offer_tsval :
  assert property (bf_valid && !bf_take |=> !bf_valid || bf_tsval - $past(bf_tsval) < 32'h8000_0000)
  else $error("offered TSval went backwards");

  a_offer_withdrawn :
  assert property (bf_valid && !bf_take |=> bf_valid || sess_busy[$past(
      bf_session
  )] || ($past(
      bf_kind
  ) == TXK_RTX && rr_stale) || ($past(
      bf_kind
  ) != TXK_RTX && $past(
      rtx_wait
  )) || (srel_valid && srel_session == $past(
      bf_session
  )) || (bhold && $past(
      bf_kind
  ) != TXK_RTX))
  else $error("bf_valid fell without bf_take, a busy session, a stale read, a waiting retransmission, a release or the builder hold");

  // Builder hold
  localparam int HOLD_MAX = 64;
  localparam int HOLD_CYCLES = 20;
  int hold_run;
  int since_end;
  logic receiving;

  // A candidate's last beat is taken at the port, or was taken before its preview
  wire cand_end = (hold_cand && rxa_ended) || (rx_port_last && (hold_cand || receiving));
  wire late_must = cand_end || since_end <= HOLD_CYCLES;
  wire late_may = cand_end || since_end <= HOLD_CYCLES + 1;

  always_ff @(posedge clk) begin
    if (rst || !bhold || !hold_offer) hold_run <= 0;
    else hold_run <= hold_run + 1;

    if (rst) begin
      receiving <= 1'b0;
      since_end <= HOLD_CYCLES + 2;
    end else begin
      if (rx_port_last) receiving <= 1'b0;
      if (hold_cand && !rxa_ended && !rx_port_last) receiving <= 1'b1;
      if (cand_end) since_end <= 1;
      else if (since_end <= HOLD_CYCLES + 1) since_end <= since_end + 1;
    end
  end

  a_hold_no_start :
  assert property (bhold |-> !(bf_valid && bf_take && bf_kind != TXK_RTX))
  else $error("a builder frame other than a retransmission started during the builder hold");

  a_hold_no_first :
  assert property (bhold |-> !first_fire)
  else $error("a taken builder frame other than a retransmission presented its first beat during the builder hold");

  // A waiting retransmission withdraws a taken frame before its first beat, unless a host
  // message would have no place to wait
  a_rtx_withdraws :
  assert property (first_wait && rtx_wait && !withdraw |-> withdraw_blocked)
  else $error("taken frame kept ahead of a waiting retransmission");

  // From a candidate's last beat until its outcome has surely left the execute stages
  a_hold_late :
  assert property (late_must |-> bhold)
  else $error("builder hold down within %0d cycles of a candidate's last beat", HOLD_CYCLES);

  // Past HOLD_MAX cycles the hold stays up only for a candidate past its last beat
  a_hold_bound :
  assert property (bhold && hold_run >= HOLD_MAX |-> late_may)
  else $error("builder hold of %0d cycles with a frame waiting and no candidate past its last beat", hold_run);

  // A waiting retransmission displaces an offered frame that is not taken
  a_rtx_displaces :
  assert property (bf_valid && !bf_take && bf_kind != TXK_RTX && rtx_wait |=> !bf_valid)
  else $error("frame stayed offered ahead of a waiting retransmission");

  // While a host message is set aside, the builder takes only retransmission-class picks
  a_park_rtx_only :
  assert property (pick_accept && park_valid |-> bpick_type <= 3'd2)
  else $error("pick other than a retransmission taken while a host message is set aside");

  a_offer_not_stale :
  assert property (bf_valid && bf_kind == TXK_RTX |-> !rr_stale)
  else $error("retransmission offered with a stale read");

  a_offer_not_busy :
  assert property (bf_valid && bf_kind != TXK_RTX && !bf_raw |-> !sess_busy[bf_session])
  else $error("frame offered for a busy session");

  a_offer_idle :
  assert property (bf_valid |-> !stream_active || (bf_beat_valid && bf_beat_ready && bf_beat_last) || drain_end)
  else $error("frame offered while another streams");

  // Beats. Only the first beat of a frame that the builder hold or a waiting resend keeps
  // back may be missing.
  a_no_underrun :
  assert property (stream_active && bf_beat_ready && !first_gate |-> bf_beat_valid)
  else $error("beat underrun");

  a_gate_first :
  assert property (first_gate |-> first_wait)
  else $error("a beat other than the first of a taken frame held back");

  a_beat_in_frame :
  assert property (bf_beat_valid |-> stream_active)
  else $error("beat outside a frame");

  a_keep_full :
  assert property (bf_beat_valid && !bf_beat_last |-> bf_beat_keep == 8'hff)
  else $error("partial keep before the last beat");

  a_keep_contiguous :
  assert property (bf_beat_valid |-> bf_beat_keep[0] && ((bf_beat_keep & (bf_beat_keep + 8'd1)) == 8'd0))
  else $error("keep not contiguous from lane 0");

  a_take_ends_stream :
  assert property (bf_beat_valid && bf_beat_ready && bf_beat_last && !(bf_valid && bf_take) && !drain_take |=>
                   !stream_active)
  else $error("stream continued past its last beat");

  // Retransmission reads, one open at a time from the request to a not-found
  // response, the last word or an abort
  logic read_open;
  wire  read_last = rr_data_valid && rr_data_ready && rr_data_last;

  always_ff @(posedge clk) begin
    if (rst) read_open <= 1'b0;
    else if (rr_req_valid && rr_req_ready) read_open <= 1'b1;
    else if ((rr_rsp_valid && !rr_rsp_found) || read_last || rr_abort) read_open <= 1'b0;
  end

  a_rr_one_read :
  assert property (rr_req_valid |-> !read_open)
  else $error("rr request while a read is open");

  a_rr_data_in_read :
  assert property (rr_data_valid && rr_data_ready |-> read_open)
  else $error("rr word taken outside a read");

  a_rr_abort_open :
  assert property (rr_abort |-> read_open && !read_last)
  else $error("rr_abort without an open read");

  a_rr_abort_pulse :
  assert property (rr_abort |=> !rr_abort)
  else $error("rr_abort longer than one cycle");

  a_rr_req_hold :
  assert property (rr_req_valid && !rr_req_ready |=> rr_req_valid && $stable(
      {rr_req_session, rr_req_seq}
  ))
  else $error("rr request withdrawn or changed");

  // Host messages
  a_hm_ready :
  assert property (hm_ready |-> hm_valid)
  else $error("hm_ready without hm_valid");

  // Host beats are pulled ahead of the stream, but only those of taken messages
  logic [15:0] hd_owed;
  wire         hd_take = hd_valid && hd_ready;
  wire  [15:0] hm_beats = {3'd0, hm_len[15:3]} + {15'd0, hm_len[2:0] != 3'd0};

  always_ff @(posedge clk) begin
    if (rst) hd_owed <= 16'd0;
    else hd_owed <= hd_owed + ((hm_valid && hm_ready) ? hm_beats : 16'd0) - {15'd0, hd_take};
  end

  a_hd_owed :
  assert property (hd_take |-> hd_owed != 16'd0 || (hm_valid && hm_ready))
  else $error("host beat taken beyond the taken messages");

  // Outcome handshake, counted here from the frame ends at the MAC. A session's
  // outcomes are written back in wire order, so fp_left is the number of
  // write-backs still due up to and including its last fast-path outcome.
  logic tail;
  logic tail_count;
  logic [$clog2(SESSIONS)-1:0] tail_session;
  int owed[SESSIONS];
  int fp_left[SESSIONS];

  wire builder_end = tx_end && tail;
  wire fast_end = tx_end && !tail;
  wire outcome_wb = wb_valid && wb_src == EVS_TX;

  always_ff @(posedge clk) begin
    if (rst) begin
      tail <= 1'b0;
      for (int i = 0; i < SESSIONS; i++) begin
        owed[i] <= 0;
        fp_left[i] <= 0;
      end
    end else begin
      for (int i = 0; i < SESSIONS; i++) begin
        automatic int count = owed[i];
        automatic int left = fp_left[i];
        if (outcome_wb && int'(wb_session) == i) begin
          count--;
          if (left > 0) left--;
        end
        if (builder_end && tail_count && int'(tail_session) == i) count++;
        if (fast_end && int'(fo_session) == i) begin
          count++;
          left = count;
        end
        owed[i] <= count;
        fp_left[i] <= left;
      end
      if (builder_end) tail <= 1'b0;
      if (last_fire) begin
        tail <= 1'b1;
        tail_count <= stream_count;
        tail_session <= stream_session;
      end
    end
  end

  a_fast_end_outcome :
  assert property (fast_end |-> fo_valid)
  else $error("frame end at the MAC that is neither the builder's nor a fast-path outcome");

  a_outcome_counted :
  assert property (outcome_wb |-> owed[wb_session] > 0)
  else $error("transmit write-back of s%0d without a frame end", wb_session);

  a_owed_bound :
  assert property (fast_end |-> owed[fo_session] < OWED_MAX)
  else $error("outcomes owed to s%0d exceed the counter", fo_session);

  a_owed_bound_builder :
  assert property (builder_end && tail_count |-> owed[tail_session] < OWED_MAX)
  else $error("outcomes owed to s%0d exceed the counter", tail_session);

  a_take_after_outcome :
  assert property (bf_valid && bf_take && !bf_raw && bf_kind != TXK_RTX |-> fp_left[bf_session] == 0)
  else $error("frame of s%0d taken before its fast-path outcome was written back", bf_session);

  // Retransmission requests: a shadow of the queue in request order. Every
  // request is kept until its last segment has been looked up, the head's
  // sequence only moves forward inside its range, and every retransmission the
  // builder takes on is the head's next lookup. A request of a session
  // released after it was made leaves the head unserved, and so does one that
  // an ACK covers whole. An ACK moves every other request that starts below
  // snd_una up to it, and the head either moves up too or keeps its sequence
  // while its read is out.
  typedef struct {
    logic [$clog2(SESSIONS)-1:0] session;
    logic [31:0] seq;
    logic [31:0] fin;
    logic dead;
    logic una_ok;
    logic [31:0] una;
  } rtq_entry_t;
  rtq_entry_t shadow[$];

  a_rtq_room :
  assert property (rtq_valid |-> rtxq_count_reg < RTQ_DEPTH || rtxq_pop)
  else $error("retransmission request with the queue full");

  a_rtq_afull :
  assert property (rtxq_count_reg > RTQ_DEPTH - RTQ_AHEAD |-> rtq_afull)
  else $error("queue nearly full without rtq_afull");

  a_rtq_more_served :
  assert property (rtxq_more |-> rtxq_busy_reg)
  else $error("range moved on without being served");

  always @(posedge clk) begin
    if (rst) begin
      shadow.delete();
    end else begin
      if (shadow.size() != 0 && shadow[0].una_ok && head_seq == shadow[0].una) begin
        shadow[0].seq    = shadow[0].una;
        shadow[0].una_ok = 1'b0;
      end
      if (shadow.size() != 0) begin
        if (head_session != shadow[0].session || head_end != shadow[0].fin || head_seq != shadow[0].seq)
          $error("queue head s%0d %08x-%08x, request s%0d %08x-%08x was overwritten or overtaken", head_session,
                 head_seq, head_end, shadow[0].session, shadow[0].seq, shadow[0].fin);
      end
      if (int'(rtxq_count_reg) != shadow.size())
        $error("queue holds %0d requests, %0d were made and not served", rtxq_count_reg, shadow.size());
      if (pick_accept && bpick_valid && bpick_type == FT_RTX_PICK) begin
        if (shadow.size() == 0) begin
          if (!rtq_valid || bpick_session != rtq_session || bpick_seq != rtq_seq)
            $error("retransmission s%0d %08x picked with no request", bpick_session, bpick_seq);
        end else if (bpick_session != shadow[0].session || bpick_seq != shadow[0].seq) begin
          $error("retransmission s%0d %08x picked ahead of request s%0d %08x", bpick_session, bpick_seq,
                 shadow[0].session, shadow[0].seq);
        end
      end
      if (rtxq_more) begin
        if (shadow.size() == 0) $error("range moved on with no request");
        else begin
          if (rtxq_more_seq - shadow[0].seq >= 32'h8000_0000 || rtxq_more_seq == shadow[0].seq ||
              shadow[0].fin - rtxq_more_seq >= 32'h8000_0000 || rtxq_more_seq == shadow[0].fin)
            $error("range moved outside itself: %08x in %08x-%08x", rtxq_more_seq, shadow[0].seq, shadow[0].fin);
          shadow[0].seq    = rtxq_more_seq;
          shadow[0].una_ok = 1'b0;
        end
      end
      if (rtxq_pop) begin
        if (shadow.size() == 0) $error("request queue popped while empty");
        else begin
          if (!rtxq_busy_reg && !shadow[0].dead && !(srel_valid && srel_session == shadow[0].session))
            $error("request s%0d %08x left the queue head without being served", shadow[0].session,
                   shadow[0].seq);
          void'(shadow.pop_front());
        end
      end
      if (rtq_valid) shadow.push_back('{rtq_session, rtq_seq, rtq_end, 1'b0, 1'b0, 32'd0});
      if (srel_valid) begin
        foreach (shadow[i]) if (shadow[i].session == srel_session) shadow[i].dead = 1'b1;
      end
      if (una_valid) begin
        foreach (shadow[i]) begin
          if (shadow[i].session != una_session) continue;
          if (una_seq - shadow[i].fin < 32'h8000_0000) begin
            shadow[i].dead = 1'b1;
          end else if (shadow[i].seq - una_seq >= 32'h8000_0000) begin
            if (i == 0) begin
              shadow[0].una_ok = 1'b1;
              shadow[0].una    = una_seq;
            end else begin
              shadow[i].seq = una_seq;
            end
          end
        end
      end
    end
  end

  // A held frame's projection change never meets a take of its session
  a_proj_adj_alone :
  assert property (proj_adj_valid |-> !(take_fire && take_adv && take_session == proj_adj_session))
  else $error("projection of s%0d changed by a take and a held frame in one cycle", proj_adj_session);

endmodule
