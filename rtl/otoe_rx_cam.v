// Four-tuple CAM of rx parse, in flops
// Entries are written from the session configuration broadcast. The remote
// address is compared a cycle ahead of the ports, and the hit and session come
// out of the match register in the cycle after the lookup. The lookup's own
// hit and session also come out in its cycle, for a RAM read in that cycle.
module otoe_rx_cam #(
    parameter SESSIONS = 64
) (
    clk,
    rst,
    scfg_valid,
    scfg_session,
    scfg_data,
    src_ip,
    lookup,
    remote_port,
    local_port,
    cam_hit,
    cam_sid,
    look_hit,
    look_sid
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);

  input wire clk;
  input wire rst;
  input wire scfg_valid;
  input wire [SID_W-1:0] scfg_session;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the four-tuple and the valid bit of the session configuration are used here
  input wire [SCFG_W-1:0] scfg_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] src_ip;
  input wire lookup;
  input wire [15:0] remote_port;
  input wire [15:0] local_port;
  output reg cam_hit;
  output reg [SID_W-1:0] cam_sid;
  output reg look_hit;
  output reg [SID_W-1:0] look_sid;

  reg [SESSIONS-1:0] cam_valid_reg;
  reg [SESSIONS-1:0] cam_valid_next;
  reg [SESSIONS*16-1:0] cam_lport_reg;
  reg [SESSIONS*16-1:0] cam_lport_next;
  reg [SESSIONS*16-1:0] cam_rport_reg;
  reg [SESSIONS*16-1:0] cam_rport_next;
  reg [SESSIONS*32-1:0] cam_rip_reg;
  reg [SESSIONS*32-1:0] cam_rip_next;
  reg [SESSIONS-1:0] ip_match_reg;
  reg [SESSIONS-1:0] ip_match_next;
  reg [SESSIONS-1:0] match_reg;
  reg [SESSIONS-1:0] match_next;
  integer s;

  always @* begin
    cam_valid_next = cam_valid_reg;
    cam_lport_next = cam_lport_reg;
    cam_rport_next = cam_rport_reg;
    cam_rip_next   = cam_rip_reg;
    if (scfg_valid) begin
      cam_valid_next[scfg_session] = scfg_data[SCFG_VALID];
      cam_lport_next[scfg_session*16+:16] = scfg_data[SCFG_LOCAL_PORT+:16];
      cam_rport_next[scfg_session*16+:16] = scfg_data[SCFG_REMOTE_PORT+:16];
      cam_rip_next[scfg_session*32+:32] = scfg_data[SCFG_REMOTE_IP+:32];
    end
    match_next = match_reg;
    for (s = 0; s < SESSIONS; s = s + 1) begin
      ip_match_next[s] = cam_valid_reg[s] && (cam_rip_reg[s*32+:32] == src_ip);
      if (lookup) begin
        match_next[s] = ip_match_reg[s] && cam_valid_reg[s] &&
                        (cam_rport_reg[s*16+:16] == remote_port) &&
                        (cam_lport_reg[s*16+:16] == local_port);
      end
    end
  end

  // One-hot match to session number
  always @* begin
    cam_hit = |match_reg;
    cam_sid = {SID_W{1'b0}};
    look_hit = |match_next;
    look_sid = {SID_W{1'b0}};
    for (s = 0; s < SESSIONS; s = s + 1) begin
      if (match_reg[s]) begin
        cam_sid = cam_sid | s[SID_W-1:0];
      end
      if (match_next[s]) begin
        look_sid = look_sid | s[SID_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cam_valid_reg <= {SESSIONS{1'b0}};
    end else begin
      cam_valid_reg <= cam_valid_next;
    end
    cam_lport_reg <= cam_lport_next;
    cam_rport_reg <= cam_rport_next;
    cam_rip_reg   <= cam_rip_next;
    ip_match_reg  <= ip_match_next;
    match_reg     <= match_next;
  end

endmodule
