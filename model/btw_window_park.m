-- parking and replay in the window pipeline, cycle by cycle, for one session

const
  NUMS: 4;        -- sequence numbers 0 .. NUMS-1
  SPAN: 2;        -- window span (512 in the design)
  FRAMES: 2;      -- frames per line
  MAXREC: 2;      -- records per frame (8 in the design)
  PARK: 2;        -- parked copies per line (8 in the design)
  DEPTH: 4;       -- deferred verdict queue (8 in the design)
  QUEUE: 1;       -- tokens a line queue holds ahead of the merge
  REC_GAP: 4;     -- cycles from a record to its line's next record at the port
  FRAME_GAP: 9;   -- cycles from a verdict to its line's next record at the port
  DRAIN: 16;      -- cycles in which the line queues and output stage must drain
  INTERLOCK: true;
  ARRIVE_FIRST: 4;

type
  num_t: 0 .. NUMS - 1;
  ptr_t: 0 .. NUMS;
  slot_t: 0 .. SPAN - 1;
  line_t: 0 .. 1;
  place_t: 0 .. MAXREC - 1;
  count_t: 0 .. MAXREC;
  copy_t: 0 .. PARK - 1;
  gen_t: 0 .. FRAMES;
  depth_t: 0 .. DEPTH;
  wait_t: 0 .. REC_GAP + FRAME_GAP;
  result_t: enum { RES_DUP, RES_PARK, RES_ACCEPT, RES_BEYOND };
  copy_state_t: enum { COPY_NONE, COPY_OPEN, COPY_PASSED };
  copies_t: array [copy_t] of boolean;
  -- none, the frame's next record, good verdict, failed verdict, or a
  -- frame's first record with number a - ARRIVE_FIRST
  arrival_t: 0 .. NUMS + 3;

  token_t: record
    line: line_t;
    is_record: boolean;
    num: num_t;
    good: boolean;
  end;

  frame_t: record
    open: boolean;
    count: count_t;
    pos: array [place_t] of num_t;
    pend: array [place_t] of boolean;
    beyond: boolean;
  end;

  park_t: record
    valid: boolean;
    open: boolean;
    busy: boolean;
    off: num_t;
    pos: place_t;
  end;

  -- gen is the frame's count of earlier verdicts on its line, to check order
  defer_t: record
    verdict: boolean;
    good: boolean;
    line: line_t;
    gen: gen_t;
    replay: copies_t;
    replay_open: copies_t;
    replay_gen: gen_t;
  end;

var
  -- lines
  frames_left: array [line_t] of 0 .. FRAMES;
  sent: array [line_t] of count_t;
  first: array [line_t] of num_t;
  wait: array [line_t] of wait_t;
  gen: array [line_t] of gen_t;
  failed: array [line_t] of array [0 .. FRAMES - 1] of boolean;
  intact: array [num_t] of boolean;
  drain: 0 .. DRAIN;

  -- line queues ahead of the merge, as one list in arrival order with line
  -- A first within a cycle, so the merge takes the first eligible entry
  queue: array [0 .. 2 * QUEUE + 1] of token_t;
  queue_count: 0 .. 2 * QUEUE + 2;

  -- window core
  commit_point: ptr_t;
  row: array [slot_t] of boolean;
  frame: array [line_t] of frame_t;
  park: array [line_t] of array [copy_t] of park_t;
  stale: boolean;

  -- output stage
  defer: array [0 .. DEPTH - 1] of defer_t;
  defer_count: depth_t;
  head_verdict_sent: boolean;
  head_replays_sent: copies_t;
  next_valid: boolean;
  next_replay: boolean;
  next_good: boolean;
  next_verdict_line: line_t;
  next_gen: gen_t;
  next_line: line_t;
  next_pending: boolean;
  next_cause: gen_t;
  copy_num: num_t;
  copies: array [line_t] of array [copy_t] of num_t;

  -- positions and their undo logs
  verdicts_seen: array [line_t] of gen_t;
  undo: array [line_t] of array [num_t] of 0 .. 2;
  live: array [num_t] of 0 .. 3;

  -- one-at-a-time reference
  ref_commit_point: ptr_t;
  ref_seen: array [num_t] of boolean;
  ref_pend: array [line_t] of array [num_t] of boolean;
  ref_park: array [line_t] of array [num_t] of copy_state_t;

