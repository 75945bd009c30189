.. =============================================================================
.. interface.rst : Poissy-LL interface specification
.. =============================================================================

==================================
Poissy-LL Interface Specification
==================================

1 Design
========

Poissy-LL is one end of a flit-mode chip-to-chip link. Two instances, one on
each die, exchange 256-byte flits over a PHY interface of eight lanes of 64 bits
per clock. Messages of 1 to 16 slots of 16 bytes enter on a 512-bit AXI4-Stream
port, are packed into the 15 payload slots of a flit, protected by a CRC-32 and
three interleaved Reed-Solomon codewords, and held in a 64-flit replay buffer
until the peer acknowledges them. The receiving end corrects one symbol per
interleave, checks the CRC, reorders flits in a 64-entry buffer and delivers
every message once and in order on its own 512-bit AXI4-Stream port.

The block has one clock (``clk_i``, 333 MHz) and one active-low asynchronous
reset (``rst_ni``). The APB4 port runs on the same clock. The link runs at x8,
x4 or x2, where a flit takes 4, 8 or 16 cycles. This document calls that period
a flit time.

2 Ports
=======

The top level is ``pyl_link``. Its ports are listed in the table below. Widths
are in bits.

.. list-table::
   :header-rows: 1
   :widths: 22 8 6 64

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``clk_i``
     - 1
     - in
     - Clock, 333 MHz
   * - ``rst_ni``
     - 1
     - in
     - Asynchronous reset, active low, released synchronously to ``clk_i``
   * - ``s_axis_tdata_i``
     - 512
     - in
     - Transmit slot data, slot s in bits 128s+127 to 128s
   * - ``s_axis_tkeep_i``
     - 64
     - in
     - Byte keep, a prefix of whole slots
   * - ``s_axis_tuser_i``
     - 4
     - in
     - Start mark per slot
   * - ``s_axis_tlast_i``
     - 1
     - in
     - The last kept slot ends a message
   * - ``s_axis_tvalid_i``
     - 1
     - in
     - Transmit beat valid
   * - ``s_axis_tready_o``
     - 1
     - out
     - Transmit beat accepted
   * - ``m_axis_tdata_o``
     - 512
     - out
     - Receive slot data
   * - ``m_axis_tkeep_o``
     - 64
     - out
     - Byte keep, a prefix of whole slots
   * - ``m_axis_tuser_o``
     - 5
     - out
     - Start mark per slot (bits 3 to 0) and abort (bit 4)
   * - ``m_axis_tlast_o``
     - 1
     - out
     - The last kept slot ends a message
   * - ``m_axis_tvalid_o``
     - 1
     - out
     - Receive beat valid
   * - ``m_axis_tready_i``
     - 1
     - in
     - Receive beat accepted
   * - ``paddr_i``
     - 12
     - in
     - APB byte address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - 1
     - in
     - APB4 control
   * - ``pwdata_i``
     - 32
     - in
     - APB write data
   * - ``pstrb_i``
     - 4
     - in
     - APB write byte strobes
   * - ``pprot_i``
     - 3
     - in
     - APB protection, ignored
   * - ``prdata_o``
     - 32
     - out
     - APB read data
   * - ``pready_o``
     - 1
     - out
     - APB ready (section 11.1)
   * - ``pslverr_o``
     - 1
     - out
     - APB error (section 11)
   * - ``irq_o``
     - 1
     - out
     - Level interrupt, OR of enabled pending sources
   * - ``link_up_o``
     - 1
     - out
     - Link up, high in the states UP, RETRAIN, STANDBY and WAKE (section 8.1)
   * - ``phy_tx_data_o``
     - 8 x 64
     - out
     - Transmit data per lane
   * - ``phy_tx_valid_o``
     - 8
     - out
     - Transmit valid per lane
   * - ``phy_rx_data_i``
     - 8 x 64
     - in
     - Receive data per lane
   * - ``phy_rx_valid_i``
     - 8
     - in
     - Receive valid per lane
   * - ``phy_lane_en_o``
     - 8
     - out
     - Lane enable (transmit and receive of the lane)
   * - ``phy_lane_ready_i``
     - 8
     - in
     - Lane ready, raised by the PHY some time after the enable
   * - ``phy_eidle_req_o``
     - 1
     - out
     - Electrical-idle request
   * - ``phy_eidle_ack_i``
     - 1
     - in
     - Electrical-idle acknowledge

In reset, ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``pready_o``,
``phy_tx_valid_o``, ``irq_o`` and ``link_up_o`` are low, ``phy_lane_en_o`` is
0x03 and ``phy_eidle_req_o`` is high.

3 AXI4-Stream slot stream
=========================

3.1 Normal operation
--------------------

Both AXI4-Stream ports carry a stream of 16-byte slots, up to four per beat. A
message is 1 to 16 consecutive slots, and bits 3 to 0 of byte 0 of its first
slot hold its length in slots minus one. A beat can hold the end of one message
and the start of the next, and a message can span several beats. The rules
below apply to both ports.

- ``TKEEP`` keeps a prefix of 1 to 4 whole slots. Each 16-bit group of
  ``TKEEP`` is all ones or all zeros, and no kept group follows a dropped one.
- ``TUSER[s]`` is set exactly on the kept slots that are the first slot of a
  message.
- ``TLAST`` is set exactly when the last kept slot of the beat is the last slot
  of a message. Any beat may be partial, with or without ``TLAST``.
- Slots of a beat are taken in order, slot 0 first.

The transmit port accepts up to four slots a cycle. The receive port delivers
the slots of one flit at up to four a cycle and never mixes slots of two flits
in one beat.

3.2 Malformed transmit messages
-------------------------------

The packer checks every message against its length field before the message is
committed to a flit. A message is malformed when one of its beats breaks a rule
of section 3.1: a ``TKEEP`` that is not a prefix of 1 to 4 whole slots, a slot
that should start a message without its start mark, a start mark inside a
message, or a ``TLAST`` that disagrees with the length fields. A malformed
message is dropped whole, together with every following slot up to the next
slot with a start mark, and nothing of it is sent. Each drop raises the
``MALFORMED`` counter event once and the ``MALFORMED`` interrupt. A beat with a
bad ``TKEEP`` is dropped whole and counted once with the message it belongs to.

