# Boracay-ISS

Boracay-ISS is an ion shuttling sequencer for a trapped-ion QCCD processor.
It drives 192 DC trap electrodes through 12 DAC streams, interpolating each
electrode's code every 16-cycle frame from cubic-spline transport solutions,
runs 8 transport lanes under exclusive junction and electrode ownership,
gates 32 photon-counting channels by each ion's planned position, and feeds
readout decisions back into a timestamped timeline. The RTL is
SystemVerilog for one clock of 575 MHz on ASAP7.

This is release 1.1, which adds compensation of a two-pole line filter to
release 1.0. The `ID` register reads `0x4243_0101`: the block code
`0x4243` in bits 31:16, the major version 1 in bits 15:8 and the minor
version 1 in bits 7:0 (interface specification, section 9.2, and
`include/bcy_iss_regs.h`).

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
| dv/README.rst | Testbench, reference model, cases and the netlist run |
| formal/README.rst | Formal proofs, their sizes, depths and run times |
| syn/README.rst | Constraints, synthesis of the top, layout and equivalence by unit |
| include/bcy_iss_regs.h | Register header for software: addresses, fields, codes and encodings |
| tools/README.rst | Tool versions and which tool runs each step |

## Running

The flows run inside the clone and keep their results in `build/`. The tools
below must be on `PATH`:

- the simulator and the synthesis tool of tools/README.rst, for the tests
  and the elaboration check, and the layout and equivalence tools for the
  implementation targets,
- Verilator 5 with a C++ compiler and GNU Make, and slang,
- SymbiYosys and Yosys with the Yices solver,
- Python 3.11 or newer with the `venv` module.

The implementation targets also need `FLOW_HOME` set to the `flow` folder
of OpenROAD-flow-scripts, which holds the ASAP7 platform. Without it they
stop before running anything.

The case generator needs NumPy and SciPy. `make setup` installs both into
`build/venv`, and the later targets take their Python from there unless
`PYTHON` names another interpreter that has them. A first run from a fresh
clone is:

```
make setup
make lint
make elab
make test JOBS=3
make coverage JOBS=3
make formal JOBS=3
```

`JOBS` sets how many runs go in parallel, one per core by default. Each
target ends with a result line, which for `make test`, `make coverage` and
`make formal` is an `N passed, N failed` line. The logs are kept in
`build/test`, `build/coverage` and `build/formal`. `make clean` removes
`build/` and the virtual environment with it, so `make setup` must then be
run again.

CI runs `bash .ci/run`, which runs `make setup`, `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`. The
implementation targets run outside CI. The simulator, synthesis, layout and
equivalence commands are kept in `tools/tools.mk`, and tools/README.rst says
which tool runs each step.

The targets are listed below. The run times are those of a first run from a
fresh clone with `JOBS=3`, and for the implementation targets those of the
release runs, on an 8-core machine shared with other jobs.