function other(l: line_t): line_t;
begin
  return 1 - l;
end;

function pend_mask(l: line_t; k: slot_t): boolean;
begin
  if !frame[l].open then return false; endif;
  for p: place_t do
    if p < frame[l].count then
      if frame[l].pend[p] & frame[l].pos[p] % SPAN = k then return true; endif;
    endif;
  endfor;
  return false;
end;

function park_mask(l: line_t; k: slot_t; open_only: boolean): boolean;
begin
  for e: copy_t do
    if park[l][e].valid & (park[l][e].open | !open_only) then
      if park[l][e].off % SPAN = k then return true; endif;
    endif;
  endfor;
  return false;
end;

-- reference
function ref_classify(l: line_t; n: num_t): result_t;
begin
  if n < ref_commit_point
     | (ref_seen[n] & !ref_pend[0][n] & !ref_pend[1][n])
     | ref_park[0][n] != COPY_NONE | ref_park[1][n] != COPY_NONE
     | ref_pend[l][n] then
    return RES_DUP;
  elsif ref_pend[other(l)][n] then
    return RES_PARK;
  elsif n >= ref_commit_point + SPAN then
    return RES_BEYOND;
  else
    return RES_ACCEPT;
  endif;
end;

procedure ref_advance();
var done: boolean;
begin
  done := false;
  while !done do
    done := true;
    if ref_commit_point < NUMS then
      if ref_seen[ref_commit_point] & !ref_pend[0][ref_commit_point]
         & !ref_pend[1][ref_commit_point] then
        ref_seen[ref_commit_point] := false;
        ref_commit_point := ref_commit_point + 1;
        done := false;
      endif;
    endif;
  endwhile;
end;

procedure ref_record(l: line_t; n: num_t; r: result_t);
begin
  switch r
  case RES_PARK:
    ref_park[l][n] := COPY_OPEN;
  case RES_ACCEPT:
    ref_seen[n] := true;
    ref_pend[l][n] := true;
  endswitch;
end;

procedure ref_verdict(l: line_t; good: boolean);
begin
  for n: num_t do
    if ref_pend[l][n] then
      ref_pend[l][n] := false;
      if good then
        ref_park[other(l)][n] := COPY_NONE;
      elsif ref_park[other(l)][n] = COPY_OPEN then
        ref_pend[other(l)][n] := true;
        ref_park[other(l)][n] := COPY_NONE;
      elsif ref_park[other(l)][n] = COPY_PASSED then
        ref_park[other(l)][n] := COPY_NONE;
      else
        ref_seen[n] := false;
      endif;
    endif;
    if ref_park[l][n] = COPY_OPEN then
      ref_park[l][n] := good ? COPY_PASSED : COPY_NONE;
    endif;
  endfor;
  ref_advance();
end;

-- positions: a copy whose frame the window has failed no longer counts,
-- though its rollback may still be on the way
function counted(n: num_t): 0 .. 3;
var c: 0 .. 3;
begin
  c := live[n];
  for x: line_t do
    if gen[x] > verdicts_seen[x] then
      if failed[x][verdicts_seen[x]] then
        c := c - undo[x][n];
      endif;
    endif;
  endfor;
  return c;
end;

procedure apply_fill(l: line_t; n: num_t; pending: boolean; g: gen_t);
begin
  if pending then
    assert g >= verdicts_seen[l] "a verdict passed a fill pending on its frame";
    assert g <= verdicts_seen[l] "a fill passed the verdict of its line's previous frame";
    undo[l][n] := undo[l][n] + 1;
  endif;
  live[n] := live[n] + 1;
  assert counted(n) <= 1 "number applied twice";
end;

procedure apply_replay(l: line_t; n: num_t; pending: boolean; g: gen_t; cause: gen_t);
begin
  assert verdicts_seen[other(l)] > cause "replay ahead of its rollback";
  apply_fill(l, n, pending, g);
end;

