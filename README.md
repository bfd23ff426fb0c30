# Boracay-ISS

Boracay-ISS is an ion shuttling sequencer for a trapped-ion QCCD processor.
It drives 192 DC trap electrodes through 12 DAC streams, interpolating each
electrode's code every 16-cycle frame from cubic-spline transport solutions,
runs 8 transport lanes under exclusive junction and electrode ownership,
gates 32 photon-counting channels by each ion's planned position, and feeds
readout decisions back into a timestamped timeline. The RTL is
SystemVerilog for one clock of 575 MHz on ASAP7.

This is release 1.3, which adds crosstalk compensation between neighboring
electrodes to release 1.2 (run-time time scaling of primitives), release 1.1
(two-pole line-filter compensation) and release 1.0. The RTL also carries the
closed-loop endpoint correction of the next release (a camera port on its own
clock, lane trims and correction windows), which is built and under
verification but not yet finished (see Not in this release). The `ID`
register reads
`0x4243_0103`: the block code `0x4243` in bits 31:16, the major version 1 in
bits 15:8 and the minor version 3 in bits 7:0 (interface specification,
section 9.2, and `include/bcy_iss_regs.h`).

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
                 ^               (16 pipelines)  (mixing,               + o_dac_update
                 | trims                          pre-emphasis)
 i_cam_* --> bcy_cam (camera FIFO, correction, windows) --> bcy_fb, bcy_junction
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

The runs of `make test` start longest first, in the order of
`dv/run_times.tsv`, so that the last runs to start are short ones. The
coverage runs and the mutant rows take the order of the same tests, and a
run that is not in the table starts first. Every run of `make test` leaves
its wall time beside its exit code in `build/test`, and after a full
`make test` the command `python3 dv/run_times.py build/test` writes the
table again. The table of release 1.3 comes from one full `make test` with
`JOBS=2` on a machine shared with other jobs, so its times give the order
of the runs and not their length in CI.

CI runs `bash .ci/run`, which runs `make setup`, `make lint`, `make elab`,
`make test`, `make coverage`, `make formal` and `make mutants`. The
implementation targets run outside CI. The simulator, synthesis, layout and
equivalence commands are kept in `tools/tools.mk`, and tools/README.rst says
which tool runs each step.

The targets are listed below. The run times of the CI targets in the table
are those of the release 1.3 `.ci/run` from a fresh clone, with `JOBS` at
its default of one per core, on an 8-core machine with no other jobs, which
took 37 minutes (2,201 s). The whole `.ci/run` of the current tree, with the
runs started longest first, took 37 minutes (2,219 s) from a fresh clone on
the same machine with no other jobs, with `make test` giving 174 passed,
0 failed and three known failures. The run times of the implementation targets
come from the release runs, beside other jobs.

