// Host software: register map, submission ring and receive ring

localparam bit [15:0] R_ID = 16'h0000;
localparam bit [15:0] R_VERSION = 16'h0004;
localparam bit [15:0] R_STATUS = 16'h0008;
localparam bit [15:0] R_PORT_MAC_LO = 16'h0010;
localparam bit [15:0] R_PORT_MAC_HI = 16'h0014;
localparam bit [15:0] R_PORT_IP = 16'h0018;
localparam bit [15:0] R_VLAN = 16'h001C;
localparam bit [15:0] R_RCV_WND = 16'h0020;
localparam bit [15:0] R_RCV_WSCALE = 16'h0024;
localparam bit [15:0] R_TS_TICK = 16'h0028;
localparam bit [15:0] R_TS_NOW = 16'h002C;
localparam bit [15:0] R_RTO_MIN = 16'h0030;
localparam bit [15:0] R_RTO_MAX = 16'h0034;
localparam bit [15:0] R_RTO_INIT = 16'h0038;
localparam bit [15:0] R_DACK_TICKS = 16'h003C;
localparam bit [15:0] R_KEEP_TICKS = 16'h0040;
localparam bit [15:0] R_IRQ_CAUSE = 16'h0050;
localparam bit [15:0] R_IRQ_MASK = 16'h0054;
localparam bit [15:0] R_IRQ_MOD_COUNT = 16'h0058;
localparam bit [15:0] R_IRQ_MOD_TIME = 16'h005C;
localparam bit [15:0] R_SQ_BASE_LO = 16'h0060;
localparam bit [15:0] R_SQ_BASE_HI = 16'h0064;
localparam bit [15:0] R_SQ_SIZE = 16'h0068;
localparam bit [15:0] R_SQ_PI = 16'h006C;
localparam bit [15:0] R_SQ_CI = 16'h0070;
localparam bit [15:0] R_RQ_BASE_LO = 16'h0080;
localparam bit [15:0] R_RQ_BASE_HI = 16'h0084;
localparam bit [15:0] R_RQ_SIZE = 16'h0088;
localparam bit [15:0] R_RQ_PI = 16'h008C;
localparam bit [15:0] R_RQ_CI = 16'h0090;
localparam bit [15:0] R_DMA_CTRL = 16'h00A0;
localparam bit [15:0] R_DMA_STATUS = 16'h00A4;
localparam bit [15:0] R_SESS_SEL = 16'h0100;
localparam bit [15:0] R_SESS_CMD = 16'h0104;
localparam bit [15:0] R_SESS_LOCAL_PORT = 16'h0108;
localparam bit [15:0] R_SESS_REMOTE_PORT = 16'h010C;
localparam bit [15:0] R_SESS_REMOTE_IP = 16'h0110;
localparam bit [15:0] R_SESS_NH_MAC_LO = 16'h0114;
localparam bit [15:0] R_SESS_NH_MAC_HI = 16'h0118;
localparam bit [15:0] R_SESS_MSS = 16'h011C;
localparam bit [15:0] R_SESS_OPT = 16'h0120;
localparam bit [15:0] R_SESS_FRAMING = 16'h0124;
localparam bit [15:0] R_SESS_TBUCKET = 16'h0128;
localparam bit [15:0] R_SESS_QUOTA = 16'h012C;
localparam bit [15:0] R_SESS_ST_STATE = 16'h0140;
localparam bit [15:0] R_SESS_ST_SND_UNA = 16'h0144;
localparam bit [15:0] R_SESS_ST_SND_NXT = 16'h0148;
localparam bit [15:0] R_SESS_ST_RCV_NXT = 16'h014C;
localparam bit [15:0] R_SESS_ST_TX_SEGMENTS = 16'h0158;
localparam bit [15:0] R_SESS_ST_RX_SEGMENTS = 16'h015C;
localparam bit [15:0] R_SESS_ST_RETRANSMITS = 16'h0160;
localparam bit [15:0] R_SESS_ST_DROPS = 16'h0164;
localparam bit [15:0] R_SESS_ST_DUP_ACKS = 16'h0168;
localparam bit [15:0] R_TPL_SEL = 16'h0200;
localparam bit [15:0] R_TPL_CMD = 16'h0204;
localparam bit [15:0] R_TPL_WORD = 16'h0208;
localparam bit [15:0] R_TPL_DATA0 = 16'h0220;
localparam bit [15:0] R_TPL_LEN = 16'h0240;
localparam bit [15:0] R_TPL_LATE0 = 16'h0244;
localparam bit [15:0] R_TPL_COMP = 16'h0254;
localparam bit [15:0] R_TPL_MLEN = 16'h0258;
localparam bit [15:0] R_CNT_BASE = 16'h0300;