procedure apply_verdict(l: line_t; good: boolean; g: gen_t);
begin
  assert g = verdicts_seen[l] "verdict out of order at the positions";
  for n: num_t do
    if !good then
      live[n] := live[n] - undo[l][n];
    endif;
    undo[l][n] := 0;
  endfor;
  verdicts_seen[l] := verdicts_seen[l] + 1;
end;

-- output stage: the op's fill, parked copy, verdict and replays for this
-- cycle go in, at most one item goes to the positions, and the copies read
-- for a replay are returned
procedure output(record_slot: boolean; fill_push: boolean; fill_line: line_t;
                 fill_num: num_t; park_push: boolean; park_index: copy_t;
                 verdict_push: boolean; good: boolean; verdict_line: line_t;
                 replay: copies_t; replay_open: copies_t; replay_gen: gen_t;
                 var replay_free: array [line_t] of copies_t);
var defer_empty: boolean;
var bypass: boolean;
var direct: boolean;
var any_replay: boolean;
var first_copy: copy_t;
var queued: copies_t;
var any_queued: boolean;
var head_verdict_left: boolean;
var head_left: copies_t;
var head_copy: copy_t;
var rest_left: boolean;
var any_left: boolean;
var next_take: boolean;
var ride: boolean;
var next_load: boolean;
var defer_pop: boolean;
var load: boolean;
var load_replay: boolean;
var load_line: line_t;
var load_copy: copy_t;
var load_pending: boolean;
var load_gen: gen_t;
var load_cause: gen_t;
var head: defer_t;
begin
  for x: line_t do
    for e: copy_t do
      replay_free[x][e] := false;
    endfor;
  endfor;

  defer_empty := defer_count = 0;
  bypass := verdict_push & defer_empty & !next_valid;

  any_replay := false;
  first_copy := 0;
  for e: copy_t do
    if replay[e] & !any_replay then
      first_copy := e;
      any_replay := true;
    endif;
  endfor;
  direct := bypass & any_replay;
  any_queued := false;
  for e: copy_t do
    queued[e] := replay[e] & !(direct & e = first_copy);
    any_queued := any_queued | queued[e];
  endfor;

  -- head of the deferred queue
  head_verdict_left := false;
  any_left := false;
  rest_left := false;
  head_copy := 0;
  for e: copy_t do
    head_left[e] := false;
  endfor;
  if !defer_empty then
    head := defer[0];
    head_verdict_left := head.verdict & !head_verdict_sent;
    for e: copy_t do
      head_left[e] := head.replay[e] & !head_replays_sent[e];
      if head_left[e] then
        if any_left then
          rest_left := true;
        else
          head_copy := e;
          any_left := true;
        endif;
      endif;
    endfor;
  endif;

  -- the head's verdict first, then its replays, and replays only in cycles
  -- without a record
  next_take := next_valid & (!record_slot | !next_replay);
  ride := record_slot & next_valid & !next_replay;
  next_load := (!next_valid | next_take) & !defer_empty;
  if head_verdict_left then
    defer_pop := next_load & !any_left;
  else
    defer_pop := next_load & !rest_left;
  endif;

  load := next_load | direct;
  load_replay := direct | !head_verdict_left;
  if direct then
    load_line := other(verdict_line);
    load_copy := first_copy;
    load_pending := replay_open[first_copy];
    if load_pending then load_gen := replay_gen; endif;
    load_cause := gen[verdict_line];
  elsif next_load then
    load_line := other(head.line);
    load_copy := head_copy;
    load_pending := head.replay_open[head_copy];
    if load_pending then load_gen := head.replay_gen; endif;
    load_cause := head.gen;
  endif;
  if load & load_replay then
    replay_free[load_line][load_copy] := true;
  endif;

  -- the item for the positions
  if record_slot then
    if ride then
      apply_verdict(next_verdict_line, next_good, next_gen);
    endif;
    if fill_push then
      apply_fill(fill_line, fill_num, true, gen[fill_line]);
    endif;
  elsif next_valid then
    if next_replay & next_pending then
      apply_replay(next_line, copy_num, true, next_gen, next_cause);
    elsif next_replay then
      apply_replay(next_line, copy_num, false, 0, next_cause);
    else
      apply_verdict(next_verdict_line, next_good, next_gen);
    endif;
  elsif bypass then
    apply_verdict(verdict_line, good, gen[verdict_line]);
  endif;

  -- the head's progress
  if defer_pop then
    head_verdict_sent := false;
    for e: copy_t do
      head_replays_sent[e] := false;
    endfor;
  elsif next_load & head_verdict_left then
    head_verdict_sent := true;
  elsif next_load then
    head_replays_sent[head_copy] := true;
  endif;

  -- the next item, with its copy read
  if load then
    next_valid := true;
    next_replay := load_replay;
    if load_replay then
      next_line := load_line;
      next_pending := load_pending;
      next_cause := load_cause;
      copy_num := copies[load_line][load_copy];
      undefine next_good;
      undefine next_verdict_line;
      if load_pending then
        next_gen := load_gen;
      else
        undefine next_gen;
      endif;
    else
      next_good := head.good;
      next_verdict_line := head.line;
      next_gen := head.gen;
      undefine next_line;
      undefine next_pending;
      undefine next_cause;
      undefine copy_num;
    endif;
  elsif next_take then
    next_valid := false;
    undefine next_replay;
    undefine next_good;
    undefine next_verdict_line;
    undefine next_gen;
    undefine next_line;
    undefine next_pending;
    undefine next_cause;
    undefine copy_num;
  endif;

  -- the deferred queue pops its head and takes the new verdict
  if defer_pop then
    for k: 0 .. DEPTH - 2 do
      defer[k] := defer[k + 1];
    endfor;
    undefine defer[DEPTH - 1];
    defer_count := defer_count - 1;
  endif;
  if verdict_push & (!bypass | any_queued) then
    assert defer_count < DEPTH "deferred verdict queue overflow";
    defer[defer_count].verdict := !bypass;
    defer[defer_count].good := good;
    defer[defer_count].line := verdict_line;
    defer[defer_count].gen := gen[verdict_line];
    defer[defer_count].replay := queued;
    defer[defer_count].replay_open := replay_open;
    if exists e: copy_t do queued[e] & replay_open[e] endexists then
      defer[defer_count].replay_gen := replay_gen;
    else
      undefine defer[defer_count].replay_gen;
    endif;
    defer_count := defer_count + 1;
  endif;

  if park_push then
    copies[fill_line][park_index] := fill_num;
  endif;
