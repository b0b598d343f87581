-- two-line feed, sequence window, ordered replay and verdict queue, undo log
-- and one hedge message with its dependency set

const
  NUMS: 3;        -- sequence numbers 0 .. NUMS-1, all on one underlying
  SPAN: 2;        -- window span (512 in the design)
  FRAMES: 2;      -- frames per line
  MAXREC: 2;      -- records per frame
  QLEN: 5;        -- window to position queue
  SLOTS: 4;       -- undo entries per line

type
  num_t: 0 .. NUMS - 1;
  line_t: scalarset(2);
  rec_t: 1 .. MAXREC;
  idx_t: 0 .. MAXREC;
  qidx_t: 0 .. QLEN;
  act_kind_t: enum { ACT_FILL, ACT_COMMIT, ACT_ROLLBACK };
  act_t: record
    kind: act_kind_t;
    line: line_t;
    num: num_t;
    pending: boolean;
  end;
  slot_t: 0 .. SLOTS - 1;
  entry_state_t: enum { ENT_FREE, ENT_PENDING, ENT_FAILED };
  entry_t: record
    state: entry_state_t;
    num: num_t;
  end;
  msg_t: enum { MSG_IDLE, MSG_FLIGHT, MSG_DONE };

var
  -- feed
  frames_left: array [line_t] of 0 .. FRAMES;
  open: array [line_t] of boolean;
  first: array [line_t] of num_t;
  count: array [line_t] of rec_t;
  sent: array [line_t] of idx_t;
  intact: array [num_t] of boolean;

  -- window
  commit_point: 0 .. NUMS;
  seen: array [num_t] of boolean;
  committed: array [num_t] of boolean;
  pend: array [line_t] of array [num_t] of boolean;
  park: array [line_t] of array [num_t] of boolean;
  park_open: array [line_t] of array [num_t] of boolean;
  lost: array [num_t] of boolean;
  beyond: array [line_t] of boolean;
  stale: boolean;
  mark: 0 .. NUMS;
  high: 0 .. NUMS;

  -- ordered queue to the positions
  queue: array [0 .. QLEN - 1] of act_t;
  qcount: qidx_t;

  -- positions and undo log
  applied: array [num_t] of 0 .. 2 * SLOTS + 1;
  pool: array [line_t] of array [slot_t] of entry_t;

  -- hedge message: the contributions its decision counted
  msg: msg_t;
  msg_failed: boolean;
  basis: array [line_t] of array [slot_t] of boolean;
  dep: array [line_t] of array [slot_t] of boolean;

function other(l: line_t): line_t;
begin
  for m: line_t do
    if m != l then return m; endif;
  endfor;
  error "two lines";
end;

procedure push(k: act_kind_t; l: line_t; n: num_t; p: boolean);
begin
  assert qcount < QLEN "position queue overflow";
  queue[qcount].kind := k;
  queue[qcount].line := l;
  queue[qcount].num := n;
  queue[qcount].pending := p;
  qcount := qcount + 1;
end;

procedure advance();
var done: boolean;
begin
  done := false;
  while !done do
    if commit_point < NUMS then
      if committed[commit_point] | lost[commit_point] then
        commit_point := commit_point + 1;
      else
        done := true;
      endif;
    else
      done := true;
    endif;
  endwhile;
end;


-- one record on line l
procedure classify(l: line_t; n: num_t);
begin
  if n < commit_point | committed[n] | lost[n] | (exists m: line_t do park[m][n] endexists) | pend[l][n] then
    -- duplicate
  elsif pend[other(l)][n] then
    park[l][n] := true;
    park_open[l][n] := true;
  elsif n >= commit_point + SPAN then
    beyond[l] := true;
  else
    assert !seen[n] "accepting a seen number";
    seen[n] := true;
    pend[l][n] := true;
    push(ACT_FILL, l, n, true);
  endif;
end;

