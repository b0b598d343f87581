Protocol models
===============

The ordering and replay rules of the two-line feed are checked in two Murphi
models under ``model/``. ``make model`` runs both and three copies with
deliberate faults, outside continuous integration.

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
