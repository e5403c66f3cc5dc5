// Which duplicate ACKs count: late and old duplicates against exact copies

localparam int ORDER_SEGS = 8;  // segments of a lossy burst, the second one lost
localparam int ORDER_QUIET = 200;  // cycles without a resend after an ACK that must not count
localparam int ORDER_LATE = 600;  // cycles after which a resend counts as missing

typedef struct {
  bit [31:0] drops;
  bit [31:0] dups;
  bit [31:0] rtx;
} otoe_order_cnt;

int order_trials = 0;
int order_measured = 0;
int order_lat_max = -1;

task automatic order_read(int s, output otoe_order_cnt c);
  int state;
  read_state(s, state);
  reg_rd(R_SESS_ST_DROPS, c.drops);
  reg_rd(R_SESS_ST_DUP_ACKS, c.dups);
  reg_rd(R_SESS_ST_RETRANSMITS, c.rtx);
endtask

function automatic string order_delta(otoe_order_cnt a, otoe_order_cnt b);
  return $sformatf("DROPS +%0d, DUP_ACKS +%0d, RETRANSMITS +%0d", int'(b.drops - a.drops),
                   int'(b.dups - a.dups), int'(b.rtx - a.rtx));
endfunction

// Compares the counter changes since a with the expected ones.
task automatic order_check(string label, string when, int s, otoe_order_cnt a, int drops, int dups,
                           int rtx, output otoe_order_cnt b);
  order_read(s, b);
  if (int'(b.drops - a.drops) != drops || int'(b.dups - a.dups) != dups ||
      int'(b.rtx - a.rtx) != rtx)
    fail_now($sformatf("%s, %s, read at cycle %0d: %s, expected DROPS +%0d, DUP_ACKS +%0d, RETRANSMITS +%0d",
                       label, when, env.cycle, order_delta(a, b), drops, dups, rtx));
endtask

// The lost segment of s on the transmit port right now
function automatic bit order_resending(int s, bit [31:0] seq);
  otoe_tx_frame f = env.mac_tx.cur;
  return f != null && f.bytes.size() >= 42 && session_of_cur(f) == s &&
      {f.bytes[38], f.bytes[39], f.bytes[40], f.bytes[41]} == seq;
endfunction

function automatic bit order_resent(int s, bit [31:0] seq, longint after);
  return find_resend(s, seq, after) != null || order_resending(s, seq);
endfunction

function automatic bit [31:0] order_tsval(bytes_t f);
  otoe_seg g = new();
  void'(g.parse(f));
  return g.tsval;
endfunction

// Pure ACKs of s first presented in the cycles (lo, hi]
function automatic string order_acks(int s, longint lo, longint hi, output int n);
  string t = "";
  n = 0;
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.session == s && o.len == 0 && !(o.flags & (TCP_SYN | TCP_FIN | TCP_RST)) &&
        o.f.present[0] > lo && o.f.present[0] <= hi) begin
      n++;
      t = {t, $sformatf(" %0d", o.f.present[0])};
    end
  end
  return n == 0 ? " none" : t;
endfunction

// Two frames on the receive port with gap idle cycles between them. Returns
// the second frame's item once its last beat has transferred.
task automatic order_pair(string label, bytes_t first, bytes_t second, int gap,
                          output otoe_rx_item a, output otoe_rx_item b);
  int idle;
  `OTOE_WAIT(env.mac_rx.idle(), 2000, {label, ": receive port idle"})
  env.mac_rx.gap_fixed = gap;
  a = env.mac_rx.send_item(first, 0, "dupack");
  b = env.mac_rx.send_item(second, 0, "dupack");
  `OTOE_WAIT(b.end_cycle >= 0, 2000, {label, ": pair on the receive port"})
  env.mac_rx.gap_fixed = -1;
  idle = int'(b.end_cycle - frame_beats(b.bytes) - a.end_cycle);
  if (idle != gap)
    fail_now($sformatf("%s: the second frame started %0d idle cycles after the first, %0d wanted",
                       label, idle, gap));
endtask

