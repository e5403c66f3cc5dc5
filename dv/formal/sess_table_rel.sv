// Release and credit mirror proof harness for otoe_sess_table
// The execute stages are free inputs, constrained only as the proof of sess_exec_credit shows
// them to behave: a write-back that releases reserved bytes also writes the record.
`include "otoe_defs.vh"
`include "otoe_rec.vh"

module sess_table_rel (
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

  // Released bytes and the credit that accounts for them
  logic [CREDIT_W-1:0] wb_credit_reg;
  logic [CREDIT_W-1:0] wb_credit_late_reg;
  logic [LEN_W-1:0] wb_len_reg;
  logic rel_late_reg;
  logic [SID_W-1:0] rel_session_late_reg;

  always_ff @(posedge clk) begin
    first_cycle          <= 1'b0;
    wb_credit_reg        <= ex_out_fx[FX_MIR_CREDIT+:CREDIT_W];
    wb_credit_late_reg   <= wb_credit_reg;
    wb_len_reg           <= ex_out_fx[FX_REL_LEN+:LEN_W];
    rel_late_reg         <= !rst && rel_valid;
    rel_session_late_reg <= rel_session;
  end

  always_comb begin
    if (first_cycle) assume (rst);
    if (!rst && ex_out_valid && ex_out_fx[FX_REL_VALID]) assume (ex_out_rec_wr);
  end

  // Init ends before the first write-back, as a lemma for induction
  always_comb begin
    if (!first_cycle && !rst) assert (!(dut.init_busy_reg && dut.init_done_reg));
  end

  // A release leaves one cycle before its write-back's credit reaches the mirror of its session
  always_comb begin
    if (!first_cycle && !rst && rel_valid) begin
      assert (rel_len == wb_len_reg);
    end
    if (!first_cycle && !rst && rel_late_reg) begin
      assert (mir_credit[rel_session_late_reg*CREDIT_W+:CREDIT_W] == wb_credit_late_reg);
    end
  end

endmodule
