.. ===========================================================================
.. testplan.rst : Boracay-ISS top-level test plan
.. ===========================================================================

=================================
Boracay-ISS Top-Level Test Plan
=================================

1 Testbench
===========

The top-level testbench (top module ``tb``, files in ``dv/tb/``, list
``dv/tb/tb.f``) drives ``bcy_top`` at its pins from a case directory written
by the case generator. The reference model reads the same directory and
returns every expected output over DPI-C. Expected values come from the
model, from the generator's plan or from a rule of the interface
specification, and never from the design. Every check adds to one pair of
counters, and a test ends with the line ``N passed, N failed``. A test with
a failure ends through ``$fatal``, so the simulator exits non-zero.

1.1 Components
--------------

The testbench is made of the modules listed below.

.. list-table:: Components
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``tb``
     - Clock, reset, tick counter, watchdog, register script and the closing
       summary. The directed tests are in ``tb_tests.svh``, included in
       ``tb``
   * - ``tb_pkg``
     - Constants, check counters, the random number stream and the model's
       DPI-C imports
   * - ``tb_axil_master``
     - AXI4-Lite master. Write address and data go together, address first or
       data first at random, with random byte strobes and response delays.
       Transfers timed to the cycle go without random timing, and the
       master records the tick of every handshake and of the first write
       response
   * - ``tb_host_mem``
     - AXI4 host memory slave. Sparse 256-bit words fetched from the model's
       host image, random ``arready``, first-beat latency and gaps, and one
       beat answered SLVERR or DECERR on request. On request it holds a
       load's last beat for the script, and answers one burst in the tick
       after its address
   * - ``tb_dac_stream``
     - One DAC array (12 instances). Ready profile, beat loading by
       ``o_dac_pair``, transfer on ``o_dac_update``, the board's line filter
       on every channel and its comparison with the planned voltage, stream
       rule checks
   * - ``tb_det_driver``
     - Detector and trigger pulses of the case at their times in
       picoseconds, with width, gap and edge margin checks
   * - ``tb_scoreboard``
     - Frame comparison, accuracy, results, faults, TTL edges, lane starts,
       endpoints, abort ramp and feedback latencies
   * - ``tb_board``
     - Board crosstalk check. The filtered outputs of all 192 channels are
       coupled through the inverse of ``I + C`` of the terms in play, which
       ``tb_board.c`` computes in double
   * - ``tb_cover``
     - Covergroups, cover properties and hit counters of the corner cases

1.2 Timing
----------

The clock period is 1,739 ps with a 1 ps time unit. The testbench counts
ticks from the first cycle after reset, as the block's timebase does, so
frame ``F`` is strobed at tick ``16F + 46``. Inputs are driven by
nonblocking assignments at the rising edge and outputs are sampled at the
rising edge. Detector and trigger edges come from the case in picoseconds
from the start of tick 0, at any phase to the clock. The driver checks
that every pulse and gap is at least 4 ns wide and that every rising edge
is at least 300 ps away from both clock edges around it, because the
specification does not say which edge samples a closer one.

Settings that the tests change at time zero are given as declaration
initializers, so that no ``initial`` block of a component races the test.
The testbench holds no state that depends on the simulator's initial
values, and it runs with the design's registers and memories started at
random values.

1.3 Probes
----------

Codes, records and TTL edges are taken at the pins and through the
registers. A few nets inside ``bcy_top`` are read as well, for quantities that
the pins do not show. They are listed below.

.. list-table:: Nets read inside ``bcy_top``
   :header-rows: 1
   :widths: 30 70

   * - Net
     - Use
   * - ``dec_valid``, ``dec``
     - Decision ticks against the model's windows, feedback latencies, gate
       coverage
   * - ``lane_go``
     - Lane start frames against the model, branch latency
   * - ``pos``, ``vel``, ``loc``, ``lane_ctx``
     - Planned endpoints, end positions, evaluate flags against the model,
       locate and reversal coverage
   * - ``abort_done``
     - ``STATUS.ABORT_DONE`` in every tick against the model
   * - ``lane_state``, ``lane_cmd*``, ``win_cmd*``, ``zone_cfg``
     - Junction, gate and rate coverage
   * - ``bank``, ``abort``, ``tbl_wr``
     - Calibration snoop for the ramp check and line filter, swap and abort
       coverage
   * - ``u_post.bank_in_flight``, ``u_post.cal_wr_valid_r``,
       ``u_post.cal_wr_bank_r``
     - Cycles from the last calibration read of a bank to a calibration
       write into it, against ``cal_margin``

2 Running
=========