// counter offsets from R_CNT_BASE
localparam int C_RX_FRAMES = 'h00;
localparam int C_RX_BAD_FCS = 'h04;
localparam int C_RX_BAD_IP_CSUM = 'h08;
localparam int C_RX_BAD_TCP_CSUM = 'h0C;
localparam int C_RX_MALFORMED = 'h10;
localparam int C_RX_TO_HOST = 'h14;
localparam int C_RX_PAYLOAD_FULL = 'h18;
localparam int C_RX_SEGMENTS = 'h1C;
localparam int C_RX_RING_DROP = 'h20;
localparam int C_RX_MESSAGES = 'h24;
localparam int C_TRIG_ACCEPT = 'h28;
localparam int C_TRIG_REFUSE = 'h2C;
localparam int C_FP_COMMIT = 'h30;
localparam int C_FP_ABORT = 'h34;
localparam int C_LATE_MISS = 'h38;
localparam int C_NO_DECISION = 'h3C;
localparam int C_STALE_TAG = 'h40;
localparam int C_SQ_ENTRIES = 'h48;
localparam int C_TX_FRAMES = 'h44;
localparam int C_RQ_RECORDS = 'h4C;
localparam int C_AXI_ERRORS = 'h50;
localparam int C_RQ_DROP = 'h54;

// submission opcodes
localparam int OP_NOP = 0;
localparam int OP_OPEN = 1;
localparam int OP_CLOSE = 2;
localparam int OP_ABORT = 3;
localparam int OP_SEND = 4;
localparam int OP_RAW = 5;

// receive record types
localparam int REC_PAD = 0;
localparam int REC_MESSAGE = 1;
localparam int REC_RAW = 2;
localparam int REC_EVENT = 3;
localparam int REC_COMPLETION = 4;

class otoe_sq_entry;
  int            opcode;
  int            session;
  int            tag;
  bytes_t        payload;
  bit     [31:0] iss;
  bit     [63:0] addr;
  int            exp_status    = -1;  // -1: the model cannot tell
  int            status        = -1;
  int            completions   = 0;
  longint        submit_cycle;
  bit            retired       = 0;  // belongs to a connection that a reopen replaced
endclass

class otoe_rq_record;
  int     kind;
  int     flags;
  int     session;
  int     code;
  int     tag;
  bytes_t data;
  longint cycle;
endclass

