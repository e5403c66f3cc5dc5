// Loss tests for the fast retransmission latency, the pipeline holds and stale resends

localparam int DUPACK_BEATS = 9;  // 66-byte ACK with timestamps
localparam int DACK_TICKS = 3;  // delayed-ACK timeout in rtx_hold, 64 cycles a tick

typedef enum int {
  BG_IDLE,
  BG_HOST,
  BG_FAST,
  BG_BOTH
} otoe_bg_e;

// Figures kept across the trials of one test
int rtx_max = -1;
int rtx_count = 0;
int rtx_over = 0;  // resends that broke the rule
int bg_host_lo = 1000;
int bg_host_hi = -1000;
int fp_ahead = 0;  // trials with fast-path frames between the ACK and the resend
int hook_lo[3] = '{1000, 1000, 1000};  // outcome, delayed ACK, status read, against D
int hook_hi[3] = '{-1000, -1000, -1000};
int hook_near[3] = '{0, 0, 0};  // within 8 cycles before D
int dack_after = 0;  // delayed ACKs that left 0 to 24 cycles after D

function automatic void note_hook(int k, longint at, longint d);
  int o = int'(at - d);
  if (o < hook_lo[k]) hook_lo[k] = o;
  if (o > hook_hi[k]) hook_hi[k] = o;
  if (o >= -8 && o <= 0) hook_near[k]++;
endfunction

function automatic int session_of_cur(otoe_tx_frame f);
  if (f == null || f.bytes.size() < 36) return -1;
  return int'({f.bytes[34], f.bytes[35]}) - 10000;
endfunction

// First resend of (s, seq) first presented after cycle "after"
function automatic otoe_tx_rec find_resend(int s, bit [31:0] seq, longint after);
  foreach (env.resends[i])
  if (env.resends[i].session == s && env.resends[i].seq == seq &&
      env.resends[i].f.present[0] > after)
    return env.resends[i];
  return null;
endfunction

// Retransmission latency rule, checked for the resend r of a loss revealed by
// an ACK whose last beat transferred in cycle d. Returns the latency.
function automatic int rtx_rule(string what, longint d, otoe_tx_rec r);
  longint     start = r.f.present[0];
  longint     fp_cycles = 0;
  longint     bound;
  bit         other = 0;
  string      note = "";
  otoe_tx_rec ahead = null;
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o == r || o.f.present[0] >= start || o.f.last_xfer < d) continue;
    if (o.f.present[0] > d) begin
      if (env.trig.frame_fast.exists(o.f.index)) fp_cycles += o.f.last_xfer - o.f.present[0] + 1;
      else other = 1;
    end
    if (ahead == null || o.f.last_xfer > ahead.f.last_xfer) ahead = o;
  end
  if (fp_cycles != 0) fp_ahead++;
  bound = d + 16 + fp_cycles;
  if (!other && ahead != null && ahead.f.last_xfer + 3 > bound) bound = ahead.f.last_xfer + 3;
  if (other) begin
    bound = d + 16;
    note  = ", and a frame of another kind started ahead of it";
  end
  if (start > bound) rtx_over++;
  if (start > bound)
    fail_now($sformatf(
             "%s: resend of session %0d seq %0d took %0d cycles, rule allows %0d (16 after the third duplicate ACK, 3 after the last beat of a frame on the wire, queued fast-path frames not counted)%s",
             what,
             r.session,
             r.seq,
             start - d,
             bound - d,
             note
             ));
  return int'(start - d);
endfunction

function automatic bit trial_idle();
  return env.trig.pending() == 0 && all_complete() && peers_settled() && !env.mac_tx.busy();
endfunction

// Keeps both fast-path slots busy with orders of sessions other than skip.
function automatic void burst_step(otoe_rng rng, int sessions, int skip);
  int s;
  if (env.trig.slots_claimed() >= 2) return;
  do s = rng.range(0, sessions - 1); while (s == skip);
  void'(fire(rng, env.cycle + 2, s, rng.range(0, 3)));
endfunction

