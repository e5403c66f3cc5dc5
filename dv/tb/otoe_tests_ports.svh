// Port-level tests of the decision window, ABORT, the receive ring order, window scale,
// initial window, RSTs for CLOSED and per-frame ACK numbers

localparam bit [15:0] R_SESS_ST_CWND = 16'h0154;

// Open without the option checks of open_session
task automatic port_open(int s, bit [31:0] iss, int limit = 40000);
  otoe_sq_entry  e = env.host.submit(OP_OPEN, s, no_bytes, iss);
  otoe_peer_sess ps = env.peer.by_index(s);
  e.exp_status = 0;
  `OTOE_WAIT(has_event(s, 1) && ps.state == PEER_ESTABLISHED, limit, $sformatf(
             "ESTABLISHED event of session %0d", s))
  env.trig.ms[s].established = 1;
  env.trig.ms[s].iss         = iss;
endtask

// Status read, then one SESS_ST register
task automatic sess_status(int s, bit [15:0] addr, output bit [31:0] v);
  int state;
  read_state(s, state);
  reg_rd(addr, v);
endtask

// Commit, then abort at every beat
task automatic t_fp_commit_abort();
  otoe_rng rng = new(64'(seed));
  otoe_tpl p;
  int      beats;
  int      cases = 0;
  bring_up(1);
  p = make_template(rng, 0, 64, 0);
  load_template(p);
  beats = (env.trig.payload_offset + p.len + 7) / 8;

  // pass 0 with tready high, pass 1 with backpressure
  for (int pass = 0; pass < 2; pass++) begin
    env.mac_tx.ready_pct = pass == 0 ? 100 : 70;
    for (int off = -1; off < beats; off++) begin
      otoe_trig t;
      longint   at;
      `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle port")
      wait_cycles(rng.range(2, 10));
      at = env.cycle + 2;
      t = env.trig.trigger(at, 0, 0);
      t.expect_reason = 0;
      env.trig.decide(t, at + 1, 1);
      env.trig.decide(t, at + 3 + off, 0);
      `OTOE_WAIT(t.outcome_seen, 3000, "outcome of a commit and abort")
      cases++;
      if (!t.outcome_seen) continue;
      if (t.status != 1)
        fail_now($sformatf(
                 "commit in %0d, abort in %0d (trigger %0d, pass %0d): status %0d, expected 1",
                 at + 1, at + 3 + off, at, pass, t.status));
      if (t.frame != null && !t.frame.bad)
        fail_now($sformatf("commit then abort in %0d (trigger %0d): frame sent whole", at + 3 + off, at));
      if (pass == 0 && off < 0) begin
        if (t.frame != null)
          fail_now($sformatf("abort in %0d before the first beat (trigger %0d): frame sent", at + 2, at));
        if (t.seq != 0)
          fail_now($sformatf("abort before the first beat (trigger %0d): outcome seq %0d", at, t.seq));
        if (t.outcome_cycle < at + 3 || t.outcome_cycle > at + 4)
          fail_now($sformatf("abort in %0d before the first beat: outcome in %0d", at + 2,
                             t.outcome_cycle));
      end

      // a committed order in between keeps the stream non-empty
      if (off % 4 == 0) begin
        otoe_trig c;
        `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle port")
        c = fire(rng, env.cycle + 2, 0, 0);
        c.expect_reason = 0;
      end
    end
  end
  env.mac_tx.ready_pct = 100;
  wait_quiet();
  $display("fp_commit_abort: %0d commit and abort cases", cases);
  final_checks();
endtask

// ABORT of a session whose SEND waits for the window (by_cwnd 0) or for cwnd
// with a silent peer (by_cwnd 1)
localparam int ABORT_FETCH = 600;

task automatic abort_waiting(otoe_rng rng, int s, bit by_cwnd);
  otoe_peer_sess        ps = env.peer.by_index(s);
  otoe_sq_entry         sends[$];
  otoe_sq_entry         e;
  otoe_life_seen        r;
  bit            [31:0] nxt;
  bit            [31:0] rcv;
  longint               c0;
  longint               bound;
  string                what = by_cwnd ? "cwnd, silent peer" : "zero window";
  if (!by_cwnd) begin
    ps.zero_window = 1;
    env.peer.send_ack(ps, env.cycle);
    wait_cycles(300);
    sends.push_back(env.host.submit(OP_SEND, s, random_bytes(rng, 100)));
  end else begin
    env.loss_mode      = 1;
    env.peer.loss_mode = 1;
    env.peer.ack_hold  = 1;
    for (int k = 0; k < 4; k++) sends.push_back(env.host.submit(OP_SEND, s, random_bytes(rng, 1448)));
    sends.push_back(env.host.submit(OP_SEND, s, random_bytes(rng, 100)));
  end
  wait_cycles(1500);
  if (by_cwnd) begin
    for (int k = 0; k < 3; k++) begin
      sends[k].exp_status = 0;
      if (sends[k].completions == 0)
        fail_now($sformatf("%s: SEND %0d of the initial window not complete", what, k));
    end
  end
  `OTOE_WAIT(ps.rcv_nxt == env.trig.ms[s].wire_nxt, 3000, "sent data at the peer")
  nxt = ps.rcv_nxt;
  rcv = ps.snd_nxt;
  lm.abort_waiting(s, env.host.entries);
  e = host_cmd(OP_ABORT, s);
  env.aborted[s] = 1;
  c0 = env.cycle;
  bound = SESSIONS + 18 + ABORT_FETCH;
  `OTOE_WAIT(e.completions != 0, bound, $sformatf("%s: ABORT completion", what))
  if (e.completions == 0)
    fail_now($sformatf("%s: ABORT of session %0d submitted in %0d has no completion after %0d cycles",
                       what, s, c0, bound));
  `OTOE_WAIT(seen_after(s, c0, TCP_RST) != null, 2000, $sformatf("%s: RST of the ABORT", what))
  r = seen_after(s, c0, TCP_RST);
  check_rst(r, nxt, rcv, TCP_RST | TCP_ACK, {what, ": ABORT"});
  `OTOE_WAIT(sends[$].completions != 0, 2000, $sformatf("%s: completion of the waiting SEND", what))
  foreach (sends[k])
    if (sends[k].exp_status == 1 && sends[k].completions != 0 && sends[k].status != 1)
      fail_now($sformatf("%s: SEND %0d waiting at the ABORT completed with status %0d, expected 1",
                         what, k, sends[k].status));
  ps.zero_window    = 0;
  env.peer.ack_hold = 0;
  peer_forget(s);
  wait_cycles(500);
  check_state(s, {what, ": after ABORT"});
