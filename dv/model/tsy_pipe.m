-- ==== tsy_pipe.m : token cache bank pipeline, cycle by cycle ====

-- ---- Sizes ----------------------------------------------------------------

const
  LINES    : 2;     -- both in one set
  WAYS     : 2;
  TRACKERS : 2;


type
  line_t  : scalarset(LINES);
  trk_t   : scalarset(TRACKERS);
  way_t   : 0..WAYS-1;
  hit_t   : 0..WAYS;          -- WAYS means no way matched
  stage_t : 1..5;

  agent_t : enum { A_NONE, A_TRK, A_ENG };
  kind_t  : enum { K_MISS, K_REMOTE, K_FILL, K_WAKE, K_DONE_KEEP, K_DONE_DROP };
  eng_t   : enum { E_FREE, E_DEFER, E_READY, E_WAKING, E_BUSY, E_ENDING };
  rq_t    : 0..3;

  entry_t : record
    valid : boolean;
    line  : line_t;
    agent : agent_t;
    trk   : trk_t;
  end;

  set_t : array [way_t] of entry_t;

  op_t : record
    valid   : boolean;
    kind    : kind_t;
    line    : line_t;
    trk     : trk_t;
    view    : set_t;     -- set as seen, with bypasses
    hit     : hit_t;
    err     : boolean;
    write   : boolean;
    wdata   : set_t;
    freetrk : boolean;
    freeeng : boolean;
  end;

var
  ram    : set_t;
  ramerr : boolean;
  logic  : set_t;                       -- set after every op that passed state update
  pipe   : array [stage_t] of op_t;
  inq    : op_t;
  replay : array [rq_t] of op_t;       -- in order, ahead of new operations
  trk    : array [trk_t] of record valid : boolean; line : line_t; filled : boolean; end;
  eng    : record state : eng_t; line : line_t; trk : trk_t; end;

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
    trk[t].valid := false;
    undefine trk[t].line;
    undefine trk[t].filled;
  end;
  eng.state := E_FREE;
  undefine eng.line;
  undefine eng.trk;
end;

-- ---- State update, stage 4 ------------------------------------------------

procedure update(var o : op_t);
var h : hit_t; n : set_t; victim : hit_t; t : trk_t; found : boolean;
begin
  o.write := false;
  o.freetrk := false;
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
  case K_MISS:
    if h != WAYS then
      -- hit, or join the tracker that holds the line
      if n[h].agent = A_ENG then
        o.err := true;   -- wait for the engine entry: replay
        o.write := false;
      end;
    else
      found := false;
      for x : trk_t do
        if !found & !trk[x].valid then
          t := x;
          found := true;
        end;
      end;
      victim := WAYS;
      for w : way_t do
        if victim = WAYS & !n[w].valid then victim := w; end;
      end;
      for w : way_t do
        if victim = WAYS & n[w].valid & n[w].agent = A_NONE then victim := w; end;
      end;
      if !found | victim = WAYS then
        o.err := true;   -- no tracker or way free: replay
      else
        assert lookup(n, o.line) = WAYS "line allocated twice";
        trk[t].valid := true;
        trk[t].line := o.line;
        trk[t].filled := false;
        n[victim].valid := true;
        n[victim].line := o.line;
        n[victim].agent := A_TRK;
        n[victim].trk := t;
        o.write := true;
        o.wdata := n;
      end;
    end;

  case K_REMOTE:
    if h != WAYS & eng.state = E_FREE then
      if n[h].agent = A_TRK then
        eng.state := E_DEFER;
        eng.line := o.line;
        eng.trk := n[h].trk;
      elsif n[h].agent = A_NONE then
        eng.state := E_BUSY;
        eng.line := o.line;
        n[h].agent := A_ENG;
        o.write := true;
        o.wdata := n;
      end;
    end;

  case K_FILL:
    assert h != WAYS "fill finds no way";
    assert n[h].agent = A_TRK & n[h].trk = o.trk "fill finds the way not pending on its tracker";
    n[h].agent := A_NONE;
    undefine n[h].trk;
    o.write := true;
    o.wdata := n;
    o.freetrk := true;

  case K_WAKE:
    if h = WAYS then
      o.freeeng := true;
    elsif n[h].agent = A_TRK then
      eng.state := E_DEFER;
      eng.trk := n[h].trk;
    elsif n[h].agent = A_NONE then
      eng.state := E_BUSY;
      n[h].agent := A_ENG;
      o.write := true;
      o.wdata := n;
    else
      error "engine woken on a line held by the engine";
    end;

  case K_DONE_KEEP, K_DONE_DROP:
    assert h != WAYS & n[h].agent = A_ENG "engine done on a way it does not hold";
    if o.kind = K_DONE_KEEP then
      n[h].agent := A_NONE;
    else
      clear_entry(n[h]);
    end;
    o.write := true;
    o.wdata := n;
    o.freeeng := true;
  end;

  if o.write then
    logic := o.wdata;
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

  -- stage 5: set write, table frees, bypass to younger lookups of the set
  wr := false;
  o := pipe[5];
  if o.valid then
    if o.write then
      wr := true;
      wdata := o.wdata;
      ram := o.wdata;
      ramerr := false;
    end;
    if o.freetrk then
      trk[o.trk].valid := false;
      undefine trk[o.trk].line;
      undefine trk[o.trk].filled;
      if eng.state = E_DEFER then
        if eng.trk = o.trk then
          eng.state := E_READY;
          undefine eng.trk;
        end;
      end;
    end;
    if o.freeeng then
      eng.state := E_FREE;
      undefine eng.line;
      undefine eng.trk;
    end;
    if o.err then
      assert !replay[3].valid "replay queue full";
      for i : rq_t do
        if o.valid & !replay[i].valid then
          replay[i] := o;
          replay[i].err := false;
          o.valid := false;
        end;
      end;
    end;
  end;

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

  -- stage 4: state update; later stages carry only the write
  if pipe[4].valid then
    update(pipe[4]);
    undefine pipe[4].view;
    undefine pipe[4].hit;
    if !pipe[4].err then
      undefine pipe[4].line;
    end;
    if !pipe[4].write then
      undefine pipe[4].wdata;
    end;
    if !pipe[4].freetrk & !pipe[4].err then
      undefine pipe[4].trk;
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
      undefine o.write;
      undefine o.wdata;
      undefine o.freetrk;
      undefine o.freeeng;
      pipe[1] := o;
    end;
  end;

