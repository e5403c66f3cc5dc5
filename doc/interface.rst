Interface specification
=======================

Orewa-TOE has one clock, ``clk`` at 390.625 MHz, and one synchronous,
active-high reset, ``rst``. Every port below is sampled on the rising edge of
``clk``. Multi-byte values on the wire are big endian. On the 64-bit streams,
byte 0 of a frame travels in ``tdata[7:0]`` and ``tkeep`` is contiguous from
lane 0. The parameters are ``SESSIONS`` (64), ``CELLS`` (2,048 cells of 64
bytes) and ``TEMPLATES`` (256). Session numbers are ``$clog2(SESSIONS)`` bits
wide and template numbers ``$clog2(TEMPLATES)`` bits.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Direction
     - Notes
   * - MAC transmit
     - ``m_axis_tx_tdata[63:0]``, ``tkeep[7:0]``, ``tvalid``, ``tready``,
       ``tlast``, ``tuser``
     - out (``tready`` in)
     - AXI4-Stream. ``tuser`` is meaningful on the last beat only and makes
       the MAC send the frame with a bad FCS
   * - MAC receive
     - ``s_axis_rx_tdata[63:0]``, ``tkeep[7:0]``, ``tvalid``, ``tready``,
       ``tlast``, ``tuser``
     - in (``tready`` out)
     - FCS already stripped. ``tuser`` on the last beat marks a bad FCS
   * - Trigger
     - ``s_trig_valid``, ``s_trig_session``, ``s_trig_template``;
       ``s_trig_accept``, ``s_trig_reason[3:0]``, ``s_trig_tag[3:0]``
     - in; out
     - answered combinationally in the trigger's cycle
   * - Late field
     - ``s_late_valid``, ``s_late_tag[3:0]``, ``s_late_index[1:0]``,
       ``s_late_data[63:0]``
     - in
     - always accepted
   * - Decision
     - ``s_decide_valid``, ``s_decide_tag[3:0]``, ``s_decide_commit``
     - in
     - always accepted. ``s_decide_commit`` is 1 for commit, 0 for abort
   * - Outcome
     - ``m_outcome_valid``, ``m_outcome_tag[3:0]``,
       ``m_outcome_status[3:0]``, ``m_outcome_seq[31:0]``,
       ``m_outcome_session``
     - out
     - one pulse per accepted trigger, no backpressure
   * - Registers
     - ``s_axil_*``, 16-bit address, 32-bit data
     - subordinate
     - AXI4-Lite
   * - Host memory
     - ``m_axi_*``, 64-bit address and data, 4-bit ID
     - manager
     - AXI4, INCR bursts, ``awsize``/``arsize`` = 3
   * - Interrupt
     - ``irq``
     - out
     - level, ``|(IRQ_CAUSE & IRQ_MASK)``

Reset and initialization
------------------------

