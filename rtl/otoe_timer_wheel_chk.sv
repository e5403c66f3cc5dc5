// Timer wheel assertions, bound into otoe_timer_wheel
module otoe_timer_wheel_chk #(
    parameter int SESSIONS = 64
) (
    clk,
    rst,
    init_done,
    cfg_ts_tick,
    ts_preset_valid,
    ts_now,
    tmw_valid,
    tmw_session,
    tmw_data,
    tme_valid,
    tme_ready,
    tme_session,
    tme_data
);

  `include "otoe_defs.vh"

  localparam int SID_W = $clog2(SESSIONS);

  input logic clk;
  input logic rst;
  input logic init_done;
  input logic [31:0] cfg_ts_tick;
  input logic ts_preset_valid;
  input logic [31:0] ts_now;
  input logic tmw_valid;
  input logic [SID_W-1:0] tmw_session;
  input logic [TMW_W-1:0] tmw_data;
  input logic tme_valid;
  input logic tme_ready;
  input logic [SID_W-1:0] tme_session;
  input logic [TME_W-1:0] tme_data;

  // Failures are counted for the unit testbench's verdict and stop any other run
  int unsigned fail_count = 0;

  function automatic void fail(input string what);
    fail_count++;
    if (fail_count <= 20) $display("%t %m: assertion failed: %s", $time, what);
    $error("%m: %s", what);
  endfunction

  // Hint handshake, against last cycle's hint
  logic [SID_W+TME_W-1:0] tme_last;

  always_ff @(posedge clk) begin
    tme_last <= {tme_session, tme_data};
  end

  a_tme_hold :
  assert property (@(posedge clk) disable iff (rst)
      tme_valid && !tme_ready |=> tme_valid && {tme_session, tme_data} == tme_last)
  else fail("tme valid dropped or hint changed before ready");

  a_tme_nonempty :
  assert property (@(posedge clk) disable iff (rst) tme_valid |-> tme_data != '0)
  else fail("hint with no expired kind");

  a_tme_after_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !tme_valid)
  else fail("hint before init_done");

  logic [31:0] ts_last;

  always_ff @(posedge clk) begin
    ts_last <= ts_now;
  end

  a_ts_stopped :
  assert property (@(posedge clk) disable iff (rst)
      cfg_ts_tick == 0 && !ts_preset_valid |=> ts_now == ts_last)
  else fail("timestamp moved while stopped");

  a_ts_step :
  assert property (@(posedge clk) disable iff (rst)
      !ts_preset_valid |=> ts_now == ts_last || ts_now == ts_last + 1)
  else fail("timestamp jumped without a preset");

  // Expiry latency
  // A deadline falls due when ts_now passes it, or when it is written already due.
  // Its expiry must be taken within SESSIONS + 1 cycles of that, not counting the
  // cycles in which some hint waited for the pipeline. The shadow rows follow the
  // row writes, and only a change of a deadline or its arm bit restarts its clock.
  localparam int LATENCY = SESSIONS + 1;

  logic [TMK_W-1:0] arm_shadow[SESSIONS];
  logic [TS_W-1:0] deadline_shadow[SESSIONS][TMK_W];
  bit pending[SESSIONS][TMK_W];
  longint unsigned due_cycle[SESSIONS][TMK_W];
  longint unsigned due_waited[SESSIONS][TMK_W];
  longint unsigned cycle = 0;
  longint unsigned waited = 0;
  longint unsigned worst = 0;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int s = 0; s < SESSIONS; s++) begin
        arm_shadow[s] <= '0;
        for (int k = 0; k < TMK_W; k++) pending[s][k] <= 1'b0;
      end
    end else if (init_done) begin
      for (int s = 0; s < SESSIONS; s++) begin
        for (int k = 0; k < TMK_W; k++) begin
          logic [TS_W-1:0] since;
          bit due;
          longint unsigned spent;
          since = ts_now - deadline_shadow[s][k];
          due = arm_shadow[s][k] && !since[TS_W-1];
          spent = (cycle - due_cycle[s][k]) - (waited - due_waited[s][k]);
          if (pending[s][k] && tme_valid && tme_ready && int'(tme_session) == s && tme_data[k]) begin
            pending[s][k] <= 1'b0;
            if (spent > worst) worst <= spent;
          end else if (pending[s][k] && !due) begin
            pending[s][k] <= 1'b0;
          end else if (pending[s][k] && spent > LATENCY) begin
            fail($sformatf("expiry of timer %0d of session %0d not taken within %0d cycles", k, s,
                           LATENCY));
            pending[s][k] <= 1'b0;
          end else if (!pending[s][k] && due) begin
            pending[s][k] <= 1'b1;
            due_cycle[s][k] <= cycle;
            due_waited[s][k] <= waited;
          end
        end
      end
      if (tme_valid && !tme_ready) waited <= waited + 1;
    end
    if (!rst) cycle <= cycle + 1;

    // Row writes, from the init sequence on
    if (!rst && tmw_valid) begin
      for (int k = 0; k < TMK_W; k++) begin
        logic [TS_W-1:0] deadline;
        deadline = tmw_data[TMW_RTO+k*TS_W+:TS_W];
        if (tmw_data[TMW_ARM+k] != arm_shadow[tmw_session][k] ||
            deadline != deadline_shadow[tmw_session][k]) begin
          pending[tmw_session][k] <= 1'b0;
        end
        deadline_shadow[tmw_session][k] <= deadline;
      end
      arm_shadow[tmw_session] <= tmw_data[TMW_ARM+:TMK_W];
    end
  end

  final begin
    $display("otoe_timer_wheel_chk %m: longest expiry latency %0d cycles, bound %0d", worst,
             LATENCY);
  end

endmodule
