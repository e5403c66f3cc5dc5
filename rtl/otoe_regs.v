// AXI4-Lite register file, session and template staging, global counters
//
// Global configuration lives in flops here and fans out to the units. Session
// configuration and template descriptors are staged in registers and sent on a
// command. A session change goes through the pipeline first, which refuses it
// for an open session, and only an accepted change is broadcast to the units.
module otoe_regs (
    clk,
    rst,
    init_done,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    cfg_vlan_pcp,
    cfg_rcv_wnd,
    cfg_rcv_wscale,
    cfg_ts_tick,
    ts_preset_valid,
    ts_preset_value,
    ts_now,
    cfg_rto_min,
    cfg_rto_max,
    cfg_rto_init,
    cfg_dack_ticks,
    cfg_keep_ticks,
    cfg_tw_ticks,
    cfg_syn_retries,
    cfg_keep_probes,
    cfg_rto_limit,
    cfg_sq_base,
    cfg_sq_size_log2,
    cfg_sq_pi,
    sq_doorbell,
    cfg_rq_base,
    cfg_rq_size_log2,
    cfg_rq_ci,
    cfg_dma_en,
    cfg_irq_mod_count,
    cfg_irq_mod_time,
    dma_sq_ci,
    dma_rq_pi,
    dma_status,
    irq_event,
    irq,
    preg_valid,
    preg_ready,
    preg_session,
    preg_op,
    preg_cfg,
    presp_valid,
    presp_ok,
    presp_rec,
    scfg_valid,
    scfg_session,
    scfg_data,
    tw_valid,
    tw_template,
    tw_word,
    tw_data,
    td_valid,
    td_template,
    td_data,
    tpl_busy,
    cnt_rxp,
    cnt_rxd,
    cnt_fp,
    cnt_dma,
    cnt_evq_drop,
    cnt_lr
);

  parameter SESSIONS = 64;
  parameter TEMPLATES = 256;