While ``rst`` is high, and afterwards until the init sequence has cleared every
session record, mirror, header-shadow row and timer row (``SESSIONS + 1``
cycles after ``rst`` falls, 65 at 64 sessions and 9 at 8), no port accepts a
transfer. ``s_axis_rx_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` stay low, the
trigger is refused with reason 1 (not ready), late fields and decisions are
ignored, the AXI4 manager issues nothing and ``m_axis_tx_tvalid`` is low. The
end of the init sequence is visible as ``STATUS.INIT_DONE``. Reset clears every
register of the register map to its reset value, every session to CLOSED,
every template to invalid and both ring indices to zero. A frame in flight on
either MAC port when ``rst`` rises is cut off. The MAC is expected to be reset
with the engine. The AXI4 and AXI4-Lite interconnect must be reset with the
engine too, as AXI requires of both ends of an interface, because a reset cuts
a write burst whose address was accepted and abandons reads in flight. A transfer offered in the first cycle after the init sequence
ends is accepted normally.

There is one reset domain. The engine has no partial reset.

MAC transmit
------------

The engine sends Ethernet II frames, with one 802.1Q tag when
``VLAN.ENABLE`` is set, IPv4 with no options (ID 0, DF set, TTL 64) and TCP.
The MAC appends the FCS and pads short frames. The payload of a data segment
starts at byte 54 (no timestamps), 66 (timestamps), 58 or 70 (the same with
VLAN). Segments of a session that negotiated timestamps carry NOP, NOP and the
timestamps option (TSval from the timestamp clock, TSecr = TS.Recent). The TCP
checksum is always in beat 6 and the IPv4 header checksum in beat 3. Every
segment but a SYN or an RST takes its ACK number (``rcv_nxt``), TSecr and
TSval in the cycle before its first beat is presented, so no such segment of a
session carries an older ACK number or TSecr than one sent before it. An RST
carries the numbers it was prepared with, unless a fast-path frame of its
session passed it, which refreshes it like any other segment. A SYN
carries, in this order, MSS, SACK-permitted (when enabled), timestamps (when
enabled), NOP and window scale (when enabled), padded with NOPs.

``m_axis_tx`` follows AXI4-Stream. Once ``tvalid`` is high for a beat, the beat
and its ``tlast`` and ``tuser`` stay stable until ``tready``. The engine never
inserts an idle cycle inside a frame once its first beat has been presented
(no underrun). A frame ended with ``tuser`` set is an aborted frame. Its
payload bytes were never committed and its sequence space is reused by the
session's next frame.

Two paths are not registered: the trigger's answer (``s_trig_accept``,
``s_trig_reason`` and ``s_trig_tag`` follow the trigger in its own cycle) and
the abort path. ``tlast`` and ``tuser`` of a fast-path frame are ORed with an abort that arrives in the first
cycle in which a beat is presented, so an abort in cycle ``t`` ends the frame
with the beat presented in cycle ``t`` if that beat was first presented in
``t``. If the beat in the output register has been waiting for ``tready`` since
an earlier cycle, its ``tlast`` and ``tuser`` do not change and the frame ends
with the next beat, which is presented with ``tlast`` and ``tuser`` set.

Both paths are budgeted at the engine's ports. The strategy logic must drive
``s_trig_*``, ``s_decide_*`` and ``s_late_*`` valid no later than 512 ps after
the clock edge, and the engine presents ``s_trig_accept``, ``s_trig_reason``,
``s_trig_tag``, ``m_axis_tx_tlast`` and ``m_axis_tx_tuser`` no later than
512 ps before the next edge, which leaves the strategy logic and the MAC 512 ps
of the cycle after them. The layout constraints time these ports with these
figures and give every other port of the engine the same 512 ps outside it.

MAC receive
-----------

``s_axis_rx_tready`` is high whenever the init sequence has finished, so the
engine never backpressures receive. The engine accepts back-to-back 64-byte
frames at line rate. It checks the destination MAC, at most one 802.1Q tag
(a tagged frame is dropped unless ``VLAN.ENABLE`` is set and the VID matches,
an untagged frame is dropped when ``VLAN.ENABLE`` is set), IPv4 with options
skipped, the IPv4 header checksum and the TCP checksum. TCP segments whose
four-tuple matches a configured session go to that session. Frames with a bad
FCS, bad checksums, bad lengths or malformed TCP options are dropped and
counted. ARP, ICMP, IPv4 fragments, other ethertypes, broadcast and multicast
frames and TCP segments that match no session are passed whole to the host as
raw-frame records.

Only in-order data is delivered. Data that overlaps ``rcv_nxt`` is trimmed at
the front. Out-of-order data is dropped and answered at once with a duplicate
ACK. Payload that finds the receive buffer full is dropped without advancing
``rcv_nxt`` and counted, and is recovered by the peer's retransmission. The
engine advertises ``RCV_WND`` bytes, scaled by ``RCV_WSCALE`` when window
scaling was negotiated.

Every segment that asks for an immediate ACK gets a frame of its own, however
closely such segments follow each other. These are out-of-order data, a
segment outside the window or failing PAWS, an in-window RST or SYN (challenge
ACK), an ACK of data not yet sent, data after the peer's FIN, the peer's FIN
and every second delivered segment. A session counts up to 16 owed ACKs, and
further segments while 16 are owed share them. Every frame that leaves with
the current ``rcv_nxt`` (pure ACK, data, retransmission or FIN) answers one
owed ACK, so a frame of our own data can carry one of them. When ``rcv_nxt``
moves, the ACKs owed at the old value are folded into one, because a single
ACK of the new ``rcv_nxt`` answers them all and repeats of it would be
duplicate ACKs at the peer. The owed ACKs of one session leave one at a time,
each after the transmit outcome of the one before, which puts them 24 to 30
cycles apart on an idle port (``make test``, ``ooo_dupacks``). For example,
three out-of-order segments whose last beats are 16 cycles apart, while
nothing else is sent, get three pure ACKs of the same ``rcv_nxt``.

Receive window
~~~~~~~~~~~~~~

The advertised window is fixed. Every segment and every ACK we send carries
``RCV_WND`` shifted right by the session's receive scale and saturated to
65,535, and the window does not shrink as the receive side fills. It is a
limit on what a peer may send, not a promise of buffer space. The 64 sessions
share one receive payload buffer of 16 KiB (1,024 rows of 16 bytes, each frame
starting on a fresh row) with a queue of 32 frames, so with the reset value of
65,535 bytes the windows of all sessions together promise 4 MiB against 16 KiB
of buffer.

This is safe because we acknowledge only bytes that are stored. A segment's
payload is either written whole into the payload buffer, in which case it is
delivered to the receive ring in order and never overwritten, or refused, in
which case ``rcv_nxt`` does not move and no ACK covers it. As long as the
ring holds the largest record (``RQ_SIZE``), no byte that the peer has seen
acknowledged is ever lost, so a full buffer costs retransmissions and never
data.

When the host stops reading the receive ring, things happen in this order:

#. The ring fills. Records wait in the payload buffer, because a record is
   written only when ``RQ_PI + size - RQ_CI <= 2^RQ_SIZE``.
#. The payload buffer fills, after 16 KiB of payload or 32 frames, whichever
   comes first. Frames for the host (raw-frame records) that do not fit are
   dropped and counted in ``RX_RING_DROP``.
#. From then on, every segment with payload is refused. An in-order segment is
   dropped without an ACK, and a segment beyond ``rcv_nxt`` is dropped and
   answered with a duplicate ACK, as always. Each refusal counts in
   ``RX_PAYLOAD_FULL`` and in the session's DROPS, and never in
   ``RX_RING_DROP``. The rest of such a segment
   is still processed, so its ACK field, window and timestamps update the
   send side, and pure ACKs are never refused. Transmit, the fast path and
   timers run on.
#. The peer sees no new ACK. It retransmits on duplicate ACKs or on its RTO,
   with backoff, and treats the refusals as loss, so its congestion window
   falls. The peer never enters persist state, because the window stays open.
#. Once the host advances ``RQ_CI``, the buffer drains into the ring at the
   host's pace and the next retransmission of ``rcv_nxt`` is accepted.

As an example, take one session receiving 1,448-byte segments into a 64 KiB
ring that the host has stopped reading. The ring takes 45 records of 1,456
bytes (65,520 bytes), and the payload buffer then holds 11 more segments of 91
rows each (16,016 bytes). The twelfth segment and every segment after it are
refused until the host reads again. In that time the session keeps
acknowledging nothing new, and the peer keeps at most ``RCV_WND`` bytes in
flight as it retransmits.

Trigger, late fields, decision and outcome
------------------------------------------

A trigger names a session and a template. It is answered in the same cycle.
``s_trig_accept`` is high when the trigger is accepted, and otherwise
``s_trig_reason`` gives the first reason in this table that applies.

.. list-table::
   :header-rows: 1

   * - Reason
     - Name
     - Condition
   * - 0
     - accepted
     -
   * - 1
     - not ready
     - the init sequence has not finished
   * - 2
     - not established
     - the session is not ESTABLISHED or CLOSE_WAIT
   * - 7
     - template invalid
     - the template is not marked valid
   * - 6
     - busy
     - both frame slots are occupied
   * - 5
     - rate limited
     - the session's token bucket is empty
   * - 8
     - buffer full
     - fewer free retransmission cells than the frame needs, globally or within
       the session's quota, or the session's segment index is full: it lists
       at most 256 stored segments, acknowledged ones not yet freed included,
       and up to 15 fewer while its oldest group row is partly freed
   * - 3
     - no window
     - the template is longer than the available credit and the peer's window
       is the smaller limit
   * - 4
     - no cwnd
     - the template is longer than the available credit and cwnd is the smaller
       limit

The available credit of a session is
``min(snd_una + snd_wnd - snd_nxt, cwnd - flight)``, with pipe in place of
flight during SACK recovery and go-back-N (see Loss recovery), less the bytes already
reserved by accepted triggers and granted host messages that have not yet been
accounted by the session's pipeline. An accepted trigger reserves the
template's length of sequence space, one token and ``ceil(length/64)`` cells.

``s_trig_tag`` names the frame. Bit 0 is the frame slot (0 or 1) and bits 3:1
are the slot's generation, which advances by one at every accept into that
slot. Both generations are 0 after reset, so the first accepts into slots 0
and 1 return tags 2 and 3. A slot is free again from the cycle after its
frame's outcome pulse, so a trigger in the cycle of an outcome still finds
that slot occupied. Late
fields and decisions carry the tag. One whose slot holds no frame,
or holds a frame of another generation, is ignored and counted
(``CNT_STALE_TAG``). A tag therefore stays unambiguous for seven further
accepts into its slot. A slot is free from the cycle after its frame's outcome,
and a trigger of any session may take it in that cycle. A late field or
decision that still carries the ended frame's tag then finds a free slot or a
new generation, so it is ignored and counted and never touches the new frame.

Frame timing. With the port idle (no frame on the wire and none queued) the
first beat of an accepted trigger's frame is presented on ``m_axis_tx`` exactly
3 cycles after the trigger (trigger in cycle ``t``, first beat presented in
cycle ``t+3``). A frame of the transmit builder whose first beat is presented
in cycle ``t+1`` or ``t+2`` had already been chosen by the output stage, and it
counts as a frame on the wire. When a frame is on the wire, the first beat is
presented no later than 3 cycles after the cycle in which the last beat of that
frame transfers. For a builder frame cut short at a release (Connection
lifecycle, Release of the old connection) that is the cycle in which its last
beat is taken from the builder, so the frame behind it starts no earlier than
if the cut frame had been sent whole. A queued fast-path frame always goes
before any other frame.
The second slot's frame follows the first slot's frame.

Retransmission timing. The rule covers every lost segment that one ACK
reveals: the third duplicate ACK, a NewReno partial ACK, or an ACK whose SACK
blocks make one or more holes lost. Such a segment starts no later than 16
cycles after the cycle in which the last beat of that ACK transfers on
``s_axis_rx``, plus the cycles during which the frames ahead of it hold the
port. The frames ahead are the frame already on the wire at that cycle, queued
fast-path frames, and every resend requested before this segment, whether by
the same ACK or by another session. A frame is on the wire at that cycle when
its first beat was presented in that cycle or earlier, so a frame that starts
while the engine parses the ACK counts against the 16 cycles. Segments of
other sessions that the port receives just ahead of the ACK, with or without
payload, do not lengthen the 16 cycles. A builder frame
whose first beat has not been presented never goes ahead of a resend, except a
SYN or an RST, whether or not the output stage has taken it. Resends go out
in the order in which they were requested, across sessions, and each starts no
later than 3 cycles after the last beat of the frame before it. No resend
waits for the transmit outcome of an earlier one.

Builder hold. While an ACK that may reveal a loss is processed, the engine
starts no new frame other than a resend or a fast-path frame. Such an ACK is a
segment without payload whose ACK number equals snd_una while data is
outstanding, a segment with SACK blocks on a session that agreed to SACK, or
any segment of a session in loss recovery. Host messages, pure ACKs, probes,
keepalives, SYN, FIN, RST and raw frames are held from the cycle after the
segment's session and ACK number are parsed until 20 cycles after its last
beat, and a segment with payload holds them only from its last beat. A frame
other than a SYN or an RST that the output stage has taken keeps its first beat
back as well, but one that has presented its first beat is never held. A held frame that a resend request
finds waiting is set aside, and it goes out after the resend, a host message
with its reservation. If no resend is requested, the frame starts when the hold
ends. Once a hold has lasted 64 cycles in a row, a held frame may start if its
first beat is presented no later than the last beat of every such ACK still
being received and no earlier one ended in the 22 cycles before that beat. A
stream of such ACKs that end 22 cycles apart or closer leaves no such cycle,
and the held frames then wait for the stream to end.

Late fields. Each template has up to four late fields (index 0 to 3). Byte
``i`` of a late field is ``s_late_data[8*i+7:8*i]``, and the field's width (1
to 8 bytes) comes from the template descriptor. A late field whose first byte
is in beat ``k`` of the frame must arrive no later than two cycles before the
cycle in which beat ``k`` is first presented. A late field that arrives after
this deadline aborts the frame (status 2) in the cycle in which it arrives,
even one that has already been committed, and is counted (``CNT_LATE_MISS``).
The frame then ends as for any abort in that cycle (see MAC transmit), and
until then its beats carry the template's bytes in place of the field. A late
field may arrive any time after the accept, also before the frame starts. A
second late field with the same index replaces the first if both meet the
deadline. A late field that never arrives is not a miss, and the template's
bytes go out.

Compensation. The TCP checksum in beat 6 is computed over the template's
payload as loaded. As late fields are patched, the engine accumulates the
RFC 1624 difference between the template bytes and the late bytes and writes
the 2-byte compensation field so that the payload's sum is unchanged. The
compensation field must start in a later beat than the last byte of the last
late field, and a descriptor that breaks this rule is refused when it is
marked valid.

Decision. A commit or abort may arrive any time after the accept and must
arrive no later than the cycle in which the last beat of the frame is first
presented. A commit is final only when the last beat transfers without an
abort, so an abort after a commit still aborts the frame (status 1), and a
second commit changes nothing. An abort (or an engine abort) ends the frame as
described under MAC transmit. An abort of a frame that has not started sends nothing. A frame with
no decision when its last beat is first presented goes out with ``tuser`` set
(status 3, ``CNT_NO_DECISION``). A later decision with the same tag is ignored
as stale. A CLOSE aborts the session's undecided frames (status 4), and a
frame that was already committed goes out before the FIN.

Reset. When a session is reset (an RST accepted for it, ABORT, RTO_LIMIT or
the keepalive limit), every frame of the session that has not ended is aborted
with status 4, committed or not. A frame that has not started sends nothing.
A frame on the wire ends with ``tuser`` set, and for an RST the last beat is
presented no later than 21 cycles after the cycle in which the RST's last beat
transfers on ``s_axis_rx``, when ``m_axis_tx_tready`` stays high. The 21
cycles are the RST's receive event, which enters the pipeline at most 14
cycles after the last beat (see the Architecture document, Receive parser),
the pipeline's 6 cycles to the session's mirrors, and the one beat that the
output stage may still present.

Release. When a session enters CLOSED, every accepted trigger of that session
whose frame has not presented its first beat is aborted with status 4, also
when it was committed. Nothing of it is sent, and its reserved bytes and cells
are handed back with the outcome. A frame of the session that is already on
the wire ends with ``tuser`` set at its next beat and also gets status 4. A
trigger in the cycle of the release is still decided from the session's old
state and may be accepted. It is then aborted in the next cycle, before it can
start.

Outcome. Every accepted trigger produces exactly one outcome pulse. For a frame
that started it comes in the cycle its last beat transfers. For a frame that
never started it comes one or two cycles after the abort, because only one
outcome fits in a cycle and a started frame's outcome goes first.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
     - ``m_outcome_seq``
   * - 0
     - committed and sent
     - sequence number of the first payload byte
   * - 1
     - aborted by the strategy
     - the sequence number the frame had, or 0 if it never started
   * - 2
     - aborted, a late field missed its deadline
     - as for 1
   * - 3
     - aborted, no decision by the last beat
     - as for 1
   * - 4
     - aborted because the session was reset or closed
     - as for 1

Outcome bound. The outcome of a trigger accepted in cycle ``t`` comes no later
than cycle ``t+52``, not counting the cycles in which ``m_axis_tx_tready`` is
low or the output stage takes, presents or drops a frame of the transmit
builder. The longest fast-path frame has 25 beats (70 header bytes and 128
payload bytes), and the frame of the other slot can go first, so the bound is
two such frames, one cycle before the first of them starts and one more when
the frame ahead ends by an abort. Decisions do not extend it, because a frame
without one goes out by its last beat (status 3). The outcome has no
backpressure, so the session table's wait for the transmit outcome does not
enter it.

Sequence numbers. The session's next frame after an abort reuses the aborted
frame's sequence number. A frame queued behind an undecided frame of the same
session takes its sequence number when the first frame's last beat transfers.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - trigger and host message of one session in one cycle
     - the trigger is decided first. The host message's reservation is
       refused in that cycle and retried later, so the trigger's frame goes
       first
   * - abort and the last late field, on time, in one cycle
     - the abort wins. The frame ends with ``tuser`` set, and the late field
       does not count as missed
   * - decision and engine abort (late field miss) in one cycle
     - the frame is aborted with status 2, whether the decision was commit or
       abort
   * - commit and an RST abort of the session in one cycle
     - the frame is aborted with status 4
   * - trigger of a session in the cycle the session enters CLOSED
     - accepted if the old state allows it, then aborted with status 4 before
       its first beat
   * - trigger into the slot of a frame just ended by a release
     - accepted from the cycle after that frame's outcome. The ended frame's
       late fields and decisions are stale from then on
   * - late field or decision after the decision window closed (last beat
       presented, or frame aborted) but before the outcome
     - ignored, and not counted as stale, because the slot still holds the
       frame
   * - two late fields with the same index
     - the later one that meets the deadline is used
   * - ACK or RST for a session whose fast-path frame is on the wire
     - an ACK leaves the frame alone. An accepted RST aborts it (status 4),
       committed or not, within the 21 cycles given under Reset
   * - register write to an open session's configuration
     - refused. ``SESS_CMD.REFUSED`` is set and nothing changes
   * - template write or descriptor change of a valid template
     - refused (``TPL_CMD.REFUSED``). A template must be invalidated
       first, and a trigger already accepted keeps its data
   * - doorbell (``SQ_PI`` write) in the first cycle after the init sequence
     - accepted. The submission ring is walked as soon as ``DMA_CTRL`` enables
       it
   * - ``RQ_CI`` write and a record write in one cycle
     - both take effect. The space check uses the value of the previous cycle
   * - host command and receive event of one session in one cycle
     - the pipeline takes the receive event first

Loss recovery
-------------

A session that negotiated SACK recovers from loss as RFC 6675 describes, with
DupThresh 3. A session without SACK uses NewReno (RFC 6582), and every session
backs off its RTO as RFC 6298 describes. The RTT is measured from timestamps,
so a session without timestamps keeps RTO_INIT, backed off as RFC 6298
describes. This section gives the rules that are visible on the wire and the
choices that the RFCs leave open.

Congestion control follows RFC 5681 with byte counting. The handshake sets
cwnd to the initial window of RFC 5681 section 3.1, taken from the SMSS (the
effective MSS, less 12 bytes with timestamps): 4*SMSS up to 1,095 bytes,
3*SMSS up to 2,190 bytes and 2*SMSS above. A session whose SYN was resent
before the SYN-ACK came, because the SYN or the SYN-ACK was lost, starts with
one SMSS. As an example, SESS_MSS 1,460 with timestamps gives 4,344 bytes, or
1,448 after a resent SYN.

The engine keeps a scoreboard of up to four SACKed ranges per session. Every
ACK that passes the sequence checks and whose ACK number lies from snd_una to
snd_nxt updates it, whether or not it advances snd_una. A block is taken
when ``snd_una < left < right <= snd_nxt``, all compared with the snd_una and
snd_nxt that the ACK found. The first block is a D-SACK (RFC 2883) and is
ignored when its left edge is below the ACK number, or when the ACK carries a
second block and the first lies inside it. Blocks that overlap or touch a range,
or each other, are merged with it, and a range is trimmed at the new snd_una.
The ranges are kept in sequence order, apart from one another and at or above
snd_una. If snd_nxt moves back below a range (a resent SYN or FIN takes its
old sequence number), the whole scoreboard is dropped and rebuilt from the
peer's next blocks.

When the stored ranges and the new blocks make five or more ranges, the engine
keeps the lowest four and forgets the rest, highest first. A forgotten range
lies above every range that is kept, and SACK recovery never resends a byte at
or above the left edge of the highest kept range, so a forgotten range is never
resent. It counts in pipe as data in flight until the peer reports it again.
When the peer holds at most four ranges and its ACKs arrive, nothing is
forgotten at all. As an example, ranges at offsets 500 to 800, 2000 to 6000,
6900 to 7500 and 8000 to 8500 from snd_una, and a block for 9000 to 9500, leave
the four ranges as they are, while a block for 100 to 200 drops 8000 to 8500.

Loss recovery starts on the third duplicate ACK, or, with SACK, on any ACK
that updates the scoreboard and leaves the first hole above snd_una lost, also
one that advances snd_una. For every session the third duplicate ACK is
counted as RFC 5681 counts them (``DUP_ACKS``). Only a segment that passes
the sequence and PAWS tests of RFC 9293 and RFC 7323 is counted. An exact
copy of an ACK that arrives right behind its original passes both and counts
again. An ACK that arrives behind a later segment of its session, which has
moved ``rcv_nxt`` past its sequence number or TS.Recent past its TSval, is an
old duplicate. It is answered with an ACK and counts in ``DROPS``, not in
``DUP_ACKS``. A hole counts as lost
(IsLost) when three ranges, or more than two SMSS of SACKed bytes, lie above
it. On entry the segment at snd_una is resent, ssthresh becomes
``max(FlightSize/2, 2*SMSS)`` and the recovery point is snd_nxt. A SACK session
then holds cwnd at ssthresh, and a NewReno session inflates it by three SMSS
and by one SMSS per further duplicate ACK. Recovery ends with the first ACK at
or above the recovery point, with cwnd at ssthresh. A new recovery does not
start until snd_una has reached the last recovery point.

A retransmission request names a range of sequence numbers, and every stored
segment that holds a byte of the range is resent whole, in sequence order.
Two kinds of segment are left out. A segment that starts below the range's
first byte is not resent when that byte is not snd_una, because the range
before ended inside it and resent it whole. Segments acknowledged while the
range waits are not resent either, and the range goes on from snd_una. An
ACK asks for up to two ranges, hole by hole in NextSeg order, starting at the
first unSACKed byte at or above HighRxt, provided some range lies above that
byte (NextSeg rule 1 for a lost hole, rule 3 otherwise). On entry to recovery
the first range starts at snd_una. A range runs to the end of its hole (the
next SACKed range above it) when the hole fits in ``cwnd - pipe``. Otherwise it
is cut after the largest whole number of SMSS, at most four, that
``cwnd - pipe`` holds, and the rest of the hole waits for a later ACK. The
second hole is asked for only when the first went whole and both fit in
``cwnd - pipe``. An entry range is sent even when ``cwnd - pipe`` is below one
SMSS, and then covers one SMSS. The third duplicate ACK asks for one range
only, from snd_una to the first range of the scoreboard as that ACK found it,
at most one SMSS, and the rest follows on the session's next events. During
recovery a range is asked for only when ``cwnd - pipe >= SMSS``. New data
(rule 2) goes out through the send credit, as at any other time, and the
rescue retransmission of rule 4 is not sent.

HighRxt moves to the end of the last range requested, at the request, and pipe
counts the requested bytes at once. The transmit outcome of a resend changes
neither, so no request waits for the outcome of an earlier resend, and the
second range of an ACK is requested together with the first. pipe counts the unSACKed bytes that are
not lost and the unSACKed bytes below HighRxt. For example, with segments S1
to S10 of 1000 bytes in flight, an ACK of S1 that SACKs S4 to S5 and S7 to S10
enters recovery with cwnd 5000 and pipe 0, and asks for S2 to S3 and for S6
on that ACK. HighRxt moves past S6 and pipe becomes 3000. A partial ACK that
leaves the scoreboard empty resends from the ACK number, one SMSS, as NewReno
does, because NextSeg finds nothing without a SACKed range above. A NewReno
session resends the segment at the ACK number for every partial ACK, unless
go-back-N after an RTO has already resent it (HighRxt lies past it).

A request that cannot be queued is not made. While the retransmission queue
is nearly full, an ACK that would ask for a range changes the congestion state
as usual but makes no request and leaves HighRxt where it was (at snd_una on
entry), so a later ACK asks again. A NewReno third duplicate ACK or partial ACK
met by a full queue is recovered by the next partial ACK or the RTO.

An RTO resends from snd_una up to the first SACKed range or the end of the
flight, at most one SMSS. It sets cwnd to one SMSS, cuts ssthresh on the first
expiry of a loss only, doubles the RTO up to RTO_MAX, clears the scoreboard
and sets the recovery point to snd_nxt. The engine then resends the rest of the flight in order (go-back-N).
Each ACK asks for ranges from HighRxt by the rules above, with the recovery
point in place of the highest SACKed range, while HighRxt is below the
recovery point. In this phase pipe counts the retransmitted bytes and the bytes
sent after the recovery point. SACK information that arrives meanwhile is kept
and skipped over.

An expiry that finds RTO_LIMIT expiries in a row already behind it, with no ACK
of new data between them, resets the session instead. The session goes to
CLOSED, an RST is sent and a session event with code 2 (reset) is posted. With
the reset value of 8, a segment is sent once and resent eight times, and the
session is reset at the ninth expiry. An RTO_LIMIT of 0 disables the limit. The
limit applies to synchronized sessions. A SYN in SYN_SENT is resent with
backoff as before.

During SACK recovery and go-back-N the send credit uses ``cwnd - pipe`` in place
of ``cwnd - flight``. Retransmissions count in the counters below, and in the
session's retransmission counter.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - FAST_RTX
     - events of a session, other than an RTO expiry, that ask for
       retransmission, one per event however many ranges it asks for. A third
       duplicate ACK or partial ACK counts also when the queue is too full for
       its request
   * - RTO_EXPIRED
     - RTO expiries with data in flight, the resets by RTO_LIMIT included
   * - RECOVERIES
     - entries into loss recovery by duplicate ACKs or by SACK
   * - RTX_SEGMENTS
     - retransmitted data segments sent, all causes. Resent SYNs and FINs are
       not counted

Registers
---------

All registers are 32 bits wide at 4-byte aligned addresses. Bits that a
register's row does not name read 0. Writes use
``wstrb`` for whole registers only, so a write with any strobe clear is
ignored. An access to an unmapped address completes with OKAY, reads zero and
writes nothing. RO registers ignore writes, W1C bits clear where 1 is written,
and WO registers read zero.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4F544F45
     -
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x0008
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] TPL_BUSY (a template sum is being computed, or a
       template word write is waiting)
   * - 0x0010
     - PORT_MAC_LO
     - RW
     - 0
     - MAC address bits 31:0 (the last four bytes on the wire)
   * - 0x0014
     - PORT_MAC_HI
     - RW
     - 0
     - [15:0] MAC address bits 47:32 (the first two bytes on the wire)
   * - 0x0018
     - PORT_IP
     - RW
     - 0
     - IPv4 address, bits 31:24 first on the wire
   * - 0x001C
     - VLAN
     - RW
     - 0
     - [11:0] VID, [14:12] PCP, [16] ENABLE
   * - 0x0020
     - RCV_WND
     - RW
     - 65535
     - receive window in bytes, advertised unchanged however full the
       receive side is (see Receive window)
   * - 0x0024
     - RCV_WSCALE
     - RW
     - 0
     - [3:0] window scale offered in SYNs and used for the advertised window
       (at most 14). A session reads it once, at its OPEN, and keeps that
       value until it is CLOSED. It may only be changed while every session
       is CLOSED
   * - 0x0028
     - TS_TICK
     - RW
     - 390625
     - cycles per timestamp tick (1 ms), 0 stops the clock
   * - 0x002C
     - TS_NOW
     - RW
     - 0
     - reads the timestamp clock. A write presets it
   * - 0x0030
     - RTO_MIN
     - RW
     - 200
     - [23:0] minimum RTO in ticks
   * - 0x0034
     - RTO_MAX
     - RW
     - 60000
     - [23:0] maximum RTO in ticks
   * - 0x0038
     - RTO_INIT
     - RW
     - 1000
     - [23:0] initial RTO in ticks
   * - 0x003C
     - DACK_TICKS
     - RW
     - 40
     - [15:0] delayed-ACK timeout in ticks
   * - 0x0040
     - KEEP_TICKS
     - RW
     - 0
     - idle time before a keepalive in ticks, 0 disables keepalives
   * - 0x0044
     - TW_TICKS
     - RW
     - 60000
     - TIME_WAIT duration in ticks (2 x MSL)
   * - 0x0048
     - RTO_LIMIT
     - RW
     - 8
     - [3:0] RTO expiries in a row after which a session is reset, 0 for no
       limit. FIN resends count as expiries
   * - 0x004C
     - FW2_TICKS
     - RW
     - 0
     - [29:0] FIN_WAIT_2 timeout in ticks, 0 for no timeout (see Connection
       lifecycle)
   * - 0x0050
     - IRQ_CAUSE
     - W1C
     - 0
     - [0] RQ (new records), [1] SQ_ERROR, [2] RQ_ERROR, [3] CFG_ERROR
   * - 0x0054
     - IRQ_MASK
     - RW
     - 0
     - same bits as IRQ_CAUSE
   * - 0x0058
     - IRQ_MOD_COUNT
     - RW
     - 1
     - [15:0] records that raise the RQ cause at once (0 acts as 1)
   * - 0x005C
     - IRQ_MOD_TIME
     - RW
     - 0
     - cycles after the first unsignalled record that raise the RQ cause, 0
       disables the timer
   * - 0x0060
     - SQ_BASE_LO
     - RW
     - 0
     - submission ring base bits 31:0 (32-byte aligned)
   * - 0x0064
     - SQ_BASE_HI
     - RW
     - 0
     - bits 63:32
   * - 0x0068
     - SQ_SIZE
     - RW
     - 0
     - [3:0] log2 of the entry count, 0 to 8
   * - 0x006C
     - SQ_PI
     - RW
     - 0
     - [15:0] producer index, written by the host. A write is the doorbell
   * - 0x0070
     - SQ_CI
     - RO
     - 0
     - [15:0] consumer index: entries read and absorbed
   * - 0x0080
     - RQ_BASE_LO
     - RW
     - 0
     - receive ring base bits 31:0 (8-byte aligned)
   * - 0x0084
     - RQ_BASE_HI
     - RW
     - 0
     - bits 63:32
   * - 0x0088
     - RQ_SIZE
     - RW
     - 0
     - [4:0] log2 of the ring size in bytes, 6 to 20. The ring must hold
       the largest record, a whole segment's payload plus 8 bytes (at least
       11 for MSS 1,460), because a larger record is dropped with its data
   * - 0x008C
     - RQ_PI
     - RO
     - 0
     - producer index in bytes, free running
   * - 0x0090
     - RQ_CI
     - RW
     - 0
     - consumer index in bytes, free running, written by the host
   * - 0x00A0
     - DMA_CTRL
     - RW
     - 0
     - [0] SQ_ENABLE, [1] RQ_ENABLE
   * - 0x00A4
     - DMA_STATUS
     - RO
     - 0
     - [0] SQ_HALTED, [1] RQ_HALTED, [2] SQ_ERROR, [3] RQ_ERROR
   * - 0x00C0
     - SYN_RETRIES
     - RW
     - 6
     - [3:0] SYN retransmissions before an open fails
   * - 0x00C4
     - KEEP_PROBES
     - RW
     - 9
     - [3:0] keepalive probes without an answer before the session is reset,
       0 acts as 1
   * - 0x0100
     - SESS_SEL
     - RW
     - 0
     - session number for the SESS registers
   * - 0x0104
     - SESS_CMD
     - W / RO
     - 0
     - write 1 commits the staged configuration, 2 reads the session's
       status. Reads [0] BUSY, [1] REFUSED (the last commit found the session
       open or its four-tuple in use), [2] DUPLICATE (the last commit was
       refused because another session has the same four-tuple)
   * - 0x0108
     - SESS_LOCAL_PORT
     - RW
     - 0
     - [15:0]
   * - 0x010C
     - SESS_REMOTE_PORT
     - RW
     - 0
     - [15:0]
   * - 0x0110
     - SESS_REMOTE_IP
     - RW
     - 0
     -
   * - 0x0114
     - SESS_NH_MAC_LO
     - RW
     - 0
     - next-hop MAC bits 31:0
   * - 0x0118
     - SESS_NH_MAC_HI
     - RW
     - 0
     - [15:0] next-hop MAC bits 47:32
   * - 0x011C
     - SESS_MSS
     - RW
     - 1460
     - [15:0] MSS offered in the SYN and the largest segment sent
   * - 0x0120
     - SESS_OPT
     - RW
     - 0x70
     - [4] TIMESTAMPS, [5] SACK, [6] WSCALE enables. Bits [3:0] are
       reserved and read 0
   * - 0x0124
     - SESS_FRAMING
     - RW
     - 0
     - [7:0] framing template, [8] ENABLE
   * - 0x0128
     - SESS_TBUCKET
     - RW
     - 0
     - [15:0] cycles per token (0 = unlimited), [23:16] burst. A commit
       fills the bucket to its burst. A session earns at most one token
       every SESSIONS cycles, so a smaller value acts as SESSIONS
   * - 0x012C
     - SESS_QUOTA
     - RW
     - 2048
     - [11:0] retransmission cells the session may hold
   * - 0x0140
     - SESS_ST_STATE
     - RO
     - 0
     - [3:0] TCP state of the last status read
   * - 0x0144 to 0x0168
     - SESS_ST_*
     - RO
     - 0
     - SND_UNA, SND_NXT, RCV_NXT, SND_WND, CWND, TX_SEGMENTS, RX_SEGMENTS,
       RETRANSMITS, DROPS, DUP_ACKS (see Session status)
   * - 0x0200
     - TPL_SEL
     - RW
     - 0
     - template number for the TPL registers
   * - 0x0204
     - TPL_CMD
     - W / RO
     - 0
     - write 1 stores TPL_DATA as word TPL_WORD of the template, 2 marks the
       template valid with the staged descriptor, 3 invalidates it. Reads [1]
       REFUSED (the last command was refused)
   * - 0x0208
     - TPL_WORD
     - RW
     - 0
     - [1:0] 32-byte word of the template
   * - 0x0220 to 0x023C
     - TPL_DATA0 to 7
     - RW
     - 0
     - the 32-byte word, TPL_DATA0[7:0] is byte 0
   * - 0x0240
     - TPL_LEN
     - RW
     - 0
     - [7:0] payload length, 1 to 128
   * - 0x0244 to 0x0250
     - TPL_LATE0 to 3
     - RW
     - 0
     - [0] ENABLE, [7:1] offset in the payload, [11:8] width 1 to 8
   * - 0x0254
     - TPL_COMP
     - RW
     - 0
     - [0] ENABLE, [7:1] offset of the 2-byte compensation field
   * - 0x0258
     - TPL_MLEN
     - RW
     - 0
     - [0] ENABLE, [7:1] offset, [10:8] width 1 to 4, [11] big endian,
       [31:16] signed adjustment. Message length = field value + adjustment
   * - 0x0300 to 0x0368
     - counters
     - RO
     - 0
     - see the counter table

A descriptor is refused (``TPL_CMD.REFUSED``) when the length is 0 or above
128, a late field or the compensation field runs past the length, a late field
is enabled without the compensation field, or the compensation field does not
start in a later beat of the frame than the last byte of every late field. The beat of payload byte ``j`` is
``(j + payload offset) / 8``. The payload offset is 54, 58, 66 or 70, which
gives two alignments within a beat, and the rule is checked for both, so a
valid template meets it in every layout.

Counters are 32 bits and wrap.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
   * - 0x0300
     - RX_FRAMES
   * - 0x0304
     - RX_BAD_FCS
   * - 0x0308
     - RX_BAD_IP_CSUM
   * - 0x030C
     - RX_BAD_TCP_CSUM
   * - 0x0310
     - RX_MALFORMED
   * - 0x0314
     - RX_TO_HOST
   * - 0x0318
     - RX_PAYLOAD_FULL
   * - 0x031C
     - RX_SEGMENTS
   * - 0x0320
     - RX_RING_DROP
   * - 0x0324
     - RX_MESSAGES
   * - 0x0328
     - TRIG_ACCEPT
   * - 0x032C
     - TRIG_REFUSE
   * - 0x0330
     - FP_COMMIT
   * - 0x0334
     - FP_ABORT
   * - 0x0338
     - LATE_MISS
   * - 0x033C
     - NO_DECISION
   * - 0x0340
     - STALE_TAG
   * - 0x0344
     - TX_FRAMES
   * - 0x0348
     - SQ_ENTRIES
   * - 0x034C
     - RQ_RECORDS
   * - 0x0350
     - AXI_ERRORS
   * - 0x0354
     - RQ_DROP
   * - 0x0358
     - FAST_RTX
   * - 0x035C
     - RTO_EXPIRED
   * - 0x0360
     - RECOVERIES
   * - 0x0364
     - RTX_SEGMENTS
   * - 0x0368
     - RX_EVQ_DROP

The counters that are not obvious from their names count as follows.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - RX_FRAMES
     - every frame received on ``s_axis_rx``, those with a bad FCS and every
       other dropped frame included
   * - RX_TO_HOST
     - raw frames stored for the ring. A frame dropped for want of room counts
       only in RX_RING_DROP
   * - RX_MESSAGES
     - MESSAGE records with the end flag and RAW FRAME records formed for the
       ring, those it drops as larger than the ring included
   * - RX_PAYLOAD_FULL
     - segments with payload whose payload the payload buffer or its frame
       queue had no room for when the frame ended, in order or not, and
       segments dropped whole because the receive event queue was full. A
       segment beyond ``rcv_nxt`` that finds room is stored and then dropped
       by the sequence checks, so it does not count here
   * - RX_RING_DROP
     - frames bound for the host as RAW FRAME records (TCP segments of no
       session included) that found no room in the payload buffer or its
       frame queue. Segments of a session never count here, and the
       peer-closed record of a FIN is never dropped
   * - TRIG_REFUSE
     - refused triggers from the end of reset, those refused with reason 1
       during the init sequence included
   * - FP_COMMIT, FP_ABORT
     - outcomes with status 0, and outcomes with any other status (1 to 4)
   * - LATE_MISS, NO_DECISION
     - outcomes with status 2 and with status 3, one per frame
   * - TX_FRAMES
     - frames whose last beat transfers on ``m_axis_tx``, aborted frames
       included
   * - AXI_ERRORS
     - error responses (SLVERR or DECERR), one per read data beat and one per
       write response
   * - RQ_DROP
     - records that the receive ring never takes, as described under Receive
       ring

FAST_RTX, RTO_EXPIRED, RECOVERIES and RTX_SEGMENTS count as given under Loss
recovery.

Session configuration is staged in the SESS registers and takes effect when 1
is written to SESS_CMD while the session is CLOSED. A status read (2 written to
SESS_CMD) fills the SESS_ST registers from the session record. SESS_CMD.BUSY is
high until the pipeline has answered, and a further command written while
BUSY is ignored. Template data and descriptors are staged the same way through
TPL_SEL.

Every TPL_CMD command written while STATUS.TPL_BUSY is high is refused
(TPL_CMD.REFUSED) and changes nothing, so the host must wait for TPL_BUSY to
read low before each command. A word write (command 1) to a template that an
accepted trigger's frame still uses is held until that frame's outcome has
been given, and TPL_BUSY stays high until the word is stored. The frame
therefore goes out with the old bytes. With no such frame the word is stored
a few cycles after the command. An accepted trigger also keeps the
descriptor its template had at the accept (length, late fields, compensation
and message-length fields), so a descriptor command (2) to an invalidated
template whose frame is still queued or on the wire changes only the frames
of later triggers. After
a valid command (2), TPL_BUSY stays high while the template's sums are
computed, and the template can be triggered once TPL_BUSY reads low.

Session status
~~~~~~~~~~~~~~

A status read copies every SESS_ST register from one version of the session
record, the one the pipeline holds when it serves the read, so the values are
consistent with each other. They stay until the next status read of any
session.

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Value
   * - 0x0140
     - STATE
     - TCP state, coded as in the table of states under Connection
       lifecycle
   * - 0x0144
     - SND_UNA
     - oldest unacknowledged sequence number
   * - 0x0148
     - SND_NXT
     - highest sequence number sent, plus one. A frame counts as sent from
       its transmit outcome, so a segment of the session whose last beat
       transfers up to 4 cycles after the frame's last beat may find it not
       yet sent (frames of the session ending at least 10 cycles apart, as
       at the line rate)
   * - 0x014C
     - RCV_NXT
     - next sequence number expected from the peer
   * - 0x0150
     - SND_WND
     - the peer's window in bytes, after scaling
   * - 0x0154
     - CWND
     - congestion window in bytes
   * - 0x0158
     - TX_SEGMENTS
     - data segments committed on the wire, from the fast path and from SEND
       entries, whose outcome finds the session ESTABLISHED or CLOSE_WAIT.
       Aborted frames, retransmissions, pure ACKs, probes, keepalives and
       control segments are not counted
   * - 0x015C
     - RX_SEGMENTS
     - segments of the session that reached the pipeline, in any state.
       Frames that rx parse drops (bad checksums, malformed, no event queue
       entry) are not counted
   * - 0x0160
     - RETRANSMITS
     - retransmitted data segments sent, after duplicate ACKs, partial ACKs
       or RTO
   * - 0x0164
     - DROPS
     - received segments discarded whole or in part: those failing the
       sequence, PAWS, timestamp, RST, SYN or ACK checks, and those with data
       of which nothing was delivered (out of order, already received, or
       refused by a full payload buffer). Segments in CLOSED and SYN_SENT that
       neither establish nor reset the session count too
   * - 0x0168
     - DUP_ACKS
     - duplicate ACKs received (no data, no FIN, same ACK number and window,
       data outstanding), as RFC 5681 counts them

The six counters are 32 bits wide and wrap to 0. The init sequence after
reset clears them with the rest of the record. OPEN, CLOSE, ABORT and a
configuration commit leave them alone, so they count over every connection of
the session since reset. The counters of another session are never touched. A
host that wants the numbers of one connection reads the status at OPEN and
takes differences, modulo 2^32.

Submission ring
---------------

The submission ring holds ``2^SQ_SIZE`` entries of 32 bytes at ``SQ_BASE``.
The host writes entries and then the producer index ``SQ_PI``. Indices run
free over 16 bits, and entry ``i`` sits at ``SQ_BASE + 32 * (i mod 2^SQ_SIZE)``.
The engine reads entries in order, absorbs each at once into its descriptor
store and advances ``SQ_CI``. Payload reads go ahead of ring reads. Once the
store holds entries of eight sessions, and while payload is being read, the
engine reads one entry per fetched message and one more per eight payload
bursts of a longer message (up to eight entries ahead), so a full ring is taken
in without starving the messages on a host memory that answers reads in order.
Otherwise the ring is read at full rate, so the store holds SENDs of enough
sessions to interleave their frames. The entry format, as 64-bit
little-endian words:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - opcode: 0 NOP, 1 OPEN, 2 CLOSE, 3 ABORT, 4 SEND, 5 RAW
   * - 0
     - [23:16]
     - session
   * - 0
     - [47:32]
     - payload length in bytes (SEND, RAW)
   * - 0
     - [63:48]
     - tag, returned in the completion
   * - 1
     - [63:0]
     - payload address (SEND, RAW)
   * - 2
     - [31:0]
     - initial send sequence number (OPEN)
   * - 3
     -
     - reserved, zero

Every entry produces exactly one completion record. Commands of different
sessions can complete out of order, and SEND messages of one session go out in
ring order. A SEND message is at most the session's effective MSS
(``min(peer MSS, SESS_MSS)``, less 12 with timestamps) and goes out as one
segment. A longer one completes with status 2 and is not sent. A SEND for a
session that is not established completes with status 1. A SEND completes
with status 0 when its payload has been fetched into the engine. A SEND waits
in the descriptor store while the session lacks credit, a token or cells,
without holding back other sessions' entries. A RAW entry carries a whole
Ethernet frame without FCS and is sent as it is, whatever its length, up to
the staging buffer (16 KiB). A longer one completes with status 2. A SEND or
RAW of 0 bytes completes with status 0 and sends nothing. An entry with a
session number at or above ``SESSIONS`` completes with status 1. OPEN completes when the
pipeline has taken it, and the session event ESTABLISHED follows when the
handshake ends. CLOSE and ABORT are described under Connection lifecycle.

Completion time. NOP, an unknown opcode, a bad session number and a length over
the staging buffer complete without waiting for any session. A SEND or RAW
completes when its payload has been read from host memory, after the SEND has
waited for credit, so its completion time depends on the peer and on host
memory. An OPEN, CLOSE or ABORT is free to go once it is the oldest entry of
its session, every granted SEND before it has been taken by the transmit
builder, the session's previous command has completed and, for an OPEN, the
session's cells have been freed. An OPEN or CLOSE also waits until every SEND
before it has left the descriptor store. A SEND with an ABORT of its session
behind it is not granted. It completes with status 1 once it is the oldest
entry of its session, as at a release, so a SEND that waits for window or cwnd
never holds an ABORT back. From then on the command's completion is queued
for the receive ring within ``SESSIONS`` + 18 cycles (82 at 64 sessions), plus every
cycle in which one of these holds it back:

* four or more commands in flight and events queued for the ring,
* the descriptor store's job queue waiting for the payload reader, or for
  room for an immediate completion, which the ring takes in turn,
* the descriptor store absorbing an entry from the submission ring,
* the pipeline passing over the command, as it does in a cycle in which it
  takes a receive event, a transmit outcome or a timer expiry, in the three
  cycles after it took an event of the same session, and while a segment of
  that session is between its last beat and its receive event.

The record then reaches the ring as described under Receive ring.

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - 0
     - done
   * - 1
     - the session's state does not allow the command
   * - 2
     - message longer than the effective MSS
   * - 3
     - not supported
   * - 4
     - host memory returned an error response
   * - 5
     - unknown opcode

Receive ring
------------

The receive ring is a circular buffer of ``2^RQ_SIZE`` bytes at ``RQ_BASE``
that only the engine writes. It holds records, each an 8-byte header followed
by its data padded to a multiple of 8 bytes. The producer index ``RQ_PI`` and
the consumer index ``RQ_CI`` are byte offsets that run free over 32 bits. The
engine writes a record only when ``RQ_PI + size - RQ_CI <= 2^RQ_SIZE``, and a
record never wraps around the ring's end. When a record does not fit before the
end, a PAD record fills the rest of the ring first. ``RQ_PI`` advances only
after every write of the record has received its response, so the host may
read everything below ``RQ_PI``. Header, as a 64-bit little-endian word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - type: 0 PAD, 1 MESSAGE, 2 RAW FRAME, 3 SESSION EVENT, 4 COMPLETION
   * - [15:8]
     - flags: [0] message start, [1] message end
   * - [23:16]
     - session (0xFF for raw frames)
   * - [31:24]
     - code: event (1 established, 2 reset, 3 closed, 4 open failed, 6 peer
       closed, 7 FIN_WAIT_2 timeout) or completion status
   * - [47:32]
     - data length in bytes, excluding header and padding
   * - [63:48]
     - tag of the completed entry (completions only)

A session's in-order byte stream is delivered as MESSAGE records. When the
session's framing is enabled, a record never holds bytes of two messages, the
first record of a message has the start flag and the last the end flag, and a
message longer than one segment spans several records. When framing is off,
each delivered piece of a segment is one record with both flags set. The
message length comes from the framing template's length field: the field of
``width`` bytes at ``offset`` from the message start, in the given byte order,
plus the signed adjustment. A result smaller than ``offset + width`` is taken
as ``offset + width``.

A PAD record's length field gives the bytes from the end of its header to the
end of the ring, so the next record starts at the ring's first byte. The
engine writes a PAD only when the space up to the end is free, and the host
skips the PAD by its length like any other record.

Records reach the ring from three sources. The received data (MESSAGE and RAW
FRAME records) and the peer-closed events travel together through the receive
payload buffer in the order the frames arrived. Session events other than 6 and
the completions of OPEN, CLOSE and ABORT wait in a queue of 128 entries. The
completions of the other entries wait in the descriptor store or, for a
fetched payload, in the send staging. The ring writer takes a queued event or
completion first, then a completion from the descriptor store, then one of a
fetched payload, and received data last. A queued event or completion is
written after every record of the frames that entered the payload buffer
before it was posted and ahead of every record of the frames that entered
later, whether or not the ring was stalled in between. A peer-closed record
that waits in a queue of its own counts as entered when it joins that queue.
So for every session, its MESSAGE records and event 6 come in the order of its
byte stream, and each of its queued events and completions sits among them at
the point where it was posted. In particular no MESSAGE record or event 6
follows events 2, 3 and 7 of the same connection, and none of a reopened
session's new connection precedes the events of the connection before it.

When the ring is full, received data waits in the receive payload buffer, and
when that is full further payload is dropped and counted (``RX_PAYLOAD_FULL``)
without advancing ``rcv_nxt``. Records are never overwritten. The same holds
while ``DMA_CTRL.RQ_ENABLE`` is clear or the ring is halted: every record, raw
frames included, waits for the ring, and the payload buffer fills as if the
ring were full. A peer-closed record that finds the payload buffer's frame
queue full waits in a queue of its own, and while ``SESSIONS`` of them wait
the engine takes no peer FIN. The rest of such a segment is processed as
usual, and the FIN is taken when the peer sends it again. OPEN, CLOSE and
ABORT wait in the descriptor store while the commands in flight and the
queued events number four or more. An event that finds the queue of 128
entries full, and a record larger than the ring, is dropped and counted in
``RQ_DROP``.

An error response to a record's write loses that record and every record whose
writes were issued after it. ``RQ_PI`` stays at the end of the last record
whose writes all succeeded, and when the ring is restarted (see Interrupts and
errors) the next record is written at ``RQ_PI``. The lost records are not
counted, so a host that sees ``RQ_ERROR`` must treat the sessions' state as
unknown and read it with status reads, or reset the engine.

Interrupts and errors
---------------------

``irq`` is a level. It is high while any bit of ``IRQ_CAUSE`` is set whose bit
in ``IRQ_MASK`` is set, and follows those registers one cycle later. A cause bit
stays set until the host writes 1 to it. An event in the same cycle as that
write sets the bit again, so no event is lost to an acknowledge.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - RQ
     - the moderation rule below fires for receive-ring records
   * - 1
     - SQ_ERROR
     - an error response halts the submission ring
   * - 2
     - RQ_ERROR
     - an error response halts the receive ring
   * - 3
     - CFG_ERROR
     - a session configuration commit is refused because the session is not
       CLOSED

Every record except PAD counts for the RQ cause, in the cycle in which
``RQ_PI`` moves past it. The cause is set when ``max(IRQ_MOD_COUNT, 1)`` records
have counted since it was last set by this rule, or ``IRQ_MOD_TIME`` cycles
after the first record counted since then, whichever comes first. Either way
the count restarts from zero and the timer stops until the next record. A value
of 0 in ``IRQ_MOD_TIME`` turns the timer off. A new setting applies from the
next record. The cause is set in the same cycle as ``RQ_PI`` moves past the
record that fires the rule, so a host that reads ``RQ_PI`` after seeing
``irq`` finds every record that raised it.

Completions, session events, messages and raw frames all arrive as records, so
the RQ cause is the only interrupt a host needs in normal operation. Progress of
the submission ring (``SQ_CI``) raises no interrupt, and the completion record
of every entry takes its place. A host that takes interrupts serves them in
this order, which never strands a record:

#. Read ``IRQ_CAUSE``, and write the bits it read back to ``IRQ_CAUSE``.
#. Read ``RQ_PI``, handle every record below it, and write ``RQ_CI``.
#. Handle SQ_ERROR, RQ_ERROR and CFG_ERROR as described below.

A record that completes after step 2 sets the cause again by the moderation
rule. Note that with ``IRQ_MOD_TIME`` at 0 and ``IRQ_MOD_COUNT`` above 1, the
last records of a burst raise no interrupt until enough further records
arrive. A host that relies on interrupts alone must therefore set
``IRQ_MOD_TIME``, or leave ``IRQ_MOD_COUNT`` at 1, which interrupts on every
record.

As an example, with ``IRQ_MOD_COUNT`` at 8 and ``IRQ_MOD_TIME`` at 3,906
cycles (10 us), a burst of 20 records raises the cause at the 8th and the 16th
record, and 3,906 cycles after the 17th for the last four. A single record
arriving alone raises it after 3,906 cycles.

An error response (SLVERR or DECERR) on a submission-ring or payload read
halts the submission ring (``SQ_HALTED``, ``SQ_ERROR``, ``IRQ_CAUSE.SQ_ERROR``).
A SEND or RAW whose payload read fails completes with status 4. An error
response on a receive-ring write halts the receive ring (``RQ_HALTED``,
``RQ_ERROR``, ``IRQ_CAUSE.RQ_ERROR``). Sessions keep running in either case.
Clearing and setting the ring's enable bit in ``DMA_CTRL`` restarts a halted
ring from its current indices. A refused session commit also reads back as
``SESS_CMD.REFUSED``.

Connection lifecycle
--------------------

A session follows the state machine of RFC 9293 without the passive open. The
host opens it with OPEN, closes it with CLOSE (a FIN after every byte queued
before it) or ends it at once with ABORT (an RST). The peer can close it with
a FIN or reset it with an RST. Every change that the host needs to know about
is a completion of its own command or a SESSION EVENT record. The state can be
read from ``SESS_ST_STATE``:

.. list-table::
   :header-rows: 1

   * - Code
     - State
   * - 0
     - CLOSED
   * - 1
     - SYN_SENT
   * - 2
     - ESTABLISHED
   * - 3
     - FIN_WAIT_1
   * - 4
     - FIN_WAIT_2
   * - 5
     - CLOSING
   * - 6
     - TIME_WAIT
   * - 7
     - CLOSE_WAIT
   * - 8
     - LAST_ACK

Transitions. "Our FIN acknowledged" means an acceptable segment whose ACK
number is the FIN's sequence number plus one. "Peer's FIN" means a FIN that
arrives in order, after every byte before it has been taken.

.. list-table::
   :header-rows: 1

   * - State
     - Cause
     - Next state
     - Engine sends
     - Host record
   * - CLOSED
     - OPEN
     - SYN_SENT
     - SYN
     - completion 0
   * - SYN_SENT
     - SYN-ACK that acknowledges ISS + 1
     - ESTABLISHED
     - ACK
     - event 1
   * - SYN_SENT
     - RST that acknowledges ISS + 1
     - CLOSED
     -
     - event 2
   * - SYN_SENT
     - RTO expiry after ``SYN_RETRIES`` retransmissions of the SYN
     - CLOSED
     -
     - event 4
   * - ESTABLISHED
     - CLOSE
     - FIN_WAIT_1
     - FIN after the queued data
     - completion 0
   * - ESTABLISHED
     - peer's FIN
     - CLOSE_WAIT
     - ACK
     - event 6
   * - FIN_WAIT_1
     - our FIN acknowledged
     - FIN_WAIT_2
     -
     -
   * - FIN_WAIT_1
     - peer's FIN, our FIN not acknowledged
     - CLOSING
     - ACK
     - event 6
   * - FIN_WAIT_1
     - peer's FIN that also acknowledges our FIN
     - TIME_WAIT
     - ACK
     - event 6
   * - FIN_WAIT_2
     - peer's FIN
     - TIME_WAIT
     - ACK
     - event 6
   * - FIN_WAIT_2
     - ``FW2_TICKS`` ticks since entering FIN_WAIT_2, when ``FW2_TICKS`` is
       not 0
     - CLOSED
     -
     - event 7
   * - CLOSING
     - our FIN acknowledged
     - TIME_WAIT
     -
     -
   * - TIME_WAIT
     - the peer's FIN again
     - TIME_WAIT, timer restarted
     - ACK
     -
   * - TIME_WAIT
     - ``TW_TICKS`` ticks since entering TIME_WAIT or the last restart
     - CLOSED
     -
     - event 3
   * - CLOSE_WAIT
     - CLOSE
     - LAST_ACK
     - FIN after the queued data
     - completion 0
   * - LAST_ACK
     - our FIN acknowledged
     - CLOSED
     -
     - event 3
   * - any but CLOSED
     - ABORT
     - CLOSED
     - RST from ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2 and CLOSE_WAIT
     - completion 0
   * - ESTABLISHED to LAST_ACK
     - RST at exactly ``rcv_nxt``
     - CLOSED
     -
     - event 2
   * - ESTABLISHED, CLOSE_WAIT
     - ``KEEP_PROBES`` keepalive probes without an answer
     - CLOSED
     - RST
     - event 2
   * - ESTABLISHED to LAST_ACK
     - an RTO or FIN resend expiry after ``RTO_LIMIT`` expiries in a row
     - CLOSED
     - RST
     - event 2

A command in a state that the table does not list for it completes with
status 1 and changes nothing. This covers OPEN in any state but CLOSED, CLOSE
in CLOSED, SYN_SENT and every state after a CLOSE, and ABORT in CLOSED. Event
6 comes once per connection, when the peer's FIN is taken, and is written
after every MESSAGE record of the data before the FIN. Events 2, 3 and 7 end
the connection, and no record of the session follows them until the next OPEN.

Active close. CLOSE is applied when every SEND of the session before it in the
submission ring has been taken by the transmit builder, so a CLOSE waits in the
descriptor store behind the session's earlier SENDs. In
turn, every entry of a session behind an OPEN, CLOSE or ABORT waits there until
that command has completed, so it sees the state that the command left. A SEND
after the CLOSE therefore completes with status 1. The FIN goes out after every
queued and in-flight data frame of the session, with the sequence number that
follows the last data byte and with ACK set, and takes one sequence number.
Once CLOSE is applied, triggers are refused with reason 2 (not established),
fast-path frames that are still undecided are aborted with status 4 as for any
session that leaves ESTABLISHED, and a frame that was already committed goes
out before the FIN. The session keeps receiving data in FIN_WAIT_1 and
FIN_WAIT_2.

Passive close. After the peer's FIN the session is in CLOSE_WAIT and can still
send. Host messages and triggers are accepted as in ESTABLISHED until CLOSE,
which sends the FIN and moves to LAST_ACK. Data that the peer sends after its
FIN is not delivered, and the segment is answered with an ACK. When both sides
send a FIN before seeing the other's, the session goes through CLOSING
(simultaneous close).

FIN retransmission. While our FIN is unacknowledged (FIN_WAIT_1, CLOSING and
LAST_ACK) it is resent when the session's RTO expires with nothing else before
it unacknowledged, with the same sequence number. The interval doubles with
each resend up to ``RTO_MAX``. Every resend counts towards ``RTO_LIMIT`` as an
RTO expiry does (see Loss recovery), so with the reset value of 8 a FIN is sent
once and resent eight times, and the ninth expiry resets the session: it goes
to CLOSED, an RST is sent with sequence number ``snd_nxt`` and event 2 is
posted. An ACK of new data clears the count, and an ``RTO_LIMIT`` of 0 leaves
FIN resends unlimited.

FIN_WAIT_2 timeout. With ``FW2_TICKS`` not 0, a session that is still in
FIN_WAIT_2 ``FW2_TICKS`` ticks after it entered that state is released. It goes
to CLOSED without sending anything, its cells are released and event 7 is
posted. Segments received in FIN_WAIT_2 do not restart the timeout, and a
segment that arrives after the release finds the session CLOSED and is answered
with an RST. With ``FW2_TICKS`` at 0, the reset value, a session stays in
FIN_WAIT_2 until the peer's FIN or an ABORT. The deadline is set when the
session enters FIN_WAIT_2, so ``FW2_TICKS`` should be changed only while no
session is in that state. The field is 30 bits wide, so the timeout always ends
the session before an idle ACK would be due. The session's retransmission cells
are released when it enters CLOSED, whatever the state it leaves.

TIME_WAIT lasts ``TW_TICKS`` ticks (2 x MSL, 60 s by default). A repeat of the
peer's FIN is answered with an ACK and restarts the timer. Other segments are
handled as in any synchronized state: an unacceptable segment gets an ACK, an
RST at ``rcv_nxt`` closes the session with event 2, and an in-window RST or a
SYN gets a challenge ACK. A new OPEN of the same four-tuple is refused with
status 1 until the session is CLOSED, and it should carry a new ISS. An OPEN
also waits in the descriptor store until every retransmission cell that the
session held before it entered CLOSED has been freed.

Received RSTs follow RFC 5961 in every synchronized state (ESTABLISHED to
LAST_ACK, TIME_WAIT included). An RST whose sequence number is exactly
``rcv_nxt`` resets the session, any other RST inside the receive window gets a
challenge ACK, and one outside the window is dropped. In SYN_SENT an RST
counts only when it carries ACK set and acknowledges ISS + 1. A reset aborts
the session's undecided fast-path frames (status 4) and releases its cells.

Release of the old connection. A session is released in the cycle in which it
enters CLOSED, whatever the cause: ABORT, an accepted RST, the RTO or
keepalive limit, the FIN_WAIT_2 timeout, the ACK of our FIN in LAST_ACK or the
end of TIME_WAIT. No frame of the transmit builder that belongs to the old
connection presents its first beat on ``m_axis_tx`` after the release cycle,
with one exception: the RST that the release itself sends after an ABORT, the
RTO limit or the keepalive limit. Fast-path frames of the session end as given
under Trigger, late fields, decision and outcome (Release). The release cycle
is not visible at the ports, but it comes at least one cycle before the status
4 outcome of any trigger of the session that the release ends, so a test can
take that outcome as the latest release cycle. The RST is requested in the
same write-back and goes out like any control frame once the session's dropped
frames have left the builder.

A builder frame of the old connection that is already on the wire at the
release is cut short. Its next beat is presented with ``tlast`` and ``tuser``
set, and the rest of its beats are taken from the builder and thrown away.
With ``tready`` high that last beat is presented in the cycle after the
release, so no later than the cycle of the status 4 outcome above. When the
beat presented in the release cycle is held by ``tready``, the last beat
follows it. A frame whose last beat is already presented in the release cycle
ends as it is. This applies to every kind of builder frame except the
release's own RST and a RAW frame. The port stays with the cut frame until
its remaining beats have been taken from the builder, one a cycle (see Frame
timing).

Each frame of the session that exists at the release ends as follows:

.. list-table::
   :header-rows: 1

   * - Frame at the release
     - What happens to it
     - What it hands back
   * - accepted trigger that has not presented its first beat, decided or not
     - dropped, outcome with status 4 (see Trigger, late fields, decision and
       outcome)
     - its bytes, cells and index entry with the outcome
   * - fast-path frame on the wire
     - ends with ``tuser`` set at its next beat, status 4
     - its cells when it ends
   * - granted SEND that has not presented its first beat, wherever it waits
       (payload read in flight, staged, prepared or set aside in the builder,
       or chosen by the output stage)
     - dropped. Its payload is still read from host memory and staging, and
       thrown away
     - its bytes to the send credit, its cells and index entry to the cell
       room, and its token at the session's next bucket visit, all in one
       hand-back
   * - pure ACK, SYN, FIN, window probe or keepalive that has not presented its
       first beat
     - dropped
     - nothing, it reserved nothing
   * - retransmission that has not presented its first beat, or is still
       requested
     - dropped, its buffer read is aborted and its pin released, and a
       request still queued is removed without a read
     - nothing
   * - RAW frame naming the session
     - sent, it is not part of the connection
     - nothing
   * - builder frame already on the wire (data, pure ACK, SYN, FIN, probe,
       keepalive or retransmission)
     - ends with ``tuser`` set at its next beat, and its outcome is an abort,
       so ``snd_nxt`` does not move. A retransmission's buffer read runs to its
       end on the thrown-away beats, and its pin is released then
     - a SEND's bytes to the send credit, and its cells and index entry, with
       the outcome once its remaining beats have been taken from the builder.
       Its token is spent

A SEND completes when its payload has been fetched, so one that was fetched
before the release has already completed with status 0 and gets no second
completion. One that is still in the descriptor store completes with status 1,
because the session is no longer established. One whose payload read is in
flight at the release also completes with status 1, when the read ends. Until
every granted SEND of the old connection has left the staging buffer, a new
SEND of the session waits in the descriptor store, so that it never completes
with the old connection's status. The hand-back of a dropped SEND
comes once its payload has passed through the builder's buffer, which takes one
cycle a beat after any frame that was streaming. An OPEN of the session waits
until every hand-back of the old connection has been applied, because it waits
for the session's cells and index entries (see TIME_WAIT below). A cut frame
hands its cells back only when its remaining beats have been taken from the
builder, as a frame sent whole does, so an OPEN submitted after an ABORT also
waits for those beats and does not overtake the release's RST.

As an example, take an ABORT of session 0 while the port is held by another
session's order, a 300-byte SEND of session 0 waits in the builder and an
undecided order of session 0 holds the second slot. In the release cycle the
SEND is dropped and the order is aborted. The order's outcome (status 4) comes
one or two cycles later, the SEND's 38 payload beats are drained, and its 300
bytes, five cells, index entry and token are handed back. The first frame of
session 0 after the release is the RST, with the sequence number that the
SEND would have taken.

RST generation. The engine sends an RST in these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Sequence number
     - ACK number
     - Flags
   * - ABORT in ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2 or CLOSE_WAIT
     - ``snd_nxt``
     - ``rcv_nxt``
     - RST, ACK
   * - keepalive limit reached
     - ``snd_nxt``
     - ``rcv_nxt``
     - RST, ACK
   * - ``RTO_LIMIT`` reached, by data or FIN resends
     - ``snd_nxt``
     - ``rcv_nxt``
     - RST, ACK
   * - a segment without RST for a configured session in CLOSED, with ACK set
     - SEG.ACK
     - SEG.SEQ + SEG.LEN
     - RST, ACK
   * - as above, ACK clear
     - 0
     - SEG.SEQ + SEG.LEN
     - RST, ACK
   * - a segment without RST in SYN_SENT whose ACK does not acknowledge ISS + 1
     - SEG.ACK
     - SEG.SEQ + SEG.LEN
     - RST, ACK

SEG.LEN counts the payload, SYN and FIN. The session stays in its state after
the last two cases, and a SYN in SYN_SENT is resent with its own ISS. A session
in CLOSED holds at most one such RST answer. A segment that arrives after the
RST was prepared rewrites the answer, and the RST's transmit outcome leaves
the answer pending when its sequence number or ACK number is no longer the
answer's, so the last segment is always answered with its own numbers, by the
next RST. TCP segments whose four-tuple matches no configured session are not
answered. They go to the host whole as raw-frame records, like other frames
the engine does not handle.

Limits. An OPEN fails with event 4 when the RTO expires after the SYN was sent
``SYN_RETRIES`` + 1 times in all. The RTO starts at ``RTO_INIT`` and doubles
each time up to ``RTO_MAX``. A session with keepalives on (``KEEP_TICKS``
not zero) sends a probe after ``KEEP_TICKS`` ticks without an acceptable
segment and again every ``KEEP_TICKS`` ticks, and is reset (RST sent, event 2)
when ``KEEP_PROBES`` probes in a row got no acceptable segment. Any acceptable
segment clears the count. The deadline is armed from ``KEEP_TICKS`` when an
acceptable segment arrives or a probe is sent, so a new ``KEEP_TICKS`` applies
to a session from its next such event, and a session that has received nothing
since the write keeps its old deadline. Zero-window probing never gives up, as RFC 9293
requires.

Timer latency. Every timer (RTO, delayed ACK, persist, keepalive and the
lifecycle timer) has a deadline in ticks of the timestamp clock. A deadline
falls due on the tick, or the ``TS_NOW`` write, at which ``ts_now - deadline``
as a signed 32-bit value stops being negative, or when it is set to a value
that is already due, in which case it counts from the cycle after the write.
Its expiry is taken by the pipeline no later than ``SESSIONS`` + 1 cycles after
that cycle plus every cycle in which a timer expiry,
of any session, was waiting and the pipeline did not take it. The pipeline
passes over a waiting expiry in a cycle in which it takes a receive event or a
transmit outcome, in the three cycles after it took any event of the expiry's
session, and while a segment of that session is between its last beat on
``s_axis_rx`` and its receive event (at most 14 cycles a segment). The session's
write-back follows 6 cycles after the expiry is taken, and frames it asks for
are then scheduled as usual. As examples at 64 sessions: with nothing else
going on the bound is 65 cycles, and with frames leaving back to back, no
aborted frames, no receive traffic and no host commands it is 138 cycles
(2 x ``SESSIONS`` + 10), because a transmit outcome comes at most every 8
cycles and costs at most 4. Note that a run of
back-to-back segments of one session can keep a segment of it in flight at
every cycle, and for as long as it lasts it holds that session's expiries and
those behind it in the sweep.

Idle ACK. A session with timestamps that has sent nothing for 2^30 ticks
sends a pure ACK with sequence number ``snd_nxt`` and a current TSval. This
keeps the peer's TS.Recent within 2^31 of the session's TSval, so that PAWS at
the peer never rejects the session's next segment (about 12 days with the
1 ms tick). The ACK is sent in ESTABLISHED and CLOSE_WAIT, and in FIN_WAIT_2
when ``FW2_TICKS`` is 0.

PAWS. Both sides compare timestamps as 32-bit serial numbers, so PAWS works
across the wrap of the timestamp clock. The clock can be preset with a TS_NOW
write to test this. TS.Recent takes the TSval of an acceptable segment whose
sequence number is at most Last.ACK.sent (RFC 7323 section 4.3). That is
the SYN-ACK's sequence number plus 1 when the session becomes ESTABLISHED,
and then the ACK number of the last segment of the session, other than an
RST, that was sent and not aborted. It changes at the segment's transmit
outcome, as ``SND_NXT`` does, so a segment received up to 4 cycles after the
sent frame's last beat may still find the older value.

Four-tuple check. A commit to SESS_CMD is refused when another session has the
same local port, remote port and remote IP, whatever that session's state.
SESS_CMD.REFUSED and SESS_CMD.DUPLICATE are set, the CFG_ERROR cause is raised
and nothing changes. Recommitting a session's own four-tuple is allowed. A
session that was never committed since reset has no four-tuple and matches
nothing, so ports and address zero can be committed like any other tuple.

SEND payload errors. A SEND whose payload read gets SLVERR or DECERR completes
with status 4. Nothing of it is sent, and it takes no sequence space. Its
reserved bytes, token and ``ceil(length/64)`` cells go back to the session once
every message fetched ahead of it has been taken for transmission, which can be
after its completion record. The bytes and cells return at that point, and the
cells count as freed for an OPEN that waits for the session's cells. The token
returns within ``SESSIONS`` + 1 cycles of it, unless the session's bucket has
refilled to its burst by then. Later SENDs of the session therefore see the
same credit, cells and tokens as if the SEND had never been granted, and one
that asks before the return waits in the descriptor store. The submission ring
halts as described under Interrupts and errors.
