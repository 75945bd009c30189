.. =============================================================================
.. transaction_layer.rst : Poissy-LL transaction layer specification
.. =============================================================================

==================================================
Poissy-LL Transaction Layer Specification
==================================================

1 Design
========

The transaction layer (``pyl_tl``) carries AXI4 memory transactions between two
dies over an in-order message stream. Each die has one instance. Its AXI4
subordinate port takes requests from the local fabric and sends them to the far
die, and its AXI4 manager port issues the far die's requests into the local
fabric. Below it has a transmit and a receive slot stream in the format of the
Poissy-LL AXI4-Stream ports (Poissy-LL Interface Specification, section 3), so
it connects to ``pyl_link`` directly, or to any transport that delivers
messages of 1 to 16 slots exactly once and in order while ``link_up_i`` is
high.

Transactions fall into three ordering classes: posted requests (P),
non-posted requests (NP) and completions (CPL). Each class has its own queues.
The receiver grants credits for P and NP separately, and a requester sends a
read only after it has reserved room for the whole completion, so completions
need no credit. Posted writes are never passed by later requests or
completions of the same direction, and posted writes can always pass
non-posted requests, which keeps the two directions free of deadlock.

The block has one clock (``clk_i``, 333 MHz, the Poissy-LL clock) and one
active-low asynchronous reset (``rst_ni``). An APB4 port on the same clock
holds configuration, status and counters.

.. code-block:: text

                 +---------------------------- pyl_tl -----------------------------+
   s_axi   <-->  | tl_req (split, chunk, tags,        tl_tx (P, NP, CPL queues,    |  ---> tx_axis
   (AW W AR      |   completion buffer, timer)  --->   credits, arbiter, format)   |
    R B)         |        ^                                   ^                    |
                 |        | completions                       | completions, init, |
                 |        |                                   | credits            |
   m_axi   <-->  | tl_cpl (issue, lane placement,  <---  tl_rx (parser, session,  |  <--- rx_axis
   (AW W AR      |   response mapping)                  P and NP receive queues)  |
    R B)         |                                                                 |  <--- link_up_i
   APB4    <-->  | tl_regs                     clock enables: unit busy | wake     |  ---> irq_o
                 +-----------------------------------------------------------------+

2 Ports
=======

2.1 Parameters
--------------

The top level has the parameters below.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - ``ADDR_W``
     - 48
     - Address width of both AXI4 ports, at most 64
   * - ``ID_W``
     - 8
     - ID width of both AXI4 ports, at most 16

2.2 Port list
-------------

The ports are listed below. Widths are in bits. Every AXI4 channel has the
signals of the AMBA AXI4 specification with the prefix ``s_axi_`` or
``m_axi_`` and the suffix ``_i`` or ``_o``. ``AxREGION`` is not present.

.. list-table::
   :header-rows: 1
   :widths: 26 10 6 58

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
   * - ``s_axi_aw*``
     - 
     - in
     - Write address: ``awid`` (``ID_W``), ``awaddr`` (``ADDR_W``),
       ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awlock`` (1),
       ``awcache`` (4), ``awprot`` (3), ``awqos`` (4), ``awuser`` (1,
       relaxed ordering), ``awvalid``, with ``awready`` out
   * - ``s_axi_w*``
     - 
     - in
     - Write data: ``wdata`` (512), ``wstrb`` (64), ``wlast``, ``wvalid``,
       with ``wready`` out
   * - ``s_axi_b*``
     - 
     - out
     - Write response: ``bid``, ``bresp`` (2), ``bvalid``, with ``bready`` in
   * - ``s_axi_ar*``
     - 
     - in
     - Read address, the fields of the write address with the prefix ``ar``
   * - ``s_axi_r*``
     - 
     - out
     - Read data: ``rid``, ``rdata`` (512), ``rresp`` (2), ``rlast``,
       ``rvalid``, with ``rready`` in
   * - ``m_axi_*``
     - 
     - 
     - Manager port, the same channels in the opposite direction. ``awuser``
       and ``aruser`` carry the relaxed bit of the request, ``awlock`` and
       ``arlock`` are 0
   * - ``tx_axis_tdata_o``
     - 512
     - out
     - Transmit slot data, slot s in bits 128s+127 to 128s
   * - ``tx_axis_tkeep_o``
     - 64
     - out
     - Byte keep, a prefix of 1 to 4 whole slots
   * - ``tx_axis_tuser_o``
     - 4
     - out
     - Start mark per slot
   * - ``tx_axis_tlast_o``
     - 1
     - out
     - The last kept slot ends a message
   * - ``tx_axis_tvalid_o``, ``tx_axis_tready_i``
     - 1
     - 
     - Handshake
   * - ``rx_axis_tdata_i``
     - 512
     - in
     - Receive slot data
   * - ``rx_axis_tkeep_i``
     - 64
     - in
     - Byte keep, a prefix of whole slots, or all zeros on an abort beat
   * - ``rx_axis_tuser_i``
     - 5
     - in
     - Start mark per slot (bits 3 to 0) and abort (bit 4)
   * - ``rx_axis_tlast_i``
     - 1
     - in
     - The last kept slot ends a message
   * - ``rx_axis_tvalid_i``, ``rx_axis_tready_o``
     - 1
     - 
     - Handshake
   * - ``link_up_i``
     - 1
     - in
     - High while the transport delivers messages exactly once and in order
       (``link_up_o`` of ``pyl_link``)
   * - ``paddr_i``
     - 12
     - in
     - APB4 address, byte address of a 32-bit register
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - 1
     - in
     - APB4 control
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - 32, 4, 3
     - in
     - APB4 write data, strobes and protection (``pprot_i`` is ignored)
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - 32, 1, 1
     - out
     - APB4 read data and response
   * - ``irq_o``
     - 1
     - out
     - Level interrupt (section 10.3)

In reset every valid and ready output, ``pready_o`` and ``irq_o`` are low. No
port accepts a transfer while the logic behind it is in reset. Every ready is
driven from a register that is low in reset, so a ready rises at the first
clock edge after reset ends at the earliest, and a transfer offered in the
first cycle after reset is accepted from the second cycle on.

3 Transactions
==============

3.1 Crossing whole
------------------