end;

-- a record in the merge slot, against the state the previous op left
procedure record_op(l: line_t; n: num_t; var result: result_t; var park_push: boolean;
                    var park_index: copy_t);
var k: slot_t;
var below: boolean;
var beyond: boolean;
var pending_own: boolean;
var pending_other: boolean;
var parked_own: boolean;
var room: boolean;
var place: place_t;
begin
  k := n % SPAN;
  below := n < commit_point;
  beyond := n >= commit_point + SPAN;
  pending_own := frame[l].open & pend_mask(l, k);
  pending_other := frame[other(l)].open & pend_mask(other(l), k);
  parked_own := frame[other(l)].open & park_mask(l, k, false);

  room := false;
  park_index := 0;
  for e: copy_t do
    if !park[l][e].valid & !park[l][e].busy & !room then
      room := true;
      park_index := e;
    endif;
  endfor;
  park_push := false;

  if !frame[l].open then
    frame[l].open := true;
    frame[l].count := 0;
    frame[l].beyond := false;
  endif;

  if below | (!beyond & row[k]) then
    if !below & pending_other & !pending_own & !parked_own then
      -- with as many places as a frame has records, a copy must find one
      assert room "no place for a parked copy";
      result := RES_PARK;
      park_push := true;
      place := frame[l].count;
      frame[l].pos[place] := n;
      frame[l].pend[place] := false;
      frame[l].count := frame[l].count + 1;
      park[l][park_index].valid := true;
      park[l][park_index].open := true;
      park[l][park_index].off := n;
      park[l][park_index].pos := place;
    else
      result := RES_DUP;
    endif;
  elsif beyond then
    result := RES_BEYOND;
    frame[l].beyond := true;
  else
    result := RES_ACCEPT;
    row[k] := true;
    place := frame[l].count;
    frame[l].pos[place] := n;
    frame[l].pend[place] := true;
    frame[l].count := frame[l].count + 1;
  endif;
