// Fast-path beats: header, template payload and late-field patches
//
// The header comes from our own copies of the session shadows, read when the
// output stage takes the frame. Each next beat is prepared one cycle ahead.
// The payload offset is fixed for a frame, so a beat's payload is two adjacent
// 8-byte template chunks turned by one byte rotation, and the lanes that late
// fields and the compensation field cover get their bytes as the beat loads.
module otoe_fp_beat #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    cfg_port_mac,
    cfg_port_ip,
    cfg_vlan_en,
    cfg_vlan_id,
    cfg_vlan_pcp,
    scfg_valid,
    scfg_session,
    scfg_data,
    hs_wr_valid,
    hs_wr_session,
    hs_wr_data,
    rd_en,
    rd_session,
    start,
    hdr_live,
    load,
    beat,
    seq_pend,
    act_len,
    act_seq,
    act_ack,
    act_tsval,
    act_pay_sum,
    wire_seq,
    act_late_desc,
    act_comp_en,
    act_comp_off,
    act_comp_sum,
    act_delta,
    act_late_data,
    act_late_got,
    late_bypass,
    late_old,
    late_new,
    pay_off,
    start_ack,
    tpl_chunk,
    tpl_data,
    beat_data,
    beat_keep,
    beat_last
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam ST_MAC_W = 48;
  localparam STATIC_W = 48 + 32 + 16 + 16;

  localparam CODE_NONE = 3'd0;
  localparam CODE_COMP_FIRST = 3'd5;
  localparam CODE_COMP_SECOND = 3'd6;

  input wire clk;
  input wire rst;

  // Port configuration and session shadows
  input wire [47:0] cfg_port_mac;
  input wire [31:0] cfg_port_ip;
  input wire cfg_vlan_en;
  input wire [11:0] cfg_vlan_id;
  input wire [2:0] cfg_vlan_pcp;
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  input wire [SCFG_W-1:0] scfg_data;
  input wire hs_wr_valid;
  input wire [SID_W-1:0] hs_wr_session;
  input wire [HS_W-1:0] hs_wr_data;
  input wire rd_en;
  input wire [SID_W-1:0] rd_session;

  // Frame being loaded
  input wire start;
  input wire hdr_live;
  input wire load;
  input wire [4:0] beat;
  input wire seq_pend;
  input wire [7:0] act_len;
  input wire [SEQ_W-1:0] act_seq;
  input wire [SEQ_W-1:0] act_ack;
  input wire [TS_W-1:0] act_tsval;
  input wire [15:0] act_pay_sum;
  input wire [SEQ_W-1:0] wire_seq;

  // Late fields and compensation of the frame being loaded
  input wire [47:0] act_late_desc;
  input wire act_comp_en;
  input wire [6:0] act_comp_off;
  input wire [15:0] act_comp_sum;
  input wire [15:0] act_delta;
  input wire [255:0] act_late_data;
  input wire [3:0] act_late_got;
  input wire late_bypass;
  input wire [15:0] late_old;
  input wire [15:0] late_new;

  // Values the slots keep
  output wire [6:0] pay_off;
  output wire [SEQ_W-1:0] start_ack;

  // Template copy
  output reg [5:0] tpl_chunk;
  input wire [63:0] tpl_data;

  // Beat
  output reg [63:0] beat_data;
  output reg [7:0] beat_keep;
  output reg beat_last;

  `include "otoe_csum.vh"

  // Header of the frame being loaded
  reg [47:0] nh_mac_reg;
  reg [31:0] remote_ip_reg;
  reg [15:0] local_port_reg;
  reg [15:0] remote_port_reg;
  reg [15:0] win_reg;
  reg [31:0] tsecr_reg;
  reg ts_ok_reg;
  reg [47:0] port_mac_reg;
  reg [31:0] port_ip_reg;
  reg vlan_en_reg;
  reg [15:0] vlan_tci_reg;
  reg [4:0] last_beat_reg;
  reg [18:0] ip_acc_reg;
  reg [15:0] ip_csum_reg;
  reg [15:0] ip_csum_next;
  reg [21:0] tcp_part_reg;
  reg [21:0] tcp_part_next;
  reg [21:0] tcp_acc_reg;
  reg [21:0] tcp_acc_next;
  reg [15:0] tcp_fold_reg;
  reg [15:0] tcp_csum_reg;
  reg [15:0] tcp_csum_next;
  reg [2:0] csum_pipe_reg;

  // Prepared next beat
  reg [63:0] prep_data_reg;
  reg [63:0] prep_data_next;
  reg [7:0] prep_keep_reg;
  reg [7:0] prep_keep_next;
  reg prep_last_reg;
  reg prep_last_next;
  reg [23:0] prep_code_reg;
  reg [23:0] prep_code_next;
  reg [23:0] prep_pos_reg;
  reg [23:0] prep_pos_next;
  reg [63:0] chunk_reg;
  reg [63:0] chunk_next;

  wire [STATIC_W-1:0] static_rdata;
  wire [HS_W-1:0] dyn_rdata;

  // rcv_nxt and TS.Recent follow the shadow writes until the first beat loads. The memory
  // misses a write in its read cycle, so that write is kept aside.
  reg [SID_W-1:0] rd_session_reg;
  reg byp_reg;
  reg [HS_W-1:0] byp_data_reg;
  reg [SEQ_W-1:0] ack_live_reg;
  reg [SEQ_W-1:0] ack_cur;
  reg [TS_W-1:0] tsecr_cur;
  wire [HS_W-1:0] dyn_row = byp_reg ? byp_data_reg : dyn_rdata;
  wire live_hit = hs_wr_valid && hs_wr_session == rd_session_reg;
  wire [47:0] nh_mac_cur;
  wire [31:0] remote_ip_cur;
  wire [15:0] local_port_cur;
  wire [15:0] remote_port_cur;
  wire ts_ok_cur;
  wire vlan_en_cur;
  wire [47:0] port_mac_cur;
  wire [15:0] vlan_tci_cur;
  wire [6:0] pay_off_cur;
  wire [15:0] ip_total;
  wire [15:0] tcp_total;
  wire [9:0] last_byte_cur;
  reg [575:0] hdr_be;
  reg [575:0] hdr_le;
  reg [63:0] hdr_beat;
  reg [4:0] prep_beat;
  reg [9:0] beat_start;
  reg [9:0] lane_j;
  reg [9:0] lane_m;
  reg [9:0] frame_byte;
  reg [3:0] pay_beat;
  reg [2:0] pay_rot;
  reg [63:0] prev_chunk;
  reg [127:0] chunk_pair;
  reg [63:0] pay_data;
  reg [15:0] comp_value;
  reg [17:0] comp_acc;
  reg [2:0] code;
  reg [2:0] pos;

  integer i;
  integer l;

  // Session shadows
  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(STATIC_W)
  ) u_static_ram (
      .clk(clk),
      .wen(scfg_valid),
      .waddr(scfg_session),
      .wdata({
        scfg_data[SCFG_NH_MAC+:ST_MAC_W],
        scfg_data[SCFG_REMOTE_IP+:32],
        scfg_data[SCFG_LOCAL_PORT+:16],
        scfg_data[SCFG_REMOTE_PORT+:16]
      }),
      .ren(rd_en),
      .raddr(rd_session),
      .rdata(static_rdata)
  );

  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(HS_W)
  ) u_dyn_ram (
      .clk  (clk),
      .wen  (hs_wr_valid),
      .waddr(hs_wr_session),
      .wdata(hs_wr_data),
      .ren  (rd_en),
      .raddr(rd_session),
      .rdata(dyn_rdata)
  );

  // Header fields, from the shadows in the cycle after the choice
  assign nh_mac_cur      = start ? static_rdata[STATIC_W-1-:48] : nh_mac_reg;
  assign remote_ip_cur   = start ? static_rdata[32+:32] : remote_ip_reg;
  assign local_port_cur  = start ? static_rdata[16+:16] : local_port_reg;
  assign remote_port_cur = start ? static_rdata[0+:16] : remote_port_reg;
  assign ts_ok_cur       = start ? dyn_row[HS_TS_OK] : ts_ok_reg;
  assign vlan_en_cur     = start ? cfg_vlan_en : vlan_en_reg;
  assign port_mac_cur    = start ? cfg_port_mac : port_mac_reg;
  assign vlan_tci_cur    = start ? {cfg_vlan_pcp, 1'b0, cfg_vlan_id} : vlan_tci_reg;
  assign pay_off_cur     = 7'd54 + (vlan_en_cur ? 7'd4 : 7'd0) + (ts_ok_cur ? 7'd12 : 7'd0);
  assign last_byte_cur   = {3'd0, pay_off_cur} + {2'd0, act_len} - 10'd1;
  assign ip_total        = {8'd0, act_len} + (ts_ok_cur ? 16'd52 : 16'd40);
  assign tcp_total       = {8'd0, act_len} + (ts_ok_cur ? 16'd32 : 16'd20);

  always @* begin
    if (vlan_en_cur) begin
      hdr_be = {
        nh_mac_cur,
        port_mac_cur,
        ETHERTYPE_VLAN,
        vlan_tci_cur,
        ETHERTYPE_IPV4,
        8'h45,
        8'h00,
        ip_total,
        16'h0000,
        16'h4000,
        8'd64,
        IP_PROTO_TCP,
        ip_csum_reg,
        port_ip_reg,
        remote_ip_cur,
        local_port_cur,
        remote_port_cur,
        act_seq,
        act_ack,
        ts_ok_cur ? 8'h80 : 8'h50,
        8'h18,
        win_reg,
        tcp_csum_reg,
        16'h0000,
        TCPOPT_NOP,
        TCPOPT_NOP,
        TCPOPT_TS,
        8'd10,
        act_tsval,
        tsecr_reg,
        16'h0000
      };
    end else begin
      hdr_be = {
        nh_mac_cur,
        port_mac_cur,
        ETHERTYPE_IPV4,
        8'h45,
        8'h00,
        ip_total,
        16'h0000,
        16'h4000,
        8'd64,
        IP_PROTO_TCP,
        ip_csum_reg,
        port_ip_reg,
        remote_ip_cur,
        local_port_cur,
        remote_port_cur,
        act_seq,
        act_ack,
        ts_ok_cur ? 8'h80 : 8'h50,
        8'h18,
        win_reg,
        tcp_csum_reg,
        16'h0000,
        TCPOPT_NOP,
        TCPOPT_NOP,
        TCPOPT_TS,
        8'd10,
        act_tsval,
        tsecr_reg,
        48'h0
      };
    end
    for (l = 0; l < 72; l = l + 1) begin
      hdr_le[l*8+:8] = hdr_be[575-l*8-:8];
    end
  end

  always @* begin
    ack_cur   = start ? dyn_row[HS_RCV_NXT+:SEQ_W] : ack_live_reg;
    tsecr_cur = start ? dyn_row[HS_TSECR+:TS_W] : tsecr_reg;
    if (live_hit) begin
      ack_cur   = hs_wr_data[HS_RCV_NXT+:SEQ_W];
      tsecr_cur = hs_wr_data[HS_TSECR+:TS_W];
    end
  end

  // Next beat: header, template chunks and the lanes that late fields patch
  always @* begin
    prep_beat      = start ? 5'd1 : beat + 5'd1;
    prep_data_next = prep_data_reg;
    prep_keep_next = prep_keep_reg;
    prep_last_next = prep_last_reg;
    prep_code_next = prep_code_reg;
    prep_pos_next  = prep_pos_reg;
    chunk_next     = chunk_reg;
    hdr_beat       = prep_beat > 5'd8 ? 64'd0 : hdr_le[{prep_beat[3:0], 6'd0}+:64];
    beat_start     = {2'd0, prep_beat, 3'd0} - {3'd0, pay_off_cur};
    pay_beat       = pay_off_cur[6:3];
    pay_rot        = pay_off_cur[2:0];
    tpl_chunk      = {1'b0, prep_beat} - {2'd0, pay_beat};
    prev_chunk     = start ? 64'd0 : chunk_reg;
    chunk_pair     = {tpl_data, prev_chunk};
    pay_data       = chunk_pair[{4'd8 - {1'b0, pay_rot}, 3'd0}+:64];
    lane_j         = 10'd0;
    lane_m         = 10'd0;
    frame_byte     = 10'd0;
    if (start || (load && beat != 5'd0)) begin
      chunk_next     = tpl_data;
      prep_last_next = prep_beat == (start ? last_byte_cur[7:3] : last_beat_reg);
      for (l = 0; l < 8; l = l + 1) begin
        frame_byte             = {2'd0, prep_beat, 3'd0} + l[9:0];
        lane_j                 = beat_start + l[9:0];
        prep_keep_next[l]      = frame_byte < {3'd0, pay_off_cur} + {2'd0, act_len};
        prep_code_next[l*3+:3] = CODE_NONE;
        prep_pos_next[l*3+:3]  = 3'd0;
        if (lane_j[9]) begin
          prep_data_next[l*8+:8] = hdr_beat[l*8+:8];
        end else begin
          prep_data_next[l*8+:8] = pay_data[l*8+:8];
          for (i = LATE_FIELDS - 1; i >= 0; i = i - 1) begin
            lane_m = lane_j - {3'd0, act_late_desc[i*TD_LATE_W+TD_LATE_OFF+:7]};
            if (act_late_desc[i*TD_LATE_W+TD_LATE_EN] && !lane_m[9] &&
                lane_m < {6'd0, act_late_desc[i*TD_LATE_W+TD_LATE_WIDTH+:4]}) begin
              prep_code_next[l*3+:3] = i[2:0] + 3'd1;
              prep_pos_next[l*3+:3]  = lane_m[2:0];
            end
          end
          if (act_comp_en) begin
            if (lane_j == {3'd0, act_comp_off}) begin
              prep_code_next[l*3+:3] = CODE_COMP_FIRST;
            end else if (lane_j == {3'd0, act_comp_off} + 10'd1) begin
              prep_code_next[l*3+:3] = CODE_COMP_SECOND;
            end
          end
        end
      end
    end
  end

  // Patches, as the beat loads
  always @* begin
    comp_acc = {2'd0, act_comp_sum} + {2'd0, act_delta};
    if (late_bypass) begin
      comp_acc = comp_acc + {2'd0, late_old} + {2'd0, ~late_new};
    end
    comp_value = csum_fold({4'd0, comp_acc});
    beat_data  = prep_data_reg;
    for (l = 0; l < 8; l = l + 1) begin
      code = prep_code_reg[l*3+:3];
      pos  = prep_pos_reg[l*3+:3];
      if (code == CODE_COMP_FIRST) begin
        beat_data[l*8+:8] = act_comp_off[0] ? comp_value[7:0] : comp_value[15:8];
      end else if (code == CODE_COMP_SECOND) begin
        beat_data[l*8+:8] = act_comp_off[0] ? comp_value[15:8] : comp_value[7:0];
      end else if (code != CODE_NONE && act_late_got[code[1:0]-2'd1]) begin
        beat_data[l*8+:8] = act_late_data[{code[1:0]-2'd1, pos, 3'd0}+:8];
      end
    end
    beat_keep = prep_keep_reg;
    beat_last = prep_last_reg;
    if (beat == 5'd0) begin
      beat_data = hdr_le[63:0];
      beat_keep = 8'hff;
      beat_last = 1'b0;
    end
  end

  // Checksums: the IPv4 one from the shadows, the TCP one with the sequence last
  always @* begin
    ip_csum_next = ~csum_fold({3'd0, ip_acc_reg});
    tcp_part_next = {6'd0, port_ip_reg[31:16]} + {6'd0, port_ip_reg[15:0]} +
                    {6'd0, remote_ip_reg[31:16]} + {6'd0, remote_ip_reg[15:0]} +
                    {14'd0, IP_PROTO_TCP} + {6'd0, tcp_total} +
                    {6'd0, local_port_reg} + {6'd0, remote_port_reg} +
                    {6'd0, act_ack[31:16]} + {6'd0, act_ack[15:0]} +
                    {6'd0, ts_ok_reg ? 16'h8018 : 16'h5018} + {6'd0, win_reg} +
                    {6'd0, act_pay_sum} +
                    (ts_ok_reg ? ({6'd0, 16'h0101} + {6'd0, 16'h080a} +
                                  {6'd0, act_tsval[31:16]} + {6'd0, act_tsval[15:0]} +
                                  {6'd0, tsecr_reg[31:16]} + {6'd0, tsecr_reg[15:0]}) : 22'd0);
    tcp_acc_next  = tcp_part_reg + {6'd0, wire_seq[31:16]} + {6'd0, wire_seq[15:0]};
    tcp_csum_next = ~tcp_fold_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      csum_pipe_reg <= 3'd0;
    end else begin
      csum_pipe_reg <= {csum_pipe_reg[1:0], seq_pend};
    end

    if (start) begin
      nh_mac_reg <= nh_mac_cur;
      remote_ip_reg <= remote_ip_cur;
      local_port_reg <= local_port_cur;
      remote_port_reg <= remote_port_cur;
      win_reg <= dyn_row[HS_WIN+:16];
      ts_ok_reg <= ts_ok_cur;
      port_mac_reg <= port_mac_cur;
      port_ip_reg <= cfg_port_ip;
      vlan_en_reg <= vlan_en_cur;
      vlan_tci_reg <= vlan_tci_cur;
      last_beat_reg <= last_byte_cur[7:3];
      ip_acc_reg      <= 19'h0c506 + {3'd0, ip_total} + {3'd0, cfg_port_ip[31:16]} +
                         {3'd0, cfg_port_ip[15:0]} + {3'd0, static_rdata[63:48]} +
                         {3'd0, static_rdata[47:32]};
    end
    if (rd_en) begin
      rd_session_reg <= rd_session;
    end
    byp_reg      <= rd_en && hs_wr_valid && hs_wr_session == rd_session;
    byp_data_reg <= hs_wr_data;
    if (hdr_live) begin
      ack_live_reg <= ack_cur;
      tsecr_reg    <= tsecr_cur;
    end
    ip_csum_reg   <= ip_csum_next;
    tcp_part_reg  <= tcp_part_next;
    tcp_acc_reg   <= tcp_acc_next;
    tcp_fold_reg  <= csum_fold(tcp_acc_reg);
    tcp_csum_reg  <= csum_pipe_reg[2] ? tcp_csum_next : tcp_csum_reg;
    prep_data_reg <= prep_data_next;
    prep_keep_reg <= prep_keep_next;
    prep_last_reg <= prep_last_next;
    prep_code_reg <= prep_code_next;
    prep_pos_reg  <= prep_pos_next;
    chunk_reg     <= chunk_next;
  end

  assign pay_off   = pay_off_cur;
  assign start_ack = ack_cur;

  wire unused_bits = &{1'b0, scfg_data[SCFG_W-1:SCFG_MSS], last_byte_cur[9:8], last_byte_cur[2:0],
                       dyn_row[HS_W-1:HS_TS_OK+1]};

endmodule
