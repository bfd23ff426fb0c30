.. ===========================================================================
.. microarchitecture.rst : unit boundaries and internal protocols
.. ===========================================================================

=====================================
Boracay-ISS Microarchitecture
=====================================

1 Units and clocking
====================

1.1 Units
---------

The block runs on one clock (``i_clk``) with one synchronous active-low reset
(``i_rst_n``), except for the write side of the camera FIFO in bcy_cam,
which runs on ``i_cam_clk`` with ``i_cam_rst_n``. The units below are instantiated once each in ``bcy_top`` and
share the parameters and types of ``bcy_pkg``.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Holds
   * - bcy_regs
     - AXI4-Lite slave, register file and shadows, DMA queue and read master,
       bank pointer, interrupt
   * - bcy_seq
     - Timebase, instruction memory, fetch and execute, loop counters,
       cursor, window numbers and references, correction window numbers,
       command buffers, late checks
   * - bcy_junction
     - Lane queues and state machines, descriptor table, arbiter, owner maps
   * - bcy_traj
     - Lane positions and forward differences, segment table
   * - bcy_locate
     - One locator pipeline per lane, active and staged grids
   * - bcy_horner
     - 16 Horner pipelines with their coefficient banks
   * - bcy_post
     - Calibration, neighbor values and crosstalk mixing, pre-emphasis
       history, clamps, last codes, abort ramp
   * - bcy_dacout
     - Frame buffers, applied codes, stream registers, update strobe
   * - bcy_readout
     - Detector synchronizers, edge detection, gates, window contexts, SPRT,
       photon counters
   * - bcy_fb
     - Result register file and broadcast, lane result entries, result queue,
       fault arbiter and queue, abort controller
   * - bcy_ttl
     - TTL event pipeline, queues, outputs and late faults
   * - bcy_cam
     - Camera FIFO, correction windows, trims and targets, arithmetic,
       lane results and camera faults

1.2 Modules
-----------

Each module is in a file of its own name in ``rtl/``, and ``rtl/bcy.f``
lists the files in compile order. The package ``bcy_regs_pkg`` holds the
register fields and address decode, and ``bcy_junction_pkg`` the lane control
phases and types. The modules below the units are listed in the table below,
with the number of instances where there is more than one.

.. list-table:: Modules below the units
   :header-rows: 1

   * - Module
     - Placed in
     - Function
   * - bcy_regs_axil
     - bcy_regs
     - AXI4-Lite channels
   * - bcy_regs_shadow
     - bcy_regs
     - Shadowed zone, TTL and abort-enable registers and their commit
   * - bcy_regs_dma
     - bcy_regs
     - Descriptor queue, bank pointer and swaps
   * - bcy_regs_dma_rd
     - bcy_regs_dma
     - Read master, bus register and bus output stage
   * - bcy_regs_read
     - bcy_regs
     - Read mux and queue pops
   * - bcy_regs_cam
     - bcy_regs
     - Camera settings and their commit, trim reads and target writes
   * - bcy_seq_timebase
     - bcy_seq
     - Lead counter, delay line and frame time
   * - bcy_seq_fetch
     - bcy_seq
     - Instruction memory, fetch and read stages
   * - bcy_seq_window
     - bcy_seq
     - Window numbers, references and result waits
   * - bcy_seq_cam
     - bcy_seq
     - Correction window numbers and result waits
   * - bcy_seq_cmdq
     - bcy_seq (3)
     - Two-entry command buffer
   * - bcy_seq_fault
     - bcy_seq
     - Late-command checks and fault port
   * - bcy_junction_lane
     - bcy_junction (8)
     - Staging, legality checks and start control of one lane
   * - bcy_junction_queue
     - bcy_junction_lane
     - Two-entry command queue of one lane
   * - bcy_junction_stamp
     - bcy_junction_lane
     - Start and late compares of the staged command
   * - bcy_junction_arm
     - bcy_junction_lane
     - Arm decision from the named window
   * - bcy_junction_play
     - bcy_junction_lane
     - Play and settle states, playing primitive and frame context
   * - bcy_junction_correct
     - bcy_junction_lane
     - Correction play and bank-current bits
   * - bcy_junction_fetch
     - bcy_junction
     - Descriptor table, descriptor reads and stage requests
   * - bcy_junction_arbiter
     - bcy_junction
     - Wait-for relation, grants, timeouts and deadlocks
   * - bcy_junction_owner
     - bcy_junction
     - Electrode and junction owner maps
   * - bcy_lane_fault
     - bcy_junction, bcy_locate, bcy_traj_fault
     - Per-lane fault counts of one or more kinds onto one fault port
   * - bcy_traj_lane
     - bcy_traj (8)
     - Stepping and segment prefetch of one lane
   * - bcy_traj_stage
     - bcy_traj_lane
     - Candidate staging and the first jump at r > 1
   * - bcy_traj_play
     - bcy_traj_lane
     - Frame plan, play job and frame state at r > 1
   * - bcy_traj_plan
     - bcy_traj_play, bcy_traj_stage
     - Step counts of one frame at r > 1
   * - bcy_traj_jump
     - bcy_traj_lane
     - Jump engine, one multiplier for two jobs
   * - bcy_traj_ahead
     - bcy_traj_play
     - Two-entry segment buffer at r > 1
   * - bcy_traj_fault
     - bcy_traj
     - ``ENDPOINT`` and ``SHORT_SEGMENT`` faults onto one port
   * - bcy_locate_lane
     - bcy_locate (8)
     - Locator pipeline and grids of one lane
   * - bcy_horner_pipe
     - bcy_horner (16)
     - One Horner pipeline and its coefficient banks
   * - bcy_post_pipe
     - bcy_post (16)
     - Calibration, limits, last codes and clamp state of one pipeline
   * - bcy_post_hist
     - bcy_post_pipe
     - Pre-emphasis history, depths, taps and history term, read ahead
   * - bcy_post_nbr
     - bcy_post_pipe
     - Neighbor value, coupling terms, last Horner values and resting decision
   * - bcy_post_calc
     - bcy_post_pipe
     - Current tap product, gain, offset and rounding
   * - bcy_post_mix
     - bcy_post
     - Neighbor window, term select and range mask of all 16 pipelines
   * - bcy_post_mix_sum
     - bcy_post_mix (16)
     - Coupling products and the mixed value ``w`` of one pipeline
   * - bcy_csa_tree
     - bcy_post_mix_sum, bcy_post_hist, bcy_post_calc (2)
     - Carry-save reduction of N operands to a sum and a carry
   * - bcy_readout_chan
     - bcy_readout (32)
     - Gate, window contexts and counts of one channel
   * - bcy_readout_sprt
     - bcy_readout_chan
     - LLR updates and thresholds
   * - bcy_fb_result
     - bcy_fb
     - Decision serializer and result queue
   * - bcy_tbl_stage
     - bcy_regs_dma_rd, bcy_seq_fetch, bcy_junction_fetch, bcy_traj
     - One register stage of the table write bus
   * - bcy_ram_1rw
     - bcy_seq_fetch, bcy_junction_fetch, bcy_traj, bcy_horner_pipe
     - One-port RAM wrapper, macros or flops
   * - bcy_ram_1r1w
     - bcy_post_pipe, bcy_post_hist, bcy_post_nbr, bcy_fifo
     - One-read one-write flop array wrapper
   * - bcy_fifo
     - bcy_fb, bcy_fb_result, bcy_ttl
     - Show-ahead FIFO
   * - bcy_sync
     - bcy_seq, bcy_readout
     - Two-flop synchronizer

1.3 Memories
------------

Every memory sits behind a wrapper. ``bcy_ram_1rw`` builds a memory of more
than 4,096 bits from 256-word by 256-bit SRAM macros (``fakeram7_256x256``)
and a smaller one from flops. ``bcy_ram_1r1w`` is a flop array of at most
4,096 bits. The memories are listed in the table below.

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Placed in
     - Organization
     - Macros
   * - Instructions
     - bcy_seq_fetch
     - 4 groups of 2,048 words of 256 bits, two instructions a word
     - 32
   * - Descriptors
     - bcy_junction_fetch
     - 2 banks of 1,024 words of 256 bits, four words a descriptor
     - 8
   * - Segments
     - bcy_traj
     - 2 banks of 1,024 words of 256 bits
     - 8
   * - Coefficients
     - bcy_horner_pipe
     - 2 banks of 512 words of 192 bits per pipeline, two rows a word
     - 64
   * - Calibration
     - bcy_post_hist, bcy_post_pipe, bcy_post_nbr
     - Tap, scale, limit and coupling arrays of 24 entries per pipeline (12
       slots, 2 banks, slot ``s`` of bank ``b`` at ``12b + s``)
     - Flops
   * - Pre-emphasis history
     - bcy_post_hist
     - Two arrays of 12 mixed values per pipeline
     - Flops
   * - Last Horner values
     - bcy_post_nbr
     - 12 values per pipeline
     - Flops
   * - Result queue
     - bcy_fb_result
     - 2 banks of 16 records
     - Flops
   * - Fault queue
     - bcy_fb
     - 32 records
     - Flops
   * - TTL late faults
     - bcy_ttl
     - 8 faults
     - Flops

The calibration and coupling arrays of a post pipeline are addressed by
``post_cal_addr`` of bcy_pkg, which places bank 1 above bank 0, so a write
and the reads of every stage use the same rule.

2 Frame time
============

bcy_seq drives ``frame_time_t`` from registers. ``tick`` counts cycles from
the end of reset and starts at zero. ``phase`` is ``tick[3:0]``, ``sample``
is set while ``phase`` is 0 and ``fanout`` while ``phase`` is 1. Frame ``F``
has its sample point at tick ``16F`` and its fan-out cycle ``c0`` at tick
``16F + 1``. Every unit takes the frame number from ``tick[63:4]``.