end;

-- a verdict in the merge slot
procedure verdict_op(l: line_t; good: boolean; var replay: copies_t;
                     var replay_open: copies_t);
var o: line_t;
var committed: array [slot_t] of boolean;
var passed_copies: boolean;
var advance: 0 .. SPAN;
var done: boolean;
var k: slot_t;
var failed_row: array [slot_t] of boolean;
begin
  o := other(l);

  -- slots counted as committed: seen, and not pending unless a passed copy
  -- on the other line keeps a failed number
  passed_copies := exists e: copy_t do park[o][e].valid & !park[o][e].open endexists;
  for s: slot_t do
    committed[s] := row[s];
    failed_row[s] := false;
    for x: line_t do
      if frame[x].open & !(good & x = l) then
        if !good & x = l then
          if pend_mask(x, s) & !(park_mask(o, s, false) & !park_mask(o, s, true)) then
            committed[s] := false;
          endif;
        elsif pend_mask(x, s) then
          committed[s] := false;
        endif;
      endif;
    endfor;
    if !good & pend_mask(l, s) & !park_mask(o, s, false) then
      failed_row[s] := true;
    endif;
  endfor;

  -- find-first from the commit point, when this verdict may advance it
  advance := 0;
  if good | passed_copies then
    done := false;
    while !done do
      if advance < SPAN then
        if committed[(commit_point + advance) % SPAN] then
          advance := advance + 1;
        else
          done := true;
        endif;
      else
        done := true;
      endif;
    endwhile;
  endif;

  for s: slot_t do
    if failed_row[s] then row[s] := false; endif;
  endfor;
  for a: 0 .. SPAN - 1 do
    if a < advance then
      row[(commit_point + a) % SPAN] := false;
    endif;
  endfor;
  commit_point := commit_point + advance;

  for e: copy_t do
    replay[e] := false;
    replay_open[e] := false;
  endfor;
  if good then
    if frame[l].beyond then stale := true; endif;
  else
    -- every copy on the other line is replayed, pending on its open frame
    -- when the copy's own frame is still open
    for e: copy_t do
      if park[o][e].valid then
        replay[e] := true;
        if park[o][e].open then
          replay_open[e] := true;
          frame[o].pend[park[o][e].pos] := true;
        endif;
      endif;
    endfor;
  endif;

  -- copies on the other line go, and this line's own open copies pass or go
  for e: copy_t do
    park[o][e].valid := false;
    park[o][e].open := false;
    if park[l][e].valid & park[l][e].open then
      park[l][e].open := false;
      if !good then park[l][e].valid := false; endif;
    endif;
  endfor;

  frame[l].open := false;
  frame[l].count := 0;
  frame[l].beyond := false;
  undefine frame[l].pos;
  undefine frame[l].pend;
end;

procedure free_copies();
begin
  for x: line_t do
    for e: copy_t do
      if !park[x][e].valid then
        undefine park[x][e].off;
        undefine park[x][e].pos;
        if !park[x][e].busy then
          undefine copies[x][e];
        endif;
      endif;
    endfor;
  endfor;
end;

