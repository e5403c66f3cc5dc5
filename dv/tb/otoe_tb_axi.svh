// Host memory (AXI4 subordinate) and register driver (AXI4-Lite manager)

class otoe_axi_burst;
  bit     [ 3:0] id;
  bit     [63:0] addr;
  int            len;
  int            beat;
  longint        due;
  bit     [ 1:0] resp;
endclass

class otoe_axi_wbeat;
  bit [63:0] data;
  bit [ 7:0] strb;
  bit        last;
endclass

class otoe_axi_mem;
  virtual otoe_tb_if        vif;
  otoe_rng                  rng;
  byte unsigned             mem[longint unsigned];
  int                       ready_pct                                                 = 70;
  int                       lat_min                                                   = 2;
  int                       lat_max                                                   = 20;
  int                       max_outstanding                                           = 8;
  bit                [63:0] err_lo                [$];  // error response on [lo, hi)
  bit                [63:0] err_hi                [$];
  otoe_axi_burst            reads                 [$];
  otoe_axi_burst            writes                [$];  // addresses waiting for data
  otoe_axi_burst            wresp                 [$];
  otoe_axi_wbeat            wdata                 [$];
  otoe_axi_burst            rcur;
  otoe_axi_burst            bcur;
  int                       read_bursts                                               = 0;
  int                       write_bursts                                              = 0;
  int                       error_responses                                           = 0;
  bit                [63:0] watch_lo                                                  = 0;
  bit                [63:0] watch_hi                                                  = 0;
  longint                   watch_b               [$];  // write responses into the watched range

  function new(virtual otoe_tb_if vif, longint unsigned seed);
    this.vif = vif;
    rng      = new(seed);
  endfunction

  function void write8(longint unsigned addr, byte unsigned v);
    mem[addr] = v;
  endfunction

  function byte unsigned read8(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function void write64(longint unsigned addr, bit [63:0] v);
    for (int i = 0; i < 8; i++) mem[addr+i] = v[8*i+:8];
  endfunction

  function bit [63:0] read64(longint unsigned addr);
    bit [63:0] v;
    for (int i = 0; i < 8; i++) v[8*i+:8] = read8(addr + i);
    return v;
  endfunction

  function void add_error(bit [63:0] lo, bit [63:0] hi);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
  endfunction

  function bit [1:0] resp_for(bit [63:0] addr, int len);
    bit [63:0] end_addr = addr + 64'(8 * (len + 1));
    foreach (err_lo[i]) if (addr < err_hi[i] && end_addr > err_lo[i]) return 2'b10;
    return 2'b00;
  endfunction

  function void check_burst(string ch, bit [63:0] addr, bit [7:0] len, bit [2:0] size,
                            bit [1:0] burst);
    if (size != 3) otoe_log::error($sformatf("axi %s: size %0d", ch, size));
    if (burst != 2'b01) otoe_log::error($sformatf("axi %s: burst type %0d", ch, burst));
    if (addr[2:0] != 0) otoe_log::error($sformatf("axi %s: unaligned address %h", ch, addr));
    if ({52'h0, addr[11:0]} + 64'(8 * (int'(len) + 1)) > 64'd4096)
      otoe_log::error($sformatf("axi %s: burst at %h len %0d crosses 4 KiB", ch, addr, len));
  endfunction

  function void reset();
    reads  = {};
    writes = {};
    wresp  = {};
    wdata  = {};
    rcur   = null;
    bcur   = null;
  endfunction

  function void step(longint cycle);
    if (vif.rst) begin
      reset();
      vif.m_axi_arready <= 1'b0;
      vif.m_axi_awready <= 1'b0;
      vif.m_axi_wready  <= 1'b0;
      vif.m_axi_rvalid  <= 1'b0;
      vif.m_axi_bvalid  <= 1'b0;
      return;
    end

    // address channels
    if (vif.m_axi_arvalid && vif.m_axi_arready) begin
      otoe_axi_burst b = new();
      check_burst("ar", vif.m_axi_araddr, vif.m_axi_arlen, vif.m_axi_arsize, vif.m_axi_arburst);
      b.id   = vif.m_axi_arid;
      b.addr = vif.m_axi_araddr;
      b.len  = vif.m_axi_arlen;
      b.due  = cycle + rng.range(lat_min, lat_max);
      b.resp = resp_for(b.addr, b.len);
      reads.push_back(b);
      read_bursts++;
    end
    if (vif.m_axi_awvalid && vif.m_axi_awready) begin
      otoe_axi_burst b = new();
      check_burst("aw", vif.m_axi_awaddr, vif.m_axi_awlen, vif.m_axi_awsize, vif.m_axi_awburst);
      b.id   = vif.m_axi_awid;
      b.addr = vif.m_axi_awaddr;
      b.len  = vif.m_axi_awlen;
      b.resp = resp_for(b.addr, b.len);
      writes.push_back(b);
      write_bursts++;
    end
    if (vif.m_axi_wvalid && vif.m_axi_wready) begin
      otoe_axi_wbeat w = new();
      w.data = vif.m_axi_wdata;
      w.strb = vif.m_axi_wstrb;
      w.last = vif.m_axi_wlast;
      wdata.push_back(w);
    end

    // write data into memory in address order
    while (writes.size() != 0 && wdata.size() != 0) begin
      otoe_axi_burst b = writes[0];
      otoe_axi_wbeat w = wdata.pop_front();
      bit [63:0] a = b.addr + 64'(8 * b.beat);
      if (b.resp == 0) for (int i = 0; i < 8; i++) if (w.strb[i]) mem[a+i] = w.data[8*i+:8];
      if (w.last != (b.beat == b.len))
        otoe_log::error($sformatf("axi w: wlast=%0d on beat %0d of %0d", w.last, b.beat, b.len + 1
                        ));
      if (b.beat == b.len) begin
        b.due = cycle + rng.range(lat_min, lat_max);
        wresp.push_back(writes.pop_front());
      end else b.beat++;
    end
    if (wdata.size() > 0 && writes.size() == 0 && wdata[$].last && wdata.size() > 256)
      otoe_log::error("axi w: data far ahead of addresses");

    // read data
    if (rcur != null && vif.m_axi_rvalid && vif.m_axi_rready) begin
      if (rcur.beat == rcur.len) begin
        void'(reads.pop_front());
        rcur = null;
      end else rcur.beat++;
    end
    if (rcur == null && reads.size() != 0 && reads[0].due <= cycle) rcur = reads[0];
    if (rcur != null && (rng.chance(ready_pct) || vif.m_axi_rvalid)) begin
      vif.m_axi_rvalid <= 1'b1;
      vif.m_axi_rid    <= rcur.id;
      vif.m_axi_rdata  <= read64(rcur.addr + 64'(8 * rcur.beat));
      vif.m_axi_rresp  <= rcur.resp;
      vif.m_axi_rlast  <= (rcur.beat == rcur.len);
      if (rcur.resp != 0 && rcur.beat == 0) error_responses++;
    end else vif.m_axi_rvalid <= 1'b0;

    // write responses
    if (bcur != null && vif.m_axi_bvalid && vif.m_axi_bready) begin
      if (bcur.addr >= watch_lo && bcur.addr < watch_hi) watch_b.push_back(cycle);
      void'(wresp.pop_front());
      bcur = null;
    end
    if (bcur == null && wresp.size() != 0 && wresp[0].due <= cycle) begin
      bcur = wresp[0];
      if (bcur.resp != 0) error_responses++;
    end
    if (bcur != null) begin
      vif.m_axi_bvalid <= 1'b1;
      vif.m_axi_bid    <= bcur.id;
      vif.m_axi_bresp  <= bcur.resp;
    end else vif.m_axi_bvalid <= 1'b0;

    // ready on the inbound channels
    vif.m_axi_arready <= reads.size() < max_outstanding && rng.chance(ready_pct);
    vif.m_axi_awready <= writes.size() + wresp.size() < max_outstanding && rng.chance(ready_pct);
    vif.m_axi_wready  <= rng.chance(ready_pct);
  endfunction
endclass

// One register access
class otoe_reg_op;
  bit            write;
  bit     [15:0] addr;
  bit     [31:0] data;
  bit     [ 1:0] resp;
  bit            done;
  longint        accept_cycle;
endclass

class otoe_axil;
  virtual otoe_tb_if vif;
  otoe_reg_op        wqueue  [$];
  otoe_reg_op        rqueue  [$];
  otoe_reg_op        wcur;
  otoe_reg_op        rcur;
  bit                aw_done;
  bit                w_done;
  bit                a_done;
  bit                in_reset     = 0;

  function new(virtual otoe_tb_if vif);
    this.vif = vif;
  endfunction

  function otoe_reg_op write(bit [15:0] addr, bit [31:0] data);
    otoe_reg_op op = new();
    op.write = 1;
    op.addr  = addr;
    op.data  = data;
    wqueue.push_back(op);
    return op;
  endfunction

  function otoe_reg_op read(bit [15:0] addr);
    otoe_reg_op op = new();
    op.write = 0;
    op.addr  = addr;
    rqueue.push_back(op);
    return op;
  endfunction

  function void reset();
    if (wcur != null) wcur.done = 1;
    if (rcur != null) rcur.done = 1;
    foreach (wqueue[i]) wqueue[i].done = 1;
    foreach (rqueue[i]) rqueue[i].done = 1;
    wqueue = {};
    rqueue = {};
    wcur   = null;
    rcur   = null;
  endfunction

  function void step(longint cycle);
    // Queues are cleared in every reset cycle, not only the first, so that a
    // poll the host model queued during reset cannot overtake a test's access.
    if (vif.rst) begin
      reset();
      in_reset = 1;
      vif.s_axil_awvalid <= 1'b0;
      vif.s_axil_wvalid  <= 1'b0;
      vif.s_axil_arvalid <= 1'b0;
      vif.s_axil_bready  <= 1'b0;
      vif.s_axil_rready  <= 1'b0;
      return;
    end
    in_reset = 0;

    // write channel
    if (wcur != null) begin
      if (vif.s_axil_awvalid && vif.s_axil_awready) begin
        aw_done           = 1;
        wcur.accept_cycle = cycle;
      end
      if (vif.s_axil_wvalid && vif.s_axil_wready) w_done = 1;
      if (vif.s_axil_bvalid && vif.s_axil_bready) begin
        if (!(aw_done && w_done)) otoe_log::error("axil: write response before address and data");
        wcur.resp = vif.s_axil_bresp;
        wcur.done = 1;
        wcur      = null;
      end
    end else if (vif.s_axil_bvalid) otoe_log::error("axil: write response without a request");
    if (wcur == null && wqueue.size() != 0) begin
      wcur    = wqueue.pop_front();
      aw_done = 0;
      w_done  = 0;
    end

    // read channel
    if (rcur != null) begin
      if (vif.s_axil_arvalid && vif.s_axil_arready) begin
        a_done            = 1;
        rcur.accept_cycle = cycle;
      end
      if (vif.s_axil_rvalid && vif.s_axil_rready) begin
        if (!a_done) otoe_log::error("axil: read data before address");
        rcur.data = vif.s_axil_rdata;
        rcur.resp = vif.s_axil_rresp;
        rcur.done = 1;
        rcur      = null;
      end
    end else if (vif.s_axil_rvalid) otoe_log::error("axil: read data without a request");
    if (rcur == null && rqueue.size() != 0) begin
      rcur   = rqueue.pop_front();
      a_done = 0;
    end

    vif.s_axil_awprot  <= 3'b000;
    vif.s_axil_arprot  <= 3'b000;
    vif.s_axil_wstrb   <= 4'hF;
    vif.s_axil_awvalid <= wcur != null && !aw_done;
    vif.s_axil_wvalid  <= wcur != null && !w_done;
    vif.s_axil_arvalid <= rcur != null && !a_done;
    vif.s_axil_bready  <= 1'b1;
    vif.s_axil_rready  <= 1'b1;
    if (wcur != null) begin
      vif.s_axil_awaddr <= wcur.addr;
      vif.s_axil_wdata  <= wcur.data;
    end
    if (rcur != null) vif.s_axil_araddr <= rcur.addr;
  endfunction
endclass
