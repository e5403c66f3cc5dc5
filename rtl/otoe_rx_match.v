// Receive parser, match stage
// We look the four-tuple up in the CAM on the first TCP word and take the header
// fields and the payload decision from the second, recording them per frame tag.
module otoe_rx_match #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    cam_hit,
    cam_sid,
    cfg_port_ip,
    dst_ip_reg,
    ea_reg,
    frag_reg,
    hl,
    l4_data_reg,
    l4_idx_reg,
    l4_tag_reg,
    l4_valid_reg,
    proto_reg,
    r1_first,
    r1_tag_reg,
    tcp_len_reg,
    ver_reg,
    doff_reg,
    seq_reg,
    ack_reg,
    tflags_reg,
    wnd_reg,
    tcp_tag_reg,
    tcp_seen_reg,
    da_reg,
    da_next,
    da_valid_reg,
    pay_off,
    hdr_word1,
    cand_now,
    len_bad_now,
    cut_valid,
    cut_poff,
    cut_plen
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  `include "otoe_rx_parse.vh"

  input wire clk;
  input wire rst;
  input wire cam_hit;
  input wire [SID_W-1:0] cam_sid;
  input wire [31:0] cfg_port_ip;
  input wire [31:0] dst_ip_reg;
  input wire [FTAGS*EA_W-1:0] ea_reg;
  input wire frag_reg;
  input wire [5:0] hl;
  input wire [63:0] l4_data_reg;
  input wire [7:0] l4_idx_reg;
  input wire [FTAG_W-1:0] l4_tag_reg;
  input wire l4_valid_reg;
  input wire [7:0] proto_reg;
  input wire r1_first;
  input wire [FTAG_W-1:0] r1_tag_reg;
  input wire [16:0] tcp_len_reg;
  input wire [3:0] ver_reg;
  output [3:0] doff_reg;
  output [31:0] seq_reg;
  output [31:0] ack_reg;
  output [7:0] tflags_reg;
  output [15:0] wnd_reg;
  output [FTAG_W-1:0] tcp_tag_reg;
  output tcp_seen_reg;
  output [FTAGS*DA_W-1:0] da_reg;
  output [FTAGS*DA_W-1:0] da_next;
  output [FTAGS-1:0] da_valid_reg;
  output [7:0] pay_off;
  output hdr_word1;
  output cand_now;
  output len_bad_now;
  output [FTAGS-1:0] cut_valid;
  output [FTAGS*8-1:0] cut_poff;
  output [FTAGS*16-1:0] cut_plen;

  // Four-tuple CAM
  wire [7:0] d0 = l4_data_reg[7:0];
  wire [7:0] d1 = l4_data_reg[15:8];
  wire [7:0] d2 = l4_data_reg[23:16];
  wire [7:0] d3 = l4_data_reg[31:24];
  wire [7:0] d4 = l4_data_reg[39:32];
  wire [7:0] d5 = l4_data_reg[47:40];
  wire [7:0] d6 = l4_data_reg[55:48];
  wire [7:0] d7 = l4_data_reg[63:56];

  // ---------------------------------------------------------------------------
  // TCP header, checksum and payload decision
  reg [3:0] doff_reg;
  reg [3:0] doff_next;
  reg [31:0] seq_reg;
  reg [31:0] seq_next;
  reg [31:0] ack_reg;
  reg [31:0] ack_next;
  reg [7:0] tflags_reg;
  reg [7:0] tflags_next;
  reg [15:0] wnd_reg;
  reg [15:0] wnd_next;
  reg [FTAG_W-1:0] tcp_tag_reg;
  reg [FTAG_W-1:0] tcp_tag_next;
  reg tcp_seen_reg;
  reg tcp_seen_next;
  reg [FTAGS*DA_W-1:0] da_reg;
  reg [FTAGS*DA_W-1:0] da_next;
  reg [FTAGS-1:0] da_valid_reg;
  reg [FTAGS-1:0] da_valid_next;

  wire [EA_W-1:0] l4_ea = ea_reg[l4_tag_reg*EA_W+:EA_W];
  wire [5:0] doff_bytes = {d4[7:4], 2'b00};
  wire [7:0] pay_off = (l4_ea[EA_TAGGED] ? 8'd18 : 8'd14) + {2'd0, hl} + {2'd0, doff_bytes};
  wire [16:0] pay_len = tcp_len_reg - {11'd0, doff_bytes};
  wire hdr_word1 = l4_valid_reg && (l4_idx_reg == 8'd1);
  wire cand_now = l4_ea[EA_IPV4] && l4_ea[EA_MAC] && !l4_ea[EA_GROUP] && l4_ea[EA_VLAN_OK] &&
      (ver_reg == 4'd4) && !frag_reg && (proto_reg == IP_PROTO_TCP) &&
      (dst_ip_reg == cfg_port_ip) && cam_hit;
  wire len_bad_now = (d4[7:4] < 4'd5) || pay_len[16] || tcp_len_reg[16];

  always @* begin
    seq_next = seq_reg;
    doff_next = doff_reg;
    ack_next = ack_reg;
    tflags_next = tflags_reg;
    wnd_next = wnd_reg;
    tcp_tag_next = tcp_tag_reg;
    tcp_seen_next = tcp_seen_reg;
    da_next = da_reg;
    da_valid_next = da_valid_reg;

    if (r1_first) begin
      da_valid_next[r1_tag_reg] = 1'b0;
    end

    if (l4_valid_reg) begin
      if (l4_idx_reg == 8'd0) begin
        seq_next = {d4, d5, d6, d7};
        tcp_tag_next = l4_tag_reg;
        tcp_seen_next = 1'b0;
      end
      if (l4_idx_reg == 8'd1) begin
        ack_next = {d0, d1, d2, d3};
        doff_next = d4[7:4];
        tflags_next = d5;
        wnd_next = {d6, d7};
        tcp_seen_next = 1'b1;
        da_valid_next[l4_tag_reg] = 1'b1;
        da_next[l4_tag_reg*DA_W+DA_CAND] = cand_now;
        da_next[l4_tag_reg*DA_W+DA_LEN_BAD] = len_bad_now;
        da_next[l4_tag_reg*DA_W+DA_SID+:SID_W] = cam_sid;
        da_next[l4_tag_reg*DA_W+DA_POFF+:8] = pay_off;
        da_next[l4_tag_reg*DA_W+DA_PLEN+:16] = pay_len[15:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      da_valid_reg <= {FTAGS{1'b0}};
      tcp_seen_reg <= 1'b0;
    end else begin
      da_valid_reg <= da_valid_next;
      tcp_seen_reg <= tcp_seen_next;
    end
    seq_reg <= seq_next;
    doff_reg <= doff_next;
    ack_reg <= ack_next;
    tflags_reg <= tflags_next;
    wnd_reg <= wnd_next;
    tcp_tag_reg <= tcp_tag_next;
    da_reg <= da_next;
  end

  // ---------------------------------------------------------------------------
  // Delayed raw beats and the stream to rx deliver
  reg [FTAGS-1:0] cut_valid;
  reg [FTAGS*8-1:0] cut_poff;
  reg [FTAGS*16-1:0] cut_plen;
  integer t;

  always @* begin
    for (t = 0; t < FTAGS; t = t + 1) begin
      cut_valid[t] = da_valid_reg[t] && da_reg[t*DA_W+DA_CAND] && !da_reg[t*DA_W+DA_LEN_BAD];
      cut_poff[t*8+:8] = da_reg[t*DA_W+DA_POFF+:8];
      cut_plen[t*16+:16] = da_reg[t*DA_W+DA_PLEN+:16];
    end
  end

endmodule
