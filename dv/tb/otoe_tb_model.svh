// Reference model of the fast path and the strategy-side driver

class otoe_tpl;
  int           id;
  int           len;
  byte unsigned data     [128];
  bit           late_en  [  4];
  int           late_off [  4];
  int           late_w   [  4];
  bit           comp_en;
  int           comp_off;
  bit           mlen_en;
  int           mlen_off;
  int           mlen_w          = 1;
  bit           mlen_be;
  int           mlen_adj;

  function bit [31:0] late_reg(int i);
    return {20'h0, 4'(late_w[i]), 7'(late_off[i]), late_en[i]};
  endfunction

  function bit [31:0] comp_reg();
    return {24'h0, 7'(comp_off), comp_en};
  endfunction

  function bit [31:0] mlen_reg();
    return {16'(mlen_adj), 4'h0, mlen_be, 3'(mlen_w), 7'(mlen_off), mlen_en};
  endfunction

  // The descriptor rule of the register map, checked for both beat alignments.
  function bit desc_ok();
    int offsets[2] = '{54, 66};
    if (len < 1 || len > 128) return 0;
    for (int i = 0; i < 4; i++) if (late_en[i] && !comp_en) return 0;
    for (int i = 0; i < 4; i++)
    if (late_en[i] && (late_w[i] < 1 || late_w[i] > 8 || late_off[i] + late_w[i] > len)) return 0;
    if (comp_en && comp_off + 2 > len) return 0;
    if (comp_en)
      foreach (offsets[o])
      for (int i = 0; i < 4; i++)
      if (late_en[i] && (comp_off + offsets[o]) / 8 <= (late_off[i] + late_w[i] - 1 + offsets[o]) / 8)
        return 0;
    return 1;
  endfunction
endclass

class otoe_late_act;
  longint        cycle;
  int            index;
  bit     [63:0] data;
endclass

typedef enum int {
  ACT_TRIG,
  ACT_LATE,
  ACT_DECIDE
} otoe_act_e;

class otoe_trig;
  int                  id;
  int                  session;
  int                  tpl;
  longint              cycle;
  bit                  sampled            = 0;
  bit                  accepted;
  int                  reason;
  int                  tag;
  int                  expect_reason      = -1;  // set by a directed test
  otoe_late_act        lates         [$];
  longint              decide_cycle       = -1;
  bit                  decide_commit;
  longint              abort_cycle        = -1;  // first strategy abort
  longint              commit_cycle       = -1;  // first commit
  bit                  outcome_seen       = 0;
  int                  status;
  bit           [31:0] seq;
  longint              outcome_cycle;
  otoe_tx_frame        frame;
  otoe_seg             seg;
  otoe_tpl             tpl_used;  // the template as it was at the accept
endclass

class otoe_action;
  otoe_act_e        kind;
  longint           cycle;
  otoe_trig         trig;
  int               index;
  bit        [63:0] data;
  bit               commit;
  int               tag     = -1;  // explicit tag for stale tests
endclass

// Per-session facts the model keeps
class otoe_model_sess;
  bit              configured;
  bit              established;
  bit       [31:0] iss;
  int              tb_period                                                        = 0;
  int              tb_burst                                                         = 0;
  bytes_t          host_msgs   [$];  // committed host SEND payloads in ring order
  otoe_trig        commits     [$];  // committed triggers
  int              commit_bytes                                                     = 0;
  bit       [31:0] wire_nxt;
  bit              wire_init                                                        = 0;
  bit       [31:0] abort_lo    [$];  // sequence ranges last seen in aborted frames
  bit       [31:0] abort_hi    [$];
endclass

class otoe_trig_drv;
  virtual otoe_tb_if vif;
  otoe_action actions[$];
  otoe_trig trigs[$];
  otoe_trig outstanding[$];
  otoe_tpl tpls[int];
  bit tpl_valid[int];
  otoe_model_sess ms[int];
  otoe_trig cur_trig;
  int accepted = 0;
  int refused = 0;
  int stale = 0;
  int status_count[5];
  bit init_done = 0;
  int latency_max = 0;
  longint last_outcome_cycle = -1;
  longint prev_outcome_cycle = -1;
  int latency_checked = 0;
  int payload_offset = 66;  // timestamps on, no VLAN
  otoe_action driven[$];  // late fields and decisions, classified when sampled

  // frames seen on the wire, for the latency rule
  otoe_tx_frame frames[$];
  bit frame_fast[int];

  function new(virtual otoe_tb_if vif);
    this.vif = vif;
  endfunction

  function otoe_trig trigger(longint cycle, int session, int tpl);
    otoe_trig   t = new();
    otoe_action a = new();
    t.id      = trigs.size();
    t.session = session;
    t.tpl     = tpl;
    t.cycle   = cycle;
    trigs.push_back(t);
    a.kind  = ACT_TRIG;
    a.cycle = cycle;
    a.trig  = t;
    add(a);
    return t;
  endfunction

  // A flexible action moves to the next cycle that has no action of its kind.
  function void late(otoe_trig t, longint cycle, int index, bit [63:0] data, int tag = -1,
                     bit flexible = 0);
    otoe_action a = new();
    a.kind  = ACT_LATE;
    a.cycle = cycle;
    a.trig  = t;
    a.index = index;
    a.data  = data;
    a.tag   = tag;
    if (flexible) while (busy_at(ACT_LATE, a.cycle)) a.cycle++;
    add(a);
  endfunction

  function void decide(otoe_trig t, longint cycle, bit commit, int tag = -1, bit flexible = 0);
    otoe_action a = new();
    a.kind   = ACT_DECIDE;
    a.cycle  = cycle;
    a.trig   = t;
    a.commit = commit;
    a.tag    = tag;
    if (flexible) while (busy_at(ACT_DECIDE, a.cycle)) a.cycle++;
    add(a);
  endfunction

  function bit busy_at(otoe_act_e kind, longint cycle);
    foreach (actions[i]) if (actions[i].kind == kind && actions[i].cycle == cycle) return 1;
    return 0;
  endfunction

  function void add(otoe_action a);
    foreach (actions[i])
    if (actions[i].kind == a.kind && actions[i].cycle == a.cycle)
      otoe_log::error($sformatf("test bug: two actions of kind %0d in cycle %0d", a.kind, a.cycle));
    actions.push_back(a);
  endfunction

  // Driven actions count until they are sampled, so that a check made when
  // nothing is pending sees the model after the last late field or decision
  function int pending();
    return actions.size() + driven.size() + outstanding.size();
  endfunction

  // Triggers not yet answered, and accepted frames without an outcome
  function int slots_claimed();
    int n = outstanding.size() + (cur_trig != null ? 1 : 0);
    foreach (actions[i]) if (actions[i].kind == ACT_TRIG) n++;
    return n;
  endfunction

  function bit tag_live(int tag);
    foreach (outstanding[i]) if (outstanding[i].tag == tag) return 1;
    return 0;
  endfunction

  // The automatic part of the refusal rule; -1 when the model cannot tell.
  function int model_reason(otoe_trig t);
    if (!init_done) return 1;
    if (!ms.exists(t.session) || !ms[t.session].established) return 2;
    if (!tpl_valid.exists(t.tpl) || !tpl_valid[t.tpl]) return 7;
    if (outstanding.size() >= 2) return 6;
    return -1;
  endfunction

  function void sample (longint cycle);
    // Late fields and decisions of this cycle: live if their tag names a frame
    // whose outcome has not been seen before this cycle.
    while (driven.size() != 0 && driven[0].cycle <= cycle) begin
      otoe_action a = driven.pop_front();
      otoe_trig   owner = null;
      int         tag = a.tag >= 0 ? a.tag : (a.trig != null && a.trig.accepted ? a.trig.tag : -1);
      if (a.cycle != cycle) continue;
      foreach (outstanding[i]) if (outstanding[i].tag == tag) owner = outstanding[i];
      if (owner == null || (a.tag < 0 && owner != a.trig)) begin
        if (init_done) stale++;
        continue;
      end
      if (a.kind == ACT_LATE) begin
        otoe_late_act l = new();
        l.cycle = a.cycle;
        l.index = a.index;
        l.data  = a.data;
        owner.lates.push_back(l);
      end else begin
        if (!a.commit && owner.abort_cycle < 0) owner.abort_cycle = a.cycle;
        if (a.commit && owner.commit_cycle < 0) owner.commit_cycle = a.cycle;
      end
    end
    // trigger answered in this cycle
    if (cur_trig != null) begin
      otoe_trig t = cur_trig;
      int       mr = model_reason(t);
      cur_trig   = null;
      t.sampled  = 1;
      t.accepted = vif.s_trig_accept;
      t.reason   = vif.s_trig_reason;
      t.tag      = vif.s_trig_tag;
      if (t.accepted) begin
        accepted++;
        if (t.reason != 0)
          otoe_log::error($sformatf("trig %0d: accepted with reason %0d", t.id, t.reason));
        if (tag_live(t.tag))
          otoe_log::error($sformatf("trig %0d: tag %0d is already live", t.id, t.tag));
        outstanding.push_back(t);
        if (tpls.exists(t.tpl)) t.tpl_used = tpls[t.tpl];
      end else refused++;
      if (t.expect_reason >= 0) begin
        if (t.reason != t.expect_reason || t.accepted != (t.expect_reason == 0))
          otoe_log::error($sformatf(
                          "trig %0d session %0d: accept %0d reason %0d, expected reason %0d",
                          t.id,
                          t.session,
                          t.accepted,
                          t.reason,
                          t.expect_reason
                          ));
      end else if (mr >= 0 && (t.accepted || t.reason != mr) && !(mr == 6 && outcome_now()))
        otoe_log::error($sformatf(
                        "trig %0d session %0d: accept %0d reason %0d, model says %0d",
                        t.id,
                        t.session,
                        t.accepted,
                        t.reason,
                        mr
                        ));
      else if (mr < 0 && !t.accepted && (t.reason == 1 || t.reason == 2 || t.reason == 7))
        otoe_log::error(
            $sformatf("trig %0d session %0d: refused with reason %0d", t.id, t.session, t.reason));
    end
  endfunction

  function bit outcome_now();
    return vif.m_outcome_valid;
  endfunction

  function void reset();
    actions     = {};
    trigs       = {};
    outstanding = {};
    tpls.delete();
    tpl_valid.delete();
    ms.delete();
    cur_trig = null;
    accepted = 0;
    refused  = 0;
    stale    = 0;
    driven   = {};
    foreach (status_count[i]) status_count[i] = 0;
    frames = {};
    frame_fast.delete();
  endfunction

  function void drive(longint next_cycle);
    bit trig_v = 0;
    bit late_v = 0;
    bit dec_v = 0;
    for (int i = 0; i < actions.size();) begin
      otoe_action a = actions[i];
      if (a.cycle > next_cycle) begin
        i++;
        continue;
      end
      if (a.cycle < next_cycle)
        otoe_log::error($sformatf("test bug: action for past cycle %0d", a.cycle));
      actions.delete(i);
      if (a.kind != ACT_TRIG && a.tag >= 0 && tag_live(a.tag)) begin
        otoe_log::info($sformatf("explicit tag %0d is live again, not sent", a.tag));
        continue;
      end
      // A refused trigger has no tag, and the tag port may name a live frame.
      if (a.kind != ACT_TRIG && a.tag < 0 && a.trig != null && a.trig.sampled && !a.trig.accepted)
        continue;
      case (a.kind)
        ACT_TRIG: begin
          trig_v   = 1;
          cur_trig = a.trig;
          vif.s_trig_session  <= 8'(a.trig.session);
          vif.s_trig_template <= 8'(a.trig.tpl);
        end
        ACT_LATE: begin
          late_v = 1;
          vif.s_late_tag   <= 4'(a.tag >= 0 ? a.tag : a.trig.tag);
          vif.s_late_index <= 2'(a.index);
          vif.s_late_data  <= a.data;
          driven.push_back(a);
        end
        ACT_DECIDE: begin
          dec_v = 1;
          vif.s_decide_tag    <= 4'(a.tag >= 0 ? a.tag : a.trig.tag);
          vif.s_decide_commit <= a.commit;
          driven.push_back(a);
        end
        default: ;
      endcase
    end
    vif.s_trig_valid   <= trig_v;
    vif.s_late_valid   <= late_v;
    vif.s_decide_valid <= dec_v;
  endfunction

  // Expected payload with late fields patched; comp marks the bytes the model
  // does not predict (the compensation field, checked through the checksum).
  function void expected_payload(otoe_trig t, otoe_tx_frame f, output bytes_t pay, output bit miss,
                                 output longint miss_cycle, output bit comp[$]);
    otoe_tpl p = template_of(t);
    pay        = {};
    comp       = {};
    miss       = 0;
    miss_cycle = -1;
    for (int j = 0; j < p.len; j++) begin
      pay.push_back(p.data[j]);
      comp.push_back(p.comp_en && (j == p.comp_off || j == p.comp_off + 1));
    end
    for (int i = 0; i < 4; i++) begin
      int     beat;
      longint deadline;
      bit     found = 0;
      if (!p.late_en[i]) continue;
      beat = (p.late_off[i] + payload_offset) / 8;
      if (beat < f.present.size()) deadline = f.present[beat] - 2;
      else deadline = f.present[f.present.size()-1] + (beat - (f.present.size() - 1)) - 2;
      foreach (t.lates[k])
      if (t.lates[k].index == i && t.lates[k].cycle <= deadline) begin
        found = 1;
        for (int b = 0; b < p.late_w[i]; b++) pay[p.late_off[i]+b] = t.lates[k].data[8*b+:8];
      end
      // A field that never arrives is not a miss, and the template's bytes go out.
      if (!found) begin
        longint first = -1;
        foreach (t.lates[k])
        if (t.lates[k].index == i && (first < 0 || t.lates[k].cycle < first))
          first = t.lates[k].cycle;
        if (first >= 0) begin
          if (miss_cycle < 0 || first < miss_cycle) miss_cycle = first;
          miss = 1;
        end
      end
    end
  endfunction

  // Called for every outcome pulse, after the frame that ended in this cycle
  // has been recorded.
  function void outcome(longint cycle, otoe_tx_frame ended);
    int       tag = vif.m_outcome_tag;
    otoe_trig t = null;
    int       idx = -1;
    foreach (outstanding[i]) if (outstanding[i].tag == tag) idx = i;
    if (idx < 0) begin
      otoe_log::error($sformatf("outcome for tag %0d that has no frame", tag));
      return;
    end
    t = outstanding[idx];
    outstanding.delete(idx);
    prev_outcome_cycle = last_outcome_cycle;
    last_outcome_cycle = cycle;
    t.outcome_seen  = 1;
    t.status        = vif.m_outcome_status;
    t.seq           = vif.m_outcome_seq;
    t.outcome_cycle = cycle;
    if (t.status <= 4) status_count[t.status]++;
    else otoe_log::error($sformatf("trig %0d: outcome status %0d", t.id, t.status));
    if (int'(vif.m_outcome_session) != t.session)
      otoe_log::error(
          $sformatf(
          "trig %0d: outcome session %0d, expected %0d", t.id, vif.m_outcome_session, t.session));
    if (ended != null && !frame_fast.exists(ended.index) && frame_of(ended, t)) begin
      t.frame = ended;
      frame_fast[ended.index] = 1;
      check_started(t);
    end else check_unstarted(t, cycle);
  endfunction

  // A trigger keeps the bytes and descriptor its template had when it was
  // accepted, also when the template is rewritten before its outcome.
  function otoe_tpl template_of(otoe_trig t);
    return t.tpl_used != null ? t.tpl_used : tpls[t.tpl];
  endfunction

  // Whether a frame that ended with the outcome can be the trigger's own. A trigger's frame
  // starts 3 or more cycles after the trigger, and an aborted one carries the outcome's
  // sequence number, which is 0 for a frame that never started. A builder frame of the session
  // cut at a release in the cycle of the outcome fails one or both.
  function bit frame_of(otoe_tx_frame f, otoe_trig t);
    otoe_seg g = new();
    bit [15:0] sp;
    bit [15:0] dp;
    bit [31:0] sq;
    if (f.present[0] < t.cycle + 3) return 0;
    if (!f.bad) begin
      if (!g.parse(f.bytes)) return 0;
      return g.src_port == 16'(10000 + t.session) && g.payload.size() == template_of(t).len;
    end
    if (!otoe_peek_seq(f.bytes, sp, dp, sq)) return t.status != 4 || t.seq != 0;
    return sp == 16'(10000 + t.session) && sq == t.seq;
  endfunction

  function void check_unstarted(otoe_trig t, longint cycle);
    if (t.abort_cycle < 0 && t.status != 4)
      otoe_log::error(
          $sformatf("trig %0d: outcome status %0d without a frame and without abort", t.id, t.status
          ));
    else if (t.status != 4 && t.abort_cycle != cycle - 1 &&
             !(t.abort_cycle == cycle - 2 && prev_outcome_cycle == cycle - 1))
      otoe_log::error($sformatf(
                      "trig %0d: unstarted abort at %0d, outcome at %0d", t.id, t.abort_cycle, cycle
                      ));
    if (t.status != 1 && t.status != 4)
      otoe_log::error($sformatf("trig %0d: unstarted frame status %0d, expected 1", t.id, t.status
                      ));
    if (t.seq != 0)
      otoe_log::error($sformatf("trig %0d: unstarted frame seq %0d, expected 0", t.id, t.seq));
  endfunction

  function void check_started(otoe_trig t);
    otoe_tx_frame f = t.frame;
    otoe_seg      g = new();
    bytes_t       pay;
    bit           comp                                         [$];
    bit           miss;
    longint       miss_cycle;
    longint       last_present = f.present[f.present.size()-1];
    int           exp_status;
    bit           either = 0;
    otoe_tpl      p = template_of(t);

    check_latency(t);

    // status from the decision, the late fields and the frame's own beats
    expected_payload(t, f, pay, miss, miss_cycle, comp);
    if (t.abort_cycle >= 0 && t.abort_cycle <= last_present && (!miss || t.abort_cycle < miss_cycle)) begin
      exp_status = 1;
      if (miss && t.abort_cycle >= miss_cycle - 2) either = 1;
    end else if (miss) begin
      // an abort in the cycle of the late arrival may win as well
      exp_status = 2;
      if (t.abort_cycle == miss_cycle && t.abort_cycle <= last_present) either = 1;
    end
    else if (t.commit_cycle >= 0 && t.commit_cycle <= last_present) exp_status = 0;
    else exp_status = 3;
    if (t.status != exp_status && !(either && (t.status == 1 || t.status == 2)) && t.status != 4)
      otoe_log::error($sformatf(
                      "trig %0d: status %0d, expected %0d (abort %0d commit %0d last beat %0d, first late miss %0d, beats from %0d)",
                      t.id,
                      t.status,
                      exp_status,
                      t.abort_cycle,
                      t.commit_cycle,
                      last_present,
                      miss_cycle,
                      f.present[0]
                      ));
    if (f.bad != (t.status != 0))
      otoe_log::error($sformatf("trig %0d: status %0d but tuser %0d", t.id, t.status, f.bad));

    // where a strategy abort ends the frame
    if (t.status == 1 && exp_status == 1 && !either) begin
      int end_beat = -1;
      foreach (f.present[k]) if (end_beat < 0 && f.present[k] >= t.abort_cycle) end_beat = k;
      if (t.abort_cycle < f.present[0])
        otoe_log::error($sformatf(
                        "trig %0d: aborted in %0d but its frame started in %0d",
                        t.id,
                        t.abort_cycle,
                        f.present[0]
                        ));
      if (end_beat >= 0 && f.present.size() - 1 != end_beat)
        otoe_log::error($sformatf(
                        "trig %0d: abort in %0d should end the frame at beat %0d, ended at %0d",
                        t.id,
                        t.abort_cycle,
                        end_beat,
                        f.present.size() - 1
                        ));
    end

    // header and payload
    if (t.status != 0) begin
      bit [15:0] sp;
      bit [15:0] dp;
      bit [31:0] sq;
      if (otoe_peek_seq(f.bytes, sp, dp, sq) && sq != t.seq)
        otoe_log::error($sformatf(
                        "trig %0d: outcome seq %0d, aborted frame seq %0d", t.id, t.seq, sq));
      return;
    end
    if (!g.parse(f.bytes)) begin
      otoe_log::error($sformatf("trig %0d: committed frame is not TCP", t.id));
      return;
    end
    t.seg = g;
    if (g.seq != t.seq)
      otoe_log::error($sformatf("trig %0d: outcome seq %0d, frame seq %0d", t.id, t.seq, g.seq));
    if (!g.tcp_csum_ok) begin
      string d = $sformatf(
          "template %0d len %0d comp %0d/%0d late", p.id, p.len, p.comp_en, p.comp_off
      );
      for (int i = 0; i < 4; i++)
      if (p.late_en[i]) d = {d, $sformatf(" [%0d] off %0d w %0d", i, p.late_off[i], p.late_w[i])};
      foreach (t.lates[k])
      d = {
        d, $sformatf(" (field %0d %h at %0d)", t.lates[k].index, t.lates[k].data, t.lates[k].cycle)
      };
      otoe_log::error(
          $sformatf(
          "trig %0d: committed frame with a bad TCP checksum, %s, trigger %0d", t.id, d, t.cycle));
    end
    begin
      if (g.payload.size() != p.len)
        otoe_log::error(
            $sformatf("trig %0d: payload %0d bytes, template %0d", t.id, g.payload.size(), p.len));
      else
        foreach (pay[j])
        if (!comp[j] && g.payload[j] != pay[j]) begin
          otoe_log::error(
              $sformatf(
              "trig %0d: payload byte %0d is %02x, expected %02x", t.id, j, g.payload[j], pay[j]));
          break;
        end
      if (g.payload_offset != payload_offset)
        otoe_log::error($sformatf("trig %0d: payload at byte %0d", t.id, g.payload_offset));
      ms[t.session].commits.push_back(t);
      ms[t.session].commit_bytes += p.len;
    end
  endfunction

  // Trigger latency rule: exactly 3 on an idle port, else at most 3 after the
  // last beat of the frame on the wire.
  function void check_latency(otoe_trig t);
    otoe_tx_frame f = t.frame;
    longint       start = f.present[0];
    longint       bound = t.cycle + 3;
    bit           busy = 0;
    foreach (frames[i]) begin
      otoe_tx_frame o = frames[i];
      if (o == f || o.present[0] >= start || o.last_xfer < t.cycle) continue;
      busy = 1;
      if (o.last_xfer + 3 > bound) bound = o.last_xfer + 3;
      if (o.present[0] > t.cycle + 2 && !frame_fast.exists(o.index)) begin
        bit     [15:0] sp = 0;
        bit     [15:0] dp;
        bit     [31:0] sq;
        longint        before_end = -1;  // last transfer of the frame ahead of o
        foreach (frames[k])
        if (frames[k].present[0] < o.present[0] && frames[k].last_xfer > before_end)
          before_end = frames[k].last_xfer;
        void'(otoe_peek_seq(o.bytes, sp, dp, sq));
        otoe_log::error($sformatf(
                        "trig %0d (session %0d, trigger %0d, first beat %0d): frame %0d of another kind (port %0d, %0d bytes, tuser %0d, beats %0d to %0d, frame ahead ended %0d) started ahead of it",
                        t.id,
                        t.session,
                        t.cycle,
                        start,
                        o.index,
                        sp,
                        o.bytes.size(),
                        o.bad,
                        o.present[0],
                        o.last_xfer,
                        before_end
                        ));
      end
    end
    latency_checked++;
    if (int'(start - t.cycle) > latency_max) latency_max = int'(start - t.cycle);
    if (!busy && start != t.cycle + 3)
      otoe_log::error($sformatf(
                      "trig %0d: idle port, trigger %0d, first beat %0d", t.id, t.cycle, start));
    if (busy && start > bound)
      otoe_log::error(
          $sformatf("trig %0d: trigger %0d, first beat %0d, bound %0d", t.id, t.cycle, start, bound
          ));
  endfunction
endclass

// Connection lifecycle of the Interface specification: RFC 9293 states without
// the passive open, RFC 5961 for received RSTs

typedef enum int {
  ST_CLOSED      = 0,
  ST_SYN_SENT    = 1,
  ST_ESTABLISHED = 2,
  ST_FIN_WAIT_1  = 3,
  ST_FIN_WAIT_2  = 4,
  ST_CLOSING     = 5,
  ST_TIME_WAIT   = 6,
  ST_CLOSE_WAIT  = 7,
  ST_LAST_ACK    = 8
} otoe_tcp_state_e;

// session events in the receive ring
localparam int EV_ESTABLISHED = 1;
localparam int EV_RESET = 2;
localparam int EV_CLOSED = 3;
localparam int EV_OPEN_FAILED = 4;
localparam int EV_PEER_CLOSED = 6;
localparam int EV_FW2_TIMEOUT = 7;

typedef enum int {
  CAUSE_OPEN,
  CAUSE_SYNACK,
  CAUSE_SYN_SENT_RST,  // RST that acknowledges ISS + 1
  CAUSE_SYN_GIVEUP,
  CAUSE_CLOSE,
  CAUSE_PEER_FIN,
  CAUSE_FIN_ACKED,
  CAUSE_PEER_FIN_ACKING,  // the peer's FIN also acknowledges ours
  CAUSE_TW_FIN,
  CAUSE_TW_EXPIRE,
  CAUSE_ABORT,
  CAUSE_RST_EXACT,
  CAUSE_KEEP_GIVEUP,
  CAUSE_RTO_LIMIT,  // RTO_LIMIT expiries in a row, FIN resends included
  CAUSE_FW2_EXPIRE
} otoe_life_cause_e;

typedef enum int {
  RST_DROP,
  RST_CHALLENGE,
  RST_RESET
} otoe_rst_verdict_e;

class otoe_life_model;
  otoe_tcp_state_e st[int];
  bit closed_cmd[int];  // a CLOSE was applied in this connection
  int events[int][$];  // expected event codes in order

  function otoe_tcp_state_e state(int s);
    return st.exists(s) ? st[s] : ST_CLOSED;
  endfunction

  function bit synchronized(otoe_tcp_state_e q);
    return q != ST_CLOSED && q != ST_SYN_SENT;
  endfunction

  // Status of a host command in the session's present state
  function int command_status(int s, int opcode);
    otoe_tcp_state_e q = state(s);
    bit after_close = closed_cmd.exists(s) && closed_cmd[s];
    case (opcode)
      OP_OPEN:  return q == ST_CLOSED ? 0 : 1;
      OP_CLOSE: return (q == ST_ESTABLISHED || q == ST_CLOSE_WAIT) && !after_close ? 0 : 1;
      OP_ABORT: return q == ST_CLOSED ? 1 : 0;
      OP_SEND:  return (q == ST_ESTABLISHED || q == ST_CLOSE_WAIT) && !after_close ? 0 : 1;
      default:  return -1;
    endcase
  endfunction

  // Trigger reason 2 applies outside ESTABLISHED and CLOSE_WAIT, and after a CLOSE
  function bit trig_allowed(int s);
    return command_status(s, OP_SEND) == 0;
  endfunction

  function void add_event(int s, int code);
    events[s].push_back(code);
  endfunction

  // One transition of the table. A cause that the state does not take is a test bug.
  function otoe_tcp_state_e apply(int s, otoe_life_cause_e c);
    otoe_tcp_state_e q = state(s);
    otoe_tcp_state_e n = q;
    int ev = 0;
    case (c)
      CAUSE_OPEN: if (q == ST_CLOSED) n = ST_SYN_SENT;
      CAUSE_SYNACK:
      if (q == ST_SYN_SENT) begin
        n  = ST_ESTABLISHED;
        ev = EV_ESTABLISHED;
      end
      CAUSE_SYN_SENT_RST:
      if (q == ST_SYN_SENT) begin
        n  = ST_CLOSED;
        ev = EV_RESET;
      end
      CAUSE_SYN_GIVEUP:
      if (q == ST_SYN_SENT) begin
        n  = ST_CLOSED;
        ev = EV_OPEN_FAILED;
      end
      CAUSE_CLOSE:
      if (q == ST_ESTABLISHED) n = ST_FIN_WAIT_1;
      else if (q == ST_CLOSE_WAIT) n = ST_LAST_ACK;
      CAUSE_PEER_FIN:
      case (q)
        ST_ESTABLISHED: begin
          n  = ST_CLOSE_WAIT;
          ev = EV_PEER_CLOSED;
        end
        ST_FIN_WAIT_1: begin
          n  = ST_CLOSING;
          ev = EV_PEER_CLOSED;
        end
        ST_FIN_WAIT_2: begin
          n  = ST_TIME_WAIT;
          ev = EV_PEER_CLOSED;
        end
        default: ;
      endcase
      CAUSE_PEER_FIN_ACKING:
      if (q == ST_FIN_WAIT_1 || q == ST_FIN_WAIT_2) begin
        n  = ST_TIME_WAIT;
        ev = EV_PEER_CLOSED;
      end
      CAUSE_FIN_ACKED:
      case (q)
        ST_FIN_WAIT_1: n = ST_FIN_WAIT_2;
        ST_CLOSING:    n = ST_TIME_WAIT;
        ST_LAST_ACK:   begin
          n  = ST_CLOSED;
          ev = EV_CLOSED;
        end
        default: ;
      endcase
      CAUSE_TW_FIN: ;
      CAUSE_TW_EXPIRE:
      if (q == ST_TIME_WAIT) begin
        n  = ST_CLOSED;
        ev = EV_CLOSED;
      end
      CAUSE_ABORT: n = ST_CLOSED;
      CAUSE_RST_EXACT:
      if (synchronized(q)) begin
        n  = ST_CLOSED;
        ev = EV_RESET;
      end
      CAUSE_KEEP_GIVEUP:
      if (q == ST_ESTABLISHED || q == ST_CLOSE_WAIT) begin
        n  = ST_CLOSED;
        ev = EV_RESET;
      end
      CAUSE_RTO_LIMIT:
      if (synchronized(q) && q != ST_TIME_WAIT) begin
        n  = ST_CLOSED;
        ev = EV_RESET;
      end
      CAUSE_FW2_EXPIRE:
      if (q == ST_FIN_WAIT_2) begin
        n  = ST_CLOSED;
        ev = EV_FW2_TIMEOUT;
      end
      default: ;
    endcase
    if (n == q && c != CAUSE_TW_FIN)
      otoe_log::error($sformatf(
                      "test bug: session %0d in state %0d does not take cause %0d", s, q, c));
    if (c == CAUSE_CLOSE) closed_cmd[s] = 1;
    if (n == ST_CLOSED) closed_cmd[s] = 0;
    if (ev != 0) add_event(s, ev);
    st[s] = n;
    return n;
  endfunction

  // RFC 5961 section 3.2 in a synchronized state
  function otoe_rst_verdict_e rst_verdict(bit [31:0] seq, bit [31:0] rcv_nxt, int unsigned wnd);
    if (seq == rcv_nxt) return RST_RESET;
    if (seq_lt(rcv_nxt, seq) && seq_lt(seq, rcv_nxt + wnd)) return RST_CHALLENGE;
    return RST_DROP;
  endfunction

  // The engine's RST for a segment in CLOSED, or in SYN_SENT with a bad ACK
  function void rst_reply(otoe_seg g, output bit [31:0] seq, output bit [31:0] ack,
                          output bit [7:0] flags);
    seq   = (g.flags & TCP_ACK) ? g.ack : 32'h0;
    ack   = g.seq + 32'(g.seg_len());
    flags = TCP_RST | TCP_ACK;
  endfunction

  // Ticks from the first SYN to the open-failed event
  function longint syn_giveup_ticks(int retries, int rto_init, int rto_max);
    longint total = 0;
    longint rto = rto_init;
    for (int k = 0; k <= retries; k++) begin
      total += rto > rto_max ? rto_max : rto;
      rto = rto * 2;
    end
    return total;
  endfunction

  function int cells(int len);
    return (len + 63) / 64;
  endfunction

  // A SEND still waiting in the descriptor store when an ABORT of its session
  // arrives completes with status 1, and the ABORT does not wait for it.
  function void abort_waiting(int s, otoe_sq_entry entries[int]);
    foreach (entries[tag])
      if (entries[tag].session == s && entries[tag].opcode == OP_SEND &&
          entries[tag].completions == 0)
        entries[tag].exp_status = 1;
  endfunction

  // Receive-ring records of one connection in ring order: its MESSAGE
  // records, then event 6 if the peer closed, then the event that ends the
  // connection, and nothing after that. Returns what breaks the order.
  function string record_order(int kinds[$], int codes[$]);
    bit peer_closed = 0;
    bit ended = 0;
    foreach (kinds[i]) begin
      if (ended) return $sformatf("record %0d (type %0d code %0d) after the end event", i, kinds[i], codes[i]);
      if (kinds[i] == REC_MESSAGE && peer_closed)
        return $sformatf("MESSAGE record %0d after event 6", i);
      if (kinds[i] != REC_EVENT) continue;
      if (codes[i] == EV_PEER_CLOSED) peer_closed = 1;
      if (codes[i] == EV_RESET || codes[i] == EV_CLOSED || codes[i] == EV_FW2_TIMEOUT) ended = 1;
    end
    return "";
  endfunction
endclass

// RFC 5681 section 3.1: initial window in bytes and segments for an SMSS, and
// one segment after a lost SYN or SYN-ACK
function automatic int otoe_initial_window(int smss, bit syn_lost);
  if (syn_lost) return smss;
  if (smss > 2190) return 2 * smss;
  if (smss > 1095) return 3 * smss;
  return 4 * smss;
endfunction

function automatic int otoe_initial_segments(int smss, bit syn_lost);
  if (syn_lost) return 1;
  if (smss > 2190) return 2;
  if (smss > 1095) return 3;
  return 4;
endfunction

// Peer model of the ACK number and TSecr that every engine frame must carry.
// A frame takes rcv_nxt and TS.Recent when its first beat is presented, so its
// ACK number covers every in-order peer segment whose last beat arrived at
// least latency cycles before, and no later segment. The latency is the bound of
// the specification's Reset rule: 14 cycles to the receive event, 6 to the
// session's mirrors and one beat.
class otoe_ack_watch;
  int latency = 21;
  otoe_peer peer;
  bit [31:0] base[int];
  longint step_cycle[int][$];
  bit [31:0] step_rcv[int][$];
  bit [31:0] last_ack[int];
  bit [31:0] last_tsecr[int];
  bit tsecr_seen[int];
  int frames = 0;
  int peer_segments = 0;

  function new(otoe_peer peer);
    this.peer = peer;
  endfunction

  function void start(int s, bit [31:0] rcv_nxt);
    base[s] = rcv_nxt;
    step_cycle[s] = {};
    step_rcv[s] = {};
    last_ack.delete(s);
    tsecr_seen.delete(s);
  endfunction

  function bit [31:0] rcv_at(int s, longint c);
    for (int i = step_cycle[s].size() - 1; i >= 0; i--)
      if (step_cycle[s][i] <= c) return step_rcv[s][i];
    return base[s];
  endfunction

  // Last beat of the newest in-order peer segment that ended by cycle c
  function longint step_at(int s, longint c);
    for (int i = step_cycle[s].size() - 1; i >= 0; i--)
      if (step_cycle[s][i] <= c) return step_cycle[s][i];
    return -1;
  endfunction

  function void on_rx(otoe_rx_item it);
    otoe_seg       g = new();
    otoe_peer_sess ps;
    bit     [31:0] rcv;
    bit     [31:0] hi;
    int            s;
    if (it.bad || !g.parse(it.bytes) || !g.tcp_csum_ok || (g.flags & (TCP_SYN | TCP_RST))) return;
    ps = peer.find(g.src_ip, g.src_port, g.dst_port);
    if (ps == null || !base.exists(ps.index)) return;
    s = ps.index;
    if (g.payload.size() == 0 && !(g.flags & TCP_FIN)) return;
    rcv = step_rcv[s].size() != 0 ? step_rcv[s][$] : base[s];
    hi  = g.seq + 32'(g.seg_len());
    if (seq_le(g.seq, rcv) && seq_lt(rcv, hi)) begin
      step_cycle[s].push_back(it.end_cycle);
      step_rcv[s].push_back(hi);
      peer_segments++;
    end
  endfunction

  function void on_tx(otoe_tx_frame f, int s, otoe_seg g);
    longint        first = f.present[0];
    bit     [31:0] lo;
    bit     [31:0] hi;
    if (!base.exists(s) || (g.flags & (TCP_SYN | TCP_RST)) || !(g.flags & TCP_ACK)) return;
    frames++;
    lo = rcv_at(s, first - latency);
    hi = rcv_at(s, first);
    if (last_ack.exists(s) && seq_lt(g.ack, last_ack[s]))
      otoe_log::error($sformatf("ack watch: session %0d frame %0d (first beat %0d) ACK %0d after ACK %0d",
                                s, f.index, first, g.ack, last_ack[s]));
    else last_ack[s] = g.ack;
    if (seq_lt(g.ack, lo) || seq_lt(hi, g.ack))
      otoe_log::error($sformatf(
                      "ack watch: session %0d frame %0d (first beat %0d) ACK %0d, model rcv_nxt %0d to %0d (last peer segment ended in %0d)",
                      s, f.index, first, g.ack, lo, hi, step_at(s, first)));
    if (!g.has_ts) return;
    if (tsecr_seen.exists(s) && seq_lt(g.tsecr, last_tsecr[s]))
      otoe_log::error($sformatf("ack watch: session %0d frame %0d (first beat %0d) TSecr %0d after TSecr %0d",
                                s, f.index, first, g.tsecr, last_tsecr[s]));
    else begin
      last_tsecr[s] = g.tsecr;
      tsecr_seen[s] = 1;
    end
  endfunction
endclass
