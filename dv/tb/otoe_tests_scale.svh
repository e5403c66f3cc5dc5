// Acceptance tests at scale, included in otoe_tests.svh

function automatic bit [31:0] scale_iss(int s);
  return 32'h1111_0000 * (s + 1) + 32'h0000_0101;
endfunction

// Sessions whose ESTABLISHED record reached the host and whose peer has
// taken the handshake's last ACK
function automatic int established_count();
  bit seen[int];
  int n = 0;
  foreach (env.host.records[i])
  if (env.host.records[i].kind == REC_EVENT && env.host.records[i].code == 1)
    seen[env.host.records[i].session] = 1;
  foreach (seen[s]) begin
    otoe_peer_sess ps = env.peer.by_index(s);
    if (ps != null && ps.state == PEER_ESTABLISHED) n++;
  end
  return n;
endfunction

// Every session configured, then every OPEN submitted at once.
task automatic bring_up_all(int sessions, int options = 'h70, int sq_log = 8, int rq_log = 16);
  reset_engine();
  init_port();
  init_rings(sq_log, rq_log);
  for (int s = 0; s < sessions; s++) config_session(s, 1460, 0, 0, 0, 0, 2048, 7, options);
  for (int s = 0; s < sessions; s++) begin
    otoe_sq_entry e = env.host.submit(OP_OPEN, s, no_bytes, scale_iss(s));
    e.exp_status = 0;
  end
  `OTOE_WAIT(established_count() == sessions, 2000 * sessions, "ESTABLISHED events")
  for (int s = 0; s < sessions; s++) begin
    otoe_peer_sess ps = env.peer.by_index(s);
    if (ps.state != PEER_ESTABLISHED) fail_now($sformatf("peer %0d not established", s));
    if (ps.irs != scale_iss(s))
      fail_now($sformatf("session %0d SYN seq %0d, ISS %0d", s, ps.irs, scale_iss(s)));
    if (ps.ts_on != options[4])
      fail_now($sformatf("session %0d timestamps %0d, SESS_OPT %h", s, ps.ts_on, options));
    env.trig.ms[s].established = 1;
    env.trig.ms[s].iss         = scale_iss(s);
  end
  if (!options[4]) env.trig.payload_offset = 54;
endtask

// One strategy order with random late fields and decision. Late fields are
// mostly on time, sometimes late or missing. The decision is mostly an early
// commit, else an abort at a random beat, a commit after the last beat, or none.
function automatic otoe_trig random_order(otoe_rng rng, longint at, int s, int tpl);
  otoe_trig t = env.trig.trigger(at, s, tpl);
  otoe_tpl  p = env.trig.tpls.exists(tpl) ? env.trig.tpls[tpl] : null;
  int       beats = (p == null) ? 10 : (env.trig.payload_offset + p.len + 7) / 8;
  int       pick;
  if (p != null)
    for (int i = 0; i < 4; i++) begin
      if (!p.late_en[i]) continue;
      pick = rng.range(0, 99);
      if (pick < 85) env.trig.late(t, at + 1 + rng.range(0, 3), i, {rng.next32(), rng.next32()}, -1, 1);
      else if (pick < 93)
        env.trig.late(t, at + rng.range(4, 3 + beats), i, {rng.next32(), rng.next32()}, -1, 1);
    end
  pick = rng.range(0, 99);
  if (pick < 78) env.trig.decide(t, at + rng.range(1, 8), 1, -1, 1);
  else if (pick < 90) env.trig.decide(t, at + rng.range(1, 3 + beats), 0, -1, 1);
  else if (pick < 96) env.trig.decide(t, at + rng.range(3 + beats - 2, 3 + beats + 6), 1, -1, 1);
  return t;
endfunction

// Waits until a trigger can be placed at the given cycle, and returns the cycle used.
task automatic wait_for_slot(inout longint at);
  while (env.cycle + 2 < at) @(negedge clk);
  if (at < env.cycle + 2) at = env.cycle + 2;
endtask

function automatic void status_summary(string name);
  $display("%s statuses: commit %0d, abort %0d, late miss %0d, no decision %0d, engine abort %0d",
           name, env.trig.status_count[0], env.trig.status_count[1], env.trig.status_count[2],
           env.trig.status_count[3], env.trig.status_count[4]);
endfunction

// Use case 1: constrained-random triggers over every session and template,
// with host and peer traffic and tready backpressure around them.
task automatic t_trig_10k();
  otoe_rng rng = new(64'(seed));
  int      count = 10000;
  longint  at;
  longint  host_at;
  longint  peer_at;
  void'($value$plusargs("TRIGGERS=%d", count));
  bring_up_all(SESSIONS);
  for (int i = 0; i < TEMPLATES; i++)
    load_template(make_template(rng, i, rng.range(1, 128), rng.range(0, 4)));
  at      = env.cycle + 10;
  host_at = env.cycle + 50;
  peer_at = env.cycle + 100;
  for (int n = 0; n < count; n++) begin
    int pick = rng.range(0, 99);
    if (pick < 25) at += rng.range(1, 6);
    else if (pick < 75) at += rng.range(7, 40);
    else at += rng.range(41, 120);
    wait_for_slot(at);
    void'(random_order(rng, at, rng.range(0, SESSIONS - 1), rng.range(0, TEMPLATES - 1)));

    // host and peer traffic, and a stretch of heavier backpressure now and then
    if (env.cycle >= host_at) begin
      host_send(rng.range(0, SESSIONS - 1), random_bytes(rng, rng.range(1, 1448)));
      host_at = env.cycle + rng.range(100, 900);
    end
    if (env.cycle >= peer_at) begin
      int s = rng.range(0, SESSIONS - 1);
      int len = rng.range(1, 3000);
      env.peer.send_data(s, random_bytes(rng, len));
      env.add_rx_msg(s, len);
      peer_at = env.cycle + rng.range(300, 2000);
    end
    if (n % 1000 == 500) env.mac_tx.ready_pct = 60;
    else if (n % 1000 == 0) env.mac_tx.default_ready();
  end
  env.mac_tx.default_ready();
  wait_quiet(200000);
  $display("trig_10k: %0d triggers, %0d accepted, %0d refused, %0d latencies checked",
           env.trig.trigs.size(), env.trig.accepted, env.trig.refused, env.trig.latency_checked);
  status_summary("trig_10k");
  $display("trig_10k max latency %0d cycles", env.trig.latency_max);
  if (env.trig.trigs.size() != count)
    fail_now($sformatf("%0d triggers driven, %0d planned", env.trig.trigs.size(), count));
  final_checks();
endtask

// Use case 2: commits, aborts at every beat, late misses and missing
// decisions over every session. The peer's stream must hold exactly the
// committed frames and host messages, and tshark must find exactly the
// aborted frames bad.
task automatic t_abort_streams();
  otoe_rng rng = new(64'(seed));
  int      count = 3000;
  int      lens[8] = '{128, 64, 20, 100, 1, 37, 90, 128};
  int      full_beats;
  int      end_hits[int];
  int      sweep_hits = 0;
  longint  at;
  longint  host_at;
  void'($value$plusargs("TRIGGERS=%d", count));
  bring_up_all(SESSIONS);
  for (int i = 0; i < 8; i++) load_template(make_template(rng, i, lens[i], (i % 3) + 1));
  full_beats = (66 + 128 + 7) / 8;

  // One abort at every beat of a 128-byte frame, in the cycle the beat is
  // first presented, on an idle port with tready held high. An order whose
  // first beat did not come 3 cycles after its trigger, because a frame of
  // another kind got onto the port first, is tried again.
  env.mac_tx.ready_pct = 100;
  for (int k = -2; k < full_beats; k++) begin
    for (int tries = 0; tries < 5; tries++) begin
      otoe_trig t;
      `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 20000, "idle port for the sweep")
      at = env.cycle + 2;
      t  = env.trig.trigger(at, rng.range(0, SESSIONS - 1), 0);
      t.expect_reason = 0;
      for (int i = 0; i < 4; i++)
      if (env.trig.tpls[0].late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()});
      env.trig.decide(t, at + 3 + k, 0);
      `OTOE_WAIT(t.outcome_seen, 2000, $sformatf("outcome of the sweep order aborted at beat %0d", k))
      if (t.status != 1)
        fail_now($sformatf("sweep order aborted at beat %0d has status %0d", k, t.status));
      if (k < 0) begin
        if (t.frame != null) fail_now($sformatf("sweep order aborted %0d cycles before its first beat was sent", -k));
        break;
      end
      if (t.frame == null) begin
        fail_now($sformatf("sweep order aborted at beat %0d sent nothing", k));
        break;
      end
      if (t.frame.present[0] != at + 3) continue;
      if (t.frame.present.size() != k + 1 || t.frame.present[k] != t.abort_cycle || !t.frame.bad)
        fail_now($sformatf("sweep order aborted in cycle %0d, first presentation of beat %0d, ended at beat %0d",
                           t.abort_cycle, k, t.frame.present.size() - 1));
      sweep_hits++;
      break;
    end
  end
  if (sweep_hits != full_beats)
    fail_now($sformatf("the sweep aborted %0d of %0d beats in their first cycle", sweep_hits, full_beats));
  env.mac_tx.default_ready();

  at = env.cycle + 10;
  host_at = env.cycle + 50;
  for (int n = 0; n < count; n++) begin
    int       s = rng.range(0, SESSIONS - 1);
    int       tpl = rng.range(0, 7);
    otoe_tpl  p = env.trig.tpls[tpl];
    int       beats = (66 + p.len + 7) / 8;
    int       pick = rng.range(0, 99);
    otoe_trig t;
    // half of the orders start on an idle port, so that the abort offset is the beat
    if (rng.chance(50)) begin
      `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 20000, "idle port")
      at = env.cycle + 2;
    end else at += rng.range(1, 30);
    wait_for_slot(at);
    t = env.trig.trigger(at, s, tpl);
    for (int i = 0; i < 4; i++)
    if (p.late_en[i] && !(pick >= 80 && pick < 90 && i == 0))
      env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()}, -1, 1);
    if (pick < 45) env.trig.decide(t, at + 3 + rng.range(-2, beats), 0, -1, 1);
    else if (pick < 80) env.trig.decide(t, at + rng.range(1, 3 + beats - 1), 1, -1, 1);
    else if (pick < 90) begin
      // late field 0 around its deadline after an early commit
      int k0 = (66 + p.late_off[0]) / 8;
      env.trig.decide(t, at + 1, 1, -1, 1);
      if (p.late_en[0])
        env.trig.late(t, at + 3 + k0 - 2 + rng.range(0, 2), 0, {rng.next32(), rng.next32()}, -1, 1);
    end else if (rng.chance(50)) env.trig.decide(t, at + 3 + beats + rng.range(0, 4), 1, -1, 1);
    if (env.cycle >= host_at) begin
      host_send(rng.range(0, SESSIONS - 1), random_bytes(rng, rng.range(1, 1448)));
      host_at = env.cycle + rng.range(200, 1500);
    end
  end
  wait_quiet(100000);

  // beats at which strategy aborts ended the frames of the 128-byte templates
  foreach (env.trig.trigs[i]) begin
    otoe_trig t = env.trig.trigs[i];
    if (t.status == 1 && t.frame != null && env.trig.tpls[t.tpl].len == 128) begin
      int b = t.frame.present.size() - 1;
      if (!end_hits.exists(b)) end_hits[b] = 0;
      end_hits[b]++;
    end
  end
  $display("abort_streams: %0d triggers, %0d accepted, %0d frames aborted on the wire",
           env.trig.trigs.size(), env.trig.accepted, env.tx_aborted);
  status_summary("abort_streams");
  $display("abort_streams abort end beats covered %0d of %0d", end_hits.num(), full_beats);
  for (int b = 0; b < full_beats; b++)
  if (!end_hits.exists(b)) fail_now($sformatf("no abort ended a 128-byte frame at beat %0d", b));
  final_checks();
