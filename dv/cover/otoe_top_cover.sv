// Cover points of the whole engine: reset in traffic, receive bursts, frames met on the wire

module otoe_top_cover #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    tx_valid,
    tx_ready,
    tx_last,
    rx_valid,
    rx_ready,
    rx_last,
    ar_fire,
    r_last_fire,
    aw_fire,
    b_fire,
    ex_in_valid,
    ex_in_session,
    ex_in_event,
    wire_fp,
    wire_fp_session,
    wire_kind,
    wire_session,
    wire_seq,
    wire_len,
    irq_rq_event,
    irq_rq_masked
);

`include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);

  input logic clk;
  input logic rst;
  input logic tx_valid;
  input logic tx_ready;
  input logic tx_last;
  input logic rx_valid;
  input logic rx_ready;
  input logic rx_last;
  input logic ar_fire;
  input logic r_last_fire;
  input logic aw_fire;
  input logic b_fire;
  input logic ex_in_valid;
  input logic [SID_W-1:0] ex_in_session;
  input logic [EV_W-1:0] ex_in_event;
  input logic wire_fp;
  input logic [SID_W-1:0] wire_fp_session;
  input logic [TXK_W-1:0] wire_kind;
  input logic [SID_W-1:0] wire_session;
  input logic [SEQ_W-1:0] wire_seq;
  input logic [LEN_W-1:0] wire_len;
  input logic irq_rq_event;
  input logic irq_rq_masked;

  // Frames and bursts in progress, kept through the first reset cycle
  logic rst_prev;
  logic tx_mid_reg;
  logic rx_mid_reg;
  logic [7:0] reads_reg;
  logic [7:0] writes_reg;
  logic [3:0] rx_beats_reg;
  logic [3:0] rx_gap_reg;
  logic short_prev_reg;
  logic b2b_reg;
  logic [SID_W-1:0] ack_session_reg;
  logic [4:0] ack_run_reg;

  wire [RXE_W-1:0] body = ex_in_event[EV_BODY+:RXE_W];
  wire rx_event = ex_in_valid && ex_in_event[EV_SRC+:EVS_W] == EVS_RX;
  wire [7:0] flags = body[RXE_FLAGS+:8];
  wire pure_ack = rx_event && flags == 8'h10 && body[RXE_PLEN+:LEN_W] == 0;
  wire rx_end = rx_valid && rx_ready && rx_last;

  always_ff @(posedge clk) begin
    rst_prev <= rst;
    if (rst && rst_prev) begin
      tx_mid_reg     <= 1'b0;
      rx_mid_reg     <= 1'b0;
      reads_reg      <= 8'd0;
      writes_reg     <= 8'd0;
      rx_beats_reg   <= 4'd0;
      rx_gap_reg     <= 4'hf;
      short_prev_reg <= 1'b0;
      b2b_reg        <= 1'b0;
      ack_run_reg    <= 5'd0;
    end else begin
      if (tx_valid && tx_ready) tx_mid_reg <= !tx_last;
      if (rx_valid && rx_ready) rx_mid_reg <= !rx_last;
      reads_reg  <= reads_reg + {7'd0, ar_fire} - {7'd0, r_last_fire};
      writes_reg <= writes_reg + {7'd0, aw_fire} - {7'd0, b_fire};

      // Length of each received frame, and whether it follows a short one within 4 cycles
      if (rx_valid && rx_ready) rx_beats_reg <= rx_last ? 4'd0 : (rx_beats_reg == 4'hf ? 4'hf : rx_beats_reg + 4'd1);
      if (rx_valid && rx_ready && !rx_mid_reg) b2b_reg <= short_prev_reg && rx_gap_reg <= 4'd4;
      if (rx_end) begin
        short_prev_reg <= rx_beats_reg <= 4'd7;
        rx_gap_reg <= 4'd0;
      end else if (rx_gap_reg != 4'hf) begin
        rx_gap_reg <= rx_gap_reg + 4'd1;
      end

      // Runs of pure ACKs of one session
      if (pure_ack) begin
        ack_session_reg <= ex_in_session;
        ack_run_reg <= (ex_in_session == ack_session_reg && ack_run_reg != 5'h1f) ? ack_run_reg + 5'd1 : 5'd1;
      end else if (rx_event) begin
        ack_run_reg <= 5'd0;
      end
    end
  end

  // Reset while frames are on both MAC ports and AXI4 bursts are outstanding
  c_reset_in_traffic:
  cover property (@(posedge clk)
    rst && !rst_prev && tx_mid_reg && rx_mid_reg && (reads_reg != 0 || writes_reg != 0));

  // Back-to-back frames of at most 64 bytes, and runs of 8 ACKs of one session
  c_rx_short_back_to_back:
  cover property (@(posedge clk) disable iff (rst)
    rx_end && rx_beats_reg <= 4'd7 && b2b_reg);
  c_rx_ack_run: cover property (@(posedge clk) disable iff (rst) pure_ack && ack_run_reg >= 5'd7);

  // An ACK or an RST of the session whose fast-path frame is on the wire
  wire spec_on_wire = tx_valid && wire_fp && wire_fp_session == ex_in_session;
  c_ack_during_fast_path_frame:
  cover property (@(posedge clk) disable iff (rst)
    rx_event && spec_on_wire && flags[TCPF_ACK] && !flags[TCPF_RST]);
  c_rst_during_fast_path_frame:
  cover property (@(posedge clk) disable iff (rst) rx_event && spec_on_wire && flags[TCPF_RST]);

  // A SACK block over bytes of the retransmission on the wire
  function automatic logic sack_covers(input logic [RXE_W-1:0] event_body,
                                       input logic [SEQ_W-1:0] seq, input logic [LEN_W-1:0] len);
    logic [SEQ_W-1:0] left, right;
    sack_covers = 1'b0;
    for (int i = 0; i < 4; i++) begin
      left  = event_body[RXE_SACK+i*2*SEQ_W+:SEQ_W];
      right = event_body[RXE_SACK+i*2*SEQ_W+SEQ_W+:SEQ_W];
      if (i < event_body[RXE_SACK_N+:3] && $signed(left - (seq + {16'd0, len})) < 0 &&
          $signed(right - seq) > 0) begin
        sack_covers = 1'b1;
      end
    end
  endfunction
  c_sack_over_retransmission:
  cover property (@(posedge clk) disable iff (rst)
    rx_event && tx_valid && !wire_fp && wire_kind == TXK_RTX && wire_session == ex_in_session &&
    sack_covers(body, wire_seq, wire_len));

  // A receive record with its interrupt masked
  c_irq_masked: cover property (@(posedge clk) disable iff (rst) irq_rq_event && irq_rq_masked);
endmodule
