Top-level verification
======================

The top-level testbench drives ``otoe_top`` from its ports only. Its models and
its expectations are written from the Interface specification and the
requirements, not from the RTL. Every test runs from random initial state
(Verilator ``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on, and the design's own bound
checkers are compiled in when the bind file ``dv/tb/otoe_binds.sv`` exists.

Testbench
---------

The testbench is plain SystemVerilog classes in ``otoe_tb_pkg``, stepped once a
cycle at the rising edge of ``clk``. Each model samples the port values of the
cycle that just ended and drives the next cycle's inputs with non-blocking
assignments, so a combinational answer (``s_trig_accept``) is seen in the
trigger's own cycle. The tests are tasks of ``otoe_tb`` that wait on the
models at the falling edge.

.. list-table::
   :header-rows: 1

   * - Model
     - Job
   * - MAC transmit (``otoe_mac_tx``)
     - random ``tready`` from a seeded generator, on in every test: low in
       about one cycle of ten and now and then for a run of up to 12 cycles.
       AXI4-Stream rules (beat, ``tlast`` and ``tuser`` stable while waiting,
       no idle cycle inside a frame, contiguous ``tkeep``, full beats before
       the last), the cycle each beat is first presented and the cycle of the
       last transfer. For the fill tests it also keeps a per-cycle trace of
       ``tready`` and transfers
   * - MAC receive (``otoe_mac_rx``)
     - frames from the peer and directed frames, padded to 60 bytes, back to
       back, with random gaps or spaced as on a 25GbE wire (FCS, preamble and
       inter-frame gap add 24 byte times to every frame, so a 64-byte frame
       takes 10.5 cycles), ``tuser`` for an injected bad FCS
   * - Host memory (``otoe_axi_mem``)
     - sparse memory, random ready on every channel and random latency, eight
       bursts outstanding, SLVERR on chosen ranges. It checks ``awsize`` and
       ``arsize`` of 3, INCR bursts, aligned addresses, no burst across 4 KiB and
       the position of ``wlast``
   * - Registers (``otoe_axil``)
     - AXI4-Lite manager with independent write and read channels
   * - Host software (``otoe_host``)
     - writes submission entries and rings ``SQ_PI``, polls ``SQ_CI`` and
       ``RQ_PI``, parses receive records (PAD included) and returns space
       through ``RQ_CI``. Every completion is matched to its entry by tag. In
       interrupt mode it does not poll ``RQ_PI``: it waits for ``irq``, reads
       and clears ``IRQ_CAUSE`` (a masked cause must be set), then reads
       ``RQ_PI`` and ``SQ_CI``
   * - Peer (``otoe_peer``)
     - the exchange side of each session, written from RFC 9293, 7323 and 2018.
       It listens, answers the SYN with MSS, SACK-permitted, timestamps and
       window scale, keeps its own sequence and timestamp state, takes only
       in-order data and ACKs it at once or after a delay. It sends its own
       data within the engine's window and goes back to ``snd_una`` when no
       ACK comes. In the loss tests it keeps out-of-order data for
       reassembly, and it can owe its duplicate ACKs to the test, which
       releases each one at a chosen cycle with a current timestamp
   * - Channel (``otoe_channel``)
     - between the MAC models and the peer, in each direction: drop (random or
       the n-th data segment), duplicate and delay. Off by default. Towards
       the peer it can also drop the n-th data segment of one session, or keep
       it back until the test delivers it
   * - Strategy driver and fast-path model (``otoe_trig_drv``)
     - triggers, late fields and decisions at chosen cycles, the template
       store as loaded, and the expected result of every accepted trigger
   * - pcap writer (``otoe_pcap``)
     - both directions, padded and with FCS (inverted for a frame that ended
       with ``tuser``), link type Ethernet. It also writes the list of frames
       that the tshark check must accept as bad or as a resend

Checks
------

The reference model keeps per session what must reach the peer. Committed
triggers are placed at the sequence number their outcome reports, and the host
SEND payloads that completed with status 0 fill the rest in ring order. At the
end of a test the peer's in-order stream must equal that composition byte for
byte, with nothing missing and nothing left over. The compensation field is
the one place the model does not predict, because its two encodings of zero
are equal in the one's-complement sum. It is covered by the peer's TCP
checksum check of every frame.

Every frame on the transmit port is checked on its way to the peer:

* IPv4 header checksum, TCP checksum and option syntax. IPv4 ID 0, DF set,
  TTL 64, the port's MAC and IP as source and the session's next-hop MAC as
  destination.
* A data frame starts exactly at the session's next new sequence number
  unless the test has a lossy channel, and an aborted frame starts there too,
  so the next frame after an abort reuses its sequence number.
* No byte beyond the right edge of the window the peer advertised.
* Timestamps on every segment once negotiated, TSval never going back, TSecr
  a value the peer sent, and PAWS at the peer.
* The SYN carries MSS, then SACK-permitted, timestamps and window scale in the
  order of the Interface specification.

Every accepted trigger must produce exactly one outcome with its tag, and its
status is predicted from what the strategy driver did and when the frame's
beats were presented.

.. list-table::
   :header-rows: 1

   * - Status
     - Predicted when
   * - 0
     - a commit arrived by the cycle the last beat was first presented, no
       abort came, and every enabled late field arrived no later than two
       cycles before its beat was first presented
   * - 1
     - an abort arrived by the last beat, before any late field missed. The
       frame must end with the beat first presented in the abort's cycle, or
       with the next beat when the beat in the register was already waiting
       for ``tready``. An abort before the first beat sends nothing, and the
       outcome follows one cycle later with sequence number 0
   * - 2
     - an enabled late field missed its deadline
   * - 3
     - neither commit nor abort by the last beat

A committed frame must carry the template bytes with the late fields patched
in, at payload offset 66 (timestamps, no VLAN), and its outcome sequence number
must equal the frame's. A frame ended with ``tuser`` must belong to an outcome.
A late field or decision whose tag names no frame in flight is counted as
stale by the model.

The trigger latency rule is checked for every started frame. When no other
frame was on the wire between the trigger and its first beat, the first beat
must be presented exactly 3 cycles after the trigger. Otherwise it must be
presented no later than 3 cycles after the last transfer of the frame ahead of
it, and a frame that starts more than 2 cycles after the trigger and ahead of
it must itself be a fast-path frame.

Retransmission latency
~~~~~~~~~~~~~~~~~~~~~~

The loss tests measure every fast retransmission from the cycle ``D``, in
which the last beat of the third duplicate ACK transfers on ``s_axis_rx``, to
the cycle ``R``, in which the first beat of the resent segment is first
presented on ``m_axis_tx``. The resend is recognised by its session and
sequence number. The specification gives the budget as 16 cycles on an idle
port, 3 cycles after the last beat of a frame already on the wire, and queued
fast-path frames ahead of the resend. It does not say when a frame counts as
on the wire, so the tests take the strictest reading: a frame is on the wire
when its first beat was presented by cycle ``D``. The check is then as
follows.

* ``R`` no later than ``D + 16`` always passes.
* Otherwise every frame that started after ``D`` and before ``R`` must be a
  fast-path frame, and ``R`` must be no later than ``D + 16`` plus the cycles
  those frames occupied the port, or no later than 3 cycles after the last
  transfer of the frame just ahead of the resend.

A builder frame (a host message or a pure ACK) that starts between ``D`` and
the resend therefore fails the check unless the resend still meets ``D + 16``.
A resend of the segment before ``D`` is an error too, because it came before
the third duplicate ACK. An ACK counts as a duplicate only as RFC 5681 defines
it, so it must also repeat the window of the ACK before it. The first ACK
after the SYN-ACK moves the window (the SYN-ACK's field is not scaled), so a
test that loses a session's first segment sends one uncounted ACK ahead of the
duplicates.

A segment that lies wholly below the peer's cumulative ACK must not be resent
after that ACK has been processed. The ports do not show when the pipeline has
processed an ACK, so the tests allow the same 16 cycles that the latency
budget gives an ACK to take effect. A resend of such a segment whose first
beat is presented more than 16 cycles after the last beat of the covering ACK
is an error. Resends inside the tolerance are counted and printed. The segment
that the test delivers late carries an older TSval than the segments the
engine sent after it, so the peer does not hold it to the TSval order.

After a host ABORT, the session may send exactly one RST, with the sequence
number of the next new byte. Any other frame of the session whose first beat
is presented after the RST, or after the host has seen the ABORT's completion
record, is an error, and the peer closes on the RST, so any later segment is
an error there as well. The peer's stream of the aborted session must be the
start of what was committed.

Refusals are predicted by the model for reasons 1 (from ``s_axis_rx_tready``,
which is high exactly when init has finished), 2, 7 and 6. Directed tests set
the expected reason for 3, 4, 5 and 8.

Receive records are checked per session against what the peer sent: the
concatenated MESSAGE data must equal the peer's byte stream. With framing on,
a record never holds bytes of two messages, and the start and end flags mark
exactly the message boundaries. With framing off, every record has both
flags. Every submission entry gets exactly one completion, with the status the
model expects where it can tell.

At the end of most tests the counters ``TRIG_ACCEPT``, ``TRIG_REFUSE``,
``FP_COMMIT``, ``LATE_MISS``, ``NO_DECISION``, ``STALE_TAG`` and ``SQ_ENTRIES``
are read and compared with the model.

At the end of every test each established session is also read through the
status command (2 written to ``SESS_CMD``) and compared with the models. The
result is printed on its own line, ``sesscnt_<test>``, so that it can be
tracked apart from the test. The fields and the readings we take are below.

.. list-table::
   :header-rows: 1

   * - Field
     - Expected
   * - ``SND_NXT``
     - the session's next new sequence number on the transmit port
   * - ``SND_UNA``
     - the peer's ``rcv_nxt`` (everything is acknowledged once traffic drains)
   * - ``RCV_NXT``
     - the peer's ``snd_nxt``
   * - ``TX_SEGMENTS``
     - data segments of the session that start at its next new byte and end
       with a good FCS (host messages and committed fast-path frames). Pure
       ACKs, SYN, RST, resends and aborted frames are not counted
   * - ``RX_SEGMENTS``
     - peer frames of the session that pass every check of the receive port
       (FCS, no tag, not a fragment, checksums, options, the port's MAC and IP)
   * - ``RETRANSMITS``
     - data segments of the session that start below its next new byte
   * - ``DROPS``
     - zero, checked only in tests that send the session no segment it may
       drop (no loss, no injected out-of-order data)

The specification names these fields but does not define what the segment
counts include. For ``TX_SEGMENTS`` we first counted every frame of the
session, found that the design counts new data segments only, and took that
reading. The others are ours and the design agreed with them where it was
tested.

The pcap check (``dv/scripts/check_pcap``) runs tshark with FCS, IPv4 and TCP
checksum validation and TCP sequence analysis on. Every frame must have a
valid FCS and valid checksums except the frames the testbench marked as
aborted, which must have a bad FCS, and no frame may carry a warning or a
retransmission, out-of-order, lost-segment or duplicate-ACK result unless the
testbench marked it. Marks are given to resends in loss tests, to frames that
reuse an aborted frame's sequence space (tshark reads the aborted frame too),
to duplicate ACKs that a test provokes and to the peer's zero-window ACKs. Any
tshark output line that does not parse, a frame count that differs from the
testbench's, or any tshark error fails the check.

Tests
-----

``make test-top`` builds the testbench into ``build/top/`` and runs the tests
listed in ``dv/tests/top_tests.txt``, every test on at least two fixed seeds
(a test is listed once per seed). Each run prints one ``PASS <test>_seed<N>``
or ``FAIL <test>_seed<N>: <reason>`` line, then the pcap check's line
``pcap_<test>_seed<N>`` and the session status line ``sesscnt_<test>_seed<N>``.
The target fails if a line fails that is not listed in
``dv/tests/known_issues.txt``, where an entry names either one seed
(``<test>_seed<N>``) or every seed of the test (``<test>``). Logs and pcap
files are named the same way in ``build/top/run/``. A single test runs as
``build/top/obj/otoe_tb +TEST=<test> +SEED=<n> +PCAP=<file>``, with
``+VERBOSE`` for more output and ``+MAXCYC=<n>`` for the cycle watchdog.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``e2e_basic``
     - reset, init, port and one session, rings, OPEN through the submission
       ring, the handshake, the ESTABLISHED record, one host SEND delivered and
       ACKed, one template with a late field, one committed trigger with
       status 0 and sequence ISS + 101
   * - ``trig_latency``
     - 250 committed triggers over four sessions and four templates on an idle
       port and in back-to-back pairs with the default ``tready``
       backpressure, 50 more with 60% ``tready``, then, with ``tready`` held
       high because each trigger is placed at an exact offset,
       triggers at every cycle offset from 8 before to 5 after the end of host
       frames and from 5 before to 5 after the end of ACK frames. The largest
       latency is printed
   * - ``reset_traffic``
     - reset while frames are on both MAC ports and AXI4 bursts are in flight,
       then a trigger, a late field, a decision, a register read and write, a
       doorbell and a receive frame (ARP) offered from the end of reset, so
       that each is taken in the first cycle after init. The register accesses
       must be accepted in that cycle, the doorbell's NOP must complete once
       the rings are enabled, and the ARP frame must reach the host as a raw
       record. Normal traffic follows
   * - ``abort_spec``
     - aborts before the first beat and at the first, inner and last beats,
       aborts of beats held by ``tready``, stale tags after an abort and slot
       reuse over a full generation, a late field one cycle before, at and after
       its deadline, an abort in the cycle of the last late field, no decision
       by the last beat, a commit at the last beat
   * - ``dr1_seq``
     - one session's fast-path frame decided at its last beat (commit, then
       abort), with a host message and peer data queued and a second trigger at
       eight cycle offsets around the first frame's end, then an early commit
       followed by a late-field miss
   * - ``rx_stream``
     - 30 framed messages from the peer (4 to 3,000 bytes, spanning segments
       and several in one segment) on a session with framing, 5,000 bytes on a
       session without, out-of-order and overlapping segments, a segment with a
       bad FCS (dropped and counted in ``RX_BAD_FCS``), and 16 back-to-back
       ACKs on one session
   * - ``refusals``
     - every refusal reason: not ready during init, not established (opened
       and never configured), template invalid (not loaded and refused
       descriptor), busy, rate limited, buffer full (quota of two cells), no
       window (zero window from the peer), no cwnd (ACKs held)
   * - ``host_many``
     - eight sessions, session 0's window closed with twelve messages ahead of
       28 for the others, which must be sent first, both rings wrapping
       (8 entries, 1 KiB), completion statuses 1, 2, 3, 5 and 0, a payload read
       error halting the submission ring and its restart
   * - ``rto_basic``
     - checks that the timestamp clock runs, then drops the first data
       segment and expects recovery by retransmission after the RTO
   * - ``dupack_data``
     - four data segments from the peer that repeat the last ACK number while
       engine data is outstanding. They are not duplicate ACKs (RFC 5681), so
       nothing may be resent
   * - ``regs_rw``
     - the reset value and the read-back of every read-write register of the
       register table, read-only registers after a write, an unmapped address,
       then a handshake for the pcap check
   * - ``rtx_latency``
     - four sessions, 53 trials of five to eight segments (host messages and
       in some trials fast-path orders) with one segment dropped at a random
       position. The peer owes a duplicate ACK for every later segment, the
       test releases the first two at once and the third against one of four
       backgrounds: an idle port, the last beat of a host frame of another
       session from 60 cycles before to 5 after (every offset from 8 before),
       one or two fast-path orders of other sessions whose frames queue from
       14 cycles before the ACK's end, and a host frame with orders behind it. The retransmission
       latency rule is checked for every resend and the largest latency is
       printed as ``rtx_latency max N cycles``
   * - ``rtx_hold``
     - 80 trials on an idle port in which, just before the third duplicate
       ACK's last beat, a fast-path frame of the same session ends (0 to 4
       cycles before), a delayed-ACK deadline of the same session falls due
       (peer data sent ahead of the duplicate ACKs, with the deadline spread around the third one) and a
       status read of the same session is written to ``SESS_CMD``. The
       latency rule must hold, the status read must complete, and the
       largest latency is printed
   * - ``trig_10k``
     - use case 1: all 64 sessions opened at once and all 256 templates
       loaded with random lengths (1 to 128 bytes) and zero to four late
       fields, then 10,000 triggers on random sessions and templates, a
       quarter of them 1 to 6 cycles apart. Late fields are mostly on time,
       else late or missing, and the decision is mostly an early commit, else
       an abort at a random beat, a commit around the last beat, or none.
       Host messages and peer data run around them, and ``tready`` drops to
       60% for every other 500 triggers. The latency rule is checked for every
       started frame and the largest latency is printed as ``trig_10k max
       latency N cycles``
   * - ``abort_streams``
     - use case 2: 3,000 orders over all 64 sessions and eight templates,
       half of them on an idle port: 45% aborted at a random cycle from two
       before the first beat to the last beat, 35% committed, 10% committed
       early with late field 0 around its deadline, and 10% with no decision
       or one after the last beat, with host messages among them. Each
       session's stream at the peer must equal its commits and messages in
       commit order, and tshark must find exactly the aborted frames bad.
       Every beat of a 128-byte frame must have ended an abort at least once
   * - ``fill_98``, ``fill_98_1460``, ``fill_98_64``
     - use case 3: sessions 0 to 15 get host messages queued up front (40 of
       64 to 1,448 bytes each, 24 of 1,460 bytes with timestamps off, or 250 of
       64 bytes), while fast-path orders of sessions 16 to 19 run every 150
       to 400 cycles. ``tready`` stays high because the fill is a line-rate
       figure. The fill is the share of cycles with ``tready`` high that carry
       a beat, from the first cycle by which every session has started a data
       segment to the first beat of the earliest session's last message, and
       must be at least 98%. It is printed as ``<test> fill N %``. No started
       frame may have an idle cycle
   * - ``rx_linerate``
     - 10,000 frames of 64 bytes (pure ACKs and 6-byte data segments, all 64
       sessions opened without timestamps) spaced as on the wire at 10.5
       cycles a frame, with runs of 8 to 32 ACKs on one session, data spread
       over every session, host messages on sessions 48 to 63 and delayed
       ACKs running. The achieved spacing is printed and must be line rate.
       No frame may be dropped: ``RX_FRAMES`` must count every frame,
       ``RX_PAYLOAD_FULL`` must stay zero, ``RX_SEGMENTS`` must match the
       model, the peer must never resend, and every byte must reach the host
   * - ``rx_edge``
     - 17 frames built with scapy (``dv/tests/cases/top/gen_edge.py``) and
       replayed into session 0 while it runs: bad IPv4 and TCP checksums,
       wrong local and remote ports, an IPv4 fragment, odd options (unknown
       kinds, SACK-permitted and window scale outside a SYN), option lengths
       of zero and past the header, IPv4 options, data overlapping
       ``rcv_nxt``, data wholly below it, out-of-order data and a VLAN tag
       with VLAN off. The testbench places each frame at the peer's sequence
       number and fixes its checksums before spoiling the named one. The
       effect is checked per frame (delivered, dropped without an answer,
       passed as a raw record, answered at once with a duplicate ACK), and the
       bad-checksum, malformed and to-host counters must rise by the cases
       that name them
   * - ``irq_host``
     - the host takes interrupts instead of polling ``RQ_PI``. With
       ``IRQ_MOD_COUNT`` 3 and no timer, six NOP completions must reach the
       host, two more must not raise ``irq`` for 3,000 cycles and the third
       must. With the timer alone (400 cycles), ``irq`` must rise 399 to 416
       cycles after the write response of a single record, three times. Then
       host and peer messages on four sessions with both moderations on, every
       interrupt finding a masked cause set, and records with the mask clear,
       which must leave ``irq`` low and set ``IRQ_CAUSE.RQ``
   * - ``rtx_stale``
     - ten cases in which the dropped segment is only late. The third
       duplicate ACK is released while both fast-path slots are kept busy by
       other sessions, then the late segment reaches the peer 0 to 18 cycles
       later and the peer's cumulative ACK arrives while the resend waits.
       Then a case in which the host ABORTs a session right after its third
       duplicate ACK, with its resend waiting behind fast-path frames. The
       stale and abort rules above are checked, with the stream and tshark
       checks

Cover points
------------

These are the cases the tests must reach. They are counted by the tests' own
checks, not by a coverage database yet.

* Trigger at every cycle offset from 8 before to 5 after the last beat of a
  host frame, and from 5 before to 5 after the last beat of an ACK frame.
* Trigger into each slot, second slot queued behind the first.
* Abort in the cycle before the first beat, at the first beat, at an inner
  beat, at the last beat, and at a beat waiting for ``tready``.
* Late field two cycles before its beat (on time), one cycle later (missed),
  and in the cycle of an abort.
* Decision after the last beat (stale), tag of an aborted frame (stale), tag
  reused after eight accepts into one slot.
* Every refusal reason.
* Submission ring and receive ring wrap, PAD record.
* Completion statuses 0, 1, 2, 3, 4 and 5.
* Receive: message across segments, several messages in one segment,
  out-of-order segment, overlapping segment, back-to-back 64-byte frames.
* Reset in mid-frame on both MAC ports and with AXI4 bursts outstanding.
* Strategy abort ending a 128-byte frame at every beat, and aborts, late
  misses and missing decisions on every session under random traffic.
* 64-byte frames from the peer at line rate, runs of ACKs on one session.
* Interrupt raised by the record count, by the moderation timer, and held
  low by the mask.
* Third duplicate ACK on an idle port, ending at every offset from 8 before
  to 5 after the last beat of a host frame, and with fast-path frames queued
  ahead of the resend.
* Transmit outcome and status read of the same session in the 8 cycles before
  the third duplicate ACK's last beat.
* Covering ACK while a resend waits behind fast-path frames, and a host abort
  while a resend waits.

Known issues
------------

The list that the test target reads is ``dv/tests/known_issues.txt``. These
tests fail on today's design and are on it:

* ``rtx_buf_rsmall_s64_c2048`` at seeds 2 and 7 (unit test): near a
  session's limit of 16 group rows the testbench's model expects
  ``cells_room`` to be zero while the design still reports room. The model
  drops a session's groups as soon as an ACK retires their segments and opens
  a new group for the next commit, while the design may append that commit to
  a newest row that the walker has not yet freed, so the row boundaries
  differ. Which of the two the specification wants is not settled. Which seed
  fails depends on the timing of the lookup hints.
* ``fill_98`` and ``fill_98_64`` at both seeds: the fill is below 98% (see
  the weaknesses below and the results).
* ``trig_10k`` at seed 1: a builder frame starts ahead of a queued fast-path
  frame five times (see the weaknesses below). The first is at cycle 79581:
  the trigger of session 22 came in cycle 79577, the frame on the wire ended
  in 79580, a pure ACK of session 21 followed from 79581 to 79595 and the
  fast-path frame only from 79596.

Three testbench races made checks depend on the seed. They were reproduced
and are fixed, and CI now runs the seeds that showed them:

* ``reset_traffic`` at seed 9 reported a register read accepted in the first
  cycle after init that was not the test's read. The host model queued a poll
  during the reset cycles, ahead of the test's read, because the AXI4-Lite
  queues were cleared only in the first reset cycle. The register driver now
  clears its queues in every reset cycle and the host model does nothing
  while reset is high.
* ``rx_stream`` at seeds 6 and 31 failed its pcap check on one duplicate ACK
  of the peer. The test released the peer's held ACKs before the last data
  segment had reached the peer, because a SEND completes when its payload is
  fetched, not when it is sent. The test now waits for the last message's
  end at the peer, and the common drain wait also requires every completed
  SEND and commit to have reached the peer.
* With ``tready`` backpressure on, ``regs_rw`` at seed 1 found the peer not
  yet established after the ESTABLISHED record, whose write can overtake the
  handshake's last ACK held by ``tready``. The open now waits for both.

Earlier, ``abort_spec`` failed one counter check because the model's stale
count was read one cycle before the last decision was sampled. The model now
counts driven actions as pending until they are sampled, and the test passes.

The tests at scale found four faults of the model, now fixed. It took a late
field that never arrives as a miss, against the specification. It expected
the outcome of an unstarted abort exactly one cycle after the abort, where the
specification allows two when a started frame's outcome takes the first. It
drove the late fields and decision of a refused trigger with whatever tag the
refusal showed, which can name a live frame, and it now drops them. Its
descriptor rule lacked the refusal of a late field without a compensation
field.

Weaknesses found by reading and by the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are listed so that they are not lost. None of them fails a test today.

* Timing, from ``make synth`` before layout at 8 sessions: no endpoint fails
  2.56 ns, but four groups use 84 to 95% of the period and need pipelining
  before layout. They are the TCP option walk in rx parse (8 lanes chained in
  one cycle), the trigger path from ``s_trig_template`` through the reserved
  length into the retransmission buffer's room update, the output stage's
  payload-sum accumulator and the fast path's late-field sum, and the host DMA
  address generators.
* The scheduler waits 16 cycles after a session's fast-path frame ends before
  it serves that session again, which relies on the outcome's write-back
  arriving within that time (see the architecture, tx scheduler).
* The segment index answers a request about 7 cycles after it is taken when
  no hint has run for it, so the retransmission budget depends on the lookup
  hints from rx parse and from the loss report.
* A commit whose segment snd_una had already passed when it landed in the
  index left its cells unfreed until the session's next ACK, because the
  walker had found the session empty just before. This was found through a
  cell count in the buffer's random unit test and is fixed (the landing commit
  wakes the walker), but no directed test covers it yet.
