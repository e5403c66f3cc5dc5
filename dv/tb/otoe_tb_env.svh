// Environment: every model stepped once a cycle, plus the scoreboard

// A frame on the transmit port with the fields the loss tests look at
class otoe_tx_rec;
  otoe_tx_frame f;
  int           session = -1;
  bit    [31:0] seq;
  int           len;
  bit    [ 7:0] flags;
  bit           resend;  // data below the next new byte
  bit           rto;  // a resend after an RTO, go-back-N included
endclass

class otoe_env;
  virtual otoe_tb_if vif;
  longint cycle = 0;
  otoe_pcap pcap;
  otoe_mac_tx mac_tx;
  otoe_mac_rx mac_rx;
  otoe_axi_mem mem;
  otoe_axil axil;
  otoe_host host;
  otoe_channel to_peer;
  otoe_channel to_engine;
  otoe_peer peer;
  otoe_trig_drv trig;
  otoe_tally tally;
  bit loss_mode = 0;
  bit dupack_ok = 0;  // the test provokes duplicate ACKs from the engine
  bit [31:0] last_ack[int];
  bit idle_ack_ok = 0;  // the test waits for idle ACKs, which repeat the last ACK number
  bit [31:0] last_seg_ack[int];
  bit [31:0] inject_lo = 0;  // sequence range a test sent out of order
  bit [31:0] inject_hi = 0;
  bit init_done = 0;
  longint init_done_cycle = -1;
  int tx_frames = 0;
  int tx_aborted = 0;
  otoe_tx_frame bad_frames[$];
  // tuser frames that may be builder frames cut at their session's release
  int cut_sess[int];  // frame index to its session, from its ports
  int cut_pending[int];  // session to its last tuser frame, until the session's next frame
  bit cut_next_ok[int];  // frame index: the session's next frame was an RST or a SYN
  bit cut_rst_after[int];  // frame index: the session's next frame was our RST
  // tuser frames cut before their ports, and each session's next frame after them
  int cut_anon[$];
  bit anon_next_ok[int][int];  // frame index, session: that frame was an RST or a SYN
  bit anon_rst_after[int][int];
  bit rx_framing[int];
  int rx_msg_sess[$];  // messages the peer sends, in order
  int rx_msg_len[$];
  otoe_tx_rec tx_hist[$];  // recent transmit frames
  otoe_tx_rec resends[$];  // every resent data segment
  otoe_rx_item rx_log[$];  // recent peer frames handed to the receive MAC
  bit aborted[int];  // sessions whose connection the host aborted
  bit rst_expected[int];  // sessions whose RSTs a lifecycle test expects
  bit rtx_tuser_ok[int];  // sessions whose resend a test expects to end with tuser
  int inject_port = -1;  // peer port whose frames follow a segment a test injected
  longint inject_until = 0;

  // loss recovery: the sender's loss view, the channel's explanations of resends
  otoe_loss_watch watch = new();
  otoe_explainer explainer;
  bit explain_check = 0;  // every resend must have a cause in the channel
  int resend_count[int][bit [31:0]];
  int rto_seen[int];
  int sacked_resends = 0;
  int explained_resends = 0;
  // per-session segment counts for the status read
  int sess_tx[int];  // new data segments with a good FCS
  int sess_tx_open[int];  // the same, ended during a release before its RST
  bit release_rst[int];  // the RST of the session's current release has been sent
  int sess_frames[int];  // every frame with a good FCS
  int sess_rtx[int];  // data segments below the next new byte
  int sess_rx[int];  // peer frames that pass the receive checks and match the session
  bit drops_known = 1;  // cleared by a test that sends segments the session may drop
  bit edge_mode = 0;  // malformed and overlapping peer frames confuse tshark's analysis of our ACKs
  bit [31:0] reuse_hi[int];  // end of the highest frame marked as reusing aborted sequence space
  longint data_first[int];  // first beat of a session's first and last new data segment
  longint data_last[int];
  bit [31:0] rx_seen_nxt[int];  // end of the peer's sequence space shown on the receive port
  bit [31:0] peer_lost_lo[int][$];  // peer data segments that the channel dropped
  bit [31:0] peer_lost_hi[int][$];
  otoe_ack_watch ack_watch;  // set by a test that checks ACK numbers and TSecr per frame

  function new(virtual otoe_tb_if vif, longint unsigned seed);
    this.vif    = vif;
    pcap        = new();
    mac_tx      = new(vif, seed + 1);
    mac_rx      = new(vif, seed + 2);
    mem         = new(vif, seed + 3);
    axil        = new(vif);
    host        = new(axil, mem);
    to_peer     = new(seed + 4);
    to_engine   = new(seed + 5);
    peer        = new(mac_rx, to_engine);
    trig        = new(vif);
    tally       = new(vif);
    mac_rx.pcap = pcap;
  endfunction

  function void process_tx(otoe_tx_frame f);
    otoe_seg       g = new();
    otoe_peer_sess ps = null;
    string         kind = "";
    bit            is_data = 0;
    otoe_tx_rec    rec = new();
    rec.f = f;
    tx_frames++;
    if (f.bad) tx_aborted++;
    if (f.bad) begin
      bit [15:0] sp;
      bit [15:0] dp;
      bit [31:0] sq;
      bad_frames.push_back(f);
      if (otoe_peek_seq(f.bytes, sp, dp, sq)) begin
        otoe_peer_sess bs = peer.find_ports(dp, sp);
        if (bs != null) rec.session = bs.index;
        rec.seq = sq;
        if (bs != null && trig.ms.exists(bs.index) && sq != trig.ms[bs.index].wire_nxt &&
            !rtx_tuser_ok.exists(bs.index))
          otoe_log::error($sformatf(
                          "tx: aborted frame of session %0d at seq %0d, next new byte %0d",
                          bs.index,
                          sq,
                          trig.ms[bs.index].wire_nxt
                          ));
        if (bs != null && trig.ms.exists(bs.index)) begin
          trig.ms[bs.index].abort_lo.push_back(sq);
          trig.ms[bs.index].abort_hi.push_back(sq + 32'd128);
        end
      end
    end else if (g.parse(f.bytes)) ps = peer.find(g.dst_ip, g.dst_port, g.src_port);
    if (ps != null) begin
      otoe_model_sess m;
      rec.session = ps.index;
      rec.seq     = g.seq;
      rec.len     = g.payload.size();
      rec.flags   = g.flags;
      if (ack_watch != null) ack_watch.on_tx(f, ps.index, g);
      if (!sess_tx.exists(ps.index)) sess_tx[ps.index] = 0;
      if (!aborted.exists(ps.index)) release_rst.delete(ps.index);
      if (!sess_frames.exists(ps.index)) sess_frames[ps.index] = 0;
      sess_frames[ps.index]++;
      if (edge_mode && g.payload.size() == 0) kind = "edgeack";
      if (!trig.ms.exists(ps.index)) trig.ms[ps.index] = new();
      m = trig.ms[ps.index];
      if (g.payload.size() == 0 && !(g.flags & (TCP_SYN | TCP_FIN | TCP_RST))) begin
        if (last_ack.exists(ps.index) && last_ack[ps.index] == g.ack && (loss_mode || dupack_ok))
          kind = "dupack";
        if (dupack_ok && seq_le(inject_lo, g.ack) && seq_le(g.ack, inject_hi)) kind = "dupack";
        if (idle_ack_ok && last_seg_ack.exists(ps.index) && last_seg_ack[ps.index] == g.ack)
          kind = "dupack";
        last_ack[ps.index] = g.ack;
      end
      if (!(g.flags & TCP_SYN)) last_seg_ack[ps.index] = g.ack;

      // Last.ACK.sent for the sender model, whose RCV.NXT the ACK must not pass
      if ((g.flags & TCP_ACK) && !(g.flags & (TCP_SYN | TCP_RST))) begin
        otoe_loss_sess w = watch.get(ps.index);
        watch.on_sent(ps.index, g.ack, f.last_xfer);
        if (loss_mode && w.rcv_init && seq_lt(w.rcv_nxt, g.ack))
          otoe_log::error($sformatf("tx: session %0d ACKs %0d, above the %0d that the sender model received",
                                    ps.index, g.ack, w.rcv_nxt));
      end
      if ((g.flags & (TCP_SYN | TCP_FIN)) && g.payload.size() == 0 && m.wire_init &&
          g.seq + 32'd1 == m.wire_nxt)
        kind = "retrans";
      if (g.flags & TCP_SYN) begin
        m.wire_nxt  = g.seq + 1;
        m.wire_init = 1;
      end else if (g.payload.size() != 0) begin
        bit [31:0] lo = g.seq;
        bit [31:0] hi = g.seq + 32'(g.payload.size());
        is_data = 1;
        if (!m.wire_init)
          otoe_log::error($sformatf("tx: data before SYN on session %0d", ps.index));
        if (g.seq == m.wire_nxt) begin
          // TX_SEGMENTS takes a segment whose outcome finds the session
          // ESTABLISHED or CLOSE_WAIT. Near a release the outcome can reach the
          // pipeline on either side of it, which the ports do not show, so a
          // segment that ends before the release's RST may count or not, and
          // one that ends after it does not count.
          if (!aborted.exists(ps.index)) sess_tx[ps.index]++;
          else if (!release_rst.exists(ps.index)) begin
            if (!sess_tx_open.exists(ps.index)) sess_tx_open[ps.index] = 0;
            sess_tx_open[ps.index]++;
          end
          if (!data_first.exists(ps.index)) data_first[ps.index] = f.present[0];
          data_last[ps.index] = f.present[0];
          foreach (m.abort_lo[i])
          if (seq_lt(lo, m.abort_hi[i]) && seq_lt(m.abort_lo[i], hi)) kind = "reuse";
          if (kind == "reuse" && (!reuse_hi.exists(ps.index) || seq_lt(reuse_hi[ps.index], hi)))
            reuse_hi[ps.index] = hi;
          m.wire_nxt = hi;
          watch.on_data(ps.index, lo, hi);
        end else if (seq_lt(g.seq, m.wire_nxt)) begin
          if (!loss_mode)
            otoe_log::error(
                $sformatf(
                "tx: session %0d resent seq %0d below %0d without loss", ps.index, g.seq, m.wire_nxt
                ));
          kind = "retrans";
          rec.resend = 1;
          if (!sess_rtx.exists(ps.index)) sess_rtx[ps.index] = 0;
          sess_rtx[ps.index]++;
          resends.push_back(rec);
          kind = loss_resend(ps.index, rec, kind);
        end else
          otoe_log::error(
              $sformatf("tx: session %0d seq %0d skips ahead of %0d", ps.index, g.seq, m.wire_nxt));
      end
      if ((g.flags & TCP_FIN) && !f.bad && g.seq + 32'(g.payload.size()) == m.wire_nxt)
        m.wire_nxt += 1;
      if ((g.flags & TCP_RST) && aborted.exists(ps.index)) begin
        kind = "rst";
        release_rst[ps.index] = 1;
      end
      if ((g.flags & TCP_RST) && rst_expected.exists(ps.index)) kind = "rst";
      if (kind == "" && int'(ps.port) == inject_port && cycle < inject_until) kind = "inject";
    end

    // next frame of a session after one of its tuser frames
    if (rec.session >= 0 && cut_pending.exists(rec.session)) begin
      int  prev = cut_pending[rec.session];
      bit  ctrl = !f.bad && ps != null && (rec.flags & (TCP_RST | TCP_SYN)) != 0;
      cut_next_ok[prev] = ctrl;
      if (ctrl && (rec.flags & TCP_RST)) cut_rst_after[prev] = 1;
      cut_pending.delete(rec.session);
    end
    if (rec.session >= 0)
      foreach (cut_anon[i])
        if (!anon_next_ok.exists(cut_anon[i]) || !anon_next_ok[cut_anon[i]].exists(rec.session)) begin
          bit ctrl = !f.bad && ps != null && (rec.flags & (TCP_RST | TCP_SYN)) != 0;
          anon_next_ok[cut_anon[i]][rec.session] = ctrl;
          if (ctrl && (rec.flags & TCP_RST)) anon_rst_after[cut_anon[i]][rec.session] = 1;
        end
    if (f.bad && rec.session >= 0) begin
      cut_sess[f.index] = rec.session;
      cut_pending[rec.session] = f.index;
    end else if (f.bad) begin
      cut_anon.push_back(f.index);
    end

    tx_hist.push_back(rec);
    if (tx_hist.size() > 512) void'(tx_hist.pop_front());
    pcap.write(f.bytes, f.bad, cycle, kind);
    if (!f.bad) to_peer.put(f.bytes, is_data, cycle);
    trig.frames.push_back(f);
    if (trig.frames.size() > 32) void'(trig.frames.pop_front());
  endfunction

  // A builder frame that ended in this cycle: new data of a session or a pure ACK
  function void tally_step(otoe_tx_frame ended);
    otoe_tx_rec rec = tx_hist.size() != 0 ? tx_hist[$] : null;
    bit         host_end = 0;
    bit         ack_end = 0;
    if (ended != null && ended.last_xfer == cycle && rec != null && rec.f == ended && rec.session >= 0 &&
        !trig.frame_fast.exists(ended.index) && !(rec.flags & (TCP_SYN | TCP_RST))) begin
      host_end = rec.len != 0 && !rec.resend;
      ack_end  = rec.len == 0 && !ended.bad && !(rec.flags & TCP_FIN);
    end
    tally.step(cycle, host_end, ack_end);
  endfunction

  // A tuser frame that no outcome names passes as a builder frame cut at its session's
  // release only when the release shows at the ports. The session's next frame, if any, must
  // be the release's RST or a new connection's SYN, since no other frame of the old connection
  // may start after the release. And the connection must end after the cut, either with that
  // RST (ABORT, RTO or keepalive limit) or with an event record that ends it (the peer's RST,
  // the FIN_WAIT_2 timeout, a failed open).
  function bit cut_at_release(otoe_tx_frame f);
    int s;
    // A frame cut before its ports passes when the rule holds for some session
    if (!cut_sess.exists(f.index)) begin
      foreach (peer.sess[k]) begin
        int q = peer.sess[k].index;
        bit next_ok = !anon_next_ok.exists(f.index) || !anon_next_ok[f.index].exists(q) ||
                      anon_next_ok[f.index][q];
        if (!next_ok) continue;
        if (anon_rst_after.exists(f.index) && anon_rst_after[f.index].exists(q)) return 1;
        if (ended_after(q, f.last_xfer)) return 1;
      end
      return 0;
    end
    s = cut_sess[f.index];
    if (cut_next_ok.exists(f.index) && !cut_next_ok[f.index]) return 0;
    if (cut_rst_after.exists(f.index)) return 1;
    return ended_after(s, f.last_xfer);
  endfunction

  // An event record that ends session s is read at or after cycle c
  function bit ended_after(int s, longint c);
    foreach (host.records[i]) begin
      otoe_rq_record r = host.records[i];
      if (r.kind == REC_EVENT && r.session == s && r.cycle >= c &&
          (r.code == EV_RESET || r.code == EV_CLOSED || r.code == EV_OPEN_FAILED ||
           r.code == EV_FW2_TIMEOUT))
        return 1;
    end
    return 0;
  endfunction

  // The engine forgets everything at reset, and so do the models.
  function void reset_models();
    bit [47:0] mac = peer.port_mac;
    bit [31:0] ip = peer.port_ip;
    trig.reset();
    peer.sess = {};
    host.reset_state();
    host.pending = {};
    host.entries.delete();
    host.records = {};
    host.send_bytes.delete();
    bad_frames = {};
    cut_sess.delete();
    cut_pending.delete();
    cut_next_ok.delete();
    cut_rst_after.delete();
    cut_anon = {};
    anon_next_ok.delete();
    anon_rst_after.delete();
    mac_rx.queue = {};
    to_peer.items = {};
    to_engine.items = {};
    rx_framing.delete();
    rx_msg_sess = {};
    rx_msg_len = {};
    sess_tx.delete();
    sess_tx_open.delete();
    release_rst.delete();
    sess_frames.delete();
    sess_rtx.delete();
    sess_rx.delete();
    reuse_hi.delete();
    rx_seen_nxt.delete();
    peer_lost_lo.delete();
    peer_lost_hi.delete();
    mac_rx.finished = {};
    peer.port_mac = mac;
    peer.port_ip = ip;
  endfunction

  // An ACK from the peer for bytes that an aborted frame once carried confuses
  // the sequence analysis of tshark, which also reads the aborted frame.
  // A frame that reused the space may be longer than the aborted one, and the
  // ACK of its end is marked too.
  function string peer_kind(bytes_t f, string kind);
    otoe_seg g = new();
    if (kind == "" && cycle < inject_until && int'(otoe_get16(f, 34)) == inject_port)
      return "inject";
    if (kind != "" || !g.parse(f)) return kind;
    foreach (trig.ms[s]) begin
      otoe_peer_sess ps = peer.by_index(s);
      if (ps == null || ps.port != g.src_port) continue;
      foreach (trig.ms[s].abort_lo[i]) begin
        bit [31:0] hi = trig.ms[s].abort_hi[i];
        if (reuse_hi.exists(s) && seq_lt(hi, reuse_hi[s])) hi = reuse_hi[s];
        if (seq_lt(trig.ms[s].abort_lo[i], g.ack) && seq_le(g.ack, hi)) return "reuse";
      end
    end
    return kind;
  endfunction

  // A peer data segment that the channel dropped
  function void note_peer_loss(otoe_chan_item it);
    otoe_seg       g = new();
    otoe_peer_sess ps;
    if (it.kind != "drop" || !g.parse(it.bytes) || g.payload.size() == 0) return;
    ps = peer.find(g.src_ip, g.src_port, g.dst_port);
    if (ps == null) return;
    peer_lost_lo[ps.index].push_back(g.seq);
    peer_lost_hi[ps.index].push_back(g.seq + 32'(g.payload.size()));
    if (peer_lost_lo[ps.index].size() > 64) begin
      void'(peer_lost_lo[ps.index].pop_front());
      void'(peer_lost_hi[ps.index].pop_front());
    end
  endfunction

  function bit peer_item_holds(otoe_chan_item it, bit [15:0] port, bit [31:0] seq, bit dropped);
    otoe_seg g = new();
    if (dropped ? it.kind != "drop" : !it.data) return 0;
    return g.parse(it.bytes) && g.src_port == port && g.payload.size() != 0 && seq_le(g.seq, seq) &&
        seq_lt(seq, g.seq + 32'(g.payload.size()));
  endfunction

  // Whether the peer byte at seq of session s was dropped by the channel or
  // is still held back in it. Drops of this cycle are still in noted.
  function bit peer_gap_known(int s, bit [31:0] seq);
    bit [15:0] port = peer.by_index(s).port;
    if (peer_lost_lo.exists(s))
      foreach (peer_lost_lo[s][i])
        if (seq_le(peer_lost_lo[s][i], seq) && seq_lt(seq, peer_lost_hi[s][i])) return 1;
    foreach (to_engine.noted[i]) if (peer_item_holds(to_engine.noted[i], port, seq, 1)) return 1;
    foreach (to_engine.items[i]) if (peer_item_holds(to_engine.items[i], port, seq, 0)) return 1;
    return 0;
  endfunction

  // With the peer's data on the lossy channel, the first frame after a segment
  // that the channel dropped or holds back jumps ahead in the peer's sequence
  // space, which tshark flags as a segment not captured. It is marked when the
  // channel explains the gap.
  function string gap_kind(bytes_t f, string kind);
    otoe_seg       g = new();
    otoe_peer_sess ps;
    bit     [31:0] hi;
    if (!loss_mode || !g.parse(f) || (g.flags & (TCP_SYN | TCP_RST))) return kind;
    ps = peer.find(g.src_ip, g.src_port, g.dst_port);
    if (ps == null) return kind;
    hi = g.seq + 32'(g.payload.size()) + ((g.flags & TCP_FIN) ? 32'd1 : 32'd0);
    if (!rx_seen_nxt.exists(ps.index)) rx_seen_nxt[ps.index] = g.seq;
    if (kind == "" && seq_lt(rx_seen_nxt[ps.index], g.seq) && peer_gap_known(ps.index, rx_seen_nxt[ps.index]))
      kind = "retrans";
    if (seq_lt(rx_seen_nxt[ps.index], hi)) rx_seen_nxt[ps.index] = hi;
    return kind;
  endfunction

  // A received frame counts for its session when it passes every check of
  // the receive port: good FCS, no VLAN tag (VLAN is off in these tests),
  // not a fragment, both checksums, well-formed options, our MAC and IP.
  function void count_rx(otoe_rx_item it);
    otoe_seg       g = new();
    otoe_peer_sess ps;
    if (it.bad || !g.parse(it.bytes)) return;
    if (g.has_vlan || !g.ip_csum_ok || !g.tcp_csum_ok || !g.opt_ok) return;
    if ((g.ip_frag & 16'h3FFF) != 0) return;
    if (g.dst_mac != peer.port_mac || g.dst_ip != peer.port_ip) return;
    ps = peer.find(g.src_ip, g.src_port, g.dst_port);
    if (ps == null) return;
    if (!sess_rx.exists(ps.index)) sess_rx[ps.index] = 0;
    sess_rx[ps.index]++;
  endfunction

  // Checks on ports that must stay quiet until the init sequence ends.
  function void check_quiet();
    if (vif.m_axis_tx_tvalid) otoe_log::error("tx tvalid before the end of init");
    if (vif.m_axi_arvalid || vif.m_axi_awvalid || vif.m_axi_wvalid)
      otoe_log::error("AXI4 request before the end of init");
    if (vif.s_axil_awready || vif.s_axil_wready || vif.s_axil_arready)
      otoe_log::error("register port ready before the end of init");
    if (vif.m_outcome_valid) otoe_log::error("outcome before the end of init");
  endfunction

  function void step();
    otoe_tx_frame ended = null;
    bytes_t       frames       [$];
    string        kinds        [$];
    cycle++;
    otoe_log::cycle = cycle;

    if (!vif.rst && !vif.s_axis_rx_tready && init_done)
      otoe_log::error("rx tready dropped after init");
    if (vif.rst || !vif.s_axis_rx_tready) begin
      if (!vif.rst) check_quiet();
      init_done = 0;
    end else if (!init_done) begin
      init_done       = 1;
      init_done_cycle = cycle;
    end
    trig.init_done = init_done && !vif.rst;

    // transmit port and the outcomes it ends
    mac_tx.step(cycle);
    while (mac_tx.done.size() != 0) begin
      ended = mac_tx.done.pop_front();
      process_tx(ended);
    end
    trig.sample(cycle);
    if (!vif.rst) begin
      if (vif.m_outcome_valid)
        trig.outcome(cycle, (ended != null && ended.last_xfer == cycle) ? ended : null);
    end
    trig.drive(cycle + 1);
    tally_step(ended);

    // peer and channels
    peer.step(cycle);
    to_peer.take(cycle, frames, kinds);
    foreach (frames[i]) peer.receive(frames[i], cycle, kinds[i] != "");
    frames = {};
    kinds  = {};
    to_engine.take(cycle, frames, kinds);
    foreach (frames[i]) begin
      rx_log.push_back(mac_rx.send_item(frames[i], 0, gap_kind(frames[i], peer_kind(frames[i], kinds[i]))));
      if (rx_log.size() > 256) void'(rx_log.pop_front());
    end

    mac_rx.step(cycle);
    if (ack_watch != null && mac_rx.last_done != null && mac_rx.last_done.end_cycle == cycle)
      ack_watch.on_rx(mac_rx.last_done);
    loss_step(cycle);
    while (mac_rx.finished.size() != 0) count_rx(mac_rx.finished.pop_front());
    mem.step(cycle);
    axil.step(cycle);
    host.step(cycle);
  endfunction

  // Peer in-order stream against committed triggers at their sequence
  // numbers and host messages in ring order in the gaps.
  // Host SEND payloads that completed with status 0, in ring order.
  function void collect_host_msgs();
    foreach (trig.ms[s]) trig.ms[s].host_msgs = {};
    foreach (host.entries[tag]) begin
      otoe_sq_entry e = host.entries[tag];
      if (e.opcode != OP_SEND || e.status != 0) continue;
      if (e.retired) continue;
      if (!trig.ms.exists(e.session)) trig.ms[e.session] = new();
      trig.ms[e.session].host_msgs.push_back(e.payload);
    end
  endfunction

  // With prefix set the peer may hold only the start (an aborted connection).
  function void check_stream(int s, bit prefix = 0);
    otoe_peer_sess  ps = peer.by_index(s);
    otoe_model_sess m = trig.ms[s];
    int             off = 0;
    int             hi = 0;
    int             placed = 0;
    otoe_trig       at_off                [int];
    if (ps == null || m == null) return;
    foreach (m.commits[i]) begin
      int o = int'(m.commits[i].seq - ps.irs - 1);
      if (at_off.exists(o))
        otoe_log::error($sformatf("stream %0d: two commits at offset %0d", s, o));
      at_off[o] = m.commits[i];
    end
    while (off < ps.stream.size()) begin
      if (at_off.exists(off)) begin
        otoe_trig t = at_off[off];
        otoe_tpl  p = trig.template_of(t);
        for (int j = 0; j < p.len; j++) begin
          if (prefix && off + j >= ps.stream.size()) return;
          if (off + j >= ps.stream.size() || ps.stream[off+j] != t.seg.payload[j]) begin
            otoe_log::error($sformatf(
                            "stream %0d: trigger %0d differs at offset %0d", s, t.id, off + j));
            return;
          end
        end
        off += p.len;
        placed++;
      end else if (hi < m.host_msgs.size()) begin
        bytes_t msg = m.host_msgs[hi];
        foreach (msg[j]) begin
          if (prefix && off + j >= ps.stream.size()) return;
          if (off + j >= ps.stream.size() || ps.stream[off+j] != msg[j]) begin
            otoe_log::error($sformatf(
                            "stream %0d: host message %0d differs at offset %0d", s, hi, off + j));
            return;
          end
        end
        off += msg.size();
        hi++;
      end else begin
        otoe_log::error($sformatf(
                        "stream %0d: %0d bytes at offset %0d that nothing committed",
                        s,
                        ps.stream.size() - off,
                        off
                        ));
        return;
      end
    end
    if (prefix) return;
    if (placed != m.commits.size())
      otoe_log::error(
          $sformatf(
          "stream %0d: %0d of %0d committed triggers reached the peer", s, placed, m.commits.size()
          ));
    if (hi != m.host_msgs.size())
      otoe_log::error(
          $sformatf(
          "stream %0d: %0d of %0d host messages reached the peer", s, hi, m.host_msgs.size()));
  endfunction

  function void add_rx_msg(int s, int n);
    rx_msg_sess.push_back(s);
    rx_msg_len.push_back(n);
  endfunction

  // Receive-ring MESSAGE records of a session against the peer's messages.
  function void check_rx(int s);
    otoe_peer_sess ps = peer.by_index(s);
    bytes_t got;
    int bounds[int];  // message start offsets, and the end
    int ends[int];
    int o = 0;
    bit framing = rx_framing.exists(s) && rx_framing[s];
    if (ps == null) return;
    foreach (rx_msg_sess[i]) begin
      if (rx_msg_sess[i] != s) continue;
      bounds[o] = 1;
      o += rx_msg_len[i];
      ends[o] = 1;
    end
    foreach (host.records[i]) begin
      otoe_rq_record r = host.records[i];
      int start = got.size();
      int stop;
      if (r.kind != REC_MESSAGE || r.session != s) continue;
      foreach (r.data[j]) got.push_back(r.data[j]);
      stop = got.size();
      if (r.data.size() == 0) otoe_log::error($sformatf("rx %0d: empty message record", s));
      if (!framing) begin
        if (r.flags[1:0] != 2'b11)
          otoe_log::error($sformatf("rx %0d: flags %0d without framing", s, r.flags));
      end else begin
        if (r.flags[0] != bounds.exists(start))
          otoe_log::error($sformatf("rx %0d: record at %0d start flag %0d", s, start, r.flags[0]));
        if (r.flags[1] != ends.exists(stop))
          otoe_log::error($sformatf("rx %0d: record to %0d end flag %0d", s, stop, r.flags[1]));
        for (int k = start + 1; k < stop; k++)
        if (bounds.exists(k)) begin
          otoe_log::error($sformatf("rx %0d: record %0d..%0d holds two messages", s, start, stop));
          break;
        end
      end
    end
    if (got.size() != ps.out.size())
      otoe_log::error($sformatf(
                      "rx %0d: host got %0d bytes, peer sent %0d", s, got.size(), ps.out.size()));
    foreach (got[j])
    if (j < ps.out.size() && got[j] != ps.out[j]) begin
      otoe_log::error($sformatf("rx %0d: byte %0d is %02x, peer sent %02x", s, j, got[j], ps.out[j]
                      ));
      break;
    end
  endfunction

  // Loss hooks, once a cycle after the receive MAC
  function void loss_step(longint cycle);
    otoe_rx_item it = mac_rx.last_done;
    if (explainer == null) explainer = new(peer, to_peer);
    while (to_peer.noted.size() != 0) explainer.noted(to_peer.noted.pop_front(), 1);
    while (to_engine.noted.size() != 0) begin
      if (loss_mode) note_peer_loss(to_engine.noted[0]);
      explainer.noted(to_engine.noted.pop_front(), 0);
    end
    if (it != null && it.end_cycle == cycle) begin
      otoe_seg       g = new();
      otoe_peer_sess ps;
      if (g.parse(it.bytes)) begin
        ps = peer.find(g.src_ip, g.src_port, g.dst_port);
        if (ps != null && (g.flags & TCP_ACK)) begin
          explainer.engine_ack(ps.index, g.ack, cycle);
          if (!it.bad) watch.on_ack(ps.index, g, cycle);
        end
      end
    end
  endfunction

  // A resend seen on the transmit port: an RTO is told from a fast
  // retransmission by the sender's view, bytes SACKed before the resend's
  // first beat must not be resent before an RTO, and with explain_check the channel must explain it.
  function string loss_resend(int s, otoe_tx_rec rec, string kind);
    otoe_loss_sess w = watch.get(s);
    bit [31:0]     hi = rec.seq + 32'(rec.len);
    bit            again = resend_count.exists(s) && resend_count[s].exists(rec.seq);
    string         why;
    if (rec.seq == w.high_ack && (again || (!w.in_recovery && w.dupacks < 3 &&
        !(w.seg_lo.size() != 0 && watch.is_lost(w, w.seg_hi[0]))))) begin
      if (!rto_seen.exists(s)) rto_seen[s] = 0;
      rto_seen[s]++;
      watch.on_rto(s);
    end
    rec.rto = w.after_rto;
    if (!resend_count.exists(s) || !resend_count[s].exists(rec.seq)) resend_count[s][rec.seq] = 0;
    resend_count[s][rec.seq]++;
    if (w.sack && !w.after_rto && watch.sacked_before(w, rec.seq, hi, rec.f.present[0])) begin
      sacked_resends++;
      if (explain_check)
        otoe_log::error($sformatf("tx: session %0d resent seq %0d len %0d, which the peer has SACKed",
                                  s, rec.seq, rec.len));
    end
    if (!explain_check) return kind;
    why = explainer.why(s, rec.seq, hi, rec.f.present[0]);
    if (why == "") begin
      otoe_log::error($sformatf(
                      "tx: session %0d resent seq %0d len %0d and the channel lost, held or reordered nothing that explains it",
                      s, rec.seq, rec.len));
      return "";
    end
    explained_resends++;
    return "lossrtx";
  endfunction
endclass
