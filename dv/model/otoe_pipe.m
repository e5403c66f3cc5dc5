-- Cycle-by-cycle model of the session pipeline: arbitration with the hold rule
-- (A), record read (R), forward (F), three execute stages (E1 to E3) and
-- write-back (W), with the record memory, the mirrors, the transmit side's
-- next-sequence table and the send reservations. One clock rule advances every
-- stage, and the requesters change between clocks.

const
  SESSIONS: 2;
  MAXE: 2;        -- frames matched in one run, any sessions
  MAXF: 2;        -- committed frames per session in one run
  MAXT: 1;        -- timer, host or register events in one run, any sessions
  WND: 2;         -- send window in bytes, frames are one byte
  OUTQ: 2;        -- transmit outcomes waiting in the output stage
  HOLD: 3;        -- cycles a session is held after its admission

type
  sess_t: 0..SESSIONS-1;
  count_t: 0..MAXE + MAXF + MAXT;
  bytes_t: 0..MAXF;
  kind_t: enum { EV_RX, EV_TX, EV_TM };

  record_r: record
    applied: count_t;   -- events applied to the record
    snd_nxt: bytes_t;   -- the pipeline's view of the sequence
  end;

  stage_r: record
    valid: boolean;
    sess: sess_t;
    kind: kind_t;
    rec: record_r;      -- record seen (R, F) or produced (E, W)
    expect: count_t;    -- events of the session admitted before it
  end;

var
  mem: array [sess_t] of record_r;
  issued: array [sess_t] of count_t;
  st_a: stage_r;
  st_r: stage_r;
  st_f: stage_r;
  st_e1: stage_r;
  st_e2: stage_r;
  st_e3: stage_r;
  st_w: stage_r;
  wprev: stage_r;       -- the write-back of the previous cycle

  -- rx parse: rxd names the matched session until its event is taken
  rxd_valid: boolean;
  rxd_sess: sess_t;
  rxe_valid: boolean;
  rx_wait: 0..HOLD + 1;
  rx_left: 0..MAXE;

  -- output stage: one queue of outcomes for all sessions
  txq: array [0..OUTQ-1] of sess_t;
  txq_len: 0..OUTQ;
  frames_left: array [sess_t] of 0..MAXF;
  nsq: array [sess_t] of bytes_t;    -- transmit side's next sequence
  reserved: array [sess_t] of 0..WND;
  mirror_snd_nxt: array [sess_t] of bytes_t;
  mirror_applied: array [sess_t] of count_t;

  -- timer, host and register requesters, folded into one
  tm_valid: boolean;
  tm_sess: sess_t;
  tm_left: 0..MAXT;

procedure idle_stage(var x: stage_r);
begin
  x.valid := false;
  undefine x.sess;
  undefine x.kind;
  undefine x.rec;
  undefine x.expect;
end;

function same(x: stage_r; y: stage_r): boolean;
begin
  return x.valid & y.valid & x.sess = y.sess;
end;

function holds(x: stage_r; s: sess_t): boolean;
begin
  return x.valid & x.sess = s;
end;

-- Execute: apply one event to the record its predecessor produced
function execute(x: stage_r): stage_r;
var y: stage_r;
begin
  y := x;
  assert x.rec.applied = x.expect "event sees the record of its predecessor";
  y.rec.applied := x.rec.applied + 1;
  if x.kind = EV_TX then
    y.rec.snd_nxt := x.rec.snd_nxt + 1;
  endif;
  return y;
end;

-- Requester actions taken just before a clock edge
const
  RX_NONE: SESSIONS;      -- 0 .. SESSIONS-1 match a frame of that session
  RX_EVENT: SESSIONS + 1;
  RX_DROP: SESSIONS + 2;
  TX_NONE: 2 * SESSIONS;  -- s triggers, SESSIONS + s commits for session s
  TM_NONE: SESSIONS;      -- s raises a timer event of session s

function rx_enabled(a: 0..RX_DROP): boolean;
begin
  if a < SESSIONS then
    return !rxd_valid & rx_left > 0;
  elsif a = RX_NONE then
    return true;
  else
    return rxd_valid & !rxe_valid;
  endif;
end;

function tx_enabled(a: 0..TX_NONE): boolean;
begin
  if a < SESSIONS then
    return frames_left[a] > 0 & mirror_snd_nxt[a] + reserved[a] < WND;
  elsif a < TX_NONE then
    return nsq[a - SESSIONS] - mirror_snd_nxt[a - SESSIONS] < reserved[a - SESSIONS] &
           txq_len < OUTQ;
  else
    return true;
  endif;
