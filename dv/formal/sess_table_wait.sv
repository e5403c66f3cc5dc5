// Requester wait proof harness for otoe_sess_table
// Requesters hold valid and session until ready, and receive events come at most one every 8
// cycles. The execute stages and the other requesters are free.
`include "otoe_defs.vh"
`include "otoe_rec.vh"

module sess_table_wait (
    input logic clk,
    input logic rst,
    input logic [4:0] req_valid,
    input logic [9:0] req_session,
    input logic rxd_valid,
    input logic [1:0] rxd_session,
    input logic ex_out_valid,
    input logic [1:0] ex_out_session,
    input logic ex_out_rec_wr,
    input logic [REC_W-1:0] ex_out_rec,
    input logic [FX_W-1:0] ex_out_fx
);

  localparam int SESSIONS = 4;
  localparam int SID_W = 2;

  logic init_done;
  logic [4:0] req_ready;
  logic ex_in_valid;
  logic [SID_W-1:0] ex_in_session;
  logic [EV_W-1:0] ex_in_event;
  logic [REC_W-1:0] ex_in_rec;
  logic [SESSIONS*CREDIT_W-1:0] mir_credit;
  logic rel_valid;
  logic [SID_W-1:0] rel_session;
  logic [LEN_W-1:0] rel_len;
  logic first_cycle = 1'b1;

  otoe_sess_table #(
      .SESSIONS(SESSIONS)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .txo_valid     (req_valid[0]),
      .txo_ready     (req_ready[0]),
      .txo_session   (req_session[1:0]),
      .txo_data      ('0),
      .rxe_valid     (req_valid[1]),
      .rxe_ready     (req_ready[1]),
      .rxe_session   (req_session[3:2]),
      .rxe_data      ('0),
      .rxd_valid     (rxd_valid),
      .rxd_session   (rxd_session),
      .tme_valid     (req_valid[2]),
      .tme_ready     (req_ready[2]),
      .tme_session   (req_session[5:4]),
      .tme_data      ('0),
      .hce_valid     (req_valid[3]),
      .hce_ready     (req_ready[3]),
      .hce_session   (req_session[7:6]),
      .hce_data      ('0),
      .preg_valid    (req_valid[4]),
      .preg_ready    (req_ready[4]),
      .preg_session  (req_session[9:8]),
      .preg_op       ('0),
      .preg_cfg      ('0),
      .presp_valid   (),
      .presp_ok      (),
      .presp_rec     (),
      .ex_in_valid   (ex_in_valid),
      .ex_in_session (ex_in_session),
      .ex_in_event   (ex_in_event),
      .ex_in_rec     (ex_in_rec),
      .ex_out_valid  (ex_out_valid),
      .ex_out_session(ex_out_session),
      .ex_out_rec_wr (ex_out_rec_wr),
      .ex_out_rec    (ex_out_rec),
      .ex_out_fx     (ex_out_fx),
      .mir_est       (),
      .mir_closed    (),
      .mir_credit    (mir_credit),
      .mir_ack_now   (),
      .mir_ctl       (),
      .mir_mss       (),
      .mir_cwnd_lim  (),
      .wb_valid      (),
      .wb_session    (),
      .wb_src        (),
      .hs_wr_valid   (),
      .hs_wr_session (),
      .hs_wr_data    (),
      .tmw_valid     (),
      .tmw_session   (),
      .tmw_data      (),
      .rbu_valid     (),
      .rbu_session   (),
      .rbu_op        (),
      .rbu_seq       (),
      .rxv_valid     (),
      .rxv_session   (),
      .rxv_data      (),
      .hev_valid     (),
      .hev_session   (),
      .hev_data      (),
      .rel_valid     (rel_valid),
      .rel_session   (rel_session),
      .rel_len       (rel_len),
      .nsw_valid     (),
      .nsw_session   (),
      .nsw_seq       ()
  );

  // Cycles each of the two first requesters has waited
  logic [3:0] rxe_wait_reg;
  logic [3:0] txo_wait_reg;
  logic [2:0] rxe_gap_reg;
  logic [1:0] rxe_session_reg;
  logic [1:0] txo_session_reg;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    rxe_session_reg <= req_session[3:2];
    txo_session_reg <= req_session[1:0];
    if (rst || !init_done) begin
      rxe_wait_reg <= '0;
      txo_wait_reg <= '0;
      rxe_gap_reg  <= '0;
    end else begin
      rxe_wait_reg <= (req_valid[1] && !req_ready[1]) ? rxe_wait_reg + 1'b1 : '0;
      txo_wait_reg <= (req_valid[0] && !req_ready[0]) ? txo_wait_reg + 1'b1 : '0;
      if (req_valid[1] && req_ready[1]) rxe_gap_reg <= 3'd7;
      else if (rxe_gap_reg != 0) rxe_gap_reg <= rxe_gap_reg - 1'b1;
    end
  end

  always_comb begin
    if (first_cycle) assume (rst);
    if (!rst && init_done) begin
      // Valid and session held until taken
      if (rxe_wait_reg != 0) assume (req_valid[1] && req_session[3:2] == rxe_session_reg);
      if (txo_wait_reg != 0) assume (req_valid[0] && req_session[1:0] == txo_session_reg);
      if (rxe_gap_reg != 0) assume (!req_valid[1]);
    end
  end

  // A receive event is taken within 3 cycles of waiting, and a transmit outcome within 9
  always_comb begin
    if (!first_cycle && !rst) begin
      assert (rxe_wait_reg <= 4'd3);
      assert (txo_wait_reg <= 4'd9);
      // The outcome's cycles of giving way are cycles of its wait
      assert (dut.txo_yield_reg <= 2'd2);
      assert ({2'd0, dut.txo_yield_reg} <= txo_wait_reg);
      assert (!(dut.init_busy_reg && dut.init_done_reg));
    end
  end

endmodule
