.. ===========================================================================
.. interface.rst : Boracay-ISS interface datasheet
.. ===========================================================================

==================================
Boracay-ISS Interface Datasheet
==================================

1 Design
========

Boracay-ISS is an ion shuttling sequencer for a trapped-ion QCCD processor.
It computes a 16-bit code for each of 192 trap electrodes in every DAC frame
of 16 clock cycles and streams the codes to 12 DAC arrays. Eight transport
lanes each carry an ion along a trajectory made of cubic segments in time. A
lane's position is stepped once per frame by exact 64-bit forward
differences, located on the knot grid of the lane's current primitive, and
every electrode that the lane owns is evaluated from that primitive's cubic
spline at that point. The codes pass through crosstalk compensation,
pre-emphasis, calibration and clamps before they leave the block. A timeline sequencer starts lanes, opens
photon-counting windows on 32 detector channels, schedules 64 TTL outputs and
branches on readout decisions.

The block has one clock, ``i_clk``, of 575 MHz nominal, and one synchronous
active-low reset, ``i_rst_n``. The detector inputs and the trigger are
asynchronous.

2 Ports
=======

2.1 Port list
-------------

The ports of ``bcy_top`` are listed in the table below. Widths use the
parameters of ``bcy_pkg``.

.. list-table:: Ports
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_aw*``, ``i_s_w*``, ``o_s_b*``, ``i_s_ar*``, ``o_s_r*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (section 9)
   * - ``o_m_ar*``, ``i_m_r*``
     - 
     - 
     - AXI4 read master, 64-bit address, 256-bit data, 4-bit ID (section 7)
   * - ``i_det``
     - in
     - 32
     - Detector discriminator pulses, asynchronous, active high (section 8.4)
   * - ``i_trigger``
     - in
     - 1
     - External start trigger, asynchronous, rising edge
   * - ``o_dac_valid``
     - out
     - 12
     - Beat valid per DAC stream
   * - ``i_dac_ready``
     - in
     - 12
     - Beat ready per DAC stream
   * - ``o_dac_data``
     - out
     - 12 x 32
     - Beat data, channel ``2b`` in bits 15:0 and ``2b + 1`` in bits 31:16
   * - ``o_dac_pair``
     - out
     - 12 x 3
     - Channel-pair index ``b`` of the beat
   * - ``o_dac_update``
     - out
     - 1
     - Update strobe shared by all 12 DAC arrays, one cycle per frame
   * - ``o_ttl``
     - out
     - 64
     - Timed TTL outputs
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high level

2.2 Reset
---------

While ``i_rst_n`` is low no port accepts a transfer. ``o_s_awready``,
``o_s_wready``, ``o_s_arready``, ``o_s_bvalid``, ``o_s_rvalid``,
``o_m_arvalid``, ``o_dac_valid``, ``o_dac_update``, ``o_ttl`` and ``o_irq``
are low, and ``o_m_rready`` is low. All control state is reset, and the
block has one reset domain, so a reset always resets the whole block.
``i_rst_n`` is also the reset of both AXI interfaces. The host memory and its
interconnect must be reset with the block and must return no read data of a
burst issued before a reset, because the read master has no burst
outstanding after a reset and cannot take that data. Table
memories keep their contents across reset but are treated as unloaded: the
calibration-valid flag is cleared (section 7.4), and every table must be
loaded again before it is used. The timebase restarts at tick zero in the
first cycle after reset ends. A transfer offered in that first cycle is
accepted normally.

3 Frame schedule and electrode mapping
======================================

3.1 Timebase
------------

The timebase is a 64-bit tick counter that counts clock cycles from the end
of reset. Frame ``F`` starts at its sample point, tick ``16F``. The fan-out
cycle ``c0`` of frame ``F`` is tick ``16F + 1``. All timestamps in commands are
ticks.

Software can load the timebase while the sequencer is halted. A write of
``CTRL.TICK_LOAD`` while ``STATUS.HALTED`` is set loads bits 63:5 of
``TICK_LOAD_HI:TICK_LOAD_LO``, as they are when the write is performed, seven
cycles after the write. A register write is performed in the tick before its
write response is first offered. When the write is performed in tick ``X``,
the cycle that would have shown tick ``X + 7`` shows instead the tick whose
bits 63:5 are the loaded bits and whose bits 4:0 are those of ``X + 7``, and
the tick counts on from there. This cycle is the load cycle. Tick bits 4:0
never slip, so the frame phase and the parity of the frame number run on
through the load. ``TICK_LOAD`` is judged by ``STATUS.HALTED`` in the tick
in which the write is performed, and is ignored when the bit is clear then,
while ``RUN`` is judged by ``STATUS.HALTED`` in the tick in which it acts
(section 9.1). A write that sets both ``TICK_LOAD`` and ``RUN`` loads
the tick and ignores ``RUN``.

Every compare with the tick uses the tick shown in one cycle, as listed in
the table below, so a compare made in the load cycle or later uses the new
count. This holds whatever the queues hold. Lane commands queued, staged or
granted in their lanes, windows waiting to open, TTL events in their queues
and commands still in the sequencer's command buffers keep their timestamps
and due ticks and are compared with the new count from the load cycle on.
A lane command, window or TTL event already in its unit that the new count
has passed acts at its next compare, and the rest wait for the new count to
reach them. Each late check of the table below is made once, in the cycle
named there, so a load posts no ``LATE_CMD`` for a command that has left its
buffer and no ``LATE_TTL`` for an event checked before the load cycle. A
lane start that the new count makes late is a late start (section 8.1).

.. list-table:: Tick used by each compare
   :header-rows: 1
   :widths: 42 58

   * - Compare
     - Tick used
   * - Lane start or release at a sample point, and the late-start check
       (section 8.1)
     - The tick shown at that sample point
   * - Window open in frame ``F`` (section 8.4)
     - The tick shown at the sample point of ``F``, which is ``16F``
   * - TTL event applied (section 8.6)
     - The tick of each cycle, so the pin shows the level from the first
       cycle whose tick is at or after the due tick
   * - TTL late check (section 8.6)
     - The tick shown in cycle ``A + 5``, for an event queued in cycle ``A``
   * - Sequencer late check (section 6.1)
     - The tick in which the command leaves its buffer
   * - ``WAIT_TIME``
     - The tick of each cycle in which the wait is executed
   * - Cursor set by ``CTRL.RUN`` or by a wait that resolves
     - The tick shown 12 cycles after the sequencer starts (the tick after
       the ``CTRL.RUN`` write is performed) or after the wait resolves, which
       is the cursor itself
   * - Frame number of a fault record (section 10)
     - The tick in which the fault arbiter accepts the fault from its source
   * - ``TICK_LO`` read
     - The tick shown in the cycle after the read address is accepted

A ``CTRL.RUN`` can be performed between a load write and its load cycle.
The sequencer then starts at once, and its cursor is in the new count. A
``TICK_LO`` read whose address is accepted in tick ``X + 6`` or later shows
the new count, and so does the ``TICK_HI`` value latched by that read. An
earlier read shows the old count. For example, loading
``0x0000_0000_FFFF_FFE0`` and reading ``TICK_LO`` at least 32 cycles after
the load cycle latches a ``TICK_HI`` of 1.

A rule that counts ticks from an event counts cycles, and a load does not
change it. This applies to the staging time ``K`` (section 8.1), the issue
latency, the counting intervals of a window and the rule that it opens only
at a sample point after the cycle in which it left the sequencer (section
8.4), the 46 ticks from a lane start to its strobe and the frame schedule of
section 3.3.

For example, when the load cycle shows ``0x1000_000E`` (loaded bits
``0x1000_0000``, counted bits 4:0 of ``0x0E``), the next sample point shows
``0x1000_0010``. A lane whose ``LANE_START`` is stamped ``0x1000_0010`` or
earlier, and which is staged and granted, starts at that sample point, and
it is a late start when it is stamped ``0x1000_0000`` or earlier. A TTL
event already queued and due at ``0x1000_000F`` sets its pin in the
cycle after the load cycle.

3.2 Mapping
-----------

Electrode ``e`` (0 to 191) is channel ``c = e / 12`` of DAC stream
``t = e % 12``. Each beat carries two channels, so beat ``b`` (0 to 7) of
stream ``t`` carries electrodes ``24b + t`` (bits 15:0) and ``24b + 12 + t``
(bits 31:16), and ``o_dac_pair`` is ``b``. Electrode ``e`` is evaluated by Horner
pipeline ``p = e % 16`` in slot ``s = e / 16``.

3.3 DAC frames
--------------

The fixed latencies of a frame are listed below. They hold for every frame
regardless of lane activity.

.. list-table:: Frame latencies
   :header-rows: 1

   * - Event
     - Tick
   * - Sample point of frame F (lane starts decided)
     - ``16F``
   * - Fan-out cycle ``c0``
     - ``16F + 1``
   * - Earliest beat of frame F
     - ``16F + 31`` (one cycle after the strobe of frame F - 1)
   * - Last cycle in which a beat of frame F is accepted
     - ``16F + 45``
   * - Update strobe of frame F
     - ``16F + 46``

Every stream delivers exactly the 8 beats of a frame between the strobe of
the previous frame and the strobe of its own frame, in pair order 0 to 7, so
all 192 codes applied by one strobe belong to one frame. Beats are offered
as soon as their codes are ready, normally from ``16F + 31`` to ``16F + 40``,
which leaves five cycles of backpressure that a stream can absorb. A beat
that has been offered stays valid with unchanged data and pair index until
it is accepted. A DAC array loads each accepted beat into the input registers
named by ``o_dac_pair`` and transfers all 16 input registers to its outputs
on ``o_dac_update``. When a strobe is withheld (section 11), the next frame
sent starts again at pair 0 on every stream, after the beat left offered
from the dropped frame, if any, has been accepted.

No beat and no strobe is sent until the calibration-valid flag is set
(section 7.4). From the first frame whose fan-out cycle follows that, a frame
is sent every 16 cycles. An electrode that no lane evaluates is sent with its
last code (section 4.5).

3.4 Lane start latency
----------------------

A lane that starts at the sample point of frame ``F`` evaluates its start
position in frame ``F``, so its codes are first applied by the update strobe
of frame ``F`` (section 3.3).

4 Number formats and arithmetic
===============================

4.1 Formats
-----------

Formats that the model must reproduce are listed below. Signed values are
two's complement. ``>>>`` is an arithmetic shift right (floor), and every
truncation named in this section is a floor.

.. list-table:: Formats
   :header-rows: 1

   * - Quantity
     - Format
   * - Position, grid origin, pitch, grid length, endpoint, zone limits
       ``x_lo``, ``x_hi``
     - Q16.48 signed, 64 bits, micrometers
   * - Forward differences ``d1``, ``d2``, ``d3``
     - Q16.48 signed per frame (squared, cubed), 64 bits
   * - Velocity ``v`` and zone velocity limit ``v_max``
     - Q16.48 signed per frame, 64 bits
   * - Reciprocal pitch ``recip``
     - 32-bit unsigned, top bit set, with a 7-bit shift ``sh``
   * - Knot index ``k``, fraction ``u``
     - 10-bit unsigned, 20-bit unsigned (Q0.20)
   * - Coefficients ``a``, ``b``, ``c``, ``d``
     - 24-bit signed, Q16.8 code units
   * - Horner value ``h``
     - signed, 12 fraction bits (Q.12 code units)
   * - FIR taps ``f0``, ``f1``, ``f2``
     - 21-bit signed, Q6.15
   * - Gain
     - 16-bit unsigned, Q1.15
   * - Offset, window limits, safe code, DAC code
     - 16-bit signed code units
   * - Step limit
     - 12-bit unsigned code units per frame
   * - SPRT weights ``W1``, ``W0``
     - 16-bit unsigned log units
   * - SPRT thresholds ``A``, ``B`` and LLR
     - 24-bit signed log units
   * - Timestamps
     - 64-bit unsigned ticks

4.2 Trajectory
--------------

A trajectory is a start position, an endpoint and a list of segments, each
with differences ``d1``, ``d2``, ``d3`` and a step count ``n`` of at least 1.
Segments are stored at a fine time step. A lane plays a trajectory at a rate
of ``r`` fine steps per frame, ``r`` from 1 to 64, which the lane command
gives (section 6.3). A fine step computes, in this order and with 64-bit
wrap-around adds::

    x  = x + d1
    d1 = d1 + d2
    d2 = d2 + d3

A segment loads its three differences into ``d1``, ``d2`` and ``d3`` before its
first step and takes ``n`` steps. A lane that starts at frame ``F0`` has
position ``x = start`` in ``F0``, and each frame advances it by a jump of ``k``
fine steps, ``k = r`` except as given below. Within one segment a jump of
``k`` is computed as::

    x  = x  + k*d1 + C(k,2)*d2 + C(k,3)*d3
    d1 = d1 + k*d2 + C(k,2)*d3
    d2 = d2 + k*d3

with ``C(k,2) = k(k-1)/2``, ``C(k,3) = k(k-1)(k-2)/6`` and every product and
sum taken modulo 2^64. This equals ``k`` fine steps bit for bit, so the
position of frame ``F0 + m`` is the fine-step position after the steps of the
first ``m`` frames, and the endpoint is exact at every rate.

The steps of one frame are taken as follows, starting from the lane's
segment and its steps left.

1. A segment with no steps left that is not the last is left by loading the
   next segment. This is not a crossing.
2. The frame takes ``a = min(r, steps left)`` steps in the segment.
3. When the segment ends with fewer than ``r`` steps taken, the trajectory
   is complete if it was the last segment. Otherwise the frame crosses into
   the next segment (its one crossing), loads it and takes
   ``b = min(r - a, n)`` steps there.
4. A frame never leaves a second segment. When it reaches the end of the
   segment it crossed into with steps of ``r`` still untaken, it stops there.

The frame's jump is ``k = a + b``. A segment that ends exactly at the end of a
frame is therefore left at the start of the next frame by rule 1, which then
plays its whole rate in the following segment and may cross once more.

Every segment but a trajectory's last must have ``n >= r``. Then a frame
crosses at most one boundary and every frame but the last takes exactly
``r`` steps. The last frame takes the steps that are left, so a trajectory of
``T`` fine steps has ``S = ceil(T / r)`` frames that take steps. A frame that
takes fewer than ``r`` steps and does not complete the trajectory is a short
frame. Short frames occur only when a segment other than the last is shorter
than ``r``. A frame also never crosses into a segment the lane has not yet
read. A lane reads the segments its first two frames need while the
primitive is staged, and after that one segment per frame, at most two ahead
of the segment in use. A frame whose crossing would need a segment beyond
these stops at the end of its current segment as in rule 4, so that short
segments in consecutive frames are played one per frame. Positions stay
exact and the endpoint is still reached, later, and ``S`` counts the frames
actually taken. The lane posts ``SHORT_SEGMENT``
(section 10) once per primitive, in the fan-out cycle of the first short
frame that becomes the lane's current frame. A frame in which an abort takes
effect takes no steps, and a short frame computed ahead that never plays (the
candidate of an arm that is not taken, or a frame at or after an abort)
posts nothing.

The segments that a jump at ``r > 1`` may enter are counted by an
allowance ``A``. Staging reads the segments that the first two jumps need,
at least two, and the first jump may enter any of them. The go then sets
``A`` to the staged segments beyond the one in use, and every later jump
that enters ``p`` segments (the load of rule 1 and the crossing together)
sets it to ``min(2, A - p + 1)``. A jump never enters more than ``A``
segments, so the frames a lane takes do not depend on when its segment
reads are served. For example, segments of 11, 23, 2, 1, 2, 3 and 28 steps
played at ``r = 33`` give frames that reach steps 33, 36, 37, 39, 42 and 70.
Staging reads the first three segments, ``A`` is 1 at every later plan, and
each short segment after the third takes a frame of its own.

The allowance is safe because each segment it counts is in the lane's
buffer by the time the frame is planned. The segment port of a bank
serves the lanes' reads in round-robin order ahead of every staging read,
and no table write goes to a bank that a lane reads (section 7.4). A lane's
read is therefore granted at most 7 cycles after it is requested, whatever
the other lanes and the stagings request. This bound is proved formally
(Boracay-ISS Formal Proofs, section 4.8). The reads of a frame ``F`` take
place at the ticks given in the table below.

.. list-table:: Segment reads of a lane at r > 1 in frame F
   :header-rows: 1
   :widths: 18 82

   * - Tick
     - Event
   * - ``16F + 1``
     - The frame is planned with the allowance ``A`` and the ``C`` segments
       in the buffer
   * - ``16F + 2``
     - The jump starts and takes ``p`` segments from the buffer. The
       allowance becomes ``min(2, A - p + 1)``. A lane that has room in its
       buffer, has a segment left to read and no read granted since tick
       ``16F`` requests one
   * - ``16F + 3``
     - The request reaches the segment port
   * - ``16F + 10``
     - Latest grant, after 7 cycles of waiting
   * - ``16F + 11``
     - Latest read into the buffer
   * - ``16F + 17``
     - Frame ``F + 1`` is planned

At every plan, ``C`` is at least ``A``, unless every segment still to be
played is already in the buffer. This holds at the first plan, because the
go sets the buffer and the allowance together, and it carries over from each
plan to the next. After the jump the buffer keeps ``C - p`` segments and
those read at ticks ``16F + 1`` and ``16F + 2``. Since ``C`` is at least
``A``, one more segment is needed only when ``C`` equals ``A``, ``A - p`` is
at most one, no segment was read at those two ticks and a segment is left to
read. The buffer then keeps at most one segment, so it has room. No read was
granted at tick ``16F`` or ``16F + 1``, because it would have been read at
one of those two ticks. A lane holds back a second read in a frame only
after such a grant, so either a read is pending or the lane requests one at
tick ``16F + 2``. Either request reaches the port by tick ``16F + 3`` and is
read into the buffer by tick ``16F + 11``, six ticks before the plan of
frame ``F + 1``. A wait of up to 12 cycles would still be in time.

When the last step of the last segment has been taken, the position must
equal the endpoint bit for bit. A mismatch raises ``ENDPOINT`` (section 10).
The position is never corrected. The velocity of frame ``F`` is
``x(F + 1) - x(F)``, the position change to the next frame, and zero for a lane
that is not moving, from its endpoint frame on, and in the frame in which an
abort takes effect. At ``r = 1`` it is the ``d1`` that will be added to reach
the next frame. A segment may change the sign of ``d1``, so a trajectory may
reverse inside a segment and inside a frame.

With ``S`` frames that take steps, frames ``F0`` to ``F0 + S`` are the
trajectory frames, frame ``F0 + S`` is the endpoint frame, and ``F0 + S + 1``
and ``F0 + S + 2`` are the two settle frames, which evaluate the lane's
electrodes twice more at the endpoint. The second of them is the last settle
frame, and "the settle frame" of a rule means it. From ``F0 + S + 3`` the lane
evaluates nothing until its next start, which can take effect at that sample
point at the earliest. Two settle frames are needed because the three-tap
pre-emphasis of section 4.5 reaches its resting code only when both previous
Horner values of an electrode equal its endpoint value.

