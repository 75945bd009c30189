.. =============================================================================
.. verification_plan.rst : Poissy-LL verification plan and known issues
.. =============================================================================

==============================
Poissy-LL Verification Plan
==============================

1 Approach
==========

The design is verified in Verilator with module-based SystemVerilog benches,
tasks and bus-functional models, with assertions on and the design started
from a random initial state. Expected values come from two sources written from
the Poissy-LL Interface Specification alone: a transaction-level reference
model with a message face (the scoreboard of the two-instance bench) and a flit
face (the peer of the single-instance bench), and the Python vector generator,
which draws CRCs from zlib and Reed-Solomon codewords and corrections from
reedsolo. Every run is on a fixed seed and ends with a PASS or FAIL line, and a
cycle watchdog fails a run that hangs.

``make test`` writes the vectors, builds each bench folder and runs every line
of its ``tests.txt``. Runs listed in ``dv/known_failures.txt`` are built and
run, but their failure does not fail the suite (section 6).

2 Benches
=========

The benches are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bench
     - Content
   * - ``dv/unit/tx_encoder``
     - Every clean and single-error vector through the encoder, with random
       and heavy backpressure and a reset in mid-traffic
   * - ``dv/unit/rx_decoder``
     - Every vector through the receive lanes and the decoder at x8, x4 and
       x2: verdict, per-codeword correction, uncorrectable and CRC-failure
       events, corrected header and payload, and the verdict latency
   * - ``dv/unit/lane``
     - Transmit to receive lanes at every width, back-to-back flits, width
       changes between flits, gaps, lanes off, invalid patterns and pattern
       changes inside a flit
   * - ``dv/unit/packer``
     - Packer and unpacker back to back: random messages, malformed messages,
       throughput, latency, reset in mid-traffic, first-offset mismatches and
       restarts, on gated clocks
   * - ``dv/unit/retry``
     - Retry controller and link-control scheduler against a lossy peer:
       flit selection, window, credit, NAK, replay timeout, escalation,
       retrain replay, sequence wrap, bad ACK and credit counts
   * - ``dv/unit/rx_tracker``
     - Reorder buffer against a scoreboard: in-order hand-off, bypass, ACK,
       NAK choice and timeout, duplicates, window drops, control-flit gaps,
       restart, slow unpacker
   * - ``dv/unit/pwr_mgr``
     - Two managers through a message channel: bring-up with the quiet time,
       peer reset, width changes with unequal lane-ready times, crossing and
       repeated requests, timeouts, retrain, standby and timers
   * - ``dv/unit/regs``
     - Reset values, every register with byte strobes, PSLVERR, counter write
       in the increment cycle, interrupt set, mask and clear, access in the
       first cycle after reset
   * - ``dv/unit/ram``
     - The ASAP7 macro tiling of both RAM wrappers against a reference array
   * - ``dv/unit/fec_model``
     - The testbench's own CRC and Reed-Solomon model against every vector
   * - ``dv/sw``
     - ``sw/pyl_regs.h`` compiled with ``cc -std=c99 -Wall -Wextra -Werror``
       by ``make test`` before any bench. Every offset, field position and
       width, code and reset value is compared with a table transcribed from
       the register map of the specification, and any other ``PYL_`` macro
       in the header fails the check, as does a missing compiler.
   * - ``dv/peer``
     - One instance against the flit-level reference peer: link-up, NAK,
       replay timeout, retrain, duplicates, window, sequence wrap, tail loss,
       miscorrection, errors in retransmissions, credit hold and credit
       request, peer reset, NAK at offset 64 each way, and the directed cases
       of the model check, at x8 and, for the runs of section 2.1, at x4 and x2
       as well
   * - ``dv/top``
     - Two instances through the PHY and channel model (delay, byte errors,
       flit corruption, exact injection, stuck lanes, lane-ready and wake
       times, receivers never parked): traffic at every width, FEC correction,
       backpressure, malformed messages, latency, reset of each end, register
       access, the four use cases, width changes, retrain, errors in
       retransmissions, standby and wake, standby under register polling,
       register access between the idle count expiry and the
       electrical-idle request

2.1 Peer bounds at each width
-----------------------------

The peer bench runs at the link width given by ``+lanes``, x8 by default, and
checks its cycle bounds at that width. A flit time is 4, 8 or 16 cycles at x8,
x4 and x2. ``peer/nak_retransmit``, ``peer/replay_discarded``,
``peer/link_up``, ``peer/width_stale_ack``, ``peer/width_repeat``,
``peer/duplicate``, ``peer/full_buffer_ack``, ``peer/replay_timeout`` and
``peer/ack_nak_header`` also run at x4 and x2, under the same names with
``_x4`` and ``_x2`` added, as ``peer/ack_cancels_replay`` does (section 4). The
bounds are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 36 28 12 12 12

   * - Bound
     - Rule
     - x8
     - x4
     - x2
   * - Retransmission start after the last cycle of the NAK's flit
       (``nak_retransmit``, ``ack_nak_header``, ``nak_offset64_tx``)
     - 8 cycles and two flit times
     - 16
     - 24
     - 40
   * - Start of the header with the ACK after the last cycle of a duplicate
       (``duplicate``) or of the flit that fills the receive buffer
       (``full_buffer_ack``)
     - ACK bound of 64 cycles, then 8 cycles and two flit times
     - 80
     - 88
     - 104
   * - Start of the first timeout retransmission after the start of the
       flit, replay timeout 300 (``replay_timeout``)
     - Replay timeout less 8 cycles and the flit time beyond x8, up to the
       replay timeout plus 8 cycles and two flit times
     - 292 to 316
     - 288 to 324
     - 280 to 340
   * - Start of a repeated NAK after the start of the previous NAK of the
       same flit, NAK timeout 256 (``replay_discarded``)
     - NAK timeout less the flit time beyond x8, up to the NAK timeout plus
       48 cycles and three flit times beyond x8
     - 256 to 304
     - 252 to 316
     - 244 to 340
   * - Time for the DUT to act on up to three width messages of the peer
       (``width_stale_ack``, ``width_repeat``)
     - 50 flit times
     - 200
     - 400
     - 800

The NAK bound follows from the ACK bound of the Poissy-LL Interface
Specification, section 14 (Requests that meet), which is 8 cycles and one flit
time. A NAK takes effect together with the ACK of its header, the flit already
handed to the encoder leaves first, and the retransmission goes in the next
flit time. An unreported ACK waits for the ACK bound in cycles and a replay
timeout for its own count, and the header or retransmission then goes out as a
NAKed flit does. The 48 cycles of the repeated NAK at x8 are the bench's own
allowance for the timer and header pipeline, which the specification does not
bound. At narrower widths a
header driven by the timer can wait one more flit time for each of three
things: the decision to send a control flit, a header taken by the NAK of
another flit, and the flit ahead of it on the wire. A header can also be built
up to one flit time before it starts, so a gap measured between starts can be
shorter than the timeout. The replay timer can likewise start up to 8 cycles
before its flit starts on the wire.

At x4 and x2 the width tests change between other widths.
``peer/width_stale_ack`` requests x2 from x4 and x4 from x2. In
``peer/width_repeat`` the peer requests the narrowest width other than the link
width (x2, x2 and x4 at x8, x4 and x2), and the DUT then requests the next wider
one, so that the late repeat stays the narrower request. The tag of each DUT
request is checked against the toggle rule from the requests seen since
link-up. At x2 the width is in force at link-up, and the tests accept a
link-up request for x2 or none. The DUT sends none.

2.2 Top-level limits
--------------------

The drain limit of ``top/backpressure`` follows from its sink settings. Each
sink is ready on the given share of cycles (40% by default, 5% in
``top/backpressure_r5``), and on 0.3% of the other cycles it starts a stall of
1 to 300 cycles. The receive port sends the slots of one flit in beats of up to
four and never mixes two flits in a beat, so a message of n slots takes at
most n/4 beats rounded up, plus one where it spans two flits. That is 3.5 beats
on average for lengths of 1 to 16 slots. The limit is that many beats per
message at the mean cycles per beat of the slower sink, plus 20,000 cycles.
For 2,000 messages each way it is 45,478 cycles at 40% and 223,821 cycles at
5%.

``top/standby_poll_i64`` repeats ``top/standby_poll`` with an idle count of 64.
After the width write in standby both ends can then park at the new width
before the bench reads their ``STATUS``, so that check accepts an end in
STANDBY with the new width in force.

3 Target measurements
=====================

