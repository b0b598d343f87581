-- send side of one connection of the order-entry TCP engine: message unit,
-- payload slots, wire, venue and the connection unit's requests

const
  SEQS: 9;          -- sequence units 0 .. SEQS-1 after the SYN
  WORD: 2;          -- units per send buffer word (16 bytes in the design)
  BUF: 6;           -- units in the send buffer (8,192 bytes)
  MSGMAX: 2;        -- units in the longest message (512 bytes)
  WINDOW: 3;        -- the venue's window, constant
  GAP: true;
  SCH_KEY: true;
  ERROR_RESTORES: true;
  DROP_RESTORES: true;
  CLOSE_STOPS: true;

type
  seq_t: 0 .. SEQS;
  len_t: 1 .. MSGMAX;
  pos_t: 0 .. BUF - 1;
  tag_t: -1 .. SEQS - 1;
  slot_t: scalarset(2);
  count_t: 0 .. 2;
  owner_t: enum { OWN_FREE, OWN_MSG, OWN_NEW, OWN_RETX };
  msg_state_t: enum { MSG_IDLE, MSG_RECV, MSG_HELD };

  slot_rec_t: record
    owner: owner_t;
    granted: boolean;
    committed: boolean;
    first: seq_t;
    len: len_t;
    intact: boolean;
  end;

  word_rec_t: record
    tag: tag_t;
    committed: boolean;
  end;

var
  una: seq_t;
  max: seq_t;
  sch: seq_t;
  nxt: seq_t;
  spec: seq_t;

  -- message unit
  takes: boolean;
  msg: msg_state_t;
  msg_len: len_t;
  msg_slot: slot_t;
  msg_has_slot: boolean;
  msg_rejected: boolean;

  -- send buffer, one entry per unit
  buffer: array [pos_t] of word_rec_t;

  -- payload slots and the order in which they were handed over
  slot: array [slot_t] of slot_rec_t;
  order: array [0 .. 1] of slot_t;
  handed: count_t;

  wire_busy: boolean;
  wire_slot: slot_t;

  -- venue
  rcv: seq_t;

  -- close
  closing: boolean;
  final: seq_t;
  fin_sent: boolean;
  fin_taken: boolean;

function minimum(a: seq_t; b: seq_t): seq_t;
begin
  if a < b then return a; endif;
  return b;
end;

function unit_ok(q: seq_t): boolean;
begin
  return buffer[q % BUF].tag = q & buffer[q % BUF].committed;
end;

-- the range read for a resend, with the data each unit should hold
function read_ok(first: seq_t; len: len_t): boolean;
begin
  for i: 0 .. MSGMAX - 1 do
    if i < len then
      if !unit_ok(first + i) then return false; endif;
    endif;
  endfor;
  return true;
end;

-- a word is written whole: units of this lap below q are held by the writer,
-- units above q are written with no valid data
procedure write_unit(q: seq_t);
var base: 0 .. SEQS + BUF;
begin
  base := q - (q % WORD);
  for i: 0 .. WORD - 1 do
    if base + i = q then
      buffer[q % BUF].tag := q;
      buffer[q % BUF].committed := false;
    elsif base + i > q then
      buffer[(base + i) % BUF].tag := -1;
      buffer[(base + i) % BUF].committed := false;
    endif;
  endfor;
end;

procedure mark_committed(first: seq_t; last: seq_t);
begin
  for q: 0 .. SEQS - 1 do
    if q >= first & q < last then
      assert buffer[q % BUF].tag = q "committed unit missing from the buffer";
      buffer[q % BUF].committed := true;
    endif;
  endfor;
end;

procedure free_slot(s: slot_t);
begin
  slot[s].owner := OWN_FREE;
  undefine slot[s].granted;
  undefine slot[s].committed;
  undefine slot[s].first;
  undefine slot[s].len;
  undefine slot[s].intact;
end;

procedure hand_over(s: slot_t);
begin
  assert handed < 2 "slot order overflow";
  order[handed] := s;
  handed := handed + 1;
end;

procedure withdraw(s: slot_t);
begin
  if handed = 2 & order[0] = s then
    order[0] := order[1];
  endif;
  undefine order[handed - 1];
  handed := handed - 1;
end;

-- fast path, at a committing or holding last beat
procedure grant_or_free(commit: boolean);
var first: seq_t;
begin
  first := spec - msg_len;
  if takes & !msg_rejected & (SCH_KEY -> sch = first) & (!SCH_KEY -> max = first)
     & spec <= una + WINDOW then
    slot[msg_slot].granted := true;
    slot[msg_slot].committed := commit;
    sch := spec;
    hand_over(msg_slot);
  else
    free_slot(msg_slot);
    msg_has_slot := false;
  endif;
