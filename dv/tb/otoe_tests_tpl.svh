// Template rewrite while a frame built from the template is on the wire or queued

localparam int TPLR_ID = 1;  // the template that is rewritten
localparam int TPLR_OTHER = 2;  // template of the order that holds the port

int tplr_busy_reads = 0;  // TPL_BUSY reads taken while a held word write waited
byte unsigned tplr_ram[128];  // the template's words as last written

task automatic tpl_command(int cmd, output bit refused);
  bit [31:0] v;
  reg_wr(R_TPL_CMD, cmd);
  reg_rd(R_TPL_CMD, v);
  refused = v[1];
endtask

// Polls STATUS until TPL_BUSY reads low. Returns the cycle of that read, or
// -1 after the limit.
task automatic tpl_wait_idle(int limit, output longint low_at);
  bit     [31:0] v;
  longint        stop = env.cycle + limit;
  low_at = -1;
  while (low_at < 0 && env.cycle < stop) begin
    reg_rd(R_STATUS, v);
    if (!v[1]) low_at = env.cycle;
  end
endtask

task automatic tpl_stage_word(otoe_tpl p, int w);
  reg_wr(R_TPL_WORD, w);
  for (int i = 0; i < 8; i++)
    reg_wr(R_TPL_DATA0 + 16'(4 * i), {p.data[32*w+4*i+3], p.data[32*w+4*i+2], p.data[32*w+4*i+1], p.data[32*w+4*i]});
endtask

task automatic tpl_stage_desc(otoe_tpl p);
  reg_wr(R_TPL_LEN, p.len);
  for (int i = 0; i < 4; i++) reg_wr(R_TPL_LATE0 + 16'(4 * i), p.late_reg(i));
  reg_wr(R_TPL_COMP, p.comp_reg());
  reg_wr(R_TPL_MLEN, p.mlen_reg());
endtask

task automatic tpl_expect(string what, int cmd, bit refused, bit want);
  if (refused != want)
    fail_now($sformatf("%s: TPL_CMD %0d %s, expected it %s", what, cmd, refused ? "refused" : "taken",
                       want ? "refused" : "taken"));
endtask

// A refused trigger of the template, reason 7 while it is invalid
task automatic tpl_probe(string what, int s);
  otoe_trig t = env.trig.trigger(env.cycle + 2, s, TPLR_ID);
  t.expect_reason = 7;
  `OTOE_WAIT(t.sampled, 100, {what, ": trigger of the invalid template"})
endtask

// One rewrite of TPLR_ID while a committed frame of it (session 0) waits on
// the port at its first beat (on_wire) or is queued behind an order of
// session 1 that holds the port. With word_write the bytes change, and the
// word write must wait for the frame's outcome. Otherwise only the
// descriptor changes. The frame must leave with the template it was accepted
// with, and a later trigger with the new one.
task automatic tpl_round(otoe_rng rng, bit on_wire, bit word_write);
  string             what = $sformatf("%s, %s", on_wire ? "on the wire" : "queued",
                                      word_write ? "bytes and descriptor" : "descriptor");
  otoe_tpl           old_p = env.trig.tpls[TPLR_ID];
  otoe_tpl           new_p;
  otoe_trig          held = null;
  otoe_trig          t;
  otoe_trig          after;
  bit                refused;
  bit         [31:0] v;
  longint            low_at;
  longint            released;
  int                busy_reads = 0;

  // a new length and new late fields; without a word write the bytes stay
  // Without a word write the payload is the words as last written, also
  // past the old length
  if (word_write) begin
    do new_p = make_template(rng, TPLR_ID, 64 + rng.range(0, 63), 1 + rng.range(0, 1));
    while (new_p.len == old_p.len);
  end else begin
    do new_p = make_template(rng, TPLR_ID, 40 + rng.range(0, 87), 1 + rng.range(0, 1));
    while (new_p.len == old_p.len);
    for (int j = 0; j < 128; j++) new_p.data[j] = j < new_p.len ? tplr_ram[j] : 8'h00;
  end

  `OTOE_WAIT(env.trig.pending() == 0 && !env.mac_tx.busy(), 20000, {what, ": quiet"})
  port_hold(1);
  if (!on_wire) begin
    held = env.trig.trigger(env.cycle + 2, 1, TPLR_OTHER);
    held.expect_reason = 0;
    env.trig.decide(held, held.cycle + 1, 1);
    `OTOE_WAIT(held_session() == 1, 3000, {what, ": order of session 1 held on the wire"})
  end
  t = env.trig.trigger(env.cycle + 2, 0, TPLR_ID);
  t.expect_reason = 0;
  env.trig.decide(t, t.cycle + 1, 1);
  if (on_wire) `OTOE_WAIT(held_session() == 0, 3000, {what, ": frame of the template held on the wire"})
  else `OTOE_WAIT(t.sampled, 100, {what, ": trigger of the template"})

  // while valid, a word write and a descriptor command are refused
  reg_wr(R_TPL_SEL, TPLR_ID);
  tpl_stage_word(new_p, 0);
  tpl_command(1, refused);
  tpl_expect({what, ", valid template"}, 1, refused, 1);
  tpl_stage_desc(new_p);
  tpl_command(2, refused);
  tpl_expect({what, ", valid template"}, 2, refused, 1);

  // invalidate, then the new bytes or descriptor
  tpl_command(3, refused);
  tpl_expect(what, 3, refused, 0);
  tpl_wait_idle(300, low_at);
  if (low_at < 0) fail_now({what, ": TPL_BUSY high for 300 cycles after the invalidate"});
  env.trig.tpl_valid[TPLR_ID] = 0;
  tpl_probe(what, 1);
  if (word_write) begin
    tpl_command(1, refused);
    tpl_expect({what, ", invalid template in use"}, 1, refused, 0);
    // the word waits for the frame, which cannot move
    for (int k = 0; k < 4; k++) begin
      wait_cycles(20);
      reg_rd(R_STATUS, v);
      busy_reads++;
      if (!v[1]) fail_now({what, ": TPL_BUSY low while the word write waits for a frame held on the port"});
    end
    tplr_busy_reads += busy_reads;
    tpl_command(2, refused);
    tpl_expect({what, ", TPL_BUSY high"}, 2, refused, 1);
    tpl_probe(what, 1);
  end else begin
    tpl_command(2, refused);
    tpl_expect({what, ", invalid template in use"}, 2, refused, 0);
  end

  // the frame's late fields come after the rewrite
  for (int i = 0; i < 4; i++)
    if (old_p.late_en[i]) env.trig.late(t, env.cycle + 2 + i, i, {rng.next32(), rng.next32()}, -1, 1);
  wait_cycles(12);
  if (on_wire && held_session() != 0) fail_now({what, ": the frame left the port before the release of tready"});
  released = env.cycle;
  port_hold(0);

  // TPL_BUSY stays high until the frame's outcome, and no STATUS read may
  // show it low before then
  if (word_write) begin
    tpl_wait_idle(5000, low_at);
    if (low_at < 0) fail_now({what, ": TPL_BUSY stuck after the frame"});
    else if (!t.outcome_seen || low_at <= t.outcome_cycle)
      fail_now($sformatf("%s: TPL_BUSY read low at %0d, the frame's outcome %s %0d", what, low_at,
                         t.outcome_seen ? "came at" : "had not come by", t.outcome_cycle));
    for (int w = 1; w < (new_p.len + 31) / 32; w++) begin
      tpl_stage_word(new_p, w);
      tpl_command(1, refused);
      tpl_expect({what, ", invalid template"}, 1, refused, 0);
      tpl_wait_idle(300, low_at);
    end
    tpl_stage_desc(new_p);
    tpl_command(2, refused);
    tpl_expect({what, ", new descriptor"}, 2, refused, 0);
    for (int j = 0; j < 32 * ((new_p.len + 31) / 32); j++) tplr_ram[j] = new_p.data[j];
  end
  tpl_wait_idle(5000, low_at);
  if (low_at < 0) fail_now({what, ": TPL_BUSY stuck after the new descriptor"});
  `OTOE_WAIT(t.outcome_seen && (held == null || held.outcome_seen), 5000, {what, ": outcome of the frame"})
  if (t.status != 0) fail_now($sformatf("%s: the frame of the old template has status %0d", what, t.status));
  $display("tpl_rewrite: %s: frame from %0d to %0d, port released at %0d, TPL_BUSY low at %0d, %0d busy reads",
           what, t.frame != null ? t.frame.present[0] : -1, t.outcome_cycle, released, low_at, busy_reads);

  // the new template from the next trigger on
  env.trig.tpls[TPLR_ID]      = new_p;
  env.trig.tpl_valid[TPLR_ID] = 1;
  after = fire(rng, env.cycle + 2, 0, TPLR_ID);
  after.expect_reason = 0;
  `OTOE_WAIT(after.outcome_seen, 5000, {what, ": outcome of the frame of the new template"})
  if (after.status != 0) fail_now($sformatf("%s: the frame of the new template has status %0d", what, after.status));
endtask

task automatic t_tpl_rewrite();
  otoe_rng rng = new(64'(seed) + 31);
  bring_up(2);
  load_template(make_template(rng, TPLR_ID, 128, 2));
  foreach (tplr_ram[j]) tplr_ram[j] = env.trig.tpls[TPLR_ID].data[j];
  load_template(make_template(rng, TPLR_OTHER, 64, 0));
  for (int k = 0; k < 8; k++) tpl_round(rng, k % 2 == 0, k % 4 < 2);
  wait_quiet();
  $display("tpl_rewrite: 8 rewrites, %0d TPL_BUSY reads high while a word write waited", tplr_busy_reads);
  final_checks();
endtask
