+incdir+rtl
rtl/otoe_dma_desc.v
rtl/otoe_dma_fifo.v
rtl/otoe_dma_rq.v
rtl/otoe_dma_send.v
rtl/otoe_dma_sq.v
rtl/otoe_exec_cc.v
rtl/otoe_exec_conn.v
rtl/otoe_exec_rtt.v
rtl/otoe_exec_rx.v
rtl/otoe_exec_sack.v
rtl/otoe_fast_path.v
rtl/otoe_fp_beat.v
rtl/otoe_fp_decide.v
rtl/otoe_fp_reader.v
rtl/otoe_host_dma.v
rtl/otoe_ram_1r1w.v
rtl/otoe_ram_sp.v
rtl/otoe_regs.v
rtl/otoe_regs_cfg.v
rtl/otoe_regs_cnt.v
rtl/otoe_regs_irq.v
rtl/otoe_regs_sess.v
rtl/otoe_regs_tpl.v
rtl/otoe_rtx_buf.v
rtl/otoe_rtx_fifo.v
rtl/otoe_rtx_index.v
rtl/otoe_rtx_reader.v
rtl/otoe_rtx_walker.v
rtl/otoe_rtx_room.v
rtl/otoe_rtx_writer.v
rtl/otoe_rx_cam.v
rtl/otoe_rx_cut.v
rtl/otoe_rx_preview.v
rtl/otoe_rx_deliver.v
rtl/otoe_rx_payload.v
rtl/otoe_rx_framing.v
rtl/otoe_rx_records.v
rtl/otoe_rx_evq.v
rtl/otoe_rx_opt.v
rtl/otoe_rx_hdr.v
rtl/otoe_rx_match.v
rtl/otoe_rx_event.v
rtl/otoe_rx_parse.v
rtl/otoe_sess_exec.v
rtl/otoe_sess_table.v
rtl/otoe_timer_wheel.v
rtl/otoe_top.v
rtl/otoe_tpl_store.v
rtl/otoe_tx_bld_hbuf.v
rtl/otoe_tx_bld_hdr.v
rtl/otoe_tx_bld_words.v
rtl/otoe_tx_builder.v
rtl/otoe_tx_out.v
rtl/otoe_tx_sched.v
rtl/otoe_tx_stream.v
rtl/otoe_tx_hold.v
rtl/otoe_tx_tbucket.v
