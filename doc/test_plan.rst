Test plan
=========

Bytownite-T2T is verified at two levels. Each unit has its own testbench in
``dv/unit``, run by a ``make unit-*`` target. The top-level testbench in
``dv/tb`` drives both feed lines, the egress and the host port of the whole
block and checks every message, register, counter and event against the C
reference model. A top-level test is selected with ``+test=NAME`` and runs in
both builds and in both simulators. Formal proofs, mutants and line and branch
coverage complete the sign-off checks.

Features
--------

The table gives the tests that exercise each feature. Every top-level test
also reads back the counters, the session states and the event queue at its
end and compares them with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Unit test
     - Top-level tests
   * - Ethernet with an optional 802.1Q tag, IPv4 header and checksum, UDP,
       session match and the header drop counters
     - ``unit-rx_parse``
     - ``rx_faults``, ``reset_cut``, ``stress``
   * - Records issued at their byte lane before the verdict, and the three
       verdict failure causes
     - ``unit-rx_parse``
     - ``smoke``, ``last_beat``, ``late_fail``, ``random_a``
   * - Sequence window: duplicates, gaps and the early clear of the inhibit,
       the gap timer, stale sessions, session commands
     - ``unit-seq_win``
     - ``gap``, ``resume``, ``wide_gap``, ``rollback_gap``, ``stale``,
       ``backtoback``, ``stress``, ``session_open``
   * - Parking a copy pending on the other line, and its replay
     - ``unit-seq_win``
     - ``dup_b``, ``both_fail``, ``fail_long``, ``same_cycle``, ``random_ab``
   * - Verdict-order hold of a line's records behind its queued verdict
     - ``unit-seq_win``
     - ``verdict_backlog``, ``random_ab``, ``load``
   * - Option table with separately protected words, scrubber, host writes
       racing a lookup
     - ``unit-pos_mac``
     - ``opt_race``, ``bitflip``, ``index_burst``, ``opt_writeback``
   * - Position multiply, forwarding, overflow freezes, undo log and rollback
     - ``unit-pos_mac``
     - ``rollback``, ``freeze``, ``late_fail``
   * - Lot rounding in the three modes, order cap and position cap
     - ``unit-lot_round``
     - ``rounding``, ``random_a``
   * - Coalescing order queue, voided orders, client order ids
     - ``unit-orders``
     - ``void``, ``random_a``, ``stress``
   * - Message builder with four fields in either byte order, held last
       beat, abort beat
     - ``unit-orders``
     - ``smoke``, ``random_a``, ``kill``, ``kill_last``, ``late_fail``
   * - SECDED, RAM wrappers and the FIFO
     - ``unit-common``
     - ``bitflip``, ``bitflip_queue``, ``bitflip_fifo``, ``bitflip_events``
   * - Host registers, command queue, counters, event queue with its
       critical reserve
     - ``unit-ctrl``
     - ``id``, ``evq``, ``freeze``, ``index_burst``
   * - Events of several units raised together beyond the depth of the
       per-unit event FIFOs, the events kept and their order, the overflow
       status, the host inhibit and its clear. No burst has an event meet
       its unit's full FIFO in the cycle that FIFO's oldest event is taken,
       because the specification leaves that case open.
     - ``unit-ctrl`` (FIFO bursts)
     - none
   * - Reset in mid-traffic, of one cycle or longer, kill and arm
     - ``unit-ctrl``
     - ``reset``, ``reset_cut``, ``reset_one``, ``kill``, ``kill_last``,
       ``kill_late``, ``fill_disarmed``, ``kill_sweep``

Cover points
------------