end;

-- the message ends without committing: abort, or rejected at its end
procedure drop_message();
var first: seq_t;
begin
  first := spec - msg_len;
  if msg_has_slot then
    if wire_busy & wire_slot = msg_slot then
      -- the abort ends the stretching frame with the error flag
      if ERROR_RESTORES then sch := first; endif;
      wire_busy := false;
      undefine wire_slot;
    elsif slot[msg_slot].granted then
      withdraw(msg_slot);
      if DROP_RESTORES then sch := first; endif;
    endif;
    free_slot(msg_slot);
  endif;
  spec := nxt;
  msg := MSG_IDLE;
  undefine msg_len;
  undefine msg_slot;
  msg_has_slot := false;
  msg_rejected := false;
end;

procedure commit_message();
begin
  mark_committed(nxt, spec);
  nxt := spec;
end;

procedure end_message();
begin
  msg := MSG_IDLE;
  undefine msg_len;
  undefine msg_slot;
  msg_has_slot := false;
  msg_rejected := false;
end;

startstate
begin
  una := 0;
  max := 0;
  sch := 0;
  nxt := 0;
  spec := 0;
  takes := true;
  msg := MSG_IDLE;
  undefine msg_len;
  undefine msg_slot;
  msg_has_slot := false;
  msg_rejected := false;
  for p: pos_t do
    buffer[p].tag := -1;
    buffer[p].committed := false;
  endfor;
  for s: slot_t do
    free_slot(s);
  endfor;
  undefine order;
  handed := 0;
  wire_busy := false;
  undefine wire_slot;
  rcv := 0;
  closing := false;
  undefine final;
  fin_sent := false;
  fin_taken := false;
end;

-- message unit

-- the first beat waits for room and a free slot; the bytes are written as a whole
ruleset s: slot_t; l: len_t do
  rule "message first beat"
    msg = MSG_IDLE & takes & slot[s].owner = OWN_FREE & nxt + l <= SEQS &
    (GAP -> BUF - (nxt - una) >= MSGMAX + WORD) &
    (!GAP -> BUF - (nxt - una) >= MSGMAX)
  ==>
    msg := MSG_RECV;
    msg_len := l;
    msg_slot := s;
    msg_has_slot := true;
    msg_rejected := false;
    slot[s].owner := OWN_MSG;
    slot[s].granted := false;
    slot[s].committed := false;
    slot[s].first := nxt;
    slot[s].len := l;
    slot[s].intact := true;
    spec := nxt + l;
    for i: 0 .. MSGMAX - 1 do
      if i < l then write_unit(nxt + i); endif;
    endfor;
  endrule;
endruleset;

rule "committing last beat"
  msg = MSG_RECV
==>
  if msg_rejected then
    drop_message();
  else
    commit_message();
    grant_or_free(true);
    end_message();
  endif;
endrule;

rule "holding last beat"
  msg = MSG_RECV
==>
  grant_or_free(false);
  msg := MSG_HELD;
endrule;

rule "abort beat"
  msg = MSG_RECV
==>
  drop_message();
endrule;

rule "decision commit"
  msg = MSG_HELD
==>
  if msg_rejected then
    drop_message();
  else
    commit_message();
    if msg_has_slot then
      slot[msg_slot].committed := true;
    endif;
    end_message();
  endif;
endrule;

rule "decision abort"
  msg = MSG_HELD
==>
  drop_message();
endrule;

-- wire, one frame at a time in the order of hand-over

rule "frame start"
  !wire_busy & handed > 0
==>
  wire_busy := true;
  wire_slot := order[0];
  withdraw(order[0]);
endrule;

ruleset lost: boolean do
  rule "frame ends good"
    wire_busy & slot[wire_slot].committed
  ==>
  var first: seq_t;
  var last: seq_t;
  begin
    first := slot[wire_slot].first;
    last := first + slot[wire_slot].len;
    assert slot[wire_slot].intact "a good frame carries bytes that are not the committed ones";
    assert slot[wire_slot].owner = OWN_RETX | first >= max "new data sent twice in good frames";
    assert !fin_sent | last <= final "a good frame carries data after the FIN";
    if last > max then max := last; endif;
    if !lost & first <= rcv & rcv < last then
      rcv := last;
    endif;
    free_slot(wire_slot);
    wire_busy := false;
    undefine wire_slot;
  endrule;
