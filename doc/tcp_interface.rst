Order-entry TCP engine interface specification
==============================================

The order-entry TCP engine, ``btw_tcp_top``, carries order messages from an
application to a trading venue over TCP on one 25GBASE-R MAC, and delivers the
venue's byte stream back. It holds 8 client connections. A message can be put
on the wire before the application has decided to send it (speculative
transmit). When the application aborts such a message, its frame is ended with
the MAC's error flag, the venue's first hop drops it, and the message uses no
sequence space. A committed message is kept in a send buffer until the venue
acknowledges it, and it is resent from there when needed.

This page specifies what is seen at the ports and registers. It is the
reference for the testbench and for the transaction-level reference model.

Clock and reset
---------------

The engine has one clock, ``clk``, at 390.625 MHz, and one synchronous
active-low reset, ``rst_n``. Every port is on this clock.

While ``rst_n`` is low and in the first cycle in which it is sampled high, no
port accepts a transfer: ``s_msg_tready``, ``mac_rx_tready``,
``mac_tx_tvalid``, ``m_rx_tvalid``, ``msg_sts_valid``, ``conn_ready`` and
every AXI4-Lite ready and valid output are low. Reset leaves every connection
CLOSED with its configuration zero, both payload slots and the ``m_rx`` FIFO
empty, the event queue empty, every counter zero and ``TICK`` at 390.

A beat presented in a cycle in which ``rst_n`` is sampled low does not move.
A reset in mid-traffic discards everything in flight. A frame cut on the MAC
transmit port is ended by the MAC as an underrun. On ``s_msg`` and on the MAC
receive stream the engine ignores beats after reset until a cycle without
``tvalid`` or a beat with ``tlast`` (accepted or not); the next beat starts a
message or a frame. The ignored beats are accepted and counted nowhere. A
``tlast`` beat that ends the skip while ``tready`` is still low is not
ignored: when it moves, it is a message of its own, which is rejected because
every connection is CLOSED after reset.

The first ``m_rx`` beat after every reset is a lone discard beat (``tlast`` =
1, ``tuser`` = 1, ``tkeep`` = 0x01, ``tdest`` = 0, data zero). It ends any
packet that the consumer still holds open from before the reset, so that
packet is discarded.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous active-low reset
   * - ``s_msg_tdata``, ``s_msg_tkeep``
     - in
     - 64, 8
     - message bytes, byte 0 in bits 7:0
   * - ``s_msg_tvalid``, ``s_msg_tready``, ``s_msg_tlast``
     - in, out, in
     - 1
     - AXI4-Stream handshake
   * - ``s_msg_tuser``
     - in
     - 2
     - message ending on the last beat (see Message grammar)
   * - ``s_msg_tdest``
     - in
     - 3
     - connection, sampled on the first beat of a message
   * - ``msg_sts_valid``
     - out
     - 1
     - one cycle per message, no ready
   * - ``msg_sts_conn``
     - out
     - 3
     - the message's connection
   * - ``msg_sts_outcome``
     - out
     - 3
     - outcome (see Message status)
   * - ``msg_sts_seq``
     - out
     - 32
     - first sequence number of a committed message, otherwise the
       connection's NXT after every earlier message (not defined before the
       connection's first OPEN)
   * - ``msg_sts_length``
     - out
     - 11
     - message length in bytes, saturating at 2,047
   * - ``conn_ready``
     - out
     - 8
     - per connection: takes messages and has room for a 512-byte one
   * - ``mac_tx_tdata``, ``mac_tx_tkeep``, ``mac_tx_tvalid``,
       ``mac_tx_tready``, ``mac_tx_tlast``
     - out, out, out, in, out
     - 64, 8, 1, 1, 1
     - frames to the MAC, without preamble and FCS
   * - ``mac_tx_tuser``
     - out
     - 1
     - error flag with ``tlast``: the MAC ends the frame with a bad FCS
   * - ``mac_rx_tdata``, ``mac_rx_tkeep``, ``mac_rx_tvalid``,
       ``mac_rx_tready``, ``mac_rx_tlast``
     - in, in, in, out, in
     - 64, 8, 1, 1, 1
     - frames from the MAC, FCS stripped
   * - ``mac_rx_tuser``
     - in
     - 1
     - error flag with ``tlast`` (bad FCS or PHY error)
   * - ``m_rx_tdata``, ``m_rx_tkeep``, ``m_rx_tvalid``, ``m_rx_tready``,
       ``m_rx_tlast``
     - out, out, out, in, out
     - 64, 8, 1, 1, 1
     - the venue's bytes, one packet per accepted segment
   * - ``m_rx_tuser``
     - out
     - 1
     - discard flag with ``tlast``
   * - ``m_rx_tdest``
     - out
     - 3
     - connection of the packet
   * - ``s_axil_*``
     - 
     - 12-bit address, 32-bit data
     - AXI4-Lite host port
   * - ``irq``
     - out
     - 1
     - level interrupt (see Events)

