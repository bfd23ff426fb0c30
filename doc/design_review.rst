.. ===========================================================================
.. design_review.rst : review findings on the plan and their cover
.. ===========================================================================

==============================
Boracay-ISS Design Review
==============================

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below gives a failing case that was
worked through the plan, its severity, the fix now in the design (or the
reason for none), and the test or run that covers it. The top-level cases
are run by ``make test``, the formal proofs by ``make formal``.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two ions in a convoy request in the same frame. Lane 0 holds 0-23 and asks for 0-35, lane 1 holds 24-47 and asks for 24-59. Lane 1 was blocked by the older request on electrodes it already held, a cycle was seen and nothing was granted.
     - high
     - A resource the requester holds never blocks it. The wait-for relation uses the same rule, and oldest first applies to free resources only.
     - top-level ``convoy_same`` case; ``a_oldest_first``, ``a_progress`` and ``a_deadlock`` proved by ``bcy_junction:prove`` at 4 lanes
   * - 2
     - A decision broadcast while an armed lane was staging, or while the sequencer stalled on a full queue, was missed and the wait hung. A branch issued before the next window opened used the previous window's result.
     - high
     - Windows are numbered per channel and the result entry becomes pending with the number at issue. Waits, branches and arms act on the entry's level for their window. Every window ends with a result.
     - top-level ``arm`` (decision before the grant) and ``window_overlap`` cases
   * - 3
     - Two loads into bank 0 and a swap were queued while a lane still played bank 0. The swap was applied before the loads ran, so they named the playing bank.
     - high
     - A swap is queued in order behind the loads and applied only when they have completed. A load's bank is checked at the head of the queue.
     - top-level ``swap_mid`` case
   * - 4
     - After a split the partner's electrodes were never settled and its position was stale, so its zone never gated. A merge was blocked by the donor's window and timed out.
     - high
     - The partner is reserved during the split, takes its part of the window with the descriptor's end position, and the settle frame covers the whole window. A merge treats the donor's electrodes as the survivor's own.
     - top-level ``split_merge`` case; the part and donor transfers proved by ``a_owner_source`` and ``a_grant_whole`` in ``bcy_junction:prove`` at 4 lanes
   * - 5
     - A TTL event issued after a wait carried a cursor from before the decision, so every feedback edge was late. The TTL budget left out the queues, the delay add and the compare.
     - medium
     - A resolved wait sets the cursor to the resolving tick plus an issue latency of 12. The due tick is computed at enqueue.
     - top-level ``ttl_latency`` case (14 cycles measured)
   * - 6
     - A trajectory ending exactly on the last knot gave index N, which had no row, so the held code came from the wrong row or a false outside fault was raised.
     - high
     - The grid is closed. Each electrode stores N + 1 rows, the last one the end knot.
     - locate unit test, top-level ``knots`` case
   * - 7
     - A commit that lowered a gate delay made two intervals overlap, so one photon was counted twice.
     - medium
     - The gate delay is latched at window open, and a window's first interval never starts before the previous one ends.
     - top-level ``gate_delay`` case; ``a_edge_once`` and ``a_no_overlap`` of the bcy_readout_chan proof, with 2 lanes and windows of up to 3 frames
   * - 8
     - With one 16-bit channel per beat a stream was busy every cycle, so one cycle of backpressure pushed the last beat past the strobe.
     - high
     - Beats carry two channels, so a frame is 8 beats per stream with slack before the strobe.
     - top-level runs with ``+dac_stress=1`` (inside the slack) and ``+dac_stress=2`` (beyond it)
   * - 9
     - Eight lanes through one locator needed 19 cycles in a 16-cycle frame.
     - medium
     - One locator pipeline per lane, which also locates staged start positions.
     - top-level ``lanes8`` and ``throughput`` cases, synthesis timing run
   * - 10
     - A lane in HOLD keeps its window, so two lanes that each asked for the other's electrodes waited forever. Releasing the window after the settle frame was proposed.
     - medium
     - Not adopted, because a released window lets another lane drive the electrodes under a resting ion. Such a cycle needs two requests on a collision course and raises a deadlock fault, and lanes crossing at a junction are ordered oldest first.
     - top-level ``junction_cross`` and ``collision`` cases; ``a_deadlock`` proved by ``bcy_junction:prove`` at 4 lanes
   * - 11
     - A rounded-down reciprocal of unstated format and a truncated fraction gave errors of up to 12 ulp.
     - low
     - The reciprocal is normalized with a shift, the full offset is multiplied, and the fraction is rounded to nearest and saturated.
     - locate unit test, top-level ``accuracy`` case
   * - 12
     - The plan said a grant never overwrites another lane's entry, but a merge moves the donor's window.
     - low
     - Split and merge are named transfers, and the ownership property allows exactly those.
     - arbiter checker bound in the ``junction_tie`` and ``split_merge`` runs; ``a_no_steal``, ``a_owner_source`` and ``a_grant_whole`` proved by ``bcy_junction:prove`` at 4 lanes
   * - 13
     - Frame F + 1 fanned out 16 cycles after F and sent its first beat one cycle before the strobe of F, so a DAC with one input register per channel applied a mixed frame.
     - high
     - A frame's beats are sent only between the strobe of the previous frame and its own strobe, so every strobe applies codes of one frame.
     - stream-rule and frame checks of every top-level run, and the DAC frame checker bound in simulation; ``a_strobe_one_frame`` and ``a_no_early_beat`` of the bcy_dacout proof, at 2 streams of 2 beats
   * - 14
     - Lane 0 rests on 0-3 and asks for 0-11, lane 1 rests on 4-7 and then asks for 4-15. Lane 1 was blocked by lane 0's older claim on the free 8-11 while lane 0 waited for lane 1, and a false deadlock was raised.
     - high
     - An older request's claim on free resources is ignored when that request waits, over hold edges, for the younger lane. The wait-for relation uses the same rule.
     - top-level ``convoy`` case; ``a_oldest_first`` and ``a_deadlock`` proved by ``bcy_junction:prove`` at 4 lanes
   * - 15
     - A coefficient load failed halfway, the queue went on, and the following swap put a partly loaded bank into play.
     - high
     - After a failed or refused load the DMA discards loads up to the next swap and cancels that swap with a fault, so the bank pointer is unchanged.
     - top-level ``dma_error`` case and ``+test=dma_error`` run
   * - 16
     - Opening window 2 on a channel overwrote the only result register while a branch still waited for window 1, so the sequencer hung.
     - high
     - Each channel keeps four result entries indexed by window number. A wait, branch or arm that names an overwritten window ends with a fault.
     - top-level ``window_overlap`` case
   * - 17
     - An underrun before the first swap started an abort whose ramp used uninitialized safe codes and step limits.
     - medium
     - A calibration-valid flag is cleared by reset and set by the first swap that brings calibration into play. Until then no frame is sent, no underrun is detected and an abort holds every code.
     - top-level ``early_backpressure`` case
   * - 18
     - A partial frame was dropped after an underrun and the next beat landed in the wrong DAC channels, because beats carried no channel index.
     - medium
     - Beats carry the channel-pair index on ``o_dac_pair``, so a DAC loads each beat into its own channels. A beat already offered stays valid until accepted.
     - top-level run with ``+dac_stress=2`` and the stream checker; ``a_restart_pair0``, ``a_pair_order`` and ``a_beat_held`` of the bcy_dacout proof, at 2 streams of 2 beats

