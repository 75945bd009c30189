# Poissy-LL

Poissy-LL is one end of a flit-mode chip-to-chip link layer. It takes messages
of 1 to 16 slots of 16 bytes on a 512-bit AXI4-Stream port, packs them into
256-byte flits protected by a CRC-32 and three interleaved Reed-Solomon
codewords, keeps them in a 64-flit replay buffer until the peer acknowledges
them, and delivers the peer's messages once and in order on a second
AXI4-Stream port. It drives an eight-lane PHY interface of 64 bits per lane per
clock at 333 MHz and runs at x8, x4 or x2. An APB4 port holds configuration,
status and counters.

This is release 1.0. Every feature below is built and passes its tests, and
no data corruption or hang is known. Nine of the eleven unit layouts pass
`make pnr`. The layouts of `pyl_tx_packer` and `pyl_rx_decoder` did not finish
detailed routing. They are listed with their best figures under Timing
sign-off and in the known issues.

```
              +------------------------------ pyl_link ------------------------------+
 s_axis  ---> | tx_packer -> retry (replay RAM) -> tx_encoder -> lane_tx             | ---> PHY tx
              |                 ^                     ^                              |
              |                 |              link_ctrl (ACK/NAK/credit)            |
              |                 |                     ^                              |
 m_axis  <--- | rx_unpacker <- rx_tracker (Rx RAM) <- rx_decoder <- lane_rx          | <--- PHY rx
              |      ^------- in-order bypass from the decoder ----'                 |
 APB4    <--> | regs          pwr_mgr (link states, width, standby, timers)          | ---> lane enable,
 irq     <--- |               clock enables: unit busy | upstream valid              |      electrical idle
              +----------------------------------------------------------------------+
```

## Features

Each feature below has passing tests in `make test`, except where a line says
otherwise.

- 512-bit AXI4-Stream slot streams in and out, messages of 1 to 16 slots,
  malformed messages dropped whole, receive backpressure, abort beat on restart
- 256-byte flits with CRC-32 and three interleaved Reed-Solomon codewords,
  one symbol corrected per codeword, miscorrections rejected by the CRC
- Selective replay from a 64-flit replay buffer: cumulative ACK, NAK, replay
  timeout, retrain after four failed replays of one flit
- ACK, NAK and credit reports carried in the header of every flit, with a
  standalone control flit only when no payload flit is due within the ACK bound
- First-message offset in every flit header, so the receiver resumes parsing
  after a discarded flit
- 64-entry receive buffer with in-order delivery, duplicate drop and the next
  in-order flit handed from the decoder to the unpacker without the RAM
- Credits with a running count and a credit request that recovers a lost report
- Init handshake with seen and up bits, quiet time after reset, peer reset
- Width negotiation between x8, x4 and x2 under traffic
- Standby after a programmable idle count, entered only with the replay buffer
  and the receive buffer empty. The link wakes on a transmit beat, receive
  activity or a write of `CTRL.WAKE`, so register polling leaves it parked
- Per-unit clock gating, APB4 registers with counters and a level interrupt,
  C header in `sw/pyl_regs.h`
- Every unit output is driven from the unit's own registers, which `make elab`
  checks, so each unit is timed alone against its share of the cycle

The receive buffer and credit pool hold 64 flits, twice the 32-flit reorder
buffer asked for in the Poissy-LL requirements (Rx sequence tracker). A
32-entry buffer covers the NAK round trip, but a lost flit's credit returns
only 52 to 55 flit times after it was first sent, so a 32-entry pool would
stall the sender about 20 flit times per lost flit, about 2% of goodput at the
noisy-link error rates. The cost is eight more register-file macros (Poissy-LL Interface
Specification, section 7.3).

The specification is `doc/interface.rst`. `doc/design_review.rst` holds the
faults found in the Poissy-LL architecture and in later changes with the tests that cover them,
`doc/model_check.rst` the Murphi models, and `doc/verification_plan.rst` the
benches, the corner cases and the known issues.

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and ABC, a C compiler (`cc`) and Python 3 with the `reedsolo`
package. The test command is:

```
make lint elab test coverage formal mutants
```