Every stream follows AXI4-Stream: a beat moves in a cycle in which ``tvalid``
and ``tready`` are both high, and a source keeps a presented beat unchanged
until it moves. Every beat but a packet's last has all 8 bytes; a last beat's
``tkeep`` is contiguous from lane 0.

Once the engine presents a frame's first beat on ``mac_tx``, ``tvalid`` stays
high until the frame's last beat has moved. The MAC may hold ``tready`` low at
any time. The MAC receive stream has ``tready`` low only in reset and the
cycle after it, and frames may arrive back to back.

Connections
-----------

Each connection is a TCP client over IPv4 with its own configuration (MAC
addresses, an optional 802.1Q tag, IPv4 addresses, ports, initial sequence
number, advertised window and timer limits). Connection c is addressed on
``s_msg_tdest`` and ``m_rx_tdest`` as c.

The states are those of TCP: CLOSED, SYN-SENT, ESTABLISHED, FIN-WAIT-1,
FIN-WAIT-2, CLOSING, TIME-WAIT, CLOSE-WAIT and LAST-ACK. There is no listen
state. The engine is not a general host, and these are limits of the design:

* no congestion control, which suits a venue cross-connect;
* no window scaling, timestamps or SACK, and no TCP option is sent except MSS
  in the SYN;
* out-of-order segments are dropped, never kept;
* the advertised window is constant and the receive side is flow-controlled
  only by the ``m_rx`` FIFO check;
* a segment that matches no connection is dropped without an RST.

Send state
~~~~~~~~~~

Each connection's send side is described by five sequence numbers, all modulo
2\ :sup:`32` and readable at the host port:

.. list-table::
   :header-rows: 1

   * - Name
     - Meaning
   * - UNA
     - oldest unacknowledged sequence number (the highest acceptable ACK
       received)
   * - MAX
     - end of the data bytes sent at least once in a good frame
   * - SCH
     - end of the data bytes handed to a frame, started or waiting for the
       wire
   * - NXT
     - end of the committed byte stream
   * - SPEC
     - end of the message being received or undecided, NXT when there is none

On OPEN, UNA is ISS and MAX, SCH, NXT and SPEC are ISS + 1. The SYN uses ISS
and the FIN uses the final NXT, so neither is a data byte. Apart from the FIN,
UNA ≤ MAX ≤ SCH ≤ SPEC and MAX ≤ NXT ≤ SPEC always hold, and SPEC − UNA never
exceeds 8,192 − 16 bytes.

A committed byte is in [UNA, NXT). The bytes in [SCH, NXT) are deferred:
committed and not yet handed to any frame. Bytes below SCH are handed to a
frame again only as retransmissions below MAX.

Message grammar
---------------

A message is one packet on ``s_msg``. Its first beat selects the connection by
``tdest``. Every beat before the last carries 8 bytes. The last beat ends the
message in one of three ways:

.. list-table::
   :header-rows: 1

   * - Last beat
     - Ending
   * - ``tuser[0]`` = 0, ``tuser[1]`` = 0
     - commit: its bytes (by ``tkeep``) end the message, which commits
   * - ``tuser[0]`` = 0, ``tuser[1]`` = 1
     - hold: its bytes end the message, and the decision follows as the next
       beat
   * - ``tuser[0]`` = 1
     - abort: the message is aborted and this beat's data and ``tkeep`` are
       ignored

