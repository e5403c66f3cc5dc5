// Global configuration and host ring registers of otoe_regs
module otoe_regs_cfg (
    clk,
    rst,
    write_en,
    write_addr,
    write_data,
    read_addr,
    read_data,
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
    dma_sq_ci,
    dma_rq_pi,
    dma_status
);

`include "otoe_defs.vh"

  // Register addresses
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
  localparam A_RTO_LIMIT = 16'h0048;
  localparam A_FW2_TICKS = 16'h004C;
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
  localparam A_SYN_RETRIES = 16'h00C0;
  localparam A_KEEP_PROBES = 16'h00C4;

  input wire clk;
  input wire rst;
  input wire write_en;
  input wire [AXIL_ADDR_W-1:0] write_addr;
  input wire [31:0] write_data;
  input wire [AXIL_ADDR_W-1:0] read_addr;
  output reg [31:0] read_data;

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
  input wire [15:0] dma_sq_ci;
  input wire [31:0] dma_rq_pi;
  input wire [7:0] dma_status;

  // Port and protocol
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
  reg [29:0] fw2_ticks_reg;
  reg [29:0] fw2_ticks_next;

  // Host rings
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

  // Register writes
  always @* begin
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
    fw2_ticks_next = fw2_ticks_reg;
    sq_base_next = sq_base_reg;
    sq_size_next = sq_size_reg;
    sq_pi_next = sq_pi_reg;
    sq_doorbell_next = 1'b0;
    rq_base_next = rq_base_reg;
    rq_size_next = rq_size_reg;
    rq_ci_next = rq_ci_reg;
    dma_en_next = dma_en_reg;

    if (write_en) begin
      case (write_addr)
        A_PORT_MAC_LO: port_mac_next[31:0] = write_data;
        A_PORT_MAC_HI: port_mac_next[47:32] = write_data[15:0];
        A_PORT_IP: port_ip_next = write_data;
        A_VLAN: vlan_next = {write_data[16], 1'b0, write_data[14:0]};
        A_RCV_WND: rcv_wnd_next = write_data;
        A_RCV_WSCALE: rcv_wscale_next = (write_data[3:0] > 4'd14) ? 4'd14 : write_data[3:0];
        A_TS_TICK: ts_tick_next = write_data;
        A_TS_NOW: begin
          ts_preset_next = 1'b1;
          ts_preset_value_next = write_data;
        end
        A_RTO_MIN: rto_min_next = write_data[23:0];
        A_RTO_MAX: rto_max_next = write_data[23:0];
        A_RTO_INIT: rto_init_next = write_data[23:0];
        A_DACK_TICKS: dack_ticks_next = write_data[15:0];
        A_KEEP_TICKS: keep_ticks_next = write_data;
        A_TW_TICKS: tw_ticks_next = write_data;
        A_SYN_RETRIES: syn_retries_next = write_data[3:0];
        A_KEEP_PROBES: keep_probes_next = write_data[3:0];
        A_RTO_LIMIT: rto_limit_next = write_data[3:0];
        A_FW2_TICKS: fw2_ticks_next = write_data[29:0];
        A_SQ_BASE_LO: sq_base_next[31:0] = write_data;
        A_SQ_BASE_HI: sq_base_next[63:32] = write_data;
        A_SQ_SIZE: sq_size_next = (write_data[3:0] > 4'd8) ? 4'd8 : write_data[3:0];
        A_SQ_PI: begin
          sq_pi_next = write_data[15:0];
          sq_doorbell_next = 1'b1;
        end
        A_RQ_BASE_LO: rq_base_next[31:0] = write_data;
        A_RQ_BASE_HI: rq_base_next[63:32] = write_data;
        A_RQ_SIZE: rq_size_next = write_data[4:0];
        A_RQ_CI: rq_ci_next = write_data;
        A_DMA_CTRL: dma_en_next = write_data[1:0];
        default: begin
        end
      endcase
    end
  end

  // Read mux
  always @* begin
    read_data = 32'd0;
    case (read_addr)
      A_PORT_MAC_LO: read_data = port_mac_reg[31:0];
      A_PORT_MAC_HI: read_data = {16'd0, port_mac_reg[47:32]};
      A_PORT_IP: read_data = port_ip_reg;
      A_VLAN: read_data = {15'd0, vlan_reg};
      A_RCV_WND: read_data = rcv_wnd_reg;
      A_RCV_WSCALE: read_data = {28'd0, rcv_wscale_reg};
      A_TS_TICK: read_data = ts_tick_reg;
      A_TS_NOW: read_data = ts_now;
      A_RTO_MIN: read_data = {8'd0, rto_min_reg};
      A_RTO_MAX: read_data = {8'd0, rto_max_reg};
      A_RTO_INIT: read_data = {8'd0, rto_init_reg};
      A_DACK_TICKS: read_data = {16'd0, dack_ticks_reg};
      A_KEEP_TICKS: read_data = keep_ticks_reg;
      A_TW_TICKS: read_data = tw_ticks_reg;
      A_SYN_RETRIES: read_data = {28'd0, syn_retries_reg};
      A_KEEP_PROBES: read_data = {28'd0, keep_probes_reg};
      A_RTO_LIMIT: read_data = {28'd0, rto_limit_reg};
      A_FW2_TICKS: read_data = {2'd0, fw2_ticks_reg};
      A_SQ_BASE_LO: read_data = sq_base_reg[31:0];
      A_SQ_BASE_HI: read_data = sq_base_reg[63:32];
      A_SQ_SIZE: read_data = {28'd0, sq_size_reg};
      A_SQ_PI: read_data = {16'd0, sq_pi_reg};
      A_SQ_CI: read_data = {16'd0, dma_sq_ci};
      A_RQ_BASE_LO: read_data = rq_base_reg[31:0];
      A_RQ_BASE_HI: read_data = rq_base_reg[63:32];
      A_RQ_SIZE: read_data = {27'd0, rq_size_reg};
      A_RQ_PI: read_data = dma_rq_pi;
      A_RQ_CI: read_data = rq_ci_reg;
      A_DMA_CTRL: read_data = {30'd0, dma_en_reg};
      A_DMA_STATUS: read_data = {24'd0, dma_status};
      default: read_data = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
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
      fw2_ticks_reg <= 30'd0;
      sq_base_reg <= 64'd0;
      sq_size_reg <= 4'd0;
      sq_pi_reg <= 16'd0;
      sq_doorbell_reg <= 1'b0;
      rq_base_reg <= 64'd0;
      rq_size_reg <= 5'd0;
      rq_ci_reg <= 32'd0;
      dma_en_reg <= 2'd0;
    end else begin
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
      fw2_ticks_reg <= fw2_ticks_next;
      sq_base_reg <= sq_base_next;
      sq_size_reg <= sq_size_next;
      sq_pi_reg <= sq_pi_next;
      sq_doorbell_reg <= sq_doorbell_next;
      rq_base_reg <= rq_base_next;
      rq_size_reg <= rq_size_next;
      rq_ci_reg <= rq_ci_next;
      dma_en_reg <= dma_en_next;
    end
  end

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
  assign cfg_fw2_ticks = fw2_ticks_reg;
  assign cfg_sq_base = sq_base_reg;
  assign cfg_sq_size_log2 = sq_size_reg;
  assign cfg_sq_pi = sq_pi_reg;
  assign sq_doorbell = sq_doorbell_reg;
  assign cfg_rq_base = rq_base_reg;
  assign cfg_rq_size_log2 = rq_size_reg;
  assign cfg_rq_ci = rq_ci_reg;
  assign cfg_dma_en = dma_en_reg;

endmodule
