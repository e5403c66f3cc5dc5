// Connection lifecycle tests: close, TIME_WAIT, RSTs, limits, idle ACK and PAWS

localparam bit [15:0] R_TW_TICKS = 16'h0044;
localparam bit [15:0] R_SYN_RETRIES = 16'h00C0;
localparam bit [15:0] R_KEEP_PROBES = 16'h00C4;

otoe_life_model lm;
otoe_peer_life life;

task automatic life_setup();
  lm            = new();
  life          = new();
  env.peer.life = life;
  env.dupack_ok = 1;
endtask

// Status read of one session into the SESS_ST registers
task automatic read_state(int s, output int state);
  bit [31:0] v;
  int        tries = 0;
  reg_wr(R_SESS_SEL, s);
  reg_wr(R_SESS_CMD, 2);
  do begin
    reg_rd(R_SESS_CMD, v);
    tries++;
  end while (v[0] && tries < 100);
  if (v[0]) fail_now($sformatf("status read of session %0d stays busy", s));
  reg_rd(R_SESS_ST_STATE, v);
  state = int'(v[3:0]);
endtask

task automatic check_state(int s, string when);
  int got;
  read_state(s, got);
  if (got != int'(lm.state(s)))
    fail_now($sformatf("%s: session %0d in state %0d, model %0d", when, s, got, lm.state(s)));
endtask

function automatic int event_count(int s, int code);
  int n = 0;
  foreach (env.host.records[i])
  if (env.host.records[i].kind == REC_EVENT && env.host.records[i].session == s &&
      env.host.records[i].code == code)
    n++;
  return n;
endfunction

function automatic int model_event_count(int s, int code);
  int n = 0;
  if (lm.events.exists(s)) foreach (lm.events[s][i]) if (lm.events[s][i] == code) n++;
  return n;
endfunction

// Waits for the model's latest event of that code to reach the receive ring.
task automatic wait_event(int s, int code, int limit, string what);
  `OTOE_WAIT(event_count(s, code) >= model_event_count(s, code), limit, what)
endtask

// Event records of a session in ring order against the model's list, and
// nothing of the session between an end event (2 or 3) and the next OPEN.
task automatic check_events(int s);
  int got[$];
  int want[$];
  bit ended = 0;
  foreach (env.host.records[i]) begin
    otoe_rq_record r = env.host.records[i];
    if (r.kind == REC_COMPLETION) begin
      if (env.host.entries.exists(
              r.tag
          ) && env.host.entries[r.tag].session == s && env.host.entries[r.tag].opcode == OP_OPEN &&
              r.code == 0)
        ended = 0;
      continue;
    end
    if (r.session != s) continue;
    if (ended && (r.kind == REC_MESSAGE || r.kind == REC_EVENT))
      fail_now($sformatf("session %0d: record of type %0d after the connection ended", s, r.kind));
    if (r.kind != REC_EVENT) continue;
    got.push_back(r.code);
    if (r.code == EV_RESET || r.code == EV_CLOSED || r.code == EV_FW2_TIMEOUT) ended = 1;
  end
  if (lm.events.exists(s)) want = lm.events[s];
  if (got != want) begin
    string g = "";
    string w = "";
    foreach (got[i]) g = {g, $sformatf(" %0d", got[i])};
    foreach (want[i]) w = {w, $sformatf(" %0d", want[i])};
    fail_now($sformatf("session %0d events [%s ] expected [%s ]", s, g, w));
  end
endtask

// Event 6 comes after every MESSAGE record of the data before the FIN.
task automatic check_fin_order(int s);
  int last_msg = -1;
  int fin_at = -1;
  foreach (env.host.records[i]) begin
    otoe_rq_record r = env.host.records[i];
    if (r.session != s) continue;
    if (r.kind == REC_MESSAGE) last_msg = i;
    if (r.kind == REC_EVENT && r.code == EV_PEER_CLOSED && fin_at < 0) fin_at = i;
  end
  if (fin_at >= 0 && last_msg > fin_at)
    fail_now($sformatf("session %0d: a MESSAGE record follows the peer-closed event", s));
endtask

// Host command with the status the model predicts; the model moves at submission.
function automatic otoe_sq_entry host_cmd(int opcode, int s, bit [31:0] iss = 0);
  otoe_sq_entry e = env.host.submit(opcode, s, no_bytes, iss);
  e.exp_status = lm.command_status(s, opcode);
  if (e.exp_status == 0)
    case (opcode)
      OP_OPEN:  void'(lm.apply(s, CAUSE_OPEN));
      OP_CLOSE: void'(lm.apply(s, CAUSE_CLOSE));
      OP_ABORT: void'(lm.apply(s, CAUSE_ABORT));
      default:  ;
    endcase
  if (opcode == OP_CLOSE || opcode == OP_ABORT) env.trig.ms[s].established = 0;
  return e;
endfunction

task automatic life_open(int s, bit [31:0] iss);
  void'(lm.apply(s, CAUSE_OPEN));
  void'(lm.apply(s, CAUSE_SYNACK));
  open_session(s, iss);
endtask

// The peer's view of an engine segment after a cycle, or null
function automatic otoe_life_seen seen_after(int s, longint cycle, bit [7:0] flags = 0);
  otoe_life_sess l = life.get(s);
  foreach (l.seen[i])
  if (l.seen[i].cycle > cycle && (l.seen[i].flags & flags) == flags) return l.seen[i];
  return null;
endfunction

function automatic int seen_count(int s, longint cycle);
  otoe_life_sess l = life.get(s);
  int            n = 0;
  foreach (l.seen[i]) if (l.seen[i].cycle > cycle) n++;
  return n;
endfunction

// A pure ACK at snd_nxt that acknowledges rcv_nxt, as the peer sees it
function automatic bit is_challenge(otoe_life_seen v, bit [31:0] seq, bit [31:0] ack);
  return v != null && v.flags == TCP_ACK && v.len == 0 && v.seq == seq && v.ack == ack;
endfunction

task automatic check_rst(otoe_life_seen v, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags,
                         string what);
  if (v == null) fail_now($sformatf("%s: no RST", what));
  else if (v.seq != seq || v.ack != ack || v.flags != flags || v.len != 0)
    fail_now($sformatf(
             "%s: RST seq %0d ack %0d flags %02x len %0d, expected seq %0d ack %0d flags %02x",
             what,
             v.seq,
             v.ack,
             v.flags,
             v.len,
             seq,
             ack,
             flags
             ));
endtask

// The peer drops its side after sending an RST at the engine's rcv_nxt.
function automatic void peer_forget(int s);
  otoe_life_sess l = life.get(s);
  otoe_peer_sess ps = env.peer.by_index(s);
  l.state  = LIFE_CLOSED;
  ps.state = PEER_CLOSED;
endfunction

// Sends a segment that the test made, past the peer's own bookkeeping. tshark
// takes its bytes as received, so it misjudges the next frames of the session
// for a while, and the pcap check reads them without sequence analysis.
function automatic otoe_rx_item inject(otoe_seg g, string kind = "inject", bit mark = 1);
  if (mark) begin
    env.inject_port  = int'(g.src_port);
    env.inject_until = env.cycle + 3000;
  end
  return env.mac_rx.send_item(g.build(), 0, kind);
endfunction

// A peer session is settled when the engine's bytes and FIN are in and the
// peer's bytes and FIN are acknowledged.
function automatic bit life_settled();
  foreach (env.peer.sess[i]) begin
    otoe_peer_sess  ps = env.peer.sess[i];
    otoe_life_sess  l = life.get(ps.index);
    otoe_model_sess m;
    if (ps.state != PEER_ESTABLISHED || l.dead || !env.trig.ms.exists(ps.index)) continue;
    m = env.trig.ms[ps.index];
    if (m.wire_init && ps.rcv_nxt != m.wire_nxt) return 0;
    if (ps.snd_una != ps.iss + 1 + 32'(ps.out.size()) + (l.fin_out ? 32'd1 : 32'd0)) return 0;
    if (ps.ack_pending) return 0;
  end
  return env.to_peer.items.size() == 0 && env.to_engine.items.size() == 0 && env.mac_rx.idle();
endfunction

task automatic life_quiet(int limit = 50000);
  `OTOE_WAIT(env.trig.pending() == 0 && all_complete() && life_settled() && rx_all_delivered(),
             limit, {"lifecycle traffic to drain:", not_settled()})
  wait_cycles(200);
endtask

// Checks a connection that a reopen replaces and takes it out of the final
// composition: its stream, records, events and model state.
task automatic retire_connection(int s, bit prefix = 0);
  int keep_sess[$];
  int keep_len [$];
  env.collect_host_msgs();
  env.check_stream(s, prefix);
  env.check_rx(s);
  check_events(s);
  foreach (env.host.entries[tag])
    if (env.host.entries[tag].session == s && env.host.entries[tag].completions != 0)
      env.host.entries[tag].retired = 1;
  for (int i = env.host.records.size() - 1; i >= 0; i--)
    if (env.host.records[i].session == s && env.host.records[i].kind != REC_COMPLETION)
      env.host.records.delete(i);
  foreach (env.rx_msg_sess[i]) begin
    if (env.rx_msg_sess[i] == s) continue;
    keep_sess.push_back(env.rx_msg_sess[i]);
    keep_len.push_back(env.rx_msg_len[i]);
  end
  env.rx_msg_sess = keep_sess;
  env.rx_msg_len  = keep_len;
  lm.events.delete(s);
  env.trig.ms[s] = new();
  env.trig.ms[s].configured = 1;
  void'(life.relisten(env.peer, s));
endtask

task automatic life_final();
  life_quiet();
  foreach (lm.st[s]) begin
    check_events(s);
    check_fin_order(s);
  end
  final_checks();
endtask

task automatic life_port();
  reset_engine();
  init_port();
  init_rings();
  reg_wr(R_TW_TICKS, 300);
  life_setup();
endtask

function automatic int peer_bytes(otoe_rng rng, int s, int n);
  bytes_t b = random_bytes(rng, n);
  env.add_rx_msg(s, n);
  env.peer.send_data(s, b);
  return n;
endfunction

// Open, data both ways, active close, TIME_WAIT with a resent FIN, expiry and
// a reopen of the same four-tuple with a new ISS
task automatic t_life_active_close();
  otoe_rng              rng = new(64'(seed));
  int                   s = 0;
  otoe_tpl              p;
  otoe_trig             t;
  otoe_sq_entry         close;
  otoe_sq_entry         late;
  otoe_peer_sess        ps;
  otoe_life_sess        l;
  bit            [31:0] iss = 32'h1111_0101;
  bit            [31:0] ts0;
  bit            [31:0] ts1;
  longint               c0;
  life_port();
  config_session(s);
  life_open(s, iss);
  ps = env.peer.by_index(s);
  p  = make_template(rng, 0, 96, 2);
  load_template(p);

  // data both ways, a fast-path order among the host messages
  for (int m = 0; m < 3; m++) host_send(s, random_bytes(rng, 100 + rng.range(0, 1300)));
  void'(peer_bytes(rng, s, 3000));
  t = fire(rng, env.cycle + 20, s, 0);
  t.expect_reason = 0;
  life_quiet();
  check_state(s, "established");

  // CLOSE behind messages that wait for the window; a SEND after it is refused
  ps.zero_window = 1;
  env.peer.send_ack(ps, env.cycle);
  wait_cycles(300);
  for (int m = 0; m < 3; m++) host_send(s, random_bytes(rng, 200 + rng.range(0, 1000)));
  close = host_cmd(OP_CLOSE, s);
  late = env.host.submit(OP_SEND, s, random_bytes(rng, 50));
  late.exp_status = 1;
  wait_cycles(3000);
  l = life.get(s);
  if (l.fin_in_count != 0) fail_now("FIN sent while messages before the CLOSE wait for the window");
  ps.zero_window = 0;
  env.peer.send_ack(ps, env.cycle);
  `OTOE_WAIT(l.fin_in, 20000, "FIN after the queued messages")
  `OTOE_WAIT(close.completions != 0, 5000, "CLOSE completion")
  t = fire(rng, env.cycle + 10, s, 0);
  t.expect_reason = 2;
  if (l.fin_in && l.fin_in_seq + 1 != env.trig.ms[s].wire_nxt)
    fail_now($sformatf(
             "FIN at %0d, last data byte ends at %0d", l.fin_in_seq, env.trig.ms[s].wire_nxt - 1));

  // FIN_WAIT_2 still receives; triggers are refused
  void'(lm.apply(s, CAUSE_FIN_ACKED));
  wait_cycles(500);
  check_state(s, "FIN acknowledged");
  t = fire(rng, env.cycle + 10, s, 0);
  t.expect_reason = 2;
  void'(peer_bytes(rng, s, 2500));
  `OTOE_WAIT(rx_all_delivered(), 20000, "peer data in FIN_WAIT_2")

  // the peer's FIN, then the same FIN again in TIME_WAIT
  life.close(s);
  void'(lm.apply(s, CAUSE_PEER_FIN));
  wait_event(s, EV_PEER_CLOSED, 20000, "peer-closed event");
  `OTOE_WAIT(ps.state == PEER_CLOSED, 20000, "the engine's ACK of the peer's FIN")
  check_state(s, "after the peer's FIN");
  wait_cycles(3000);
  begin
    otoe_seg       g = life.craft(env.peer, s, TCP_FIN | TCP_ACK, env.cycle);
    otoe_life_seen a;
    g.seq = l.fin_out_seq;
    reg_rd(R_TS_NOW, ts0);
    c0 = env.cycle;
    void'(inject(g, "retrans"));
    `OTOE_WAIT(seen_after(s, c0) != null, 3000, "ACK of the resent FIN")
    a = seen_after(s, c0);
    if (!is_challenge(a, l.fin_in_seq + 1, l.fin_out_seq + 1))
      fail_now($sformatf(
               "resent FIN answered with seq %0d ack %0d flags %02x",
               a == null ? 0 : a.seq,
               a == null ? 0 : a.ack,
               a == null ? 0 : a.flags
               ));
    void'(lm.apply(s, CAUSE_TW_FIN));
  end

  // OPEN is refused until TIME_WAIT ends
  void'(host_cmd(OP_OPEN, s, iss + 32'h0100_0000));
  void'(lm.apply(s, CAUSE_TW_EXPIRE));
  wait_event(s, EV_CLOSED, 300 * 64 + 20000, "closed event at the end of TIME_WAIT");
  reg_rd(R_TS_NOW, ts1);
  if (ts1 - ts0 < 300 || ts1 - ts0 > 300 + 20)
    fail_now($sformatf("TIME_WAIT ended %0d ticks after the resent FIN, TW_TICKS 300", ts1 - ts0));
  check_state(s, "after TIME_WAIT");
  if (seen_count(s, c0 + 200) != 0)
    fail_now($sformatf("%0d segments from the engine in TIME_WAIT", seen_count(s, c0 + 200)));
  `OTOE_WAIT(all_complete(), 5000, "commands of the first connection")

  // reopen with a new ISS
  retire_connection(s);
  iss = iss + 32'h4000_0000;
  begin
    otoe_sq_entry e = host_cmd(OP_OPEN, s, iss);
    void'(lm.apply(s, CAUSE_SYNACK));
    `OTOE_WAIT(has_event(s, EV_ESTABLISHED), 20000, "ESTABLISHED after the reopen")
    ps = env.peer.by_index(s);
    if (ps.irs != iss) fail_now($sformatf("reopen SYN seq %0d, ISS %0d", ps.irs, iss));
    env.trig.ms[s].established = 1;
    env.trig.ms[s].iss         = iss;
  end
  for (int m = 0; m < 2; m++) host_send(s, random_bytes(rng, 100 + rng.range(0, 1300)));
  void'(peer_bytes(rng, s, 1500));
  t = fire(rng, env.cycle + 20, s, 0);
  t.expect_reason = 0;
  life_final();
endtask

// Peer-initiated close: the FIN after the peer's data, data after the FIN
// refused by the peer model and dropped by the engine, the engine sending in
// CLOSE_WAIT, then CLOSE through LAST_ACK
task automatic t_life_passive_close();
  otoe_rng       rng = new(64'(seed));
  int            s = 0;
  otoe_tpl       p;
  otoe_trig      t;
  otoe_peer_sess ps;
  otoe_life_sess l;
  longint        c0;
  int            got;
  life_port();
  config_session(s);
  life_open(s, 32'h2222_0202);
  ps = env.peer.by_index(s);
  l  = life.get(s);
  p  = make_template(rng, 0, 80, 1);
  load_template(p);
  for (int m = 0; m < 2; m++) host_send(s, random_bytes(rng, 100 + rng.range(0, 1300)));
  life_quiet();

  // the peer's data and FIN in one go
  void'(peer_bytes(rng, s, 4000));
  life.close(s);
  void'(lm.apply(s, CAUSE_PEER_FIN));
  wait_event(s, EV_PEER_CLOSED, 30000, "peer-closed event");
  `OTOE_WAIT(l.fin_acked, 10000, "the engine's ACK of the peer's FIN")
  check_state(s, "after the peer's FIN");
  if (life.offer(env.peer, s, random_bytes(rng, 10)))
    fail_now("peer model sent data after its FIN");

  // data beyond the FIN is not delivered and is answered with an ACK
  life_quiet();
  got = 0;
  foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_MESSAGE && env.host.records[i].session == s)
      got += env.host.records[i].data.size();
  begin
    otoe_seg       g = life.craft(env.peer, s, TCP_ACK | TCP_PSH, env.cycle);
    otoe_life_seen a;
    g.payload = random_bytes(rng, 120);
    c0        = env.cycle;
    void'(inject(g));
    `OTOE_WAIT(seen_after(s, c0) != null, 5000, "ACK of data after the FIN")
    a = seen_after(s, c0);
    if (a != null && (a.ack != l.fin_out_seq + 1 || a.len != 0))
      fail_now($sformatf(
               "data after the FIN answered with ack %0d len %0d, FIN at %0d",
               a.ack,
               a.len,
               l.fin_out_seq
               ));
  end
  wait_cycles(2000);
  begin
    int now = 0;
    foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_MESSAGE && env.host.records[i].session == s)
      now += env.host.records[i].data.size();
    if (now != got) fail_now($sformatf("%0d bytes after the peer's FIN delivered", now - got));
  end

  // CLOSE_WAIT sends host messages and fast-path orders
  for (int m = 0; m < 3; m++) host_send(s, random_bytes(rng, 100 + rng.range(0, 1300)));
  t = fire(rng, env.cycle + 50, s, 0);
  t.expect_reason = 0;
  life_quiet();
  check_state(s, "CLOSE_WAIT after sending");

  // CLOSE: FIN after the data, LAST_ACK, CLOSED
  void'(host_cmd(OP_CLOSE, s));
  void'(lm.apply(s, CAUSE_FIN_ACKED));
  wait_event(s, EV_CLOSED, 20000, "closed event after LAST_ACK");
  if (!l.fin_in || l.fin_in_seq + 1 != env.trig.ms[s].wire_nxt)
    fail_now($sformatf(
             "engine FIN %0d at %0d, wire at %0d", l.fin_in, l.fin_in_seq, env.trig.ms[s].wire_nxt
             ));
  check_state(s, "after LAST_ACK");
  t = fire(rng, env.cycle + 10, s, 0);
  t.expect_reason = 2;
  host_send(s, random_bytes(rng, 40), 1);
  void'(host_cmd(OP_CLOSE, s));
  life_final();
endtask

// Simultaneous close through CLOSING, and a FIN that acknowledges ours
// (FIN_WAIT_1 straight to TIME_WAIT)
task automatic t_life_simul_close();
  otoe_rng       rng = new(64'(seed));
  otoe_life_sess l0;
  otoe_life_sess l1;
  otoe_peer_sess ps0;
  life_port();
  for (int s = 0; s < 2; s++) config_session(s);
  for (int s = 0; s < 2; s++) life_open(s, 32'h3333_0000 * (s + 1) + 32'h303);
  for (int s = 0; s < 2; s++) begin
    host_send(s, random_bytes(rng, 500));
    void'(peer_bytes(rng, s, 700));
  end
  life_quiet();
  l0 = life.get(0);
  l1 = life.get(1);
  ps0 = env.peer.by_index(0);

  // session 0: the peer does not see the engine's FIN before sending its own
  l0.dead = 1;
  void'(host_cmd(OP_CLOSE, 0));
  `OTOE_WAIT(seen_after(0, 0, TCP_FIN) != null, 10000, "session 0 FIN")
  l0.dead = 0;
  life.close(0);
  void'(lm.apply(0, CAUSE_PEER_FIN));
  wait_event(0, EV_PEER_CLOSED, 10000, "peer-closed event in FIN_WAIT_1");
  wait_cycles(300);
  check_state(0, "simultaneous close");
  // the engine resends its FIN on the RTO, and the peer's ACK ends CLOSING
  `OTOE_WAIT(l0.fin_in, 100 * 64 * 4 + 20000, "the resent FIN of session 0")
  begin
    int fins = 0;
    foreach (l0.seen[i]) if (l0.seen[i].flags & TCP_FIN) fins++;
    if (fins < 2) fail_now($sformatf("session 0 sent its FIN %0d times", fins));
  end
  void'(lm.apply(0, CAUSE_FIN_ACKED));
  wait_cycles(500);
  check_state(0, "CLOSING acknowledged");
  void'(lm.apply(0, CAUSE_TW_EXPIRE));
  wait_event(0, EV_CLOSED, 300 * 64 + 20000, "session 0 closed after TIME_WAIT");

  // session 1: the peer's FIN carries the ACK of ours
  env.peer.ack_delay = 3000;
  void'(host_cmd(OP_CLOSE, 1));
  `OTOE_WAIT(l1.fin_in, 10000, "session 1 FIN")
  life.close(1);
  void'(lm.apply(1, CAUSE_PEER_FIN_ACKING));
  wait_event(1, EV_PEER_CLOSED, 10000, "peer-closed event of session 1");
  env.peer.ack_delay = 0;
  wait_cycles(300);
  check_state(1, "FIN that acknowledges ours");
  if (l1.state == LIFE_LAST_ACK) fail_now("session 1: the peer's FIN was not acknowledged");
  void'(lm.apply(1, CAUSE_TW_EXPIRE));
  wait_event(1, EV_CLOSED, 300 * 64 + 20000, "session 1 closed after TIME_WAIT");
  life_final();
endtask

// Waits until the cycle before a planned action, so that an injected frame
// starts on the receive port in a known cycle.
task automatic wait_until(longint cycle);
  while (env.cycle < cycle) @(negedge clk);
endtask

// An ACK, and then an RST, whose last beat arrives while the session's
// fast-path frame is on the wire
task automatic t_life_spec_ack_rst();
  otoe_rng       rng = new(64'(seed));
  int            s = 0;
  int            beats = (66 + 128 + 7) / 8;
  otoe_tpl       p;
  otoe_trig      t;
  otoe_peer_sess ps;
  otoe_rx_item   it;
  longint        at;
  life_port();
  config_session(s);
  life_open(s, 32'h4444_0404);
  ps = env.peer.by_index(s);
  p  = make_template(rng, 0, 128, 2);
  load_template(p);
  host_send(s, random_bytes(rng, 300));
  life_quiet();

  // the ACK acknowledges a host message and leaves the frame alone
  env.peer.ack_hold = 1;
  host_send(s, random_bytes(rng, 400));
  `OTOE_WAIT(
      all_complete() && ps.rcv_nxt == env.trig.ms[s].wire_nxt && env.mac_rx.idle() && !env.mac_tx.busy(),
      10000, "host message at the peer")
  at = env.cycle + 6;
  t  = env.trig.trigger(at, s, 0);
  for (int i = 0; i < 4; i++)
    if (p.late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()});
  env.trig.decide(t, at + 3 + beats - 1, 1);
  wait_until(at - 2);
  it = inject(life.craft(env.peer, s, TCP_ACK, env.cycle), "", 0);
  ps.ack_pending    = 0;
  ps.unacked_segs   = 0;
  env.peer.ack_hold = 0;
  `OTOE_WAIT(t.outcome_seen, 5000, "outcome of the frame with the ACK")
  if (t.frame == null || it.end_cycle < t.frame.present[0] || it.end_cycle > t.frame.last_xfer)
    fail_now($sformatf("ACK ended at %0d, not while the frame was on the wire", it.end_cycle));
  if (t.status != 0) fail_now($sformatf("frame with an ACK during it: status %0d", t.status));
  life_quiet();

  // the RST at rcv_nxt aborts the frame, still undecided, at its next beat
  at = env.cycle + 6;
  t  = env.trig.trigger(at, s, 0);
  for (int i = 0; i < 4; i++)
    if (p.late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()});
  env.trig.decide(t, at + 3 + beats - 1, 1);
  wait_until(at - 2);
  begin
    otoe_seg g = life.craft(env.peer, s, TCP_RST | TCP_ACK, env.cycle);
    it = inject(g, "rst");
  end
  peer_forget(s);
  void'(lm.apply(s, CAUSE_RST_EXACT));
  `OTOE_WAIT(t.outcome_seen, 5000, "outcome of the frame with the RST")
  env.trig.ms[s].established = 0;
  if (t.status != 4)
    fail_now($sformatf("frame with an RST during it: status %0d, expected 4", t.status));
  if (t.frame == null) fail_now("the frame with the RST never started");
  else begin
    if (!t.frame.bad) fail_now("frame with an RST during it ended without tuser");
    if (it.end_cycle < t.frame.present[0])
      fail_now(
          $sformatf(
          "RST ended at %0d, before the frame's first beat at %0d", it.end_cycle, t.frame.present[0]
          ));
    if (t.frame.present.size() >= beats)
      fail_now($sformatf("frame ran all %0d beats after the RST", beats));
    $display("life_spec_ack_rst: RST last beat at %0d, frame beats %0d to %0d, %0d of %0d beats",
             it.end_cycle, t.frame.present[0], t.frame.last_xfer, t.frame.present.size(), beats);
  end
  wait_event(s, EV_RESET, 5000, "reset event");
  check_state(s, "after the RST");
  t = fire(rng, env.cycle + 10, s, 0);
  t.expect_reason = 2;
  wait_cycles(2000);
  if (seen_count(s, it.end_cycle) != 0)
    fail_now($sformatf("%0d segments from the engine after the RST", seen_count(s, it.end_cycle)));
  life_final();
endtask

// Fills a session's cell quota with 128-byte fast-path frames (two cells each)
// while the peer holds its ACKs, and expects the next one refused for cells.
task automatic fill_quota(otoe_rng rng, int s, int frames, string when);
  otoe_trig t;
  for (int k = 0; k <= frames; k++) begin
    `OTOE_WAIT(env.trig.pending() == 0, 5000, {"outcome while filling the quota, ", when})
    t = fire(rng, env.cycle + 5, s, 0);
    t.expect_reason = k < frames ? 0 : 8;
  end
  `OTOE_WAIT(env.trig.pending() == 0, 5000, {"last outcome of the quota fill, ", when})
endtask

// Sends an RST from the peer and returns the cycle its frame ended.
task automatic peer_rst(int s, bit [31:0] seq, bit [7:0] flags, output longint done);
  otoe_seg     g = life.craft(env.peer, s, flags, env.cycle);
  otoe_rx_item it;
  g.seq = seq;
  it    = inject(g, (flags & TCP_RST) && seq == env.peer.by_index(s).snd_nxt ? "rst" : "inject");
  `OTOE_WAIT(it.end_cycle >= 0, 2000, "injected frame sent")
  done = it.end_cycle;
endtask

// In-window RST and SYN get a challenge ACK, an RST outside the window gets
// nothing, an RST at rcv_nxt resets the session. The peer's state gives the
// engine's snd_nxt and rcv_nxt.
task automatic rst_window_cases(int s, string where, bit with_syn);
  otoe_peer_sess        ps = env.peer.by_index(s);
  otoe_life_seen        v;
  longint               done;
  bit            [31:0] una = ps.rcv_nxt;
  bit            [31:0] nxt = ps.snd_nxt;
  int unsigned          wnd = 65535;
  if (lm.rst_verdict(
          nxt - 1, nxt, wnd
      ) != RST_DROP || lm.rst_verdict(
          nxt + 1000, nxt, wnd
      ) != RST_CHALLENGE)
    fail_now("test bug: RST verdicts");

  $display("tally rst_window %s below above within at", where);
  peer_rst(s, nxt - 1, TCP_RST | TCP_ACK, done);
  wait_cycles(3000);
  if (seen_count(s, done) != 0) fail_now($sformatf("%s: answer to an RST below the window", where));
  peer_rst(s, nxt + wnd + 1000, TCP_RST, done);
  wait_cycles(3000);
  if (seen_count(s, done) != 0) fail_now($sformatf("%s: answer to an RST above the window", where));

  peer_rst(s, nxt + 1000, TCP_RST | TCP_ACK, done);
  `OTOE_WAIT(seen_after(s, done) != null, 3000, {where, ": challenge ACK for an in-window RST"})
  v = seen_after(s, done);
  if (!is_challenge(v, una, nxt))
    fail_now($sformatf(
             "%s: in-window RST answered with seq %0d ack %0d flags %02x",
             where,
             v == null ? 0 : v.seq,
             v == null ? 0 : v.ack,
             v == null ? 0 : v.flags
             ));
  if (with_syn) begin
    peer_rst(s, nxt + 100, TCP_SYN, done);
    `OTOE_WAIT(seen_after(s, done) != null, 3000, {where, ": challenge ACK for a SYN"})
    v = seen_after(s, done);
    if (!is_challenge(v, una, nxt))
      fail_now($sformatf(
               "%s: SYN answered with seq %0d ack %0d flags %02x",
               where,
               v == null ? 0 : v.seq,
               v == null ? 0 : v.ack,
               v == null ? 0 : v.flags
               ));
  end
  wait_cycles(500);
  check_state(s, {where, " after the challenge cases"});

  peer_rst(s, nxt, TCP_RST | TCP_ACK, done);
  peer_forget(s);
  void'(lm.apply(s, CAUSE_RST_EXACT));
  env.trig.ms[s].established = 0;
  wait_event(s, EV_RESET, 5000, {where, ": reset event"});
  wait_cycles(2000);
  if (seen_count(s, done) != 0) fail_now($sformatf("%s: answer to an RST at rcv_nxt", where));
  check_state(s, {where, " after the RST"});
endtask

// RSTs in SYN_SENT, ESTABLISHED, FIN_WAIT_2 and TIME_WAIT, RSTs the engine
// sends for CLOSED and SYN_SENT, a segment of no session, and ABORT with data
// in flight over more reopens than the generation counts, with the cell quota
// checked after each
task automatic t_life_rst_states();
  otoe_rng              rng = new(64'(seed));
  otoe_tpl              p;
  otoe_peer_sess        ps;
  otoe_life_sess        l;
  longint               done;
  bit            [31:0] iss;
  life_port();
  reg_wr(R_TW_TICKS, 4000);
  p = make_template(rng, 0, 128, 1);
  load_template(p);

  // ABORT with data in flight: every cell comes back, across 18 connections.
  // No RTO fires while the ACKs are held.
  reg_wr(R_RTO_MIN, 1000);
  config_session(0, 1460, 0, 0, 0, 0, 8);
  env.rst_expected[0] = 1;
  iss = 32'h5555_0505;
  life_open(0, iss);
  for (int k = 0; k < 18; k++) begin
    otoe_sq_entry         e;
    otoe_life_seen        r;
    bit            [31:0] nxt;
    bit            [31:0] rcv;
    ps = env.peer.by_index(0);
    env.peer.ack_hold = 1;
    fill_quota(rng, 0, 4, $sformatf("connection %0d", k));
    if (k % 2 == 1) begin
      void'(peer_bytes(rng, 0, 300));
      `OTOE_WAIT(rx_all_delivered(), 10000, "peer data before the abort")
    end
    `OTOE_WAIT(ps.rcv_nxt == env.trig.ms[0].wire_nxt, 5000, "frames at the peer")
    nxt = ps.rcv_nxt;
    rcv = ps.snd_nxt;
    e   = host_cmd(OP_ABORT, 0);
    `OTOE_WAIT(e.completions != 0 && ps.state == PEER_CLOSED, 10000, "ABORT and its RST")
    r = seen_after(0, 0, TCP_RST);
    check_rst(r, nxt, rcv, TCP_RST | TCP_ACK, $sformatf("ABORT of connection %0d", k));
    env.peer.ack_hold = 0;
    wait_cycles(200);
    check_state(0, "after ABORT");
    retire_connection(0);
    iss = iss + 32'h0777_0000;
    e   = host_cmd(OP_OPEN, 0, iss);
    void'(lm.apply(0, CAUSE_SYNACK));
    `OTOE_WAIT(has_event(0, EV_ESTABLISHED), 20000, $sformatf("reopen %0d", k + 1))
    env.trig.ms[0].established = 1;
    env.trig.ms[0].iss         = iss;
  end
  env.peer.ack_hold = 1;
  fill_quota(rng, 0, 4, "after the last reopen");
  env.peer.ack_hold = 0;
  life_quiet();
  reg_wr(R_RTO_MIN, 40);

  // SYN_SENT: a bad ACK gets an RST, RSTs without the right ACK are dropped,
  // an RST that acknowledges the SYN resets
  config_session(1);
  l = life.get(1);
  l.dead = 1;
  env.rst_expected[1] = 1;
  iss = 32'h6666_0606;
  void'(host_cmd(OP_OPEN, 1, iss));
  `OTOE_WAIT(l.syns != 0, 5000, "SYN of session 1")
  ps = env.peer.by_index(1);
  begin
    otoe_seg              g = life.craft(env.peer, 1, TCP_SYN | TCP_ACK, env.cycle);
    otoe_rx_item          it;
    otoe_life_seen        r;
    bit            [31:0] seq;
    bit            [31:0] ack;
    bit            [ 7:0] flags;
    g.seq = ps.iss;
    g.ack = iss + 1000;
    it    = inject(g);
    `OTOE_WAIT(it.end_cycle >= 0 && seen_after(1, it.end_cycle, TCP_RST) != null, 5000,
               "RST for a SYN-ACK with a bad ACK")
    r = seen_after(1, it.end_cycle, TCP_RST);
    lm.rst_reply(g, seq, ack, flags);
    check_rst(r, seq, ack, flags, "SYN_SENT, SYN-ACK with a bad ACK");
  end
  check_state(1, "SYN_SENT after a bad ACK");
  peer_rst(1, 32'h1234_5678, TCP_RST, done);
  wait_cycles(500);
  begin
    otoe_seg g = life.craft(env.peer, 1, TCP_RST | TCP_ACK, env.cycle);
    g.ack = iss + 5;
    void'(inject(g));
  end
  wait_cycles(1000);
  check_state(1, "SYN_SENT after RSTs without the right ACK");
  begin
    otoe_seg g = life.craft(env.peer, 1, TCP_RST | TCP_ACK, env.cycle);
    g.ack = iss + 1;
    void'(inject(g, "rst"));
  end
  void'(lm.apply(1, CAUSE_SYN_SENT_RST));
  wait_event(1, EV_RESET, 5000, "reset event in SYN_SENT");
  check_state(1, "after the RST in SYN_SENT");
  l.dead = 0;
  life_open(1, iss + 32'h0100_0000);

  // ESTABLISHED
  config_session(2);
  life_open(2, 32'h7777_0707);
  host_send(2, random_bytes(rng, 600));
  void'(peer_bytes(rng, 2, 900));
  life_quiet();
  env.rst_expected[2] = 1;
  rst_window_cases(2, "ESTABLISHED", 1);
  host_send(2, random_bytes(rng, 40), 1);

  // RSTs for segments that reach a configured session in CLOSED
  begin
    otoe_seg              g = life.craft(env.peer, 2, TCP_ACK | TCP_PSH, env.cycle);
    otoe_rx_item          it;
    otoe_life_seen        r;
    bit            [31:0] seq;
    bit            [31:0] ack;
    bit            [ 7:0] flags;
    g.payload = random_bytes(rng, 77);
    it        = inject(g);
    `OTOE_WAIT(it.end_cycle >= 0 && seen_after(2, it.end_cycle, TCP_RST) != null, 5000,
               "RST for data in CLOSED")
    lm.rst_reply(g, seq, ack, flags);
    check_rst(seen_after(2, it.end_cycle, TCP_RST), seq, ack, flags, "CLOSED, data with ACK");
    g         = life.craft(env.peer, 2, TCP_FIN, env.cycle);
    g.payload = random_bytes(rng, 5);
    it        = inject(g);
    `OTOE_WAIT(it.end_cycle >= 0 && seen_after(2, it.end_cycle, TCP_RST) != null, 5000,
               "RST for a segment without ACK in CLOSED")
    lm.rst_reply(g, seq, ack, flags);
    check_rst(seen_after(2, it.end_cycle, TCP_RST), seq, ack, flags, "CLOSED, FIN without ACK");
  end

  // FIN_WAIT_2
  config_session(3);
  life_open(3, 32'h8888_0808);
  host_send(3, random_bytes(rng, 300));
  life_quiet();
  void'(host_cmd(OP_CLOSE, 3));
  void'(lm.apply(3, CAUSE_FIN_ACKED));
  `OTOE_WAIT(life.get(3).fin_in, 10000, "session 3 FIN")
  wait_cycles(500);
  check_state(3, "FIN_WAIT_2");
  rst_window_cases(3, "FIN_WAIT_2", 0);

  // TIME_WAIT, with an unacceptable segment answered by an ACK
  config_session(4);
  life_open(4, 32'h9999_0909);
  host_send(4, random_bytes(rng, 300));
  life_quiet();
  void'(host_cmd(OP_CLOSE, 4));
  void'(lm.apply(4, CAUSE_FIN_ACKED));
  `OTOE_WAIT(life.get(4).fin_in, 10000, "session 4 FIN")
  life.close(4);
  void'(lm.apply(4, CAUSE_PEER_FIN));
  wait_event(4, EV_PEER_CLOSED, 10000, "peer-closed event of session 4");
  `OTOE_WAIT(env.peer.by_index(4).state == PEER_CLOSED, 10000, "ACK of the peer's FIN")
  check_state(4, "TIME_WAIT");
  begin
    otoe_peer_sess p4 = env.peer.by_index(4);
    otoe_seg       g = life.craft(env.peer, 4, TCP_ACK | TCP_PSH, env.cycle);
    otoe_rx_item   it;
    otoe_life_seen a;
    g.seq     = p4.snd_nxt - 2000;
    g.payload = random_bytes(rng, 20);
    it        = inject(g);
    `OTOE_WAIT(it.end_cycle >= 0 && seen_after(4, it.end_cycle) != null, 5000,
               "ACK for an old segment in TIME_WAIT")
    a = seen_after(4, it.end_cycle);
    if (!is_challenge(a, p4.rcv_nxt, p4.snd_nxt))
      fail_now($sformatf(
               "TIME_WAIT: old segment answered with seq %0d ack %0d flags %02x",
               a == null ? 0 : a.seq,
               a == null ? 0 : a.ack,
               a == null ? 0 : a.flags
               ));
  end
  rst_window_cases(4, "TIME_WAIT", 1);

  // a TCP segment of no session goes to the host and gets no RST
  begin
    otoe_seg g = life.craft(env.peer, 2, TCP_ACK | TCP_PSH, env.cycle);
    bytes_t  f;
    int      frames = env.tx_frames;
    bit      found = 0;
    g.src_port = 16'd30000;
    g.payload  = random_bytes(rng, 33);
    f          = g.build();
    void'(inject(g));
    wait_cycles(3000);
    foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_RAW && env.host.records[i].data.size() >= f.size()) begin
      bit same = 1;
      foreach (f[j]) if (env.host.records[i].data[j] != f[j]) same = 0;
      if (same) found = 1;
    end
    if (!found) fail_now("segment of no session not passed to the host");
    if (env.tx_frames != frames)
      fail_now($sformatf("%0d frames sent for a segment of no session", env.tx_frames - frames));
  end
  life_final();
endtask

// TSvals of the engine's SYNs, or of its probes at probe_seq, after a cycle
function automatic void probe_times(int s, longint after, bit syn, bit [31:0] probe_seq,
                                    ref bit [31:0] ts[$], ref bit [31:0] seqs[$]);
  otoe_life_sess l = life.get(s);
  foreach (l.seen[i]) begin
    otoe_life_seen v = l.seen[i];
    if (v.cycle <= after) continue;
    if (syn ? (v.flags & TCP_SYN) != 0 : v.flags == TCP_ACK && v.len == 0 && v.seq == probe_seq)
    begin
      ts.push_back(v.tsval);
      seqs.push_back(v.seq);
    end
  end
endfunction

// SYN to a dead peer until the open fails, keepalives answered and then
// unanswered until the reset, and zero-window probes that never give up
task automatic t_life_dead_peer();
  otoe_rng              rng = new(64'(seed));
  otoe_life_sess        l;
  otoe_peer_sess        ps;
  otoe_sq_entry         e;
  bit            [31:0] iss = 32'hAAAA_0A0A;
  bit            [31:0] ts                   [$];
  bit            [31:0] seqs                 [$];
  longint               c0;
  longint               expect_cycles;
  life_port();
  reg_wr(R_RTO_MAX, 200);
  reg_wr(R_SYN_RETRIES, 2);
  reg_wr(R_KEEP_PROBES, 3);

  // SYN_RETRIES + 1 SYNs at RTO_INIT, then twice that, then RTO_MAX
  config_session(0);
  l      = life.get(0);
  l.dead = 1;
  e      = host_cmd(OP_OPEN, 0, iss);
  `OTOE_WAIT(l.syns != 0, 5000, "first SYN")
  c0 = env.cycle;
  void'(lm.apply(0, CAUSE_SYN_GIVEUP));
  expect_cycles = 64 * lm.syn_giveup_ticks(2, 100, 200);
  wait_event(0, EV_OPEN_FAILED, int'(expect_cycles) + 20000, "open-failed event");
  begin
    longint at = -1;
    foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_EVENT && env.host.records[i].session == 0 &&
        env.host.records[i].code == EV_OPEN_FAILED)
      at = env.host.records[i].cycle;
    if (at - c0 < expect_cycles - 128 || at - c0 > expect_cycles + 1000)
      fail_now($sformatf(
               "open failed %0d cycles after the first SYN, expected %0d", at - c0, expect_cycles));
  end
  probe_times(0, 0, 1, 0, ts, seqs);
  if (ts.size() != 3) fail_now($sformatf("%0d SYNs with SYN_RETRIES 2, expected 3", ts.size()));
  foreach (seqs[i]) if (seqs[i] != iss) fail_now($sformatf("SYN %0d with seq %0d", i, seqs[i]));
  for (int i = 1; i < ts.size(); i++) begin
    int gap = int'(ts[i] - ts[i-1]);
    int want = i == 1 ? 100 : 200;
    if (gap < want - 1 || gap > want + 3)
      fail_now($sformatf("SYN %0d sent %0d ticks after the one before, expected %0d", i, gap, want
               ));
  end
  check_state(0, "after the open failed");
  wait_cycles(3000);
  if (seen_count(0, env.cycle - 2900) != 0) fail_now("segment after the open failed");
  l.dead = 0;

  // keepalives: answered, then not
  reg_wr(R_KEEP_TICKS, 50);
  life_open(0, iss + 32'h1000_0000);
  config_session(1);
  life_open(1, 32'hBBBB_0B0B);
  env.rst_expected[1] = 1;
  host_send(1, random_bytes(rng, 300));
  void'(peer_bytes(rng, 1, 500));
  life_quiet();
  l  = life.get(1);
  ps = env.peer.by_index(1);
  `OTOE_WAIT(l.probes >= 3, 4 * 50 * 64 + 10000, "three answered keepalives")
  ts   = {};
  seqs = {};
  probe_times(1, 0, 0, ps.rcv_nxt - 1, ts, seqs);
  for (int i = 1; i < ts.size(); i++)
    if (int'(ts[i] - ts[i-1]) < 49 || int'(ts[i] - ts[i-1]) > 53)
      fail_now(
          $sformatf(
          "keepalive %0d came %0d ticks after the one before, KEEP_TICKS 50", i, ts[i] - ts[i-1]));
  foreach (seqs[i])
    if (seqs[i] + 1 != ps.rcv_nxt)
      fail_now($sformatf("keepalive with seq %0d, snd_nxt %0d", seqs[i], ps.rcv_nxt));
  check_state(1, "answered keepalives");
  l.dead = 1;
  c0     = env.cycle;
  void'(lm.apply(1, CAUSE_KEEP_GIVEUP));
  wait_event(1, EV_RESET, 5 * 50 * 64 + 10000, "reset after unanswered keepalives");
  ts   = {};
  seqs = {};
  probe_times(1, c0, 0, ps.rcv_nxt - 1, ts, seqs);
  if (ts.size() != 3)
    fail_now($sformatf("%0d unanswered keepalives before the reset, KEEP_PROBES 3", ts.size()));
  check_rst(seen_after(1, c0, TCP_RST), ps.rcv_nxt, ps.snd_nxt, TCP_RST | TCP_ACK,
            "keepalive limit");
  check_state(1, "after the keepalive limit");
  env.trig.ms[1].established = 0;
  l.dead = 0;
  l.state = LIFE_CLOSED;
  ps.state = PEER_CLOSED;

  // zero-window probes go on past every limit
  reg_wr(R_KEEP_TICKS, 0);
  config_session(2);
  life_open(2, 32'hCCCC_0C0C);
  ps = env.peer.by_index(2);
  l = life.get(2);
  ps.zero_window = 1;
  env.peer.send_ack(ps, env.cycle);
  wait_cycles(300);
  host_send(2, random_bytes(rng, 500));
  `OTOE_WAIT(l.probes >= 8, 1300 * 64 + 20000, "eight zero-window probes")
  check_state(2, "zero-window probing");
  if (event_count(2, EV_RESET) != 0) fail_now("zero-window probing gave up");
  ps.zero_window = 0;
  env.peer.send_ack(ps, env.cycle);
  life_final();
endtask

// The idle ACK with the timestamp clock preset just below 2^30 ticks after the
// last segment, in ESTABLISHED, CLOSE_WAIT and FIN_WAIT_2
task automatic t_life_idle_ack();
  otoe_rng        rng = new(64'(seed));
  bit      [31:0] last                 [3];
  bit      [31:0] hi;
  bit      [31:0] preset;
  longint         c0;
  life_port();
  env.idle_ack_ok = 1;
  for (int s = 0; s < 3; s++) config_session(s);
  for (int s = 0; s < 3; s++) life_open(s, 32'hDDDD_0000 + 32'(s) * 32'h0100_0D0D);
  for (int s = 0; s < 3; s++) begin
    host_send(s, random_bytes(rng, 400));
    void'(peer_bytes(rng, s, 600));
  end
  life_quiet();
  life.close(1);
  void'(lm.apply(1, CAUSE_PEER_FIN));
  void'(host_cmd(OP_CLOSE, 2));
  void'(lm.apply(2, CAUSE_FIN_ACKED));
  wait_event(1, EV_PEER_CLOSED, 10000, "session 1 in CLOSE_WAIT");
  `OTOE_WAIT(life.get(2).fin_in, 10000, "session 2 FIN")
  life_quiet();
  for (int s = 0; s < 3; s++) check_state(s, "before the idle time");

  for (int round = 0; round < 2; round++) begin
    // last segments within a few ticks of each other
    host_send(0, random_bytes(rng, 60));
    host_send(1, random_bytes(rng, 60));
    void'(peer_bytes(rng, 2, 60));
    life_quiet();
    hi = 0;
    for (int s = 0; s < 3; s++) begin
      otoe_life_sess l = life.get(s);
      last[s] = l.seen[l.seen.size()-1].tsval;
      if (s == 0 || seq_lt(hi, last[s])) hi = last[s];
    end
    for (int s = 0; s < 3; s++)
    if (hi - last[s] > 20)
      fail_now($sformatf("test setup: session %0d last sent %0d ticks early", s, hi - last[s]));
    preset = hi + 32'h4000_0000 - 32'd25;
    c0     = env.cycle;
    reg_wr(R_TS_NOW, preset);
    for (int s = 0; s < 3; s++)
      `OTOE_WAIT(seen_after(s, c0) != null, 60 * 64 + 5000, $sformatf("idle ACK of session %0d", s))
    wait_cycles(40 * 64);
    for (int s = 0; s < 3; s++) begin
      otoe_peer_sess ps = env.peer.by_index(s);
      otoe_life_seen v = seen_after(s, c0);
      // The send time may be taken one tick before the TSval is stamped.
      if (!is_challenge(v, ps.rcv_nxt, ps.snd_nxt))
        fail_now($sformatf(
                 "session %0d idle segment seq %0d ack %0d flags %02x len %0d",
                 s,
                 v == null ? 0 : v.seq,
                 v == null ? 0 : v.ack,
                 v == null ? 0 : v.flags,
                 v == null ? 0 : v.len
                 ));
      else if (v.tsval - last[s] < 32'h4000_0000 - 1 || v.tsval - last[s] > 32'h4000_0000 + 4)
        fail_now($sformatf(
                 "session %0d idle ACK %0d ticks after its last segment, limit 2^30",
                 s,
                 v.tsval - last[s]
                 ));
      if (seen_count(s, c0) != 1)
        fail_now($sformatf("session %0d sent %0d segments in the idle time", s, seen_count(s, c0)));
    end
  end

  // PAWS at the peer takes the next data
  host_send(0, random_bytes(rng, 200));
  host_send(1, random_bytes(rng, 200));
  void'(peer_bytes(rng, 2, 200));
  life_final();
endtask

// PAWS across the wrap of both timestamp clocks, and a segment with an old
// TSval from before the wrap, which the engine drops and answers
task automatic t_life_paws_wrap();
  otoe_rng              rng = new(64'(seed));
  otoe_peer_sess        ps;
  otoe_life_sess        l;
  bit            [31:0] v;
  bit                   low = 0;
  bit                   high = 0;
  life_port();
  config_session(0);
  reg_wr(R_TS_NOW, 32'hFFFF_FFFF - 32'd120);
  env.peer.ts_shift = (32'hFFFF_FFFF - 32'd100) - env.peer.now_ts(env.cycle);
  life_open(0, 32'hEEEE_0E0E);
  ps = env.peer.by_index(0);
  l  = life.get(0);
  for (int round = 0; round < 30; round++) begin
    host_send(0, random_bytes(rng, 200 + rng.range(0, 800)));
    void'(peer_bytes(rng, 0, 300 + rng.range(0, 1200)));
    wait_cycles(600);
  end
  life_quiet();
  reg_rd(R_TS_NOW, v);
  if (v > 32'd1000) fail_now($sformatf("TS_NOW reads %0d after the wrap", v));
  foreach (l.seen[i])
    if (l.seen[i].has_ts) begin
      if (l.seen[i].tsval >= 32'hFFFF_FF00) high = 1;
      if (l.seen[i].tsval < 32'h0000_0100) low = 1;
    end
  if (!high || !low) fail_now($sformatf("engine TSvals before the wrap %0d, after %0d", high, low));
  if (env.peer.now_ts(env.cycle) > 32'd1000) fail_now("peer clock did not wrap");

  // an old TSval: dropped, answered with an ACK, TS.Recent kept
  begin
    otoe_seg       g = life.craft(env.peer, 0, TCP_ACK | TCP_PSH, env.cycle);
    otoe_rx_item   it;
    otoe_life_seen a;
    int            got = 0;
    int            now = 0;
    foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_MESSAGE && env.host.records[i].session == 0)
      got += env.host.records[i].data.size();
    g.payload = random_bytes(rng, 90);
    g.set_ts(env.peer.now_ts(env.cycle) - 32'd400, ps.ts_recent);
    it = inject(g);
    `OTOE_WAIT(it.end_cycle >= 0 && seen_after(0, it.end_cycle) != null, 5000,
               "ACK for a segment that fails PAWS")
    a = seen_after(0, it.end_cycle);
    if (!is_challenge(a, ps.rcv_nxt, ps.snd_nxt))
      fail_now($sformatf(
               "PAWS drop answered with seq %0d ack %0d flags %02x len %0d",
               a == null ? 0 : a.seq,
               a == null ? 0 : a.ack,
               a == null ? 0 : a.flags,
               a == null ? 0 : a.len
               ));
    wait_cycles(1000);
    foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_MESSAGE && env.host.records[i].session == 0)
      now += env.host.records[i].data.size();
    if (now != got)
      fail_now($sformatf("%0d bytes of a segment that fails PAWS delivered", now - got));
  end
  for (int round = 0; round < 4; round++) begin
    host_send(0, random_bytes(rng, 300));
    void'(peer_bytes(rng, 0, 400));
    wait_cycles(400);
  end
  life_final();
endtask

// A SEND whose payload read gets SLVERR gives back its bytes, cells and token:
// the SENDs after it use exactly the session's credit, cell quota and tokens.
task automatic t_life_send_slverr();
  otoe_rng              rng = new(64'(seed));
  otoe_peer_sess        ps;
  otoe_sq_entry         bad;
  bit            [31:0] v;
  int                   sizes                [4] = '{1400, 1400, 1400, 144};
  life_port();
  // 69 cells and 4 tokens are what the four SENDs need, and the 4,344 bytes are the
  // initial window of an SMSS of 1,448
  config_session(0, 1460, 0, 0, 16000, 4, 69);
  // no RTO while the ACKs are held
  reg_wr(R_RTO_MIN, 1000);
  life_open(0, 32'hF0F0_0F0F);
  ps = env.peer.by_index(0);
  wait_cycles(4 * 16000 + 2000);
  env.peer.ack_hold = 1;

  env.mem.add_error(64'h0000_0004_0000_0000, 64'h0000_0004_0001_0000);
  env.host.pay_next = 64'h0000_0004_0000_0000;
  bad = env.host.submit(OP_SEND, 0, random_bytes(rng, 1400));
  bad.exp_status = 4;
  env.host.pay_next = 64'h0000_0003_8000_0000;
  `OTOE_WAIT(bad.completions != 0, 10000, "completion of the SEND that failed")
  wait_cycles(200);
  reg_rd(R_DMA_STATUS, v);
  if (!v[0] || !v[2]) fail_now($sformatf("DMA_STATUS %h after a payload read error", v));
  reg_wr(R_IRQ_CAUSE, 32'h2);
  reg_wr(R_DMA_CTRL, 2);
  reg_wr(R_DMA_CTRL, 3);
  if (ps.stream.size() != 0) fail_now("bytes of the failed SEND reached the peer");

  foreach (sizes[i]) host_send(0, random_bytes(rng, sizes[i]));
  `OTOE_WAIT(ps.stream.size() == 4344, 8000,
             $sformatf("all 4,344 bytes sent without an ACK (%0d at the peer)", ps.stream.size()))
  env.peer.ack_hold = 0;
  env.peer.send_ack(ps, env.cycle);
  life_final();
endtask

// Commits of a four-tuple that another session has are refused
task automatic cfg_commit(int s, bit [15:0] lport, bit [15:0] rport, bit [31:0] rip,
                          output bit [31:0] v);
  int tries = 0;
  reg_wr(R_SESS_SEL, s);
  reg_wr(R_SESS_LOCAL_PORT, lport);
  reg_wr(R_SESS_REMOTE_PORT, rport);
  reg_wr(R_SESS_REMOTE_IP, rip);
  reg_wr(R_SESS_NH_MAC_LO, peer_mac(s) & 48'hFFFF_FFFF);
  reg_wr(R_SESS_NH_MAC_HI, {16'h0, peer_mac(s) >> 32});
  reg_wr(R_SESS_CMD, 1);
  do begin
    reg_rd(R_SESS_CMD, v);
    tries++;
  end while (v[0] && tries < 100);
  if (v[0]) fail_now($sformatf("SESS_CMD busy for session %0d", s));
endtask

task automatic expect_commit(int s, bit [15:0] lport, bit [15:0] rport, bit [31:0] rip, bit dup,
                             string what);
  bit [31:0] v;
  bit [31:0] cause;
  reg_wr(R_IRQ_CAUSE, 32'h8);
  cfg_commit(s, lport, rport, rip, v);
  reg_rd(R_IRQ_CAUSE, cause);
  if (v[1] != dup || v[2] != dup || cause[3] != dup)
    fail_now(
        $sformatf(
        "%s: REFUSED %0d DUPLICATE %0d CFG_ERROR %0d, expected %0d", what, v[1], v[2], cause[3], dup
        ));
endtask

task automatic t_life_dup_tuple();
  otoe_rng rng = new(64'(seed));
  life_port();
  config_session(0);
  config_session(3);
  expect_commit(1, local_port(0), remote_port(0), PEER_IP, 1, "tuple of a configured session");
  expect_commit(1, local_port(0), remote_port(1), PEER_IP, 0, "other remote port");
  expect_commit(1, local_port(1), remote_port(0), PEER_IP, 0, "other local port");
  expect_commit(1, local_port(0), remote_port(0), PEER_IP + 1, 0, "other remote IP");
  expect_commit(0, local_port(0), remote_port(0), PEER_IP, 0, "own tuple again");
  config_session(1);
  life_open(0, 32'h0BAD_0001);
  expect_commit(2, local_port(0), remote_port(0), PEER_IP, 1, "tuple of an open session");
  expect_commit(3, local_port(0), remote_port(0), PEER_IP, 1,
                "closed session asking for that tuple");
  config_session(2);
  // a refused commit changes nothing: session 3 still opens on its own tuple
  life_open(3, 32'h0BAD_0003);
  life_open(2, 32'h0BAD_0002);
  for (int s = 0; s < 4; s += 1) begin
    if (s == 1) continue;
    host_send(s, random_bytes(rng, 300));
    void'(peer_bytes(rng, s, 300));
  end
  life_final();
endtask

// Peer model self-test: engine segments made by hand go straight into the
// peer, and the peer's answers are taken from its channel before the engine
// sees them.
function automatic otoe_peer_sess selftest_sess(int index);
  otoe_peer_sess ps = env.peer.add(
      index, PEER_IP, remote_port(index), local_port(index), peer_mac(index)
  );
  ps.state      = PEER_ESTABLISHED;
  ps.irs        = 32'd1000;
  ps.rcv_nxt    = 32'd1001;
  ps.right_edge = 32'd1001 + 32'd65535;
  ps.iss        = 32'd5000;
  ps.snd_una    = 32'd5001;
  ps.snd_nxt    = 32'd5001;
  ps.snd_wnd    = 65535;
  ps.ts_on      = 0;
  ps.ws_on      = 0;
  ps.engine_mss = 1460;
  return ps;
endfunction

function automatic void engine_seg(otoe_peer_sess ps, bit [7:0] flags, bit [31:0] seq,
                                   bit [31:0] ack, int len);
  otoe_seg g = new();
  g.src_port = ps.engine_port;
  g.dst_port = ps.port;
  g.flags    = flags;
  g.seq      = seq;
  g.ack      = ack;
  g.window   = 16'hFFFF;
  for (int i = 0; i < len; i++) g.payload.push_back(8'(i));
  env.peer.segment(ps, g, env.cycle);
endfunction

// The peer's one answer since the last call, checked and taken away
function automatic void peer_answer(bit [7:0] flags, bit [31:0] seq, bit [31:0] ack, string what);
  otoe_seg g = new();
  if (env.to_engine.items.size() != 1) begin
    fail_now($sformatf("%s: %0d answers from the peer", what, env.to_engine.items.size()));
    env.to_engine.items = {};
    return;
  end
  void'(g.parse(env.to_engine.items[0].bytes));
  env.to_engine.items = {};
  if (g.flags != flags || g.seq != seq || g.ack != ack)
    fail_now($sformatf(
             "%s: peer sent flags %02x seq %0d ack %0d, expected %02x %0d %0d",
             what,
             g.flags,
             g.seq,
             g.ack,
             flags,
             seq,
             ack
             ));
endfunction

function automatic void expect_life(int index, otoe_life_state_e state, string what);
  otoe_life_sess l = life.get(index);
  if (l.state != state)
    fail_now($sformatf("%s: peer state %0d, expected %0d", what, l.state, state));
endfunction

task automatic t_selftest_life_peer();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  otoe_life_sess l;
  reset_engine();
  init_port();
  life_setup();
  wait_cycles(10);

  // passive side: data and FIN, a resent FIN, then the peer's FIN and its ACK
  ps = selftest_sess(60);
  engine_seg(ps, TCP_ACK | TCP_PSH | TCP_FIN, 1001, 5001, 100);
  peer_answer(TCP_ACK, 5001, 1102, "FIN after data");
  expect_life(60, LIFE_CLOSE_WAIT, "FIN after data");
  engine_seg(ps, TCP_ACK | TCP_FIN, 1101, 5001, 0);
  peer_answer(TCP_ACK, 5001, 1102, "resent FIN");
  if (!life.offer(env.peer, 60, random_bytes(rng, 4))) fail_now("peer refused data before its FIN");
  env.peer.step(env.cycle);
  peer_answer(TCP_ACK | TCP_PSH, 5001, 1102, "data in CLOSE_WAIT");
  engine_seg(ps, TCP_ACK, 1102, 5005, 0);
  life.close(60);
  life.step(env.peer, env.cycle);
  peer_answer(TCP_ACK | TCP_FIN, 5005, 1102, "FIN of the peer");
  expect_life(60, LIFE_LAST_ACK, "FIN of the peer");
  if (life.offer(env.peer, 60, random_bytes(rng, 4))) fail_now("peer took data after its FIN");
  engine_seg(ps, TCP_ACK, 1102, 5006, 0);
  expect_life(60, LIFE_CLOSED, "ACK of the peer's FIN");
  if (ps.state != PEER_CLOSED) fail_now("peer session not closed after LAST_ACK");

  // active side: FIN_WAIT_1, FIN_WAIT_2, TIME_WAIT, a resent FIN, expiry
  ps = selftest_sess(61);
  life.close(61);
  life.step(env.peer, env.cycle);
  peer_answer(TCP_ACK | TCP_FIN, 5001, 1001, "active FIN");
  expect_life(61, LIFE_FIN_WAIT_1, "active FIN");
  engine_seg(ps, TCP_ACK, 1001, 5002, 0);
  expect_life(61, LIFE_FIN_WAIT_2, "ACK of the active FIN");
  engine_seg(ps, TCP_ACK | TCP_FIN, 1001, 5002, 0);
  peer_answer(TCP_ACK, 5002, 1002, "FIN in FIN_WAIT_2");
  expect_life(61, LIFE_TIME_WAIT, "FIN in FIN_WAIT_2");
  engine_seg(ps, TCP_ACK | TCP_FIN, 1001, 5002, 0);
  peer_answer(TCP_ACK, 5002, 1002, "resent FIN in TIME_WAIT");
  l = life.get(61);
  if (l.tw_end != env.cycle + life.tw_cycles) fail_now("TIME_WAIT not restarted");
  l.tw_end = env.cycle;
  life.step(env.peer, env.cycle);
  expect_life(61, LIFE_CLOSED, "TIME_WAIT expiry");

  // simultaneous close, and the FIN that acknowledges ours
  ps = selftest_sess(62);
  life.close(62);
  life.step(env.peer, env.cycle);
  peer_answer(TCP_ACK | TCP_FIN, 5001, 1001, "simultaneous FIN");
  engine_seg(ps, TCP_ACK | TCP_FIN, 1001, 5001, 0);
  peer_answer(TCP_ACK, 5002, 1002, "engine FIN in FIN_WAIT_1");
  expect_life(62, LIFE_CLOSING, "engine FIN in FIN_WAIT_1");
  engine_seg(ps, TCP_ACK, 1002, 5002, 0);
  expect_life(62, LIFE_TIME_WAIT, "ACK in CLOSING");
  ps = selftest_sess(63);
  life.close(63);
  life.step(env.peer, env.cycle);
  peer_answer(TCP_ACK | TCP_FIN, 5001, 1001, "FIN before a FIN-ACK");
  engine_seg(ps, TCP_ACK | TCP_FIN, 1001, 5002, 0);
  peer_answer(TCP_ACK, 5002, 1002, "FIN that acknowledges ours");
  expect_life(63, LIFE_TIME_WAIT, "FIN that acknowledges ours");

  // probes, RSTs and a silent peer
  ps = selftest_sess(59);
  engine_seg(ps, TCP_ACK, 1000, 5001, 0);
  peer_answer(TCP_ACK, 5001, 1001, "keepalive");
  if (life.get(59).probes != 1) fail_now("keepalive not counted");
  engine_seg(ps, TCP_ACK | TCP_RST, 1002, 5001, 0);
  expect_life(59, LIFE_OPEN, "RST beside rcv_nxt");
  engine_seg(ps, TCP_ACK | TCP_RST, 1001, 5001, 0);
  expect_life(59, LIFE_CLOSED, "RST at rcv_nxt");
  if (env.to_engine.items.size() != 0) fail_now("answer to an RST");
  ps = selftest_sess(58);
  l = life.get(58);
  l.dead = 1;
  engine_seg(ps, TCP_SYN, 1000, 0, 0);
  engine_seg(ps, TCP_ACK, 1000, 5001, 0);
  if (l.syns != 1 || l.probes != 1 || env.to_engine.items.size() != 0)
    fail_now($sformatf(
             "silent peer: %0d SYNs, %0d probes, %0d answers",
             l.syns,
             l.probes,
             env.to_engine.items.size()
             ));

  // take the hand-made sessions away before the end checks
  for (int i = env.peer.sess.size() - 1; i >= 0; i--)
    if (env.peer.sess[i].index >= 58) env.peer.sess.delete(i);
  final_checks(0);
endtask
