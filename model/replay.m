-- =============================================================================
-- replay.m : Selective-replay message model, two ends
-- =============================================================================

-- The payload positions (sent, retired, received, consumed) are kept as counts
-- from the start of the run, and every wire value is derived from them modulo
-- 16, so the protocol decisions see only what the hardware sees. Payload
-- identities travel with the flit, but only the checks read them.

-- =============================================================================
-- Parameters
-- =============================================================================
const
  SEQ_SPACE      : 16;
  WINDOW         : 8;
  CHAN_DEPTH     : 2;
  ONE_WAY_ACTIVE : 2;
  TWO_WAY_ACTIVE : 2;
  TWO_WAY_OTHER  : 1;
  PAYLOADS       : WINDOW - 1 + ONE_WAY_ACTIVE;
  SEQ_START      : 10;
  CREDIT_START   : 13;

type
  end_t     : scalarset(2);
  seq_t     : 0 .. SEQ_SPACE - 1;
  index_t   : 0 .. WINDOW - 1;
  count_t   : 0 .. PAYLOADS;
  payload_t : 0 .. PAYLOADS - 1;
  offset_t  : 0 .. WINDOW;
  fill_t    : 0 .. CHAN_DEPTH;
  slot_t    : 0 .. CHAN_DEPTH - 1;

  kind_t    : enum { PAYLOAD, CONTROL };
  power_t   : enum { PM_NONE, PM_CREDIT_REQ };

  flit_t : record
    kind   : kind_t;
    seq    : seq_t;
    ack    : seq_t;
    nak    : offset_t;
    credit : seq_t;
    power  : power_t;
    id     : payload_t;
  end;

  chan_t : record
    fill : fill_t;
    flit : array [slot_t] of flit_t;
  end;

  tx_t : record
    sent       : count_t;
    retired    : count_t;
    replay     : array [index_t] of payload_t;
    pending    : array [index_t] of boolean;
    credit     : seq_t;
    credit_req : boolean;
  end;

  rx_t : record
    received   : count_t;
    consumed   : count_t;
    buffer     : array [index_t] of payload_t;
    highest    : seq_t;
    naked      : array [index_t] of boolean;
    report     : boolean;
  end;

var
  limit : array [end_t] of count_t;
  tx    : array [end_t] of tx_t;
  rx    : array [end_t] of rx_t;
  chan  : array [end_t] of chan_t;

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

function wrap(x : 0 .. 255) : seq_t;
begin
  return x % SEQ_SPACE;
end;

function tx_oldest(e : end_t) : seq_t;
begin
  return wrap(SEQ_START + tx[e].retired);
end;

function tx_next(e : end_t) : seq_t;
begin
  return wrap(SEQ_START + tx[e].sent);
end;

function tx_outstanding(e : end_t) : count_t;
begin
  return tx[e].sent - tx[e].retired;
end;

-- Credits in use, from the sender's count of new flits and the returned count
function tx_credit_used(e : end_t; returned : seq_t) : 0 .. SEQ_SPACE - 1;
begin
  return wrap(CREDIT_START + tx[e].sent + SEQ_SPACE - returned);
end;

function rx_ack(e : end_t) : seq_t;
begin
  return wrap(SEQ_START + rx[e].received + SEQ_SPACE - 1);
end;

function rx_credit(e : end_t) : seq_t;
begin
  return wrap(CREDIT_START + rx[e].consumed);
end;

function can_send(e : end_t) : boolean;
begin
  return chan[e].fill < CHAN_DEPTH;
end;

function any_pending(e : end_t) : boolean;
begin
  return exists i : index_t do tx[e].pending[i] end;
end;

-- Offset from the ACK of the oldest missing flit not yet NAKed, 0 for none
function rx_nak_offset(e : end_t) : offset_t;
var ack : seq_t;
var top : 0 .. SEQ_SPACE - 1;
var s   : seq_t;
begin
  ack := rx_ack(e);
  top := wrap(rx[e].highest + SEQ_SPACE - ack);
  for k : 1 .. WINDOW do
    if k <= top then
      s := wrap(ack + k);
      if isundefined(rx[e].buffer[s % WINDOW]) & !rx[e].naked[s % WINDOW] then
        return k;
      endif;
    endif;
  endfor;
  return 0;
