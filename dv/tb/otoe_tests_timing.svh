// Retransmission timing against the session's own and other builder frames and other sessions' peer data, recovery after an RTO, SACK ranges, fill at 8 sessions

// Sessions with their own options: bit s of sack_mask gives session s SACK
// and bit s of ts_mask timestamps.
task automatic timing_up(int sessions, int sack_mask, int ts_mask, int rq_log = 16);
  reset_engine();
  init_port(7);
  init_rings(8, rq_log);
  for (int s = 0; s < sessions; s++) begin
    otoe_peer_sess ps;
    config_session(s, 1460, 0, 0, 0, 0, 2048, 7, ts_mask[s] ? 'h70 : 'h60);
    ps = env.peer.by_index(s);
    ps.sack_offer = sack_mask[s];
    ps.rcv_wnd    = 65535 << 4;
  end
  for (int s = 0; s < sessions; s++) begin
    otoe_sq_entry e = env.host.submit(OP_OPEN, s, no_bytes, scale_iss(s));
    e.exp_status = 0;
  end
  `OTOE_WAIT(established_count() == sessions, 2000 * sessions, "ESTABLISHED events")
  for (int s = 0; s < sessions; s++) begin
    otoe_peer_sess ps = env.peer.by_index(s);
    if (ps.state != PEER_ESTABLISHED || ps.irs != scale_iss(s) || ps.ts_on != ts_mask[s] ||
        ps.sack_on != sack_mask[s])
      fail_now($sformatf("session %0d open: state %0d, SYN seq %0d, TS %0d, SACK %0d", s, ps.state,
                         ps.irs, ps.ts_on, ps.sack_on));
    env.trig.ms[s].established = 1;
    env.trig.ms[s].iss         = scale_iss(s);
    env.watch.get(s).sack      = ps.sack_on;
    env.watch.get(s).mss       = ps.ts_on ? SEG : 1460;
  end
endtask

task automatic timing_loss_mode();
  env.loss_mode        = 1;
  env.peer.loss_mode   = 1;
  env.peer.reassemble  = 1;
  env.peer.sack_blocks = 1;
  env.peer.ack_old     = 1;
  env.explain_check    = 1;
endtask

// A peer frame placed ahead of the others waiting for the receive port
function automatic otoe_rx_item send_next(bytes_t bytes, string kind = "");
  otoe_rx_item it = new();
  while (bytes.size() < 60) bytes.push_back(8'h00);
  it.bytes = bytes;
  it.kind  = kind;
  env.mac_rx.queue.push_front(it);
  return it;
endfunction

function automatic int frame_beats(bytes_t f);
  return ((f.size() < 60 ? 60 : f.size()) + 7) / 8;
endfunction

// Last beat of the frame on the transmit port, from its IPv4 length, with tready high
function automatic longint cur_end(otoe_tx_frame f);
  return f.present[0] + (14 + int'({f.bytes[16], f.bytes[17]}) + 7) / 8 - 1;
endfunction

// The first builder frame (no resend, no fast-path frame) whose first beat
// came in the cycles (lo, hi)
function automatic otoe_tx_rec builder_in(longint lo, longint hi);
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.f.present[0] > lo && o.f.present[0] < hi && !o.resend &&
        !env.trig.frame_fast.exists(o.f.index))
      return o;
  end
  return null;
endfunction

// Background host traffic: every session in feed_sessions keeps two SENDs
// that the engine has not fetched yet.
int           feed_sessions[$];
otoe_sq_entry feed_open    [int][$];

function automatic void feed_step(otoe_rng rng);
  foreach (feed_sessions[i]) begin
    int b = feed_sessions[i];
    while (feed_open[b].size() != 0 && feed_open[b][0].completions != 0)
      void'(feed_open[b].pop_front());
    while (feed_open[b].size() < 2) begin
      otoe_sq_entry e = env.host.submit(OP_SEND, b, random_bytes(rng, rng.range(60, 1448)));
      e.exp_status = 0;
      feed_open[b].push_back(e);
    end
  end
endfunction

task automatic feed_cycles(otoe_rng rng, int n);
  repeat (n) begin
    @(negedge clk);
    feed_step(rng);
  end
endtask

// Bytes of the lossy session's messages, to tell when they are all acknowledged
int phase_bytes[int];

function automatic bit phase_quiet(int s);
  otoe_peer_sess ps = env.peer.by_index(s);
  otoe_loss_sess w = env.watch.get(s);
  if (int'(ps.rcv_nxt - ps.irs - 1) != (phase_bytes.exists(s) ? phase_bytes[s] : 0)) return 0;
  if (w.started && (w.high_ack != ps.rcv_nxt || w.in_recovery)) return 0;
  return env.trig.ms[s].wire_nxt == ps.rcv_nxt && ps.ooo.size() == 0 && !ps.ack_pending;
endfunction

// Figures of rtx_phase
int phase_trials = 0;
int phase_behind = 0;  // resends with a builder frame started between the ACK and them
int phase_at[int];  // trials by first beat of that frame from the ACK
int host_lat = 0;  // cycles from a SEND's submission to its frame's first beat, idle port

// One NewReno fast retransmission on session s: four segments, the first
// lost. With stream set sessions 1 and 2 keep the port busy and the third
// duplicate ACK ends off cycles from the last beat of one of their frames.
// Otherwise the port is idle and one SEND of session 1 or 2 is submitted so
// that its frame starts about off cycles after the ACK.
task automatic phase_trial(otoe_rng rng, int s, bit stream, int off);
  otoe_peer_sess ps = env.peer.by_index(s);
  int            beats = ps.ts_on ? DUPACK_BEATS : 8;
  bit     [31:0] seq;
  longint        limit;
  longint        rl = -1;
  longint        d;
  longint        send_at = -1;
  longint        aim = -1;
  otoe_rx_item   second;
  otoe_rx_item   third = null;
  otoe_tx_rec    r;
  otoe_tx_rec    b;
  string         label = $sformatf("%s %0d-byte ACK offset %0d", stream ? "stream" : "idle",
                                   ps.ts_on ? 66 : 54, off);

  limit = env.cycle + 40000;
  while (!phase_quiet(s) && env.cycle < limit) begin
    @(negedge clk);
    if (stream) feed_step(rng);
  end
  if (!phase_quiet(s)) begin
    fail_now($sformatf("%s: session %0d not acknowledged before the trial", label, s));
    return;
  end
  if (!stream) begin
    `OTOE_WAIT(trial_idle(), 40000, {"quiet before an idle-port trial:", not_settled()})
  end

  // four segments, the first lost, and the peer owing three duplicate ACKs
  ps.hold_dupacks        = 1;
  ps.dupacks_owed        = 0;
  env.to_peer.pick_port  = remote_port(s);
  env.to_peer.pick_nth   = 0;
  env.to_peer.pick_count = 0;
  env.to_peer.pick_keep  = 0;
  env.to_peer.picked     = 0;
  env.to_peer.kept       = {};
  for (int k = 0; k < 4; k++) begin
    int len = 100 + rng.range(0, 200);
    host_send(s, random_bytes(rng, len));
    phase_bytes[s] += len;
  end
  limit = env.cycle + 40000;
  while (!(env.to_peer.picked && ps.dupacks_owed >= 3) && env.cycle < limit) begin
    @(negedge clk);
    if (stream) feed_step(rng);
  end
  if (!(env.to_peer.picked && ps.dupacks_owed >= 3)) begin
    fail_now($sformatf("%s: three segments after the lost one did not reach the peer", label));
    return;
  end
  seq = env.to_peer.picked_seq;

  // first two duplicate ACKs
  send_window_ack(ps);
  void'(send_dupack(ps));
  second = send_dupack(ps);
  limit  = env.cycle + 4000;
  while (second.end_cycle < 0 && env.cycle < limit) begin
    @(negedge clk);
    if (stream) feed_step(rng);
  end
  feed_cycles(rng, rng.range(0, 10));
  if (find_resend(s, seq, 0) != null)
    fail_now($sformatf("%s: session %0d seq %0d resent after two duplicate ACKs", label, s, seq));

  // the third against a background frame
  limit = env.cycle + 20000;
  while ((third == null || env.cycle < send_at) && env.cycle < limit) begin
    @(negedge clk);
    if (stream) begin
      otoe_tx_frame f = env.mac_tx.cur;
      feed_step(rng);
      if (rl < 0 && f != null && f.bytes.size() >= 36 && !env.trig.frame_fast.exists(f.index) &&
          session_of_cur(f) != s && cur_end(f) + off - beats > env.cycle + 1) begin
        aim = cur_end(f) + off;
        rl  = aim - beats;
      end
    end else if (rl < 0) begin
      aim     = env.cycle + 300 + host_lat;
      rl      = aim - beats;
      send_at = aim + off - host_lat;
    end
    if (env.cycle == send_at) begin
      int bs  = 1 + rng.range(0, 1);
      int len = 60 + rng.range(0, 1388);
      host_send(bs, random_bytes(rng, len));
    end
    if (rl >= 0 && env.cycle == rl - 1) begin
      third = send_next(env.peer.owed_dupack(ps, env.cycle), "dupack");
      flush_dupacks(ps);
    end
  end
  if (third == null) begin
    fail_now($sformatf("%s: no background frame to aim the third duplicate ACK at", label));
    flush_dupacks(ps);
    return;
  end
  limit = env.cycle + 3000;
  while (third.end_cycle < 0 && env.cycle < limit) begin
    @(negedge clk);
    if (stream) feed_step(rng);
  end
  d = third.end_cycle;

  // the resend against the rule
  limit = env.cycle + 8000;
  while (find_resend(s, seq, 0) == null && env.cycle < limit) begin
    @(negedge clk);
    if (stream) feed_step(rng);
  end
  r = find_resend(s, seq, 0);
  if (d < 0 || r == null) begin
    fail_now($sformatf("%s: third duplicate ACK at %0d, no resend of session %0d seq %0d", label, d,
                       s, seq));
    return;
  end
  b = builder_in(d, r.f.present[0]);
  if (b != null) begin
    int k = int'(b.f.present[0] - d);
    phase_behind++;
    if (!phase_at.exists(k)) phase_at[k] = 0;
    phase_at[k]++;
  end
  otoe_log::info($sformatf("%s: ACK ended at %0d (aimed %0d), resend %0d cycles later%s", label, d,
                           aim, r.f.present[0] - d,
                           b != null ? $sformatf(", behind a builder frame started at +%0d",
                                                 b.f.present[0] - d) : ""));
  void'(dr25_rule(label, d, r));
  phase_trials++;
  env.watch.points = {};
