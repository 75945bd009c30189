-- =============================================================================
-- init.m : Bring-up, peer reset and width negotiation model
-- =============================================================================

-- Each end runs the link state machine (QUIET, INIT, UP) and the width
-- negotiation. Payload and control flits are one kind here, DATA, carrying a
-- power message. Every flit carries the session of its sender, and the
-- checks compare it with the session the receiver paired with at link-up.
-- Sessions, the pairing and the pre-reset marks are checks only, and so are
-- the request ids: each new request of an end gets the next id of its session,
-- its repeats and its acknowledges carry it, and an end checks that a request
-- taken for a repeat, or an acknowledge that completes a request, carries the
-- id it stands for.

-- =============================================================================
-- Parameters
-- =============================================================================
const
  CHAN_DEPTH : 2;
  RESETS     : 1;
  WRITES     : 3;
  IDS        : WRITES + 1;

-- Width writes and resets share the WRITES budget, so a run with a reset has
-- two writes. Three writes with a reset run past the time limit.

type
  end_t     : scalarset(2);
  state_t   : enum { QUIET, INIT, UP };
  width_t   : enum { X8, X4, X2 };
  power_t   : enum { PM_NONE, PM_REQ, PM_ACK };
  kind_t    : enum { INIT_FLIT, DATA_FLIT };
  session_t : 0 .. 2 * RESETS + 1;
  fill_t    : 0 .. CHAN_DEPTH;
  slot_t    : 0 .. CHAN_DEPTH - 1;
  id_t      : 0 .. IDS;

  flit_t : record
    kind    : kind_t;
    seen    : boolean;
    up      : boolean;
    power   : power_t;
    width   : width_t;
    tag     : boolean;
    session : session_t;
    stale   : boolean;
    id      : id_t;
  end;

  chan_t : record
    fill : fill_t;
    flit : array [slot_t] of flit_t;
  end;

  end_rec_t : record
    state    : state_t;
    seen     : boolean;
    width    : width_t;
    target   : width_t;
    request  : boolean;
    req_w    : width_t;
    req_due  : boolean;
    req_open : boolean;
    req_tag  : boolean;
    req_id   : id_t;
    held     : boolean;
    sent_tag : boolean;
    next_id  : id_t;
    answer   : boolean;
    answer_w : width_t;
    answer_t : boolean;
    answer_s : boolean;
    answer_i : id_t;
    last_tag : boolean;
    last_id  : id_t;
    session  : session_t;
    partner  : session_t;
  end;

var
  node   : array [end_t] of end_rec_t;
  chan   : array [end_t] of chan_t;
  resets : 0 .. RESETS;
  writes : 0 .. WRITES;
  cause  : boolean;

-- =============================================================================
-- Helpers
-- =============================================================================
function peer(e : end_t) : end_t;
begin
  for f : end_t do
    if f != e then return f; endif;
  endfor;
  error "no peer";
end;

function can_send(e : end_t) : boolean;
begin
  return chan[e].fill < CHAN_DEPTH;
end;

function narrower(a : width_t; b : width_t) : boolean;
begin
  return (a = X2 & b != X2) | (a = X4 & b = X8);
end;

-- A flit is stale for the peer when it was sent before the peer's reset, or
-- while the peer's pre-reset flits were still on their way here, or in answer
-- to one of them (cause). QUIET lasts until no stale flit is left, which is
-- what a quiet time above the worst-case round trip gives.
function sends_stale(e : end_t) : boolean;
begin
  return cause | exists i : slot_t do
    i < chan[peer(e)].fill & chan[peer(e)].flit[i].session != node[peer(e)].session
  end;
end;

procedure push(e : end_t; f : flit_t);
var g : flit_t;
begin
  g := f;
  g.session := node[e].session;
  g.stale   := sends_stale(e);
  chan[e].flit[chan[e].fill] := g;
  chan[e].fill := chan[e].fill + 1;
end;

procedure pop(e : end_t);
begin
  for i : slot_t do
    if i + 1 < chan[e].fill then
      chan[e].flit[i] := chan[e].flit[i + 1];
    endif;
  endfor;
  chan[e].fill := chan[e].fill - 1;
  undefine chan[e].flit[chan[e].fill];
end;

procedure send_init(e : end_t);
var f : flit_t;
begin
  undefine f;
  f.kind  := INIT_FLIT;
  f.seen  := node[e].seen;
  f.up    := node[e].state = UP;
  f.power := PM_NONE;
  push(e, f);
end;