2 Review of later changes
=========================

The pipelined table write bus, the timebase load, the clamp records, the
command buffers, the lost-window rule and the photon counts were reviewed in
the same way after they were specified, and the corner cases of the first
release were worked through the specification and the RTL before it was
frozen. The findings are listed below.

.. list-table:: Findings on later changes
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - Run 1 halts with a long window open on channel 1 (window 1). Run 2 issues window 1 again on that channel, which waits behind the old one, and a wait with back 0 on it. The old window decides, its decision is written into the entry of the same number, and the wait resolves on the previous run's decision.
     - high
     - Window numbers count per channel from reset and never restart at ``CTRL.RUN``. The loss rule keeps its count of windows issued since ``CTRL.RUN``.
     - top-level ``run_renumber`` case
   * - 20
     - Run 2's first window on a channel waits in the window buffer while an arm on it checks the channel's entry, which still holds a higher window number from run 1. The arm posts ``RESULT_LOST`` falsely, or starts on an old decision of the same number.
     - high
     - Fixed with row 19. Since row 29 the entry is read only for equality and only once the named window has left the window buffer, so an entry of an earlier run is never consulted.
     - top-level ``run_renumber`` case
   * - 21
     - A tick load lands about 4 ticks before a sample point while a lane is staged and granted for that sample point. The lane's start compare uses a copy of the tick that follows the load two cycles late, so the lane starts at once, where section 3.1 says it waits for the new tick.
     - medium
     - The load takes effect seven cycles after its write, and the lane, late-start, TTL and cursor compares take copies of the tick that lead it, so every compare sees the load in its own cycle (interface specification, section 3.1).
     - top-level ``tick_load_edge`` case (a load in each of the six ticks up to a sample point, with a staged and granted lane, a waiting window and queued TTL events); assertions ``a_tick_ahead``, ``a_sample_tick`` and ``a_lead_tick``
   * - 22
     - A gate delay lowered between two back-to-back windows leaves the newer window's first intervals blind, and each of them is closed with a count of zero, which moves the SPRT towards DARK.
     - medium
     - An interval that begins before the end of the channel's previous interval is blind. It counts nothing, does not update the SPRT and is not an open frame, and the window keeps its frames (interface specification, section 8.4).
     - top-level ``gate_blind`` and ``cut_short`` cases; ``a_blind_no_count`` and ``a_blind_no_update`` of the bcy_readout_chan proof
   * - 23
     - A ``BRANCH`` followed by a ``LANE_START`` reaches the first strobe of the selected primitive more than 64 cycles after the decision, because the command must first stage.
     - medium
     - The 64-cycle limit applies to ``LANE_ARM``, which stages both candidates before the decision (45 cycles). The ``BRANCH`` path has its own bound of 84 cycles in section 12 of the interface specification.
     - top-level ``arm`` case (45 cycles) and ``branch_strobe`` case (67 to 84 cycles over all 16 phases of the decision)
   * - 24
     - Eight lane commands leave the sequencer back to back for one sample point. Descriptor reads are one lane at a time, so the last lane is ready about 21 cycles after its own staging time and can miss the sample point, which the text did not bound.
     - medium
     - Descriptors are read oldest request first, and section 8.1 gives the tick by which each of several lanes is ready. A start later than its timestamp allows is counted in ``LATE_START`` and can post the ``LATE_START`` fault.
     - top-level ``lanes8_lead`` (all eight start in one frame) and ``lanes8_late`` (late starts counted and faulted) cases
   * - 25
     - Section 7.4 gave two completion times for a calibration load (4 and 5 cycles after its last read beat).
     - low
     - Every load completes 5 cycles after its last read beat.
     - top-level ``swap_after_load`` case
   * - 26
     - Section 8.5 said an entry is written when its window opens, sections 6.2 and 8.3 when it leaves the sequencer's buffer.
     - low
     - The sections now agree on the cycle the RTL uses.
     - top-level ``arm_lost_wait`` case
   * - 27
     - An abort while a lane plays the fill bank, with a load into that bank queued, and an arm dropped at a sample point while a swap waits for its reference, have no stated end of the bank reference.
     - low
     - Section 7.4 gives the last tick of every reference. Frozen lanes drop theirs at the abort's sample point, so a waiting swap applies there, and a dropped arm lets it apply at the sample point of the drop.
     - top-level ``abort_swap``, ``abort_load`` and ``arm_drop_swap`` cases
   * - 28
     - A burst of late commands of two kinds makes a unit owe 248 late faults, and the sequencer stalls on it, which section 6.1 did not state.
     - low
     - Section 6.1 now states the stall.
     - top-level ``late_owed`` case (the issue rate stays within the bound that the stall gives, and no late fault is lost beyond the dropped count)
   * - 29
     - An arm waits in its lane's queue while 512 later windows of its channel are issued and decided. Window 513 has the arm's window number modulo 256 and takes its entry, and the lane starts on window 513's decision. Separately, 252 aborts each drop a window of one channel from the window buffer, after which a window's entry holds an older number that compares as newer modulo 256.
     - high
     - Window numbers are compared only for equality. Every holder of a wait, branch or arm follows the pending marks of its channel, knows when its window has left the window buffer, and reads the entry only after that. A later mark on the same entry makes the reference lost (interface specification, sections 6.2 and 8.3).
     - top-level ``arm_lost_many`` and ``window_drops`` cases; assertions ``a_exec_seen``, ``a_lane_head_seen`` and ``a_seen_entry_held`` in bcy_seq_window and bcy_junction_arm
   * - 30
     - An abort starts at the first sample point after the previous abort's clear, with every electrode already at its safe code. ``ABORT_DONE`` shows 17 ticks after the sample point, and a clear accepted then ends the abort before its own ramp has run.
     - medium
     - ``ABORT_DONE`` is set no earlier than tick ``16F + 39`` of an abort at ``16F`` (``16F + 34`` before the mixing stage of release 1.3), after the first ramp frame has been computed, and a clear is ignored until then (interface specification, section 11).
     - top-level ``abort_clear_early`` case (a clear in each of the first 20 ticks and at ``16F + 37`` ignored, at ``16F + 38`` accepted); abort-length checks of the bcy_fb proof
   * - 31
     - Section 8.4 did not say whether a window that decides in one of its last three frames stays open past its last frame, nor whether the interval cut short by an early decision counts as the channel's previous interval.
     - low
     - A window is never open after its last frame. An interval that has begun when its window's result is posted is the channel's previous interval, with its nominal end.
     - top-level ``early_close`` and ``cut_short`` cases, each of which fails under the other reading in the reference model
   * - 32
     - With the sequencer halted, an instruction load is queued and ``CTRL.RUN`` is written before the load completes. The sequencer starts while instruction words are still being written and runs a partly loaded program.
     - high
     - ``CTRL.RUN`` is ignored while a load into the instruction memory is queued or in progress (interface specification, section 6.1).
     - top-level ``run_load`` case; assertions ``a_imem_load_halted`` and ``a_imem_write_halted`` in bcy_regs_dma