After a holding last beat the next beat is the decision: ``tlast`` = 1 with
``tuser[0]`` = 1 to abort and 0 to commit. Its data, ``tkeep``, ``tdest`` and
``tuser[1]`` are ignored. At most one message is undecided, because the next
message follows its decision.

A message is 1 to 512 bytes. ``tuser`` on a beat without ``tlast`` and
``tdest`` on a beat other than the first are ignored.

Special cases:

* An abort beat as the first beat of a message (an abort with no message open)
  is discarded and counted (``MSG_LONE_ABORT``). It has no status. The hedging
  engine sends one after each of its resets.
* A beat with ``tlast`` = 0 after a holding last beat is a grammar error. The
  undecided message ends with outcome ``REJ_GRAMMAR``, and that beat and every
  beat up to and including the next one with ``tlast`` are discarded.
* A beat with ``tlast`` = 0 and ``tkeep`` other than 0xFF, or a committing or
  holding last beat whose ``tkeep`` is zero or not contiguous from lane 0, is a
  grammar error. The message goes on to its end and then gets ``REJ_GRAMMAR``.

Each beat that breaks the grammar adds one to ``MSG_GRAMMAR``, so a message
with two short beats adds two. ``msg_sts_length`` is not defined for a message
with a ``tkeep`` error.

Acceptance
~~~~~~~~~~

A connection takes messages from the cycle after it enters ESTABLISHED until
the engine takes a close, an abort or a move to CLOSED for it (see
Connection control). A message is rejected, with its status and no byte in the
stream, when its connection stopped taking messages at any point from its
first beat to its end (the committing last beat, the abort beat or the decision
beat), or when it is longer than 512 bytes or than the venue's MSS. A message
whose length or connection fails is read to its end at full rate, and its
status comes then.

While its connection takes messages, a first beat waits (``s_msg_tready``
low) until the connection has at least 528 bytes free (8,192 − (NXT − UNA) ≥
512 + 16) and a payload slot is free. The 16 extra bytes keep one buffer word
between the newest byte written and the oldest unacknowledged one. A first
beat for a connection that does not take messages is accepted at once, so a
dead connection never blocks the others. Once the first beat has moved, the
message's other beats are accepted in consecutive cycles whenever ``tvalid``
is high, and a decision beat is accepted in the cycle it is presented.

``conn_ready[c]`` is high while connection c takes messages and has at least
528 bytes free. It is registered, so it can lag those conditions by one
cycle.

Message status
~~~~~~~~~~~~~~

Every message gets exactly one status entry, in message order, at most 3
cycles after the beat that ends it (for a held message, its decision beat).

.. list-table::
   :header-rows: 1

   * - Outcome
     - Code
     - Meaning
     - Counter
   * - ``COMMIT``
     - 0
     - committed; ``msg_sts_seq`` is its first sequence number and NXT
       advances by its length
     - ``MSG_COMMIT``
   * - ``ABORT``
     - 1
     - aborted by the application
     - ``MSG_ABORT``
   * - ``REJ_CONN``
     - 2
     - its connection did not take messages at some point
     - ``MSG_REJ_CONN``
   * - ``REJ_LENGTH``
     - 3
     - longer than 512 bytes or than the venue's MSS
     - ``MSG_REJ_LENGTH``
   * - ``REJ_GRAMMAR``
     - 4
     - a grammar error
     - ``MSG_GRAMMAR`` (per error)

When several apply, the first in this order is given: ``REJ_CONN``,
``REJ_GRAMMAR``, ``REJ_LENGTH``, ``ABORT``, ``COMMIT``. Only ``COMMIT`` uses
sequence space.

Transmit
--------

Frame format
~~~~~~~~~~~~

Every frame is Ethernet II, an optional 802.1Q tag, IPv4 and TCP. Multi-byte
fields are big-endian.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Ethernet destination, source
     - remote MAC, local MAC
   * - 802.1Q tag
     - 0x8100 and the configured TCI, when the tag is enabled
   * - EtherType
     - 0x0800
   * - IPv4 version, IHL, TOS
     - 4, 5, 0
   * - IPv4 total length
     - 40 + TCP options + payload
   * - IPv4 identification, flags and fragment offset
     - 0, DF set (0x4000)
   * - IPv4 TTL, protocol
     - 64, 6
   * - IPv4 header checksum
     - computed
   * - IPv4 source, destination
     - local IP, remote IP
   * - TCP source port, destination port
     - local port, remote port
   * - TCP sequence and acknowledgement numbers
     - see below
   * - TCP data offset
     - 6 for a SYN (with the MSS option), 5 otherwise
   * - TCP window
     - the configured advertised window
   * - TCP checksum
     - computed over the pseudo-header, header and payload
   * - TCP urgent pointer
     - 0
   * - MSS option (SYN only)
     - kind 2, length 4, the configured local MSS

