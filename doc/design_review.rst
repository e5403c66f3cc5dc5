Design review
=============

The plan was reviewed three times by engineers who had no part in it and
worked only from the requirements and the plan. The third review covered the
segment index of the retransmission buffer and the pipeline's holds. They worked concrete cases through it and
reported faults they could show. Each row below gives the failing case, its
severity, the fix or the reason for none, and the test or run that covers it.
The status column gives the result of the last run of that test (``make test``)
or says that it is not built yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 18 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-1
     - A fast-path frame commits at its last beat, and a host message, ACK or
       second-slot trigger of the same session starts within 7 cycles. It
       reads snd_nxt from the header shadow, which the pipeline has not yet
       written, and repeats the sequence number.
     - critical
     - The transmit side owns a next-sequence table, advanced in the cycle the
       commit's last beat transfers. Every frame takes its sequence from it.
       Reservations are released when the pipeline writes the outcome back.
     - top-level test ``dr1_seq`` (peer byte stream and tshark)
     - passes
   * - DR-2
     - A cursor left on a retransmitted segment's head cell survives a
       cumulative ACK that frees the cell, which another session then reuses.
       A later hole lookup sends the other session's payload.
     - critical
     - No free-standing cursor. Per-session segment pointers are moved by the
       walker whenever it retires the segment they name.
     - retransmission buffer unit test, DR-2 case
     - passes
   * - DR-3
     - With 300 small segments outstanding, finding a far hole walks 240
       next pointers, and a recovery-ending ACK frees 1,000 segments at two
       accesses each, so a retransmission cannot start within 16 cycles.
     - critical
     - Segments are found through a per-session segment index of fixed depth
       (summary row, group row, head cell), three reads wherever the hole
       lies. Freeing runs in the walker behind snd_una and never delays a
       lookup, which has the metadata port first. See DR-16 to DR-20. SACK
       recovery now finds holes far above snd_una and asks for the segment
       that holds the hole's first byte, which the index finds in the same
       three reads.
     - retransmission buffer unit test, ``dr15`` case (lookup latency the same
       for the first and the 250th segment) and ``random`` runs with holes far
       above snd_una. Execute-stage unit test ``sess_exec_sack_recovery``
       (far hole at a SACK right edge) and top-level ``dr15_sack`` (segment
       25 of 30 lost while snd_una is at segment 5)
     - unit tests pass. ``dr15_sack`` finds and resends the far hole, but
       its resend comes 14 cycles over the budget because it waits for the
       outcome of the first hole's resend (known issue)
   * - DR-4
     - An RST or host abort leaves six unacknowledged segments whose cells are
       never freed, and after a reopen the stale segments sit ahead of the
       new ones.
     - critical
     - Entering CLOSED releases the session's whole chain and advances its
       generation. A commit of an older generation frees its cells. An OPEN
       waits until the buffer reports the session drained, so 16 resets in a
       row cannot bring an old generation back.
     - retransmission buffer unit test, DR-4 case. Top-level
       ``life_rst_states`` (18 aborts of one session with cells in use, the
       cell quota refilled exactly after every reopen)
     - passes
   * - DR-5
     - The scheduler picked a 1,460-byte host frame four cycles before the
       current frame ends. A trigger accepted then waits 191 beats.
     - major
     - The final choice is made in the cycle before the next first beat, and
       a ready fast-path frame always wins it.
     - top-level test ``trig_latency`` (triggers at every offset around frame
       ends)
     - passes
   * - DR-6
     - A session with a zero window and twelve queued 1,460-byte messages
       fills staging and stops the ring for eight open sessions. One session
       can also hold every retransmission cell.
     - major
     - The ring is absorbed into a descriptor store with a queue per session,
       payload is fetched only after a reservation is granted, and each
       session has a cell quota that is part of its credit.
     - top-level tests ``host_many``, ``fill_98``, ``fill_98_64`` and
       ``fill_98_1460`` (16 sessions), host DMA unit test
     - passes (fill 99.3% or more in every fill test)
   * - DR-7
     - With 1,460-byte host frames at 98% fill the AXI read channel is at
       0.936 beats a cycle, and receive-ring entry reads would add 0.095.
     - major
     - The receive ring is written only by the engine, as records, and
       completions are records in it. Receive needs no reads.
     - top-level fill tests, which run with the peer's ACKs coming back
     - passes
   * - DR-8
     - With a 1 us timestamp tick a session idle for 36 minutes sends a TSval
       more than 2^31 ahead of the peer's TS.Recent, and PAWS drops it.
     - major
     - Default tick 1 ms. A session with timestamps that has sent nothing for
       2^30 ticks sends a pure ACK at snd_nxt. The deadline sits in the
       lifecycle timer (the TIME_WAIT slot) in ESTABLISHED, CLOSE_WAIT and
       FIN_WAIT_2 and moves with every frame sent. With a FIN_WAIT_2 timeout
       (FW2_TICKS, 30 bits) the slot holds that timeout instead, which ends
       the session before an idle ACK would be due.
     - lifecycle unit test, ``idle_ack`` and ``paws_wrap`` cases with the
       clock just below its wrap, and the top-level tests ``life_idle_ack``
       (ESTABLISHED, CLOSE_WAIT and FIN_WAIT_2) and ``life_paws_wrap``
     - top-level tests pass (the pcap check of ``life_idle_ack`` is a known
       issue of the testbench)
   * - DR-9
     - The same-session stall adds 3 cycles and puts the retransmission at 17
       cycles. A frame already on the wire also delays it.
     - major
     - The request leaves from the detecting execute stage (14 cycles with the
       stall). A frame on the wire finishes first, and the retransmission then
       starts within 3 cycles of its last beat, after queued fast-path frames.
       Duplicate ACKs, partial ACKs and RTOs are detected in E1. A loss found
       from SACK blocks, and every later SACK retransmission, is detected in E3
       and its request leaves two cycles later than an E1 request, or three
       when it meets an E1 request of another session.
     - top-level test ``rtx_latency`` (latency of every fast retransmission
       asserted, idle port, behind host frames and behind fast-path frames).
       The loss recovery tests ``dr15_sack``, ``newreno_two``,
       ``newreno_stream``, ``wrap_ws14``, ``sack_rtx_race`` and ``loss_1pct``
       assert the same budget for SACK retransmissions and NewReno partial
       ACKs
     - ``rtx_latency``, ``newreno_two`` and ``newreno_stream`` pass. The
       second hole that one ACK reveals (``dr15_sack``, ``wrap_ws14``) and
       one SACK recovery entry of ``loss_1pct`` at seed 2 miss the budget
       (known issues)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 18 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-10
     - A late field misses its deadline and the engine aborts order A, freeing
       its slot. Order B is accepted into the same slot with the same 1-bit
       tag, and the strategy's commit for A, already on its way, commits B.
     - critical
     - The tag carries a 3-bit generation per slot that advances at every
       accept. Late fields and decisions with a stale tag are ignored and
       counted.
     - top-level test ``abort_spec`` (stale tags after slot reuse), fast-path
       unit test
     - passes
   * - DR-11
     - Frame A is committed early, so the next-sequence table advances and
       queued frame B takes A's end. A's late field then misses and A is
       aborted, which leaves a permanent hole in the sequence space.
     - critical
     - A commit is final only when the last beat transfers without an abort.
       The table advances and a queued frame takes its sequence at that point.
     - top-level test ``dr1_seq`` (early commit, then late miss)
     - passes
   * - DR-12
     - Cells were checked but not reserved. A host frame streaming into the
       last free cells leaves none for an order accepted meanwhile, and a
       trigger accepted while a host frame of its own session streams can
       exceed the peer's window.
     - critical
     - Cells and sequence bytes are reserved for the whole frame when a
       trigger is accepted or a host message's reservation is granted, and
       requests are tested against free minus reserved.
     - fast-path and retransmission buffer unit tests, top-level
       ``refusals``
     - passes
   * - DR-13
     - tlast and tuser change on a beat held by tready. A MAC that captured
       the beat when tvalid rose sees an ordinary middle beat and merges two
       frames.
     - major
     - tlast and tuser are ORed with an abort only in the first cycle a beat
       is presented, and latched if it then waits. An abort on a held beat
       ends the frame on its next beat. The decision closes when the last
       beat is first presented.
     - the MAC model checks AXI4-Stream stability in every top-level test.
       ``abort_spec`` aborts on a held beat
     - passes
   * - DR-14
     - The peer acknowledges everything and advertises 600 bytes, the next
       host message is 1,000 bytes, and the peer's window update is lost.
       Nothing is in flight, so no timer runs and the session hangs.
     - major
     - The persist timer runs whenever nothing is in flight and the peer's
       window is below the effective MSS, whether or not data is queued, and
       its probe elicits an ACK. Loss recovery does not change this: with data
       in flight the RTO, go-back-N and the RTO limit apply instead.
     - top-level test ``dr14_persist`` (640-byte window, 1,000-byte message,
       window update lost, then zero-window probes and keepalives under
       loss)
     - passes
   * - DR-15
     - Thirty 1,448-byte segments are in flight, segment 21 is lost and one
       ACK reveals it. The head pointer still names segment 1, and walking
       cell by cell takes about 460 reads, against 3 cycles in the budget.
     - major
     - The segment index finds segment 21 in three reads, the same as
       segment 1 (DR-16 to DR-20). The SACK blocks of the stretch ACK make
       segment 21 lost (three segments SACKed above it), so the ACK itself
       starts SACK recovery and the request for segment 21 leaves from E3.
     - retransmission buffer unit test, ``dr15`` case. Execute-stage unit test
       ``sess_exec_sack_recovery`` (the same ACK). Top-level ``dr15_sack``
       (one stretch ACK of 1 to 20 with SACK 22 to 24, exactly segment 21
       resent within the budget)
     - unit tests pass. In ``dr15_sack`` segment 21 is resent within the
       budget on both seeds