end;

function new_op(k : kind_t) : op_t;
var o : op_t;
begin
  undefine o;
  o.valid := true;
  o.kind := k;
  return o;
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

ruleset l : line_t do

  rule "cycle, local miss"
    !inq.valid
  ==>
  var o : op_t;
  begin
    o := new_op(K_MISS);
    o.line := l;
    cycle(o);
  end;

  rule "cycle, remote request"
    !inq.valid
  ==>
  var o : op_t;
  begin
    o := new_op(K_REMOTE);
    o.line := l;
    cycle(o);
  end;

end;

ruleset t : trk_t do

  rule "cycle, tracker collected its tokens"
    !inq.valid & trk[t].valid & !trk[t].filled
  ==>
  var o : op_t;
  begin
    o := new_op(K_FILL);
    o.line := trk[t].line;
    o.trk := t;
    trk[t].filled := true;
    cycle(o);
  end;

end;

rule "cycle, deferred request woken"
  !inq.valid & eng.state = E_READY
==>
var o : op_t;
begin
  o := new_op(K_WAKE);
  o.line := eng.line;
  eng.state := E_WAKING;
  cycle(o);
end;

rule "cycle, engine answered and keeps the line"
  !inq.valid & eng.state = E_BUSY
==>
var o : op_t;
begin
  o := new_op(K_DONE_KEEP);
  o.line := eng.line;
  eng.state := E_ENDING;
  cycle(o);
end;

rule "cycle, engine answered and gave the line away"
  !inq.valid & eng.state = E_BUSY
==>
var o : op_t;
begin
  o := new_op(K_DONE_DROP);
  o.line := eng.line;
  eng.state := E_ENDING;
  cycle(o);
end;

rule "single-bit error in the stored set"
  !ramerr
==>
begin
  ramerr := true;
end;

-- ---- Invariants -----------------------------------------------------------

function names_live(s : set_t) : boolean;
begin
  for w : way_t do
    if s[w].valid then
      if s[w].agent = A_TRK then
        if !trk[s[w].trk].valid then return false; end;
        if trk[s[w].trk].line != s[w].line then return false; end;
      elsif s[w].agent = A_ENG then
        if eng.state != E_BUSY & eng.state != E_ENDING then return false; end;
        if eng.line != s[w].line then return false; end;
      end;
    end;
  end;
  return true;
end;

function distinct(s : set_t) : boolean;
begin
  return !(s[0].valid & s[1].valid) | s[0].line != s[1].line;
end;

invariant "pending way names a live tracker"
  names_live(ram) & names_live(logic);

invariant "a line is held in one way"
  distinct(ram) & distinct(logic);

invariant "stored set is current once the pipeline drains"
  (forall s : stage_t do !pipe[s].valid end) -> ram = logic;
