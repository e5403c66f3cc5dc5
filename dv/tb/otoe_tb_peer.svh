// Exchange-side TCP endpoint and the channel between it and the MAC models

typedef enum int {
  PEER_CLOSED,
  PEER_LISTEN,
  PEER_SYN_RCVD,
  PEER_ESTABLISHED
} otoe_peer_state_e;

class otoe_chan_item;
  bytes_t bytes;
  longint due;
  string  kind;
  int     order;
  bit     data;
  longint put_cycle;
endclass

class otoe_peer_sess;
  int index;
  otoe_peer_state_e state = PEER_CLOSED;

  // four-tuple, seen from the peer
  bit [47:0] mac;
  bit [47:0] engine_mac;
  bit [31:0] ip;
  bit [31:0] engine_ip;
  bit [15:0] port;
  bit [15:0] engine_port;

  // what the peer offers
  bit [15:0] mss_offer = 1460;
  bit [3:0] ws_offer = 7;
  bit ts_offer = 1;
  bit sack_offer = 1;
  int rcv_wnd = 65535 * 16;  // bytes
  bit zero_window = 0;
  bit hold = 0;  // the peer sends no new data of its own
  bit hold_dupacks = 0;  // count duplicate ACKs for the test instead of sending them
  int dupacks_owed = 0;
  int last_wnd_bytes = -1;  // window of the last segment sent, scaled

  // negotiated
  bit ts_on;
  bit sack_on;
  bit ws_on;
  bit [3:0] engine_ws;
  bit [15:0] engine_mss;

  // receive side
  bit [31:0] irs;
  bit [31:0] rcv_nxt;
  bit [31:0] right_edge;  // highest window edge advertised
  bytes_t stream;
  int segments = 0;
  bit [31:0] ts_recent;
  bit ts_seen = 0;
  bit [31:0] last_engine_ts;
  bit ack_pending = 0;
  longint ack_due;
  int unacked_segs = 0;
  otoe_chan_item ooo[$];  // out-of-order segments kept for reassembly
  bit [31:0] last_ooo_seq;  // start of the newest out-of-order segment
  bit [31:0] sack_lo[$];  // blocks of the last SACK option, in the order sent
  bit [31:0] sack_hi[$];

  // send side
  bit [31:0] iss;
  bit [31:0] snd_una;
  bit [31:0] snd_nxt;
  bit [31:0] snd_max;  // highest snd_nxt, so a segment below it is a resend
  int snd_wnd;
  bytes_t out;  // peer data, offset 0 is iss + 1
  longint progress_cycle;
  bit [31:0] ts_sent[$];
  int go_backs = 0;  // times the peer went back to snd_una
endclass

