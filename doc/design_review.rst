.. =============================================================================
.. design_review.rst : Faults found in the architecture and their fixes
.. =============================================================================

=============
Design Review
=============

1 Method
========

The Poissy-LL architecture was reviewed against the Poissy-LL requirements
before design work started, by reviewers with no part in it. They worked
concrete cases through it (operations that meet on one state, full queues,
errors and resets in mid-operation) and recomputed its budgets. A second review
followed later. Each fault that held is listed below with its fix and the test
or run that covers it. Section numbers are those of the Poissy-LL Interface
Specification. The test names are those of ``dv/top/tests.txt`` (prefix
``top/``), ``dv/peer/tests.txt`` (prefix ``peer/``) and the unit benches in
``dv/unit`` (prefix ``unit/`` and the bench).

2 Findings
==========

The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Init answers never stop. Each up end answers the other's init flit, so
       init flits take 4 to 16% of the link forever and standby is never
       reached.
     - High
     - Init flits carry an up bit. An up end answers only init flits with
       seen set and up clear (section 8.2).
     - ``top/no_init``, ``peer/link_up``, ``unit/pwr_mgr/pwr_bringup``
   * - 2
     - Valid forced low between flits costs a cycle per flit, which leaves 80%
       of the ceiling at x8.
     - High
     - Flits go back to back with valid held high, and the receiver counts a
       flit's cycles from its first valid cycle (section 6).
     - ``unit/lane/lane_x8`` and the other lane runs, ``top/noisy_100k``
   * - 3
     - Standby is entered with received flits undelivered. A frozen receive
       port duplicates or withdraws a beat, and the sender waits forever for
       credit.
     - High
     - Standby also requires an empty receive buffer, nothing waiting at the
       receive port and an empty packer (section 8.5).
     - ``top/standby_stall``
   * - 4
     - A standby announcement flit wakes a peer that already parked, so the
       ends wake each other forever.
     - High
     - No flit announces standby. Each end parks on its own.
     - ``top/idle_parked``
   * - 5
     - A 16-slot message misses the 24-cycle latency with whole-message
       delivery through the receive RAM.
     - High
     - Slots are delivered as their flits are verified, the next in-order
       flit bypasses the RAM, and a message cut by a restart ends with an
       abort beat.
     - ``top/latency``, ``peer/peer_reset``
   * - 6
     - One message per AXI4-Stream beat caps uniform traffic at 3.4 slots a
       cycle, below the 3.75 the link carries at x8.
     - Medium
     - Both ports carry a slot stream with per-slot start marks (section 3).
     - ``unit/packer/pack_throughput``, ``top/noisy_100k``
   * - 7
     - Eager flit closing sends one message per flit at 10% load and puts the
       clock enables at 21 to 27%.
     - High
     - The packer coalesces under load with the hold H (section 10.1).
     - ``top/idle_power``
   * - 8
     - A reset of one end while the link runs narrow is never recovered,
       because the survivor cannot hear x8 init flits on disabled lanes.
     - High
     - Init flits always go at x2 on lanes 0 and 1, and a reset or restart
       returns to x2 before the width is negotiated again.
     - ``top/reset_a_x8``, ``top/reset_b_x8``, ``top/reset_a_x2``,
       ``top/reset_b_x2``
   * - 9
     - When only the direction carrying ACKs fails, the healthy sender retrains
       forever and the broken direction never does.
     - Medium
     - A retraining end sends ``RETRAIN`` and the receiving end retrains its
       own transmitter too (section 7.7).
     - ``top/retrain_stuck_data``, ``top/retrain_stuck_valid``
   * - 10
     - The wake bound assumed that the peer's parked receiver wakes at once. A
       slow receiver loses the first flit.
     - Medium
     - The PHY's wake time is end to end (section 8.5).
     - ``top/wake_w20``, ``top/wake_w100``, ``top/wake_w400``
   * - 11
     - A 6-bit NAK offset cannot name ACK + 64, so with the window full that
       flit waits a whole extra round trip.
     - Low
     - The NAK offset is 7 bits.
     - ``peer/nak_offset64_rx``, ``peer/nak_offset64_tx``,
       ``unit/rx_tracker/trk_directed``
   * - 12
     - With "the narrower wins" the losing end kept repeating its request and
       the link could settle wide.
     - Low
     - The end whose request lost drops it, or takes the winning width for it
       once it was offered (section 8.4).
     - ``top/width_cross``, ``unit/pwr_mgr/pwr_crossing``
   * - 13
     - A lost credit report is never repeated. With every flit acknowledged,
       no credit and the peer in standby, both ends wait forever.
     - High
     - A sender that waits for credit past the credit timeout sends
       ``CREDIT_REQ``, repeats it, and retrains after four without credit
       (section 7.3).
     - ``peer/credit_req``
   * - 14
     - A reset end is brought up by its peer's old init answer, accepts old
       payload, and then drops the peer's new flits as duplicates, so four
       flits are retired without delivery.
     - High
     - After its own reset an end stays in QUIET for longer than a round trip,
       ignoring every received flit (section 8.2).
     - ``peer/old_session_init``, ``peer/dut_reset``, ``peer/dut_reset_x2``,
       ``unit/pwr_mgr/pwr_bringup`` (quiet time)
   * - 15
     - An awake end transmits into a peer receiver that the PHY parked when
       the peer entered standby, and the flit is lost.
     - Medium
     - The PHY parks a receiver only while the peer's transmitter is in
       electrical idle (section 8.5).
     - ``top/wake_w20``, ``top/wake_w100``, ``top/wake_w400`` for the wake
       bound only. The PHY model never parks a receiver, so no run transmits
       into a parked one.
   * - 16
     - The initiator of a widening sends its request before its own new lanes
       are ready, so the responder's wide flits are lost for up to the
       difference of the two ready times.
     - High
     - The initiator waits until every new lane of its own is ready before it
       sends the request (section 8.4).
     - ``unit/pwr_mgr/pwr_width`` (unequal ready times), ``top/width_change``
   * - 17
     - The coalescing hold keeps the tail of a two-flit message waiting for H
       cycles, which breaks the latency bound.
     - High
     - The departure of the flit that carried the same message's head does
       not count for the hold (section 10.1).
     - ``top/latency``

