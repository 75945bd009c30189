.. =============================================================================
.. model_check.rst : Murphi models of the link protocol
.. =============================================================================

=====================
Poissy-LL Model Check
=====================

1 Models
========

The link protocol is checked in two Murphi models, run by rumur with
``make model``. Both model the two ends of the link as message-level state
machines joined by one channel per direction. A channel is a FIFO of at most
two flits that can lose its head at any time, and losing the head covers the
loss of any flit. Timers are free to expire at any time while they are armed.
Fields that are idle are undefined, so that idle states compare equal.

1.1 Selective replay (model/replay.m)
-------------------------------------

Each end has a transmitter and a receiver. The model has 4-bit sequence
numbers, an 8-flit window, an 8-entry receive buffer and a 4-bit credit count,
so the sequence space is twice the window, as in the design. It contains
payload flits, control flits carrying the last new sequence number sent,
the cumulative ACK, one NAK per header as an offset from that header's ACK,
credits as a running count, and the ``CREDIT_REQ`` power message. The
link-control fields are filled when a flit enters the channel. Retransmissions
go ahead of new flits, oldest first. The replay timeout, the NAK timeout and the
credit timeout are free-running rules, and a retrain is a rule that queues every
outstanding flit for retransmission. The receiver drops duplicates, holds flits
that arrive after a gap, NAKs the oldest missing flit not yet NAKed, and
delivers in order to an unpacker that consumes at any time and returns one
credit per flit.

Each payload flit carries the index of its payload, which only the checks read.
Any header field that an end cannot expect in its state (an ACK outside
[oldest - 1, next - 1], a NAK for a flit that is not outstanding, a credit count
that goes backwards or beyond the flits sent, a payload flit outside both the
window and the duplicate range) is a model error.

The model starts from three states, which together reach a full window, a full
credit pool and a sequence wrap with few payloads:

- one way, window full: 6 flits received in order but neither acknowledged nor
  consumed, then 2 more to send;
- one way, credit stall: 7 flits acknowledged but not consumed, then 2 more to
  send, so that the last waits for credit;
- two ways: from link-up, 2 payloads one way and 1 the other, so that payload
  flits carry the other direction's ACK, NAK and credit.

The first flit of each start has sequence number 10 and credit count 13. The
protocol is unchanged by a shift of all sequence and credit numbers, so the
starts stand for any point of a session.

1.2 Bring-up, peer reset and width (model/init.m)
-------------------------------------------------

Each end runs the QUIET, INIT and UP states and the width negotiation of the
Poissy-LL Interface Specification (sections 8.1 to 8.4). Init flits carry the
seen and up bits. Payload and control flits are one kind that carries a power
message (none, width request, width acknowledge). Either end can be reset once
in any state, and the target width can be written twice in all, at any time.

QUIET ends only when no flit is left that was sent before the reset, or sent by
the peer while this end's pre-reset flits were on their way to it, or sent in
answer to one of them. This is what a quiet time above the worst-case round trip
gives. Every flit carries the session of its sender, a number that grows with
each reset and restart, and an end records at link-up the session of the init
flit that brought it up.

2 Properties
============

The properties checked are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Model
     - Property
     - Check
   * - replay
     - Every payload delivered exactly once and in order
     - The unpacker takes payload k only as the k-th. A flit taken as new must
       be the payload that its sequence number names in the window, and a
       duplicate must be an older payload. Everything is delivered at
       quiescence.
   * - replay
     - No unacknowledged flit retired
     - Invariant that the flits retired by a sender never exceed the flits its
       peer received in order
   * - replay
     - No payload flit without credit
     - Invariant that new flits sent minus flits consumed never exceed 8, and
       that an arriving flit never finds its buffer entry held by another flit
   * - replay
     - Every NAKed flit retransmitted
     - Liveness property (rumur) that from every reachable state, a state with
       no retransmission waiting and everything delivered can be reached
   * - replay
     - No deadlock
     - Deadlock check (stuck) with a self-loop only in the quiescent state, and
       the same liveness property, which also excludes livelocks
   * - init
     - One session
     - A payload or control flit accepted by an end that is up comes from the
       peer session it paired with. When both ends are up, each has paired
       with the other's current session.
   * - init
     - Width agreement
     - When both ends are up with no request, no acknowledge due and nothing in
       flight, both transmit at one width
   * - init
     - Progress
     - Liveness property that from every reachable state, the link can come
       up in one session and settle

