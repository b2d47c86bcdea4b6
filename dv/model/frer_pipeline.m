-- =============================================================================
-- frer_pipeline.m : sdr_frer recovery pipeline, cycle by cycle
-- =============================================================================

-- Two recovery functions and two sequence numbers are enough for frames of
-- one function to meet in every stage. Individual recovery names function 0
-- only and a commit rewrites function 0 only, which still lets every step
-- meet every other on one function and keeps the run near five minutes. The recovery rule is cut to its
-- dependence on the previous state (take any, duplicate of the last number,
-- otherwise pass), and a parity of operations and of passes shows any
-- update lost between a read and its write. Each rule is one clock cycle.

-- =============================================================================
-- Sizes and slots
-- =============================================================================

const
  FUNCS     : 2;
  SEQS      : 2;
  AGES      : 8;
  -- ages of a descriptor's operations, counted from its state read at phase 2
  AGE_USE   : 2;
  AGE_CLEAR : 5;
  AGE_WR_IND  : 6;
  AGE_WR_RCVY : 7;
  -- the scan reads at phase 3 and decides four cycles later
  SCAN_AGES : 5;
  DRAIN_MAX : 12;

type
  func_t  : 0..FUNCS-1;
  seq_t   : 0..SEQS-1;
  mod_t   : 0..1;
  age_t   : 0..AGES-1;
  sage_t  : 0..SCAN_AGES-1;
  phase_t : 0..3;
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
    seq      : seq_t;
    -- individual and sequence recovery name the same function
    merged   : boolean;
    -- RAM word read at age 0
    word     : state_t;
    -- result, forwarded and written from age 5 on
    result   : state_t;
    passed   : boolean;
    consumed : boolean;
    cancel   : boolean;
  endrecord;

  scan_t : record
    valid  : boolean;
    func   : func_t;
    word   : state_t;
    busy   : boolean;
  endrecord;

-- =============================================================================
-- State
-- =============================================================================

var
  phase   : phase_t;
  mode    : mode_e;
  drain   : 0..DRAIN_MAX;
  bank_a  : array [func_t] of state_t;
  bank_b  : array [func_t] of state_t;
  fresh   : array [func_t] of boolean;
  expired : array [func_t] of boolean;
  ind     : array [age_t] of op_t;
  rcvy    : array [age_t] of op_t;
  scan    : array [sage_t] of scan_t;
  scan_ptr : func_t;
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

function same(a : state_t; b : state_t) : boolean;
begin
  return a.seq = b.seq & a.take_any = b.take_any & a.ops = b.ops & a.passes = b.passes;
end;

procedure clear_op(var op : op_t);
begin
  op.valid := false;
  undefine op.func;
  undefine op.seq;
  op.merged := false;
  undefine op.word;
  undefine op.result;
  op.passed := false;
  op.consumed := false;
  op.cancel := false;
end;

procedure clear_scan(var sc : scan_t);
begin
  sc.valid := false;
  undefine sc.func;
  undefine sc.word;
  sc.busy := false;
end;

function pipe_empty() : boolean;
begin
  for a : age_t do
    if ind[a].valid | rcvy[a].valid then
      return false;
    endif;
  endfor;
  for a : sage_t do
    if scan[a].valid then
      return false;
    endif;
  endfor;
  return true;
end;

-- a frame operation that has read f and not yet written it
function touches(a : age_t; f : func_t) : boolean;
begin
  return (ind[a].valid & ind[a].func = f) | (rcvy[a].valid & rcvy[a].func = f);
end;

-- The word an operation works on: the RAM word, replaced by the result of the
-- descriptor one interval ahead when it named the same function. That
-- descriptor writes at this cycle and the next, after this one read.
procedure forward(var op : op_t);
begin
  if ind[AGE_WR_IND].valid & ind[AGE_WR_IND].func = op.func then
    op.word := ind[AGE_WR_IND].result;
  endif;
  if rcvy[AGE_WR_IND].valid & !rcvy[AGE_WR_IND].cancel & rcvy[AGE_WR_IND].func = op.func then
    op.word := rcvy[AGE_WR_IND].result;
  endif;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  phase := 0;
  mode := RUN;
  drain := 0;
  scan_ptr := 0;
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
  for a : age_t do
    clear_op(ind[a]);
    clear_op(rcvy[a]);
  endfor;
  for a : sage_t do
    clear_scan(scan[a]);
  endfor;
  undefine commit_func;
  undefine commit_word;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