A table written with 16 fine steps per nominal frame plays at its nominal
speed at ``r = 16``, and from 1/16 to 4 times that speed in steps of 1/16.
Codes depend on the position only, so a faster playback moves codes further
per frame. The step limit clamps them as section 4.5 gives, and the
line-filter bound of section 4.6 holds while codes move within the swing it
assumes.

4.3 Locate
----------

A primitive's grid has origin ``x0``, pitch ``P``, segment count ``N`` (1 to
1,023), grid length ``L = N * P``, reciprocal ``recip`` and shift ``sh``. The
table generator sets ``recip = floor(2^sh / P)`` with ``sh`` chosen so that
``2^31 <= recip < 2^32``, treating ``P`` as an integer. The position ``x`` is
located as follows, with exact integer arithmetic on the full widths::

    dx = x - x0                                   (65-bit signed)
    if dx < 0:        k = 0, u = 0, outside
    elif dx > L:      k = N, u = 0, outside
    else:
        t  = dx * recip                           (96-bit product)
        q  = t >> sh                              (estimate, never above)
        f  = ((t + 2^(sh - 21)) >> (sh - 20)) - q * 2^20
        if dx >= (q + 1) * P:   k = q + 1, u = 0
        else:                   k = q,     u = min(f, 2^20 - 1)
        if k >= N:              k = N,     u = 0

Because ``recip`` is rounded down and ``N < 2^10``, the estimate ``q`` is never
above the true index and at most one below it, and after a correction the
true fraction is below ``2^-21``, so ``u = 0`` is its nearest value. A position
exactly on knot ``k`` gives ``k`` and ``u = 0``. One ulp below it gives ``k - 1``
and ``u`` at its largest value, never a wrap to zero. A position equal to
``x0 + L`` gives ``k = N``, ``u = 0``, which reads the end-knot row. An outside
position is clamped as shown and raises ``OUTSIDE_GRID`` once per primitive
start.

4.4 Horner
----------

The row of electrode ``e`` (pipeline ``p``, slot ``s``) owned by a lane whose
primitive has window start ``w`` is::

    rank = s - ((w + 15 - p) >> 4)
    row  = row_base[p] + rank * (N + 1) + k

Each pipeline evaluates the row's coefficients with 12 guard bits::

    t3 = (d * u) >>> 16
    t2 = ((t3 + (c << 4)) * u) >>> 20
    t1 = ((t2 + (b << 4)) * u) >>> 20
    h  = t1 + (a << 4)

4.5 Post-processing
-------------------

Calibration is taken from the bank given in section 7.4. An electrode is
post-processed in a frame when it is evaluated from a Horner result or when
it rests (below). Its planned value ``h`` is first compensated for the
crosstalk of its neighbors, and the pre-emphasis, gain, offset and clamps
then run on the compensated value ``w``.

The compensation applies a sparse matrix ``I + C``, which software computes
and loads with the calibration. Electrode ``i`` has four coupling terms
``t``, each an offset ``d_t`` and a coefficient ``c_t`` with 17 fraction bits
(section 5.5). Every product and sum is exact, and the one shift is a floor::

    S = sum of c_t * n(i + d_t) over the terms with 0 <= i + d_t <= 191
    w = h + (S >>> 17)

``h``, ``w`` and the neighbor values ``n`` are in the Horner format, with 12
guard bits below the code LSB, and ``w`` has one integer bit more than
``h``. Two terms that name the same neighbor both apply, and a term that names
an electrode outside 0 to 191 adds nothing. With every coefficient zero,
``w = h``. The terms are taken from the bank of the electrode's record, which
is its lane's latched bank when it is evaluated and bank ``P`` when it rests.

A neighbor value is always in planned units, so it does not jump when the
neighbor changes between moving, resting and holding. Each electrode keeps its
last Horner value ``hl``, written whenever it is evaluated from a Horner
result. The neighbor value of electrode ``j`` in frame ``F`` is given in the
table below.

.. list-table:: Neighbor values
   :header-rows: 1

   * - Electrode ``j`` in frame ``F``
     - ``n(j)``
   * - Evaluated from a Horner result
     - ``h`` of ``j`` in frame ``F``
   * - Not evaluated (resting, holding or unowned), history depth 1 or 2
     - ``hl`` of ``j``
   * - History depth 0 (after reset, and after an abort until it is next evaluated)
     - Its rest value from bank ``P``, shifted left by 12
   * - Outside 0 to 191
     - No term

Each electrode keeps its two previous compensated values ``wp1`` (the
latest) and ``wp2``, and a history depth ``n`` of 0, 1 or 2 that counts how
many of them are present. A missing value is replaced by the oldest one
present, and by ``w`` itself at depth 0. Every product and sum below is
exact, so the single shift is the only truncation before the gain::

    if n == 0:  wp1 = w,   wp2 = w
    if n == 1:  wp2 = wp1
    y  = (f0 * w + f1 * wp1 + f2 * wp2) >>> 15
    z  = ((gain * y) >>> 15) + (offset << 12)
    r  = (z + 2048) >>> 12                        (round half up)
    c1 = min(max(r, min_code), max_code)          (window clamp if c1 != r)
    c2 = min(max(c1, last - step), last + step)   (step clamp if c2 != c1)
    code = c2, last = c2, wp2 = wp1, wp1 = w, n = min(n + 1, 2)

The stored taps must sum to exactly one in their format,
``f0 + f1 + f2 = 2^15``, so that a constant ``w`` gives a constant ``y = w`` at
every depth. The block does not check the sum. Codes from taps with another
sum are still computed exactly as given above, but the waveform bound of
section 4.6 holds only for taps that sum to one. With ``f2 = 0`` every code is
the code of a two-tap filter ``f0 * w + f1 * wp1``.

An electrode rests in frame ``F`` when the lane that owns it does not
evaluate it in ``F`` (for example a lane in HOLD after its settle frames),
no abort ramp is in progress, its history depth is 1 or 2, and at least one
of its four coefficients in bank ``P`` is not zero. A resting electrode is
post-processed as given above with ``h = hl`` and every field of its
calibration from bank ``P``. Its history and depth advance with ``w`` and its
clamps are recorded, but ``hl`` is not written. It takes no Horner slot, no
table read and no bank reference, so a bank swap proceeds as for a lane that
holds (section 7.4), and a resting electrode uses the new bank ``P`` from the
first frame whose fan-out cycle follows the swap. While its coupled neighbors
are still, its code stays the same.

Any other electrode that is not evaluated in a frame is sent with ``last``
and keeps its history, depth and ``hl``. This covers an owned electrode whose
coefficients in bank ``P`` are all zero, which holds exactly as in release
1.2, and every unowned electrode. Unowned electrodes are never compensated,
so the trap value at an unowned electrode moves with its evaluated
neighbors. The history belongs to the electrode, not to a lane, so when the
owning lane or its bank changes between frames, as at a split or a merge, the
taps and terms of the new bank are applied to the values already held and
nothing jumps. After an abort every depth is 0. ``last`` is reset to zero and
every depth is 0 after reset, so an electrode holds code zero until it is
evaluated or ramped by an abort, and its neighbors see its rest value. The
compensation next to such an electrode is exact only once it has been
evaluated or ramped. Should ``last`` lie outside the window after a
calibration change, the step limit wins and the code moves toward the window
by at most ``step`` per frame.

Every clamp of a post-processed code is recorded as given in section 10.1.
A compensation term can cause a clamp that the planned value alone would not.

4.6 Accuracy budget
-------------------

The double-precision reference evaluates the stored spline, that is the
Q16.8 coefficients of the row, at the exact position
``t = (x - x0) / P - k``, where ``k`` is the segment that contains ``x``. It
applies the compensation of section 4.5 to these exact values, with neighbor
values from its own exact ``hl``, the stored rest values and the stored
coefficients, then the history rule and the stored taps, gain and offset, all
in double precision. The reference is not rounded, and each code is
compared with it. Every evaluated code that is not clamped must lie within
1 LSB of the reference, and at least 99.5% of these codes must equal the
reference rounded half up.

The error before rounding has the two terms given in the table below, with
the swing per segment ``s = |b| + 2|c| + 3|d|`` in codes and the tap sum
``F = (|f0| + |f1| + |f2|) / 2^15``. For the taps of two poles (section 5.5)
``F`` is ``(1 + p1)(1 + p2) / ((1 - p1)(1 - p2))``, which is 9 with both
poles at 0.5.

.. list-table:: Error before rounding
   :header-rows: 1

   * - Term
     - Bound in codes
     - Cause
   * - Fraction
     - ``F * gain * s * 2^-20``
     - Error of ``u``
   * - Truncation
     - ``(3 * F * gain + gain + 1) * 2^-12``
     - Three Horner shifts, the tap shift and the gain shift

Rounding ``u`` to nearest leaves at most ``2^-21``, and the reciprocal,
rounded down, adds less than ``N * 2^-31``. In the last ``2^-21`` of a
segment ``u`` is held at ``2^20 - 1`` (section 4.3), up to ``2^-20`` below
the exact fraction. The error of ``u`` is therefore below ``2^-20``, and it
comes close to that bound at the end of a segment. Each Horner shift lowers
``h`` by less than ``2^-12``, and the earlier two are scaled by ``u`` before
the next, so ``h`` is low by less than ``3 * 2^-12``.

With both poles at 0.5, a gain of at most 1 and ``s`` up to 1,024 codes, the
fraction term is below 0.0088 codes and the truncation term below 0.0071,
so every code lies within 0.516 LSB of the reference. A code differs from
the reference rounded half up only when the reference lies closer to a
rounding boundary than the error, so the share that differs is close to the
mean error. That mean is about 0.0008 codes at ``s = 1,024``, so about
0.08% of the codes differ, and the accuracy target holds for swings up to
1,024 codes per segment. A shortfall is corrected with a finer ``u`` in the
locator and the Horner pipelines, never with a smaller swing.

The taps cancel a board line filter with two real poles per electrode::

    H(z) = (1 - p1)(1 - p2) / ((1 - p1 z^-1)(1 - p2 z^-1))

Here ``p1`` and ``p2`` lie in ``[0, 1)``, and the taps are given in
section 5.5. The codes of every electrode, passed through ``H`` with the
poles that its taps were computed from, must give the planned voltage
``gain * h + offset`` within 0.55 LSB in every frame, where ``h`` is the
unrounded spline at the exact position without pre-emphasis. The terms of
this bound for poles up to 0.5 and a gain of at most 1 are listed in the
table below.

.. list-table:: Line filter error
   :header-rows: 1

   * - Term
     - Bound in LSB
     - Cause
   * - Rounding
     - 0.5
     - Rounding to 16 bits
   * - Arithmetic
     - 0.016
     - Error before rounding, from the table above
   * - Coefficients
     - 0.008
     - Q16.8 coefficients against the unrounded spline
   * - Taps
     - ``2^-15 * gain * dh``
     - Rounding of ``f0`` and ``f2``, with ``dh`` the largest change of
       ``h`` from one frame to the next

The impulse response of ``H`` is positive and sums to one, so ``H`` passes
an error with a gain of at most 1. The stored ``f0`` and ``f2`` are each
within ``2^-16`` of their exact values, and ``f1`` completes the sum to one,
so the stored taps cancel ``H`` except for a filter of zero gain at DC. The
bound holds while ``gain * h`` changes by at most 850 codes from one frame
to the next, at every rate. A primitive played at ``r`` fine steps per frame
changes ``h`` about ``r`` times as much per frame as at one step, so a table
meant for fast playback keeps its swing within this limit at its highest
rate. The fraction and truncation terms above do not depend on the rate,
because a code depends on the position only. It holds only for taps that sum to one, because every
``2^-15`` of excess moves a resting electrode at code 30,000 by 0.92 LSB.

A clamped code, and a code at history depth 0 or 1, enter ``H`` as a step
that the taps have not shaped. Their electrode is not compared in the frame
of such a code and in the 27 frames after it, 28 frames in all. In the
first frame compared, less than ``2^-25`` of the step is still missing from
the output of a double pole at 0.5, and less for any other pair of poles up
to 0.5. That is 0.002 LSB of a full-scale step.

The compensation multiplies the error of the values it mixes by at most
``1 + sum |c_t|`` and adds less than ``2^-12`` codes for its floor shift,
and a resting electrode carries the errors of its moving neighbors. With the
coupling that the tests use (every ``|c|`` up to 0.05 and every
``sum |c_t|`` up to 0.2) both terms of the first table grow by at most a
factor of 1.2, and the accuracy targets hold for the same swings.

The line filters couple through the board and the trap. The testbench
models this as the matrix ``M = (I + C)^-1`` of the terms in play, applied to
the filtered codes in planned units. For electrode ``j`` with gain ``g_j``
and offset ``o_j`` and filtered code ``l_j``, the trap value in planned units
is ``v_i = sum_j M_ij (l_j - o_j) / g_j``. In every frame in which all 192
electrodes are owned, evaluated or resting, ``g_i * v_i + o_i`` must equal
the planned ``g_i * h_i + o_i`` within ``0.55 * g_i * sum_j |M_ij| / g_j``
LSB, where ``h`` is the unrounded spline at the exact position. For equal
gains this is at most ``0.55 / (1 - max sum |c_t|)``, 0.69 LSB at row sums of
0.2. An electrode is not compared in a frame in which the line-filter rule
above skips any electrode ``j`` with ``|M_ij| > 10^-9``. In frames with an
unowned electrode the bound does not apply, because unowned electrodes are
not compensated.

5 Tables
========

5.1 Banks and words
-------------------

Every table is written by the DMA one 256-bit word per beat. Coefficients,
trajectory segments, primitive descriptors and calibration are double-banked
under the bank pointer ``P``. The instruction memory has one bank. A beat
always fills whole memory words. Unused bits must be written as zero. The
table codes and word addresses are listed below.

.. list-table:: Tables
   :header-rows: 1

   * - Code
     - Table
     - Words
     - Word address
   * - 0
     - Instructions
     - 8,192
     - ``pc / 2``, instruction ``pc`` even in bits 127:0
   * - 1
     - Coefficients
     - 16 x 512 per bank
     - ``p * 512 + row / 2``, even row in bits 95:0, odd in 191:96
   * - 2
     - Trajectory segments
     - 1,024 per bank
     - segment index
   * - 3
     - Primitive descriptors
     - 1,024 per bank
     - ``desc * 4 + w`` for word ``w`` (0 to 3)
   * - 4
     - Calibration
     - 192 per bank
     - electrode ``e``, in bits 155:0

5.2 Coefficient row
-------------------

A row is 96 bits: ``a`` in bits 23:0, ``b`` in 47:24, ``c`` in 71:48 and ``d`` in
95:72. A primitive with ``N`` segments stores ``N + 1`` rows per electrode, the
rows of one electrode consecutive from its rank's base. Row ``N`` is the end
knot and holds the spline's value there in ``a``, with ``b``, ``c`` and ``d`` zero.

5.3 Trajectory segment
----------------------

.. list-table:: Segment word
   :header-rows: 1

   * - Bits
     - Field
   * - 63:0
     - ``d1``
   * - 127:64
     - ``d2``
   * - 191:128
     - ``d3``
   * - 223:192
     - Step count ``n`` in fine steps (section 4.2)
   * - 255:224
     - Reserved, zero

5.4 Primitive descriptor
------------------------

A descriptor is four words (1,024 bits). The fields are listed in the table
below, with bit positions over the whole descriptor.

.. list-table:: Descriptor
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - Kind: 0 linear, 1 approach, 2 junction pass, 3 exit, 4 split, 5 merge
   * - 15:8
     - Window start electrode ``win_lo``
   * - 23:16
     - Window end electrode ``win_hi`` (inclusive)
   * - 31:24
     - Junction set, one bit per junction
   * - 41:32
     - Segment count ``N`` of the grid
   * - 54:48
     - Reciprocal shift ``sh``
   * - 95:64
     - Reciprocal pitch ``recip``
   * - 191:128
     - Grid origin ``x0``
   * - 255:192
     - Pitch ``P``
   * - 319:256
     - Grid length ``L``
   * - 383:320
     - Trajectory start position
   * - 447:384
     - Trajectory endpoint
   * - 457:448
     - First segment index
   * - 473:464
     - Segment count of the trajectory
   * - 767:512
     - Row base of pipeline ``p`` in bits ``512 + 16p + 9 : 512 + 16p``
   * - 831:768
     - Split partner end position
   * - 839:832
     - Split partner part start electrode
   * - 847:840
     - Split partner part end electrode (inclusive)

All other bits are reserved and must be zero.

5.5 Calibration
---------------

.. list-table:: Calibration of one electrode
   :header-rows: 1

   * - Bits
     - Field
   * - 20:0
     - ``f0``
   * - 41:21
     - ``f1``
   * - 62:42
     - ``f2``
   * - 63
     - Zero
   * - 79:64
     - Gain
   * - 95:80
     - Offset
   * - 111:96
     - Window minimum code
   * - 127:112
     - Window maximum code
   * - 143:128
     - Safe code
   * - 155:144
     - Step limit
   * - 160:156, 181:177, 202:198, 223:219
     - Offset codes of terms 0 to 3
   * - 176:161, 197:182, 218:203, 239:224
     - Coefficients of terms 0 to 3
   * - 255:240
     - Rest value

The taps cancel a board line filter with two real poles ``p1`` and ``p2`` per
electrode when ``f0 = 1 / ((1 - p1)(1 - p2))``, ``f1 = -(p1 + p2) * f0`` and
``f2 = p1 * p2 * f0``. The format holds both poles up to 0.75 (``f0 = 16``,
``f1 = -24``, ``f2 = 9``). Taps rounded one by one need not sum to one, so
software rounds ``f0`` and ``f2`` and sets ``f1 = 2^15 - f0 - f2``. A single-pole
filter has ``p2 = 0`` and ``f2 = 0``.

Term ``t`` takes bits ``156 + 21t`` to ``176 + 21t``, its 5-bit offset code
in the low bits and its coefficient above. Offset code ``k`` names offset
``d = k + 1`` for ``k`` of 0 to 15 and ``d = k - 32`` for ``k`` of 16 to 31,
so every code is legal and codes 0 to 15 name the neighbors above. The
coefficient is 16-bit two's complement with 17 fraction bits, from -0.25 to
just under 0.25. Offsets up to 16 reach the adjacent channels of the same DAC
array, 12 electrodes away. The rest value is a 16-bit two's complement
planned value in whole codes, which software sets to the value that the
electrode's safe code stands for, ``(safe - offset) / gain`` rounded. A
calibration word of release 1.2 has zero in bits 255:156, so it loads with no
coupling and a rest value of zero, and gives the codes of release 1.2.

5.6 Instructions
----------------

An instruction is 128 bits. The fields are listed below, and section 6 gives
each instruction's use of them.

