// Checker binds of the execute stages

bind otoe_sess_exec otoe_sess_exec_chk #(
    .SESSIONS(SESSIONS)
) u_chk (
    .clk           (clk),
    .rst           (rst),
    .ex_in_valid   (ex_in_valid),
    .ex_in_session (ex_in_session),
    .ex_in_event   (ex_in_event),
    .ex_out_valid  (ex_out_valid),
    .ex_out_session(ex_out_session),
    .ex_out_rec_wr (ex_out_rec_wr),
    .ex_out_rec    (ex_out_rec),
    .ex_out_fx     (ex_out_fx),
    .rtq_valid     (rtq_valid),
    .sk_pipe_on    (sk_pipe_on),
    .rtq_hold      (rtq_hold),
    .cc_rtq_valid  (cc_rtq_valid || sk1_rtq_valid),
    .sk_rtq_valid  (sk_rtq_valid),
    .valid3_reg    (valid3_reg),
    .exq_count_reg (exq_count_reg)
);

bind otoe_sess_exec otoe_sess_exec_cover u_cover (
    .clk           (clk),
    .rst           (rst),
    .ex_in_valid   (ex_in_valid),
    .ex_in_event   (ex_in_event),
    .ex_in_rec     (ex_in_rec),
    .ex_out_valid  (ex_out_valid),
    .ex_out_rec_wr (ex_out_rec_wr),
    .ex_out_rec    (ex_out_rec),
    .ts_now        (ts_now)
);
