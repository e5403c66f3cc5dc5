// AXI4-Lite register file, session and template staging, global counters
//
// We take one write and one read at a time and hand the decoded access to the
// register groups, each of which keeps its own flops and read mux. Session
// configuration and template descriptors are staged and sent on a command. A
// session change goes through the pipeline first, which refuses it for an open
// session, and only an accepted change is broadcast to the units.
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
    cfg_fw2_ticks,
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

  // Register addresses
  localparam A_ID = 16'h0000;
  localparam A_VERSION = 16'h0004;
  localparam A_STATUS = 16'h0008;

  localparam ID_VALUE = 32'h4F544F45;
  localparam VERSION_VALUE = 32'h00010000;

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
  output wire [29:0] cfg_fw2_ticks;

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
  input wire [REC_W-1:0] presp_rec;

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


  // AXI4-Lite handshake state
  reg bvalid_reg;
  reg bvalid_next;
  reg rvalid_reg;
  reg rvalid_next;
  reg [31:0] rdata_reg;
  reg [31:0] rdata_next;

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

  // Read words of the groups, zero outside their own addresses
  wire [31:0] cfg_rdata;
  wire [31:0] irq_rdata;
  wire [31:0] sess_rdata;
  wire [31:0] tpl_rdata;
  wire [31:0] cnt_rdata;
  wire dup_refused;
  wire commit_refused;

  // Write response
  always @* begin
    bvalid_next = bvalid_reg;
    if (s_axil_bready) begin
      bvalid_next = 1'b0;
    end
    if (write_fire) begin
      bvalid_next = 1'b1;
    end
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
      case (raddr)
        A_ID: rdata_next = ID_VALUE;
        A_VERSION: rdata_next = VERSION_VALUE;
        A_STATUS: rdata_next = {30'd0, tpl_busy, init_done};
        default: rdata_next = cfg_rdata | irq_rdata | sess_rdata | tpl_rdata | cnt_rdata;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bvalid_reg <= 1'b0;
      rvalid_reg <= 1'b0;
      rdata_reg <= 32'd0;
    end else begin
      bvalid_reg <= bvalid_next;
      rvalid_reg <= rvalid_next;
      rdata_reg <= rdata_next;
    end
  end

  // Register groups
  otoe_regs_cfg u_cfg (
      .clk             (clk),
      .rst             (rst),
      .write_en        (do_write),
      .write_addr      (waddr),
      .write_data      (wdata),
      .read_addr       (raddr),
      .read_data       (cfg_rdata),
      .cfg_port_mac    (cfg_port_mac),
      .cfg_port_ip     (cfg_port_ip),
      .cfg_vlan_en     (cfg_vlan_en),
      .cfg_vlan_id     (cfg_vlan_id),
      .cfg_vlan_pcp    (cfg_vlan_pcp),
      .cfg_rcv_wnd     (cfg_rcv_wnd),
      .cfg_rcv_wscale  (cfg_rcv_wscale),
      .cfg_ts_tick     (cfg_ts_tick),
      .ts_preset_valid (ts_preset_valid),
      .ts_preset_value (ts_preset_value),
      .ts_now          (ts_now),
      .cfg_rto_min     (cfg_rto_min),
      .cfg_rto_max     (cfg_rto_max),
      .cfg_rto_init    (cfg_rto_init),
      .cfg_dack_ticks  (cfg_dack_ticks),
      .cfg_keep_ticks  (cfg_keep_ticks),
      .cfg_tw_ticks    (cfg_tw_ticks),
      .cfg_syn_retries (cfg_syn_retries),
      .cfg_keep_probes (cfg_keep_probes),
      .cfg_rto_limit   (cfg_rto_limit),
      .cfg_fw2_ticks   (cfg_fw2_ticks),
      .cfg_sq_base     (cfg_sq_base),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .cfg_sq_pi       (cfg_sq_pi),
      .sq_doorbell     (sq_doorbell),
      .cfg_rq_base     (cfg_rq_base),
      .cfg_rq_size_log2(cfg_rq_size_log2),
      .cfg_rq_ci       (cfg_rq_ci),
      .cfg_dma_en      (cfg_dma_en),
      .dma_sq_ci       (dma_sq_ci),
      .dma_rq_pi       (dma_rq_pi),
      .dma_status      (dma_status)
  );

  otoe_regs_irq u_irq (
      .clk              (clk),
      .rst              (rst),
      .write_en         (do_write),
      .write_addr       (waddr),
      .write_data       (wdata),
      .read_addr        (raddr),
      .read_data        (irq_rdata),
      .irq_event        (irq_event),
      .dup_refused      (dup_refused),
      .commit_refused   (commit_refused),
      .cfg_irq_mod_count(cfg_irq_mod_count),
      .cfg_irq_mod_time (cfg_irq_mod_time),
      .irq              (irq)
  );

  otoe_regs_sess #(
      .SESSIONS(SESSIONS)
  ) u_sess (
      .clk           (clk),
      .rst           (rst),
      .write_en      (do_write),
      .write_addr    (waddr),
      .write_data    (wdata),
      .read_addr     (raddr),
      .read_data     (sess_rdata),
      .preg_valid    (preg_valid),
      .preg_ready    (preg_ready),
      .preg_session  (preg_session),
      .preg_op       (preg_op),
      .preg_cfg      (preg_cfg),
      .presp_valid   (presp_valid),
      .presp_ok      (presp_ok),
      .presp_rec     (presp_rec),
      .scfg_valid    (scfg_valid),
      .scfg_session  (scfg_session),
      .scfg_data     (scfg_data),
      .dup_refused   (dup_refused),
      .commit_refused(commit_refused)
  );

  otoe_regs_tpl #(
      .TEMPLATES(TEMPLATES)
  ) u_tpl (
      .clk        (clk),
      .rst        (rst),
      .write_en   (do_write),
      .write_addr (waddr),
      .write_data (wdata),
      .read_addr  (raddr),
      .read_data  (tpl_rdata),
      .tw_valid   (tw_valid),
      .tw_template(tw_template),
      .tw_word    (tw_word),
      .tw_data    (tw_data),
      .td_valid   (td_valid),
      .td_template(td_template),
      .td_data    (td_data),
      .tpl_busy   (tpl_busy)
  );

  otoe_regs_cnt u_cnt (
      .clk         (clk),
      .rst         (rst),
      .read_addr   (raddr),
      .read_data   (cnt_rdata),
      .cnt_rxp     (cnt_rxp),
      .cnt_rxd     (cnt_rxd),
      .cnt_fp      (cnt_fp),
      .cnt_dma     (cnt_dma),
      .cnt_evq_drop(cnt_evq_drop),
      .cnt_lr      (cnt_lr)
  );

endmodule