3.3 Receive port
----------------

``TUSER[4]`` (abort) is set on a beat that ends a message cut short by a link
restart (section 8.3) or by a first-message offset that disagrees with the
parse (section 12). Such a beat has ``TKEEP`` all zeros, ``TLAST`` set and
no start mark, and it carries no slot. Every other message is delivered
unchanged. The receive port holds ``TVALID`` and the beat stable until
``TREADY``.

4 Flit format
=============

4.1 Bytes
---------

Each flit is 256 bytes, numbered 0 to 255 in transmission order, and laid out
as below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0 to 5
     - Header
   * - 6 to 245
     - Payload, 15 slots of 16 bytes, slot k at bytes 6+16k to 21+16k
   * - 246 to 249
     - CRC-32, least significant byte first
   * - 250 to 255
     - Reed-Solomon check bytes

The slot count of a payload flit is 1 to 15. Unused slots of a payload flit and
the whole payload of control and init flits are sent as zeros and ignored by
the receiver.

4.2 Header
----------

The header is 48 bits, with the fields listed below. Header bit i is bit
(i mod 8) of flit byte (i div 8).

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - Type
     - 1:0
     - 0 payload, 1 control, 2 init, 3 reserved (a good flit of type 3 is
       counted as a protocol drop and ignored)
   * - Sequence
     - 11:2
     - The sequence number of a payload flit. A control flit carries the
       sequence number of the last new payload flit sent (1023 before the
       first), and an init flit carries 0.
   * - ACK
     - 21:12
     - Sequence number of the last payload flit received in order (1023 before
       the first)
   * - NAK offset
     - 28:22
     - 0 for none, otherwise flit (ACK + offset) mod 1024 is missing
   * - Credit
     - 35:29
     - Flit credits returned since link-up, modulo 128
   * - Power message
     - 39:36
     - Section 4.3. Init flits carry the seen bit in bit 36 and the up bit in
       bit 37.
   * - First-message offset
     - 43:40
     - Slot where the first message that starts in this flit begins, 15 if
       none starts (15 in control and init flits)
   * - Slot count
     - 47:44
     - Payload slots in use, 1 to 15 (0 in control and init flits)

Init flits carry 0 in the ACK, NAK offset and credit fields.

4.3 Power messages
------------------

The codes of the power message field of payload and control flits are listed
below. Other codes are ignored by the receiver.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - Code
     - Name
     - Meaning
   * - 0
     - NONE
     - No message
   * - 1, 2, 3
     - REQ_X8, REQ_X4, REQ_X2
     - Width request with tag 0 (section 8.4)
   * - 5, 6, 7
     - ACK_X8, ACK_X4, ACK_X2
     - Width acknowledge with tag 0
   * - 10, 11, 12
     - REQ1_X8, REQ1_X4, REQ1_X2
     - Width request with tag 1
   * - 13, 14, 15
     - ACK1_X8, ACK1_X4, ACK1_X2
     - Width acknowledge with tag 1
   * - 8
     - RETRAIN
     - The sender is retraining its transmitter (section 7.7)
   * - 9
     - CREDIT_REQ
     - The sender has waited for credit. The receiver answers with a header
       that carries its current credit count (section 7.3).

A power message is carried by exactly one outgoing header. A message that a
lost flit carried is recovered by the sender's timeout (width request) or by
repetition (credit request). A width acknowledge and a retrain message are not
repeated (section 8.4 and 7.7 say what covers their loss).

5 CRC and FEC
=============

The CRC is the IEEE 802.3 CRC-32 (reflected, polynomial 0x04C11DB7, initial
value and final XOR all ones), equal to zlib's ``crc32`` over bytes 0 to 245.
It is stored least significant byte first in bytes 246 to 249.

FEC uses GF(2^8) with the primitive polynomial 0x11D and alpha = 2. Codeword i
(i = 0, 1, 2) is made of the flit bytes whose index modulo 3 equals i, in
increasing order, the first byte being the highest-degree coefficient.
Codeword 0 has 86 bytes and codewords 1 and 2 have 85. The generator is
g(x) = (x + 1)(x + alpha), and the check bytes are the last two symbols of each
codeword: bytes 252 and 255 for codeword 0, 250 and 253 for codeword 1, 251 and
254 for codeword 2. The CRC bytes are inside the codewords. This matches
reedsolo with ``nsym=2``, ``fcr=0``, ``generator=2`` and ``prim=0x11d``.

The decoder computes S0 = r(1) and S1 = r(alpha) per codeword. When both are
zero the codeword is clean. When both are nonzero and L = log S1 - log S0
(mod 255) is below the codeword length, the symbol of degree L is corrected by
XOR with S0 (degree 0 is the last check byte). Any other pattern (one syndrome
zero, or L at or beyond the codeword length) makes the flit uncorrectable. The
CRC is checked after correction, so a pattern of two or more errors that the
code miscorrects is rejected by the CRC. A flit is good when no interleave is
uncorrectable and the CRC matches. Only good flits are used, and every field of
a flit that is not good is ignored.

6 Lanes
=======

6.1 Striping
------------

At x8 beat b of a flit carries bytes 64b to 64b+63, and lane L carries bytes
64b+8L to 64b+8L+7 with the lowest byte in bits 7 to 0. At x4 a beat goes out
over two cycles on lanes 0 to 3, bytes 0 to 31 of the beat first. At x2 a beat
goes out over four cycles on lanes 0 and 1, 16 bytes a cycle. The valid pattern
is 0xFF at x8, 0x0F at x4 and 0x03 at x2 for every cycle of a flit, and 0x00
otherwise.

A flit's cycles are contiguous, and flits follow each other with no gap while
the transmitter has flits to send. The transmitter changes width only between
flits, and it uses a lane only while it is enabled and the PHY reports it ready.

6.2 Framing
-----------

