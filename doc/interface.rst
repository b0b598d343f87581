Bytownite-T2T interface specification
=====================================

Bytownite-T2T is a fill-triggered delta-hedging engine. It receives option fills
from two redundant UDP feeds (line A and line B), applies every fill to the
position of its underlying as soon as the fill's quantity has arrived, and sends
templated IOC hedge orders on one AXI4-Stream. The frame's verdict (MAC error
flag, UDP checksum, length) arrives after the fill has been applied. A good
verdict lets the held last beat of the hedge message go, and a failed verdict
rolls the fill back and aborts the message.

This page specifies what is seen at the ports and registers. It is the reference
for the testbench and for the transaction-level reference model.

Clock, reset and builds
-----------------------

The block has one clock, ``clk``, at 390.625 MHz, and one synchronous
active-low reset, ``rst_n``. There is no clock crossing inside the block, so a
reset always resets the whole block.

While ``rst_n`` is low and in the cycle in which it is first sampled high, no
port accepts a transfer: ``rxa_tready``, ``rxb_tready``, ``tx_tvalid`` and
every AXI4-Lite ready and valid output are low. Reset leaves the block in this
state:

* every register at its reset value and every counter at zero,
* every session disabled and the engine disarmed,
* no message in flight and no unstarted order,
* the option table, position array and lot table being cleared to zero words
  (``STATUS.init_busy`` is set until the clear ends, after at most 20,000
  cycles).

A reset in mid-traffic discards everything in flight. A line cannot tell
whether the reset fell inside a frame, so after reset it ignores beats until it
sees a cycle without ``tvalid`` or a beat with ``tlast`` (accepted or not,
including the cycles in which ``tready`` is still low). The next beat starts a
frame. A line whose MAC is idle for a cycle around the reset therefore loses
nothing. When a frame was cut by the reset, its remaining beats are ignored
up to its ``tlast``, unless the MAC pauses inside it, in which case the rest is
parsed as a frame and dropped by the header checks. A message that was partly sent is never completed. Because
the TCP engine is not reset with this block, the first egress beat after every
reset is a lone abort beat (``tlast`` = 1, ``tuser`` = 1), which makes the TCP
engine discard any message fragment it still holds. The TCP engine must accept
an abort beat when no message is open and discard it.

While ``init_busy`` is set, every received frame is dropped and counted
(``RX_DROP_INIT``), and queued commands wait. Register reads and writes are
served from the first cycle after reset.

Two builds ship. They have the same ports.

