// Lifecycle limits and timers: FIN resends to RTO_LIMIT, FIN_WAIT_2 timeout,
// keepalive latency, RST into a committed frame, reopen after a failed SEND and
// an ACK that overtakes a commit

localparam bit [15:0] R_FW2_TICKS = 16'h004C;
// Cycles a timer's frame (probe or keepalive) may take from the pipeline to
// its first beat on an idle port, as for a retransmission
localparam int TIMER_BUILD = 16;

// FIN resends reach RTO_LIMIT in FIN_WAIT_1 and in LAST_ACK, and the session
// is reset with an RST and event 2
task automatic fin_limit_case(int s, bit passive, bit [31:0] iss);
  otoe_rng              rng = new(64'(seed) + 64'(s));
  otoe_life_sess        l;
  otoe_peer_sess        ps;
  otoe_life_seen        fins     [$];
  otoe_life_seen        rst = null;
  bit            [31:0] fin_seq;
  longint               c0;
  string                where = passive ? "LAST_ACK" : "FIN_WAIT_1";
  config_session(s);
  life_open(s, iss);
  env.rst_expected[s] = 1;
  ps = env.peer.by_index(s);
  l  = life.get(s);
  host_send(s, random_bytes(rng, 300));
  void'(peer_bytes(rng, s, 200));
  life_quiet();
  if (passive) begin
    life.close(s);
    void'(lm.apply(s, CAUSE_PEER_FIN));
    wait_event(s, EV_PEER_CLOSED, 10000, {where, ": peer-closed event"});
    life_quiet();
  end
  l.dead  = 1;
  c0      = env.cycle;
  fin_seq = env.trig.ms[s].wire_nxt;
  void'(host_cmd(OP_CLOSE, s));
  void'(lm.apply(s, CAUSE_RTO_LIMIT));
  wait_event(s, EV_RESET, 64 * 40 * 8 + 20000, {where, ": reset after the FIN resends"});
  wait_cycles(500);
  foreach (l.seen[i]) begin
    otoe_life_seen v = l.seen[i];
    if (v.cycle <= c0) continue;
    if (v.flags & TCP_FIN) begin
      if (rst != null) fail_now($sformatf("%s: FIN after the RST", where));
      fins.push_back(v);
    end else if (v.flags & TCP_RST) begin
      if (rst != null) fail_now($sformatf("%s: two RSTs", where));
      rst = v;
    end
  end
  if (fins.size() != 4)
    fail_now($sformatf("%s: %0d FINs before the reset with RTO_LIMIT 3, expected 4", where, fins.size()));
  foreach (fins[i])
    if (fins[i].seq != fin_seq) fail_now($sformatf("%s: FIN %0d with seq %0d, expected %0d", where, i, fins[i].seq, fin_seq));
  for (int i = 1; i < fins.size(); i++) begin
    int ticks = int'((fins[i].cycle - fins[i-1].cycle) / 64);
    if (ticks < 39 || ticks > 44)
      fail_now($sformatf("%s: FIN %0d came %0d ticks after the one before, RTO 40", where, i, ticks));
  end
  check_rst(rst, fin_seq + 1, ps.snd_nxt, TCP_RST | TCP_ACK, {where, ": RST at the RTO limit"});
  $display("life_fin_limit: %s, %0d FINs, RST %0d cycles after the last", where, fins.size(),
           rst == null || fins.size() == 0 ? -1 : rst.cycle - fins[fins.size()-1].cycle);
  check_state(s, {where, ": after the RTO limit"});
  l.dead = 0;
  peer_forget(s);
  env.trig.ms[s].established = 0;
  env.aborted[s] = 1;
endtask

