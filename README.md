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

See `doc/interface.rst` for the specification, `doc/design_review.rst` for the
review of the plan and `doc/verification_plan.rst` for the tests and the
known-issues list. The features below are those whose tests pass; the
known-issues list names the rest.

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang and Python 3 with
the `reedsolo` package. The test command is:

```
make lint elab test
```

`make test` writes the FEC and CRC vector files with `dv/scripts/gen_vectors.py`
and runs every bench in `dv/`. `make model` runs the Murphi models with rumur
(outside CI).

## Measured results

Results are filled in from the runs named beside them.
