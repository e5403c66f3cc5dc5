Protocol models
===============

Two Murphi models check the ordering and replay rules of the engine before the
RTL depends on them. ``make model`` builds each with rumur, compiles the
generated C with ``-O2 -mcx16`` and runs it. A model passes only when the
checker reports no error. Both run outside CI.

Message model
-------------

``dv/model/otoe_msg.m`` follows one session at the level of frames. The sender
has the two fast-path slots, each with its sequence and cell reservation, the
strategy's commit or abort, late-field misses that abort a committed frame,
host frames that always commit, cumulative ACKs that free stored segments, and
retransmission of any stored segment (which stands for both RTO and a SACK
hole). Frames cross a channel that drops, duplicates and reorders them. The
receiver accepts in-order data only, trims overlaps and answers every good
frame with a cumulative ACK. Aborted frames reach the receiver with a bad FCS.

It checks that the delivered byte stream is always a prefix of the committed
stream (nothing lost, duplicated, reordered or aborted), that no byte is sent
beyond the peer's window, that every cell and reservation is accounted exactly
once, and, as a liveness property, that every run can still finish (no hole is
ever left in the sequence space). When a run ends with everything
acknowledged, the next run starts from the current sequence numbers, so the
16-number sequence space wraps.

What the model leaves out, to stay under five minutes: one session, frames of
one or two bytes, a window of three bytes, three cells of one byte, two
triggers and one host frame per run, a channel of two frames and one ACK, no
timers and no SACK scoreboard. With three triggers per run and without the
liveness property it also passes (11.5 million states in about three minutes
on eight threads), but that variant is not the one ``make model`` runs.

Pipeline model
--------------

``dv/model/otoe_pipe.m`` steps the session pipeline one clock at a time for two
sessions: arbitration with the hold rule, the record read, forwarding in F, the
three execute stages, write-back with the mirrors, the transmit side's
next-sequence table and the send reservations. A holds back every requester
whose session was admitted in the three cycles before and serves the highest
requester of another session, so nothing stalls behind A. The record memory is
one-read one-write and returns the old row when a row is read in the cycle it is
written. The execute stages are reduced to a count of applied events and the
pipeline's snd_nxt.

Three requesters take part, in priority order. rx parse first names a frame's
session on ``rxd``, then either offers the receive event or drops the frame.
The output stage offers transmit outcomes from one queue for both sessions, so
a held outcome also keeps the outcomes behind it waiting. The timer, host and
register requesters are folded into one, which is held while ``rxd`` names its
session. Each requester may act once in the cycle before every clock edge, which
keeps the state count down because no state is stored between two actions.

It checks that every event sees the record its predecessor produced, that no
event reaches F while an older event of its session is in E1 to E3, that two
events of one session are admitted at least four cycles apart, that a receive
event waits at most three cycles, that the mirrors equal the record after
write-back, that the bytes sent but not yet written back are always still
reserved, that the window is respected, that every admitted event is applied
exactly once, and, as a liveness property, that from every state the pipeline
can return to idle with every event applied and nothing reserved. Cover
properties, each of which must be reached, show a held receive event, a held
outcome and a timer event held by ``rxd`` while another session is admitted, a
receive event that waits the full three cycles, and both forwarding paths.

What the model leaves out, to stay under five minutes: two sessions, two matched
frames and one timer event per run, two committed frames per session, a window
of two bytes and an outcome queue of two. Requesters act without the rate
limits of the real units, which only widens what is checked. Separate host and register requesters, whose only difference from the timer is
a lower priority, are not modelled. ``make model`` explores 1,168,046 states in
112 seconds. The liveness property covers the run's end only and says nothing
about how long a requester of a busy session waits (see Findings and decisions).
Three planted faults in copies of the model were each caught: no forwarding from
the previous write-back, a hold of two cycles instead of three, and a receive
event served without the hold.

Findings and decisions
----------------------

.. list-table::
   :header-rows: 1

   * - Finding or decision
     - Where it went
     - Test
   * - Forwarding from write-back alone is not enough. An event read in the
       same cycle that an older event of its session is written back gets the
       old row, and by the time it reaches F the older event has left W. F
       therefore also forwards from the previous cycle's write-back.
     - session table, architecture
     - session table unit test, events of one session five cycles apart
   * - The hold at A must cover all three cycles before. A hold of two cycles
       lets an event reach F while its predecessor is still in E1 to E3 and
       read a stale record.
     - session table
     - session table unit test, back-to-back events of one session four cycles
       apart, and the expected ready of every requester
   * - With the hold rule a timer, host or register event of a session can
       wait for as long as higher requesters keep admitting that session, or
       as long as ``rxd`` names it. Fixed priority has no aging, so a steady
       stream of receive events and outcomes for one session holds that
       session's lower events back without bound.
     - not fixed
     - the session table unit test asserts a wait of at most 64 cycles under
       its own traffic, which spreads frames over all sessions
   * - The reservation of a committed frame is released in the cycle that the
       write-back puts the new snd_nxt into the credit mirror. Releasing it
       any other time counts the bytes twice or not at all.
     - fast path, session table
     - fast-path unit test, reservations released exactly once
   * - A frame takes its sequence number when it starts, which for a queued
       frame is after the earlier frame's last beat. A commit is final only at
       the last beat, and an abort never advances the next-sequence table.
       An abort that consumed sequence space leaves a hole that the model
       reports as a run that can never finish.
     - fast path, interface specification
     - top-level ``dr1_seq`` and ``abort_spec``
   * - With a sequence space that wraps while an old duplicate is still in the
       channel, the old frame is accepted as new data. TCP relies on the
       maximum segment lifetime and on PAWS here. The model therefore empties
       the channel before the sequence space is reused.
     - receive checks (PAWS with timestamps)
     - PAWS with the timestamp clock wrapped is in the execute-stage unit
       test. A top-level wrap test is not built yet
