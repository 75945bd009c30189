-- =============================================================================
-- tl.m : Transaction layer ordering, credit and session model
-- =============================================================================

-- Each end has a requester, a transmitter, a receiver, a completer and a
-- memory of two words (DATA and FLAG). End A posts DATA then FLAG to the
-- memory of B, sets its own FLAG, then reads DATA back from B. End B reads
-- the FLAG of A twice on one ID. Every write carries the value 1, so a
-- word is either old (0) or new (1). Request numbers, delivery marks and the
-- loss flag are checks only.

-- =============================================================================
-- Parameters
-- =============================================================================
const
  CAP        : 2;
  Q_DEPTH    : 2;
  CHAN_DEPTH : 2;
  COUNT_MOD  : 4;
  ATT_MOD    : 4;
  DROPS      : 1;
  RESETS     : 1;
  TIMEOUTS   : 1;
  EVENTS     : 1;
  REQS       : 4;

type
  end_t    : enum { A, B };
  kind_t   : enum { M_INIT, M_CREDIT, M_P, M_NP, M_CPL };
  op_t     : enum { RD, WR, LOCAL };
  addr_t   : enum { DATA, FLAG };
  resp_t   : enum { OKAY, SLVERR };
  tstate_t : enum { T_FREE, T_OUT, T_CPL, T_RETIRED };
  step_t   : enum { S_IDLE, S_WAIT, S_DONE };
  tag_t    : 0 .. 1;
  id_t     : 0 .. 1;
  req_t    : 0 .. REQS - 1;
  count_t  : 0 .. COUNT_MOD - 1;
  att_t    : 0 .. ATT_MOD - 1;
  credit_t : 0 .. CAP;
  ahead_t  : 0 .. 2 * Q_DEPTH;
  fill_t   : 0 .. CHAN_DEPTH;
  slot_t   : 0 .. CHAN_DEPTH - 1;
  qfill_t  : 0 .. Q_DEPTH;
  qslot_t  : 0 .. Q_DEPTH - 1;

  msg_t : record
    kind    : kind_t;
    att     : att_t;
    patt    : att_t;
    reply   : boolean;
    pfreed  : count_t;
    npfreed : count_t;
    op      : op_t;
    addr    : addr_t;
    data    : boolean;
    tag     : tag_t;
    id      : id_t;
    resp    : resp_t;
    req     : req_t;
  end;

  chan_t : record
    fill : fill_t;
    msg  : array [slot_t] of msg_t;
  end;

  -- one entry kind for every queue, idle fields undefined
  entry_t : record
    op     : op_t;
    addr   : addr_t;
    data   : boolean;
    tag    : tag_t;
    id     : id_t;
    resp   : resp_t;
    req    : req_t;
    ahead  : ahead_t;
    posted : boolean;
    stale  : boolean;
  end;

  queue_t : record
    n : qfill_t;
    e : array [qslot_t] of entry_t;
  end;

  read_t : record
    valid : boolean;
    addr  : addr_t;
    tag   : tag_t;
    req   : req_t;
    stale : boolean;
  end;

  tag_rec_t : record
    state : tstate_t;
    req   : req_t;
    data  : boolean;
    resp  : resp_t;
    ahead : ahead_t;
  end;

  node_t : record
    -- session
    up        : boolean;
    sent      : boolean;
    peer_seen : boolean;
    att       : att_t;
    peer_att  : att_t;
    -- transmitter
    txp       : queue_t;
    txnp      : queue_t;
    txcpl     : queue_t;
    pcredit   : credit_t;
    npcredit  : credit_t;
    pseen     : count_t;
    npseen    : count_t;
    -- receiver
    rp        : queue_t;
    rnp       : queue_t;
    pfreed    : count_t;
    npfreed   : count_t;
    preported : count_t;
    npreported: count_t;
    -- completer
    wq        : queue_t;
    rd        : array [id_t] of read_t;
    -- requester
    tag       : array [tag_t] of tag_rec_t;
    -- local memory
    mem       : array [addr_t] of boolean;
  end;

  script_t : record
    step : array [req_t] of step_t;
    resp : array [req_t] of resp_t;
    data : array [req_t] of boolean;
  end;