end;

function can_control(e : end_t) : boolean;
begin
  return rx[e].report | tx[e].credit_req | rx_nak_offset(e) != 0;
end;

-- =============================================================================
-- Transmit
-- =============================================================================

-- Link-control fields are filled here, when the flit enters the channel
procedure send(e : end_t; f : flit_t);
var g   : flit_t;
var nak : offset_t;
begin
  g := f;
  g.ack    := rx_ack(e);
  g.credit := rx_credit(e);
  nak := rx_nak_offset(e);
  g.nak := nak;
  if nak != 0 then
    rx[e].naked[wrap(g.ack + nak) % WINDOW] := true;
  endif;
  if tx[e].credit_req then
    g.power := PM_CREDIT_REQ;
    tx[e].credit_req := false;
  else
    g.power := PM_NONE;
  endif;
  rx[e].report := false;

  chan[e].flit[chan[e].fill] := g;
  chan[e].fill := chan[e].fill + 1;
end;

procedure channel_pop(e : end_t; slot : slot_t);
begin
  for i : slot_t do
    if i >= slot & i + 1 < chan[e].fill then
      chan[e].flit[i] := chan[e].flit[i + 1];
    endif;
  endfor;
  chan[e].fill := chan[e].fill - 1;
  undefine chan[e].flit[chan[e].fill];
end;

-- =============================================================================
-- Receive, header fields for this end's transmitter
-- =============================================================================
procedure take_header(e : end_t; f : flit_t);
var old   : seq_t;
var ahead : 0 .. SEQ_SPACE - 1;
var out   : count_t;
var s     : seq_t;
begin
  -- cumulative ACK first
  old   := tx_oldest(e);
  out   := tx_outstanding(e);
  ahead := wrap(f.ack + SEQ_SPACE - old);
  if ahead < out then
    for k : 0 .. WINDOW - 1 do
      if k <= ahead then
        s := wrap(old + k);
        undefine tx[e].replay[s % WINDOW];
        tx[e].pending[s % WINDOW] := false;
      endif;
    endfor;
    tx[e].retired := tx[e].retired + ahead + 1;
  elsif ahead != SEQ_SPACE - 1 then
    error "ACK outside [oldest - 1, next - 1]";
  endif;

  -- NAK, relative to the ACK of the same header
  if f.nak != 0 then
    s := wrap(f.ack + f.nak);
    if wrap(s + SEQ_SPACE - tx_oldest(e)) >= tx_outstanding(e) then
      error "NAK for a flit that is not outstanding";
    endif;
    tx[e].pending[s % WINDOW] := true;
  endif;

  -- running credit count
  if wrap(f.credit + SEQ_SPACE - tx[e].credit) > WINDOW then
    error "credit count went backwards";
  endif;
  if tx_credit_used(e, f.credit) > WINDOW then
    error "credit count beyond the flits sent";
  endif;
  tx[e].credit := f.credit;

  -- answered like any unreported credit
  if f.power = PM_CREDIT_REQ then
    rx[e].report := true;
  endif;
end;

-- =============================================================================
-- Receive, payload and sequence for this end's receiver
-- =============================================================================
procedure advance_ack(e : end_t);
var s : seq_t;
begin
  for k : 1 .. WINDOW do
    s := wrap(rx_ack(e) + 1);
    if rx[e].received - rx[e].consumed < WINDOW
       & !isundefined(rx[e].buffer[s % WINDOW]) then
      if rx[e].buffer[s % WINDOW] != rx[e].received then
        error "in-order entry holds the wrong payload";
      endif;
      rx[e].naked[s % WINDOW] := false;
      rx[e].received := rx[e].received + 1;
      rx[e].report := true;
    endif;
  endfor;
  if wrap(rx[e].highest + SEQ_SPACE - rx_ack(e)) >= WINDOW then
    rx[e].highest := rx_ack(e);
  endif;
end;

procedure note_highest(e : end_t; s : seq_t);
var ack : seq_t;
begin
  ack := rx_ack(e);
  if wrap(s + SEQ_SPACE - ack) > wrap(rx[e].highest + SEQ_SPACE - ack) then
    rx[e].highest := s;
  endif;
end;

