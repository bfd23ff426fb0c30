# ============================================================================
# bcy_cases_arbiter.py : arbiter outcomes against withdrawn requests, ramp ends
# ============================================================================

import bcy_cases_faults as faults
import bcy_cases_more as more

# The generator module, set by bcy_gen.py when it loads the cases
G = None

ARM_WINDOW = 10
GRANT_WINDOW = 6
STATUS_MASK = 0x0C


# ============================================================================
# Shared lanes
# ============================================================================

def holder_and_arm(case):
    """Lane 0 rests on 0-23 and lane 1 on 24-40, and lane 1's two arm
    candidates together need 10-40."""
    x = G.elec_x
    span = G.span_shape
    _, hold = more.rest_lane(case, 0, 0, 23, 12)
    _, rest = more.rest_lane(case, 1, 24, 40, 32)
    reach = G.prim(case, span(case, "reach1", 10, 40, 10, 40), "linear",
                   G.glide(x(32), x(20), 40))
    back = G.prim(case, span(case, "back1", 24, 40, 24, 40), "linear",
                  G.glide(x(32), x(36), 40))
    return hold, rest, (reach, back)


def undecided_zone(case, channel, gate_delay):
    """Zone of lane 1 that sees no photon and never reaches a threshold,
    so every window on it ends UNDECIDED."""
    case.zones[channel] = G.parked_zone(case, 1, 32, w0=0, bright=1000,
                                        dark=-1000, gate_delay=gate_delay)


def undecided_window(case, channel, number, first, length):
    """Window number of channel, issued 100 ticks before its first frame,
    whose zone keeps it UNDECIDED. Returns the tick in which it ends."""
    case.action(16 * first, 16 * first - 100, "WINDOW", a=channel,
                imm=length)
    result, end = case.window(channel, number, first, length)
    assert result == G.RES_UNDECIDED
    return end


def expect_no_decision(case, end):
    case.expect_fault(more.FLT_ARM_NO_DECISION, 1, end // 16,
                      (end + 17) // 16 + 2)


# ============================================================================
# Timeout drop in the frame of the disarm
# ============================================================================

def disarm_timeout(case, limits):
    """Lane 1's arm waits on lane 0, and its count reaches ACQUIRE_TIMEOUT
    in the frame in which its window's UNDECIDED result is broadcast, in
    phase 2 + g for gate delay g. Each pair of limit and gate delay posts
    ARM_NO_DECISION alone."""
    first = case.f0 + 10
    hold, rest, candidates = holder_and_arm(case)
    case.lane_cmd(0, "LANE_START", 16 * first, desc=hold, start=first)
    case.lane_cmd(1, "LANE_START", 16 * first, desc=rest, start=first)
    delays = range(10)
    for g in delays:
        undecided_zone(case, g, g)

    # The request is counted first in the frame before sample point asked,
    # so its count reaches the limit in frame asked + limit - 2, which is
    # the broadcast frame last + 4. The arm follows a WAIT_TIME directly
    # and is ready six ticks before sample point asked.
    opened = first + 20
    for number, limit in enumerate(limits, 1):
        for g in delays:
            last = opened + ARM_WINDOW - 1
            asked = last + 6 - limit
            case.at_tick(16 * (opened - 8) + 2,
                         more.write(more.REG_ACQUIRE_TIMEOUT, limit))
            end = undecided_window(case, g, number, opened, ARM_WINDOW)
            assert end + 4 == 16 * (last + 4) + 2 + g
            issue = 16 * asked - 33
            case.lane_cmd(1, "LANE_ARM", issue + G.ISSUE_LATENCY,
                          issue=issue, desc=candidates,
                          arm=(g, 0, G.RES_BRIGHT))
            expect_no_decision(case, end)
            opened += 24
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("limits %s, gate delays 0 to 9 in turn" %
                      list(limits))
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD})
    return opened + 10


def build_disarm_timeout_10(case):
    return disarm_timeout(case, (10, 11, 12))


def build_disarm_timeout_13(case):
    return disarm_timeout(case, (13, 14, 15))


def build_disarm_timeout_16(case):
    return disarm_timeout(case, (16, 17))


# ============================================================================
# Grant to a lane disarmed before the boundary
# ============================================================================