| Target | Runs | Run time |
|---|---|---|
| `make setup` | NumPy and SciPy installed into `build/venv` | 15 s |
| `make lint` | Verilator `-Wall` and slang on the shipped RTL | 11 s |
| `make elab` | Elaboration with chip rules (no latch, loop, undriven or multiply driven net) | 7 s |
| `make test` | Unit and top-level tests in the simulator, and the testbench built in Verilator | 18 min |
| `make coverage` | Line, branch and cover point coverage of the tests in Verilator (at least 90% of the RTL's lines and branches, every cover point) | 8 min |
| `make formal` | SymbiYosys proofs of ownership, ordering, single counting, progress, exact jumps and the carry-save sums (formal/README.rst) | 4 min |
| `make mutants` | The deliberate test bugs of dv/mutants/mutants.tsv, each applied to a copy and run against its test | 9 min |
| `make synth` | Synthesis of the full top at the slow corner, with failing paths by unit and the paths between units | 14 to 26 min, 9.4 GB |
| `make pnr` | Synthesis and layout of each unit to GDS at the slow and fast corners | 1 to 20 min a unit beside other jobs, bcy_post about an hour |
| `make equiv` | Each routed unit netlist proved equal to its RTL | under 9 min a unit |
| `make budgets` | Delays behind the ports of every routed unit, and the setup budgets of the ports between units made from them (rewrites `syn/budgets.sdc`; every unit is then laid out again) | 2 min after `make pnr` |
| `make between` | Hold and setup of the paths between the routed units, on the top with every unit as a black box | 8 to 45 min with twelve units, 13 GB |
| `make gl` | The synthesized top from unknown state through reset, then the smoke case checked at the ports | 3 min after `make synth` |

## Features

- 192 electrodes evaluated every 16-cycle frame by 16 Horner pipelines of 12
  slots, from double-banked coefficient tables with an end-knot row per
  electrode.
- 8 transport lanes stepped by exact 64-bit forward differences, one locator
  pipeline per lane (reciprocal multiply and one knot compare), endpoint
  check without snapping.
- Run-time time scaling. Trajectories are stored at a fine time step, and
  `LANE_START`, `LANE_ARM`, `SPLIT` and `MERGE` give a rate of 1 to 64 fine
  steps per frame. Above one step a frame is an exact jump on a three-stage
  64 x 16 multiplier per lane, run one frame ahead, with at most one segment
  crossing per frame, nine products and no stall. A segment shorter than the
  rate is played safely in short frames and posts `SHORT_SEGMENT`. At one
  step per frame every code, frame and tick of release 1.1 is unchanged, and
  above it staging takes a stated number of ticks longer.
- Lane state machines for linear, approach, junction-pass, exit, split and
  merge primitives, armed starts on a readout decision, atomic grants with
  oldest-first arbitration, the convoy rule, deadlock detection and an
  acquire timeout. Descriptors are read oldest request first, with a stated
  bound on when each of several lanes is ready. A start later than its
  timestamp is counted in `LATE_START` and can post a fault.
- Crosstalk compensation by a sparse matrix `I + C` that software loads
  with the calibration: four coupling terms per electrode, each an offset of
  1 to 16 electrodes either way and a coefficient with 17 fraction bits,
  applied exactly to the planned values before the pre-emphasis. Neighbor
  values are always in planned units (the Horner value, the last Horner
  value of a neighbor that is not evaluated, or a rest value after an
  abort), and the electrodes of a resting lane are post-processed every
  frame from their last Horner value, so a resting ion's potential follows
  its moving neighbors. The mixing takes five cycles on a three-slot window
  of 16 pipelines, with no stall, and every event after it moves by those
  five cycles for every calibration. Release 1.2 tables load unchanged with
  no coupling and give the codes of release 1.2.
- Three-tap pre-emphasis that cancels a board line filter with two real
  poles per electrode, over the electrode's two previous compensated values
  with a history depth. The history term is computed while the Horner value is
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
contained in release 1.3:

- closed-loop endpoint correction from a camera centroid input. Its
  specification (interface specification, section 14) and its review rows
  are written, and its RTL is in the tree: the unit bcy_cam (camera FIFO on
  two clocks, record check, correction arithmetic, trims, windows), the
  trimmed locate, the correction play of lane control, the correction
  instructions of bcy_seq, the lane result sources of bcy_fb and the camera
  registers. The camera port is present on bcy_top. bcy_cam and its FIFO
  pass their own unit tests, and the FIFO is proved on two clocks (formal
  README, section 4.9). Release 1.3 programs, tables and registers behave as
  before with no camera traffic. bcy_cam is laid out and proved as a unit,
  and the top is synthesized and timed with it. The feature is not finished:
  most of its top-level cases still fail (known issues), and its coverage
  points and mutant rows are still to come, so the `ID` register still reads
  release 1.3,
- multi-chip timestamp synchronization.

## Measured results

The figures below were measured on the current RTL by the make target
named in each row. Targets are the customer's figures. Runs named
`*_couple` load four coupling terms per electrode (every `|c|` up to 0.05,
row sums up to 0.2) with two poles per electrode, runs named `*_two_pole`
use calibration for two poles per electrode, and runs named `rate_*` play
at rates above one fine step per frame. Every run without coupling gives
the codes of release 1.2, and its ticks after the post-processing are five
cycles later.

| Figure | Target | Measured | Target met | Make target |
|---|---|---|---|---|
| Codes within 1 LSB of the double-precision evaluation | every code | every code of every run (worst 0.5017 LSB, in `throughput_couple`) | yes | `make test` |
| Codes equal to round-to-nearest with crosstalk compensation | at least 99.5% | 99.958% in `accuracy_couple` (235,248 codes), 99.956% in `throughput_couple` (1,920,576 codes); resting codes 99.983% in `rest_couple` | yes | `make test` |
| Codes equal to round-to-nearest, two poles per electrode | at least 99.5% | 99.970% in `accuracy_two_pole` (92,952 codes), 99.967% in `throughput_two_pole` (1,920,576 codes) | yes | `make test` |
| Codes equal to round-to-nearest, one pole per electrode | at least 99.5% | 99.962% in `accuracy` (92,952 codes), 99.969% in `throughput` (1,920,576 codes) | yes | `make test` |
| Codes equal to round-to-nearest at rates 1, 3, 16, 37 and 64 (16 fine steps per nominal frame) | at least 99.5% at each rate, every code within 1 LSB | at least 99.966% of 29,160 codes at each rate; worst 0.5007 LSB | yes | `make test` (`rate_accuracy`) |
| Trajectories ending bit-exactly at every rate | every rate from 1 to 64 | 128 endpoints on segments not a multiple of `r`, of exactly `r` and of multiples of `r`, with frame counts and start ticks equal to the model; eight lanes of one-step segments at rate 64 from one bank, played one segment a frame, on their endpoints | yes | `make test` (`rate_endpoints`, `rate_refill`) |
| Coupled line-filtered waveform against the planned waveform (board check) | within `0.55 * g_i * sum_j abs(M_ij) / g_j` LSB (interface specification, section 4.6), at most 0.69 LSB here | worst 0.5478 LSB, 0.912 of its bound, in `throughput_couple` (1,922,688 samples); 0.5368 LSB in `accuracy_couple`, 0.5352 LSB on resting electrodes beside a moving lane and across a swap in `rest_couple`, 0.5437 LSB beside a restarting lane in `restart_couple`, 0.5333 LSB in `offsets_couple` | yes | `make test` |
| Line-filtered electrode waveform against the planned waveform without coupling | within 0.55 LSB (interface specification, section 4.6) | two poles: worst 0.5011 LSB in `accuracy_two_pole`, 0.5045 LSB in `throughput_two_pole`, 0.4978 LSB in `settle_two_pole`, 0.4971 LSB in `full_scale_rest`. One pole: 0.5004 LSB in `accuracy`, 0.5024 LSB in `throughput` | yes | `make test` |
| Frames with all 192 electrodes updated, 8 lanes moving, no underrun | 10,000 | 10,003 consecutive frames, no strobe missing, in `throughput`, `throughput_two_pole` and, with coupling, `throughput_couple`; 11,261 frames of `rate_lanes8` with a segment end in every frame a lane steps, 9,975 of them with all 192 electrodes evaluated | yes | `make test` |
| Decision to first strobe of the primitive selected by `LANE_ARM` | at most 64 cycles | 48 to 63 cycles over all 16 phases of the decision, at `r = 1` and `r = 64` (32 starts), worst 63; 61 cycles in `arm` and `rate_arm` | yes | `make test` (`arm_phases`, `arm`, `rate_arm`) |
| Decision to first strobe of a `LANE_START` directly after a `BRANCH` on the decision | the specification's bounds of 89 cycles at `r = 1` and 153 cycles at `r > 1` (section 12); the 64-cycle limit is met only by `LANE_ARM` | 72 to 89 cycles at `r = 1` and 136 to 153 cycles at `r = 64`, over all 16 phases | yes | `make test` (`branch_strobe`, `rate_branch`) |
| Decision to TTL edge | at most 16 cycles | 14 cycles | yes | `make test` (`ttl_latency`) |
| Trajectories ending bit-exactly on their endpoints | every trajectory | every trajectory of every case | yes | `make test` |
| Photon counts read from `ZONE_COUNT` equal to the reference model | every read | every read of every run | yes | `make test` |
| RTL line coverage (after exclusions) | at least 90% | 98.8% over the current tree (4,540 of 4,597 lines), camera correction included (the release 1.3 RTL alone had 99.3%, 3,910 of 3,936 lines) | yes | `make coverage` |
| RTL branch coverage (after exclusions) | at least 90% | 97.5% over the current tree (1,677 of 1,720 branches), camera correction included (the release 1.3 RTL alone had 98.0%, 1,401 of 1,429 branches) | yes | `make coverage` |
| Test plan cover points hit | every one | every one of the 40 of release 1.3, with the crosstalk points (neighbor kinds, offset classes, slot crossings, resting electrodes, rest values beside a restarted lane, a swap while resting). The camera correction has no cover points yet (known issues) | yes | `make coverage` |
| Mutants killed or proved equivalent | every one, at most two waived | 43 of 52 killed (M48 to M59 drawn from the lines changed by release 1.3; M55 and M56 by the cases `split_refuse_hold` and `abort_load_coef`; M33 and M56 by checks of the testbench with the assertions of their units compiled out), 9 proved equivalent (M15, M16, M32, M34, M42, M54, M57, M58, M59), none waived. M12 and M21 follow their lines as changed by the camera correction, and M32's proof was run again on it. M37, M39, M40 and M41 left the table because their lines are gone (dv/mutants/README.rst) | yes | `make mutants` |
| Formal proofs | every job | 20 of 20 jobs pass: the refill wait at the segment port of bcy_traj (at most 7 cycles with free lanes and staging reads, k-induction at depth 2, and its cover), the camera FIFO on two free clocks losing, repeating and reordering no record with a reset of either side (bounded at 66 and 19 steps, section 4.9 of formal/README.rst), ownership, oldest first and progress (4 lanes, with the split junction lane), DAC frame rule (2 streams of 2 beats), single counting with blind intervals, fault order, result order and abort length, TTL issue order, a jump equal to its fine steps, crossing included (formula at 16 bits for every count, engine at 4 bits to depth 17), the carry-save tree's sum (operand counts of 2 to 36 at small widths, the trees of bcy_post_calc at their 62 bits), and the waiting faults of bcy_lane_fault (two kinds, drops at a full count, offer order and conservation, bounded at 16 steps) | yes | `make formal` |
| Setup slack of bcy_post at 1,739 ps (synthesis of the unit, slow corner) | no negative slack | +104.1 ps, 0 failing endpoints, 846,268 cells. The worst endpoint is the gain product of `bcy_post_calc`; the mixing stage alone meets with +120.1 ps, its worst path in the carry-save sum of the coupling products | yes | synthesis step of `make pnr` for `post` |
| Setup slack of the full top at 1,739 ps (synthesis, slow corner) | no negative slack | +40.8 ps, 0 failing endpoints, 1,848,674 cells, built at high effort with seed 1 (worst endpoint in the pre-emphasis history of bcy_post). Worst path between units +142.8 ps, all 47 unit outputs driven through logic timed, worst +294.9 ps. | yes | `make synth` |
| Units laid out clean at WC and BC (routed, no DRC, no negative setup or hold slack) | every unit | every unit, all twelve from the current RTL with the port budgets between units, bcy_cam included. Worst WC setup +26.5 ps in bcy_seq, worst BC hold +5.7 ps in bcy_traj and worst WC hold +12.1 ps in bcy_readout, no router violation. bcy_post keeps a hold margin of 15 ps and bcy_horner one of 30 ps | yes | `make pnr` |
| Routed unit netlists proved equal to the RTL | every unit | every unit laid out by `make pnr` above, in both jobs (RTL to synthesis and synthesis to layout); 8 s to 533 s a unit. bcy_cam is proved with both clocks and the checker's control rule off, so its clock crossings rest on the FIFO's formal job | yes | `make equiv` |
| Paths between the routed units, no negative slack | hold at BC and setup at WC | met over all twelve units (126 pairs), every reference register aligned within 0.05 ps: worst WC setup +345.0 ps (bcy_seq to bcy_traj), worst BC hold +23.9 ps (bcy_regs to bcy_readout). Every port between units has a setup budget, the two sides of each net adding up to the period | yes | `make between` |
| Synthesized top leaves reset with every control output known, and passes the smoke case at the ports | yes | every control output known through 16 reset and 64 idle cycles; smoke case 16,672 checks passed, 0 failed, in 147 s | yes | `make gl` |

The implementation figures and their limits are detailed in syn/README.rst.

## Known issues

The features of release 1.3 have no known data corruption or hang. The
camera correction of the next release, which is in the RTL but unfinished,
has the open items listed first. The other known limitations follow, each
with its reason.

- `cam_merge_donor` fails (listed in `KNOWN_FAIL`): a `MERGE` whose donor
  is correcting starts one frame earlier in the block than in the model.
  The specification (section 14.4) says such a merge waits before its
  check, which can be read as waiting in the survivor's queue (the model)
  or as taking the merge and holding only its check (the block), and it
  gives no start tick for the second reading. The donor's result and the
  sequencer's wait on it come out as specified.
- No top-level case resets the core alone in camera traffic, and no
  top-level case makes a transfer in the first cycle after a camera reset,
  because the model follows no camera record across a core reset and the
  specification gives no fixed recovery time. Both are covered only by the
  unit tests of bcy_cam and bcy_cam_fifo.
- The two-clock proof of the camera FIFO is bounded (66 steps from reset,
  19 from an open state) and excludes a second reset of one side during
  that side's own recovery, for which the current RTL fails
  `a_no_silent_drop` at step 52: a core reset again before the camera's
  answer has fallen can end the hand-off early and let records be cleared
  uncounted. Neither depth reaches a full recovery after a reset in
  traffic. Each side's pointer keeps its value through its own reset, so
  that the other side can count exactly what it had not read.
- The camera features still lack their cover points and mutant rows.
- Only the lowest of several splits that end at one sample point passes its
  trim to its partner (section 14.8), because lane control gives bcy_cam
  one split at a time.
- A record decided at the sample point at which a swap is applied is
  decided with current tables, because lane control sees the swap two ticks
  later. Its play cannot start, so the window ends REFUSED at the next
  sample point and `T*` is kept (section 14.4).
- The model check (`dv/model/bcy_model_check.py`, outside CI) reports the
  camera results, TTL edges and correction plays of the `cam_*` cases as
  unplanned, because the generator's plan has none of them, and the camera
  model's own count of ambiguities is printed but does not fail a run.
- `rtl/bcy_cam_lane.sv` prints eight `unique case` warnings at time zero,
  before reset, in every run.

- The ports of each unit are timed in its layout against the clock's
  arrival at one of its own registers, which follows the tree at each
  corner but may lie anywhere in the tree's spread (up to 72 ps, and
  154 ps in bcy_seq with the clock pins of its macros; syn/README.rst
  section 2). The layout of a unit cannot see a register beyond its ports
  that the clock reaches earlier or later than that.