-- one cycle of the merge slot; a token is a record (is_record) or a verdict
procedure cycle(token: boolean; is_record: boolean; l: line_t; n: num_t; good: boolean);
var result: result_t;
var expect: result_t;
var park_push: boolean;
var park_index: copy_t;
var replay: copies_t;
var replay_open: copies_t;
var replay_free: array [line_t] of copies_t;
var replay_gen: gen_t;
begin
  park_push := false;
  park_index := 0;
  result := RES_DUP;
  for e: copy_t do
    replay[e] := false;
    replay_open[e] := false;
  endfor;
  undefine replay_gen;

  if token & is_record then
    expect := ref_classify(l, n);
    record_op(l, n, result, park_push, park_index);
    assert result = expect "record classified otherwise than one at a time";
    ref_record(l, n, expect);
  elsif token then
    failed[l][gen[l]] := !good;
    replay_gen := gen[other(l)];
    verdict_op(l, good, replay, replay_open);
    ref_verdict(l, good);
  endif;

  output(token & is_record, token & is_record & result = RES_ACCEPT, l, n,
         park_push, park_index, token & !is_record, good, l,
         replay, replay_open, replay_gen, replay_free);

  -- copies replayed by this verdict stay in use until they are read out
  for x: line_t do
    for e: copy_t do
      park[x][e].busy := (park[x][e].busy | (token & !is_record & x = other(l) & replay[e]))
                         & !replay_free[x][e];
    endfor;
  endfor;
  free_copies();

  if token & !is_record then
    gen[l] := gen[l] + 1;
  endif;
end;

function lines_done(): boolean;
begin
  return forall x: line_t do frames_left[x] = 0 & sent[x] = 0 endforall;
end;

function output_empty(): boolean;
begin
  return defer_count = 0 & !next_valid;
end;

function all_done(): boolean;
begin
  return lines_done() & queue_count = 0 & output_empty();
end;

-- a line's verdict that waits in the deferred queue; one loaded for the
-- positions travels with a record's fill and needs no hold
function verdict_waits(l: line_t): boolean;
begin
  for k: 0 .. DEPTH - 1 do
    if k < defer_count then
      if defer[k].verdict & defer[k].line = l & !(k = 0 & head_verdict_sent) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function line_head(l: line_t): 0 .. 2 * QUEUE + 2;
begin
  for k: 0 .. 2 * QUEUE + 1 do
    if k < queue_count then
      if queue[k].line = l then return k; endif;
    endif;
  endfor;
  return 2 * QUEUE + 2;
end;

function held(l: line_t): boolean;
var k: 0 .. 2 * QUEUE + 2;
begin
  k := line_head(l);
  if k = 2 * QUEUE + 2 then return false; endif;
  return INTERLOCK & queue[k].is_record & verdict_waits(l);
end;

function line_count(l: line_t): 0 .. 2 * QUEUE + 2;
var c: 0 .. 2 * QUEUE + 2;
begin
  c := 0;
  for k: 0 .. 2 * QUEUE + 1 do
    if k < queue_count then
      if queue[k].line = l then c := c + 1; endif;
    endif;
  endfor;
  return c;
end;

function arrival_ok(l: line_t; a: arrival_t): boolean;
begin
  switch a
  case 0:
    return true;
  case 1:
    return wait[l] = 0 & sent[l] > 0 & sent[l] < MAXREC & first[l] + sent[l] < NUMS;
  case 2, 3:
    return sent[l] > 0;
  else
    return wait[l] = 0 & sent[l] = 0 & frames_left[l] > 0;
  endswitch;
end;

-- a token completes at the line's port and joins its queue; any number
-- opens a frame, and its records are consecutive
procedure arrive(l: line_t; a: arrival_t);
begin
  if a = 1 | a >= ARRIVE_FIRST then
    if a >= ARRIVE_FIRST then first[l] := a - ARRIVE_FIRST; endif;
    queue[queue_count].line := l;
    queue[queue_count].is_record := true;
    queue[queue_count].num := first[l] + sent[l];
    sent[l] := sent[l] + 1;
    undefine queue[queue_count].good;
    queue_count := queue_count + 1;
    wait[l] := REC_GAP - 1;
  elsif a = 2 | a = 3 then
    if a = 2 then
      for k: count_t do
        if k < sent[l] then intact[first[l] + k] := true; endif;
      endfor;
    endif;
    queue[queue_count].line := l;
    queue[queue_count].is_record := false;
    undefine queue[queue_count].num;
    queue[queue_count].good := a = 2;
    queue_count := queue_count + 1;
    sent[l] := 0;
    undefine first[l];
    frames_left[l] := frames_left[l] - 1;
    wait[l] := FRAME_GAP - 1;
  endif;
end;

