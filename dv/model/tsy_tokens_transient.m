-- ==== tsy_tokens_transient.m : transient token requests, three sockets ====

-- ---- Sizes ----------------------------------------------------------------

const
  SOCKETS : 3;
  TOKENS  : 3;     -- scaled from eight
  FLIGHT  : 3;     -- token messages in flight, one per token at most
  HOME    : 0;
  QUIET   : 2;     -- socket that issues no requests of its own


type
  sock_t  : 0..SOCKETS-1;
  count_t : 0..TOKENS;
  slot_t  : scalarset(FLIGHT);

  copy_t  : enum { INV, SHD, MOD };
  op_t    : enum { LOAD, STORE };
  req_t   : enum { NOREQ, GETS, GETM };
  trk_t   : enum { T_IDLE, T_TRY1, T_TRY2 };
  lh_t    : enum { LH_IDLE, LH_LOAD, LH_STORE };
  snoop_t : enum { SN_NONE, SN_READ, SN_WRITE, SN_BOUND, SN_OK, SN_RETRY };
  eng_t   : enum { E_IDLE, E_READ, E_DATA };
  give_t  : enum { G_ALL, G_SHARED };

  -- tokens on the response or writeback class
  tmsg_t : record
    valid : boolean;
    dst   : sock_t;
    tok   : count_t;
    own   : boolean;
    dirty : boolean;
    data  : boolean;
    cur   : boolean;
  end;

  -- token cache or home filter entry, cluster copy and tracker
  node_t : record
    tok    : count_t;
    own    : boolean;
    dirty  : boolean;
    cl     : copy_t;
    clcur  : boolean;
    clwb   : boolean;
    trk    : trk_t;
    op     : op_t;
    buf    : boolean;
    bufcur : boolean;
    defer  : array [sock_t] of req_t;
  end;

  -- local home and request engine entry
  home_t : record
    mem     : boolean;
    wp      : boolean;
    w       : boolean;
    wcur    : boolean;
    creq    : req_t;
    lh      : lh_t;
    snoop   : snoop_t;
    sdata   : boolean;
    scur    : boolean;
    eng     : eng_t;
    ereq    : sock_t;
    eown    : boolean;
    ecancel : boolean;
    etok    : count_t;
    eowntok : boolean;
    esend   : boolean;
    edirty  : boolean;
    edcur   : boolean;
  end;

var
  node   : array [sock_t] of node_t;
  hm     : home_t;
  req    : array [sock_t] of array [sock_t] of req_t;
  flight : array [slot_t] of tmsg_t;

-- ---- Helpers --------------------------------------------------------------

procedure send_tokens(dst : sock_t; tok : count_t;
                      own : boolean; dirty : boolean; data : boolean; cur : boolean);
var done : boolean;
begin
  assert tok > 0 "empty token message";
  assert !own | data "owner token leaves without data";
  done := false;
  for i : slot_t do
    if !done & isundefined(flight[i].valid) then
      flight[i].valid := true;
      flight[i].dst   := dst;
      flight[i].tok   := tok;
      flight[i].own   := own;
      flight[i].dirty := own & dirty;
      flight[i].data  := data;
      flight[i].cur   := data & cur;
      done := true;
    end;
  end;
  assert done "token message slots full";
end;

-- a store makes every other copy of the line stale
procedure store_at();
begin
  for s : sock_t do
    if node[s].cl != INV then
      node[s].clcur := false;
    end;
    if node[s].buf then
      node[s].bufcur := false;
    end;
  end;
  hm.mem := false;
  if hm.w then hm.wcur := false; end;
  if hm.sdata then hm.scur := false; end;
  if hm.eng = E_DATA then hm.edcur := false; end;
  for i : slot_t do
    if !isundefined(flight[i].valid) then
      if flight[i].data then
        flight[i].cur := false;
      end;
    end;
  end;
end;

procedure clear_buf(s : sock_t);
begin
  node[s].buf := false;
  undefine node[s].bufcur;
end;

procedure clear_copy(s : sock_t);
begin
  node[s].cl := INV;
  undefine node[s].clcur;
  undefine node[s].clwb;
end;

-- data a remote socket can send with its owner token
function rdata(s : sock_t) : boolean;
begin
  return node[s].buf | node[s].cl != INV;
end;

function rcur(s : sock_t) : boolean;
begin
  if node[s].buf then
    return node[s].bufcur;
  end;
  return node[s].clcur;
