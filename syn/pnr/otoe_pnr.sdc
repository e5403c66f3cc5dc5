# Layout constraints of the units, written by syn/pnr/io_budget.py from the
# boundary figures of make synth-units (syn/pnr/io_figures.tcl), do not edit
# Syntheses of the RTL of commit a0580be

# Engine clock, 390.625 MHz
set clk_period 2560
create_clock -name clk -period $clk_period [get_ports clk]

# Registers of the neighbouring units
# They hang on the same clock tree as ours, so the ports are timed against
# virtual clocks whose source latency is the insertion delay of that tree,
# measured on otoe_regs: 214 to 260 ps at WC and 139 to 176 ps at BC.
# SDC has one latency a check for both corners, so each takes the corner
# where it binds: a neighbour launches late at WC for setup and early at BC
# for hold, and captures early at WC for setup and late at BC for hold.
# This is pessimistic for input hold at WC, and optimistic by up to 84 ps
# for output setup at BC and output hold at WC, where the slack is wide.
create_clock -name clk_in -period $clk_period
set_clock_latency -source -max 260 [get_clocks clk_in]
set_clock_latency -source -min 139 [get_clocks clk_in]
create_clock -name clk_out -period $clk_period
set_clock_latency -source -min 214 [get_clocks clk_out]
set_clock_latency -source -max 176 [get_clocks clk_out]

