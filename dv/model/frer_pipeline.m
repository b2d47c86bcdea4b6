-- =============================================================================
-- frer_pipeline.m : sdr_frer recovery pipeline, cycle by cycle
-- =============================================================================

-- Two recovery functions and two sequence numbers are enough for frames of
-- one function to meet in every stage. Individual recovery names function 0
-- only and a commit rewrites function 0 only, which still lets every step
-- meet every other on one function and keeps the run short. The scan
-- visits function 0 only, for the same reason. The recovery
-- rule is cut to its dependence on the previous state (take any, duplicate
-- of the last number, otherwise pass), and a parity of operations and of
-- passes shows any update lost between a read and its write. Each rule is
-- one clock cycle. A scan visit may start in any cycle the RTL could start
-- one, so the model also covers every pacing of the scan.

-- =============================================================================
-- Sizes
-- =============================================================================

const
  FUNCS     : 2;
  SEQS      : 2;
  -- cycles a descriptor spends in stage a: map read, use, two lane stages
  A_STAGES  : 4;
  -- the scan reads, then decides four cycles later
  SCAN_AGES : 5;
  DRAIN_MAX : 12;
  -- the one function the scan visits, where both recovery steps meet
  SCAN_FUNC : 0;

type
  func_t  : 0..FUNCS-1;
  seq_t   : 0..SEQS-1;
  mod_t   : 0..1;
  astage_t : 0..A_STAGES-1;
  sage_t  : 0..SCAN_AGES-1;
  pick_t  : 0..FUNCS;          -- FUNCS means the step is not enabled
  mode_e  : enum { RUN, DRAIN, COMMIT_READ, COMMIT_WAIT, COMMIT_WRITE };

  state_t : record
    seq      : seq_t;
    take_any : boolean;
    ops      : mod_t;
    passes   : mod_t;
  endrecord;

  op_t : record
    valid    : boolean;
    func     : func_t;
    -- RAM word read in the map cycle, result computed at the use
    word     : state_t;
    result   : state_t;
    passed   : boolean;
    consumed : boolean;
  endrecord;

  desc_t : record
    valid    : boolean;
    stage    : astage_t;
    seq      : seq_t;
    ind      : op_t;
    rcvy     : op_t;
    -- forwarding chosen in the map cycle from the descriptor before
    fwd_ii   : boolean;
    fwd_ir   : boolean;
    fwd_ri   : boolean;
    fwd_rr   : boolean;
  endrecord;

  owed_t : record
    valid : boolean;
    func  : func_t;
  endrecord;

  scan_t : record
    valid  : boolean;
    func   : func_t;
    word   : state_t;
  endrecord;

-- =============================================================================
-- State
-- =============================================================================

var
  mode    : mode_e;
  drain   : 0..DRAIN_MAX;
  bank_a  : array [func_t] of state_t;
  bank_b  : array [func_t] of state_t;
  fresh   : array [func_t] of boolean;
  expired : array [func_t] of boolean;
  a       : desc_t;
  b       : desc_t;
  -- lane result registers, loaded as a descriptor enters stage b
  ind_res  : state_t;
  ind_pass : boolean;
  rcvy_res : state_t;
  -- lane operations of the descriptor before, for forwarding
  prev_ind  : owed_t;
  prev_rcvy : owed_t;
  -- writes owed to both banks
  ind_wr  : owed_t;
  rcvy_wr : owed_t;
  scan    : array [sage_t] of scan_t;
  touched : boolean;
  -- latent baselines in the scan RAM
  base    : array [func_t] of mod_t;
  commit_func : func_t;
  commit_word : state_t;
  -- ghost: the state in program order, and passes counted by latent tests
  golden  : array [func_t] of state_t;
  counted : array [func_t] of mod_t;

-- =============================================================================
-- Recovery rule and helpers
-- =============================================================================

procedure recover(var st : state_t; s : seq_t; take : boolean; var pass : boolean);
begin
  if take then
    pass := true;
  else
    pass := (s != st.seq);
  endif;
  if pass then
    st.seq := s;
    st.take_any := false;
    st.passes := (st.passes + 1) % 2;
  endif;
  st.ops := (st.ops + 1) % 2;
end;

function same(x : state_t; y : state_t) : boolean;
begin
  return x.seq = y.seq & x.take_any = y.take_any & x.ops = y.ops & x.passes = y.passes;
end;

procedure clear_op(var op : op_t);
begin
  op.valid := false;
  undefine op.func;
  undefine op.word;
  undefine op.result;
  op.passed := false;
  op.consumed := false;
end;