``tick_load`` from bcy_regs is a one-cycle pulse, sent only while the
sequencer is halted. The timebase counts ``TICK_AHEAD + 1`` (6) ticks ahead
of ``tick`` and passes the count down a delay line of ``TICK_AHEAD``
registers to ``tick``. A load replaces ``tick[63:5]`` at the head of the line
in the cycle after the pulse and keeps counting ``tick[4:0]``, so the phase
and the frame parity that bcy_dacout uses for its frame buffers never jump.
``tick`` shows the load ``TICK_AHEAD + 1`` cycles after the pulse.

A unit whose compare with the tick is pipelined takes a copy from the line
instead of adding to ``tick``, so the compare sees a load in the same cycle
as ``tick`` does. The copies handed out are listed in the table below.

.. list-table:: Tick copies
   :header-rows: 1

   * - Signal
     - Value
     - Taken by
   * - ``tick``
     - The tick
     - Every unit, the late check of bcy_seq_fault and the fault records
   * - ``tick_next``
     - ``tick + 1``
     - The wait-on-time compare of bcy_seq, registered
   * - ``tick_ahead``
     - ``tick + TICK_AHEAD``
     - The cursor of bcy_seq (plus ``ISSUE_LATENCY - TICK_AHEAD``),
       bcy_junction (one copy register down to ``tick + 4``, then the stamp
       and late compares of each lane, both taken in ``PH_PREP``), and
       bcy_ttl (three copy registers down to ``tick + 2`` for the due and
       late compares)

bcy_readout keeps the frame number shown at the sample point for the rest of
the frame, and its channels compare waiting windows with it, so a load that
lands after the sample point does not change the frame a window opens in.
The assertions ``a_tick_ahead`` (bcy_seq_timebase), ``a_sample_tick``
(bcy_junction) and ``a_lead_tick`` (bcy_ttl) check that each copy equals the
tick it stands for, through loads.

The fixed frame schedule is given in the table below, in cycles after ``c0``.

.. list-table:: Frame schedule
   :header-rows: 1

   * - Cycle
     - Event
   * - c0 - 1
     - Sample point. Lane starts and releases decided in the frame before
       take effect
   * - c0
     - Owner map, lane contexts, locations and positions of frame F are valid
   * - c0 + s
     - Horner pipelines issue slot ``s`` (0 to 11)
   * - c0 + s + 2
     - ``htag_t`` of slot ``s`` leaves bcy_horner
   * - c0 + s + 11
     - bcy_post reads the coupling terms, rest value and last Horner value
       of slot ``s``
   * - c0 + s + 12
     - ``hslot_t`` of slot ``s`` leaves bcy_horner
   * - c0 + s + 13
     - bcy_post reads the taps and history of slot ``s``
   * - c0 + s + 18
     - Mixed value ``w`` of slot ``s`` reaches its post pipeline
   * - c0 + s + 26
     - ``pslot_t`` of slot ``s`` leaves bcy_post
   * - c0 + 30 to c0 + 44
     - DAC beats of frame F may be accepted
   * - c0 + 45
     - Update strobe of frame F

3 Per-frame lane data
=====================

The signals in the table below change only on the clock edge at the end of a
sample-point cycle, or at the clear that ends an abort. They are valid from
the fan-out cycle of frame F until the fan-out cycle of frame F + 1.

.. list-table:: Per-frame signals
   :header-rows: 1

   * - Signal
     - Driver
     - Meaning
   * - ``owner[e]``
     - bcy_junction
     - Lane that owns electrode ``e`` in frame F, or none
   * - ``lane_ctx[l]``
     - bcy_junction
     - Evaluate flag, latched bank, window start, row stride and row bases
   * - ``loc[l]``
     - bcy_locate
     - Knot ``k``, fraction ``u`` and outside flag of lane ``l``'s frame-F position
   * - ``pos[l]``, ``vel[l]``
     - bcy_traj
     - Position of frame F and the step to frame F + 1 (zero when not moving
       and while ``abort`` is high)

An electrode is evaluated in frame F when it has an owner whose ``eval`` flag
is set. Every other electrode holds its last code.

4 Lane start
============

4.1 Staging
-----------

bcy_junction stages a candidate (0 or 1) of lane ``l`` in two requests that
may run side by side. Each request is a one-cycle valid pulse answered by a
one-cycle done pulse. A new request for the same lane and candidate is never
sent before the previous one is done. An arm stages both candidates in one
descriptor read, and the done pulses carry no candidate, so bcy_junction
counts them per lane and their order does not matter.

* ``traj_stage``: trajectory start, endpoint, first segment, segment count,
  bank and rate. bcy_traj reads the first segment into the candidate's
  staging registers and pulses ``traj_stage_done``. A candidate without
  segments is done without a read. At ``r > 1`` bcy_traj also computes the
  candidate's first jump before the done pulse.
* ``loc_stage``: the candidate's grid and start position. bcy_locate locates
  the start position on its idle cycles, keeps the grid and the result in the
  candidate's staging registers and pulses ``loc_stage_done`` with the outside
  flag.

bcy_junction_fetch reads the descriptor words of one lane at a time, one
word per cycle, and picks the next lane in the cycle of the last word, so
lanes that wait are served back to back. A table write to the bank being
read takes the port for its cycle and holds the read back by one cycle. A
candidate takes words 0 to 2, and candidate 0 of a split takes word 3 as
well, so a start reads three words, a split four and an arm six.

The lane that has asked longest is served first. An age matrix
(``older_r``) records for every pair of asking lanes which asked first, and
lanes that ask in the same cycle are ordered by lane number. A lane asks in
the cycle after it pops a command from its queue, unless stagings of a
command it dropped are still out. Both stage requests are sent in the cycle
after word 1 of a candidate comes back. ``a_take_oldest`` checks the service
order against a count of the cycles that each lane has waited.

The rate (``r - 1``) comes with the lane command, is held in the queue entry
and the staged command (``cmd_r.rate``), and is fixed for the primitive. The
lane passes it to bcy_junction_fetch in ``fetch_req_t.rate``, which returns it
with the words and places it in ``traj_start_t.rate`` of every stage request
of the command. Both candidates of an arm therefore play at the arm's rate,
and a split or merge plays at its own command's rate. A split partner takes
no rate, because it only receives its part and end position through
``traj_set`` and never moves.

After the last word of a lane is read in cycle ``E``, its request reaches
the arbiter in cycle ``E + 3``, which is in time for the snapshot in phase 2
when ``E`` is at least 17 cycles before the sample point at which the lane
starts. bcy_locate reports the staged location at most 14 cycles after the
last word, one cycle before the lane decides its start in phase 14. A staged
segment read in bcy_traj gives way to prefetches of moving lanes, but at
most seven prefetches and two earlier stagings can go ahead of it, so it
also ends at least one cycle before that decision. Later segment reads of a
staging at ``r > 1`` come after every first read (section 4.7).

A command at ``r > 1`` adds ``D`` cycles to its staging, 64 for a start, split
or merge and 96 for an arm. The lane loads a stage timer when the last word
comes back in cycle ``E + 1``, and the timer holds the start decision until
the ``PH_PREP`` of cycle ``E + 15 + D``, so the command starts at the first
sample point at or after ``E + 17 + D``. It holds the lane's next descriptor
request one cycle longer, to ``E + 16 + D``, which is the rule for a command
that is refused or dropped while it stages. The done pulses are still
awaited. They normally arrive well inside the timer, but a first or second
segment shorter than ``r`` makes bcy_traj read more segments and can make
them later. At ``r = 1`` the timer is never loaded and every cycle of the
staging is as before. The timer registers of each lane are listed below.

.. list-table:: Stage timer of one lane
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - ``jump_count_r``
     - 7
     - Loaded with ``13 + D`` in cycle ``E + 1`` at ``r > 1``, counts down to zero
   * - ``jump_wait_r``
     - 1
     - Set while ``jump_count_r`` is nonzero, blocks the start decision
   * - ``jump_busy_r``
     - 1
     - ``jump_wait_r`` one cycle later, blocks the next descriptor request
       together with it

4.2 Arbitration and decision
----------------------------

A lane with a staged command asks the arbiter for the electrodes of its
candidates' windows and the junctions that an approach brings in. The
arbiter takes a snapshot of every request and of the owner maps as they will
be after the coming boundary (``PH_SNAP``) and runs one register stage per
cycle from there. A lane that still evaluates its last primitive in the
coming frame is not granted. A request counts the frames in which it could
have been granted but was not, and a nonzero ``ACQ_TIMEOUT`` drops it when
the count reaches it. The steps of the frame before the sample point at
which a lane starts are listed in the table below, by phase.

.. list-table:: Lane control schedule
   :header-rows: 1

   * - Phase
     - Step
   * - 2
     - The arbiter samples the requests and owner maps (``PH_SNAP``)
   * - 3 to 10
     - Electrode masks, hold and share relations, reach over three
       squarings, wait-for relation, grant candidates and timeouts
   * - 11
     - Grants and timeout drops leave the arbiter
   * - 12
     - Grant map valid until the sample point, deadlock check
   * - 14
     - Each lane decides its start or release and latches its late flag
       (``PH_PREP``)
   * - 15
     - Owner map of the next frame formed, all but the start trims
       (``PH_PRE``)
   * - 0
     - Sample point. ``go``, releases, owner map and lane contexts take
       effect

In phase 14 a lane decides to start when its command is staged and granted,
its stage timer has run out, its stamp is due at the coming sample point and
its last primitive has reached its last settle frame or ended. The timer is
read from a register, so it adds no logic level to the decision. An arm starts only when it has also
taken its decision before the sample-point cycle. A release is decided in the
same phase on its stamp and the same condition on the last primitive. A
command at ``r > 1`` requests its resources exactly as at ``r = 1``, so it is
granted, counts frames, is dropped and takes part in the deadlock check
from the same frame on, and only its start waits for the timer. The stamp compare
in bcy_junction_stamp takes two register stages from the copy of the lead
tick, so the result in phase 14 compares the stamp with the tick that the
sample point shows.

4.3 Go
------