The receiver starts a flit on the first cycle with a nonzero valid pattern
after a cycle with pattern 0x00, or on the cycle after a flit ends while the
pattern stays nonzero. It takes the width from the pattern of that first cycle
and counts 4, 8 or 16 cycles. A cycle inside a flit whose pattern differs from
the first, including 0x00, ends the flit. That cycle and the partial flit are
discarded, the ``FRAME_ERR`` event is counted once, and the next cycle with a
nonzero pattern starts a new flit. A first cycle with an invalid pattern (not
0x03, 0x0F or 0xFF) is discarded and counted, and the receiver waits for the
next cycle with pattern 0x00. A lane that stays broken therefore counts two
events per flit time or more. Flit alignment lost under back-to-back traffic is
regained at the next cycle with pattern 0x00, which a retrain guarantees
(section 7.7). After reset the receiver starts a flit on the first cycle with a
nonzero valid pattern, as after a cycle with pattern 0x00.

7 Link protocol
===============

7.1 Sequence numbers and window
-------------------------------

Payload flits carry sequence numbers modulo 1024, starting at 0 after each
link-up. Control and init flits need no credit and no sequence number and are
never replayed. The sender never has more than 64 unacknowledged payload
flits. It sends a new flit with sequence number s only if s minus the oldest
unacknowledged sequence number, modulo 1024, is below 64.

7.2 Acknowledgement
-------------------

The ACK field is cumulative. When a good payload or control flit arrives, the
sender treats its ACK value a as follows, where o is the oldest unacknowledged
sequence number and n the next new one:

- a in [o, n-1] (modulo 1024): flits o to a are retired.
- a = o-1: no progress.
- otherwise: the ACK is ignored and the ``ACK_BAD`` event counted.

A flit is retired only by an ACK that covers it, never by a NAK, a timeout or a
credit.

7.3 Credits
-----------

Credits count entries of the receiver's 64-entry flit buffer. At link-up the
sender holds 64. A new payload flit takes one, a retransmission takes none. The
receiver returns a credit when its unpacker has consumed a flit, and every
outgoing header carries the running count of credits returned since link-up,
modulo 128. The sender's available credit is 64 minus (new flits sent minus
credits returned), both modulo 128. The returned count never moves backwards,
so a header whose credit count would reduce the available credit, or make it
exceed 64, is ignored for credit and counted as ``ACK_BAD``.

The receive flit buffer and the credit pool hold 64 flits, where the Poissy-LL
requirements (Units, Rx sequence tracker) name a 32-flit reorder buffer. The
figures that follow are the budget of the Poissy-LL architecture, section 5
(Ordering, flow control and replay). Note that 32 entries would cover the NAK
round trip alone, because a corrupted flit's retransmission arrives about 28
flit times at x8 after the flit itself. The buffer entry and its credit,
though, return to the sender only when the unpacker has consumed the flit,
about 52 to 55 flit times after it was first sent, because the flits behind
the gap wait in the buffer until the retransmission fills it. With a 32-entry
pool the sender would stall for about 20 flit times per lost flit, about 2% of
goodput at the noisy-link error rates (byte errors at 1e-4, flit corruption at
1e-3). The buffer is therefore 64 entries, equal to the window. The cost is 32
more entries of 256 bytes, 65,536 bits of RAM (eight more ASAP7 register-file
macros).

When a payload flit has waited without credit for the credit timeout, the sender
sends the ``CREDIT_REQ`` power message, in a control flit if needed, and
repeats it after every further credit timeout while the wait lasts. The
receiver answers each ``CREDIT_REQ`` with a control flit within the ACK bound,
so a lost credit report is recovered. After four ``CREDIT_REQ`` messages
without any credit arriving, the sender retrains when the credit timeout
expires again after the fourth (section 7.7). A received credit takes effect,
and counts as arrived, up to 8 cycles after the last cycle of its flit at the
PHY receive port.

7.4 NAK
-------

The receiver stores a good payload flit in the buffer entry given by its
sequence number modulo 64 when the flit is within the window, that is when
(s - ACK - 1) mod 1024 is below 64. Because credits bound the buffer, an
occupied entry in the window always holds the same sequence number. The ACK
advances over a flit only when it was stored after the ACK, never over an
entry that still holds an older flit waiting for the unpacker, so with all 64
entries waiting the ACK stays put. A good payload flit with (ACK - s) mod 1024
below 64 (already delivered) or already held is a duplicate. It is dropped, the
``DUP`` event is counted and the ACK is reported again in a header within the
ACK bound. Any other good payload flit is dropped and counted as
``PROTO_DROP``.

A flit is missing when a later sequence number has been seen, either in a
stored payload flit or in the sequence field of a control flit (the last new
flit sent). The latter detects the loss of the last flit of a burst.
The receiver NAKs the oldest missing flit that has not been NAKed, or whose
NAK timed out, with offset (missing - ACK) mod 1024 (1 to 64, 7 bits). One NAK
goes out per header. A missing flit is NAKed again only after the NAK timeout,
counted from the header that carried its last NAK. A NAK is sent in a control
flit when no payload flit leaves in the next flit time.

The sender retransmits a flit once per NAK received for it, ahead of new flits,
oldest first. A NAK for a flit already waiting for retransmission merges with
it. The NAKed flit starts within d + 2 flit starts at the encoder, where d is
the number of unacknowledged flits older than it, provided no other NAK,
replay timeout or retrain replay arrives while it waits. A NAK for a sequence number that is not unacknowledged is ignored.

7.5 Replay timeout
------------------

A replay timer runs while unacknowledged flits exist. It restarts when the
oldest unacknowledged flit changes, when it is retransmitted, and when a new
flit is sent with none outstanding. When it expires, the oldest unacknowledged
flit is retransmitted. A timeout that has not yet led to a retransmission is
cancelled when the oldest flit is acknowledged or retransmitted for another
reason.

7.6 Replay count
----------------

Every retransmission (replay) of a flit counts against it, whether caused by a
NAK or the replay timeout. A replay has failed when the flit needs another
one. After four failed replays of one flit, the end retrains instead of
replaying that flit again (section 7.7). The flit has then been sent five
times, once new and four times as a replay.

7.7 Retrain
-----------