procedure verdict(l: line_t; good: boolean);
begin
  -- the rollback goes ahead of the replays that it causes
  if !good then
    push(ACT_ROLLBACK, l, 0, false);
  endif;

  for n: num_t do
    if pend[l][n] then
      pend[l][n] := false;
      if good then
        committed[n] := true;
        intact[n] := true;
        park[other(l)][n] := false;
        park_open[other(l)][n] := false;
        if n + 1 > high then high := n + 1; endif;
      elsif park[other(l)][n] then
        -- replay the other line's copy, pending if its own frame is open
        park[other(l)][n] := false;
        if park_open[other(l)][n] then
          pend[other(l)][n] := true;
          push(ACT_FILL, other(l), n, true);
        else
          committed[n] := true;
          push(ACT_FILL, other(l), n, false);
        endif;
        park_open[other(l)][n] := false;
      else
        seen[n] := false;
      endif;
    endif;
  endfor;

  -- parked copies of this line's own frame
  for n: num_t do
    if park[l][n] & park_open[l][n] then
      if good then
        intact[n] := true;
        park_open[l][n] := false;
      else
        park[l][n] := false;
        park_open[l][n] := false;
      endif;
    endif;
  endfor;

  if beyond[l] then
    beyond[l] := false;
    if good then stale := true; endif;
  endif;

  if good then
    push(ACT_COMMIT, l, 0, false);
  endif;
  advance();
end;

startstate
begin
  for l: line_t do
    frames_left[l] := FRAMES;
    open[l] := false;
    undefine first[l];
    undefine count[l];
    sent[l] := 0;
    beyond[l] := false;
    for n: num_t do
      pend[l][n] := false;
      park[l][n] := false;
      park_open[l][n] := false;
    endfor;
    for e: slot_t do
      pool[l][e].state := ENT_FREE;
      undefine pool[l][e].num;
      basis[l][e] := false;
      dep[l][e] := false;
    endfor;
  endfor;
  for n: num_t do
    intact[n] := false;
    seen[n] := false;
    committed[n] := false;
    lost[n] := false;
    applied[n] := 0;
  endfor;
  commit_point := 0;
  stale := false;
  mark := 0;
  high := 0;
  qcount := 0;
  for i: 0 .. QLEN - 1 do undefine queue[i]; endfor;
  msg := MSG_IDLE;
  msg_failed := false;
end;

-- a line starts any frame: loss, duplication and reordering in one rule
ruleset l: line_t; f: num_t; c: rec_t do
  rule "frame start"
    !open[l] & frames_left[l] > 0 & f + c <= NUMS & !stale
  ==>
    open[l] := true;
    first[l] := f;
    count[l] := c;
    sent[l] := 0;
    frames_left[l] := frames_left[l] - 1;
  endrule;
endruleset;

ruleset l: line_t do
  -- the position side drains faster than tokens arrive, so tokens wait for room
  rule "record"
    open[l] & sent[l] < count[l] & qcount + 3 <= QLEN
  ==>
    classify(l, first[l] + sent[l]);
    sent[l] := sent[l] + 1;
  endrule;

  rule "verdict good"
    open[l] & sent[l] = count[l] & qcount + 3 <= QLEN
  ==>
    verdict(l, true);
    open[l] := false;
    undefine first[l];
    undefine count[l];
    sent[l] := 0;
  endrule;

  -- a frame that fails, possibly ending early
  rule "verdict failed"
    open[l] & sent[l] > 0 & qcount + 3 <= QLEN
  ==>
    verdict(l, false);
    open[l] := false;
    undefine first[l];
    undefine count[l];
    sent[l] := 0;
  endrule;
endruleset;

-- gap timer expiry: unseen numbers below the mark latched when it started
rule "gap timer"
  mark > commit_point
==>
  for n: num_t do
    if n >= commit_point & n < mark & !seen[n] then
      lost[n] := true;
    endif;
  endfor;
  advance();
  mark := 0;
endrule;

rule "gap timer start"
  mark = 0 & high > commit_point &
  exists n: num_t do n >= commit_point & n < high & !seen[n] endexists
==>
  mark := high;
endrule;

function free_slot(l: line_t): slot_t;
begin
  for e: slot_t do
    if pool[l][e].state = ENT_FREE then return e; endif;
  endfor;
  error "undo pool overflow";
end;

-- the position pipeline takes the queue head
rule "position op"
  qcount > 0
