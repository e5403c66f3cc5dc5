// Cover binds of the engine as a whole, for the top-level testbench

bind otoe_top otoe_top_cover #(
    .SESSIONS(SESSIONS)
) u_top_cover (
    .clk            (clk),
    .rst            (rst),
    .tx_valid       (m_axis_tx_tvalid),
    .tx_ready       (m_axis_tx_tready),
    .tx_last        (m_axis_tx_tlast),
    .rx_valid       (s_axis_rx_tvalid),
    .rx_ready       (s_axis_rx_tready),
    .rx_last        (s_axis_rx_tlast),
    .ar_fire        (m_axi_arvalid && m_axi_arready),
    .r_last_fire    (m_axi_rvalid && m_axi_rready && m_axi_rlast),
    .aw_fire        (m_axi_awvalid && m_axi_awready),
    .b_fire         (m_axi_bvalid && m_axi_bready),
    .ex_in_valid    (ex_in_valid),
    .ex_in_session  (ex_in_session),
    .ex_in_event    (ex_in_event),
    .wire_fp        (u_fast_path.out_fp),
    .wire_fp_session(u_fast_path.u_tx_out.fp_wire_session),
    .wire_kind      (u_fast_path.u_tx_out.w_kind),
    .wire_session   (u_fast_path.u_tx_out.w_session),
    .wire_seq       (u_fast_path.u_tx_out.w_seq),
    .wire_len       (u_fast_path.u_tx_out.w_len),
    .irq_rq_event   (u_regs.u_irq.irq_event[0]),
    .irq_rq_masked  (!u_regs.u_irq.irq_mask_reg[0])
);