The figures of the Poissy-LL requirements are measured by the runs below, all in ``make
test``. The values measured are in the README.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Target
     - Figure
     - Run
   * - Use case 1, goodput on a noisy link
     - at least 97% of 240/256
     - ``top/noisy_100k`` (100,000 messages each way, byte errors 1e-4,
       flit corruption 1e-3)
   * - Use case 2, clock enables at 10% load
     - at most 20% of unit-cycles
     - ``top/idle_power``
   * - Use case 2, standby entry
     - idle count plus 32 cycles
     - ``top/idle_power``, ``top/standby_poll``,
       ``top/standby_replay``, ``top/standby_wake_race``
   * - Use case 2, first message after wake
     - 64 cycles plus the PHY wake time
     - ``top/idle_power``, ``top/wake_w20``, ``top/wake_w100``,
       ``top/wake_w400``, ``top/standby_poll``, ``top/standby_wake_race``
   * - Use case 3, stall per width change
     - at most 128 cycles
     - ``top/width_change``, ``top/width_change_replay``
   * - Use case 4, clean latency
     - at most 24 cycles
     - ``top/latency``

Register access leaves standby alone. ``top/standby_poll`` reads ``STATUS`` and
every counter of both ends at gaps of 16 cycles and of the idle count plus 64
cycles. Each end must park within the idle count plus 32 cycles and stay
parked, with ``STATUS`` reading STANDBY, no counter moving and no flit sent. A
write of 1 to ``CTRL.WAKE`` must wake a parked end without waking its peer, and
a ``CTRL.TARGET_WIDTH`` write in standby must leave the end parked and take
effect after the next wake.

``top/standby_wake_race`` places register accesses between the expiry of the
idle count and the electrical-idle request, from the ports alone. End A is
woken from standby by ``CTRL.WAKE``, the idle condition is taken to start after
the last cycle of the electrical-idle acknowledge, and its length is the
``IDLE_COUNT`` value read back. Two undisturbed entries give the request cycle,
and they must agree. One access is then placed on every cycle from two cycles
before the expiry to two cycles after the request, each after a new wake: a
write of 1 to ``CTRL.WAKE``, the same write followed by a 4-slot message, a
write of ``CTRL`` with ``WAKE`` clear, and a read of ``CTRL``. The checks are
listed below.

- A wake write before the request cancels the entry, so the next request comes
  from the idle count to the idle count plus 32 cycles after the write.
- A wake write after the request leaves the request up until the acknowledge
  and releases it within 2 cycles of it. The end parks again within the idle
  count plus 32 cycles after the acknowledge drops.
- A request in the cycle after the wake write may take either outcome.
- The write of 0 and the read neither delay the request nor wake the end.
- The message reaches the peer within 64 cycles plus the PHY wake time, and
  the six messages each way that follow are checked by the scoreboard.
- No electrical-idle request of either end is withdrawn before its
  acknowledge.

``top/standby_wake_race_i40`` repeats the run with an idle count of 40 and a
PHY wake time of 100 cycles.

4 Corner cases
==============

The corner cases of the link protocol are covered by the runs in the table
below. Every run is on a fixed seed, and its expected values come from the
reference peer, the scoreboard or the channel model.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Corner case
     - Run
     - Check
   * - A NAK for the flit that carries the ACK that would retire it
     - ``peer/ack_nak_header``, ``peer/ack_nak_header_x4``,
       ``peer/ack_nak_header_x2``
     - One peer header acknowledges four DUT flits and NAKs a later one, at
       offsets 1 and 3. The DUT applies the ACK first, reads the offset from
       that ACK, sends the named flit again first and alone, and never sends a
       retired flit again. ``TX_REPLAY`` equals the flits lost.
   * -
     - ``peer/nak_wrap``
     - The same at ACK 1023 with NAK offset 1 and the window full
   * -
     - ``peer/nak_ack_carrier``
     - The first DUT payload flit whose header acknowledges a peer flit is
       lost, and a later peer flit NAKs it. The DUT sends it exactly once more,
       carrying the newer ACK of that later flit, and the peer flit is retired
       without a replay.
   * -
     - ``peer/ack_cancels_replay``, ``peer/ack_cancels_replay_x4``,
       ``peer/ack_cancels_replay_x2``
     - An ACK that arrives around the replay timeout cancels a waiting
       retransmission, and no retired flit starts more than 8 cycles plus one
       flit time after it (12, 16 and 24 cycles at x8, x4 and x2)
   * - Sequence wrap with the window full
     - ``peer/seq_wrap``
     - The DUT window is filled to 64 flits three times while the peer
       withholds its ACK, once across 1023 to 0, and must not move. The peer
       window is filled to 64 flits behind a lost flit 1020 with its
       retransmission held, so the DUT holds 63 flits across the wrap, keeps
       ACK 1019 and NAKs only 1020. Every message arrives once and in order.
   * -
     - ``peer/nak_offset64_rx``
     - The peer fills the DUT receive window with 64 flits whose first and
       last are uncorrectable, from ACK 1023 and again from ACK 999 across the
       wrap, and a peer control flit then shows the last one. The DUT keeps its
       ACK, NAKs the first flit at offset 1 and then the last at offset 64,
       each once, and delivers every message once and in order after the
       retransmissions.
   * -
     - ``peer/nak_offset64_tx``
     - The DUT window is full at the same two points, with its first and last
       flit lost at the peer. Peer headers with NAK offsets 65 and 127 cause no
       retransmission. Offset 64 makes the DUT send the last flit again, first
       and alone, within the NAK bound of section 2.1, and every flit is then
       delivered once and in order. Offset 64 with nothing outstanding is
       ignored.
   * - An error in the retransmitted flit
     - ``peer/replay_corrected``
     - The retransmission of a lost peer flit carries one symbol error in each
       codeword. Each ``FEC_CORRi`` counts 1, the flit is NAKed once and
       delivered.
   * -
     - ``peer/replay_discarded``, ``peer/replay_discarded_x4``,
       ``peer/replay_discarded_x2``
     - Retransmissions of two lost peer flits are uncorrectable and
       miscorrected. ``FEC_UNCORR`` and ``CRC_FAIL`` count 1 each, and each flit
       is NAKed twice in headers that reach the peer, every repeated NAK within
       the bound of section 2.1. A DUT flit lost twice is sent three times,
       with ``TX_REPLAY`` 2 and no replay timeout. A NAK carried by a lost copy
       of that flit does not reach the peer and is sent again after the NAK
       timeout.
   * -
     - ``top/replay_error``
     - Under traffic both ways, a retransmission with one symbol error is
       corrected (``FEC_CORR1`` 1) and one lost again is recovered by the next
       NAK. ``FEC_UNCORR`` is exactly 3 and ``TX_REPLAY`` 3 plus any replay
       timeouts at each end.
   * - A width change while a replay is pending
     - ``top/width_change_replay``
     - For x8 to x2 and back, one flit each way is corrupted before the width
       write and is retransmitted after it. Nothing is lost or duplicated, and
       no direction goes more than 128 cycles without a payload flit.
   * - A standby request while a replay is pending
     - ``top/standby_replay``
     - From parked ends with an idle count of 32, the first of two flits each
       way is lost twice. Both ends stay idle for longer than the idle count
       plus 32 cycles while it waits, yet neither requests electrical idle
       before it is delivered. Both park afterwards within the idle count plus
       32 cycles, and nothing is lost or duplicated.
   * - A wake write during standby entry
     - ``top/standby_wake_race``, ``top/standby_wake_race_i40``
     - A write of 1 to ``CTRL.WAKE`` on every cycle around the window between
       the idle count expiry and the electrical-idle request cancels the
       entry or wakes the end after it, and a write of 0 or a read changes
       nothing (section 3)
   * - A reset of one end shorter than the PHY's electrical-idle answer
     - ``top/reset_short_a3``, ``top/reset_short_b3``, ``top/reset_short_a2``
     - Reset held for 3 or 2 cycles in mid-traffic, against a PHY that answers
       in 4. The end keeps the request until it is acknowledged and sends
       nothing while the acknowledge is high (assertions ``a_hold_in_eidle`` and
       ``a_quiet_in_eidle``), and the traffic offered after the link is up
       again arrives in order.
   * - Two symbol errors in one interleave that the FEC miscorrects and the CRC
       must reject
     - ``peer/miscorrect``
     - Two bytes of one codeword that the reference decoder corrects to a wrong
       flit. ``CRC_FAIL`` counts 1 and ``FEC_UNCORR`` 0, the DUT NAKs the flit,
       and it is sent exactly twice.
   * -
     - ``top/fec_exact``
     - Eight flits with two errors in codeword 1, each discarded and counted as
       ``FEC_UNCORR`` or ``CRC_FAIL`` and recovered by replay
   * - An init request that meets the sent report of an init flit, or is
       raised while an init flit is between its start and its report
     - ``top/init_both_reset``, ``top/init_peer_reset``,
       ``unit/pwr_mgr/pwr_init_overlap``, ``unit/retry/retry_init_overlap``
     - Resets of both ends at 393 timing points (PHY acknowledge 1 to 3
       cycles, wake times 60 to 190 and 20 to 60) and of one end at 186
       points (init period 140 to 200). Init flits of an end in QUIET or INIT
       are at most one init period plus 16 cycles apart at the PHY, every init
       flit with seen set and up clear is answered by one built after it, and
       the link comes up, and an end that goes up on an answer does so within
       the round trip of section 8.2 from the build of its init flit
       (``init_round_trip_max``, 131 cycles against 132 in
       ``top/init_peer_reset``). In the unit benches the sent reports are delayed so
       that they meet timer expiries and verdicts, and requests are pulsed at
       every offset of an init flit's start and report.
   * - A width request dropped before it left, lost on the wire, or crossed by
       a stale acknowledge
     - ``top/width_tag_widen``, ``top/width_tag_narrow``,
       ``unit/pwr_mgr/pwr_tag_dropped_unsent``, ``unit/pwr_mgr/pwr_tag_sweep``,
       ``unit/pwr_mgr/pwr_tag_lost_dropped``, ``unit/pwr_mgr/pwr_tag_stale_reack``
     - Under traffic both ways, A's request waits 400 cycles for lane ready
       while B's narrower request crosses it at 0 to 380 cycles, or B narrows
       while A's request is 0 to 79 cycles behind. Each request's tag follows
       the toggle rule at the PHY, a later request of A brings both ends to
       its width with matching lane enables, and traffic drains once and in
       order. The unit runs add a lost request and a late repeat whose second
       acknowledge must not complete a later request.
   * - The first flit after a retrain pass
     - ``peer/retrain_order``, ``peer/peer_retrain_order``,
       ``peer/nested_retrain_order``, ``unit/retry/retry_retrain_first``
     - Retrains with NAKs of newer flits pending, on the peer's ``RETRAIN``
       with 1, 9 and 24 flits unacknowledged, and again halfway through a
       retrain replay (``REPLAY_TIMEOUT`` 24). After each pass the oldest
       unacknowledged flit goes first, then every unacknowledged flit in
       order, and a new flit only once the replay is acknowledged. Every
       ``dv/unit/retry`` run checks the first flit after each pass.
   * - A NAK sent in the cycle before or of the NAK timer's expiry, or marked
       late
     - ``peer/nak_timeout_sweep``, ``unit/rx_tracker/trk_nak_race``
     - A flit lost with its first retransmission and three newer flits lost
       once, at ``NAK_TIMEOUT`` 176 to 200, then bursts of losses one or two
       flits apart at 32 to 96. No flit is NAKed again earlier than the NAK
       timeout after the header that carried its last NAK. The unit run places
       NAK reports in the cycle before and of the expiry, on time and marked
       late with no NAK presented.