def hand_over(case, release, hold, rest):
    """Lane 0 releases 0-23 at sample point R, lane 2 asks for them two
    frames later and must start on its stamp, lane 1 releases after that,
    and lanes 0 and 1 then take their rest again. Returns the frame of
    that restart."""
    case.lane_cmd(0, "LANE_RELEASE", 16 * release, issue=16 * release - 100)

    # lane 2 asks two frames after the boundary
    done = case.lane_cmd(2, "LANE_START", 16 * (release + 4),
                         issue=16 * (release + 1) + 2, desc=hold,
                         start=release + 4)
    case.lane_cmd(1, "LANE_RELEASE", 16 * (release + 8),
                  issue=16 * (release + 2))
    case.lane_cmd(2, "LANE_RELEASE", 16 * (done + 4), issue=16 * (done + 1))

    # both lanes take their rest again for the next step
    again = done + 10
    case.lane_cmd(0, "LANE_START", 16 * again, issue=16 * (again - 4),
                  desc=hold, start=again)
    case.lane_cmd(1, "LANE_START", 16 * again, issue=16 * (again - 4),
                  desc=rest, start=again)
    return again


def build_disarm_grant(case):
    """Lane 0 releases 0-23 at sample point R, and lane 1's waiting arm is
    grantable in the snapshot after it. Its window's UNDECIDED result is
    broadcast in phase 2 + g of that frame, so lane 1 is disarmed before
    the boundary R + 16 and must be granted nothing. Lane 2 then asks for
    0-23 and starts on its stamp. Lane 1 releases later, so a grant that
    lane 1 kept shows as a late start of lane 2."""
    first = case.f0 + 10
    hold, rest, candidates = holder_and_arm(case)
    case.lane_cmd(0, "LANE_START", 16 * first, desc=hold, start=first)
    case.lane_cmd(1, "LANE_START", 16 * first, desc=rest, start=first)
    delays = range(14)
    for g in delays:
        undecided_zone(case, g, g)

    release = first + 20
    for g in delays:
        opened = release - GRANT_WINDOW - 3
        last = opened + GRANT_WINDOW - 1
        end = undecided_window(case, g, 1, opened, GRANT_WINDOW)
        assert end + 4 == 16 * release + 2 + g and last + 4 == release
        issue = 16 * opened - 60
        case.lane_cmd(1, "LANE_ARM", issue + G.ISSUE_LATENCY, issue=issue,
                      desc=candidates, arm=(g, 0, G.RES_BRIGHT))
        expect_no_decision(case, end)
        again = hand_over(case, release, hold, rest)
        release = again + 14
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD, 2: G.LANE_IDLE})
    return release


# ============================================================================
# ABORT_DONE after ramps of several frames
# ============================================================================

