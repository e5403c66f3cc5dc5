// Receive parser, header stage
// We take the beats, realign the stream so that the IPv4 header starts in lane 0,
// parse the Ethernet and IPv4 headers and sum the TCP checksum on the input beat.
// The TCP header is cut from the beats with the same two rotations and leaves as
// aligned words, and per-tag records keep what the later stages need of each frame.
module otoe_rx_hdr #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    cfg_port_ip,
    cfg_port_mac,
    cfg_vlan_en,
    cfg_vlan_id,
    init_done,
    s_axis_rx_tdata,
    s_axis_rx_tkeep,
    s_axis_rx_tlast,
    s_axis_rx_tuser,
    s_axis_rx_tvalid,
    in_fire,
    r1_valid_reg,
    r1_data_reg,
    r1_keep_reg,
    r1_last_reg,
    r1_user_reg,
    r1_beat_reg,
    r1_tag_reg,
    beat_reg,
    tag_reg,
    in_flen_reg,
    r1_first,
    ea_reg,
    ea_valid_reg,
    fa_reg,
    tcs_tag_reg,
    tcs_end_reg,
    tcs_sum_ok,
    tcs_ok_reg,
    tcs_valid_reg,
    ver_reg,
    totlen_reg,
    frag_reg,
    proto_reg,
    dst_ip_reg,
    tcp_len_reg,
    ipfin_reg,
    ipfin_tag_reg,
    ia_reg,
    ia_valid_reg,
    hl,
    ipsum_ok,
    ihl_ok,
    tcp_lane6,
    tcp_extra,
    tcp_ihl_ok,
    tcp_beat1_reg,
    flush4_reg,
    l4_valid_reg,
    l4_data_reg,
    l4_data_next,
    l4_last_reg,
    l4_idx_reg,
    l4_tag_reg,
    cam_ip_reg,
    cam_ip_next,
    hold_data_reg,
    tagged_reg,
    tcp_beat,
    raw_ihl_reg,
    raw_totlen_reg
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  `include "otoe_rx_parse.vh"

  input wire clk;
  input wire rst;
  input wire [31:0] cfg_port_ip;
  input wire [47:0] cfg_port_mac;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire init_done;
  input wire [63:0] s_axis_rx_tdata;
  input wire [7:0] s_axis_rx_tkeep;
  input wire s_axis_rx_tlast;
  input wire s_axis_rx_tuser;
  input wire s_axis_rx_tvalid;
  output in_fire;
  output r1_valid_reg;
  output [63:0] r1_data_reg;
  output [7:0] r1_keep_reg;
  output r1_last_reg;
  output r1_user_reg;
  output [7:0] r1_beat_reg;
  output [FTAG_W-1:0] r1_tag_reg;
  output [7:0] beat_reg;
  output [FTAG_W-1:0] tag_reg;
  output [15:0] in_flen_reg;
  output r1_first;
  output [FTAGS*EA_W-1:0] ea_reg;
  output [FTAGS-1:0] ea_valid_reg;
  output [FTAGS*FA_W-1:0] fa_reg;
  output [FTAG_W-1:0] tcs_tag_reg;
  output tcs_end_reg;
  output tcs_sum_ok;
  output [FTAGS-1:0] tcs_ok_reg;
  output [FTAGS-1:0] tcs_valid_reg;
  output [3:0] ver_reg;
  output [15:0] totlen_reg;
  output frag_reg;
  output [7:0] proto_reg;
  output [31:0] dst_ip_reg;
  output [16:0] tcp_len_reg;
  output ipfin_reg;
  output [FTAG_W-1:0] ipfin_tag_reg;
  output [FTAGS*IA_W-1:0] ia_reg;
  output [FTAGS-1:0] ia_valid_reg;
  output [5:0] hl;
  output ipsum_ok;
  output ihl_ok;
  output tcp_lane6;
  output tcp_extra;
  output tcp_ihl_ok;
  output [7:0] tcp_beat1_reg;
  output flush4_reg;
  output l4_valid_reg;
  output [63:0] l4_data_reg;
  output [63:0] l4_data_next;
  output l4_last_reg;
  output [7:0] l4_idx_reg;
  output [FTAG_W-1:0] l4_tag_reg;
  output [31:0] cam_ip_reg;
  output [31:0] cam_ip_next;
  output [63:16] hold_data_reg;
  output tagged_reg;
  output [7:0] tcp_beat;
  output [3:0] raw_ihl_reg;
  output [15:0] raw_totlen_reg;

  function automatic [3:0] keep_bytes;
    input [7:0] keep;
    integer i;
    begin
      keep_bytes = 4'd0;
      for (i = 0; i < 8; i = i + 1) begin
        keep_bytes = keep_bytes + {3'd0, keep[i]};
      end
    end
  endfunction

  function automatic [7:0] lane_mask;
    input [16:0] remaining;
    begin
      if (remaining[16]) begin
        lane_mask = 8'h00;
      end else if (remaining[15:0] >= 16'd8) begin
        lane_mask = 8'hFF;
      end else begin
        lane_mask = 8'hFF >> (4'd8 - remaining[3:0]);
      end
    end
  endfunction

  function automatic [17:0] sum4;
    input [63:0] word;
    begin
      sum4 = {2'b00, word[7:0], word[15:8]} + {2'b00, word[23:16], word[31:24]} +
             {2'b00, word[39:32], word[47:40]} + {2'b00, word[55:48], word[63:56]};
    end
  endfunction

  function automatic [63:0] mask_bytes;
    input [63:0] word;
    input [7:0] keep;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        mask_bytes[8*i+:8] = keep[i] ? word[8*i+:8] : 8'h00;
      end
    end
  endfunction

  // Input beat and frame position
  wire in_fire = s_axis_rx_tvalid && init_done;

  reg r1_valid_reg;
  reg r1_valid_next;
  reg [63:0] r1_data_reg;
  reg [7:0] r1_keep_reg;
  reg r1_last_reg;
  reg r1_user_reg;
  reg [7:0] r1_beat_reg;
  reg [7:0] r1_beat_next;
  reg [FTAG_W-1:0] r1_tag_reg;
  reg [FTAG_W-1:0] r1_tag_next;
  reg [7:0] beat_reg;
  reg [7:0] beat_next;
  reg [FTAG_W-1:0] tag_reg;
  reg [FTAG_W-1:0] tag_next;
  reg [15:0] in_flen_reg;
  reg [15:0] in_flen_next;

  always @* begin
    r1_valid_next = in_fire;
    r1_beat_next = beat_reg;
    r1_tag_next = tag_reg;
    beat_next = beat_reg;
    tag_next = tag_reg;
    in_flen_next = in_flen_reg;
    if (in_fire) begin
      in_flen_next = ((beat_reg == 8'd0) ? 16'd0 : in_flen_reg) +
                     {12'd0, keep_bytes(s_axis_rx_tkeep)};
      if (s_axis_rx_tlast) begin
        beat_next = 8'd0;
        tag_next  = tag_reg + 1'b1;
      end else if (beat_reg != 8'hFF) begin
        beat_next = beat_reg + 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
      r1_beat_reg <= 8'd0;
      r1_tag_reg <= {FTAG_W{1'b0}};
      beat_reg <= 8'd0;
      tag_reg <= {FTAG_W{1'b0}};
    end else begin
      r1_valid_reg <= r1_valid_next;
      r1_beat_reg <= r1_beat_next;
      r1_tag_reg <= r1_tag_next;
      beat_reg <= beat_next;
      tag_reg <= tag_next;
    end
    in_flen_reg <= in_flen_next;
    r1_data_reg <= s_axis_rx_tdata;
    r1_keep_reg <= s_axis_rx_tkeep;
    r1_last_reg <= s_axis_rx_tlast;
    r1_user_reg <= s_axis_rx_tuser;
  end

  // ---------------------------------------------------------------------------
  // Ethernet header and frame length
  wire r1_first = r1_valid_reg && (r1_beat_reg == 8'd0);
  wire [15:0] r1_type_at4 = {r1_data_reg[39:32], r1_data_reg[47:40]};
  wire [15:0] r1_type_at0 = {r1_data_reg[7:0], r1_data_reg[15:8]};
  wire [11:0] r1_vid = {r1_data_reg[51:48], r1_data_reg[63:56]};
  wire [47:0] r1_dmac = {
    r1_data_reg[7:0],
    r1_data_reg[15:8],
    r1_data_reg[23:16],
    r1_data_reg[31:24],
    r1_data_reg[39:32],
    r1_data_reg[47:40]
  };

  reg mac_hit_reg;
  reg mac_hit_next;
  reg group_reg;
  reg group_next;
  reg tagged_reg;
  reg tagged_next;
  reg vid_ok_reg;
  reg vid_ok_next;
  reg [15:0] etype_reg;
  reg [15:0] etype_next;
  reg [15:0] flen_reg;
  reg [15:0] flen_next;
  reg [FTAGS*EA_W-1:0] ea_reg;
  reg [FTAGS*EA_W-1:0] ea_next;
  reg [FTAGS-1:0] ea_valid_reg;
  reg [FTAGS-1:0] ea_valid_next;
  reg [FTAGS*FA_W-1:0] fa_reg;
  reg [FTAGS*FA_W-1:0] fa_next;
  reg [15:0] flen_final;
  reg [15:0] etype_final;

  always @* begin
    mac_hit_next = mac_hit_reg;
    group_next = group_reg;
    tagged_next = tagged_reg;
    vid_ok_next = vid_ok_reg;
    etype_next = etype_reg;
    flen_next = flen_reg;
    ea_next = ea_reg;
    ea_valid_next = ea_valid_reg;
    fa_next = fa_reg;
    flen_final = (r1_first ? 16'd0 : flen_reg) + {12'd0, keep_bytes(r1_keep_reg)};
    etype_final = tagged_reg ? r1_type_at0 : etype_reg;

    if (r1_valid_reg) begin
      flen_next = flen_final;
      case (r1_beat_reg)
        8'd0: begin
          mac_hit_next = (r1_dmac == cfg_port_mac);
          group_next = r1_data_reg[0];
          tagged_next = 1'b0;
          ea_valid_next[r1_tag_reg] = 1'b0;
        end
        8'd1: begin
          tagged_next = (r1_type_at4 == ETHERTYPE_VLAN);
          vid_ok_next = (r1_vid == cfg_vlan_id);
          etype_next  = r1_type_at4;
        end
        8'd2: begin
          etype_next = etype_final;
          ea_valid_next[r1_tag_reg] = 1'b1;
          ea_next[r1_tag_reg*EA_W+EA_MAC] = mac_hit_reg;
          ea_next[r1_tag_reg*EA_W+EA_GROUP] = group_reg;
          ea_next[r1_tag_reg*EA_W+EA_VLAN_OK] = tagged_reg ? (cfg_vlan_en && vid_ok_reg) :
                                                             !cfg_vlan_en;
          ea_next[r1_tag_reg*EA_W+EA_IPV4] = (etype_final == ETHERTYPE_IPV4);
          ea_next[r1_tag_reg*EA_W+EA_TAGGED] = tagged_reg;
        end
        default: begin
        end
      endcase
      if (r1_last_reg) begin
        fa_next[r1_tag_reg*FA_W+FA_FCS_BAD] = r1_user_reg;
        fa_next[r1_tag_reg*FA_W+FA_LEN+:16] = flen_final;
      end
    end

  end

  always @(posedge clk) begin
    if (rst) begin
      ea_valid_reg <= {FTAGS{1'b0}};
      tagged_reg   <= 1'b0;
    end else begin
      ea_valid_reg <= ea_valid_next;
      tagged_reg   <= tagged_next;
    end
    mac_hit_reg <= mac_hit_next;
    group_reg <= group_next;
    vid_ok_reg <= vid_ok_next;
    etype_reg <= etype_next;
    flen_reg <= flen_next;
    ea_reg <= ea_next;
    fa_reg <= fa_next;
  end

  // ---------------------------------------------------------------------------
  // TCP checksum straight from the beats
  // Every 16-bit word of the segment and of the addresses starts at an even frame
  // offset, so the raw lanes pair up as they are. We sum the source and destination
  // addresses and the segment up to the IPv4 total length, and add the protocol and
  // the TCP length once they are known. The sum runs on the input beat itself, so it
  // is complete one cycle after the last beat.
  reg [3:0] raw_ihl_reg;
  reg [3:0] raw_ihl_next;
  reg [15:0] raw_totlen_reg;
  reg [15:0] raw_totlen_next;
  reg [25:0] tcs_acc_reg;
  reg [25:0] tcs_acc_next;
  reg [FTAG_W-1:0] tcs_tag_reg;
  reg tcs_end_reg;
  reg [7:0] tcs_lanes;
  reg [7:0] tcs_lanes_reg;
  reg [7:0] tcs_lanes_next;
  reg [17:0] tcs_extra_reg;
  reg [17:0] tcs_extra_next;
  reg tcs_first_reg;

  // The header lengths come from the parsed beats, and are in place from input beat 4.
  // Beat 3 holds only address bytes, so it needs the Ethernet length alone.
  wire [7:0] eth_len = tagged_reg ? 8'd18 : 8'd14;

  // The lanes are worked out a cycle ahead for the next input beat, from the lengths as
  // they will stand then, so that the sum does not wait for these subtractions.
  wire [7:0] soon_eth_len = tagged_next ? 8'd18 : 8'd14;
  wire [10:0] soon_base = {beat_next, 3'b000};
  wire [16:0] addr_lo = {9'd0, soon_eth_len} + 17'd12 - {6'd0, soon_base};
  wire [16:0] addr_hi = {9'd0, soon_eth_len} + 17'd20 - {6'd0, soon_base};
  wire [16:0] seg_lo = {9'd0, soon_eth_len} + {11'd0, raw_ihl_next, 2'b00} - {6'd0, soon_base};
  wire [16:0] seg_hi = {9'd0, soon_eth_len} + {1'b0, raw_totlen_next} - {6'd0, soon_base};
  wire [15:0] raw_tcp_len = raw_totlen_next - {10'd0, raw_ihl_next, 2'b00};

  function [7:0] lanes_from;
    input [16:0] first;
    begin
      if (first[16] || (first == 17'd0)) begin
        lanes_from = 8'hFF;
      end else if (first >= 17'd8) begin
        lanes_from = 8'h00;
      end else begin
        lanes_from = 8'hFF << first[2:0];
      end
    end
  endfunction

  always @* begin
    raw_ihl_next = raw_ihl_reg;
    raw_totlen_next = raw_totlen_reg;
    if (r1_valid_reg) begin
      if ((r1_beat_reg == 8'd1) && (r1_type_at4 != ETHERTYPE_VLAN)) begin
        raw_ihl_next = r1_data_reg[51:48];
      end
      if (r1_beat_reg == 8'd2) begin
        if (tagged_reg) begin
          raw_ihl_next = r1_data_reg[19:16];
          raw_totlen_next = {r1_data_reg[39:32], r1_data_reg[47:40]};
        end else begin
          raw_totlen_next = {r1_data_reg[7:0], r1_data_reg[15:8]};
        end
      end
    end

    tcs_lanes_next = lanes_from(addr_lo) & lane_mask(addr_hi);
    if (beat_next >= 8'd4) begin
      tcs_lanes_next = tcs_lanes_next | (lanes_from(seg_lo) & lane_mask(seg_hi));
    end
    if (beat_next < 8'd3) begin
      tcs_lanes_next = 8'h00;
    end
    tcs_extra_next = 18'd0;
    if (beat_next == 8'd4) begin
      tcs_extra_next = {2'b00, raw_tcp_len} + {10'd0, IP_PROTO_TCP};
    end

    tcs_acc_next = tcs_acc_reg;
    tcs_lanes = tcs_lanes_reg & s_axis_rx_tkeep;
    if (in_fire) begin
      tcs_acc_next = (tcs_first_reg ? 26'd0 : tcs_acc_reg) +
          {8'd0, sum4(mask_bytes(s_axis_rx_tdata, tcs_lanes))} + {8'd0, tcs_extra_reg};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tcs_end_reg <= 1'b0;
      tcs_lanes_reg <= 8'h00;
      tcs_extra_reg <= 18'd0;
      tcs_first_reg <= 1'b1;
    end else begin
      tcs_end_reg <= in_fire && s_axis_rx_tlast;
      tcs_lanes_reg <= tcs_lanes_next;
      tcs_extra_reg <= tcs_extra_next;
      tcs_first_reg <= beat_next == 8'd0;
    end
    raw_ihl_reg <= raw_ihl_next;
    raw_totlen_reg <= raw_totlen_next;
    tcs_acc_reg <= tcs_acc_next;
    tcs_tag_reg <= tag_reg;
  end

  // Verdict per frame tag
  // The folded sum hi + lo is all ones exactly when lo is the complement of hi, because hi
  // fits in ten bits. We compare instead of adding, so the verdict lands a cycle earlier.
  wire tcs_sum_ok = (tcs_acc_reg[15:10] == 6'h3F) && (tcs_acc_reg[9:0] == ~tcs_acc_reg[25:16]);

  reg [FTAGS-1:0] tcs_ok_reg;
  reg [FTAGS-1:0] tcs_valid_reg;
  reg [FTAGS-1:0] tcs_valid_next;

  always @* begin
    tcs_valid_next = tcs_valid_reg;
    if (r1_first) begin
      tcs_valid_next[r1_tag_reg] = 1'b0;
    end
    if (tcs_end_reg) begin
      tcs_valid_next[tcs_tag_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tcs_valid_reg <= {FTAGS{1'b0}};
    end else begin
      tcs_valid_reg <= tcs_valid_next;
    end
    if (tcs_end_reg) begin
      tcs_ok_reg[tcs_tag_reg] <= tcs_sum_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // IPv4 alignment: rotate by 2 (untagged) or 6 (tagged) bytes
  reg [63:16] hold_data_reg;
  reg [7:2] hold_keep_reg;
  reg flush3_reg;
  reg flush3_next;
  reg [7:0] flush3_idx_reg;
  reg [7:0] flush3_idx_next;
  reg [FTAG_W-1:0] flush3_tag_reg;
  reg [FTAG_W-1:0] flush3_tag_next;
  reg l3_valid_reg;
  reg l3_valid_next;
  reg [63:0] l3_data_reg;
  reg [63:0] l3_data_next;
  reg [7:0] l3_keep_reg;
  reg [7:0] l3_keep_next;
  reg [7:0] l3_idx_reg;
  reg [7:0] l3_idx_next;
  reg [FTAG_W-1:0] l3_tag_reg;
  reg [FTAG_W-1:0] l3_tag_next;

  wire l3_emit = r1_valid_reg && (tagged_reg ? (r1_beat_reg >= 8'd3) : (r1_beat_reg >= 8'd2));
  wire l3_extra = tagged_reg ? r1_keep_reg[2] : r1_keep_reg[6];

  always @* begin
    l3_valid_next = 1'b0;
    l3_data_next = l3_data_reg;
    l3_keep_next = l3_keep_reg;
    l3_idx_next = l3_idx_reg;
    l3_tag_next = l3_tag_reg;
    flush3_next = 1'b0;
    flush3_idx_next = flush3_idx_reg;
    flush3_tag_next = flush3_tag_reg;
    if (flush3_reg) begin
      l3_valid_next = 1'b1;
      l3_data_next  = tagged_reg ? {16'd0, hold_data_reg[63:16]} : {48'd0, hold_data_reg[63:48]};
      l3_keep_next  = tagged_reg ? {2'd0, hold_keep_reg[7:2]} : {6'd0, hold_keep_reg[7:6]};
      l3_idx_next   = flush3_idx_reg;
      l3_tag_next   = flush3_tag_reg;
    end else if (l3_emit) begin
      l3_valid_next = 1'b1;
      l3_data_next = tagged_reg ? {r1_data_reg[15:0], hold_data_reg[63:16]} :
                                  {r1_data_reg[47:0], hold_data_reg[63:48]};
      l3_keep_next = tagged_reg ? {r1_keep_reg[1:0], hold_keep_reg[7:2]} :
                                  {r1_keep_reg[5:0], hold_keep_reg[7:6]};
      l3_idx_next = r1_beat_reg - (tagged_reg ? 8'd3 : 8'd2);
      l3_tag_next = r1_tag_reg;
      flush3_next = r1_last_reg && l3_extra;
      flush3_idx_next = l3_idx_next + 8'd1;
      flush3_tag_next = r1_tag_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flush3_reg   <= 1'b0;
      l3_valid_reg <= 1'b0;
    end else begin
      flush3_reg   <= flush3_next;
      l3_valid_reg <= l3_valid_next;
    end
    if (r1_valid_reg) begin
      hold_data_reg <= r1_data_reg[63:16];
      hold_keep_reg <= r1_keep_reg[7:2];
    end
    flush3_idx_reg <= flush3_idx_next;
    flush3_tag_reg <= flush3_tag_next;
    l3_data_reg <= l3_data_next;
    l3_keep_reg <= l3_keep_next;
    l3_idx_reg <= l3_idx_next;
    l3_tag_reg <= l3_tag_next;
  end

  // ---------------------------------------------------------------------------
  // IPv4 header
  wire [7:0] c0 = l3_data_reg[7:0];
  wire [7:0] c1 = l3_data_reg[15:8];
  wire [7:0] c2 = l3_data_reg[23:16];
  wire [7:0] c3 = l3_data_reg[31:24];
  wire [5:0] c6 = l3_data_reg[53:48];
  wire [7:0] c7 = l3_data_reg[63:56];
  wire [63:0] l3_masked = mask_bytes(l3_data_reg, l3_keep_reg);

  reg [3:0] ver_reg;
  reg [3:0] ver_next;
  reg [3:0] ihl_reg;
  reg [3:0] ihl_next;
  reg [15:0] totlen_reg;
  reg [15:0] totlen_next;
  reg frag_reg;
  reg frag_next;
  reg [7:0] proto_reg;
  reg [7:0] proto_next;
  reg [31:0] dst_ip_reg;
  reg [31:0] dst_ip_next;
  reg [19:0] ipsum_reg;
  reg [19:0] ipsum_next;
  reg [16:0] tcp_len_reg;
  reg [16:0] tcp_len_next;
  reg ipfin_reg;
  reg ipfin_next;
  reg [FTAG_W-1:0] ipfin_tag_reg;
  reg [FTAG_W-1:0] ipfin_tag_next;
  reg [FTAGS*IA_W-1:0] ia_reg;
  reg [FTAGS*IA_W-1:0] ia_next;
  reg [FTAGS-1:0] ia_valid_reg;
  reg [FTAGS-1:0] ia_valid_next;
  reg [5:0] hl_now;
  reg [7:0] hdr_last_word;
  reg [17:0] ip_words;

  wire [5:0] hl = {ihl_reg, 2'b00};
  // Folded sum all ones, compared as for the TCP checksum
  wire ipsum_ok = (ipsum_reg[15:4] == 12'hFFF) && (ipsum_reg[3:0] == ~ipsum_reg[19:16]);
  wire ihl_ok = (ihl_reg >= 4'd5) && (totlen_reg >= {10'd0, hl});

  always @* begin
    ver_next = ver_reg;
    ihl_next = ihl_reg;
    totlen_next = totlen_reg;
    frag_next = frag_reg;
    proto_next = proto_reg;
    dst_ip_next = dst_ip_reg;
    ipsum_next = ipsum_reg;
    tcp_len_next = tcp_len_reg;
    ipfin_next = 1'b0;
    ipfin_tag_next = ipfin_tag_reg;
    ia_next = ia_reg;
    ia_valid_next = ia_valid_reg;

    hl_now = (l3_idx_reg == 8'd0) ? {c0[3:0], 2'b00} : hl;
    if (hl_now < 6'd20) begin
      hdr_last_word = 8'd2;
    end else begin
      hdr_last_word = {5'd0, hl_now[5:3]} - {7'd0, ~|hl_now[2:0]};
    end

    // Header halfwords of this word
    ip_words = 18'd0;
    if (({l3_idx_reg, 3'b000} + 11'd8) <= {5'd0, hl_now}) begin
      ip_words = sum4(l3_masked);
    end else if (({l3_idx_reg, 3'b000} + 11'd4) == {5'd0, hl_now}) begin
      ip_words = sum4({32'd0, l3_masked[31:0]});
    end

    if (r1_first) begin
      ia_valid_next[r1_tag_reg] = 1'b0;
    end

    if (l3_valid_reg) begin
      if (l3_idx_reg == 8'd0) begin
        ver_next = c0[7:4];
        ihl_next = c0[3:0];
        totlen_next = {c2, c3};
        frag_next = c6[5] || ({c6[4:0], c7} != 13'd0);
        ipsum_next = {2'b00, ip_words};
      end else begin
        ipsum_next = ipsum_reg + {2'b00, ip_words};
      end
      if (l3_idx_reg == 8'd1) begin
        proto_next  = c1;
      end
      if (l3_idx_reg == 8'd2) begin
        dst_ip_next  = {c0, c1, c2, c3};
        tcp_len_next = {1'b0, totlen_reg} - {11'd0, hl};
      end
      if (l3_idx_reg == hdr_last_word) begin
        ipfin_next = 1'b1;
        ipfin_tag_next = l3_tag_reg;
      end
    end

    // Header summary, one cycle after its last word
    if (ipfin_reg) begin
      ia_valid_next[ipfin_tag_reg] = 1'b1;
      ia_next[ipfin_tag_reg*IA_W+IA_VER_OK] = (ver_reg == 4'd4);
      ia_next[ipfin_tag_reg*IA_W+IA_IHL_OK] = ihl_ok;
      ia_next[ipfin_tag_reg*IA_W+IA_FRAG] = frag_reg;
      ia_next[ipfin_tag_reg*IA_W+IA_TCP] = (proto_reg == IP_PROTO_TCP);
      ia_next[ipfin_tag_reg*IA_W+IA_DST_OK] = (dst_ip_reg == cfg_port_ip);
      ia_next[ipfin_tag_reg*IA_W+IA_CSUM_OK] = ipsum_ok;
      ia_next[ipfin_tag_reg*IA_W+IA_TOTLEN+:16] = totlen_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ipfin_reg <= 1'b0;
      ia_valid_reg <= {FTAGS{1'b0}};
    end else begin
      ipfin_reg <= ipfin_next;
      ia_valid_reg <= ia_valid_next;
    end
    ver_reg <= ver_next;
    ihl_reg <= ihl_next;
    totlen_reg <= totlen_next;
    frag_reg <= frag_next;
    proto_reg <= proto_next;
    dst_ip_reg <= dst_ip_next;
    ipsum_reg <= ipsum_next;
    tcp_len_reg <= tcp_len_next;
    ipfin_tag_reg <= ipfin_tag_next;
    ia_reg <= ia_next;
  end

  // ---------------------------------------------------------------------------
  // TCP alignment straight from the beats
  // The TCP header starts at lane 2 or 6, the two rotations of the IPv4 header, so its
  // words are cut from r1 and the beat before rather than from the IPv4 words. That
  // saves a cycle on the match, the header and the options.
  wire [7:0] tcp_off = eth_len + {2'd0, raw_ihl_reg, 2'b00};
  wire tcp_lane6 = (tcp_off[2:0] == 3'd6);
  wire [7:0] tcp_beat = {3'd0, tcp_off[7:3]};
  wire tcp_extra = tcp_lane6 ? r1_keep_reg[6] : r1_keep_reg[2];
  wire tcp_ihl_ok = (raw_ihl_reg >= 4'd5);

  reg [7:0] tcp_beat1_reg;

  always @(posedge clk) begin
    tcp_beat1_reg <= tcp_beat + 8'd1;
  end

  reg flush4_reg;
  reg flush4_next;
  reg flush4_lane6_reg;
  reg flush4_lane6_next;
  reg [7:0] flush4_idx_reg;
  reg [7:0] flush4_idx_next;
  reg [FTAG_W-1:0] flush4_tag_reg;
  reg [FTAG_W-1:0] flush4_tag_next;
  reg l4_valid_reg;
  reg l4_valid_next;
  reg [63:0] l4_data_reg;
  reg [63:0] l4_data_next;
  reg l4_last_reg;
  reg l4_last_next;
  reg [7:0] l4_idx_reg;
  reg [7:0] l4_idx_next;
  reg [FTAG_W-1:0] l4_tag_reg;
  reg [FTAG_W-1:0] l4_tag_next;

  always @* begin
    l4_valid_next = 1'b0;
    l4_data_next = l4_data_reg;
    l4_last_next = 1'b0;
    l4_idx_next = l4_idx_reg;
    l4_tag_next = l4_tag_reg;
    flush4_next = 1'b0;
    flush4_lane6_next = flush4_lane6_reg;
    flush4_idx_next = flush4_idx_reg;
    flush4_tag_next = flush4_tag_reg;
    if (flush4_reg) begin
      l4_valid_next = 1'b1;
      l4_data_next  = flush4_lane6_reg ? {48'd0, hold_data_reg[63:48]} :
                                         {16'd0, hold_data_reg[63:16]};
      l4_last_next  = 1'b1;
      l4_idx_next   = flush4_idx_reg;
      l4_tag_next   = flush4_tag_reg;
    end else if (r1_valid_reg && tcp_ihl_ok && (r1_beat_reg > tcp_beat)) begin
      l4_valid_next = 1'b1;
      l4_data_next = tcp_lane6 ? {r1_data_reg[47:0], hold_data_reg[63:48]} :
                                 {r1_data_reg[15:0], hold_data_reg[63:16]};
      l4_last_next = r1_last_reg && !tcp_extra;
      l4_idx_next = r1_beat_reg - tcp_beat - 8'd1;
      l4_tag_next = r1_tag_reg;
    end
    if (r1_valid_reg && r1_last_reg && tcp_extra && tcp_ihl_ok && (r1_beat_reg >= tcp_beat)) begin
      flush4_next = 1'b1;
      flush4_lane6_next = tcp_lane6;
      flush4_idx_next = r1_beat_reg - tcp_beat;
      flush4_tag_next = r1_tag_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flush4_reg   <= 1'b0;
      l4_valid_reg <= 1'b0;
      l4_last_reg  <= 1'b0;
    end else begin
      flush4_reg   <= flush4_next;
      l4_valid_reg <= l4_valid_next;
      l4_last_reg  <= l4_last_next;
    end
    flush4_lane6_reg <= flush4_lane6_next;
    flush4_idx_reg <= flush4_idx_next;
    flush4_tag_reg <= flush4_tag_next;
    l4_data_reg <= l4_data_next;
    l4_idx_reg <= l4_idx_next;
    l4_tag_reg <= l4_tag_next;
  end

  // Remote address for the CAM, also from the beats, so that its compare is done a cycle
  // ahead of the ports
  reg [31:0] cam_ip_reg;
  reg [31:0] cam_ip_next;

  always @* begin
    cam_ip_next = cam_ip_reg;
    if (r1_valid_reg && !tagged_reg && (r1_beat_reg == 8'd3)) begin
      cam_ip_next = {r1_data_reg[23:16], r1_data_reg[31:24], r1_data_reg[39:32],
                     r1_data_reg[47:40]};
    end
    if (r1_valid_reg && tagged_reg && (r1_beat_reg == 8'd4)) begin
      cam_ip_next = {hold_data_reg[55:48], hold_data_reg[63:56], r1_data_reg[7:0],
                     r1_data_reg[15:8]};
    end
  end

  always @(posedge clk) begin
    cam_ip_reg <= cam_ip_next;
  end

endmodule