procedure take_payload(e : end_t; f : flit_t);
var ack  : seq_t;
var gap  : 0 .. SEQ_SPACE - 1;
var back : 0 .. SEQ_SPACE - 1;
var slot : index_t;
begin
  ack  := rx_ack(e);
  gap  := wrap(f.seq + SEQ_SPACE - ack - 1);
  back := wrap(ack + SEQ_SPACE - f.seq);
  slot := f.seq % WINDOW;
  if gap < WINDOW then
    if f.id != rx[e].received + gap then
      error "flit taken as new is an older flit with an aliased sequence";
    endif;
    if isundefined(rx[e].buffer[slot]) then
      rx[e].buffer[slot] := f.id;
      rx[e].naked[slot]  := false;
      note_highest(e, f.seq);
      advance_ack(e);
    elsif rx[e].buffer[slot] = f.id then
      rx[e].report := true;
    else
      error "buffer entry still holds an unconsumed flit (credit overrun)";
    endif;
  elsif back < WINDOW then
    if f.id + back + 1 != rx[e].received then
      error "duplicate is not the flit its sequence names";
    endif;
    rx[e].report := true;
  else
    error "good payload flit outside the window";
  endif;
end;

procedure take_control(e : end_t; f : flit_t);
var ack : seq_t;
var gap : 0 .. SEQ_SPACE - 1;
begin
  ack := rx_ack(e);
  gap := wrap(f.seq + SEQ_SPACE - ack);
  if gap >= 1 & gap <= WINDOW then
    note_highest(e, f.seq);
  elsif gap != 0 & wrap(ack + SEQ_SPACE - f.seq) >= WINDOW then
    error "control flit names a sequence outside the window";
  endif;
end;

-- =============================================================================
-- Start
-- =============================================================================
procedure start_end(e : end_t; base : count_t; active : count_t; acked : boolean);
begin
  limit[e]         := base + active;
  tx[e].sent       := base;
  tx[e].retired    := (acked ? base : 0);
  tx[e].credit     := CREDIT_START;
  tx[e].credit_req := false;
  for i : index_t do
    undefine tx[e].replay[i];
    tx[e].pending[i] := false;
    undefine rx[peer(e)].buffer[i];
    rx[peer(e)].naked[i] := false;
  endfor;
  for k : 0 .. WINDOW - 1 do
    if k < base & !acked then
      tx[e].replay[wrap(SEQ_START + k) % WINDOW] := k;
    endif;
    if k < base then
      rx[peer(e)].buffer[wrap(SEQ_START + k) % WINDOW] := k;
    endif;
  endfor;
  rx[peer(e)].received   := base;
  rx[peer(e)].consumed   := 0;
  rx[peer(e)].report     := base > 0 & !acked;
  rx[peer(e)].highest    := rx_ack(peer(e));
  chan[e].fill := 0;
  undefine chan[e].flit;
end;

-- Flits received before the start stand for a session already under way, so
-- that two more payloads fill the window or the credit pool across the wrap.
ruleset sender : end_t do
  startstate "one way, window full"
  begin
    start_end(sender, WINDOW - ONE_WAY_ACTIVE, ONE_WAY_ACTIVE, false);
    start_end(peer(sender), 0, 0, false);
  end;

  startstate "one way, credit stall"
  begin
    start_end(sender, WINDOW - 1, ONE_WAY_ACTIVE, true);
    start_end(peer(sender), 0, 0, false);
  end;

  startstate "two ways"
  begin
    start_end(sender, 0, TWO_WAY_ACTIVE, false);
    start_end(peer(sender), 0, TWO_WAY_OTHER, false);
  end;
end;

