-- ==== tsy_tokens_persistent.m : persistent token requests, three sockets ====

-- ---- Sizes ----------------------------------------------------------------

const
  SOCKETS : 3;
  LINES   : 1;     -- line 0, homed at socket 0
  TOKENS  : 2;     -- scaled from eight
  FLIGHT  : 2;     -- token messages in flight, one per token at most
  PDEPTH  : 2;     -- persistent FIFO depth per socket pair
  MAXREQ  : 1;     -- requests in progress at once, all sockets
  QUIET   : 2;     -- socket that issues no requests of its own


type
  sock_t   : 0..SOCKETS-1;
  line_t   : 0..LINES-1;
  count_t  : 0..TOKENS;
  slot_t   : scalarset(FLIGHT);
  pidx_t   : 0..PDEPTH-1;
  plen_t   : 0..PDEPTH;

  copy_t  : enum { INV, SHD, MOD };
  op_t    : enum { LOAD, STORE };
  req_t   : enum { NOREQ, GETS, GETM };
  trk_t   : enum { T_IDLE, T_TRY, T_PWAIT, T_PACT };
  lh_t    : enum { LH_IDLE, LH_LOAD, LH_STORE };
  snoop_t : enum { SN_NONE, SN_READ, SN_WRITE, SN_BOUND, SN_OK, SN_RETRY };
  eng_t   : enum { E_IDLE, E_READ, E_DATA };
  give_t  : enum { G_ALL, G_OWNER, G_SHARED };

  -- tokens on the response or writeback class
  tmsg_t : record
    line  : line_t;
    dst   : sock_t;
    tok   : count_t;
    own   : boolean;
    dirty : boolean;
    data  : boolean;
    cur   : boolean;
  end;

  pmsg_t : record
    act   : boolean;
    line  : line_t;
    write : boolean;
  end;

  pfifo_t : record
    len : plen_t;
    q   : array [pidx_t] of pmsg_t;
  end;

  pent_t : record
    valid  : boolean;
    write  : boolean;
    marked : boolean;
  end;

  -- socket state of one line: token cache entry or home filter entry,
  -- the local agent copy, the tracker and the persistent table row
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
    pt     : array [sock_t] of pent_t;
  end;

  -- local home and request engine of a home line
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
    epers   : boolean;
    ecancel : boolean;
    etok    : count_t;
    eowntok : boolean;
    esend   : boolean;
    edirty  : boolean;
    edcur   : boolean;
  end;

var
  node   : array [sock_t] of array [line_t] of node_t;
  hm     : array [line_t] of home_t;
  req    : array [sock_t] of array [sock_t] of array [line_t] of req_t;
  flight : array [slot_t] of tmsg_t;
  pq     : array [sock_t] of array [sock_t] of pfifo_t;

-- ---- Helpers --------------------------------------------------------------

function home(l : line_t) : sock_t;
begin
  return l;
end;

function active(s : sock_t; l : line_t) : sock_t;
begin
  for x : sock_t do
    if node[s][l].pt[x].valid then
      return x;
    end;
  end;
  return s;
end;

-- another socket's persistent request is active in this socket's table
function other_active(s : sock_t; l : line_t) : boolean;
begin
  return exists x : sock_t do node[s][l].pt[x].valid end & active(s, l) != s;
end;

function marked_any(s : sock_t; l : line_t) : boolean;
begin
  return exists x : sock_t do node[s][l].pt[x].valid & node[s][l].pt[x].marked end;
end;

-- persistent class credit toward every other socket
function pcredit(s : sock_t) : boolean;
begin
  return forall x : sock_t do x = s | x = QUIET | pq[s][x].len < PDEPTH end;
end;

procedure send_tokens(l : line_t; dst : sock_t; tok : count_t;
                      own : boolean; dirty : boolean; data : boolean; cur : boolean);
var done : boolean;
begin
  assert tok > 0 "empty token message";
  assert !own | data "owner token leaves without data";
  done := false;
  for i : slot_t do
    if !done & isundefined(flight[i].line) then
      flight[i].line  := l;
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

procedure pq_push(src : sock_t; dst : sock_t; act : boolean; l : line_t; write : boolean);
begin
  assert pq[src][dst].len < PDEPTH "persistent FIFO full";
  pq[src][dst].q[pq[src][dst].len].act  := act;
  pq[src][dst].q[pq[src][dst].len].line := l;
  pq[src][dst].q[pq[src][dst].len].write := act & write;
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

