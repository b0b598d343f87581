Protocol models
===============

The ordering and replay rules of the two-line feed are checked in three Murphi
models under ``model/``, and the send side of the order-entry TCP engine in a
fourth. ``make model`` runs all four, the parking model at a short frame gap,
and eleven copies with deliberate faults, outside continuous integration. Each copy must give a counterexample, and a copy that the fault's
edit leaves unchanged fails the run.

Feed model
----------

``btw_feed.m`` models the messages between the two lines, the sequence window,
the ordered queue from the window to the positions, the undo log and one hedge
message with its dependency set. Each line starts any frame of one or two
consecutive numbers at any time, which covers loss, duplication and reordering
in one rule. Every frame ends with a good or a failed verdict, and a failed
frame may end early. The gap timer may expire at any time once a hole lies
below the committed mark. Undo ops and the position side drain their queues at
any later time.

The model checks these properties:

* a number is applied at most once, not counting failed copies whose undo op
  is still to come,
* at rest, a number with an intact copy is applied exactly once and committed,
  unless the gap timer declared it lost first,
* at rest, no number without an intact copy is applied,
* a committed number is never declared lost,
* a message never commits when a fill that its decision counted has failed,
* the undo pool and the queue to the positions never overflow, and a state
  with work left always has a step to take.

The sizes are the smallest at which the rules collide: three numbers, a window
span of two, two frames per line of at most two records, four undo entries per
line and a queue of five actions. The lines are a symmetric set. The run
explores about 2.7 million states.

The model leaves out the session commands, the stale state beyond the
window, the early clear of the hedge inhibit and the latency of the decision
path. A message decides from the applied set at the instant it starts, so the
retention of failed entries until their undo decision reaches the order queue
is not exercised. The queue to the positions is not timed, and tokens wait
while it is nearly full.

Window pipeline model
---------------------

``btw_window_pipe.m`` models the classification and update pipeline of one
session, cycle by cycle. The bitmap is indexed by the number modulo the span,
relative to the commit point E, as in the design. A good verdict commits its
numbers, and the advance of E over the committed prefix (a find-first) lands a
fixed number of cycles later. Every token is compared with the result of a
one-at-a-time reference. The sizes are six numbers, a span of three and eight
tokens.

The model leaves out parking, replays and the gap timer, and it assumes that
bitmap updates other than the advance of E are forwarded to the next token.
The run explores 2,035 states in under a second.

Window parking model
--------------------

``btw_window_park.m`` follows parking and replay through the window pipeline
of one session, cycle by cycle. In every cycle the merge slot holds a record, a
verdict or nothing. The op reads the open frames, the parked copies and the
pending and parked masks from flops, which hold what the previous op wrote. It
reads the commit point and the bitmap as the previous op left them, because
the design selects them a cycle ahead with that op's write and forwards the
advance of E (checked by the window pipeline model). A copy replayed by a
failed verdict keeps its place until the output stage reads it out for the
replay, and a record that finds no free place would be dropped.

Tokens complete at the line ports and wait in their line's queue ahead of the
merge. The queues are kept as one list in arrival order, with line A's token
first when both lines complete one in the same cycle. In each cycle the merge
takes the oldest token whose line is not held, which is the design's rule of
oldest first with line A on a tie.

The output stage is modelled as designed. A verdict goes straight to the
positions when nothing waits, and its first replay is read out at once.
Otherwise the verdict enters the deferred queue together with its replays. The
head of the queue sends its verdict first and then its replays, one at a time.
In a record's cycle a waiting verdict travels with the record's fill, which
the positions apply after the verdict, and a waiting replay holds back.

A line is held while one of its verdicts waits in the deferred queue, which
covers the replays queued ahead of it. A held line's record stays in its queue,
and a verdict at the head of a held queue still goes. The hold is taken from
the output stage as the previous op left it. A verdict already loaded for the
positions does not hold its line, because it travels with the fill of a record
taken in that cycle and is applied first. ``INTERLOCK`` set to false removes
the hold and gives the earlier rule, in which the per-line order rests on frame
spacing alone.

