// Test steps shared by the top-level tests, included in otoe_tb

localparam bit [47:0] PORT_MAC = 48'h02_00_00_00_00_01;
localparam bit [31:0] PORT_IP = 32'h0A_00_00_01;
localparam bit [31:0] PEER_IP = 32'h0A_00_00_02;

bytes_t no_bytes;

function automatic bit [47:0] peer_mac(int s);
  return 48'h02_00_00_00_01_00 | 48'(s);
endfunction

function automatic bit [15:0] local_port(int s);
  return 16'(10000 + s);
endfunction

function automatic bit [15:0] remote_port(int s);
  return 16'(20000 + s);
endfunction

function automatic void idle_inputs();
  tbif.s_trig_valid     = 1'b0;
  tbif.s_trig_session   = '0;
  tbif.s_trig_template  = '0;
  tbif.s_late_valid     = 1'b0;
  tbif.s_late_tag       = '0;
  tbif.s_late_index     = '0;
  tbif.s_late_data      = '0;
  tbif.s_decide_valid   = 1'b0;
  tbif.s_decide_tag     = '0;
  tbif.s_decide_commit  = 1'b0;
  tbif.s_axis_rx_tvalid = 1'b0;
  tbif.s_axis_rx_tdata  = '0;
  tbif.s_axis_rx_tkeep  = '0;
  tbif.s_axis_rx_tlast  = 1'b0;
  tbif.s_axis_rx_tuser  = 1'b0;
  tbif.m_axis_tx_tready = 1'b0;
  tbif.s_axil_awvalid   = 1'b0;
  tbif.s_axil_awaddr    = '0;
  tbif.s_axil_awprot    = '0;
  tbif.s_axil_wvalid    = 1'b0;
  tbif.s_axil_wdata     = '0;
  tbif.s_axil_wstrb     = '0;
  tbif.s_axil_bready    = 1'b0;
  tbif.s_axil_arvalid   = 1'b0;
  tbif.s_axil_araddr    = '0;
  tbif.s_axil_arprot    = '0;
  tbif.s_axil_rready    = 1'b0;
  tbif.m_axi_awready    = 1'b0;
  tbif.m_axi_wready     = 1'b0;
  tbif.m_axi_bvalid     = 1'b0;
  tbif.m_axi_bid        = '0;
  tbif.m_axi_bresp      = '0;
  tbif.m_axi_arready    = 1'b0;
  tbif.m_axi_rvalid     = 1'b0;
  tbif.m_axi_rid        = '0;
  tbif.m_axi_rdata      = '0;
  tbif.m_axi_rresp      = '0;
  tbif.m_axi_rlast      = 1'b0;
endfunction

function automatic void fail_now(string why);
  otoe_log::error(why);
endfunction

task automatic wait_cycles(int n);
  repeat (n) @(negedge clk);
endtask

// Waits for a condition checked every cycle; a time-out is an error.
`define OTOE_WAIT(cond, limit, what) \
  begin \
    longint wait_end = env.cycle + (limit); \
    while (!(cond) && env.cycle < wait_end) @(negedge clk); \
    if (!(cond)) fail_now($sformatf("time-out waiting for %s", what)); \
  end

task automatic reg_wr(bit [15:0] addr, bit [31:0] data);
  otoe_reg_op op = env.axil.write(addr, data);
  `OTOE_WAIT(op.done, 2000, $sformatf("register write %h", addr))
  if (op.resp != 0) fail_now($sformatf("register write %h: bresp %0d", addr, op.resp));
endtask

task automatic reg_rd(bit [15:0] addr, output bit [31:0] data);
  otoe_reg_op op = env.axil.read(addr);
  `OTOE_WAIT(op.done, 2000, $sformatf("register read %h", addr))
  if (op.resp != 0) fail_now($sformatf("register read %h: rresp %0d", addr, op.resp));
  data = op.data;
endtask

task automatic reset_engine(int cycles = 4);
  tbif.rst <= 1'b1;
  wait_cycles(cycles);
  tbif.rst <= 1'b0;
  env.host.reset_state();
  `OTOE_WAIT(env.init_done, 4 * SESSIONS + 200, "init done")