.. list-table:: Instruction fields
   :header-rows: 1

   * - Bits
     - Field
   * - 127:120
     - Opcode
   * - 119:112
     - ``a``
   * - 111:104
     - ``b``
   * - 103:96
     - ``c``
   * - 95:88
     - ``d``
   * - 87:80
     - ``e``
   * - 77:64
     - ``target`` (instruction index)
   * - 63:0
     - ``imm``

6 Sequencer
===========

6.1 Execution
-------------

Writing ``CTRL.RUN`` while the sequencer is halted starts the program at
``SEQ_START``, clears the four loop counters and the per-channel counts of
windows issued (section 6.2), and sets the cursor to the current tick plus
the issue latency of 12 ticks. The instruction at ``SEQ_START`` executes in
the fourth tick after the tick in which ``RUN`` acts (section 9.1).
Straight-line code executes one instruction per cycle. A taken ``JUMP``,
``LOOP`` or ``BRANCH`` costs exactly three cycles, because its target
executes in the third cycle after the one in which it executes or resolves.
A ``LOOP`` or ``BRANCH`` that is not taken costs one cycle. Lane commands,
readout windows and TTL events carry the cursor as their timestamp.

Each of the three kinds of command has its own command buffer in the
sequencer. The buffer is one FIFO of two entries, shared by every lane,
channel or TTL channel of its unit. A command leaves its buffer in issue
order, at the earliest in the cycle after it is issued, as soon as its own
lane, channel or TTL channel has room. The command at the head of a buffer
therefore holds up every later command of its kind, including those for
other targets. While a buffer holds two commands, the sequencer stalls on
the next command of that kind, and commands of the other kinds already
buffered keep leaving. The table below gives the commands that one target
can hold, and the command that stalls the sequencer when a program sends
commands of one kind to one idle target and nothing else.

.. list-table:: Command capacity
   :header-rows: 1

   * - Kind
     - Held by the target
     - Held by the buffer
     - Sequencer stalls on
   * - Lane commands
     - 3 per lane, one staged and two queued (section 8.1)
     - 2
     - The 6th
   * - Readout windows
     - 2 per channel, each until its result is posted, or after TIMEOUT
       until its ``READOUT_TIMEOUT`` is accepted (section 8.4)
     - 2
     - The 5th
   * - TTL events
     - 4 per TTL channel (section 8.6)
     - 2
     - The 7th

The stalled instruction issues in the cycle after the head of its buffer
leaves. A command is late when it leaves its buffer in a tick later than its
timestamp. It is still delivered, ``LATE_CMD`` is posted with the unit's
index and the late count is incremented. The count of a command that leaves
in tick ``L`` is included in every read of ``LATE_COUNT`` whose address is
accepted in tick ``L + 1`` or later. The command's late fault is owed from
tick ``L + 2`` up to the tick before the sequencer first offers it to the
fault arbiter, so the fault on offer is not owed. The sequencer stalls on a
command of a unit while that unit owes 248 or more late faults. Commands
issued before the stall can still turn late, so a unit can owe more than
248. A readout channel owes at most two ``READOUT_TIMEOUT`` faults, because a
window that ends TIMEOUT holds its place until its fault is accepted, and
the windows for that channel wait in the buffer meanwhile (section 8.4). A
command is checked when it leaves the buffer, not when it is issued, so a
command issued on time turns late when its target stays full past its
timestamp. The sequencer offers its faults to the fault arbiter one at a
time. A fault that halts it (``ILLEGAL_INSTR`` or ``RESULT_LOST``) goes
first, and owed ``LATE_CMD`` faults follow, lowest unit index first (lane 0,
window 1, TTL 2), so the faults of a higher unit wait while a lower unit
owes any.

A wait resolves in the cycle that the sequencer sees its condition, and sets
the cursor to that tick plus the issue latency. A wait until time
therefore resolves at its time, or at once when that time has passed. A
``WAIT_RESULT`` or ``BRANCH`` sees a decision in the tick after the one in
which it is broadcast, which is two ticks after the result is posted
(section 8.5), and resolves in that tick.

The trigger is synchronized like a detector input and must keep to the same
pulse and gap times (section 8.4), so that each rising edge is seen exactly
once. A rising edge first sampled high by the clock edge that ends tick
``n`` sets a pending flag in tick ``n + 3``, and a ``WAIT_TRIG`` that is
waiting resolves in that tick. Edges seen while the flag is set are merged
into it. One wait for the trigger consumes the flag, and only that wait or
a reset clears it, so a pending trigger survives ``CTRL.HALT``,
``CTRL.RUN`` and aborts.

Writing ``CTRL.HALT`` stops the sequencer after the instruction in progress.
An instruction that is blocked on a wait or a full command buffer is
abandoned. ``SEQ_PC`` shows the instruction being executed, or the next one
while none is. After every halt it shows the first instruction that did not
complete, which is one of the following:

* after ``CTRL.HALT``, the instruction that follows the last one completed,
  or the target of a taken jump,
* an instruction that was abandoned, or that was in execution when an abort
  took effect,
* the ``HALT`` or ``ABORT`` instruction itself,
* the faulting instruction after a halt on a fault (``RESULT_LOST``,
  ``ILLEGAL_INSTR``).

``STATUS.HALTED`` is set in the tick after the sequencer stops. That is the
second tick after a ``CTRL.HALT`` write is performed, and the tick after the
one in which a ``HALT`` or ``ABORT`` instruction executes or a fault halts
the sequencer. ``IRQ_STATUS.HALTED`` follows it (section 9.3).

A halt drops no command. Commands already issued stay in the command
buffers and in the queues of their units, leave the buffers as their
targets make room, and are checked for lateness when they leave. Only an
abort empties the buffers, and their commands are then dropped without a
late check (section 11). ``CTRL.RUN`` is ignored while the sequencer runs,
while an abort is active, and while a load into the instruction memory is
queued or in progress. LOOP on a counter that is already zero wraps it to
``2^32 - 1`` and jumps.

A load into the instruction memory holds off ``CTRL.RUN`` from its
``DMA_PUSH`` write until it leaves the descriptor queue, so a program never
starts while its words are still being written. Every ``CTRL`` write
performed after that ``DMA_PUSH`` write has its ``RUN`` ignored until then.
Let ``C`` be the tick in which the load leaves the queue. For a load that
completes, ``C`` is the tick of its completion, 5 cycles after its last read
beat is accepted (section 7.4), when every word is already in the memory. A
failed, refused or discarded load holds off ``RUN`` in the same way until it
leaves the queue. The ``CTRL`` write performed in tick ``C`` is the last whose
``RUN`` is ignored, and ``RUN`` in a write performed in tick ``C + 1`` or
later is accepted. Tick ``C + 1`` is also the first in which ``DMA_STATUS``
counts a completed load, and in which ``STATUS.DMA_BUSY`` is clear when the
load was the last descriptor. While several such loads are queued, ``RUN`` is
ignored until the last of them has left. The other bits of an ignored write
act as usual, and loads of the other tables and swaps never hold off
``RUN``.

6.2 Windows and results
-----------------------

The sequencer numbers the windows it issues on each channel, modulo 256.
The first window issued on a channel after reset is window 1, and every
later one is one above the window issued before it on that channel. Only
reset clears the numbers. They continue across ``CTRL.HALT``, ``CTRL.RUN``
and aborts, and a window that an abort drops from the window buffer keeps
the number it was given. A window is issued when its WINDOW instruction
executes, which can be well before it leaves the window buffer and opens. A
wait, branch or arm names a window by channel and by a back-reference
``back``: 0 is the latest window issued on the channel, 1 the one before it,
and so on. The named window number is ``latest - back`` modulo 256,
resolved when the instruction executes.

Each channel keeps four result entries, and a window takes its entry when it
leaves the window buffer (section 8.5). Windows leave the buffer in issue
order. A window keeps the entry until the window issued four after it on its
channel leaves the buffer and takes the entry in turn. Window numbers are
only ever compared for equality, so the rules below hold whatever the number
of windows issued, decided or dropped by aborts (section 11) between the
named window and the instruction that names it.

Let ``n`` be the number of windows issued on the channel since the last
``CTRL.RUN`` when the wait, branch or arm executes, counting those still in
the window buffer. The named window is lost at once when ``back >= 4``,
because the window issued four after it has taken its entry or will take it
when it leaves the buffer. It is also lost at once when ``back >= n``,
because it was never issued in this run, even when an earlier run issued a
window of that number. ``RESULT_LOST`` is then posted with the channel
whatever its result entry holds. The outcome for each back-reference is
listed below.

.. list-table:: Back-references
   :header-rows: 1

   * - ``back``
     - Windows issued on the channel since ``CTRL.RUN``
     - Outcome
   * - 0 to 3
     - More than ``back``
     - Window ``latest - back`` is named, and its decision is awaited
   * - 0 to 3
     - ``back`` or fewer
     - Lost, never issued in this run
   * - 4 to 255
     - Any
     - Lost, overwritten

A named window that is not lost at once is awaited in two steps. While it is
still in the window buffer, its entry is not read, whatever window that
entry holds. Once it has left the buffer, its entry holds it, first as
pending and then with its decision, and the wait, branch or arm acts on that
decision. When the window issued four after it leaves the buffer before the
decision has been acted on, the decision is lost and ``RESULT_LOST`` is
posted with the channel. A wait, branch or arm therefore acts on its own
window's decision or posts ``RESULT_LOST``, and never takes the decision of
another window, including one whose number is equal modulo 256.

When a wait or branch executes with ``back`` of 3 or less, the window issued
four after the named one has not been issued yet, and the sequencer issues
nothing while it waits. A wait or branch is therefore lost only when it
executes, for ``back >= 4`` or ``back >= n``, and otherwise ends with its
window's decision, unless a halt or an abort abandons it (section 6.1). An arm can be
held in the sequencer's lane buffer and in its lane long enough for later
windows to leave, so its loss can also be found later, by its lane
(section 8.3).

For example, after windows 1 to 5 have been issued on a channel since reset
and ``CTRL.RUN``, ``back = 4`` names window 1 and is lost even while window 5
is still in the window buffer and window 1's entry still shows its decision.
After one window, ``back = 200`` is lost, and so is ``back = 1``. When the
first run issues windows 1 and 2 on a channel and is halted while window 2
is still open, the first window of the next run on that channel is window 3.
In that run a WAIT_RESULT or BRANCH with ``back = 0`` names window 3 and
waits for its decision, the decision of window 2 is written only into entry
2, and ``back = 1`` is lost because one window has been issued in the run.
An arm on window 9 that stays in its lane's queue while the next 391 windows
of its channel are issued and decided is lost once the fourth of them
(window 13) has left the buffer, and is never taken for the 256th of them,
which is again window 9 and uses the same entry.

6.3 Instruction set
-------------------

The instruction set is listed below. Fields not named are ignored and should
be zero.

.. list-table:: Instructions
   :header-rows: 1
   :widths: 8 14 78

   * - Code
     - Name
     - Operation
   * - 0x00
     - NOP
     - None
   * - 0x01
     - DELAY
     - ``cursor += imm``
   * - 0x02
     - WAIT_TIME
     - Wait until ``tick >= imm``
   * - 0x03
     - WAIT_TRIG
     - Wait for a pending trigger and consume it
   * - 0x04
     - WAIT_RESULT
     - Wait until channel ``a[4:0]``'s window ``back = c`` has a decision
   * - 0x05
     - BRANCH
     - As WAIT_RESULT, then jump to ``target`` if bit ``result`` of ``d`` is set
   * - 0x06
     - JUMP
     - Jump to ``target``
   * - 0x07
     - LOOP_SET
     - Load loop counter ``a[1:0]`` with ``imm[31:0]``
   * - 0x08
     - LOOP
     - Decrement counter ``a[1:0]``, jump to ``target`` unless it reached zero
   * - 0x10
     - LANE_START
     - Start descriptor ``b`` on lane ``a[2:0]``
   * - 0x11
     - LANE_ARM
     - Arm lane ``a[2:0]`` with candidates ``b`` (BRIGHT) and ``c`` (DARK) on channel ``d[4:0]``, window ``back = e``
   * - 0x12
     - LANE_RELEASE
     - Release every resource of lane ``a[2:0]`` and make it idle
   * - 0x13
     - SPLIT
     - Play split descriptor ``b`` on lane ``a[2:0]`` with partner lane ``c[2:0]``
   * - 0x14
     - MERGE
     - Play merge descriptor ``b`` on survivor lane ``a[2:0]`` with donor lane ``c[2:0]``
   * - 0x18
     - WINDOW
     - Open the next window on channel ``a[4:0]`` for ``imm[15:0]`` frames (at least 1)
   * - 0x19
     - TTL
     - Set TTL channel ``a[5:0]`` to level ``b[0]``
   * - 0x1A
     - IRQ
     - Set ``IRQ_STATUS.SEQ``
   * - 0x1B
     - ABORT
     - Request an abort, then halt
   * - 0x1F
     - HALT
     - Halt

``LANE_START``, ``LANE_ARM``, ``SPLIT`` and ``MERGE`` carry the rate ``r`` of
section 4.2 as ``r - 1`` in ``imm[5:0]``, so every code is legal and a zero
field plays at one fine step per frame. ``LANE_ARM`` plays either candidate at
that rate. The other bits of ``imm`` are ignored by these instructions.

The result codes used by BRANCH masks and in result records are 2 BRIGHT,
3 DARK, 4 UNDECIDED, 5 TIMEOUT and 6 ABORTED. The opcodes 0x09, 0x0A and 0x1C
execute as the correction instructions of section 14.5. Every other opcode
not listed above posts ``ILLEGAL_INSTR`` with the low 8 bits of its index
and halts. A wait or branch that names a lost window (section 6.2) posts
``RESULT_LOST`` with the channel and halts the sequencer. An arm that names
a lost window is issued as usual, and its lane posts ``RESULT_LOST`` with
the channel and drops the arm (section 8.3).

7 Host memory and DMA
=====================

7.1 Descriptors
---------------

Software builds a DMA descriptor in ``DMA_ADDR_LO``, ``DMA_ADDR_HI``,
``DMA_LENGTH`` and ``DMA_DEST`` and pushes it with ``DMA_PUSH``. A push with
bit 0 clear is a load of ``DMA_LENGTH`` words from the host address (32-byte
aligned) into the table, bank and word address of ``DMA_DEST``. A push with
bit 0 set is a bank swap. The queue holds four descriptors, and a push to a
full queue is answered with SLVERR and dropped. Descriptors run in order.

The bank bit of ``DMA_DEST`` is ignored for the instruction memory. A load
with a table code of 5 to 7 is checked and run like a load of a banked
table, and counts as completed, but writes no word. A load of length 0
reads nothing and completes at once. No load is checked against the size
of its table. Words whose address lies past the end of the table are
dropped, and the word address counts modulo 8,192, so a load that passes
word 8,191 continues at word 0 of the same table and bank.

7.2 Read master
---------------

The read master issues INCR bursts of 32-byte beats (``arsize`` 5) of at most
16 beats that never cross a 4 KB boundary, keeps up to four bursts
outstanding, and uses ID 0, ``arcache`` 0 and ``arprot`` 0. It accepts
``rvalid`` in any cycle outside reset and writes each beat's word into its
table as it arrives. Read data is accepted only for bursts issued since the
last reset (section 2.2). An error response (SLVERR or DECERR) fails the
load, and no word after it is written. The data of bursts still outstanding
is taken and dropped, and ``DMA_ERROR`` is raised when the load ends after
that data (section 7.4), not at the error beat.

7.3 Checks at the head of the queue
-----------------------------------

A descriptor reaches the head of the queue in the tick after its
``DMA_PUSH`` write is performed (section 9.1), or in the tick after the
descriptor before it leaves the queue when that is later. A load is checked
in the tick in which it reaches the head. A load into the
playing bank ``P`` is refused with ``DMA_REFUSED``. A load into the instruction
memory while the sequencer is not halted is refused with ``DMA_REFUSED``.
``CTRL.RUN`` is ignored while such a load is queued (section 6.1). A load
into the fill bank while a lane still references that bank waits at
the head until the reference ends.

After a refused or failed load, the DMA discards every following load until
the next swap. That swap is cancelled with ``SWAP_CANCELLED`` and the bank
pointer is left unchanged, so a partly loaded bank never plays.
``DMA_STATUS.DISCARD`` shows this state. A discarded load reads nothing,
posts no fault and is not counted in ``DMA_STATUS``.

A refused load, a discarded load and a cancelled swap leave the queue in the
tick in which they reach the head. A refused load or a cancelled swap that
finds an earlier DMA fault still on offer waits at the head, and leaves in
the tick in which the fault arbiter accepts that fault.

7.4 Bank swap and calibration valid
-----------------------------------

Every word of a load passes a fixed pipeline of registers on its way to
its table memory, one at the DMA and at least one at its table, and is
written there at the earliest 3 and at most 4 cycles after its read beat
is accepted. A load of any table is complete 5 cycles after its last read
beat is accepted, once every stage of the pipeline is empty. Only then does it
leave the queue and count in ``DMA_STATUS``, so ``STATUS.DMA_BUSY`` falls and
``IRQ_STATUS.DMA_DONE`` is set only when every word of the queue's loads is in
its memory. A failed load ends in the same way, after the words taken before
the error. ``CTRL.RUN`` written after ``DMA_DONE`` of an instruction load
therefore runs the loaded program.

A swap at the head of the queue is applied at the first sample point at
which no lane references the fill bank and no table write is in flight,
after every earlier descriptor has completed. A swap that directly follows a
load is therefore applied at the earliest at a sample point 6 cycles after
the load's last read beat is accepted. A swap applied at sample point ``S``
leaves the queue in tick ``S + 1``, so tick ``S + 2`` is the first in which
``DMA_STATUS`` no longer counts it and in which ``STATUS.DMA_BUSY`` is clear
when it was the last descriptor. ``P`` then toggles, ``IRQ_STATUS.SWAP``
is set, and lanes that take a command afterwards use the new bank, while
lanes already playing finish on the old one.

A lane latches its bank when it takes a command (section 8.1), and
references that bank until the reference ends. The last tick of a reference
is given in the table below.

.. list-table:: End of a bank reference
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Last tick of the reference
   * - The lane's primitive ends its last settle frame ``F``, which is
       frame ``F0 + S + 2`` of section 4.2
     - ``16(F + 1)``, the sample point that ends the last settle frame
   * - The staged command is refused, disarmed (``ARM_NO_DECISION`` or
       ``RESULT_LOST``) or dropped with ``ACQUIRE_TIMEOUT``
     - The tick in which the lane drops it, which for ``ARM_NO_DECISION`` is
       the tick in which the decision is broadcast
   * - An abort takes effect at sample point ``16F`` (section 11)
     - ``16F``, for every lane, whether it plays, settles, stages or is armed

A swap that waits for a reference is applied at the first sample point at
or after the last tick of that reference. A swap that waits for a last
settle frame, for a command dropped in the tick of a sample point, or for
lanes frozen by an abort is therefore applied at that same sample point, and
no swap waits for a lane that will not play again. The first settle frame
ends no reference. For example, a lane that starts at frame ``F0`` with ``S``
steps references its bank through frame ``F0 + S + 2``, so a swap that waits
for it is applied at sample point ``16(F0 + S + 3)`` and not at
``16(F0 + S + 2)``.