5 Other checks
==============

``make lint`` runs Verilator ``-Wall`` and slang on the behavioural build and
on the ASAP7 macro build, with the waivers and their reasons in
``rtl/lint/waivers.vlt``. ``make elab`` reads the design into Yosys and fails
on any latch other than the ten clock gates, on a combinational loop, and on an
undriven or multiply driven net. It also fails on any unit output whose
fan-in reaches a unit input without passing a register, and lists such outputs
in ``build/elab/pyl_link/crossings.txt`` (``build/elab/pyl_tl/crossings.txt``
for the transaction layer). ``make model`` runs the Murphi models outside CI
(see the model-check document).

A soak of the top-level and peer benches was run once outside the repository,
with a driver script that is not part of it: 7,403 runs at seeds 2000 to 2080,
about 100 million simulated cycles, the random tests at their own settings
and at harsher ones (ten and thirty times the noisy-link error rates, sink
ready down to 5%, resets of 1 to 64 cycles at random times, and the peer tests
at x4 and x2). It found the short-reset fault and the ACK bound of design
review rows 32 and 33, and no lost, duplicated or reordered message and no
hang. Its other findings are listed in section 6.

``make synth`` and ``make pnr`` run outside CI. The synthesis timing report
has a section that lists every timed path through a unit input and then an
output of the same unit, found by OpenSTA on the hierarchical netlist, and the
target fails unless the list is empty. ``make gatesim`` simulates two
instances of the synthesized netlist in Icarus, started from X, with 300
messages each way and a width change, and fails on any unknown control output
from two cycles after reset release.

``make coverage`` builds every bench with Verilator line and cover-property
coverage, runs every test and merges the data. Verilator's line points are one
per statement block, and its branch points are both arms of every ``if`` and
``?:``, so the figures are line/block and branch coverage. Expression and
toggle coverage are not measured. The target fails below 90% of either after
the exclusions of ``dv/coverage_waivers.txt`` (each with its reason), or when a
``PYL_COVER`` point of the RTL is never hit.

``make formal`` runs SymbiYosys on the retry controller and the tracker. The
properties are in-order hand-off, nothing handed twice, no held entry
overwritten, credit and window bounds, consecutive sequence numbers,
retirement only by an ACK, and retransmission of a NAKed flit within a bound.
At a reduced size (a window of four flits over sixteen sequence numbers,
credits modulo eight) they are proved unbounded by k-induction, together with
invariants on the state of each unit that make them inductive. The proof RAMs
keep only the sequence and type fields, which is all the properties read. At
the shipped size the proofs are bounded. ``make formal-deep``, which is not
run in CI, covers a sequence wrap with the window full and checks the reduced
size to 80 cycles with the proved invariants assumed. A task that fails, is
undecided or times out fails the target. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 38 14 22 26

   * - Check
     - Size
     - Engine
     - Result
   * - Retry window, credit, sequence, retirement and NAK bound
     - reduced
     - smtbmc, k-induction
     - unbounded
   * - Retry properties with backward credit counts allowed
     - reduced
     - smtbmc, k-induction
     - unbounded
   * - Tracker hand-off, ACK, credit and buffer ownership
     - reduced
     - smtbmc, k-induction
     - unbounded
   * - Every property of both units
     - shipped
     - abc bmc3
     - 17 cycles (retry), 19 cycles (tracker)
   * - Sequence wrap with the window full (``make formal-deep``)
     - reduced
     - smtbmc, cover
     - reached at cycle 66 in both units
   * - Every property of both units (``make formal-deep``)
     - reduced
     - abc bmc3
     - 80 cycles

The shipped size is not proved unbounded. Induction with the same invariants
ran for 18 minutes on the retry controller without an answer, and the bounded
runs at that size reach no sequence wrap. The NAK bound holds under the
assumption that no other NAK, replay timeout or retrain replay arrives while
the NAKed flit waits. The same properties are written as concurrent SVA in
``formal/pyl_sva_*.sv``, which are bound into the unit, peer and top-level
benches.

For the transaction layer, ``make formal`` proves three units with a package
that shortens the quiet time and the credit-update bound to four cycles and
keeps the shipped widths. The requester's FIFO (no overflow, ready with room,
valid and count equal to its contents, head data and data held under a
stall) is proved unbounded by ABC ``pdr`` at depths 1, 3 and 4. The
transmitter's peer credit counts are proved unbounded except two properties
(the control message held until taken, and a credit update owed after a
freeing), which ``pdr`` leaves undecided after ten minutes and which are
checked to 20 cycles. The assumed peer grants at most 255 headers and 2,048
data slots. The receiver's session handshake is proved unbounded with a peer
that sends inits at least four cycles apart. Each proof has a cover task, and
its properties are also bound as SVA into the unit benches ``tl_req``,
``tl_tx`` and ``tl_rx``.