Row 11 is covered at both ends of the link. In ``peer/nak_offset64_rx`` the
DUT must NAK the last flit of a full receive window at offset 64 while its ACK
stays before a lost first flit. In ``peer/nak_offset64_tx`` the DUT must send
again exactly the flit that a peer header names at offset 64, and ignore
offsets 65 and 127. Both runs place the window once from ACK 1023 and once
across the sequence wrap.

The model check of bring-up and width negotiation, and the design of the
width negotiation, found the faults below in the first written specification.
They changed the width negotiation of the Poissy-LL architecture, section 6
(Link states and power), and the changed rules were checked by the same model.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - A repeated width request still in flight after both ends settled is
       taken as new. One end drops its own request, and the ends settle at
       different widths with nothing outstanding.
     - High
     - Requests carry a tag bit. A request with the tag last answered is
       acknowledged again and changes nothing, and an acknowledge completes a
       request only when width and tag match (sections 4.3 and 8.4).
     - ``unit/pwr_mgr/pwr_width_late_repeat``, ``unit/pwr_mgr/pwr_stale_ack``,
       ``model/init.m``
   * - 19
     - A width write while a request is outstanding withdraws the request
       after the peer has already switched.
     - High
     - One request per end. A write is held until the request completes.
     - ``unit/pwr_mgr/pwr_width_replaced``, ``unit/pwr_mgr/pwr_held_discarded``
   * - 20
     - With the tag rule, a peer's request that follows one this end ignored
       can carry the tag last answered and be taken for a repeat, so the peer
       switches onto lanes this end has turned off.
     - High
     - An end that ignores a wider request forgets the tag it answered last.
     - ``unit/pwr_mgr/pwr_tag_after_ignore``
   * - 20a
     - A request dropped for a narrower crossing request after it left, or
       lost on the wire before it was dropped, leaves the end's next request
       with the tag the peer answered last, so the peer takes it for a repeat
       and one direction runs on lanes the other end has turned off. A
       re-acknowledged late repeat can also complete a later request of the
       same width and tag.
     - High
     - The tag toggles from the last request sent. A request offered for
       transmission that meets a narrower crossing request stays outstanding
       with its tag and takes the winning width, and only a first attempt
       still waiting for its lanes is dropped (section 8.4). The model gained
       request ids that only its checks read.
     - ``unit/pwr_mgr/pwr_tag_lost_dropped``,
       ``unit/pwr_mgr/pwr_tag_stale_reack``, ``top/width_tag_widen``,
       ``top/width_tag_narrow``, ``model/init.m``

