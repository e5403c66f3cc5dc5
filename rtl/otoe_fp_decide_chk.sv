// Send credit checker, bound into otoe_fp_decide
module otoe_fp_decide_chk #(
    parameter int SESSIONS = 64
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        trig_accept,
    input logic [$clog2(SESSIONS)-1:0] s_trig_session,
    input logic [                 7:0] trig_len,
    input logic                        host_grant,
    input logic [$clog2(SESSIONS)-1:0] hr_session,
    input logic [                15:0] hr_len,
    input logic [     SESSIONS*17-1:0] mir_credit,
    input logic                        rel_valid,
    input logic [$clog2(SESSIONS)-1:0] rel_session,
    input logic [                15:0] rel_len,
    input logic                        drop_valid,
    input logic [$clog2(SESSIONS)-1:0] drop_session,
    input logic [                 7:0] drop_len,
    input logic                        hrel_valid,
    input logic [$clog2(SESSIONS)-1:0] hrel_session,
    input logic [                15:0] hrel_len,
    input logic [     SESSIONS*17-1:0] reserved_reg,
    input logic                        add_valid_reg,
    input logic [$clog2(SESSIONS)-1:0] add_session_reg,
    input logic [                15:0] add_len_reg
);

  // Bytes granted and not yet returned, per session
  longint outstanding[SESSIONS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SESSIONS; s++) begin
      automatic longint next = outstanding[s];
      if (trig_accept && int'(s_trig_session) == s) next += trig_len;
      if (host_grant && int'(hr_session) == s) next += hr_len;
      if (rel_valid && int'(rel_session) == s) next -= rel_len;
      if (drop_valid && int'(drop_session) == s) next -= drop_len;
      if (hrel_valid && int'(hrel_session) == s) next -= hrel_len;
      outstanding[s] <= rst ? 0 : next;
    end
  end

  logic trig_fits;
  logic host_fits;
  logic counts_match;

  always_comb begin
    trig_fits = outstanding[s_trig_session] + longint'(trig_len) <=
        longint'(mir_credit[s_trig_session*17+:17]);
    host_fits = outstanding[hr_session] + longint'(hr_len) <=
        longint'(mir_credit[hr_session*17+:17]);
    counts_match = 1'b1;
    for (int s = 0; s < SESSIONS; s++) begin
      automatic longint counted = longint'(reserved_reg[s*17+:17]);
      if (add_valid_reg && int'(add_session_reg) == s) counted += add_len_reg;
      if (counted != outstanding[s]) counts_match = 1'b0;
    end
  end

  // A grant fits the published credit after every byte already reserved
  a_trig_credit :
  assert property (@(posedge clk) disable iff (rst) trig_accept |-> trig_fits);
  a_host_credit :
  assert property (@(posedge clk) disable iff (rst) host_grant |-> host_fits);

  // The reserved bytes are exactly the grants less the returns
  a_reserved_exact :
  assert property (@(posedge clk) disable iff (rst) counts_match);

endmodule
