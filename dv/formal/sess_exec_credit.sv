// Credit and release proof harness for otoe_sess_exec
// Events, records and configuration are free inputs: the record an event brings may hold any
// values, as after any history.
`include "otoe_defs.vh"
`include "otoe_rec.vh"

module sess_exec_credit (
    input logic clk,
    input logic rst,
    input logic ex_in_valid,
    input logic [1:0] ex_in_session,
    input logic [EV_W-1:0] ex_in_event,
    input logic [REC_W-1:0] ex_in_rec,
    input logic [TS_W-1:0] ts_now,
    input logic [31:0] cfg_rcv_wnd,
    input logic [3:0] cfg_rcv_wscale,
    input logic [23:0] cfg_rto_min,
    input logic [23:0] cfg_rto_max,
    input logic [23:0] cfg_rto_init,
    input logic [15:0] cfg_dack_ticks,
    input logic [31:0] cfg_keep_ticks,
    input logic [31:0] cfg_tw_ticks,
    input logic [3:0] cfg_syn_retries,
    input logic [3:0] cfg_keep_probes,
    input logic [3:0] cfg_rto_limit
);

  logic first_cycle = 1'b1;
  logic ex_out_valid;
  logic [1:0] ex_out_session;
  logic ex_out_rec_wr;
  logic [REC_W-1:0] ex_out_rec;
  logic [FX_W-1:0] ex_out_fx;

  otoe_sess_exec #(
      .SESSIONS(4)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .ex_in_valid    (ex_in_valid),
      .ex_in_session  (ex_in_session),
      .ex_in_event    (ex_in_event),
      .ex_in_rec      (ex_in_rec),
      .ex_out_valid   (ex_out_valid),
      .ex_out_session (ex_out_session),
      .ex_out_rec_wr  (ex_out_rec_wr),
      .ex_out_rec     (ex_out_rec),
      .ex_out_fx      (ex_out_fx),
      .rtq_valid      (),
      .rtq_session    (),
      .rtq_seq        (),
      .cnt_lr         (),
      .ts_now         (ts_now),
      .cfg_rcv_wnd    (cfg_rcv_wnd),
      .cfg_rcv_wscale (cfg_rcv_wscale),
      .cfg_rto_min    (cfg_rto_min),
      .cfg_rto_max    (cfg_rto_max),
      .cfg_rto_init   (cfg_rto_init),
      .cfg_dack_ticks (cfg_dack_ticks),
      .cfg_keep_ticks (cfg_keep_ticks),
      .cfg_tw_ticks   (cfg_tw_ticks),
      .cfg_syn_retries(cfg_syn_retries),
      .cfg_keep_probes(cfg_keep_probes),
      .cfg_rto_limit  (cfg_rto_limit),
      .fin_hold       (1'b0)
  );

  // Whether the SACK slice counted pipe for this write-back
  logic pipe_on_reg;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    pipe_on_reg <= dut.sk_pipe_on;
  end

  always_comb begin
    if (first_cycle) assume (rst);
  end

  // The write-back's record and credit
  logic [CREDIT_W-1:0] credit;
  logic [SEQ_W-1:0] flight;
  logic [SEQ_W-1:0] used;
  logic [SEQ_W+1:0] wnd_left;
  logic [SEQ_W+1:0] cwnd_left;
  logic may_send;

  always_comb begin
    credit = ex_out_fx[FX_MIR_CREDIT+:CREDIT_W];
    flight = ex_out_rec[REC_SND_NXT+:SEQ_W] - ex_out_rec[REC_SND_UNA+:SEQ_W];
    used = pipe_on_reg ? ex_out_rec[REC_PIPE+:SEQ_W] : flight;
    wnd_left = {2'b0, ex_out_rec[REC_SND_WND+:SEQ_W]} - {2'b0, flight} - {{(SEQ_W + 2 - CREDIT_W) {1'b0}}, credit};
    cwnd_left = {2'b0, ex_out_rec[REC_CWND+:SEQ_W]} - {2'b0, used} - {{(SEQ_W + 2 - CREDIT_W) {1'b0}}, credit};
    may_send = ex_out_rec[REC_STATE+:ST_W] == ST_ESTABLISHED || ex_out_rec[REC_STATE+:ST_W] == ST_CLOSE_WAIT;
  end

  always_comb begin
    if (!first_cycle && !rst && ex_out_valid) begin
      // No credit beyond snd_una + snd_wnd, nor beyond cwnd less flight, or pipe in SACK recovery
      if (ex_out_rec_wr && credit != 0) assert (!wnd_left[SEQ_W+1]);
      if (ex_out_rec_wr && credit != 0) assert (!cwnd_left[SEQ_W+1]);
      if (ex_out_rec_wr && !may_send) assert (credit == '0);

      // Released bytes reach the credit mirror in the same write-back
      if (ex_out_fx[FX_REL_VALID]) assert (ex_out_rec_wr);
    end
  end

endmodule
