Architecture
============

Orewa-TOE owns 64 TCP sessions on one 25GbE port. It sits between a
25GBASE-R MAC, the strategy logic that decides orders, and host software.
Everything runs on one clock, ``clk`` at 390.625 MHz, which is the MAC's 64-bit
beat rate, so one beat a cycle is line rate. There is one synchronous,
active-high reset, ``rst``.

Every change to a session goes through one read-modify-write pipeline over the
session table. Receive, transmit, timers, host commands and register requests
are requesters of that pipeline. Its write-back drives the flop mirrors that the
fast path and the scheduler read in one cycle. The data paths (transmit beats,
receive payload, host DMA) never wait on the pipeline inside a frame.

.. code-block:: text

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

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``otoe_regs``
     - AXI4-Lite registers, global configuration, session and template
       staging, global counters, interrupt cause and mask
   * - ``otoe_sess_table``
     - the read-modify-write pipeline: arbitration, record memory, same-session
       stall and forwarding, write-back and its side effects, mirrors, init
   * - ``otoe_sess_exec``
     - the execute stages E1 to E3, built from the slices ``otoe_exec_rx``
       (rx tcp), ``otoe_exec_cc`` (congestion and recovery), ``otoe_exec_rtt``
       (RTT and timers) and ``otoe_exec_conn`` (connection manager)
   * - ``otoe_timer_wheel``
     - timestamp clock and the sweep of per-session deadlines
   * - ``otoe_rx_parse``
     - Ethernet, 802.1Q, IPv4 and TCP parsing, checksums, four-tuple CAM,
       options, receive events
   * - ``otoe_rx_deliver``
     - receive payload buffer, in-order delivery, message framing, receive
       records
   * - ``otoe_fast_path``
     - trigger decision, frame slots, template store, late fields and
       compensation, send reservations, and the output stage to the MAC
   * - ``otoe_tx_sched``
     - transmit classes, next-sequence table, token buckets and the frame
       builder for every frame that is not a template frame
   * - ``otoe_rtx_buf``
     - retransmission cells, metadata, free list, per-session chains and
       segment pointers
   * - ``otoe_host_dma``
     - AXI4 manager, submission ring, descriptor store, send staging, receive
       ring and interrupt moderation

Unit interfaces
---------------

Bundles are packed vectors whose field offsets are localparams in the shared
include file (``RXE_*``, ``TXE_*``, ``HCE_*``, ``SCFG_*``, ``TD_*``, ``HS_*``,
``TMW_*``, ``EV_*``, ``FX_*``, ``RXV_*``, ``HEVB_*``). A field named ``X`` of
width ``w`` sits at ``bundle[X +: w]``. Per-session flop arrays are flattened
with session ``s`` at ``[s*w +: w]``. A ``_valid`` without a ``_ready`` is a
one-cycle pulse that the receiver must take in that cycle.

Pipeline requesters
~~~~~~~~~~~~~~~~~~~

The session table arbitrates five requesters with fixed priority: receive
events (``rxe_``), transmit outcomes (``txo_``), timer expiries (``tme_``), host
commands (``hce_``) and register requests (``preg_``). Each is a valid/ready
handshake. The pipeline takes at most one event a cycle and never accepts one
before ``init_done``. A requester whose session was admitted in one of the
three cycles before sees ``ready`` low, while requesters of other sessions are
served, so no event ever waits inside the pipeline. rx parse raises
``rxd_valid`` with ``rxd_session`` for a matched frame from its last beat (or
from the cycle its four-tuple match is known, if that is later) until the
segment's event is accepted (or the frame turns out to be dropped), and while it
is raised no timer, host or register event of that session is admitted. The
hold starts at the last beat rather than at the match because a full-size frame
lasts longer than a short delayed-ACK timer. Held from the match, the delayed
ACK of one segment would wait for the event of the next segment of a
back-to-back pair, and the session would send one ACK for the pair instead of
one per segment.

A transmit outcome of the session that ``rxd_valid`` names gives way for up to
two cycles of its wait. The receive event of a segment without payload can
follow its last beat by two cycles, and an outcome admitted in between would
hold it for up to three. The outcome's wait is bounded by 9 cycles instead of 7
(``sess_table_wait``). The resend for such an ACK on an idle port then fits
the 16 cycles of the Retransmission timing rule as follows: the receive event
enters 2 cycles after the ACK's last beat, and the first beat of the resend is
presented 13 cycles after that. An outcome of the same session admitted in the
cycle before the last beat, when the frame is not yet named, still holds the
event for one cycle, which is the 16th.

.. list-table::
   :header-rows: 1

   * - Port
     - From
     - Meaning
   * - ``txo_*``
     - output stage
     - every frame that ends on the wire and concerns a session: data commit
       (``TXK_DATA``, sequence, length, reservation bytes to release, ACK sent,
       TSval), data abort (``TXK_DATA_ABORT``, reservation bytes only), SYN,
       FIN, pure ACK, retransmission and RST sent
   * - ``rxe_*``
     - rx parse
     - one valid TCP segment of a matched session, at most one every 8 cycles
       (``RXE_*``). ``RXE_PAY_OK`` is clear when the payload was not stored.
       ``RXE_TAG`` is the frame's tag in rx parse, which comes back with the
       verdict
   * - ``tme_*``
     - timer wheel
     - a hint that one or more deadlines of the session have passed (bit mask
       ``TMK_*``)
   * - ``hce_*``
     - host DMA
     - open (with ISS and tag), close and abort
   * - ``preg_*``
     - registers
     - ``ROP_READ`` returns the whole record on ``presp_rec``. ``ROP_CONFIG``
       writes the static session fields if the session is CLOSED and answers
       ``presp_ok``

Execute stages
~~~~~~~~~~~~~~

``otoe_sess_table`` hands one event a cycle to ``otoe_sess_exec`` on
``ex_in_*`` together with the current record (already forwarded). The event is
``{body, source}`` laid out by ``EV_*``. Exactly ``EXEC_LAT`` (3) cycles later
``ex_out_*`` returns the new record, a write enable and the side-effect bundle
``FX_*``. The execute stages never stall and hold no per-session state.
``rtq_*`` leaves the execute stages from the stage that detects a loss and
asks the scheduler to resend every stored segment of the session that holds a
byte of ``[rtq_seq, rtq_end)``, in sequence order. A third duplicate ACK or
a NewReno partial ACK is found in E1, and its request leaves one cycle after
the event enters. A NewReno request covers one segment
(``rtq_end = rtq_seq + 1``), and a SACK session's runs from snd_una to the
first stored SACK range, at most one SMSS. SACK recovery, its entry on SACK
information alone, an RTO and go-back-N are decided in E3, and their requests
leave three cycles after. The scheduler keeps
every request in a queue and raises ``rtq_afull`` while that queue could not
take everything the execute stages may still send. The scheduler hands the
retransmission buffer a lookup hint (``lk_*``) for the lookup the builder will
make next, so that the index reads run while the scheduler and the builder act
on it.

Write-back side effects
~~~~~~~~~~~~~~~~~~~~~~~

In the write-back cycle ``otoe_sess_table`` registers ``FX`` and drives every
side effect in the same cycle as the record write. The mirrors are loaded from
W's registers and show the new values one cycle after W:

.. list-table::
   :header-rows: 1

   * - Port
     - To
     - Meaning
   * - ``mir_est``, ``mir_closed``, ``mir_credit``, ``mir_ack_now``,
       ``mir_ctl``, ``mir_mss``, ``mir_cwnd_lim``
     - fast path, scheduler, host DMA, registers
     - per-session flops: established, CLOSED, send credit
       ``min(snd_una + snd_wnd - snd_nxt, cwnd - pipe)`` saturated to 17 bits
       (zero when not established), an ACK is wanted now, control-frame
       requests (``CTL_*``), effective send MSS, and whether cwnd rather than the window limits the credit
   * - ``wb_*``
     - scheduler
     - one pulse per write-back with its session and requester, so that the
       scheduler can stop masking a request it has already served and count
       the session's transmit outcomes as applied
   * - ``hs_wr_*``
     - fast path, scheduler
     - dynamic header shadow row (``HS_*``): ACK number, window field,
       TS.Recent, timestamps and SACK negotiated, the receive scale to offer
   * - ``tmw_*``
     - timer wheel
     - the session's deadlines and armed bits (``TMW_*``)
   * - ``rbu_*``
     - retransmission buffer, scheduler
     - ``RBU_ACK`` with the new snd_una, ``RBU_RELEASE`` when the session
       enters CLOSED
   * - ``rxv_*``
     - rx deliver
     - the verdict of each receive event: deliver or drop, bytes to trim at the
       front, bytes to deliver, the frame's tag (``RXV_TAG``) and whether the
       segment brought the peer's FIN (``RXV_FIN``). Verdicts of different
       frames may come in any order
   * - ``hev_*``
     - host DMA
     - session events and command completions (``HEVB_*``)
   * - ``rel_*``
     - fast path
     - release of send-credit reservation bytes of a transmit outcome, one
       cycle before the new snd_nxt reaches the credit mirror, so that the
       fast path's reserved bytes drop in the cycle the mirror changes
   * - ``nsw_*``
     - scheduler
     - sets the next-sequence table entry of a session (active open)

During the init sequence after reset (one session a cycle) the table writes a
cleared record, a cleared header-shadow row and a disarmed timer row for every
session, then raises ``init_done``.

Credit, tokens and cells
~~~~~~~~~~~~~~~~~~~~~~~~

The fast path owns the per-session reserved byte counters and decides, in one
cycle from flops, both triggers and host reservations. A host reservation
(``hr_*``) asks for ``hr_len`` bytes of a session and gets ``hr_grant`` (or a
reason code) in the same cycle. A trigger accepted in that cycle wins and the
host request is refused with ``RSN_BUSY``. Every grant reserves the bytes, takes
a token (``tb_take_*``) and reserves ``ceil(len/64)`` cells (``rsv_*``). A frame
that never starts returns its cells with ``rsv_rel_*``. Committed bytes return
through ``rel_*`` and aborted bytes through ``TXK_DATA_ABORT`` and then
``rel_*``. A granted SEND whose payload read fails hands its whole grant back
on ``hrel_*`` from the host DMA: the bytes to the fast path's counters, the
cells and index entry to the retransmission buffer and the token to the
scheduler's bucket. ``cells_avail`` is the free cells not reserved, and ``cells_room``
is each session's quota less its used and reserved cells. ``tb_ok`` is one
token-bucket bit per session, owned by the scheduler. ``sess_busy`` marks a
session with a queued or undecided fast-path frame, whose other frames the
scheduler holds.

Next-sequence table
~~~~~~~~~~~~~~~~~~~

The scheduler owns ``nsq[s]``, the sequence number of the next new byte of
session ``s``. Every new frame takes its sequence from it. ``nsq_rd_*`` is a
combinational read for the fast path. ``nsq_adv_*`` from the output stage
advances it in the cycle the last beat of a committed data frame transfers (by
the payload length, plus one for a FIN) and when a SYN is sent (by one).
``nsw_*`` sets it at active open. An abort leaves it alone.

Builder frames
~~~~~~~~~~~~~~

The scheduler's builder offers one prepared frame at a time to the output stage
(``bf_valid`` with its descriptor). The output stage takes it with ``bf_take``
in the cycle before its first beat would be loaded, unless a fast-path frame is
ready, which always wins. After ``bf_take`` the beats stream on ``bf_beat_*``
and the builder guarantees one beat every cycle that ``bf_beat_ready`` asks for,
up to the beat with ``bf_beat_last``.

A frame can also be taken in a cycle in which no beat loads: with no frame
feeding the output register, at the cancel of a taken fast-path frame, or when a
fast-path frame aborted at a beat shown for the first time ends with that beat. Loading its first beat only in the next cycle
would leave a slot empty although the frame was ready, for example when the
frame is offered one cycle after the last beat of the frame before it loaded.
The builder therefore also offers the first beat of the prepared header
(``bf_lead_data``) and says whether it may go at once (``bf_lead_ok``, never for
a raw frame, whose first beat is host data, and never for a frame whose first
beat would wait for the builder hold or a resend). The output stage then loads
that beat in the take cycle and raises ``bf_lead``, and the stream starts the
frame at its second beat. The header refresh of such a frame starts one cycle
later, as the shadow row it reads in the take cycle returns, so the refreshed
fields and the checksum difference keep their distance from the first beat. A frame
taken at the last beat of a dropped pure ACK or of a frame cut at a release does
not lead. The frame behind a cut frame starts no earlier than if the cut frame
had been sent whole.

