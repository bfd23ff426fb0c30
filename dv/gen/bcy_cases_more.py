# ============================================================================
# bcy_cases_more.py : directed cases for faults and corner paths
# ============================================================================

import copy

# The generator module, set by register() so that the helpers of
# bcy_gen.py are shared without a circular import
G = None

FLT_ILLEGAL_INSTR = 4
FLT_ARM_NO_DECISION = 8
FLT_ACQUIRE_TIMEOUT = 9
FLT_OUTSIDE_GRID = 11
FLT_ENDPOINT = 12

REG_IRQ_STATUS = 0x000C
REG_SEQ_PC = 0x0018
REG_LATE_COUNT = 0x0068
REG_ACQUIRE_TIMEOUT = 0x0070

IRQ_SEQ = 0x40
STATUS_RUNNING = 0x01
STATUS_HALTED = 0x02
LANE_ABORT = 8
UNDEFINED_OP = 0x09
LLR_MAX = (1 << 23) - 1
LLR_MIN = -(1 << 23)


def write(addr, data):
    return "W %04x %08x" % (addr, data)


def read(addr, mask, value):
    return "R %04x %08x %08x" % (addr, mask, value)


def lane_state(lane):
    return G.REG_LANE_STATE + 4 * lane


def late_emit(prog, tick, back, op, **fields):
    """Issues one command whose timestamp lies back ticks before the cursor
    that a wait at tick leaves."""
    prog.wait_time(tick)
    prog.emit("DELAY", imm=-back)
    prog.cursor -= back
    prog.emit(op, **fields)


def rest_lane(case, lane, lo, hi, e):
    shp = G.span_shape(case, "rest%d" % lane, lo, hi, lo, hi)
    return shp, G.prim(case, shp, "linear", G.hold(G.elec_x(e)))


# ============================================================================
# Sequencer faults, loops, release, IRQ and the ABORT instruction
# ============================================================================