``go[l]`` is a one-cycle pulse in the sample-point cycle of frame F, with
``go_cand[l]`` naming the candidate. Frame F is the lane's first frame at the
start position. bcy_traj makes the candidate's trajectory active, at the
rate staged with it, and presents the start position as ``pos`` of frame F. bcy_locate presents the staged
location as ``loc`` of frame F and makes the candidate's grid active.

4.4 Late starts
---------------

bcy_junction_stamp also compares the staged command's timestamp plus one
frame with the tick of the coming sample point. The sum is formed in two
halves over two register stages after the command is loaded, and the
compare takes two more stages on the same copy of the lead tick as the
stamp compare. The result is valid five cycles after the pop and is latched
with the start decision in phase 14 (``late_base_r``). A start whose
timestamp was due by the sample point before is late, including a start
held back by the stage timer at ``r > 1``. The lane raises
``o_late_start`` with ``go``, except for an arm.

bcy_junction registers the late starts of all lanes, adds their number to
the saturating 16-bit count in the next cycle, and, while the enable from
bcy_regs is set, posts them through its own bcy_lane_fault. Late starts are
offered after every other fault of bcy_junction and can wait behind a long
run of lane faults, and a late start that finds three of its lane waiting is
dropped and counted (section 6.2). The serializer is separate from the
lane's own fault slot, so a late start never holds up the lane's next
command.

4.5 Stepping and done
---------------------

A lane that plays at ``r = 1`` takes one fine step per frame. The step adds
``x += d1``, ``d1 += d2`` and ``d2 += d3`` in two half-word adds in phases 1
and 2, and bcy_traj pulses ``pos_next_valid[l]`` with ``pos_next[l]``, the
position of frame F + 1, in phase 3. bcy_locate accepts it up to phase 5,
locates it during frame F and presents the result as ``loc`` of frame F + 1.
A lane without a ``pos_next_valid`` pulse in frame F keeps its ``loc``. The
next segment is prefetched into a one-entry buffer as soon as the buffer is
free, and it is switched in at the end of the segment.

A lane that plays at ``r > 1`` runs one frame further ahead, because a jump
takes most of a frame. At the sample point of frame F it commits the state of
frame F + 1, and during frame F the jump engine of the lane (section 4.6)
computes the state of frame F + 2. ``pos`` and ``vel`` still change only at
the sample point, and ``pos_next`` is still handed over in phase 3. The
schedule of one frame is given in the table below.

.. list-table:: Frame schedule of a lane at r > 1
   :header-rows: 1
   :widths: 14 86

   * - Phase
     - Step
   * - 0
     - Sample point. ``pos`` takes ``x(F)``, ``vel`` takes ``x(F + 1) - x(F)``
       and the lane state takes the result of the jump of the frame before
       (``x(F + 1)``, differences, steps left and segments left)
   * - 1
     - bcy_traj_plan applies rules 1 to 4 of the interface specification
       (section 4.2) to the lane state and the segment buffer. A short frame
       that became current is posted
   * - 2
     - The play job starts with the step counts of the plan, and the segments
       it loads or crosses into leave the buffer
   * - 3
     - ``pos_next_valid`` with ``x(F + 1)``. The plan gives the steps and
       segments left after the jump
   * - 3 to 11
     - Nine products issued to the multiplier
   * - 0 of F + 1
     - The jump result is valid and is committed

The position delta of the jump is the velocity of the frame, so ``vel``
needs no subtraction. ``a_jump_by_sample`` checks that the play job ends in
the sample-point cycle that commits it.

At ``r > 1`` the buffer holds two segments. A legal table consumes at most
one segment per frame, and the lane refills at most one segment per frame, as
the one-entry buffer does at ``r = 1``, so the bank ports carry the same load
at every rate. When the plan shows that the next
frame must load or cross into segments the buffer does not yet hold, which
only a segment shorter than ``r`` can cause, the lane asks for them at once.
The plan uses only the entries of an allowance that bcy_traj_ahead keeps:
the go sets it to the entries that staging left, and each play job lowers it
by the entries the jump takes and raises it by one, up to two. A frame that
would cross beyond the allowance stops at the end of its segment instead
(interface specification, section 4.2). The prefetches of the eight lanes
take a bank in round-robin order ahead of staging reads, and a refill is
granted after at most 7 cycles of waiting. ``a_refill_wait`` proves this
bound with free lanes and staging reads, and section 4.2 of the interface
specification shows from it that one refill a frame is always in the
buffer before the next plan, so the frames a lane takes never depend on
when its refills come. ``a_ahead_in_time`` checks that no jump starts
without its segments, and ``a_pop_allowed`` that no jump takes more than the
allowance.

A frame that takes fewer than ``r`` steps and does not complete the
trajectory is marked short by the plan. The lane raises ``SHORT_SEGMENT`` in
the fan-out cycle of the first short frame of the primitive that becomes its
current frame, unless ``abort`` is high in that cycle. bcy_traj_fault offers
the waiting ``ENDPOINT`` faults before the waiting ``SHORT_SEGMENT`` faults,
each kind in round-robin lane order, with three waiting faults per lane and
kind, through one bcy_lane_fault of two kinds. The order applies when the
output register is loaded. A ``SHORT_SEGMENT`` fault already on offer stays
until it is accepted, even when an ``ENDPOINT`` fault arrives behind it.

An abort freezes a lane at every rate. The lane keeps the position of the
frame in which ``abort`` rose, takes no step, shows zero velocity, and drops
the jump computed ahead. A segment read in flight still completes, and the
next ``go`` reloads every register of the lane.

When the step or jump that produced frame F's position was the trajectory's
last, bcy_traj pulses ``done[l]`` in the fan-out cycle of frame F and
compares the position with the endpoint. Frame F is the endpoint frame,
frames F + 1 and F + 2 are the two settle frames, and the lane evaluates
nothing from frame F + 3 on. bcy_traj counts no settle frame. It stops
stepping after the last step, so ``pos`` stays at the endpoint and ``vel`` is
zero from frame F on. The settle frames are counted by the play state of
the lane, held in bcy_junction_play, whose states are listed in the table
below. Each change is made at a sample point, except the change to
``PLAY_DONE``, which is made by ``done[l]``.

.. list-table:: Play states of a lane
   :header-rows: 1
   :widths: 22 26 52

   * - State
     - Frames
     - Effect
   * - ``PLAY_IDLE``
     - Before the first start, and from F + 3
     - No evaluation, no bank reference from the primitive, the lane shows
       HOLD or IDLE
   * - ``PLAY_RUN``
     - From the start to ``done[l]``
     - Evaluates its window, references its bank
   * - ``PLAY_DONE``
     - Endpoint frame F from its fan-out cycle
     - Evaluates its window at the endpoint
   * - ``PLAY_SETTLE``
     - First settle frame F + 1
     - Evaluates its window at the endpoint
   * - ``PLAY_SETTLE_LAST``
     - Last settle frame F + 2
     - Evaluates its window at the endpoint. The request is eligible, the
       start or release is decided, and the settle action (split part,
       exit junctions) is shown to the owner maps for the boundary at F + 3

A start, release, grant, split handover and exit release therefore take
effect at the sample point of frame F + 3 at the earliest, and the bank
reference of the primitive ends there. The evaluate flag of ``lane_ctx`` is
set for the frame after a sample point at which the lane starts, or at which
its play state was ``PLAY_RUN``, ``PLAY_DONE`` or ``PLAY_SETTLE``.
``SETTLE_FRAMES`` in bcy_junction_pkg names the count, and
``a_settle_frames`` checks the evaluate flag, the settle action, the
eligibility and the bank reference against a count of the frames since
``done[l]``.

``traj_set`` moves a lane that is not moving to a new position with zero
velocity. bcy_junction uses it for the partner of a split at the frame
boundary after the last settle frame, so the partner shows its part end
position from frame F + 3.

4.6 Jump engine
---------------

Every lane has its own jump engine (bcy_traj_jump), which computes a jump of
``j`` steps in an old segment followed by ``k`` steps in a new one. The old
segment adds to the position only, and the new one also updates ``d1`` and
``d2``. A jump that stays in one segment has ``j = 0``. The engine serves two
jobs, the play job of section 4.5 and the staging job of section 4.7, on one
64 x 16-bit multiplier that keeps the low 64 bits of each product. The play
job always has the multiplier, so its latency is fixed at 14 cycles from its
start, and the staging job issues its products in the cycles that the play
job leaves free.

The products are issued in the order given in the table below. ``C2`` and
``C3`` stand for ``C(n,2)`` and ``C(n,3)`` of the step count ``n`` of the
column, and they are read from constant tables indexed by the count. The
staging job skips the last three products when ``j`` is zero.

.. list-table:: Products of one jump
   :header-rows: 1

   * - Slot
     - Product
     - Added to
   * - 0
     - ``k * d1``
     - ``x``, ``dx``
   * - 1
     - ``C2(k) * d2``
     - ``x``, ``dx``
   * - 2
     - ``C3(k) * d3``
     - ``x``, ``dx``
   * - 3
     - ``k * d2``
     - ``d1``
   * - 4
     - ``C2(k) * d3``
     - ``d1``
   * - 5
     - ``k * d3``
     - ``d2``
   * - 6
     - ``j * d1`` of the old segment
     - ``x``, ``dx``
   * - 7
     - ``C2(j) * d2`` of the old segment
     - ``x``, ``dx``
   * - 8
     - ``C3(j) * d3`` of the old segment
     - ``x``, ``dx``

The pipeline has three stages. The first registers the selected operand and
coefficient, the second forms the four 16 x 16 partial products, and the
third adds them, shifted, into carry-save accumulators of the job. Each job
has accumulators for ``x``, ``dx``, ``d1`` and ``d2``, loaded at its start
with ``x``, zero, ``d1`` and ``d2``. A product added to ``x`` is added to
``dx`` in the same cycle, so the new position and its delta resolve
together. After the last product the accumulators are resolved once, by a
low half-word add and then a high half-word add, and the engine pulses
``o_done`` of the job with the results for one cycle. No path holds a
multiply and an add in one cycle.