The cover points are cover properties of the top-level testbench
(``dv/tb/btw_tb_cover.sv``). They observe the ports, the counter increments
that the host reads, the session states, the reference model and, where no
port shows a choice, the signal in the design that makes it. A line's frame
is taken as open from its first record to its verdict, which is the order in
which the window sees them.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - Cover point
     - Observes
     - Test
   * - ``record_lane_2_line_a``
     - a record issued on line A from an untagged frame, so its first byte is
       in lane 2
     - ``smoke``
   * - ``record_lane_6_line_a``
     - a record issued on line A from a tagged frame, lane 6
     - ``last_beat``
   * - ``record_lane_2_line_b``
     - a record issued on line B, lane 2
     - ``gap``
   * - ``record_lane_6_line_b``
     - a record issued on line B, lane 6
     - ``stress``
   * - ``datagram_1_record``
     - a frame with a good verdict whose record count is 1
     - ``smoke``
   * - ``datagram_2_records``
     - the same with 2 records
     - ``stress``
   * - ``datagram_3_records``
     - the same with 3 records
     - ``stress``
   * - ``datagram_4_records``
     - the same with 4 records
     - ``stress``
   * - ``datagram_5_records``
     - the same with 5 records
     - ``stress``
   * - ``datagram_6_records``
     - the same with 6 records
     - ``stress``
   * - ``datagram_7_records``
     - the same with 7 records
     - ``stress``
   * - ``datagram_8_records``
     - the same with 8 records
     - ``late_fail``
   * - ``verdict_mac_error``
     - an ``RX_VRD_MAC_ERR`` increment on either line
     - ``random_a``
   * - ``verdict_length``
     - an ``RX_VRD_LEN`` increment on either line
     - ``random_a``
   * - ``verdict_udp_checksum``
     - an ``RX_VRD_UDP_CSUM`` increment on either line
     - ``random_a``
   * - ``duplicate_line_a``
     - a ``WIN_DUPLICATE`` increment for a record of line A
     - ``dup_b``
   * - ``duplicate_line_b``
     - a ``WIN_DUPLICATE`` increment for a record of line B
     - ``gap``
   * - ``copy_parked``
     - a ``WIN_PARKED`` increment
     - ``dup_b``
   * - ``replay_pending``
     - a ``WIN_REPLAYED`` increment after a failed verdict that found the
       other line's frame open
     - ``both_fail``
   * - ``replay_committed``
     - a ``WIN_REPLAYED`` increment after a failed verdict that found the
       other line's frames all verdicted
     - ``both_fail``
   * - ``record_hold_line_a``
     - a record of line A starting to wait ahead of the merge on the
       verdict-order interlock (``record_held`` of the window rising)
     - none at the ports' timing
   * - ``record_hold_line_b``
     - the same for line B
     - none at the ports' timing
   * - ``gap_open``
     - a session going from ``LIVE`` to ``GAP`` in ``SESSION_STATE``
     - ``gap``
   * - ``gap_close``
     - a session going from ``GAP`` to ``LIVE``
     - ``gap``
   * - ``gap_timer_expiry``
     - a ``WIN_LOST`` increment
     - ``gap``
   * - ``session_stale``
     - a ``WIN_STALE`` increment
     - ``wide_gap``
   * - ``egress_backpressure``
     - ``tx_tvalid`` high and ``tx_tready`` low after the first beat of a
       message has been accepted
     - ``random_a``
   * - ``abort_beat``
     - an abort beat (``tlast`` and ``tuser``) that ends an open message
     - ``late_fail``
   * - ``kill_in_message``
     - a kill while a message is open on the egress
     - ``kill_last``
   * - ``coalesce_rewrite``
     - a decision with an order for an underlying whose order is queued and
       not started (default build)
     - ``stress``
   * - ``round_zero``
     - a decision with an order for an underlying that the reference model
       rounds toward zero
     - ``rounding``
   * - ``round_nearest``
     - the same, rounding to nearest
     - ``rounding``
   * - ``round_away``
     - the same, rounding away from zero
     - ``rounding``
   * - ``order_cap_clip``
     - a decision whose lots were cut to the order cap
     - ``rounding``
   * - ``position_cap_clip``
     - a decision whose lots were cut by the position cap
     - ``rounding``
   * - ``option_single_flip``
     - an ``ECC_OPT_CORR`` increment
     - ``bitflip``
   * - ``option_double_flip``
     - an ``ECC_OPT_UNCORR`` increment
     - ``bitflip``
   * - ``position_single_flip``
     - an ``ECC_POS_CORR`` increment
     - ``bitflip``
   * - ``position_double_flip``
     - an ``ECC_POS_UNCORR`` increment
     - ``bitflip``
   * - ``lot_single_flip``
     - an ``ECC_LOT_CORR`` increment
     - ``bitflip``
   * - ``lot_double_flip``
     - an ``ECC_LOT_UNCORR`` increment
     - ``bitflip``
   * - ``order_single_flip``
     - an ``ECC_ORD_CORR`` increment
     - ``bitflip_queue``
   * - ``order_double_flip``
     - an ``ECC_ORD_UNCORR`` increment
     - ``bitflip_queue``, ``bitflip_fifo``
   * - ``event_single_flip``
     - an ``ECC_EVQ_CORR`` increment
     - ``bitflip_events``
   * - ``event_double_flip``
     - an ``ECC_EVQ_UNCORR`` increment
     - ``bitflip_events``
   * - ``event_queue_full``
     - the event queue refusing a critical event
     - ``evq``