def build_seq_faults(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    _, r1 = rest_lane(case, 1, 44, 55, 50)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.emit_issued()

    # A release stamped 64 ticks in the past frees 44-51 for lane 1
    release = g + 20
    case.at_tick(16 * (release - 5) + 2, read(lane_state(0), 0xF, G.LANE_HOLD))
    late_emit(prog, 16 * release - 20, 64, "LANE_RELEASE", a=0)
    case.expect_fault(G.FLT_LATE_CMD, 0, release - 3, release + 1)
    case.at_tick(16 * (release + 5) + 2, read(lane_state(0), 0xF, G.LANE_IDLE))
    case.lane_cmd(1, "LANE_START", 16 * (release + 10), issue=16 * release,
                  desc=r1, start=release + 10)
    case.emit_issued()

    # Late window on lane 1's zone. W0 is zero and the photons come
    # frames after any open frame the late command can reach, so the
    # decision does not depend on the exact open frame.
    ch = 3
    win = release + 30
    case.zones[ch] = G.zone(1, G.elec_x(49), G.elec_x(51), 1 << 40, w1=100,
                            w0=0, bright=300, dark=-1000)
    late_emit(prog, 16 * win - 20, 64, "WINDOW", a=ch, imm=20)
    case.expect_fault(G.FLT_LATE_CMD, 1, win - 3, win + 1)
    for f in (win + 4, win + 5, win + 6):
        case.photon(ch, 16 * f + 48)
    result, _ = case.window(ch, 1, win, 20)
    assert result == G.RES_BRIGHT
    case.at_tick(16 * (win + 25) + 2, read(REG_LATE_COUNT, 0xFFFFFFFF, 2))

    # Nested loops, three outer and two inner passes, each pass a pulse
    start = 16 * (win + 30)
    prog.wait_time(start)
    tick = prog.cursor
    prog.emit("LOOP_SET", a=0, imm=3)
    prog.label("outer")
    prog.emit("LOOP_SET", a=1, imm=2)
    prog.label("inner")
    for ttl, counter, label in ((10, 1, "inner"), (11, 0, "outer")):
        prog.emit("TTL", a=ttl, b=1)
        prog.emit("DELAY", imm=16)
        prog.emit("TTL", a=ttl, b=0)
        prog.emit("DELAY", imm=16)
        prog.emit_jump("LOOP", label, a=counter)
    for _ in range(3):
        for ttl in (10, 10, 11):
            case.expect.append("ttl %d 1 %d %d" % (ttl, tick, tick))
            case.expect.append("ttl %d 0 %d %d" % (ttl, tick + 16, tick + 16))
            tick += 32
    prog.cursor = tick

    # IRQ, then an undefined opcode at an index above 255
    irq = tick // 16 + 10
    case.at_tick(16 * (irq - 3) + 2, read(REG_IRQ_STATUS, IRQ_SEQ, 0))
    prog.wait_time(16 * irq + 4)
    prog.emit_jump("JUMP", "far")
    while len(prog.code) < 300:
        prog.emit("NOP")
    prog.label("far")
    prog.emit("IRQ")
    bad = len(prog.code)

    # named only so that the program listing can print it
    G.OP.setdefault("UNDEFINED", UNDEFINED_OP)
    prog.emit("UNDEFINED")
    case.expect_fault(FLT_ILLEGAL_INSTR, bad & 0xFF, irq, irq + 1)
    case.at_tick(16 * (irq + 4) + 2,
                 read(REG_IRQ_STATUS, IRQ_SEQ, IRQ_SEQ),
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_HALTED),
                 write(REG_IRQ_STATUS, IRQ_SEQ),
                 read(REG_IRQ_STATUS, IRQ_SEQ, 0))

    # Restart at part 2, which aborts. Both lanes enter ABORT, the ramp
    # ends and the clear returns them to IDLE.
    restart = irq + 10
    abort = restart + 20
    part2 = len(prog.code)
    prog.wait_time(16 * abort - 20)
    prog.emit("ABORT")
    prog.emit("HALT")
    case.at_tick(16 * restart + 2, write(G.REG_SEQ_START, part2),
                 write(G.REG_CTRL, G.CTRL_RUN))
    case.at_tick(16 * (restart + 5) + 2,
                 read(G.REG_STATUS, 0x0F, STATUS_RUNNING))
    case.at_tick(16 * (abort + 5) + 2,
                 "P %04x 0000000c 0000000c" % G.REG_STATUS,
                 read(G.REG_STATUS, STATUS_RUNNING, 0),
                 read(lane_state(0), 0xF, LANE_ABORT),
                 read(lane_state(1), 0xF, LANE_ABORT),
                 write(G.REG_CTRL, G.CTRL_ABORT_CLEAR))
    case.at_tick(16 * (abort + 12) + 2,
                 read(G.REG_STATUS, 0x0C, 0),
                 read(lane_state(0), 0xF, G.LANE_IDLE),
                 read(lane_state(1), 0xF, G.LANE_IDLE))
    case.abort_frame = abort
    case.aborted = 0
    case.end_state.update({0: G.LANE_IDLE, 1: G.LANE_IDLE})
    return abort + 30


# ============================================================================
# Late TTL events
# ============================================================================