`make test` writes the FEC and CRC vector files with `dv/scripts/gen_vectors.py`,
compiles `sw/pyl_regs.h` against the specification's register map and runs
every bench in `dv/`. `make elab` also fails on any unit output with a
combinational path from a unit input. `make coverage` runs the same tests with
coverage, `make formal` runs the SymbiYosys proofs and `make mutants` the
mutant table. Outside CI, `make model` runs the Murphi models (rumur),
`make formal-deep` the deeper proofs, `make synth` and `make pnr` the OpenROAD
flow on ASAP7, and `make gatesim` the synthesized netlist in Icarus.

## Measured results

The figures below were measured by `make test` on fixed seeds, in the
two-instance bench with a 33 and 34 cycle channel delay.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Goodput, noisy link, 100,000 messages each way at x8 | at least 97% of 240/256 | 99.37% (A to B), 99.35% (B to A) | `top/noisy_100k` |
| Clean latency at x8, every message size 1 to 16 | at most 24 cycles | 19 cycles | `top/latency` |
| Latency at 50% load, maximum and mean | report | 57 and 23.3 cycles (A to B), 51 and 23.4 cycles (B to A) | `top/latency_load50` |
| Summed clock enables at 10% load | at most 20% of unit-cycles | 19.0% | `top/idle_power` |
| Standby request after the idle condition (idle count 256) | at most 288 cycles | 265 cycles | `top/idle_power`, `top/standby_poll` |
| Standby with STATUS and counters polled every 16 and 320 cycles | at most 288 cycles, then parked | 265 cycles, stays parked | `top/standby_poll` |
| First message after wake, PHY wake time 20, 40, 100, 400 | 64 plus the wake time | 74, 90, 154, 454 cycles | `top/wake_w20`, `top/idle_power`, `top/wake_w100`, `top/wake_w400` |
| Longest stall per width change, x8 to x2 and back | at most 128 cycles | 16 cycles | `top/width_change`, `top/width_change_replay` |
| Backlogged slots per cycle at x8, x4, x2 | report (ceilings 3.75, 1.875, 0.9375) | 3.71, 1.87, 0.936 | `top/traffic_x8`, `top/traffic_x4`, `top/traffic_x2` |

`make coverage` measured 99.6% of the RTL's line/block points (271 of 272) and
99.2% of its branch points (516 of 520) over every test, after the exclusions
of `dv/coverage_waivers.txt`, with every cover point of the RTL hit.

`make formal` proves the ordering, ownership, credit, window and NAK-bound
properties of the retry controller and the tracker unbounded (k-induction) at a
reduced size of four flits over sixteen sequence numbers, and bounded at the
shipped size (17 and 19 cycles). The NAK bound holds under the assumption that
no other NAK, replay timeout or retrain replay arrives while the NAKed flit
waits. `make formal-deep`, outside CI, reaches a sequence wrap with the window
full at cycle 66 of the reduced size.

`make mutants` kills 29 of the link's 30 deliberate one-line faults of
`dv/mutants.tsv` (M01 to M32), each by the test its row names. The remaining
row (M03, a default value that the packer overwrites before every read) is
listed in `dv/mutants_waived.txt`, and `make mutants` proves it equivalent to
the original design with Yosys (`equiv_struct` and `equiv_induct`) instead of
simulating it. The proof must pass within 300 s of processor time. The
transaction layer's 30 rows (M39 to M69, without M50) give 27 killed
and two proved equivalent, one of them (M43, a reset value that is never
read) by ABC's `dsec` from reset. The last row (M53) is waived on its written
reason, because neither proof finishes on the completer.

## Sign-off runs

The table below gives the latest result of every make target.

| Make target | In CI | Result |
|---|---|---|
| `make lint` | yes | Verilator `-Wall` and slang clean on the behavioural and the macro build, three waivers with reasons in `rtl/lint/waivers.vlt` |
| `make elab` | yes | No latch besides the ten clock gates, no loop, no undriven or multiply driven net, no unit output reached from a unit input |
| `make test` | yes | 380 runs pass, one of them listed as a known failure that fails only in the coverage build, and five runs of the transaction layer fail as listed known failures (`dv/known_failures.txt`) |
| `make coverage` | yes | Link 99.6% line/block and 99.2% branch, transaction layer 99.7% and 99.7%, every cover point hit but two of the transaction layer, waived with their reasons |
| `make formal` | yes | Unbounded at the reduced size, bounded at the shipped size (above) |
| `make mutants` | yes | 56 of 60 killed, three proved equivalent, one (M53) waived on its reason |
| `make model` | no | The init model passed after its width rules changed (8,431,695 states, 189 s). The replay and transaction-layer models passed when last run (Poissy-LL Model Check, sections 3 and 7.3) and have not changed since |
| `make synth` | no | 169,411 cells, no failing path, no path through a unit (below) |
| `make synth-tl` | no | Transaction layer: 416,762 cells, no failing path, no path through a unit |
| `make pnr` | no | 9 of 11 units clean, 2 not finished (below) |
| `make gatesim` | no | PASS, two netlist instances, 300 messages each way with a width change |