``make mutants`` applies each one-line fault of ``dv/mutants.tsv`` to a copy of
the RTL and runs the test named in its row, or every test of the row's unit
bench where no test is named. The faults are deliberate test bugs, never part
of the product. The 30 rows were drawn by ``dv/scripts/mutants.py`` with
``shuf`` on a fixed random source, three per unit, and the table was committed
before any run. The test of each row is the one that killed it in the first
full-bench run of the table, filled in from that run's output. The draw took
two control lines and one data line in every unit, so the table holds 20
control and 10 data faults where half of each was asked for. Rows cannot leave
the table for this, and the script now alternates the odd line between control
and data for later draws.
Rows M10 and M14 left the table because the handshake changes removed their
lines, and M31 and M32 were drawn for the same units to replace them. The
statement of row M28 moved from line 570 to line 573 when lines were added
above it, and since its text occurs four times in the file, its line number
was updated to the same statement. The statements of 24 other rows have
moved as well. Each of their texts occurs once in its file, and the script
finds the row by it.
A run that fails, including by its cycle watchdog or an assertion, kills the
mutant. A build error or a wall-clock limit is not a kill.

A row listed in ``dv/mutants_waived.txt`` is not simulated. Its mutated module
is proved equivalent to the original with Yosys instead (``equiv_make``,
``equiv_struct`` and ``equiv_induct``). Registers are paired by name, and the
proof shows that every output and register of the two copies stays equal once
their state is equal. The waiver holds only when the proof passes within
300 s of processor time, and a failed or undecided proof fails
``make mutants``. Row M03 is the one waived row. It changes the default of
``last`` in the packer's slot walk from 0 to 1, and that default is overwritten
before every read. Its proof passed in 44 s of processor time on one core. A
single row can be run with ``dv/scripts/mutants.py run --only M03``.

The transaction layer's 30 rows (M33 to M62) were drawn for its five units,
six each and three of them control lines, after the units' own tests passed
and before any run. The draw's random source was first a repeated string of
the seed digits, which gave every pick of a unit from one file and from
neighbouring lines, so the script now feeds ``shuf`` a SHA-256 chain of the
seed, and the layer's rows come from that source. The link's rows stay as
they were drawn. Three of the layer's rows were proved equivalent: M34 and M37
by the proof above, and M43, a reset value that is never read before the
register is loaded, by ABC's ``dsec`` on the two modules' AIGER netlists from
reset, which the script tries when the inductive proof leaves a register
unpaired. A row proved equivalent is not counted as a waiver. At most two rows
may be waived on a written reason alone, marked ``unproved:`` in
``dv/mutants_waived.txt``, and M53 is the one such row, because neither proof
finishes on the completer. M46 and M54 survived the first run and were killed
by a new directed test (``unit/tl_rx/rx_dropped_write``, a malformed ``P_WR``
ending a write in progress) and by two invariant assertions of the completer's
read table (an invalid entry is neither a head nor a tail).

The receiver was restructured and the requester's response path changed after
the draw. The lines of M38 (the completion-buffer row of each bank) and M50
(the beat check of a posted data chunk) are gone, so both rows left the table,
and M63 and M64 were drawn for the same units with ``--per-unit 1``, one unit
at a time so that each replacement is a data line like the row it replaces.
Sixteen other rows of the layer moved and their line numbers were updated.
Rows M41, M54 and M61 fail their named test by an assertion of the RTL. M41 is
also caught by the bench's credit check, which is why its row names
``credits_exhausted_returned``. M54 and M61 are caught by no check of their
benches with the RTL assertions removed. M54 leaves a head mark on an invalid
read-table entry, which every lookup masks with the entry's valid bit, and M61
keeps ``pready_o`` high between transfers and the register unit's clock
enabled, neither of which the Poissy-LL Transaction Layer Specification
constrains.

The requester's answers per ID changed later, and the line of M33 (the
accumulator term of the response unit's busy output) is gone. The row left
the table and M65 was drawn for the requester with ``--per-unit 1``. M65 (a
reset value of 1 on the ``DECERR`` event) survived its first run, and the
requester bench now counts its ``SLVERR`` and ``DECERR`` events against the
error answers at R and B, which kills it in ``read_256_full``. The draw gave a
data line in place of the control line of M33, so the layer's rows are now 14
control and 16 data faults.

