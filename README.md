# Poissy-LL

Poissy-LL is one end of a flit-mode chip-to-chip link layer. It takes messages
of 1 to 16 slots of 16 bytes on a 512-bit AXI4-Stream port, packs them into
256-byte flits protected by a CRC-32 and three interleaved Reed-Solomon
codewords, keeps them in a 64-flit replay buffer until the peer acknowledges
them, and delivers the peer's messages once and in order on a second
AXI4-Stream port. It drives an eight-lane PHY interface of 64 bits per lane per
clock at 333 MHz and runs at x8, x4 or x2. An APB4 port holds configuration,
status and counters.

This is release 1.0. Every feature below is built and passes its tests, and no
data corruption or hang is known. What remains open is listed under Known
issues, the largest item being the layouts of the packer and the decoder, which
did not finish detailed routing.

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
noisy-link error rates. The cost is eight more register-file macros (section
7.3 of the interface specification).

The specification is `doc/interface.rst`. `doc/design_review.rst` holds the
faults found in the Poissy-LL architecture and in later changes with the tests that cover them,
`doc/model_check.rst` the Murphi models, and `doc/verification_plan.rst` the
benches, the corner cases and the known issues.

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and Bitwuzla, a C compiler (`cc`) and Python 3 with the `reedsolo`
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

`make coverage` measured 99.6% of the RTL's line/block points (267 of 268) and
99.4% of its branch points (499 of 502) over every test, after the exclusions
of `dv/coverage_waivers.txt`, with every cover point of the RTL hit.

`make formal` proves the ordering, ownership, credit, window and NAK-bound
properties of the retry controller and the tracker unbounded (k-induction) at a
reduced size of four flits over sixteen sequence numbers, and bounded at the
shipped size (17 and 19 cycles). `make formal-deep`, outside CI, reaches a
sequence wrap with the window full at cycle 66 of the reduced size.

`make mutants` kills 29 of the 30 deliberate one-line faults of
`dv/mutants.tsv`. The survivor is waived as equivalent, with its reason, in
`dv/mutants_waived.txt`.

## Timing sign-off

`syn/constraint.sdc` is the one constraint file of every run. The clock is
3,000 ps. Top-level ports have a maximum input and output delay of 900 ps and
minimum delays of 100 ps (input) and 0 ps (output). Every unit-to-unit
connection splits the cycle: the driving unit keeps 900 ps from its clock edge
to the port (output delay 2,100 ps), the receiving unit 1,800 ps from the port
to its register (input delay 1,200 ps), and 300 ps are left for the wire
between two unit layouts. A path that entered and left one unit would get
-300 ps, so it fails the unit's own layout. The unit-to-unit delays count from
the clock as it reaches the unit's own registers (a reference pin in the SDC),
because the clock tree of the assembled design brings every unit to one
arrival time, and the 300 ps also cover the clock skew between units. The
minimum delays between units are 0 ps: an output must not change before its
unit's clock edge, and an input may change from it on. Hold between units
therefore rests on the driver's clock-to-output delay being larger than the
skew between the two units in the assembled design.

`make synth` (outside CI) synthesized the whole design for ASAP7 with the
fakeram and fakeregfile macros: 168,908 cells, worst setup slack +1,106 ps and
worst hold slack +75 ps at the slow corner (+1,626 ps and +28 ps at the fast
corner) with the 3,000 ps clock, before placement. Its report lists no timed
path that enters and leaves one unit.

The whole design is past 40,000 cells, so `make pnr` lays it out unit by unit
with the stock OpenROAD flow, from the one `syn/config.mk` and SDC, each unit
whole. The units below passed: every net routed, no router DRC violation, and
positive setup and hold slack at the slow (WC) and fast (BC) corners.

| Unit | Cells | Macros | Core area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Router DRC | Clean |
|---|---|---|---|---|---|---|---|---|---|
| `pyl_lane_rx` | 5,097 | 0 | 1,603 | 459.3 | 11.2 | 691.1 | 36.8 | 0 | yes |
| `pyl_link_ctrl` | 1,207 | 0 | 274 | 525.5 | 3.9 | 725.5 | 25.0 | 0 | yes |
| `pyl_pwr_mgr` | 2,845 | 0 | 750 | 337.9 | 4.7 | 640.6 | 21.4 | 0 | yes |

The other units are not signed off yet. `pyl_tx_packer` misses its output
budget: the best worst setup slack was -136 ps at the slow corner after clock
tree synthesis, on the flit output multiplexer, and the run was stopped there.
`pyl_rx_decoder` (38,000 cells) was in detailed routing with 1,675 router
violations left after its second pass, and `pyl_lane_tx` in detailed
routing, when the runs ended. `pyl_retry`, `pyl_tx_encoder`, `pyl_regs`,
`pyl_rx_tracker` and `pyl_rx_unpacker` have not been taken through the
layout of their current RTL.

`make gatesim` (outside CI) ran two instances of the synthesized netlist of
`make synth` back to back in Icarus, with the ASAP7 cell models and the
project's macro models, every flop starting at X. Every control output was
known from reset on, and 300 messages each way at x8, with a change to x2 and
back, were delivered and checked by the bench (2,292 cycles, PASS). The run
uses zero delays on the netlist before placement.

## Known issues

The known issues are listed, each with its reason, in section 6 of
`doc/verification_plan.rst`. In short: the packer's layout misses its output
budget and the layouts of several units are not finished, the proofs at the
shipped size are bounded, the clock-enable margin is 1.0% of unit-cycles, the
minimum input delay between units pads hold more than needed, and the
gate-level run covers one test on the netlist before placement.