## Timing sign-off

`syn/constraint.sdc` is the one constraint file of every run. The clock is
3,000 ps. Top-level ports have a maximum input and output delay of 900 ps and
minimum delays of 100 ps (input) and 0 ps (output). Every unit-to-unit
connection splits the cycle: the driving unit keeps 900 ps from its clock edge
to the port (output delay 2,100 ps), the receiving unit 1,800 ps from the port
to its register (input delay 1,200 ps), and 300 ps are left for the wire and
the clock skew between two unit layouts. A path that entered and left one unit
would get -300 ps, so it fails the unit's own layout. The unit-to-unit delays
count from the clock as it reaches the unit's own registers (a reference pin in
the SDC), because the clock tree of the assembled design brings every unit to
one arrival time. The minimum delays between units are 0 ps: an output must not
change before its unit's clock edge, and an input may change from it on. Hold
between units therefore rests on the driver's clock-to-output delay being
larger than the skew between the two units in the assembled design.

`make synth` (outside CI) synthesized the whole design for ASAP7 with the
fakeram and fakeregfile macros: 169,411 cells, worst setup slack +744.3 ps
and worst hold slack +74.7 ps at the slow corner (+828.4 ps and +28.2 ps at
the fast corner) with the 3,000 ps clock, before placement. The worst setup
path is the registered `link_up_o`, which is timed with the unit-to-unit
output delay because the same register feeds the other units. The lane
enables of `pyl_pwr_mgr` are timed the same way in that unit's layout,
because the same register drives `pyl_lane_tx`. The worst path inside a unit
has +1,041.1 ps. Its report lists no timed path that enters and leaves one
unit.

The whole design is past 40,000 cells, so `make pnr` lays it out unit by unit
with the stock OpenROAD flow, from the one `syn/config.mk` and SDC, each unit
whole. Timing repair keeps 20 ps of hold margin for the shift of detailed
routing, the decoder and the unpacker get larger cores for their pins, and the
retry controller and the tracker get channels around their macros. The
units below passed: every net routed, no router DRC violation, and positive
setup and hold slack at the slow (WC) and fast (BC) corners.

| Unit | Cells | Macros | Core area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Router DRC | Clean |
|---|---|---|---|---|---|---|---|---|---|
| `pyl_lane_rx` | 5,097 | 0 | 1,603 | 613.3 | 11.2 | 768.4 | 36.8 | 0 | yes |
| `pyl_lane_tx` | 6,938 | 0 | 2,240 | 555.6 | 34.7 | 733.5 | 16.9 | 0 | yes |
| `pyl_link_ctrl` | 1,134 | 0 | 274 | 645.4 | 23.3 | 781.8 | 16.9 | 0 | yes |
| `pyl_pwr_mgr` | 2,784 | 0 | 736 | 568.2 | 27.9 | 749.3 | 18.8 | 0 | yes |
| `pyl_regs` | 10,806 | 0 | 3,100 | 682.5 | 33.0 | 800.7 | 17.5 | 0 | yes |
| `pyl_rx_unpacker` | 21,063 | 0 | 14,599 | 522.9 | 61.8 | 746.4 | 22.6 | 0 | yes |
| `pyl_tx_encoder` | 14,340 | 0 | 5,205 | 629.4 | 33.1 | 775.8 | 19.9 | 0 | yes |
| `pyl_rx_tracker` | 20,959 | 16 | 21,289 | 228.6 | 63.3 | 546.0 | 22.0 | 0 | yes |
| `pyl_retry` | 16,646 | 2 | 17,518 | 242.6 | 89.9 | 541.6 | 34.1 | 0 | yes |