An end that retrains sends the ``RETRAIN`` power message, then stops starting
flits, waits until its transmitter is idle, passes its transmit direction
through electrical idle (request, acknowledge, release, acknowledge dropped) so
that the PHY re-locks, retransmits every unacknowledged flit in sequence order
and restarts every replay count. The first flit after the pass is the oldest
unacknowledged flit, also when NAKs were pending or an earlier retrain replay
was cut short, and no new payload flit starts before every unacknowledged
flit has been retransmitted. The retransmissions of a retrain do not count
against their flits. An end that receives ``RETRAIN`` while up and
not already retraining retrains its own transmitter in the same way without
sending ``RETRAIN``. Each retrain counts the ``RETRAIN`` event and raises the
``RETRAIN`` interrupt. A lost ``RETRAIN`` message is covered by the peer's own
replay counts. Payload received during a retrain is processed normally.

7.8 Flit selection
------------------

Each flit time the transmitter starts at most one flit, chosen in this order:
an init flit requested by the link state machine, a retransmission, a new
payload flit (with credit and window space), a standalone control flit. No flit
starts while the link state machine holds the transmitter (electrical idle,
retrain, standby entry). The link-control fields (ACK, NAK offset, credit,
power message) are filled when a payload or control flit's header is built, so
a retransmission carries current values and its CRC and check bytes are
recomputed.

7.9 Standalone control flits
----------------------------

A control flit is requested when a NAK, a power message or a ``CREDIT_REQ``
answer is waiting, when ACK or credit progress has gone unreported for the ACK
bound in cycles, or when the number of payload flits received since the last
report reaches the ACK bound in flits while progress is unreported. Progress
means a change of the ACK or credit count since the last header sent, or a
duplicate received. With the default bounds a one-way stream runs at full rate
without a window or credit stall.

8 Link states and power
=======================

8.1 States
----------

The link state machine has the states below. The state is readable in the
``STATUS`` register.

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Code
     - State
     - Meaning
   * - 0
     - QUIET
     - Entered after this end's reset. Init flits with seen clear are sent,
       and every received flit is ignored for the quiet time.
   * - 1
     - INIT
     - Send init flits, wait for an init flit with seen set
   * - 2
     - UP
     - Traffic, width changes
   * - 3
     - RETRAIN
     - Transmit direction passing through electrical idle
   * - 4
     - STANDBY
     - Electrical idle, no unit clock running
   * - 5
     - WAKE
     - Leaving electrical idle

The output ``link_up_o`` is driven from a register and is high exactly in the
cycles in which the state is UP, RETRAIN, STANDBY or WAKE. It rises in the
first cycle of UP, which is the cycle after the decoder's verdict on the init
flit that brings the end up. Payload flits are taken only while the end is up,
so ``link_up_o`` is already high when the first beat of a session is offered
at the receive port. It stays high through width changes, retrains, standby
and wake. It falls in the cycle in which a restart starts, which is the first
cycle of INIT (section 8.3), before the abort beat of the restart and before
any beat of the next session. It falls at once when ``rst_ni`` is asserted and
stays low through QUIET and INIT until the next link-up. A beat that the
receive port offered before a restart is held until ``TREADY`` (section 3.3),
so it can be taken while ``link_up_o`` is low. A read of ``STATUS`` shows the
state of the cycle before its setup phase (section 11.1), and ``link_up_o`` in
that cycle matches it.

8.2 Bring-up
------------

After reset the end enables lanes 0 and 1 and enters QUIET. It keeps the
electrical-idle request of reset until the PHY acknowledges it, even after a
reset shorter than the PHY's answer, then releases it and sends nothing until
the cycle after the acknowledge drops. It leaves QUIET only with the request
released. It sends an init flit every init period, always at x2 on lanes 0 and 1.
During QUIET it ignores every received flit, so that flits of a session from
before the reset drain before anything can bring the end up. The quiet time
must exceed the worst-case round trip (default 512 cycles).

An init flit carries a seen bit, set once an init flit from the peer has
arrived (outside QUIET), and an up bit, set once the sender is up. Every init
flit, periodic or an answer, is built after the event that asks for it, so a
flit already in flight never stands in for an answer. The init timer asks for
init flits only in QUIET and INIT. In INIT, an
end goes up when it receives an init flit with the seen bit set, and it
answers that flit with one init flit of its own when the flit's up bit is
clear. An end that is up answers an init flit that has the seen bit set and the
up bit clear with one init flit of its own, and never answers one with the up
bit set. At link-up the sequence numbers, ACK (1023), NAK state and credits
(64) start fresh, the ``LINK_UP`` event and interrupt are raised, and the width
in the ``CTRL`` register is negotiated (x8 after reset). Payload and control
flits received while not up are ignored. Each end sends at most one answer
after its own link-up, within one round trip, and no init flit after that. The
round trip runs from the cycle an init flit is built, 3 cycles before its first
cycle at the PHY transmit port, to the rise of ``link_up_o`` on its answer. It
is the two channel delays plus 49 cycles, and up to one flit time at x2 (16
cycles) more when the peer is sending a flit as the init flit arrives. This
needs an init period longer than the round trip. An init flit built just
before its sender went up draws one more answer when the init period does not
exceed the round trip.

8.3 Peer reset and restart
--------------------------

An init flit without the seen bit that arrives while the end is up (or
retraining) means that the peer was reset, and the end restarts. The replay
buffer, the receive flit buffer, the NAK state and the credits are discarded,
the transmitter returns to x2 and lanes 0 and 1, a message in progress at the
receive port is ended by an abort beat (section 3.3), the ``PEER_RESET`` event
is counted, the interrupt raised, and the end enters INIT with the seen bit
set. Messages waiting in the packer are kept and sent after the next link-up.
Across a restart, delivery is at most once. A flit already started when the
restart begins still leaves, up to one flit time plus 8 cycles after
``link_up_o`` falls, and the reset peer ignores it in QUIET.

8.4 Width negotiation
---------------------

Each end's transmit width is set by negotiation, and its receiver follows the
valid pattern of each flit, so a lost power message cannot misframe the
receiver.

A link comes up at x2, the width of the init flits. The initiator starts a
change at link-up when ``CTRL.TARGET_WIDTH`` differs from x2, and on every write
of ``CTRL.TARGET_WIDTH`` whose value differs from the width in force or from a
request outstanding. With a target of x2 no request follows link-up. It first enables any new lanes and waits until the PHY
reports every lane of the new width ready, then sends ``REQ_Wn``. The initiator
waits for these lanes without a time limit, and a write held behind its request
waits as well, so a lane that never becomes ready holds every later width
change until reset. The
responder enables any new lanes, waits for their ready, answers ``ACK_Wn`` and
switches its transmitter at the next flit boundary after the flit carrying the
acknowledge. The initiator switches its transmitter at the next flit boundary
after receiving ``ACK_Wn``. Traffic keeps flowing at the old width meanwhile.
After switching, each end sends a control flit at its new width, so that the
peer sees the new width even on an idle link.