==>
var e: slot_t;
begin
  switch queue[0].kind
  case ACT_FILL:
    applied[queue[0].num] := applied[queue[0].num] + 1;
    if queue[0].pending then
      e := free_slot(queue[0].line);
      pool[queue[0].line][e].state := ENT_PENDING;
      pool[queue[0].line][e].num := queue[0].num;
    endif;
  case ACT_COMMIT:
    for f: slot_t do
      if pool[queue[0].line][f].state = ENT_PENDING then
        pool[queue[0].line][f].state := ENT_FREE;
        undefine pool[queue[0].line][f].num;
      endif;
    endfor;
  case ACT_ROLLBACK:
    for f: slot_t do
      if pool[queue[0].line][f].state = ENT_PENDING then
        pool[queue[0].line][f].state := ENT_FAILED;
        -- the message builder sees the failed entry before it can be released
        if msg = MSG_FLIGHT & dep[queue[0].line][f] then
          msg_failed := true;
        endif;
      endif;
    endfor;
  endswitch;
  for i: 0 .. QLEN - 2 do
    if i + 1 < qcount then queue[i] := queue[i + 1]; endif;
  endfor;
  undefine queue[qcount - 1];
  qcount := qcount - 1;
endrule;

-- undo ops take free slots later; the entry is released with its undo, which
-- loses nothing here because a message decides from the applied set at once
ruleset l: line_t; e: slot_t do
  rule "undo"
    pool[l][e].state = ENT_FAILED
  ==>
    applied[pool[l][e].num] := applied[pool[l][e].num] - 1;
    pool[l][e].state := ENT_FREE;
    undefine pool[l][e].num;
    if msg = MSG_FLIGHT then dep[l][e] := false; endif;
  endrule;
endruleset;

-- one hedge message, decided from every contribution applied so far
rule "message start"
  msg = MSG_IDLE & exists n: num_t do applied[n] > 0 endexists
==>
  msg := MSG_FLIGHT;
  msg_failed := false;
  for l: line_t do
    for e: slot_t do
      basis[l][e] := pool[l][e].state = ENT_PENDING;
      dep[l][e] := pool[l][e].state != ENT_FREE;
      if pool[l][e].state = ENT_FAILED then
        msg_failed := true;
      endif;
    endfor;
  endfor;
endrule;

procedure message_end();
begin
  for l: line_t do
    for e: slot_t do
      basis[l][e] := false;
      dep[l][e] := false;
    endfor;
  endfor;
  msg_failed := false;
end;

rule "message commit"
  msg = MSG_FLIGHT & !msg_failed &
  forall l: line_t do forall e: slot_t do !dep[l][e] | pool[l][e].state = ENT_FREE endforall endforall
==>
  for l: line_t do
    for e: slot_t do
      assert !basis[l][e] | pool[l][e].state = ENT_FREE "message committed on a failed fill";
    endfor;
  endfor;
  msg := MSG_DONE;
  message_end();
endrule;

rule "message abort"
  msg = MSG_FLIGHT & msg_failed
==>
  msg := MSG_IDLE;
  message_end();
endrule;

function pool_idle(): boolean;
begin
  return forall l: line_t do forall e: slot_t do pool[l][e].state = ENT_FREE endforall endforall;
end;

rule "quiescent"
  qcount = 0 & (forall m: line_t do !open[m] endforall) & msg != MSG_FLIGHT & pool_idle()
==>
endrule;

function doomed(n: num_t): 0 .. 2 * SLOTS;
var d: 0 .. 2 * SLOTS;
begin
  d := 0;
  for l: line_t do
    for e: slot_t do
      if pool[l][e].state = ENT_FAILED & pool[l][e].num = n then d := d + 1; endif;
    endfor;
  endfor;
  return d;
end;

-- a failed copy counts until its undo op, and no message can commit on it
invariant "applied at most once"
  forall n: num_t do applied[n] <= 1 + doomed(n) endforall;

invariant "applied at most once at rest"
  qcount = 0 -> forall n: num_t do applied[n] - doomed(n) <= 1 endforall;

invariant "a seen number is never declared lost"
  forall n: num_t do !(lost[n] & committed[n]) endforall;

-- at rest, a number with an intact copy is applied exactly once unless lost first
invariant "intact copies applied"
  (qcount = 0 & (forall m: line_t do !open[m] endforall) & pool_idle())
  ->
  forall n: num_t do
    (intact[n] & !lost[n]) -> (applied[n] = 1 & committed[n])
  endforall;

invariant "nothing parked at rest"
  (forall m: line_t do !open[m] endforall) -> forall l: line_t do forall n: num_t do !park_open[l][n] endforall endforall;

invariant "applied only with an intact copy"
  (qcount = 0 & (forall m: line_t do !open[m] endforall) & pool_idle())
  ->
  forall n: num_t do applied[n] > 0 -> intact[n] endforall;