Two later changes were reviewed the same way: the wake rule, under which an
APB access no longer wakes the link, and registered unit boundaries, under
which every unit output comes from the unit's own registers so that each unit
can be laid out and timed alone. The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - A driver that polls ``STATUS`` or a counter wakes a parked end on every
       access and restarts its idle count, so a poll faster than the idle
       count keeps the link out of standby for good.
     - High
     - An APB access clocks the register unit only. The link wakes on a
       transmit beat, receive activity or a write of 1 to ``CTRL.WAKE``
       (section 8.5).
     - ``top/standby_poll``, ``unit/pwr_mgr/pwr_wake_bit``,
       ``unit/regs/regs_wake``
   * - 22
     - The transmit ready crossed the lane adapter, encoder and retry
       controller to the packer and the manager's timers in one cycle. Layout
       unit by unit times each unit alone, so the path was never timed after
       placement.
     - High
     - Every unit output comes from the unit's own registers. Each unit-to-unit
       connection splits the cycle between driver (900 ps) and receiver
       (1,800 ps), with 300 ps for the wire.
     - ``make elab`` (no unit output with a combinational path from a unit
       input), the crossings section of ``make synth``, and ``make pnr``,
       which does not yet pass for every unit (see 3 Status)
   * - 23
     - Registered link-control fields go stale while the link controller's
       clock is off, because the tracker's ACK, NAK and credit are levels. A
       credit returned after a receive stall goes unreported past the ACK
       bound, and a NAK that moved in flight can be marked sent for the wrong
       flit.
     - High
     - The tracker pulses ``lc_update_o`` after its ACK, NAK or credit moves,
       which wakes the link controller. The NAK-sent pulse carries the
       sequence number it sent.
     - ``unit/rx_tracker/trk_stale_nak``, ``top/standby_stall`` (receive
       sink stalled past the idle count, then released), ``top/idle_power``
   * - 24
     - A sender whose clock is off while it holds a valid misses the ready and
       offers the same transfer twice.
     - High
     - Every unit keeps ``busy_o`` high while it holds an output valid or
       pulse. The top level asserts that the packer, retry controller,
       encoder, tracker and unpacker are clocked while they hold a valid that
       waits for a ready, and that the link controller, encoder, both lane
       units, decoder, tracker, unpacker and register unit are clocked in
       every cycle one of their pulses is high. Levels that stand for state
       (the tracker's NAK, the link controller's control-flit request) may be
       held while the clock is off. The manager is never gated.
     - ``a_*_clocked`` and ``a_*_pulse_clocked`` of ``pyl_link`` in every
       top-level and peer run
   * - 25
     - A ready computed from registered state leaves a one-cycle gap per flit,
       80% of the ceiling at x8.
     - Medium
     - The encoder takes a two-entry skid buffer, and the retry controller
       raises its registered flit ready while the last beat is in flight, so
       every handshake still moves one transfer per cycle.
     - ``top/traffic_x8``, ``top/noisy_100k``
   * - 26
     - An APB access phase that spans the release of reset decodes nothing in
       its setup phase, so a read returns 0 and an unmapped access gets no
       ``PSLVERR``.
     - Medium
     - The register unit decodes in any selected cycle with no decode for the
       transfer yet, and ``pready_o`` follows the decode (section 13).
     - ``unit/regs/regs_reset_span``
   * - 27
     - A read of ``STATUS`` right after a ``CTRL.TARGET_WIDTH`` write shows the
       old width and ``WIDTH_BUSY`` clear, and a write held in standby never
       shows, so a driver polling ``WIDTH_BUSY`` exits at once.
     - Medium
     - ``WIDTH_BUSY`` is held from the cycle after the write until the width is
       in force, including while the write is held (section 11.2).
     - ``unit/regs/regs_width_busy``, ``unit/pwr_mgr/pwr_width_busy``
   * - 28
     - Events between the expiry of the idle count and the electrical-idle
       request were unspecified, so a wake write there could be lost.
     - Medium
     - They cancel the entry, and a wake event after the request is kept until
       the acknowledge (section 8.5).
     - ``unit/pwr_mgr/pwr_standby_race`` for a transmit beat at the expiry,
       ``top/standby_wake_race`` and ``top/standby_wake_race_i40`` for a
       ``CTRL.WAKE`` write on every cycle of the window
   * - 29
     - The clock enables moved to the top level, but the testbench read them
       at the manager's old output, which would understate the figure.
     - Medium
     - The enables are the net ``unit_en`` of ``pyl_link``, which feeds the
       clock gates and is what the testbench reads (section 8.6).
     - ``top/idle_power``
   * - 30
     - The register header had no ``CTRL.WAKE`` field.
     - Low
     - The field is in ``sw/pyl_regs.h``.
     - ``unit/regs/regs_wake`` checks bit 9, the position the header gives,
       and the header check of ``make test`` (``dv/sw/pyl_regs_check.c``)
       compiles the header against the register map.
   * - 31
     - A write of 1 to ``CTRL.WAKE`` that reached the manager in the cycle the
       idle count expired was lost. The expiry started the entry although the
       wake had just cleared the idle condition, and the end parked and
       stayed parked.
     - High
     - The expiry starts the entry only while the idle condition holds, and
       the manager asserts that a wake event in that cycle or during the
       entry cancels it.
     - ``top/standby_wake_race``, ``top/standby_wake_race_i40``,
       ``a_wake_cancels_entry`` of ``pyl_pwr_mgr``
   * - 32
     - A reset of 3 cycles, shorter than the PHY's answer to the
       electrical-idle request raised in reset, dropped the request in the
       cycle the acknowledge rose. The end then sent init flits while the
       acknowledge was high.
     - High
     - After reset the manager keeps the request until it is acknowledged and
       leaves QUIET only with it released.
     - ``top/reset_short_a3``, ``top/reset_short_b3``, ``top/reset_short_a2``,
       ``a_hold_in_eidle`` and ``a_quiet_in_eidle``
   * - 33
     - The specification bounded the start of a retired flit's retransmission
       by 12 cycles after the ACK's flit at every width. A retransmission
       handed to the encoder just before the ACK took effect leaves a flit
       time later at x4 and x2 (14 and 22 cycles measured).
     - Low
     - The bound is 8 cycles plus one flit time (12, 16 and 24 cycles). The
       receiver drops the duplicate, so nothing is lost either way.
     - ``peer/ack_cancels_replay``, ``peer/ack_cancels_replay_x4``,
       ``peer/ack_cancels_replay_x2``

