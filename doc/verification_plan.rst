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

6 Known issues
==============

Each open issue is listed below with its reason. The list is kept equal to
``dv/known_failures.txt`` and the measured shortfalls.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layouts not finished
     - ``pyl_lane_rx``, ``pyl_lane_tx``, ``pyl_link_ctrl``, ``pyl_pwr_mgr``,
       ``pyl_regs``, ``pyl_rx_unpacker`` and ``pyl_tx_encoder`` pass
       ``make pnr``. ``pyl_tx_packer``, ``pyl_rx_decoder``, ``pyl_retry`` and
       ``pyl_rx_tracker`` did not reach the end of detailed routing after two
       attempts each. Their detailed routing needs 8 to 14 GB and one to three
       hours, and the runs were stopped, or in one case (``pyl_retry``) killed
       for memory, on a machine shared with other layouts. Each has positive
       setup and hold slack at both corners on its last finished stage (the
       README gives the figures and the attempts). The tracker's second run
       was stopped in its fifth pass with 887 violations left.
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
     - The draw took two control lines and one data line in every unit, so the
       table holds 20 control and 10 data faults where half of each was asked
       for (section 5).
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
