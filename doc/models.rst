Protocol models
===============

The ordering and replay rules of the two-line feed are checked in three Murphi
models under ``model/``. ``make model`` runs all three and five copies with
deliberate faults, outside continuous integration. Each copy must give a
counterexample, and a copy that the fault's edit leaves unchanged fails the
run.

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

The output stage is modelled as designed. A verdict goes straight to the
positions when nothing waits, and its first replay is read out at once.
Otherwise the verdict enters the deferred queue together with its replays. The
head of the queue sends its verdict first and then its replays, one at a time.
In a record's cycle a waiting verdict travels with the record's fill, which
the positions apply after the verdict, and a waiting replay holds back.

Each line sends up to three frames of one or two consecutive numbers, starting
at any number, and every frame ends with a good or a failed verdict. The line
timing is the one of the frame format, less one cycle that the merge can delay
a token.

.. list-table::
   :header-rows: 1

   * - Interval in the merge slot
     - Cycles
   * - record to the next record of the same line
     - at least 3
   * - record to the verdict of its frame
     - at least 1
   * - verdict to the first record of the line's next frame
     - at least 8

The intervals are minimums, so a property that holds with shorter intervals
also holds with these.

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
* the deferred queue never overflows, the output stage drains within 12 idle
  cycles once both lines are quiet, and a state with work left always has a
  step to take,
* at rest, a number is applied exactly when it has an intact copy, unless the
  session went stale.

The sizes are four numbers, a span of two, frames of at most two records, two
parked copies per line and a deferred queue of four entries. The run explores
1,790,882 states in about two and a half minutes with two threads.

The model leaves out the gap timer and loss declarations, session commands,
the marks and hole counts, the option lookup and the line queues of the merge.
A rollback marks its frame's fills failed at once, and the undo ops are not
modelled.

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
     - Open. The specification gives no frame spacing for the per-line order.
       The frame format gives 9 cycles at the ports, one more than the 8
       copies per line, which the model does not reach.
     - The parking model with shorter gaps. With two copies per line (three
       frames per line) the order fails at a gap of 3 cycles and holds at 4.
       With three copies (a span of three, three frames per line) it holds
       at 4. With four copies (a span of four, two frames per line) it fails
       at 4 and holds at 5.
