-- =============================================================================
-- frer_recovery.m : FRER recovery rules across paths and commits
-- =============================================================================

-- The sequence space is cut from 2^16 to N numbers, so the wrap is crossed
-- within K frames. Every path delivers in order, and a copy trails the
-- generator by at most SKEW numbers, which keeps it inside the signed range
-- of d as a 16-bit number is kept inside it by the network.

-- =============================================================================
-- Sizes
-- =============================================================================

const
  N     : 8;
  HMAX  : 3;
  K     : 9;
  PATHS : 3;
  DEPTH : 1;
  SKEW  : 2;
  REPLAYS : 1;
  EVENTS  : 1;

type
  seq_t    : 0..N-1;
  id_t     : 0..K-1;
  count_t  : 0..K;
  hist_t   : 1..HMAX;
  pos_t    : 0..HMAX-1;
  path_t   : 0..PATHS-1;
  slot_t   : 0..DEPTH-1;
  fill_t   : 0..DEPTH;
  send_t   : 1..7;
  delta_t  : -N..N;

  queue_t : record
    fill  : fill_t;
    frame : array [slot_t] of id_t;
  endrecord;

  func_t : record
    match    : boolean;
    history  : hist_t;
    seq      : seq_t;
    take_any : boolean;
    seen     : array [pos_t] of boolean;
    -- ghost: frame ids passed since the last take-any and the last one
    passed   : array [id_t] of boolean;
    has_last : boolean;
    last     : id_t;
  endrecord;

-- =============================================================================
-- State
-- =============================================================================

var
  generated : count_t;
  replays   : 0..REPLAYS;
  -- commits and timeouts left in this run
  events    : 0..EVENTS;
  queue     : array [path_t] of queue_t;
  -- handle of path p maps to the sequence recovery function
  mapped    : array [path_t] of boolean;
  -- path 0 also has individual recovery
  ind       : func_t;
  rcvy      : func_t;

-- =============================================================================
-- Recovery rules
-- =============================================================================

function seq_of(id : id_t) : seq_t;
begin
  return id % N;
end;

-- (s - r) mod N as a signed number
function delta(s : seq_t; r : seq_t) : delta_t;
var d : delta_t;
begin
  d := (s - r + N) % N;
  if d >= N / 2 then
    d := d - N;
  endif;
  return d;
end;

procedure take_any_reset(var f : func_t);
begin
  f.take_any := true;
  for i : id_t do
    f.passed[i] := false;
  endfor;
  f.has_last := false;
  f.last := 0;
end;

-- Ghost check: vector recovery never passes a frame id twice between two
-- resets, and match recovery never passes the number it passed last.
procedure ghost_pass(var f : func_t; id : id_t);
begin
  if !f.match then
    if f.passed[id] then
      error "vector recovery passed a frame id twice within its history";
    endif;
  elsif f.has_last & id = f.last then
    error "match recovery passed the same number twice in a row";
  endif;
  f.passed[id] := true;
  f.has_last := true;
  f.last := id;
end;

-- returns true when the frame passes
function recover(var f : func_t; id : id_t) : boolean;
var s : seq_t;
    d : delta_t;
begin
  s := seq_of(id);

  -- take any
  if f.take_any then
    f.seq := s;
    for i : pos_t do
      f.seen[i] := (i = 0);
    endfor;
    f.take_any := false;
    ghost_pass(f, id);
    return true;
  endif;

  d := delta(s, f.seq);

  -- match
  if f.match then
    if d = 0 then
      return false;
    endif;
    f.seq := s;
    ghost_pass(f, id);
    return true;
  endif;

  -- rogue
  if d >= f.history | d <= -f.history then
    return false;
  endif;

  -- at or behind the last number
  if d <= 0 then
    if f.seen[-d] then
      return false;
    endif;
    f.seen[-d] := true;
    ghost_pass(f, id);
    return true;
  endif;

  -- ahead: shift the history up by d
  for i := HMAX-1 to 0 by -1 do
    if i >= d then
      f.seen[i] := f.seen[i - d];
    else
      f.seen[i] := false;
    endif;
  endfor;
  f.seen[0] := true;
  f.seq := s;
  ghost_pass(f, id);
  return true;
end;

-- A commit that rewrites a function keeps its dynamic state. Positions past
-- a shorter history are dropped and new positions of a longer one are seen.
-- Match recovery keeps no history, so a switch to vector recovery marks every
-- position seen. A switch either way starts the ghost over, because match
-- recovery passes an older number again by design.
procedure rewrite(var f : func_t; h : hist_t; m : boolean);
begin
  for i : pos_t do
    if i >= h | i >= f.history | (f.match & !m) then
      f.seen[i] := true;
    endif;
  endfor;
  if f.match != m then
    for i : id_t do
      f.passed[i] := false;
    endfor;
    f.has_last := false;
  endif;
  f.history := h;
  f.match := m;
end;

function any_mapped() : boolean;
begin
  for p : path_t do
    if mapped[p] then
      return true;
    endif;
  endfor;
  return false;