Each line sends up to two frames of one or two consecutive numbers, starting
at any number, and every frame ends with a good or a failed verdict. The
intervals at the ports are minimums, so a property that holds with shorter
intervals also holds with these.

.. list-table::
   :header-rows: 1

   * - Interval at a line port
     - Cycles
   * - record to the next record of the same line
     - at least 4
   * - record to the verdict of its frame
     - at least 1
   * - verdict to the first record of the line's next frame
     - at least 9

The model checks these properties:

* every record gets the outcome of a one-at-a-time reference that follows the
  classification table, and after every op the commit point, the bitmap, the
  pending sets and the parked sets agree with the reference,
* a parked copy always finds a free place,
* at the positions, a number is applied at most once, not counting copies
  whose frame the window has already failed (a live fill may pass the other
  line's queued rollback),
* a replay reaches the positions after the rollback of the verdict that caused
  it,
* a fill that is pending on a frame reaches the positions after the verdict of
  the line's previous frame and before the verdict of its own frame,
* the deferred queue never overflows, and no line queue holds more than
  ``QUEUE`` tokens at the end of a cycle (a token beyond that is dropped),
* the line queues and the output stage drain within 16 cycles once both lines
  have sent their last token, and a state with work left always has a step to
  take,
* at rest, a number is applied exactly when it has an intact copy, unless the
  session went stale.

The sizes are four numbers, a span of two, two frames per line of at most two
records, two parked copies per line, a deferred queue of four entries and a
line queue of one token. A line queue of one token is the smallest that never
overflows at the ports' timing, and one is needed because both lines can
complete a token in the same cycle. At this timing the hold never engages. A
copy of the model with the invariant that no record is held passes with the
same 307,822 states. The run takes about half a minute with three threads.

``make model`` also runs the model at a verdict-to-record gap of 2 cycles,
which is no more than the parked copies per line (``park_short``). There the
hold engages, which a cover of a held record must show, and the line queue
needs two tokens. With one token it overflows. The run explores 225,056 states
in about half a minute with three threads. ``fault_no_interlock`` is the
same short-gap copy without the hold, and it fails the per-line order.

.. list-table::
   :header-rows: 1

   * - Copies per line, span
     - Gap (cycles)
     - Line queue
     - Without the hold
     - With the hold
   * - 2, 2
     - 9
     - 1
     - not run
     - passes, 307,822 states
   * - 2, 2
     - 1
     - 2
     - fails
     - passes, 329,169 states
   * - 2, 2
     - 2
     - 2
     - fails
     - passes, 225,056 states
   * - 2, 2
     - 3
     - 2
     - fails
     - passes, 200,329 states
   * - 2, 2
     - 4
     - 2
     - passes, 202,381 states
     - not run
   * - 3, 3
     - 3
     - 2
     - fails
     - passes, 221,544 states
   * - 3, 3
     - 4
     - 2
     - passes, 212,962 states
     - not run
   * - 4, 4
     - 2
     - 2
     - fails
     - passes, 262,928 states
   * - 4, 4
     - 4
     - 2
     - passes, 199,386 states
     - passes, 199,386 states

Without the hold, the order fails at every gap from 1 to 3 cycles with two and
three copies and at 2 and 3 cycles with four copies (1 cycle was not run). At
four copies and 4 cycles it holds in this model, and the equal state counts
with and without the hold show that the hold never engages there. The runs
took 40 seconds to about three minutes each with two threads on a machine
that was heavily loaded, and the failing runs found their counterexample
within three seconds.

The model leaves out the gap timer and loss declarations, session commands,
the marks and hole counts, the option lookup and the other sessions' tokens in
the merge. A rollback marks its frame's fills failed at once, and the undo ops
are not modelled. With three frames per line the run did not finish within ten
minutes, so a line's third frame is left out. A copy that stays parked after
its own frame's good verdict can therefore be replayed only by the other
line's second frame, and a hold can delay at most one later frame of its line.

TCP send model
--------------

``btw_tcp_send.m`` models the send side of one connection: the message unit
with its grammar, the send buffer, the two payload slots, the wire, the venue,
the connection unit's resend requests and CLOSE. The five pointers UNA, MAX,
SCH, NXT and SPEC are kept as plain numbers over a short sequence space, and
the send buffer is indexed by the number modulo its size. The model is not
timed. Its steps interleave in every order, which covers both outcomes
wherever the specification leaves the order of two events in one cycle free.

A message has one or two units and takes a free slot at its first beat, when
the connection takes messages and NXT − UNA leaves room for the longest
message plus one word. Its units are written to the buffer at once. A message
ends with a commit, a hold followed by a commit or abort decision, or an
abort. At a committing or holding last beat the fast path is granted by the
specification's rule (SCH at the message's first unit and the window covering
it), and otherwise the slot is freed. The connection unit hands deferred data
from SCH to a free slot whenever the window allows, and retransmits one
segment from UNA at any time while data is unacknowledged. A resend reads the
buffer when it claims its slot.