`include "otoe_defs.vh"
`include "otoe_rec.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam COUNTERS = 26;

  // Register addresses
  localparam A_ID = 16'h0000;
  localparam A_VERSION = 16'h0004;
  localparam A_STATUS = 16'h0008;
  localparam A_PORT_MAC_LO = 16'h0010;
  localparam A_PORT_MAC_HI = 16'h0014;
  localparam A_PORT_IP = 16'h0018;
  localparam A_VLAN = 16'h001C;
  localparam A_RCV_WND = 16'h0020;
  localparam A_RCV_WSCALE = 16'h0024;
  localparam A_TS_TICK = 16'h0028;
  localparam A_TS_NOW = 16'h002C;
  localparam A_RTO_MIN = 16'h0030;
  localparam A_RTO_MAX = 16'h0034;
  localparam A_RTO_INIT = 16'h0038;
  localparam A_DACK_TICKS = 16'h003C;
  localparam A_KEEP_TICKS = 16'h0040;
  localparam A_TW_TICKS = 16'h0044;
  localparam A_SYN_RETRIES = 16'h00C0;
  localparam A_KEEP_PROBES = 16'h00C4;
  localparam A_RTO_LIMIT = 16'h0048;
  localparam A_IRQ_CAUSE = 16'h0050;
  localparam A_IRQ_MASK = 16'h0054;
  localparam A_IRQ_MOD_COUNT = 16'h0058;
  localparam A_IRQ_MOD_TIME = 16'h005C;
  localparam A_SQ_BASE_LO = 16'h0060;
  localparam A_SQ_BASE_HI = 16'h0064;
  localparam A_SQ_SIZE = 16'h0068;
  localparam A_SQ_PI = 16'h006C;
  localparam A_SQ_CI = 16'h0070;
  localparam A_RQ_BASE_LO = 16'h0080;
  localparam A_RQ_BASE_HI = 16'h0084;
  localparam A_RQ_SIZE = 16'h0088;
  localparam A_RQ_PI = 16'h008C;
  localparam A_RQ_CI = 16'h0090;
  localparam A_DMA_CTRL = 16'h00A0;
  localparam A_DMA_STATUS = 16'h00A4;
  localparam A_SESS_SEL = 16'h0100;
  localparam A_SESS_CMD = 16'h0104;
  localparam A_SESS_LOCAL_PORT = 16'h0108;
  localparam A_SESS_REMOTE_PORT = 16'h010C;
  localparam A_SESS_REMOTE_IP = 16'h0110;
  localparam A_SESS_NH_MAC_LO = 16'h0114;
  localparam A_SESS_NH_MAC_HI = 16'h0118;
  localparam A_SESS_MSS = 16'h011C;
  localparam A_SESS_OPT = 16'h0120;
  localparam A_SESS_FRAMING = 16'h0124;
  localparam A_SESS_TBUCKET = 16'h0128;
  localparam A_SESS_QUOTA = 16'h012C;
  localparam A_SESS_ST_BASE = 16'h0140;
  localparam A_TPL_SEL = 16'h0200;
  localparam A_TPL_CMD = 16'h0204;
  localparam A_TPL_WORD = 16'h0208;
  localparam A_TPL_DATA_BASE = 16'h0220;
  localparam A_TPL_LEN = 16'h0240;
  localparam A_TPL_LATE_BASE = 16'h0244;
  localparam A_TPL_COMP = 16'h0254;
  localparam A_TPL_MLEN = 16'h0258;
  localparam A_CNT_BASE = 16'h0300;
  localparam A_RX_EVQ_DROP = 16'h0368;
  localparam A_SESS_ST_DUP_ACKS = 16'h0168;

  localparam ID_VALUE = 32'h4F544F45;
  localparam VERSION_VALUE = 32'h00010000;

  // Command codes
  localparam SESS_CMD_COMMIT = 32'd1;
  localparam SESS_CMD_READ = 32'd2;
  localparam TPL_CMD_WRITE = 32'd1;
  localparam TPL_CMD_VALIDATE = 32'd2;
  localparam TPL_CMD_INVALIDATE = 32'd3;

  input wire clk;
  input wire rst;
  input wire init_done;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The byte offset within a register is ignored
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes are accepted and ignored
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  output wire [47:0] cfg_port_mac;
  output wire [31:0] cfg_port_ip;
  output wire cfg_vlan_en;
  output wire [11:0] cfg_vlan_id;
  output wire [2:0] cfg_vlan_pcp;
  output wire [31:0] cfg_rcv_wnd;
  output wire [3:0] cfg_rcv_wscale;
  output wire [31:0] cfg_ts_tick;
  output wire ts_preset_valid;
  output wire [TS_W-1:0] ts_preset_value;
  input wire [TS_W-1:0] ts_now;
  output wire [23:0] cfg_rto_min;
  output wire [23:0] cfg_rto_max;
  output wire [23:0] cfg_rto_init;
  output wire [15:0] cfg_dack_ticks;
  output wire [31:0] cfg_keep_ticks;
  output wire [31:0] cfg_tw_ticks;
  output wire [3:0] cfg_syn_retries;
  output wire [3:0] cfg_keep_probes;
  output wire [3:0] cfg_rto_limit;

  output wire [63:0] cfg_sq_base;
  output wire [3:0] cfg_sq_size_log2;
  output wire [15:0] cfg_sq_pi;
  output wire sq_doorbell;
  output wire [63:0] cfg_rq_base;
  output wire [4:0] cfg_rq_size_log2;
  output wire [31:0] cfg_rq_ci;
  output wire [1:0] cfg_dma_en;
  output wire [15:0] cfg_irq_mod_count;
  output wire [31:0] cfg_irq_mod_time;
  input wire [15:0] dma_sq_ci;
  input wire [31:0] dma_rq_pi;
  input wire [7:0] dma_status;
  input wire [IRQ_W-1:0] irq_event;
  output wire irq;

  output wire preg_valid;
  input wire preg_ready;
  output wire [SID_W-1:0] preg_session;
  output wire [ROP_W-1:0] preg_op;
  output wire [SCFG_W-1:0] preg_cfg;
  input wire presp_valid;
  input wire presp_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the status fields of the record are shown
  input wire [REC_W-1:0] presp_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire scfg_valid;
  output wire [SID_W-1:0] scfg_session;
  output wire [SCFG_W-1:0] scfg_data;

  output wire tw_valid;
  output wire [TPL_W-1:0] tw_template;
  output wire [1:0] tw_word;
  output wire [WORD256_W-1:0] tw_data;
  output wire td_valid;
  output wire [TPL_W-1:0] td_template;
  output wire [TDESC_W-1:0] td_data;
  input wire tpl_busy;

  input wire [CNT_RXP_W-1:0] cnt_rxp;
  input wire [CNT_RXD_W-1:0] cnt_rxd;
  input wire [CNT_FP_W-1:0] cnt_fp;
  input wire [CNT_DMA_W-1:0] cnt_dma;
  input wire cnt_evq_drop;
  input wire [CNT_LR_W-1:0] cnt_lr;

  integer i;

  // AXI4-Lite handshake state
  reg bvalid_reg;
  reg bvalid_next;
  reg rvalid_reg;
  reg rvalid_next;
  reg [31:0] rdata_reg;
  reg [31:0] rdata_next;

  // Global configuration
  reg [47:0] port_mac_reg;
  reg [47:0] port_mac_next;
  reg [31:0] port_ip_reg;
  reg [31:0] port_ip_next;
  reg [16:0] vlan_reg;
  reg [16:0] vlan_next;
  reg [31:0] rcv_wnd_reg;
  reg [31:0] rcv_wnd_next;
  reg [3:0] rcv_wscale_reg;
  reg [3:0] rcv_wscale_next;
  reg [31:0] ts_tick_reg;
  reg [31:0] ts_tick_next;
  reg ts_preset_reg;
  reg ts_preset_next;
  reg [31:0] ts_preset_value_reg;
  reg [31:0] ts_preset_value_next;
  reg [23:0] rto_min_reg;
  reg [23:0] rto_min_next;
  reg [23:0] rto_max_reg;
  reg [23:0] rto_max_next;
  reg [23:0] rto_init_reg;
  reg [23:0] rto_init_next;
  reg [15:0] dack_ticks_reg;
  reg [15:0] dack_ticks_next;
  reg [31:0] keep_ticks_reg;
  reg [31:0] keep_ticks_next;
  reg [31:0] tw_ticks_reg;
  reg [31:0] tw_ticks_next;
  reg [3:0] syn_retries_reg;
  reg [3:0] syn_retries_next;
  reg [3:0] keep_probes_reg;
  reg [3:0] keep_probes_next;
  reg [3:0] rto_limit_reg;
  reg [3:0] rto_limit_next;

  // Interrupts and host rings
  reg [IRQ_W-1:0] irq_cause_reg;
  reg [IRQ_W-1:0] irq_cause_next;
  reg cfg_refused_now;
  reg [IRQ_W-1:0] irq_mask_reg;
  reg [IRQ_W-1:0] irq_mask_next;
  reg irq_reg;
  reg [15:0] irq_mod_count_reg;
  reg [15:0] irq_mod_count_next;
  reg [31:0] irq_mod_time_reg;
  reg [31:0] irq_mod_time_next;
  reg [63:0] sq_base_reg;
  reg [63:0] sq_base_next;
  reg [3:0] sq_size_reg;
  reg [3:0] sq_size_next;
  reg [15:0] sq_pi_reg;
  reg [15:0] sq_pi_next;
  reg sq_doorbell_reg;
  reg sq_doorbell_next;
  reg [63:0] rq_base_reg;
  reg [63:0] rq_base_next;
  reg [4:0] rq_size_reg;
  reg [4:0] rq_size_next;
  reg [31:0] rq_ci_reg;
  reg [31:0] rq_ci_next;
  reg [1:0] dma_en_reg;
  reg [1:0] dma_en_next;

  // Session staging and pipeline request
  reg [SID_W-1:0] sess_sel_reg;
  reg [SID_W-1:0] sess_sel_next;
  reg [15:0] sess_local_port_reg;
  reg [15:0] sess_local_port_next;
  reg [15:0] sess_remote_port_reg;
  reg [15:0] sess_remote_port_next;
  reg [31:0] sess_remote_ip_reg;
  reg [31:0] sess_remote_ip_next;
  reg [47:0] sess_nh_mac_reg;
  reg [47:0] sess_nh_mac_next;
  reg [15:0] sess_mss_reg;
  reg [15:0] sess_mss_next;
  reg [6:0] sess_opt_reg;
  reg [6:0] sess_opt_next;
  reg [8:0] sess_framing_reg;
  reg [8:0] sess_framing_next;
  reg [23:0] sess_tbucket_reg;
  reg [23:0] sess_tbucket_next;
  reg [11:0] sess_quota_reg;
  reg [11:0] sess_quota_next;
  reg sess_busy_reg;
  reg sess_busy_next;
  reg sess_refused_reg;
  reg sess_refused_next;
  reg preg_valid_reg;
  reg preg_valid_next;
  reg [SID_W-1:0] preg_session_reg;
  reg [SID_W-1:0] preg_session_next;
  reg [ROP_W-1:0] preg_op_reg;
  reg [ROP_W-1:0] preg_op_next;
  reg [SCFG_W-1:0] preg_cfg_reg;
  reg [SCFG_W-1:0] preg_cfg_next;
  reg scfg_valid_reg;
  reg scfg_valid_next;

  // Four-tuple check of a commit: a copy of the receive CAM, looked up with the
  // captured configuration for CHECK_CYCLES cycles before the pipeline request
  localparam CHECK_CYCLES = 2'd3;
  reg [1:0] check_reg;
  reg [1:0] check_next;
  reg sess_dup_reg;
  reg sess_dup_next;
  wire dup_hit;
  wire [SID_W-1:0] dup_sid;
  reg [31:0] sess_status_reg[0:9];
  reg [31:0] sess_status_next[0:9];

  // Template staging
  reg [TPL_W-1:0] tpl_sel_reg;
  reg [TPL_W-1:0] tpl_sel_next;
  reg [1:0] tpl_word_reg;
  reg [1:0] tpl_word_next;
  reg [WORD256_W-1:0] tpl_data_reg;
  reg [WORD256_W-1:0] tpl_data_next;
  reg [7:0] tpl_len_reg;
  reg [7:0] tpl_len_next;
  reg [11:0] tpl_late_reg[0:LATE_FIELDS-1];
  reg [11:0] tpl_late_next[0:LATE_FIELDS-1];
  reg [7:0] tpl_comp_reg;
  reg [7:0] tpl_comp_next;
  reg [31:0] tpl_mlen_reg;
  reg [31:0] tpl_mlen_next;
  reg tpl_refused_reg;
  reg tpl_refused_next;
  reg [TEMPLATES-1:0] tpl_valid_reg;
  reg [TEMPLATES-1:0] tpl_valid_next;
  reg tw_valid_reg;
  reg tw_valid_next;
  reg td_valid_reg;
  reg td_valid_next;
  reg [TDESC_W-1:0] td_data_reg;
  reg [TDESC_W-1:0] td_data_next;

  // Counters
  reg [31:0] counter_reg[0:COUNTERS-1];
  reg [2*COUNTERS-1:0] counter_inc;
  reg [31:0] evq_drop_count_reg;
  reg [31:0] st_dup_acks_reg;
  reg [31:0] st_dup_acks_next;

  // Write and read decode
  wire write_fire = init_done && s_axil_awvalid && s_axil_wvalid && !bvalid_reg;
  wire write_full = &s_axil_wstrb;
  wire do_write = write_fire && write_full;
  wire [AXIL_ADDR_W-1:0] waddr = {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
  wire read_fire = init_done && s_axil_arvalid && !rvalid_reg;
  wire [AXIL_ADDR_W-1:0] raddr = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
  wire [31:0] wdata = s_axil_wdata;

  assign s_axil_awready = write_fire;
  assign s_axil_wready = write_fire;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = 2'b00;
  assign s_axil_arready = read_fire;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = 2'b00;

  // Template descriptor checks
  reg tpl_desc_ok;
  reg [7:0] late_end;
  reg [7:0] late_last_byte;
  reg [7:0] comp_first_beat_a2;
  reg [7:0] comp_first_beat_a6;
  reg [7:0] late_last_beat_a2;
  reg [7:0] late_last_beat_a6;
  reg [TDESC_W-1:0] tpl_desc;

  always @* begin
    tpl_desc_ok = (tpl_len_reg != 8'd0) && (tpl_len_reg <= TPL_BYTES[7:0]);
    comp_first_beat_a2 = ({1'b0, tpl_comp_reg[7:1]} + 8'd2) >> 3;
    comp_first_beat_a6 = ({1'b0, tpl_comp_reg[7:1]} + 8'd6) >> 3;
    tpl_desc = {TDESC_W{1'b0}};
    tpl_desc[TD_VALID] = 1'b1;
    tpl_desc[TD_LEN+:8] = tpl_len_reg;

    for (i = 0; i < LATE_FIELDS; i = i + 1) begin
      late_end = {1'b0, tpl_late_reg[i][7:1]} + {4'd0, tpl_late_reg[i][11:8]};
      late_last_byte = late_end - 8'd1;
      late_last_beat_a2 = (late_last_byte + 8'd2) >> 3;
      late_last_beat_a6 = (late_last_byte + 8'd6) >> 3;
      if (tpl_late_reg[i][0]) begin
        if (tpl_late_reg[i][11:8] == 4'd0 || tpl_late_reg[i][11:8] > 4'd8) begin
          tpl_desc_ok = 1'b0;
        end
        if (late_end > tpl_len_reg) begin
          tpl_desc_ok = 1'b0;
        end
        // A late field without a compensation field would break the checksum in beat 6
        if (!tpl_comp_reg[0] ||
            comp_first_beat_a2 <= late_last_beat_a2 || comp_first_beat_a6 <= late_last_beat_a6) begin
          tpl_desc_ok = 1'b0;
        end
      end
      tpl_desc[TD_LATE+i*TD_LATE_W+:TD_LATE_W] = tpl_late_reg[i];
    end

    if (tpl_comp_reg[0] && ({1'b0, tpl_comp_reg[7:1]} + 8'd2 > tpl_len_reg)) begin
      tpl_desc_ok = 1'b0;
    end
    if (tpl_mlen_reg[0] && (tpl_mlen_reg[10:8] == 3'd0 || tpl_mlen_reg[10:8] > 3'd4)) begin
      tpl_desc_ok = 1'b0;
    end

    tpl_desc[TD_COMP_EN] = tpl_comp_reg[0];
    tpl_desc[TD_COMP_OFF+:7] = tpl_comp_reg[7:1];
    tpl_desc[TD_MLEN_EN] = tpl_mlen_reg[0];
    tpl_desc[TD_MLEN_OFF+:7] = tpl_mlen_reg[7:1];
    tpl_desc[TD_MLEN_WIDTH+:3] = tpl_mlen_reg[10:8];
    tpl_desc[TD_MLEN_BE] = tpl_mlen_reg[11];
    tpl_desc[TD_MLEN_ADJ+:16] = tpl_mlen_reg[31:16];
  end

  // Staged session configuration
  reg [SCFG_W-1:0] sess_cfg;

  always @* begin
    sess_cfg = {SCFG_W{1'b0}};
    sess_cfg[SCFG_LOCAL_PORT+:16] = sess_local_port_reg;
    sess_cfg[SCFG_REMOTE_PORT+:16] = sess_remote_port_reg;
    sess_cfg[SCFG_REMOTE_IP+:32] = sess_remote_ip_reg;
    sess_cfg[SCFG_NH_MAC+:48] = sess_nh_mac_reg;
    sess_cfg[SCFG_MSS+:16] = sess_mss_reg;
    // The SYN offers the port's receive scale, the one the pipeline negotiates with
    sess_cfg[SCFG_WSCALE+:4] = rcv_wscale_reg;
    sess_cfg[SCFG_OPT_TS] = sess_opt_reg[4];
    sess_cfg[SCFG_OPT_SACK] = sess_opt_reg[5];
    sess_cfg[SCFG_OPT_WS] = sess_opt_reg[6];
    sess_cfg[SCFG_FRAME_EN] = sess_framing_reg[8];
    sess_cfg[SCFG_FRAME_TPL+:TID_W] = sess_framing_reg[7:0];
    sess_cfg[SCFG_TB_PERIOD+:16] = sess_tbucket_reg[15:0];
    sess_cfg[SCFG_TB_BURST+:8] = sess_tbucket_reg[23:16];
    sess_cfg[SCFG_QUOTA+:12] = sess_quota_reg;
    sess_cfg[SCFG_VALID] = 1'b1;
  end

  // Register writes and commands
  always @* begin
    bvalid_next = bvalid_reg;
    port_mac_next = port_mac_reg;
    port_ip_next = port_ip_reg;
    vlan_next = vlan_reg;
    rcv_wnd_next = rcv_wnd_reg;
    rcv_wscale_next = rcv_wscale_reg;
    ts_tick_next = ts_tick_reg;
    ts_preset_next = 1'b0;
    ts_preset_value_next = ts_preset_value_reg;
    rto_min_next = rto_min_reg;
    rto_max_next = rto_max_reg;
    rto_init_next = rto_init_reg;
    dack_ticks_next = dack_ticks_reg;
    keep_ticks_next = keep_ticks_reg;
    tw_ticks_next = tw_ticks_reg;
    syn_retries_next = syn_retries_reg;
    keep_probes_next = keep_probes_reg;
    rto_limit_next = rto_limit_reg;
    irq_cause_next = irq_cause_reg | irq_event;
    cfg_refused_now = 1'b0;
    st_dup_acks_next = st_dup_acks_reg;
    irq_mask_next = irq_mask_reg;
    irq_mod_count_next = irq_mod_count_reg;
    irq_mod_time_next = irq_mod_time_reg;
    sq_base_next = sq_base_reg;
    sq_size_next = sq_size_reg;
    sq_pi_next = sq_pi_reg;
    sq_doorbell_next = 1'b0;
    rq_base_next = rq_base_reg;
    rq_size_next = rq_size_reg;
    rq_ci_next = rq_ci_reg;
    dma_en_next = dma_en_reg;
    sess_sel_next = sess_sel_reg;
    sess_local_port_next = sess_local_port_reg;
    sess_remote_port_next = sess_remote_port_reg;
    sess_remote_ip_next = sess_remote_ip_reg;
    sess_nh_mac_next = sess_nh_mac_reg;
    sess_mss_next = sess_mss_reg;
    sess_opt_next = sess_opt_reg;
    sess_framing_next = sess_framing_reg;
    sess_tbucket_next = sess_tbucket_reg;
    sess_quota_next = sess_quota_reg;
    sess_busy_next = sess_busy_reg;
    sess_refused_next = sess_refused_reg;
    preg_valid_next = preg_valid_reg && !preg_ready;
    check_next = check_reg;
    sess_dup_next = sess_dup_reg;
    preg_session_next = preg_session_reg;
    preg_op_next = preg_op_reg;
    preg_cfg_next = preg_cfg_reg;
    scfg_valid_next = 1'b0;
    for (i = 0; i < 10; i = i + 1) begin
      sess_status_next[i] = sess_status_reg[i];
    end
    tpl_sel_next = tpl_sel_reg;
    tpl_word_next = tpl_word_reg;
    tpl_data_next = tpl_data_reg;
    tpl_len_next = tpl_len_reg;
    for (i = 0; i < LATE_FIELDS; i = i + 1) begin
      tpl_late_next[i] = tpl_late_reg[i];
    end
    tpl_comp_next = tpl_comp_reg;
    tpl_mlen_next = tpl_mlen_reg;
    tpl_refused_next = tpl_refused_reg;
    tpl_valid_next = tpl_valid_reg;
    tw_valid_next = 1'b0;
    td_valid_next = 1'b0;
    td_data_next = td_data_reg;

    if (s_axil_bready) begin
      bvalid_next = 1'b0;
    end
    if (write_fire) begin
      bvalid_next = 1'b1;
    end

    // End of the four-tuple check: refuse here or send the commit on
    if (check_reg != 2'd0) begin
      check_next = check_reg - 2'd1;
      if (check_reg == 2'd1) begin
        sess_dup_next = dup_hit && (dup_sid != preg_session_reg);
        if (dup_hit && (dup_sid != preg_session_reg)) begin
          sess_busy_next = 1'b0;
          sess_refused_next = 1'b1;
          irq_cause_next[IRQ_CFG_ERROR] = 1'b1;
        end else begin
          preg_valid_next = 1'b1;
        end
      end
    end

    // Pipeline answer
    if (presp_valid && sess_busy_reg) begin
      sess_busy_next = 1'b0;
      if (preg_op_reg == ROP_CONFIG) begin
        sess_refused_next = !presp_ok;
        scfg_valid_next = presp_ok;
        if (!presp_ok) begin
          irq_cause_next[IRQ_CFG_ERROR] = 1'b1;
          cfg_refused_now = 1'b1;
        end
      end else begin
        sess_status_next[0] = {{(32 - ST_W) {1'b0}}, presp_rec[REC_STATE+:ST_W]};
        sess_status_next[1] = presp_rec[REC_SND_UNA+:32];
        sess_status_next[2] = presp_rec[REC_SND_NXT+:32];
        sess_status_next[3] = presp_rec[REC_RCV_NXT+:32];
        sess_status_next[4] = presp_rec[REC_SND_WND+:32];
        sess_status_next[5] = presp_rec[REC_CWND+:32];
        sess_status_next[6] = presp_rec[REC_CNT_TX_SEG+:32];
        sess_status_next[7] = presp_rec[REC_CNT_RX_SEG+:32];
        sess_status_next[8] = presp_rec[REC_CNT_RTX+:32];
        sess_status_next[9] = presp_rec[REC_CNT_DROP+:32];
        st_dup_acks_next = presp_rec[REC_CNT_DUPACK+:32];
      end
    end

    if (do_write) begin
      case (waddr)
        A_PORT_MAC_LO: port_mac_next[31:0] = wdata;
        A_PORT_MAC_HI: port_mac_next[47:32] = wdata[15:0];
        A_PORT_IP: port_ip_next = wdata;
        A_VLAN: vlan_next = {wdata[16], 1'b0, wdata[14:0]};
        A_RCV_WND: rcv_wnd_next = wdata;
        A_RCV_WSCALE: rcv_wscale_next = (wdata[3:0] > 4'd14) ? 4'd14 : wdata[3:0];
        A_TS_TICK: ts_tick_next = wdata;
        A_TS_NOW: begin
          ts_preset_next = 1'b1;
          ts_preset_value_next = wdata;
        end
        A_RTO_MIN: rto_min_next = wdata[23:0];
        A_RTO_MAX: rto_max_next = wdata[23:0];
        A_RTO_INIT: rto_init_next = wdata[23:0];
        A_DACK_TICKS: dack_ticks_next = wdata[15:0];
        A_KEEP_TICKS: keep_ticks_next = wdata;
        A_TW_TICKS: tw_ticks_next = wdata;
        A_SYN_RETRIES: syn_retries_next = wdata[3:0];
        A_KEEP_PROBES: keep_probes_next = wdata[3:0];
        // A refusal answered in the same cycle as the acknowledge must not be lost
        A_IRQ_CAUSE: begin
          irq_cause_next = (irq_cause_reg & ~wdata[IRQ_W-1:0]) | irq_event |
                           ({{(IRQ_W - 1) {1'b0}}, cfg_refused_now} << IRQ_CFG_ERROR);
        end
        A_RTO_LIMIT: rto_limit_next = wdata[3:0];
        A_IRQ_MASK: irq_mask_next = wdata[IRQ_W-1:0];
        A_IRQ_MOD_COUNT: irq_mod_count_next = wdata[15:0];
        A_IRQ_MOD_TIME: irq_mod_time_next = wdata;
        A_SQ_BASE_LO: sq_base_next[31:0] = wdata;
        A_SQ_BASE_HI: sq_base_next[63:32] = wdata;
        A_SQ_SIZE: sq_size_next = (wdata[3:0] > 4'd8) ? 4'd8 : wdata[3:0];
        A_SQ_PI: begin
          sq_pi_next = wdata[15:0];
          sq_doorbell_next = 1'b1;
        end
        A_RQ_BASE_LO: rq_base_next[31:0] = wdata;
        A_RQ_BASE_HI: rq_base_next[63:32] = wdata;
        A_RQ_SIZE: rq_size_next = wdata[4:0];
        A_RQ_CI: rq_ci_next = wdata;
        A_DMA_CTRL: dma_en_next = wdata[1:0];
        A_SESS_SEL: sess_sel_next = wdata[SID_W-1:0];
        A_SESS_CMD: begin
          if (!sess_busy_reg && (wdata == SESS_CMD_COMMIT || wdata == SESS_CMD_READ)) begin
            sess_busy_next = 1'b1;
            preg_valid_next = (wdata == SESS_CMD_READ);
            check_next = (wdata == SESS_CMD_COMMIT) ? CHECK_CYCLES : 2'd0;
            preg_session_next = sess_sel_reg;
            preg_op_next = (wdata == SESS_CMD_COMMIT) ? ROP_CONFIG : ROP_READ;
            preg_cfg_next = sess_cfg;
          end
        end
        A_SESS_LOCAL_PORT: sess_local_port_next = wdata[15:0];
        A_SESS_REMOTE_PORT: sess_remote_port_next = wdata[15:0];
        A_SESS_REMOTE_IP: sess_remote_ip_next = wdata;
        A_SESS_NH_MAC_LO: sess_nh_mac_next[31:0] = wdata;
        A_SESS_NH_MAC_HI: sess_nh_mac_next[47:32] = wdata[15:0];
        A_SESS_MSS: sess_mss_next = wdata[15:0];
        A_SESS_OPT: sess_opt_next = {wdata[6:4], 4'd0};
        A_SESS_FRAMING: sess_framing_next = wdata[8:0];
        A_SESS_TBUCKET: sess_tbucket_next = wdata[23:0];
        A_SESS_QUOTA: sess_quota_next = wdata[11:0];
        A_TPL_SEL: tpl_sel_next = wdata[TPL_W-1:0];
        A_TPL_WORD: tpl_word_next = wdata[1:0];
        A_TPL_LEN: tpl_len_next = wdata[7:0];
        A_TPL_COMP: tpl_comp_next = wdata[7:0];
        A_TPL_MLEN: tpl_mlen_next = {wdata[31:16], 4'd0, wdata[11:0]};
        A_TPL_CMD: begin
          tpl_refused_next = 1'b1;
          if (wdata == TPL_CMD_WRITE && !tpl_valid_reg[tpl_sel_reg] && !tpl_busy) begin
            tpl_refused_next = 1'b0;
            tw_valid_next = 1'b1;
          end
          if (wdata == TPL_CMD_VALIDATE && !tpl_valid_reg[tpl_sel_reg] && !tpl_busy &&
              tpl_desc_ok) begin
            tpl_refused_next = 1'b0;
            td_valid_next = 1'b1;
            td_data_next = tpl_desc;
            tpl_valid_next[tpl_sel_reg] = 1'b1;
          end
          if (wdata == TPL_CMD_INVALIDATE && !tpl_busy) begin
            tpl_refused_next = 1'b0;
            td_valid_next = 1'b1;
            td_data_next = {TDESC_W{1'b0}};
            tpl_valid_next[tpl_sel_reg] = 1'b0;
          end
        end
        default: begin
          if (waddr >= A_TPL_DATA_BASE && waddr < A_TPL_LEN) begin
            tpl_data_next[(waddr[4:2])*32+:32] = wdata;
          end
          if (waddr >= A_TPL_LATE_BASE && waddr < A_TPL_COMP) begin
            tpl_late_next[waddr[3:2]-2'd1] = wdata[11:0];
          end
        end
      endcase
    end
  end

  // Counter increments, two bits each because a stale late field and a stale
  // decision can arrive in the same cycle
  always @* begin
    counter_inc = {2 * COUNTERS{1'b0}};
    counter_inc[0*2+:2] = {1'b0, cnt_rxp[CNT_RXP_FRAMES]};
    counter_inc[1*2+:2] = {1'b0, cnt_rxp[CNT_RXP_BAD_FCS]};
    counter_inc[2*2+:2] = {1'b0, cnt_rxp[CNT_RXP_BAD_IPCSUM]};
    counter_inc[3*2+:2] = {1'b0, cnt_rxp[CNT_RXP_BAD_TCPCSUM]};
    counter_inc[4*2+:2] = {1'b0, cnt_rxp[CNT_RXP_MALFORMED]};
    counter_inc[5*2+:2] = {1'b0, cnt_rxp[CNT_RXP_TO_HOST]};
    counter_inc[6*2+:2] = {1'b0, cnt_rxp[CNT_RXP_PAY_FULL]};
    counter_inc[7*2+:2] = {1'b0, cnt_rxp[CNT_RXP_SEGMENTS]};
    counter_inc[8*2+:2] = {1'b0, cnt_rxd[CNT_RXD_RING_DROP]};
    counter_inc[9*2+:2] = {1'b0, cnt_rxd[CNT_RXD_MESSAGES]};
    counter_inc[10*2+:2] = {1'b0, cnt_fp[CNT_FP_ACCEPT]};
    counter_inc[11*2+:2] = {1'b0, cnt_fp[CNT_FP_REFUSE]};
    counter_inc[12*2+:2] = {1'b0, cnt_fp[CNT_FP_COMMIT]};
    counter_inc[13*2+:2] = {1'b0, cnt_fp[CNT_FP_ABORT]};
    counter_inc[14*2+:2] = {1'b0, cnt_fp[CNT_FP_LATE_MISS]};
    counter_inc[15*2+:2] = {1'b0, cnt_fp[CNT_FP_NO_DECISION]};
    counter_inc[16*2+:2] = {1'b0, cnt_fp[CNT_FP_STALE_TAG]} + {1'b0, cnt_fp[CNT_FP_STALE_TAG2]};
    counter_inc[17*2+:2] = {1'b0, cnt_fp[CNT_FP_TX_FRAMES]};
    counter_inc[18*2+:2] = {1'b0, cnt_dma[CNT_DMA_SQ_ENTRIES]};
    counter_inc[19*2+:2] = {1'b0, cnt_dma[CNT_DMA_RQ_RECORDS]};
    counter_inc[20*2+:2] = {1'b0, cnt_dma[CNT_DMA_AXI_ERROR]};
    counter_inc[21*2+:2] = {1'b0, cnt_dma[CNT_DMA_RQ_DROP]};
    counter_inc[22*2+:2] = {1'b0, cnt_lr[CNT_LR_FAST]};
    counter_inc[23*2+:2] = {1'b0, cnt_lr[CNT_LR_RTO]};
    counter_inc[24*2+:2] = {1'b0, cnt_lr[CNT_LR_EPISODE]};
    counter_inc[25*2+:2] = {1'b0, cnt_lr[CNT_LR_RTX]};
  end

  // Read mux
  always @* begin
    rvalid_next = rvalid_reg;
    rdata_next = rdata_reg;
    if (s_axil_rready) begin
      rvalid_next = 1'b0;
    end
    if (read_fire) begin
      rvalid_next = 1'b1;
      rdata_next = 32'd0;
      case (raddr)
        A_ID: rdata_next = ID_VALUE;
        A_VERSION: rdata_next = VERSION_VALUE;
        A_STATUS: rdata_next = {30'd0, tpl_busy, init_done};
        A_PORT_MAC_LO: rdata_next = port_mac_reg[31:0];
        A_PORT_MAC_HI: rdata_next = {16'd0, port_mac_reg[47:32]};
        A_PORT_IP: rdata_next = port_ip_reg;
        A_VLAN: rdata_next = {15'd0, vlan_reg};
        A_RCV_WND: rdata_next = rcv_wnd_reg;
        A_RCV_WSCALE: rdata_next = {28'd0, rcv_wscale_reg};
        A_TS_TICK: rdata_next = ts_tick_reg;
        A_TS_NOW: rdata_next = ts_now;
        A_RTO_MIN: rdata_next = {8'd0, rto_min_reg};
        A_RTO_MAX: rdata_next = {8'd0, rto_max_reg};
        A_RTO_INIT: rdata_next = {8'd0, rto_init_reg};
        A_DACK_TICKS: rdata_next = {16'd0, dack_ticks_reg};
        A_KEEP_TICKS: rdata_next = keep_ticks_reg;
        A_TW_TICKS: rdata_next = tw_ticks_reg;
        A_SYN_RETRIES: rdata_next = {28'd0, syn_retries_reg};
        A_KEEP_PROBES: rdata_next = {28'd0, keep_probes_reg};
        A_RTO_LIMIT: rdata_next = {28'd0, rto_limit_reg};
        A_IRQ_CAUSE: rdata_next = {{(32 - IRQ_W) {1'b0}}, irq_cause_reg};
        A_IRQ_MASK: rdata_next = {{(32 - IRQ_W) {1'b0}}, irq_mask_reg};
        A_IRQ_MOD_COUNT: rdata_next = {16'd0, irq_mod_count_reg};
        A_IRQ_MOD_TIME: rdata_next = irq_mod_time_reg;
        A_SQ_BASE_LO: rdata_next = sq_base_reg[31:0];
        A_SQ_BASE_HI: rdata_next = sq_base_reg[63:32];
        A_SQ_SIZE: rdata_next = {28'd0, sq_size_reg};
        A_SQ_PI: rdata_next = {16'd0, sq_pi_reg};
        A_SQ_CI: rdata_next = {16'd0, dma_sq_ci};
        A_RQ_BASE_LO: rdata_next = rq_base_reg[31:0];
        A_RQ_BASE_HI: rdata_next = rq_base_reg[63:32];
        A_RQ_SIZE: rdata_next = {27'd0, rq_size_reg};
        A_RQ_PI: rdata_next = dma_rq_pi;
        A_RQ_CI: rdata_next = rq_ci_reg;
        A_DMA_CTRL: rdata_next = {30'd0, dma_en_reg};
        A_DMA_STATUS: rdata_next = {24'd0, dma_status};
        A_SESS_SEL: rdata_next = {{(32 - SID_W) {1'b0}}, sess_sel_reg};
        A_SESS_CMD: rdata_next = {29'd0, sess_dup_reg, sess_refused_reg, sess_busy_reg};
        A_SESS_LOCAL_PORT: rdata_next = {16'd0, sess_local_port_reg};
        A_SESS_REMOTE_PORT: rdata_next = {16'd0, sess_remote_port_reg};
        A_SESS_REMOTE_IP: rdata_next = sess_remote_ip_reg;
        A_SESS_NH_MAC_LO: rdata_next = sess_nh_mac_reg[31:0];
        A_SESS_NH_MAC_HI: rdata_next = {16'd0, sess_nh_mac_reg[47:32]};
        A_SESS_MSS: rdata_next = {16'd0, sess_mss_reg};
        A_SESS_OPT: rdata_next = {25'd0, sess_opt_reg};
        A_SESS_FRAMING: rdata_next = {23'd0, sess_framing_reg};
        A_SESS_TBUCKET: rdata_next = {8'd0, sess_tbucket_reg};
        A_SESS_QUOTA: rdata_next = {20'd0, sess_quota_reg};
        A_TPL_SEL: rdata_next = {{(32 - TPL_W) {1'b0}}, tpl_sel_reg};
        A_TPL_CMD: rdata_next = {30'd0, tpl_refused_reg, 1'b0};
        A_TPL_WORD: rdata_next = {30'd0, tpl_word_reg};
        A_TPL_LEN: rdata_next = {24'd0, tpl_len_reg};
        A_TPL_COMP: rdata_next = {24'd0, tpl_comp_reg};
        A_TPL_MLEN: rdata_next = tpl_mlen_reg;
        A_RX_EVQ_DROP: rdata_next = evq_drop_count_reg;
        A_SESS_ST_DUP_ACKS: rdata_next = st_dup_acks_reg;
        default: begin
          if (raddr >= A_SESS_ST_BASE && raddr < A_SESS_ST_BASE + 16'd40) begin
            rdata_next = sess_status_reg[raddr[5:2]-4'd0];
          end
          if (raddr >= A_TPL_DATA_BASE && raddr < A_TPL_LEN) begin
            rdata_next = tpl_data_reg[(raddr[4:2])*32+:32];
          end
          if (raddr >= A_TPL_LATE_BASE && raddr < A_TPL_COMP) begin
            rdata_next = {20'd0, tpl_late_reg[raddr[3:2]-2'd1]};
          end
          if (raddr >= A_CNT_BASE && raddr < A_CNT_BASE + COUNTERS * 4) begin
            rdata_next = counter_reg[raddr[6:2]];
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bvalid_reg <= 1'b0;
      rvalid_reg <= 1'b0;
      rdata_reg <= 32'd0;
      port_mac_reg <= 48'd0;
      port_ip_reg <= 32'd0;
      vlan_reg <= 17'd0;
      rcv_wnd_reg <= 32'd65535;
      rcv_wscale_reg <= 4'd0;
      ts_tick_reg <= 32'd390625;
      ts_preset_reg <= 1'b0;
      ts_preset_value_reg <= 32'd0;
      rto_min_reg <= 24'd200;
      rto_max_reg <= 24'd60000;
      rto_init_reg <= 24'd1000;
      dack_ticks_reg <= 16'd40;
      keep_ticks_reg <= 32'd0;
      tw_ticks_reg <= 32'd60000;
      syn_retries_reg <= 4'd6;
      keep_probes_reg <= 4'd9;
      rto_limit_reg <= 4'd8;
      irq_cause_reg <= {IRQ_W{1'b0}};
      irq_mask_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
      irq_mod_count_reg <= 16'd1;
      irq_mod_time_reg <= 32'd0;
      sq_base_reg <= 64'd0;
      sq_size_reg <= 4'd0;
      sq_pi_reg <= 16'd0;
      sq_doorbell_reg <= 1'b0;
      rq_base_reg <= 64'd0;
      rq_size_reg <= 5'd0;
      rq_ci_reg <= 32'd0;
      dma_en_reg <= 2'd0;
      sess_sel_reg <= {SID_W{1'b0}};
      sess_local_port_reg <= 16'd0;
      sess_remote_port_reg <= 16'd0;
      sess_remote_ip_reg <= 32'd0;
      sess_nh_mac_reg <= 48'd0;
      sess_mss_reg <= 16'd1460;
      sess_opt_reg <= 7'h70;
      sess_framing_reg <= 9'd0;
      sess_tbucket_reg <= 24'd0;
      sess_quota_reg <= 12'd2048;
      sess_busy_reg <= 1'b0;
      sess_refused_reg <= 1'b0;
      check_reg <= 2'd0;
      sess_dup_reg <= 1'b0;
      preg_valid_reg <= 1'b0;
      preg_session_reg <= {SID_W{1'b0}};
      preg_op_reg <= {ROP_W{1'b0}};
      preg_cfg_reg <= {SCFG_W{1'b0}};
      scfg_valid_reg <= 1'b0;
      for (i = 0; i < 10; i = i + 1) begin
        sess_status_reg[i] <= 32'd0;
      end
      tpl_sel_reg <= {TPL_W{1'b0}};
      tpl_word_reg <= 2'd0;
      tpl_data_reg <= {WORD256_W{1'b0}};
      tpl_len_reg <= 8'd0;
      for (i = 0; i < LATE_FIELDS; i = i + 1) begin
        tpl_late_reg[i] <= 12'd0;
      end
      tpl_comp_reg <= 8'd0;
      tpl_mlen_reg <= 32'd0;
      tpl_refused_reg <= 1'b0;
      tpl_valid_reg <= {TEMPLATES{1'b0}};
      tw_valid_reg <= 1'b0;
      td_valid_reg <= 1'b0;
      td_data_reg <= {TDESC_W{1'b0}};
      for (i = 0; i < COUNTERS; i = i + 1) begin
        counter_reg[i] <= 32'd0;
      end
    end else begin
      bvalid_reg <= bvalid_next;
      rvalid_reg <= rvalid_next;
      rdata_reg <= rdata_next;
      port_mac_reg <= port_mac_next;
      port_ip_reg <= port_ip_next;
      vlan_reg <= vlan_next;
      rcv_wnd_reg <= rcv_wnd_next;
      rcv_wscale_reg <= rcv_wscale_next;
      ts_tick_reg <= ts_tick_next;
      ts_preset_reg <= ts_preset_next;
      ts_preset_value_reg <= ts_preset_value_next;
      rto_min_reg <= rto_min_next;
      rto_max_reg <= rto_max_next;
      rto_init_reg <= rto_init_next;
      dack_ticks_reg <= dack_ticks_next;
      keep_ticks_reg <= keep_ticks_next;
      tw_ticks_reg <= tw_ticks_next;
      syn_retries_reg <= syn_retries_next;
      keep_probes_reg <= keep_probes_next;
      rto_limit_reg <= rto_limit_next;
      irq_cause_reg <= irq_cause_next;
      irq_mask_reg <= irq_mask_next;
      irq_reg <= |(irq_cause_reg & irq_mask_reg);
      irq_mod_count_reg <= irq_mod_count_next;
      irq_mod_time_reg <= irq_mod_time_next;
      sq_base_reg <= sq_base_next;
      sq_size_reg <= sq_size_next;
      sq_pi_reg <= sq_pi_next;
      sq_doorbell_reg <= sq_doorbell_next;
      rq_base_reg <= rq_base_next;
      rq_size_reg <= rq_size_next;
      rq_ci_reg <= rq_ci_next;
      dma_en_reg <= dma_en_next;
      sess_sel_reg <= sess_sel_next;
      sess_local_port_reg <= sess_local_port_next;
      sess_remote_port_reg <= sess_remote_port_next;
      sess_remote_ip_reg <= sess_remote_ip_next;
      sess_nh_mac_reg <= sess_nh_mac_next;
      sess_mss_reg <= sess_mss_next;
      sess_opt_reg <= sess_opt_next;
      sess_framing_reg <= sess_framing_next;
      sess_tbucket_reg <= sess_tbucket_next;
      sess_quota_reg <= sess_quota_next;
      sess_busy_reg <= sess_busy_next;
      sess_refused_reg <= sess_refused_next;
      check_reg <= check_next;
      sess_dup_reg <= sess_dup_next;
      preg_valid_reg <= preg_valid_next;
      preg_session_reg <= preg_session_next;
      preg_op_reg <= preg_op_next;
      preg_cfg_reg <= preg_cfg_next;
      scfg_valid_reg <= scfg_valid_next;
      for (i = 0; i < 10; i = i + 1) begin
        sess_status_reg[i] <= sess_status_next[i];
      end
      tpl_sel_reg <= tpl_sel_next;
      tpl_word_reg <= tpl_word_next;
      tpl_data_reg <= tpl_data_next;
      tpl_len_reg <= tpl_len_next;
      for (i = 0; i < LATE_FIELDS; i = i + 1) begin
        tpl_late_reg[i] <= tpl_late_next[i];
      end
      tpl_comp_reg <= tpl_comp_next;
      tpl_mlen_reg <= tpl_mlen_next;
      tpl_refused_reg <= tpl_refused_next;
      tpl_valid_reg <= tpl_valid_next;
      tw_valid_reg <= tw_valid_next;
      td_valid_reg <= td_valid_next;
      td_data_reg <= td_data_next;
      for (i = 0; i < COUNTERS; i = i + 1) begin
        counter_reg[i] <= counter_reg[i] + {30'd0, counter_inc[i*2+:2]};
      end
    end
  end

  // Segments refused by a full receive event queue
  always @(posedge clk) begin
    if (rst) begin
      evq_drop_count_reg <= 32'd0;
    end else if (cnt_evq_drop) begin
      evq_drop_count_reg <= evq_drop_count_reg + 32'd1;
    end
  end

  // Status read beyond the first ten words
  always @(posedge clk) begin
    if (rst) begin
      st_dup_acks_reg <= 32'd0;
    end else begin
      st_dup_acks_reg <= st_dup_acks_next;
    end
  end

  // Outputs
  assign cfg_port_mac = port_mac_reg;
  assign cfg_port_ip = port_ip_reg;
  assign cfg_vlan_en = vlan_reg[16];
  assign cfg_vlan_id = vlan_reg[11:0];
  assign cfg_vlan_pcp = vlan_reg[14:12];
  assign cfg_rcv_wnd = rcv_wnd_reg;
  assign cfg_rcv_wscale = rcv_wscale_reg;
  assign cfg_ts_tick = ts_tick_reg;
  assign ts_preset_valid = ts_preset_reg;
  assign ts_preset_value = ts_preset_value_reg;
  assign cfg_rto_min = rto_min_reg;
  assign cfg_rto_max = rto_max_reg;
  assign cfg_rto_init = rto_init_reg;
  assign cfg_dack_ticks = dack_ticks_reg;
  assign cfg_keep_ticks = keep_ticks_reg;
  assign cfg_tw_ticks = tw_ticks_reg;
  assign cfg_syn_retries = syn_retries_reg;
  assign cfg_keep_probes = keep_probes_reg;
  assign cfg_rto_limit = rto_limit_reg;
  assign cfg_sq_base = sq_base_reg;
  assign cfg_sq_size_log2 = sq_size_reg;
  assign cfg_sq_pi = sq_pi_reg;
  assign sq_doorbell = sq_doorbell_reg;
  assign cfg_rq_base = rq_base_reg;
  assign cfg_rq_size_log2 = rq_size_reg;
  assign cfg_rq_ci = rq_ci_reg;
  assign cfg_dma_en = dma_en_reg;
  assign cfg_irq_mod_count = irq_mod_count_reg;
  assign cfg_irq_mod_time = irq_mod_time_reg;
  assign irq = irq_reg;
  assign preg_valid = preg_valid_reg;
  assign preg_session = preg_session_reg;
  assign preg_op = preg_op_reg;
  assign preg_cfg = preg_cfg_reg;
  otoe_rx_cam #(
      .SESSIONS(SESSIONS)
  ) u_dup_cam (
      .clk         (clk),
      .rst         (rst),
      .scfg_valid  (scfg_valid_reg),
      .scfg_session(preg_session_reg),
      .scfg_data   (preg_cfg_reg),
      .src_ip      (preg_cfg_reg[SCFG_REMOTE_IP+:32]),
      .lookup      (1'b1),
      .remote_port (preg_cfg_reg[SCFG_REMOTE_PORT+:16]),
      .local_port  (preg_cfg_reg[SCFG_LOCAL_PORT+:16]),
      .cam_hit     (dup_hit),
      .cam_sid     (dup_sid)
  );

  assign scfg_valid = scfg_valid_reg;
  assign scfg_session = preg_session_reg;
  assign scfg_data = preg_cfg_reg;
  assign tw_valid = tw_valid_reg;
  assign tw_template = tpl_sel_reg;
  assign tw_word = tpl_word_reg;
  assign tw_data = tpl_data_reg;
  assign td_valid = td_valid_reg;
  assign td_template = tpl_sel_reg;
  assign td_data = td_data_reg;

endmodule
