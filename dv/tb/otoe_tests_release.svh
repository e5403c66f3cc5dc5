// Release tests: a session enters CLOSED with frames reserved, queued and on the wire

typedef enum int {
  REL_ABORT,
  REL_RST,
  REL_RTO
} otoe_rel_e;

localparam int REL_QUOTA = 32;  // cells of the released session, sixteen 128-byte orders
localparam int REL_RTO_T = 40;  // RTO_MIN = RTO_MAX in ticks for the limit case
localparam int REL_LIMIT = 2;
localparam int REL_S = 0;  // the session that is released
localparam int REL_O = 1;  // another session, whose frame holds the port
// Cycles from the last beat of an accepted RST to the last beat of the
// session's frame on the wire, with tready high
localparam int RST_ABORT_BOUND = 21;

bit [31:0] rel_iss = 32'h5A5A_0101;
int        rel_rounds_done = 0;
int        rel_sends_1 = 0;  // SENDs that the release completed with status 1
int        rel_wire_own = 0;  // rounds with a frame of the released session on the wire
int        rel_stale_sent = 0;

// Holds tready low from the next cycle, so that frames queue behind the one on the wire
function automatic void port_hold(bit on);
  env.mac_tx.ready_pct  = on ? 0 : 90;
  env.mac_tx.stall_pct  = on ? 0 : 1;
  env.mac_tx.stall_left = 0;
endfunction

// Session of the frame whose first beat waits on the port (the last byte of
// the next-hop MAC), or -1
function automatic int held_session();
  if (!tbif.m_axis_tx_tvalid || env.mac_tx.cur == null || env.mac_tx.cur.bytes.size() != 0) return -1;
  return int'(tbif.m_axis_tx_tdata[47:40]);
endfunction

// Every byte of the current connection that the session has committed or
// had fetched from the host has reached the peer, and no frame is on the port
// or in the channel
function automatic bit wire_drained(int s);
  otoe_peer_sess  ps = env.peer.by_index(s);
  otoe_model_sess m = env.trig.ms[s];
  int             sent = m.commit_bytes;
  if (env.mac_tx.busy() || env.to_peer.items.size() != 0) return 0;
  foreach (env.host.entries[tag]) begin
    otoe_sq_entry e = env.host.entries[tag];
    if (e.session == s && e.opcode == OP_SEND && e.completions != 0 && e.status == 0 && !e.retired)
      sent += e.payload.size();
  end
  return ps.rcv_nxt == m.wire_nxt && ps.stream.size() >= sent;
endfunction