Control flits never need credit in the replay model, because the control-flit
rule has no credit guard. The NAK bound is not checked in flit times, because
the model has no time. It is checked as liveness, which holds only if
retransmissions are never starved, and the RTL bound is left to simulation and
formal checks.

3 Size and results
==================

Each model is run by ``make model``, which calls
``rumur --deadlock-detection stuck --pack-state off``, compiles the verifier
with ``cc -O2 -mcx16 -lpthread`` in ``build/model/`` and fails on an error or a
run past 300 s. The figures below were measured on the 8-thread build host
while other jobs loaded it (load average 13 to 20).

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Model
     - Size
     - States
     - Wall time
   * - replay
     - 4-bit sequence, window 8, buffer 8, channel depth 2, starts of
       section 1.1
     - 3,732,136
     - 189 to 205 s
   * - init
     - 1 reset, 2 width writes, channel depth 2
     - 2,176,789
     - 70 to 78 s

Two runs of ``make model`` took 4 min 41 s and 5 min 5 s in all. About half of
each run is the liveness pass. The replay model does not wrap a sequence number
onto a flit still outstanding from 16 payloads earlier, since no start has more
than 9 payloads. Two payloads in each direction from link-up, or a third
channel slot, take the replay model past the time limit.

4 What the models leave out
===========================

The models leave out the items below, which are covered by simulation.

- Time, that is cycle bounds, the ACK bound, the replay, NAK, credit, width and
  init timers as values, and the 24-cycle latency.
- Flit contents (slots, messages, the first-message offset, the abort bit, CRC
  and FEC). A corrupted flit is a lost flit.
- The replay count. The retrain after four failed replays of one flit is
  replaced by a retrain at any time. The ``RETRAIN`` message and electrical
  idle are not modelled, and a retrain only replays every outstanding flit.
- The four unanswered ``CREDIT_REQ`` that trigger a retrain.
- Retrain, standby and wake, lane enables and PHY ready, and sequence and
  credit state, in the init model. Replay and bring-up are checked separately.
- Channels longer than two flits each way. The 200 ns round trip of the
  Poissy-LL requirements holds 17 flits at x8.

5 Rules the models require
==========================

The rules below were needed to make the models pass or are what the models
showed to be necessary. They are written as specification rules.

1. The ACK advances over entry (ACK + 1) mod 64 of the receive buffer only when
   that entry holds a flit stored after a gap, not the oldest flit still waiting
   for the unpacker. With 64 flits waiting for the unpacker, the entry of
   ACK + 1 holds the oldest of them and the ACK must not move.
2. A good payload flit inside the window whose buffer entry is occupied is a
   duplicate of the flit held there. The credit rule guarantees that the entry
   never holds a flit with another sequence number.
3. A duplicate payload flit, whether already delivered or already held, makes
   the receiver report its ACK and credit count again within the ACK bound.
   Without this, the loss of every header carrying the last ACK stalls the
   sender for good.
4. ``CREDIT_REQ`` is required. When every flit has been acknowledged and the
   header carrying the returned credits is lost, nothing else brings the credit
   count back.
5. An ACK that retires a flit cancels its waiting retransmission. A flit that
   was retired is never read from the replay buffer again.
6. The sender applies a header's ACK before its NAK, and the NAK names flit
   (ACK + offset) mod 1024 of that header, not an offset from the sender's
   oldest flit.
7. The sequence field of a control flit is the last new payload flit sent
   (1023 before the first). Any other value makes the peer NAK a flit never
   sent.
8. With a receive buffer equal to the window, the credit check alone keeps the
   outstanding flits within the window. The window compare can be kept as an
   assertion.
9. With the FIFO channel, an ACK outside its range, a NAK for a flit that is not
   outstanding and a credit count out of range never occur between two correct
   ends. The receiver ignores them and counts ``ACK_BAD``.
10. An end that goes up on an init flit with the up bit clear answers it with
    one init flit of its own.
11. An end holds at most one width request. A write of ``CTRL.TARGET_WIDTH``
    while a request is outstanding is held, and when the request completes a
    new request is sent if the target differs from the width in force. A
    request dropped because a narrower one won discards a held write.
12. Each width request carries a tag bit that toggles with each new request,
    and a repeat after the width timeout carries the same tag. The
    acknowledge carries the width and tag of the request it answers. An end
    that receives a request with the tag of the request it answered last
    acknowledges it again and changes nothing else: it neither switches its
    transmitter nor drops its own request.