procedure mark_others(s : sock_t; l : line_t);
begin
  for x : sock_t do
    if node[s][l].pt[x].valid then
      node[s][l].pt[x].marked := true;
    end;
  end;
end;

procedure clear_entry(s : sock_t; l : line_t; x : sock_t);
begin
  node[s][l].pt[x].valid := false;
  undefine node[s][l].pt[x].write;
  undefine node[s][l].pt[x].marked;
end;

-- a store makes every other copy of the line stale
procedure store_at(l : line_t);
begin
  for s : sock_t do
    if node[s][l].cl != INV then
      node[s][l].clcur := false;
    end;
    if node[s][l].buf then
      node[s][l].bufcur := false;
    end;
  end;
  hm[l].mem := false;
  if hm[l].w then hm[l].wcur := false; end;
  if hm[l].sdata then hm[l].scur := false; end;
  if hm[l].eng = E_DATA then hm[l].edcur := false; end;
  for i : slot_t do
    if !isundefined(flight[i].line) then
      if flight[i].line = l & flight[i].data then
        flight[i].cur := false;
      end;
    end;
  end;
end;

procedure clear_buf(s : sock_t; l : line_t);
begin
  node[s][l].buf := false;
  undefine node[s][l].bufcur;
end;

procedure clear_copy(s : sock_t; l : line_t);
begin
  node[s][l].cl := INV;
  undefine node[s][l].clcur;
  undefine node[s][l].clwb;
end;

-- data a remote socket can send with its owner token
function rdata(s : sock_t; l : line_t) : boolean;
begin
  return node[s][l].buf | node[s][l].cl != INV;
end;

function rcur(s : sock_t; l : line_t) : boolean;
begin
  if node[s][l].buf then
    return node[s][l].bufcur;
  end;
  return node[s][l].clcur;
end;

-- remote socket sends tokens away: all of them, the owner token alone
-- (persistent read), or one plain token with the data (transient read)
procedure remote_give(s : sock_t; l : line_t; dst : sock_t; mode : give_t);
var tok : count_t; own : boolean; dirty : boolean; data : boolean; cur : boolean;
begin
  if node[s][l].own | mode = G_SHARED then
    assert rdata(s, l) "owner token held without data";
    data := true;
    cur := rcur(s, l);
  else
    data := false;
    cur := false;
  end;
  if mode = G_ALL | node[s][l].tok = 1 then
    -- last token leaves, local copy invalidated first (rule 4)
    tok := node[s][l].tok;
    own := node[s][l].own;
    dirty := node[s][l].dirty;
    node[s][l].tok := 0;
    node[s][l].own := false;
    node[s][l].dirty := false;
    clear_copy(s, l);
    clear_buf(s, l);
  elsif mode = G_OWNER then
    tok := 1;
    own := true;
    dirty := node[s][l].dirty;
    node[s][l].tok := node[s][l].tok - 1;
    node[s][l].own := false;
    node[s][l].dirty := false;
    if node[s][l].cl = MOD then
      node[s][l].cl := SHD;
    end;
    if node[s][l].cl != INV then
      node[s][l].clwb := false;
    end;
    clear_buf(s, l);
  else
    tok := 1;
    own := false;
    dirty := false;
    node[s][l].tok := node[s][l].tok - 1;
    if node[s][l].cl = MOD then
      node[s][l].cl := SHD;
    end;
  end;
  send_tokens(l, dst, tok, own, dirty, data, cur);
end;

function need_met(s : sock_t; l : line_t) : boolean;
begin
  if s = home(l) then
    if node[s][l].op = LOAD then
      return node[s][l].own;
    else
      return node[s][l].tok = TOKENS;
    end;
  else
    if node[s][l].op = LOAD then
      return node[s][l].tok >= 1 & rdata(s, l);
    else
      return node[s][l].tok = TOKENS & rdata(s, l);
    end;
  end;
end;

function busy_trackers() : 0..SOCKETS * LINES;
var n : 0..SOCKETS * LINES;
begin
  n := 0;
  for s : sock_t do
    for l : line_t do
      if node[s][l].trk != T_IDLE then n := n + 1; end;
    end;
  end;
  return n;