# Boundary of each unit
# An input is given the latest (-max, slow corner) and earliest (-min, fast
# corner) arrival that its driving unit showed at that output in its own
# synthesis. An output is given the port-to-register time of the units it
# feeds, with their setup (-max), and their shortest port-to-register path
# less their hold time (-min). Where the top muxes or gates a net, every
# unit behind it counts and the worst figure is taken. Ports of the engine
# itself get 512 ps outside for setup and 0 ps for hold. A port that is
# open, constant or unused on the other side gets 0 ps, and so does the hold
# of an output whose loads have no hold check (RAM inputs).
switch -- [current_design] {
  otoe_regs {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_bready s_axil_rready s_axil_wdata s_axil_wstrb s_axil_wvalid}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst s_axil_araddr s_axil_arprot s_axil_arvalid s_axil_awaddr s_axil_awprot s_axil_awvalid s_axil_bready s_axil_rready s_axil_wdata s_axil_wstrb s_axil_wvalid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 280 -clock clk_in [get_ports {tpl_busy}]
    set_input_delay -min 50 -clock clk_in [get_ports {tpl_busy}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1340 -clock clk_in [get_ports {cnt_fp}]
    set_input_delay -min 0 -clock clk_in [get_ports {cnt_fp}]
    # inputs, from otoe_host_dma
    set_input_delay -max 110 -clock clk_in [get_ports {dma_rq_pi dma_sq_ci}]
    set_input_delay -min 40 -clock clk_in [get_ports {dma_rq_pi dma_sq_ci}]
    # inputs, from otoe_host_dma
    set_input_delay -max 130 -clock clk_in [get_ports {dma_status}]
    set_input_delay -min 50 -clock clk_in [get_ports {dma_status}]
    # inputs, from otoe_host_dma
    set_input_delay -max 810 -clock clk_in [get_ports {irq_event}]
    set_input_delay -min 30 -clock clk_in [get_ports {irq_event}]
    # inputs, from otoe_host_dma
    set_input_delay -max 1010 -clock clk_in [get_ports {cnt_dma}]
    set_input_delay -min 0 -clock clk_in [get_ports {cnt_dma}]
    # inputs, from otoe_rx_deliver
    set_input_delay -max 100 -clock clk_in [get_ports {cnt_rxd}]
    set_input_delay -min 40 -clock clk_in [get_ports {cnt_rxd}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 100 -clock clk_in [get_ports {cnt_evq_drop cnt_rxp}]
    set_input_delay -min 40 -clock clk_in [get_ports {cnt_evq_drop cnt_rxp}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 100 -clock clk_in [get_ports {cnt_lr}]
    set_input_delay -min 40 -clock clk_in [get_ports {cnt_lr}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {presp_ok presp_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {presp_ok presp_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done}]
    # inputs, from otoe_sess_table
    set_input_delay -max 120 -clock clk_in [get_ports {presp_rec}]
    set_input_delay -min 40 -clock clk_in [get_ports {presp_rec}]
    # inputs, from otoe_sess_table
    set_input_delay -max 500 -clock clk_in [get_ports {preg_ready}]
    set_input_delay -min 50 -clock clk_in [get_ports {preg_ready}]
    # inputs, from otoe_timer_wheel
    set_input_delay -max 110 -clock clk_in [get_ports {ts_now}]
    set_input_delay -min 40 -clock clk_in [get_ports {ts_now}]
    # outputs, to engine ports
    set_output_delay -max 512 -clock clk_out [get_ports {irq s_axil_arready s_axil_awready s_axil_bresp s_axil_bvalid s_axil_rdata s_axil_rresp s_axil_rvalid s_axil_wready}]
    set_output_delay -min 0 -clock clk_out [get_ports {irq s_axil_arready s_axil_awready s_axil_bresp s_axil_bvalid s_axil_rdata s_axil_rresp s_axil_rvalid s_axil_wready}]
    # outputs, to otoe_fast_path
    set_output_delay -max 70 -clock clk_out [get_ports {tw_data tw_template tw_word}]
    set_output_delay -min 10 -clock clk_out [get_ports {tw_data tw_template tw_word}]
    # outputs, to otoe_fast_path
    set_output_delay -max 180 -clock clk_out [get_ports {tw_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {tw_valid}]
    # outputs, to otoe_fast_path, otoe_rtx_buf, otoe_rx_deliver, otoe_rx_parse, otoe_tx_sched
    set_output_delay -max 750 -clock clk_out [get_ports {scfg_data}]
    set_output_delay -min 0 -clock clk_out [get_ports {scfg_data}]
    # outputs, to otoe_fast_path, otoe_rtx_buf, otoe_rx_deliver, otoe_rx_parse, otoe_tx_sched
    set_output_delay -max 790 -clock clk_out [get_ports {scfg_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {scfg_valid}]
    # outputs, to otoe_fast_path, otoe_rtx_buf, otoe_rx_deliver, otoe_rx_parse, otoe_tx_sched
    set_output_delay -max 880 -clock clk_out [get_ports {scfg_session}]
    set_output_delay -min 20 -clock clk_out [get_ports {scfg_session}]
    # outputs, to otoe_fast_path, otoe_rx_deliver
    set_output_delay -max 370 -clock clk_out [get_ports {td_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {td_valid}]
    # outputs, to otoe_fast_path, otoe_rx_deliver
    set_output_delay -max 380 -clock clk_out [get_ports {td_data}]
    set_output_delay -min 10 -clock clk_out [get_ports {td_data}]
    # outputs, to otoe_fast_path, otoe_rx_deliver
    set_output_delay -max 380 -clock clk_out [get_ports {td_template}]
    set_output_delay -min 20 -clock clk_out [get_ports {td_template}]
    # outputs, to otoe_fast_path, otoe_rx_parse, otoe_tx_sched
    set_output_delay -max 320 -clock clk_out [get_ports {cfg_vlan_id}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_vlan_id}]
    # outputs, to otoe_fast_path, otoe_rx_parse, otoe_tx_sched
    set_output_delay -max 400 -clock clk_out [get_ports {cfg_port_mac}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_port_mac}]
    # outputs, to otoe_fast_path, otoe_rx_parse, otoe_tx_sched
    set_output_delay -max 930 -clock clk_out [get_ports {cfg_vlan_en}]
    set_output_delay -min 10 -clock clk_out [get_ports {cfg_vlan_en}]
    # outputs, to otoe_fast_path, otoe_rx_parse, otoe_tx_sched
    set_output_delay -max 1090 -clock clk_out [get_ports {cfg_port_ip}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_port_ip}]
    # outputs, to otoe_fast_path, otoe_tx_sched
    set_output_delay -max 300 -clock clk_out [get_ports {cfg_vlan_pcp}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_vlan_pcp}]
    # outputs, to otoe_host_dma
    set_output_delay -max 840 -clock clk_out [get_ports {cfg_irq_mod_count}]
    set_output_delay -min 40 -clock clk_out [get_ports {cfg_irq_mod_count}]
    # outputs, to otoe_host_dma
    set_output_delay -max 840 -clock clk_out [get_ports {cfg_irq_mod_time}]
    set_output_delay -min 50 -clock clk_out [get_ports {cfg_irq_mod_time}]
    # outputs, to otoe_host_dma
    set_output_delay -max 850 -clock clk_out [get_ports {cfg_sq_pi}]
    set_output_delay -min 10 -clock clk_out [get_ports {cfg_sq_pi}]
    # outputs, to otoe_host_dma
    set_output_delay -max 990 -clock clk_out [get_ports {cfg_dma_en}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_dma_en}]
    # outputs, to otoe_host_dma
    set_output_delay -max 1080 -clock clk_out [get_ports {cfg_rq_ci}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_rq_ci}]
    # outputs, to otoe_host_dma
    set_output_delay -max 1310 -clock clk_out [get_ports {cfg_rq_size_log2}]
    set_output_delay -min 20 -clock clk_out [get_ports {cfg_rq_size_log2}]
    # outputs, to otoe_host_dma
    set_output_delay -max 1440 -clock clk_out [get_ports {cfg_rq_base}]
    set_output_delay -min 10 -clock clk_out [get_ports {cfg_rq_base}]
    # outputs, to otoe_host_dma
    set_output_delay -max 1470 -clock clk_out [get_ports {cfg_sq_base}]
    set_output_delay -min -20 -clock clk_out [get_ports {cfg_sq_base}]
    # outputs, to otoe_host_dma
    set_output_delay -max 1590 -clock clk_out [get_ports {cfg_sq_size_log2}]
    set_output_delay -min 10 -clock clk_out [get_ports {cfg_sq_size_log2}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 20 -clock clk_out [get_ports {cfg_dack_ticks cfg_rto_min}]
    set_output_delay -min -20 -clock clk_out [get_ports {cfg_dack_ticks cfg_rto_min}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 60 -clock clk_out [get_ports {cfg_rcv_wscale}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_rcv_wscale}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 90 -clock clk_out [get_ports {cfg_rto_init}]
    set_output_delay -min 10 -clock clk_out [get_ports {cfg_rto_init}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 230 -clock clk_out [get_ports {cfg_syn_retries}]
    set_output_delay -min 10 -clock clk_out [get_ports {cfg_syn_retries}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 340 -clock clk_out [get_ports {cfg_keep_probes}]
    set_output_delay -min 30 -clock clk_out [get_ports {cfg_keep_probes}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 430 -clock clk_out [get_ports {cfg_rto_limit}]
    set_output_delay -min 30 -clock clk_out [get_ports {cfg_rto_limit}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 550 -clock clk_out [get_ports {cfg_keep_ticks}]
    set_output_delay -min -20 -clock clk_out [get_ports {cfg_keep_ticks}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 670 -clock clk_out [get_ports {cfg_rto_max}]
    set_output_delay -min -20 -clock clk_out [get_ports {cfg_rto_max}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 690 -clock clk_out [get_ports {cfg_rcv_wnd}]
    set_output_delay -min 0 -clock clk_out [get_ports {cfg_rcv_wnd}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 1250 -clock clk_out [get_ports {cfg_tw_ticks}]
    set_output_delay -min 20 -clock clk_out [get_ports {cfg_tw_ticks}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 1250 -clock clk_out [get_ports {cfg_fw2_ticks}]
    set_output_delay -min 40 -clock clk_out [get_ports {cfg_fw2_ticks}]
    # outputs, to otoe_sess_table
    set_output_delay -max 140 -clock clk_out [get_ports {preg_cfg}]
    set_output_delay -min 0 -clock clk_out [get_ports {preg_cfg}]
    # outputs, to otoe_sess_table
    set_output_delay -max 140 -clock clk_out [get_ports {preg_op}]
    set_output_delay -min 30 -clock clk_out [get_ports {preg_op}]
    # outputs, to otoe_sess_table
    set_output_delay -max 270 -clock clk_out [get_ports {preg_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {preg_valid}]
    # outputs, to otoe_sess_table
    set_output_delay -max 460 -clock clk_out [get_ports {preg_session}]
    set_output_delay -min 30 -clock clk_out [get_ports {preg_session}]
    # outputs, to otoe_timer_wheel
    set_output_delay -max 110 -clock clk_out [get_ports {ts_preset_value}]
    set_output_delay -min 0 -clock clk_out [get_ports {ts_preset_value}]
    # outputs, to otoe_timer_wheel
    set_output_delay -max 220 -clock clk_out [get_ports {ts_preset_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {ts_preset_valid}]
    # outputs, to otoe_timer_wheel
    set_output_delay -max 700 -clock clk_out [get_ports {cfg_ts_tick}]
    set_output_delay -min 40 -clock clk_out [get_ports {cfg_ts_tick}]
    # outputs, unused by otoe_host_dma
    set_output_delay -max 0 -clock clk_out [get_ports {sq_doorbell}]
    set_output_delay -min 0 -clock clk_out [get_ports {sq_doorbell}]
  }
  otoe_sess_table {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst}]
    # inputs, from otoe_fast_path
    set_input_delay -max 170 -clock clk_in [get_ports {txo_valid}]
    set_input_delay -min 70 -clock clk_in [get_ports {txo_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 330 -clock clk_in [get_ports {txo_data txo_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {txo_data txo_session}]
    # inputs, from otoe_host_dma
    set_input_delay -max 100 -clock clk_in [get_ports {hce_data hce_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {hce_data hce_session}]
    # inputs, from otoe_host_dma
    set_input_delay -max 110 -clock clk_in [get_ports {hce_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {hce_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 100 -clock clk_in [get_ports {preg_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {preg_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {preg_cfg preg_op preg_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {preg_cfg preg_op preg_session}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 290 -clock clk_in [get_ports {rxe_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {rxe_session}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 310 -clock clk_in [get_ports {rxe_valid}]
    set_input_delay -min 70 -clock clk_in [get_ports {rxe_valid}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 360 -clock clk_in [get_ports {rxe_data}]
    set_input_delay -min 60 -clock clk_in [get_ports {rxe_data}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 730 -clock clk_in [get_ports {rxd_valid}]
    set_input_delay -min 50 -clock clk_in [get_ports {rxd_valid}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 930 -clock clk_in [get_ports {rxd_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {rxd_session}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 100 -clock clk_in [get_ports {ex_out_rec_wr ex_out_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_out_rec_wr ex_out_valid}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 110 -clock clk_in [get_ports {ex_out_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_out_session}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 1240 -clock clk_in [get_ports {ex_out_rec}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_out_rec}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 1690 -clock clk_in [get_ports {ex_out_fx}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_out_fx}]
    # inputs, from otoe_timer_wheel
    set_input_delay -max 100 -clock clk_in [get_ports {tme_data tme_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {tme_data tme_session}]
    # inputs, from otoe_timer_wheel
    set_input_delay -max 110 -clock clk_in [get_ports {tme_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {tme_valid}]
    # outputs, to otoe_fast_path
    set_output_delay -max 200 -clock clk_out [get_ports {txo_ready}]
    set_output_delay -min 10 -clock clk_out [get_ports {txo_ready}]
    # outputs, to otoe_fast_path
    set_output_delay -max 250 -clock clk_out [get_ports {mir_cwnd_lim}]
    set_output_delay -min 50 -clock clk_out [get_ports {mir_cwnd_lim}]
    # outputs, to otoe_fast_path
    set_output_delay -max 1160 -clock clk_out [get_ports {rel_session}]
    set_output_delay -min 70 -clock clk_out [get_ports {rel_session}]
    # outputs, to otoe_fast_path
    set_output_delay -max 1160 -clock clk_out [get_ports {rel_valid}]
    set_output_delay -min 90 -clock clk_out [get_ports {rel_valid}]
    # outputs, to otoe_fast_path
    set_output_delay -max 1200 -clock clk_out [get_ports {rel_len}]
    set_output_delay -min 60 -clock clk_out [get_ports {rel_len}]
    # outputs, to otoe_fast_path
    set_output_delay -max 1480 -clock clk_out [get_ports {mir_credit}]
    set_output_delay -min 70 -clock clk_out [get_ports {mir_credit}]
    # outputs, to otoe_fast_path, otoe_host_dma, otoe_regs, otoe_rtx_buf, otoe_rx_deliver, otoe_rx_parse, otoe_timer_wheel, otoe_tx_sched
    set_output_delay -max 1450 -clock clk_out [get_ports {init_done}]
    set_output_delay -min 0 -clock clk_out [get_ports {init_done}]
    # outputs, to otoe_fast_path, otoe_host_dma, otoe_rtx_buf, otoe_tx_sched through the glue of the top
    set_output_delay -max 1630 -clock clk_out [get_ports {rbu_op rbu_valid}]
    set_output_delay -min 10 -clock clk_out [get_ports {rbu_op rbu_valid}]
    # outputs, to otoe_fast_path, otoe_host_dma, otoe_rtx_buf, otoe_tx_sched through the glue of the top
    set_output_delay -max 1650 -clock clk_out [get_ports {rbu_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {rbu_session}]
    # outputs, to otoe_fast_path, otoe_host_dma, otoe_tx_sched
    set_output_delay -max 610 -clock clk_out [get_ports {mir_mss}]
    set_output_delay -min 70 -clock clk_out [get_ports {mir_mss}]
    # outputs, to otoe_fast_path, otoe_host_dma, otoe_tx_sched
    set_output_delay -max 1510 -clock clk_out [get_ports {mir_est}]
    set_output_delay -min 40 -clock clk_out [get_ports {mir_est}]
    # outputs, to otoe_fast_path, otoe_tx_sched
    set_output_delay -max 160 -clock clk_out [get_ports {hs_wr_data}]
    set_output_delay -min -20 -clock clk_out [get_ports {hs_wr_data}]
    # outputs, to otoe_fast_path, otoe_tx_sched
    set_output_delay -max 330 -clock clk_out [get_ports {hs_wr_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {hs_wr_valid}]
    # outputs, to otoe_fast_path, otoe_tx_sched
    set_output_delay -max 370 -clock clk_out [get_ports {hs_wr_session}]
    set_output_delay -min 20 -clock clk_out [get_ports {hs_wr_session}]
    # outputs, to otoe_host_dma
    set_output_delay -max 150 -clock clk_out [get_ports {hev_session}]
    set_output_delay -min 30 -clock clk_out [get_ports {hev_session}]
    # outputs, to otoe_host_dma
    set_output_delay -max 510 -clock clk_out [get_ports {hev_valid}]
    set_output_delay -min 10 -clock clk_out [get_ports {hev_valid}]
    # outputs, to otoe_host_dma
    set_output_delay -max 550 -clock clk_out [get_ports {hev_data}]
    set_output_delay -min 10 -clock clk_out [get_ports {hev_data}]
    # outputs, to otoe_host_dma
    set_output_delay -max 620 -clock clk_out [get_ports {hce_ready}]
    set_output_delay -min 10 -clock clk_out [get_ports {hce_ready}]
    # outputs, to otoe_regs
    set_output_delay -max 50 -clock clk_out [get_ports {presp_rec}]
    set_output_delay -min 0 -clock clk_out [get_ports {presp_rec}]
    # outputs, to otoe_regs
    set_output_delay -max 100 -clock clk_out [get_ports {preg_ready}]
    set_output_delay -min 20 -clock clk_out [get_ports {preg_ready}]
    # outputs, to otoe_regs
    set_output_delay -max 110 -clock clk_out [get_ports {presp_ok}]
    set_output_delay -min 0 -clock clk_out [get_ports {presp_ok}]
    # outputs, to otoe_regs
    set_output_delay -max 250 -clock clk_out [get_ports {presp_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {presp_valid}]
    # outputs, to otoe_rtx_buf, otoe_tx_sched
    set_output_delay -max 1230 -clock clk_out [get_ports {rbu_seq}]
    set_output_delay -min 10 -clock clk_out [get_ports {rbu_seq}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 180 -clock clk_out [get_ports {rxv_session}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxv_session}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 1410 -clock clk_out [get_ports {rxv_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {rxv_valid}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 1460 -clock clk_out [get_ports {rxv_data}]
    set_output_delay -min 10 -clock clk_out [get_ports {rxv_data}]
    # outputs, to otoe_rx_parse
    set_output_delay -max 220 -clock clk_out [get_ports {rxe_ready}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxe_ready}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 20 -clock clk_out [get_ports {ex_in_session}]
    set_output_delay -min -20 -clock clk_out [get_ports {ex_in_session}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 1100 -clock clk_out [get_ports {ex_in_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {ex_in_valid}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 1590 -clock clk_out [get_ports {ex_in_event}]
    set_output_delay -min -20 -clock clk_out [get_ports {ex_in_event}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 1640 -clock clk_out [get_ports {ex_in_rec}]
    set_output_delay -min -20 -clock clk_out [get_ports {ex_in_rec}]
    # outputs, to otoe_timer_wheel
    set_output_delay -max 50 -clock clk_out [get_ports {tmw_data tmw_session tmw_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {tmw_data tmw_session tmw_valid}]
    # outputs, to otoe_timer_wheel
    set_output_delay -max 290 -clock clk_out [get_ports {tme_ready}]
    set_output_delay -min 20 -clock clk_out [get_ports {tme_ready}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 60 -clock clk_out [get_ports {mir_ack_now mir_ctl}]
    set_output_delay -min 0 -clock clk_out [get_ports {mir_ack_now mir_ctl}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 120 -clock clk_out [get_ports {nsw_seq}]
    set_output_delay -min 10 -clock clk_out [get_ports {nsw_seq}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 360 -clock clk_out [get_ports {nsw_valid}]
    set_output_delay -min 60 -clock clk_out [get_ports {nsw_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 380 -clock clk_out [get_ports {nsw_session}]
    set_output_delay -min 40 -clock clk_out [get_ports {nsw_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 440 -clock clk_out [get_ports {wb_session}]
    set_output_delay -min 20 -clock clk_out [get_ports {wb_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 440 -clock clk_out [get_ports {wb_src}]
    set_output_delay -min 40 -clock clk_out [get_ports {wb_src}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 440 -clock clk_out [get_ports {wb_valid}]
    set_output_delay -min 50 -clock clk_out [get_ports {wb_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 470 -clock clk_out [get_ports {mir_closed}]
    set_output_delay -min 50 -clock clk_out [get_ports {mir_closed}]
  }
  otoe_sess_exec {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {cfg_dack_ticks cfg_fw2_ticks cfg_keep_probes cfg_keep_ticks cfg_rcv_wnd cfg_rcv_wscale cfg_rto_init cfg_rto_limit cfg_rto_max cfg_rto_min cfg_syn_retries cfg_tw_ticks}]
    set_input_delay -min 40 -clock clk_in [get_ports {cfg_dack_ticks cfg_fw2_ticks cfg_keep_probes cfg_keep_ticks cfg_rcv_wnd cfg_rcv_wscale cfg_rto_init cfg_rto_limit cfg_rto_max cfg_rto_min cfg_syn_retries cfg_tw_ticks}]
    # inputs, from otoe_rx_deliver
    set_input_delay -max 100 -clock clk_in [get_ports {fin_hold}]
    set_input_delay -min 40 -clock clk_in [get_ports {fin_hold}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {ex_in_event}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_in_event}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {ex_in_session ex_in_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_in_session ex_in_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 390 -clock clk_in [get_ports {ex_in_rec}]
    set_input_delay -min 60 -clock clk_in [get_ports {ex_in_rec}]
    # inputs, from otoe_timer_wheel
    set_input_delay -max 110 -clock clk_in [get_ports {ts_now}]
    set_input_delay -min 40 -clock clk_in [get_ports {ts_now}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 100 -clock clk_in [get_ports {rtq_afull}]
    set_input_delay -min 40 -clock clk_in [get_ports {rtq_afull}]
    # outputs, to otoe_regs
    set_output_delay -max 810 -clock clk_out [get_ports {cnt_lr}]
    set_output_delay -min 0 -clock clk_out [get_ports {cnt_lr}]
    # outputs, to otoe_sess_table
    set_output_delay -max 100 -clock clk_out [get_ports {ex_out_fx}]
    set_output_delay -min 0 -clock clk_out [get_ports {ex_out_fx}]
    # outputs, to otoe_sess_table, otoe_tx_sched
    set_output_delay -max 90 -clock clk_out [get_ports {ex_out_rec_wr}]
    set_output_delay -min 0 -clock clk_out [get_ports {ex_out_rec_wr}]
    # outputs, to otoe_sess_table, otoe_tx_sched
    set_output_delay -max 170 -clock clk_out [get_ports {ex_out_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {ex_out_session}]
    # outputs, to otoe_sess_table, otoe_tx_sched
    set_output_delay -max 180 -clock clk_out [get_ports {ex_out_valid}]
    set_output_delay -min 10 -clock clk_out [get_ports {ex_out_valid}]
    # outputs, to otoe_sess_table, otoe_tx_sched
    set_output_delay -max 360 -clock clk_out [get_ports {ex_out_rec}]
    set_output_delay -min 0 -clock clk_out [get_ports {ex_out_rec}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1070 -clock clk_out [get_ports {rtq_seq}]
    set_output_delay -min 0 -clock clk_out [get_ports {rtq_seq}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1110 -clock clk_out [get_ports {rtq_end}]
    set_output_delay -min 10 -clock clk_out [get_ports {rtq_end}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1510 -clock clk_out [get_ports {rtq_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {rtq_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1590 -clock clk_out [get_ports {rtq_session}]
    set_output_delay -min 30 -clock clk_out [get_ports {rtq_session}]
  }
  otoe_timer_wheel {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst}]
    # inputs, from otoe_regs
    set_input_delay -max 100 -clock clk_in [get_ports {ts_preset_valid ts_preset_value}]
    set_input_delay -min 40 -clock clk_in [get_ports {ts_preset_valid ts_preset_value}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {cfg_ts_tick}]
    set_input_delay -min 40 -clock clk_in [get_ports {cfg_ts_tick}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {tmw_data tmw_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {tmw_data tmw_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done}]
    # inputs, from otoe_sess_table
    set_input_delay -max 160 -clock clk_in [get_ports {tmw_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {tmw_session}]
    # inputs, from otoe_sess_table
    set_input_delay -max 500 -clock clk_in [get_ports {tme_ready}]
    set_input_delay -min 40 -clock clk_in [get_ports {tme_ready}]
    # outputs, to otoe_fast_path, otoe_regs, otoe_sess_exec, otoe_tx_sched
    set_output_delay -max 1460 -clock clk_out [get_ports {ts_now}]
    set_output_delay -min -20 -clock clk_out [get_ports {ts_now}]
    # outputs, to otoe_sess_table
    set_output_delay -max 90 -clock clk_out [get_ports {tme_data}]
    set_output_delay -min 20 -clock clk_out [get_ports {tme_data}]
    # outputs, to otoe_sess_table
    set_output_delay -max 380 -clock clk_out [get_ports {tme_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {tme_valid}]
    # outputs, to otoe_sess_table
    set_output_delay -max 470 -clock clk_out [get_ports {tme_session}]
    set_output_delay -min 20 -clock clk_out [get_ports {tme_session}]
  }
  otoe_rx_parse {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst s_axis_rx_tdata s_axis_rx_tkeep s_axis_rx_tlast s_axis_rx_tuser s_axis_rx_tvalid}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst s_axis_rx_tdata s_axis_rx_tkeep s_axis_rx_tlast s_axis_rx_tuser s_axis_rx_tvalid}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {cfg_port_ip cfg_port_mac cfg_vlan_en cfg_vlan_id scfg_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {cfg_port_ip cfg_port_mac cfg_vlan_en cfg_vlan_id scfg_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 130 -clock clk_in [get_ports {scfg_session}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_session}]
    # inputs, from otoe_regs
    set_input_delay -max 140 -clock clk_in [get_ports {scfg_data}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_data}]
    # inputs, from otoe_rx_deliver
    set_input_delay -max 1000 -clock clk_in [get_ports {pfd_stored}]
    set_input_delay -min 20 -clock clk_in [get_ports {pfd_stored}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done}]
    # inputs, from otoe_sess_table
    set_input_delay -max 410 -clock clk_in [get_ports {rxe_ready}]
    set_input_delay -min 90 -clock clk_in [get_ports {rxe_ready}]
    # outputs, to engine ports, otoe_tx_sched
    set_output_delay -max 1000 -clock clk_out [get_ports {s_axis_rx_tready}]
    set_output_delay -min 0 -clock clk_out [get_ports {s_axis_rx_tready}]
    # outputs, to otoe_regs
    set_output_delay -max 770 -clock clk_out [get_ports {evq_drop}]
    set_output_delay -min 0 -clock clk_out [get_ports {evq_drop}]
    # outputs, to otoe_regs
    set_output_delay -max 810 -clock clk_out [get_ports {cnt_rxp}]
    set_output_delay -min 0 -clock clk_out [get_ports {cnt_rxp}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 540 -clock clk_out [get_ports {rxh_seq}]
    set_output_delay -min 20 -clock clk_out [get_ports {rxh_seq}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 550 -clock clk_out [get_ports {rxh_session}]
    set_output_delay -min 20 -clock clk_out [get_ports {rxh_session}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 1030 -clock clk_out [get_ports {rxh_valid}]
    set_output_delay -min 40 -clock clk_out [get_ports {rxh_valid}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 90 -clock clk_out [get_ports {pbw_data}]
    set_output_delay -min 0 -clock clk_out [get_ports {pbw_data}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 180 -clock clk_out [get_ports {pfd_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {pfd_session}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 760 -clock clk_out [get_ports {pbw_valid}]
    set_output_delay -min 10 -clock clk_out [get_ports {pbw_valid}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 1080 -clock clk_out [get_ports {pb_frame_start}]
    set_output_delay -min 40 -clock clk_out [get_ports {pb_frame_start}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 1260 -clock clk_out [get_ports {pfd_kind}]
    set_output_delay -min 0 -clock clk_out [get_ports {pfd_kind}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 1320 -clock clk_out [get_ports {pfd_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {pfd_valid}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 1410 -clock clk_out [get_ports {pfd_len}]
    set_output_delay -min 20 -clock clk_out [get_ports {pfd_len}]
    # outputs, to otoe_sess_table
    set_output_delay -max 90 -clock clk_out [get_ports {rxe_data}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxe_data}]
    # outputs, to otoe_sess_table
    set_output_delay -max 350 -clock clk_out [get_ports {rxe_valid}]
    set_output_delay -min 50 -clock clk_out [get_ports {rxe_valid}]
    # outputs, to otoe_sess_table
    set_output_delay -max 400 -clock clk_out [get_ports {rxe_session}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxe_session}]
    # outputs, to otoe_sess_table
    set_output_delay -max 430 -clock clk_out [get_ports {rxd_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {rxd_valid}]
    # outputs, to otoe_sess_table
    set_output_delay -max 470 -clock clk_out [get_ports {rxd_session}]
    set_output_delay -min 40 -clock clk_out [get_ports {rxd_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 50 -clock clk_out [get_ports {rxa_look rxa_look_session}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxa_look rxa_look_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 910 -clock clk_out [get_ports {rxa_ended}]
    set_output_delay -min -20 -clock clk_out [get_ports {rxa_ended}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1070 -clock clk_out [get_ports {rxa_valid}]
    set_output_delay -min 10 -clock clk_out [get_ports {rxa_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1130 -clock clk_out [get_ports {rxa_end}]
    set_output_delay -min 10 -clock clk_out [get_ports {rxa_end}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1170 -clock clk_out [get_ports {rxa_doff}]
    set_output_delay -min 40 -clock clk_out [get_ports {rxa_doff}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1190 -clock clk_out [get_ports {rxa_pure}]
    set_output_delay -min -20 -clock clk_out [get_ports {rxa_pure}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1260 -clock clk_out [get_ports {rxa_ack}]
    set_output_delay -min 50 -clock clk_out [get_ports {rxa_ack}]
    # outputs, unused by otoe_rx_deliver
    set_output_delay -max 0 -clock clk_out [get_ports {pbw_keep}]
    set_output_delay -min 0 -clock clk_out [get_ports {pbw_keep}]
  }
  otoe_rx_deliver {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst}]
    # inputs, from otoe_host_dma
    set_input_delay -max 340 -clock clk_in [get_ports {rxr_ready}]
    set_input_delay -min 0 -clock clk_in [get_ports {rxr_ready}]
    # inputs, from otoe_regs
    set_input_delay -max 100 -clock clk_in [get_ports {td_data td_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {td_data td_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {scfg_valid td_template}]
    set_input_delay -min 40 -clock clk_in [get_ports {scfg_valid td_template}]
    # inputs, from otoe_regs
    set_input_delay -max 130 -clock clk_in [get_ports {scfg_session}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_session}]
    # inputs, from otoe_regs
    set_input_delay -max 140 -clock clk_in [get_ports {scfg_data}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_data}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 100 -clock clk_in [get_ports {pb_frame_start pbw_data pbw_keep pbw_valid pfd_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {pb_frame_start pbw_data pbw_keep pbw_valid pfd_session}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 110 -clock clk_in [get_ports {pfd_kind pfd_len pfd_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {pfd_kind pfd_len pfd_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {rxv_data rxv_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {rxv_data rxv_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done}]
    # inputs, from otoe_sess_table
    set_input_delay -max 160 -clock clk_in [get_ports {rxv_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {rxv_session}]
    # outputs, to otoe_host_dma
    set_output_delay -max 50 -clock clk_out [get_ports {entries_in}]
    set_output_delay -min 0 -clock clk_out [get_ports {entries_in}]
    # outputs, to otoe_host_dma
    set_output_delay -max 460 -clock clk_out [get_ports {rxr_data}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxr_data}]
    # outputs, to otoe_host_dma
    set_output_delay -max 640 -clock clk_out [get_ports {rxr_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxr_valid}]
    # outputs, to otoe_host_dma
    set_output_delay -max 790 -clock clk_out [get_ports {entries_done}]
    set_output_delay -min 40 -clock clk_out [get_ports {entries_done}]
    # outputs, to otoe_regs
    set_output_delay -max 800 -clock clk_out [get_ports {cnt_rxd}]
    set_output_delay -min 0 -clock clk_out [get_ports {cnt_rxd}]
    # outputs, to otoe_rx_parse
    set_output_delay -max 140 -clock clk_out [get_ports {pfd_stored}]
    set_output_delay -min 0 -clock clk_out [get_ports {pfd_stored}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 90 -clock clk_out [get_ports {fin_hold}]
    set_output_delay -min 0 -clock clk_out [get_ports {fin_hold}]
    # outputs, unused by otoe_host_dma
    set_output_delay -max 0 -clock clk_out [get_ports {rxr_last}]
    set_output_delay -min 0 -clock clk_out [get_ports {rxr_last}]
  }
  otoe_fast_path {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {m_axis_tx_tready rst s_decide_commit s_decide_tag s_decide_valid s_late_data s_late_index s_late_tag s_late_valid s_trig_session s_trig_template s_trig_valid}]
    set_input_delay -min 0 -clock clk_in [get_ports {m_axis_tx_tready rst s_decide_commit s_decide_tag s_decide_valid s_late_data s_late_index s_late_tag s_late_valid s_trig_session s_trig_template s_trig_valid}]
    # inputs, from otoe_host_dma
    set_input_delay -max 110 -clock clk_in [get_ports {hr_len hr_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {hr_len hr_session}]
    # inputs, from otoe_host_dma
    set_input_delay -max 380 -clock clk_in [get_ports {hr_valid}]
    set_input_delay -min 60 -clock clk_in [get_ports {hr_valid}]
    # inputs, from otoe_host_dma, otoe_tx_sched through the glue of the top
    set_input_delay -max 100 -clock clk_in [get_ports {hrel_len hrel_session hrel_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {hrel_len hrel_session hrel_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 100 -clock clk_in [get_ports {td_data td_valid tw_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {td_data td_valid tw_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {cfg_port_ip cfg_port_mac cfg_vlan_en cfg_vlan_id cfg_vlan_pcp scfg_valid td_template tw_data tw_word}]
    set_input_delay -min 40 -clock clk_in [get_ports {cfg_port_ip cfg_port_mac cfg_vlan_en cfg_vlan_id cfg_vlan_pcp scfg_valid td_template tw_data tw_word}]
    # inputs, from otoe_regs
    set_input_delay -max 130 -clock clk_in [get_ports {scfg_session}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_session}]
    # inputs, from otoe_regs
    set_input_delay -max 140 -clock clk_in [get_ports {scfg_data tw_template}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_data tw_template}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 680 -clock clk_in [get_ports {cells_avail}]
    set_input_delay -min 60 -clock clk_in [get_ports {cells_avail}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 1030 -clock clk_in [get_ports {cells_room}]
    set_input_delay -min 60 -clock clk_in [get_ports {cells_room}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {hs_wr_data hs_wr_valid mir_credit mir_cwnd_lim mir_est mir_mss rel_len rel_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {hs_wr_data hs_wr_valid mir_credit mir_cwnd_lim mir_est mir_mss rel_len rel_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done}]
    # inputs, from otoe_sess_table
    set_input_delay -max 160 -clock clk_in [get_ports {hs_wr_session rel_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {hs_wr_session rel_session}]
    # inputs, from otoe_sess_table
    set_input_delay -max 370 -clock clk_in [get_ports {txo_ready}]
    set_input_delay -min 50 -clock clk_in [get_ports {txo_ready}]
    # inputs, from otoe_sess_table through the glue of the top
    set_input_delay -max 100 -clock clk_in [get_ports {srel_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {srel_valid}]
    # inputs, from otoe_sess_table through the glue of the top
    set_input_delay -max 160 -clock clk_in [get_ports {srel_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {srel_session}]
    # inputs, from otoe_timer_wheel
    set_input_delay -max 110 -clock clk_in [get_ports {ts_now}]
    set_input_delay -min 40 -clock clk_in [get_ports {ts_now}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 110 -clock clk_in [get_ports {bf_ack bf_kind bf_lead_data bf_len bf_raw bf_seq bf_session bf_tsecr bf_tsval}]
    set_input_delay -min 40 -clock clk_in [get_ports {bf_ack bf_kind bf_lead_data bf_len bf_raw bf_seq bf_session bf_tsecr bf_tsval}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 140 -clock clk_in [get_ports {bf_pay_off}]
    set_input_delay -min 40 -clock clk_in [get_ports {bf_pay_off}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 190 -clock clk_in [get_ports {bf_pure}]
    set_input_delay -min 70 -clock clk_in [get_ports {bf_pure}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 210 -clock clk_in [get_ports {tb_ok}]
    set_input_delay -min 50 -clock clk_in [get_ports {tb_ok}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 220 -clock clk_in [get_ports {bf_fin}]
    set_input_delay -min 60 -clock clk_in [get_ports {bf_fin}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 250 -clock clk_in [get_ports {nsq_rd_seq}]
    set_input_delay -min 10 -clock clk_in [get_ports {nsq_rd_seq}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 340 -clock clk_in [get_ports {bf_store}]
    set_input_delay -min 90 -clock clk_in [get_ports {bf_store}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 370 -clock clk_in [get_ports {bf_beat_last}]
    set_input_delay -min 90 -clock clk_in [get_ports {bf_beat_last}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 400 -clock clk_in [get_ports {bf_rel}]
    set_input_delay -min 60 -clock clk_in [get_ports {bf_rel}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 420 -clock clk_in [get_ports {bf_beat_keep}]
    set_input_delay -min 70 -clock clk_in [get_ports {bf_beat_keep}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 510 -clock clk_in [get_ports {bf_withdraw}]
    set_input_delay -min 100 -clock clk_in [get_ports {bf_withdraw}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 720 -clock clk_in [get_ports {bf_beat_valid}]
    set_input_delay -min 30 -clock clk_in [get_ports {bf_beat_valid}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 730 -clock clk_in [get_ports {bf_lead_ok}]
    set_input_delay -min 0 -clock clk_in [get_ports {bf_lead_ok}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 760 -clock clk_in [get_ports {bf_beat_data}]
    set_input_delay -min 60 -clock clk_in [get_ports {bf_beat_data}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 930 -clock clk_in [get_ports {bf_valid}]
    set_input_delay -min 30 -clock clk_in [get_ports {bf_valid}]
    # outputs, to engine ports
    set_output_delay -max 512 -clock clk_out [get_ports {m_axis_tx_tdata m_axis_tx_tkeep m_axis_tx_tlast m_axis_tx_tuser m_axis_tx_tvalid m_outcome_seq m_outcome_status m_outcome_tag s_trig_accept s_trig_reason s_trig_tag}]
    set_output_delay -min 0 -clock clk_out [get_ports {m_axis_tx_tdata m_axis_tx_tkeep m_axis_tx_tlast m_axis_tx_tuser m_axis_tx_tvalid m_outcome_seq m_outcome_status m_outcome_tag s_trig_accept s_trig_reason s_trig_tag}]
    # outputs, to engine ports, otoe_tx_sched
    set_output_delay -max 512 -clock clk_out [get_ports {m_outcome_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {m_outcome_valid}]
    # outputs, to engine ports, otoe_tx_sched
    set_output_delay -max 520 -clock clk_out [get_ports {m_outcome_session}]
    set_output_delay -min 0 -clock clk_out [get_ports {m_outcome_session}]
    # outputs, to otoe_host_dma
    set_output_delay -max 600 -clock clk_out [get_ports {hr_grant}]
    set_output_delay -min 30 -clock clk_out [get_ports {hr_grant}]
    # outputs, to otoe_host_dma
    set_output_delay -max 650 -clock clk_out [get_ports {hr_reason}]
    set_output_delay -min 50 -clock clk_out [get_ports {hr_reason}]
    # outputs, to otoe_regs
    set_output_delay -max 470 -clock clk_out [get_ports {tpl_busy}]
    set_output_delay -min 10 -clock clk_out [get_ports {tpl_busy}]
    # outputs, to otoe_regs
    set_output_delay -max 820 -clock clk_out [get_ports {cnt_fp}]
    set_output_delay -min 0 -clock clk_out [get_ports {cnt_fp}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 50 -clock clk_out [get_ports {cw_end_commit cw_end_sum}]
    set_output_delay -min 0 -clock clk_out [get_ports {cw_end_commit cw_end_sum}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 80 -clock clk_out [get_ports {cw_start_len cw_start_seq cw_word_data}]
    set_output_delay -min 10 -clock clk_out [get_ports {cw_start_len cw_start_seq cw_word_data}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 270 -clock clk_out [get_ports {cw_start_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {cw_start_session}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 310 -clock clk_out [get_ports {cw_end_valid cw_start_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {cw_end_valid cw_start_valid}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 370 -clock clk_out [get_ports {rsv_len}]
    set_output_delay -min 0 -clock clk_out [get_ports {rsv_len}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 420 -clock clk_out [get_ports {cw_word_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {cw_word_valid}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 500 -clock clk_out [get_ports {rsv_session}]
    set_output_delay -min -20 -clock clk_out [get_ports {rsv_session}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 500 -clock clk_out [get_ports {rsv_valid}]
    set_output_delay -min 0 -clock clk_out [get_ports {rsv_valid}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 1200 -clock clk_out [get_ports {rsv_rel_valid}]
    set_output_delay -min 80 -clock clk_out [get_ports {rsv_rel_valid}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 1240 -clock clk_out [get_ports {rsv_rel_session}]
    set_output_delay -min 100 -clock clk_out [get_ports {rsv_rel_session}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 1370 -clock clk_out [get_ports {rsv_rel_len}]
    set_output_delay -min 50 -clock clk_out [get_ports {rsv_rel_len}]
    # outputs, to otoe_sess_table
    set_output_delay -max 90 -clock clk_out [get_ports {txo_data}]
    set_output_delay -min 10 -clock clk_out [get_ports {txo_data}]
    # outputs, to otoe_sess_table
    set_output_delay -max 380 -clock clk_out [get_ports {txo_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {txo_valid}]
    # outputs, to otoe_sess_table
    set_output_delay -max 460 -clock clk_out [get_ports {txo_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {txo_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 120 -clock clk_out [get_ports {bf_lead}]
    set_output_delay -min 10 -clock clk_out [get_ports {bf_lead}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 230 -clock clk_out [get_ports {nsq_rd_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {nsq_rd_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 240 -clock clk_out [get_ports {bf_drop}]
    set_output_delay -min 30 -clock clk_out [get_ports {bf_drop}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 410 -clock clk_out [get_ports {bf_take}]
    set_output_delay -min 30 -clock clk_out [get_ports {bf_take}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 540 -clock clk_out [get_ports {tx_end}]
    set_output_delay -min 30 -clock clk_out [get_ports {tx_end}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 700 -clock clk_out [get_ports {sess_busy}]
    set_output_delay -min 30 -clock clk_out [get_ports {sess_busy}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 710 -clock clk_out [get_ports {tb_take_valid}]
    set_output_delay -min 60 -clock clk_out [get_ports {tb_take_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 800 -clock clk_out [get_ports {bf_beat_ready}]
    set_output_delay -min 20 -clock clk_out [get_ports {bf_beat_ready}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1010 -clock clk_out [get_ports {tb_take_session}]
    set_output_delay -min 40 -clock clk_out [get_ports {tb_take_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1260 -clock clk_out [get_ports {nsq_adv_len}]
    set_output_delay -min 40 -clock clk_out [get_ports {nsq_adv_len}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1370 -clock clk_out [get_ports {nsq_adv_fp}]
    set_output_delay -min 30 -clock clk_out [get_ports {nsq_adv_fp}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1390 -clock clk_out [get_ports {nsq_adv_valid}]
    set_output_delay -min 40 -clock clk_out [get_ports {nsq_adv_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1390 -clock clk_out [get_ports {proj_adj_valid}]
    set_output_delay -min 50 -clock clk_out [get_ports {proj_adj_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1400 -clock clk_out [get_ports {proj_adj_sub}]
    set_output_delay -min 90 -clock clk_out [get_ports {proj_adj_sub}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1410 -clock clk_out [get_ports {proj_adj_len}]
    set_output_delay -min 60 -clock clk_out [get_ports {proj_adj_len}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1480 -clock clk_out [get_ports {proj_adj_session}]
    set_output_delay -min 90 -clock clk_out [get_ports {proj_adj_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1510 -clock clk_out [get_ports {nsq_adv_session}]
    set_output_delay -min 80 -clock clk_out [get_ports {nsq_adv_session}]
  }
  otoe_tx_sched {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst}]
    # inputs, from engine ports, otoe_rx_parse
    set_input_delay -max 512 -clock clk_in [get_ports {rx_port_last}]
    set_input_delay -min 0 -clock clk_in [get_ports {rx_port_last}]
    # inputs, from otoe_fast_path
    set_input_delay -max 100 -clock clk_in [get_ports {proj_adj_len proj_adj_session proj_adj_sub proj_adj_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {proj_adj_len proj_adj_session proj_adj_sub proj_adj_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 110 -clock clk_in [get_ports {nsq_adv_fp}]
    set_input_delay -min 40 -clock clk_in [get_ports {nsq_adv_fp}]
    # inputs, from otoe_fast_path
    set_input_delay -max 180 -clock clk_in [get_ports {bf_beat_ready}]
    set_input_delay -min 20 -clock clk_in [get_ports {bf_beat_ready}]
    # inputs, from otoe_fast_path
    set_input_delay -max 300 -clock clk_in [get_ports {sess_busy}]
    set_input_delay -min 80 -clock clk_in [get_ports {sess_busy}]
    # inputs, from otoe_fast_path
    set_input_delay -max 380 -clock clk_in [get_ports {nsq_rd_session}]
    set_input_delay -min 90 -clock clk_in [get_ports {nsq_rd_session}]
    # inputs, from otoe_fast_path
    set_input_delay -max 740 -clock clk_in [get_ports {fo_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {fo_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 810 -clock clk_in [get_ports {tx_end}]
    set_input_delay -min 50 -clock clk_in [get_ports {tx_end}]
    # inputs, from otoe_fast_path
    set_input_delay -max 840 -clock clk_in [get_ports {nsq_adv_session}]
    set_input_delay -min 80 -clock clk_in [get_ports {nsq_adv_session}]
    # inputs, from otoe_fast_path
    set_input_delay -max 900 -clock clk_in [get_ports {nsq_adv_valid}]
    set_input_delay -min 70 -clock clk_in [get_ports {nsq_adv_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 980 -clock clk_in [get_ports {bf_drop}]
    set_input_delay -min 20 -clock clk_in [get_ports {bf_drop}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1000 -clock clk_in [get_ports {fo_session}]
    set_input_delay -min 70 -clock clk_in [get_ports {fo_session}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1120 -clock clk_in [get_ports {nsq_adv_len}]
    set_input_delay -min 60 -clock clk_in [get_ports {nsq_adv_len}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1320 -clock clk_in [get_ports {tb_take_valid}]
    set_input_delay -min 30 -clock clk_in [get_ports {tb_take_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1390 -clock clk_in [get_ports {tb_take_session}]
    set_input_delay -min 90 -clock clk_in [get_ports {tb_take_session}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1460 -clock clk_in [get_ports {bf_take}]
    set_input_delay -min 70 -clock clk_in [get_ports {bf_take}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1470 -clock clk_in [get_ports {bf_lead}]
    set_input_delay -min 60 -clock clk_in [get_ports {bf_lead}]
    # inputs, from otoe_host_dma
    set_input_delay -max 140 -clock clk_in [get_ports {hm_valid}]
    set_input_delay -min 50 -clock clk_in [get_ports {hm_valid}]
    # inputs, from otoe_host_dma
    set_input_delay -max 140 -clock clk_in [get_ports {hd_valid}]
    set_input_delay -min 60 -clock clk_in [get_ports {hd_valid}]
    # inputs, from otoe_host_dma
    set_input_delay -max 320 -clock clk_in [get_ports {hd_data}]
    set_input_delay -min 50 -clock clk_in [get_ports {hd_data}]
    # inputs, from otoe_host_dma
    set_input_delay -max 600 -clock clk_in [get_ports {hm_raw}]
    set_input_delay -min 70 -clock clk_in [get_ports {hm_raw}]
    # inputs, from otoe_host_dma
    set_input_delay -max 630 -clock clk_in [get_ports {hm_session}]
    set_input_delay -min 80 -clock clk_in [get_ports {hm_session}]
    # inputs, from otoe_host_dma
    set_input_delay -max 720 -clock clk_in [get_ports {hm_sum}]
    set_input_delay -min 70 -clock clk_in [get_ports {hm_sum}]
    # inputs, from otoe_host_dma
    set_input_delay -max 720 -clock clk_in [get_ports {hm_len}]
    set_input_delay -min 80 -clock clk_in [get_ports {hm_len}]
    # inputs, from otoe_host_dma
    set_input_delay -max 830 -clock clk_in [get_ports {hd_last}]
    set_input_delay -min 70 -clock clk_in [get_ports {hd_last}]
    # inputs, from otoe_host_dma
    set_input_delay -max 900 -clock clk_in [get_ports {hd_keep}]
    set_input_delay -min 90 -clock clk_in [get_ports {hd_keep}]
    # inputs, from otoe_host_dma through the glue of the top
    set_input_delay -max 100 -clock clk_in [get_ports {hb_ready}]
    set_input_delay -min 40 -clock clk_in [get_ports {hb_ready}]
    # inputs, from otoe_host_dma, otoe_tx_sched through the glue of the top
    set_input_delay -max 100 -clock clk_in [get_ports {tb_give_session tb_give_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {tb_give_session tb_give_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {cfg_port_ip cfg_port_mac cfg_vlan_en cfg_vlan_id cfg_vlan_pcp scfg_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {cfg_port_ip cfg_port_mac cfg_vlan_en cfg_vlan_id cfg_vlan_pcp scfg_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 130 -clock clk_in [get_ports {scfg_session}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_session}]
    # inputs, from otoe_regs
    set_input_delay -max 140 -clock clk_in [get_ports {scfg_data}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_data}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 100 -clock clk_in [get_ports {rr_rsp_found rr_rsp_skip rr_rsp_sum rr_rsp_valid rr_stale}]
    set_input_delay -min 40 -clock clk_in [get_ports {rr_rsp_found rr_rsp_skip rr_rsp_sum rr_rsp_valid rr_stale}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 110 -clock clk_in [get_ports {rr_rsp_len rr_rsp_seq}]
    set_input_delay -min 40 -clock clk_in [get_ports {rr_rsp_len rr_rsp_seq}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 220 -clock clk_in [get_ports {rr_data_last}]
    set_input_delay -min 50 -clock clk_in [get_ports {rr_data_last}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 220 -clock clk_in [get_ports {rr_req_ready}]
    set_input_delay -min 60 -clock clk_in [get_ports {rr_req_ready}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 240 -clock clk_in [get_ports {rr_data_valid}]
    set_input_delay -min 60 -clock clk_in [get_ports {rr_data_valid}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 270 -clock clk_in [get_ports {rr_data}]
    set_input_delay -min 50 -clock clk_in [get_ports {rr_data}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 110 -clock clk_in [get_ports {rxa_ended}]
    set_input_delay -min 40 -clock clk_in [get_ports {rxa_ended}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 640 -clock clk_in [get_ports {rxa_doff}]
    set_input_delay -min 70 -clock clk_in [get_ports {rxa_doff}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 670 -clock clk_in [get_ports {rxa_ack}]
    set_input_delay -min 70 -clock clk_in [get_ports {rxa_ack}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 780 -clock clk_in [get_ports {rxa_pure}]
    set_input_delay -min 60 -clock clk_in [get_ports {rxa_pure}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 850 -clock clk_in [get_ports {rxa_valid}]
    set_input_delay -min 90 -clock clk_in [get_ports {rxa_valid}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 920 -clock clk_in [get_ports {rxa_end}]
    set_input_delay -min 70 -clock clk_in [get_ports {rxa_end}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 990 -clock clk_in [get_ports {rxa_look_session}]
    set_input_delay -min 70 -clock clk_in [get_ports {rxa_look_session}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 1040 -clock clk_in [get_ports {rxa_look}]
    set_input_delay -min 50 -clock clk_in [get_ports {rxa_look}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 100 -clock clk_in [get_ports {ex_out_rec_wr ex_out_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_out_rec_wr ex_out_valid}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 110 -clock clk_in [get_ports {ex_out_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_out_session}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 300 -clock clk_in [get_ports {rtq_valid}]
    set_input_delay -min 50 -clock clk_in [get_ports {rtq_valid}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 480 -clock clk_in [get_ports {rtq_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {rtq_session}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 500 -clock clk_in [get_ports {rtq_seq}]
    set_input_delay -min 60 -clock clk_in [get_ports {rtq_seq}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 510 -clock clk_in [get_ports {rtq_end}]
    set_input_delay -min 60 -clock clk_in [get_ports {rtq_end}]
    # inputs, from otoe_sess_exec
    set_input_delay -max 1240 -clock clk_in [get_ports {ex_out_rec}]
    set_input_delay -min 40 -clock clk_in [get_ports {ex_out_rec}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {hs_wr_data hs_wr_valid mir_ack_now mir_closed mir_ctl mir_est mir_mss nsw_seq nsw_valid una_seq wb_src}]
    set_input_delay -min 40 -clock clk_in [get_ports {hs_wr_data hs_wr_valid mir_ack_now mir_closed mir_ctl mir_est mir_mss nsw_seq nsw_valid una_seq wb_src}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done wb_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done wb_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 160 -clock clk_in [get_ports {hs_wr_session nsw_session una_session wb_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {hs_wr_session nsw_session una_session wb_session}]
    # inputs, from otoe_sess_table through the glue of the top
    set_input_delay -max 100 -clock clk_in [get_ports {srel_valid una_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {srel_valid una_valid}]
    # inputs, from otoe_sess_table through the glue of the top
    set_input_delay -max 160 -clock clk_in [get_ports {srel_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {srel_session}]
    # inputs, from otoe_timer_wheel
    set_input_delay -max 110 -clock clk_in [get_ports {ts_now}]
    set_input_delay -min 40 -clock clk_in [get_ports {ts_now}]
    # outputs, open in the top
    set_output_delay -max 0 -clock clk_out [get_ports {bf_win}]
    set_output_delay -min 0 -clock clk_out [get_ports {bf_win}]
    # outputs, to otoe_fast_path
    set_output_delay -max 70 -clock clk_out [get_ports {bf_ack}]
    set_output_delay -min 0 -clock clk_out [get_ports {bf_ack}]
    # outputs, to otoe_fast_path
    set_output_delay -max 70 -clock clk_out [get_ports {bf_pure bf_tsecr}]
    set_output_delay -min 10 -clock clk_out [get_ports {bf_pure bf_tsecr}]
    # outputs, to otoe_fast_path
    set_output_delay -max 80 -clock clk_out [get_ports {bf_fin bf_kind bf_len bf_pay_off bf_raw bf_rel bf_seq bf_store bf_tsval}]
    set_output_delay -min 10 -clock clk_out [get_ports {bf_fin bf_kind bf_len bf_pay_off bf_raw bf_rel bf_seq bf_store bf_tsval}]
    # outputs, to otoe_fast_path
    set_output_delay -max 90 -clock clk_out [get_ports {bf_beat_keep bf_lead_data}]
    set_output_delay -min 20 -clock clk_out [get_ports {bf_beat_keep bf_lead_data}]
    # outputs, to otoe_fast_path
    set_output_delay -max 120 -clock clk_out [get_ports {bf_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {bf_session}]
    # outputs, to otoe_fast_path
    set_output_delay -max 320 -clock clk_out [get_ports {bf_withdraw}]
    set_output_delay -min 0 -clock clk_out [get_ports {bf_withdraw}]
    # outputs, to otoe_fast_path
    set_output_delay -max 330 -clock clk_out [get_ports {bf_lead_ok}]
    set_output_delay -min 40 -clock clk_out [get_ports {bf_lead_ok}]
    # outputs, to otoe_fast_path
    set_output_delay -max 390 -clock clk_out [get_ports {bf_valid}]
    set_output_delay -min 60 -clock clk_out [get_ports {bf_valid}]
    # outputs, to otoe_fast_path
    set_output_delay -max 490 -clock clk_out [get_ports {bf_beat_last bf_beat_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {bf_beat_last bf_beat_valid}]
    # outputs, to otoe_fast_path
    set_output_delay -max 710 -clock clk_out [get_ports {tb_ok}]
    set_output_delay -min 50 -clock clk_out [get_ports {tb_ok}]
    # outputs, to otoe_fast_path
    set_output_delay -max 1360 -clock clk_out [get_ports {bf_beat_data}]
    set_output_delay -min 80 -clock clk_out [get_ports {bf_beat_data}]
    # outputs, to otoe_fast_path
    set_output_delay -max 1370 -clock clk_out [get_ports {nsq_rd_seq}]
    set_output_delay -min 10 -clock clk_out [get_ports {nsq_rd_seq}]
    # outputs, to otoe_fast_path, otoe_rtx_buf through the glue of the top
    set_output_delay -max 1240 -clock clk_out [get_ports {hb_len}]
    set_output_delay -min 20 -clock clk_out [get_ports {hb_len}]
    # outputs, to otoe_fast_path, otoe_rtx_buf, otoe_tx_sched through the glue of the top
    set_output_delay -max 1060 -clock clk_out [get_ports {hb_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {hb_valid}]
    # outputs, to otoe_fast_path, otoe_rtx_buf, otoe_tx_sched through the glue of the top
    set_output_delay -max 1070 -clock clk_out [get_ports {hb_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {hb_session}]
    # outputs, to otoe_host_dma
    set_output_delay -max 570 -clock clk_out [get_ports {hm_ready}]
    set_output_delay -min 20 -clock clk_out [get_ports {hm_ready}]
    # outputs, to otoe_host_dma
    set_output_delay -max 720 -clock clk_out [get_ports {hd_ready}]
    set_output_delay -min 10 -clock clk_out [get_ports {hd_ready}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 160 -clock clk_out [get_ports {rr_data_ready}]
    set_output_delay -min 20 -clock clk_out [get_ports {rr_data_ready}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 560 -clock clk_out [get_ports {lk_seq}]
    set_output_delay -min 30 -clock clk_out [get_ports {lk_seq}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 570 -clock clk_out [get_ports {lk_session}]
    set_output_delay -min 30 -clock clk_out [get_ports {lk_session}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 630 -clock clk_out [get_ports {rr_req_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {rr_req_session}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 650 -clock clk_out [get_ports {rr_req_seq}]
    set_output_delay -min 10 -clock clk_out [get_ports {rr_req_seq}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 680 -clock clk_out [get_ports {lk_valid}]
    set_output_delay -min 50 -clock clk_out [get_ports {lk_valid}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 1020 -clock clk_out [get_ports {lk_maybe}]
    set_output_delay -min 40 -clock clk_out [get_ports {lk_maybe}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 1060 -clock clk_out [get_ports {rr_req_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {rr_req_valid}]
    # outputs, to otoe_rtx_buf
    set_output_delay -max 1110 -clock clk_out [get_ports {rr_abort}]
    set_output_delay -min 20 -clock clk_out [get_ports {rr_abort}]
    # outputs, to otoe_sess_exec
    set_output_delay -max 270 -clock clk_out [get_ports {rtq_afull}]
    set_output_delay -min 10 -clock clk_out [get_ports {rtq_afull}]
  }
  otoe_rtx_buf {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {rst}]
    set_input_delay -min 0 -clock clk_in [get_ports {rst}]
    # inputs, from otoe_fast_path
    set_input_delay -max 320 -clock clk_in [get_ports {cw_end_valid}]
    set_input_delay -min 70 -clock clk_in [get_ports {cw_end_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 340 -clock clk_in [get_ports {cw_end_commit cw_end_sum}]
    set_input_delay -min 60 -clock clk_in [get_ports {cw_end_commit cw_end_sum}]
    # inputs, from otoe_fast_path
    set_input_delay -max 340 -clock clk_in [get_ports {cw_start_valid cw_word_valid}]
    set_input_delay -min 70 -clock clk_in [get_ports {cw_start_valid cw_word_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 370 -clock clk_in [get_ports {cw_start_seq cw_start_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {cw_start_seq cw_start_session}]
    # inputs, from otoe_fast_path
    set_input_delay -max 370 -clock clk_in [get_ports {cw_start_len}]
    set_input_delay -min 70 -clock clk_in [get_ports {cw_start_len}]
    # inputs, from otoe_fast_path
    set_input_delay -max 400 -clock clk_in [get_ports {cw_word_data}]
    set_input_delay -min 60 -clock clk_in [get_ports {cw_word_data}]
    # inputs, from otoe_fast_path
    set_input_delay -max 890 -clock clk_in [get_ports {rsv_rel_session}]
    set_input_delay -min 70 -clock clk_in [get_ports {rsv_rel_session}]
    # inputs, from otoe_fast_path
    set_input_delay -max 900 -clock clk_in [get_ports {rsv_rel_valid}]
    set_input_delay -min 90 -clock clk_in [get_ports {rsv_rel_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1010 -clock clk_in [get_ports {rsv_rel_len}]
    set_input_delay -min 70 -clock clk_in [get_ports {rsv_rel_len}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1290 -clock clk_in [get_ports {rsv_valid}]
    set_input_delay -min 20 -clock clk_in [get_ports {rsv_valid}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1360 -clock clk_in [get_ports {rsv_session}]
    set_input_delay -min 80 -clock clk_in [get_ports {rsv_session}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1380 -clock clk_in [get_ports {rsv_len}]
    set_input_delay -min 10 -clock clk_in [get_ports {rsv_len}]
    # inputs, from otoe_host_dma, otoe_tx_sched through the glue of the top
    set_input_delay -max 100 -clock clk_in [get_ports {hrel_len hrel_session hrel_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {hrel_len hrel_session hrel_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {scfg_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {scfg_valid}]
    # inputs, from otoe_regs
    set_input_delay -max 130 -clock clk_in [get_ports {scfg_session}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_session}]
    # inputs, from otoe_regs
    set_input_delay -max 140 -clock clk_in [get_ports {scfg_data}]
    set_input_delay -min 50 -clock clk_in [get_ports {scfg_data}]
    # inputs, from otoe_rx_parse
    set_input_delay -max 100 -clock clk_in [get_ports {ah_seq ah_session ah_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {ah_seq ah_session ah_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {rbu_op rbu_seq rbu_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {rbu_op rbu_seq rbu_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done}]
    # inputs, from otoe_sess_table
    set_input_delay -max 160 -clock clk_in [get_ports {rbu_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {rbu_session}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 230 -clock clk_in [get_ports {rr_data_ready}]
    set_input_delay -min 50 -clock clk_in [get_ports {rr_data_ready}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 320 -clock clk_in [get_ports {rr_abort}]
    set_input_delay -min 10 -clock clk_in [get_ports {rr_abort}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 540 -clock clk_in [get_ports {rr_req_valid}]
    set_input_delay -min 60 -clock clk_in [get_ports {rr_req_valid}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 710 -clock clk_in [get_ports {rr_req_seq}]
    set_input_delay -min 30 -clock clk_in [get_ports {rr_req_seq}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 710 -clock clk_in [get_ports {rr_req_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {rr_req_session}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 1000 -clock clk_in [get_ports {lk_maybe}]
    set_input_delay -min 40 -clock clk_in [get_ports {lk_maybe}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 1020 -clock clk_in [get_ports {lk_valid}]
    set_input_delay -min 50 -clock clk_in [get_ports {lk_valid}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 1070 -clock clk_in [get_ports {lk_session}]
    set_input_delay -min 40 -clock clk_in [get_ports {lk_session}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 1080 -clock clk_in [get_ports {lk_seq}]
    set_input_delay -min 0 -clock clk_in [get_ports {lk_seq}]
    # outputs, to otoe_fast_path
    set_output_delay -max 730 -clock clk_out [get_ports {cells_avail}]
    set_output_delay -min 30 -clock clk_out [get_ports {cells_avail}]
    # outputs, to otoe_fast_path
    set_output_delay -max 810 -clock clk_out [get_ports {cells_room}]
    set_output_delay -min 60 -clock clk_out [get_ports {cells_room}]
    # outputs, to otoe_host_dma
    set_output_delay -max 800 -clock clk_out [get_ports {sess_drained}]
    set_output_delay -min 80 -clock clk_out [get_ports {sess_drained}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 70 -clock clk_out [get_ports {rr_rsp_skip}]
    set_output_delay -min 0 -clock clk_out [get_ports {rr_rsp_skip}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 80 -clock clk_out [get_ports {rr_data}]
    set_output_delay -min 0 -clock clk_out [get_ports {rr_data}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 90 -clock clk_out [get_ports {rr_data_last}]
    set_output_delay -min 0 -clock clk_out [get_ports {rr_data_last}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 590 -clock clk_out [get_ports {rr_stale}]
    set_output_delay -min 30 -clock clk_out [get_ports {rr_stale}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 670 -clock clk_out [get_ports {rr_rsp_found}]
    set_output_delay -min 0 -clock clk_out [get_ports {rr_rsp_found}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 740 -clock clk_out [get_ports {rr_data_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {rr_data_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1100 -clock clk_out [get_ports {rr_rsp_sum}]
    set_output_delay -min 10 -clock clk_out [get_ports {rr_rsp_sum}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1200 -clock clk_out [get_ports {rr_rsp_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {rr_rsp_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1220 -clock clk_out [get_ports {rr_req_ready}]
    set_output_delay -min 20 -clock clk_out [get_ports {rr_req_ready}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1480 -clock clk_out [get_ports {rr_rsp_len}]
    set_output_delay -min 20 -clock clk_out [get_ports {rr_rsp_len}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1520 -clock clk_out [get_ports {rr_rsp_seq}]
    set_output_delay -min 30 -clock clk_out [get_ports {rr_rsp_seq}]
  }
  otoe_host_dma {
    # inputs, from engine ports
    set_input_delay -max 512 -clock clk_in [get_ports {m_axi_arready m_axi_awready m_axi_bid m_axi_bresp m_axi_bvalid m_axi_rdata m_axi_rid m_axi_rlast m_axi_rresp m_axi_rvalid m_axi_wready rst}]
    set_input_delay -min 0 -clock clk_in [get_ports {m_axi_arready m_axi_awready m_axi_bid m_axi_bresp m_axi_bvalid m_axi_rdata m_axi_rid m_axi_rlast m_axi_rresp m_axi_rvalid m_axi_wready rst}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1330 -clock clk_in [get_ports {hr_grant}]
    set_input_delay -min 20 -clock clk_in [get_ports {hr_grant}]
    # inputs, from otoe_fast_path
    set_input_delay -max 1350 -clock clk_in [get_ports {hr_reason}]
    set_input_delay -min 0 -clock clk_in [get_ports {hr_reason}]
    # inputs, from otoe_regs
    set_input_delay -max 100 -clock clk_in [get_ports {sq_doorbell}]
    set_input_delay -min 40 -clock clk_in [get_ports {sq_doorbell}]
    # inputs, from otoe_regs
    set_input_delay -max 110 -clock clk_in [get_ports {cfg_dma_en cfg_irq_mod_count cfg_irq_mod_time cfg_rq_base cfg_rq_ci cfg_rq_size_log2 cfg_sq_base cfg_sq_pi cfg_sq_size_log2}]
    set_input_delay -min 40 -clock clk_in [get_ports {cfg_dma_en cfg_irq_mod_count cfg_irq_mod_time cfg_rq_base cfg_rq_ci cfg_rq_size_log2 cfg_sq_base cfg_sq_pi cfg_sq_size_log2}]
    # inputs, from otoe_rtx_buf
    set_input_delay -max 100 -clock clk_in [get_ports {sess_drained}]
    set_input_delay -min 40 -clock clk_in [get_ports {sess_drained}]
    # inputs, from otoe_rx_deliver
    set_input_delay -max 100 -clock clk_in [get_ports {rxr_data rxr_last}]
    set_input_delay -min 40 -clock clk_in [get_ports {rxr_data rxr_last}]
    # inputs, from otoe_rx_deliver
    set_input_delay -max 110 -clock clk_in [get_ports {rxd_entries_done rxd_entries_in rxr_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {rxd_entries_done rxd_entries_in rxr_valid}]
    # inputs, from otoe_sess_table
    set_input_delay -max 100 -clock clk_in [get_ports {hev_data hev_valid mir_est mir_mss}]
    set_input_delay -min 40 -clock clk_in [get_ports {hev_data hev_valid mir_est mir_mss}]
    # inputs, from otoe_sess_table
    set_input_delay -max 110 -clock clk_in [get_ports {init_done}]
    set_input_delay -min 40 -clock clk_in [get_ports {init_done}]
    # inputs, from otoe_sess_table
    set_input_delay -max 130 -clock clk_in [get_ports {hev_session}]
    set_input_delay -min 50 -clock clk_in [get_ports {hev_session}]
    # inputs, from otoe_sess_table
    set_input_delay -max 520 -clock clk_in [get_ports {hce_ready}]
    set_input_delay -min 50 -clock clk_in [get_ports {hce_ready}]
    # inputs, from otoe_sess_table through the glue of the top
    set_input_delay -max 100 -clock clk_in [get_ports {srel_valid}]
    set_input_delay -min 40 -clock clk_in [get_ports {srel_valid}]
    # inputs, from otoe_sess_table through the glue of the top
    set_input_delay -max 160 -clock clk_in [get_ports {srel_session}]
    set_input_delay -min 60 -clock clk_in [get_ports {srel_session}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 340 -clock clk_in [get_ports {hd_ready}]
    set_input_delay -min 70 -clock clk_in [get_ports {hd_ready}]
    # inputs, from otoe_tx_sched
    set_input_delay -max 680 -clock clk_in [get_ports {hm_ready}]
    set_input_delay -min 90 -clock clk_in [get_ports {hm_ready}]
    # outputs, to engine ports
    set_output_delay -max 512 -clock clk_out [get_ports {m_axi_araddr m_axi_arburst m_axi_arcache m_axi_arid m_axi_arlen m_axi_arlock m_axi_arprot m_axi_arsize m_axi_arvalid m_axi_awaddr m_axi_awburst m_axi_awcache m_axi_awid m_axi_awlen m_axi_awlock m_axi_awprot m_axi_awsize m_axi_awvalid m_axi_bready m_axi_rready m_axi_wdata m_axi_wlast m_axi_wstrb m_axi_wvalid}]
    set_output_delay -min 0 -clock clk_out [get_ports {m_axi_araddr m_axi_arburst m_axi_arcache m_axi_arid m_axi_arlen m_axi_arlock m_axi_arprot m_axi_arsize m_axi_arvalid m_axi_awaddr m_axi_awburst m_axi_awcache m_axi_awid m_axi_awlen m_axi_awlock m_axi_awprot m_axi_awsize m_axi_awvalid m_axi_bready m_axi_rready m_axi_wdata m_axi_wlast m_axi_wstrb m_axi_wvalid}]
    # outputs, to otoe_fast_path
    set_output_delay -max 160 -clock clk_out [get_ports {hr_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {hr_valid}]
    # outputs, to otoe_fast_path
    set_output_delay -max 900 -clock clk_out [get_ports {hr_len}]
    set_output_delay -min 0 -clock clk_out [get_ports {hr_len}]
    # outputs, to otoe_fast_path
    set_output_delay -max 1220 -clock clk_out [get_ports {hr_session}]
    set_output_delay -min 130 -clock clk_out [get_ports {hr_session}]
    # outputs, to otoe_fast_path, otoe_rtx_buf through the glue of the top
    set_output_delay -max 1240 -clock clk_out [get_ports {hrel_len}]
    set_output_delay -min 20 -clock clk_out [get_ports {hrel_len}]
    # outputs, to otoe_fast_path, otoe_rtx_buf, otoe_tx_sched through the glue of the top
    set_output_delay -max 1070 -clock clk_out [get_ports {hrel_session}]
    set_output_delay -min 10 -clock clk_out [get_ports {hrel_session}]
    # outputs, to otoe_fast_path, otoe_rtx_buf, otoe_tx_sched through the glue of the top
    set_output_delay -max 1240 -clock clk_out [get_ports {hrel_valid}]
    set_output_delay -min 10 -clock clk_out [get_ports {hrel_valid}]
    # outputs, to otoe_regs
    set_output_delay -max 90 -clock clk_out [get_ports {irq_event}]
    set_output_delay -min 0 -clock clk_out [get_ports {irq_event}]
    # outputs, to otoe_regs
    set_output_delay -max 320 -clock clk_out [get_ports {dma_rq_pi}]
    set_output_delay -min 30 -clock clk_out [get_ports {dma_rq_pi}]
    # outputs, to otoe_regs
    set_output_delay -max 350 -clock clk_out [get_ports {dma_sq_ci}]
    set_output_delay -min 50 -clock clk_out [get_ports {dma_sq_ci}]
    # outputs, to otoe_regs
    set_output_delay -max 350 -clock clk_out [get_ports {dma_status}]
    set_output_delay -min 60 -clock clk_out [get_ports {dma_status}]
    # outputs, to otoe_regs
    set_output_delay -max 810 -clock clk_out [get_ports {cnt_dma}]
    set_output_delay -min 0 -clock clk_out [get_ports {cnt_dma}]
    # outputs, to otoe_rx_deliver
    set_output_delay -max 880 -clock clk_out [get_ports {rxr_ready}]
    set_output_delay -min 20 -clock clk_out [get_ports {rxr_ready}]
    # outputs, to otoe_sess_table
    set_output_delay -max 100 -clock clk_out [get_ports {hce_data}]
    set_output_delay -min 10 -clock clk_out [get_ports {hce_data}]
    # outputs, to otoe_sess_table
    set_output_delay -max 320 -clock clk_out [get_ports {hce_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {hce_valid}]
    # outputs, to otoe_sess_table
    set_output_delay -max 520 -clock clk_out [get_ports {hce_session}]
    set_output_delay -min 30 -clock clk_out [get_ports {hce_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 130 -clock clk_out [get_ports {hd_data}]
    set_output_delay -min 10 -clock clk_out [get_ports {hd_data}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 130 -clock clk_out [get_ports {hm_sum}]
    set_output_delay -min 30 -clock clk_out [get_ports {hm_sum}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 310 -clock clk_out [get_ports {hm_valid}]
    set_output_delay -min 30 -clock clk_out [get_ports {hm_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 620 -clock clk_out [get_ports {hm_session}]
    set_output_delay -min 50 -clock clk_out [get_ports {hm_session}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 800 -clock clk_out [get_ports {hd_valid}]
    set_output_delay -min 20 -clock clk_out [get_ports {hd_valid}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 840 -clock clk_out [get_ports {hm_len}]
    set_output_delay -min 20 -clock clk_out [get_ports {hm_len}]
    # outputs, to otoe_tx_sched
    set_output_delay -max 1400 -clock clk_out [get_ports {hm_raw}]
    set_output_delay -min 20 -clock clk_out [get_ports {hm_raw}]
    # outputs, unused by otoe_tx_sched
    set_output_delay -max 0 -clock clk_out [get_ports {hd_keep hd_last}]
    set_output_delay -min 0 -clock clk_out [get_ports {hd_keep hd_last}]
  }
  default {
    error "no boundary figures for [current_design]"
  }
}
