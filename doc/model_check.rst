.. =============================================================================
.. model_check.rst : Murphi models of the link and transaction layer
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
in any state, and the target width can be written three times in a run
without a reset and twice in a run with one, at any time. Each new request
carries an id that only the checks read.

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
     - Repeats
     - A request taken for a repeat is the one this end answered last, and an
       acknowledge that completes a request was sent for it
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
     - 1 reset and 2 width writes, or 3 width writes, channel depth 2
     - 8,431,695
     - 212 s (2 threads)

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
- Three width writes in a run with a reset, which take the init model past the
  time limit.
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
    request that a narrower one retargets or drops discards a held write, and
    its completion starts no new request. A request that meets an answer in
    progress is ignored.
12. Each width request carries a tag bit that toggles from the end's previous
    request sent, and a repeat after the width timeout carries the same tag.
    A request that has been offered for transmission and meets a narrower
    crossing request stays outstanding with its tag and takes the winning
    width. Only a first attempt still waiting for its lanes is dropped. An end
    that ignores a wider request forgets the tag it answered last. The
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
   * - Lost request, then dropped
     - ``unit/pwr_mgr/pwr_tag_lost_dropped``
     - A at x2 after a request answered by B. A requests x8, the flit that
       carries it is lost, and B's narrower x4 request crosses it. A then
       requests x8 again
     - A answers ``ACK_X4`` and keeps its request outstanding as x4 with its
       tag. The later x8 request carries a new tag, B takes it as new, and
       both transmitters end at x8 with matching lane enables
   * - Stale acknowledge of a repeat
     - ``unit/pwr_mgr/pwr_tag_stale_reack``
     - A's width timeout is short, so its repeats leave before the first
       acknowledge returns. B re-acknowledges a late repeat after sending its
       own narrower request, and A's next requests cross B's again
     - No acknowledge sent before a request arrived completes that request.
       Both transmitters end at one width with matching lane enables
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

7 Transaction layer model
=========================

7.1 Model (model/tl.m)
----------------------

The transaction-layer protocol is checked in a third Murphi model with both
ends A and B. Each end has a requester, a transmitter with P, NP and CPL
queues, a receiver with P and NP receive queues, a completer and a memory of
two words (DATA and FLAG). One in-order channel of two messages runs each way.
A link drop takes ``link_up`` low at both ends at once and loses every message
in flight, and a later rule raises it again.

End A posts DATA then FLAG to the memory of B, writes its own FLAG locally,
then reads DATA back from B. End B reads the FLAG of A twice on one AXI ID
without waiting, so both of its tags are in use. Every write stores 1, so a
word read as 0 is old. The sizes are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Size
   * - P and NP receive capacity (header credits)
     - 2 each, one data unit per message
   * - Transmit queues (P, NP, CPL) and completer write queue
     - 2 entries each
   * - Tags, AXI IDs
     - 2 each
   * - Reads at the manager port
     - 1 outstanding per ID
   * - Running credit counts
     - modulo 4
   * - Channel
     - 2 messages each way
   * - Events per run
     - 1, chosen among a link drop, a reset of either end and a completion
       timeout

The transmitter stamps each NP and CPL entry with the P entries queued ahead of
it, and the receiver stamps each arriving NP request and completion with the
posted writes that arrived before it and have no write response yet. Every
write at the completer uses one write queue, so write responses return in
issue order and a stamp is counted down by each posted write response. The
transmitter may send any eligible class, which contains the round robin of the
design. Credit updates carry running freed counts and are sent at any time
after an entry was freed. Fields that are idle in a state are undefined.

Sessions follow the Poissy-LL Transaction Layer Specification (sections 8.1 to
8.3). Messages carry no session or attempt number. A new attempt sends its
init in the same step, and an init with ``REPLY`` 0 is answered in the step
that receives it, so an end sends nothing between the two. The receive of
such an init waits while the channel back has no room. The init carries the
P and NP grants, which are the free entries of the receive queues when the
first init of the attempt is sent, and the running counts of the sender start
at 0 with that first init (rule 2 of section 7.6).

