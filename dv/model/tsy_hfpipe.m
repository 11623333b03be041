-- ==== tsy_hfpipe.m : home filter bank pipeline, full sets and recalls ====

-- ---- Sizes ----------------------------------------------------------------

const
  LINES  : 3;     -- all in one set
  WAYS   : 2;
  FWDS   : 2;     -- forwarding entries
  BUDGET : 4;     -- outside events between two idle points


type
  line_t  : scalarset(LINES);
  fwd_t   : scalarset(FWDS);
  way_t   : 0..WAYS-1;
  hit_t   : 0..WAYS;          -- WAYS means no way matched
  stage_t : 1..5;

  agent_t : enum { A_NONE, A_ENG, A_FWD, A_RECALL };
  kind_t  : enum { K_TRANSIENT, K_DONE_KEEP, K_DONE_FREE, K_RETURN,
                   K_FWD, K_FWD_DONE, K_RECALL_END };
  rsp_t   : enum { R_ACQUIRED, R_FULL, R_BUSY };
  fwd_st  : enum { F_FREE, F_ISSUE, F_WAIT_RSP, F_WAIT_SET, F_HOLD, F_ENDING };
  eng_t   : enum { E_FREE, E_BUSY, E_ENDING };
  rcl_st  : enum { C_FREE, C_QUEUED, C_ENDING };

  entry_t : record
    valid : boolean;
    line  : line_t;
    agent : agent_t;
    fwd   : fwd_t;
  end;

  set_t : array [way_t] of entry_t;

  op_t : record
    valid : boolean;
    kind  : kind_t;
    line  : line_t;
    fwd   : fwd_t;
    view  : set_t;     -- set as seen, with bypasses
    hit   : hit_t;
    write : boolean;
    wdata : set_t;
    rsp   : rsp_t;
    freed : boolean;
    named : hit_t;     -- way bound to a recall by this operation
  end;

  forward_t : record
    state : fwd_st;
    line  : line_t;
    rsp   : rsp_t;        -- answer on its way back through the response queue
    woken : boolean;      -- way of the set freed while the acquire was in flight
  end;

var
  ram     : set_t;
  logic   : set_t;                       -- set after every op that passed state update
  waiting : array [fwd_t] of boolean;    -- forwarding entries waiting on the set
  pipe    : array [stage_t] of op_t;
  inq     : op_t;
  fwd     : array [fwd_t] of forward_t;
  eng     : record state : eng_t; line : line_t; end;
  recall  : array [way_t] of record state : rcl_st; line : line_t; end;
  budget  : 0..BUDGET;

-- ---- Helpers --------------------------------------------------------------

function lookup(s : set_t; l : line_t) : hit_t;
begin
  for w : way_t do
    if s[w].valid then
      if s[w].line = l then
        return w;
      end;
    end;
  end;
  return WAYS;
end;

function free_way(s : set_t) : hit_t;
begin
  for w : way_t do
    if !s[w].valid then
      return w;
    end;
  end;
  return WAYS;
end;

-- a valid way that no agent holds, never one already under recall
function victim(s : set_t) : hit_t;
begin
  for w : way_t do
    if s[w].valid & s[w].agent = A_NONE then
      return w;
    end;
  end;
  return WAYS;
end;

function any_waiting() : boolean;
begin
  return exists f : fwd_t do waiting[f] end;
end;

procedure clear_entry(var e : entry_t);
begin
  e.valid := false;
  undefine e.line;
  e.agent := A_NONE;
  undefine e.fwd;
end;