end;

-- remote socket sends all its tokens, or one plain token with the data
procedure remote_give(s : sock_t; dst : sock_t; mode : give_t);
var tok : count_t; own : boolean; dirty : boolean; data : boolean; cur : boolean;
begin
  if node[s].own | mode = G_SHARED then
    assert rdata(s) "owner token held without data";
    data := true;
    cur := rcur(s);
  else
    data := false;
    cur := false;
  end;
  if mode = G_ALL | node[s].tok = 1 then
    -- last token leaves, local copy invalidated first (rule 4)
    tok := node[s].tok;
    own := node[s].own;
    dirty := node[s].dirty;
    node[s].tok := 0;
    node[s].own := false;
    node[s].dirty := false;
    clear_copy(s);
    clear_buf(s);
  else
    tok := 1;
    own := false;
    dirty := false;
    node[s].tok := node[s].tok - 1;
    if node[s].cl = MOD then
      node[s].cl := SHD;
    end;
  end;
  send_tokens(dst, tok, own, dirty, data, cur);
end;

function need_met(s : sock_t) : boolean;
begin
  if s = HOME then
    if node[s].op = LOAD then
      return node[s].own;
    else
      return node[s].tok = TOKENS;
    end;
  else
    if node[s].op = LOAD then
      return node[s].tok >= 1 & rdata(s);
    else
      return node[s].tok = TOKENS & rdata(s);
    end;
  end;
end;

function agent_busy(s : sock_t) : boolean;
begin
  if s = HOME then
    return node[s].trk != T_IDLE | hm.eng != E_IDLE;
  end;
  return node[s].trk != T_IDLE;
end;

-- The quiet socket never holds tokens, so it would answer nothing. Requests to
-- it are left out to keep the state space small.
procedure broadcast(s : sock_t);
begin
  for x : sock_t do
    if x != s & x != QUIET then
      if node[s].op = LOAD then
        req[x][s] := GETS;
      else
        req[x][s] := GETM;
      end;
    end;
  end;
end;

-- engine entry takes its tokens off the home count (mesh rule 1)
procedure engine_alloc(r : sock_t; mode : give_t);
begin
  hm.eng := E_READ;
  hm.ereq := r;
  hm.ecancel := false;
  if mode = G_ALL | node[HOME].tok = 1 then
    hm.etok := node[HOME].tok;
    hm.eowntok := node[HOME].own;
    hm.esend := node[HOME].own;
    hm.eown := true;
    node[HOME].tok := 0;
    node[HOME].own := false;
  else
    hm.etok := 1;
    hm.eowntok := false;
    hm.esend := true;
    hm.eown := false;
    node[HOME].tok := node[HOME].tok - 1;
  end;
end;

procedure engine_free();
begin
  hm.eng := E_IDLE;
  undefine hm.ereq;
  undefine hm.eown;
  undefine hm.ecancel;
  undefine hm.etok;
  undefine hm.eowntok;
  undefine hm.esend;
  undefine hm.edirty;
  undefine hm.edcur;
end;

procedure bridge_write(cur : boolean);
begin
  assert !hm.w "second bridge write";
  hm.w := true;
  hm.wcur := cur;
  hm.wp := true;
end;

-- transient request answered by rules 1 and 2
procedure answer(s : sock_t; r : sock_t; kind : req_t);
begin
  if s = HOME then
    if kind = GETS & node[s].own then
      engine_alloc(r, G_SHARED);
    elsif kind = GETM & node[s].tok > 0 then
      engine_alloc(r, G_ALL);
    end;
  else
    if kind = GETS & node[s].own then
      remote_give(s, r, G_SHARED);
    elsif kind = GETM & node[s].tok > 0 then
      remote_give(s, r, G_ALL);
    end;
  end;
end;

procedure tracker_done(s : sock_t);
begin
  node[s].trk := T_IDLE;
  undefine node[s].op;
end;

-- ---- Start state ----------------------------------------------------------

startstate
begin
  undefine node;
  undefine hm;
  undefine flight;
  for s : sock_t do
    node[s].tok := 0;
    node[s].own := false;
    node[s].dirty := false;
    node[s].cl := INV;
    node[s].trk := T_IDLE;
    node[s].buf := false;
    for x : sock_t do
      node[s].defer[x] := NOREQ;
      req[s][x] := NOREQ;
    end;
  end;
  node[HOME].tok := TOKENS;
  node[HOME].own := true;
  hm.mem := true;
  hm.wp := false;
  hm.w := false;
  hm.creq := NOREQ;
  hm.lh := LH_IDLE;
  hm.snoop := SN_NONE;
  hm.sdata := false;
  hm.eng := E_IDLE;