A frame shorter than 60 bytes is padded with zero bytes to 60. Padding and
stretch bytes follow the IPv4 datagram and are not counted in its total
length.

.. list-table::
   :header-rows: 1

   * - Frame
     - Flags
     - Sequence number
     - Acknowledgement number
   * - SYN
     - SYN
     - ISS
     - 0
   * - data
     - ACK, PSH
     - first byte of the payload
     - RCV.NXT
   * - pure ACK
     - ACK
     - MAX, plus one once the FIN has been sent
     - RCV.NXT
   * - FIN
     - FIN, ACK
     - the final NXT
     - RCV.NXT
   * - RST on ABORT, retry limit or send buffer error
     - RST, ACK (RST alone in SYN-SENT)
     - MAX, plus one once the FIN has been sent (ISS + 1 in SYN-SENT)
     - RCV.NXT (0 in SYN-SENT)
   * - RST answering an unacceptable SYN-ACK
     - RST
     - the segment's acknowledgement number
     - 0

Every frame that carries the ACK flag carries the current RCV.NXT when its
header is built, and counts as the ACK that any earlier ACK request of its
connection asked for.

Payload slots and the fast path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A message's payload is written into one of two payload slots as it arrives,
and into the send buffer at its sequence numbers. A frame starts only when its
whole payload is in a slot, because the TCP checksum precedes the payload and
a frame cannot pause on the wire.

A message is granted the fast path when its data is complete (at a committing
or holding last beat), its connection takes messages, SCH equals its first
sequence number, and the venue's window covers all of it (first + length ≤
UNA + window). The grant advances SCH over the message, and the message keeps
its slot until its frame is sent. When the fast path is refused, the slot is
freed. A committed message then becomes deferred data, and a held message
waits for its decision, after which it is deferred data (commit) or nothing
(abort).

A held message's frame can start before its decision:

* A commit that arrives before the frame's payload has been sent ends the
  frame normally.
* A frame whose payload has been sent while the message is undecided is
  stretched with zero bytes until the decision arrives. A commit ends it
  without the error flag. An abort ends it with the error flag.
* A stretch that reaches ``MAX_FRAME`` bytes ends the frame with the error
  flag on the beat that reaches it. A commit that comes later makes the
  message deferred data, sent by the resend path. A commit accepted no later
  than the cycle in which the beat reaching ``MAX_FRAME`` is presented may
  end that frame without the error flag. ``MAX_FRAME`` limits only
  how far a frame is stretched: a frame whose payload alone makes it longer
  is sent whole, and ends with the error flag when its message is still
  undecided at its last beat.
* A decision that arrives before the frame has started either lets it go
  normally (commit) or frees its slot without sending it and sets SCH back to
  the message's first sequence number (abort). A granted message rejected by
  a stop before its frame starts is treated the same way.

The last beat of a stretching frame is presented at most 2 cycles after its
decision beat is accepted. A decision accepted in the cycle in which the
payload's last beat is presented may end the frame on that beat or on a
stretch beat after it; the order is free and either frame is good.

A frame that ends with the error flag sets SCH back to its first sequence
number. MAX advances to a frame's end when its last beat moves without the
error flag.

Resend path
~~~~~~~~~~~

Deferred data, retransmissions and window probes are read from the send buffer
into a free payload slot, and their frame starts when the slot is full:

* Deferred data is sent as soon as the window allows, in segments of at most
  min(512, MSS) bytes from SCH, each no longer than UNA + window − SCH.
* A retransmission is one segment from UNA of min(MAX − UNA, 512, MSS) bytes.
* A window probe is one byte at SCH, sent when the window is zero, deferred
  data waits and nothing is unacknowledged.