The word width, count width, coefficient width and partial-product width are
parameters, so that the formal proof of the jump can run at a reduced width.

4.7 Staging at r > 1
--------------------

A candidate of rate ``r > 1`` reads its first segment and, when there is one,
its second, and computes the first jump of the primitive on the staging job
of section 4.6. The jump starts as soon as the first segment is in, or the
second one as well when the first is shorter than ``r``. The candidate then
holds the state of frame F0 + 1, the delta that is ``vel`` of frame F0, and
the segments that the play job of frame F0 may load or cross into. When the
first jump leaves the lane with fewer than ``r`` steps in its segment, the
candidate reads up to two more segments before it is done. ``traj_stage_done``
pulses once per candidate when the jump and these reads are complete. Both
candidates of an arm share the staging job, the lower candidate first.

Segment reads after the first one of a staging have the lowest priority on
the bank port, below every first read, so the first read of a staging waits
only for prefetches and for first reads of lower readers, at every rate, and
the bound of section 4.1 holds for it. ``a_stage_bound`` checks that a
candidate whose first two segments are at least ``r`` steps long is staged
within 72 cycles of its request, or 104 for the later candidate of an arm.
The bounds measured are listed in the table below.

.. list-table:: Staging time at r > 1, in cycles from the request
   :header-rows: 1

   * - Test
     - Single candidate
     - Later candidate of an arm
   * - traj unit test
     - 35
     - 51

4.8 Trim in the locator
-----------------------

bcy_locate adds the trim in the subtraction of the grid origin. Stage 0
registers ``T`` with the operation, stage 1 forms the low 32 bits of
``x + T - x0`` with a carry of -1, 0 or +1 into a 2-bit register, and stage 2
adds the high halves and the carry, so the add costs one carry-save level
in each of the two stages and no cycle. A correcting lane takes no
``pos_next_valid`` pulse, so bcy_locate issues the lane's ``pos`` with the
trim of that cycle in phase 3 of every frame of the play, in the slot of the
hand-off. The location is presented at the next sample point like any next
location. ``a_trim_held_while_staged`` checks that ``T`` does not change while
a staged location is in flight.

4.9 Correction play
-------------------

bcy_junction_correct holds the correction play of one lane. It keeps two
bank-current bits. The staged bit is set in the cycle in which the lane
pops a start, arm, split or merge, and the playing bit takes the staged bit
at ``go``. Both are cleared by a change of ``stage_bank``, which bcy_regs
shows two cycles after the sample point of a swap, and the playing bit is
also cleared while the lane is IDLE. A split partner therefore has no
current tables until it has started a primitive of its own.

A lane is correctable while it is free in HOLD (``o_free_hold``: no command
queued or staged, no primitive playing, not reserved, no abort), its playing
bit is set and it is not correcting. At a sample point with no abort, a
correctable lane with ``trim_differs`` set starts a play. The play state
(``correcting_r``) is set at that sample point and counts settle frames in
``settle_r``. At each sample point of the play the lane pulses its step
while ``trim_differs`` is set and clears the count, and otherwise counts a
settle frame. At the sample point after the second settle frame it pulses
its done and clears the play state. An abort or the clear of an abort ends
the play with no done. The status signals of a lane are listed below, all
given in the cycle named.

.. list-table:: Correction status of lane l
   :header-rows: 1
   :widths: 24 22 54

   * - Signal
     - Cycle
     - Meaning
   * - ``o_lane_correctable``
     - Every cycle
     - The lane can be corrected. bcy_cam latches it at sample points
   * - ``o_lane_correcting``
     - ``S1 + 1`` to ``G``
     - Registered play state, for a play from ``S1`` to ``G``
   * - ``o_lane_step``
     - Sample points ``S1`` to ``S1 + 16(n - 1)``
     - ``T`` moves toward ``T*``
   * - ``o_lane_play_done``
     - Sample point ``G = S1 + 16(n + 2)``
     - The play and its settle frames have ended
   * - ``o_lane_leave``
     - Sample point ``S``
     - The lane starts, is released, becomes IDLE as a merge donor or takes
       its part as a split partner
   * - ``o_lane_clear``
     - Sample point ``S``, or the clear of an abort
     - The lane is released or becomes IDLE as a merge donor, or every lane
       at the clear of an abort
   * - ``o_split_valid``
     - Sample point ``S``
     - A split ends, with ``o_split_from`` and ``o_split_to``. The lowest
       splitting lane is shown when several end together

A correcting lane pops no command, so a command that reaches it waits in
its queue. A merge in ``CMD_CHECK`` whose donor is correcting, or starts a
play in that cycle, stays in ``CMD_CHECK`` without a fault until the play has
ended, and then takes its check. The play sets the evaluate flag of the
lane context for every frame from ``S1`` up to ``G``, and the lane
references its context bank while it corrects. ``a_no_stage_while_correcting``,
``a_step_in_play``, ``a_correct_pulses_at_sample``, ``a_correcting_holds`` and
``a_correct_at_rest`` check these rules.

5 Frame datapath records
========================

5.1 Records
-----------

Pipeline ``p`` handles electrode ``e = 16s + p`` in slot ``s``.
``hslot[p]`` carries the Horner value (Q.12 code units), the evaluate flag,
the owner's bank and the rest flag, which marks an owned electrode whose lane
does not evaluate it in the frame. ``pslot[p]`` carries the code that bcy_dacout sends for that
electrode, evaluated or held. Both are emitted for every slot of every frame,
so bcy_dacout always receives 192 codes per frame. A record never stalls.

``htag[p]`` carries the valid bit, evaluate flag, rest flag, owner's bank
and slot of the evaluation that pipeline ``p`` issued ``HTAG_LAT`` (2) cycles
before. It names the ``hslot[p]`` record that leaves bcy_horner ten cycles
later, and bcy_post uses it to read the coupling word, taps and history of
the slot ahead of the values that need them. ``a_htag_record`` in bcy_horner and ``a_htag_matches`` in
bcy_post_pipe check that tag and record agree.

The row read for electrode ``e`` owned by lane ``l`` is
``row_base[p] + rank * stride + k``, where ``rank = s - ((win_lo + 15 - p) >> 4)``
counts the lane's electrodes on pipeline ``p`` below ``e``, ``stride`` is the
number of grid rows (segments + 1) and ``k`` is the lane's knot index.

5.2 Pre-emphasis
----------------

Each post pipeline keeps two previous mixed values ``w`` and a depth for each
of its 12 slots (interface specification, section 4.5). The values alternate
between two flop arrays, and one bit per slot names the array that holds
``hp1``, so a write replaces ``hp2`` and flips the bit. A live record raises
the depth by one up to 2, a ramp record sets it to 0, and reset clears
every depth and bit.

The history term ``f1 * hp1 + f2 * hp2`` depends only on earlier frames and
on the taps of the record's bank, so bcy_post_hist computes it while the
Horner value is still being evaluated and mixed. Depth 0 is computed as
``(f0 + f1 + f2) * w`` with a history term of zero, and depth 1 with
``hp1`` in place of ``hp2``. Both are exact rewrites of the formula, so the
codes do not change. A missing value is selected away rather than
multiplied by zero, so an unwritten array word never reaches the sum. After
the mixed value there is one product and one add before the single shift.
``POST_LAT`` is 14 cycles, of which ``MIX_LAT`` (5) are the mixing.

The stages of slot ``s`` are listed below, by cycle relative to the cycle
``H`` (``c0 + s + 12``) in which its Horner value reaches bcy_post. The
tag of the slot is delayed in bcy_post and bcy_post_pipe so that it meets
each of these reads, and the frame's abort and bank flags are tapped from
one delay line at the same cycles.

.. list-table:: Post pipeline stages
   :header-rows: 1

   * - Cycle
     - Step
   * - H - 1
     - Coupling word and last Horner value read, from the lane's bank for a
       live evaluation and from bank P otherwise
   * - H
     - Horner value in, neighbor value and terms offered to bcy_post_mix,
       last Horner value written, resting decided
   * - H + 1
     - Taps read from the record's bank, both history arrays and the depth
       read
   * - H + 2
     - Operands selected by depth, current tap formed
   * - H + 3
     - 18 partial products of 21 x 5 bits
   * - H + 4
     - Carry-save sum of the partial products
   * - H + 5
     - History term added at full width. Record at the input stage, gain and
       offset read
   * - H + 6
     - ``w`` in from bcy_post_mix, current tap times ``w`` in 6 partial
       products. History written, depth and filled flag updated
   * - H + 7
     - Carry-save sum with the history term, low 15 bits added
   * - H + 8
     - ``y``
   * - H + 9
     - Gain partial products
   * - H + 10
     - Gain sum with offset and rounding bit, low 27 bits added
   * - H + 11
     - ``r``, limits read
   * - H + 12
     - Window clamp and step bounds
   * - H + 13
     - Step clamp and code, ``pslot`` out in the next cycle

A live record reads the taps, gain, offset, limits and terms from the bank in
its tag and record, and a resting record reads them from bank P. A ramp
record reads only the limits, from bank P, and makes no read ahead. The
history of slot ``s`` is written in cycle ``H + 6`` of frame ``F`` and read
for frame ``F + 1`` eleven cycles later. ``a_read_after_write`` in
bcy_post_hist checks that no slot is read while a write of it is still to
come, and ``a_write_matches_read`` that each write belongs to the read made
``HIST_LEAD + 1`` cycles before.

The widths are set for any taps and mixed values of their formats, as
listed below. Each product of a 21-bit tap and a 37-bit value is at most
``2^56`` in magnitude, so the three together stay below ``3 * 2^56``. Every
product and sum is exact.