def ramp_frames(codes, cal, electrodes):
    """Frames that electrodes need from codes to their safe codes under
    their step limits. codes is moved to the safe codes."""
    frames = 1
    for e in electrodes:
        c = cal[e]
        distance = abs(c["safe"] - codes[e])
        frames = max(frames, -(-distance // c["step"]))
        codes[e] = c["safe"]
    return frames


def ramp_ops(first, done, pattern):
    """STATUS reads every four ticks from the first ramp frame, then the
    pattern's reads and clears in ticks after 16G of the last ramp frame."""
    status = (G.REG_STATUS, STATUS_MASK)
    clear = (G.REG_CTRL, G.CTRL_ABORT_CLEAR)
    base = 16 * done
    ops = []
    tick = 16 * first + 8
    while tick + 5 <= base + pattern[0][0]:
        ops.append(more.read_at(tick, *status))
        tick += 4
    for offset, kind in pattern:
        if kind == "Y":
            ops.append(more.read_at(base + offset, *status))
        else:
            ops.append(more.write_at(base + offset, *clear))
    return ops


def build_abort_done_ramp(case):
    """Two lanes move and come to rest, so their electrodes hold codes away
    from their safe codes, then CTRL.ABORT. The electrodes that no lane
    owns ramp from their last codes under step limits of 100 and 300, so
    the ramps take 6, 4, 12, 1 and 4 frames. STATUS is read every four
    ticks through each ramp, and ABORT_CLEAR is performed before and after
    tick 16G + 38 of its last frame G."""
    x = G.elec_x
    span = G.span_shape
    rng = case.rng
    fast = set(range(24, 72))
    slow = [e for e in range(G.N_ELEC) if e not in fast]

    # Unowned electrodes start at code 0, and two of them set bank A's
    # six-frame ramp, one exactly on a step and one just past it
    cal_a = case.cal
    for e in slow:
        cal_a[e]["step"] = 100
        cal_a[e]["safe"] = int(rng.integers(-500, 501))
    cal_a[slow[0]]["safe"] = 600
    cal_a[slow[-1]]["safe"] = -501
    cal_b = G.shifted_cal(cal_a, 40)
    for e in slow:
        cal_b[e]["step"] = 300
        cal_b[e]["safe"] = -cal_a[e]["safe"]
    cals = [cal_a, cal_b]
    case.bank_sets = [dict(bank=1, cal=cal_b, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]

    lane0 = span(case, "lane0", 24, 47, 24, 47)
    lane1 = span(case, "lane1", 48, 71, 48, 71)
    moves = [(G.prim(case, lane0, "linear", G.glide(x(28), x(44), 30)),
              G.prim(case, lane1, "linear", G.glide(x(52), x(66), 30))),
             (G.prim(case, lane0, "linear", G.glide(x(44), x(28), 30)),
              G.prim(case, lane1, "linear", G.glide(x(66), x(52), 30)))]

    # Reads and clears around tick 16G + 38 of each ramp. A read accepted
    # in tick 37 shows the flag clear and one in tick 38 shows it set, a
    # clear performed in tick 37 is ignored and one in tick 38 is accepted.
    patterns = [
        [(22, "Y"), (26, "Y"), (31, "X"), (33, "Y"), (37, "Y"), (42, "X"),
         (44, "Y"), (48, "Y")],
        [(23, "Y"), (28, "X"), (30, "Y"), (34, "Y"), (38, "Y"), (43, "X"),
         (45, "Y")],
        [(25, "Y"), (29, "Y"), (34, "X"), (37, "X"), (40, "X"), (42, "Y")],
        [(22, "Y"), (26, "Y"), (31, "X"), (33, "Y"), (38, "X"), (40, "Y"),
         (44, "Y")],
        [(20, "Y"), (25, "X"), (27, "Y"), (31, "Y"), (35, "Y"), (39, "Y"),
         (44, "X"), (46, "Y")]]
    banks = [0, 1, 0, 0, 1]
    codes = [0] * G.N_ELEC
    prog = case.prog
    start = case.f0 + 10
    lengths = []
    for k, (bank, pattern) in enumerate(zip(banks, patterns)):
        part = len(prog.code)
        prog.wait_time(16 * start)
        prog.emit("DELAY", imm=16 * (start + 10) - prog.cursor)
        for lane in range(2):
            desc = moves[k % 2][lane]
            prog.emit("LANE_START", a=lane, b=desc)
            case.lane_cmd(lane, "LANE_START", 16 * (start + 10),
                          issue=16 * start, desc=desc, start=start + 10,
                          cal=cals[bank])
            case.actions.pop()
        prog.emit("HALT")
        if k > 0:
            restart = [more.write(G.REG_SEQ_START, part),
                       more.write(G.REG_CTRL, G.CTRL_RUN)]
            if bank != banks[k - 1]:
                restart.insert(0, more.push_swap())
            case.at_tick(16 * (start - 6) + 2, *restart)

        steps = G.steps_of(case, moves[k % 2][0])
        abort = start + 10 + steps + 8
        frames = ramp_frames(codes, cals[bank], slow)
        done = abort + frames - 1
        lengths.append(frames)
        case.at_tick(16 * abort - 12, more.write(G.REG_CTRL, G.CTRL_ABORT))
        case.at_tick(16 * abort + 4, *ramp_ops(abort, done, pattern))
        start = done + 10
    assert lengths == [6, 4, 12, 1, 4]
    case.notes.append("ramps of %s frames" % lengths)
    case.aborted = 0
    case.end_state.update({lane: G.LANE_IDLE for lane in range(G.N_LANES)})
    return start


# ============================================================================
# Timeout drop in the frame of an abort request
# ============================================================================

FAULT_INFO_COUNT = 0x00FF0000


def fault_count(count):
    return more.read(G.H["REG_FAULT_INFO"], FAULT_INFO_COUNT, count << 16)


def abort_and_clear(case, abort, lanes):
    """Waits for ABORT_DONE of an abort that takes effect at sample point
    abort, clears it and reads the lanes IDLE."""
    case.at_tick(16 * (abort + 10) + 2,
                 "P %04x 00000008 00000008" % G.REG_STATUS,
                 more.write(G.REG_CTRL, G.CTRL_ABORT_CLEAR))
    case.at_tick(16 * (abort + 20) + 2,
                 more.read(G.REG_STATUS, STATUS_MASK, 0),
                 *[more.read(more.lane_state(lane), 0xF, G.LANE_IDLE)
                   for lane in lanes])
    case.abort_frame = abort
    case.aborted = 0
    case.end_state.update({lane: G.LANE_IDLE for lane in lanes})
    return abort + 30


def drop_abort(case, request):
    """Lane 1 asks for 10-40 and waits on lane 0 with the timeout off.
    ACQUIRE_TIMEOUT is set to 1 in phase 4 of frame F, so the request is
    dropped in phase 11 of F, and the abort is requested in phase request
    of F and takes effect at 16(F + 1). The drop lands first, so the lane
    posts ACQUIRE_TIMEOUT before the abort freezes both lanes. Without a
    phase the fault itself is enabled to abort, and requests the abort
    when the fault arbiter accepts it in phase 13."""
    first = case.f0 + 10
    hold, rest, (reach, _) = holder_and_arm(case)
    case.lane_cmd(0, "LANE_START", 16 * first, desc=hold, start=first)
    case.lane_cmd(1, "LANE_START", 16 * first, desc=rest, start=first)
    ask = 16 * (first + 20) + 2
    case.lane_cmd(1, "LANE_START", ask + 160, issue=ask, desc=reach)
    case.emit_issued()
    case.prog.emit("HALT")

    # A CTRL write acts in the tick after it is performed
    drop = first + 40
    case.at_tick(16 * (drop - 2) + 2, fault_count(0))
    timeout = more.write_at(16 * drop + 4, more.REG_ACQUIRE_TIMEOUT, 1)
    if request is None:
        request = 13
        case.at_tick(16 * (drop - 6) + 2,
                     more.write(G.REG_ABORT_ENABLE,
                                1 << more.FLT_ACQUIRE_TIMEOUT),
                     more.write(G.REG_CTRL, G.CTRL_COMMIT))
        case.at_tick(16 * drop - 12, timeout)
    else:
        case.at_tick(16 * drop - 12, timeout,
                     more.write_at(16 * drop + request - 1, G.REG_CTRL,
                                   G.CTRL_ABORT))
    case.expect_fault(more.FLT_ACQUIRE_TIMEOUT, 1, drop - 1, drop + 4)

    # the fault is queued and both lanes are frozen in ABORT early in the
    # abort's first ramp frame
    abort = drop + 1
    case.at_tick(16 * abort + 8, fault_count(1),
                 more.read(more.lane_state(0), 0xF, more.LANE_ABORT),
                 more.read(more.lane_state(1), 0xF, more.LANE_ABORT))
    case.notes.append("drop in tick %d, abort requested in tick %d" %
                      (16 * drop + 11, 16 * drop + request))
    return abort_and_clear(case, abort, (0, 1))


def build_drop_abort_p12(case):
    return drop_abort(case, 12)


def build_drop_abort_p15(case):
    return drop_abort(case, 15)


def build_drop_abort_fault(case):
    return drop_abort(case, None)


# ============================================================================
# Arm lost in the frame of its grant
# ============================================================================

LOST_GATE_DELAY = 255
ZONE_GATE_DELAY = 0x2C


def lose_arm(case, ch, delay, first):
    """Window 1 of channel ch opens in frame first with the gate delay at
    255, and the delay is lowered to delay before window 2 opens. Windows
    2 to 4 are then blind, end TIMEOUT one after the other, and window 5
    leaves the window buffer in phase 1 + delay of frame R = first + 16,
    while window 1 is still undecided. Returns R and the ticks of the
    planned READOUT_TIMEOUT faults."""
    last = first + 1
    zone = G.REG_ZONE_BASE + 64 * ch + ZONE_GATE_DELAY
    case.at_tick(16 * (first - 4) + 2, more.write(zone, delay))
    case.at_tick(16 * first - 8,
                 more.write_at(16 * first + 5, G.REG_CTRL, G.CTRL_COMMIT))

    # Windows 3 and 4 wait in the window buffer, which holds two, and
    # window 5 is issued once window 3 has left
    opens = [first, last + 1, last + 6, last + 11, last + 17]
    issues = [16 * first - 100, 16 * first - 50, 16 * first - 40,
              16 * first - 30, 16 * (last + 6) + 2]
    for frame, issue in zip(opens, issues):
        case.action(16 * frame, issue, "WINDOW", a=ch,
                    imm=2 if frame == first else 1)
    result, undecided = case.window(ch, 1, first, 2,
                                    gate_delay=LOST_GATE_DELAY)
    assert result == G.RES_UNDECIDED
    timeouts = []
    for number, frame in enumerate(opens[1:4], 2):
        result, end = case.window(ch, number, frame, 1, gate_delay=delay)
        assert result == G.RES_TIMEOUT
        assert end + 3 < 16 * (frame + 5)
        timeouts.append(end)
    leave = timeouts[-1] + 3
    lost = last + 15
    assert leave == 16 * lost + 1 + delay
    result, end = case.window(ch, 5, opens[4], 1, gate_delay=delay)
    assert result == G.RES_UNDECIDED
    assert leave + 2 < undecided + 3 and leave < 16 * opens[4]
    return lost, timeouts


def arm_lost_grant(case, delays):
    """Lane 0 releases 0-23 at sample point R, and lane 1's arm, which has
    waited for it, is grantable in the snapshot after it. In phase 3 + g of
    that frame the lane sees window 5 of its channel leave the window
    buffer before window 1, which the arm names, has decided. The arm is
    lost, raises RESULT_LOST and must be granted nothing at R + 16. Lane 2
    then asks for 0-23 and starts on its stamp, while lane 1 releases only
    later, so a grant that lane 1 kept shows as a late start of lane 2."""
    first = case.f0 + 10
    hold, rest, candidates = holder_and_arm(case)
    case.lane_cmd(0, "LANE_START", 16 * first, desc=hold, start=first)
    case.lane_cmd(1, "LANE_START", 16 * first, desc=rest, start=first)
    channels = range(len(delays))
    for ch in channels:
        undecided_zone(case, ch, LOST_GATE_DELAY)

    opened = first + 10
    for ch, delay in zip(channels, delays):
        case.lane_cmd(1, "LANE_ARM", 16 * opened, issue=16 * opened - 60,
                      desc=candidates, arm=(ch, 0, G.RES_BRIGHT))
        release, timeouts = lose_arm(case, ch, delay, opened)
        for end in timeouts:
            case.expect_fault(G.FLT_READOUT_TIMEOUT, ch, end // 16,
                              (end + 6) // 16)
        case.expect_fault(G.FLT_RESULT_LOST, ch, release, release + 2)
        again = hand_over(case, release, hold, rest)
        case.at_tick(16 * (again + 1) + 8, "Q")
        opened = again + 10
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("window 5 leaves in phase 1 + g for g in %s" %
                      list(delays))
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD, 2: G.LANE_IDLE})
    return opened + 30


def build_arm_lost_grant(case):
    return arm_lost_grant(case, range(0, 13, 2))


def build_arm_lost_grant_odd(case):
    return arm_lost_grant(case, range(1, 13, 2))


# ============================================================================
# Deadlock cycle that loses a lane before it is raised
# ============================================================================

# A DEADLOCK is raised in phase 12 of the frame in which its cycle is found
RAISE_PHASE = 12


def deadlock_grow(case):
    """Lane 0's window grown over 24-30 of lane 1, holding its position."""
    shp = G.span_shape(case, "grow0", 0, 30, 0, 30)
    return G.prim(case, shp, "linear", G.hold(G.elec_x(12)))


def build_deadlock_withdraw(case):
    """Lane 1's arm waits on lane 0 for 10-23. Lane 0 then asks for 24-30
    under lane 1, so the two lanes form a cycle first found in the snapshot
    of frame F. The arm's window ends UNDECIDED and disarms lane 1 in phase
    2 + g of F. Up to phase 12 the cycle has lost a lane when it would be
    raised, so no DEADLOCK is posted, and lane 0 alone is no cycle at the
    next snapshot. From phase 13 on DEADLOCK is posted with mask 0x03.
    Lane 1 then releases, lane 0 takes 24-30 and both go back to rest."""
    first = case.f0 + 10
    hold, rest, candidates = holder_and_arm(case)
    grow = deadlock_grow(case)
    case.lane_cmd(0, "LANE_START", 16 * first, desc=hold, start=first)
    case.lane_cmd(1, "LANE_START", 16 * first, desc=rest, start=first)
    delays = range(1, 14)
    for g in delays:
        undecided_zone(case, g, g)

    opened = first + 10
    for g in delays:
        last = opened + ARM_WINDOW - 1
        found = last + 4
        end = undecided_window(case, g, 1, opened, ARM_WINDOW)
        assert end + 4 == 16 * found + 2 + g
        case.lane_cmd(1, "LANE_ARM", 16 * opened, issue=16 * opened - 60,
                      desc=candidates, arm=(g, 0, G.RES_BRIGHT))

        # Lane 0's start follows a WAIT_TIME directly, so it leaves the
        # sequencer two ticks after it and is ready 22 ticks later, for the
        # sample point that ends F. Its request then enters the snapshot
        # of F and misses that of F - 1.
        issue = 16 * found - 14
        assert 16 * found < issue + 2 + 22 <= 16 * (found + 1)
        if end + 4 > 16 * found + RAISE_PHASE:
            case.expect_fault(G.FLT_DEADLOCK, 0x03, found - 1, found + 4)
        expect_no_decision(case, end)

        # lane 1 releases, and lane 0 is granted at the next boundary
        freed = found + 4
        case.lane_cmd(1, "LANE_RELEASE", 16 * freed, issue=16 * found + 18)
        done = case.lane_cmd(0, "LANE_START", issue + G.ISSUE_LATENCY,
                             issue=issue, desc=grow, start=freed + 1)
        again = done + 2
        case.lane_cmd(0, "LANE_START", 16 * again, issue=16 * (again - 4),
                      desc=hold, start=again)
        case.lane_cmd(1, "LANE_START", 16 * (again + 2),
                      issue=16 * (again - 4) + 8, desc=rest,
                      start=again + 2)
        opened = again + 12
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("disarms in phases %s of the frame of the cycle" %
                      [2 + g for g in delays])
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD})
    return opened + 10