procedure drop_request(e : end_t);
begin
  node[e].request  := false;
  node[e].req_due  := false;
  node[e].req_open := false;
  node[e].held     := false;
  undefine node[e].req_w;
  undefine node[e].req_tag;
  undefine node[e].req_id;
end;

procedure clear_width(e : end_t);
begin
  node[e].width  := X2;
  node[e].answer := false;
  undefine node[e].answer_w;
  undefine node[e].answer_t;
  undefine node[e].answer_s;
  undefine node[e].answer_i;
  undefine node[e].last_tag;
  undefine node[e].last_id;
  node[e].sent_tag := true;
  node[e].next_id  := 0;
  drop_request(e);
end;

procedure start_request(e : end_t; w : width_t);
begin
  if w != node[e].width then
    node[e].request := true;
    node[e].req_w   := w;
    node[e].req_due := true;
    -- the tag toggles from the last request sent
    node[e].req_tag := !node[e].sent_tag;
    if node[e].next_id = IDS then
      error "request ids exhausted";
    endif;
    node[e].next_id := node[e].next_id + 1;
    node[e].req_id  := node[e].next_id;
  endif;
end;

-- Session numbers grow by one per reset or restart of an end
procedure new_session(e : end_t);
begin
  node[e].session := node[e].session + 1;
  undefine node[e].partner;
end;

procedure link_up(e : end_t; f : flit_t);
begin
  node[e].state   := UP;
  node[e].partner := f.session;
  start_request(e, node[e].target);
end;

-- =============================================================================
-- Receive
-- =============================================================================
procedure take_init(e : end_t; f : flit_t);
begin
  switch node[e].state
  case QUIET:
    -- ignored
  case INIT:
    node[e].seen := true;
    if f.seen then
      link_up(e, f);
      if !f.up & can_send(e) then
        send_init(e);
      endif;
    endif;
  case UP:
    if !f.seen then
      -- peer reset: restart with the seen bit set
      new_session(e);
      clear_width(e);
      node[e].state := INIT;
      node[e].seen  := true;
    elsif !f.up & can_send(e) then
      send_init(e);
    endif;
  endswitch;
end;

procedure take_data(e : end_t; f : flit_t);
begin
  if node[e].state != UP then
    return;
  endif;
  if f.session != node[e].partner then
    error "flit of another session accepted";
  endif;

  switch f.power
  case PM_NONE:
  case PM_REQ:
    if node[e].answer then
      -- answer in progress, ignored, the peer repeats it
    elsif !isundefined(node[e].last_tag) & f.tag = node[e].last_tag then
      -- repeat of the request answered last: acknowledge, change nothing
      if f.id != node[e].last_id then
        error "new request taken for a repeat";
      endif;
      node[e].answer   := true;
      node[e].answer_w := f.width;
      node[e].answer_t := f.tag;
      node[e].answer_s := false;
      node[e].answer_i := f.id;
    elsif node[e].request & narrower(node[e].req_w, f.width) then
      -- own narrower request wins, the peer sends this one again for the
      -- narrower width with the same tag, a new request here
      undefine node[e].last_tag;
      undefine node[e].last_id;
    else
      if node[e].request & node[e].req_w != f.width then
        if node[e].req_open | node[e].req_tag = node[e].sent_tag then
          -- offered or sent: kept with its tag, for the winning width
          node[e].req_w    := f.width;
          node[e].req_due  := true;
          node[e].req_open := false;
          node[e].held     := false;
        else
          drop_request(e);
        endif;
      endif;
      node[e].answer   := true;
      node[e].answer_w := f.width;
      node[e].answer_t := f.tag;
      node[e].answer_s := true;
      node[e].answer_i := f.id;
      node[e].last_tag := f.tag;
      node[e].last_id  := f.id;
    endif;
  case PM_ACK:
    -- a repeated acknowledge of a completed request is ignored
    if node[e].request & node[e].req_w = f.width & node[e].req_tag = f.tag then
      if f.id != node[e].req_id then
        error "acknowledge of another request completes it";
      endif;
      node[e].width := f.width;
      if node[e].held then
        drop_request(e);
        start_request(e, node[e].target);
      else
        drop_request(e);
      endif;
    endif;
  endswitch;
end;

-- =============================================================================
-- Start
-- =============================================================================
startstate "reset released"
begin
  for e : end_t do
    node[e].state   := QUIET;
    node[e].seen    := false;
    node[e].target  := X8;
    node[e].session := 0;
    undefine node[e].partner;
    clear_width(e);
    chan[e].fill := 0;
    undefine chan[e].flit;
  endfor;
  resets := 0;
  writes := 0;
  cause  := false;