Segment index review
--------------------

The walker-moved pointers of DR-3 still missed the 16-cycle budget when one
stretch ACK reveals a hole many segments above the head (the DR-15 case), so
the buffer was changed to find segments through a per-session segment index,
and the pipeline's hold rule was changed with it. One reviewer read the
requirements and the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 18 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-16
     - A session in LAST_ACK has one segment left. The ACK of its FIN moves
       snd_una and enters CLOSED in one write-back, so a release and the
       walker both free the cells and the group row, and two later frames get
       the same cell. An RST in the middle of a long retirement leaves the
       walker on a group row that another session now holds.
     - critical
     - The walker is the only releaser of committed segments. A release
       advances the generation and queues the session to the walker, which
       checks the generation at each step.
     - retransmission buffer unit test, ``dr16`` cases (release in the ACK's
       cycle and in the middle of a long retirement) and the bound checker
       (every cell and group row freed exactly once). Top-level
       ``life_passive_close``, ``life_simul_close`` and ``life_rst_states``
     - passes
   * - DR-17
     - 64 sessions each hold a partly retired oldest group row, a full row
       and a one-entry row (192 rows, 1,152 cells). Session 0 fills its
       newest row, and its next order finds no group row while 881 cells are
       free.
     - critical
     - The pool has ``CELLS/16 + 2 * SESSIONS`` rows. Only a session's oldest
       and newest rows can be partly used, so the pool never runs dry.
     - retransmission buffer unit test, ``dr17`` case at the unit's sizes,
       and the checker's assertion that a commit always finds a row
     - passes. A row holds one generation only, so repeated releases while the walker lags can leave more partly used rows than the argument counts. The checker's assertion watches it
   * - DR-18
     - A session's only segment sits in cell 300. Its ACK lets the walker
       splice 300 onto the free list in the cycle that the session's next
       commit links 300 to 410, and either order of the two writes corrupts
       the free list or loses cell 410.
     - critical
     - Segments are not linked to each other. Each segment's cells form their
       own chain, ending at the last cell named in its descriptor, and order
       comes from the index.
     - retransmission buffer unit test, ``dr18`` case (the ACK at every cycle
       offset around the next commit)
     - passes
   * - DR-19
     - Events of one session wait behind each other and the whole front
       stalls, so a transmit outcome, a timer event and a host read ahead of
       the third duplicate ACK put the retransmission at 18 to 21 cycles. A
       SACK-based loss decision needs about five add or compare levels and
       cannot be made in E1.
     - major
     - A held requester waits while other sessions' events pass. Timer, host
       and register events of a session are not admitted while its receive
       event is due, so a receive event waits behind at most one event of its
       own session. The loss is decided by E3, the index lookup runs beside
       the execute stages from a hint, and lookups have the metadata port
       first. A segment without payload reaches the pipeline 2 cycles after
       its last beat. While an ACK that may reveal a loss is processed, no
       builder frame but a resend starts, so a keepalive that falls due just
       before the third duplicate ACK goes out after the resend.
     - session table unit test (holds with other sessions passing, at most 3
       cycles of wait for a receive event), pipeline model (``make model``),
       scheduler unit test (``+hold=1`` run), top-level tests ``rtx_latency``
       and ``rtx_hold`` (keepalive trials for the timer case)
     - ``rtx_hold`` passes at seeds 1 and 2. Its 80 outcome and status-read
       trials are within the rule, the timer case is reached on both
       sessions, and no resend of the 76 keepalive trials starts later than
       14 cycles after its ACK. A resend request that finds a keepalive
       registered or picked goes to the builder in its own cycle, ahead of
       the keepalive, which then goes out after the resend.
   * - DR-20
     - A retransmission of session 3 is looked up and then loses the final
       choice to a fast-path frame. A reordered ACK covering the segment
       arrives, the walker frees its cells, session 8's order is written into
       them, and the retransmission sends session 8's bytes under session 3's
       header. An RST of session 3 does the same through the release.
     - major
     - A read pins its segment until its last cell has been read, and the
       walker waits at it. The buffer raises ``rr_stale`` when an ACK covers
       the segment or the session is released, and the scheduler drops a
       stale retransmission before the final choice.
     - retransmission buffer unit test (``dr20``), scheduler unit test (stale
       cases), top-level tests ``rtx_stale`` and ``dr20_top``
     - passes

