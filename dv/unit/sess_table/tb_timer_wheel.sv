// Timer wheel unit testbench
`timescale 1ns / 1ps

module tb_timer_wheel;

  `include "otoe_defs.vh"

  parameter int SESSIONS = 8;

  localparam int SID_W = $clog2(SESSIONS);
  localparam int MAX_CYCLES = 200000;
  localparam int HISTORY = 8;
  localparam int SERVICE_DELAY = 7;
  localparam int READY_MAX_WAIT = 3;
  // A hint takes at most READY_MAX_WAIT + 2 cycles, so every row is seen within this bound
  localparam int HINT_BOUND = SESSIONS * (READY_MAX_WAIT + 3) + 16;

  typedef struct {
    longint cycle;
    logic [TMW_W-1:0] row;
  } version_t;

  typedef struct {
    longint due;
    int session;
    logic [TME_W-1:0] mask;
  } service_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1.28 clk = ~clk;

  logic init_done;
  logic [31:0] cfg_ts_tick;
  logic ts_preset_valid;
  logic [31:0] ts_preset_value;
  logic [31:0] ts_now;
  logic tmw_valid;
  logic [SID_W-1:0] tmw_session;
  logic [TMW_W-1:0] tmw_data;
  logic tme_valid;
  logic tme_ready;
  logic [SID_W-1:0] tme_session;
  logic [TME_W-1:0] tme_data;

  otoe_timer_wheel #(
      .SESSIONS(SESSIONS)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .init_done      (init_done),
      .cfg_ts_tick    (cfg_ts_tick),
      .ts_preset_valid(ts_preset_valid),
      .ts_preset_value(ts_preset_value),
      .ts_now         (ts_now),
      .tmw_valid      (tmw_valid),
      .tmw_session    (tmw_session),
      .tmw_data       (tmw_data),
      .tme_valid      (tme_valid),
      .tme_ready      (tme_ready),
      .tme_session    (tme_session),
      .tme_data       (tme_data)
  );

  // Model state
  version_t versions[SESSIONS][$];
  service_t services[$];
  version_t write_q[$];
  longint cycle = 0;
  longint pending_since[SESSIONS];
  longint hint_start = -1;
  longint prev_hint_start = -1;
  longint last_hint_start = -1;
  int last_hint_session = 0;
  logic [31:0] ts_prev;
  logic [31:0] ts_before_hint;
  logic preset_prev;
  logic [31:0] preset_value_prev;
  longint last_increment = -1;
  longint rate_change = 0;
  longint first_tick_due = -1;
  logic [31:0] tick_prev;
  int ready_wait = 0;
  int errors = 0;
  string first_error = "";
  int hints = 0;
  int hints_across_wrap = 0;
  int increments = 0;
  logic [TME_W-1:0] kinds_seen = '0;
  bit traffic = 1'b0;
  int write_percent = 5;
  int service_percent = 70;
  int span_late = 20;
  int span_early = 40;

  function automatic void error(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
    if (first_error == "") first_error = msg;
  endfunction

  function automatic logic [TME_W-1:0] expired_mask(input logic [TMW_W-1:0] row,
                                                    input logic [31:0] now);
    logic [TME_W-1:0] m;
    int offset[TMK_W];
    offset = '{TMW_RTO, TMW_DACK, TMW_PERSIST, TMW_KEEP, TMW_TW};
    for (int k = 0; k < TMK_W; k++) begin
      m[k] = row[TMW_ARM+k] && ($signed(now - row[offset[k]+:TS_W]) >= 0);
    end
    return m;
  endfunction

  // True when a hinted deadline counts as expired only because of the wrap
  function automatic bit wrap_matters(input logic [TMW_W-1:0] row, input logic [TME_W-1:0] mask,
                                      input logic [31:0] now);
    int offset[TMK_W];
    offset = '{TMW_RTO, TMW_DACK, TMW_PERSIST, TMW_KEEP, TMW_TW};
    for (int k = 0; k < TMK_W; k++) if (mask[k] && now < row[offset[k]+:TS_W]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [TMW_W-1:0] random_row(input logic [31:0] now);
    logic [TMW_W-1:0] row;
    int offset[TMK_W];
    offset = '{TMW_RTO, TMW_DACK, TMW_PERSIST, TMW_KEEP, TMW_TW};
    row = '0;
    for (int k = 0; k < TMK_W; k++) begin
      row[TMW_ARM+k] = ($urandom_range(2) == 0);
      row[offset[k]+:TS_W] = now + 32'($urandom_range(span_late + span_early)) - 32'(span_late);
    end
    return row;
  endfunction

  function automatic logic [TMW_W-1:0] current_row(input int s);
    return versions[s][versions[s].size()-1].row;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < SESSIONS; s++) begin
      versions[s].delete();
      versions[s].push_back('{cycle: -1000, row: '0});
      pending_since[s] = -1;
    end
    services.delete();
    hint_start = -1;
    prev_hint_start = -1;
    last_hint_start = -1;
    last_increment = -1;
    first_tick_due = -1;
  endfunction

  // A hint must match some row version seen since the sweep could have read it, at the
  // timestamp of its first cycle or of the cycle before.
  task automatic check_hint();
    longint window;
    bit ok;
    int s;
    s = tme_session;
    window = hint_start - 4;
    if (prev_hint_start >= 0 && prev_hint_start - 4 < window) window = prev_hint_start - 4;
    ok = 1'b0;
    for (int v = 0; v < versions[s].size(); v++) begin
      bit in_window;
      in_window = (v == versions[s].size() - 1) || (versions[s][v+1].cycle >= window);
      if (in_window && (tme_data == expired_mask(
              versions[s][v].row, ts_now
          ) || tme_data == expired_mask(
              versions[s][v].row, ts_before_hint
          )))
        ok = 1'b1;
    end
    if (!ok) error($sformatf("hint for session %0d mask %b matches no recent row", s, tme_data));
    if (tme_data == '0) error("empty hint");
  endtask

  // The sweep visits sessions in order and waits on a hint, so no session that stayed
  // expired since before the previous hint may be passed over on the way to this one
  task automatic check_order();
    int a;
    int b;
    bit full_circle;
    bit between;
    if (last_hint_start < 0) return;
    a = last_hint_session;
    b = tme_session;
    full_circle = (a == b) || (cycle - last_hint_start > SESSIONS + 4);
    for (int s = 0; s < SESSIONS; s++) begin
      if (full_circle) between = (s != a) && (s != b);
      else if (a < b) between = (s > a) && (s < b);
      else between = (s > a) || (s < b);
      if (between && pending_since[s] >= 0 && pending_since[s] <= last_hint_start - 4)
        error($sformatf("sweep passed expired session %0d between hints for %0d and %0d", s, a, b));
    end
  endtask

  task automatic write_row(input int s, input logic [TMW_W-1:0] row);
    tmw_valid <= 1'b1;
    tmw_session <= SID_W'(s);
    tmw_data <= row;
  endtask

  // Writes queued by the sequence go first, the session number rides in the cycle field
  task automatic queue_write(input int s, input logic [TMW_W-1:0] row);
    write_q.push_back('{cycle: s, row: row});
  endtask

  always @(posedge clk) begin
    cycle++;
    tmw_valid <= 1'b0;
    if (rst) begin
      model_reset();
      tme_ready <= 1'b0;
      ts_prev = 32'd0;
      preset_prev = 1'b0;
    end else begin
      // Timestamp clock
      if (preset_prev) begin
        if (ts_now != preset_value_prev) error("preset value not loaded");
        last_increment = -1;
        first_tick_due = -1;
      end else if (ts_now == ts_prev + 1) begin
        increments++;
        if (tick_prev == 0) error("timestamp moved while stopped");
        if (last_increment >= 0 && last_increment > rate_change &&
            cycle - last_increment != longint'(tick_prev))
          error($sformatf("tick after %0d cycles, expected %0d", cycle - last_increment, tick_prev
                ));
        last_increment = cycle;
        first_tick_due = -1;
      end else if (ts_now != ts_prev) begin
        error("timestamp jumped");
      end
      // A new rate applies from the edge that first sees it, so intervals are checked once
      // a tick has happened at the new rate
      if (cfg_ts_tick != tick_prev) begin
        rate_change = cycle;
        first_tick_due = (cfg_ts_tick == 0) ? -1 : cycle + longint'(cfg_ts_tick) + 1;
      end
      // A shorter period must not wait out the old one
      if (first_tick_due >= 0 && cycle > first_tick_due) begin
        error($sformatf("no tick within %0d cycles of the rate change at %0d", cfg_ts_tick,
                        rate_change));
        first_tick_due = -1;
      end
      if (cfg_ts_tick != 0 && last_increment >= 0 && last_increment > rate_change &&
          cycle - last_increment > longint'(cfg_ts_tick))
        error("timestamp missed a tick");
      tick_prev = cfg_ts_tick;

      // Writes seen by the RAM this cycle
      if (tmw_valid) begin
        versions[tmw_session].push_back('{cycle: cycle, row: tmw_data});
        if (versions[tmw_session].size() > HISTORY) void'(versions[tmw_session].pop_front());
      end

      // Hints
      if (tme_valid && !init_done) error("hint before init_done");
      if (tme_valid && hint_start < 0) begin
        hint_start = cycle;
        ts_before_hint = ts_prev;
        check_hint();
        check_order();
        last_hint_session = tme_session;
        last_hint_start   = cycle;
      end
      if (tme_valid && tme_ready) begin
        hints++;
        kinds_seen |= tme_data;
        if (wrap_matters(current_row(tme_session), tme_data, ts_now)) hints_across_wrap++;
        pending_since[tme_session] = -1;
        if ($urandom_range(99) < service_percent)
          services.push_back('{due: cycle + SERVICE_DELAY, session: tme_session, mask: tme_data
                             });
        prev_hint_start = hint_start;
        hint_start = -1;
      end

      // Every armed and expired row is hinted within the sweep bound
      for (int s = 0; s < SESSIONS; s++) begin
        if (!init_done || expired_mask(current_row(s), ts_now) == '0) begin
          pending_since[s] = -1;
        end else if (pending_since[s] < 0) begin
          pending_since[s] = cycle;
        end else if (cycle - pending_since[s] > HINT_BOUND) begin
          error($sformatf(
                "session %0d expired but not hinted for %0d cycles", s, cycle - pending_since[s]));
          pending_since[s] = cycle;
        end
      end

      // Pipeline stand-in: serve some hints by disarming or re-arming, and write at random
      if (write_q.size() != 0) begin
        version_t w;
        w = write_q.pop_front();
        write_row(int'(w.cycle), w.row);
      end else if (services.size() != 0 && services[0].due <= cycle) begin
        service_t sv;
        logic [TMW_W-1:0] row;
        sv  = services.pop_front();
        row = current_row(sv.session);
        if ($urandom_range(1) == 0) row[TMW_ARM+:TMK_W] = row[TMW_ARM+:TMK_W] & ~sv.mask;
        else row = random_row(ts_now);
        write_row(sv.session, row);
      end else if (traffic && $urandom_range(99) < write_percent) begin
        write_row($urandom_range(SESSIONS - 1), random_row(ts_now));
      end

      // Ready with a bounded wait
      if (ready_wait >= READY_MAX_WAIT) begin
        tme_ready <= 1'b1;
        ready_wait = 0;
      end else if ($urandom_range(1) == 0) begin
        tme_ready <= 1'b1;
        ready_wait = 0;
      end else begin
        tme_ready <= 1'b0;
        ready_wait = ready_wait + 1;
      end

      ts_prev = ts_now;
      preset_prev = ts_preset_valid;
      preset_value_prev = ts_preset_value;
    end
  end

  // Sequencing
  // Reset, then clear every row as the session table does
  task automatic start();
    rst <= 1'b1;
    init_done <= 1'b0;
    traffic = 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    for (int s = 0; s < SESSIONS; s++) queue_write(s, '0);
    while (write_q.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic preset(input logic [31:0] value);
    ts_preset_valid <= 1'b1;
    ts_preset_value <= value;
    @(posedge clk);
    ts_preset_valid <= 1'b0;
  endtask

  initial begin
    init_done = 1'b0;
    cfg_ts_tick = 32'd3;
    tick_prev = 32'd3;
    ts_preset_valid = 1'b0;
    ts_preset_value = '0;
    tmw_valid = 1'b0;
    tmw_session = '0;
    tmw_data = '0;
    tme_ready = 1'b0;
    model_reset();

    // Rows armed and expired while init_done is still low must wait for it
    start();
    span_late = 40;
    for (int s = 0; s < SESSIONS; s++) queue_write(s, random_row(ts_now));
    repeat (SESSIONS + 100) @(posedge clk);
    init_done <= 1'b1;
    span_late = 20;

    // Random deadlines around now
    traffic   = 1'b1;
    repeat (6000) @(posedge clk);

    // Faster, stopped and slower clock
    cfg_ts_tick <= 32'd1;
    repeat (1500) @(posedge clk);
    cfg_ts_tick <= 32'd0;
    repeat (300) @(posedge clk);
    cfg_ts_tick <= 32'd7;
    repeat (1500) @(posedge clk);
    cfg_ts_tick <= 32'd5000;
    repeat (300) @(posedge clk);
    cfg_ts_tick <= 32'd4;
    repeat (500) @(posedge clk);

    // Across the wrap of the timestamp clock
    cfg_ts_tick <= 32'd1;
    preset(32'hFFFF_FF00);
    repeat (1500) @(posedge clk);
    preset(32'h7FFF_FF80);
    repeat (1000) @(posedge clk);

    // Reset in the middle of traffic
    start();
    init_done <= 1'b1;
    traffic = 1'b1;
    repeat (3000) @(posedge clk);

    // Heavy load with long deadlines in the past, so most rows stay expired
    span_late = 1000;
    span_early = 10;
    service_percent = 20;
    repeat (3000) @(posedge clk);
    traffic = 1'b0;
    repeat (200) @(posedge clk);

    $display("hints %0d, near the wrap %0d, kinds %b, ticks %0d", hints, hints_across_wrap,
             kinds_seen, increments);
    if (hints < 100 || kinds_seen != '1 || hints_across_wrap == 0)
      error("too few hints, kinds or wrap crossings exercised");
    finish_test();
  end

  task automatic finish_test();
    int chk_fails;
    chk_fails = dut.u_chk.fail_count;
    if (errors == 0 && chk_fails == 0) begin
      $display("PASS timer_wheel_s%0d", SESSIONS);
      $finish;
    end else begin
      if (first_error == "") first_error = "assertion failed in the checker";
      $display("FAIL timer_wheel_s%0d: %s", SESSIONS, first_error);
      $fatal(1);
    end
  endtask

  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      if (first_error == "") first_error = "watchdog expired";
      errors++;
      finish_test();
    end
  end

endmodule
