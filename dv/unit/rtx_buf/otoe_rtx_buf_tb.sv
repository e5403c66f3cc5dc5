// Retransmission buffer unit testbench
`timescale 1ns / 1ps

class rtx_group;
  int count;
  int live;
endclass

class rtx_seg;
  int session;
  int unsigned seq;
  int len;
  bit [15:0] sum;
  byte unsigned data[];
  int gen;
  int cells;
  longint commit_cyc;
  longint removed_cyc = -1;
  int index;
  rtx_group grp;
endclass

class rtx_frame;
  int session;
  int len;
  bit commit;
  bit cancel;
  int stop;
  int unsigned seq;
  int gen;
  byte unsigned data[];
  int sent;
  longint rsv_cyc;
  longint start_cyc;
  longint next_cyc;
  longint end_cyc;
endclass

class rtx_action;
  longint at;
  int kind;
  int session;
  int unsigned seq;
endclass

// Buffer contents as the design must present them
class rtx_model #(
    int SESSIONS = 4,
    int CELLS = 16
);
  localparam int ROOM_MAX = (1 << ($clog2(CELLS) + 1)) - 1;
  localparam int GROUP_SEGS = 16;
  localparam int SESSION_ENTRIES = 16 * GROUP_SEGS;
  // Commits older than this have entered the index, as READ_DELAY assumes for reads
  localparam int LAND_DELAY = 24;

  rtx_seg live_segs[SESSIONS][$];
  // Groups as they stand when the walker frees each row as soon as its segments are acknowledged
  rtx_group groups[SESSIONS][$];
  // A commit joins the newest row for as long as the walker has not freed it, so the design's rows
  // may start at any commit that came after everything before it was acknowledged. We count the
  // commits of each generation and keep the possible row starts modulo 16.
  int commits[SESSIONS];
  bit [GROUP_SEGS-1:0] starts[SESSIONS];
  // Retired segments, which a read racing the ACK or release may still return
  rtx_seg ghosts[$];
  int unsigned nsq[SESSIONS];
  int unsigned una[SESSIONS];
  int generation[SESSIONS];
  int quota[SESSIONS];
  int cells_reserved[SESSIONS];
  int frames_reserved[SESSIONS];
  int live_cells[SESSIONS];
  bit closed[SESSIONS];
  // The design holds at least the claimed cells and at most the pending ones on top
  int cells_pending = 0;
  int cells_claimed = 0;
  longint now = 0;
  int version = 0;

  function new();
    for (int s = 0; s < SESSIONS; s++) begin
      generation[s] = 0;
      quota[s] = 0;
      cells_reserved[s] = 0;
      frames_reserved[s] = 0;
      live_cells[s] = 0;
      closed[s] = 0;
      commits[s] = 0;
      starts[s] = '0;
    end
  endfunction

  function bit seq_le(int unsigned a, int unsigned b);
    int unsigned diff = b - a;
    return !diff[31];
  endfunction

  function int cells_for(int len);
    return (len + 63) / 64;
  endfunction

  function int clamp_room(int value);
    if (value < 0) return 0;
    if (value > ROOM_MAX) return ROOM_MAX;
    return value;
  endfunction

  function int entries_used(int s);
    int n = groups[s].size();
    if (n == 0) return 0;
    return GROUP_SEGS * (n - 1) + groups[s][n-1].count;
  endfunction

  // Entries the rows hold once the walker has caught up, for rows starting at the given residue
  function int entries_from(int s, int start);
    int first;
    if (live_segs[s].size() == 0) return 0;
    first = live_segs[s][0].index;
    return commits[s] - (first - ((first - start) % GROUP_SEGS + GROUP_SEGS) % GROUP_SEGS);
  endfunction

  function int entries_least(int s);
    int least = SESSION_ENTRIES;
    if (live_segs[s].size() == 0) return 0;
    for (int r = 0; r < GROUP_SEGS; r++) if (starts[s][r] && entries_from(s, r) < least) least = entries_from(s, r);
    return least;
  endfunction

  function int entries_most(int s);
    int most = 0;
    for (int r = 0; r < GROUP_SEGS; r++) if (starts[s][r] && entries_from(s, r) > most) most = entries_from(s, r);
    return most;
  endfunction

  // Entries left with the walker assumed done and the rows at their best, so the design never has more
  function int spare_of(int s);
    return SESSION_ENTRIES - entries_least(s) - frames_reserved[s];
  endfunction

  function int spare_least(int s);
    return SESSION_ENTRIES - entries_most(s) - frames_reserved[s];
  endfunction

  function int room_limit(int s);
    return clamp_room(quota[s] - live_cells[s] - cells_reserved[s]);
  endfunction

  function int room_exp(int s);
    return spare_of(s) <= 0 ? 0 : room_limit(s);
  endfunction

  // A room the design may report once the walker has caught up, for one of the possible row starts
  function bit room_fits(int s, int room);
    return room == room_exp(s) || room == (spare_least(s) <= 0 ? 0 : room_limit(s));
  endfunction

  function bit seg_contains(rtx_seg seg, int unsigned x);
    int unsigned off = x - seg.seq;
    return off < int'(seg.len);
  endfunction

  function rtx_seg find_live(int s, int unsigned x);
    foreach (live_segs[s][i]) if (seg_contains(live_segs[s][i], x)) return live_segs[s][i];
    return null;
  endfunction

  // Model events
  task reserve(int s, int len);
    version++;
    cells_reserved[s] += cells_for(len);
    frames_reserved[s]++;
    cells_claimed += cells_for(len);
  endtask

  task unreserve(int s, int len);
    version++;
    cells_reserved[s] -= cells_for(len);
    frames_reserved[s]--;
    cells_claimed -= cells_for(len);
  endtask

  task retire(rtx_seg seg);
    version++;
    seg.removed_cyc = now;
    live_cells[seg.session] -= seg.cells;
    cells_claimed -= seg.cells;
    cells_pending += seg.cells;
    ghosts.push_back(seg);
    if (ghosts.size() > 600) void'(ghosts.pop_front());
  endtask

  task enter(rtx_seg seg);
    int s = seg.session;
    int n = groups[s].size();
    version++;
    seg.index = commits[s];
    if (commits[s] == 0) starts[s] = '0;
    if (commits[s] == 0 || live_segs[s].size() == 0) starts[s][commits[s] % GROUP_SEGS] = 1'b1;
    commits[s]++;
    if (n == 0 || groups[s][n-1].count == GROUP_SEGS) begin
      rtx_group g = new;
      g.count = 0;
      g.live = 0;
      groups[s].push_back(g);
      n++;
    end
    groups[s][n-1].count++;
    groups[s][n-1].live++;
    seg.grp = groups[s][n-1];
    live_segs[s].push_back(seg);
    live_cells[s] += seg.cells;
    cells_claimed += seg.cells;
  endtask

  task trim_groups(int s);
    while (groups[s].size() > 0 && groups[s][0].live == 0) void'(groups[s].pop_front());
  endtask

  task acknowledge(int s, int unsigned ack);
    int retired = 0;
    version++;
    una[s] = ack;
    for (int i = 0; i < live_segs[s].size(); i++) begin
      rtx_seg seg = live_segs[s][i];
      if (seq_le(seg.seq + seg.len, ack)) begin
        seg.grp.live--;
        retire(seg);
        live_segs[s].delete(i);
        retired++;
        i--;
      end
    end
    trim_groups(s);
    // The oldest live segment may not have entered the index yet, and then finds the rows freed
    if (retired > 0 && live_segs[s].size() > 0 && live_segs[s][0].commit_cyc >= now - LAND_DELAY)
      starts[s][live_segs[s][0].index % GROUP_SEGS] = 1'b1;
  endtask

  task close_session(int s);
    version++;
    foreach (live_segs[s][i]) retire(live_segs[s][i]);
    live_segs[s].delete();
    groups[s].delete();
    commits[s] = 0;
    starts[s] = '0;
    generation[s]++;
    closed[s] = 1;
    nsq[s] = ($urandom % 4 == 0) ? una[s] + $urandom % 3001 : $urandom;
    una[s] = nsq[s];
  endtask
endclass

module otoe_rtx_buf_tb;
  parameter int SESSIONS = 4;
  parameter int CELLS = 16;

`include "otoe_defs.vh"

  localparam int SID_W = $clog2(SESSIONS);
  localparam int CID_W = $clog2(CELLS);
  localparam int CCNT_W = CID_W + 1;
  localparam int QUOTA_W = 12;
  localparam int FC_W = LEN_W - 5;
  localparam int ACC_W = (CCNT_W > FC_W ? CCNT_W : FC_W) + 2;
  localparam int GROUP_SEGS = 16;
  localparam int SESSION_ENTRIES = 16 * GROUP_SEGS;

  // Timing the model allows the design. No latency is given from a commit to the index, so a read
  // within READ_DELAY cycles of its segment's commit may go either way. rr_stale must be high in the
  // cycle after the ACK or release is taken (or from the response, when that comes later).
  localparam int READ_DELAY = 24;
  localparam int STALE_LAG = 0;
  localparam int RSP_TIMEOUT = 500;
  localparam int SETTLE_TIMEOUT = 30000;

  localparam int ACT_ACK = 0;
  localparam int ACT_RELEASE = 1;
  localparam int ACT_REQ = 2;
  localparam int ACT_HINT = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic init_done;
  logic scfg_valid;
  logic [SID_W-1:0] scfg_session;
  logic [SCFG_W-1:0] scfg_data;
  logic [CCNT_W-1:0] cells_avail;
  logic [SESSIONS*CCNT_W-1:0] cells_room;
  logic rsv_valid;
  logic [SID_W-1:0] rsv_session;
  logic [LEN_W-1:0] rsv_len;
  logic rsv_rel_valid;
  logic [SID_W-1:0] rsv_rel_session;
  logic [LEN_W-1:0] rsv_rel_len;
  logic cw_start_valid;
  logic [SID_W-1:0] cw_start_session;
  logic [SEQ_W-1:0] cw_start_seq;
  logic [LEN_W-1:0] cw_start_len;
  logic cw_word_valid;
  logic [WORD256_W-1:0] cw_word_data;
  logic cw_end_valid;
  logic cw_end_commit;
  logic [15:0] cw_end_sum;
  logic rbu_valid;
  logic [SID_W-1:0] rbu_session;
  logic [RBU_W-1:0] rbu_op;
  logic [SEQ_W-1:0] rbu_seq;
  logic lk_valid;
  logic [SID_W-1:0] lk_session;
  logic [SEQ_W-1:0] lk_seq;
  logic rr_req_valid;
  logic rr_req_ready;
  logic [SID_W-1:0] rr_req_session;
  logic [SEQ_W-1:0] rr_req_seq;
  logic rr_rsp_valid;
  logic rr_rsp_found;
  logic rr_rsp_skip;
  logic [SEQ_W-1:0] rr_rsp_seq;
  logic [LEN_W-1:0] rr_rsp_len;
  logic [15:0] rr_rsp_sum;
  logic rr_data_valid;
  logic rr_data_ready;
  logic [WORD256_W-1:0] rr_data;
  logic rr_data_last;
  logic rr_stale;
  logic rr_abort;

  always #1.28 clk = ~clk;

  otoe_rtx_buf #(
      .SESSIONS(SESSIONS),
      .CELLS   (CELLS)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .init_done       (init_done),
      .scfg_valid      (scfg_valid),
      .scfg_session    (scfg_session),
      .scfg_data       (scfg_data),
      .cells_avail     (cells_avail),
      .cells_room      (cells_room),
      .rsv_valid       (rsv_valid),
      .rsv_session     (rsv_session),
      .rsv_len         (rsv_len),
      .rsv_rel_valid   (rsv_rel_valid),
      .rsv_rel_session (rsv_rel_session),
      .rsv_rel_len     (rsv_rel_len),
      .hrel_valid      (1'b0),
      .hrel_session    ('0),
      .hrel_len        ('0),
      .cw_start_valid  (cw_start_valid),
      .cw_start_session(cw_start_session),
      .cw_start_seq    (cw_start_seq),
      .cw_start_len    (cw_start_len),
      .cw_word_valid   (cw_word_valid),
      .cw_word_data    (cw_word_data),
      .cw_end_valid    (cw_end_valid),
      .cw_end_commit   (cw_end_commit),
      .cw_end_sum      (cw_end_sum),
      .rbu_valid       (rbu_valid),
      .rbu_session     (rbu_session),
      .rbu_op          (rbu_op),
      .rbu_seq         (rbu_seq),
      .lk_valid        (lk_valid),
      .lk_maybe        (lk_valid),
      .lk_session      (lk_session),
      .lk_seq          (lk_seq),
      .ah_valid        (1'b0),
      .ah_session      ('0),
      .ah_seq          ('0),
      .rr_req_valid    (rr_req_valid),
      .rr_req_ready    (rr_req_ready),
      .rr_req_session  (rr_req_session),
      .rr_req_seq      (rr_req_seq),
      .rr_rsp_valid    (rr_rsp_valid),
      .rr_rsp_found    (rr_rsp_found),
      .rr_rsp_skip     (rr_rsp_skip),
      .rr_rsp_seq      (rr_rsp_seq),
      .rr_rsp_len      (rr_rsp_len),
      .rr_rsp_sum      (rr_rsp_sum),
      .rr_data_valid   (rr_data_valid),
      .rr_data_ready   (rr_data_ready),
      .rr_data         (rr_data),
      .rr_data_last    (rr_data_last),
      .rr_stale        (rr_stale),
      .rr_abort        (rr_abort)
  );

  rtx_model #(SESSIONS, CELLS) model = new;

  string test_name;
  int errors = 0;
  string first_error = "";
  longint cyc = 0;
  longint cycle_limit = 400000;
  bit result_shown = 0;
  bit trace = 0;

  task automatic fail(string msg);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cyc, msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cyc, msg);
  endtask

  function automatic int urange(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit [15:0] ones_sum(byte unsigned data[], int len);
    bit [31:0] acc = 0;
    for (int i = 0; i < len; i += 2) begin
      acc += {data[i], (i + 1 < len) ? data[i+1] : 8'h00};
      acc = (acc & 32'hffff) + (acc >> 16);
    end
    return acc[15:0];
  endfunction

  // Longest frame the smallest buffer takes without waiting on itself
  function automatic int cap_len(int len);
    int most = 64 * (CELLS / 4);
    return len > most ? most : len;
  endfunction

  function automatic int room_of(int s);
    return int'(cells_room[s*CCNT_W+:CCNT_W]);
  endfunction

  // Drive helpers, called in the drive half of a cycle
  bit rbu_used;
  // The buffer knows snd_una from the first ACK after reset or a release
  bit una_known[SESSIONS];

  task automatic drive_ack(int s, int unsigned ack);
    if (rbu_used) fail("testbench drove two updates in one cycle");
    rbu_used = 1;
    rbu_valid = 1;
    rbu_session = SID_W'(s);
    rbu_op = RBU_ACK;
    rbu_seq = ack;
    if (trace) $display("[%0d] ACK session %0d to %0h", cyc, s, ack);
    model.acknowledge(s, ack);
    una_known[s] = 1;
  endtask

  task automatic drive_release(int s);
    if (rbu_used) fail("testbench drove two updates in one cycle");
    rbu_used = 1;
    rbu_valid = 1;
    rbu_session = SID_W'(s);
    rbu_op = RBU_RELEASE;
    rbu_seq = $urandom;
    if (trace) $display("[%0d] release session %0d", cyc, s);
    model.close_session(s);
    una_known[s] = 0;
  endtask

  task automatic drive_hint(int s, int unsigned x);
    lk_valid = 1;
    lk_session = SID_W'(s);
    lk_seq = x;
    if (trace) $display("[%0d] hint session %0d seq %0h", cyc, s, x);
  endtask

  // Writer: reserved frames start in order, one streams at a time
  rtx_frame queued[$];
  rtx_frame streaming;
  bit fixed_timing = 0;
  bit seq_gaps = 0;
  bit rsv_used;

  function automatic bit can_reserve(int s, int len);
    int c = model.cells_for(len);
    return !model.closed[s] && c <= int'(cells_avail) && c <= room_of(s) && !rsv_used;
  endfunction

  task automatic reserve_frame(int s, int len, bit commit, int stop, bit cancel);
    rtx_frame f = new;
    f.session = s;
    f.len = len;
    f.commit = commit;
    f.stop = commit ? (len + 31) / 32 : stop;
    f.cancel = cancel;
    f.rsv_cyc = cyc;
    f.end_cyc = -1;
    rsv_used = 1;
    rsv_valid = 1;
    rsv_session = SID_W'(s);
    rsv_len = LEN_W'(len);
    model.reserve(s, len);
    queued.push_back(f);
    if (trace) $display("[%0d] reserve session %0d, %0d bytes", cyc, s, len);
  endtask

  task automatic writer_word();
    logic [WORD256_W-1:0] word = '0;
    for (int b = 0; b < 32; b++) begin
      if (streaming.sent * 32 + b < streaming.len) word[b*8+:8] = streaming.data[streaming.sent*32+b];
    end
    cw_word_valid = 1;
    cw_word_data = word;
    streaming.sent++;
  endtask

  task automatic writer_end();
    int s = streaming.session;
    int sent_bytes = (streaming.sent * 32 < streaming.len) ? streaming.sent * 32 : streaming.len;
    cw_end_valid = 1;
    cw_end_commit = streaming.commit;
    cw_end_sum = ones_sum(streaming.data, sent_bytes);
    model.unreserve(s, streaming.len);
    if (streaming.commit && streaming.gen == model.generation[s]) begin
      rtx_seg seg = new;
      seg.session = s;
      seg.seq = streaming.seq;
      seg.len = streaming.len;
      seg.sum = cw_end_sum;
      seg.data = streaming.data;
      seg.gen = streaming.gen;
      seg.cells = model.cells_for(streaming.len);
      seg.commit_cyc = cyc;
      model.enter(seg);
      model.nsq[s] = streaming.seq + streaming.len;
    end else begin
      model.cells_pending += model.cells_for(streaming.len);
    end
    if (trace) $display("[%0d] end session %0d seq %0h, %s", cyc, s, streaming.seq, streaming.commit ? "commit" : "abort");
    streaming.end_cyc = cyc;
    streaming = null;
  endtask

  function automatic longint planned_end(rtx_frame f);
    longint last = f.start_cyc + 7;
    if (f.stop > 0 && f.start_cyc + 2 + 4 * (f.stop - 1) + 1 > last) last = f.start_cyc + 2 + 4 * (f.stop - 1) + 1;
    return last;
  endfunction

  bit rsv_rel_used;

  task automatic step_writer();
    if (streaming == null && queued.size() > 0 && cyc >= queued[0].rsv_cyc + (fixed_timing ? 2 : urange(1, 4))) begin
      rtx_frame f = queued[0];
      if (f.cancel) begin
        if (!rsv_rel_used) begin
          void'(queued.pop_front());
          rsv_rel_used = 1;
          rsv_rel_valid = 1;
          rsv_rel_session = SID_W'(f.session);
          rsv_rel_len = LEN_W'(f.len);
          model.unreserve(f.session, f.len);
          model.cells_pending += model.cells_for(f.len);
          if (trace) $display("[%0d] return reservation of session %0d, %0d bytes", cyc, f.session, f.len);
        end
        return;
      end
      void'(queued.pop_front());
      streaming = f;
      if (seq_gaps && urange(0, 9) == 0 && model.nsq[f.session] - model.una[f.session] < 60000) model.nsq[f.session] += urange(1, 3000);
      f.seq = model.nsq[f.session];
      f.gen = model.generation[f.session];
      f.data = new[f.len];
      foreach (f.data[i]) f.data[i] = 8'($urandom);
      f.sent = 0;
      f.start_cyc = cyc;
      f.next_cyc = cyc + (fixed_timing ? 2 : urange(1, 6));
      f.end_cyc = fixed_timing ? planned_end(f) : -1;
      cw_start_valid = 1;
      cw_start_session = SID_W'(f.session);
      cw_start_seq = f.seq;
      cw_start_len = LEN_W'(f.len);
      if (trace) $display("[%0d] start session %0d seq %0h, %0d bytes, %s after %0d words", cyc, f.session, f.seq, f.len,
                          f.commit ? "commit" : "abort", f.stop);
      return;
    end
    if (streaming != null && cyc >= streaming.next_cyc) begin
      if (streaming.sent < streaming.stop) begin
        writer_word();
        if (streaming.sent == streaming.stop && cyc - streaming.start_cyc >= 7 && (fixed_timing || urange(0, 1) == 1)) begin
          writer_end();
        end else if (streaming.sent < streaming.stop) begin
          streaming.next_cyc = cyc + (fixed_timing ? 4 : urange(4, 7));
        end else begin
          streaming.next_cyc = fixed_timing ? streaming.start_cyc + 7 : cyc + urange(1, 3);
          if (streaming.next_cyc <= cyc) streaming.next_cyc = cyc + 1;
        end
      end else if (cyc - streaming.start_cyc >= 7) begin
        writer_end();
      end else begin
        streaming.next_cyc = streaming.start_cyc + 7;
      end
    end
  endtask

  function automatic bit writer_idle();
    return streaming == null && queued.size() == 0;
  endfunction

  // Reader
  localparam int RD_IDLE = 0;
  localparam int RD_WAIT = 1;
  localparam int RD_DATA = 2;
  localparam int RD_DONE = 3;

  int rd_state = RD_IDLE;
  int rd_sess;
  int unsigned rd_seq;
  int unsigned rd_una_req;
  bit rd_open_req;
  int reads_marked = 0;
  int reads_resumed = 0;
  longint rd_req_cyc;
  longint rd_rsp_cyc;
  longint rd_first_cyc;
  // The segment holding the sequence at the request, strict once older than READ_DELAY
  rtx_seg rd_cand;
  bit rd_strict;
  rtx_seg rd_seg;
  bit rd_found;
  int rd_word;
  bit rd_aborted;
  longint rd_abort_cyc;
  bit rd_ready_back;
  int ready_pct = 70;
  bit hold_ready = 0;
  bit stale_checked = 0;
  int abort_pct = 0;
  int abort_at = -1;

  int reads_found = 0;
  int reads_missing = 0;
  int reads_either = 0;
  int reads_stale = 0;
  int reads_aborted = 0;
  int stale_lag_max = 0;
  int rsp_lat_min = 1 << 30;
  int rsp_lat_max = 0;
  int data_lat_max = 0;
  int last_rsp_lat;
  int last_data_lat;

  // After an abort the next request waits for rr_req_ready to come back
  function automatic bit reader_idle();
    return (rd_state == RD_IDLE || rd_state == RD_DONE) && !rd_aborted;
  endfunction

  task automatic drive_request(int s, int unsigned x);
    if (!reader_idle() || !rr_req_ready) begin
      fail($sformatf("testbench could not issue a read of session %0d (ready %0d)", s, rr_req_ready));
      return;
    end
    rr_req_valid = 1;
    rr_req_session = SID_W'(s);
    rr_req_seq = x;
    if (trace) $display("[%0d] read session %0d seq %0h", cyc, s, x);
    rd_state = RD_WAIT;
    rd_sess = s;
    rd_seq = x;
    rd_una_req = model.una[s];
    rd_open_req = una_known[s];
    rd_req_cyc = cyc;
    rd_cand = model.find_live(s, x);
    rd_strict = rd_cand != null && rd_cand.commit_cyc <= cyc - READ_DELAY;
    rd_seg = null;
    rd_found = 0;
    rd_aborted = 0;
    abort_at = -1;
    rd_first_cyc = -1;
    stale_checked = 0;
  endtask

  task automatic drive_abort();
    rr_abort = 1;
    rd_aborted = 1;
    if (trace) $display("[%0d] abort the read", cyc);
    rd_abort_cyc = cyc;
    rd_ready_back = 0;
    rd_state = RD_DONE;
    abort_at = -1;
    reads_aborted++;
  endtask

  // A found response may name the candidate or a segment retired from the request's cycle on
  function automatic rtx_seg match_found(int s, int unsigned x);
    if (rd_cand != null && rd_cand.seq == rr_rsp_seq && rd_cand.len == int'(rr_rsp_len) && rd_cand.sum == rr_rsp_sum) return rd_cand;
    foreach (model.ghosts[i]) begin
      rtx_seg g = model.ghosts[i];
      if (g.session == s && g.removed_cyc >= rd_req_cyc - 1 && model.seg_contains(g, x) && g.seq == rr_rsp_seq &&
          g.len == int'(rr_rsp_len) && g.sum == rr_rsp_sum && g.commit_cyc < rd_req_cyc) return g;
    end
    return null;
  endfunction

  task automatic check_response();
    int latency = int'(cyc - rd_req_cyc);
    if (rd_state != RD_WAIT) begin
      fail("response without a request");
      return;
    end
    last_rsp_lat = latency;
    if (trace) $display("[%0d] response found %0d seq %0h len %0d, cells_avail %0d", cyc, rr_rsp_found, rr_rsp_seq, rr_rsp_len, cells_avail);
    if (latency < rsp_lat_min) rsp_lat_min = latency;
    if (latency > rsp_lat_max) rsp_lat_max = latency;
    rd_rsp_cyc = cyc;
    if (rr_rsp_found) begin
      rtx_seg seg = match_found(rd_sess, rd_seq);
      if (seg == null) begin
        string known = "no such segment was stored";
        foreach (model.ghosts[i]) begin
          rtx_seg g = model.ghosts[i];
          if (g.session == rd_sess && g.seq == rr_rsp_seq)
            known = $sformatf("segment committed at cycle %0d, retired at cycle %0d", g.commit_cyc, g.removed_cyc);
        end
        foreach (model.live_segs[rd_sess][i]) begin
          rtx_seg g = model.live_segs[rd_sess][i];
          if (g.seq == rr_rsp_seq) known = $sformatf("segment committed at cycle %0d", g.commit_cyc);
        end
        fail($sformatf("session %0d seq %0h requested at cycle %0d: found %0h/%0d/%0h, %s", rd_sess, rd_seq, rd_req_cyc,
                       rr_rsp_seq, rr_rsp_len, rr_rsp_sum, known));
        rd_state = RD_DONE;
        return;
      end
      // A segment that starts below a read not at snd_una is marked. snd_una may
      // move during the read, so either value counts.
      begin
        bit at_req = rd_open_req && rd_seq == rd_una_req;
        bit at_now = una_known[rd_sess] && rd_seq == model.una[rd_sess];
        bit within_seg = rd_seq != seg.seq;
        if (within_seg && !at_req && !at_now && !rr_rsp_skip)
          fail($sformatf("session %0d seq %0h within_seg segment %0h, not at snd_una %0h: not marked", rd_sess, rd_seq,
                         seg.seq, model.una[rd_sess]));
        if (rr_rsp_skip && (!within_seg || (at_req && at_now)))
          fail($sformatf("session %0d seq %0h: segment %0h marked, snd_una %0h", rd_sess, rd_seq, seg.seq,
                         model.una[rd_sess]));
        if (rr_rsp_skip) reads_marked++;
      end
      if (!rd_strict) reads_either++;
      reads_found++;
      rd_seg = seg;
      rd_found = 1;
      rd_word = 0;
      rd_state = RD_DATA;
      if (abort_pct > 0 && urange(0, 99) < abort_pct) abort_at = urange(0, (seg.len + 31) / 32 - 1);
      else abort_at = -1;
    end else begin
      if (rd_strict && !(rd_cand.removed_cyc >= rd_req_cyc - 1)) begin
        fail($sformatf("session %0d seq %0h: not found, expected segment %0h/%0d committed at cycle %0d", rd_sess, rd_seq,
                       rd_cand.seq, rd_cand.len, rd_cand.commit_cyc));
      end
      // Nothing found: the answer names where the range resumes, snd_una above the
      // sequence or the sequence itself. snd_una may move during the read, so any
      // value it took counts.
      begin
        int unsigned gap = rr_rsp_seq - rd_seq;
        if (rr_rsp_len != 0) fail($sformatf("session %0d seq %0h: not found with length %0d", rd_sess, rd_seq, rr_rsp_len));
        if (rr_rsp_seq != rd_seq && (gap >= 32'h8000_0000 ||
            !(rr_rsp_seq == rd_una_req || rr_rsp_seq - rd_una_req <= model.una[rd_sess] - rd_una_req)))
          fail($sformatf("session %0d seq %0h: not found, resumes at %0h with snd_una %0h", rd_sess, rd_seq,
                         rr_rsp_seq, model.una[rd_sess]));
        if (rd_open_req && una_known[rd_sess] && rd_una_req == model.una[rd_sess] &&
            rd_una_req - rd_seq - 1 < 32'h7fff_ffff && rr_rsp_seq != rd_una_req)
          fail($sformatf("session %0d seq %0h: not found below snd_una %0h, resumes at %0h", rd_sess, rd_seq,
                         rd_una_req, rr_rsp_seq));
        if (rr_rsp_seq != rd_seq) reads_resumed++;
      end
      if (rd_cand != null && !rd_strict) reads_either++;
      reads_missing++;
      rd_state = RD_DONE;
    end
  endtask

  task automatic check_data();
    int words;
    logic [WORD256_W-1:0] word = '0;
    if (rd_state != RD_DATA || rd_aborted) begin
      fail("data word outside a found read");
      return;
    end
    words = (rd_seg.len + 31) / 32;
    for (int b = 0; b < 32; b++) begin
      if (rd_word * 32 + b < rd_seg.len) word[b*8+:8] = rd_seg.data[rd_word*32+b];
    end
    if (rd_first_cyc < 0) begin
      rd_first_cyc = cyc;
      last_data_lat = int'(cyc - rd_req_cyc);
      if (last_data_lat > data_lat_max) data_lat_max = last_data_lat;
    end
    if (rr_data != word) fail($sformatf("session %0d seq %0h: data word %0d differs", rd_seg.session, rd_seg.seq, rd_word));
    if (rr_data_last != (rd_word == words - 1)) fail($sformatf("last flag on word %0d of %0d", rd_word, words));
    rd_word++;
    if (rr_data_last || rd_word >= words) begin
      rd_state = RD_DONE;
    end
  endtask

  task automatic check_stale();
    longint due;
    if (!rd_found || rd_state == RD_WAIT || rd_state == RD_IDLE) return;
    if (rd_seg.removed_cyc < 0) begin
      if (rr_stale) fail($sformatf("rr_stale high, segment %0h of session %0d is neither acknowledged nor released", rd_seg.seq, rd_seg.session));
      return;
    end
    due = (rd_seg.removed_cyc + 1 > rd_rsp_cyc ? rd_seg.removed_cyc + 1 : rd_rsp_cyc) + STALE_LAG;
    if (cyc >= due && !rr_stale) fail($sformatf("rr_stale low, segment %0h of session %0d was retired at cycle %0d", rd_seg.seq, rd_seg.session, rd_seg.removed_cyc));
    if (rr_stale && !stale_checked) begin
      stale_checked = 1;
      reads_stale++;
      if (cyc - (due - STALE_LAG) > stale_lag_max) stale_lag_max = int'(cyc - (due - STALE_LAG));
    end
  endtask

  // Cell accounting with the walker's progress unknown, exact once it settles
  bit acct_on = 0;

  int seen_version = -1;
  int entry_limit_cycles = 0;
  int open_start_cycles = 0;
  logic [SESSIONS*CCNT_W-1:0] seen_room;

  task automatic check_accounting();
    int used = CELLS - int'(cells_avail);
    if (!acct_on) return;
    if (used < model.cells_claimed) fail($sformatf("cells_avail %0d, at most %0d cells may be free", cells_avail, CELLS - model.cells_claimed));
    if (used > model.cells_claimed + model.cells_pending) fail($sformatf("cells_avail %0d, at least %0d cells must be free", cells_avail, CELLS - model.cells_claimed - model.cells_pending));

    for (int s = 0; s < SESSIONS && s < 2; s++) if (model.spare_of(s) <= 0) entry_limit_cycles++;
    if (model.entries_least(0) != model.entries_most(0)) open_start_cycles++;

    // Rooms again only when the model or the rooms moved
    if (model.version == seen_version && cells_room == seen_room) return;
    seen_version = model.version;
    seen_room = cells_room;
    for (int s = 0; s < SESSIONS; s++) begin
      int room = room_of(s);
      if (room > model.room_limit(s)) fail($sformatf("session %0d room %0d above its limit %0d", s, room, model.room_limit(s)));
      if (model.spare_of(s) <= 0 && room != 0)
        fail($sformatf("session %0d room %0d with no index entry to spare (%0d to %0d entries in use, %0d frames reserved)", s, room,
                       model.entries_least(s), model.entries_most(s), model.frames_reserved[s]));
    end
  endtask

  task automatic check_rooms_exact(bit tolerant);
    for (int s = 0; s < SESSIONS; s++) begin
      int room = room_of(s);
      int expect_room = model.room_exp(s);
      if (model.room_fits(s, room)) continue;
      if (tolerant && room == 0 && model.spare_of(s) <= 2 * GROUP_SEGS) continue;
      fail($sformatf("session %0d room %0d, expected %0d (quota %0d, used %0d, reserved %0d, entries %0d, frames %0d)", s, room,
                     expect_room, model.quota[s], model.live_cells[s], model.cells_reserved[s], model.entries_least(s), model.frames_reserved[s]));
    end
  endtask

  int row_fill[3] = '{5, 16, 17};

  // Cells per frame when a test fills the buffer, so that the full size stays quick
  localparam int FILL_CELLS = CELLS >= 1024 ? 12 : 4;
  int dr15_probe[4] = '{1, 128, 250, 256};

  // Clock and phases
  rtx_action actions[$];
  int rooms_check = 0;
  bit random_on = 0;

  task automatic clear_inputs();
    scfg_valid = 0;
    rsv_valid = 0;
    rsv_rel_valid = 0;
    cw_start_valid = 0;
    cw_word_valid = 0;
    cw_end_valid = 0;
    rbu_valid = 0;
    lk_valid = 0;
    rr_req_valid = 0;
    rr_abort = 0;
    rbu_used = 0;
    rsv_used = 0;
    rsv_rel_used = 0;
  endtask

  task automatic check_outputs();
    if (rr_rsp_valid) check_response();
    rr_data_ready = !hold_ready && !rd_aborted && urange(0, 99) < ready_pct;
    if (rd_state == RD_DATA && abort_at >= 0 && rd_word == abort_at && !hold_ready) begin
      rr_data_ready = 0;
      drive_abort();
    end else if (rr_data_valid && rr_data_ready) begin
      check_data();
    end
    if (rd_aborted && !rd_ready_back && cyc > rd_abort_cyc) begin
      if (rr_req_ready) rd_ready_back = 1;
      else if (cyc - rd_abort_cyc > 3) begin
        fail("rr_req_ready did not return within 3 cycles of rr_abort");
        rd_ready_back = 1;
      end
    end
    if (rd_aborted && rd_ready_back) rd_aborted = 0;
    check_stale();
    if (rd_state == RD_WAIT && cyc - rd_req_cyc > RSP_TIMEOUT) begin
      fail($sformatf("no response to the read of session %0d seq %0h", rd_sess, rd_seq));
      rd_state = RD_DONE;
    end
    if (rd_state == RD_DATA && !hold_ready && cyc - rd_rsp_cyc > 40000) begin
      fail("read did not finish");
      rd_state = RD_DONE;
    end
    check_accounting();
  endtask

  task automatic run_actions();
    for (int i = 0; i < actions.size(); i++) begin
      rtx_action a = actions[i];
      if (a.at != cyc) continue;
      case (a.kind)
        ACT_ACK: drive_ack(a.session, a.seq);
        ACT_RELEASE: drive_release(a.session);
        ACT_REQ: drive_request(a.session, a.seq);
        default: drive_hint(a.session, a.seq);
      endcase
      actions.delete(i);
      i--;
    end
  endtask

  task automatic schedule(longint at, int kind, int s, int unsigned x);
    rtx_action a = new;
    a.at = at;
    a.kind = kind;
    a.session = s;
    a.seq = x;
    actions.push_back(a);
  endtask

  // Checks and background traffic run first in every cycle, and the test drives after them
  event tick;

  initial begin
    forever begin
      @(negedge clk);
      cyc++;
      if (cyc > cycle_limit) begin
        result_shown = 1;
        $display("FAIL %s: watchdog at cycle %0d, %0d errors before it", test_name, cyc, errors);
        $fatal(1);
      end
      if (errors >= 50) begin
        result_shown = 1;
        $display("FAIL %s: %s (stopped after %0d errors)", test_name, first_error, errors);
        $fatal(1);
      end
      model.now = cyc;
      clear_inputs();
      if (!rst) begin
        check_outputs();
        if (rooms_check != 0) check_rooms_exact(rooms_check == 2);
        rooms_check = 0;
        run_actions();
        if (random_on) step_random();
        step_writer();
      end
      ->tick;
    end
  end

  task automatic next_cycle();
    @(tick);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) next_cycle();
  endtask

  task automatic wait_writer();
    int guard = 0;
    while (!writer_idle() && guard < 100000) begin
      next_cycle();
      guard++;
    end
    if (!writer_idle()) fail("writer did not finish");
  endtask

  task automatic wait_read();
    int guard = 0;
    while (!reader_idle() && guard < 50000) begin
      next_cycle();
      guard++;
    end
  endtask

  task automatic wait_req_ready();
    int guard = 0;
    while (!(reader_idle() && rr_req_ready) && guard < 50000) begin
      next_cycle();
      guard++;
    end
    if (!(reader_idle() && rr_req_ready)) fail("rr_req_ready stayed low");
  endtask

  // Wait for every retired cell to come back, then check the counters exactly
  task automatic settle(bit tolerant);
    int guard = 0;
    while (CELLS - int'(cells_avail) != model.cells_claimed && guard < SETTLE_TIMEOUT) begin
      next_cycle();
      guard++;
    end
    if (CELLS - int'(cells_avail) != model.cells_claimed) begin
      fail($sformatf("cells_avail %0d after %0d cycles, expected %0d", cells_avail, guard, CELLS - model.cells_claimed));
      return;
    end
    wait_cycles(2);
    model.cells_pending = 0;
    rooms_check = tolerant ? 2 : 1;
    next_cycle();
  endtask

  task automatic read_now(int s, int unsigned x);
    next_cycle();
    wait_req_ready();
    drive_request(s, x);
    wait_read();
  endtask

  task automatic read_expect(int s, int unsigned x, bit expect_found);
    rtx_seg seg = model.find_live(s, x);
    if ((seg != null) != expect_found) fail($sformatf("model disagrees with the case at session %0d seq %0h", s, x));
    read_now(s, x);
    if (rd_found != expect_found) fail($sformatf("session %0d seq %0h: found %0d, case expects %0d", s, x, rd_found, expect_found));
  endtask

  task automatic write_now(int s, int len, bit commit);
    int guard = 0;
    while (!can_reserve(s, len) && guard < 20000) begin
      next_cycle();
      guard++;
    end
    if (!can_reserve(s, len)) begin
      fail($sformatf("session %0d could not reserve %0d bytes: cells_avail %0d, room %0d", s, len, cells_avail, room_of(s)));
      return;
    end
    reserve_frame(s, len, commit, commit ? (len + 31) / 32 : urange(0, (len + 31) / 32), 0);
    next_cycle();
  endtask

  task automatic ack_now(int s, int unsigned ack);
    next_cycle();
    while (rbu_used) next_cycle();
    drive_ack(s, ack);
  endtask

  task automatic release_now(int s);
    next_cycle();
    drive_release(s);
    next_cycle();
    drive_ack(s, model.una[s]);
    model.closed[s] = 0;
  endtask

  // Random traffic
  int ack_pct = 3;
  int release_permille = 1;
  int read_pct = 25;
  int hint_pct = 30;
  int spurious_hint_pct = 2;
  int reserve_pct = 45;
  int cancel_pct = 5;
  int abort_frame_pct = 10;
  int unsigned stale_seqs[SESSIONS][$];
  longint reopen_at[SESSIONS];
  rtx_action planned_req;

  function automatic int pick_len();
    int r = urange(0, 99);
    if (small_frames && r < 90) return urange(1, 64);
    if (r < 35) return urange(1, 64);
    if (r < 65) return urange(65, 400);
    return urange(401, 1460);
  endfunction

  function automatic bit session_queued(int s);
    foreach (queued[i]) if (queued[i].session == s) return 1;
    return 0;
  endfunction

  task automatic step_random();
    int s;
    // Reservations and frames
    if (queued.size() < 3 && urange(0, 99) < reserve_pct) begin
      int len = pick_len();
      s = (small_frames && urange(0, 99) < 70) ? 0 : urange(0, SESSIONS - 1);
      if (model.cells_for(len) > CELLS / 4) len = urange(1, 64 * (CELLS / 4));
      if (model.quota[s] > 0 && can_reserve(s, len)) begin
        bit commit = urange(0, 99) >= abort_frame_pct;
        reserve_frame(s, len, commit, urange(0, (len + 31) / 32), urange(0, 99) < cancel_pct);
      end
    end

    // Updates
    s = urange(0, SESSIONS - 1);
    if (model.closed[s] && cyc >= reopen_at[s] && !rbu_used) begin
      drive_ack(s, model.una[s]);
      model.closed[s] = 0;
    end else if (!model.closed[s] && !rbu_used && urange(0, 999) < release_permille && !session_queued(s) &&
                 !(cw_start_valid && int'(cw_start_session) == s)) begin
      foreach (model.live_segs[s][i]) begin
        stale_seqs[s].push_back(model.live_segs[s][i].seq + $urandom % model.live_segs[s][i].len);
        if (stale_seqs[s].size() > 16) void'(stale_seqs[s].pop_front());
      end
      drive_release(s);
      reopen_at[s] = cyc + urange(1, 20);
    end else if (!model.closed[s] && !rbu_used && model.live_segs[s].size() > 0 && urange(0, 99) < ack_pct) begin
      int k = urange(0, model.live_segs[s].size() - 1);
      rtx_seg seg = model.live_segs[s][k];
      int r = urange(0, 9);
      int unsigned ack;
      if (r < 2) ack = seg.seq + $urandom % seg.len;
      else if (r < 9) ack = seg.seq + seg.len;
      else ack = model.nsq[s];
      if (model.seq_le(model.una[s], ack)) drive_ack(s, ack);
    end

    // Hints that no read follows
    if (urange(0, 99) < spurious_hint_pct) drive_hint(urange(0, SESSIONS - 1), $urandom);

    // Reads
    if (planned_req != null && planned_req.at <= cyc) begin
      if (reader_idle() && rr_req_ready) begin
        drive_request(planned_req.session, planned_req.seq);
        planned_req = null;
      end else if (cyc - planned_req.at > 200) begin
        planned_req = null;
      end
    end else if (planned_req == null && !reader_idle() && urange(0, 99) < 2) begin
      // The next loss report while a retransmission still streams
      s = urange(0, SESSIONS - 1);
      if (model.live_segs[s].size() > 0) begin
        rtx_seg seg = model.live_segs[s][urange(0, model.live_segs[s].size() - 1)];
        drive_hint(s, seg.seq);
        planned_req = new;
        planned_req.at = cyc;
        planned_req.session = s;
        planned_req.seq = seg.seq;
      end
    end else if (planned_req == null && reader_idle() && rr_req_ready && urange(0, 99) < read_pct) begin
      int kind = urange(0, 99);
      int unsigned x;
      s = urange(0, SESSIONS - 1);
      if (kind < 65 && model.live_segs[s].size() > 0) begin
        int k = urange(0, 3) == 0 ? 0 : urange(0, model.live_segs[s].size() - 1);
        rtx_seg seg = model.live_segs[s][k];
        x = seg.seq + (urange(0, 1) ? 0 : $urandom % seg.len);
      end else if (kind < 70 && stale_seqs[s].size() > 0) begin
        x = stale_seqs[s][urange(0, stale_seqs[s].size() - 1)];
      end else if (kind < 78) begin
        x = model.una[s] - 1 - $urandom % 5000;
      end else if (kind < 88) begin
        x = model.nsq[s] + $urandom % 70000;
      end else begin
        x = model.una[s] + $urandom % (model.nsq[s] - model.una[s] + 1);
      end
      if (urange(0, 99) < hint_pct) begin
        drive_hint(s, x);
        planned_req = new;
        planned_req.at = cyc + urange(0, 4);
        planned_req.session = s;
        planned_req.seq = x;
        if (planned_req.at == cyc) begin
          drive_request(s, x);
          planned_req = null;
        end
      end else begin
        drive_request(s, x);
      end
    end
  endtask

  // Setup
  task automatic configure_session(int s, int q);
    next_cycle();
    model.quota[s] = q;
    model.version++;
    scfg_valid = 1;
    scfg_session = SID_W'(s);
    scfg_data = '0;
    scfg_data[SCFG_QUOTA+:QUOTA_W] = QUOTA_W'(q);
    scfg_data[SCFG_VALID] = 1'b1;
  endtask

  task automatic configure(int mode);
    for (int s = 0; s < SESSIONS; s++) begin
      int q;
      case (mode)
        0: q = urange(CELLS / 4, CELLS);
        1: q = CELLS;
        default: q = 4095;
      endcase
      if (mode == 0 && s == SESSIONS - 1 && SESSIONS > 2) q = 0;
      configure_session(s, q);
      model.nsq[s] = (urange(0, 3) == 0) ? 32'hFFFF_F000 + $urandom % 4096 : $urandom;
      model.una[s] = model.nsq[s];
      model.closed[s] = 0;
    end
    wait_cycles(3);
    for (int s = 0; s < SESSIONS; s++) begin
      if (!model.room_fits(s, room_of(s))) fail($sformatf("session %0d room %0d after configuration, expected %0d", s, room_of(s), model.room_exp(s)));
    end
    acct_on = 1;
  endtask

  // Drain and check that every cell comes back
  task automatic drain_all();
    random_on = 0;
    planned_req = null;
    hold_ready = 0;
    ready_pct = 100;
    abort_pct = 0;
    foreach (queued[i]) queued[i].cancel = 1;
    wait_writer();
    wait_read();
    while (actions.size() > 0) next_cycle();
    for (int s = 0; s < SESSIONS; s++) begin
      next_cycle();
      if (model.closed[s]) begin
        drive_ack(s, model.una[s]);
        model.closed[s] = 0;
      end else if (s % 2 == 0) begin
        drive_ack(s, model.nsq[s]);
      end else begin
        drive_release(s);
        next_cycle();
        drive_ack(s, model.una[s]);
        model.closed[s] = 0;
      end
    end
    settle(0);
    if (int'(cells_avail) != CELLS) fail($sformatf("cells_avail %0d after the drain, expected %0d", cells_avail, CELLS));
  endtask

  // Walker idle
  // No read pins a segment and the oldest left of each session is live, so
  // each session's work bit must clear after one visit of the walker. A bit that stays set keeps the
  // walker peeking at the index for nothing.
  task automatic wait_walker_idle();
    int guard = 0;
    while (dut.work_reg != '0 && guard < 100 * SESSIONS + 256) begin
      next_cycle();
      guard++;
    end
    if (dut.work_reg != '0) fail($sformatf("walker work bits %0h still set after %0d cycles with nothing to free", dut.work_reg, guard));
  endtask

  // Use every cell, read every segment back, then free them all
  task automatic refill_verify();
    int s = 0;
    int guard = 0;
    int count = 0;
    ready_pct = 100;
    while (int'(cells_avail) > 0 && guard < CELLS * 4) begin
      int c = urange(1, FILL_CELLS);
      int len;
      if (c > int'(cells_avail)) c = int'(cells_avail);
      len = urange(64 * (c - 1) + 1, 64 * c);
      s = (s + 1) % SESSIONS;
      if (model.quota[s] > 0 && can_reserve(s, len)) begin
        reserve_frame(s, len, 1, 0, 0);
        count++;
        wait_writer();
      end else begin
        next_cycle();
      end
      guard++;
    end
    wait_writer();
    if (int'(cells_avail) != 0) fail($sformatf("cells_avail %0d after the refill, expected 0", cells_avail));
    wait_cycles(READ_DELAY);
    for (int t = 0; t < SESSIONS; t++) begin
      foreach (model.live_segs[t][i]) read_expect(t, model.live_segs[t][i].seq + $urandom % model.live_segs[t][i].len, 1);
    end

    // A partial ACK stops each session's walk at a live segment
    for (int t = 0; t < SESSIONS; t++)
      if (model.live_segs[t].size() > 1) ack_now(t, model.live_segs[t][0].seq + model.live_segs[t][0].len);
    wait_walker_idle();
    for (int t = 0; t < SESSIONS; t++) if (model.live_segs[t].size() > 0) ack_now(t, model.nsq[t]);
    settle(0);
    if (int'(cells_avail) != CELLS) fail($sformatf("cells_avail %0d after the refill was acknowledged", cells_avail));
  endtask

  // Small frames mostly on session 0 run it into its index limit while the walker works
  bit small_frames = 0;

  task automatic run_random(int cycles);
    if (small_frames) begin
      configure(1);
      ack_pct = 1;
    end else begin
      configure(0);
    end
    seq_gaps = 1;
    abort_pct = 10;
    random_on = 1;
    for (int i = 0; i < cycles; i++) begin
      next_cycle();
      if (i % 2000 == 1999) ready_pct = urange(0, 2) == 0 ? 100 : urange(20, 90);
      // Quiet points where the counters must match exactly
      if (i % 25000 == 24999) begin
        random_on = 0;
        foreach (queued[k]) queued[k].cancel = 1;
        wait_writer();
        wait_read();
        settle(1);
        random_on = 1;
      end
    end
    drain_all();
    if (reads_found < cycles / 400) fail($sformatf("only %0d reads found data", reads_found));
    if (reads_missing < cycles / 2000) fail($sformatf("only %0d reads found nothing", reads_missing));
    if (reads_marked == 0 || reads_resumed == 0)
      fail($sformatf("marked %0d and resumed %0d reads, both must occur", reads_marked, reads_resumed));
    $display("reads marked as resent by the range before %0d, resumed at snd_una %0d", reads_marked, reads_resumed);
    $display("reads found %0d, not found %0d, timing either way %0d, stale %0d, aborted %0d", reads_found, reads_missing,
             reads_either, reads_stale, reads_aborted);
    $display("response latency %0d to %0d, first word at most %0d", rsp_lat_min, rsp_lat_max, data_lat_max);
    $display("cycles with a session out of index entries %0d", entry_limit_cycles);
    $display("cycles with the rows of session 0 open to two starts %0d", open_start_cycles);
    $display("rr_stale at most %0d cycles after the earliest allowed", stale_lag_max);
  endtask

  // DR-2: read, ACK over it on the response, cells reused by another session, new reads
  task automatic run_dr2();
    int unsigned seq_a;
    int unsigned seq_b;
    int unsigned seq_c;
    int frames = CELLS / 2 < 128 ? CELLS / 2 : 128;
    configure(1);
    fixed_timing = 1;
    for (int i = 0; i < frames; i++) write_now(2 % SESSIONS, 64 * (CELLS / frames), 1);
    wait_writer();
    release_now(2 % SESSIONS);
    settle(0);
    write_now(0, 100, 1);
    write_now(0, 64, 1);
    write_now(0, 200, 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    seq_a = model.live_segs[0][0].seq;
    seq_b = model.live_segs[0][1].seq;
    seq_c = model.live_segs[0][2].seq;
    ready_pct = 10;
    next_cycle();
    wait_req_ready();
    drive_request(0, seq_b + 5);
    while (rd_state == RD_WAIT) next_cycle();
    drive_ack(0, seq_b + 64);
    wait_read();
    if (!rd_found) fail("DR-2 read of the second segment found nothing");
    ready_pct = 70;
    wait_cycles(60);
    write_now(1, 150, 1);
    write_now(1, 40, 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    read_expect(0, seq_c, 1);
    wait_req_ready();
    next_cycle();
    drive_ack(0, seq_c + 100);
    next_cycle();
    drive_request(0, seq_c + 50);
    wait_read();
    read_expect(0, seq_a, 0);
    read_expect(0, seq_b + 10, 0);
    read_expect(1, model.live_segs[1][0].seq + 20, 1);
    read_expect(1, model.live_segs[1][1].seq, 1);
    read_expect(0, seq_c + 199, 1);
    read_expect(0, seq_c + 99, 1);
    drain_all();
    refill_verify();
  endtask

  // DR-4: release with data outstanding and a commit of the older generation in flight
  task automatic run_dr4();
    int unsigned old_first;
    int unsigned old_frame;
    rtx_frame f;
    configure(1);
    fixed_timing = 1;
    for (int i = 0; i < 6; i++) write_now(1, urange(1, 150), 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    old_first = model.live_segs[1][0].seq;
    next_cycle();
    drive_release(1);
    next_cycle();
    drive_request(1, old_first);
    wait_read();
    if (rd_found) fail("DR-4 read after the release found a segment");
    next_cycle();
    drive_ack(1, model.una[1]);
    model.closed[1] = 0;
    for (int i = 0; i < 3; i++) write_now(1, urange(1, 150), 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    old_first = model.live_segs[1][0].seq;
    old_frame = model.nsq[1];
    write_now(1, 300, 1);
    while (streaming == null) next_cycle();
    f = streaming;
    while (f.sent < 2) next_cycle();
    drive_release(1);
    wait_writer();
    next_cycle();
    drive_ack(1, model.una[1]);
    model.closed[1] = 0;
    if (model.live_segs[1].size() != 0) fail("model kept segments across the release");
    settle(0);
    if (int'(cells_avail) != CELLS) fail($sformatf("cells_avail %0d after the release, expected %0d", cells_avail, CELLS));
    write_now(1, 90, 1);
    write_now(1, 70, 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    read_expect(1, model.live_segs[1][0].seq, 1);
    read_expect(1, model.live_segs[1][1].seq + 69, 1);
    if (model.find_live(1, old_first) == null) read_expect(1, old_first, 0);
    if (model.find_live(1, old_frame) == null) read_expect(1, old_frame, 0);
    release_now(1);
    settle(0);
    drain_all();
    refill_verify();
  endtask

  // DR-16: releases right behind an ACK and in the middle of a long retirement
  task automatic run_dr16();
    int n = CELLS / 2 < 200 ? CELLS / 2 : 200;
    configure(1);
    fixed_timing = 1;
    for (int d = 1; d <= 8; d++) begin
      int s = d % SESSIONS;
      for (int i = 0; i < n / 4; i++) write_now(s, urange(1, 64), 1);
      wait_writer();
      ack_now(s, model.nsq[s]);
      wait_cycles(d - 1);
      next_cycle();
      drive_release(s);
      next_cycle();
      drive_ack(s, model.una[s]);
      model.closed[s] = 0;
      settle(0);
      if (int'(cells_avail) != CELLS) fail($sformatf("release %0d cycles behind the ACK: cells_avail %0d", d, cells_avail));
    end
    // ACK of one session and release of another in back-to-back cycles
    for (int d = 0; d < 4; d++) begin
      for (int i = 0; i < n / 4; i++) write_now(0, urange(1, 64), 1);
      for (int i = 0; i < n / 4; i++) write_now(1 % SESSIONS, urange(1, 64), 1);
      wait_writer();
      ack_now(0, model.nsq[0]);
      wait_cycles(d);
      release_now(1 % SESSIONS);
      settle(0);
    end
    // Release in the middle of a long retirement
    for (int k = 0; k < 6; k++) begin
      int s = k % SESSIONS;
      int delay = 3 + 9 * k;
      for (int i = 0; i < n; i++) write_now(s, urange(1, 64), 1);
      wait_writer();
      wait_cycles(READ_DELAY);
      ack_now(s, model.live_segs[s][(n * 3) / 4].seq);
      wait_cycles(delay);
      release_now(s);
      settle(0);
      if (int'(cells_avail) != CELLS) fail($sformatf("release %0d cycles into the retirement: cells_avail %0d", delay, cells_avail));
    end
    refill_verify();
  endtask

  // DR-17: every session holds a partly retired row, a full row and a one-entry row
  task automatic run_dr17();
    int s0 = 0;
    int guard = 0;
    configure(1);
    fixed_timing = 1;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int i = 0; i < 2 * GROUP_SEGS + 1; i++) write_now(s, urange(1, 64), 1);
      wait_writer();
      ack_now(s, model.live_segs[s][GROUP_SEGS-1].seq);
    end
    settle(0);
    for (int s = 0; s < SESSIONS; s++) begin
      if (model.groups[s].size() != 3 || model.live_segs[s].size() != GROUP_SEGS + 2) fail($sformatf("session %0d pattern not reached", s));
    end
    // One session takes every remaining cell
    while (int'(cells_avail) > 0 && guard < 4 * CELLS) begin
      int avail = int'(cells_avail);
      int left = model.spare_of(s0);
      int c;
      int len;
      if (left <= 0) begin
        fail($sformatf("session %0d ran out of index entries with %0d cells free", s0, avail));
        break;
      end
      c = (avail + left - 1) / left;
      if (c > 23) c = 23;
      if (c > avail) c = avail;
      len = c == 23 ? 1460 : urange(64 * (c - 1) + 1, 64 * c);
      if (!model.room_fits(s0, room_of(s0))) fail($sformatf("session %0d room %0d, expected %0d", s0, room_of(s0), model.room_exp(s0)));
      if (!can_reserve(s0, len)) begin
        fail($sformatf("session %0d refused %0d cells with %0d free, room %0d", s0, c, avail, room_of(s0)));
        break;
      end
      reserve_frame(s0, len, 1, 0, 0);
      wait_writer();
      guard++;
    end
    wait_cycles(4);
    if (int'(cells_avail) != 0) fail($sformatf("cells_avail %0d, expected every cell used", cells_avail));
    $display("pool filled: session %0d holds %0d segments in %0d rows", s0, model.live_segs[s0].size(), model.groups[s0].size());

    // Quotas moved around the cells a session holds
    for (int k = 0; k < 3; k++) begin
      int q = k == 0 ? GROUP_SEGS / 2 : (k == 1 ? 2 * GROUP_SEGS + 1 : CELLS);
      configure_session(1, q);
      wait_cycles(3);
      if (!model.room_fits(1, room_of(1))) fail($sformatf("quota %0d: session 1 room %0d, expected %0d", q, room_of(1), model.room_exp(1)));
    end
    wait_cycles(READ_DELAY);
    for (int s = 0; s < SESSIONS; s++) read_expect(s, model.live_segs[s][0].seq, 1);
    foreach (model.live_segs[s0][i]) read_expect(s0, model.live_segs[s0][i].seq + $urandom % model.live_segs[s0][i].len, 1);
    for (int s = 0; s < SESSIONS; s++) ack_now(s, model.nsq[s]);
    settle(0);
    if (int'(cells_avail) != CELLS) fail($sformatf("cells_avail %0d after the pool test", cells_avail));
    refill_verify();
  endtask

  // DR-18: ACK of the last segment at every cycle offset around the next commit
  task automatic run_dr18();
    configure(1);
    fixed_timing = 1;
    for (int d = -8; d <= 8; d++) begin
      int s = (d + 8) % SESSIONS;
      int unsigned seq_a;
      rtx_frame f;
      write_now(s, urange(1, 200), 1);
      wait_writer();
      wait_cycles(READ_DELAY);
      seq_a = model.live_segs[s][model.live_segs[s].size()-1].seq;
      write_now(s, cap_len(urange(300, 1460)), 1);
      while (streaming == null) next_cycle();
      f = streaming;
      schedule(f.end_cyc + d, ACT_ACK, s, f.seq);
      while (actions.size() > 0 || !writer_idle()) next_cycle();
      if (f.end_cyc < 0) fail("DR-18 frame end not recorded");
      wait_cycles(READ_DELAY);
      read_expect(s, f.seq + $urandom % f.len, 1);
      read_expect(s, seq_a, 0);
      ack_now(s, model.nsq[s]);
      settle(0);
      if (int'(cells_avail) != CELLS) fail($sformatf("ACK at offset %0d from the commit: cells_avail %0d", d, cells_avail));
    end
    refill_verify();
  endtask

  // DR-20: a held read while its segment is acknowledged or released
  task automatic held_read(int mode);
    int s = 1 % SESSIONS;
    int other = 2 % SESSIONS;
    rtx_seg seg;
    rtx_seg third;
    int pinned_cells;
    write_now(s, cap_len(urange(65, 700)), 1);
    write_now(s, cap_len(urange(900, 1448)), 1);
    write_now(s, cap_len(urange(1, 500)), 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    seg = model.live_segs[s][1];
    third = model.live_segs[s][2];
    hold_ready = 1;
    next_cycle();
    wait_req_ready();
    drive_request(s, seg.seq + 7);
    while (rd_state == RD_WAIT) next_cycle();
    if (!rd_found || rd_seg != seg) fail("DR-20 read did not find its segment");
    if (mode >= 2) abort_at = 1;
    wait_cycles(10);
    if (rr_stale) fail("rr_stale high before the ACK");
    next_cycle();
    if (mode % 2 == 0) drive_ack(s, seg.seq + seg.len);
    else drive_release(s);
    wait_cycles(4);
    if (!rr_stale) fail("rr_stale low after the update");
    if (mode % 2 == 1) begin
      drive_ack(s, model.una[s]);
      model.closed[s] = 0;
    end
    // The walker stops at the pinned segment, and after a release the newer one waits behind it
    wait_cycles(200);
    pinned_cells = seg.cells;
    if (mode % 2 == 1) pinned_cells += third.cells;
    if (CELLS - int'(cells_avail) != model.cells_claimed + pinned_cells)
      fail($sformatf("held read: cells_avail %0d, expected %0d with the segment pinned", cells_avail, CELLS - model.cells_claimed - pinned_cells));
    while (int'(cells_avail) > 0) begin
      int c = int'(cells_avail) > FILL_CELLS ? FILL_CELLS : int'(cells_avail);
      if (!can_reserve(other, 64 * c)) break;
      reserve_frame(other, 64 * c, 1, 0, 0);
      wait_writer();
    end
    wait_cycles(READ_DELAY);
    if (mode < 2) begin
      hold_ready = 0;
      ready_pct = 50;
      wait_read();
      if (rd_word != (seg.len + 31) / 32) fail("held read ended early");
    end else begin
      ready_pct = 100;
      hold_ready = 0;
      wait_read();
      if (!rd_aborted && rd_word != 1) fail("held read was not aborted after one word");
      wait_cycles(4);
    end
    if (!rr_stale) fail("rr_stale fell before the next request");
    foreach (model.live_segs[other][i]) read_expect(other, model.live_segs[other][i].seq, 1);
    ack_now(other, model.nsq[other]);
    ack_now(s, model.nsq[s]);
    settle(0);
    if (int'(cells_avail) != CELLS) fail($sformatf("held read mode %0d: cells_avail %0d after the read", mode, cells_avail));
  endtask

  task automatic run_dr20();
    configure(1);
    fixed_timing = 1;
    for (int mode = 0; mode < 4; mode++) held_read(mode);
    refill_verify();
  endtask

  // DR-21: every way a resend ends gives its pin back. Endings: 0 sent whole after an ACK
  // covered it, 1 dropped at the final choice (stale, aborted before its first word), 2 dropped
  // at a release, 3 ended early with tuser (aborted partway, not stale), 4 a hint with no request.
  task automatic resend_end(int ending);
    int s = 1 % SESSIONS;
    rtx_seg seg;
    rtx_seg third;
    int pinned_cells = 0;
    int words;
    write_now(s, cap_len(urange(65, 700)), 1);
    write_now(s, cap_len(urange(700, 1448)), 1);
    write_now(s, cap_len(urange(1, 500)), 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    seg = model.live_segs[s][1];
    third = model.live_segs[s][2];
    words = (seg.len + 31) / 32;
    hold_ready = 1;
    next_cycle();
    wait_req_ready();
    if (ending == 4) begin
      drive_hint(s, seg.seq + 3);
    end else begin
      drive_request(s, seg.seq + 3);
      while (rd_state == RD_WAIT) next_cycle();
      if (!rd_found || rd_seg != seg) fail($sformatf("DR-21 ending %0d: read did not find its segment", ending));
      pinned_cells = seg.cells;
    end
    wait_cycles(6);
    next_cycle();
    case (ending)
      0, 1, 4: drive_ack(s, seg.seq + seg.len);
      2: begin
        drive_release(s);
        pinned_cells += third.cells;
      end
      default: ;
    endcase
    if (ending == 2) begin
      next_cycle();
      drive_ack(s, model.una[s]);
      model.closed[s] = 0;
    end
    wait_cycles(200);
    if (ending == 3) pinned_cells = 0;
    if (ending != 3 && CELLS - int'(cells_avail) != model.cells_claimed + pinned_cells)
      fail($sformatf("DR-21 ending %0d: cells_avail %0d while pinned, expected %0d", ending, cells_avail,
                     CELLS - model.cells_claimed - pinned_cells));
    if (ending <= 2 && !rr_stale) fail($sformatf("DR-21 ending %0d: rr_stale low after the update", ending));
    case (ending)
      0: begin
        hold_ready = 0;
        ready_pct = 60;
        wait_read();
        if (rd_word != words) fail("DR-21 resend was not sent whole");
      end
      1, 2: begin
        abort_at = 0;
        hold_ready = 0;
        wait_read();
        if (!rd_aborted && rd_word != 0) fail($sformatf("DR-21 ending %0d: read delivered %0d words before the drop", ending, rd_word));
        wait_cycles(4);
      end
      3: begin
        int stop = words > 1 ? urange(1, words - 1) : 0;
        abort_at = stop;
        hold_ready = 0;
        ready_pct = 100;
        wait_read();
        wait_cycles(4);
        if (rd_word != stop) fail($sformatf("DR-21 early end after %0d words, expected %0d", rd_word, stop));
      end
      default: hold_ready = 0;
    endcase
    ack_now(s, model.nsq[s]);
    settle(0);
    if (int'(cells_avail) != CELLS) fail($sformatf("DR-21 ending %0d: cells_avail %0d at the end, expected %0d", ending, cells_avail, CELLS));
  endtask

  task automatic run_dr21();
    configure(1);
    fixed_timing = 1;
    for (int round = 0; round < 2; round++) for (int ending = 0; ending < 5; ending++) resend_end(ending);
    refill_verify();
  endtask

  // Same-cycle cases: commit into the row a lookup reads, walker freeing the row a lookup picked
  task automatic run_same();
    int o = 1 % SESSIONS;
    configure(1);
    fixed_timing = 1;
    foreach (row_fill[k]) begin
      int entries = row_fill[k];
      if (entries + 6 > CELLS) continue;
      $display("commit as entry %0d of its row while a lookup reads the row", entries);
      for (int d = -4; d <= 6; d++) begin
        rtx_frame f;
        rtx_seg old;
        for (int i = 0; i < entries - 1; i++) write_now(0, urange(1, 64), 1);
        wait_writer();
        wait_cycles(READ_DELAY);
        old = model.live_segs[0][model.live_segs[0].size() / 2];
        write_now(0, urange(65, 300), 1);
        while (streaming == null) next_cycle();
        f = streaming;
        wait_req_ready();
        if (f.end_cyc + d <= cyc) begin
          fail("same-cycle case scheduled too late");
        end else begin
          schedule(f.end_cyc + d, ACT_REQ, 0, (d % 2 == 0) ? old.seq : f.seq);
          if (d > -3) schedule(f.end_cyc + d - 2, ACT_HINT, 0, (d % 2 == 0) ? old.seq : f.seq);
        end
        while (actions.size() > 0 || !writer_idle()) next_cycle();
        wait_read();
        if (d % 2 == 0 && !rd_found) fail($sformatf("lookup %0d cycles from a commit missed an older segment", d));
        if (d % 2 != 0 && d <= 0 && rd_found) fail($sformatf("lookup %0d cycles before the commit saw the segment", -d));
        wait_cycles(READ_DELAY);
        read_expect(0, f.seq, 1);
        ack_now(0, model.nsq[0]);
        settle(0);
      end
    end
    // Walker frees a full row while a lookup picks it, and another session takes the row
    for (int d = -12; d <= 6; d++) begin
      rtx_seg target;
      longint ack_at;
      int row = CELLS >= 32 ? GROUP_SEGS : CELLS / 2;
      for (int i = 0; i < row + 1; i++) write_now(0, urange(1, 64), 1);
      wait_writer();
      wait_cycles(READ_DELAY);
      target = model.live_segs[0][row/2];
      wait_req_ready();
      ack_at = cyc + 16;
      schedule(ack_at, ACT_ACK, 0, model.live_segs[0][row-1].seq + model.live_segs[0][row-1].len);
      schedule(ack_at + d, ACT_REQ, 0, target.seq + target.len / 2);
      for (int i = 0; i < 3; i++) write_now(o, urange(1, 64), 1);
      while (actions.size() > 0) next_cycle();
      wait_writer();
      wait_read();
      if (d >= 2 && rd_found) fail($sformatf("lookup %0d cycles after the ACK found a retired segment", d));
      $display("lookup %0d cycles from the ACK that frees its row: found %0d", d, rd_found);
      wait_cycles(READ_DELAY);
      foreach (model.live_segs[o][i]) read_expect(o, model.live_segs[o][i].seq, 1);
      ack_now(0, model.nsq[0]);
      ack_now(o, model.nsq[o]);
      settle(0);
    end

    // A hint's result is checked again against snd_una and the generation
    for (int k = 0; k < 2; k++) begin
      rtx_seg target;
      longint at;
      write_now(0, urange(1, 200), 1);
      write_now(0, urange(1, 200), 1);
      wait_writer();
      wait_cycles(READ_DELAY);
      target = model.live_segs[0][0];
      next_cycle();
      wait_req_ready();
      at = cyc + 2;
      schedule(at, ACT_HINT, 0, target.seq);
      schedule(at + 1, k == 0 ? ACT_ACK : ACT_RELEASE, 0, target.seq + target.len);
      schedule(at + 3, ACT_REQ, 0, target.seq);
      while (actions.size() > 0) next_cycle();
      wait_read();
      if (rd_found) fail($sformatf("hinted read found a segment %s two cycles before the request", k == 0 ? "acknowledged" : "released"));
      if (k == 1) begin
        next_cycle();
        drive_ack(0, model.una[0]);
        model.closed[0] = 0;
      end
      ack_now(0, model.nsq[0]);
      settle(0);
    end
    refill_verify();
  endtask

  // DR-15: response latency against the number of segments in flight
  task automatic timed_read(int s, int unsigned x, bit hint, output int rsp_lat, output int data_lat);
    wait_req_ready();
    wait_cycles(4);
    if (hint) begin
      drive_hint(s, x);
      next_cycle();
    end
    drive_request(s, x);
    wait_read();
    rsp_lat = last_rsp_lat;
    data_lat = rd_found ? last_data_lat : -1;
  endtask

  task automatic run_dr15();
    int n = (CELLS - 8) / 23 < 30 ? (CELLS - 8) / 23 : 30;
    int base_rsp;
    int base_data;
    int rsp;
    int data;
    int ack_past = (n * 2) / 3;
    configure(1);
    fixed_timing = 1;
    ready_pct = 100;
    for (int i = 0; i < n; i++) write_now(0, 1448, 1);
    wait_writer();
    wait_cycles(READ_DELAY);
    timed_read(0, model.live_segs[0][0].seq + 100, 0, base_rsp, base_data);
    $display("DR-15 segment 1 of %0d, 1448 bytes: response %0d, first word %0d", n, base_rsp, base_data);
    ack_now(0, model.live_segs[0][ack_past-1].seq + 1448);
    next_cycle();
    drive_request(0, model.live_segs[0][0].seq + 3);
    wait_read();
    rsp = last_rsp_lat;
    data = rd_found ? last_data_lat : -1;
    $display("DR-15 segment %0d after the ACK, in the ACK's next cycle: response %0d, first word %0d", ack_past + 1, rsp, data);
    if (!rd_found) fail("DR-15 hole at snd_una not found");
    if (rsp > base_rsp + 1) fail($sformatf("DR-15 response %0d at snd_una during the retirement, %0d for segment 1", rsp, base_rsp));
    for (int k = 0; k < model.live_segs[0].size(); k += (model.live_segs[0].size() > 3 ? model.live_segs[0].size() / 3 : 1)) begin
      timed_read(0, model.live_segs[0][k].seq + 1000, k % 2, rsp, data);
      $display("DR-15 segment %0d of %0d%s: response %0d, first word %0d", ack_past + 1 + k, n, k % 2 ? " with a hint" : "",
               rsp, data);
      if (k % 2 == 0 && (rsp > base_rsp + 1 || rsp < base_rsp - 1)) fail($sformatf("DR-15 response %0d, %0d for segment 1", rsp, base_rsp));
    end
    timed_read(0, model.nsq[0] + 50000, 0, rsp, data);
    $display("DR-15 far above the stored data: response %0d", rsp);

    // A hint given again for the same lookup while the first one's reads are
    // done, as the ACK hint and the scheduler's hint of the same head can be,
    // must not start the reads again
    begin
      rtx_seg last = model.live_segs[0][model.live_segs[0].size() - 1];
      int done_rsp;
      int again_rsp;
      wait_req_ready();
      wait_cycles(4);
      drive_hint(0, last.seq + 1);
      wait_cycles(8);
      drive_request(0, last.seq + 1);
      wait_read();
      done_rsp = last_rsp_lat;
      wait_req_ready();
      wait_cycles(4);
      drive_hint(0, last.seq + 2);
      wait_cycles(7);
      drive_hint(0, last.seq + 2);
      next_cycle();
      drive_request(0, last.seq + 2);
      wait_read();
      again_rsp = last_rsp_lat;
      $display("DR-15 hint done 8 cycles before the request: response %0d, the same hint again a cycle before it: %0d",
               done_rsp, again_rsp);
      if (!rd_found) fail("DR-15 repeated hint: segment not found");
      if (again_rsp > done_rsp)
        fail($sformatf("DR-15 a repeated hint started the lookup again: response %0d against %0d", again_rsp, done_rsp));
    end
    ack_now(0, model.nsq[0]);
    settle(0);

    // Four-byte segments: one stored against 256 stored
    if (CELLS >= SESSION_ENTRIES) begin
      int single_rsp;
      int many_rsp;
      int other = 1 % SESSIONS;
      write_now(other, 4, 1);
      wait_writer();
      wait_cycles(READ_DELAY);
      timed_read(other, model.live_segs[other][0].seq + 2, 0, single_rsp, data);
      $display("DR-15 segment 1 of 1, 4 bytes: response %0d, first word %0d", single_rsp, data);
      ack_now(other, model.nsq[other]);
      settle(0);
      for (int i = 0; i < SESSION_ENTRIES; i++) write_now(0, 4, 1);
      wait_writer();
      wait_cycles(READ_DELAY);
      if (model.live_segs[0].size() != SESSION_ENTRIES) fail($sformatf("%0d segments stored, expected %0d", model.live_segs[0].size(), SESSION_ENTRIES));
      foreach (dr15_probe[k]) begin
        timed_read(0, model.live_segs[0][dr15_probe[k]-1].seq + 1, 0, many_rsp, data);
        $display("DR-15 segment %0d of %0d, 4 bytes: response %0d, first word %0d", dr15_probe[k], SESSION_ENTRIES, many_rsp, data);
        if (many_rsp > single_rsp + 1 || many_rsp < single_rsp - 1)
          fail($sformatf("DR-15 response %0d for segment %0d of 256, %0d for 1 of 1", many_rsp, dr15_probe[k], single_rsp));
      end
      ack_now(0, model.nsq[0]);
      settle(0);
    end
    refill_verify();
  endtask

  // Sixteen groups per session, seen through cells_room
  task automatic run_groups();
    int count = 0;
    int guard = 0;
    configure(2);
    fixed_timing = 1;
    while (room_of(0) > 0 && guard < 2 * SESSION_ENTRIES && errors == 0) begin
      if (count == SESSION_ENTRIES - 1) begin
        // One frame reserved and not ended takes the last entry
        reserve_frame(0, 4, 1, 0, 1);
        next_cycle();
        if (room_of(0) != 0) fail($sformatf("room %0d with one entry left and one frame reserved", room_of(0)));
        wait_writer();
        wait_cycles(3);
        if (room_of(0) == 0) fail("room still zero after the reservation was returned");
      end
      write_now(0, 4, 1);
      wait_writer();
      count++;
      guard++;
      next_cycle();
    end
    if (count != SESSION_ENTRIES) fail($sformatf("session took %0d segments before its room fell to zero, expected %0d", count, SESSION_ENTRIES));
    settle(0);
    ack_now(0, model.live_segs[0][GROUP_SEGS-2].seq + 4);
    settle(0);
    if (room_of(0) != 0) fail("room came back while the oldest row still holds a live segment");
    ack_now(0, model.live_segs[0][0].seq + 4);
    settle(0);
    if (room_of(0) == 0) fail("room still zero after the oldest row was retired");
    count = 0;
    while (room_of(0) > 0 && count < 2 * GROUP_SEGS && errors == 0) begin
      write_now(0, 4, 1);
      wait_writer();
      next_cycle();
      count++;
    end
    if (count != GROUP_SEGS) fail($sformatf("%0d segments fit after one row was retired, expected %0d", count, GROUP_SEGS));
    wait_cycles(READ_DELAY);
    for (int i = 0; i < model.live_segs[0].size(); i += 7) read_expect(0, model.live_segs[0][i].seq, 1);
    ack_now(0, model.nsq[0]);
    settle(0);
    refill_verify();
  endtask

  // A ring of 16 old-generation rows, then commits of the new generation. The frames are reserved
  // before the release and start after it, so they commit in the new generation and need a row.
  task automatic run_ring();
    int s = 0;
    int o = 1 % SESSIONS;
    configure(2);
    fixed_timing = 1;
    for (int round = 0; round < 2; round++) begin
      int frames = round == 0 ? 1 : 2;
      int taken = round == 0 ? 1 : 2 + model.cells_for(100);
      int need;
      int avail_before;
      rtx_seg first;
      rtx_frame f;
      need = (GROUP_SEGS - 1) * GROUP_SEGS + 1 - model.entries_used(s);
      for (int i = 0; i < need; i++) write_now(s, (round == 1 && i == 0) ? cap_len(700) : 4, 1);
      wait_writer();
      if (model.groups[s].size() != GROUP_SEGS || model.groups[s][GROUP_SEGS-1].count != 1)
        fail($sformatf("ring not filled: %0d rows", model.groups[s].size()));
      wait_cycles(READ_DELAY);
      first = model.live_segs[s][0];
      $display("round %0d: %0d rows, %0d live segments, %0d frames reserved before the release", round, model.groups[s].size(),
               model.live_segs[s].size(), frames);

      // In the second round a read pins the oldest segment, which spans several cells, so the walker
      // cannot free a row for a while
      if (round == 1) begin
        hold_ready = 1;
        next_cycle();
        wait_req_ready();
        drive_request(s, first.seq);
        while (rd_state == RD_WAIT) next_cycle();
        if (!rd_found) fail("read of the oldest segment found nothing");
      end

      next_cycle();
      avail_before = int'(cells_avail);
      for (int k = 0; k < frames; k++) begin
        if (k > 0) next_cycle();
        if (!can_reserve(s, 4)) fail($sformatf("session %0d refused a frame with %0d entries used", s, model.entries_used(s)));
        reserve_frame(s, 4, 1, 0, 0);
      end
      drive_release(s);
      next_cycle();
      drive_ack(s, model.una[s]);
      model.closed[s] = 0;
      if (round == 1) begin
        next_cycle();
        reserve_frame(o, 100, 1, 0, 0);
      end
      while (queued.size() > 0 || streaming == null) next_cycle();
      f = streaming;
      while (f.end_cyc < 0) next_cycle();
      // Fewer than 16 old cells back at the frame's end: no row of the ring was free for its commit
      if (int'(cells_avail) - avail_before + taken >= GROUP_SEGS)
        fail($sformatf("walker freed %0d cells before the commit, the ring was no longer full", int'(cells_avail) - avail_before + taken));
      if (round == 1) begin
        wait_cycles(300);
        if (int'(cells_avail) != avail_before - taken)
          fail($sformatf("cells_avail %0d while the oldest segment is pinned, expected %0d", cells_avail, avail_before - taken));
        hold_ready = 0;
        ready_pct = 100;
        wait_read();
      end
      wait_writer();
      settle(0);
      wait_cycles(READ_DELAY);
      foreach (model.live_segs[s][i]) read_expect(s, model.live_segs[s][i].seq, 1);
      foreach (model.live_segs[o][i]) read_expect(o, model.live_segs[o][i].seq + 50, 1);
      read_expect(s, first.seq, 0);
      if (model.groups[s].size() != 1) fail($sformatf("%0d groups after the release, expected 1", model.groups[s].size()));
      ack_now(s, model.nsq[s]);
      ack_now(o, model.nsq[o]);
      settle(0);
    end
    refill_verify();
  endtask

  initial begin
    int seed = 1;
    int cycles = 20000;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    trace = $test$plusargs("trace");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    test_name = $sformatf("rtx_buf_%s_s%0d_c%0d", test, SESSIONS, CELLS);
    if (test == "random" || test == "rsmall") cycle_limit = cycles + 200000;
    else cycle_limit = 300000;
    init_done = 0;
    clear_inputs();
    rr_data_ready = 0;
    scfg_session = '0;
    scfg_data = '0;
    rsv_session = '0;
    rsv_len = '0;
    rsv_rel_session = '0;
    rsv_rel_len = '0;
    cw_start_session = '0;
    cw_start_seq = '0;
    cw_start_len = '0;
    cw_word_data = '0;
    cw_end_commit = 0;
    cw_end_sum = '0;
    rbu_session = '0;
    rbu_op = '0;
    rbu_seq = '0;
    lk_session = '0;
    lk_seq = '0;
    rr_req_session = '0;
    rr_req_seq = '0;
    for (int s = 0; s < SESSIONS; s++) reopen_at[s] = 0;
    wait_cycles(5);
    rst = 0;

    // The session table's init sequence runs one session a cycle
    wait_cycles(SESSIONS + 2);
    init_done = 1;
    begin
      int guard = 0;
      while (!(int'(cells_avail) == CELLS && rr_req_ready) && guard < 4 * CELLS + 1000) begin
        next_cycle();
        guard++;
      end
      if (int'(cells_avail) != CELLS || !rr_req_ready) fail($sformatf("not ready after init: cells_avail %0d", cells_avail));
    end

    case (test)
      "random": run_random(cycles);
      "rsmall": begin
        small_frames = 1;
        run_random(cycles);
      end
      "dr2": run_dr2();
      "dr4": run_dr4();
      "dr15": run_dr15();
      "dr16": run_dr16();
      "dr17": run_dr17();
      "dr18": run_dr18();
      "dr20": run_dr20();
      "dr21": run_dr21();
      "same": run_same();
      "groups": run_groups();
      "ring": run_ring();
      default: fail($sformatf("unknown test %s", test));
    endcase
    wait_cycles(4);
    result_shown = 1;
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("errors %0d", errors);
      $display("FAIL %s: %s", test_name, first_error);
      $fatal(1);
    end
  end

  // A checker assertion stops the run before the result line
  final begin
    if (!result_shown) $display("FAIL %s: stopped at cycle %0d without a result", test_name, cyc);
  end

  // Every request is taken in its cycle
  always @(posedge clk) begin
    if (rr_req_valid && !rr_req_ready) fail("read request not taken");
  end

endmodule
