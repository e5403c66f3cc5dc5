// Cover points of the execute stages: lifecycle, RST checks, sequence and timestamp wrap

module otoe_sess_exec_cover (
    clk,
    rst,
    ex_in_valid,
    ex_in_event,
    ex_in_rec,
    ex_out_valid,
    ex_out_rec_wr,
    ex_out_rec,
    ts_now
);

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  input logic clk;
  input logic rst;
  input logic ex_in_valid;
  input logic [EV_W-1:0] ex_in_event;
  input logic [REC_W-1:0] ex_in_rec;
  input logic ex_out_valid;
  input logic ex_out_rec_wr;
  input logic [REC_W-1:0] ex_out_rec;
  input logic [TS_W-1:0] ts_now;

  // Received segment and the record it meets
  wire [RXE_W-1:0] body = ex_in_event[EV_BODY+:RXE_W];
  wire rx = ex_in_valid && ex_in_event[EV_SRC+:EVS_W] == EVS_RX;
  wire [7:0] flags = body[RXE_FLAGS+:8];
  wire [SEQ_W-1:0] seq = body[RXE_SEQ+:SEQ_W];
  wire [SEQ_W-1:0] ack = body[RXE_ACK+:SEQ_W];
  wire [LEN_W-1:0] plen = body[RXE_PLEN+:LEN_W];
  wire [TS_W-1:0] tsval = body[RXE_TSVAL+:TS_W];
  wire [ST_W-1:0] state = ex_in_rec[REC_STATE+:ST_W];
  wire [SEQ_W-1:0] rcv_nxt = ex_in_rec[REC_RCV_NXT+:SEQ_W];
  wire [SEQ_W-1:0] rcv_adv = ex_in_rec[REC_RCV_ADV+:SEQ_W];
  wire [SEQ_W-1:0] snd_nxt = ex_in_rec[REC_SND_NXT+:SEQ_W];
  wire [TS_W-1:0] ts_recent = ex_in_rec[REC_TS_RECENT+:TS_W];
  wire [SEQ_W-1:0] offset = seq - rcv_nxt;
  wire [SEQ_W-1:0] window = rcv_adv - rcv_nxt;
  wire [SEQ_W-1:0] ts_ahead = tsval - ts_recent;
  wire paws_on = rx && ex_in_rec[REC_TS_OK] && body[RXE_TS_V] && state != ST_CLOSED &&
                 state != ST_SYN_SENT;

  // Position of a segment against the receive window: below, at rcv_nxt, inside, above
  wire [1:0] position = offset[SEQ_W-1] ? 2'd0 : (offset == 0 ? 2'd1 : (offset < window ? 2'd2 : 2'd3));

  // Record written back
  wire [ST_W-1:0] out_state = ex_out_rec[REC_STATE+:ST_W];
  wire [SEQ_W-1:0] out_una = ex_out_rec[REC_SND_UNA+:SEQ_W];
  wire [SEQ_W-1:0] out_nxt = ex_out_rec[REC_SND_NXT+:SEQ_W];
  wire wrote = ex_out_valid && ex_out_rec_wr;

  // State each event met, carried for the three cycles of E1 to E3
  logic [ST_W-1:0] state_pipe[3];
  logic [TS_W-1:0] ts_prev;
  always_ff @(posedge clk) begin
    ts_prev <= ts_now;
    state_pipe[0] <= state;
    state_pipe[1] <= state_pipe[0];
    state_pipe[2] <= state_pipe[1];
  end
  wire [ST_W-1:0] state_before = state_pipe[2];

  // Lifecycle table, by the state before and after
  covergroup cg_lifecycle with function sample (logic [7:0] transition);
    option.per_instance = 0;
    cp_transition: coverpoint transition {
      bins closed_syn_sent = {8'h01};
      bins syn_sent_established = {8'h12};
      bins syn_sent_closed = {8'h10};
      bins established_fin_wait_1 = {8'h23};
      bins established_close_wait = {8'h27};
      bins established_closed = {8'h20};
      bins fin_wait_1_fin_wait_2 = {8'h34};
      bins fin_wait_1_closing = {8'h35};
      bins fin_wait_1_time_wait = {8'h36};
      bins fin_wait_1_closed = {8'h30};
      bins fin_wait_2_time_wait = {8'h46};
      bins fin_wait_2_closed = {8'h40};
      bins closing_time_wait = {8'h56};
      bins closing_closed = {8'h50};
      bins time_wait_closed = {8'h60};
      bins close_wait_last_ack = {8'h78};
      bins close_wait_closed = {8'h70};
      bins last_ack_closed = {8'h80};
    }
  endgroup
  cg_lifecycle u_lifecycle = new;

  // Sampled with the pair as the argument. With a clocking event the
  // simulator read the coverpoint after the edge's updates, which paired the
  // written state with the next cycle's state_pipe and record.
  always_ff @(posedge clk)
    if (!rst && wrote && state_before != out_state) u_lifecycle.sample({state_before, out_state});

  c_time_wait_fin_again:
  cover property (@(posedge clk) disable iff (rst) rx && state == ST_TIME_WAIT && flags[TCPF_FIN]);

  // RST below, at, inside and above the window in the synchronized states
  wire [1:0] rst_state = state == ST_ESTABLISHED ? 2'd0 : (state == ST_FIN_WAIT_2 ? 2'd1 :
                                                         (state == ST_TIME_WAIT ? 2'd2 : 2'd3));
  covergroup cg_rst_window with function sample (logic [1:0] rst_state, logic [1:0] position);
    option.per_instance = 0;
    cp_state: coverpoint rst_state {
      bins established = {2'd0};
      bins fin_wait_2 = {2'd1};
      bins time_wait = {2'd2};
    }
    cp_position: coverpoint position {
      bins below = {2'd0};
      bins at = {2'd1};
      bins within_window = {2'd2};
      bins above = {2'd3};
    }
    x_state_position: cross cp_state, cp_position;
  endgroup
  cg_rst_window u_rst_window = new;

  always_ff @(posedge clk)
    if (!rst && rx && flags[TCPF_RST] && rst_state != 2'd3) u_rst_window.sample(rst_state, position);

  // RST in SYN_SENT, with and without the ACK of the SYN
  c_rst_syn_sent_acked:
  cover property (@(posedge clk) disable iff (rst)
    rx && state == ST_SYN_SENT && flags[TCPF_RST] && flags[TCPF_ACK] && ack == snd_nxt);
  c_rst_syn_sent_unacked:
  cover property (@(posedge clk) disable iff (rst)
    rx && state == ST_SYN_SENT && flags[TCPF_RST] && !(flags[TCPF_ACK] && ack == snd_nxt));

  // Received data against rcv_nxt
  c_rx_out_of_order:
  cover property (@(posedge clk) disable iff (rst)
    rx && state == ST_ESTABLISHED && plen != 0 && position >= 2'd2);
  c_rx_overlap:
  cover property (@(posedge clk) disable iff (rst)
    rx && state == ST_ESTABLISHED && plen != 0 && offset[SEQ_W-1] && (rcv_nxt - seq) < {16'd0, plen});

  // Sequence space in flight across 2^32 with window scale 14
  c_seq_wrap_ws14:
  cover property (@(posedge clk) disable iff (rst)
    wrote && out_state == ST_ESTABLISHED && out_una > out_nxt &&
    (ex_out_rec[REC_SND_SCALE+:4] == 4'd14 || ex_out_rec[REC_RCV_SCALE+:4] == 4'd14));

  // PAWS across the wrap of the peer's timestamp clock: a newer TSval below TS.Recent,
  // and an older one above it
  c_paws_newer_across_wrap:
  cover property (@(posedge clk) disable iff (rst)
    paws_on && tsval < ts_recent && ts_ahead != 0 && !ts_ahead[TS_W-1]);
  c_paws_older_across_wrap:
  cover property (@(posedge clk) disable iff (rst) paws_on && tsval > ts_recent && ts_ahead[TS_W-1]);

  // The engine's timestamp clock wraps
  c_ts_clock_wrap: cover property (@(posedge clk) disable iff (rst) ts_now < ts_prev);
endmodule