def build_deadlock_withdraw_three(case):
    """Lane 1's arm waits on lane 0 for 10-23 and lane 2's start waits on
    lanes 0 and 1 for 20-40. Lane 0 then asks for 24-45 under lanes 1 and
    2, so the three lanes form one cycle first found in the snapshot of
    frame F. Lane 1 is disarmed in phase 7 of F and keeps 24-40. Nothing
    is raised in F, and the snapshot of F + 1 finds lanes 0 and 2 on a
    cycle of their own, which raises DEADLOCK with mask 0x05. Software
    then aborts and clears."""
    first = case.f0 + 10
    x = G.elec_x
    hold, rest, candidates = holder_and_arm(case)
    grow = G.prim(case, G.span_shape(case, "grow0", 0, 45, 0, 45),
                  "linear", G.hold(x(12)))
    _, rest2 = more.rest_lane(case, 2, 41, 60, 50)
    wide2 = G.prim(case, G.span_shape(case, "wide2", 20, 60, 20, 60),
                   "linear", G.hold(x(50)))
    for lane, desc in ((0, hold), (1, rest), (2, rest2)):
        case.lane_cmd(lane, "LANE_START", 16 * first, desc=desc, start=first)
    g = 5
    undecided_zone(case, g, g)

    opened = first + 10
    last = opened + ARM_WINDOW - 1
    found = last + 4
    end = undecided_window(case, g, 1, opened, ARM_WINDOW)
    assert end + 4 == 16 * found + 2 + g
    case.lane_cmd(1, "LANE_ARM", 16 * opened, issue=16 * opened - 60,
                  desc=candidates, arm=(g, 0, G.RES_BRIGHT))
    case.lane_cmd(2, "LANE_START", 16 * opened, issue=16 * opened - 40,
                  desc=wide2)
    issue = 16 * found - 14
    assert 16 * found < issue + 2 + 22 <= 16 * (found + 1)
    case.lane_cmd(0, "LANE_START", issue + G.ISSUE_LATENCY, issue=issue,
                  desc=grow)
    case.emit_issued()
    case.prog.emit("HALT")
    expect_no_decision(case, end)
    case.expect_fault(G.FLT_DEADLOCK, 0x05, found, found + 5)

    abort = found + 12
    case.at_tick(16 * abort - 12, more.write(G.REG_CTRL, G.CTRL_ABORT))
    case.notes.append("cycle found in frame %d, lane 1 disarmed in tick %d"
                      % (found, end + 4))
    return abort_and_clear(case, abort, (0, 1, 2))