// Sends n segments on session s, of which the lost-th is dropped (or kept back
// when keep is set), and waits until the peer owes a duplicate ACK for every
// later one. Returns 0 on a time-out.
task automatic lossy_burst(otoe_rng rng, int s, int n, int lost, int n_trig, bit keep,
                           output bit ok);
  otoe_peer_sess ps = env.peer.by_index(s);
  ok = 0;
  `OTOE_WAIT(trial_idle(), 40000, {"quiet before a loss trial:", not_settled()})
  ps.hold_dupacks         = 1;
  ps.dupacks_owed         = 0;
  env.to_peer.pick_port   = remote_port(s);
  env.to_peer.pick_nth    = lost;
  env.to_peer.pick_count  = 0;
  env.to_peer.pick_keep   = keep;
  env.to_peer.picked      = 0;
  env.to_peer.kept        = {};
  for (int k = 0; k < n - n_trig; k++) host_send(s, random_bytes(rng, 40 + rng.range(0, 360)));
  for (int k = 0; k < n_trig; k++) void'(fire(rng, env.cycle + 2 + 12 * k + rng.range(0, 8), s,
                                              rng.range(0, 3)));
  `OTOE_WAIT(env.to_peer.picked && ps.dupacks_owed >= n - lost - 1 && env.trig.pending() == 0,
             20000, $sformatf("session %0d: %0d segments after the lost one at the peer", s,
                              n - lost - 1))
  ok = env.to_peer.picked && ps.dupacks_owed >= n - lost - 1;
endtask

// RFC 5681 counts an ACK as a duplicate only when it repeats the window of the
// last ACK, so an ACK that moves the window (the first after the SYN-ACK) goes
// ahead of the counted ones.
function automatic void send_window_ack(otoe_peer_sess ps);
  if (env.peer.window_moves(ps))
    void'(env.mac_rx.send_item(env.peer.make(ps, TCP_ACK, env.cycle).build(), 0, "dupack"));
endfunction

function automatic otoe_rx_item send_dupack(otoe_peer_sess ps);
  return env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
endfunction

// The rest of the owed duplicate ACKs, and no more holding.
function automatic void flush_dupacks(otoe_peer_sess ps);
  ps.hold_dupacks = 0;
  while (ps.dupacks_owed > 0) void'(send_dupack(ps));
endfunction