end;

-- =============================================================================
-- Start
-- =============================================================================

procedure init_func(var f : func_t; h : hist_t);
begin
  f.match := false;
  f.history := h;
  f.seq := 0;
  for i : pos_t do
    f.seen[i] := true;
  endfor;
  take_any_reset(f);
end;

procedure init(first : path_t; count : 0..PATHS);
begin
  generated := 0;
  replays := 0;
  events := EVENTS;
  for p : path_t do
    queue[p].fill := 0;
    undefine queue[p].frame;
    mapped[p] := (p >= first & p < first + count);
  endfor;
  init_func(ind, 2);
  init_func(rcvy, HMAX);
end;

startstate "paths 0 and 1 mapped"
begin
  init(0, 2);
end;

-- the single commit of a run then maps the first handle
startstate "no handle mapped"
begin
  init(0, 0);
end;

-- =============================================================================
-- Generator and paths
-- =============================================================================

-- The generator sends the next frame on a chosen set of paths. A path that
-- is not chosen loses it.
function chosen(send : send_t; p : path_t) : boolean;
begin
  if p = 0 then
    return send % 2 = 1;
  elsif p = 1 then
    return (send / 2) % 2 = 1;
  else
    return (send / 4) % 2 = 1;
  endif;
end;

ruleset send : send_t do
  rule "generate"
    generated < K
    & forall p : path_t do
        !chosen(send, p) | (queue[p].fill < DEPTH)
      endforall
  ==>
  begin
    for p : path_t do
      if chosen(send, p) then
        queue[p].frame[queue[p].fill] := generated;
        queue[p].fill := queue[p].fill + 1;
      endif;
    endfor;
    generated := generated + 1;

    -- ids that can no longer arrive leave the ghost, to keep states few
    for i : id_t do
      if i + SKEW < generated then
        ind.passed[i] := false;
        rcvy.passed[i] := false;
      endif;
    endfor;
  end;
endruleset;

-- A faulty path repeats an older frame, which individual recovery must catch
-- on path 0 and sequence recovery on the others.
ruleset p : path_t; back : 1..SKEW do
  rule "replay"
    replays < REPLAYS & queue[p].fill < DEPTH & generated >= back
  ==>
  begin
    queue[p].frame[queue[p].fill] := generated - back;
    queue[p].fill := queue[p].fill + 1;
    replays := replays + 1;
  end;
endruleset;

ruleset p : path_t do
  rule "deliver"
    queue[p].fill > 0
    & generated - queue[p].frame[0] <= SKEW
  ==>
  var id : id_t;
      pass : boolean;
  begin
    id := queue[p].frame[0];
    for i : slot_t do
      if i + 1 < queue[p].fill then
        queue[p].frame[i] := queue[p].frame[i + 1];
      endif;
    endfor;
    queue[p].fill := queue[p].fill - 1;
    undefine queue[p].frame[queue[p].fill];

    -- unmapped handles pass the stream units unchanged
    if mapped[p] then
      pass := true;
      if p = 0 then
        pass := recover(ind, id);
      endif;
      if pass then
        pass := recover(rcvy, id);
      endif;
    endif;
  end;

  -- a copy that trails too far is dropped by the network
  rule "expire in network"
    queue[p].fill > 0
    & generated - queue[p].frame[0] > SKEW
  ==>
  begin
    for i : slot_t do
      if i + 1 < queue[p].fill then
        queue[p].frame[i] := queue[p].frame[i + 1];
      endif;
    endfor;
    queue[p].fill := queue[p].fill - 1;
    undefine queue[p].frame[queue[p].fill];
  end;
endruleset;

-- =============================================================================
-- Reset timeout
-- =============================================================================

rule "reset timeout"
  events > 0 & !rcvy.take_any
==>
begin
  events := events - 1;
  take_any_reset(rcvy);
end;

-- =============================================================================
-- Commits
-- =============================================================================

-- A commit either maps or unmaps one handle or rewrites the function. Only a
-- function with no mapped handle before the commit takes any number.
ruleset p : path_t do
  rule "commit map"
    events > 0
  ==>
  var before : boolean;
  begin
    events := events - 1;
    before := any_mapped();
    mapped[p] := !mapped[p];
    if !before then
      take_any_reset(rcvy);
    endif;
  end;
endruleset;

ruleset h : hist_t; m : boolean do
  rule "commit rewrite"
    events > 0
  ==>
  var before : boolean;
  begin
    events := events - 1;
    before := any_mapped();
    rewrite(rcvy, h, m);
    if !before then
      take_any_reset(rcvy);
    endif;
  end;
endruleset;

rule "all frames delivered"
  generated = K & forall p : path_t do queue[p].fill = 0 endforall
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "history length in range"
  rcvy.history >= 1 & rcvy.history <= HMAX;

-- Every frame leaves the network, so the model always ends with all queues
-- empty and no rule left to fire but commits and timeouts.
invariant "queues bounded"
  forall p : path_t do queue[p].fill <= DEPTH endforall;