# ============================================================================
# Timeout drops while earlier faults of the lane wait in lane control
# ============================================================================

HOLDER = 0
VICTIM = 7
LOWER_LANES = range(1, 7)
LOWER_REQUESTS = 3
VICTIM_REQUESTS = 2

# Frames from the limit write to the victim's first counted frame and to
# the holder's release
VICTIM_AFTER = 3
RELEASE_AFTER = 6

# Electrodes under the holder that every request asks for, and those of the
# holder and the victim whose codes clamp in every frame they are evaluated
ASKED = (0, 23)
CLAMPED = list(range(24, 48)) + list(range(168, 192))

# Double-late TTL commands at the end of the program, each posting LATE_CMD
# and LATE_TTL. Every event sets its pin low, where it already is, so a
# sequencer stalled by the TTL unit's limit moves no edge.
STREAM_EVENTS = 48
STREAM_BACK = 64
STREAM_CHANNELS = range(40, 48)

# Refused loads into the playing bank, each followed by a swap that the
# refusal cancels. The DMA queue loses a descriptor at every acceptance of a
# DMA fault, at least every sixth tick while no more than six sources offer,
# so a push every PUSH_GAP ticks never finds it full.
REFUSED_TABLE = 5
PUSH_GAP = 6
PUSH_LEAD = 3
WRITE_GAP = 3