3 Review of the two-pole line filter
====================================

The two-pole line filter of release 1.1, with its three taps and two settle
frames, was reviewed in the same way before design work. The findings are
listed below.

.. list-table:: Findings on the two-pole line filter
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - Taps (4, -4, 1) and the last three frames of a trajectory at ``h`` = 998, 1000 and 1002. With one settle frame the electrode is evaluated once more at the endpoint, gives 4 × 1002 − 4 × 1002 + 1000 = 1000 and holds it 2 LSB off the endpoint. The accuracy check cannot see it, because the model applies the same taps.
     - high
     - Two settle frames, after which both previous Horner values equal the endpoint value. The split partner's part of the window is evaluated in both, and a lane's bank reference lasts until the second ends (interface specification, sections 4.2, 7.4 and 8.3).
     - top-level ``settle_two_pole`` case (coasts, a split and a merge that stop dead at full speed, the held codes through the line filter check, a start stamped for the end of the first settle frame), which fails on a design with one settle frame; ``swap_poles`` case (a swap between the two settle frames and a load that waits for the second)
   * - 34
     - Taps rounded one by one can sum to one LSB of their format more or less than one (poles of 0.3 and 0.2 with each tap truncated, for example), which gives a static error of 0.9 LSB at code 30,000.
     - medium
     - Stored taps sum to exactly one. Software rounds ``f0`` and ``f2`` and sets ``f1 = 2^15 - f0 - f2``, and the reference model refuses a case that loads a record whose taps do not sum to one (interface specification, section 4.5).
     - top-level ``full_scale_rest`` case (codes of about 30,000 and -30,000 at rest on taps whose one-by-one rounding would not sum to one, line filter check)
   * - 35
     - The fraction error of ``u`` is multiplied by the tap sum ``|f0| + |f1| + |f2|``, which is 9 with both poles at 0.5, three times that of the first release, so more codes differ from round-to-nearest.
     - medium
     - The fraction term is named as the dominant error of the accuracy budget. The two-pole accuracy run keeps the primitives and swings of the single-pole run, and a shortfall is fixed with a finer ``u`` in ``bcy_locate`` and ``bcy_horner``, never with a smaller test swing.
     - top-level ``accuracy_two_pole`` run (share of codes equal to round-to-nearest printed, at least 99.5% required) and ``throughput_two_pole`` run
   * - 36
     - A third product after the Horner result would lengthen the post-processing path by its own stages and move every strobe, the decision-to-strobe figure and the gate phase, with single-pole calibration too.
     - low
     - The history term ``f1 * hp1 + f2 * hp2`` depends only on earlier frames and on the taps of the owning lane, so it is computed during the 12 Horner cycles. After the Horner result the path keeps one product and one add at full width, and every latency of the specification is unchanged.
     - strobe timing and lane start frames of every top-level run, unchanged in ``smoke.1`` and ``lanes8.2``; decision-to-strobe runs ``arm.21`` (64-cycle limit) and ``branch_strobe.111`` (84-cycle limit, 89 cycles since the mixing stage of release 1.3); synthesis timing run of ``bcy_post`` (``make synth``, worst endpoint +90.4 ps, no failing endpoint)

