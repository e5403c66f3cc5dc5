// Header fields, header bytes and checksum groups of a builder frame
module otoe_tx_bld_hdr #(
    parameter SS_W = 178
) (
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    cfg_vlan_pcp,
    ts_now,
    static_row,
    dyn_ts_ok,
    dyn_wscale,
    pr_syn,
    pr_rst,
    pr_host,
    pr_hm_len,
    ts_layout,
    syn_opt,
    tcp_hlen,
    pay_len,
    pay_off,
    f_seq,
    f_ack,
    f_win,
    f_flags,
    f_data_off,
    f_pay_sum,
    f_opt,
    f_ip_total,
    f_tcp_len,
    f_vlan,
    hdr_lanes,
    tcp_groups,
    ip_groups
);

  `include "otoe_defs.vh"

  localparam HDR_BYTES = 80;
  localparam HDR_W = HDR_BYTES * 8;
  localparam OPT_W = 160;
  localparam GROUP_W = 19;

  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire [2:0] cfg_vlan_pcp;
  input wire [TS_W-1:0] ts_now;
  input wire [SS_W-1:0] static_row;
  input wire dyn_ts_ok;
  input wire [3:0] dyn_wscale;
  input wire pr_syn;
  input wire pr_rst;
  input wire pr_host;
  input wire [LEN_W-1:0] pr_hm_len;
  output reg ts_layout;
  output reg [OPT_W-1:0] syn_opt;
  output reg [5:0] tcp_hlen;
  output reg [LEN_W-1:0] pay_len;
  output reg [6:0] pay_off;
  input wire [SEQ_W-1:0] f_seq;
  input wire [SEQ_W-1:0] f_ack;
  input wire [15:0] f_win;
  input wire [7:0] f_flags;
  input wire [3:0] f_data_off;
  input wire [15:0] f_pay_sum;
  input wire [OPT_W-1:0] f_opt;
  input wire [15:0] f_ip_total;
  input wire [15:0] f_tcp_len;
  input wire f_vlan;
  output reg [HDR_W-1:0] hdr_lanes;
  output reg [5*GROUP_W-1:0] tcp_groups;
  output reg [2*GROUP_W-1:0] ip_groups;

  function automatic [GROUP_W-1:0] add5;
    input [15:0] a;
    input [15:0] b;
    input [15:0] c;
    input [15:0] d;
    input [15:0] e;
    begin
      add5 = {3'd0, a} + {3'd0, b} + {3'd0, c} + {3'd0, d} + {3'd0, e};
    end
  endfunction

  wire [15:0] wire_mss = static_row[SCFG_MSS+:16];
  wire [3:0] wire_ws = dyn_wscale;
  wire opt_ts = static_row[SCFG_OPT_TS];
  wire opt_sack = static_row[SCFG_OPT_SACK];
  wire opt_ws = static_row[SCFG_OPT_WS];
  wire [47:0] next_hop_mac = static_row[SCFG_NH_MAC+:48];
  wire [31:0] remote_ip = static_row[SCFG_REMOTE_IP+:32];
  wire [15:0] local_port = static_row[SCFG_LOCAL_PORT+:16];
  wire [15:0] remote_port = static_row[SCFG_REMOTE_PORT+:16];

  // Layout and options
  reg [5:0] syn_opt_len;

  always @* begin
    ts_layout = dyn_ts_ok && !pr_syn && !pr_rst;

    // SYN options in order MSS, SACK-permitted, timestamps, NOP and window scale
    case ({
      opt_sack, opt_ts, opt_ws
    })
      3'b000: begin
        syn_opt     = {16'h0204, wire_mss, 128'd0};
        syn_opt_len = 6'd4;
      end
      3'b100: begin
        syn_opt     = {16'h0204, wire_mss, 16'h0402, 16'h0101, 96'd0};
        syn_opt_len = 6'd8;
      end
      3'b010: begin
        syn_opt     = {16'h0204, wire_mss, 16'h080a, ts_now, 32'd0, 16'h0101, 32'd0};
        syn_opt_len = 6'd16;
      end
      3'b110: begin
        syn_opt     = {16'h0204, wire_mss, 16'h0402, 16'h080a, ts_now, 32'd0, 32'd0};
        syn_opt_len = 6'd16;
      end
      3'b001: begin
        syn_opt     = {16'h0204, wire_mss, 16'h0103, 4'h0, 4'h3, 4'h0, wire_ws, 96'd0};
        syn_opt_len = 6'd8;
      end
      3'b101: begin
        syn_opt = {
          16'h0204, wire_mss, 16'h0402, 16'h0103, 4'h0, 4'h3, 4'h0, wire_ws, 16'h0101, 64'd0
        };
        syn_opt_len = 6'd12;
      end
      3'b011: begin
        syn_opt = {
          16'h0204, wire_mss, 16'h080a, ts_now, 32'd0, 16'h0103, 4'h0, 4'h3, 4'h0, wire_ws, 16'h0101
        };
        syn_opt_len = 6'd20;
      end
      default: begin
        syn_opt = {
          16'h0204, wire_mss, 16'h0402, 16'h080a, ts_now, 32'd0, 16'h0103, 4'h0, 4'h3, 4'h0, wire_ws
        };
        syn_opt_len = 6'd20;
      end
    endcase

    if (pr_syn) begin
      tcp_hlen = 6'd20 + syn_opt_len;
    end else if (ts_layout) begin
      tcp_hlen = 6'd32;
    end else begin
      tcp_hlen = 6'd20;
    end

    if (pr_host) begin
      pay_len = pr_hm_len;
    end else begin
      pay_len = {LEN_W{1'b0}};
    end

    pay_off = (cfg_vlan_en ? 7'd38 : 7'd34) + {1'b0, tcp_hlen};
  end

  // Header bytes, byte 0 in lane 0
  reg [HDR_W-1:0] hdr_wire;
  reg [111:0] eth_plain;
  reg [143:0] eth_vlan;
  reg [159:0] ip_hdr;
  reg [159:0] tcp_hdr;
  integer i;

  always @* begin
    eth_plain = {next_hop_mac, cfg_port_mac, ETHERTYPE_IPV4};
    eth_vlan = {
      next_hop_mac, cfg_port_mac, ETHERTYPE_VLAN, cfg_vlan_pcp, 1'b0, cfg_vlan_id, ETHERTYPE_IPV4
    };
    ip_hdr = {
      8'h45,
      8'h00,
      f_ip_total,
      16'h0000,
      16'h4000,
      8'd64,
      IP_PROTO_TCP,
      16'h0000,
      cfg_port_ip,
      remote_ip
    };
    tcp_hdr = {
      local_port,
      remote_port,
      f_seq,
      f_ack,
      f_data_off,
      4'h0,
      f_flags,
      f_win,
      16'h0000,
      16'h0000
    };
    if (f_vlan) begin
      hdr_wire = {eth_vlan, ip_hdr, tcp_hdr, f_opt, 16'd0};
    end else begin
      hdr_wire = {eth_plain, ip_hdr, tcp_hdr, f_opt, 48'd0};
    end
    for (i = 0; i < HDR_BYTES; i = i + 1) begin
      hdr_lanes[8*i+:8] = hdr_wire[HDR_W-8-8*i+:8];
    end
  end

  // Checksum groups of five 16-bit terms
  always @* begin
    tcp_groups[0*GROUP_W+:GROUP_W] = add5(
      cfg_port_ip[31:16], cfg_port_ip[15:0], remote_ip[31:16], remote_ip[15:0], {8'd0, IP_PROTO_TCP}
    );
    tcp_groups[1*GROUP_W+:GROUP_W] = add5(f_tcp_len, local_port, remote_port, f_seq[31:16], f_seq[15:0]);
    tcp_groups[2*GROUP_W+:GROUP_W] = add5(
      f_ack[31:16], f_ack[15:0], {f_data_off, 4'h0, f_flags}, f_win, f_pay_sum
    );
    tcp_groups[3*GROUP_W+:GROUP_W] = add5(
      f_opt[144+:16], f_opt[128+:16], f_opt[112+:16], f_opt[96+:16], f_opt[80+:16]
    );
    tcp_groups[4*GROUP_W+:GROUP_W] = add5(
      f_opt[64+:16], f_opt[48+:16], f_opt[32+:16], f_opt[16+:16], f_opt[0+:16]
    );
    ip_groups[0*GROUP_W+:GROUP_W] = add5(16'hc506, f_ip_total, cfg_port_ip[31:16], cfg_port_ip[15:0], 16'd0);
    ip_groups[1*GROUP_W+:GROUP_W] = add5(remote_ip[31:16], remote_ip[15:0], 16'd0, 16'd0, 16'd0);
  end

endmodule
