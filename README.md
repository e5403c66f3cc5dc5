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
  after an abort.
- Host messages and raw frames from the submission ring, with a per-session
  descriptor queue, payload fetched only after a credit, token and cell
  reservation, and completions in the receive ring.
- Receive: Ethernet, 802.1Q, IPv4 with options, TCP with every option of the
  specification, cut-through checksums, 64-entry four-tuple match, in-order
  delivery with front trim, immediate duplicate ACK for out-of-order data,
  message framing by a template's length field, raw frames to the host.
- RFC 9293 sequence and ACK checks, PAWS, RFC 5961 RST and SYN handling, window
  update, delayed ACK, RFC 5681 congestion control with byte counting,
  NewReno fast retransmit, RFC 6298 RTO from timestamps, persist and keepalive
  probes.
- Retransmission from the shared cell buffer through a per-session segment
  index: any stored segment is found in three RAM reads wherever it lies, a
  read pins its segment, and a retransmission whose segment is acknowledged or
  released while it waits is dropped before it is sent.
- A session-table pipeline that holds an event only while an event of its own
  session is three cycles ahead, lets other sessions pass, and serves receive
  events first. Segments without payload reach it 2 cycles after their last
  beat.
- Abort of a session (RST), registers, counters, interrupts with moderation.

Not built yet: SACK recovery (RFC 6675 scoreboard), active close (CLOSE
completes as not supported), RST replies to unknown segments, the idle ACK for
long-idle timestamp sessions, the open-failed event, the formal proofs, the
coverage target and the layout flow. The full list, with every failing or
missing test, is in the known-issues and not-built sections of
`doc/verification.rst`.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `otoe.f` file list, bound SystemVerilog checkers (`*_chk.sv`) |
| `dv/unit/` | unit testbenches of the hardest units |
| `dv/tb/`, `dv/tests/` | top-level testbench, reference model, peer model, test list, known issues |
| `dv/model/` | Murphi models of the message protocol and the session pipeline |
| `dv/mutants/` | mutant table (deliberate test bugs, applied only to copies) |
| `doc/` | interface specification, architecture, design review, verification plan, models |
| `sw/otoe_regs.h` | register map and ring formats for software |
| `syn/` | elaboration check, synthesis and timing probe, ASAP7 macro models |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, OpenSTA, tshark
and scapy (Debian packages `tshark` and `python3-scapy`), ccache, and rumur for
the models.

| Command | What it does |
|---|---|
| `make ci` | the CI run: `lint`, `elab`, the unit tests, `mutants-ci` and the top-level tests side by side, ending with the wall-clock time of each phase |
| `make lint` | Verilator `-Wall` and slang on the full-size and the reduced build |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make top-build` | the top-level testbench, compiled on every core |
| `make test` | every unit test and the top-level tests, ending with a pass and fail count |
| `make test-unit` | the unit tests alone |
| `make mutants` | every row of the mutant table |
| `make model` | the Murphi models (outside CI) |
| `make synth` | ASAP7 synthesis and a pre-layout timing check (outside CI) |

The top-level testbench is built once per run from small C++ files compiled
in parallel, and its tests run side by side from that one binary. Every
Verilator build goes through ccache, so a mutant copy recompiles only the
compile units that its changed line alters.

CI runs `bash .ci/run`, which installs the Debian packages and calls `make ci`.
The top-level testbench build runs at a higher priority than the other phases.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Trigger to first beat, idle port | 3 cycles on every trigger checked | 3 cycles | `make test` (`trig_latency`) |
| Trigger to first beat behind a frame on the wire | within 3 cycles of its last beat on every trigger checked | 3 cycles | `make test` (`trig_latency`) |
| Fast retransmission, third duplicate ACK to first beat | all 53 resends within the rule (idle port, behind host frames, behind fast-path frames) | 16 cycles | `make test` (`rtx_latency`) |
| The same with a same-session outcome and status read just ahead | all 80 within the rule, largest 16 cycles | 16 cycles | `make test` (`rtx_hold`) |
| Segment lookup in the retransmission buffer | 8 cycles to the answer and 10 to the first word, for segment 1 of 1 and segment 250 of 256 alike | independent of the segments in flight | `make test` (`unit-rtx_buf`, `dr15`) |
| Top-level tests (14 tests, each with a tshark check) | all pass on seed 1 | all pass | `make test` |
| Mutant rows of the units whose tests pass | 29 of 30 killed, 1 waived with its reason (M10) | every row killed, at most two waived | `make mutants-ci` |
| Message model | 1,208,192 states, no error, 41 s | no error | `make model` |
| Pipeline model | 1,168,046 states, no error, 112 s | no error | `make model` |
| Worst pre-layout slack, top at 8 sessions | no failing endpoint, 522 endpoints within 512 ps, worst path 2.34 ns (retransmission buffer room) | 2.56 ns | `make synth` |
| Cells of the top at 8 sessions and 256 cells, RAMs excluded | 261,647 cells, 46,792 flops | | `make synth` |
| CI wall-clock time on this machine | 676 s in each of two runs, one beside a synthesis run | 10 minutes | `bash .ci/run` |

Not measured yet: the 98% beat fill with 8 or more sessions, delivery at 1%
loss, the retransmission latency of SACK recovery, the full-size synthesis, and
timing after layout.