.. list-table:: Pre-emphasis widths
   :header-rows: 1

   * - Quantity
     - Width
   * - History values ``hp1``, ``hp2`` (``WVAL_W``)
     - 37 bits signed
   * - Current tap, ``f0`` or ``f0 + f1 + f2`` (``FIR_SUM_W``)
     - 23 bits signed
   * - History term (``HIST_TERM_W``)
     - 59 bits signed
   * - ``y``
     - 45 bits signed, one spare sign bit checked by ``a_y_fits``
   * - ``r``
     - 35 bits signed

5.3 Crosstalk mixing
--------------------

bcy_post_mix forms the mixed value ``w = n + (S >>> 17)`` of every electrode,
where ``S`` is the exact sum of the four products ``c_t * n(e + d_t)`` whose
neighbor lies in 0..191. One instance spans the 16 post pipelines, because
the neighbors of an electrode are offered by other pipelines. Each pipeline
offers the neighbor value ``n`` of its electrode in every slot, with the
electrode's four terms. Every slot passes through the same stages, with or
without coupling, and no slot stalls.

Because ``|d| <= 16``, electrode ``e + d`` lies in slot ``s - 1``, ``s`` or
``s + 1``. The neighbor values of three consecutive slots are held in
registers as a window of 48 values, in which pipeline ``p`` of slot ``s``
sits at position ``16 + p``. Slot ``s`` is mixed in the cycle after slot
``s + 1`` arrives. Offset code ``k`` of pipeline ``p`` always names position
``16 + p + d``, so each term needs one 32-input multiplexer with fixed
inputs, selected by the code itself.

The stages of slot ``s`` are listed below, by cycle relative to the cycle
``H`` in which its neighbor value reaches bcy_post_mix.

.. list-table:: Mixing stages
   :header-rows: 1

   * - Cycle
     - Step
   * - H
     - Neighbor value and terms of slot ``s`` in
   * - H + 1
     - Neighbor value of slot ``s + 1`` in
   * - H + 2
     - Window complete, four multiplexers per pipeline select the
       neighbors, out-of-range terms forced to zero
   * - H + 3
     - 32 radix-4 Booth partial products, the constant, the own value and
       two vectors of digit signs, 36 operands reduced to sum and carry in
       eight carry-save levels
   * - H + 4
     - Low 27 bits of the sum added
   * - H + 5
     - High 27 bits added with the low carry
   * - H + 6
     - ``w`` registered, read in the same cycle as the calibration of slot
       ``s``

Slots arrive in 12 consecutive cycles followed by 4 idle cycles. The window
of slot 0 therefore holds an idle-cycle value in place of slot ``-1``, and
that of slot 11 one in place of slot 12. A term is forced to zero in slot 0
when ``p + d < 0`` and in slot 11 when ``p + d > 15``, which is the range
rule ``0 <= e + d <= 191``. The selected neighbor value is zeroed rather
than the coefficient, so that an unknown idle-cycle value never reaches the
sum in simulation.

Each signed operand of the carry-save sum enters with its sign bit inverted
and without sign extension, and one constant operand removes the offset this
adds. The ``+1`` of each negative Booth digit goes into free low columns,
those of the first two terms into the constant and the own value and those
of the other two into two operands of their own. The own value enters
shifted left by 17, so ``w`` is bits 53:17 of the sum, and the single floor
shift costs nothing. The widths are listed below. They hold for any
neighbor values and coefficients of their formats, and ``w = 2^36 - 1`` is
reached when every value is ``-2^35`` and every coefficient ``-2^15``.

.. list-table:: Mixing widths
   :header-rows: 1

   * - Quantity
     - Width
   * - Neighbor value ``n`` (``HVAL_W``)
     - 36 bits signed
   * - Coefficient ``c`` (``COUPLE_W``, ``COUPLE_FRAC`` fraction bits)
     - 16 bits signed
   * - Booth multiple of ``n`` (0, ``n`` or ``2n``)
     - 37 bits signed
   * - Sum ``(n << 17) + S``, magnitude below ``2^53``
     - 54 bits signed
   * - ``w`` (``WVAL_W``)
     - 37 bits signed

``a_w_formula`` checks every ``w`` against the formula, evaluated on
electrode numbers from delayed copies of the inputs, unless the inputs it
needs are unknown. ``a_valid_delay`` and ``a_valid_cause`` check the
latency of ``MIX_LAT + 1`` cycles, the first only once every delayed input
lies after reset, and ``a_slot_next`` and ``a_slot_first`` check that the
slots of a frame arrive in consecutive cycles, on which the window depends.

Every carry-save sum of bcy_post is built by one bcy_csa_tree, which adds
its operands three at a time in 3:2 counters and passes the one or two
left over to the next level, until a sum and a carry remain. The tree is
combinational, and the caller registers both results. The sums are listed
in the table below.

.. list-table:: Carry-save sums
   :header-rows: 1

   * - Sum
     - Module
     - Operands
     - Levels
   * - History term ``f1 * hp1 + f2 * hp2``
     - bcy_post_hist
     - 18
     - 6
   * - Current tap times ``w``, with the history term
     - bcy_post_calc
     - 7
     - 4
   * - Gain product, with offset and rounding bit
     - bcy_post_calc
     - 4
     - 2
   * - Mixed value ``w``
     - bcy_post_mix_sum
     - 36
     - 8

5.4 Neighbor values and resting
-------------------------------

bcy_post_nbr in each post pipeline supplies the neighbor value ``n`` of its
electrode in every slot (interface specification, section 4.5). The choice
is listed below. ``n`` is always in Horner units, so it does not jump when
an electrode changes between moving, resting and held.

.. list-table:: Neighbor value of electrode ``e`` in frame F
   :header-rows: 1

   * - Electrode ``e``
     - ``n``
   * - Evaluated in F
     - Horner value ``h`` of frame F
   * - Not evaluated, filled flag set
     - ``hl``, the Horner value of its last live evaluation
   * - Not evaluated, filled flag clear
     - Rest value of bank P shifted left by 12

The state kept per pipeline is listed below. The coupling word is read one
cycle ahead of the Horner value by the tag, from the lane's bank for a live
evaluation and from bank P for every other record, so the rest value and
coupled flag always come from bank P when they are used. ``hl`` is written
with ``h`` by every live evaluation and is not reset, because it is read
only while the filled flag is set.

.. list-table:: Neighbor state of one pipeline
   :header-rows: 1

   * - State
     - Organization
     - Reset
   * - Coupling words: coupled flag, rest value, four terms
     - 24 words of 101 bits (12 slots, 2 banks), flop array
     - No
   * - Last Horner values ``hl``
     - 12 words of 36 bits, flop array
     - No
   * - Filled flags
     - 12 bits
     - Cleared

The filled flag of a slot follows its pre-emphasis depth. It is set by the
history write of a live record and cleared by that of a ramp record, so it
is set exactly while the depth is 1 or 2. ``a_filled_depth`` in
bcy_post_pipe checks that both agree in every cycle.

The calibration write sets the coupled flag when any of the four
coefficients is not zero. The flag is stored in the coupling word rather
than in a reset register, because a reset keeps the tables and the flag
must keep matching them. ``a_coupled_matches`` checks the flag against the
terms of every word read.

A record rests when its rest flag is set, the frame is not a ramp frame,
the filled flag is set and the coupled flag of bank P is set. The decision
is made in cycle ``H`` and follows the tag to the input stage. A resting
record is live with bank P: its ``n`` is ``hl``, so ``w`` is mixed from
``hl``, and it runs the pre-emphasis, updates the history and depth, and is
clamped and flagged like an evaluated record. It does not write ``hl``. A
record with the rest flag that does not rest holds its last code, as every
held record does. ``a_rest_coupled`` and ``a_rest_live`` check the
conditions, and ``a_rest_not_eval`` that no tag is both evaluated and
resting.

bcy_post passes ``hslot[0]`` valid and slot to bcy_post_mix for all 16
pipelines. ``a_hslot_together`` checks that every pipeline carries the same
slot, and ``a_mix_aligned`` that ``w`` of a slot arrives ``MIX_LAT + 1``
cycles after its Horner value. ``a_cal_write_unread`` covers every record
from its coupling read to its limit read. It leaves out the rest values that
held records offer their neighbors, because those come from bank P, the
playing bank, which takes no load.

6 Abort, restart and faults
===========================

6.1 Abort
---------

``abort`` from bcy_fb rises on the clock edge at the end of a sample-point
cycle and stays high until ``abort_clear``. Frames whose fan-out cycle sees
``abort`` high are ramp frames in bcy_post. Each post pipeline sets a settled
flag per electrode when a ramp record reaches its safe code unclamped, and
clears the flags while ``abort`` is low and at a restart. The ramp records
of a frame fanned out during the previous abort can still arrive after a new
abort has begun, when the new one starts within a frame of the previous
clear, and they set the flags again. ``ramp_done`` is therefore the
registered AND of the flags, held low until ``abort`` has been high for
``N_SLOTS + HORNER_LAT + POST_LAT`` (38) cycles, when the first ramp frame of
this abort has left bcy_post and has rewritten every flag.

bcy_fb counts the cycles since ``abort`` rose, and ``abort_done`` is set
only while that count has reached the same 38 and ``ramp_done`` is set. A
``ramp_done`` that rose early therefore cannot let a clear through. bcy_fb
accepts ``abort_clear_req`` only with ``abort_done``. ``abort_clear`` is a
one-cycle pulse in the cycle after the accept, in which ``abort`` is already
low. Every unit finishes its abort actions within a few cycles of the rise,
so none sees ``abort_clear`` while it still acts on the abort.
``a_done_after_ramp_frame`` (bcy_post) and ``a_clear_after_ramp_frame``
(bcy_fb) check that ``abort`` was high in each of the 38 cycles
(``RAMP_AGE``) before done and before an accepted clear.

``restart`` from bcy_dacout is the one-cycle underrun pulse, in the cycle
that the withheld strobe would have used. bcy_post then takes ``applied`` as
its last codes and bcy_dacout drops every frame whose fan-out cycle came
before the pulse.

6.2 Faults
----------

