// Checker binds of the host DMA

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
    .payload_ar_valid   (u_send.ar_valid),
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
    .write_resp_expected(u_rq.resp_valid),
    .event_push         (u_rq.hev_push),
    .event_write        (u_rq.hev_fifo_pop)
);

`ifndef OTOE_BIND_DMA_DESC_PIPE_CYCLES
`define OTOE_BIND_DMA_DESC_PIPE_CYCLES 6
`endif

bind otoe_dma_desc otoe_dma_desc_chk #(
    .SESSIONS   (SESSIONS),
    .PIPE_CYCLES(`OTOE_BIND_DMA_DESC_PIPE_CYCLES)
) u_desc_chk (.*);

bind otoe_dma_fifo otoe_dma_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);

// The receive ring's states PAD (2) and HEAD (3) are those of otoe_dma_rq
bind otoe_host_dma otoe_host_dma_cover u_cover (
    .clk         (clk),
    .rst         (rst),
    .sq_ci       (u_sq.sq_ci),
    .sq_size_log2(cfg_sq_size_log2),
    .rq_pi       (u_rq.rq_pi),
    .rq_size_log2(cfg_rq_size_log2),
    .pad_write   (u_rq.state_reg == 3'd2 && u_rq.word_take),
    .header_write(u_rq.state_reg == 3'd3 && u_rq.word_take),
    .header      (u_rq.header_reg),
    .irq_fire    (u_rq.irq_fire),
    .timer_fire  (u_rq.timer_fire)
);