A lane frozen by an abort computes no code from its bank after the abort
takes effect, because the ramp takes safe codes and step limits from ``P``.
Loads and swaps go on during an abort under the rules of this section. No
lane references a bank while the abort lasts, so a swap that is at the head
of the queue during the abort is applied at the first sample point at which
no write is in flight and every earlier descriptor has completed. Lanes that
take a command after ``CTRL.ABORT_CLEAR`` latch the bank that is ``P`` then.

Coefficients, segments, descriptors and calibration are all read from the
bank that the lane latched. Calibration is kept per electrode, and an
evaluated electrode takes it from the bank of the lane that owns the
electrode in that frame, so within one frame the electrodes of a lane on the
old bank and those of a lane on the new bank use different calibration, and
no frame of one lane mixes the two. A ramp frame (section 11) takes every
electrode's calibration from ``P`` as it is after the swaps of its sample
point.

A lane starts to reference only the playing bank, and table writes in flight
only go to the fill bank. The fill bank becomes playing only through a swap,
which waits until no write is in flight, so no lane ever reads a word that is
still on its way. A swap applied at sample point ``S`` reaches the lanes in
tick ``S + 2``. A lane that takes a command in tick ``S + 1`` or earlier
latches the bank that played before the swap, and a lane that takes one in
tick ``S + 2`` or later latches the new playing bank. A command that leaves
the sequencer at ``S`` for a lane with an empty queue and nothing staged is
taken in tick ``S + 1``, and so is a queued command whose predecessor starts
or takes effect at ``S``. Both are staged on the old bank, which is now the
fill bank, and the next load into that bank waits at the head of the queue
until their references end. A command that leaves the sequencer at
``S + 1`` is staged on the new bank.

A load that waits for a reference to end also waits until no code of the
lane's last frame is still being computed from that bank. It starts at the
earliest in the tick after the first sample point that is later than the
last tick of the reference. That is tick ``16(F + 2) + 1`` after a last
settle frame ``F``, which is ``16(F0 + S + 4) + 1`` for the lane of the
example above, and tick ``16(F + 1) + 1`` after an abort that takes effect at
``16F`` or after a command dropped in any tick of frame ``F``. A load that
has waited at the head of the queue for such a reference starts in exactly
that tick, and a load offers the address of its first burst on
``o_m_araddr`` with ``o_m_arvalid`` two ticks after the tick in which it
starts.

The codes of a frame read their calibration until 19 cycles after the
sample point that ends the frame, because the mixing and the pre-emphasis
follow the Horner evaluation. A lane's last frame on its bank therefore
reads calibration from that bank until 19 cycles after the sample point
that ends its reference, ``R``, whether the reference ends with a last
settle frame or an abort. A load that waited for the reference can write
that bank no earlier than the steps below allow.

.. list-table:: Earliest calibration write after a bank reference ends
   :header-rows: 1
   :widths: 60 20 20

   * - Event
     - Tick
     - Cycles after ``R``
   * - Sample point that ends the reference
     - ``R``
     - 0
   * - The waiting load starts
     - ``R + 17``
     - 17
   * - Last calibration read of the lane's last frame
     - ``R + 19``
     - 19
   * - First address offered
     - ``R + 19``
     - 19
   * - First read beat accepted, at the earliest in the tick after its
       address
     - ``R + 20``
     - 20
   * - First word written, at the earliest 3 cycles after its beat
     - ``R + 23``
     - 23

The margin from the last calibration read of the lane's last frame to the
first calibration write of the load into that bank is therefore at least 4
cycles. For a last settle frame ``F``, ``R`` is ``16(F + 1)``.

The calibration-valid flag (``STATUS.CAL_VALID``) is set by the first swap
whose new playing bank has received a calibration load since reset that
completed without an error. The length and first word of that load are not
checked, so software must load all 192 words of a bank before its swap. A
failed calibration load into a bank withdraws the earlier ones into that
bank.
Until it is set, no underrun is detected and an abort holds every code. Its
effect on the DAC streams is given in section 3.3.

8 Lanes, ownership and readout
==============================

8.1 Lane commands
-----------------

Each lane has a command queue of two entries. A lane takes the next command
from its queue when it has no command staged and no fault of its own waiting
to be posted, so it holds at most three commands, one staged and two queued.
A staged command leaves the lane when it starts, when it takes effect (a
release), and when it is refused or dropped. A command for a lane whose
queue is full waits in the sequencer's lane buffer and holds up the lane
commands behind it (section 6.1).

A lane that takes a command latches its bank (section 7.4), reads the
descriptor, stages the trajectory and the start location, and requests its
resource set. The command starts at the first sample point that is at or
after its timestamp, after staging and the grant, and after the lane's
previous primitive has ended its last settle frame. A previous primitive
whose last settle frame is ``G`` lets the command start at sample point
``16(G + 1)`` at the earliest, which is ``16(F0 + S + 3)`` for a primitive
that started at frame ``F0`` with ``S`` steps (section 4.2).

Commands of one lane are carried out in order. Let ``L`` be the tick in which
a command leaves the sequencer for a lane that has an empty queue and nothing
staged. The command is then ready to start at the first sample point ``S`` with
``S >= L + K``, so it starts at the first sample point that is at or after both
its timestamp and ``L + K``, once it is granted and the previous primitive has
ended its last settle frame. A command that leaves one tick later than ``S - K``
starts 16 ticks later at the earliest, because it misses the arbiter's
request snapshot in phase 2 of the frame before ``S``, or for a release the
lane's timestamp compare in phase 14. ``K`` is listed in the table below. For
a command that reads a descriptor it is 19 ticks plus the number of
descriptor words ``w`` read.

.. list-table:: Staging time of one lane
   :header-rows: 1

   * - Command
     - Descriptor words read ``w``
     - ``K`` (ticks)
   * - ``LANE_START``, ``MERGE``
     - 3
     - 22
   * - ``SPLIT``
     - 4
     - 23
   * - ``LANE_ARM``
     - 6 (two candidates)
     - 25
   * - ``LANE_RELEASE``
     - None
     - 6

A command played at ``r > 1`` stages the first jump of each candidate as
well (section 4.2), so its staging takes ``D`` ticks longer, with ``D`` = 64
for ``LANE_START``, ``SPLIT`` and ``MERGE`` and ``D`` = 96 for ``LANE_ARM``. Its
staging ends in tick ``E + 15 + D``, where ``E`` is the tick of its last
descriptor word, and it is ready to start at the first sample point ``S``
with ``S >= E + 17 + D``. Its ``K`` is therefore ``w + 19 + D`` (86 for
``LANE_START`` and ``MERGE``, 87 for ``SPLIT`` and 121 for ``LANE_ARM``). The
request reaches the arbiter as at ``r = 1``, so it can be granted, counted and
dropped from the same frame on, and only the start waits for the longer
staging. A candidate whose first or second segment is shorter than ``r``
(section 4.2) reads up to two more segments, and its start waits until that
staging has ended, which can be later than ``E + 15 + D``. At ``r = 1``
nothing changes, so a program that leaves the rate field zero starts every
command on the tick it started on before the rate was added.

For example, a ``LANE_START`` that directly follows a ``WAIT_TIME`` resolving
at tick ``W`` leaves the sequencer at ``W + 2`` with timestamp ``W + 12``, and
starts at the first sample point at or after ``W + 24``. It is a late start
(see below) unless that is also the first sample point at or after
``W + 12``. An arm also waits for its decision (section 8.3).

Every lane reads its descriptor words over one read port, which reads one
word per tick. A lane asks for the port in the tick after it takes a
command, or, when the trajectory or start location of a command it has just
dropped is still being staged, in the tick after that staging ends. The port
serves one lane at a time and reads all of its words before it serves the
next, in the order in which the lanes asked, the lower lane first among
lanes that asked in the same tick. The first word of a lane that asks in
tick ``Q`` is read in tick ``Q + 1`` when the port is free, and otherwise in
the tick after the last word of the lane served before it. A lane whose last
descriptor word is read in tick ``E`` is ready to start at the first sample
point ``S`` with ``S >= E + 17``. The segment reads of staging and the
location of the start position end within those 17 ticks whatever the other
lanes do, and table writes never go to a bank that a lane references
(section 7.4), so neither adds to the bound. A lane with an empty queue and
nothing staged takes a command that leaves the sequencer in tick ``L`` in
tick ``L + 1`` and asks in tick ``L + 2``, so a lane alone reads its last
word in tick ``L + 2 + w`` and ``K = w + 19``.

For ``n`` lanes that each have an empty queue and nothing staged, and whose
commands leave the sequencer in ticks ``L1 < L2 < ... < Ln`` with ``w1`` to
``wn`` descriptor words, the lanes are served in that order. Lane ``m``
reads its last word in tick ``Em``, with::

    E1 = L1 + 2 + w1
    Em = max(Lm + 2, E(m-1)) + wm

and is ready to start at the first sample point at or after ``Em + 17``,
or ``Em + 17 + D`` for a command played at ``r > 1``. The descriptor reads,
and so every ``Em``, do not depend on the rates. The sequencer's lane buffer lets at most one command leave per tick. For
example, eight ``LANE_START`` commands that leave in ticks ``L`` to ``L + 7``
read their last words in ticks ``L + 5``, ``L + 8``, and so on to
``L + 26``, and all eight are ready at the first sample point at or after
``L + 43``. Eight ``LANE_ARM`` commands that leave in the same ticks are
ready at the first sample point at or after ``L + 67``. To start eight
``LANE_START`` commands at sample point ``S``, a program stamps them for ``S``
and lets the first leave the sequencer by tick ``S - 43``.

A lane takes its next queued command in the tick after its staged command
leaves it. A queued command whose predecessor starts or takes effect at
sample point ``S`` is therefore taken in tick ``S + 1`` and asks for the port
in tick ``S + 2``, like a command that leaves the sequencer at ``S`` for a
lane with an empty queue, and the rules above hold for it with ``L = S``.

A lane that drops a command with a fault of its own (``ILLEGAL_LANE``,
``RESULT_LOST`` of an arm or ``ARM_NO_DECISION``) holds the fault from the
tick after the drop until lane control takes it, and takes no command
meanwhile. It takes its next command in the tick in which lane control first
offers that fault to the fault arbiter (section 10), which is two ticks after
the drop when no other lane control fault is waiting. A command dropped with
``ACQUIRE_TIMEOUT`` leaves no fault in its lane, and the next command is
taken in the tick after the drop.

A command for a lane that is a reserved split partner or merge donor
(section 8.3) is refused in the tick in which it is taken. It reads no
descriptor word and never asks for the port. Every other refusal (section
8.2, 8.3), and an arm found lost when its descriptor words have been read,
is made in tick ``E + 2``, where ``E`` is the tick of the command's last
descriptor word. Such a command has taken the port for all of its words, and
so delays the lanes served after it exactly as a command that goes on to
start. Its staging requests have been sent as well, and the next command of
the lane waits for them before it asks for the port. The trajectory is
staged first, and the start location is staged in tick ``E + 13`` (``E + 12``
for a ``SPLIT``, whose last word is its fourth) unless segment prefetches of
moving lanes or the lane's own playing primitive delay the staging reads.
After a refusal at ``E + 2`` with no other lane control fault waiting, the
next command is therefore taken in tick ``E + 4`` and asks in tick ``E + 14``
(``E + 13`` after a ``SPLIT``). When the refused command was played at
``r > 1`` its staging ends in tick ``E + 15 + D``, and the next command asks
in tick ``E + 16 + D``.

A ``LANE_START``, ``SPLIT`` or ``MERGE`` that starts at a sample point later
than the first sample point at or after its timestamp is a late start,
whatever held it back (staging, the grant, the previous primitive, or a
command ahead of it). The start is judged by the tick ``S`` shown at the
sample point at which it starts, so it is late when its timestamp is
``S - 16`` or earlier. A command that waits in its lane across a
``CTRL.TICK_LOAD`` is therefore late when the new count at its start is 16 or
more ticks past its timestamp (section 3.1). The start is still carried out.
Each late start increments ``LATE_START.COUNT`` (section 9.2), which
saturates at 65,535 and is cleared only by reset, and, while
``LATE_START_ENABLE.FAULT`` is set, posts ``LATE_START`` with the lane as its
index. The count of a late start at sample point ``S`` is included in every
read of ``LATE_START`` whose address is accepted at tick ``S + 1`` or later,
and in no read accepted earlier. Several lanes that start late at one sample
point are all counted at that sample point and each posts its own fault.
Lane control holds the next ``LATE_START`` apart in a register once it is
picked in the lane order below, which it does as soon as none is held or in
the tick in which it loads the held one to offer it (section 10). It keeps at
most three more ``LATE_START`` faults of a lane waiting behind the held one.
The fault of a late start that finds three of its lane waiting is dropped
there and counted in ``FAULT_INFO``, and the start is still counted in
``LATE_START.COUNT``. A late start never delays
the lane's next command. An arm (``LANE_ARM``) waits
for its decision by design and is never a late start, and ``LANE_RELEASE`` is
not a start. A start held back only by a previous primitive whose last
settle frame is ``G`` starts at ``16(G + 1)``, and it is late there when its
timestamp is ``16G`` or earlier. A command stamped for the sample point that
ends the first settle frame is therefore late by one frame.

The ``LATE_START`` faults of several lanes are posted in lane order, starting
at the lane after the one whose ``LATE_START`` was posted last (after reset,
as if lane 0 had posted last) and wrapping from lane 7 to lane 0. For
example, lanes 1, 3, 4 and 6 that start late at the first such sample point
after reset post in that order, and lanes 4 to 7 that start late at a later
sample point then post in the order 7, 4, 5, 6. Lane control offers the first of them to the fault
arbiter in tick ``S + 4`` for a start at sample point ``S``, and each next one
in the tick after the arbiter accepts the one before, so the ``m``-th is
offered in tick ``S + 3 + m`` when the arbiter accepts each at once and no
other lane control fault is waiting (section 10). The fault record carries
the frame of the tick in which the arbiter accepts it, which for a start at
``S = 16F`` is frame ``F``, the frame of the start, when it is accepted by
tick ``16F + 15``, and a later frame otherwise.

A lane may stage its next command while it plays. Its request is eligible,
and so can be granted, counted or dropped (section 8.2), only at a boundary
after which its previous primitive evaluates nothing. That is the sample
point ``16(G + 1)`` that ends the last settle frame ``G``, or a later one, so
the request is eligible in frame ``G`` and the frames after it, and in no
earlier frame of the primitive. New electrodes would otherwise be evaluated
with the old primitive's rows. Until then the request still takes part in
the age order and the wait-for relation.
``LANE_RELEASE`` is timestamped like a start and takes effect at the first
sample point at or after both its timestamp and ``L + K``, once the previous
primitive has ended its last settle frame. It needs no grant.

At a start, the lane's owned electrodes become the new window. Electrodes it
owned outside the new window are released at the same frame boundary and
hold their last codes. A lane state is shown in ``LANE_STATE``. It is IDLE,
HOLD, MOVE (linear), APPROACH, PASS, EXIT, SPLIT, MERGE or ABORT, with codes
0 to 8 in that order. A playing lane shows its primitive's state through
its endpoint frame and both settle frames, and HOLD from the frame after its
last settle frame.

8.2 Resource sets and the arbiter
---------------------------------

A lane's resource set is the electrodes of its window plus, for an approach,
the junction set of the descriptor. A junction pass is refused with
``ILLEGAL_LANE`` unless the lane owns every junction of its set from an
earlier approach. An exit is refused unless the lane's last primitive was a
pass. The junctions are released at the sample point that ends the exit's
last settle frame. An exit releases every junction that its lane owns.
``LANE_RELEASE`` releases every electrode and junction of a lane and makes
it IDLE. It is refused only for a reserved split partner or merge donor. A
command is also refused when its operation code is undefined, when a start
or arm names a split or merge descriptor, when a split or merge names a
descriptor of another kind, when a partner or donor is the lane itself, or
when a split's partner or a merge's donor is not free (section 8.3). A
refused command is dropped and the lane stays as it was.