The budget figures of the Poissy-LL architecture listed below were recomputed
and held.

- The NAK round trip (about 28 flit times at x8), the credit and replay
  occupancy of a lost flit (52 to 55 flit times, within 64) and the cost of a
  32-entry credit pool (about 2% of goodput), in section 5 (Ordering, flow
  control and replay).
- The 48-bit header, in section 3 (Flit format).
- The width-change stall while traffic continues at the old width, in section
  6 (Link states and power).

3 Status
========

The ``top/``, ``peer/`` and ``unit/`` runs named above belong to ``make test``,
and the assertions of row 24 are checked in its top-level and peer runs.
``make elab`` (row 22) runs in CI beside ``make test``. Both pass at this
release.

The other runs are outside CI. The crossings section of ``make synth`` (row 22)
finds no path through a unit. ``make pnr`` (row 22) passes for the units
listed in the README, and the units whose layouts did not finish are listed in
the known issues. The Murphi model ``model/init.m`` (row 18) passes in
``make model``. Row 15 is covered only in part, as stated above.
What remains open is in the Poissy-LL Verification Plan, section 6 (Known
issues).

4 Transaction layer
===================

4.1 Method
----------

The transaction-layer architecture was reviewed in the same way before its RTL
was written, by a reviewer with no part in it who had the Poissy-LL
requirements and the link's stream and restart rules. Its budgets held: 53.3
bytes a cycle for eight data slots in nine at 3.75 slots a cycle, credit
traffic under 1%, and four register stages for each 4-cycle latency path.
Writing the specification from the reviewed plan turned up three more faults
(rows T7 to T9), and the Murphi model of the layer's protocol found three
(rows T6, T10 and T11). Section numbers in this part are those of the Poissy-LL
Transaction Layer Specification. Test names carry the prefix ``tl/`` for the
transaction layer's bench (``dv/tl``) and ``unit/`` and the bench for its
unit benches.

