# Orewa-TOE

Orewa-TOE is a TCP/IPv4 offload engine for order entry. It owns 64 TCP
sessions on one 25GbE port and runs on one clock at 390.625 MHz, one 64-bit
beat a cycle. A strategy triggers an order frame from a template, and the
engine starts it within 3 cycles, patches late fields as their beats pass,
keeps the TCP checksum right with a compensation field, and can abort the frame
up to its last beat with a bad FCS without consuming sequence space. Host
software reaches the engine through AXI4-Lite registers and an AXI4 manager
that walks a submission ring and a receive ring.

```
                 trigger / late field / decision / outcome
                                  |
 AXI4-Lite --> regs ---+    +-----v---------+    +-----------+
                       |    | fast path     |<---| tx sched  |
                       |    | templates     |    | builder   |
 AXI4 <-> host DMA ----+--->| output stage  |--> MAC tx
   submission ring     |    +-----^---------+    +--^-----^--+
   receive ring        |          |  cells           |     |
        ^              |  mirrors |       +----------+     |
        |              |   +------+-------v--+     +-------+-------+
        |              +-->| session table    |--->| retransmission|
        |                  | RMW pipeline     |    | buffer        |
        |                  | (exec slices)    |    +---------------+
        |                  +--^-----------^---+
        |                     |           |
        |              rx events     timer wheel
        |                     |
 rx deliver <------------- rx parse <-------------------- MAC rx
```

## Features that work today

- Active open from the submission ring with MSS, window scale, timestamps and
  SACK-permitted, option negotiation on the SYN-ACK, SYN retransmission on RTO.
- Fast-path orders: trigger answered in its own cycle with a reason code, two
  tagged frame slots with a per-slot generation, first beat 3 cycles after the
  trigger on an idle port, late fields with RFC 1624 compensation, commit and
  abort up to the last beat, one outcome per trigger, sequence space reused
  after an abort. A release of the session (ABORT, RST, RTO or keepalive
  limit) aborts every fast-path frame of the session that has not ended,
  committed or not, with status 4, and a late field or decision for an ended
  trigger is ignored and counted, so its slot takes a new trigger at once.
- Host messages and raw frames from the submission ring, with a per-session
  descriptor queue, payload fetched only after a credit, token and cell
  reservation, and completions in the receive ring.
- Receive: Ethernet, 802.1Q, IPv4 with options, TCP with every option of the
  specification, cut-through checksums, 64-entry four-tuple match, in-order
  delivery with front trim, immediate duplicate ACK for out-of-order data,
  message framing by a template's length field, raw frames to the host.
- RFC 9293 sequence and ACK checks, PAWS, RFC 5961 RST and SYN handling, window
  update, delayed ACK, RFC 5681 congestion control with byte counting,
  RFC 6675 SACK recovery with a scoreboard of four ranges, NewReno (RFC 6582)
  for sessions without SACK, RFC 6298 RTO with backoff and a limit of
  consecutive RTOs, persist and keepalive probes.
- Connection lifecycle: active, passive and simultaneous close through
  FIN_WAIT, CLOSING, TIME_WAIT, CLOSE_WAIT and LAST_ACK, FIN resend under the
  RTO limit, an optional FIN_WAIT_2 timeout (FW2_TICKS), the RST of
  RFC 9293 for segments of a session in CLOSED and for a bad ACK in SYN_SENT,
  SYN and keepalive limits with their events, the idle ACK of a long-idle
  timestamp session, an OPEN that waits until the old connection's cells are
  freed, and refusal of a second session with the same four-tuple.
- Retransmission from the shared cell buffer through a per-session segment
  index: any stored segment is found in three RAM reads wherever it lies, a
  read pins its segment, and a retransmission whose segment is acknowledged or
  released while it waits is dropped before it is sent.
- A session-table pipeline that holds an event only while an event of its own
  session is three cycles ahead, lets other sessions pass, and serves receive
  events first. Segments without payload reach it 2 cycles after their last
  beat, and the receive event queue never holds more than two events.