- The full top is synthesized and timed as one netlist but laid out unit by
  unit, because it has over a million cells. The assembled routed units
  are timed by `make between` (syn/README.rst section 7), all twelve of
  them, with the top clock aligning the units' reference registers, and
  meet setup and hold there. The wires between units are ideal in that run,
  and the top clock tree that the alignment asks for is not built.
- Each unit is laid out against setup budgets of its ports that were split
  from the delays of layouts made before the budgets (`syn/budgets.sdc`,
  syn/README.rst section 2.1). The join of two units is covered by a fixed
  allowance of 20 ps and estimated port loads, not measured per net, and
  hold between units has no budget, so both rest on `make between`. A
  change that moves a unit's port delays far from those layouts may need
  `make budgets` and a new layout of every unit.
- `readout_flood` and `readout_flood_late` do not reproduce the lost
  `READOUT_TIMEOUT` faults on the earlier RTL, because the order in which
  the readout offers the faults of several channels is not specified and
  the cases stamp their third windows after the backlog is accepted.
  `readout_flood_abort` fails on the earlier RTL (the abort came a frame
  late) and passes now.
- A `READOUT_TIMEOUT` is offered in the tick of its post, two ticks earlier
  than in release 1.3, so its frame field, the abort it starts and its
  `FAULT_POP` read can come two ticks earlier.