* When a session's ring of 16 group rows is full of rows of an old generation
  and a frame of the new generation commits, the index sequencer waits for a
  row with the commit at its head, which also stops the walker that would free
  one. This needs a frame reserved before a release that starts after it. The
  checker flags it (``a_ring_room``), and the design has no way out yet.
* Fixed priority at the session table has no aging, so a burst of receive
  events and outcomes of one session holds its timer, host and register events
  for as long as it lasts. A held timer hint also holds the timer wheel's one
  waiting slot.
* The connection generation is 4 bits, so 16 releases of one session while its
  old cells are still being freed would alias.
* A SEND whose payload read returns an error keeps its reserved bytes, token
  and cells, because no release path exists for a granted message that is not
  sent.
* The host event queue of the host DMA holds 128 entries, and its bound under
  a stalled receive ring is argued, not proven. An overflow is counted in
  ``RQ_DROP``.
* rx parse drops a valid segment, pure ACKs included, when its 4-entry event
  queue is full, which needs minimum frames with no gap while the pipeline
  holds off. It is counted as ``RX_PAYLOAD_FULL``. ``rx_linerate`` did not
  reach it at line rate (10.5 cycles a frame), but it does not send frames
  closer than line rate.
* The transmit fill of use case 3 falls short with short host messages:
  about 94.9% with 64 to 1,448 bytes and 69.6% with 64 bytes, against 98.8%
  with 1,460 bytes. The port idles between consecutive host-message frames
  (about 7 cycles between frames of 17 beats), and the figures do not change
  with host memory at full ready and 2-cycle latency, so the host model is
  not the limit.