Every AXI4 transaction crosses whole. Its ``AxADDR``, ``AxLEN``, ``AxSIZE``,
``AxBURST``, ``AxCACHE``, ``AxPROT``, ``AxQOS`` and ``AxUSER`` arrive unchanged
at the far manager port, which issues exactly one AW or AR for it. Narrow,
WRAP, FIXED and Non-modifiable transactions therefore reach the far subordinate
as the requesting manager issued them.

The one exception is an INCR burst of more than 16 beats. The requester splits
it into transactions of 16 beats, the last one taking the rest. Transaction k
of the burst has ``AxLEN`` = min(16, N - 16k) - 1 for a burst of N beats, the
burst's own address for k = 0, and otherwise the burst's address aligned down
to ``AxSIZE`` plus 16k times 2^``AxSIZE``. AXI4 allows this split for every
memory type, and no part crosses a 4 KB boundary because the burst does not.

Exclusive accesses are accepted and carried as normal accesses. The requester
answers them as a subordinate without an exclusive monitor answers them, with
``OKAY`` and never ``EXOKAY``, and the far manager port issues them with
``AxLOCK`` 0.

3.2 Beat containers and chunks
------------------------------

Data travels in chunks of at most eight slots (128 bytes), one chunk a message.
Each beat contributes its container: the 2^``AxSIZE`` bytes of the data bus
starting at the beat's address aligned down to ``AxSIZE`` (modulo 64). A
container of 16 bytes or more fills 2^``AxSIZE`` / 16 whole slots. A narrow
container (1 to 8 bytes) takes one slot, with its bytes at bytes 0 upward of
the slot and the rest of the slot zero. A chunk therefore holds the beats
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - ``AxSIZE``
     - Slots per beat
     - Beats per chunk
   * - 0 to 4 (1 to 16 bytes)
     - 1
     - 8
   * - 5 (32 bytes)
     - 2
     - 4
   * - 6 (64 bytes)
     - 4
     - 2

A write transaction of B beats is carried in ceil(B / beats per chunk) chunks,
and chunk c holds beats c times beats-per-chunk upward. A 16-beat write of
64-byte beats takes eight messages, and a one-beat 4-byte write takes one
message of two slots.

Beat n of a transaction has its address from the AMBA AXI4 rules: for INCR the
first beat is at the transaction's address and beat n at the aligned address
plus n times 2^``AxSIZE``, for WRAP the addresses wrap at the boundary of
``AxLEN`` + 1 times 2^``AxSIZE`` bytes, and for FIXED every beat is at the
transaction's address. The far manager port places each container on the byte
lanes of its beat's address, so the lanes match those of the requesting
manager's beat.

The strobe slot is a 128-bit mask in which bit i covers byte i of the chunk's
data slots (byte i mod 16 of data slot i / 16). A write chunk carries one strobe
slot, placed right after the header, when any container byte of the chunk has
its strobe clear. Without a strobe slot every container byte of the chunk is
written. Padding bytes of narrow slots have mask bits 0 and do not call for a
strobe slot. Strobes outside a beat's container are not carried, because AMBA
AXI4 allows no strobe outside the lanes of the beat.

Read data returns in completions of at most eight slots with the same
containers. A completion holds consecutive beats of one transaction, starting
at any beat, so the far completer can close a completion early when the far
fabric interleaves read data of other IDs (section 7.4).

Narrow beats take a whole slot, rather than packing several into one slot, so
that every chunk starts and ends on a slot boundary. The requester can then
store completion data at four slots a cycle into a buffer without byte
masks, whatever the beat size.

3.3 Posted and non-posted writes
--------------------------------

A write burst is posted when its ``AWCACHE[0]`` (bufferable) is set and no
non-posted write of the same ``AWID`` is outstanding at the requester. The
requester answers a posted burst with ``BRESP`` ``OKAY`` once the last chunk of
its last transaction is in the transmit P queue. Every other write burst is
non-posted: each of its transactions carries a tag, and its ``BRESP`` is the
worst response of its transactions, in the order ``DECERR``, ``SLVERR``,
``OKAY``. It is returned once every transaction of the burst has
completed or timed out. The choice is made once per burst at its AW handshake and keeps the
write responses of one ID in order. The requester follows up to eight IDs
with non-posted writes outstanding, and an AW that would need a ninth waits.
Reads are non-posted.

4 Messages
==========

4.1 Slot stream
---------------

Both slot streams follow the Poissy-LL Interface Specification, section 3. A
message is 1 to 16 consecutive slots. Bits 3 to 0 of byte 0 of its first slot
hold its length in slots minus one, and bits 7 to 4 its type. ``tx_axis``
packs messages densely: a beat can hold the end of one message and the start
of the next, and the transmitter keeps ``tx_axis_tvalid_o`` and the beat
stable until ``tx_axis_tready_i``.

4.2 Message types
-----------------

The message types are listed below. Bits 3 and 2 of the type are the class.

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 64

   * - Type
     - Name
     - Class
     - Slots
   * - 0x0
     - ``P_WR``
     - P
     - Posted write, first chunk with the request: 1 header, 0 or 1 strobe,
       1 to 8 data
   * - 0x1
     - ``P_DATA``
     - P
     - Posted write, further chunk: 1 header, 0 or 1 strobe, 1 to 8 data
   * - 0x4
     - ``NP_WR``
     - NP
     - Non-posted write, first chunk with the request: as ``P_WR``
   * - 0x5
     - ``NP_DATA``
     - NP
     - Non-posted write, further chunk: as ``P_DATA``
   * - 0x6
     - ``NP_RD``
     - NP
     - Read request: 1 header
   * - 0x8
     - ``CPL_WR``
     - CPL
     - Write completion: 1 header
   * - 0x9
     - ``CPL_RD``
     - CPL
     - Read completion: 1 header, 1 to 8 data
   * - 0xC
     - ``INIT``
     - control
     - Init: 1 header
   * - 0xD
     - ``CREDIT``
     - control
     - Credit update: 1 header

4.3 Header fields
-----------------