- `late_start_refused` and `late_start_abort` fail (listed in
  `KNOWN_FAIL`) on lane starts and codes, not on faults: a reserved split
  partner that refuses a command takes its next one when lane control
  first offers the fault of the one before (section 8.1), which under a
  busy fault arbiter is many ticks later, while the model, which has no
  fault arbiter, gives it two ticks. The stream therefore runs slower in
  the block, and lanes 0 and 1 start 1 to 29 frames later than the model
  plans, and `late_start_abort` accepts its first `LATE_START` only after
  four to six starts of lane 0. `FAULT_INFO`, `LATE_COUNT` and
  `LATE_START` read at the end match the model, and no assertion fires.
- After an `ACQUIRE_TIMEOUT` drop the model lets the lane take its next
  command at the next sample point, not in the tick after the drop
  (section 8.1). In `acquire_timeout_backlog` this puts two of the model's
  drops a frame late, which no check there sees because those faults are
  only counted. Found by reading the model while writing that case.
- No top-level case fills a waiting count of the trajectory or locator
  faults. `srcwait_short` and `srcwait_endpoint` add DMA faults and a late
  command backlog to the floods of `lane_fault_short` and
  `lane_fault_flood`; by the rates of the specification a count of these
  kinds reaches four only with the camera and the DMA offering faults in
  nearly every tick as well, which the testbench cannot time. The drop at
  a full count is shown for `LATE_START` by `late_start_flood`, for
  `ACQUIRE_TIMEOUT` by `acquire_timeout_backlog`, and for two kinds on
  free input by the formal job `bcy_lane_fault`.