Every unit posts faults on a valid/ready port that carries ``fault_t`` (code
and index). A fault on offer is held until accepted. bcy_fb accepts at most
one fault per cycle, round robin over the sources from the one after the
last accepted, and stamps it with the frame number of the cycle in which it
was accepted. The record enters the 32-entry fault queue in the next cycle,
and a record that finds the queue full is dropped.

bcy_lane_fault serves ``LATE_START`` in bcy_junction, ``ENDPOINT`` and
``SHORT_SEGMENT`` in bcy_traj_fault and ``OUTSIDE_GRID`` in bcy_locate. It
keeps a 2-bit count of waiting faults per lane and kind and loads one at a
time into its output register. A post that finds its count at three is
dropped, unless that count loads a fault in the same cycle, and the number
dropped in a cycle is shown on ``o_drops`` in the next. ``a_count_no_wrap``
checks that a full count never wraps, and ``a_post_counted`` and
``a_drops_shown`` check that every post is either counted or shown as
dropped.

Lane control also keeps the ``ACQUIRE_TIMEOUT`` faults in a 2-bit count
per lane in bcy_junction_arbiter, so a request is dropped at its limit
whatever waits, and a fourth waiting timeout is dropped and counted the
same way.

bcy_fb sums the drop counts of the sources (``i_fault_src_drops``, zero for
the sources that never drop) into a register, and adds that sum and the
queue's own drop to the saturating 16-bit dropped count of ``FAULT_INFO``.
A queue drop is counted in the cycle after it happens and a drop at a
source three cycles after its post.

Each lane of bcy_junction holds at most one fault, with its code and index,
and takes no command while it waits. The index is the lane, except for
``RESULT_LOST`` of an arm, whose index is the arm's channel. bcy_junction
offers a deadlock first, then acquire timeouts, then lane faults, lowest lane
first, and late starts last.

Each bcy_post pipeline keeps one pending clamp fault per electrode, and the
lowest pipeline with a pending fault moves it into the output register of
bcy_post. ``clamp_clear`` clears the sticky bit of every electrode except
those with a pending fault or the fault in the output register that bcy_fb
has not accepted. Because a fault is raised only when the sticky bit is
clear, an electrode has at most one clamp fault waiting in bcy_post.

7 Result entries
================

7.1 Window references
---------------------

bcy_seq marks a window pending with ``pend_valid`` in the cycle bcy_readout
accepts its window command, which is the cycle the window leaves the window
buffer, and bcy_fb shows the pending entry on ``results`` in the next cycle.
The mark arrives late in its cycle, behind the fault arbiter's ready, the
readout's window ready and the sequencer's accept, so bcy_fb registers it
and lays it over its entry for that one cycle, and the entry takes it a
cycle later. A decision for the entry's window that arrives in the mark's
cycle is overwritten by the mark, as it was when the entry took the mark at
once. Windows leave in issue order, so after window ``w`` of a channel has left,
the next pending mark on its entry is window ``w + 4``. bcy_seq_window,
inside bcy_seq, keeps the latest window number of each channel in
``last_window_r``, which only reset clears.

A wait, branch or arm carries its window as a ``win_ref_t``: the channel,
the number and two flags. ``seen`` is set once the window has left the
window buffer, and ``lost`` once another window has taken the entry after
it, or when the reference was lost at issue. Each holder of a reference
follows every mark with ``follow_mark``, which compares numbers only for
equality. A mark of the named window sets ``seen``, and a mark of another
window on the same entry sets ``lost`` when ``seen`` is already set. The
holders are listed in the table below.

.. list-table:: Reference holders
   :header-rows: 1

   * - Holder
     - Placed in
     - Flags at load
   * - Instruction in execute
     - bcy_seq_window (``exec_seen_r``, ``exec_lost_r``)
     - ``seen`` unless the window is in the window buffer or is being pushed
       into it, ``lost`` for a back-reference past the run or four back
   * - Lane buffer head and skid entries
     - bcy_seq (``u_lane_q``), updated by bcy_seq_window
     - Those of the instruction, with the mark of its issue cycle
   * - Lane queue entries
     - bcy_junction_queue (``queue_r``)
     - Those of the buffer head, with the mark of the accept cycle
   * - Staged command
     - bcy_junction_lane (``cmd_r``)
     - Those of the queue head, with the mark of the pop cycle

Each holder follows a registered copy of the mark (``mark_r``, one in
bcy_seq_window and one in bcy_junction), so a reference takes a mark in the
cycle in which the registered entry lookup first shows it. Both lag the
accept by two cycles, and a reference with ``seen`` set always agrees with
the entry it reads. A reference that moves between holders takes the mark
of that cycle on its way, so no mark is missed. Until ``seen`` is set the
entry is not read. With ``seen`` set and ``lost`` clear, the entry holds the
named window, pending or decided, and a different number there means the
window is lost.

A wait or branch resolves with the entry lookup of bcy_seq_window. The lane
reads the broadcast as well as its registered lookup, so it takes a decision
one cycle after it is made, and it accepts the broadcast only while ``seen``
is set and ``lost`` clear. A decision is made only after its window was
accepted, so its mark has always reached the holder by then.

The assertions listed below check the rule in simulation.

.. list-table:: Reference assertions
   :header-rows: 1

   * - Assertion
     - Placed in
     - Checks
   * - ``a_exec_seen``, ``a_lane_head_seen``, ``a_lane_skid_seen``
     - bcy_seq_window
     - ``seen`` is clear exactly while the window is in the window buffer or
       its mark is in ``mark_r``
   * - ``a_seen_entry_held``
     - bcy_seq_window, bcy_junction_arm
     - A reference with ``seen`` set and ``lost`` clear finds its window in
       its entry
   * - ``a_wait_kept``
     - bcy_seq_window
     - A wait or branch does not become lost while it waits
   * - ``a_decision_written``
     - bcy_junction
     - Every broadcast decision is in its entry, so the entry still held the
       deciding window and no mark landed on it in the same cycle

7.2 Result queue
----------------

bcy_fb shows a decision in the result file and the broadcast register in
the cycle after ``dec_valid``, and bcy_fb_result queues it for
``RESULT_POP``. Each channel keeps its records in two hold entries, because
an abort can end a channel's two windows in consecutive cycles. The channels
that decide in one cycle enter a queue of up to 32 channel masks as one
mask, oldest first. Two records leave per cycle, across the first two masks
and lowest channel first within a mask, so every record leaves within 32
cycles. A decision that finds the mask queue empty is in the result queue
three cycles after ``dec_valid``.

The result queue holds 32 records in two interleaved FIFOs of 16, which take
two records per cycle in order. A record that finds the queue full is
dropped and counted in the saturating 8-bit drop count.

The eight camera lanes are sources 32 to 39 of the serializer, behind the
channels, so its masks are 40 bits wide and the mask queue holds 40 masks.
Each lane keeps two hold entries like a channel. A lane posts at most one
outcome per frame, and bcy_cam posts at most one per cycle, so the bound
of two records per source holds. The queue stores a source bit beside
each record, which ``RESULT_POP`` shows in bit 29. Because 40 is not a
power of two, the hold entries of a pick are selected by compare rather
than by index, which keeps every read in range.

The lane result entries (``cam_windows``, ``cam_outcomes``) sit in bcy_fb
beside the channel entries and follow the same rules. A pending mark from
bcy_seq wins over an outcome for the same entry, and an outcome is written
only into an entry that still holds its window. No lane arm waits on a
lane result, so the lane entries have no broadcast register.

8 Table write bus
=================

8.1 Stages
----------

The DMA writes at most one table word per cycle, and the table write bus
(``tbl_wr_t``) has no backpressure. A word passes the register stages listed
below on its way from the read channel to its memory. Every stage resets its
valid bit. An entry stage passes only the writes to its own unit's table,
and a group copy only the words addressed to its group.

.. list-table:: Table write stages
   :header-rows: 1

   * - Stage
     - Placed in
     - Drives
   * - Bus register
     - bcy_regs_dma_rd (``tbl_wr_r``)
     - The output stage
   * - Output stage
     - bcy_regs_dma_rd (``u_bus_out``), where the bus leaves bcy_regs
     - The five entry stages
   * - Entry stage
     - bcy_seq_fetch, bcy_junction_fetch, bcy_traj, bcy_horner, bcy_post
     - Descriptor and segment macros (8 each), calibration registers, group copies
   * - Group copy
     - bcy_seq_fetch (4 copies), bcy_horner (16 copies)
     - 8 instruction macros, or the 4 coefficient macros of one pipeline

The instruction memory is built as four groups of 2,048 words, each behind
its own RAM wrapper and group copy. A fetch reads the group named by
``pc[13:12]``, and the read data is selected by that group one cycle later.

The table below gives the cycle, counted from the cycle in which the read
beat is accepted, in which each table's memory is written.

.. list-table:: Write latency
   :header-rows: 1

   * - Table
     - Written in cycle
   * - Instructions, coefficients
     - 4
   * - Trajectory segments, primitive descriptors, calibration
     - 3

8.2 Writes in flight
--------------------

The DMA follows the bus register with a valid shift register of
``TBL_WR_STAGES`` bits (3), the depth of the deepest path. A load leaves the
queue, counts as completed and lets ``STATUS.DMA_BUSY`` fall only when the bus
register and every bit of this shift register are clear, and a swap applies
only under the same condition. The shorter paths are then empty as well.
``TBL_WR_STAGES`` must be raised with any stage added on the bus. bcy_horner
and bcy_seq_fetch check their own depth against it when the simulator
elaborates them, and their assertions check that each write arrives after
exactly that depth.

A lane latches the playing bank when it takes its command, and loads into
the playing bank are refused, so every write in flight goes to the fill bank.
The fill bank becomes playing only through a swap, which waits for the
writes to drain. The assertion ``a_flight_fill_bank`` in bcy_regs_dma checks
at every stage that a banked write in flight goes to the fill bank and that
no lane references that bank.

