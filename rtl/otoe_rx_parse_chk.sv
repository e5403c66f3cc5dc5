// rx parse assertions, bound into otoe_rx_parse
// The order and session hold checks run only with ORDER_CHECKS set, since a bind without
// the ports from order_en on leaves them undriven. The late header check likewise needs
// HEADER_CHECKS and late_here.
module otoe_rx_parse_chk #(
    parameter int SESSIONS = 64,
    parameter bit ORDER_CHECKS = 1'b0,
    parameter bit HEADER_CHECKS = 1'b0
) (
    clk,
    rst,
    init_done,
    s_axis_rx_tready,
    rxe_valid,
    rxe_ready,
    rxe_session,
    rxe_data,
    pb_frame_start,
    pbw_valid,
    pbw_keep,
    pfd_valid,
    evq_count,
    eval,
    decide,
    decide_tag,
    decide_poff,
    rd_valid,
    rd_tag,
    rd_beat,
    pv_fresh,
    pv_tag,
    pv_beat,
    opt_done,
    tcp_here,
    cand,
    order_en,
    in_last,
    early_push,
    late_push,
    rxd_valid,
    rxd_session,
    late_here,
    rxa_look,
    rxa_look_session,
    rxa_valid,
    cam_sid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SID_W = $clog2(SESSIONS);
  localparam int EVQ_DEPTH = 4;

  input logic clk;
  input logic rst;
  input logic init_done;
  input logic s_axis_rx_tready;
  input logic rxe_valid;
  input logic rxe_ready;
  input logic [SID_W-1:0] rxe_session;
  input logic [RXE_W-1:0] rxe_data;
  input logic pb_frame_start;
  input logic pbw_valid;
  input logic [7:0] pbw_keep;
  input logic pfd_valid;
  input logic [2:0] evq_count;
  input logic eval;
  input logic decide;
  input logic [2:0] decide_tag;
  input logic [7:0] decide_poff;
  input logic rd_valid;
  input logic [2:0] rd_tag;
  input logic [7:0] rd_beat;
  input logic pv_fresh;
  input logic [2:0] pv_tag;
  input logic [7:0] pv_beat;
  input logic opt_done;
  input logic tcp_here;
  input logic cand;
  input logic order_en;
  input logic in_last;
  input logic early_push;
  input logic late_push;
  input logic rxd_valid;
  input logic [SID_W-1:0] rxd_session;
  input logic late_here;
  input logic rxa_look;
  input logic [SID_W-1:0] rxa_look_session;
  input logic rxa_valid;
  input logic [SID_W-1:0] cam_sid;

  // Failures are counted for the unit testbench's verdict and stop any other run
  int unsigned fail_count = 0;

  function automatic void fail(input string what);
    fail_count++;
    $display("%t %m: assertion failed: %s", $time, what);
    $error("%m: %s", what);
  endfunction

  logic [SID_W+RXE_W-1:0] rxe_last;

  always_ff @(posedge clk) begin
    rxe_last <= {rxe_session, rxe_data};
  end

  a_tready :
  assert property (@(posedge clk) s_axis_rx_tready == init_done)
  else fail("tready differs from init_done");

  a_rxe_hold :
  assert property (@(posedge clk) disable iff (rst)
      rxe_valid && !rxe_ready |=> rxe_valid && {rxe_session, rxe_data} == rxe_last)
  else fail("rxe valid dropped or event changed before ready");

  // An offer starts in a cycle with valid that does not continue a waiting one
  logic rxe_waiting;
  logic [3:0] since_offer;
  wire rxe_offer = rxe_valid && !rxe_waiting;

  always_ff @(posedge clk) begin
    if (rst) begin
      rxe_waiting <= 1'b0;
      since_offer <= 4'd15;
    end else begin
      rxe_waiting <= rxe_valid && !rxe_ready;
      if (rxe_offer) since_offer <= 4'd1;
      else if (since_offer != 4'd15) since_offer <= since_offer + 4'd1;
    end
  end

  // Late flag of every queued event, in push order, and of the event last offered
  logic [EVQ_DEPTH-1:0] late_q;
  logic [2:0] late_n;
  logic last_offer_late;
  wire rxe_take = rxe_valid && rxe_ready;
  wire ev_push_any = early_push || late_push;

  always_ff @(posedge clk) begin
    if (rst) begin
      late_n <= '0;
      last_offer_late <= 1'b0;
    end else begin
      if (rxe_offer) last_offer_late <= late_q[0];
      case ({ev_push_any, rxe_take})
        2'b10: begin
          late_q[late_n[1:0]] <= late_push;
          late_n <= late_n + 1'b1;
        end
        2'b01: begin
          late_q <= late_q >> 1;
          late_n <= late_n - 1'b1;
        end
        2'b11: begin
          late_q <= late_q >> 1;
          late_q[late_n[1:0]-1'b1] <= late_push;
        end
        default: ;
      endcase
    end
  end

  // Only an early event right behind a late one may come sooner
  a_rxe_spacing :
  assert property (@(posedge clk) disable iff (rst)
      rxe_offer |-> since_offer >= 4'd8 || (!late_q[0] && last_offer_late))
  else fail("receive events offered closer than eight cycles");

  a_evq_bound :
  assert property (@(posedge clk) disable iff (rst) evq_count <= EVQ_DEPTH)
  else fail("event queue overflow");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst)
      pbw_valid |-> pbw_keep != 8'h00 && ((pbw_keep + 8'h01) & pbw_keep) == 8'h00)
  else fail("pbw_keep not contiguous from lane 0");

  a_start_with_word :
  assert property (@(posedge clk) disable iff (rst) pb_frame_start |-> pbw_valid)
  else fail("frame start without a word");

  a_pfd_between_frames :
  assert property (@(posedge clk) disable iff (rst) pfd_valid && pbw_valid |-> pb_frame_start)
  else fail("frame descriptor inside a frame");

  // The payload decision lands before the delayed beats of its frame reach the payload
  a_decision_in_time :
  assert property (@(posedge clk) disable iff (rst)
      decide |-> !(rd_valid && rd_tag == decide_tag && rd_beat > {3'd0, decide_poff[7:3]}) &&
      !(pv_fresh && pv_tag == decide_tag && pv_beat >= {3'd0, decide_poff[7:3]}))
  else fail("payload decision later than the payload");

  // A matched segment has its TCP header and options parsed at the verdict
  a_tcp_ready_at_eval :
  assert property (@(posedge clk) disable iff (rst) eval && cand |-> tcp_here && opt_done)
  else fail("TCP header or options not ready at the frame verdict");

  // Frame order of events
  // An early event can be decided one cycle after its last beat, while a late one goes
  // into the queue ten cycles after its own. With frames of eight beats the early event
  // of a frame could then pass the late event of the frame before, which rx parse stops
  // by holding the early one while that frame is matched and undecided. We number the
  // frames by their last beat and check that each offered event names a newer frame than
  // the one before.
  int unsigned frames_in;
  int unsigned last_frame;
  bit any_event;
  int unsigned offer_frame;

  always_comb begin
    offer_frame = frames_in - 1 - ((frames_in - 1 - 32'(rxe_data[RXE_TAG+:RX_TAG_W])) % 8);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frames_in <= 0;
      any_event <= 1'b0;
      last_frame <= 0;
    end else begin
      if (in_last) frames_in <= frames_in + 1;
      if (ORDER_CHECKS && order_en && rxe_offer) begin
        if (frames_in == 0) fail("receive event before any frame ended");
        else if (any_event && offer_frame <= last_frame)
          fail($sformatf("event of frame %0d offered after frame %0d", offer_frame, last_frame));
        any_event  <= 1'b1;
        last_frame <= offer_frame;
      end
    end
  end

  a_one_push :
  assert property (@(posedge clk) disable iff (rst)
      ORDER_CHECKS && order_en |-> !(early_push && late_push))
  else fail("early and late event pushed in one cycle");

  // The session hold covers every offered event
  a_rxd_covers :
  assert property (@(posedge clk) disable iff (rst)
      ORDER_CHECKS && order_en && rxe_valid |-> rxd_valid && rxd_session == rxe_session)
  else fail("receive event offered without its session held");

  // A late event finds its frame's header in the registers or in the copy
  a_late_header :
  assert property (@(posedge clk) disable iff (rst)
      HEADER_CHECKS && late_push |-> late_here)
  else fail("late event pushed without its frame's header");

  // The builder hold compares a preview with the row read in the cycle before, so that
  // read must have been of the previewed frame's session
  a_preview_row :
  assert property (@(posedge clk) disable iff (rst)
      rxa_valid |-> $past(rxa_look) && $past(rxa_look_session) == cam_sid)
  else fail("ACK preview without a read of its session's row in the cycle before");

endmodule
