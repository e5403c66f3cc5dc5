// Same-session forwarding proof harness
// Every event must see the number of record writes its session had before it. Only a
// 4-bit count travels through the execute stand-in, and the requester bundles are zero.
module sess_table_fwd (
    input logic clk,
    input logic rst,
    input logic [4:0] req_valid,
    input logic [9:0] req_session,
    input logic rxd_valid,
    input logic [1:0] rxd_session,
    input logic rec_wr
);

  `include "otoe_defs.vh"
  `include "otoe_rec.vh"

  localparam int SESSIONS = 4;
  localparam int SID_W = 2;
  localparam int COUNT_W = 4;
  localparam int COUNT = REC_CNT_TX_SEG;

  logic init_done;
  logic [4:0] req_ready;
  logic ex_in_valid;
  logic [SID_W-1:0] ex_in_session;
  logic [EV_W-1:0] ex_in_event;
  logic [REC_W-1:0] ex_in_rec;
  logic [EXEC_LAT-1:0] stage_valid;
  logic [EXEC_LAT*SID_W-1:0] stage_session;
  logic [EXEC_LAT*COUNT_W-1:0] stage_count;
  logic ex_out_valid;
  logic [SID_W-1:0] ex_out_session;
  logic [REC_W-1:0] ex_out_rec;
  logic [COUNT_W-1:0] writes[SESSIONS];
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
      .ex_out_rec_wr (rec_wr),
      .ex_out_rec    (ex_out_rec),
      .ex_out_fx     ('0),
      .mir_est       (),
      .mir_closed    (),
      .mir_credit    (),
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
      .rel_valid     (),
      .rel_session   (),
      .rel_len       (),
      .nsw_valid     (),
      .nsw_session   (),
      .nsw_seq       ()
  );

  // Execute stand-in: only the count field travels, the rest of the record is zero
  always_ff @(posedge clk) begin
    if (rst) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[EXEC_LAT-2:0], ex_in_valid};
    end
    stage_session <= {stage_session[(EXEC_LAT-1)*SID_W-1:0], ex_in_session};
    stage_count   <= {stage_count[(EXEC_LAT-1)*COUNT_W-1:0], ex_in_rec[COUNT+:COUNT_W] + 1'b1};
  end

  assign ex_out_valid   = stage_valid[EXEC_LAT-1];
  assign ex_out_session = stage_session[(EXEC_LAT-1)*SID_W+:SID_W];

  always_comb begin
    ex_out_rec = '0;
    ex_out_rec[COUNT+:COUNT_W] = stage_count[(EXEC_LAT-1)*COUNT_W+:COUNT_W];
  end

  // Writes per session, counted outside the design
  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    if (rst) begin
      for (int s = 0; s < SESSIONS; s++) writes[s] <= '0;
    end else if (ex_out_valid && rec_wr && init_done) begin
      writes[ex_out_session] <= writes[ex_out_session] + 1'b1;
    end
  end

  always_comb begin
    if (first_cycle) assume (rst);
  end

  always_ff @(posedge clk) begin
    if (!first_cycle && !rst && ex_in_valid) begin
      assert (ex_in_rec[COUNT+:COUNT_W] == writes[ex_in_session]);
    end
  end

endmodule
