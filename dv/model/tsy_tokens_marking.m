-- ==== tsy_tokens_marking.m : persistent table priority and marking ====

-- ---- Sizes ----------------------------------------------------------------

const
  SOCKETS : 3;
  PDEPTH  : 2;     -- persistent FIFO depth per socket pair
  BYPASS  : 2;     -- requests served ahead of a known active one


type
  sock_t   : 0..SOCKETS-1;
  pidx_t   : 0..PDEPTH-1;
  plen_t   : 0..PDEPTH;
  bypass_t : 0..BYPASS+1;

  req_t : enum { R_IDLE, R_WAIT, R_ACTIVE };

  pmsg_t : record
    act : boolean;
  end;

  pfifo_t : record
    len : plen_t;
    q   : array [pidx_t] of pmsg_t;
  end;

  pent_t : record
    valid  : boolean;
    marked : boolean;
  end;

  node_t : record
    req    : req_t;
    bypass : bypass_t;
    pt     : array [sock_t] of pent_t;
  end;

var
  node : array [sock_t] of node_t;
  pq   : array [sock_t] of array [sock_t] of pfifo_t;

-- ---- Helpers --------------------------------------------------------------

-- lowest valid socket number wins
function active(s : sock_t) : sock_t;
begin
  for x : sock_t do
    if node[s].pt[x].valid then
      return x;
    end;
  end;
  return s;
end;

function marked_any(s : sock_t) : boolean;
begin
  return exists x : sock_t do node[s].pt[x].valid & node[s].pt[x].marked end;
end;

function pcredit(s : sock_t) : boolean;
begin
  return forall x : sock_t do x = s | pq[s][x].len < PDEPTH end;
end;

procedure pq_push(src : sock_t; dst : sock_t; act : boolean);
begin
  assert pq[src][dst].len < PDEPTH "persistent FIFO full";
  pq[src][dst].q[pq[src][dst].len].act := act;
  pq[src][dst].len := pq[src][dst].len + 1;
end;

procedure pq_pop(src : sock_t; dst : sock_t);
begin
  for i : pidx_t do
    if i + 1 < pq[src][dst].len then
      pq[src][dst].q[i] := pq[src][dst].q[i + 1];
    end;
  end;
  pq[src][dst].len := pq[src][dst].len - 1;
  undefine pq[src][dst].q[pq[src][dst].len];
end;

procedure mark_others(s : sock_t);
begin
  for x : sock_t do
    if node[s].pt[x].valid then
      node[s].pt[x].marked := true;
    end;
  end;
end;

procedure clear_entry(s : sock_t; x : sock_t);
begin
  node[s].pt[x].valid := false;
  undefine node[s].pt[x].marked;
end;

-- ---- Start state ----------------------------------------------------------

startstate
begin
  undefine node;
  undefine pq;
  for s : sock_t do
    node[s].req := R_IDLE;
    for x : sock_t do
      node[s].pt[x].valid := false;
      pq[s][x].len := 0;
    end;
  end;
end;

-- ---- Requests -------------------------------------------------------------

ruleset s : sock_t do

  -- a local miss that has failed its transient attempts
  rule "request escalates"
    node[s].req = R_IDLE
  ==>
  begin
    node[s].req := R_WAIT;
  end;

  rule "request activates"
    node[s].req = R_WAIT & !marked_any(s) & pcredit(s)
  ==>
  begin
    node[s].req := R_ACTIVE;
    node[s].bypass := 0;
    node[s].pt[s].valid := true;
    node[s].pt[s].marked := false;
    for x : sock_t do
      if x != s then
        pq_push(s, x, true);
      end;
    end;
  end;

  -- every socket forwards to the request once it is active in that table
  rule "request completes"
    node[s].req = R_ACTIVE & pcredit(s) &
    forall x : sock_t do node[x].pt[s].valid & active(x) = s end
  ==>
  begin
    -- Count requests served ahead of one whose activate has reached every
    -- table. An empty FIFO is the test, as a valid entry can still be the one
    -- of the previous request, with its deactivate in flight.
    for y : sock_t do
      if y != s & node[y].req = R_ACTIVE &
         forall x : sock_t do x = y | pq[y][x].len = 0 end then
        if node[y].bypass <= BYPASS then
          node[y].bypass := node[y].bypass + 1;
        end;
      end;
    end;
    clear_entry(s, s);
    mark_others(s);
    for x : sock_t do
      if x != s then
        pq_push(s, x, false);
      end;
    end;
    node[s].req := R_IDLE;
    undefine node[s].bypass;
  end;

end;

-- ---- Persistent class delivery --------------------------------------------

ruleset src : sock_t; dst : sock_t do

  rule "persistent message delivered"
    pq[src][dst].len > 0
  ==>
  var m : pmsg_t;
  begin
    m := pq[src][dst].q[0];
    pq_pop(src, dst);
    if m.act then
      assert !node[dst].pt[src].valid "activate for a valid entry";
      node[dst].pt[src].valid := true;
      node[dst].pt[src].marked := false;
    else
      assert node[dst].pt[src].valid "deactivate for an empty entry";
      clear_entry(dst, src);
      mark_others(dst);
    end;
  end;

end;

-- ---- Invariants -----------------------------------------------------------

ruleset s : sock_t do

  invariant "bounded completion once persistent"
    node[s].req = R_ACTIVE -> node[s].bypass <= BYPASS;

  liveness "persistent request completes"
    node[s].req = R_IDLE;

end;
