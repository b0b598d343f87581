TCP engine test plan
====================

The order-entry TCP engine (``btw_tcp_top``) is verified at two levels. Each
unit has its own testbench in ``dv/tcp/unit``, run by a ``make unit-tcp-*``
target in both simulators. The top-level testbench in ``dv/tcp/tb`` drives
the application, both MAC directions and the host port of the whole block.
Its venue peer model (``dv/tcp/model/btw_tcp_venue.c``) computes checksums on
its own, reassembles the engine's byte stream and answers with ACKs, data, FIN
and RST under a chosen policy of delay, loss, duplication, reordering and
window changes. The C reference model (``dv/tcp/model/btw_tcp_model.c``)
gives each message's status, each connection's committed byte stream and the
``m_rx`` stream, and the testbench compares the engine with both. A top-level
test is selected with ``+test=NAME`` and ``make tcp-regress`` runs every test
in both simulators, with assertions on and from a random register state. The
bound checkers in ``rtl/tcp/chk`` run in every unit and top-level test. Line
and branch coverage and the cover points below complete the sign-off checks.

Features
--------

Every top-level test ends by reading back the counters, the connection states
and the event queue, and compares them with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Unit test
     - Top-level tests
   * - Message grammar with the commit, hold and abort endings and the
       decision beat, grammar errors, the lone abort beat
     - ``unit-tcp-msg_in``
     - ``endings``, ``lone_abort``, ``spec``
   * - NXT and SPEC with rollback on abort, rejection by connection, by
       length past 512 bytes or the venue's MSS, and every outcome of
       ``msg_sts``
     - ``unit-tcp-msg_in``
     - ``endings``, ``len_512_513``, ``close_mid_msg``
   * - Waiting for buffer space only while the connection takes messages,
       with the one-word gap, and ``conn_ready``
     - ``unit-tcp-msg_in``
     - ``t2_wrap``, ``t4_dead_conn``, ``buffer_full``
   * - Close and abort requests taken with the final NXT, also in the cycle
       of a message's ending beat
     - ``unit-tcp-msg_in``, ``unit-tcp-conn``
     - ``t3_close_race``, ``close_mid_msg``, ``close_deferred``
   * - Send buffer with SECDED, even write and odd read cycles, partial
       words merged, resend reads into a payload slot, corrected and
       uncorrectable words
     - ``unit-tcp-sndbuf``
     - ``bitflip``, ``t2_wrap``
   * - Payload slots, the fast-path grant against SCH and the window, SCH
       falling back on an error ending
     - ``unit-tcp-tx``
     - ``b2b_tx``, ``t1_fast_path``, ``spec``
   * - Stretch of an undecided message's frame, ended by a commit, an abort
       or ``MAX_FRAME``
     - ``unit-tcp-tx``
     - ``spec``, ``figures``, ``t3_close_race``, ``lifecycle``
   * - Scheduler with its two-frame bound, frame builder with the optional
       tag, both checksums and padding to 60 bytes
     - ``unit-tcp-tx``
     - ``full_rate``, ``b2b_tx``, ``smoke``
   * - Receive parsing with the optional tag, IPv4 and TCP checks, the
       4-tuple match, the MSS option of a SYN-ACK and the drop counters
     - ``unit-tcp-rx``
     - ``rx_drops``, ``faults``, ``full_rate``, ``b2b_rx``
   * - Receive sequence state, trimming of an overlapping segment, cut-through
       delivery with the discard flag, the ``m_rx`` FIFO fit check and the
       discard beat after reset
     - ``unit-tcp-rx``
     - ``overlap``, ``rx_fail_b2b``, ``t5_rx_reset``, ``reset_mid``
   * - Connection states, OPEN, CLOSE and ABORT, the handshake with a refused
       SYN-ACK, FIN both ways, TIME-WAIT, RST in and out
     - ``unit-tcp-conn``
     - ``lifecycle``, ``smoke``, ``t3_close_race``
   * - UNA with the window rule, duplicate ACKs and fast retransmit, the
       retransmission timer with backoff and retry limit, window probes,
       deferred data
     - ``unit-tcp-conn``
     - ``fast_retrans``, ``faults``, ``window_zero``, ``close_deferred``,
       ``t4_dead_conn``, ``ack_frame_end``
   * - Host registers, configuration writes only while CLOSED, commands,
       counters, the event queue with its overflow, and ``irq``
     - ``unit-tcp-ctrl``
     - ``lifecycle``, ``full_rate``
   * - Reset in mid-traffic, an access in the first cycle after it, reopen
     - ``unit-tcp-ctrl``
     - ``reset_mid``, ``lifecycle``, ``t5_rx_reset``