Bits 47 to 0 of the header slot are common to every request, data and
completion message, as listed below. Fields that a type does not use are 0.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``LEN``
     - Message length in slots minus one
   * - 7:4
     - ``TYPE``
     - Message type (section 4.2)
   * - 15:8
     - ``TAG``
     - Tag of a non-posted transaction, 0 to 63. Posted writes carry 0
   * - 31:16
     - ``ID``
     - Original ``AxID`` of the request
   * - 35:32
     - ``BEAT``
     - Index of the first beat of the chunk within its transaction
   * - 40:36
     - ``NBEATS``
     - Beats in the chunk, 1 to 8
   * - 41
     - ``LAST``
     - The chunk holds the last beat of its transaction
   * - 42
     - ``STRB``
     - A strobe slot follows the header
   * - 43
     - ``RELAXED``
     - Relaxed ordering, from ``AxUSER[0]`` of the request
   * - 47:44
     - ``QOS``
     - ``AxQOS`` of the request

``P_WR``, ``NP_WR`` and ``NP_RD`` carry the request in bits 127 to 48, as
listed below. ``P_DATA`` and ``NP_DATA`` carry 0 there. ``NP_RD`` has
``BEAT``, ``NBEATS``, ``LAST`` and ``STRB`` at 0.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 51:48
     - ``AXLEN``
     - Beats of the transaction minus one, 0 to 15
   * - 54:52
     - ``SIZE``
     - ``AxSIZE``, 0 to 6
   * - 56:55
     - ``BURST``
     - ``AxBURST``, 0 to 2
   * - 60:57
     - ``CACHE``
     - ``AxCACHE``
   * - 63:61
     - ``PROT``
     - ``AxPROT``
   * - 127:64
     - ``ADDR``
     - ``AxADDR`` of the transaction, zero-extended

``CPL_WR`` and ``CPL_RD`` carry the response in bits 95 to 64: two bits per
beat of the chunk, beat j of the chunk in bits 65+2j to 64+2j (``CPL_WR`` uses
bits 65:64 only). ``TAG``, ``ID`` and ``RELAXED`` are those of the request,
and ``QOS`` is 0.
``CPL_WR`` has ``BEAT`` 0, ``NBEATS`` 0 and ``LAST`` 1.

``INIT`` carries the credits that the sender's receive queues grant, which are
their capacities unless work of an ended session still waits in them (section
8.3), the P header credits held back for that work, and the reply bit, as
listed below. Every init of one attempt carries
the grants of the attempt's first init.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 8
     - ``REPLY``
     - The init answers an init of the peer (section 8)
   * - 23:16
     - ``P_HDR``
     - P header credits (messages)
   * - 39:24
     - ``P_DATA``
     - P data credits (slots)
   * - 47:40
     - ``NP_HDR``
     - NP header credits
   * - 63:48
     - ``NP_DATA``
     - NP data credits
   * - 71:64
     - ``P_HELD``
     - P header credits held back for posted work of an ended session (the P
       header capacity minus ``P_HDR``)

``CREDIT`` carries running counts, modulo 4,096, of the credits freed by the
sender's receive queues since the first init of the sender's current attempt:
``P_HDR`` in bits 27:16, ``P_DATA`` in bits 43:32, ``NP_HDR`` in bits 59:48
and ``NP_DATA`` in bits 75:64.

4.4 Malformed messages
----------------------

The receiver drops a message and counts it as ``MALFORMED`` when its type is
not in section 4.2, when ``LEN`` is not 0 for ``NP_RD``, ``CPL_WR``, ``INIT``
or ``CREDIT``, when ``LEN`` is 0 for a write or ``CPL_RD`` message, when a
request has ``SIZE`` above 6 or ``BURST`` 3, and when a ``P_DATA`` or
``NP_DATA`` message does not continue the write in progress of its class (no
write in progress, another tag, or a ``BEAT`` that is not the next one), and
when a start mark arrives before the message in progress has all its slots. A
``P_WR``, ``NP_WR`` or ``NP_RD`` that arrives while a write of its class is
incomplete ends that write, which is dropped and counted as ``MALFORMED`` too.
Slots with no start mark outside a message are ignored without a count. A
completion whose fields do not match its outstanding request is dropped and
counted as ``UNEXPECTED`` (section 9).

5 Ordering
==========

5.1 Rules
---------

The table below states which later message may pass an earlier one in the same
direction. "No" is enforced wherever the message waits. "Yes" means the design
lets it pass when the earlier one is blocked.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Later \\ earlier
     - P
     - NP
     - CPL
   * - P
     - No
     - Yes
     - Yes
   * - NP
     - No, unless relaxed
     - No (kept in order)
     - Free
   * - CPL
     - No, unless relaxed
     - Yes
     - Free between IDs, in order within one ID

5.2 Where each rule is enforced
-------------------------------

The rules are enforced at four places, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Place
     - Rule
   * - Transmitter
     - P, NP and CPL queues are each in order. Every NP and CPL entry is
       stamped with the number of P messages queued before it and leaves only
       after those have left, unless relaxed. Stamps are counts modulo 2^16,
       and an entry that reaches the head of its queue while fewer than 2^15
       P messages have started since it was queued is judged correctly. A P
       message dropped from the queue at a session end counts as left. A P
       message leaves whenever it has credit, whatever waits in the NP queue,
       and a CPL never waits for an NP
   * - Receiver
     - P and NP receive queues are each in order. Every NP and CPL message is
       stamped with the number of complete posted transactions that arrived
       before it
   * - Completer (manager port)
     - P transactions are issued in arrival order. An NP transaction is
       issued only after every posted transaction that arrived before it has
       its ``BRESP``, unless relaxed. Every write, posted or not, is issued
       with ``AWID`` 0, so write responses return in issue order and the far
       fabric keeps every write in issue order at each subordinate. Reads keep
       their original ``ARID``
   * - Requester (subordinate port)
     - A completion is returned on R or B only after every posted transaction
       that arrived at this end before the completion has its ``BRESP`` at
       this end's manager port, unless relaxed. R beats are returned in the
       order their completions arrive, which keeps each ID in order and
       interleaves IDs only at completion boundaries. A completion that
       arrives before that of an earlier transaction of its ID and direction
       is held until every completion of the earlier one has arrived or it
       has timed out. B responses are returned in AW order per ID

A separate ``AWID`` for non-posted writes would let a device write overtake a
bufferable write of the same original ID that sits in a far write buffer,
which AMBA AXI4 forbids, so every write shares one ``AWID``.

The posted-write wait at the requester covers a producer and consumer on
different dies. A manager on die B writes data to memory on die A (posted) and
then sets a flag in its own memory. A manager on die A reads the flag over the
link and then reads the data locally. The flag's completion leaves die B after
the posted write, but on die A the write may still sit in the receive queue or
the fabric when the completion arrives. The requester therefore holds the
completion until the write has its ``BRESP`` at die A's manager port, so the
local read sees the new data.