- A fault dropped at its source and one dropped by the full queue add the
  same to `FAULT_INFO`, so the testbench checks their sum only, and the
  model does not say which faults a source drops: a case in which a source
  drops a fault before the queue is full would show a mismatch in the
  faults popped at the end. No case does.
- The camera unit keeps one waiting fault per lane and code and merges a
  repeat into it, uncounted, as section 14.10 gives; the `FAULT_INFO`
  dropped count has no input from bcy_cam.
- A `DEADLOCK` is not raised when a lane of its cycle withdraws before the
  raise tick, and neither is a smaller cycle that shares lanes with it. Such
  a smaller cycle, if it still stands, is raised one frame later, at the
  next snapshot (section 8.2).
- In the model, a lane disarmed in ticks 1 and 2 of a frame is still in
  that frame's wait-for relation, which the block's snapshot never sees
  it in. A cycle joined only through such a lane could differ. No case
  exercises it.
- The model does nothing else at the sample point at which an abort
  takes effect, so an `ARM_NO_DECISION` or `RESULT_LOST` from the frame
  before it, or a granted command due to start there (section 11), would
  be missed by it, and it takes a `CTRL.ABORT` write as acting in the tick
  in which it is performed rather than the next, one frame early for a
  write in phase 15. Found by reading the model; no case reaches these.