end;

function agent_busy(s : sock_t; l : line_t) : boolean;
begin
  if s = home(l) then
    return node[s][l].trk != T_IDLE | hm[l].eng != E_IDLE;
  end;
  return node[s][l].trk != T_IDLE;
end;

-- The quiet socket never holds tokens, so it would answer nothing. Requests to
-- it are left out to keep the state space small.
procedure broadcast(s : sock_t; l : line_t);
begin
  for x : sock_t do
    if x != s & x != QUIET then
      if node[s][l].op = LOAD then
        req[x][s][l] := GETS;
      else
        req[x][s][l] := GETM;
      end;
    end;
  end;
end;

-- The quiet socket holds no tokens and forwards nothing, so persistent messages
-- to it are left out. Its table is checked in the marking model.
procedure activate(s : sock_t; l : line_t);
begin
  node[s][l].trk := T_PACT;
  node[s][l].pt[s].valid := true;
  node[s][l].pt[s].write := node[s][l].op = STORE;
  node[s][l].pt[s].marked := false;
  for x : sock_t do
    if x != s & x != QUIET then
      pq_push(s, x, true, l, node[s][l].op = STORE);
    end;
  end;
end;

procedure deactivate(s : sock_t; l : line_t);
begin
  clear_entry(s, l, s);
  mark_others(s, l);
  for x : sock_t do
    if x != s & x != QUIET then
      pq_push(s, x, false, l, false);
    end;
  end;
end;

-- engine entry at the home takes tokens off the home count (mesh rule 1)
procedure engine_alloc(l : line_t; r : sock_t; mode : give_t; pers : boolean);
var h : sock_t;
begin
  h := home(l);
  hm[l].eng := E_READ;
  hm[l].ereq := r;
  hm[l].epers := pers;
  hm[l].ecancel := false;
  if mode = G_ALL | node[h][l].tok = 1 then
    hm[l].etok := node[h][l].tok;
    hm[l].eowntok := node[h][l].own;
    hm[l].esend := node[h][l].own;
    hm[l].eown := true;
    node[h][l].tok := 0;
    node[h][l].own := false;
  elsif mode = G_OWNER then
    hm[l].etok := 1;
    hm[l].eowntok := true;
    hm[l].esend := true;
    hm[l].eown := false;
    node[h][l].tok := node[h][l].tok - 1;
    node[h][l].own := false;
  else
    hm[l].etok := 1;
    hm[l].eowntok := false;
    hm[l].esend := true;
    hm[l].eown := false;
    node[h][l].tok := node[h][l].tok - 1;
  end;
end;

procedure engine_free(l : line_t);
begin
  hm[l].eng := E_IDLE;
  undefine hm[l].ereq;
  undefine hm[l].eown;
  undefine hm[l].epers;
  undefine hm[l].ecancel;
  undefine hm[l].etok;
  undefine hm[l].eowntok;
  undefine hm[l].esend;
  undefine hm[l].edirty;
  undefine hm[l].edcur;
end;

-- transient request answered by rules 1 and 2
procedure answer(s : sock_t; l : line_t; r : sock_t; kind : req_t);
begin
  if s = home(l) then
    if kind = GETS & node[s][l].own then
      engine_alloc(l, r, G_SHARED, false);
    elsif kind = GETM & node[s][l].tok > 0 then
      engine_alloc(l, r, G_ALL, false);
    end;
  else
    if kind = GETS & node[s][l].own then
      remote_give(s, l, r, G_SHARED);
    elsif kind = GETM & node[s][l].tok > 0 then
      remote_give(s, l, r, G_ALL);
    end;
  end;
end;

procedure tracker_done(s : sock_t; l : line_t);
begin
  if node[s][l].trk = T_PACT then
    deactivate(s, l);
  end;
  node[s][l].trk := T_IDLE;
  undefine node[s][l].op;
end;

-- ---- Start state ----------------------------------------------------------

