// Checker binds of the transmit scheduler and builder

bind otoe_tx_sched otoe_tx_sched_chk #(.SESSIONS(SESSIONS)) u_chk (
    .*,
    .drain_take(u_builder.drain_take),
    .drain_end (u_builder.drain_end),
    .withdraw_blocked(u_builder.st_host && u_builder.park_busy),
    .first_gate(u_builder.first_gate)
);

bind otoe_tx_builder otoe_tx_builder_chk u_builder_chk (
    .clk          (clk),
    .rst          (rst),
    .hm_ready     (hm_ready),
    .hm_len       (hm_len),
    .hm_raw       (hm_raw),
    .rr_req_valid (rr_req_valid),
    .rr_req_ready (rr_req_ready),
    .rr_rsp_valid (rr_rsp_valid),
    .rr_rsp_found (rr_rsp_found),
    .rr_rsp_seq   (rr_rsp_seq),
    .rr_rsp_len   (rr_rsp_len),
    .bf_valid     (bf_valid),
    .bf_take      (bf_take),
    .bf_kind      (bf_kind),
    .bf_raw       (bf_raw),
    .bf_seq       (bf_seq),
    .bf_len       (bf_len),
    .bf_rel       (bf_rel),
    .bf_store     (bf_store),
    .bf_pay_off   (bf_pay_off),
    .bf_beat_valid(bf_beat_valid),
    .bf_beat_ready(bf_beat_ready),
    .bf_beat_keep (bf_beat_keep),
    .bf_beat_last (bf_beat_last),
    .srel_valid   (srel_valid),
    .srel_session (8'(srel_session)),
    .pick_accept  (pick_accept),
    .pick_session (8'(pick_session)),
    .pick_dead    (pick_dead),
    .displace     (displace && !park_valid_reg && !(withdraw_w && st_host)),
    .withdraw     (withdraw_w),
    .withdraw_host(withdraw_w && st_host),
    .park_resume  (ps_reg == PS_IDLE && !pick_valid && park_valid_reg && !rtx_wait),
    .drain_take   (drain_take),
    .hb_event     (hb_event),
    .hb_event_len (st_hb_len_reg),
    .hb_valid     (hb_valid_reg),
    .hb_ready     (hb_ready),
    .slot_raw     (pr_host && pr_raw_reg),
    .slot_rtx     (pr_rtx)
);

bind otoe_tx_bld_hbuf otoe_tx_bld_hbuf_chk #(.DEPTH(DEPTH)) u_hbuf_chk (.*);

bind otoe_tx_stream otoe_tx_stream_chk u_stream_chk (
    .clk           (clk),
    .rst           (rst),
    .take          (take),
    .abort         (abort),
    .take_drain    (take_drain),
    .st_drain      (st_drain_reg),
    .beat_xfer     (beat_xfer),
    .beat_last     (beat_last),
    .drain_end     (drain_end),
    .take_raw      (take_raw),
    .take_rtx      (take_rtx),
    .take_frame_len(take_frame_len),
    .take_pay_len  (take_pay_len),
    .rr_open       (rr_open),
    .drop          (drop),
    .drop_words    (drop_words),
    .stream_active (stream_active),
    .last_fire     (last_fire),
    .rr_data_valid (rr_data_valid),
    .rr_data_ready (rr_data_ready),
    .hd_valid      (hd_valid),
    .hd_ready      (hd_ready),
    .bf_beat_valid (bf_beat_valid),
    .bf_beat_ready (bf_beat_ready),
    .bf_beat_data  (bf_beat_data),
    .bf_beat_keep  (bf_beat_keep),
    .bf_beat_last  (bf_beat_last),
    .fifo_cnt      (fifo_cnt_reg),
    .fifo_pop      (fifo_pop)
);

bind otoe_tx_tbucket otoe_tx_tbucket_chk #(.SESSIONS(SESSIONS)) u_tbucket_chk (
    .clk            (clk),
    .rst            (rst),
    .scfg_valid     (scfg_valid),
    .scfg_session   (scfg_session),
    .scfg_period    (scfg_period),
    .scfg_burst     (scfg_burst),
    .tb_take_valid  (tb_take_valid),
    .tb_take_session(tb_take_session),
    .tb_ok          (tb_ok),
    .tokens         (tokens_reg)
);