.. list-table::
   :header-rows: 1

   * - Build
     - ``LineBEnable``
     - ``Coalesce``
     - Behaviour
   * - default
     - 1
     - 1
     - both lines, coalescing order queue
   * - slim
     - 0
     - 0
     - line A only (``rxb_tready`` is held low and line B's inputs are ignored),
       no coalescing

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 390.625 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``rxa_tdata``, ``rxb_tdata``
     - in
     - 64
     - MAC receive data; frame byte 0 is in bits 7:0 of the first beat
   * - ``rxa_tkeep``, ``rxb_tkeep``
     - in
     - 8
     - byte enables; all ones except on the last beat, where they are
       contiguous from bit 0
   * - ``rxa_tvalid``, ``rxb_tvalid``
     - in
     - 1
     - beat valid
   * - ``rxa_tlast``, ``rxb_tlast``
     - in
     - 1
     - last beat of the frame
   * - ``rxa_tuser``, ``rxb_tuser``
     - in
     - 1
     - MAC error (bad FCS or PHY error), sampled with ``tlast``
   * - ``rxa_tready``, ``rxb_tready``
     - out
     - 1
     - low only during reset and the first cycle after it (and always low on
       line B in the slim build), so the MAC can treat the stream as
       unstoppable
   * - ``tx_tdata``
     - out
     - 64
     - order message data, message byte 0 in bits 7:0 of the first beat
   * - ``tx_tkeep``
     - out
     - 8
     - byte enables, partial only on the last beat
   * - ``tx_tvalid``, ``tx_tready``
     - out, in
     - 1
     - AXI4-Stream handshake; the TCP engine may hold ``tready`` low at any time
   * - ``tx_tlast``
     - out
     - 1
     - last beat of a message, or an abort beat
   * - ``tx_tuser``
     - out
     - 1
     - abort, meaningful with ``tlast``
   * - ``s_axil_*``
     - 
     - 12-bit address, 32-bit data
     - AXI4-Lite slave, every channel, ``wstrb`` ignored (every write writes
       the full word)
   * - ``irq``
     - out
     - 1
     - high while the event queue is not empty

Receive path
------------

Frame format
~~~~~~~~~~~~

A frame is Ethernet II with at most one 802.1Q tag, IPv4 and UDP. The MAC strips
the FCS. All multi-byte fields are big-endian. The feed payload starts with a
16-byte header followed by 1 to 8 records of 32 bytes.

.. list-table::
   :header-rows: 1

   * - Field
     - Bytes
     - Rule
   * - destination and source MAC
     - Ethernet 0 to 11
     - not checked
   * - EtherType
     - Ethernet 12 to 13
     - 0x0800, or 0x8100 followed by a 4-byte tag whose EtherType is 0x0800
   * - IPv4 version and IHL
     - IP 0
     - 0x45
   * - IPv4 total length
     - IP 2 to 3
     - equal to 20 + UDP length
   * - flags and fragment offset
     - IP 6 to 7
     - MF clear and offset zero (DF is ignored)
   * - protocol
     - IP 9
     - 17
   * - header checksum
     - IP 10 to 11
     - the ones' complement sum of the 20 header bytes is 0xFFFF
   * - destination address
     - IP 16 to 19
     - matched with the UDP destination port, see below
   * - UDP destination port
     - UDP 2 to 3
     - matched with the destination address
   * - UDP length
     - UDP 4 to 5
     - 8 + 16 + 32 × record count
   * - UDP checksum
     - UDP 6 to 7
     - zero means not checked; otherwise checked over the pseudo-header and
       the whole UDP datagram at the end of the frame
   * - session id
     - feed 0 to 3
     - equal to the matched slot's ``SESSION_ID``
   * - first sequence number
     - feed 4 to 11
     - 64-bit, record i carries first + i
   * - record count
     - feed 12 to 13
     - 1 to 8
   * - reserved
     - feed 14 to 15
     - ignored
   * - option id
     - record 0 to 3
     - below 16,384
   * - side
     - record 4
     - 0 bought, 1 sold
   * - reserved
     - record 5 to 7
     - ignored
   * - quantity
     - record 8 to 11
     - 1 to 524,287
   * - rest of the record
     - record 12 to 31
     - ignored

Records start at frame byte 58 without a tag and 62 with one. A frame is
matched to session slot s when its IPv4 destination address equals
``LINE_IP[L][s]`` and its UDP destination port equals ``LINE_PORT[L][s]`` for
the receiving line L, and that port is not zero. When several slots match, the
lowest slot wins.

Header faults
~~~~~~~~~~~~~

A fault in the Ethernet, IPv4, UDP or feed header is known before the first
record completes. The frame is dropped without any token and one counter of its
line is incremented.

.. list-table::
   :header-rows: 1

   * - Counter
     - Cause
   * - ``RX_DROP_ETH``
     - EtherType not IPv4 (after at most one tag)
   * - ``RX_DROP_IP_HDR``
     - version, IHL, fragment or protocol
   * - ``RX_DROP_IP_CSUM``
     - IPv4 header checksum
   * - ``RX_DROP_NO_MATCH``
     - no slot matches the address and port
   * - ``RX_DROP_FEED_HDR``
     - session id, record count, or a UDP or IPv4 length that disagrees with
       the record count
   * - ``RX_DROP_SHORT``
     - the frame ended before its first record completed
   * - ``RX_DROP_INIT``
     - received while ``init_busy`` was set

When several faults are present, the first one in frame byte order is counted.

Records and verdicts
~~~~~~~~~~~~~~~~~~~~

Every record of an accepted frame is issued to the sequence window when its
quantity has completed, before the frame has ended. ``RX_RECORDS`` counts them.
At the end of the frame, one verdict is issued for the frame. ``RX_FRAMES``
counts frames that issued at least one record. The verdict fails when any of
these holds, and the first matching row's counter is incremented:

.. list-table::
   :header-rows: 1

   * - Counter
     - Cause
   * - ``RX_VRD_MAC_ERR``
     - ``tuser`` set on the last beat
   * - ``RX_VRD_LEN``
     - the frame ended before or after the end given by the IPv4 total length
   * - ``RX_VRD_UDP_CSUM``
     - a non-zero UDP checksum that does not verify

A frame that ends early issues its verdict when it ends. Records whose quantity
did not complete are never issued, and neither is a record whose quantity
completes in the frame's last beat, because such a frame always fails the
length check (when that record would have been the frame's first, the frame
counts as ``RX_DROP_SHORT``). A header field is checked once it has fully
arrived, so a frame cut before a faulty field counts as ``RX_DROP_SHORT``. The
reserved flag of the IPv4 header is ignored like DF.

A record whose option id is 16,384 or more, whose side is above 1, or whose
quantity is zero or above 524,287 still consumes its sequence number in the
window. It contributes nothing to any position and raises a
``RECORD_REJECTED`` event.

Sequence window
---------------

Records and verdicts of both lines pass through one merge. A record enters the
merge 2 cycles after the MAC beat that completes its quantity, and a verdict 2
cycles after the frame's ``tlast`` beat. When both lines present a token in the
same cycle, line A's goes first and line B's follows one cycle later. Session
commands from the host and the gap timer's loss declarations enter the merge
in cycles with no token. Every outcome below depends only on this merge order,
and each token gets the result it would get if tokens were handled one at a
time.

Session state
~~~~~~~~~~~~~

Each of the 8 sessions has a state (``DISABLED``, ``LIVE``, ``GAP``, ``STALE``)
and, once enabled, a commit point E. Every number below E has been applied and
verdicted, or declared lost. A 512-slot bitmap records which of the numbers
E to E + 511 have been seen (accepted and not rolled back). The highest number
accepted in a frame with a good verdict is the committed mark H. The highest
number accepted in a line's open frame is that line's provisional mark.

The host enables a session with its first expected number, which becomes E
(``SESSION_ENABLE``). ``SESSION_RESYNC`` does the same on a session in any
state (as does ``SESSION_ENABLE`` on an enabled session), and
``SESSION_DISABLE`` disables it. Session commands raise no gap events. A record of a disabled session is
dropped and counted (``WIN_DISABLED``). A session command clears the session's
bitmap, marks and parked copies. It also forgets a record beyond the window in
an open frame of the session, which releases the inhibit held for that record,
and the frame's good verdict no longer makes the session stale. Records of that
frame that arrive after the command are classified against the new commit
point. Fills that were already issued, and replays
already decided, keep their verdict handling in the positions (commit or roll
back), but the window no longer tracks them.

Each line has at most one open frame, the frame whose records have been issued
and whose verdict has not. Its pending set is the accepted numbers of that
frame. Each line also has up to 8 parked copies. A parked copy is a record that
arrived while its number was pending on the other line. It keeps the record's
fields for a replay, and its own frame is the frame in which it arrived.

Classification
~~~~~~~~~~~~~~

A record with number s on line L is classified against its session in merge
order.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - s below E, or s seen and not pending on either line, or s already
       parked on either line, or s pending on line L
     - duplicate, dropped, ``WIN_DUPLICATE``
   * - s pending on the other line and not parked
     - parked on line L, ``WIN_PARKED``; when line L's parked copies are all in
       use, dropped as a duplicate
   * - s not seen and s < E + 512
     - accepted, ``WIN_ACCEPTED``, and issued as a fill pending on line L's
       frame
   * - s ≥ E + 512
     - beyond the window, dropped, see below

A record beyond the window inhibits hedging while its frame is open. When that
frame's verdict is good, the session becomes ``STALE`` (``STALE`` event,
``WIN_STALE``), and stays so until the host resyncs or disables it. A stale
session raises no further ``STALE`` or gap events and runs no gap timer. When the
frame fails, the record is forgotten. A corrupted sequence number in a failed
frame therefore never makes a session stale.

A span of exactly 512 numbers (E to E + 511) is covered. A line that loses
E to E + 511 and then delivers E + 512 makes the session stale.

Verdicts
~~~~~~~~

On a good verdict of line L's frame, its accepted numbers become committed,
parked copies of them on the other line are discarded, and E advances over
every committed number. H becomes the higher of H and the frame's highest
accepted number.

On a failed verdict of line L's frame, its fills are rolled back in the
positions, and their numbers become unseen again, except where the other line
holds a parked copy. Such a copy is replayed as a new fill with a fresh option
lookup. The replay is pending on the other line's open frame when that copy's
own frame is still open, and committed when that frame's verdict has already
passed (good). A parked copy whose own frame fails is discarded. A copy parked
on line L stays parked after the good verdict of its own frame, and it still
stays parked when a later frame of line L fails.