Figures
-------

Each figure is measured by the testbench on every message or event that it
applies to, and the test fails when one exceeds its target. The maximum is
printed at the end of the run (``figure NAME max N``).

.. list-table::
   :header-rows: 1
   :widths: 50 15 15 20

   * - Figure
     - Name
     - Target
     - Test
   * - committing last beat accepted to the frame's first beat, MAC ready,
       window open, nothing ahead
     - ``commit_to_frame``
     - 4 cycles
     - ``figures``
   * - holding last beat accepted to the frame's first beat, same conditions
     - ``hold_to_frame``
     - 4 cycles
     - ``figures``
   * - decision beat accepted to the last beat of a stretching frame
     - ``decision_to_last``
     - 2 cycles
     - ``figures``
   * - idle cycles between frames of back-to-back committed 64-byte messages
       on one connection, MAC always ready, each sent once
     - ``b2b_tx_idle``
     - 1 cycle
     - ``b2b_tx``, ``t1_fast_path``
   * - dropped frames of back-to-back 64-byte received frames, ``m_rx``
       ready
     - ``b2b_rx_dropped``
     - 0
     - ``b2b_rx``
   * - third duplicate ACK's verdict to the first beat of the resend frame,
       no other frame between, with the wire otherwise idle
     - ``fast_retransmit``
     - 96 cycles
     - ``fast_retrans``, ``t1_fast_path``, ``faults``
   * - the same, while messages are written at full rate to a connection
       whose window is closed
     - ``fast_retransmit_writes``
     - 96 cycles
     - ``fast_retrans``, ``t1_fast_path``

Cover points
------------

