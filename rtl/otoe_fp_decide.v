// Send decisions for triggers and host reservations, and reserved bytes
//
// Both answers are combinational from flops in the request's cycle. A session's
// available credit is its credit mirror less the bytes we have reserved for
// accepted triggers and granted host messages that its pipeline has not yet
// accounted, and an accepted trigger refuses a host request in the same cycle.
// A new reservation is added to the counters a cycle later, so the answers
// also subtract the one still in flight.
module otoe_fp_decide #(
    parameter SESSIONS  = 64,
    parameter CELLS     = 2048,
    parameter TEMPLATES = 256
) (
    clk,
    rst,
    init_done,
    s_trig_valid,
    s_trig_session,
    s_trig_template,
    tpl_valid,
    tpl_len,
    slots_full,
    mir_est,
    mir_credit,
    mir_mss,
    mir_cwnd_lim,
    tb_ok,
    cells_avail,
    cells_room,
    hr_valid,
    hr_session,
    hr_len,
    rel_valid,
    rel_session,
    rel_len,
    drop_valid,
    drop_session,
    drop_len,
    hrel_valid,
    hrel_session,
    hrel_len,
    trig_ok,
    trig_reason,
    trig_accept,
    trig_len,
    host_grant,
    host_reason
);

  `include "otoe_defs.vh"

  localparam SID_W = $clog2(SESSIONS);
  localparam TPL_W = $clog2(TEMPLATES);
  localparam CCNT_W = $clog2(CELLS) + 1;

  input wire clk;
  input wire rst;
  input wire init_done;

  // Requests
  input wire s_trig_valid;
  input wire [SID_W-1:0] s_trig_session;
  input wire [TPL_W-1:0] s_trig_template;
  input wire [TEMPLATES-1:0] tpl_valid;
  input wire [TEMPLATES*8-1:0] tpl_len;
  input wire slots_full;
  input wire hr_valid;
  input wire [SID_W-1:0] hr_session;
  input wire [LEN_W-1:0] hr_len;

  // Mirrors, tokens and cells
  input wire [SESSIONS-1:0] mir_est;
  input wire [SESSIONS*CREDIT_W-1:0] mir_credit;
  input wire [SESSIONS*16-1:0] mir_mss;
  input wire [SESSIONS-1:0] mir_cwnd_lim;
  input wire [SESSIONS-1:0] tb_ok;
  input wire [CCNT_W-1:0] cells_avail;
  input wire [SESSIONS*CCNT_W-1:0] cells_room;

  // Releases: accounted bytes, and frames dropped before they started
  input wire rel_valid;
  input wire [SID_W-1:0] rel_session;
  input wire [LEN_W-1:0] rel_len;
  input wire drop_valid;
  input wire [SID_W-1:0] drop_session;
  input wire [7:0] drop_len;

  // Grant of a host message whose payload could not be fetched
  input wire hrel_valid;
  input wire [SID_W-1:0] hrel_session;
  input wire [LEN_W-1:0] hrel_len;

  // Answers
  output reg trig_ok;
  output reg [3:0] trig_reason;
  output reg trig_accept;
  output reg [7:0] trig_len;
  output reg host_grant;
  output reg [3:0] host_reason;

  reg [SESSIONS*CREDIT_W-1:0] reserved_reg;
  reg [SESSIONS*CREDIT_W-1:0] reserved_next;
  reg add_valid_reg;
  reg [SID_W-1:0] add_session_reg;
  reg [LEN_W-1:0] add_len_reg;
  reg [LEN_W-1:0] trig_flight;
  reg [LEN_W-1:0] host_flight;
  reg [CREDIT_W+1:0] trig_credit;
  reg [1:0] trig_cells;
  reg [CREDIT_W+1:0] host_credit;
  reg [LEN_W-1:0] host_cells;

  integer s;

  // Trigger
  always @* begin
    trig_len = tpl_len[s_trig_template*8+:8];
    trig_flight = (add_valid_reg && add_session_reg == s_trig_session) ? add_len_reg :
        {LEN_W{1'b0}};
    trig_credit = {1'b0, 1'b0, mir_credit[s_trig_session*CREDIT_W+:CREDIT_W]} -
                  {1'b0, 1'b0, reserved_reg[s_trig_session*CREDIT_W+:CREDIT_W]} -
                  {{(CREDIT_W + 2 - LEN_W) {1'b0}}, trig_flight} -
                  {{(CREDIT_W - 6) {1'b0}}, trig_len};
    trig_cells = trig_len[7:6] + {1'b0, trig_len[5:0] != 6'd0};
    trig_ok = 1'b0;
    if (!init_done) begin
      trig_reason = RSN_NOT_READY;
    end else if (!mir_est[s_trig_session]) begin
      trig_reason = RSN_NOT_EST;
    end else if (!tpl_valid[s_trig_template]) begin
      trig_reason = RSN_TPL_INVALID;
    end else if (slots_full) begin
      trig_reason = RSN_BUSY;
    end else if (!tb_ok[s_trig_session]) begin
      trig_reason = RSN_RATE_LIMITED;
    end else if ({{(CCNT_W - 2) {1'b0}}, trig_cells} > cells_avail ||
                 {{(CCNT_W - 2) {1'b0}}, trig_cells} >
                 cells_room[s_trig_session*CCNT_W+:CCNT_W]) begin
      trig_reason = RSN_BUFFER_FULL;
    end else if (trig_credit[CREDIT_W+1]) begin
      trig_reason = mir_cwnd_lim[s_trig_session] ? RSN_NO_CWND : RSN_NO_WINDOW;
    end else begin
      trig_reason = RSN_OK;
      trig_ok     = 1'b1;
    end
    trig_accept = s_trig_valid && trig_ok;
  end

  // Host reservation
  always @* begin
    host_flight = (add_valid_reg && add_session_reg == hr_session) ? add_len_reg :
        {LEN_W{1'b0}};
    host_credit = {1'b0, 1'b0, mir_credit[hr_session*CREDIT_W+:CREDIT_W]} -
                  {1'b0, 1'b0, reserved_reg[hr_session*CREDIT_W+:CREDIT_W]} -
                  {{(CREDIT_W + 2 - LEN_W) {1'b0}}, host_flight} -
                  {{(CREDIT_W + 2 - LEN_W) {1'b0}}, hr_len};
    host_cells = {6'd0, hr_len[LEN_W-1:6]} + {{(LEN_W - 1) {1'b0}}, hr_len[5:0] != 6'd0};
    host_grant = 1'b0;
    if (!init_done) begin
      host_reason = RSN_NOT_READY;
    end else if (trig_accept) begin
      host_reason = RSN_BUSY;
    end else if (!mir_est[hr_session]) begin
      host_reason = RSN_NOT_EST;
    end else if (hr_len > mir_mss[hr_session*16+:16]) begin
      host_reason = RSN_TOO_LONG;
    end else if (!tb_ok[hr_session]) begin
      host_reason = RSN_RATE_LIMITED;
    end else if ({{(LEN_W - CCNT_W) {1'b0}}, cells_avail} < host_cells ||
                 {{(LEN_W - CCNT_W) {1'b0}}, cells_room[hr_session*CCNT_W+:CCNT_W]} <
                 host_cells) begin
      host_reason = RSN_BUFFER_FULL;
    end else if (host_credit[CREDIT_W+1]) begin
      host_reason = mir_cwnd_lim[hr_session] ? RSN_NO_CWND : RSN_NO_WINDOW;
    end else begin
      host_reason = RSN_OK;
      host_grant  = hr_valid;
    end
  end

  // Reserved bytes
  always @* begin
    reserved_next = reserved_reg;
    for (s = 0; s < SESSIONS; s = s + 1) begin
      if (add_valid_reg && add_session_reg == s[SID_W-1:0]) begin
        reserved_next[s*CREDIT_W+:CREDIT_W] = reserved_next[s*CREDIT_W+:CREDIT_W] +
                                              {{(CREDIT_W - LEN_W) {1'b0}}, add_len_reg};
      end
      if (rel_valid && rel_session == s[SID_W-1:0]) begin
        reserved_next[s*CREDIT_W+:CREDIT_W] = reserved_next[s*CREDIT_W+:CREDIT_W] -
                                              {{(CREDIT_W - LEN_W) {1'b0}}, rel_len};
      end
      if (drop_valid && drop_session == s[SID_W-1:0]) begin
        reserved_next[s*CREDIT_W+:CREDIT_W] = reserved_next[s*CREDIT_W+:CREDIT_W] -
                                              {{(CREDIT_W - 8) {1'b0}}, drop_len};
      end
      if (hrel_valid && hrel_session == s[SID_W-1:0]) begin
        reserved_next[s*CREDIT_W+:CREDIT_W] = reserved_next[s*CREDIT_W+:CREDIT_W] -
                                              {{(CREDIT_W - LEN_W) {1'b0}}, hrel_len};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      reserved_reg  <= {SESSIONS * CREDIT_W{1'b0}};
      add_valid_reg <= 1'b0;
    end else begin
      reserved_reg  <= reserved_next;
      add_valid_reg <= trig_accept || host_grant;
    end
    add_session_reg <= trig_accept ? s_trig_session : hr_session;
    add_len_reg     <= trig_accept ? {{(LEN_W - 8) {1'b0}}, trig_len} : hr_len;
  end

endmodule
