// Fast path directed cases: credit around a write-back, session release, and a
// decision after a commit
`timescale 1ns / 1ps

module otoe_fp_wb_tb;
  parameter int SESSIONS = 8;
  parameter int CELLS = 256;
  parameter int TEMPLATES = 8;

`include "otoe_defs.vh"

  localparam int SID_W = $clog2(SESSIONS);
  localparam int TPL_W = $clog2(TEMPLATES);
  localparam int CCNT_W = $clog2(CELLS) + 1;

  // Session table timing: an outcome taken at A in cycle c is in W at c + 6, where
  // rel_* pulses, and the credit mirror shows it at c + 7
  localparam int A_TO_W = 6;

  // Templates of the cases
  localparam int TPL_A = 0;
  localparam int TPL_P = 1;
  localparam int TPL_LONG = 2;
  localparam int TPL_LATE = 3;
  localparam int LEN_A = 40;
  localparam int LEN_P = 64;
  localparam int LEN_LONG = 128;
  localparam int LEN_LATE = 48;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic init_done = 1'b0;

  logic s_trig_valid = 1'b0;
  logic [SID_W-1:0] s_trig_session = '0;
  logic [TPL_W-1:0] s_trig_template = '0;
  logic s_trig_accept;
  logic [3:0] s_trig_reason;
  logic [3:0] s_trig_tag;
  logic s_late_valid = 1'b0;
  logic [3:0] s_late_tag = '0;
  logic [1:0] s_late_index = '0;
  logic [63:0] s_late_data = '0;
  logic s_decide_valid = 1'b0;
  logic [3:0] s_decide_tag = '0;
  logic s_decide_commit = 1'b0;
  logic m_outcome_valid;
  logic [3:0] m_outcome_tag;
  logic [3:0] m_outcome_status;
  logic [31:0] m_outcome_seq;
  logic [SID_W-1:0] m_outcome_session;
  logic [63:0] m_axis_tx_tdata;
  logic [7:0] m_axis_tx_tkeep;
  logic m_axis_tx_tvalid;
  logic m_axis_tx_tready = 1'b1;
  logic m_axis_tx_tlast;
  logic m_axis_tx_tuser;
  logic [47:0] cfg_port_mac = 48'h020000000001;
  logic [31:0] cfg_port_ip = 32'h0a000001;
  logic cfg_vlan_en = 1'b0;
  logic [11:0] cfg_vlan_id = '0;
  logic [2:0] cfg_vlan_pcp = '0;
  logic scfg_valid = 1'b0;
  logic [SID_W-1:0] scfg_session = '0;
  logic [SCFG_W-1:0] scfg_data = '0;
  logic tw_valid = 1'b0;
  logic [TPL_W-1:0] tw_template = '0;
  logic [1:0] tw_word = '0;
  logic [255:0] tw_data = '0;
  logic td_valid = 1'b0;
  logic [TPL_W-1:0] td_template = '0;
  logic [TDESC_W-1:0] td_data = '0;
  logic tpl_busy;
  logic hs_wr_valid = 1'b0;
  logic [SID_W-1:0] hs_wr_session = '0;
  logic [HS_W-1:0] hs_wr_data = '0;
  logic [31:0] ts_now = 32'd1000;
  logic [SESSIONS-1:0] mir_est = '0;
  logic [SESSIONS*CREDIT_W-1:0] mir_credit = '0;
  logic [SESSIONS*16-1:0] mir_mss = '0;
  logic [SESSIONS-1:0] mir_cwnd_lim = '0;
  logic rel_valid = 1'b0;
  logic [SID_W-1:0] rel_session = '0;
  logic [LEN_W-1:0] rel_len = '0;
  logic srel_valid = 1'b0;
  logic [SID_W-1:0] srel_session = '0;
  logic [SESSIONS-1:0] tb_ok = '1;
  logic tb_take_valid;
  logic [SID_W-1:0] tb_take_session;
  logic [SESSIONS-1:0] sess_busy;
  logic [CCNT_W-1:0] cells_avail = CCNT_W'(CELLS);
  logic [SESSIONS*CCNT_W-1:0] cells_room = {SESSIONS{CCNT_W'(CELLS / 2)}};
  logic rsv_valid;
  logic [SID_W-1:0] rsv_session;
  logic [LEN_W-1:0] rsv_len;
  logic rsv_rel_valid;
  logic [SID_W-1:0] rsv_rel_session;
  logic [LEN_W-1:0] rsv_rel_len;
  logic hr_valid = 1'b0;
  logic [SID_W-1:0] hr_session = '0;
  logic [LEN_W-1:0] hr_len = '0;
  logic hr_grant;
  logic [REASON_W-1:0] hr_reason;
  logic hrel_valid = 1'b0;
  logic [SID_W-1:0] hrel_session = '0;
  logic [LEN_W-1:0] hrel_len = '0;
  logic [SID_W-1:0] nsq_rd_session;
  logic [SEQ_W-1:0] nsq_rd_seq = 32'h10000;
  logic nsq_adv_valid;
  logic [SID_W-1:0] nsq_adv_session;
  logic [LEN_W-1:0] nsq_adv_len;
  logic nsq_adv_fp;
  logic proj_adj_valid;
  logic proj_adj_sub;
  logic [SID_W-1:0] proj_adj_session;
  logic [LEN_W-1:0] proj_adj_len;
  logic bf_valid = 1'b0;
  logic bf_take;
  logic [TXK_W-1:0] bf_kind = '0;
  logic bf_raw = 1'b0;
  logic [SID_W-1:0] bf_session = '0;
  logic [SEQ_W-1:0] bf_seq = '0;
  logic [LEN_W-1:0] bf_len = '0;
  logic [LEN_W-1:0] bf_rel = '0;
  logic [SEQ_W-1:0] bf_ack = '0;
  logic [TS_W-1:0] bf_tsval = '0;
  logic [TS_W-1:0] bf_tsecr = '0;
  logic bf_fin = 1'b0;
  logic [15:0] bf_win = '0;
  logic bf_pure = 1'b0;
  logic bf_drop;
  logic bf_withdraw = 1'b0;
  logic tx_end;
  logic bf_store = 1'b0;
  logic [6:0] bf_pay_off = '0;
  logic bf_lead_ok = 1'b0;
  logic [63:0] bf_lead_data = '0;
  logic bf_lead;
  logic bf_beat_valid = 1'b0;
  logic bf_beat_ready;
  logic [63:0] bf_beat_data = '0;
  logic [7:0] bf_beat_keep = '0;
  logic bf_beat_last = 1'b0;
  logic cw_start_valid;
  logic [SID_W-1:0] cw_start_session;
  logic [SEQ_W-1:0] cw_start_seq;
  logic [LEN_W-1:0] cw_start_len;
  logic cw_word_valid;
  logic [WORD256_W-1:0] cw_word_data;
  logic cw_end_valid;
  logic cw_end_commit;
  logic [15:0] cw_end_sum;
  logic txo_valid;
  logic txo_ready = 1'b1;
  logic [SID_W-1:0] txo_session;
  logic [TXE_W-1:0] txo_data;
  logic [CNT_FP_W-1:0] cnt_fp;

  otoe_fast_path #(
      .SESSIONS (SESSIONS),
      .CELLS    (CELLS),
      .TEMPLATES(TEMPLATES)
  ) dut (
      .*
  );

  always #1 clk = ~clk;

  // Run state
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  string first_error = "";
  byte unsigned tpl_bytes[TEMPLATES][128];

  task automatic fail(input string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
  endtask

  // Pipeline stand-in: outcomes in, release and mirror out
  longint txo_cyc = -1;
  int txo_kind;
  int txo_sess;
  int txo_rel;
  longint wb_cyc[$];
  int wb_sess[$];
  int wb_rel[$];
  int wb_sent[$];

  // MAC monitor
  bit in_frame = 0;
  byte unsigned frame_bytes[$];
  byte unsigned last_frame[$];
  bit last_user;
  longint last_end = -1;
  longint first_pres = -1;

  // Outcomes, cell releases and counters
  typedef struct {
    longint cyc;
    int tag;
    int status;
    longint seq;
  } out_t;
  out_t outs[$];
  longint out_cyc = -1;
  int out_status;
  longint out_seq;
  longint cell_rel_cyc = -1;
  int cell_rel_sess;
  int cell_rel_len;
  int stale_late = 0;
  int stale_dec = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (txo_valid && txo_ready) begin
        txo_cyc = cycle;
        txo_kind = int'(txo_data[TXE_KIND+:TXK_W]);
        txo_sess = int'(txo_session);
        txo_rel = int'(txo_data[TXE_REL+:LEN_W]);
        wb_cyc.push_back(cycle + A_TO_W);
        wb_sess.push_back(txo_sess);
        wb_rel.push_back(txo_rel);
        wb_sent.push_back(txo_kind == TXK_DATA ? int'(txo_data[TXE_LEN+:LEN_W]) : 0);
        if ($test$plusargs("trace"))
          $display("@%0d txo s%0d kind %0d len %0d rel %0d", cycle, txo_sess, txo_kind,
                   txo_data[TXE_LEN+:LEN_W], txo_rel);
      end
      if (m_axis_tx_tvalid && !in_frame && first_pres < 0) first_pres = cycle;
      if (m_axis_tx_tvalid && m_axis_tx_tready) begin
        for (int j = 0; j < 8; j++) if (m_axis_tx_tkeep[j]) frame_bytes.push_back(m_axis_tx_tdata[j*8+:8]);
        in_frame = !m_axis_tx_tlast;
        if (m_axis_tx_tlast) begin
          last_frame = frame_bytes;
          last_user = m_axis_tx_tuser;
          last_end = cycle;
          frame_bytes.delete();
        end
      end
      if (m_outcome_valid)
        outs.push_back('{cycle, int'(m_outcome_tag), int'(m_outcome_status), longint'(m_outcome_seq)});
      if (rsv_rel_valid) begin
        cell_rel_cyc = cycle;
        cell_rel_sess = int'(rsv_rel_session);
        cell_rel_len = int'(rsv_rel_len);
      end
      if (cnt_fp[CNT_FP_STALE_TAG]) stale_late++;
      if (cnt_fp[8]) stale_dec++;
    end
    cycle++;
  end

  // W pulses rel_* and the credit mirror follows a cycle later
  always @(negedge clk) begin
    rel_valid <= 1'b0;
    for (int j = 0; j < wb_cyc.size(); j++) begin
      if (wb_cyc[j] == cycle) begin
        rel_valid <= wb_rel[j] != 0;
        rel_session <= SID_W'(wb_sess[j]);
        rel_len <= LEN_W'(wb_rel[j]);
      end
      if (wb_cyc[j] + 1 == cycle) begin
        int s;
        s = wb_sess[j];
        mir_credit[s*CREDIT_W+:CREDIT_W] <= mir_credit[s*CREDIT_W+:CREDIT_W] - CREDIT_W'(wb_sent[j]);
        wb_cyc.delete(j);
        wb_sess.delete(j);
        wb_rel.delete(j);
        wb_sent.delete(j);
        break;
      end
    end
  end

  // Stimulus helpers, all driven at the falling edge
  task automatic next();
    @(negedge clk);
  endtask

  task automatic wait_cycle(input longint c);
    while (cycle < c) @(negedge clk);
  endtask

  task automatic write_template(input int t, input int len, input bit late_en, input int late_off,
                                input int late_w);
    logic [TDESC_W-1:0] d;
    for (int j = 0; j < 128; j++) tpl_bytes[t][j] = byte'($urandom);
    d = '0;
    d[TD_LEN+:8] = 8'(len);
    d[TD_LATE+TD_LATE_EN] = late_en;
    d[TD_LATE+TD_LATE_OFF+:7] = 7'(late_off);
    d[TD_LATE+TD_LATE_WIDTH+:4] = 4'(late_w);
    for (int i = 1; i < 4; i++) d[TD_LATE+i*TD_LATE_W+TD_LATE_WIDTH+:4] = 4'd1;
    if (late_en) begin
      d[TD_COMP_EN] = 1'b1;
      d[TD_COMP_OFF+:7] = 7'(len - 2);
    end
    next();
    td_valid <= 1'b1;
    td_template <= TPL_W'(t);
    td_data <= d;
    next();
    td_valid <= 1'b0;
    for (int w = 0; w < 4; w++) begin
      while (tpl_busy) next();
      for (int j = 0; j < 32; j++) tw_data[j*8+:8] <= tpl_bytes[t][w*32+j];
      tw_valid <= 1'b1;
      tw_template <= TPL_W'(t);
      tw_word <= 2'(w);
      next();
      tw_valid <= 1'b0;
      repeat (4) next();
    end
    while (tpl_busy) next();
    d[TD_VALID] = 1'b1;
    td_valid <= 1'b1;
    td_data <= d;
    next();
    td_valid <= 1'b0;
    while (!dut.tpl_valid[t]) next();
  endtask

  // Trigger in this cycle. Returns the accept, reason and tag seen in the cycle.
  task automatic trigger(input int s, input int t, output bit acc, output int reason,
                         output int tag);
    s_trig_valid <= 1'b1;
    s_trig_session <= SID_W'(s);
    s_trig_template <= TPL_W'(t);
    #0.5;
    acc = s_trig_accept;
    reason = int'(s_trig_reason);
    tag = int'(s_trig_tag);
    next();
    s_trig_valid <= 1'b0;
  endtask

  task automatic decide(input int tag, input bit commit);
    s_decide_valid <= 1'b1;
    s_decide_tag <= 4'(tag);
    s_decide_commit <= commit;
    next();
    s_decide_valid <= 1'b0;
  endtask

  task automatic late(input int tag, input int index, input logic [63:0] data);
    s_late_valid <= 1'b1;
    s_late_tag <= 4'(tag);
    s_late_index <= 2'(index);
    s_late_data <= data;
    next();
    s_late_valid <= 1'b0;
  endtask

  // Waits for the outcome of a tag given since a cycle, and returns in the cycle after it
  task automatic wait_outcome(input int tag, input longint since, input int status,
                              input string what);
    int n = 0;
    bit found = 0;
    while (!found && n < 400) begin
      foreach (outs[j]) begin
        if (outs[j].tag == tag && outs[j].cyc >= since) begin
          found = 1;
          out_cyc = outs[j].cyc;
          out_status = outs[j].status;
          out_seq = outs[j].seq;
        end
      end
      if (!found) begin
        next();
        n++;
      end
    end
    checks++;
    if (!found) fail($sformatf("%s: no outcome for tag %0d", what, tag));
    else if (out_status != status)
      fail($sformatf("%s: outcome status %0d, expected %0d", what, out_status, status));
  endtask

  task automatic quiet(input int n);
    repeat (n) next();
  endtask

  // Credit case
  // Frame A of session s goes out, committed or aborted on the wire. A probe trigger
  // of template P is sent d cycles after A's write-back. The expected answer is from
  // the sequence space the session has left: the window less every accepted byte that
  // was not aborted, where an aborted frame's bytes return in the cycle after its
  // release pulse.
  task automatic credit_case(input int s, input bit commit, input int d, input bit exact);
    bit acc;
    int reason, tag_a, tag_p, window, avail;
    longint w;
    string what;
    what = $sformatf("credit s%0d %s d%0d %s", s, commit ? "commit" : "abort", d,
                     exact ? "exact" : "short");
    // The window gives the probe exactly its length, or one byte less
    if (commit) window = LEN_A + LEN_P - (exact ? 0 : 1);
    else window = LEN_P - (exact ? 0 : 1);
    mir_credit[s*CREDIT_W+:CREDIT_W] <= CREDIT_W'(window);
    quiet(3);
    txo_cyc = -1;
    trigger(s, TPL_A, acc, reason, tag_a);
    checks++;
    if (!acc) fail($sformatf("%s: frame A refused, reason %0d", what, reason));
    if (!acc) return;
    if (commit) begin
      decide(tag_a, 1'b1);
    end else begin
      // Abort once the first beat has been presented, so the frame is on the wire
      first_pres = -1;
      while (first_pres < 0) next();
      decide(tag_a, 1'b0);
    end
    while (txo_cyc < 0) next();
    w = txo_cyc + A_TO_W;
    wait_cycle(w + d);
    trigger(s, TPL_P, acc, reason, tag_p);
    // Sequence space left in the probe's cycle
    if (commit) avail = window - LEN_A;
    else avail = (w + d >= w + 1) ? window : window - LEN_A;
    checks++;
    if (acc != (avail >= LEN_P))
      fail($sformatf("%s: probe accept %0d reason %0d with %0d bytes left", what, acc, reason,
                     avail));
    else if (!acc && reason != RSN_NO_WINDOW)
      fail($sformatf("%s: probe reason %0d", what, reason));
    if (acc) begin
      decide(tag_p, 1'b0);
      wait_outcome(tag_p, w + d, OUT_ABORT_STRAT, what);
    end
    quiet(30);
    checks++;
    if (dut.u_decide.reserved_reg[s*CREDIT_W+:CREDIT_W] != 0)
      fail($sformatf("%s: %0d bytes still reserved", what,
                     dut.u_decide.reserved_reg[s*CREDIT_W+:CREDIT_W]));
  endtask

  // Release of a session with a committed frame queued behind another session's
  // frame. A new trigger of a third session takes the freed slot in the cycle after
  // the outcome, and the late field and decision of the released frame that come
  // after it are stale.
  task automatic release_queued();
    bit acc;
    int reason, tag_x, tag_a, tag_c, late_before, dec_before;
    int s_x = 1, s_a = 2, s_c = 3 % SESSIONS;
    longint t_x, t_rel;
    mir_credit <= {SESSIONS{CREDIT_W'(20000)}};
    quiet(3);
    t_x = cycle;
    first_pres = -1;
    trigger(s_x, TPL_LONG, acc, reason, tag_x);
    if (!acc) fail($sformatf("release: frame X refused, reason %0d", reason));
    decide(tag_x, 1'b1);
    trigger(s_a, TPL_LATE, acc, reason, tag_a);
    if (!acc) fail($sformatf("release: frame A refused, reason %0d", reason));
    decide(tag_a, 1'b1);
    // Release of A's session while X is on the wire, the mirror a cycle later
    quiet(2);
    checks++;
    if (first_pres < 0) fail("release: frame X is not on the wire");
    t_rel = cycle;
    srel_valid <= 1'b1;
    srel_session <= SID_W'(s_a);
    next();
    srel_valid <= 1'b0;
    mir_est[s_a] <= 1'b0;
    wait_outcome(tag_a, t_rel, OUT_ABORT_RESET, "release of a queued frame");
    // Cells handed back with the outcome, bytes from the next cycle
    checks++;
    if (cell_rel_cyc != out_cyc || cell_rel_sess != s_a || cell_rel_len != LEN_LATE)
      fail("release: cells of the released frame not handed back with its outcome");
    checks++;
    if (dut.u_decide.reserved_reg[s_a*CREDIT_W+:CREDIT_W] != 0)
      fail("release: bytes of the released frame still reserved");
    // The next trigger of another session takes A's slot in the cycle after the outcome
    checks++;
    if (cycle != out_cyc + 1) fail("release: testbench missed the cycle after the outcome");
    trigger(s_c, TPL_LATE, acc, reason, tag_c);
    checks++;
    if (!acc) fail($sformatf("release: trigger after the outcome refused, reason %0d", reason));
    else if ((tag_c & 1) != (tag_a & 1))
      fail($sformatf("release: new trigger took slot %0d, not the freed slot", tag_c & 1));
    // The released frame's late field and abort arrive after that and are stale
    late_before = stale_late;
    dec_before = stale_dec;
    late(tag_a, 0, 64'hA5A5A5A5A5A5A5A5);
    decide(tag_a, 1'b0);
    next();
    checks++;
    if (stale_late != late_before + 1 || stale_dec != dec_before + 1)
      fail("release: late field or decision of the released frame not counted stale");
    decide(tag_c, 1'b1);
    wait_outcome(tag_x, t_x, OUT_COMMITTED, "frame on the wire during the release");
    wait_outcome(tag_c, t_rel, OUT_COMMITTED, "frame after the release");
    // The new frame carries its template's bytes, untouched by the stale field
    checks++;
    if (last_end != out_cyc) fail("release: the new frame did not end at its outcome");
    else if (last_user) fail("release: the new frame ended with tuser");
    else if (last_frame.size() < 54 + LEN_LATE) fail("release: the new frame is short");
    else
      for (int j = 0; j < 4; j++)
        if (last_frame[54+j] != tpl_bytes[TPL_LATE][j])
          fail($sformatf("release: byte %0d of the new frame was patched", j));
    mir_est[s_a] <= 1'b1;
    quiet(40);
  endtask

  // Release of the session whose frame is on the wire: the frame ends with tuser at
  // its next beat and the outcome has status 4
  task automatic release_on_wire();
    bit acc;
    int reason, tag_x;
    int s_x = 4 % SESSIONS;
    longint t0;
    quiet(3);
    t0 = cycle;
    trigger(s_x, TPL_LONG, acc, reason, tag_x);
    if (!acc) fail($sformatf("release on the wire: refused, reason %0d", reason));
    decide(tag_x, 1'b1);
    first_pres = -1;
    while (first_pres < 0) next();
    quiet(3);
    srel_valid <= 1'b1;
    srel_session <= SID_W'(s_x);
    next();
    srel_valid <= 1'b0;
    mir_est[s_x] <= 1'b0;
    wait_outcome(tag_x, t0, OUT_ABORT_RESET, "release on the wire");
    checks++;
    if (!last_user || last_end != out_cyc)
      fail("release on the wire: the frame did not end with tuser at its outcome");
    mir_est[s_x] <= 1'b1;
    quiet(40);
  endtask

  // A trigger of the session in the release cycle sees the old mirror and is accepted,
  // and the mirror a cycle later aborts it before it starts
  task automatic release_same_cycle();
    bit acc;
    int reason, tag;
    int s = 5 % SESSIONS;
    longint t0;
    quiet(3);
    t0 = cycle;
    srel_valid <= 1'b1;
    srel_session <= SID_W'(s);
    first_pres = -1;
    trigger(s, TPL_P, acc, reason, tag);
    srel_valid <= 1'b0;
    mir_est[s] <= 1'b0;
    checks++;
    if (!acc) fail($sformatf("release cycle: trigger refused, reason %0d", reason));
    wait_outcome(tag, t0, OUT_ABORT_RESET, "trigger in the release cycle");
    checks++;
    if (first_pres >= 0) fail("release cycle: the frame started");
    quiet(30);
    if (dut.u_decide.reserved_reg[s*CREDIT_W+:CREDIT_W] != 0)
      fail("release cycle: bytes still reserved");
    mir_est[s] <= 1'b1;
    quiet(10);
  endtask

  // A frame of template P is committed in the cycle after its trigger, and a second
  // decision follows after the given number of cycles. An abort is taken up to the
  // cycle in which the last beat is first presented. Before the first beat nothing is
  // sent, and later the frame ends with tuser at the beat presented in that cycle.
  task automatic decide_after_commit(input int s, input int d, input bit again);
    bit acc;
    int reason, tag, beats, sent;
    longint t0, t_dec;
    string what;
    what = $sformatf("%s %0d cycles after a commit", again ? "commit" : "abort", d);
    mir_credit <= {SESSIONS{CREDIT_W'(20000)}};
    quiet(3);
    first_pres = -1;
    last_end = -1;
    t0 = cycle;
    trigger(s, TPL_P, acc, reason, tag);
    checks++;
    if (!acc) begin
      fail($sformatf("%s: refused, reason %0d", what, reason));
      return;
    end
    decide(tag, 1'b1);
    repeat (d - 1) next();
    t_dec = cycle;
    decide(tag, again);
    beats = (54 + LEN_P + 7) / 8;
    wait_outcome(tag, t0, (again || t_dec > t0 + 2 + beats) ? OUT_COMMITTED : OUT_ABORT_STRAT,
                 what);
    quiet(3);
    checks++;
    if (again || t_dec > t0 + 2 + beats) begin
      if (last_end != out_cyc || last_user || last_frame.size() != 54 + LEN_P)
        fail($sformatf("%s: the frame did not go out whole", what));
    end else if (t_dec < t0 + 3) begin
      if (first_pres >= 0) fail($sformatf("%s: a frame aborted before its start was sent", what));
      else if (out_seq != 0 || out_cyc < t_dec + 1 || out_cyc > t_dec + 2)
        fail($sformatf("%s: outcome in cycle %0d with sequence %0d", what, out_cyc - t_dec, out_seq));
    end else begin
      sent = 8 * int'(t_dec - first_pres + 1);
      if (sent > 54 + LEN_P) sent = 54 + LEN_P;
      if (last_end != t_dec || !last_user || last_frame.size() != sent)
        fail($sformatf("%s: the frame did not end with tuser at the beat of the abort (end %0d, %0d bytes)",
                       what, last_end - t_dec, last_frame.size()));
    end
    quiet(20);
  endtask

  initial begin
    int seed = 1;
    int n;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int s = 0; s < SESSIONS; s++) mir_mss[s*16+:16] = 16'd1460;
    repeat (4) next();
    rst <= 1'b0;
    // Shadow rows without timestamps, so every payload starts at byte 54
    for (int s = 0; s < SESSIONS; s++) begin
      hs_wr_valid <= 1'b1;
      hs_wr_session <= SID_W'(s);
      hs_wr_data <= '0;
      scfg_valid <= 1'b1;
      scfg_session <= SID_W'(s);
      scfg_data <= '0;
      next();
    end
    hs_wr_valid <= 1'b0;
    scfg_valid <= 1'b0;
    repeat (8) next();
    init_done <= 1'b1;
    mir_est <= '1;
    write_template(TPL_A, LEN_A, 1'b0, 0, 1);
    write_template(TPL_P, LEN_P, 1'b0, 0, 1);
    write_template(TPL_LONG, LEN_LONG, 1'b0, 0, 1);
    write_template(TPL_LATE, LEN_LATE, 1'b1, 0, 4);

    // Probes from the cycle before the write-back to three cycles after it
    n = 0;
    for (int commit = 1; commit >= 0; commit--)
      for (int d = -1; d <= 3; d++)
        for (int exact = 1; exact >= 0; exact--) begin
          credit_case(n % SESSIONS, commit[0], d, exact[0]);
          n++;
        end
    release_queued();
    release_on_wire();
    release_same_cycle();
    for (int d = 1; d <= 17; d++) begin
      decide_after_commit(d % SESSIONS, d, 1'b0);
      decide_after_commit(d % SESSIONS, d, 1'b1);
    end

    if (errors == 0) $display("PASS fp_wb: %0d checks", checks);
    else $display("FAIL fp_wb: %0d errors, first: %s", errors, first_error);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #200000;
    $display("FAIL fp_wb: watchdog");
    $finish;
  end

endmodule