6 Flow control
==============

6.1 Credits
-----------

The receiver holds a P queue and an NP queue, each with header entries and
data slots. A message takes one header credit and one data credit for each
slot after its header (strobe and data slots). A transmitter sends a P or NP
message only when the peer's credits of that class cover its header and every
slot. Completions, init and credit updates need no credit.

A transmitter's credits start at the grants of the peer's init and grow by the
running counts of the peer's credit updates. The available credit of a kind is
the grant plus the last running count received minus the credits consumed
since the peer's first init of the session, modulo 4,096. The receiver's
running counts start at 0 when it sends the first init of an attempt. Room
that the init withheld for work of an ended session (section 8.3) comes back
in the same counts as that work leaves, so the available credit can exceed the
grant, though never the peer's capacity. An answer sent after the end's own
init repeats that init's grants and keeps the counts, so the peer gets the
same credits whether it takes the answer or ignores it.

6.2 Credit updates
------------------

Credits are freed when the completer takes a message out of a receive queue:
the header credit with the message's last slot, and each data credit with its
slot.

A P or NP message that the receiver drops while the session is up (sections
4.4 and 9) frees, when it is dropped, the one header credit and ``LEN`` data
credits that its sender used for it, however much of it had arrived. A message
that found no room in its queue (a credit overdraw, section 7.3) frees none,
and neither does a message whose type is not in section 4.2. Messages dropped
outside a session free nothing, and the room of work dropped at a session end
returns through the grant of the next init and the counts that follow it
(sections 6.1 and 8.3).

A credit update is queued at once when the freed and not yet reported
credits of any kind reach a quarter of that kind's capacity, and otherwise
``CREDIT_BOUND`` (16) cycles after the first freeing not yet reported. A
queued update is the next message to start at ``tx_axis`` (section 7.2). An
update is never sent while nothing was freed since the last one, so an idle
pair of layers sends no message. The first slot of an update starts at
``tx_axis`` at most 24 cycles after the freeing it reports while
``tx_axis_tready_i`` is high.

6.3 Tags and completion buffer
------------------------------

The requester has 64 tags and a completion buffer of 512 slots (8 KB). It
accepts an AR when one of its four AR entries is free, so an AR never waits
for room. Before it sends each read transaction (at most 16 beats) it reserves
a tag and one slot per slot of read data (section 3.2) in the completion
buffer, so a 256-beat read needs room for 16 beats at a time. Room is
reserved in sending order from a ring and freed as the R beats leave, so a
read whose completion is slow holds back the reuse of room behind it but never
blocks its own completion. Every non-posted write transaction also reserves a
tag before it is sent.

Because room is reserved before a read is sent, the receive path always has
room for a completion, and ``rx_axis_tready_o`` never drops for lack of space
when the peer respects the credits. It is low only while the parser still
holds message starts of a beat, and in the cycle after a beat that gave the
requester more than one read completion beat at once. A stream of 9-slot
completions at four slots a cycle never needs the second case.

In each cycle the parser takes the tail of the open message, one start in
stream order, and, ahead of that start, the first ``CPL_RD`` and the first
``CPL_WR`` still held that pass the checks of section 4.4 while the session
is up. The start in stream order is taken only when every start before it is
taken in an earlier cycle or the same one. A completion that is not relaxed
waits behind a posted write of its beat that passes those checks, unless that
write is the start taken in order in the same cycle, and no completion is taken
ahead of an init. A completion
is therefore passed to the requester in the cycle its last receive beat is
taken, unless a completion of the same stream or, when it is not relaxed, a
posted write lies ahead of it in that beat. The stamp of a relaxed completion
taken ahead of a posted write that ends its transaction counts that write,
also when the write is then dropped as malformed or as an overdraw. The
requester does not read the stamp of a relaxed completion.

7 Units and timing
==================

7.1 Requester
-------------

``pyl_tl_req`` takes AW, W and AR at one beat a cycle each, write data before,
with or after its address as AMBA AXI4 allows. No ready of the port depends
combinationally on a valid. It splits long INCR bursts, chunks write data,
chooses posted or non-posted, takes tags and room, queues messages in the
transmit P and NP queues, stores completion data and returns B and R.

7.2 Transmitter
---------------

``pyl_tl_tx`` holds the P, NP and CPL queues and their data, the peer's credit
counters and the init and credit-update messages. Its arbiter starts control
messages first, then takes round robin over the classes whose head message
has its first beat in its queue, has credit (P and NP), and has its stamp
satisfied (NP and CPL). A message once started runs to its last slot, which
the queue can promise because the later beats of a message arrive on
consecutive cycles (section 14.1). The formatter packs
messages densely, at least one message start a cycle and up to four slots a
cycle, so with ``tx_axis`` always ready a stream of 9-slot posted writes leaves
with no idle slot between messages. Requests, completions and credit updates
leave only while the session is up, and init only when the receiver asks for
it.

7.3 Receiver
------------

``pyl_tl_rx`` parses the receive slot stream at four slots a cycle, keeps the
session state, holds the P and NP receive queues, passes completions to the
requester, the peer's capacities and credit counts to the transmitter, and
this end's freed credits to the transmitter. A P or NP message enters its
queue only whole, and the completer sees a write only once every chunk of its
transaction is in the queue. A message that arrives when its queue has no
room for it is a credit overdraw by the peer: it is dropped, counted as
``OVERDRAW``, and raises ``PROTO_ERR``.

7.4 Completer
-------------

``pyl_tl_cpl`` issues one AW or AR per transaction with the fields it arrived
with, ``AWID`` 0 for every write and the original ``ARID`` for reads. It issues
a write's AW once every chunk of the transaction is in the receive queue, and
its W beats follow in order with the containers placed on their lanes and the
strobes of the strobe slot. It maps each B to the oldest outstanding write and
each R beat to the oldest outstanding read of its ``RID``, takes R interleaved
across IDs and builds completions into the transmit CPL queue, closing a
completion when it holds eight slots, at the transaction's last beat, or when
the next R beat belongs to another transaction. It holds ``RREADY`` and
``BREADY`` low only while the transmit CPL queue is full. It counts the
``BRESP`` of posted transactions for the posted-write waits (section 5.2), and
a posted transaction answered ``SLVERR`` or ``DECERR`` is counted as
``P_FAILED`` and raises its interrupt. At most 64 reads and 64 writes are
outstanding at the manager port.

