// Checker binds for the top-level testbench, one per unit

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

bind otoe_tx_out otoe_tx_out_chk #(
    .SID_W($clog2(SESSIONS))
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
    .bf_win          (bf_win),
    .bf_pure         (bf_pure),
    .drop_now        (drop_now),
    .bf_drop         (bf_drop),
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

bind otoe_host_dma otoe_host_dma_chk #(
    .SESSIONS(SESSIONS)
) u_chk (
    .*,
    .absorb             (u_desc.ap_valid),
    .absorb_slot_ready  (u_desc.spare_valid_reg),
    .job_push           (u_desc.q_pop),
    .job_push_ready     (u_desc.job_push_ready),
    .store_credit       (u_sq.credit_reg),
    .free_count         (u_desc.free_count_reg),
    .payload_beat       (u_send.r_valid),
    .fill_job_valid     (u_send.fill_valid),
    .staged             (u_send.e3_valid_reg),
    .staged_push_ready  (u_send.msg_push_ready),
    .staged_cpl_ready   (u_send.fc_push_ready),
    .word_write         (u_send.e1_word_done),
    .word_write_ready   (u_send.wq_push_ready),
    .stream_word        (u_rq.rxr_ready),
    .stream_last        (u_rq.rxr_last),
    .stream_end         (u_rq.beat_reg == u_rq.size_beats - 1'b1),
    .write_resp         (m_axi_bvalid),
    .write_resp_expected(u_rq.resp_valid)
);

bind otoe_dma_desc otoe_dma_desc_chk #(.SESSIONS(SESSIONS)) u_desc_chk (.*);

bind otoe_rtx_buf otoe_rtx_buf_chk #(
    .SESSIONS(SESSIONS),
    .CELLS   (CELLS),
    .SID_W   (SID_W),
    .CID_W   (CID_W),
    .CCNT_W  (CCNT_W),
    .FC_W    (FC_W),
    .ACC_W   (ACC_W)
) u_chk (.*);

bind otoe_rx_parse otoe_rx_parse_chk #(
    .SESSIONS     (SESSIONS),
    .ORDER_CHECKS (1'b1),
    .HEADER_CHECKS(1'b1)
) u_parse_chk (
    .clk             (clk),
    .rst             (rst),
    .init_done       (init_done),
    .s_axis_rx_tready(s_axis_rx_tready),
    .rxe_valid       (rxe_valid),
    .rxe_ready       (rxe_ready),
    .rxe_session     (rxe_session),
    .rxe_data        (rxe_data),
    .pb_frame_start  (pb_frame_start),
    .pbw_valid       (pbw_valid),
    .pbw_keep        (pbw_keep),
    .pfd_valid       (pfd_valid),
    .evq_count       (evq_count),
    .eval            (eval),
    .decide          (l4_valid_reg && (l4_idx_reg == 8'd1)),
    .decide_tag      (l4_tag_reg),
    .decide_poff     (pay_off),
    .rd_valid        (u_cut.rd_valid),
    .rd_tag          (u_cut.rd_tag),
    .rd_beat         (u_cut.rd_beat),
    .pv_fresh        (u_cut.pv_fresh_reg),
    .pv_tag          (u_cut.pv_tag_reg),
    .pv_beat         (u_cut.pv_beat_reg),
    .opt_done        (opt_done),
    .tcp_here        (ev_tcp_here),
    .cand            (ev_cand),
    .order_en        (1'b1),
    .in_last         (in_fire && s_axis_rx_tlast),
    .early_push      (early_fire),
    .late_push       (ev_push),
    .late_here       (push_here),
    .rxd_valid       (rxd_valid),
    .rxd_session     (rxd_session)
);

bind otoe_rx_deliver otoe_rx_deliver_chk #(
    .BUF_ROWS      (BUF_ROWS),
    .VERDICT_CHECKS(1'b1),
    .LATE_FINS     (1 << $clog2(SESSIONS))
) u_deliver_chk (
    .clk       (clk),
    .rst       (rst),
    .rxr_valid (rxr_valid),
    .rxr_ready (rxr_ready),
    .rxr_data  (rxr_data),
    .rxr_last  (rxr_last),
    .rxv_valid (rxv_valid),
    .oq_count  (oq_count_reg),
    .fq_count  (fq_count_reg),
    .vq_count  (vq_count_reg),
    .used_rows (wp_reg - free_reg),
    .pbw_valid (pbw_valid),
    .pbw_keep  (pbw_keep),
    .pfd_valid (pfd_valid),
    .ram_en    (ram_en),
    .wr_en     (wr_en),
    .data_issue(data_issue),
    .peek_issue(peek_issue),
    .state     (state_reg),
    .rows_init (rows_init_reg),
    .pref      (pref_reg),
    .skip      (skip_reg),
    .rec_len   (rec_len_reg),
    .verdict_en (1'b1),
    .pfd_kind   (pfd_kind),
    .pfd_tag    (rx_tag_reg),
    .rxv_tag    (rxv_data[RXV_TAG+:RX_TAG_W]),
    .vq_set     (vq_set),
    .vq_set_slot(vq_set_slot),
    .vq_put     (vq_put),
    .vq_put_slot(fq_tail_reg),
    .vq_pop     (vq_pop),
    .vq_pop_slot(fq_head_reg),
    .vq_valid   (vq_valid_reg),
    .fin_push   (u_payload.fin_push),
    .fin_count  (32'(u_payload.fin_count_reg))
);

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

bind otoe_sess_table otoe_sess_table_chk #(.SESSIONS(SESSIONS)) u_chk (.*);

bind otoe_timer_wheel otoe_timer_wheel_chk #(.SESSIONS(SESSIONS)) u_chk (.*);

bind otoe_tx_sched otoe_tx_sched_chk #(.SESSIONS(SESSIONS)) u_chk (.*);

bind otoe_regs otoe_regs_chk u_regs_chk (
    .clk           (clk),
    .rst           (rst),
    .init_done     (init_done),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .cfg_rdata     (cfg_rdata),
    .irq_rdata     (irq_rdata),
    .sess_rdata    (sess_rdata),
    .tpl_rdata     (tpl_rdata),
    .cnt_rdata     (cnt_rdata)
);

bind otoe_regs_sess otoe_regs_sess_chk u_sess_chk (.*);

bind otoe_regs_tpl otoe_regs_tpl_chk #(.TEMPLATES(TEMPLATES)) u_tpl_chk (.*);

bind otoe_regs_irq otoe_regs_irq_chk u_irq_chk (.*);

bind otoe_rx_evq otoe_rx_evq_chk #(.SESSIONS(SESSIONS)) u_evq_chk (.*);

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
    .bf_beat_last (bf_beat_last)
);

bind otoe_tx_bld_hbuf otoe_tx_bld_hbuf_chk #(.DEPTH(DEPTH)) u_hbuf_chk (.*);

bind otoe_tx_stream otoe_tx_stream_chk u_stream_chk (
    .clk           (clk),
    .rst           (rst),
    .take          (take),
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

bind otoe_rtx_writer otoe_rtx_writer_chk #(.FC_W(FC_W)) u_writer_chk (.*);

bind otoe_rtx_room otoe_rtx_room_chk #(
    .SESSIONS(SESSIONS),
    .SID_W   (SID_W),
    .CCNT_W  (CCNT_W),
    .FC_W    (FC_W)
) u_room_chk (.*);

bind otoe_dma_fifo otoe_dma_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);

bind otoe_fp_decide otoe_fp_decide_chk #(.SESSIONS(SESSIONS)) u_decide_chk (.*);
