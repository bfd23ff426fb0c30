.. ===========================================================================
.. microarchitecture.rst : unit boundaries and internal protocols
.. ===========================================================================

=====================================
Boracay-ISS Microarchitecture
=====================================

1 Units and clocking
====================

The block runs on one clock (``i_clk``) with one synchronous active-low reset
(``i_rst_n``). The units below are instantiated once each in ``bcy_top`` and
share the types of ``bcy_pkg``.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Holds
   * - bcy_regs
     - AXI4-Lite slave, register file and shadows, DMA, bank pointer, interrupt
   * - bcy_seq
     - Timebase, instruction memory, program counter, loop counters, cursor
   * - bcy_junction
     - Lane state machines, descriptor table, owner map, arbiter
   * - bcy_traj
     - Lane positions and forward differences, segment table
   * - bcy_locate
     - One locator pipeline per lane, active and staged grids
   * - bcy_horner
     - 16 Horner pipelines with their coefficient banks
   * - bcy_post
     - Calibration, pre-emphasis history, clamps, last codes, abort ramp
   * - bcy_dacout
     - Frame buffers, applied codes, stream skid buffers, update strobe
   * - bcy_readout
     - Detector synchronizers, edge counters, gates, SPRT
   * - bcy_fb
     - Result register file, result and fault queues, abort controller
   * - bcy_ttl
     - TTL event queues, delays and outputs

2 Frame time
============

bcy_seq drives ``frame_time_t`` from registers. ``tick`` counts cycles from
the end of reset and starts at zero. ``phase`` is ``tick[3:0]``, ``sample``
is set while ``phase`` is 0 and ``fanout`` while ``phase`` is 1. Frame ``F``
has its sample point at tick ``16F`` and its fan-out cycle ``c0`` at tick
``16F + 1``. Every unit takes the frame number from ``tick[63:4]``.

The fixed frame schedule is given in the table below, in cycles after ``c0``.

.. list-table:: Frame schedule
   :header-rows: 1

   * - Cycle
     - Event
   * - c0 - 1
     - Sample point. Lane starts and releases for frame F are decided
   * - c0
     - Owner map, lane contexts, locations and positions of frame F are valid
   * - c0 + s
     - Horner pipelines issue slot ``s`` (0 to 11)
   * - c0 + s + 12
     - ``hslot_t`` of slot ``s`` leaves bcy_horner
   * - c0 + s + 21
     - ``pslot_t`` of slot ``s`` leaves bcy_post
   * - c0 + 25 to c0 + 39
     - DAC beats of frame F may be accepted
   * - c0 + 40
     - Update strobe of frame F

3 Per-frame lane data
=====================

The signals in the table below change only on the clock edge at the end of a
sample-point cycle. They are valid from the fan-out cycle of frame F until
the fan-out cycle of frame F + 1.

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
     - Position of frame F and the step to frame F + 1 (zero when not moving)

An electrode is evaluated in frame F when it has an owner whose ``eval`` flag
is set. Every other electrode holds its last code.

4 Lane start
============

4.1 Staging
-----------

bcy_junction stages a candidate (0 or 1) of lane ``l`` in two requests that
may run side by side. Each request is a one-cycle valid pulse answered by a
one-cycle done pulse. A new request for the same lane and candidate is never
sent before the previous one is done. An arm stages both candidates at once,
and the done pulses carry no candidate, so bcy_junction counts them per lane
and their order does not matter.

* ``traj_stage``: trajectory start, endpoint, first segment, segment count
  and bank. bcy_traj reads the first segment into the candidate's staging
  registers and pulses ``traj_stage_done``.
* ``loc_stage``: the candidate's grid and start position. bcy_locate locates
  the start position on its idle cycles, keeps the grid and the result in the
  candidate's staging registers and pulses ``loc_stage_done`` with the outside
  flag.

4.2 Go
------

``go[l]`` is a one-cycle pulse in the sample-point cycle of frame F, with
``go_cand[l]`` naming the candidate. Frame F is the lane's first frame at the
start position. bcy_traj makes the candidate's trajectory active and presents
the start position as ``pos`` of frame F. bcy_locate presents the staged
location as ``loc`` of frame F and makes the candidate's grid active.

4.3 Stepping and done
---------------------

While a lane has steps left, bcy_traj computes the position of frame F + 1
during frame F and pulses ``pos_next_valid[l]`` with ``pos_next[l]`` no later
than phase 3. bcy_locate accepts it up to phase 5. bcy_locate locates it during frame F and presents the result as
``loc`` of frame F + 1. A lane without a ``pos_next_valid`` pulse in frame F
keeps its ``loc``.

When the step that produced frame F's position was the trajectory's last,
bcy_traj pulses ``done[l]`` in the fan-out cycle of frame F and compares the
position with the endpoint. Frame F is the endpoint frame, frame F + 1 is the
settle frame, and the lane evaluates nothing from frame F + 2 on. The lane's
next ``go`` is allowed at the sample point of frame F + 2 at the earliest.

``traj_set`` moves a lane that is not moving to a new position with zero
velocity. bcy_junction uses it for the partner of a split at the frame
boundary after the settle frame.

5 Frame datapath records
========================

Pipeline ``p`` handles electrode ``e = 16s + p`` in slot ``s``.
``hslot[p]`` carries the Horner value (Q.12 code units), the evaluate flag and
the owner's bank. ``pslot[p]`` carries the code that bcy_dacout sends for that
electrode, evaluated or held. Both are emitted for every slot of every frame,
so bcy_dacout always receives 192 codes per frame. A record never stalls.

The row read for electrode ``e`` owned by lane ``l`` is
``row_base[p] + rank * stride + k``, where ``rank = s - ((win_lo + 15 - p) >> 4)``
counts the lane's electrodes on pipeline ``p`` below ``e``, ``stride`` is the
number of grid rows (segments + 1) and ``k`` is the lane's knot index.

6 Abort, restart and faults
===========================

``abort`` from bcy_fb rises on the clock edge at the end of a sample-point
cycle and stays high until ``abort_clear``. Frames whose fan-out cycle sees
``abort`` high are ramp frames in bcy_post. ``ramp_done`` is high while every
electrode's last code equals its safe code. ``abort_clear`` is a one-cycle
pulse that also ends ``abort``.

``restart`` from bcy_dacout is a one-cycle pulse after an underrun. bcy_post
then takes ``applied`` as its last codes and bcy_dacout drops every frame whose
fan-out cycle came before the pulse.

Every unit posts faults on a valid/ready port that carries ``fault_t`` (code
and index). A fault is held until accepted. bcy_fb accepts at most one fault
per cycle in source order, round robin, and stamps it with the frame number
of the cycle it was accepted.

7 Result entries
================

bcy_seq marks a window pending with ``pend_valid`` in the cycle its window
command is accepted, and bcy_fb shows the pending entry on ``results`` in the
next cycle. A wait, branch or arm therefore never judges an entry earlier
than two cycles after the window it names was issued.