startstate
begin
  for l: line_t do
    frames_left[l] := FRAMES;
    sent[l] := 0;
    undefine first[l];
    wait[l] := 0;
    gen[l] := 0;
    for g: 0 .. FRAMES - 1 do
      failed[l][g] := false;
    endfor;
    frame[l].open := false;
    frame[l].count := 0;
    undefine frame[l].pos;
    undefine frame[l].pend;
    frame[l].beyond := false;
    for e: copy_t do
      park[l][e].valid := false;
      park[l][e].open := false;
      park[l][e].busy := false;
      undefine park[l][e].off;
      undefine park[l][e].pos;
      undefine copies[l][e];
    endfor;
    verdicts_seen[l] := 0;
    for n: num_t do
      undo[l][n] := 0;
      ref_pend[l][n] := false;
      ref_park[l][n] := COPY_NONE;
    endfor;
  endfor;
  for n: num_t do
    intact[n] := false;
    live[n] := 0;
    ref_seen[n] := false;
  endfor;
  drain := 0;
  undefine queue;
  queue_count := 0;
  commit_point := 0;
  ref_commit_point := 0;
  for s: slot_t do
    row[s] := false;
  endfor;
  stale := false;
  undefine defer;
  defer_count := 0;
  head_verdict_sent := false;
  for e: copy_t do
    head_replays_sent[e] := false;
  endfor;
  next_valid := false;
  undefine next_replay;
  undefine next_good;
  undefine next_verdict_line;
  undefine next_gen;
  undefine next_line;
  undefine next_pending;
  undefine next_cause;
  undefine copy_num;
end;

-- one cycle: the ports add tokens to the line queues, and the merge takes
-- the oldest token whose line is not held, into the merge slot
ruleset a: arrival_t; b: arrival_t do
  rule "cycle"
    !all_done() & arrival_ok(0, a) & arrival_ok(1, b)
  ==>
  var hold: array [line_t] of boolean;
  var head: array [line_t] of 0 .. 2 * QUEUE + 2;
  var take: 0 .. 2 * QUEUE + 2;
  var token: token_t;
  begin
    -- holds come from the output stage as the previous op left it
    for x: line_t do
      hold[x] := INTERLOCK & verdict_waits(x);
    endfor;
    if lines_done() then
      assert drain < DRAIN "line queues and output stage do not drain";
      drain := drain + 1;
    else
      drain := 0;
    endif;

    for x: line_t do
      if wait[x] > 0 then wait[x] := wait[x] - 1; endif;
    endfor;
    arrive(0, a);
    arrive(1, b);

    take := 2 * QUEUE + 2;
    for x: line_t do
      head[x] := line_head(x);
      if head[x] < take then
        if !(hold[x] & queue[head[x]].is_record) then
          take := head[x];
        endif;
      endif;
    endfor;

    if take < 2 * QUEUE + 2 then
      token := queue[take];
      for k: 0 .. 2 * QUEUE do
        if k >= take & k + 1 < queue_count then
          queue[k] := queue[k + 1];
        endif;
      endfor;
      queue_count := queue_count - 1;
      undefine queue[queue_count];
      if token.is_record then
        cycle(true, true, token.line, token.num, false);
      else
        cycle(true, false, token.line, 0, token.good);
      endif;
    else
      cycle(false, false, 0, 0, false);
    endif;

    for x: line_t do
      assert line_count(x) <= QUEUE "line queue overflow, a token is dropped";
    endfor;
  endrule;
endruleset;

rule "done"
  all_done()
==>
begin
  assert stale | forall n: num_t do live[n] = (intact[n] ? 1 : 0) endforall
    "a number with an intact copy is lost or one without is applied";
endrule;

invariant "window agrees with the reference"
  commit_point = ref_commit_point &
  forall n: num_t do
    (n >= commit_point & n < commit_point + SPAN) ->
      (row[n % SPAN] = ref_seen[n] &
       forall x: line_t do
         pend_mask(x, n % SPAN) = ref_pend[x][n] &
         park_mask(x, n % SPAN, false) = (ref_park[x][n] != COPY_NONE) &
         park_mask(x, n % SPAN, true) = (ref_park[x][n] = COPY_OPEN)
       endforall)
  endforall;
