// Receive parser: Ethernet, 802.1Q, IPv4 and TCP at one beat a cycle
// We realign the stream twice, once so that the IPv4 header starts in lane 0 and
// once so that the TCP header does, and parse each header from its aligned words.
// The TCP checksum is summed from the raw beats. A copy of the raw beats runs six
// cycles behind and goes to rx deliver, whole until the four-tuple has matched and
// then cut down to the TCP payload. A segment without payload issues its receive
// event as soon as its checks are in. Every other verdict is taken eight cycles
// after the last beat, when the frame descriptor goes out.
module otoe_rx_parse #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    init_done,
    s_axis_rx_tdata,
    s_axis_rx_tkeep,
    s_axis_rx_tvalid,
    s_axis_rx_tready,
    s_axis_rx_tlast,
    s_axis_rx_tuser,
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    scfg_valid,
    scfg_session,
    scfg_data,
    rxe_valid,
    rxe_ready,
    rxe_session,
    rxe_data,
    rxd_valid,
    rxd_session,
    rxh_valid,
    rxh_session,
    rxh_seq,
    pb_frame_start,
    pbw_valid,
    pbw_data,
    pbw_keep,
    pfd_valid,
    pfd_kind,
    pfd_session,
    pfd_len,
    pfd_stored,
    cnt_rxp,
    evq_drop
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);

  // Frame descriptor kinds towards rx deliver
  localparam PFD_DROP = 2'd0;
  localparam PFD_TCP = 2'd1;
  localparam PFD_RAW = 2'd2;

  // Frames in flight are named by a small tag so that late stages find their own
  localparam FTAG_W = 3;
  localparam FTAGS = 8;
  localparam RAW_DELAY = 6;
  localparam EVAL_DELAY = 8;
  localparam EVQ_DEPTH = 4;
  localparam EVQ_AW = 2;
  localparam MIN_FRAME = 16'd60;

  input wire clk;
  input wire rst;
  input wire init_done;
  input wire [63:0] s_axis_rx_tdata;
  input wire [7:0] s_axis_rx_tkeep;
  input wire s_axis_rx_tvalid;
  output wire s_axis_rx_tready;
  input wire s_axis_rx_tlast;
  input wire s_axis_rx_tuser;
  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_W-1:0] scfg_data;
  output wire rxe_valid;
  input wire rxe_ready;
  output wire [SID_W-1:0] rxe_session;
  output wire [RXE_W-1:0] rxe_data;
  output wire rxd_valid;
  output wire [SID_W-1:0] rxd_session;
  output wire rxh_valid;
  output wire [SID_W-1:0] rxh_session;
  output wire [SEQ_W-1:0] rxh_seq;
  output wire pb_frame_start;
  output wire pbw_valid;
  output wire [63:0] pbw_data;
  output wire [7:0] pbw_keep;
  output wire pfd_valid;
  output wire [1:0] pfd_kind;
  output wire [SID_W-1:0] pfd_session;
  output wire [LEN_W-1:0] pfd_len;
  input wire pfd_stored;
  output wire [CNT_RXP_W-1:0] cnt_rxp;
  output wire evq_drop;

  // Per-tag records: Ethernet, frame end, IPv4 header, TCP decision
  localparam EA_MAC = 0;
  localparam EA_GROUP = 1;
  localparam EA_VLAN_OK = 2;
  localparam EA_IPV4 = 3;
  localparam EA_TAGGED = 4;
  localparam EA_W = 5;
  localparam FA_FCS_BAD = 0;
  localparam FA_LEN = 1;
  localparam FA_W = FA_LEN + 16;
  localparam IA_VER_OK = 0;
  localparam IA_IHL_OK = 1;
  localparam IA_FRAG = 2;
  localparam IA_TCP = 3;
  localparam IA_DST_OK = 4;
  localparam IA_CSUM_OK = 5;
  localparam IA_TOTLEN = 6;
  localparam IA_W = IA_TOTLEN + 16;
  localparam DA_CAND = 0;
  localparam DA_LEN_BAD = 1;
  localparam DA_SID = 2;
  localparam DA_POFF = DA_SID + SID_W;
  localparam DA_PLEN = DA_POFF + 8;
  localparam DA_W = DA_PLEN + 16;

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

  assign s_axis_rx_tready = init_done;

  // ---------------------------------------------------------------------------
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
  reg [17:0] tcs_extra;

  // The header lengths come from the parsed beats, and are in place from input beat 4.
  // Beat 3 holds only address bytes, so it needs the Ethernet length alone.
  wire [7:0] eth_len = tagged_reg ? 8'd18 : 8'd14;
  wire [10:0] beat_base = {beat_reg, 3'b000};
  wire [16:0] addr_lo = {9'd0, eth_len} + 17'd12 - {6'd0, beat_base};
  wire [16:0] addr_hi = {9'd0, eth_len} + 17'd20 - {6'd0, beat_base};
  wire [16:0] seg_lo = {9'd0, eth_len} + {11'd0, raw_ihl_reg, 2'b00} - {6'd0, beat_base};
  wire [16:0] seg_hi = {9'd0, eth_len} + {1'b0, raw_totlen_reg} - {6'd0, beat_base};
  wire [15:0] raw_tcp_len = raw_totlen_reg - {10'd0, raw_ihl_reg, 2'b00};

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

    tcs_acc_next = tcs_acc_reg;
    tcs_lanes = lanes_from(addr_lo) & lane_mask(addr_hi);
    if (beat_reg >= 8'd4) begin
      tcs_lanes = tcs_lanes | (lanes_from(seg_lo) & lane_mask(seg_hi));
    end
    if (beat_reg < 8'd3) begin
      tcs_lanes = 8'h00;
    end
    tcs_lanes = tcs_lanes & s_axis_rx_tkeep;
    tcs_extra = 18'd0;
    if (beat_reg == 8'd4) begin
      tcs_extra = {2'b00, raw_tcp_len} + {10'd0, IP_PROTO_TCP};
    end
    if (in_fire) begin
      tcs_acc_next = ((beat_reg == 8'd0) ? 26'd0 : tcs_acc_reg) +
          {8'd0, sum4(mask_bytes(s_axis_rx_tdata, tcs_lanes))} + {8'd0, tcs_extra};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tcs_end_reg <= 1'b0;
    end else begin
      tcs_end_reg <= in_fire && s_axis_rx_tlast;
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

  // ---------------------------------------------------------------------------
  // Four-tuple CAM
  wire [7:0] d0 = l4_data_reg[7:0];
  wire [7:0] d1 = l4_data_reg[15:8];
  wire [7:0] d2 = l4_data_reg[23:16];
  wire [7:0] d3 = l4_data_reg[31:24];
  wire [7:0] d4 = l4_data_reg[39:32];
  wire [7:0] d5 = l4_data_reg[47:40];
  wire [7:0] d6 = l4_data_reg[55:48];
  wire [7:0] d7 = l4_data_reg[63:56];
  wire l4_word0 = l4_valid_reg && (l4_idx_reg == 8'd0);


  wire cam_hit;
  wire [SID_W-1:0] cam_sid;

  otoe_rx_cam #(
      .SESSIONS(SESSIONS)
  ) u_cam (
      .clk         (clk),
      .rst         (rst),
      .scfg_valid  (scfg_valid),
      .scfg_session(scfg_session),
      .scfg_data   (scfg_data),
      .src_ip      (cam_ip_reg),
      .lookup      (l4_word0),
      .remote_port ({d0, d1}),
      .local_port  ({d2, d3}),
      .cam_hit     (cam_hit),
      .cam_sid     (cam_sid)
  );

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

  // Options
  wire walk_done;
  wire walk_bad;
  wire walk_mss_valid;
  wire [15:0] walk_mss;
  wire walk_ws_valid;
  wire [3:0] walk_ws;
  wire walk_sackp;
  wire walk_ts_valid;
  wire [31:0] walk_tsval;
  wire [31:0] walk_tsecr;
  wire [2:0] walk_sack_count;
  wire [255:0] walk_sack;
  wire [383:0] walk_words;

  otoe_rx_opt u_opt (
      .clk           (clk),
      .rst           (rst),
      .word_valid    (l4_valid_reg),
      .word_data     (l4_data_reg),
      .word_idx      (l4_idx_reg),
      .word_last     (l4_last_reg),
      .walk_done     (walk_done),
      .walk_bad      (walk_bad),
      .walk_mss_valid(walk_mss_valid),
      .walk_mss      (walk_mss),
      .walk_ws_valid (walk_ws_valid),
      .walk_ws       (walk_ws),
      .walk_sackp    (walk_sackp),
      .walk_ts_valid (walk_ts_valid),
      .walk_tsval    (walk_tsval),
      .walk_tsecr    (walk_tsecr),
      .walk_sack_count(walk_sack_count),
      .walk_sack     (walk_sack),
      .walk_words    (walk_words)
  );

  // Header of the current segment as an event body, without length and tag
  reg [RXE_W-1:0] hdr_body;

  always @* begin
    hdr_body = {RXE_W{1'b0}};
    hdr_body[RXE_SEQ+:SEQ_W] = seq_reg;
    hdr_body[RXE_ACK+:SEQ_W] = ack_reg;
    hdr_body[RXE_WND+:16] = wnd_reg;
    hdr_body[RXE_FLAGS+:8] = tflags_reg;
    hdr_body[RXE_MSS_V] = walk_mss_valid;
    hdr_body[RXE_MSS+:16] = walk_mss;
    hdr_body[RXE_WS_V] = walk_ws_valid;
    hdr_body[RXE_WS+:4] = walk_ws;
    hdr_body[RXE_SACKP] = walk_sackp;
    hdr_body[RXE_TS_V] = walk_ts_valid;
    hdr_body[RXE_TSVAL+:TS_W] = walk_tsval;
    hdr_body[RXE_TSECR+:TS_W] = walk_tsecr;
    hdr_body[RXE_SACK_N+:3] = walk_sack_count;
    hdr_body[RXE_SACK+:256] = walk_sack;
  end

  // Header copies for the fixed verdict
  // The next frame's header can be parsed before this frame's verdict, so the walked
  // header is copied once complete. Two copies, picked by the low tag bit, are enough
  // because a header completes no sooner than one frame after the verdict of the frame
  // two before it.
  reg [1:0] hs_valid_reg;
  reg [1:0] hs_valid_next;
  reg [2*FTAG_W-1:0] hs_tag_reg;
  reg [2*FTAG_W-1:0] hs_tag_next;
  reg [1:0] hs_bad_reg;
  reg [1:0] hs_bad_next;
  reg [2*RXE_W-1:0] hs_body_reg;
  reg [2*RXE_W-1:0] hs_body_next;

  wire hdr_complete = tcp_seen_reg && walk_done;

  always @* begin
    hs_valid_next = hs_valid_reg;
    hs_tag_next = hs_tag_reg;
    hs_bad_next = hs_bad_reg;
    hs_body_next = hs_body_reg;
    if (r1_first && (hs_tag_reg[r1_tag_reg[0]*FTAG_W+:FTAG_W] == r1_tag_reg)) begin
      hs_valid_next[r1_tag_reg[0]] = 1'b0;
    end
    if (hdr_complete) begin
      hs_valid_next[tcp_tag_reg[0]] = 1'b1;
      hs_tag_next[tcp_tag_reg[0]*FTAG_W+:FTAG_W] = tcp_tag_reg;
      hs_bad_next[tcp_tag_reg[0]] = walk_bad;
      hs_body_next[tcp_tag_reg[0]*RXE_W+:RXE_W] = hdr_body;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hs_valid_reg <= 2'b00;
    end else begin
      hs_valid_reg <= hs_valid_next;
    end
    hs_tag_reg  <= hs_tag_next;
    hs_bad_reg  <= hs_bad_next;
    hs_body_reg <= hs_body_next;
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

  otoe_rx_cut #(
      .FTAG_W   (FTAG_W),
      .RAW_DELAY(RAW_DELAY)
  ) u_cut (
      .clk           (clk),
      .rst           (rst),
      .beat_valid    (r1_valid_reg),
      .beat_data     (r1_data_reg),
      .beat_keep     (r1_keep_reg),
      .beat_last     (r1_last_reg),
      .beat_index    (r1_beat_reg),
      .beat_tag      (r1_tag_reg),
      .cut_valid     (cut_valid),
      .cut_poff      (cut_poff),
      .cut_plen      (cut_plen),
      .pb_frame_start(pb_frame_start),
      .pbw_valid     (pbw_valid),
      .pbw_data      (pbw_data),
      .pbw_keep      (pbw_keep)
  );

  // ---------------------------------------------------------------------------
  // Frame verdict, eight cycles after the last beat
  reg [EVAL_DELAY-1:0] et_valid_reg;
  reg [EVAL_DELAY*FTAG_W-1:0] et_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      et_valid_reg <= {EVAL_DELAY{1'b0}};
    end else begin
      et_valid_reg <= {et_valid_reg[EVAL_DELAY-2:0], r1_valid_reg && r1_last_reg};
    end
    et_tag_reg <= {et_tag_reg[(EVAL_DELAY-1)*FTAG_W-1:0], r1_tag_reg};
  end

  wire eval = et_valid_reg[EVAL_DELAY-1];
  wire [FTAG_W-1:0] eval_tag = et_tag_reg[(EVAL_DELAY-1)*FTAG_W+:FTAG_W];
  wire [EA_W-1:0] ev_ea = ea_reg[eval_tag*EA_W+:EA_W];
  wire [FA_W-1:0] ev_fa = fa_reg[eval_tag*FA_W+:FA_W];
  wire [IA_W-1:0] ev_ia = ia_reg[eval_tag*IA_W+:IA_W];
  wire [DA_W-1:0] ev_da = da_reg[eval_tag*DA_W+:DA_W];
  wire [15:0] ev_flen = ev_fa[FA_LEN+:16];
  wire [15:0] ev_totlen = ev_ia[IA_TOTLEN+:16];
  wire [16:0] ev_ip_end = {1'b0, ev_totlen} + (ev_ea[EA_TAGGED] ? 17'd18 : 17'd14);
  wire ev_cand = da_valid_reg[eval_tag] && ev_da[DA_CAND];
  wire ev_tcp_here = hs_valid_reg[eval_tag[0]] &&
      (hs_tag_reg[eval_tag[0]*FTAG_W+:FTAG_W] == eval_tag);
  /* verilator lint_off UNUSEDSIGNAL */
  // Kept under its old name for the checker bind
  wire opt_done = ev_tcp_here;
  /* verilator lint_on UNUSEDSIGNAL */
  wire opt_bad = hs_bad_reg[eval_tag[0]];

  // Early verdict of the newest TCP header
  // A segment without payload does not wait for rx deliver, so it is decided as soon as
  // its checksums, options and match are in. Anything that does not pass here, or finds
  // the queue full, is left to the fixed verdict above, which then sees the same frame.
  reg [FTAGS-1:0] late_wait_reg;
  reg [FTAGS-1:0] late_wait_next;
  reg [FTAGS-1:0] early_done_reg;
  reg [FTAGS-1:0] early_done_next;
  reg [FTAGS-1:0] match_pend_reg;
  reg [FTAGS-1:0] match_pend_next;
  reg [FTAG_W-1:0] pfd_tag_reg;

  wire [FTAG_W-1:0] early_tag = tcp_tag_reg;
  wire [FTAG_W-1:0] early_prev = tcp_tag_reg - 1'b1;
  wire [EA_W-1:0] early_ea = ea_reg[early_tag*EA_W+:EA_W];
  wire [FA_W-1:0] early_fa = fa_reg[early_tag*FA_W+:FA_W];
  wire [IA_W-1:0] early_ia = ia_reg[early_tag*IA_W+:IA_W];
  wire [DA_W-1:0] early_da = da_reg[early_tag*DA_W+:DA_W];
  // The frame's last beat can be in r1 in this very cycle
  wire last_now = r1_valid_reg && r1_last_reg && (r1_tag_reg == early_tag);
  wire [15:0] early_flen = last_now ? in_flen_reg : early_fa[FA_LEN+:16];
  wire early_fcs_bad = last_now ? r1_user_reg : early_fa[FA_FCS_BAD];
  // The IPv4 header summary can also be taken in the cycle it is made
  wire ia_now = ipfin_reg && (ipfin_tag_reg == early_tag);
  wire early_ip_ok = ia_now ? ((ver_reg == 4'd4) && ihl_ok && ipsum_ok) :
      (ia_valid_reg[early_tag] && early_ia[IA_VER_OK] && early_ia[IA_IHL_OK] &&
       early_ia[IA_CSUM_OK]);
  wire [15:0] early_totlen = ia_now ? totlen_reg : early_ia[IA_TOTLEN+:16];
  wire [16:0] early_ip_end = {1'b0, early_totlen} +
                             (early_ea[EA_TAGGED] ? 17'd18 : 17'd14);

  wire [EVQ_AW:0] evq_count;
  reg ev_pend_reg;
  reg ev_pend_next;

  // The TCP checksum and a header without options are taken in the cycle they are known
  wire tcs_now = tcs_end_reg && (tcs_tag_reg == early_tag);
  wire early_tcs_ok = tcs_now ? tcs_sum_ok : (tcs_valid_reg[early_tag] && tcs_ok_reg[early_tag]);
  wire seg_now = hdr_word1 && (l4_tag_reg == early_tag) && cand_now && !len_bad_now &&
      (d4[7:4] == 4'd5) && (tcp_len_reg == 17'd20);

  wire early_frame_ok = (late_wait_reg[early_tag] || last_now) &&
      (tcs_now || tcs_valid_reg[early_tag]) && early_tcs_ok && !early_fcs_bad &&
      (early_flen >= MIN_FRAME) && ea_valid_reg[early_tag] &&
      early_ip_ok && (early_ip_end <= {1'b0, early_flen});
  wire seg_done = tcp_seen_reg && walk_done && !walk_bad && da_valid_reg[early_tag] &&
      early_da[DA_CAND] && !early_da[DA_LEN_BAD] && (early_da[DA_PLEN+:16] == 16'd0);

  // Usual option layouts
  // Pure and duplicate ACKs mostly carry NOP, NOP, timestamp and then NOP, NOP and one to
  // three SACK blocks, and end in the last beat. For these we read the options at their
  // fixed places from the kept words, the word in l4 and the one being cut, and decide
  // without waiting for the option walk. n is the number of SACK blocks, fin the last
  // header word.
  reg [2:0] usual_n;
  reg [3:0] usual_fin;
  reg usual_doff;

  always @* begin
    usual_doff = 1'b1;
    usual_n = 3'd0;
    usual_fin = 4'd3;
    case (doff_reg)
      4'd8: begin
        usual_n = 3'd0;
        usual_fin = 4'd3;
      end
      4'd11: begin
        usual_n = 3'd1;
        usual_fin = 4'd5;
      end
      4'd13: begin
        usual_n = 3'd2;
        usual_fin = 4'd6;
      end
      4'd15: begin
        usual_n = 3'd3;
        usual_fin = 4'd7;
      end
      default: usual_doff = 1'b0;
    endcase
  end

  // Header words 2 to 7 as they stand in this cycle
  wire [7:0] cut_idx = r1_beat_reg - tcp_beat1_reg;
  wire cut_upper = r1_last_reg && tcp_extra;
  wire [63:0] r1_upper = tcp_lane6 ? {48'd0, r1_data_reg[63:48]} : {16'd0, r1_data_reg[63:16]};
  wire [7:0] fin_idx = cut_upper ? cut_idx + 8'd1 : cut_idx;
  reg [383:0] hdr_words;
  integer w;

  always @* begin
    for (w = 2; w < 8; w = w + 1) begin
      if (cut_upper && (cut_idx + 8'd1 == w[7:0])) begin
        hdr_words[64*(w-2)+:64] = r1_upper;
      end else if (cut_idx == w[7:0]) begin
        hdr_words[64*(w-2)+:64] = l4_data_next;
      end else if (cut_idx == w[7:0] + 8'd1) begin
        hdr_words[64*(w-2)+:64] = l4_data_reg;
      end else begin
        hdr_words[64*(w-2)+:64] = walk_words[64*(w-2)+:64];
      end
    end
  end

  function automatic [31:0] word_be;
    input [383:0] words;
    input integer at;
    begin
      word_be = {words[8*at+:8], words[8*(at+1)+:8], words[8*(at+2)+:8], words[8*(at+3)+:8]};
    end
  endfunction

  // Byte k of TCP header is at hdr_words[8*(k-16)]
  wire [7:0] usual_sack_len = {2'b00, usual_n, 3'b010};
  wire usual_ts = (hdr_words[32+:32] == 32'h0A080101);
  wire usual_sack = (usual_n == 3'd0) ||
      (hdr_words[128+:32] == {usual_sack_len, 8'h05, 8'h01, 8'h01});
  wire usual_now = last_now && (r1_beat_reg >= tcp_beat1_reg) && tcp_ihl_ok && !flush4_reg &&
      usual_doff && (fin_idx == {4'd0, usual_fin}) && usual_ts && usual_sack;
  wire seg_usual = usual_now && tcp_seen_reg && da_valid_reg[early_tag] &&
      early_da[DA_CAND] && !early_da[DA_LEN_BAD] && (early_da[DA_PLEN+:16] == 16'd0);

  reg [255:0] usual_blocks;
  integer blk;

  always @* begin
    usual_blocks = 256'd0;
    for (blk = 0; blk < 3; blk = blk + 1) begin
      if (blk < usual_n) begin
        usual_blocks[64*blk+:32] = word_be(hdr_words, 20 + 8 * blk);
        usual_blocks[64*blk+32+:32] = word_be(hdr_words, 24 + 8 * blk);
      end
    end
  end

  wire early_seg_ok = seg_now || seg_usual || seg_done;

  // Order: the frame before must not still be able to queue an event of its own, and
  // this one must not be at its fixed verdict already. Older frames than the one before
  // are past their fixed verdict by now.
  wire early_in_order = !early_done_reg[early_tag] && !match_pend_reg[early_prev] &&
      !(eval && (eval_tag == early_tag));
  wire early_room = ({1'b0, evq_count} + {{EVQ_AW{1'b0}}, ev_pend_reg}) < EVQ_DEPTH;
  wire early_fire = early_frame_ok && early_seg_ok && early_in_order && early_room;
  wire [SID_W-1:0] early_sid = seg_now ? cam_sid : early_da[DA_SID+:SID_W];

  reg [1:0] kind;
  reg [CNT_RXP_W-1:0] cnt_eval;
  reg [RXE_W-1:0] ev_body;
  reg [RXE_W-1:0] early_body;
  reg pfd_valid_reg;
  reg [1:0] pfd_kind_reg;
  reg [SID_W-1:0] pfd_session_reg;
  reg [LEN_W-1:0] pfd_len_reg;
  reg [CNT_RXP_W-1:0] pfd_cnt_reg;
  reg [RXE_W-1:0] ev_body_reg;

  wire evq_room = ({1'b0, evq_count} + {{EVQ_AW{1'b0}}, ev_pend_reg}) < EVQ_DEPTH;

  always @* begin
    kind = PFD_DROP;
    cnt_eval = {CNT_RXP_W{1'b0}};
    cnt_eval[CNT_RXP_FRAMES] = 1'b1;
    if (early_done_reg[eval_tag]) begin
      kind = PFD_TCP;
    end else if (ev_fa[FA_FCS_BAD]) begin
      cnt_eval[CNT_RXP_BAD_FCS] = 1'b1;
    end else if ((ev_flen < MIN_FRAME) || !ea_valid_reg[eval_tag]) begin
      cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
    end else if (!ev_ea[EA_VLAN_OK] || !(ev_ea[EA_MAC] || ev_ea[EA_GROUP])) begin
      kind = PFD_DROP;
    end else if (ev_ea[EA_IPV4]) begin
      if (!ia_valid_reg[eval_tag] || !ev_ia[IA_VER_OK] || !ev_ia[IA_IHL_OK] ||
          (ev_ip_end > {1'b0, ev_flen})) begin
        cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
      end else if (!ev_ia[IA_CSUM_OK]) begin
        cnt_eval[CNT_RXP_BAD_IPCSUM] = 1'b1;
      end else if (ev_cand) begin
        if (ev_da[DA_LEN_BAD] || !ev_tcp_here) begin
          cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
        end else if (!tcs_ok_reg[eval_tag]) begin
          cnt_eval[CNT_RXP_BAD_TCPCSUM] = 1'b1;
        end else if (opt_bad) begin
          cnt_eval[CNT_RXP_MALFORMED] = 1'b1;
        end else if (!evq_room) begin
          cnt_eval[CNT_RXP_PAY_FULL] = 1'b1;
        end else begin
          kind = PFD_TCP;
        end
      end else begin
        kind = PFD_RAW;
      end
    end else begin
      kind = PFD_RAW;
    end

    ev_body = hs_body_reg[eval_tag[0]*RXE_W+:RXE_W];
    ev_body[RXE_PLEN+:LEN_W] = ev_da[DA_PLEN+:16];
    ev_body[RXE_TAG+:RX_TAG_W] = eval_tag;
    ev_pend_next = eval && (kind == PFD_TCP) && !early_done_reg[eval_tag];

    early_body = hdr_body;
    early_body[RXE_PAY_OK] = 1'b1;
    early_body[RXE_TAG+:RX_TAG_W] = early_tag;
    if (seg_usual) begin
      early_body[RXE_MSS_V] = 1'b0;
      early_body[RXE_WS_V] = 1'b0;
      early_body[RXE_SACKP] = 1'b0;
      early_body[RXE_TS_V] = 1'b1;
      early_body[RXE_TSVAL+:TS_W] = word_be(hdr_words, 8);
      early_body[RXE_TSECR+:TS_W] = word_be(hdr_words, 12);
      early_body[RXE_SACK_N+:3] = usual_n;
      early_body[RXE_SACK+:256] = usual_blocks;
    end
    if (seg_now) begin
      early_body[RXE_ACK+:SEQ_W] = {d0, d1, d2, d3};
      early_body[RXE_WND+:16] = {d6, d7};
      early_body[RXE_FLAGS+:8] = d5;
      early_body[RXE_MSS_V] = 1'b0;
      early_body[RXE_WS_V] = 1'b0;
      early_body[RXE_SACKP] = 1'b0;
      early_body[RXE_TS_V] = 1'b0;
      early_body[RXE_SACK_N+:3] = 3'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pfd_valid_reg <= 1'b0;
      ev_pend_reg   <= 1'b0;
      pfd_cnt_reg   <= {CNT_RXP_W{1'b0}};
    end else begin
      pfd_valid_reg <= eval;
      ev_pend_reg   <= ev_pend_next;
      pfd_cnt_reg   <= eval ? cnt_eval : {CNT_RXP_W{1'b0}};
    end
    pfd_kind_reg <= kind;
    pfd_session_reg <= ev_da[DA_SID+:SID_W];
    pfd_len_reg <= (kind == PFD_TCP) ? ev_da[DA_PLEN+:16] : ev_flen;
    pfd_tag_reg <= eval_tag;
    ev_body_reg <= ev_body;
  end

  assign pfd_valid = pfd_valid_reg;
  assign pfd_kind = pfd_kind_reg;
  assign pfd_session = pfd_session_reg;
  assign pfd_len = pfd_len_reg;

  // Frame state per tag
  // late_wait: last beat seen, descriptor not yet out. match_pend: four-tuple matched,
  // event neither queued nor refused.
  always @* begin
    late_wait_next = late_wait_reg;
    early_done_next = early_done_reg;
    match_pend_next = match_pend_reg;
    if (r1_first) begin
      early_done_next[r1_tag_reg] = 1'b0;
      match_pend_next[r1_tag_reg] = 1'b0;
    end
    if (r1_valid_reg && r1_last_reg) begin
      late_wait_next[r1_tag_reg] = 1'b1;
    end
    if (l4_valid_reg && (l4_idx_reg == 8'd1)) begin
      match_pend_next[l4_tag_reg] = da_next[l4_tag_reg*DA_W+DA_CAND] &&
                                    !da_next[l4_tag_reg*DA_W+DA_LEN_BAD];
    end
    if (early_fire) begin
      early_done_next[early_tag] = 1'b1;
      match_pend_next[early_tag] = 1'b0;
    end
    if (pfd_valid_reg) begin
      late_wait_next[pfd_tag_reg]  = 1'b0;
      match_pend_next[pfd_tag_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      late_wait_reg  <= {FTAGS{1'b0}};
      early_done_reg <= {FTAGS{1'b0}};
      match_pend_reg <= {FTAGS{1'b0}};
    end else begin
      late_wait_reg  <= late_wait_next;
      early_done_reg <= early_done_next;
      match_pend_reg <= match_pend_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive events and counters
  reg [CNT_RXP_W-1:0] cnt_reg;
  reg [CNT_RXP_W-1:0] cnt_next;
  reg [RXE_W-1:0] push_body;

  wire ev_push = pfd_valid_reg && ev_pend_reg;
  wire ev_pay_ok = pfd_stored || (pfd_len_reg == {LEN_W{1'b0}});

  always @* begin
    push_body = ev_body_reg;
    push_body[RXE_PAY_OK] = ev_pay_ok;

    cnt_next = pfd_cnt_reg;
    if (pfd_valid_reg && (pfd_kind_reg == PFD_RAW)) begin
      cnt_next[CNT_RXP_TO_HOST] = pfd_stored;
    end
    if (pfd_valid_reg && (pfd_kind_reg == PFD_TCP)) begin
      cnt_next[CNT_RXP_SEGMENTS] = 1'b1;
      cnt_next[CNT_RXP_PAY_FULL] = !ev_pay_ok;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cnt_reg <= {CNT_RXP_W{1'b0}};
    end else begin
      cnt_reg <= cnt_next;
    end
  end

  // The order rule above keeps the two pushes in separate cycles
  otoe_rx_evq #(
      .SESSIONS(SESSIONS)
  ) u_evq (
      .clk         (clk),
      .rst         (rst),
      .push        (ev_push || early_fire),
      .push_session(early_fire ? early_sid : pfd_session_reg),
      .push_data   (early_fire ? early_body : push_body),
      .count       (evq_count),
      .rxe_valid   (rxe_valid),
      .rxe_ready   (rxe_ready),
      .rxe_session (rxe_session),
      .rxe_data    (rxe_data)
  );

  assign cnt_rxp = cnt_reg;

  // Segment refused for want of an event queue entry
  reg evq_drop_reg;

  always @(posedge clk) begin
    if (rst) begin
      evq_drop_reg <= 1'b0;
    end else begin
      evq_drop_reg <= pfd_valid_reg && (pfd_kind_reg != PFD_TCP) && pfd_cnt_reg[CNT_RXP_PAY_FULL];
    end
  end

  assign evq_drop = evq_drop_reg;

  // Lookup hint for the retransmission buffer
  // A segment without payload names in its ACK number the segment that a duplicate or partial
  // ACK would have resent, so the buffer's index reads can start while its event is still ahead
  // of the pipeline.
  reg rxh_valid_reg;
  reg rxh_valid_next;
  reg [SID_W-1:0] rxh_session_reg;
  reg [SID_W-1:0] rxh_session_next;
  reg [SEQ_W-1:0] rxh_seq_reg;
  reg [SEQ_W-1:0] rxh_seq_next;

  always @* begin
    rxh_valid_next   = early_fire;
    rxh_session_next = early_sid;
    rxh_seq_next     = early_body[RXE_ACK+:SEQ_W];
  end

  always @(posedge clk) begin
    if (rst) begin
      rxh_valid_reg <= 1'b0;
    end else begin
      rxh_valid_reg <= rxh_valid_next;
    end
    rxh_session_reg <= rxh_session_next;
    rxh_seq_reg     <= rxh_seq_next;
  end

  assign rxh_valid   = rxh_valid_reg;
  assign rxh_session = rxh_session_reg;
  assign rxh_seq     = rxh_seq_reg;

  // ---------------------------------------------------------------------------
  // Session hold towards the pipeline
  // We name the oldest matched frame up to its acceptance, which is the next event the
  // pipeline will be offered: the queue head if there is one, since queued events are
  // always older than frames still waiting for a verdict. Otherwise the oldest matched
  // frame, searched from the tag after the one being received.
  // We name a frame only from its last beat, which still comes two cycles before its
  // earliest event. Named from the match, a full-size frame would keep its session's
  // timer events out for longer than a short delayed-ACK timer.
  wire open_now = (beat_reg != 8'd0) && !(in_fire && s_axis_rx_tlast);
  wire [FTAGS-1:0] open_mask = open_now ? ({{(FTAGS - 1) {1'b0}}, 1'b1} << tag_reg) :
      {FTAGS{1'b0}};
  wire [FTAGS-1:0] named_pend = match_pend_reg & ~open_mask;
  reg [FTAG_W-1:0] hold_tag;
  reg [FTAG_W-1:0] hold_probe;
  integer k;

  always @* begin
    hold_tag = tag_reg;
    for (k = FTAGS; k >= 1; k = k - 1) begin
      hold_probe = tag_reg + k[FTAG_W-1:0];
      if (named_pend[hold_probe]) begin
        hold_tag = hold_probe;
      end
    end
  end

  // A frame matched in this cycle is the newest, named only when nothing else is held.
  // It can be decided in the same cycle, so waiting for its pending bit would raise the
  // hold together with the event.
  wire evq_busy = (evq_count != {(EVQ_AW + 1) {1'b0}});
  wire match_now = hdr_word1 && cand_now && !len_bad_now &&
      !(open_now && (l4_tag_reg == tag_reg));

  assign rxd_valid = evq_busy || (|named_pend) || match_now;
  assign rxd_session = evq_busy ? rxe_session :
                       (|named_pend) ? da_reg[hold_tag*DA_W+DA_SID+:SID_W] : cam_sid;

endmodule