endtask

task automatic t_abort_behind_send();
  otoe_rng rng = new(64'(seed));
  life_port();
  config_session(0);
  config_session(1);
  env.rst_expected[0] = 1;
  env.rst_expected[1] = 1;
  life_open(0, 32'h3131_0101);
  life_open(1, 32'h3232_0202);
  host_send(0, random_bytes(rng, 300));
  host_send(1, random_bytes(rng, 300));
  life_quiet();
  abort_waiting(rng, 0, 0);
  abort_waiting(rng, 1, 1);
  life_final();
endtask

// 48 peer FINs while the receive ring is off
task automatic t_rx_fin_flood();
  int       n = 48;
  int       missing = 0;
  string    which = "";
  life_port();
  for (int s = 0; s < n; s++) config_session(s);
  for (int s = 0; s < n; s++) life_open(s, 32'h4000_0101 + 32'h0101_0000 * s);
  life_quiet();

  reg_wr(R_DMA_CTRL, 1);
  wait_cycles(200);
  for (int s = 0; s < n; s++) begin
    life.close(s);
    void'(lm.apply(s, CAUSE_PEER_FIN));
  end
  begin
    longint wait_end = env.cycle + 40000;
    bit     all = 0;
    while (!all && env.cycle < wait_end) begin
      all = 1;
      for (int s = 0; s < n; s++) begin
        otoe_life_sess l = life.get(s);
        if (!l.fin_out || env.peer.by_index(s).snd_una != l.fin_out_seq + 1) all = 0;
      end
      if (!all) @(negedge clk);
    end
    if (!all) fail_now("time-out waiting for the engine's ACKs of 48 FINs");
  end
  wait_cycles(500);
  for (int s = 0; s < n; s++) check_state(s, "after the peer's FIN, ring off");

  reg_wr(R_DMA_CTRL, 3);
  wait_cycles(20000);
  for (int s = 0; s < n; s++)
    if (event_count(s, EV_PEER_CLOSED) != 1) begin
      missing++;
      if (missing <= 16) which = {which, $sformatf(" %0d", s)};
    end
  if (missing != 0)
    fail_now($sformatf("%0d of %0d peer-closed records, none for sessions%s", n - missing, n, which));
  check_counter(C_RQ_DROP, 0, "RQ_DROP");
  life_final();
endtask

// Receive-ring records of session s against the model's order
task automatic check_record_order(int s, string what, int bytes);
  int kinds[$];
  int codes[$];
  int got = 0;
  string why;
  foreach (env.host.records[i]) begin
    otoe_rq_record r = env.host.records[i];
    if (r.session != s || r.kind == REC_COMPLETION || r.kind == REC_PAD) continue;
    kinds.push_back(r.kind);
    codes.push_back(r.code);
    if (r.kind == REC_MESSAGE) got += r.data.size();
  end
  why = lm.record_order(kinds, codes);
  if (why != "") begin
    string seq = "";
    foreach (kinds[i]) seq = {seq, kinds[i] == REC_MESSAGE ? " M" : $sformatf(" E%0d", codes[i])};
    fail_now($sformatf("%s: session %0d records [%s ]: %s", what, s, seq, why));
  end
  if (got != bytes)
    fail_now($sformatf("%s: session %0d MESSAGE records hold %0d bytes, the peer sent %0d", what, s,
                       got, bytes));
endtask

function automatic bit peer_all_acked(int s, bit fin);
  otoe_peer_sess ps = env.peer.by_index(s);
  otoe_life_sess l = life.get(s);
  if (fin) return l.fin_out && ps.snd_una == l.fin_out_seq + 1;
  return ps.snd_una == ps.iss + 1 + 32'(ps.out.size());
endfunction

// Peer FINs while the receive ring is off and its frame queue is full, with
// one session aborted, reopened and closed by its new peer before the ring
// runs again. Every peer-closed record must reach the ring in its place.
localparam int STALL_SESSIONS = 8;
localparam int STALL_SEGMENTS = 32;

function automatic bit peer_fin_acked(int s);
  otoe_life_sess l = life.get(s);
  return l.fin_out && env.peer.by_index(s).snd_una == l.fin_out_seq + 1;
endfunction

// Event records of session s, and the model's count
function automatic bit events_in(int s);
  int n = 0;
  foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_EVENT && env.host.records[i].session == s) n++;
  return n >= (lm.events.exists(s) ? lm.events[s].size() : 0);
endfunction

// Event codes of session s in ring order
function automatic string event_list(int s);
  string list = "";
  foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_EVENT && env.host.records[i].session == s)
      list = {list, $sformatf(" %0d", env.host.records[i].code)};
  return list;
endfunction

task automatic t_fin_reopen_stall();
  otoe_rng              rng = new(64'(seed));
  int                   sent[int];
  otoe_peer_sess        ps;
  otoe_sq_entry         ab;
  otoe_sq_entry         op;
  bit            [31:0] nxt;
  bit            [31:0] rcv;
  bit            [31:0] iss = 32'h4A4A_0101;
  longint               c0;
  life_port();
  for (int s = 0; s < STALL_SESSIONS; s++) config_session(s);
  for (int s = 0; s < STALL_SESSIONS; s++) begin
    life_open(s, s == 0 ? iss : 32'h4B00_0101 + 32'h0101_0000 * s);
    sent[s] = 0;
  end
  env.rst_expected[0] = 1;
  life_quiet();
  reg_wr(R_DMA_CTRL, 1);
  wait_cycles(100);

  // 32 short segments of sessions 1 to 7 fill the frame queue
  for (int k = 0; k < STALL_SEGMENTS; k++) begin
    int s = 1 + k % (STALL_SESSIONS - 1);
    sent[s] += peer_bytes(rng, s, 16);
    wait_cycles(40);
  end
  begin
    longint limit = env.cycle + 10000;
    bit     all = 0;
    while (!all && env.cycle < limit) begin
      @(negedge clk);
      all = 1;
      for (int s = 1; s < STALL_SESSIONS; s++) if (!peer_all_acked(s, 0)) all = 0;
    end
    if (!all) begin
      fail_now("the engine did not acknowledge the 32 segments with the ring off");
      return;
    end
  end

  // a FIN from every peer, 30 cycles apart
  for (int s = 0; s < STALL_SESSIONS; s++) begin
    life.close(s);
    void'(lm.apply(s, CAUSE_PEER_FIN));
    wait_cycles(30);
  end
  begin
    longint limit = env.cycle + 20000;
    bit     all = 0;
    while (!all && env.cycle < limit) begin
      @(negedge clk);
      all = 1;
      for (int s = 0; s < STALL_SESSIONS; s++) if (!peer_fin_acked(s)) all = 0;
    end
    if (!all) begin
      string which = "";
      for (int s = 0; s < STALL_SESSIONS; s++) if (!peer_fin_acked(s)) which = {which, $sformatf(" %0d", s)};
      fail_now($sformatf("no ACK of the peer's FIN on sessions%s with the ring off", which));
      return;
    end
  end

  // ABORT and OPEN of session 0
  ps  = env.peer.by_index(0);
  nxt = ps.rcv_nxt;
  rcv = ps.snd_nxt;
  c0  = env.cycle;
  ab  = host_cmd(OP_ABORT, 0);
  env.aborted[0] = 1;
  `OTOE_WAIT(ps.state == PEER_CLOSED, 10000, "the ABORT's RST at the peer of session 0")
  check_rst(seen_after(0, c0, TCP_RST), nxt, rcv, TCP_RST | TCP_ACK, "ABORT of session 0");
  void'(life.relisten(env.peer, 0));
  env.trig.ms[0] = new();
  env.trig.ms[0].configured = 1;
  env.aborted.delete(0);
  iss = iss + 32'h0555_0000;
  op  = host_cmd(OP_OPEN, 0, iss);
  void'(lm.apply(0, CAUSE_SYNACK));
  ps = env.peer.by_index(0);
  `OTOE_WAIT(ps.state == PEER_ESTABLISHED, 20000, "handshake of the reopened session 0")
  if (ps.irs != iss) fail_now($sformatf("reopened session 0 SYN seq %0d, ISS %0d", ps.irs, iss));
  env.trig.ms[0].established = 1;
  env.trig.ms[0].iss         = iss;

  // the new peer closes
  wait_cycles(500);
  life.close(0);
  void'(lm.apply(0, CAUSE_PEER_FIN));
  `OTOE_WAIT(peer_fin_acked(0), 10000, "ACK of the second FIN of session 0")
  wait_cycles(500);
  for (int s = 0; s < STALL_SESSIONS; s++) check_state(s, "ring off, after the FINs");

  // the ring runs again
  reg_wr(R_DMA_CTRL, 3);
  `OTOE_WAIT(ab.completions != 0 && op.completions != 0 && events_in(0), 40000, "records of session 0")
  for (int s = 1; s < STALL_SESSIONS; s++)
    wait_event(s, EV_PEER_CLOSED, 20000, $sformatf("peer-closed record of session %0d", s));
  `OTOE_WAIT(rx_all_delivered(), 20000, "MESSAGE records")
  if (event_list(0) != " 1 6 1 6")
    fail_now($sformatf("session 0 events [%s ], expected [ 1 6 1 6 ] (first connection, peer closed, reopen, peer closed)",
                       event_list(0)));
  for (int s = 1; s < STALL_SESSIONS; s++) begin
    if (event_count(s, EV_PEER_CLOSED) != 1)
      fail_now($sformatf("session %0d has %0d peer-closed records, expected 1", s,
                         event_count(s, EV_PEER_CLOSED)));
    check_record_order(s, "ring off", sent[s]);
  end
  check_counter(C_RQ_DROP, 0, "RQ_DROP");
  check_counter(C_RX_RING_DROP, 0, "RX_RING_DROP");
  life_final();
endtask

// Waits until every session in the list has its data, and with fin its FIN,
// acknowledged. Returns the sessions still waiting.
task automatic wait_peer_acked(int list[$], bit fin, int limit, output string waiting);
  longint end_at = env.cycle + limit;
  do begin
    waiting = "";
    foreach (list[i]) if (!(fin ? peer_fin_acked(list[i]) : peer_all_acked(list[i], 0)))
      waiting = {waiting, $sformatf(" %0d", list[i])};
    if (waiting != "") @(negedge clk);
  end while (waiting != "" && env.cycle < end_at);
endtask

// ABORT of a connection the peer has closed, its RST, and a new OPEN with the
// ring running
task automatic stall_reopen(int s, bit [31:0] iss);
  otoe_peer_sess ps = env.peer.by_index(s);
  otoe_sq_entry  e;
  void'(host_cmd(OP_ABORT, s));
  env.aborted[s] = 1;
  `OTOE_WAIT(ps.state == PEER_CLOSED, 10000, $sformatf("the ABORT's RST at the peer of session %0d", s))
  wait_cycles(300);
  retire_connection(s);
  env.aborted.delete(s);
  e = host_cmd(OP_OPEN, s, iss);
  void'(lm.apply(s, CAUSE_SYNACK));
  `OTOE_WAIT(has_event(s, EV_ESTABLISHED) && env.peer.by_index(s).state == PEER_ESTABLISHED, 20000,
             $sformatf("reopen of session %0d", s))
  env.trig.ms[s].established = 1;
  env.trig.ms[s].iss         = iss;
endtask

// Rounds of fin_reopen_stall with random choices. In each round the ring is
// off while the peers send 0 to 32 segments of 1 to 400 bytes, a random set
// of peers closes, 0 to 60 cycles apart, and one of them is reset (ABORT or
// an RST from the peer), reopened and closed again by its new peer. One
// reopen a round is the most the ring allows, because its ending record,
// the OPEN's completion and event 1 wait in the event queue, and a fourth
// would hold the next OPEN back until the ring runs.
task automatic t_fin_reopen_stall_rand();
  otoe_rng rng = new(64'(seed));
  int      rounds = 6;
  int      reopens = 0;
  int      fins = 0;
  int      segments = 0;
  bit [31:0] iss[int];
  bit        carried[int];
  life_port();
  for (int s = 0; s < STALL_SESSIONS; s++) config_session(s);
  for (int s = 0; s < STALL_SESSIONS; s++) begin
    iss[s]     = 32'h4C00_0101 + 32'h0101_0000 * s;
    carried[s] = 0;
    life_open(s, iss[s]);
    env.rst_expected[s] = 1;
  end
  life_quiet();

  for (int r = 0; r < rounds; r++) begin
    int            closing[$];
    int            others[$];
    int            data_sessions[$];
    int            n = rng.range(0, STALL_SESSIONS - 1);
    int            again;
    bit            by_rst = rng.chance(50);
    string         waiting;
    string         what = $sformatf("round %0d", r);
    otoe_peer_sess ps;

    // A random set of closing sessions, led by the one to be reopened. That
    // one is taken from the sessions whose connection has carried no data,
    // because the data check of a connection needs its peer, which the reopen
    // replaces before the ring runs.
    for (int s = 0; s < STALL_SESSIONS; s++) if (!carried[s]) others.push_back(s);
    again = others[rng.range(0, others.size() - 1)];
    others = {};
    for (int s = 0; s < STALL_SESSIONS; s++) if (s != again) others.push_back(s);
    others.shuffle();
    closing.push_back(again);
    for (int k = 0; k < n; k++) closing.push_back(others.pop_front());
    for (int s = 0; s < STALL_SESSIONS; s++) if (s != again) data_sessions.push_back(s);
    reg_wr(R_DMA_CTRL, 1);
    wait_cycles(rng.range(0, 200));

    // data from the others, at most the frame queue's 32 frames
    begin
      int count = rng.range(0, 32);
      for (int k = 0; k < count; k++) begin
        int s = data_sessions[rng.range(0, data_sessions.size() - 1)];
        void'(peer_bytes(rng, s, rng.range(1, 400)));
        carried[s] = 1;
        wait_cycles(rng.range(20, 60));
      end
      segments += count;
    end
    wait_peer_acked(data_sessions, 0, 20000, waiting);
    if (waiting != "") begin
      fail_now($sformatf("%s: data of sessions%s not acknowledged with the ring off", what, waiting));
      return;
    end

    // FINs in random order
    closing.shuffle();
    foreach (closing[i]) begin
      life.close(closing[i]);
      void'(lm.apply(closing[i], CAUSE_PEER_FIN));
      wait_cycles(rng.range(0, 60));
    end
    fins += closing.size();
    wait_peer_acked(closing, 1, 20000, waiting);
    if (waiting != "") begin
      fail_now($sformatf("%s: FINs of sessions%s not acknowledged with the ring off", what, waiting));
      return;
    end

    // one session reset, reopened and closed again
    ps = env.peer.by_index(again);
    if (by_rst) begin
      longint done;
      peer_rst(again, ps.snd_nxt, TCP_RST | TCP_ACK, done);
      peer_forget(again);
      void'(lm.apply(again, CAUSE_RST_EXACT));
      env.trig.ms[again].established = 0;
    end else begin
      longint c0 = env.cycle;
      bit [31:0] nxt = ps.rcv_nxt;
      bit [31:0] rcv = ps.snd_nxt;
      void'(host_cmd(OP_ABORT, again));
      `OTOE_WAIT(ps.state == PEER_CLOSED, 10000, $sformatf("%s: the ABORT's RST", what))
      check_rst(seen_after(again, c0, TCP_RST), nxt, rcv, TCP_RST | TCP_ACK, {what, ": ABORT"});
    end
    wait_cycles(rng.range(0, 100));
    void'(life.relisten(env.peer, again));
    env.trig.ms[again] = new();
    env.trig.ms[again].configured = 1;
    iss[again] += 32'h0555_0000;
    void'(host_cmd(OP_OPEN, again, iss[again]));
    void'(lm.apply(again, CAUSE_SYNACK));
    ps = env.peer.by_index(again);
    `OTOE_WAIT(ps.state == PEER_ESTABLISHED, 20000, $sformatf("%s: handshake of the reopened session %0d", what, again))
    env.trig.ms[again].established = 1;
    env.trig.ms[again].iss         = iss[again];
    reopens++;
    wait_cycles(rng.range(0, 600));
    life.close(again);
    void'(lm.apply(again, CAUSE_PEER_FIN));
    `OTOE_WAIT(peer_fin_acked(again), 10000, $sformatf("%s: ACK of the second FIN of session %0d", what, again))
    fins++;
    wait_cycles(rng.range(0, 300));
    for (int s = 0; s < STALL_SESSIONS; s++) check_state(s, {what, ", ring off"});

    // the ring runs again, and every session's records come in order
    reg_wr(R_DMA_CTRL, 3);
    `OTOE_WAIT(all_complete() && rx_all_delivered(), 40000, {what, ": records after the ring ran again"})
    for (int s = 0; s < STALL_SESSIONS; s++)
      `OTOE_WAIT(events_in(s), 20000, $sformatf("%s: event records of session %0d", what, s))
    begin
      string list = "";
      foreach (closing[i]) list = {list, $sformatf(" %0d", closing[i])};
      otoe_log::info($sformatf("%s: sessions%s closed, session %0d %s and reopened, its events:%s", what,
                               list, again, by_rst ? "reset by the peer" : "aborted", event_list(again)));
    end
    for (int s = 0; s < STALL_SESSIONS; s++) check_events(s);

    // every closed session back to ESTABLISHED
    foreach (closing[i]) begin
      iss[closing[i]] += 32'h0333_0000;
      stall_reopen(closing[i], iss[closing[i]]);
      carried[closing[i]] = 0;
    end
    life_quiet();
  end
  $display("fin_reopen_stall_rand: %0d rounds, %0d peer segments, %0d FINs, %0d reopens with the ring off",
           rounds, segments, fins, reopens);
  check_counter(C_RQ_DROP, 0, "RQ_DROP");
  check_counter(C_RX_RING_DROP, 0, "RX_RING_DROP");
  life_final();
endtask

// The end event of a connection behind its data and peer-closed records
task automatic t_event_order();
  otoe_rng rng = new(64'(seed));
  life_port();
  for (int s = 0; s < 3; s++) config_session(s);
  for (int s = 0; s < 3; s++) life_open(s, 32'h5000_0101 + 32'h0202_0000 * s);
  life_quiet();

  // ring off: data and FIN, CLOSE, LAST_ACK, CLOSED
  reg_wr(R_DMA_CTRL, 1);
  void'(peer_bytes(rng, 0, 2000));
  life.close(0);
  void'(lm.apply(0, CAUSE_PEER_FIN));
  `OTOE_WAIT(peer_all_acked(0, 1), 20000, "ACK of session 0 data and FIN")
  void'(host_cmd(OP_CLOSE, 0));
  void'(lm.apply(0, CAUSE_FIN_ACKED));
  `OTOE_WAIT(life.get(0).fin_in, 20000, "FIN of session 0")
  wait_cycles(3000);
  check_state(0, "ring off, after LAST_ACK");
  reg_wr(R_DMA_CTRL, 3);
  wait_event(0, EV_CLOSED, 20000, "closed event of session 0");
  `OTOE_WAIT(rx_all_delivered(), 20000, "session 0 data records")
  check_record_order(0, "ring off", 2000);

  // ring on, a host that stops reading it
  env.host.hold_polls();
  void'(peer_bytes(rng, 1, 9000));
  life.close(1);
  void'(lm.apply(1, CAUSE_PEER_FIN));
  `OTOE_WAIT(peer_all_acked(1, 1), 40000, "ACK of session 1 data and FIN")
  void'(host_cmd(OP_CLOSE, 1));
  void'(lm.apply(1, CAUSE_FIN_ACKED));
  `OTOE_WAIT(life.get(1).fin_in, 20000, "FIN of session 1")
  wait_cycles(3000);
  env.host.release_polls(env.cycle);
  wait_event(1, EV_CLOSED, 20000, "closed event of session 1");
  `OTOE_WAIT(rx_all_delivered(), 20000, "session 1 data records")
  check_record_order(1, "slow reader", 9000);

  // ring off: data, then the peer's RST
  begin
    longint done;
    reg_wr(R_DMA_CTRL, 1);
    void'(peer_bytes(rng, 2, 2000));
    `OTOE_WAIT(peer_all_acked(2, 0), 20000, "ACK of session 2 data")
    peer_rst(2, env.peer.by_index(2).snd_nxt, TCP_RST | TCP_ACK, done);
    peer_forget(2);
    void'(lm.apply(2, CAUSE_RST_EXACT));
    env.trig.ms[2].established = 0;
    env.aborted[2] = 1;
    wait_cycles(3000);
    reg_wr(R_DMA_CTRL, 3);
    wait_event(2, EV_RESET, 20000, "reset event of session 2");
    `OTOE_WAIT(rx_all_delivered(), 20000, "session 2 data records")
    check_record_order(2, "RST with data queued", 2000);
  end
  life_final();
endtask

// RCV_WSCALE changed between two commits while every session is CLOSED
task automatic t_wscale_change();
  otoe_rng   rng = new(64'(seed));
  int        wnd = 1 << 20;
  int        checked = 0;
  longint    c0;
  reset_engine();
  init_port(0);
  init_rings();
  config_session(0);
  reg_wr(R_RCV_WSCALE, 9);
  reg_wr(R_RCV_WND, wnd);
  config_session(1);
  c0 = env.cycle;
  port_open(0, 32'h6060_0101);
  port_open(1, 32'h6161_0202);
  for (int s = 0; s < 2; s++) begin
    otoe_peer_sess ps = env.peer.by_index(s);
    if (!ps.ws_on || ps.engine_ws != 9)
      fail_now($sformatf("session %0d SYN offers window scale %0d (option %0d), RCV_WSCALE is 9", s,
                         ps.engine_ws, ps.ws_on));
  end

  for (int s = 0; s < 2; s++) begin
    host_send(s, random_bytes(rng, 500));
    void'(peer_bytes(rng, s, 6000));
  end
  wait_quiet();

  // every segment after the SYN, as the peer scales it
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec    rec = env.tx_hist[i];
    otoe_seg       g = new();
    otoe_peer_sess ps;
    if (rec.session < 0 || rec.session > 1 || rec.f.bad || rec.f.present[0] < c0) continue;
    if (!g.parse(rec.f.bytes) || (g.flags & (TCP_SYN | TCP_RST))) continue;
    ps = env.peer.by_index(rec.session);
    checked++;
    if ((int'(g.window) << ps.engine_ws) != wnd)
      fail_now($sformatf(
               "session %0d frame %0d: window field %0d, scaled by the offered %0d gives %0d, RCV_WND %0d",
               rec.session, rec.f.index, g.window, ps.engine_ws, int'(g.window) << ps.engine_ws, wnd));
  end
  if (checked == 0) fail_now("no segment after the SYNs to check the window of");
  $display("wscale_change: %0d windows checked", checked);
  final_checks();
endtask

// Initial window after a clean handshake and after a lost SYN or SYN-ACK
task automatic first_flight(otoe_rng rng, int s, int mss, int lost, bit [31:0] iss);
  int            smss;
  int            bound;
  int            seg_bound;
  int            plan[$];
  int            bytes = 0;
  int            segs = 0;
  bit     [31:0] cwnd;
  longint        c0;
  string         what;
  otoe_peer_sess ps;
  `OTOE_WAIT(peers_settled() && all_complete(), 20000, "quiet before an open")
  config_session(s, mss);
  if (lost == 1) env.to_peer.drop_next = 1;
  if (lost == 2) env.to_engine.drop_next = 1;
  port_open(s, iss);
  ps = env.peer.by_index(s);
  smss = (ps.mss_offer < mss ? ps.mss_offer : mss) - (ps.ts_on ? 12 : 0);
  bound = otoe_initial_window(smss, lost != 0);
  seg_bound = otoe_initial_segments(smss, lost != 0);
  what = $sformatf("session %0d (SMSS %0d)", s, smss);
  if (lost == 1) what = {what, " after a lost SYN"};
  if (lost == 2) what = {what, " after a lost SYN-ACK"};
  sess_status(s, R_SESS_ST_CWND, cwnd);
  if (int'(cwnd) > bound)
    fail_now($sformatf("%s: CWND reads %0d after the handshake, RFC 5681 allows %0d", what, cwnd, bound));

  // messages that fill the window and then one more that fits any larger one
  if (lost != 0) plan = '{smss, 1000};
  else begin
    for (int k = 0; k < seg_bound; k++) plan.push_back(smss);
    plan.push_back(30);
  end
  env.peer.ack_hold = 1;
  c0 = env.cycle;
  foreach (plan[k]) host_send(s, random_bytes(rng, plan[k]));
  wait_cycles(2000);
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec rec = env.tx_hist[i];
    if (rec.session != s || rec.f.bad || rec.f.present[0] < c0 || rec.len == 0 || rec.resend) continue;
    bytes += rec.len;
    segs++;
  end
  if (bytes > bound || segs > seg_bound)
    fail_now($sformatf("%s: first flight of %0d bytes in %0d segments, RFC 5681 allows %0d in %0d",
                       what, bytes, segs, bound, seg_bound));
  if (bytes == 0) fail_now($sformatf("%s: nothing sent in the first flight", what));
  $display("init_window: %s CWND %0d, first flight %0d bytes in %0d segments, bound %0d", what,
           cwnd, bytes, segs, bound);
  env.peer.ack_hold = 0;
  wait_quiet();
endtask

task automatic t_init_window();
  otoe_rng rng = new(64'(seed));
  reset_engine();
  init_port();
  init_rings();
  // No RTO in the 2,000 cycles of a first flight
  reg_wr(R_RTO_MIN, 200);
  first_flight(rng, 0, 1250, 0, 32'h7070_0101);
  first_flight(rng, 1, 1460, 0, 32'h7171_0202);
  first_flight(rng, 2, 1460, 1, 32'h7272_0303);
  first_flight(rng, 3, 1460, 2, 32'h7373_0404);
  final_checks();
endtask

// Two ACK segments to a session in CLOSED, gap cycles apart
task automatic t_rst_closed_last();
  otoe_rng rng = new(64'(seed));
  int      s = 0;
  life_port();
  config_session(s);
  // The RSTs answer numbers outside any connection, so they go to the pcap
  // check as injected segments rather than as expected RSTs.
  for (int gap = 0; gap <= 20; gap++) begin
    otoe_seg              g1;
    otoe_seg              g2;
    otoe_rx_item          it1;
    otoe_rx_item          it2;
    otoe_life_sess        l = life.get(s);
    bit            [31:0] seq;
    bit            [31:0] ack;
    bit            [ 7:0] flags;
    bit                   found = 0;
    string                seen = "";
    int                   idle;
    `OTOE_WAIT(env.mac_rx.idle() && env.to_engine.items.size() == 0, 5000, "idle receive port")
    wait_cycles(50);
    g1 = life.craft(env.peer, s, TCP_ACK, env.cycle);
    g1.seq = rng.next32();
    g1.ack = rng.next32();
    g2 = life.craft(env.peer, s, TCP_ACK, env.cycle);
    g2.seq = rng.next32();
    g2.ack = rng.next32();
    if (rng.chance(50)) g2.payload = random_bytes(rng, rng.range(1, 40));
    env.mac_rx.gap_fixed = gap;
    it1 = inject(g1);
    it2 = inject(g2);
    `OTOE_WAIT(it2.end_cycle >= 0, 2000, "second segment sent")
    env.mac_rx.gap_fixed = -1;
    idle = int'(it2.end_cycle - (it2.bytes.size() + 7) / 8 + 1 - it1.end_cycle - 1);
    if (idle != gap) fail_now($sformatf("test bug: %0d idle cycles between the segments, wanted %0d", idle, gap));
    wait_cycles(600);
    lm.rst_reply(g2, seq, ack, flags);
    foreach (l.seen[i]) begin
      otoe_life_seen v = l.seen[i];
      if (v.cycle <= it1.end_cycle || !(v.flags & TCP_RST)) continue;
      seen = {seen, $sformatf(" (seq %0d ack %0d)", v.seq, v.ack)};
      if (v.seq == seq && v.ack == ack && v.flags == flags && v.len == 0) found = 1;
    end
    if (!found)
      fail_now($sformatf(
               "gap %0d: no RST for the last segment (seq %0d ack %0d len %0d), expected seq %0d ack %0d; RSTs seen:%s",
               gap, g2.seq, g2.ack, g2.payload.size(), seq, ack, seen == "" ? " none" : seen));
  end
  life_final();
endtask

// Two pure ACKs with the same SEG.SEQ and different SEG.ACK to a session
// that answers with RSTs (CLOSED, or SYN_SENT with a bad ACK), the second's
// first beat gap idle cycles after the first's last beat. The last RST must
// answer the second segment, and every RST must answer one of the two, once.
// What is wrong goes back in last_wrong and other_wrong, so that a sweep
// makes one error of each kind.
task automatic rst_rewrite_trial(otoe_rng rng, int s, int gap, bit [31:0] iss, output string last_wrong,
                                 output string other_wrong);
  otoe_seg              g1;
  otoe_seg              g2;
  otoe_rx_item          it1;
  otoe_rx_item          it2;
  otoe_life_sess        l = life.get(s);
  bit            [31:0] seq1;
  bit            [31:0] ack1;
  bit            [31:0] seq2;
  bit            [31:0] ack2;
  bit            [ 7:0] flags;
  otoe_life_seen        last = null;
  int                   count1 = 0;
  int                   count2 = 0;
  int                   idle;
  string                seen = "";
  last_wrong  = "";
  other_wrong = "";

  `OTOE_WAIT(env.mac_rx.idle() && env.to_engine.items.size() == 0 && !env.mac_tx.busy(), 5000,
             "quiet ports before a trial")
  wait_cycles(50);
  g1 = life.craft(env.peer, s, TCP_ACK, env.cycle);
  g1.seq = rng.next32();
  do g1.ack = rng.next32(); while (g1.ack == iss + 1);
  g2 = life.craft(env.peer, s, TCP_ACK, env.cycle);
  g2.seq = g1.seq;
  do g2.ack = rng.next32(); while (g2.ack == iss + 1 || g2.ack == g1.ack);
  lm.rst_reply(g1, seq1, ack1, flags);
  lm.rst_reply(g2, seq2, ack2, flags);

  env.mac_rx.gap_fixed = gap;
  it1 = inject(g1);
  it2 = inject(g2);
  `OTOE_WAIT(it2.end_cycle >= 0, 2000, "second segment sent")
  env.mac_rx.gap_fixed = -1;
  idle = int'(it2.end_cycle - (it2.bytes.size() + 7) / 8 + 1 - it1.end_cycle - 1);
  if (idle != gap)
    fail_now($sformatf("test bug: %0d idle cycles between the segments, wanted %0d", idle, gap));
  wait_cycles(1000);

  foreach (l.seen[i]) begin
    otoe_life_seen v = l.seen[i];
    if (v.cycle <= it1.end_cycle || !(v.flags & TCP_RST)) continue;
    seen = {seen, $sformatf(" (seq %0d ack %0d)", v.seq, v.ack)};
    last = v;
    if (v.flags == flags && v.len == 0 && v.seq == seq1 && v.ack == ack1) count1++;
    else if (v.flags == flags && v.len == 0 && v.seq == seq2 && v.ack == ack2) count2++;
    else if (other_wrong == "")
      other_wrong = $sformatf("RST seq %0d ack %0d flags %02x len %0d answers neither segment (seq %0d ack %0d, seq %0d ack %0d)",
                              v.seq, v.ack, v.flags, v.len, seq1, ack1, seq2, ack2);
  end
  if ((count1 > 1 || count2 > 1) && other_wrong == "")
    other_wrong = $sformatf("%0d RSTs for the first segment and %0d for the second, at most one each",
                            count1, count2);
  if (last == null || last.seq != seq2 || last.ack != ack2)
    last_wrong = $sformatf("the last RST is %s, expected (seq %0d ack %0d) for the second segment (SEG.SEQ %0d, SEG.ACK %0d then %0d), RSTs seen:%s",
                           last == null ? "missing" : $sformatf("(seq %0d ack %0d)", last.seq, last.ack),
                           seq2, ack2, g1.seq, g1.ack, g2.ack, seen == "" ? " none" : seen);
endtask

// Gaps 0 to 60 on one session
task automatic rst_rewrite_sweep(otoe_rng rng, int s, string where, bit [31:0] iss);
  string last_gaps = "";
  string other_gaps = "";
  string last_first = "";
  string other_first = "";
  int    last_count = 0;
  int    other_count = 0;
  for (int gap = 0; gap <= 60; gap++) begin
    string last_wrong;
    string other_wrong;
    rst_rewrite_trial(rng, s, gap, iss, last_wrong, other_wrong);
    if (last_wrong != "") begin
      if (last_count == 0) last_first = $sformatf("gap %0d: %s", gap, last_wrong);
      last_gaps = {last_gaps, $sformatf(" %0d", gap)};
      last_count++;
    end
    if (other_wrong != "") begin
      if (other_count == 0) other_first = $sformatf("gap %0d: %s", gap, other_wrong);
      other_gaps = {other_gaps, $sformatf(" %0d", gap)};
      other_count++;
    end
  end
  $display("closed_rst_rewrite: %s, last RST wrong at %0d of 61 gaps%s, other RSTs wrong at %0d", where,
           last_count, last_gaps, other_count);
  if (last_count != 0)
    fail_now($sformatf("%s: the last RST does not answer the second segment at gaps%s (%0d of 61), first %s",
                       where, last_gaps, last_count, last_first));
  if (other_count != 0)
    fail_now($sformatf("%s: RSTs that the specification does not allow at gaps%s, first %s", where,
                       other_gaps, other_first));
endtask

task automatic t_closed_rst_rewrite();
  otoe_rng rng = new(64'(seed));
  bit [31:0] iss = 32'h7C7C_0101;
  life_port();
  config_session(0);
  config_session(1);
  rst_rewrite_sweep(rng, 0, "CLOSED", 0);
  check_state(0, "after the CLOSED trials");

  // SYN_SENT, with a silent peer and the SYN resends kept out of the way
  reg_wr(R_RTO_INIT, 1000);
  life.get(1).dead = 1;
  void'(host_cmd(OP_OPEN, 1, iss));
  `OTOE_WAIT(life.get(1).syns != 0, 5000, "SYN of session 1")
  rst_rewrite_sweep(rng, 1, "SYN_SENT", iss);
  check_state(1, "after the SYN_SENT trials");
  void'(host_cmd(OP_ABORT, 1));
  life.get(1).dead = 0;
  reg_wr(R_RTO_INIT, 100);
  life_final();
endtask

// ACK number and TSecr of every frame against the peer's segments
task automatic ack_trial(otoe_rng rng, int s, int k);
  otoe_peer_sess ps = env.peer.by_index(s);
  int            n0;
  longint        c;
  longint        took = -1;
  int            delay = rng.range(0, 40);
  `OTOE_WAIT(peers_settled() && env.trig.pending() == 0 && all_complete(), 40000,
             "quiet before a trial")
  n0 = env.resends.size();
  env.to_peer.drop_next = 6;
  for (int m = 0; m < 6; m++) host_send(s, random_bytes(rng, 100 + rng.range(0, 200)));
  `OTOE_WAIT(env.to_peer.drop_next == 0, 60000, "six segments lost")
  `OTOE_WAIT(env.resends.size() > n0, 40000, "RTO resend")
  c = env.cycle;
  void'(peer_bytes(rng, s, 200));
  while (took < 0 && env.cycle < c + 5000) begin
    otoe_rx_item it = env.mac_rx.last_done;
    otoe_seg     g = new();
    @(negedge clk);
    if (it != null && it.end_cycle > c && g.parse(it.bytes) && g.src_port == ps.port &&
        g.payload.size() != 0)
      took = it.end_cycle;
  end
  if (took < 0) begin
    fail_now($sformatf("trial %0d: the peer's data never reached session %0d", k, s));
    return;
  end
  if (k % 4 == 3) host_send(s, random_bytes(rng, 100));
  else begin
    otoe_trig t;
    longint   at = took + delay;
    if (at < env.cycle + 2) at = env.cycle + 2;
    t = fire(rng, at, s, 0);
  end
endtask

task automatic t_ack_forward();
  otoe_rng rng = new(64'(seed));
  reset_engine();
  init_port();
  init_rings();
  for (int s = 0; s < 8; s++) config_session(s, 1460, 0, 0, 0, 0, 2048, 7, s == 2 ? 'h60 : 'h70);
  for (int s = 0; s < 8; s++)
    if (s == 2) port_open(s, 32'h1111_0000 * (s + 1) + 32'h0101);
    else open_session(s, 32'h1111_0000 * (s + 1) + 32'h0101);
  load_template(make_template(rng, 0, 64, 1));
  env.loss_mode      = 1;
  env.peer.loss_mode = 1;
  env.ack_watch      = new(env.peer);
  for (int s = 0; s < 8; s++) env.ack_watch.start(s, env.peer.by_index(s).snd_nxt);

  // session 1 with timestamps, session 2 without
  for (int k = 0; k < 11; k++) ack_trial(rng, 1, k);
  `OTOE_WAIT(env.trig.pending() == 0, 20000, "orders of session 1")
  env.trig.payload_offset = 54;
  for (int k = 0; k < 11; k++) ack_trial(rng, 2, k);
  wait_quiet(80000);
  env.trig.payload_offset = 66;
  $display("ack_forward: %0d frames checked, %0d peer segments", env.ack_watch.frames,
           env.ack_watch.peer_segments);
  if (env.ack_watch.frames == 0) fail_now("no frame reached the ACK check");
  final_checks();
endtask