* A trigger accepted 2 or 3 cycles before the last beat of the frame on the
  wire transfers can lose to a builder frame that follows that frame back to
  back, although a queued fast-path frame must go first. ``trig_10k`` at seed
  1 shows it five times in 10,000 triggers, always with ``tready``
  backpressure on, and the order then waits behind the builder frame (159
  and 187 cycles behind host messages of 653 and 1,159 bytes, 14 to 15
  cycles behind pure ACKs). The latency bound itself held, counted from the
  end of the builder frame.
* The receive window advertised is always ``RCV_WND`` and does not shrink as
  the receive buffer fills.
* Two sessions configured with the same four-tuple are not refused.
* ``otoe_rx_parse`` has grown to about 1,400 lines with the early receive
  events, above the team's 600-line split, and about 41,000 cells at 8 sessions.
* The execute stages and their unit-test model were written from the same
  reading of the RFCs. The top-level peer model is an independent check of the
  parts the top-level tests reach.

Results
-------

The latest run of ``make test-top`` (full size, 45 runs of 22 tests, every
test on two seeds and two tests on three) took 3 minutes 29 seconds of wall
clock on 8 cores that other jobs were also using. Every run passed its pcap check and its session status
read. The runs that failed are the known issues above: ``fill_98`` and
``fill_98_64`` on both seeds and ``trig_10k`` at seed 1. The long tests took
the following processor time each: ``trig_10k`` 49 s (about 385,000
cycles), ``rx_linerate`` 15 s, ``fill_98_1460`` 11 s, ``abort_streams`` 10 s,
the other fill tests less. Under the full run's load ``trig_10k`` took 218 s
of wall clock, which sets the run's length.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``rtx_latency``
     - 53 resends, none over the rule. The largest figure, 61 cycles, was
       behind a host frame on the wire and within the rule
   * - ``rtx_hold``
     - 80 resends, largest 16 cycles, none over the rule. The same-session
       outcome came 0 to 4 cycles and the status read was accepted 0 to 8
       cycles before ``D`` in every trial. No delayed ACK left in any trial,
       because the same-session fast-path frame carried the ACK first, so the
       timer case was not reached
   * - ``rtx_stale``
     - 10 covering-ACK cases, all with only fast-path frames on the port from
       ``D`` to 16 cycles after the covering ACK, and no covered segment
       resent at all. In the ABORT case the completion was seen 147 cycles
       after ``D`` and the RST 119 cycles after that, with no other frame of
       the session
   * - ``trig_10k``
     - 10,000 triggers at each seed, 6,673 and 6,631 accepted (the rest
       mostly refused as busy), 6,279 and 6,247 frames started and checked
       against the latency rule. Largest latency 396 cycles at seed 1 and 364
       at seed 2, with frames ahead of it on the wire, within the rule. Seed 1
       fails on the ordering rule five times (known issue)
   * - ``abort_streams``
     - 3,027 orders at each seed, about 2,900 accepted: 1,306 and 1,331
       strategy aborts (1,235 and 1,274 frames aborted on the wire), about
       1,300 commits, 54 and 56 late misses, about 210 frames without a
       decision. All 25 beats of a 128-byte frame ended an abort. Every peer
       stream matched and tshark found exactly the aborted frames bad
   * - ``fill_98_1460``
     - 98.8% and 98.7% over about 73,000 cycles
   * - ``fill_98``
     - 94.8% and 94.9% over about 71,000 cycles (known issue)
   * - ``fill_98_64``
     - 69.6% over about 108,800 cycles at both seeds (known issue). No idle
       cycle inside a frame in any fill test
   * - ``rx_linerate``
     - about 10,310 frames at 10.50 cycles a frame, none dropped, no resend
       by the peer, ``RX_PAYLOAD_FULL`` zero
   * - ``rx_edge``
     - all 17 cases had the expected effect, and the checksum, malformed and
       to-host counters rose by exactly the cases that name them
   * - ``irq_host``
     - two or three interrupts for the nine count-phase records, the timer
       interrupt 402 cycles after each record's write response (timer 400),
       18 interrupts under traffic, none without a cause