4 Review of run-time time scaling
=================================

The time scaling of release 1.2, with its rate field, exact jumps and the
longer staging at rates above one, was reviewed in the same way before
design work. The findings are listed below.

.. list-table:: Findings on run-time time scaling
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 37
     - ``r = 64`` on segments of ``n = 48``. The third jump lands exactly on the end of segment D. With one boundary per frame the next frame spends its boundary on leaving D at zero steps, stops at the end of E, and every later frame stops short, so the primitive takes 59 frames instead of 45.
     - high
     - Every segment but a trajectory's last must have ``n >= r``. A segment that ends exactly at the end of a frame is left at the start of the next frame by a load that is not a crossing, so that frame plays its whole rate. A frame never leaves more than one segment, and a shorter segment makes frames stop at its end and posts ``SHORT_SEGMENT`` once per primitive (interface specification, section 4.2).
     - top-level ``rate_endpoints`` run (segments of exactly ``r`` and of multiples of ``r`` at several rates, frame counts and start ticks against the model) and ``rate_short`` run; bcy_traj unit test (exact landings and every crossing offset)
   * - 38
     - A ``LANE_START`` that leaves the sequencer 22 ticks before its timestamp starts on time in release 1.1. If staging always computed the first jump, the start would slip one frame and be counted late, so programs of release 1.1 would not play unchanged at ``r = 1``.
     - high
     - At ``r = 1`` the first step stays one add in the start frame, so staging and start ticks are unchanged. At ``r > 1`` staging takes ``D`` more ticks (64, or 96 for ``LANE_ARM``), and the bound of a ``LANE_START`` after a ``BRANCH`` becomes 148 cycles (interface specification, sections 8.1 and 12).
     - every run of release 1.1 unchanged at ``r = 1``; ``rate_stage8`` runs at ``r = 1`` and ``r = 64`` against the ready ticks; ``rate_branch`` run against the bound of 148 cycles
   * - 39
     - ``r = 16`` with 5 steps left in segment A. Three products end A and the jump of 11 in B needs six more, nine in all. A 16 x 16 multiply takes most of a cycle and joining its pieces is a 64-bit add, so the multiplier cannot be two stages.
     - medium
     - Nine products per frame, 18 for the staging of an arm, on a three-stage 64 x 16 multiplier per lane, which runs one frame ahead of the locator.
     - top-level ``rate_lanes8`` run (a boundary in every frame of all eight lanes for 10,000 frames); synthesis run with the worst path of bcy_traj reported
   * - 40
     - Staging and the run-ahead find a short frame before it plays. An arm whose DARK candidate stops short in its first frame, decided BRIGHT, would post a fault, or abort, for a primitive that never plays, and an abort between the detection and the short frame would show discarded work.
     - medium
     - ``SHORT_SEGMENT`` is posted in the fan-out cycle of the short frame, only for a started primitive whose frame becomes current (interface specification, section 4.2).
     - top-level ``rate_arm`` run (an unselected candidate with a short first segment) and ``rate_abort_short`` run, both checking the fault queue against the model

The review found no fault in the jump identity in 64-bit wrap-around, the
widths of ``C(k,2)`` and ``C(k,3)``, the free bits of the four lane commands,
the decision-to-strobe path of an armed start, one segment read per lane and
frame for tables with ``n >= r``, or freeze, bank references and swaps.

5 Review of crosstalk compensation
==================================

The crosstalk compensation of release 1.3, with its mixing stage, neighbor
values, resting electrodes and the longer post-processing latency, was
reviewed in the same way before design work. The findings are listed below.