procedure clear_desc(var d : desc_t);
begin
  d.valid := false;
  d.stage := 0;
  undefine d.seq;
  clear_op(d.ind);
  clear_op(d.rcvy);
  d.fwd_ii := false;
  d.fwd_ir := false;
  d.fwd_ri := false;
  d.fwd_rr := false;
end;

procedure clear_owed(var o : owed_t);
begin
  o.valid := false;
  undefine o.func;
end;

procedure clear_scan(var sc : scan_t);
begin
  sc.valid := false;
  undefine sc.func;
  undefine sc.word;
end;

function scan_running() : boolean;
begin
  for g : sage_t do
    if scan[g].valid then
      return true;
    endif;
  endfor;
  return false;
end;

function pipe_empty() : boolean;
begin
  return !a.valid & !b.valid & !ind_wr.valid & !rcvy_wr.valid & !scan_running();
end;

function map_cycle() : boolean;
begin
  return a.valid & a.stage = 0 & (a.ind.valid | a.rcvy.valid);
end;

function a_take() : boolean;
begin
  return mode = RUN & (!a.valid | a.stage = A_STAGES - 1);
end;

function bank_free() : boolean;
begin
  return !map_cycle() & !ind_wr.valid & !rcvy_wr.valid;
end;

-- a frame operation on f from its map read to its last write
function touches(f : func_t) : boolean;
begin
  if a.valid & ((a.ind.valid & a.ind.func = f) | (a.rcvy.valid & a.rcvy.func = f)) then
    return true;
  endif;
  return (ind_wr.valid & ind_wr.func = f) | (rcvy_wr.valid & rcvy_wr.func = f);
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  mode := RUN;
  drain := 0;
  for f : func_t do
    bank_a[f].seq := 0;
    bank_a[f].take_any := true;
    bank_a[f].ops := 0;
    bank_a[f].passes := 0;
    bank_b[f] := bank_a[f];
    golden[f] := bank_a[f];
    fresh[f] := true;
    expired[f] := false;
    base[f] := 0;
    counted[f] := 0;
  endfor;
  clear_desc(a);
  clear_desc(b);
  undefine ind_res;
  undefine rcvy_res;
  ind_pass := false;
  clear_owed(prev_ind);
  clear_owed(prev_rcvy);
  clear_owed(ind_wr);
  clear_owed(rcvy_wr);
  for g : sage_t do
    clear_scan(scan[g]);
  endfor;
  touched := false;
  undefine commit_func;
  undefine commit_word;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

-- A descriptor may be taken with its individual and sequence functions
-- (FUNCS for none) and its number, or a commit token may be taken. go
-- starts a scan visit, timeout chooses whether the reset timeout has run out
-- when the scan decides, and every visit makes a latent test. At a commit,
-- write names the function rewritten and unmapped says whether it had no
-- mapped handle.
procedure cycle(take : boolean; pi : pick_t; pr : pick_t; s : seq_t; token : boolean;
                go : boolean; timeout : boolean; unmapped : boolean; write : func_t);
var pass  : boolean;
    st    : state_t;
    tk    : boolean;
    sc    : scan_t;
    busy  : boolean;
    cancel : boolean;
    prev_rcvy_ok : boolean;
    touch_now : boolean;
    new_a : desc_t;
    set_expired : array [func_t] of boolean;
    clear_flags : array [func_t] of boolean;
