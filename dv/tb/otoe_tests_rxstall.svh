// Receive ring left unread by the host, and outcome write-backs held by a busy pipeline

// Watch of the transmit and receive ports, run at every falling edge while
// watch_on is set. Every pure ACK must carry its session's next new byte.
// For the watched session it keeps the peer's data segments as they reached
// the engine and the engine's ACKs. Peer segments that start below the
// highest byte the peer has sent are marked as resends before the receive
// MAC writes them to the pcap.
bit          watch_on = 0;
int          watch_session = -1;
bit   [31:0] watch_arr_seq[$];
int          watch_arr_len[$];
longint      watch_arr_end[$];
bit   [31:0] watch_ack[$];
longint      watch_ack_cycle[$];
int          watch_tx_seen = 0;
otoe_rx_item watch_items[$];
bit   [31:0] watch_peer_hi[int];
int          watch_resends = 0;
int          watch_pure_acks = 0;
int          watch_window = -1;  // window field of the watched session's segments

// fast-path frame ends and the builder frames that follow them on one session
int          hold_session = -1;
longint      hold_fp_end = -1;
int          hold_near = 0;
int          hold_gap_min = 1 << 30;
int          hold_builder = 0;

always @(negedge clk) if (watch_on) watch_step();

function automatic void watch_start(int s);
  watch_session = s;
  watch_arr_seq = {};
  watch_arr_len = {};
  watch_arr_end = {};
  watch_ack = {};
  watch_ack_cycle = {};
  watch_items = {};
  watch_peer_hi.delete();
  watch_window  = -1;
  watch_tx_seen = env.tx_frames;
  watch_on = 1;
endfunction

function automatic void watch_step();
  otoe_rx_item now[$];
  int          fresh = env.tx_frames - watch_tx_seen;
  if (fresh > env.tx_hist.size()) begin
    fail_now("watch: transmit frames lost from the history");
    fresh = env.tx_hist.size();
  end
  for (int k = env.tx_hist.size() - fresh; k < env.tx_hist.size(); k++) watch_tx(env.tx_hist[k]);
  watch_tx_seen = env.tx_frames;

  // peer frames not yet written by the receive MAC
  if (env.mac_rx.cur != null) now.push_back(env.mac_rx.cur);
  foreach (env.mac_rx.queue[i]) now.push_back(env.mac_rx.queue[i]);
  foreach (now[i]) begin
    bit seen = 0;
    foreach (watch_items[j]) if (watch_items[j] == now[i]) seen = 1;
    if (!seen) watch_mark(now[i]);
  end
  watch_items = now;

  if (env.mac_rx.last_done != null && env.mac_rx.last_done.end_cycle == env.cycle)
    watch_arrival(env.mac_rx.last_done);
endfunction