13. A width acknowledge that does not match the outstanding request in width and
    tag, or that arrives with none outstanding, is ignored.

6 Counterexamples and directed tests
====================================

Each counterexample the models found is listed below as a directed test,
written for the 10-bit design, with the run that carries it. The replay
counterexamples were found by checking the model with one rule of section 5
removed, the width counterexamples with the width rules of the Poissy-LL
Interface Specification (section 8.4) as first written, and the old-session
case with the quiet time removed.

.. list-table::
   :header-rows: 1
   :widths: 14 20 34 32

   * - Test
     - Run
     - Stimulus
     - Expected
   * - Full buffer ACK
     - ``peer/full_buffer_ack``
     - The peer sends payload flits 0 to 63 with the receive port stalled
       (``TREADY`` low), so all 64 wait for the unpacker
     - Every header of this end carries ACK 63. No ``ACK_BAD`` at the peer.
       After ``TREADY`` rises, 64 credits return and flit 64 is accepted
   * - Duplicate re-reports ACK
     - ``peer/duplicate``
     - Send flits 0 to 3, all received. Drop every flit from the receiver
       until the sender's replay timeout expires
     - The sender retransmits flit 0. The receiver counts ``DUP`` and sends a
       header with ACK 3 within the ACK bound. The replay buffer empties
   * - Lost credit report
     - ``peer/credit_req``
     - Fill the peer's credit pool (64 flits), let all be acknowledged, then
       drop the headers that return the credits while the sender has flit 64
       waiting
     - After the credit timeout the sender sends ``CREDIT_REQ``. The peer
       answers with a control flit carrying credit count 64, and flit 64 goes
   * - ACK cancels retransmission
     - ``peer/ack_cancels_replay``
     - Flits 0 to 5 outstanding. Let the replay timeout queue flit 0, and
       deliver a header with ACK 5 before the retransmission starts
     - Flits 0 to 5 retire. No retransmission of flit 0 starts afterwards
   * - NAK across the wrap
     - ``peer/nak_wrap``
     - Flits 1018 to 1023 and 0 and 1 outstanding (window full across the
       wrap). Drop flit 0
     - The receiver sends ACK 1023 with NAK offset 1. The sender retires 1018
       to 1023 and retransmits flit 0 only
   * - Control sequence field
     - ``peer/ctrl_seq``
     - One end sends no payload, the other sends flits 0 to 2
     - Control flits of the first end carry sequence 1023, those of the second
       sequence 2 after its last flit. Neither end sends a NAK
   * - Replaced width request
     - ``unit/pwr_mgr/pwr_width_replaced``
     - Link up at x2. End A requests x4, and ``CTRL.TARGET_WIDTH`` of A is
       written to x2 before ``ACK_X4`` arrives
     - A keeps x4 outstanding, switches on ``ACK_X4``, then requests x2. Both
       transmitters end at x2
   * - Late repeated width request
     - ``unit/pwr_mgr/pwr_width_late_repeat``
     - Both at x8. B requests x2 and repeats it after the width timeout, the
       repeat still in flight when A, now at x2, requests x4
     - A acknowledges the repeat again without dropping its own request. B
       answers ``ACK_X4``. Both transmitters end at x4
   * - Old-session init answer
     - ``peer/old_session_init``
     - A sends an init flit with seen set and up clear, then is reset. B
       answers it while A is in QUIET
     - A ignores the answer during its quiet time. B sees A's init flits with
       seen clear and restarts, both come up in A's new session, and no flit of
       the old session is accepted after link-up. Without the quiet time, A
       goes up on the answer while B stays up in the old session

Without rule 12, the late repeated width request leaves A at x2 and B at x4 with
nothing outstanding. The repeat reaches A while A's x4 request is outstanding,
so A drops it as the wider request and acknowledges x2, while B acknowledges
A's x4 request and switches to x4.

Two runs reach their case by a shorter route than the stimulus above. In
``peer/duplicate`` the peer sends a duplicate of one of its flits at once
instead of after a replay timeout, and the run checks that this end counts
``DUP`` and reports its ACK again within the default ACK bound plus 16 cycles.
In ``peer/credit_req`` the peer withholds the credit it returns until this end
has sent 64 flits, then drops its own next control flit, which carries the
returned credit. The run checks that this end sends ``CREDIT_REQ`` and that
every flit is then delivered without a retrain.