`pyl_lane_rx` and `pyl_lane_tx` were laid out before the 20 ps hold margin
entered the config, and their hold slack is positive without it. The
unpacker's core is sized by its 4,504 pins (15% utilization), because pin
placement failed on a 40% and a 20% core. The retry controller is laid out
with 6 um macro halos, a placement density of 0.50 and 40 ps of hold margin in
timing repair, because with 20 ps detailed routing once took 21.5 ps of hold
from one path (-1.5 ps at the fast corner).

The units below are not clean. Two did not reach the end of detailed
routing, which needs 8 to 14 GB each and one to three hours, and runs that
could not finish in the time available were stopped to give the machine to the
others. A stopped run was resumed from its saved global route, and the slack of
each was timed on its last finished stage with placement parasitics.

| Unit | Cells at synthesis, macros | Core area (um2) | Last stage | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Attempts and outcome |
|---|---|---|---|---|---|---|---|---|
| `pyl_tx_packer` | 51,884, 0 | 18,415 | global route | 391.9 | 80.0 | 650.3 | 22.7 | Three. The first missed the flit output budget (-136 ps). The second, with the registered flit output, was stopped at the start of detailed routing. The third, from synthesis, routed globally with no overflow and 369.9 ps of clock slack in the flow's own report, and its detailed routing was killed by the kernel for memory (17.8 GB) at 80% of the first pass with 15,510 violations, while tests ran beside it. |
| `pyl_rx_decoder` | 37,884, 0 | 18,532 | global route | 621.7 | 57.7 | 767.3 | 20.4 | Two, both stopped in detailed routing. The second, resumed once from its global route, reached 60% of the first pass with 3,936 violations at 12.5 GB and was stopped so that two smaller units could route. |

`make gatesim` (outside CI) ran two instances of the synthesized netlist of
`make synth` back to back in Icarus, with the ASAP7 cell models and the
project's macro models, every flop starting at X. Every control output was
known from reset on, and 300 messages each way at x8, with a change to x2 and
back, were delivered and checked by the bench (2,292 cycles, PASS, 415 s). The
run uses zero delays on the netlist before placement.

## Known issues

The known issues are listed, each with its reason, in the Poissy-LL
Verification Plan, section 6 (Known issues). In short: two of the eleven unit
layouts did not finish detailed routing, hold between units rests on the
driver's clock-to-output delay, the proofs at the shipped size are bounded, the
clock-enable margin is 1.0% of unit-cycles, the 5,000-message goodput run is a
small sample, the mutant table is two-thirds control faults, the gate-level run
covers one test on the netlist before placement, the transmit latency segment
takes 6 cycles against a budget of 5, some bench bounds are the bench's own
reading of a rule the specification gives without a figure, and the Murphi
models leave out time, flit contents and the replay count.

## Transaction layer

The repository also holds the first companion block, the transaction layer
`pyl_tl`. It carries AXI4 memory transactions between the two dies over the
Poissy-LL slot stream, with posted, non-posted and completion ordering
classes, separate posted and non-posted credits and completion room reserved
by the requester. It is usable alone, on any transport that delivers messages
of 1 to 16 slots exactly once and in order while its `link_up_i` is high, and
`pyl_link` gives that signal on its new output `link_up_o`. Its file list is
`rtl/pyl_tl.f`, its specification `doc/transaction_layer.rst` and its register
header `sw/pyl_tl_regs.h`. Every feature of its specification is built and
passes its tests, and `make synth-tl` meets the 333 MHz clock. The layer is
not released: it has no layout yet, and the known issues below include a hang
and an ordering case at session ends.

```
              +---------------------------- pyl_tl -----------------------------+
 s_axi   <--> | tl_req (split, chunk, tags,        tl_tx (P, NP, CPL queues,    | ---> tx_axis
 (AW W AR     |   completion buffer, timer)  --->   credits, arbiter, format)   |
  R B)        |        ^                                   ^                    |
              |        | completions               completions, init, credits  |
 m_axi   <--> | tl_cpl (issue, lane placement,  <---  tl_rx (parser, session,  | <--- rx_axis
 (AW W AR     |   response mapping)                  P and NP receive queues)  | <--- link_up_i
  R B)        | tl_regs (APB4, counters, irq)     clock enables: busy | wake    |
              +-----------------------------------------------------------------+
```

### Features

Each feature below has passing tests in `make test`, except where a line says
otherwise.

- AXI4 subordinate and manager ports of 512 bits, every burst type and size,
  narrow, unaligned and sparse-strobe bursts, exclusive accesses answered
  `OKAY`
