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

  // send side
  bit [31:0] iss;
  bit [31:0] snd_una;
  bit [31:0] snd_nxt;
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

  function new(longint unsigned seed);
    rng = new(seed);
  endfunction

  function void put(bytes_t bytes, bit is_data, longint cycle, string kind = "");
    otoe_chan_item it;
    int copies = 1;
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
        return;
      end
      pick_count++;
    end
    if (is_data) begin
      foreach (drop_list[i])
      if (drop_list[i] == data_frames) begin
        data_frames++;
        dropped++;
        return;
      end
      data_frames++;
    end
    if (rng.chance(drop_pct)) begin
      dropped++;
      return;
    end
    if (rng.chance(dup_pct)) copies = 2;
    for (int c = 0; c < copies; c++) begin
      it       = new();
      it.bytes = bytes;
      it.due   = cycle + rng.range(0, delay_max);
      it.kind  = kind;
      items.push_back(it);
    end
  endfunction

  // frames whose delay has passed, in due order
  function void take(longint cycle, ref bytes_t out[$], ref string kinds[$]);
    for (int i = 0; i < items.size();) begin
      if (items[i].due <= cycle) begin
        out.push_back(items[i].bytes);
        kinds.push_back(items[i].kind);
        items.delete(i);
      end else i++;
    end
  endfunction
endclass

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
    return 32'(cycle / ts_div) + 32'h7000_0000;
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
    return g;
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
        if (seq_lt(g.tsval, s.ts_recent)) begin
          otoe_log::error($sformatf("peer %0d: PAWS rejects TSval %0d", s.index, g.tsval));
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
        emit(g, cycle);
        if (s.snd_una == s.snd_nxt) s.progress_cycle = cycle;
        s.snd_nxt += 32'(n);
        s.ack_pending  = 0;
        s.unacked_segs = 0;
      end
    end
  endfunction
endclass