var
  node      : array [end_t] of node_t;
  chan      : array [end_t] of chan_t;
  script    : array [end_t] of script_t;
  delivered : array [end_t] of array [req_t] of boolean;
  link_up   : boolean;
  drops     : 0 .. DROPS;
  resets    : 0 .. RESETS;
  timeouts  : 0 .. TIMEOUTS;
  lost      : boolean;
  failed    : boolean;

-- =============================================================================
-- Scripts
-- =============================================================================
function events() : 0 .. DROPS + RESETS + TIMEOUTS;
begin
  return drops + resets + timeouts;
end;

function peer(e : end_t) : end_t;
begin
  if e = A then return B; else return A; endif;
end;

function req_op(e : end_t; r : req_t) : op_t;
begin
  if e = B then return RD; endif;
  switch r
  case 0, 1: return WR;
  case 2:    return LOCAL;
  else       return RD;
  endswitch;
end;

function req_addr(e : end_t; r : req_t) : addr_t;
begin
  if e = B | r = 1 | r = 2 then return FLAG; endif;
  return DATA;
end;

function req_id(e : end_t; r : req_t) : id_t;
begin
  return 0;
end;

-- A runs its steps one after another, B issues its second read at once
function may_issue(e : end_t; r : req_t) : boolean;
begin
  if script[e].step[r] != S_IDLE then return false; endif;
  if r = 0 then return true; endif;
  if e = A then return script[e].step[r - 1] = S_DONE; endif;
  return script[e].step[r - 1] != S_IDLE;
end;

-- =============================================================================
-- Queues and channels
-- =============================================================================
procedure q_push(var q : queue_t; x : entry_t);
begin
  if q.n = Q_DEPTH then
    error "queue overflow";
  endif;
  q.e[q.n] := x;
  q.n := q.n + 1;
end;

procedure q_pop(var q : queue_t);
begin
  for i : qslot_t do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    endif;
  endfor;
  q.n := q.n - 1;
  undefine q.e[q.n];
end;

procedure q_clear(var q : queue_t);
begin
  q.n := 0;
  undefine q.e;
end;

procedure q_unstamp(var q : queue_t);
begin
  for i : qslot_t do
    if i < q.n then
      if q.e[i].ahead > 0 then
        q.e[i].ahead := q.e[i].ahead - 1;
      endif;
    endif;
  endfor;
end;

function posted_ahead(e : end_t) : ahead_t;
var n : ahead_t;
begin
  n := node[e].rp.n;
  for i : qslot_t do
    if i < node[e].wq.n then
      if node[e].wq.e[i].posted then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function can_send(e : end_t) : boolean;
begin
  return link_up & chan[e].fill < CHAN_DEPTH;
end;

procedure push(e : end_t; m : msg_t);
begin
  chan[e].msg[chan[e].fill] := m;
  chan[e].msg[chan[e].fill].att := node[e].att;
  if node[e].peer_seen then
    chan[e].msg[chan[e].fill].patt := node[e].peer_att;
  endif;
  chan[e].fill := chan[e].fill + 1;
end;

procedure pop(e : end_t);
begin
  for i : slot_t do
    if i + 1 < chan[e].fill then
      chan[e].msg[i] := chan[e].msg[i + 1];
    endif;
  endfor;
  chan[e].fill := chan[e].fill - 1;
  undefine chan[e].msg[chan[e].fill];
end;

function count_add(a : count_t; b : 0 .. 1) : count_t;
begin
  return (a + b) % COUNT_MOD;
end;

function count_diff(a : count_t; b : count_t) : count_t;
begin
  return (a + COUNT_MOD - b) % COUNT_MOD;
