// Token bucket checker, bound into otoe_tx_tbucket
module otoe_tx_tbucket_chk #(
    parameter int SESSIONS = 64
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        scfg_valid,
    input logic [$clog2(SESSIONS)-1:0] scfg_session,
    input logic [                15:0] scfg_period,
    input logic [                 7:0] scfg_burst,
    input logic                        tb_take_valid,
    input logic [$clog2(SESSIONS)-1:0] tb_take_session,
    input logic [        SESSIONS-1:0] tb_ok,
    input logic [                 7:0] tokens        [SESSIONS]
);

  // Configuration as written, and the counts of the last cycle
  logic [7:0] burst[SESSIONS];
  logic [SESSIONS-1:0] no_limit;
  logic [7:0] tokens_last[SESSIONS];
  logic [SESSIONS-1:0] config_last;
  logic [SESSIONS-1:0] take_last;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SESSIONS; s++) tokens_last[s] <= tokens[s];
    if (rst) begin
      no_limit    <= '1;
      config_last <= '0;
      take_last   <= '0;
      for (int s = 0; s < SESSIONS; s++) burst[s] <= 8'd0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        config_last[s] <= scfg_valid && int'(scfg_session) == s;
        take_last[s]   <= tb_take_valid && int'(tb_take_session) == s;
        if (scfg_valid && int'(scfg_session) == s) begin
          burst[s]    <= scfg_burst;
          no_limit[s] <= scfg_period == 16'd0;
        end
      end
    end
  end

  // Per-session rules, gathered
  logic over_burst;
  logic fast_earn;
  logic take_lost;
  logic not_full;
  logic limit_lost;

  always_comb begin
    over_burst = 1'b0;
    fast_earn  = 1'b0;
    take_lost  = 1'b0;
    not_full   = 1'b0;
    limit_lost = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (!no_limit[s] && tokens[s] > burst[s]) over_burst = 1'b1;
      if (config_last[s] && tokens[s] != burst[s]) not_full = 1'b1;
      if (!config_last[s] && int'(tokens[s]) > int'(tokens_last[s]) + 1) fast_earn = 1'b1;
      if (!config_last[s] && take_last[s] && tokens[s] > tokens_last[s]) take_lost = 1'b1;
      if (no_limit[s] && !tb_ok[s]) limit_lost = 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Counts
  a_tokens_burst: assert property (!over_burst);
  a_config_full: assert property (!not_full);
  a_one_a_visit: assert property (!fast_earn);
  a_take_applied: assert property (!take_lost);

  // Answers
  a_no_limit_ok: assert property (!limit_lost);
  a_take_with_token: assert property (tb_take_valid |-> tb_ok[tb_take_session]);

endmodule
