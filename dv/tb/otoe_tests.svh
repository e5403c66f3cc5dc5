// Top-level tests, included in otoe_tb

// Handshake, one host message, one committed trigger with a late field
task automatic t_e2e_basic();
  otoe_rng   rng = new(64'(seed));
  otoe_tpl   p;
  otoe_trig  t;
  bytes_t    msg;
  bit [31:0] iss = 32'h1111_0101;
  bring_up(1);
  msg = random_bytes(rng, 100);
  host_send(0, msg);
  `OTOE_WAIT(all_complete() && peers_settled(), 20000, "host message delivered and acknowledged")
  p = make_template(rng, 0, 64, 1);
  load_template(p);
  t = fire(rng, env.cycle + 10, 0, 0);
  t.expect_reason = 0;
  wait_quiet();
  if (!t.outcome_seen) fail_now("trigger has no outcome");
  else begin
    if (t.status != 0) fail_now($sformatf("trigger status %0d", t.status));
    if (t.seq != iss + 1 + 100)
      fail_now($sformatf("trigger seq %0d, expected %0d", t.seq, iss + 101));
  end
  final_checks();
endtask

// Beats left in the frame on the transmit port, -1 when not yet known.
function automatic int beats_left();
  otoe_tx_frame f = env.mac_tx.cur;
  int           total;
  if (f == null || f.bytes.size() < 18) return -1;
  total = 14 + int'({f.bytes[16], f.bytes[17]});
  return (total + 7) / 8 - f.present.size();
endfunction

// Triggers at every offset around the end of frames of another kind.
task automatic sweep_offsets(otoe_rng rng, int s, int tpl, int lo, int hi, int min_bytes,
                             int max_bytes, bit host);
  for (int off = lo; off <= hi; off++) begin
    longint end_cycle = -1;
    longint limit = env.cycle + 20000;
    int     left;
    if (host) host_send(s, random_bytes(rng, min_bytes + rng.range(0, max_bytes - min_bytes)));
    while (env.cycle < limit && end_cycle < 0) begin
      @(negedge clk);
      left = beats_left();
      if (left >= 0 && env.mac_tx.cur.bytes.size() < 32 && !env.trig.frame_fast.exists(
              env.mac_tx.cur.index
          ) && env.trig.outstanding.size() == 0 && env.trig.actions.size() == 0) begin
        int total = 14 + int'({env.mac_tx.cur.bytes[16], env.mac_tx.cur.bytes[17]});
        if (total >= min_bytes && total <= max_bytes + 100)
          end_cycle = env.mac_tx.cur.present[env.mac_tx.cur.present.size()-1] + (total + 7) / 8 -
              env.mac_tx.cur.present.size();
      end
    end
    if (end_cycle < 0) begin
      fail_now($sformatf("no frame of %0d to %0d bytes for offset %0d", min_bytes, max_bytes, off));
      return;
    end
    if (end_cycle + off > env.cycle + 1) void'(fire(rng, end_cycle + off, s, tpl));
    `OTOE_WAIT(env.trig.pending() == 0, 5000, "sweep trigger outcome")
  end
endtask

task automatic t_trig_latency();
  otoe_rng rng = new(64'(seed));
  int      lens                 [4] = '{20, 64, 100, 128};
  bring_up(4);
  for (int i = 0; i < 4; i++) load_template(make_template(rng, i, lens[i], 1 + i % 3));

  // idle port
  for (int n = 0; n < 200; n++) begin
    `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle port")
    wait_cycles(rng.range(0, 12));
    void'(fire(rng, env.cycle + 2, rng.range(0, 3), rng.range(0, 3)));
  end

  // two slots back to back
  for (int n = 0; n < 50; n++) begin
    longint at;
    `OTOE_WAIT(env.trig.pending() == 0, 5000, "trigger pair")
    at = env.cycle + 2;
    void'(fire(rng, at, rng.range(0, 3), rng.range(0, 3)));
    void'(fire(rng, at + 1 + rng.range(0, 6), rng.range(0, 3), rng.range(0, 3)));
  end

  // idle port with tready backpressure
  env.mac_tx.ready_pct = 60;
  for (int n = 0; n < 50; n++) begin
    `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle port with backpressure")
    wait_cycles(rng.range(0, 12));
    void'(fire(rng, env.cycle + 2, rng.range(0, 3), rng.range(0, 3)));
  end
  `OTOE_WAIT(env.trig.pending() == 0, 5000, "backpressure phase")

  // The sweeps place each trigger at an exact offset from a predicted last
  // beat, so tready stays high from here on.
  env.mac_tx.ready_pct = 100;

  // around the end of host frames and of ACK frames
  sweep_offsets(rng, 1, 3, -8, 5, 200, 1400, 1);
  env.peer.send_data(2, random_bytes(rng, 20000));
  env.add_rx_msg(2, 20000);
  sweep_offsets(rng, 2, 0, -5, 5, 54, 90, 0);
  wait_quiet();
  $display("trig_latency: %0d triggers checked, largest latency %0d cycles",
           env.trig.latency_checked, env.trig.latency_max);
  final_checks();
endtask

// Aborts at every stage of a frame, stale tags, late misses, no decision
task automatic t_abort_spec();
  otoe_rng  rng = new(64'(seed));
  otoe_tpl  p;
  otoe_trig t;
  longint   at;
  int       beats;
  bring_up(1);
  p = make_template(rng, 0, 128, 2);
  load_template(p);
  beats = (66 + 128 + 7) / 8;

  // abort before the first beat, at the first beat, at beats inside, at the last
  for (int k = -2; k < beats; k++) begin
    if (k > 3 && k < beats - 2 && k % 5 != 0) continue;
    `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle before abort case")
    at = env.cycle + 3;
    t  = env.trig.trigger(at, 0, 0);
    for (int i = 0; i < 2; i++)
    if (p.late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()});
    env.trig.decide(t, at + 3 + k, 0);
    `OTOE_WAIT(env.trig.pending() == 0, 5000, "abort outcome")
    // a committed frame after each abort reuses the sequence
    if (k % 3 == 0) begin
      void'(fire(rng, env.cycle + 3, 0, 0));
      `OTOE_WAIT(env.trig.pending() == 0, 5000, "commit after abort")
    end
  end

  check_counter(C_STALE_TAG, env.trig.stale, "STALE_TAG after the abort cases");

  // a beat held by tready
  env.mac_tx.ready_pct = 40;
  for (int k = 2; k < beats; k += 4) begin
    `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle before held abort")
    at = env.cycle + 3;
    t  = env.trig.trigger(at, 0, 0);
    for (int i = 0; i < 2; i++)
    if (p.late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()});
    env.trig.decide(t, at + 3 + k, 0);
    `OTOE_WAIT(env.trig.pending() == 0, 5000, "held abort outcome")
  end
  env.mac_tx.default_ready();

  // stale tags: the aborted frame's tag, then slot reuse over a full generation
  `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle before stale tags")
  begin
    int old_tag = t.tag;
    at = env.cycle + 3;
    env.trig.late(null, at, 0, 64'h1, old_tag);
    env.trig.decide(null, at + 1, 1, old_tag);
    wait_cycles(10);
    for (int n = 0; n < 9; n++) begin
      `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle for slot reuse")
      t = fire(rng, env.cycle + 3, 0, 0);
      env.trig.decide(null, env.cycle + 4, 0, old_tag);
      `OTOE_WAIT(env.trig.pending() == 0, 5000, "slot reuse outcome")
    end
  end

  check_counter(C_STALE_TAG, env.trig.stale, "STALE_TAG after the stale-tag cases");

  // late field after its deadline: field 0 sits in beat (66 + off) / 8
  for (int d = -1; d <= 1; d++) begin
    int k0 = (66 + p.late_off[0]) / 8;
    `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle before late miss")
    at = env.cycle + 3;
    t  = env.trig.trigger(at, 0, 0);
    env.trig.late(t, at + 3 + k0 - 2 + d, 0, {rng.next32(), rng.next32()});
    if (p.late_en[1]) env.trig.late(t, at + 1, 1, {rng.next32(), rng.next32()});
    env.trig.decide(t, at + 2, 1);
    `OTOE_WAIT(env.trig.pending() == 0, 5000, "late miss outcome")
  end

  check_counter(C_STALE_TAG, env.trig.stale, "STALE_TAG after the late-miss cases");

  // abort in the cycle of the last late field
  `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000,
             "idle before abort with late field")
  at = env.cycle + 3;
  t  = env.trig.trigger(at, 0, 0);
  env.trig.late(t, at + 1, 0, {rng.next32(), rng.next32()});
  if (p.late_en[1]) env.trig.late(t, at + 4, 1, {rng.next32(), rng.next32()});
  env.trig.decide(t, at + 4, 0);
  `OTOE_WAIT(env.trig.pending() == 0, 5000, "abort with late field outcome")

  check_counter(C_STALE_TAG, env.trig.stale, "STALE_TAG after the abort with the last late field");

  // no decision by the last beat, then a decision after it
  `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle before no decision")
  at = env.cycle + 3;
  t  = env.trig.trigger(at, 0, 0);
  for (int i = 0; i < 2; i++)
    if (p.late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()});
  env.trig.decide(t, at + 3 + beats + 4, 1);
  `OTOE_WAIT(env.trig.pending() == 0, 5000, "no decision outcome")

  check_counter(C_STALE_TAG, env.trig.stale, "STALE_TAG after the no-decision case");

  // commit at the last beat
  `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 5000, "idle before last-beat commit")
  at = env.cycle + 3;
  t  = env.trig.trigger(at, 0, 0);
  for (int i = 0; i < 2; i++)
    if (p.late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()});
  env.trig.decide(t, at + 3 + beats - 1, 1);
  wait_quiet();
  final_checks();
endtask

// One session's fast-path frame, then a host message, an ACK and a second
// trigger back to back, after a commit and after an abort.
task automatic t_dr1_seq();
  otoe_rng  rng = new(64'(seed));
  otoe_tpl  p;
  otoe_trig t1;
  otoe_trig t2;
  longint   at;
  int       beats;
  bring_up(1);
  p = make_template(rng, 0, 64, 1);
  load_template(p);
  beats = (66 + 64 + 7) / 8;
  for (int commit = 1; commit >= 0; commit--)
    for (int off = 0; off < 8; off++) begin
      `OTOE_WAIT(env.trig.pending() == 0 && all_complete() && !env.mac_tx.busy(), 20000,
                 "idle before case")
      // host message and peer data queued just ahead so that both wait behind the trigger
      host_send(0, random_bytes(rng, 40 + rng.range(0, 200)));
      env.peer.send_data(0, random_bytes(rng, 30));
      env.add_rx_msg(0, 30);
      at = env.cycle + 2 + rng.range(0, 40);
      t1 = env.trig.trigger(at, 0, 0);
      if (p.late_en[0]) env.trig.late(t1, at + 1, 0, {rng.next32(), rng.next32()});
      env.trig.decide(t1, at + 3 + beats - 1, commit);
      begin
        longint at2 = at + 3 + beats - 1 - 4 + off;
        t2 = env.trig.trigger(at2, 0, 0);
        if (p.late_en[0])
          env.trig.late(t2, at2 + 1 + (at2 + 1 == at + 1 ? 1 : 0), 0, {rng.next32(), rng.next32()});
        env.trig.decide(t2, at2 + 2 + (at2 + 2 == at + 3 + beats - 1 ? 1 : 0), 1);
      end
      `OTOE_WAIT(env.trig.pending() == 0, 5000, "trigger pair outcome")
      // the early-commit-then-late-miss case
      at = env.cycle + 3;
      t1 = env.trig.trigger(at, 0, 0);
      env.trig.decide(t1, at + 1, 1);
      if (p.late_en[0]) env.trig.late(t1, at + 3 + (66 + p.late_off[0]) / 8 - 1, 0, 64'h55);
      else env.trig.decide(t1, at + 2, 0);
      `OTOE_WAIT(env.trig.pending() == 0, 5000, "early commit outcome")
    end
  wait_quiet();
  final_checks();
endtask

// Framed messages from the peer, out-of-order and overlapping segments,
// back-to-back ACKs
task automatic t_rx_stream();
  otoe_rng       rng = new(64'(seed));
  otoe_tpl       f = new();
  otoe_peer_sess ps;
  bytes_t        data;
  int            base;
  reset_engine();
  init_port();
  init_rings();
  // framing template: 2-byte big-endian length at offset 0, counting the whole message
  f.id       = 7;
  f.len      = 8;
  f.mlen_en  = 1;
  f.mlen_off = 0;
  f.mlen_w   = 2;
  f.mlen_be  = 1;
  f.mlen_adj = 0;
  for (int j = 0; j < 8; j++) f.data[j] = 8'(j);
  load_template(f);
  config_session(0, 1460, 1, 7);
  config_session(1);
  open_session(0, 32'hFFFF_F000);
  open_session(1, 32'h0000_1000);
  env.dupack_ok = 1;

  // framed messages of 4 to 3000 bytes
  for (int m = 0; m < 30; m++) begin
    int     n = (m % 5 == 0) ? rng.range(1500, 3000) : rng.range(4, 200);
    bytes_t b = random_bytes(rng, n);
    b[0] = 8'(n >> 8);
    b[1] = 8'(n);
    env.peer.send_data(0, b);
    env.add_rx_msg(0, n);
  end
  env.peer.send_data(1, random_bytes(rng, 5000));
  env.add_rx_msg(1, 5000);
  `OTOE_WAIT(peers_settled(), 50000, "peer data acknowledged")

  // out of order, then in order, then overlapping
  ps      = env.peer.by_index(1);
  ps.hold = 1;
  base    = ps.out.size();
  data    = random_bytes(rng, 300);
  env.peer.send_data(1, data);
  env.add_rx_msg(1, 300);
  begin
    otoe_seg g;
    int      starts[3] = '{100, 0, 100};
    int      lens  [3] = '{100, 150, 200};
    for (int k = 0; k < 3; k++) begin
      g     = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
      g.seq = ps.iss + 1 + 32'(base + starts[k]);
      for (int j = 0; j < lens[k]; j++) g.payload.push_back(data[starts[k]+j]);
      env.mac_rx.send(g.build(), 0, "retrans");
      env.inject_lo = ps.iss + 1 + 32'(base);
      env.inject_hi = ps.iss + 1 + 32'(base + 300);
      wait_cycles(60);
    end
    ps.snd_nxt = ps.iss + 1 + 32'(base + 300);
    ps.hold    = 0;
  end
  `OTOE_WAIT(peers_settled(), 50000, "reordered data acknowledged")

  // a frame with a bad FCS at the next sequence number must be dropped and counted
  begin
    otoe_seg g = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
    g.payload = random_bytes(rng, 80);
    env.mac_rx.send(g.build(), 1);
    `OTOE_WAIT(env.mac_rx.idle(), 1000, "bad frame sent")
    wait_cycles(100);
    check_counter(C_RX_BAD_FCS, 1, "RX_BAD_FCS");
  end

  // back-to-back ACKs on one session: the peer holds its ACKs, then sends one
  // per segment without gaps
  begin
    otoe_peer_sess        p0 = env.peer.by_index(0);
    bit            [31:0] acks                      [$];
    env.peer.ack_hold = 1;
    for (int m = 0; m < 16; m++) host_send(0, random_bytes(rng, 20 + rng.range(0, 40)));
    acks = {};
    begin
      bit [31:0] a = env.trig.ms[0].iss + 1;
      foreach (env.host.entries[tag])
      if (env.host.entries[tag].opcode == OP_SEND && env.host.entries[tag].session == 0) begin
        a += 32'(env.host.entries[tag].payload.size());
        acks.push_back(a);
      end
    end
    // A SEND completes when its payload is fetched, before its segment is
    // sent, so the wait is for the last message's end at the peer.
    `OTOE_WAIT(all_complete() && p0.rcv_nxt == acks[$], 50000, "host messages sent")
    wait_cycles(50);
    env.mac_rx.gap_max = 0;
    foreach (acks[i]) begin
      otoe_seg g = env.peer.make(p0, TCP_ACK, env.cycle);
      g.ack = acks[i];
      env.mac_rx.send(g.build());
    end
    p0.ack_pending    = 0;
    env.peer.ack_hold = 0;
  end
  wait_quiet();
  final_checks();
endtask

// Every refusal reason
task automatic t_refusals();
  otoe_rng       rng = new(64'(seed));
  otoe_trig      t;
  otoe_tpl       p;
  otoe_tpl       bad;
  otoe_peer_sess ps;
  int            n;

  // not ready: triggers during reset and init
  tbif.rst <= 1'b1;
  wait_cycles(3);
  tbif.rst <= 1'b0;
  for (int i = 0; i < 20; i++) begin
    t = env.trig.trigger(env.cycle + 2 + i, 0, 0);
    t.expect_reason = 1;
  end
  `OTOE_WAIT(env.init_done, 4 * SESSIONS + 200, "init done")
  wait_cycles(30);
  init_port();
  init_rings();
  config_session(0);
  config_session(1, 1460, 0, 0, 60000, 1);
  config_session(2, 1460, 0, 0, 0, 0, 2);
  config_session(3);
  open_session(0, 32'h0100_0000);
  open_session(1, 32'h0200_0000);
  open_session(2, 32'h0300_0000);
  p = make_template(rng, 0, 128, 1);
  load_template(p);

  // not established: configured but not opened, and never configured
  t = fire(rng, env.cycle + 3, 3, 0);
  t.expect_reason = 2;
  t = fire(rng, env.cycle + 10, 5, 0);
  t.expect_reason = 2;
  `OTOE_WAIT(env.trig.pending() == 0, 2000, "not established")

  // template invalid: never loaded, and a refused descriptor
  t = fire(rng, env.cycle + 3, 0, 9);
  t.expect_reason = 7;
  `OTOE_WAIT(env.trig.pending() == 0, 2000, "template invalid")
  bad          = make_template(rng, 4, 64, 1);
  bad.comp_en  = 1;
  bad.comp_off = bad.late_off[0];
  load_template(bad);
  t = fire(rng, env.cycle + 3, 0, 4);
  t.expect_reason = 7;
  `OTOE_WAIT(env.trig.pending() == 0, 2000, "refused descriptor")

  // busy: two undecided frames hold both slots
  begin
    longint   at = env.cycle + 3;
    otoe_trig a = env.trig.trigger(at, 0, 0);
    otoe_trig b = env.trig.trigger(at + 1, 0, 0);
    a.expect_reason = 0;
    b.expect_reason = 0;
    t = env.trig.trigger(at + 2, 0, 0);
    t.expect_reason = 6;
    if (p.late_en[0]) begin
      env.trig.late(a, at + 3, 0, 1);
      env.trig.late(b, at + 4, 0, 2);
    end
    env.trig.decide(a, at + 5, 1);
    env.trig.decide(b, at + 6, 1);
    `OTOE_WAIT(env.trig.pending() == 0, 3000, "busy")
  end

  // rate limited: one token, refilled every 60000 cycles
  t = fire(rng, env.cycle + 3, 1, 0);
  t.expect_reason = 0;
  `OTOE_WAIT(env.trig.pending() == 0, 3000, "first token")
  t = fire(rng, env.cycle + 3, 1, 0);
  t.expect_reason = 5;
  `OTOE_WAIT(env.trig.pending() == 0, 3000, "rate limited")

  // buffer full: a quota of two cells, held by an unacknowledged frame
  ps                 = env.peer.by_index(2);
  env.loss_mode      = 1;
  env.peer.loss_mode = 1;
  env.peer.ack_hold  = 1;
  t                  = fire(rng, env.cycle + 3, 2, 0);
  t.expect_reason    = 0;
  `OTOE_WAIT(env.trig.pending() == 0, 3000, "quota frame")
  t = fire(rng, env.cycle + 3, 2, 0);
  t.expect_reason = 8;
  `OTOE_WAIT(env.trig.pending() == 0, 3000, "buffer full")
  env.peer.ack_hold = 0;
  env.peer.send_ack(ps, env.cycle);
  `OTOE_WAIT(peers_settled(), 5000, "quota released")

  // no window: the peer closes its window
  ps = env.peer.by_index(0);
  ps.zero_window = 1;
  env.peer.send_ack(ps, env.cycle);
  wait_cycles(200);
  t = fire(rng, env.cycle + 3, 0, 0);
  t.expect_reason = 3;
  `OTOE_WAIT(env.trig.pending() == 0, 3000, "no window")
  ps.zero_window = 0;
  env.peer.send_ack(ps, env.cycle);
  wait_cycles(200);

  // no cwnd: the peer holds its ACKs until cwnd runs out, and the RTO may resend
  env.loss_mode      = 1;
  env.peer.loss_mode = 1;
  env.peer.ack_hold  = 1;
  n                  = 0;
  do begin
    t = fire(rng, env.cycle + 3, 0, 0);
    `OTOE_WAIT(env.trig.pending() == 0, 3000, "cwnd trigger")
    n++;
  end while (t.accepted && n < 400);
  if (t.accepted) fail_now("400 triggers accepted without an ACK");
  else if (t.reason != 4)
    fail_now($sformatf(
             "refusal after %0d unacknowledged triggers is %0d, expected 4 (no cwnd)", n, t.reason
             ));
  env.peer.ack_hold = 0;
  env.peer.send_ack(ps, env.cycle);
  wait_quiet();
  final_checks();
endtask

// Host messages on many sessions, one session blocked, ring wrap, AXI errors
task automatic t_host_many();
  otoe_rng              rng = new(64'(seed));
  otoe_peer_sess        ps0;
  otoe_sq_entry         e;
  bit            [31:0] v;
  reset_engine();
  init_port();
  init_rings(3, 10);
  for (int s = 0; s < 8; s++) config_session(s);
  for (int s = 0; s < 8; s++) open_session(s, 32'h0A00_0000 * (s + 1));

  // session 0 closes its window, then twelve messages for it lead the ring
  ps0 = env.peer.by_index(0);
  ps0.zero_window = 1;
  env.peer.send_ack(ps0, env.cycle);
  wait_cycles(300);
  for (int m = 0; m < 12; m++) host_send(0, random_bytes(rng, 1000 + rng.range(0, 400)));
  for (int m = 0; m < 4; m++)
    for (int s = 1; s < 8; s++) host_send(s, random_bytes(rng, 100 + rng.range(0, 1300)));
  `OTOE_WAIT(env.peer.by_index(7).stream.size() != 0 && env.peer.by_index(1
                 ).segments >= 4 && env.peer.by_index(7).segments >= 4, 60000,
                 "other sessions sent while session 0 is blocked")
  if (ps0.stream.size() != 0) fail_now("session 0 sent into a closed window");
  ps0.zero_window = 0;
  env.peer.send_ack(ps0, env.cycle);
  `OTOE_WAIT(all_complete() && peers_settled(), 100000, "all messages delivered")

  // completion statuses: too long, not established, unknown opcode, CLOSE, NOP
  host_send(1, random_bytes(rng, effective_mss(1) + 1), 2);
  host_send(9, random_bytes(rng, 10), 1);
  e = env.host.submit(9, 1, no_bytes);
  e.exp_status = 5;
  e = env.host.submit(OP_CLOSE, 9, no_bytes);
  e.exp_status = 1;
  e = env.host.submit(OP_NOP, 1, no_bytes);
  e.exp_status = 0;
  `OTOE_WAIT(all_complete(), 20000, "status entries")

  // payload read error halts the submission ring
  env.mem.add_error(64'h0000_0004_0000_0000, 64'h0000_0004_0001_0000);
  env.host.pay_next = 64'h0000_0004_0000_0000;
  host_send(2, random_bytes(rng, 100), 4);
  env.host.pay_next = 64'h0000_0003_8000_0000;
  host_send(3, random_bytes(rng, 100), 0);
  wait_cycles(3000);
  reg_rd(R_DMA_STATUS, v);
  if (!v[0] || !v[2]) fail_now($sformatf("DMA_STATUS %h after a payload read error", v));
  reg_rd(R_IRQ_CAUSE, v);
  if (!v[1]) fail_now($sformatf("IRQ_CAUSE %h after a payload read error", v));
  reg_wr(R_IRQ_CAUSE, 32'h2);
  reg_wr(R_DMA_CTRL, 2);
  reg_wr(R_DMA_CTRL, 3);
  `OTOE_WAIT(all_complete() && peers_settled(), 50000, {"ring restarted:", not_settled()})
  reg_rd(R_DMA_STATUS, v);
  if (v[0]) fail_now($sformatf("DMA_STATUS %h after restart", v));
  wait_quiet();
  final_checks();
endtask

// A dropped data segment comes back through the RTO
task automatic t_rto_basic();
  otoe_rng rng = new(64'(seed));
  bit [31:0] ts0;
  bit [31:0] ts1;
  bring_up(1);
  // the timers run on the timestamp clock, 64 cycles a tick here
  reg_rd(R_TS_NOW, ts0);
  wait_cycles(6400);
  reg_rd(R_TS_NOW, ts1);
  if (ts1 - ts0 < 99 || ts1 - ts0 > 101) begin
    bit [31:0] tick;
    reg_rd(R_TS_TICK, tick);
    fail_now($sformatf(
             "TS_NOW moved %0d ticks in 6400 cycles, TS_TICK reads %0d, expected 100 ticks at 64",
             ts1 - ts0,
             tick
             ));
  end
  env.loss_mode      = 1;
  env.peer.loss_mode = 1;
  env.to_peer.drop_list.push_back(0);
  for (int m = 0; m < 3; m++) host_send(0, random_bytes(rng, 200 + rng.range(0, 800)));
  `OTOE_WAIT(all_complete() && peers_settled(), 100000, "recovery by RTO")
  if (env.to_peer.dropped != 1)
    fail_now($sformatf("channel dropped %0d segments", env.to_peer.dropped));
  wait_quiet();
  final_checks();
endtask

// Reset with traffic on every port, then an access on every port in the
// first cycle after init
task automatic t_reset_traffic();
  otoe_rng           rng = new(64'(seed));
  otoe_tpl           p;
  otoe_reg_op        rd_id;
  otoe_reg_op        wr_pi;
  bytes_t            arp;
  longint            init_cycle;
  bit         [31:0] v;
  bring_up(2);
  p = make_template(rng, 0, 128, 1);
  load_template(p);
  for (int m = 0; m < 6; m++) host_send(m % 2, random_bytes(rng, 1000 + rng.range(0, 400)));
  env.peer.send_data(1, random_bytes(rng, 8000));
  `OTOE_WAIT(env.mac_tx.busy() && !env.mac_rx.idle() && env.mem.reads.size() != 0, 20000,
             "traffic on every port")
  void'(fire(rng, env.cycle + 2, 0, 0));
  wait_cycles(4);

  // reset: the models forget the old sessions
  tbif.rst <= 1'b1;
  wait_cycles(3);
  env.reset_models();
  arp = {};
  for (int i = 0; i < 6; i++) arp.push_back(8'hFF);
  for (int i = 5; i >= 0; i--) arp.push_back(peer_mac(0) [8*i+:8]);
  arp.push_back(8'h08);
  arp.push_back(8'h06);
  for (int i = 0; i < 28; i++) arp.push_back(8'(i));
  env.mac_rx.send(arp);
  rd_id = env.axil.read(R_ID);
  wr_pi = env.axil.write(R_SQ_PI, 1);
  env.host.write_entry(env.host.submit(OP_NOP, 0, no_bytes));
  env.host.pending = {};
  env.host.entries[env.host.next_tag-1].exp_status = 0;
  tbif.rst <= 1'b0;
  // trigger, late field and decision offered every cycle until init ends
  for (int c = 2; c < 4 * SESSIONS + 100; c++) begin
    t_hold_offer(c);
  end
  `OTOE_WAIT(env.init_done, 4 * SESSIONS + 200, "init done")
  init_cycle = env.init_done_cycle;
  `OTOE_WAIT(rd_id.done && wr_pi.done, 100, "register accesses after init")
  if (rd_id.data != 32'h4F544F45)
    fail_now($sformatf("ID read in the first cycle reads %h", rd_id.data));
  if (rd_id.accept_cycle != init_cycle || wr_pi.accept_cycle != init_cycle)
    fail_now($sformatf(
             "register accesses accepted in %0d and %0d, init ended in %0d",
             rd_id.accept_cycle,
             wr_pi.accept_cycle,
             init_cycle
             ));
  `OTOE_WAIT(env.trig.actions.size() == 0, 4 * SESSIONS + 200, "offers drained")
  reg_rd(R_SQ_PI, v);
  if (v[15:0] != 1) fail_now($sformatf("SQ_PI reads %0d after the doorbell", v));
  reg_rd(R_RQ_PI, v);
  if (v != 0) fail_now($sformatf("RQ_PI reads %0d after reset", v));
  env.host.sq_pi = 1;
  init_port();
  init_rings();
  `OTOE_WAIT(all_complete(), 5000, "NOP from the first-cycle doorbell")
  `OTOE_WAIT(env.host.records.size() >= 2, 5000, "raw frame record")
  begin
    bit found = 0;
    foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_RAW && env.host.records[i].data.size() >= arp.size()) begin
      found = 1;
      for (int j = 0; j < arp.size(); j++) if (env.host.records[i].data[j] != arp[j]) found = 0;
    end
    if (!found) fail_now("ARP frame offered in the first cycle was not passed to the host");
  end

  // normal operation afterwards
  config_session(0);
  open_session(0, 32'h7000_0001);
  host_send(0, random_bytes(rng, 300));
  load_template(p);
  void'(fire(rng, env.cycle + 5, 0, 0));
  wait_quiet();
  final_checks(0);
  check_counter(C_TRIG_ACCEPT, env.trig.accepted, "TRIG_ACCEPT");
  check_counter(C_STALE_TAG, env.trig.stale, "STALE_TAG");
endtask

// Offers on the strategy ports for one cycle after reset.
function automatic void t_hold_offer(int c);
  otoe_trig t = env.trig.trigger(env.cycle + c, 0, 0);
  env.trig.late(null, env.cycle + c, 0, 64'h1, 0);
  env.trig.decide(null, env.cycle + c, 1, 0);
  t.expect_reason = -1;
endfunction

// Data segments from the peer that repeat the last ACK number are not
// duplicate ACKs (RFC 5681), so they must not start a fast retransmit.
task automatic t_dupack_data();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  bytes_t        d;
  bring_up(1);
  ps = env.peer.by_index(0);
  env.peer.ack_hold = 1;
  host_send(0, random_bytes(rng, 200));
  `OTOE_WAIT(all_complete() && ps.rcv_nxt == env.trig.ms[0].wire_nxt, 5000, "message at the peer")
  d = random_bytes(rng, 400);
  env.peer.send_data(0, d);
  env.add_rx_msg(0, 400);
  ps.hold = 1;
  for (int k = 0; k < 4; k++) begin
    otoe_seg g = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
    g.ack = env.trig.ms[0].iss + 1;
    for (int j = 0; j < 100; j++) g.payload.push_back(d[100*k+j]);
    ps.snd_nxt += 100;
    env.mac_rx.send(g.build());
  end
  ps.hold = 0;
  wait_cycles(300);
  env.peer.ack_hold = 0;
  env.peer.send_ack(ps, env.cycle);
  wait_quiet();
  final_checks();
endtask

// Frames built by the testbench itself, for the pcap check: two sessions'
// handshakes and data, one frame written with a bad FCS
task automatic t_selftest_pcap();
  otoe_rng rng = new(64'(seed));
  otoe_seg g;
  for (int s = 0; s < 2; s++) begin
    bit [31:0] a = 32'h100 * (s + 1);
    bit [31:0] b = 32'hFFFF_FF00 + 32'(s);
    for (int k = 0; k < 6; k++) begin
      g          = new();
      g.dst_mac  = peer_mac(s);
      g.src_mac  = PORT_MAC;
      g.src_ip   = PORT_IP;
      g.dst_ip   = PEER_IP;
      g.ip_frag  = 16'h4000;
      g.src_port = local_port(s);
      g.dst_port = remote_port(s);
      g.window   = 1000;
      g.seq      = a;
      g.ack      = b;
      g.flags    = (k == 0) ? TCP_SYN : TCP_ACK;
      if (k == 0) g.ack = 0;
      if (k == 1) begin
        g.src_mac  = peer_mac(s);
        g.dst_mac  = PORT_MAC;
        g.src_ip   = PEER_IP;
        g.dst_ip   = PORT_IP;
        g.src_port = remote_port(s);
        g.dst_port = local_port(s);
        g.seq      = b;
        g.ack      = a + 1;
        g.flags    = TCP_SYN | TCP_ACK;
        b += 1;
        a += 1;
      end
      g.set_ts(32'(k), 32'(k));
      if (k >= 3) g.payload = random_bytes(rng, 1 + rng.range(0, 300));
      env.pcap.write(g.build(), s == 1 && k == 4, env.cycle + 10 * k,
                     (s == 1 && k == 5) ? "reuse" : "");
      if (k >= 3 && !(s == 1 && k == 4)) a += 32'(g.payload.size());
    end
  end
endtask

// Reset values and read-back of the read-write registers, from the register
// table of the Interface specification, then a handshake for the pcap check
typedef struct {
  bit [15:0] addr;
  bit [31:0] reset;
  bit [31:0] mask;
  bit [31:0] value;
  bit        invert;
} otoe_reg_case;

task automatic t_regs_rw();
  otoe_reg_case cases[$];
  bit [31:0] v;
  bit [31:0] want;
  reset_engine();
  cases = '{
      '{16'h0010, 32'd0, 32'hFFFF_FFFF, 32'hA5A5_5A5A, 1},
      '{16'h0014, 32'd0, 32'h0000_FFFF, 32'hA5A5_5A5A, 1},
      '{16'h0018, 32'd0, 32'hFFFF_FFFF, 32'h0A0B_0C0D, 1},
      '{16'h001C, 32'd0, 32'h0001_7FFF, 32'h0001_2345, 1},
      '{16'h0020, 32'd65535, 32'hFFFF_FFFF, 32'h0001_0000, 1},
      '{16'h0024, 32'd0, 32'h0000_000F, 32'd9, 0},
      '{16'h0030, 32'd200, 32'h00FF_FFFF, 32'h0012_3456, 1},
      '{16'h0034, 32'd60000, 32'h00FF_FFFF, 32'h0065_4321, 1},
      '{16'h0038, 32'd1000, 32'h00FF_FFFF, 32'h0000_1234, 1},
      '{16'h003C, 32'd40, 32'h0000_FFFF, 32'h0000_BEEF, 1},
      '{16'h0040, 32'd0, 32'hFFFF_FFFF, 32'h1234_5678, 1},
      '{16'h0044, 32'd60000, 32'hFFFF_FFFF, 32'h8765_4321, 1},
      '{16'h0054, 32'd0, 32'h0000_000F, 32'h0000_0005, 1},
      '{16'h0058, 32'd1, 32'h0000_FFFF, 32'h0000_1357, 1},
      '{16'h005C, 32'd0, 32'hFFFF_FFFF, 32'h2468_ACE0, 1},
      '{16'h0060, 32'd0, 32'hFFFF_FFFF, 32'h1234_5678, 1},
      '{16'h0064, 32'd0, 32'hFFFF_FFFF, 32'h9ABC_DEF0, 1},
      '{16'h0068, 32'd0, 32'h0000_000F, 32'd5, 0},
      '{16'h0080, 32'd0, 32'hFFFF_FFFF, 32'h0F0F_0F08, 1},
      '{16'h0084, 32'd0, 32'hFFFF_FFFF, 32'hF0F0_F0F0, 1},
      '{16'h0088, 32'd0, 32'h0000_001F, 32'd12, 0},
      '{16'h0090, 32'd0, 32'hFFFF_FFFF, 32'h0000_0100, 1},
      '{16'h0100, 32'd0, 32'(SESSIONS - 1), 32'h0000_0015, 1},
      '{16'h0108, 32'd0, 32'h0000_FFFF, 32'h0000_C350, 1},
      '{16'h010C, 32'd0, 32'h0000_FFFF, 32'h0000_1F90, 1},
      '{16'h0110, 32'd0, 32'hFFFF_FFFF, 32'hC0A8_0101, 1},
      '{16'h0114, 32'd0, 32'hFFFF_FFFF, 32'h3344_5566, 1},
      '{16'h0118, 32'd0, 32'h0000_FFFF, 32'h0000_1122, 1},
      '{16'h011C, 32'd1460, 32'h0000_FFFF, 32'h0000_05B4, 1},
      '{16'h0120, 32'h70, 32'h0000_0070, 32'h0000_0050, 1},
      '{16'h0124, 32'd0, 32'h0000_01FF, 32'h0000_0103, 1},
      '{16'h0128, 32'd0, 32'h00FF_FFFF, 32'h0004_0100, 1},
      '{16'h012C, 32'd2048, 32'h0000_0FFF, 32'h0000_0123, 1},
      '{16'h0200, 32'd0, 32'(TEMPLATES - 1), 32'h0000_0042, 1},
      '{16'h0208, 32'd0, 32'h0000_0003, 32'h0000_0002, 1},
      '{16'h0220, 32'd0, 32'hFFFF_FFFF, 32'h0102_0304, 1},
      '{16'h023C, 32'd0, 32'hFFFF_FFFF, 32'hF1F2_F3F4, 1},
      '{16'h0240, 32'd0, 32'h0000_00FF, 32'h0000_0040, 1},
      '{16'h0244, 32'd0, 32'h0000_0FFF, 32'h0000_0415, 1},
      '{16'h0250, 32'd0, 32'h0000_0FFF, 32'h0000_0833, 1},
      '{16'h0254, 32'd0, 32'h0000_00FF, 32'h0000_0061, 1},
      '{16'h0258, 32'd0, 32'hFFFF_0FFF, 32'hFFFE_0A05, 1}
  };
  foreach (cases[i]) begin
    reg_rd(cases[i].addr, v);
    if (v != cases[i].reset)
      fail_now($sformatf("register %h resets to %h, expected %h", cases[i].addr, v, cases[i].reset));
    reg_wr(cases[i].addr, cases[i].value);
    reg_rd(cases[i].addr, v);
    want = cases[i].value & cases[i].mask;
    if (v != want)
      fail_now($sformatf("register %h reads %h after writing %h, expected %h", cases[i].addr, v,
                         cases[i].value, want));
    if (cases[i].invert) begin
      reg_wr(cases[i].addr, ~cases[i].value);
      reg_rd(cases[i].addr, v);
      want = ~cases[i].value & cases[i].mask;
      if (v != want)
        fail_now($sformatf("register %h reads %h after writing %h, expected %h", cases[i].addr,
                           v, ~cases[i].value, want));
    end
  end

  // Read-only registers ignore writes, and an unmapped address reads zero
  reg_wr(16'h0000, 32'h1234_5678);
  reg_rd(16'h0000, v);
  if (v != 32'h4F54_4F45) fail_now($sformatf("ID reads %h after a write", v));
  reg_wr(16'h0004, 32'h1234_5678);
  reg_rd(16'h0004, v);
  if (v != 32'h0001_0000) fail_now($sformatf("VERSION reads %h after a write", v));
  reg_wr(16'h0400, 32'hFFFF_FFFF);
  reg_rd(16'h0400, v);
  if (v != 32'd0) fail_now($sformatf("unmapped address reads %h", v));

  bring_up(1);
  final_checks();
endtask

`include "otoe_tests_rtx.svh"
`include "otoe_tests_loss.svh"
`include "otoe_tests_scale.svh"
`include "otoe_tests_life.svh"
`include "otoe_tests_rxstall.svh"
`include "otoe_tests_release.svh"
`include "otoe_tests_close.svh"
`include "otoe_tests_dr21.svh"
`include "otoe_tests_tpl.svh"
`include "otoe_tests_ports.svh"
`include "otoe_tests_timing.svh"
`include "otoe_tests_hold.svh"
`include "otoe_tests_dupack.svh"

// Each test runs in a process of its own, so that the generated C++ has one
// function per test rather than one function holding every test.
`define OTOE_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_known = 1; \
      CALL; \
      finish_test(); \
    end \
  end

`OTOE_TEST("rtx_latency", t_rtx_latency())
`OTOE_TEST("rtx_hold", t_rtx_hold())
`OTOE_TEST("rtx_stale", t_rtx_stale())
`OTOE_TEST("dr15_sack", t_dr15_sack())
`OTOE_TEST("dr20_top", t_dr20_top())
`OTOE_TEST("sack_rtx_race", t_sack_rtx_race())
`OTOE_TEST("newreno_two", t_newreno_two())
`OTOE_TEST("rto_backoff", t_rto_backoff())
`OTOE_TEST("wrap_ws14", t_wrap_ws14())
`OTOE_TEST("dr14_persist", t_dr14_persist())
`OTOE_TEST("loss_1pct", t_loss_1pct())
`OTOE_TEST("newreno_stream", t_newreno_stream())
`OTOE_TEST("selftest_pcap", t_selftest_pcap())
`OTOE_TEST("dupack_data", t_dupack_data())
`OTOE_TEST("e2e_basic", t_e2e_basic())
`OTOE_TEST("trig_latency", t_trig_latency())
`OTOE_TEST("reset_traffic", t_reset_traffic())
`OTOE_TEST("abort_spec", t_abort_spec())
`OTOE_TEST("dr1_seq", t_dr1_seq())
`OTOE_TEST("rx_stream", t_rx_stream())
`OTOE_TEST("refusals", t_refusals())
`OTOE_TEST("host_many", t_host_many())
`OTOE_TEST("rto_basic", t_rto_basic())
`OTOE_TEST("regs_rw", t_regs_rw())
`OTOE_TEST("trig_10k", t_trig_10k())
`OTOE_TEST("abort_streams", t_abort_streams())
`OTOE_TEST("fill_98", t_fill("fill_98", 64, 1448, 40, 1))
`OTOE_TEST("fill_98_1460", t_fill("fill_98_1460", 1460, 1460, 24, 0))
`OTOE_TEST("fill_98_64", t_fill("fill_98_64", 64, 64, 250, 1))
`OTOE_TEST("rx_linerate", t_rx_linerate())
`OTOE_TEST("irq_host", t_irq_host())
`OTOE_TEST("rx_edge", t_rx_edge())
`OTOE_TEST("life_active_close", t_life_active_close())
`OTOE_TEST("life_passive_close", t_life_passive_close())
`OTOE_TEST("life_simul_close", t_life_simul_close())
`OTOE_TEST("life_spec_ack_rst", t_life_spec_ack_rst())
`OTOE_TEST("life_rst_states", t_life_rst_states())
`OTOE_TEST("life_dead_peer", t_life_dead_peer())
`OTOE_TEST("life_idle_ack", t_life_idle_ack())
`OTOE_TEST("life_paws_wrap", t_life_paws_wrap())
`OTOE_TEST("life_send_slverr", t_life_send_slverr())
`OTOE_TEST("life_dup_tuple", t_life_dup_tuple())
`OTOE_TEST("selftest_life_peer", t_selftest_life_peer())
`OTOE_TEST("rx_stall", t_rx_stall(0))
`OTOE_TEST("rx_stall_irq", t_rx_stall(1))
`OTOE_TEST("outcome_hold", t_outcome_hold())
`OTOE_TEST("dr22_holes", t_dr22_holes())
`OTOE_TEST("loss_scale", t_loss_scale())
`OTOE_TEST("rel_abort", t_rel_abort())
`OTOE_TEST("rel_rst", t_rel_rst())
`OTOE_TEST("rel_rto_limit", t_rel_rto_limit())
`OTOE_TEST("rel_rounds", t_rel_rounds())
`OTOE_TEST("dr23_top", t_dr23_top())
`OTOE_TEST("rel_cut", t_rel_cut())
`OTOE_TEST("life_fin_limit", t_life_fin_limit())
`OTOE_TEST("life_fw2", t_life_fw2())
`OTOE_TEST("life_keep_latency", t_life_keep_latency())
`OTOE_TEST("life_rst_commit", t_life_rst_commit())
`OTOE_TEST("life_open_after_fail", t_life_open_after_fail())
`OTOE_TEST("life_commit_una", t_life_commit_una())
`OTOE_TEST("dr21_top", t_dr21_top())
`OTOE_TEST("tpl_rewrite", t_tpl_rewrite())
`OTOE_TEST("fp_commit_abort", t_fp_commit_abort())
`OTOE_TEST("abort_behind_send", t_abort_behind_send())
`OTOE_TEST("rx_fin_flood", t_rx_fin_flood())
`OTOE_TEST("fin_reopen_stall", t_fin_reopen_stall())
`OTOE_TEST("fin_reopen_stall_rand", t_fin_reopen_stall_rand())
`OTOE_TEST("event_order", t_event_order())
`OTOE_TEST("wscale_change", t_wscale_change())
`OTOE_TEST("init_window", t_init_window())
`OTOE_TEST("rst_closed_last", t_rst_closed_last())
`OTOE_TEST("closed_rst_rewrite", t_closed_rst_rewrite())
`OTOE_TEST("ack_forward", t_ack_forward())
`OTOE_TEST("rtx_phase", t_rtx_phase())
`OTOE_TEST("rto_partial", t_rto_partial())
`OTOE_TEST("sack_own_frame", t_sack_own_frame())
`OTOE_TEST("ack_behind_data", t_ack_behind_data())
`OTOE_TEST("sack_hole_range", t_sack_hole_range())
`OTOE_TEST("fill_phase_8s", t_fill_phase())
`OTOE_TEST("hold_flood", t_hold_flood())
`OTOE_TEST("hold_syn_rst", t_hold_syn_rst())
`OTOE_TEST("fill_98_8s", t_fill("fill_98_8s", 64, 1448, 40, 1, 8, FILL_SLOTS))
`OTOE_TEST("fill_98_1460_8s", t_fill("fill_98_1460_8s", 1460, 1460, 24, 0, 8, FILL_SLOTS))
`OTOE_TEST("fill_98_64_8s", t_fill("fill_98_64_8s", 64, 64, 250, 1, 8, FILL_SLOTS))
`OTOE_TEST("fill_keep_smss", t_fill_keep("fill_keep_smss", 0))
`OTOE_TEST("fill_keep_mixed", t_fill_keep("fill_keep_mixed", 64))
`OTOE_TEST("fill_keep_runs", t_fill_keep("fill_keep_runs", 0, 1))
`OTOE_TEST("dupack_order", t_dupack_order())
`OTOE_TEST("ooo_dupacks", t_ooo_dupacks())

`undef OTOE_TEST
