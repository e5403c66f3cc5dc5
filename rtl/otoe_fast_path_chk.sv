// Fast-path assertions
module otoe_fast_path_chk #(
    parameter SESSIONS = 64
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        s_trig_valid,
    input wire                        s_trig_accept,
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
    input wire [                 1:0] occ_act_check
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


  // Template writes and descriptors arrive at a pace the store can take
  a_tw_room :
  assert property (@(posedge clk) disable iff (rst) !(tw_valid && tw_pending && !tw_write));
  a_td_idle :
  assert property (@(posedge clk) disable iff (rst) td_valid && td_set_valid |-> !tpl_busy);

  // The frame being loaded holds a slot
  a_act_slot :
  assert property (@(posedge clk) disable iff (rst) act_valid_reg |-> occ_act_check[act_slot_reg]);

endmodule