Requests are granted only as a whole, at frame boundaries. The junctions of
an exit can be granted at the boundary where they are released. A split's
part passes to the partner at its boundary (section 8.3) and is granted to
no other lane there. Electrodes and junctions released by a start (including
those of an arm's candidate not taken) or by ``LANE_RELEASE`` can be granted
from the next boundary. Electrodes granted for a staged command are not
evaluated until that command starts. The age order puts a request that
started waiting in an earlier frame ahead of a younger one, and requests
that started in the same frame in lane order, lowest first. Lane ``i`` waits
for lane ``j`` when

* ``i`` requests a resource that ``j`` holds (a hold edge), or
* ``j``'s request is older and both name a free resource, unless ``j`` reaches
  ``i`` over hold edges (an age edge).

A request with no wait edges is granted. A resource that the requester holds
never blocks it, so two ions in a convoy never block each other. The
wait-for relation is evaluated every frame. A cycle in it raises ``DEADLOCK``
once, with the cycle's lanes as a bit mask in the index, and grants nothing
to those lanes. The fault is raised before the sample point that ends the
frame in which the cycle is first found. When the previous ``DEADLOCK`` of
the arbiter has not yet been posted, it is raised instead in the first later
frame in which the cycle still stands. A cycle whose lanes were all on a
cycle in the previous frame is not raised again. Each waiting request also
counts the frames in which it is eligible and has a wait edge. In such a
frame the count, including that frame, is compared with the value of
``ACQUIRE_TIMEOUT`` (section 9.2) left by the writes performed up to phase 9
of the frame. A request whose count is at or above that value is dropped
with ``ACQUIRE_TIMEOUT`` in phase 11 instead of being granted, so a limit
written below the count drops the request in its next counted frame. It is
dropped even while earlier ``ACQUIRE_TIMEOUT`` faults of its lane wait in
lane control (section 10). The
owner map stores one lane per electrode and junction, so each has at most
one owner in every frame.

A grant, a drop and its ``ACQUIRE_TIMEOUT`` apply only to a request that the
lane still stages when they land. A request that leaves its lane before
then (a disarm on a result other than BRIGHT or DARK, an abort or a release,
in any phase) is granted nothing and dropped by nothing, and posts no
``ACQUIRE_TIMEOUT``. The resources it asked for stay with their owners or
free, and can be granted from the next boundary. When a disarm and a drop
fall in the same tick, the disarm wins and the lane posts
``ARM_NO_DECISION`` only. A ``DEADLOCK`` is raised in phase 12, and only
when every lane of its cycle still stages its request in that tick. A
request dropped in phase 11 still counts, and one disarmed in phase 12 does
not. When a lane has left, neither its cycle nor any cycle joined to it
through shared lanes is raised, and their lanes are evaluated again at the
next snapshot. They count as on a cycle in that frame only where they did
in the frame before.

8.3 Arm, split and merge
------------------------

An armed lane stages both candidates and requests the union of their
resource sets. When the named window's decision is BRIGHT it starts
candidate ``b``, and when it is DARK candidate ``c``, at the first sample point
after both the decision and the grant. The start releases what only the
other candidate needed. Any other result disarms the lane, posts
``ARM_NO_DECISION``, and the lane keeps what it holds. The lane starts at
the earliest at the first sample point after the tick in which the decision
is broadcast (section 8.5). A decision broadcast in the last tick of a frame
therefore still starts the lane at the next sample point, and one broadcast
at a sample point starts it 16 ticks later.

The decision is lost when the arm names a lost window (section 6.2), or when
the window issued four after the named one on its channel leaves the window
buffer before the lane has taken the named window's decision. The sequencer
finds the first when it issues the arm and marks the lane command, so the
entry is not consulted for it. For the second, the arm follows every window
that leaves the window buffer, from its issue on, while it waits in the
sequencer's lane buffer, in its lane's queue and staged. A lane sees a window
leave the buffer two cycles after it leaves. Until the lane has seen the
named window leave, it does not read the named entry and waits, whatever
window the entry holds, so an entry left by an earlier run or by a window
with the same number is never taken for the named one.

The lane checks the arm for a loss once its descriptors have been read,
before it requests any resource, and again in every cycle while it waits for
the decision. It takes the decision at the earliest in the cycle after the
check. A lost decision raises ``RESULT_LOST`` with the channel as its index
and disarms the lane, which keeps what it holds and takes its next command.
``ARM_NO_DECISION`` is not posted for it. The fault is raised at that check,
even while the trajectory and start location are still being staged, and
does not wait for the arm's timestamp, a grant or the end of any window. An
arm that is refused at the check (section 8.2) raises ``ILLEGAL_LANE`` only.
An arm held in its lane's queue while four or more later windows of its
channel leave the buffer is therefore lost at its check, however many have
left.

A split names a partner lane and a merge names a donor lane. The lane
checks them in the tick after its last descriptor word is read (tick
``E + 1``, section 8.1). A split is refused with ``ILLEGAL_LANE`` unless its
partner is then IDLE, and a merge unless its donor is then in HOLD, in both
cases with an empty queue, nothing staged and no reservation by another
split or merge. Once the check has passed, every command that the partner
or donor takes from tick ``E + 2`` on is refused with ``ILLEGAL_LANE``, up to
and including the boundary at which the split or merge hands over the
electrodes. In the tick of a split's boundary the partner already counts as
in HOLD and no longer reserved for the check of another lane's split or
merge, although a command that the partner itself takes in that tick is
still refused.

The partner's boundary is the sample point ``16(G + 1)`` that ends the
split's last settle frame ``G``. Up to that boundary the split lane owns the
whole window, and it evaluates every electrode of it, the partner's part
included, at its own endpoint in the endpoint frame and in both settle
frames. There the partner takes the part of the window named in the
descriptor, with the descriptor's partner end position and zero velocity,
and enters HOLD. Until then the partner keeps its earlier position with zero
velocity. The survivor's request treats the donor's electrodes as its
own, and the donor's boundary is the one at which that request is granted.
There the grant moves the donor's electrodes and junctions to the survivor
and the donor becomes IDLE, and the survivor then plays the merge. A donor
whose own primitive is still in its endpoint frame or a settle frame is not
in HOLD (section 8.1), so a merge checked then is refused.

8.4 Readout windows and gating
------------------------------

A channel holds two windows. A window takes a place in its channel when it
leaves the sequencer, the first of the two places when that place is free
and the second otherwise. It gives the place up in the cycle in which the
channel posts its result (section 8.5), so a window waiting at the head of
the sequencer's window buffer can leave in that cycle. A window whose result
is TIMEOUT keeps its place until the fault arbiter has accepted its
``READOUT_TIMEOUT`` (offered in the order of section 10), and gives it up
in the cycle of that acceptance when that is later than the post. A channel therefore owes at most two
``READOUT_TIMEOUT`` faults, and while both of its places are held the
windows for it wait in the window buffer (section 6.1). A window opens in the
first frame ``F`` whose sample point ``16F`` is at or after its timestamp
and comes after the cycle in which it left the sequencer, and in which the
channel's other window is not open. It then lasts its length in frames.
Windows of one channel open in issue order.

A window is open from its first frame through its last frame ``L``. When its
result is posted before the end of frame ``L``, it is open only until the
post, and a result posted by tick ``16F + 3`` lets the other window open in
frame ``F``. A window is never open after frame ``L``, even when its result
is posted after ``L``. It keeps its place after frame ``L`` until the result
of its last interval is posted, in tick ``16L + 65 + g`` on a channel with
gate delay ``g`` (section 8.5), and after a TIMEOUT result until its fault
is accepted. Windows shorter than that can hold both places after they have
ended, and a third window then leaves the buffer only when the first gives
up its place. For example, with ``g = 0``, one-frame windows issued early
and stamped for frames ``F``, ``F + 1`` and ``F + 2`` open in frames ``F``,
``F + 1`` and ``F + 5``. The third leaves the window buffer only when the
first posts its result in tick ``16(F + 4) + 1``, after the sample point of
``F + 4`` and after its timestamp, so it also posts ``LATE_CMD`` (section
6.1).

The gate of frame ``f`` on channel ``ch`` is open while the window is open,
the zone's lane has its frame-``f`` position inside ``[x_lo, x_hi]`` (both
ends inclusive) and ``|v| < v_max``. Here ``v`` is the lane's velocity of
frame ``f`` (section 4.2), which is zero in the endpoint frame, in both
settle frames and while the lane is not moving (IDLE, HOLD or ABORT). The
position of a lane in both settle frames is its endpoint, and a split
partner's position changes at the boundary of section 8.3. The velocity
test is ``-v_max < v < v_max`` with ``v_max`` signed, so a ``v_max`` of zero
or below keeps the gate closed.

A detector pulse is high for at least 4 ns, and its channel stays low for at
least 4 ns before the next pulse, so the rising edges of one channel are at
least 8 ns apart. Both times are longer than two clock periods, so every
pulse is sampled high and every gap sampled low by at least two clock edges,
and each pulse gives exactly one synchronized edge. Shorter pulses or gaps
can be lost or merged.

A pulse whose rising edge is first sampled high by the clock edge that ends
tick ``n`` is seen at tick ``n + 3``, after a two-flop synchronizer and a
registered edge detector. The edge that first samples a pulse depends on its
phase to the clock, and on the flop for a rising edge close to a clock edge,
which is why the rule is stated by that clock edge.
A rising edge that falls inside the setup and hold window of the first
synchronizer flop may be taken by either of the two clock edges around it,
so such a pulse can be seen one tick later than its phase suggests.

A window has one interval for each of its frames. The interval of frame
``f`` is ticks ``[16f + 46 + g, 16f + 62 + g)``, where ``g`` is the
channel's gate delay, latched when the window opens, so the intervals of a
window follow each other without a gap. Each interval is either a counting
interval or a blind interval, as given below. A pulse seen at tick ``t`` is
counted once, in the interval that contains ``t``, and only when that
interval is a counting interval and its gate is open. A pulse seen at
``16f + 46 + g`` is the first of frame ``f``, one seen at ``16f + 61 + g``
is the last, and one seen at ``16f + 62 + g`` belongs to frame ``f + 1``,
where it is not counted if the window has no such frame or its gate is
closed. Pulses seen outside the counting intervals of a window, after the
window was aborted, or from the post of its result onwards in an interval
that was in progress when the window decided are not counted.

An interval is blind when it begins before the end of the channel's
previous interval. A blind interval counts no pulse, neither towards its
window nor in ``ZONE_COUNT``, does not update the SPRT, and its frame does
not count as an open frame for the UNDECIDED and TIMEOUT results (section
8.5). The channel's previous interval is the latest counting interval of
the windows issued to the channel before this one, under the rules below.

- A blind interval is never the channel's previous interval.
- When a window decides before its last interval, its next interval has
  begun when the result is posted, because a result is posted at least 3
  ticks after its interval ends (section 8.5). An interval of the decided
  window whose first tick is at or before the tick in which the result is
  posted counts as the channel's previous interval, with its nominal end
  ``16f + 62 + g``, although none of its pulses seen from the post onwards
  are counted. The window's later intervals, which would begin after the
  post, never begin.
- The intervals of an aborted window are never the channel's previous
  interval, so a channel has no previous interval after an abort, nor after
  reset.

Because the intervals of a window are contiguous, its blind intervals are
its first ones. A window of ``N`` frames that opens in frame ``F`` with gate
delay ``g``, on a channel whose previous interval ends at tick ``E`` (the
first tick after the interval), has ``b`` blind intervals, in frames ``F``
to ``F + b - 1``, and ``N - b`` counting intervals, where::

    b = min(N, max(0, ceil((E - (16F + 46 + g)) / 16)))

A channel without a previous interval gives ``b = 0``. The window keeps all
``N`` frames whatever ``b`` is, so it still opens in frame ``F`` and is open
through frame ``F + N - 1``. A window whose intervals are all blind ends
TIMEOUT after its last interval, as a window with no open frame does. For
example, a window with ``g = 20`` whose last interval, in frame ``F - 1``,
is a counting interval gives ``E = 16F + 61``. A window of 4 frames that
opens in frame ``F`` with ``g = 0`` then has ``b = 2`` and counts in frames
``F + 2`` and ``F + 3`` only, from tick ``16F + 73``.

Every counted pulse adds one to the channel's ``ZONE_COUNT`` register
(section 9.2). A pulse seen at tick ``t`` is included in every read of
``ZONE_COUNT`` whose address is accepted at tick ``t + 1`` or later, and in
no read accepted earlier. A decision or an abort never takes back a pulse
already counted. The pulses of an interval in progress at an early decision
that were seen before the cycle in which the result is posted stay counted,
although they never reach the SPRT. When an abort takes effect at sample
point ``16F`` (section 11), pulses seen up to tick ``16F + 1`` are counted
and later ones are not.

8.5 SPRT and results
--------------------

At the end of every counting interval whose gate was open, with the count
``n`` saturated at 255::

    LLR = sat24(LLR + n * W1 - W0)

starting from zero at window open. The window decides BRIGHT when
``LLR >= A`` and DARK when ``LLR <= B``, checked in that order. A frame whose
interval is a counting interval with its gate open is an open frame. A window
that reaches its last frame undecided ends UNDECIDED when it had an open
frame, and TIMEOUT otherwise, which also posts ``READOUT_TIMEOUT``. The
result that follows the interval of frame ``f`` is posted in tick
``16f + 65 + g``, 3 ticks after the interval ends. When both windows of a
channel end an interval in the same tick, which needs a gate delay lowered
by a multiple of 16 between them (section 8.4), the window in the second
place posts in tick ``16f + 66 + g`` instead. The last interval of a window
is decided on that schedule whether it is blind or not.
The thresholds are checked only after counting intervals whose gate was open.
A window ends at its decision, so its later frames are not counted and the
channel's waiting window may open at its own time.

The result register file keeps four entries per channel, indexed by the low
two bits of the window number, each holding the window number and its state.
A window's entry is written as pending when the window leaves the
sequencer's window buffer, and shows it from the next cycle, which can be
frames before the window opens (section 8.4).

A result is posted in the tick in which its channel hands it to the result
file, and the window gives up its place in that tick, unless it waits for
its ``READOUT_TIMEOUT`` to be accepted (section 8.4). The result is written
into its entry at the end of that tick, so the entry shows it from the next
tick, in which the result is also broadcast to the sequencer and the lanes.
It is appended to the result queue, lowest channel first when several
channels post in one tick. A full result queue drops the record and counts
it. The result queue holds 32 records.

A result is written only into an entry that still holds its window. While
the results of a channel are posted in issue order, the window issued four
after can leave the buffer only after the result has been posted, because
the channel holds two windows, so the entry still holds the deciding window.
Later windows of a channel can post first only after a lowered gate delay
(section 8.4), and the window issued four after can then take the entry in
or before the tick of the post. The result is then broadcast and queued but
not written, and an arm waiting for it takes it from the broadcast only when
that window left the buffer in the tick of the post (section 8.3).

8.6 TTL
-------

Each TTL channel has an event queue of four entries and a delay of ``D`` ticks
from ``TTL_DELAY``. An event stamped ``T`` sets the channel's pin to its level
from tick ``T + D`` on. ``T + D`` is computed when the event is queued. An
event queued in cycle ``A`` lands exactly on its tick when ``T + D`` is at or
after the tick shown in cycle ``A + 5`` (section 3.1).
An event with an earlier due tick cannot land on time, so it is counted as
late, posts ``LATE_TTL`` and is applied in cycle ``A + 5``. Each channel
applies its events in issue order, and events due at one tick apply together
in that order. An event due before an earlier event of its channel, late or
not, therefore waits and is applied with that event.

The TTL unit takes the event offered for channel ``c`` unless ``c`` holds
four events, or its late faults not yet accepted by the fault arbiter and
the events it took in the previous four cycles number eight or more. The
fault of a late event taken in cycle ``A`` counts among these from cycle ``A
+ 5`` up to and including the cycle in which the arbiter accepts it, and the
late event is included in every read of ``LATE_COUNT`` whose address is
accepted in tick ``A + 4`` or later. An event is held by its channel from
the cycle after it is taken to the cycle before its level first shows on the
pin. Events offered during an abort are taken and discarded.

9 Registers
===========

9.1 Access
----------

The AXI4-Lite slave performs one write and one read at a time, each in the
order of its addresses. It accepts the next write address and write data
while a write response waits, and performs that write in the tick after the
response is accepted at the earliest. The write address and write data
channels may arrive in either order. Byte strobes are ignored: every write
writes the whole register. A read of an unmapped address returns zero with
SLVERR, and a write to one is answered with SLVERR and has no effect. A
write to a read-only register is answered OKAY and has no effect. A read and
a write in the same cycle are independent, and a read of an address being
written in that cycle returns the old value.

A read of ``FAULT_POP`` or ``RESULT_POP`` returns the head of its queue as it
is in the tick after the read address is accepted, and removes that record
in the tick after that. A record pushed in the tick of the removal is kept
even when the queue is full, because the removal makes room for it. A read
that finds its queue empty returns zero, with the valid bit clear, and
removes nothing, so a record pushed in that tick is returned by the next
read.

The bits of one ``CTRL`` write act in the tick after the write is performed,
each as it would alone, except that ``TICK_LOAD`` cancels ``RUN`` (section
3.1). ``RUN`` with ``HALT`` therefore starts a halted sequencer and halts a
running one. ``RUN`` with ``ABORT`` starts a halted sequencer when no abort
is active, and the abort halts it again when it takes effect. During an
abort ``RUN`` with ``ABORT_CLEAR`` starts nothing, even when the clear is
accepted, because the abort is still active when ``RUN`` acts. ``ABORT`` with
``ABORT_CLEAR`` starts an abort when none is pending or active, and ends an
abort whose ``ABORT_DONE`` is set without starting another (section 11).

Shadowed registers are written to a shadow copy and read back from it. A
write of ``CTRL.COMMIT`` copies every shadow to its active copy at the next
sample point, all together. A write that lands in the same cycle as that copy
takes effect at the next commit. A ``CTRL.COMMIT`` performed in tick ``X``
sets ``STATUS.COMMIT_PENDING`` from tick ``X + 1``. The copy is made at the
first sample point ``S`` after ``X``, the active copies show the new values
from tick ``S + 1``, and ``COMMIT_PENDING`` is clear from tick ``S + 1``
unless another commit is performed in tick ``S``, which then waits for the
next sample point.

9.2 Map
-------

The registers are listed below. Access is RW (read and write), RO (read
only), WO (write only, reads zero) or W1C (write one to clear). "Sh" marks a
shadowed register. The camera registers from 0x0100 to 0x01DC are listed in
section 14.9.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields (reset value zero unless given)
   * - 0x0000
     - ID
     - RO
     - 31:16 BLOCK (0x4243), 15:8 MAJOR (1), 7:0 MINOR (3), so the register reads 0x4243_0103
   * - 0x0004
     - CTRL
     - WO
     - 0 RUN, 1 HALT, 2 ABORT, 3 ABORT_CLEAR, 4 COMMIT, 5 CLAMP_CLEAR, 6 TICK_LOAD (section 3.1)
   * - 0x0008
     - STATUS
     - RO
     - 0 RUNNING, 1 HALTED (reset 1), 2 ABORT, 3 ABORT_DONE, 4 CAL_VALID, 5 BANK (``P``), 6 DMA_BUSY, 7 COMMIT_PENDING
   * - 0x000C
     - IRQ_STATUS
     - W1C
     - 0 FAULT, 1 RESULT, 2 HALTED, 3 DMA_DONE, 4 SWAP, 5 ABORT_DONE, 6 SEQ (section 9.3)
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - Enable per IRQ_STATUS bit. ``o_irq`` is the OR of enabled set bits
   * - 0x0014
     - SEQ_START
     - RW
     - 13:0 start index
   * - 0x0018
     - SEQ_PC
     - RO
     - 13:0 current index
   * - 0x001C
     - TICK_LO
     - RO
     - Tick 31:0. A read latches tick 63:32 for TICK_HI
   * - 0x0020
     - TICK_HI
     - RO
     - Latched tick 63:32
   * - 0x0024
     - TICK_LOAD_LO
     - RW
     - Tick 31:0 for ``CTRL.TICK_LOAD`` (bits 4:0 stored, not loaded)
   * - 0x0028
     - TICK_LOAD_HI
     - RW
     - Tick 63:32 for ``CTRL.TICK_LOAD``
   * - 0x0030
     - DMA_ADDR_LO
     - RW
     - Host address 31:0 (bits 4:0 ignored)
   * - 0x0034
     - DMA_ADDR_HI
     - RW
     - Host address 63:32
   * - 0x0038
     - DMA_LENGTH
     - RW
     - 13:0 words (1 to 8,192)
   * - 0x003C
     - DMA_DEST
     - RW
     - 2:0 table, 4 bank, 28:16 first word address
   * - 0x0040
     - DMA_PUSH
     - WO
     - 0: 0 load, 1 swap
   * - 0x0044
     - DMA_STATUS
     - RO
     - 2:0 queue count, 4 busy, 5 DISCARD, 15:8 completed loads, 23:16 failed or refused loads, both counts wrapping modulo 256
   * - 0x0050
     - FAULT_POP
     - RO
     - A read pops. 31 valid, 28:24 code, 23:16 index, 15:0 frame
   * - 0x0054
     - FAULT_INFO
     - RO
     - 15:0 dropped faults, 23:16 queue count
   * - 0x0058
     - RESULT_POP
     - RO
     - A read pops. 31 valid, 28:24 channel, 18:16 result, 7:0 window number (section 6.2)
   * - 0x005C
     - RESULT_INFO
     - RO
     - 7:0 queue count, 23:16 dropped results, saturating at 255 and cleared only by reset
   * - 0x0060
     - ABORT_ENABLE
     - RW Sh
     - Bit ``n`` set: fault code ``n`` starts an abort
   * - 0x0064
     - CLAMP_COUNT
     - RO
     - 15:0 clamped codes (section 10.1)
   * - 0x0068
     - LATE_COUNT
     - RO
     - 15:0 late sequencer commands, 31:16 late TTL events, each saturating at 65,535 and cleared only by reset
   * - 0x006C
     - RESULT_WMARK
     - RW
     - 7:0 watermark (reset 1, section 9.3)
   * - 0x0070
     - ACQUIRE_TIMEOUT
     - RW
     - 15:0 frames, 0 disables
   * - 0x0074
     - LATE_START
     - RO
     - 15:0 COUNT, late lane starts (section 8.1)
   * - 0x0078
     - LATE_START_ENABLE
     - RW
     - 0 FAULT, posts ``LATE_START`` for every late lane start when set (section 8.1)
   * - 0x0080 + 4l
     - LANE_STATE
     - RO
     - 3:0 state of lane ``l`` (0 to 7)
   * - 0x00C0 + 4i
     - CLAMP_STICKY
     - RO
     - Bit ``j`` is the sticky clamp bit of electrode ``32i + j``, for ``i`` 0 to 5 (section 10.1)
   * - 0x1000 + 64ch
     - ZONE_LANE
     - RW Sh
     - 2:0 lane of channel ``ch``
   * - 0x1004 + 64ch
     - ZONE_XLO_LO, _HI (+0x08)
     - RW Sh
     - ``x_lo`` 31:0 and 63:32
   * - 0x100C + 64ch
     - ZONE_XHI_LO, _HI (+0x10)
     - RW Sh
     - ``x_hi`` 31:0 and 63:32
   * - 0x1014 + 64ch
     - ZONE_VMAX_LO, _HI (+0x18)
     - RW Sh
     - ``v_max`` 31:0 and 63:32
   * - 0x101C + 64ch
     - ZONE_W1
     - RW Sh
     - 15:0 ``W1``
   * - 0x1020 + 64ch
     - ZONE_W0
     - RW Sh
     - 15:0 ``W0``
   * - 0x1024 + 64ch
     - ZONE_THR_BRIGHT
     - RW Sh
     - 23:0 ``A``
   * - 0x1028 + 64ch
     - ZONE_THR_DARK
     - RW Sh
     - 23:0 ``B``
   * - 0x102C + 64ch
     - ZONE_GATE_DELAY
     - RW Sh
     - 7:0 ``g`` in cycles
   * - 0x1030 + 64ch
     - ZONE_COUNT
     - RO
     - Pulses counted on channel ``ch`` since reset (section 8.4), 32 bits, wrapping
   * - 0x2000 + 8ch
     - TTL_DELAY
     - RW Sh
     - 15:0 delay of TTL channel ``ch`` in ticks
   * - 0x2004 + 8ch
     - TTL_SAFE
     - RW Sh
     - 0 safe level of TTL channel ``ch``