A committed replay raises H to its number when that is higher, and E advances
over it at once, so a failed verdict can move E. A replay that is pending on
the other line's frame raises that line's provisional mark. The failed verdict
reopens a hole when a number of its frame that no replay keeps lies below H as
H stood before the verdict.

A replay is a fill like an accepted record. It is looked up again, so it uses
the option entry as it stands then, and a rejected replay raises its own
``RECORD_REJECTED`` event with the line of the copy. ``WIN_REPLAYED`` counts
each replay when it is issued to the positions, and ``WIN_ACCEPTED`` does not
count replays. The replays of one failed verdict follow its rollback, one in
each cycle in which no record holds the merge slot. A copy keeps its place
among its line's 8 until its replay has been issued.

A verdict never waits for a free cycle. In a cycle in which a record holds
the merge slot, the verdict travels with that record's fill, or goes alone
when the record is not accepted. Only replays wait for cycles without a
record. The resulting order at the positions is given under Op order.

A verdict that follows replays of an earlier failed verdict waits behind them.
While a verdict of line L, or the replays queued ahead of it, has not reached
the positions, line L's records are held ahead of the merge, so a frame's
records never pass the verdict of the line's previous frame at any spacing.
A verdict that the held record would carry with its fill does not hold it.
Line L's verdict tokens are not held, but they stay behind the line's held
records. The other line's tokens, session commands and loss declarations use
the merge meanwhile, so they can go ahead of a held record. Each line queues up to 8 tokens ahead of the merge, which is
more than a hold can gather, so no token is ever dropped.

At the ports' timing a record is held for at most one cycle, and only in one
corner: a line's verdict waits one merge slot behind the other line's rollback
with 8 replays, and both lines' next records arrive at the minimum spacing of
the frame format. A hold adds its cycles to the record's hedge latency and to
the release of the inhibit that the record causes.

A number is never applied twice. A number with at least one intact copy is
applied exactly once, unless the gap timer declared it lost first, and a number
with no intact copy is not applied once its frames have been verdicted.

The advance of E after a good verdict, and the bitmap slots that it frees, are
seen by the next token, so a record numbered just below the new E + 512 that
arrives right behind the verdict is accepted and not taken as beyond the
window.

Gaps and the hedge inhibit
~~~~~~~~~~~~~~~~~~~~~~~~~~

A session is in ``GAP`` while some number from E up to the higher of H and the
provisional marks is unseen. A ``GAP_OPEN`` event is raised when a session
enters ``GAP`` and ``GAP_CLOSE`` when it leaves it.

The global hedge inhibit is asserted while any enabled session is in ``GAP``
or ``STALE``, or has a record beyond the window in an open frame. The inhibit
stops orders from starting. Fills, coalescing and messages already started go
on.

When the record that fills a session's last hole arrives, the inhibit clears at
most 4 cycles after the MAC beat that completed that record's quantity (unless
another session still holds it). An order held by the gap that is at the head of
the queue when the inhibit clears then starts, and its first egress beat has
``tvalid`` at most 6 cycles after that MAC beat, when the egress is idle. Each
withdrawn order ahead of it (in the slim build, each voided one) delays its
start by one cycle, and the read of its own order word as it moves up to the
head adds one more. The inhibit never clears while a hole remains.

The gap timer (``GAP_TIMER``, in cycles, zero meaning that it never expires)
starts when a session has an unseen number below H. It latches H as its mark
when it starts. When it expires, every unseen number from E up to the mark is
declared lost (one ``LOST`` event with the first lost number and the count,
``WIN_LOST``), E advances past them, and the timer restarts with a new mark if
holes below H remain. A failed verdict that reopens a hole restarts the timer
with a full period. Later copies of lost numbers are dropped as duplicates.
A record that fills one of those holes is therefore accepted when it reaches
the merge ahead of the declaration, and dropped as a duplicate when it
follows it. The declaration covers only the numbers that are still unseen
when it enters the merge.

A declaration waits for a merge cycle with neither a token nor a session
command. When several sessions have a declaration due, the lowest session goes
first and each of the others takes a later free cycle. A declaration never
enters the merge in the cycle right after another declaration, or right after
a verdict of its own session. A session command on a session whose declaration
is still waiting withdraws it, and no ``LOST`` event is raised.

A ``GAP_TIMER`` write applies to timers that start or restart after it, and a
running timer completes the count it started with. Writing zero stops every
running timer without a declaration. When a non-zero value is written again,
the timer of every session with an unseen number below H starts at once, with
the current H as its mark.

Option table
------------

