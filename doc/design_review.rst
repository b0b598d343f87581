Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults that they could
show. A second review of the plan added cases 15 to 19. The table gives each
failing case, its severity, the fix and the test or run that covers it. A unit
test is named by its ``make unit-*`` target, a top-level test by its
``+test=NAME`` (every one is in the regression lists of ``dv/tb.mk``), and a
run by its ``make`` target. The checkers named here are the bound checkers in
``rtl/chk``, which run in every test that binds them.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An 8-record frame fails while its hedge is mid-message, and a line B
       fill on the same underlying is in the multiplier. The undo's decision
       still counts the aborted message as in flight and starts a buy that
       commits.
     - high
     - From the abort beat until the abort op's own decision, decisions for the
       underlying are discarded and it does not start. In the slim build an
       abort voids the unstarted order.
     - ``unit-orders`` (abort wait); top-level ``late_fail`` (line B fill on
       the same underlying swept around line A's last beat, both builds) and
       ``rollback``
   * - 2
     - Both lines carry numbers 100 to 107. A fails, B's parked copies become
       replays pending on B's frame, and B fails before the replays reach the
       positions, so they are never undone.
     - high
     - Replays and verdict actions share one ordered queue to the positions.
     - ``make model`` (``fault_replay_committed``); ``unit-seq_win``
       (replays pending on line B whose frame then fails); top-level
       ``both_fail`` and ``fail_long``
   * - 3
     - Line A loses E to E + 511, then delivers E + 512 to E + 519, and the
       session goes stale although the plan claimed to cover a gap of 512.
     - medium
     - The covered span is E to E + 511. A record at E + 512 or above is
       beyond the window.
     - ``unit-seq_win`` (spans of 512 and 513); top-level ``random_ab``
       (outages on line A up to a span of 512, then exactly 512 and 513)
   * - 4
     - An arm queued behind table writes re-arms after a later kill.
     - high
     - A kill discards every arm still queued and stops an arm that is
       evaluating.
     - ``unit-ctrl`` (kill after a queued arm)
   * - 5
     - Line B delivers number 100 twice while line A's copy is pending. Both
       copies park and both replay when A fails.
     - high
     - A number parked on either line is a duplicate.
     - ``make model`` (``fault_park_twice``); ``unit-seq_win`` (line B
       duplicating a number pending on line A); top-level ``dup_b``
   * - 6
     - Informational events fill the queue, and a record rejected for an
       option double-bit error loses its event.
     - medium
     - 16 entries are kept for critical events. Past those, a sticky status
       bit is set and hedging is inhibited until the host clears it.
     - ``unit-ctrl`` (event queue thresholds); top-level ``evq``
       (informational events up to 48, then critical ones up to 64 and the
       overflow inhibit)
   * - 7
     - The 4-cycle resume was measured from the window's input, so it took 6
       to 8 cycles from the MAC beat.
     - high
     - The figure is measured from the MAC beat. The two tokens that the
       merge takes after the op in its slot are checked while they wait in
       the line queues, against the state after that op and, for the second,
       after the first. The release is exact, and a bound checker asserts
       both the exactness and the figure.
     - ``unit-seq_win`` (inhibit low 2 cycles after the last hole's record
       reaches the window, behind up to two merge slots and around loss
       declarations); top-level ``resume``, ``rollback_gap`` and
       ``random_ab`` (6 cycles from the MAC beat to the first beat of the held
       order at the head of the queue)
   * - 8
     - The lot stages left out the cap quotient and the units product, which
       in series give 22 to 23 cycles.
     - medium
     - A second reciprocal path for the cap runs in parallel, and candidate
       quantities are formed alongside.
     - ``unit-lot_round``; the latency maximum printed by the top-level
       tests (at most 19 cycles); ``make synth`` (timing at the slow corner)
   * - 9
     - The residual add followed by the in-flight subtraction, and the
       negation, band compare and saturation in series, exceed 2.56 ns.
     - medium
     - The in-flight subtraction is in the first lot stage, built from a
       carry-save row with parallel compares.
     - ``make synth``
   * - 10
     - With 8 check bits on a lot entry of about 160 bits, a double flip can
       be corrected into a wrong lot.
     - medium
     - Check bits follow the Hamming bound per word: 9 for the 163-bit lot
       entry.
     - ``unit-common`` (SECDED at 163 bits); ``unit-lot_round``,
       ``unit-pos_mac``, ``unit-orders`` and ``unit-ctrl`` (flips); top-level
       ``bitflip``, ``bitflip_queue`` and ``bitflip_events`` (single and
       double flips at both ends of each array's word)
   * - 11
     - A 32-bit reciprocal is far off for small lots, and a shift-subtract
       divider per lot write backs up the command queue.
     - medium
     - The host writes floor(2^32 / lot) in 33 bits, checked with one multiply
       at the lot write.
     - ``unit-lot_round`` (every lot value); ``unit-ctrl`` (rejected
       reciprocal)
   * - 12
     - Two frames per line in the undo log are too few when both lines fail
       8-record frames while fills keep arriving.
     - medium
     - A pool of 16 entries per line, and entries of a failed frame are
       released within 64 cycles.
     - ``unit-pos_mac`` (pool occupancy assertion); top-level ``backtoback``
       and ``fail_long``, with the bound pool checker
   * - 13
     - Lot 100, band 50, round to nearest: sell 100 leaves −50, which hedges
       back with buy 100, forever.
     - high
     - A lot write is rejected when band × 2 ≤ lot under round to nearest or
       band < lot under round away from zero.
     - ``unit-ctrl`` (band rule); ``unit-lot_round``
   * - 14
     - Three fills on one underlying four cycles apart wait a full round trip
       after a start.
     - medium
     - The in-flight register is set by the start and read at the first lot
       stage, so only decisions that passed it before the start are stale.
     - ``unit-orders`` (stale discard); ``unit-lot_round``; top-level
       ``load`` (both lines at full rate, fills concentrated on one
       underlying)
   * - 15
     - The previous message's commit op clears the next order's in-flight
       units, so a hedge is sent twice.
     - high
     - An order starts only after the previous message's commit or abort op
       has cleared the in-flight register. Commit and abort ops rank above
       undo ops.
     - ``unit-orders`` (no start while the in-flight register is busy,
       checker assertion); ``unit-pos_mac`` (arbiter order)
   * - 16
     - A corrupted sequence number in a failed frame raises the highest seen
       number, so later good fills are declared lost, or the session goes
       stale.
     - high
     - The highest number and the beyond-window condition from an open frame
       are provisional and become permanent only on a good verdict. The gap
       timer uses only verdicted numbers.
     - ``unit-seq_win`` (beyond-window record in a failing frame)
   * - 17
     - The gap timer declares a newly opened hole lost together with an old
       one, so the slower line's intact copy is dropped.
     - high
     - The timer latches the committed mark when it starts and declares lost
       only holes below it, then restarts. A rollback that reopens a hole
       restarts it.
     - ``unit-seq_win`` (holes at 100 and 150)
   * - 18
     - A double-bit error in an option entry only rejects the record, and the
       underlying keeps hedging on a wrong position.
     - high
     - The underlying index has its own code word. A lost units word freezes
       the underlying. A lost index word inhibits all hedging until the host
       repairs the entry.
     - ``unit-pos_mac`` (option flips); top-level ``bitflip``
   * - 19
     - A reset in mid-message leaves a fragment at the TCP engine, which joins
       it to the next order.
     - high
     - The first egress beat after every reset is a lone abort beat.
     - ``unit-orders`` (post-reset abort beat); top-level ``reset`` and
       ``reset_cut``

Faults found in verification
----------------------------

The cases below were not found by a review of the plan. They were found by
the bound checkers and the tests while the window's parking and the order
queue's error handling were built, and they changed the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - Line A's frame fails with 8 numbers parked on line B, and B's own
       verdict follows one cycle later. B's rollback waits behind the 8
       replays pending on it, and B's next fill reaches the positions first,
       so the undo pool marks that fill failed with the old frame.
     - high
     - A line's verdict reaches the positions before the first fill of that
       line's next frame. A verdict travels with a record's fill when a
       record holds the merge slot. Order across lines is free.
     - ``unit-seq_win`` (back-to-back failing frames, per-line order check);
       top-level ``load``; the window checker
   * - 21
     - An uncorrectable word in the order queue's FIFO RAM loses its
       underlying, whose orders then never start until a kill or reset.
     - high
     - The FIFO is flushed and rebuilt from the per-underlying queued flags,
       with a ``QUEUE_REBUILD`` event.
     - ``unit-orders`` (queue flips); top-level ``bitflip_fifo``
   * - 22
     - The record that fills the last hole also withdraws the order at the
       head of the queue, so the held order behind it starts 8 or 9 cycles
       after the MAC beat instead of 6.
     - low
     - None in the design. The 6-cycle figure at the ports is stated for the
       order at the head of the queue when the inhibit clears, and each
       withdrawn place ahead of it adds a cycle. The inhibit figure of 4
       cycles is unchanged.
     - top-level ``random_ab`` and ``resume`` (closes behind withdrawn places
       counted and printed apart)
   * - 23
     - A one-cycle reset in mid-traffic. The ready outputs come from
       registers, so they are still high in the cycle in which ``rst_n`` is
       first low, and a MAC beat or an AXI4-Lite write completes at the edge
       that resets the logic behind it. The write gets no response.
     - medium
     - Every ready and valid output of the ports is low while ``rst_n`` is
       low, gated at the top level.
     - top-level ``reset_one`` (transfers at an edge that samples ``rst_n``
       low are counted and must be zero), both builds and simulators
   * - 24
     - A one-cycle reset leaves the window's selected session state unknown
       in a four-state simulation of the netlist, and the event logic of an
       empty merge slot reads it, so ``irq`` goes unknown.
     - low
     - The selected session state is reset.
     - ``make gate-reset`` with resets of 1 and 8 cycles

Review of the window changes
----------------------------

The verdict-order interlock, the restructured early release and the reset of
the window's control registers were reviewed the same way, by a reviewer who
had only the requirements and the plan. The reviewer assumed that the
deferred queue drains at the pace of the position pipeline, whereas the
window sends a replay in every cycle without a record. That makes the holds
shorter than the review computed, and the outcomes below take it into
account.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - A line is held behind its verdict while its next frame is short, so
       that frame's verdict token reaches the merge before its records leave
       the line queue. If the verdict went ahead, the records would open a
       frame that never gets a verdict, or a failed record would be applied.
     - high
     - None needed. A line's records and verdicts share one queue in arrival
       order, and the hold stops only a record at the queue's head, so the
       verdict behind it waits as well.
     - window checker (verdict before the line's next fill, replays before
       their verdict); ``unit-seq_win`` (records held behind their line's
       verdict, next records 1 to 8 cycles after it); ``make formal``
       (window proof, ``order`` task)
   * - 26
     - A held live record reaches the positions late, so its hedge misses
       the 20-cycle figure.
     - high
     - None in the design. At the ports' timing a record is held for at most
       one cycle, in one corner (a line's verdict one merge slot behind the
       other line's rollback with 8 replays, and both next records at the
       minimum spacing), which gives at most 19 cycles.
     - ``unit-seq_win`` (port-timing corner, 4 holds of one cycle; random
       scenario at port timing with no hold over one cycle); ``make
       coverage`` (hold cover points, not hit in the top-level regression);
       the latency maximum printed by the top-level tests
   * - 27
     - The record that fills the last hole is held, so the inhibit clears
       later than 4 cycles after its quantity beat. A loss declaration of the
       gap timer can enter the merge ahead of the held record and declare its
       number lost.
     - medium
     - The early release treats a held record as not taken, so the inhibit
       clears later and never early. Both effects need a hold, which at the
       ports lasts at most one cycle in the corner above. Listed as a known
       issue.
     - early-release checker (exact release, one-slot wait bound);
       ``unit-seq_win`` release bounds; ``make formal`` (window proof,
       ``inhibit`` task)
   * - 28
     - Two tokens reach the window in one cycle, or a failed verdict travels
       with the record that fills the last hole, and the early release reads
       a hole count that does not yet include the other token's effect, so
       it clears while a hole remains or later than 4 cycles.
     - high
     - The early release predicts from the op in the merge slot and the
       first token that the merge takes next, including the slot op's effect
       on the session. A record that waits two merge slots clears the
       inhibit one cycle later, and at the ports' timing no record waits
       more than one.
     - early-release checker; ``unit-seq_win`` (two tokens in one cycle, a
       rollback just before a gap closes, records after one and two slots);
       ``make formal`` (window proof, ``inhibit`` and ``queue`` tasks)
   * - 29
     - The hold and the line queue have no stated bound, and a full line
       queue drops a record because the MAC cannot be stalled.
     - low
     - Each line queue holds 8 tokens. A hold lasts at most 12 cycles at any
       spacing (8 replay slots, up to 3 taken by the other line's records,
       and the verdict's own), which leaves at most 5 tokens queued.
     - window checker (no token pushed into a full queue);
       ``unit-seq_win`` (longest hold 8 cycles); ``make model`` (the
       parking model's queue bound)
   * - 30
     - In the slim build, a decision that reaches the queue after a kill, or
       a fill while disarmed, queues an order. A later ``POS_WRITE`` to zero
       and the evaluation of ``ARM`` are ignored because the underlying is
       queued, and after ``ARM`` the old quantity is sent on a zero position
       and then corrected.
     - high
     - In the slim build, decisions that reach the queue while the engine is
       disarmed are discarded, so the queue is empty at ``ARM`` and its
       evaluations decide every underlying afresh.
     - order queue checker (nothing queued while disarmed); ``unit-orders``
       (slim model); ``make formal`` (order queue proof, ``slim`` task);
       ``kill_late`` and ``fill_disarmed`` (both builds)
   * - 31
     - The queue rebuild swept only in cycles without a decision, and a
       stream of ``ARM`` evaluations can leave almost none, so the rebuild and
       every underlying still to be swept could wait without bound.
     - medium
     - The sweep pauses only in a cycle whose decision pushes an underlying
       below the sweep point, and a decision that queues the underlying at
       the sweep point is taken into the sweep's write. A rebuild ends within
       2,048 cycles plus one for each underlying that leaves the head
       meanwhile.
     - order queue checker (pause rule and rebuild bound); ``unit-orders``
       (underlyings queued below, at and above the sweep)
   * - 32
     - Eight replays of an option whose index word is uncorrectable reach the
       positions in consecutive cycles, each with two events. The 8-event
       position buffer refused one, and the event was lost with no status.
     - high
     - The buffer holds 16 events. An event it cannot take is carried to the
       host port and sets ``STATUS.evq_overflow``, as a full event queue
       does.
     - position checker (a refusal always shows as an overflow);
       ``unit-pos_mac`` (bursts of 8 and 20 index losses); ``unit-ctrl``;
       ``index_burst``
   * - 33
     - The per-unit event FIFOs in front of the event queue take one event in
       each cycle between them and cannot hold their units back, so several
       units raising events together for long enough could lose one with no
       status.
     - medium
     - An event that finds its unit's FIFO full is kept out of the arrival
       order and sets ``STATUS.evq_overflow``.
     - host port checker (a lost event sets the status in the next cycle);
       ``unit-ctrl`` (FIFO bursts with and without losses)

Order-entry TCP engine
----------------------

The TCP engine's plan was reviewed in the same way before its design, by a
reviewer who had no part in it and got the requirements, the plan and the
hedging engine's egress contract. Its tests are named by their ``+test=NAME``
in the TCP regression (``make tcp-regress``), and its checkers are the bound
checkers in ``rtl/tcp/chk``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The fast path was keyed to MAX. A 64-byte message commits, and until
       its frame ends MAX is behind NXT, so the connection unit resends the
       same bytes as deferred data. The next message fails the fast-path
       test, every later one follows it onto the resend path, and the wire
       goes idle for about 960 cycles while resend reads lose every RAM cycle
       to message writes.
     - critical
     - SCH, the end of the bytes handed to a frame, is owned by the transmit
       unit and keys the fast path. Deferred data is [SCH, NXT), and SCH
       falls back on a frame ended with the error flag. A granted message
       keeps its slot until the wire is free. Send buffer words are 16 bytes
       wide, written in even and read in odd cycles.
     - ``b2b_tx`` (each message sent once, at most one idle cycle, no
       retransmission); ``t1_fast_path``; ``full_rate`` and
       ``fast_retrans`` (the resend figure under full-rate messages); the
       venue's check that no good frame repeats bytes outside a
       retransmission
   * - T2
     - UNA sits at byte 4 of word 0 with 512 bytes free. A 512-byte message
       ends in word 0, which is written whole with fresh check bits, so a
       later retransmission from UNA sends wrong bytes in a good frame.
     - critical
     - SPEC − UNA never exceeds the buffer less one word, so a first beat
       waits for 512 bytes plus one word.
     - ``t2_wrap`` (UNA at each byte offset of a word, the buffer filled
       exactly, the segment at UNA lost and its resend checked);
       ``buffer_full``; the top-level checker's buffer room assertion; the
       venue's byte checks in every test
   * - T3
     - The host's CLOSE and a message's committing last beat act in one
       cycle. The connection unit sees MAX = NXT = S and sends the FIN at S
       while the message commits at S.
     - high
     - Close, abort and every move to CLOSED are requests to the message
       unit, which owns NXT. It stops taking messages in the cycle it takes
       the request, rejects an open or undecided message of the connection,
       and answers with the final NXT, which the FIN carries.
     - ``t3_close_race`` (CLOSE and ABORT against a committing last beat at
       offsets −2 to +2 cycles, and CLOSE during a stretching frame);
       ``close_mid_msg``; ``close_deferred``; the venue's check that the FIN
       follows the last committed byte
   * - T4
     - The venue stops acknowledging, a connection's buffer fills, the retry
       limit closes it, and the next message's first beat waits for space
       forever, blocking all eight connections.
     - high
     - A first beat waits for space only while its connection takes
       messages; otherwise it is accepted and the message rejected.
       ``conn_ready`` lets an application avoid a full connection.
     - ``t4_dead_conn`` (a muted connection reaches the retry limit, then a
       message to it is rejected and one to another connection commits,
       both within a bound)
   * - T5
     - The engine is reset in the middle of a delivered segment. The consumer
       still holds the packet open and takes the next connection's payload as
       its tail, under the first packet's ``tdest``.
     - medium
     - The first ``m_rx`` beat after reset is a lone discard beat.
     - ``t5_rx_reset`` (reset while the consumer holds a packet open, the
       lone discard beat, then a clean packet on another connection);
       ``reset_mid``; ``lifecycle``
