// MAC models and the pcap writer

class otoe_pcap;
  int    fd = 0;
  int    frames = 0;
  string kinds[int];  // frame number to what the tshark check must accept

  function void open(string name);
    fd = $fopen(name, "wb");
    if (fd == 0) begin
      otoe_log::error($sformatf("cannot open pcap %s", name));
      return;
    end
    put32(32'hA1B2_C3D4);
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(65535);
    put32(1);
  endfunction

  function void put16(bit [15:0] v);
    $fwrite(fd, "%c%c", v[7:0], v[15:8]);
  endfunction

  function void put32(bit [31:0] v);
    $fwrite(fd, "%c%c%c%c", v[7:0], v[15:8], v[23:16], v[31:24]);
  endfunction

  // Pads to the Ethernet minimum and appends the FCS, inverted for a bad frame.
  function void write(bytes_t frame, bit bad, longint cycle, string kind = "");
    bit [31:0] fcs;
    longint    ns = cycle * 256 / 100;
    if (fd == 0) return;
    while (frame.size() < 60) frame.push_back(8'h00);
    fcs = otoe_crc32(frame);
    if (bad) fcs = ~fcs;
    for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
    put32(32'(ns / 1000000000));
    put32(32'((ns / 1000) % 1000000));
    put32(frame.size());
    put32(frame.size());
    foreach (frame[i]) $fwrite(fd, "%c", frame[i]);
    frames++;
    if (bad) kinds[frames] = "bad";
    else if (kind != "") kinds[frames] = kind;
  endfunction

  function void close(string expect_name);
    int efd;
    if (fd == 0) return;
    $fclose(fd);
    fd  = 0;
    efd = $fopen(expect_name, "w");
    $fwrite(efd, "frames %0d\n", frames);
    foreach (kinds[n]) $fwrite(efd, "%0d %s\n", n, kinds[n]);
    $fclose(efd);
  endfunction
endclass

// One frame seen on the transmit port
class otoe_tx_frame;
  bytes_t bytes;
  bit     bad;
  longint present   [$];  // cycle each beat was first presented
  longint last_xfer;
  int     index;
endclass

class otoe_mac_tx;
  virtual otoe_tb_if vif;
  otoe_rng rng;
  // Backpressure is on by default: tready is low in about one cycle of ten,
  // and now and then for a run of up to 12 cycles.
  int ready_pct = 90;
  int stall_pct = 1;
  int stall_max = 12;
  int stall_left = 0;
  otoe_tx_frame done[$];  // completed frames, taken by the environment
  otoe_tx_frame cur;
  int frame_count = 0;
  longint last_end = -1;  // cycle of the last beat transfer
  bit in_frame = 0;

  // fill measurement: per cycle, bit 0 is tready and bit 1 a transfer
  bit tracing = 0;
  longint trace_start = 0;
  byte unsigned trace[$];
  longint idle_in_frame = 0;
  bit hold = 0;  // previous cycle had tvalid && !tready
  bit [63:0] hold_data;
  bit [7:0] hold_keep;
  bit hold_last;
  bit hold_user;

  function new(virtual otoe_tb_if vif, longint unsigned seed);
    this.vif = vif;
    rng      = new(seed);
  endfunction

  function bit busy();
    return in_frame;
  endfunction

  function void reset();
    in_frame = 0;
    hold     = 0;
    cur      = null;
  endfunction

  function void default_ready();
    ready_pct = 90;
  endfunction

  function void step(longint cycle);
    bit        valid = vif.m_axis_tx_tvalid;
    bit        ready = vif.m_axis_tx_tready;
    bit [63:0] data = vif.m_axis_tx_tdata;
    bit [ 7:0] keep = vif.m_axis_tx_tkeep;
    bit        last = vif.m_axis_tx_tlast;
    bit        user = vif.m_axis_tx_tuser;

    if (vif.rst) begin
      reset();
      vif.m_axis_tx_tready <= 1'b0;
      return;
    end

    // stream rules
    if (hold) begin
      if (!valid) otoe_log::error("mac tx: tvalid dropped before tready");
      else if (data !== hold_data || keep !== hold_keep || last !== hold_last || user !== hold_user)
        otoe_log::error("mac tx: beat changed while waiting for tready");
    end
    if (in_frame && !valid) begin
      otoe_log::error("mac tx: idle cycle inside a frame (underrun)");
      idle_in_frame++;
    end
    if (tracing) trace.push_back({6'h0, valid && ready, ready});
    if (valid) begin
      if ($isunknown({data, keep, last, user})) otoe_log::error("mac tx: X on a valid beat");
      if (!last && keep != 8'hFF) otoe_log::error($sformatf("mac tx: keep %02x before last", keep));
      if (keep == 0 || ((keep + 8'd1) & keep) != 0)
        otoe_log::error($sformatf("mac tx: keep %02x not contiguous", keep));
      if (!in_frame) begin
        cur       = new();
        cur.index = frame_count;
        in_frame  = 1;
      end
      if (!hold) cur.present.push_back(cycle);
    end

    // transfer
    if (valid && ready) begin
      for (int i = 0; i < 8; i++) if (keep[i]) cur.bytes.push_back(data[8*i+:8]);
      if (last) begin
        cur.bad       = user;
        cur.last_xfer = cycle;
        last_end      = cycle;
        done.push_back(cur);
        frame_count++;
        in_frame = 0;
        cur      = null;
      end
    end
    hold      = valid && !ready;
    hold_data = data;
    hold_keep = keep;
    hold_last = last;
    hold_user = user;

    vif.m_axis_tx_tready <= next_ready();
  endfunction

  function bit next_ready();
    if (ready_pct >= 100) return 1'b1;
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if (rng.chance(stall_pct)) begin
      stall_left = rng.range(0, stall_max - 1);
      return 1'b0;
    end
    return rng.chance(ready_pct);
  endfunction
endclass

class otoe_rx_item;
  bytes_t bytes;
  bit     bad;
  string  kind;
  longint end_cycle = -1;  // cycle of the last beat transfer
endclass

class otoe_mac_rx;
  virtual otoe_tb_if vif;
  otoe_rng           rng;
  otoe_rx_item       queue  [$];
  otoe_rx_item       cur;
  otoe_pcap          pcap;
  int                pos         = 0;
  int                gap_max     = 0;  // idle cycles between frames, 0 = back to back
  int                gap_fixed   = -1;  // exact idle cycles after each frame, in place of the draw
  int                gap         = 0;
  // With line_rate set, frames are spaced as on a 25GbE wire: FCS, preamble and
  // inter-frame gap add 24 byte times to every frame, and fractions carry over.
  bit                line_rate   = 0;
  int                wire_bytes  = 0;
  otoe_rx_item       finished[$];  // frames fully transferred, taken by the environment
  bit                driving     = 0;
  int                sent        = 0;
  otoe_rx_item       last_done;  // the frame whose last beat transferred most recently

  function new(virtual otoe_tb_if vif, longint unsigned seed);
    this.vif = vif;
    rng      = new(seed);
  endfunction

  function void send(bytes_t bytes, bit bad = 0, string kind = "");
    void'(send_item(bytes, bad, kind));
  endfunction

  function otoe_rx_item send_item(bytes_t bytes, bit bad = 0, string kind = "");
    otoe_rx_item it = new();
    while (bytes.size() < 60) bytes.push_back(8'h00);
    it.bytes = bytes;
    it.bad   = bad;
    it.kind  = kind;
    queue.push_back(it);
    return it;
  endfunction

  function bit idle();
    return queue.size() == 0 && cur == null;
  endfunction

  function void step(longint cycle);
    bit [63:0] data;
    bit [ 7:0] keep;
    int        n;

    if (vif.rst) begin
      cur     = null;
      driving = 0;
      vif.s_axis_rx_tvalid <= 1'b0;
      return;
    end

    // beat accepted in the cycle that just ended
    if (driving && vif.s_axis_rx_tvalid && vif.s_axis_rx_tready) begin
      pos += 8;
      if (pos >= cur.bytes.size()) begin
        cur.end_cycle = cycle;
        if (pcap != null) pcap.write(cur.bytes, cur.bad, cycle, cur.kind);
        sent++;
        last_done = cur;
        finished.push_back(cur);
        driving = 0;
        gap     = rng.range(0, gap_max);
        if (gap_fixed >= 0) gap = gap_fixed;
        if (line_rate) begin
          int n = ((cur.bytes.size() + 7) / 8) * 8;
          wire_bytes += cur.bytes.size() + 24 - n;
          gap = wire_bytes / 8;
          wire_bytes -= 8 * gap;
        end
        cur = null;
      end
    end
    if (cur == null && gap > 0) begin
      gap--;
      vif.s_axis_rx_tvalid <= 1'b0;
      return;
    end
    if (cur == null && queue.size() != 0) begin
      cur = queue.pop_front();
      pos = 0;
    end
    if (cur == null) begin
      vif.s_axis_rx_tvalid <= 1'b0;
      vif.s_axis_rx_tdata  <= 64'h0;
      vif.s_axis_rx_tkeep  <= 8'h0;
      vif.s_axis_rx_tlast  <= 1'b0;
      vif.s_axis_rx_tuser  <= 1'b0;
      return;
    end
    n    = cur.bytes.size() - pos;
    data = 0;
    keep = 0;
    for (int i = 0; i < 8 && i < n; i++) begin
      data[8*i+:8] = cur.bytes[pos+i];
      keep[i]      = 1'b1;
    end
    driving = 1;
    vif.s_axis_rx_tvalid <= 1'b1;
    vif.s_axis_rx_tdata  <= data;
    vif.s_axis_rx_tkeep  <= keep;
    vif.s_axis_rx_tlast  <= (n <= 8);
    vif.s_axis_rx_tuser  <= (n <= 8) && cur.bad;
  endfunction
endclass
