// Checker binds of the registers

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