The quiet time after a reset has no length in the model. The reset end drops
every message it receives, and it leaves the quiet time only when two sets of
messages have reached it:

- every message that it sent before the reset has reached the peer;
- every message that the peer sent before it received the last of those, and
  the answer to that last one, has reached the reset end.

This stands for a ``QUIET_CYCLES`` above one round trip of the transport plus
the few cycles an answer takes, and it assumes that the transport delivers
every message within that time while ``link_up`` stays high. At the start both
ends are quiet with empty channels, so either may send its init first.

The constants ``QUIET`` and ``KEEP_GRANT`` are 1 in ``make model-tl``. Set to
0, they remove the quiet time and rule 2 of section 7.6, and section 7.6 gives
the counterexample that each then yields.

7.2 Properties
--------------

The properties checked by the transaction layer model are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - No credit lost or overdrawn
     - Invariant, while both ends are up and no init is in flight, that for
       each class the sender's credit plus the entries in the peer's receive
       queue plus the messages in flight plus the freed count not yet applied
       equals the capacity. A request that finds its receive queue full and a
       credit update beyond the capacity are errors.
   * - Same-ID order
     - The R responses of one ID reach the subordinate port in request order
   * - Producer-consumer
     - A read of DATA by A after its posted writes returns the new word. When B
       reads the new FLAG of A, the DATA word in the memory of B is new. Both
       checks are void once a posted write of A failed or was lost.
   * - Exactly once
     - A request is issued at most once at a manager port, and a request is
       answered at most once at the subordinate port
   * - No late completion taken for a newer request
     - A completion that finds its tag outstanding must carry that request
   * - No deadlock
     - Deadlock check (stuck) with a self-loop only in the quiescent state, in
       which both ends are up, every request is answered and every queue,
       channel and tag is empty

7.3 Size and results
--------------------

The model is run by ``make model-tl`` with the flags of section 3. The figures
below were measured on the 8-thread build host while other builds loaded it.
Compiling the verifier takes about six minutes of this.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Model
     - States
     - Check time
     - Result
   * - tl, sizes of section 7.1
     - 2,576,524
     - 30 to 53 s
     - No error

7.4 What the model leaves out
-----------------------------

- Progress as a liveness property, which was not run. Progress rests on the
  deadlock check alone, which does not exclude a livelock.
- Two events in one run, so a second reset or a link drop during the quiet
  time of a reset.
- The length of ``QUIET_CYCLES`` and the delivery bound of the transport.
  The quiet time is the untimed condition of section 7.1, and a transport
  slower than it is not checked.
- ``CTRL.ENABLE``. Its edges, and an init kept in ``INIT_RECEIVED`` across
  them, are not modelled.
- A read of FLAG by A before its read of DATA. A reads DATA only, which checks
  that a read sees every earlier posted write of its requester.
- Non-posted writes, the relaxed bit, writes of more than one chunk, data
  credits, and the rules that decide when a credit update is sent (a quarter
  of a class, or a bound of cycles). Writes and reads meet on one write queue
  and one read table at the completer, which is where ordering is decided.
  A write still being issued from the NP queue at a session end is therefore
  not modelled, and the NP grant of every init is the full capacity.
- Time. The completion timer fires at any time, once per run.

7.5 Decisions of the model
--------------------------

The decisions below were taken where the protocol left a choice open.

1. A reset of one end clears its transmit and receive queues, so posted writes
   held there are lost, and answers every outstanding non-posted request of
   its requester with ``SLVERR``, as a fabric reset with it would see it.
   Transactions already issued at its manager port complete in the fabric and
   their responses are discarded.
2. At a session end, a completion that has arrived and still waits for the
   completion wait is answered with ``SLVERR`` like any other outstanding
   request.
3. A receive queue entry frees its credit when it is issued at the manager
   port.
4. Completions are returned to the subordinate port in arrival order within an
   ID.
5. A posted write that is lost in the channel, or dropped at a receiver
   outside a session or in its quiet time, voids the producer-consumer checks
   for the rest of the run. The rule that posted writes stay queued across a
   session end lets a later write (FLAG) arrive in the next session after an
   earlier write (DATA) was lost in the channel, so loss of a posted write also
   breaks the ordering of the writes after it. Software must treat the lost
   posted write counter as a data loss.