// A lossy burst on session s that leaves the peer owing its duplicate ACKs,
// on idle ports and with the peer's window already known to the engine. With
// ack_lost the channel also loses the peer's ACK of the first segment, so
// that the first duplicate ACK the peer sends moves snd_una.
task automatic order_burst(otoe_rng rng, int s, string label, bit ack_lost, output bit [31:0] seq,
                           output bit ok);
  otoe_peer_sess ps = env.peer.by_index(s);
  `OTOE_WAIT(trial_idle() && rx_all_delivered() && !env.watch.get(s).in_recovery, 40000,
             {label, ": quiet before the trial:", not_settled()})
  env.watch.points = {};
  env.to_engine.drop_next = ack_lost;
  fixed_burst(rng, s, ORDER_SEGS, 1, 200 + rng.range(0, 120), 0);
  if (env.to_engine.drop_next != 0) begin
    fail_now($sformatf("%s: test bug, the ACK of the first segment was not lost", label));
    env.to_engine.drop_next = 0;
  end
  seq = env.to_peer.picked_seq;
  ok  = env.to_peer.picked && ps.dupacks_owed >= ORDER_SEGS - 2;
  send_window_ack(ps);
  `OTOE_WAIT(env.mac_rx.idle() && env.to_engine.items.size() == 0 && !env.mac_tx.busy() &&
             env.trig.pending() == 0, 4000, {label, ": ports idle after the burst"})
  if (order_resent(s, seq, 0)) begin
    fail_now($sformatf("%s: seq %0d resent before any duplicate ACK", label, seq));
    ok = 0;
  end
endtask

// Waits for the resend of seq after the ACK that ended in cycle d and
// measures it against the Retransmission timing rule.
task automatic order_measure(string label, int s, bit [31:0] seq, longint d, output otoe_tx_rec r);
  longint stop = env.cycle + ORDER_LATE;
  r = find_resend(s, seq, 0);
  while (r == null && env.cycle < stop) begin
    @(negedge clk);
    r = find_resend(s, seq, 0);
  end
  if (r == null) begin
    fail_now($sformatf("%s: no resend of seq %0d within %0d cycles of the ACK that ended at cycle %0d, expected within 16",
                       label, seq, ORDER_LATE, d));
    return;
  end
  if (r.f.present[0] <= d) begin
    fail_now($sformatf("%s: seq %0d resent at cycle %0d, before the ACK that ended at cycle %0d",
                       label, seq, r.f.present[0], d));
    return;
  end
  begin
    int lat = dr25_rule(label, d, r);
    order_measured++;
    if (lat > order_lat_max) order_lat_max = lat;
  end
endtask

// One more duplicate ACK when the resend did not come, so that the trial
// ends without waiting for the RTO.
task automatic order_rescue(string label, int s, bit [31:0] seq);
  otoe_peer_sess ps = env.peer.by_index(s);
  otoe_rx_item   extra = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
  otoe_tx_rec    r;
  `OTOE_WAIT(extra.end_cycle >= 0, 2000, {label, ": extra duplicate ACK"})
  `OTOE_WAIT(find_resend(s, seq, 0) != null, 4000, {label, ": resend after an extra duplicate ACK"})
  r = find_resend(s, seq, 0);
  if (r != null)
    $display("dupack_order: %s: extra duplicate ACK ended at %0d, resend %0d cycles after it", label,
             extra.end_cycle, r.f.present[0] - extra.end_cycle);
endtask