A resend of new data and a probe advance SCH when they are handed to a slot.

Scheduling
~~~~~~~~~~

The transmit port chooses among a full slot, a control frame (SYN, FIN, RST)
and a pure ACK. A fast-path message goes first, and frames of one connection
go in the order in which they were handed to slots (a resend is handed over
when it claims its slot, a message at its fast-path grant). A frame of any kind
waits for at most two frames of other kinds that start after it becomes ready
to send. A data frame that waits only for an earlier control frame of its own
connection is ready once that control frame has been chosen. A pure ACK is sent when a
connection has an ACK request that no frame has answered; a data frame of that
connection answers it instead when one is about to start.

Receive
-------

Frame checks
~~~~~~~~~~~~

A received frame is parsed as Ethernet II with at most one 802.1Q tag (any
VID), IPv4 and TCP. The Ethernet destination address is not checked. The
frame is dropped, with the first matching row's counter incremented, when:

.. list-table::
   :header-rows: 1

   * - Check
     - Counter
   * - the MAC error flag is set on its last beat
     - ``RX_DROP_MAC``
   * - the EtherType is not IPv4; IPv4 version is not 4 or IHL is not 5; the
       header checksum is wrong; MF is set or the fragment offset is not zero;
       the protocol is not TCP; the total length is below 40 or beyond the
       frame
     - ``RX_DROP_IP``
   * - the TCP data offset is below 5 or beyond the total length; the TCP
       checksum is wrong
     - ``RX_DROP_TCP``
   * - no connection matches
     - ``RX_DROP_MATCH``

A frame matches connection c when c is not CLOSED and its IPv4 source and
destination and TCP source and destination ports equal the remote IP, local
IP, remote port and local port of c. When several match, the lowest wins.
Bytes past the IPv4 total length are padding. A frame that passes these checks
has a good verdict and counts ``RX_FRAMES``, also when its segment is then
dropped by the sequence checks (``RX_DROP_SEQ``) or the ``m_rx`` FIFO check
(``RX_DROP_FIFO``).

TCP options are skipped, except MSS in a SYN-ACK, which sets the venue's MSS
(536 when absent). The venue's MSS limits message and segment lengths together
with 512.

Sequence checks and delivery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive side keeps RCV.NXT for each connection. It changes only at a good
verdict. A segment with payload length L and sequence number S is in order
when S ≤ RCV.NXT < S + L; its bytes below RCV.NXT are trimmed, and the rest
are delivered. A segment with L = 0 is in order when S = RCV.NXT.