end;

-- =============================================================================
-- Requester answers
-- =============================================================================
procedure answer(e : end_t; r : req_t; resp : resp_t; data : boolean);
begin
  if script[e].step[r] != S_WAIT then
    error "response for a request that is not waiting (duplicate completion)";
  endif;

  -- same-ID order on the R channel
  if req_op(e, r) = RD then
    for k : req_t do
      if k < r & req_op(e, k) = RD & req_id(e, k) = req_id(e, r)
         & script[e].step[k] != S_DONE then
        error "read responses of one ID out of order";
      endif;
    endfor;
  endif;

  script[e].step[r] := S_DONE;
  script[e].resp[r] := resp;
  if resp = OKAY & req_op(e, r) = RD then
    script[e].data[r] := data;
  endif;
  if e = A & req_op(e, r) = WR & resp != OKAY then
    failed := true;
  endif;

  -- producer-consumer checks, void once a posted write failed or was lost
  if resp = OKAY & req_op(e, r) = RD & !failed & !lost then
    if e = A & !data then
      error "A read an old word of B after its own posted writes";
    endif;
    if e = B & data & !node[B].mem[DATA] then
      error "B saw the flag of A before the posted data in its own memory";
    endif;
  endif;
end;

function older_open(e : end_t; t : tag_t) : boolean;
var r : req_t;
begin
  r := node[e].tag[t].req;
  return exists k : req_t do
    k < r & req_op(e, k) = req_op(e, r) & req_id(e, k) = req_id(e, r)
    & script[e].step[k] = S_WAIT
  end;
end;

-- =============================================================================
-- Session end and reset
-- =============================================================================
procedure mark_stale(e : end_t);
begin
  for i : qslot_t do
    if i < node[e].wq.n then
      node[e].wq.e[i].stale := true;
    endif;
  endfor;
  for i : id_t do
    if node[e].rd[i].valid then
      node[e].rd[i].stale := true;
    endif;
  endfor;
end;

procedure clear_credits(e : end_t);
begin
  undefine node[e].pcredit;
  undefine node[e].npcredit;
  undefine node[e].pseen;
  undefine node[e].npseen;
end;

-- oldest first, which keeps each ID in order
procedure fail_tags(e : end_t);
begin
  for r : req_t do
    for t : tag_t do
      if (node[e].tag[t].state = T_OUT | node[e].tag[t].state = T_CPL)
         & node[e].tag[t].req = r then
        answer(e, r, SLVERR, false);
      endif;
    endfor;
  endfor;
  for t : tag_t do
    node[e].tag[t].state := T_FREE;
    undefine node[e].tag[t].req;
    undefine node[e].tag[t].data;
    undefine node[e].tag[t].resp;
    undefine node[e].tag[t].ahead;
  endfor;
end;

-- Posted writes are kept in the transmit queue and the receive P queue
procedure end_session(e : end_t);
begin
  fail_tags(e);
  q_clear(node[e].txnp);
  q_clear(node[e].txcpl);
  q_clear(node[e].rnp);
  mark_stale(e);
  clear_credits(e);
  node[e].up        := false;
  node[e].sent      := false;
  node[e].peer_seen := false;
  node[e].att       := (node[e].att + 1) % ATT_MOD;
  undefine node[e].peer_att;
end;

procedure reset_end(e : end_t);
begin
  end_session(e);
  if node[e].txp.n > 0 | node[e].rp.n > 0 then
    lost := true;
  endif;
  q_clear(node[e].txp);
  q_clear(node[e].rp);
  undefine node[e].pfreed;
  undefine node[e].npfreed;
  undefine node[e].preported;
  undefine node[e].npreported;
end;