The instruction memory has one bank, and the fetch stage gives its ports to
the DMA only while the sequencer is halted. bcy_regs_dma counts the
instruction loads in its queue from the push to the pop, and bcy_regs drops
``CTRL.RUN`` while the count is not zero. A load checked while the sequencer
is halted therefore keeps it halted until its last word is written.
``a_imem_load_halted`` and ``a_imem_write_halted`` in bcy_regs_dma check that
no instruction load is in progress and no instruction word is in flight while
the sequencer runs, and ``a_write_halted`` in bcy_seq_fetch checks the same at
the macros.

8.3 Bank swap
-------------

bcy_regs_dma checks a swap in two steps. At a sample point it arms the swap
when the swap is at the head of the queue and no write is in flight. In the
fan-out cycle that follows it applies the swap if no lane then references
the fill bank. A lane whose last settle frame ended at the sample point has
dropped its reference by the fan-out cycle, so the swap is not held back a
frame by it. The two bank signals that leave bcy_regs are listed below.

.. list-table:: Bank signals
   :header-rows: 1

   * - Signal
     - Taken by
     - Value in the fan-out cycle of a swap
   * - ``bank``, ``cal_valid``
     - bcy_post, bcy_dacout and the status register, at the fan-out cycle
     - After the swap
   * - ``stage_bank``
     - bcy_junction, when a lane takes a command
     - Before the swap

A lane that takes its command in the fan-out cycle started staging at the
sample point, so it latches the bank from before the swap (interface
specification, section 7.4). ``a_swap_on_time`` checks that a swap is not
applied later than this, and ``a_stage_bank_stable`` that ``stage_bank``
holds through the sample point and the fan-out cycle.

A lane's last settle frame is still in the post pipelines until 19 cycles
after the sample point that ends its reference, and its last calibration reads
come from the lane's bank. A load therefore treats a bank as referenced
until the first sample point at which no lane references it
(``ref_hold_r``). Such a load starts 17 cycles after that sample point,
and its first calibration word, which passes the DMA's register, the
bus stage and the write register of bcy_post, is written 23 cycles after
it at the earliest, 4 cycles after the last read (interface specification,
section 7.4). The assertion ``a_cal_write_unread`` in bcy_post checks
that no calibration write reaches a bank that a record in flight still
reads, between its coupling read and its limit read.

The lanes leave their staged commands and primitives in the fan-out cycle
that first sees ``abort``, one cycle after the abort's sample point. Their
``bank_ref`` outputs are cleared by ``abort`` itself in that cycle, so a
swap armed at the abort's sample point is applied in its fan-out cycle,
like one that waits for a last settle frame. ``ref_hold_r`` was set by the
references of the sample point, so a load into a frozen lane's bank still
waits for the next sample point. The Horner pipelines still read the frozen
lanes' coefficients for the first ramp frame, whose values bcy_post drops,
and those reads end 15 cycles after the sample point, before any load can
start. A refused, disarmed or dropped command leaves ``CMD_CHECK`` or
``CMD_STAGE`` at the end of the cycle that drops it, so its reference is
gone in the next cycle, which is the fan-out cycle when it is dropped at a
sample point.

9 Command buffers
=================

bcy_seq sends lane commands, windows and TTL events through one
bcy_seq_cmdq each. A buffer is a head register that drives the port and a
skid register behind it. The full flag is the skid register's valid bit, so
the stall of the execute stage never depends on a ready input in the same
cycle, and an instruction stalled on a full buffer retires in the cycle
after the head is accepted. Only ``abort`` flushes a buffer. A halt leaves
it to drain.

Every ready input depends on the target of the command at the head, as
listed in the table below, so one full target holds up its whole buffer.

.. list-table:: Command ready
   :header-rows: 1

   * - Port
     - Ready while
   * - ``lane_cmd``
     - The named lane's queue in bcy_junction_queue holds fewer than two commands
   * - ``win_cmd``
     - The named channel of bcy_readout_chan has a free context and no abort
       is active. A context is freed in the cycle its result leaves the channel
   * - ``ttl_evt``
     - The named channel of bcy_ttl holds fewer than four events and the
       late-fault FIFO of bcy_ttl has room, or an abort is active

bcy_seq_fault compares each accepted command's timestamp with the tick of
its accept cycle, in two halves over that cycle and the next. Late faults of
one unit are counted rather than queued. Issue to a unit stops while it owes
248 faults or more to the fault port, which keeps the count from wrapping.

10 Readout channels
===================

10.1 Contexts
-------------

Each of the 32 channels of bcy_readout is one bcy_readout_chan, which holds
two window contexts and instantiates one bcy_readout_sprt for the LLR
updates. A window command is written into a free context, and ``old_r``
names the context that holds the older window. The states of a context are
listed below.

.. list-table:: Context states
   :header-rows: 1

   * - State
     - Meaning
   * - ``CTX_FREE``
     - No window. The context is freed in the cycle its result leaves the
       channel
   * - ``CTX_WAIT``
     - Window accepted and not yet open
   * - ``CTX_RUN``
     - Window open, from its first frame through its last
   * - ``CTX_DRAIN``
     - From the gate push of the window's last frame until its result is
       posted

The oldest waiting window is picked in phase 0, compared with the frame
number in phases 1 and 2, and opens in phase 3 when the other context is not
in ``CTX_RUN``. A context leaves ``CTX_RUN`` at the gate push (phase 6) of
its last frame, so a window in ``CTX_DRAIN`` no longer holds back the other
window's open, although it keeps its context until its result is posted. A
result that leaves the SPRT by phase 2 frees the context in phase 3, in time
for the other window to open in that frame.

10.2 Intervals
--------------

At the open, ``lead_r`` is loaded with the ticks to the window's first
interval, and ``slot_r`` then counts the 16 ticks of each interval. The
interval closes in slot 15, when its count and the gate of its frame go to
bcy_readout_sprt. The gates of the last frames are kept in the shift
register ``gates_r``, and an interval's frame sits at tap ``tap_r`` in its
last tick.

An interval is marked blind in its slot 0, and ``blind_r`` holds the mark
for the other 15 slots. The context that is not ``old_r`` marks it when the
older context still has an interval to close (``older_pending``), and either
context marks it while ``shadow_r`` is not zero. ``shadow_r`` is loaded when
the older window decides before its last interval, with the ticks left in
the interval it has begun, so a later interval that starts inside that
interval's nominal span is blind as well. A blind interval adds no edge to
its count, raises no ``count_inc``, and is closed with its gate flag cleared,
so the SPRT leaves its LLR and its open-frame flag unchanged. Its last
interval still ends the window with UNDECIDED or TIMEOUT.

10.3 SPRT
---------

bcy_readout_sprt captures a closing interval and runs it through the stages
listed below. When both contexts close in one tick, context 1 waits one
cycle in a second capture register.

.. list-table:: SPRT stages
   :header-rows: 1

   * - Stage
     - Work
   * - Capture
     - Count, gate flag, last flag and the context's LLR
   * - 1
     - ``count * W1`` as two 8 by 8 products, beside ``LLR - W0``
   * - 2
     - Sum saturated to 24 bits, written to the context's LLR when the gate
       flag is set
   * - 3
     - Thresholds, bright first, and the UNDECIDED or TIMEOUT result of a
       last interval

The result of stage 3 is posted by bcy_readout_chan in the next cycle, 3
ticks after the interval's end, or 4 when it waited in the second capture
register. Aborted windows are posted after it, one a cycle, older first.

10.4 Photon counts
------------------

A context of bcy_readout_chan adds an edge to its interval with
``count_en``. The gate of the interval's frame is at the closing tap
``tap_r`` once the frame push inside the interval has passed, and one tap
lower before it. ``tap_rem_r`` holds the low four bits of ``TAP_BASE + g``,
so slot ``s`` reads the closing tap when ``s + tap_rem_r`` is at least 15.
An edge counted under an open gate raises ``count_inc`` in the next cycle,
and bcy_readout adds it to the channel's 32-bit counter one cycle later.
bcy_regs_read selects one of the 32 counters by ``rd_addr[10:6]`` in the
cycle after the address handshake, in the same stage as the other read-only
registers (section 12). A pulse seen at tick ``t`` is therefore in the
counter from tick ``t + 2`` and in every read whose address is accepted at
tick ``t + 1`` or later.

11 TTL events
=============

bcy_ttl takes an event in cycle ``A`` and passes it through four register
stages. Stage 1 registers the event with its channel's delay. Stage 2 adds
the delay to the low 16 bits of the stamp and uses the carry to select the
incremented middle bits, so no add is wider than 32 bits, and the due tick is
written into the channel's queue at the end of ``A + 2``. Stages 3 and 4
compare the due tick with the tick of cycle ``A + 5``, and a late event is
counted and pushed into the late-fault FIFO at the end of ``A + 4``.

Each channel queue holds four entries in flops. Every entry is compared with
``tick + 2`` in every cycle, the run of due entries from the head is popped
in the next cycle, and the pin register takes the level of the last entry of
the run. The pin therefore shows an event from the first cycle whose tick is
at or after its due tick. An event is taken only while the late-fault FIFO
has room for a fault from it and from every event in the four stages. An
abort empties the queues and the stages, drives every pin to its safe level
and takes and drops every event offered while it is high.

12 Register access
==================

bcy_regs_axil holds one write address and one write data transfer and
performs the write when it holds both and no write response is waiting.
bcy_regs and bcy_regs_shadow decode the write in that cycle, and the
``CTRL`` actions leave bcy_regs as one-cycle pulses in the next cycle. A
run in the same write as a tick load is dropped.

A read address accepted in cycle ``A`` is sampled in ``A + 1`` by
bcy_regs_read, bcy_regs_shadow and bcy_regs_cam. Each registers its word
and hit flag, the words are ORed, and the read data is offered in
``A + 3``. A read of
``FAULT_POP`` or ``RESULT_POP`` pops its queue in ``A + 2``, after the head
has been registered, and a ``TICK_LO`` read latches the upper half of the
tick for ``TICK_HI``. The address decode is shared from bcy_regs_pkg.