end;

function tm_enabled(a: 0..TM_NONE): boolean;
begin
  return a = TM_NONE | (!tm_valid & tm_left > 0);
end;

-- One clock edge, after at most one action of each requester
ruleset rx_act: 0..RX_DROP; tx_act: 0..TX_NONE; tm_act: 0..TM_NONE do
rule "clock"
  rx_enabled(rx_act) & tx_enabled(tx_act) & tm_enabled(tm_act)
==>
var next_f: stage_r;
var next_r: stage_r;
var next_a: stage_r;
var ram_data: record_r;
var rx_ok: boolean;
var tx_ok: boolean;
var tm_ok: boolean;
var s: sess_t;
begin
  -- rx parse learns the session of a frame, then offers its event or drops it
  if rx_act < SESSIONS then
    rxd_valid := true;
    rxd_sess := rx_act;
    rx_left := rx_left - 1;
  elsif rx_act = RX_EVENT then
    rxe_valid := true;
  elsif rx_act = RX_DROP then
    rxd_valid := false;
  endif;

  -- A trigger reserves a byte of send credit, and the frame's commit advances
  -- the next-sequence table and queues its outcome
  if tx_act < SESSIONS then
    reserved[tx_act] := reserved[tx_act] + 1;
    frames_left[tx_act] := frames_left[tx_act] - 1;
  elsif tx_act < TX_NONE then
    nsq[tx_act - SESSIONS] := nsq[tx_act - SESSIONS] + 1;
    txq[txq_len] := tx_act - SESSIONS;
    txq_len := txq_len + 1;
  endif;

  if tm_act < TM_NONE then
    tm_valid := true;
    tm_sess := tm_act;
    tm_left := tm_left - 1;
  endif;

  -- A holds every session admitted in the three cycles before (A, R, F now)
  rx_ok := rxe_valid &
    !(holds(st_a, rxd_sess) | holds(st_r, rxd_sess) | holds(st_f, rxd_sess));
  tx_ok := txq_len > 0 &
    !(holds(st_a, txq[0]) | holds(st_r, txq[0]) | holds(st_f, txq[0]));
  tm_ok := tm_valid &
    !(holds(st_a, tm_sess) | holds(st_r, tm_sess) | holds(st_f, tm_sess)) &
    !(rxd_valid & rxd_sess = tm_sess);

  -- The 1R1W memory returns the old row when it is written in the same cycle
  if st_r.valid then
    ram_data := mem[st_r.sess];
  else
    undefine ram_data;
  endif;

  -- F selects the newest record: W now, then last cycle's W, else memory
  next_f := st_f;
  if st_f.valid then
    if same(st_f, st_w) then
      next_f.rec := st_w.rec;
    elsif same(st_f, wprev) then
      next_f.rec := wprev.rec;
    endif;
  endif;

  -- Write back and mirrors
  wprev := st_w;
  if st_w.valid then
    mem[st_w.sess] := st_w.rec;
    mirror_applied[st_w.sess] := st_w.rec.applied;
    mirror_snd_nxt[st_w.sess] := st_w.rec.snd_nxt;
    if st_w.kind = EV_TX then
      -- the reservation is released in the cycle the mirror learns snd_nxt
      reserved[st_w.sess] := reserved[st_w.sess] - 1;
    endif;
  endif;

  -- Nothing stalls
  st_w := st_e3;
  st_e3 := st_e2;
  st_e2 := st_e1;
  if st_f.valid then
    st_e1 := execute(next_f);
  else
    idle_stage(st_e1);
  endif;
  next_r := st_r;
  if st_r.valid then
    next_r.rec := ram_data;
  endif;
  st_f := next_r;
  st_r := st_a;

  -- A serves the highest requester that is not held
  idle_stage(next_a);
  if rx_ok then
    s := rxd_sess;
    next_a.kind := EV_RX;
    rxe_valid := false;
    rxd_valid := false;
  elsif tx_ok then
    s := txq[0];
    next_a.kind := EV_TX;
    for i: 0..OUTQ-1 do
      if i + 1 < txq_len then
        txq[i] := txq[i + 1];
      else
        undefine txq[i];
      endif;
    endfor;
    txq_len := txq_len - 1;
  elsif tm_ok then
    s := tm_sess;
    next_a.kind := EV_TM;
    tm_valid := false;
  endif;
  if rx_ok | tx_ok | tm_ok then
    next_a.valid := true;
    next_a.sess := s;
    next_a.expect := issued[s];
    undefine next_a.rec;
    issued[s] := issued[s] + 1;
  endif;
  st_a := next_a;

  if rxe_valid then
    rx_wait := rx_wait + 1;
  else
    rx_wait := 0;
  endif;
