// ACK preview for the transmit scheduler's builder hold
// We look the four-tuple up in the CAM with the beat that completes the ports, so that
// the session row is read in that cycle, and hand out the ACK number, data offset and
// payload test straight from the beat that completes the ACK number. The scheduler
// compares them with the row in that cycle, which for a pure ACK of 60 bytes or more is
// no later than the cycle of its last beat.
module otoe_rx_preview #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    cfg_port_ip,
    r1_valid_reg,
    r1_data_reg,
    r1_beat_reg,
    r1_last_reg,
    r1_tag_reg,
    r1_first,
    hold_data,
    vlan_tagged,
    tcp_lane6,
    tcp_beat,
    tcp_ihl_ok,
    raw_ihl,
    raw_totlen,
    ea_reg,
    ver_reg,
    frag_reg,
    proto_reg,
    look_hit,
    look_sid,
    cam_sid,
    cam_lookup,
    cam_remote_port,
    cam_local_port,
    rxa_look,
    rxa_look_session,
    rxa_valid,
    rxa_ack,
    rxa_doff,
    rxa_pure,
    rxa_ended,
    rxa_end
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  `include "otoe_rx_parse.vh"

  input wire clk;
  input wire rst;
  input wire [31:0] cfg_port_ip;
  input wire r1_valid_reg;
  // Only the lanes of the ports, addresses, ACK number and data offset are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] r1_data_reg;
  input wire [7:0] r1_beat_reg;
  input wire r1_last_reg;
  input wire [FTAG_W-1:0] r1_tag_reg;
  input wire r1_first;
  input wire [63:16] hold_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire vlan_tagged;
  input wire tcp_lane6;
  input wire [7:0] tcp_beat;
  input wire tcp_ihl_ok;
  input wire [3:0] raw_ihl;
  input wire [15:0] raw_totlen;
  // Only the Ethernet attributes are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FTAGS*EA_W-1:0] ea_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] ver_reg;
  input wire frag_reg;
  input wire [7:0] proto_reg;
  input wire look_hit;
  input wire [SID_W-1:0] look_sid;
  input wire [SID_W-1:0] cam_sid;
  output wire cam_lookup;
  output wire [15:0] cam_remote_port;
  output wire [15:0] cam_local_port;
  output wire rxa_look;
  output wire [SID_W-1:0] rxa_look_session;
  output wire rxa_valid;
  output wire [SEQ_W-1:0] rxa_ack;
  output wire [3:0] rxa_doff;
  output wire rxa_pure;
  output wire rxa_ended;
  output wire rxa_end;

  // Beats of the ports and of the ACK number
  // The TCP header starts in lane 2 or lane 6. From lane 6 the ports and the ACK number
  // each straddle two beats, so both complete a beat later than from lane 2.
  wire [7:0] port_beat = tcp_beat + {7'd0, tcp_lane6};
  wire [7:0] ack_beat = port_beat + 8'd1;
  wire port_now = r1_valid_reg && tcp_ihl_ok && (r1_beat_reg == port_beat);
  wire ack_now = r1_valid_reg && tcp_ihl_ok && (r1_beat_reg == ack_beat);

  assign cam_lookup = port_now;
  assign cam_remote_port = tcp_lane6 ? {hold_data[55:48], hold_data[63:56]} :
                                       {r1_data_reg[23:16], r1_data_reg[31:24]};
  assign cam_local_port = tcp_lane6 ? {r1_data_reg[7:0], r1_data_reg[15:8]} :
                                      {r1_data_reg[39:32], r1_data_reg[47:40]};

  // Destination address, complete in beat 4 with or without a VLAN tag
  reg dst_ok_reg;
  wire [31:0] dst_ip = vlan_tagged ? {r1_data_reg[23:16], r1_data_reg[31:24], r1_data_reg[39:32],
                                 r1_data_reg[47:40]} :
                                {hold_data[55:48], hold_data[63:56], r1_data_reg[7:0],
                                 r1_data_reg[15:8]};

  always @(posedge clk) begin
    if (r1_valid_reg && (r1_beat_reg == 8'd4)) begin
      dst_ok_reg <= (dst_ip == cfg_port_ip);
    end
  end

  // TCP length, ready long before the ACK beat
  reg [16:0] tcp_len_reg;

  always @(posedge clk) begin
    tcp_len_reg <= {1'b0, raw_totlen} - {11'd0, raw_ihl, 2'b00};
  end

  // Session row read
  // The row is read in the lookup cycle and again in every cycle until the ACK beat, so
  // that gaps between the beats leave the compare with a row read in the cycle before.
  reg look_wait_reg;
  reg look_wait_next;
  reg open_reg;
  reg open_next;

  always @* begin
    look_wait_next = look_wait_reg;
    if (r1_first || ack_now) begin
      look_wait_next = 1'b0;
    end
    if (port_now) begin
      look_wait_next = look_hit;
    end

    open_next = open_reg;
    if (r1_valid_reg && r1_last_reg) begin
      open_next = 1'b0;
    end else if (rxa_valid) begin
      open_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      look_wait_reg <= 1'b0;
      open_reg <= 1'b0;
    end else begin
      look_wait_reg <= look_wait_next;
      open_reg <= open_next;
    end
  end

  // Preview in the ACK beat
  wire [EA_W-1:0] ea = ea_reg[r1_tag_reg*EA_W+:EA_W];
  wire frame_ok = ea[EA_IPV4] && ea[EA_MAC] && !ea[EA_GROUP] && ea[EA_VLAN_OK] &&
      (ver_reg == 4'd4) && !frag_reg && (proto_reg == IP_PROTO_TCP) && dst_ok_reg;

  assign rxa_look = (port_now && look_hit) || look_wait_reg;
  assign rxa_look_session = port_now ? look_sid : cam_sid;
  assign rxa_doff = tcp_lane6 ? r1_data_reg[23:20] : r1_data_reg[55:52];
  assign rxa_valid = ack_now && look_wait_reg && frame_ok && (rxa_doff >= 4'd5) &&
      !tcp_len_reg[16];
  assign rxa_ack = tcp_lane6 ? {hold_data[55:48], hold_data[63:56], r1_data_reg[7:0],
                                r1_data_reg[15:8]} :
                               {r1_data_reg[23:16], r1_data_reg[31:24], r1_data_reg[39:32],
                                r1_data_reg[47:40]};
  assign rxa_pure = tcp_len_reg == {11'd0, rxa_doff, 2'b00};

  // Last beat of the previewed frame, which can be the ACK beat itself
  assign rxa_ended = r1_last_reg;
  assign rxa_end = r1_valid_reg && r1_last_reg && (rxa_valid || open_reg);

endmodule