-- =============================================================================
-- Receive
-- =============================================================================
procedure take_init(e : end_t; m : msg_t);
begin
  if m.reply then
    -- a reply to an earlier attempt of this end is ignored, and so is a
    -- second reply after a start from both ends at once
    if m.patt != node[e].att then
      return;
    endif;
    if node[e].up then
      if m.att = node[e].peer_att then
        return;
      endif;
      end_session(e);
      return;
    endif;
    node[e].up := true;
  else
    -- every init without the reply bit is answered, also after this end sent
    -- its own, because the peer may have lost the earlier one in a reset
    if node[e].up then
      end_session(e);
    endif;
    node[e].sent := false;
  endif;
  node[e].peer_seen := true;
  node[e].peer_att  := m.att;
  node[e].pcredit   := CAP;
  node[e].npcredit  := CAP;
  node[e].pseen     := 0;
  node[e].npseen    := 0;
end;

function current(e : end_t; m : msg_t) : boolean;
begin
  return node[e].peer_seen & m.att = node[e].peer_att
    & !isundefined(m.patt) & m.patt = node[e].att;
end;

procedure take_credit(e : end_t; m : msg_t);
begin
  if !current(e, m) then
    return;
  endif;
  if node[e].pcredit + count_diff(m.pfreed, node[e].pseen) > CAP
     | node[e].npcredit + count_diff(m.npfreed, node[e].npseen) > CAP then
    error "credit returned beyond the capacity";
  endif;
  node[e].pcredit  := node[e].pcredit + count_diff(m.pfreed, node[e].pseen);
  node[e].npcredit := node[e].npcredit + count_diff(m.npfreed, node[e].npseen);
  node[e].pseen    := m.pfreed;
  node[e].npseen   := m.npfreed;
end;

procedure take_request(e : end_t; m : msg_t);
var x : entry_t;
begin
  if !node[e].up | !current(e, m) then
    if m.kind = M_P then lost := true; endif;
    return;
  endif;
  undefine x;
  x.op   := m.op;
  x.addr := m.addr;
  x.req  := m.req;
  if m.kind = M_P then
    x.data := m.data;
    if node[e].rp.n = CAP then
      error "P credit overdrawn";
    endif;
    q_push(node[e].rp, x);
  else
    if node[e].rnp.n = CAP then
      error "NP credit overdrawn";
    endif;
    x.tag   := m.tag;
    x.id    := m.id;
    x.ahead := posted_ahead(e);
    q_push(node[e].rnp, x);
  endif;
end;

procedure take_completion(e : end_t; m : msg_t);
var t : tag_t;
begin
  if !node[e].up | !current(e, m) then
    return;
  endif;
  t := m.tag;
  switch node[e].tag[t].state
  case T_OUT:
    if node[e].tag[t].req != m.req then
      error "late completion matched to a newer request";
    endif;
    node[e].tag[t].state := T_CPL;
    node[e].tag[t].data  := m.data;
    node[e].tag[t].resp  := m.resp;
    node[e].tag[t].ahead := posted_ahead(e);
  case T_RETIRED:
    node[e].tag[t].state := T_FREE;
    undefine node[e].tag[t].req;
  else
    -- neither outstanding nor retired: dropped
  endswitch;
end;

-- =============================================================================
-- Start
-- =============================================================================
startstate "both ends leave reset"
begin
  for e : end_t do
    undefine node[e];
    node[e].up        := false;
    node[e].sent      := false;
    node[e].peer_seen := false;
    node[e].att       := 0;
    q_clear(node[e].txp);
    q_clear(node[e].txnp);
    q_clear(node[e].txcpl);
    q_clear(node[e].rp);
    q_clear(node[e].rnp);
    q_clear(node[e].wq);
    for i : id_t do
      node[e].rd[i].valid := false;
    endfor;
    for t : tag_t do
      node[e].tag[t].state := T_FREE;
    endfor;
    for a : addr_t do
      node[e].mem[a] := false;
    endfor;
    chan[e].fill := 0;
    undefine chan[e].msg;
    undefine script[e];
    for r : req_t do
      script[e].step[r]  := S_IDLE;
      delivered[e][r]    := false;
      if e = B & r >= 2 then
        script[e].step[r] := S_DONE;
      endif;
    endfor;
  endfor;
  link_up  := true;
  drops    := 0;
  resets   := 0;
  timeouts := 0;
  lost     := false;
  failed   := false;
