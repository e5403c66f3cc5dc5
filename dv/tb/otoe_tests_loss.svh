// Loss recovery tests: SACK and NewReno recovery, RTO backoff, persist and keepalive, random loss

localparam bit [15:0] R_RTO_LIMIT = 16'h0048;  // consecutive RTOs before the session is reset
localparam int SEG = 1448;  // effective MSS with timestamps
localparam int TICK = 64;  // cycles per timestamp tick in init_port

int lb_max = -1;  // largest figure of the retransmission budget
int lb_count = 0;
int lb_covered = 0;  // loss points whose segment was ACKed before any resend
int lb_early = 0;  // resends that came before the model's loss point
int lb_rto = 0;  // loss points left to an RTO that struck before their resend

// Retransmission budget for a resend r of a loss shown by the ACK that ended
// in cycle d. Fast-path frames and other resends that start after d go
// first and add their cycles. Without a frame of another kind ahead, 3
// cycles after the last beat of the frame just ahead also meet it.
function automatic int loss_rule(string what, longint d, otoe_tx_rec r);
  longint     start = r.f.present[0];
  longint     extra = 0;
  longint     bound;
  bit         other = 0;
  longint     other_at = 0;
  otoe_tx_rec ahead = null;
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o == r || o.f.present[0] >= start || o.f.last_xfer < d) continue;
    if (o.f.present[0] > d) begin
      if (env.trig.frame_fast.exists(o.f.index) || o.resend)
        extra += o.f.last_xfer - o.f.present[0] + 1;
      else if (!other) begin
        other    = 1;
        other_at = o.f.present[0];
      end
    end
    if (ahead == null || o.f.last_xfer > ahead.f.last_xfer) ahead = o;
  end
  bound = d + 16 + extra;
  if (!other && ahead != null && ahead.f.last_xfer + 3 > bound) bound = ahead.f.last_xfer + 3;
  if (start > bound)
    fail_now($sformatf(
             "%s: resend of session %0d seq %0d started %0d cycles after the ACK, the budget allows %0d%s",
             what,
             r.session,
             r.seq,
             start - d,
             bound - d,
             other ? $sformatf(" (a frame of another kind started %0d cycles after the ACK)", other_at - d) : ""
             ));
  return int'(start - d);
endfunction

// First resend of (s, seq) presented in the cycles (lo, hi]
function automatic otoe_tx_rec resend_in(int s, bit [31:0] seq, longint lo, longint hi);
  foreach (env.resends[i])
  if (env.resends[i].session == s && env.resends[i].seq == seq &&
      env.resends[i].f.present[0] > lo && env.resends[i].f.present[0] <= hi)
    return env.resends[i];
  return null;
endfunction

// Measures the budget for every loss point whose resend has appeared. Entry
// points and NewReno partial ACKs must be followed by a resend; with
// holes set, so must a SACK hole found in recovery.
bit dr25_mode = 0;  // measure with the rule for every lost segment that one ACK reveals

// The last peer frame of session s whose last beat came in the cycles [lo, hi)
function automatic longint last_ack_in(int s, longint lo, longint hi);
  for (int i = env.rx_log.size() - 1; i >= 0; i--) begin
    otoe_rx_item it = env.rx_log[i];
    if (it.end_cycle >= lo && it.end_cycle < hi && it.bytes.size() > 36 &&
        {it.bytes[34], it.bytes[35]} == remote_port(s))
      return it.end_cycle;
  end
  return lo;
endfunction

function automatic void measure_points(bit holes);
  for (int i = 0; i < env.watch.points.size();) begin
    otoe_loss_point p = env.watch.points[i];
    otoe_loss_sess  w = env.watch.get(p.session);
    otoe_tx_rec     r = resend_in(p.session, p.seq, p.cycle, env.cycle);
    bit             must = holes || p.why != "SACK hole";
    if (r != null) begin
      int lat;
      if (dr25_mode && r.rto) begin
        lb_covered++;
        lb_rto++;
      end else if (dr25_mode) begin
        // The testbench keeps no pipe, so a hole that cwnd held back is
        // measured from the last ACK before its resend.
        longint d = p.why == "SACK hole" ? last_ack_in(p.session, p.cycle, r.f.present[0]) : p.cycle;
        lat = dr25_rule(p.why, d, r);
        lb_count++;
        if (lat > lb_max) lb_max = lat;
      end else if (must) begin
        lat = loss_rule(p.why, p.cycle, r);
        lb_count++;
        if (lat > lb_max) lb_max = lat;
      end
      env.watch.points.delete(i);
    end else if (resend_in(p.session, p.seq, p.cycle - 4000, p.cycle) != null) begin
      lb_early++;
      env.watch.points.delete(i);
    end else if (seq_lt(p.seq, w.high_ack)) begin
      lb_covered++;
      env.watch.points.delete(i);
    end else if (dr25_mode ? w.after_rto : env.rto_seen.exists(p.session) && !must) begin
      // With the rule for every lost segment, only an RTO that struck while
      // the point waited excuses it. An RTO earlier in the session does not.
      lb_covered++;
      lb_rto++;
      env.watch.points.delete(i);
    end else if (env.cycle > p.cycle + 4000) begin
      if (must)
        fail_now($sformatf("%s of session %0d at cycle %0d: no resend of seq %0d", p.why,
                           p.session, p.cycle, p.seq));
      env.watch.points.delete(i);
    end else i++;
  end
endfunction

task automatic loss_cycles(int n, bit holes = 0);
  repeat (n) begin
    @(negedge clk);
    measure_points(holes);
  end
endtask