-- =============================================================================
-- Rules of each end
-- =============================================================================
ruleset e : end_t do

  -- retransmission, oldest first
  rule "send retransmission"
    can_send(e) & any_pending(e)
  ==>
  var f : flit_t;
  var s : seq_t;
  var done : boolean;
  begin
    done := false;
    for k : 0 .. WINDOW - 1 do
      s := wrap(tx_oldest(e) + k);
      if !done & tx[e].pending[s % WINDOW] then
        tx[e].pending[s % WINDOW] := false;
        f.kind := PAYLOAD;
        f.seq  := s;
        f.id   := tx[e].replay[s % WINDOW];
        send(e, f);
        done := true;
      endif;
    endfor;
  end;

  -- new payload flit, needs window space and a credit
  rule "send new payload"
    can_send(e) & !any_pending(e) & tx[e].sent < limit[e]
    & tx_outstanding(e) < WINDOW
    & tx_credit_used(e, tx[e].credit) < WINDOW
  ==>
  var f : flit_t;
  var s : seq_t;
  begin
    s := tx_next(e);
    if !isundefined(tx[e].replay[s % WINDOW]) then
      error "replay entry overwritten while outstanding";
    endif;
    tx[e].replay[s % WINDOW] := tx[e].sent;
    f.kind := PAYLOAD;
    f.seq  := s;
    f.id   := tx[e].sent;
    tx[e].sent := tx[e].sent + 1;
    send(e, f);
  end;

  -- standalone control flit, never needs credit
  rule "send control"
    can_send(e) & !any_pending(e) & can_control(e)
  ==>
  var f : flit_t;
  begin
    f.kind := CONTROL;
    f.seq  := wrap(tx_next(e) + SEQ_SPACE - 1);
    undefine f.id;
    send(e, f);
  end;

  -- timers, free to expire at any time while armed
  rule "replay timeout"
    tx_outstanding(e) > 0 & !tx[e].pending[tx_oldest(e) % WINDOW]
  ==>
  begin
    tx[e].pending[tx_oldest(e) % WINDOW] := true;
  end;

  rule "credit timeout"
    tx[e].sent < limit[e] & tx_credit_used(e, tx[e].credit) >= WINDOW
    & !tx[e].credit_req
  ==>
  begin
    tx[e].credit_req := true;
  end;

  ruleset i : index_t do
    rule "NAK timeout"
      rx[e].naked[i]
    ==>
    begin
      rx[e].naked[i] := false;
    end;
  end;

  -- retrain replays every outstanding flit in order
  rule "retrain"
    exists k : index_t do
      k < tx_outstanding(e) & !tx[e].pending[wrap(tx_oldest(e) + k) % WINDOW]
    end
  ==>
  begin
    for k : index_t do
      if k < tx_outstanding(e) then
        tx[e].pending[wrap(tx_oldest(e) + k) % WINDOW] := true;
      endif;
    endfor;
  end;

  -- unpacker takes the next in-order flit and returns its credit
  rule "consume"
    rx[e].consumed < rx[e].received
  ==>
  var slot : index_t;
  begin
    slot := wrap(SEQ_START + rx[e].consumed) % WINDOW;
    if rx[e].buffer[slot] != rx[e].consumed then
      error "delivered out of order";
    endif;
    undefine rx[e].buffer[slot];
    rx[e].consumed := rx[e].consumed + 1;
    rx[e].report := true;
  end;

  -- head of the channel from the peer arrives good
  rule "receive"
    chan[peer(e)].fill > 0
  ==>
  var f : flit_t;
  begin
    f := chan[peer(e)].flit[0];
    channel_pop(peer(e), 0);
    take_header(e, f);
    if f.kind = PAYLOAD then
      take_payload(e, f);
    else
      take_control(e, f);
    endif;
  end;

  -- head of the channel to the peer is lost, which covers a loss anywhere
  rule "lose flit"
    chan[e].fill > 0
  ==>
  begin
    channel_pop(e, 0);
  end;

end;

-- =============================================================================
-- Quiescence
-- =============================================================================
function all_done() : boolean;
begin
  return forall e : end_t do
    tx[e].sent = limit[e] & tx[e].retired = limit[e]
    & rx[peer(e)].consumed = limit[e] & chan[e].fill = 0
    & !can_control(e) & !any_pending(e)
  end;
end;

rule "quiescent"
  all_done()
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "no flit retired before the peer received it"
  forall e : end_t do tx[e].retired <= rx[peer(e)].received end;

invariant "receiver never ahead of the sender"
  forall e : end_t do rx[peer(e)].received <= tx[e].sent end;

invariant "no payload flit without credit"
  forall e : end_t do tx[e].sent - rx[peer(e)].consumed <= WINDOW end;

invariant "delivery in order"
  forall e : end_t do rx[e].consumed <= rx[e].received end;

liveness "everything delivered"
  all_done();
