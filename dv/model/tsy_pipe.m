-- ==== tsy_pipe.m : token cache bank pipeline, cycle by cycle ====

-- ---- Sizes ----------------------------------------------------------------

const
  LINES     : 3;     -- all in one set
  WAYS      : 2;
  WAY_LIMIT : 1;
  TRACKERS  : 2;
  BUDGET    : 4;     -- outside events between two idle points


type
  line_t  : scalarset(LINES);
  trk_t   : scalarset(TRACKERS);
  way_t   : 0..WAYS-1;
  hit_t   : 0..WAYS;          -- WAYS means no way matched
  live_t  : 0..WAYS;
  stage_t : 1..5;
  rq_t    : 0..3;

  agent_t : enum { A_NONE, A_TRK, A_ENG, A_SLOT };
  kind_t  : enum { K_FILL, K_RELEASE, K_REMOTE, K_DONE_KEEP, K_DONE_DROP,
                   K_EV_ACQUIRE, K_EV_RELEASE };
  rsp_t   : enum { R_ACQUIRED, R_FULL, R_BUSY, R_RELEASED };
  trk_st  : enum { T_FREE, T_ISSUE, T_WAIT_RSP, T_WAIT_SLOT, T_HOLD, T_WAIT_REL };
  eng_t   : enum { E_FREE, E_BUSY, E_ENDING };
  slot_st : enum { S_FREE, S_POSTED, S_ACQUIRING, S_BOUND, S_RELEASING, S_OTHER };

  entry_t : record
    valid : boolean;
    line  : line_t;
    agent : agent_t;
    trk   : trk_t;
  end;

  set_t : array [way_t] of entry_t;

  op_t : record
    valid    : boolean;
    kind     : kind_t;
    line     : line_t;
    trk      : trk_t;
    view     : set_t;     -- set as seen, with bypasses
    hit      : hit_t;
    err      : boolean;
    write    : boolean;
    wdata    : set_t;
    rsp      : rsp_t;
    post     : boolean;
    postline : line_t;
    bound    : boolean;
    slotfree : boolean;
    freed    : boolean;
    freeeng  : boolean;
  end;

  tracker_t : record
    state : trk_st;
    line  : line_t;
    rsp   : rsp_t;        -- answer on its way back through the response queue
    woken : boolean;      -- slot or way freed while the fill was in flight
  end;

var
  ram     : set_t;
  ramerr  : boolean;
  logic   : set_t;                       -- set after every op that passed state update
  pipe    : array [stage_t] of op_t;
  inq     : op_t;
  replay  : array [rq_t] of op_t;       -- in order, ahead of new operations
  trk     : array [trk_t] of tracker_t;
  eng     : record state : eng_t; line : line_t; end;
  slot    : record state : slot_st; line : line_t; end;
  budget  : 0..BUDGET;                  -- outside events left before the bank drains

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

function live(s : set_t) : live_t;
var n : live_t;
begin
  n := 0;
  for w : way_t do
    if s[w].valid then n := n + 1; end;
  end;
  return n;
end;

function slot_bound(s : set_t) : boolean;
begin
  return exists w : way_t do s[w].valid & s[w].agent = A_SLOT end;
end;

-- lowest valid way with no agent
function victim(s : set_t) : hit_t;
begin
  for w : way_t do
    if s[w].valid & s[w].agent = A_NONE then
      return w;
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

procedure clear_entry(var e : entry_t);
begin
  e.valid := false;
  undefine e.line;
  e.agent := A_NONE;
  undefine e.trk;
end;