An end holds at most one outstanding request. Each new request carries a tag
bit that toggles from the end's previous request sent (the first after
link-up carries tag 0), and a repeat carries the same tag. A request counts as
sent once the flit that carries it has started. An acknowledge carries the
width and tag of the request it answers, and it completes the outstanding
request only when both match. Any other acknowledge is ignored.

A request that goes unanswered within the width timeout is repeated. A request
whose tag equals that of the last request this end answered is acknowledged
again and changes nothing else. The end neither switches its transmitter again
nor drops its own request.

When both ends request different widths at once, the narrower wins. An end
that receives a new request narrower than its own outstanding one answers it.
If its own request has already been offered for transmission, it stays
outstanding with the same tag, takes the width of the winning request and is
repeated until it is acknowledged. A request still waiting for the lanes of
its first attempt is dropped instead and leaves the tag unchanged. An end that
receives a new request wider than its own outstanding one ignores it and
forgets the tag of the request it answered last. Two requests for the same
width are both acknowledged. A request offered before it was retargeted can
still leave at its old width, when the lanes of that width may already be
disabled. The peer ignores it, because its own narrower request is
outstanding.

A write of ``CTRL.TARGET_WIDTH`` while a request is outstanding is held, and
when the request completes a new request is sent if the held target differs
from the width in force. A request that a narrower one retargets or drops
discards a held write, and its completion starts no new request. A change requested during a retrain waits until the retrain
ends. A change requested in standby takes effect after the next wake. A replay
in progress does not delay a width change.

A lane is disabled once neither direction uses it. The lanes of the transmit
width in force, of the width of the last flit received and of a request in
progress stay enabled, and lanes 0 and 1 are always enabled while the end is
awake. Each completed change of the transmit width counts the
``WIDTH_CHANGE`` event and raises the interrupt.

8.5 Standby and wake
--------------------

An end enters standby when, for the idle count, it has been up with no message
at its transmit input or in the packer, an empty replay buffer, an empty
receive flit buffer with nothing waiting at the receive port, no unreported
ACK, credit, NAK or power message, no width change in progress and no received
flit, and ``CTRL.STANDBY_EN`` is set. The count starts after the latest of the
last cycle of a flit sent or received at the PHY ports, the last beat
transferred at either AXI4-Stream port and the write that set
``STANDBY_EN``, and no later than 16 cycles after it. The end then requests
electrical idle within 32 cycles of the count expiring. No flit announces standby. Credits and
sequence state are kept across standby.

An end wakes on a beat at its transmit input, on a nonzero receive valid
pattern, and on a write of 1 to ``CTRL.WAKE``. The same three events restart a
running idle count. Any other APB read or write clocks the register unit only,
so a driver that polls ``STATUS`` or the counters neither wakes a parked end
nor delays its standby entry. A write of ``CTRL.TARGET_WIDTH`` with the width
in force starts nothing and leaves the count running, while a write of another
width starts a width change (section 8.4), which ends the idle condition. In
standby such a write is held and takes effect after the next wake, so software
that needs the new width at once also writes ``CTRL.WAKE``.

Between the expiry of the idle count and the electrical-idle request, a wake
event, a received flit or the start of a width change cancels the entry, and
the count starts again once the idle condition holds. A wake event after the
request is kept until the PHY acknowledges electrical idle, and the end then
wakes at once, releasing the request no later than two cycles after the
acknowledge rises. A woken end releases electrical idle and sends nothing until
the cycle after the PHY drops the acknowledge. The PHY drops the acknowledge
only when the lanes can carry a flit to the peer's receiver, so its wake time
is end to end.
The PHY parks a receiver only while the peer's transmitter is in electrical
idle, so an awake end never transmits into a parked receiver. The first message
after a wake reaches the peer's receive port within 64 cycles plus the PHY's
wake time.

8.6 Clock gating
----------------

Every unit except the power and width manager runs on its own clock gate. A
unit's enable is raised in the cycle its upstream valid rises, so it is clocked
in the cycle the work arrives, and it falls when the unit has nothing in flight.
Each enable is formed in ``pyl_link`` as the unit's ``busy_o`` or its wake
term, and the testbench reads the ten enables at the net ``unit_en`` of
``pyl_link``. The RAMs are accessed only with their chip enables.

9 Timers
========

The timers are listed below. Each is set in a register of section 11.2 and
counts cycles of ``clk_i``, except the ACK bound in flits, which counts
received payload flits. A register value of 0 acts as 1, so every range
starts at 1.

.. list-table::
   :header-rows: 1
   :widths: 25 12 12 51

   * - Timer
     - Default
     - Range
     - Use
   * - Coalescing hold H
     - 40
     - 1 to 65535
     - Section 10.1
   * - ACK bound, cycles
     - 64
     - 1 to 65535
     - Section 7.9
   * - ACK bound, flits
     - 16
     - 1 to 255
     - Section 7.9
   * - Replay timeout
     - 512
     - 1 to 65535
     - Section 7.5
   * - NAK timeout
     - 256
     - 1 to 65535
     - Section 7.4
   * - Idle count
     - 256
     - 1 to 65535
     - Section 8.5
   * - Init period
     - 128
     - 1 to 65535
     - Section 8.2
   * - Width timeout
     - 512
     - 1 to 65535
     - Section 8.4
   * - Credit timeout
     - 512
     - 1 to 65535
     - Section 7.3
   * - Quiet time
     - 512
     - 1 to 65535
     - Section 8.2

10 Packing and latency
======================

10.1 Flit closing
-----------------

A message is committed to a flit only after its last slot has been checked. The
packer closes a flit when its 15 slots are full, or when no further committed
message data is waiting. Under load it coalesces: if a payload flit left the
packer within the last H cycles, a partial flit waits until it is full or H
cycles old. When the partial flit starts with the tail of a message whose head
left in the previous flit, that departure is not counted, so the tail of a
message follows its head at once. An idle link closes a partial flit at once.