9.3 Interrupts
--------------

The condition that sets each bit of ``IRQ_STATUS`` is listed in the table
below. Bits 0 and 1 are levels that follow their queues, and a write of one
to them has no effect. Bits 2 to 6 stay set until a write of one clears
them, and an event in the tick in which that write is performed leaves its
bit set. ``o_irq`` follows an enabled bit one tick later.

.. list-table:: Interrupt sources
   :header-rows: 1
   :widths: 8 16 76

   * - Bit
     - Name
     - Set
   * - 0
     - FAULT
     - While the fault queue is not empty
   * - 1
     - RESULT
     - While the result queue holds at least ``RESULT_WMARK`` records and is
       not empty, so a watermark of 0 acts as 1
   * - 2
     - HALTED
     - In the tick after ``STATUS.HALTED`` rises, whatever halted the
       sequencer (section 6.1)
   * - 3
     - DMA_DONE
     - In the tick after ``STATUS.DMA_BUSY`` falls, so once each time the
       descriptor queue drains rather than for every load, whatever its last
       descriptor was (a completed, refused, failed or discarded load, or a
       swap applied or cancelled)
   * - 4
     - SWAP
     - In tick ``S + 3`` for a swap applied at sample point ``S``, and never for
       a cancelled swap
   * - 5
     - ABORT_DONE
     - In the tick after ``STATUS.ABORT_DONE`` rises (section 11)
   * - 6
     - SEQ
     - In the second tick after an ``IRQ`` instruction executes

10 Faults
=========

Every fault is posted to the fault queue (32 entries) with its code, an index
and the low 16 bits of the frame number in which the fault arbiter accepted
it from its source (section 3.1). A full queue drops new faults and counts
them in ``FAULT_INFO``, saturating at 65,535. A fault starts an abort when
its bit in ``ABORT_ENABLE`` is set, and ``UNDERRUN`` always does. The codes
are listed below.

Lane control (``ACQUIRE_TIMEOUT``, ``LATE_START``), the trajectory source
(``ENDPOINT``, ``SHORT_SEGMENT``) and the locator source (``OUTSIDE_GRID``)
keep at most three faults of one lane and code waiting behind the fault they
offer. For ``LATE_START`` the three wait behind the one that lane control
holds apart (section 8.1). A fault of these codes raised while three of its
lane and code wait is dropped at its source and counted in ``FAULT_INFO``
like a fault that the full queue drops. The arbiter never accepts it, so it
starts no abort; the faults waiting ahead of it are accepted in turn, and the
first of them starts the abort when its code is enabled in ``ABORT_ENABLE``.
No other source drops a fault before the arbiter accepts it; the camera
faults of section 14.10 are merged as that section gives.

.. list-table:: Fault codes
   :header-rows: 1
   :widths: 6 22 18 54

   * - Code
     - Name
     - Index
     - Raised when
   * - 1
     - DMA_ERROR
     - table
     - A read response of a load is SLVERR or DECERR
   * - 2
     - DMA_REFUSED
     - table
     - A load names the playing bank, or the instruction memory while the
       sequencer is not halted (section 7.3)
   * - 3
     - SWAP_CANCELLED
     - 0
     - A swap follows a refused or failed load
   * - 4
     - ILLEGAL_INSTR
     - index 7:0
     - An undefined opcode is executed
   * - 5
     - LATE_CMD
     - unit (0 lane, 1 window, 2 TTL)
     - A command leaves the sequencer after its timestamp
   * - 6
     - RESULT_LOST
     - channel
     - A wait, branch or arm names a lost window (section 6.2, 6.3, 8.3)
   * - 7
     - ILLEGAL_LANE
     - lane
     - A lane command is refused (section 8.2, 8.3)
   * - 8
     - ARM_NO_DECISION
     - lane
     - An armed lane's window ends neither BRIGHT nor DARK
   * - 9
     - ACQUIRE_TIMEOUT
     - lane
     - A request waits ``ACQUIRE_TIMEOUT`` frames
   * - 10
     - DEADLOCK
     - lane mask
     - The wait-for relation has a cycle
   * - 11
     - OUTSIDE_GRID
     - lane
     - A located position lies outside its grid
   * - 12
     - ENDPOINT
     - lane
     - A trajectory ends off its endpoint
   * - 13
     - WINDOW_CLAMP
     - electrode
     - First window clamp of an electrode since its sticky bit was cleared
   * - 14
     - STEP_CLAMP
     - electrode
     - First step clamp of an electrode since its sticky bit was cleared
   * - 15
     - UNDERRUN
     - stream
     - A stream misses the strobe of a frame
   * - 16
     - READOUT_TIMEOUT
     - channel
     - A window ends with no open frame (section 8.5)
   * - 17
     - LATE_TTL
     - TTL channel
     - A TTL event is queued after its due tick
   * - 18
     - LATE_START
     - lane
     - A lane starts late while ``LATE_START_ENABLE.FAULT`` is set (section 8.1)
   * - 19
     - SHORT_SEGMENT
     - lane
     - The first short frame of a primitive becomes the lane's current frame
       (section 4.2)

A fault starts an abort when it is accepted from its source, so a fault that
the full queue drops still starts an abort when its bit in ``ABORT_ENABLE``
is set.

The fault arbiter accepts one fault per tick from nine sources. In each tick
it accepts the first source that offers a fault, in the order of the table
below, starting at the source after the one it accepted last and wrapping
from the last source to the first. After reset it starts at the first. Each
source offers its own faults one at a time.

.. list-table:: Fault sources in arbiter order
   :header-rows: 1
   :widths: 8 22 70

   * - Order
     - Source
     - Codes
   * - 0
     - DMA
     - ``DMA_ERROR``, ``DMA_REFUSED``, ``SWAP_CANCELLED``
   * - 1
     - Sequencer
     - ``ILLEGAL_INSTR``, ``LATE_CMD``, ``RESULT_LOST`` of a wait or branch
   * - 2
     - Lane control
     - ``RESULT_LOST`` of an arm, ``ILLEGAL_LANE``, ``ARM_NO_DECISION``,
       ``ACQUIRE_TIMEOUT``, ``DEADLOCK``, ``LATE_START``
   * - 3
     - Trajectories
     - ``ENDPOINT``, ``SHORT_SEGMENT``
   * - 4
     - Locators
     - ``OUTSIDE_GRID``
   * - 5
     - Post-processing
     - ``WINDOW_CLAMP``, ``STEP_CLAMP``
   * - 6
     - DAC streams
     - ``UNDERRUN``
   * - 7
     - Readout
     - ``READOUT_TIMEOUT``
   * - 8
     - TTL
     - ``LATE_TTL``

A lane raises ``SHORT_SEGMENT`` in the fan-out cycle of its short frame and
``ENDPOINT`` two ticks after the fan-out cycle of its endpoint frame, and the
trajectory source offers each two ticks later at the earliest (table of
offer ticks below). It offers the waiting ``ENDPOINT`` faults before the
waiting ``SHORT_SEGMENT`` faults. Each kind is offered in lane order,
starting at the lane after the one whose fault of that kind was offered last
(after reset, as if lane 0 had been) and wrapping from lane 7 to lane 0.
The locator source offers its ``OUTSIDE_GRID`` faults in the same lane order.

Lane control holds one fault for the arbiter and loads the next in the tick
in which that one is accepted, or at once when it holds none. The fault is
offered from the tick after it is loaded. Among the faults waiting, it loads
a ``DEADLOCK`` first, then ``ACQUIRE_TIMEOUT`` faults lowest lane first, then
the faults that the lanes hold themselves (``RESULT_LOST`` of an arm,
``ILLEGAL_LANE`` and ``ARM_NO_DECISION``) lowest lane first, and then
``LATE_START`` faults in the order of section 8.1.

The readout takes up the ``READOUT_TIMEOUT`` of the lowest channel that has
one waiting, in the tick in which its offered fault is accepted or in any
tick in which it offers none. It offers that fault until it is accepted,
even when a lower channel times out meanwhile.

The earliest tick in which the other sources offer a fault is listed in the
table below. A source offers one fault at a time, so a fault that finds its
source offering an earlier one is offered from the tick after that one is
accepted.

.. list-table:: Offer ticks
   :header-rows: 1
   :widths: 16 30 54

   * - Source
     - Faults
     - Offered from
   * - DMA
     - ``DMA_REFUSED``, ``DMA_ERROR``, ``SWAP_CANCELLED``
     - The tick after the refused or failed load, or the cancelled swap,
       leaves the queue (section 7.3, 7.4). It leaves the queue only in a
       tick in which no earlier DMA fault is offered or that fault is
       accepted
   * - Sequencer
     - ``ILLEGAL_INSTR``, ``RESULT_LOST``
     - Tick ``E + 2`` for a fault that halts the sequencer in tick ``E``
   * - Sequencer
     - ``LATE_CMD``
     - Tick ``L + 3`` for a command that leaves its buffer in tick ``L``
   * - Lane control
     - ``ACQUIRE_TIMEOUT``
     - Tick ``16F + 13`` for a drop in frame ``F`` (section 8.2)
   * - Lane control
     - ``DEADLOCK``
     - Tick ``16F + 14`` for a cycle found in frame ``F``
   * - Trajectories
     - ``SHORT_SEGMENT``
     - Tick ``16F + 3`` for a short frame ``F`` (section 4.2)
   * - Trajectories
     - ``ENDPOINT``
     - Tick ``16F + 5`` for an endpoint frame ``F``
   * - Locators
     - ``OUTSIDE_GRID``
     - Tick ``S + 3`` for a start position located outside at sample point
       ``S``, and tick ``16F`` for the position of a later frame ``F``
   * - Post-processing
     - ``WINDOW_CLAMP``, ``STEP_CLAMP``
     - Two ticks after the clamp is recorded (section 10.1)
   * - Readout
     - ``READOUT_TIMEOUT``
     - The tick in which the TIMEOUT result is posted (section 8.5)
   * - TTL
     - ``LATE_TTL``
     - Cycle ``A + 5`` for a late event taken in cycle ``A`` (section 8.6)

10.1 Clamp records
------------------

A code is clamped when the window clamp or the step clamp of section 4.5
changes it in a frame in which its electrode is evaluated. Ramp steps are
never clamps. Every clamped code of electrode ``e`` is recorded in the three
places listed below.

.. list-table:: Clamp records
   :header-rows: 1
   :widths: 22 78

   * - Record
     - Effect of one clamped code of electrode ``e``
   * - ``CLAMP_COUNT``
     - Incremented by one, whether or not a fault is posted. It saturates at
       65,535 and is cleared only by reset.
   * - ``CLAMP_STICKY`` bit ``e``
     - Set. ``CTRL.CLAMP_CLEAR`` clears it, except while a clamp fault of
       ``e`` is still waiting inside the block (see below).
   * - Fault queue
     - One fault with index ``e`` when bit ``e`` was clear before the clamp:
       ``WINDOW_CLAMP`` when the window clamp changed the code, and
       ``STEP_CLAMP`` otherwise. No fault when the bit was set.

A clamp of electrode ``e`` in frame ``f`` is recorded in tick
``16f + 27 + s``, where ``s`` is the slot of ``e`` (section 3.2). Bit ``e`` of
``CLAMP_STICKY`` shows it in every read whose address is accepted in that
tick or later, and ``CLAMP_COUNT`` in every read accepted in the next tick
or later. A ``CTRL.CLAMP_CLEAR`` acts in the tick after the write is
performed (section 9.1), and it meets a clamp in the same cycle when that
tick is the clamp's record tick.

A clamp fault waits inside the block until the fault arbiter accepts it,
which takes several cycles when many electrodes clamp at once, and enters
the fault queue in the next cycle. A ``CTRL.CLAMP_CLEAR`` written during
that wait leaves bit ``e`` set, so the next clamp of ``e`` is counted but
posts no second fault, and software reads the waiting fault before it can
clear the bit. A clear and a clamp of the same electrode in the same cycle
act as the clear followed by the clamp. Every rise of a sticky bit
therefore posts exactly one clamp fault, and no clamp fault is ever merged
with another.

When the fault queue is full, a clamp fault is dropped like any other fault
and the dropped count of ``FAULT_INFO`` is incremented. The sticky bit stays
set and ``CLAMP_COUNT`` is still incremented. A dropped fault has left the
block, so a later ``CTRL.CLAMP_CLEAR`` clears the bit, and software that sees
dropped faults finds the electrodes in ``CLAMP_STICKY``. Clamp faults of
different electrodes are posted in no specified order.

11 Abort and underrun
=====================

An abort is started by ``CTRL.ABORT``, by an ABORT instruction, by an underrun,
or by a fault enabled in ``ABORT_ENABLE``. A ``CTRL.ABORT`` makes its request
in the tick in which the write acts (section 9.1), an ABORT instruction in
the tick after it executes, and a fault in the tick in which the fault
arbiter accepts it. The abort takes effect at the first sample point after
the tick in which the request is made, so a request made in the tick of a
sample point takes the next one. A request made while an abort is pending
or active, up to and including the tick in which a clear is accepted, joins
that abort and starts no other.

At the sample point ``16F`` at which the abort takes effect, every lane
freezes its trajectory at the position of that frame and enters ABORT, the
sequencer halts and its queued commands are dropped, every window that
holds a place in its channel ends ABORTED (a channel with two such windows
posts the two results in consecutive cycles, the earlier-issued window
first), the TTL queues are flushed and every TTL output goes to its safe
level. The units act on the abort from tick ``16F + 1``, in which
``STATUS.ABORT`` is set. The TTL outputs show their safe levels, and
``STATUS.HALTED`` is set, from tick ``16F + 2``. The sample point also ends
the bank reference of every lane, so a swap that waits for a lane is
applied there at the latest (section 7.4).

A staged and granted command that starts at the sample point at which the
abort takes effect is carried out. The start is counted, and a late start
posts ``LATE_START`` as in section 8.1. The lane is then frozen at its
start position.

From the first frame whose fan-out cycle follows the abort, every electrode
moves toward its safe code by at most its step limit per frame, with safe
codes and step limits from bank ``P``.

``STATUS.ABORT_DONE`` is set only after the abort's own ramp has run for at
least one frame. Let the abort start at sample point ``16F``, so that frame
``F`` is its first ramp frame. ``ABORT_DONE`` is set in tick ``16G + 39`` of
the first ramp frame ``G`` whose 192 codes all equal their safe codes, and
stays set until the abort ends. When every electrode is already at its safe
code, ``G`` is ``F`` and ``ABORT_DONE`` is set in tick ``16F + 39``, never
earlier. After an underrun only the ramp frames computed after it count. A
``STATUS`` read whose address is accepted in tick ``16G + 38`` or later
shows ``ABORT_DONE``, and ``IRQ_STATUS.ABORT_DONE`` is set one tick after
it.

A ``CTRL.ABORT_CLEAR`` performed in tick ``C`` (section 3.1) is accepted
when ``ABORT_DONE`` is set in tick ``C + 1``, so the earliest accepted clear
is performed in tick ``16F + 38``. A clear performed earlier is ignored and
is not kept. An accepted clear ends the abort in tick ``C + 2``, from which
``STATUS.ABORT`` and ``STATUS.ABORT_DONE`` are clear. From tick ``C + 3``
every junction and electrode is released, every lane queue is empty and
every lane is IDLE. Electrodes then hold their safe codes. Every unit has
carried out the actions of the abort before a clear can be accepted.

When a stream has not delivered all 8 beats of a frame by the last cycle
before its strobe, the strobe is withheld, the remaining beats of that frame
are dropped on every stream (a beat already offered is completed first),
``UNDERRUN`` is posted with the lowest such stream and an abort starts. The
ramp then starts from the codes last applied by a strobe, and every frame
computed before the underrun is dropped.

12 Latencies
============

The feedback latencies are listed below, measured with every DAC ready high,
zero TTL delay, and a lane that holds its grant before the decision.

