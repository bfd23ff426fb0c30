# ============================================================================
# bcy_cases_rate.py : directed cases for playback rates
# ============================================================================

import numpy as np

import bcy_cases_more as more

# The generator module, set by bcy_gen.py when it loads the cases
G = None

FLT_SHORT_SEGMENT = 19

# Fine steps per nominal frame of the rate tables
FINE = 16

# Largest change of gain * h from one frame to the next that the line
# filter bound assumes (interface specification, section 4.6)
SWING_LIMIT = 850.0

ISSUE_LEAD = 200


# ============================================================================
# Trajectories in fine steps
# ============================================================================

def um(x_um):
    return G.from_um(x_um)


def path(start, points):
    """Trajectory through (steps, position, velocity) way points, landing on
    the last position."""
    return G.Trajectory(start, G.hermite_path(start, points), points[-1][1])


def smooth(x0, x1, steps, cuts):
    """Smoothstep from x0 to x1 over steps fine steps, with segment ends
    after each count in cuts and the rest in a final segment."""
    points = []
    done = 0
    for n in list(cuts) + [steps + 1 - sum(cuts)]:
        done += n
        s = min(done, steps) / steps
        x = x0 + int((x1 - x0) * (3 * s * s - 2 * s ** 3))
        v = int((x1 - x0) * (6 * s - 6 * s * s) / steps)
        points.append((n, x, v))
    points[-1] = (points[-1][0], x1, 0)
    return path(x0, points)


def linear(x0, velocity, steps):
    return G.Trajectory(x0, [[velocity, 0, 0, steps]], x0 + velocity * steps)


def fine_random(case, shape, start, steps, rate):
    """Random way points inside the grid, with segments of 60 to 240
    nominal frames, each at least rate steps long."""
    rng = case.rng
    lo = shape.origin + int(0.06 * shape.length)
    hi = shape.origin + int(0.94 * shape.length)
    vmax = (hi - lo) / 400.0 / FINE
    least = max(rate + 1, FINE * 30)
    for _ in range(200):
        points = []
        left = steps
        while left > 0:
            n = int(min(left, FINE * rng.integers(60, 240)))
            if left - n < least:
                n = left
            x1 = int(rng.integers(lo, hi))
            v1 = int(rng.uniform(-vmax, vmax))
            if left == n:
                x1 = int(rng.integers(lo, hi))
                v1 = 0
            points.append((n, x1, v1))
            left -= n
        traj = path(start, points)
        if min(traj.pos) >= shape.origin and \
                max(traj.pos) <= shape.origin + shape.length:
            return traj
    raise ValueError("no trajectory inside shape %s" % shape.name)


def legal(traj, rate):
    """Every segment but the last at least rate steps long."""
    return all(s[3] >= rate for s in traj.segs[:-1])


# ============================================================================
# Checks on the plan
# ============================================================================

def check_swing(case):
    """Every start keeps gain * h within SWING_LIMIT from frame to frame."""
    for st in case.starts:
        d = case.start_desc(st)
        shp = d["shape"]
        play = case.played(st)
        x = np.clip(np.array(play.pos, dtype=float), shp.origin,
                    shp.origin + shp.length)
        if len(x) < 2:
            continue
        h = shp.spline(x / G.ONE_UM)
        gain = np.array([case.cal[e]["gain"] for e in shp.elecs]) / 32768.0
        worst = float((np.abs(np.diff(h, axis=0)) * gain).max())
        if worst > SWING_LIMIT:
            raise ValueError("lane %d at rate %d moves codes by %.0f in a "
                             "frame" % (st["lane"], st.get("rate", 1), worst))


def check_legal(case):
    for st in case.starts:
        play = case.played(st)
        if play.short:
            raise ValueError("lane %d plays short frames at rate %d" %
                             (st["lane"], play.rate))


def expect_short(case, st):
    """SHORT_SEGMENT of a start, in the first short frame it plays."""
    play = case.played(st)
    if play.short:
        frame = st["frame"] + play.short[0]
        case.expect_fault(FLT_SHORT_SEGMENT, st["lane"], frame, frame + 1)
        return frame
    return None


def note_rates(case):
    for st in case.starts:
        play = case.played(st)
        case.notes.append(
            "lane %d rate %d frame %d steps %d crossings %d landings %d "
            "short %d" % (st["lane"], play.rate, st["frame"], play.steps,
                          len(play.crossings), len(play.landings),
                          len(play.short)))