``make coverage`` builds the top-level testbench under Verilator with user
coverage, runs the regression's top-level tests and ``stale`` in both builds,
and prints every cover point with its count. It fails when a cover point is
never hit, unless ``coverage/unmet.txt`` lists it with a reason, and when a
cover point of the data is missing from this table or the reverse. The
top-level tests flip bits in every RAM: ``bitflip`` in the option, position
and lot RAMs, ``bitflip_queue`` in the unstarted-order and queue RAMs,
``bitflip_fifo`` in the queue RAM and ``bitflip_events`` in the event queue
RAM. Every flip point is therefore hit at the top level, and the order and
event queue RAMs are also flipped in ``unit-orders`` and ``unit-ctrl``.

The two ``record_hold`` points are expected to stay at 0 in the top-level
regression. The frame format keeps a line's next record at least 9 cycles
behind that line's verdict, so at the ports the interlock can hold a record
only in one corner: the line's verdict waits one merge slot behind the other
line's rollback with 8 replays, and both lines' next records arrive at the
minimum spacing. ``verdict_backlog`` comes close to it without reaching it,
and the window unit bench builds it (port-timing corner, 4 holds of one
cycle). Both points are listed in ``coverage/unmet.txt`` for that reason.
Every top-level run also prints, at its end, how many times each line's hold
engaged and for how many cycles, so a count above 0 is seen in the test that
caused it.

Window properties
-----------------

The sequence window's ordering rules are stated once more as properties of
their own, written from the specification. The bound checker
``btw_seq_win_prop_chk`` holds them as concurrent assertions at full size, so
they run in the window unit bench and in every top-level test in both
simulators, and ``formal/btw_seq_win.sby`` proves them at a reduced size (two
sessions, a 16-slot window, 4 records per frame and 2 parked copies per line)
with the line ports constrained to the parser's spacing.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Property
     - Proof task
     - Depth
   * - A number of a session is applied again only after its earlier
       application was rolled back, replays included.
     - ``apply``
     - 12 cycles
   * - A live fill leaves only after every earlier verdict of its line, and a
       verdict leaves only after the replays pending on its frame.
     - ``order``
     - 16 cycles
   * - With the inhibit low, every hole, stale session and record beyond the
       window is gone one or two cycles later. A hole is an unseen number
       from E up to the higher of H and the marks of the session's open
       frames, read from the bitmap and marks.
     - ``inhibit``
     - 10 cycles
   * - The head of a line queue enters the merge slot within one cycle.
     - ``queue``
     - 20 cycles

At full size the checker tells a number's applications apart by the count of
its session's commands in the cycle in which the merge slot decided them. A
replay takes the count of the cycle in which its failed verdict was decided,
so the checker keeps the decided replays with their lines in decision order.
A replay that leaves while none is queued, or on another line than the next
one, fails the checker. A live fill is excused from the first property only
while the number's earlier application is pending on the other line and that
line's failed verdict is decided and not yet sent. An unknown value in any
input that the checker reads also fails it.