startstate
begin
  undefine node;
  undefine hm;
  undefine flight;
  undefine pq;
  for s : sock_t do
    for l : line_t do
      node[s][l].tok := 0;
      node[s][l].own := false;
      node[s][l].dirty := false;
      node[s][l].cl := INV;
      node[s][l].trk := T_IDLE;
      node[s][l].buf := false;
      for x : sock_t do
        node[s][l].pt[x].valid := false;
        req[s][x][l] := NOREQ;
      end;
      for x : sock_t do
        pq[s][x].len := 0;
      end;
    end;
  end;
  for l : line_t do
    node[home(l)][l].tok := TOKENS;
    node[home(l)][l].own := true;
    node[home(l)][l].dirty := false;
    hm[l].mem := true;
    hm[l].wp := false;
    hm[l].w := false;
    hm[l].creq := NOREQ;
    hm[l].lh := LH_IDLE;
    hm[l].snoop := SN_NONE;
    hm[l].sdata := false;
    hm[l].eng := E_IDLE;
  end;
end;

-- ---- Remote local agent ---------------------------------------------------

ruleset s : sock_t; l : line_t do

  rule "remote load hit"
    s != home(l) & node[s][l].cl != INV
  ==>
  begin
    assert node[s][l].clcur "load returns a stale value";
  end;

  rule "remote store hit"
    s != home(l) & node[s][l].cl != INV & node[s][l].tok = TOKENS & node[s][l].trk = T_IDLE
  ==>
  begin
    store_at(l);
    node[s][l].cl := MOD;
    node[s][l].clcur := true;
    node[s][l].clwb := true;
    node[s][l].dirty := true;
  end;

  rule "remote load miss"
    s != home(l) & s != QUIET & node[s][l].trk = T_IDLE & node[s][l].cl = INV & busy_trackers() < MAXREQ
  ==>
  begin
    node[s][l].op := LOAD;
    node[s][l].trk := T_TRY;
    broadcast(s, l);
  end;

  rule "remote store miss"
    s != home(l) & s != QUIET & node[s][l].trk = T_IDLE & busy_trackers() < MAXREQ &
    (node[s][l].cl = INV | node[s][l].tok < TOKENS)
  ==>
  begin
    node[s][l].op := STORE;
    node[s][l].trk := T_TRY;
    broadcast(s, l);
  end;

  -- cluster evicts its copy; the socket keeps no line without a copy
  rule "remote cluster evict"
    s != home(l) & node[s][l].cl != INV & node[s][l].trk = T_IDLE
  ==>
  var dst : sock_t;
  begin
    if !node[s][l].clwb then
      -- clean eviction carries no data
      clear_copy(s, l);
    end;
    if node[s][l].tok > 0 then
      if other_active(s, l) then
        dst := active(s, l);
      else
        dst := home(l);
      end;
      remote_give(s, l, dst, G_ALL);
    else
      clear_copy(s, l);
    end;
  end;

end;

-- ---- Home local agent and local home --------------------------------------