def stage_extra(op, rate):
    if rate == 1:
        return 0
    if op == "LANE_ARM":
        return G.H["STAGE_JUMP_TICKS_ARM"]
    return G.H["STAGE_JUMP_TICKS"]


# ============================================================================
# Accuracy
# ============================================================================

ACCURACY_RATES = (1, 3, 16, 37, 64)
ACCURACY_FRAMES = 240


def build_rate_accuracy(case):
    """Five lanes play tables of 16 fine steps per nominal frame at each
    rate in turn, one rate at a time."""
    case.keys["line_check"] = 1
    rng = case.rng
    shapes = []
    for lane in range(5):
        shapes.append(case.shape("acc%d" % lane, 24 * lane + 48,
                                 24 * lane + 71, int(rng.integers(36, 60)),
                                 float(rng.uniform(24.0, 38.0))))
    where = [s.origin + s.length // 2 for s in shapes]
    frame = case.f0
    for rate in ACCURACY_RATES:
        free = frame
        for lane, shp in enumerate(shapes):
            steps = ACCURACY_FRAMES * rate - int(rng.integers(0, rate))
            traj = fine_random(case, shp, where[lane], steps, rate)
            desc = case.desc(shp, "linear", traj)
            free = max(free, case.start(lane, desc, frame, rate=rate))
            where[lane] = traj.endpoint
        case.notes.append("rate %d from frame %d" % (rate, frame))
        frame = free + 8
    check_legal(case)
    check_swing(case)
    case.emit_actions()
    case.prog.emit("HALT")
    return frame + 30


# ============================================================================
# Endpoints at every rate
# ============================================================================

def build_rate_endpoints(case):
    """Every rate from 1 to 64, eight per lane. Each rate plays one
    trajectory whose first segment is not a multiple of the rate and one
    whose segments are exactly the rate or multiples of it."""
    rng = case.rng
    x = G.elec_x
    last = 0
    for lane in range(G.N_LANES):
        lo = 24 * lane
        shp = G.span_shape(case, "ep%d" % lane, lo, lo + 23, lo + 4, lo + 19)
        home = x(lo + 11.5)
        frame = case.f0 + 2 * lane
        for rate in range(lane + 1, G.RATE_MAX + 1, G.N_LANES):
            odd = int(rng.integers(1, rate)) if rate > 1 else 0
            sign = 1 if rng.random() < 0.5 else -1
            up = path(home, [(3 * rate + odd, home + sign * um(25), 0),
                             (rate, home + sign * um(40), 0),
                             (2 * rate + 1, home + sign * um(15), 0)])
            back = path(up.endpoint, [(2 * rate, home - sign * um(20), 0),
                                      (rate, home - sign * um(30), 0),
                                      (3 * rate + 1, home, 0)])
            for traj in (up, back):
                desc = G.prim(case, shp, "linear", traj)
                frame = case.start(lane, desc, frame, rate=rate) + 9
        last = max(last, frame)
    check_legal(case)
    check_swing(case)
    note_rates(case)
    case.emit_actions()
    case.prog.emit("HALT")
    case.keys["start_check"] = 1
    return last + 30


# ============================================================================
# Eight lanes with a boundary in every frame
# ============================================================================

LANES8_RATES = (2, 3, 7, 16, 24, 37, 50, 64)
LANES8_SEGMENTS = 58
LANES8_FRAMES = 10000


def boundary_path(x0, x1, rate, offset):
    """Smoothstep from x0 to x1 in segments of exactly rate steps, the first
    longer by offset, and a last step of its own."""
    cuts = [rate + offset] + [rate] * (LANES8_SEGMENTS - 2)
    return smooth(x0, x1, sum(cuts) + rate, cuts)


def build_rate_lanes8(case):
    """Eight lanes at mixed rates for 10,000 frames. Even lanes land on a
    segment end in every frame, odd lanes cross one in every frame after
    their first. Each start is stamped for the sample point that ends the
    previous primitive's last settle frame."""
    case.keys["line_check"] = 1
    x = G.elec_x
    end = case.f0 + LANES8_FRAMES
    for lane, rate in enumerate(LANES8_RATES):
        lo = 24 * lane
        shp = G.span_shape(case, "bd%d" % lane, lo, lo + 23, lo + 3, lo + 20)
        offset = rate // 2 if lane % 2 else 0
        a, b = x(lo + 7), x(lo + 16)
        there = G.prim(case, shp, "linear", boundary_path(a, b, rate, offset))
        back = G.prim(case, shp, "linear", boundary_path(b, a, rate, offset))
        frame = case.f0 + lane
        turn = 0
        while True:
            desc = (there, back)[turn % 2]
            steps = case.descs[desc]["traj"].play(rate).steps
            if frame + steps + G.AFTER_STEPS > end:
                break
            frame = case.lane_cmd(lane, "LANE_START", 16 * frame,
                                  issue=16 * frame - ISSUE_LEAD, desc=desc,
                                  start=frame, rate=rate)
            turn += 1
    check_legal(case)
    check_swing(case)
    case.emit_issued()
    case.prog.emit("HALT")
    case.keys["start_check"] = 1
    case.notes.append("lanes move frames %d..%d" % (case.f0, end))
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return end + 30


# ============================================================================
# Reversal inside a segment
# ============================================================================

def build_rate_reversal(case):
    """A turn inside one segment at rates 7 and 40, so one frame of the 40
    holds the turning point."""
    x = G.elec_x
    shp = G.span_shape(case, "turn", 60, 83, 62, 81)
    frame = case.f0 + 10
    home = x(68)
    for rate in (7, 40):
        n = 20 * rate
        traj = path(home, [(n, home + um(350), -um(400) // n),
                           (n + 1, home, 0)])
        desc = G.prim(case, shp, "linear", traj)
        frame = case.start(0, desc, frame, rate=rate) + 10
    check_legal(case)
    check_swing(case)
    note_rates(case)
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return frame + 30


# ============================================================================
# Armed starts at rate 64
# ============================================================================

ARM_RATE = 64
ARM_RATE_MID = 24


def crossing(x0, x1, first):
    """Smoothstep whose first segment is first steps long, so its first
    frame at ARM_RATE crosses into the second."""
    return smooth(x0, x1, 20 * ARM_RATE, [first])


def build_rate_arm(case):
    """Lane 0 is armed twice at rate 64. Both candidates of the first arm
    cross a segment end in their first frame. The bright candidate of the
    second arm has a first frame shorter than the rate, and the window
    decides DARK, so no SHORT_SEGMENT is posted. A third arm at rate 24
    decides BRIGHT and crosses a segment end in its first frame."""
    g = case.f0 + 10
    x = G.elec_x
    rest = G.span_shape(case, "rest0", 24, 35, 24, 35)
    right = G.span_shape(case, "right0", 24, 47, 24, 47)
    left = G.span_shape(case, "left0", 12, 35, 12, 35)
    x0, x1 = x(30), x(36)
    r0 = G.prim(case, rest, "linear", G.hold(x0))
    b1 = G.prim(case, right, "linear", crossing(x0, x1, 40))
    c1 = G.prim(case, left, "linear", crossing(x0, x(24), 25))
    short = path(x1, [(10, x1 + um(1), 0), (20, x1 + um(3), 0),
                      (20 * ARM_RATE, x(42), 0)])
    b2 = G.prim(case, right, "linear", short)
    c2 = G.prim(case, right, "linear", crossing(x1, x0, 64))
    b3 = G.prim(case, right, "linear", smooth(x0, x1, 20 * ARM_RATE_MID, [10]))
    c3 = G.prim(case, right, "linear", G.hold(x0))
    assert case.descs[b2]["traj"].play(ARM_RATE).short == [0]
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)

    # First arm decides BRIGHT. Each window is issued ahead of its arm,
    # which names it 0 back.
    ch = 8
    case.zones[ch] = G.parked_zone(case, 0, 30)
    f8 = g + 15
    case.action(16 * f8, 16 * f8 - ISSUE_LEAD - 4, "WINDOW", a=ch, imm=20)
    for f in (f8 + 1, f8 + 2, f8 + 3):
        case.photon(ch, 16 * f + G.STROBE_TICK + 7)
    result, tick = case.window(ch, 1, f8, 20)
    assert result == G.RES_BRIGHT
    free = case.lane_cmd(0, "LANE_ARM", 16 * f8, issue=16 * f8 - ISSUE_LEAD,
                         desc=(b1, c1), arm=(ch, 0, G.RES_BRIGHT),
                         start=G.armed_start(tick), rate=ARM_RATE)

    # second arm decides DARK on a window without photons
    ch = 9
    case.zones[ch] = G.parked_zone(case, 0, 36)
    f9 = free + 15
    case.action(16 * f9, 16 * f9 - ISSUE_LEAD - 4, "WINDOW", a=ch, imm=20)
    result, tick = case.window(ch, 1, f9, 20)
    assert result == G.RES_DARK
    done = case.lane_cmd(0, "LANE_ARM", 16 * f9, issue=16 * f9 - ISSUE_LEAD,
                         desc=(b2, c2), arm=(ch, 0, G.RES_DARK),
                         start=G.armed_start(tick), rate=ARM_RATE)

    # third arm at a rate between the ends decides BRIGHT
    ch = 10
    case.zones[ch] = G.parked_zone(case, 0, 30)
    f10 = done + 15
    case.action(16 * f10, 16 * f10 - ISSUE_LEAD - 4, "WINDOW", a=ch, imm=20)
    for f in (f10 + 1, f10 + 2, f10 + 3):
        case.photon(ch, 16 * f + G.STROBE_TICK + 7)
    result, tick = case.window(ch, 1, f10, 20)
    assert result == G.RES_BRIGHT
    done = case.lane_cmd(0, "LANE_ARM", 16 * f10, issue=16 * f10 - ISSUE_LEAD,
                         desc=(b3, c3), arm=(ch, 0, G.RES_BRIGHT),
                         start=G.armed_start(tick), rate=ARM_RATE_MID)
    if case.descs[b3]["traj"].play(ARM_RATE_MID).crossings[:1] != [0]:
        raise ValueError("candidate %d does not cross in its first frame" % b3)
    for desc in (b1, c1):
        if case.descs[desc]["traj"].play(ARM_RATE).crossings[:1] != [0]:
            raise ValueError("candidate %d does not cross in its first "
                             "frame" % desc)
    check_swing(case)
    note_rates(case)
    case.emit_issued()
    case.prog.emit("HALT")
    case.keys["latency_lane"] = 0
    case.end_state.update({0: G.LANE_HOLD})
    return done + 20


# ============================================================================
# Eight lanes staging at once
# ============================================================================

def build_rate_stage8(case):
    """Three rounds of LANE_START for all eight lanes, stamped for one
    sample point and issued back to back: at rate 1 with the lead of
    E + 17, at rate 64 with the lead of E + 17 + 64, and at rate 64 with
    the lead of rate 1, so every lane starts late by the extra staging."""
    g = case.f0 + 10
    x = G.elec_x
    prog = case.prog
    moves = {}
    for lane in range(G.N_LANES):
        lo = 24 * lane
        shp = G.span_shape(case, "st%d" % lane, lo, lo + 23, lo, lo + 23)
        for rate in (1, 64):
            moves[lane, rate] = (
                G.prim(case, shp, "linear",
                       G.glide(x(lo + 6), x(lo + 16), 30 * rate)),
                G.prim(case, shp, "linear",
                       G.glide(x(lo + 16), x(lo + 6), 30 * rate)))
    rounds = ((1, 0, list(range(8)), 0),
              (64, 0, [5, 2, 7, 0, 3, 6, 1, 4], 1),
              (64, G.H["STAGE_JUMP_TICKS"], list(range(7, -1, -1)), 0))
    frame = g + 20
    for rate, lag, order, turn in rounds:
        extra = stage_extra("LANE_START", rate)
        lead = more.staged_ready([(k, "LANE_START") for k in range(8)])[-1]
        first = 16 * frame - lead - extra + lag
        wait = first - 3
        prog.wait_time(wait)
        prog.emit("DELAY", imm=16 * frame - prog.cursor)
        prog.cursor = 16 * frame
        ready = more.staged_ready([(first + k, "LANE_START")
                                   for k in range(8)])
        starts = {}
        for lane, tick in zip(order, ready):
            desc = moves[lane, rate][turn]
            prog.emit("LANE_START", a=lane, b=desc, imm=rate - 1)
            starts[lane] = max(frame, -(-(tick + extra) // 16))
            case.lane_cmd(lane, "LANE_START", 16 * frame, issue=wait,
                          desc=desc, start=starts[lane], rate=rate)
            case.actions.pop()
        case.notes.append("rate %d stamped for frame %d, starts %s" %
                          (rate, frame, [starts[lane] for lane in range(8)]))
        frame = max(s["frame"] + s["steps"] for s in case.starts) + 12
    check_swing(case)
    prog.emit("HALT")
    case.keys["start_check"] = 1
    case.end_state.update({lane: G.LANE_HOLD for lane in range(8)})
    return frame + 10


# ============================================================================
# Branch to a start at rate 64
# ============================================================================

BRANCH_RATE = 64


def build_rate_branch(case):
    """As branch_strobe, with every LANE_START after a BRANCH played at
    rate 64, so each start waits for the staging of its first jump."""
    return more.branch_strobe(case, BRANCH_RATE,
                              stage_extra("LANE_START", BRANCH_RATE))


# ============================================================================
# Split and merge
# ============================================================================

def build_rate_split_merge(case):
    """A split at rate 5 whose partner refuses a start while reserved, the
    partner gating a zone at its end position, and a merge at rate 64."""
    g = case.f0 + 10
    x = G.elec_x
    shp = G.span_shape(case, "split", 96, 119, 96, 119)
    other = G.span_shape(case, "other", 130, 141, 130, 141)
    part_end = x(113)
    sp = G.prim(case, shp, "split", G.glide(x(107.5), x(101), 60 * 5),
                part=(108, 119, part_end))
    mg = G.prim(case, shp, "merge", G.glide(x(101), x(107.5), 60 * 64))
    stray = G.prim(case, other, "linear", G.hold(x(135)))

    settle = case.lane_cmd(2, "SPLIT", 16 * g, issue=16 * g - ISSUE_LEAD,
                           desc=sp, partner=3, start=g, rate=5)
    bad = 16 * (g + 20) + 4
    case.lane_cmd(3, "LANE_START", bad + 200, issue=bad, desc=stray)
    case.expect_fault(G.FLT_ILLEGAL_LANE, 3, bad // 16, bad // 16 + 2)

    case.sets.append((3, settle, part_end))
    ch = 14
    case.zones[ch] = G.parked_zone(case, 3, 113)
    first = settle + 3
    case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=20)
    for f in (first + 1, first + 2, first + 3):
        case.photon(ch, 16 * f + G.STROBE_TICK + 7)
    result, _ = case.window(ch, 1, first, 20)
    assert result == G.RES_BRIGHT

    merge = settle + 30
    done = case.lane_cmd(2, "MERGE", 16 * merge,
                         issue=16 * merge - ISSUE_LEAD, desc=mg, partner=3,
                         start=merge, rate=64)
    check_legal(case)
    check_swing(case)
    note_rates(case)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_pos.update({3: part_end})
    case.end_state.update({2: G.LANE_HOLD, 3: G.LANE_IDLE})
    return done + 20


# ============================================================================
# Aborts
# ============================================================================

def abort_and_clear(case, abort, lanes):
    """CTRL.ABORT taking effect at sample point 16 * abort, then the clear
    once every electrode has ramped. Every step limit is the largest, so
    the ramp takes one frame."""
    done = abort
    case.at_tick(16 * abort - 12, "W %04x %08x" % (G.REG_CTRL, G.CTRL_ABORT))
    case.at_tick(16 * (done + 5) + 2,
                 "R %04x 0000000c 0000000c" % G.REG_STATUS,
                 "W %04x %08x" % (G.REG_CTRL, G.CTRL_ABORT_CLEAR))
    case.abort_frame = abort
    case.aborted = 0
    for lane in lanes:
        case.end_pos[lane] = case.position(lane, abort)[0]
        case.end_state[lane] = G.LANE_IDLE
    return done + 5


def build_rate_abort_pass(case):
    """CTRL.ABORT while lane 0 plays a junction pass at rate 64 and lane 2
    moves at rate 16, with a window open and one waiting."""
    junction = 0x04
    g = case.f0 + 10
    x = G.elec_x
    appr0 = G.span_shape(case, "approach0", 48, 71, 48, 71)
    pass0 = G.span_shape(case, "pass0", 60, 83, 58, 83)
    move2 = G.span_shape(case, "move2", 150, 173, 150, 173)
    a0 = G.prim(case, appr0, "approach", G.glide(x(52), x(64), 40 * 64),
                junction)
    p0 = G.prim(case, pass0, "pass", G.glide(x(64), x(80), 80 * 64),
                junction)
    m2 = G.prim(case, move2, "linear", G.glide(x(154), x(170), 80 * 16))

    free = case.lane_cmd(0, "LANE_START", 16 * g, issue=16 * g - ISSUE_LEAD,
                         desc=a0, start=g, rate=64)
    passing = free + 13
    case.lane_cmd(0, "LANE_START", 16 * passing,
                  issue=16 * passing - ISSUE_LEAD, desc=p0, start=passing,
                  rate=64)
    abort = passing + 30
    case.lane_cmd(2, "LANE_START", 16 * (passing + 5),
                  issue=16 * (passing + 5) - ISSUE_LEAD, desc=m2,
                  start=passing + 5, rate=16)

    ch = 10
    case.zones[ch] = G.zone(0, x(66), x(78), 1 << 62, w1=100, w0=5,
                            bright=100000, dark=-100000)
    case.action(16 * (passing + 10), 16 * (passing + 10) - 100, "WINDOW",
                a=ch, imm=200)
    case.action(16 * (abort + 100), 16 * (passing + 12), "WINDOW", a=ch,
                imm=10)
    case.expect.append("result %d 1 %d %d" % (ch, G.RES_ABORTED, 16 * abort))
    case.expect.append("result %d 2 %d %d" % (ch, G.RES_ABORTED, 16 * abort))
    check_swing(case)
    case.emit_issued()
    case.prog.emit("HALT")
    done = abort_and_clear(case, abort, (0, 2))
    case.notes.append("abort at frame %d" % abort)
    return done + 30


def build_rate_abort_short(case):
    """Lane 1 plays a short frame at rate 16 and posts SHORT_SEGMENT.
    Lane 0 would play its first short frame at the sample point where an
    abort takes effect, so that frame takes no steps and posts nothing."""
    g = case.f0 + 10
    x = G.elec_x
    shapes = [G.span_shape(case, "short%d" % lane, lo, lo + 23, lo + 2,
                           lo + 21) for lane, lo in ((0, 24), (1, 96))]
    rate = 16
    trajs = []
    for lane, lo in ((0, 24), (1, 96)):
        home = x(lo + 6)
        trajs.append(path(home, [(12 * rate + 8, home + um(60), um(1) // 4),
                                 (5, home + um(62), um(1) // 4),
                                 (40 * rate, home + um(600), 0)]))
    starts = (g, g - 6)
    for lane in (0, 1):
        desc = G.prim(case, shapes[lane], "linear", trajs[lane])
        case.lane_cmd(lane, "LANE_START", 16 * starts[lane],
                      issue=16 * starts[lane] - ISSUE_LEAD, desc=desc,
                      start=starts[lane], rate=rate)
    first = trajs[0].play(rate).short[0]
    assert first > 0
    abort = g + first
    expect_short(case, case.starts[1])
    check_swing(case)
    note_rates(case)
    case.emit_issued()
    case.prog.emit("HALT")
    done = abort_and_clear(case, abort, (0, 1))
    case.notes.append("abort at frame %d, lane 0's first short frame" % abort)
    return done + 30


# ============================================================================
# Segments shorter than the rate
# ============================================================================

def build_rate_short(case):
    """Segments shorter than the rate in the middle of a trajectory, at its
    start and in a row, on two lanes and two primitives of one lane. Each
    primitive posts SHORT_SEGMENT once, in its first short frame."""
    g = case.f0 + 10
    x = G.elec_x
    shp0 = G.span_shape(case, "short0", 24, 47, 26, 45)
    shp1 = G.span_shape(case, "short1", 120, 143, 122, 141)
    a = x(30)
    mid = path(a, [(100, a + um(30), um(1) // 8), (5, a + um(31), um(1) // 8),
                   (6, a + um(32), um(1) // 8), (60, a + um(40), 0),
                   (3, a + um(40), 0), (4, a + um(41), 0),
                   (150, a + um(90), 0)])
    back = path(mid.endpoint, [(88, a + um(60), -um(1) // 4),
                               (7, a + um(59), -um(1) // 4),
                               (200, a, 0)])
    b = x(126)
    head = path(b, [(10, b + um(2), um(1) // 8), (20, b + um(6), um(1) // 4),
                    (40 * 64, x(136), 0)])
    frame = g
    for desc in (G.prim(case, shp0, "linear", mid),
                 G.prim(case, shp0, "linear", back)):
        after = case.lane_cmd(0, "LANE_START", 16 * frame,
                              issue=16 * frame - ISSUE_LEAD, desc=desc,
                              start=frame, rate=16)
        expect_short(case, case.starts[-1])
        frame = after + 10
    done = case.lane_cmd(1, "LANE_START", 16 * (g + 4),
                         issue=16 * (g + 4) - ISSUE_LEAD,
                         desc=G.prim(case, shp1, "linear", head),
                         start=g + 4, rate=64)
    expect_short(case, case.starts[-1])
    case.faults.sort(key=lambda f: f[2])
    for st in case.starts:
        if not case.played(st).short:
            raise ValueError("lane %d plays no short frame" % st["lane"])
    check_swing(case)
    note_rates(case)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD})
    return max(frame, done) + 30


REFILL_RATE = 64
REFILL_LEAD = 20
REFILL_RUN = 24


def build_rate_refill(case):
    """All eight lanes play one-step segments in a row at rate 64, from
    bank 1 alone. Each lead segment ends on a frame end in the same frame
    for every lane, so from then on every lane loads one segment and would
    cross into another in every frame, and all eight ask the bank for their
    refills in the same cycles. The one-step segments differ from each
    other, so a segment read late moves the lane elsewhere."""
    g = case.f0 + 10
    x = G.elec_x
    rate = REFILL_RATE
    last = 0
    shorts = {}
    for lane in range(G.N_LANES):
        lo = 24 * lane
        shp = G.span_shape(case, "refill%d" % lane, lo, lo + 23, lo + 2,
                           lo + 21)
        home = x(lo + 6)
        frame = g + 2 * lane
        lead = (REFILL_LEAD - 2 * lane) * rate
        there = home + um(20)
        points = [(lead, there, um(1) // 64)]
        for step in range(REFILL_RUN):
            there += (1 + step % 3) * (um(1) // 64)
            points.append((1, there, (1 + step % 5) * (um(1) // 64)))
        points.append((30 * rate, home + um(300), 0))
        traj = path(home, points)
        desc = G.prim(case, shp, "linear", traj)
        last = max(last, case.start(lane, desc, frame, rate=rate))
        shorts[lane] = frame + case.played(case.starts[-1]).short[0]

    # The eight faults of one frame are posted in round-robin order from
    # lane 1, and the last four can be counted a frame later
    for i in range(G.N_LANES):
        lane = (i + 1) % G.N_LANES
        case.expect_fault(FLT_SHORT_SEGMENT, lane, shorts[lane],
                          shorts[lane] + 1 + i // 4)
    check_swing(case)
    note_rates(case)
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return last + 30


# ============================================================================
# Gate closed by a faster playback
# ============================================================================

def build_rate_gate(case):
    """One constant-speed glide through a zone, played at rate 4 and back
    at rate 16. The zone's speed limit lies between the two speeds, so the
    window of the first pass decides BRIGHT and the window of the second
    sees no open frame."""
    g = case.f0 + 10
    x = G.elec_x
    shp = G.span_shape(case, "gate", 60, 83, 62, 81)
    step = um(1.5)
    steps = 700
    a = x(64)
    there = G.prim(case, shp, "linear", linear(a, step, steps))
    b = case.descs[there]["traj"].endpoint
    back = G.prim(case, shp, "linear", linear(b, -step, steps))
    ch = 11
    centre = (a + b) // 2
    case.zones[ch] = G.zone(0, centre - um(150), centre + um(150), 8 * step,
                            w1=100, w0=10, bright=250, dark=-1000)
    frame = g
    number = 0
    for desc, rate in ((there, 4), (back, 16)):
        start = frame
        frame = case.lane_cmd(0, "LANE_START", 16 * start,
                              issue=16 * start - ISSUE_LEAD, desc=desc,
                              start=start, rate=rate)
        play = case.descs[desc]["traj"].play(rate)
        inside = [j for j, p in enumerate(play.pos)
                  if abs(p - centre) < um(100)]
        first = start + inside[0]
        number += 1
        case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=6)
        for f in range(first, first + 6):
            case.photon(ch, 16 * f + G.STROBE_TICK + 7)
        result, tick = case.window(ch, number, first, 6)
        assert result == (G.RES_BRIGHT if rate == 4 else G.RES_TIMEOUT)
        if result == G.RES_TIMEOUT:
            case.expect_fault(G.FLT_READOUT_TIMEOUT, ch, tick // 16,
                              (tick + 6) // 16)
        frame += 10
    check_swing(case)
    note_rates(case)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return frame + 30


# ============================================================================
# Rate change between primitives
# ============================================================================

def build_rate_change(case):
    """One lane plays two descriptors in turn at rates 1, 9, 64, 2, 33 and
    64, each start stamped for the end of the previous last settle frame,
    so every command is staged at its own rate while the lane plays at the
    previous one."""
    x = G.elec_x
    shp = G.span_shape(case, "change", 60, 83, 62, 81)
    a, b = x(66), x(69)
    there = G.prim(case, shp, "linear", smooth(a, b, 640, [200, 200]))
    back = G.prim(case, shp, "linear", smooth(b, a, 640, [150, 260]))
    frame = case.f0 + 10
    for turn, rate in enumerate((1, 9, 64, 2, 33, 64)):
        desc = (there, back)[turn % 2]
        frame = case.lane_cmd(0, "LANE_START", 16 * frame,
                              issue=16 * frame - ISSUE_LEAD, desc=desc,
                              start=frame, rate=rate)
    case.keys["start_check"] = 1
    check_legal(case)
    check_swing(case)
    note_rates(case)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return frame + 30


# ============================================================================
# Refused command at a rate
# ============================================================================

def build_rate_refuse(case):
    """A LANE_START naming a split descriptor is refused in tick E + 2, with
    a LANE_START queued behind it. Played at rate 64 the refused command
    stages its first jump, so the next one asks for the port in tick
    E + 16 + 64. Played at rate 1 it asks in tick E + 14. Each pair leaves
    so that the second start is ready exactly at a sample point, and is
    stamped earlier, so a start a tick early or late moves a frame."""
    g = case.f0 + 10
    x = G.elec_x
    prog = case.prog
    shp = G.span_shape(case, "refuse0", 24, 47, 24, 47)
    rest = G.prim(case, shp, "linear", G.hold(x(30)))
    wrong = G.prim(case, shp, "split", G.glide(x(30), x(36), 64 * 30),
                   part=(40, 47, x(44)))
    moves = (G.prim(case, shp, "linear", G.glide(x(30), x(36), 30)),
             G.prim(case, shp, "linear", G.glide(x(36), x(30), 30)))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=rest, start=g)
    case.emit_issued()

    words = G.H["STAGE_WORDS_START"]
    ask = G.H["STAGE_ASK_TICKS"]
    ready_after = G.H["STAGE_READY_TICKS"]
    frame = g + 30
    for turn, rate in enumerate((64, 1)):
        if rate > 1:
            restage = 16 + stage_extra("LANE_START", rate)
        else:
            restage = 14
        lead = ask + words + restage + words + ready_after

        # the wait resolves at W, the DELAY takes a slot and the two
        # commands leave in ticks W + 3 and W + 4
        leave = 16 * frame - lead
        prog.wait_time(leave - 3)
        stamp = 16 * -(-prog.cursor // 16)
        assert stamp < 16 * frame
        prog.emit("DELAY", imm=stamp - prog.cursor)
        prog.cursor = stamp
        prog.emit("LANE_START", a=0, b=wrong, imm=rate - 1)
        prog.emit("LANE_START", a=0, b=moves[turn])
        refused = leave + ask + words + 2
        case.expect_fault(G.FLT_ILLEGAL_LANE, 0, refused // 16 - 1,
                          refused // 16 + 2)
        steps = case.descs[moves[turn]]["traj"].play(1).steps
        case.starts.append(dict(lane=0, desc=moves[turn], frame=frame,
                                steps=steps, op="LANE_START", partner=0,
                                cal=None, ts=stamp, rate=1))
        case.notes.append("refused at rate %d in tick %d, next start ready "
                          "at frame %d" % (rate, refused, frame))
        frame += steps + 20
    prog.emit("HALT")
    case.keys["start_check"] = 1
    case.end_state.update({0: G.LANE_HOLD})
    return frame + 20


CASES = {
    "rate_refuse": build_rate_refuse,
    "rate_endpoints": build_rate_endpoints,
    "rate_reversal": build_rate_reversal,
    "rate_arm": build_rate_arm,
    "rate_stage8": build_rate_stage8,
    "rate_branch": build_rate_branch,
    "rate_split_merge": build_rate_split_merge,
    "rate_abort_pass": build_rate_abort_pass,
    "rate_abort_short": build_rate_abort_short,
    "rate_short": build_rate_short,
    "rate_refill": build_rate_refill,
    "rate_gate": build_rate_gate,
    "rate_change": build_rate_change,
}

# Cases built like the random ones, from a later first frame
RANDOM_CASES = {
    "rate_accuracy": build_rate_accuracy,
    "rate_lanes8": build_rate_lanes8,
}
