// Orewa-TOE top level
module otoe_top #(
    parameter SESSIONS  = 64,
    parameter CELLS     = 2048,
    parameter TEMPLATES = 256
) (
    input wire clk,
    input wire rst,

    // MAC transmit
    output wire [63:0] m_axis_tx_tdata,
    output wire [ 7:0] m_axis_tx_tkeep,
    output wire        m_axis_tx_tvalid,
    input  wire        m_axis_tx_tready,
    output wire        m_axis_tx_tlast,
    output wire        m_axis_tx_tuser,

    // MAC receive
    input  wire [63:0] s_axis_rx_tdata,
    input  wire [ 7:0] s_axis_rx_tkeep,
    input  wire        s_axis_rx_tvalid,
    output wire        s_axis_rx_tready,
    input  wire        s_axis_rx_tlast,
    input  wire        s_axis_rx_tuser,

    // Trigger
    input  wire                         s_trig_valid,
    input  wire [$clog2(SESSIONS)-1:0]  s_trig_session,
    input  wire [$clog2(TEMPLATES)-1:0] s_trig_template,
    output wire                         s_trig_accept,
    output wire [                  3:0] s_trig_reason,
    output wire [                  3:0] s_trig_tag,

    // Late field
    input wire        s_late_valid,
    input wire [ 3:0] s_late_tag,
    input wire [ 1:0] s_late_index,
    input wire [63:0] s_late_data,

    // Decision
    input wire       s_decide_valid,
    input wire [3:0] s_decide_tag,
    input wire       s_decide_commit,

    // Outcome
    output wire                        m_outcome_valid,
    output wire [                 3:0] m_outcome_tag,
    output wire [                 3:0] m_outcome_status,
    output wire [                31:0] m_outcome_seq,
    output wire [$clog2(SESSIONS)-1:0] m_outcome_session,

    // Registers
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // Host memory
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [ 3:0] m_axi_awid,
    output wire [63:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire        m_axi_awlock,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    output wire [ 3:0] m_axi_arid,
    output wire [63:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire        m_axi_arlock,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready,
    input  wire [ 3:0] m_axi_rid,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,

    // Interrupt
    output wire irq
);

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam CID_W = $clog2(CELLS);
  localparam CCNT_W = CID_W + 1;

  // Global configuration
  wire                           init_done;
  wire [                   47:0] cfg_port_mac;
  wire [                   31:0] cfg_port_ip;
  wire                           cfg_vlan_en;
  wire [                   11:0] cfg_vlan_id;
  wire [                    2:0] cfg_vlan_pcp;
  wire [                   31:0] cfg_rcv_wnd;
  wire [                    3:0] cfg_rcv_wscale;
  wire [                   31:0] cfg_ts_tick;
  wire                           ts_preset_valid;
  wire [                   31:0] ts_preset_value;
  wire [                   31:0] ts_now;
  wire [                   23:0] cfg_rto_min;
  wire [                   23:0] cfg_rto_max;
  wire [                   23:0] cfg_rto_init;
  wire [                   15:0] cfg_dack_ticks;
  wire [                   31:0] cfg_keep_ticks;
  wire [                   31:0] cfg_tw_ticks;
  wire [                    3:0] cfg_syn_retries;
  wire [                    3:0] cfg_keep_probes;
  wire [                    3:0] cfg_rto_limit;
  wire [                   29:0] cfg_fw2_ticks;

  // Host DMA configuration and status
  wire [                   63:0] cfg_sq_base;
  wire [                    3:0] cfg_sq_size_log2;
  wire [                   15:0] cfg_sq_pi;
  wire                           sq_doorbell;
  wire [                   63:0] cfg_rq_base;
  wire [                    4:0] cfg_rq_size_log2;
  wire [                   31:0] cfg_rq_ci;
  wire [                    1:0] cfg_dma_en;
  wire [                   15:0] cfg_irq_mod_count;
  wire [                   31:0] cfg_irq_mod_time;
  wire [                   15:0] dma_sq_ci;
  wire [                   31:0] dma_rq_pi;
  wire [                    7:0] dma_status;
  wire [              IRQ_W-1:0] irq_event;

  // Session configuration broadcast
  wire                           scfg_valid;
  wire [              SID_W-1:0] scfg_session;
  wire [             SCFG_W-1:0] scfg_data;

  // Template writes
  wire                           tw_valid;
  wire [              TPL_W-1:0] tw_template;
  wire [                    1:0] tw_word;
  wire [          WORD256_W-1:0] tw_data;
  wire                           td_valid;
  wire [              TPL_W-1:0] td_template;
  wire [            TDESC_W-1:0] td_data;
  wire                           tpl_busy;

  // Register requests into the pipeline
  wire                           preg_valid;
  wire                           preg_ready;
  wire [              SID_W-1:0] preg_session;
  wire [              ROP_W-1:0] preg_op;
  wire [             SCFG_W-1:0] preg_cfg;
  wire                           presp_valid;
  wire                           presp_ok;
  wire [              REC_W-1:0] presp_rec;

  // Pipeline requesters
  wire                           txo_valid;
  wire                           txo_ready;
  wire [              SID_W-1:0] txo_session;
  wire [              TXE_W-1:0] txo_data;
  wire                           rxe_valid;
  wire                           rxe_ready;
  wire [              SID_W-1:0] rxe_session;
  wire [              RXE_W-1:0] rxe_data;
  wire                           tme_valid;
  wire                           tme_ready;
  wire [              SID_W-1:0] tme_session;
  wire [              TME_W-1:0] tme_data;
  wire                           hce_valid;
  wire                           hce_ready;
  wire [              SID_W-1:0] hce_session;
  wire [              HCE_W-1:0] hce_data;

  // Execute stages
  wire                           ex_in_valid;
  wire [              SID_W-1:0] ex_in_session;
  wire [               EV_W-1:0] ex_in_event;
  wire [              REC_W-1:0] ex_in_rec;
  wire                           ex_out_valid;
  wire [              SID_W-1:0] ex_out_session;
  wire                           ex_out_rec_wr;
  wire [              REC_W-1:0] ex_out_rec;
  wire [               FX_W-1:0] ex_out_fx;
  wire                           rtq_valid;
  wire [              SID_W-1:0] rtq_session;
  wire [              SEQ_W-1:0] rtq_seq;
  wire [              SEQ_W-1:0] rtq_end;
  wire                           rtq_afull;
  wire                           lk_valid;
  wire                           lk_maybe;
  wire [              SID_W-1:0] lk_session;
  wire [              SEQ_W-1:0] lk_seq;

  // Write-back side effects
  wire [           SESSIONS-1:0] mir_est;
  wire [           SESSIONS-1:0] mir_closed;
  wire [  SESSIONS*CREDIT_W-1:0] mir_credit;
  wire [           SESSIONS-1:0] mir_ack_now;
  wire [     SESSIONS*CTL_W-1:0] mir_ctl;
  wire [        SESSIONS*16-1:0] mir_mss;
  wire [           SESSIONS-1:0] mir_cwnd_lim;
  wire                           wb_valid;
  wire [              SID_W-1:0] wb_session;
  wire [              EVS_W-1:0] wb_src;
  wire                           hs_wr_valid;
  wire [              SID_W-1:0] hs_wr_session;
  wire [               HS_W-1:0] hs_wr_data;
  wire                           tmw_valid;
  wire [              SID_W-1:0] tmw_session;
  wire [              TMW_W-1:0] tmw_data;
  wire                           rbu_valid;
  wire [              SID_W-1:0] rbu_session;
  wire [              RBU_W-1:0] rbu_op;
  wire [              SEQ_W-1:0] rbu_seq;
  wire                           srel_valid;
  wire [              SID_W-1:0] srel_session;
  wire                           una_valid;
  wire                           rxv_valid;
  wire [              SID_W-1:0] rxv_session;
  wire [              RXV_W-1:0] rxv_data;
  wire                           hev_valid;
  wire [              SID_W-1:0] hev_session;
  wire [             HEVB_W-1:0] hev_data;
  wire                           rel_valid;
  wire [              SID_W-1:0] rel_session;
  wire [              LEN_W-1:0] rel_len;
  wire                           nsw_valid;
  wire [              SID_W-1:0] nsw_session;
  wire [              SEQ_W-1:0] nsw_seq;

  // Send credit, tokens and cells
  wire [           SESSIONS-1:0] tb_ok;
  wire                           tb_take_valid;
  wire [              SID_W-1:0] tb_take_session;
  wire [           SESSIONS-1:0] sess_busy;
  wire                           tx_end;
  wire [             CCNT_W-1:0] cells_avail;
  wire [    SESSIONS*CCNT_W-1:0] cells_room;
  wire [           SESSIONS-1:0] sess_drained;
  wire                           rsv_valid;
  wire [              SID_W-1:0] rsv_session;
  wire [              LEN_W-1:0] rsv_len;
  wire                           rsv_rel_valid;
  wire [              SID_W-1:0] rsv_rel_session;
  wire [              LEN_W-1:0] rsv_rel_len;
  wire                           hrel_valid;
  wire [              SID_W-1:0] hrel_session;
  wire [              LEN_W-1:0] hrel_len;
  wire                           dma_hrel_valid;
  wire [              SID_W-1:0] dma_hrel_session;
  wire [              LEN_W-1:0] dma_hrel_len;
  wire                           hb_valid;
  wire                           hb_ready;
  wire [              SID_W-1:0] hb_session;
  wire [              LEN_W-1:0] hb_len;
  wire                           hr_valid;
  wire [              SID_W-1:0] hr_session;
  wire [              LEN_W-1:0] hr_len;
  wire                           hr_grant;
  wire [           REASON_W-1:0] hr_reason;

  // Next-sequence table
  wire [              SID_W-1:0] nsq_rd_session;
  wire [              SEQ_W-1:0] nsq_rd_seq;
  wire                           nsq_adv_valid;
  wire [              SID_W-1:0] nsq_adv_session;
  wire [              LEN_W-1:0] nsq_adv_len;
  wire                           nsq_adv_fp;
  wire                           proj_adj_valid;
  wire                           proj_adj_sub;
  wire [              SID_W-1:0] proj_adj_session;
  wire [              LEN_W-1:0] proj_adj_len;

  // Builder frames to the output stage
  wire                           bf_valid;
  wire                           bf_take;
  wire [              TXK_W-1:0] bf_kind;
  wire                           bf_raw;
  wire [              SID_W-1:0] bf_session;
  wire [              SEQ_W-1:0] bf_seq;
  wire [              LEN_W-1:0] bf_len;
  wire [              LEN_W-1:0] bf_rel;
  wire [              SEQ_W-1:0] bf_ack;
  wire                           bf_pure;
  wire                           bf_drop;
  wire                           bf_withdraw;
  wire [               TS_W-1:0] bf_tsval;
  wire [               TS_W-1:0] bf_tsecr;
  wire                           bf_fin;
  wire                           bf_store;
  wire [                    6:0] bf_pay_off;
  wire                           bf_lead_ok;
  wire [                   63:0] bf_lead_data;
  wire                           bf_lead;
  wire                           bf_beat_valid;
  wire                           bf_beat_ready;
  wire [                   63:0] bf_beat_data;
  wire [                    7:0] bf_beat_keep;
  wire                           bf_beat_last;

  // Cell writes from the output stage
  wire                           cw_start_valid;
  wire [              SID_W-1:0] cw_start_session;
  wire [              SEQ_W-1:0] cw_start_seq;
  wire [              LEN_W-1:0] cw_start_len;
  wire                           cw_word_valid;
  wire [          WORD256_W-1:0] cw_word_data;
  wire                           cw_end_valid;
  wire                           cw_end_commit;
  wire [                   15:0] cw_end_sum;

  // Retransmission reads
  wire                           rr_req_valid;
  wire                           rr_req_ready;
  wire [              SID_W-1:0] rr_req_session;
  wire [              SEQ_W-1:0] rr_req_seq;
  wire                           rr_rsp_valid;
  wire                           rr_rsp_found;
  wire                           rr_rsp_skip;
  wire [              SEQ_W-1:0] rr_rsp_seq;
  wire [              LEN_W-1:0] rr_rsp_len;
  wire [                   15:0] rr_rsp_sum;
  wire                           rr_data_valid;
  wire                           rr_data_ready;
  wire [          WORD256_W-1:0] rr_data;
  wire                           rr_data_last;
  wire                           rr_stale;
  wire                           rr_abort;
  wire                           rxd_valid;
  wire                           rxa_look;
  wire [              SID_W-1:0] rxa_look_session;
  wire                           rxa_valid;
  wire [              SEQ_W-1:0] rxa_ack;
  wire [                    3:0] rxa_doff;
  wire                           rxa_pure;
  wire                           rxa_ended;
  wire                           rxa_end;
  wire                           rxh_valid;
  wire [              SID_W-1:0] rxh_session;
  wire [                   31:0] rxh_seq;
  wire [              SID_W-1:0] rxd_session;

  // Host messages from staging
  wire                           hm_valid;
  wire                           hm_ready;
  wire [              SID_W-1:0] hm_session;
  wire [              LEN_W-1:0] hm_len;
  wire [                   15:0] hm_sum;
  wire                           hm_raw;
  wire                           hd_valid;
  wire                           hd_ready;
  wire [                   63:0] hd_data;
  wire [                    7:0] hd_keep;
  wire                           hd_last;

  // Receive records to host DMA
  wire                           rxr_valid;
  wire                           rxr_ready;
  wire [                   63:0] rxr_data;
  wire                           rxr_last;
  wire [                   11:0] rxd_entries_in;
  wire [                   11:0] rxd_entries_done;
  wire                           rxd_fin_hold;

  // rx parse to rx deliver
  wire                           pbw_valid;
  wire [                   63:0] pbw_data;
  wire [                    7:0] pbw_keep;
  wire                           pfd_valid;
  wire [                    1:0] pfd_kind;
  wire [              SID_W-1:0] pfd_session;
  wire [              LEN_W-1:0] pfd_len;
  wire                           pfd_stored;
  wire                           pb_frame_start;

  // Event counters
  wire [          CNT_RXP_W-1:0] cnt_rxp;
  wire [          CNT_RXD_W-1:0] cnt_rxd;
  wire [           CNT_FP_W-1:0] cnt_fp;
  wire [          CNT_DMA_W-1:0] cnt_dma;
  wire                           evq_drop;
  wire [           CNT_LR_W-1:0] cnt_lr;

  otoe_regs #(
      .SESSIONS (SESSIONS),
      .TEMPLATES(TEMPLATES)
  ) u_regs (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .cfg_port_mac     (cfg_port_mac),
      .cfg_port_ip      (cfg_port_ip),
      .cfg_vlan_en      (cfg_vlan_en),
      .cfg_vlan_id      (cfg_vlan_id),
      .cfg_vlan_pcp     (cfg_vlan_pcp),
      .cfg_rcv_wnd      (cfg_rcv_wnd),
      .cfg_rcv_wscale   (cfg_rcv_wscale),
      .cfg_ts_tick      (cfg_ts_tick),
      .ts_preset_valid  (ts_preset_valid),
      .ts_preset_value  (ts_preset_value),
      .ts_now           (ts_now),
      .cfg_rto_min      (cfg_rto_min),
      .cfg_rto_max      (cfg_rto_max),
      .cfg_rto_init     (cfg_rto_init),
      .cfg_dack_ticks   (cfg_dack_ticks),
      .cfg_keep_ticks   (cfg_keep_ticks),
      .cfg_tw_ticks     (cfg_tw_ticks),
      .cfg_syn_retries  (cfg_syn_retries),
      .cfg_keep_probes  (cfg_keep_probes),
      .cfg_rto_limit    (cfg_rto_limit),
      .cfg_fw2_ticks    (cfg_fw2_ticks),
      .cfg_sq_base      (cfg_sq_base),
      .cfg_sq_size_log2 (cfg_sq_size_log2),
      .cfg_sq_pi        (cfg_sq_pi),
      .sq_doorbell      (sq_doorbell),
      .cfg_rq_base      (cfg_rq_base),
      .cfg_rq_size_log2 (cfg_rq_size_log2),
      .cfg_rq_ci        (cfg_rq_ci),
      .cfg_dma_en       (cfg_dma_en),
      .cfg_irq_mod_count(cfg_irq_mod_count),
      .cfg_irq_mod_time (cfg_irq_mod_time),
      .dma_sq_ci        (dma_sq_ci),
      .dma_rq_pi        (dma_rq_pi),
      .dma_status       (dma_status),
      .irq_event        (irq_event),
      .irq              (irq),
      .preg_valid       (preg_valid),
      .preg_ready       (preg_ready),
      .preg_session     (preg_session),
      .preg_op          (preg_op),
      .preg_cfg         (preg_cfg),
      .presp_valid      (presp_valid),
      .presp_ok         (presp_ok),
      .presp_rec        (presp_rec),
      .scfg_valid       (scfg_valid),
      .scfg_session     (scfg_session),
      .scfg_data        (scfg_data),
      .tw_valid         (tw_valid),
      .tw_template      (tw_template),
      .tw_word          (tw_word),
      .tw_data          (tw_data),
      .td_valid         (td_valid),
      .td_template      (td_template),
      .td_data          (td_data),
      .tpl_busy         (tpl_busy),
      .cnt_rxp          (cnt_rxp),
      .cnt_rxd          (cnt_rxd),
      .cnt_fp           (cnt_fp),
      .cnt_dma          (cnt_dma),
      .cnt_evq_drop     (evq_drop),
      .cnt_lr           (cnt_lr)
  );

  otoe_sess_table #(
      .SESSIONS(SESSIONS)
  ) u_sess_table (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .txo_valid     (txo_valid),
      .txo_ready     (txo_ready),
      .txo_session   (txo_session),
      .txo_data      (txo_data),
      .rxe_valid     (rxe_valid),
      .rxe_ready     (rxe_ready),
      .rxe_session   (rxe_session),
      .rxe_data      (rxe_data),
      .rxd_valid     (rxd_valid),
      .rxd_session   (rxd_session),
      .tme_valid     (tme_valid),
      .tme_ready     (tme_ready),
      .tme_session   (tme_session),
      .tme_data      (tme_data),
      .hce_valid     (hce_valid),
      .hce_ready     (hce_ready),
      .hce_session   (hce_session),
      .hce_data      (hce_data),
      .preg_valid    (preg_valid),
      .preg_ready    (preg_ready),
      .preg_session  (preg_session),
      .preg_op       (preg_op),
      .preg_cfg      (preg_cfg),
      .presp_valid   (presp_valid),
      .presp_ok      (presp_ok),
      .presp_rec     (presp_rec),
      .ex_in_valid   (ex_in_valid),
      .ex_in_session (ex_in_session),
      .ex_in_event   (ex_in_event),
      .ex_in_rec     (ex_in_rec),
      .ex_out_valid  (ex_out_valid),
      .ex_out_session(ex_out_session),
      .ex_out_rec_wr (ex_out_rec_wr),
      .ex_out_rec    (ex_out_rec),
      .ex_out_fx     (ex_out_fx),
      .mir_est       (mir_est),
      .mir_closed    (mir_closed),
      .mir_credit    (mir_credit),
      .mir_ack_now   (mir_ack_now),
      .mir_ctl       (mir_ctl),
      .mir_mss       (mir_mss),
      .mir_cwnd_lim  (mir_cwnd_lim),
      .wb_valid      (wb_valid),
      .wb_session    (wb_session),
      .wb_src        (wb_src),
      .hs_wr_valid   (hs_wr_valid),
      .hs_wr_session (hs_wr_session),
      .hs_wr_data    (hs_wr_data),
      .tmw_valid     (tmw_valid),
      .tmw_session   (tmw_session),
      .tmw_data      (tmw_data),
      .rbu_valid     (rbu_valid),
      .rbu_session   (rbu_session),
      .rbu_op        (rbu_op),
      .rbu_seq       (rbu_seq),
      .rxv_valid     (rxv_valid),
      .rxv_session   (rxv_session),
      .rxv_data      (rxv_data),
      .hev_valid     (hev_valid),
      .hev_session   (hev_session),
      .hev_data      (hev_data),
      .rel_valid     (rel_valid),
      .rel_session   (rel_session),
      .rel_len       (rel_len),
      .nsw_valid     (nsw_valid),
      .nsw_session   (nsw_session),
      .nsw_seq       (nsw_seq)
  );

  otoe_sess_exec #(
      .SESSIONS(SESSIONS)
  ) u_sess_exec (
      .clk           (clk),
      .rst           (rst),
      .ex_in_valid   (ex_in_valid),
      .ex_in_session (ex_in_session),
      .ex_in_event   (ex_in_event),
      .ex_in_rec     (ex_in_rec),
      .ex_out_valid  (ex_out_valid),
      .ex_out_session(ex_out_session),
      .ex_out_rec_wr (ex_out_rec_wr),
      .ex_out_rec    (ex_out_rec),
      .ex_out_fx     (ex_out_fx),
      .rtq_valid     (rtq_valid),
      .rtq_session   (rtq_session),
      .rtq_seq       (rtq_seq),
      .rtq_end       (rtq_end),
      .rtq_afull     (rtq_afull),
      .cnt_lr        (cnt_lr),
      .ts_now        (ts_now),
      .cfg_rcv_wnd   (cfg_rcv_wnd),
      .cfg_rcv_wscale(cfg_rcv_wscale),
      .cfg_rto_min   (cfg_rto_min),
      .cfg_rto_max   (cfg_rto_max),
      .cfg_rto_init  (cfg_rto_init),
      .cfg_dack_ticks(cfg_dack_ticks),
      .cfg_keep_ticks(cfg_keep_ticks),
      .cfg_tw_ticks  (cfg_tw_ticks),
      .cfg_syn_retries(cfg_syn_retries),
      .cfg_keep_probes(cfg_keep_probes),
      .cfg_rto_limit (cfg_rto_limit),
      .cfg_fw2_ticks (cfg_fw2_ticks),
      .fin_hold      (rxd_fin_hold)
  );

  otoe_timer_wheel #(
      .SESSIONS(SESSIONS)
  ) u_timer_wheel (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .cfg_ts_tick    (cfg_ts_tick),
      .ts_preset_valid(ts_preset_valid),
      .ts_preset_value(ts_preset_value),
      .ts_now         (ts_now),
      .tmw_valid      (tmw_valid),
      .tmw_session    (tmw_session),
      .tmw_data       (tmw_data),
      .tme_valid      (tme_valid),
      .tme_ready      (tme_ready),
      .tme_session    (tme_session),
      .tme_data       (tme_data)
  );

  otoe_rx_parse #(
      .SESSIONS(SESSIONS)
  ) u_rx_parse (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .cfg_port_mac    (cfg_port_mac),
      .cfg_port_ip     (cfg_port_ip),
      .cfg_vlan_en     (cfg_vlan_en),
      .cfg_vlan_id     (cfg_vlan_id),
      .scfg_valid      (scfg_valid),
      .scfg_session    (scfg_session),
      .scfg_data       (scfg_data),
      .rxe_valid       (rxe_valid),
      .rxe_ready       (rxe_ready),
      .rxe_session     (rxe_session),
      .rxe_data        (rxe_data),
      .rxd_valid       (rxd_valid),
      .rxd_session     (rxd_session),
      .rxh_valid       (rxh_valid),
      .rxh_session     (rxh_session),
      .rxh_seq         (rxh_seq),
      .rxa_look        (rxa_look),
      .rxa_look_session(rxa_look_session),
      .rxa_valid       (rxa_valid),
      .rxa_ack         (rxa_ack),
      .rxa_doff        (rxa_doff),
      .rxa_pure        (rxa_pure),
      .rxa_ended       (rxa_ended),
      .rxa_end         (rxa_end),
      .pb_frame_start  (pb_frame_start),
      .pbw_valid       (pbw_valid),
      .pbw_data        (pbw_data),
      .pbw_keep        (pbw_keep),
      .pfd_valid       (pfd_valid),
      .pfd_kind        (pfd_kind),
      .pfd_session     (pfd_session),
      .pfd_len         (pfd_len),
      .pfd_stored      (pfd_stored),
      .cnt_rxp         (cnt_rxp),
      .evq_drop        (evq_drop)
  );

  otoe_rx_deliver #(
      .SESSIONS (SESSIONS),
      .TEMPLATES(TEMPLATES)
  ) u_rx_deliver (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .pb_frame_start(pb_frame_start),
      .pbw_valid     (pbw_valid),
      .pbw_data      (pbw_data),
      .pbw_keep      (pbw_keep),
      .pfd_valid     (pfd_valid),
      .pfd_kind      (pfd_kind),
      .pfd_session   (pfd_session),
      .pfd_len       (pfd_len),
      .pfd_stored    (pfd_stored),
      .rxv_valid     (rxv_valid),
      .rxv_session   (rxv_session),
      .rxv_data      (rxv_data),
      .scfg_valid    (scfg_valid),
      .scfg_session  (scfg_session),
      .scfg_data     (scfg_data),
      .td_valid      (td_valid),
      .td_template   (td_template),
      .td_data       (td_data),
      .rxr_valid     (rxr_valid),
      .rxr_ready     (rxr_ready),
      .rxr_data      (rxr_data),
      .rxr_last      (rxr_last),
      .entries_in    (rxd_entries_in),
      .entries_done  (rxd_entries_done),
      .cnt_rxd       (cnt_rxd),
      .fin_hold      (rxd_fin_hold)
  );

  // Session release, the entry into CLOSED
  assign srel_valid   = rbu_valid && rbu_op == RBU_RELEASE;
  assign srel_session = rbu_session;

  // snd_una moved by an ACK
  assign una_valid    = rbu_valid && rbu_op == RBU_ACK;

  // Grants handed back, by the host DMA for a failed payload read or by the scheduler for a
  // message of a released session. The DMA's comes as a single pulse, so the scheduler's waits.
  assign hb_ready     = !dma_hrel_valid;
  assign hrel_valid   = dma_hrel_valid || hb_valid;
  assign hrel_session = dma_hrel_valid ? dma_hrel_session : hb_session;
  assign hrel_len     = dma_hrel_valid ? dma_hrel_len : hb_len;

  otoe_fast_path #(
      .SESSIONS (SESSIONS),
      .CELLS    (CELLS),
      .TEMPLATES(TEMPLATES)
  ) u_fast_path (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .s_trig_valid     (s_trig_valid),
      .s_trig_session   (s_trig_session),
      .s_trig_template  (s_trig_template),
      .s_trig_accept    (s_trig_accept),
      .s_trig_reason    (s_trig_reason),
      .s_trig_tag       (s_trig_tag),
      .s_late_valid     (s_late_valid),
      .s_late_tag       (s_late_tag),
      .s_late_index     (s_late_index),
      .s_late_data      (s_late_data),
      .s_decide_valid   (s_decide_valid),
      .s_decide_tag     (s_decide_tag),
      .s_decide_commit  (s_decide_commit),
      .m_outcome_valid  (m_outcome_valid),
      .m_outcome_tag    (m_outcome_tag),
      .m_outcome_status (m_outcome_status),
      .m_outcome_seq    (m_outcome_seq),
      .m_outcome_session(m_outcome_session),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_tx_tkeep  (m_axis_tx_tkeep),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tready (m_axis_tx_tready),
      .m_axis_tx_tlast  (m_axis_tx_tlast),
      .m_axis_tx_tuser  (m_axis_tx_tuser),
      .cfg_port_mac     (cfg_port_mac),
      .cfg_port_ip      (cfg_port_ip),
      .cfg_vlan_en      (cfg_vlan_en),
      .cfg_vlan_id      (cfg_vlan_id),
      .cfg_vlan_pcp     (cfg_vlan_pcp),
      .scfg_valid       (scfg_valid),
      .scfg_session     (scfg_session),
      .scfg_data        (scfg_data),
      .tw_valid         (tw_valid),
      .tw_template      (tw_template),
      .tw_word          (tw_word),
      .tw_data          (tw_data),
      .td_valid         (td_valid),
      .td_template      (td_template),
      .td_data          (td_data),
      .tpl_busy         (tpl_busy),
      .hs_wr_valid      (hs_wr_valid),
      .hs_wr_session    (hs_wr_session),
      .hs_wr_data       (hs_wr_data),
      .ts_now           (ts_now),
      .mir_est          (mir_est),
      .mir_credit       (mir_credit),
      .mir_mss          (mir_mss),
      .mir_cwnd_lim     (mir_cwnd_lim),
      .rel_valid        (rel_valid),
      .rel_session      (rel_session),
      .rel_len          (rel_len),
      .srel_valid       (srel_valid),
      .srel_session     (srel_session),
      .tb_ok            (tb_ok),
      .tb_take_valid    (tb_take_valid),
      .tb_take_session  (tb_take_session),
      .sess_busy        (sess_busy),
      .cells_avail      (cells_avail),
      .cells_room       (cells_room),
      .rsv_valid        (rsv_valid),
      .rsv_session      (rsv_session),
      .rsv_len          (rsv_len),
      .rsv_rel_valid    (rsv_rel_valid),
      .rsv_rel_session  (rsv_rel_session),
      .rsv_rel_len      (rsv_rel_len),
      .hr_valid         (hr_valid),
      .hr_session       (hr_session),
      .hr_len           (hr_len),
      .hr_grant         (hr_grant),
      .hr_reason        (hr_reason),
      .hrel_valid       (hrel_valid),
      .hrel_session     (hrel_session),
      .hrel_len         (hrel_len),
      .nsq_rd_session   (nsq_rd_session),
      .nsq_rd_seq       (nsq_rd_seq),
      .nsq_adv_valid    (nsq_adv_valid),
      .nsq_adv_session  (nsq_adv_session),
      .nsq_adv_len      (nsq_adv_len),
      .nsq_adv_fp       (nsq_adv_fp),
      .proj_adj_valid   (proj_adj_valid),
      .proj_adj_sub     (proj_adj_sub),
      .proj_adj_session (proj_adj_session),
      .proj_adj_len     (proj_adj_len),
      .bf_valid         (bf_valid),
      .bf_take          (bf_take),
      .bf_kind          (bf_kind),
      .bf_raw           (bf_raw),
      .bf_session       (bf_session),
      .bf_seq           (bf_seq),
      .bf_len           (bf_len),
      .bf_rel           (bf_rel),
      .bf_ack           (bf_ack),
      .bf_pure          (bf_pure),
      .bf_tsval         (bf_tsval),
      .bf_tsecr         (bf_tsecr),
      .bf_fin           (bf_fin),
      .bf_store         (bf_store),
      .bf_pay_off       (bf_pay_off),
      .bf_lead_ok       (bf_lead_ok),
      .bf_lead_data     (bf_lead_data),
      .bf_lead          (bf_lead),
      .bf_beat_valid    (bf_beat_valid),
      .bf_beat_ready    (bf_beat_ready),
      .bf_beat_data     (bf_beat_data),
      .bf_beat_keep     (bf_beat_keep),
      .bf_beat_last     (bf_beat_last),
      .bf_drop          (bf_drop),
      .bf_withdraw      (bf_withdraw),
      .tx_end           (tx_end),
      .cw_start_valid   (cw_start_valid),
      .cw_start_session (cw_start_session),
      .cw_start_seq     (cw_start_seq),
      .cw_start_len     (cw_start_len),
      .cw_word_valid    (cw_word_valid),
      .cw_word_data     (cw_word_data),
      .cw_end_valid     (cw_end_valid),
      .cw_end_commit    (cw_end_commit),
      .cw_end_sum       (cw_end_sum),
      .txo_valid        (txo_valid),
      .txo_ready        (txo_ready),
      .txo_session      (txo_session),
      .txo_data         (txo_data),
      .cnt_fp           (cnt_fp)
  );

  otoe_tx_sched #(
      .SESSIONS(SESSIONS)
  ) u_tx_sched (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .cfg_port_mac   (cfg_port_mac),
      .cfg_port_ip    (cfg_port_ip),
      .cfg_vlan_en    (cfg_vlan_en),
      .cfg_vlan_id    (cfg_vlan_id),
      .cfg_vlan_pcp   (cfg_vlan_pcp),
      .scfg_valid     (scfg_valid),
      .scfg_session   (scfg_session),
      .scfg_data      (scfg_data),
      .hs_wr_valid    (hs_wr_valid),
      .hs_wr_session  (hs_wr_session),
      .hs_wr_data     (hs_wr_data),
      .ts_now         (ts_now),
      .mir_est        (mir_est),
      .mir_closed     (mir_closed),
      .mir_ack_now    (mir_ack_now),
      .mir_ctl        (mir_ctl),
      .mir_mss        (mir_mss),
      .wb_valid       (wb_valid),
      .wb_session     (wb_session),
      .wb_src         (wb_src),
      .srel_valid     (srel_valid),
      .srel_session   (srel_session),
      .una_valid      (una_valid),
      .una_session    (rbu_session),
      .una_seq        (rbu_seq),
      .tx_end         (tx_end),
      .bf_drop        (bf_drop),
      .bf_withdraw    (bf_withdraw),
      .fo_valid       (m_outcome_valid),
      .fo_session     (m_outcome_session),
      .rtq_valid      (rtq_valid),
      .rtq_session    (rtq_session),
      .rtq_seq        (rtq_seq),
      .rtq_end        (rtq_end),
      .rtq_afull      (rtq_afull),
      .lk_valid       (lk_valid),
      .lk_maybe       (lk_maybe),
      .lk_session     (lk_session),
      .lk_seq         (lk_seq),
      .rxa_look       (rxa_look),
      .rxa_look_session(rxa_look_session),
      .rxa_valid      (rxa_valid),
      .rxa_ack        (rxa_ack),
      .rxa_doff       (rxa_doff),
      .rxa_pure       (rxa_pure),
      .rxa_ended      (rxa_ended),
      .rxa_end        (rxa_end),
      .rx_port_last   (s_axis_rx_tvalid && s_axis_rx_tready && s_axis_rx_tlast),
      .ex_out_valid   (ex_out_valid),
      .ex_out_session (ex_out_session),
      .ex_out_rec_wr  (ex_out_rec_wr),
      .ex_out_rec     (ex_out_rec),
      .sess_busy      (sess_busy),
      .tb_ok          (tb_ok),
      .tb_take_valid  (tb_take_valid),
      .tb_take_session(tb_take_session),
      .tb_give_valid  (hrel_valid),
      .tb_give_session(hrel_session),
      .hb_valid       (hb_valid),
      .hb_ready       (hb_ready),
      .hb_session     (hb_session),
      .hb_len         (hb_len),
      .nsw_valid      (nsw_valid),
      .nsw_session    (nsw_session),
      .nsw_seq        (nsw_seq),
      .nsq_rd_session (nsq_rd_session),
      .nsq_rd_seq     (nsq_rd_seq),
      .nsq_adv_valid  (nsq_adv_valid),
      .nsq_adv_session(nsq_adv_session),
      .nsq_adv_len    (nsq_adv_len),
      .nsq_adv_fp     (nsq_adv_fp),
      .proj_adj_valid (proj_adj_valid),
      .proj_adj_sub   (proj_adj_sub),
      .proj_adj_session(proj_adj_session),
      .proj_adj_len   (proj_adj_len),
      .rr_req_valid   (rr_req_valid),
      .rr_req_ready   (rr_req_ready),
      .rr_req_session (rr_req_session),
      .rr_req_seq     (rr_req_seq),
      .rr_rsp_valid   (rr_rsp_valid),
      .rr_rsp_found   (rr_rsp_found),
      .rr_rsp_skip    (rr_rsp_skip),
      .rr_rsp_seq     (rr_rsp_seq),
      .rr_rsp_len     (rr_rsp_len),
      .rr_rsp_sum     (rr_rsp_sum),
      .rr_data_valid  (rr_data_valid),
      .rr_data_ready  (rr_data_ready),
      .rr_data        (rr_data),
      .rr_data_last   (rr_data_last),
      .rr_stale       (rr_stale),
      .rr_abort       (rr_abort),
      .hm_valid       (hm_valid),
      .hm_ready       (hm_ready),
      .hm_session     (hm_session),
      .hm_len         (hm_len),
      .hm_sum         (hm_sum),
      .hm_raw         (hm_raw),
      .hd_valid       (hd_valid),
      .hd_ready       (hd_ready),
      .hd_data        (hd_data),
      .hd_keep        (hd_keep),
      .hd_last        (hd_last),
      .bf_valid       (bf_valid),
      .bf_take        (bf_take),
      .bf_kind        (bf_kind),
      .bf_raw         (bf_raw),
      .bf_session     (bf_session),
      .bf_seq         (bf_seq),
      .bf_len         (bf_len),
      .bf_rel         (bf_rel),
      .bf_ack         (bf_ack),
      // The prepared frame's window only goes into its header
      /* verilator lint_off PINCONNECTEMPTY */
      .bf_win         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .bf_pure        (bf_pure),
      .bf_tsval       (bf_tsval),
      .bf_tsecr       (bf_tsecr),
      .bf_fin         (bf_fin),
      .bf_store       (bf_store),
      .bf_pay_off     (bf_pay_off),
      .bf_lead_ok     (bf_lead_ok),
      .bf_lead_data   (bf_lead_data),
      .bf_lead        (bf_lead),
      .bf_beat_valid  (bf_beat_valid),
      .bf_beat_ready  (bf_beat_ready),
      .bf_beat_data   (bf_beat_data),
      .bf_beat_keep   (bf_beat_keep),
      .bf_beat_last   (bf_beat_last)
  );

  otoe_rtx_buf #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) u_rtx_buf (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .scfg_valid      (scfg_valid),
      .scfg_session    (scfg_session),
      .scfg_data       (scfg_data),
      .cells_avail     (cells_avail),
      .cells_room      (cells_room),
      .sess_drained    (sess_drained),
      .rsv_valid       (rsv_valid),
      .rsv_session     (rsv_session),
      .rsv_len         (rsv_len),
      .rsv_rel_valid   (rsv_rel_valid),
      .rsv_rel_session (rsv_rel_session),
      .rsv_rel_len     (rsv_rel_len),
      .hrel_valid      (hrel_valid),
      .hrel_session    (hrel_session),
      .hrel_len        (hrel_len),
      .cw_start_valid  (cw_start_valid),
      .cw_start_session(cw_start_session),
      .cw_start_seq    (cw_start_seq),
      .cw_start_len    (cw_start_len),
      .cw_word_valid   (cw_word_valid),
      .cw_word_data    (cw_word_data),
      .cw_end_valid    (cw_end_valid),
      .cw_end_commit   (cw_end_commit),
      .cw_end_sum      (cw_end_sum),
      .rbu_valid       (rbu_valid),
      .rbu_session     (rbu_session),
      .rbu_op          (rbu_op),
      .rbu_seq         (rbu_seq),
      .lk_valid        (lk_valid),
      .lk_maybe        (lk_maybe),
      .lk_session      (lk_session),
      .lk_seq          (lk_seq),
      .ah_valid        (rxh_valid),
      .ah_session      (rxh_session),
      .ah_seq          (rxh_seq),
      .rr_req_valid    (rr_req_valid),
      .rr_req_ready    (rr_req_ready),
      .rr_req_session  (rr_req_session),
      .rr_req_seq      (rr_req_seq),
      .rr_rsp_valid    (rr_rsp_valid),
      .rr_rsp_found    (rr_rsp_found),
      .rr_rsp_skip     (rr_rsp_skip),
      .rr_rsp_seq      (rr_rsp_seq),
      .rr_rsp_len      (rr_rsp_len),
      .rr_rsp_sum      (rr_rsp_sum),
      .rr_data_valid   (rr_data_valid),
      .rr_data_ready   (rr_data_ready),
      .rr_data         (rr_data),
      .rr_data_last    (rr_data_last),
      .rr_stale        (rr_stale),
      .rr_abort        (rr_abort)
  );

  otoe_host_dma #(
      .SESSIONS(SESSIONS)
  ) u_host_dma (
      .clk              (clk),
      .rst              (rst),
      .init_done        (init_done),
      .sess_drained     (sess_drained),
      .srel_valid       (srel_valid),
      .srel_session     (srel_session),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .cfg_sq_base      (cfg_sq_base),
      .cfg_sq_size_log2 (cfg_sq_size_log2),
      .cfg_sq_pi        (cfg_sq_pi),
      .sq_doorbell      (sq_doorbell),
      .cfg_rq_base      (cfg_rq_base),
      .cfg_rq_size_log2 (cfg_rq_size_log2),
      .cfg_rq_ci        (cfg_rq_ci),
      .cfg_dma_en       (cfg_dma_en),
      .cfg_irq_mod_count(cfg_irq_mod_count),
      .cfg_irq_mod_time (cfg_irq_mod_time),
      .dma_sq_ci        (dma_sq_ci),
      .dma_rq_pi        (dma_rq_pi),
      .dma_status       (dma_status),
      .irq_event        (irq_event),
      .mir_est          (mir_est),
      .mir_mss          (mir_mss),
      .hce_valid        (hce_valid),
      .hce_ready        (hce_ready),
      .hce_session      (hce_session),
      .hce_data         (hce_data),
      .hev_valid        (hev_valid),
      .hev_session      (hev_session),
      .hev_data         (hev_data),
      .hr_valid         (hr_valid),
      .hr_session       (hr_session),
      .hr_len           (hr_len),
      .hr_grant         (hr_grant),
      .hr_reason        (hr_reason),
      .hrel_valid       (dma_hrel_valid),
      .hrel_session     (dma_hrel_session),
      .hrel_len         (dma_hrel_len),
      .hm_valid         (hm_valid),
      .hm_ready         (hm_ready),
      .hm_session       (hm_session),
      .hm_len           (hm_len),
      .hm_sum           (hm_sum),
      .hm_raw           (hm_raw),
      .hd_valid         (hd_valid),
      .hd_ready         (hd_ready),
      .hd_data          (hd_data),
      .hd_keep          (hd_keep),
      .hd_last          (hd_last),
      .rxr_valid        (rxr_valid),
      .rxr_ready        (rxr_ready),
      .rxr_data         (rxr_data),
      .rxr_last         (rxr_last),
      .rxd_entries_in   (rxd_entries_in),
      .rxd_entries_done (rxd_entries_done),
      .cnt_dma          (cnt_dma)
  );

endmodule