7.5 Latency and throughput
--------------------------

The figures below hold with the session up, no wait of section 5.2 applying,
credits available and the other port ready. A slot counts as at ``rx_axis`` in
the cycle its beat is taken. The last figure leaves out the cycles in which
the completion's own channel (R or B) carries a beat or response other than
one of a later completion.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Path
     - Cycles, at most
   * - AR handshake, or the later of the AW handshake and the last W beat of
       the write's first chunk, to the first slot of its message at
       ``tx_axis``
     - 4
   * - Last slot of a request at ``rx_axis`` to ``AWVALID`` or ``ARVALID``
     - 4
   * - Last R beat of a chunk to the first slot of its completion at
       ``tx_axis``
     - 4
   * - Last slot of a completion at ``rx_axis`` to its first ``RVALID`` or
       ``BVALID``
     - 4

The requester holds at most two W beats ahead of their AW, so the data of a
write is present at its AW handshake only when its first chunk has one or two
beats. Reads are issued at one AR a cycle and R is taken at one beat a cycle. Over two
``pyl_link`` instances at x8 with the 200 ns round trip, a one-way stream of
128-byte posted writes, and separately of 128-byte reads, carries at least 45
bytes a cycle. That is 85% of the 53.3 bytes a cycle that eight data slots in
nine allow at the link's 3.75 slots a cycle.

8 Sessions
==========

8.1 Init handshake
------------------

A session starts when an end with ``link_up_i`` high has sent an init and
received one from the peer. Each end keeps two flags for the current attempt:
``INIT_SENT`` and ``INIT_RECEIVED``. The session is up while both are set.
An init with ``REPLY`` 0 opens an attempt and asks for an answer, and every
such init is answered with an init with ``REPLY`` 1, also by an end that has
already sent its own. An init with ``REPLY`` 1 is never answered. The rules
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Action
   * - Reset of this end
     - Both flags clear. For ``QUIET_CYCLES`` (1,024) cycles after the reset
       every received message is dropped and nothing is sent, then a new
       attempt starts
   * - Rise of ``link_up_i`` while ``CTRL.ENABLE`` is set
     - New attempt with both flags clear
   * - ``CTRL.ENABLE`` set
     - Both flags clear. For ``QUIET_CYCLES`` cycles every received message
       is dropped and nothing is sent, as after a reset, then a new attempt
       starts. Setting it again within the quiet time restarts the count
   * - New attempt, ``link_up_i`` high and ``CTRL.ENABLE`` set
     - Send init with ``REPLY`` equal to ``INIT_RECEIVED``, set ``INIT_SENT``
   * - Init received with ``REPLY`` 0 while the session is down
     - Set ``INIT_RECEIVED``. If ``INIT_SENT`` is already set, answer with an
       init with ``REPLY`` 1. The peer's requests are taken from then on, but
       this end sends nothing of the session before the answer, and
       ``STATUS.SESSION_UP`` rises once the answer is sent
   * - Init received with ``REPLY`` 0 while the session is up
     - The peer restarted. End the session and start a new attempt with
       ``INIT_RECEIVED`` set, so the init that follows is the answer
   * - Init received with ``REPLY`` 1 while the session is down
     - Set ``INIT_RECEIVED``
   * - Init received with ``REPLY`` 1 while the session is up
     - Ignored
   * - Fall of ``link_up_i``
     - End the session, clear both flags, send nothing until a new attempt
   * - ``CTRL.ENABLE`` cleared
     - End the session, clear both flags, send nothing until
       ``CTRL.ENABLE`` is set. Every init received while it is clear is
       dropped

When both ends start together, both send init with ``REPLY`` 0, each answers
the other's, goes up, and ignores the answer that follows. When one end
restarts, the other sees its init while up, ends its own session and answers.
An end reset just after it received the peer's init loses that init, sends
its own, and is answered, so neither end waits for an init that is never
sent.

An init is sent or answered at once, without waiting for the old session's
work to drain (section 8.3). The quiet time after a reset therefore outlasts
any answer to an init that the end sent before the reset: that answer leaves
the peer within a few cycles and crosses the transport within a round trip,
so it arrives and is dropped during the quiet time. ``QUIET_CYCLES`` assumes
that a message sent before the reset and the answer to it both cross within
1,024 cycles in all, about 500 cycles each way while ``link_up_i`` is high,
which a Poissy-LL link at any width does unless it retrains. A reset
of the layer together with its link needs no quiet time, because the link's
restart loses every message in flight, but the layer keeps it anyway.

An end whose ``CTRL.ENABLE`` is cleared ends its session alone. The peer learns
of it only from the init that follows when ``CTRL.ENABLE`` is set again, and
its non-posted requests meanwhile get no completion until its completion timer
answers them. A peer that sent its init while this end was disabled waits for
it, and answers the init that this end sends when it is enabled, so neither
end needs to keep an init across ``CTRL.ENABLE``.

The quiet time that follows the setting of ``CTRL.ENABLE`` is needed when the
enable is cleared and set again within a round trip of an init of this end.
The peer may answer that init and open a session in which it sends requests.
Without the quiet time, this end would take the peer's own opening init into
its new attempt and come up, while the peer would take the init of the new
attempt as a restart and start another session. The two ends would then be in
different sessions, and a completion of the first could be matched to a reused
tag of the second. During the quiet time the answer and the requests of that
session are dropped, and the init that follows ends the peer's session. An init that was requested from the transmitter
before the enable was cleared can still be sent in the first cycles of the
quiet time, and it does not count as sent.

8.2 Session end
---------------

A session ends when ``link_up_i`` falls, when ``CTRL.ENABLE`` is cleared, when
this end is reset, and when the peer restarts (section 8.1). At a session end:

- every outstanding non-posted transaction of the requester is answered with
  ``SLVERR``, whose meaning is that the outcome is unknown, in request order
  per ID. A write burst whose data is still arriving is answered once its last
  W beat is taken;
- the transactions of a split non-posted burst that have not been sent by the
  session end are never sent, in this session or the next. They are answered
  with ``SLVERR`` with the rest of the burst (read data 0), and their W beats
  are taken and discarded. A request that was waiting to be sent at the
  session end counts as not sent. A burst none of whose transactions had
  taken a tag at the session end is not cut: it is carried if the session is
  up when it reaches the head of the requester, and answered locally
  otherwise (section 8.3);