A test is selected by plusargs. The simulator compiles ``rtl/bcy_sim.f``,
``dv/tb/tb.f`` and the model sources (``dv/model/bcy_model.c`` and
``dv/model/bcy_model_cam.c``) with top ``tb``, and the
``top`` and ``verilate`` targets of the Makefile run it (see ``tools/`` for
the simulator's command line). The same files build in Verilator 5 with
``--binary --timing --assert``, which is used for line, branch and
covergroup coverage. ``dv/tb/tb.f`` sets a 1 ps time scale and the include
path of the model's imports. Verilator's lint takes ``dv/tb/tb.vlt`` ahead
of ``dv/tb/tb.f``; it holds the testbench's waivers, each with its reason.
The plusargs are listed below.

.. list-table:: Plusargs
   :header-rows: 1
   :widths: 28 72

   * - Plusarg
     - Effect
   * - ``+case=DIR``
     - Case directory. Without ``+test`` the case is run and checked
   * - ``+test=NAME``
     - ``regs`` or ``dma_error``, which need no case
   * - ``+seed=N``
     - Seed of the testbench's random stream. Without it the seed is drawn
       from ``$urandom``, so it follows the simulator's seed
   * - ``+cycles=N``
     - Cycle budget of the watchdog. The default is the case's run length
       (three times that with ``+reset_mid``) plus 400,000 cycles
   * - ``+dac_stress=M``
     - 0 every DAC ready, 1 random backpressure inside the slack, 2 one frame
       stalled beyond it (underrun test)
   * - ``+stall_pct=P``
     - Chance in percent of a stall cycle with ``+dac_stress=1`` (default 30)
   * - ``+underrun_streams=HEX``
     - Streams stalled by ``+dac_stress=2`` (default a random nonempty set)
   * - ``+reset_mid=1``
     - Reset during DMA traffic and again while frames stream, then a full run
   * - ``+lat_ttl=CH``, ``+lat_lane=L``
     - Measure and check the feedback latencies to TTL channel ``CH`` and to
       the starts of lane ``L``, in place of the case's keys
   * - ``+host_err_resp=R``
     - Response of the failing beat in ``dma_error`` (2 SLVERR, 3 DECERR)
   * - ``+axi_fixed=1``
     - AXI4-Lite transfers without random timing
   * - ``+max_fail=N``
     - Stop after ``N`` failed checks (default 50)
   * - ``+verbose=1``
     - Print notes

A case can ask for a testbench feature with an optional key of its
``case.txt``, read through the model. The keys are listed below.

.. list-table:: Case keys
   :header-rows: 1
   :widths: 28 72

   * - Key
     - Effect
   * - ``latency_ttl``, ``latency_lane``
     - As ``+lat_ttl`` and ``+lat_lane``
   * - ``dma_err_addr``
     - The first read beat at this host address is answered SLVERR
   * - ``dac_ready_tick``
     - Every DAC stream holds ready low from reset until this tick
   * - ``dma_hold_addr_N``, ``dma_hold_tick_N``
     - One pair for each load whose start the specification fixes. The
       first read request at the host address must come two ticks after
       the tick, and must come
   * - ``dma_fast_addr``
     - The burst at this host address finds ``arready`` high and is
       answered in the next tick, so its first beat must be accepted three
       ticks after its load's start
   * - ``cal_margin``
     - A calibration write into a bank must come at least this many cycles
       after the last calibration read of that bank in bcy_post
   * - ``run_by``
     - The set-up must write ``CTRL.RUN`` by this tick, or the test fails
   * - ``branch_lanes``
     - Lane mask whose starts after each decision are measured by the
       decision's phase, as the ``BRANCH`` and ``LANE_START`` latency

3 Tests
=======

The tests are listed below with the section of the interface specification
that each one checks. Every test also runs the reset checks of section 4.1.
The case tests run the whole case (section 4.2), with frames, results,
faults, TTL edges, lane starts, endpoints and register state compared.

.. list-table:: Tests
   :header-rows: 1
   :widths: 18 30 34 8 10

   * - Test
     - Stimulus
     - Checks beyond the case checks
     - Spec
     - State
   * - ``smoke``
     - One lane on one linear primitive, one window on one detector, a branch
       on its result and a TTL edge after the branch
     - With ``+lat_ttl=6``, decision to TTL edge at most 16 cycles
     - 3, 8, 12
     - Passes
   * - ``lanes8``
     - All 8 lanes move on disjoint windows
     - Every electrode evaluated in one frame
     - 3.3, 8.2
     - Passes
   * - ``knots``
     - Positions on a knot, one ulp below, first and last knot, a reversal
     - Locate corners hit (section 5)
     - 4.2, 4.3
     - Passes
   * - ``accuracy``
     - Random trajectories over several primitives
     - Accuracy figures, line filter output within 0.55 LSB of the planned
       voltage
     - 4.6
     - Passes
   * - ``throughput``
     - All 8 lanes moving for 10,000 frames
     - No missing strobe, frames with all 192 electrodes evaluated, line
       filter output within 0.55 LSB of the planned voltage
     - 3.3, 4.6
     - Passes
   * - ``smoke +dac_stress=1``
     - Up to five stall cycles per stream and frame
     - No underrun, same results as without stalls
     - 3.3
     - Passes
   * - ``lanes8 +dac_stress=2``
     - The last beats of one frame stalled past the strobe on a random set of
       streams
     - Strobe of that frame withheld, exactly one ``UNDERRUN`` with the
       lowest stalled stream, stamped two or three frames after the
       withheld one, no dropped fault, every later frame one ramp step from
       the codes last applied, ``ABORT_DONE``, ``ABORT_CLEAR`` returns
       every lane to IDLE
     - 3.3, 11
     - Passes
   * - ``smoke +reset_mid=1``
     - Reset with a DMA burst outstanding, reset while a lane moves, then a
       full run
     - Reset checks after each reset, full case checks on the last run
     - 2.2, 7.2
     - Passes
   * - ``regs``
     - Register accesses in random AW/W order
     - Reset values, read back of every RW field, unmapped reads and writes
       answer SLVERR and change nothing, a read in the cycle of a write
       returns the old value, ``TICK_LO`` within the transfer, a full DMA
       queue refuses a push, ``DMA_DONE`` and ``o_irq``. ``CTRL.TICK_LOAD``
       loads tick 63:5 while halted with bits 4:0 counting on, also when
       written with ``RUN``, which is ignored, and is ignored while a
       program waits on a trigger. ``TICK_HI`` holds its latch across the
       carry into bit 32. ``ZONE_COUNT`` of every channel reads zero after
       reset and stays zero through writes. ``ID`` holds the header's block
       code and major and minor version in their fields, and the header's
       value is made of them. ``LATE_START`` reads zero after reset and
       after a write, and ``LATE_START_ENABLE`` reads back
     - 3.1, 7.1, 9
     - Passes
   * - ``dma_error``
     - A load across a 4 KB page with one beat answered SLVERR or DECERR, a
       load into the playing bank
     - ``DMA_ERROR`` and ``DMA_REFUSED`` with the table, loads discarded
       until a swap, ``SWAP_CANCELLED``, bank unchanged, the load then
       completes
     - 7.2, 7.3, 10
     - Passes
   * - Random start state
     - Any case with the design's registers and memories started at random
     - As the case
     - 2.2
     - Passes on ``smoke``
   * - ``junction_tie``, ``junction_cross``, ``convoy``, ``convoy_same``
     - Two approaches on one junction in one frame, a later request behind a
       waiting one, convoys that ask for electrodes they already hold, and
       a ``LANE_RELEASE`` of a lane that owns the junction another lane
       waits for
     - Grant order through the lane start frames and the frames, the waiting
       approach started in the frame after the release and counted in
       ``LATE_START``. Ownership, atomic grants, oldest first and progress
       are also proved by ``bcy_junction:prove`` at 4 lanes
       (formal/README.rst)
     - 8.1, 8.2, 13
     - Passes
   * - ``collision``
     - Two resting lanes ask for electrodes under each other, then
       ``CTRL.ABORT`` and ``ABORT_CLEAR``
     - ``DEADLOCK`` with both lanes in the mask, ramp frames. The deadlock
       frame and mask are also proved by ``a_deadlock`` in
       ``bcy_junction:prove``
     - 8.2, 11
     - Passes
   * - ``gate_close``, ``gate_delay``
     - The zone's lane leaves the zone mid-window with one channel at its
       threshold, a gate delay lowered between back-to-back windows
     - Decisions and counts through the model's results. Single counting in
       non-overlapping intervals, each with its own frame's gate, is also
       proved for one channel at small sizes (bcy_readout_chan proof)
     - 8.4, 8.5
     - Passes
   * - ``swap_mid``, ``dma_error`` (case)
     - A swap while a lane plays, loads and a swap behind it, a load whose
       17th beat fails
     - Lanes keep their bank, the start tick of the load that waits for
       the playing lane and a calibration write at least 4 cycles after a
       read of its bank, ``DMA_ERROR``, ``SWAP_CANCELLED``
     - 7.3, 7.4
     - Passes
   * - ``abort_pass``
     - ``CTRL.ABORT`` during a junction pass with windows and TTL events
       pending, then a clear and a restart
     - ABORTED results, TTL safe levels, ramp, lanes IDLE
     - 11
     - Passes
   * - ``arm``, ``window_overlap``, ``ttl_latency``
     - Armed lanes on BRIGHT and DARK, a branch on an overwritten window,
       waits followed by TTL events
     - ``RESULT_LOST``, decision to TTL edge at most 16 cycles
     - 6.2, 8.3, 12
     - Passes
   * - ``split_merge``, ``pass_refused``
     - A split with a refused start on the partner and a merge back, a pass
       and an exit without their junctions
     - ``ILLEGAL_LANE``, partner position and gating. The split and merge
       transfers of the owner map are also proved by ``a_owner_source`` in
       ``bcy_junction:prove``
     - 8.2, 8.3
     - Passes
   * - ``early_backpressure``
     - Every DAC ready low until the tables are loaded
     - No beat before calibration is valid, no underrun
     - 3.3, 7.4
     - Passes
   * - ``seq_faults``
     - A ``LANE_RELEASE`` and a ``WINDOW`` stamped 64 ticks in the past,
       nested loops of three and two passes pulsing two TTL channels,
       ``IRQ``, an undefined opcode at instruction 301, then a second run
       that executes ``ABORT``, and ``CTRL.ABORT_CLEAR``
     - ``LATE_CMD`` for the release and the window, the late window still
       deciding BRIGHT, ``LATE_COUNT``, every TTL edge of the loops,
       ``IRQ_STATUS.SEQ`` set and cleared, ``ILLEGAL_INSTR`` with the low
       byte of the index and ``STATUS.HALTED``, both lanes in ABORT and
       then IDLE after the clear
     - 6.1, 6.3, 9.3, 10, 11
     - Passes
   * - ``ttl_late``
     - TTL events due before they can land, one of them also a late
       command, an on-time event, and a later event on a late event's
       channel
     - ``LATE_TTL`` with the channel and the edge within the late bound,
       ``LATE_CMD``, the later event on its tick, ``LATE_COUNT`` before
       and after
     - 6.1, 8.6, 10
     - Passes
   * - ``readout_timeout``
     - A window on a zone that the lane never enters, two windows driven
       to the LLR limits by the largest weights, and three channels
       deciding in one cycle
     - ``READOUT_TIMEOUT``, BRIGHT and DARK reached only by saturation on
       the model's ticks, the three decisions and their result records
     - 8.4, 8.5, 10
     - Passes
   * - ``arm_undecided``
     - Arms whose windows end UNDECIDED and TIMEOUT, and an arm of an
       approach and a linear move that decides DARK, with another lane's
       approach on the same junction stamped after it
     - ``ARM_NO_DECISION`` for each undecided arm, ``READOUT_TIMEOUT``, the
       disarmed lane taking a later start, the DARK candidate started and
       the other lane's approach granted the junction on its stamp
     - 8.2, 8.3, 10
     - Passes
   * - ``acquire_timeout``
     - A request for electrodes under a resting lane with
       ``ACQUIRE_TIMEOUT`` at 8, then the same request with the timeout
       disabled
     - ``ACQUIRE_TIMEOUT`` in its frame window, the lane free to move in
       its own window afterwards, and the second request granted once the
       holder moves away. The frame of the timeout is also proved by
       ``a_timeout`` in ``bcy_junction:prove``
     - 8.2, 9.2, 10
     - Passes
   * - ``outside_grid``
     - Trajectories that start below the grid, leave it twice, and rest
       one ulp outside and exactly on each end of it
     - One ``OUTSIDE_GRID`` per trajectory that leaves the grid, near the
       frame of its first outside position, and none on the grid's ends
     - 4.3, 10
     - Passes
   * - ``endpoint_miss``
     - Trajectories whose stored endpoint is exact, one ulp off and one
       electrode off
     - ``ENDPOINT`` for the two misses in the endpoint frame, and the lane
       left where its differences land
     - 4.2, 10
     - Passes
   * - ``lane_queue``
     - Six starts for one lane issued back to back, then a start and an
       arm naming a split or merge descriptor, a split naming a linear one
       and a split with the lane as its own partner
     - ``SEQ_PC`` on the sixth start while the sequencer stalls, every
       start in its planned frame, ``ILLEGAL_LANE`` for each refused
       command, the lane and the named partner IDLE afterwards and the lane
       starting later
     - 6.1, 8.1, 8.3
     - Passes
   * - ``ttl_exact``
     - TTL events after a ``WAIT_TIME`` with delays up to 40,000 ticks, two
       events due at one tick, timestamps swept across the late bounds
     - Each on-time edge on its one tick, ``LATE_TTL`` exactly below the
       queue cycle plus 5, ``LATE_CMD`` exactly below the queue cycle,
       ``LATE_COUNT``
     - 6.1, 8.6
     - Passes
   * - ``zone_edge``
     - Zones with an end on a resting lane's position, one ulp beside it or
       a high word away, and speed limits of 1 and 0
     - BRIGHT where the gate is open, TIMEOUT and ``READOUT_TIMEOUT``
       where it is closed
     - 8.4
     - Passes
   * - ``clamp``
     - Window, step and combined clamps, ``CTRL.CLAMP_CLEAR``, then 48
       first clamps in two frames
     - ``WINDOW_CLAMP`` and ``STEP_CLAMP`` once per sticky bit,
       ``CLAMP_STICKY`` and ``CLAMP_COUNT`` during the run, a full fault
       queue with 26 dropped faults in ``FAULT_INFO``
     - 4.5, 10
     - Passes
   * - ``lane_refuse``
     - Lane commands naming a descriptor of the wrong kind, or the lane as
       its own partner or donor
     - ``ILLEGAL_LANE`` for each, the lane stays and moves afterwards
     - 8.2
     - Passes
   * - ``photons``
     - Poisson photons at a random phase over whole windows, widths from
       4 ns up, bursts at 4 ns high and 4 ns low, on SPRT windows, windows
       that end at their first or second counted photon, windows that
       decide on a running count and windows that drift to DARK, where each
       counted photon delays the decision
     - Every decision and its tick against the model, which counts each
       pulse from its synchronized tick. ``ZONE_COUNT`` read in the tick
       each counted pulse is seen or the tick after, including pulses of
       the interval in progress at an early decision
     - 8.4, 8.5
     - Passes
   * - ``photon_gate``
     - The gate opens and closes mid-window, with photons seen in the last
       and first tick around each edge and Poisson photons and bursts on
       both sides
     - A photon counted on the wrong side of a gate edge changes a decision
       and a ``ZONE_COUNT`` read
     - 8.4, 8.5
     - Passes
   * - ``loop_zero``
     - ``LOOP`` on a counter cleared by ``CTRL.RUN``, on one loaded with
       zero and again on the wrapped counter, and a counter of one
     - A TTL edge on every path taken and none on a path skipped
     - 6.1, 6.3
     - Passes
   * - ``halt_blocked``
     - ``CTRL.HALT`` during a ``WAIT_TRIG`` and a ``WAIT_TIME``, with a start
       and a TTL event queued, then a third run with a trigger wait
     - ``SEQ_PC`` on the abandoned wait, ``STATUS.HALTED``, the queued
       start and edge after the halt, no edge behind an abandoned wait
     - 6.1
     - Passes
   * - ``arm_lost``
     - An arm naming a window four back
     - ``RESULT_LOST`` with the channel within the arm's staging time, the
       lane disarmed in HOLD, the sequencer still running
     - 6.2, 6.3, 8.3
     - Passes
   * - ``arm_lost_back``
     - Arms naming a window 200 back after one window, 4 and 5 back while
       the newer windows wait in the window buffer and the named entry
       still shows a decision, 1 back after one window and 0 back on a
       channel without windows, each followed by a start of the same lane.
       ``ACQUIRE_TIMEOUT`` at 8, with one arm's union under another lane
     - ``RESULT_LOST`` with the channel within each arm's staging time, no
       ``ACQUIRE_TIMEOUT`` and no start of a candidate, and the next start
       of each lane on its stamp
     - 6.2, 6.3, 8.3
     - Passes
   * - ``arm_lost_wait``
     - An arm issued while its window is pending, waiting in the lane's
       queue behind a staged move until four more windows have left the
       buffer, and two lanes asking for the free electrodes of its union
       right after its check
     - ``RESULT_LOST`` at the check when the lane takes the arm, the lane
       keeping its own window and taking its next command, the other two
       lanes granted and started on their stamps
     - 6.2, 8.2, 8.3
     - Passes
   * - ``arm_dark_approach``
     - Two arms whose BRIGHT candidate is a linear move and whose DARK
       candidate is an approach onto a free junction, each holding its
       union while another lane's approach onto the same junction waits.
       The first window decides BRIGHT and the other lane's approach is
       stamped three frames after the arm's start. The second decides DARK,
       and the armed lane goes on to a pass and an exit
     - The BRIGHT arm starting its move in the frame after the decision
       and the waiting approach starting on its stamp, with no late start
       and no ``DEADLOCK``. The DARK arm starting its approach, its pass
       accepted on the junction it kept, and the waiting approach starting
       at the end of the exit's last settle frame, counted in
       ``LATE_START`` and posting ``LATE_START``. ``LANE_STATE`` of all four
       lanes after each start
     - 8.1, 8.2, 8.3
     - Passes
   * - ``wait_lost``
     - Four runs, each ending on a wait or branch that names a window never
       issued since its ``CTRL.RUN``: a branch 1 back after one decided
       window, a branch 0 back on a channel whose only window was issued in
       the run before, a ``WAIT_RESULT`` 1 back while the run's only window
       waits for its stamp, and a ``WAIT_RESULT`` 0 back on a channel that
       never had a window. A branch 0 back on a decided window is taken
     - ``RESULT_LOST`` with the channel within two frames of the
       instruction, ``STATUS.HALTED`` and ``SEQ_PC`` on the instruction, no
       TTL edge behind it, and the windows of the halted runs still
       deciding
     - 6.1, 6.2, 6.3
     - Passes
   * - ``run_renumber``
     - A 60-frame window left open by a halt, then in the next run a window
       on the same channel, an arm of another lane, a ``WAIT_RESULT`` and a
       ``BRANCH``, all 0 back. A channel whose window 1 of the first run
       decided BRIGHT gets its fifth window, which waits in the window
       buffer behind a full channel while another lane's arm names it
     - Result records numbered 1 and 2 on the first channel and 5 on the
       second, ``SEQ_PC`` on the wait after the old window's DARK, the
       branch taken on the new window's BRIGHT, each arm starting the
       candidate of its new window's decision in the frame after it, and
       no fault
     - 6.1, 6.2, 8.3, 8.5
     - Passes
   * - ``acquire_pair``
     - A split and a merge waiting on a resting lane with
       ``ACQUIRE_TIMEOUT`` at 8
     - ``ACQUIRE_TIMEOUT`` for each, the partner and the donor free
       afterwards, the donor in HOLD
     - 8.2, 8.3
     - Passes
   * - ``tick_wrap``
     - ``CTRL.TICK_LOAD`` while halted to 3,072 ticks below 2^32, and once
       while running
     - ``TICK_LOAD_LO`` read back, ``TICK_LO`` and the ``TICK_HI`` latch
       before and after 2^32, waits on 64-bit times, a start stamped above
       2^32
     - 3.1, 6.1, 9.2
     - Passes
   * - ``stage_edge``
     - A start, an arm and a split leaving the sequencer exactly ``K``
       ticks before a sample point, and one tick later
     - Start frames of each pair one frame apart, so one more cycle of
       staging moves a start
     - 8.1
     - Passes
   * - ``lanes8_lead``, ``lanes8_late``
     - Eight ``LANE_START`` commands stamped for one sample point and
       issued back to back in lane order and in scrambled orders, the
       first leaving exactly the specified lead before it, then 12 and 28
       ticks later
     - Start frames from the descriptor port's order of service, so with
       the lead all eight start in that frame, and each late start counts
       in ``LATE_START`` and posts ``LATE_START`` with its lane. No start
       is lost, and every lane ends in HOLD at its endpoint
     - 8.1, 9.2, 10
     - Passes
   * - ``swap_after_load``
     - Loads into the fill bank with a swap directly behind them, lanes
       staging at the first sample point after the loads' latest end
     - Every code of the lane playing across the swap from the old bank,
       every code of the later lanes from the new one
     - 7.4
     - Passes
   * - ``swap_same_frame``
     - A swap applied at the end of a last settle frame, a lane staging at that
       sample point and one a frame later, a load into the bank still
       referenced
     - The first lane plays the old bank throughout, the second the new,
       the load waits for the reference to end
     - 7.4, 13
     - Passes
   * - ``swap_tick_after``
     - As ``swap_same_frame``, the second lane leaving the sequencer one
       tick after the swap's sample point
     - The second lane plays the new bank
     - 7.4
     - Passes
   * - ``abort_swap``
     - A swap waiting for a playing, a staged and an armed lane on the
       fill bank when an abort takes effect, a swap pushed during the ramp,
       and a lane started after ``CTRL.ABORT_CLEAR``
     - Ramp codes towards the safe codes of the bank that is ``P`` in each
       frame, so each swap is seen in the frame it is applied.
       ``STATUS.BANK``, ``IRQ_STATUS.SWAP`` and the DMA queue count before
       and after each swap, the new lane's codes from the bank playing at
       the clear
     - 7.4, 11, 13
     - Passes
   * - ``abort_load``
     - A load into the bank of a playing lane, waiting at the head of the
       queue when an abort takes effect
     - The load's first read request in the frame from tick
       ``16(F + 1) + 1`` for an abort at ``16F``. ``DMA_STATUS`` queue count
       and completed loads just before and after the abort and once the
       load must be done, still during the ramp. A lane after the clear
       and a swap plays the loaded calibration, and every calibration write
       comes at least 4 cycles after a read of its bank
     - 7.3, 7.4, 11
     - Passes
   * - ``abort_load_coef``
     - A coefficient load into the bank of a playing lane, waiting at the
       head of the queue when an abort takes effect and written during the
       ramp, while the frozen lane still owns its electrodes
     - The load's first read request not before tick ``16(F + 1) + 1`` for
       an abort at ``16F``, ``DMA_STATUS`` before and after the abort and
       once the load must be done, the frozen lane in ABORT, no read of a
       coefficient bank in a cycle that writes it
       (``a_no_read_write_collision``), and a lane after the clear and a
       swap playing the rewritten rows
     - 7.4, 11
     - Passes
   * - ``arm_drop_swap``
     - A swap waiting for an arm on the fill bank whose window ends
       UNDECIDED just before a sample point, and two lanes leaving the
       sequencer in that tick and the tick after
     - The swap applied at that sample point, seen in ``STATUS.BANK``,
       ``IRQ_STATUS.SWAP`` and in the codes of the two lanes, which play
       the old and the new bank. ``ARM_NO_DECISION``
     - 7.4, 8.3, 13
     - Passes
   * - ``cmd_buffers``
     - Five one-frame windows on one channel, four of them with one stamp,
       then seven TTL events on one channel, issued back to back, then a
       window that decides early with the next one stamped behind it
     - ``SEQ_PC`` on the fifth window and the seventh event, the decision
       ticks of windows opening in the stamp's frame, the next, and the
       fourth and fifth after it, ``LATE_CMD`` in the frames the last two
       leave the buffer, ``LATE_COUNT``, the TTL levels of events due at
       one tick, and the next window opening only after the early result
       is posted
     - 6.1, 8.4, 8.6
     - Passes
   * - ``halt_buffers``
     - ``CTRL.HALT`` while the sequencer stalls on a window, with two TTL
       events behind a full TTL queue and two windows behind a full
       channel in the buffers, one for an idle channel
     - ``SEQ_PC`` on the abandoned window, ``STATUS.HALTED``, the
       buffered windows' decisions and TTL edges after the halt,
       ``LATE_CMD`` for each of the four as it leaves, ``LATE_COUNT``
       before and after
     - 6.1, 8.4, 8.6
     - Passes
   * - ``clamp_again``
     - 24 electrodes clamping every frame of two plays, 100 and 2,700
       frames long, three ``CTRL.CLAMP_CLEAR`` writes while they clamp
     - One fault per electrode and rise, ``CLAMP_COUNT`` exact between the
       plays and saturated at the end, ``CLAMP_STICKY``, ``FAULT_INFO``
       dropped count
     - 4.5, 10.1
     - Passes
   * - ``clamp_wait``
     - All 192 electrodes clamping in one frame and the two after it,
       ``CTRL.CLAMP_CLEAR`` while most of their faults wait, and all of
       them clamping again while the last faults still wait
     - Bits of waiting faults kept by the clear (at least 107 of 192),
       one fault per rise as a set, queued plus dropped equal to the rises
       counted from ``CLAMP_STICKY``, ``CLAMP_COUNT``
     - 10.1
     - Passes
   * - ``branch_strobe``
     - 32 windows whose decisions fall in every phase of a frame, each
       followed by a ``BRANCH`` and a ``LANE_START`` of the lane it
       selects (lane 0 on BRIGHT through the jump, lane 1 on DARK), which
       already holds its grant and restarts its hold
     - Each decision on its tick, each start in the one frame the model
       gives, every decision starting a lane, all 16 phases seen. Decision
       to first strobe printed by phase and by lane (at most 89 cycles)
     - 6.1, 6.3, 8.1, 12
     - Passes
   * - ``tick_load_edge``
     - Twelve ``CTRL.TICK_LOAD`` writes performed in exact ticks, whose
       load cycles fall in each of the six ticks up to a sample point,
       moving the count 16 frames back and forward. A staged and granted
       start, a waiting window and TTL events due one tick before the load
       cycle to two after it are stamped in the count that makes them due.
       The first load also has a full TTL queue and two TTL events in the
       sequencer's buffer
     - Each start at the first sample point at or after its stamp in the
       new count, each window opening there, each TTL edge on its tick in
       the new count and the one due before the load cycle in the old,
       the buffered event on time against the new count and the one behind
       it late, with ``LATE_CMD`` and ``LATE_TTL`` stamped in frames of
       the new count
     - 3.1, 6.1, 8.1, 8.4, 8.6, 13
     - Passes
   * - ``arm_lost_many``
     - An arm on window 1 of a channel waits in its lane's queue behind a
       hold of 1,049 frames while windows 2 to 513 are issued and
       decided. Window 513 shares window 1's number and entry and decides
       BRIGHT
     - ``RESULT_LOST`` with the channel in the frame the lane takes the
       arm, no candidate started, the lane's next start on its stamp, all
       513 results popped with the script's ``Q``
     - 6.2, 8.3, 8.5
     - Passes
   * - ``window_drops``
     - 252 runs, each filling a channel, leaving a window of a second
       channel behind that channel's third window in the window buffer and
       aborting, then a branch on the second channel's window 257 while it
       waits in the buffer and its entry holds window 1
     - The branch waits for window 257's own BRIGHT and jumps, 512
       ``ABORTED`` results, no other fault than the four
       ``READOUT_TIMEOUT`` of windows 1 to 4
     - 6.2, 8.5, 11
     - Passes
   * - ``gate_blind``
     - Gate delay lowered from 255 to 0 between back-to-back windows, photons
       on the ticks around the first window's end, a window blind
       throughout and one behind it, Poisson photons of a bright ion
     - Decisions of windows whose blind intervals leave the SPRT alone and
       are no open frames, TIMEOUT and ``READOUT_TIMEOUT`` for the blind
       window, the previous interval kept across it, ``ZONE_COUNT`` read at
       every photon
     - 8.4, 8.5
     - Passes
   * - ``early_close``
     - Decisions on the interval of a window's second or third last frame,
       with the next window stamped for the frame after its last
     - The next window opens in its stamp's frame and decides on its first
       interval, so no window is open after its last frame
     - 8.4
     - Passes
   * - ``cut_short``
     - Early decisions on the second last interval, followed by a window
       with a gate delay lowered from 12 or 16 to 0, and by one with the
       same delay
     - The first interval of the next window is blind when it begins before
       the nominal end of the interval cut short, and counts when it begins
       there
     - 8.4, 8.5
     - Passes
   * - ``abort_clear_early``
     - Aborts with every electrode on its safe code, most of them starting
       at the first sample point after the clear of the one before. A
       ``CTRL.ABORT_CLEAR`` performed in each of the first 20 ticks after
       the sample point, in tick ``16F + 37`` and from ``16F + 38`` on
     - ``STATUS.ABORT`` and ``LANE_STATE`` still in the abort after each
       early clear, ``ABORT_DONE`` first read set by a read accepted in
       tick ``16F + 38``, the clear from tick ``16F + 38`` ending the abort
       with every lane IDLE, one ABORTED result per abort and the TTL safe
       levels
     - 3.1, 11
     - Passes
   * - ``run_load``
     - With the sequencer halted, an 8,192-word load into the instruction
       memory queued behind a 1,024-word load of table 5, with
       ``CTRL.RUN`` written while it waits, while its words land and in
       the tick in which it completes. Then a one-word load that changes
       the program, and ``CTRL.RUN`` in the tick after it completes
     - ``STATUS`` halted and ``SEQ_PC`` on the ``HALT`` after each ignored
       write, no TTL edge from the set-up image or the long load's image,
       ``DMA_STATUS`` busy during the load and empty after it, and the
       program of the one-word load running from the accepted write. The
       testbench places both writes on their ticks exactly
     - 6.1, 7.4, 13
     - Passes
   * - ``late_owed``
     - 17 late TTL events that fill the fault queue, then 2,400 pairs of a
       late ``LANE_RELEASE`` of an idle lane and a late TTL event issued
       back to back, so each pair posts three faults against one accepted
       a tick
     - ``SEQ_PC`` 2,400 and 4,800 ticks into the burst no further than one
       accepted fault a tick allows with 248 ``LATE_CMD`` faults of TTL
       commands and 8 of lane releases owed, the lane unit's being offered
       first, and 12 ``LATE_TTL`` faults owed by the TTL unit, and at least
       as far as the lanes allow once a unit owes 248. The ranges are
       1,797 to 1,857 and 3,397 to 3,457 instructions, and those for a
       limit of 496 (1,963 to 2,021 and 3,563 to 3,621) lie above them, so
       a limit of 496 on TTL commands fails. ``LATE_COUNT``,
       ``FAULT_INFO`` with 32 queued and every other fault dropped, and a
       TTL event on its tick once every fault is accepted
     - 6.1, 8.6, 10
     - Passes
   * - ``refuse_reserved``
     - A ``LANE_START`` for the reserved partner of a playing split, issued
       one tick ahead of a ``LANE_START`` for an idle lane whose ready tick
       ``E + 17`` falls exactly on the sample point of its stamp
     - ``ILLEGAL_LANE`` for the partner, the second lane starting at that
       sample point and no late start, so the refused command used no
       port time
     - 8.1, 8.3
     - Passes
   * - ``refuse_restage``
     - A ``LANE_START`` naming a split descriptor and a ``LANE_ARM`` on a
       channel without a window, each directly followed by a ``LANE_START``
       for the same lane, leaving the sequencer 41 or 44 ticks (ready
       exactly at the sample point) and 36 or 39 ticks (ready 5 ticks
       after it) before a sample point
     - ``ILLEGAL_LANE`` and ``RESULT_LOST``, and each start in the one frame
       that an ask for the port in tick ``E + 14`` gives. A lane that asks
       a tick later starts the first two a frame late, and one that asks
       right after the drop starts the last two a frame early
     - 8.1, 8.3
     - Passes
   * - ``refuse_boundary``
     - Two splits ending their last settle frames at one sample point
       ``B``, with a ``LANE_START`` for one partner leaving the sequencer at
       ``B - 1`` and one for the other partner at ``B``
     - ``ILLEGAL_LANE`` for the first partner, which stays at its part's end
       position, and the second partner starting on its stamp at
       ``B + 32``
     - 8.1, 8.3, 13
     - Passes
   * - ``split_refuse_hold``
     - A ``SPLIT`` naming a partner in HOLD with an empty queue, and one
       naming an IDLE partner with a ``LANE_START`` staged for a later stamp
     - ``ILLEGAL_LANE`` for each splitting lane, both splitting lanes still
       IDLE, the first partner still in HOLD and the second starting on its
       stamp
     - 8.3, 13
     - Passes
   * - ``load_wait``
     - A one-word calibration load and a swap pushed while a lane plays
       the fill bank, and a ``LANE_START`` for another lane leaving the
       sequencer at the sample point after the lane's last settle frame
       ends
     - The second lane's codes from the calibration of the bank that
       played before the swap, the load's first read request in the
       frame that starts one tick after that sample point, and a
       calibration write at least 4 cycles after a read of its bank
     - 7.3, 7.4
     - Passes
   * - ``accuracy_two_pole``
     - The primitives and swings of ``accuracy`` with two poles of up to 0.5
       per electrode
     - Every code within 1 LSB of the double value and at least 99.5% equal
       to its round half up, the share printed, line filter output within
       0.55 LSB of the planned voltage
     - 4.5, 4.6
     - Passes
   * - ``throughput_two_pole``
     - All 8 lanes moving for 10,000 frames with two poles per electrode
     - As ``throughput``
     - 3.3, 4.6
     - Passes
   * - ``settle_two_pole``
     - Coasts that stop dead at full speed with poles near 0.5, a split
       and a merge that stop the same way, and a start stamped for the end
       of the first settle frame
     - Both settle frames evaluated at the endpoint, the partner's part
       included, the held codes through the line filter within 0.55 LSB,
       the stamped start a frame later and counted in ``LATE_START``
     - 4.2, 4.5, 8.1, 8.3
     - Passes
   * - ``full_scale_rest``
     - Codes of about 30,000 and -30,000 at rest and in motion, on taps
       whose one-by-one rounding would not sum to one
     - Line filter output within 0.55 LSB of the planned voltage at rest,
       no clamp
     - 4.5, 4.6, 5.5
     - Passes
   * - ``clamp_two_pole``
     - Window and step clamps in a coast with poles near 0.5, an abort
       while two lanes coast, the clear and a restart
     - One ``WINDOW_CLAMP`` or ``STEP_CLAMP`` per clamping electrode in its
       planned frame, ``CLAMP_STICKY`` before the abort, the ramp, the codes
       after the restart at history depths 0 and 1
     - 4.5, 10.1, 11
     - Passes
   * - ``swap_poles``
     - Swaps and a load between three calibrations with their own poles,
       one swap at the sample point between a lane's two settle frames
     - Every lane on the taps, gain and offset of the bank it latched, both
       settle frames included, and the load not reading its first word
       before the tick after the sample point that follows the second
       settle frame
     - 7.4, 4.5
     - Passes
   * - ``rate_accuracy``
     - Five lanes on tables of 16 fine steps per nominal frame at rates 1,
       3, 16, 37 and 64, one rate at a time
     - Every code within 1 LSB of the double value and at least 99.5% equal
       to its round half up at each rate, the figures printed by rate, line
       filter output within 0.55 LSB of the planned voltage
     - 4.2, 4.6
     - Passes
   * - ``rate_endpoints``
     - Every rate from 1 to 64 on segments that are not multiples of the
       rate, of exactly the rate and of multiples of it
     - Endpoint bit-exact in the frame ``F0 + S`` of the plan at every rate,
       start frames against the plan and the model
     - 4.2, 8.1
     - Passes
   * - ``rate_lanes8``
     - Eight lanes at rates 2 to 64 for 10,000 frames, with a segment end
       in every frame, each start stamped for the end of the previous last
       settle frame
     - No missing strobe, start frames against the plan, line filter
       output within 0.55 LSB of the planned voltage
     - 3.3, 4.2, 8.1
     - Passes
   * - ``rate_reversal``
     - A turn inside one segment at rates 7 and 40
     - Frames and endpoints, reversal cover point
     - 4.2
     - Passes
   * - ``rate_arm``
     - Arms at rate 64 whose candidates cross a segment end in their first
       frame, one whose bright candidate, not taken, plays a short first
       frame, and an arm at rate 24 that decides BRIGHT
     - Decision to the first strobe at most 64 cycles, no
       ``SHORT_SEGMENT``
     - 4.2, 8.3, 12
     - Passes
   * - ``rate_stage8``
     - Eight ``LANE_START`` commands for one sample point at rate 1 and at
       rate 64, once with the lead of rate 1
     - Start frames against the plan's ready ticks, ``E + 17`` at rate 1
       and ``E + 17 + 64`` at rate 64, and ``LATE_START``
     - 8.1
     - Passes
   * - ``rate_branch``
     - As ``branch_strobe`` with the starts at rate 64
     - Decision to the strobe of a ``LANE_START`` after ``BRANCH`` at most
       153 cycles in every phase
     - 8.1, 12
     - Passes
   * - ``rate_split_merge``
     - A split at rate 5 and a merge at rate 64, a start refused for the
       reserved partner
     - Partner position and gating, ``ILLEGAL_LANE``, frames and endpoints
     - 8.3, 13
     - Passes
   * - ``rate_abort_pass``, ``rate_abort_short``
     - ``CTRL.ABORT`` during a junction pass at rate 64, and at the sample
       point of a short frame already computed ahead
     - Frozen positions, ABORTED results, no ``SHORT_SEGMENT`` for the
       frame the abort takes, one for the other lane's short frame
     - 4.2, 11, 13
     - Passes
   * - ``rate_short``
     - Segments shorter than the rate in the middle of a trajectory, in a
       row and at its start
     - One ``SHORT_SEGMENT`` per primitive in its first short frame,
       endpoint bit-exact in the frame of the ``S`` that was played
     - 4.2, 10
     - Passes
   * - ``rate_refill``
     - All eight lanes at rate 64 on one bank, each with 24 one-step
       segments in a row that start in the same frame for every lane
     - Positions and codes against the model while every lane refills in
       the same cycles, one ``SHORT_SEGMENT`` per lane, no
       ``a_ahead_in_time`` or ``a_refill_wait`` failure. The refill wait is
       also proved by ``bcy_traj:refill`` (formal/README.rst)
     - 4.2, 10
     - Passes
   * - ``rate_gate``
     - One glide through a zone at rate 4 and back at rate 16, with the
       speed limit between the two frame speeds
     - BRIGHT on the slow pass, TIMEOUT and ``READOUT_TIMEOUT`` on the
       fast one
     - 4.2, 8.4
     - Passes
   * - ``rate_change``
     - One lane at rates 1, 9, 64, 2, 33 and 64 on consecutive primitives
     - Start frames against the plan, frames and endpoints
     - 4.2, 8.1
     - Passes
   * - ``rate_refuse``
     - A refused ``LANE_START`` at rate 64 and at rate 1, each with a start
       queued behind it
     - The queued start asks for the port in tick ``E + 16 + 64`` after the
       refusal at rate 64 and ``E + 14`` at rate 1, so it starts on its
       planned frame and no earlier or later, ``ILLEGAL_LANE``
     - 8.1
     - Passes
   * - ``accuracy_couple``, ``throughput_couple``
     - Random trajectories on all 8 lanes, and ``throughput``, with four
       coupling terms on every two-pole record
     - Codes against the model, the board check in every frame with every
       electrode owned (worst 0.537 and 0.548 LSB seen)
     - 4.5, 4.6
     - Passes
   * - ``rest_couple``
     - Every lane rests on its own 24 electrodes while lane 3 moves beside
       the resting lane 4. A swap to a bank with other coupling terms is
       applied while every lane rests, and lane 3 then moves again on the
       new bank
     - Resting codes against the model, the board check, swap while
       resting
     - 4.5, 5.5, 13
     - Passes
   * - ``restart_couple``
     - A lane ends, rests eight frames beside a moving lane and starts
       again on the same electrodes, while every other lane rests on its
       own 24 electrodes, so all 192 are owned throughout
     - Codes against the model, last Horner values offered by the resting
       lane, and the board check on every electrode in every frame
     - 4.5, 13
     - Passes
   * - ``abort_couple``
     - ``abort_pass`` with coupling and rest values of the new safe codes
     - Ramp frames unmixed, rest values offered after the ramp
     - 11, 13
     - Passes
   * - ``offsets_couple``
     - Drawn terms at offsets 12 and 16 only, besides the terms at 1 and 2
       that cross slot edges or name electrodes outside 0 to 191. Lanes 0
       and 7 move over the ends of the array while the other six rest
     - Codes against the model, the board check
     - 4.5
     - Passes
   * - ``split_merge_couple``
     - A split and a merge handing over coupled electrodes, and a lane
       starting beside a resting lane on electrodes that offered rest
       values. A window limit and a step limit placed so that only the
       compensation crosses them
     - Codes against the model through both handovers, and one
       ``WINDOW_CLAMP`` and one ``STEP_CLAMP`` on the planned electrodes
       and frames
     - 4.5, 13
     - Passes
   * - ``reset_couple``
     - ``smoke`` with coupling under ``+reset_mid=1``
     - Reset checks, with a register access in the first cycle after each
       reset, and the whole case after the resets
     - 2.2, 4.5
     - Passes
   * - ``cal_edge_couple``
     - Four rounds of coupled calibration loaded into the bank that is not
       playing while three lanes rest and three move, each swapped in once
       its load must be done. In each round lane 7 plays the old bank
       across the swap, so the next load waits for its reference and starts
       in tick ``16(F + 2) + 1`` after its last settle frame ``F``, with its
       first words on lane 7's own electrodes. The last round loads 24
       words
     - Codes and frames against the model across every swap, resting
       electrodes on bank ``P``'s new terms and rest values, ``STATUS.BANK``
       after each swap, the DMA queue empty before each swap, the start
       tick of every waiting load, and a calibration write at least 4
       cycles after a read of its bank
     - 4.5, 5.5, 7.4
     - Passes
   * - ``cal_late_couple``
     - A 24-word calibration load into the bank of a lane that plays it
       across a swap waits for the lane's last settle frame, with a swap
       pushed behind it. The host memory holds the load's last beat until
       6 ticks before the first sample point after its bound, the latest
       beat for a swap there
     - The load's start tick, its last beat in its tick, codes and frames
       against the model with the swap at that sample point, the lane
       resting on the last word written from that frame, ``STATUS.BANK``
       on both sides of the swap, and a calibration write at least 4
       cycles after a read of its bank
     - 4.5, 7.4
     - Passes
   * - ``cal_early_couple``
     - As ``cal_late_couple`` with a 16-word load of the last slot's
       electrodes whose first burst is answered at once, so that its first
       word is written 23 cycles after the sample point that ends the
       lane's reference, the earliest tick the specification allows
     - As ``cal_late_couple``, with the first beat accepted three ticks
       after the load's start and the least margin from a read to a write
       of the bank printed
     - 4.5, 7.4
     - Passes
   * - ``swap_behind_load_couple``
     - Three rounds of a coupled calibration load of 24, 96 and 192 words
       into the bank that is not playing, each with a swap pushed directly
       behind it. Four lanes move, four rest up to the earliest frame in
       which the swap can show, every lane is evaluated up to the latest
       such frame, and all of them rest on the new bank afterwards
     - Codes and frames against the model across each swap, so the swap's
       frame follows the load's length, ``STATUS.BANK`` before the earliest
       and after the latest frame of the swap, and the line and board
       checks
     - 4.5, 7.4
     - Passes
   * - ``arm_phases``
     - Armed starts at rate 1 and 64 whose decisions fall in every phase of
       a frame
     - Decision to the armed strobe at most 64 cycles, printed by phase
       (48 to 63 cycles measured)
     - 8.1, 12
     - Passes
   * - ``cam_converge``
     - Eight resting lanes with different stray offsets, one record each at K = 1 without noise, then six each at K = 0.5 with noise of at most 0.02 um
     - Every ion within one ulp of ``m`` (2^-32 um) of its planned position after the first record, and within the bound of section 14.12 at the end, printed per lane
     - 14.6, 14.12
     - Passes
   * - ``cam_outcomes``
     - Every correction outcome, the six reasons to refuse, TIMEOUT, ABORTED and four kinds of stray record
     - Outcomes, camera faults and ``CAM_COUNT`` against the model
     - 14.4 to 14.10
     - Passes
   * - ``cam_latency``, ``cam_latency_slow``
     - 32 corrections of one lane with the trigger moved a tick each round, at about 250 MHz and 75 MHz
     - Record to the first strobe with the moved trim at most 128 cycles, range printed
     - 14.7
     - Passes. Record to strobe 80 to 95 cycles at 250 MHz and 82 to
       92 cycles at 75 MHz, taken at the model's frame
   * - ``cam_swap_twice``, ``cam_no_swap``
     - A record after two swaps and a rewrite of the lane's bank, and the same without the swaps
     - REFUSED with the codes held, and APPLIED
     - 14.4
     - Pass
   * - ``cam_reset_cam``
     - A camera-side reset in mid-traffic
     - Withdrawn records never accepted, their windows TIMEOUT, trims kept, the next shot taken
     - 14.11
     - Passes
   * - ``cam_trim_chain``, ``cam_no_margin``
     - A lane trimmed by -3 um playing four primitives with the margin, and one without it
     - No ``OUTSIDE_GRID``, and the fault of the clamped start against the model
     - 14.3
     - Pass
   * - ``cam_target_transport``
     - ``T*`` written during a transport with the next start queued
     - ``T`` unchanged across the start, played at the next rest
     - 14.4, 14.8
     - Passes
   * - ``cam_merge_donor``
     - A merge issued during its donor's correction play
     - Merge starts after the play, the window's result first, ``CAM_WAIT`` resolves
     - 14.4
     - Fails (C)
   * - ``cam_accuracy``
     - Coupled two-pole calibration, transports with trims
     - The case's accuracy figures at ``x + T``
     - 4.6, 14.3
     - Passes
   * - ``cam_throughput``
     - Eight lanes moving 10,000 frames with nonzero trims
     - No underrun
     - 4.5, 14.3
     - Passes, no underrun
   * - ``cam_arm_phases``
     - ``arm_phases`` with a trimmed lane
     - Decision to armed strobe at most 64 cycles in every phase
     - 12, 14.3
     - Passes, armed latency 48 to 63 cycles
   * - ``disarm_timeout_10``, ``disarm_timeout_13``, ``disarm_timeout_16``
     - An arm that needs electrodes under a resting lane, whose window
       ends UNDECIDED in the frame in which the request's count reaches
       ``ACQUIRE_TIMEOUT``. Limits of 10 to 12, 13 to 15 and 16 to 17
       frames, each with gate delays 0 to 9, so that the result is
       broadcast in phases 2 to 11 of that frame
     - ``ARM_NO_DECISION`` alone for every arm, with no
       ``ACQUIRE_TIMEOUT``
     - 8.2, 8.3, 10
     - Passes
   * - ``disarm_grant``
     - A waiting arm that becomes grantable when the holder releases
       electrodes 0 to 23, while its window's UNDECIDED result is broadcast
       in phases 2 to 15 of the frame after the release. Another lane then
       asks for electrodes 0 to 23, and the disarmed lane releases later
     - ``ARM_NO_DECISION``, nothing granted to the disarmed lane, and the
       other lane started on its stamp
     - 8.1, 8.2, 8.3
     - Passes
   * - ``abort_done_ramp``
     - ``CTRL.ABORT`` after two lanes have moved and come to rest. Ramps of
       6, 4, 12, 1 and 4 frames, set by the safe codes and step limits of
       the electrodes that no lane owns and by a swap between aborts.
       ``STATUS`` is read every four ticks, and ``CTRL.ABORT_CLEAR`` is
       performed before and after tick ``16G + 38`` of the last ramp frame
       ``G``
     - ``ABORT_DONE`` first read set by a read accepted in tick
       ``16G + 38``, clears before that tick ignored and the first one
       from it accepted
     - 11
     - Passes
   * - ``drop_abort_p12``, ``drop_abort_p15``
     - A waiting request whose ``ACQUIRE_TIMEOUT`` limit is written to 1 in
       phase 4, so it is dropped in phase 11, and ``CTRL.ABORT`` performed
       in phase 12 or 15 of the same frame
     - ``ACQUIRE_TIMEOUT`` posted with the drop's frame, the lane in ABORT
       from the next sample point and IDLE after the clear
     - 8.2, 10, 11
     - Passes
   * - ``drop_abort_fault``
     - As ``drop_abort_p12`` with ``ACQUIRE_TIMEOUT`` enabled in
       ``ABORT_ENABLE`` instead of the write
     - The abort started by the drop's own fault, at the next sample point
     - 8.2, 10, 11
     - Passes
   * - ``arm_lost_grant``, ``arm_lost_grant_odd``
     - A waiting arm that becomes grantable when the holder releases, while
       window 5 of its channel leaves the window buffer before window 1,
       which the arm names, has decided (gate delay 255 on window 1, then
       lowered), in phases 3 to 15 of the frame before the grant
     - ``RESULT_LOST`` only, nothing granted to the lost arm, the other
       lane started on its stamp, window 1's result posted and queued
     - 6.2, 8.2, 8.3
     - Passes
   * - ``deadlock_withdraw``
     - A two-lane wait-for cycle whose arm is disarmed by an UNDECIDED
       result in phases 3 to 15 of the frame in which the cycle is found
     - ``DEADLOCK`` only where both lanes still stage their requests in
       phase 12, with the cycle's mask
     - 8.2, 13
     - Passes
   * - ``deadlock_withdraw_three``
     - A three-lane cycle in which one lane withdraws in phase 7
     - No ``DEADLOCK`` in that frame, and the cycle left raised at a later
       snapshot where it still stands
     - 8.2, 13
     - Passes
   * - ``acquire_timeout_backlog``
     - Lane 0 plays on electrodes 0 to 47. Lanes 1 to 6 queue three starts
       and lane 7 two, all asking for electrodes 0 to 23. ``ACQUIRE_TIMEOUT``
       is written to 1 in frame ``F``, so lanes 1 to 6 drop a request in
       ``F``, ``F + 2`` and ``F + 4``. Lane 7's first request becomes
       eligible when its own hold ends in ``F + 3``, and its second reaches
       the limit in ``F + 5``. Refused DMA loads, late TTL commands, clamps
       and readout timeouts keep lane control to every sixth tick of the
       fault arbiter, so lane 7's first fault still waits then. Lane 0
       releases at ``F + 6``
     - Every request dropped and nothing started after the release, lane 7
       read in HOLD two frames later, and ``FAULT_INFO``, ``LATE_COUNT``
       and ``CLAMP_COUNT`` read at the end against the generator's counts
     - 8.1, 8.2, 10
     - Passes
   * - ``readout_flood``
     - 32 lone one-frame windows fill the fault queue, then 20 rounds of
       windows that no gate opens on 28 channels, with 4 of them again two
       frames later on a gate delay lowered from 30 to 0. The 32 faults of
       a round are posted within three ticks, so at least two channels owe
       two ``READOUT_TIMEOUT`` faults, and a third window on each of the 4
       waits in the window buffer for a place
     - Every TIMEOUT result on the model's tick, and every
       ``READOUT_TIMEOUT`` queued or counted as dropped in ``FAULT_INFO``
     - 6.1, 8.4, 8.5, 10
     - Passes
   * - ``readout_flood_late``
     - As ``readout_flood`` on 16 channels in consecutive frames, beside 80
       TTL commands a round stamped 64 ticks behind the cursor, which keep
       the sequencer offering ``LATE_CMD`` while the readout faults wait
     - As ``readout_flood``, with every ``LATE_CMD`` counted
     - 6.1, 8.4, 10
     - Passes
   * - ``readout_flood_abort``
     - Two rounds of ``readout_flood``, then ``READOUT_TIMEOUT`` enabled in
       ``ABORT_ENABLE``. The first fault of the third round starts the
       abort while 27 still wait, and a 40-frame window on an idle channel
       is open
     - Abort at the sample point after the first fault is accepted,
       ABORTED for the open window only, the waiting faults still counted,
       and the clear
     - 8.4, 10, 11
     - Passes
   * - ``clamp_clear_p2``, ``clamp_clear_p8``, ``clamp_clear_p14``
     - All 192 electrodes window-clamped in every frame of two plays on
       eight lanes, with 192 late TTL commands that keep the sequencer
       offering ``LATE_CMD`` from before the first clamps. ``CTRL.CLAMP_CLEAR``
       is performed in phase 2, 8 or 14 of the third frame after the first
       play, while most of its faults still wait
     - Bits read back clear after the clear at most one for every second
       tick since the first clamps (``clamp_left_max``), one more fault for
       each, ``CLAMP_COUNT`` and ``CLAMP_STICKY`` at the end
     - 10, 10.1
     - Passes
   * - ``lane_fault_flood``
     - 32 lone windows fill the fault queue. Then eight lanes start a
       one-step primitive every fourth frame for 48 starts, each outside
       its grid, one ulp off its stored endpoint and, from the second on,
       late. Late windows on all 32 channels every 15 frames, a late TTL
       event every 7 ticks, 200 late TTL commands and a clamp of every
       electrode, cleared every six rounds, keep the arbiter busy
     - Every start on its planned frame, and every ``OUTSIDE_GRID``,
       ``ENDPOINT``, ``LATE_START`` and other fault counted as dropped in
       ``FAULT_INFO``, with ``LATE_COUNT`` and ``LATE_START`` read at the
       end
     - 4.2, 4.3, 8.1, 10
     - Passes
   * - ``lane_fault_short``
     - As ``lane_fault_flood`` with 28 four-frame primitives at rate 2
       every seventh frame, whose one-step third segment makes a short
       frame
     - As ``lane_fault_flood``, with every ``SHORT_SEGMENT`` counted
     - 4.2, 8.1, 10
     - Passes
   * - ``late_start_flood``
     - As ``lane_fault_flood`` on lanes 0 to 5, while lane 7 plays one
       long split with lane 6 as its partner and lane 6 refuses a command
       every 8 ticks, so lane control offers ``ILLEGAL_LANE`` ahead of the
       waiting ``LATE_START`` faults
     - As ``lane_fault_flood``, with every ``ILLEGAL_LANE`` and
       ``LATE_START`` counted
     - 8.1, 8.3, 10
     - Passes, with the faults dropped at their source counted in
       ``FAULT_INFO``
   * - ``late_start_refused``
     - 32 lone windows fill the fault queue. Lane 7 splits with lane 6 as
       its partner, and the program then sets its cursor 400 ticks back
       and runs 10 to 14 outer passes of 3 to 5 inner passes over 12
       pairs of a start for lane 6 and a TTL event that moves no pin, with
       one start each for lanes 0 and 1 after the inner loop. Lane 6
       refuses every start, so lane control loads an ``ILLEGAL_LANE``
       each time and four or more ``LATE_START`` faults of a lane come to
       wait
     - ``FAULT_INFO``, ``LATE_COUNT`` and ``LATE_START`` read at the end
       against the generator's counts, so every ``LATE_START`` dropped at
       its source is counted, and no assertion of bcy_lane_fault fires
     - 6.1, 8.1, 8.3, 10
     - Fails, lanes 0 and 1 start 1 to 29 frames away from the model's
       frames, because the model gives lane 6 no wait for the fault
       arbiter
   * - ``late_start_abort``
     - As ``late_start_refused`` with ``LATE_START`` in ``ABORT_ENABLE``,
       and ``CTRL.ABORT_CLEAR`` after the split's boundary
     - The abort started by the first ``LATE_START`` that the arbiter
       accepts, ``STATUS.ABORT`` read set before the clear and clear after
       it
     - 8.1, 10, 11
     - Fails, the model aborts in the frame after the first late start,
       while the block accepts the first ``LATE_START`` only after four
       to six starts of lane 0
   * - ``srcwait_short``
     - As ``lane_fault_short``, with late TTL commands that keep the
       sequencer's backlog up to the end of the flood, and two loads into
       the playing bank, each followed by a swap, pushed in the free
       script time between result pops. Each load is refused and
       cancels its swap, so the DMA offers faults beside the other busy
       sources
     - As ``lane_fault_short``, with every ``DMA_REFUSED``,
       ``SWAP_CANCELLED`` and ``LATE_CMD`` counted
     - 4.2, 7.3, 10
     - Passes
   * - ``srcwait_endpoint``
     - As ``srcwait_short`` with the one-step primitives of
       ``lane_fault_flood``, started every fourth frame
     - As ``lane_fault_flood``, with every ``DMA_REFUSED``,
       ``SWAP_CANCELLED`` and ``LATE_CMD`` counted
     - 4.2, 4.3, 7.3, 10
     - Passes
   * - Formal checkers in simulation
     - ``lanes8``, ``junction_tie``, ``split_merge``, ``abort_pass``,
       ``acquire_timeout``, ``collision``, ``photon_gate`` and
       ``rate_change`` at a second seed, and ``rate_refill``, with the
       property modules of the formal proofs bound into bcy_junction,
       bcy_fb, bcy_ttl, bcy_dacout, bcy_readout_chan, bcy_traj_jump and
       bcy_traj
     - No assertion of the bound property modules fires, at full size
     - 3.3, 4.2, 8.2, 8.4, 8.5, 8.6, 10, 11
     - Passes
   * - Shadow write at a commit
     - A shadowed register written in the cycle of its commit
     - Commit timing
     - 9.1
     - Not written

One camera case fails against the reference model, on the finding listed
below. Outcomes, camera
faults, accepting edges and ``CAM_COUNT`` match the model in every camera
run.

.. list-table:: Known camera failures
   :header-rows: 1
   :widths: 6 94

   * - Mark
     - Finding
   * - C
     - A merge that waits for its correcting donor starts one frame before
       the model's frame. The model keeps the merge in the survivor's queue
       until the donor's play ends. Section 14.4 of the interface
       specification can also be read as holding only the merge's check,
       and gives no start tick for that reading

3.1 Unit tests
--------------

Each unit testbench in ``dv/unit/`` drives one unit through the protocol of
the microarchitecture document and ends with the same ``N passed, N
failed`` line. ``make unit`` runs the four listed below.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 16 50 34

   * - Test
     - Stimulus
     - Reference
   * - ``locate``
     - Staging, go and steps of one lane's primitives, positions on and
       around the knots and outside the grid, faults taken on a random
       ready
     - Unit function of the model
   * - ``horner``
     - Random disjoint windows, owners, lane contexts and locations in
       every frame, bank writes in idle frames
     - Unit function of the model, every slot tag with its rest flag
   * - ``post``
     - Slot tags, Horner values, calibration and coupling as described
       below
     - Its own C version of the interface specification
       (``dv/unit/post/post_ref.c``)
   * - ``traj``
     - Random multi-segment trajectories on every lane, every rate with
       each crossing offset, arms, aborts, primitives staged while the
       last one plays, short frames, faults, and eight lanes that change
       segment in every frame
     - Its own C version of the trajectory rules
       (``dv/unit/traj/traj_ref.c``), and the staging bounds of 72 and 104
       cycles at ``r > 1``

The post unit test checks every code and every rounded value of
``bcy_post`` against ``post_ref.c``, written from the interface
specification, sections 4.5 and 5.5, with the crosstalk terms mixed in. A
sweep of 32 bank loads gives every term of every electrode each of the 32
offset codes, so terms past either end and terms into the next or previous
slot are all seen, and random records add coefficients of -32768, 32767
and 0, two terms on one neighbor and records without coupling. Neighbors
offer their Horner value, their last Horner value or their rest value after
reset and after an abort ramp. Alternating Horner extremes against the
largest coefficients take ``w`` to the top of its 37-bit format and to one
above its bottom. Resting records are post-processed from the last Horner
value with bank ``P``, across swaps of the bank pointer, and are held when
bank ``P`` has no coupling or the history is empty. Codes must come out on
the schedule of the package's latencies and at no other tick. The test
fails if any of these is never seen.

On the release 1.3 RTL, with the carry-save sums built by ``bcy_csa_tree``,
the post unit test passes at seeds 1, 2 and 3 (772,416 checks each), and
the assertions of the mixing stage hold through the reset that the test
applies while slots are in flight. The ``locate``, ``horner`` and ``traj``
unit tests pass at seed 1.

4 Checks
========

4.1 Reset
---------

The checks of every reset are listed below.

.. list-table:: Reset checks
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Rule
   * - From the second reset edge on, every ready and valid output,
       ``o_dac_update``, ``o_ttl`` and ``o_irq`` are low, while a write and a
       read are offered throughout
     - No port accepts a transfer in reset (2.2)
   * - The write and read offered during reset complete in the first cycle
       after reset ends, and ``ID`` reads the value of the software header
     - A transfer offered in that cycle is accepted normally (2.2)
   * - ``SEQ_START`` reads back what was written in that cycle, ``STATUS``
       reads 0x02
     - Reset values (9.2)

4.2 Case
--------

The checks of a case run are listed below.

.. list-table:: Case checks
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Rule
   * - Every strobe at ``16F + 46``, every 16 cycles once the first has come,
       and none missing after that
     - 3.1, 3.3
   * - No strobe later than the first frame in which the model evaluates an
       electrode
     - 3.3
   * - Every stream: pairs 0 to 7 in order between strobes, eight beats per
       strobe, valid held with stable data and pair until ready, no beat
       accepted in a strobe cycle. The bcy_dacout proof covers the same rules
       at 2 streams of 2 beats (``formal/README.rst``)
     - 3.3
   * - All 192 applied codes equal the model's codes of frame ``F``. That a
       strobe applies the codes of one frame is also proved at 2 streams of 2
       beats (bcy_dacout, ``a_strobe_one_frame``)
     - 3.2, 4
   * - Every evaluated, unclamped code within 1 LSB of the model's double
       value, and at least 99.5% equal to its round half up
     - 4.6
   * - With ``line_check``, every channel through the board's line filter
       within 0.55 LSB of the generator's planned voltage at every strobe,
       outside the 28 frames from a code at history depth 0 or 1 or a
       clamped code
     - 4.6
   * - With ``line_check``, in every frame in which the model evaluates or
       rests all 192 electrodes, the filtered outputs in planned units
       coupled through ``M = (I + C)^-1`` of the model's terms in play.
       Electrode ``i`` is within ``0.55 * gain_i * sum_j |M_ij| / gain_j``
       LSB of the planned voltage, and is skipped while any ``j`` with
       ``|M_ij| > 1e-9`` is inside the line check's skip window. ``M`` is
       recomputed only when the terms change. Without coupling ``M = I``
       and the figures equal the line check's in those frames. The check
       fails when coupling is in play and no sample was compared
     - 4.6, 5.5
   * - Popped results equal the model's results in order, and each decision
       falls in the model's tick window
     - 8.5
   * - Popped faults equal the model's first 32 faults in order, each frame
       stamp in the model's frame window. The clamp faults of one frame, and
       the late starts of one sample point, may come in any order
     - 10
   * - TTL edges per channel equal the model's, each in its tick window, and
       the final levels match
     - 8.6
   * - Lane starts equal the model's start frames, or fall in the model's
       range of frames where the specification gives the start only to a
       range
     - 3.4, 8.1
   * - Each lane sits on its planned endpoint in its endpoint frame, taken
       from the generator's plan
     - 4.2
   * - End positions, ``LANE_STATE``, ``CLAMP_COUNT``, ``CLAMP_STICKY``,
       ``LATE_COUNT``, ``LATE_START`` and ``STATUS.ABORT`` equal the model's
       state at the end of the run
     - 8.1, 4.5, 6.1, 8.6, 11
   * - ``FAULT_INFO`` before the queue is popped holds the model's queued and
       dropped counts, and after it an empty queue and the same drops
     - 9.2, 10
   * - ``ZONE_COUNT`` of every channel equals the model's count at the tick
       in which the read's address was accepted. All 32 are read at the end
       of the run and, in a case with detector pulses, every 32 frames, and
       a pulse's channel is read in the tick the pulse is seen or the tick
       after (``dv/README.rst``, section 6)
     - 8.4, 9.2
   * - The DMA reads as many words as the pushed loads hold, each inside one
       of them
     - 7.1
   * - Every load whose start the specification fixes offers its first
       address two ticks after that start, a burst answered at once has its
       first beat accepted a tick later, and a last beat placed by a ``D``
       line is accepted in the line's tick
     - 7.4
   * - With ``cal_margin``, every calibration write into a bank at least
       that many cycles after the last calibration read of that bank
     - 7.4
   * - Read bursts: ``arsize`` 5, INCR, at most 16 beats, 32-byte aligned,
       no 4 KB crossing, at most four outstanding, ID 0, ``arcache`` and
       ``arprot`` 0, ``rready`` high whenever ``rvalid`` is
     - 7.2
   * - AXI4-Lite responses held until taken, and never without a request
     - 9.1
   * - Decision to TTL edge at most 16 cycles, decision to the first strobe
       of the armed or branch-selected primitive at most 64 cycles, where
       asked. The range of the armed latency is printed, and by the phase of
       the decision when the run has decisions in several phases
     - 12
   * - With ``branch_lanes``, every decision followed by a start of a lane
       in the mask and decisions in all 16 phases of a frame, with the
       decision to first strobe printed by phase, at most 89 cycles, or 153
       with ``branch_rate`` above 1
     - 12
   * - With a rate above 1 in the plan, the accuracy figures of each rate,
       and at least 99.5% equal to the round half up at every rate with
       2,000 codes or more
     - 4.6
   * - With ``start_check``, every lane start in its planned frame, which
       the generator takes from the staging rules
     - 8.1
   * - The model counts no timing ambiguity, so that no outcome depends on
       where in a range of the specification, such as a load's completion
       window, an event of the block falls
     - 7.4, 8.1
   * - ``STATUS.ABORT_DONE`` equals the model's in every tick in which the
       model knows it, and is set in tick ``16G + 39`` exactly
     - 11
   * - A lane whose evaluate flag is set in frame ``F``, other than the first
       ramp frame of an abort, has the first electrode of its window
       evaluated by the model in ``F``
     - 4.4, 11

   * - With a camera, every record accepted at the model's camera edge,
       ``o_cam_ready`` low while a side is in reset, no record accepted in
       camera reset, and ``CAM_COUNT``, ``CAM_TRIM`` and ``CAM_TARGET`` at
       the end against the model (``dv/README.rst``, section 12)
     - 14.2, 14.9, 14.11
   * - Camera outcomes in the popped results, in the model's order
     - 14.5

5 Cover points
==============

The cover points are listed below. Each covergroup is read from the
coverage data. The testbench also counts each hit and prints the counts in
its ``cover:`` line at the end of every test.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 26 22 52

   * - Cover point
     - Where
     - Definition
   * - Knot exact, one ulp below, first and last knot, outside
     - ``cg_locate``
     - Located ``u`` of an evaluating lane at its fan-out cycle: 0 inside the
       grid, all ones, 0 at knot 0, 0 at knot ``N``, outside flag
   * - Reversal in a segment
     - Hit counter
     - Step changes sign between two frames of a lane that keeps moving
   * - Two lanes, one junction, one frame
     - ``cg_junction``
     - Two approach commands with timestamps in one frame whose descriptors
       share a junction
   * - Crossing requests
     - ``cg_junction``
     - An approach naming a junction of another lane's approach while that
       lane approaches, passes or exits
   * - Deadlock
     - ``cg_record``
     - ``DEADLOCK`` fault popped
   * - Gate closing mid-window
     - ``cg_gate``
     - Gate open in frame ``f`` and closed in ``f + 1`` inside a window
   * - Gate closing with the count at threshold
     - ``cg_gate``
     - BRIGHT or DARK decided on the interval of the last open frame before
       the gate closes inside the window
   * - Bank swap mid-transport
     - ``c_swap_mid_transport``
     - Bank pointer toggles while a lane moves
   * - Bank swap during an abort
     - ``c_swap_in_abort``
     - Bank pointer toggles while the abort holds
   * - Abort during a junction pass
     - ``c_abort_in_pass``
     - Abort rises while a lane is in PASS
   * - Backpressure inside and beyond the slack
     - ``cg_stall``, hit counters
     - Cycles of valid without ready between two strobes of a stream: none,
       1 to 4, 5, more than 5
   * - Reset in mid-traffic
     - Hit counter
     - Reset with a DMA burst outstanding or while frames stream
   * - Read and write of one register in one cycle
     - Hit counter
     - AR handshake in the cycle of the write's last handshake
   * - Result and fault kinds
     - ``cg_record``
     - Every result code and every fault code popped
   * - Lanes in motion
     - ``cg_lanes``, ``c_all_lanes_go``
     - 0, 1, 2 to 7 or 8 lanes moving, all eight started in one frame
   * - Simultaneous decisions
     - ``c_two_decisions``
     - Two channels decide in one cycle
   * - History depth with a nonzero ``f2``
     - ``cg_depth``
     - History depth 0, 1 or 2 of every code that the model evaluates,
       when the calibration record that shaped the code has a nonzero
       ``f2``. The record's bank is the model's, and ``f2`` is taken from
       the calibration writes into that bank
   * - Second settle frame
     - Hit counter
     - A lane's last evaluated frame, outside an abort, after at least two
       more frames at rest on the same position
   * - Swap between the two settle frames
     - Hit counter
     - The playing bank toggles at the sample point that starts a lane's
       second settle frame, away from the bank the lane latched
   * - Rates 1, 2 to 63 and 64
     - ``cg_rate``, hit counters
     - Rate of every ``LANE_START``, ``LANE_ARM``, ``SPLIT`` and ``MERGE``
       taken from the sequencer, crossed with the command kind. The
       crosses with ``LANE_ARM`` and with ``SPLIT`` and ``MERGE`` above
       rate 1 are the armed and junction starts at a rate
   * - Rate change
     - Hit counter
     - A lane's command at another rate than its previous one
   * - Crossing, exact landing and short frame
     - Hit counters
     - Frames of the planned starts above rate 1 that cross a segment end,
       end exactly on one, or take fewer steps than the rate. Their codes
       and positions are compared with the model in every frame
   * - ``SHORT_SEGMENT``
     - ``cg_record``, hit counter
     - Fault 19 popped
   * - ``DMA_ERROR``
     - ``cg_record``, hit counter
     - Fault 1 popped
   * - Neighbor kinds
     - ``cg_couple``, hit counters
     - Every term with a nonzero coefficient of an electrode that the model
       evaluates or rests, by the value its neighbor offers: the neighbor's
       own Horner value (evaluated in the frame), its last Horner value
       (history not empty), its rest value (history empty since reset or an
       abort), or no value (outside 0 to 191)
   * - Offset classes
     - ``cg_couple``
     - Offset of the same terms: 1, 2 to 11, 12 and 13 to 16, either sign
   * - Slot edge crossing
     - ``cg_couple``, hit counters
     - The same terms whose neighbor lies in the next slot of 16 electrodes
       (forward) or in the previous one (backward)
   * - Resting electrode
     - Hit counter
     - An electrode that the model post-processes as resting
   * - Rest value beside a restarted lane
     - Hit counter
     - An evaluated electrode reading a neighbor's rest value after an abort
       or after a reset in mid-traffic
   * - Swap while resting
     - Hit counter
     - An electrode resting in two frames running, with the calibration bank
       of the second other than that of the first

Every corner case above is hit by at least one test: the locate corners
by ``knots``, the junction points by ``junction_tie`` and
``junction_cross``, the deadlock by ``collision``, the gate points by
``gate_close``, the swap by ``swap_mid``, the swap during an abort by
``abort_swap``, the abort in a pass by ``abort_pass``, all eight lanes
starting in one frame by ``lanes8_lead``, backpressure by
``+dac_stress=1`` and ``+dac_stress=2``, reset in mid-traffic by
``+reset_mid=1``, the same-cycle access by ``regs``, ``DMA_ERROR`` by
``dma_error``, depths 0 and 1 with a nonzero ``f2`` by ``clamp_two_pole``,
the second settle frame by ``settle_two_pole``, the swap between the two
settle frames by ``swap_poles``, the rates, crossings and landings by
``rate_endpoints``, short frames and ``SHORT_SEGMENT`` by ``rate_short``,
the armed start at a rate by ``rate_arm``, split and merge at a rate by
``rate_split_merge``, and the rate change by ``rate_change``. The neighbor
kinds, offset classes, slot crossings and resting electrodes are hit by
``accuracy_couple``, the rest value beside a restarted lane by
``abort_couple`` and ``reset_couple``, and the swap while resting by
``rest_couple``.