The requester later took read and write completions on separate paths. The
lines of M34 and M35 (the response unit's stamp wait and write issue) and of
M36 and M37 (the tag unit's arrival count and free-list count) are gone, so
the four rows left the table, M34 and M37 with their proofs of equivalence,
and M66 to M69 were drawn for the requester with ``--per-unit 4`` from its
files as they are now, two control and two data lines like the rows they
replace. The line numbers of seventeen other rows of the layer were updated
to where their unchanged lines now stand. The receive parser and the
requester's tag table were then split in two, and M48 and M69 follow their
unchanged lines into ``pyl_tl_rx_cpl`` and ``pyl_tl_req_order``. M68 (the default of ``last_beat`` in the R return,
which both branches after it overwrite) is proved equivalent by the proof
above.

6 Known issues
==============

Each open issue is listed below with its reason. The list is kept equal to
``dv/known_failures.txt`` and the measured shortfalls.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layouts not clean
     - ``pyl_lane_rx``, ``pyl_lane_tx``, ``pyl_link_ctrl``, ``pyl_pwr_mgr``,
       ``pyl_regs``, ``pyl_retry``, ``pyl_rx_tracker``, ``pyl_rx_unpacker``
       and ``pyl_tx_encoder`` pass ``make pnr``. ``pyl_tx_packer`` and
       ``pyl_rx_decoder`` did not reach the end of detailed routing after two
       attempts each. Their detailed routing needs 8 to 14 GB and one to three
       hours, and the runs were stopped on a machine shared with other
       layouts. Each has positive setup and hold slack at both corners on its
       last finished stage (the README gives the figures and the attempts).
   * - Hold between units
     - The unit runs time their unit-to-unit ports from the unit's own clock
       arrival with minimum delays of 0 ps, so hold between two units holds
       only while the driver's clock-to-output delay (about 30 ps at the fast
       corner) exceeds the clock skew between them in the assembled design.
       The top-level ports keep the ideal clock, so the packer pads its AXI
       inputs against its own clock insertion delay (6,933 hold buffers).
   * - Proofs at the shipped size
     - Bounded only (17 cycles for the retry controller, 19 for the tracker),
       with no sequence wrap. The NAK bound is proved under the assumption that
       no other NAK, replay timeout or retrain replay arrives while the NAKed
       flit waits. Liveness beyond that bound is not proved, and the
       invariants of the proofs are not part of the SVA checkers.
   * - Clock-enable margin
     - The summed enables at 10% load measure 19.0% against 20%. The packer
       (29%) and the decoder (25%) are the largest shares. Over 80 other seeds
       of the soak the clean-link figure reached 19.5%, and with noise or a
       reset added it reached 20.0% to 20.2%.
   * - Goodput sample of ``top/noisy_5k``
     - The 5,000-message run checks the goodput target on a small sample. Two
       of 80 soak seeds measured 96.58% and 96.65%. The target figure is
       measured by ``top/noisy_100k``, which stayed at 99.19% or more over 80
       seeds.
   * - Transmit latency segment
     - From the last slot to beat 0 at the PHY takes 6 cycles against the
       five cycles budgeted for it in the Poissy-LL architecture, section 4 (Data
       path and latency). The total of 19 cycles meets the 24-cycle target.
   * - Gate-level run
     - ``make gatesim`` runs one test on the Yosys netlist of ``make synth``
       with zero delays, before placement and buffering. The encoder's running
       CRC and check sums are reset so that the run from X stays known.
   * - Mutant table
     - The draw took two control lines and one data line in every unit of the
       link, so its rows hold 20 control and 10 data faults where half of each
       was asked for (section 5). The transaction layer's rows are half each.
   * - Bench bounds read from the specification
     - Several cycle bounds of the peer and top benches are the bench's own
       reading where the specification gives a rule without a figure. The
       duplicate ACK report is checked against 64 cycles plus 8 cycles and two
       flit times (76 measured at x8 against 80), the repeated NAK against a
       48-cycle allowance at x8, and the drain limit of ``top/backpressure``
       assumes four slots per receive beat. The specification bounds neither
       the receiver's NAK once a gap is seen (``peer/nak_offset64_rx`` waits up
       to 1,000 cycles and measured 14) nor the NAK timer's latency.
   * - Murphi models
     - They leave out time, flit contents and the replay count, and the
       replay model runs near its five-minute limit on a loaded host.
   * - Transaction layer layout not run
     - ``make synth-tl`` measured 416,762 cells, a worst setup slack of
       +818.0 ps and a worst hold slack of +54.1 ps at the slow corner before
       placement (+1,462.9 ps and +0.4 ps at the fast corner), with no path
       through a unit. Each of the layer's four large units is past 40,000
       cells (the requester 156,186, the completer 107,481, the transmitter
       80,304, the receiver 66,044), and their layouts were not run. The fast
       corner's hold slack of +0.4 ps before placement leaves no margin, and
       timing repair in a layout is expected to add hold buffers
   * - Transaction layer Murphi model
     - ``model/tl.m`` passes with the specification's session rules, but with
       one disturbing event per run, the quiet time as an untimed abstraction,
       no liveness pass, and without non-posted writes, the relaxed bit,
       multi-chunk writes and data credits (Poissy-LL Model Check, section 7).
       It does not model the ``P_HELD`` field of the init
   * - Completion timer off
     - With ``CPL_TIMEOUT`` 0 a lost completion holds its own burst and, as
       completions of one ID are returned in issue order, every later answer
       of that ID until the session ends
   * - Held read entering the R order late
     - A read whose completion arrives while an earlier read of its ID still
       waits for a completion is held, and it is let into the read arrival
       order only in a cycle in which no read completion is taken. Under
       back-to-back read completions it enters behind completions of other
       IDs that arrived after it, against the arrival order of section 5.2
       of the layer's specification (the order within each ID is kept).
       ``unit/tl_req/rserve_random_reorder_8`` shows it, and
       ``unit/tl_req/rserve_random_reorder`` in the coverage build
   * - Gaps in the R return
     - The R return idles for a cycle after the first beat of a read
       completion served straight from the intake, and at some changes from
       one completion to the next. A read completion that waits behind
       another on R then gets its first ``RVALID`` up to two cycles past the
       bound of section 7.5 of the layer's specification, counted with the
       reading of section 7.5 below. ``tl/cpl_share_random`` shows it (24 of
       about 2,700 judged completions in its run)
   * - Width crossing cost
     - A request retargeted by a narrower crossing request is repeated at
       the winning width, one more round trip per crossing. The stall of
       ``top/width_cross`` stays within 128 cycles, and the crossing was not
       measured separately
   * - Figures the link specification does not give
     - No bound is given from a received ``RETRAIN`` to the electrical-idle
       request, for disabling a lane no longer used, or for a received width
       request to take effect. The peer and top benches use their own
       allowances (one window of flit times, 200 or 600 cycles, 16 cycles).
       ``top/init_both_reset`` and ``top/init_peer_reset`` bound the answer
       to an init flit at the answering end by the 67-cycle channel round
       trip
   * - Quiet time bound
     - The 1,024-cycle quiet time after a reset of one end assumes that a
       message and its answer cross the transport within that time. A link
       that retrains in between can exceed it, and so can a lost flit with no
       flit after it, which the link recovers only by its replay timeout
       (design-review row T20). The layer has no check
   * - Lost posted writes
     - A posted write lost in the transport at a session end lets the posted
       writes queued after it arrive in the next session, so a flag can land
       without its data (design-review row T14). ``P_LOST`` therefore counts
       data loss, and software must treat it so
   * - Stamp range
     - An NP or CPL entry that waits while 2^15 or more posted messages
       start, about 100 us of small posted writes behind an NP write held
       without credit, is judged unsatisfied for good and stops its class
       (design-review row T15). No run reaches the range
   * - Posted burst while the session is down
     - The transmit P queue keeps the chunks of a posted burst cut by a
       session end. A burst longer than the queue then holds ``WREADY`` low
       until a session comes back, so later writes wait instead of being
       answered ``SLVERR`` (design-review row T19). ``tl/p_burst_down`` and
       ``tl/rv_posted_cut_down`` fail for this reason, as do seeds 3005 and
       3013 of a sweep of ``tl/session_drop``. The specification needs a rule
       for the chunks that do not fit. A posted write accepted before the end
       and reaching the head of the requester with the session down is also
       carried into the queue and answered ``OKAY``, not answered locally as
       section 8.3 states, which ``tl/b_order_down_queued`` shows in the rounds
       where the burst ahead of it is answered while the session is down
   * - Two cover points of the transaction layer not reached
     - ``c_lost_behind_held`` (the lost count limited by the posted messages
       sent in the session) and ``c_offered_taken_late`` (a message offered
       at a session end taken by the transmit queue after the next session
       is up) are hit by no run and are waived in
       ``dv/coverage_waivers.txt`` with their reasons
   * - Session rules the specification leaves open
     - The review of the session rules (Poissy-LL Design Review, section 4.4)
       listed points on which the specification gives no rule that
       verification needs, among them the largest grant, a credit update
       queued at a session end and the update bound for credit freed while
       the session is down. The benches
       check neither the 24-cycle update bound nor the quarter-capacity
       trigger of section 6.2, only that counts never fall and that no
       update goes out without a freeing
   * - ``tl_sys`` session ends
     - The system bench ends sessions only by a reset of one end, with the
       far side lossy and the outcome of each outstanding transaction left
       open. Link drops without a reset and ``CTRL.ENABLE`` cuts are run
       only in ``dv/tl``
   * - CI time
     - ``.ci/run`` took 34 minutes on the 8-core build host, with
       ``make synth-tl`` running beside it for its first ten minutes, and its
       processor time was not measured. An earlier run on the same host took 84 minutes
       of processor time to the end of ``make coverage``, so on a 2-core
       machine it needs about an hour, above the half-hour aim and inside the
       two-hour limit. The transaction
       layer's top-level benches are built without C++ optimization, which
       keeps their build to a few minutes
   * - Two AXI models in the layer's benches
     - ``dv/tl`` and ``dv/tl_sys`` were written side by side and each has its
       own AXI4 manager and memory model

7 Transaction layer bench
=========================

7.1 Structure
-------------

The bench in ``dv/tl`` connects two ``pyl_tl`` instances (A and B, default
parameters) back to back through a stream model, one per direction. Each
instance has an AXI4 manager model on its subordinate port, an AXI4 memory
model on its manager port, an APB4 driver and a monitor that decodes both of
its slot streams. Expected values come from the reference model in
``pyl_tb_tl_pkg``, which is written from the Poissy-LL Transaction Layer
Specification alone. Every run is on a fixed seed, has a cycle watchdog, and
runs with assertions on.

The models are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Model
     - Function
   * - ``pyl_tb_tl_stream``
     - Delivers slots in order after a programmable delay (0, or 33 cycles
       each way for the 67-cycle round trip), with random backpressure on
       its input and random pacing and re-packing of 1 to 4 slots a beat on
       its output. A fall of ``link_up_i`` loses every slot in flight and
       ends a message cut in mid-delivery with an abort beat. It can also
       cut one message of a chosen type after its header, send an abort beat
       between messages, and inject messages. It can keep every source beat
       whole, and it can hold one message of chosen types until it is whole
       and then deliver it at four slots a beat with its header at a chosen
       slot, behind the slots that arrived before it. The credits of the P
       and NP messages it injects count as consumed by the sending end, so
       it keeps the credits that the receiver frees for them out of the
       credit updates it passes on, and those counts never fall. It can
       also hold a group of whole messages, from the first of a chosen type
       on, and deliver it in beats of planned slot counts, or pack beats
       densely by holding each beat up to a few cycles for its drawn size
       of 1 to 4 slots
   * - ``pyl_tb_tl_mgr``
     - Issues AW, W and AR from queues filled by the tests, with W before,
       with or after its AW, and random R and B backpressure. It matches
       every B and R beat to the oldest outstanding transaction of its ID,
       so a response out of order within an ID fails at once
   * - ``pyl_tb_tl_mem``
     - Byte memory with random latency, reordering of responses across
       IDs, R interleaving across IDs, AW, W and AR backpressure, error
       regions (SLVERR, DECERR), a region that never answers, a slow region
       and an optional write buffer that answers bufferable writes early and
       stores their data later, never letting a later write of the same
       ``AWID`` overtake. It checks the AMBA AXI4 rules on every channel:
       valid and payload held until ready, burst legality, no INCR burst
       across 4 KB, ``WLAST`` on the last beat, strobes inside the beat's
       lanes, ``AxLOCK`` 0, ``AWID`` 0 and at most 64 reads and 64 writes
       outstanding
   * - ``pyl_tb_tl_monitor``
     - Checks the slot-stream rules at ``tx_axis`` (keep prefix, start marks,
       ``TLAST``, beat held until ready) and decodes every message of both
       streams: type, ``LEN`` per type, class, tag range, chunk fields,
       narrow padding, strobe slots, completion fields against the request
       that the peer sent, reuse of an outstanding tag, messages outside a
       session, credits never overdrawn given the peer's init capacities and
       credit updates, and no credit update without a freed credit
   * - ``pyl_tb_tl_apb``
     - APB4 transfers, used for status, counters, ``CPL_TIMEOUT``,
       ``CTRL.ENABLE`` and the interrupt registers
   * - ``pyl_tb_tl_pkg``
     - Reference model: the outcome class of each request at its handshake
       (session up, down, or either around a session end), the expected
       ``BRESP``, ``RRESP`` and ``RDATA`` on the valid lanes of every beat
       (section 3 and section 9 of the specification), the split of long
       INCR bursts, the fields of every AW and AR at the far port, and every
       byte of both memories at the end of a run