The 64-cycle limit on a decision-selected primitive is met by the armed
start, at every rate. A ``LANE_ARM`` stages both candidates and is granted their union
before the decision, so only the wait for the next sample point remains
(section 8.3). A ``LANE_START`` issued after a ``BRANCH`` on the decision
must first stage its primitive (``K`` of section 8.1), so that path has a
bound of its own, which holds for a lane that already owns the primitive's
resource set and has an empty queue, with no other lane reading a
descriptor. Software that needs the 64-cycle limit must use ``LANE_ARM``.
Both limits also need the lane's previous primitive to have ended its last
settle frame by the sample point at which the new one would start, because a
lane is granted and started only from the end of that frame (section 8.1).

Every path that ends at a strobe includes the five cycles of the crosstalk
mixing (section 4.5), whatever the calibration. The worst armed start is a
decision in the last tick of a frame, seen at the next sample point: one
cycle to the broadcast, 16 to the sample point and 46 to the strobe, 63
cycles in all.

.. list-table:: Latencies
   :header-rows: 1

   * - Path
     - Limit
   * - Decision to result register and broadcast
     - 1 cycle
   * - Decision to the strobe of the first frame of the primitive selected by ``LANE_ARM``
     - 64 cycles
   * - Decision to the strobe of the first frame of a primitive started by a ``LANE_START`` directly after a ``BRANCH`` on the decision, at ``r = 1``
     - 89 cycles
   * - The same at ``r > 1``, which adds the ``D`` of a ``LANE_START`` (section 8.1)
     - 153 cycles
   * - Decision to a TTL edge issued after a wait on it
     - 16 cycles
   * - Lane start sample point to first strobe
     - 46 cycles

13 Requests that meet
=====================

The outcome wherever two requests meet on one address or resource is given in
the table below.

.. list-table:: Contention
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Two lanes request one junction or electrode in the same frame
     - The lower lane index is older and is granted first
   * - Two lanes whose requests cross at a junction
     - The older request is granted, the other when the holder releases
   * - A younger request for a free resource that an older waiting request names
     - Waits, unless the older request waits over hold edges for the younger lane
   * - A grant or an ``ACQUIRE_TIMEOUT`` drop and a request that has left its
       lane before it lands
     - Nothing is granted or dropped and no fault is posted. The resources
       stay with their owners or free (section 8.2)
   * - An ``ACQUIRE_TIMEOUT`` drop and a disarm of the same lane in one tick
     - The disarm wins, and the lane posts ``ARM_NO_DECISION`` only
       (section 8.2)
   * - A disarm of a lane on a cycle in phase 12, the tick in which its
       ``DEADLOCK`` would be raised
     - The disarm wins. No ``DEADLOCK`` is raised for the cycle, and the
       other lanes are evaluated again at the next snapshot (section 8.2)
   * - AXI4-Lite read and write of one register in one cycle
     - The read returns the old value
   * - A shadow write in the cycle of a commit copy
     - Applied at the next commit
   * - A ``CTRL`` write that sets both ``TICK_LOAD`` and ``RUN`` while halted
     - The tick is loaded and ``RUN`` is ignored (section 3.1)
   * - A ``CTRL`` write that sets both ``RUN`` and ``HALT``
     - A halted sequencer starts and a running one halts (section 9.1)
   * - A ``CTRL`` write that sets both ``ABORT`` and ``ABORT_CLEAR``
     - An abort starts when none is pending or active, and an abort whose
       ``ABORT_DONE`` is set ends without another starting (section 9.1)
   * - An abort request, such as a fault enabled in ``ABORT_ENABLE``, in the
       tick in which ``CTRL.ABORT_CLEAR`` is accepted
     - The request joins the abort that ends, and no new abort starts
       (section 11)
   * - A trigger edge and ``CTRL.HALT``, ``CTRL.RUN`` or an abort
     - The pending trigger is kept (section 6.1)
   * - ``CTRL.RUN`` performed between a tick-load write and its load cycle
     - The sequencer starts at once, and its cursor is in the new count
       (section 3.1)
   * - ``CTRL.CLAMP_CLEAR`` and a clamp of one electrode in one cycle
     - The clear acts first and the clamp after it (section 10.1)
   * - A late start or a counted pulse and a read of ``LATE_START`` or
       ``ZONE_COUNT`` whose address is accepted in the same tick
     - The read does not include it (section 8.1, 8.4)
   * - A pop read and a push on the fault or result queue in the tick of the
       removal
     - Both take effect, also on a full queue, and a read that finds the
       queue empty removes nothing (section 9.1)
   * - A result posted and the window issued four after it leaving the window
       buffer in one tick, after a lowered gate delay
     - The pending window is written, the result is broadcast and queued,
       and an arm waiting for the result takes it from the broadcast
       (section 8.5)
   * - Both windows of a channel ending an interval in one tick
     - The window in the second place posts its result one tick later
       (section 8.5)
   * - Several decisions in one cycle
     - All written and broadcast, queued lowest channel first
   * - A window at the head of the window buffer and the post of a result
       that frees a place in its channel
     - The window leaves in the cycle of the post (section 8.4)
   * - A result posted by tick ``16F + 3`` and the other window of its channel due in frame ``F``
     - The other window opens in frame ``F`` (section 8.4)
   * - A window past its last frame, not yet decided, and the other window of its channel due
     - The other window opens, and the first keeps its place until its result is posted,
       or after TIMEOUT until its fault is accepted (section 8.4)
   * - An interval that begins before the end of the channel's previous interval, as after a lowered gate delay
     - The interval is blind and counts nothing (section 8.4)
   * - An early decision and the interval of its window that has begun
     - The interval is the channel's previous interval, with its nominal end (section 8.4)
   * - Two faults from different units in one cycle
     - Both queued, in the arbiter's round-robin order (section 10)
   * - A fault enabled in ``ABORT_ENABLE`` and a full fault queue
     - The fault is dropped and counted, and the abort still starts
       (section 10)
   * - An abort and a channel with two windows
     - Both end ABORTED, and their results are posted in consecutive cycles,
       the earlier-issued window first (section 11)
   * - Two TTL events of one channel due at one tick
     - Applied in issue order, so the later level shows
   * - A TTL event due before an earlier event of its channel that is not
       yet due, late or not
     - Waits and is applied with the earlier event (section 8.6)
   * - A swap applied at sample point ``S`` and a command that leaves the
       sequencer at ``S`` for a lane with an empty queue and nothing staged
     - The lane takes it in tick ``S + 1`` and latches the bank before the
       swap, and a command that leaves at ``S + 1`` is staged on the new bank
       (section 7.4)
   * - A swap and the end of a last settle frame on the fill bank at one sample point
     - The swap is applied at that sample point (section 7.4)
   * - A swap and the end of a first settle frame on the fill bank at one sample point
     - The swap waits for the sample point that ends the last settle frame
       (section 7.4)
   * - A start stamped for the sample point that ends the previous primitive's
       first settle frame
     - The lane starts at the next sample point, which ends the last settle
       frame, and the start is late (section 8.1)
   * - A swap and an arm disarmed, or a staged command dropped, on the fill bank in the tick of one sample point
     - The swap is applied at that sample point
   * - A swap and an abort that takes effect at one sample point
     - The frozen lanes reference no bank, so the swap is applied there unless a write is in flight
   * - A swap at the head of the queue during an abort
     - Applied during the abort, and lanes that take a command after ``CTRL.ABORT_CLEAR`` latch the new bank
   * - A load into the bank of a lane frozen by an abort that takes effect at ``16F``
     - Starts at tick ``16(F + 1) + 1`` at the earliest
   * - Lanes that ask for the descriptor read port in one tick
     - Served whole, lowest lane first
   * - Several lanes that start late at one sample point
     - Each posts ``LATE_START``, in lane order from the lane after the one
       whose ``LATE_START`` was posted last (section 8.1)
   * - ``CTRL.ABORT_CLEAR`` before ``ABORT_DONE``, including every clear
       performed before tick ``16F + 38`` of an abort that starts at ``16F``
     - Ignored, even when every electrode is already at its safe code
   * - A tick load whose load cycle comes before a sample point, with a
       lane staged and granted and TTL events queued
     - The sample point and every TTL compare from the load cycle on use the
       new count, and the start is late when that count is 16 or more ticks
       past its timestamp (section 3.1, 8.1)
   * - A load into the instruction memory while the sequencer is not halted
     - Refused with ``DMA_REFUSED``
   * - ``CTRL.RUN`` performed while a load into the instruction memory is
       queued or in progress, with the sequencer halted
     - ``RUN`` is ignored in every ``CTRL`` write up to the tick ``C`` in
       which the load leaves the queue, and accepted from tick ``C + 1``
       (section 6.1)
   * - A command for a split partner or a merge donor in use
     - Refused with ``ILLEGAL_LANE`` (section 8.3)
   * - A ``SPLIT`` whose partner is not IDLE, or a ``MERGE`` whose donor is
       not in HOLD, or either with a queued or staged command, at the check
     - The ``SPLIT`` or ``MERGE`` is refused with ``ILLEGAL_LANE``
       (section 8.3)
   * - A rate with ``LANE_ARM``, ``SPLIT`` or ``MERGE``
     - ``LANE_ARM`` plays either candidate at the rate, a ``SPLIT`` plays at
       it while its partner takes its part with zero velocity, and a
       ``MERGE`` survivor plays at it. The rate is fixed for the primitive
       (section 4.2)
   * - An abort in the middle of a frame's jump, or with a jump computed
       ahead
     - The lane keeps the position of the frame in which the abort takes
       effect, and the jump computed ahead is discarded (section 11)
   * - An abort that takes effect at the sample point of a short frame, or
       before it, with the short frame already computed ahead
     - No ``SHORT_SEGMENT`` is posted. A frame in which the abort takes
       effect takes no steps, so it is not a short frame (section 4.2)
   * - Two short frames and an ``ENDPOINT`` of different lanes at one tick
     - The trajectory source offers the ``ENDPOINT`` first once it is
       raised, and the ``SHORT_SEGMENT`` faults in the order of section 10
   * - A bank swap while a lane rests with coupled electrodes
     - The swap is not delayed by the resting electrodes, which use the
       calibration and terms of the new bank ``P`` from the first frame whose
       fan-out cycle follows the swap (section 4.5)
   * - An abort while coupled electrodes are evaluated or resting
     - Ramp frames mix nothing. After the ramp every depth is 0, so each
       electrode offers its rest value until it is next evaluated
       (section 4.5)
   * - A split or a merge that hands coupled electrodes to another lane
     - Their ``hl``, history and depth stay with the electrodes, and the new
       owner's bank supplies the terms from the first frame it evaluates
       them, so no neighbor value jumps (section 4.5)
   * - A lane that ends beside a moving lane, and its restart
     - Its electrodes offer ``hl`` while they hold or rest and ``h`` once
       evaluated again, so the moving lane's compensation does not jump
       (section 4.5)
   * - A camera record and a start or release of its lane that takes effect
       at the sample point at which the record is decided
     - The record is REFUSED, and a record processed after that sample point
       is stray (section 14.7)
   * - A camera record and a bank swap applied at the sample point at which
       it is decided
     - The record is decided with current tables, because the lanes see the
       swap two ticks later. The play cannot start, so the window ends
       REFUSED at ``D + 16`` and ``T*`` is kept. A swap waits for a
       correcting lane as for a moving one (section 14.4)
   * - A correction window and an abort
     - The window ends ABORTED at the sample point at which the abort takes
       effect, and ``T`` and ``T*`` are frozen (section 14.8)
   * - A software write of ``T*`` during a correction play
     - Applied at the next sample point, the play moves ``T`` toward the new
       ``T*``, and the window posts its record's outcome when the play ends
       (section 14.8)
   * - A software write of ``T*`` and a camera record decided at the same
       sample point
     - The record's ``T*``, written later in that frame, replaces the written
       value (section 14.8)
   * - A camera record processed in the last tick of its window
     - Taken and decided, and the window does not time out. A record one tick
       later is stray (section 14.7)
   * - A command for a lane between the sample point that decides its record
       and the next one
     - The command is staged, and the correction plays at the lane's next
       rest (section 14.7)
   * - A ``MERGE`` whose donor is correcting
     - Waits until the donor's play and settle frames end (section 14.4)

14 Camera correction
====================

The RTL in the tree carries the camera correction of this section, which is
not finished. The camera port of section 14.2 is present on ``bcy_top``, the
opcodes of section 14.5 execute as correction instructions instead of
posting ``ILLEGAL_INSTR``, the registers from 0x0100 to 0x01DC answer as
section 14.9 gives instead of with SLVERR, and the faults of section 14.10
are posted. With no camera traffic, programs, tables and registers of
release 1.3 behave as the earlier sections give.

14.1 Loop
---------

A stray field puts a resting ion a little off the position that its
waveform is planned for. To correct it, the program ends a transport, lets
the lane settle, fires the camera through a TTL output and opens a
correction window on the lane. A camera processor outside the block finds
the ion's centroid and sends it to the block as one record. The camera unit
(bcy_cam) compares the measured position with the lane's planned position
``x``, sets the lane's target trim ``T*``, and the lane plays its endpoint
again at ``x + T`` while its trim ``T`` moves to ``T*``. The lane then settles
and the window posts its result, on which the program can wait or branch
as it does on a readout result.

14.2 Camera port
----------------

The camera port is a valid/ready stream of 64-bit records on its own clock
and reset. Its ports are listed in the table below. The port is added to
the ports of section 2.1.

.. list-table:: Camera ports
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_cam_clk``
     - in
     - 1
     - Camera clock, up to 250 MHz, asynchronous to ``i_clk``
   * - ``i_cam_rst_n``
     - in
     - 1
     - Synchronous reset of the camera side, active low
   * - ``i_cam_valid``
     - in
     - 1
     - Record valid
   * - ``o_cam_ready``
     - out
     - 1
     - Record ready. A record is accepted at a rising edge of
       ``i_cam_clk`` with both ``i_cam_valid`` and ``o_cam_ready`` high
   * - ``i_cam_data``
     - in
     - 64
     - Record (``cam_rec_t``)

A record that has been offered must stay valid with unchanged data until
it is accepted. The fields of a record are listed below.

.. list-table:: Camera record
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 47:0
     - ``m``
     - Measured position, signed Q16.32 um
   * - 55:48
     - ``window``
     - Correction window number
   * - 58:56
     - ``lane``
     - Lane, 0 to 7
   * - 59
     - ``found``
     - Set when the camera found the ion
   * - 63:60
     - 
     - Reserved, written as zero and ignored

Records cross into ``i_clk`` through an asynchronous FIFO of 8 entries.
bcy_cam reads one record per cycle whenever one is there, so ``o_cam_ready``
is low only while the FIFO is full or a side is in reset (section 14.11).

14.3 Trim
---------

Each lane has a trim ``T`` and a target ``T*``, both signed in the position
format (Q16.48 um) and limited to ``|T| <= TRIM_MAX`` and
``|T*| <= TRIM_MAX``. Both are zero after reset.

bcy_locate locates ``x + T`` in place of ``x`` in every frame that the lane
evaluates, and locates ``start + T`` for the start position of a staged
candidate. The add is made in the slack of the hand-off from bcy_traj to
bcy_locate, in which the position is handed over in phase 3 and accepted up
to phase 5, so the frame schedule of section 3.3, every tick of it and the
63 cycles of the armed start (section 12) are unchanged. Everything else
uses ``x``: the forward differences, the endpoint check, the velocity and the
readout gating (section 8.4). A trimmed position outside the grid is clamped
and raises ``OUTSIDE_GRID`` as in section 4.3.

The trim enters the first step of section 4.3, which becomes
``dx = x + T - x0`` in 65 bits. The sum ``x + T`` is never rounded or
wrapped to the position format on its own. Each located position takes the
``T`` of the tick in which the locator takes it. A moving lane's position is
taken in the tick of its hand-off and a staged start position in the frame
of its staging. A lane in a correction play does not move, so its locator
takes the lane's position ``x`` again in phase 3 of every frame of the play.
A location made in frame ``F`` is the location of frame ``F + 1``, so a ``T``
moved at sample point ``16F`` is evaluated from frame ``F + 1`` on.

``T`` moves toward ``T*`` only in the frames of a correction play (section
14.4), during which no command of the lane is staged. ``T`` is therefore
constant from the staging of a candidate to its start, and a located start
position never goes stale.

``T`` stays with the lane across starts. Every primitive that a lane plays
with a trim must therefore extend its grid by at least ``TRIM_MAX`` beyond
its trajectory start, its endpoint and, for a split, the partner end
position. For each such position ``p`` of the descriptor (section 5.4)::

    x0 <= p - TRIM_MAX    and    p + TRIM_MAX <= x0 + L

A descriptor without this margin is legal, and a trimmed position beyond
its grid is clamped and faulted.

14.4 Correction play
--------------------

A lane can be corrected when it is in HOLD (so its last settle frame has
ended), has no command queued or staged, is not already correcting, has
tables that are still current and has a primitive of its own. The tables
are current while no bank swap has been applied since the lane staged its
primitive. Each lane keeps a bank-current bit for this, which staging sets
and every applied swap clears. A comparison of the latched bank with ``P``
is not used, because it matches again after a second swap, by which time
the DMA may have rewritten the bank. An IDLE lane, and a split partner
before its first start, has no primitive of its own. A lane can be corrected
from the tick after the sample point that ends its last settle frame, so a
record decided at that sample point is REFUSED.

At every sample point, a lane that can be corrected and whose ``T`` differs
from ``T*`` starts a correction play. In each frame of the play the lane
evaluates its window at ``x + T``, with its planned endpoint as ``x``, and
references its latched bank as a moving lane does (section 7.4). In each
frame of the play in which ``T`` differs from ``T*``, ``T`` moves first::

    T = T*                   when |T* - T| <= TRIM_STEP
    T = T + TRIM_STEP        when T* - T > TRIM_STEP
    T = T - TRIM_STEP        otherwise

so a play of ``n = ceil(|T* - T| / TRIM_STEP)`` step frames is followed by two
settle frames at ``T = T*``, after which the lane rests again. A play that
starts at sample point ``S1`` moves ``T`` at sample points ``S1`` to
``S1 + 16(n - 1)`` and ends at sample point ``S1 + 16(n + 2)``. The lane shows
HOLD in ``LANE_STATE`` throughout. Because a moved ``T`` is evaluated from
the next frame (section 14.3), the first frame of the play is evaluated at
the ``T`` before the play, and the last two at ``T*``. A ``T*`` that changes
during the settle frames moves ``T`` again at the next sample point, and the
two settle frames are counted again from the frame in which ``T`` reaches it.

The bank-current bit of a command is set when the lane takes the command
from its queue, and the primitive takes the bit of its command when it
starts. A swap that is applied between the two leaves the primitive without
current tables. A swap is seen by the lanes two ticks after the sample
point at which it is applied (the tick after the fan-out cycle). A record
decided at that sample point is therefore decided with the tables still
current. If the tables stop being current after a record's decision and
before its play starts, the play does not start.