4.2 Findings
------------

The findings are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Work from an ended session leaks into the next. One end is reset alone,
       a new session starts, the reset end reuses tag 7, and the other end's
       old read for tag 7 returns and is delivered as the new read's data. Its
       init also advertises full capacity while its P queue still holds old
       writes, so the reset end overruns it.
     - Data corruption
     - At a session end an end still issues its whole queued posted writes,
       drops queued NP requests and completions, discards the responses of
       transactions already issued, and sends or answers init only when its
       receive queues are empty and nothing is outstanding at its manager port
       (sections 8.2 and 8.3).
     - ``tl/t1_reset_tags``, the Murphi model ``model/tl.m``
   * - T2
     - Timed-out tags are lost for the session. With 64 tags and a target
       slower than the completion timeout, 64 probes retire every tag and every
       later non-posted request waits forever.
     - Hang
     - A timed-out tag stays retired only until its late completion's last
       chunk arrives and is dropped, or the session ends (section 9).
     - ``tl/t2_timeout_tags``, ``unit/tl_req/timeout``
   * - T3
     - Device (Non-modifiable) bursts were split at 128-byte windows and WRAP
       and FIXED bursts rewritten, which AMBA AXI4 forbids for Non-modifiable
       transactions.
     - Protocol violation
     - Every transaction crosses whole with its fields unchanged and the far
       port issues exactly one AW or AR. Only INCR bursts past 16 beats are
       split. Data travels in chunks of up to 128 bytes (section 3).
     - ``tl/t3_device_bursts``, ``unit/tl_req/split_chunk_random``
   * - T4
     - Posted and non-posted writes were issued with two fixed AWIDs. A
       bufferable write gets an early response from a far write buffer, a
       later device write of the same original ID overtakes it under the
       other ID, and the device starts on stale data.
     - Ordering violation
     - Every write, posted or not, is issued with one fixed AWID (section 5.2).
     - ``tl/t4_write_buffer_order``
   * - T5
     - Room for a whole burst was reserved before the AR was accepted. A
       256-beat narrow read needs 256 entries against a buffer of about 128,
       so the AR is never accepted and every later AR waits behind it.
     - Hang
     - The AR is accepted first, and room and a tag are reserved per
       transaction of at most 16 beats before it is sent (section 6.3).
     - ``tl/t5_read_256``, ``unit/tl_req/read_256_narrow``,
       ``unit/tl_req/read_256_full``
   * - T6
     - An end reset within a round trip of sending its init takes the peer's
       answer to that init for the answer to its new one. The peer, which
       answered only after draining its old session, then restarts on the new
       init, while credit updates and completions of the first pairing reach
       it in the second: credits are overdrawn and a completion can be
       matched to a new read on the same tag. Found by the Murphi model.
     - Data corruption
     - Init is answered at once and grants the credits free at the first
       init of the attempt, which every later init of the attempt repeats,
       and an end drops every message for a quiet time of 1,024 cycles after
       its own reset, so an answer to an init sent before the reset arrives
       during it (sections 6.1, 8.1 and 8.3).
     - The Murphi model ``model/tl.m``, ``unit/tl_rx`` session runs
   * - T7
     - Narrow beats packed several to a slot make a completion that the far
       completer closes early, when the far fabric interleaves R, start in
       the middle of a slot. Storing it needs a byte-masked write into the
       completion buffer, which the RAM macros do not have.
     - Medium
     - A narrow beat takes a whole slot, so every chunk starts and ends on a
       slot boundary (section 3.2).
     - ``unit/tl_cpl/interleave``, ``unit/tl_req/read_256_narrow``
   * - T8
     - A posted write whose first chunk left before a session end had its
       later chunks sent in the next session, where the receiver took them
       for a new write.
     - Data corruption
     - The transmitter drops the rest of a posted transaction whose first
       chunk already left, the receiver drops a partial posted transaction at
       its queue's tail, and a data chunk that does not continue the write in
       progress is malformed (sections 4.4 and 8.2).
     - ``unit/tl_tx/session_end``, ``tl/session_drop``
   * - T9
     - A write whose AW the completer issues at its first chunk cannot finish
       its W burst when the session ends before the other chunks arrive.
     - Hang
     - The completer issues a write's AW only once every chunk of the
       transaction is in the receive queue (section 7.4).
     - ``unit/tl_cpl/session_end_midtraffic``, ``tl/session_drop``
   * - T10
     - An end reset just after it received the peer's init loses it and
       sends its own. The peer, which had already sent its init, goes up on
       it without answering, and the reset end waits for an init that never
       comes. Found by the Murphi model.
     - Hang
     - Every init with the reply bit clear is answered, also by an end that
       has already sent its own, and an answer received while up is ignored
       (section 8.1).
     - The Murphi model ``model/tl.m``, ``unit/tl_rx`` session runs
   * - T11
     - Two reads of one ID wait at a slow target, and the completion timer of
       the younger one expires first. Its ``SLVERR`` then leaves ahead of the
       older read's response, against the order of one ID. Found by the
       Murphi model.
     - Ordering violation
     - The timer watches only the oldest outstanding transaction in issue
       order, so answers keep request order within an ID (section 9).
     - The Murphi model ``model/tl.m``, ``unit/tl_req/timeout``