The wire carries one frame at a time, in the order in which slots were handed
over. A committed frame ends good. An undecided frame can reach the stretch
limit at any time and end with the error flag, and an abort or a rejection
ends it with the error flag at once. A frame with the error flag sets SCH back
to its first unit, and so does a granted message that is dropped before its
frame starts. The venue takes a good frame that reaches its next expected unit
(trimming the overlap), drops one beyond it, may lose any good frame, and
acknowledges any prefix of what it has taken. CLOSE stops the message unit,
fixes the final NXT and rejects an open or undecided message at its end. The
FIN goes once MAX reaches the final NXT and the wire is idle, and the venue
takes it once its stream has reached it.

The model checks these properties:

* UNA ≤ MAX ≤ SCH ≤ SPEC and MAX ≤ NXT ≤ SPEC after every step,
* SPEC − UNA never exceeds the buffer less one word,
* every good frame carries the committed units of its sequence numbers, which
  covers aborted data and units lost to a buffer wrap,
* a frame other than a retransmission never repeats a unit that an earlier
  good frame carried,
* the venue's stream stays within MAX and NXT,
* no unit is committed beyond the FIN, and no good frame after the FIN carries
  data beyond it,
* a slot has exactly one owner, a slot that holds new data lies below SCH,
  and a slot is never both on the wire and waiting,
* from every state the venue can reach the whole committed stream, with UNA
  at NXT and the FIN taken after a close (a liveness property, which holds
  when nothing more is lost), and a state with work left always has a step to
  take.

A unit is smaller than a buffer word, so that a message can end inside a word
and UNA can lie inside one, which is what the one-word gap protects. The sizes
are nine units of sequence space, words of two units, a buffer of three words,
messages of one or two units and a constant window of three units. The window
is below the buffer less one word, so it can refuse the fast path. The run
explores 34,276 states in under a second on 8 threads. With eleven units it
explores 50,869 states.

These choices were made in writing the model:

* Writing a word keeps the units of the same lap below the unit written, as
  the message unit holds the current word, and writes the units above it with
  no valid data. The unit of the previous lap that shares the word is lost.
* Acknowledged units are cleared in the buffer, so a read of one is caught.
* Only one retransmission holds a slot at a time.
* The FIN is not lost, because its resend by the timer is not modelled.

The model leaves out the second connection and its competition for the slots
and the wire, control frames other than the FIN, window probes and updates,
timers and the retry limit, ABORT and moves to CLOSED, send buffer errors,
rejection by length or grammar, the scheduler's bound of two frames, and every
cycle count in the figures.

Findings
--------