| Target | Runs | Run time |
|---|---|---|
| `make setup` | NumPy and SciPy installed into `build/venv` | 15 s |
| `make lint` | Verilator `-Wall` and slang on the shipped RTL | 11 s |
| `make elab` | Elaboration with chip rules (no latch, loop, undriven or multiply driven net) | 7 s |
| `make test` | Unit and top-level tests in the simulator, and the testbench built in Verilator | 14 min |
| `make coverage` | Line, branch and cover point coverage of the tests in Verilator (at least 90% of the RTL's lines and branches, every cover point) | 10 min |
| `make formal` | SymbiYosys proofs of ownership, ordering, single counting and progress (formal/README.rst) | 3 min |
| `make mutants` | The deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy and run against its test | 4 min |
| `make synth` | Synthesis of the full top at the slow corner, with failing paths by unit and the paths between units | 25 min |
| `make pnr` | Synthesis and layout of each unit to GDS at the slow and fast corners | 1 to 19 min a unit |
| `make equiv` | Each routed unit netlist proved equal to its RTL | under 6 min a unit |
| `make gl` | The synthesized top from unknown state through reset, then the smoke case checked at the ports | 3 min after `make synth` |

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
  acquire timeout. Descriptors are read oldest request first, with a stated
  bound on when each of several lanes is ready. A start later than its
  timestamp is counted in `LATE_START` and can post a fault.
- Three-tap pre-emphasis that cancels a board line filter with two real
  poles per electrode, over the electrode's two previous Horner values with
  a history depth. The history term is computed while the Horner value is
  evaluated, so the post-processing latency is that of a two-tap filter.
  Then gain and offset, round to nearest, window and step clamps with
  sticky flags, counts and one fault per rise of a sticky flag, and an
  abort ramp to safe codes under the step limit.
- Two settle frames at the endpoint after every primitive, for the split
  partner's part of the window too, so that a held code rests exactly on
  the endpoint with three taps.
- 12 DAC streams of two-channel beats with a pair index, skid buffering, one
  update strobe per frame, and underrun detection with a restart of the step
  reference from the applied codes.
- 32 photon-counting channels gated by lane position and speed. Counting
  intervals never overlap, an interval that would overlap the previous one
  is skipped without touching the SPRT, the SPRT has inclusive thresholds,
  and `ZONE_COUNT` keeps a running count of counted pulses per channel.
- Timeline sequencer with 16K instructions, 64-bit timestamps, waits on time,
  trigger and numbered readout windows, branches, four loop counters and
  two-entry command buffers per unit kind. A wait, branch or arm acts on its
  own window's decision or posts `RESULT_LOST`, however many windows pass in
  between. The timebase can be loaded while the sequencer is halted, and
  every compare sees the new tick from the cycle the load takes effect.
- 64 TTL outputs with calibrated delays, scheduled at timestamp plus delay.
- AXI4-Lite registers with shadows applied at a frame boundary, result and
  fault queues, interrupt, and an AXI4 DMA that fills double-banked tables
  and swaps banks in order, cancelling a swap after a failed load. Table
  words pass a register stage at the DMA and at each table unit, and a swap
  or the end of a load waits for the writes still in those stages.
  `CTRL.RUN` is ignored while a load into the instruction memory is queued.

## Not in this release

The following features of the requirements are later work and are not
contained in release 1.1:

- run-time time scaling of primitives,
- a crosstalk-compensation matrix between neighboring electrodes,
- closed-loop endpoint correction from a camera centroid input,
- multi-chip timestamp synchronization.

## Measured results

The figures below were measured on the release 1.1 RTL by the make target
named in each row. Targets are the customer's figures. Runs named
`*_two_pole` use calibration for two poles per electrode, the others keep
the single-pole calibration of release 1.0.

| Figure | Target | Measured | Target met | Make target |
|---|---|---|---|---|
| Codes within 1 LSB of the double-precision evaluation | every code | every code (worst 0.5011 LSB) | yes | `make test` (`accuracy`, `throughput`, their two-pole runs and every case) |
| Codes equal to round-to-nearest, two poles per electrode | at least 99.5% | 99.970% in `accuracy_two_pole` (92,952 codes), 99.967% in `throughput_two_pole` (1,920,576 codes) | yes | `make test` |
| Codes equal to round-to-nearest, one pole per electrode | at least 99.5% | 99.962% in `accuracy` (92,952 codes), 99.969% in `throughput` (1,920,576 codes) | yes | `make test` |
| Line-filtered electrode waveform against the planned waveform | within 0.55 LSB (interface specification, section 4.6) | two poles: worst 0.5011 LSB in `accuracy_two_pole` (486,312 samples), 0.5045 LSB in `throughput_two_pole` (2,203,776 samples), 0.4978 LSB in `settle_two_pole` (held codes after two settle frames), 0.4971 LSB in `full_scale_rest` (codes near 30,000). One pole: 0.5004 LSB in `accuracy`, 0.5024 LSB in `throughput` | yes | `make test` |
| Frames with all 192 electrodes updated, 8 lanes moving, no underrun | 10,000 | 10,003 consecutive frames, no strobe missing, in `throughput` and in `throughput_two_pole` | yes | `make test` |
| Decision to first strobe of the primitive selected by `LANE_ARM` | at most 64 cycles | 45 cycles | yes | `make test` (`arm`) |
| Decision to first strobe of a `LANE_START` directly after a `BRANCH` on the decision | the specification's bound of 84 cycles (section 12); the 64-cycle limit is met only by `LANE_ARM` | 67 to 84 cycles over all 16 phases of the decision in its frame | yes | `make test` (`branch_strobe`) |
| Decision to TTL edge | at most 16 cycles | 14 cycles | yes | `make test` (`ttl_latency`) |
| Trajectories ending bit-exactly on their endpoints | every trajectory | every trajectory of every case | yes | `make test` |
| Photon counts read from `ZONE_COUNT` equal to the reference model | every read | every read of every run | yes | `make test` |
| RTL line coverage (after exclusions) | at least 90% | 99.5% (3,309 of 3,324 lines); every line of bcy_post, bcy_post_calc, bcy_post_hist, bcy_post_pipe, bcy_horner, bcy_horner_pipe, bcy_junction_lane and bcy_junction_owner | yes | `make coverage` |
| RTL branch coverage (after exclusions) | at least 90% | 98.2% (1,171 of 1,193 branches); every branch of the changed units named above | yes | `make coverage` |
| Test plan cover points hit | every one | 73 of 73 | yes | `make coverage` |
| Mutants killed or proved equivalent | every one, at most two waived | 34 of 38 killed (M35 to M40 drawn from the lines changed by release 1.1), 3 proved equivalent (M15, M16, M32), 1 waived (M34, dv/mutants/README.rst) | yes | `make mutants` |
| Formal proofs | every job | 7 of 7 jobs pass: ownership, oldest first and progress (4 lanes), DAC frame rule (2 streams of 2 beats), single counting with blind intervals, fault order, result order and abort length, TTL issue order | yes | `make formal` |
| Setup slack of the full top at 1,739 ps (synthesis, slow corner) | no negative slack | +90.4 ps timing report, +259 ps layout estimate, 0 failing endpoints; 1,281,738 cells. The worst endpoint is in bcy_post (gain product of `bcy_post_calc`) | yes | `make synth` |
| Worst path between units (synthesis of the top) | at least 100 ps where an output is driven through logic | +250.2 ps; every one of 27 outputs driven through logic at least +264.3 ps | yes | `make synth` |
| Units laid out clean at WC and BC (routed, no DRC, no negative setup or hold slack) | every unit | all 11 units, unit by unit, every net routed, 0 DRC; worst WC setup +171.6 ps (bcy_junction), worst hold +5.1 ps (bcy_locate, BC). bcy_post, bcy_junction, bcy_horner and bcy_regs were laid out from the release 1.1 RTL (bcy_post WC setup +227.4 ps, BC hold +8.4 ps), the other seven from release 1.0 RTL whose files are unchanged but for comments | yes | `make pnr` |
| Routed unit netlists proved equal to the RTL | every unit | all 11 units (3 with x of the RTL as don't care) | yes | `make equiv` |
| Synthesized top leaves reset with every control output known | yes | yes | yes | `make gl` |
| Synthesized top passes the smoke case checked at the ports | yes | 19,941 cycles, 16,670 checks passed, 0 failed | yes | `make gl` |

The implementation figures and their limits are detailed in syn/README.rst.
The first layout of `bcy_horner` on the release 1.1 RTL left 4.3 ps of hold
violation at the fast corner. Its repair margin was widened from 20 ps to
30 ps, and the row above is from the second layout.

## Known issues

The release has no known data corruption, hang or missed target. The
limitations below are known, each with its reason.

- The full top is synthesized and timed as one netlist but laid out unit by
  unit, because it has over a million cells. The paths between units are
  therefore timed only by the synthesis of the top (`make synth`, worst
  +245.1 ps).
- The netlist run of `make gl` checks at the ports only. It cannot see
  decision ticks, lane starts, positions or latencies, has no line-filter
  check (the pole is read from a table write probe) and runs without
  timing (dv/README.rst section 10).
- The junction proof runs at 4 lanes, 8 electrodes and 2 junctions. Four
  lanes with 16 electrodes and 4 junctions pass by hand in 653 s, and 8
  lanes are not proved. The descriptor fetch, staging, the lane state
  machines and the junction's fault port are outside the proof, and
  `a_eval_owned` runs in simulation only.
- bcy_regs, bcy_dacout and bcy_junction still have undefined values in
  their equivalence reference, so their jobs treat an x of the RTL as don't
  care (`make equiv`). The other eight units are proved without it.
- Slack in the synthesis of the top moves by up to about 70 ps between runs
  with unrelated RTL changes. In the release run the worst endpoints are in
  bcy_post (+96.8 ps) and bcy_locate (+104.1 ps).
- The reference model keeps a few timings as ranges where the
  specification now gives one tick: a decision is taken as seen 1 to 4
  ticks after its interval ends, so 14 starts of `branch_strobe` are
  checked against a range of frames, and after a refused command or a lost
  arm the lane's next staging is taken from the earliest tick. No case
  depends on the difference today.
- `late_owed` checks the sequencer's issue rate against bounds worked out
  from the specification, so a block that owed up to about 496 late faults
  per unit instead of 248 would still pass it. `abort_load` checks only the
  earliest start of a load held by a frozen lane, so it would not catch a
  reference that ends one frame late.
- A calibration load of any length sets the calibration-valid flag at the
  next swap. Software must load all 192 words of a bank before it swaps it
  into play (interface specification, section 7.4).
- Verible's default formatting, which the RTL follows, does not keep the
  values of `localparam` lists in aligned columns.
- `swap_poles` swaps in calibration with other poles while lanes move, and
  has no line-filter check, because a board's poles do not change with a
  bank swap. Its codes are checked against the model.
- The Horner value on the bus from bcy_horner to bcy_post holds 30
  significant bits in its 36. A fault in the top bits of the history or
  current-tap pieces of bcy_post is therefore caught by the post unit test
  (`unit:post`, as for mutant M39), not by a top-level run.
- The reference model takes a command that reaches a reserved split partner
  in the boundary tick itself as not refused, and completes a load that
  waits on a bank reference at the sample point that ends the reference,
  where the specification starts it one frame and a tick later (interface
  specification, sections 8.3 and 7.4). No case depends on either
  difference.