For example, a 15-beat frame whose last beat loads in cycle ``c`` is on the
wire in cycles ``c-13`` to ``c+1``. A builder frame offered in ``c`` loads its
first beat in ``c+1`` from the stream, and one offered in ``c+1`` leads and
loads it in ``c+1`` as well, so in both cases the port carries a beat in
``c+2``. The descriptor says what the output stage
reports at the end (``bf_kind``, sequence, payload length, reservation bytes,
ACK, TSval, FIN), whether the payload is written into cells (``bf_store``), and
where the payload starts in the frame (``bf_pay_off``). A raw host frame has
``bf_raw`` set and produces no outcome. ``bf_pure`` marks a pure ACK (not a
probe or keepalive) and ``bf_win`` carries its window field, because the
output stage may drop it (below). ``bf_drop`` tells the scheduler that the
last beat of a taken frame was consumed without reaching the MAC, so that no
frame end and no outcome are owed for it.

Cells
~~~~~

The output stage writes every stored frame's payload into the retransmission
buffer as it passes the output register: ``cw_start_*`` at the first beat,
``cw_word_*`` with each 32-byte word of payload (the last one zero padded), and
``cw_end_*`` at the last beat with commit or abort and the payload's
ones'-complement sum. The buffer always takes them because the cells were
reserved.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction at the buffer
     - Meaning
   * - ``lk_valid``, ``lk_session``, ``lk_seq``
     - in
     - lookup hint, a one-cycle pulse (the execute stages' ``rtq_*``). The
       buffer may start the index reads for it and may ignore it
   * - ``ah_valid``, ``ah_session``, ``ah_seq``
     - in
     - a second lookup hint from rx parse (``rxh_*``): the ACK number of a
       segment without payload, one cycle after its early event is queued.
       ``lk_*`` wins when both come in one cycle
   * - ``rr_req_valid``, ``rr_req_ready``, ``rr_req_session``, ``rr_req_seq``
     - in, out
     - read of the stored segment that contains ``rr_req_seq``
   * - ``rr_rsp_valid``, ``rr_rsp_found``, ``rr_rsp_seq``, ``rr_rsp_len``,
       ``rr_rsp_sum``
     - out
     - one pulse per request: the segment's descriptor, or not found when no
       stored segment of the session's current generation contains the
       sequence or the segment lies wholly below snd_una
   * - ``rr_data_valid``, ``rr_data_ready``, ``rr_data``, ``rr_data_last``
     - out, in
     - the found segment's words in order, the last flagged
   * - ``rr_stale``
     - out
     - level, from the response until the next request: the found segment has
       since been acknowledged whole or its session released
   * - ``rr_abort``
     - in
     - one-cycle pulse: the requester gives up the current read. Words not yet
       delivered are dropped and ``rr_req_ready`` returns within 3 cycles

A request's response comes at least one cycle after the request is taken, and
data words follow the response. A lookup hint for the same session and
sequence as a later request lets the response come sooner, and nothing else
about the answer depends on it. The found segment is pinned from the response
until its last word has been read from the cell RAM or ``rr_abort``, and the
buffer frees no cell of a pinned segment.

Host messages
~~~~~~~~~~~~~

The host DMA fetches a message only after ``hr_grant``, into staging, and then
offers it on ``hm_*`` with its length and payload sum. The builder takes it with
``hm_ready`` and pulls payload beats on ``hd_*`` (byte 0 in lane 0). Once taken,
``hd_valid`` never drops before ``hd_last``. Raw frames come the same way with
``hm_raw`` set and carry a whole Ethernet frame.

Receive path
~~~~~~~~~~~~

rx parse streams the bytes it keeps of each frame to rx deliver (``pbw_*``, byte
0 in lane 0, from ``pb_frame_start``), the TCP payload for a segment or the whole
frame for the host. At the frame's end ``pfd_*`` says what the frame was (drop,
TCP segment or raw frame), and rx deliver answers ``pfd_stored`` in the same
cycle. rx deliver writes records to the host DMA on ``rxr_*``, a stream of
64-bit words whose first word is the record header.

Unit design
-----------

Registers
~~~~~~~~~

``otoe_regs`` is a plain AXI4-Lite subordinate with one write and one read in
flight. A write is taken in the cycle that both the address and the data are
valid, every response is OKAY, and nothing is taken before ``init_done``.
Global configuration lives in flops and fans out on ``cfg_*``, so a new value
applies from the next cycle. Writes to TS_NOW and SQ_PI become one-cycle pulses
(``ts_preset_valid``, ``sq_doorbell``).

Session configuration is never written into a unit directly. A commit to
SESS_CMD sends the staged fields through the pipeline as ``ROP_CONFIG``, and the
execute stages refuse it unless the session is CLOSED. Only an accepted commit
is broadcast on ``scfg_*``, and every unit that keeps per-session configuration
(the rx parse CAM, both static header shadows, the token buckets, the cell
quotas and the receive framing) takes its copy from that broadcast. A refused
commit sets SESS_CMD.REFUSED and the CFG_ERROR cause. A status read is a
``ROP_READ`` whose answer fills the SESS_ST registers from ``presp_rec``.

A commit first checks its four-tuple. The registers keep their own copy of the
receive CAM (``otoe_rx_cam``), loaded from the same broadcast, and look it up
with the captured configuration for three cycles. A hit on another session
refuses the commit here and sets SESS_CMD.DUPLICATE, and only a commit that
passes goes to the pipeline. The copy costs a second set of CAM flops, which a
second compare port on the rx parse CAM would save.

Templates take the same route. TPL_DATA is sent to the template store as a
whole 32-byte word (``tw_*``), and a valid command broadcasts the checked
descriptor on ``td_*``. We keep a valid bit per template here only to refuse
writes to a valid template. A trigger can use the template only once the
template store has summed it (STATUS.TPL_BUSY), and any template command that
arrives while TPL_BUSY is high is refused.

The 26 counters from 0x0300 and RX_EVQ_DROP are 32 bits wide and count pulse
bits from the units. The STALE_TAG counter can advance by two in one cycle,
because a stale late field and a stale decision may arrive together.

The unit is built from five register groups behind one AXI4-Lite front end.
The front end in ``otoe_regs`` runs both handshakes, answers ID, VERSION and
STATUS itself and gives every group the same decoded write (``write_en``,
``write_addr``, ``write_data``) and read address. Each group keeps its own flops
and a read mux that returns zero outside its own addresses, and the front end
ORs the five words into the read data register. The address ranges of the
groups must therefore stay disjoint, which the checker of ``otoe_regs`` asserts
by allowing at most one non-zero group word in any cycle.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``otoe_regs_cfg``
     - port, VLAN, window, timer and retry configuration, the host ring and DMA
       registers, the TS_NOW and SQ_PI pulses
   * - ``otoe_regs_irq``
     - IRQ_CAUSE, IRQ_MASK, interrupt moderation and ``irq``
   * - ``otoe_regs_sess``
     - session staging, SESS_CMD, the four-tuple check with its CAM copy, the
       pipeline request, the ``scfg_*`` broadcast and the SESS_ST words
   * - ``otoe_regs_tpl``
     - template staging, the descriptor checks, the valid bit per template and
       the ``tw_*`` and ``td_*`` commands
   * - ``otoe_regs_cnt``
     - the event counters

The session group reports its refusals to the interrupt group on two wires,
``dup_refused`` for a duplicate four-tuple and ``commit_refused`` for a commit
the pipeline refused. Either sets CFG_ERROR, also in a cycle in which the host
writes IRQ_CAUSE, because the write clears only causes that were already set.

Session table and pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~

``otoe_sess_table`` keeps the session records in one 1R1W RAM of ``SESSIONS``
rows of ``REC_W`` bits, and every change to a session is a read-modify-write of
its row. An event is picked in A, its row is read in R and arrives in F, where
we forward and check for an older event of the same session. The execute stages
start on the event in F's cycle and return the new record three cycles later,
which W writes together with every side effect.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - c
     - A
     - fixed-priority pick (``rxe``, ``txo``, ``tme``, ``hce``, ``preg``) among
       requesters whose session was not admitted in the last three cycles, and
       ``ready`` to the winner
   * - c+1
     - R
     - record RAM read
   * - c+2
     - F, E1
     - RAM data or a forwarded record, first compares in the execute slices
   * - c+3
     - E2
     - slice results merged into one record
   * - c+4
     - E3
     - RTO and deadlines, window and cwnd room, side effects formed
   * - c+5
     - execute output
     - the smaller room is picked and saturated into the credit, and W loads
       the result at the end of this cycle
   * - c+6
     - W
     - record write, side-effect pulses, the mirrors load from W
   * - c+7
     -
     - new mirror values visible

A holds back a requester whose session was admitted at A in any of the three
cycles before, and serves the highest requester of another session in that
cycle. Two events of one session therefore enter A at least four cycles apart,
so the second reaches F no earlier than the cycle in which the first is in W,
and F never stalls. The held requester keeps its event and its place in its
own queue, so events of one session are applied strictly in the order each
requester offers them. A receive event has first priority at A. Timer, host
and register events of a session are not admitted while ``rxd_valid`` names
that session. A receive event therefore waits at most three cycles, behind a
transmit outcome of its session or behind a timer, host or register event
admitted just before ``rxd_valid`` rose. Receive events come at most once every
8 cycles and transmit outcomes at most once per frame, so the lower requesters
still find free cycles. Note that fixed priority has no aging: a session that
keeps receiving segments back to back can hold its own timer, host and register
events back for as long as the burst lasts.

F takes its record from one of three places, in this order: W's record when W
writes F's session in this cycle, a held copy when W wrote the session while the
event sat in R, and otherwise the RAM. The match of F against W is found a
cycle early, so the record multiplexer has flop selects only.

The held copy is the finding of the pipeline model described in Protocol
models. Forwarding from W alone is not enough with a read-first one-read
one-write memory, so F also forwards from the previous cycle's write-back. As
an example, take two events A and B of session 5. A is admitted at cycle 0 and
writes back in W at cycle 6. B admitted at cycle 4 is in F at cycle 6 and takes
W's record. B admitted at cycle 5 instead is in R at cycle 6 and reads the row
while A writes it, so the RAM returns the old row, and at cycle 7 it uses the
copy of W's record taken at cycle 6.

After reset W runs the init sequence. It writes a zero record, a cleared
header-shadow row and a disarmed timer row for one session a cycle and then
raises ``init_done``, before which no requester is served. The mirrors reset to
CLOSED with no credit. The register answer ``presp_*`` and every other side
effect leave from W.

The mirrors change one cycle after W. They used to load from the execute output
in the cycle before W, which put the per-session write of 64 mirror rows behind
the credit compare of E3, the longest path of the top at full size. Every
reader sees the later mirror together with the other results of the same
write-back. The fast path's reserved bytes drop one cycle after ``rel_*``, so
the release and the new credit land in the same cycle, and a trigger in any
cycle counts a frame's bytes exactly once, either as reserved or as sent. The
scheduler's count of outcomes not yet written back drops one cycle after
``wb_*``, so it stops holding a session in the cycle the control and ACK
requests of that write-back appear in the mirrors. For example, a 64-byte frame
of session 3 whose outcome is in W at cycle 100 is still reserved at cycle 100
against the old credit, and from cycle 101 the credit is 64 bytes smaller and
the reservation is gone.

Execute stages E1 to E3
~~~~~~~~~~~~~~~~~~~~~~~

``otoe_sess_exec`` passes every event with its record through four slices. Each
slice reads the whole event and record and writes only its own fields. In E2 the
record of the receive slice (segments of synchronized sessions) or of the
connection manager (everything else) is taken and the congestion fields are
merged in. In E3 the timer slice settles the RTO and the deadlines on the final
record, and the mirrors, the header-shadow row and the side effects are formed
from it. The window room and the cwnd room leave E3 in flops, and the credit is
picked from them and saturated in the output cycle. In SACK recovery the cwnd
room leaves E3 before the bytes requested in E3 come off it, and the SACK slice
subtracts them in the output cycle, where it also writes pipe and the HighRxt
of a request into the record. The record that W writes, and that F forwards to
the session's next event, is therefore complete as before.

.. list-table::
   :header-rows: 1

   * - Slice
     - Events
     - Fields it owns
   * - ``otoe_exec_rx``
     - segments of synchronized sessions
     - snd_una, send window, rcv_nxt, TS.Recent, delayed-ACK count, FIN and
       the closing states
   * - ``otoe_exec_cc``
     - ACK classes from the receive slice, RTO expiry, open and establishment
     - cwnd, ssthresh, bytes_acked, dupacks, recover, recovery flag
   * - ``otoe_exec_rtt``
     - every event
     - SRTT, RTTVAR, RTO, backoff, probe count, every deadline and armed bit
   * - ``otoe_exec_sack``
     - every event
     - SACK scoreboard, HighRxt, pipe, the go-back-N flag, and
       cwnd, ssthresh and recover when SACK information starts recovery
   * - ``otoe_exec_conn``
     - register requests, host commands, transmit outcomes, timer requests,
       segments in CLOSED and SYN_SENT
     - state outside synchronized segments, configuration, ISS, control
       requests, send-side counters