def build_ttl_late(case):
    g = case.f0 + 10
    prog = case.prog
    case.at_tick(16 * g + 2, read(REG_LATE_COUNT, 0xFFFFFFFF, 0))

    # (channel, delay, ticks behind the cursor). The TTL instruction runs
    # two ticks after its wait and is queued a tick later, at q. Late
    # events are kept 3 ticks clear of q + 5, and the late command far
    # below q.
    events = ((40, 0, 7), (41, 20, 40), (42, 2, 0), (43, 0, 7))
    late_cmds = 0
    late_ttls = 0
    tick = 16 * (g + 10) + 4
    for ch, delay, back in events:
        case.ttl_delay[ch] = delay
        prog.wait_time(tick)
        prog.emit("DELAY", imm=-back)
        prog.emit("TTL", a=ch, b=1)
        ts = tick + G.ISSUE_LATENCY - back
        queued = tick + 3
        if ts < queued:
            late_cmds += 1
            case.expect_fault(G.FLT_LATE_CMD, 2, queued // 16,
                              queued // 16 + 1)
        if ts + delay < queued + G.TTL_LEAD:
            late_ttls += 1
            case.expect.append("ttl %d 1 %d %d" % (ch, queued,
                                                   queued + G.TTL_LEAD))
            case.expect_fault(G.FLT_LATE_TTL, ch, queued // 16,
                              (queued + G.TTL_LEAD) // 16 + 1)
        else:
            case.expect.append("ttl %d 1 %d %d" % (ch, ts + delay,
                                                   ts + delay))
        tick += 16 * 4

    # the channel of a late event still lands the next one on its tick
    prog.wait_time(tick)
    prog.emit("DELAY", imm=30)
    prog.emit("TTL", a=43, b=0)
    ts = tick + G.ISSUE_LATENCY + 30
    case.expect.append("ttl 43 0 %d %d" % (ts, ts))
    prog.emit("HALT")
    done = ts // 16 + 10
    case.at_tick(16 * done + 2, read(REG_LATE_COUNT, 0xFFFFFFFF,
                                     (late_ttls << 16) | late_cmds))
    return done + 20


# ============================================================================
# Readout timeout, saturation and decisions in one cycle
# ============================================================================

def build_readout_timeout(case):
    g = case.f0 + 10
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    first = g + 20

    def open_window(ch, frame, length):
        case.action(16 * frame, 16 * frame - 100, "WINDOW", a=ch, imm=length)
        return case.window(ch, 1, frame, length)

    # channel 0 gates on a zone the lane never enters
    case.zones[0] = G.zone(0, G.elec_x(60), G.elec_x(62), 1 << 40)
    _, tick = open_window(0, first, 10)
    case.expect_fault(G.FLT_READOUT_TIMEOUT, 0, tick // 16, (tick + 6) // 16)

    # Channel 1 climbs by two full-weight photons a frame, channel 2 falls
    # by the largest W0. Each reaches its threshold only by saturating.
    case.zones[1] = G.parked_zone(case, 0, 45, w0=0, bright=LLR_MAX,
                                  dark=LLR_MIN)
    case.zones[1]["w1"] = 0xFFFF
    case.zones[2] = G.parked_zone(case, 0, 45, w0=0xFFFF, bright=LLR_MAX,
                                  dark=LLR_MIN)
    case.zones[2]["w1"] = 1
    for f in range(first, first + 70):
        case.photon(1, 16 * f + 44)
        case.photon(1, 16 * f + 52)
    result, tick = open_window(1, first, 80)
    assert (result, tick) == (G.RES_BRIGHT, 16 * (first + 64) + 57)
    result, tick = open_window(2, first, 140)
    assert (result, tick) == (G.RES_DARK, 16 * (first + 128) + 57)

    # channels 4 and 5 decide BRIGHT and channel 6 DARK in one cycle
    same = first + 20
    case.zones[4] = G.parked_zone(case, 0, 45, w0=0, bright=300, dark=-1000)
    case.zones[5] = G.parked_zone(case, 0, 45, w0=0, bright=300, dark=-1000)
    case.zones[6] = G.parked_zone(case, 0, 45, w0=100, bright=300, dark=-300)
    for ch in (4, 5):
        for f in (same, same + 1, same + 2):
            case.photon(ch, 16 * f + 48)
    ticks = set()
    for ch, want in ((4, G.RES_BRIGHT), (5, G.RES_BRIGHT), (6, G.RES_DARK)):
        result, tick = open_window(ch, same, 10)
        assert result == want
        ticks.add(tick)
    assert len(ticks) == 1
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return first + 160


# ============================================================================
# Arms that end undecided, and an arm with an approach candidate
# ============================================================================

def build_arm_undecided(case):
    g = case.f0 + 10
    span = G.span_shape
    glide = G.glide
    x = G.elec_x
    rest0, r0 = rest_lane(case, 0, 24, 35, 30)
    right0 = span(case, "right0", 24, 47, 24, 47)
    left0 = span(case, "left0", 12, 35, 12, 35)
    b0 = G.prim(case, right0, "linear", glide(x(30), x(40), 40))
    c0 = G.prim(case, left0, "linear", glide(x(30), x(18), 40))
    rest1, r1 = rest_lane(case, 1, 72, 83, 78)
    right1 = span(case, "right1", 72, 95, 72, 95)
    left1 = span(case, "left1", 60, 83, 60, 83)
    b1 = G.prim(case, right1, "linear", glide(x(78), x(90), 40))
    c1 = G.prim(case, left1, "linear", glide(x(78), x(66), 40))
    junction = 0x10
    rest2, r2 = rest_lane(case, 2, 144, 155, 150)
    appr2 = span(case, "approach2", 144, 161, 144, 161)
    left2 = span(case, "left2", 138, 155, 138, 155)
    a2 = G.prim(case, appr2, "approach", glide(x(150), x(158), 40), junction)
    c2 = G.prim(case, left2, "linear", glide(x(150), x(142), 40))
    appr3 = span(case, "approach3", 168, 179, 168, 179)
    a3 = G.prim(case, appr3, "approach", glide(x(176), x(170), 40), junction)
    for lane, desc in ((0, r0), (1, r1), (2, r2)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)

    def armed_window(ch, frame, length):
        case.action(16 * frame, 16 * frame - 100, "WINDOW", a=ch, imm=length)
        return case.window(ch, 1, frame, length)

    def seen_by_lane(tick):
        return (tick + 2 + 15) // 16

    # Lane 0's window sees one photon and ends UNDECIDED, so the lane is
    # disarmed, keeps its grant and later takes a plain start
    f8 = g + 15
    case.zones[8] = G.parked_zone(case, 0, 30, w0=0, bright=1000, dark=-1000)
    case.photon(8, 16 * (f8 + 2) + 48)
    result, tick = armed_window(8, f8, 10)
    assert result == G.RES_UNDECIDED
    case.lane_cmd(0, "LANE_ARM", 16 * f8, issue=16 * f8 - 100,
                  desc=(b0, c0), arm=(8, 0, G.RES_BRIGHT))
    seen = seen_by_lane(tick)
    case.expect_fault(FLT_ARM_NO_DECISION, 0, tick // 16, seen + 2)
    case.lane_cmd(0, "LANE_START", 16 * (seen + 10), desc=c0,
                  start=seen + 10)

    # lane 1's zone lies beyond its ion, so its window times out
    f9 = f8 + 40
    case.zones[9] = G.zone(1, x(88), x(90), 1 << 40)
    result, tick = armed_window(9, f9, 10)
    assert result == G.RES_TIMEOUT
    case.lane_cmd(1, "LANE_ARM", 16 * f9, issue=16 * f9 - 100,
                  desc=(b1, c1), arm=(9, 0, G.RES_BRIGHT))
    seen = seen_by_lane(tick)
    case.expect_fault(G.FLT_READOUT_TIMEOUT, 9, tick // 16, (tick + 6) // 16)
    case.expect_fault(FLT_ARM_NO_DECISION, 1, tick // 16, seen + 2)

    # Lane 2 arms an approach (BRIGHT) and a linear move (DARK). The DARK
    # start releases the junction, and lane 3's approach on the same
    # junction, asked for three frames later, is granted.
    f10 = f9 + 40
    case.zones[10] = G.parked_zone(case, 2, 150)
    result, tick = armed_window(10, f10, 20)
    assert result == G.RES_DARK
    go = tick // 16 + 1
    case.lane_cmd(2, "LANE_ARM", 16 * f10, issue=16 * f10 - 100,
                  desc=(a2, c2), arm=(10, 0, G.RES_DARK), start=go)
    done = case.lane_cmd(3, "LANE_START", 16 * (go + 10),
                         issue=16 * (go + 3), desc=a3, start=go + 10)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(4)})
    return done + 20


# ============================================================================
# Acquire timeout
# ============================================================================

def build_acquire_timeout(case):
    g = case.f0 + 10
    span = G.span_shape
    x = G.elec_x
    limit = 8
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    _, r1 = rest_lane(case, 1, 52, 63, 58)
    wide1 = span(case, "wide1", 46, 63, 46, 63)
    near1 = span(case, "near1", 52, 63, 52, 63)
    near0 = span(case, "near0", 40, 45, 40, 45)
    m1 = G.prim(case, wide1, "linear", G.glide(x(58), x(50), 40))
    n1 = G.prim(case, near1, "linear", G.glide(x(58), x(55), 30))
    n0 = G.prim(case, near0, "linear", G.glide(x(45), x(42), 30))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.lane_cmd(1, "LANE_START", 16 * g, desc=r1, start=g)
    case.at_tick(16 * g + 2, write(REG_ACQUIRE_TIMEOUT, limit),
                 read(REG_ACQUIRE_TIMEOUT, 0xFFFF, limit))

    # Lane 1 asks for 46-51 under resting lane 0 and is dropped
    ask = 16 * (g + 20) + 2
    case.lane_cmd(1, "LANE_START", ask + 160, issue=ask, desc=m1)
    first, last = G.STAGE_FRAMES
    case.expect_fault(FLT_ACQUIRE_TIMEOUT, 1, ask // 16 + first + limit - 3,
                      ask // 16 + last + limit + 3)

    # the dropped request leaves lane 1 free to move inside its own window
    moved = case.lane_cmd(1, "LANE_START", 16 * (g + 60), desc=n1,
                          start=g + 60)

    # With the timeout disabled the same request waits until lane 0's
    # start leaves 46-51, and is granted at the next boundary
    case.at_tick(16 * (moved + 5) + 2, write(REG_ACQUIRE_TIMEOUT, 0))
    ask = 16 * (moved + 10) + 2
    away = moved + 10 + 4 * limit
    m1b = G.prim(case, wide1, "linear", G.glide(x(55), x(50), 40))
    done = case.lane_cmd(1, "LANE_START", ask + 160, issue=ask, desc=m1b,
                         start=away + 1)
    case.lane_cmd(0, "LANE_START", 16 * away, desc=n0, start=away)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD})
    return done + 20


# ============================================================================
# Trajectories outside the grid and off their endpoint
# ============================================================================

def play_in_turn(case, lane, descs, first):
    """Starts descs on one lane one after another, returns start frames
    and the frame the lane is free."""
    frames = []
    frame = first
    for desc in descs:
        free = case.lane_cmd(lane, "LANE_START", 16 * frame, desc=desc,
                             start=frame)
        frames.append(frame)
        frame = free + 5
    return frames, frame


def build_outside_grid(case):
    g = case.f0 + 10
    shp = G.span_shape(case, "line0", 40, 63, 40, 63)
    x = G.elec_x
    lo = shp.origin
    hi = shp.origin + shp.length
    um = G.ONE_UM
    trajs = [
        # from below the grid into it
        G.glide(lo - 150 * um, x(50), 40),
        # out past the end twice, one fault for the start
        G.Trajectory(x(50), G.hermite_path(x(50), [
            (30, hi + 100 * um, 0), (30, x(58), 0),
            (30, hi + 50 * um, 0), (30, x(60), 0)]), x(60)),
        # one ulp beyond either end, then exactly on either end
        G.hold(hi + 1),
        G.hold(hi),
        G.hold(lo - 1),
        G.hold(lo),
    ]
    descs = [case.desc(shp, "linear", t) for t in trajs]
    frames, free = play_in_turn(case, 0, descs, g)
    for frame, t in zip(frames, trajs):
        out = [j for j, p in enumerate(t.pos) if not lo <= p <= hi]
        if out:
            f = frame + out[0]
            case.expect_fault(FLT_OUTSIDE_GRID, 0, f - 2, f + 2)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return free + 15


def build_endpoint_miss(case):
    g = case.f0 + 10
    shp = G.span_shape(case, "line0", 40, 63, 40, 63)
    x = G.elec_x

    # (trajectory, stored endpoint): exact, one ulp off, an electrode off
    plays = [(G.glide(x(46), x(52), 30), x(52)),
             (G.glide(x(52), x(58), 40), x(58) + 1),
             (G.glide(x(58), x(46), 40), x(47))]
    descs = []
    for traj, stored in plays:
        t = copy.copy(traj)
        t.endpoint = stored
        descs.append(case.desc(shp, "linear", t))
    frames, free = play_in_turn(case, 0, descs, g)

    # The plan's start lines carry where the lane lands, because the
    # position is never corrected to the stored endpoint
    for st, desc, (traj, _) in zip(case.starts, descs, plays):
        st["desc_dict"] = dict(case.descs[desc], traj=traj)
    for frame, (traj, stored) in zip(frames, plays):
        if traj.pos[-1] != stored:
            f = frame + traj.steps
            case.expect_fault(FLT_ENDPOINT, 0, f - 1, f + 2)
    case.end_pos[0] = plays[-1][0].pos[-1]
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return free + 15


# ============================================================================
# Lane queue depth and refused descriptors
# ============================================================================

def build_lane_queue(case):
    g = case.f0 + 10
    x = G.elec_x
    shp = G.span_shape(case, "line0", 40, 63, 40, 63)
    r0 = G.prim(case, shp, "linear", G.hold(x(45)))
    m1 = G.prim(case, shp, "linear", G.glide(x(45), x(58), 40))
    m2 = G.prim(case, shp, "linear", G.glide(x(58), x(45), 40))
    m3 = G.prim(case, shp, "linear", G.glide(x(45), x(52), 30))

    # Four starts issued back to back: one staged, two queued, and the
    # sequencer stalls on the fourth until the first starts
    issue = 16 * g - 200
    done = None
    for desc, frame in ((r0, g), (m1, g + 10), (m2, g + 60), (m3, g + 110)):
        done = case.lane_cmd(0, "LANE_START", 16 * frame, issue=issue,
                             desc=desc, start=frame)

    # A start and an arm naming a split or merge descriptor, a split
    # naming a linear one and a split onto the lane itself are refused
    sshp = G.span_shape(case, "split1", 96, 119, 96, 119)
    sp = G.prim(case, sshp, "split", G.glide(x(107.5), x(101), 40),
                part=(108, 119, x(113)))
    mg = G.prim(case, sshp, "merge", G.glide(x(101), x(107.5), 40))
    _, r1 = rest_lane(case, 1, 96, 107, 100)
    refused = ((g + 20, "LANE_START", sp, 0),
               (g + 25, "LANE_ARM", (r1, mg), 0),
               (g + 30, "SPLIT", r1, 2),
               (g + 35, "SPLIT", sp, 1))
    for frame, op, desc, partner in refused:
        tick = 16 * frame + 4
        if op == "LANE_ARM":
            case.lane_cmd(1, op, tick + 200, issue=tick, desc=desc,
                          arm=(0, 0, G.RES_BRIGHT))
        else:
            case.lane_cmd(1, op, tick + 200, issue=tick, desc=desc,
                          partner=partner)
        case.expect_fault(G.FLT_ILLEGAL_LANE, 1, frame, frame + 2)
    case.at_tick(16 * (g + 40) + 2, read(lane_state(1), 0xF, G.LANE_IDLE),
                 read(lane_state(2), 0xF, G.LANE_IDLE))
    case.lane_cmd(1, "LANE_START", 16 * (g + 50), desc=r1, start=g + 50)
    case.emit_issued()
    case.prog.emit("HALT")

    # the fourth start is the instruction the sequencer stalls on
    starts = [i for i, ins in enumerate(case.prog.code)
              if ins[0] == G.OP["LANE_START"] and ins[1] == 0]
    case.at_tick(issue + 60, read(REG_SEQ_PC, 0x3FFF, starts[3]))
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD,
                           2: G.LANE_IDLE})
    return done + 20


# ============================================================================
# Registration
# ============================================================================

CASES = {
    "seq_faults": build_seq_faults,
    "ttl_late": build_ttl_late,
    "readout_timeout": build_readout_timeout,
    "arm_undecided": build_arm_undecided,
    "acquire_timeout": build_acquire_timeout,
    "outside_grid": build_outside_grid,
    "endpoint_miss": build_endpoint_miss,
    "lane_queue": build_lane_queue,
}


def register(gen, builders, directed):
    global G
    G = gen
    builders.update(CASES)
    directed.update(CASES)