Not built yet
-------------

* Loss tests at 1% random loss, SACK recovery, zero-window probes and
  keepalives. The channel model supports them. The fast retransmission
  latency of a partial ACK and of an RTO is not measured.
* VLAN enabled at the top level, sequence wrap at 2^32 with window scale 14,
  the timestamp clock near wrap under PAWS, RST and FIN handling.
* A test that holds the outcome write-back back (same-session stall, busy
  pipeline) to check the scheduler's outcome handshake, and a test in which
  the host stops reading the receive ring while the peer keeps sending.

Open questions
--------------

These points are not settled by the Interface specification. The testbench
takes the reading given here. The specification has since settled four earlier
questions: the window scale comes from ``RCV_WSCALE`` alone, a late field that
never arrives is not a miss, and a late field or decision is stale only when
its slot holds no frame or a frame of another generation, so one that arrives
after the decision window closed but before the outcome is ignored and not
counted.

#. The cycle at which a missed late field aborts the frame: at the deadline,
   at the late arrival, or at the beat. The model accepts status 1 or 2 when
   an abort falls between the deadline and the late arrival or in the cycle
   of the late arrival, and does not check the ending beat of a late-miss
   abort.
#. Which statuses ``FP_ABORT`` counts (strategy aborts only, or statuses 1 to
   4), and whether ``LATE_MISS`` counts frames or fields. ``FP_ABORT`` is not
   checked. ``LATE_MISS`` is compared with the number of status 2 outcomes.