- non-posted requests and completions in the transmit queues are dropped;
- posted writes in the transmit P queue are kept and sent in the next session,
  except the remaining chunks of a posted transaction whose first chunk has
  already been sent, which are dropped;
- posted transactions already whole in the receive P queue are still issued,
  and a partial one at its tail is dropped;
- non-posted messages in the receive NP queue are dropped, except the rest of
  a write that the completer has already started to issue;
- transactions already issued at the manager port are marked stale, their
  responses are taken from the fabric, as AMBA AXI4 requires, and discarded.
  So are the non-posted reads that the receiver had already handed to the
  completer, or was offering to it, at the session end: they are still issued,
  because the completer may have started them, and marked stale. A
  non-posted write whose first message the completer had not taken is
  dropped whole with the receive NP queue, so its W burst never starts;
- the peer's credits are cleared until its next init.

The P messages sent in the ended session whose header credits had not come
back are added to the ``P_LOST`` counter. Some of them may still be issued by
the peer, so the count is an upper bound on the posted writes lost in the
transport. The peer's receive P queue frees in order, so the header credits
returned in a session pay first for the ``P_HELD`` messages that the peer's
init held back, and only then for the session's own P messages.

8.3 Init after a session end
----------------------------

The init that follows a session end carries the credits that the receive
queues can grant at that moment, not their capacities: whole posted
transactions of the old session may still wait in the receive P queue, and
the write that the completer is issuing may still hold NP slots. Their credits
come back in the credit updates of the new session as they leave, counted from
0 at the init like every other freeing. No completion of the old session
follows the init, because the transmit CPL queue is emptied at the session end
and the responses of stale transactions are discarded. ``STATUS.DRAINING`` is
set from a session end while the receive queues still hold work of the old
session or a stale transaction is outstanding at the manager port.

While the session is down, new requests at the subordinate port are answered
with ``SLVERR`` (read data 0) and nothing is sent. A read is answered at once,
and a write right after the earlier writes of its ID (section 5.2). When one of
those is a posted burst whose last chunk still waits for room in the transmit P
queue, the write's last W beat is taken only once that chunk is queued,
possibly in the next session, and later writes of every ID wait behind it.
This cannot deadlock, because the chunk waits for nothing but the P queue. A
burst accepted while the session is down is answered locally even if the
session comes up before it reaches the head of the requester. A burst accepted
while it is up is carried if the session is still up, or up again, when the
burst reaches the head, and answered locally otherwise (section 8.2).

Requests and completions received while the session is down are dropped and
counted as ``NO_SESSION``, and so are their data chunks, which then continue
no write in progress but are not counted as ``MALFORMED``. A message malformed
in itself (section 4.4) is still counted as ``MALFORMED``. Credit updates
received while it is down are ignored.

8.4 Reset of one end alone
--------------------------

A reset of one end alone ends its session at once and, once its init arrives,
the session of the other end. The reset end loses everything it held. Its
subordinate port's outstanding transactions are gone, so the managers attached
to it must be reset with it, and the subordinates attached to its manager port
must be reset with it too, because AMBA AXI4 does not allow one side of a port
to be reset with transactions outstanding. The other end answers its own
outstanding non-posted transactions with ``SLVERR`` and discards their late
responses, so a tag reused after the reset is never matched to an old
completion.

The peer sees ``CTRL.ENABLE`` cleared and set again as it sees a reset of this
end. The same quiet time follows, and the peer's session ends at the init sent
after it. This end keeps its ports and the work of the old session, which is
ended as in section 8.2.

9 Errors
========

Every error case and its answer are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Answer
   * - Request while the session is down
     - ``SLVERR``, nothing sent, ``SLVERR`` counted. A write is answered
       after the earlier writes of its ID (section 8.3)
   * - Session end with non-posted transactions outstanding
     - Each answered ``SLVERR``. Read beats not yet returned carry ``SLVERR``
       and data 0, with ``RLAST`` on the burst's last beat
   * - Completion later than ``CPL_TIMEOUT``
     - The transaction is answered ``SLVERR`` (``TIMEOUT`` counted). A
       completion held behind it (section 5.2) is returned after that
       ``SLVERR``, up to 2 x ``CPL_TIMEOUT`` + 16 cycles after its request.
       Its tag stays retired until the late completion's last chunk arrives and is
       dropped, or the session ends. A tag whose last chunk arrived before the
       timeout, with an earlier chunk missing, stays retired until the session
       ends
   * - Completion with a tag neither outstanding nor retired, of the wrong
       type, or with beats outside the transaction
     - Dropped, ``UNEXPECTED`` counted, ``PROTO_ERR`` raised
   * - Far subordinate answers ``SLVERR`` or ``DECERR``
     - Carried in the completion and returned to the requesting manager.
       For a posted write, counted as ``P_FAILED`` at the far end with its
       interrupt
   * - Abort beat on ``rx_axis``
     - The message in progress is dropped and counted as ``ABORTED``. An
       abort beat between messages is ignored
   * - Malformed or unknown message
     - Dropped, ``MALFORMED`` counted, ``PROTO_ERR`` raised
   * - Credit overdraw by the peer
     - Message dropped, ``OVERDRAW`` counted, ``PROTO_ERR`` raised
   * - Request or completion outside a session
     - Dropped, ``NO_SESSION`` counted

A late completion of a retired tag, with its fields matching the retired
transaction, is dropped without a count. The completion timer is off while
``CPL_TIMEOUT`` is 0. Otherwise a non-posted
transaction whose last completion has not arrived is answered with ``SLVERR``
no earlier than ``CPL_TIMEOUT`` cycles and no later than 2 x ``CPL_TIMEOUT`` +
16 cycles after its request message was queued. The answers keep the order of
section 5.2 within each ID. A read answered partly before the timeout returns
its remaining beats with ``SLVERR``.

10 Registers
============

10.1 Access
-----------

Registers are 32 bits at word addresses. ``pready_o`` is high in the first
access phase of every transfer, so an access has no wait state, except a
transfer whose setup phase fell in reset, which has one. ``pstrb_i`` selects
the bytes written. A read or write of an unmapped address, and a write to a
read-only register, completes with ``pslverr_o`` set and changes nothing.
Reserved bits read as 0 and ignore writes. A counter written in the cycle it
increments takes the written value plus that cycle's increment. Counters wrap
at 2^32.