.. list-table:: Findings on crosstalk compensation
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - Coupling of -0.05 at offsets of 1 and 2 with every ``h`` near 10,000. Lane A ends beside moving lane B. Its electrodes 46 and 47 offer ``h`` while evaluated and their ``w`` once held, so ``w`` of electrode 48 of lane B jumps by 200 codes, and by 800 after taps of (4, -4, 1), with no drive changed. A held ``w`` near the format limit would also push a later ``w`` past its range.
     - high
     - Every neighbor value is in planned units: ``h`` when the neighbor is evaluated and its last Horner value ``hl`` when it is not. ``hl`` never exceeds the largest ``h``, so one more integer bit holds ``w`` (interface specification, section 4.5).
     - top-level ``restart_couple`` run (a lane ending and restarting beside a moving lane, codes against the model, board check on the moving lane's electrodes); bcy_post unit test (each kind of neighbor value)
   * - 42
     - After an abort and a clear, electrodes 48 and 49 rest at safe code 5,000 with empty history. A lane restarted over 40 to 47 sees them as zero, 500 codes off at electrode 47 for as long as they stay idle, and a step of 2,000 codes after the taps when they are next evaluated.
     - medium
     - Each electrode has a 16-bit rest value in its calibration word, which software sets to the planned value of its safe code. It is the neighbor value of an electrode with empty history. The reset case is stated (interface specification, sections 4.5 and 5.5).
     - top-level ``abort_couple`` run (an abort during a junction pass, a clear and a restart of one lane with its neighbors left idle, codes and rest values against the model; the idle neighbors are unowned, so the board bound does not apply in those frames); bcy_post unit test (rest values after reset and after an abort)
   * - 43
     - Lane A rests in HOLD over 40 to 47 while lane B shuttles away from 48. The compensation needed at 47 changes by 500 codes and none is applied, so the resting ion's potential drifts. The lane still owns its window, so the rule that unowned electrodes hold does not forbid an update.
     - medium
     - After its settle frames, every electrode that a lane owns but does not play, whose history is not empty and whose coupling in bank ``P`` is not all zero, is post-processed in every frame from ``hl`` with the calibration of bank ``P``, with no Horner slot, no table read and no bank reference. Unowned electrodes still hold (interface specification, section 4.5).
     - top-level ``rest_couple`` run (a lane resting beside a moving lane, board check on the resting electrodes, and a bank swap with other coupling while it rests); bcy_post unit test (resting records)
   * - 44
     - Electrode 100 is channel 8 of stream 4, and its neighbors on the same DAC array are electrodes 88 and 112. Offsets of at most 8 could not name them.
     - medium
     - Offsets from -16 to 16, which the three-slot window already holds, with a 5-bit offset code and a 32-input multiplexer per term (interface specification, section 5.5).
     - bcy_post unit test (every electrode with every offset code); top-level ``offsets_couple`` run (offsets of 12 and 16, terms across slot edges and outside the electrode range)
   * - 45
     - The coupling multiplies the error of ``u`` by ``1 + sum |c|``, which is 1.2, and resting electrodes beside moving ones now carry it too.
     - low
     - The two-pole runs showed about 0.03% of codes off round-to-nearest, so a factor of 1.2 fits. The coupled accuracy run is built first at the two-pole swings, and a shortfall is fixed with a finer ``u``, never with a smaller swing or weaker coupling.
     - top-level ``accuracy_couple`` run (share of codes equal to round-to-nearest printed, at least 99.5% required) and ``throughput_couple`` run

The review found no fault in the worst decision-to-strobe path of an armed
start (63 cycles with five cycles of mixing, so the mixing may not take
longer), the TTL path, a uniform shift of beats and strobe that keeps five
cycles of skid slack, the underrun handling, the slot and pipeline indexing of
the neighbor window, the order of a history write and the next frame's read,
the widths of coefficients and products, or split, merge and the choice of
bank per owner. The four products of an electrode stay in carry-save form and
are resolved once, because a carry-propagate add of about 50 bits in one
stage is marginal at the slow corner.

6 Review of camera correction
=============================

The closed-loop endpoint correction, with its camera port on a second clock,
the lane trims seen by the locators, the correction play of lane control and
the correction windows, was reviewed in the same way before design work. The
findings are listed below.

.. list-table:: Findings on camera correction
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 46
     - Lane 0 stages on bank 0, plays and rests. Software swaps to bank 1, rewrites bank 0 with new tables and swaps back. A camera record arrives, the latched bank 0 equals ``P`` again, and the correction play evaluates old row bases in new coefficients under a resting ion.
     - high
     - Each lane keeps a bank-current bit that staging sets and every applied swap clears. A correction play needs it, and a record decided without it is REFUSED (interface specification, section 14.4).
     - top-level ``cam_swap_twice`` case (two swaps and a rewrite between a lane's rest and its record, REFUSED with codes held) and ``cam_no_swap`` case (APPLIED)
   * - 47
     - After 13 records both FIFO pointers are 13. ``i_cam_rst_n`` alone clears the write pointer, the core side still holds 13, sees 3 entries and replays records it already took, as strays or, after a window number wraps, as corrections. ``i_rst_n`` alone fails the same way, and the reset pointer jumps several Gray codes in one edge.
     - high
     - Each reset is carried to the other side through the synchronizer wrapper. The side not in reset counts what it held as dropped, resets its own pointer and ignores the other's, and ``o_cam_ready`` stays low until both sides are out of reset with equal pointers and the acknowledgment has returned (interface specification, section 14.11).
     - bcy_cam unit test (each reset alone in mid-traffic and a transfer in the first cycle after each, no replay and drops counted against the C reference); two-clock proof of bcy_cam_fifo with a reset of either side at any step (bounded, a second reset of the same side during its own recovery excluded, formal README section 4.9); top-level ``cam_reset_cam`` case (a camera reset in mid-traffic against the model). A top-level case of a core reset alone in mid-traffic is not written yet
   * - 48
     - Lane 4 rests at 200 um with ``T = -3`` um and starts an approach whose grid begins at 200 um. The start is located at 197 um, clamped and faulted, the well sits 3 um off for several frames and then jumps, and this repeats on every later primitive.
     - medium
     - ``T`` stays with the lane, so every primitive that a trimmed lane plays must extend its grid by at least ``TRIM_MAX`` beyond its start and end positions. The specification states it as a descriptor rule, and the case generator builds the margin into every primitive of a case with trims (interface specification, section 14.3).
     - top-level ``cam_trim_chain`` case (a trimmed lane playing several primitives in sequence with no ``OUTSIDE_GRID``) and ``cam_no_margin`` case (one descriptor without the margin, clamped and faulted against the model)
   * - 49
     - Software writes ``T* = 0.5`` um during a 400-frame transport, and ``T`` moves each frame. The next command is staged at frame 20 with ``T = 0.078`` um, the transport ends at ``T = 0.5`` um, and the new primitive's first frame puts the well 0.42 um back.
     - medium
     - ``T`` moves only in the frames of a correction play, and no command of a correcting lane is staged, so ``T`` is constant from a candidate's staging to its start. A target written while the lane moves waits until it rests (interface specification, sections 14.3 and 14.4).
     - top-level ``cam_target_transport`` case (a write of ``T*`` during a transport with the next command staged, no jump at the start and the correction played at the next rest, against the model)
   * - 50
     - Lane 5's record closes window 12 and its correction play runs for 200 frames. At frame 50 a merge names lane 5 as donor, is accepted because the donor is in HOLD with nothing staged, and lane 5 goes IDLE. Window 12 never settles, cannot time out because it is closed, and a wait on it hangs.
     - medium
     - A merge whose donor is correcting waits until the donor's play and settle frames end, as a command to a correcting lane does, so the window reaches its result first (interface specification, section 14.4).
     - top-level ``cam_merge_donor`` case (a merge issued during the donor's correction play, the donor's result posted before the merge and the sequencer's wait resolving), which fails today because the specification leaves open in which frame the waiting merge starts (README, known issues)

The review found no fault in the bound from a record to the strobe of the
first frame evaluated with the moved trim, the two-stage add of ``x + T``
inside the hand-off slack of a start frame at one fine step per frame, the
armed start of 63 cycles (a resting lane's trim is fixed before any decision),
flops for the FIFO, the trims and eight more result sources, the 60 record
bits in 64, convergence within one ulp at a gain of one without noise, a
correction play beside a pending swap, release, clear and split hand-over
moving no code, or stale records after a start or release being refused.

7 Review of release 1.3
=======================

Release 1.3 was read as a whole after it was built: the mixing window, the
carry-save products and their sum, the neighbor table and resting decision,
the refill allowance of the segment buffer, the test lists, the mutant table
and its waivers, the layout settings and the equivalence scripts. The
findings that needed a fix or a new check are listed below.

.. list-table:: Findings on release 1.3
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 51
     - bcy_regs, laid out from the release 1.3 RTL, failed hold at the fast corner by 39.2 ps with the default repair margin and by 44.4 ps with 20 ps, on about 3,000 outputs driven straight from registers. The port clock kept the tree's arrival at the slow corner (301.9 ps) at both corners, while the tree reaches the registers after about 161 ps at the fast corner, so every such output looked 140 ps early and the hold repair ran out of buffers.
     - high
     - In the layout runs the port delays count from the clock pin of one register of the unit (``-reference_pin`` in the constraints file), so the port clock takes the tree's own arrival at each corner in every step, the hold repair and the final reports included. The port delays, margins and period are unchanged. The hook that aligned a virtual port clock was dropped, and so were the hold margins of bcy_seq, bcy_junction, bcy_traj and bcy_regs, which meet hold with the default margin.
     - ``make pnr`` of every unit (bcy_regs meets hold at the fast corner by +18.1 ps, and the corner report shows the port clock inside the tree's range of arrivals at each corner) and ``make equiv`` of every routed netlist
   * - 52
     - Mutants M33 (the ramp-done flag of bcy_post following the abort's age alone) and M56 (a lane's evaluate flag kept through an abort ramp) were killed only by assertions of the design (``a_done_after_ramp_frame``, ``a_no_read_write_collision``). A run without those assertions missed both.
     - medium
     - The testbench compares ``STATUS.ABORT_DONE`` with the model in every tick, and each lane's evaluate flag with the electrodes the model evaluates at every fan-out. M33 runs against ``abort_pass``, whose ramp takes 10 frames. M56 changes no output of the block, so its nearest observable effect, the evaluate flag, is checked.
     - ``make mutants MUTANT_ROWS=M33,M56 MUTANT_NO_ASSERT=post,junction,horner`` (both killed by the testbench checks with the assertions of those units compiled out); top-level ``abort_pass`` and ``abort_load_coef`` runs
   * - 53
     - With the mixing, the last calibration read of a lane's last settle frame comes 19 cycles after the sample point that ends its bank reference. The margin to the first write of a load that waited for that reference was never derived, and only ``a_cal_write_unread`` checked it. No case placed a calibration load's first write or its last beat at the limit, and one waiting load's start tick was checked per case.
     - medium
     - The interface specification (section 7.4) derives the margin. The load starts at ``R + 17``, offers its first address at ``R + 19``, has its first beat accepted at ``R + 20`` at the earliest, and a word is written at the earliest three cycles after its beat, so the first write comes at ``R + 23``, four cycles after the last read at ``R + 19``. The testbench can hold the last beat of a load of any table to a chosen tick. No RTL change.
     - top-level ``cal_early_couple`` (first beat at ``R + 20``, margin measured at 4 cycles), ``cal_late_couple`` (last beat six ticks before its swap's sample point, codes against the model), and the start tick of every waiting load with a margin of at least 4 cycles in ``cal_edge_couple``, ``abort_load``, ``load_wait`` and ``swap_mid``
   * - 54
     - ``swap_poles``, ``swap_same_frame`` and ``swap_tick_after`` took a lane command inside the completion window of a 192-word calibration load that no read closed, and ``arm_lost_wait`` left the order of two descriptor requests to the model. Each passed only because the testbench's host memory was fast, and the model's count of such ambiguities was printed but never checked.
     - medium
     - The three swap cases issue the command, and the ``STATUS.BANK`` read, after the swap's latest sample point. ``arm_lost_wait`` issues lanes 1 and 2 one frame later. The testbench fails any run whose model counts a timing ambiguity.
     - every top-level run; the earlier ``swap_poles`` fails the new check
   * - 55
     - At ``r > 1`` a plan uses only the segments that one refill a frame is sure to have brought. If a refill were served later than that rule assumes, behind the prefetches of the other seven lanes or behind staging reads, a lane would step with a segment it does not hold. The bound on the wait was argued, not proved.
     - medium
     - No RTL change. The wait of a refill at the segment port is proved to be at most 7 cycles with free lanes and staging reads, and the interface specification (section 4.2) derives from it that the refill requested at tick ``16F + 2`` is read by tick ``16F + 11``, six ticks before the next plan at ``16F + 17``.
     - ``a_refill_wait`` proved by ``bcy_traj:refill`` (k-induction, depth 2, 8 lanes); ``bcy_traj:cover`` reaches the 7-cycle wait on every lane; the checker is bound in the ``traj`` unit test and in ``rate_refill``

8 Second review of release 1.3
==============================

Release 1.3 was read again against the interface specification with legal
input that meets on shared state: timeouts of many channels against one
fault arbiter, decisions against grants and drops, clears against waiting
faults, long abort ramps, resets of one cycle and hold between the layouts
of different units. The findings are listed below.

.. list-table:: Second findings on release 1.3
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 56
     - One-frame windows on all 32 channels that never open a gate end TIMEOUT faster than the fault arbiter takes them. The 2-bit owed count of a channel wraps, and its faults are neither queued nor counted as dropped.
     - high
     - A window that ends TIMEOUT keeps its place until its ``READOUT_TIMEOUT`` is accepted, so a channel owes at most two, and the fault is offered from the tick of the post (interface specification, sections 6.1 and 8.4).
     - ``a_owed_no_wrap`` and ``a_places_bound`` in every run, ``bcy_readout:prove``, top-level ``readout_flood``, ``readout_flood_late`` and ``readout_flood_abort`` (the last fails on the earlier RTL)
   * - 57
     - An arm whose waiting request is dropped with ``ACQUIRE_TIMEOUT`` in the frame of its UNDECIDED result posts both faults, and an arm disarmed in phases 10 to 15 is still granted at the boundary and keeps electrodes it no longer needs.
     - high
     - A grant, a drop and its fault land only on a request that its lane still stages, and a disarm in the tick of a drop wins (sections 8.2 and 13).
     - ``a_grant_standing`` and the drop check proved by ``bcy_junction:prove``, top-level ``disarm_timeout_10``, ``disarm_timeout_13``, ``disarm_timeout_16`` and ``disarm_grant`` (all fail on the earlier RTL)
   * - 58
     - A ``CTRL.CLAMP_CLEAR`` acting in the cycle in which a pending clamp fault moves into bcy_post's output register clears its sticky bit, and a second fault of the electrode can then be raised while the first waits.
     - medium
     - The clear keeps every pending bit whole in that cycle.
     - ``a_out_sticky`` and ``a_raise_unmerged`` in every run, top-level ``clamp_clear_p2``, ``clamp_clear_p8`` and ``clamp_clear_p14`` (all fail on the earlier RTL)
   * - 59
     - After a ramp of more than one frame ``STATUS.ABORT_DONE`` rose up to 10 ticks before ``16G + 39``, and the testbench accepted a flag up to 15 ticks early.
     - medium
     - The flag rises only in the fan-out tick of a ramp frame, and the testbench checks it at the exact tick.
     - top-level ``abort_done_ramp``, and ``abort_pass`` and ``abort_load`` with the exact check (all fail on the earlier RTL)
   * - 60
     - After a reset of one cycle, assertions that compare values sampled before the reset edge, or that run forward from it, fire although every output is correct.
     - medium
     - Such assertions are held off for the cycles after a reset begins, or take the sampled reset in their antecedent.
     - top-level ``smoke`` (seeds 220 and 221), ``reset_couple`` (seeds 222 and 223) and ``lanes8`` (seed 224) with one-cycle resets at set frame phases (all fail on the earlier RTL)
   * - 61
     - Every unit assumes its inputs change at least 50 ps after its own reference register's clock, and no driving unit's layout guarantees it, so hold between units is checked by no run.
     - high
     - The paths between the routed units are timed on the assembled design with the top clock aligning the units' reference registers. Hold has no negative slack at BC over all twelve units (worst +23.9 ps).
     - ``make between``
   * - 62
     - A ``DEADLOCK`` found at a frame's snapshot was raised even when one of its lanes had withdrawn its request by the raise tick, so the fault named a cycle that no longer stood.
     - medium
     - A ``DEADLOCK`` is raised in phase 12 only when every lane of its cycle still stages its request in that tick. A cycle that loses a lane, and every cycle joined to it through shared lanes, is evaluated again at the next snapshot (interface specification, sections 8.2 and 13).
     - ``a_deadlock_standing`` in every run, ``a_deadlock`` proved by ``bcy_junction:prove``, top-level ``deadlock_withdraw`` (fails on the earlier RTL) and ``deadlock_withdraw_three``
   * - 63
     - When the window issued four after another takes their shared result entry before the earlier window's UNDECIDED result is posted, as a gate delay lowered between them allows, the assertion ``a_decision_written`` of bcy_junction fires although the entry correctly keeps the later window.
     - low
     - The assertion compares a broadcast decision with the result file only while its window still holds its entry.
     - top-level ``arm_lost_grant`` and ``arm_lost_grant_odd`` (both fail on the earlier assertion)
   * - 64
     - The model never posted an ``ACQUIRE_TIMEOUT`` that landed in phase 11 before an abort requested in phases 12 to 15, and granted an arm at the sample point at which it was found lost.
     - medium
     - The model arbitrates a frame before the abort of its sample point starts, grants nothing at that sample point, and neither grants nor drops an arm found lost.
     - top-level ``drop_abort_p12``, ``drop_abort_p15``, ``drop_abort_fault``, ``arm_lost_grant`` and ``arm_lost_grant_odd``
   * - 65
     - Cover points that use ``$changed`` or ``$rose`` could score a hit across a reset of one or two cycles.
     - low
     - They count only after the reset has been sampled high on two edges in a row.
     - ``make coverage`` (every cover point still hit, with unchanged counts)
   * - 66
     - A path from a fault valid into bcy_fb ran through its fault ready, bcy_readout's window ready and bcy_seq's window accept back into bcy_fb's result file in one cycle, and missed setup between the routed units by 41.5 ps.
     - high
     - bcy_fb registers the pending mark of a window and lays it over its entry for the one cycle before the entry takes it, so every output of bcy_fb is as before.
     - ``make between``, and every top-level run
   * - 67
     - The synthesis of the full top missed the clock by 178.6 ps in multiplier stages that meet it in every unit alone. One control path of bcy_cam missed the synthesis aim of 85% of the period, and the default build then relaxed every path of the core clock by as much.
     - medium
     - The top is built at high effort, which also makes the default build and keeps the better of the two.
     - ``make synth``
   * - 68
     - The waiting count of ``LATE_START`` faults of a lane wrapped when lane control's share of a busy fault arbiter went to the faults that lanes hold, and the lost faults were neither queued nor counted as dropped. The trajectory and locator counts have the same form.
     - high
     - Every source count of bcy_lane_fault keeps at most three faults waiting per lane and kind; a fault that finds three waiting is dropped there and counted in ``FAULT_INFO`` (sections 8.1 and 10). bcy_fb adds the drops of lane control, the trajectories and the locators to its dropped count.
     - top-level ``late_start_flood`` (fails on the earlier RTL, ``a_no_fault_lost``), ``late_start_refused`` and ``late_start_abort`` (known issues), ``lane_fault_flood``, ``lane_fault_short``, ``srcwait_short``, ``srcwait_endpoint``; formal job ``bcy_lane_fault``
   * - 69
     - With every unit laid out, setup between units failed at WC by 114.0 ps from bcy_junction to bcy_traj and 31.4 ps from bcy_seq through bcy_fb to bcy_traj. Each unit gave 400 ps of external delay to every port and could use up to 1,339 ps on its own side, so which pairs failed moved with each layout. The run's own alignment of the reference registers could not be met where a unit's tree spread its early and late arrivals wider than the unit that set the target.
     - high
     - Every port between units takes a setup budget from ``syn/budgets.sdc``, split from the delays of routed units so that the two sides of each net, and every chain of units in one cycle, add up to the period (implementation notes, section 2.1). Every unit is synthesized and laid out against it. The reference registers are aligned to a target that every tree can reach, with the wire delays set again until aligned.
     - ``make between`` (worst setup +345.0 ps, worst hold +23.9 ps)
   * - 70
     - A request of a lane whose earlier ``ACQUIRE_TIMEOUT`` still waited in lane control was neither dropped nor counted at its limit; it was dropped in a later frame or granted when its resources came free, and its fault was never raised.
     - high
     - Lane control keeps up to three ``ACQUIRE_TIMEOUT`` faults waiting per lane, so a request is always dropped at its limit; a fourth fault is dropped at the source and counted in ``FAULT_INFO`` (sections 8.2 and 10).
     - top-level ``acquire_timeout_backlog`` (fails on the earlier RTL: an unplanned start of lane 7 and one fault missing from ``FAULT_INFO``)
   * - 71
     - The model has no fault arbiter. A reserved partner that refuses a command takes its next one when lane control first offers its fault (section 8.1), which the model gives two ticks after the refusal, and after an ``ACQUIRE_TIMEOUT`` drop the model lets the lane take its next command at the next sample point rather than in the tick after the drop.
     - medium
     - Open (README, known issues). Only the faults' totals are compared under such load.
     - top-level ``late_start_refused`` and ``late_start_abort`` (fail on lane starts)