ruleset l : line_t do

  rule "home load hit"
    node[home(l)][l].cl != INV
  ==>
  begin
    assert node[home(l)][l].clcur "load returns a stale value";
  end;

  rule "home store hit"
    node[home(l)][l].cl = MOD
  ==>
  begin
    store_at(l);
    node[home(l)][l].clcur := true;
  end;

  rule "home load miss"
    node[home(l)][l].cl = INV & hm[l].creq = NOREQ & busy_trackers() < MAXREQ
  ==>
  begin
    hm[l].creq := GETS;
  end;

  rule "home store miss"
    node[home(l)][l].cl != MOD & hm[l].creq = NOREQ & busy_trackers() < MAXREQ
  ==>
  begin
    hm[l].creq := GETM;
  end;

  rule "home cluster evict"
    node[home(l)][l].cl != INV & hm[l].creq = NOREQ
  ==>
  begin
    -- the local home takes a writeback before any later request of the line
    if node[home(l)][l].cl = MOD then
      hm[l].mem := node[home(l)][l].clcur;
    end;
    clear_copy(home(l), l);
  end;

  -- local home takes the next request of the line, in arrival order
  rule "local home takes cluster request"
    hm[l].lh = LH_IDLE & hm[l].creq != NOREQ
  ==>
  begin
    if hm[l].creq = GETS then
      hm[l].lh := LH_LOAD;
      hm[l].snoop := SN_READ;
    else
      hm[l].lh := LH_STORE;
      hm[l].snoop := SN_WRITE;
    end;
  end;

  rule "local home takes bridge write"
    hm[l].lh = LH_IDLE & hm[l].w
  ==>
  begin
    hm[l].mem := hm[l].wcur;
    hm[l].w := false;
    undefine hm[l].wcur;
    hm[l].wp := false;
  end;

  rule "local home takes engine read"
    hm[l].lh = LH_IDLE & hm[l].eng = E_READ & !hm[l].wp
  ==>
  var h : sock_t;
  begin
    h := home(l);
    if hm[l].eown then
      if node[h][l].cl = MOD then
        hm[l].edirty := true;
        hm[l].edcur := node[h][l].clcur;
      else
        hm[l].edirty := false;
        hm[l].edcur := hm[l].mem;
      end;
      clear_copy(h, l);
    else
      if node[h][l].cl = MOD then
        hm[l].mem := node[h][l].clcur;
        node[h][l].cl := SHD;
      end;
      hm[l].edirty := false;
      hm[l].edcur := hm[l].mem;
    end;
    hm[l].eng := E_DATA;
  end;

  rule "local home gets snoop answer"
    hm[l].snoop = SN_OK | hm[l].snoop = SN_RETRY
  ==>
  var h : sock_t; cur : boolean;
  begin
    h := home(l);
    if hm[l].snoop = SN_OK then
      if hm[l].sdata then
        cur := hm[l].scur;
        if hm[l].lh = LH_LOAD then
          hm[l].mem := cur;
        end;
      elsif node[h][l].cl != INV then
        cur := node[h][l].clcur;
      else
        cur := hm[l].mem;
      end;
      if hm[l].lh = LH_LOAD then
        assert cur "load returns a stale value";
        if node[h][l].cl = INV then
          node[h][l].cl := SHD;
          node[h][l].clcur := cur;
        end;
      else
        store_at(l);
        node[h][l].cl := MOD;
        node[h][l].clcur := true;
      end;
      hm[l].creq := NOREQ;
    end;
    hm[l].lh := LH_IDLE;
    hm[l].snoop := SN_NONE;
    hm[l].sdata := false;
    undefine hm[l].scur;
  end;

  -- home snoop reaches the bridge
  rule "bridge takes home snoop"
    hm[l].snoop = SN_READ | hm[l].snoop = SN_WRITE
  ==>
  var h : sock_t; retry : boolean;
  begin
    h := home(l);
    retry := false;
    if hm[l].wp then
      retry := true;
    end;
    if !retry & hm[l].eng != E_IDLE then
      if hm[l].epers then
        retry := true;
      elsif !hm[l].ecancel then
        -- mesh rule 2: cancel the transient entry and take its tokens back
        node[h][l].tok := node[h][l].tok + hm[l].etok;
        node[h][l].own := node[h][l].own | hm[l].eowntok;
        hm[l].ecancel := true;
        undefine hm[l].etok;
        undefine hm[l].eowntok;
        retry := true;
      else
        retry := true;
      end;
    end;
    if retry then
      hm[l].snoop := SN_RETRY;
      hm[l].sdata := false;
      undefine hm[l].scur;
    elsif node[h][l].trk = T_IDLE &
          ((hm[l].snoop = SN_READ & node[h][l].own) |
           (hm[l].snoop = SN_WRITE & node[h][l].tok = TOKENS)) then
      hm[l].snoop := SN_OK;
    else
      -- bind to a tracker, the one kept from a retried snoop if any (mesh rule 4)
      if node[h][l].trk = T_IDLE then
        if hm[l].snoop = SN_READ then
          node[h][l].op := LOAD;
        else
          node[h][l].op := STORE;
        end;
        node[h][l].trk := T_TRY;
        broadcast(h, l);
      elsif hm[l].snoop = SN_WRITE then
        node[h][l].op := STORE;
      end;
      hm[l].snoop := SN_BOUND;
    end;
  end;

  -- mesh rule 3: a bound snoop waiting for tokens gives way to a persistent request
  rule "bridge retries bound snoop"
    hm[l].snoop = SN_BOUND &
    ((!need_met(home(l), l) & (other_active(home(l), l) | hm[l].eng = E_READ)) | hm[l].wp)
  ==>
  begin
    hm[l].snoop := SN_RETRY;
  end;

  -- engine gets the read data back from the local home
  rule "engine gets data"
    hm[l].eng = E_DATA
  ==>
  begin
    if hm[l].ecancel then
      -- ownership data of a cancelled entry goes back to the local home
      if hm[l].edirty then
        assert !hm[l].w "second bridge write";
        hm[l].w := true;
        hm[l].wcur := hm[l].edcur;
        hm[l].wp := true;
      end;
    elsif hm[l].etok > 0 then
      send_tokens(l, hm[l].ereq, hm[l].etok, hm[l].eowntok,
                  hm[l].edirty, hm[l].esend, hm[l].edcur);
    end;
    engine_free(l);
  end;

  -- forwarding to another socket's active persistent request (rule 7)
  rule "home forwards to persistent request"
    other_active(home(l), l) & hm[l].eng = E_IDLE &
    (node[home(l)][l].own | (node[home(l)][l].pt[active(home(l), l)].write & node[home(l)][l].tok > 0))
  ==>
  var h : sock_t; a : sock_t;
  begin
    h := home(l);
    a := active(h, l);
    if node[h][l].pt[a].write then
      engine_alloc(l, a, G_ALL, true);
    else
      engine_alloc(l, a, G_OWNER, true);
    end;
  end;