end;

-- =============================================================================
-- Rules of each end
-- =============================================================================
ruleset e : end_t do

  ---------------------------------------------------------------------------
  -- Requester
  ---------------------------------------------------------------------------
  ruleset r : req_t do
    rule "issue request"
      may_issue(e, r)
      & (req_op(e, r) = LOCAL
         | !node[e].up
         | (req_op(e, r) = WR & node[e].txp.n < Q_DEPTH)
         | (req_op(e, r) = RD & node[e].txnp.n < Q_DEPTH
            & exists t : tag_t do node[e].tag[t].state = T_FREE end))
    ==>
    var x : entry_t;
    var t : tag_t;
    begin
      script[e].step[r] := S_WAIT;
      if req_op(e, r) = LOCAL then
        node[e].mem[req_addr(e, r)] := true;
        script[e].step[r] := S_DONE;
      elsif !node[e].up then
        answer(e, r, SLVERR, false);
      else
        undefine x;
        x.op   := req_op(e, r);
        x.addr := req_addr(e, r);
        x.req  := r;
        if req_op(e, r) = WR then
          x.data := true;
          q_push(node[e].txp, x);
          answer(e, r, OKAY, false);
        else
          t := 1;
          if node[e].tag[0].state = T_FREE then t := 0; endif;
          node[e].tag[t].state := T_OUT;
          node[e].tag[t].req   := r;
          x.tag   := t;
          x.id    := req_id(e, r);
          x.ahead := node[e].txp.n;
          q_push(node[e].txnp, x);
        endif;
      endif;
    end;
  end;

  -- completion wait: every P write that arrived earlier has its response here
  ruleset t : tag_t do
    rule "return completion"
      node[e].tag[t].state = T_CPL & node[e].tag[t].ahead = 0
      & !older_open(e, t)
    ==>
    begin
      answer(e, node[e].tag[t].req, node[e].tag[t].resp, node[e].tag[t].data);
      node[e].tag[t].state := T_FREE;
      undefine node[e].tag[t].req;
      undefine node[e].tag[t].data;
      undefine node[e].tag[t].resp;
      undefine node[e].tag[t].ahead;
    end;

    -- a younger request of the same ID holds its SLVERR until the older
    -- ones are answered, modelled as a timer that only the oldest can fire
    rule "completion timeout"
      node[e].tag[t].state = T_OUT & timeouts < TIMEOUTS & events() < EVENTS
      & !older_open(e, t)
    ==>
    begin
      timeouts := timeouts + 1;
      answer(e, node[e].tag[t].req, SLVERR, false);
      node[e].tag[t].state := T_RETIRED;
    end;
  end;

  ---------------------------------------------------------------------------
  -- Transmitter (any eligible class, which covers the round robin)
  ---------------------------------------------------------------------------
  rule "send init"
    can_send(e) & !node[e].up & !node[e].sent
    & node[e].rp.n = 0 & node[e].rnp.n = 0 & node[e].wq.n = 0
    & !node[e].rd[0].valid & !node[e].rd[1].valid
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind  := M_INIT;
    m.reply := node[e].peer_seen;
    push(e, m);
    node[e].sent       := true;
    node[e].pfreed     := 0;
    node[e].npfreed    := 0;
    node[e].preported  := 0;
    node[e].npreported := 0;
    if node[e].peer_seen then
      node[e].up := true;
    endif;
  end;

  rule "send credit update"
    can_send(e) & node[e].up
    & (node[e].pfreed != node[e].preported | node[e].npfreed != node[e].npreported)
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind    := M_CREDIT;
    m.pfreed  := node[e].pfreed;
    m.npfreed := node[e].npfreed;
    push(e, m);
    node[e].preported  := node[e].pfreed;
    node[e].npreported := node[e].npfreed;
  end;

  rule "send P"
    can_send(e) & node[e].up & node[e].txp.n > 0 & node[e].pcredit > 0
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind := M_P;
    m.op   := WR;
    m.addr := node[e].txp.e[0].addr;
    m.data := node[e].txp.e[0].data;
    m.req  := node[e].txp.e[0].req;
    push(e, m);
    q_pop(node[e].txp);
    node[e].pcredit := node[e].pcredit - 1;
    q_unstamp(node[e].txnp);
    q_unstamp(node[e].txcpl);
  end;

  rule "send NP"
    can_send(e) & node[e].up & node[e].txnp.n > 0
    & node[e].txnp.e[0].ahead = 0 & node[e].npcredit > 0
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind := M_NP;
    m.op   := node[e].txnp.e[0].op;
    m.addr := node[e].txnp.e[0].addr;
    m.tag  := node[e].txnp.e[0].tag;
    m.id   := node[e].txnp.e[0].id;
    m.req  := node[e].txnp.e[0].req;
    push(e, m);
    q_pop(node[e].txnp);
    node[e].npcredit := node[e].npcredit - 1;
  end;

  rule "send CPL"
    can_send(e) & node[e].up & node[e].txcpl.n > 0
    & node[e].txcpl.e[0].ahead = 0
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind := M_CPL;
    m.data := node[e].txcpl.e[0].data;
    m.tag  := node[e].txcpl.e[0].tag;
    m.resp := node[e].txcpl.e[0].resp;
    m.req  := node[e].txcpl.e[0].req;
    push(e, m);
    q_pop(node[e].txcpl);
  end;

  ---------------------------------------------------------------------------
  -- Receiver
  ---------------------------------------------------------------------------
  rule "receive"
    chan[peer(e)].fill > 0
  ==>
  var m : msg_t;
  begin
    m := chan[peer(e)].msg[0];
    pop(peer(e));
    switch m.kind
    case M_INIT:   take_init(e, m);
    case M_CREDIT: take_credit(e, m);
    case M_P:      take_request(e, m);
    case M_NP:     take_request(e, m);
    case M_CPL:    take_completion(e, m);
    endswitch;
  end;

  ---------------------------------------------------------------------------
  -- Completer, one AWID for every write
  ---------------------------------------------------------------------------
  rule "issue P write"
    node[e].rp.n > 0 & node[e].wq.n < Q_DEPTH
  ==>
  var x : entry_t;
  begin
    x := node[e].rp.e[0];
    if delivered[e][x.req] then
      error "posted write delivered twice at the manager port";
    endif;
    delivered[e][x.req] := true;
    x.posted := true;
    x.stale  := false;
    q_push(node[e].wq, x);
    q_pop(node[e].rp);
    node[e].pfreed := count_add(node[e].pfreed, 1);
  end;

  -- posted-write wait at the manager port, one read per ID
  rule "issue NP read"
    node[e].rnp.n > 0 & node[e].rnp.e[0].ahead = 0
    & !node[e].rd[node[e].rnp.e[0].id].valid
  ==>
  var x : entry_t;
  begin
    x := node[e].rnp.e[0];
    if delivered[e][x.req] then
      error "request delivered twice at the manager port";
    endif;
    delivered[e][x.req] := true;
    node[e].rd[x.id].valid := true;
    node[e].rd[x.id].addr  := x.addr;
    node[e].rd[x.id].tag   := x.tag;
    node[e].rd[x.id].req   := x.req;
    node[e].rd[x.id].stale := false;
    q_pop(node[e].rnp);
    node[e].npfreed := count_add(node[e].npfreed, 1);
  end;

  rule "write response"
    node[e].wq.n > 0
  ==>
  var x : entry_t;
  begin
    x := node[e].wq.e[0];
    node[e].mem[x.addr] := x.data;
    q_pop(node[e].wq);
    q_unstamp(node[e].rnp);
    for t : tag_t do
      if node[e].tag[t].state = T_CPL then
        if node[e].tag[t].ahead > 0 then
          node[e].tag[t].ahead := node[e].tag[t].ahead - 1;
        endif;
      endif;
    endfor;
  end;

  ruleset i : id_t do
    rule "read response"
      node[e].rd[i].valid
    ==>
    var x : entry_t;
    begin
      if !node[e].rd[i].stale then
        undefine x;
        x.data  := node[e].mem[node[e].rd[i].addr];
        x.tag   := node[e].rd[i].tag;
        x.req   := node[e].rd[i].req;
        x.resp  := OKAY;
        x.ahead := node[e].txp.n;
        q_push(node[e].txcpl, x);
      endif;
      node[e].rd[i].valid := false;
      undefine node[e].rd[i].addr;
      undefine node[e].rd[i].tag;
      undefine node[e].rd[i].req;
      undefine node[e].rd[i].stale;
    end;
  end;

  ---------------------------------------------------------------------------
  -- Reset of this end alone, its link stays up
  ---------------------------------------------------------------------------
  rule "reset"
    resets < RESETS & events() < EVENTS
  ==>
  begin
    resets := resets + 1;
    reset_end(e);
  end;