4.3 Status
----------

The ``tl/`` and ``unit/`` runs named above belong to ``make test`` and pass.
Row T1 is also covered by ``tl/t1_reset_mix_a``, ``tl/t1_reset_mix_b`` and
``unit/tl_cpl/stale_reads``, in which the first reads of a new session reach
the completer behind slow reads of the ended session.
The Murphi model ``model/tl.m`` (rows T1, T6, T10 and T11) passes in
``make model``, outside CI, at the reduced size and with the abstractions
stated in the Poissy-LL Model Check, section 7.

4.4 Review of the session rules
-------------------------------

The session-end rules of the specification (sections 8.2 and 8.3), its credit
counts across a session end and the stamp range were reviewed again once the
RTL was written, in the same way, by a reviewer who read the specification
but neither the RTL nor the benches. The review found the faults below, which
are numbered on from the first review. Where the fix column says that the
fault is open, it is listed in the known issues of the Poissy-LL Verification
Plan, and where a run is named for an open fault, that run is listed as a
known failure.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T12
     - ``CTRL.ENABLE`` is cleared and set again within a round trip of the
       opening init. The peer answers the first init, comes up, then takes
       the second for a restart, so it keeps two sessions where this end
       keeps one. A read of the peer's first session that reuses a tag can
       then be answered with the data of an older read, and the credit
       counts of the two ends disagree.
     - Data corruption
     - Setting ``CTRL.ENABLE`` starts the quiet time of a reset, and a
       disabled end drops every init (sections 8.1 and 8.4).
     - ``tl/rv_enable_toggle``, ``unit/tl_rx/rx_enable_quiet``, the proof
       ``tl_rx_session`` of ``make formal``
   * - T13
     - The init after a session end grants only the free part of each
       queue, and the credits held by old work come back in the counts of the
       new session. The sender cannot tell them from the credits of its own
       messages, so ``P_LOST`` can stay unchanged when posted writes of the
       new session are lost.
     - Silent data loss
     - The init carries ``P_HELD``, the P header credits held back for work
       of an ended session, and returned header credits pay for that work
       first (sections 4.3, 6.1 and 8.2).
     - ``unit/tl_tx/grant_withheld``, ``unit/tl_tx/grant_withheld_cut``,
       ``tl/p_kept_link``, ``tl/p_kept_enable``, ``tl/p_kept_reset``
   * - T14
     - A posted write kept in the transmit P queue across a session end lands
       after an earlier posted write that was lost in the transport, so a flag
       can be seen set with old data.
     - Ordering violation
     - Open. Software must treat ``P_LOST`` as data loss, as the Poissy-LL
       Model Check, section 7, already records.
     - ``tl/p_kept_link``, ``tl/p_kept_enable``, ``tl/p_kept_reset`` (the
       count)
   * - T15
     - An entry waits at the head of a queue while more than 2^15 posted
       messages start, for example an NP write held for about 100 us without
       NP credit while small posted writes stream. Its stamp is then judged
       unsatisfied for good and its class stops.
     - Hang
     - Open. A judgement that stays satisfied once made, or a count per
       entry of the earlier posted messages still pending, would remove the
       range limit.
     - None
   * - T16
     - A posted transaction cut by a session end after its first chunk has
       its other chunks dropped. If dropped chunks never count as started,
       stamps taken after them wait for posted messages that never come.
     - Hang
     - A P message dropped from the transmit queue at a session end counts as
       left for the stamps (section 5.2).
     - ``tl/rv_p_drop_stamp``
   * - T17
     - A whole NP write is offered to the completer at a session end and is
       then issued, as the stale-marking rule asks, while its other chunks are
       dropped with the receive NP queue. Its W burst can never finish.
     - Hang
     - A non-posted write whose first message the completer had not taken is
       dropped whole with the receive NP queue, and one it had taken is kept
       whole and issued (section 8.2).
     - ``tl/rv_np_write_offered``
   * - T18
     - The peer restarts in the middle of a non-posted write whose data is
       still arriving. If the chunks formed after the end are sent in the new
       session, the peer counts them as ``MALFORMED`` and the sender loses
       their credits.
     - Credit loss
     - The requester takes and discards the W beats of the cut transaction
       and sends none of its chunks after the end (section 8.2).
     - ``tl/rv_np_write_restart``
   * - T19
     - A long posted burst is cut by ``CTRL.ENABLE`` cleared while its data
       is still arriving. Its kept chunks fill the transmit P queue, and
       ``WREADY`` stays low while the session stays down, so later writes
       wait instead of being answered ``SLVERR``.
     - Hang
     - Open. The specification needs a rule for the chunks that do not fit
       in the transmit P queue while the session is down.
     - ``tl/rv_posted_cut_down``, ``tl/p_burst_down``
   * - T20
     - The 1,024-cycle quiet time after a reset assumes about 500 cycles each
       way, but a lost flit with no flit after it is recovered only by the
       link's replay timeout. An init answer sent before the reset can then
       arrive after the quiet time and be taken for the answer to the new
       init.
     - Data corruption
     - Open, with the quiet time bound of the known issues.
     - None
   * - T21
     - The idle-gating bound of 16 cycles after the last response and the
       last message received can end before a credit update that the update
       bound allows 24 cycles after a freeing.
     - Test figure
     - The bound now also counts from the start of the last credit update
       (section 13).
     - ``tl_sys/idle_standby``, ``tl_sys/idle_standby_posted``
   * - T22
     - A long posted burst of one ID is cut by a session end, and its last
       chunk waits for room in the transmit P queue, which holds the chunks
       kept for the next session. A write of the same ID accepted while the
       session is down is answered ``SLVERR`` at once, ahead of the burst's
       ``OKAY``, against the B order per ID of section 5.2.
     - Wrong answer
     - A write answered locally now waits for the answers of the earlier
       writes of its ID (section 8.3).
     - ``tl/b_order_down_posted``, ``tl/b_order_down_np``,
       ``tl/b_order_down_random_enable``, ``tl/b_order_down_random_link``,
       ``unit/tl_req/posted_held_down``
   * - T23
     - A non-posted 16-beat write is ended by a new request of its class
       (section 4.4). The receive queue takes back the ended write's room
       but frees none of its credits, so the peer's NP class stays short of
       room for a whole 16-beat write for the rest of the session, and the
       next such write and every non-posted request behind it wait.
     - Hang
     - A P or NP message that the receiver drops while the session is up
       frees the credits its sender used for it (section 6.2).
     - ``tl/credit_drop_np_rd``, ``tl/credit_drop_np_wr``,
       ``tl/credit_drop_np_size7``, ``tl/credit_drop_np_abort``,
       ``tl/credit_drop_p_wr``, ``tl/credit_drop_p_size7``,
       ``tl/credit_drop_random``, ``unit/tl_rx/rx_drop_credit``
   * - T24
     - A read and a write completion share a receive beat, or a completion
       follows other message starts in its beat. The parser takes one start
       a cycle and the requester serves one completion at a time for R and B
       together, so the first ``RVALID`` or ``BVALID`` comes up to 8 cycles
       after the completion's last slot.
     - Latency
     - The parser takes every completion of a beat in the cycle the beat is
       taken (section 6.3), the requester takes read and write completions
       on separate streams and serves R and B apart (section 14), and
       section 7.5 leaves out the cycles a completion waits on its busy
       channel.
     - ``tl/cpl_share_report``, ``tl/cpl_share_starts``,
       ``tl/cpl_share_ends``, ``tl/cpl_share_channel``,
       ``tl/latency_cpl_starts``, ``unit/tl_rx/rx_cpl_pairs``,
       ``unit/tl_rx/rx_shape_latency_packed``, ``unit/tl_req/cpl_wr_after_rd``
   * - T25
     - A read of one ID arrives in two completions with a completion of
       another ID between them. The requester keeps the first read in
       service until its second completion arrives, so the other ID waits
       for a completion that arrived after it, against section 5.2.
     - Latency
     - The R return serves one completion at a time in arrival order, and a
       later read of one ID waits until the earlier read of that ID has all
       its completions (section 5.2). Open in part: a held read enters the
       order late under back-to-back read completions (known issues).
     - ``unit/tl_req/rserve_after_chunk``, ``unit/tl_req/rserve_same_id``,
       ``unit/tl_req/rserve_timeout``, ``unit/tl_req/rserve_random``,
       ``tl/cpl_share_random`` and ``unit/tl_req/rserve_random_reorder_8``
       (listed known failures, see the known issues)

The review also listed points on which the specification gives no rule that
verification needs: the event of setting ``CTRL.ENABLE`` and an init received
while disabled, whether the session counts as up between the peer's init and
the answer, the update bound for credit freed while the session is down, the
largest grant, which unsent chunks of a split posted burst are kept, the
choice for a burst with no tag at a session end, the event that the
completion-timer bound measures, the unit of ``P_LOST``, a credit update
queued at a session end, and the far read latency under which the read
throughput is measured. They are listed in the known issues until the
specification settles them.
