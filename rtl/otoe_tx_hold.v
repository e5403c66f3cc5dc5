// Builder hold for ACKs that may reveal a loss.
// rx parse previews every matched segment's ACK number in the cycle of the beat that
// completes it, and we compare it in that cycle with a copy of the session's snd_una,
// outstanding data and recovery state that follows the execute output. A duplicate-ACK
// candidate, a segment with SACK blocks or any segment of a session in recovery holds new
// builder frames from the preview, or from its last beat when it carries payload, until
// its decision has surely left the execute stages.
module otoe_tx_hold #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    rxa_look,
    rxa_look_session,
    rxa_valid,
    rxa_ack,
    rxa_doff,
    rxa_pure,
    rxa_ended,
    rxa_end,
    rx_port_last,
    ex_out_valid,
    ex_out_session,
    ex_out_rec_wr,
    ex_out_rec,
    bld_offer,
    bld_start,
    bhold
);

  /* verilator lint_off UNUSEDPARAM */
  `include "otoe_defs.vh"
  `include "otoe_rec.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SID_W = $clog2(SESSIONS);

  // A receive event is accepted at most 14 cycles after its frame's last beat, and its
  // requests leave with the execute output, 2 + EXEC_LAT cycles after that
  localparam RX_ACCEPT_MAX = 14;
  localparam HOLD_CYCLES = RX_ACCEPT_MAX + 2 + EXEC_LAT + 1;
  localparam HOLD_MAX = 64;
  localparam TIMER_W = $clog2(HOLD_CYCLES + 1);
  localparam RUN_W = $clog2(HOLD_MAX + 1);

  // Row fields
  localparam ROW_UNA = 0;
  localparam ROW_FLIGHT = SEQ_W;
  localparam ROW_RECOVERY = SEQ_W + 1;
  localparam ROW_SACK = SEQ_W + 2;
  localparam ROW_TS = SEQ_W + 3;
  localparam ROW_W = SEQ_W + 4;

  input wire clk;
  input wire rst;

  // ACK preview from rx parse
  input wire rxa_look;
  input wire [SID_W-1:0] rxa_look_session;
  input wire rxa_valid;
  input wire [SEQ_W-1:0] rxa_ack;
  input wire [3:0] rxa_doff;
  input wire rxa_pure;
  input wire rxa_ended;
  input wire rxa_end;

  // Last beat taken at the receive port, a cycle before rx parse sees it
  input wire rx_port_last;

  // Execute output
  input wire ex_out_valid;
  input wire [SID_W-1:0] ex_out_session;
  input wire ex_out_rec_wr;
  // Only the send state and the option bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REC_W-1:0] ex_out_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // Builder frames other than retransmissions
  input wire bld_offer;
  input wire bld_start;

  output wire bhold;

  // Send state per session
  wire [ROW_W-1:0] row_wdata;
  wire [ROW_W-1:0] row;

  assign row_wdata[ROW_UNA+:SEQ_W] = ex_out_rec[REC_SND_UNA+:SEQ_W];
  assign row_wdata[ROW_FLIGHT] = ex_out_rec[REC_SND_NXT+:SEQ_W] != ex_out_rec[REC_SND_UNA+:SEQ_W];
  assign row_wdata[ROW_RECOVERY] = ex_out_rec[REC_IN_RECOVERY] || ex_out_rec[REC_LR_GBN];
  assign row_wdata[ROW_SACK] = ex_out_rec[REC_SACK_OK];
  assign row_wdata[ROW_TS] = ex_out_rec[REC_TS_OK];

  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(ROW_W)
  ) u_row_ram (
      .clk  (clk),
      .wen  (ex_out_valid && ex_out_rec_wr),
      .waddr(ex_out_session),
      .wdata(row_wdata),
      .ren  (rxa_look),
      .raddr(rxa_look_session),
      .rdata(row)
  );

  // Candidate test
  // Options beyond the timestamp layout mean SACK blocks on a session that agreed to them.
  wire [3:0] doff_plain = row[ROW_TS] ? 4'd8 : 4'd5;
  wire dup_cand = rxa_pure && row[ROW_FLIGHT] && (rxa_ack == row[ROW_UNA+:SEQ_W]);
  wire sack_cand = row[ROW_SACK] && (rxa_doff > doff_plain);
  wire cand = rxa_valid && (dup_cand || sack_cand || row[ROW_RECOVERY]);

  reg cand_reg;
  reg cand_ended_reg;
  reg cand_pure_reg;
  reg pend_reg;
  reg pend_next;
  reg pend_pure_reg;
  reg pend_pure_next;
  reg [TIMER_W-1:0] timer_reg;
  reg [TIMER_W-1:0] timer_next;
  reg [RUN_W-1:0] run_reg;
  reg [RUN_W-1:0] run_next;
  reg lift_reg;
  reg lift_next;

  // Arming
  // The timer starts at the last beat, so a segment with payload holds nothing while it
  // is received. A pure ACK also holds from its preview to its last beat. A candidate
  // holds in its own preview cycle, straight from the compare, because a pure ACK can be
  // previewed as late as the cycle of its last beat, and a first beat loaded then would be
  // presented after the ACK.
  wire arm = (cand_reg && (cand_ended_reg || rxa_end)) || (pend_reg && rxa_end);

  // Candidates past their last beat
  // A first beat loaded in a cycle is presented in the next, so the hold must be up from
  // the cycle in which the port takes the candidate's last beat. rx parse sees that beat
  // a cycle later, so we take it from the port, and hold in the arming cycle as well.
  wire port_end = rx_port_last && (cand || cand_reg || pend_reg);
  wire hold_late = (cand && rxa_ended) || port_end || arm || (timer_reg != {TIMER_W{1'b0}});
  wire hold_req = hold_late || cand || cand_reg || (pend_reg && pend_pure_reg);

  always @* begin
    pend_next = pend_reg;
    pend_pure_next = pend_pure_reg;
    if (rxa_end) begin
      pend_next = 1'b0;
    end
    if (cand_reg && !cand_ended_reg && !rxa_end) begin
      pend_next = 1'b1;
      pend_pure_next = cand_pure_reg;
    end

    timer_next = timer_reg;
    if (arm) begin
      timer_next = HOLD_CYCLES[TIMER_W-1:0];
    end else if (timer_reg != {TIMER_W{1'b0}}) begin
      timer_next = timer_reg - 1'b1;
    end
  end

  // Length limit
  // A hold that reaches HOLD_MAX cycles is lifted until the builder has started the frame
  // it offers, or offers none. The lift only opens cycles in which every candidate is still
  // being received and none waits for its outcome, so a frame started then is on the wire
  // at each of their last beats and never delays a resend. A stream of candidates that
  // leaves no such cycle holds the builder until it ends. The count rests while lifted.
  assign bhold = hold_late || (hold_req && !lift_reg);

  always @* begin
    run_next  = (bhold && !lift_reg) ? run_reg + 1'b1 : {RUN_W{1'b0}};
    lift_next = lift_reg;
    if (bhold && !lift_reg && run_reg == HOLD_MAX[RUN_W-1:0] - 1'b1) begin
      lift_next = 1'b1;
    end
    if (lift_reg && (bld_start || !bld_offer || !hold_req)) begin
      lift_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cand_reg  <= 1'b0;
      pend_reg  <= 1'b0;
      timer_reg <= {TIMER_W{1'b0}};
      run_reg   <= {RUN_W{1'b0}};
      lift_reg  <= 1'b0;
    end else begin
      cand_reg  <= cand;
      pend_reg  <= pend_next;
      timer_reg <= timer_next;
      run_reg   <= run_next;
      lift_reg  <= lift_next;
    end
    cand_ended_reg <= rxa_ended;
    cand_pure_reg  <= rxa_pure;
    pend_pure_reg  <= pend_pure_next;
  end

endmodule
