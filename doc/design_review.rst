Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults that they could
show. A second review of the plan added cases 15 to 19. The table gives each
failing case, its severity, the fix and the test or run that covers it. A test
named here is in ``dv/unit`` (unit tests), in the top-level testbench under
``dv/tb`` (selected with ``+test=NAME``) or in ``model/``.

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
       the same underlying swept around line A's last beat) and ``rollback``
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
     - ``unit-ctrl`` (event queue thresholds)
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
       tests (18 cycles)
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
     - ``unit-common`` (SECDED at 163 bits); ``unit-lot_round`` (flips)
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
     - ``unit-orders`` (stale discard); ``unit-lot_round``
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