.. list-table::
   :header-rows: 1

   * - Finding
     - Decision in the specification
     - Counterexample and test
   * - A replay queued ahead of the rollback of the frame whose failure caused
       it is applied while the failed copy still counts, so a number is
       applied twice until the undo op.
     - The rollback goes ahead of the replays it causes. A failed copy may
       still count until its undo op, and no message can commit on it.
     - The feed model with the rollback queued after the replays; the
       top-level test of both copies failing.
   * - A token that arrives while the advance of E is in flight is classified
       against the old E and sees the slots of committed numbers as taken, so
       a number in the new window is taken as a duplicate or as beyond the
       window.
     - The advance of E and the slots that it frees are forwarded to
       classification.
     - ``fault_no_e_forward`` in the model; a record at the new E + 511 right
       behind a good verdict in the window's unit test.
   * - A number parked on both lines is replayed twice (the second design
       review finding on parked copies).
     - A number already parked on either line is a duplicate.
     - ``fault_park_twice`` in the model; line B duplication during a pending
       line A frame in the top-level tests.
   * - A replay whose own frame is still open, applied as committed, stays
       applied when that frame fails.
     - The replay is pending on its own open frame.
     - ``fault_replay_committed`` in the model; both copies failing, B a few
       cycles after A, in the top-level tests.
   * - A queued verdict that sends its replays ahead of its rollback lets a
       replay reach the positions while the failed copy still counts.
     - The rollback goes ahead of the replays it causes.
     - ``fault_replay_first`` in the parking model.
   * - A line that parks a number it already holds a copy of replays it
       twice.
     - A number already parked on either line is a duplicate.
     - ``fault_park_own`` in the parking model.
   * - A line's verdict that waits in the deferred queue behind the other
       line's rollback and replays reaches the positions after the first
       fill of the line's next frame, when that fill follows the verdict
       closely. When both lines fail in consecutive cycles, the first
       failure's replays need as many cycles without a record as there are
       copies, so the gap from a verdict to the line's next record must
       exceed the parked copies per line.
     - A line's records wait ahead of the merge while its verdict, or the
       replays queued ahead of it, wait in the deferred queue. A verdict that
       travels with a record's fill is applied before that fill.
     - ``fault_no_interlock`` in the parking model, at a gap of 2 cycles
       between a verdict and the line's next record. Without the hold the
       order fails at gaps up to 3 cycles with two and three copies per line.
       With the hold it passes at every gap run, and ``park_short`` shows a
       record being held.
   * - The fast path keyed to MAX sends every message twice, once on the
       fast path and once as deferred data, because the bytes of a granted
       message stay in [MAX, NXT) until its frame ends (review finding T1).
     - The transmit unit owns SCH. The fast path needs SCH at the message's
       first byte, and deferred data is [SCH, NXT).
     - ``fault_tcp_fast_path_max`` in the TCP send model; ``t1_fast_path``
       and ``b2b_tx`` in the top-level tests.
   * - Without the free word, a message that ends in the word holding UNA
       overwrites an unacknowledged unit, and the retransmission or deferred
       send of that unit carries wrong data in a good frame (review finding
       T2).
     - SPEC − UNA never exceeds the buffer less one word, and the first beat
       waits for 512 bytes plus one word.
     - ``fault_tcp_no_gap``, with UNA one unit into a word; ``t2_wrap``.
   * - A FIN sent at NXT once MAX reaches it, with the message unit still
       taking messages, is followed by a commit (review finding T3).
     - CLOSE stops the message unit, which answers with the final NXT, and
       the FIN carries that NXT.
     - ``fault_tcp_fin_no_stop``; ``t3_close_race``.
   * - A stretching frame that ends with the error flag and leaves SCH at its
       end puts SCH above SPEC once its message is aborted.
     - A frame that ends with the error flag sets SCH back to its first
       sequence number.
     - ``fault_tcp_error_keeps_sch``; ``figures``, which reaches
       ``stretch_abort`` and ``sch_back_abort``.
   * - A held message granted the fast path and aborted before its frame
       starts leaves SCH above SPEC. A later message at that sequence number
       is refused the fast path, and its first units are never handed to a
       frame. The specification freed the slot but did not say that SCH
       moves back.
     - When a granted message is aborted or rejected before its frame
       starts, its slot is freed and SCH is set back to the message's first
       sequence number.
     - ``fault_tcp_drop_keeps_sch``; ``endings`` and ``figures``, which reach
       ``sch_back_abort``.