task automatic rel_setup();
  otoe_rng rng = new(64'(seed) + 77);
  life_port();
  reg_wr(R_RTO_MAX, 1000);
  reg_wr(R_RTO_MIN, 1000);
  env.loss_mode = 1;
  load_template(make_template(rng, 0, 128, 1));
  config_session(REL_S, 1460, 0, 0, 0, 0, REL_QUOTA);
  config_session(REL_O);
  env.rst_expected[REL_S] = 1;
  life_open(REL_S, rel_iss);
  life_open(REL_O, 32'h6B6B_0202);
endtask

// Orders of another session, one a cycle, from now until one is accepted
// after the old order's outcome. Before that both slots are taken and each
// is refused as busy.
task automatic slot_stream(otoe_rng rng, otoe_trig old_t, int limit, output otoe_trig got);
  otoe_trig mine[$];
  longint   stop = env.cycle + limit;
  got = null;
  while (got == null && env.cycle < stop) begin
    mine.push_back(env.trig.trigger(env.cycle + 2, REL_O, 0));
    @(negedge clk);
    foreach (mine[i]) if (got == null && mine[i].sampled && mine[i].accepted) got = mine[i];
  end
  wait_cycles(3);
  foreach (mine[i])
    if (mine[i] != got && mine[i].accepted) env.trig.decide(mine[i], env.cycle + 12, 1, -1, 1);
endtask

// Frames of the released session around the release in cycle rel: the one on
// the wire ends with tuser, and nothing but the release's own RST starts
// before the reopen's SYN. Returns the RST, if any.
function automatic otoe_tx_rec rel_frames(string what, longint rel, bit rst_ok, bit [31:0] iss_next);
  otoe_tx_rec rst = null;
  longint     syn_at = -1;
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.session != REL_S || o.f.last_xfer < rel) continue;
    if (o.f.present[0] <= rel) begin
      if (!o.f.bad)
        fail_now($sformatf("%s: frame of the old connection (seq %0d flags %02x) on the wire at the release in %0d ended without tuser",
                           what, o.seq, o.flags, rel));
      else env.trig.frame_fast[o.f.index] = 1;
      continue;
    end
    if ((o.flags & TCP_SYN) && o.seq == iss_next && syn_at < 0) syn_at = o.f.present[0];
    if (syn_at >= 0 && o.f.present[0] >= syn_at) begin
      if (!(o.flags & TCP_SYN) && !(o.flags & TCP_RST) && seq_lt(o.seq, iss_next))
        fail_now($sformatf("%s: frame seq %0d of the old connection after the reopen's SYN", what, o.seq));
      continue;
    end
    if ((o.flags & TCP_RST) && rst_ok && rst == null) rst = o;
    else
      fail_now($sformatf("%s: frame of the old connection (seq %0d len %0d flags %02x) started %0d cycles after the release",
                         what, o.seq, o.len, o.flags, o.f.present[0] - rel));
  end
  return rst;
endfunction

// One release of session REL_S by kind. A frame of REL_O (or, with own_wire,
// of REL_S) waits on the port while a SEND and an undecided order of REL_S
// queue behind it. In the cycle after the order's abort outcome another
// session's order takes the freed slot, and the old order's late field and
// abort arrive stale_off cycles later. The session is then reopened and its
// cell quota filled exactly.
task automatic release_round(otoe_rng rng, otoe_rel_e kind, int stale_off, bit own_wire);
  otoe_peer_sess        ps = env.peer.by_index(REL_S);
  otoe_life_sess        l = life.get(REL_S);
  otoe_trig             old_t;
  otoe_trig             keep_t;
  otoe_trig             new_t;
  otoe_sq_entry         send_e;
  otoe_sq_entry         open_e = null;
  otoe_tx_rec           rst;
  bit            [31:0] base;
  bit            [31:0] nxt;
  bit            [31:0] rcv;
  bit            [31:0] iss_next = rel_iss + 32'h0777_0000;
  longint               rel;
  string                what = $sformatf("%s round %0d", kind.name(), rel_rounds_done);

  // data in flight, unacknowledged, so that cells are in use at the release
  if (kind == REL_RTO) begin
    reg_wr(R_RTO_MIN, REL_RTO_T);
    reg_wr(R_RTO_MAX, REL_RTO_T);
    reg_wr(R_RTO_LIMIT, REL_LIMIT);
    l.dead = 1;
  end else env.peer.ack_hold = 1;
  base = env.trig.ms[REL_S].wire_nxt;
  host_send(REL_S, random_bytes(rng, kind == REL_RTO ? 200 : 300 + rng.range(0, 300)));
  void'(fire(rng, env.cycle + 4, REL_S, 0));
  // Host messages of REL_O and the data of REL_S must all have left before the
  // port is held, so that the held frame is the order below and not a host
  // frame caught part-way. The dead peer of the RTO case takes nothing in.
  `OTOE_WAIT(env.trig.pending() == 0 && all_complete() && !env.mac_tx.busy() &&
             env.trig.ms[REL_S].wire_nxt != base && wire_drained(REL_O) &&
             (kind == REL_RTO || wire_drained(REL_S)), 10000, {what, ": data in flight"})
  if (kind == REL_RTO) begin
    // The reset comes at the third expiry, REL_RTO_T ticks after the second resend.
    // The RTO from before the new RTO_MAX may run first.
    `OTOE_WAIT(find_resend(REL_S, base, 0) != null, 64 * 1000 + 5000, {what, ": first RTO resend"})
    begin
      int     n = 0;
      longint stop = env.cycle + 64 * REL_RTO_T + 5000;
      while (n < REL_LIMIT && env.cycle < stop) begin
        @(negedge clk);
        n = 0;
        foreach (env.resends[i]) if (env.resends[i].session == REL_S && env.resends[i].seq == base) n++;
      end
      if (n < REL_LIMIT) fail_now($sformatf("%s: %0d RTO resends", what, n));
    end
    wait_cycles(64 * REL_RTO_T - 700);
  end

  // The port is held by a committed order of REL_O (or of REL_S), so that the
  // builder is free to take the SEND of REL_S and hold it, and an undecided
  // order of REL_S takes the second slot.
  port_hold(1);
  keep_t = env.trig.trigger(env.cycle + 2, own_wire ? REL_S : REL_O, 0);
  keep_t.expect_reason = 0;
  env.trig.decide(keep_t, keep_t.cycle + 1, 1);
  `OTOE_WAIT(held_session() == (own_wire ? REL_S : REL_O), 3000, {what, ": order held on the wire"})
  if (own_wire) rel_wire_own++;
  // The SEND goes first: a builder frame of the session is prepared only
  // when no undecided order of the session is ahead of it, and an ABORT
  // waits until the builder has taken the session's earlier SENDs.
  send_e = env.host.submit(OP_SEND, REL_S, random_bytes(rng, 200 + rng.range(0, 200)));
  wait_cycles(400);
  old_t = env.trig.trigger(env.cycle + 2, REL_S, 0);
  old_t.expect_reason = 0;
  wait_cycles(20);
  if (send_e.completions != 0 && send_e.status != 0)
    fail_now($sformatf("%s: SEND completed with status %0d before the release", what, send_e.status));

  // the release
  nxt = env.trig.ms[REL_S].wire_nxt;
  rcv = ps.snd_nxt;
  case (kind)
    REL_ABORT: begin
      void'(host_cmd(OP_ABORT, REL_S));
      open_e = host_cmd(OP_OPEN, REL_S, iss_next);
    end
    REL_RST: begin
      otoe_seg g = life.craft(env.peer, REL_S, TCP_RST | TCP_ACK, env.cycle);
      g.seq = ps.snd_nxt;
      void'(inject(g, "rst"));
      peer_forget(REL_S);
      void'(lm.apply(REL_S, CAUSE_RST_EXACT));
    end
    default: void'(lm.apply(REL_S, CAUSE_RTO_LIMIT));
  endcase
  env.aborted[REL_S] = 1;
  env.trig.ms[REL_S].established = 0;

  // DR-23: the slot that the release frees is taken in the next cycle, and
  // the old order's late field and abort follow
  slot_stream(rng, old_t, kind == REL_RTO ? 64 * REL_RTO_T + 5000 : 5000, new_t);
  if (!old_t.outcome_seen) fail_now({what, ": no outcome of the pending order"});
  rel = old_t.outcome_cycle;
  if (old_t.status != 4) fail_now($sformatf("%s: pending order status %0d, expected 4", what, old_t.status));
  if (new_t == null) fail_now({what, ": no order of another session accepted after the release"});
  else begin
    if (new_t.cycle != rel + 1)
      fail_now($sformatf("%s: first order accepted into the freed slot %0d cycles after the abort outcome, expected 1",
                         what, new_t.cycle - rel));
    env.trig.late(old_t, env.cycle + 2 + stale_off, 0, {rng.next32(), rng.next32()}, -1, 1);
    env.trig.decide(old_t, env.cycle + 2 + stale_off, 0, -1, 1);
    env.trig.late(new_t, env.cycle + 4 + stale_off, 0, {rng.next32(), rng.next32()}, -1, 1);
    env.trig.decide(new_t, env.cycle + 8 + stale_off, 1, -1, 1);
    rel_stale_sent += 2;
  end
  if (kind != REL_ABORT) begin
    wait_event(REL_S, EV_RESET, 5000, {what, ": reset event"});
    open_e = host_cmd(OP_OPEN, REL_S, iss_next);
  end
  `OTOE_WAIT(send_e.completions != 0, 5000, {what, ": completion of the queued SEND"})

  // The peer listens again before the reopen's SYN can reach it. After an
  // ABORT or the RTO limit that is as soon as the release's RST has reached it.
  if (kind == REL_RST) retire_connection(REL_S, 1);
  wait_cycles(20 + stale_off);
  port_hold(0);
  if (kind != REL_RST) begin
    `OTOE_WAIT(seen_after(REL_S, rel, TCP_RST) != null, 5000, {what, ": the release's RST"})
    check_rst(seen_after(REL_S, rel, TCP_RST), nxt, rcv, TCP_RST | TCP_ACK, what);
    if (kind == REL_RTO) begin
      l.dead = 0;
      peer_forget(REL_S);
    end
    `OTOE_WAIT(ps.state == PEER_CLOSED, 100, {what, ": peer closed by the RST"})
    retire_connection(REL_S, 1);
  end
  if (send_e.status != 0 && send_e.status != 1)
    fail_now($sformatf("%s: queued SEND completed with status %0d", what, send_e.status));
  if (send_e.status == 1) rel_sends_1++;
  if (kind == REL_RTO) begin
    reg_wr(R_RTO_MAX, 1000);
    reg_wr(R_RTO_MIN, 1000);
    reg_wr(R_RTO_LIMIT, 8);
  end
  env.peer.ack_hold = 0;
  env.aborted.delete(REL_S);
  ps = env.peer.by_index(REL_S);
  void'(lm.apply(REL_S, CAUSE_SYNACK));
  `OTOE_WAIT(has_event(REL_S, EV_ESTABLISHED) && ps.state == PEER_ESTABLISHED && keep_t.outcome_seen,
             30000, {what, ": reopen"})
  env.trig.ms[REL_S].established = 1;
  env.trig.ms[REL_S].iss         = iss_next;
  rst = rel_frames(what, rel, kind != REL_RST, iss_next);
  if (own_wire && keep_t.status != 4)
    fail_now($sformatf("%s: the session's order on the wire at the release has status %0d, expected 4",
                       what, keep_t.status));
  if (kind != REL_RST && rst == null) fail_now({what, ": no RST on the transmit port"});
  rel_iss = iss_next;

  // every cell of the old connection is back
  env.peer.ack_hold = 1;
  fill_quota(rng, REL_S, REL_QUOTA / 2, what);
  env.peer.ack_hold = 0;
  life_quiet();
  check_state(REL_S, {what, ": after the reopen"});
  rel_rounds_done++;
endtask

task automatic rel_final(string name);
  bit [31:0] v;
  $display("%s: %0d releases, %0d queued SENDs completed with status 1, %0d with the session's own frame on the wire, %0d stale late fields and decisions",
           name, rel_rounds_done, rel_sends_1, rel_wire_own, rel_stale_sent);
  life_final();
endtask

task automatic t_rel_abort();
  otoe_rng rng = new(64'(seed));
  rel_setup();
  release_round(rng, REL_ABORT, 0, 0);
  rel_final("rel_abort");
endtask

task automatic t_rel_rst();
  otoe_rng rng = new(64'(seed));
  rel_setup();
  release_round(rng, REL_RST, 1, 0);
  release_round(rng, REL_RST, 0, 1);
  rel_final("rel_rst");
endtask

task automatic t_rel_rto_limit();
  otoe_rng rng = new(64'(seed));
  rel_setup();
  release_round(rng, REL_RTO, 2, 0);
  rel_final("rel_rto_limit");
endtask

// DR-23 with the stale late field and decision at several distances from the
// new order, after releases by ABORT and by RST
task automatic t_dr23_top();
  otoe_rng rng = new(64'(seed));
  rel_setup();
  for (int k = 0; k < 6; k++) release_round(rng, k % 2 ? REL_RST : REL_ABORT, k, 0);
  rel_final("dr23_top");
endtask

// Twenty resets and reopens of one session, with host messages and orders
// of another session running throughout
task automatic t_rel_rounds();
  otoe_rng rng = new(64'(seed));
  rel_setup();
  for (int k = 0; k < 20; k++) begin
    for (int j = 0; j < 3; j++) host_send(REL_O, random_bytes(rng, 60 + rng.range(0, 900)));
    void'(fire(rng, env.cycle + 3, REL_O, 0));
    release_round(rng, k % 2 ? REL_RST : REL_ABORT, rng.range(0, 4), k % 4 == 3);
  end
  rel_final("rel_rounds");
endtask

// Builder frames cut at a release and SENDs whose payload fetch outlasts it

localparam int REL_CUT_BYTES = 1400;
localparam int REL_CUT_N = 0;  // the cut frame's last beat comes by the cycle of the order's abort outcome

int rel_cut_frames = 0;
int rel_cut_beats_left = 0;  // beats that the cut frames did not send, summed
int rel_late_sends = 0;

// Waits until a frame of the session has started on the port (the last byte
// of the next-hop MAC names the session)
task automatic wait_on_wire(int s, int limit, string what);
  longint stop = env.cycle + limit;
  while (env.cycle < stop &&
         !(env.mac_tx.cur != null && env.mac_tx.cur.bytes.size() >= 8 && env.mac_tx.cur.bytes[5] == 8'(s)))
    @(negedge clk);
  if (env.cycle >= stop) fail_now({what, ": no frame of the session on the port"});
endtask

// The session is released while its frame of a long SEND is on the wire (kind
// REL_ABORT or REL_RST), or while the payload of a SEND is still being read
// (late_fetch, released by the peer's RST). The order placed just before the
// release gives the release cycle on the ports as its abort outcome.
task automatic rel_cut_round(otoe_rng rng, otoe_rel_e kind, bit late_fetch);
  otoe_peer_sess ps = env.peer.by_index(REL_S);
  otoe_trig      old_t;
  otoe_sq_entry  send_e;
  otoe_tx_rec    cut = null;
  otoe_tx_rec    rst;
  otoe_rx_item   rst_item = null;
  bit     [31:0] nxt;
  bit     [31:0] rcv;
  bit     [31:0] iss_next = rel_iss + 32'h0777_0000;
  longint        rel;
  int            bursts;
  int            lat_min = env.mem.lat_min;
  int            lat_max = env.mem.lat_max;
  string         what = $sformatf("%s%s round %0d", kind.name(), late_fetch ? " late fetch" : "", rel_rounds_done);

  env.peer.ack_hold = 1;
  `OTOE_WAIT(env.trig.pending() == 0 && all_complete() && !env.mac_tx.busy() && wire_drained(REL_S),
             10000, {what, ": quiet before the SEND"})
  nxt = env.trig.ms[REL_S].wire_nxt;
  rcv = ps.snd_nxt;

  if (late_fetch) begin
    // The SQ entry read and then the payload read each take about 3,000 cycles
    bursts = env.mem.read_bursts;
    env.mem.lat_min = 3000;
    env.mem.lat_max = 3000;
    send_e = env.host.submit(OP_SEND, REL_S, random_bytes(rng, REL_CUT_BYTES));
    send_e.exp_status = 1;
    `OTOE_WAIT(env.mem.read_bursts >= bursts + 2, 10000, {what, ": payload read issued"})
    env.mem.lat_min = lat_min;
    env.mem.lat_max = lat_max;
    wait_cycles(200);
  end else begin
    port_hold(0);
    env.mac_tx.ready_pct = 100;
    env.mac_tx.stall_pct = 0;
    send_e = env.host.submit(OP_SEND, REL_S, random_bytes(rng, REL_CUT_BYTES));
    wait_on_wire(REL_S, 10000, what);
  end
  old_t = env.trig.trigger(env.cycle + 2, REL_S, 0);
  old_t.expect_reason = 0;
  wait_cycles(4);

  // the release
  if (kind == REL_ABORT) begin
    void'(host_cmd(OP_ABORT, REL_S));
  end else begin
    otoe_seg g = life.craft(env.peer, REL_S, TCP_RST | TCP_ACK, env.cycle);
    g.seq = ps.snd_nxt;
    rst_item = inject(g, "rst");
    peer_forget(REL_S);
    void'(lm.apply(REL_S, CAUSE_RST_EXACT));
  end
  env.aborted[REL_S] = 1;
  env.trig.ms[REL_S].established = 0;
  `OTOE_WAIT(old_t.outcome_seen, 5000, {what, ": outcome of the order placed before the release"})
  rel = old_t.outcome_cycle;
  if (old_t.status != 4) fail_now($sformatf("%s: order status %0d, expected 4", what, old_t.status));
  `OTOE_WAIT(send_e.completions != 0, 10000, {what, ": completion of the SEND"})
  if (late_fetch) begin
    if (send_e.status != 1)
      fail_now($sformatf("%s: SEND whose payload read ended after the release completed with status %0d",
                         what, send_e.status));
    else rel_late_sends++;
  end else if (send_e.status != 0) begin
    fail_now($sformatf("%s: SEND on the wire at the release completed with status %0d", what, send_e.status));
  end

  if (kind == REL_RST) begin
    wait_event(REL_S, EV_RESET, 5000, {what, ": reset event"});
    void'(host_cmd(OP_OPEN, REL_S, iss_next));
    retire_connection(REL_S, 1);
  end else begin
    void'(host_cmd(OP_OPEN, REL_S, iss_next));
    `OTOE_WAIT(seen_after(REL_S, rel, TCP_RST) != null, 5000, {what, ": the release's RST"})
    check_rst(seen_after(REL_S, rel, TCP_RST), nxt, rcv, TCP_RST | TCP_ACK, what);
    `OTOE_WAIT(ps.state == PEER_CLOSED, 100, {what, ": peer closed by the RST"})
  end

  // no byte of the SEND reached the peer
  if (ps.rcv_nxt != nxt)
    fail_now($sformatf("%s: the peer took bytes up to %0d past the release, the old connection ended at %0d",
                       what, ps.rcv_nxt, nxt));
  if (kind == REL_ABORT) retire_connection(REL_S, 1);
  port_hold(0);

  // the frame on the wire at the release, cut short with tuser
  foreach (env.tx_hist[i]) begin
    otoe_tx_rec o = env.tx_hist[i];
    if (o.session == REL_S && o.f.bad && o.f.present[0] <= rel && o.f.last_xfer >= rel - 8) cut = o;
  end
  if (!late_fetch) begin
    int beats = (REL_CUT_BYTES + 54 + 7) / 8;
    if (cut == null) fail_now({what, ": no frame of the session ended with tuser at the release"});
    else begin
      longint last = cut.f.present[cut.f.present.size()-1];
      if (cut.seq != nxt) fail_now($sformatf("%s: cut frame seq %0d, expected %0d", what, cut.seq, nxt));
      if (cut.f.present.size() >= beats)
        fail_now($sformatf("%s: cut frame sent %0d of its %0d beats", what, cut.f.present.size(), beats));
      if (last > rel + REL_CUT_N)
        fail_now($sformatf("%s: cut frame's last beat presented %0d cycles after the order's abort outcome, at most %0d",
                           what, last - rel, REL_CUT_N));
      if (rst_item != null && last > rst_item.end_cycle + RST_ABORT_BOUND)
        fail_now($sformatf("%s: cut frame's last beat presented %0d cycles after the RST's last beat, at most %0d",
                           what, last - rst_item.end_cycle, RST_ABORT_BOUND));
      $display("%s: cut after %0d of %0d beats, last beat %0d cycles from the abort outcome%s", what,
               cut.f.present.size(), beats, last - rel,
               rst_item != null ? $sformatf(" and %0d from the RST's last beat", last - rst_item.end_cycle) : "");
      rel_cut_frames++;
      rel_cut_beats_left += beats - cut.f.present.size();
    end
  end

  env.peer.ack_hold = 0;
  env.aborted.delete(REL_S);
  ps = env.peer.by_index(REL_S);
  void'(lm.apply(REL_S, CAUSE_SYNACK));
  `OTOE_WAIT(has_event(REL_S, EV_ESTABLISHED) && ps.state == PEER_ESTABLISHED, 30000, {what, ": reopen"})
  env.trig.ms[REL_S].established = 1;
  env.trig.ms[REL_S].iss         = iss_next;
  rst = rel_frames(what, rel, kind != REL_RST, iss_next);
  if (kind != REL_RST && rst == null) fail_now({what, ": no RST on the transmit port"});
  rel_iss = iss_next;

  // every cell of the old connection is back
  env.peer.ack_hold = 1;
  fill_quota(rng, REL_S, REL_QUOTA / 2, what);
  env.peer.ack_hold = 0;
  life_quiet();
  check_state(REL_S, {what, ": after the reopen"});
  rel_rounds_done++;
endtask

task automatic t_rel_cut();
  otoe_rng rng = new(64'(seed));
  rel_setup();
  for (int k = 0; k < 4; k++) rel_cut_round(rng, k % 2 ? REL_RST : REL_ABORT, 0);
  rel_cut_round(rng, REL_RST, 1);
  rel_cut_round(rng, REL_RST, 1);
  $display("rel_cut: %0d frames cut at the release, %0d beats left unsent, %0d SENDs fetched after the release completed with status 1",
           rel_cut_frames, rel_cut_beats_left, rel_late_sends);
  if (rel_cut_frames != 4) fail_now($sformatf("%0d of 4 frames cut", rel_cut_frames));
  if (rel_late_sends != 2) fail_now($sformatf("%0d of 2 late SENDs completed with status 1", rel_late_sends));
  rel_final("rel_cut");
endtask