10.2 Latency
------------

On a clean x8 link, a message goes from the acceptance of the beat holding its
last slot at ``s_axis`` to the presentation of the beat holding that slot at the
peer's ``m_axis`` in at most 24 cycles, excluding the channel delay. The worst
case is a message that spans two flits.

11 Registers
============

11.1 Access
-----------

Registers are 32 bits at word addresses. ``pready_o`` is high in the first
access phase of every transfer, so an access has no wait state. The one
exception is a transfer whose setup phase fell in reset, which has one wait
state (section 13). ``pstrb_i`` selects the bytes written. A read or
write of an unmapped address, and a write to a read-only register, completes
with ``pslverr_o`` set and changes nothing. Reserved bits read as 0 and ignore
writes. A counter written in the cycle it increments takes the written value
plus that cycle's increment, so no event is lost. Counters wrap at 2^32.

The read data and ``pslverr_o`` are decoded in the setup phase. A read
therefore returns the value that the register holds in the setup phase, and an
event in that cycle shows from the next read on. ``STATUS`` is itself a
snapshot one cycle old, so a read of it shows the end in the cycle before the
setup phase.

11.2 Map
--------

The registers are listed below. Reset values are hexadecimal.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 504C4C01
     - Block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 00000102
     - [1:0] TARGET_WIDTH (0 x2, 1 x4, 2 x8, and a write of 3 is ignored),
       [8] STANDBY_EN, [9] WAKE (a write of 1 wakes the link from standby and
       restarts the idle count, and the bit reads as 0)
   * - 0x008
     - STATUS
     - RO
     - 19000300
     - [2:0] LINK_STATE (section 8.1), [5:4] TX_WIDTH (the transmit width in
       force), [7:6] RX_WIDTH (the width of the last flit received),
       [15:8] LANE_EN, [23:16] LANE_READY, [24] EIDLE_REQ, [25] EIDLE_ACK,
       [26] WIDTH_BUSY, [27] REPLAY_EMPTY, [28] RXBUF_EMPTY. Widths are coded
       as in CTRL.
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 00000000
     - One bit per source of section 11.3
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 00000000
     - One bit per source of section 11.3
   * - 0x014
     - HOLD
     - RW
     - 00000028
     - [15:0] coalescing hold H
   * - 0x018
     - ACK_BOUND
     - RW
     - 00100040
     - [15:0] cycles, [23:16] flits
   * - 0x01C
     - REPLAY_TIMEOUT
     - RW
     - 00000200
     - [15:0]
   * - 0x020
     - NAK_TIMEOUT
     - RW
     - 00000100
     - [15:0]
   * - 0x024
     - IDLE_COUNT
     - RW
     - 00000100
     - [15:0]
   * - 0x028
     - INIT_PERIOD
     - RW
     - 00000080
     - [15:0]
   * - 0x02C
     - WIDTH_TIMEOUT
     - RW
     - 00000200
     - [15:0]
   * - 0x030
     - CREDIT_TIMEOUT
     - RW
     - 00000200
     - [15:0]
   * - 0x034
     - QUIET
     - RW
     - 00000200
     - [15:0]
   * - 0x100 to 0x15C
     - Counters
     - RW
     - 00000000
     - Section 11.4

``STATUS.WIDTH_BUSY`` is set from the cycle after a write of
``CTRL.TARGET_WIDTH`` that differs from the width in force until that width is
in force, and clears if a narrower request from the peer discards the write.
It stays set while the write is held, in standby and before link-up as well,
and while its negotiation is in progress. It is also set while this end
answers a width request of the peer, and a write of the width in force made
during such a negotiation sets it too, because that write waits for the
negotiation to end.

11.3 Interrupts
---------------

A source sets its ``IRQ_STATUS`` bit on its event. ``irq_o`` is high while any
bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. Writing 1 to a status bit
clears it, and an event in the same cycle as the clearing write leaves the bit
set. The sources are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Source
     - Event
   * - 0
     - LINK_UP
     - The link went up
   * - 1
     - PEER_RESET
     - Restart on an init flit from a reset peer
   * - 2
     - RETRAIN
     - A retrain started
   * - 3
     - MALFORMED
     - A malformed message was dropped at the transmit port
   * - 4
     - PROTO_ERR
     - ``PROTO_DROP`` or ``ACK_BAD``
   * - 5
     - WIDTH_CHANGE
     - The transmit width changed
   * - 6
     - FRAME_ERR
     - A partial flit was discarded

11.4 Counters
-------------

Counter k is at offset 0x100 + 4k and counts the event below, once per cycle in
which the event occurs (``FEC_CORR`` counts per flit, not per symbol).
``FEC_CORRi``, ``FEC_UNCORR``, ``CRC_FAIL``, ``FRAME_ERR``, ``RX_PAYLOAD``,
``RX_CONTROL`` and ``RX_INIT`` count in every link state, QUIET and INIT
included, and ``FEC_CORRi`` also counts a correction in a flit that is then
discarded.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - k
     - Counter
     - Event
   * - 0
     - FEC_CORR0
     - A flit with one symbol corrected in codeword 0
   * - 1
     - FEC_CORR1
     - The same for codeword 1
   * - 2
     - FEC_CORR2
     - The same for codeword 2
   * - 3
     - FEC_UNCORR
     - A flit with an uncorrectable codeword, discarded
   * - 4
     - CRC_FAIL
     - A correctable flit whose CRC failed after correction, discarded
   * - 5
     - FRAME_ERR
     - A partial flit discarded by the receive framing
   * - 6
     - DUP
     - A duplicate payload flit dropped
   * - 7
     - PROTO_DROP
     - A good flit outside the window, or of reserved type, dropped
   * - 8
     - ACK_BAD
     - An ACK or credit count outside the valid range ignored
   * - 9
     - MALFORMED
     - A malformed transmit message dropped
   * - 10
     - FIRST_MISMATCH
     - A first-message offset that disagrees with the parse
   * - 11
     - TX_PAYLOAD
     - A payload flit sent, retransmissions included
   * - 12
     - TX_CONTROL
     - A control flit sent
   * - 13
     - TX_INIT
     - An init flit sent
   * - 14
     - TX_REPLAY
     - A payload flit retransmitted
   * - 15
     - RX_PAYLOAD
     - A good payload flit received
   * - 16
     - RX_CONTROL
     - A good control flit received
   * - 17
     - RX_INIT
     - A good init flit received
   * - 18
     - REPLAY_TIMEOUT
     - The replay timer expired
   * - 19
     - RETRAIN
     - A retrain started
   * - 20
     - PEER_RESET
     - A restart on a peer reset
   * - 21
     - WIDTH_CHANGE
     - The transmit width changed
   * - 22
     - CREDIT_REQ
     - A ``CREDIT_REQ`` message sent
   * - 23
     - LINK_UP
     - The link went up

