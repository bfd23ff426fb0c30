# Boracay-ISS

Boracay-ISS is an ion shuttling sequencer for a trapped-ion QCCD processor.
It drives 192 DC trap electrodes through 12 DAC streams, interpolating each
electrode's code every 16-cycle frame from cubic-spline transport solutions,
runs 8 transport lanes under exclusive junction and electrode ownership,
gates 32 photon-counting channels by each ion's planned position, and feeds
readout decisions back into a timestamped timeline. The RTL is
SystemVerilog for one clock of 575 MHz on ASAP7.

## Block diagram

```
             AXI4-Lite                      AXI4 read master
                 |                                |
            +----v--------------------------------v----+
            | bcy_regs  registers, shadows, DMA, IRQ   |--- table write bus
            +----+---------------------------------+---+
                 | control, status                 | o_irq
 i_trigger --> bcy_seq (timebase, program) --+---> bcy_ttl ------------> o_ttl[63:0]
                 | lane commands   windows   |
                 v                   v       |
            bcy_junction        bcy_readout <---- i_det[31:0]
            (lanes, owners)          |
                 | go, stage         v
                 v              bcy_fb (results, faults, abort)
            bcy_traj --pos, vel--> bcy_readout
                 | next position
            bcy_locate --k, u--> bcy_horner --> bcy_post --> bcy_dacout --> 12 DAC streams
                                 (16 pipelines)                             + o_dac_update
```

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | Ports, frame schedule, formats, tables, instructions, registers, faults |
| doc/microarchitecture.rst | Units and the protocols between them |
| doc/design_review.rst | Review findings and the tests that cover them |
| doc/testplan.rst | Tests, checks and cover points |
| tools/README.rst | Tool versions and which tool runs each step |

## Running

The test command is `make test`. CI runs `bash .ci/run`, which installs the
Python packages into `build/venv` and runs `make lint`, `make elab` and
`make test`. The simulator, synthesis and equivalence commands are kept in
`tools/tools.mk`.

| Target | Runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped RTL |
| `make elab` | Elaboration with chip rules (no latch, loop, undriven or multiply driven net) |
| `make test` | Unit and top-level tests in the simulator, and the testbench built in Verilator |

## Features

## Measured results

## Known issues