// Every completed host message and committed order is in the peer's stream.
// A SEND completes when its payload is fetched, which can be before it is sent.
function automatic bit all_sent();
  int want[int];
  foreach (env.host.entries[tag]) begin
    otoe_sq_entry e = env.host.entries[tag];
    if (e.opcode != OP_SEND || e.status != 0 || e.completions == 0) continue;
    if (!want.exists(e.session)) want[e.session] = 0;
    want[e.session] += e.payload.size();
  end
  foreach (env.trig.ms[s])
  foreach (env.trig.ms[s].commits[i]) begin
    if (!want.exists(s)) want[s] = 0;
    want[s] += env.trig.tpls[env.trig.ms[s].commits[i].tpl].len;
  end
  foreach (want[s]) begin
    otoe_peer_sess ps = env.peer.by_index(s);
    if (ps != null && !env.aborted.exists(s) && ps.state == PEER_ESTABLISHED &&
        int'(ps.rcv_nxt - ps.irs - 1) != want[s])
      return 0;
  end
  return 1;
endfunction

// wait_quiet with the budget measured on the way
task automatic loss_quiet(int limit = 100000, bit holes = 0);
  longint stop = env.cycle + limit;
  while (!(env.trig.pending() == 0 && all_complete() && peers_settled() && rx_all_delivered() &&
           all_sent()) && env.cycle < stop) begin
    @(negedge clk);
    measure_points(holes);
  end
  if (env.cycle >= stop)
    fail_now({"time-out waiting for traffic to drain:", not_settled(), all_sent() ? "" : " messages unsent"});
  loss_cycles(200, holes);
endtask

function automatic void print_bound(string test);
  $display("%s: rtx_bound max %0d cycles (%0d resends measured, %0d loss points ACKed before a resend, %0d resends ahead of the model, %0d recovery entries)",
           test, lb_max, lb_count, lb_covered, lb_early, env.watch.entries);
endfunction

// Port, rings and sessions for the loss tests. A session without sack has
// the peer leave SACK-permitted out of its SYN-ACK.
task automatic loss_up(int sessions, bit sack = 1, int wscale = 7, bit [31:0] iss0 = 32'h1111_0101,
                       int no_sack_from = 1000, bit [31:0] iss_step = 32'h1111_0000);
  reset_engine();
  init_port(wscale);
  init_rings();
  for (int s = 0; s < sessions; s++) begin
    otoe_peer_sess ps;
    config_session(s);
    ps = env.peer.by_index(s);
    ps.sack_offer = sack && s < no_sack_from;
    ps.ws_offer   = wscale;
    ps.rcv_wnd    = 65535 << (wscale > 4 ? 4 : wscale);
  end
  for (int s = 0; s < sessions; s++) begin
    otoe_sq_entry  e;
    otoe_peer_sess ps = env.peer.by_index(s);
    bit     [31:0] iss = iss0 + iss_step * s;
    e = env.host.submit(OP_OPEN, s, no_bytes, iss);
    e.exp_status = 0;
    `OTOE_WAIT(has_event(s, 1), 20000, $sformatf("ESTABLISHED event of session %0d", s))
    if (ps.state != PEER_ESTABLISHED || ps.irs != iss || ps.engine_mss != 1460 || !ps.ts_on ||
        ps.sack_on != ps.sack_offer || !ps.ws_on || ps.engine_ws != 4'(wscale))
      fail_now($sformatf(
               "session %0d open: state %0d, SYN seq %0d, MSS %0d, TS %0d, SACK %0d, WS %0d/%0d",
               s,
               ps.state,
               ps.irs,
               ps.engine_mss,
               ps.ts_on,
               ps.sack_on,
               ps.ws_on,
               ps.engine_ws
               ));
    env.trig.ms[s].established = 1;
    env.trig.ms[s].iss         = iss;
    env.watch.get(s).sack      = ps.sack_on;
    env.watch.get(s).mss       = SEG;
  end
  env.loss_mode         = 1;
  env.peer.loss_mode    = 1;
  env.peer.reassemble   = 1;
  env.peer.sack_blocks  = 1;
  env.peer.ack_old      = 1;
  env.explain_check     = 1;
endtask

// The newest frame of peer s handed to the receive MAC with this ACK number
function automatic otoe_rx_item rx_with_ack(int s, bit [31:0] ack);
  for (int i = env.rx_log.size() - 1; i >= 0; i--) begin
    otoe_seg g = new();
    if (g.parse(env.rx_log[i].bytes) && g.src_port == remote_port(s) && g.ack == ack &&
        !(g.flags & TCP_RST))
      return env.rx_log[i];
  end
  return null;
endfunction

function automatic bit rx_ack_done(int s, bit [31:0] ack, otoe_rx_item prev = null);
  otoe_rx_item it = rx_with_ack(s, ack);
  return it != null && it != prev && it.end_cycle >= 0;
endfunction

// Sends n messages of len bytes on session s, of which the lost-th is
// dropped or kept back, and waits until the peer owes a duplicate ACK for
// every later one.
task automatic fixed_burst(otoe_rng rng, int s, int n, int lost, int len, bit keep);
  otoe_peer_sess ps = env.peer.by_index(s);
  ps.hold_dupacks        = 1;
  ps.dupacks_owed        = 0;
  env.to_peer.pick_port  = remote_port(s);
  env.to_peer.pick_nth   = lost;
  env.to_peer.pick_count = 0;
  env.to_peer.pick_keep  = keep;
  env.to_peer.picked     = 0;
  env.to_peer.kept       = {};
  for (int k = 0; k < n; k++) host_send(s, random_bytes(rng, len));
  `OTOE_WAIT(env.to_peer.picked && ps.dupacks_owed >= n - lost - 1 && env.to_peer.items.size() == 0,
             20000, $sformatf("session %0d: %0d segments after the lost one at the peer", s,
                              n - lost - 1))
endtask

// Full-size messages that open cwnd before a directed loss case
task automatic warm_up(int s, int n);
  otoe_rng rng = new(64'(seed) + 64'(s));
  for (int k = 0; k < n; k++) host_send(s, random_bytes(rng, SEG));
  loss_quiet(100000);
endtask

// Resends of session s presented after cycle "after", as a list of segment numbers from base
function automatic string resend_list(int s, longint after, bit [31:0] base, int len);
  string t = "";
  foreach (env.resends[i])
  if (env.resends[i].session == s && env.resends[i].f.present[0] > after)
    t = {t, $sformatf(" %0d", int'(env.resends[i].seq - base) / len + 1)};
  return t;
endfunction

// The DR-15 case and a hole far above snd_una at a SACK right edge
task automatic t_dr15_sack();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  bit     [31:0] base;
  longint        start;
  bytes_t        stretch;
  otoe_rx_item   item;
  string         got;
  loss_up(2);
  ps = env.peer.by_index(0);

  // The RTO must stay out of the way while the peer's ACKs are withheld.
  // Each case has its own session, so that both start with a large cwnd.
  reg_wr(R_RTO_MIN, 400);
  warm_up(0, 40);
  warm_up(1, 40);

  // Segment 21 lost, and every ACK up to the one the test sends
  base                  = env.trig.ms[0].wire_nxt;
  start                 = env.cycle;
  env.peer.ack_hold     = 1;
  env.to_peer.pick_port = remote_port(0);
  env.to_peer.pick_nth  = 20;
  env.to_peer.pick_count = 0;
  env.to_peer.pick_keep = 0;
  env.to_peer.picked    = 0;
  for (int k = 0; k < 30; k++) host_send(0, random_bytes(rng, SEG));
  `OTOE_WAIT(ps.ooo.size() == 3, 40000, "segments 22 to 24 at the peer")
  if (ps.rcv_nxt != base + 20 * SEG)
    fail_now($sformatf("peer at %0d, segment 21 starts at %0d", ps.rcv_nxt, base + 20 * SEG));
  stretch = env.peer.make(ps, TCP_ACK, env.cycle).build();
  `OTOE_WAIT(ps.ooo.size() == 9 && env.to_peer.items.size() == 0, 40000, "segments 25 to 30")
  loss_cycles(100);
  if (resend_list(0, start, base, SEG) != "")
    fail_now($sformatf("case 1: resent before the stretch ACK:%s", resend_list(0, start, base, SEG)));

  // one ACK of 1 to 20 with SACK 22 to 24
  ps.ack_pending    = 0;
  ps.unacked_segs   = 0;
  env.peer.ack_hold = 0;
  item              = env.mac_rx.send_item(stretch);
  loss_quiet(60000, 1);
  got = resend_list(0, start, base, SEG);
  if (got != " 21") fail_now($sformatf("case 1: segments resent:%s, expected 21 only", got));
  $display("dr15_sack case 1: stretch ACK ended at %0d, segments resent:%s", item.end_cycle, got);

  // Segments 5 and 25 lost. The peer owes its duplicate ACKs until all 30
  // are in, so that the first of them shows both holes.
  ps    = env.peer.by_index(1);
  base  = env.trig.ms[1].wire_nxt;
  start = env.cycle;
  env.to_peer.drop_list = {env.to_peer.data_frames + 4, env.to_peer.data_frames + 24};
  ps.hold_dupacks = 1;
  ps.dupacks_owed = 0;
  for (int k = 0; k < 30; k++) host_send(1, random_bytes(rng, SEG));
  `OTOE_WAIT(ps.dupacks_owed >= 24 && env.to_peer.items.size() == 0, 40000,
             "segments 6 to 24 and 26 to 30 at the peer")
  if (ps.rcv_nxt != base + 4 * SEG)
    fail_now($sformatf("peer at %0d, segment 5 starts at %0d", ps.rcv_nxt, base + 4 * SEG));
  if (resend_list(1, start, base, SEG) != "")
    fail_now($sformatf("case 2: resent before the duplicate ACKs:%s", resend_list(1, start, base, SEG)));
  flush_dupacks(ps);
  loss_quiet(60000, 1);
  env.to_peer.drop_list = {};
  got = resend_list(1, start, base, SEG);
  if (got != " 5 25") fail_now($sformatf("case 2: segments resent:%s, expected 5 and 25", got));
  $display("dr15_sack case 2: segments resent:%s", got);

  if (env.rto_seen.num() != 0) fail_now($sformatf("%0d RTO resends", rto_total()));
  print_bound("dr15_sack");
  if (lb_count < 3) fail_now($sformatf("%0d of 3 resends measured", lb_count));
  final_checks();
endtask

// Sends n full segments on session s while the peer owes its duplicate ACKs,
// and releases them once all n have reached it, so that recovery runs on an
// idle port.
task automatic hold_burst(otoe_rng rng, int s, int n, int owed);
  otoe_peer_sess ps = env.peer.by_index(s);
  bit     [31:0] base = env.trig.ms[s].wire_nxt;
  ps.hold_dupacks = 1;
  ps.dupacks_owed = 0;
  for (int k = 0; k < n; k++) host_send(s, random_bytes(rng, SEG));
  `OTOE_WAIT(env.trig.ms[s].wire_nxt == base + 32'(n * SEG) && env.to_peer.items.size() == 0 &&
             ps.dupacks_owed >= owed, 40000, $sformatf("session %0d: %0d segments sent", s, n))
  flush_dupacks(ps);
endtask

// A NewReno session (no SACK) with two losses in one window
task automatic t_newreno_two();
  otoe_rng       rng = new(64'(seed));
  bit     [31:0] base;
  longint        start;
  string         got;
  loss_up(1, 0);
  warm_up(0, 20);
  base  = env.trig.ms[0].wire_nxt;
  start = env.cycle;
  env.to_peer.drop_list = {env.to_peer.data_frames + 1, env.to_peer.data_frames + 4};
  hold_burst(rng, 0, 8, 5);
  loss_quiet(60000);
  got = resend_list(0, start, base, SEG);
  if (got != " 2 5") fail_now($sformatf("segments resent:%s, expected 2 and then 5", got));
  if (env.rto_seen.exists(0)) fail_now($sformatf("%0d RTO resends", env.rto_seen[0]));
  $display("newreno_two: segments resent:%s", got);
  print_bound("newreno_two");
  if (lb_count != 2) fail_now($sformatf("%0d of 2 resends measured", lb_count));
  final_checks();
endtask

// The same segment dropped again and again: the RTO doubles up to RTO_MAX,
// then the limit of consecutive RTOs resets the session.
task automatic t_rto_backoff();
  otoe_rng           rng = new(64'(seed));
  localparam int     RTO_MIN_T = 40;
  localparam int     RTO_MAX_T = 320;
  localparam int     LIMIT = 7;
  bit         [31:0] seq;
  longint            at        [$];
  string             list = "";
  otoe_tx_rec        rst = null;
  int                expect_ticks;
  loss_up(1);
  reg_wr(R_RTO_MIN, RTO_MIN_T);
  reg_wr(R_RTO_MAX, RTO_MAX_T);
  reg_wr(R_RTO_LIMIT, LIMIT);
  warm_up(0, 4);

  seq                       = env.trig.ms[0].wire_nxt;
  env.to_peer.drop_seq_port = remote_port(0);
  env.to_peer.drop_seq      = seq;
  env.to_peer.drop_seq_times = 1000;
  env.aborted[0]            = 1;
  host_send(0, random_bytes(rng, 200));
  `OTOE_WAIT(env.trig.ms[0].wire_nxt != seq, 5000, "the segment")
  foreach (env.tx_hist[i])
  if (env.tx_hist[i].session == 0 && env.tx_hist[i].seq == seq && env.tx_hist[i].len != 0)
    at.push_back(env.tx_hist[i].f.present[0]);

  // every resend until the RST, or twice the whole schedule
  begin
    longint stop = env.cycle + 2 * TICK * (RTO_MIN_T * 8 + RTO_MAX_T * LIMIT);
    int     seen = 0;
    while (rst == null && env.cycle < stop) begin
      @(negedge clk);
      while (seen < env.resends.size()) begin
        if (env.resends[seen].session == 0 && env.resends[seen].seq == seq)
          at.push_back(env.resends[seen].f.present[0]);
        seen++;
      end
      foreach (env.tx_hist[i])
      if (env.tx_hist[i].session == 0 && (env.tx_hist[i].flags & TCP_RST)) rst = env.tx_hist[i];
    end
  end

  // Intervals in ticks against the doubling. An interval may run up to 4
  // ticks over its RTO for the tick edges, the sweep and the resend itself.
  expect_ticks = RTO_MIN_T;
  for (int i = 1; i < at.size(); i++) begin
    int ticks = int'((at[i] - at[i-1]) / TICK);
    list = {list, $sformatf(" %0d", ticks)};
    if (i == 1 && ticks > RTO_MIN_T + 4) expect_ticks = ticks;
    if (ticks < expect_ticks - 1 || ticks > expect_ticks + 4)
      fail_now($sformatf("RTO %0d is %0d ticks, expected %0d", i, ticks, expect_ticks));
    if (i < at.size() - 1) expect_ticks = 2 * expect_ticks > RTO_MAX_T ? RTO_MAX_T : 2 * expect_ticks;
  end
  $display("rto_backoff: RTO intervals%s ticks, %0d resends, RST %s", list, at.size() - 1,
           rst != null ? $sformatf("at %0d", rst.f.present[0]) : "not seen");
  if (at.size() < 6) fail_now($sformatf("only %0d resends, RTO_MAX not reached", at.size() - 1));
  else if (expect_ticks != RTO_MAX_T)
    fail_now($sformatf("RTO did not settle at RTO_MAX (%0d ticks):%s", RTO_MAX_T, list));

  // the reset at the limit
  if (rst == null) fail_now($sformatf("no RST after %0d RTOs with RTO_LIMIT %0d", at.size() - 1, LIMIT));
  else begin
    if (at.size() - 1 < LIMIT - 1 || at.size() - 1 > LIMIT)
      fail_now($sformatf("%0d resends before the RST, RTO_LIMIT %0d", at.size() - 1, LIMIT));
    if (rst.seq != env.trig.ms[0].wire_nxt)
      fail_now($sformatf("RST seq %0d, next new byte %0d", rst.seq, env.trig.ms[0].wire_nxt));
    `OTOE_WAIT(has_event(0, 2) || has_event(0, 3) || has_event(0, 4), 20000,
               "session event after the RTO limit")
    foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_EVENT && env.host.records[i].session == 0 &&
        env.host.records[i].code != 1)
      $display("rto_backoff: session event code %0d", env.host.records[i].code);
  end
  env.to_peer.drop_seq_times = 0;
  env.trig.ms[0].established = 0;
  wait_cycles(2000);
  foreach (env.tx_hist[i])
  if (rst != null && env.tx_hist[i].session == 0 && env.tx_hist[i].f.present[0] > rst.f.present[0])
    fail_now($sformatf("session 0 sent seq %0d flags %02x after its RST", env.tx_hist[i].seq,
                       env.tx_hist[i].flags));
  final_checks();
endtask

// Sequence wrap at 2^32 with window scale 14 while both sessions recover,
// session 0 with SACK and session 1 with NewReno. Both start at the same ISS,
// half a segment off, so that segment 9 of the lossy burst crosses the wrap.
task automatic t_wrap_ws14();
  otoe_rng   rng = new(64'(seed));
  bit [31:0] iss = 32'hFFFF_FFFF - 32'(16 * SEG) - 32'd700;
  bit [31:0] lost[2][2];
  loss_up(2, 1, 14, iss, 1, 0);

  // The peer withholds its ACKs for a whole burst of 12 segments, longer than
  // the default RTO_MIN, so the RTO is moved out of the way.
  reg_wr(R_RTO_MIN, 400);
  for (int s = 0; s < 2; s++) for (int k = 0; k < 8; k++) host_send(s, random_bytes(rng, SEG));
  loss_quiet(100000);

  // segments 2 and 9 lost on each session in turn
  for (int s = 0; s < 2; s++) begin
    bit [31:0] base = env.trig.ms[s].wire_nxt;
    lost[s][0] = base + 32'(SEG);
    lost[s][1] = base + 32'(8 * SEG);
    if (!(lost[s][1] + 32'(SEG) < lost[s][1]))
      fail_now($sformatf("test bug: session %0d segment 9 at %0d does not cross the wrap", s,
                         lost[s][1]));
    env.to_peer.drop_seq_port  = remote_port(s);
    env.to_peer.drop_seq       = lost[s][0];
    env.to_peer.drop_seq_times = 1;
    env.peer.by_index(s).hold_dupacks = 1;
    env.peer.by_index(s).dupacks_owed = 0;
    for (int k = 0; k < 12; k++) host_send(s, random_bytes(rng, SEG));
    `OTOE_WAIT(env.to_peer.drop_seq_times == 0, 20000, "first loss")
    env.to_peer.drop_seq       = lost[s][1];
    env.to_peer.drop_seq_times = 1;
    `OTOE_WAIT(env.to_peer.drop_seq_times == 0, 20000, "loss across the wrap")
    `OTOE_WAIT(env.trig.ms[s].wire_nxt == base + 32'(12 * SEG) && env.to_peer.items.size() == 0,
               20000, "the lossy burst")
    flush_dupacks(env.peer.by_index(s));
    loss_quiet(100000, 1);
  end

  for (int s = 0; s < 2; s++) begin
    string got = "";
    string want = $sformatf(" %0d %0d", lost[s][0], lost[s][1]);
    foreach (env.resends[i])
    if (env.resends[i].session == s) got = {got, $sformatf(" %0d", env.resends[i].seq)};
    if (got != want) fail_now($sformatf("session %0d resent seq%s, lost%s", s, got, want));
    $display("wrap_ws14: session %0d (%s) lost seq%s, resent%s, next new byte %0d", s,
             s == 0 ? "SACK" : "NewReno", want, got, env.trig.ms[s].wire_nxt);
    if (env.rto_seen.exists(s))
      fail_now($sformatf("session %0d: %0d RTO resends", s, env.rto_seen[s]));
    if (env.trig.ms[s].wire_nxt > iss) fail_now($sformatf("session %0d did not wrap", s));
  end
  print_bound("wrap_ws14");
  if (lb_count < 4) fail_now($sformatf("%0d resends measured, expected 4", lb_count));
  final_checks();
endtask

// One fast-retransmission setup for the DR-20 cases: the n-th of n segments
// sent is lost or kept back, the peer owes its duplicate ACKs, two are sent.
task automatic dr20_setup(otoe_rng rng, int s, bit keep, output bit [31:0] seq, output bit ok);
  otoe_peer_sess ps = env.peer.by_index(s);
  lossy_burst(rng, s, 6, 1, 0, keep, ok);
  seq = env.to_peer.picked_seq;
  if (!ok) return;
  send_window_ack(ps);
  void'(send_dupack(ps));
  void'(send_dupack(ps));
endtask

// DR-20 at the top level: a resend held behind fast-path frames while the
// ACK covering it arrives, and while the peer resets the connection
task automatic t_dr20_top();
  otoe_rng rng = new(64'(seed));
  int      lens[4] = '{20, 64, 100, 128};
  int      held = 0;
  loss_up(4);
  for (int i = 0; i < 4; i++) load_template(make_template(rng, i, lens[i], 1 + i % 3));

  for (int c = 0; c < 6; c++) begin
    int            s = c % 2;
    otoe_peer_sess ps = env.peer.by_index(s);
    bit            ok;
    bit     [31:0] seq;
    bit     [31:0] covered = 0;
    longint        d = -1;
    longint        a = -1;
    longint        rl;
    longint        stop;
    otoe_rx_item   third = null;
    otoe_rx_item   cover_ack = null;
    dr20_setup(rng, s, 1, seq, ok);
    if (!ok) break;
    rl   = env.cycle + 40;
    stop = env.cycle + 4000;
    while (env.cycle < stop) begin
      @(negedge clk);
      if (a < 0 || env.cycle < a + 60) burst_step(rng, 4, s);
      else if (env.trig.slots_claimed() == 0) break;
      if (env.cycle == rl) begin
        third = send_dupack(ps);
        flush_dupacks(ps);
      end
      if (third != null && d < 0 && third.end_cycle >= 0) d = third.end_cycle;
      if (d >= 0 && covered == 0 && env.cycle >= d + 4 + c) begin
        env.peer.receive(env.to_peer.kept, env.cycle, 1);
        covered = ps.rcv_nxt;
      end
      if (covered != 0 && cover_ack == null) cover_ack = rx_with_ack(s, covered);
      if (cover_ack != null && a < 0 && cover_ack.end_cycle >= 0) a = cover_ack.end_cycle;
    end
    if (d < 0 || a < 0) begin
      fail_now($sformatf("ACK case %0d: third duplicate ACK %0d, covering ACK %0d", c, d, a));
      break;
    end
    loss_cycles(3000);
    begin
      bit sent = 0;
      foreach (env.resends[i]) begin
        otoe_tx_rec o = env.resends[i];
        if (o.session != s || o.f.present[0] <= d || !seq_le(o.seq + 32'(o.len), covered)) continue;
        sent = 1;
        if (o.f.present[0] > a + 16)
          fail_now($sformatf("ACK case %0d: seq %0d resent %0d cycles after the covering ACK", c,
                             o.seq, o.f.present[0] - a));
      end
      if (!sent) held++;
    end
  end

  // the peer's RST while the resend waits
  begin
    int            s = 3;
    otoe_peer_sess ps = env.peer.by_index(s);
    bit            ok;
    bit     [31:0] seq;
    longint        d = -1;
    longint        rl;
    longint        stop;
    otoe_rx_item   third = null;
    otoe_rx_item   rst = null;
    dr20_setup(rng, s, 0, seq, ok);
    if (ok) begin
      rl   = env.cycle + 40;
      stop = env.cycle + 4000;
      while (env.cycle < stop) begin
        @(negedge clk);
        if (rst == null || rst.end_cycle < 0 || env.cycle < rst.end_cycle + 60) burst_step(rng, 3, s);
        else if (env.trig.slots_claimed() == 0) break;
        if (env.cycle == rl) begin
          third = send_dupack(ps);
          flush_dupacks(ps);
        end
        if (third != null && d < 0 && third.end_cycle >= 0) begin
          otoe_seg g;
          d = third.end_cycle;
          g = env.peer.make(ps, TCP_RST | TCP_ACK, env.cycle);
          while (g.options.size() > 12) void'(g.options.pop_back());
          rst = env.mac_rx.send_item(g.build(), 0, "rst");
          env.aborted[s] = 1;
        end
      end
      if (rst == null || rst.end_cycle < 0) fail_now("RST case: the RST was not sent");
      else begin
        ps.state = PEER_CLOSED;
        env.trig.ms[s].established = 0;
        loss_cycles(3000);
        foreach (env.tx_hist[i]) begin
          otoe_tx_rec o = env.tx_hist[i];
          if (o.session == s && o.f.present[0] > rst.end_cycle + 16)
            fail_now($sformatf("RST case: session %0d sent seq %0d len %0d flags %02x %0d cycles after the peer's RST",
                               s, o.seq, o.len, o.flags, o.f.present[0] - rst.end_cycle));
        end
        if (!has_event(s, 2)) fail_now("RST case: no reset event in the receive ring");
        $display("dr20_top: third duplicate ACK at %0d, peer RST ended at %0d, resend %s", d,
                 rst.end_cycle, find_resend(s, seq, d) != null ? "sent" : "never sent");
      end
    end
  end
  loss_quiet(60000);
  $display("dr20_top: 6 covering-ACK cases, %0d with the resend never sent", held);
  print_bound("dr20_top");
  final_checks();
endtask

// The late original reaches the peer while its resend is on the wire, and a
// SACK for a segment arrives while that segment's resend is on the wire
task automatic t_sack_rtx_race();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  bit     [31:0] seq;
  loss_up(2);
  ps = env.peer.by_index(0);
  warm_up(0, 10);
  warm_up(1, 10);

  // cumulative ACK during the resend
  fixed_burst(rng, 0, 6, 1, SEG, 1);
  seq = env.to_peer.picked_seq;
  flush_dupacks(ps);
  `OTOE_WAIT(env.mac_tx.cur != null && env.mac_tx.cur.bytes.size() >= 42 &&
             session_of_cur(env.mac_tx.cur) == 0 &&
             {env.mac_tx.cur.bytes[38], env.mac_tx.cur.bytes[39], env.mac_tx.cur.bytes[40],
              env.mac_tx.cur.bytes[41]} == seq, 4000, "resend on the wire")
  if (env.mac_tx.cur != null) begin
    bit [31:0]   covered;
    otoe_rx_item ack = null;
    otoe_tx_rec  r;
    env.peer.receive(env.to_peer.kept, env.cycle, 1);
    covered = ps.rcv_nxt;
    `OTOE_WAIT(rx_ack_done(0, covered), 2000, "ACK of the late segment")
    ack = rx_with_ack(0, covered);
    `OTOE_WAIT(find_resend(0, seq, 0) != null, 2000, "end of the resend")
    r = find_resend(0, seq, 0);
    if (ack != null && r != null) begin
      if (r.f.last_xfer <= ack.end_cycle)
        fail_now("case 1: the resend ended before the ACK of its bytes");
      $display("sack_rtx_race case 1: resend on the wire %0d to %0d, ACK of its bytes ended at %0d",
               r.f.present[0], r.f.last_xfer, ack.end_cycle);
    end
  end
  loss_quiet(60000, 1);
  if (!env.resend_count.exists(0) || !env.resend_count[0].exists(seq) ||
      env.resend_count[0][seq] != 1)
    fail_now($sformatf("case 1: seq %0d not resent exactly once", seq));

  // Holes at segments 2 and 4 of 8. Segment 2 is lost twice, so the peer
  // still misses it when the late segment 4 arrives during 4's resend.
  ps = env.peer.by_index(1);
  begin
    bit     [31:0] base = env.trig.ms[1].wire_nxt;
    bit     [31:0] k_seq = base + 32'(3 * 1000);
    longint        start = env.cycle;
    otoe_tx_rec    r = null;
    otoe_rx_item   sack = null;
    ps.hold_dupacks            = 1;
    ps.dupacks_owed            = 0;
    env.to_peer.drop_seq_port  = remote_port(1);
    env.to_peer.drop_seq       = base + 32'(1000);
    env.to_peer.drop_seq_times = 2;
    env.to_peer.pick_port      = remote_port(1);
    env.to_peer.pick_nth       = 2;  // the drops above are not counted by the pick
    env.to_peer.pick_count     = 0;
    env.to_peer.pick_keep      = 1;
    env.to_peer.picked         = 0;
    for (int k = 0; k < 8; k++) host_send(1, random_bytes(rng, 1000));
    `OTOE_WAIT(env.to_peer.picked && ps.dupacks_owed >= 5 && env.to_peer.items.size() == 0, 20000,
               "segments 3 and 5 to 8 at the peer")
    if (env.to_peer.picked_seq != k_seq)
      fail_now($sformatf("case 2: kept seq %0d, expected %0d", env.to_peer.picked_seq, k_seq));
    flush_dupacks(ps);
    `OTOE_WAIT(env.mac_tx.cur != null && env.mac_tx.cur.bytes.size() >= 42 &&
               session_of_cur(env.mac_tx.cur) == 1 &&
               {env.mac_tx.cur.bytes[38], env.mac_tx.cur.bytes[39], env.mac_tx.cur.bytes[40],
                env.mac_tx.cur.bytes[41]} == k_seq, 4000, "case 2: resend of segment 4 on the wire")
    if (env.mac_tx.cur != null) begin
      bit [31:0]   una = ps.rcv_nxt;
      otoe_rx_item prev = rx_with_ack(1, una);
      env.peer.receive(env.to_peer.kept, env.cycle, 1);
      if (ps.rcv_nxt != una) fail_now("case 2: the peer no longer misses segment 2");
      `OTOE_WAIT(rx_ack_done(1, una, prev), 2000, "SACK of segment 4")
      sack = rx_with_ack(1, una);
      `OTOE_WAIT(find_resend(1, k_seq, start) != null, 2000, "end of the resend of segment 4")
      r = find_resend(1, k_seq, start);
      if (sack != null && r != null) begin
        if (r.f.last_xfer <= sack.end_cycle)
          fail_now("case 2: the resend ended before the SACK of its bytes");
        $display("sack_rtx_race case 2: resend of segment 4 on the wire %0d to %0d, SACK of it ended at %0d",
                 r.f.present[0], r.f.last_xfer, sack.end_cycle);
      end
    end
    loss_quiet(100000, 0);
    env.to_peer.drop_seq_times = 0;
    $display("sack_rtx_race case 2: segments resent:%s", resend_list(1, start, base, 1000));
  end
  print_bound("sack_rtx_race");
  final_checks();
endtask

// Pure ACKs of session s one below next, the form of a probe and a keepalive
function automatic void probes_since(int s, longint after, bit [31:0] next, ref longint at[$]);
  at = {};
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.session == s && o.f.present[0] > after && o.len == 0 &&
        !(o.flags & (TCP_SYN | TCP_RST | TCP_FIN)) && o.seq == next - 1)
      at.push_back(o.f.present[0]);
  end
endfunction

function automatic string tick_list(ref longint at[$]);
  string t = "";
  for (int i = 1; i < at.size(); i++) t = {t, $sformatf(" %0d", int'((at[i] - at[i-1]) / TICK))};
  return t;
endfunction

// Persist timer with a lost window update (DR-14), zero-window probes and
// keepalives with probes and answers lost
task automatic t_dr14_persist();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  longint        start;
  longint        at[$];
  bit     [31:0] next;
  loss_up(1);
  ps = env.peer.by_index(0);
  warm_up(0, 4);

  // DR-14: a window of 640 bytes, a 1,000-byte message, the update lost
  ps.rcv_wnd = 640;
  env.peer.send_ack(ps, env.cycle);
  loss_cycles(200);
  start = env.cycle;
  next  = env.trig.ms[0].wire_nxt;
  host_send(0, random_bytes(rng, 1000));
  loss_cycles(500);
  ps.rcv_wnd = 65535 * 16;
  env.to_engine.drop_next = 1;
  env.peer.send_ack(ps, env.cycle);
  loss_quiet(200000);
  probes_since(0, start, next, at);
  $display("dr14_persist: DR-14 message delivered %0d cycles after the lost window update, %0d probes",
           env.cycle - start, at.size());
  if (at.size() == 0) fail_now("DR-14: no probe before the message left");

  // zero window: two probes and one answer lost, and the opening update lost
  ps.zero_window = 1;
  env.peer.send_ack(ps, env.cycle);
  loss_cycles(200);
  start = env.cycle;
  next  = env.trig.ms[0].wire_nxt;
  host_send(0, random_bytes(rng, 500));
  env.to_peer.drop_next   = 2;
  env.to_engine.drop_next = 1;
  begin
    longint stop = env.cycle + 400000;
    do begin
      loss_cycles(500);
      probes_since(0, start, next, at);
    end while (at.size() < 5 && env.cycle < stop);
  end
  for (int i = 2; i < at.size(); i++)
  if (at[i] - at[i-1] < at[i-1] - at[i-2] - 2 * TICK)
    fail_now($sformatf("zero-window probe interval %0d shorter than the one before", i));
  $display("dr14_persist: %0d zero-window probes, intervals%s ticks", at.size(), tick_list(at));
  if (at.size() < 5) fail_now($sformatf("%0d zero-window probes", at.size()));
  ps.zero_window = 0;
  env.to_engine.drop_next = 1;
  env.peer.send_ack(ps, env.cycle);
  loss_quiet(400000);

  // Keepalives, one lost on the way out and one answer lost. The timer arms
  // on an acceptable segment, so the peer sends one after the register write.
  reg_wr(R_KEEP_TICKS, 100);
  env.peer.send_ack(ps, env.cycle, "dupack");
  start = env.cycle;
  next  = env.trig.ms[0].wire_nxt;
  env.to_peer.drop_next   = 1;
  env.to_engine.drop_next = 1;
  loss_cycles(100 * TICK * 5);
  probes_since(0, start, next, at);
  $display("dr14_persist: %0d keepalives in 500 ticks with KEEP_TICKS 100, intervals%s ticks",
           at.size(), tick_list(at));
  if (at.size() < 3) fail_now($sformatf("%0d keepalives in five keepalive times", at.size()));
  reg_wr(R_KEEP_TICKS, 0);
  host_send(0, random_bytes(rng, 300));
  loss_quiet(100000);
  final_checks();
endtask

// Late fields and the commit of an accepted trigger. A refused trigger's tag
// names nothing of its own and may name another frame, so it gets none.
function automatic void place_actions(otoe_rng rng, otoe_trig t);
  otoe_tpl p = env.trig.tpls[t.tpl];
  if (!t.accepted) return;
  for (int i = 0; i < 4; i++)
  if (p.late_en[i]) env.trig.late(t, env.cycle + 2 + i, i, {rng.next32(), rng.next32()}, -1, 1);
  env.trig.decide(t, env.cycle + 6, 1, -1, 1);
endfunction

// 1% random loss both ways with duplication, reordering and delay, host
// messages and fast-path orders on 8 sessions
task automatic t_loss_1pct();
  otoe_rng rng = new(64'(seed));
  int      lens[4] = '{20, 64, 100, 128};
  int      sessions = 8;
  longint  stop;
  int      sent = 0;
  int      fired = 0;
  otoe_trig waiting[$];
  loss_up(sessions);
  for (int i = 0; i < 4; i++) load_template(make_template(rng, i, lens[i], 1 + i % 3));
  env.to_peer.drop_pct    = 1;
  env.to_engine.drop_pct  = 1;
  env.to_peer.dup_pct     = 1;
  env.to_engine.dup_pct   = 1;
  env.to_peer.delay_max   = 40;
  env.to_engine.delay_max = 40;

  stop = env.cycle + 120000;
  while (env.cycle < stop) begin
    @(negedge clk);
    measure_points(0);
    if (env.host.pending.size() < 4 && rng.range(0, 199) == 0) begin
      host_send(rng.range(0, sessions - 1), random_bytes(rng, rng.chance(50) ? SEG : 40 + rng.range(0, 1400)));
      sent++;
    end
    if (env.trig.slots_claimed() == 0 && waiting.size() == 0 && rng.chance(1)) begin
      waiting.push_back(env.trig.trigger(env.cycle + 2, rng.range(0, sessions - 1), rng.range(0, 3)));
      fired++;
    end
    foreach (waiting[i]) if (waiting[i].sampled) place_actions(rng, waiting[i]);
    while (waiting.size() != 0 && waiting[0].sampled) void'(waiting.pop_front());
  end
  env.to_peer.drop_pct   = 0;
  env.to_engine.drop_pct = 0;
  loss_quiet(400000);
  $display("loss_1pct: %0d host messages, %0d triggers, %0d resends all explained by the channel (%0d frames dropped towards the peer, %0d towards the engine), %0d RTO resends",
           sent, fired, env.explained_resends, env.to_peer.dropped, env.to_engine.dropped,
           rto_total());
  print_bound("loss_1pct");
  if (env.explained_resends == 0) fail_now("no resend in the whole run");
  final_checks();
endtask

function automatic int rto_total();
  int n = 0;
  foreach (env.rto_seen[s]) n += env.rto_seen[s];
  return n;
endfunction

// NewReno recovery while the session still streams its own new data, so
// that the third duplicate ACK arrives between data frames. Eight sessions,
// one loss each, with the message length stepped to move the ACK against the
// frame boundaries. A data frame that starts after the ACK's last beat counts
// against the budget, as everywhere in these tests.
task automatic t_newreno_stream();
  otoe_rng rng = new(64'(seed));
  loss_up(8, 0);
  for (int s = 0; s < 8; s++) warm_up(s, 16);
  for (int s = 0; s < 8; s++) begin
    int        len = SEG - 40 * s;
    bit [31:0] base = env.trig.ms[s].wire_nxt;
    string     got = "";
    env.to_peer.drop_seq_port  = remote_port(s);
    env.to_peer.drop_seq       = base + 32'(len);
    env.to_peer.drop_seq_times = 1;
    for (int k = 0; k < 10; k++) host_send(s, random_bytes(rng, len));
    loss_quiet(60000);
    foreach (env.resends[i])
    if (env.resends[i].session == s) got = {got, $sformatf(" %0d", int'(env.resends[i].seq - base) / len + 1)};
    if (got != " 2") fail_now($sformatf("session %0d: segments resent:%s, expected 2", s, got));
  end
  if (env.rto_seen.num() != 0) fail_now($sformatf("%0d RTO resends", rto_total()));
  print_bound("newreno_stream");
  if (lb_count != 8) fail_now($sformatf("%0d of 8 resends measured", lb_count));
  final_checks();
endtask

// Resend budget with the rule for every lost segment that one ACK reveals.
// The frame on the wire at d, fast-path frames and earlier resends of any
// session hold the port ahead of the resend and add the cycles they hold it
// after d. Once the deadline d + 16 has passed, a resend must also start
// within 3 cycles of the last beat of the frame just ahead of it.
int dr25_max = -1;
int dr25_count = 0;
int dr25_ahead_max = 0;  // most frames ahead of one measured resend
int dr25_max_bound = -1;  // bound of the resend with the largest latency
int dr25_over = 0;
int dr25_excess = 0;  // most cycles a resend started past its bound

function automatic int dr25_rule(string what, longint d, otoe_tx_rec r);
  longint     start = r.f.present[0];
  longint     held = 0;
  longint     bound;
  int         ahead_n = 0;
  string      other = "";
  otoe_tx_rec prev = null;
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o == r || o.f.present[0] >= start || o.f.last_xfer < d) continue;
    if (o.f.present[0] <= d || env.trig.frame_fast.exists(o.f.index) || o.resend) begin
      held += o.f.last_xfer - (o.f.present[0] > d ? o.f.present[0] : d) + 1;
      ahead_n++;
    end else if (other == "")
      other = $sformatf(" (a builder frame of session %0d started %0d cycles after the ACK)",
                        o.session, o.f.present[0] - d);
    if (prev == null || o.f.last_xfer > prev.f.last_xfer) prev = o;
  end
  bound = d + 16 + held;
  if (start > bound) begin
    dr25_over++;
    if (int'(start - bound) > dr25_excess) dr25_excess = int'(start - bound);
    fail_now($sformatf(
             "%s: resend of session %0d seq %0d started %0d cycles after the ACK, the rule allows %0d with %0d cycles held by %0d frames ahead%s",
             what, r.session, r.seq, start - d, bound - d, held, ahead_n, other));
  end else if (prev != null && prev.f.last_xfer >= d + 13 && start > prev.f.last_xfer + 3) begin
    dr25_over++;
    fail_now($sformatf(
             "%s: resend of session %0d seq %0d started %0d cycles after the last beat of the frame ahead of it, 16 cycles after the ACK having passed",
             what, r.session, r.seq, start - prev.f.last_xfer));
  end
  if (ahead_n > dr25_ahead_max) dr25_ahead_max = ahead_n;
  dr25_count++;
  if (int'(start - d) > dr25_max) begin
    dr25_max       = int'(start - d);
    dr25_max_bound = int'(bound - d);
  end
  return int'(start - d);
endfunction

// Two adjacent lost segments in one hole and a second hole above them, all
// revealed by one ACK of a SACK session
task automatic t_dr22_holes();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  otoe_rx_item   first;
  bit     [31:0] base;
  longint        start;
  longint        d;
  otoe_tx_rec    got[3];
  int            lost[3] = '{2, 3, 6};
  string         order;
  loss_up(2);
  reg_wr(R_RTO_MIN, 400);
  warm_up(0, 40);
  warm_up(1, 40);

  // Each round has a session of its own, so that both start with a large cwnd.
  for (int round = 0; round < 2; round++) begin
    int s = round;
    ps    = env.peer.by_index(s);
    base  = env.trig.ms[s].wire_nxt;
    start = env.cycle;
    env.to_peer.drop_list = {env.to_peer.data_frames + lost[0] - 1,
                             env.to_peer.data_frames + lost[1] - 1,
                             env.to_peer.data_frames + lost[2] - 1};
    ps.hold_dupacks = 1;
    ps.dupacks_owed = 0;
    for (int k = 0; k < 12; k++) host_send(s, random_bytes(rng, SEG));
    `OTOE_WAIT(env.trig.ms[s].wire_nxt == base + 32'(12 * SEG) && env.to_peer.items.size() == 0 &&
               ps.dupacks_owed >= 8, 40000, "segments 4, 5 and 7 to 12 at the peer")
    if (ps.rcv_nxt != base + SEG)
      fail_now($sformatf("peer at %0d, segment 2 starts at %0d", ps.rcv_nxt, base + SEG));
    if (resend_list(s, start, base, SEG) != "")
      fail_now($sformatf("resent before the ACK:%s", resend_list(s, start, base, SEG)));

    // Only the first duplicate ACK goes: it SACKs 4 to 5 and 7 to 12.
    ps.hold_dupacks = 0;
    ps.dupacks_owed = 0;
    first = send_dupack(ps);
    `OTOE_WAIT(first.end_cycle >= 0, 3000, "the duplicate ACK on the receive port")
    d = first.end_cycle;
    for (int i = 0; i < 3; i++) begin
      bit [31:0] seq = base + 32'((lost[i] - 1) * SEG);
      `OTOE_WAIT(find_resend(s, seq, d) != null, 8000, $sformatf("resend of segment %0d", lost[i]))
      got[i] = find_resend(s, seq, d);
    end
    loss_quiet(60000);
    env.to_peer.drop_list = {};

    // one resend each, in NextSeg order, each within its budget from the one ACK
    order = resend_list(s, start, base, SEG);
    if (order != " 2 3 6")
      fail_now($sformatf("session %0d: segments resent:%s, expected 2 3 6 once each", s, order));
    for (int i = 0; i < 3; i++)
    if (got[i] != null)
      $display("dr22_holes: round %0d, segment %0d resent %0d cycles after the ACK", round,
               lost[i], dr25_rule($sformatf("segment %0d", lost[i]), d, got[i]));
    env.watch.points = {};
  end
  if (env.rto_seen.num() != 0) fail_now($sformatf("%0d RTO resends", rto_total()));
  $display("dr22_holes: rtx_bound max %0d cycles (%0d resends measured, at most %0d frames ahead)",
           dr25_max, dr25_count, dr25_ahead_max);
  if (dr25_count != 6) fail_now($sformatf("%0d of 6 resends measured", dr25_count));
  final_checks();
endtask

// Options of session s in loss_scale: every fourth without SACK (NewReno),
// every eighth with the peer's window scale 14 and an ISS just below the wrap
function automatic bit scale_sack(int s);
  return s % 4 != 1;
endfunction

function automatic bit scale_wrap(int s);
  return s % 8 == 3;
endfunction

task automatic loss_scale_up(int sessions);
  reset_engine();
  init_port(7);
  init_rings(8, 16);
  for (int s = 0; s < sessions; s++) begin
    otoe_peer_sess ps;
    config_session(s);
    ps = env.peer.by_index(s);
    ps.sack_offer = scale_sack(s);
    ps.ws_offer   = scale_wrap(s) ? 14 : 7;
    ps.rcv_wnd    = 65535 << 4;
  end
  // The wrap sessions start a few bursts below 2^32, so that most of their
  // losses are recovered across it.
  for (int s = 0; s < sessions; s++) begin
    bit [31:0] iss = scale_wrap(s) ? 32'hFFFF_FFFF - 32'(2000 + 97 * s) : 32'h2222_0000 * (s + 1) + 32'h0101;
    otoe_sq_entry e = env.host.submit(OP_OPEN, s, no_bytes, iss);
    e.exp_status = 0;
    env.trig.ms[s].iss = iss;
  end
  `OTOE_WAIT(established_count() == sessions, 2000 * sessions, "ESTABLISHED events")
  for (int s = 0; s < sessions; s++) begin
    otoe_peer_sess ps = env.peer.by_index(s);
    if (ps.state != PEER_ESTABLISHED || ps.irs != env.trig.ms[s].iss || ps.sack_on != scale_sack(s) ||
        !ps.ts_on || !ps.ws_on)
      fail_now($sformatf("session %0d open: state %0d, SYN seq %0d, TS %0d, SACK %0d, WS %0d",
                         s, ps.state, ps.irs, ps.ts_on, ps.sack_on, ps.ws_on));
    env.trig.ms[s].established = 1;
    env.watch.get(s).sack      = ps.sack_on;
    env.watch.get(s).mss       = SEG;
  end
  env.loss_mode        = 1;
  env.peer.loss_mode   = 1;
  env.peer.reassemble  = 1;
  env.peer.sack_blocks = 1;
  env.peer.ack_old     = 1;
  env.explain_check    = 1;
endtask

// Message length in loss_scale: mostly short, so that the port carries many
// frames and a burst puts several segments behind a loss
function automatic int scale_len(otoe_rng rng);
  int r = rng.range(0, 99);
  return r < 70 ? 40 + rng.range(0, 160) : r < 95 ? 200 + rng.range(0, 600) : SEG;
endfunction

// loss_1pct at the scale of the requirements: 64 sessions, SACK and NewReno,
// window scale 14 across the sequence wrap, host messages, orders and peer
// data together, until the channel has dropped LOSS_SCALE_DROPS frames each way
localparam int LOSS_SCALE_DROPS = 300;
localparam int LOSS_SCALE_MEASURED = 100;  // fast and SACK resends that must be measured
localparam int LOSS_SCALE_QUEUED = 64;  // SENDs submitted and not yet completed

task automatic t_loss_scale();
  otoe_rng      rng = new(64'(seed));
  int           lens[4] = '{20, 64, 100, 128};
  int           sessions = 64;
  longint       stop;
  longint       t0;
  int           sent = 0;
  int           bursts = 0;
  int           fired = 0;
  int           peer_msgs = 0;
  int           wrapped = 0;
  otoe_trig     waiting[$];
  otoe_sq_entry queued[$];
  loss_scale_up(sessions);
  for (int i = 0; i < 4; i++) load_template(make_template(rng, i, lens[i], 1 + i % 3));
  dr25_mode               = 1;
  env.peer.rto_cycles     = 8000;
  env.to_peer.drop_pct    = 1;
  env.to_engine.drop_pct  = 1;
  env.to_peer.dup_pct     = 1;
  env.to_engine.dup_pct   = 1;
  env.to_peer.delay_max   = 40;
  env.to_engine.delay_max = 40;

  // Bursts of 12 to 24 messages on one session keep the port busy, and a
  // loss in a burst usually has three or more segments behind it, so that
  // the third duplicate ACK comes well before the RTO.
  t0   = env.cycle;
  stop = env.cycle + 3000000;
  while (env.cycle < stop &&
         (env.to_peer.dropped < LOSS_SCALE_DROPS || env.to_engine.dropped < LOSS_SCALE_DROPS)) begin
    @(negedge clk);
    measure_points(1);
    while (queued.size() != 0 && queued[0].completions != 0) void'(queued.pop_front());
    if (queued.size() < LOSS_SCALE_QUEUED && sent < 60000) begin
      int s = rng.range(0, sessions - 1);
      int n = 12 + rng.range(0, 12);
      for (int k = 0; k < n; k++) begin
        otoe_sq_entry e = env.host.submit(OP_SEND, s, random_bytes(rng, scale_len(rng)));
        e.exp_status = 0;
        queued.push_back(e);
      end
      sent += n;
      bursts++;
    end
    if (env.trig.slots_claimed() == 0 && waiting.size() == 0 && rng.chance(5)) begin
      waiting.push_back(env.trig.trigger(env.cycle + 2, rng.range(0, sessions - 1), rng.range(0, 3)));
      fired++;
    end
    foreach (waiting[i]) if (waiting[i].sampled) place_actions(rng, waiting[i]);
    while (waiting.size() != 0 && waiting[0].sampled) void'(waiting.pop_front());
    if (rng.chance(1) && env.mac_rx.queue.size() < 4) begin
      int s = rng.range(0, sessions - 1);
      int n = 20 + rng.range(0, 400);
      env.add_rx_msg(s, n);
      env.peer.send_data(s, random_bytes(rng, n));
      peer_msgs++;
    end
  end
  $display("loss_scale: %0d cycles of traffic, %0d frames dropped towards the peer and %0d towards the engine",
           env.cycle - t0, env.to_peer.dropped, env.to_engine.dropped);
  if (env.to_peer.dropped < LOSS_SCALE_DROPS || env.to_engine.dropped < LOSS_SCALE_DROPS)
    fail_now($sformatf("the channel dropped %0d and %0d frames, %0d each way wanted",
                       env.to_peer.dropped, env.to_engine.dropped, LOSS_SCALE_DROPS));
  env.to_peer.drop_pct   = 0;
  env.to_engine.drop_pct = 0;
  loss_quiet(600000, 1);
  for (int s = 0; s < sessions; s++)
    if (scale_wrap(s) && env.trig.ms[s].wire_nxt < env.trig.ms[s].iss) wrapped++;
  $display("loss_scale: %0d host messages in %0d bursts, %0d orders, %0d peer messages, %0d resends all explained by the channel, %0d RTO resends, %0d of %0d wrap sessions past 2^32",
           sent, bursts, fired, peer_msgs, env.explained_resends, rto_total(), wrapped, sessions / 8);
  $display("loss_scale: rtx_bound max %0d cycles against a bound of %0d (%0d resends measured, %0d over the rule, largest excess %0d, at most %0d frames ahead, %0d loss points ACKed or after an RTO, %0d of them after an RTO, %0d resends ahead of the model, %0d recovery entries)",
           dr25_max, dr25_max_bound, dr25_count, dr25_over, dr25_excess, dr25_ahead_max, lb_covered,
           lb_rto, lb_early, env.watch.entries);
  $display("loss_scale: the sender model dropped %0d ACKs by PAWS and %0d by sequence, %0d TS.Recent updates decided within 4 cycles of a sent frame's last beat",
           env.watch.paws_drops, env.watch.seq_drops, env.watch.las_unsure);
  if (env.explained_resends == 0) fail_now("no resend in the whole run");
  if (dr25_count < LOSS_SCALE_MEASURED)
    fail_now($sformatf("%0d fast and SACK resends measured against the rule, %0d wanted", dr25_count,
                       LOSS_SCALE_MEASURED));
  if (wrapped == 0) fail_now("no window-scale 14 session crossed the sequence wrap");
  final_checks();
endtask