The option table holds 16,384 entries, each a valid bit, an underlying index
(0 to 1,023) and hedge units per contract (signed Q16.16: delta times the
option multiplier over the hedge instrument's multiplier). The valid bit and
the underlying index form one SECDED code word, and the units another.

Every accepted record is looked up. A record whose entry is invalid is rejected
(``RECORD_REJECTED``, reason 4). A single-bit error in either code word is
corrected, counted (``ECC_OPT_CORR``) and written back when the table port is
next idle, unless the host has written that entry since. A double-bit error in
the units word rejects the record (reason 5) and freezes the underlying from
the intact index (``FROZEN`` reason 5). A double-bit error in the index word
rejects the record (reason 6), raises ``OPT_INDEX_LOST`` with the option id
(ahead of the ``RECORD_REJECTED``), sets ``STATUS.opt_index_lost`` and inhibits
all hedging until the host clears that bit. A double-bit error in either word
counts ``ECC_OPT_UNCORR`` and stays in the table until the host rewrites the
entry. The host must rewrite the entry and adjust the position before it clears
the bit.

An uncorrectable index word gives reason 6 whatever the units word holds. An
invalid entry gives reason 4 even when its units word is uncorrectable, and
then nothing is frozen.

``ECC_OPT_CORR`` and ``ECC_OPT_UNCORR`` count reads, not records. Every read
of the table that meets an error adds one: the lookup made for every record
that the window takes from a line, also one that is then parked or dropped as
a duplicate, the lookup of a replay, a host read and a scrubber read. A word
with a single-bit error in one code word and a double-bit error in the other
adds one to each counter.

Host writes (``OPT_WRITE``) are atomic. A host write and a lookup of the same
entry meet at the table port, where the lookup wins the cycle. The order between
a host write and a record that meet there is free, but the record always uses
the old or the new entry whole.

The scrubber reads one entry every ``SCRUB_INTERVAL`` cycles (zero turns it
off) in cycles in which the port is idle, walking the table in address order.
It corrects single-bit errors as above. It counts double-bit errors but leaves
them to the lookup that meets them.

The table holds one corrected word at a time for its write-back. The scrubber
does not read while that word waits, so the write-back always goes first. A
single-bit error that a lookup meets while the word waits is corrected for that
lookup but not written back, and the next read of the entry meets it again.

A ``SCRUB_INTERVAL`` write takes effect at once. The scrubber counts the cycles
since its last read, up to the interval, and reads when the count reaches the
interval in force, so a smaller value can make the next read due at once. The
walk goes on from the entry where it stopped.

Positions
---------

Each of the 1,024 underlyings has a residual R (signed Q48.16, 64 bits), a net
hedge N (signed, whole units, 48 bits) and a frozen flag. Every change to an
underlying is an op, and ops are applied one per cycle in a fixed order.

Sign convention
~~~~~~~~~~~~~~~

A positive residual is long delta and is hedged by a sale. The contribution of
a fill is c = q × u for a bought option and −q × u for a sold one, where q is
the quantity and u the option's hedge units (Q16.16), so c is Q36.16 and exact.
An order has signed units v: positive for a sale and negative for a buy.

.. list-table::
   :header-rows: 1

   * - Op
     - Source
     - Effect
   * - fill
     - accepted record or replay with a valid entry
     - R += c
   * - undo
     - failed verdict, one per rolled-back fill
     - R −= c
   * - start
     - an order starts
     - none (a new decision)
   * - commit
     - the message's last beat was accepted
     - R −= v × 2^16, N += v
   * - abort
     - an abort beat was accepted
     - none (a new decision)
   * - adjust
     - host, ``ADJUST``
     - R += a (a is Q48.16)
   * - IOC remainder
     - host, ``IOC_REMAINDER``
     - R += w × 2^16, N −= w (w is the unfilled part, signed like v)
   * - position write, read
     - host
     - R and N written or read
   * - lot write, read
     - host
     - lot entry written (after its checks) or read
   * - unfreeze
     - host
     - frozen flag cleared
   * - evaluate
     - host, or arm (every underlying)
     - none (a new decision)

Therefore R + (sum of committed v) − (sum of adjustments and IOC remainders) ×
2^16 equals the sum of c over intact fills, at all times, for every underlying
that was not written by the host.

An op whose result would overflow R (64-bit signed) or N (48-bit signed) is not
applied. The underlying is frozen (``FROZEN`` reason 3 or 4). A pending fill
that was not applied keeps its undo entry, so a later rollback subtracts its
contribution from the frozen position, which the host restores before it
unfreezes the underlying. When one op meets several faults, one ``FROZEN``
event is raised, with the first reason in this order: position uncorrectable,
residual overflow, net hedge overflow, option units uncorrectable.

A fill is applied to a frozen underlying as usual. A frozen underlying gets no
order until the host unfreezes it.

A single-bit error in a position entry is corrected, counted
(``ECC_POS_CORR``) and written back by the op. A position write or a clear
replaces the word without checking it. A double-bit error freezes the
underlying, rewrites the entry as zero (R = 0, N = 0), raises ``FROZEN``
reason 1 and counts ``ECC_POS_UNCORR``. The host must restore the entry with
``POS_WRITE`` and then unfreeze it.

Rollback
~~~~~~~~

Every fill pending on an open frame is recorded in the undo log, a pool of 16
entries per line. When the frame's verdict is good the entries are released.
When it fails, one undo op per entry subtracts exactly the fill's contribution,
in a few tens of cycles. A frame has at most 8 pending fills, and the entries
of a failed frame are released within 64 cycles after its verdict, before the
line's next frame can fill its own 8 entries, so the pool never overflows.

Undo ops are issued lowest undo-log entry first, and line A's entries come
before line B's. A failure on line A therefore goes ahead of the undo ops that
line B still owes, and the order of undo ops between the lines is free. Fills,
commits, aborts and starts can fall between two undo ops. An entry stays in
the dependency set of new messages until its undo op's decision has reached
the order queue, so a message of the same underlying that starts between two
of its undo ops is aborted.

Op order
~~~~~~~~

When several ops want the same cycle, the order is: fill (live or replayed),
commit or abort, start, undo, host op. The window sends
replays only in cycles without a live fill, so fills have a fixed latency and
are never delayed. The window's replays and verdict actions reach the
positions in the order in which the window decided them. A failed frame's
rollback goes ahead of the replays that its failure causes, so a replayed fill
is never applied before the failed copy is marked failed, and a frame's own
verdict never overtakes a replay that is pending on it. A line's verdict
reaches the positions before the first fill of that line's next frame, because
the undo log releases or fails every pending entry of the line on a verdict.
The window holds the line's records to keep this order (see Verdicts). A
verdict can travel with a fill, and is then applied before that fill. A live
fill may pass replays that wait for a free cycle, and a verdict of the other
line queued behind them, since each line has its own undo entries. Between a
rollback and
its undo ops, a position can hold both the failed copy and its replay. No
message can commit on that state, because the failed entry is in the
dependency set of every message that was started while it was pending or
failed. Every op, including reads, produces one hedge decision
for its underlying from the state after the op.

Lot table and hedge decisions
-----------------------------

Each underlying has a lot entry.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - lot
     - 16
     - lot size in units, 1 to 65,535 (0 means not configured: no orders)
   * - recip
     - 33
     - floor(2^32 / lot), written by the host
   * - mode
     - 2
     - 0 round toward zero, 1 to nearest (half a lot away from zero), 2 away
       from zero
   * - band
     - 32
     - units; no order while the effective residual is below it
   * - order cap
     - 16
     - lots per order
   * - position cap
     - 32
     - units, limit on the magnitude of the net hedge plus the order in flight
       plus the new order
   * - instrument
     - 32
     - code written into the message

A lot write is rejected with a ``LOT_REJECTED`` event and a rejected command
result when lot is zero (reason 1), when lot × recip > 2^32 or
lot × (recip + 1) ≤ 2^32 (reason 2), when mode is 3 (reason 4), or when the
band could make orders alternate (reason 3): band × 2 ≤ lot under round to
nearest, or band < lot under round away from zero. A rejected write changes
nothing.

A single-bit error in a lot entry is corrected, counted (``ECC_LOT_CORR``) and
written back in a cycle in which the table is idle. Up to 4 entries can wait
for their write-back, and reads in the meantime take the corrected word. A
correction that finds all 4 places taken is not written back, and the next
read meets the error again. A ``LOT_WRITE`` of the same entry always wins over
its write-back: a write-back still waiting is dropped, and a correction whose
read came before the write is not kept. A double-bit error freezes the
underlying, rewrites the entry as zero, raises ``FROZEN`` reason 2 and counts
``ECC_LOT_UNCORR``. A ``LOT_WRITE`` wins over that zero word in the same way.

Decision
~~~~~~~~

The decision for an underlying uses its state after the op: R, N, the frozen
flag, the lot entry, and the in-flight units I (the signed units of the message
in flight when it is for this underlying, else zero). The order is:

1. R_eff = R − I × 2^16. No order when the underlying is frozen or lot is zero.
2. A = \|R_eff\| and the side is a sale when R_eff > 0, else a buy. Let σ be +1
   for a sale and −1 for a buy.
3. No order when A < band × 2^16. A residual exactly at the band is hedged.
4. D = floor(A / 2^16) and f = A mod 2^16. When D ≥ lot × 65,536, D is set to
   lot × 65,536 and f to zero.
5. q0 = floor(D / lot) and r = D − q0 × lot.
6. The lots q are q0 when rounding toward zero; q0 + 1 when rounding to nearest
   and 2 × (r × 2^16 + f) ≥ lot × 2^16; q0 + 1 when rounding away from zero and
   r or f is non-zero; else q0.
7. The headroom P = position cap − σ × (N + I). The cap limit k_cap is zero when
   P ≤ 0, else floor(min(P, lot × 65,536) / lot).
8. k = min(q, order cap, k_cap). No order when k is zero. Otherwise the order
   is side σ, k lots, quantity k × lot units and signed units v = σ × k × lot.

Orders
------

An order starts when the engine is armed, no inhibit is asserted, no message is
in flight, the previous message's commit or abort op has been applied, its
underlying is not waiting for an abort op's decision, and no other order is
ahead of it. Orders start in the order in which their underlyings were first
queued, except after a queue word is lost (see Errors in the queue).

Default build (coalescing)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each underlying has at most one unstarted order. Every decision for that
underlying replaces it, and a decision of no order withdraws it. An underlying
keeps its place in the queue while its order is replaced. When a withdrawn
order comes back before its old place has reached the head of the queue, it
may keep that place or go to the tail, so the start order between it and the
orders queued after it is free.

Decisions that were taken before an order started still count the old in-flight
units, so decisions for the started underlying that were taken before its start
are discarded. The start op guarantees a fresh decision. From an abort beat
until the abort op's own decision, decisions for that underlying are discarded
and it does not start.

Slim build
~~~~~~~~~~

An unstarted order keeps the quantity with which it was queued, and later
decisions for its underlying are ignored until its message commits or aborts.
An undo or an abort on that underlying voids the unstarted order, and when its
turn comes an evaluation is issued instead of a start (as a start op with no
units, which no host command waits for).

A decision that reaches the queue while the engine is disarmed is discarded,
so nothing is queued from reset or a kill until the next ``ARM``. The
evaluations of ``ARM`` then decide every underlying afresh, and no order is
built from a position as it stood while the engine was disarmed.

Kill and arm
~~~~~~~~~~~~

``KILL`` is executed when its doorbell write is accepted, ahead of queued
commands. The message in flight is aborted with its next beat, unstarted orders
are dropped, the engine is disarmed, and every ``ARM`` still queued is
discarded. A message whose last beat is already presented on the egress
(``tvalid`` with ``tlast`` and ``tuser`` low) cannot be aborted, because the
beat must stay stable until it is accepted, and it commits.

A started order whose first beat has not been presented in the cycle in
which the kill acts, as when it started in the cycle before, sends a lone abort
beat in place of its message. A message whose first beat is presented in that
cycle is aborted with its next beat. No other order starts until the next ``ARM``.

In the default build, the decisions of ops issued before the kill that reach
the order queue after it are taken like any other decision. The order that
such a decision queues waits for the next ``ARM``, and every later decision for
its underlying replaces it. In the slim build these decisions are discarded
until the next ``ARM`` has armed the engine. A decision that reaches the queue
in the cycle of the kill is discarded in both builds. One that reaches it after
the next ``ARM`` has armed the engine is taken in both builds, even when its op
was issued before the kill.

``ARM`` is queued like other commands. When executed it arms the engine and
then evaluates every underlying, 0 to 1,023, as host ops. It completes when
the last evaluation has been issued, and it is rejected when ``TPL_LENGTH`` is
below 9. A kill during an ``ARM`` stops its remaining evaluations.

Errors in the queue
~~~~~~~~~~~~~~~~~~~

Unstarted orders and the queue of underlyings are stored with single-error
correction and double-error detection. A single-bit error in either is
corrected and counted (``ECC_ORD_CORR``).

An uncorrectable order word is counted (``ECC_ORD_UNCORR``) and drops that
order when its underlying reaches the head of the queue. No start is issued
for it. In the default build the next decision for the underlying queues it
again. In the slim build an evaluation is issued in its place, as for a voided
order.

An uncorrectable word in the queue of underlyings is counted
(``ECC_ORD_UNCORR``) and raises a ``QUEUE_REBUILD`` event. The queue is then
rebuilt. The underlying at its head keeps its place, and every other
underlying with an unstarted order (in the slim build also one with a voided
order) is queued again behind it in ascending index order. The rebuild sweeps
the 1,024 underlyings in index order, one in each cycle except those in which
a decision queues an underlying below the sweep point. Such a decision queues
an underlying that was not queued, so the rebuild ends within 2,048 cycles
plus one cycle for each underlying that leaves the head of the queue while it
runs, and within 1,024 cycles when no decision queues an underlying below the
sweep point. An underlying that is queued for the first time while the sweep
runs may start before or after those that are queued again, and a further
uncorrectable word during the sweep starts the rebuild over. A kill ends the
rebuild, since it drops every unstarted order.

Order messages
--------------

A message is the template (``TEMPLATE``, ``TPL_LENGTH`` bytes, 9 to 128) with
four fields written over it at their configured byte offsets. Fields are
written in this order, so a later one wins where they overlap: side (1 byte,
``SIDE_CODES`` buy or sell byte), quantity (4 bytes, k × lot), client order id
(4 bytes), instrument (4 bytes). Each field has an enable and a byte order bit
(big-endian when clear). Bytes of a field beyond ``TPL_LENGTH`` are not sent.

Message byte i is in ``tdata[8 × (i mod 8) +: 8]`` of beat floor(i / 8). Every
beat has ``tkeep`` all ones except the last, whose ``tkeep`` has its low
``TPL_LENGTH`` mod 8 bits set (all ones when that is zero). ``tuser`` is low on
every beat of a message.

The first beat is presented one cycle after the order starts. The beats before
the last follow as the TCP engine accepts them. The last beat is held until
every fill of the message's underlying that was pending or failed when the
order started has a good verdict. When one of them fails, or on a kill, the
message is aborted with its next beat: a beat with ``tlast`` = 1, ``tuser`` = 1,
``tkeep`` = 0x01 and ``tdata`` = 0, which the TCP engine treats as the end of
a discarded message. A beat already presented is held stable until accepted.

Client order ids come from ``CLORDID``. Every message carries the current value,
which advances by one (modulo 2^32) only when a message commits. An aborted
message's id is therefore reused by the next message, and committed ids are
contiguous.

When the last beat is accepted, the message commits: a commit op is issued, a
``MSG_COMMIT`` event is raised and ``PIPE_COMMITTED`` is counted. When an abort
beat is accepted, an abort op is issued, ``MSG_ABORT`` is raised and
``PIPE_ABORTED`` is counted.

The reason given with ``MSG_ABORT`` is the first cause met. A dependency
failure and a kill met in the same cycle give reason 1, and a kill that comes
once the abort beat is presented leaves the reason as it is.

Latency
~~~~~~~

Cycle 0 is the MAC beat that completes a record's quantity. When the engine is
armed, no inhibit is asserted, no other message is on the egress from cycle 0
until the hedge's first beat, and no other order is queued, the first beat of
the hedge message has ``tvalid`` at most 20 cycles after cycle 0.

Host port
---------

The host port is an AXI4-Lite slave with one outstanding read and one
outstanding write. A write needs both its address and its data, which may
arrive in either order or together. ``wstrb`` is ignored. An access to an
unmapped address, a write to a read-only register, or a write refused by the
rules below returns SLVERR (and reads return zero). A read and a write may be
served in the same cycle, and the order between them is free.

A write is applied in the first cycle in which both its address and its data
have been accepted and no earlier write response is waiting, which is at the
earliest the cycle after the later of the two handshakes. ``BVALID`` rises in
the cycle after the write is applied. A doorbell, ``KILL`` included, acts in
the cycle in which its write is applied.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x42545701
     - block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - bit 0 line B present, bit 1 coalescing
   * - 0x008
     - ``STATUS``
     - RO
     - 0x1
     - bit 0 ``init_busy``, 1 ``armed``, 2 ``inhibit`` (any cause), 3
       ``gap_inhibit``, 4 ``evq_overflow`` (sticky), 5 ``opt_index_lost``
       (sticky), 6 ``msg_in_flight``, 7 ``cmdq_full``
   * - 0x00C
     - ``STATUS_CLEAR``
     - W1C
     - 
     - writing 1 to bit 4 or 5 clears that sticky bit
   * - 0x010
     - ``GAP_TIMER``
     - RW
     - 0
     - gap timer period in cycles, 0 never expires
   * - 0x014
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - bits 15:0, cycles between scrub reads, 0 off
   * - 0x018
     - ``CLORDID``
     - RW
     - 0
     - next client order id
   * - 0x01C
     - ``SIDE_CODES``
     - RW
     - 0
     - bits 7:0 buy byte, 15:8 sell byte
   * - 0x020
     - ``TPL_LENGTH``
     - RW
     - 0
     - bits 7:0, message length in bytes, 9 to 128
   * - 0x024
     - ``FIELD_SIDE``
     - RW
     - 0
     - bits 6:0 offset, bit 8 little-endian, bit 31 enable
   * - 0x028
     - ``FIELD_QTY``
     - RW
     - 0
     - as ``FIELD_SIDE``
   * - 0x02C
     - ``FIELD_CLORDID``
     - RW
     - 0
     - as ``FIELD_SIDE``
   * - 0x030
     - ``FIELD_INSTRUMENT``
     - RW
     - 0
     - as ``FIELD_SIDE``
   * - 0x034
     - ``SESSION_STATE``
     - RO
     - 0
     - 2 bits per session, session s in bits 2s+1:2s: 0 disabled, 1 live,
       2 gap, 3 stale
   * - 0x040 + 4i
     - ``CMD_ARG0`` to ``CMD_ARG7``
     - RW
     - 0
     - command arguments
   * - 0x060
     - ``CMD_OP``
     - WO
     - 
     - doorbell: bits 7:0 op code; queues the op with the current arguments
   * - 0x064
     - ``CMD_PENDING``
     - RO
     - 0
     - commands queued or executing
   * - 0x068
     - ``CMD_DONE``
     - RO
     - 0
     - commands completed, modulo 2^32
   * - 0x06C
     - ``CMD_RESULT``
     - RO
     - 0
     - result of the last completed command: 0 done, 1 rejected
   * - 0x070 + 4i
     - ``RESULT0`` to ``RESULT7``
     - RO
     - 0
     - data of the last completed read command
   * - 0x090
     - ``EVQ_COUNT``
     - RO
     - 0
     - events in the queue
   * - 0x094 + 4i
     - ``EVQ_W0`` to ``EVQ_W3``
     - RO
     - 0
     - the oldest event, zero when the queue is empty
   * - 0x0A4
     - ``EVQ_POP``
     - WO
     - 
     - removes the oldest event
   * - 0x100 + 0x40L + 8s
     - ``LINE_IP[L][s]``
     - RW
     - 0
     - IPv4 destination address of session slot s on line L
   * - 0x104 + 0x40L + 8s
     - ``LINE_PORT[L][s]``
     - RW
     - 0
     - bits 15:0, UDP destination port
   * - 0x180 + 4s
     - ``SESSION_ID[s]``
     - RW
     - 0
     - session id of slot s
   * - 0x200 + 4i
     - counters
     - RO
     - 0
     - see below
   * - 0x400 + 4j
     - ``TEMPLATE[j]``
     - RW
     - 0
     - message bytes 4j to 4j + 3, byte 4j in bits 7:0

Reads of the write-only registers return zero with OKAY, and an access whose
address is not a multiple of 4 returns SLVERR. A ``TPL_LENGTH`` write checks
the whole word, so a value above 255 is refused. ``EVQ_POP`` on an empty queue
does nothing.

``CLORDID``, ``SIDE_CODES``, ``TPL_LENGTH``, the four field registers and the
template can be written only while the engine is disarmed and no message is in
flight. Other writes to them return SLVERR and change nothing. A ``TPL_LENGTH``
write outside 9 to 128 returns SLVERR. The receive and session registers take
effect at the next frame start, and the host should change a slot only while
its session is disabled.

A read returns the whole register as it stood before any update made in the
cycle in which the read is served, and never mixes bits of two values. This
holds for the counters, ``STATUS``, ``SESSION_STATE``, ``EVQ_COUNT`` and the
command registers alike. ``CMD_DONE``, ``CMD_RESULT`` and the result registers
are written in one cycle, so results read after ``CMD_DONE`` has shown a
command's completion belong to that command or to a later one.

A ``STATUS_CLEAR`` write in the cycle in which a new event queue overflow or
index loss sets the same bit leaves that bit set.

Counters
~~~~~~~~

Counters are 32 bits wide and wrap. Their offsets are 0x200 + 4i.

.. list-table::
   :header-rows: 1

   * - i
     - Counters
   * - 0 to 11
     - line A: ``RX_FRAMES``, ``RX_RECORDS``, ``RX_DROP_ETH``,
       ``RX_DROP_IP_HDR``, ``RX_DROP_IP_CSUM``, ``RX_DROP_NO_MATCH``,
       ``RX_DROP_FEED_HDR``, ``RX_DROP_SHORT``, ``RX_DROP_INIT``,
       ``RX_VRD_MAC_ERR``, ``RX_VRD_UDP_CSUM``, ``RX_VRD_LEN``
   * - 16 to 27
     - line B, in the same order
   * - 32 to 38
     - window: ``WIN_ACCEPTED``, ``WIN_DUPLICATE``, ``WIN_PARKED``,
       ``WIN_REPLAYED``, ``WIN_LOST`` (declarations), ``WIN_STALE``,
       ``WIN_DISABLED``
   * - 48 to 57
     - ``ECC_OPT_CORR``, ``ECC_OPT_UNCORR``, ``ECC_POS_CORR``,
       ``ECC_POS_UNCORR``, ``ECC_LOT_CORR``, ``ECC_LOT_UNCORR``,
       ``ECC_ORD_CORR``, ``ECC_ORD_UNCORR``, ``ECC_EVQ_CORR``,
       ``ECC_EVQ_UNCORR``
   * - 64 to 68
     - ``PIPE_REJECTED``, ``PIPE_UNDONE``, ``PIPE_COMMITTED``,
       ``PIPE_ABORTED``, ``PIPE_EVT_DROP``

ECC counters count detections, so an error that is met twice before it is
written back is counted twice. An option read with single-bit errors in both of
its code words counts once.

Commands
~~~~~~~~

A command is written as up to eight arguments and then an op code to
``CMD_OP``. The queue holds 8 commands. When it is full, the doorbell write is
not answered until a slot frees. Commands execute in order, and each completes
before the next starts. ``CMD_DONE`` increments when a command completes, and
``CMD_RESULT`` is written at the same time. The result registers change only
when a read command completes, and all eight are then written (those without a
result as zero). The executing command holds its queue slot until it
completes, so ``CMD_PENDING`` counts it. An unknown op code completes as
rejected. A ``KILL`` completes at once with result 0, also when the queue is
full. An ``ARM`` stopped by a kill completes as rejected, and queued arms that
a kill drops are not counted. A kill does not stop an executing command other
than ``ARM``, and other queued commands stay queued. The executing command
completes as usual and its op is applied. When it completes in the cycle of
the kill, ``CMD_DONE`` advances by two and ``CMD_RESULT`` holds that command's
result. A lot write with several faults reports the
first in the order lot, reciprocal, mode, band.

.. list-table::
   :header-rows: 1

   * - Code
     - Command
     - Arguments
     - Results
   * - 0x01
     - ``OPT_WRITE``
     - 0 option id, 1 bit 31 valid and bits 9:0 underlying, 2 units (Q16.16)
     - 
   * - 0x02
     - ``OPT_READ``
     - 0 option id
     - 0 as argument 1, 1 units, 2 bit 0 index error and bit 1 units error
   * - 0x03
     - ``LOT_WRITE``
     - 0 underlying, 1 bits 15:0 lot and 17:16 mode, 2 recip bits 31:0,
       3 recip bit 32 in bit 0, 4 band, 5 order cap, 6 position cap,
       7 instrument
     - rejected as described under the lot table
   * - 0x04
     - ``LOT_READ``
     - 0 underlying
     - 1 to 7 as arguments 1 to 7
   * - 0x05
     - ``ADJUST``
     - 0 underlying, 1 a bits 31:0, 2 a bits 63:32
     - 
   * - 0x06
     - ``IOC_REMAINDER``
     - 0 underlying, 1 w (signed)
     - 
   * - 0x07
     - ``POS_WRITE``
     - 0 underlying, 1 R bits 31:0, 2 R bits 63:32, 3 N bits 31:0, 4 N bits
       47:32 in bits 15:0
     - 
   * - 0x08
     - ``POS_READ``
     - 0 underlying
     - 0 R bits 31:0, 1 R bits 63:32, 2 N bits 31:0, 3 N bits 63:32 (sign
       extended), 4 bit 0 frozen
   * - 0x09
     - ``UNFREEZE``
     - 0 underlying
     - 
   * - 0x0A
     - ``EVALUATE``
     - 0 underlying
     - 
   * - 0x0B
     - ``SESSION_ENABLE``
     - 0 slot, 1 first number bits 31:0, 2 bits 63:32
     - 
   * - 0x0C
     - ``SESSION_DISABLE``
     - 0 slot
     - 
   * - 0x0D
     - ``SESSION_RESYNC``
     - as ``SESSION_ENABLE``
     - 
   * - 0x0E
     - ``ARM``
     - 
     - rejected when ``TPL_LENGTH`` is below 9
   * - 0x0F
     - ``KILL``
     - 
     - executed at once, counted in ``CMD_DONE`` when written

Commands on one underlying are applied in the op order above, so a host op and
a fill on the same underlying are applied one after the other and neither is
lost, but their order is free.

Events
~~~~~~

Events are four 32-bit words. Word 0 bits 31:24 hold the type. Critical events
have types below 0x10. A 64-bit number in words 1 and 2 has its bits 31:0 in
word 1.

.. list-table::
   :header-rows: 1

   * - Type
     - Event
     - Word 0 bits 23:0
     - Words 1 to 3
   * - 0x01
     - ``RECORD_REJECTED``
     - 23:20 reason, 19 line, 18:16 session, 15:0 option id bits 15:0
     - 1 and 2 the sequence number, 3 side byte in 31:24 and quantity bits
       23:0
   * - 0x02
     - ``FROZEN``
     - 23:20 reason, 9:0 underlying
     - zero
   * - 0x03
     - ``LOST``
     - 18:16 session
     - 1 and 2 the first lost number, 3 the count
   * - 0x04
     - ``STALE``
     - 18:16 session
     - 1 and 2 the number beyond the window, 3 zero
   * - 0x05
     - ``LOT_REJECTED``
     - 23:20 reason, 9:0 underlying
     - 1 lot, 2 recip bits 31:0, 3 band
   * - 0x06
     - ``OPT_INDEX_LOST``
     - 13:0 option id
     - zero
   * - 0x07
     - ``QUEUE_REBUILD``
     - zero
     - zero
   * - 0x10
     - ``GAP_OPEN``
     - 18:16 session
     - 1 and 2 the lowest unseen number, 3 zero
   * - 0x11
     - ``GAP_CLOSE``
     - 18:16 session
     - 1 and 2 the commit point E, 3 zero
   * - 0x12
     - ``MSG_COMMIT``
     - 9:0 underlying
     - 1 client order id, 2 signed units v, 3 instrument
   * - 0x13
     - ``MSG_ABORT``
     - 23:20 reason (1 dependency failed, 2 kill), 9:0 underlying
     - 1 client order id, 2 signed units v, 3 instrument

Record rejection reasons: 1 option id, 2 side, 3 quantity, 4 option invalid,
5 option units uncorrectable, 6 option index uncorrectable. Freeze reasons:
1 position uncorrectable, 2 lot uncorrectable, 3 residual overflow, 4 net hedge
overflow, 5 option units uncorrectable.

The queue holds 64 events. An informational event is accepted while fewer than
48 are queued, and is otherwise dropped and counted (``PIPE_EVT_DROP``). A
critical event is accepted while fewer than 64 are queued, so 16 entries are
kept for critical events. When even those are full, the event is lost,
``STATUS.evq_overflow`` is set and all hedging is inhibited until the host
clears that bit. Events are queued in arrival order, and events from different
units in one cycle in a fixed order (window, positions, lot table, egress, order queue). The
data path never waits for the host. A pop in the same cycle as an arriving
event takes effect after that event's admission check.

``RECORD_REJECTED`` and ``OPT_INDEX_LOST`` are position events, raised in the
cycle in which the record's fill op would be issued. ``FROZEN`` is a lot table
event, raised four cycles after the op that freezes the underlying. An
``OPT_INDEX_LOST`` is queued ahead of its ``RECORD_REJECTED``, and events of
other units can fall between the two. A ``RECORD_REJECTED`` with reason 5 is
queued ahead of its ``FROZEN``, unless it waits behind five or more earlier
position events, which only a burst of index losses can cause.

Position events wait in a buffer of 16 events, which passes one event on to the
queue in every cycle in which it holds one. The events of one record are taken
in order while they fit in the room that remains after that cycle's event has
been passed on. An event that does not fit is lost, and it sets
``STATUS.evq_overflow`` and inhibits hedging like a critical event refused by a
full queue. Because an index loss raises two events, index losses in
consecutive cycles fill the buffer by one event per cycle. The 8 replays of one
failed frame fit, together with the live fills that can fall between them, and
only a longer run of index losses can overflow it.

In front of the queue the events of each unit wait in a FIFO of 4 events, and
the queue takes one event in each cycle from these FIFOs, in arrival order. An
event that finds its unit's FIFO full is lost, and it sets
``STATUS.evq_overflow`` and inhibits hedging in the same way. An event can be
taken at the earliest in the cycle after it arrives, and a take from a full
FIFO in the cycle of an arriving event of the same unit makes room for it. A
FIFO fills only when several units raise events in the same cycles for longer
than its depth allows.

The two oldest queued events are held in flops, and an event is written to the
event queue RAM only while two or more older events are queued. Each event
read from the RAM is checked once, as it moves up to the flops. A single-bit
error is corrected and counted (``ECC_EVQ_CORR``). An uncorrectable word counts
``ECC_EVQ_UNCORR`` and keeps its place in the queue, and its words are
delivered as decoded, so the host must treat that event as unreliable. It has
no other effect.

Testbench access to the memories
--------------------------------

The macros' simulation models are the project's own. Each keeps its words in an
array named ``mem``. A RAM wrapper that maps an array onto macros names its
tiles ``g_macro.g_row[r].g_col[c].u_macro``, and a testbench flips bits with a
hierarchical write to ``mem[word][bit]``. Word w of an array is at macro
address w mod (tile depth) in row w / (tile depth), and column c holds the code
word's bits from c × (tile width) upward. Arrays of at most 4,096 bits are
kept in flops (``g_flop.mem``).

.. list-table::
   :header-rows: 1

   * - Array
     - Wrapper instance
     - Words x bits
     - Tile
     - Rows, columns
   * - option table
     - ``u_opt_tbl.u_ram``
     - 16,384 x 55
     - ``fakeram7_2048x39``
     - 8, 2 (bits 38:0, 54:39)
   * - lot table
     - ``u_lot_round.u_table.u_ram``
     - 1,024 x 172
     - ``fakeram7_256x256``
     - 4, 1
   * - positions
     - ``u_pos_mac.u_pipe.u_ram``
     - 1,024 x 120
     - ``fakeregfile_128x64``
     - 8, 2 (bits 63:0, 119:64)
   * - unstarted orders
     - ``u_hedge_q.u_order_ram``
     - 1,024 x 80
     - ``fakeregfile_128x64``
     - 8, 2
   * - order queue
     - ``u_hedge_q.u_fifo_ram``
     - 1,024 x 16
     - ``fakeregfile_128x64``
     - 8, 1
   * - event queue
     - ``u_ctrl.u_evq.u_ram``
     - 64 x 144
     - ``fakeregfile_64x64``
     - 1, 3

Within a code word, the data bits are the low bits (the fields of the entry in
declaration order, the first field highest) and the check bits are above them.
The unstarted-order word holds a 73-bit code word (65 data and 8 check bits)
and the order queue word a 15-bit code word (a 10-bit underlying and 5 check
bits). Their bits above the code word are written as zero and never read, so a
flip there has no effect and is not counted. The event queue's 144-bit word
holds two 72-bit code words. Bits 71:0 protect
event words w1 and w0 (w0 lowest), and bits 143:72 protect w3 and w2.