end;

-- ---- Remote forwarding to persistent requests -----------------------------

ruleset s : sock_t; l : line_t do

  rule "remote forwards to persistent request"
    s != home(l) & other_active(s, l) &
    (node[s][l].own | (node[s][l].pt[active(s, l)].write & node[s][l].tok > 0))
  ==>
  var a : sock_t;
  begin
    a := active(s, l);
    if node[s][l].pt[a].write then
      remote_give(s, l, a, G_ALL);
    else
      remote_give(s, l, a, G_OWNER);
    end;
  end;

end;

-- ---- Tracker --------------------------------------------------------------

ruleset s : sock_t; l : line_t do

  rule "tracker completes"
    node[s][l].trk != T_IDLE & node[s][l].trk != T_PWAIT & need_met(s, l) &
    (node[s][l].trk != T_PACT | pcredit(s)) &
    (s != home(l) | (hm[l].snoop = SN_BOUND & !hm[l].wp))
  ==>
  begin
    if s = home(l) then
      -- answer the home snoop with the line when it came back
      hm[l].snoop := SN_OK;
      hm[l].sdata := node[s][l].buf;
      if node[s][l].buf then
        hm[l].scur := node[s][l].bufcur;
      end;
      node[s][l].dirty := false;
      clear_buf(s, l);
    else
      if node[s][l].buf then
        node[s][l].clcur := node[s][l].bufcur;
        -- any owner copy carries the writeback, clean or dirty
        node[s][l].clwb := node[s][l].own;
      end;
      clear_buf(s, l);
      if node[s][l].op = LOAD then
        assert node[s][l].clcur "load returns a stale value";
        if node[s][l].cl = INV then
          node[s][l].cl := SHD;
        end;
      else
        store_at(l);
        node[s][l].cl := MOD;
        node[s][l].clcur := true;
        node[s][l].clwb := true;
        node[s][l].dirty := true;
      end;
    end;
    tracker_done(s, l);
  end;

  -- one transient attempt, as the transient model covers the retry
  rule "tracker times out"
    node[s][l].trk = T_TRY & pcredit(s) & !need_met(s, l)
  ==>
  begin
    if marked_any(s, l) then
      node[s][l].trk := T_PWAIT;
    else
      activate(s, l);
    end;
  end;

  rule "tracker activates persistent request"
    node[s][l].trk = T_PWAIT & !marked_any(s, l) & pcredit(s)
  ==>
  begin
    activate(s, l);
  end;

end;

-- ---- Request class delivery -----------------------------------------------

ruleset d : sock_t; r : sock_t; l : line_t do

  rule "request delivered"
    req[d][r][l] != NOREQ
  ==>
  var kind : req_t;
  begin
    kind := req[d][r][l];
    req[d][r][l] := NOREQ;
    -- A request that finds a busy agent is ignored here. Deferral is covered
    -- by the transient model, and a deferred request may be dropped anyway.
    if !other_active(d, l) & !agent_busy(d, l) then
      answer(d, l, r, kind);
    end;
  end;

