// Builder hold under a flood of candidate ACKs, and a SYN or RST made ready around a loss-revealing ACK

// A held frame starts when its hold ends, 20 cycles after the last beat of
// the last candidate ACK, and then presents its first beat 3 cycles later, as
// a trigger's frame does on an idle port. That is the first cycle in which no
// candidate ACK ended in the 22 cycles before, as the 64-cycle clause has it.
localparam int FLOOD_HOLD_END = 20;
localparam int FLOOD_START = 3;
localparam int FLOOD_CYCLES = 900;  // length of one flood, from its first frame
localparam int FLOOD_LOSSY = 0;  // NewReno, timestamps
localparam int FLOOD_SACK = 1;  // sends the flood
localparam int FLOOD_MSG = 1448;  // one full segment with timestamps
localparam int FLOOD_PARSE = 5;  // beats of a flood ACK after the one with its ACK number
localparam int FLOOD_EARLY = 40;  // cycles of hold before the first message is ready
localparam int FLOOD_SPREAD = 3;  // largest spread of the timed SEND latency

// A pure ACK of session ps with one D-SACK block just below its ACK number.
// With SACK agreed every such segment is a candidate for the builder hold,
// and it moves neither snd_una nor the scoreboard.
function automatic bytes_t dsack_ack(otoe_peer_sess ps);
  otoe_seg g = env.peer.make(ps, TCP_ACK, env.cycle);
  g.options.push_back(1);
  g.options.push_back(1);
  g.options.push_back(5);
  g.options.push_back(10);
  otoe_put32(g.options, ps.rcv_nxt - 32'd100);
  otoe_put32(g.options, ps.rcv_nxt);
  return g.build();
endfunction

// Four segments of session s, the first lost, and the first two duplicate
// ACKs on the receive port. Returns the lost segment's sequence number, or
// 0 with ok clear.
task automatic hold_loss_setup(otoe_rng rng, int s, string label, output bit [31:0] seq,
                               output bit ok);
  otoe_peer_sess ps = env.peer.by_index(s);
  otoe_rx_item   second;
  ok  = 0;
  seq = 0;
  `OTOE_WAIT(trial_idle(), 40000, {label, ": quiet before the trial:", not_settled()})
  ps.hold_dupacks        = 1;
  ps.dupacks_owed        = 0;
  env.to_peer.pick_port  = remote_port(s);
  env.to_peer.pick_nth   = 0;
  env.to_peer.pick_count = 0;
  env.to_peer.pick_keep  = 0;
  env.to_peer.picked     = 0;
  env.to_peer.kept       = {};
  for (int k = 0; k < 4; k++) host_send(s, random_bytes(rng, 100 + rng.range(0, 200)));
  `OTOE_WAIT(env.to_peer.picked && ps.dupacks_owed >= 3 && env.trig.pending() == 0, 20000,
             $sformatf("%s: three segments after the lost one at the peer", label))
  if (!(env.to_peer.picked && ps.dupacks_owed >= 3)) return;
  seq = env.to_peer.picked_seq;
  send_window_ack(ps);
  void'(send_dupack(ps));
  second = send_dupack(ps);
  `OTOE_WAIT(second.end_cycle >= 0 && env.mac_rx.idle(), 4000,
             $sformatf("%s: first two duplicate ACKs", label))
  wait_cycles(rng.range(0, 10));
  if (find_resend(s, seq, 0) != null) begin
    fail_now($sformatf("%s: session %0d seq %0d resent after two duplicate ACKs", label, s, seq));
    return;
  end
  ok = 1;
endtask

// Every resend of the trial is the expected one
function automatic void hold_only_resend(string label, longint from, int s, bit [31:0] seq);
  foreach (env.resends[i]) begin
    otoe_tx_rec o = env.resends[i];
    if (o.f.present[0] > from && !(o.session == s && o.seq == seq))
      fail_now($sformatf("%s: unexpected resend of session %0d seq %0d at %0d", label, o.session,
                         o.seq, o.f.present[0]));
  end
endfunction

// Figures of hold_flood
int flood_trials = 0;
int flood_behind = 0;  // resends behind a builder frame that started after their ACK
int flood_idle_max = 0;  // longest idle run with a ready message waiting, under the hold
int flood_after_lo = 1 << 30;  // first SEND frame from the last candidate ACK before it
int flood_after_hi = -(1 << 30);
int flood_in_hold = 0;  // SEND frames started while a candidate ACK's hold was up
int flood_first_lo[2] = '{1 << 30, 1 << 30};  // first SEND frame from the first flood ACK
int flood_first_hi[2] = '{-(1 << 30), -(1 << 30)};
int flood_lat = 0;  // cycles from a 1,448-byte SEND's submission to its first beat, idle port
int flood_lat_lo = 0;
int flood_lat_hi = 0;
string flood_hits = "";

// Whether a received frame may hold the builder. Every segment of the lossy
// and the flood session counts, and for the others a pure ACK that does not
// advance the ACK number. Counting too many only lengthens the allowed wait.
function automatic bit flood_candidate(otoe_rx_item it, ref bit [31:0] last_ack[int]);
  otoe_seg g = new();
  int      s;
  if (it.bad || !g.parse(it.bytes)) return 0;
  s = int'(g.src_port) - int'(remote_port(0));
  if (s == FLOOD_LOSSY || s == FLOOD_SACK) return 1;
  if (g.payload.size() != 0 || g.sack_blocks != 0) return g.sack_blocks != 0;
  if (!last_ack.exists(s)) return 0;
  if (g.ack - last_ack[s] < 32'h8000_0000 && g.ack != last_ack[s]) begin
    last_ack[s] = g.ack;
    return 0;
  end
  return 1;
endfunction

// One trial. Four 1,448-byte SENDs of sessions 2 and 3 are submitted either
// (early set) so that the first is ready FLOOD_EARLY cycles after the flood's
// hold has started, or once the first flood ACK has ended. The flood's ACKs
// end 22 cycles apart or closer, so the SENDs wait for the flood to end. The
// third duplicate ACK of the lossy session is aimed to end x cycles after
// the first flood ACK's last beat, and the flood goes on for FLOOD_CYCLES.
// The host's polls are held during the flood, so that each submission
// reaches the engine at once.
task automatic flood_trial(otoe_rng rng, int x, bit early);
  otoe_peer_sess ps = env.peer.by_index(FLOOD_LOSSY);
  otoe_peer_sess fs = env.peer.by_index(FLOOD_SACK);
  int            beats = DUPACK_BEATS;
  int            flood_beats = frame_beats(dsack_ack(fs));
  string         label = $sformatf("flood, SENDs %s, ACK at +%0d", early ? "early" : "late", x);
  bit            ok;
  bit     [31:0] seq;
  longint        t0;
  longint        sub_at;
  longint        f0 = -1;
  longint        rl;
  longint        d;
  longint        stop;
  longint        idle_run = 0;
  otoe_rx_item   first = null;
  otoe_rx_item   third = null;
  otoe_rx_item   sent[$];
  otoe_rx_item   last_seen = null;
  otoe_rx_item   cur_seen = null;
  bit            cur_hold = 0;
  bit     [31:0] last_ack[int];
  longint        cand_ends[$];
  otoe_sq_entry  msgs[$];
  longint        ready[$];
  otoe_tx_rec    r;
  otoe_tx_rec    b;
  string         starts = "";
  longint        first_start = -1;
  int            started = 0;
  bit            late_seen = 0;

  hold_loss_setup(rng, FLOOD_LOSSY, label, seq, ok);
  if (!ok) return;
  for (int s = 2; s < 4; s++) last_ack[s] = env.peer.by_index(s).rcv_nxt;

  // The hold of the second duplicate ACK ends first, so that the flood's
  // own hold starts with its first ACK.
  env.host.hold_polls();
  wait_cycles(30);
  t0     = env.cycle;
  sub_at = early ? t0 : -1;
  if (early) begin
    for (int k = 0; k < 4; k++) begin
      otoe_sq_entry e = env.host.submit(OP_SEND, 2 + k % 2, random_bytes(rng, FLOOD_MSG));
      e.exp_status = 0;
      msgs.push_back(e);
      ready.push_back(t0 + flood_lat);
    end
    wait_cycles(flood_lat - FLOOD_EARLY);
  end
  first = env.mac_rx.send_item(dsack_ack(fs), 0, "dupack");
  sent.push_back(first);
  rl    = env.cycle + 1 + flood_beats + x - beats;
  stop  = env.cycle + FLOOD_CYCLES;
  while ((env.cycle < stop || third == null || started < msgs.size()) && env.cycle < stop + 5000) begin
    int     ready_n = 0;
    bit     idle;
    longint due;
    @(negedge clk);
    if (f0 < 0 && first.end_cycle >= 0) begin
      f0 = first.end_cycle;
      if (!early) begin
        sub_at = env.cycle;
        for (int k = 0; k < 4; k++) begin
          otoe_sq_entry e = env.host.submit(OP_SEND, 2 + k % 2, random_bytes(rng, FLOOD_MSG));
          e.exp_status = 0;
          msgs.push_back(e);
          ready.push_back(env.cycle + flood_lat);
        end
      end
    end
    if (env.cycle == rl - 1) begin
      third = send_next(env.peer.owed_dupack(ps, env.cycle), "dupack");
      sent.push_back(third);
      flush_dupacks(ps);
    end
    if (env.cycle < stop && env.mac_rx.queue.size() == 0 && env.mac_rx.cur == null &&
        (third != null || env.cycle <= rl - 1 - flood_beats))
      sent.push_back(env.mac_rx.send_item(dsack_ack(fs), 0, "dupack"));

    // frames on the receive port that may hold the builder
    if (env.mac_rx.last_done != null && env.mac_rx.last_done != last_seen) begin
      last_seen = env.mac_rx.last_done;
      if (flood_candidate(last_seen, last_ack)) cand_ends.push_back(last_seen.end_cycle);
    end
    if (env.mac_rx.cur != cur_seen) begin
      bit [31:0] scratch[int] = last_ack;
      cur_seen = env.mac_rx.cur;
      cur_hold = cur_seen != null && flood_candidate(cur_seen, scratch);
    end

    foreach (ready[i]) if (env.cycle >= ready[i]) ready_n++;
    started = 0;
    foreach (env.tx_hist[i]) begin
      otoe_tx_rec o = env.tx_hist[i];
      if (o.f.present[0] > t0 && (o.session == 2 || o.session == 3) && o.len != 0 && !o.resend)
        started++;
    end
    idle = !env.mac_tx.busy() && env.mac_tx.last_end != env.cycle;
    if (idle && ready_n > started) idle_run++;
    else idle_run = 0;
    if (idle_run > flood_idle_max) flood_idle_max = int'(idle_run);

    // First SEND frame once the hold has ended. It is due by the latest of
    // its ready cycle on an idle port, the end of the hold plus the start,
    // and 3 cycles after the last beat of the frame before it.
    if (started == 0 && msgs.size() != 0 && !cur_hold && !late_seen &&
        env.cycle >= sub_at + flood_lat_lo) begin
      due = sub_at + flood_lat_hi;
      if (cand_ends.size() != 0 && cand_ends[$] + FLOOD_HOLD_END + FLOOD_START > due)
        due = cand_ends[$] + FLOOD_HOLD_END + FLOOD_START;
      if (env.mac_tx.last_end + FLOOD_START > due) due = env.mac_tx.last_end + FLOOD_START;
      if (idle && env.cycle >= due) begin
        late_seen = 1;
        fail_now($sformatf("%s: no SEND frame by cycle %0d, %0d cycles after the last candidate ACK's last beat at %0d",
                           label, env.cycle, env.cycle - (cand_ends.size() != 0 ? cand_ends[$] : f0),
                           cand_ends.size() != 0 ? cand_ends[$] : f0));
      end
    end
  end
  if (started < msgs.size())
    fail_now($sformatf("%s: %0d of %0d SEND frames started %0d cycles after the flood",
                       label, started, msgs.size(), env.cycle - stop));
  env.host.release_polls(env.cycle);
  `OTOE_WAIT(third.end_cycle >= 0, 3000, $sformatf("%s: third duplicate ACK", label))
  d = third.end_cycle;

  // the resend against the rule
  `OTOE_WAIT(find_resend(FLOOD_LOSSY, seq, 0) != null, 8000,
             $sformatf("%s: resend of session %0d seq %0d", label, FLOOD_LOSSY, seq))
  r = find_resend(FLOOD_LOSSY, seq, 0);
  if (r == null) return;
  if (r.f.present[0] <= d) begin
    fail_now($sformatf("%s: session %0d seq %0d resent at %0d, before the third duplicate ACK ended at %0d",
                       label, FLOOD_LOSSY, seq, r.f.present[0], d));
    return;
  end
  b = builder_in(d, r.f.present[0]);
  if (b != null) begin
    flood_behind++;
    flood_hits = {flood_hits, $sformatf(" %s+%0d:+%0d", early ? "early" : "late", x, b.f.present[0] - d)};
  end
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.f.present[0] > t0 && (o.session == 2 || o.session == 3) && o.len != 0 && !o.resend) begin
      if (first_start < 0) first_start = o.f.present[0];
      starts = {starts, $sformatf(" %0d", o.f.present[0] - f0)};
      foreach (sent[j])
      if (sent[j].end_cycle >= 0 && o.f.present[0] > sent[j].end_cycle &&
          o.f.present[0] <= sent[j].end_cycle + FLOOD_HOLD_END) begin
        flood_in_hold++;
        fail_now($sformatf("%s: SEND frame of session %0d started %0d cycles after a candidate ACK's last beat, under its hold",
                           label, o.session, o.f.present[0] - sent[j].end_cycle));
        break;
      end
    end
  end
  if (first_start >= 0) begin
    longint last_end = -1;
    foreach (cand_ends[i]) if (cand_ends[i] < first_start) last_end = cand_ends[i];
    if (last_end >= 0) begin
      int k = int'(first_start - last_end);
      if (k < flood_after_lo) flood_after_lo = k;
      if (k > flood_after_hi) flood_after_hi = k;
    end
  end
  if (first_start >= 0) begin
    int k = int'(first_start - f0);
    if (k < flood_first_lo[early]) flood_first_lo[early] = k;
    if (k > flood_first_hi[early]) flood_first_hi[early] = k;
    // The hold starts at the latest with the first flood ACK's last beat
    // and at the earliest when its ACK number is in, FLOOD_PARSE beats before it.
    if (k < 64 - FLOOD_PARSE)
      fail_now($sformatf("%s: a SEND's frame started %0d cycles after the first flood ACK, under the hold",
                         label, k));
  end
  $display("hold_flood: %s, SENDs submitted at %0d, ACK ended at +%0d, resend at +%0d, SEND frames started at%s (cycles from the first flood ACK's last beat at %0d)%s",
           label, sub_at - f0, d - f0, r.f.present[0] - f0, starts, f0,
           b != null ? $sformatf(", resend behind the frame of session %0d started %0d cycles after the ACK",
                                 b.session, b.f.present[0] - d) : "");
  void'(dr25_rule(label, d, r));
  flood_trials++;

  // the held messages after the flood
  `OTOE_WAIT(trial_idle(), 40000, {label, ": quiet after the flood:", not_settled()})
  foreach (msgs[i])
  if (msgs[i].completions == 0) fail_now($sformatf("%s: message %0d never fetched", label, i));
  hold_only_resend(label, t0, FLOOD_LOSSY, seq);
  env.watch.points = {};
endtask

// A 1,448-byte SEND of session 2 or 3 on an idle port, polls held
task automatic flood_time_send(otoe_rng rng, int s, output int lat);
  longint at;
  lat = -1;
  `OTOE_WAIT(trial_idle(), 40000, {"quiet before a timed SEND:", not_settled()})
  env.host.hold_polls();
  wait_cycles(20);
  at = env.cycle;
  host_send(s, random_bytes(rng, FLOOD_MSG));
  `OTOE_WAIT(env.tx_hist.size() != 0 && env.tx_hist[$].session == s &&
             env.tx_hist[$].len == FLOOD_MSG && env.tx_hist[$].f.present[0] > at, 4000,
             "frame of the timed SEND")
  env.host.release_polls(env.cycle);
  if (env.tx_hist.size() != 0 && env.tx_hist[$].session == s && env.tx_hist[$].f.present[0] > at)
    lat = int'(env.tx_hist[$].f.present[0] - at);
endtask

// The flood trials: the third duplicate ACK swept across the 64th cycle of
// the hold with a message waiting, across the cycle in which a message
// submitted after the first flood ACK becomes ready, and further into the
// flood. Host memory answers with a fixed latency, so that a message is
// ready at the same time in every trial.
task automatic t_hold_flood();
  otoe_rng rng = new(64'(seed));
  int      planned = 0;
  int      lo = 1 << 30;
  int      hi = -(1 << 30);
  int      total = 0;
  env.mac_tx.ready_pct = 100;
  env.mem.lat_min      = 10;
  env.mem.lat_max      = 10;
  env.mem.ready_pct    = 100;
  timing_up(4, 1 << FLOOD_SACK, 'b1111);
  timing_loss_mode();
  reg_wr(R_RTO_MIN, 400);
  if (!env.peer.by_index(FLOOD_SACK).sack_on) fail_now("flood session without SACK");
  host_send(FLOOD_SACK, random_bytes(rng, 300));
  wait_quiet();
  for (int k = 0; k < 4; k++) begin
    int lat;
    flood_time_send(rng, 2 + k % 2, lat);
    if (lat < lo) lo = lat;
    if (lat > hi) hi = lat;
    total += lat;
  end
  flood_lat    = (total + 2) / 4;
  flood_lat_lo = lo;
  flood_lat_hi = hi;
  $display("hold_flood: a 1,448-byte SEND's frame starts %0d to %0d cycles after its submission on an idle port",
           lo, hi);
  if (lo < FLOOD_EARLY + 20 || hi - lo > FLOOD_SPREAD) begin
    fail_now($sformatf("SEND latency %0d to %0d cycles, so the messages cannot be aimed at the hold", lo, hi));
    final_checks();
    return;
  end

  for (int x = 50; x <= 80; x++) begin
    flood_trial(rng, x, 1);
    planned++;
  end
  for (int x = flood_lat - 12; x <= flood_lat + 3; x++) begin
    flood_trial(rng, x, 0);
    planned++;
  end
  for (int x = 100; x <= 400; x += 20) begin
    flood_trial(rng, x, 0);
    planned++;
  end
  wait_quiet(100000);
  $display("hold_flood: %0d of %0d trials measured, largest %0d cycles against a bound of %0d, %0d over the rule, first SEND frame %0d to %0d cycles after the first flood ACK with the SENDs early and %0d to %0d with them late",
           flood_trials, planned, dr25_max, dr25_max_bound, dr25_over, flood_first_lo[1],
           flood_first_hi[1], flood_first_lo[0], flood_first_hi[0]);
  $display("hold_flood: first SEND frame %0d to %0d cycles after the last candidate ACK's last beat before it, due by %0d, %0d SEND frames under a hold, longest idle run with a ready message waiting %0d cycles",
           flood_after_lo, flood_after_hi, FLOOD_HOLD_END + FLOOD_START, flood_in_hold, flood_idle_max);
  $display("hold_flood: %0d resends behind a SEND frame that started after their ACK (SENDs+ACK offset:first beat of that frame from the ACK)%s",
           flood_behind, flood_hits);
  if (flood_trials != planned) fail_now($sformatf("%0d of %0d trials measured", flood_trials, planned));
  final_checks();
endtask

// Sessions of hold_syn_rst: 0 (timestamps) and 1 (none) lose segments,
// SYN_FIRST on are opened in the trials, RST_FIRST on are opened at the start
// and aborted in the trials, and the last two time the ABORT.
localparam int SR_OFF_LO = -6;
localparam int SR_OFF_HI = 5;
localparam int SR_TRIALS = 2 * (SR_OFF_HI - SR_OFF_LO + 1);
localparam int SYN_FIRST = 2;
localparam int RST_FIRST = SYN_FIRST + SR_TRIALS;
localparam int SR_CAL = RST_FIRST + SR_TRIALS;
localparam int SR_SESSIONS = SR_CAL + 2;
localparam int SR_SPREAD = 3;  // largest spread of the timed latencies

int sr_syn_lat = 0;  // cycles from the submission to the frame's first beat, idle port
int sr_rst_lat = 0;
int sr_lat_lo[2] = '{1 << 30, 1 << 30};
int sr_lat_hi[2] = '{-(1 << 30), -(1 << 30)};
int sr_ahead[2] = '{0, 0};  // trials whose SYN or RST started after the ACK and before the resend
int sr_measured = 0;
string sr_seen[2] = '{"", ""};

// First frame of session s with one of the flags whose first beat came after cycle "after"
function automatic otoe_tx_rec flag_frame(int s, bit [7:0] flags, longint after);
  foreach (env.tx_hist[i])
  if (env.tx_hist[i].session == s && (env.tx_hist[i].flags & flags) && env.tx_hist[i].f.present[0] > after)
    return env.tx_hist[i];
  return null;
endfunction

function automatic void sr_note_lat(int k, int lat);
  if (lat < sr_lat_lo[k]) sr_lat_lo[k] = lat;
  if (lat > sr_lat_hi[k]) sr_lat_hi[k] = lat;
endfunction

// OPEN of session s on an idle port. Returns the cycles from the submission
// to the SYN's first beat.
task automatic sr_open(int s, output int lat);
  otoe_sq_entry  e;
  otoe_peer_sess ps = env.peer.by_index(s);
  longint        at;
  otoe_tx_rec    syn;
  lat = -1;
  `OTOE_WAIT(trial_idle(), 40000, {"quiet before an OPEN:", not_settled()})
  env.host.hold_polls();
  wait_cycles(20);
  at = env.cycle;
  e  = env.host.submit(OP_OPEN, s, no_bytes, scale_iss(s));
  e.exp_status = 0;
  `OTOE_WAIT(flag_frame(s, TCP_SYN, at) != null, 4000, $sformatf("SYN of session %0d", s))
  env.host.release_polls(env.cycle);
  `OTOE_WAIT(has_event(s, 1) && ps.state == PEER_ESTABLISHED, 20000,
             $sformatf("ESTABLISHED event of session %0d", s))
  syn = flag_frame(s, TCP_SYN, at);
  if (syn == null) begin
    fail_now($sformatf("no SYN of session %0d", s));
    return;
  end
  lat = int'(syn.f.present[0] - at);
  env.trig.ms[s].established = 1;
  env.trig.ms[s].iss         = scale_iss(s);
  env.watch.get(s).sack      = ps.sack_on;
  env.watch.get(s).mss       = ps.ts_on ? SEG : 1460;
endtask

task automatic sr_up();
  int lat;
  int total = 0;
  int n = 0;
  reset_engine();
  init_port(7);
  init_rings(8, 16);
  for (int s = 0; s < SR_SESSIONS; s++) begin
    otoe_peer_sess ps;
    config_session(s, 1460, 0, 0, 0, 0, 2048, 7, s == 1 ? 'h60 : 'h70);
    ps = env.peer.by_index(s);
    ps.sack_offer = 0;
    ps.rcv_wnd    = 65535 << 4;
  end

  // OPENs timed on an idle port: the lossy sessions, the RST sessions and
  // the two that time the ABORT
  for (int s = 0; s < SR_SESSIONS; s++) begin
    if (s >= SYN_FIRST && s < RST_FIRST) continue;
    sr_open(s, lat);
    if (lat < 0) return;
    sr_note_lat(0, lat);
    total += lat;
    n++;
  end
  sr_syn_lat = (total + n / 2) / n;

  // ABORT to RST on an idle port
  total = 0;
  for (int s = SR_CAL; s < SR_CAL + 2; s++) begin
    otoe_sq_entry e;
    otoe_tx_rec   rst;
    longint       at;
    `OTOE_WAIT(trial_idle(), 40000, {"quiet before an ABORT:", not_settled()})
    env.host.hold_polls();
    wait_cycles(20);
    at = env.cycle;
    e  = env.host.submit(OP_ABORT, s, no_bytes);
    e.exp_status = 0;
    env.aborted[s] = 1;
    `OTOE_WAIT(flag_frame(s, TCP_RST, at) != null, 4000, $sformatf("RST of session %0d", s))
    env.host.release_polls(env.cycle);
    `OTOE_WAIT(e.completions != 0, 4000, $sformatf("ABORT completion of session %0d", s))
    env.trig.ms[s].established = 0;
    rst = flag_frame(s, TCP_RST, at);
    if (rst == null) return;
    sr_note_lat(1, int'(rst.f.present[0] - at));
    total += int'(rst.f.present[0] - at);
  end
  sr_rst_lat = (total + 1) / 2;
  $display("hold_syn_rst: OPEN to SYN %0d to %0d cycles (mean %0d), ABORT to RST %0d to %0d (mean %0d), idle port",
           sr_lat_lo[0], sr_lat_hi[0], sr_syn_lat, sr_lat_lo[1], sr_lat_hi[1], sr_rst_lat);
  // The offsets mean something only when the submission latency is steady
  for (int k = 0; k < 2; k++)
  if (sr_lat_hi[k] - sr_lat_lo[k] > SR_SPREAD)
    fail_now($sformatf("%s latency spread %0d cycles, more than %0d, so the offsets cannot be aimed",
                       k ? "ABORT to RST" : "OPEN to SYN", sr_lat_hi[k] - sr_lat_lo[k], SR_SPREAD));
endtask

// One trial: the third duplicate ACK of session s ends in cycle D, and an OPEN
// (rst clear) or an ABORT (rst set) of session x is submitted so that on an
// idle port its SYN or RST would start in cycle D + off.
task automatic sr_trial(otoe_rng rng, int s, bit rst, int x, int off);
  otoe_peer_sess ps = env.peer.by_index(s);
  otoe_peer_sess xs = env.peer.by_index(x);
  int            beats = ps.ts_on ? DUPACK_BEATS : 8;
  string         label = $sformatf("%s of session %0d at offset %0d, %0d-byte ACK",
                                   rst ? "RST" : "SYN", x, off, ps.ts_on ? 66 : 54);
  bit            ok;
  bit     [31:0] seq;
  bit     [31:0] next_new = 0;
  longint        rl;
  longint        sub_at;
  longint        d;
  otoe_rx_item   third = null;
  otoe_sq_entry  e = null;
  otoe_tx_rec    r;
  otoe_tx_rec    c;
  int            n;

  hold_loss_setup(rng, s, label, seq, ok);
  if (!ok) return;
  if (rst) next_new = env.trig.ms[x].wire_nxt;

  // Polls held, so that the submission reaches the engine at once
  env.host.hold_polls();
  rl     = env.cycle + 40 + (rst ? sr_rst_lat : sr_syn_lat);
  sub_at = rl + beats + off - (rst ? sr_rst_lat : sr_syn_lat);
  while (env.cycle < rl - 1 || env.cycle < sub_at) begin
    @(negedge clk);
    if (env.cycle == sub_at) begin
      e = env.host.submit(rst ? OP_ABORT : OP_OPEN, x, no_bytes, rst ? 32'h0 : scale_iss(x));
      e.exp_status = 0;
      if (rst) env.aborted[x] = 1;
    end
    if (env.cycle == rl - 1) begin
      third = send_next(env.peer.owed_dupack(ps, env.cycle), "dupack");
      flush_dupacks(ps);
    end
  end
  `OTOE_WAIT(third.end_cycle >= 0, 3000, $sformatf("%s: third duplicate ACK", label))
  d = third.end_cycle;
  `OTOE_WAIT(find_resend(s, seq, 0) != null && flag_frame(x, rst ? TCP_RST : TCP_SYN, sub_at) != null,
             8000, $sformatf("%s: resend of session %0d seq %0d and the %s", label, s, seq,
                             rst ? "RST" : "SYN"))
  env.host.release_polls(env.cycle);
  r = find_resend(s, seq, 0);
  c = flag_frame(x, rst ? TCP_RST : TCP_SYN, sub_at);
  if (r == null || c == null) return;
  if (r.f.present[0] <= d) begin
    fail_now($sformatf("%s: session %0d seq %0d resent at %0d, before the third duplicate ACK ended at %0d",
                       label, s, seq, r.f.present[0], d));
    return;
  end
  if (c.f.present[0] > d && c.f.present[0] < r.f.present[0]) begin
    sr_ahead[rst]++;
    sr_seen[rst] = {sr_seen[rst], $sformatf(" %0d:+%0d", off, c.f.present[0] - d)};
  end
  $display("hold_syn_rst: %s, submitted %0d cycles before the ACK's last beat, first beat at %0d from it (%0d if the port had been idle), resend at %0d",
           label, d - sub_at, c.f.present[0] - d, sub_at + (rst ? sr_rst_lat : sr_syn_lat) - d,
           r.f.present[0] - d);
  void'(dr25_rule(label, d, r));
  sr_measured++;

  // the connection goes on
  if (rst) begin
    `OTOE_WAIT(e.completions != 0, 4000, $sformatf("%s: ABORT completion", label))
    env.trig.ms[x].established = 0;
    n = 0;
    foreach (env.tx_hist[i]) begin
      otoe_tx_rec o = env.tx_hist[i];
      if (o.session != x || o.f.present[0] <= sub_at) continue;
      if (o.flags & TCP_RST) begin
        n++;
        if (o.seq != next_new)
          fail_now($sformatf("%s: RST seq %0d, next new byte %0d", label, o.seq, next_new));
      end else
        fail_now($sformatf("%s: session %0d sent flags %02x after the ABORT", label, x, o.flags));
    end
    if (n != 1) fail_now($sformatf("%s: %0d RST frames, expected 1", label, n));
  end else begin
    `OTOE_WAIT(has_event(x, 1) && xs.state == PEER_ESTABLISHED, 20000,
               $sformatf("%s: ESTABLISHED event of session %0d", label, x))
    if (xs.irs != scale_iss(x))
      fail_now($sformatf("%s: SYN seq %0d, ISS %0d", label, xs.irs, scale_iss(x)));
    env.trig.ms[x].established = 1;
    env.trig.ms[x].iss         = scale_iss(x);
    env.watch.get(x).sack      = xs.sack_on;
    env.watch.get(x).mss       = xs.ts_on ? SEG : 1460;
    host_send(x, random_bytes(rng, 200 + rng.range(0, 800)));
  end
  `OTOE_WAIT(trial_idle(), 40000, {label, ": quiet after the trial:", not_settled()})
  hold_only_resend(label, sub_at < rl ? sub_at : rl, s, seq);
  env.watch.points = {};
endtask

// SYN and RST trials, each offset with a 66-byte and a 54-byte ACK
task automatic t_hold_syn_rst();
  otoe_rng rng = new(64'(seed));
  int      k = 0;
  env.mac_tx.ready_pct = 100;
  env.mem.lat_min      = 10;
  env.mem.lat_max      = 10;
  env.mem.ready_pct    = 100;
  sr_up();
  timing_loss_mode();
  reg_wr(R_RTO_MIN, 400);
  for (int rst = 0; rst < 2; rst++) begin
    k = 0;
    for (int off = SR_OFF_LO; off <= SR_OFF_HI; off++)
      for (int s = 0; s < 2; s++) begin
        sr_trial(rng, s, rst, (rst ? RST_FIRST : SYN_FIRST) + k, off);
        k++;
      end
  end
  wait_quiet(100000);
  $display("hold_syn_rst: %0d of %0d trials measured, largest %0d cycles against a bound of %0d, %0d over the rule; SYN after the ACK and ahead of the resend in %0d trials (offset:first beat from the ACK)%s; RST in %0d%s",
           sr_measured, 2 * SR_TRIALS, dr25_max, dr25_max_bound, dr25_over, sr_ahead[0],
           sr_seen[0], sr_ahead[1], sr_seen[1]);
  if (sr_measured != 2 * SR_TRIALS)
    fail_now($sformatf("%0d of %0d trials measured", sr_measured, 2 * SR_TRIALS));
  final_checks();
endtask