The cover points are cover properties of the top-level testbench
(``dv/tcp/tb/btw_tcp_tb_cover.sv``). They observe the ports, the counter
increments, the events, the connection unit's segment summaries and, where no
port shows a choice, the signal in the design that makes it. A frame is
taken as stretching once a beat at its end has been sent while its message
was undecided and no ending applied to that beat.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - Cover point
     - Observes
     - Test
   * - ``ending_commit``
     - a committing last beat of a message
     - ``smoke``
   * - ``ending_hold``
     - a holding last beat
     - ``figures``
   * - ``ending_abort``
     - an abort beat that ends an open message
     - ``endings``
   * - ``decision_commit``
     - a decision beat that commits a held message
     - ``figures``
   * - ``decision_abort``
     - a decision beat that aborts a held message
     - ``figures``
   * - ``lone_abort_beat``
     - an abort beat with no message open
     - ``lone_abort``
   * - ``grammar_short_beat``
     - a beat without ``tlast`` whose ``tkeep`` is not 0xFF
     - ``endings``
   * - ``grammar_last_keep``
     - a committing or holding last beat whose ``tkeep`` is zero or not
       contiguous from lane 0
     - ``endings``
   * - ``grammar_after_hold``
     - a beat without ``tlast`` after a holding last beat
     - ``endings``
   * - ``outcome_commit``
     - a ``COMMIT`` status
     - ``smoke``
   * - ``outcome_abort``
     - an ``ABORT`` status
     - ``endings``
   * - ``outcome_rej_conn``
     - a ``REJ_CONN`` status
     - ``close_mid_msg``, ``t4_dead_conn``
   * - ``outcome_rej_length``
     - a ``REJ_LENGTH`` status
     - ``len_512_513``
   * - ``outcome_rej_grammar``
     - a ``REJ_GRAMMAR`` status
     - ``endings``
   * - ``commit_512_bytes``
     - a ``COMMIT`` status of a 512-byte message
     - ``len_512_513``
   * - ``buffer_full``
     - a connection that takes messages with less than 528 bytes free
     - ``buffer_full``
   * - ``stop_on_ending_beat``
     - a close, abort or move to CLOSED taken by the message unit in the
       cycle in which its connection's committing last beat, abort beat or
       decision beat moves
     - ``t3_close_race``
   * - ``stop_on_holding_beat``
     - the same in the cycle of a holding last beat
     - ``t3_close_race``
   * - ``fast_path_granted``
     - a message's payload complete in its slot with the fast path granted
     - ``smoke``
   * - ``fast_path_refused``
     - the same with the fast path refused, so the slot is freed
     - ``window_zero``, ``close_deferred``
   * - ``stretch_commit``
     - a stretching frame ended by a commit, without the error flag
     - ``figures``
   * - ``stretch_abort``
     - a stretching frame ended by an abort, with the error flag
     - ``figures``
   * - ``stretch_max_frame``
     - a stretching frame ended with the error flag on reaching
       ``MAX_FRAME``
     - ``spec``
   * - ``undecided_at_last_beat``
     - a frame longer than ``MAX_FRAME`` by its payload alone, ended with the
       error flag because its message is undecided at its last beat
     - ``spec``
   * - ``sch_back_abort``
     - SCH set back to the first sequence number of a granted held message
       that is aborted
     - ``figures``, ``endings``
   * - ``sch_back_resend_drop``
     - SCH set back by a resend of new data or a probe whose slot is dropped
       before it is full
     - ``bitflip``
   * - ``ack_at_frame_end``
     - a pure ACK's summary in the cycle in which a frame's last beat moves
     - ``ack_frame_end``, ``full_rate``
   * - ``window_zero_in_frame``
     - a summary with a zero window while a data frame is on the wire
     - ``window_zero``
   * - ``resend_new_data``
     - a resend request for deferred data taken by the send buffer
     - ``window_zero``, ``close_deferred``
   * - ``resend_retransmission``
     - a resend request for a retransmission from UNA
     - ``t2_wrap``
   * - ``resend_probe``
     - a resend request for a window probe
     - ``close_deferred``
   * - ``fast_retransmit``
     - the third duplicate ACK starting a fast retransmit
     - ``fast_retrans``, ``window_zero``
   * - ``recovery_resend``
     - an ACK that advances UNA short of the recovery point and resends the
       next segment
     - ``fast_retrans``, ``close_deferred``
   * - ``timeout_retransmit``
     - the retransmission timer expiring with data unacknowledged
     - ``t2_wrap``, ``lifecycle``
   * - ``timeout_syn``
     - the retransmission timer resending a SYN
     - ``lifecycle``
   * - ``zero_window_probe``
     - the retransmission timer asking for a window probe
     - ``close_deferred``
   * - ``event_established``
     - an ``ESTABLISHED`` event
     - ``smoke``
   * - ``event_peer_fin``
     - a ``PEER_FIN`` event
     - ``lifecycle``
   * - ``event_syn_refused``
     - a ``SYN_REFUSED`` event
     - ``lifecycle``
   * - ``close_normal``
     - a ``CLOSED`` event with reason ``NORMAL``
     - ``smoke``, ``lifecycle``
   * - ``close_rst_in``
     - reason ``RST_IN``
     - ``lifecycle``
   * - ``close_retry_limit``
     - reason ``RETRY_LIMIT``
     - ``t4_dead_conn``, ``lifecycle``
   * - ``close_buf_error``
     - reason ``BUF_ERROR``
     - ``bitflip``
   * - ``close_host_abort``
     - reason ``HOST_ABORT``
     - ``lifecycle``
   * - ``config_refused``
     - a configuration write to a connection that is not CLOSED
     - ``lifecycle``
   * - ``command_refused``
     - a command that the connection's state refuses
     - ``lifecycle``
   * - ``event_queue_overflow``
     - an event lost because the event queue is full
     - ``lifecycle``
   * - ``segment_syn_ack``
     - a summary of kind SYN-ACK
     - ``smoke``
   * - ``segment_ack``
     - a summary of kind ACK (no payload, no FIN)
     - ``smoke``
   * - ``segment_in_order``
     - a summary of an in-order segment with payload or a FIN
     - ``b2b_rx``
   * - ``segment_out_of_order``
     - a summary of a segment out of order or in a state that takes no data
     - ``full_rate``
   * - ``segment_rst``
     - a summary of a valid RST
     - ``lifecycle``
   * - ``segment_bad_ack``
     - a summary of a SYN-ACK with an unacceptable acknowledgement number
     - ``lifecycle``
   * - ``segment_other``
     - a summary of a segment that is otherwise dropped or only answered
     - ``rx_drops``
   * - ``overlap_trimmed``
     - an in-order segment with payload that starts below RCV.NXT
     - ``overlap``
   * - ``rx_drop_mac``
     - an ``RX_DROP_MAC`` increment
     - ``rx_fail_b2b``
   * - ``rx_drop_ip``
     - an ``RX_DROP_IP`` increment
     - ``rx_drops``
   * - ``rx_drop_tcp``
     - an ``RX_DROP_TCP`` increment
     - ``rx_fail_b2b``
   * - ``rx_drop_match``
     - an ``RX_DROP_MATCH`` increment
     - ``rx_drops``
   * - ``rx_drop_fifo``
     - an ``RX_DROP_FIFO`` increment, a segment that fails the FIFO fit
       check
     - ``full_rate``
   * - ``rx_drop_seq``
     - an ``RX_DROP_SEQ`` increment
     - ``full_rate``
   * - ``rx_discard_after_reset``
     - the lone discard beat on ``m_rx`` after a reset
     - ``t5_rx_reset``
   * - ``rx_discard_verdict``
     - a delivered packet ended with the discard flag by a failed verdict
     - ``rx_fail_b2b``
   * - ``buf_corrected``
     - a ``BUF_CORR`` increment
     - ``bitflip``
   * - ``buf_uncorrectable``
     - a ``BUF_UNCORR`` increment
     - ``bitflip``

