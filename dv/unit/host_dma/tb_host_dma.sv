// Unit testbench of otoe_host_dma
`timescale 1ns / 1ps

module tb_host_dma;

  localparam SESSIONS = 64;
  localparam SID_W = 6;
  localparam longint unsigned SQ_BASE = 64'h0000_0002_0000_0F00;
  localparam longint unsigned RQ_BASE = 64'h0000_0003_0000_0A08;
  localparam longint unsigned PAY_BASE = 64'h0000_0001_0000_0000;
  int SQ_LOG2 = 4;
  int RQ_LOG2 = 12;
  localparam int MSS_LIMIT = 1460;
  localparam longint WATCHDOG = 400000;

  // Codes, as the interface specification gives them
  localparam int OP_NOP = 0, OP_OPEN = 1, OP_CLOSE = 2, OP_ABORT = 3, OP_SEND = 4, OP_RAW = 5;
  localparam int REC_PAD = 0, REC_MSG = 1, REC_RAW = 2, REC_EVENT = 3, REC_CPL = 4;
  localparam int HEV_EST = 1, HEV_RST = 2, HEV_CPL = 5;

  bit clk = 0;
  always #1 clk = ~clk;
  logic rst;
  logic init_done;
  longint cycle;
  int errors;
  string fail_reason;

  bit finished;

  // The one result line, and a non-zero exit on failure
  task automatic finish_test();
    if (finished) return;
    finished = 1;
    if (errors == 0) begin
      $display("PASS host_dma");
      $finish;
    end else begin
      $display("FAIL host_dma: %s (%0d errors)", fail_reason, errors);
      $fatal(1);
    end
  endtask

  task automatic fail(input string why);
    errors++;
    if (fail_reason == "") fail_reason = why;
    $display("ERROR @%0d: %s", cycle, why);
    if (errors >= 20) begin
      finish_test();
    end
  endtask

  bit verbose;
  always @(posedge clk) begin
    if (verbose && !rst) begin
      if (m_axi_awvalid && m_axi_awready)
        $display("%0d AW %h len %0d", cycle, m_axi_awaddr, m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready)
        $display("%0d W %h last %0d", cycle, m_axi_wdata, m_axi_wlast);
      if (m_axi_bvalid && m_axi_bready) $display("%0d B %0d", cycle, m_axi_bresp);
      if (m_axi_arvalid && m_axi_arready)
        $display("%0d AR %h len %0d id %0d", cycle, m_axi_araddr, m_axi_arlen, m_axi_arid);
      if (hce_valid && hce_ready) $display("%0d HCE s%0d %h", cycle, hce_session, hce_data);
      if (hev_valid) $display("%0d HEV s%0d %h", cycle, hev_session, hev_data);
      if (hr_valid)
        $display(
            "%0d HR s%0d len %0d grant %0d reason %0d",
            cycle,
            hr_session,
            hr_len,
            hr_grant,
            hr_reason
        );
      if (hm_valid && hm_ready)
        $display("%0d HM s%0d len %0d raw %0d", cycle, hm_session, hm_len, hm_raw);
      if (rxr_valid && rxr_ready) $display("%0d RXR %h last %0d", cycle, rxr_data, rxr_last);
      if (dma_rq_pi != pi_prev) $display("%0d RQ_PI %0d", cycle, dma_rq_pi);
      if (m_axi_rvalid && m_axi_rready)
        $display(
            "%0d R id %0d %h resp %0d last %0d",
            cycle,
            m_axi_rid,
            m_axi_rdata,
            m_axi_rresp,
            m_axi_rlast
        );
      if (dut.ap_valid)
        $display(
            "%0d AP op %0d s %0d len %0d tag %0d",
            cycle,
            dut.ap_op,
            dut.ap_session,
            dut.ap_len,
            dut.ap_tag
        );
      if (dut.u_desc.q_valid_reg)
        $display(
            "%0d Q list %0d kind %0d slot %0d",
            cycle,
            dut.u_desc.q_list_reg,
            dut.u_desc.q_kind_reg,
            dut.u_desc.q_slot_reg
        );
    end
  end

  // DUT ports
  logic m_axi_awvalid, m_axi_awready;
  logic [ 3:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic m_axi_wvalid, m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid, m_axi_arready;
  logic [ 3:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic m_axi_rvalid, m_axi_rready;
  logic [            3:0] m_axi_rid;
  logic [           63:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;
  logic [           63:0] cfg_sq_base;
  logic [            3:0] cfg_sq_size_log2;
  logic [           15:0] cfg_sq_pi;
  logic                   sq_doorbell;
  logic [           63:0] cfg_rq_base;
  logic [            4:0] cfg_rq_size_log2;
  logic [           31:0] cfg_rq_ci;
  logic [            1:0] cfg_dma_en;
  logic [           15:0] cfg_irq_mod_count;
  logic [           31:0] cfg_irq_mod_time;
  logic [           15:0] dma_sq_ci;
  logic [           31:0] dma_rq_pi;
  logic [            7:0] dma_status;
  logic [            3:0] irq_event;
  logic [   SESSIONS-1:0] mir_est;
  logic [SESSIONS*16-1:0] mir_mss;
  logic hce_valid, hce_ready;
  logic [SID_W-1:0] hce_session;
  logic [50:0] hce_data;
  logic hev_valid;
  logic [SID_W-1:0] hev_session;
  logic [23:0] hev_data;
  logic hr_valid;
  logic [SID_W-1:0] hr_session;
  logic [15:0] hr_len;
  logic hr_grant;
  logic [3:0] hr_reason;
  logic hrel_valid;
  logic [SID_W-1:0] hrel_session;
  logic [15:0] hrel_len;
  logic hm_valid, hm_ready;
  logic [SID_W-1:0] hm_session;
  logic [15:0] hm_len, hm_sum;
  logic hm_raw;
  logic hd_valid, hd_ready;
  logic [63:0] hd_data;
  logic [7:0] hd_keep;
  logic hd_last;
  logic rxr_valid, rxr_ready;
  logic [63:0] rxr_data;
  logic rxr_last;
  logic [11:0] rxd_entries_in, rxd_entries_done;
  logic [3:0] cnt_dma;
  logic [SESSIONS-1:0] sess_drained = '1;
  logic srel_valid = 1'b0;
  logic [$clog2(SESSIONS)-1:0] srel_session = '0;

  otoe_host_dma #(.SESSIONS(SESSIONS)) dut (.*);

  // Host memory
  byte unsigned mem[longint unsigned];
  bit resp_done[longint unsigned];
  longint unsigned rerr_lo = 0, rerr_hi = 0;
  longint unsigned werr_lo = 0, werr_hi = 0;
  int axi_slow;
  bit fast;
  longint hd_first, hd_last_cycle, hd_beats;
  bit in_order;
  int burst_gap;
  bit ids_in_order[$];

  function automatic byte unsigned rd8(longint unsigned a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  function automatic longint unsigned rd64(longint unsigned a);
    longint unsigned v = 0;
    for (int i = 7; i >= 0; i--) v = (v << 8) | rd8(a + i);
    return v;
  endfunction

  task automatic wr64(longint unsigned a, longint unsigned v);
    for (int i = 0; i < 8; i++) mem[a+i] = 8'(v >> (8 * i));
  endtask

  // Read channel, random latency, data of the two IDs interleaved
  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    longint due;
    bit err;
  } rburst_t;
  rburst_t rq0[$], rq1[$];
  logic [63:0] ar_addr_hold;
  bit ar_pending;
  int ar_bursts, aw_bursts;

  always @(posedge clk) begin
    if (rst) begin
      m_axi_arready <= 0;
      m_axi_rvalid  <= 0;
      rq0.delete();
      rq1.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        rburst_t b;
        if (m_axi_arsize != 3 || m_axi_arburst != 1) fail("read burst is not INCR of size 3");
        if (!init_done) fail("read issued before init");
        b.addr = m_axi_araddr;
        b.len  = m_axi_arlen + 1;
        b.beat = 0;
        b.due  = cycle + 2 + $urandom_range(0, axi_slow);
        b.err  = 0;
        if ((m_axi_araddr & 64'hFFF) + b.len * 8 > 4096) fail("read burst crosses 4 KiB");
        ar_bursts++;
        if (((m_axi_araddr + b.len * 8) & 64'hFFF) == 0) ar_to_page_end++;
        if (m_axi_arid == 0) rq0.push_back(b);
        else if (m_axi_arid == 1) rq1.push_back(b);
        else fail("unexpected read ID");
        if (in_order) ids_in_order.push_back(m_axi_arid == 1);
      end
      m_axi_arready <= fast || ($urandom_range(0, 3) != 0);

      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rid == 0) begin
          rq0[0].beat++;
          if (rq0[0].beat == rq0[0].len) begin
            void'(rq0.pop_front());
            if (in_order) void'(ids_in_order.pop_front());
          end
        end else begin
          rq1[0].beat++;
          if (rq1[0].beat == rq1[0].len) begin
            void'(rq1.pop_front());
            if (in_order) void'(ids_in_order.pop_front());
          end
        end
      end
      if (burst_gap != 0 && m_axi_rvalid && m_axi_rready && m_axi_rlast && ($urandom_range(0, 99) < burst_gap)) begin
        m_axi_rvalid <= 0;
      end else if (!m_axi_rvalid || m_axi_rready) begin
        automatic bit can0 = rq0.size() > 0 && rq0[0].due <= cycle;
        automatic bit can1 = rq1.size() > 0 && rq1[0].due <= cycle;
        bit use1;
        // In order: only the oldest burst of either ID may send
        if (in_order && ids_in_order.size() > 0) begin
          can0 = can0 && !ids_in_order[0];
          can1 = can1 && ids_in_order[0];
        end
        m_axi_rvalid <= 0;
        if ((can0 || can1) && (fast || $urandom_range(0, 4) != 0)) begin
          longint unsigned a;
          use1 = can1 && (!can0 || $urandom_range(0, 1));
          if (use1) begin
            a = rq1[0].addr + rq1[0].beat * 8;
            m_axi_rlast <= rq1[0].beat == rq1[0].len - 1;
          end else begin
            a = rq0[0].addr + rq0[0].beat * 8;
            m_axi_rlast <= rq0[0].beat == rq0[0].len - 1;
          end
          m_axi_rvalid <= 1;
          m_axi_rid <= use1 ? 4'd1 : 4'd0;
          m_axi_rdata <= rd64(a);
          m_axi_rresp <= (a >= rerr_lo && a < rerr_hi) ? 2'b10 : 2'b00;
        end
      end
    end
  end

  // Write channel, beats may come before their address
  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    bit err;
  } wburst_t;
  wburst_t awq[$];
  longint unsigned wq_data[$];
  bit wq_last[$];
  typedef struct {
    longint due;
    longint unsigned addr;
    int len;
    bit err;
  } bresp_t;
  bresp_t bq[$];
  int rq_ring_bytes;
  int rq_ci;

  function automatic bit ring_occupied(longint unsigned a);
    longint unsigned off = a - RQ_BASE;
    int pi_off = int'(dma_rq_pi) & (rq_ring_bytes - 1);
    int ci_off = rq_ci & (rq_ring_bytes - 1);
    int used = int'(dma_rq_pi - 32'(rq_ci));
    if (a < RQ_BASE || off >= rq_ring_bytes) return 0;
    if (used == 0) return 0;
    if (used == rq_ring_bytes) return 1;
    if (ci_off < pi_off) return (off >= ci_off && off < pi_off);
    return (off >= ci_off || off < pi_off);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      m_axi_awready <= 0;
      m_axi_wready  <= 0;
      m_axi_bvalid  <= 0;
      awq.delete();
      wq_data.delete();
      wq_last.delete();
      bq.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        wburst_t w;
        if (m_axi_awsize != 3 || m_axi_awburst != 1) fail("write burst is not INCR of size 3");
        if (!init_done) fail("write issued before init");
        w.addr = m_axi_awaddr;
        w.len  = m_axi_awlen + 1;
        w.beat = 0;
        w.err  = (m_axi_awaddr >= werr_lo && m_axi_awaddr < werr_hi);
        if ((m_axi_awaddr & 64'hFFF) + w.len * 8 > 4096) fail("write burst crosses 4 KiB");
        aw_bursts++;
        if (((m_axi_awaddr + w.len * 8) & 64'hFFF) == 0) aw_to_page_end++;
        awq.push_back(w);
      end
      m_axi_awready <= ($urandom_range(0, 3) != 0);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != 8'hFF) fail("partial write strobe");
        wq_data.push_back(m_axi_wdata);
        wq_last.push_back(m_axi_wlast);
      end
      m_axi_wready <= ($urandom_range(0, 3) != 0);
      while (awq.size() > 0 && wq_data.size() > 0) begin
        automatic longint unsigned a = awq[0].addr + awq[0].beat * 8;
        automatic bit last = wq_last.pop_front();
        automatic longint unsigned d = wq_data.pop_front();
        if (last != (awq[0].beat == awq[0].len - 1)) fail("wlast does not match the burst length");
        if (ring_occupied(a)) fail($sformatf("write to unconsumed ring bytes at %h", a));
        if (!awq[0].err) wr64(a, d);
        awq[0].beat++;
        if (awq[0].beat == awq[0].len) begin
          bresp_t r;
          r.due  = cycle + 1 + $urandom_range(0, axi_slow);
          r.addr = awq[0].addr;
          r.len  = awq[0].len;
          r.err  = awq[0].err;
          bq.push_back(r);
          void'(awq.pop_front());
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (!bq[0].err) for (int i = 0; i < bq[0].len * 8; i++) resp_done[bq[0].addr+i] = 1;
        void'(bq.pop_front());
        m_axi_bvalid <= 0;
      end else if (!m_axi_bvalid && bq.size() > 0 && bq[0].due <= cycle && $urandom_range(
              0, 2
          ) != 0) begin
        m_axi_bvalid <= 1;
        m_axi_bresp  <= bq[0].err ? 2'b10 : 2'b00;
      end
    end
  end
  assign m_axi_bid = 4'd0;

  // Reference model of the submission side
  typedef struct {
    int op;
    int sess;
    int len;
    int tag;
    longint unsigned addr;
    int iss;
    bit doomed;
  } ent_t;
  // Only SEND order and command order within a session are checked
  ent_t sess_q[SESSIONS][$];
  ent_t cmd_q[SESSIONS][$];
  ent_t raw_q[$];
  ent_t send_q[$];
  int cpl_status[int];
  int cpl_sess[int];
  int events[int];
  int next_tag;
  int sq_pi;
  int blocked_sess = -1;
  bit blocked_set[SESSIONS];
  bit grant_all;
  int notest_sess = -1;
  int granted, refused_final, retried;
  int hm_count, rec_count, cpl_count;
  int pad_count, ar_to_page_end, aw_to_page_end, ring_full_cycles, store_peak, shifted_msgs;
  int status_seen[8];
  bit expect_sq_halt;

  // Fast path stand-in, answered in the request's cycle
  logic [7:0] hr_dice;
  always @(posedge clk) hr_dice <= 8'($urandom);
  always_comb begin
    hr_grant  = 0;
    hr_reason = 4'd0;
    if (hr_valid) begin
      if (int'(hr_session) == blocked_sess || blocked_set[hr_session]) hr_reason = 4'd3;
      else if (int'(hr_session) == notest_sess) hr_reason = 4'd2;
      else if (hr_len > MSS_LIMIT) hr_reason = 4'd9;
      else if (grant_all || hr_dice[1:0] != 0) hr_grant = 1;
      else
        hr_reason = (hr_dice[4:2] == 0) ? 4'd6 : (hr_dice[4:2] == 1) ? 4'd5 :
                       (hr_dice[4:2] == 2) ? 4'd8 : (hr_dice[4:2] == 3) ? 4'd4 : 4'd3;
    end
  end

  // Grants of SENDs whose payload read fails, each handed back once on hrel
  typedef struct {
    int session;
    int len;
  } hrel_t;
  hrel_t hrel_q[$];
  int hrel_seen;

  always @(posedge clk) begin
    if (rst) hrel_q.delete();
    else if (hrel_valid) begin
      hrel_seen++;
      if (hrel_q.size() == 0) fail($sformatf("grant of session %0d handed back unexpectedly", hrel_session));
      else begin
        automatic hrel_t h = hrel_q.pop_front();
        if (h.session != int'(hrel_session) || h.len != int'(hrel_len))
          fail($sformatf("grant handed back for session %0d length %0d, expected session %0d length %0d",
                         hrel_session, hrel_len, h.session, h.len));
      end
    end
  end

  function automatic bit in_rerr(longint unsigned a, int len);
    longint unsigned lo = a & ~64'h7;
    longint unsigned hi = a + len;
    return (lo < rerr_hi) && (hi > rerr_lo);
  endfunction

  always @(posedge clk) begin
    if (!rst && hr_valid) begin
      automatic int s = int'(hr_session);
      if (sess_q[s].size() == 0 || sess_q[s][0].op != OP_SEND)
        fail($sformatf("reservation for session %0d whose head is not a SEND", s));
      else if (sess_q[s][0].len != int'(hr_len)) fail("reservation length differs from the entry");
      else if (hr_grant) begin
        automatic ent_t e = sess_q[s].pop_front();
        granted++;
        if (in_rerr(e.addr, e.len)) begin
          cpl_status[e.tag] = 4;
          expect_sq_halt = 1;
          hrel_q.push_back('{s, e.len});
        end else begin
          cpl_status[e.tag] = 0;
          send_q.push_back(e);
        end
      end else if (hr_reason == 9 || hr_reason == 2 || hr_reason == 1) begin
        automatic ent_t e = sess_q[s].pop_front();
        refused_final++;
        cpl_status[e.tag] = (hr_reason == 9) ? 2 : 1;
      end else retried++;
    end
  end

  // SENDs dropped ahead of an ABORT
  int cancelled;
  always @(posedge clk) begin
    if (!rst && dut.u_desc.q_cancel) begin
      automatic int s = int'(dut.u_desc.q_list_reg);
      if (hr_valid) fail("SEND offered to the fast path and cancelled at once");
      if (sess_q[s].size() == 0 || sess_q[s][0].op != OP_SEND || !sess_q[s][0].doomed)
        fail($sformatf("SEND of session %0d cancelled without an ABORT behind it", s));
      else begin
        void'(sess_q[s].pop_front());
        cancelled++;
      end
    end
  end

  // Pipeline stand-in
  typedef struct {
    longint due;
    int sess;
    int data;
  } hev_t;
  hev_t hevq[$];
  always @(posedge clk) begin
    if (rst) begin
      hce_ready <= 0;
      hev_valid <= 0;
      hevq.delete();
    end else begin
      if (hce_valid && hce_ready) begin
        automatic int s = int'(hce_session);
        automatic int op = int'(hce_data[2:0]);
        automatic int tag = int'(hce_data[18:3]);
        if (cmd_q[s].size() == 0) fail("command that was never submitted");
        else begin
          automatic ent_t e = cmd_q[s].pop_front();
          hev_t h;
          if (e.op != op || e.tag != tag) fail("command opcode or tag differs");
          if (op == OP_OPEN && int'(hce_data[50:19]) != e.iss) fail("OPEN carries a wrong ISS");
          h.due = cycle + $urandom_range(1, 30);
          h.sess = s;
          h.data = (tag << 8) | (((op == OP_CLOSE) ? 3 : 0) << 4) | HEV_CPL;
          cpl_status[tag] = (op == OP_CLOSE) ? 3 : 0;
          hevq.push_back(h);
          if (op == OP_OPEN) begin
            h.due += $urandom_range(1, 30);
            h.data = HEV_EST;
            events[s*16+HEV_EST]++;
            hevq.push_back(h);
          end
        end
      end
      hce_ready <= ($urandom_range(0, 2) != 0);
      hev_valid <= 0;
      if (hevq.size() > 0 && hevq[0].due <= cycle) begin
        automatic hev_t h = hevq.pop_front();
        hev_valid <= 1;
        hev_session <= SID_W'(h.sess);
        hev_data <= 24'(h.data);
      end
    end
  end

  // Builder stand-in
  bit in_msg;
  byte unsigned got[$];
  int cur_len, cur_sess;
  logic [15:0] cur_sum;
  bit cur_raw;

  function automatic logic [15:0] ref_sum(ent_t e);
    longint unsigned acc = 0;
    for (int i = 0; i < e.len; i += 2) begin
      int hi = rd8(e.addr + i);
      int lo = (i + 1 < e.len) ? rd8(e.addr + i + 1) : 0;
      acc += (hi << 8) | lo;
    end
    while (acc >> 16) acc = (acc & 16'hFFFF) + (acc >> 16);
    return 16'(acc);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      hm_ready <= 0;
      hd_ready <= 0;
      in_msg = 0;
      got.delete();
    end else begin
      if (in_msg && !hd_valid) fail("payload underrun after the message was taken");
      if (hd_valid && hd_ready) begin
        if (fast) begin
          if (hd_beats == 0) hd_first = cycle;
          hd_last_cycle = cycle;
          hd_beats++;
        end
        for (int i = 0; i < 8; i++) if (hd_keep[i]) got.push_back(hd_data[8*i+:8]);
        if (hd_last) begin
          ent_t e;
          automatic bit found = 1;
          in_msg = 0;
          hm_count++;
          if (cur_raw) begin
            if (raw_q.size() == 0) begin
              fail("raw frame that was never submitted");
              found = 0;
            end else e = raw_q.pop_front();
          end else begin
            if (send_q.size() == 0) begin
              fail("message that was never granted");
              found = 0;
            end else e = send_q.pop_front();
          end
          if (found) begin
            if (got.size() != e.len || cur_len != e.len)
              fail($sformatf("message length %0d/%0d, expected %0d", got.size(), cur_len, e.len));
            else
              for (int i = 0; i < e.len; i++)
              if (got[i] != rd8(e.addr + i)) begin
                fail($sformatf("message byte %0d differs (tag %0d)", i, e.tag));
                break;
              end
            if (cur_sum != ref_sum(e))
              fail($sformatf("message sum %h, expected %h", cur_sum, ref_sum(e)));
            if (cur_sess != (e.sess & (SESSIONS - 1))) fail("message session differs");
          end
          got.delete();
        end
      end
      if (hm_valid && hm_ready) begin
        in_msg   = 1;
        cur_len  = hm_len;
        cur_sum  = hm_sum;
        cur_raw  = hm_raw;
        cur_sess = hm_session;
      end
      // Line stand-in: a message is taken when the frame before it leaves the wire
      if (line_builder) begin
        if (wire_hold > 0) wire_hold--;
        else if (wire_left > 0) wire_busy++;
        if (hm_valid && hm_ready) begin
          wire_left = (int'(hm_len) + FRAME_OVERHEAD + 7) / 8;
          if (int'(hm_session) == wire_session) wire_hold = line_gap;
          wire_session = int'(hm_session);
          wire_takes++;
          if (wire_takes == line_from) begin
            line_lo   = cycle;
            busy_lo   = wire_busy;
          end
          if (wire_takes == line_to) begin
            line_hi   = cycle;
            busy_hi   = wire_busy;
          end
        end else if (wire_hold == 0 && wire_left > 0) wire_left--;
      end
      hm_ready <= line_builder ? (wire_hold == 0 && wire_left <= 1) : (fast || ($urandom_range(0, 3) == 0));
      hd_ready <= fast || ($urandom_range(0, 2) != 0);
    end
  end

  // Line stand-in, with the Ethernet, IPv4 and TCP headers ahead of each message. With
  // line_gap set, a frame of the same session as the frame before it starts that many
  // cycles late, as back-to-back frames of one session do at the top level.
  localparam int FRAME_OVERHEAD = 54;
  bit line_builder;
  int line_gap;
  int wire_left, wire_hold, wire_session, wire_takes, line_from, line_to;
  longint wire_busy, line_lo, line_hi, busy_lo, busy_hi;

  // rx deliver stand-in
  longint unsigned rx_words[$];
  longint unsigned exp_rx[$];
  int exp_rx_len[$];
  int rx_budget;
  int rx_max_len = 1514;
  int rx_oversize, rx_oversize_cut, cnt_drops;
  bit rx_lenient;
  bit rx_big[$];
  bit rx_end[$];
  int rx_queued, stream_seen;
  bit rx_pile;
  bit rx_eager;
  always @(posedge clk) begin
    if (rst) begin
      rxd_entries_in <= '0;
      rxd_entries_done <= '0;
      rx_end.delete();
      // A reset drops the queued records. An oversize record not yet offered is never
      // counted, and one at the head may have been counted already.
      foreach (rx_big[i]) begin
        if (rx_big[i] && i == 0) rx_oversize_cut++;
        else if (rx_big[i]) rx_oversize--;
      end
      rxr_valid <= 0;
      rx_words.delete();
      rx_big.delete();
    end else begin
      if (rxr_valid && rxr_ready) begin
        void'(rx_words.pop_front());
        void'(rx_big.pop_front());
        if (rx_end.pop_front()) rxd_entries_done <= rxd_entries_done + 1'b1;
      end
      if ((rx_words.size() == 0 || rx_pile) && rx_budget > 0 && $urandom_range(0, 15) == 0) begin
        automatic int len;
        automatic bit raw;
        automatic longint unsigned h;
        automatic int n;
        len = ($urandom_range(0, 3) == 0) ? $urandom_range((rx_max_len < 60) ? 1 : 60, rx_max_len)
            : $urandom_range(1, (rx_max_len < 120) ? rx_max_len : 120);
        // A small ring also gets records that can never fit, which are dropped
        if (RQ_LOG2 <= 10 && $urandom_range(0, 7) == 0) len = rq_ring_bytes;
        raw = $urandom_range(0, 3) == 0;
        h = {16'd0, 16'(len), 8'd0, raw ? 8'hFF : 8'($urandom_range(0, 63)), 8'h03,
             raw ? 8'(REC_RAW) : 8'(REC_MSG)};
        n = 1 + (len + 7) / 8;
        rx_budget--;
        rx_words.push_back(h);
        rx_big.push_back(len >= rq_ring_bytes);
        rx_end.push_back(n == 1);
        rxd_entries_in <= rxd_entries_in + 1'b1;
        if (len < rq_ring_bytes) begin
          exp_rx.push_back(h);
          rx_queued++;
        end else rx_oversize++;
        for (int i = 1; i < n; i++) begin
          automatic longint unsigned d = {$urandom, $urandom};
          if (i == n - 1 && (len % 8) != 0) d &= (64'h1 << (8 * (len % 8))) - 1;
          rx_words.push_back(d);
          rx_big.push_back(1'b0);
          rx_end.push_back(i == n - 1);
          if (len < rq_ring_bytes) exp_rx.push_back(d);
        end
        if (len < rq_ring_bytes) exp_rx_len.push_back(n);
      end
      if (!(rxr_valid && !rxr_ready))
        rxr_valid <= (rx_words.size() > 0) && (rx_eager || ($urandom_range(0, 3) != 0));
    end

    // The head word leaves through non-blocking assignments, so that the design never
    // samples a queue already popped at the same edge
    rxr_data <= rx_words.size() > 0 ? rx_words[0] : 64'd0;
    rxr_last <= rx_end.size() > 0 && rx_end[0];
  end

  // Host consumer of the receive ring, with the interrupt moderation model
  int order_sess = -1, order_mark, order_written;
  bit order_exact;
  int irq_rq_seen, irq_rq_expected, mod_pending;
  longint mod_first;
  int consume_slow;
  logic [31:0] pi_prev;
  bit irq_rq_prev;

  task automatic consume_record();
    longint unsigned off = rq_ci & (rq_ring_bytes - 1);
    longint unsigned a = RQ_BASE + off;
    longint unsigned h = rd64(a);
    int typ = h[7:0];
    int len = h[47:32];
    int size = 8 + ((len + 7) / 8) * 8;
    for (int i = 0; i < 8; i++)
      if (!resp_done.exists(a + i)) fail("record header below RQ_PI without a write response");
    if (typ == REC_PAD) begin
      pad_count++;
      if (off + size != rq_ring_bytes)
        fail($sformatf("PAD record does not end at the ring's end (off %0d len %0d)", off, len));
      size = rq_ring_bytes - off;
    end else begin
      if (off + size > rq_ring_bytes) fail("record wraps around the ring's end");
      for (int i = 8; i < size; i++)
      if (!resp_done.exists(a + i)) begin
        fail("record data below RQ_PI without a write response");
        break;
      end
      rec_count++;
      if (typ == REC_MSG || typ == REC_RAW) stream_seen++;
      if (typ == REC_EVENT && order_sess >= 0 && int'(h[23:16]) == order_sess) begin
        order_written++;
        if (stream_seen < order_mark)
          fail($sformatf("event %0d of session %0d written after %0d of the %0d records queued before it",
                         h[31:24], order_sess, stream_seen, order_mark));
        else if (order_exact && stream_seen > order_mark)
          fail($sformatf("event %0d of session %0d written after %0d records, %0d of them queued after it",
                         h[31:24], order_sess, stream_seen, stream_seen - order_mark));
      end
      if (typ == REC_MSG || typ == REC_RAW) begin
        bit ok = 0;
        while (exp_rx_len.size() > 0) begin
          int n = exp_rx_len[0];
          bit same = (exp_rx[0] == h);
          for (int i = 1; i < n && same; i++) if (exp_rx[i] != rd64(a + 8 * i)) same = 0;
          for (int i = 0; i < n; i++) void'(exp_rx.pop_front());
          void'(exp_rx_len.pop_front());
          if (same) begin
            ok = 1;
            break;
          end
          if (!rx_lenient) break;
        end
        if (!ok) fail($sformatf("receive record differs from rx deliver's (header %h)", h));
      end else if (typ == REC_CPL) begin
        int tag = h[63:48];
        cpl_count++;
        if (h[31:24] < 8) status_seen[h[31:24]]++;
        if (!cpl_status.exists(tag))
          fail($sformatf("completion for unknown or repeated tag %0d", tag));
        else begin
          if (cpl_status[tag] != int'(h[31:24]))
            fail($sformatf(
                 "tag %0d completed with %0d, expected %0d", tag, h[31:24], cpl_status[tag]));
          if (cpl_sess[tag] != int'(h[23:16]))
            fail($sformatf("tag %0d completion names session %0d", tag, h[23:16]));
          cpl_status.delete(tag);
          cpl_sess.delete(tag);
        end
      end else if (typ == REC_EVENT) begin
        int key = int'(h[23:16]) * 16 + int'(h[31:24]);
        if (!events.exists(key) || events[key] == 0) fail("unexpected session event");
        else events[key]--;
      end else fail($sformatf("record of unknown type %0d", typ));
    end
    for (int i = 0; i < size; i++) begin
      resp_done.delete(a + i);
      mem[a+i] = 8'hA5;
    end
    rq_ci += size;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      pi_prev <= 0;
      irq_rq_prev <= 0;
    end else begin
      // A record is published in the cycle after its interrupt decision
      begin
        automatic bit published = 0;
        automatic bit timer_expired = 0;
        automatic bit want_irq = 0;
        automatic int threshold = (cfg_irq_mod_count == 0) ? 1 : int'(cfg_irq_mod_count);
        if (dma_rq_pi != pi_prev) begin
          automatic longint unsigned a = RQ_BASE + (pi_prev & (rq_ring_bytes - 1));
          published = rd8(a) != REC_PAD;
        end
        timer_expired = mod_pending > 0 && cfg_irq_mod_time != 0
            && (cycle - 1 - mod_first) == longint'(cfg_irq_mod_time);
        if (published) begin
          if (mod_pending == 0) mod_first = cycle - 1;
          mod_pending++;
        end
        want_irq = (published && mod_pending >= threshold) || timer_expired;
        if (want_irq) begin
          mod_pending = 0;
          irq_rq_expected++;
        end
        if (want_irq != irq_rq_prev)
          fail($sformatf("RQ interrupt %0d, model says %0d", irq_rq_prev, want_irq));
      end
      if (irq_event[0]) irq_rq_seen++;
      irq_rq_prev <= irq_event[0];
      pi_prev <= dma_rq_pi;
      // The host stops reading now and then, so the ring fills
      if (32'(rq_ci) != dma_rq_pi && $urandom_range(0, consume_slow) == 0 && ((cycle / 1500) % 4) != 1)
        consume_record();
      cfg_rq_ci <= 32'(rq_ci);
    end
  end

  // Submission producer
  int to_submit;
  int weight_send = 50;
  longint unsigned pay_next;

  task automatic submit(input int op, input int sess, input int len, input longint unsigned addr);
    ent_t e;
    int slot = sq_pi & ((1 << SQ_LOG2) - 1);
    longint unsigned a = SQ_BASE + slot * 32;
    if (sq_pi - int'(dma_sq_ci) >= (1 << SQ_LOG2)) fail("testbench overran the submission ring");
    e.op = op;
    e.sess = sess;
    e.len = len;
    e.tag = next_tag;
    e.addr = addr;
    e.iss = $urandom;
    next_tag = (next_tag + 1) & 16'hFFFF;
    wr64(a, {16'(e.tag), 16'(len), 8'd0, 8'(sess), 8'd0, 8'(op)});
    wr64(a + 8, addr);
    wr64(a + 16, {32'd0, 32'(e.iss)});
    wr64(a + 24, 0);
    cpl_sess[e.tag] = sess;
    e.doomed = 0;
    // A SEND still queued ahead of an ABORT completes with status 1 unless it is taken first
    if (op == OP_ABORT && sess >= 0 && sess < SESSIONS)
      foreach (sess_q[sess][i]) begin
        sess_q[sess][i].doomed = 1;
        cpl_status[sess_q[sess][i].tag] = 1;
      end
    case (op)
      OP_SEND: sess_q[sess].push_back(e);
      OP_OPEN, OP_CLOSE, OP_ABORT: cmd_q[sess].push_back(e);
      OP_RAW: begin
        raw_q.push_back(e);
        cpl_status[e.tag] = in_rerr(addr, len) ? 4 : 0;
        if (in_rerr(addr, len)) void'(raw_q.pop_back());
      end
      OP_NOP: cpl_status[e.tag] = 0;
      default: cpl_status[e.tag] = 5;
    endcase
    for (int i = 0; i < len && (op == OP_SEND || op == OP_RAW); i++) mem[addr+i] = 8'($urandom);
    sq_pi++;
  endtask

  function automatic longint unsigned new_payload(int len);
    longint unsigned a;
    if ($urandom_range(0, 3) == 0) a = ((pay_next + 4095) & ~64'hFFF) - $urandom_range(1, 40);
    else a = pay_next + $urandom_range(0, 7);
    pay_next = a + len + 64;
    if (pay_next > PAY_BASE + 64'h100_0000) pay_next = PAY_BASE;
    return a;
  endfunction

  task automatic submit_random(input int sess_lo, input int sess_hi);
    int r = $urandom_range(0, 99);
    int s = $urandom_range(sess_lo, sess_hi);
    if (r < weight_send) begin
      int len = ($urandom_range(0, 9) == 0) ? $urandom_range(1461, 3000) : $urandom_range(1, 1460);
      submit(OP_SEND, s, len, new_payload(len));
    end else if (r < weight_send + 10) begin
      int len = $urandom_range(14, 1514);
      submit(OP_RAW, $urandom_range(0, 255), len, new_payload(len));
    end else if (r < weight_send + 25) begin
      submit($urandom_range(OP_OPEN, OP_ABORT), s, 0, 0);
    end else if (r < weight_send + 35) begin
      submit(OP_NOP, $urandom_range(0, 255), 0, 0);
    end else begin
      submit($urandom_range(6, 255), s, 0, 0);
    end
  endtask

  always @(posedge clk) begin
    if (rst) cfg_sq_pi <= 0;
    else cfg_sq_pi <= 16'(sq_pi);
  end
  assign sq_doorbell = 1'b0;

  // Interrupt and error observation
  int irq_sq_err, irq_rq_err;
  int cnt_entries, cnt_records, cnt_axi_errors;
  always @(posedge clk) begin
    if (!rst) begin
      if (irq_event[1]) irq_sq_err++;
      if (irq_event[2]) irq_rq_err++;
      if (irq_event[3]) fail("configuration error raised by the DMA");
      if (cnt_dma[0]) cnt_entries++;
      if (cnt_dma[1]) cnt_records++;
      if (cnt_dma[2]) cnt_axi_errors++;
      if (cnt_dma[3]) cnt_drops++;
    end
  end

  always @(posedge clk) begin
    if (rst) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      fail($sformatf("watchdog at cycle %0d", cycle));
      finish_test();
    end
  end

  // Sequencing helpers
  task automatic wait_room();
    while (sq_pi - int'(dma_sq_ci) >= (1 << SQ_LOG2)) @(posedge clk);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int queued(input int first);
    int n = 0;
    for (int i = first; i < SESSIONS; i++) n += sess_q[i].size() + cmd_q[i].size();
    return n;
  endfunction

  task automatic feed(input int n, input int sess_lo, input int sess_hi);
    while (n > 0) begin
      @(posedge clk);
      if (sq_pi - int'(dma_sq_ci) < (1 << SQ_LOG2) && $urandom_range(
              0, 3
          ) == 0 && !dma_status[0]) begin
        submit_random(sess_lo, sess_hi);
        n--;
      end
    end
  endtask

  task automatic drain(input int limit, input string what);
    int t = 0;
    while ((cpl_status.size() > 0 || queued(
        0
    ) > 0 || exp_rx_len.size() > 0 || rx_budget > 0 || 32'(rq_ci) != dma_rq_pi ||
        send_q.size() > 0 || raw_q.size() > 0) && t < limit) begin
      @(posedge clk);
      t++;
    end
    if (t >= limit)
      fail($sformatf(
           "%s: %0d completions, %0d entries, %0d records still pending",
           what,
           cpl_status.size(),
           queued(
               0
           ),
           exp_rx_len.size()
           ));
  endtask

  task automatic do_reset(input int init_cycles);
    rst <= 1;
    init_done <= 0;
    wait_cycles(5);
    rst <= 0;
    sq_pi = 0;
    rq_ci = 0;
    pay_next = PAY_BASE;
    for (int s = 0; s < SESSIONS; s++) begin
      sess_q[s].delete();
      cmd_q[s].delete();
    end
    raw_q.delete();
    send_q.delete();
    cpl_status.delete();
    cpl_sess.delete();
    events.delete();
    exp_rx.delete();
    exp_rx_len.delete();
    mod_pending = 0;
    irq_rq_seen = 0;
    irq_rq_expected = 0;
    cnt_entries = 0;
    cnt_records = 0;
    rec_count = 0;
    expect_sq_halt = 0;
    rx_budget = 0;
    resp_done.delete();
    wait_cycles(init_cycles);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    errors = 0;
    fail_reason = "";
    axi_slow = 12;
    consume_slow = 3;
    void'($value$plusargs("sq_log2=%d", SQ_LOG2));
    void'($value$plusargs("rq_log2=%d", RQ_LOG2));
    rq_ring_bytes = 1 << RQ_LOG2;
    rx_max_len = (rq_ring_bytes / 2 < 1514) ? rq_ring_bytes / 2 : 1514;
    cfg_sq_base = SQ_BASE;
    cfg_sq_size_log2 = SQ_LOG2;
    cfg_rq_base = RQ_BASE;
    cfg_rq_size_log2 = RQ_LOG2;
    cfg_dma_en = 2'b00;
    cfg_irq_mod_count = 4;
    cfg_irq_mod_time = 300;
    mir_est = '0;
    mir_mss = '0;
    next_tag = 1;

    // Doorbell and enable in the first cycle after init
    do_reset(70);
    submit(OP_NOP, 3, 0, 0);
    if (SQ_LOG2 > 0) submit(OP_OPEN, 5, 0, 0);
    init_done  <= 1;
    cfg_dma_en <= 2'b11;
    drain(3000, "first doorbell");

    // Payloads whose sum needs the second end-around carry
    begin
      automatic longint unsigned a = new_payload(8);
      wait_room();
      submit(OP_SEND, 9, 6, a);
      wr64(a, 64'h0000_FFFF_0080_0080);
      a = new_payload(8);
      wait_room();
      submit(OP_SEND, 9, 7, a);
      wr64(a, 64'h0001_FFFF_0080_0080);
    end

    // Mixed traffic with one blocked and one closed session
    blocked_sess = 0;
    notest_sess = 1;
    rx_budget = 150;
    for (int i = 0; i < 30; i++) begin
      wait_room();
      submit(OP_SEND, 0, $urandom_range(1, 1460), new_payload(1460));
    end
    wait_room();
    submit(OP_SEND, notest_sess, 100, new_payload(100));
    wait_room();
    submit(OP_SEND, notest_sess, 2000, new_payload(2000));
    feed(400, 1, SESSIONS - 1);
    begin
      automatic int t = 0;
      while ((cpl_status.size() > 0 || queued(
          1
      ) > 0 || send_q.size() > 0 || raw_q.size() > 0) && t < 100000) begin
        @(posedge clk);
        t++;
      end
      if (cpl_status.size() != 0 || queued(1) != 0 || sess_q[0].size() != 30)
        fail($sformatf(
             "blocked session held back others (%0d completions pending)", cpl_status.size()));
    end
    blocked_sess = -1;
    drain(100000, "mixed traffic");
    if (irq_rq_seen != irq_rq_expected) fail("RQ interrupt count differs from the model");
    if (cnt_entries != sq_pi) fail($sformatf("SQ_ENTRIES counted %0d of %0d", cnt_entries, sq_pi));
    if (cnt_records != rec_count) fail($sformatf("RQ_RECORDS counted %0d of %0d", cnt_records, rec_count));
    $display("mixed: granted %0d, final refusals %0d, retries %0d, messages %0d, records %0d",
             granted, refused_final, retried, hm_count, rec_count);

    // Submission ring read error
    begin
      int halt_at;
      automatic int irq_before = irq_sq_err;
      automatic int burst = ((1 << SQ_LOG2) < 6) ? (1 << SQ_LOG2) : 6;
      automatic int bad = burst / 2;
      automatic int expect_ci = sq_pi + bad;
      rerr_lo = SQ_BASE + ((sq_pi + bad) & ((1 << SQ_LOG2) - 1)) * 32;
      rerr_hi = rerr_lo + 32;
      for (int i = 0; i < burst; i++) submit_random(2, 9);
      wait_cycles(400);
      if (!dma_status[0] || !dma_status[2]) fail("SQ error did not halt the ring");
      if (irq_sq_err != irq_before + 1) fail("SQ error interrupt missing");
      halt_at = dma_sq_ci;
      if (halt_at != expect_ci)
        fail($sformatf("SQ halted at %0d, expected %0d", halt_at, expect_ci));
      rerr_lo = 0;
      rerr_hi = 0;
      cfg_dma_en <= 2'b10;
      wait_cycles(3);
      if (dma_status[0]) fail("SQ_HALTED not cleared with the enable");
      cfg_dma_en <= 2'b11;
      drain(50000, "SQ restart");
      if (dma_status[2]) fail("SQ_ERROR not cleared at restart");
    end

    // Payload read errors of a SEND and of a RAW entry
    for (int raw = 0; raw < 2; raw++) begin
      automatic int irq_before = irq_sq_err;
      automatic longint unsigned a = new_payload(200);
      rerr_lo = a + 64;
      rerr_hi = a + 72;
      wait_room();
      submit(raw ? OP_RAW : OP_SEND, 7, 200, a);
      wait_cycles(600);
      if (!dma_status[0] || !dma_status[2]) fail("payload error did not halt the ring");
      if (irq_sq_err != irq_before + 1) fail("payload error interrupt missing");
      rerr_lo = 0;
      rerr_hi = 0;
      drain(5000, "payload error completion");
      cfg_dma_en <= 2'b10;
      wait_cycles(3);
      cfg_dma_en <= 2'b11;
      feed(10, 2, 9);
      drain(50000, "after payload error");
    end

    // Receive ring write error
    begin
      automatic int irq_before = irq_rq_err;
      rx_lenient = 1;
      werr_lo = RQ_BASE;
      werr_hi = RQ_BASE + rq_ring_bytes;
      rx_budget = 3;
      wait_cycles(800);
      if (!dma_status[1] || !dma_status[3]) fail("RQ error did not halt the ring");
      if (irq_rq_err != irq_before + 1) fail("RQ error interrupt missing");
      werr_lo = 0;
      werr_hi = 0;
      cfg_dma_en <= 2'b01;
      wait_cycles(20);
      cfg_dma_en <= 2'b11;
      rx_budget = 20;
      wait_cycles(3000);
      drain(30000, "RQ restart");
      rx_lenient = 0;
    end

    // Payload rate with a fast host and an always-ready builder
    begin
      automatic real rate;
      fast = 1;
      axi_slow = 4;
      hd_beats = 0;
      for (int i = 0; i < 48; i++) begin
        wait_room();
        submit(OP_SEND, 2 + (i % 8), 1460, new_payload(1460));
      end
      drain(50000, "payload rate");
      rate = real'(hd_beats) / real'(hd_last_cycle - hd_first + 1);
      $display("payload rate %0.3f beats a cycle over %0d beats", rate, hd_beats);
      if (rate < 0.90) fail($sformatf("payload rate %0.3f beats a cycle", rate));
      fast = 0;
      axi_slow = 12;
    end

    // Message supply while the store absorbs a backlog. Host memory answers reads in order
    // at one beat a cycle, every SEND is granted, and a line stand-in takes each message as
    // the frame ahead of it leaves the wire. Once every session has had a message taken, the
    // wire must be busy for 98% of the cycles up to the last message but one, which is the
    // fill that use case 3 of the requirements asks for. A receive ring under 256 bytes is
    // left out, because there the host's reading of the completions sets the pace.
    if (RQ_LOG2 >= 8) begin
      automatic int sessions = 8;
      automatic int count = 320;
      automatic real fill;
      fast = 1;
      axi_slow = 6;
      ids_in_order.delete();
      in_order = 1;
      grant_all = 1;
      line_builder = 1;
      wire_left = 0;
      wire_takes = 0;
      wire_busy = 0;
      line_from = sessions;
      line_to = count - 1;
      line_lo = -1;
      line_hi = -1;
      for (int i = 0; i < count; i++) begin
        wait_room();
        submit(OP_SEND, 2 + (i % sessions), 64, new_payload(64));
      end
      drain(50000, "message supply");
      fill = (line_hi <= line_lo) ? 0.0
          : 100.0 * real'(busy_hi - busy_lo) / real'(line_hi - line_lo);
      $display("message supply: wire busy %0d of %0d cycles (%0.2f %%), messages %0d to %0d",
               busy_hi - busy_lo, line_hi - line_lo, fill, line_from, line_to);
      if (line_lo < 0 || line_hi < 0) fail("message supply window never closed");
      else if (fill < 98.0)
        fail($sformatf("message supply filled %0.2f %% of the wire while the store absorbed a backlog", fill));
      line_builder = 0;
      grant_all = 0;
      in_order = 0;
      fast = 0;
      axi_slow = 12;
    end

    // Full-size messages posted in runs of twelve SENDs of one session. The store must take
    // in entries of enough sessions for the dispatch to interleave them, because two frames
    // of one session in a row leave the wire idle in between. Host memory is barely faster
    // than the wire, so payload is read all the time, and the first SEND's payload read is
    // under way before the others are posted. A ring of one or two entries is left out,
    // because there every entry read waits behind the payload bursts ahead of it and the
    // store gains about one entry a frame.
    if (RQ_LOG2 >= 8 && SQ_LOG2 >= 2) begin
      automatic int sessions = 16;
      automatic int run = 12;
      automatic int count = 384;
      automatic real fill;
      fast = 1;
      axi_slow = 6;
      ids_in_order.delete();
      in_order = 1;
      burst_gap = 30;
      grant_all = 1;
      line_builder = 1;
      line_gap = 7;
      wire_left = 0;
      wire_hold = 0;
      wire_session = -1;
      wire_takes = 0;
      wire_busy = 0;
      line_from = 2 * run;
      line_to = count / 2 + 2 * run;
      line_lo = -1;
      line_hi = -1;
      for (int i = 0; i < count; i++) begin
        wait_room();
        submit(OP_SEND, 2 + (i / run) % sessions, 1460, new_payload(1460));
        if (i == 0) while (!dut.pl_ar_busy) @(posedge clk);
      end
      drain(150000, "full-size supply");
      fill = (line_hi <= line_lo) ? 0.0
          : 100.0 * real'(busy_hi - busy_lo) / real'(line_hi - line_lo);
      $display("full-size supply: wire busy %0d of %0d cycles (%0.2f %%), messages %0d to %0d",
               busy_hi - busy_lo, line_hi - line_lo, fill, line_from, line_to);
      if (line_lo < 0 || line_hi < 0) fail("full-size supply window never closed");
      else if (fill < 98.0)
        fail($sformatf("full-size supply filled %0.2f %% of the wire with SENDs queued in runs", fill));
      line_gap = 0;
      burst_gap = 0;
      line_builder = 0;
      grant_all = 0;
      in_order = 0;
      fast = 0;
      axi_slow = 12;
    end

    // A long RAW frame does not hold back the entries behind it while the store already
    // holds SENDs of eight sessions, which wait for credit. The NOPs posted once its payload
    // read is under way must be taken in before that read ends.
    begin
      automatic int raw_tag;
      automatic int ci_before;
      automatic int nops = 8;
      automatic int absorbed;
      fast = 1;
      axi_slow = 6;
      for (int s = 20; s < 28; s++) begin
        blocked_set[s] = 1;
        wait_room();
        submit(OP_SEND, s, 100, new_payload(100));
      end
      wait_cycles(300);
      if (256 - int'(dut.u_sq.credit_reg) < 8) fail("store does not hold the eight waiting SENDs");
      raw_tag = next_tag;
      wait_room();
      submit(OP_RAW, 0, 16384, new_payload(16384));
      while (!dut.pl_ar_busy) @(posedge clk);
      ci_before = dma_sq_ci;
      for (int i = 0; i < nops; i++) begin
        wait_room();
        submit(OP_NOP, 3, 0, 0);
      end
      while (dut.pl_ar_busy) @(posedge clk);
      absorbed = 16'(dma_sq_ci - ci_before);
      $display("long RAW: %0d of %0d entries behind it taken in during its payload read", absorbed, nops);
      if (absorbed < nops)
        fail($sformatf("long RAW held back the entries behind it (%0d of %0d taken in)", absorbed, nops));
      for (int s = 20; s < 28; s++) blocked_set[s] = 0;
      drain(50000, "long RAW");
      fast = 0;
      axi_slow = 12;
    end

    // An ABORT behind a SEND that waits for credit is not held back by it. The SEND
    // completes with status 1 and the ABORT reaches the pipeline and completes with 0.
    begin
      automatic int abort_tag;
      automatic int send_tag = next_tag;
      automatic int t = 0;
      automatic int cancelled_before = cancelled;
      blocked_sess = 12;
      wait_room();
      submit(OP_SEND, 12, 100, new_payload(100));
      wait_cycles(300);
      if (sess_q[12].size() != 1) fail("blocked SEND left the store");
      abort_tag = next_tag;
      wait_room();
      submit(OP_ABORT, 12, 0, 0);
      while ((cmd_q[12].size() != 0 || cpl_status.exists(send_tag) || cpl_status.exists(abort_tag))
             && t < 3000) begin
        @(posedge clk);
        t++;
      end
      if (cmd_q[12].size() != 0 || cpl_status.exists(abort_tag))
        fail("ABORT held behind a SEND that waits for credit");
      if (cpl_status.exists(send_tag)) fail("SEND ahead of an ABORT never completed");
      if (cancelled != cancelled_before + 1) fail("SEND ahead of an ABORT not dropped by the store");
      blocked_sess = -1;
      drain(30000, "ABORT behind a waiting SEND");
    end

    // A session event waits behind the received data queued before it. The receive ring is
    // off while records and then the event of a connection's end arrive.
    begin
      stream_seen = 0;
      rx_queued = 0;
      cfg_dma_en <= 2'b01;
      rx_pile = 1;
      rx_budget = 6;
      while (rx_budget > 0) @(posedge clk);
      rx_pile = 0;
      wait_cycles(2);
      order_sess = 11;
      order_mark = rx_queued;
      order_written = 0;
      hevq.push_back('{cycle, 11, 3});
      events[11*16+3]++;
      wait_cycles(200);
      cfg_dma_en <= 2'b11;
      drain(30000, "event behind received data");
      for (int t = 0; t < 5000 && order_written == 0; t++) @(posedge clk);
      if (order_written != 1) fail("event behind received data never written");
      order_sess = -1;
    end

    // A session event also goes ahead of the received data queued after it. Records queue
    // with the ring off, the event is posted and more records queue behind it. rx deliver
    // offers each record in the cycle after the one before it is taken, as it does for a
    // peer-closed record.
    begin
      stream_seen = 0;
      rx_queued = 0;
      cfg_dma_en <= 2'b01;
      rx_eager = 1;
      rx_pile = 1;
      rx_budget = 6;
      while (rx_budget > 0) @(posedge clk);
      wait_cycles(2);
      order_sess = 11;
      order_mark = rx_queued;
      order_exact = 1;
      order_written = 0;
      hevq.push_back('{cycle, 11, 3});
      events[11*16+3]++;
      wait_cycles(20);
      rx_budget = 6;
      while (rx_budget > 0) @(posedge clk);
      rx_pile = 0;
      wait_cycles(200);
      cfg_dma_en <= 2'b11;
      drain(30000, "event ahead of received data");
      for (int t = 0; t < 5000 && order_written == 0; t++) @(posedge clk);
      if (order_written != 1) fail("event ahead of received data never written");
      order_sess = -1;
      order_exact = 0;
      rx_eager = 0;
    end

    // Reset in the middle of transfers
    feed(8, 2, 20);
    rx_budget = 5;
    wait_cycles(40);
    do_reset(70);
    if (dma_sq_ci != 0 || dma_rq_pi != 0 || dma_status != 0)
      fail("indices or status not cleared by reset");
    init_done <= 1;
    cfg_dma_en <= 2'b11;
    cfg_irq_mod_count <= 1;
    cfg_irq_mod_time <= 0;
    rx_budget = 20;
    feed(60, 2, SESSIONS - 1);
    drain(50000, "after reset");
    if (irq_rq_seen != irq_rq_expected)
      fail("RQ interrupt count differs from the model after reset");
    foreach (events[k]) if (events[k] != 0) fail("session event never written");
    if (cnt_entries != sq_pi) fail($sformatf("SQ_ENTRIES counted %0d of %0d after reset", cnt_entries, sq_pi));
    if (cnt_records != rec_count) fail($sformatf("RQ_RECORDS counted %0d of %0d after reset", cnt_records, rec_count));
    if (cnt_axi_errors == 0) fail("no AXI error counted");
    if (cnt_drops > rx_oversize || cnt_drops < rx_oversize - rx_oversize_cut)
      fail($sformatf("%0d drops counted for %0d oversize records (%0d cut by a reset)", cnt_drops,
                     rx_oversize, rx_oversize_cut));

    if (hrel_q.size() != 0) fail($sformatf("%0d failed SENDs never handed their grant back", hrel_q.size()));
    if (hrel_seen == 0) fail("no failed SEND handed its grant back");

    // Every scenario must have been reached
    $display("pads %0d, bursts to a page end %0d/%0d, ring full %0d cycles, store peak %0d, shifted %0d",
             pad_count, ar_to_page_end, aw_to_page_end, ring_full_cycles, store_peak, shifted_msgs);
    for (int i = 0; i < 6; i++) if (status_seen[i] == 0) fail($sformatf("no completion with status %0d", i));
    if (pad_count == 0 && RQ_LOG2 <= 13) fail("no PAD record");
    if (ar_to_page_end == 0) fail("no read burst split at a 4 KiB boundary");
    if (aw_to_page_end == 0 && ((RQ_BASE & 64'hFFF) + rq_ring_bytes > 4096))
      fail("no write burst split at a 4 KiB boundary");
    if (ring_full_cycles == 0 && RQ_LOG2 <= 12) fail("receive ring never full");
    if (store_peak < 40) fail("descriptor store never held the blocked session's entries");
    if (shifted_msgs == 0) fail("no unaligned payload");
    finish_test();
  end

  // Scenario counters
  always @(posedge clk) begin
    if (!rst) begin
      if (rxr_valid && !rxr_ready && dut.u_rq.state_reg == 3'd1 && !dut.u_rq.rec_fits) ring_full_cycles++;
      if (256 - int'(dut.u_sq.credit_reg) > store_peak) store_peak = 256 - int'(dut.u_sq.credit_reg);
      if (dut.fj_valid && dut.fj_ready && dut.fj_addr[2:0] != 0) shifted_msgs++;
    end
  end

endmodule