Review of the preemption and release changes
--------------------------------------------

A fourth review covered three changes to the plan: one ACK that reveals
several holes requests them all, a retransmission goes ahead of a builder
frame that has not started, and no frame of a closed connection starts after
its release.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 18 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-21
     - Two holes of session 3 are looked up, pinned and then wait behind a
       191-beat host frame. The first hole's original arrives late and an ACK
       covers it, so its resend is dropped at the final choice and its pin is
       never released. An ABORT while the second waits, or an abort that ends
       its resend with ``tuser`` partway, does the same. The walker waits at
       the pin for ever and no cell is freed again.
     - critical
     - A pin lasts from the found answer until the segment's last cell has
       been read or the requester pulses ``rr_abort``. The builder opens a read
       only for the retransmission it prepares, so a request still waiting in
       the scheduler holds no pin. A resend dropped at the final choice or at
       a release has a stale read, which the builder aborts, and the buffer
       drops the pin at any abort, also one partway through the words.
     - retransmission buffer unit test ``dr21`` (sent whole, dropped stale
       before its first word, dropped at a release, ended partway, and a
       hint with no request, with the free cell count back to its total after
       each), and the buffer checker's ``a_pin_in_read`` and
       ``a_pin_not_after_abort``. Top-level ``dr15_sack``, ``wrap_ws14`` and
       ``dr22_holes``, where two or three resends of one ACK wait in the
       scheduler's queue together, and ``dr21_top``, which drives each
       ending from the ports (sent whole, dropped after a covering ACK,
       dropped at an ABORT and at the peer's RST, ended with ``tuser`` by an
       RST on the wire) and fills the session's cell quota after each
     - unit test passes. By reading the scheduler, the resends that one ACK
       requests wait in its queue as ranges and hold no pin until the builder
       opens the read of the head's segment, and the three top-level tests
       pass at both seeds. A queued request of a released session is dropped
       when it reaches the head of the queue, and a resend picked but not
       started is held back in the release cycle and dropped as stale after
       it. No builder frame is ended early on the wire at a release (it is
       sent whole), and ``dr21_top`` fails on that case at both seeds. Its
       other endings were reached at both seeds, with the cell quota filled
       exactly after each of the first four
   * - DR-22
     - S2, S3 and S6 are lost, and one ACK SACKs S4 to S5 and S7 to S10. With
       one request per hole, S2 and S6 are sent. If HighRxt moves past S6,
       NextSeg never returns S3 and the peer waits for the RTO. If it does
       not, S6 is sent twice.
     - major
     - A request names a sequence range, and the scheduler resends every
       stored segment that holds a byte of it. E3 asks for up to two holes
       per ACK in NextSeg order, each whole when it fits in cwnd less pipe and
       otherwise cut at whole SMSS (at most four), and moves HighRxt to the
       end of the last range at the request. pipe counts the requested bytes
       at once, and no request waits for a transmit outcome.
     - execute stage unit test (``sess_exec_dr22_two_holes``,
       ``sess_exec_cwnd_cut``, ``sess_exec_rtq_afull``), scheduler unit test
       (request order case, ranges in the random traffic), top-level
       ``dr22_holes`` (two adjacent lost segments and a second hole),
       ``dr15_sack`` and ``wrap_ws14``
     - met. The unit tests pass, and ``dr22_holes``, ``dr15_sack`` and
       ``wrap_ws14`` pass at both seeds, every segment resent once and within
       its bound. The execute stages meet the period at 8 sessions with
       2.17 ns (``make build/synth/otoe_sess_exec/timing.txt``). A cut that
       falls inside a segment shorter than SMSS resends that segment again
       (Verification plan, Weaknesses)
   * - DR-23
     - A trigger of session 5 is ended by a release and its slot is reused by
       a trigger of session 9 in the next cycle. The first trigger's late
       fields and decision, already on their way, would be applied to the
       second.
     - critical
     - The tag carries a per-slot generation, and a late field or decision
       whose tag names an ended trigger is ignored and counted.
     - fast-path unit test (release case of ``fast_path_wb``, releases in the
       random runs), top-level tests ``dr23_top``, ``rel_abort``, ``rel_rst``
       and ``rel_rto_limit`` (a release with a SEND and an undecided order of
       the session queued, the freed slot taken in the next cycle, and the
       old order's late field and decision arriving after it), ``rel_cut``
       (an undecided order of the session ended by a release while the
       session's SEND is on the wire)
     - unit test passes. ``rel_abort``, ``rel_rst``, ``rel_rto_limit``,
       ``rel_rounds`` and ``dr23_top`` pass at seeds 1 and 2 with their
       counters and pcap checks, on a build with the corrected scheduler
       checker and the cut at a release. ``rel_cut`` passes at seeds 1 and 2
   * - DR-24
     - A host ABORT enters CLOSED and asks for its RST in the same write-back.
       Under the release rule the RST is a frame of the old connection that
       has not started, so it is dropped and the peer keeps a half-open
       connection.
     - major
     - The RST that the release itself sends is exempt from the rule. It is
       requested in the release's own write-back, so it is a new frame that
       the scheduler picks from the mirrors after the release, while every
       frame picked or prepared before it is dropped.
     - top-level tests ``rel_abort``, ``rel_rto_limit`` and ``dr23_top``
       (the RST on the wire with the sequence number that the dropped SEND
       would have taken, checked against the peer), ``rel_cut`` (the RST
       after a SEND's frame cut short with ``tuser`` at the ABORT, at that
       frame's sequence number), ``life_rst_states`` and
       ``abort_streams`` (the RST on the wire, checked by the peer model and
       the pcap check)
     - ``rel_abort``, ``rel_rto_limit`` and ``dr23_top`` find the RST with
       the right sequence number at seeds 1 and 2 when run past the checker
       assertion given under DR-23, and again at seeds 1 and 2 with the cut
       at a release, as does ``abort_streams``. ``life_rst_states`` passes at
       seeds 1 and 2 again with its testbench's check of frames with
       ``tuser`` taught the cut (Verification plan, Known issues). ``rel_cut`` passes at
       seeds 1 and 2 since the cut frame hands its cells back at the end of
       its drain, so an OPEN submitted once the SEND has completed no longer
       overtakes the RST
   * - DR-25
     - ACKs on sessions 3 and 9 arrive a few cycles apart and each reveals two
       holes. Round robin sends 3a, 9a, 3b, 9b, and 3b starts after 9a's last
       beat, up to 191 cycles past a bound that counts only its own ACK's
       holes. RTO resends and probes of other sessions do the same.
     - major
     - Requests wait in a queue of 32 in the order they were made and are
       served in that order across sessions, ahead of probes and keepalives.
       The bound of a segment counts every resend requested before it as a
       frame ahead (Interface specification, Retransmission timing). The
       queue raises ``rtq_afull`` early enough that no request is lost, and
       the checker asserts that none is dropped, overwritten or overtaken.
       Builder frames of every session are held while an ACK that may reveal
       a loss is processed, so a resend does not wait behind a builder frame
       that started after its ACK (Interface specification, Builder hold).
     - scheduler unit test (request order case, one-session and
       four-session bursts, queue full case, ``+hold=1`` run), ``dr22_holes``
       (every resend ahead counted in the bound), ``rtx_hold``,
       ``loss_scale`` (64 sessions, outside CI)
     - scheduler unit test passes at 8 and 64 sessions and with the hold
       stimulus, and ``dr22_holes`` and ``loss_1pct`` pass at both seeds.
       ``loss_scale`` passes at both seeds on the RTL of commit 7fb68d3,
       with 105 and 110 resends measured and none over the rule.