def dma_pushes(first, last, fixed):
    """Refused loads and the swaps they cancel, in turn, from tick first to
    tick last and WRITE_GAP ticks clear of the writes at the ticks fixed.
    The first three go PUSH_LEAD apart to fill the queue. Returns (tick,
    X line) pairs and the number of pushes."""
    pushed = []
    tick = first
    while tick <= last or len(pushed) % 2:
        if any(abs(tick - t) < WRITE_GAP for t in fixed):
            tick += 1
            continue
        kind = "DMA_PUSH_SWAP" if len(pushed) % 2 else "DMA_PUSH_LOAD"
        pushed.append((tick, faults.write_at(tick, G.REG_DMA_PUSH,
                                             G.H[kind])))
        tick += PUSH_LEAD if len(pushed) < 3 else PUSH_GAP
    return pushed, len(pushed)


def build_acquire_timeout_backlog(case):
    """Lane 0 plays on 0-47 and lanes 1 to 7 ask for 0-23, so every request
    waits on it. ACQUIRE_TIMEOUT is written to 1 in frame F, and lanes 1 to
    6 drop one request each in F, F + 2 and F + 4. Lane 7's first request
    becomes eligible at the end of its own hold in F + 3 and its second
    reaches the limit in F + 5. Meanwhile the DMA, the sequencer, the
    post-processing, the readout and the TTL unit keep offering faults, so
    lane control is passed every sixth tick and loads lane 7's first fault
    only after the twelve of lanes 1 to 6 raised in F + 2 and F + 4. The
    second request must still be dropped in F + 5, so it is never granted
    when lane 0 releases 0-47 at F + 6."""
    x = G.elec_x
    flood = faults.Flood(case, 0, lane=False)
    first = flood.prefill(flood.start, 0)
    tally = {}

    def count(code, index, n=1):
        tally[(code, index)] = tally.get((code, index), 0) + n

    # Clamped codes on the two playing lanes
    for e in CLAMPED:
        case.cal[e].update(f0=32768, f1=0, gain=0,
                           offset=300 if e % 2 else -300, min=0, max=0,
                           step=4095)

    # Frame of the first drops, the victim's eligible frame and the release
    limit_frame = first + 16
    eligible = limit_frame + VICTIM_AFTER
    release = limit_frame + RELEASE_AFTER
    hold0 = G.span_shape(case, "hold0", 0, 47, 0, 47)
    hold7 = G.span_shape(case, "hold7", 168, 191, 168, 191)
    asked = G.span_shape(case, "asked", ASKED[0], ASKED[1], ASKED[0],
                         ASKED[1])
    steps0 = release - first - G.AFTER_STEPS
    steps7 = eligible + 1 - first - G.AFTER_STEPS
    play0 = G.prim(case, hold0, "linear",
                   G.Trajectory(x(12), [[0, 0, 0, steps0]], x(12)))
    play7 = G.prim(case, hold7, "linear",
                   G.Trajectory(x(180), [[0, 0, 0, steps7]], x(180)))
    reach = G.prim(case, asked, "linear", G.hold(x(6)))
    assert case.lane_cmd(HOLDER, "LANE_START", 16 * first, desc=play0,
                         start=first) == release
    assert case.lane_cmd(VICTIM, "LANE_START", 16 * first, desc=play7,
                         start=first) == eligible + 1
    for e in CLAMPED:
        count(G.FLT_WINDOW_CLAMP, e, 2)
    clamped = len(CLAMPED) // 2 * (steps0 + steps7 + 2 * G.AFTER_STEPS)

    # Every request is issued once lane 0 holds 0-47, with the timeout off,
    # and stamped after the last of them leaves the sequencer
    issue = 16 * first + 32
    stamp = issue + 48
    case.lane_cmd(HOLDER, "LANE_RELEASE", 16 * release, issue=issue)
    for _ in range(LOWER_REQUESTS):
        for lane in LOWER_LANES:
            case.lane_cmd(lane, "LANE_START", stamp, issue=issue, desc=reach)
    for _ in range(VICTIM_REQUESTS):
        case.lane_cmd(VICTIM, "LANE_START", stamp, issue=issue, desc=reach)
    case.emit_issued()
    for lane in LOWER_LANES:
        count(more.FLT_ACQUIRE_TIMEOUT, lane, LOWER_REQUESTS)
    count(more.FLT_ACQUIRE_TIMEOUT, VICTIM, VICTIM_REQUESTS)

    # One window on every channel, posting READOUT_TIMEOUT in phase 1 of
    # the frame before the first drops
    opened = limit_frame - 5
    stamps = []
    for ch in range(G.N_DET):
        post = flood.window(ch, opened, 0)
        assert post == 16 * (limit_frame - 1) + 1
        stamps.append((ch, 16 * opened))
        count(G.FLT_READOUT_TIMEOUT, ch)
    flood.issue(16 * opened - 100, stamps)

    # The stream closes the program
    prog = case.prog
    prog.wait_time(16 * (limit_frame - 1))
    prog.emit("DELAY", imm=-STREAM_BACK)
    prog.cursor -= STREAM_BACK
    for n in range(STREAM_EVENTS):
        ch = STREAM_CHANNELS[n % len(STREAM_CHANNELS)]
        prog.emit("TTL", a=ch, b=0)
        count(G.FLT_LATE_TTL, ch)
    count(G.FLT_LATE_CMD, 2, STREAM_EVENTS)
    prog.emit("HALT")

    # Sticky clear two frames ahead, the limit written in phase 4 of F and
    # the DMA pushes around them
    bank = case.bank_sets[-1]["bank"]
    dest = (REFUSED_TABLE << G.H["DMA_DEST_TABLE_SHIFT"]) | \
        (bank << G.H["DMA_DEST_BANK_SHIFT"])
    case.at_tick(16 * (limit_frame - 4) + 2,
                 faults.write(G.REG_DMA_ADDR_LO, G.HOST_BASE & 0xFFFFFFFF),
                 faults.write(G.REG_DMA_ADDR_HI, G.HOST_BASE >> 32),
                 faults.write(G.REG_DMA_LENGTH, 1),
                 faults.write(G.REG_DMA_DEST, dest))
    clear = 16 * (limit_frame - 2) + 4
    limit = 16 * limit_frame + 4
    fixed = [(clear, faults.write_at(clear, G.REG_CTRL, G.CTRL_CLAMP_CLEAR)),
             (limit, faults.write_at(limit, more.REG_ACQUIRE_TIMEOUT, 1))]
    pushed, pushes = dma_pushes(16 * (limit_frame - 1), 16 * release,
                                [clear, limit])
    case.at_tick(clear - 12, *[line for _, line in sorted(fixed + pushed)])
    count(G.H["FAULT_DMA_REFUSED"], REFUSED_TABLE, pushes // 2)
    count(G.FLT_SWAP_CANCELLED, 0, pushes // 2)

    # Nothing starts on 0-23 after the release. A start there would still
    # play its hold when lane 7 is read.
    case.at_tick(16 * (release + 2) + 2,
                 more.read(more.lane_state(VICTIM), 0xF, G.LANE_HOLD),
                 *[more.read(more.lane_state(lane), 0xF, G.LANE_IDLE)
                   for lane in [HOLDER] + list(LOWER_LANES)])
    case.at_tick(16 * (release + 6) + 2, "Q")

    # Totals once every source has drained
    done = release + 40
    for (code, index), n in sorted(tally.items()):
        case.expect.append("faults %d %d %d %d %d" % (
            code, index, n, first - 4, done))
    total = sum(tally.values()) + G.N_DET
    case.at_tick(16 * done + 2,
                 faults.read(G.H["REG_FAULT_INFO"], 0x00FFFFFF,
                             (G.FAULT_DEPTH << 16) |
                             (total - G.FAULT_DEPTH)),
                 faults.read(more.REG_LATE_COUNT, 0xFFFFFFFF,
                             (STREAM_EVENTS << 16) | STREAM_EVENTS),
                 faults.read(G.REG_CLAMP_COUNT, 0xFFFF, clamped))
    case.keys["start_check"] = 1
    case.notes.append("limit written in frame %d, lane 7 eligible in frame "
                      "%d, lane 0 released at frame %d, %d DMA pushes" %
                      (limit_frame, eligible, release, pushes))
    case.end_state.update({lane: G.LANE_IDLE
                           for lane in [HOLDER] + list(LOWER_LANES)})
    case.end_state[VICTIM] = G.LANE_HOLD
    return done + 10


CASES = {
    "disarm_timeout_10": build_disarm_timeout_10,
    "disarm_timeout_13": build_disarm_timeout_13,
    "disarm_timeout_16": build_disarm_timeout_16,
    "disarm_grant": build_disarm_grant,
    "abort_done_ramp": build_abort_done_ramp,
    "drop_abort_p12": build_drop_abort_p12,
    "drop_abort_p15": build_drop_abort_p15,
    "drop_abort_fault": build_drop_abort_fault,
    "arm_lost_grant": build_arm_lost_grant,
    "arm_lost_grant_odd": build_arm_lost_grant_odd,
    "deadlock_withdraw": build_deadlock_withdraw,
    "deadlock_withdraw_three": build_deadlock_withdraw_three,
    "acquire_timeout_backlog": build_acquire_timeout_backlog,
}

RANDOM_CASES = {}