10.2 Map
--------

The registers are listed below. Reset values are hexadecimal.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 504C5401
     - Block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 00000001
     - [0] ENABLE (clearing it ends the session, setting it starts the quiet
       time of section 8.1 and then a new attempt)
   * - 0x008
     - STATUS
     - RO
     - 00000000
     - [0] LINK_UP, [1] SESSION_UP, [2] INIT_SENT, [3] INIT_RECEIVED,
       [4] DRAINING, [15:8] TAGS_USED (tags outstanding or retired),
       [23:16] MGR_OUTSTANDING (transactions issued at the manager port
       without their response, stale ones included)
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 00000000
     - One bit per source of section 10.3
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 00000000
     - One bit per source of section 10.3
   * - 0x014
     - CPL_TIMEOUT
     - RW
     - 00100000
     - [23:0] completion timeout in cycles, 0 turns the timer off
   * - 0x100 to 0x148
     - Counters
     - RW
     - 00000000
     - Section 10.4

``STATUS`` is a snapshot one cycle old.

10.3 Interrupts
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
     - SESSION_UP
     - A session started
   * - 1
     - SESSION_END
     - A session ended
   * - 2
     - TIMEOUT
     - A completion timed out
   * - 3
     - P_FAILED
     - A posted write was answered ``SLVERR`` or ``DECERR`` at the manager port
   * - 4
     - PROTO_ERR
     - ``MALFORMED``, ``OVERDRAW`` or ``UNEXPECTED``
   * - 5
     - P_LOST
     - Posted messages were unconfirmed at a session end

10.4 Counters
-------------

Counter k is at offset 0x100 + 4k and counts the event below, once per cycle
in which the event occurs (``CPL_RECEIVED`` and ``P_LOST`` add their counts).

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - k
     - Counter
     - Event
   * - 0
     - P_SENT
     - P message started at ``tx_axis``
   * - 1
     - NP_SENT
     - NP message started at ``tx_axis``
   * - 2
     - CPL_SENT
     - Completion started at ``tx_axis``
   * - 3
     - P_RECEIVED
     - P message taken into the receive queue
   * - 4
     - NP_RECEIVED
     - NP message taken into the receive queue
   * - 5
     - CPL_RECEIVED
     - Completion passed to the requester, up to one read and one write
       completion a cycle
   * - 6
     - TXN_DONE
     - B handshake, or R handshake with ``RLAST``, at the subordinate port
   * - 7
     - SLVERR
     - B or R beat with ``SLVERR`` at the subordinate port
   * - 8
     - DECERR
     - B or R beat with ``DECERR`` at the subordinate port
   * - 9
     - TIMEOUT
     - Completion timeout
   * - 10
     - UNEXPECTED
     - Completion dropped (section 9)
   * - 11
     - NO_SESSION
     - Request or completion received outside a session
   * - 12
     - ABORTED
     - Message cut by an abort beat
   * - 13
     - MALFORMED
     - Malformed message dropped
   * - 14
     - P_FAILED
     - Posted transaction answered ``SLVERR`` or ``DECERR`` at the manager port
   * - 15
     - P_LOST
     - P messages without returned credit at a session end (adds the count)
   * - 16
     - OVERDRAW
     - Message dropped for a credit overdraw
   * - 17
     - SESSION_START
     - Session up
   * - 18
     - SESSION_END
     - Session ended

11 Requests that meet
=====================

The outcomes where two requests meet on one resource are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Meeting
     - Outcome
   * - AW and AR in the same cycle
     - Both are accepted. AMBA AXI4 orders no read against a write, and the
       order of their messages is free
   * - Two reads of one ID
     - Sent in order, issued in order with their ``ARID``, answered in order
   * - Reads of different IDs
     - Order free. R interleaves across IDs at completion boundaries
   * - Posted then non-posted write of one ID
     - The non-posted write is sent after the posted one's last chunk. Its
       ``BRESP`` follows the posted one's
   * - Non-posted then bufferable write of one ID
     - The bufferable write is non-posted (section 3.3), so B stays in order
   * - Last free tag or completion room wanted by a read and a non-posted
       write
     - Order free. The other waits, and nothing else is blocked
   * - P and NP both ready at the arbiter, NP without credit
     - P leaves. An NP never blocks a P
   * - CPL behind an NP waiting for credit
     - The CPL leaves. It waits only for earlier P messages
   * - A credit update and a request ready in one cycle
     - The update starts first
   * - A late completion for a timed-out tag and a new request wanting
       that tag
     - The tag stays retired until the late completion's last chunk has been
       dropped, so the new request takes another tag or waits
   * - Session end during a write burst's data
     - The burst's remaining W beats are taken. A non-posted burst is
       answered ``SLVERR`` after its last beat. A posted burst is answered
       ``OKAY`` and its chunks not yet sent are kept for the next session,
       unless its first chunk was already sent
   * - Session end with a completion half returned on R
     - The remaining beats carry ``SLVERR``
   * - Init of the peer while this end's own init is already sent
     - ``INIT_RECEIVED`` is set and the peer's init is answered, so both
       ends come up whichever sent first
   * - An APB write to ``CTRL`` and a session event in one cycle
     - Both take effect. The counter and interrupt rules of section 10 apply

12 Buffer sizes
===============

Every buffer is sized from the round-trip budget of the Poissy-LL
requirements: 200 ns or 67 cycles over the channel, and the link's latency
bound of 24 cycles each way, so one way through the link takes at most 57
cycles. A credit for a P message comes back after the transmitter's 4 cycles,
57 through the link, 4 in the receiver, up to 4 until the completer takes the
message, up to 24 until the update starts, and 57 back: about 150 cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Buffer
     - Size
     - Derivation
   * - Receive P queue
     - 64 headers, 512 slots
     - A stream of 128-byte posted writes at 45 bytes a cycle consumes 3.2
       slots and 0.35 headers a cycle, or 480 slots and 53 headers in 150
       cycles
   * - Receive NP queue
     - 64 headers, 128 slots
     - 128-byte reads at 45 bytes a cycle need 0.35 read requests a cycle, 53
       in 150 cycles. The data slots hold one whole 16-beat write (64 data
       slots and 8 strobe slots) with room for a second to arrive
   * - Completion buffer
     - 512 slots, 64 tags
     - A read's room comes back after about 140 cycles plus the far fabric's
       latency: 4 + 57 + 4 + 4 in the request direction, 4 + 57 + 4 on the way
       back. At 45 bytes a cycle that is 6.3 KB, or 400 slots and 50 reads of
       128 bytes
   * - AR entries
     - 4
     - Cover the cycles from an AR handshake to its tag and room, so AR is
       taken at one a cycle while tags and room last
   * - Transmit P, NP and CPL queues
     - 16 headers and 128 data slots each
     - Hold a whole 16-beat write (72 slots) while the next one arrives, and
       cover the arbiter's turn of the other classes