7.2 Ordering checks
-------------------

The reference model checks the rules of section 5 on every run. An NP
request that is not relaxed must not reach the far manager port before every
posted write answered at its requester before the NP handshake has its
``BRESP`` there. A completion that is not relaxed must not be returned on R
or B before every posted write that the far end answered before it issued the
request has its ``BRESP`` at this end's manager port. Requests of one ID are
issued at the far port in request order, and posted writes in AW order.
Writes that a session end may have lost are excused from these checks, and
the bytes they touch accept the old or the new value.

The manager model takes every B for the oldest open write of its ID, so a B
that leaves ahead of an earlier one of that ID is judged as the earlier
write's answer. Each B must be one that its write can have. A write accepted
while the session is down is answered ``SLVERR``. A posted write is answered
``OKAY``, or ``SLVERR`` only when no part of it was sent, and such a write must
never reach the far port. A non-posted ``OKAY`` follows the far ``BRESP`` of
every transaction of the burst.

The producer-consumer test runs the two patterns of section 5.2 in both
directions. In the first, one die posts data and then a flag to the other
die's memory, and the flag must never be seen there before the data. In the
second, one die posts data to the other die's memory and sets a flag in its
own memory, and when the other die reads the new flag over the link, the data
must already be in its memory.

7.3 Tests
---------

The tests are listed below. Each is one line of ``dv/tl/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``burst_types``
     - Every burst type and size, aligned and unaligned, INCR up to 256
       beats, WRAP 2 to 16, FIXED up to 16, sparse strobes, both directions,
       exclusive accesses answered ``OKAY``
   * - ``mixed_random``, ``mixed_random_fast``
     - Long mixed traffic both ways with backpressure everywhere, 16 IDs,
       relaxed requests and error regions, at 33 and 0 cycles each way: no
       loss, no duplicate, no ordering violation, no hang
   * - ``mixed_drops``
     - Mixed traffic with link drops and resets of each end
   * - ``credits_exhausted``
     - Far memory stalled until the receive queues fill. The posted and
       read messages sent meanwhile stay within the queue capacities
   * - ``cbuf_full``
     - R held low while 16-beat reads arrive. At most 8 reads of 64 slots
       are sent into the 512-slot completion buffer
   * - ``tags_exhausted``
     - 100 reads at a slow memory. ``STATUS.TAGS_USED`` reaches 64
   * - ``session_drop``
     - ``link_up_i`` low at both ends in mid-traffic. Requests while down
       are answered ``SLVERR`` with read data 0 and nothing is sent. The
       longest answer delay is reported. ``SESSION_END`` counts one end per
       side
   * - ``reset_a``, ``reset_b``
     - Reset of one end alone in mid-traffic. An AR raised in the first
       cycle after reset is accepted by the second cycle and answered
       ``SLVERR``, and an APB read set up in that cycle has no wait state
   * - ``timeout``
     - Reads to a target that never answers, ``CPL_TIMEOUT`` 300: answered
       ``SLVERR`` between 300 and 2 x 300 + 16 cycles, ``TIMEOUT`` counted,
       interrupt raised and cleared, then normal reads
   * - ``late_completion``
     - Reads and writes slower than the timeout. The late completions are
       dropped, ``UNEXPECTED`` stays 0
   * - ``unexpected_cpl``
     - Injected completions for idle tags and a message of unknown type:
       ``UNEXPECTED``, ``MALFORMED`` and ``PROTO_ERR``
   * - ``far_errors``
     - Reads and non-posted writes to ``SLVERR`` and ``DECERR`` regions,
       carried back and counted per beat
   * - ``p_failed``
     - Posted writes to error regions: ``OKAY`` at the requester,
       ``P_FAILED`` and its interrupt at the far end
   * - ``abort``
     - A posted write cut after its header is counted once as ``ABORTED``
       and leaves memory unchanged. An abort beat between messages is
       ignored
   * - ``idle``
     - After traffic, every unit but the registers gated within 16 cycles
       of the last transfer at any port, and no message for 3,000 cycles
   * - ``latency``
     - The four paths of section 7.5 for reads and non-posted writes, each
       at most 4 cycles
   * - ``throughput_write``, ``throughput_read``
     - 1,200 transactions of 128 bytes one way at 33 cycles each way.
       Reports bytes per cycle against the stream model's ceiling of 64
   * - ``producer_consumer``
     - The patterns of section 7.2 under background traffic
   * - ``apb_ctrl``
     - ID, ``CPL_TIMEOUT`` and ``CTRL.ENABLE``: requests answered at once
       while disabled, and a new session after enabling
   * - ``t1_reset_tags``
     - Reset of A alone with reads outstanding at a slow far target and
       posted writes queued at B, then new reads at once on the same tags.
       No old data is delivered, and the queued posted writes are issued
   * - ``t2_timeout_tags``
     - 80 probes at a target slower than the timeout, then normal reads
   * - ``t3_device_bursts``
     - Device INCR, WRAP and FIXED bursts up to 16 beats, every size:
       exactly one AW or AR each at the far memory with unchanged fields
   * - ``t4_write_buffer_order``
     - Bufferable then non-bufferable writes of one ID to one far device
       behind a write buffer that answers early and delays the data.
       Arrival order per ID is kept
   * - ``t5_read_256``
     - 256-beat narrow reads and 64-beat full-width reads amid other reads
   * - ``np_write_pair``
     - Two non-posted writes of different IDs completing back to back,
       each answered within 500 cycles
   * - ``np_cut_link_256``, ``np_cut_link_64``, ``np_cut_enable_256``,
       ``np_cut_enable_64``, ``np_cut_reset_256``, ``np_cut_reset_64``
     - Split non-posted reads and writes of 256 and 64 beats cut by a link
       drop, ``CTRL.ENABLE`` cleared or a reset of the far end. No part of a
       burst is sent after the session end that cut it, the rest is answered
       ``SLVERR`` with its W beats taken, and a burst with no part sent may
       be carried whole
   * - ``t1_reset_mix_a``, ``t1_reset_mix_b``
     - Reset of one end while both ends wait on slow far targets, so the
       stale transactions outlast the quiet time. The first reads of the new
       session are answered with their own data
   * - ``malformed``
     - Malformed messages of the kinds of section 4.4 injected after valid
       traffic, each counted once as ``MALFORMED`` with ``PROTO_ERR`` raised
   * - ``p_kept_link``, ``p_kept_enable``, ``p_kept_reset``
     - Posted writes waiting for credit in the transmit P queue at a session
       end are kept and land in the next session, and ``P_LOST`` grows by
       the posted messages whose credit had not come back
   * - ``np_write_after_down``
     - Non-posted writes accepted in a session while the data of writes
       accepted during the preceding session-down time still arrives. They
       are carried
   * - ``stale_cpl_drop``
     - Link drops at every cycle offset from the far issue of a read, so one
       drop meets the completion that the far completer is closing. No
       completion of the ended session follows the new init
   * - ``p_burst_down``
     - A 256-beat posted burst accepted just before the link drops, then a
       non-posted write while the session is down, answered at once
   * - ``rv_enable_toggle``
     - ``CTRL.ENABLE`` cleared and set within a round trip of the opening
       init, then reads of one ID at the peer. No read returns another's
       data, and the credit counts of the two ends agree
   * - ``rv_p_drop_stamp``
     - A posted transaction cut after two of its chunks, then reads both
       ways with no further posted write, each answered in time
   * - ``rv_np_write_offered``
     - A whole 16-beat non-posted write waiting at the far completer behind
       the posted-write wait when the link drops. The far W burst is never
       left open
   * - ``rv_np_write_restart``
     - A slow non-posted write cut by a peer restart. Its later W beats are
       taken and discarded and the far end counts no ``MALFORMED``
   * - ``rv_posted_cut_down``
     - A slow 64-beat posted burst cut by ``CTRL.ENABLE`` cleared, the end
       left disabled. The burst and later writes are answered within 4,000
       cycles
   * - ``latency_shapes_tx``
     - The bounds of section 7.5 that end at ``tx_axis`` over reads and posted
       and non-posted writes of 1 to 32 beats, sizes 2 to 6, full and sparse
       strobes, and their completions, each on an idle pair. A write's data
       is taken as present when every W beat of its first chunk was taken by
       its AW handshake
   * - ``latency_shapes_rx``
     - The bounds of section 7.5 that start at ``rx_axis`` over the same
       shapes and reads of 1 to 7 beats of 16 bytes, every completion of a
       read measured after R has returned the earlier beats
   * - ``rxlat_shapes``
     - The same bounds over reads of 1 to 8 data slots a completion and
       one-chunk writes of 1 to 8 data slots, each alone, in receive beats of
       four slots and then of 1 to 4 slots
   * - ``np_split_malformed``
     - A malformed NP_RD lands between the two chunks of the first, third or
       last transaction of a 64-beat non-posted INCR write, so the far end
       drops that transaction. The burst is answered ``SLVERR`` between
       ``CPL_TIMEOUT`` and 2 x ``CPL_TIMEOUT`` + 16 cycles, and later
       non-posted writes of the same and other IDs are answered ``OKAY``
   * - ``credit_drop_np_rd``, ``credit_drop_np_wr``,
       ``credit_drop_np_size7``, ``credit_drop_np_abort``
     - A non-posted 16-beat write of 64-byte beats with a strobe slot in
       every chunk (72 slots), ``CPL_TIMEOUT`` 3,000 at A. Behind its first
       ``NP_DATA`` the far end receives a two-slot ``NP_RD``, a 9-slot
       ``NP_WR`` that starts another write, or a 9-slot ``NP_WR`` of
       ``SIZE`` 7, or that ``NP_DATA`` is cut by an abort beat. The write is
       answered ``SLVERR`` by the timer, and 500 cycles later the same write
       (another ID) reaches the far manager port and is answered ``OKAY``
       within 2,500 cycles, as is a one-beat read. Once both ends are idle,
       the far end's credit counts equal the credits the near end consumed
       plus those of the injected messages, and the near end's available
       credit is back at the grant
   * - ``credit_drop_p_wr``, ``credit_drop_p_size7``
     - The same for a posted 16-beat write ended by an injected ``P_WR`` of
       9 slots, valid or of ``SIZE`` 7, in eight rounds. The write never
       lands, and the same write (another ID) then lands within 2,500 cycles
       in every round
   * - ``credit_drop_random``
     - Random traffic both ways with 24 drops at B: malformed ``NP_RD``,
       ``P_WR`` and ``NP_WR``, data chunks that continue no write, and cuts
       of write messages by an abort beat. Writes ended by a drop are
       expected lost (posted) or answered ``SLVERR`` by the timer, every
       other transaction is answered as the far memory answers, and the
       credit balance of both directions holds at the end
   * - ``latency_cpl_shapes``
     - The two bounds of section 7.5 that start at ``rx_axis``, one burst at
       a time on an idle pair with source beats kept: reads of 1 to 8 beats
       of 4, 16 and 32 bytes and 1 to 4 of 64 bytes, posted and non-posted
       writes of 1 to 8 beats of 16 bytes and 1 to 4 of 64 bytes, and
       non-posted writes of 1 to 4 transactions. Each is repeated with the
       completion's header at A, then the request's header at B, at slots 1
       to 3 behind the tail of a five-slot message
   * - ``latency_cpl_starts``
     - The completion bound of section 7.5 over the same reads and
       non-posted writes, with the completion's header at slots 1 to 3
       behind one-slot messages, so its beat holds 2 to 4 message starts
   * - ``cpl_share_report``
     - A one-beat 4-byte non-posted write (``AWID`` 1, ``AWCACHE`` 0) and
       an INCR read of 16-byte beats (``ARID`` 2) from A, whose completions
       reach A in the receive beats [``CPL_RD``, 3 data] [``CPL_WR``],
       [``CPL_RD``, 2 data, ``CPL_WR``], [``CPL_WR``, ``CPL_RD``, 2 data]
       and [``CPL_RD``, 1 data, ``CPL_WR``]. The completion bound of
       section 7.5 for each
   * - ``cpl_share_starts``
     - The completion bound with the completion's header behind a credit
       update, behind B's read requests and a credit update (two and three
       starts ahead), behind a non-posted write of B, and behind a posted
       write of B with the request relaxed
   * - ``cpl_share_ends``
     - The completion bound for completions that end in a receive beat in
       which one to three later messages start, read and posted write
       requests among them
   * - ``cpl_share_channel``
     - Two to four completions of one channel in one receive beat or in
       consecutive beats, of one or different IDs, alone or with a
       completion of the other channel. The first of each channel is held
       to the bound
   * - ``cpl_share_random``
     - Reads and writes of up to 16 beats both ways through streams that
       pack slots into beats of 1 to 4 at random, with the 200 ns round
       trip and far R interleaving. No write is posted in the first half,
       and every request of the second half is relaxed. Every completion
       is held to the bound, and every shape of a receive beat must occur
   * - ``b_order_down_posted``, ``b_order_down_np``
     - A posted INCR burst of 200 beats of 2 bytes on ID 0, cut by
       ``CTRL.ENABLE`` after its 80th W beat, then a bufferable or
       non-bufferable write of ID 0 accepted while the session is down. Over
       16 rounds, 0 to 15 of the burst's last chunks carry a strobe slot. B of
       ID 0 is the burst's ``OKAY`` and then the write's ``SLVERR``, the write
       is never sent, and every transaction of the burst lands except one
       whose first chunk alone was sent before the end
   * - ``b_order_down_queued``
     - As above, with the later write accepted before the end behind the
       burst. It is answered after the burst, with ``SLVERR`` and never sent
       when the burst was answered while the session was down, and otherwise
       also ``OKAY`` and sent once in the next session
   * - ``b_order_down_random_enable``, ``b_order_down_random_link``,
       ``b_order_down_random_reset``
     - Writes of three IDs (long posted bursts with a strobe slot in half
       their chunks, short posted and non-posted writes) over 12 cuts by
       ``CTRL.ENABLE`` cleared, a link drop or a reset of B. Each cut finds
       112 to 128 beats of a posted burst left, and writes of its ID follow
       while the session is up and while it is down. Every B is checked
       against its write as in section 7.2