begin
  for f : func_t do
    set_expired[f] := false;
    clear_flags[f] := false;
  endfor;
  clear_desc(new_a);

  -- frames on the visited function, as the cycle starts
  touch_now := false;
  if go then
    touch_now := touches(SCAN_FUNC);
  else
    for g : sage_t do
      if scan[g].valid & touches(scan[g].func) then
        touch_now := true;
      endif;
    endfor;
  endif;

  -- bank port: the map cycle's reads, else a write owed, else the scan
  if map_cycle() then
    if a.ind.valid then
      a.ind.word := bank_a[a.ind.func];
    endif;
    if a.rcvy.valid then
      a.rcvy.word := bank_b[a.rcvy.func];
    endif;
    prev_rcvy_ok := prev_rcvy.valid & !(prev_ind.valid & !ind_pass);
    a.fwd_ii := a.ind.valid & prev_ind.valid & prev_ind.func = a.ind.func;
    a.fwd_ir := a.ind.valid & prev_rcvy_ok & prev_rcvy.func = a.ind.func;
    a.fwd_ri := a.rcvy.valid & prev_ind.valid & prev_ind.func = a.rcvy.func;
    a.fwd_rr := a.rcvy.valid & prev_rcvy_ok & prev_rcvy.func = a.rcvy.func;
    if go then
      error "scan started in a map cycle";
    endif;
  elsif ind_wr.valid then
    bank_a[ind_wr.func] := ind_res;
    bank_b[ind_wr.func] := ind_res;
    clear_owed(ind_wr);
  elsif rcvy_wr.valid then
    bank_a[rcvy_wr.func] := rcvy_res;
    bank_b[rcvy_wr.func] := rcvy_res;
    clear_owed(rcvy_wr);
  elsif go then
    scan[0].valid := true;
    scan[0].func := SCAN_FUNC;
    scan[0].word := bank_a[SCAN_FUNC];
  endif;

  -- use, in program order: individual, then sequence recovery
  if a.valid & a.stage = 1 then
    if a.ind.valid then
      if a.fwd_ii then
        a.ind.word := ind_res;
      endif;
      if a.fwd_ir then
        a.ind.word := rcvy_res;
      endif;
      if !same(a.ind.word, golden[a.ind.func]) then
        error "individual recovery read a stale word";
      endif;
      st := a.ind.word;
      tk := st.take_any | fresh[a.ind.func] | expired[a.ind.func];
      recover(st, a.seq, tk, pass);
      a.ind.consumed := tk;
      a.ind.passed := pass;
      a.ind.result := st;
      golden[a.ind.func] := st;
    endif;
    if a.rcvy.valid then
      if a.fwd_ri then
        a.rcvy.word := ind_res;
      endif;
      if a.fwd_rr then
        a.rcvy.word := rcvy_res;
      endif;
      st := a.rcvy.word;
      tk := st.take_any | fresh[a.rcvy.func] | expired[a.rcvy.func];
      recover(st, a.seq, tk, pass);
      a.rcvy.consumed := tk;
      a.rcvy.passed := pass;
      a.rcvy.result := st;
      if !a.ind.valid | a.ind.passed then
        if !same(a.rcvy.word, golden[a.rcvy.func]) then
          error "sequence recovery read a stale word";
        endif;
        golden[a.rcvy.func] := st;
      endif;
    endif;
    undefine a.ind.word;
    undefine a.rcvy.word;
    a.fwd_ii := false;
    a.fwd_ir := false;
    a.fwd_ri := false;
    a.fwd_rr := false;
    clear_owed(prev_ind);
    clear_owed(prev_rcvy);
    if a.ind.valid then
      prev_ind.valid := true;
      prev_ind.func := a.ind.func;
    endif;
    if a.rcvy.valid then
      prev_rcvy.valid := true;
      prev_rcvy.func := a.rcvy.func;
    endif;
  endif;

  -- stage b: verdict, take-any clears, a cancelled sequence write
  if b.valid then
    cancel := b.ind.valid & !ind_pass;
    if b.ind.valid & b.ind.consumed then
      clear_flags[b.ind.func] := true;
    endif;
    if b.rcvy.valid & !cancel & b.rcvy.consumed then
      clear_flags[b.rcvy.func] := true;
    endif;
    if cancel then
      clear_owed(rcvy_wr);
    endif;
  endif;

  -- scan decision, with the frames that touched the function since its read
  sc := scan[SCAN_AGES-1];
  if sc.valid then
    busy := touched | touch_now;
    -- latent test on a snapshot, which frames in flight only move forward
    counted[sc.func] := (counted[sc.func] + sc.word.passes - base[sc.func] + 2) % 2;
    base[sc.func] := sc.word.passes;
    if !busy then
      if !same(sc.word, golden[sc.func]) then
        error "scan read a stale word of an idle function";
      endif;
      if timeout & !(sc.word.take_any | fresh[sc.func] | expired[sc.func]) then
        set_expired[sc.func] := true;
      endif;
    endif;
  endif;
  if go then
    touched := touch_now;
  else
    touched := touched | touch_now;
  endif;

  -- the descriptor taken in this cycle, its map read now
  if take then
    new_a.valid := true;
    new_a.stage := 0;
    new_a.seq := s;
    if pi != FUNCS then
      new_a.ind.valid := true;
      new_a.ind.func := pi;
    endif;
    -- a tagged frame whose two steps name one function runs as one operation
    if pr != FUNCS & pr != pi then
      new_a.rcvy.valid := true;
      new_a.rcvy.func := pr;
    endif;
  endif;
  if token then
    mode := DRAIN;
    drain := 0;
  endif;

  -- commit: drain, mark functions with no mapped handle, one rewrite
  switch mode
  case DRAIN:
    if pipe_empty() then
      mode := COMMIT_READ;
    elsif !token then
      if drain = DRAIN_MAX then
        error "commit drain did not finish";
      endif;
      drain := drain + 1;
    endif;
  case COMMIT_READ:
    if !pipe_empty() then
      error "frame or scan in flight during a commit";
    endif;
    if unmapped then
      fresh[write] := true;
    endif;
    commit_func := write;
    commit_word := bank_a[write];
    clear_owed(prev_ind);
    clear_owed(prev_rcvy);
    mode := COMMIT_WAIT;
  case COMMIT_WAIT:
    mode := COMMIT_WRITE;
  case COMMIT_WRITE:
    -- the rewrite keeps the dynamic state and clears the latent count
    commit_word.passes := 0;
    bank_a[commit_func] := commit_word;
    bank_b[commit_func] := commit_word;
    golden[commit_func] := commit_word;
    base[commit_func] := 0;
    counted[commit_func] := 0;
    undefine commit_func;
    undefine commit_word;
    mode := RUN;
  else
  endswitch;

  -- flag updates become visible next cycle
  for f : func_t do
    if clear_flags[f] then
      fresh[f] := false;
      expired[f] := false;
    endif;
    if set_expired[f] then
      if clear_flags[f] then
        error "scan expiry met a take-any clear";
      endif;
      expired[f] := true;
    endif;
  endfor;

  -- advance: a to b with its results in the lane registers, b leaves
  clear_desc(b);
  if a.valid & a.stage = A_STAGES - 1 then
    if ind_wr.valid | rcvy_wr.valid then
      error "a write still owed when the next result is due";
    endif;
    b := a;
    undefine b.seq;
    undefine b.ind.result;
    undefine b.rcvy.result;
    b.ind.passed := false;
    b.rcvy.passed := false;
    if a.ind.valid then
      ind_res := a.ind.result;
      ind_pass := a.ind.passed;
      ind_wr.valid := true;
      ind_wr.func := a.ind.func;
    endif;
    if a.rcvy.valid then
      rcvy_res := a.rcvy.result;
      rcvy_wr.valid := true;
      rcvy_wr.func := a.rcvy.func;
    endif;
    clear_desc(a);
  elsif a.valid then
    a.stage := a.stage + 1;
  endif;
  if take then
    a := new_a;
  endif;
  for g := SCAN_AGES-1 to 1 by -1 do
    scan[g] := scan[g-1];
  endfor;
  clear_scan(scan[0]);
  if !scan_running() then
    touched := false;
  endif;

  -- lane results nobody can read any more
  if !prev_ind.valid & !ind_wr.valid & !b.valid then
    undefine ind_res;
    ind_pass := false;
  endif;
  if !prev_rcvy.valid & !rcvy_wr.valid then
    undefine rcvy_res;
  endif;