The receive slice checks a segment in RFC 9293 order with the RST and SYN rules
of RFC 5961. An RST at exactly rcv_nxt closes the session, and any other
in-window RST or any SYN gets a challenge ACK. A segment that fails PAWS is
dropped and ACKed, and a segment without timestamps on a timestamp session is
dropped without an answer. In-order data is trimmed at the front and at the
window's end, and out-of-order data is dropped and ACKed at once. Every second
delivered segment is ACKed at once, and otherwise a delivered segment arms the
delayed-ACK timer (DACK_TICKS). Owed ACKs are counted, ``ACK_NOW`` for the
first and ``ACK_MORE`` (4 bits, saturating) for those behind it, because a
sender counts duplicate ACKs and each segment that asks for one must get its
own frame. A segment that moves rcv_nxt clears ``ACK_MORE``, since one ACK of
the new rcv_nxt answers everything owed before it. An owed ACK is settled by
the outcome of any frame that left with the current rcv_nxt, whether new data,
a retransmission, a FIN or a pure ACK. Such an outcome takes one from
``ACK_MORE``, or clears ``ACK_NOW`` when ``ACK_MORE`` is zero, and it clears
the segment count and disarms the timer. While ``ACK_NOW`` stays set the
scheduler asks for the next pure ACK as soon as the outcome has been written
back.
A retransmission counts as well, because the output stage gives it the current
rcv_nxt at its first beat. The ACK number of each of these frames becomes
Last.ACK.sent for the TS.Recent rule of RFC 7323. The advertised window is
RCV_WND, shifted by the session's receive scale and saturated to 16 bits. It
does not shrink as the receive payload buffer fills, and payload that found the
buffer full arrives with ``RXE_PAY_OK`` clear and is not taken.

The congestion slice does slow start and congestion avoidance by byte
counting, with the initial window of RFC 5681 section 3.1 (``4*SMSS``,
``3*SMSS`` above 1,095 bytes, ``2*SMSS`` above 2,190 bytes), or one SMSS when
``REC_BACKOFF`` shows that the SYN was resent. The third
duplicate ACK enters fast retransmit with ssthresh ``max(flight/2, 2*MSS)``.
A session without SACK sets cwnd to ssthresh plus three MSS, adds one MSS for
each further duplicate ACK, and on a partial ACK deflates cwnd and retransmits
from the ACK (NewReno). A SACK session sets cwnd to ssthresh and leaves it
there until recovery ends. A full ACK ends recovery with cwnd at ssthresh. An
RTO sets cwnd to one MSS and cuts ssthresh only on the first expiry of a loss,
not on the backed-off ones. The slice's retransmission request is registered
from the E1 compares and leaves in the E2 cycle, three cycles ahead of W, so
that the scheduler can start the retransmission early.

The timer slice keeps SRTT and RTTVAR in the RFC 6298 form with shifts only.
Samples come from the echoed timestamp of an ACK that advances snd_una, so a
session without timestamps takes no samples and runs on RTO_INIT. The RTO is
``SRTT + max(1, 4*RTTVAR)`` ticks clamped to RTO_MIN and RTO_MAX, doubles on each
expiry up to RTO_MAX, and is armed by the first data outcome and re-armed or
disarmed by every advancing ACK. The persist timer runs while the session can
send, nothing is in flight and the peer's window is below one MSS. Its interval
is the RTO shifted by the probe count and clamped to RTO_MAX. Keepalives arm on
establishment and on every acceptable segment when KEEP_TICKS is not zero. An
expired persist or keepalive timer sets ``CTL_PROBE`` or ``CTL_KEEP``, and the
scheduler answers it with a pure ACK whose sequence is one below the next new
byte.

The connection manager does the active open. An OPEN in CLOSED moves to
SYN_SENT, asks for a SYN and sets the next-sequence table (``nsw_*``). It also
copies RCV_WSCALE into the record (``REC_CFG_WSCALE``), and that copy is the
only one the connection uses. The builder offers it in every SYN through the
header shadow (``HS_WSCALE``), and the SYN-ACK applies it as the receive scale
when the peer agrees to window scaling. A SYN-ACK
that acknowledges ISS + 1 establishes the session and fixes the options, and
the effective MSS becomes ``max(min(peer MSS, SESS_MSS), 88)`` less 12 with
timestamps, with 536 taken when the peer sent no MSS. There is no passive open.
The closing states are described under Connection lifecycle below.

The credit mirror is ``min(snd_wnd - flight, cwnd - pipe)`` with flight
``snd_nxt - snd_una``, saturated to 17 bits and zero unless the session is
ESTABLISHED or CLOSE_WAIT. pipe is the SACK slice's figure during SACK recovery
and go-back-N, and the flight otherwise. ``mir_cwnd_lim`` says which limit was
smaller, and the fast path uses it for the refusal reason.

Loss recovery
^^^^^^^^^^^^^

The SACK slice (``otoe_exec_sack``) keeps the scoreboard, finds lost holes and
picks the next segment to resend. Interface specification, Loss recovery,
gives the rules. Here is how the three stages and the output cycle share the
work. The edge compares and the edges of the union are decided in E1, and E2
ranks the edges into the four lowest ranges. E2 also decides which holes are
lost, E3 forms pipe and the requests, and the output cycle adds the requested
bytes to pipe and to the credit.

The scoreboard sits in the record as up to four ranges of absolute sequence
numbers (``REC_SACK``, count in ``REC_SACK_N``), ordered, apart and at or above
snd_una. Inside the slice every edge is an 18-bit offset from snd_una, which is
exact because the flight never exceeds the retransmission buffer (2^17 bytes at
full size). A session whose flight does not fit in 17 bits takes no blocks and
drops its ranges, which can only happen with a larger buffer.