end;
end;

startstate
begin
  for s: sess_t do
    mem[s].applied := 0;
    mem[s].snd_nxt := 0;
    issued[s] := 0;
    frames_left[s] := MAXF;
    nsq[s] := 0;
    reserved[s] := 0;
    mirror_snd_nxt[s] := 0;
    mirror_applied[s] := 0;
  endfor;
  for i: 0..OUTQ-1 do
    undefine txq[i];
  endfor;
  txq_len := 0;
  rx_left := MAXE;
  tm_left := MAXT;
  rxd_valid := false;
  undefine rxd_sess;
  rxe_valid := false;
  rx_wait := 0;
  tm_valid := false;
  undefine tm_sess;
  idle_stage(st_a);
  idle_stage(st_r);
  idle_stage(st_f);
  idle_stage(st_e1);
  idle_stage(st_e2);
  idle_stage(st_e3);
  idle_stage(st_w);
  idle_stage(wprev);
end;

-- No hazard reaches F: no older event of F's session is in E1 to E3
invariant "F session not in execute"
  !(same(st_f, st_e1) | same(st_f, st_e2) | same(st_f, st_e3));

-- Two events of one session are admitted at least four cycles apart
invariant "one event of a session in A to F"
  !(same(st_a, st_r) | same(st_a, st_f) | same(st_r, st_f));

-- A receive event waits behind at most one event of its own session
invariant "receive wait bounded"
  rx_wait <= HOLD;

-- Mirrors follow the record at write-back
invariant "mirror equals memory"
  forall s: sess_t do
    mirror_applied[s] = mem[s].applied & mirror_snd_nxt[s] = mem[s].snd_nxt
  endforall;

-- Credit never counts the same bytes twice or not at all: bytes sent but not
-- yet written back are still reserved
invariant "reservation covers unaccounted bytes"
  forall s: sess_t do
    nsq[s] >= mirror_snd_nxt[s] & reserved[s] >= nsq[s] - mirror_snd_nxt[s]
  endforall;

invariant "window respected"
  forall s: sess_t do
    mirror_snd_nxt[s] + reserved[s] <= WND
  endforall;

-- Nothing lost or duplicated: once everything has drained, every admitted
-- event is in the record exactly once and in admission order
invariant "every event applied once"
  forall s: sess_t do
    (!st_a.valid & !st_r.valid & !st_f.valid & !st_e1.valid & !st_e2.valid &
     !st_e3.valid & !st_w.valid) -> mem[s].applied = issued[s]
  endforall;

-- A held requester lets another session through
cover "held receive event, another session admitted"
  rxe_valid & st_a.valid & st_a.sess != rxd_sess &
  (holds(st_r, rxd_sess) | holds(st_f, rxd_sess));

cover "held outcome, another session admitted"
  txq_len > 0 & st_a.valid & st_a.sess != txq[0] &
  (holds(st_r, txq[0]) | holds(st_f, txq[0]));

cover "timer event held by a matched frame, another session admitted"
  tm_valid & rxd_valid & rxd_sess = tm_sess & st_a.valid & st_a.sess != tm_sess;

cover "receive event behind an outcome of its session"
  rxe_valid & rx_wait = HOLD;

-- Both forwarding paths are used
cover "F forwards from W"
  same(st_f, st_w);

cover "F forwards from the previous write-back"
  same(st_f, wprev) & !same(st_f, st_w);

-- No deadlock: from every state every waiting event can be applied, and the
-- run can return to an idle pipeline with nothing reserved
liveness "everything drains"
  forall s: sess_t do
    reserved[s] = 0 & mem[s].applied = issued[s]
  endforall &
  !rxd_valid & !rxe_valid & txq_len = 0 & !tm_valid &
  !st_a.valid & !st_r.valid & !st_f.valid & !st_e1.valid & !st_e2.valid &
  !st_e3.valid & !st_w.valid;