endtask

// Use case 3: sessions 0 to 15 have host messages queued and open windows
// while fast-path orders of sessions 16 to 19 run. The fill is the share of
// cycles with tready high that carry a beat, from the cycle every session
// has sent data to the first beat of the earliest session's last message.
// tready stays high because the figure is a line-rate one.
// With window set the fill is also measured in consecutive windows of that
// many cycles, each of which must reach 98%.
task automatic t_fill(string name, int min_len, int max_len, int per_session, bit ts,
                      int data_sessions = 16, int window = 0);
  otoe_rng rng = new(64'(seed));
  longint  win_lo = 0;
  longint  win_hi = -1;
  longint  ready = 0;
  longint  beats = 0;
  longint  at;
  real     fill;
  void'($value$plusargs("MESSAGES=%d", per_session));
  // host memory timing for experiments; the defaults are the model's own
  void'($value$plusargs("MEM_READY=%d", env.mem.ready_pct));
  void'($value$plusargs("MEM_LAT=%d", env.mem.lat_max));
  if (env.mem.lat_min > env.mem.lat_max) env.mem.lat_min = env.mem.lat_max;
  bring_up_all(data_sessions + 4, ts ? 'h70 : 'h60);
  load_template(make_template(rng, 0, 64, 1));
  load_template(make_template(rng, 1, 128, 2));
  env.mac_tx.ready_pct = 100;
  for (int m = 0; m < per_session; m++)
    for (int s = 0; s < data_sessions; s++)
      host_send(s, random_bytes(rng, rng.range(min_len, max_len)));
  env.mac_tx.trace       = {};
  env.mac_tx.trace_start = env.cycle + 1;
  env.mac_tx.tracing     = 1;
  at = env.cycle + 100;
  while (!all_complete() || !peers_settled()) begin
    at += rng.range(150, 400);
    wait_for_slot(at);
    void'(fire(rng, at, data_sessions + rng.range(0, 3), rng.range(0, 1)));
    if (env.cycle > env.mac_tx.trace_start + 2000000) begin
      fail_now("messages not sent after 2,000,000 cycles");
      break;
    end
  end
  env.mac_tx.tracing = 0;
  wait_quiet();

  // the window
  for (int s = 0; s < data_sessions; s++) begin
    if (!env.data_first.exists(s)) begin
      fail_now($sformatf("session %0d sent no data", s));
      continue;
    end
    if (env.data_first[s] > win_lo) win_lo = env.data_first[s];
    if (win_hi < 0 || env.data_last[s] < win_hi) win_hi = env.data_last[s];
  end
  for (longint c = win_lo; c < win_hi; c++) begin
    longint i = c - env.mac_tx.trace_start;
    if (i < 0 || i >= env.mac_tx.trace.size()) continue;
    if (env.mac_tx.trace[i][0]) ready++;
    if (env.mac_tx.trace[i][1]) beats++;
  end
  fill = (ready == 0) ? 0.0 : 100.0 * real'(beats) / real'(ready);
  $display("%s window %0d to %0d (%0d cycles), %0d beats in %0d ready slots, %0d idle cycles inside frames",
           name, win_lo, win_hi, win_hi - win_lo, beats, ready, env.mac_tx.idle_in_frame);
  $display("%s fill %0.1f %%", name, fill);
  if (win_hi - win_lo < 5000)
    fail_now($sformatf("fill window of %0d cycles is too short to measure", win_hi - win_lo));
  else if (fill < 98.0) fail_now($sformatf("fill %0.2f %% is below 98 %%", fill));

  // windows
  if (window > 0) begin
    int     below = 0;
    int     count = 0;
    longint worst_ready = 0;
    longint worst_beats = 0;
    longint worst_lo = -1;
    real    worst = 101.0;
    for (longint lo = win_lo; lo + window <= win_hi; lo += window) begin
      longint r = 0;
      longint b = 0;
      real    part;
      for (longint c = lo; c < lo + window; c++) begin
        longint i = c - env.mac_tx.trace_start;
        if (i < 0 || i >= env.mac_tx.trace.size()) continue;
        if (env.mac_tx.trace[i][0]) r++;
        if (env.mac_tx.trace[i][1]) b++;
      end
      part = (r == 0) ? 0.0 : 100.0 * real'(b) / real'(r);
      count++;
      if (part < 98.0) below++;
      if (part < worst) begin
        worst       = part;
        worst_ready = r;
        worst_beats = b;
        worst_lo    = lo;
      end
    end
    $display("%s worst window of %0d cycles: %0d beats in %0d ready slots (%0.2f %%) from cycle %0d, %0d of %0d windows below 98 %%",
             name, window, worst_beats, worst_ready, worst, worst_lo, below, count);
    if (count == 0) fail_now($sformatf("no window of %0d cycles to measure", window));
    else if (below != 0)
      fail_now($sformatf("%0d of %0d windows of %0d cycles below 98 %%, worst %0d beats in %0d slots (%0.2f %%)",
                         below, count, window, worst_beats, worst_ready, worst));
  end
  final_checks();
endtask

// Receive at line rate: minimum frames (no timestamps, so a pure ACK or a
// 6-byte data segment is 64 bytes with the FCS) spaced as on the wire, with
// runs of ACKs on one session, data spread over every session, host messages
// on sessions 48 to 63 and the delayed-ACK timers running. Sessions 0 to 47
// carry no engine data, so their repeated ACKs are not duplicate ACKs.
task automatic t_rx_linerate();
  otoe_rng rng = new(64'(seed));
  int      count = 10000;
  int      made = 0;
  int      run_session = 0;
  int      run_left = 0;
  int      rx_bytes[int];
  longint  host_at;
  longint  first_cycle = -1;
  int      first_sent;
  int      go_backs = 0;
  int      rx_total = 0;
  void'($value$plusargs("RXFRAMES=%d", count));
  bring_up_all(SESSIONS, 'h60);
  env.mac_rx.line_rate = 1;
  host_at = env.cycle + 20;
  while (made < count) begin
    if (env.cycle >= host_at) begin
      host_send(rng.range(48, 63), random_bytes(rng, rng.range(1, 1460)));
      host_at = env.cycle + rng.range(100, 600);
    end
    while (env.mac_rx.queue.size() < 3 && made < count) begin
      otoe_peer_sess ps;
      otoe_seg       g;
      int            pick = rng.range(0, 99);
      bit            data = 0;
      int            s;
      if (run_left == 0 && pick < 10) begin
        run_session = rng.range(0, 47);
        run_left    = rng.range(8, 32);
      end
      if (run_left > 0) begin
        s = run_session;
        run_left--;
      end else if (pick < 75) begin
        s    = rng.range(0, SESSIONS - 1);
        data = 1;
      end else s = rng.range(0, 47);
      ps = env.peer.by_index(s);
      if (data) begin
        g         = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
        g.payload = random_bytes(rng, 6);
        foreach (g.payload[i]) ps.out.push_back(g.payload[i]);
        if (ps.snd_una == ps.snd_nxt) ps.progress_cycle = env.cycle;
        ps.snd_nxt += 6;
        if (!rx_bytes.exists(s)) rx_bytes[s] = 0;
        rx_bytes[s] += 6;
        env.mac_rx.send(g.build());
      end else begin
        g = env.peer.make(ps, TCP_ACK, env.cycle);
        env.mac_rx.send(g.build(), 0, "dupack");
      end
      if (first_cycle < 0) begin
        first_cycle = env.cycle;
        first_sent  = env.mac_rx.sent;
      end
      made++;
    end
    @(negedge clk);
  end
  `OTOE_WAIT(env.mac_rx.idle(), 1000, "receive queue drained")
  begin
    longint cycles = env.cycle - first_cycle;
    int     frames = env.mac_rx.sent - first_sent;
    real    per = real'(cycles) / real'(frames);
    $display("rx_linerate: %0d frames in %0d cycles, %0.2f cycles a frame (line rate 10.5)",
             frames, cycles, per);
    if (per > 10.6) fail_now($sformatf("receive ran at %0.2f cycles a frame, not line rate", per));
  end
  env.mac_rx.line_rate = 0;
  foreach (rx_bytes[s]) env.add_rx_msg(s, rx_bytes[s]);
  wait_quiet(100000);
  foreach (env.peer.sess[i]) go_backs += env.peer.sess[i].go_backs;
  foreach (env.sess_rx[s]) rx_total += env.sess_rx[s];
  $display("rx_linerate frames %0d received, %0d generated, peer resends %0d", env.mac_rx.sent,
           made, go_backs);
  if (go_backs != 0) fail_now($sformatf("the peer had to resend %0d times", go_backs));
  check_counter(C_RX_FRAMES, env.mac_rx.sent, "RX_FRAMES");
  check_counter(C_RX_PAYLOAD_FULL, 0, "RX_PAYLOAD_FULL");
  check_counter(C_RX_SEGMENTS, rx_total, "RX_SEGMENTS");
  final_checks();
endtask

// The host takes interrupts instead of polling. Count moderation is checked
// exactly with NOP completions, time moderation against its bound, and a
// masked cause must keep irq low.
task automatic t_irq_host();
  otoe_rng   rng = new(64'(seed));
  bit [31:0] v;
  int        rises;
  int        parsed;
  longint    t_b;
  longint    t_rise;
  bring_up(4);
  `OTOE_WAIT(all_complete(), 5000, "bring-up completions")
  env.mem.watch_lo = env.host.rq_base;
  env.mem.watch_hi = env.host.rq_base + 64'(1 << env.host.rq_log);

  // count moderation alone: three records raise the cause
  reg_wr(R_IRQ_MOD_COUNT, 3);
  reg_wr(R_IRQ_MOD_TIME, 0);
  reg_wr(R_IRQ_CAUSE, 32'hF);
  reg_wr(R_IRQ_MASK, 32'h1);
  env.host.irq_mask = 32'h1;
  env.host.irq_mode = 1;
  wait_cycles(20);
  if (tbif.irq) fail_now("irq high with no record since the cause was cleared");
  for (int i = 0; i < 6; i++) begin
    otoe_sq_entry e = env.host.submit(OP_NOP, 0, no_bytes);
    e.exp_status = 0;
  end
  `OTOE_WAIT(all_complete(), 5000, "six NOP completions through interrupts")
  rises = env.host.irq_rises.size();
  parsed = env.host.records.size();
  for (int i = 0; i < 2; i++) begin
    otoe_sq_entry e = env.host.submit(OP_NOP, 0, no_bytes);
    e.exp_status = 0;
  end
  wait_cycles(3000);
  if (env.host.irq_rises.size() != rises)
    fail_now("irq rose after two records with IRQ_MOD_COUNT 3");
  if (env.host.records.size() != parsed) fail_now("records reached the host without an interrupt");
  begin
    otoe_sq_entry e = env.host.submit(OP_NOP, 0, no_bytes);
    e.exp_status = 0;
  end
  `OTOE_WAIT(all_complete(), 5000, "third NOP completion raises irq")
  $display("irq_host: count phase, %0d interrupts for 9 records", env.host.irq_rises.size());

  // time moderation alone: one record, irq after IRQ_MOD_TIME cycles
  reg_wr(R_IRQ_MOD_COUNT, 16'hFFFF);
  reg_wr(R_IRQ_MOD_TIME, 400);
  for (int k = 0; k < 3; k++) begin
    otoe_sq_entry e;
    wait_cycles(200);
    env.mem.watch_b = {};
    rises = env.host.irq_rises.size();
    e = env.host.submit(OP_NOP, 0, no_bytes);
    e.exp_status = 0;
    `OTOE_WAIT(all_complete(), 5000, "NOP completion by the moderation timer")
    if (env.mem.watch_b.size() == 0 || env.host.irq_rises.size() == rises) begin
      fail_now("no record write or no irq in the time phase");
      continue;
    end
    t_b    = env.mem.watch_b[0];
    t_rise = env.host.irq_rises[rises];
    $display("irq_host moderation time: record written at %0d, irq at %0d, %0d cycles", t_b,
             t_rise, t_rise - t_b);
    if (t_rise < t_b + 400 - 1 || t_rise > t_b + 400 + 16)
      fail_now($sformatf("irq %0d cycles after the record, IRQ_MOD_TIME is 400", t_rise - t_b));
  end

  // both, under traffic: messages each way, every record through interrupts
  reg_wr(R_IRQ_MOD_COUNT, 4);
  reg_wr(R_IRQ_MOD_TIME, 1000);
  for (int m = 0; m < 40; m++) host_send(m % 4, random_bytes(rng, rng.range(1, 1448)));
  for (int m = 0; m < 12; m++) begin
    int len = rng.range(1, 2000);
    env.peer.send_data(m % 4, random_bytes(rng, len));
    env.add_rx_msg(m % 4, len);
  end
  wait_quiet(100000);
  $display("irq_host: %0d interrupts taken, %0d with no cause", env.host.irq_taken,
           env.host.irq_spurious);
  if (env.host.irq_spurious != 0)
    fail_now($sformatf("%0d interrupts found no masked cause set", env.host.irq_spurious));

  // masked: records arrive while the mask is clear, and irq stays low
  env.host.irq_mode = 0;
  reg_wr(R_IRQ_MASK, 0);
  reg_wr(R_IRQ_MOD_COUNT, 1);
  for (int m = 0; m < 4; m++) host_send(m, random_bytes(rng, 100));
  for (int c = 0; c < 3000 && !all_complete(); c++) begin
    if (tbif.irq) begin
      fail_now("irq high while IRQ_MASK is zero");
      break;
    end
    @(negedge clk);
  end
  reg_rd(R_IRQ_CAUSE, v);
  if (!v[0]) fail_now($sformatf("IRQ_CAUSE %h: RQ not set by the masked records", v));
  wait_quiet();
  final_checks();
endtask

function automatic int edge_counter(string name);
  case (name)
    "RX_BAD_IP_CSUM": return C_RX_BAD_IP_CSUM;
    "RX_BAD_TCP_CSUM": return C_RX_BAD_TCP_CSUM;
    "RX_MALFORMED": return C_RX_MALFORMED;
    "RX_TO_HOST": return C_RX_TO_HOST;
    default: return -1;
  endcase
endfunction

// Places a case frame at the peer's stream position and fixes its checksums,
// then spoils the one the case names.
function automatic void edge_patch(ref bytes_t f, input int ip_start, input int tcp_start,
                                   input int ts_at, input string checksum, input bit [31:0] seq,
                                   input bit [31:0] ack, input bit [31:0] tsval,
                                   input bit [31:0] tsecr);
  int            ihl = 4 * int'(f[ip_start][3:0]);
  int            total = int'(otoe_get16(f, ip_start + 2));
  int            tcp_len = total - ihl;
  bytes_t        pseudo;
  bit     [15:0] sum;
  for (int i = 0; i < 4; i++) begin
    f[tcp_start+4+i] = seq[31-8*i-:8];
    f[tcp_start+8+i] = ack[31-8*i-:8];
    if (ts_at >= 0) begin
      f[ts_at+i]   = tsval[31-8*i-:8];
      f[ts_at+4+i] = tsecr[31-8*i-:8];
    end
  end
  f[ip_start+10] = 0;
  f[ip_start+11] = 0;
  sum = ~otoe_fold(otoe_sum16(f, ip_start, ihl, 0));
  if (checksum == "bad_ip") sum ^= 16'h0101;
  f[ip_start+10] = sum[15:8];
  f[ip_start+11] = sum[7:0];
  f[tcp_start+16] = 0;
  f[tcp_start+17] = 0;
  for (int i = 0; i < 8; i++) pseudo.push_back(f[ip_start+12+i]);
  otoe_put16(pseudo, 16'd6);
  otoe_put16(pseudo, 16'(tcp_len));
  sum = ~otoe_fold(otoe_sum16(f, tcp_start, tcp_len, otoe_sum16(pseudo, 0, 12, 0)));
  if (checksum == "bad_tcp") sum ^= 16'h0101;
  f[tcp_start+16] = sum[15:8];
  f[tcp_start+17] = sum[7:0];
endfunction

function automatic bit has_raw_record(ref bytes_t f);
  foreach (env.host.records[i]) begin
    otoe_rq_record r = env.host.records[i];
    bit            same = 1;
    if (r.kind != REC_RAW || r.data.size() < f.size()) continue;
    foreach (f[j]) if (r.data[j] != f[j]) same = 0;
    if (same) return 1;
  end
  return 0;
endfunction

// Receive edge cases built with scapy (see dv/tests/cases/top), replayed into
// session 0 while it runs. The effect of each frame on the session is checked
// against the case's verdict, and the counters against the cases that name them.
task automatic t_rx_edge();
  string         path = "dv/tests/cases/top/edge.frames";
  int            fd;
  int            expect_count[int];
  int            count_at_start[int];
  int            delivered = 0;
  int            cases = 0;
  otoe_peer_sess ps;
  void'($value$plusargs("EDGE=%s", path));
  bring_up(1);
  ps               = env.peer.by_index(0);
  ps.hold          = 1;
  env.dupack_ok    = 1;
  env.drops_known  = 0;
  env.edge_mode    = 1;
  begin
    int offsets[4] = '{C_RX_BAD_IP_CSUM, C_RX_BAD_TCP_CSUM, C_RX_MALFORMED, C_RX_TO_HOST};
    foreach (offsets[i]) begin
      bit [31:0] v;
      reg_rd(R_CNT_BASE + 16'(offsets[i]), v);
      count_at_start[offsets[i]]       = v;
      expect_count[offsets[i]] = 0;
    end
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail_now($sformatf("cannot open %s", path));
    return;
  end
  while (!$feof(fd)) begin
    string     text;
    string     name;
    string     effect;
    string     checksum;
    string     counter;
    string     hex;
    int        offset;
    int        ip_start;
    int        tcp_start;
    int        ts_at;
    bytes_t    f;
    bit [31:0] base;
    bit [31:0] tsval;
    int        sent_before;
    int        tx_before;
    int        payload_start;
    int        total;
    if ($fgets(text, fd) == 0) break;
    if (text.len() == 0 || text[0] == "#") continue;
    if ($sscanf(text, "%s %s %d %d %d %d %s %s %s", name, effect, offset, ip_start, tcp_start,
                ts_at, checksum, counter, hex) != 9) begin
      fail_now($sformatf("unparsed case line: %s", text));
      break;
    end
    for (int i = 0; i + 1 < hex.len(); i += 2) begin
      bit [7:0] b;
      void'($sscanf(hex.substr(i, i + 1), "%h", b));
      f.push_back(b);
    end
    cases++;
    `OTOE_WAIT(peers_settled() && env.mac_rx.idle(), 20000, {"session settled before ", name})
    base  = ps.snd_nxt;
    tsval = env.peer.now_ts(env.cycle);
    ps.ts_sent.push_back(tsval);
    edge_patch(f, ip_start, tcp_start, ts_at, checksum, base + 32'(offset), ps.rcv_nxt, tsval,
               ps.ts_recent);
    if (edge_counter(counter) >= 0) expect_count[edge_counter(counter)]++;
    else if (counter != "-") fail_now($sformatf("case %s names counter %s", name, counter));

    // what the peer's stream gains
    total         = int'(otoe_get16(f, ip_start + 2));
    payload_start = tcp_start + 4 * int'(f[tcp_start+12][7:4]);
    if (effect == "deliver") begin
      int len = ip_start + total - payload_start;
      for (int j = -offset; j < len; j++) begin
        ps.out.push_back(f[payload_start+j]);
        delivered++;
      end
      if (len + offset > 0) ps.snd_nxt = base + 32'(len + offset);
    end
    sent_before = env.mac_rx.sent;
    tx_before   = count_of(env.sess_frames, 0);
    env.mac_rx.send(f, 0, "edge");
    `OTOE_WAIT(env.mac_rx.sent > sent_before, 1000, {"case frame sent: ", name})
    case (effect)
      "deliver": `OTOE_WAIT(peers_settled(), 5000, {"delivered case acknowledged: ", name})
      "answer": begin
        `OTOE_WAIT(count_of(env.sess_frames, 0) > tx_before, 100, {"duplicate ACK for ", name})
        if (env.last_ack.exists(0) && env.last_ack[0] != base)
          fail_now($sformatf("case %s answered with ACK %0d, expected %0d", name, env.last_ack[0],
                             base));
      end
      "raw": `OTOE_WAIT(has_raw_record(f), 5000, {"raw record of ", name})
      "drop", "old": wait_cycles(200);
      default: fail_now($sformatf("case %s has effect %s", name, effect));
    endcase
    if ((effect == "drop" || effect == "raw") && count_of(env.sess_frames, 0) != tx_before)
      fail_now($sformatf("case %s (%s) was answered", name, effect));
    $display("rx_edge case %s: %s", name, effect);
  end
  $fclose(fd);
  if (cases == 0) fail_now("no edge case read");
  env.add_rx_msg(0, delivered);
  wait_quiet();
  foreach (count_at_start[o]) begin
    bit [31:0] v;
    reg_rd(R_CNT_BASE + 16'(o), v);
    if (v - count_at_start[o] != 32'(expect_count[o]))
      fail_now($sformatf("counter at %h rose by %0d over the cases, expected %0d",
                         R_CNT_BASE + 16'(o), v - count_at_start[o], expect_count[o]));
  end
  $display("rx_edge: %0d cases, %0d bytes delivered", cases, delivered);
  final_checks();
endtask