class otoe_host;
  otoe_axil axil;
  otoe_axi_mem mem;
  bit [63:0] sq_base = 64'h0000_0001_0000_0000;
  int sq_log = 4;
  bit [63:0] rq_base = 64'h0000_0002_0000_0000;
  int rq_log = 12;
  bit [63:0] pay_base = 64'h0000_0003_0000_0000;
  bit [63:0] pay_next;
  bit [15:0] sq_pi = 0;
  bit [15:0] sq_ci = 0;  // last value read
  bit [31:0] rq_ci = 0;
  bit [31:0] rq_pi = 0;
  otoe_sq_entry pending[$];  // waiting for ring space
  otoe_sq_entry entries[int];  // by tag
  otoe_rq_record records[$];
  int send_bytes[int];  // payload bytes of SENDs completed with status 0, by session
  int completion_codes[int];  // completion records read, by status, over the whole run
  int next_tag = 1;
  int poll_interval = 64;
  longint next_poll = 0;
  bit running = 0;
  bit doorbell = 0;
  otoe_reg_op op;
  int op_kind;
  bit poll_sq = 0;

  // Interrupt mode: no polling, the host waits for irq, reads and clears
  // IRQ_CAUSE, then reads both ring indices.
  bit irq_mode = 0;
  bit [31:0] irq_mask = 0;
  int irq_taken = 0;
  int irq_spurious = 0;  // irq seen with no masked cause set
  bit irq_last = 0;
  int irq_state = 0;
  longint irq_rises[$];

  function new(otoe_axil axil, otoe_axi_mem mem);
    this.axil = axil;
    this.mem  = mem;
    pay_next  = pay_base;
  endfunction

  // One step of the interrupt handler. The submission ring is still filled at
  // once, and SQ_CI is read with every interrupt and whenever entries wait.
  function void irq_step(longint cycle);
    bit line = axil.vif.irq;
    if (line && !irq_last) irq_rises.push_back(cycle);
    irq_last = line;
    if (op != null && !op.done) return;
    case (irq_state)
      1: begin
        // IRQ_CAUSE read: a masked cause must be set while irq is high
        if ((op.data & irq_mask) == 0) irq_spurious++;
        op        = axil.write(R_IRQ_CAUSE, op.data & irq_mask);
        irq_state = 2;
        return;
      end
      2: begin
        op        = axil.read(R_RQ_PI);
        irq_state = 3;
        return;
      end
      3: begin
        if (seq_lt(rq_ci, op.data) || op.data == rq_ci) rq_pi = op.data;
        else otoe_log::error($sformatf("host: RQ_PI %0d behind RQ_CI %0d", op.data, rq_ci));
        parse_records(cycle);
        op        = axil.write(R_RQ_CI, rq_ci);
        irq_state = 4;
        return;
      end
      4: begin
        op        = axil.read(R_SQ_CI);
        irq_state = 5;
        return;
      end
      5: begin
        sq_ci     = op.data[15:0];
        irq_state = 0;
      end
      default: ;
    endcase
    op = null;
    while (pending.size() != 0 && 16'(sq_pi - sq_ci) < 16'(1 << sq_log)) begin
      otoe_sq_entry e = pending.pop_front();
      e.submit_cycle = cycle;
      write_entry(e);
      doorbell = 1;
    end
    if (doorbell) begin
      doorbell  = 0;
      op        = axil.write(R_SQ_PI, {16'h0, sq_pi});
      irq_state = 0;
      return;
    end
    if (line) begin
      irq_taken++;
      op        = axil.read(R_IRQ_CAUSE);
      irq_state = 1;
      return;
    end
    if (pending.size() != 0 && cycle >= next_poll) begin
      next_poll = cycle + poll_interval;
      op        = axil.read(R_SQ_CI);
      irq_state = 5;
    end
  endfunction

  function void reset_state();
    sq_pi    = 0;
    sq_ci    = 0;
    rq_ci    = 0;
    rq_pi    = 0;
    op       = null;
    running  = 0;
    doorbell = 0;
    irq_state = 0;
  endfunction

  function otoe_sq_entry submit(int opcode, int session, bytes_t payload, bit [31:0] iss = 0);
    otoe_sq_entry e = new();
    e.opcode  = opcode;
    e.session = session;
    e.payload = payload;
    e.iss     = iss;
    e.tag     = next_tag;
    next_tag  = (next_tag + 1) & 16'hFFFF;
    if (payload.size() != 0) begin
      e.addr = pay_next;
      foreach (payload[i]) mem.write8(pay_next + i, payload[i]);
      pay_next += 64'((payload.size() + 63) / 64 * 64);
    end
    entries[e.tag] = e;
    pending.push_back(e);
    return e;
  endfunction

  function void write_entry(otoe_sq_entry e);
    bit [63:0] slot = sq_base + 64'(32 * (int'(sq_pi) % (1 << sq_log)));
    bit [63:0] w0;
    w0        = 0;
    w0[7:0]   = 8'(e.opcode);
    w0[23:16] = 8'(e.session);
    w0[47:32] = 16'(e.payload.size());
    w0[63:48] = 16'(e.tag);
    mem.write64(slot, w0);
    mem.write64(slot + 8, e.addr);
    mem.write64(slot + 16, {32'h0, e.iss});
    mem.write64(slot + 24, 64'h0);
    sq_pi++;
  endfunction

  function void parse_records(longint cycle);
    while (rq_ci != rq_pi) begin
      otoe_rq_record r = new();
      bit [63:0] a = rq_base + 64'(rq_ci % (32'd1 << rq_log));
      bit [63:0] h = mem.read64(a);
      int len;
      r.kind    = h[7:0];
      r.flags   = h[15:8];
      r.session = h[23:16];
      r.code    = h[31:24];
      len       = h[47:32];
      r.tag     = h[63:48];
      r.cycle   = cycle;
      if (r.kind == REC_PAD) len = int'((32'd1 << rq_log) - rq_ci % (32'd1 << rq_log)) - 8;
      else for (int i = 0; i < len; i++) r.data.push_back(mem.read8(a + 8 + i));
      if (int'(rq_ci % (32'd1 << rq_log)) + 8 + ((len + 7) / 8) * 8 > (1 << rq_log))
        otoe_log::error($sformatf("host: record at %0d wraps the ring end", rq_ci));
      if (r.kind > REC_COMPLETION) otoe_log::error($sformatf("host: record type %0d", r.kind));
      rq_ci += 32'(8 + ((len + 7) / 8) * 8);
      if (r.kind == REC_COMPLETION) begin
        otoe_tally::bump(completion_codes, int'(r.code));
        if (!entries.exists(r.tag))
          otoe_log::error($sformatf("host: completion of unknown tag %0d", r.tag));
        else begin
          otoe_sq_entry e = entries[r.tag];
          e.completions++;
          e.status = r.code;
          if (e.opcode == OP_SEND && r.code == 0 && e.completions == 1) begin
            if (!send_bytes.exists(e.session)) send_bytes[e.session] = 0;
            send_bytes[e.session] += e.payload.size();
          end
          if (e.completions > 1) otoe_log::error($sformatf("host: tag %0d completed twice", r.tag));
          if (e.exp_status >= 0 && e.exp_status != r.code)
            otoe_log::error($sformatf(
                            "host: tag %0d (opcode %0d) status %0d, expected %0d",
                            r.tag,
                            e.opcode,
                            r.code,
                            e.exp_status
                            ));
        end
      end
      if (r.kind != REC_PAD) records.push_back(r);
    end
  endfunction

  // Stops the polls, so that RQ_CI stays where it is. SQ_CI is read by the same
  // polls, so while they are held at most a ring's worth of entries go in.
  function void hold_polls();
    next_poll = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  function void release_polls(longint cycle);
    next_poll = cycle;
  endfunction

  // Records between RQ_CI and the given RQ_PI of one type and session, read
  // from the ring without consuming them
  function int count_unread(bit [31:0] pi, int kind, int session);
    bit [31:0] at = rq_ci;
    int        n = 0;
    while (at != pi && seq_lt(at, pi)) begin
      bit [63:0] h = mem.read64(rq_base + 64'(at % (32'd1 << rq_log)));
      int        len = h[47:32];
      if (h[7:0] == REC_PAD) len = int'((32'd1 << rq_log) - at % (32'd1 << rq_log)) - 8;
      else if (int'(h[7:0]) == kind && int'(h[23:16]) == session) n++;
      at += 32'(8 + ((len + 7) / 8) * 8);
    end
    return n;
  endfunction

  function void step(longint cycle);
    // An access cut off by reset is dropped with its answer unread.
    if (axil.vif.rst) return;
    if (!running) return;
    if (irq_mode) begin
      irq_step(cycle);
      return;
    end
    if (op != null && !op.done) return;
    if (op != null) begin
      case (op_kind)
        1: begin
          if (seq_lt(rq_ci, op.data) || op.data == rq_ci) begin
            if (op.data - rq_ci > (32'd1 << rq_log))
              otoe_log::error($sformatf("host: RQ_PI %0d runs past RQ_CI %0d", op.data, rq_ci));
            rq_pi = op.data;
          end else otoe_log::error($sformatf("host: RQ_PI %0d behind RQ_CI %0d", op.data, rq_ci));
          if (rq_pi != rq_ci) begin
            parse_records(cycle);
            op      = axil.write(R_RQ_CI, rq_ci);
            op_kind = 3;
            return;
          end
        end
        2: sq_ci = op.data[15:0];
        default: ;
      endcase
      op = null;
    end

    // fill the submission ring
    while (pending.size() != 0 && 16'(sq_pi - sq_ci) < 16'(1 << sq_log)) begin
      otoe_sq_entry e = pending.pop_front();
      e.submit_cycle = cycle;
      write_entry(e);
      doorbell = 1;
    end
    if (doorbell) begin
      doorbell = 0;
      op       = axil.write(R_SQ_PI, {16'h0, sq_pi});
      op_kind  = 0;
      return;
    end
    if (cycle >= next_poll) begin
      next_poll = cycle + poll_interval;
      if (pending.size() != 0 || sq_ci != sq_pi) begin
        poll_sq = !poll_sq;
        if (poll_sq) begin
          op      = axil.read(R_SQ_CI);
          op_kind = 2;
          return;
        end
      end
      op      = axil.read(R_RQ_PI);
      op_kind = 1;
    end
  endfunction
endclass