- A scheduler that serves a session again once its outcomes are written back,
  and a builder that fetches the next host message while the current frame
  streams, so host frames go back to back. A builder frame that is waiting
  gives way to a queued fast-path frame, and one passed by a frame of its own
  session leaves with the current sequence number and TSval. A pure ACK
  passed by a committed frame of its session that carried the same ACK
  number and window is dropped. A retransmission displaces a frame that the
  builder has prepared but the output stage has not taken, and a displaced
  host message keeps its payload and reservation and goes after it.
- Bounds that the checkers assert in every test: a timer expiry reaches the
  pipeline within SESSIONS + 1 cycles of falling due (plus the cycles it was
  passed over), and an OPEN, CLOSE or ABORT is completed within
  SESSIONS + 18 cycles once nothing holds it back.
- Abort of a session (RST), registers, per-session and global counters,
  interrupts with count and time moderation.

A SEND whose payload read fails hands its bytes, token and cells back, and
so does a SEND of a session that enters CLOSED before it starts. No frame of
the old connection starts after the release except the release's own RST.

Not built yet: a formal proof of the retransmission buffer's cell free list
at 16 cells (it is proved at 4), and a formal proof that a session's
reserved-byte count covers its fast-path frames that have not started. The
layout flow runs unit by unit, and only `otoe_regs` and `otoe_timer_wheel`
have passed it on this release; `make pnr` fails (Layout). The full list, with every failing or missing test, is in the
known-issues and not-built sections of `doc/verification.rst`.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `otoe.f` file list, bound SystemVerilog checkers (`*_chk.sv`) |
| `dv/unit/` | unit testbenches of the hardest units |
| `dv/tb/`, `dv/tests/` | top-level testbench, reference model, peer model, test list, known issues |
| `dv/model/` | Murphi models of the message protocol and the session pipeline |
| `dv/mutants/` | mutant table (deliberate test bugs, applied only to copies) |
| `doc/` | interface specification, architecture, design review, verification plan, models, layout |
| `sw/otoe_regs.h` | register map and ring formats for software |
| `syn/` | elaboration check, synthesis and timing probe, ASAP7 macro models, layout flow (`syn/pnr/`) and gate-level checks (`syn/gate/`) |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, OpenSTA, tshark
and scapy (Debian packages `tshark` and `python3-scapy`), ccache, and rumur for
the models.