7.4 Corner cases
----------------

The corner cases covered are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - INCR split at 16 beats from an unaligned address
     - ``burst_types``, ``t5_read_256``
   * - W before its AW at both AXI4 ports
     - every test
   * - Read data interleaved across IDs at the far port
     - ``mixed_random``
   * - Message cut by a link drop in mid-delivery
     - ``session_drop``, ``mixed_drops``
   * - Access in the first cycle after reset
     - ``reset_a``, ``reset_b``
   * - Tag of a timed-out read wanted by a new read
     - ``t2_timeout_tags``
   * - Stale completion of an ended session
     - ``t1_reset_tags``
   * - Read of a flag before its posted data has reached memory
     - ``producer_consumer``
   * - Write buffer with a later device write of the same ID
     - ``t4_write_buffer_order``
   * - Multi-beat message offered to an idle transmitter, and under
       ``tx_axis`` backpressure
     - ``unit/tl_tx/latency_multi_beat``, ``unit/tl_tx/backpressure_multi_beat``
   * - Completions of one ID out of issue order, lost, or timed out inside a
       split burst
     - ``unit/tl_req/cpl_reorder``, ``unit/tl_req/cpl_lost``,
       ``unit/tl_req/split_write_lost``, ``unit/tl_req/split_read_lost``,
       ``np_split_malformed``
   * - A read and a write completion in one receive beat, and completions
       behind other message starts of their beat
     - ``cpl_share_report``, ``cpl_share_starts``, ``cpl_share_ends``,
       ``cpl_share_channel``, ``unit/tl_rx/rx_cpl_pairs``,
       ``unit/tl_rx/rx_cpl_behind``, ``unit/tl_rx/rx_cpl_packed``,
       ``unit/tl_req/cpl_wr_after_rd``, ``unit/tl_req/cpl_rd_wr_same_cycle``,
       ``unit/tl_req/cpl_mix_latency``
   * - Read completions of several IDs interleaved chunk by chunk, with a
       later read of one ID and a timeout inside a read
     - ``unit/tl_req/rserve_after_chunk``, ``unit/tl_req/rserve_same_id``,
       ``unit/tl_req/rserve_timeout``, ``unit/tl_req/rserve_random``
   * - Credits of messages that the receiver drops while the session is up
     - ``credit_drop_np_rd``, ``credit_drop_p_wr``, ``credit_drop_np_abort``,
       ``credit_drop_random``, ``unit/tl_rx/rx_drop_credit``

