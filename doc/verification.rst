Top-level verification
======================

The top-level testbench drives ``otoe_top`` from its ports only. Its models and
its expectations are written from the Interface specification and the
requirements, not from the RTL. Every test runs from random initial state
(Verilator ``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on, and the design's own bound
checkers are compiled in from the bind files of ``dv/binds/``.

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
       releases each one at a chosen cycle with a current timestamp. The
       loss recovery tests also have it send SACK blocks (RFC 2018) when SACK
       was negotiated, and answer a segment below ``rcv_nxt`` (a probe or
       keepalive) with an ACK
   * - Channel (``otoe_channel``)
     - between the MAC models and the peer, in each direction: drop (random or
       the n-th data segment), duplicate and delay. Off by default. Towards
       the peer it can also drop the n-th data segment of one session, or keep
       it back until the test delivers it, or drop every copy of one sequence
       number a given number of times. It reports every frame it drops,
       duplicates or lets another frame overtake, so that resends can be
       explained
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

The newer tests (``dr22_holes``, ``loss_scale`` and the keepalive trials
of ``rtx_hold``) apply the rule for every lost segment that one ACK reveals
(DR-25). The bound of a resend is the ACK's last beat plus 16 cycles plus
every cycle after that beat in which the port carries a frame ahead of the
resend: the frame on the wire at the ACK, fast-path frames, and other
resends of any session. A builder frame that starts after the ACK adds
nothing, because a retransmission goes ahead of every builder frame not yet
started. Once 16 cycles have passed, the resend must also start within 3
cycles of the last beat of the frame just ahead of it. In ``dr22_holes``
the three lost segments are all measured from the one ACK that reveals
them. The testbench keeps no pipe, so in ``loss_scale`` a SACK hole that
cwnd may have held back is measured from the last ACK of its session before
its resend, and fast retransmissions and partial-ACK resends from their loss
point. Resends after an RTO are not measured there. A loss point is left out
only when an RTO strikes while it waits for its resend, so an RTO earlier in
the same session does not excuse the session's later fast retransmissions.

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

Loss recovery
~~~~~~~~~~~~~

The peer's SACK option follows RFC 2018. The first block holds the newest
out-of-order segment, the blocks reported most recently follow, and then any
others, three blocks at most with timestamps and four without. For example,
with segments 22 to 24 and 26 to 30 held and segment 30 the newest, the
peer sends 26 to 30 first and 22 to 24 second. It sends no D-SACK.

The testbench keeps the sender's view of loss per session from the ACKs
whose last beat reached ``s_axis_rx`` and the data segments the engine sent.
With SACK it follows RFC 6675 (DupThresh 3, IsLost with more than two
segments' worth of SACKed bytes or three SACKed ranges above a segment), and
without SACK RFC 5681 and RFC 6582. An ACK counts only when it passes the
sequence and PAWS tests as the engine applies them. The view keeps RCV.NXT
from the peer's segments in the order they reached the engine, TS.Recent from
the SYN-ACK on, and Last.ACK.sent from the engine's frames at their last
beat, so a pure ACK overtaken by a later segment of its session is dropped as
an old duplicate. In the loss tests the testbench fails an engine frame whose
ACK number lies above that RCV.NXT. The view names a loss point, an ACK after
which a resend must follow:

* the ACK that starts recovery, for the segment at the cumulative ACK,
* a NewReno partial ACK, for the segment at its ACK number,
* with SACK, during recovery, the ACK after which a further segment is lost.

The retransmission budget is measured from the cycle the loss point's ACK
ended to the first beat of the resend. Fast-path frames and other resends
that start in between go first and add the cycles they hold the port. With
no frame of another kind ahead, 3 cycles after the last beat of the frame
ahead also meet the budget. Every loss point of the first two kinds must be
followed by its resend or a cumulative ACK past it. A SACK hole is measured
only in ``dr15_sack``, because elsewhere pipe and cwnd may hold it back. The
tests print ``rtx_bound max N cycles``.

No SACKed byte may be resent unless an RTO has happened since, because
RFC 6675 section 5.1 lets go-back-N resend them. A resend of the segment at
the cumulative ACK that the sender's view does not explain by recovery is
taken as an RTO.

Every resend in these tests must have a cause in the channel. A data segment
dropped, held back, duplicated or overtaken explains resends from its start
upwards, and an ACK dropped or overtaken explains resends below its ACK
number. Each cause lasts until an ACK past it has reached the engine, and
16 cycles more. A resend without a cause fails the test and goes to the
pcap without a mark, so tshark's result on it fails the pcap check as well.
Explained resends are marked ``lossrtx`` and may carry only tshark's
retransmission, fast retransmission, spurious retransmission and
out-of-order results.

When the peer's own data crosses the lossy channel (``loss_scale``), the
peer's frames are marked the same way. A segment that the peer resends
after going back to its oldest unacknowledged byte is marked as a resend.
The first peer frame on the receive port after a segment that the channel
dropped or still holds back skips ahead in the sequence space, which tshark
reports as a segment not captured, and it is marked only when the channel
dropped or holds a segment at the start of that gap. The engine's duplicate
ACKs that these frames provoke are marked like any other duplicate ACK in
the loss tests.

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
       ACKs, SYN, RST, resends and aborted frames are not counted. Around a
       release see below
   * - ``RX_SEGMENTS``
     - peer frames of the session that pass every check of the receive port
       (FCS, no tag, not a fragment, checksums, options, the port's MAC and IP)
   * - ``RETRANSMITS``
     - data segments of the session that start below its next new byte
   * - ``DROPS``
     - zero, checked only in tests that send the session no segment it may
       drop (no loss, no injected out-of-order data)

The Interface specification (Session status) counts a segment in
``TX_SEGMENTS`` when its transmit outcome finds the session ESTABLISHED or
CLOSE_WAIT. Near a release the outcome can reach the pipeline on either side
of it, and the ports do not show which. The model therefore places a segment
of a session that the test is releasing (by ABORT, by the peer's RST or at
a limit) in a range when the segment ends before the release's RST, and does
not count one that ends after the RST. The reading must then lie between the
count without those segments and the count with them. As an example, in
``life_open_after_fail`` the second SEND before the ABORT leaves whole before
the RST, but its outcome can come after the ABORT, so 17 and 18 are both
right. The other segment counts are not defined by the specification. Those
readings are ours, and the design agreed with them where it was tested.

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

Bound checkers
--------------

Every unit with handshakes, FIFOs or invariants carries its assertions in a
checker that is bound into it (``rtl/otoe_<unit>_chk.sv``). Each unit has
one bind file, ``dv/binds/otoe_<unit>_binds.sv``, which binds its checkers
and cover modules. The top-level testbench compiles every bind file, and a
unit testbench compiles the bind file of its unit. The checkers below cover
submodules that no other checker reached. Five of them also read signals
inside their module, so they must follow changes to it.

.. list-table::
   :header-rows: 1

   * - Checker
     - Asserts
     - Internals
   * - ``otoe_tx_builder_chk``
     - A host message is taken only when none is pending and is sent once,
       with its length, raw flag and reservation bytes. A retransmission is
       sent once for each found answer, with its sequence and length. Every
       frame has ``ceil((bf_pay_off + bf_len) / 8)`` beats and the last keep
       of that length.
     - none
   * - ``otoe_tx_bld_hbuf_chk``
     - No push into a full buffer, no read of an empty entry, beats read in
       the order they came, ``hd_*`` and the buffer output held with their
       data until ready, and beats pulled only for taken messages.
     - none
   * - ``otoe_tx_stream_chk``
     - A frame is taken only when the stream is free, and its beat count and
       last keep follow ``take_frame_len``. Exactly its payload beats (host)
       or 32-byte words (retransmission) are taken, and a waiting beat holds.
       The word FIFO never overflows or underflows and never drops more words
       than it holds.
     - ``fifo_cnt_reg``, ``fifo_pop``
   * - ``otoe_tx_tbucket_chk``
     - Tokens never exceed the configured burst, a configuration fills the
       bucket and at most one token is earned a cycle. A take comes only with
       a token and never leaves the count higher, even when a visit adds one
       in its cycle. A session with period zero is always allowed.
     - ``tokens_reg``
   * - ``otoe_rtx_writer_chk``
     - Each frame stores the words the output stage wrote for it in one cell
       for every two words, within the reservation of its length, and
       ``end_rem`` returns the rest. Each chain is handed on once and whole,
       an aborted frame is never committed, a commit follows its descriptor
       write, and cells handed on never exceed cells taken. A kept frame's
       descriptor and index entry carry its own session, start sequence,
       generation, first and last cell, in the order the frames started, and
       only a frame that was aborted or whose generation moved on goes back
       on the drop path.
     - none
   * - ``otoe_rtx_index_chk``
     - A retire never meets an empty ring. A group row is taken only as the
       spare and only while no ring holds it, and is returned only by the
       session that took it. Rows owned, in the free list and spare always
       add up to the rows taken from the never-used range.
     - ``q_state_reg``, ``q_kind_reg``, ``q_count``, ``q_session_reg``,
       ``gspare_valid_reg``, ``gnever_reg``, ``gfl_count_reg``
   * - ``otoe_rtx_room_chk``
     - No session's load, index slots or frame entries go below zero.
       ``cells_avail`` is the free count less the registered reservation, and
       ``cells_room`` never exceeds the quota less the load and the
       registered reservation. A reservation fits both published counts, and
       a drained session holds nothing. Each session's load plus its
       registered reservation equals its cells reserved and not yet taken
       plus its cells taken and not yet spliced, neither below zero, and a
       splice never returns more cells than the session has taken. The
       reserved total plus the registered reservation equals the cells
       reserved and not yet taken, the free count and every session's load
       add up to the buffer, the room register is the quota less the load,
       and the drained flag is exactly an empty session.
     - ``rsv_total_reg``, ``held_valid_reg``, ``held_session_reg``,
       ``held_cells_reg``, ``held_hit_reg``, ``room_reg``, ``drained_reg``
   * - ``otoe_dma_fifo_chk``
     - No push into a full FIFO and no pop of an empty one, because every
       instance pushes on an event and pops on a command. The count stays
       within the depth and equals the entries held, and the head entry is
       the oldest.
     - none
   * - ``otoe_regs_sess_chk``
     - A pipeline request is held until taken and only while the session
       block is busy, its answer comes while busy and ends it, no request
       leaves during the four-tuple check, a duplicate refusal leaves no
       request and ends the busy state, and only an accepted commit is
       broadcast.
     - none
   * - ``otoe_regs_tpl_chk``
     - Template word writes and descriptor commands never meet in a cycle,
       each follows a cycle with ``TPL_BUSY`` low, a word write never goes to
       a valid template, and a descriptor that sets a template valid follows
       a passed check.
     - none
   * - ``otoe_regs_irq_chk``
     - Causes stay set until an IRQ_CAUSE write, and an event, a pipeline
       refusal or a duplicate refusal is never lost, also when a write comes
       in its cycle.
     - none
   * - ``otoe_timer_wheel_chk``
     - Besides the hint handshake and the clock, every armed deadline that
       falls due is taken by the pipeline within ``SESSIONS`` + 1 cycles, not
       counting cycles in which a hint waited (Interface specification,
       Connection lifecycle, Timer latency). It keeps a shadow of the timer
       rows from ``tmw_*`` and prints the longest latency it saw.
     - none
   * - ``otoe_dma_desc_chk``
     - An OPEN, CLOSE or ABORT that is free to go is handed to the pipeline
       within ``SESSIONS`` + 8 cycles, not counting cycles in which the job
       queue, the ring's event room, an absorb or the pipeline held it back,
       and its completion follows 6 cycles after the hand-over, so the
       ``SESSIONS`` + 18 of the Interface specification (Submission ring,
       Completion time) holds. The host DMA unit testbench checks the first
       part only, because its pipeline stand-in answers after a random delay.
     - the queue heads, ``sends_open_reg``, ``cmd_wait_reg`` and the job
       reader

The retransmission buffer's checker asserts that no pin outlives its resend:
a pin is held only while a found read is open, and it is gone in the cycle
after ``rr_abort`` (``a_pin_in_read``, ``a_pin_not_after_abort``). The output
stage's checker follows each taken builder frame to its first beat and asserts
that every frame but a SYN, a raw frame or an RST that no fast-path frame
passed is refreshed there (``a_refresh_all``),
that a frame passed by a fast-path frame of its session leaves with a sequence
number and TSval no older than those of the frames that passed it, that a pure
ACK is dropped exactly when a committed frame of its session passed it and
otherwise leaves with an ACK number no older than the one it was taken with
(``a_drop_iff_same``, ``a_pure_ack_fresh``), that a SYN
never goes ahead of a queued fast-path frame of its own session, that the
checksum difference is ready before beat 6 loads, and that only a taken frame
that is not raw leads with its first beat (``a_bf_lead``). The scheduler's checker
asserts that an offered frame never stays ahead of a waiting retransmission
and that the builder takes only retransmission-class picks while a host
message is set aside. It also keeps a shadow of the retransmission request
queue and asserts that no request is dropped, overwritten or overtaken, that
no request arrives at a full queue and that ``rtq_afull`` is high whenever
fewer than ``RTQ_AHEAD`` entries are free. The shadow follows an ACK's trim of
the queue, so a request may leave unserved only when an ACK covered it or its
session was released. The scheduler's unit testbench
makes requests of one session and of several sessions on consecutive cycles
(the request order case and the one-session and four-session bursts) and
checks that every segment is resent once, in the order of the requests. In
the ACK trim case an ACK covers two of three requests of a session waiting
behind a held resend of another session and cuts into the third, and the
testbench checks that the resends are exactly the other session's segment and
the unacknowledged segments, with no lookup below snd_una. With
the hold stimulus (``+hold=1``) it also arms an ACK, SYN, FIN, RST, probe,
keepalive or host message of another session from 8 cycles before to 3 cycles
after a resend request under the builder hold, and fails any resend that is offered later
than ``RTX_LAT_BOUND`` (6) cycles after its request, the figure of an idle
port.
The fast-path unit testbench checks the fill at the output stage: with the port
free (no beat held, no taken frame waiting) and no fast-path frame accepted and
not started, an offered builder frame that may lead is taken at once and its
first beat is presented in the next cycle. It counts the leads with no feed, at
the cancel of a fast-path frame and at the late end of an aborted one, and fails
if the first or last of these never happened. The scheduler's unit testbench
lets frames lead at random, and every frame that may in its directed hold case,
where a message taken in the cycle before an ACK preview must still start after
the resend.

``otoe_fp_decide_chk`` keeps its own count of each session's reserved bytes
(grants less returns) and asserts that every accepted trigger and host grant
fits the session's credit mirror after those bytes, and that the decision's
counter plus the reservation still in flight equals the count
(``a_trig_credit``, ``a_host_credit``, ``a_reserved_exact``). The checker of
the execute stages asserts at every write-back that the credit stays within
the window and within cwnd less flight, or less pipe when the SACK slice
counts pipe, that a session that may not send gets none, and that a release
of reserved bytes comes with a record write (``a_credit_wnd``,
``a_credit_cwnd``, ``a_credit_closed``, ``a_rel_mirror``). The session-table
checker asserts that a release leaves with its write-back's credit in the
mirror and its length (``a_rel_credit``, ``a_rel_len``), and that a transmit
outcome waits at most 9 cycles unless receive events came closer than 8
cycles apart during its wait (``a_txo_wait_bound``), and that it gives way to
rx parse naming its session for at most 2 cycles of a wait (``a_txo_yield``). Its existing
``a_rxe_wait`` already bounds the wait of a receive event by 3 cycles. These are the properties of the formal proofs below.

The checkers of the host DMA and of the retransmission buffer also assert
that every SEND grant ends exactly once, taken by the builder or handed back
after a failed payload read, in the session's order and with its own length
(``a_grant_ends_once``), and that the cells handed back are held in the
session's reservation (``a_hrel_held``, ``a_hrel_entry``). The host DMA
checker also asserts that a waiting payload burst takes the read address
channel unless a ring burst already holds it (``a_ar_payload_first``). The
host DMA unit testbench has host memory answer in order in two phases, where
a line stand-in takes each granted message as the frame ahead of it leaves the
wire. With 320 messages of 64 bytes on 8 sessions, the wire must be busy in 98%
of the cycles while the store absorbs the backlog. With 384 messages of 1,460
bytes posted in runs of twelve per session on 16 sessions, a frame of the same
session as the one before it starts 7 cycles late, host memory leaves a cycle
out after 30% of its bursts, and the wire must again be busy in 98% of the
cycles over messages 24 to 216. A third phase posts eight NOPs behind a 16 KiB
RAW frame while the store holds SENDs of eight sessions that wait for credit,
and all eight must be taken in before the RAW frame's payload read ends.

The release rule for builder frames is checked at two places. The builder
checker counts the releases of each session and remembers the count under
which the frame in the builder, or the message set aside, was picked. It
asserts that no frame picked before a release of its session is taken by the
output stage afterwards, except a raw frame and a retransmission, which is
held back in the release cycle and dropped as stale after it
(``a_rel_no_take``, ``a_rel_rtx_hold``). A drained message must be one picked
before the release or picked as a drain, and it hands back its own length
exactly once, never while an earlier hand-back waits (``a_rel_drain_old``,
``a_rel_drain_len``, ``a_rel_hb_kept``). The output stage's checker asserts
that a taken frame whose session is released before its first beat loads, or
in that beat's cycle, is dropped at that beat (``a_drop_iff_same``), and that
a builder frame on the wire at its session's release, other than the
release's RST and a raw frame, presents its next new beat with ``tlast`` and
``tuser`` unless its last beat is already shown (``a_rel_cut``). The cut
frame's uncommitted cell-write end is held until the builder has let go of
the frame, and the checker asserts that it then leaves in that cycle and that
no later frame's start goes ahead of it (``a_end_held_out``,
``a_end_held_first``). The buffer checker asserts that a commit never parks for want of a row
(``a_no_commit_park``). The buffer's own testbench turns this one off, because
its ``ring`` case starts frames reserved before a release on purpose to
exercise the park.

Tests
-----

``make test-top`` builds the testbench into ``build/top/`` and runs the tests
listed in ``dv/tests/top_tests.txt``, every test on at least two fixed seeds
(a test is listed once per seed). Each run prints one ``PASS <test>_seed<N>``
or ``FAIL <test>_seed<N>: <reason>`` line, then the pcap check's line
``pcap_<test>_seed<N>`` and the session status line ``sesscnt_<test>_seed<N>``.
The target fails if a line fails that no known issue excuses (see Known
issues below), and an excused line is printed as ``KNOWN``. Logs and pcap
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
       largest latency is printed. Then the timer case by construction: the
       test reads ``TS_NOW`` until it moves to learn where ticks begin, sets
       ``KEEP_TICKS`` to 12 and places the third duplicate ACK's last beat
       from 24 cycles before to ``TIMER_BOUND`` + 24 cycles after the tick at
       which the session's keepalive falls due, 3 cycles apart, on sessions
       0 and 1. Only received segments re-arm the keepalive, and the second
       duplicate ACK is the last one before the third, so the tick is known.
       The test fails unless, for some session, a trial without a keepalive
       is followed 3 or 4 cycles later by one with a keepalive, which shows
       the expiry reaching the pipeline just before the third duplicate ACK.
       Last, eight RTO resends with ``RTO_MIN`` and ``RTO_MAX`` at 60 ticks,
       measured from the tick at which the expiry falls due to the resend's
       first beat and printed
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
     - first a sweep on an idle port with ``tready`` held high: one 128-byte
       order aborted two and one cycles before its first beat, which must
       send nothing, and one aborted in the cycle each of its 25 beats is
       first presented, which must end at that beat with ``tuser`` and status
       1. An order whose first beat does not come 3 cycles after its trigger
       (a frame of another kind got onto the port first) is tried again, up
       to five times. Then use case 2: 3,000 orders over all 64 sessions and eight templates,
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
   * - ``dr15_sack``
     - one session with SACK after 40 full segments of warm-up. Thirty
       1,448-byte segments with segment 21 lost and every ACK withheld, then
       one ACK of 1 to 20 with SACK 22 to 24. Exactly segment 21 must be
       resent. Then 30 segments with 5 and 25 lost, and the duplicate ACKs
       held until all have arrived, so that the first shows both holes.
       Exactly 5 and 25 must be resent, both within the budget
   * - ``dr20_top``
     - six cases in which the third duplicate ACK is released while other
       sessions' orders keep both fast-path slots busy, and the late segment
       then reaches the peer, whose ACK covers it. No covered segment may be
       resent more than 16 cycles after that ACK. Then the peer resets the
       connection right after the third duplicate ACK. Nothing of the
       session may follow 16 cycles after the RST, and the receive ring must
       get the reset event
   * - ``sack_rtx_race``
     - the late original reaches the peer while its resend is on the wire,
       so the peer's ACK of those bytes arrives during the resend. Then
       segments 2 and 4 of 8 are holes, segment 2 lost twice, and the late
       segment 4 reaches the peer during 4's resend, so that a SACK of it
       arrives while it is on the wire. Segment 2 comes back by the RTO
   * - ``newreno_two``
     - a session without SACK loses segments 2 and 5 of 8. Exactly 2 (after
       the third duplicate ACK) and 5 (after the partial ACK) must be resent,
       both within the budget, and no RTO may happen
   * - ``rto_backoff``
     - one segment dropped on every transmission with RTO_MIN 40 and RTO_MAX
       320 ticks. Each interval between resends must be twice the one before
       within 2 ticks, up to RTO_MAX. With the RTO limit at 7 the session
       must then send one RST (at the next new byte) after 6 or 7 resends,
       post a session event other than ESTABLISHED and send nothing more
   * - ``wrap_ws14``
     - window scale 14, two sessions (SACK and NewReno) whose ISS puts
       segment 9 of the lossy burst across 2^32. Segments 2 and 9 are lost
       on each. Exactly those must be resent, without an RTO
   * - ``dr14_persist``
     - the peer's window shrinks to 640 bytes, a 1,000-byte message waits,
       and the window update is lost, so only a persist probe and its answer
       can move the session on (DR-14). Then a zero window with the first
       two probes, one answer and the opening update lost. The probe
       intervals must not shrink. Then keepalives every 100 ticks with one
       keepalive and one answer lost, and at least three keepalives in 500
       ticks
   * - ``loss_1pct``
     - eight sessions with host messages and fast-path orders for 120,000
       cycles, the channel at 1% loss, 1% duplication and up to 40 cycles of
       delay in both directions. Every session's stream at the peer must
       equal what it committed, every resend must be explained, and the
       budget is measured at every recovery entry and partial ACK
   * - ``newreno_stream``
     - eight sessions without SACK, each losing segment 2 of 10 while it
       still sends its own new data, so that the third duplicate ACK arrives
       between data frames. The message length is stepped by 40 bytes from
       session to session to move the ACK against the frame boundaries.
       Exactly segment 2 must be resent, within the budget
   * - ``life_active_close``
     - data both ways with a fast-path order, then CLOSE behind three host
       messages that wait for a zero window and a SEND after the CLOSE
       (status 1). The FIN must follow the last data byte, a trigger right
       after the CLOSE completes and one in FIN_WAIT_2 must be refused (reason
       2), and the session must still take peer data in FIN_WAIT_2. The
       peer's FIN moves it to TIME_WAIT (event 6), a repeat of that FIN must be
       answered with an ACK and restart the timer, an OPEN in TIME_WAIT
       completes with status 1, and the closed event must come ``TW_TICKS``
       (300) to 320 ticks after the repeat. The same four-tuple then reopens
       with a new ISS and carries data both ways
   * - ``life_passive_close``
     - the peer's data and FIN, event 6 after the last MESSAGE record, data
       after the FIN refused by the peer model and, sent anyway, neither
       delivered nor acknowledged beyond the FIN. Host messages and a
       fast-path order in CLOSE_WAIT, then CLOSE through LAST_ACK to the
       closed event, and a trigger, a SEND and a CLOSE afterwards (reason 2,
       status 1, status 1)
   * - ``life_simul_close``
     - session 0: the peer ignores the engine's FIN and sends its own, so the
       engine goes through CLOSING (event 6), must resend its FIN on the RTO
       with the same sequence number, and reaches TIME_WAIT and the closed
       event. Session 1: the peer's FIN carries the ACK of the engine's FIN,
       so FIN_WAIT_1 goes straight to TIME_WAIT
   * - ``life_spec_ack_rst``
     - an ACK for a host message whose last beat arrives in the fourth beat of
       a 25-beat fast-path frame (the frame must commit with status 0), then
       an RST at ``rcv_nxt`` arriving the same way into a frame whose commit
       is due at its last beat. That frame must end early with ``tuser`` set
       and status 4, the reset event must follow, and nothing more may be
       sent. The delay from the RST's last beat to the frame's end is printed,
       and the Interface specification allows 21 cycles
   * - ``life_rst_states``
     - ABORT with four fast-path frames unacknowledged, repeated over 18
       connections of one session with a quota of 8 cells, each RST checked
       against ``snd_nxt`` and ``rcv_nxt`` and the quota refilled exactly
       (the fifth frame refused with reason 8) after every reopen. In
       SYN_SENT a SYN-ACK with a bad ACK (RST expected), RSTs without the
       right ACK (dropped) and one that acknowledges the SYN (event 2). In
       ESTABLISHED, FIN_WAIT_2 and TIME_WAIT, RSTs below and above the window
       (no answer), in the window (challenge ACK), a SYN (challenge ACK) and
       at ``rcv_nxt`` (event 2, no answer). RSTs for data with ACK and a FIN
       without ACK in CLOSED, an old segment in TIME_WAIT (ACK), and a segment
       of no session passed to the host with no answer
   * - ``life_dead_peer``
     - SYN to a silent peer with ``SYN_RETRIES`` 2 and ``RTO_MAX`` 200: three
       SYNs 100 and 200 ticks apart and the open-failed event 500 ticks after
       the first. Keepalives every 50 ticks (``KEEP_TICKS``) that the peer
       answers, then three unanswered ones (``KEEP_PROBES`` 3) and the RST and
       reset event. Eight zero-window probes without a reset
   * - ``life_idle_ack``
     - sessions in ESTABLISHED, CLOSE_WAIT and FIN_WAIT_2, the clock preset to
       25 ticks below 2^30 after their last segments, twice. Each must send
       exactly one pure ACK at ``snd_nxt`` with a TSval 2^30 (within one tick
       earlier and four later) after its last segment, and the peer must take
       the data that follows
   * - ``life_paws_wrap``
     - both timestamp clocks preset just below 2^32 before the handshake and
       30 rounds of data both ways across both wraps, then a peer segment with
       a TSval from before the wrap, which must be dropped, answered with an
       ACK and not delivered
   * - ``life_send_slverr``
     - a 1,400-byte SEND whose payload read gets SLVERR (status 4), then with
       the peer's ACKs held four SENDs that need exactly the initial cwnd
       (4,344 bytes at an SMSS of 1,448), the session's quota (69 cells) and
       its burst of tokens.
       All of them must reach the peer without an ACK
   * - ``life_dup_tuple``
     - configuration commits of a four-tuple that a configured, an open and a
       closed session already has (``REFUSED``, ``DUPLICATE`` and
       ``CFG_ERROR`` expected), commits that differ in one field and a
       recommit of a session's own tuple (accepted). The session whose commit
       was refused must still open on its old tuple
   * - ``selftest_life_peer``
     - a check of the peer model alone. Engine segments made by hand go
       straight into the peer, and its answers are checked and taken from the
       channel before the engine sees them: FIN after data and again, data and
       FIN in CLOSE_WAIT, LAST_ACK, FIN_WAIT_1 to TIME_WAIT with a restart by
       a repeated FIN, CLOSING, a FIN that acknowledges the peer's, a
       keepalive, RSTs beside and at ``rcv_nxt`` and a silent peer
   * - ``rx_stall``, ``rx_stall_irq``
     - the host stops reading a 4 KiB receive ring while the peer sends
       session 0 24 to 40 segments of 1,448 bytes, and session 1 goes on with
       fast-path orders and host messages and takes their ACKs. The peer goes
       back to its ``snd_una`` after 12,000 cycles without progress, and the
       host reads again once the peer has resent everything. While stalled,
       the ring must have no room for another segment's record, the payload
       buffer must hold 11 segments of 91 rows, every commit and SEND of
       session 1 must reach the peer, its ``SND_UNA`` must equal the peer's
       ``rcv_nxt``, and no ACK of session 0 may move or change its window.
       Each segment of session 0 is sorted from the ports as delivered,
       refused in order, or beyond or below ``rcv_nxt``. A segment in order counts as delivered when the
       engine's first ACK past its end follows it with no later copy in
       between. ``RX_PAYLOAD_FULL``, the session's ``DROPS`` and ``RCV_NXT``
       and its number of MESSAGE records are checked against that sort, and
       ``RX_RING_DROP`` must stay 0, because segments of a session never
       count there and no raw frame is sent. Every byte must reach the ring
       in order. ``rx_stall_irq`` is the same with the host taking
       interrupts, and it stops by masking them
   * - ``outcome_hold``
     - session 0 gets 1,000 rounds of two triggers 1 to 9 cycles apart, with
       host messages before and after them, while the receive port runs at
       line rate with 6-byte peer segments on sessions 0 to 3 and pure ACKs
       on sessions 2 and 3, so that delayed ACKs and RTO timers run and the
       execute pipeline is busy when the session's outcomes come back.
       Session 1 gets host messages and orders too. Besides the usual checks,
       every pure ACK must carry its session's next new byte. At least one
       round must send both frames, and the test prints how soon the
       session's builder frames followed its fast-path frames and needs at
       least one within 64 cycles
   * - ``dr22_holes``
     - DR-22 on two SACK sessions after 40 full segments of warm-up each. On
       each, 12 segments with 2, 3 and 6 lost, the duplicate ACKs held until
       all have arrived, and then only the first of them sent. It SACKs 4 to
       5 and 7 to 12, so that one ACK reveals all three losses. Exactly 2, 3
       and 6 must be resent, once each and in that order, each within the
       bound of the rule for every lost segment that one ACK reveals, from
       that ACK. The test's list of resends shows a segment resent twice,
       and the pcap check passes only resends that the channel explains
   * - ``loss_scale``
     - ``loss_1pct`` at the scale of the requirements: all 64 sessions open,
       every fourth without SACK (NewReno), every eighth with the peer's
       window scale 14 and an ISS 2,000 to 7,800 bytes below 2^32, so that
       most of its losses fall after the wrap. Host messages come in bursts
       of 12 to 24 on one session, so that a lost segment usually has three or
       more behind it and the third duplicate ACK arrives well before the RTO.
       Most are 40 to 200 bytes long, which keeps the frame
       count high, and one in twenty is 1,448 bytes. The host keeps 64 SENDs
       waiting for completion. Fast-path orders and peer data run alongside
       at 1% loss, 1% duplication and up to 40 cycles of delay both ways
       until the channel has dropped 300 frames in each direction, and the
       peer goes back to its oldest unacknowledged byte after 8,000 cycles
       without progress. Every stream at the peer must be exact, every
       resend explained by the channel (and so by tshark), and every fast
       retransmission, partial-ACK resend and SACK resend is measured with
       the rule for every lost segment that one ACK reveals. At least 100
       resends must be measured, and the largest latency is printed with
       its bound. At least one window-scale 14 session must cross 2^32. One seed takes longer than
       the 600-second wall-clock limit of a CI test, so the test is not in
       ``dv/tests/top_tests.txt``. ``make test-loss-scale`` runs it on the
       seeds in ``LOSS_SCALE_SEEDS`` (1 and 2) with a limit of two hours
   * - ``rel_abort``, ``rel_rst``, ``rel_rto_limit``
     - a release by ABORT (with an OPEN right behind it in the ring), by an
       RST at ``rcv_nxt`` and by the RTO limit (2, with ``RTO_MIN`` and
       ``RTO_MAX`` at 40 ticks and a silent peer). Data is in flight and
       unacknowledged, and every byte committed or fetched for the other
       session, and for the session itself unless its peer is silent, has
       reached the peer. ``tready`` is then held low under a committed order of
       another session, and a SEND of the session and, two cycles later, an
       undecided order of it queue behind that frame before the release. The order must
       end with status 4 and the SEND must complete with status 0 or 1. From
       the cycle before the abort outcome, another session triggers every
       cycle, and its order in the cycle after the outcome must be accepted
       into the freed slot. The old order's late field and abort follow and
       must count as stale and leave the new order's frame alone. After
       ``tready`` is released, no frame of the old connection may start
       after the abort outcome except the release's own RST (ABORT and RTO
       limit, at ``snd_nxt`` and ``rcv_nxt``), and none at all after the
       peer's RST. The session then reopens and its quota of 32 cells must be
       filled exactly (16 orders accepted, the 17th refused with reason 8).
       ``rel_rst`` repeats the release with the session's own committed
       order held on the wire, which must end with ``tuser`` and status 4
   * - ``dr23_top``
     - six releases as above, by ABORT and RST in turn, with the stale late
       field and abort 2 to 7 cycles after the new order's accept
   * - ``rel_rounds``
     - twenty releases and reopens of one session as above, by ABORT and RST
       in turn, every fourth with the session's own order on the wire, while
       the other session sends host messages and orders
   * - ``rel_cut``
     - four releases of one session, by ABORT and by an RST at ``rcv_nxt`` in
       turn, while its 1,400-byte SEND is on the wire with ``tready`` high. An
       undecided order of the session is placed a few cycles before the
       release. The frame must end with ``tuser`` and fewer beats than the
       whole frame, its last beat presented no later than the order's abort
       outcome and, for the RST, within ``RST_ABORT_BOUND`` cycles of the
       RST's last beat. The SEND must have completed with status 0, the peer
       must have taken no byte of it, and after an ABORT the release's RST
       must follow. Two more releases by RST come while a SEND's payload read
       is held by a memory latency of 3,000 cycles, and that SEND must
       complete with status 1. After each release the session reopens and its
       quota of 32 cells must be filled exactly
   * - ``life_fin_limit``
     - with ``RTO_LIMIT`` 3 and the RTO at 40 ticks, a silent peer after a
       CLOSE in ESTABLISHED (FIN_WAIT_1) and after a CLOSE in CLOSE_WAIT
       (LAST_ACK). Each must send its FIN four times at the same sequence
       number, 40 ticks apart, then an RST at the FIN's sequence number plus
       one with event 2, and be CLOSED
   * - ``life_fw2``
     - ``FW2_TICKS`` reads 0 after reset and reads back a write. With 0 a
       session stays in FIN_WAIT_2 for three times the test's timeout. With
       60 ticks, a session whose FIN was acknowledged must be in FIN_WAIT_2
       half way, post event 7 between the tick ``FW2_TICKS`` after the ACK
       and that tick plus one tick, ``TIMER_BOUND`` and the host's polling
       (3,000 cycles), send nothing, be CLOSED and open again
   * - ``life_keep_latency``
     - a session left idle, then ``KEEP_TICKS`` set to 20, and a peer that
       answers eight keepalives. Each keepalive's first beat is measured from the tick
       ``KEEP_TICKS`` after the tick of the last segment received, and must
       be no later than ``TIMER_BOUND`` + 16 cycles after it
   * - ``life_rst_commit``
     - eight rounds in which a 128-byte order committed one cycle after its
       trigger is on the wire (``tready`` held high) and an RST at
       ``rcv_nxt`` ends 2 to 16 cycles after its first beat. The frame must
       end with ``tuser`` (status 4) within ``RST_ABORT_BOUND`` cycles of the
       RST's last beat, the reset event must follow, and the session reopens
   * - ``life_open_after_fail``
     - two SENDs queue behind a frame held on the port, and a third gets
       SLVERR on its payload read (status 4, submission ring halted and
       restarted). ABORT and OPEN follow at once. The OPEN must complete
       with status 0 once the failed SEND's cells are back, the session
       must reach ESTABLISHED, and its quota of 32 cells must then be filled
       exactly
   * - ``life_commit_una``
     - twelve committed 128-byte orders, each followed by an ACK of its
       bytes made by the test, whose last beat comes 0 to 11 cycles after
       the order's last beat, so that the ACK can reach the pipeline before
       the order's commit reaches the retransmission buffer. No order may be
       resent in the 200 ticks that follow, and the quota of 32 cells must
       then be filled exactly
   * - ``dr21_top``
     - the four ways a resend ends (DR-21), on a session with a quota of 32
       cells. The first data segment of four is lost, and after three
       duplicate ACKs the resend must go out whole. Twice it is held back
       behind a committed order of another session that waits on the port
       with ``tready`` low, while the lost segment reaches the peer 0 or 60
       cycles after the third duplicate ACK and its ACK covers it. Then it is
       held the same way while the session is released by an ABORT and by the
       peer's RST. In these four cases no resend may follow once ``tready``
       is released, and after the ABORT only its RST at the next new byte.
       Last, an RST at ``rcv_nxt`` goes in as the resend's first beat is
       presented, with ``tready`` high, and the resend must end with
       ``tuser`` within 21 cycles of the RST's last beat. ``FAST_RTX`` must
       count the request in every case. Each case prints the ending it
       reached and fails when that is not the one it drives. After each,
       the session (reopened after a release) must take exactly 32 one-cell
       orders with ACKs held, and refuse the 33rd with reason 8
   * - ``tpl_rewrite``
     - eight rewrites of a template while a committed frame of it waits on
       the port at its first beat or is queued behind an order of another
       session that holds the port. While the template is valid, a word write
       and a descriptor command must be refused. After the invalidate, a
       trigger of it is refused with reason 7. In four rounds a word write
       follows, ``TPL_BUSY`` must read high while the frame is held, a
       descriptor command in that time must be refused, and no ``STATUS``
       read before the frame's outcome may show ``TPL_BUSY`` low. In the
       other four only a new descriptor (length, late fields and
       compensation field) is marked valid at once. The frame's late fields
       arrive after the rewrite, and the frame must carry the old bytes and
       descriptor. The next trigger must carry the new template
   * - ``fp_commit_abort``
     - a 64-byte order committed in the cycle after its trigger and aborted
       at every offset from the cycle before its first beat to its last
       beat, first with ``tready`` high and then with 70% ``tready``. Every
       case must end with status 1, an abort before the first beat must send
       nothing and give sequence 0 one or two cycles later, and the peer's
       stream must hold only the orders committed in between
   * - ``abort_behind_send``
     - an ABORT behind a 100-byte SEND that waits for a zero window, whose
       probes the peer answers with window 0, and behind SENDs that wait for
       cwnd while the peer acknowledges nothing. The ABORT must complete
       with status 0 within ``SESSIONS`` + 18 cycles plus 600 for the ring
       fetch, the completion write and the host's poll, its RST must carry
       ``snd_nxt`` and ``rcv_nxt``, and the waiting SENDs must complete with
       status 1
   * - ``rx_fin_flood``
     - 48 sessions open, ``RQ_ENABLE`` cleared and a FIN from every peer.
       Once the engine has acknowledged all 48 FINs and every session reads
       CLOSE_WAIT, the ring is enabled and after 20,000 cycles there must be
       exactly one event 6 for each session, and ``RQ_DROP`` must read 0
   * - ``event_order``
     - the receive ring order of one connection: its MESSAGE records, then
       event 6, then the end event. Session 0 receives 2,000 bytes and a FIN
       and closes through LAST_ACK with the ring off, session 1 receives
       9,000 bytes and a FIN with the ring on and a host that stops reading
       until the session is CLOSED, and session 2 receives 2,000 bytes with
       the ring off and is then reset by the peer
   * - ``wscale_change``
     - session 0 committed with ``RCV_WSCALE`` 0, then ``RCV_WSCALE`` 9 and
       ``RCV_WND`` 2^20 written while every session is CLOSED, session 1
       committed and both opened. Both SYNs must offer 9, and every later
       segment's window, scaled by the offered shift, must equal ``RCV_WND``
   * - ``init_window``
     - the RFC 5681 initial window of sessions with SMSS 1,238 and 1,448
       after a clean handshake (3,714 and 4,344 bytes in three segments) and
       with SMSS 1,448 after a lost SYN and after a lost SYN-ACK (one
       segment). ``CWND`` is read after the handshake, and the new data sent
       in 2,000 cycles with the peer's ACKs held must stay within the window
   * - ``rst_closed_last``
     - two ACK segments with random numbers to a configured session in
       CLOSED, the second 0 to 20 idle cycles after the first. An RST for
       the second, with sequence SEG.ACK and ACK SEG.SEQ + SEG.LEN, must
       always go out
   * - ``ack_forward``
     - 22 trials over eight sessions, half on a session with timestamps and
       half on one without. Six data segments are lost, the RTO resends the
       first and the peer then sends 200 bytes, and an order (or, in every
       fourth trial, a SEND) follows 0 to 40 cycles after their last beat. A
       monitor on the transmit port checks that no frame of a session
       carries an older ACK number or TSecr than an earlier frame, and that
       each ACK number covers every in-order peer segment that ended 21
       cycles or more before the frame's first beat and nothing that ended
       after it
   * - ``rtx_phase``
     - NewReno sessions 0 (66-byte ACKs) and 3 (54-byte ACKs) in turn lose
       the first of four segments. In 34 trials sessions 1 and 2 keep two
       SENDs of 60 to 1,448 bytes unfetched, and the third duplicate ACK is
       aimed to end 12 cycles before to 4 after the last beat of one of their
       frames. In 42 trials the port is idle and one SEND of session 1 or 2 is
       submitted so that its frame starts about 8 cycles before to 12 after
       the ACK's last beat. Every resend is measured by the Retransmission
       timing rule, in which a builder frame that starts after the ACK gets
       no allowance
   * - ``rto_partial``
     - six NewReno sessions, each with 12 to 20 segments of 200 bytes in
       flight, the one at offset 1,800 lost and every peer frame lost until
       the RTO. 20 to 200 cycles after the RTO's first resend a partial ACK of
       offset 800 arrives and 10 to 150 cycles later one of 1,800. The segment
       at 1,800 must follow within the Retransmission timing rule, and from
       the RTO on no resend may start above a byte that was neither resent
       nor acknowledged
   * - ``sack_own_frame``
     - a SACK session with seven 100-byte segments out, the first, third and
       fifth lost, then a 70-byte SEND. The peer's ACK of the first segment
       with three SACK blocks ends 3 cycles before to 8 after the last beat of
       the SEND's frame, one trial a cycle, with ``tready`` high. The resend
       of the first segment is measured by the Retransmission timing rule
   * - ``sack_hole_range``
     - a SACK session warmed up to a cwnd of about 48,000 bytes sends thirty
       1,000-byte segments, the first 15 lost and the peer silent. One ACK of
       the first SACKs the rest, so on entry the 15,000-byte hole fits in
       ``cwnd - pipe`` and all 15 must be resent on that ACK within the
       timing rule. A second session loses 27 and gets the SACK of the last
       three, a hole that must be cut. In both cases every lost segment must
       be resent exactly once and no SACKed one
   * - ``fill_98_8s``, ``fill_98_1460_8s``, ``fill_98_64_8s``
     - the fill tests above with host messages on sessions 0 to 7 only (the
       requirement's bound) and orders on sessions 8 to 11. Besides the
       whole window, every consecutive window of 2,000 cycles in it must
       reach 98%, and the worst is printed
   * - ``fill_phase_8s``
     - eight sessions, the even ones with timestamps (130-byte frames of 64
       bytes of payload, 17 beats) and the odd ones without (118 bytes, 15
       beats), each kept with at least four 64-byte SENDs ahead of the wire,
       ``tready`` high and the peers acknowledging every segment. One message
       of 65 to 300 bytes moves the phase before each of 30 measurements of
       2,000 cycles, and every measurement must reach 98%. The worst is
       printed
   * - ``hold_flood``
     - NewReno session 0 loses the first of four segments. After the first
       two duplicate ACKs, session 1 (SACK) floods the receive port for 900
       cycles with pure ACKs, one idle cycle between them, each with one
       D-SACK block below the ACK number, which keeps the builder hold up. Sessions 2 and
       3 submit two 1,448-byte SENDs each. Host memory answers with a fixed
       latency, so a SEND's frame starts a fixed time after its submission
       on an idle port, which is timed first and must not vary by more than
       3 cycles. In 31 trials the SENDs are submitted so that the first is
       ready 40 cycles after the flood's hold has started, and the third
       duplicate ACK is aimed to end 50 to 80 cycles after the first flood
       ACK's last beat, one trial a cycle. In 16 trials the SENDs follow the
       first flood ACK, and the ACK is aimed from 12 cycles before to 3 after
       the first SEND's start on an idle port. In 16 more the ACK ends 100 to
       400 cycles after the first flood ACK, 20 apart. The flood's ACKs end 22
       cycles apart or closer, so the SENDs wait for the flood to end. Every
       resend is measured by the Retransmission timing rule, no SEND frame may
       start within 59 cycles of the first flood ACK's last beat or within 20
       cycles after the last beat of any candidate ACK the test sent, and the
       first SEND frame must start by the latest of its ready cycle, 23 cycles
       after the last beat of the last segment that may hold the builder (20
       of hold and 3 to the first beat) and 3 cycles after the last beat of
       the frame before it. Every message must reach the peer exact.
       Each trial prints the SEND frames' first beats against the ACK
   * - ``ack_behind_data``
     - Eight NewReno sessions, the even ones with timestamps, and an idle
       transmit port. In each of 16 trials a session loses the first of four
       to six segments and its first two duplicate ACKs are taken. Then the
       peers of other sessions send data (64 to 400 bytes, one segment in
       trials 0 to 7 and two back to back from two sessions in trials 8 to
       15), and the third duplicate ACK follows 0 to 4 idle cycles after the
       last data beat. The ACK must end in the aimed cycle and the resend is
       measured by the Retransmission timing rule
   * - ``dupack_order``
     - Three NewReno sessions with timestamps, one a case, each trial a
       burst of 8 segments with the second lost and the peer's duplicate
       ACKs held. DROPS, DUP_ACKS and RETRANSMITS are read through a status
       read before each trial and at each step. Case 1 (2 trials): D1 and D2
       are taken, then the ACK the peer built between them (TSval between
       theirs) 0 or up to 41 idle cycles behind D2. It must be answered and
       dropped (DROPS + 1, DUP_ACKS + 2, no resend in 200 cycles), and D3
       then starts the resend. Case 2 (38 trials, every gap of 0 to 18 idle
       cycles): an exact copy of D2 right behind it must count as the third,
       and with the peer's ACK of the first segment lost, a copy of the ACK
       that moves snd_una must count as the first. Case 3 (3 trials): a pure
       ACK built with a data segment of the peer and delivered after it, so
       that only the sequence test rejects it, must be dropped and not
       counted. Every resend is measured by the Retransmission timing rule
   * - ``ooo_dupacks``
     - Two sessions with timestamps and an idle transmit port. In 8 trials
       the peer holds back a segment at rcv_nxt and sends the next 3 to 11
       segments (40 to 64 bytes each) out of order, 0 to 3 idle cycles
       apart, so that their last beats are 14 to 20 cycles apart. In 4 more
       trials it sends 3 to 7 segments that repeat bytes below rcv_nxt in the
       same way. Within 400 cycles each segment must be answered by its own
       pure ACK of rcv_nxt, and no other pure ACK of the session may go out.
       After an out-of-order trial the whole range goes in order and must
       reach the host exact
   * - ``hold_syn_rst``
     - NewReno sessions 0 (66-byte ACKs) and 1 (54-byte ACKs) in turn lose
       the first of four segments. With the host's polls held and a fixed
       memory latency, an OPEN of a configured session (its SYN) or an
       ABORT of an established one (its RST) is submitted so that on an
       idle port its first beat would come 6 cycles before to 5 after the
       third duplicate ACK's last beat, one trial for each offset, ACK size
       and kind (48 trials). The latency from submission to first beat is
       first timed on an idle port and must not vary by more than 3 cycles.
       The resend is measured by the Retransmission timing rule. The opened
       session must reach ESTABLISHED and carry a message, and the aborted
       one must send exactly one RST, at its next new byte, and nothing
       else

Cover points
------------

These are the cases the tests must reach. Each one is a cover property or a
covergroup in a cover module of ``dv/cover/``, bound into its unit from the
unit's bind file in ``dv/binds/`` next to the unit's checkers, so the unit
tests and the top-level tests both count it. Only ``otoe_top_cover`` is bound
in the top-level testbench alone. ``make coverage`` reads the hits from the
coverage data and fails on a cover point that no run hit unless it is listed
as a known issue (``cover_<name>``). A covergroup is reported bin by bin.

.. list-table::
   :header-rows: 1

   * - Case
     - Cover point
   * - Trigger at every cycle offset from 8 before to 5 after the last beat
       of a host frame, and from 5 before to 5 after the last beat of a pure
       ACK (offset 0 is a trigger in the cycle of the last beat)
     - ``cg_trig_before_host_end``, ``cg_trig_after_host_end``,
       ``cg_trig_before_ack_end``, ``cg_trig_after_ack_end``
   * - Trigger into each slot, and into one slot while the other holds a frame
     - ``c_trig_slot0``, ``c_trig_slot1``, ``c_trig_behind_slot0``,
       ``c_trig_behind_slot1``
   * - Abort while queued, in the cycle before the first beat, at the first,
       an inner and the last beat, and at a beat waiting for ``tready``
     - ``c_abort_queued``, ``c_abort_before_first_beat``,
       ``c_abort_first_beat``, ``c_abort_inner_beat``, ``c_abort_last_beat``,
       ``c_abort_waiting_beat``
   * - Late field taken while its frame streams, missed, in the cycle of an
       abort, and the last enabled late field in the cycle of an abort
     - ``c_late_taken_streaming``, ``c_late_missed``, ``c_late_with_abort``,
       ``c_last_late_with_abort``
   * - Late field and decision with a stale tag, decision for a closed frame,
       tag reused after eight accepts into one slot
     - ``c_late_stale``, ``c_decide_stale``, ``c_decide_closed``,
       ``c_tag_reuse``
   * - Every refusal reason (1 to 9)
     - ``cg_trig_refusal``
   * - Strategy abort at every beat of a 128-byte order, and aborts, late
       misses and missing decisions on every session
     - ``cg_abort_beat_128``, ``cg_outcome_abort_session``,
       ``cg_outcome_late_session``, ``cg_outcome_nodec_session``
   * - Submission ring and receive ring wrap, PAD record
     - ``c_sq_wrap``, ``c_rq_wrap``, ``c_rq_pad``
   * - Completion statuses 0 to 5
     - ``cg_completion_status``
   * - Interrupt raised by the record count and by the moderation timer, and
       a record whose interrupt is masked
     - ``c_irq_count``, ``c_irq_timer``, ``c_irq_masked``
   * - Received data out of order and overlapping ``rcv_nxt``, back-to-back
       frames of at most 64 bytes, a run of eight ACKs of one session
     - ``c_rx_out_of_order``, ``c_rx_overlap``, ``c_rx_short_back_to_back``,
       ``c_rx_ack_run``
   * - Reset while frames are on both MAC ports and AXI4 bursts are
       outstanding
     - ``c_reset_in_traffic``
   * - Every transition of the lifecycle table, by the states before and
       after, and the peer's FIN again in TIME_WAIT
     - ``cg_lifecycle``, ``c_time_wait_fin_again``
   * - RST below, at, inside and above the window in ESTABLISHED, FIN_WAIT_2
       and TIME_WAIT, and in SYN_SENT with and without the ACK of the SYN
     - ``cg_rst_window``, ``c_rst_syn_sent_acked``, ``c_rst_syn_sent_unacked``
   * - Sequence space in flight across 2^32 with window scale 14
     - ``c_seq_wrap_ws14``
   * - A peer TSval newer than TS.Recent across the wrap of the peer's clock,
       an older one across it (PAWS drop), and the wrap of the engine's clock
     - ``c_paws_newer_across_wrap``, ``c_paws_older_across_wrap``,
       ``c_ts_clock_wrap``
   * - An ACK and an RST of the session whose fast-path frame is on the wire
       as they enter the execute stages
     - ``c_ack_during_fast_path_frame``, ``c_rst_during_fast_path_frame``
   * - A SACK block over bytes of the retransmission on the wire
     - ``c_sack_over_retransmission``

These cases of the test plan have no cover point yet. The tests named for
them check them, but no coverage data shows that they are reached:

* Third duplicate ACK ending at every offset from 8 before to 5 after the
  last beat of a host frame, and with fast-path frames queued ahead of the
  resend (``rtx_latency``).
* Transmit outcome and status read of the same session in the 8 cycles before
  the third duplicate ACK's last beat (``rtx_hold``).
* Covering ACK while a resend waits behind fast-path frames, and a host abort
  while a resend waits (``rtx_stale``).
* Each case of the RST generation table, apart from the states it is
  reached in (``life_rst_states``).
* A message across segments and several messages in one segment
  (``rx_stream``, ``unit-rx_parse``).
* More reopens of one session than its generation counter counts, each after
  an abort with cells in use (``life_rst_states``).

Coverage
--------

``make coverage`` runs every unit test and the top-level tests on builds
instrumented with Verilator's line and user coverage (``--coverage-line
--coverage-user``), with assertions on, and each run writes its own data file
to ``build/coverage/data/``. The configuration file
``dv/coverage/otoe_cov.vlt`` switches coverage off for the testbenches, the
cover modules and the checkers, so the figures count the RTL of ``rtl/*.v``
alone. ``dv/scripts/coverage.py`` merges the files by source position, over
every build and parameter set, and writes ``build/coverage/report.txt`` and
the list of missed lines and branches, ``build/coverage/missed.txt``.

A line counts as run when a block or branch arm that holds it ran. A branch
is one arm of an ``if``, ``else``, ``case`` item or ``?:``. Code that no
build elaborates, such as a generate branch for a parameter value that no
test uses or the ASAP7 macro side of the RAM wrappers outside ``unit-ram_map``,
has no coverage point and counts in neither figure. Toggle coverage is not
measured, because it would grow the top-level build most and has no target.

The targets are 90% of the lines and 90% of the branches of the RTL, and
every cover point hit at least once. A line or branch may be left out only
through ``dv/coverage/exclusions.txt``, one range a line with its kind and
reason: unreachable by design, a defensive branch that a named assertion
shows is never taken, or a parameter value that the shipped builds do not
use. An entry that matches nothing fails the report. A missed target fails
``make coverage`` unless it is listed in ``dv/tests/known_issues.txt`` as
``coverage_lines``, ``coverage_branches`` or ``cover_<name>``.

In CI the unit and top-level test phases run on the instrumented builds, and
the coverage phase only reads their data, so the tests run once. Their
results and checks are the same as on the plain builds of ``make test``. The
unit mutants keep their plain builds. The top-level mutant row builds with
the instrumented flags, so that ccache gives it the objects of the CI's own
top-level build, and its test list stops at the first failure that no known
issue excuses (``TOP_STOP_AFTER_FAIL``).

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from the instrumented runs of every unit test and
every top-level test of the lists (185 runs), merged by
``make coverage-report``. Every test not listed as a known issue passed in
those runs, and the known issues failed with the same figures as on the plain
builds. The two entries of the exclusions file leave out the constant
functions that choose an ASAP7 macro in the RAM wrappers, which run at
elaboration only (93 lines and 43 branches). A unit groups the RTL files by
name: ``rx`` holds the receive parse and delivery files, ``sess_table`` the
session table and timer wheel, and ``top`` the top level and the RAM
wrappers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``fast_path``
     - 98.7% of 1,078
     - 97.3% of 339
   * - ``host_dma``
     - 99.3% of 803
     - 98.2% of 337
   * - ``regs``
     - 96.8% of 524
     - 93.4% of 197
   * - ``rtx_buf``
     - 99.8% of 996
     - 98.3% of 288
   * - ``rx``
     - 99.4% of 1,412
     - 98.7% of 459
   * - ``sess_exec``
     - 100.0% of 1,139
     - 99.3% of 550
   * - ``sess_table``
     - 100.0% of 208
     - 100.0% of 31
   * - ``top``
     - 100.0% of 38
     - 100.0% of 20
   * - ``tx_sched``
     - 100.0% of 791
     - 100.0% of 281
   * - All RTL
     - 99.3% of 6,989
     - 98.3% of 2,502

A covergroup is shown by its bins. Four bins were not hit and are listed as
known issues (below).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hits
   * - ``c_trig_slot0``
     - 22,844
   * - ``c_trig_slot1``
     - 11,593
   * - ``c_trig_behind_slot0``
     - 11,593
   * - ``c_trig_behind_slot1``
     - 4,399
   * - ``c_tag_reuse``
     - 4,268
   * - ``c_abort_queued``
     - 1,750
   * - ``c_abort_before_first_beat``
     - 237
   * - ``c_abort_first_beat``
     - 215
   * - ``c_abort_inner_beat``
     - 2,272
   * - ``c_abort_last_beat``
     - 68
   * - ``c_abort_waiting_beat``
     - 201
   * - ``c_late_taken_streaming``
     - 6,008
   * - ``c_late_missed``
     - 570
   * - ``c_late_with_abort``
     - 363
   * - ``c_last_late_with_abort``
     - 158
   * - ``c_late_stale``
     - 2,253
   * - ``c_decide_stale``
     - 2,529
   * - ``c_decide_closed``
     - 411
   * - ``c_sq_wrap``
     - 1,094
   * - ``c_rq_wrap``
     - 503
   * - ``c_rq_pad``
     - 325
   * - ``c_irq_count``
     - 41,582
   * - ``c_irq_timer``
     - 557
   * - ``c_time_wait_fin_again``
     - 140
   * - ``c_rst_syn_sent_acked``
     - 229
   * - ``c_rst_syn_sent_unacked``
     - 1,144
   * - ``c_rx_out_of_order``
     - 17,674
   * - ``c_rx_overlap``
     - 3,555
   * - ``c_seq_wrap_ws14``
     - 12
   * - ``c_paws_newer_across_wrap``
     - 597
   * - ``c_paws_older_across_wrap``
     - 689
   * - ``c_ts_clock_wrap``
     - 216
   * - ``c_reset_in_traffic``
     - 45
   * - ``c_rx_short_back_to_back``
     - 20,595
   * - ``c_rx_ack_run``
     - 8,805
   * - ``c_ack_during_fast_path_frame``
     - 6,340
   * - ``c_rst_during_fast_path_frame``
     - 2
   * - ``c_sack_over_retransmission``
     - 2
   * - ``c_irq_masked``
     - 39,752
   * - ``cg_abort_beat_128``
     - 24 of 25 bins hit, fewest hits 0, missed ``cp_beat.beat[4]``
   * - ``cg_completion_status``
     - 6 of 6 bins hit, fewest hits 20
   * - ``cg_lifecycle``
     - 16 of 18 bins hit, fewest hits 0, missed ``cp_transition.fin_wait_1_time_wait``, ``cp_transition.fin_wait_2_time_wait``
   * - ``cg_outcome_abort_session``
     - 64 of 64 bins hit, fewest hits 49
   * - ``cg_outcome_late_session``
     - 63 of 64 bins hit, fewest hits 0, missed ``cp_session.session[31]``
   * - ``cg_outcome_nodec_session``
     - 64 of 64 bins hit, fewest hits 6
   * - ``cg_rst_window``
     - 19 of 19 bins hit, fewest hits 1
   * - ``cg_trig_after_ack_end``
     - 5 of 5 bins hit, fewest hits 289
   * - ``cg_trig_after_host_end``
     - 5 of 5 bins hit, fewest hits 92
   * - ``cg_trig_before_ack_end``
     - 6 of 6 bins hit, fewest hits 187
   * - ``cg_trig_before_host_end``
     - 9 of 9 bins hit, fewest hits 83
   * - ``cg_trig_refusal``
     - 8 of 8 bins hit, fewest hits 238


Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal/`` at 4 sessions and
16 cells, two at a time, and gives each at most 600 seconds
(``FORMAL_JOBS`` and ``FORMAL_TIMEOUT`` change both). It prints one
``PASS formal_<proof>`` or ``FAIL formal_<proof>: <reason>`` line per proof
and closes with ``formal: N passed, N failed, N known``. A proof that ends in
anything but a pass fails, whether the solver found a trace, could not decide,
stopped on an error or ran out of time. Only a failure listed in
``dv/tests/known_issues.txt`` as ``formal_<proof>`` is reported as ``KNOWN``
and lets the target pass. Logs and traces go to ``build/formal/``.

Each proof has a harness (``dv/formal/<proof>.sv``) that instantiates the RTL
unit, drives its inputs and constrains them with ``assume`` to what the
Interface specification allows the rest of the design to do. Yosys takes
immediate assertions and single-expression clocked properties only, so the
harness states every property as an immediate assertion in a combinational
block. The same properties are also written as concurrent assertions in the
unit's bound checker, so that they run in the unit tests and the top-level
tests as well. A harness that follows one session picks it as an input that
the solver chooses and then holds, so the proof covers every session. The
retransmission buffer proofs follow one frame or one group row in the same
way, with a small state machine in the harness that tracks where it is, and
lemmas that tie that state to the queue entries and RAM rows that hold it.
Those lemmas are what lets induction close after one to four steps. The room
proof keeps its own ledger of every session's counts from the same events
instead, and each lemma ties one ledger to one register of the room.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Property
     - Abstraction
     - Method
     - Result
   * - ``sess_table_fwd``
     - ``otoe_sess_table``
     - Every event that enters the execute stages carries its session's record
       with every earlier write-back of that session in it (same-session
       forwarding)
     - The execute stages are a 3-cycle shift that carries a 4-bit count of
       the session's record writes, and every requester bundle is zero
     - ``abc pdr``, unbounded
     - proved
   * - ``sess_table_rel``
     - ``otoe_sess_table``
     - A release of reserved bytes (``rel_*``) leaves in the cycle that its
       write-back's credit reaches the mirror of its session, with that
       write-back's length
     - The execute stages are free inputs, except that a write-back that
       releases bytes also writes the record, which ``sess_exec_credit``
       proves
     - ``smtbmc`` with yices, k-induction of depth 8 (init of 4 sessions
       and a write-back fit in the base case)
     - proved
   * - ``sess_table_wait``
     - ``otoe_sess_table``
     - After init, a receive event waits at most 3 cycles and a transmit
       outcome at most 9 before the pipeline takes it. The 3 cycles are the
       same-session hold. An outcome can give way for 2 cycles to rx parse
       naming its session, wait for its own session's hold, then for a
       receive event of that session, which goes first, and then for that
       event's hold. The proof also asserts that the cycles of giving way are
       at most 2 and lie within the outcome's wait. With the bound set to 8
       the induction fails. No trace of a 9-cycle wait has been searched for
     - Requesters hold valid and session until ready, receive events come at
       most one every 8 cycles (Architecture document, Pipeline requesters),
       and the other requesters and the execute stages are free
     - ``smtbmc`` with yices, k-induction of depth 12 (depth 8 does not
       close)
     - proved
   * - ``fp_decide_credit``
     - ``otoe_fp_decide``
     - An accepted trigger or a host grant fits the session's credit mirror
       after every byte already reserved for it. The reserved-byte counter,
       plus the reservation registered in the last cycle, always equals the
       bytes granted less the bytes returned
     - Credit mirrors, template lengths, token bits and cell counts are free.
       Releases (``rel_*``, the dropped frame's bytes and ``hrel_*``) only
       return bytes still reserved for their session
     - ``smtbmc`` with yices after ``--syn``, 1-induction
     - proved
   * - ``sess_exec_credit``
     - ``otoe_sess_exec``
     - At every write-back with a record write and a credit above zero,
       ``snd_nxt - snd_una`` plus the credit stays within ``snd_wnd``, and
       within ``cwnd`` counted from flight, or from pipe when the SACK slice
       counts pipe. A session that is neither ESTABLISHED nor CLOSE_WAIT
       gets no credit. A release of reserved bytes always comes with a
       record write, so the credit mirror moves in the cycle the bytes are
       released
     - Events, records and configuration are free inputs in every cycle, so
       an event's record may hold any values
     - ``smtbmc`` with yices, k-induction of depth 5
     - proved
   * - ``rtx_writer_commit``
     - ``otoe_rtx_writer``
     - For any frame the solver picks at its ``cw_start_*``, the descriptor
       written at its first cell carries its start sequence, length, sum,
       session, generation, second cell and last cell, and is written only
       when the frame ended with commit and its generation is still the
       session's. Its index entry is offered once, with the low 18 bits of
       its start sequence, its session, generation and first cell, and only
       after every frame that started before it has left the commit queue.
       An aborted frame is never entered, and an aborted or stale frame's
       whole chain goes back on the drop path. ``end_rem`` is the
       reservation less the cells taken and never negative
     - The output stage keeps its frame protocol (start, words, end, at most
       ``ceil(len/32)`` words) and never pushes into a full queue, which
       ``a_ctl_room`` and ``a_word_room`` assert in simulation. The spare
       cell, the generations, the metadata port grants and the index's ready
       are free
     - ``smtbmc`` with yices, k-induction of depth 4
     - proved
   * - ``rtx_writer_reach``
     - ``otoe_rtx_writer``
     - Cover points of the same harness: the picked frame enters the index
       with two cells while another frame was ahead of it, an aborted picked
       frame goes back on the drop path, and so does a committed one whose
       generation moved on
     - as ``rtx_writer_commit``
     - ``smtbmc`` with yices, cover to depth 16
     - all three reached (steps 12, 5 and 5)
   * - ``rtx_index_rows``
     - ``otoe_rtx_index``
     - For any group row the solver picks, the row is handed out only while
       it is the spare and returned only by the session whose ring holds it
       in a live entry, so each row is taken and returned exactly once. The
       rows taken from the never-used range always equal the live entries of
       all rings, plus the free list, plus the spare, and a commit takes a
       row only when there is a spare
     - Lookups and index operations are free. A retire is taken only for a
       session whose ring is not empty, because the walker retires only what
       its peek found and nothing else retires (``a_retire_nonempty`` asserts
       it in simulation). The RAMs are a behavioural model with the
       wrapper's timing whose rows the harness can read
       (``dv/formal/ram_1r1w_flat.sv``)
     - ``smtbmc`` with bitwuzla, 1-induction. yices gave no answer in 10
       minutes on the same problem
     - proved
   * - ``rtx_room_counts``
     - ``otoe_rtx_room``
     - Every session's load plus the reservation registered in the last
       cycle equals its grants less its hand-backs (``rsv_rel_*`` and
       ``hrel_*``), the cells its frames returned at their end and its
       splices. The reserved total plus the registered reservation equals
       every grant less the hand-backs, the end returns and the cells taken,
       which is the reservations whose frames have not started plus what the
       writer's frame has left, and that split holds for each session alone.
       Each session's frame entries and slots match
       the model's, ``cells_avail`` is the free count, the room register is
       the quota less the load, ``cells_room`` stays within it, and the
       drained flag is exactly an empty session. Counts are compared modulo
       their width
     - Grants, hand-backs, splices, drops, commits, slot releases and the
       configuration are free in every cycle, with cell counts below 32. The
       writer takes one frame at a time, starts it, takes a cell or ends it
       in separate cycles, and ``end_session`` is its frame's session, as
       ``otoe_rtx_buf`` connects it. The harness's per-session counts are
       mapped to flops (``memory_map``)
     - ``smtbmc`` with bitwuzla, 1-induction
     - proved
   * - ``rtx_room_bound``
     - none (the ledgers that ``rtx_room_counts`` compares with
       ``otoe_rtx_room``)
     - The ledgers of ``rtx_room_counts`` (no room in this harness): for any
       session the solver picks, its ledger, the ledger of all other
       sessions and the free cells add up to the 16 cells, each stays
       between zero and 16, and a session's reservations not started plus
       what the writer's frame of that session has left never exceed its
       cells not yet taken, which never exceed its ledger
     - The release rules of the upstream units: a grant fits the free cells
       (``a_rsv_fits`` asserts it against ``cells_avail`` in simulation), a
       hand-back or a frame start takes back no more than the session's
       reservations not yet started, a splice returns no more than the
       cells the session has taken and not yet spliced, and the writer's
       order as in ``rtx_room_counts``. The other sessions are held to the
       same rules as one group
     - ``smtbmc`` with bitwuzla, 1-induction
     - proved
   * - ``fp_slot_own``
     - ``otoe_fast_path``
     - A trigger is accepted only into a free slot, and the slot then belongs
       to that trigger alone until its outcome. Every outcome carries the tag
       and session of the frame that holds its slot, and the slot is free from
       the next cycle, so an accepted trigger never gets a second outcome. A
       frame that never presented a beat hands its template length back with
       its outcome, to its session's reserved-byte count and on ``rsv_rel_*``,
       and a frame that started stays started and leaves its bytes to the
       pipeline
     - The template store, its reader and the beat assembly are cut out, so
       template lengths (1 to 128), valid bits, descriptors, beats and payload
       offsets are free, and a frame's last beat may come at any beat from 1
       to 24. Builder frames, mirrors, releases, late fields, decisions,
       ``m_axis_tx_tready`` and ``txo_ready`` are free inputs
     - ``smtbmc`` with yices, k-induction of depth 4
     - proved
   * - ``fp_outcome_bound``
     - ``otoe_fast_path``
     - For any accepted trigger the solver picks, the outcome comes within 52
       cycles, not counting cycles in which ``m_axis_tx_tready`` is low or the
       output stage takes, presents or drops a builder frame (Interface
       specification, Trigger, late fields, decision and outcome, Outcome
       bound)
     - as ``fp_slot_own``. The session table's ready for transmit outcomes is
       free, because the outcome pulse does not wait for it
     - ``smtbmc`` with yices, k-induction of depth 4
     - proved
   * - ``fp_slot_reach``
     - ``otoe_fast_path``
     - Cover points of the same harness: both slots held, a frame dropped
       before it started with its bytes handed back, a frame committed and
       sent, a slot taken again in the cycle after its outcome, and the picked
       trigger's outcome
     - as ``fp_slot_own``
     - ``smtbmc`` with yices, cover to depth 14
     - all five reached (steps 3, 3, 5, 4 and 3)

The writer proof shows that index entries leave in the order their frames
started, each with its own start sequence. That each entry lies above the
earlier ones of its session then follows from the scheduler's next-sequence
table, which the proof does not include. The proof does not follow the payload
words into the cell RAM either, and the cell free list that hands out the
spare is outside it.

The cover points of ``rtx_index_rows`` were checked once with
``bash dv/formal/run_formal.sh rtx_index_reach`` (bitwuzla, cover to depth
44): once every row has been used, another row is taken while the picked row
waits in the free list (step 34), and the picked row is taken again from the
free list (step 37). That run took 621 seconds, so it is not in
``make formal``.

``rtx_room_counts`` shows that every grant, hand-back, end return, cell taken
and splice enters the room's counts exactly once and in the right cycle. It
compares the counts modulo their width, 32 for the cell counts at 16 cells.
``rtx_room_bound`` shows that under the release rules the same ledgers stay
between zero and 16. Its one assumption that refers to the room, a grant
that fits the free cells, holds because ``cells_avail`` equals the free
ledger modulo 32 and both lie below 32. A registered reservation is already
in its session's ledger, and the same cycle's releases come out of what the
session held before it, so the session's load, which is the ledger less that
reservation, lies between zero and 16 too. It follows that the room's cell
counts equal the ledgers exactly and never go below zero or above the
buffer's cells. The two proofs together do not bound the frame entries and
slots, which ``rtx_room_counts`` compares modulo 1,024 only. The cover point
of ``rtx_room_bound`` (bitwuzla, cover to depth 12, run once outside
``make formal``), a frame that took two cells ending with nothing left of its
reservation while 14 cells are free, is reached at step 5, which is a grant,
the start, two cells taken and the end.

Before the ledgers were split this way, harnesses that compared the room
with a model of every session's counts, or of one tracked session and the
others as one group, in one proof were each stopped after one to ten minutes
without a result, with bitwuzla, yices and z3 (1-induction) and with
``abc pdr``, and so was a model alone that counted held, writing and stored
cells as six separate terms. The room's checker asserts the same bounds in
simulation (``a_load_split``, ``a_splice_stored``, ``a_load_total``), as the
buffer's checker does (``a_reserve_once``, ``a_avail_no_underflow``).

The cover points of ``rtx_room_counts`` (``rtx_room_reach``, bitwuzla, cover
to depth 12, in ``make formal``) are a frame that
took two cells ending with nothing left of any reservation, reached at step
3, and a splice of a session's two stored cells while 14 cells are free,
reached at step 2. Without the release rules the counts may wrap, so both
are reached sooner than a real frame would take, and they show only that the
writer's assumptions leave such states open.

``rtx_room_counts`` was also run on a copy of the room that leaves a host
hand-back (``hrel_*``) out of the session's load. Its induction failed, and
bounded checking to depth 6 gave a trace in which a hand-back of 16 cells at
step 1 breaks the session's count at step 2. The same copy passes the
buffer's unit test (random, seed 1, 4 sessions and 16 cells), because that
testbench holds ``hrel_*`` at zero, so only the top-level tests drive a
host hand-back into the room. A copy that leaves the fast path's hand-back
(``rsv_rel_*``) out of the load stopped that unit test on ``a_load_total``
at 3,782,000.

The fast-path harness (``dv/formal/fp_slot_own.sv``, shared by
``fp_slot_own``, ``fp_outcome_bound`` and ``fp_slot_reach``) keeps a shadow of
the two frame slots. A slot's bit is set at the accept and cleared at the
outcome, and the shadow is compared with the design's occupancy and with the
generation, session and length of every held slot. Lemmas tie each held slot's phase to the frame being loaded, the
beat counter and the output stage's feed and output register. For the bound
the harness follows one trigger that the solver picks, and its age counts only
the cycles that the rule counts. Further lemmas bound that age by the work
still ahead of the frame: the beats of the other slot's frame while it waits,
and its own beats once it is taken. The cut-out beat assembly is replaced by
what the Interface specification gives, which is a last beat no later than
beat 24, so the proofs also cover frames shorter than the real ones. Late
fields, decisions and releases are free, so every abort that they can cause is
covered. Whether a trigger can wait the full 52 cycles was not checked. A
bounded run of an earlier form of this harness reached 15 steps in about 100
seconds, and such a wait needs more than 52 steps. The unit test's longest wait was 48 cycles (see
below).

The same properties run in simulation as concurrent assertions of
``otoe_fast_path_chk``: ``a_accept_free``, ``a_slot_owned``,
``a_outcome_frame``, ``a_outcome_frees``, ``a_rsv_rel_unsent``,
``a_rsv_rel_frame``, ``a_outcome_bound0`` and ``a_outcome_bound1``. The
checker also asserts ``a_held_counted``, that every session's reserved-byte
count, with the reservation still in flight, covers the bytes of its frames
that have not started, so the hand-back of a dropped frame never takes the
count below zero. It prints the longest outcome wait it saw, counted as the
rule counts. ``make unit-fast_path`` passed with them (10 of 10), and the
longest waits were 42 to 48 cycles in the random runs and 30 in the two
directed ones.

The cell free list has a harness, ``rtx_cells_free``, that is not in
``make formal`` because its induction has not closed at 16 cells. It
instantiates the whole buffer and cuts the outputs of the writer, the walker,
the index, the reader and the room in the Yosys script (``cutpoint``), so only
the harness's assumptions hold them. The metadata RAM is replaced by a model
with its rows in one vector. The harness keeps a map of every cell, which is
never used, the spare, free, in the writer's open frame or in a closed chain
(a frame waiting for its commit or drop, or a stored segment). Each cell also
has a place, its distance from the free head or from its chain's head, and a
closed chain keeps its head cell and its length.

The assertions say that a pop takes the free head and that this cell is free,
and that the free head is the free cell at place 0. In the cycle after a pop
the popped cell's next pointer stands for the head, because ``free_head_reg``
is loaded from it only then. Every free cell's next pointer names the free cell
one place further on, free cells have distinct places below ``free_cnt_reg``,
and the open frame and every closed chain are linked the same way except for
the one link still pending. The never-used cells, the spare, the free count,
the open frame and the lengths of the closed chains add up to the 16 cells.
Together these say that the walk from the free head over ``free_cnt_reg``
cells visits every free cell exactly once and no other cell.

The assumptions are the rules of the cut units. The writer takes the spare
only with no link pending and not in the cycle of its frame's end, and it
names its own frame's length and last cell. A descriptor write goes to a
closed chain's head and carries the chain's second cell as its next pointer.
A drop or a walker splice names a whole closed chain by its head, its last
cell and its length. That a segment is returned once, and only while it is
held, is therefore assumed by this harness and not proved. The buffer's
checker asserts it in simulation (``a_splice_head``, ``a_splice_whole``),
together with the free list itself: a pop takes a cell that is on the list
and owned by no frame (``a_pop_free_cell``), no owned cell is on the list
(``a_free_not_owned``), the list holds exactly ``free_cnt_reg`` cells
(``a_free_count``), and the head, or the popped cell's next pointer in the
cycle after a pop, is on the list (``a_free_head_listed``). All 34 runs of
``make unit-rtx_buf`` pass with these assertions bound.

Run with the cell count set to 4 (task ``cells4`` of the same script), the
harness is proved by 1-induction in 8 seconds with bitwuzla. At 16 cells
(task ``cells16``) bitwuzla gave no result after 12 minutes, boolector after
15 minutes, yices after 2 minutes and ``abc pdr`` after 3 minutes, and at
8 cells yices gave no result after 290 seconds. Earlier forms of the harness,
which tied the free count and the chain lengths to counts of cells in the map
instead of the sum, gave no result at 16 cells after 10 minutes with
bitwuzla or 5 minutes with yices. Without the distinct places, 8 cells gave
no result after 2 minutes either.

A copy of the buffer that leaves the free head on the popped cell, instead
of loading the popped cell's next pointer, stopped the buffer's unit test
(random, seed 1, 4 sessions and 16 cells) on ``a_free_head_listed`` at
498,000. On the same copy the ``cells4`` task failed its induction on the
assertion that the head is the free cell at place 0. Bounded checking was not
run on that copy.

The three credit proofs together cover the send limit from the record to the
grant. The execute stages never publish a credit beyond the window or the
congestion limit, the session table moves the mirror and releases the
accounted bytes in one cycle, and the decision never grants beyond that
credit less what is already reserved. The harness of ``fp_decide_credit``
takes the mirror as given, and ``sess_table_rel`` shows that the release and
the mirror it assumes arrive together.

The credit and release proofs were also run once on a copy of the RTL with a
planted fault and failed there: the decision without the reservation still in
flight (``fp_decide_credit``), the credit taking the larger of the window and
cwnd room or ignoring pipe (``sess_exec_credit``), and a mirror that skips the
write-back of a release (``sess_table_rel``). ``sess_table_wait`` fails when
its outcome bound is set to 8 cycles. The forwarding proof was not tried on a
planted fault. ``rtx_writer_commit`` was run on a copy of the writer that
drops only stale frames, so that an aborted frame reaches the index. Its
induction failed, and bounded checking to depth 14 gave a trace in which the
writer asks to write the descriptor of an aborted frame at step 5. ``rtx_index_rows`` was
run on a copy of the index that frees the newest row of a ring instead of the
oldest, and its induction failed. Bounded checking was not run on that copy.
The checker properties of the same faults were run once in the buffer's unit
test (random, seed 1, 4 sessions and 16 cells) on copies of the RTL. A
descriptor that names the first cell as the last stopped the test on
``a_desc_fields`` at 188,000, and the index that frees the newest row stopped
it on ``a_grp_free_owned``. The test stops at the first failed assertion, so
that run does not show whether ``a_row_free_owner`` fires as well.

The fast-path proofs were run once each on a copy of the RTL with a planted
fault. A fast path that puts every trigger into slot 0 fails ``fp_slot_own`` in
its base case, with a trigger accepted into a held slot at step 2. A dropped
frame whose bytes are taken from the length of the head slot instead of the
slot that ends fails its induction, and bounded checking to depth 10 gave a
trace at step 4 in which the length handed back is another frame's. A head
choice that lets the newer of two queued frames go first fails the induction
of ``fp_outcome_bound`` on the age lemmas. Bounded checking was not run on that
copy.

The latest ``make formal``, with all fourteen proofs, took 413 seconds of
wall clock on two cores of a machine loaded with testbench builds, and all
fourteen passed. The longest proofs were ``rtx_writer_commit`` (212 seconds
in that run), ``rtx_room_counts`` (160 seconds) and ``rtx_room_bound`` (138
seconds).

Proofs not built yet are listed under Not built yet below.

Known issues
------------

The port tests (``fp_commit_abort`` to ``ack_forward`` in the table above)
were written from the specification and the reported faults, and were run at
seeds 1 and 2 on the engine of this release before any mend. Every one failed
at both seeds with the fault it was written for. With the mends merged, every
one of them passes at both seeds with its pcap and counter checks. The timing
tests (``rtx_phase`` to ``fill_phase_8s``) were run the same way.
``sack_own_frame``, ``sack_hole_range``, ``rtx_phase``, ``rto_partial`` and
``rtx_hold`` failed before the mends and pass after them. ``fill_98_8s`` and
``fill_98_64_8s`` missed 98% in their first window, where the host DMA's ring
reads held back the payload reads, and now reach 98% in every window at both
seeds. ``fill_phase_8s`` passed before the mends too, so it does not
reproduce the phase fault it was written for. ``hold_syn_rst`` and
``hold_flood`` pass. At seeds 1 and 2 ``hold_flood`` measured 63 of 63 resends, the largest 13 cycles against 16, and started the
first SEND frame of every trial exactly 23 cycles after the last candidate
ACK, with no SEND frame under a hold. The longest idle run with a ready
message waiting was 831 cycles at seed 1 and 830 at seed 2. The other
figures are in ``dv/tests/known_issues.txt``.

The list that the test targets read is ``dv/tests/known_issues.txt``, one
line an issue. A line that excuses a failure has the form
``<result>: /<pattern>/ <reason>``, where the result is one seed
(``rtx_hold_seed1``) or every seed of a test (``rtx_hold``), and the pattern
is an extended regular expression that must match the failure message. For a
top-level test, every error line that the test printed must match it too,
and the test must have printed all of its errors, so a hang or a wrong stream
in the same run still fails. The pattern of ``rto_partial``, for example,
matches only a late resend at the partial ACK of offset 1,800, or a resend
that went ahead of offsets neither resent since the RTO nor acknowledged.
A line without a pattern records a weakness and excuses nothing.
A pattern line whose result ran and was not excused is printed as a
``NOTICE``, because the issue may be gone. The same rule holds for the unit
tests, the formal proofs, the coverage report and the mutant runs.

``loss_scale`` (outside CI, ``make test-loss-scale``) sends host messages
in bursts of 12 to 24 per session with 64 SENDs waiting, starts its
window-scale-14 sessions below 2^32, leaves a loss point out of the
measurement only when an RTO strikes while it waits for its resend, and
requires 100 fast or SACK resends measured against the rule. On the RTL of
commit 7fb68d3 it passes at both seeds. Every stream is exact and every
resend is explained by the channel. Seed 1 measured 105 resends, the largest
269 cycles after its ACK against a bound of 285, and seed 2 measured 110,
the largest 221 cycles against 237, with none ahead of the sender model.
The pcap check flags 2 frames at seed 1 and 7 at seed 2, the first of each a
duplicate ACK, and which of them are the engine's has not been traced
(``pcap_loss_scale``).

The tests of the rules for loss recovery, release and the lifecycle timers
(``dr22_holes`` to ``life_commit_una`` in the table above) were written from
the specification. On this release ``dr15_sack``, ``wrap_ws14``,
``dr22_holes``, ``life_fin_limit``, ``life_fw2``, ``life_rst_commit``,
``life_commit_una``, ``life_keep_latency``, ``rx_stall`` with its
``RX_RING_DROP`` check, the four release tests (``rel_abort``, ``rel_rst``,
``rel_rto_limit``, ``rel_rounds``) and ``dr23_top`` pass at both seeds.
With the cut frame's cells handed back at the end of its drain, ``rel_cut``,
``life_rst_states``, ``life_open_after_fail``, ``rel_abort``, ``rel_rst``,
``rel_rto_limit``, ``rel_rounds``, ``dr23_top``, ``outcome_hold``,
``e2e_basic`` and ``abort_streams`` were run at their listed seeds (23 runs,
``bash dv/scripts/run_top`` with the lines of ``dv/tests/top_tests.txt``),
each with its pcap and counter checks, and all passed but ``life_rst_states``
at seed 1. After the final check learnt frames cut before their ports,
``life_rst_states``, ``life_open_after_fail``, ``rel_cut`` and
``abort_streams`` were run again at their listed seeds, and all passed. The
other tests were not run again there. In a clean-clone ``bash .ci/run`` of
the merged tree every top-level test passed at its listed seeds, with its
pcap and counter checks, except ``rtx_hold``, and ``dr21_top`` among them
reached every one of its six endings, the resend cut with ``tuser`` by the
peer's RST included, so it left the list by passing.
``outcome_hold`` passes at seeds 1 to 3 with its pcap check, since a pure ACK
passed by a committed fast-path frame of its session is dropped whatever that
frame carried. At seed 1 a pure ACK of session 1 was taken with ACK number
287526240 and passed 83 cycles later by the session's fast-path frame with
287526246. The earlier rule kept it, refreshed it with that frame's ACK
number, window and sequence and sent an exact repeat of the frame, which the
pcap check flagged. These fail, each on the list with its figures:

* Covergroup sampling (``cover_sampling``). With a clocking event,
  Verilator tests a covergroup's ``iff`` condition before the clock edge's
  updates but reads its coverpoints after them. This made ``cg_lifecycle``
  pair a written state with the next cycle's values and
  ``cg_abort_beat_128`` count aborts at beat 0. Every covergroup in
  ``dv/cover`` is now sampled from a clocked block with its values as
  arguments, the condition of its former clocking event in front of the
  ``sample()`` call. The instrumented runs of every unit test after the
  change hit every bin of ``cg_trig_refusal``, ``cg_completion_status``,
  ``cg_rst_window`` and the four ``cg_trig_*_end`` groups. No instrumented
  top-level run has been made since, so the bins that only the top-level
  tests reach (the three ``cg_outcome_*_session`` groups and
  ``cg_abort_beat_128`` among them) are not confirmed, and neither is the
  comparison of each group's bin counts with the testbench's own counts.
  For that comparison the testbench prints ``tally`` lines at the end of
  every test (refusal reasons, outcome statuses 1 to 3 by session,
  completion statuses, trigger ages around the ends of host frames and
  pure ACKs, all taken from the ports, and the RST cases that
  ``life_rst_states`` sends), and ``dv/scripts/cover_tally.py`` compares
  them with the bins of one run's coverage data file.

``tpl_rewrite`` passed at seed 2 and failed at seed 1 for a fault of the
test. In a round that changed only the descriptor, the model took the bytes
past the old length as zero, while the template held the bytes of an earlier
word write there (payload byte 50 read 27 against 0). The model now keeps
the template's words as last written. The corrected test has not been run.

``rel_cut`` passes at seeds 1 and 2 with its pcap and counter checks. At
seed 1 the four SEND frames on the wire at a release end with ``tuser`` after
45, 24, 39 and 24 of their 182 beats, each last beat in the cycle of the
order's abort outcome and, after the peer's RST, 9 cycles after its last beat.
It used to fail because the release's RST after an ABORT was never sent. The
cut frame's cells came back at its cut beat, so the OPEN that the test submits
once the SEND has completed no longer waited for the frame's remaining beats
to leave the builder and was applied before the RST was picked. The cut frame
now hands its cells back when the builder has let go of it. A trace of the
first release at seed 1 shows the release in cycle 1034, the cut beat in 1035,
the last thrown-away beat and the frame's outcome in 1174, its uncommitted
cell-write end in 1175, the session's cells free in 1178, the RST picked in
1184 and the reopen's SYN picked in 1207. The order between the RST and the
OPEN rests on these few cycles of pipeline, as it does after a SEND sent
whole. The run before the change was not traced.

The testbench now tells a cut builder frame from a fast-path frame by the
specification's rules. A trigger's frame starts 3 or more cycles after the
trigger, and an aborted one carries the outcome's sequence number, which is 0
for a frame that never started. A frame with ``tuser`` that no outcome names
is accepted only as a builder frame cut at its session's release: the
session's next frame, if any, must be the release's RST or a new connection's
SYN, and the connection must end after the cut, with that RST or with an event
record (2, 3, 4 or 7) of the session. A frame cut before its TCP ports
names no session, so it is accepted when this holds for any session. This is
looser, and it was needed at seed 1 of ``life_rst_states``, whose frame 13, a
70-byte pure ACK, was cut after 5 beats (40 bytes).

``rel_rounds`` timed out in its first round at seeds 1 and 2 for a fault of
the test. Its other session's host messages were still leaving when
``tready`` was held, so one of them stopped part-way through, and the test
recognised the held frame only by a first beat that waits. The release tests
now hold the port only once every byte committed or fetched for the other
session, and for the released session unless its peer is silent, has reached
the peer. ``life_keep_latency`` saw its first keepalive 8 cycles early by its
own count, because the peer's ACK that armed it ended before the test's tick
reference and the test's tick count rounded that negative offset towards
zero. The count now rounds down, and the test passes at both seeds.

Four testbench races made checks depend on the seed. They were reproduced
and are fixed, and CI runs the seeds that showed them:

* At seed 2 the pcap check of ``life_open_after_fail`` flagged the reopen's
  second SYN as a retransmission. The test let the peer listen again only
  once the ABORT's completion record had been read, so the first SYN found
  the peer closed. The peer now listens again as soon as the RST reaches it.

* ``reset_traffic`` at seed 9 reported a register read accepted in the first
  cycle after init that was not the test's read. The host model queued a poll
  during the reset cycles, because the AXI4-Lite queues were cleared only in
  the first reset cycle. The register driver now clears its queues in every
  reset cycle and the host model does nothing while reset is high.
* ``rx_stream`` at seeds 6 and 31 failed its pcap check on one duplicate ACK
  of the peer. The test released the peer's held ACKs before the last data
  segment had reached the peer, because a SEND completes when its payload is
  fetched, not when it is sent. The test now waits for the last message's end
  at the peer, and the common drain wait also requires every completed SEND
  and commit to have reached the peer.
* With ``tready`` backpressure on, ``regs_rw`` at seed 1 found the peer not
  yet established after the ESTABLISHED record, whose write can overtake the
  handshake's last ACK held by ``tready``. The open now waits for both.

The instrumented build of ``unit-host_dma`` found two faults of its
testbench, now fixed. The receive-record source popped its word queue at the
clock edge and drove ``rxr_data`` from the queue head, so whether the design
sampled the word before or after the pop depended on the simulator's order of
evaluation. The instrumented build took the other order and every seed failed.
The head word is now driven through non-blocking assignments. Then seed 8
counted an oversize record that the reset in mid-traffic flushed before the
design saw it, so the drop count was one short. The testbench now leaves out
the oversize records that a reset flushes unseen and allows one fewer drop
when such a record was at the head of the queue.

``life_idle_ack`` found a fault of the peer model. It took TS.Recent only from
segments with data or a FIN, where RFC 7323 (section 4.3) takes it from every
acceptable segment at Last.ACK.sent, pure ACKs included. A session in
FIN_WAIT_2 sends nothing but ACKs, so after two idle periods its TSval was
2^31 ahead of the TS.Recent of its FIN and the peer dropped it by PAWS. The
lifecycle peer now takes TS.Recent from pure ACKs as well.

``loss_1pct`` at seed 2 found that a resend waited behind a builder frame that
the builder had picked before the loss report arrived (281 cycles after the
ACK against a budget of 65 for session 5, and 213 against 36 for session 7).
A retransmission now displaces a prepared frame that the output stage has not
taken, as the Architecture document (Transmit scheduler and builder)
describes. With the displacement alone, one resend of session 7 then started
17 cycles after its ACK against 16, because the pick waited a cycle for the
builder to become free, so the builder now takes a loss report in the cycle
that it sets its frame aside. ``outcome_hold`` at seed 3 found a pure ACK that a
64-byte fast-path frame of its session had passed in the output stage. It
carried the ACK number of that frame, and tshark counted it as a duplicate
ACK. Such an ACK is now dropped.

``outcome_hold`` found two faults of the output stage, now fixed. A host
message taken before a trigger of its own session and waiting behind a beat
held by ``tready`` went ahead of the fast-path frame, whose first beat then
came 25 cycles after the frame on the wire ended instead of 3 (seeds 2, 4 and
5). A pure ACK held for a fast-path frame of another session was then passed
by one of its own session and went out with that frame's sequence number and
a TSval one tick older, so the peer dropped it by PAWS (seeds 3 and 4). By
reading we found that a held data frame passed in the same way went out below
the fast-path frame's sequence, and the projected next sequence counted it
twice. A held builder frame now gives way to any queued fast-path frame, and
one that a frame of its own session passes is refreshed as the Architecture
document (Fast path, template store and output stage) describes.

The tests at scale found four faults of the model, now fixed. It took a late
field that never arrives as a miss, it expected the outcome of an unstarted
abort exactly one cycle after the abort where two are allowed, it drove the
late fields and decision of a refused trigger, and its descriptor rule lacked
the refusal of a late field without a compensation field.

Weaknesses found by reading and by the unit tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are listed so that they are not lost. No test fails on them unless
noted.

* The event queue offers an early receive event right behind a late one
  without the 8-cycle spacing, so two receive events can be taken within 7
  cycles, which the ``sess_table_wait`` proof assumes away
  (``sess_table_wait_pair``). A harness that drives the session table from
  the event queue and frames 8 cycles apart passed its base case to depth 12
  with the 9-cycle bound on a transmit outcome's wait, but its induction step
  failed, so no bound on that wait is proved for the present queue, nor
  the 4 cycles of the SND_NXT row of the session status table, which rest on
  it.
* A duplicate ACK right behind a data segment of its own session can wait up
  to three cycles more in the session table than one behind another
  session's data, which may put its resend about 2 cycles past the
  Retransmission timing rule (``ack_behind_own_data``, no test).
* The sender model of the loss tests takes Last.ACK.sent from the engine's
  frames at their last beat. The Interface specification lets a segment
  received up to 4 cycles after that beat find the older value, and the model
  then decides from the older one whether TS.Recent moves. A later reordered
  ACK whose PAWS result rests on such an update may be counted differently
  from the engine (``loss_model_las``). ``loss_scale`` prints how many
  updates fell in that window, 11 at seed 1 and 8 at seed 2.
* Timing of the top at full size, from ``make synth-full`` before layout on
  commit a0580be: worst path 2.45 ns with no failing endpoint, over the
  2.3 ns aim, from the cell room's held count to the scheduler's token
  bucket, and 2,419 endpoints with less than 512 ps of slack. The units alone at full size
  (``make synth-full-<unit>``) were last run on older trees and met the
  period.
* Timing and area of the execute stages at 8 sessions, from ``make
  synth-units`` on commit a0580be: the worst path is 1.82 ns, under the
  1.9 ns aim and the 2.56 ns period, from the count of ranges
  (``u_sack.n3_reg``) through pipe to the HighRxt output. Listing the
  slowest path to every endpoint with OpenSTA on that netlist, the input
  event register (``in_data``) and the credit room (``u_sack.room_o_reg``)
  follow at 1.81 ns and every other endpoint is under 1.79 ns. ABC maps
  with the period as its delay target, so a path with slack can move by
  tens of picoseconds when unrelated logic of the stage changes. The stages
  have 52,871 cells and 8,154 flops, over the 40,000-cell aim. By reading
  the RTL, about half of the flops are the 1,340-bit record, which the
  stage registers carry three times. At full size (``make
  synth-full-otoe_sess_exec``) the stages were last run on commit 7f999c8:
  1.88 ns from the count of lost holes to the credit room, 51,836 cells and
  8,098 flops.
* Area of the transmit scheduler at 8 sessions
  (``make build/synth/otoe_tx_sched/timing.txt``): 58,349 cells and 8,421
  flops with the builder hold, the range resume and the ACK trim of the
  request queue, against the aim of 40,000 cells for every unit but the fast
  path. The same target gave 49,224 cells before the ACK trim, whose two
  32-bit compares on each of the 32 entries account for the difference.
  Its 32-entry retransmission request queue is kept in flops (``rtxq_seq_mem``
  alone is 1,024 flops in the netlist), because the trim must see every
  entry in one cycle. The compares could be cut to 20 bits, since a queued
  request lies within one flight of snd_una, which has not been tried.
* The scheduler's outcome handshake counts outcomes owed per session from
  the frame end at the MAC. It relies on a session's outcomes being written
  back in wire order, which the checker asserts.
* A range that skips a segment looks up the next one before its next resend,
  so each such lookup (about 8 cycles, 3 with a hint) delays the resends
  behind it. Acknowledged data costs no lookup for a queued request, because
  an ACK trims the queue at once, but it still costs one for the head whose
  read is out when the ACK arrives and for a request that is still in the
  execute stages' own queue. The Retransmission timing rule gives no room for
  these lookups. The scheduler's unit test (case ``ack_trim_case``) checks
  that no lookup of a queued request falls below snd_una after an ACK, and no
  test measures the remaining lookups.
* The scheduler's lookup hint for its next lookup is replaced by any later
  ACK hint from rx parse for another lookup, and the lookup then takes its
  full 8 cycles. A hint for the lookup already hinted is ignored, which the
  buffer's unit test checks in case ``dr15`` (a repeated hint must answer as
  fast as one given once). The
  unit testbench counts the hints used but does not measure the gap between
  back-to-back resends of a range with short segments.
* The execute stages' own request queue reaches its hold level only in the
  directed cases with ``rtq_afull``. The random events of the unit test
  rarely make more than two requests in one cycle, and no test fills that
  queue by itself.
* A commit that finds its session's ring of 16 group rows full of an old
  generation is parked while the walker frees a row, and commits of every
  session wait behind it. The writer's queues hold about two frames, so a
  long wait (a read pinning the oldest old segment) behind frames at line
  rate can overflow them, which the checker flags (``a_ctl_room``). Only a
  frame reserved before a release and started after it can meet such a ring,
  because an OPEN waits for the session to drain. The unit test drives the
  case with no traffic behind it.
* Where a session's group rows break depends on how far the walker has got
  when each commit lands, so the unit testbench's model predicts
  ``cells_room`` near the limit of 16 rows only within the row starts that
  the walker's timing allows. It reports how many cycles session 0 spent with
  two or more possible starts.
* A frame reserved before a release and started after it takes the new
  generation at its start, so its segment enters the index as live data of
  the new connection although it carries the old connection's sequence
  numbers. After the release the buffer holds no snd_una for the session
  until the next ACK, so the walker cannot free that segment, and an OPEN
  that waits for the drain would wait for it. This was found by reading. No
  top-level test starts such a frame, and whether the output stage can start
  one after the release has not been checked. A fast-path trigger can no
  longer be one, because the release aborts it before its first beat
  (``unit-fast_path``, case ``fast_path_wb``). Builder frames are not covered
  by that case.
* The fast-path unit testbench's builder model sends no pure ACK marked as
  such, so the drop of a passed pure ACK is exercised only by the top-level
  tests (``outcome_hold``).
* A held SYN goes ahead of a queued fast-path frame of its own session. No
  trigger of a session in SYN_SENT can be accepted, so this is not reached,
  and the output stage's checker asserts it (``a_syn_after_fp``).
* A SYN or an RST that the output stage took before the builder hold started
  goes out ahead of a resend, and behind a frame already on the wire it adds
  its length to the resend's wait (``builder_hold_syn_rst`` in the known-issues
  list).
* A host message set aside for retransmissions waits as long as
  retransmissions keep arriving, so heavy loss on other sessions can delay it
  without bound.
* Template words are written straight into the template RAM, and a word
  write to a template in use waits for the frame's outcome. The testbench's
  template loader waits for ``TPL_BUSY`` after each valid command but does
  not check ``REFUSED`` after word writes.
* Fixed priority at the session table has no aging, so a burst of receive
  events and outcomes of one session holds its timer, host and register events
  for as long as it lasts.
* The Interface specification gives no register that reads the free cell
  count, so the release tests cannot read the global count back to
  ``CELLS``. They check the released session instead: after the reopen its
  quota of 32 cells must take exactly 16 orders of two cells, and the 17th
  must be refused with reason 8. Cells that leak from one session into the
  shared pool without counting against its quota would not be seen.
* The testbench keeps no pipe or cwnd for the engine, so ``loss_scale``
  measures a SACK hole from the last ACK of its session before the resend.
  A hole whose resend should have followed an earlier ACK but came just
  after a later one passes. ``dr22_holes`` measures every hole from the one
  ACK that reveals it, where cwnd less pipe is known to cover all three.
* The timer case of ``rtx_hold`` is found by sweeping the third duplicate
  ACK across the keepalive's tick 3 cycles apart. It relies on the sweep
  reaching a session's row at the same phase of every tick, which holds
  because ``TS_TICK`` (64 cycles in these tests) is a multiple of the sweep
  period (``SESSIONS``). It also relies on the engine sending a keepalive
  while data is outstanding, which the Interface specification does not
  rule out.
* The execute stages and their unit-test model were written from the same
  reading of the RFCs. The top-level peer model is an independent check of the
  parts the top-level tests reach.

Results
-------

The latest run of ``make test-top`` (full size, every test on two seeds and
two tests on three) took under two minutes of wall clock on 8 cores. Every
test not listed above passed with its pcap check and its session status
read. The tests added since, and the new figures of ``rtx_hold`` and
``rx_stall``, come from runs of the testbench binary through
``dv/scripts/run_top`` on the seeds named, with the earlier tests run the
same way on their listed seeds, not from a run of ``make test-top``. The
figures of ``rtx_hold``, ``dr22_holes``, ``dr15_sack``, ``wrap_ws14`` and
``loss_1pct`` come from one pass over the whole top list in that way at its
listed seeds (commit 772539f), in which every failure is a known issue. The
change after it, which registers the recovery-point compare in E2, was run
through the execute-stage unit test and the credit proof only.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``rtx_latency``
     - 53 resends, none over the rule
   * - ``rtx_hold``
     - 80 resends, largest 17 cycles (seed 1) and 15 (seed 2), none over the
       rule. No resend of the 76
       keepalive trials of a seed started later than 14 cycles after its
       ACK. The keepalive's expiry reached the pipeline between third
       duplicate ACKs that ended 3 and 6 cycles after its tick on session 0
       and 39 and 42 on session 1 at seed 1, and 36 and 39 and 39 and 42 at
       seed 2, so the timer case of DR-19 was reached on both sessions at
       both seeds. In the last 8 trials of each sweep, with the ACK latest,
       no keepalive was seen, which we cannot explain from the ports. The RTO
       resends came 56 to 57 cycles (seed 1) and 57 to 58 (seed 2) after the
       tick of the original's last beat plus the RTO, so the RTO runs from
       the frame's end
   * - ``dr22_holes``
     - segments 2, 3 and 6 resent once each, in order, each within its
       bound: at 15, 242 and 473 cycles after the ACK (seed 1, session 0),
       15, 256 and 499 (seed 1, session 1), 15, 238 and 463 and 15, 241 and
       464 (seed 2), with at most 2 frames ahead of a resend
   * - ``dr15_sack``, ``wrap_ws14``
     - both holes of one duplicate ACK resent within the budget, the second
       counting the first resend ahead of it. ``rtx_bound max`` 239 and 245
       cycles (``dr15_sack``, seeds 1 and 2) and 265 and 243
       (``wrap_ws14``)
   * - ``loss_scale``
     - outside CI, on the RTL of commit 7fb68d3: 886,405 cycles of traffic
       at seed 1 and 959,963 at seed 2, each with at least 300 frames
       dropped each way. Every stream at the peer exact, every resend
       explained by the channel (302 and 288), all 8 window-scale 14
       sessions past 2^32, status reads of all 64 sessions as the model.
       105 and 110 fast and SACK resends measured, none over the rule. The
       sender model dropped 5 and 17 ACKs by PAWS and 105 and 101 by
       sequence. About 3 minutes of wall clock a seed
   * - ``rel_rst``, ``rel_rto_limit``
     - in the first release at both seeds the pending order ended with
       status 4 and another session's order was accepted into the freed
       slot in the cycle after that outcome (DR-23). Both tests then fail on
       the queued SEND (above), and the checks after the failed reopen
       (the stale count, the second release of ``rel_rst``) say nothing
   * - ``life_commit_una``, ``life_open_after_fail``
     - pass at seeds 1 and 2, apart from the status read of the second and
       its pcap check at seed 2 (above)
   * - ``sack_rtx_race``
     - a resend is judged against the SACK blocks that arrived before its
       first beat, and none resent SACKed bytes
   * - ``hold_syn_rst``
     - passes at seeds 1 and 2 (48 trials each). Every SYN and RST started
       exactly 41 cycles after its submission on an idle port, so the
       offsets were exact. A SYN or RST aimed 6 cycles before to 2 after the
       ACK's last beat (3 after, for a 54-byte ACK) started there, and the
       ones 1 to 3 cycles after the ACK went ahead of the resend (5 SYN and
       5 RST trials a seed). Later ones were held behind the resend. The
       resend started 14 cycles after the ACK in every trial, within the
       rule, because a frame of at most 10 beats that starts by 3 cycles
       after the ACK ends before the resend is ready
   * - ``rtx_stale``, ``dr20_top``
     - no covered segment resent, and after the peer's RST the session sent
       nothing and posted the reset event
   * - ``newreno_two``, ``newreno_stream``
     - every resend within the budget, largest 14 cycles on an idle port
   * - ``rto_backoff``
     - RTO doubling to RTO_MAX, then the RTO limit resets the session with an
       RST and the reset event
   * - ``dr14_persist``
     - the message behind the lost window update left after one probe
   * - ``loss_1pct``
     - at seeds 1 and 2, eight sessions with host messages and orders at 1%
       loss both ways, every stream exact, every resend explained by the
       channel and flagged by tshark, and every measured resend within the
       budget (12 and 9 resends, ``rtx_bound max`` 188 and 222 cycles)
   * - ``trig_10k``
     - 10,000 triggers at each seed, largest latency 395 cycles with frames
       ahead on the wire, within the rule, and no order overtaken
   * - ``abort_streams``
     - 3,027 orders at each seed, about 1,230 to 1,300 aborted on the wire,
       every peer stream exact and exactly the aborted frames bad in tshark
   * - ``fill_98_1460``, ``fill_98``, ``fill_98_64``
     - fill 100.0% each at both seeds
   * - ``rx_linerate``
     - 10,294 frames at 10.50 cycles a frame, none dropped
   * - ``rx_edge``
     - all 17 scapy cases had the expected effect on the session and the
       counters
   * - ``irq_host``
     - interrupts taken instead of polling, none without a cause
   * - ``rx_stall``, ``rx_stall_irq``
     - ``RX_RING_DROP`` 0 at both seeds. 15 or 16 segments delivered before the first refusal, 11 of them in
       the payload buffer, then 24 (seed 2) and 36 (seed 1) segments refused
       at a full buffer, counted exactly in ``RX_PAYLOAD_FULL`` and
       ``DROPS``. No refusal followed the restart, and every byte reached the
       ring in order. These figures come from single runs of both seeds, not
       from a run of ``make test-top``
   * - ``otoe_timer_wheel_chk``, ``otoe_dma_desc_chk``
     - longest expiry latency 41 cycles against the bound of 65, and longest
       command wait 4 cycles against 72, over the ``life_*``, ``rx_stall``,
       ``rx_stall_irq``, ``irq_host``, ``regs_rw``, ``reset_traffic`` and
       ``e2e_basic`` tests at both seeds. The timer wheel unit test reaches
       the bound exactly (9, 5 and 65 cycles at 8, 4 and 64 sessions). These
       figures come from that run, not from a run of ``make test-top``
   * - ``life_spec_ack_rst``
     - the aborted frame's last beat 9 and 8 cycles after the RST's last beat
       (seeds 1 and 2), against the 21 of the rule
   * - ``outcome_hold``
     - both frames committed in every one of the 1,000 rounds, and 418, 451
       and 421 builder frames of the session right after its fast-path
       frames (seeds 1 to 3). The first comes 15 cycles after the fast-path
       frame's end at seeds 1 and 3 and 1 cycle after it at seed 2, where a
       held frame resumes. Seeds 4 and 5 also pass. The pcap check of seed 3
       fails on one duplicate ACK (above). These figures come from single
       runs of the five seeds, not from a run of ``make test-top``

Not built yet
-------------

* The latency of an RTO resend is not measured at the ports. The timer
  wheel's checker asserts the expiry latency of the Interface specification
  (Connection lifecycle, Timer latency) for every deadline in every test that
  binds it, and prints the longest latency it saw.
* A formal proof of the retransmission buffer's cell free list at 16 cells.
  The harness ``rtx_cells_free`` (Formal proofs above) is proved at 4 cells
  only, and it assumes that the writer and the walker return each segment
  once. The buffer's checker asserts the free list and the single return in
  every test that binds it (``a_alloc_free_cell``, ``a_splice_head``,
  ``a_splice_whole``, ``a_owned_split``, ``a_pop_free_cell``,
  ``a_free_not_owned``, ``a_free_count``, ``a_free_head_listed``).
* A formal proof that a session's frame entries and index slots stay within
  its 256 index entries. ``rtx_room_counts`` compares them with their
  ledgers modulo 1,024 only, and ``a_entries_bound`` asserts in simulation
  that each stays at most 256.
* A formal proof that a session's reserved-byte count always covers its
  fast-path frames that have not started (``a_held_counted`` asserts it in
  simulation). A harness that took the slot facts of ``fp_slot_own`` as given
  and cut out the output stage gave no answer to 1-induction in 5 minutes with
  yices or with bitwuzla, and ``abc pdr`` gave none in 400 seconds on an
  earlier form of it. Neither did a harness of ``otoe_fp_decide`` alone with a
  model of the two slots (5 minutes with yices and with bitwuzla). None of
  these is in ``make formal``. The proofs of host reservations stop at the count
  (``fp_decide_credit``). That each host grant is sent or handed back once is
  asserted by the host DMA checker only.
* A formal proof of the lookup latency of the retransmission buffer.

Open questions
--------------

No question is open. The earlier ones are settled by the Interface
specification as listed here. Where a check of the testbench still takes an
old reading, that is said.

#. A missed late field aborts the frame in the cycle in which it arrives
   (Late fields). The model's acceptance of status 1 or 2 around the late
   arrival still stands and can now be narrowed to the rule.
#. ``FP_ABORT`` counts outcomes with status 1 to 4, and ``LATE_MISS`` one per
   status 2 outcome (Registers, counter table). ``FP_ABORT`` is not checked
   yet.
#. A configuration commit fills the token bucket to its burst
   (``SESS_TBUCKET``), as the tests expect.
#. A PAD record's length runs from the end of its header to the ring's end
   (Receive ring), which the host model's skip agrees with.
#. An error response loses the record and those issued after it, ``RQ_PI``
   stays at the last complete record, and a restart writes at ``RQ_PI``
   (Receive ring).
#. Every record, raw frames included, waits while the receive ring is
   disabled or halted (Receive ring), as the reset test expects.
#. A slot is free from the cycle after its outcome pulse (Trigger, late
   fields, decision and outcome), so a trigger in the outcome's cycle may be
   refused with reason 6.
#. ``RX_FRAMES`` counts every frame, bad FCS included (counter table).
#. A builder frame whose first beat comes one or two cycles after the trigger
   counts as on the wire (Frame timing), the reading the model takes.
#. A frame is on the wire for the retransmission budget when its first beat
   was presented by the cycle of the ACK's last beat (Retransmission timing),
   the reading the loss tests take.
#. An RST aborts every frame of its session that has not ended, committed or
   not (Reset), and the frame ends within 21 cycles of the RST's last beat.
   A committed order on the wire is checked by ``life_rst_commit``, and a
   SEND's frame on the wire, which the release that the RST causes cuts
   short, by ``rel_cut``.
#. A session never committed since reset matches no four-tuple (Four-tuple
   check).
#. A timer expiry is taken within ``SESSIONS`` + 1 cycles of falling due plus
   the cycles in which the pipeline passed over a waiting expiry (Timer
   latency). The timer wheel's checker asserts it.
#. A lost hole never waits for the outcome of an earlier retransmission. Every
   lost segment that one ACK reveals has a bound of 16 cycles plus the frames
   ahead of it, resends requested before it included (Retransmission timing).
   ``dr15_sack``, ``wrap_ws14`` and ``dr22_holes`` check it for a second
   hole.
#. ``RX_PAYLOAD_FULL`` counts segments whose payload found no room, in order
   or not, and ``RX_RING_DROP`` only frames for the host that found no room
   (counter table). ``rx_stall`` checks that ``RX_RING_DROP`` stays 0.
#. A new ``KEEP_TICKS`` applies from the next time a session's keepalive is
   armed, which is when a segment arrives (Connection lifecycle, Limits),
   so a session that has received nothing since the write keeps its old
   deadline.