endruleset;

-- an undecided frame reaches the stretch limit
rule "frame ends at the stretch limit"
  wire_busy & !slot[wire_slot].committed
==>
  assert msg = MSG_HELD & msg_has_slot & msg_slot = wire_slot "an undecided frame without its message";
  if ERROR_RESTORES then sch := slot[wire_slot].first; endif;
  free_slot(wire_slot);
  msg_has_slot := false;
  wire_busy := false;
  undefine wire_slot;
endrule;

-- connection unit

ruleset s: slot_t do
  rule "resend deferred data"
    slot[s].owner = OWN_FREE &
    ((SCH_KEY & sch < nxt & sch < una + WINDOW) | (!SCH_KEY & max < nxt & max < una + WINDOW))
  ==>
  var first: seq_t;
  var len: len_t;
  begin
    if SCH_KEY then first := sch; else first := max; endif;
    len := minimum(minimum(nxt - first, MSGMAX), una + WINDOW - first);
    slot[s].owner := OWN_NEW;
    slot[s].granted := true;
    slot[s].committed := true;
    slot[s].first := first;
    slot[s].len := len;
    slot[s].intact := read_ok(first, len);
    if first + len > sch then sch := first + len; endif;
    hand_over(s);
  endrule;

  -- a timeout or the third duplicate ACK
  rule "retransmit"
    slot[s].owner = OWN_FREE & una < max &
    !exists t: slot_t do slot[t].owner = OWN_RETX endexists
  ==>
  var len: len_t;
  begin
    len := minimum(max - una, MSGMAX);
    slot[s].owner := OWN_RETX;
    slot[s].granted := true;
    slot[s].committed := true;
    slot[s].first := una;
    slot[s].len := len;
    slot[s].intact := read_ok(una, len);
    hand_over(s);
  endrule;
endruleset;

-- the venue acknowledges any prefix of what it has received
ruleset a: 1 .. SEQS do
  rule "acknowledge"
    una < a & a <= rcv
  ==>
    for q: 0 .. SEQS - 1 do
      if q >= una & q < a & buffer[q % BUF].tag = q then
        buffer[q % BUF].tag := -1;
        buffer[q % BUF].committed := false;
      endif;
    endfor;
    una := a;
  endrule;
endruleset;

-- close

rule "close"
  !closing
==>
  closing := true;
  if CLOSE_STOPS then
    takes := false;
    final := nxt;
    if msg != MSG_IDLE then msg_rejected := true; endif;
  endif;
endrule;

rule "FIN"
  closing & !fin_sent & !wire_busy &
  ((CLOSE_STOPS & max = final) | (!CLOSE_STOPS & max = nxt))
==>
  if !CLOSE_STOPS then final := nxt; endif;
  fin_sent := true;
endrule;

-- a lost FIN is resent by the retransmission timer until it is taken in order
rule "venue takes the FIN"
  fin_sent & !fin_taken & rcv = final
==>
  fin_taken := true;
endrule;

function at_rest(): boolean;
begin
  return msg = MSG_IDLE & !wire_busy & handed = 0 & sch = nxt & una = nxt &
         (closing -> fin_taken);
end;

rule "at rest"
  at_rest()
==>
endrule;

invariant "pointer order"
  una <= max & max <= sch & sch <= spec & max <= nxt & nxt <= spec;

invariant "one buffer word kept free"
  GAP -> spec - una <= BUF - WORD;

invariant "venue stream within the committed stream"
  rcv <= max & rcv <= nxt;

invariant "no committed byte after the FIN"
  fin_sent -> nxt <= final;

invariant "deferred data is not in a slot"
  forall s: slot_t do
    slot[s].owner = OWN_NEW | (slot[s].owner = OWN_MSG & slot[s].granted)
    -> slot[s].first + slot[s].len <= sch
  endforall;

invariant "every slot has one owner"
  forall s: slot_t do
    (slot[s].owner = OWN_MSG -> (msg_has_slot & msg_slot = s) | slot[s].committed) &
    ((msg_has_slot & msg_slot = s) -> slot[s].owner = OWN_MSG)
  endforall &
  (handed = 2 -> order[0] != order[1]) &
  (wire_busy -> forall i: 0 .. 1 do i < handed -> order[i] != wire_slot endforall) &
  (handed + (wire_busy ? 1 : 0) <= 2);

-- with nothing lost from here on, every committed byte reaches the venue
liveness "committed stream delivered"
  msg = MSG_IDLE & rcv = nxt & una = nxt & (closing -> fin_taken);
