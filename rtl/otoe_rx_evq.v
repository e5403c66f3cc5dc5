// Receive event queue of rx parse
// Holds a few receive events for the pipeline and offers them at least eight
// cycles apart. The gap runs from the start of an offer, so a wait for ready
// eats into the next gap and back-to-back minimum frames keep their pace.
// An early event may follow a late one without the gap, because the late event
// already waited for its frame's verdict and the early frame behind it ended at
// least eight cycles after that frame. This keeps a duplicate ACK behind a data
// segment within the retransmission budget.
// With the pipeline's wait of at most three cycles the queue never holds more
// than two events, so four entries leave two spare.
module otoe_rx_evq #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    push,
    push_session,
    push_data,
    push_late,
    count,
    rxe_valid,
    rxe_ready,
    rxe_session,
    rxe_data
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam EVQ_DEPTH = 4;
  localparam EVQ_AW = 2;
  localparam EVQ_W = RXE_W + SID_W + 1;
  localparam RXE_GAP = 3'd7;

  input wire clk;
  input wire rst;
  input wire push;
  input wire [SID_W-1:0] push_session;
  input wire [RXE_W-1:0] push_data;
  input wire push_late;
  output wire [EVQ_AW:0] count;
  output wire rxe_valid;
  input wire rxe_ready;
  output wire [SID_W-1:0] rxe_session;
  output wire [RXE_W-1:0] rxe_data;

  reg [EVQ_DEPTH*EVQ_W-1:0] evq_reg;
  reg [EVQ_DEPTH*EVQ_W-1:0] evq_next;
  reg [EVQ_AW-1:0] head_reg;
  reg [EVQ_AW-1:0] head_next;
  reg [EVQ_AW-1:0] tail_reg;
  reg [EVQ_AW-1:0] tail_next;
  reg [EVQ_AW:0] count_reg;
  reg [EVQ_AW:0] count_next;
  reg [2:0] gap_reg;
  reg [2:0] gap_next;
  reg offer_reg;
  reg offer_next;
  reg after_late_reg;
  reg after_late_next;

  wire [EVQ_W-1:0] evq_head = evq_reg[head_reg*EVQ_W+:EVQ_W];
  wire head_late = evq_head[EVQ_W-1];
  wire gap_free = (gap_reg == 3'd0) || (after_late_reg && !head_late);
  wire out_valid = (count_reg != {(EVQ_AW + 1) {1'b0}}) && (offer_reg || gap_free);
  wire pop = out_valid && rxe_ready;

  always @* begin
    evq_next  = evq_reg;
    head_next = head_reg;
    tail_next = tail_reg;
    gap_next  = (gap_reg != 3'd0) ? gap_reg - 3'd1 : 3'd0;
    if (push) begin
      evq_next[tail_reg*EVQ_W+:EVQ_W] = {push_late, push_session, push_data};
      tail_next = tail_reg + 1'b1;
    end
    offer_next = out_valid && !rxe_ready;
    after_late_next = after_late_reg;
    if (out_valid && !offer_reg) begin
      gap_next = RXE_GAP;
      after_late_next = head_late;
    end
    if (pop) begin
      head_next = head_reg + 1'b1;
    end
    count_next = count_reg + {{EVQ_AW{1'b0}}, push} - {{EVQ_AW{1'b0}}, pop};
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {EVQ_AW{1'b0}};
      tail_reg  <= {EVQ_AW{1'b0}};
      count_reg <= {(EVQ_AW + 1) {1'b0}};
      gap_reg   <= 3'd0;
      offer_reg <= 1'b0;
      after_late_reg <= 1'b0;
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
      gap_reg   <= gap_next;
      offer_reg <= offer_next;
      after_late_reg <= after_late_next;
    end
    evq_reg <= evq_next;
  end

  assign count = count_reg;
  assign rxe_valid = out_valid;
  assign rxe_data = evq_head[RXE_W-1:0];
  assign rxe_session = evq_head[RXE_W+:SID_W];

endmodule