``make coverage`` builds the top-level testbench once under Verilator with
user coverage, runs the regression's top-level tests with seed 1 and the six
unit testbenches, and prints every cover point with its count
(``make coverage-tcp`` does the TCP engine alone). It fails when a cover point
is never hit, unless ``coverage/unmet.txt`` lists it with a reason, and when a
cover point of the data is missing from this table or the reverse. A test on
the known-issue list (``dv/tcp/tests/known_issues.txt``) may fail and then
adds no data. Any other failing run also adds no data and fails the target
after the report is printed.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Stimulus and checks
   * - ``smoke``
     - One connection opened, four committed messages sent and
       acknowledged, both streams compared, then closed by the engine and
       the venue.
   * - ``spec``
     - 300 messages on four connections, 70% held with decisions 0 to 80
       cycles late and ``MAX_FRAME`` at 256, so some stretches reach it.
   * - ``endings``
     - 300 messages of 1 to 530 bytes with every ending, grammar errors,
       lone abort beats and gaps in the stream, one connection closed and one
       with the sequence space wrapping, then held messages followed by beats
       without ``tlast``, which must give ``REJ_GRAMMAR`` and let the next
       message commit.
   * - ``faults``
     - Loss, duplication, reordering and corruption both ways on four
       connections, with venue data while messages run. Each connection's
       byte streams must match exactly.
   * - ``full_rate``
     - Eight connections at full rate with the venue's ACKs and data at line
       rate, ``m_rx`` ready half the time and host reads of counters and
       connection registers.
   * - ``lifecycle``
     - Open, both closes, RST from and to the venue, the retry limit, ABORT
       during a stretching frame, a refused SYN-ACK and ABORT in SYN-SENT,
       reopen, and a reset alone in mid-traffic with an access in the first
       cycle after it. Configuration writes outside CLOSED and refused
       commands must return SLVERR and change nothing. A silent venue must
       see the SYN resent with a doubling timeout and then an RST alone at
       ISS + 1 with reason ``RETRY_LIMIT``. Seventeen events with nobody
       reading the queue must set ``evq_overflow`` and lose the last one,
       with ``irq`` following ``IRQ_ENABLE``.
   * - ``bitflip``
     - A single bit flipped in a send buffer word about to be resent must be
       corrected and counted, and a double flip must close the connection
       with ``BUF_ERROR``, also when it is in deferred data. No byte of that
       data may reach the venue in a good frame.
   * - ``reset_mid``
     - A reset of 1 to 6 cycles in mid-traffic on four connections with
       venue data, then traffic again against the restarted model.
   * - ``b2b_tx``
     - 64 back-to-back 64-byte messages on one connection: each sent once,
       no retransmission, at most one idle cycle between frames.
   * - ``b2b_rx``
     - At least 400 back-to-back 64-byte frames from the venue with ``m_rx``
       ready: no drop counter may move.
   * - ``fast_retrans``
     - Four rounds of 512-byte messages on one connection with the first
       of each round lost, so each third duplicate ACK asks for a 512-byte
       resend on an idle wire, then four more rounds while 512-byte messages
       are written back to back to a second connection whose window is
       closed. Resends with another frame between are reported but are not
       the figure.
   * - ``figures``
     - 60 messages one at a time on an idle wire, half of them held, for the
       three message figures.
   * - ``t1_fast_path``
     - ``b2b_tx`` and then ``fast_retrans`` after a reset (T1).
   * - ``t2_wrap``
     - The buffer filled exactly with UNA at each byte offset of a word, the
       segment at UNA lost and its retransmission checked against the
       committed bytes (T2).
   * - ``t3_close_race``
     - CLOSE and ABORT applied from 2 cycles before to 2 cycles after a
       committing last beat and a holding last beat, every offset reached,
       and CLOSE during a stretching frame. A held message must then be
       rejected (``REJ_CONN``), and the FIN must carry the final NXT (T3).
   * - ``t4_dead_conn``
     - A muted connection with a full buffer reaches the retry limit. A
       message to it must be rejected and one to another connection
       committed, both within 2000 cycles (T4).
   * - ``t5_rx_reset``
     - A reset while the consumer holds a delivered packet open. The packet
       must be ended by the lone discard beat, and the next connection's
       packet must be clean (T5).
   * - ``lone_abort``
     - Five abort beats with no message open, between committed, held and
       aborted messages.
   * - ``ack_frame_end``
     - An ACK whose last beat moves in the cycle in which a data frame ends,
       swept over three offsets.
   * - ``window_zero``
     - The venue's window falls to zero while a frame is on the wire, more
       messages wait as deferred data and probes, and the window opens.
   * - ``overlap``
     - Venue segments that overlap the next expected byte, so their head is
       trimmed and only new bytes are delivered.
   * - ``rx_fail_b2b``
     - Back-to-back received frames on one connection where the first fails
       its verdict after cut-through delivery began.
   * - ``len_512_513``
     - Messages of 512 and 513 bytes, and of 300 and 301 bytes on a
       connection whose venue MSS is 300, committed and held, and an aborted
       message of 520 bytes.
   * - ``close_mid_msg``
     - CLOSE while a message with gaps is on ``s_msg``. The message is
       rejected and the FIN carries the final NXT.
   * - ``buffer_full``
     - A muted venue and sixteen 512-byte messages: fifteen are taken and
       ``conn_ready`` falls with 512 bytes free.
   * - ``close_deferred``
     - CLOSE while committed data waits on a zero window. No FIN may leave
       before the window opens and the deferred data is sent.
   * - ``rx_drops``
     - Frames with each IPv4 fault, TCP faults and no matching connection,
       alone and in pairs, on a tagged and an untagged connection. Each drop
       counter must move by the first failing row. A SYN in ESTABLISHED must
       be answered with one pure ACK, and a segment without ACK must be
       dropped with no answer and nothing delivered.