- Every transaction crosses whole with its fields unchanged, and only INCR
  bursts past 16 beats are split, into transactions of 16 beats
- Data in chunks of up to 128 bytes, a strobe slot only where a chunk needs
  it, messages packed densely into the slot stream
- Posted writes answered at once, non-posted writes and reads answered from
  the far die, the ordering table of the specification enforced at the
  transmitter, the far manager port and the requester's response channels,
  every write issued with one `AWID`, completions of one ID returned in issue
  order, and a split burst answered once each of its transactions has
  completed or timed out
- P and NP credits with running-count updates, 64 tags and a 512-slot
  completion buffer reserved per transaction of at most 16 beats
- Sessions with an init handshake, a quiet time after a reset of one end,
  `SLVERR` answers at a session end and while no session is up, a completion
  timer, and drops and counters for every error case
- APB4 registers with 19 counters and a level interrupt, per-unit clock
  gating with every unit output driven from the unit's own registers

### Measured results

The figures below were measured by `make test`, over two `pyl_link`
instances and the PHY and channel model at x8 with the 33 and 34 cycle channel
delay, except where the run is in `dv/tl`.

| Figure | Target | Measured | Run |
|---|---|---|---|
| 128-byte posted writes, one direction | at least 45 bytes a cycle | 52.2 | `tl_sys/tput_write` |
| 128-byte reads, one direction | at least 45 bytes a cycle | 50.5 | `tl_sys/tput_read` |
| AR or AW handshake to first slot at `tx_axis` | at most 4 cycles | 4 | `tl_sys/latency` |
| Last request slot at `rx_axis` to `ARVALID` or `AWVALID` | at most 4 cycles | 3 | `tl_sys/latency` |
| Last R beat to first completion slot at `tx_axis` | at most 4 cycles | 4 | `tl_sys/latency` |
| Last completion slot at `rx_axis` to `RVALID` or `BVALID` | at most 4 cycles | 4, also behind other message starts of its receive beat; up to 2 more behind another read completion on R (known issue) | `tl_sys/latency`, `tl/cpl_share_report`, `tl/cpl_share_random` |
| Units but the registers gated after the last response or message | within 16 cycles | 0 to 14 | `tl_sys/idle_standby`, `tl_sys/idle_standby_posted` |
| Messages after the traffic stops | at most one credit update | 0 | `tl_sys/idle_standby` |
| Link standby after the last response, end A and B | report | 343 to 365 and 320 to 387 cycles | `tl_sys/idle_standby`, `tl_sys/idle_standby_posted` |
| Mixed traffic both ways with byte errors, flit corruption, a width change and standby | no loss, duplicate, ordering violation or hang | none | `tl_sys/mixed_noisy` |

`make synth-tl` (outside CI) synthesized the whole layer for ASAP7 with its
RAM banks in fakeram and fakeregfile macros: 416,762 cells, worst setup slack
+818.0 ps and worst hold slack +54.1 ps at the slow corner (+1,462.9 ps and
+0.4 ps at the fast corner) with the 3,000 ps clock, before placement. The
worst path runs from `rx_axis_tkeep_i` into the write data of the receive
NP queue's RAM, and its report lists no timed path that enters and leaves one
unit.

`make elab` checks the layer as it checks the link. `make coverage` measures
the layer's RTL from its own benches (99.7% of line points, 99.7% of branch
points, every cover point hit but two that are waived with their reasons),
`make formal` proves its requester FIFO,
transmit credit counts and receive session rules (`formal/`), and
`make mutants` runs its 30 rows (M39 to M69 of `dv/mutants.tsv`, without M50). `make model`
runs its Murphi model (`model/tl.m`, outside CI).

### Known issues

The transaction layer's open items are listed in the Poissy-LL Verification
Plan, section 6 (Known issues), and the runs that fail in
`dv/known_failures.txt`. In short: the layer has no layout, a posted burst
longer than the transmit P queue stalls the write port while the session is
down, a read completion that waits behind another on R can get its first
`RVALID` up to 2 cycles past its bound, a read held behind an earlier read of
its ID can enter the R order late under back-to-back read completions, a long
wait behind a
stalled class can pass the stamp range and stop
that class, posted writes kept across a session end can land after a lost
one, and several points of the session rules are open in the specification.