13 Precision of the code path
=============================

The error of a code before rounding arises in bcy_locate and bcy_horner.
bcy_post adds only its tap shift and gain shift, because its pre-emphasis
products and sums are exact. The budget is given in the interface
specification, section 4.6. The widths that set it are listed in the table
below.

.. list-table:: Widths of the code path
   :header-rows: 1

   * - Quantity
     - Module
     - Width
     - Parameter
   * - Reciprocal ``recip``
     - Descriptor, bcy_locate_lane
     - 32 bits, top bit set
     - ``RECIP_W``
   * - Product ``dx * recip``
     - bcy_locate_lane
     - 96 bits, exact
     - ``T_W``
   * - Fraction ``u``
     - bcy_locate_lane
     - 20 bits, rounded half up
     - ``U_W``
   * - Horner products
     - bcy_horner_pipe
     - Operand times each 10-bit half of ``u``, exact
     - ``U_HALF``
   * - Horner value ``h``
     - bcy_horner_pipe
     - 30 bits with 12 fraction bits
     - ``H_W``, ``GUARD_BITS``

A finer fraction is made with a larger ``U_W`` in bcy_pkg, kept even because
bcy_horner_pipe multiplies by the two halves of ``u``. The fraction and round
bit of bcy_locate_lane, the ``u`` field of ``loc_t``, the multiplier halves
and the Horner shifts follow the parameter, and the formulas of the
interface specification, sections 4.3 and 4.4, change with it. The
reciprocal adds less than ``N * 2^-31`` to the error of ``u``, which is half
an ulp of ``u`` for the longest grid of 1,023 segments. Every extra bit of
``u`` therefore needs one more bit of reciprocal, in the descriptor and in
the product, unless grids are kept shorter. More guard bits widen ``h`` and
the pre-emphasis products of bcy_post. With both poles at 0.5 and a swing of
1,024 codes per segment, two more bits of ``u`` lower the mean error before
rounding from 0.00075 to 0.00047 codes, and two more guard bits with them
lower it to 0.00019 codes.

14 Camera correction unit
=========================

bcy_cam is placed in ``bcy_top`` as ``u_cam``. bcy_regs supplies its
settings and target writes, bcy_seq its correction windows, bcy_traj the
planned lane positions that readout gating also uses, and bcy_fb the abort
level. Its results and faults go to bcy_fb. The lane status inputs and the
trim outputs are carried on the ``cam_lane_*``, ``cam_split_*``,
``cam_trim`` and ``cam_trim_differs`` nets of ``bcy_top`` to and from lane
control and the locators.

bcy_seq_cam numbers the correction windows of each lane and resolves the
back-references of CAM_WAIT and CAM_BRANCH as bcy_seq_window does for the
channels. A CAM_WINDOW has no command buffer. It is offered to bcy_cam from
execute and retires in the cycle in which ``o_win_ready`` accepts it, which
is also the cycle of its pending mark. A wait decoded while that CAM_WINDOW
retires reads the lane entry one cycle later, because the entry shows the
mark only from the next cycle. bcy_fb takes bcy_cam as the tenth source of
its fault arbiter, after the TTL source.

bcy_regs_cam holds the shadow and active copies of the four camera
settings, which the commit strobe of bcy_regs_shadow copies at the sample
point, and widens the limits to the position format. It forwards a
``CAM_TARGET_SET`` write to bcy_cam in the cycle of the write and keeps the
``_HI`` latches of the trim and target reads.

14.1 Modules
------------

The modules of bcy_cam are listed in the table below.

.. list-table:: Camera modules
   :header-rows: 1

   * - Module
     - Instances
     - Holds
   * - bcy_cam
     - 1
     - Record match, stray and drop counts, decision slots, result and fault
       ports, trim sources for splits
   * - bcy_cam_fifo
     - 1
     - Eight-entry asynchronous FIFO with Gray pointers through bcy_sync,
       reset hand-off between the two clock domains
   * - bcy_cam_calc
     - 1
     - Arithmetic pipeline shared by the eight lanes
   * - bcy_cam_lane
     - 8
     - Window state, the taken record, ``T``, ``T*`` and the pending target
       write of one lane

Everything except the write side of bcy_cam_fifo runs on ``i_clk``. The
FIFO's read side is always ready, so a record is taken from the FIFO in the
cycle in which ``o_rd_valid`` first shows it.

The two sides of bcy_cam_fifo pass the flags listed below, each through
bcy_sync, which is reset by the receiving side's reset. Every register of
the hand-off is reset by its own side's reset.

.. list-table:: Camera FIFO hand-off flags
   :header-rows: 1

   * - Flag
     - From
     - Set
     - Cleared
   * - ``down``
     - Each side
     - By that side's reset
     - When the other side's ``seen`` is read high
   * - ``seen``
     - Each side
     - When the other side's ``down`` is read high (on the core side, once
       the drop count is taken)
     - When the other side's ``down`` is read low
   * - ``req``
     - Core
     - When no camera flag has read high for two cycles and no ``down`` or
       ``seen`` of the core side is high
     - By a core reset, and one cycle after a lost link is seen
   * - ``ack``
     - Camera
     - When ``req`` reads high, no core flag reads high, the camera side is
       not down and the two pointers are equal
     - By a camera reset, or when ``req`` reads low or a core flag reads
       high

A ``down`` flag holds until the other side has echoed it, so a reset is
never missed, however short, and a flag that one side sent before the
other side's reset is not taken for one sent after it. A second reset of
one side during its own hand-off is a known failure (formal/README.rst,
section 4.9). The camera side clears its write pointer while the
core side is down or its request is low, and after a camera reset only
once the core side has counted the drop and echoed it. The core side
clears its read pointer when it raises ``req``. Neither pointer is reset by
its own side's reset. The write pointer must keep its value so that the
core side counts from it exactly, as a pointer cleared at the reset edge
can cross ahead of the ``down`` flag. The read pointer keeps its value so
that the camera side never reads a pointer jump as room while it is still
open.

14.2 Match and decision slots
-----------------------------

A popped record is compared in its pop cycle with the window of its lane.
It is taken when that lane's window is open, has taken no record and has
the record's number, and no abort is active. The lane then keeps ``m`` and
``found`` and waits for the next sample point. Every other record is
counted as stray and requests ``CAM_STRAY`` for its lane.

At a sample point each lane latches its status from bcy_junction and moves
a taken record, or one taken in the same cycle, to decision. Lane ``l`` owns
phase ``1 + l`` of the frame, in which it hands its record and the position
``x`` of that cycle to bcy_cam_calc. The same slot makes the endings that a
sample point causes (TIMEOUT, REFUSED after a start or release, and APPLIED
or CLAMPED after a play). A fixed slot per lane needs no arbitration, and
the eight slots end by phase 13, so every ``T*`` is written before the next
sample point, at which bcy_junction reads ``o_trim_differs``.

14.3 Arithmetic pipeline
------------------------

bcy_cam_calc takes one lane per cycle over five stages, as listed below.
No stage holds a multiply wider than 8 by 14 bits, because a 16 by 16
multiply takes most of the 1,739 ps cycle at the slow corner.

.. list-table:: Calculation stages
   :header-rows: 1

   * - Stage
     - Work
   * - Check
     - ``e = (m <<< 16) - x`` in 65 bits
   * - Product
     - Refusal, found flag and ``|e| > ERR_MAX`` decided. Eight partial
       products of the two bytes of ``K`` and four pieces of the low 53 bits
       of ``e`` (13, 13, 13 and a signed 14)
   * - Sum
     - The four products of each byte of ``K`` summed
   * - Shift
     - The two sums joined and shifted right by 15 (floor)
   * - Write
     - ``t = T - p``, clamp to ``TRIM_MAX``, ``T*`` written into the lane

The low 53 bits of ``e`` hold it exactly whenever ``|e| <= ERR_MAX``, because
``ERR_MAX`` is below 2^52 in the position format. A rejected record carries a
truncated ``e`` down the pipeline, and its result is ignored by the lane.
An abort makes the lane drop any result of the pipeline, so ``T*`` stays
frozen.

14.4 Results and faults
-----------------------

Each lane keeps one result register. bcy_cam shows the lowest lane with a
full register on ``o_result`` and empties it in that cycle, so a result
leaves in the cycle after it is made when no lower lane waits. A lane does
not accept a window while its window is in progress or its result register
is full, so no result can be overwritten.

Faults wait in one bit per lane and code. The lowest code with a waiting
bit, and within it the lowest lane, is loaded into the output register when
that is empty or accepted. A request for a bit that is already set is
merged, which bounds the storage for stray records that arrive every cycle.

14.5 Assertions
---------------

The assertions listed below check the rules of the unit in simulation.

.. list-table:: Camera assertions
   :header-rows: 1

   * - Assertion
     - Placed in
     - Checks
   * - ``a_pulse_at_sample``
     - bcy_cam
     - Step, leave, play-done and split pulses come only in sample-point
       cycles
   * - ``a_gain_range``
     - bcy_cam
     - ``K`` is at most 0x8000
   * - ``a_one_issue``
     - bcy_cam
     - At most one lane issues per cycle, and only in its own slot
   * - ``a_fault_held``
     - bcy_cam
     - An offered fault is held until accepted
   * - ``a_result_held``
     - bcy_cam_lane
     - A result is never made into a full result register
   * - ``a_trim_limit``
     - bcy_cam_lane
     - A ``T*`` written by a record or a software write is within
       ``TRIM_MAX``
   * - ``a_step_toward``
     - bcy_cam_lane
     - A step never moves ``T`` past ``T*``
   * - ``a_accepted_error_fits``
     - bcy_cam_calc
     - The low 53 bits of ``e`` hold every accepted error exactly
   * - ``a_exact_product``
     - bcy_cam_calc
     - The partial products sum to the full product ``K * e``