6. An end counts as up for its receiver from the step in which it answers an
   opening init, because the answer is the next message it sends.

7.6 Rules the model requires
----------------------------

The model passes with the session rules of the Poissy-LL Transaction Layer
Specification (section 8.1) and the two rules below. Rule 1 adds to the
completion timer rule, and rule 2 settles which grants an init carries when
an end sends two in one attempt.

1. The completion timer of a request is answered only after every older
   request of its ID has been answered. A younger request whose timer expires
   first holds its ``SLVERR``.
2. Every init of one attempt carries the grants of the first, and the running
   counts start at 0 with the first init only. An answer sent after the end's
   own init therefore repeats its grants and keeps its counts.

Without rule 2, with every init sent with the grants free at that moment and
the running counts restarted, the model loses a P credit (``KEEP_GRANT`` 0).
A posted write of A waits in the receive P queue of B when the link drops.
After the link rises both ends send their opening init, and B grants one P
credit. B issues the write, then receives the init of A and answers it with
two P credits and its counts back at 0. A went up on the first init of B and
ignores the answer, so it holds one P credit for good.

Without the quiet time (``QUIET`` 0) the model overdraws a P credit. B sends
its opening init and is reset before it arrives, then sends a second one at
once. A answers the first, and B takes the opening init of A, which crossed
its first one, as the start of its session. A posted write of A reaches B in
that session and waits in its receive P queue. The second init of B then ends
the session of A, whose answer B ignores because it is up, so A holds the full
two P credits while one entry is taken.

7.7 Counterexamples and directed tests
--------------------------------------

Each counterexample that the model found, with the session rules as first
written or with the present ones, is listed below as a directed test for the
transaction-layer bench.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Expected
   * - Timer order within an ID
     - Session up. B issues two reads on one ARID to a slow target of A. The
       completion timer of the second read expires before that of the first
     - The ``SLVERR`` of the second read is returned only after the response
       of the first. Without rule 1 it is returned first.
   * - Opening inits cross
     - Both ends leave reset together and send init with ``REPLY`` 0
     - Each end answers the init of the other with ``REPLY`` 1 and goes up.
       Each ignores the answer that follows. Both hold the full credits, and
       a read from each end completes.
   * - Answer after the own init
     - A posted write of A waits in the receive P queue of B (``TREADY`` of
       the manager port low) when ``link_up_i`` falls. Raise ``link_up_i`` at
       both ends together and release the write at B after B sent its init
       and before the init of A arrives
     - The answer of B carries the grants of its first init (one P credit),
       and its next credit update returns the freed credit. A ends with the
       full P credits. Without rule 2, A stays one P credit short.
   * - Reply to an init sent before a reset
     - Both ends leave reset. A sends init, is reset before the answer
       arrives, and sends init again after its quiet time. B answers the
       first init, goes up and sends a read to A
     - A drops the answer to its first init and the read of B during the
       quiet time. B sees the second init of A, ends its session and answers
       it, both come up, and A takes no credit update or completion that B
       sent before. Without the quiet time, A goes up on the old answer and
       ignores the answer to its second init, so the two ends keep sessions
       that disagree.
   * - Reset during crossing inits
     - B sends init and is reset before it arrives. A sends init and answers
       the first init of B. A posted write of A follows
     - B drops the init of A, the answer and the write during its quiet time,
       and the write is counted in ``P_LOST`` at A once its session ends. The
       second init of B ends the session of A, both come up on it, and the
       credits of both ends are full once idle. Without the quiet time, B
       goes up on the init of A and keeps the write, while A restarts with
       the full P credits, so a later write of A can overdraw the P queue of
       B (``OVERDRAW`` at B).
   * - Reset after receiving the peer init
     - Link up. A sends init. B receives it, is reset, and sends its own init
       after its quiet time
     - A answers the init of B with ``REPLY`` 1, whether A is up or still
       waiting, and both come up. Before every init with ``REPLY`` 0 was
       answered, A went up on the init of B without answering, and B waited
       for an init that never came.