E1 treats the four stored ranges and the four blocks of the event as eight
intervals. It checks each block against snd_una and snd_nxt, recognises the
D-SACK, and forms every edge both as an offset from the old snd_una and, trimmed,
as an offset from the ACK. In the same cycle it compares the pairs of edges
(left against right, right against right, left against left). Each pair of
left edges and of right edges is compared once, and an equality test gives the
mirrored order, so there are 112 small compares and 56 equality tests. An
interval's left edge is a left edge of the union when no other live interval
starts below it and reaches it, and likewise for right edges, with equal edges
kept once by index. E1 decides these edges for both sets of live intervals
(with and without the ACK's advance) and picks one by the ACK class, together
with the offsets from the ACK or from the old snd_una. The rank of an edge is
the number of union edges below it, so the k-th range of the union is the left
edge of rank k with the right edge of rank k. E2 counts the ranks as
thermometer codes of two halves, which needs no adder, keeps ranks 0 to 3 and
registers the four ranges.

A hole below range k is lost when three ranges lie above it or the SACKed
bytes above it exceed two SMSS. Only the top two holes can fail the first
test, so one addition of the top two sizes decides every hole, and the lost
holes are always the lowest ones. E2 makes that decision as soon as it has the
ranges, summing the edges in one carry-save tree instead of forming the sizes
first, and registers the number of lost holes with the four sizes. pipe is the
flight, less the SACKed bytes and the lost holes, plus the unSACKed bytes below
HighRxt. With c lost holes, the SACKed bytes and the lost holes together come to
the right edge of range c-1 plus the sizes of the ranges above it, because the
gaps and sizes below that edge add up to the edge itself. E3 masks those terms
by the registered count and adds them into pipe. NextSeg is HighRxt, or the
end of the range that holds it, when some range still lies above. E2 also
marks which ranges lie above NextSeg, from the compares with HighRxt it
already has, because the ranges of the union are apart, so a range lies above
the one that holds HighRxt exactly when its index is higher.

E3 then forms the requests. The first range starts at NextSeg, or at snd_una
on entry by SACK information, after an RTO (one SMSS at most) and on a partial
ACK that leaves no range (one SMSS). It runs to the left edge of the first stored range
above its start, which is the end of its hole. Four parallel compares of
cwnd less pipe against one to four SMSS give the bytes the range may cover, and
a hole longer than that is cut there. The second range is the next hole, from
the right edge of that stored range to the next left edge (or to the recovery
point in go-back-N), and it is asked for only when the first hole went whole
and both holes fit in cwnd less pipe. No request is made while ``rtq_hold`` is
high, and then HighRxt stays where it was, or moves to snd_una for a request
from snd_una, so that a later ACK asks again. Otherwise HighRxt moves to the
end of the last range and pipe and the credit take the requested bytes at once.
On the third duplicate ACK the slice's E1 request has already gone, so E3
only moves HighRxt to its end and adds its bytes to pipe. A retransmission's
transmit outcome changes nothing here but the counter, so no request waits for
an earlier one.

To keep E3 within the period, E2 already marks the ranges above NextSeg, so
the start (snd_una or NextSeg) is picked first and one hole search runs from
registers, and every sequence number the first range can end at is summed
beside the compares, so the decision only selects. pipe is summed in carry-save form, twelve terms
reduced to two halves in five levels, and each compare of cwnd less pipe
(against one to four SMSS, and against both holes) adds the two halves last,
so no compare waits for pipe itself. The halves can carry past the 18 bits of
pipe, which then wraps, so a compare that took that carry passes when its sum
is not below -2^18. pipe, four SMSS and the holes are each below 2^18, so a
cwnd of 2^20 or more always fits and the compares are 23 bits wide. Whether the recovery point lies above snd_una, which decides
entry and so the start, is compared in E2 from the merged record. pipe plus the requested bytes, cwnd less pipe after them for the
credit, and HighRxt at the end of the last range are finished in the output
cycle, where the credit is picked anyway. Both requests still leave E3 in the same cycle.

A range cut by cwnd less pipe ends a whole number of SMSS after its start, and
that is a segment boundary when the segments of the hole are SMSS long. When
they are shorter, the cut can fall inside a segment, which the range resends
whole, and the next range, which starts at the cut, resends it again. A
duplicate costs a frame but never skips a byte.

After an RTO the slice clears the scoreboard and runs go-back-N
(``REC_LR_GBN``) until snd_una reaches the recovery point. It treats every
unSACKed byte below the recovery point as lost, so the same NextSeg and pipe
logic resends the flight in order as the ACKs open cwnd. The recovery point is
taken from the record as the event found it, so its offset is formed in E1.

Requests from E1 (the congestion slice for NewReno, the SACK slice for the
SACK third duplicate ACK) and from E3 share ``rtq_*`` through a queue of
``RTQ_EXQ_DEPTH`` (8) entries. In one cycle an E1 request of one event and up to
two E3 requests of an event two cycles older can arrive (``RTQ_PUSH_MAX``),
and one leaves each cycle, E1 first. A request that finds the queue empty
leaves at once. The decisions see ``rtq_hold``, which is high while
``rtq_afull`` is or while the queue holds more than
``RTQ_EXQ_DEPTH - 2 * RTQ_PUSH_MAX + 2`` entries, because two cycles of
decisions can be on their way into it. The checker asserts that the queue never
overflows and that no request is decided while the hold is high.

The RTO limit lives in the timer slice. An RTO expiry with data in flight
whose backoff count has reached RTO_LIMIT does not resend. E2 then closes the
session as an abort does: state CLOSED, the RST request as the only control
request, the reset event and ``RBU_RELEASE``.

A few rules here are deliberate. A timer hint is only a hint, and E1 fires a
timer only if the record has it armed and its deadline has passed, so a stale
hint does nothing. A data outcome moves snd_nxt only when the frame ends beyond
it, so a late outcome never moves snd_nxt back.

Some parts are not built yet. The engine receives SACK blocks but sends none
of its own.

Connection lifecycle
~~~~~~~~~~~~~~~~~~~~

The close is split between the two slices by the event that drives it. The
connection manager takes the host's CLOSE and ABORT, the FIN and RST outcomes
and the timer expiries, and the receive slice takes every segment of a
synchronized session, so it finds the peer's FIN and the ACK of our FIN. Both
write the state and the lifecycle timer in E2, and no slice waits for another.

A CLOSE in ESTABLISHED or CLOSE_WAIT moves to FIN_WAIT_1 or LAST_ACK and sets
``CTL_FIN``. From that write-back the credit mirror is zero, so no trigger or
host reservation is granted, while frames that were granted before still go
out. The scheduler holds a session's control frames while it has a queued or
undecided fast-path frame or a builder frame whose outcome has not come back,
and takes the FIN's sequence number from the next-sequence table, so the FIN
follows the last data byte. SENDs that the descriptor store granted before the
CLOSE are a different matter, because they sit in staging where the scheduler
cannot see them. The store therefore counts each session's granted SENDs until
the builder takes them (or their payload read fails), and a command of the
session waits at the head of its queue until the count is zero.

The FIN outcome sets snd_nxt to the FIN's sequence number plus one, writes the
same value into the next-sequence table and sets ``REC_CTL_AGAIN``. That bit
goes to the builder in the header-shadow row (``HS_AGAIN``). A SYN or FIN built
while it is set takes the next sequence number less one and does not advance
the table, which is how a resent SYN or FIN keeps its own sequence number. The
output stage still advances the table by one for a resent SYN, and the
write-back of the SYN outcome puts it back to ISS + 1.

The TIME_WAIT slot of the timer row is the session's lifecycle timer, and the
timer slice leaves it alone. Its meaning depends on the state:

.. list-table::
   :header-rows: 1

   * - States
     - Deadline
     - On expiry
   * - FIN_WAIT_1, CLOSING, LAST_ACK (after the FIN went out)
     - the FIN outcome plus the RTO shifted by the resend count, at most
       RTO_MAX
     - ``CTL_FIN`` again if only the FIN is unacknowledged
   * - TIME_WAIT
     - entry or the last repeated FIN plus TW_TICKS
     - CLOSED, closed event, cells released
   * - FIN_WAIT_2 with FW2_TICKS not zero
     - entry plus FW2_TICKS
     - CLOSED, FIN_WAIT_2 timeout event (7), cells released
   * - ESTABLISHED, CLOSE_WAIT, and FIN_WAIT_2 with FW2_TICKS zero, with
       timestamps
     - the last frame sent plus 2^30 ticks
     - ``ACK_NOW``, a pure ACK at snd_nxt

An RTO that expires while only the FIN is unacknowledged also sets ``CTL_FIN``.
The RTO timer is armed for a FIN only when data was still in flight, so the
lifecycle timer is what resends a FIN that went out alone. The timer slice
counts a lifecycle expiry that resends a lone FIN in ``REC_BACKOFF``, as it
counts an RTO, and the same RTO_LIMIT test turns the expiry into a reset, so
FIN resends stop at the limit. The reset leaves through the same path as the
RTO limit, with the RST request, the reset event and every timer disarmed.

The FIN_WAIT_2 timeout shares the lifecycle slot with the idle ACK. The
receive slice arms it on entry to FIN_WAIT_2 when FW2_TICKS is not zero, and
the connection manager then leaves the slot alone at transmit outcomes, which
would otherwise move it to the idle-ACK deadline. FW2_TICKS is 30 bits wide,
so the timeout always comes before an idle ACK would be due, and PAWS at the
peer is not at risk.

In the receive slice, a FIN is taken in ESTABLISHED, FIN_WAIT_1 and FIN_WAIT_2
when it is in order and every byte before it was taken. The slice also finds
"our FIN acknowledged" (``REC_CTL_AGAIN`` set in FIN_WAIT_1, CLOSING or LAST_ACK
and an acceptable ACK of snd_nxt) and forms the next state from the two. Data
in a later state is not taken and is answered with an ACK. A FIN in TIME_WAIT
whose end is rcv_nxt (a repeat) restarts the timer, and the ACK for it comes
from the usual answer to an unacceptable segment. The peer's FIN is not a host
event from the write-back. It rides on the segment's verdict (``RXV_FIN``), and
rx deliver writes the peer-closed record when it has finished that frame, so
the record always follows the MESSAGE records of the data before the FIN, and
also comes for a frame whose payload was not delivered.

The limits are counted in the record. The SYN limit uses the RTO backoff count,
so an RTO in SYN_SENT whose backoff has reached SYN_RETRIES closes the session
with the open-failed event. ``REC_KEEP_SENT`` counts keepalive probes and is
cleared by every acceptable segment, and a keepalive expiry that finds it at
KEEP_PROBES resets the session with an RST.

A segment of a configured session in CLOSED, or one in SYN_SENT whose ACK is
not ISS + 1, asks for an RST through the same ``CTL_RST`` request as ABORT. Its
sequence number goes into the next-sequence table and SEG.SEQ + SEG.LEN into
rcv_nxt, which the builder reads as the ACK number from the header shadow. In
SYN_SENT the RST outcome writes snd_nxt back into the table, so a later SYN
resend is not disturbed.

A segment that arrives after the RST took its numbers rewrites the answer, so
the RST's outcome clears ``CTL_RST`` only when it carried the answer's numbers.
The record keeps the answer's sequence number in ``REC_SND_WL2``, which has no
other use before the connection is synchronized, and ``REC_RST_ANSWER`` marks
it valid. The outcome compares its sequence number with that field and its ACK
number with rcv_nxt. For example, two pure ACKs with the same SEG.SEQ but
different SEG.ACK leave rcv_nxt unchanged, and only the sequence number tells
the first RST from the answer to the second. ``REC_RST_ANSWER`` is clear in
every synchronized state, so the outcome of a release RST (ABORT, RTO or
keepalive limit) compares the ACK number alone. Only a later answer can change
what such an RST should carry, and that answer sets the mark.

Every entry into CLOSED releases the session's chain in the retransmission
buffer, which advances the session's 4-bit generation. We do not widen the
generation. Instead an OPEN waits in the descriptor store until the buffer
reports the session drained (no cell, index entry or reservation left,
``sess_drained``), so no segment or commit of an older generation exists when
the session opens again, however many resets came before.

Some lifecycle parts are not built yet. A SEND whose payload read fails still
keeps its reservation (see Host DMA).

Timer wheel
~~~~~~~~~~~

``otoe_timer_wheel`` runs the timestamp clock and sweeps the timer rows. The
clock counts cycles up to TS_TICK and then advances ``ts_now``. We compare with
TS_TICK rather than load from it, so a new rate applies at once. A TS_NOW write
presets the clock, and a TS_TICK of zero stops it.

The timer rows sit in a 1R1W RAM of ``SESSIONS`` rows, written from W on
``tmw_*``. The sweep reads one row a cycle in session order and compares all
five deadlines with ``ts_now`` in parallel. A row with an expired, armed
deadline becomes a hint on ``tme_*`` with a bit per expired timer. The sweep
waits only while a hint is waiting and the next row also has an expiry, so a
quiet session never holds it up.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - timer kinds per session
     - 5 (RTO, delayed ACK, persist, keepalive, lifecycle in the TIME_WAIT
       slot)
   * - rows read per cycle
     - 1, so a full sweep takes ``SESSIONS`` cycles when no hint waits
   * - hints waiting
     - 1

A deadline has passed when ``ts_now - deadline`` is not negative as a signed
32-bit value, so deadlines work across the clock's wrap.

The latency of an expiry follows from the sweep. A row that was read just
before the tick on which its deadline falls due is read again ``SESSIONS``
rows later, and the sweep loses a row only in a cycle in which a hint waits
for the pipeline and the next row also has an expiry. A row written with a
deadline that is already due can be read in the cycle of the write, which
returns the old row, so it costs one more cycle. The expiry is therefore taken
within ``SESSIONS`` + 1 cycles of falling due plus the cycles in which some
hint waited, as the Interface specification (Connection lifecycle) states.
The checker keeps a shadow of every row and asserts this bound for every
deadline and prints the longest latency it saw. An expired timer is
offered again on every sweep until W disarms or re-arms it. The RAM returns the
old row when it is read in the cycle of a write, and the stale hint this can
give is harmless because E1 checks it against the record.

Receive parser
~~~~~~~~~~~~~~

``otoe_rx_parse`` takes one beat a cycle and never backpressures the MAC. We
realign the stream so that the IPv4 header starts in lane 0 (a 2- or 6-byte
rotate) and parse it from its aligned words. The TCP header also starts at lane
2 or 6, so its words are cut straight from the beats with the same two
rotations. The TCP checksum and the frame length are summed on the input beat,
so both are known one cycle after the last beat. The option
parser (``otoe_rx_opt``) walks the option area eight bytes a cycle, one word
behind the stream. The four-tuple CAM (``otoe_rx_cam``) is in flops, is written
from the session configuration broadcast and compares the remote address a
cycle ahead of the ports. The ports are looked up from the raw beat that
completes them, so the match is known long before the second TCP word.

Beside the option parser, the CAM and the cut, the parser has three stages.
``otoe_rx_hdr`` takes the beats, parses the Ethernet and IPv4 headers, sums the
TCP checksum and cuts the TCP words. ``otoe_rx_match`` takes the CAM's answer,
the TCP header fields and the payload decision. ``otoe_rx_event`` makes the
verdicts, the receive events, the lookup hint and the session hold. The stages
share per-tag records, whose layouts are kept in one include file.

The option walk does not add lengths lane by lane in its step. When a word is
taken, every lane but the last gets its kind, its length checks and the position
of the next option, and we turn that position into a hop to a later lane of the
same word. The step then only follows the hops from the lane where the walk
enters the word, and the last lane, whose length byte comes with the next word,
is worked out beside it. The walk ends in the same cycle as a lane-by-lane walk
would.

A copy of the raw beats runs six cycles behind the parser and goes to rx deliver
on ``pbw_*``. By the time a frame's payload reaches the cut (``otoe_rx_cut``) its
CAM match and payload offset are known, so a matched segment restarts its frame
at the first payload word, rotated so that payload byte 0 is in lane 0. Any
other frame goes out whole. A matched segment without payload is decided as soon as its checksums,
options and match are known, and its receive event is queued then. This is two
cycles from the last beat to ``rxe_valid`` when the options are none, or NOP,
NOP and timestamps followed by up to three SACK blocks. Other option layouts
take up to five cycles. Eight cycles after the last beat every other verdict is
known, and the parser issues the frame descriptor ``pfd_*`` and, for a segment
with payload, its receive event. A segment decided early still gets its
descriptor then.

A late event takes its frame's parsed header one cycle after the verdict. The
parsed header stays in the match and option registers until the next TCP header
starts, and is copied once then, so the verdict and the push look for the
frame's tag in these two places. One copy is enough, because the header after
next starts at least four cycles after the push, even with a one-beat frame in
between. The unit testbench's checker asserts that every late event finds its
header.

Events reach the pipeline in frame order. A late event is queued ten cycles
after its frame's last beat, and the next frame can be decided one cycle after
its own last beat, so the parser holds an early event while the frame before it
is matched and undecided. The early event then follows the late one without the
8-cycle spacing, described below.
``rxd_session`` names the oldest matched frame between its last beat and
acceptance, which is the next event to be offered.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - frames in flight, named by a tag
     - 8
   * - raw copy behind the parser
     - 6 cycles
   * - receive event of a segment without payload, usual layouts
     - 2 cycles after the last beat
   * - verdict and descriptor
     - 8 cycles after the last beat
   * - receive event queue (``otoe_rx_evq``)
     - 4 events, offered at least 8 cycles apart, except an early event right
       behind a late one
   * - shortest frame accepted
     - 60 bytes

A segment goes to the pipeline only if the frame is for our unicast MAC and
PORT_IP, passes the VLAN rule, is an unfragmented IPv4 TCP segment with good
checksums and options, and hits the CAM. The event queue's 8-cycle spacing runs
from the start of an offer, so a wait for ``ready`` eats into the next gap and
back-to-back minimum frames keep their pace.

An early event whose offer would start right after a late event's offer does
not wait for the spacing. A late event is offered about 11 cycles after its
frame's last beat, and the frame of the early event behind it ended at least 8
cycles after that frame, so the pair still comes no faster than its frames
did. Without this, a duplicate ACK that ends 8 or 9 cycles behind a data
segment of another session would enter the pipeline 10 cycles after its last
beat instead of 2, and its resend would start up to 8 cycles beyond the
Retransmission timing rule of the Interface specification. The next offer
after the early one waits the full spacing again, so at most two events are
offered in any 8 cycles.

The event queue never holds more than two events, so its four entries leave two
spare and no segment is dropped at line rate. The bound follows from three
rules of the units around it:

* every frame that can carry an event is at least 60 bytes, so it takes at
  least 8 beats, and the last beats of two such frames are at least 8 cycles
  apart (``e[k+1] >= e[k] + 8``) even with no gap between frames at all,
* the event of frame ``k`` is pushed between its own last beat and ten cycles
  after it (``e[k] <= p[k] <= e[k] + 10``), and an early event held behind the
  frame before it is pushed the cycle after that frame's, which is still within
  ``e[k] + 3``,
* the pipeline takes every offer within three cycles, because a receive event
  has first priority and waits only behind an event of its own session
  admitted in the three cycles before.

An offer starts once the queue is not empty and 8 cycles have passed since the
previous offer started, so offer ``k`` starts at ``o[k] = max(p[k] + 1,
o[k-1] + 8)``. Unrolled, ``o[k]`` is ``1 + p[j] + 8*(k - j)`` for some earlier
or equal ``j``, which is at most ``1 + e[j] + 10 + 8*(k - j) <= e[k] + 11``.
An early event right behind a late one can only start its offer sooner than
this.
Event ``k`` leaves by ``o[k] + 3 <= e[k] + 14``, while event ``k + 2`` is
pushed no earlier than ``e[k] + 16``. So event ``k`` has always left before
event ``k + 2`` arrives, and the queue holds at most events ``k + 1`` and
``k + 2``. At a 64-byte line rate (84 bytes on the wire, 10.5 cycles a frame)
the margin is larger still. The argument holds for any mix of sessions,
including consecutive ACKs of one session, and for any load of transmit
outcomes, timers and host commands, since none of them can keep a receive
event waiting longer than three cycles. A wait of up to five cycles would
still keep the bound.

The queue's checker asserts that no event is pushed into a full queue and that
the queue holds at most two events whenever no offer has waited more than
three cycles since it last ran empty. The session table's checker asserts the
three-cycle wait. The rx path unit test runs the back-to-back cases with a
ready that waits up to three cycles and requires no drop.

Some cases behave in ways one might not expect. A segment that finds the event
queue full is dropped whole, even a pure ACK, and is counted in
RX_PAYLOAD_FULL and RX_EVQ_DROP. By the bound above this happens only when
the pipeline holds events back for longer than it ever does. A frame for another unicast MAC or with a VLAN mismatch is
dropped and counted only in RX_FRAMES. A configured session's four-tuple
matches whatever its state, so segments for a CLOSED session go to the
pipeline and not to the host. The CAM never holds two sessions with one
four-tuple, because the registers refuse a commit that would make a duplicate
(Interface specification, Four-tuple check).

Receive delivery
~~~~~~~~~~~~~~~~

``otoe_rx_deliver`` stores the bytes that rx parse keeps and writes receive
records to the host DMA in arrival order. The payload buffer is one one-port RAM
of 128-bit rows, and we pack two incoming words to a row so that the port has a
free cycle for reads between any two writes. Every frame starts on a fresh row.
At the frame's end it is kept (``pfd_stored``) if it fit and the frame queue has
room, and otherwise its rows are given back at once. Verdicts come in any order and
are paired with their frames by ``RXV_TAG``. rx deliver counts frame
descriptors from reset to know each frame's tag, because rx parse sends one
descriptor per frame. A verdict that arrives before its descriptor waits on its
tag, and the verdict of a frame that kept no payload is dropped. A verdict must
come back before the descriptor of the eighth frame after its own.

A FIN without payload is the exception, because its verdict carries the
peer-closed record. When the verdict with ``RXV_FIN`` is already there at the
descriptor, the frame is queued with no rows if the frame queue has room.
Otherwise, and when the verdict comes after the frame was discarded, which is
the usual order for a pure FIN, the session number goes into a queue of late
FINs. The oldest late FIN moves to the tail of the frame queue in any cycle in
which the frame queue has room, and a frame that ends in the same cycle is
written behind it. A frame is kept only when no late FIN would still be
waiting after that cycle, so the frame queue holds entries in the order in
which they arrived, a late FIN counting from its verdict or descriptor. After a
frame whose verdict has ``RXV_FIN`` the engine writes a SESSION EVENT record
with code 6 (one header word).

One late FIN per session is not a bound, because a session can be reopened and
closed by its peer again while the first peer-closed record still waits behind
a stalled ring. So rx deliver raises ``fin_hold`` while ``SESSIONS`` late FINs
wait, and the execute stage then takes no peer FIN (E1 clears the FIN
candidate). The segment is handled without its FIN, and the peer sends the FIN
again. A FIN taken before the hold was seen may still have its verdict on the
way, at most one for each of the eight receive tags, so the late queue has
``SESSIONS`` + 8 entries and a full frame queue never loses a peer-closed
record. The hold delays a FIN only after some session was reopened while its
earlier peer-closed record was still waiting. Otherwise a session whose FIN
arrives has no record waiting, and at most ``SESSIONS`` - 1 others do.

rx deliver also gives the host DMA two free-running 12-bit counts
(``ORD_W``) on which the receive ring writer orders host events. The entries
count goes up for every frame kept and every late FIN queued. The done count
goes up when the host DMA takes the last word of an entry's records, and for an
entry without records (a frame whose verdict delivers nothing) when it leaves
the frame queue. Such a frame leaves only while the output register holds no
finished record that the host DMA has not taken, so entries are done in frame
queue order and a done count of ``n`` means that the first ``n`` entries are
done.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - payload buffer
     - 1,024 rows of 128 bits (16 KiB)
   * - frame queue
     - 32 frames
   * - verdicts waiting on a tag
     - 8
   * - verdict slot per queued frame
     - 32
   * - row reads ahead of the aligner
     - 4
   * - framing state
     - 1R1W, ``SESSIONS`` rows
   * - message-length field of each template
     - 1R1W, ``TEMPLATES`` rows

The delivery engine works on the head frame one record at a time. A raw frame
becomes one RAW FRAME record. A TCP frame waits for its verdict, and a verdict
to drop frees its rows. Otherwise the engine delivers the bytes from the trim
offset. Without framing the piece is one record with both flags set. With
framing the engine loads the session's framing state and the template's
length-field description, reads the length field ahead of the record (peek)
when the message length is not yet known, and cuts the record at the message's
end. The framing state carries the remaining length, or the length-field bytes
seen so far when the field itself spans two segments. Records stream to the host
DMA through a byte aligner on ``rxr_*``, header word first.

Delivery is strictly in arrival order, so a raw frame behind a TCP frame waits
for that frame's verdict. When the receive ring is full the engine waits on
``rxr_ready``, the buffer fills, and further payload is refused, which clears
``RXE_PAY_OK`` and leaves rcv_nxt alone. RX_RING_DROP counts only raw frames that
did not fit. A TCP frame freed by a drop verdict is counted by the pipeline in
the session's DROPS, and a refused segment by rx parse in RX_PAYLOAD_FULL. A configuration broadcast for
the session being delivered restarts its framing state rather than mixing old
and new framing.

The unit is built from three modules under ``otoe_rx_deliver``, which holds the
payload buffer itself. ``otoe_rx_payload`` packs and writes the rows, keeps the
frame queue and pairs verdicts with frames. ``otoe_rx_records`` is the delivery
engine with its row reader, aligner and record header. ``otoe_rx_framing`` holds
the session and template tables and gathers the length-field bytes from a
peeked row. The queue, verdict and record signals keep their names at the
wrapper, where the rx deliver checker is bound.

Fast path, template store and output stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``otoe_fast_path`` decides triggers, keeps two frame slots and their late
fields, decisions and outcomes, and instantiates the rest of the transmit side
of the fast path. Its submodules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``otoe_fp_decide``
     - trigger and host decisions, reserved bytes
   * - ``otoe_fp_reader``
     - template chunk reads of the frame being loaded
   * - ``otoe_fp_beat``
     - header shadows, checksums, beat preparation and late-field patches
   * - ``otoe_tpl_store``
     - template RAM, descriptors and the sum engine
   * - ``otoe_tx_out``
     - output register, frame choice, cell writes and transmit outcomes

The decision (``otoe_fp_decide``) is combinational from flops in the trigger's
cycle and checks the reasons in the order of the Interface specification. A
session's available credit is its credit mirror less the bytes we have
reserved for accepted triggers and granted host messages that W has not yet
accounted. The same logic answers host reservations (``hr_*``), adding the
check against the effective MSS, and refuses them with ``RSN_BUSY`` in a cycle
that accepts a trigger. A grant takes a token, reserves the bytes and reserves
``ceil(len/64)`` cells. The reserved-byte counters take a new reservation one
cycle after it is made, which keeps the accept off the path into the counters.
In that cycle the decision subtracts the reservation still in flight for its
session, so the answers are the same as with an immediate update.

An accepted trigger takes a free slot and a new tag generation. In the next
cycle the slot copies the template descriptor. The template bytes stay in the
template store and are read as the beats load. A word write to a template is
held in the store while a slot holds that template, which keeps an accepted
frame's data when the template is invalidated and written again. A slot moves
through queued, taken, load, drain and done, and holds its frame until the
outcome.
The output stage takes the head slot when it chooses the next frame and, in the
same cycle, ``otoe_fp_beat`` reads its own copies of the static and dynamic
header shadows. In the next cycle it starts loading beats, header first and
then template bytes. The sequence number is taken when the first beat is
presented, and the TCP checksum is summed from the shadows, the template's
stored payload sum and the length, with the sequence number added last.

Each beat is prepared one cycle before it loads. The payload offset (54, 58, 66
or 70 bytes) is fixed for a frame, so the payload lanes of beat ``b`` are the
8-byte template chunks ``b - offset/8`` and the one before it, shifted up by
``offset mod 8`` lanes. The chunk of one beat is kept in a register for the
next, so a beat needs one new chunk. ``otoe_fp_reader`` reads the chunk of the
next beat from the template RAM in the cycle the current beat is prepared, and
holds it while the output stalls, because the sum engine may use the read port
in between. Chunks before the payload and past byte 127 are zero and are not
read. For example, with a 54-byte
offset, beat 6 carries header bytes in lanes 0 to 5 and template bytes 0 and 1
in lanes 6 and 7, and beat 7 carries template bytes 2 to 9.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - frame slots
     - 2, tag generation 3 bits
   * - trigger to first beat, port idle
     - 3 cycles (choice at t+1, first beat loaded at t+2 and presented at
       t+3)
   * - template bytes per beat
     - one 8-byte chunk, read from the template RAM a cycle ahead
   * - late fields per slot
     - 4 of up to 8 bytes
   * - static and dynamic header shadows
     - 1R1W, ``SESSIONS`` rows each
   * - outcome FIFO and cell-write FIFO in the output stage
     - 4 entries each

A late field is checked against the slot's tag and, if the field's first beat
has not been loaded, written into the slot. The field is masked to its width
in the cycle it arrives. In the next cycle its sum is formed, and then it is
folded into the running RFC 1624 difference. The beat assembler puts late bytes
into their lanes and writes the compensation field from the template's sum and
the difference.
A field whose first beat has already been loaded is a miss and aborts the
frame. An abort on a beat presented for the first time is ORed into ``tlast``
and ``tuser`` of the output register. This is the only combinational path to
the MAC port, and it keeps an abort in the cycle of the first presentation from
costing a beat. An abort of a frame that has been taken but not loaded cancels
it, and the output stage chooses again. A frame that never started returns its
cells on ``rsv_rel_*`` and its reserved bytes inside the fast path when its
outcome leaves.

A session that enters CLOSED sends ``RBU_RELEASE`` from W, and the top hands
the same pulse to the fast path as ``srel_valid`` and ``srel_session``. In that
cycle every open frame of the session is aborted with status 4, committed or
not, through the same paths as an RST abort: a queued or taken frame never
starts and gives its bytes and cells back with its outcome, and a frame being
loaded ends with ``tuser`` at its next beat. A trigger of the session in the
release cycle still sees the old ``mir_est``, because the mirrors follow W by
a cycle, and is aborted in the next cycle when ``mir_est`` falls, before the
output stage can choose it.

The template store (``otoe_tpl_store``) holds the template bytes in one
1R1W RAM of ``TEMPLATES * 4`` rows of 256 bits and the descriptors with
their sums in a 1R1W RAM of ``TEMPLATES`` rows. The read port goes to beat
reads first and to the sum engine in the cycles they leave free, which are at
least the header beats of every frame. The write port takes the one pending
template write as soon as neither slot holds that template. Until then
STATUS.TPL_BUSY stays high, and the register block refuses further template
commands, so a pending write is never overwritten. When a template
is marked valid the sum engine walks it one 16-bit word a cycle, summing the
payload, the template bytes under each late field and the compensation field.
Only then do the template's valid bit and length, kept in flops for the
decision, change.

The output stage (``otoe_tx_out``) has one output register. It chooses the next
frame in the cycle before its first beat would be loaded, and a queued fast-path
frame always wins. A trigger accepted in that cycle also keeps the builder
waiting, so that its frame wins the choice in the next cycle. As a stored frame
transfers, its payload is summed and realigned into 32-byte words. The
realignment uses the same chunk rotation as the beat assembler in reverse. Each
transfer completes the payload chunk that started in the previous beat, and the
last beat also gives the chunk that starts in it. Bytes past the payload length
are zero. Each beat's payload sum is registered and added to the frame's sum
in the next cycle. The payload bounds that mask the sum are registered copies
of the frame's offset and end, a cycle late. This is exact because they change
only with a frame's first beat, which never carries payload of a stored frame
(the payload offset is at least 54 bytes), and that beat is left out. The cell writes leave in frame order through a small FIFO,
and a frame's start event is held four cycles so that the previous frame's end
is always ahead of it. At each frame end the stage pushes a transmit outcome
for the pipeline and advances the next-sequence table (committed data and FIN
by their length, a SYN by one). A raw host frame gives neither.

A builder frame can be taken while the beat ahead of it is held by ``tready``.
If a fast-path frame is queued before its first beat loads, the builder frame
gives way and is held until no fast-path frame is queued. A held SYN does not
give way to a frame of its own session and goes first. Any other held frame
that a fast-path frame of its session passes is refreshed as its header beats
load. It takes the current TSval, and any frame but a retransmission moves its
sequence number up by the committed fast-path bytes that passed it. The TCP
checksum is updated by RFC 1624 a few cycles before the checksum beat, and the
cell-write start and the outcome carry the new values. For example, a pure ACK
of session 1 at sequence 1000 that is held while a 64-byte fast-path frame of
session 1 goes out leaves with sequence 1064.

A pure ACK is treated more strictly, because a peer with data in flight counts
a pure ACK that repeats the previous segment's ACK number and window as a
duplicate ACK. If a committed fast-path frame of its session passed it, the
ACK is dropped at its first beat. Its remaining beats are taken from the
builder without being loaded, and it produces no outcome. We drop it whatever
that frame carried. With the same ACK number and window the ACK would only
repeat them, and an ACK refreshed from that frame would repeat them too. When
the frame carried an older ACK number, the session's ``ACK_NOW`` stays set
after the frame's outcome, so the scheduler asks for a new pure ACK, which
takes the current values. A pure ACK that no committed frame passed leaves with
its own ACK number and window and with the current sequence number and TSval.
The pass in the cycle of the ACK's first beat counts, because the frame that
passed it usually ends in that cycle. The stage finds the header layout
from the payload offset (66 and 70 bytes carry the timestamp option, 58 and 70
a VLAN tag) and each field from its byte offset in the shared include file
(``TCP_SEQ_OFF``, ``TCP_CSUM_OFF``, ``TCP_TSVAL_OFF``), moved by the tag's 4
bytes. The checksum difference takes five cycles from the first beat's load,
so it is ready a cycle before the checksum beat (beat 6) loads, and the
checker asserts this.

The fast path, the builder and the output stage share one set of
ones'-complement helpers in ``otoe_csum.vh``: the fold of a wide sum, the RFC
1624 difference of a 32-bit field and the patch of a folded sum by one 16-bit
word.

Transmit scheduler and builder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``otoe_tx_sched`` builds every frame that is not a template frame. Each cycle it
registers every session's requests from the mirrors, and picks the head of its
retransmission queue if there is one, or else one session by round robin within
the highest class that has one. The round robin is a two-level priority encoder
over groups of eight sessions, which keeps the chain short at 64 sessions. The
pick goes to the builder.

Retransmission requests from the execute stages (``rtq_*``) enter a queue of
``RTQ_DEPTH`` (32) entries, each a session and a sequence range, and are served
strictly in the order they arrived, across sessions. The head is handed to the
builder as one retransmission at its current sequence, and the queue waits for
the buffer's answer (``rr_rsp_*``). If the segment found ends at
``rr_rsp_seq + rr_rsp_len`` below ``rtq_end``, the head's sequence moves there
and the next segment of the range is picked as soon as the builder is free.
Otherwise, and when the segment is not found, the request leaves the queue. A
request that finds the queue empty and the builder idle goes to the builder in
its own cycle, so the shadow read and the buffer read start in that cycle. It
goes ahead of a waiting probe or keepalive, as the queue head does, and a pick
of any other frame that the builder has not yet taken is cancelled for it. That
frame's request comes back from the mirror, and a host message is picked again
later. Were the pick taken, the builder would set it aside a cycle later and the
request would go through the queue, two or three cycles later than on an idle
port.
``rtq_afull`` is high while fewer than ``RTQ_AHEAD`` (15) entries are free,
which covers the execute stages' own queue and two cycles of decisions. The
checker keeps a shadow of the queue and asserts that no request is dropped,
overwritten or overtaken, and that the queue never overflows. A release marks
every queued request of its session dead (one flag per entry), and a dead
request leaves the queue when it reaches the head, without a pick, in one
cycle. A head that turns dead while its read is out leaves with the answer.

An ACK that moves snd_una reaches the scheduler on ``una_*`` in the cycle in
which the buffer takes it (``rbu_*`` with ``RBU_ACK``). Every queued request of
the session whose range ends at or below the new snd_una is marked dead as
well, and every one that starts below it starts at snd_una instead. All 32
entries are compared at once, and a request that arrives in that cycle is
trimmed on its way in. So after a partial ACK the queue spends no lookup on
acknowledged data, and go-back-N goes on from snd_una in one step however many
segments the ACK covered. The head whose read is out keeps its sequence,
because the buffer answers that read from snd_una once it has the ACK. As an
example, an RTO's range from offset 0 to 1,448, a partial ACK's segment at 800
and the go-back-N range from 1,448 to 2,896 are queued when a partial ACK of
1,800 arrives. The first two leave in one cycle each, and the third is looked
up at 1,800. The checker allows a request to leave unserved only when its
session was released or an ACK covered it after it was made.

The scheduler also drives the buffer's lookup hint (``lk_*``). It names the
lookup the builder will make next: a request that finds the queue empty, in
its own cycle, and a new head, a head trimmed by an ACK or the next segment of
the head's range, in the cycle after it is known. A dead head gets no hint. The hint's reads are then done by the time the
current frame has been taken and the builder asks, and the answer comes in
about 3 cycles instead of 8. A later hint for another lookup (or an ACK hint
from rx parse) replaces it, and the lookup then runs in full.

.. list-table::
   :header-rows: 1

   * - Class, highest first
     - Frames
   * - retransmission
     - stored segments of the queue head's range, then persist probes and
       keepalives
   * - control
     - RST, SYN, FIN
   * - acknowledgement
     - pure ACK (``mir_ack_now``)
   * - host
     - staged SEND message or raw frame

Apart from retransmissions, a session is not picked while it has a frame in a
fast-path slot or any transmit outcome that W has not yet written back. It is
also held while a builder frame of its own is picked, prepared or streaming,
because its request stays set in the mirror until W clears it. Host messages
have looser rules. They wait for the session's fast-path outcomes but may run
up to five builder frames ahead of their own write-backs.

The scheduler owns the next-sequence table. Beside ``nsq`` it keeps a projected
value that already includes a builder frame that has been taken but not yet
ended, and that is what the fast path reads on ``nsq_rd_*``. A trigger accepted
behind a builder frame goes out after it, so it must follow that frame's
sequence space. The exception is a data frame or FIN that the output stage
holds for a fast-path frame (above). Its bytes and FIN leave the projection
while it is held (``proj_adj_*``), so a fast-path frame of its session takes
the sequence ahead of it. An advance from a fast-path frame (``nsq_adv_fp``)
always goes into the projection, and the first builder advance after a take is
that frame's own, which is already in it.

The token buckets (``otoe_tx_tbucket``) sit beside the scheduler. A sweep
visits one session a cycle through a three-stage read, compare and write-back
pipeline and credits it with the cycles since its last visit, so one adder
serves every session. A session earns at most one token a visit, which makes
``SESSIONS`` cycles the shortest useful period. Takes from the fast path apply
in their own cycle, a new configuration starts with a full bucket, and a period
of zero means no limit. A token handed back on ``hrel_*`` sets a bit of the
session, and its next visit adds the token if the bucket is still below
burst, which is where the bucket would be had the token never been taken.

Period and burst sit in one 1R1W RAM that only the configuration writes, and the
accumulator in another that only the visit writes. The sweep reads both. The
token counts stay in flops, because a take can hit any session in any cycle, and
so does one bit per session for no limit. A configuration clears the accumulator
through a flag per session, which the next visit reads as zero, so neither RAM
has two writers. A session without a limit is not visited.

The builder (``otoe_tx_builder``) prepares one frame while the previous one
streams. It reads its own static and dynamic shadows, forms the fields, the
header and the checksums in a few steps, and offers the frame on ``bf_*``. A
write to the dynamic shadow in the read cycle is caught and used, because the
memory would return the old row. For a retransmission it sends a read on
``rr_*`` and builds the header while the descriptor comes back, then adds
sequence, length and the stored payload sum. The frame is offered from the cycle
in which its first payload word (``RTX_PREFETCH``) arrives. The stream never
runs dry, because the header takes at least six beats before the first payload
byte, and the buffer then delivers a word at least every other cycle while the
stream takes one every four beats. The beat
stream (``otoe_tx_stream``) plays the header and merges payload with a 2- or
6-byte rotate, and retransmission words wait in an 8-word FIFO.

Host staging offers the next message only after the last beat of the current
one has been pulled, so the builder pulls host payload into a 16-beat buffer
(``otoe_tx_bld_hbuf``) from the moment a message is taken, not as the beats
stream. The last payload beat of a frame then leaves staging about 16 cycles
before the frame ends, and the next message is picked, prepared and offered by
the time the last beat is loaded. For example, with 64-byte messages a frame
is 17 beats, and the next message is taken about 2 cycles after the previous
take and offered 5 cycles later, so consecutive frames go back to back. A frame
that waits for a fast-path frame, a take or buffer words holds its payload in
the buffer, which keeps the frame order.

A prepared frame takes its TSval from ``ts_now`` in the fields step, and a
retransmission takes it again when its descriptor arrives. A frame that is
still waiting when ``ts_now`` ticks stays offered with its old header while
the builder updates the unfolded TCP sum by RFC 1624 in one step, and in the
next step the new TSval and checksum replace the old ones together. An offered
TSval is therefore at most about five cycles older than the take. The frame
ahead of a builder frame started at least eight cycles before the take, so a
frame never carries a TSval older than that of a frame sent ahead of it. A SYN
and a raw frame keep theirs.

A retransmission goes ahead of every frame that the builder has prepared but
the output stage has not taken. When a loss report arrives, or a resend request
is pending, while the builder holds another frame, the builder sets that frame
aside. A loss report that finds no other retransmission waiting is taken in its
own cycle, as with an idle builder, so its shadow and buffer reads start at
once. A host message keeps its payload in the 16-beat buffer and its
reservation, and the builder keeps only its session, length, sum and raw bit,
so it is rebuilt from the shadows as soon as no retransmission waits. Any other frame is dropped, and its request comes back
from the mirror. While a message is set aside the scheduler picks only
retransmission-class frames, and the message's session is held as if its frame
were prepared. For example, session 5's 1,448-byte message that waits behind
another frame when session 5's third duplicate ACK arrives goes out after the
resend, with the same sequence number and a fresh ACK number and TSval.

A retransmission also goes ahead of a frame that the output stage has taken
but whose first beat has not been presented. While a resend waits or the
builder hold is up, the builder keeps that first beat back (``first_wait``),
and a waiting resend withdraws the frame from the stream (``bf_withdraw``). The
stream has then taken nothing from the payload buffer, so a host message is set
aside as above, and any other frame is dropped and its request comes back. The
output stage forgets the frame, and a data frame or FIN leaves the projection
through ``proj_adj_*``, as when it yields to a fast-path frame, unless it
already has. A SYN or an RST is never withdrawn, because the projection does not
follow it back. Only one message can be set aside, so the scheduler picks no
host message while a taken frame waits for its first beat or a message is set
aside, and a host message is withdrawn only if neither the park nor the slot
holds another. Otherwise it goes out at once, ahead of the resend.

A resend can only displace a frame once its request has reached the scheduler,
and that is up to about 20 cycles after the ACK's last beat. A builder frame
that starts in between would go out ahead of the resend, which the
retransmission timing rule does not allow. So the scheduler holds builder
frames (``otoe_tx_hold``) while an ACK that may reveal a loss is on its way.
rx parse previews every matched segment on ``rxa_*`` (``otoe_rx_preview``). In
the cycle of the raw beat that completes the ports it gives the session from
the CAM lookup of that cycle, and the hold reads the session's row. In the cycle
of the next beat, which completes the ACK number, it gives the ACK number, the
data offset, whether the segment has payload and whether this beat is the
frame's last, all straight from the beat, and the hold compares them with the
row in that cycle. Gaps between the beats are covered by reading the row again
in every cycle until the ACK beat. The hold keeps one 1R1W row per session with snd_una,
whether data is outstanding, whether the session is in recovery or go-back-N,
and its SACK and timestamp bits. The row is written from the execute output
(``ex_out_*``) whenever the record is written. A segment is a candidate when it
is a pure ACK whose ACK number equals snd_una with data outstanding, when its
data offset is larger than the timestamp layout needs on a SACK session, or when
its session is in recovery.

A candidate holds builder frames from its own preview cycle, straight from the
compare, and keeps the hold up from the next cycle. Any other segment holds
nothing, so the peer's ACKs of new data never cost a beat slot. A timer keeps
it up for ``HOLD_CYCLES`` (20) cycles from the segment's last beat. That is the
14 cycles in which the receive event is surely accepted (Receive parser, event
queue bound), two cycles to the execute stages, ``EXEC_LAT`` cycles to the
execute output, by which every request of the event has left, and one spare.
Apart from its preview, a segment with payload holds nothing until its last
beat, because a frame that starts before then is on the wire at the ACK. rx
parse sees a last beat a cycle after the port takes it, so the hold takes that
cycle from the port itself (``rx_port_last``) and stays up in the next one,
before the timer starts. While
the hold is up the scheduler masks ``bf_valid`` for every frame but a
retransmission, and the prepared frame stays in the builder. A frame taken
before the hold started keeps its first beat back. The resend request then
sets either aside as described above, so a host message keeps its reservation
and goes out after the resend. If no request comes, the frame is offered again,
or presents its first beat, when the hold ends. For example, a keepalive of session 1 that is prepared two
cycles after the last beat of session 0's third duplicate ACK is not offered.
Session 0's resend request arrives a few cycles later and sets the keepalive
aside, and the keepalive is picked again from the mirror after the resend.

We time the hold rather than follow each candidate through the pipeline, so
that it needs nothing from inside the execute stages and its length follows
from fixed bounds. A change of ``EXEC_LAT`` carries over through the include
file. The row follows the execute output and can be a few events old, which
does no harm for duplicate ACKs, because none of them moves snd_una. A hold
that has lasted ``HOLD_MAX`` (64) cycles in a row is lifted until the builder
has presented the first beat of the frame it offers or has taken, or offers
none. The lift only covers candidates that are still being received. From the
cycle in which the port takes a candidate's last beat until its timer has run
out, the hold stays up, so a frame started under the lift is on the wire at
every candidate's last beat and never delays a resend. For example, D-SACK ACKs
of one session that end 12 cycles apart always leave a timer running, so a
message held behind them starts only when the last one's timer runs out. The run
counter rests while the hold is lifted. The checker asserts that no builder
frame but a retransmission is taken while the hold is up, that the hold is up
from a candidate's last beat at the port for 20 cycles, and that after 64
cycles in a row with a frame waiting it is up only in such cycles.

Note that the hold starts only once the segment's session and ACK number are
known. The ACK number is complete in input beat 5 of an untagged frame with a
20-byte IPv4 header, and in beat 6 when the TCP header starts in lane 6 (a VLAN
tag with a 20-byte IPv4 header, or no tag and a 24-byte one), and the preview
comes in the next cycle.
A pure ACK of 60 bytes or more ends no earlier than that. The preview comes one
cycle before the last beat of a 60-byte untagged ACK without options, two
cycles before it with timestamps, and in the cycle of the last beat when the TCP
header starts in lane 6 and has no options (``make unit-rx_parse`` prints the
lead for each layout and fails any such ACK previewed after its last beat). The
hold is thus up in the cycle of the ACK's last beat, so a first beat loaded
then, which would be presented in the cycle after the ACK, is kept back and the
resend withdraws its frame. Only a frame shorter than the Ethernet minimum of
60 bytes could end before its preview.

Some rules are easy to miss. A prepared frame whose session became busy with a
fast-path frame is dropped and its request comes back, except a host message,
which has already left the host queue and is rebuilt once the session is free.
Retransmissions and raw frames are not held for a busy session.
A retransmission whose read turns stale (``rr_stale``) before the output stage
takes it is dropped at once and never offered. If words of its read are still
to come, the builder pulses ``rr_abort``, and the words already received are
discarded. A frame that has been taken streams to its end. ``rr_data_ready`` is
low while no read is open.
A retransmission whose segment is not found is dropped. Probes and keepalives
are pure ACKs whose sequence is one below the next new byte, and they report
as ``TXK_ACK``. A SYN carries MSS, SACK-permitted, timestamps and window scale
as enabled for the session, padded with NOPs.

The next-sequence read that the fast path sees (``nsq_rd_seq``) is projected.
It already includes a builder data or SYN frame that has been taken by the
output stage but has not yet advanced the table, because the fast path reads the
sequence when its own first beat is presented, which can come before that
advance.

Outcomes are tracked per session from the frame's end at the MAC to its
write-back, with no fixed wait. The scheduler watches the MAC port for frame
ends (``tx_end``). The first frame end after the builder's last beat belongs to
that builder frame, because frames leave the output register in the order they
were loaded, and any other frame end is a fast-path frame's, whose session comes
with the trigger outcome on ``fo_*`` in the same cycle. Each session has an
owed count, raised at each frame end that will produce a transmit outcome (raw
frames do not) and lowered by each ``wb_*`` pulse of source ``EVS_TX``. A
second count, ``fp_mark``, is loaded with the owed count at a fast-path frame
end and counts down with the session's write-backs. Because one session's
outcomes pass the output FIFO and the pipeline in wire order, ``fp_mark``
reaches zero exactly when the last fast-path outcome has been applied. A
fast-path frame aborted before it started has no frame end and costs nothing.

As an example, take session 9 with a committed fast-path frame that ends at
cycle 100 while a FIN request is pending. ``sess_busy`` falls at cycle 101 and
the owed count is already one, so the FIN stays masked. If W writes the outcome
back at cycle 160, because the pipeline was busy or stalled on the session, the
count is zero at cycle 161, the request is registered at cycle 162, and the FIN
is picked then, with the ACK number and mirrors that include the fast-path
frame. A frame the builder prepared before the fast-path frame ran is dropped
while ``fp_mark`` is not zero and its request comes back, except a host
message, which is rebuilt once the outcome has been applied.

.. list-table::
   :header-rows: 1

   * - Port
     - From
     - Meaning
   * - ``tx_end``
     - top level
     - ``tvalid``, ``tready`` and ``tlast`` of the MAC transmit port in one
       cycle
   * - ``fo_valid``, ``fo_session``
     - fast path
     - the trigger outcome port (``m_outcome_*``). At a fast-path frame end
       it is always valid and names the frame's session

A release (``srel_valid`` from W) drops every frame of the old connection that
has not presented its first beat, except the RST that the release itself asks
for, which comes from the mirrors a few cycles later and is a new frame. In the
release cycle the scheduler masks the session's registered requests and blocks
those it registers, so every later pick comes from the new mirrors. A pick that
the builder has not taken is cancelled, and a frame in the builder is dropped
in that cycle and not offered. A retransmission is only held back in that
cycle, because the buffer marks its read stale from the next one, and a raw
frame is not part of the connection and stays. A frame that the output stage
has taken but not started is dropped at its first beat, as a pure ACK is, and
its beats are taken without loading. A builder frame that has started is cut
short. The output stage loads its next beat with ``tlast`` and ``tuser`` set
and takes the rest of its beats without loading. Its frame end and its
outcome (``TXK_DATA_ABORT``, with the frame's reservation bytes) are reported
only a cycle after its last beat leaves the builder, because the scheduler
pairs the builder's last beat with the next frame end. The frame's cell write
ends uncommitted, so its cells go back to the free list. That end is held
until the builder has let go of the frame, because the session's next OPEN
waits for its cells and would otherwise be applied while the remaining beats
still keep the release's RST from being picked. The release's own
RST and a raw frame are sent whole.

A dropped host message has its payload in the 16-beat buffer or still on its
way from staging, and granted messages of the session may still wait in
staging. The scheduler picks a staged SEND of a CLOSED session at once as a
drain, whatever the session's holds. The builder keeps such a message (and a
message it prepared or set aside at the release) in a drain state until the
stream is free, then plays it through the stream as a raw frame of its payload
that is never offered, so exactly its beats leave the buffer and the order of
later messages is kept. When a drained message, or a host message that the
output stage dropped at its first beat, ends, the builder hands back its
length on ``hb_*``. The top merges this with the host DMA's hand-back of a
failed payload read into ``hrel_*``, which returns the bytes to the fast path's
reserved count, the cells and index entry to the buffer's room, and the token
at the session's next bucket visit. The host DMA's pulse wins a collision and
the builder's waits a cycle.

For example, session 2 holds a prepared 600-byte message when an RST from its
peer is accepted. In the release cycle the builder drops it to the drain
state. The frame streaming for session 7 ends 40 cycles later, the drain
plays 75 beats, and at its last beat the 600 bytes, ten cells, one index entry
and one token go back. The RST of session 2 is not asked for (an accepted RST
sends none), and the OPEN that follows waits until the hand-back has been
applied, because it waits for the session's cells.

The owed count is 4 bits wide. The checker asserts that it never wraps, that
every transmit write-back finds a counted frame end, that every frame end not
claimed by the builder comes with ``fo_valid``, and that no frame other than a
retransmission or a raw frame is taken for a session whose last fast-path
outcome is still owed.

Retransmission buffer
~~~~~~~~~~~~~~~~~~~~~

``otoe_rtx_buf`` keeps the payload of every stored frame until it is
acknowledged. Payload sits in 64-byte cells of two 256-bit words in a one-port
RAM. A one-port metadata RAM has a row per cell with its next cell, and the
head cell of a segment also holds the segment's descriptor (sequence, length,
payload sum, session, generation and last cell). Segments are never linked to
each other. Each segment's cells form their own chain, which ends at the last
cell named in its descriptor, and the order of a session's segments comes from
its segment index.

