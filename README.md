# Poissy-LL

Poissy-LL is one end of a flit-mode chip-to-chip link layer. It takes messages
of 1 to 16 slots of 16 bytes on a 512-bit AXI4-Stream port, packs them into
256-byte flits protected by a CRC-32 and three interleaved Reed-Solomon
codewords, keeps them in a 64-flit replay buffer until the peer acknowledges
them, and delivers the peer's messages once and in order on a second
AXI4-Stream port. It drives an eight-lane PHY interface of 64 bits per lane per
clock at 333 MHz and runs at x8, x4 or x2. An APB4 port holds configuration,
status and counters.

```
              +------------------------------ pyl_link ------------------------------+
 s_axis  ---> | tx_packer -> retry (replay RAM) -> tx_encoder -> lane_tx             | ---> PHY tx
              |                 ^                     ^                              |
              |                 |              link_ctrl (ACK/NAK/credit)            |
              |                 |                     ^                              |
 m_axis  <--- | rx_unpacker <- rx_tracker (Rx RAM) <- rx_decoder <- lane_rx          | <--- PHY rx
              |                                                                      |
 APB4    <--> | regs          pwr_mgr (link states, width, standby, timers, clock    | ---> lane enable,
 irq     <--- |                        enables)                                      |      electrical idle
              +----------------------------------------------------------------------+
```

## Features

Each feature below has passing tests in `make test`. The known-issues list of
the verification plan names what is missing or failing.

- 512-bit AXI4-Stream slot streams in and out, messages of 1 to 16 slots,
  malformed messages dropped whole, receive backpressure, abort beat on restart
- 256-byte flits with CRC-32 and three interleaved Reed-Solomon codewords,
  one symbol corrected per codeword, miscorrections rejected by the CRC
- Selective replay from a 64-flit replay buffer: cumulative ACK, NAK, replay
  timeout, retrain after the fifth replay of a flit
- 64-entry reorder buffer with in-order delivery, duplicate drop and the
  next in-order flit bypassing the RAM
- Credits with a running count and a credit request that recovers a lost report
- Init handshake with seen and up bits, quiet time after reset, peer reset
- Width negotiation between x8, x4 and x2 under traffic
- Standby after a programmable idle count, wake on traffic or APB access
- Per-unit clock gating, APB4 registers with counters and a level interrupt,
  C header in `sw/pyl_regs.h`

The specification is `doc/interface.rst`. `doc/design_review.rst` holds the
faults found in the plan and the tests that cover them, `doc/model_check.rst`
the Murphi models, and `doc/verification_plan.rst` the benches and known
issues.

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang and Python 3 with
the `reedsolo` package. The test command is:

```
make lint elab test coverage formal mutants
```

`make test` writes the FEC and CRC vector files with `dv/scripts/gen_vectors.py`
and runs every bench in `dv/`. `make coverage` runs the same tests with
coverage, `make formal` runs the SymbiYosys proofs and `make mutants` the
mutant table. `make model` (rumur), `make synth` and `make pnr` (OpenROAD flow
scripts on ASAP7) run outside CI.

## Measured results

The figures below were measured by `make test` on the runs named, on fixed
seeds, in the two-instance bench with a 33 and 34 cycle channel delay.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Goodput, noisy link, 100,000 messages each way at x8 | at least 97% of 240/256 | 99.4% (A to B and B to A) | `top/noisy_100k` |
| Clean latency at x8, every message size 1 to 16 | at most 24 cycles | 19 cycles | `top/latency` |
| Latency at 50% load, maximum and mean | report | 57 and 23.3 cycles | `top/latency_load50` |
| Summed clock enables at 10% load | at most 20% of unit-cycles | 19.1% | `top/idle_power` |
| Standby request after the idle condition (idle count 256) | at most 288 cycles | 265 cycles | `top/idle_power` |
| First message after wake, PHY wake time 20, 40, 100, 400 | 64 plus the wake time | 73, 89, 153, 453 cycles | `top/wake_w20`, `top/idle_power`, `top/wake_w100`, `top/wake_w400` |
| Longest stall per width change, x8 to x2 and back | at most 128 cycles | 16 cycles | `top/width_change`, `top/width_change_replay` |
| Backlogged slots per cycle at x8, x4, x2 | report (ceilings 3.75, 1.875, 0.9375) | 3.71, 1.87, 0.936 | `top/traffic_x8`, `top/traffic_x4`, `top/traffic_x2` |

`make coverage` measured 99.6% of the RTL's line/block points and 99.2% of
its branch points over every test, with every cover point of the RTL hit.
`make formal` passes every bounded proof of the retry controller and the
tracker (depths of 12 to 38 cycles, no induction). `make mutants` kills 29 of
the 30 deliberate one-line faults of `dv/mutants.tsv`; the survivor is waived
as equivalent, with its reason.

`make synth` (not in CI) synthesized the whole design for ASAP7 with the
fakeram and fakeregfile macros: 162,507 cells, worst setup slack +529 ps and
worst hold slack +77 ps at the slow corner with the 3,000 ps clock, before
placement. Past 40,000 cells, `make pnr` lays out the design unit by unit from
the same configuration and constraints; so far only `pyl_link_ctrl` and
`pyl_pwr_mgr` have been taken through it (routed, no DRC violation, positive
setup and hold slack at both corners).
