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
| `make coverage` | Line, branch and cover point coverage of the tests in Verilator (at least 90% of the RTL's lines and branches, every cover point) |
| `make formal` | SymbiYosys proofs of ownership, ordering and progress (formal/README.rst) |
| `make mutants` | The 30 deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy and run against its test |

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

The figures below were measured on the design as it stands, by the make
target named in each row. Targets are the customer's figures.

| Figure | Target | Measured | Target met | Make target |
|---|---|---|---|---|
| Codes within 1 LSB of the double-precision evaluation | every code | every code (worst 0.5008 LSB) | yes | `make test` (`accuracy`, `throughput` and every case) |
| Codes equal to round-to-nearest | at least 99.5% | 99.962% in `accuracy` (92,712 codes), 99.969% in `throughput` (1,920,384 codes) | yes | `make test` |
| Frames with all 192 electrodes updated, 8 lanes moving, no underrun | 10,000 | 10,002 consecutive frames, no strobe missing | yes | `make test` (`throughput`) |
| Decision to first strobe of the branch-selected primitive | at most 64 cycles | 45 cycles | yes | `make test` (`arm`) |
| Decision to TTL edge | at most 16 cycles | 14 cycles | yes | `make test` (`ttl_latency`) |
| Trajectories ending bit-exactly on their endpoints | every trajectory | every trajectory of every case | yes | `make test` |
| RTL line coverage (after exclusions) | at least 90% | 99.4% (2,933 of 2,950) | yes | `make coverage` |
| RTL branch coverage (after exclusions) | at least 90% | 97.6% (1,042 of 1,068) | yes | `make coverage` |
| Test plan cover points hit | every one | 63 of 63 | yes | `make coverage` |
| Mutants killed | every one, at most two waived | 27 killed, 2 proved equivalent and waived, 1 survivor (known issue) | no | `make mutants` |
| Formal proofs | every job | fault order, result order and TTL issue order proved; arbiter and DAC frame proofs unfinished | no | `make formal` |
| Setup slack of the full top at 1,739 ps (synthesis, slow corner) | no negative slack | -92 ps layout estimate, -706 ps timing report before repair; 1,025,393 cells | no | `make synth` |
| Units laid out clean at WC and BC (routed, no DRC, no negative setup or hold slack) | every unit | all 11 units, unit by unit | yes | `make pnr` |
| Routed unit netlists proved equal to the RTL | every unit | all 11 units | yes | `make equiv` |
| Synthesized top leaves reset with every control output known | yes | yes | yes | `make gl` |

The implementation figures and their limits are detailed in syn/README.rst.

## Known issues

- Timing of the assembled top is not closed. Every unit meets 1,739 ps
  after its own layout, but the full top was not laid out as one piece, and
  its synthesis estimate misses by 92 ps (-706 ps in the timing report with
  ideal clocks). The worst paths start at the DMA's table write bus, which
  reaches every table memory of the block in one cycle and needs a register
  stage per unit (`make synth`).
- Seven units needed x-tolerant equivalence checking because their RTL has
  undefined values: reads that can pass the end of an array
  (bcy_readout_chan `gates_r`, bcy_ram_1r1w at depths 24 and 12) and a
  `parallel_case` in bcy_regs (`make equiv`).
- The synthesized netlist has not run a top-level test, because the
  testbench reads internal nets that the flat netlist lacks.
- The formal proofs of the junction arbiter (exclusive ownership, oldest
  first, progress) and of the DAC frame rule did not finish their induction
  within ten minutes, so they are not part of `make formal`. Their checkers
  run as concurrent assertions in four top-level runs.
- `lane_queue.38` fails. The specification now states the sequencer's
  two-entry command buffer per unit, but the reference model still expects
  the sequencer to stall one command earlier, so its `SEQ_PC` read differs.
- Mutant M03 (junction descriptor fetch) survives. Its only effect is one
  more cycle of staging latency, within the 32 cycles that the
  specification allows, so no test derived from the specification can see
  it.
- If an electrode clamps again after `CTRL.CLAMP_CLEAR` while its earlier
  clamp fault is still waiting inside bcy_post, the two faults are posted as
  one.
- No test yet covers a LOOP on a zero counter, `CTRL.HALT` abandoning a
  blocked instruction, `RESULT_LOST` on an arm, an acquire timeout of a split
  or merge request, or the `TICK_HI` latch above 2^32 ticks.
- The DAC model's single-pole line filter only reports the largest step of
  its output, and nothing checks the filtered waveform.
