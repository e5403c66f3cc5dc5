// Fast-path assertions
module otoe_fast_path_chk #(
    parameter SESSIONS = 64,
    parameter OUTCOME_BOUND = 52
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        s_trig_valid,
    input wire                        s_trig_accept,
    input wire                        s_decide_valid,
    input wire [                 3:0] s_decide_tag,
    input wire                        s_decide_commit,
    input wire [                 3:0] s_trig_reason,
    input wire                        hr_valid,
    input wire                        hr_grant,
    input wire [                 3:0] hr_reason,
    input wire                        m_outcome_valid,
    input wire [                 3:0] m_outcome_tag,
    input wire [                 1:0] occ_reg,
    input wire                        rsv_rel_valid,
    input wire                        done_emit,
    input wire                        fp_end,
    input wire                        rel_valid,
    input wire [$clog2(SESSIONS)-1:0] rel_session,
    input wire [                15:0] rel_len,
    input wire [     SESSIONS*17-1:0] reserved_reg,
    input wire                        add_valid,
    input wire [$clog2(SESSIONS)-1:0] add_session,
    input wire                        drop_valid,
    input wire [$clog2(SESSIONS)-1:0] drop_session,
    input wire                        hrel_valid,
    input wire [$clog2(SESSIONS)-1:0] hrel_session,
    input wire                        srel_valid,
    input wire [$clog2(SESSIONS)-1:0] srel_session,
    input wire [                 1:0] open_reg,
    input wire [$clog2(SESSIONS)-1:0] slot0_session,
    input wire [$clog2(SESSIONS)-1:0] slot1_session,
    input wire                        tw_valid,
    input wire                        tw_pending,
    input wire                        tw_write,
    input wire                        td_valid,
    input wire                        td_set_valid,
    input wire                        tpl_busy,
    input wire                        act_valid_reg,
    input wire                        act_slot_reg,
    input wire [                 1:0] occ_act_check,
    input wire [                 3:0] s_trig_tag,
    input wire [$clog2(SESSIONS)-1:0] m_outcome_session,
    input wire [                 2:0] slot0_gen,
    input wire [                 2:0] slot1_gen,
    input wire [                 2:0] slot0_phase,
    input wire [                 2:0] slot1_phase,
    input wire [                 7:0] slot0_len,
    input wire [                 7:0] slot1_len,
    input wire [$clog2(SESSIONS)-1:0] rsv_rel_session,
    input wire [                15:0] rsv_rel_len,
    input wire [                15:0] add_len,
    input wire                        tx_ready,
    input wire [                 1:0] feed,
    input wire                        out_valid,
    input wire                        out_fp
);

  // Trigger and host answers
  a_accept_valid :
  assert property (@(posedge clk) disable iff (rst)
      s_trig_accept |-> s_trig_valid && s_trig_reason == 4'd0);
  a_refuse_reason :
  assert property (@(posedge clk) disable iff (rst)
      s_trig_valid && !s_trig_accept |-> s_trig_reason != 4'd0);
  a_host_grant :
  assert property (@(posedge clk) disable iff (rst)
      hr_grant |-> hr_valid && !s_trig_accept && hr_reason == 4'd0);

  // Outcomes belong to occupied slots, one a cycle
  a_outcome_slot :
  assert property (@(posedge clk) disable iff (rst) m_outcome_valid |-> occ_reg[m_outcome_tag[0]]);
  a_outcome_one :
  assert property (@(posedge clk) disable iff (rst) !(fp_end && done_emit));
  a_rsv_rel :
  assert property (@(posedge clk) disable iff (rst) rsv_rel_valid == done_emit);

  // Reserved bytes never go below zero
  a_rel_cover :
  assert property (@(posedge clk) disable iff (rst)
      rel_valid |-> reserved_reg[rel_session*17+:17] >= {1'b0, rel_len});

  // A release lands in the next cycle, which is the cycle the session table's
  // credit mirror takes the outcome it belongs to
  logic rel_alone;
  logic rel_check_q;
  logic [$clog2(SESSIONS)-1:0] rel_session_q;
  logic [16:0] rel_expect_q;

  assign rel_alone = rel_valid && !(add_valid && add_session == rel_session) &&
      !(drop_valid && drop_session == rel_session) && !(hrel_valid && hrel_session == rel_session);

  always_ff @(posedge clk) begin
    rel_check_q   <= !rst && rel_alone;
    rel_session_q <= rel_session;
    rel_expect_q  <= reserved_reg[rel_session*17+:17] - {1'b0, rel_len};
  end

  a_rel_lands :
  assert property (@(posedge clk) disable iff (rst)
      rel_check_q |-> reserved_reg[rel_session_q*17+:17] == rel_expect_q);

  // A release closes every open frame of its session in the next cycle
  a_srel_close0 :
  assert property (@(posedge clk) disable iff (rst)
      srel_valid && occ_reg[0] && open_reg[0] && slot0_session == srel_session |=> !open_reg[0]);
  a_srel_close1 :
  assert property (@(posedge clk) disable iff (rst)
      srel_valid && occ_reg[1] && open_reg[1] && slot1_session == srel_session |=> !open_reg[1]);

  // An abort closes an open frame, committed or not
  a_abort_close0 :
  assert property (@(posedge clk) disable iff (rst)
      s_decide_valid && !s_decide_commit && s_decide_tag == {slot0_gen, 1'b0} && occ_reg[0] &&
      open_reg[0] |=> !open_reg[0]);
  a_abort_close1 :
  assert property (@(posedge clk) disable iff (rst)
      s_decide_valid && !s_decide_commit && s_decide_tag == {slot1_gen, 1'b1} && occ_reg[1] &&
      open_reg[1] |=> !open_reg[1]);
  // Template writes and descriptors arrive at a pace the store can take
  a_tw_room :
  assert property (@(posedge clk) disable iff (rst) !(tw_valid && tw_pending && !tw_write));
  a_td_idle :
  assert property (@(posedge clk) disable iff (rst) td_valid && td_set_valid |-> !tpl_busy);

  // Slot ownership
  localparam [2:0] PH_LOAD = 3'd2;
  localparam [2:0] PH_DRAIN = 3'd3;
  localparam [1:0] FEED_BF = 2'd2;
  localparam [1:0] FEED_DROP = 2'd3;

  logic [2:0] slot_gen[2];
  logic [2:0] slot_phase[2];
  logic [7:0] slot_len[2];
  logic [$clog2(SESSIONS)-1:0] slot_session[2];
  logic [1:0] unsent;
  logic [1:0] owned;
  logic out_slot;

  assign slot_gen[0] = slot0_gen;
  assign slot_gen[1] = slot1_gen;
  assign slot_phase[0] = slot0_phase;
  assign slot_phase[1] = slot1_phase;
  assign slot_len[0] = slot0_len;
  assign slot_len[1] = slot1_len;
  assign slot_session[0] = slot0_session;
  assign slot_session[1] = slot1_session;
  assign out_slot = m_outcome_tag[0];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      unsent[k] = occ_reg[k] && slot_phase[k] != PH_LOAD && slot_phase[k] != PH_DRAIN;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      owned <= 2'b00;
    end else begin
      if (m_outcome_valid) owned[out_slot] <= 1'b0;
      if (s_trig_accept) owned[s_trig_tag[0]] <= 1'b1;
    end
  end

  a_accept_free :
  assert property (@(posedge clk) disable iff (rst) s_trig_accept |-> !occ_reg[s_trig_tag[0]]);
  a_slot_owned :
  assert property (@(posedge clk) disable iff (rst) occ_reg == owned);
  a_outcome_frame :
  assert property (@(posedge clk) disable iff (rst)
      m_outcome_valid |-> m_outcome_tag[3:1] == slot_gen[out_slot] &&
      m_outcome_session == slot_session[out_slot]);
  a_outcome_frees :
  assert property (@(posedge clk) disable iff (rst) m_outcome_valid |=> !occ_reg[$past(out_slot)]);

  // A frame that never reached the wire hands its bytes back with its outcome
  a_rsv_rel_unsent :
  assert property (@(posedge clk) disable iff (rst)
      m_outcome_valid |-> rsv_rel_valid == unsent[out_slot]);
  a_rsv_rel_frame :
  assert property (@(posedge clk) disable iff (rst)
      rsv_rel_valid |-> rsv_rel_session == slot_session[out_slot] &&
      rsv_rel_len == {8'd0, slot_len[out_slot]});

  // The counters hold at least the bytes of every unsent frame
  logic held_counted;

  always_comb begin
    held_counted = 1'b1;
    for (int s = 0; s < SESSIONS; s++) begin
      automatic logic [18:0] held = '0;
      automatic logic [18:0] counted = {2'b0, reserved_reg[s*17+:17]};
      for (int k = 0; k < 2; k++) begin
        if (unsent[k] && int'(slot_session[k]) == s) held += slot_len[k];
      end
      if (add_valid && int'(add_session) == s) counted += add_len;
      if (held > counted) held_counted = 1'b0;
    end
  end

  a_held_counted :
  assert property (@(posedge clk) disable iff (rst) held_counted);

  // Outcome bound. An accepted trigger's outcome comes within OUTCOME_BOUND cycles in which
  // the MAC is ready and the output stage neither feeds nor holds a builder frame.
  logic port_ours;
  logic [7:0] age[2];
  int worst;

  assign port_ours = tx_ready && feed != FEED_BF && feed != FEED_DROP && !(out_valid && !out_fp);

  always_ff @(posedge clk) begin
    if (!rst && m_outcome_valid && int'(age[out_slot]) + 1 > worst) begin
      worst <= int'(age[out_slot]) + 1;
    end
    for (int k = 0; k < 2; k++) begin
      if (rst || (s_trig_accept && s_trig_tag[0] == k[0])) begin
        age[k] <= 8'd0;
      end else if (occ_reg[k] && port_ours && age[k] != 8'hff) begin
        age[k] <= age[k] + 8'd1;
      end
    end
  end

  a_outcome_bound0 :
  assert property (@(posedge clk) disable iff (rst) occ_reg[0] |-> age[0] < OUTCOME_BOUND);
  a_outcome_bound1 :
  assert property (@(posedge clk) disable iff (rst) occ_reg[1] |-> age[1] < OUTCOME_BOUND);

  initial worst = 0;

  final begin
    $display("otoe_fast_path_chk %m: longest outcome wait %0d cycles, bound %0d", worst,
             OUTCOME_BOUND);
  end

  // The frame being loaded holds a slot
  a_act_slot :
  assert property (@(posedge clk) disable iff (rst) act_valid_reg |-> occ_act_check[act_slot_reg]);

endmodule