end;

-- ---- Remote cluster -------------------------------------------------------

ruleset s : sock_t do

  rule "remote load hit"
    s != HOME & node[s].cl != INV
  ==>
  begin
    assert node[s].clcur "load returns a stale value";
  end;

  rule "remote store hit"
    s != HOME & node[s].cl != INV & node[s].tok = TOKENS & node[s].trk = T_IDLE
  ==>
  begin
    store_at();
    node[s].cl := MOD;
    node[s].clcur := true;
    node[s].clwb := true;
    node[s].dirty := true;
  end;

  rule "remote load miss"
    s != HOME & s != QUIET & node[s].trk = T_IDLE & node[s].cl = INV
  ==>
  begin
    node[s].op := LOAD;
    node[s].trk := T_TRY1;
    broadcast(s);
  end;

  rule "remote store miss"
    s != HOME & s != QUIET & node[s].trk = T_IDLE &
    (node[s].cl = INV | node[s].tok < TOKENS)
  ==>
  begin
    node[s].op := STORE;
    node[s].trk := T_TRY1;
    broadcast(s);
  end;

  -- the socket keeps no line without a cluster copy
  rule "remote cluster evict"
    s != HOME & node[s].cl != INV & node[s].trk = T_IDLE
  ==>
  begin
    if !node[s].clwb then
      clear_copy(s);
    end;
    if node[s].tok > 0 then
      remote_give(s, HOME, G_ALL);
    else
      clear_copy(s);
    end;
  end;

end;

-- ---- Home cluster and local home ------------------------------------------

rule "home load hit"
  node[HOME].cl != INV
==>
begin
  assert node[HOME].clcur "load returns a stale value";
end;

rule "home store hit"
  node[HOME].cl = MOD
==>
begin
  store_at();
  node[HOME].clcur := true;
end;

rule "home load miss"
  node[HOME].cl = INV & hm.creq = NOREQ
==>
begin
  hm.creq := GETS;
end;

rule "home store miss"
  node[HOME].cl != MOD & hm.creq = NOREQ
==>
begin
  hm.creq := GETM;
end;

-- the local home takes a cluster writeback before later requests of the line
rule "home cluster evict"
  node[HOME].cl != INV & hm.creq = NOREQ
==>
begin
  if node[HOME].cl = MOD then
    hm.mem := node[HOME].clcur;
  end;
  clear_copy(HOME);
end;

rule "local home takes cluster request"
  hm.lh = LH_IDLE & hm.creq != NOREQ
==>
begin
  if hm.creq = GETS then
    hm.lh := LH_LOAD;
    hm.snoop := SN_READ;
  else
    hm.lh := LH_STORE;
    hm.snoop := SN_WRITE;
  end;
end;

rule "local home takes bridge write"
  hm.lh = LH_IDLE & hm.w
==>
begin
  hm.mem := hm.wcur;
  hm.w := false;
  undefine hm.wcur;
  hm.wp := false;
end;

rule "local home takes engine read"
  hm.lh = LH_IDLE & hm.eng = E_READ & !hm.wp
==>
begin
  if hm.eown then
    if node[HOME].cl = MOD then
      hm.edirty := true;
      hm.edcur := node[HOME].clcur;
    else
      hm.edirty := false;
      hm.edcur := hm.mem;
    end;
    clear_copy(HOME);
  else
    if node[HOME].cl = MOD then
      hm.mem := node[HOME].clcur;
      node[HOME].cl := SHD;
    end;
    hm.edirty := false;
    hm.edcur := hm.mem;
  end;
  hm.eng := E_DATA;
end;

rule "local home gets snoop answer"
  hm.snoop = SN_OK | hm.snoop = SN_RETRY