Data is taken only in ESTABLISHED, FIN-WAIT-1 and FIN-WAIT-2. An in-order
segment whose trimmed payload (L' bytes, L' > 0) needs more than the free
entries of the ``m_rx`` FIFO (256 entries of 8 bytes, ⌈L'/8⌉ entries needed)
when its first payload byte arrives is dropped whole, is not acknowledged and
counts ``RX_DROP_FIFO``.

The trimmed payload of an accepted in-order segment is forwarded to ``m_rx``
as it arrives, starting in lane 0, with ``tdest`` set to its connection. Its
last beat carries ``tuser`` = 1 (discard) when the frame's verdict fails, and
the consumer must then drop the packet. Packets are delivered in arrival
order. A segment without payload (after trimming) gives no packet.

A segment that carries payload or a FIN and is not in order (before RCV.NXT
with nothing new, or after it), or that arrives in a state that takes no
data, is dropped, counts ``RX_DROP_SEQ`` and is answered at once with a pure
ACK (a duplicate ACK). Its ACK field is still processed. An in-order segment
with payload or a FIN is acknowledged by a pure ACK unless a data frame
carries the ACK first.

At a good verdict, RCV.NXT advances over the delivered bytes, and over an
in-order FIN. The classified segment is applied before the next frame's TCP
header is checked, also when frames arrive back to back, so the next frame is
checked against the new RCV.NXT, window and state.

Connection control
------------------

Commands
~~~~~~~~

The host writes a command to ``COMMAND``. A command that its state refuses
returns SLVERR and has no effect.

.. list-table::
   :header-rows: 1

   * - Command
     - Accepted in
     - Action
   * - OPEN
     - CLOSED
     - SYN-SENT; SYN sent with the MSS option
   * - CLOSE
     - ESTABLISHED, CLOSE-WAIT
     - FIN-WAIT-1 or LAST-ACK; the FIN is sent once every committed byte has
       been sent
   * - ABORT
     - every state but CLOSED
     - RST sent; CLOSED with reason ``HOST_ABORT``

A close, an abort and every move to CLOSED stop the connection from taking
messages in the cycle the engine takes them. A message of the connection that
is being received or is undecided is then rejected at its end (``REJ_CONN``).
A frame carrying it ends with the error flag, or its slot is freed before it
starts. The final NXT is fixed at that point. When the engine takes the
request in the cycle in which a message's ending beat moves, the order is
free: the message either commits and is covered by the final NXT, or is
rejected. A held message whose connection stops taking messages in the cycle
of its holding last beat is rejected, because its decision beat follows. When
a connection enters CLOSED, its data frames that have not
started are dropped, and a frame already on the wire is completed. The FIN carries it as its
sequence number and goes only when MAX has reached it, so no committed byte
follows the FIN or is lost behind it.

Opening
~~~~~~~

In SYN-SENT, a segment with SYN and ACK whose acknowledgement number is ISS + 1
is accepted: RCV.NXT becomes its sequence number + 1, UNA becomes ISS + 1, the
window is taken from it, the MSS from its option, and the connection enters
ESTABLISHED with an ``ESTABLISHED`` event and an ACK. Any payload it carries is
not delivered. A SYN-ACK with another acknowledgement number is answered with
an RST (``SYN_REFUSED`` event) and the connection stays in SYN-SENT. A valid
RST in SYN-SENT carries ACK with acknowledgement number ISS + 1. Other
segments are dropped. The SYN is retransmitted by the retransmission timer.

Established states
~~~~~~~~~~~~~~~~~~

In every state but CLOSED and SYN-SENT, a segment is handled in this order:

1. RST: valid when its sequence number equals RCV.NXT; the connection goes to
   CLOSED with reason ``RST_IN``. Any other RST is dropped (``RX_DROP_SEQ``).
2. SYN: answered with a pure ACK and otherwise ignored, so its payload and
   FIN are not taken.
3. A segment without ACK is dropped without an answer. It counts
   ``RX_FRAMES`` and no drop counter.
4. ACK: an acknowledgement number above what has been sent (MAX, and the FIN
   once sent) is answered with a pure ACK and its ACK field and window are
   ignored, while its payload and FIN are taken as usual. One above UNA
   advances UNA. The window is updated by the rule of
   RFC 793 section 3.9 (a segment with a newer sequence number, or the same
   one and an acknowledgement number at least the last one used).
5. Data and FIN as described under Receive.

An ACK is a duplicate when its acknowledgement number equals UNA, it carries no
payload, SYN or FIN, its window equals the current window, and data is
unacknowledged (UNA < MAX). On the third duplicate ACK the engine resends one
segment from UNA, and records MAX as the recovery point. Until UNA reaches that
point, each ACK that advances UNA resends the next segment from the new UNA.
An ACK that advances UNA clears the duplicate count.

An in-order FIN moves ESTABLISHED to CLOSE-WAIT (``PEER_FIN`` event),
FIN-WAIT-1 to CLOSING (to TIME-WAIT when the same segment acknowledges the
FIN) and FIN-WAIT-2 to TIME-WAIT. The acknowledgement of the FIN moves
FIN-WAIT-1 to FIN-WAIT-2, CLOSING to TIME-WAIT and LAST-ACK to CLOSED (reason
``NORMAL``). TIME-WAIT lasts the configured number of ticks and then ends in
CLOSED (reason ``NORMAL``); a FIN received in TIME-WAIT is acknowledged again.

Timers
~~~~~~

Timers count ticks of ``TICK`` cycles and are swept one connection per
cycle, so a timer set to n ticks expires after n to n + 1 ticks.

The retransmission timer runs while a SYN, data or a FIN is unacknowledged,
or while deferred data waits on a zero window with nothing unacknowledged. It
starts at RTO_INIT when it is idle and something is sent, and restarts at
RTO_INIT with the retry count cleared on each ACK that advances UNA. When it
expires, the engine resends the SYN, one data segment from UNA, or the FIN
(in that order of need), doubles the timeout up to RTO_MAX and adds one to the
retry count. When the retry count would exceed RETRY_LIMIT, the connection
sends an RST and goes to CLOSED with reason ``RETRY_LIMIT``. On a zero window
it sends a window probe instead; probes back off the same way and do not
count as retries.

Send buffer errors
~~~~~~~~~~~~~~~~~~

The send buffer is SECDED protected in 16-byte words. A single-bit error met
by a resend read is corrected in the data sent and counted
(``BUF_CORR``). A double-bit error counts ``BUF_UNCORR``, the resend is not
sent, and the connection sends an RST and goes to CLOSED with reason
``BUF_ERROR``.

Host port
---------

The host port is an AXI4-Lite slave with one outstanding read and one
outstanding write. A write needs its address and data, in either order or
together. ``wstrb`` is ignored. An unmapped address, a write to a read-only
register, or a write refused by the rules below returns SLVERR, and such a
read returns zero. A read and a write may be served in the same cycle, and
the order between them is free. A write is applied in one cycle, after both
its handshakes, and ``BVALID`` rises in the cycle after.

Configuration writes to a connection are applied only while its state is
CLOSED; otherwise they return SLVERR. A command and a configuration write
never meet, because writes are applied one at a time, so a configuration write
applied after OPEN is refused. A write applied in the cycle in which the
connection enters CLOSED by itself is refused or applied; the order is free.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x42545443
   * - 0x004
     - ``STATUS``
     - RW1C
     - bit 0 ``evq_overflow``: an event was lost because the queue was full
   * - 0x008
     - ``TICK``
     - RW
     - bits 15:0, cycles per timer tick; 0 stops every timer; reset 390
   * - 0x00C
     - ``MAX_FRAME``
     - RW
     - bits 13:0, the longest stretched frame in bytes without FCS, 64 to
       16,383; other values return SLVERR; reset 1,514
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - bit 0 event queue not empty, bit 1 ``evq_overflow``
   * - 0x014
     - ``COMMAND``
     - WO
     - bits 2:0 connection, bits 9:8 command (1 OPEN, 2 CLOSE, 3 ABORT)
   * - 0x018
     - ``EVT_HEAD``
     - RO
     - bit 31 valid, bits 27:24 code, bits 18:16 connection, bits 3:0 reason
   * - 0x01C
     - ``EVT_VALUE``
     - RO
     - value of the head event
   * - 0x020
     - ``EVT_POP``
     - WO
     - any write removes the head event (no effect when empty)
   * - 0x100 + 4 i
     - counters
     - RO
     - 32-bit counters, wrapping, cleared by reset only (table below)
   * - 0x400 + 0x80 c
     - connection c
     - 
     - table below

Connection registers, at 0x400 + 0x80 c:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00
     - ``LOCAL_MAC_HI``
     - RW, CLOSED only
     - bits 15:0, local MAC bits 47:32
   * - 0x04
     - ``LOCAL_MAC_LO``
     - RW, CLOSED only
     - local MAC bits 31:0
   * - 0x08
     - ``REMOTE_MAC_HI``
     - RW, CLOSED only
     - bits 15:0, remote MAC bits 47:32
   * - 0x0C
     - ``REMOTE_MAC_LO``
     - RW, CLOSED only
     - remote MAC bits 31:0
   * - 0x10
     - ``TAG``
     - RW, CLOSED only
     - bit 16 tag enable, bits 15:0 TCI
   * - 0x14
     - ``LOCAL_IP``
     - RW, CLOSED only
     - 
   * - 0x18
     - ``REMOTE_IP``
     - RW, CLOSED only
     - 
   * - 0x1C
     - ``PORTS``
     - RW, CLOSED only
     - bits 31:16 local port, bits 15:0 remote port
   * - 0x20
     - ``ISS``
     - RW, CLOSED only
     - initial send sequence number
   * - 0x24
     - ``WINDOW``
     - RW, CLOSED only
     - bits 15:0 advertised window, bits 31:16 local MSS sent in the SYN
   * - 0x28
     - ``RTO``
     - RW, CLOSED only
     - bits 15:0 RTO_INIT, bits 31:16 RTO_MAX, in ticks
   * - 0x2C
     - ``RETRY``
     - RW, CLOSED only
     - bits 7:0 RETRY_LIMIT, bits 31:16 TIME-WAIT length in ticks
   * - 0x40
     - ``STATE``
     - RO
     - bits 3:0 state (0 CLOSED, 1 SYN-SENT, 2 ESTABLISHED, 3 FIN-WAIT-1,
       4 FIN-WAIT-2, 5 CLOSING, 6 TIME-WAIT, 7 CLOSE-WAIT, 8 LAST-ACK), bit 8
       takes messages
   * - 0x44 to 0x54
     - ``SND_UNA``, ``SND_MAX``, ``SND_SCH``, ``SND_NXT``, ``SND_SPEC``
     - RO
     - the send state
   * - 0x58
     - ``SND_WND``
     - RO
     - bits 15:0 the venue's window, bits 31:16 the venue's MSS
   * - 0x5C
     - ``RCV_NXT``
     - RO
     - 
   * - 0x60
     - ``RETRIES``
     - RO
     - bits 7:0 retry count

Counters, at 0x100 + 4 i:

.. list-table::
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - 0
     - ``MSG_COMMIT``
     - committed messages
   * - 1
     - ``MSG_ABORT``
     - aborted messages
   * - 2
     - ``MSG_REJ_CONN``
     - messages rejected for their connection
   * - 3
     - ``MSG_REJ_LENGTH``
     - messages rejected for their length
   * - 4
     - ``MSG_GRAMMAR``
     - grammar errors
   * - 5
     - ``MSG_LONE_ABORT``
     - abort beats with no message open
   * - 6
     - ``TX_FRAMES``
     - frames sent without the error flag
   * - 7
     - ``TX_ERROR_FRAMES``
     - frames ended with the error flag
   * - 8
     - ``TX_RETRANS``
     - retransmitted data segments
   * - 9
     - ``TX_CTL_FRAMES``
     - SYN, FIN, RST and pure ACK frames
   * - 10
     - ``RX_FRAMES``
     - received frames with a good verdict
   * - 11 to 16
     - ``RX_DROP_MAC``, ``RX_DROP_IP``, ``RX_DROP_TCP``, ``RX_DROP_MATCH``,
       ``RX_DROP_FIFO``, ``RX_DROP_SEQ``
     - dropped received frames by reason
   * - 17
     - ``BUF_CORR``
     - corrected send buffer words
   * - 18
     - ``BUF_UNCORR``
     - uncorrectable send buffer words

Events
~~~~~~

Events wait in a 16-entry queue. When it is full, a new event is lost and
``STATUS.evq_overflow`` is set. ``irq`` is high while an enabled condition
holds.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - Reason
     - Value
   * - 1
     - ``ESTABLISHED``
     - 0
     - RCV.NXT
   * - 2
     - ``CLOSED``
     - 0 ``NORMAL``, 1 ``RST_IN``, 2 ``RETRY_LIMIT``, 3 ``BUF_ERROR``,
       4 ``HOST_ABORT``
     - the final NXT
   * - 3
     - ``PEER_FIN``
     - 0
     - RCV.NXT
   * - 4
     - ``SYN_REFUSED``
     - 0
     - the refused acknowledgement number

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - committing last beat accepted to the frame's first beat, MAC ready,
       window open, nothing ahead
     - at most 4 cycles
   * - holding last beat accepted to the frame's first beat, same conditions
     - at most 4 cycles
   * - decision beat accepted to the last beat of a stretching frame
     - at most 2 cycles
   * - back-to-back committed 64-byte messages on one connection, MAC always
       ready
     - each sent once, at most 1 idle cycle between frames
   * - back-to-back 64-byte received frames, ``m_rx`` ready
     - none dropped
   * - third duplicate ACK's verdict (its ``tlast`` beat) to the first beat of
       the resend frame, with no other frame on ``mac_tx`` in between, also
       while messages are written at full rate to connections whose frames
       do not go on the wire (a closed window); a frame whose last beat
       moves in the cycle of that ``tlast`` beat is not in between
     - at most 96 cycles
   * - clock
     - 390.625 MHz on ASAP7 at the slow corner