-- At phase 2 a descriptor may enter with its individual and sequence
-- functions (FUNCS for none) and its number, or a commit token may arrive.
-- timeout chooses whether the reset timeout has run out when the scan
-- decides, and every scan makes a latent test. At a commit, write names the
-- function rewritten and unmapped says whether it had no mapped handle.
procedure cycle(pi : pick_t; pr : pick_t; s : seq_t; token : boolean;
                timeout : boolean; unmapped : boolean; write : func_t);
var a_use : 0..2;
    b_use : 0..2;
    pass  : boolean;
    st    : state_t;
    take  : boolean;
    sc    : scan_t;
    set_expired : array [func_t] of boolean;
    clear_flags : array [func_t] of boolean;
begin
  a_use := 0;
  b_use := 0;
  for f : func_t do
    set_expired[f] := false;
    clear_flags[f] := false;
  endfor;

  -- issue into age 0, state reads at phase 2
  if pi != FUNCS then
    ind[0].valid := true;
    ind[0].func := pi;
    ind[0].seq := s;
    ind[0].merged := (pi = pr);
  endif;
  if pr != FUNCS & pr != pi then
    rcvy[0].valid := true;
    rcvy[0].func := pr;
    rcvy[0].seq := s;
  endif;
  if token then
    mode := DRAIN;
    drain := 0;
  endif;

  -- RAM reads
  if ind[0].valid then
    ind[0].word := bank_a[ind[0].func];
    a_use := a_use + 1;
  endif;
  if rcvy[0].valid then
    rcvy[0].word := bank_b[rcvy[0].func];
    b_use := b_use + 1;
  endif;

  -- compute at the use stage, in program order: individual, then sequence
  if ind[AGE_USE].valid then
    forward(ind[AGE_USE]);
    if !same(ind[AGE_USE].word, golden[ind[AGE_USE].func]) then
      error "individual recovery read a stale word";
    endif;
    st := ind[AGE_USE].word;
    take := st.take_any | fresh[ind[AGE_USE].func] | expired[ind[AGE_USE].func];
    recover(st, ind[AGE_USE].seq, take, pass);
    ind[AGE_USE].consumed := take;
    ind[AGE_USE].passed := pass;
    -- a merged sequence step finds the number just passed
    if ind[AGE_USE].merged & pass then
      recover(st, ind[AGE_USE].seq, false, pass);
      if pass then
        error "merged sequence step passed a number individual recovery just passed";
      endif;
      ind[AGE_USE].passed := false;
    endif;
    ind[AGE_USE].result := st;
    golden[ind[AGE_USE].func] := st;
  endif;
  if rcvy[AGE_USE].valid then
    forward(rcvy[AGE_USE]);
    if ind[AGE_USE].valid & !ind[AGE_USE].passed then
      rcvy[AGE_USE].cancel := true;
      rcvy[AGE_USE].result := rcvy[AGE_USE].word;
    else
      if !same(rcvy[AGE_USE].word, golden[rcvy[AGE_USE].func]) then
        error "sequence recovery read a stale word";
      endif;
      st := rcvy[AGE_USE].word;
      take := st.take_any | fresh[rcvy[AGE_USE].func] | expired[rcvy[AGE_USE].func];
      recover(st, rcvy[AGE_USE].seq, take, pass);
      rcvy[AGE_USE].consumed := take;
      rcvy[AGE_USE].passed := pass;
      rcvy[AGE_USE].result := st;
      golden[rcvy[AGE_USE].func] := st;
    endif;
  endif;

  -- take-any flags clear one cycle after the result
  if ind[AGE_CLEAR].valid & ind[AGE_CLEAR].consumed then
    clear_flags[ind[AGE_CLEAR].func] := true;
  endif;
  if rcvy[AGE_CLEAR].valid & !rcvy[AGE_CLEAR].cancel & rcvy[AGE_CLEAR].consumed then
    clear_flags[rcvy[AGE_CLEAR].func] := true;
  endif;

  -- scan read at phase 3, with the frame operations still to write
  if phase = 3 & mode = RUN then
    scan[0].valid := true;
    scan[0].func := scan_ptr;
    scan[0].word := bank_a[scan_ptr];
    scan[0].busy := false;
    for a : age_t do
      if a >= 1 & a <= 5 & touches(a, scan_ptr) then
        scan[0].busy := true;
      endif;
    endfor;
    a_use := a_use + 1;
    scan_ptr := (scan_ptr + 1) % FUNCS;
  endif;

  -- scan decision
  sc := scan[SCAN_AGES-1];
  if sc.valid then
    -- latent test on a snapshot, which frames in flight only move forward
    counted[sc.func] := (counted[sc.func] + sc.word.passes - base[sc.func] + 2) % 2;
    base[sc.func] := sc.word.passes;
    if !sc.busy then
      if !same(sc.word, golden[sc.func]) then
        error "scan read a stale word of an idle function";
      endif;
      if timeout & !(sc.word.take_any | fresh[sc.func] | expired[sc.func]) then
        set_expired[sc.func] := true;
      endif;
    endif;
  endif;

  -- RAM writes, to both banks
  if ind[AGE_WR_IND].valid then
    bank_a[ind[AGE_WR_IND].func] := ind[AGE_WR_IND].result;
    bank_b[ind[AGE_WR_IND].func] := ind[AGE_WR_IND].result;
    a_use := a_use + 1;
    b_use := b_use + 1;
  endif;
  if rcvy[AGE_WR_RCVY].valid & !rcvy[AGE_WR_RCVY].cancel then
    bank_a[rcvy[AGE_WR_RCVY].func] := rcvy[AGE_WR_RCVY].result;
    bank_b[rcvy[AGE_WR_RCVY].func] := rcvy[AGE_WR_RCVY].result;
    a_use := a_use + 1;
    b_use := b_use + 1;
  endif;

  -- commit: drain, mark functions with no mapped handle, one rewrite
  switch mode
  case DRAIN:
    if pipe_empty() then
      mode := COMMIT_READ;
    else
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
    a_use := a_use + 1;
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
    a_use := a_use + 1;
    b_use := b_use + 1;
    undefine commit_func;
    undefine commit_word;
    mode := RUN;
  else
  endswitch;

  if a_use > 1 | b_use > 1 then
    error "two accesses to one state bank in a cycle";
  endif;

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

  -- advance every stage
  for a := AGES-1 to 1 by -1 do
    ind[a] := ind[a-1];
    rcvy[a] := rcvy[a-1];
  endfor;
  clear_op(ind[0]);
  clear_op(rcvy[0]);
  for a := SCAN_AGES-1 to 1 by -1 do
    scan[a] := scan[a-1];
  endfor;
  clear_scan(scan[0]);
  phase := (phase + 1) % 4;
