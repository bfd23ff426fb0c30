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

- 192 electrodes evaluated every 16-cycle frame by 16 Horner pipelines of 12
  slots, from double-banked coefficient tables with an end-knot row per
  electrode.
- 8 transport lanes stepped by exact 64-bit forward differences, one locator
  pipeline per lane (reciprocal multiply and one knot compare), endpoint
  check without snapping.
- Lane state machines for linear, approach, junction-pass, exit, split and
  merge primitives, armed starts on a readout decision, atomic grants with
  oldest-first arbitration, the convoy rule, deadlock detection and an
  acquire timeout.
- Two-tap pre-emphasis, gain and offset, round to nearest, window and step
  clamps with sticky flags, counts and faults, and an abort ramp to safe
  codes under the step limit.
- 12 DAC streams of two-channel beats with a pair index, skid buffering, one
  update strobe per frame, and underrun detection with a restart of the step
  reference from the applied codes.
- 32 photon-counting channels gated by lane position and speed, counting
  intervals that never overlap, and an SPRT with inclusive thresholds.
- Timeline sequencer with 16K instructions, 64-bit timestamps, waits on time,
  trigger and numbered readout windows, branches, four loop counters and
  per-unit command queues.
- 64 TTL outputs with calibrated delays, scheduled at timestamp plus delay.
- AXI4-Lite registers with shadows applied at a frame boundary, result and
  fault queues, interrupt, and an AXI4 DMA that fills double-banked tables
  and swaps banks in order, cancelling a swap after a failed load.

## Measured results

## Known issues
