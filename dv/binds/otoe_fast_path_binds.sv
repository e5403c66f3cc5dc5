// Checker binds of the fast path and output stage

bind otoe_fast_path otoe_fast_path_chk #(
    .SESSIONS(SESSIONS)
) u_fast_path_chk (
    .clk            (clk),
    .rst            (rst),
    .s_trig_valid   (s_trig_valid),
    .s_trig_accept  (s_trig_accept),
    .s_trig_reason  (s_trig_reason),
    .hr_valid       (hr_valid),
    .hr_grant       (hr_grant),
    .hr_reason      (hr_reason),
    .m_outcome_valid(m_outcome_valid),
    .m_outcome_tag  (m_outcome_tag),
    .occ_reg        (occ_reg),
    .rsv_rel_valid  (rsv_rel_valid),
    .done_emit      (done_emit),
    .fp_end         (fp_end),
    .rel_valid      (rel_valid),
    .rel_session    (rel_session),
    .rel_len        (rel_len),
    .reserved_reg   (u_decide.reserved_reg),
    .add_valid      (u_decide.add_valid_reg),
    .add_session    (u_decide.add_session_reg),
    .drop_valid     (done_emit),
    .drop_session   (sess_reg[done_slot]),
    .hrel_valid     (hrel_valid),
    .hrel_session   (hrel_session),
    .srel_valid     (srel_valid),
    .srel_session   (srel_session),
    .open_reg       (open_reg),
    .slot0_session  (sess_reg[0]),
    .slot1_session  (sess_reg[1]),
    .tw_valid       (tw_valid),
    .tw_pending     (u_tpl_store.pend_valid_reg),
    .tw_write       (u_tpl_store.ram_we),
    .td_valid       (td_valid),
    .td_set_valid   (td_data[0]),
    .tpl_busy       (tpl_busy),
    .act_valid_reg  (act_valid_reg),
    .act_slot_reg   (act_slot_reg),
    .occ_act_check  (occ_reg)
);

`ifndef OTOE_BIND_TX_OUT_SEQ_FROM_TABLE
`define OTOE_BIND_TX_OUT_SEQ_FROM_TABLE 1
`endif

bind otoe_tx_out otoe_tx_out_chk #(
    .SID_W         ($clog2(SESSIONS)),
    .SEQ_FROM_TABLE(`OTOE_BIND_TX_OUT_SEQ_FROM_TABLE)
) u_tx_out_chk (
    .clk             (clk),
    .rst             (rst),
    .m_axis_tx_tdata (m_axis_tx_tdata),
    .m_axis_tx_tkeep (m_axis_tx_tkeep),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .m_axis_tx_tready(m_axis_tx_tready),
    .m_axis_tx_tlast (m_axis_tx_tlast),
    .m_axis_tx_tuser (m_axis_tx_tuser),
    .bf_valid        (bf_valid),
    .bf_take         (bf_take),
    .bf_beat_valid   (bf_beat_valid),
    .bf_beat_ready   (bf_beat_ready),
    .fp_valid        (fp_valid),
    .fp_accept       (fp_accept),
    .fp_take         (fp_take),
    .push            (push),
    .txo_valid       (txo_valid),
    .txo_ready       (txo_ready),
    .txq_count_reg   (txq_count_reg),
    .cw_start_valid  (cw_start_valid),
    .cw_word_valid   (cw_word_valid),
    .cw_end_valid    (cw_end_valid),
    .cw_push_a       (cw_push_a),
    .cw_push_b       (cw_push_b),
    .cwq_count_reg   (cwq_count_reg),
    .word_pend       (word_pend_reg),
    .flush_pend      (flush_pipe_reg[1]),
    .end_pend        (end_pipe_reg[3]),
    .end_held        (end_held_reg),
    .cut_on          (cut_reg),
    .bf_session      (bf_session),
    .bf_kind         (bf_kind),
    .bf_raw          (bf_raw),
    .fp_session      (fp_session),
    .fp_end          (fp_end),
    .fp_end_commit   (fp_end_commit),
    .fp_wire_session (fp_wire_session),
    .fp_wire_seq     (fp_wire_seq),
    .fp_wire_ack     (fp_wire_ack),
    .fp_wire_len     (fp_wire_len),
    .fp_wire_tsval   (fp_wire_tsval),
    .out_fp          (out_fp_reg),
    .w_pay_off       (w_pay_off),
    .txe_kind        (txe[TXE_KIND+:TXK_W]),
    .txe_seq         (txe[TXE_SEQ+:SEQ_W]),
    .txe_tsval       (txe[TXE_TSVAL+:TS_W]),
    .bbeat           (bbeat_reg),
    .bf_load         (bf_load_w),
    .fix_start       (fix_start_reg),
    .fix_on          (fix_on_reg),
    .bf_ack          (bf_ack),
    .bf_pure         (bf_pure),
    .drop_now        (drop_now),
    .bf_drop         (bf_drop),
    .srel_valid      (srel_valid),
    .srel_session    (srel_session),
    .txe_ack         (txe[TXE_ACK+:SEQ_W])
);

bind otoe_fast_path otoe_fp_reader_chk #(
    .TEMPLATES(TEMPLATES)
) u_reader_chk (
    .clk          (clk),
    .rst          (rst),
    .occ          (occ_reg),
    .slot_template({tpl_reg[1], tpl_reg[0]}),
    .act_valid    (act_valid_reg),
    .act_slot     (act_slot_reg),
    .rd_en        (br_en),
    .rd_addr      (br_addr),
    .tpl_we       (u_tpl_store.ram_we),
    .tpl_waddr    (u_tpl_store.pend_addr_reg),
    .eng_read     (u_tpl_store.eng_read_go)
);

bind otoe_fast_path otoe_fast_path_cover #(
    .SESSIONS(SESSIONS)
) u_fast_path_cover (
    .clk            (clk),
    .rst            (rst),
    .s_trig_valid   (s_trig_valid),
    .s_trig_accept  (s_trig_accept),
    .s_trig_reason  (s_trig_reason),
    .s_trig_tag     (s_trig_tag),
    .occ            (occ_reg),
    .phase0         (phase_reg[0]),
    .phase1         (phase_reg[1]),
    .strat_abort    (strat_abort),
    .late_hit       (late_hit),
    .late_miss      (late_miss),
    .late_take      (late_take),
    .late_index     (s_late_index),
    .late_desc0     (late_desc_reg[0]),
    .late_desc1     (late_desc_reg[1]),
    .late_got0      (late_got_reg[0]),
    .late_got1      (late_got_reg[1]),
    .late_stale     (late_stale),
    .dec_stale      (dec_stale),
    .dec_live       (dec_live),
    .dec_hit        (dec_hit),
    .wire_slot      (wire_slot_reg),
    .wire_len       (len_reg[wire_slot_reg]),
    .out_fresh      (out_fresh),
    .out_fp         (out_fp),
    .out_last       (out_last),
    .tx_valid       (m_axis_tx_tvalid),
    .tx_ready       (m_axis_tx_tready),
    .tx_last        (m_axis_tx_tlast),
    .outcome_valid  (m_outcome_valid),
    .outcome_status (m_outcome_status),
    .outcome_session(m_outcome_session)
);

bind otoe_tx_out otoe_tx_out_cover u_tx_out_cover (
    .clk        (clk),
    .rst        (rst),
    .frame_end  (frame_end),
    .out_fp     (out_fp_reg),
    .kind       (w_kind),
    .raw        (w_raw),
    .trig_accept(fp_accept)
);

bind otoe_fp_decide otoe_fp_decide_chk #(.SESSIONS(SESSIONS)) u_decide_chk (.*);
