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
session record, mirror, header-shadow row and timer row (about
``SESSIONS + 8`` cycles), no port accepts a transfer. ``s_axis_rx_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` stay low, the
trigger is refused with reason 1 (not ready), late fields and decisions are
ignored, the AXI4 manager issues nothing and ``m_axis_tx_tvalid`` is low. The
end of the init sequence is visible as ``STATUS.INIT_DONE``. Reset clears every
register of the register map to its reset value, every session to CLOSED,
every template to invalid and both ring indices to zero. A frame in flight on
either MAC port when ``rst`` rises is cut off. The MAC is expected to be reset
with the engine. A transfer offered in the first cycle after the init sequence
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
checksum is always in beat 6 and the IPv4 header checksum in beat 3. A SYN
carries, in this order, MSS, SACK-permitted (when enabled), timestamps (when
enabled), NOP and window scale (when enabled), padded with NOPs.

``m_axis_tx`` follows AXI4-Stream. Once ``tvalid`` is high for a beat, the beat
and its ``tlast`` and ``tuser`` stay stable until ``tready``. The engine never
inserts an idle cycle inside a frame once its first beat has been presented
(no underrun). A frame ended with ``tuser`` set is an aborted frame. Its
payload bytes were never committed and its sequence space is reused by the
session's next frame.

The one exception to registered outputs is the abort path. ``tlast`` and
``tuser`` of a fast-path frame are ORed with an abort that arrives in the first
cycle in which a beat is presented, so an abort in cycle ``t`` ends the frame
with the beat presented in cycle ``t`` if that beat was first presented in
``t``. If the beat in the output register has been waiting for ``tready`` since
an earlier cycle, its ``tlast`` and ``tuser`` do not change and the frame ends
with the next beat, which is presented with ``tlast`` and ``tuser`` set.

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
       the session's quota
   * - 3
     - no window
     - the template is longer than the available credit and the peer's window
       is the smaller limit
   * - 4
     - no cwnd
     - the template is longer than the available credit and cwnd is the smaller
       limit

The available credit of a session is
``min(snd_una + snd_wnd - snd_nxt, cwnd - flight)`` less the bytes already
reserved by accepted triggers and granted host messages that have not yet been
accounted by the session's pipeline. An accepted trigger reserves the
template's length of sequence space, one token and ``ceil(length/64)`` cells.

``s_trig_tag`` names the frame. Bit 0 is the frame slot (0 or 1) and bits 3:1
are the slot's generation, which advances by one at every accept into that
slot. Late fields and decisions carry the tag. One whose slot holds no frame,
or holds a frame of another generation, is ignored and counted
(``CNT_STALE_TAG``). A tag therefore stays unambiguous for seven further
accepts into its slot.

Frame timing. With the port idle (no frame on the wire and none queued) the
first beat of an accepted trigger's frame is presented on ``m_axis_tx`` exactly
3 cycles after the trigger (trigger in cycle ``t``, first beat presented in
cycle ``t+3``). When a frame is on the wire, the first beat is presented no
later than 3 cycles after the cycle in which the last beat of that frame
transfers. A queued fast-path frame always goes before any other frame. The
second slot's frame follows the first slot's frame.

Retransmission timing. A fast retransmission starts no later than 16 cycles
after the cycle in which the last beat of the third duplicate ACK (or of a
NewReno partial ACK) transfers on ``s_axis_rx``. A frame already on the wire
at that cycle is finished first, and the retransmission then starts no later
than 3 cycles after its last beat. Queued fast-path frames go first, and the
cycles they occupy the port are added to the bound.

Late fields. Each template has up to four late fields (index 0 to 3). Byte
``i`` of a late field is ``s_late_data[8*i+7:8*i]``, and the field's width (1
to 8 bytes) comes from the template descriptor. A late field whose first byte
is in beat ``k`` of the frame must arrive no later than two cycles before the
cycle in which beat ``k`` is first presented. A late field that arrives after this
deadline aborts the frame (status 2), even one that has already been
committed, and is counted (``CNT_LATE_MISS``). A late field may arrive any time
after the accept, also before the frame starts. A second late field with the
same index replaces the first if both meet the deadline. A late field that
never arrives is not a miss, and the template's bytes go out.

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
abort. An abort (or an engine abort) ends the frame as described under MAC
transmit. An abort of a frame that has not started sends nothing. A frame with
no decision when its last beat is first presented goes out with ``tuser`` set
(status 3, ``CNT_NO_DECISION``). A later decision with the same tag is ignored
as stale. An RST accepted for the session, or the session leaving ESTABLISHED,
aborts its undecided frames (status 4).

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
   * - abort and the last late field in one cycle
     - the abort wins. The frame ends with ``tuser`` set, and the late field
       does not count as missed
   * - decision and engine abort (late field miss) in one cycle
     - the frame is aborted with status 2, whether the decision was commit or
       abort
   * - commit and an RST abort of the session in one cycle
     - the frame is aborted with status 4
   * - late field or decision after the decision window closed (last beat
       presented, or frame aborted) but before the outcome
     - ignored, and not counted as stale, because the slot still holds the
       frame
   * - two late fields with the same index
     - the later one that meets the deadline is used
   * - ACK or RST for a session whose fast-path frame is on the wire
     - the frame continues. An RST aborts it (status 4) at its next beat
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
     - receive window in bytes
   * - 0x0024
     - RCV_WSCALE
     - RW
     - 0
     - [3:0] window scale offered in SYNs and used for the advertised window
       (at most 14). It may only be changed while every session is CLOSED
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
     - TIME_WAIT duration in ticks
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
     - [4:0] log2 of the ring size in bytes, 6 to 20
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
       open)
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
     - [15:0] cycles per token (0 = unlimited), [23:16] burst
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
   * - 0x0144 to 0x0164
     - SESS_ST_*
     - RO
     - 0
     - SND_UNA, SND_NXT, RCV_NXT, SND_WND, CWND, TX_SEGMENTS, RX_SEGMENTS,
       RETRANSMITS, DROPS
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
   * - 0x0300 to 0x0354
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
a few cycles after the command. After
a valid command (2), TPL_BUSY stays high while the template's sums are
computed, and the template can be triggered once TPL_BUSY reads low.

Submission ring
---------------

The submission ring holds ``2^SQ_SIZE`` entries of 32 bytes at ``SQ_BASE``.
The host writes entries and then the producer index ``SQ_PI``. Indices run
free over 16 bits, and entry ``i`` sits at ``SQ_BASE + 32 * (i mod 2^SQ_SIZE)``.
The engine reads entries in order, absorbs each at once into its descriptor
store and advances ``SQ_CI``. The entry format, as 64-bit little-endian words:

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
Ethernet frame without FCS and is sent as it is. OPEN completes when the
pipeline has taken it, and the session event ESTABLISHED follows when the
handshake ends. CLOSE completes with status 3 (not supported) in this release.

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
     - code: event (1 established, 2 reset by peer, 3 closed, 4 open failed)
       or completion status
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

When the ring is full, received data waits in the receive payload buffer, and
when that is full further payload is dropped and counted (``RX_PAYLOAD_FULL``)
without advancing ``rcv_nxt``. Records are never overwritten.

Interrupts and errors
---------------------

``IRQ_CAUSE.RQ`` is set when ``IRQ_MOD_COUNT`` records have been written since
the cause was last set, or when ``IRQ_MOD_TIME`` cycles have passed since the
first record that has not yet set it. An error response (SLVERR or DECERR) on a
submission-ring or payload read halts the submission ring (``SQ_HALTED``,
``SQ_ERROR``, ``IRQ_CAUSE.SQ_ERROR``). A SEND or RAW whose payload read fails
completes with status 4. An error response on a receive-ring write halts the
receive ring (``RQ_HALTED``, ``RQ_ERROR``, ``IRQ_CAUSE.RQ_ERROR``). Sessions
keep running in either case. Clearing and setting the ring's enable bit in
``DMA_CTRL`` restarts a halted ring from its current indices.