end;

function deciding() : boolean;
begin
  return scan[SCAN_AGES-1].valid;
end;

function may_go() : boolean;
begin
  return mode = RUN & bank_free() & !scan_running();
end;

ruleset go : boolean; timeout : boolean do
  rule "clock"
    mode != COMMIT_READ & (may_go() | !go) & (deciding() | !timeout)
  ==>
  begin
    cycle(false, FUNCS, FUNCS, 0, false, go, timeout, false, 0);
  end;
endruleset;

ruleset pi : pick_t; pr : pick_t; s : seq_t; go : boolean; timeout : boolean do
  rule "clock with a descriptor"
    a_take() & (pi = 0 | pi = FUNCS) & (pi != FUNCS | pr != FUNCS | s = 0)
    & (may_go() | !go) & (deciding() | !timeout)
  ==>
  begin
    cycle(true, pi, pr, s, false, go, timeout, false, 0);
  end;
endruleset;

ruleset go : boolean; timeout : boolean do
  rule "clock with a commit token"
    a_take() & (may_go() | !go) & (deciding() | !timeout)
  ==>
  begin
    cycle(false, FUNCS, FUNCS, 0, true, go, timeout, false, 0);
  end;
endruleset;

ruleset unmapped : boolean do
  rule "clock with a commit write"
    mode = COMMIT_READ
  ==>
  begin
    cycle(false, FUNCS, FUNCS, 0, false, false, false, unmapped, 0);
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

-- With nothing in flight the banks agree with each other and with program
-- order, and every pass is in exactly one latent period.
invariant "banks match program order when idle"
  !pipe_empty() | forall f : func_t do
    same(bank_a[f], golden[f]) & same(bank_b[f], golden[f])
    & (counted[f] + bank_a[f].passes - base[f] + 2) % 2 = golden[f].passes
  endforall;