==>
var cur : boolean;
begin
  if hm.snoop = SN_OK then
    if hm.sdata then
      cur := hm.scur;
      if hm.lh = LH_LOAD then
        hm.mem := cur;
      end;
    elsif node[HOME].cl != INV then
      cur := node[HOME].clcur;
    else
      cur := hm.mem;
    end;
    if hm.lh = LH_LOAD then
      assert cur "load returns a stale value";
      if node[HOME].cl = INV then
        node[HOME].cl := SHD;
        node[HOME].clcur := cur;
      end;
    else
      store_at();
      node[HOME].cl := MOD;
      node[HOME].clcur := true;
    end;
    hm.creq := NOREQ;
  end;
  hm.lh := LH_IDLE;
  hm.snoop := SN_NONE;
  hm.sdata := false;
  undefine hm.scur;
end;

-- home snoop reaches the bridge
rule "bridge takes home snoop"
  hm.snoop = SN_READ | hm.snoop = SN_WRITE
==>
begin
  if hm.wp | hm.eng != E_IDLE then
    if !hm.wp & hm.eng != E_IDLE & !hm.ecancel then
      -- mesh rule 2: cancel the transient entry and take its tokens back
      node[HOME].tok := node[HOME].tok + hm.etok;
      node[HOME].own := node[HOME].own | hm.eowntok;
      hm.ecancel := true;
      undefine hm.etok;
      undefine hm.eowntok;
    end;
    hm.snoop := SN_RETRY;
  elsif node[HOME].trk = T_IDLE &
        ((hm.snoop = SN_READ & node[HOME].own) |
         (hm.snoop = SN_WRITE & node[HOME].tok = TOKENS)) then
    hm.snoop := SN_OK;
  else
    -- bind to a tracker, the one kept from a retried snoop if any (mesh rule 4)
    if node[HOME].trk = T_IDLE then
      if hm.snoop = SN_READ then
        node[HOME].op := LOAD;
      else
        node[HOME].op := STORE;
      end;
      node[HOME].trk := T_TRY1;
      broadcast(HOME);
    elsif hm.snoop = SN_WRITE then
      node[HOME].op := STORE;
    end;
    hm.snoop := SN_BOUND;
  end;
end;

-- mesh rules 3 and 5: a bound snoop lets the local home take a queued read or write
rule "bridge retries bound snoop"
  hm.snoop = SN_BOUND & ((!need_met(HOME) & hm.eng = E_READ) | hm.wp)
==>
begin
  hm.snoop := SN_RETRY;
end;

rule "engine gets data"
  hm.eng = E_DATA
==>
begin
  if hm.ecancel then
    -- ownership data of a cancelled entry goes back to the local home
    if hm.edirty then
      bridge_write(hm.edcur);
    end;
  elsif hm.etok > 0 then
    send_tokens(hm.ereq, hm.etok, hm.eowntok, hm.edirty, hm.esend, hm.edcur);
  end;
  engine_free();
end;

-- ---- Tracker --------------------------------------------------------------

ruleset s : sock_t do

  rule "tracker completes"
    node[s].trk != T_IDLE & need_met(s) &
    (s != HOME | (hm.snoop = SN_BOUND & !hm.wp))
  ==>
  begin
    if s = HOME then
      -- answer the home snoop with the line when it came back
      hm.snoop := SN_OK;
      hm.sdata := node[s].buf;
      if node[s].buf then
        hm.scur := node[s].bufcur;
      end;
      node[s].dirty := false;
      clear_buf(s);
    else
      if node[s].buf then
        node[s].clcur := node[s].bufcur;
        -- any owner copy carries the writeback, clean or dirty
        node[s].clwb := node[s].own;
      end;
      clear_buf(s);
      if node[s].op = LOAD then
        assert node[s].clcur "load returns a stale value";
        if node[s].cl = INV then
          node[s].cl := SHD;
        end;
      else
        store_at();
        node[s].cl := MOD;
        node[s].clcur := true;
        node[s].clwb := true;
        node[s].dirty := true;
      end;
    end;
    tracker_done(s);
  end;

  rule "tracker times out"
    node[s].trk = T_TRY1 & !need_met(s)
  ==>
  begin
    node[s].trk := T_TRY2;
    broadcast(s);
  end;

  -- The second failure escalates, which the persistent model covers. Here the
  -- request leaves the model: a remote tracker sends what it holds home, and a
  -- home tracker keeps its tokens and has its snoop retried.
  rule "tracker escalates"
    node[s].trk = T_TRY2 & !need_met(s)
  ==>
  begin
    if s = HOME then
      if hm.snoop = SN_BOUND then
        hm.snoop := SN_RETRY;
      end;
    elsif node[s].tok > 0 then
      remote_give(s, HOME, G_ALL);
    else
      clear_copy(s);
      clear_buf(s);
    end;
    tracker_done(s);
  end;

