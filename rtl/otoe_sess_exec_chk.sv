// Checks on the execute stages, bound into otoe_sess_exec
module otoe_sess_exec_chk #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    ex_in_valid,
    ex_in_session,
    ex_in_event,
    ex_out_valid,
    ex_out_session,
    ex_out_rec_wr,
    ex_out_rec,
    ex_out_fx,
    rtq_valid,
    sk_pipe_on,
    rtq_hold,
    cc_rtq_valid,
    sk_rtq_valid,
    valid3_reg,
    exq_count_reg
);

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);

  input logic clk;
  input logic rst;
  input logic ex_in_valid;
  input logic [SID_W-1:0] ex_in_session;
  input logic [EV_W-1:0] ex_in_event;
  input logic ex_out_valid;
  input logic [SID_W-1:0] ex_out_session;
  input logic ex_out_rec_wr;
  input logic [REC_W-1:0] ex_out_rec;
  input logic [FX_W-1:0] ex_out_fx;
  input logic rtq_valid;
  input logic sk_pipe_on;
  input logic rtq_hold;
  input logic cc_rtq_valid;
  input logic [LR_HOLES-1:0] sk_rtq_valid;
  input logic valid3_reg;
  input logic [$clog2(RTQ_EXQ_DEPTH):0] exq_count_reg;

  int errors = 0;

  // Three cycles out of reset before the latency checks hold
  logic [1:0] settle;
  always_ff @(posedge clk) begin
    if (rst) settle <= 2'd0;
    else if (settle != 2'd3) settle <= settle + 2'd1;
  end
  wire ready = (settle == 2'd3);

  wire [EVS_W-1:0] src = ex_in_event[EV_SRC+:EVS_W];
  wire in_rx = ex_in_valid && (src == EVS_RX);
  wire in_reg = ex_in_valid && (src == EVS_REG);
  wire in_tx = ex_in_valid && (src == EVS_TX);
  wire in_host = ex_in_valid && (src == EVS_HOST);

  // Fixed latency and order
  a_latency :
  assert property (@(posedge clk) disable iff (rst) ready |-> (ex_out_valid == $past(ex_in_valid, 3)))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: output valid is not the input valid of 3 cycles before");
  end

  a_session :
  assert property (@(posedge clk) disable iff (rst)
      ready && ex_out_valid |-> (ex_out_session == $past(ex_in_session, 3)))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: output session differs from its event's session");
  end

  a_wr_valid :
  assert property (@(posedge clk) disable iff (rst) ex_out_rec_wr |-> ex_out_valid)
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: record write without a valid result");
  end

  a_quiet :
  assert property (@(posedge clk) disable iff (rst) !ex_out_valid |-> (ex_out_fx == '0))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: side effects without a valid result");
  end

  // Exactly one verdict per receive event, one answer per register request
  a_rxv_one :
  assert property (@(posedge clk) disable iff (rst)
      ready |-> (ex_out_fx[FX_RXV_VALID] == $past(in_rx, 3)))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: receive verdict count differs from receive events");
  end

  a_rs_one :
  assert property (@(posedge clk) disable iff (rst)
      ready |-> (ex_out_fx[FX_RS_VALID] == $past(in_reg, 3)))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: register answer count differs from register requests");
  end

  a_rel_src :
  assert property (@(posedge clk) disable iff (rst)
      ready && ex_out_fx[FX_REL_VALID] |-> $past(in_tx, 3))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: reservation release from an event that is not a transmit outcome");
  end

  a_nsw_src :
  assert property (@(posedge clk) disable iff (rst)
      ready && ex_out_fx[FX_NSW_VALID] |-> $past(in_host || in_tx || in_rx, 3))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: next-sequence write from a timer or register event");
  end

  // Mirror invariants
  a_credit_est :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_valid && (ex_out_fx[FX_MIR_CREDIT+:CREDIT_W] != '0) |-> ex_out_fx[FX_MIR_EST])
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: credit for a session that may not send");
  end

  a_closed_est :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_fx[FX_MIR_CLOSED] |-> !ex_out_fx[FX_MIR_EST])
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: session both CLOSED and established");
  end

  a_rbu_wr :
  assert property (@(posedge clk) disable iff (rst)
      (ex_out_fx[FX_RBU_OP+:RBU_W] != '0) |-> ex_out_rec_wr)
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: retransmission buffer update without a record write");
  end

  a_deliver_len :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_fx[FX_RXV_DELIVER] |-> (ex_out_fx[FX_RXV_LEN+:LEN_W] != '0))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: delivery of zero bytes");
  end

  // A retransmission request leaves one cycle (E1) or three cycles (E3) after its
  // event enters, or waits behind the requests in the queue, one a cycle
  localparam HIST = 4 + RTQ_EXQ_DEPTH;
  logic [HIST-1:0] in_history;
  always_ff @(posedge clk) begin
    if (rst) in_history <= '0;
    else in_history <= {in_history[HIST-2:0], ex_in_valid};
  end
  wire recent_event = (in_history != '0);

  // The request queue never overflows, and no request is decided while it or
  // the scheduler's queue is nearly full
  a_rtq_queue :
  assert property (@(posedge clk) disable iff (rst) exq_count_reg <= RTQ_EXQ_DEPTH)
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: retransmission request queue overflow");
  end

  a_rtq_hold_e1 :
  assert property (@(posedge clk) disable iff (rst) rtq_hold |=> !cc_rtq_valid)
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: E1 request made while requests are held");
  end

  a_rtq_hold_e3 :
  assert property (@(posedge clk) disable iff (rst) rtq_hold && valid3_reg |-> sk_rtq_valid == '0)
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: E3 request made while requests are held");
  end

  a_rtq_order :
  assert property (@(posedge clk) disable iff (rst) sk_rtq_valid[1] |-> sk_rtq_valid[0])
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: second range requested without the first");
  end

  a_rtq_src :
  assert property (@(posedge clk) disable iff (rst) ready && rtq_valid |-> recent_event)
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: retransmission request without an event");
  end

  // Scoreboard of every written record: at most four ranges, each non-empty,
  // at or above snd_una, at or below snd_nxt, in order and neither overlapping nor
  // touching the next
  wire [SEQ_W-1:0] w_una = ex_out_rec[REC_SND_UNA+:SEQ_W];
  wire [SEQ_W-1:0] w_nxt = ex_out_rec[REC_SND_NXT+:SEQ_W];
  wire [2:0] w_n = ex_out_rec[REC_SACK_N+:3];
  logic sb_ok;

  always_comb begin
    logic [SEQ_W-1:0] l, r, prev_r, flight;
    sb_ok = (w_n <= 3'd4);
    flight = w_nxt - w_una;
    prev_r = '0;
    for (int k = 0; k < 4; k++) begin
      l = ex_out_rec[REC_SACK+64*k+:SEQ_W] - w_una;
      r = ex_out_rec[REC_SACK+64*k+32+:SEQ_W] - w_una;
      if (k < w_n) begin
        if (!(l < r) || r > flight) sb_ok = 1'b0;
        if (k > 0 && !(prev_r < l)) sb_ok = 1'b0;
        prev_r = r;
      end
    end
  end

  a_scoreboard :
  assert property (@(posedge clk) disable iff (rst) ex_out_rec_wr |-> sb_ok)
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: scoreboard of session %0d is not ordered, disjoint and above snd_una (%0d ranges, una %h nxt %h, %h)",
             ex_out_session, w_n, w_una, w_nxt, ex_out_rec[REC_SACK+:256]);
  end

  // pipe is kept only in loss recovery
  a_pipe_recovery :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_rec_wr && (ex_out_rec[REC_PIPE+:SEQ_W] != '0) |->
      (ex_out_rec[REC_IN_RECOVERY] || ex_out_rec[REC_LR_GBN]))
  else begin
    errors++;
    $display("ERROR otoe_sess_exec_chk: pipe kept outside loss recovery");
  end

  // Credit of a write-back within the window and cwnd less flight, or pipe in SACK recovery
  logic pipe_on_reg;
  logic [SEQ_W-1:0] cr_flight;
  logic [SEQ_W-1:0] cr_used;
  logic [SEQ_W+1:0] cr_wnd_left;
  logic [SEQ_W+1:0] cr_cwnd_left;
  logic [CREDIT_W-1:0] cr_credit;
  logic cr_may_send;

  always_ff @(posedge clk) pipe_on_reg <= sk_pipe_on;

  always_comb begin
    cr_credit = ex_out_fx[FX_MIR_CREDIT+:CREDIT_W];
    cr_flight = ex_out_rec[REC_SND_NXT+:SEQ_W] - ex_out_rec[REC_SND_UNA+:SEQ_W];
    cr_used = pipe_on_reg ? ex_out_rec[REC_PIPE+:SEQ_W] : cr_flight;
    cr_wnd_left = {2'b0, ex_out_rec[REC_SND_WND+:SEQ_W]} - {2'b0, cr_flight} -
        {{(SEQ_W + 2 - CREDIT_W) {1'b0}}, cr_credit};
    cr_cwnd_left = {2'b0, ex_out_rec[REC_CWND+:SEQ_W]} - {2'b0, cr_used} -
        {{(SEQ_W + 2 - CREDIT_W) {1'b0}}, cr_credit};
    cr_may_send = ex_out_rec[REC_STATE+:ST_W] == ST_ESTABLISHED ||
        ex_out_rec[REC_STATE+:ST_W] == ST_CLOSE_WAIT;
  end

  a_credit_wnd :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_valid && ex_out_rec_wr && cr_credit != '0 |-> !cr_wnd_left[SEQ_W+1]);
  a_credit_cwnd :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_valid && ex_out_rec_wr && cr_credit != '0 |-> !cr_cwnd_left[SEQ_W+1]);
  a_credit_closed :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_valid && ex_out_rec_wr && !cr_may_send |-> cr_credit == '0);

  // Released bytes reach the credit mirror in the same write-back
  a_rel_mirror :
  assert property (@(posedge clk) disable iff (rst)
      ex_out_valid && ex_out_fx[FX_REL_VALID] |-> ex_out_rec_wr);

endmodule