procedure clear_op(var o : op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_forward(var f : forward_t);
begin
  f.state := F_FREE;
  undefine f.line;
  undefine f.rsp;
  f.woken := false;
end;

-- bind a victim to a recall at once, so that it is never named again
procedure name_victim(var n : set_t; var o : op_t);
var v : hit_t;
begin
  v := victim(n);
  if v != WAYS then
    n[v].agent := A_RECALL;
    o.named := v;
  end;
end;

-- ---- Start state ----------------------------------------------------------

startstate
begin
  undefine ram;
  for w : way_t do
    clear_entry(ram[w]);
  end;
  logic := ram;
  for f : fwd_t do
    waiting[f] := false;
    clear_forward(fwd[f]);
  end;
  for s : stage_t do
    clear_op(pipe[s]);
  end;
  clear_op(inq);
  eng.state := E_FREE;
  undefine eng.line;
  for w : way_t do
    recall[w].state := C_FREE;
    undefine recall[w].line;
  end;
  budget := BUDGET;
end;

-- ---- State update, stage 4 ------------------------------------------------

procedure update(var o : op_t);
var h : hit_t; n : set_t; f : hit_t;
begin
  o.write := false;
  o.freed := false;
  o.named := WAYS;

  assert o.view = logic "operation sees stale set state";
  assert o.hit = lookup(logic, o.line) "operation matched a stale way";
  h := o.hit;
  n := o.view;

  switch o.kind
  case K_TRANSIENT:
    -- a full set ignores the request at once; a waiting forward keeps a
    -- freed way from transient allocations
    if eng.state = E_FREE then
      if h != WAYS then
        if n[h].agent = A_NONE then
          n[h].agent := A_ENG;
          eng.state := E_BUSY;
          eng.line := o.line;
        end;
      else
        f := free_way(n);
        if f != WAYS & !any_waiting() then
          n[f].valid := true;
          n[f].line := o.line;
          n[f].agent := A_ENG;
          eng.state := E_BUSY;
          eng.line := o.line;
        elsif f = WAYS then
          name_victim(n, o);
        end;
      end;
    end;

  case K_DONE_KEEP, K_DONE_FREE:
    assert h != WAYS & n[h].agent = A_ENG "engine done on a way it does not hold";
    if o.kind = K_DONE_KEEP then
      n[h].agent := A_NONE;
    else
      clear_entry(n[h]);
      o.freed := true;
    end;

  case K_RETURN:
    -- the last tokens come home; a bound way hands them to its agent
    if h != WAYS then
      if n[h].agent = A_NONE then
        clear_entry(n[h]);
        o.freed := true;
      end;
    end;

  case K_FWD:
    if h != WAYS then
      if n[h].agent = A_NONE then
        n[h].agent := A_FWD;
        n[h].fwd := o.fwd;
        waiting[o.fwd] := false;
        o.rsp := R_ACQUIRED;
      else
        o.rsp := R_BUSY;
      end;
    else
      f := free_way(n);
      if f != WAYS then
        n[f].valid := true;
        n[f].line := o.line;
        n[f].agent := A_FWD;
        n[f].fwd := o.fwd;
        waiting[o.fwd] := false;
        o.rsp := R_ACQUIRED;
      else
        waiting[o.fwd] := true;
        name_victim(n, o);
        o.rsp := R_FULL;
      end;
    end;

  case K_FWD_DONE:
    assert h != WAYS & n[h].agent = A_FWD & n[h].fwd = o.fwd
      "forwarding entry ends on a way it does not hold";
    n[h].agent := A_NONE;
    undefine n[h].fwd;

  case K_RECALL_END:
    assert h != WAYS & n[h].agent = A_RECALL "recall ends on a way not under recall";
    clear_entry(n[h]);
    o.freed := true;
  end;

  -- a set with a waiting forward and no recall under way names a victim
  if o.named = WAYS & any_waiting()
     & !exists w : way_t do n[w].valid & n[w].agent = A_RECALL end then
    name_victim(n, o);
  end;

  if o.named != WAYS then
    for r : way_t do
      if o.named != WAYS & recall[r].state = C_FREE then
        recall[r].state := C_QUEUED;
        recall[r].line := n[o.named].line;
        o.named := WAYS;
      end;
    end;
    assert o.named = WAYS "recall queue full";
  end;

  if n != o.view then
    o.write := true;
    o.wdata := n;
    logic := n;
  end;
end;

-- ---- Stage 5 --------------------------------------------------------------

procedure finish(var o : op_t);
begin
  switch o.kind
  case K_FWD:
    fwd[o.fwd].rsp := o.rsp;
  case K_FWD_DONE:
    clear_forward(fwd[o.fwd]);
  case K_DONE_KEEP, K_DONE_FREE:
    eng.state := E_FREE;
    undefine eng.line;
  case K_RECALL_END:
    for r : way_t do
      if recall[r].state = C_ENDING & recall[r].line = o.line then
        recall[r].state := C_FREE;
        undefine recall[r].line;
      end;
    end;
  else
  end;

  -- freed-way event of the bank, with its set
  if o.freed then
    for f : fwd_t do
      if fwd[f].state = F_WAIT_SET then
        fwd[f].state := F_ISSUE;
      elsif fwd[f].state = F_WAIT_RSP then
        fwd[f].woken := true;
      end;
    end;
  end;
end;

-- ---- One clock cycle ------------------------------------------------------

procedure cycle(newop : op_t);
var o : op_t; wr : boolean; wdata : set_t;
begin
  -- advance
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  clear_op(pipe[1]);

  -- stage 5: set write, answers and events, bypass to younger lookups
  wr := false;
  o := pipe[5];
  if o.valid then
    if o.write then
      wr := true;
      wdata := o.wdata;
      ram := o.wdata;
    end;
    finish(o);
  end;
  clear_op(pipe[5]);

  if wr then
    for s : stage_t do
      if s >= 2 & s <= 4 & pipe[s].valid then
        pipe[s].view := wdata;
        pipe[s].hit := lookup(wdata, pipe[s].line);
      end;
    end;
  end;

  -- stage 2: raw compare
  if pipe[2].valid then
    pipe[2].hit := lookup(pipe[2].view, pipe[2].line);
  end;

  -- stage 4: state update; later stages carry only the write and answers
  if pipe[4].valid then
    update(pipe[4]);
    undefine pipe[4].view;
    undefine pipe[4].hit;
    undefine pipe[4].named;
    if !pipe[4].write then
      undefine pipe[4].wdata;
    end;
    if pipe[4].kind != K_FWD then
      undefine pipe[4].rsp;
    end;
    if pipe[4].kind != K_FWD & pipe[4].kind != K_FWD_DONE then
      undefine pipe[4].fwd;
    end;
    if pipe[4].kind != K_RECALL_END then
      undefine pipe[4].line;
    end;
  end;

  -- stage 1: tag read, blocked by a write in the same cycle (single port)
  if !inq.valid & newop.valid then
    inq := newop;
  end;
  if !wr & inq.valid then
    o := inq;
    clear_op(inq);
    o.view := ram;
    undefine o.hit;
    pipe[1] := o;
  end;
end;

function new_op(k : kind_t; l : line_t) : op_t;
var o : op_t;
begin
  undefine o;
  o.valid := true;
  o.kind := k;
  o.line := l;
  return o;
end;

function idle() : boolean;
begin
  return (forall f : fwd_t do fwd[f].state = F_FREE end)
       & eng.state = E_FREE & !inq.valid
       & (forall r : way_t do recall[r].state = C_FREE end)
       & (forall s : stage_t do !pipe[s].valid end);
end;

-- ---- Environment, one rule per clock cycle ----------------------------------

rule "cycle, no new operation"
  true
==>
var o : op_t;
begin
  clear_op(o);
  cycle(o);
end;

-- A stuck agent shows as a state that no rule changes once the budget is spent
rule "bank idle, outside work starts again"
  budget < BUDGET & idle()
==>
begin
  budget := BUDGET;
end;

ruleset l : line_t do

  rule "cycle, transient request at the intake"
    budget > 0 & !inq.valid
  ==>
  begin
    budget := budget - 1;
    cycle(new_op(K_TRANSIENT, l));
  end;

  rule "cycle, last tokens of the line return home"
    budget > 0 & !inq.valid
  ==>
  begin
    budget := budget - 1;
    cycle(new_op(K_RETURN, l));
  end;

end;

ruleset l : line_t; f : fwd_t do

  rule "cycle, another socket's persistent request takes a forwarding entry"
    budget > 0 & !inq.valid & fwd[f].state = F_FREE
  ==>
  var o : op_t;
  begin
    budget := budget - 1;
    o := new_op(K_FWD, l);
    o.fwd := f;
    fwd[f].state := F_WAIT_RSP;
    fwd[f].line := l;
    cycle(o);
  end;

end;

ruleset f : fwd_t do

  rule "cycle, forwarding entry acquires again"
    !inq.valid & fwd[f].state = F_ISSUE
  ==>
  var o : op_t;
  begin
    o := new_op(K_FWD, fwd[f].line);
    o.fwd := f;
    fwd[f].state := F_WAIT_RSP;
    cycle(o);
  end;

  rule "cycle, forwarding entry sent the tokens and releases"
    !inq.valid & fwd[f].state = F_HOLD
  ==>
  var o : op_t;
  begin
    o := new_op(K_FWD_DONE, fwd[f].line);
    o.fwd := f;
    fwd[f].state := F_ENDING;
    cycle(o);
  end;

  -- the response queue and the merge of the banks delay an answer
  rule "answer reaches the forwarding entry"
    !isundefined(fwd[f].rsp)
  ==>
  begin
    switch fwd[f].rsp
    case R_ACQUIRED:
      fwd[f].state := F_HOLD;
    case R_BUSY:
      fwd[f].state := F_ISSUE;
    case R_FULL:
      if fwd[f].woken then
        fwd[f].state := F_ISSUE;
      else
        fwd[f].state := F_WAIT_SET;
      end;
    end;
    undefine fwd[f].rsp;
    fwd[f].woken := false;
  end;

end;

rule "cycle, engine answered and keeps the tokens away"
  !inq.valid & eng.state = E_BUSY
==>
begin
  eng.state := E_ENDING;
  cycle(new_op(K_DONE_KEEP, eng.line));
end;

rule "cycle, engine entry cancelled with every token home"
  !inq.valid & eng.state = E_BUSY
==>
begin
  eng.state := E_ENDING;
  cycle(new_op(K_DONE_FREE, eng.line));
end;

ruleset r : way_t do

  rule "cycle, recall collected every token and frees its way"
    !inq.valid & recall[r].state = C_QUEUED
  ==>
  begin
    recall[r].state := C_ENDING;
    cycle(new_op(K_RECALL_END, recall[r].line));
  end;

end;

-- ---- Invariants -----------------------------------------------------------

function names_live(s : set_t) : boolean;
begin
  for w : way_t do
    if s[w].valid then
      if s[w].agent = A_ENG then
        if eng.state = E_FREE then return false; end;
        if eng.line != s[w].line then return false; end;
      elsif s[w].agent = A_FWD then
        if fwd[s[w].fwd].state != F_WAIT_RSP & fwd[s[w].fwd].state != F_HOLD
           & fwd[s[w].fwd].state != F_ENDING then return false; end;
        if fwd[s[w].fwd].line != s[w].line then return false; end;
      elsif s[w].agent = A_RECALL then
        if !exists r : way_t do recall[r].state != C_FREE & recall[r].line = s[w].line end
        then return false; end;
      end;
    end;
  end;
  return true;
end;

function distinct(s : set_t) : boolean;
begin
  return !(s[0].valid & s[1].valid) | s[0].line != s[1].line;
end;

invariant "bound way names a live agent"
  names_live(ram) & names_live(logic);

invariant "a line is held in one way"
  distinct(ram) & distinct(logic);

invariant "a queued recall holds its own way"
  forall r : way_t do
    recall[r].state = C_QUEUED
    -> exists w : way_t do logic[w].valid & logic[w].agent = A_RECALL
                         & logic[w].line = recall[r].line end
  end;

invariant "one recall per line"
  recall[0].state = C_FREE | recall[1].state = C_FREE
  | recall[0].line != recall[1].line;

invariant "stored set is current once the pipeline drains"
  (forall s : stage_t do !pipe[s].valid end) -> ram = logic;