Cell writes from the output stage are queued and stored as they come by the
writer (``otoe_rtx_writer``), taking a new cell every second word. Free cells
come first from a never-used counter and then from a free list, with one spare
cell always fetched ahead. At the frame's end a commit writes the descriptor
into the head cell's row and enters the segment in the index. An abort, or a commit whose generation is older than the
session's (the session was reset while the frame streamed), returns the
frame's chain to the free list instead.

The segment index has two levels. The summary RAM has one row per session
with up to 16 group entries, each the start sequence of the group's first
segment, a group id, the generation of its segments and the index of its last
entry, kept as a ring from the session's oldest group to its newest. A group
row holds segments of one generation only, so a commit whose generation differs
from the newest row's opens a new row. This keeps every lookup's compares in
one sequence space when a session is reopened before the walker has freed the
old connection's segments. Otherwise a commit joins the newest row while it
has fewer than 16 entries and the walker has not returned it, even when every
segment in it has been acknowledged. The group RAM is a shared pool of rows, each listing up to 16 segments
by start sequence and head cell. Start sequences are kept to 18 bits and
compared modulo 2^18, which is exact because a session's flight never exceeds
the buffer (2^17 bytes at full size). An entry is at or below a sequence ``X``
when ``X - start`` modulo 2^18 is below 2^17.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - cell RAM
     - one-port, ``2 * CELLS`` rows of 256 bits
   * - metadata RAM
     - one-port, ``CELLS`` rows
   * - summary RAM
     - 1R1W, ``SESSIONS`` rows of 16 group entries
   * - group RAM and its free list
     - 1R1W, ``CELLS/16 + 2 * SESSIONS`` rows of 16 segment entries
   * - groups and segments of one session
     - at most 16 groups, so at most 256 segments
   * - lookup
     - three dependent reads (summary, group, head cell's metadata row)
   * - session generation
     - 4 bits

A lookup of sequence ``X`` for a session reads the summary row and picks, by
parallel compares, the newest group whose start is at or below ``X``. It then
reads that group row and picks the newest segment whose start is at or below
``X`` in the same way, and reads the head cell's metadata row. The segment is
found when its descriptor belongs to the session's current generation,
contains ``X`` and does not lie wholly below snd_una. The cost is the same for
a hole at snd_una after a stretch ACK and for one far above it, and no read
ever walks a chain of segments. Lookups have first use of the metadata port,
ahead of the reader's next-cell reads, the walker and commits. A lookup answers
from the index as it stood at its first read, so a segment that commits in that
cycle or later is not seen. A duplicate or partial ACK resends from its own ACK number, so rx parse
offers that number as a hint (``ah_*``) for every segment without payload, about
three cycles before the execute stages can report the loss. The scheduler's
hint on ``lk_*`` names its next lookup (see Transmit scheduler and builder). A
hint on ``lk_*`` or ``ah_*`` starts the three reads at once,
and a request for the same session and sequence that arrives while the hint's
reads run, or just after, takes their result, after checking it again against
the generation and snd_una. A hint is ignored while an earlier one is still
waiting for its request, and so is a hint that names the session and sequence
of the current one, unless a commit has marked that one. The ACK hint of a
partial ACK and the scheduler's hint of a head that the ACK moved to snd_una
often name the same lookup, and starting it again would only delay the answer. When a commit of the session lands after the hint's
first read, the request still takes the hint's result if it found the sequence
inside a segment of the session's current generation, because a later commit of
that generation holds only higher sequences. Otherwise the request runs its own
lookup. A request answers about 8 cycles after it
is taken when it runs its own lookup, and about 3 cycles after when a finished
hint matches it. An ``rr_abort`` before the response cancels the response.

The walker is the only thing that frees the cells and group rows of committed
segments. An update from W (``rbu_*``) marks its session as having work, and
so does a commit that lands in an old generation or wholly below snd_una. The
walker may have found the session empty before such an entry landed, for
example when an ACK follows the frame's end while lookups hold the index and
metadata ports. The commit's check against snd_una and the generation is made
one cycle before the commit lands, because the index holds the commit's session
for at least that long. An ACK or release arriving in between marks the session
itself, so the early check loses nothing.
``RBU_ACK`` records the new snd_una, and ``RBU_RELEASE`` (the session entered
CLOSED) advances the session's generation. The walker serves sessions with work
in turn, taking the lowest session above the last one it served. It takes the session's oldest live segment, frees it when it lies
wholly below snd_una or belongs to an old generation, splicing its chain onto
the free list with one metadata write, and returns a group row to the pool once
every segment entered in it has been freed, clearing its summary entry in the
same step. It checks the generation at each step, so a release in the middle
of a long retirement simply turns the rest of the walk into a release. A
segment that a read has pinned is not freed. The walker leaves that session for a
later turn and serves the others meanwhile.

Group rows come from their own free list of ``CELLS/16 + 2 * SESSIONS`` rows.
Only a session's oldest row (partly retired) and its newest row (partly filled)
can hold fewer than 16 live segments, and every live segment holds at least one
cell, so the pool never runs dry. A commit always finds a row, and the bound
checker asserts it. A session can hold at most 16 groups, so at most 256
segments.

This bound is why a commit joins a newest row whose segments are all
acknowledged but not yet freed. If it opened a row there, the old row would
stay partly used until the walker got to it, and a session that is
acknowledged and sends again faster than the walker frees would run the pool
dry. So where a session's rows break depends on how far the walker has got
when each commit lands. For example, a session whose 10 stored segments are
all acknowledged holds one row of 10 entries until the walker frees it. A
commit that lands before that becomes its 11th entry, and one that lands after opens a
fresh row. A testbench must allow either for every commit that follows the
acknowledgement of everything before it.

A commit of the new generation that needs a row while its session's ring
still holds 16 rows of the old generation would have to wait for the walker.
The release rule of the scheduler keeps that from happening, because no frame
reserved before a release starts after it, so every frame that commits in the
new generation was reserved against room that already counts the old rows.
We keep the park logic as a defensive path: the sequencer parks such a commit,
serves the walker's peeks and retires, and retries it once the walker returns
a row of that session, with commits of every session waiting behind it so that
they enter the index in order. The bound checker asserts that the park is never
entered (``a_no_commit_park``), and that a full ring of the commit's own
generation never occurs (``a_ring_room``), which would mean the room let in one
entry too many.

The entries a session may still open, less one for every frame it has reserved
whose entry has not yet landed in the index, are a term of its room, and
``cells_room`` is zero for a session with none to spare. The count follows the
rows as they stand, so the room never offers an entry the index cannot take.
After a release the newest row is counted as full, because the next commit
opens a new row. The summary RAM is cleared one row a cycle after reset,
because no RAM relies on initial contents.

A read on ``rr_*`` names a session and a sequence. The reader runs the lookup
(or takes the hint's result), answers with the descriptor or not found, and
then streams the segment's words, fetching each next cell pointer while the
current cell streams. A segment is always resent whole, with the sum it was
stored with, even when part of it has been acknowledged. A found segment that
starts below a requested sequence other than snd_una is marked
(``rr_rsp_skip``), because the range before ended inside it and sent it. The
scheduler then drops the prepared frame as it drops a stale one, and the range
goes on from the segment's end. A read that finds nothing answers, in
``rr_rsp_seq`` with length 0, where its range resumes: at snd_una when an ACK
has passed the sequence, and at the sequence itself otherwise, which ends the
range. A range whose segments were acknowledged while it waited therefore
goes on from snd_una and does not leave the rest of its bytes to the RTO. The found segment is
pinned until its last cell has been read or the requester aborts the read, and
``rr_stale`` rises when an ACK covers the whole segment or the session is
released after the response. The scheduler checks ``rr_stale`` at the final
choice and drops the prepared retransmission, so a segment that has since been
acknowledged, or the payload of an old connection, is never sent.

Some cases meet in one cycle, and each has a fixed outcome:

* A commit that appends to the group row a lookup is reading. The lookup sees
  the row as it was before the commit.
* The walker frees the group row that a lookup has just picked, and the row is
  taken by another session. The head cell's descriptor then names another
  session, generation or sequence, and the lookup answers not found, which is
  right because every segment in the freed row lay below snd_una.
* A release while a retransmission of the session streams. The generation
  advances and ``rr_stale`` rises at once, the walker waits at the pinned
  segment until its last cell has been read, and then frees everything.
* An ACK of a session's last segment in any cycle around the commit of its
  next segment. The two segments share no cell and no pointer, so the splice
  and the commit write different rows.

The buffer publishes ``cells_avail`` (free cells not reserved) and
``cells_room`` (each session's quota less its used and reserved cells,
saturated, and zero when it has no index entry to spare) for the trigger
decision. A reservation counts from the grant and turns into used cells as the
frame's cells are taken. A frame that never starts returns it on
``rsv_rel_*``, and a frame's end returns whatever it reserved and did not use.
Each cell, group row and reservation is released exactly once, and the bound
checker asserts it.

The counts live in ``otoe_rtx_room``. A reservation comes late in its cycle,
at the end of the trigger decision, so it is registered and enters the counts a
cycle later. The published ``cells_avail`` and ``cells_room`` take the
registered reservation off again (its cells, and for its session the index entry
it will hold), so they never lag. We keep the room unsaturated and saturate it
after that subtraction, which makes the published values exactly those of an
unregistered count.

Host DMA
~~~~~~~~

``otoe_host_dma`` is the AXI4 manager. Read ID 0 carries ring entries and ID 1
payload, and every write uses ID 0, so write responses return in order. It has
four parts.

The submission ring reader (``otoe_dma_sq``) reads entries in order in bursts of
up to eight, only as many as the descriptor store has room for, and hands each
entry to the store in the cycle its last word arrives. An error response halts
the ring, drains the reads still outstanding and drops them, and a restart
resumes from SQ_CI.

Ring reads and payload reads share the read channel, and host memory may
answer them in the order they were issued. An entry burst of 32 beats is as
long as the payload of four 64-byte messages, so a ring read at full rate while
the store absorbs a full ring would hold the payload back and leave staging
empty. The address channel therefore takes a waiting payload burst first. Once
the store holds entries of eight sessions, and while any payload read is under
way (a burst waiting or outstanding, or a fetch still issuing), the ring reader
may read only one entry per fetched message and one more per eight payload
bursts of a long message, counted up to eight. The store keeps a count of the
sessions with entries for this. Below eight sessions, or with no payload read
under way, the ring is read at full rate. Frames of one session in a row leave
the line idle for a few cycles in between, so the store must hold SENDs of
several sessions for the dispatch to interleave, and a SEND that waits for
credit never keeps the store from taking in the entries behind it. The extra
entry per eight bursts lets a 16 KiB RAW frame take in the entries behind it
during its read.

The descriptor store (``otoe_dma_desc``) puts every entry into one of 256 slots
and links it onto a queue, one per session, one for raw frames and one for
entries that complete at once (NOP, bad opcode, bad session or length). The
head of every queue is kept in flops, a round-robin pick sends one head a cycle
to a dispatch stage (the lowest eligible queue at or above the pointer, else the
lowest eligible queue, found as a one-hot vector), and only that stage pops, so one refill pipeline (link
RAM, then slot metadata) serves every queue. A command goes to the pipeline on
``hce_*``. A SEND asks the fast path for a reservation, completes with an error
if it is too long or the session is not established, and otherwise stays at
the head of its queue until granted. This keeps SENDs of one session in ring
order without holding back other sessions. The store counts the ABORTs queued
for each session, and a SEND that reaches the head while its session has one
queued behind it completes with status 1 without asking the fast path. A SEND
that waits for window or cwnd therefore never holds an ABORT back, because
zero-window probing and an unanswered cwnd wait can last until the session
ends. An OPEN, CLOSE or ABORT holds its
session's queue from dispatch until its completion comes back on ``hev_*``. The
completion leaves the pipeline in the cycle that the established mirror
changes, so a SEND behind a CLOSE asks the fast path only after the mirror shows
the session closing and completes with status 1.

The send path (``otoe_dma_send``) fetches the payload of a granted SEND or a RAW
entry into the staging RAM with bursts of up to 32 beats, shifts it to byte 0,
sums it and packs it into 256-bit words. Messages are offered on ``hm_*`` in
fetch order and only once fully staged, so a taken message never underruns.
Fill and drain share the one-port staging RAM at one access each per four
beats, with the drain first.

The receive ring writer (``otoe_dma_rq``) takes one record at a time from rx
deliver, from host events, from completions decided in the store and from
completions of fetched payloads. It prefers host events, then the store's
completions, then fetched completions, and takes rx deliver's stream last, but
a host event may be taken only once it has been passed. Each event that enters
the event queue gets a mark, rx deliver's entries count at the end of its push
cycle, written one cycle later into a 1R1W RAM beside the queue. A walker reads
the marks in queue order and passes an event when rx deliver's done count has
reached its mark, one event every three cycles. Because the walker compares a
mark from the cycle it reaches it, and events are passed in order, the two
counts are never compared more than a few hundred apart, well inside half of
their 4,096 range. The stream never waits for an event, so nothing deadlocks
while the ring is halted or disabled, and a record that is too large for the
ring is still read from rx deliver and counts as done. It waits until the record fits behind RQ_CI,
writes a PAD record first when the record would run past the ring's end, and
streams the record in bursts that never cross 4 KiB. RQ_PI moves only when the
record's last write response is back. Interrupt moderation counts records and
cycles as set by IRQ_MOD_COUNT and IRQ_MOD_TIME. The burst generator registers
each burst's length together with its address. The length needs only the low
address bits, so it is worked out beside the 64-bit address adder rather than
after it, and bursts issue in the same cycles as they would with a combinational
length.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - submission reads
     - bursts of up to 8 entries, 4 bursts outstanding, one entry a fetched message while payload is read and the store holds 8 sessions
   * - descriptor store
     - 256 slots, ``SESSIONS + 2`` queues
   * - staging
     - one-port, 512 words of 256 bits (16 KiB), up to 8 messages
   * - payload reads
     - bursts of up to 32 beats, 8 bursts outstanding
   * - host event queue
     - 1R1W, 128 entries
   * - ordering marks of the host events
     - 1R1W, 128 entries of 12 bits
   * - commands in flight plus queued events at which commands wait
     - 4

Host events from W cannot be held back, so they wait in their own queue, and
commands are dispatched only while few events and completions are pending.
The receive ring writer registers this allowance from its next counts, so the
pick sees the same value as it would from a sum of the current ones, without the
adder in front of it.
This keeps the event queue from overflowing while the ring is stalled, and an
event that still finds it full is dropped and counted in RQ_DROP, as is a record
larger than the ring. A SEND whose payload read fails completes with status 4
and is never offered. It is dropped when it reaches the head of staging, after
the messages fetched ahead of it, and its grant goes back on ``hrel_*`` one
cycle later (see Credit, tokens and cells).

The store keeps a count per session of SENDs that were granted and have not yet
left staging. A command waits while its session's count is not zero, so a CLOSE
follows the session's earlier messages, and an OPEN also waits until the
retransmission buffer reports the session drained.

Memories
--------

Every RAM is an ``otoe_ram_sp`` (one port) or ``otoe_ram_1r1w`` (one read, one
write). Both have a read latency of one cycle and no initial contents.

.. list-table::
   :header-rows: 1

   * - Memory
     - Kind
     - Full size
   * - retransmission cells
     - one-port, 256-bit
     - 128 KiB
   * - cell metadata
     - one-port
     - 2,048 rows
   * - templates
     - one-port, 256-bit
     - 32 KiB
   * - send staging
     - one-port
     - 16 KiB
   * - submission descriptor store
     - one-port
     - 256 entries
   * - receive payload buffer
     - one-port
     - 16 KiB
   * - session records
     - 1R1W
     - 64 rows of ``REC_W`` bits
   * - header shadows (one copy for the fast path, one for the builder),
       timer deadlines
     - 1R1W
     - 64 rows each
   * - static session shadows (one copy for the fast path, one for the
       builder), receive framing state
     - 1R1W
     - 64 rows each
   * - template descriptors and sums, message-length fields of the receive
       framing
     - 1R1W
     - 256 rows each
   * - descriptor store free list, links and slot metadata
     - 1R1W
     - 256 rows each
   * - host event queue and its ordering marks
     - 1R1W
     - 128 entries each

Some per-session state stays in flop arrays because more than one session is
read in a cycle, or because the session is known only in the cycle of the read.

.. list-table::
   :header-rows: 1

   * - State
     - Unit
     - Bits at full size
     - Why it stays in flops
   * - snd_una copy
     - ``otoe_rtx_buf``
     - 2,048
     - the reader, the walker and the commit check each read one session in
       the same cycle, so a RAM would need three copies
   * - generation
     - ``otoe_rtx_buf``
     - 256
     - the reader, the writer, the index, the walker and the commit check read
       it for different sessions in the same cycle, and a frame start names
       its session only in that cycle
   * - cell quota
     - ``otoe_rtx_room``
     - 768
     - the room of every session is worked out each cycle
   * - open SEND count
     - ``otoe_dma_desc``
     - 320
     - the dispatch pick tests every session's count each cycle, and two
       sessions can change in one cycle
   * - queued ABORT count
     - ``otoe_dma_desc``
     - 576
     - an absorbed entry and the dispatch stage change two sessions' counts in
       one cycle, and the dispatch stage needs its session's count in the
       cycle after the pick names it
   * - token count
     - ``otoe_tx_tbucket``
     - 512
     - a take from the fast path can hit any session in its own cycle, and
       every session's state is an output each cycle
   * - framing template number
     - ``otoe_rx_framing``
     - 512
     - it is the template RAM's read address in the cycle the session leaves
       its queue

Note that each of these is under 4,096 bits, which the RAM wrappers build from
flops under ``OTOE_ASAP7`` anyway, so moving one into a wrapper would not save
area in the layout.
