// Per-session message-rate token buckets.
// A sweep pointer visits one session a cycle and credits it with the cycles
// since its last visit, so one adder serves every session. Period, burst and
// accumulator sit in RAM and are read by the sweep. Token counts stay in flops
// because a take from the fast path can hit any session in any cycle.
module otoe_tx_tbucket #(
    parameter SESSIONS = 64
) (
    input wire clk,
    input wire rst,

    input wire                        scfg_valid,
    input wire [$clog2(SESSIONS)-1:0] scfg_session,
    input wire [                15:0] scfg_period,
    input wire [                 7:0] scfg_burst,

    input wire                        tb_take_valid,
    input wire [$clog2(SESSIONS)-1:0] tb_take_session,

    input wire                        tb_give_valid,
    input wire [$clog2(SESSIONS)-1:0] tb_give_session,

    output wire [SESSIONS-1:0] tb_ok
);

  localparam SID_W = $clog2(SESSIONS);
  localparam ACC_W = 17;
  localparam CFG_W = 24;

  reg     [   SID_W-1:0] sweep_reg;
  reg     [   SID_W-1:0] sweep_next;

  reg     [SESSIONS-1:0] unlimited_reg;
  reg     [SESSIONS-1:0] unlimited_next;
  reg     [SESSIONS-1:0] acc_clear_reg;
  reg     [SESSIONS-1:0] acc_clear_next;
  reg     [         7:0] tokens_reg        [0:SESSIONS-1];
  reg     [         7:0] tokens_next       [0:SESSIONS-1];

  // Visit pipeline
  reg                    read_valid_reg;
  reg                    read_valid_next;
  reg     [   SID_W-1:0] read_session_reg;
  reg     [   SID_W-1:0] read_session_next;
  reg                    cmp_valid_reg;
  reg                    cmp_valid_next;
  reg     [   SID_W-1:0] cmp_session_reg;
  reg     [   SID_W-1:0] cmp_session_next;
  reg                    cmp_earn_reg;
  reg                    cmp_earn_next;
  reg     [   ACC_W-1:0] cmp_rest_reg;
  reg     [   ACC_W-1:0] cmp_rest_next;
  reg                    cmp_drop_reg;
  reg                    cmp_drop_next;
  reg     [         7:0] cmp_burst_reg;
  reg     [         7:0] cmp_burst_next;

  wire    [   CFG_W-1:0] cfg_rdata;
  wire    [   ACC_W-1:0] acc_rdata;
  wire    [        15:0] read_period = cfg_rdata[15:0];
  wire    [         7:0] read_burst = cfg_rdata[23:16];

  reg     [   ACC_W-1:0] read_acc;
  reg     [   ACC_W-1:0] read_sum;
  reg     [   ACC_W-1:0] read_rest;
  reg     [         7:0] visit_tokens;
  reg     [         7:0] take_tokens;
  reg                    visit_add;
  reg                    visit_take;
  reg                    acc_wen;
  reg     [   ACC_W-1:0] acc_wdata;

  integer                s;

  // Tokens handed back, added at the session's next visit
  reg     [SESSIONS-1:0] give_reg;
  reg     [SESSIONS-1:0] give_next;
  reg                    visit_give;

  // Period and burst, written only by the configuration
  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk  (clk),
      .wen  (scfg_valid),
      .waddr(scfg_session),
      .wdata({scfg_burst, scfg_period}),
      .ren  (1'b1),
      .raddr(sweep_reg),
      .rdata(cfg_rdata)
  );

  // Accumulator, written only by the visit
  otoe_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(ACC_W)
  ) u_acc_ram (
      .clk  (clk),
      .wen  (acc_wen),
      .waddr(cmp_session_reg),
      .wdata(acc_wdata),
      .ren  (1'b1),
      .raddr(sweep_reg),
      .rdata(acc_rdata)
  );

  // Read, then compare, then write back
  always @* begin
    sweep_next = sweep_reg + 1'b1;
    if (sweep_reg == SESSIONS[SID_W-1:0] - 1'b1) begin
      sweep_next = {SID_W{1'b0}};
    end

    // A new configuration of the session cancels a visit in flight
    read_valid_next = !(scfg_valid && scfg_session == sweep_reg);
    read_session_next = sweep_reg;

    // The configuration clears the accumulator through a flag, so that the
    // visit stays the only writer of its RAM.
    read_acc = acc_clear_reg[read_session_reg] ? {ACC_W{1'b0}} : acc_rdata;
    read_sum = read_acc + SESSIONS[ACC_W-1:0];
    read_rest = read_sum - {1'b0, read_period};
    cmp_valid_next = read_valid_reg && !unlimited_reg[read_session_reg] &&
                     !(scfg_valid && scfg_session == read_session_reg);
    cmp_session_next = read_session_reg;
    cmp_earn_next = (read_period != 16'd0) && (read_sum >= {1'b0, read_period});
    cmp_rest_next = cmp_earn_next ? read_rest : read_sum;
    cmp_burst_next = read_burst;

    // Periods shorter than a sweep earn one token a visit and drop the rest
    cmp_drop_next = cmp_earn_next && (read_rest >= {1'b0, read_period});

    visit_tokens = tokens_reg[cmp_session_reg];
    take_tokens = tokens_reg[tb_take_session];
    visit_add = cmp_valid_reg && cmp_earn_reg && (visit_tokens < cmp_burst_reg);
    visit_take = tb_take_valid && (tb_take_session == cmp_session_reg) && (visit_tokens != 8'd0);

    // A token comes back only below burst, where the bucket would be had it never been taken
    visit_give = cmp_valid_reg && give_reg[cmp_session_reg] &&
                 ({1'b0, visit_tokens} + {8'd0, visit_add} < {1'b0, cmp_burst_reg});

    // A full bucket stops the clock so that tokens do not pile up past burst
    acc_wen = cmp_valid_reg;
    acc_wdata = cmp_rest_reg;
    if (visit_tokens >= cmp_burst_reg || cmp_drop_reg) begin
      acc_wdata = {ACC_W{1'b0}};
    end
  end

  always @* begin
    unlimited_next = unlimited_reg;
    acc_clear_next = acc_clear_reg;

    for (s = 0; s < SESSIONS; s = s + 1) begin
      tokens_next[s] = tokens_reg[s];

      // Refill and take
      if (cmp_valid_reg && cmp_session_reg == s[SID_W-1:0]) begin
        tokens_next[s] = visit_tokens + {7'd0, visit_add} - {7'd0, visit_take};
        acc_clear_next[s] = 1'b0;
      end else if (tb_take_valid && tb_take_session == s[SID_W-1:0] && take_tokens != 8'd0) begin
        tokens_next[s] = take_tokens - 8'd1;
      end

      // Give back at the visit, after refill and take
      give_next[s] = give_reg[s];
      if (cmp_valid_reg && cmp_session_reg == s[SID_W-1:0]) begin
        give_next[s] = 1'b0;
        if (visit_give) begin
          tokens_next[s] = tokens_next[s] + 8'd1;
        end
      end
      if (tb_give_valid && tb_give_session == s[SID_W-1:0]) begin
        give_next[s] = 1'b1;
      end
      if (scfg_valid && scfg_session == s[SID_W-1:0]) begin
        give_next[s] = 1'b0;
      end

      // New configuration starts with a full bucket
      if (scfg_valid && scfg_session == s[SID_W-1:0]) begin
        unlimited_next[s] = scfg_period == 16'd0;
        acc_clear_next[s] = 1'b1;
        tokens_next[s] = scfg_burst;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= {SID_W{1'b0}};
      read_valid_reg <= 1'b0;
      cmp_valid_reg  <= 1'b0;
      unlimited_reg  <= {SESSIONS{1'b1}};
      acc_clear_reg  <= {SESSIONS{1'b1}};
      give_reg       <= {SESSIONS{1'b0}};
      for (s = 0; s < SESSIONS; s = s + 1) begin
        tokens_reg[s] <= 8'd0;
      end
    end else begin
      sweep_reg      <= sweep_next;
      read_valid_reg <= read_valid_next;
      cmp_valid_reg  <= cmp_valid_next;
      unlimited_reg  <= unlimited_next;
      acc_clear_reg  <= acc_clear_next;
      give_reg       <= give_next;
      for (s = 0; s < SESSIONS; s = s + 1) begin
        tokens_reg[s] <= tokens_next[s];
      end
    end
  end

  // Datapath registers, qualified by the valid bits above
  always @(posedge clk) begin
    read_session_reg <= read_session_next;
    cmp_session_reg  <= cmp_session_next;
    cmp_earn_reg     <= cmp_earn_next;
    cmp_rest_reg     <= cmp_rest_next;
    cmp_drop_reg     <= cmp_drop_next;
    cmp_burst_reg    <= cmp_burst_next;
  end

  genvar g;
  generate
    for (g = 0; g < SESSIONS; g = g + 1) begin : g_ok
      assign tb_ok[g] = unlimited_reg[g] || (tokens_reg[g] != 8'd0);
    end
  endgenerate

endmodule