12 Error handling
=================

Each error is handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Error
     - Action
   * - One bad symbol in a codeword
     - Corrected, ``FEC_CORRi`` counted
   * - Uncorrectable codeword
     - Flit discarded, ``FEC_UNCORR`` counted, recovered by NAK or replay
       timeout
   * - CRC failure after correction, including a miscorrection
     - Flit discarded, ``CRC_FAIL`` counted, recovered as above
   * - Duplicate payload flit
     - Dropped, ``DUP`` counted, ACK reported again
   * - Good flit outside the window
     - Dropped, ``PROTO_DROP`` counted, interrupt
   * - ACK or credit count outside its range
     - Ignored, ``ACK_BAD`` counted, interrupt
   * - Malformed transmit message
     - Dropped whole up to the next start mark, counted, interrupt
   * - First-message offset that disagrees with the parse
     - Counted. The message in progress is ended by an abort beat, and parsing
       resumes at the offset. With an offset of 15 the rest of the flit is
       skipped, and parsing resumes at the offset of the next flit in which a
       message starts, with one ``FIRST_MISMATCH`` count.
   * - Invalid valid pattern, or a pattern change inside a flit
     - Partial flit discarded, counted, interrupt
   * - Four failed replays of one flit, or four unanswered credit requests
     - Retrain, counted, interrupt
   * - Init flit from a reset peer
     - Restart, counted, interrupt
   * - APB access to an unmapped address, or write to a read-only register
     - ``PSLVERR``

13 Reset of one end
===================

A reset of this end clears every register, counter and buffer. While
``rst_ni`` is low no port accepts a transfer (section 2). After release the end
enters QUIET (section 8.2), and an APB access in the first cycle after release
completes normally. An APB transfer whose setup phase fell in reset
(``psel_i`` already high when ``rst_ni`` rises) is decoded in the first cycle
after release, which is then a wait state with ``pready_o`` low, and it
completes in the next cycle with the read data and ``pslverr_o`` of its
address. Messages not yet acknowledged by the peer, and messages in the
receive buffer, are lost.

The peer, if up, sees an init flit with the seen bit clear and restarts
(section 8.3). It ends a partly delivered message with an abort beat, discards
its buffers and comes up again with this end. Every message it delivers after
the restart was accepted by this end's transmit port after this end's reset,
and nothing is delivered twice.

14 Requests that meet
=====================

The outcomes below hold wherever two requests meet on one resource.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A NAK and a new payload flit in one flit time
     - The retransmission goes first, the new flit in the next flit time
   * - An ACK that retires a flit waiting for, or in, retransmission
     - A waiting retransmission is cancelled. One already started completes
       and the receiver drops it as a duplicate. No retransmission of a
       retired flit starts at the PHY transmit port later than 8 cycles plus
       one flit time (12, 16 and 24 cycles at x8, x4 and x2) after the last
       cycle of the ACK's flit at the PHY receive port. The flit time covers
       a retransmission handed to the encoder just before the ACK took effect.
   * - A NAK for the flit whose header carried the ACK
     - ACK first, then NAK, from the same header. A NAK offset is relative to
       the ACK of its own header.
   * - Replay timeout and NAK for the same flit
     - Each causes a retransmission and each counts against the flit
   * - A width request during a retrain
     - Held until the retrain ends, then sent
   * - A width request in standby
     - Held until the next wake, which the write itself does not cause
   * - An APB access other than a write of 1 to ``CTRL.WAKE``, in standby or
       during the idle count
     - Completes normally. The end stays in standby and the idle count runs
       on, except that a ``CTRL.TARGET_WIDTH`` write while the end is up starts
       a width change, which stops the count (section 8.4)
   * - Two width requests crossing
     - The narrower wins (section 8.4)
   * - A width write while a request is outstanding
     - Held until the request completes, then requested (section 8.4)
   * - A repeated width request that arrives after it was answered
     - Acknowledged again with its own tag, nothing else changes
   * - A width change or standby entry while a replay is outstanding
     - The width change proceeds. Standby waits for an empty replay buffer.
   * - An APB write to a counter in the cycle it increments
     - The counter takes the written value plus one
   * - A write of 1 to an ``IRQ_STATUS`` bit in the cycle its source fires
     - The bit stays set
   * - Received retrain message during this end's own retrain
     - Ignored
   * - Peer-reset init flit during a retrain or width change
     - Restart. The retrain or width change is abandoned.

15 Internal interfaces
======================

15.1 Conventions
----------------

The units are wired in ``pyl_link`` and share the types of ``pyl_pkg``. Every
stream between units is a valid and ready handshake. Valid, once high, stays
high with stable data until ready, and data may be unknown while valid is low.
Counter events are high for exactly one cycle per event. Every unit except the
power and width manager runs on its own gated clock, enabled by the unit's
``busy_o`` or by a wake term that ``pyl_link`` forms from the unit's upstream
valids, and by reset. A unit therefore keeps ``busy_o`` high whenever a clock
edge could change its state with its inputs at rest, and while it holds an
output valid, so that it sees the ready that takes the transfer.

Every output of a unit is driven from the unit's own registers, never
combinationally from a unit input. A ready therefore comes from registered
state and never depends on the valid it answers, and a level that one unit
registers from another (such as the tracker's ACK, NAK and credit in the link
controller) comes with a wake pulse when it moves. Logic in ``pyl_link`` is
limited to the wake terms, the clock enables and the counter events.

15.2 Unit connections
---------------------

