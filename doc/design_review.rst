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
     - Per-session pointers at snd_una and at each scoreboard range's right
       edge, moved as ACK and SACK events arrive. Segments are linked head to
       head, so a walk goes a segment at a time. Retirement runs behind the
       head pointer.
     - loss tests with retransmission latency logged (SACK recovery is not
       built yet, so the far-hole case has no test yet)
     - still open
   * - DR-4
     - An RST or host abort leaves six unacknowledged segments whose cells are
       never freed, and after a reopen the stale segments sit ahead of the
       new ones.
     - critical
     - Entering CLOSED releases the session's whole chain and advances its
       generation. A commit of an older generation frees its cells.
     - retransmission buffer unit test, DR-4 case. The top-level RST and
       abort test is not built yet
     - unit test passes, top-level test not built yet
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
     - top-level test ``host_many``, host DMA unit test. The 98% fill
       measurement is not built yet
     - ``host_many`` passes, fill test not built yet
   * - DR-7
     - With 1,460-byte host frames at 98% fill the AXI read channel is at
       0.936 beats a cycle, and receive-ring entry reads would add 0.095.
     - major
     - The receive ring is written only by the engine, as records, and
       completions are records in it. Receive needs no reads.
     - the 98% fill test with receive traffic is not built yet
     - built, fill test not built yet
   * - DR-8
     - With a 1 us timestamp tick a session idle for 36 minutes sends a TSval
       more than 2^31 ahead of the peer's TS.Recent, and PAWS drops it.
     - major
     - Default tick 1 ms. A session with timestamps that has sent nothing for
       2^30 ticks sends a pure ACK at snd_nxt.
     - test with the clock preset near the idle limit and its wrap, not built
       yet
     - not built yet
   * - DR-9
     - The same-session stall adds 3 cycles and puts the retransmission at 17
       cycles. A frame already on the wire also delays it.
     - major
     - The request leaves from the detecting execute stage (14 cycles with the
       stall). A frame on the wire finishes first, and the retransmission then
       starts within 3 cycles of its last beat, after queued fast-path frames.
     - retransmission latency asserted in the loss tests, not built yet
     - not built yet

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
       its probe elicits an ACK.
     - persist test with a dropped window update, not built yet
     - persist timer built, test not built yet
   * - DR-15
     - Thirty 1,448-byte segments are in flight, segment 21 is lost and one
       ACK reveals it. The head pointer still names segment 1, and walking
       cell by cell takes about 460 reads, against 3 cycles in the budget.
     - major
     - Segment head cells are linked to each other, so a walk costs one read
       a segment. A direct index from sequence to segment for far holes is
       still open, so this case still misses the budget.
     - SACK recovery latency test, not built yet
     - still open