endtask

// Mean latency from a SEND's submission to its frame's first beat on an idle port
task automatic measure_host_lat(otoe_rng rng, int s);
  longint total = 0;
  for (int k = 0; k < 6; k++) begin
    longint     at;
    otoe_tx_rec got = null;
    `OTOE_WAIT(trial_idle(), 40000, {"quiet before the SEND latency:", not_settled()})
    wait_cycles(rng.range(0, 40));
    at = env.cycle;
    host_send(s, random_bytes(rng, 200));
    `OTOE_WAIT(env.tx_hist.size() != 0 && env.tx_hist[$].session == s && env.tx_hist[$].len == 200 &&
               env.tx_hist[$].f.present[0] > at, 4000, "frame of the SEND")
    if (env.tx_hist.size() != 0) total += env.tx_hist[$].f.present[0] - at;
  end
  host_lat = int'(total / 6);
endtask

// Fast retransmission with builder frames of other sessions queued or just
// starting around the third duplicate ACK's last beat. Sessions 0 (with
// timestamps) and 3 (without) are NewReno and take turns losing a segment.
task automatic t_rtx_phase();
  otoe_rng rng = new(64'(seed));
  int      lossy[2] = '{0, 3};
  int      planned = 0;
  timing_up(4, 0, 'b0111);
  timing_loss_mode();
  reg_wr(R_RTO_MIN, 400);
  env.mac_tx.ready_pct = 100;
  phase_bytes[0] = 0;
  phase_bytes[3] = 0;
  measure_host_lat(rng, 1);
  $display("rtx_phase: a SEND's frame starts %0d cycles after its submission on an idle port",
           host_lat);

  // sessions 1 and 2 streaming
  feed_sessions = {1, 2};
  for (int off = -12; off <= 4; off++)
    foreach (lossy[i]) begin
      phase_trial(rng, lossy[i], 1, off);
      planned++;
    end
  feed_sessions = {};

  // idle port, one SEND timed around the ACK
  for (int off = -8; off <= 12; off++)
    foreach (lossy[i]) begin
      phase_trial(rng, lossy[i], 0, off);
      planned++;
    end
  wait_quiet(100000);
  begin
    string spread = "";
    foreach (phase_at[k]) spread = {spread, $sformatf(" %0d:%0d", k, phase_at[k])};
    $display("rtx_phase: %0d of %0d trials measured, largest %0d cycles against a bound of %0d, %0d over the rule, %0d behind a builder frame started after the ACK (first beat from the ACK: trials)%s",
             phase_trials, planned, dr25_max, dr25_max_bound, dr25_over, phase_behind, spread);
  end
  if (phase_trials != planned) fail_now($sformatf("%0d of %0d trials measured", phase_trials, planned));
  final_checks();
endtask

// A partial ACK number from the peer, with its current timestamps and window
// The ACK goes into the log of peer frames, so that acked_before counts it
function automatic otoe_rx_item send_partial(otoe_peer_sess ps, bit [31:0] ack);
  otoe_seg g = env.peer.make(ps, TCP_ACK, env.cycle);
  otoe_rx_item item;
  g.ack = ack;
  item = env.mac_rx.send_item(g.build());
  env.rx_log.push_back(item);
  if (env.rx_log.size() > 256) void'(env.rx_log.pop_front());
  return item;
endfunction

// Highest ACK number of session s whose last beat reached the engine before cycle c
function automatic bit [31:0] acked_before(int s, bit [31:0] floor, longint c);
  bit [31:0] hi = floor;
  foreach (env.rx_log[i]) begin
    otoe_seg g = new();
    if (env.rx_log[i].end_cycle < 0 || env.rx_log[i].end_cycle >= c) continue;
    if (!g.parse(env.rx_log[i].bytes) || g.src_port != remote_port(s) || !(g.flags & TCP_ACK))
      continue;
    if (seq_lt(hi, g.ack)) hi = g.ack;
  end
  return hi;
endfunction

// NewReno recovery after an RTO: 12 to 20 segments of 200 bytes, the one at
// offset 1,800 lost and every peer frame lost until two partial ACKs (800,
// then 1,800) arrive after the RTO's first resend. The segment at 1,800 must
// follow the second within the rule, and go-back-N must skip no byte.
task automatic t_rto_partial();
  otoe_rng rng = new(64'(seed));
  int      trials = 6;
  int      lat_max = -1;
  loss_up(trials, 0);
  for (int s = 0; s < trials; s++) warm_up(s, 4);
  env.watch.points = {};

  for (int s = 0; s < trials; s++) begin
    otoe_peer_sess ps = env.peer.by_index(s);
    int            n = rng.range(12, 20);
    bit     [31:0] base = env.trig.ms[s].wire_nxt;
    bit     [31:0] hole = base + 32'd1800;
    bit     [31:0] next = base;
    longint        start = env.cycle;
    longint        a1;
    longint        d2;
    otoe_tx_rec    first;
    otoe_tx_rec    r;
    otoe_rx_item   ack;
    string         order = "";

    env.to_peer.drop_seq_port  = remote_port(s);
    env.to_peer.drop_seq       = hole;
    env.to_peer.drop_seq_times = 1;
    env.to_engine.drop_next    = 1 << 20;
    for (int k = 0; k < n; k++) host_send(s, random_bytes(rng, 200));
    `OTOE_WAIT(env.trig.ms[s].wire_nxt == base + 32'(200 * n), 20000,
               $sformatf("session %0d: %0d segments sent", s, n))
    `OTOE_WAIT(find_resend(s, base, start) != null, 40000,
               $sformatf("session %0d: RTO resend of the flight", s))
    first = find_resend(s, base, start);
    if (first == null) break;
    if (!first.rto) fail_now($sformatf("session %0d: first resend not after an RTO", s));

    // two partial ACKs
    a1 = first.f.present[0] + rng.range(20, 200);
    while (env.cycle < a1) @(negedge clk);
    ack = send_partial(ps, base + 32'd800);
    `OTOE_WAIT(ack.end_cycle >= 0, 2000, "partial ACK of offset 800")
    a1 = ack.end_cycle;
    wait_cycles(rng.range(10, 150));
    ack = send_partial(ps, hole);
    `OTOE_WAIT(ack.end_cycle >= 0, 2000, "partial ACK of offset 1,800")
    d2 = ack.end_cycle;
    env.to_engine.drop_next = 0;

    // the segment at 1,800
    `OTOE_WAIT(find_resend(s, hole, d2) != null, 20000,
               $sformatf("session %0d: resend of offset 1,800 after the partial ACK of it", s))
    r = find_resend(s, hole, d2);
    if (r != null) begin
      int lat = dr25_rule($sformatf("session %0d partial ACK of offset 1,800", s), d2, r);
      if (lat > lat_max) lat_max = lat;
    end
    wait_quiet(60000);
    env.watch.points = {};

    // go-back-N in order from the RTO on
    foreach (env.resends[i]) begin
      otoe_tx_rec o = env.resends[i];
      bit [31:0]  acked;
      if (o.session != s || o.f.present[0] < first.f.present[0]) continue;
      order = {order, $sformatf(" %0d", int'(o.seq - base))};
      acked = acked_before(s, base, o.f.present[0]);
      if (seq_lt(next, acked)) next = acked;
      if (seq_lt(next, o.seq)) begin
        fail_now($sformatf("session %0d: resent offset %0d at %0d with offsets %0d to %0d neither resent since the RTO nor acknowledged",
                           s, int'(o.seq - base), o.f.present[0], int'(next - base), int'(o.seq - base)));
        next = o.seq;
      end
      if (seq_lt(next, o.seq + 32'(o.len))) next = o.seq + 32'(o.len);
    end
    $display("rto_partial: session %0d, %0d segments, RTO resend at %0d, partial ACKs ended at %0d and %0d, offset 1,800 resent at %0d, resent offsets%s",
             s, n, first.f.present[0], a1, d2, r != null ? r.f.present[0] : -1, order);
  end
  env.to_engine.drop_next    = 0;
  env.to_peer.drop_seq_times = 0;
  $display("rto_partial: largest latency after the partial ACK of offset 1,800 %0d cycles against a bound of %0d, %0d over the rule",
           lat_max, dr25_max_bound, dr25_over);
  final_checks();
endtask

// SACK recovery right after a frame of the session's own: seven 100-byte
// segments with the first, third and fifth lost, then a 70-byte SEND and the
// peer's ACK of the first with three SACK blocks, whose last beat is swept
// from 3 cycles before to 8 after the SEND frame's last beat. The 12-beat ACK
// is released when the SEND's first beat shows, which allows no earlier end.
task automatic t_sack_own_frame();
  otoe_rng rng = new(64'(seed));
  int      planned = 0;
  int      measured = 0;
  loss_up(1);
  env.mac_tx.ready_pct = 100;
  warm_up(0, 4);
  env.watch.points = {};
  for (int off = -3; off <= 8; off++) begin
    otoe_peer_sess ps = env.peer.by_index(0);
    bit     [31:0] base = env.trig.ms[0].wire_nxt;
    longint        limit;
    longint        rl = -1;
    longint        send_end = -1;
    longint        d;
    otoe_rx_item   ack = null;
    bytes_t        ack_bytes;
    otoe_tx_rec    r;
    otoe_seg       g = new();
    planned++;
    `OTOE_WAIT(trial_idle(), 40000, {"quiet before a trial:", not_settled()})

    // holes at segments 1, 3 and 5
    env.peer.ack_hold     = 1;
    env.to_peer.drop_list = {env.to_peer.data_frames, env.to_peer.data_frames + 2,
                             env.to_peer.data_frames + 4};
    for (int k = 0; k < 7; k++) host_send(0, random_bytes(rng, 100));
    `OTOE_WAIT(env.trig.ms[0].wire_nxt == base + 32'd700 && env.to_peer.items.size() == 0 &&
               ps.ooo.size() == 4, 20000, "segments 2, 4, 6 and 7 at the peer")
    wait_cycles(rng.range(0, 30));

    // the SEND, and the ACK aimed at its frame's end
    host_send(0, random_bytes(rng, 70));
    limit = env.cycle + 8000;
    while (ack == null && env.cycle < limit) begin
      @(negedge clk);
      if (send_end < 0 && env.mac_tx.cur != null) begin
        // The ACK is built before the SEND's frame reaches the peer, so that it SACKs only segments 2 to 7.
        send_end  = env.mac_tx.cur.present[0] + (66 + 70 + 7) / 8 - 1;
        ack_bytes = env.peer.make(ps, TCP_ACK, env.cycle).build();
        rl        = send_end + off - frame_beats(ack_bytes);
      end
      if (rl >= 0 && env.cycle >= rl - 1) ack = send_next(ack_bytes, "dupack");
    end
    if (ack == null) begin
      fail_now($sformatf("offset %0d: the SEND's frame did not start", off));
      env.peer.ack_hold = 0;
      break;
    end
    `OTOE_WAIT(ack.end_cycle >= 0, 2000, "the SACK on the receive port")
    d = ack.end_cycle;
    void'(g.parse(ack.bytes));
    if (g.ack != base || g.sack_blocks != 3)
      fail_now($sformatf("offset %0d: the peer's ACK is %0d with %0d SACK blocks, expected %0d with 3",
                         off, g.ack, g.sack_blocks, base));
    `OTOE_WAIT(find_resend(0, base, d) != null, 8000, $sformatf("offset %0d: resend of segment 1", off))
    r = find_resend(0, base, d);
    if (r != null) begin
      otoe_tx_rec own = null;
      foreach (env.tx_hist[i])
        if (env.tx_hist[i].session == 0 && env.tx_hist[i].seq == base + 32'd700 && env.tx_hist[i].len == 70)
          own = env.tx_hist[i];
      $display("sack_own_frame: offset %0d, SEND's frame %0d to %0d, ACK ended at %0d, resend at %0d (%0d cycles)",
               off, own != null ? own.f.present[0] : -1, own != null ? own.f.last_xfer : -1, d,
               r.f.present[0], r.f.present[0] - d);
      void'(dr25_rule($sformatf("ACK %0d cycles from the end of the session's own frame", off), d, r));
      measured++;
    end
    env.peer.ack_hold = 0;
    wait_quiet(60000);
    env.to_peer.drop_list = {};
    env.watch.points = {};
  end
  $display("sack_own_frame: %0d of %0d trials measured, largest %0d cycles against a bound of %0d, %0d over the rule",
           measured, planned, dr25_max, dr25_max_bound, dr25_over);
  if (measured != planned) fail_now($sformatf("%0d of %0d trials measured", measured, planned));
  final_checks();
endtask

// A data segment of peer s with len bytes, queued on the receive port
function automatic otoe_rx_item peer_data_item(otoe_rng rng, int s, int len);
  otoe_peer_sess ps = env.peer.by_index(s);
  otoe_seg       g = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
  otoe_rx_item   it;
  for (int j = 0; j < len; j++) begin
    byte unsigned v = 8'(rng.next32());
    g.payload.push_back(v);
    ps.out.push_back(v);
  end
  if (ps.snd_una == ps.snd_nxt) ps.progress_cycle = env.cycle;
  ps.snd_nxt += 32'(len);
  if (seq_lt(ps.snd_max, ps.snd_nxt)) ps.snd_max = ps.snd_nxt;
  ps.ack_pending  = 0;
  ps.unacked_segs = 0;
  env.add_rx_msg(s, len);
  it = env.mac_rx.send_item(g.build());
  env.rx_log.push_back(it);
  if (env.rx_log.size() > 256) void'(env.rx_log.pop_front());
  return it;
endfunction

// Figures of ack_behind_data
int behind_max = -1;
int behind_over = 0;

// One NewReno fast retransmission on session s whose third duplicate ACK
// comes right behind data segments of the sessions in others. The data
// segments go back to back and the ACK's first beat follows the last one's
// last beat after gap idle cycles. Returns the latency, or -1.
task automatic behind_data_trial(otoe_rng rng, int trial, int s, int others[$], int gap,
                                 output int lat);
  otoe_peer_sess ps = env.peer.by_index(s);
  int            n = 4 + rng.range(0, 2);
  int            lens[$];
  bit     [31:0] seq;
  bit            entry = 0;
  longint        limit;
  longint        d;
  longint        data_start;
  int            idle;
  otoe_rx_item   second;
  otoe_rx_item   data[$];
  otoe_rx_item   third;
  otoe_tx_rec    r;
  string         what = "";
  string         label;
  lat = -1;
  foreach (others[i]) begin
    lens.push_back(rng.range(64, 400));
    if (i != 0) what = {what, " and "};
    what = {what, $sformatf("%0d bytes of session %0d", lens[i], others[i])};
  end
  label = $sformatf("trial %0d, session %0d behind %s, gap %0d", trial, s, what, gap);

  `OTOE_WAIT(trial_idle() && rx_all_delivered() && !env.watch.get(s).in_recovery, 40000,
             {"quiet before a trial:", not_settled()})
  env.watch.points = {};

  // n segments, the first lost, and the peer owing the duplicate ACKs
  ps.hold_dupacks        = 1;
  ps.dupacks_owed        = 0;
  env.to_peer.pick_port  = remote_port(s);
  env.to_peer.pick_nth   = 0;
  env.to_peer.pick_count = 0;
  env.to_peer.pick_keep  = 0;
  env.to_peer.picked     = 0;
  env.to_peer.kept       = {};
  for (int k = 0; k < n; k++) host_send(s, random_bytes(rng, 100 + rng.range(0, 200)));
  `OTOE_WAIT(env.to_peer.picked && ps.dupacks_owed >= n - 1 && env.to_peer.items.size() == 0,
             20000, $sformatf("%s: %0d segments after the lost one at the peer", label, n - 1))
  if (!(env.to_peer.picked && ps.dupacks_owed >= n - 1)) begin
    env.to_peer.pick_port = -1;
    flush_dupacks(ps);
    return;
  end
  seq = env.to_peer.picked_seq;

  // first two duplicate ACKs
  send_window_ack(ps);
  void'(send_dupack(ps));
  second = send_dupack(ps);
  `OTOE_WAIT(second.end_cycle >= 0, 4000, $sformatf("%s: first two duplicate ACKs", label))
  wait_cycles(30 + rng.range(0, 30));
  if (find_resend(s, seq, 0) != null)
    fail_now($sformatf("%s: seq %0d resent after two duplicate ACKs", label, seq));
  if (!env.mac_rx.idle() || env.mac_tx.busy())
    fail_now($sformatf("%s: ports not idle before the data", label));

  // the data and the third duplicate ACK, on an idle transmit port
  env.mac_rx.gap_fixed = 0;
  foreach (others[i]) data.push_back(peer_data_item(rng, others[i], lens[i]));
  third = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
  ps.hold_dupacks = 0;
  ps.dupacks_owed = 0;
  limit = env.cycle + 3000;
  while (third.end_cycle < 0 && env.cycle < limit) begin
    @(negedge clk);
    if (env.mac_rx.cur == data[$]) env.mac_rx.gap_fixed = gap;
  end
  env.mac_rx.gap_fixed = -1;
  if (third.end_cycle < 0) begin
    fail_now($sformatf("%s: third duplicate ACK not on the receive port", label));
    return;
  end
  d          = third.end_cycle;
  data_start = data[0].end_cycle - frame_beats(data[0].bytes) + 1;
  idle       = int'(d - frame_beats(third.bytes) - data[$].end_cycle);
  if (idle != gap)
    fail_now($sformatf("%s: the ACK started %0d idle cycles after the data", label, idle));
  for (int i = 1; i < data.size(); i++)
    if (data[i].end_cycle - frame_beats(data[i].bytes) != data[i-1].end_cycle)
      fail_now($sformatf("%s: data segments %0d and %0d not back to back", label, i - 1, i));

  // The sender model must see the ACK enter recovery, so that the rule applies.
  foreach (env.watch.points[i]) begin
    otoe_loss_point p = env.watch.points[i];
    if (p.session == s && p.seq == seq && p.cycle == d && p.why == "recovery entry") entry = 1;
  end
  if (!entry) fail_now($sformatf("%s: the sender model found no recovery entry at the ACK", label));

  `OTOE_WAIT(find_resend(s, seq, 0) != null, 8000, $sformatf("%s: resend of seq %0d", label, seq))
  r = find_resend(s, seq, 0);
  env.watch.points = {};
  if (r == null) return;
  if (r.f.present[0] <= d) begin
    fail_now($sformatf("%s: seq %0d resent at %0d, before the ACK ended at %0d", label, seq,
                       r.f.present[0], d));
    return;
  end
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o != r && o.f.last_xfer >= data_start && o.f.present[0] < r.f.present[0])
      fail_now($sformatf("%s: a frame of session %0d started %0d cycles after the ACK, the transmit port was not idle",
                         label, o.session, o.f.present[0] - d));
  end
  lat = int'(r.f.present[0] - d);
  $display("ack_behind_data: %s, ACK ended at %0d, resend %0d cycles after it", label, d, lat);
  if (lat > behind_max) behind_max = lat;
  if (lat > 16) behind_over++;
  void'(dr25_rule(label, d, r));
endtask

// Fast retransmission behind peer data of other sessions: eight sessions,
// NewReno, timestamps on the even ones, tready high. The third duplicate ACK
// follows one data segment of another session in the first eight trials and
// two back-to-back segments of two other sessions in the last eight.
task automatic t_ack_behind_data();
  otoe_rng rng = new(64'(seed));
  int      planned = 0;
  int      measured = 0;
  timing_up(8, 0, 'b0101_0101);
  timing_loss_mode();
  reg_wr(R_RTO_MIN, 400);
  env.mac_tx.ready_pct = 100;

  // The sender model counts duplicate ACKs only once it has seen the
  // session's own data and the peer's window, so every session sends first.
  for (int s = 0; s < 8; s++) warm_up(s, 1);

  for (int k = 0; k < 16; k++) begin
    int s = rng.range(0, 7);
    int others[$];
    int lat;
    while (others.size() < (k < 8 ? 1 : 2)) begin
      int  b = rng.range(0, 7);
      bit  taken = b == s;
      foreach (others[i]) if (others[i] == b) taken = 1;
      if (!taken) others.push_back(b);
    end
    behind_data_trial(rng, k, s, others, k % 5, lat);
    planned++;
    if (lat >= 0) measured++;
  end
  wait_quiet(100000);
  $display("ack_behind_data: %0d of %0d trials measured, largest %0d cycles after the ACK, %0d over 16",
           measured, planned, behind_max, behind_over);
  if (measured != planned) fail_now($sformatf("%0d of %0d trials measured", measured, planned));
  final_checks();
endtask

// Thirty 1,000-byte segments with the first lost ones dropped and the peer
// silent, then one ACK of the first that SACKs the rest. Every lost segment
// must be resent once, and with fits set all of them on that ACK alone.
task automatic sack_range_case(otoe_rng rng, int s, int lost, bit fits);
  otoe_peer_sess ps = env.peer.by_index(s);
  bit     [31:0] base = env.trig.ms[s].wire_nxt;
  longint        start = env.cycle;
  longint        d;
  otoe_rx_item   ack;
  otoe_seg       g = new();
  int            count[int];
  int            on_ack = 0;
  string         list = "";
  string         what = fits ? "hole that fits" : "hole that is cut";

  env.peer.ack_hold     = 1;
  env.to_peer.drop_list = {};
  for (int k = 0; k < lost; k++) env.to_peer.drop_list.push_back(env.to_peer.data_frames + k);
  for (int k = 0; k < 30; k++) host_send(s, random_bytes(rng, 1000));
  `OTOE_WAIT(env.trig.ms[s].wire_nxt == base + 32'd30000 && env.to_peer.items.size() == 0, 40000,
             $sformatf("session %0d: 30 segments sent", s))
  if (ps.rcv_nxt != base) fail_now($sformatf("%s: peer at %0d, segment 1 at %0d", what, ps.rcv_nxt, base));
  wait_cycles(50);
  if (resend_list(s, start, base, 1000) != "")
    fail_now($sformatf("%s: resent before the ACK:%s", what, resend_list(s, start, base, 1000)));

  // the one ACK, then nothing from the peer for 5,000 cycles
  ack = env.mac_rx.send_item(env.peer.make(ps, TCP_ACK, env.cycle).build(), 0, "dupack");
  `OTOE_WAIT(ack.end_cycle >= 0, 2000, "the SACK on the receive port")
  d = ack.end_cycle;
  void'(g.parse(ack.bytes));
  if (g.sack_blocks != 1 || g.sack_left[0] != base + 32'(1000 * lost) ||
      g.sack_right[0] != base + 32'd30000)
    fail_now($sformatf("%s: the peer's ACK has %0d SACK blocks, expected one from offset %0d to 30,000",
                       what, g.sack_blocks, 1000 * lost));
  wait_cycles(5000);
  foreach (env.resends[i]) begin
    otoe_tx_rec o = env.resends[i];
    if (o.session != s || o.f.present[0] <= d) continue;
    on_ack++;
    void'(dr25_rule($sformatf("%s, offset %0d", what, int'(o.seq - base)), d, o));
  end
  $display("sack_hole_range: %s, %0d segments resent on the one ACK:%s", what, on_ack,
           resend_list(s, d, base, 1000));
  if (fits && on_ack != lost)
    fail_now($sformatf("%s: %0d segments resent on the one ACK, the hole holds %0d", what, on_ack, lost));

  // the rest with the peer's ACKs
  env.peer.ack_hold = 0;
  wait_quiet(100000);
  env.to_peer.drop_list = {};
  env.watch.points = {};
  foreach (env.resends[i]) begin
    otoe_tx_rec o = env.resends[i];
    int         k = int'(o.seq - base) / 1000;
    if (o.session != s || o.f.present[0] <= start) continue;
    if (!count.exists(k)) count[k] = 0;
    count[k]++;
  end
  for (int k = 0; k < 30; k++) begin
    int c = count.exists(k) ? count[k] : 0;
    if (c != 0) list = {list, $sformatf(" %0d%s", 1000 * k, c > 1 ? $sformatf("x%0d", c) : "")};
    if (k < lost && c != 1)
      fail_now($sformatf("%s: offset %0d resent %0d times, expected once", what, 1000 * k, c));
    if (k >= lost && c != 0)
      fail_now($sformatf("%s: SACKed offset %0d resent %0d times", what, 1000 * k, c));
  end
  $display("sack_hole_range: %s, resent offsets%s", what, list);
endtask

// SACK ranges on a large hole: the second half SACKed (15 segments fit in
// cwnd - pipe on entry), then only the last three SACKed (27 do not fit)
task automatic t_sack_hole_range();
  otoe_rng rng = new(64'(seed));
  loss_up(2);
  reg_wr(R_RTO_MIN, 400);
  warm_up(0, 30);
  warm_up(1, 30);
  env.watch.points = {};
  sack_range_case(rng, 0, 15, 1);
  sack_range_case(rng, 1, 27, 0);
  if (env.rto_seen.num() != 0) fail_now($sformatf("%0d RTO resends", rto_total()));
  $display("sack_hole_range: largest latency on the one ACK %0d cycles against a bound of %0d, %0d over the rule",
           dr25_max, dr25_max_bound, dr25_over);
  final_checks();
endtask

// Use case 3 at 8 sessions: frames of 130 bytes (timestamps, even sessions)
// and 118 bytes (odd sessions), every session with at least four 64-byte
// SENDs ahead of the wire, tready high. One message of 65 to 300 bytes moves
// the phase before each of 30 measurements of 2,000 cycles.
localparam int FILL_SLOTS = 2000;

task automatic t_fill_phase();
  otoe_rng rng = new(64'(seed));
  int      sessions = 8;
  int      queued[int];
  int      below = 0;
  int      worst_beats = FILL_SLOTS + 1;
  int      worst_ready = 0;
  int      worst_at = -1;
  int      dry;
  real     worst = 101.0;
  timing_up(sessions, 'hFF, 'b0101_0101);
  env.mac_tx.ready_pct = 100;
  for (int s = 0; s < sessions; s++) queued[s] = 0;
  env.mac_tx.trace       = {};
  env.mac_tx.trace_start = env.cycle + 1;
  env.mac_tx.tracing     = 1;
  fill_keep(rng, sessions, queued, 3000, 0, dry);
  for (int m = 0; m < 30; m++) begin
    int     s = rng.range(0, sessions - 1);
    int     len = rng.range(65, 300);
    int     ready = 0;
    int     beats = 0;
    longint lo;
    real    fill;
    host_send(s, random_bytes(rng, len));
    queued[s] += len;
    fill_keep(rng, sessions, queued, 800 + rng.range(0, 200), 0, dry);
    lo = env.cycle + 1;
    fill_keep(rng, sessions, queued, FILL_SLOTS, 1, dry);
    for (longint c = lo; c < lo + FILL_SLOTS; c++) begin
      longint i = c - env.mac_tx.trace_start;
      if (i < 0 || i >= env.mac_tx.trace.size()) continue;
      if (env.mac_tx.trace[i][0]) ready++;
      if (env.mac_tx.trace[i][1]) beats++;
    end
    fill = ready == 0 ? 0.0 : 100.0 * real'(beats) / real'(ready);
    otoe_log::info($sformatf("fill_phase_8s: measurement %0d, %0d beats in %0d slots", m, beats, ready));
    if (dry != 0)
      fail_now($sformatf("measurement %0d: %0d cycles with a session holding less than 64 bytes unsent", m, dry));
    if (fill < worst) begin
      worst       = fill;
      worst_beats = beats;
      worst_ready = ready;
      worst_at    = m;
    end
    if (fill < 98.0) below++;
  end
  env.mac_tx.tracing = 0;
  $display("fill_phase_8s: worst %0d beats in %0d slots (%0.2f %%) in measurement %0d, %0d of 30 below 98 %%",
           worst_beats, worst_ready, worst, worst_at, below);
  if (below != 0)
    fail_now($sformatf("%0d of 30 measurements below 98 %%, worst %0d beats in %0d slots (%0.2f %%)",
                       below, worst_beats, worst_ready, worst));
  wait_quiet(100000);
  final_checks();
endtask

// Runs n cycles keeping at least four 64-byte SENDs ahead of the wire on
// every session. With check set, returns the cycles in which some session
// had less than 64 bytes submitted and not yet sent.
task automatic fill_keep(otoe_rng rng, int sessions, ref int queued[int], input int n,
                         input bit check, output int dry);
  dry = 0;
  repeat (n) begin
    @(negedge clk);
    for (int s = 0; s < sessions; s++) begin
      otoe_peer_sess ps = env.peer.by_index(s);
      int unsent = queued[s] - int'(env.trig.ms[s].wire_nxt - ps.irs - 1);
      if (check && unsent < 64) dry++;
      while (unsent < 5 * 64) begin
        host_send(s, random_bytes(rng, 64));
        queued[s] += 64;
        unsent += 64;
      end
    end
  end
endtask

// Use case 3 with full rings: 16 sessions (timestamps on the even ones) each
// keep 12 SENDs submitted and not yet completed, with message lengths from
// min_len to the session's SMSS (min_len 0 sends one SMSS each). The fill is
// measured over 15,000 cycles after a ramp of 4,000.
localparam int KEEP_SENDS = 12;
localparam int KEEP_RAMP = 4000;
localparam int KEEP_SLOTS = 15000;

otoe_sq_entry keep_open[int][$];

// With runs set, a session is topped up only once all its SENDs have
// completed, so the ring holds runs of KEEP_SENDS entries of one session.
function automatic void keep_step(otoe_rng rng, int sessions, int min_len, bit runs = 0);
  for (int s = 0; s < sessions; s++) begin
    int smss = env.peer.by_index(s).ts_on ? 1448 : 1460;
    foreach (keep_open[s][i])
      if (keep_open[s][i].completions != 0) begin
        keep_open[s].delete(i);
        break;
      end
    if (runs && keep_open[s].size() != 0) continue;
    while (keep_open[s].size() < KEEP_SENDS) begin
      otoe_sq_entry e = env.host.submit(OP_SEND, s, random_bytes(rng, min_len == 0 ? smss :
                                                                  rng.range(min_len, smss)));
      e.exp_status = 0;
      keep_open[s].push_back(e);
    end
  end
endfunction

task automatic t_fill_keep(string name, int min_len, bit runs = 0);
  otoe_rng rng = new(64'(seed));
  int      sessions = 16;
  longint  lo;
  longint  ready = 0;
  longint  beats = 0;
  real     fill;

  // host memory in order, 1 to 12 cycles after the address
  env.mem.ready_pct = 100;
  env.mem.lat_min   = 1;
  env.mem.lat_max   = 12;
  void'($value$plusargs("MEM_READY=%d", env.mem.ready_pct));
  void'($value$plusargs("MEM_LAT=%d", env.mem.lat_max));
  if (env.mem.lat_min > env.mem.lat_max) env.mem.lat_min = env.mem.lat_max;
  timing_up(sessions, 'hFFFF, 'h5555, 20);
  env.mac_tx.ready_pct = 100;

  for (int s = 0; s < sessions; s++) keep_open[s] = {};
  env.mac_tx.trace       = {};
  env.mac_tx.trace_start = env.cycle + 1;
  env.mac_tx.tracing     = 1;
  repeat (KEEP_RAMP) begin
    @(negedge clk);
    keep_step(rng, sessions, min_len, runs);
  end
  lo = env.cycle + 1;
  repeat (KEEP_SLOTS) begin
    @(negedge clk);
    keep_step(rng, sessions, min_len, runs);
  end
  env.mac_tx.tracing = 0;

  for (longint c = lo; c < lo + KEEP_SLOTS; c++) begin
    longint i = c - env.mac_tx.trace_start;
    if (i < 0 || i >= env.mac_tx.trace.size()) continue;
    if (env.mac_tx.trace[i][0]) ready++;
    if (env.mac_tx.trace[i][1]) beats++;
  end
  fill = ready == 0 ? 0.0 : 100.0 * real'(beats) / real'(ready);
  $display("%s: %0d beats in %0d ready slots from cycle %0d, %0d idle cycles inside frames", name,
           beats, ready, lo, env.mac_tx.idle_in_frame);
  $display("%s fill %0.2f %%", name, fill);
  if (ready != KEEP_SLOTS) fail_now($sformatf("tready high in %0d of %0d cycles", ready, KEEP_SLOTS));
  if (fill < 98.0) fail_now($sformatf("fill %0.2f %% is below 98 %%", fill));

  wait_quiet(200000);
  final_checks();
endtask