// One fast-retransmission trial. The third duplicate ACK is released against
// the chosen background; with hooks, an outcome, a delayed-ACK expiry and a
// status read of the same session fall due just before its last beat.
task automatic rtx_trial(otoe_rng rng, string what, int sessions, int s, int bg, int off,
                         bit hooks, output int lat);
  otoe_peer_sess ps = env.peer.by_index(s);
  int            n = 5 + rng.range(0, 3);
  int            lost = rng.range(0, n - 4);
  int            n_trig = rng.chance(30) ? rng.range(1, 2) : 0;
  bit            ok;
  bit     [31:0] seq;
  longint        rl;
  longint        d;
  longint        host_end = -1;
  otoe_rx_item   third;
  otoe_tx_rec    r;
  otoe_trig      hook_trig = null;
  otoe_reg_op    hook_rd = null;
  otoe_rx_item   data_item = null;
  lat = -1;
  if (hooks) n_trig = 0;
  if (hooks) reg_wr(R_SESS_SEL, s);
  lossy_burst(rng, s, n, lost, n_trig, 0, ok);
  if (!ok) return;
  seq = env.to_peer.picked_seq;

  // Peer data ahead of the duplicate ACKs arms the delayed ACK. It goes first
  // so that it cannot reset the engine's duplicate ACK count.
  if (hooks) begin
    otoe_seg g = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
    int      len = 20 + rng.range(0, 80);
    for (int j = 0; j < len; j++) begin
      byte unsigned v = 8'(rng.next32());
      g.payload.push_back(v);
      ps.out.push_back(v);
    end
    ps.snd_nxt += 32'(len);
    env.add_rx_msg(s, len);
    data_item = env.mac_rx.send_item(g.build());
  end

  // first two duplicate ACKs
  send_window_ack(ps);
  void'(send_dupack(ps));
  void'(send_dupack(ps));
  `OTOE_WAIT(env.mac_rx.idle(), 2000, "first duplicate ACKs")
  wait_cycles(rng.range(0, 20));
  if (find_resend(s, seq, 0) != null)
    fail_now($sformatf("%s: session %0d seq %0d resent after two duplicate ACKs", what, s, seq));

  // background and the release cycle of the third
  rl = env.cycle + (bg == BG_FAST ? 30 : 2);
  if (hooks) begin
    rl = data_item.end_cycle + 64 * DACK_TICKS - DUPACK_BEATS + rng.range(-120, 40);
    if (rl < env.cycle + 30) rl = env.cycle + 30;
  end
  if (bg == BG_HOST || bg == BG_BOTH) begin
    int     b = (s + 1 + rng.range(0, sessions - 2)) % sessions;
    longint limit = env.cycle + 20000;
    host_send(b, random_bytes(rng, (off < -8 ? 900 : 300) + rng.range(0, 500)));
    while (host_end < 0 && env.cycle < limit) begin
      @(negedge clk);
      if (env.mac_tx.cur != null && session_of_cur(env.mac_tx.cur) == b &&
          env.mac_tx.cur.bytes.size() >= 36 && !env.trig.frame_fast.exists(env.mac_tx.cur.index)) begin
        int total = 14 + int'({env.mac_tx.cur.bytes[16], env.mac_tx.cur.bytes[17]});
        host_end = env.mac_tx.cur.present[0] + (total + 7) / 8 - 1;
      end
    end
    if (host_end < 0) begin
      fail_now($sformatf("%s: no host frame of session %0d", what, b));
      return;
    end
    rl = host_end + off - DUPACK_BEATS;
    if (rl < env.cycle + 2) rl = env.cycle + 2;
  end
  if (bg == BG_FAST || bg == BG_BOTH) begin
    int k = (bg == BG_FAST) ? off : rng.range(-6, 0);
    int orders = 1 + rng.range(0, 1);
    for (int j = 0; j < orders; j++) begin
      int     b = (s + 1 + rng.range(0, sessions - 2)) % sessions;
      longint at = rl + DUPACK_BEATS + k - 3 + 4 * j;
      if (at < env.cycle + 2) at = env.cycle + 2 + j;
      void'(fire(rng, at, b, rng.range(0, 3)));
    end
  end

  // Same-session events aimed just before the last beat of the third. A frame
  // released at the negedge of cycle rl-1 ends DUPACK_BEATS cycles after rl.
  if (hooks) begin
    longint d_aim = rl + DUPACK_BEATS;
    longint trig_at = d_aim - rng.range(0, 4) - 19;  // 64-byte template, 17 beats
    longint rd_at = d_aim - 2 - rng.range(0, 8);
    longint last = rd_at > rl - 1 ? rd_at : rl - 1;
    hook_trig = fire(rng, trig_at, s, 1);
    while (env.cycle < last) begin
      @(negedge clk);
      if (env.cycle == rl - 1) begin
        third = send_dupack(ps);
        flush_dupacks(ps);
      end
      if (env.cycle == rd_at) hook_rd = env.axil.write(R_SESS_CMD, 2);
    end
  end else begin
    while (env.cycle < rl - 1) @(negedge clk);
    third = send_dupack(ps);
    flush_dupacks(ps);
  end
  `OTOE_WAIT(third.end_cycle >= 0, 3000, "third duplicate ACK on the receive port")
  d = third.end_cycle;
  if (host_end >= 0) begin
    if (int'(d - host_end) < bg_host_lo) bg_host_lo = int'(d - host_end);
    if (int'(d - host_end) > bg_host_hi) bg_host_hi = int'(d - host_end);
  end

  // the resend, recognised by its sequence number
  `OTOE_WAIT(find_resend(s, seq, 0) != null, 8000,
             $sformatf("%s: resend of session %0d seq %0d", what, s, seq))
  r = find_resend(s, seq, 0);
  if (r == null) return;
  if (r.f.present[0] <= d) begin
    fail_now($sformatf("%s: session %0d seq %0d resent at %0d, before the third duplicate ACK ended at %0d",
                       what, s, seq, r.f.present[0], d));
    return;
  end
  lat = rtx_rule(what, d, r);
  rtx_count++;
  if (lat > rtx_max) rtx_max = lat;
  otoe_log::info($sformatf("%s: session %0d seq %0d lost %0d of %0d, latency %0d", what, s, seq,
                           lost, n, lat));

  if (hooks) begin
    if (hook_trig.outcome_seen) note_hook(0, hook_trig.outcome_cycle, d);
    foreach (env.tx_hist[i]) begin
      otoe_tx_rec o = env.tx_hist[i];
      if (data_item != null && data_item.end_cycle >= 0 && o.session == s && o.len == 0 &&
          !(o.flags & (TCP_SYN | TCP_RST)) && o.f.present[0] > data_item.end_cycle &&
          o.f.present[0] < data_item.end_cycle + 1000) begin
        note_hook(1, o.f.present[0], d);
        if (o.f.present[0] >= d && o.f.present[0] <= d + 24) dack_after++;
        break;
      end
    end
    if (hook_rd != null) begin
      bit [31:0] v;
      `OTOE_WAIT(hook_rd.done, 2000, "status read command")
      note_hook(2, hook_rd.accept_cycle, d);
      begin
        int tries = 0;
        do begin
          reg_rd(R_SESS_CMD, v);
          tries++;
        end while (v[0] && tries < 50);
        if (v[0]) fail_now($sformatf("%s: status read of session %0d stays busy", what, s));
      end
    end
  end
endtask

// Fast retransmission latency on an idle port, behind host frames and
// behind queued fast-path frames
task automatic t_rtx_latency();
  otoe_rng rng = new(64'(seed));
  int      lens [4] = '{20, 64, 100, 128};
  int      lat;
  int      trial = 0;
  int      host_far [7] = '{-60, -40, -30, -24, -20, -16, -12};
  bring_up(4);
  for (int i = 0; i < 4; i++) load_template(make_template(rng, i, lens[i], 1 + i % 3));
  env.loss_mode          = 1;
  env.peer.loss_mode     = 1;
  env.peer.reassemble    = 1;

  for (int k = 0; k < 12; k++) begin
    rtx_trial(rng, "idle", 4, trial % 4, BG_IDLE, 0, 0, lat);
    trial++;
  end
  foreach (host_far[i]) begin
    rtx_trial(rng, "host", 4, trial % 4, BG_HOST, host_far[i], 0, lat);
    trial++;
  end
  for (int off = -8; off <= 5; off++) begin
    rtx_trial(rng, "host", 4, trial % 4, BG_HOST, off, 0, lat);
    trial++;
  end
  for (int off = -14; off <= 0; off++) begin
    rtx_trial(rng, "fast", 4, trial % 4, BG_FAST, off, 0, lat);
    trial++;
  end
  for (int off = -8; off <= 0; off += 2) begin
    rtx_trial(rng, "host+fast", 4, trial % 4, BG_BOTH, off, 0, lat);
    trial++;
  end
  wait_quiet();
  $display("rtx_latency max %0d cycles (%0d resends, %0d over the rule, %0d behind fast-path frames, third ACK %0d to %0d cycles from a host frame's end)",
           rtx_max, rtx_count, rtx_over, fp_ahead, bg_host_lo, bg_host_hi);
  if (rtx_count != trial) fail_now($sformatf("%0d of %0d trials measured", rtx_count, trial));
  final_checks();
endtask

// Timestamp clock as the testbench sees it: tick ts_ref_tick began in cycle
// ts_ref_cycle, give or take ts_ref_err cycles, and a tick is 64 cycles.
localparam int TS_CYCLES = 64;
// Cycles from a tick to the pipeline taking the expiry that falls due on it:
// one sweep of the timer rows and one more cycle (SESSIONS + 1), with no hint
// waiting
localparam int TIMER_BOUND = 65;
localparam int KEEP_T = 12;  // keepalive ticks in the timer part of rtx_hold
localparam int RTO_FIX = 60;  // RTO_MIN = RTO_MAX for the RTO measurement

bit [31:0] ts_ref_tick;
longint    ts_ref_cycle;
int        ts_ref_err;

task automatic ts_phase();
  otoe_reg_op op;
  bit  [31:0] v0;
  longint     lo = -1;
  reg_rd(R_TS_NOW, v0);
  for (int k = 0; k < 400; k++) begin
    longint issued = env.cycle;
    op = env.axil.read(R_TS_NOW);
    `OTOE_WAIT(op.done, 2000, "TS_NOW read")
    if (op.data != v0) begin
      ts_ref_tick  = op.data;
      ts_ref_cycle = lo < 0 ? op.accept_cycle : (lo + env.cycle) / 2;
      ts_ref_err   = lo < 0 ? TS_CYCLES : int'(env.cycle - lo + 1) / 2;
      return;
    end
    lo = issued;
  end
  fail_now("TS_NOW did not move in 400 reads");
endtask

// Rounds down, also for a cycle before the reference, where division would round up
function automatic bit [31:0] tick_at(longint c);
  longint d = c - ts_ref_cycle;
  return ts_ref_tick + 32'((d >= 0 ? d : d - TS_CYCLES + 1) / TS_CYCLES);
endfunction

function automatic longint tick_start(bit [31:0] t);
  return ts_ref_cycle + longint'(int'(t - ts_ref_tick)) * TS_CYCLES;
endfunction

// A pure ACK of session s below its next new byte (a keepalive) whose first
// beat came in the cycles (lo, hi]
function automatic otoe_tx_rec probe_in(int s, longint lo, longint hi);
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.session == s && o.len == 0 && o.flags == TCP_ACK && o.f.present[0] > lo &&
        o.f.present[0] <= hi && seq_lt(o.seq, env.trig.ms[s].wire_nxt))
      return o;
  end
  return null;
endfunction

int keep_probe[int][int];  // session, offset of D from the keepalive tick: probe seen
int keep_lat_max = -1;

// One fast retransmission whose third duplicate ACK ends off cycles after the
// tick at which the session's keepalive falls due. Only a received segment
// re-arms the keepalive, and the second duplicate ACK is the last one before
// the third, so the deadline is KEEP_T ticks after the tick in which the
// second was taken.
task automatic keep_trial(otoe_rng rng, int s, int off);
  otoe_peer_sess ps = env.peer.by_index(s);
  bit            ok;
  bit     [31:0] seq;
  otoe_rx_item   second;
  otoe_rx_item   third;
  longint        tk;
  longint        rl;
  longint        d;
  otoe_tx_rec    r;
  int            lat;
  lossy_burst(rng, s, 6, 1, 0, 0, ok);
  if (!ok) return;
  seq = env.to_peer.picked_seq;
  send_window_ack(ps);
  void'(send_dupack(ps));
  `OTOE_WAIT(env.mac_rx.idle(), 2000, "first duplicate ACK")

  // The second ends mid-tick, so that the tick that takes it is known.
  while (int'((env.cycle - ts_ref_cycle) % TS_CYCLES) != 12) @(negedge clk);
  second = send_dupack(ps);
  `OTOE_WAIT(second.end_cycle >= 0, 2000, "second duplicate ACK")
  tk = tick_start(tick_at(second.end_cycle) + KEEP_T);
  rl = tk + off - DUPACK_BEATS;
  if (rl < env.cycle + 2) begin
    fail_now($sformatf("keepalive trial: release cycle %0d already passed", rl));
    return;
  end
  while (env.cycle < rl - 1) @(negedge clk);
  third = send_dupack(ps);
  flush_dupacks(ps);
  `OTOE_WAIT(third.end_cycle >= 0, 3000, "third duplicate ACK on the receive port")
  d = third.end_cycle;
  `OTOE_WAIT(find_resend(s, seq, 0) != null, 8000,
             $sformatf("keepalive trial: resend of session %0d seq %0d", s, seq))
  r = find_resend(s, seq, 0);
  if (r == null) return;
  if (r.f.present[0] <= d)
    fail_now($sformatf("keepalive trial: session %0d seq %0d resent before the third duplicate ACK", s, seq));
  lat = dr25_rule("keepalive", d, r);
  rtx_count++;
  if (lat > keep_lat_max) keep_lat_max = lat;
  wait_cycles(300);
  keep_probe[s][int'(d - tk)] = probe_in(s, second.end_cycle, d + 300) != null;
  `OTOE_WAIT(trial_idle(), 40000, {"quiet after a keepalive trial:", not_settled()})
endtask

// The expiry reached the pipeline just before a third duplicate ACK when a
// trial with that ACK a few cycles earlier saw no keepalive and this one did.
function automatic bit keep_bracket(int s, output int lo, output int hi);
  int last_none = -1000;
  bit found = 0;
  int seen[int];
  lo = 0;
  hi = 0;
  if (keep_probe.exists(s)) seen = keep_probe[s];
  foreach (seen[o]) begin
    if (!seen[o]) last_none = o;
    else if (o - last_none <= 4 && (!found || o - last_none < hi - lo)) begin
      lo    = last_none;
      hi    = o;
      found = 1;
    end
  end
  return found;
endfunction

// The latency rule with an outcome, a timer expiry and a status read of the
// same session arriving just before the third duplicate ACK, then keepalive
// deadlines placed around the third duplicate ACK by the tick, and the RTO
// resend measured from its expiry tick
task automatic t_rtx_hold();
  otoe_rng rng = new(64'(seed));
  int      lens [4] = '{20, 64, 100, 128};
  int      lat;
  int      trials = 80;
  int      keep_trials = 0;
  int      reached = 0;
  int      rto_lo = 1 << 30;
  int      rto_hi = -(1 << 30);
  int      rto_end_lo = 1 << 30;
  int      rto_end_hi = -(1 << 30);
  bring_up(4);
  for (int i = 0; i < 4; i++) load_template(make_template(rng, i, lens[i], 1 + i % 3));
  reg_wr(R_DACK_TICKS, DACK_TICKS);
  env.loss_mode       = 1;
  env.peer.loss_mode  = 1;
  env.peer.reassemble = 1;
  for (int k = 0; k < trials; k++) rtx_trial(rng, "hold", 4, k % 4, BG_IDLE, 0, 1, lat);
  wait_quiet();
  $display("rtx_hold max %0d cycles (%0d resends, %0d over the rule)", rtx_max, rtx_count, rtx_over);
  $display("rtx_hold: from D, outcome %0d..%0d (%0d within 8 before), delayed ACK sent %0d..%0d (%0d within 24 after), status read accepted %0d..%0d (%0d within 8 before)",
           hook_lo[0], hook_hi[0], hook_near[0], hook_lo[1], hook_hi[1], dack_after, hook_lo[2],
           hook_hi[2], hook_near[2]);
  if (rtx_count != trials) fail_now($sformatf("%0d of %0d trials measured", rtx_count, trials));
  if (hook_near[0] == 0 || hook_near[2] == 0)
    fail_now("no trial had the outcome and the status read within 8 cycles before the third ACK");

  // Keepalive deadlines swept across the third duplicate ACK, 3 cycles apart,
  // on sessions 0 and 1
  // The peer does not answer keepalives here, so sessions 2 and 3 get a
  // message each trial to stay clear of KEEP_PROBES.
  ts_phase();
  reg_wr(R_KEEP_TICKS, KEEP_T);
  for (int off = -24; off <= TIMER_BOUND + 24; off += 3)
    for (int s = 0; s < 2; s++) begin
      host_send(2, random_bytes(rng, 40));
      host_send(3, random_bytes(rng, 40));
      keep_trial(rng, s, off);
      keep_trials++;
    end
  reg_wr(R_KEEP_TICKS, 0);
  for (int s = 0; s < 2; s++) begin
    int    lo;
    int    hi;
    string seen = "";
    int    probes[int];
    if (keep_probe.exists(s)) probes = keep_probe[s];
    foreach (probes[o]) seen = {seen, probes[o] ? "+" : "."};
    if (keep_bracket(s, lo, hi)) begin
      reached++;
      $display("rtx_hold: session %0d keepalive expiry reached the pipeline between third duplicate ACKs %0d and %0d cycles after its tick (timer case of DR-19)",
               s, lo, hi);
    end
    $display("rtx_hold: session %0d keepalive sent per offset from %0d: %s", s, -24, seen);
  end
  $display("rtx_hold: %0d keepalive trials, resend largest %0d cycles, tick phase known to %0d cycles",
           keep_trials, keep_lat_max, ts_ref_err);
  if (reached == 0)
    fail_now("timer case not reached: no keepalive expiry fell between two third duplicate ACKs 4 cycles apart");

  // RTO resend, from the tick at which the expiry falls due to its first beat.
  // With RTO_MIN equal to RTO_MAX the RTO is RTO_FIX ticks, started at the
  // latest in the tick of the original's last beat and at the earliest in
  // the tick of its TSval.
  // A message each first, so that both sessions compute their RTO from the new limits
  reg_wr(R_RTO_MAX, RTO_FIX);
  reg_wr(R_RTO_MIN, RTO_FIX);
  host_send(2, random_bytes(rng, 100));
  host_send(3, random_bytes(rng, 100));
  `OTOE_WAIT(trial_idle(), 40000, {"quiet before the RTO trials:", not_settled()})
  ts_phase();
  for (int k = 0; k < 8; k++) begin
    int            s = 2 + k % 2;
    otoe_peer_sess ps = env.peer.by_index(s);
    bit     [31:0] seq;
    otoe_tx_rec    orig = null;
    otoe_tx_rec    r;
    otoe_seg       g = new();
    longint        early;
    longint        late;
    `OTOE_WAIT(trial_idle(), 40000, {"quiet before an RTO trial:", not_settled()})
    wait_cycles(rng.range(0, TS_CYCLES - 1));
    seq = env.trig.ms[s].wire_nxt;
    env.to_peer.drop_seq_port  = remote_port(s);
    env.to_peer.drop_seq       = seq;
    env.to_peer.drop_seq_times = 1;
    host_send(s, random_bytes(rng, 60 + rng.range(0, 200)));
    `OTOE_WAIT(find_resend(s, seq, 0) != null, 64 * (RTO_FIX + 10) + 20000,
               $sformatf("RTO resend of session %0d seq %0d", s, seq))
    r = find_resend(s, seq, 0);
    foreach (env.tx_hist[i])
    if (env.tx_hist[i].session == s && env.tx_hist[i].seq == seq && !env.tx_hist[i].resend &&
        env.tx_hist[i].len != 0)
      orig = env.tx_hist[i];
    if (r == null || orig == null || !g.parse(orig.f.bytes) || !g.has_ts) begin
      fail_now($sformatf("RTO trial %0d: original or resend not found", k));
      continue;
    end
    early = r.f.present[0] - tick_start(g.tsval + RTO_FIX);
    late  = r.f.present[0] - tick_start(tick_at(orig.f.last_xfer) + RTO_FIX);
    if (early < rto_lo) rto_lo = int'(early);
    if (early > rto_hi) rto_hi = int'(early);
    if (late < rto_end_lo) rto_end_lo = int'(late);
    if (late > rto_end_hi) rto_end_hi = int'(late);
    if (early < -ts_ref_err)
      fail_now($sformatf("RTO trial %0d: resend %0d cycles before the tick of TSval + RTO", k, -early));
    // One tick of slack, because the timer may start at the write-back after the last beat
    if (late > TIMER_BOUND + 16 + TS_CYCLES + ts_ref_err)
      fail_now($sformatf("RTO trial %0d: resend %0d cycles after the expiry tick, bound %0d + 16 and a tick",
                         k, late, TIMER_BOUND));
    `OTOE_WAIT(trial_idle(), 40000, {"quiet after an RTO trial:", not_settled()})
  end
  $display("rtx_hold: RTO resend %0d to %0d cycles after the tick of TSval + RTO, %0d to %0d after the tick of the original's last beat + RTO (RTO %0d ticks of %0d cycles)",
           rto_lo, rto_hi, rto_end_lo, rto_end_hi, RTO_FIX, TS_CYCLES);
  final_checks();
endtask

// A resend held behind fast-path frames while the ACK that covers it arrives,
// then a host abort while a resend waits
task automatic t_rtx_stale();
  otoe_rng       rng = new(64'(seed));
  int            lens                        [4] = '{20, 64, 100, 128};
  int            waited = 0;
  int            spurious = 0;
  int            cases = 10;
  bring_up(4);
  for (int i = 0; i < 4; i++) load_template(make_template(rng, i, lens[i], 1 + i % 3));
  env.loss_mode       = 1;
  env.peer.loss_mode  = 1;
  env.peer.reassemble = 1;

  // covering ACK: the segment was only late, and the peer's cumulative ACK
  // arrives while the resend waits
  for (int c = 0; c < cases; c++) begin
    int            s = c % 2;
    otoe_peer_sess ps = env.peer.by_index(s);
    int            n = 5 + rng.range(0, 2);
    int            lost = rng.range(0, n - 4);
    bit            ok;
    bit     [31:0] seq;
    bit     [31:0] covered;
    longint        rl;
    longint        d = -1;
    longint        a = -1;
    longint        ack_at = -1;
    longint        stop;
    otoe_rx_item   third = null;
    lossy_burst(rng, s, n, lost, 0, 1, ok);
    if (!ok) break;
    seq = env.to_peer.picked_seq;
    send_window_ack(ps);
    void'(send_dupack(ps));
    void'(send_dupack(ps));
    rl   = env.cycle + 40;
    stop = env.cycle + 3000;
    while (env.cycle < stop) begin
      @(negedge clk);
      if (a < 0 || env.cycle < a + 80) burst_step(rng, 4, s);
      else if (env.trig.slots_claimed() == 0) break;
      if (env.cycle == rl) begin
        third = send_dupack(ps);
        flush_dupacks(ps);
      end
      if (third != null && d < 0 && third.end_cycle >= 0) begin
        d      = third.end_cycle;
        ack_at = d + 2 * c;
      end
      if (env.cycle == ack_at) begin
        env.peer.receive(env.to_peer.kept, env.cycle, 1);
        covered = ps.rcv_nxt;
      end
      if (ack_at >= 0 && env.cycle > ack_at && a < 0)
        foreach (env.rx_log[i]) begin
          otoe_seg g = new();
          if (env.rx_log[i].end_cycle < 0 || !g.parse(env.rx_log[i].bytes)) continue;
          if (g.src_port == remote_port(s) && g.ack == covered && g.payload.size() == 0) begin
            a = env.rx_log[i].end_cycle;
            break;
          end
        end
    end
    if (d < 0 || a < 0) begin
      fail_now($sformatf("stale case %0d: third duplicate ACK %0d, covering ACK %0d", c, d, a));
      break;
    end
    wait_cycles(3000);

    // nothing wholly below the covering ACK resent once it has been processed
    foreach (env.resends[i]) begin
      otoe_tx_rec o = env.resends[i];
      if (o.session != s || o.f.present[0] <= d) continue;
      if (!seq_le(o.seq + 32'(o.len), covered)) continue;
      if (o.f.present[0] > a + 16)
        fail_now($sformatf(
                 "stale case %0d: session %0d seq %0d resent %0d cycles after the ACK covering it to %0d (tolerance 16)",
                 c,
                 s,
                 o.seq,
                 o.f.present[0] - a,
                 covered
                 ));
      else spurious++;
    end
    begin
      bit only_fast = 1;
      foreach (env.tx_hist[i]) begin
        otoe_tx_rec o = env.tx_hist[i];
        if (o.f.present[0] > d && o.f.present[0] <= a + 16 &&
            !env.trig.frame_fast.exists(o.f.index))
          only_fast = 0;
      end
      if (only_fast) waited++;
    end
  end

  // host abort while the resend waits behind fast-path frames
  begin
    int            s = 3;
    otoe_peer_sess ps = env.peer.by_index(s);
    int            n = 6;
    bit            ok;
    bit     [31:0] seq;
    bit     [31:0] next_new;
    longint        rl;
    longint        d = -1;
    longint        done_at = -1;
    longint        stop;
    otoe_rx_item   third = null;
    otoe_sq_entry  abort_entry = null;
    otoe_tx_rec    rst = null;
    int            rsts = 0;
    lossy_burst(rng, s, n, 1, 0, 0, ok);
    if (ok) begin
      seq      = env.to_peer.picked_seq;
      next_new = env.trig.ms[s].wire_nxt;
      void'(send_dupack(ps));
      void'(send_dupack(ps));
      rl   = env.cycle + 40;
      stop = env.cycle + 10000;
      while (env.cycle < stop) begin
        @(negedge clk);
        if (done_at < 0 || env.cycle < done_at + 100) burst_step(rng, 3, s);
        else if (env.trig.slots_claimed() == 0) break;
        if (env.cycle == rl) begin
          third = send_dupack(ps);
          flush_dupacks(ps);
        end
        if (third != null && d < 0 && third.end_cycle >= 0) begin
          d = third.end_cycle;
          abort_entry = env.host.submit(OP_ABORT, s, no_bytes);
          abort_entry.exp_status = 0;
          env.aborted[s] = 1;
        end
        if (abort_entry != null && done_at < 0 && abort_entry.completions != 0) done_at = env.cycle;
      end
      if (done_at < 0) fail_now("abort case: ABORT did not complete");
      env.trig.ms[s].established = 0;
      wait_cycles(4000);
      foreach (env.tx_hist[i]) begin
        otoe_tx_rec o = env.tx_hist[i];
        if (o.session != s || o.f.present[0] <= d) continue;
        if (o.flags & TCP_RST) begin
          rsts++;
          if (rst == null) rst = o;
          if (o.seq != next_new)
            fail_now($sformatf("abort case: RST seq %0d, next new byte %0d", o.seq, next_new));
        end else if ((done_at >= 0 && o.f.present[0] > done_at) ||
                     (rst != null && o.f.present[0] > rst.f.present[0]))
          fail_now($sformatf(
                   "abort case: session %0d sent seq %0d len %0d flags %02x at %0d after the abort (completion seen at %0d)",
                   s,
                   o.seq,
                   o.len,
                   o.flags,
                   o.f.present[0],
                   done_at
                   ));
      end
      if (rsts != 1) fail_now($sformatf("abort case: %0d RST frames, expected 1", rsts));
      $display("rtx_stale: ABORT submitted at %0d (third duplicate ACK), completion seen at %0d, RST at %0d",
               d, done_at, rst != null ? rst.f.present[0] : -1);
    end
  end

  wait_quiet();
  $display("rtx_stale: %0d covering-ACK cases, %0d with only fast-path frames from the third duplicate ACK to 16 cycles after the covering ACK, %0d resends within the tolerance",
           cases, waited, spurious);
  if (waited == 0) fail_now("no covering-ACK case held the resend behind fast-path frames");
  final_checks();
endtask