endtask

// Port and timer setup: a tick of 64 cycles keeps timers short.
task automatic init_port(int wscale = 7);
  bit [31:0] v;
  reg_rd(R_ID, v);
  if (v != 32'h4F544F45) fail_now($sformatf("ID reads %h", v));
  reg_rd(R_VERSION, v);
  if (v != 32'h00010000) fail_now($sformatf("VERSION reads %h", v));
  reg_rd(R_STATUS, v);
  if (!v[0]) fail_now("STATUS.INIT_DONE clear after init");
  reg_wr(R_PORT_MAC_LO, PORT_MAC[31:0]);
  reg_wr(R_PORT_MAC_HI, {16'h0, PORT_MAC[47:32]});
  reg_wr(R_PORT_IP, PORT_IP);
  reg_wr(R_RCV_WND, 65535);
  reg_wr(R_RCV_WSCALE, wscale);
  reg_wr(R_TS_TICK, 64);
  // The minimum RTO covers the queueing of an ACK behind two 1,518-byte peer frames.
  reg_wr(R_RTO_MIN, 40);
  reg_wr(R_RTO_INIT, 100);
  reg_wr(R_RTO_MAX, 1000);
  reg_wr(R_DACK_TICKS, 2);
  env.peer.port_mac = PORT_MAC;
  env.peer.port_ip  = PORT_IP;
endtask

task automatic init_rings(int sq_log = 4, int rq_log = 12);
  env.host.sq_log = sq_log;
  env.host.rq_log = rq_log;
  reg_wr(R_SQ_BASE_LO, env.host.sq_base[31:0]);
  reg_wr(R_SQ_BASE_HI, env.host.sq_base[63:32]);
  reg_wr(R_SQ_SIZE, sq_log);
  reg_wr(R_RQ_BASE_LO, env.host.rq_base[31:0]);
  reg_wr(R_RQ_BASE_HI, env.host.rq_base[63:32]);
  reg_wr(R_RQ_SIZE, rq_log);
  reg_wr(R_DMA_CTRL, 3);
  env.host.running = 1;
endtask

task automatic config_session(int s, int mss = 1460, bit framing = 0, int framing_tpl = 0,
                              int tb_period = 0, int tb_burst = 0, int quota = 2048,
                              int wscale = 7, int options = 'h70);
  bit            [31:0] v;
  otoe_peer_sess        ps;
  reg_wr(R_SESS_SEL, s);
  reg_wr(R_SESS_LOCAL_PORT, local_port(s));
  reg_wr(R_SESS_REMOTE_PORT, remote_port(s));
  reg_wr(R_SESS_REMOTE_IP, PEER_IP);
  reg_wr(R_SESS_NH_MAC_LO, peer_mac(s) & 48'hFFFF_FFFF);
  reg_wr(R_SESS_NH_MAC_HI, {16'h0, peer_mac(s) >> 32});
  reg_wr(R_SESS_MSS, mss);
  reg_wr(R_SESS_OPT, 32'(options) | 32'(wscale));
  reg_wr(R_SESS_FRAMING, {23'h0, framing, 8'(framing_tpl)});
  reg_wr(R_SESS_TBUCKET, {8'h0, 8'(tb_burst), 16'(tb_period)});
  reg_wr(R_SESS_QUOTA, quota);
  reg_wr(R_SESS_CMD, 1);
  `OTOE_WAIT(1, 1, "")
  begin
    int tries = 0;
    do begin
      reg_rd(R_SESS_CMD, v);
      tries++;
    end while (v[0] && tries < 100);
    if (v[0]) fail_now($sformatf("SESS_CMD busy for session %0d", s));
    if (v[1]) fail_now($sformatf("session %0d configuration refused", s));
  end
  ps = env.peer.find(PEER_IP, remote_port(s), local_port(s));
  if (ps == null) ps = env.peer.add(s, PEER_IP, remote_port(s), local_port(s), peer_mac(s));
  if (!env.trig.ms.exists(s)) env.trig.ms[s] = new();
  env.trig.ms[s].configured = 1;
  env.trig.ms[s].tb_period  = tb_period;
  env.trig.ms[s].tb_burst   = tb_burst;
  env.rx_framing[s]         = framing;
endtask

function automatic bit has_event(int s, int code);
  foreach (env.host.records[i])
  if (env.host.records[i].kind == REC_EVENT && env.host.records[i].session == s &&
      env.host.records[i].code == code)
    return 1;
  return 0;
endfunction

task automatic open_session(int s, bit [31:0] iss);
  otoe_sq_entry  e = env.host.submit(OP_OPEN, s, no_bytes, iss);
  otoe_peer_sess ps = env.peer.by_index(s);
  e.exp_status = 0;
  // The ESTABLISHED record can reach the host before the handshake's last ACK
  // reaches the peer, when tready holds that ACK back.
  `OTOE_WAIT(has_event(s, 1) && ps.state == PEER_ESTABLISHED, 20000, $sformatf(
             "ESTABLISHED event of session %0d", s))
  if (ps.state != PEER_ESTABLISHED) fail_now($sformatf("peer %0d not established", s));
  if (ps.irs != iss) fail_now($sformatf("session %0d SYN seq %0d, ISS %0d", s, ps.irs, iss));
  if (ps.engine_mss != 1460 || !ps.ws_on || ps.engine_ws != 7 || !ps.ts_on || !ps.sack_on)
    fail_now($sformatf(
             "session %0d SYN: MSS %0d, WS %0d/%0d, TS %0d, SACK %0d",
             s,
             ps.engine_mss,
             ps.ws_on,
             ps.engine_ws,
             ps.ts_on,
             ps.sack_on
             ));
  env.trig.ms[s].established = 1;
  env.trig.ms[s].iss         = iss;
endtask

task automatic load_template(otoe_tpl p);
  bit [31:0] v;
  bit        refused;
  reg_wr(R_TPL_SEL, p.id);
  for (int w = 0; w < (p.len + 31) / 32; w++) begin
    reg_wr(R_TPL_WORD, w);
    for (int i = 0; i < 8; i++)
    reg_wr(R_TPL_DATA0 + 16'(4 * i), {
           p.data[32*w+4*i+3], p.data[32*w+4*i+2], p.data[32*w+4*i+1], p.data[32*w+4*i]});
    reg_wr(R_TPL_CMD, 1);
  end
  reg_wr(R_TPL_LEN, p.len);
  for (int i = 0; i < 4; i++) reg_wr(R_TPL_LATE0 + 16'(4 * i), p.late_reg(i));
  reg_wr(R_TPL_COMP, p.comp_reg());
  reg_wr(R_TPL_MLEN, p.mlen_reg());
  reg_wr(R_TPL_CMD, 2);
  reg_rd(R_TPL_CMD, v);
  refused = v[1];
  if (refused == p.desc_ok())
    fail_now($sformatf(
             "template %0d: REFUSED %0d, descriptor rule says %0d", p.id, refused, !p.desc_ok()));
  begin
    int tries = 0;
    do begin
      reg_rd(R_STATUS, v);
      tries++;
    end while (v[1] && tries < 200);
    if (v[1]) fail_now("STATUS.TPL_BUSY stuck");
  end
  env.trig.tpls[p.id]      = p;
  env.trig.tpl_valid[p.id] = !refused;
endtask

// A template of random bytes; late fields early in the payload and the
// compensation field in a later beat.
function automatic otoe_tpl make_template(otoe_rng rng, int id, int len, int lates);
  otoe_tpl p = new();
  p.id  = id;
  p.len = len;
  for (int j = 0; j < 128; j++) p.data[j] = (j < len) ? 8'(rng.next32()) : 8'h00;
  for (int i = 0; i < lates && i < 4; i++) begin
    p.late_en[i]  = 1;
    p.late_off[i] = 2 + 10 * i;
    p.late_w[i]   = 1 + rng.range(0, 7);
    if (p.late_off[i] + p.late_w[i] > len - 20) p.late_en[i] = 0;
  end
  if (len >= 64 || p.late_en[0]) begin
    p.comp_en  = 1;
    p.comp_off = len - 2;
  end
  if (!p.desc_ok()) begin
    foreach (p.late_en[i]) p.late_en[i] = 0;
    p.comp_en = 0;
  end
  return p;
endfunction

// Schedules every enabled late field and a commit shortly after the trigger.
function automatic otoe_trig fire(otoe_rng rng, longint at, int s, int tpl, bit commit = 1);
  otoe_trig t = env.trig.trigger(at, s, tpl);
  otoe_tpl  p;
  if (env.trig.tpls.exists(tpl)) begin
    p = env.trig.tpls[tpl];
    for (int i = 0; i < 4; i++)
    if (p.late_en[i]) env.trig.late(t, at + 1 + i, i, {rng.next32(), rng.next32()}, -1, 1);
  end
  env.trig.decide(t, at + 5, commit, -1, 1);
  return t;
endfunction

function automatic bytes_t random_bytes(otoe_rng rng, int n);
  bytes_t b;
  for (int i = 0; i < n; i++) b.push_back(8'(rng.next32()));
  return b;
endfunction

function automatic int effective_mss(int s);
  otoe_peer_sess ps = env.peer.by_index(s);
  int            m = ps.mss_offer;
  return m - (ps.ts_on ? 12 : 0);
endfunction

task automatic host_send(int s, bytes_t payload, int exp_status = 0);
  otoe_sq_entry e = env.host.submit(OP_SEND, s, payload);
  e.exp_status = exp_status;
endtask

function automatic bit all_complete();
  if (env.host.pending.size() != 0) return 0;
  foreach (env.host.entries[t]) if (env.host.entries[t].completions == 0) return 0;
  return 1;
endfunction

function automatic bit peers_settled();
  foreach (env.peer.sess[i]) begin
    otoe_peer_sess  ps = env.peer.sess[i];
    otoe_model_sess m;
    if (ps.state != PEER_ESTABLISHED) continue;
    if (!env.trig.ms.exists(ps.index) || env.aborted.exists(ps.index)) continue;
    m = env.trig.ms[ps.index];
    if (m.wire_init && ps.rcv_nxt != m.wire_nxt) return 0;
    if (ps.snd_una != ps.iss + 1 + 32'(ps.out.size())) return 0;
    if (ps.ack_pending) return 0;
    // A SEND completes when its payload is fetched, so a completed message may
    // still be on its way to the peer.
    if (ps.stream.size() < m.commit_bytes + (env.host.send_bytes.exists(ps.index) ?
                                               env.host.send_bytes[ps.index] : 0))
      return 0;
  end
  return env.to_peer.items.size() == 0 && env.to_engine.items.size() == 0 && env.mac_rx.idle();
endfunction

function automatic bit rx_all_delivered();
  int want[int];
  int got [int];
  foreach (env.rx_msg_sess[i]) begin
    if (!want.exists(env.rx_msg_sess[i])) want[env.rx_msg_sess[i]] = 0;
    want[env.rx_msg_sess[i]] += env.rx_msg_len[i];
  end
  foreach (env.host.records[i])
  if (env.host.records[i].kind == REC_MESSAGE) begin
    if (!got.exists(env.host.records[i].session)) got[env.host.records[i].session] = 0;
    got[env.host.records[i].session] += env.host.records[i].data.size();
  end
  foreach (want[s]) if (!got.exists(s) || got[s] < want[s]) return 0;
  return 1;
endfunction

function automatic string not_settled();
  string d = "";
  if (env.trig.pending() != 0)
    d = {d, $sformatf(" %0d trigger actions or frames", env.trig.pending())};
  if (env.host.pending.size() != 0)
    d = {d, $sformatf(" %0d entries unwritten", env.host.pending.size())};
  foreach (env.host.entries[t])
  if (env.host.entries[t].completions == 0) d = {d, $sformatf(" tag %0d incomplete", t)};
  foreach (env.peer.sess[i]) begin
    otoe_peer_sess ps = env.peer.sess[i];
    if (ps.state != PEER_ESTABLISHED || !env.trig.ms.exists(ps.index)) continue;
    if (env.trig.ms[ps.index].wire_init && ps.rcv_nxt != env.trig.ms[ps.index].wire_nxt)
      d = {
        d,
        $sformatf(
            " session %0d peer at %0d, wire at %0d",
            ps.index,
            ps.rcv_nxt,
            env.trig.ms[ps.index].wire_nxt
        )
      };
    if (ps.snd_una != ps.iss + 1 + 32'(ps.out.size()))
      d = {d, $sformatf(" session %0d peer data unacknowledged", ps.index)};
  end
  if (!rx_all_delivered()) d = {d, " receive records missing"};
  return d;
endfunction

task automatic wait_quiet(int limit = 50000);
  `OTOE_WAIT(env.trig.pending() == 0 && all_complete() && peers_settled() && rx_all_delivered(),
             limit, {"traffic to drain:", not_settled()})
  wait_cycles(200);
endtask

task automatic check_counter(int offset, int expected, string name);
  bit [31:0] v;
  reg_rd(R_CNT_BASE + 16'(offset), v);
  if (v != 32'(expected)) fail_now($sformatf("counter %s is %0d, model %0d", name, v, expected));
endtask

// Per-session status read compared with the model. Its result goes on its own
// line (sesscnt_<test>) rather than into the test's error count.
string sess_cnt_result = "";
int    sess_cnt_errors = 0;
string sess_cnt_first = "";

function automatic void sess_cnt_error(string msg);
  if (sess_cnt_errors == 0) sess_cnt_first = $sformatf("cycle %0d: %s", env.cycle, msg);
  sess_cnt_errors++;
  if (sess_cnt_errors <= 10) $display("[%0d] SESSION COUNTER %s", env.cycle, msg);
endfunction

task automatic sess_cnt_compare(int s, bit [15:0] addr, string name, bit [31:0] expected);
  bit [31:0] v;
  reg_rd(addr, v);
  if (v != expected)
    sess_cnt_error($sformatf("session %0d %s reads %0d, model %0d", s, name, v, expected));
endtask

// A reading that the model can place only within a range
task automatic sess_cnt_range(int s, bit [15:0] addr, string name, int lo, int hi);
  bit [31:0] v;
  reg_rd(addr, v);
  if (v < 32'(lo) || v > 32'(hi))
    sess_cnt_error($sformatf("session %0d %s reads %0d, model %0d to %0d", s, name, v, lo, hi));
endtask

function automatic int count_of(ref int counts[int], input int s);
  return counts.exists(s) ? counts[s] : 0;
endfunction

// Reads every established session's status once traffic has drained. The
// sequence fields must match the wire and the peer, the segment counts the
// frames the models saw on the two MAC ports.
task automatic check_sess_counters();
  int checked = 0;
  foreach (env.peer.sess[i]) begin
    otoe_peer_sess ps = env.peer.sess[i];
    int            s = ps.index;
    bit     [31:0] v;
    int            tries = 0;
    if (ps.state != PEER_ESTABLISHED || env.aborted.exists(s) || !env.trig.ms.exists(s)) continue;
    if (!env.trig.ms[s].established) continue;
    reg_wr(R_SESS_SEL, s);
    reg_wr(R_SESS_CMD, 2);
    do begin
      reg_rd(R_SESS_CMD, v);
      tries++;
    end while (v[0] && tries < 100);
    if (v[0]) begin
      sess_cnt_error($sformatf("status read of session %0d stays busy", s));
      continue;
    end
    if (env.trig.ms[s].wire_init) sess_cnt_compare(s, R_SESS_ST_SND_NXT, "SND_NXT", env.trig.ms[s].wire_nxt);
    sess_cnt_compare(s, R_SESS_ST_SND_UNA, "SND_UNA", ps.rcv_nxt);
    sess_cnt_compare(s, R_SESS_ST_RCV_NXT, "RCV_NXT", ps.snd_nxt);
    if (count_of(env.sess_tx_open, s) == 0)
      sess_cnt_compare(s, R_SESS_ST_TX_SEGMENTS, "TX_SEGMENTS", count_of(env.sess_tx, s));
    else
      sess_cnt_range(s, R_SESS_ST_TX_SEGMENTS, "TX_SEGMENTS", count_of(env.sess_tx, s),
                     count_of(env.sess_tx, s) + count_of(env.sess_tx_open, s));
    sess_cnt_compare(s, R_SESS_ST_RX_SEGMENTS, "RX_SEGMENTS", count_of(env.sess_rx, s));
    sess_cnt_compare(s, R_SESS_ST_RETRANSMITS, "RETRANSMITS", count_of(env.sess_rtx, s));
    if (env.drops_known && !env.loss_mode && !env.dupack_ok)
      sess_cnt_compare(s, R_SESS_ST_DROPS, "DROPS", 0);
    checked++;
  end
  if (sess_cnt_errors == 0)
    sess_cnt_result = $sformatf("PASS sesscnt_%s", test_name);
  else
    sess_cnt_result = $sformatf("FAIL sesscnt_%s: %s (%0d mismatches)", test_name, sess_cnt_first,
                                sess_cnt_errors);
  $display("%s: %0d sessions read", test_name, checked);
endtask

// End-of-test checks against the reference model.
task automatic final_checks(bit counters = 1);
  env.collect_host_msgs();
  foreach (env.trig.ms[s]) env.check_stream(s, env.aborted.exists(s));
  begin
    bit seen[int];
    foreach (env.rx_msg_sess[i]) seen[env.rx_msg_sess[i]] = 1;
    foreach (seen[s]) env.check_rx(s);
  end
  foreach (env.trig.trigs[i]) begin
    otoe_trig t = env.trig.trigs[i];
    if (!t.sampled) fail_now($sformatf("trig %0d never driven", t.id));
    else if (t.accepted && !t.outcome_seen)
      fail_now($sformatf("trig %0d (tag %0d) has no outcome", t.id, t.tag));
  end
  foreach (env.bad_frames[i])
    if (!env.trig.frame_fast.exists(env.bad_frames[i].index) &&
        !env.cut_at_release(env.bad_frames[i]))
      fail_now($sformatf(
               "frame %0d ended with tuser but no outcome names it", env.bad_frames[i].index));
  foreach (env.host.entries[tag])
    if (env.host.entries[tag].completions != 1)
      fail_now($sformatf(
               "SQ entry tag %0d has %0d completions", tag, env.host.entries[tag].completions));
  if (counters) begin
    check_counter(C_TRIG_ACCEPT, env.trig.accepted, "TRIG_ACCEPT");
    check_counter(C_TRIG_REFUSE, env.trig.refused, "TRIG_REFUSE");
    check_counter(C_FP_COMMIT, env.trig.status_count[0], "FP_COMMIT");
    check_counter(C_LATE_MISS, env.trig.status_count[2], "LATE_MISS");
    check_counter(C_NO_DECISION, env.trig.status_count[3], "NO_DECISION");
    check_counter(C_STALE_TAG, env.trig.stale, "STALE_TAG");
    check_counter(C_SQ_ENTRIES, env.host.entries.num(), "SQ_ENTRIES");
  end
  check_sess_counters();
endtask

// Bring-up shared by most tests: port, rings and n established sessions.
task automatic bring_up(int sessions, int wscale = 7);
  reset_engine();
  init_port(wscale);
  init_rings();
  for (int s = 0; s < sessions; s++) config_session(s);
  for (int s = 0; s < sessions; s++) open_session(s, 32'h1111_0000 * (s + 1) + 32'h0000_0101);
endtask

task automatic finish_test();
  string name;
  finished = 1;
  name = pcap_name;
  if (pcap_name != "") env.pcap.close({pcap_name, ".expect"});
  env.tally.print(env.host.completion_codes);
  if (sess_cnt_result == "")
    sess_cnt_result = $sformatf("FAIL sesscnt_%s: the test ended before its final checks", test_name);
  $display("%s", sess_cnt_result);
  if (otoe_log::errors == 0) begin
    $display("PASS %s", test_name);
    $finish;
  end else begin
    $display("FAIL %s: %s (%0d errors)", test_name, otoe_log::first_error, otoe_log::errors);
    $fatal(1);
  end
endtask