The connections between the units are listed in the table below, in the
direction of the data.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - From
     - To
     - Content
   * - ``pyl_tx_packer``
     - ``pyl_retry``
     - Closed flit (``tx_flit_t``: 15 slots, slot count, first-message
       offset) with valid and ready. The valid and the flit leave straight
       from the packer's output register, which is loaded from the next state
       of its flit buffers, so a flit is offered in the cycle after it closes
       and the register adds no latency. The ready is a one-cycle pulse from a
       register, in the cycle after the retry controller loaded beat 2 of the
       flit, and the retry controller keeps its own copy of the last beat. The
       packer also drives ``hold_wait_o``, one bit per coalescing hold that a
       waiting partial flit depends on, and ``pyl_link`` wakes the packer when
       that hold drops
   * - ``pyl_retry``
     - ``pyl_tx_encoder``
     - Four beats per flit (``tx_beat_t``, flit bytes 64b to 64b+63, start and
       end marks), header with type, sequence, offset and slot count filled.
       The encoder's ready comes from the spare entry of its two-entry output
       skid buffer and sustains one beat per cycle
   * - ``pyl_link_ctrl``
     - ``pyl_tx_encoder``
     - Link-control fields (``lc_fields_t``), registered from the tracker
       outputs and power message of the cycle before, sampled when beat 0 is
       accepted and written into payload and control headers
   * - ``pyl_tx_encoder``
     - ``pyl_lane_tx``
     - Beats with CRC and check bytes. The header actually sent goes to the
       link controller, the manager and the counters, no later than the cycle
       after beat 0 was accepted. The lane transmitter's ready comes from its
       own state. It takes beat 0 whatever the lanes and holds it until every
       lane of the requested width is enabled and ready, then starts the flit
       at the width of that cycle
   * - ``pyl_retry``
     - ``pyl_pwr_mgr``
     - Replay timer run level and restart pulse, credit stall level, credit
       update pulse and retrain request, all from registers. The restart
       pulse and the stall level follow their cause by one cycle, and a
       replay timer expiry in the cycle a restart is presented is ignored
   * - ``pyl_lane_rx``
     - ``pyl_rx_decoder``
     - Beats with start and end marks, no backpressure, and an abort pulse for
       a partial flit already partly passed on
   * - ``pyl_rx_decoder``
     - tracker, unpacker, link controller, manager
     - One verdict pulse per flit (good or not) with the corrected header and
       payload (``rx_flit_t``), held until the next verdict, which comes at
       least four cycles later
   * - ``pyl_rx_tracker``
     - ``pyl_rx_unpacker``
     - Flits from the buffer in sequence order (``up_flit_t``) with valid and
       ready. While no older flit waits, the tracker instead opens the bypass
       and gives the next expected sequence number. The unpacker then takes a
       good payload flit with that number straight from the decoder's hold
       register in its verdict cycle, when its ready is high. The ready
       depends only on the unpacker's state.
   * - ``pyl_rx_unpacker``
     - ``pyl_rx_tracker``
     - One done pulse per flit fully delivered at the receive port, which
       frees its entry and returns one credit, and a pulse in the cycle after
       each flit taken from the decoder
   * - ``pyl_rx_tracker``
     - ``pyl_link_ctrl``
     - Cumulative ACK, the NAK to send, the running credit count, a pulse per
       duplicate, and an update pulse in the cycle after any of them moved,
       which wakes the link controller. The link controller pulses back with
       the sequence number of a NAK that a header carried, in the cycle after
       the encoder reports that header. The tracker marks that flit as NAKed
       in the same cycle when it is still the NAK presented, otherwise a cycle
       later if it is still missing.
   * - ``pyl_link_ctrl``
     - ``pyl_retry``
     - ACK, NAK (absolute sequence number) and credit-count pulses from every
       good received header, ACK before NAK, and the request for a control
       flit
   * - ``pyl_link_ctrl``
     - ``pyl_pwr_mgr``
     - Received power messages. The manager holds a power message to send
       until the link controller reports, in the cycle after the encoder
       reports the header, that a header carried it.
   * - ``pyl_pwr_mgr``
     - every unit
     - Link up, restart pulse, retrain replay pulse, transmit hold, transmit
       width, init flit request with its seen and up bits, the expiries of the
       replay, ACK-bound, NAK and credit timers, and the coalescing hold, all
       from registers. The transmit hold follows the electrical-idle
       acknowledge one cycle late. The init flit request is one pulse per
       request. The retry controller keeps it until it starts an init flit,
       which carries the seen and up bits of its start cycle, so one init flit
       serves every request raised up to its start. A request raised while
       the link is down is dropped at a link-up that brings no request. In the
       pulse cycle of the retrain replay and the cycle after it only an init
       flit may start, so that the first flit of the replay is picked from
       the full set of unacknowledged flits.
   * - ``pyl_link``
     - ``pyl_pwr_mgr``
     - The encoder's clock enable and the valid of the beat at the transmit
       lanes, which keep electrical idle off while a flit is in flight
   * - ``pyl_regs``
     - ``pyl_pwr_mgr`` and units
     - Configuration (``cfg_t``), including a one-cycle pulse on every legal
       write of the target width and on every write of 1 to ``CTRL.WAKE``.
       Status (``status_t``, registered in the manager) and counter events
       (``events_t``) come back. The width busy bit of ``status_t`` covers a
       write of another width from the cycle after its pulse, and the register
       unit sets ``STATUS.WIDTH_BUSY`` itself in the pulse cycle.

15.3 Memories
-------------

The replay buffer is a single-port RAM of 256 rows of 512 bits, row
{sequence[5:0], beat} holding the beat as sent. Each flit time either writes a
new flit or reads a retransmission. The receive flit buffer is a RAM of 256
rows of 512 bits with one read and one write port, written in the four cycles
after a verdict and read by the in-order hand-off. Both sit behind
``pyl_ram_1p`` and ``pyl_ram_1r1w``, which hold the behavioural model and, with
``PYL_ASAP7_MACROS``, the tiling into ASAP7 ``fakeram7_256x256`` and
``fakeregfile_128x64`` macros. Read data is registered and held until the next
read, and a read and a write of one address in one cycle return the old data.