task automatic order_end(int s);
  otoe_peer_sess ps = env.peer.by_index(s);
  ps.hold_dupacks = 0;
  ps.dupacks_owed = 0;
  `OTOE_WAIT(trial_idle() && rx_all_delivered(), 40000, {"recovery after a trial:", not_settled()})
  env.watch.points = {};
endtask

// Case 1: D1 (t1) and D2 (t3) delivered, then the ACK built between them
// (t2), which PAWS rejects, and then D3 (t4)
task automatic order_paws(otoe_rng rng, int s, int trial, int gap);
  otoe_peer_sess ps = env.peer.by_index(s);
  string         label = $sformatf("case 1 seed %0d trial %0d (late ACK %0d idle cycles behind D2)",
                                   seed, trial, gap);
  bit     [31:0] seq;
  bit            ok;
  bytes_t        late;
  otoe_rx_item   d1;
  otoe_rx_item   d2;
  otoe_rx_item   old;
  otoe_rx_item   d3;
  otoe_order_cnt c0;
  otoe_order_cnt c1;
  otoe_order_cnt c2;
  otoe_tx_rec    r;
  int            answers;
  string         seen;
  bit     [31:0] t[4];
  order_burst(rng, s, label, 0, seq, ok);
  if (!ok) return;
  order_read(s, c0);

  // D1 now, the late one and D2 a tick apart each
  d1   = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
  wait_cycles(64);
  late = env.peer.owed_dupack(ps, env.cycle);
  wait_cycles(64);
  order_pair(label, env.peer.owed_dupack(ps, env.cycle), late, gap, d2, old);
  t[0] = order_tsval(d1.bytes);
  t[1] = order_tsval(late);
  t[2] = order_tsval(d2.bytes);
  if (!(seq_lt(t[0], t[1]) && seq_lt(t[1], t[2])))
    fail_now($sformatf("%s: test bug, TSvals %0d %0d %0d not in order", label, t[0], t[1], t[2]));

  // nothing resent, the old duplicate answered
  wait_cycles(ORDER_QUIET);
  if (order_resent(s, seq, 0))
    fail_now($sformatf("%s: seq %0d resent by cycle %0d after two counted duplicate ACKs and one old one (late ACK ended at %0d), expected no resend",
                       label, seq, env.cycle, old.end_cycle));
  seen = order_acks(s, old.end_cycle, env.cycle, answers);
  if (answers == 0)
    fail_now($sformatf("%s: no ACK of session %0d in the %0d cycles after the late ACK ended at cycle %0d, expected one answer",
                       label, s, ORDER_QUIET, old.end_cycle));
  order_check(label, "after the late ACK", s, c0, 1, 2, 0, c1);

  // D3 is the third counted one
  `OTOE_WAIT(env.mac_rx.idle() && !env.mac_tx.busy(), 2000, {label, ": ports idle before D3"})
  if (order_resent(s, seq, 0)) begin
    fail_now($sformatf("%s: seq %0d resent at cycle %0d before D3", label, seq, env.cycle));
    order_end(s);
    order_trials++;
    return;
  end
  d3   = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
  t[3] = order_tsval(d3.bytes);
  `OTOE_WAIT(d3.end_cycle >= 0, 2000, {label, ": D3 on the receive port"})
  order_measure(label, s, seq, d3.end_cycle, r);
  if (r != null) wait_cycles(100);
  order_check(label, "after D3", s, c0, 1, 3, r != null ? 1 : 0, c2);
  $display("dupack_order: %s, session %0d: D1 TSval %0d ended %0d, D2 TSval %0d ended %0d, late ACK TSval %0d ended %0d, ACKs sent after it at%s; D3 TSval %0d ended %0d, resend %s; %s after the late ACK, %s in all",
           label, s, t[0], d1.end_cycle, t[2], d2.end_cycle, t[1], old.end_cycle, seen, t[3],
           d3.end_cycle,
           r == null ? "missing" : $sformatf("at %0d (%0d cycles after D3)", r.f.present[0],
                                             r.f.present[0] - d3.end_cycle),
           order_delta(c0, c1), order_delta(c0, c2));
  if (r == null) order_rescue(label, s, seq);
  order_end(s);
  order_trials++;
endtask

// Case 2: an exact copy of a duplicate ACK gap idle cycles behind it, which
// must count. Either D1 comes first and the copy of D2 is the third, or the
// peer's ACK of the first segment was lost, D1 moves snd_una, the copy of D1
// is the first and D3 the third.
task automatic order_copy(otoe_rng rng, int s, int trial, int gap, bit moves);
  otoe_peer_sess ps = env.peer.by_index(s);
  string         label;
  bit     [31:0] seq;
  bit            ok;
  bytes_t        first;
  otoe_rx_item   d1;
  otoe_rx_item   d2;
  otoe_rx_item   d3 = null;
  otoe_rx_item   copy;
  otoe_order_cnt c0;
  otoe_order_cnt c1;
  otoe_tx_rec    r;
  longint        d;
  string         what;
  if (moves)
    label = $sformatf("case 2 seed %0d trial %0d (copy of the ACK that moves snd_una %0d idle cycles behind it)",
                      seed, trial, gap);
  else
    label = $sformatf("case 2 seed %0d trial %0d (copy of D2 %0d idle cycles behind it)", seed,
                      trial, gap);
  order_burst(rng, s, label, moves, seq, ok);
  if (!ok) return;
  order_read(s, c0);

  if (moves) begin
    first = env.peer.owed_dupack(ps, env.cycle);
    order_pair(label, first, first, gap, d1, copy);
    wait_cycles(20 + rng.range(0, 40));
    d2 = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
    `OTOE_WAIT(d2.end_cycle >= 0, 2000, {label, ": D2 on the receive port"})
    wait_cycles(20 + rng.range(0, 40));
    if (order_resent(s, seq, 0))
      fail_now($sformatf("%s: seq %0d resent by cycle %0d after the copy and D2 (ended at %0d), expected no resend before D3",
                         label, seq, env.cycle, d2.end_cycle));
    d3 = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
    `OTOE_WAIT(d3.end_cycle >= 0, 2000, {label, ": D3 on the receive port"})
    d = d3.end_cycle;
    what = "D3";
  end else begin
    d1 = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
    `OTOE_WAIT(d1.end_cycle >= 0, 2000, {label, ": D1 on the receive port"})
    wait_cycles(20 + rng.range(0, 40));
    if (order_resent(s, seq, 0))
      fail_now($sformatf("%s: seq %0d resent by cycle %0d after one duplicate ACK", label, seq,
                         env.cycle));
    first = env.peer.owed_dupack(ps, env.cycle);
    order_pair(label, first, first, gap, d2, copy);
    d = copy.end_cycle;
    what = "the copy";
  end
  r = find_resend(s, seq, 0);
  if (r != null && r.f.present[0] <= d)
    fail_now($sformatf("%s: seq %0d resent at cycle %0d, before %s ended at %0d", label, seq,
                       r.f.present[0], what, d));
  order_measure(label, s, seq, d, r);
  if (r != null) wait_cycles(100);
  order_check(label, {"after ", what}, s, c0, 0, 3, r != null ? 1 : 0, c1);
  if (moves)
    $display("dupack_order: %s, session %0d: D1 ended %0d, copy ended %0d, D2 ended %0d, D3 ended %0d, resend %s; %s",
             label, s, d1.end_cycle, copy.end_cycle, d2.end_cycle, d3.end_cycle,
             r == null ? "missing" : $sformatf("at %0d (%0d cycles after D3)", r.f.present[0],
                                               r.f.present[0] - d),
             order_delta(c0, c1));
  else
    $display("dupack_order: %s, session %0d: D1 ended %0d, D2 ended %0d, copy ended %0d, resend %s; %s",
             label, s, d1.end_cycle, d2.end_cycle, copy.end_cycle,
             r == null ? "missing" : $sformatf("at %0d (%0d cycles after the copy)", r.f.present[0],
                                               r.f.present[0] - d),
             order_delta(c0, c1));
  if (r == null) order_rescue(label, s, seq);
  order_end(s);
  order_trials++;