procedure clear_op(var o : op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_tracker(var t : tracker_t);
begin
  t.state := T_FREE;
  undefine t.line;
  undefine t.rsp;
  t.woken := false;
end;

procedure clear_slot();
begin
  slot.state := S_FREE;
  undefine slot.line;
end;

-- ---- Start state ----------------------------------------------------------

startstate
begin
  undefine ram;
  for w : way_t do
    clear_entry(ram[w]);
  end;
  logic := ram;
  ramerr := false;
  for s : stage_t do
    clear_op(pipe[s]);
  end;
  clear_op(inq);
  for i : rq_t do
    clear_op(replay[i]);
  end;
  for t : trk_t do
    clear_tracker(trk[t]);
  end;
  eng.state := E_FREE;
  undefine eng.line;
  clear_slot();
  budget := BUDGET;
end;

-- ---- State update, stage 4 ------------------------------------------------

procedure update(var o : op_t);
var h : hit_t; n : set_t; v : hit_t; f : hit_t;
begin
  o.write := false;
  o.post := false;
  o.bound := false;
  o.slotfree := false;
  o.freed := false;
  o.freeeng := false;
  if o.err then
    -- corrected error: write the set back and replay the lookup
    o.write := true;
    -- write back the bypassed set, never the older corrected read
    o.wdata := o.view;
    return;
  end;

  assert o.view = logic "operation sees stale set state";
  assert o.hit = lookup(logic, o.line) "operation matched a stale way";
  h := o.hit;
  n := o.view;

  switch o.kind
  case K_FILL:
    if h != WAYS then
      if n[h].agent = A_NONE then
        n[h].agent := A_TRK;
        n[h].trk := o.trk;
        o.rsp := R_ACQUIRED;
      else
        o.rsp := R_BUSY;
      end;
    else
      f := free_way(n);
      if f != WAYS then
        -- any free way, above the limit too
        n[f].valid := true;
        n[f].line := o.line;
        n[f].agent := A_TRK;
        n[f].trk := o.trk;
        o.rsp := R_ACQUIRED;
      else
        o.rsp := R_FULL;
      end;
    end;

  case K_RELEASE:
    assert h != WAYS & n[h].agent = A_TRK & n[h].trk = o.trk
      "tracker releases a way it does not hold";
    n[h].agent := A_NONE;
    undefine n[h].trk;
    o.rsp := R_RELEASED;

  case K_REMOTE:
    -- a line bound to any agent defers or ignores the request
    if h != WAYS & eng.state = E_FREE then
      if n[h].agent = A_NONE then
        eng.state := E_BUSY;
        eng.line := o.line;
        n[h].agent := A_ENG;
      end;
    end;

  case K_DONE_KEEP, K_DONE_DROP:
    assert h != WAYS & n[h].agent = A_ENG "engine done on a way it does not hold";
    if o.kind = K_DONE_KEEP then
      n[h].agent := A_NONE;
    else
      clear_entry(n[h]);
      o.freed := true;
    end;
    o.freeeng := true;

  case K_EV_ACQUIRE:
    v := WAYS;
    if h != WAYS then
      if n[h].agent = A_NONE then
        v := h;
      end;
    end;
    -- victim bound by another agent meanwhile: take the set's next one
    if v = WAYS & live(n) > WAY_LIMIT then
      v := victim(n);
    end;
    if v = WAYS then
      o.slotfree := true;
    else
      assert n[v].agent = A_NONE "eviction binds a way held by another agent";
      n[v].agent := A_SLOT;
      o.line := n[v].line;
      o.bound := true;
    end;

  case K_EV_RELEASE:
    assert h != WAYS & n[h].agent = A_SLOT "eviction releases a way it does not hold";
    clear_entry(n[h]);
    o.freed := true;
    o.slotfree := true;
  end;

  -- post the set's victim again while it is above its limit
  if live(n) > WAY_LIMIT & !slot_bound(n) then
    v := victim(n);
    if v != WAYS then
      o.post := true;
      o.postline := n[v].line;
    end;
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
  if o.kind = K_FILL | o.kind = K_RELEASE then
    trk[o.trk].rsp := o.rsp;
  end;

  if o.freeeng then
    eng.state := E_FREE;
    undefine eng.line;
  end;

  if o.bound then
    slot.state := S_BOUND;
    slot.line := o.line;
  end;

  if o.slotfree then
    clear_slot();
  end;

  -- a freed slot or a freed way of the set wakes every fill that waits on it
  if o.slotfree | o.freed then
    for t : trk_t do
      if trk[t].state = T_WAIT_SLOT then
        trk[t].state := T_ISSUE;
      elsif trk[t].state = T_WAIT_RSP then
        trk[t].woken := true;
      end;
    end;
  end;

  if o.post & slot.state = S_FREE then
    slot.state := S_POSTED;
    slot.line := o.postline;
  end;
end;

-- ---- One clock cycle ------------------------------------------------------

procedure cycle(newop : op_t);
var o : op_t; wr : boolean; wdata : set_t; blocked : boolean;
begin
  -- advance
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  clear_op(pipe[1]);

  -- stage 5: set write, responses and events, bypass to younger lookups
  wr := false;
  o := pipe[5];
  if o.valid then
    if o.write then
      wr := true;
      wdata := o.wdata;
      ram := o.wdata;
      ramerr := false;
    end;
    if o.err then
      assert !replay[3].valid "replay queue full";
      for i : rq_t do
        if o.valid & !replay[i].valid then
          replay[i] := o;
          replay[i].err := false;
          undefine replay[i].write;
          undefine replay[i].wdata;
          o.valid := false;
        end;
      end;
    else
      finish(o);
    end;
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

  -- stage 2: raw compare, syndrome in parallel (result carried down)
  if pipe[2].valid then
    pipe[2].hit := lookup(pipe[2].view, pipe[2].line);
  end;

  -- stage 4: state update; later stages carry only the write and answers
  if pipe[4].valid then
    update(pipe[4]);
    undefine pipe[4].view;
    undefine pipe[4].hit;
    if !pipe[4].write then
      undefine pipe[4].wdata;
    end;
    if !pipe[4].post then
      undefine pipe[4].postline;
    end;
    if pipe[4].kind != K_FILL & pipe[4].kind != K_RELEASE then
      undefine pipe[4].rsp;
      if !pipe[4].err then
        undefine pipe[4].trk;
      end;
    end;
    if !pipe[4].err & !pipe[4].bound then
      undefine pipe[4].line;
    end;
  end;

  -- stage 1: tag read, blocked by a write in the same cycle (single port)
  if !inq.valid & newop.valid then
    inq := newop;
  end;
  blocked := wr;
  if !blocked then
    if replay[0].valid then
      o := replay[0];
      for i : rq_t do
        if i < 3 then
          replay[i] := replay[i + 1];
        end;
      end;
      clear_op(replay[3]);
    elsif inq.valid then
      o := inq;
      clear_op(inq);
    else
      o.valid := false;
    end;
    if o.valid then
      o.view := ram;
      o.err := ramerr;
      undefine o.hit;
      pipe[1] := o;
    end;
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
  return (forall t : trk_t do trk[t].state = T_FREE end)
       & eng.state = E_FREE & slot.state = S_FREE & !inq.valid & !replay[0].valid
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

ruleset l : line_t; t : trk_t do

  rule "cycle, local miss takes a tracker and fills"
    budget > 0 & !inq.valid & trk[t].state = T_FREE
  ==>
  var o : op_t;
  begin
    budget := budget - 1;
    o := new_op(K_FILL, l);
    o.trk := t;
    trk[t].state := T_WAIT_RSP;
    trk[t].line := l;
    cycle(o);
  end;

end;

ruleset l : line_t do

  rule "cycle, remote request"
    budget > 0 & !inq.valid
  ==>
  begin
    budget := budget - 1;
    cycle(new_op(K_REMOTE, l));
  end;

end;

ruleset t : trk_t do

  rule "cycle, tracker fills again"
    !inq.valid & trk[t].state = T_ISSUE
  ==>
  var o : op_t;
  begin
    o := new_op(K_FILL, trk[t].line);
    o.trk := t;
    trk[t].state := T_WAIT_RSP;
    cycle(o);
  end;

  rule "cycle, tracker collected its tokens and releases"
    !inq.valid & trk[t].state = T_HOLD
  ==>
  var o : op_t;
  begin
    o := new_op(K_RELEASE, trk[t].line);
    o.trk := t;
    trk[t].state := T_WAIT_REL;
    cycle(o);
  end;

  -- the response queue and the merge of the banks delay an answer
  rule "answer reaches the tracker"
    !isundefined(trk[t].rsp)
  ==>
  begin
    switch trk[t].rsp
    case R_ACQUIRED:
      trk[t].state := T_HOLD;
    case R_BUSY:
      trk[t].state := T_ISSUE;
    case R_FULL:
      if trk[t].woken then
        trk[t].state := T_ISSUE;
      else
        trk[t].state := T_WAIT_SLOT;
      end;
    case R_RELEASED:
      clear_tracker(trk[t]);
    end;
    undefine trk[t].rsp;
    trk[t].woken := false;
  end;

end;

rule "cycle, engine answered and keeps the line"
  !inq.valid & eng.state = E_BUSY
==>
begin
  eng.state := E_ENDING;
  cycle(new_op(K_DONE_KEEP, eng.line));
end;

rule "cycle, engine answered and gave the line away"
  !inq.valid & eng.state = E_BUSY
==>
begin
  eng.state := E_ENDING;
  cycle(new_op(K_DONE_DROP, eng.line));
end;

rule "cycle, eviction slot acquires its victim"
  !inq.valid & slot.state = S_POSTED
==>
begin
  slot.state := S_ACQUIRING;
  cycle(new_op(K_EV_ACQUIRE, slot.line));
end;

rule "cycle, eviction sent the tokens home and releases"
  !inq.valid & slot.state = S_BOUND
==>
begin
  slot.state := S_RELEASING;
  cycle(new_op(K_EV_RELEASE, slot.line));
end;

rule "eviction slot taken by another set"
  budget > 0 & slot.state = S_FREE
==>
begin
  budget := budget - 1;
  slot.state := S_OTHER;
end;

rule "eviction of another set ends"
  slot.state = S_OTHER
==>
begin
  clear_slot();
  for t : trk_t do
    if trk[t].state = T_WAIT_SLOT then
      trk[t].state := T_ISSUE;
    elsif trk[t].state = T_WAIT_RSP then
      trk[t].woken := true;
    end;
  end;
end;

rule "single-bit error in the stored set"
  budget > 0 & !ramerr
==>
begin
  budget := budget - 1;
  ramerr := true;
end;

-- ---- Invariants -----------------------------------------------------------

function names_live(s : set_t) : boolean;
begin
  for w : way_t do
    if s[w].valid then
      if s[w].agent = A_TRK then
        if trk[s[w].trk].state != T_WAIT_RSP & trk[s[w].trk].state != T_HOLD
           & trk[s[w].trk].state != T_WAIT_REL then return false; end;
        if trk[s[w].trk].line != s[w].line then return false; end;
      elsif s[w].agent = A_ENG then
        if eng.state != E_BUSY & eng.state != E_ENDING then return false; end;
        if eng.line != s[w].line then return false; end;
      elsif s[w].agent = A_SLOT then
        if slot.state != S_BOUND & slot.state != S_RELEASING
           & slot.state != S_ACQUIRING then return false; end;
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

invariant "one way bound to the eviction slot"
  !(logic[0].valid & logic[0].agent = A_SLOT & logic[1].valid & logic[1].agent = A_SLOT)
  & (slot.state = S_BOUND
     -> exists w : way_t do logic[w].valid & logic[w].agent = A_SLOT
                          & logic[w].line = slot.line end);

invariant "stored set is current once the pipeline drains"
  (forall s : stage_t do !pipe[s].valid end) -> ram = logic;
