-- classify and update pipeline of the sequence window, cycle by cycle.
-- A slot of the bitmap stands for the number n with n mod SPAN, relative to
-- the commit point E. A good verdict commits its numbers, and the advance of E
-- over committed numbers (a find-first) lands ADVANCE cycles later. Each
-- token's result is compared with the result of a one-at-a-time reference.

const
  NUMS: 6;
  SPAN: 3;
  TOKENS: 8;
  ADVANCE: 2;
  FORWARD_E: true;   -- classification sees the advance still in flight

type
  num_t: 0 .. NUMS - 1;
  ptr_t: 0 .. NUMS;
  slot_t: 0 .. SPAN - 1;
  line_t: 0 .. 1;
  result_t: enum { RES_DUP, RES_ACCEPT, RES_BEYOND };
  state_t: record
    commit_point: ptr_t;
    seen: array [slot_t] of boolean;
    pend: array [line_t] of array [num_t] of boolean;
  end;

var
  ref: state_t;
  pipe: state_t;
  advance_valid: boolean;
  advance_count: 0 .. ADVANCE;
  tokens_left: 0 .. TOKENS;

function classify_state(var s: state_t; l: line_t; n: num_t; e: ptr_t): result_t;
begin
  if n < e then
    return RES_DUP;
  elsif n >= e + SPAN then
    return RES_BEYOND;
  elsif s.seen[n % SPAN] then
    return RES_DUP;
  else
    return RES_ACCEPT;
  endif;
end;

procedure accept(var s: state_t; l: line_t; n: num_t);
begin
  s.seen[n % SPAN] := true;
  s.pend[l][n] := true;
end;

function committed_at(var s: state_t; e: ptr_t): boolean;
begin
  return e < NUMS & s.seen[e % SPAN] & !s.pend[0][e] & !s.pend[1][e];
end;

-- find-first: where E lands after every committed number below it
function advanced(var s: state_t): ptr_t;
var e: ptr_t;
var done: boolean;
begin
  e := s.commit_point;
  done := false;
  while !done do
    if e < s.commit_point + SPAN & committed_at(s, e) then
      e := e + 1;
    else
      done := true;
    endif;
  endwhile;
  return e;
end;

procedure retire(var s: state_t; e: ptr_t);
begin
  while s.commit_point < e do
    s.seen[s.commit_point % SPAN] := false;
    s.commit_point := s.commit_point + 1;
  endwhile;
end;

procedure close_frame(var s: state_t; l: line_t; good: boolean);
begin
  for n: num_t do
    if s.pend[l][n] then
      s.pend[l][n] := false;
      if !good & n >= s.commit_point & n < s.commit_point + SPAN then
        s.seen[n % SPAN] := false;
      endif;
    endif;
  endfor;
end;

startstate
begin
  ref.commit_point := 0;
  pipe.commit_point := 0;
  for k: slot_t do
    ref.seen[k] := false;
    pipe.seen[k] := false;
  endfor;
  for l: line_t do
    for n: num_t do
      ref.pend[l][n] := false;
      pipe.pend[l][n] := false;
    endfor;
  endfor;
  advance_valid := false;
  advance_count := 0;
  tokens_left := TOKENS;
end;

-- one cycle: the advance in flight ages, then at most one token is handled
procedure tick();
begin
  if advance_valid then
    if advance_count = 1 then
      retire(pipe, advanced(pipe));
      advance_valid := false;
      advance_count := 0;
    else
      advance_count := advance_count - 1;
    endif;
  endif;
end;

-- what classification sees: the advance in flight is forwarded, E and the
-- slots that it frees together
function pipe_view(): state_t;
var v: state_t;
begin
  v := pipe;
  if FORWARD_E then
    retire(v, advanced(v));
  endif;
  return v;
end;

ruleset l: line_t; n: num_t do
  rule "record"
    tokens_left > 0
  ==>
  var expect: result_t;
  var got: result_t;
  var view: state_t;
  begin
    tick();
    view := pipe_view();
    expect := classify_state(ref, l, n, ref.commit_point);
    got := classify_state(view, l, n, view.commit_point);
    assert expect = got "token classified otherwise than one at a time";
    if expect = RES_ACCEPT then
      accept(ref, l, n);
    endif;
    if got = RES_ACCEPT then
      -- a slot freed by an advance in flight is reused at once
      if FORWARD_E then
        retire(pipe, advanced(pipe));
        advance_valid := false;
        advance_count := 0;
      endif;
      accept(pipe, l, n);
    endif;
    tokens_left := tokens_left - 1;
  endrule;
endruleset;

ruleset l: line_t; good: boolean do
  rule "verdict"
    tokens_left > 0 & exists n: num_t do ref.pend[l][n] endexists
  ==>
    tick();
    close_frame(ref, l, good);
    retire(ref, advanced(ref));
    close_frame(pipe, l, good);
    advance_valid := true;
    advance_count := ADVANCE;
    tokens_left := tokens_left - 1;
  endrule;
endruleset;

rule "idle cycle"
  advance_valid
==>
  tick();
endrule;

rule "done"
  tokens_left = 0 & !advance_valid
==>
endrule;

invariant "pipeline settles to the reference"
  !advance_valid -> (pipe.commit_point = ref.commit_point &
    forall k: slot_t do pipe.seen[k] = ref.seen[k] endforall);