endtask

// The first pure ACK of s with this ACK number presented after cycle "after"
function automatic otoe_tx_rec order_ack_with(int s, bit [31:0] ack, longint after);
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    otoe_seg    g = new();
    if (o.session == s && o.len == 0 && !(o.flags & (TCP_SYN | TCP_FIN | TCP_RST)) &&
        o.f.present[0] > after && g.parse(o.f.bytes) && g.ack == ack)
      return o;
  end
  return null;
endfunction

// Case 3: a pure ACK built before a data segment of the peer and delivered
// after it, below rcv_nxt with the same TSval. It follows the data gap idle
// cycles behind, or with after_ack once our ACK of the data has gone, so
// that its own answer can be told apart.
task automatic order_seq(otoe_rng rng, int s, int trial, int gap, bit after_ack);
  otoe_peer_sess ps = env.peer.by_index(s);
  string         label = after_ack ?
      $sformatf("case 3 seed %0d trial %0d (old ACK after our ACK of the data)", seed, trial) :
      $sformatf("case 3 seed %0d trial %0d (old ACK %0d idle cycles behind the data)", seed, trial, gap);
  bit     [31:0] seq;
  bit            ok;
  bytes_t        stale;
  otoe_rx_item   d1;
  otoe_rx_item   data;
  otoe_rx_item   old;
  otoe_rx_item   d2;
  otoe_rx_item   d3;
  otoe_order_cnt c0;
  otoe_order_cnt c1;
  otoe_order_cnt c2;
  otoe_order_cnt c3;
  otoe_tx_rec    r;
  otoe_tx_rec    data_ack = null;
  int            len = 40 + rng.range(0, 200);
  int            answers;
  string         seen;
  otoe_seg       g;
  order_burst(rng, s, label, 0, seq, ok);
  if (!ok) return;
  order_read(s, c0);

  d1 = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
  `OTOE_WAIT(d1.end_cycle >= 0, 2000, {label, ": D1 on the receive port"})
  wait_cycles(20 + rng.range(0, 40));

  // the ACK first, then the data in the same cycle, so both carry one TSval
  `OTOE_WAIT(env.mac_rx.idle(), 2000, {label, ": receive port idle"})
  stale = env.peer.make(ps, TCP_ACK, env.cycle).build();
  if (after_ack) begin
    data = peer_data_item(rng, s, len);
    `OTOE_WAIT(order_ack_with(s, ps.snd_nxt, data.end_cycle) != null, 2000,
               {label, ": our ACK of the data"})
    data_ack = order_ack_with(s, ps.snd_nxt, data.end_cycle);
    wait_cycles(10 + rng.range(0, 20));
    old = env.mac_rx.send_item(stale, 0, "dupack");
    `OTOE_WAIT(old.end_cycle >= 0, 2000, {label, ": old ACK on the receive port"})
  end else begin
    env.mac_rx.gap_fixed = gap;
    data = peer_data_item(rng, s, len);
    old  = env.mac_rx.send_item(stale, 0, "dupack");
    `OTOE_WAIT(old.end_cycle >= 0, 2000, {label, ": data and old ACK on the receive port"})
    env.mac_rx.gap_fixed = -1;
    if (old.end_cycle - frame_beats(old.bytes) - data.end_cycle != gap)
      fail_now($sformatf("%s: the old ACK started %0d idle cycles after the data", label,
                         old.end_cycle - frame_beats(old.bytes) - data.end_cycle));
  end
  g = new();
  void'(g.parse(old.bytes));
  if (order_tsval(data.bytes) != g.tsval || g.seq + 32'(len) != ps.snd_nxt)
    fail_now($sformatf("%s: test bug, old ACK seq %0d TSval %0d, data to %0d TSval %0d", label,
                       g.seq, g.tsval, ps.snd_nxt, order_tsval(data.bytes)));

  // not counted, dropped, and with after_ack answered on its own
  wait_cycles(ORDER_QUIET);
  if (order_resent(s, seq, 0))
    fail_now($sformatf("%s: seq %0d resent by cycle %0d after one counted duplicate ACK and one old one (ended at %0d), expected no resend",
                       label, seq, env.cycle, old.end_cycle));
  seen = order_acks(s, data.end_cycle, env.cycle, answers);
  if (after_ack && order_ack_with(s, ps.snd_nxt, old.end_cycle) == null)
    fail_now($sformatf("%s: no ACK of session %0d in the %0d cycles after the old ACK ended at cycle %0d, expected one answer",
                       label, s, ORDER_QUIET, old.end_cycle));
  order_check(label, "after the old ACK", s, c0, 1, 1, 0, c1);

  // D2 and D3, built after the data, are the second and third counted ones
  `OTOE_WAIT(env.mac_rx.idle() && !env.mac_tx.busy(), 2000, {label, ": ports idle before D2"})
  d2 = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
  `OTOE_WAIT(d2.end_cycle >= 0, 2000, {label, ": D2 on the receive port"})
  wait_cycles(ORDER_QUIET);
  if (order_resent(s, seq, 0)) begin
    fail_now($sformatf("%s: seq %0d resent by cycle %0d after D2 ended at %0d, the second counted duplicate ACK, expected no resend",
                       label, seq, env.cycle, d2.end_cycle));
    order_end(s);
    order_trials++;
    return;
  end
  order_check(label, "after D2", s, c0, 1, 2, 0, c2);
  `OTOE_WAIT(env.mac_rx.idle() && !env.mac_tx.busy(), 2000, {label, ": ports idle before D3"})
  d3 = env.mac_rx.send_item(env.peer.owed_dupack(ps, env.cycle), 0, "dupack");
  `OTOE_WAIT(d3.end_cycle >= 0, 2000, {label, ": D3 on the receive port"})
  order_measure(label, s, seq, d3.end_cycle, r);
  if (r != null) wait_cycles(100);
  order_check(label, "after D3", s, c0, 1, 3, r != null ? 1 : 0, c3);
  $display("dupack_order: %s, session %0d: D1 ended %0d, %0d data bytes ended %0d, %sold ACK (seq %0d, rcv_nxt %0d) ended %0d, ACKs sent after the data at%s; D2 ended %0d, D3 ended %0d, resend %s; %s after the old ACK, %s in all",
           label, s, d1.end_cycle, len, data.end_cycle,
           data_ack == null ? "" : $sformatf("our ACK of them at %0d, ", data_ack.f.present[0]),
           g.seq, ps.snd_nxt, old.end_cycle, seen, d2.end_cycle, d3.end_cycle,
           r == null ? "missing" : $sformatf("at %0d (%0d cycles after D3)", r.f.present[0],
                                             r.f.present[0] - d3.end_cycle),
           order_delta(c0, c1), order_delta(c0, c3));
  if (r == null) order_rescue(label, s, seq);
  order_end(s);
  order_trials++;
endtask

// Three NewReno sessions with timestamps, one for each case. Both kinds of
// copy are tried at every gap from 0 to 18 idle cycles, in an order drawn
// from the seed.
task automatic t_dupack_order();
  otoe_rng rng = new(64'(seed));
  int      gaps[$];
  int      planned;
  loss_up(3, 0);
  reg_wr(R_RTO_MIN, 400);
  env.mac_tx.ready_pct = 100;
  for (int s = 0; s < 3; s++) warm_up(s, 4);
  for (int g = 0; g <= 18; g++) gaps.push_back(g);
  for (int i = gaps.size() - 1; i > 0; i--) begin
    int j = rng.range(0, i);
    int k = gaps[i];
    gaps[i] = gaps[j];
    gaps[j] = k;
  end
  planned = 5 + 2 * gaps.size();

  order_paws(rng, 0, 0, 0);
  order_paws(rng, 0, 1, 1 + rng.range(0, 40));
  foreach (gaps[i]) begin
    order_copy(rng, 1, 2 * i, gaps[i], 0);
    order_copy(rng, 1, 2 * i + 1, gaps[i], 1);
  end
  order_seq(rng, 2, 0, 0, 0);
  order_seq(rng, 2, 1, 1 + rng.range(0, 40), 0);
  order_seq(rng, 2, 2, 0, 1);

  wait_quiet(100000);
  $display("dupack_order: %0d of %0d trials run, %0d resends measured, largest %0d cycles after the ACK",
           order_trials, planned, order_measured, order_lat_max);
  if (order_trials != planned) fail_now($sformatf("%0d of %0d trials run", order_trials, planned));
  final_checks();
endtask

// Segments that each ask for an ACK of their own, back to back on the
// receive port: data beyond a lost segment, and copies of bytes already
// acknowledged. Every one of them must get its own pure ACK of rcv_nxt.
localparam int OOO_WAIT = 400;  // cycles after the last segment for the answers

int ooo_trials = 0;

// Pure ACKs of s first presented after cycle lo, with ACK number ack and with any other
function automatic void ooo_answers(int s, longint lo, bit [31:0] ack, output int same,
                                    output int other, output string when);
  same  = 0;
  other = 0;
  when  = "";
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    otoe_seg    g = new();
    if (o.session != s || o.len != 0 || (o.flags & (TCP_SYN | TCP_FIN | TCP_RST)) ||
        o.f.present[0] <= lo || !g.parse(o.f.bytes))
      continue;
    if (g.ack == ack) same++;
    else other++;
    when = {when, $sformatf(" %0d", o.f.present[0])};
  end
  if (when == "") when = " none";
endfunction

function automatic string ooo_ends(otoe_rx_item items[$]);
  string t = "";
  foreach (items[k]) t = {t, $sformatf(" %0d", items[k].end_cycle)};
  return t;
endfunction

// Sends frames gap idle cycles apart and checks that their last beats are 14
// to 20 cycles apart.
task automatic ooo_send(string label, bytes_t frames[$], int gap, output otoe_rx_item items[$]);
  items = {};
  `OTOE_WAIT(env.mac_rx.idle(), 2000, {label, ": receive port idle"})
  env.mac_rx.gap_fixed = gap;
  foreach (frames[k]) items.push_back(env.mac_rx.send_item(frames[k], 0, "retrans"));
  `OTOE_WAIT(items[items.size()-1].end_cycle >= 0, 4000, {label, ": segments on the receive port"})
  env.mac_rx.gap_fixed = -1;
  for (int k = 1; k < items.size(); k++) begin
    longint d = items[k].end_cycle - items[k-1].end_cycle;
    if (d < 14 || d > 20)
      fail_now($sformatf("%s: test bug, segments %0d and %0d ended %0d cycles apart", label, k,
                         k + 1, d));
  end
endtask

// One trial on session s: n segments, each of 40 to 64 bytes. With old
// clear, the segment at rcv_nxt is held back and the next n go out of order,
// and then the whole range goes in order. With old set, the n segments
// repeat bytes below rcv_nxt.
task automatic ooo_trial(otoe_rng rng, int s, int n, bit old);
  otoe_peer_sess ps = env.peer.by_index(s);
  string         label = $sformatf("%s trial %0d (%0d segments)", old ? "old" : "out-of-order",
                                   ooo_trials, n);
  bit     [31:0] base;
  int            gap = rng.range(0, 3);
  int            lens[$];
  int            offs[$];
  int            total = 0;
  bytes_t        data;
  bytes_t        frames[$];
  otoe_rx_item   items[$];
  longint        start;
  int            same;
  int            other;
  string         when;

  `OTOE_WAIT(peers_settled() && rx_all_delivered() && env.mac_rx.idle() && !env.mac_tx.busy(),
             20000, {label, ": quiet before the trial:", not_settled()})
  wait_cycles(100);
  ps.hold = 1;
  base    = ps.snd_nxt;
  for (int k = 0; k <= n; k++) begin
    offs.push_back(total);
    lens.push_back(rng.range(40, 64));
    total += lens[k];
  end
  if (old) data = random_bytes(rng, total);
  else begin
    data = random_bytes(rng, total);
    env.peer.send_data(s, data);
    env.add_rx_msg(s, total);
  end

  // Segments 1 to n, beyond rcv_nxt or wholly below it
  for (int k = 1; k <= n; k++) begin
    otoe_seg g = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
    g.seq = old ? base - 32'(total) + 32'(offs[k] - offs[1]) : base + 32'(offs[k]);
    for (int j = 0; j < lens[k]; j++) g.payload.push_back(data[offs[k]+j]);
    frames.push_back(g.build());
  end
  env.inject_lo = base;
  env.inject_hi = base;
  start         = env.cycle;
  ooo_send(label, frames, gap, items);
  wait_cycles(OOO_WAIT);
  ooo_answers(s, start, base, same, other, when);
  $display("ooo_dupacks: %s, session %0d, rcv_nxt %0d, %0d idle cycles apart, last beats at%s, pure ACKs at%s",
           label, s, base, gap, ooo_ends(items), when);
  if (same != n || other != 0)
    fail_now($sformatf("%s: %0d pure ACKs of %0d and %0d of other numbers in the %0d cycles after the last segment ended at cycle %0d, expected %0d of %0d",
                       label, same, base, other, OOO_WAIT, items[n-1].end_cycle, n, base));

  // The range in order, from the held-back segment
  if (!old) begin
    ps.snd_nxt = base + 32'(total);
    if (seq_lt(ps.snd_max, ps.snd_nxt)) ps.snd_max = ps.snd_nxt;
    frames = {};
    for (int k = 0; k <= n; k++) begin
      otoe_seg g = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
      g.seq = base + 32'(offs[k]);
      for (int j = 0; j < lens[k]; j++) g.payload.push_back(data[offs[k]+j]);
      frames.push_back(g.build());
    end
    foreach (frames[k]) begin
      void'(env.mac_rx.send_item(frames[k], 0, "retrans"));
      wait_cycles(40);
    end
  end
  ps.hold = 0;
  ooo_trials++;
endtask

task automatic t_ooo_dupacks();
  otoe_rng rng = new(64'(seed));
  int      planned = 0;
  bring_up(2);
  env.dupack_ok = 1;
  env.mac_tx.ready_pct = 100;

  // Some data in order first, so that old bytes exist below rcv_nxt
  for (int s = 0; s < 2; s++) begin
    env.peer.send_data(s, random_bytes(rng, 2000));
    env.add_rx_msg(s, 2000);
  end
  `OTOE_WAIT(peers_settled(), 50000, "first data acknowledged")

  for (int t = 0; t < 8; t++) begin
    ooo_trial(rng, t % 2, 3 + rng.range(0, 9), 0);
    planned++;
  end
  for (int t = 0; t < 4; t++) begin
    ooo_trial(rng, t % 2, 3 + rng.range(0, 5), 1);
    planned++;
  end

  wait_quiet(100000);
  $display("ooo_dupacks: %0d of %0d trials run", ooo_trials, planned);
  if (ooo_trials != planned) fail_now($sformatf("%0d of %0d trials run", ooo_trials, planned));
  final_checks();
endtask