A lane that rests, is not correcting, has no current tables and has a ``T``
that differs from ``T*`` cannot start a play until it has staged and played
a primitive. At every sample point at which it is in that state, it ends
its window as a lane start does (section 14.7), so a settling window ends
REFUSED in tick ``S + 1 + l`` and an open or pending window ends REFUSED at
its first sample point. ``T*`` is kept, and the play starts at the lane's
first rest after a primitive it has staged and played.

A command that reaches a correcting lane waits in the lane's queue and is
taken only after the play and its settle frames end. A ``MERGE`` whose donor
is correcting waits in the same way before its check (section 8.3). A window
whose record was taken therefore always reaches its result. A ``T*`` that is
written while the lane moves, or while its tables are not current, waits
until the lane can be corrected again. For a lane without current tables
that is after it has staged and played a primitive.

14.5 Correction windows and instructions
----------------------------------------

Correction windows are opened by the instructions listed below. They use
opcodes that are undefined in release 1.3, so a program of release 1.3 that
runs without ``ILLEGAL_INSTR`` runs unchanged, and every encoding of
section 6.3 is kept.

.. list-table:: Correction instructions
   :header-rows: 1
   :widths: 8 14 78

   * - Code
     - Name
     - Operation
   * - 0x09
     - CAM_WAIT
     - Wait until lane ``a[2:0]``'s correction window ``back = c`` has a result
   * - 0x0A
     - CAM_BRANCH
     - As CAM_WAIT, then jump to ``target`` if bit ``result`` of ``d`` is set
   * - 0x1C
     - CAM_WINDOW
     - Open the next correction window on lane ``a[2:0]`` for ``imm[15:0]``
       frames (at least 1)

The sequencer numbers the correction windows of each lane modulo 256 and
resolves back-references exactly as for the windows of a channel (section
6.2), with the first window of a lane after reset numbered 1. The camera
processor numbers its records in the same way. The eight lanes are eight
more result sources of the result file, the result queue and the broadcast
(section 8.5). Each has four result entries, indexed by the low two bits of
the window number. A correction window takes its entry as pending when
bcy_cam accepts it, and the rules of section 6.2 for lost windows and
``RESULT_LOST`` apply with the lane as index.

A lane holds at most one correction window at a time, from its acceptance
until its result is posted. A CAM_WINDOW for a lane that still holds one
waits in the sequencer and holds up the instructions behind it, as a lane
command for a full lane queue does. A window accepted in tick ``W`` opens at
the first sample point ``S_o`` after ``W`` and ends at
``S_e = S_o + 16n`` for a length of ``n`` frames. A length of zero acts as
one. The window takes the first record with its lane and number that is
processed in ticks ``S_o + 1`` to ``S_e``.

The result codes of a lane are listed below. TIMEOUT and ABORTED have the
codes of the readout results, and the other codes are read by source, so a
BRANCH mask ``d`` serves both kinds of source.

.. list-table:: Correction outcomes
   :header-rows: 1
   :widths: 8 14 78

   * - Code
     - Outcome
     - Posted when
   * - 2
     - APPLIED
     - The lane has settled at the new ``T*``, at once when ``T*`` equals ``T``
   * - 3
     - CLAMPED
     - As APPLIED, when ``T*`` was limited to ``TRIM_MAX``
   * - 4
     - REJECTED
     - The found flag was clear, or ``|e| > ERR_MAX``
   * - 5
     - TIMEOUT
     - The window ended with no record
   * - 6
     - ABORTED
     - An abort ended the window
   * - 7
     - REFUSED
     - The lane could not be corrected when its record was decided, or a
       lane start or release ended the window (section 14.7)

``RESULT_POP`` shows a lane's record with bit 29 (``SOURCE``) set and the
lane in bits 26:24. Bit 29 is reserved and reads zero in release 1.3, so
every readout record keeps its encoding.

A CAM_WINDOW passes through no command buffer and carries no timestamp. It
is handed to bcy_cam in the cycle in which it executes and is accepted
there when its lane holds no window, so it is never late and the tick of
its acceptance is the tick ``W`` above. The window is numbered when it is
accepted, and its entry shows it as pending from the next tick. A
CAM_WINDOW that waits for its lane is abandoned by ``CTRL.HALT`` and by an
abort like any blocked instruction (section 6.1).

CAM_WAIT and CAM_BRANCH take the lane from ``a[2:0]`` and ignore the other
bits of ``a``. They see an outcome in the second tick after it is posted,
as WAIT_RESULT does, and CAM_BRANCH costs the cycles of BRANCH. A wait or
branch that names a lost correction window posts ``RESULT_LOST`` from the
sequencer with the lane as index and halts. Lane arms name readout channels
only, so no arm waits on a correction window.

A lane's results enter the result queue after the readout results of the
same tick, as sources 32 to 39, and share its 32 records and its dropped
count. bcy_cam posts at most one outcome per tick.

14.6 Records and arithmetic
---------------------------

A processed record whose lane has an open window of the same number that
has taken no record closes that window, and is decided as given below.
Every other record is stray. A stray record is dropped, counted in
``CAM_COUNT`` and raises ``CAM_STRAY``. Strays include a record for a lane
with no window, a record with another number, a second record in one window
and every record processed during an abort.

A record taken by a window is decided against the lane's status in the
order listed below, and the first rule that applies gives the outcome.

.. list-table:: Decision order
   :header-rows: 1
   :widths: 8 42 50

   * - Order
     - Condition
     - Outcome
   * - 1
     - The lane cannot be corrected (section 14.4), including a lane that
       started or was released at the decision's sample point
     - REFUSED, raises ``CAM_REFUSED``
   * - 2
     - ``found`` is clear
     - REJECTED, raises ``CAM_REJECTED``
   * - 3
     - ``|e| > ERR_MAX``
     - REJECTED, raises ``CAM_REJECTED``
   * - 4
     - Otherwise
     - ``T*`` is written, then APPLIED or CLAMPED

The arithmetic is exact and is defined by the steps below, with ``x`` the
lane's planned position::

    m_pos = m <<< 16                         (sign-extended to Q16.48)
    e     = m_pos - x                        (65-bit signed)
    p     = floor(K * e / 2^15)              (arithmetic shift of the exact product)
    t     = T - p
    T*    = min(max(t, -TRIM_MAX), TRIM_MAX)

``K`` is the gain of ``CAM_GAIN`` (unsigned, Q1.15, at most 1.0). At
``K = 0x8000``, ``p`` equals ``e``. The outcome is CLAMPED when
``|t| > TRIM_MAX`` and APPLIED otherwise. Because ``|e| <= ERR_MAX < 16`` um
for every record that reaches step 4, the product has at most 16 by 53 bits.

14.7 Decision timing
--------------------

Let ``E0`` be the first rising edge of ``i_clk`` after the edge of
``i_cam_clk`` at which a record was accepted, and let the cycle that starts
at ``E0`` be cycle ``E0``. A record is processed in cycle ``E0 + 1`` at the
earliest and ``E0 + 2`` at the latest, because the synchronizers add one
cycle of uncertainty. The record is processed in the cycle in which the
FIFO first shows it to bcy_cam, which takes it in that cycle. This holds
when the FIFO holds no earlier record and neither side is in reset.
Otherwise the record is processed in the cycle after the record ahead of
it at the earliest. A test that needs one
outcome keeps a record's completion away from a cycle in which the two
cases decide differently, or accepts both.

A record processed in tick ``Q`` is decided at the first sample point ``D``
at or after ``Q`` (``D = Q`` when ``Q`` is a sample point), against the status
of the lane in frame ``D / 16``. The status includes every start, release
and staging that takes effect at ``D``, and a swap applied at ``D`` as
given in section 14.4. The steps of lane ``l`` after
``D`` take fixed ticks, whatever the other lanes do, as listed below.

.. list-table:: Decision schedule of lane l
   :header-rows: 1
   :widths: 24 76

   * - Tick
     - Step
   * - ``D + 1 + l``
     - ``e`` is formed from ``x`` of this tick
   * - ``D + 2 + l``
     - REFUSED or REJECTED is made
   * - ``D + 5 + l``
     - ``T*`` is written, and APPLIED or CLAMPED is made when ``T*`` equals ``T``
   * - ``D + 6 + l``
     - The new ``T*`` shows in ``CAM_TARGET`` and to the lane control
   * - ``D + 16``
     - The correction play starts when ``T*`` differs from ``T``

The window's other endings are made in the same slot. TIMEOUT is made in
tick ``S_e + 1 + l``. A lane start or release that takes effect at sample
point ``S`` ends the lane's window as REFUSED in tick ``S + 1 + l`` when the
window is open, waiting to open or settling. A merge donor that becomes
IDLE and a split partner that takes its part end position at ``S`` count as
a release and a start. A window whose record is
decided at ``S`` is REFUSED by the decision instead, in tick ``S + 2 + l``.
APPLIED or CLAMPED after a play
that ends at sample point ``G`` is made in tick ``G + 1 + l``, with the code
that the record's arithmetic gave. An outcome made in tick ``n`` is posted
in tick ``n + 1``, or later when other lanes post first, one lane per tick
and the lowest lane first. Each outcome that raises a fault requests it in
the tick it is made, and a stray record requests ``CAM_STRAY`` in the tick
it is processed.

A record processed in the last tick of its window, ``S_e``, is taken and
decided at ``S_e``, so the window does not time out. A record processed in
tick ``S_e + 1`` is stray.

The bound from a record to the update strobe of the first frame evaluated
with the moved trim is 96 cycles of ``i_clk`` for a record that finds the
FIFO empty, within the limit of 128 cycles. The worst case is processing
in cycle ``E0 + 2``, a decision 15 ticks later at ``D = E0 + 17``, the play
starting and ``T`` moving at ``D + 16``, and the frame after it, which is the
first evaluated with the moved ``T`` (section 14.3). Its strobe is 46 ticks
after its sample point ``D + 32`` (section 3.3), which is ``E0 + 95``.
``E0`` follows the camera edge by less than one cycle of ``i_clk``. The
earliest strobe is at ``E0 + 79``. A record
behind ``j`` others in the FIFO adds at most ``j`` cycles. The bound holds
when no command reaches the lane between ``D`` and ``D + 16``. A command
taken in that interval is staged, and the play waits for the lane's next
rest, as for any ``T*`` written while a lane moves (section 14.4). When the
command starts, the window ends REFUSED. When the command is dropped
instead, the play starts at the first sample point at which the lane rests
with current tables. A lane whose tables stopped being current while the
command was staged ends the window REFUSED at the first sample point at
which it rests again (section 14.4).

14.8 Trim rules
---------------

The trim and target of a lane follow the events listed below. Each takes
effect at the sample point of the event, or in the tick in which the lane
becomes IDLE for a clear, and shows from the next tick.

.. list-table:: Trim rules
   :header-rows: 1
   :widths: 34 66

   * - Event
     - ``T`` and ``T*``
   * - Reset, and every IDLE lane
     - Both zero
   * - A frame of a correction play
     - ``T`` moves toward the ``T*`` held before the sample point (section 14.4)
   * - ``LANE_RELEASE``, and the clear of an abort
     - Both set to zero. The electrodes then hold, so nothing jumps
   * - ``SPLIT``
     - The partner takes the splitting lane's ``T`` as its ``T`` and its ``T*``
       at the boundary of section 8.3. The splitting lane keeps its own.
       When two splits end at the same sample point, only the partner of the
       lower splitting lane takes a trim, and the other partner keeps zero
   * - ``MERGE``
     - The survivor keeps its own. The donor becomes IDLE and takes zero
   * - Abort
     - Both frozen from the sample point at which the abort takes effect
   * - Software write of ``CAM_TARGET_SET``
     - ``T*`` takes the written value, clamped, at the first sample point after
       the write is performed, unless an abort is active then. A record's
       ``T*`` written later in that frame replaces it
   * - ``TRIM_MAX`` lowered below ``|T|`` or ``|T*|``
     - Both kept. The new limit applies to the next write of ``T*``

A software write of ``T*`` opens no window and posts no result. A write
during a correction play is applied at the next sample point, the play then
moves ``T`` toward the new ``T*``, and a window that is settling posts the
outcome its record gave when the play ends.

An abort ends every correction window that a lane holds as ABORTED. For an
abort that takes effect at sample point ``S``, the outcomes are made in tick
``S + 1``, the first tick in which the abort is active, and posted one lane
per tick, lowest lane first. Arithmetic in flight is discarded. A
CAM_WINDOW accepted during the abort ends ABORTED in the tick it is
accepted.

14.9 Registers
--------------

The camera registers are placed at free addresses of the register map of
section 9.2 and are listed below. ``CAM_GAIN``, ``CAM_ERR_MAX``,
``CAM_TRIM_MAX`` and ``CAM_TRIM_STEP`` are shadowed and take effect at the
commit copy (section 9.1). The three limits are unsigned Q4.28 um and are
extended to the position format with 20 zero bits.

.. list-table:: Camera registers
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Access
     - Fields (reset value zero unless given)
   * - 0x0100
     - CAM_GAIN
     - RW Sh
     - 15:0 ``K``, unsigned Q1.15. A write above 0x8000 stores 0x8000
   * - 0x0104
     - CAM_ERR_MAX
     - RW Sh
     - 31:0 ``ERR_MAX``
   * - 0x0108
     - CAM_TRIM_MAX
     - RW Sh
     - 31:0 ``TRIM_MAX``. A write above 0x8000_0000 (8 um) stores 0x8000_0000
   * - 0x010C
     - CAM_TRIM_STEP
     - RW Sh
     - 31:0 ``TRIM_STEP`` (reset 1). A write of zero stores 1
   * - 0x0110
     - CAM_COUNT
     - RO
     - 15:0 stray records, 31:16 records dropped by a camera-side reset, each
       saturating at 65,535 and cleared only by reset
   * - 0x0140 + 16l
     - CAM_TRIM_LO, _HI (+0x04)
     - RO
     - ``T`` of lane ``l``, bits 31:0 and 63:32
   * - 0x0148 + 16l
     - CAM_TARGET_LO, _HI (+0x04)
     - RO
     - ``T*`` of lane ``l``, bits 31:0 and 63:32
   * - 0x01C0 + 4l
     - CAM_TARGET_SET
     - WO
     - 31:0 ``T*`` of lane ``l``, signed Q4.28 um, shifted left by 20 bits
       and clamped to ``TRIM_MAX`` when applied

A read of a ``_LO`` register latches bits 63:32 of the same value for the
``_HI`` register, as ``TICK_LO`` does, so a pair read across a sample point
is not torn. Each of the 16 pairs has its own latch, and a ``_HI`` read
returns the latched value, which is zero after reset. A ``TRIM_STEP`` of at
least one ulp keeps every play finite.

The shadowed camera registers read back their shadow copy (section 9.1),
with the limits of the table already applied to the stored value. Writes
to ``CAM_COUNT``, ``CAM_TRIM`` and ``CAM_TARGET`` are answered OKAY and
have no effect, and ``CAM_TARGET_SET`` reads zero. The addresses from
0x0114 to 0x013C and from 0x01E0 to 0x01FC stay unmapped.

14.10 Faults
------------

The camera faults take free codes of the 5-bit fault code of section 10 and
are listed below. Each has its bit in ``ABORT_ENABLE``, and the index is the
lane.

.. list-table:: Camera fault codes
   :header-rows: 1
   :widths: 6 22 18 54

   * - Code
     - Name
     - Index
     - Raised when
   * - 20
     - CAM_REJECTED
     - lane
     - A window ends REJECTED
   * - 21
     - CAM_REFUSED
     - lane
     - A window ends REFUSED
   * - 22
     - CAM_TIMEOUT
     - lane
     - A window ends TIMEOUT
   * - 23
     - CAM_STRAY
     - lane of the record
     - A stray record is processed

bcy_cam keeps one waiting fault per lane and code. A fault requested while
the same lane and code still waits is merged into it, so a burst of stray
records raises at least one ``CAM_STRAY`` and ``CAM_COUNT`` counts every
record. A fault requested in tick ``n`` waits from tick ``n + 1`` and is
offered to the fault arbiter from tick ``n + 2`` at the earliest. Waiting
faults are offered lowest code first and then lowest lane first, and each
is held until the arbiter accepts it.

bcy_cam is the tenth source of the fault arbiter (section 10), with order
9, after the TTL source. The round robin wraps from it to the DMA source.

14.11 Resets
------------

Each side of the camera FIFO has its own reset. A reset of one side is
carried to the other side through the synchronizers, so neither side takes
a reset pointer for a step of the other. While either side is in reset, or
until both have left reset with equal pointers and the other side has
acknowledged it, ``o_cam_ready`` is low. No port accepts a transfer while
the logic behind it is in reset. Either reset may be asserted at any time,
also while the other side is in reset or still recovering from its own. The
time from the release of a reset to the rise of ``o_cam_ready`` depends on
both clocks and is not fixed, so a camera must wait for ``o_cam_ready``. The
actions of each reset alone are listed below.

.. list-table:: Camera resets
   :header-rows: 1
   :widths: 18 82

   * - Reset
     - Action
   * - ``i_cam_rst_n`` alone
     - The records that the core side had not yet read are dropped and
       counted in ``CAM_COUNT``. Open windows keep running and end TIMEOUT
       unless a record arrives after the reset. ``T`` and ``T*`` are kept
   * - ``i_rst_n`` alone
     - The whole core is reset as in section 2.2, with ``T``, ``T*``, the
       windows and the counts cleared. The camera side drops the records it
       held, uncounted because the counts are reset with the core

A record offered in the first cycle in which ``o_cam_ready`` is high again
is accepted normally.

14.12 Convergence
-----------------

Let a lane's ion sit at ``x + T + s`` with a stray offset ``s``, and let the
camera report ``m = x + T_n + s + v_n`` for the ``n``-th record, where ``v_n``
is the measurement noise together with the quantization of ``m`` to Q16.32.
The trim that puts the ion at ``x`` is ``T_opt = -s``. Without clamping or
rejection, ``e_n = T_n + s + v_n`` and the floor adds ``d_n``, with
``0 <= d_n < 2^-48`` um, so the error ``E_n = T_n - T_opt`` follows::

    E_(n+1) = (1 - K) * E_n - K * v_n + d_n

For ``0 < K <= 1`` and ``|v_n| <= V`` for every ``n``::

    |E_n| <= (1 - K)^n * |E_0| + (1 - (1 - K)^n) * (V + 2^-48 / K)

so every ``|E_n|`` is at most ``max(|E_0|, V + 2^-48 / K)``, and the error
converges to within ``V + 2^-48 / K`` um. At ``K = 1`` the floor is exact, so
one record gives ``E_1 = -v_0``, and with no noise the ion sits at ``x``
within the quantization of ``m`` (``2^-32`` um). The bound holds while no
record is clamped or rejected, which is the case when
``|s| + max(|E_0|, V + 2^-48 / K) <= TRIM_MAX`` and
``max(|E_0|, V + 2^-48 / K) + V <= ERR_MAX``. Each record is taken only
after the previous play has settled, so every record sees ``T_n`` equal to
the ``T*`` of the record before it.
