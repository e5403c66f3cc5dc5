// DR-21 at the ports: every way a resend ends, each followed by a fill of the session's cell quota

localparam int DR21_S = 0;  // the session that loses a segment
localparam int DR21_O = 1;  // another session, whose order holds the port
localparam int DR21_QUOTA = 32;  // cells of DR21_S, filled with 64-byte orders of one cell
localparam int C_FAST_RTX = 'h58;
localparam int C_RTX_SEGMENTS = 'h64;

bit [31:0] dr21_iss = 32'h2121_0101;
string     dr21_reached[string];  // ending reached by each case

task automatic read_count(int offset, output int v);
  bit [31:0] r;
  reg_rd(R_CNT_BASE + 16'(offset), r);
  v = int'(r);
endtask

task automatic dr21_setup(otoe_rng rng);
  life_port();
  reg_wr(R_RTO_MAX, 1000);
  reg_wr(R_RTO_MIN, 1000);
  env.loss_mode       = 1;
  env.peer.loss_mode  = 1;
  env.peer.reassemble = 1;
  load_template(make_template(rng, 0, 64, 1));
  config_session(DR21_S, 1460, 0, 0, 0, 0, DR21_QUOTA);
  config_session(DR21_O);
  env.rst_expected[DR21_S] = 1;
  life_open(DR21_S, dr21_iss);
  life_open(DR21_O, 32'h6B6B_0202);
endtask

// n messages of len bytes on DR21_S. The first segment is dropped (or kept
// back), and the peer owes a duplicate ACK for each of the others, of which
// two are sent.
task automatic dr21_burst(otoe_rng rng, int n, int len, bit keep, string what,
                          output bit [31:0] seq, output int fast_rtx);
  otoe_peer_sess ps = env.peer.by_index(DR21_S);
  // trial_idle() would wait for the old connection's SEND bytes after a reopen
  `OTOE_WAIT(env.trig.pending() == 0 && all_complete() && life_settled() && !env.mac_tx.busy(), 40000,
             {what, ": quiet before the loss:", not_settled()})
  read_count(C_FAST_RTX, fast_rtx);
  ps.hold_dupacks        = 1;
  ps.dupacks_owed        = 0;
  env.to_peer.pick_port  = remote_port(DR21_S);
  env.to_peer.pick_nth   = 0;
  env.to_peer.pick_count = 0;
  env.to_peer.pick_keep  = keep;
  env.to_peer.picked     = 0;
  env.to_peer.kept       = {};
  for (int k = 0; k < n; k++) host_send(DR21_S, random_bytes(rng, len));
  `OTOE_WAIT(env.to_peer.picked && ps.dupacks_owed >= n - 1, 20000, {what, ": duplicate ACKs owed"})
  seq = env.to_peer.picked_seq;
  send_window_ack(ps);
  void'(send_dupack(ps));
  void'(send_dupack(ps));
endtask

task automatic dr21_third(string what, output longint d);
  otoe_peer_sess ps = env.peer.by_index(DR21_S);
  otoe_rx_item   third = send_dupack(ps);
  flush_dupacks(ps);
  `OTOE_WAIT(third.end_cycle >= 0, 2000, {what, ": third duplicate ACK"})
  d = third.end_cycle;
endtask

// A committed order of DR21_O waits on the port with tready low
task automatic dr21_hold(string what, output otoe_trig t);
  port_hold(1);
  t = env.trig.trigger(env.cycle + 2, DR21_O, 0);
  t.expect_reason = 0;
  env.trig.decide(t, t.cycle + 1, 1);
  `OTOE_WAIT(held_session() == DR21_O, 3000, {what, ": order held on the wire"})
endtask

// Resends of seq on DR21_S whose first beat came after cycle d
function automatic int dr21_resends(bit [31:0] seq, longint d, output otoe_tx_rec first);
  int n = 0;
  first = null;
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.session != DR21_S || o.f.present[0] <= d || o.seq != seq || (o.flags & (TCP_SYN | TCP_RST)))
      continue;
    if (first == null) first = o;
    n++;
  end
  return n;
endfunction

// The request count must have moved, or the case never had a resend to end
task automatic dr21_requested(string what, int requests);
  int now;
  read_count(C_FAST_RTX, now);
  $display("dr21_top: %s: FAST_RTX %0d -> %0d", what, requests, now);
  if (now == requests) fail_now({what, ": FAST_RTX did not move, so no resend was requested"});
endtask

function automatic void dr21_name(string what, string ending, string wanted);
  dr21_reached[what] = ending;
  $display("dr21_top: %s: ending %s (wanted %s) at cycle %0d", what, ending, wanted, env.cycle);
  if (ending != wanted) fail_now($sformatf("%s: ending %s, not the %s this case drives", what, ending, wanted));
endfunction

// Every cell of the session comes back: with ACKs held, exactly DR21_QUOTA
// one-cell orders are accepted and the next is refused with reason 8.
task automatic dr21_quota(otoe_rng rng, string what);
  life_quiet();
  env.peer.ack_hold = 1;
  fill_quota(rng, DR21_S, DR21_QUOTA, what);
  env.peer.ack_hold = 0;
  life_quiet();
endtask

// Reopens DR21_S once the peer has dropped the old connection
task automatic dr21_reopen(string what, bit [31:0] iss_next);
  otoe_peer_sess ps;
  retire_connection(DR21_S, 1);
  env.aborted.delete(DR21_S);
  env.rtx_tuser_ok.delete(DR21_S);
  void'(host_cmd(OP_OPEN, DR21_S, iss_next));
  ps = env.peer.by_index(DR21_S);
  void'(lm.apply(DR21_S, CAUSE_SYNACK));
  `OTOE_WAIT(has_event(DR21_S, EV_ESTABLISHED) && ps.state == PEER_ESTABLISHED, 30000, {what, ": reopen"})
  env.trig.ms[DR21_S].established = 1;
  env.trig.ms[DR21_S].iss         = iss_next;
  dr21_iss                        = iss_next;
endtask

// Ending 1: the resend goes out whole
task automatic dr21_whole(otoe_rng rng);
  string        what = "whole";
  bit    [31:0] seq;
  int           requests;
  longint       d;
  otoe_tx_rec   r;
  dr21_burst(rng, 4, 100 + rng.range(0, 300), 0, what, seq, requests);
  dr21_third(what, d);
  `OTOE_WAIT(dr21_resends(seq, d, r) != 0 && r.f.last_xfer > 0, 3000, {what, ": resend"})
  dr21_requested(what, requests);
  if (r == null) dr21_name(what, "absent", "whole");
  else if (r.f.bad) dr21_name(what, "tuser", "whole");
  else begin
    dr21_name(what, "whole", "whole");
    if (r.len != env.to_peer.picked_len)
      fail_now($sformatf("%s: resend of %0d bytes, the lost segment had %0d", what, r.len, env.to_peer.picked_len));
  end
  dr21_quota(rng, what);
endtask

// Ending 2: the segment is acknowledged while its resend waits behind a
// frame held on the port, so the resend is dropped at the final choice.
// ack_off places the covering ACK after the third duplicate ACK.
task automatic dr21_stale(otoe_rng rng, int ack_off);
  string         what = $sformatf("stale_%0d", ack_off);
  otoe_peer_sess ps = env.peer.by_index(DR21_S);
  bit     [31:0] seq;
  bit     [31:0] covered;
  int            requests;
  longint        d;
  longint        a = -1;
  otoe_trig      keep_t;
  otoe_tx_rec    r;
  dr21_burst(rng, 4, 100 + rng.range(0, 300), 1, what, seq, requests);
  dr21_hold(what, keep_t);
  dr21_third(what, d);
  wait_cycles(ack_off);
  env.peer.receive(env.to_peer.kept, env.cycle, 1);
  covered = ps.rcv_nxt;
  `OTOE_WAIT(ps.ack_pending == 0, 2000, {what, ": covering ACK sent"})
  begin
    longint stop = env.cycle + 2000;
    while (a < 0 && env.cycle < stop) begin
      @(negedge clk);
      foreach (env.rx_log[i]) begin
        otoe_seg g = new();
        if (env.rx_log[i].end_cycle < 0 || !g.parse(env.rx_log[i].bytes)) continue;
        if (g.src_port == remote_port(DR21_S) && g.ack == covered && g.payload.size() == 0) begin
          a = env.rx_log[i].end_cycle;
          break;
        end
      end
    end
  end
  if (a < 0) fail_now({what, ": no covering ACK on the receive port"});
  wait_cycles(60);
  if (held_session() != DR21_O) fail_now({what, ": the held order left the port before the release of tready"});
  port_hold(0);
  `OTOE_WAIT(keep_t.outcome_seen && !env.mac_tx.busy(), 3000, {what, ": held order sent"})
  wait_cycles(2000);
  dr21_requested(what, requests);
  $display("dr21_top: %s: third duplicate ACK at %0d, covering ACK at %0d, port released at %0d", what, d, a,
           a + 60);
  if (dr21_resends(seq, d, r) == 0) dr21_name(what, "absent", "absent");
  else dr21_name(what, r.f.bad ? "tuser" : "whole", "absent");
  dr21_quota(rng, what);
endtask

// Ending 3: the session is released by an ABORT or by the peer's RST while
// its resend waits behind a frame held on the port
task automatic dr21_release(otoe_rng rng, bit by_rst);
  string                what = by_rst ? "release_rst" : "release_abort";
  otoe_peer_sess        ps = env.peer.by_index(DR21_S);
  bit            [31:0] seq;
  bit            [31:0] nxt;
  bit            [31:0] rcv;
  bit            [31:0] iss_next = dr21_iss + 32'h0777_0000;
  int                   requests;
  int                   rsts = 0;
  int                   others = 0;
  longint               d;
  otoe_trig             keep_t;
  otoe_sq_entry         abort_e = null;
  otoe_tx_rec           r;
  dr21_burst(rng, 4, 100 + rng.range(0, 300), 0, what, seq, requests);
  dr21_hold(what, keep_t);
  dr21_third(what, d);
  wait_cycles(60);
  dr21_requested(what, requests);
  nxt = env.trig.ms[DR21_S].wire_nxt;
  rcv = ps.snd_nxt;
  if (by_rst) begin
    otoe_seg g = life.craft(env.peer, DR21_S, TCP_RST | TCP_ACK, env.cycle);
    g.seq = ps.snd_nxt;
    void'(inject(g, "rst"));
    peer_forget(DR21_S);
    void'(lm.apply(DR21_S, CAUSE_RST_EXACT));
  end else abort_e = host_cmd(OP_ABORT, DR21_S);
  env.aborted[DR21_S]              = 1;
  env.trig.ms[DR21_S].established = 0;
  if (by_rst) wait_event(DR21_S, EV_RESET, 5000, {what, ": reset event"});
  else `OTOE_WAIT(abort_e.completions != 0, 5000, {what, ": ABORT completion"})
  wait_cycles(100);
  if (held_session() != DR21_O) fail_now({what, ": the held order left the port before the release of tready"});
  port_hold(0);
  `OTOE_WAIT(keep_t.outcome_seen && !env.mac_tx.busy(), 3000, {what, ": held order sent"})
  wait_cycles(500);

  // Nothing of the old connection after the third duplicate ACK but the
  // ABORT's RST. The peer misses the lost segment, so that RST lies above its
  // rcv_nxt and the peer drops its side by hand.
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.session != DR21_S || o.f.present[0] <= d) continue;
    if ((o.flags & TCP_SYN) && o.seq == iss_next) break;
    if ((o.flags & TCP_RST) && !by_rst && !o.f.bad) begin
      rsts++;
      if (o.seq != nxt) fail_now($sformatf("%s: RST seq %0d, next new byte %0d", what, o.seq, nxt));
    end else begin
      others++;
      fail_now($sformatf("%s: frame seq %0d len %0d flags %02x%s of the released session at %0d", what, o.seq,
                         o.len, o.flags, o.f.bad ? " (tuser)" : "", o.f.present[0]));
    end
  end
  if (!by_rst && rsts != 1) fail_now($sformatf("%s: %0d RST frames, expected 1", what, rsts));
  if (!by_rst) begin
    `OTOE_WAIT(seen_after(DR21_S, d, TCP_RST) != null, 5000, {what, ": the ABORT's RST at the peer"})
    check_rst(seen_after(DR21_S, d, TCP_RST), nxt, rcv, TCP_RST | TCP_ACK, what);
    peer_forget(DR21_S);
  end
  if (dr21_resends(seq, d, r) == 0) dr21_name(what, "absent", "absent");
  else dr21_name(what, r.f.bad ? "tuser" : "whole", "absent");
  dr21_reopen(what, iss_next);
  dr21_quota(rng, what);
endtask

// Ending 4: an RST of the peer is accepted while the resend is on the wire,
// with tready high, so the resend must end with tuser within 21 cycles of
// the RST's last beat
task automatic dr21_tuser(otoe_rng rng);
  string                what = "tuser";
  otoe_peer_sess        ps = env.peer.by_index(DR21_S);
  bit            [31:0] seq;
  bit            [31:0] iss_next = dr21_iss + 32'h0777_0000;
  int                   requests;
  longint               d;
  longint               start = -1;
  otoe_rx_item          rst_item = null;
  otoe_tx_rec           r;
  dr21_burst(rng, 4, 400 + rng.range(0, 200), 0, what, seq, requests);
  env.mac_tx.ready_pct  = 100;
  env.mac_tx.stall_pct  = 0;
  env.mac_tx.stall_left = 0;
  dr21_third(what, d);

  // the RST goes in as soon as the first beat of the session's next frame shows
  begin
    longint stop = env.cycle + 3000;
    while (start < 0 && env.cycle < stop) begin
      @(negedge clk);
      if (tbif.m_axis_tx_tvalid && !env.mac_tx.in_frame && int'(tbif.m_axis_tx_tdata[47:40]) == DR21_S) begin
        otoe_seg g = life.craft(env.peer, DR21_S, TCP_RST | TCP_ACK, env.cycle);
        start = env.cycle + 1;  // the beat is sampled at the next edge
        g.seq = ps.snd_nxt;
        env.rtx_tuser_ok[DR21_S] = 1;
        rst_item = inject(g, "rst");
        peer_forget(DR21_S);
        void'(lm.apply(DR21_S, CAUSE_RST_EXACT));
        env.aborted[DR21_S]              = 1;
        env.trig.ms[DR21_S].established = 0;
      end
    end
  end
  if (start < 0) fail_now({what, ": no frame of the session after the third duplicate ACK"});
  `OTOE_WAIT(rst_item != null && rst_item.end_cycle >= 0 && !env.mac_tx.busy(), 3000, {what, ": RST and resend ended"})
  env.mac_tx.ready_pct = 90;
  env.mac_tx.stall_pct = 1;
  dr21_requested(what, requests);
  if (dr21_resends(seq, d, r) == 0 || r.f.present[0] < start - 1 || r.f.present[0] > start) begin
    dr21_name(what, "absent", "tuser");
    fail_now({what, ": the session's frame on the wire at the RST was not the resend"});
  end else begin
    $display("dr21_top: %s: resend of %0d bytes from %0d to %0d, RST's last beat at %0d", what, r.len,
             r.f.present[0], r.f.last_xfer, rst_item.end_cycle);
    if (r.f.bad) begin
      dr21_name(what, "tuser", "tuser");
      env.trig.frame_fast[r.f.index] = 1;
      if (r.f.last_xfer > rst_item.end_cycle + 21)
        fail_now($sformatf("%s: the resend ended %0d cycles after the RST's last beat, 21 allowed", what,
                           r.f.last_xfer - rst_item.end_cycle));
    end else dr21_name(what, "whole", "tuser");
  end
  wait_event(DR21_S, EV_RESET, 5000, {what, ": reset event"});
  dr21_reopen(what, iss_next);
  dr21_quota(rng, what);
endtask

task automatic t_dr21_top();
  otoe_rng rng = new(64'(seed) + 21);
  string   names = "";
  dr21_setup(rng);
  dr21_quota(rng, "before the first loss");
  dr21_whole(rng);
  dr21_stale(rng, 0);
  dr21_stale(rng, 60);
  dr21_release(rng, 0);
  dr21_release(rng, 1);
  dr21_tuser(rng);
  foreach (dr21_reached[what]) names = {names, $sformatf(" %s:%s", what, dr21_reached[what])};
  $display("dr21_top: endings reached%s", names);
  if (dr21_reached.num() != 6) fail_now($sformatf("dr21_top: %0d of 6 cases ended", dr21_reached.num()));
  life_final();
endtask