end;

-- =============================================================================
-- Link
-- =============================================================================
rule "link drop"
  link_up & drops < DROPS & events() < EVENTS
==>
begin
  drops := drops + 1;
  link_up := false;
  for e : end_t do
    for i : slot_t do
      if i < chan[e].fill then
        if chan[e].msg[i].kind = M_P then lost := true; endif;
      endif;
    endfor;
    chan[e].fill := 0;
    undefine chan[e].msg;
    end_session(e);
  endfor;
end;

rule "link rise"
  !link_up
==>
begin
  link_up := true;
end;

-- =============================================================================
-- Quiescence
-- =============================================================================
function quiet(e : end_t) : boolean;
begin
  return node[e].up & chan[e].fill = 0
    & node[e].txp.n = 0 & node[e].txnp.n = 0 & node[e].txcpl.n = 0
    & node[e].rp.n = 0 & node[e].rnp.n = 0 & node[e].wq.n = 0
    & !node[e].rd[0].valid & !node[e].rd[1].valid
    & node[e].pfreed = node[e].preported & node[e].npfreed = node[e].npreported
    & forall t : tag_t do node[e].tag[t].state = T_FREE end
    & forall r : req_t do script[e].step[r] = S_DONE end;
end;

function all_done() : boolean;
begin
  return link_up & forall e : end_t do quiet(e) end;
end;

rule "quiescent"
  all_done()
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================
function in_flight(e : end_t; k : kind_t) : 0 .. CHAN_DEPTH;
var n : 0 .. CHAN_DEPTH;
begin
  n := 0;
  for i : slot_t do
    if i < chan[e].fill then
      if chan[e].msg[i].kind = k then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function init_in_flight() : boolean;
begin
  return exists e : end_t do in_flight(e, M_INIT) > 0 end;
end;

-- within a session: credit + queued at the peer + in flight + freed but not
-- yet applied = capacity, for each class
invariant "no credit lost or overdrawn"
  (forall e : end_t do node[e].up end) & !init_in_flight()
  -> forall e : end_t do
       node[e].pcredit + node[peer(e)].rp.n + in_flight(e, M_P)
         + count_diff(node[peer(e)].pfreed, node[e].pseen) = CAP
       & node[e].npcredit + node[peer(e)].rnp.n + in_flight(e, M_NP)
         + count_diff(node[peer(e)].npfreed, node[e].npseen) = CAP
     end;