- The netlist run of `make gl` checks at the ports only. It cannot see
  decision ticks, lane starts, positions or latencies, has no line-filter
  check (the pole is read from a table write probe) and runs without
  timing (dv/README.rst section 10).
- The junction proof runs at 4 lanes, 8 electrodes and 2 junctions. Four
  lanes with 16 electrodes and 4 junctions pass by hand in 653 s, and 8
  lanes are not proved. The descriptor fetch, staging, the lane state
  machines and the junction's fault port are outside the proof, and
  `a_eval_owned` runs in simulation only.
- bcy_dacout and bcy_traj keep an undefined value in their equivalence
  reference, from registers written by branches that never meet. It reaches
  no register, so both are proved with the x free (`make equiv`). The RTL
  of bcy_dacout keeps it because every form without it laid out 3% to 5%
  larger, and bcy_traj keeps it only in the next-frame registers of
  bcy_traj_play, because both forms without it synthesize 2% to 3% more
  cells (syn/README.rst section 5.1).
- Slack in the synthesis of the top moves by up to about 70 ps between runs
  with unrelated RTL changes. In the release run the worst endpoints are in
  bcy_locate (+39.1 ps) and bcy_post (+49.0 ps). The seed alone moves it by
  64 ps on the current RTL (seed 0 misses the clock by 23.4 ps), so the top
  is built with seed 1.
- `late_owed` fills the sequencer's allowance of 248 owed late faults for
  TTL commands only. Its lane releases have their faults accepted first and
  never owe more than a few, and it issues no window, so a block that let
  lane or window commands alone owe up to 496 late faults would still pass
  it.
- A calibration load of any length sets the calibration-valid flag at the
  next swap. Software must load all 192 words of a bank before it swaps it
  into play (interface specification, section 7.4).
- Verible's default formatting, which the RTL follows, does not keep the
  values of `localparam` lists in aligned columns.