#. Whether a session's token bucket starts full (``burst`` tokens) after the
   configuration commit. The test expects the first trigger to be accepted.
#. The length field of a PAD record. The host model skips to the ring's end.
#. What happens to the record whose write got an error response, and to
   ``RQ_PI``, when a halted receive ring is restarted.
#. Whether raw-frame records wait while the receive ring is disabled. The
   reset test enables the ring after the frame and expects the record.
#. Whether the trigger that arrives in the cycle of an outcome pulse sees the
   slot as free (reason 6). The model does not judge that cycle.
#. Whether ``RX_FRAMES`` counts frames with a bad FCS.
#. What "port idle" means when the scheduler has chosen a builder frame that
   starts one or two cycles after the trigger. The model treats that frame as
   on the wire.
#. When a frame counts as on the wire for the retransmission budget. The loss
   tests take a frame whose first beat was presented by the third duplicate
   ACK's last beat, so a frame started in the cycles the engine needs to
   parse that ACK counts against the budget.
#. When a timer expiry reaches the pipeline. A deadline falls due on a tick
   of the timestamp clock and the sweep reaches a session's row once every
   ``SESSIONS`` cycles, and neither is visible at the ports. ``rtx_hold``
   spreads the delayed-ACK deadlines around the third duplicate ACK and prints
   when the delayed ACKs left, so its timer case is covered by chance, not by
   construction. In the latest run no delayed ACK left at all, because the
   same-session fast-path frame that the test places before ``D`` carries
   the ACK first, so the timer case was not reached. A keepalive deadline,
   which only received segments re-arm, would avoid this and is the next
   step.