Every proof is bounded from reset. The reduced size gives at most two replays
for a failed verdict, so the fault that the verdict-order hold removes (a
verdict behind 8 replays) cannot be built there, and the hold is exercised by
the unit bench's hold scenarios and checked by the window checker instead.
The one-cycle queue bound is what the early release of the inhibit assumes,
and the early-release checker asserts the same bound in every top-level test.
Window unit scenarios that drive a line faster than the ports run with
``+window_unpaced``, which turns that bound off.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``reset_one``
     - Three resets of exactly one cycle, each with both lines inside a
       record, a hedge message partly accepted on the egress and an ``ARM``
       with three ``POS_READ`` commands queued. A read of ``ID``, a write of
       ``CLORDID``, and then both, are presented in the first cycle after the
       reset and must complete with the register's value. Every handshake
       output and ``irq`` must be known in every cycle after the first reset,
       no port may complete a transfer at a clock edge that samples ``rst_n``
       low or in the cycle after it, the queued commands are gone, the frame
       behind each cut one counts in ``RX_DROP_INIT``, the first egress beat
       is a lone abort beat, and two-line traffic with failed copies is
       compared with the restarted reference model.
   * - ``verdict_backlog``
     - 24 rounds of a failing 8-record frame on line A (MAC error or UDP
       checksum) with the same numbers on line B 1 or 2 cycles behind, so 8
       copies are parked and replayed behind line A's rollback while line B's
       verdict follows 1 or 2 cycles after line A's. Line B's next frame of 1
       to 8 records starts 0 to 3 idle cycles after its verdict beat, tagged
       in a third of the rounds, and in another third line A carries the same
       numbers 2 cycles behind. The test checks the verdict distance, the
       9-cycle distance of the tightest rounds and the model's parked and
       replayed counts, and compares positions, messages, counters and
       events with the reference model (default build).
   * - ``kill_late``
     - A one-record fill on line A and a ``KILL`` whose doorbell is accepted
       from 3 cycles before to 20 cycles after the fill's quantity beat at the
       port. Each round is followed by a ``POS_WRITE`` of the underlying to
       zero and an ``ARM``, and no egress beat may follow the ``ARM``. The
       kill is timed from the port only, and a round is repeated until every
       offset in the range was reached. Messages, ``MSG_ABORT`` reasons,
       positions, counters and events are compared with the reference model
       after each round (both builds).
   * - ``fill_disarmed``
     - Four rounds of a ``KILL`` with nothing in flight, a fill on line A
       while disarmed (both sides, 1 to 60 lots), a ``POS_WRITE`` of the
       underlying to zero and an ``ARM``. No egress beat may follow the fill
       or the ``ARM``, and a fill after the last ``ARM`` must be hedged (both
       builds).
   * - ``index_burst``
     - An option whose index word holds two flipped bits, and four rounds of
       a failing 8-record frame of that option on line A with the same
       numbers on line B 1 to 4 cycles behind. With line B 1 or 2 cycles
       behind, all 8 copies are parked and their replays reach the positions
       in consecutive cycles, each with an ``OPT_INDEX_LOST`` and a
       ``RECORD_REJECTED``. Every event of the reference model must be
       queued, and a queue holding fewer events than the model with
       ``STATUS.evq_overflow`` clear is a failure. The host then rewrites the
       entry and clears the status bits, and the next fill must be hedged
       (default build).
   * - ``kill_sweep``
     - A one-record fill and a ``KILL`` 0 to 40 cycles after the frame's last
       beat, with the egress always ready and then refusing half its cycles,
       followed by an ``ARM``. The kill must land before the order starts, on
       its message and after its commit at least once each, and the fill must
       be hedged exactly once. A kill is then written with an ``ARM``
       sweeping and seven ``POS_READ`` commands behind it, so the queue is
       full, and must be answered within 10 cycles.
   * - ``session_open``
     - Line A's 8-record frame pauses for 400 cycles after its fourth record
       while the host resyncs the session above the frame or inside it,
       disables it, or enables it again. The held hedge of the first fills
       must abort with a failed verdict and commit with a good one, and the
       frame's later records, positions, counters and events are compared
       with the reference model. In the default build a resync also drops
       8 copies parked on line B, so the failed frame replays none.
   * - ``opt_writeback``
     - A single-bit error in an option's units word, met by the lookup of a
       failing frame, while the host writes a new entry for that option with
       its doorbell swept over 33 cycles around the lookup. The stored word
       must equal that of an option written with the host's entry, and
       ``OPT_READ`` and a later record must see the host's entry. The lookup
       must count at most one correction, and the sweep must put the write
       on both sides of it.
