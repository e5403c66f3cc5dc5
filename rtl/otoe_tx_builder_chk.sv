// Frame builder checker, bound into otoe_tx_builder
module otoe_tx_builder_chk (
    input logic        clk,
    input logic        rst,
    input logic        hm_ready,
    input logic [15:0] hm_len,
    input logic        hm_raw,
    input logic        rr_req_valid,
    input logic        rr_req_ready,
    input logic        rr_rsp_valid,
    input logic        rr_rsp_found,
    input logic [31:0] rr_rsp_seq,
    input logic [15:0] rr_rsp_len,
    input logic        bf_valid,
    input logic        bf_take,
    input logic [ 2:0] bf_kind,
    input logic        bf_raw,
    input logic [31:0] bf_seq,
    input logic [15:0] bf_len,
    input logic [15:0] bf_rel,
    input logic        bf_store,
    input logic [ 6:0] bf_pay_off,
    input logic        bf_lead,
    input logic        bf_beat_valid,
    input logic        bf_beat_ready,
    input logic [ 7:0] bf_beat_keep,
    input logic        bf_beat_last,
    input logic        srel_valid,
    input logic [ 7:0] srel_session,
    input logic        pick_accept,
    input logic [ 7:0] pick_session,
    input logic        pick_dead,
    input logic        displace,
    input logic        withdraw,
    input logic        withdraw_host,
    input logic        park_resume,
    input logic        drain_take,
    input logic        hb_event,
    input logic [15:0] hb_event_len,
    input logic        hb_valid,
    input logic        hb_ready,
    input logic        slot_raw,
    input logic        slot_rtx
);

  localparam logic [2:0] TXK_DATA = 3'd1;
  localparam logic [2:0] TXK_RTX = 3'd6;

  wire frame_take = bf_valid && bf_take;
  wire host_take = frame_take && (bf_raw || bf_store);
  wire rtx_take = frame_take && !bf_raw && bf_kind == TXK_RTX;
  wire beat_xfer = bf_beat_valid && bf_beat_ready;

  // Releases seen per session, and the count each prepared or parked frame was picked under
  int rel_count[256];
  int slot_epoch;
  logic [7:0] slot_sess;
  logic slot_dead;
  int park_epoch;
  logic [7:0] park_sess;
  logic park_dead;
  int stream_epoch;
  logic [7:0] stream_sess;
  logic stream_dead;
  wire slot_old = slot_dead || slot_epoch != rel_count[slot_sess] ||
      (srel_valid && srel_session == slot_sess);

  // Hand-backs owed by drained messages
  int drains_open;
  logic [15:0] drain_len;

  // Host message taken and not yet sent
  int msg_pending;
  logic [15:0] msg_len;
  logic msg_raw;

  // Found retransmission answer not yet sent
  logic found_open;
  logic [31:0] found_seq;
  logic [15:0] found_len;

  // Beats of the frame on the stream, from its descriptor
  int frame_beats;
  int beats_sent;
  logic [7:0] last_keep;
  wire [16:0] frame_len = {10'd0, bf_pay_off} + {1'b0, bf_len};
  wire [2:0] last_lanes = 3'(frame_len - 17'd1);

  always_ff @(posedge clk) begin
    if (rst) begin
      msg_pending <= 0;
      found_open  <= 1'b0;
      drains_open <= 0;
      slot_dead   <= 1'b0;
      slot_epoch  <= 0;
      slot_sess   <= '0;
      for (int k = 0; k < 256; k++) rel_count[k] <= 0;
      beats_sent  <= 0;
      frame_beats <= 0;
    end else begin
      msg_pending <= msg_pending + int'(hm_ready) - int'(host_take) - int'(drain_take) + int'(withdraw_host);
      if (hm_ready) begin
        msg_len <= hm_len;
        msg_raw <= hm_raw;
      end

      if (srel_valid) rel_count[srel_session] <= rel_count[srel_session] + 1;
      if (frame_take) begin
        stream_epoch <= slot_epoch;
        stream_sess  <= slot_sess;
        stream_dead  <= slot_dead;
      end
      if (displace) begin
        park_epoch <= slot_epoch;
        park_sess  <= slot_sess;
        park_dead  <= slot_dead;
      end
      if (withdraw_host) begin
        park_epoch <= stream_epoch;
        park_sess  <= stream_sess;
        park_dead  <= stream_dead;
      end
      if (park_resume) begin
        slot_epoch <= park_epoch;
        slot_sess  <= park_sess;
        slot_dead  <= park_dead;
      end
      if (pick_accept) begin
        slot_epoch <= rel_count[pick_session];
        slot_sess  <= pick_session;
        slot_dead  <= pick_dead;
      end
      if (drain_take) begin
        drains_open <= drains_open + 1;
        drain_len   <= msg_len;
      end
      if (hb_event && drains_open != 0) drains_open <= drains_open - 1 + int'(drain_take);

      if (rr_req_valid && rr_req_ready || rtx_take) found_open <= 1'b0;
      if (rr_rsp_valid && rr_rsp_found) begin
        found_open <= 1'b1;
        found_seq  <= rr_rsp_seq;
        found_len  <= rr_rsp_len;
      end

      if (beat_xfer) beats_sent <= beats_sent + 1;
      if (frame_take) begin
        frame_beats <= (int'(frame_len) + 7) / 8;
        last_keep   <= 8'((9'd1 << (int'(last_lanes) + 1)) - 9'd1);
        beats_sent  <= int'(bf_lead);
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // One host message at a time, each sent once with its own length
  a_msg_one: assert property (hm_ready |-> msg_pending == 0);
  a_msg_sent: assert property (host_take |-> msg_pending == 1);
  a_msg_len: assert property (host_take |-> bf_len == msg_len && bf_raw == msg_raw);
  a_msg_rel: assert property (host_take && !bf_raw |-> bf_rel == msg_len && bf_kind == TXK_DATA);

  // No frame picked before its session's release is taken after it, except a raw frame, and a
  // retransmission, which the buffer marks stale from the cycle after the release. A dropped
  // host message is drained instead, and hands back its own length once.
  a_rel_no_take: assert property (frame_take && !slot_raw |-> !slot_old || slot_rtx);
  a_rel_rtx_hold: assert property (frame_take && slot_rtx |-> !(srel_valid && srel_session == slot_sess));
  a_rel_drain_old: assert property (drain_take |-> slot_old && msg_pending == 1 && !msg_raw);
  a_rel_drain_len: assert property (hb_event && drains_open != 0 |-> hb_event_len == drain_len);
  a_rel_hb_kept: assert property (hb_event |-> !hb_valid || hb_ready);

  // A retransmission is sent once for each found answer, with its sequence and length
  a_rtx_found: assert property (rtx_take |-> found_open);
  a_rtx_fields: assert property (rtx_take |-> bf_seq == found_seq && bf_len == found_len);

  // A taken frame is withdrawn only before its first beat, and a host message only into a free park
  a_withdraw_first: assert property (withdraw |-> beats_sent == 0 && !beat_xfer);
  a_withdraw_park: assert property (withdraw_host |-> !displace);

  // Beat count and last keep follow the descriptor
  a_last_at_length: assert property (beat_xfer |-> bf_beat_last == (beats_sent + 1 == frame_beats));
  a_last_keep: assert property (beat_xfer && bf_beat_last |-> bf_beat_keep == last_keep);

endmodule