| Command | What it does |
|---|---|
| `make ci` | the CI run: `lint`, `elab`, `formal`, the unit tests, `mutants-ci` and the top-level tests side by side, then the coverage report, ending with the wall-clock time of each phase. The tests run once, on builds instrumented for coverage |
| `make lint` | Verilator `-Wall` and slang on the full-size and the reduced build |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make top-build` | the top-level testbench, compiled on every core |
| `make test` | every unit test and the top-level tests, ending with a pass and fail count |
| `make test-unit` | the unit tests alone |
| `make formal` | SymbiYosys proofs at 4 sessions and 16 cells, two at a time: same-session forwarding, the bounded wait of receive events and transmit outcomes, the send credit through the execute stages, the mirror write-back and the trigger and host decision, the commit order of the retransmission buffer's writer, the ownership of its group rows and the room's reservation counts and their bounds, and the fast path's frame-slot ownership, outcome bound and hand-back of a dropped frame's bytes (about seven minutes, see Formal proofs) |
| `make mutants` | every row of the mutant table |
| `make coverage` | the unit and top-level tests on instrumented builds, then line and branch coverage of the RTL per unit and the hits of every cover point (`make coverage-report` reads the data of the last run) |
| `make model` | the Murphi models (outside CI) |
| `make synth` | ASAP7 synthesis and a pre-layout timing check (outside CI) |
| `make pnr` | layout of each unit in the OpenROAD flow, one after another (outside CI) |
| `make pnr-report` | one table of the layout runs: area, cells, utilisation, slack at both corners, DRC and unrouted nets |
| `make pnr-sdc` | the layout constraints, from the port figures of `make synth-units` |
| `make gate-reset` | the synthesized top at 8 sessions in Icarus from unknown flops: every control output known after reset (outside CI) |
| `make gate-e2e` | `e2e_basic` on the top synthesized at 8 sessions with its units kept as modules, in the top-level testbench with the cell and RAM models, and its pcap compared with the RTL run at the same size (outside CI) |

The top-level testbench is built once per run from small C++ files compiled
in parallel, and its tests run side by side from that one binary. Every
Verilator build goes through ccache, so a mutant copy recompiles only the
compile units that its changed line alters.

CI runs `bash .ci/run`, which installs the Debian packages and calls `make ci`.
The top-level testbench build runs at a higher priority than the other phases.
The unit targets and mutant rows start one at a time, each once 6 GB of memory
is available. The top-level mutant row waits for the top-level build and
reuses its objects.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Trigger to first beat, idle port | 3 cycles on every trigger checked | 3 cycles | `make test` (`trig_latency`) |
| Trigger to first beat behind a frame on the wire | within 3 cycles of its last beat on every trigger checked, 10,000 random triggers a seed with no order overtaken | 3 cycles | `make test` (`trig_latency`, `trig_10k`) |
| Fast retransmission, third duplicate ACK or partial ACK to first beat | all within the rule in `rtx_latency`, `rtx_phase` (76 trials a seed, builder frames on the port), `rtx_hold` (keepalive trials 13 cycles at most), `rto_partial` (the segment at a partial ACK after an RTO), `ack_behind_data` (16 trials a seed with the third duplicate ACK 0 to 4 idle cycles behind data of one or two other sessions, 15 cycles at most), `dupack_order` (43 trials a seed: an ACK overtaken by a later one and an old ACK behind peer data are dropped and not counted, an exact copy 0 to 18 idle cycles behind its original counts, 12 cycles at most), `hold_syn_rst`, `newreno_two` and `newreno_stream`; `hold_flood` (63 trials a seed, 13 cycles at most, none behind a frame that started after the ACK, and the held SENDs start 23 cycles after the flood's last ACK, as the Builder hold section allows) | 16 cycles plus the frames ahead | `make test` |
| SACK retransmission, ACK that reveals the hole to first beat | every hole within the rule, a second hole of the same ACK counting the resend ahead of it (`dr15_sack`, `wrap_ws14`), also right after a frame of the session (`sack_own_frame`), and a 15,000-byte hole that fits goes as one range with no segment twice (`sack_hole_range`) | 16 cycles plus the frames ahead | `make test` |
| Beat fill with 16 sessions sending | 99.9% with 64-byte messages, 100.0% with 64 to 1,448 bytes and with 1,460 bytes; 100.00% with each session keeping 12 SENDs of one SMSS queued, with 64 bytes to one SMSS, and with SENDs posted in runs of 12 per session, host memory answering in 1 to 12 cycles | 98% | `make test` (`fill_98_64`, `fill_98`, `fill_98_1460`, `fill_keep_smss`, `fill_keep_mixed`, `fill_keep_runs`) |
| Beat fill with 8 sessions sending, worst window of 2,000 cycles | 64-byte messages: 99.00% (seed 2), 64 to 1,448 bytes: 99.90% (seed 2), 1,460 bytes: 100.00%, the 30-window phase sweep: 100.00% | 98% | `make test` (`fill_98_64_8s`, `fill_98_8s`, `fill_98_1460_8s`, `fill_phase_8s`) |
| Immediate ACKs of segments that arrive close together | one pure ACK of rcv_nxt for each of 3 to 11 out-of-order segments and 3 to 7 segments below rcv_nxt, whose last beats are 14 to 20 cycles apart, a session's ACKs 24 to 30 cycles apart (12 trials a seed) | an immediate duplicate ACK for each out-of-order segment | `make test` (`ooo_dupacks`) |
| Back-to-back 64-byte frames received | 10,294 frames at 10.5 cycles a frame, none dropped | no drop | `make test` (`rx_linerate`) |
| 1% loss both ways, 8 sessions | every stream exact and every resend within its budget at both seeds | exact streams | `make test` (`loss_1pct`) |
| 1% loss both ways at scale, 64 sessions with SACK, NewReno and window scale 14 across the wrap | seeds 1 and 2 on the RTL of commit 7fb68d3: both pass, every stream exact and every resend explained by the channel, 105 and 110 fast and SACK resends measured, none over the rule | exact streams, every resend within the rule | `make test-loss-scale` (outside CI) |
| Segment lookup in the retransmission buffer | 8 cycles to the answer and 10 to the first word, for segment 1 of 1 and segment 250 of 256 alike | independent of the segments in flight | `make test` (`unit-rtx_buf`, `dr15`) |
| Top-level tests (87 tests on 176 seed lines, each run with a tshark check and most with a session-counter check) | all 528 result lines pass on the RTL of commit a0580be | all pass | `make test` |
| Message model | 1,208,192 states, no error, 41 s | no error | `make model` |
| Pipeline model | 1,168,046 states, no error, 112 s | no error | `make model` |
| Mutant rows of the units whose tests pass (deliberate test bugs, applied to copies) | 30 of 30 killed in the clean-clone CI run of commit e8359af | every row killed, at most two waived | `make mutants-ci` |
| RTL line and branch coverage over the unit and top-level tests | 99.6% of lines and 98.8% of branches over 279 instrumented runs in the clean-clone CI run of commit e8359af, with two elaboration-only ranges excluded (figures per unit, from an earlier release, in `doc/verification.rst`) | 90% each | `make coverage` (clean-clone `bash .ci/run`) |
| Cover points of the test plan | 333 of 334 hit in the clean-clone CI run of commit e8359af, every covergroup sampled from a clocked block; the late-miss outcome bin of session 31 had no hit (known issue) | every point hit | `make coverage` (clean-clone `bash .ci/run`) |
| Worst path of the top at full size before placement (64 sessions, 2,048 cells, slow corner) | 2.45 ns (+85 ps), no failing endpoint, over the aim, on commit a0580be | 2.56 ns, aim 2.3 ns | `make synth-full` |
| Control outputs of the synthesized top after reset, from unknown flops (8 sessions) | all 18 known on each of 2,000 cycles, on commit a0580be | every control output known | `make gate-reset` |
| `e2e_basic` on the synthesized top (8 sessions, units kept as modules) | passes at seed 1 on commit a0580be with its tshark and session-counter checks, its pcap equal to the RTL run's at the same size and seed (6.5 s run, 23 minutes to build) | passes | `make gate-e2e` |
| CI wall-clock time on this machine | 1,527 s in a clean-clone run of commit e8359af (lint 15 s, elab 18 s, formal 178 s, top-level build 627 s and tests 365 s, unit tests 1,465 s, mutants 1,527 s, coverage report 5 s, side by side, with nothing else running), 688 passed, 0 failed, formal 14 of 14, mutants 30 of 30 killed | 30 minutes | `bash .ci/run` |

## Formal proofs

Each proof runs at 4 sessions and 16 cells and is one `dv/formal/<proof>.sby`,
run by `make formal` unless the table says otherwise. Time is the wall clock of
each proof from one `FORMAL_JOBS=1 make formal` run, one proof at a time. The
three room proofs were timed in the two-at-a-time `make formal` run that added
them, which took 306 s for eleven proofs on a loaded machine, and the three
fast-path slot proofs in a run of those three alone. The latest `make formal`
of all fourteen, two at a time on a loaded machine, passed in 413 s. The harnesses, assumptions
and planted-fault runs are described in Top-level verification, Formal proofs.

| Proof | Property | Method | Result | Time |
|---|---|---|---|---|
| `sess_table_fwd` | an event enters the execute stages with every earlier write-back of its session | `abc pdr` | proved | 15 s |
| `sess_table_rel` | a release of reserved bytes leaves with the write-back that moves its credit mirror | k-induction, depth 8 | proved | 3 s |
| `sess_table_wait` | a receive event waits at most 3 cycles and a transmit outcome at most 9 | k-induction, depth 12 | proved | 2 s |
| `fp_decide_credit` | a trigger or host grant fits the credit mirror after every byte already reserved | 1-induction | proved | 44 s |
| `sess_exec_credit` | no credit beyond `snd_una + snd_wnd` or cwnd, none outside ESTABLISHED and CLOSE_WAIT | k-induction, depth 5 | proved | 15 s |
| `rtx_writer_commit` | a picked frame is entered in the index once, in start order, at its start sequence and first cell, with its descriptor written first, and an aborted frame never | k-induction, depth 4 | proved | 112 s |
| `rtx_writer_reach` | the writer proof's cover points: a commit behind another frame, an aborted and a stale frame dropped | cover, depth 16 | all reached | 8 s |
| `rtx_index_rows` | a picked group row is taken only as the spare and returned only by the ring that holds it, and rows are conserved | 1-induction (bitwuzla) | proved | 26 s |
| `rtx_room_counts` | every grant, hand-back, end return, cell taken and splice enters the room's counts exactly once and in its cycle, modulo the width of each count | 1-induction (bitwuzla) | proved | 140 s |
| `rtx_room_bound` | under the upstream release rules the same ledgers stay between zero and the 16 cells and add up to them, so the room's cell counts never go below zero or above the buffer (frame entries and slots not bounded) | 1-induction (bitwuzla) | proved | 75 s |
| `rtx_room_reach` | the room proof's cover points: a frame that took two cells ends, and a splice returns two stored cells | cover, depth 12 | both reached | 4 s |
| `fp_slot_own` | a trigger takes only a free slot and holds it alone until its one outcome, and a frame that never started hands its bytes back with that outcome | k-induction, depth 4 | proved | 6 s |
| `fp_outcome_bound` | a picked trigger's outcome comes within 52 cycles, not counting cycles with `tready` low or a builder frame at the output stage | k-induction, depth 4 | proved | 6 s |
| `fp_slot_reach` | the slot proofs' cover points: both slots held, a drop before the start, a frame sent, a slot taken in the cycle after its outcome, the picked trigger's outcome | cover, depth 14 | all reached | 12 s |
| `rtx_index_reach` (not in `make formal`) | the row proof's cover points: another row taken while the picked one waits in the free list, and the picked one taken again from it | cover, depth 44 | both reached | 621 s |
| `rtx_cells_free` (not in `make formal`) | the free head and the metadata next pointers walk every free cell exactly once and no other cell, a pop takes a free cell, and the cell states add up to the cells, with the writer and the walker assumed to return each segment once | 1-induction (bitwuzla) | proved at 4 cells (task `cells4`), no result at 16 cells after 12 minutes | 8 s at 4 cells |

Synthesis figures, unit by unit with RAMs excluded, before placement at the
slow corner. The layout size is 8 sessions, 256 cells and 256 templates, from
`make synth-units` on commit a0580be, the run that the layout constraints
come from.
The full size is 64 sessions, 2,048 cells and 256 templates, from
`make synth-full-<unit>` on older trees: commit ca145bd for the fast path,
the execute stage, rx parse, the scheduler and the retransmission buffer,
da74dc3 for the host DMA and 58ca6e3 for the others. These full-size unit
figures were not rerun on this release (the execute stage, rx deliver, the
scheduler and the host DMA changed since).
No unit has a failing endpoint at either size. The scheduler keeps its
32-entry retransmission request queue in flops, 1,024 of them for the sequence
numbers alone, and compares all 32 entries with each acknowledgement, and it
is over the 40,000-cell aim, as are the fast path, the execute stage and the
retransmission buffer:

| Unit | Cells, 8 | Flops, 8 | Worst path, 8 | Cells, 64 | Flops, 64 | Worst path, 64 |
|---|---|---|---|---|---|---|
| `otoe_fast_path` | 57,053 | 8,608 | 1.87 ns | 91,634 | 9,605 | 1.89 ns |
| `otoe_sess_exec` | 52,871 | 8,154 | 1.82 ns | 52,098 | 8,107 | 1.88 ns |
| `otoe_rx_parse` | 38,925 | 5,550 | 1.55 ns | 57,057 | 9,331 | 1.59 ns |
| `otoe_rtx_buf` | 39,176 | 4,728 | 1.77 ns | 108,306 | 10,607 | 1.89 ns |
| `otoe_tx_sched` | 58,123 | 8,421 | 1.72 ns | 110,069 | 13,596 | 1.83 ns |
| `otoe_host_dma` | 30,768 | 6,040 | 1.60 ns | 47,509 | 8,727 | 2.02 ns |
| `otoe_rx_deliver` | 26,535 | 4,056 | 1.68 ns | 29,782 | 4,638 | 1.75 ns |
| `otoe_regs` | 17,758 | 3,472 | 0.98 ns | 37,027 | 7,204 | 1.00 ns |
| `otoe_sess_table` | 15,493 | 4,417 | 0.63 ns | 23,904 | 6,770 | 0.64 ns |
| `otoe_timer_wheel` | 940 | 81 | 0.97 ns | 984 | 90 | 0.97 ns |

The ACK preview goes from rx parse to the scheduler's hold compare in one
cycle. At full size its worst net, `rxa_ack`, needs 1.95 ns from the two
units' boundary figures (`syn/pnr/io_figures.tcl` on the full-size netlists of
commit 86a7ad2: 0.75 ns out of rx parse and 1.21 ns into the scheduler).

Half of the full-size columns come from older trees, so the growth from 8 to
64 sessions is only a guide. The retransmission buffer grows most (its cells
grow eightfold as well), then the scheduler, the fast path, the registers,
rx parse and the host DMA, while the execute stage and the timer wheel barely
change. By reading the RTL, the growth is per-session state kept in
flops because a session named in the request's
own cycle, or every session, is read in one cycle: the fast path's
reserved-byte counters and the session table's mirrors (read by the one-cycle
decision and by the scheduler's request scan), the scheduler's per-session
request, outcome and sequence arrays, the four-tuple match and the
retransmission buffer's per-session room, generation and snd_una copies.

On commit 58ca6e3 two units that met the period at 8 sessions failed alone at
full size. The retransmission buffer took 2.63 ns (64 endpoints failing) from
the commit's session to the walker's 64-bit work set, through the snd_una copy
and a 32-bit subtract, and the host DMA took 2.69 ns (34 endpoints failing)
from the receive ring's event count through the command allowance and the
dispatch pick to the host reservation request `hr_len`. We now check a commit
against snd_una one cycle before it lands, register the command allowance from
the next counts, and pick the walker's session and the dispatch queue from a
one-hot vector, with logarithmic depth, instead of a priority chain. Both units
now meet the period at full size with no endpoint under 512 ps of slack. The
worst paths are the index's group count to the room's last-entry flags in the
retransmission buffer (1.87 ns, depth 39) and the dispatch stage's queue to the
round-robin pointer in the host DMA (2.02 ns, depth 36). Against the
full-size figures of commit 58ca6e3, the retransmission buffer gained 2,073
cells and the host DMA lost 1,207. The per-session arrays that stay in flops,
and why, are listed in the Memories section of the Architecture.

The execute stage alone at full size had a worst path of 2.49 ns from the SACK
slice to the credit mirror field of `ex_out_fx` before the credit was split
over the execute output cycle (the same rule at 64 sessions on commit
12af482, 44,857 cells), and 2.35 ns after it, now ending in the final record.

The merged top at the layout size, from `make build/synth/otoe_top/timing.txt`
on commit a0580be, has 333,038 cells, 52,924 flops and 27 RAM wrappers. Its
worst path is 2.23 ns (+333 ps, from the session table's use hold to the
execute stage's slow-start flag), and 1,141 endpoints have less than 512 ps of
slack.

The top at full size meets the period before placement. `make synth-full` on
commit a0580be gives 546,039 cells, 75,796 flops and 27 RAM wrappers, a worst
path of 2.45 ns (+85 ps) with no failing endpoint and 2,419 endpoints under
512 ps of slack (62 minutes of Yosys on a shared machine). That misses the
2.3 ns aim, on a path between the retransmission buffer and the scheduler
that the execute stage does not touch. The five worst path families, each a
pair of registers with their bit indices removed, with the worst slack and
the number of tight endpoints in it:

| # | Slack | Endpoints | Start | End |
|---|---|---|---|---|
| 1 | +85 ps | 512 | `u_rtx_buf.u_room.held_cells_reg` | `u_tx_sched.u_tbucket.tokens_reg` |
| 2 | +292 ps | 1 | `u_sess_table.f_use_hold_reg` | `u_sess_exec.cc_rtq_valid` |
| 3 | +295 ps | 360 | `u_fast_path.sess_reg` | `u_rtx_buf.u_room.room_reg` |
| 4 | +298 ps | 1 | `u_sess_table.f_use_hold_reg` | `u_sess_exec.u_rx.ts_upd_reg` |
| 5 | +310 ps | 1 | `u_sess_table.f_use_hold_reg` | `u_sess_exec.u_cc.gt_acked_reg` |

The trigger and abort paths from port to port, with 512 ps outside on each
side, are given at both sizes in `doc/layout.rst` (Constraints).

### Layout

`make pnr` lays out each unit at 8 sessions, 256 cells and 256 templates in
the OpenROAD flow (ASAP7, corners WC and BC), one unit after the other, from
constraints that `make pnr-sdc` writes from the unit syntheses. `make pnr`
first checks that every port of every unit has a -max and a -min delay. A
unit fails when its flow stops with an error or when its sign-off row (the
row of `make pnr-report`) misses the pass criteria: a DRC violation, an
unrouted net, a port or endpoint without a delay, or negative setup or hold
slack at either corner. Five units take settings of their own in
`syn/pnr.mk`: hold repair with the platform's hold cells and a larger buffer
allowance (`syn/pnr/hold_repair.tcl`) for the session table, the execute
stage, the scheduler, the retransmission buffer and the fast path, pins on
M4 to M7 at 30% utilisation for the session table, and a 5 um macro halo for
the retransmission buffer (reasons in `doc/layout.rst`, Flow).

`make pnr` does not pass on this release. The registers and the timer wheel
were laid out on the RTL of commit a0580be with its constraints
(`make pnr PNR_UNITS=<unit>`, one at a time) and pass. The other rows are
flow runs on commit 751e6bc (two cores a run, several runs at once; rx parse
and the fast path on commit 654bab2), whose RTL and constraints have changed
since and were not run again:

| Unit | Furthest stage | Result |
|---|---|---|
| `otoe_regs` | sign-off | pass: 27,594 cells, setup +202 ps / +631 ps, hold +96 ps / +33 ps at WC / BC, no DRC violation |
| `otoe_timer_wheel` | sign-off | pass: 10,189 cells, setup +792 ps / +1,054 ps, hold +86 ps / +35 ps at WC / BC, no DRC violation |
| `otoe_sess_exec` | detailed routing | setup +4 ps after global routing, hold met; router killed for memory (15 to 16 GB) |
| `otoe_tx_sched` | detailed routing | setup +0.04 ps after global routing, hold met; router stopped at 24 GB |
| `otoe_rtx_buf` | detailed routing | setup +2 ps after global routing, hold met; router killed for memory |
| `otoe_rx_parse` | detailed routing | setup +359 ps after global routing; router killed for memory (about 13 GB) |
| `otoe_sess_table` | global routing | failed with 1,950 overflowing edges at 40%; 30% not laid out to the end |
| `otoe_fast_path` | setup repair after clock tree synthesis, stopped by hand | setup -582 ps on paths from the trigger and late-field ports to the scheduler and the buffer (listed in the known issues) |
| `otoe_rx_deliver`, `otoe_host_dma` | not laid out | no flow run on the RTL of commit c144082 or later |

The detailed router of the larger units needs 13 to 24 GB a run, so they can
only be routed one at a time on a 24 GB machine, which `make pnr` does. The
stage figures are in `doc/layout.rst` (Results). No ECO
or metal-change script exists in the tree.

`make gate-reset` passes on the flat netlist of commit a0580be in Icarus, and
`make gate-e2e` passes on the netlist of the same commit with the units kept as
modules, from start to end in one run of the target (figures in
`doc/layout.rst`, Gate-level checks).

Not measured yet: timing after detailed routing of any unit other than `otoe_regs` and `otoe_timer_wheel` on this release, and the latency of an RTO resend against a stated bound (`rtx_hold` prints it, 56 to 59 cycles after the tick of the deadline, from a run of the verification branch).