end;

-- ---- Request class delivery -----------------------------------------------

ruleset d : sock_t; r : sock_t do

  rule "request delivered"
    req[d][r] != NOREQ
  ==>
  var kind : req_t;
  begin
    kind := req[d][r];
    req[d][r] := NOREQ;
    if agent_busy(d) then
      node[d].defer[r] := kind;
    else
      answer(d, r, kind);
    end;
  end;

  rule "deferred request answered"
    node[d].defer[r] != NOREQ & !agent_busy(d)
  ==>
  var kind : req_t;
  begin
    kind := node[d].defer[r];
    node[d].defer[r] := NOREQ;
    answer(d, r, kind);
  end;

  -- dropped only once its requester has given up, as REQ_TIMEOUT is also the
  -- requester's own timeout
  rule "deferred request times out"
    node[d].defer[r] != NOREQ & node[r].trk = T_IDLE
  ==>
  begin
    node[d].defer[r] := NOREQ;
  end;

end;

-- ---- Token arrival, rule 5 ------------------------------------------------

ruleset i : slot_t do

  rule "tokens arrive"
    !isundefined(flight[i].valid)
  ==>
  var m : tmsg_t; s : sock_t;
  begin
    m := flight[i];
    undefine flight[i];
    s := m.dst;
    assert node[s].tok + m.tok <= TOKENS "token count over eight";
    if node[s].trk != T_IDLE | s = HOME then
      node[s].tok := node[s].tok + m.tok;
      if m.own then
        assert !node[s].own "second owner token";
        node[s].own := true;
        if s = HOME then
          -- sunk at the home, dirty data goes to the local home (mesh rule 5)
          if m.dirty then
            bridge_write(m.cur);
          end;
        else
          node[s].dirty := m.dirty;
          node[s].buf := true;
          node[s].bufcur := m.cur;
        end;
      elsif m.data & s != HOME & !node[s].buf then
        node[s].buf := true;
        node[s].bufcur := m.cur;
      end;
    else
      send_tokens(HOME, m.tok, m.own, m.dirty, m.data, m.cur);
    end;
  end;

end;

-- ---- Invariants -----------------------------------------------------------

function engine_tokens() : count_t;
begin
  if hm.eng != E_IDLE then
    if !hm.ecancel then
      return hm.etok;
    end;
  end;
  return 0;
end;

function engine_owner() : boolean;
begin
  if hm.eng != E_IDLE then
    if !hm.ecancel then
      return hm.eowntok;
    end;
  end;
  return false;
end;

function tokens_total() : 0..SOCKETS * TOKENS + FLIGHT * TOKENS;
var n : 0..SOCKETS * TOKENS + FLIGHT * TOKENS;
begin
  n := engine_tokens();
  for s : sock_t do
    n := n + node[s].tok;
  end;
  for i : slot_t do
    if !isundefined(flight[i].valid) then
      n := n + flight[i].tok;
    end;
  end;
  return n;
end;

function owners_total() : 0..SOCKETS + FLIGHT + 1;
var n : 0..SOCKETS + FLIGHT + 1;
begin
  n := engine_owner() ? 1 : 0;
  for s : sock_t do
    if node[s].own then n := n + 1; end;
  end;
  for i : slot_t do
    if !isundefined(flight[i].valid) then
      if flight[i].own then n := n + 1; end;
    end;
  end;
  return n;
end;

invariant "token conservation"
  tokens_total() = TOKENS & owners_total() = 1;

-- Other sockets can keep issuing requests around a stuck local home, which the
-- deadlock check would not see, so the local home must always be able to finish.
liveness "local home can finish"
  hm.lh = LH_IDLE & hm.eng = E_IDLE;

ruleset s : sock_t do

  invariant "single writer holds all tokens"
    node[s].cl = MOD ->
      (node[s].tok + (s = HOME ? engine_tokens() : 0) = TOKENS &
       forall x : sock_t do x = s | (node[x].tok = 0 & node[x].cl = INV) end);

  invariant "every cached copy holds the latest store"
    node[s].cl != INV -> node[s].clcur;

  invariant "remote copy holds a token"
    (s != HOME & node[s].cl != INV & node[s].trk = T_IDLE) -> node[s].tok > 0;

end;