end;

-- =============================================================================
-- Rules of each end
-- =============================================================================
ruleset e : end_t do

  -- init period, also in QUIET
  rule "send init"
    node[e].state != UP & can_send(e)
  ==>
  begin
    send_init(e);
  end;

  rule "quiet time over"
    node[e].state = QUIET
    & !exists i : slot_t do
        i < chan[peer(e)].fill & chan[peer(e)].flit[i].stale
      end
    & !exists i : slot_t do
        i < chan[e].fill & chan[e].flit[i].session != node[e].session
      end
  ==>
  begin
    node[e].state := INIT;
  end;

  -- a data flit with no power message
  rule "send data"
    node[e].state = UP & can_send(e) & !node[e].answer & !node[e].req_due
  ==>
  var f : flit_t;
  begin
    undefine f;
    f.kind  := DATA_FLIT;
    f.power := PM_NONE;
    push(e, f);
  end;

  -- the acknowledge goes ahead of a request
  rule "send width acknowledge"
    node[e].state = UP & can_send(e) & node[e].answer
  ==>
  var f : flit_t;
  begin
    undefine f;
    f.kind  := DATA_FLIT;
    f.power := PM_ACK;
    f.width := node[e].answer_w;
    f.tag   := node[e].answer_t;
    f.id    := node[e].answer_i;
    push(e, f);
    if node[e].answer_s then
      node[e].width := node[e].answer_w;
    endif;
    node[e].answer := false;
    undefine node[e].answer_w;
    undefine node[e].answer_t;
    undefine node[e].answer_s;
    undefine node[e].answer_i;
  end;

  rule "send width request"
    node[e].state = UP & can_send(e) & !node[e].answer & node[e].req_due & node[e].req_open
  ==>
  var f : flit_t;
  begin
    undefine f;
    f.kind  := DATA_FLIT;
    f.power := PM_REQ;
    f.width := node[e].req_w;
    f.tag   := node[e].req_tag;
    f.id    := node[e].req_id;
    push(e, f);
    node[e].sent_tag := node[e].req_tag;
    node[e].req_due  := false;
  end;

  -- lanes of a new or retargeted request ready, its message offered
  rule "width lanes ready"
    node[e].request & node[e].req_due & !node[e].req_open
  ==>
  begin
    node[e].req_open := true;
  end;

  rule "width timeout"
    node[e].request & !node[e].req_due
  ==>
  begin
    node[e].req_due := true;
  end;

  ruleset w : width_t do
    rule "write target width"
      writes + resets < WRITES & node[e].target != w
    ==>
    begin
      writes := writes + 1;
      node[e].target := w;
      -- held while a request is outstanding, see the acknowledge
      if node[e].state = UP & !node[e].request then
        start_request(e, w);
      elsif node[e].state = UP then
        node[e].held := true;
      endif;
    end;
  end;

  rule "reset"
    resets < RESETS & writes + resets < WRITES
  ==>
  begin
    resets := resets + 1;
    new_session(e);
    clear_width(e);
    node[e].state  := QUIET;
    node[e].seen   := false;
    node[e].target := X8;
    for i : slot_t do
      if i < chan[peer(e)].fill then
        chan[peer(e)].flit[i].stale := true;
      endif;
    endfor;
  end;

  rule "receive"
    chan[peer(e)].fill > 0
  ==>
  var f : flit_t;
  begin
    f := chan[peer(e)].flit[0];
    cause := f.session != node[peer(e)].session;
    pop(peer(e));
    if f.kind = INIT_FLIT then
      take_init(e, f);
    else
      take_data(e, f);
    endif;
    cause := false;
  end;

  rule "lose flit"
    chan[e].fill > 0
  ==>
  begin
    pop(e);
  end;

end;

-- =============================================================================
-- Properties
-- =============================================================================
function paired() : boolean;
begin
  return forall e : end_t do
    node[e].state = UP & node[e].partner = node[peer(e)].session
  end;
end;

function settled() : boolean;
begin
  return paired()
    & forall e : end_t do
        !node[e].request & !node[e].answer & chan[e].fill = 0
      end;
end;

invariant "both up means one session"
  (forall e : end_t do node[e].state = UP end) -> paired();

invariant "settled ends agree on the width"
  settled() -> forall e : end_t do node[e].width = node[peer(e)].width end;

liveness "link comes up and settles"
  settled();