// Drop, duplicate and delay (which reorders) frames in one direction.
class otoe_channel;
  otoe_rng       rng;
  otoe_chan_item items      [$];
  int            drop_pct                                           = 0;
  int            dup_pct                                            = 0;
  int            delay_max                                          = 0;
  int            drop_list  [$];  // indices of data frames to drop
  int            data_frames                                        = 0;
  int            dropped                                            = 0;

  // the n-th data segment to one peer port, dropped or kept back for the test
  int            pick_port                                          = -1;
  int            pick_nth                                           = 0;
  int            pick_count                                         = 0;
  bit            pick_keep                                          = 0;
  bit            picked                                             = 0;
  bit            [31:0] picked_seq;
  int            picked_len;
  bytes_t        kept;

  // drops and reorders the environment reads to explain resends
  otoe_chan_item noted      [$];
  int            put_count                                          = 0;
  int            taken_max                                          = -1;
  int            drop_next                                          = 0;  // frames of any kind
  int            drop_seq_port                                      = -1;
  bit            [31:0] drop_seq;
  int            drop_seq_times                                     = 0;

  function new(longint unsigned seed);
    rng = new(seed);
  endfunction

  function void note(bytes_t bytes, longint cycle, string what);
    otoe_chan_item it = new();
    it.bytes = bytes;
    it.due   = cycle;
    it.kind  = what;
    noted.push_back(it);
  endfunction

  // Frames the test asked to lose, apart from the random drops
  function bit planned_drop(bytes_t bytes, bit is_data);
    if (drop_next > 0) begin
      drop_next--;
      return 1;
    end
    if (is_data && drop_seq_times > 0 && drop_seq_port >= 0 &&
        otoe_get16(bytes, 36) == 16'(drop_seq_port) && otoe_get32(bytes, 38) == drop_seq) begin
      drop_seq_times--;
      return 1;
    end
    return 0;
  endfunction

  function void put(bytes_t bytes, bit is_data, longint cycle, string kind = "");
    otoe_chan_item it;
    int copies = 1;
    if (planned_drop(bytes, is_data)) begin
      if (is_data) data_frames++;
      dropped++;
      note(bytes, cycle, "drop");
      return;
    end
    if (is_data && pick_port >= 0 && otoe_get16(bytes, 36) == 16'(pick_port)) begin
      if (pick_count == pick_nth) begin
        otoe_seg g = new();
        void'(g.parse(bytes));
        picked     = 1;
        picked_seq = g.seq;
        picked_len = g.payload.size();
        pick_port  = -1;
        data_frames++;
        if (pick_keep) kept = bytes;
        else dropped++;
        note(bytes, cycle, pick_keep ? "late" : "drop");
        return;
      end
      pick_count++;
    end
    if (is_data) begin
      foreach (drop_list[i])
      if (drop_list[i] == data_frames) begin
        data_frames++;
        dropped++;
        note(bytes, cycle, "drop");
        return;
      end
      data_frames++;
    end
    if (rng.chance(drop_pct)) begin
      dropped++;
      note(bytes, cycle, "drop");
      return;
    end
    if (rng.chance(dup_pct)) copies = 2;
    for (int c = 0; c < copies; c++) begin
      it       = new();
      it.bytes = bytes;
      it.due   = cycle + rng.range(0, delay_max);
      it.kind  = kind;
      it.order = put_count++;
      it.data  = is_data;
      it.put_cycle = cycle;
      // tshark sees the copy as a resend or a duplicate ACK
      if (c == 1) begin
        if (kind == "") it.kind = is_data ? "retrans" : "dupack";
        note(bytes, cycle, "dup");
      end
      items.push_back(it);
    end
  endfunction

  // frames whose delay has passed, in due order
  function void take(longint cycle, ref bytes_t out[$], ref string kinds[$]);
    for (int i = 0; i < items.size();) begin
      if (items[i].due <= cycle) begin
        string kind = items[i].kind;
        // overtaken by a later frame
        if (items[i].order < taken_max) begin
          note(items[i].bytes, items[i].put_cycle, "reorder");
          if (kind == "") kind = items[i].data ? "retrans" : "dupack";
        end
        if (items[i].order > taken_max) taken_max = items[i].order;
        out.push_back(items[i].bytes);
        kinds.push_back(kind);
        items.delete(i);
      end else i++;
    end
  endfunction
endclass

typedef class otoe_peer_life;

class otoe_peer;
  otoe_peer_sess        sess      [$];
  otoe_mac_rx           mac_rx;
  otoe_channel          to_engine;
  bit                   loss_mode      = 0;  // retransmissions and duplicates are expected
  int                   ack_delay      = 0;  // cycles, 0 acks at once
  int                   ts_div         = 64;  // cycles per peer timestamp tick
  int                   rto_cycles     = 20000;
  bit            [47:0] port_mac;
  bit            [31:0] port_ip;
  bytes_t               raw_frames[$];
  int                   tx_bad         = 0;
  bit                   ack_hold       = 0;  // no ACKs at all
  bit                   reassemble     = 0;  // keep out-of-order data instead of dropping it
  bit                   sack_blocks    = 0;  // SACK option in ACKs when negotiated (RFC 2018)
  bit                   ack_old        = 0;  // answer a segment below rcv_nxt, such as a probe
  otoe_peer_life        life;  // close, resets and a silent peer
  bit            [31:0] ts_shift       = 0;  // moves the peer's timestamp clock

  function new(otoe_mac_rx mac_rx, otoe_channel to_engine);
    this.mac_rx    = mac_rx;
    this.to_engine = to_engine;
  endfunction

  function otoe_peer_sess add(int index, bit [31:0] ip, bit [15:0] port, bit [15:0] engine_port,
                              bit [47:0] mac);
    otoe_peer_sess s = new();
    s.index       = index;
    s.ip          = ip;
    s.port        = port;
    s.engine_port = engine_port;
    s.mac         = mac;
    s.engine_ip   = port_ip;
    s.engine_mac  = port_mac;
    s.state       = PEER_LISTEN;
    s.iss         = 32'h1000_0000 * (index % 16) + 32'h0123_4567;
    sess.push_back(s);
    return s;
  endfunction

  function otoe_peer_sess find(bit [31:0] ip, bit [15:0] port, bit [15:0] engine_port);
    foreach (sess[i])
    if (sess[i].ip == ip && sess[i].port == port && sess[i].engine_port == engine_port)
      return sess[i];
    return null;
  endfunction

  function otoe_peer_sess find_ports(bit [15:0] port, bit [15:0] engine_port);
    foreach (sess[i])
    if (sess[i].port == port && sess[i].engine_port == engine_port) return sess[i];
    return null;
  endfunction

  function otoe_peer_sess by_index(int index);
    foreach (sess[i]) if (sess[i].index == index) return sess[i];
    return null;
  endfunction

  function bit [31:0] now_ts(longint cycle);
    return 32'(cycle / ts_div) + 32'h7000_0000 + ts_shift;
  endfunction

  function int adv_window(otoe_peer_sess s);
    return s.zero_window ? 0 : s.rcv_wnd;
  endfunction

  // Whether an ACK sent now would advertise another window than the last segment
  function bit window_moves(otoe_peer_sess s);
    int wnd = adv_window(s);
    int field = s.ws_on ? (wnd >> s.ws_offer) : wnd;
    if (field > 65535) field = 65535;
    return (s.ws_on ? field << s.ws_offer : field) != s.last_wnd_bytes;
  endfunction

  // A segment from the peer with its current state; the caller sets payload.
  function otoe_seg make(otoe_peer_sess s, bit [7:0] flags, longint cycle);
    otoe_seg g = new();
    int      wnd = adv_window(s);
    g.dst_mac  = s.engine_mac;
    g.src_mac  = s.mac;
    g.src_ip   = s.ip;
    g.dst_ip   = s.engine_ip;
    g.ip_frag  = 16'h4000;
    g.src_port = s.port;
    g.dst_port = s.engine_port;
    g.seq      = s.snd_nxt;
    g.ack      = s.rcv_nxt;
    g.flags    = flags;
    if (flags & TCP_SYN) begin
      g.window     = 16'(wnd > 65535 ? 65535 : wnd);
      s.right_edge = s.rcv_nxt + 32'(g.window);
    end else begin
      int field = s.ws_on ? (wnd >> s.ws_offer) : wnd;
      g.window = 16'(field > 65535 ? 65535 : field);
      if (seq_lt(s.right_edge, s.rcv_nxt + 32'(s.ws_on ? int'(g.window) << s.ws_offer : g.window)))
        s.right_edge = s.rcv_nxt + 32'(s.ws_on ? int'(g.window) << s.ws_offer : g.window);
    end
    s.last_wnd_bytes = (flags & TCP_SYN) || !s.ws_on ? int'(g.window) : int'(g.window) << s.ws_offer;
    if (s.ts_on || (flags & TCP_SYN) && s.ts_offer && s.ts_seen) begin
      bit [31:0] v = now_ts(cycle);
      g.set_ts(v, s.ts_recent);
      s.ts_sent.push_back(v);
      if (s.ts_sent.size() > 64) void'(s.ts_sent.pop_front());
    end
    if (!(flags & TCP_SYN)) add_sack(s, g);
    return g;
  endfunction

  // Merged ranges of the reassembly queue above rcv_nxt, in sequence order
  function void ooo_ranges(otoe_peer_sess s, ref bit [31:0] lo[$], ref bit [31:0] hi[$]);
    bit [31:0] l[$];
    bit [31:0] h[$];
    foreach (s.ooo[i]) begin
      bit [31:0] a = 32'(s.ooo[i].due);
      bit [31:0] b = a + 32'(s.ooo[i].bytes.size());
      if (seq_le(b, s.rcv_nxt)) continue;
      if (seq_lt(a, s.rcv_nxt)) a = s.rcv_nxt;
      l.push_back(a);
      h.push_back(b);
    end
    lo = {};
    hi = {};
    while (l.size() != 0) begin
      int k = 0;
      bit [31:0] a;
      bit [31:0] b;
      foreach (l[i]) if (seq_lt(l[i], l[k])) k = i;
      a = l[k];
      b = h[k];
      l.delete(k);
      h.delete(k);
      if (hi.size() != 0 && seq_le(a, hi[hi.size()-1])) begin
        if (seq_lt(hi[hi.size()-1], b)) hi[hi.size()-1] = b;
      end else begin
        lo.push_back(a);
        hi.push_back(b);
      end
    end
  endfunction

  // RFC 2018: the block holding the newest segment first, then the blocks
  // most recently reported, as many as fit beside the other options.
  function void add_sack(otoe_peer_sess s, otoe_seg g);
    bit [31:0] lo[$];
    bit [31:0] hi[$];
    bit [31:0] out_lo[$];
    bit [31:0] out_hi[$];
    bit        used[int];
    int        room = s.ts_on ? 3 : 4;
    if (!sack_blocks || !s.sack_on) return;
    ooo_ranges(s, lo, hi);
    if (lo.size() == 0) begin
      s.sack_lo = {};
      s.sack_hi = {};
      return;
    end
    foreach (lo[i])
    if (seq_le(lo[i], s.last_ooo_seq) && seq_lt(s.last_ooo_seq, hi[i])) begin
      out_lo.push_back(lo[i]);
      out_hi.push_back(hi[i]);
      used[i] = 1;
    end
    foreach (s.sack_lo[j])
    foreach (lo[i])
    if (!used.exists(i) && seq_le(lo[i], s.sack_lo[j]) && seq_lt(s.sack_lo[j], hi[i])) begin
      out_lo.push_back(lo[i]);
      out_hi.push_back(hi[i]);
      used[i] = 1;
    end
    for (int i = lo.size() - 1; i >= 0; i--)
    if (!used.exists(i)) begin
      out_lo.push_back(lo[i]);
      out_hi.push_back(hi[i]);
    end
    while (out_lo.size() > room) begin
      void'(out_lo.pop_back());
      void'(out_hi.pop_back());
    end
    s.sack_lo = out_lo;
    s.sack_hi = out_hi;
    g.options.push_back(1);
    g.options.push_back(1);
    g.options.push_back(5);
    g.options.push_back(8'(2 + 8 * out_lo.size()));
    foreach (out_lo[i]) begin
      otoe_put32(g.options, out_lo[i]);
      otoe_put32(g.options, out_hi[i]);
    end
  endfunction

  function void emit(otoe_seg g, longint cycle, string kind = "");
    if (kind == "" && g.window == 0 && !(g.flags & TCP_SYN)) kind = "zerowin";
    to_engine.put(g.build(), g.payload.size() != 0, cycle, kind);
  endfunction

  function void send_ack(otoe_peer_sess s, longint cycle, string kind = "");
    if (ack_hold) return;
    if (s.hold_dupacks && kind == "dupack") begin
      s.dupacks_owed++;
      s.ack_pending  = 0;
      s.unacked_segs = 0;
      return;
    end
    emit(make(s, TCP_ACK, cycle), cycle, kind);
    s.ack_pending  = 0;
    s.unacked_segs = 0;
  endfunction

  function void send_synack(otoe_peer_sess s, longint cycle);
    otoe_seg g;
    s.snd_nxt = s.iss;
    g         = make(s, TCP_SYN | TCP_ACK, cycle);
    g.options = {};
    g.options.push_back(2);
    g.options.push_back(4);
    otoe_put16(g.options, s.mss_offer);
    if (s.sack_on) begin
      g.options.push_back(4);
      g.options.push_back(2);
    end
    if (s.ts_on) begin
      bit [31:0] v = now_ts(cycle);
      g.options.push_back(8);
      g.options.push_back(10);
      otoe_put32(g.options, v);
      otoe_put32(g.options, s.ts_recent);
      s.ts_sent.push_back(v);
    end
    if (s.ws_on) begin
      g.options.push_back(1);
      g.options.push_back(3);
      g.options.push_back(3);
      g.options.push_back(8'(s.ws_offer));
    end
    emit(g, cycle);
    s.snd_nxt = s.iss + 1;
    s.snd_una = s.iss + 1;
    s.snd_max = s.iss + 1;
    s.progress_cycle = cycle;
  endfunction

  // Queue bytes for the peer to send to the engine.
  function void send_data(int index, bytes_t data);
    otoe_peer_sess s = by_index(index);
    foreach (data[i]) s.out.push_back(data[i]);
  endfunction

  function void check_syn(otoe_peer_sess s, otoe_seg g, bit [7:0] exp_opt[$]);
    string got = "";
    string exp = "";
    foreach (g.opt_kinds[i]) got = {got, $sformatf(" %0d", g.opt_kinds[i])};
    foreach (exp_opt[i]) exp = {exp, $sformatf(" %0d", exp_opt[i])};
    if (got != exp)
      otoe_log::error($sformatf("peer %0d: SYN options [%s ] expected [%s ]", s.index, got, exp));
  endfunction

  // An engine frame that the MAC sent with a good FCS. A frame that the test
  // delivers late arrives after newer ones, so its TSval is not compared
  // with theirs.
  function void receive(bytes_t f, longint cycle, bit late = 0);
    otoe_seg       g = new();
    otoe_peer_sess s;
    bit            ok;
    ok = g.parse(f);
    if (!ok) begin
      raw_frames.push_back(f);
      return;
    end
    if (!g.ip_csum_ok) otoe_log::error($sformatf("peer: bad IPv4 checksum %s", g.describe()));
    if (!g.tcp_csum_ok) otoe_log::error($sformatf("peer: bad TCP checksum %s", g.describe()));
    if (!g.opt_ok) otoe_log::error($sformatf("peer: malformed options %s", g.describe()));
    if (g.ip_id != 0 || g.ip_frag != 16'h4000 || g.ttl != 64)
      otoe_log::error($sformatf("peer: IPv4 id %h frag %h ttl %0d", g.ip_id, g.ip_frag, g.ttl));
    if (g.src_mac != port_mac || g.src_ip != port_ip)
      otoe_log::error($sformatf("peer: source %h %h", g.src_mac, g.src_ip));
    s = find(g.dst_ip, g.dst_port, g.src_port);
    if (s == null) begin
      raw_frames.push_back(f);
      return;
    end
    if (g.dst_mac != s.mac)
      otoe_log::error($sformatf("peer %0d: destination MAC %h", s.index, g.dst_mac));
    segment(s, g, cycle, late);
  endfunction

  function void segment(otoe_peer_sess s, otoe_seg g, longint cycle, bit late = 0);
    int len = g.payload.size();

    if (life != null && life.segment(this, s, g, cycle)) return;

    if (g.flags & TCP_RST) begin
      otoe_log::info($sformatf("peer %0d: RST", s.index));
      s.state = PEER_CLOSED;
      return;
    end

    // handshake
    if (g.flags & TCP_SYN) begin
      bit [7:0] exp_opt[$];
      if (g.flags & TCP_ACK) begin
        otoe_log::error($sformatf("peer %0d: SYN-ACK from the engine", s.index));
        return;
      end
      if (s.state == PEER_SYN_RCVD && g.seq == s.irs) begin
        send_synack(s, cycle);
        return;
      end
      if (s.state != PEER_LISTEN) begin
        otoe_log::error($sformatf("peer %0d: SYN in state %0d", s.index, s.state));
        return;
      end
      exp_opt.push_back(2);
      if (g.has_sackok) exp_opt.push_back(4);
      if (g.has_ts) exp_opt.push_back(8);
      if (g.has_ws) exp_opt.push_back(3);
      check_syn(s, g, exp_opt);
      if (!g.has_mss) otoe_log::error($sformatf("peer %0d: SYN without MSS", s.index));
      s.irs        = g.seq;
      s.rcv_nxt    = g.seq + 1;
      s.right_edge = s.rcv_nxt;
      s.engine_mss = g.has_mss ? g.mss : 536;
      s.ts_on      = g.has_ts && s.ts_offer;
      s.sack_on    = g.has_sackok && s.sack_offer;
      s.ws_on      = g.has_ws;
      s.engine_ws  = g.has_ws ? g.ws : 0;
      s.ts_seen    = g.has_ts;
      if (g.has_ts) begin
        s.ts_recent      = g.tsval;
        s.last_engine_ts = g.tsval;
      end
      s.snd_wnd = g.window;
      s.state   = PEER_SYN_RCVD;
      send_synack(s, cycle);
      return;
    end
    if (s.state == PEER_LISTEN || s.state == PEER_CLOSED) begin
      otoe_log::error($sformatf("peer %0d: segment in state %0d: %s", s.index, s.state, g.describe()
                      ));
      return;
    end

    // timestamps and PAWS
    if (s.ts_on) begin
      bit known = 0;
      if (!g.has_ts) otoe_log::error($sformatf("peer %0d: segment without timestamps", s.index));
      else begin
        if (!late && seq_lt(g.tsval, s.last_engine_ts))
          otoe_log::error(
              $sformatf("peer %0d: TSval went back %0d < %0d", s.index, g.tsval, s.last_engine_ts));
        if (!late) s.last_engine_ts = g.tsval;
        foreach (s.ts_sent[i]) if (s.ts_sent[i] == g.tsecr) known = 1;
        if (!known)
          otoe_log::error($sformatf("peer %0d: TSecr %0d was never sent", s.index, g.tsecr));
        // A late copy that PAWS rejects is dropped and answered (RFC 7323).
        if (seq_lt(g.tsval, s.ts_recent)) begin
          if (!late) otoe_log::error($sformatf("peer %0d: PAWS rejects TSval %0d", s.index, g.tsval));
          else if (ack_old) send_ack(s, cycle, "dupack");
          return;
        end
      end
    end

    // ACK field
    if (!(g.flags & TCP_ACK)) begin
      otoe_log::error($sformatf("peer %0d: segment without ACK", s.index));
      return;
    end
    if (s.state == PEER_SYN_RCVD) begin
      if (g.ack != s.iss + 1) begin
        otoe_log::error($sformatf("peer %0d: handshake ACK %0d", s.index, g.ack));
        return;
      end
      s.state = PEER_ESTABLISHED;
    end
    if (seq_lt(s.snd_nxt, g.ack))
      otoe_log::error($sformatf("peer %0d: ACK %0d beyond snd_nxt %0d", s.index, g.ack, s.snd_nxt));
    else if (seq_lt(s.snd_una, g.ack)) begin
      s.snd_una        = g.ack;
      s.progress_cycle = cycle;
    end
    s.snd_wnd = int'(g.window) << s.engine_ws;

    // RFC 9293: an unacceptable segment, a probe or keepalive among them, gets an ACK
    if (ack_old && len == 0 && !(g.flags & TCP_FIN) && seq_lt(g.seq, s.rcv_nxt)) begin
      send_ack(s, cycle, "dupack");
      return;
    end

    // data
    if (len == 0 && !(g.flags & TCP_FIN)) return;
    if (g.seq == s.rcv_nxt) begin
      if (seq_lt(s.right_edge, g.seq + 32'(len)))
        otoe_log::error($sformatf(
                        "peer %0d: %0d bytes beyond the advertised window",
                        s.index,
                        int'(g.seq + 32'(len) - s.right_edge)
                        ));
      foreach (g.payload[i]) s.stream.push_back(g.payload[i]);
      s.rcv_nxt += 32'(len);
      if (g.flags & TCP_FIN) s.rcv_nxt += 1;
      s.segments++;
      if (reassemble) drain_ooo(s);
      if (s.ts_on && g.has_ts) s.ts_recent = g.tsval;
      s.unacked_segs++;
      if (!s.ack_pending) s.ack_due = cycle + ack_delay;
      s.ack_pending = 1;
      if (ack_delay == 0 || s.unacked_segs >= 2) send_ack(s, cycle);
    end else begin
      if (!loss_mode)
        otoe_log::error(
            $sformatf("peer %0d: seq %0d but rcv_nxt %0d (len %0d)", s.index, g.seq, s.rcv_nxt, len
            ));
      if (reassemble && seq_lt(s.rcv_nxt, g.seq)) begin
        otoe_chan_item it = new();
        it.bytes = g.payload;
        it.due   = longint'(g.seq);
        s.ooo.push_back(it);
        s.last_ooo_seq = g.seq;
      end
      send_ack(s, cycle, "dupack");
    end
  endfunction

  // Appends kept segments that now continue the stream; the due field holds
  // the start sequence.
  function void drain_ooo(otoe_peer_sess s);
    bit moved = 1;
    while (moved) begin
      moved = 0;
      for (int i = 0; i < s.ooo.size(); i++) begin
        bit [31:0] lo = 32'(s.ooo[i].due);
        bit [31:0] hi = lo + 32'(s.ooo[i].bytes.size());
        if (seq_le(hi, s.rcv_nxt)) begin
          s.ooo.delete(i);
          moved = 1;
          break;
        end
        if (seq_le(lo, s.rcv_nxt)) begin
          for (int b = int'(s.rcv_nxt - lo); b < s.ooo[i].bytes.size(); b++)
            s.stream.push_back(s.ooo[i].bytes[b]);
          s.rcv_nxt = hi;
          s.segments++;
          s.ooo.delete(i);
          moved = 1;
          break;
        end
      end
    end
  endfunction

  // A duplicate ACK owed to the engine, built now so that its timestamp is current.
  function bytes_t owed_dupack(otoe_peer_sess s, longint cycle);
    otoe_seg g = make(s, TCP_ACK, cycle);
    if (s.dupacks_owed > 0) s.dupacks_owed--;
    return g.build();
  endfunction

  function void step(longint cycle);
    if (life != null) life.step(this, cycle);
    foreach (sess[i]) begin
      otoe_peer_sess s = sess[i];
      if (s.state != PEER_ESTABLISHED) continue;
      if (s.ack_pending && cycle >= s.ack_due) send_ack(s, cycle);

      // go back to snd_una when the engine stops acknowledging
      if (s.snd_una != s.snd_nxt && cycle - s.progress_cycle > rto_cycles) begin
        s.snd_nxt        = s.snd_una;
        s.progress_cycle = cycle;
        s.go_backs++;
      end

      // new data within the engine's window, built when the MAC is nearly free
      // so that its ACK and timestamp are current
      if (!s.hold && mac_rx.queue.size() + to_engine.items.size() < 2 &&
          int'(s.snd_nxt - s.iss - 1) < s.out.size() &&
          seq_lt(
              s.snd_nxt, s.snd_una + 32'(s.snd_wnd)
          )) begin
        otoe_seg g;
        int      off = int'(s.snd_nxt - s.iss - 1);
        int      n = s.out.size() - off;
        int      room = int'(s.snd_una + 32'(s.snd_wnd) - s.snd_nxt);
        int      mss = s.engine_mss - (s.ts_on ? 12 : 0);
        if (n > mss) n = mss;
        if (n > room) n = room;
        g = make(s, TCP_ACK | TCP_PSH, cycle);
        for (int b = 0; b < n; b++) g.payload.push_back(s.out[off+b]);
        // tshark flags a resend after going back, as it does the engine's
        emit(g, cycle, loss_mode && seq_lt(s.snd_nxt, s.snd_max) ? "retrans" : "");
        if (s.snd_una == s.snd_nxt) s.progress_cycle = cycle;
        s.snd_nxt += 32'(n);
        if (seq_lt(s.snd_max, s.snd_nxt)) s.snd_max = s.snd_nxt;
        s.ack_pending  = 0;
        s.unacked_segs = 0;
      end
    end
  endfunction
endclass

// A point from which a resend must follow within the retransmission budget
class otoe_loss_point;
  int            session;
  bit     [31:0] seq;
  longint        cycle;  // last beat of the ACK on s_axis_rx
  string         why;
endclass

// The sender's view of loss, kept from the ACKs that reached the engine and
// the segments it sent. Loss is decided as RFC 6675 (DupThresh 3, IsLost)
// for a session with SACK and as RFC 5681 and 6582 without.
class otoe_loss_sess;
  bit            sack;
  int            mss;
  bit     [31:0] high_ack;
  bit     [31:0] high_data;
  bit            started = 0;
  bit     [31:0] seg_lo[$];  // segment starts above high_ack, in order
  bit     [31:0] seg_hi[$];
  bit     [31:0] sacked_lo[$];  // merged, in order
  bit     [31:0] sacked_hi[$];
  int            dupacks = 0;
  bit     [15:0] last_wnd;
  bit            in_recovery = 0;
  bit     [31:0] recovery_point;
  bit            lost[bit [31:0]];  // segments already reported lost
  bit            after_rto = 0;  // go-back-N may resend SACKed data until recovery ends
  bit     [31:0] block_lo[$];  // every SACK block taken since the last RTO, with its ACK's last beat
  bit     [31:0] block_hi[$];
  longint        block_cycle[$];

  // The engine's receive side, for the sequence and PAWS tests
  bit            rcv_init = 0;
  bit     [31:0] rcv_start;
  bit     [31:0] rcv_nxt;
  bit            ts_on = 0;
  bit     [31:0] ts_recent;
  bit     [31:0] sent_ack[$];  // ACK numbers of the engine's segments, with their last beats
  longint        sent_end[$];
endclass

class otoe_loss_watch;
  otoe_loss_sess   ss     [int];
  otoe_loss_point  points [$];
  int              entries = 0;  // recovery episodes the model entered
  int              paws_drops = 0;  // ACKs the model dropped as old duplicates
  int              seq_drops = 0;
  int              las_unsure = 0;  // TS.Recent updates decided inside the outcome window

  // A segment of the engine, neither SYN nor RST, whose last beat came at cycle
  function void on_sent(int s, bit [31:0] ack, longint cycle);
    otoe_loss_sess w = get(s);
    w.sent_ack.push_back(ack);
    w.sent_end.push_back(cycle);
    while (w.sent_ack.size() > 1 && w.sent_end[1] + 64 < cycle) begin
      void'(w.sent_ack.pop_front());
      void'(w.sent_end.pop_front());
    end
  endfunction

  // Whether a segment at seq is at most Last.ACK.sent for a segment whose
  // last beat came at cycle. A sent frame counts from its transmit outcome,
  // which a segment up to 4 cycles behind the frame's last beat may not see,
  // so those frames are left out and a decision they would change is counted.
  function bit below_las(otoe_loss_sess w, bit [31:0] seq, longint cycle);
    bit            sure = 0;
    bit            newest = 0;
    bit     [31:0] las;
    for (int i = w.sent_ack.size() - 1; i >= 0; i--)
    if (w.sent_end[i] + 4 < cycle) begin
      las  = w.sent_ack[i];
      sure = 1;
      break;
    end
    if (!sure) return 0;
    newest = seq_le(seq, w.sent_ack[w.sent_ack.size()-1]);
    if (newest != seq_le(seq, las)) las_unsure++;
    return seq_le(seq, las);
  endfunction

  // RFC 9293 section 3.10.7.4 and RFC 7323 section 5.3 as the engine applies
  // them. The peer never sends above the engine's window, so the window's
  // upper edge is left out. Returns whether the segment is taken.
  function bit taken(otoe_loss_sess w, otoe_seg g, longint cycle);
    bit [31:0] len = 32'(g.seg_len());
    bit [31:0] off = g.seq - w.rcv_nxt;
    bit [31:0] end_off = g.seq + len - 32'd1 - w.rcv_nxt;
    bit        seq_ok = (len == 0) ? !off[31] : (!off[31] || !end_off[31]);
    bit [31:0] ts_diff = g.tsval - w.ts_recent;
    if (!seq_ok) begin
      seq_drops++;
      return 0;
    end
    if (w.ts_on && (!g.has_ts || ts_diff[31])) begin
      paws_drops++;
      return 0;
    end
    if (w.ts_on && below_las(w, g.seq, cycle)) w.ts_recent = g.tsval;
    if (len != 0 && (off == 0 || off[31]) && seq_lt(w.rcv_nxt, g.seq + len)) w.rcv_nxt = g.seq + len;
    return 1;
  endfunction

  function otoe_loss_sess get(int s);
    if (!ss.exists(s)) ss[s] = new();
    return ss[s];
  endfunction

  // New data from the engine
  function void on_data(int s, bit [31:0] lo, bit [31:0] hi);
    otoe_loss_sess w = get(s);
    if (!w.started) begin
      w.started  = 1;
      w.high_ack = lo;
    end
    if (w.seg_lo.size() == 0 || seq_lt(w.seg_lo[w.seg_lo.size()-1], lo)) begin
      w.seg_lo.push_back(lo);
      w.seg_hi.push_back(hi);
    end
    if (seq_lt(w.high_data, hi) || w.seg_lo.size() == 1) w.high_data = hi;
  endfunction

  function bit is_sacked(otoe_loss_sess w, bit [31:0] lo, bit [31:0] hi);
    foreach (w.sacked_lo[i]) if (seq_le(w.sacked_lo[i], lo) && seq_le(hi, w.sacked_hi[i])) return 1;
    return 0;
  endfunction

  // Whether [lo, hi) was SACKed by ACKs whose last beat came before the cycle
  // given, which is when a resend's first beat was presented
  function bit sacked_before(otoe_loss_sess w, bit [31:0] lo, bit [31:0] hi, longint cycle);
    bit [31:0] at = lo;
    bit        moved = 1;
    while (moved && seq_lt(at, hi)) begin
      moved = 0;
      foreach (w.block_lo[i])
      if (w.block_cycle[i] < cycle && seq_le(w.block_lo[i], at) && seq_lt(at, w.block_hi[i])) begin
        at    = w.block_hi[i];
        moved = 1;
      end
    end
    return !seq_lt(at, hi);
  endfunction

  // RFC 6675 IsLost: DupThresh discontiguous SACKed ranges above the segment,
  // or more than (DupThresh - 1) * SMSS SACKed bytes above it
  function bit is_lost(otoe_loss_sess w, bit [31:0] hi);
    int bytes = 0;
    int ranges = 0;
    foreach (w.sacked_lo[i])
    if (seq_le(hi, w.sacked_lo[i])) begin
      bytes += int'(w.sacked_hi[i] - w.sacked_lo[i]);
      ranges++;
    end
    return ranges >= 3 || bytes > 2 * w.mss;
  endfunction

  function void add_sacked(otoe_loss_sess w, bit [31:0] lo, bit [31:0] hi);
    bit [31:0] l[$];
    bit [31:0] h[$];
    bit        placed = 0;
    foreach (w.sacked_lo[i]) begin
      if (!placed && seq_lt(lo, w.sacked_lo[i])) begin
        l.push_back(lo);
        h.push_back(hi);
        placed = 1;
      end
      l.push_back(w.sacked_lo[i]);
      h.push_back(w.sacked_hi[i]);
    end
    if (!placed) begin
      l.push_back(lo);
      h.push_back(hi);
    end
    w.sacked_lo = {};
    w.sacked_hi = {};
    foreach (l[i])
    if (w.sacked_lo.size() != 0 && seq_le(l[i], w.sacked_hi[w.sacked_hi.size()-1])) begin
      if (seq_lt(w.sacked_hi[w.sacked_hi.size()-1], h[i])) w.sacked_hi[w.sacked_hi.size()-1] = h[i];
    end else begin
      w.sacked_lo.push_back(l[i]);
      w.sacked_hi.push_back(h[i]);
    end
  endfunction

  function void point(int s, bit [31:0] seq, longint cycle, string why);
    otoe_loss_point p = new();
    p.session = s;
    p.seq     = seq;
    p.cycle   = cycle;
    p.why     = why;
    points.push_back(p);
  endfunction

  // An RTO ends recovery, and SACK information gathered before it no longer
  // protects a segment from go-back-N (RFC 6675 section 5.1).
  function void on_rto(int s);
    otoe_loss_sess w = get(s);
    w.in_recovery    = 1;
    w.recovery_point = w.high_data;
    w.sacked_lo      = {};
    w.sacked_hi      = {};
    w.block_lo       = {};
    w.block_hi       = {};
    w.block_cycle    = {};
    w.dupacks        = 0;
    w.after_rto      = 1;
    w.lost.delete();
  endfunction

  // An ACK whose last beat reached the engine in this cycle
  function void on_ack(int s, otoe_seg g, longint cycle);
    otoe_loss_sess w = get(s);
    bit            outstanding;
    bit            dup = 0;
    if (!g.ip_csum_ok || !g.tcp_csum_ok) return;

    // The SYN-ACK of the active open starts the receive side, and a copy of
    // it changes nothing
    if ((g.flags & TCP_SYN) && (g.flags & TCP_ACK)) begin
      if (w.rcv_init && g.seq + 32'd1 == w.rcv_start) return;
      w.rcv_init  = 1;
      w.rcv_start = g.seq + 32'd1;
      w.rcv_nxt   = g.seq + 32'd1;
      w.ts_on     = g.has_ts;
      w.ts_recent = g.tsval;
      w.sent_ack  = {g.seq + 32'd1};
      w.sent_end  = {cycle - 5};
      return;
    end
    if (w.rcv_init && !(g.flags & TCP_RST) && !taken(w, g, cycle)) return;
    if (!w.started || !(g.flags & TCP_ACK) || (g.flags & (TCP_SYN | TCP_RST))) return;
    if (seq_lt(w.high_data, g.ack)) return;
    outstanding = w.high_ack != w.high_data;
    if (seq_lt(w.high_ack, g.ack)) begin
      w.high_ack = g.ack;
      w.dupacks  = 0;
      while (w.seg_lo.size() != 0 && seq_le(w.seg_hi[0], g.ack)) begin
        void'(w.seg_lo.pop_front());
        void'(w.seg_hi.pop_front());
      end
      while (w.sacked_lo.size() != 0 && seq_le(w.sacked_hi[0], g.ack)) begin
        void'(w.sacked_lo.pop_front());
        void'(w.sacked_hi.pop_front());
      end
      if (w.sacked_lo.size() != 0 && seq_lt(w.sacked_lo[0], g.ack)) w.sacked_lo[0] = g.ack;
      if (w.in_recovery && !seq_lt(g.ack, w.recovery_point)) begin
        w.in_recovery = 0;
        w.after_rto   = 0;
      end
      else if (w.in_recovery && !w.sack && w.seg_lo.size() != 0)
        point(s, g.ack, cycle, "NewReno partial ACK");
    end else if (g.ack == w.high_ack && g.payload.size() == 0 && !(g.flags & TCP_FIN) &&
               outstanding && g.window == w.last_wnd) begin
      w.dupacks++;
      dup = 1;
    end
    w.last_wnd = g.window;

    // SACK blocks above the cumulative ACK; D-SACK blocks are ignored
    if (w.sack)
      for (int b = 0; b < g.sack_blocks; b++)
      if (seq_lt(g.ack, g.sack_right[b]) && seq_le(g.sack_right[b], w.high_data) &&
          seq_lt(g.sack_left[b], g.sack_right[b])) begin
        add_sacked(w, seq_lt(g.sack_left[b], g.ack) ? g.ack : g.sack_left[b], g.sack_right[b]);
        w.block_lo.push_back(seq_lt(g.sack_left[b], g.ack) ? g.ack : g.sack_left[b]);
        w.block_hi.push_back(g.sack_right[b]);
        w.block_cycle.push_back(cycle);
      end

    // entry into recovery
    if (!w.in_recovery && outstanding && w.seg_lo.size() != 0 &&
        ((w.sack && is_lost(w, w.seg_hi[0]) && !is_sacked(w, w.seg_lo[0], w.seg_hi[0])) ||
         (!w.sack && dup && w.dupacks == 3) || (w.sack && dup && w.dupacks >= 3))) begin
      w.in_recovery    = 1;
      w.recovery_point = w.high_data;
      w.lost[w.seg_lo[0]] = 1;
      entries++;
      point(s, w.seg_lo[0], cycle, "recovery entry");
    end

    // holes above the first that this ACK shows to be lost
    if (w.sack && w.in_recovery)
      foreach (w.seg_lo[i])
      if (!w.lost.exists(w.seg_lo[i]) && !is_sacked(w, w.seg_lo[i], w.seg_hi[i]) &&
          is_lost(w, w.seg_hi[i])) begin
        w.lost[w.seg_lo[i]] = 1;
        point(s, w.seg_lo[i], cycle, "SACK hole");
      end
  endfunction
endclass

// What the channel did that may make the engine resend: a hole from a lost,
// late or overtaken segment explains resends from its start up, and a lost
// or overtaken ACK explains resends below its ACK number. Each lasts until an
// ACK past it reaches the engine.
class otoe_explain_rec;
  int            session;
  bit            hole;
  bit     [31:0] key;
  longint        from;
  longint        cleared = -1;
  string         what;
endclass

class otoe_explainer;
  otoe_explain_rec recs[$];
  otoe_peer        peer;
  otoe_channel     to_peer;
  int              grace = 16;  // cycles an ACK needs to take effect

  function new(otoe_peer peer, otoe_channel to_peer);
    this.peer    = peer;
    this.to_peer = to_peer;
  endfunction

  function void add(int s, bit hole, bit [31:0] key, longint from, string what);
    otoe_explain_rec r = new();
    r.session = s;
    r.hole    = hole;
    r.key     = key;
    r.from    = from;
    r.what    = what;
    recs.push_back(r);
  endfunction

  // A frame the channel dropped, duplicated, held back or reordered
  function void noted(otoe_chan_item it, bit towards_peer);
    otoe_seg       g = new();
    otoe_peer_sess ps;
    if (!g.parse(it.bytes)) return;
    if (towards_peer) begin
      ps = peer.find(g.dst_ip, g.dst_port, g.src_port);
      if (ps == null || g.payload.size() == 0) return;
      if (it.kind == "dup") add(ps.index, 1, ps.rcv_nxt, it.due, "duplicated segment");
      else add(ps.index, 1, g.seq, it.due, {it.kind, " segment"});
    end else begin
      ps = peer.find(g.src_ip, g.src_port, g.dst_port);
      if (ps == null || !(g.flags & TCP_ACK)) return;
      if (it.kind == "dup") add(ps.index, 1, g.ack, it.due, "duplicated ACK");
      else add(ps.index, 0, g.ack, it.due, {it.kind, " ACK"});
    end
  endfunction

  // A peer frame whose last beat reached the engine
  function void engine_ack(int s, bit [31:0] ack, longint cycle);
    foreach (recs[i])
    if (recs[i].session == s && recs[i].cleared < 0 &&
        (recs[i].hole ? seq_lt(recs[i].key, ack) : seq_le(recs[i].key, ack)))
      recs[i].cleared = cycle;
    // forget what has long been cleared
    while (recs.size() != 0 && recs[0].cleared >= 0 && recs[0].cleared + 100000 < cycle)
      void'(recs.pop_front());
  endfunction

  // The reason for a resend of [lo, hi) first presented in cycle at, or ""
  function string why(int s, bit [31:0] lo, bit [31:0] hi, longint at);
    foreach (recs[i]) begin
      otoe_explain_rec r = recs[i];
      if (r.session != s || r.from > at || (r.cleared >= 0 && at > r.cleared + grace)) continue;
      if (r.hole ? seq_lt(r.key, hi) : seq_lt(lo, r.key)) return r.what;
    end
    // a segment still in the channel that a later one has overtaken
    foreach (to_peer.items[i]) begin
      otoe_seg       g = new();
      otoe_peer_sess ps;
      if (!to_peer.items[i].data || to_peer.items[i].order > to_peer.taken_max) continue;
      if (!g.parse(to_peer.items[i].bytes)) continue;
      ps = peer.find(g.dst_ip, g.dst_port, g.src_port);
      if (ps != null && ps.index == s && seq_lt(g.seq, hi)) return "overtaken segment";
    end
    return "";
  endfunction
endclass

// Close, resets and a silent peer (RFC 9293). The peer session stays
// PEER_ESTABLISHED from the handshake until the connection is fully closed, so
// that the data, ACK and go-back code above keeps running while FINs are
// exchanged. The hook sees every engine segment first.

typedef enum int {
  LIFE_OPEN,
  LIFE_CLOSE_WAIT,
  LIFE_LAST_ACK,
  LIFE_FIN_WAIT_1,
  LIFE_FIN_WAIT_2,
  LIFE_CLOSING,
  LIFE_TIME_WAIT,
  LIFE_CLOSED
} otoe_life_state_e;

// An engine segment as the peer saw it
class otoe_life_seen;
  longint                  cycle;
  bit               [31:0] seq;
  bit               [31:0] ack;
  bit               [ 7:0] flags;
  int                      len;
  bit                      has_ts;
  bit               [31:0] tsval;
  otoe_life_state_e        state;  // the peer's state when it arrived
endclass

class otoe_life_sess;
  otoe_life_state_e state = LIFE_OPEN;
  bit close_req = 0;  // FIN after the queued data
  bit fin_in = 0;
  bit [31:0] fin_in_seq;  // sequence number of the engine's FIN
  bit fin_out = 0;
  bit fin_acked = 0;
  bit [31:0] fin_out_seq;
  int fin_out_count = 0;
  int fin_in_count = 0;
  bit dead = 0;  // answers nothing
  bit rst_reply = 0;  // answer segments after CLOSED with an RST
  int syns = 0;
  int probes = 0;  // segments one below rcv_nxt without data
  int strays = 0;  // segments after CLOSED
  int rsts = 0;
  int late_data = 0;  // data bytes beyond the engine's FIN
  longint tw_end;
  otoe_life_seen seen[$];
endclass

class otoe_peer_life;
  otoe_life_sess ls[int];
  int tw_cycles = 20000;
  int relistens = 0;

  function otoe_life_sess get(int index);
    if (!ls.exists(index)) ls[index] = new();
    return ls[index];
  endfunction

  function void close(int index);
    otoe_life_sess l = get(index);
    l.close_req = 1;
  endfunction

  // Data the peer would send. Refused after the peer's own close.
  function bit offer(otoe_peer p, int index, bytes_t data);
    otoe_life_sess l = get(index);
    if (l.close_req || l.state == LIFE_CLOSED) begin
      otoe_log::info($sformatf("peer %0d: data after its FIN refused", index));
      return 0;
    end
    p.send_data(index, data);
    return 1;
  endfunction

  // A segment built from the peer's state that the test changes and sends.
  function otoe_seg craft(otoe_peer p, int index, bit [7:0] flags, longint cycle);
    otoe_peer_sess s = p.by_index(index);
    return p.make(s, flags, cycle);
  endfunction

  // A fresh listening session for a reopen, with a new ISS.
  function otoe_peer_sess relisten(otoe_peer p, int index);
    otoe_peer_sess old = p.by_index(index);
    otoe_peer_sess s;
    foreach (p.sess[i])
    if (p.sess[i] == old) begin
      p.sess.delete(i);
      break;
    end
    s = p.add(index, old.ip, old.port, old.engine_port, old.mac);
    relistens++;
    s.iss = old.iss + 32'h0101_0000 * 32'(relistens);
    ls[index] = new();
    return s;
  endfunction

  function bit is_probe(otoe_peer_sess s, otoe_seg g);
    return g.payload.size() == 0 && !(g.flags & (TCP_SYN | TCP_FIN | TCP_RST)) &&
        g.seq + 32'd1 == s.rcv_nxt;
  endfunction

  // RFC 9293 section 3.10.7.1, for a peer that has closed
  function void reply_rst(otoe_peer p, otoe_peer_sess s, otoe_seg g, longint cycle);
    otoe_seg r = p.make(s, TCP_RST | TCP_ACK, cycle);
    r.options = {};
    r.seq     = (g.flags & TCP_ACK) ? g.ack : 32'h0;
    r.ack     = g.seq + 32'(g.seg_len());
    if (g.flags & TCP_ACK) r.flags = TCP_RST;
    p.emit(r, cycle, "rst");
  endfunction

  // Returns 1 when the segment is handled here.
  function bit segment(otoe_peer p, otoe_peer_sess s, otoe_seg g, longint cycle);
    otoe_life_sess l = get(s.index);
    otoe_life_seen v = new();
    int len = g.payload.size();
    v.cycle  = cycle;
    v.seq    = g.seq;
    v.ack    = g.ack;
    v.flags  = g.flags;
    v.len    = len;
    v.has_ts = g.has_ts;
    v.tsval  = g.tsval;
    v.state  = l.state;
    l.seen.push_back(v);
    if (l.seen.size() > 4096) void'(l.seen.pop_front());

    if (l.dead) begin
      if (g.flags & TCP_SYN) l.syns++;
      else if (s.state == PEER_ESTABLISHED && is_probe(s, g)) l.probes++;
      s.ack_pending = 0;
      return 1;
    end

    // RFC 5961: only an RST at exactly rcv_nxt resets a synchronized peer
    if (g.flags & TCP_RST) begin
      l.rsts++;
      otoe_log::info($sformatf("peer %0d: RST seq %0d rcv_nxt %0d", s.index, g.seq, s.rcv_nxt));
      if (s.state == PEER_ESTABLISHED && l.state != LIFE_CLOSED && g.seq == s.rcv_nxt) begin
        l.state = LIFE_CLOSED;
        s.state = PEER_CLOSED;
      end
      return 1;
    end

    if (l.state == LIFE_CLOSED) begin
      l.strays++;
      if (l.rst_reply) reply_rst(p, s, g, cycle);
      return 1;
    end

    if (l.state == LIFE_TIME_WAIT) begin
      if ((g.flags & TCP_FIN) && g.seq + 32'(len) == l.fin_in_seq) begin
        l.fin_in_count++;
        l.tw_end = cycle + tw_cycles;
        p.send_ack(s, cycle, "retrans");
      end else l.strays++;
      return 1;
    end

    if (s.state != PEER_ESTABLISHED) return 0;

    // TS.Recent from a pure ACK
    // RFC 7323 section 4.3 takes TS.Recent from every acceptable segment at
    // Last.ACK.sent, a pure ACK included. Without this a session that sends no
    // more data (FIN_WAIT_2) never refreshes it, and its idle ACK fails PAWS.
    if (s.ts_on && g.has_ts && len == 0 && !(g.flags & (TCP_SYN | TCP_FIN | TCP_RST)) &&
        g.seq == s.rcv_nxt && !s.ack_pending && !seq_lt(g.tsval, s.ts_recent))
      s.ts_recent = g.tsval;

    // keepalive or window probe
    if (is_probe(s, g)) begin
      l.probes++;
      p.send_ack(s, cycle, "dupack");
      return 1;
    end

    if (l.fin_in && len != 0 && seq_lt(l.fin_in_seq, g.seq + 32'(len))) begin
      l.late_data += len;
      otoe_log::error($sformatf(
                      "peer %0d: data to %0d after the engine's FIN at %0d",
                      s.index,
                      g.seq + 32'(len),
                      l.fin_in_seq
                      ));
      return 1;
    end

    // the ACK of our FIN
    if (l.fin_out && !l.fin_acked && (g.flags & TCP_ACK) && g.ack == l.fin_out_seq + 32'd1) begin
      l.fin_acked = 1;
      case (l.state)
        LIFE_FIN_WAIT_1: l.state = LIFE_FIN_WAIT_2;
        LIFE_CLOSING: begin
          l.state  = LIFE_TIME_WAIT;
          l.tw_end = cycle + tw_cycles;
        end
        LIFE_LAST_ACK: begin
          s.snd_una = g.ack;
          l.state   = LIFE_CLOSED;
          s.state   = PEER_CLOSED;
          return 1;
        end
        default: ;
      endcase
    end

    // the engine's FIN, first or again
    if (g.flags & TCP_FIN) begin
      l.fin_in_count++;
      if (l.fin_in) begin
        if (g.seq + 32'(len) != l.fin_in_seq)
          otoe_log::error(
              $sformatf(
              "peer %0d: FIN at %0d, the first was at %0d", s.index, g.seq + 32'(len), l.fin_in_seq
              ));
        p.send_ack(s, cycle, "retrans");
        return 1;
      end
      if (g.seq == s.rcv_nxt) begin
        l.fin_in     = 1;
        l.fin_in_seq = g.seq + 32'(len);
        case (l.state)
          LIFE_OPEN: l.state = LIFE_CLOSE_WAIT;
          LIFE_FIN_WAIT_1: l.state = LIFE_CLOSING;
          LIFE_FIN_WAIT_2: begin
            l.state  = LIFE_TIME_WAIT;
            l.tw_end = cycle + tw_cycles;
          end
          default: ;
        endcase
      end
    end
    return 0;
  endfunction

  function void step(otoe_peer p, longint cycle);
    foreach (p.sess[i]) begin
      otoe_peer_sess s = p.sess[i];
      otoe_life_sess l;
      if (!ls.exists(s.index)) continue;
      l = ls[s.index];
      if (l.dead) begin
        s.ack_pending = 0;
        continue;
      end
      if (l.state == LIFE_TIME_WAIT && cycle >= l.tw_end) begin
        l.state = LIFE_CLOSED;
        s.state = PEER_CLOSED;
      end
      if (s.state != PEER_ESTABLISHED || !l.close_req || l.fin_acked) continue;
      if (l.state == LIFE_TIME_WAIT || l.state == LIFE_CLOSED) continue;

      // FIN after the last data byte, and again after a go-back
      if (s.snd_nxt == s.iss + 32'd1 + 32'(s.out.size()) &&
          p.mac_rx.queue.size() + p.to_engine.items.size() < 2) begin
        otoe_seg g = p.make(s, TCP_FIN | TCP_ACK, cycle);
        p.emit(g, cycle, l.fin_out ? "retrans" : "");
        if (!l.fin_out) begin
          l.fin_out     = 1;
          l.fin_out_seq = s.snd_nxt;
          l.state       = l.state == LIFE_CLOSE_WAIT ? LIFE_LAST_ACK : LIFE_FIN_WAIT_1;
        end
        l.fin_out_count++;
        if (s.snd_una == s.snd_nxt) s.progress_cycle = cycle;
        s.snd_nxt += 1;
        s.ack_pending  = 0;
        s.unacked_segs = 0;
      end
    end
  endfunction
endclass