- `swap_poles` swaps in calibration with other poles while lanes move, and
  has no line-filter check, because a board's poles do not change with a
  bank swap. Its codes are checked against the model.
- Segments shorter than `r` in consecutive frames are played one a frame,
  because a frame crosses only into a segment already read (interface
  specification, section 4.2), so positions stay exact and the trajectory
  takes more frames. The wait of a refill at the segment port is proved to
  be at most 7 cycles (`bcy_traj:refill`), and that the refill is then in
  the buffer before the next plan is derived from that bound in the
  specification. The proof assumes that a lane keeps the bank of a waiting
  request and that no table write meets a refill request, both checked in
  simulation only (`a_refill_bank`, `a_refill_no_write`).
- The splits of bcy_traj_lane (into bcy_traj_play) and bcy_junction_lane
  (into bcy_junction_play) were made with no change of behavior, and every
  test passes unchanged. bcy_junction synthesizes to the netlist of release
  1.2 but for two register names, and each netlist is proved equal to its
  own RTL (syn/README.rst section 5.2). The proof of the new bcy_traj RTL
  against the netlist of release 1.2 ended with no answer after 2,100 s, so
  its split is shown by the tests and by `make equiv` of its own layout
  only.
- `rate_lanes8` plays back-to-back primitives on all 8 lanes with a
  segment end in every frame a lane steps, for 11,261 frames, but each lane
  pauses for its endpoint and settle frames between primitives, so 9,975
  frames have every electrode evaluated rather than 10,000 with every lane
  crossing a boundary.
- The proof that a jump equals its fine steps is split in two: the jump
  formula against fine steps for every count at 16 bits, and the engine
  against the formula at 4 bits, bounded at 17 cycles, which covers a
  request in the first two cycles after reset with the other job at any
  point (formal/README.rst). A staging job that waits behind two play jobs
  is beyond that depth. The 64-bit engine is checked against fine steps in
  simulation by the same property.
- The scoreboard matches the `OUTSIDE_GRID` faults of one frame, like the
  clamp faults of a frame and the late starts of a sample point, as a set,
  because the model does not order them.
- The Horner value on the bus from bcy_horner to bcy_post holds 30
  significant bits in its 36. A fault in the top bits of the history or
  current-tap pieces of bcy_post is therefore caught by the post unit test
  (`unit:post`, as for mutant M39 of release 1.1), not by a top-level run.
- The board check of the testbench applies the spec's bound only in frames
  in which every electrode is owned, because unowned electrodes are not
  compensated. In `abort_couple` the restarted lane's neighbors are idle
  and unowned, so their rest values are checked against the model's codes
  only, and `split_merge_couple` and `reset_couple` plan no line-filtered
  voltage. A coupled electrode in a frame with an unowned electrode is
  checked by its codes against the model only.
- The calibration read to write margin of 4 cycles after a lane's bank
  reference (interface specification, section 7.4) is measured by a check
  that reads nets inside bcy_post, so it does not run in the netlist run.
  The waiting loads of `swap_same_frame` and `swap_tick_after` have no
  start-tick check. In `cal_early_couple` the host memory accepts every
  burst address at once until its fast burst has been seen.
- The testbench fails a run in which the model counts a timing ambiguity.
  `swap_after_load`, `swap_mid` and `cal_edge_couple` read `STATUS.BANK`
  or the DMA queue expecting completion 42 to 144 ticks before the
  testbench's bound on its host memory, so a slower host memory within
  that bound would fail those reads rather than pass them silently.
- The formal proof of the carry-save tree (formal/README.rst) covers its
  operand counts at small widths and the two trees of bcy_post_calc at
  their own width (62 bits), but not the 18-operand tree of
  bcy_post_hist at 59 bits or the 36-operand tree of bcy_post_mix_sum at
  54 bits. Those two are checked in simulation (`unit:post` and the
  coupled runs). Its two mutant rows, M58 and M59, are loop-bound faults
  proved equivalent, so no killed row lies in the tree's logic.
- M56 changes no output of the block. It is killed in `abort_load_coef` by
  the testbench's check of the lane evaluate flags, and M33 in `abort_pass`
  by the tick check of `ABORT_DONE`. Both checks read nets inside the top,
  so a run checked at the ports alone does not kill either mutant.