end;

-- ---- Token arrival, rule 5 ------------------------------------------------

ruleset i : slot_t do

  rule "tokens arrive"
    !isundefined(flight[i].line)
  ==>
  var m : tmsg_t; s : sock_t; l : line_t; a : sock_t;
  begin
    m := flight[i];
    undefine flight[i];
    s := m.dst;
    l := m.line;
    assert node[s][l].tok + m.tok <= TOKENS "token count over eight";
    a := active(s, l);
    -- only the home redirects to a persistent requester (rule 5a)
    if s = home(l) & other_active(s, l) & (node[s][l].pt[a].write | m.own) then
      send_tokens(l, a, m.tok, m.own, m.dirty, m.data, m.cur);
    elsif node[s][l].trk != T_IDLE | s = home(l) then
      node[s][l].tok := node[s][l].tok + m.tok;
      if m.own then
        assert !node[s][l].own "second owner token";
        node[s][l].own := true;
        if s = home(l) then
          -- sunk at the home, dirty data goes to the local home (mesh rule 5)
          if m.dirty then
            assert !hm[l].w "second bridge write";
            hm[l].w := true;
            hm[l].wcur := m.cur;
            hm[l].wp := true;
          end;
        else
          node[s][l].dirty := m.dirty;
          node[s][l].buf := true;
          node[s][l].bufcur := m.cur;
        end;
      elsif m.data & s != home(l) & node[s][l].trk != T_IDLE & !node[s][l].buf then
        node[s][l].buf := true;
        node[s][l].bufcur := m.cur;
      end;
    else
      send_tokens(l, home(l), m.tok, m.own, m.dirty, m.data, m.cur);
    end;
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
      assert !node[dst][m.line].pt[src].valid "activate for a valid entry";
      node[dst][m.line].pt[src].valid := true;
      node[dst][m.line].pt[src].write := m.write;
      node[dst][m.line].pt[src].marked := false;
    else
      assert node[dst][m.line].pt[src].valid "deactivate for an empty entry";
      clear_entry(dst, m.line, src);
      mark_others(dst, m.line);
    end;
  end;

end;

-- ---- Invariants -----------------------------------------------------------

function tokens_of(l : line_t) : 0..3 * TOKENS;
var n : 0..3 * TOKENS;
begin
  n := 0;
  for s : sock_t do
    n := n + node[s][l].tok;
  end;
  for i : slot_t do
    if !isundefined(flight[i].line) then
      if flight[i].line = l then
        n := n + flight[i].tok;
      end;
    end;
  end;
  if hm[l].eng != E_IDLE then
    if !hm[l].ecancel then
      n := n + hm[l].etok;
    end;
  end;
  return n;
end;

function owners_of(l : line_t) : 0..SOCKETS + FLIGHT + 1;
var n : 0..SOCKETS + FLIGHT + 1;
begin
  n := 0;
  for s : sock_t do
    if node[s][l].own then n := n + 1; end;
  end;
  for i : slot_t do
    if !isundefined(flight[i].line) then
      if flight[i].line = l & flight[i].own then
        n := n + 1;
      end;
    end;
  end;
  if hm[l].eng != E_IDLE then
    if !hm[l].ecancel then
      if hm[l].eowntok then n := n + 1; end;
    end;
  end;
  return n;
end;

function engine_tokens(l : line_t) : count_t;
begin
  if hm[l].eng != E_IDLE then
    if !hm[l].ecancel then
      return hm[l].etok;
    end;
  end;
  return 0;
end;

ruleset l : line_t do

  invariant "token conservation"
    tokens_of(l) = TOKENS & owners_of(l) = 1;

end;

ruleset s : sock_t; l : line_t do

  invariant "single writer holds all tokens"
    node[s][l].cl = MOD ->
      (node[s][l].tok + (s = home(l) ? engine_tokens(l) : 0) = TOKENS &
       forall x : sock_t do x = s | (node[x][l].tok = 0 & node[x][l].cl = INV) end);

  invariant "every cached copy holds the latest store"
    node[s][l].cl != INV -> node[s][l].clcur;

  invariant "remote copy holds a token"
    (s != home(l) & node[s][l].cl != INV & node[s][l].trk = T_IDLE) -> node[s][l].tok > 0;



end;