function automatic void watch_tx(otoe_tx_rec rec);
  otoe_seg g = new();
  int      s = rec.session;
  if (s < 0 || rec.f.bad || !g.parse(rec.f.bytes)) return;
  if (!env.trig.ms.exists(s) || !env.trig.ms[s].wire_init) return;
  if (g.payload.size() == 0 && !(g.flags & (TCP_SYN | TCP_FIN | TCP_RST))) begin
    watch_pure_acks++;
    if (g.seq != env.trig.ms[s].wire_nxt)
      fail_now($sformatf("session %0d: pure ACK at seq %0d, next new byte %0d", s, g.seq,
                         env.trig.ms[s].wire_nxt));
  end
  if (s == watch_session && (g.flags & TCP_ACK)) begin
    watch_ack.push_back(g.ack);
    watch_ack_cycle.push_back(rec.f.present[0]);
    if (watch_window >= 0 && int'(g.window) != watch_window)
      fail_now($sformatf("session %0d: window field %0d after %0d", s, g.window, watch_window));
    watch_window = g.window;
  end

  if (s == hold_session) begin
    if (env.trig.frame_fast.exists(rec.f.index)) hold_fp_end = rec.f.last_xfer;
    else if (hold_fp_end >= 0) begin
      int gap = int'(rec.f.present[0] - hold_fp_end);
      hold_builder++;
      if (gap < hold_gap_min) hold_gap_min = gap;
      if (gap <= 64) hold_near++;
      hold_fp_end = -1;
    end
  end
endfunction

function automatic void watch_mark(otoe_rx_item it);
  otoe_seg       g = new();
  otoe_peer_sess ps;
  bit     [31:0] hi;
  if (it.bad || !g.parse(it.bytes) || g.payload.size() == 0) return;
  ps = env.peer.find(g.src_ip, g.src_port, g.dst_port);
  if (ps == null) return;
  hi = g.seq + 32'(g.payload.size());
  if (watch_peer_hi.exists(ps.index) && seq_lt(g.seq, watch_peer_hi[ps.index])) begin
    if (it.kind == "") it.kind = "retrans";
    watch_resends++;
  end
  if (!watch_peer_hi.exists(ps.index) || seq_lt(watch_peer_hi[ps.index], hi))
    watch_peer_hi[ps.index] = hi;
endfunction

function automatic void watch_arrival(otoe_rx_item it);
  otoe_seg       g = new();
  otoe_peer_sess ps;
  if (it.bad || !g.parse(it.bytes) || g.payload.size() == 0) return;
  ps = env.peer.find(g.src_ip, g.src_port, g.dst_port);
  if (ps == null || ps.index != watch_session) return;
  watch_arr_seq.push_back(g.seq);
  watch_arr_len.push_back(g.payload.size());
  watch_arr_end.push_back(it.end_cycle);
endfunction

// Sorting of the watched session's segments. An in-order segment is taken
// as delivered when the engine's first ACK past its end follows it with no
// later copy of it in between. The peer sends a copy again only after its
// RTO, so the copy that such an ACK answers is never in doubt.
int     stall_delivered;
int     stall_refused;  // in order, refused
int     stall_beyond;  // beyond rcv_nxt
int     stall_below;  // wholly below rcv_nxt
int     stall_full;  // segments that reached a full buffer
int     stall_unclear;  // beyond or below rcv_nxt after a refusal once the host read again
int     stall_first;  // index of the first refusal, -1 for none
int     stall_before;  // delivered ahead of the first refusal
bit     [31:0] stall_rcv_resume;  // rcv_nxt when the host read again
bit     [31:0] stall_rcv_full;  // rcv_nxt at the first refusal

function automatic void stall_sort(bit [31:0] rcv0, longint resume_at);
  bit [31:0] rcv = rcv0;
  bit        refused_after = 0;
  stall_delivered  = 0;
  stall_refused    = 0;
  stall_beyond     = 0;
  stall_below      = 0;
  stall_full       = 0;
  stall_unclear    = 0;
  stall_first      = -1;
  stall_before     = 0;
  stall_rcv_resume = rcv0;
  stall_rcv_full   = rcv0;
  foreach (watch_arr_seq[i]) begin
    bit [31:0] lo = watch_arr_seq[i];
    bit [31:0] hi = lo + 32'(watch_arr_len[i]);
    bit        in_full = stall_first >= 0 && watch_arr_end[i] <= resume_at;
    if (seq_lt(lo, rcv)) begin
      if (seq_lt(rcv, hi))
        fail_now($sformatf("segment %0d..%0d overlaps rcv_nxt %0d", lo, hi, rcv));
      stall_below++;
      if (in_full) stall_full++;
      else if (refused_after) stall_unclear++;
    end else if (lo != rcv) begin
      stall_beyond++;
      if (in_full) stall_full++;
      else if (refused_after) stall_unclear++;
    end else begin
      longint answer = -1;
      bit     later = 0;
      foreach (watch_ack[k])
      if (answer < 0 && watch_ack_cycle[k] > watch_arr_end[i] && seq_le(hi, watch_ack[k]))
        answer = watch_ack_cycle[k];
      for (int j = i + 1; j < watch_arr_seq.size(); j++)
      if (watch_arr_seq[j] == lo && (answer < 0 || watch_arr_end[j] < answer)) later = 1;
      if (answer >= 0 && !later) begin
        if (in_full)
          fail_now($sformatf("segment at %0d delivered while the buffer was full", lo));
        rcv = hi;
        stall_delivered++;
        if (stall_first < 0) stall_before++;
      end else begin
        stall_refused++;
        stall_full++;
        if (stall_first < 0) begin
          stall_first    = i;
          stall_rcv_full = rcv;
        end
        if (watch_arr_end[i] > resume_at) refused_after = 1;
      end
    end
    if (watch_arr_end[i] <= resume_at) stall_rcv_resume = rcv;
  end
endfunction

task automatic status_read(int s);
  bit [31:0] v;
  int        tries = 0;
  reg_wr(R_SESS_SEL, s);
  reg_wr(R_SESS_CMD, 2);
  do begin
    reg_rd(R_SESS_CMD, v);
    tries++;
  end while (v[0] && tries < 100);
  if (v[0]) fail_now($sformatf("status read of session %0d stays busy", s));
endtask

function automatic bit host_idle(bit irq);
  if (env.host.op != null && !env.host.op.done) return 0;
  return !irq || (env.host.irq_state == 0 && !tbif.irq);
endfunction

// The host stops reading the receive ring while the peer sends session 0
// thirty 1,448-byte segments, and session 1 goes on sending (fast-path
// orders and host messages) and taking ACKs. The host then reads again and
// everything must drain. With irq set the host takes interrupts and stops by
// masking them.
task automatic t_rx_stall(bit irq);
  otoe_rng        rng = new(64'(seed));
  otoe_peer_sess  p0;
  otoe_peer_sess  p1;
  otoe_model_sess m1;
  bytes_t         data;
  int             segs = rng.range(24, 40);
  bit      [31:0] rcv0;
  bit      [31:0] v;
  bit      [31:0] pi;
  bit      [31:0] rcv_read;
  bit      [31:0] acked_at_stall;
  int             sent_at_stall;
  int             go_backs0;
  int             stall_sends = 0;
  int             stall_trigs = 0;
  int             ring_msgs;
  int             free_bytes;
  int             records = 0;
  int             read_at_stall = 0;
  int             send_total = 0;
  longint         stall_at;
  longint         resume_at;
  longint         trig_at;
  longint         send_at;
  longint         give_up;
  string          name = irq ? "rx_stall_irq" : "rx_stall";

  bring_up(2);
  p0 = env.peer.by_index(0);
  p1 = env.peer.by_index(1);
  m1 = env.trig.ms[1];
  // Out-of-order segments are answered with duplicate ACKs, and the peer
  // resends after 12,000 cycles without progress.
  env.dupack_ok       = 1;
  env.peer.rto_cycles = 12000;
  load_template(make_template(rng, 0, 64, 1));
  if (irq) begin
    reg_wr(R_IRQ_MOD_COUNT, 1);
    reg_wr(R_IRQ_MOD_TIME, 0);
    reg_wr(R_IRQ_CAUSE, 32'hF);
    reg_wr(R_IRQ_MASK, 32'h1);
    env.host.irq_mask = 32'h1;
    env.host.irq_mode = 1;
  end
  rcv0 = p0.snd_nxt;
  watch_start(0);

  // warm-up in both directions
  data = random_bytes(rng, rng.range(2, 6) * 1448);
  env.peer.send_data(0, data);
  env.add_rx_msg(0, data.size());
  host_send(1, random_bytes(rng, 1000));
  void'(fire(rng, env.cycle + 5, 1, 0));
  wait_quiet();

  // stop reading
  if (irq) reg_wr(R_IRQ_MASK, 0);
  else env.host.hold_polls();
  wait_cycles(4);
  `OTOE_WAIT(host_idle(irq), 5000, "host idle before the stall")
  foreach (env.host.records[i])
  if (env.host.records[i].kind == REC_MESSAGE && env.host.records[i].session == 0) read_at_stall++;
  stall_at       = env.cycle;
  go_backs0      = p0.go_backs;
  acked_at_stall = p1.rcv_nxt;
  sent_at_stall  = p1.stream.size();
  data           = random_bytes(rng, segs * 1448);
  env.peer.send_data(0, data);
  env.add_rx_msg(0, data.size());

  // Session 1 sends while session 0 stalls, until the peer of session 0 has
  // gone back at least once and sent everything again.
  trig_at = env.cycle + rng.range(50, 300);
  send_at = env.cycle + rng.range(200, 800);
  give_up = env.cycle + 60000;
  while (env.cycle < give_up && !(p0.go_backs > go_backs0 && p0.snd_nxt ==
         p0.iss + 1 + 32'(p0.out.size()) && env.to_engine.items.size() == 0 && env.mac_rx.idle()))
  begin
    if (env.cycle >= trig_at) begin
      void'(fire(rng, env.cycle + 2, 1, 0));
      stall_trigs++;
      trig_at = env.cycle + rng.range(300, 900);
    end
    if (env.cycle >= send_at && stall_sends < 8) begin
      host_send(1, random_bytes(rng, rng.range(64, 1400)));
      stall_sends++;
      send_at = env.cycle + rng.range(1500, 4000);
    end
    @(negedge clk);
  end
  if (p0.go_backs == go_backs0) fail_now("the peer of session 0 never resent during the stall");

  // Session 1 settles, still without the host reading. Every SEND must go
  // out although its completion cannot be written.
  foreach (env.host.entries[t])
  if (env.host.entries[t].session == 1 && env.host.entries[t].opcode == OP_SEND)
    send_total += env.host.entries[t].payload.size();
  `OTOE_WAIT(env.trig.pending() == 0 && p1.stream.size() == m1.commit_bytes + send_total &&
             p1.rcv_nxt == m1.wire_nxt && !p1.ack_pending && env.to_engine.items.size() == 0 &&
             env.mac_rx.idle(), 20000, "session 1 to send everything during the stall")
  wait_cycles(300);
  if (p1.stream.size() != m1.commit_bytes + send_total)
    fail_now($sformatf(
             "session 1 delivered %0d bytes during the stall, %0d committed and %0d in SENDs",
             p1.stream.size(),
             m1.commit_bytes,
             send_total
             ));
  if (p1.stream.size() == sent_at_stall || p1.rcv_nxt == acked_at_stall)
    fail_now("session 1 sent nothing during the stall");
  status_read(1);
  reg_rd(R_SESS_ST_SND_UNA, v);
  if (v != p1.rcv_nxt)
    fail_now($sformatf("session 1 SND_UNA %0d during the stall, peer has %0d", v, p1.rcv_nxt));
  reg_rd(R_SESS_ST_SND_NXT, v);
  if (v != m1.wire_nxt)
    fail_now($sformatf("session 1 SND_NXT %0d during the stall, wire at %0d", v, m1.wire_nxt));
  status_read(0);
  reg_rd(R_SESS_ST_RCV_NXT, rcv_read);

  // The ring is full: the next segment's record does not fit.
  reg_rd(R_RQ_PI, pi);
  free_bytes = (1 << env.host.rq_log) - int'(pi - env.host.rq_ci);
  if (free_bytes < 0 || free_bytes >= 8 + 1448)
    fail_now($sformatf("ring of %0d bytes has %0d free while stalled", 1 << env.host.rq_log,
                       free_bytes));
  ring_msgs = env.host.count_unread(pi, REC_MESSAGE, 0);
  reg_rd(R_CNT_BASE + 16'(C_RX_PAYLOAD_FULL), v);
  if (v == 0) fail_now("RX_PAYLOAD_FULL is 0 during the stall");
  $display("%s: stalled for %0d cycles, %0d orders and %0d messages of session 1, ring %0d bytes free",
           name, env.cycle - stall_at, stall_trigs, stall_sends, free_bytes);

  // read again
  resume_at = env.cycle;
  if (irq) reg_wr(R_IRQ_MASK, 1);
  else env.host.release_polls(env.cycle);
  wait_quiet(150000);

  // sort the segments and check the counts
  stall_sort(rcv0, resume_at);
  $display("%s: session 0 segments: %0d delivered (%0d before the first refusal), %0d refused in order, %0d beyond and %0d below rcv_nxt, %0d at a full buffer, peer resends %0d",
           name, stall_delivered, stall_before, stall_refused, stall_beyond, stall_below, stall_full,
           watch_resends);
  if (stall_first < 0) fail_now("no segment of session 0 was refused");
  if (rcv_read != stall_rcv_resume)
    fail_now($sformatf("session 0 RCV_NXT %0d during the stall, delivered up to %0d", rcv_read,
                       stall_rcv_resume));
  // 16 KiB of buffer hold 11 segments of 91 rows.
  if (stall_before - read_at_stall - ring_msgs != 11)
    fail_now($sformatf(
             "%0d segments delivered before the first refusal, %0d read before the stall and %0d in the ring, so %0d in the buffer",
             stall_before,
             read_at_stall,
             ring_msgs,
             stall_before - read_at_stall - ring_msgs
             ));
  foreach (env.host.records[i])
  if (env.host.records[i].kind == REC_MESSAGE && env.host.records[i].session == 0) records++;
  if (records != stall_delivered)
    fail_now($sformatf("%0d MESSAGE records of session 0 for %0d delivered segments", records,
                       stall_delivered));
  begin
    int acks = 0;
    foreach (watch_ack[k])
    if (watch_ack_cycle[k] > watch_arr_end[stall_first] && watch_ack_cycle[k] <= resume_at) begin
      if (watch_ack[k] != stall_rcv_full)
        fail_now($sformatf("session 0 ACK %0d during the stall, rcv_nxt %0d", watch_ack[k],
                           stall_rcv_full));
      acks++;
    end
    $display("%s: %0d ACKs of session 0 while the buffer was full", name, acks);
    if (acks == 0) fail_now("no duplicate ACK answered a segment beyond rcv_nxt");
  end
  // Every segment with payload that found the buffer full counts, in order or
  // not. Segments of a session never count in RX_RING_DROP, and no raw frame
  // arrives here.
  reg_rd(R_CNT_BASE + 16'(C_RX_PAYLOAD_FULL), v);
  $display("%s: RX_PAYLOAD_FULL %0d, model %0d (up to %0d more that are not settled)", name, v,
           stall_full, stall_unclear);
  if (v < 32'(stall_full) || v > 32'(stall_full + stall_unclear))
    fail_now($sformatf("RX_PAYLOAD_FULL %0d, model %0d to %0d", v, stall_full,
                       stall_full + stall_unclear));
  reg_rd(R_CNT_BASE + 16'(C_RX_RING_DROP), v);
  $display("%s: RX_RING_DROP %0d, model 0", name, v);
  if (v != 0) fail_now($sformatf("RX_RING_DROP %0d, no raw frame was sent", v));
  status_read(0);
  reg_rd(R_SESS_ST_DROPS, v);
  if (v != 32'(stall_refused + stall_beyond + stall_below))
    fail_now($sformatf("session 0 DROPS %0d, model %0d", v,
                       stall_refused + stall_beyond + stall_below));
  status_read(1);
  reg_rd(R_SESS_ST_DROPS, v);
  if (v != 0) fail_now($sformatf("session 1 DROPS %0d", v));
  if (irq) begin
    $display("%s: %0d interrupts taken, %0d without a cause", name, env.host.irq_taken,
             env.host.irq_spurious);
    if (env.host.irq_spurious != 0) fail_now("interrupt without a masked cause");
    if (env.host.irq_taken == 0) fail_now("no interrupt taken");
  end
  watch_on = 0;
  final_checks();
endtask

// The same session gets pairs of triggers and host messages while the
// receive port runs at line rate (peer data on four sessions and pure ACKs
// on the two that send nothing), so that the execute pipeline is busy when
// the session's fast-path outcomes come back. Its builder frames must wait
// for those write-backs. A frame that did not would carry an old sequence
// number, which the wire check, the pure-ACK check of the watch, the outcome
// check and the stream at the peer would all catch.
task automatic t_outcome_hold();
  otoe_rng  rng = new(64'(seed));
  int       rounds = 1000;
  int       round = 0;
  int       rx_bytes[int];
  int       made = 0;
  longint   next_round;
  int       both = 0;
  otoe_trig first[$];
  otoe_trig second[$];
  bring_up(4);
  load_template(make_template(rng, 0, 64, 1));
  load_template(make_template(rng, 1, 128, 2));
  watch_start(-1);
  hold_session = 0;
  env.mac_rx.line_rate = 1;
  next_round = env.cycle + 20;
  while (round < rounds || env.trig.pending() != 0) begin
    // line-rate receive traffic
    while (round < rounds && env.mac_rx.queue.size() < 3) begin
      int            s = rng.range(0, 3);
      otoe_peer_sess ps = env.peer.by_index(s);
      otoe_seg       g;
      if (s >= 2 && rng.chance(50)) begin
        g = env.peer.make(ps, TCP_ACK, env.cycle);
        env.mac_rx.send(g.build(), 0, "dupack");
      end else begin
        g         = env.peer.make(ps, TCP_ACK | TCP_PSH, env.cycle);
        g.payload = random_bytes(rng, 6);
        foreach (g.payload[i]) ps.out.push_back(g.payload[i]);
        if (ps.snd_una == ps.snd_nxt) ps.progress_cycle = env.cycle;
        ps.snd_nxt += 6;
        ps.ack_pending  = 0;
        ps.unacked_segs = 0;
        if (!rx_bytes.exists(s)) rx_bytes[s] = 0;
        rx_bytes[s] += 6;
        env.mac_rx.send(g.build());
      end
      made++;
    end

    // two triggers of session 0 a few cycles apart, host messages around them
    if (round < rounds && env.cycle >= next_round && env.trig.pending() == 0) begin
      longint at = env.cycle + 2 + rng.range(0, 30);
      if (rng.chance(60)) host_send(0, random_bytes(rng, rng.range(20, 600)));
      first.push_back(fire(rng, at, 0, rng.range(0, 1)));
      second.push_back(fire(rng, at + 1 + rng.range(0, 8), 0, rng.range(0, 1)));
      if (rng.chance(30)) host_send(0, random_bytes(rng, rng.range(20, 300)));
      if (rng.chance(25)) host_send(1, random_bytes(rng, rng.range(20, 600)));
      if (rng.chance(25)) void'(fire(rng, at + 12 + rng.range(0, 40), 1, 0));
      round++;
      next_round = env.cycle + rng.range(0, 120);
    end
    @(negedge clk);
  end
  env.mac_rx.line_rate = 0;
  foreach (rx_bytes[s]) env.add_rx_msg(s, rx_bytes[s]);
  wait_quiet(100000);
  foreach (first[i])
  if (first[i].accepted && second[i].accepted && first[i].status == 0 && second[i].status == 0)
    both++;
  $display("outcome_hold: %0d rounds, %0d with both frames committed, %0d receive frames, %0d pure ACKs checked",
           rounds, both, made, watch_pure_acks);
  if (both == 0) fail_now("no round sent both frames of session 0");
  $display("outcome_hold: %0d builder frames of session 0 right after its fast-path frames, %0d within 64 cycles, shortest gap %0d cycles",
           hold_builder, hold_near, hold_gap_min);
  if (hold_near == 0) fail_now("no builder frame of session 0 followed its fast-path frame closely");
  watch_on = 0;
  final_checks();
endtask