task automatic t_life_fin_limit();
  life_port();
  reg_wr(R_RTO_MAX, 40);
  reg_wr(R_RTO_MIN, 40);
  reg_wr(R_RTO_LIMIT, 3);
  fin_limit_case(0, 0, 32'h1212_0101);
  fin_limit_case(1, 1, 32'h3434_0202);
  life_final();
endtask

// FIN_WAIT_2 left after FW2_TICKS with event 7 and nothing sent; with 0 no
// timeout at all
task automatic t_life_fw2();
  otoe_rng              rng = new(64'(seed));
  otoe_life_sess        l;
  otoe_peer_sess        ps;
  otoe_rx_item          ack;
  bit            [31:0] v;
  bit            [31:0] fin_seq;
  longint               at = -1;
  longint               due;
  localparam int        FW2 = 60;
  life_port();
  reg_rd(R_FW2_TICKS, v);
  if (v != 0) fail_now($sformatf("FW2_TICKS reads %0d after reset, expected 0", v));
  reg_wr(R_FW2_TICKS, 32'h00AB_CDEF);
  reg_rd(R_FW2_TICKS, v);
  if (v != 32'h00AB_CDEF) fail_now($sformatf("FW2_TICKS reads %h after a write of 00abcdef", v));
  reg_wr(R_FW2_TICKS, 0);

  // no timeout with 0
  config_session(1);
  life_open(1, 32'h5656_0303);
  host_send(1, random_bytes(rng, 200));
  life_quiet();
  void'(host_cmd(OP_CLOSE, 1));
  void'(lm.apply(1, CAUSE_FIN_ACKED));
  `OTOE_WAIT(life.get(1).fin_in, 10000, "session 1 FIN")
  wait_cycles(64 * 3 * FW2);
  check_state(1, "FIN_WAIT_2 with FW2_TICKS 0");
  env.rst_expected[1] = 1;
  void'(host_cmd(OP_ABORT, 1));
  `OTOE_WAIT(env.peer.by_index(1).state == PEER_CLOSED, 10000, "session 1 RST")
  peer_forget(1);

  // timeout
  reg_wr(R_FW2_TICKS, FW2);
  ts_phase();
  config_session(0);
  life_open(0, 32'h7878_0404);
  ps = env.peer.by_index(0);
  l  = life.get(0);
  host_send(0, random_bytes(rng, 300));
  void'(peer_bytes(rng, 0, 100));
  life_quiet();
  fin_seq = env.trig.ms[0].wire_nxt;
  void'(host_cmd(OP_CLOSE, 0));
  void'(lm.apply(0, CAUSE_FIN_ACKED));
  `OTOE_WAIT(rx_with_ack(0, fin_seq + 1) != null && rx_with_ack(0, fin_seq + 1).end_cycle >= 0,
             10000, "ACK of the FIN")
  ack = rx_with_ack(0, fin_seq + 1);
  wait_cycles(64 * FW2 / 2);
  check_state(0, "FIN_WAIT_2 half way to FW2_TICKS");
  void'(lm.apply(0, CAUSE_FW2_EXPIRE));
  wait_event(0, EV_FW2_TIMEOUT, 64 * FW2 + 10000, "FIN_WAIT_2 timeout event");
  foreach (env.host.records[i])
    if (env.host.records[i].kind == REC_EVENT && env.host.records[i].session == 0 &&
        env.host.records[i].code == EV_FW2_TIMEOUT && at < 0)
      at = env.host.records[i].cycle;
  due = tick_start(tick_at(ack.end_cycle) + FW2);
  $display("life_fw2: event 7 read by the host %0d cycles after the tick FW2_TICKS after the FIN's ACK",
           at - due);
  if (at < due - ts_ref_err)
    fail_now($sformatf("event 7 %0d cycles before FW2_TICKS had passed", due - at));
  if (at > due + TS_CYCLES + TIMER_BOUND + 3000)
    fail_now($sformatf("event 7 read %0d cycles after FW2_TICKS had passed", at - due));
  check_state(0, "after the FIN_WAIT_2 timeout");
  wait_cycles(2000);
  if (seen_count(0, ack.end_cycle) != 0)
    fail_now($sformatf("%0d segments of session 0 after FIN_WAIT_2 was entered", seen_count(0, ack.end_cycle)));

  // the session opens again
  peer_forget(0);
  retire_connection(0);
  life_open(0, 32'h9A9A_0505);
  host_send(0, random_bytes(rng, 500));
  life_final();
endtask

// Keepalives on an idle session, each measured from the tick at which it
// fell due: KEEP_TICKS after the tick of the last segment received
task automatic t_life_keep_latency();
  otoe_rng       rng = new(64'(seed));
  otoe_life_sess l;
  int            n = 0;
  int            lat_lo = 1 << 30;
  int            lat_hi = -(1 << 30);
  localparam int K = 20;
  life_port();
  config_session(0);
  // The keepalive is armed by a received segment, so KEEP_TICKS is set first.
  reg_wr(R_KEEP_TICKS, K);
  life_open(0, 32'hBCBC_0606);
  l = life.get(0);
  host_send(0, random_bytes(rng, 300));
  life_quiet();
  ts_phase();
  `OTOE_WAIT(l.probes >= 8, 10 * K * 64 + 10000, "eight answered keepalives")
  reg_wr(R_KEEP_TICKS, 0);
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec  o = env.tx_hist[i];
    otoe_rx_item last = null;
    longint      early;
    longint      late;
    if (o.session != 0 || o.len != 0 || o.flags != TCP_ACK || o.seq + 1 != env.trig.ms[0].wire_nxt)
      continue;
    foreach (env.rx_log[j]) begin
      otoe_seg g = new();
      if (env.rx_log[j].end_cycle < 0 || env.rx_log[j].end_cycle >= o.f.present[0]) continue;
      if (g.parse(env.rx_log[j].bytes) && g.src_port == remote_port(0)) last = env.rx_log[j];
    end
    if (last == null) continue;
    // the segment may be taken in the tick after its last beat
    early = o.f.present[0] - tick_start(tick_at(last.end_cycle) + K);
    late  = o.f.present[0] - tick_start(tick_at(last.end_cycle + 24) + K);
    if (early < -ts_ref_err)
      fail_now($sformatf("keepalive %0d cycles before KEEP_TICKS had passed", -early));
    if (late > TIMER_BOUND + TIMER_BUILD + ts_ref_err)
      fail_now($sformatf("keepalive %0d cycles after its tick, bound %0d + %0d", late, TIMER_BOUND,
                         TIMER_BUILD));
    $display("life_keep_latency: keepalive at cycle %0d, %0d cycles into tick %0d; last peer frame ended at %0d, %0d cycles into tick %0d; %0d cycles after the tick KEEP_TICKS later",
             o.f.present[0], o.f.present[0] - tick_start(tick_at(o.f.present[0])), tick_at(o.f.present[0]),
             last.end_cycle, last.end_cycle - tick_start(tick_at(last.end_cycle)), tick_at(last.end_cycle),
             early);
    if (int'(late) > lat_hi) lat_hi = int'(late);
    if (int'(early) < lat_lo) lat_lo = int'(early);
    n++;
  end
  $display("life_keep_latency: %0d keepalives, first beat %0d to %0d cycles after the tick (tick phase known to %0d)",
           n, lat_lo, lat_hi, ts_ref_err);
  if (n < 6) fail_now($sformatf("%0d keepalives measured", n));
  life_final();
endtask

// An RST accepted while the session's committed order is on the wire ends the
// frame with tuser within RST_ABORT_BOUND cycles of the RST's last beat
task automatic t_life_rst_commit();
  otoe_rng              rng = new(64'(seed));
  otoe_peer_sess        ps;
  bit            [31:0] iss = 32'hCDCD_0707;
  int                   aborted = 0;
  int                   delay_hi = -1000;
  life_port();
  load_template(make_template(rng, 0, 128, 1));
  config_session(0);
  env.rst_expected[0] = 1;
  env.mac_tx.ready_pct = 100;
  life_open(0, iss);
  for (int k = 0; k < 8; k++) begin
    otoe_trig      t;
    otoe_seg       g;
    otoe_rx_item   it = null;
    longint        rst_end;
    longint        rl;
    // The rule leaves the frame no room to end normally: 25 beats from its
    // first, against the RST's last beat 1 or 2 cycles after that plus 21.
    int            off = 1 + k % 2;
    string         what = $sformatf("round %0d", k);
    ps = env.peer.by_index(0);
    host_send(0, random_bytes(rng, 200));
    life_quiet();
    t = env.trig.trigger(env.cycle + 20, 0, 0);
    t.expect_reason = 0;
    env.trig.decide(t, t.cycle + 1, 1);
    rst_end = t.cycle + 3 + off;
    rl      = rst_end - DUPACK_BEATS;
    while (env.cycle < rl - 1) @(negedge clk);
    g     = life.craft(env.peer, 0, TCP_RST | TCP_ACK, env.cycle);
    g.seq = ps.snd_nxt;
    it    = inject(g, "rst");
    peer_forget(0);
    void'(lm.apply(0, CAUSE_RST_EXACT));
    env.trig.ms[0].established = 0;
    env.aborted[0] = 1;
    `OTOE_WAIT(t.outcome_seen && it.end_cycle >= 0, 3000, {what, ": outcome of the committed order"})
    if (t.frame == null) fail_now({what, ": the order's frame did not start"});
    else begin
      longint last = t.frame.present[t.frame.present.size()-1];
      int     delay = int'(last - it.end_cycle);
      if (t.status == 4) begin
        aborted++;
        if (delay > delay_hi) delay_hi = delay;
        if (delay > RST_ABORT_BOUND)
          fail_now($sformatf("%s: frame ended %0d cycles after the RST's last beat, bound %0d", what,
                             delay, RST_ABORT_BOUND));
      end else if (delay > RST_ABORT_BOUND)
        fail_now($sformatf("%s: committed frame ran %0d cycles past the RST's last beat with status %0d",
                           what, delay, t.status));
    end
    wait_event(0, EV_RESET, 5000, {what, ": reset event"});
    retire_connection(0, 1);
    env.aborted.delete(0);
    iss = iss + 32'h0101_0000;
    life_open(0, iss);
  end
  env.mac_tx.default_ready();
  $display("life_rst_commit: %0d of 8 committed frames aborted by the RST, largest %0d cycles after its last beat",
           aborted, delay_hi);
  if (aborted == 0) fail_now("no committed frame was aborted by an RST");
  life_final();
endtask

// ABORT and OPEN right behind a SEND whose payload read failed. The OPEN
// waits for the failed SEND's cells, which come back once the SENDs ahead of
// it are taken, and the reopened session then has its whole quota.
task automatic t_life_open_after_fail();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  otoe_sq_entry  bad;
  otoe_sq_entry  ab;
  otoe_sq_entry  op;
  bit     [31:0] v;
  bit     [31:0] iss = 32'hDEDE_0808;
  life_port();
  reg_wr(R_RTO_MIN, 1000);
  load_template(make_template(rng, 0, 128, 1));
  config_session(0, 1460, 0, 0, 0, 0, REL_QUOTA);
  config_session(1);
  env.rst_expected[0] = 1;
  life_open(0, iss);
  life_open(1, 32'hEFEF_0909);
  ps = env.peer.by_index(0);

  // two SENDs wait behind an order held on the port, the third fails
  port_hold(1);
  begin
    otoe_trig t = env.trig.trigger(env.cycle + 2, 1, 0);
    t.expect_reason = 0;
    env.trig.decide(t, t.cycle + 1, 1);
  end
  `OTOE_WAIT(held_session() == 1, 3000, "order held on the wire")
  host_send(0, random_bytes(rng, 600));
  host_send(0, random_bytes(rng, 400));
  env.mem.add_error(64'h0000_0004_0000_0000, 64'h0000_0004_0001_0000);
  env.host.pay_next = 64'h0000_0004_0000_0000;
  bad = env.host.submit(OP_SEND, 0, random_bytes(rng, 700));
  bad.exp_status = 4;
  env.host.pay_next = 64'h0000_0003_8000_0000;
  `OTOE_WAIT(bad.completions != 0, 10000, "completion of the SEND that failed")
  wait_cycles(200);
  reg_rd(R_DMA_STATUS, v);
  if (!v[0] || !v[2]) fail_now($sformatf("DMA_STATUS %h after a payload read error", v));
  reg_wr(R_IRQ_CAUSE, 32'h2);
  reg_wr(R_DMA_CTRL, 2);
  reg_wr(R_DMA_CTRL, 3);

  // ABORT and OPEN at once, then the port runs again
  ab = host_cmd(OP_ABORT, 0);
  env.aborted[0] = 1;
  iss = iss + 32'h0333_0000;
  op = host_cmd(OP_OPEN, 0, iss);
  wait_cycles(300);
  port_hold(0);

  // The peer listens again in the cycle the RST reaches it. The reopen's SYN
  // can follow the RST before the host has read the ABORT's completion.
  `OTOE_WAIT(ps.state == PEER_CLOSED, 10000, "the ABORT's RST")
  retire_connection(0, 1);
  env.aborted.delete(0);
  `OTOE_WAIT(ab.completions != 0, 10000, "completion of the ABORT")
  ps = env.peer.by_index(0);
  void'(lm.apply(0, CAUSE_SYNACK));
  `OTOE_WAIT(has_event(0, EV_ESTABLISHED) && ps.state == PEER_ESTABLISHED, 30000, "reopen after the failed SEND")

  // nothing of the old connection after the RST
  begin
    longint rst_at = -1;
    foreach (env.tx_hist[i])
      if (env.tx_hist[i].session == 0 && (env.tx_hist[i].flags & TCP_RST) && rst_at < 0)
        rst_at = env.tx_hist[i].f.present[0];
    if (rst_at < 0) fail_now("no RST of the ABORT on the transmit port");
    foreach (env.tx_hist[i])
      if (env.tx_hist[i].session == 0 && rst_at >= 0 && env.tx_hist[i].f.present[0] > rst_at &&
          !(env.tx_hist[i].flags & TCP_SYN) && seq_lt(env.tx_hist[i].seq, iss))
        fail_now($sformatf("frame of the old connection (seq %0d len %0d) started %0d cycles after the ABORT's RST",
                           env.tx_hist[i].seq, env.tx_hist[i].len, env.tx_hist[i].f.present[0] - rst_at));
  end
  env.trig.ms[0].established = 1;
  env.trig.ms[0].iss         = iss;
  if (op.status != 0) fail_now($sformatf("OPEN after the failed SEND completed with status %0d", op.status));
  env.peer.ack_hold = 1;
  fill_quota(rng, 0, REL_QUOTA / 2, "after the reopen");
  env.peer.ack_hold = 0;
  life_final();
endtask

// An ACK of a committed order whose last beat comes 0 to 11 cycles after the
// order's last beat, so that the pipeline may see snd_una pass the segment
// before its commit lands in the retransmission buffer. The segment is never
// resent and its cells come back.
task automatic t_life_commit_una();
  otoe_rng       rng = new(64'(seed));
  otoe_peer_sess ps;
  life_port();
  load_template(make_template(rng, 0, 128, 1));
  config_session(0, 1460, 0, 0, 0, 0, REL_QUOTA);
  life_open(0, 32'hF1F1_0A0A);
  env.mac_tx.ready_pct = 100;
  env.mac_tx.stall_pct = 0;
  ps = env.peer.by_index(0);
  for (int k = 0; k < 12; k++) begin
    otoe_trig      t;
    otoe_seg       g;
    otoe_rx_item   it;
    bit     [31:0] seq;
    longint        first;
    longint        ack_end;
    life_quiet();
    seq = env.trig.ms[0].wire_nxt;
    t   = env.trig.trigger(env.cycle + 10, 0, 0);
    t.expect_reason = 0;
    env.trig.decide(t, t.cycle + 1, 1);
    // 66 + 128 bytes are 25 beats, the first 3 cycles after the trigger
    first   = t.cycle + 3;
    ack_end = first + 24 + k;
    while (env.cycle < ack_end - DUPACK_BEATS - 1) @(negedge clk);
    g     = life.craft(env.peer, 0, TCP_ACK, env.cycle);
    g.ack = seq + 32'd128;
    it    = inject(g, "inject");
    `OTOE_WAIT(t.outcome_seen && it.end_cycle >= 0, 3000, "order and its early ACK")
    if (t.status != 0) fail_now($sformatf("round %0d: order status %0d", k, t.status));
    else if (t.frame != null)
      otoe_log::info($sformatf("round %0d: ACK ended %0d cycles after the order's last beat", k,
                               it.end_cycle - t.frame.last_xfer));
  end
  life_quiet();
  wait_cycles(64 * 200);
  foreach (env.resends[i])
    if (env.resends[i].session == 0) fail_now($sformatf("seq %0d resent", env.resends[i].seq));
  env.peer.ack_hold = 1;
  fill_quota(rng, 0, REL_QUOTA / 2, "after the early ACKs");
  env.peer.ack_hold = 0;
  env.mac_tx.default_ready();
  env.mac_tx.stall_pct = 1;
  life_final();
endtask