end;

function issue_slot() : boolean;
begin
  return phase = 2 & mode = RUN;
end;

function decide_slot() : boolean;
begin
  return scan[SCAN_AGES-1].valid;
end;

rule "clock"
  !issue_slot() & !decide_slot() & mode != COMMIT_READ
==>
begin
  cycle(FUNCS, FUNCS, 0, false, false, false, 0);
end;

ruleset pi : pick_t; pr : pick_t; s : seq_t; timeout : boolean do
  rule "clock with a descriptor"
    issue_slot() & (decide_slot() | !timeout) & (pi != FUNCS | pr != FUNCS | s = 0)
    & (pi = 0 | pi = FUNCS)
  ==>
  begin
    cycle(pi, pr, s, false, timeout, false, 0);
  end;
endruleset;

ruleset timeout : boolean do
  rule "clock with a commit token"
    issue_slot() & (decide_slot() | !timeout)
  ==>
  begin
    cycle(FUNCS, FUNCS, 0, true, timeout, false, 0);
  end;
endruleset;

ruleset timeout : boolean do
  rule "clock with a scan decision"
    decide_slot() & !issue_slot() & mode != COMMIT_READ
  ==>
  begin
    cycle(FUNCS, FUNCS, 0, false, timeout, false, 0);
  end;
endruleset;

ruleset unmapped : boolean; write : func_t do
  rule "clock with a commit write"
    mode = COMMIT_READ & write = 0
  ==>
  begin
    cycle(FUNCS, FUNCS, 0, false, false, unmapped, write);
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