7.5 Bench rules taken from the specification
--------------------------------------------

Some checks need a reading of the specification that it does not state in
one place. The bench uses the readings below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Reading
   * - Latency of section 7.5
     - Counted in clock edges from the edge that samples the first event to
       the edge that samples the second. With four register stages a path
       measures 4
   * - No wait of section 5.2 for a completion (section 7.5)
     - The request was relaxed, or no posted write has arrived at the end
       since the run or the directed case began
   * - Completion behind a busy channel (section 7.5)
     - Its bound grows by one cycle for each transfer on its channel after
       its last slot and before its first ``RVALID`` or ``BVALID``, other
       than a transfer of a completion that arrived after it
   * - Start of a path at ``rx_axis`` (section 7.5)
     - The handshake of the beat holding the last slot. Cycles that the
       parser then takes for further message starts of that beat are
       counted, because section 7.5 does not exempt them
   * - Last response before clock gating (section 13)
     - The last transfer on any port of the instance, the slot streams
       included, because credit updates follow the last AXI4 response
   * - Late completion of a retired tag (section 9)
     - Dropped without ``UNEXPECTED``, which counts only tags neither
       outstanding nor retired
   * - Receiver reset in mid-message
     - The stream model drops the rest of the message up to the next start,
       because a receiver that was reset never saw its start
   * - Timeout bound
     - Measured from the request handshake, with 4 cycles for queuing and
       only for probes that found a free tag
   * - First cycle after reset (section 2.2)
     - Reset is released after a rising edge, so the earliest AXI4 valid is
       set at the next edge. A transfer offered then is accepted in the
       second cycle at the latest, 3 edges after the release
   * - Posted or non-posted (section 3.3)
     - A write answered in the cycle of a later write's AW handshake, and a
       write answered locally for a session end, leave the class of later
       writes of that ID open, and such writes are left out of the ordering
       checks
   * - Answer while the session is down (section 8.3)
     - No bound is given for a read's answer "at once" or for a write's wait
       behind the earlier writes of its ID, so the delay is reported and not
       checked
   * - Head of the requester (section 8.3)
     - A write reaches the head no earlier than the last W beat of the write
       before it and no later than that write's answer. A write queued
       behind a burst answered while the session is down is therefore
       answered locally
   * - Quiet time after ``CTRL.ENABLE`` is set (section 8.1)
     - The session is down throughout, so the random order runs take a
       request accepted then as accepted while down

8 Transaction layer system bench
================================

The system bench (``dv/tl_sys``, top module ``tb_tl_sys``) runs two
``pyl_tl`` instances over two ``pyl_link`` instances and the PHY and channel
model of the link benches, with the channel delays of 33 and 34 cycles that
give the 200 ns round trip. Each layer's ``tx_axis`` feeds its link's
``s_axis``, the link's ``m_axis`` feeds the layer's ``rx_axis`` with the abort
bit in ``TUSER[4]``, and each link's ``link_up_o`` drives its own layer's
``link_up_i``. A reset of one end resets its link, its layer and the models
on both of its AXI4 ports together, as the Poissy-LL Transaction Layer
Specification, section 8.4, requires.

8.1 Models and checks
---------------------

The bench holds the models below. Expected values come from the
specifications alone.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Model
     - Function
   * - ``tb_tl_sys_mgr``
     - AXI4 manager on each subordinate port, with the reference memory of
       the far die. It issues bursts of every type and size, narrow and
       unaligned, with sparse strobes, several IDs, bufferable or not, and
       exclusive accesses of the legal shapes. It checks every B and R
       against the reference memory, the same-ID order, ``RLAST`` and the
       response code (``OKAY`` only, or ``SLVERR`` with data 0 around a
       session end)
   * - ``tb_tl_sys_mem``
     - AXI4 memory on each manager port, with ready, read latency, jitter and
       R interleaving across IDs as settings. It checks that every
       transaction arrives exactly once with its fields unchanged, split at
       16 beats as section 3.1 states, with ``AWID`` and ``AxLOCK`` 0 and
       no strobe outside a beat's lanes
   * - ``tb_tl_sys_mon``
     - Message monitor of each slot stream, which records the type, header
       and cycles of every message for the latency and idle figures
   * - ``pyl_tb_apb``
     - Register access to both links and both layers

A read is queued only when no write in flight touches its lines, and a write
only when no read in flight and no write of another ID touches them. Each
read therefore has exactly one expected value, while a read issued after a
posted write's early ``BRESP`` still must return the new data. Relaxed reads
go to a window that is never written, because they may pass posted writes.

8.2 Tests
---------

The runs of ``tests.txt`` are listed below. Every run has a cycle watchdog,
ends with the check that no transaction is missing at either far port, and
reads the error counters of both layers and links.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Run
     - Content
   * - ``tput_write``
     - 1,600 posted 128-byte writes from A as fast as the port takes them,
       always-ready far memory. Bytes a cycle of W data at B's manager port
       over the middle 62% of the run, target 45 (section 7.5)
   * - ``tput_read``
     - 1,600 reads of 128 bytes from A, far memory latency 4 cycles. Bytes a
       cycle of R data at A's subordinate port, target 45
   * - ``latency``
     - Eight single reads, posted writes and non-posted writes on an idle
       session. End-to-end cycles and the share of each layer and link
       against section 7.5 (4 cycles) and the Poissy-LL Interface
       Specification, section 10.2 (24 cycles)
   * - ``mixed_clean``, ``mixed_short``
     - Random traffic in both directions on a clean channel, the second
       without bursts past 16 beats
   * - ``mixed_noisy``
     - 8,000 random requests each way with byte errors at 1e-4 and flit
       corruption at 1e-3, a width change to x2 and back during traffic,
       and a standby period followed by more traffic
   * - ``idle_standby``
     - Random traffic, then no traffic: units other than the registers gated
       within 16 cycles of the last response (section 13), no message but
       one credit update after it, both links in standby within their idle
       count plus 32 cycles
   * - ``peer_reset_a``, ``peer_reset_b``
     - Reset of one end in mid-traffic, with an AR and register reads in the
       first cycle after the release. The other end's ``link_up_o`` falls,
       its requests are all answered, both sessions restart, and new traffic
       completes exactly
   * - ``cross_order``, ``cross_order_chunks``, ``np_write_chunks``
     - Directed steps: a posted write from B, then a read and a non-posted
       write from A, with one-chunk and two-chunk writes, and the two-chunk
       write without the posted write
   * - ``*_posted``
     - The noisy, idle and reset runs on other seeds with every write
       bufferable and no burst past 16 beats

8.3 Results
-----------

The figures below were measured on the seeds of ``tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Figure
     - Measured
     - Target
   * - Posted write throughput, bytes a cycle
     - 52.2
     - 45
   * - Read throughput, bytes a cycle
     - 50.5
     - 45
   * - Read round trip under load, mean cycles
     - 173
     - report
   * - AR handshake to first slot at ``tx_axis``
     - 4
     - 4
   * - AW handshake to first slot, posted and non-posted
     - 4 and 4
     - 4
   * - Last request slot at ``rx_axis`` to ``ARVALID`` or ``AWVALID``
     - 3
     - 4
   * - Last R beat to first completion slot at ``tx_axis``
     - 4
     - 4
   * - Last completion slot at ``rx_axis`` to ``RVALID`` or ``BVALID``
     - 4
     - 4
   * - Link share, request and completion
     - 16
     - 24
   * - AR at A to ``ARVALID`` at B, last R beat at B to ``RVALID`` at A
     - 55 and 59
     - report
   * - Units gated after the later of the last response and the last
       message received, ``idle_standby`` and ``idle_standby_posted``
     - 0 to 14
     - 16
   * - Units gated after the last response alone, ``idle_standby_posted``
     - 14 and 63
     - report
   * - Standby after the last response, end A and end B
     - 343 to 365 and 320 to 387
     - report
   * - Width change under noisy traffic, x8 to x2 and x2 to x8, cycles
     - 147 to 153 and 225
     - report
   * - Flits corrupted in ``mixed_noisy`` and ``mixed_noisy_posted``, and
       retransmissions at A and B
     - 25 to 26, 15 to 20 and 5 to 12
     - report
   * - Peer reset to ``link_up_o`` low at the other end, cycles
     - 118 to 119
     - report
   * - Peer reset to both sessions up again, cycles, with the 1,024-cycle
       quiet time
     - 1,153 to 1,154
     - report