Buffers over 4,096 bits sit in the RAM wrappers and map to the ASAP7 macros.

13 Clock gating and reset
=========================

Each unit runs on its own gated clock. ``pyl_tl`` enables a unit while its
``busy_o`` is high or while a wake term is high: the port valids and the
upstream unit valids that reach it, a session end, and for the receiver a
change of ``link_up_i`` or ``CTRL.ENABLE``. The transmitter also stays
enabled from the peer's init until the session starts while freed credit is
unreported, because that credit is due in an update from the session start
(section 6.2). The registers are enabled by an
APB selection or any counter event. When traffic stops, each end sends at most
one more message, the credit update for its last freeing (section 6.2), and
then nothing. Every unit but the registers is clock-gated within 16 cycles of
the latest of the last response at either AXI4 port, the last message
received and the start of that credit update, so the link below can enter
standby. The update can start up to 24 cycles after the last freeing, which
can come after the last response when the far memory answers quickly.

14 Internal interfaces
======================

14.1 Conventions
----------------

The units are wired by name in ``pyl_tl`` and share the types of
``pyl_tl_pkg``. Every stream between units is a valid and ready handshake.
Valid, once high, stays high with stable data until ready. Every output of a
unit is driven from the unit's own registers, never combinationally from a
unit input, so a ready never depends on the valid it answers. A unit keeps
``busy_o`` high whenever a clock edge could change its state with its inputs
at rest, while it holds an output valid, and in the cycle after it raised an
event or a pulse, so that the pulse returns to 0. Counter events are high for
exactly one cycle per event.

Messages between units travel as ``msg_beat_t``, one message per beat. The
beat with ``sop`` carries the header slot in ``hdr`` and up to four of the
slots after it in ``slots``. Every later beat carries up to four slots. The
slots are a prefix of ``count`` (0 to 4, and at least 1 on a beat without
``sop``), and ``eop`` marks the beat that ends the message. Every beat but the
last is full, so a message of n slots takes max(1, ceil((n - 1) / 4)) beats. A one-slot message
is one beat with ``sop``, ``eop`` and ``count`` 0, and a 9-slot message takes
two beats, so every stream between units carries 128-byte chunks at one chunk
in two cycles, above the link's rate. The beats of one message are offered on
consecutive cycles, with valid high from the ``sop`` beat to the ``eop`` beat. The ``stamp`` is set on the ``sop`` beat
of NP messages to the completer and of completions to the requester.
``abort`` is set only on an ``eop`` beat of the read completion stream to the
requester, and tells it to discard the message. A message that a unit has
started on a stream is always finished, also after a session end, and the
receiving unit drops what section 8.2 drops.

Completions reach the requester on two streams, ``rd_cpl`` for ``CPL_RD``
and ``wr_cpl`` for ``CPL_WR``, so that a read and a write completion of one
receive beat are passed in the same cycle. A write completion is one beat. The
read completion stream differs from the others in two ways. Its beats are
offered as their slots arrive at ``rx_axis``, and the ``sop`` beat of a
completion of 6 to 8 slots ends with the receive beat after which the rest of
the completion fits in one beat, so the completion's last receive beat gives
the requester a single beat. Such a completion still takes two beats.

14.2 Unit connections
---------------------

The connections between the units are listed below, in the direction of the
data.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - From
     - To
     - Content
   * - ``pyl_tl_req``
     - ``pyl_tl_tx``
     - ``p_*`` and ``np_*``: whole messages for the P and NP queues. The
       messages of one transaction are consecutive in their class. A message
       counts as queued when its first beat is accepted
   * - ``pyl_tl_cpl``
     - ``pyl_tl_tx``
     - ``cpl_*``: completion messages for the CPL queue
   * - ``pyl_tl_rx``
     - ``pyl_tl_req``
     - ``rd_cpl_*`` and ``wr_cpl_*``: read and write completions with their
       stamp. The requester keeps both readies high out of reset and takes a
       beat of each stream every cycle
   * - ``pyl_tl_rx``
     - ``pyl_tl_cpl``
     - ``p_*`` and ``np_*``: messages read out of the receive queues, with
       the stamp on NP. A write is offered only once every chunk of its
       transaction is in the queue. Taking a slot frees its credit
   * - ``pyl_tl_cpl``
     - ``pyl_tl_req``
     - ``p_done``: running count modulo 2^16 of posted transactions that have
       their ``BRESP`` at the manager port. A stamp s is satisfied when
       ``p_done`` - s, modulo 2^16, is below 2^15
   * - ``pyl_tl_cpl``
     - ``pyl_tl_rx``
     - ``mgr_idle``: nothing is outstanding at the manager port and no write
       is in progress
   * - ``pyl_tl_rx``
     - ``pyl_tl_req``, ``pyl_tl_tx``, ``pyl_tl_cpl``
     - ``session_up`` (level) and ``session_end`` (one-cycle pulse)
   * - ``pyl_tl_rx``
     - ``pyl_tl_tx``
     - ``init_send`` (pulse) with ``init_reply`` and ``init_cap`` (the
       credits granted), answered by ``init_sent`` (pulse, the init's slot
       accepted at ``tx_axis``). ``peer_cap`` with a
       valid pulse when the peer's init arrives, ``peer_freed`` with a valid
       pulse when a credit update arrives, and ``own_freed`` (this end's
       running freed counts) with a valid pulse when they change
   * - ``pyl_tl_regs``
     - every unit
     - ``tl_cfg_t``: ``enable`` and ``cpl_timeout``
   * - every unit
     - ``pyl_tl_regs``
     - Counter events and status (``tl_events_t``, ``tl_status_t``)
