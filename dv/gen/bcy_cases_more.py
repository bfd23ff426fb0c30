# ============================================================================
# bcy_cases_more.py : directed cases for faults and corner paths
# ============================================================================

import copy

import numpy as np

# The generator module, set by bcy_gen.py when it loads the cases, so
# that its helpers are shared without a circular import
G = None

FLT_ILLEGAL_INSTR = 4
FLT_ARM_NO_DECISION = 8
FLT_ACQUIRE_TIMEOUT = 9
FLT_OUTSIDE_GRID = 11
FLT_ENDPOINT = 12

REG_IRQ_STATUS = 0x000C
REG_SEQ_PC = 0x0018
REG_TICK_LO = 0x001C
REG_TICK_HI = 0x0020
REG_TICK_LOAD_LO = 0x0024
REG_TICK_LOAD_HI = 0x0028
REG_LATE_COUNT = 0x0068
REG_ACQUIRE_TIMEOUT = 0x0070

IRQ_SEQ = 0x40
CTRL_HALT = 0x02
CTRL_TICK_LOAD = 0x40
STATUS_RUNNING = 0x01
STATUS_HALTED = 0x02
LANE_ABORT = 8
UNDEFINED_OP = 0x0B
LLR_MAX = (1 << 23) - 1
LLR_MIN = -(1 << 23)


def write(addr, data):
    return "W %04x %08x" % (addr, data)


def read(addr, mask, value):
    return "R %04x %08x %08x" % (addr, mask, value)


def write_at(tick, addr, data):
    """A write performed in tick."""
    return "X %d %04x %08x" % (tick, addr, data)


def read_at(tick, addr, mask):
    """A read accepted in tick, compared with the model under mask."""
    return "Y %d %04x %08x" % (tick, addr, mask)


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


def glide_lane(case, name, lo, hi, e_from, e_to, frames):
    shp = G.span_shape(case, name, lo, hi, lo, hi)
    return G.prim(case, shp, "linear", G.glide(G.elec_x(e_from), G.elec_x(e_to), frames))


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
        case.photon(ch, 16 * f + G.STROBE_TICK + 7)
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
        case.photon(1, 16 * f + G.STROBE_TICK + 3)
        case.photon(1, 16 * f + G.STROBE_TICK + 11)
    result, tick = open_window(1, first, 80)
    assert (result, tick) == (G.RES_BRIGHT, 16 * (first + 64) + G.END_TICK)
    result, tick = open_window(2, first, 140)
    assert (result, tick) == (G.RES_DARK, 16 * (first + 128) + G.END_TICK)

    # channels 4 and 5 decide BRIGHT and channel 6 DARK in one cycle
    same = first + 20
    case.zones[4] = G.parked_zone(case, 0, 45, w0=0, bright=300, dark=-1000)
    case.zones[5] = G.parked_zone(case, 0, 45, w0=0, bright=300, dark=-1000)
    case.zones[6] = G.parked_zone(case, 0, 45, w0=100, bright=300, dark=-300)
    for ch in (4, 5):
        for f in (same, same + 1, same + 2):
            case.photon(ch, 16 * f + G.STROBE_TICK + 7)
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
    case.photon(8, 16 * (f8 + 2) + G.STROBE_TICK + 7)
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
    go = G.armed_start(tick)
    case.lane_cmd(2, "LANE_ARM", 16 * f10, issue=16 * f10 - 100,
                  desc=(a2, c2), arm=(10, 0, G.RES_DARK), start=go)
    done = case.lane_cmd(3, "LANE_START", 16 * (go + 10),
                         issue=16 * (go + 3), desc=a3, start=go + 10)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(4)})
    return done + 20


# ============================================================================
# Arm whose dark candidate is an approach
# ============================================================================

def build_arm_dark_approach(case):
    g = case.f0 + 10
    span = G.span_shape
    glide = G.glide
    x = G.elec_x
    late_fault = G.H["FAULT_LATE_START"]
    state_move = G.H["LANE_MOVE"]
    state_approach = G.H["LANE_APPROACH"]
    case.at_tick(16 * g + 2, write(G.H["REG_LATE_START_ENABLE"],
                                   G.H["LATE_START_ENABLE_FAULT_MASK"]))

    # BRIGHT half, lanes 0 and 1 on junction 2
    near = 0x04
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    b0 = G.prim(case, span(case, "down0", 12, 35, 12, 35), "linear",
                glide(x(30), x(18), 40))
    c0 = G.prim(case, span(case, "approach0", 24, 47, 24, 47), "approach",
                glide(x(30), x(42), 40), near)
    _, r1 = rest_lane(case, 1, 72, 83, 78)
    a1 = G.prim(case, span(case, "approach1", 60, 83, 60, 83), "approach",
                glide(x(78), x(66), 40), near)

    # DARK half, lanes 2 and 3 on junction 3
    far = 0x08
    _, r2 = rest_lane(case, 2, 120, 131, 126)
    b2 = G.prim(case, span(case, "down2", 108, 131, 108, 131), "linear",
                glide(x(126), x(114), 40))
    c2 = G.prim(case, span(case, "approach2", 120, 143, 120, 143),
                "approach", glide(x(126), x(138), 40), far)
    p2 = G.prim(case, span(case, "pass2", 132, 155, 132, 155), "pass",
                glide(x(138), x(150), 40), far)
    e2 = G.prim(case, span(case, "exit2", 144, 167, 144, 167), "exit",
                glide(x(150), x(160), 40), far)
    _, r3 = rest_lane(case, 3, 180, 191, 186)
    a3 = G.prim(case, span(case, "approach3", 168, 191, 168, 191),
                "approach", glide(x(186), x(174), 40), far)
    for lane, desc in ((0, r0), (1, r1), (2, r2), (3, r3)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)

    # Lane 0 holds the union with junction 2 before lane 1 asks for it.
    # The window decides BRIGHT, so lane 0 moves down and its start frees
    # the junction. Lane 1's approach is stamped three frames later, to
    # stay clear of the frame in which a junction freed by a start can
    # first be granted, and must start on its stamp.
    f8 = g + 15
    case.zones[8] = G.parked_zone(case, 0, 30)
    case.action(16 * f8, 16 * f8 - 100, "WINDOW", a=8, imm=20)
    for f in (f8 + 1, f8 + 2, f8 + 3):
        case.photon(8, 16 * f + G.STROBE_TICK + 7)
    result, tick = case.window(8, 1, f8, 20)
    assert result == G.RES_BRIGHT
    go0 = G.armed_start(tick)
    case.lane_cmd(0, "LANE_ARM", 16 * f8, issue=16 * f8 - 100,
                  desc=(b0, c0), arm=(8, 0, G.RES_BRIGHT), start=go0)
    done = case.lane_cmd(1, "LANE_START", 16 * (go0 + 3),
                         issue=16 * f8 - 40, desc=a1, start=go0 + 3)
    case.at_tick(16 * (go0 + 6) + 2,
                 read(lane_state(0), 0xF, state_move),
                 read(lane_state(1), 0xF, state_approach))

    # Lane 2's window decides DARK, so lane 2 approaches and keeps
    # junction 3 through its pass and exit. Lane 3's approach, stamped
    # three frames after lane 2's start, waits until the exit's last
    # settle frame ends and starts late there.
    f10 = done + 10
    case.zones[10] = G.parked_zone(case, 2, 126)
    case.action(16 * f10, 16 * f10 - 100, "WINDOW", a=10, imm=20)
    result, tick = case.window(10, 1, f10, 20)
    assert result == G.RES_DARK
    go2 = G.armed_start(tick)
    free = case.lane_cmd(2, "LANE_ARM", 16 * f10, issue=16 * f10 - 100,
                         desc=(b2, c2), arm=(10, 0, G.RES_DARK), start=go2)
    stamp3 = go2 + 3
    case.action(16 * stamp3, 16 * f10 - 40, "LANE_START", a=3, b=a3)
    free = case.lane_cmd(2, "LANE_START", 16 * (free + 13), desc=p2,
                         start=free + 13)
    release = case.lane_cmd(2, "LANE_START", 16 * (free + 13), desc=e2,
                            start=free + 13)
    case.starts.append(dict(lane=3, desc=a3, frame=release,
                            steps=G.steps_of(case, a3), op="LANE_START",
                            partner=0, cal=None, ts=16 * stamp3))
    case.expect_fault(late_fault, 3, release, release + 2)
    done = release + G.steps_of(case, a3) + G.AFTER_STEPS
    case.at_tick(16 * (go2 + 6) + 2,
                 read(lane_state(2), 0xF, state_approach),
                 read(lane_state(3), 0xF, G.LANE_HOLD))
    case.at_tick(16 * (release + 3) + 2,
                 read(lane_state(3), 0xF, state_approach))
    case.at_tick(16 * done + 2, read(G.H["REG_LATE_START"], 0xFFFF, 1))
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("lane 0 moves from frame %d, lane 1 approaches at "
                      "frame %d" % (go0, go0 + 3))
    case.notes.append("lane 2 approaches from frame %d, junction 3 free at "
                      "frame %d" % (go2, release))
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
    m4 = G.prim(case, shp, "linear", G.glide(x(52), x(45), 30))

    # Six starts issued back to back: one staged, two in the lane's queue,
    # two in the sequencer's command buffer, and the sequencer stalls on
    # the sixth until the first starts. The sixth shares the fifth's
    # timestamp, so no DELAY stands between them, and starts once the
    # fifth has settled. The two short holds empty the buffer before
    # lane 1's commands follow.
    issue = 16 * g - 200
    done = None
    for desc, stamp, frame in ((r0, g, g), (r0, g + 4, g + 4),
                               (m1, g + 8, g + 8), (m2, g + 58, g + 58),
                               (m3, g + 108, g + 108),
                               (m4, g + 108, g + 141)):
        done = case.lane_cmd(0, "LANE_START", 16 * stamp, issue=issue,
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

    # the sixth start is the instruction the sequencer stalls on
    starts = [i for i, ins in enumerate(case.prog.code)
              if ins[0] == G.OP["LANE_START"] and ins[1] == 0]
    assert case.prog.code[starts[5] - 1][0] == G.OP["LANE_START"]
    case.at_tick(issue + 60, read(REG_SEQ_PC, 0x3FFF, starts[5]))
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD,
                           2: G.LANE_IDLE})
    return done + 20


# ============================================================================
# LOOP on a zero counter
# ============================================================================

def marker(prog, ch, gap=40):
    """TTL edge gap ticks after the cursor, returning its tick."""
    prog.emit("DELAY", imm=gap)
    prog.cursor += gap
    prog.emit("TTL", a=ch, b=1)
    return prog.cursor


def skipped(prog, ch):
    """TTL edge on a path the program never takes."""
    prog.emit("DELAY", imm=40)
    prog.emit("TTL", a=ch, b=1)


def build_loop_zero(case):
    g = case.f0 + 10
    prog = case.prog
    prog.wait_time(16 * g)
    seen = []

    # Counter 3 was cleared by CTRL.RUN, counter 2 is loaded with zero.
    # Each LOOP wraps its counter and jumps, so channels 50 and 52 never
    # rise.
    prog.emit_jump("LOOP", "wrap3", a=3)
    skipped(prog, 50)
    prog.emit("HALT")
    prog.label("wrap3")
    seen.append((51, marker(prog, 51)))
    prog.emit("LOOP_SET", a=2, imm=0)
    prog.emit_jump("LOOP", "wrap2", a=2)
    skipped(prog, 52)
    prog.emit("HALT")
    prog.label("wrap2")
    seen.append((53, marker(prog, 53)))

    # the wrapped counter is not zero, so the next LOOP jumps again
    prog.emit_jump("LOOP", "again2", a=2)
    skipped(prog, 54)
    prog.emit("HALT")
    prog.label("again2")
    seen.append((55, marker(prog, 55)))

    # a counter loaded with one reaches zero and falls through
    prog.emit("LOOP_SET", a=1, imm=1)
    prog.emit_jump("LOOP", "taken1", a=1)
    seen.append((56, marker(prog, 56)))
    prog.emit("HALT")
    prog.label("taken1")
    skipped(prog, 57)
    prog.emit("HALT")
    for ch, tick in seen:
        case.expect.append("ttl %d 1 %d %d" % (ch, tick, tick))
    done = seen[-1][1] // 16 + 10
    case.at_tick(16 * done + 2, read(G.REG_STATUS, STATUS_RUNNING |
                                     STATUS_HALTED, STATUS_HALTED))
    return done + 10


# ============================================================================
# CTRL.HALT during a blocked instruction
# ============================================================================

def build_halt_blocked(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 40, 51, 45)

    # A start and a TTL event stamped after the halt enter their queues,
    # then the program waits for a trigger that comes only after the
    # restart
    start = g + 40
    case.lane_cmd(0, "LANE_START", 16 * start, issue=16 * g, desc=r0,
                  start=start)
    case.emit_issued()
    late = marker(prog, 20, 160)
    case.expect.append("ttl 20 1 %d %d" % (late, late))
    trig_wait = prog.emit("WAIT_TRIG")
    prog.emit("TTL", a=21, b=1)
    prog.emit("HALT")
    halt = g + 10
    case.at_tick(16 * halt + 2, read(REG_SEQ_PC, 0x3FFF, trig_wait),
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_RUNNING),
                 write(G.REG_CTRL, CTRL_HALT))
    case.at_tick(16 * (halt + 2) + 2,
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_HALTED),
                 read(REG_SEQ_PC, 0x3FFF, trig_wait))

    # a restart at a wait on a far time, halted again
    again = g + 20
    part2 = prog.emit("WAIT_TIME", imm=16 * (g + 400))
    prog.emit("TTL", a=22, b=1)
    prog.emit("HALT")
    case.at_tick(16 * again + 2, write(G.REG_SEQ_START, part2),
                 write(G.REG_CTRL, G.CTRL_RUN))
    case.at_tick(16 * (again + 10) + 2, read(REG_SEQ_PC, 0x3FFF, part2),
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_RUNNING),
                 write(G.REG_CTRL, CTRL_HALT))
    case.at_tick(16 * (again + 12) + 2,
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_HALTED),
                 read(REG_SEQ_PC, 0x3FFF, part2))

    # The last restart runs on: a timed edge, then the trigger wait
    # consumes a trigger that rises later
    third = g + 60
    part3 = len(prog.code)
    prog.wait_time(16 * (third + 10))
    tick = marker(prog, 23)
    case.expect.append("ttl 23 1 %d %d" % (tick, tick))
    rise = 16 * (third + 30) + 5
    case.pulses.append((G.BCY_TRIGGER, rise, rise + 5))
    prog.emit("WAIT_TRIG")
    prog.emit("TTL", a=24, b=1)
    prog.emit("HALT")
    case.expect.append("ttl 24 1 %d %d" % (rise + 2 + G.ISSUE_LATENCY,
                                           rise + 5 + G.ISSUE_LATENCY))
    case.at_tick(16 * third + 2, write(G.REG_SEQ_START, part3),
                 write(G.REG_CTRL, G.CTRL_RUN))
    done = third + 50
    case.at_tick(16 * done + 2, read(G.REG_STATUS, STATUS_RUNNING |
                                     STATUS_HALTED, STATUS_HALTED))
    case.end_state.update({0: G.LANE_HOLD})
    return done + 10


# ============================================================================
# Arm on an overwritten window
# ============================================================================

def build_arm_lost(case):
    g = case.f0 + 10
    x = G.elec_x
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    right = G.span_shape(case, "right0", 24, 47, 24, 47)
    left = G.span_shape(case, "left0", 12, 35, 12, 35)
    b0 = G.prim(case, right, "linear", G.glide(x(30), x(40), 40))
    c0 = G.prim(case, left, "linear", G.glide(x(30), x(18), 40))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)

    # window 1 on channel 8 decides BRIGHT
    ch = 8
    first = g + 10
    case.zones[ch] = G.parked_zone(case, 0, 30)
    case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=20)
    for f in (first + 1, first + 2, first + 3):
        case.photon(ch, 16 * f + G.STROBE_TICK + 7)
    result, tick = case.window(ch, 1, first, 20)
    assert result == G.RES_BRIGHT

    # An arm that names the window four back finds an overwritten entry.
    # The lane is disarmed and stays, and the sequencer runs on.
    arm = tick // 16 + 10
    issue = 16 * arm - 100
    case.lane_cmd(0, "LANE_ARM", 16 * arm, issue=issue, desc=(b0, c0),
                  arm=(ch, 4, G.RES_BRIGHT))
    case.expect_fault(G.FLT_RESULT_LOST, ch, *arm_lost_frames(issue))
    after = 16 * (arm + 2)
    case.action(after, after - 60, "TTL", a=30, b=1)
    case.expect.append("ttl 30 1 %d %d" % (after, after))
    case.at_tick(16 * (arm + 8) + 2,
                 read(lane_state(0), 0xF, G.LANE_HOLD),
                 read(G.REG_STATUS, STATUS_RUNNING, STATUS_RUNNING))

    # the lane then takes a plain start
    go = arm + 30
    done = case.lane_cmd(0, "LANE_START", 16 * go, desc=c0, start=go)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return done + 20


# ============================================================================
# Arms lost at their comparison
# ============================================================================

# An arm issued after a WAIT_TIME at tick W leaves the sequencer and is
# taken by a free lane by W + 4. It compares its entry once its
# descriptors are read, within the staging time, and its fault is queued
# within a few cycles of that.
ARM_TAKE_TICKS = 4
FAULT_POST_TICKS = 4


def arm_lost_frames(issue, take=None):
    """Frames in which an arm issued at tick issue may post RESULT_LOST.
    A lane with nothing staged or queued takes it at once, and a busy lane
    at tick take."""
    first = issue // 16 if take is None else take // 16
    if take is None:
        take = issue + ARM_TAKE_TICKS
    return first, (take + STAGE_K["LANE_ARM"] + FAULT_POST_TICKS) // 16


def build_arm_lost_back(case):
    g = case.f0 + 10
    x = G.elec_x
    glide = G.glide
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    _, r1 = rest_lane(case, 1, 36, 47, 42)
    _, r2 = rest_lane(case, 2, 96, 107, 101)
    _, r3 = rest_lane(case, 3, 120, 131, 125)
    rest4, r4 = rest_lane(case, 4, 156, 167, 161)
    rest5, r5 = rest_lane(case, 5, 168, 179, 173)
    b0 = glide_lane(case, "right0", 24, 47, 30, 40, 40)
    c0 = glide_lane(case, "left0", 12, 35, 30, 18, 40)
    b2 = glide_lane(case, "right2", 96, 113, 101, 108, 30)
    c2 = glide_lane(case, "left2", 90, 107, 101, 95, 30)
    b3 = glide_lane(case, "right3", 120, 137, 125, 132, 30)
    c3 = glide_lane(case, "left3", 114, 131, 125, 119, 30)
    for lane, desc in ((0, r0), (1, r1), (2, r2), (3, r3), (4, r4), (5, r5)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)
    case.at_tick(16 * g + 2, write(REG_ACQUIRE_TIMEOUT, 8))

    # Window 1 on channel 8 decides BRIGHT. An arm of lane 0 naming it
    # 200 back resolves to window 57, whose entry holds window 1. Its
    # union needs 36-47 under lane 1, so a request would time out. The
    # lane posts RESULT_LOST instead, keeps 24-35 and starts its next
    # command on time.
    ch = 8
    first = g + 10
    case.zones[ch] = G.parked_zone(case, 0, 30)
    case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=20)
    for f in (first + 1, first + 2, first + 3):
        case.photon(ch, 16 * f + G.STROBE_TICK + 7)
    result, tick = case.window(ch, 1, first, 20)
    assert result == G.RES_BRIGHT
    arm = tick // 16 + 10
    issue = 16 * arm - 100
    case.lane_cmd(0, "LANE_ARM", 16 * arm, issue=issue, desc=(b0, c0),
                  arm=(ch, 200, G.RES_BRIGHT))
    case.expect_fault(G.FLT_RESULT_LOST, ch, *arm_lost_frames(issue))
    done = case.lane_cmd(0, "LANE_START", 16 * (arm + 3), issue=issue + 16,
                         desc=c0, start=arm + 3)

    # Windows never issued since CTRL.RUN: one back after the only window
    # of channel 11, and the latest window of channel 12, which has none.
    ch = 11
    later = arm + 6
    case.zones[ch] = G.parked_zone(case, 1, 42, w0=0)
    case.action(16 * later, 16 * later - 100, "WINDOW", a=ch, imm=2)
    result, _ = case.window(ch, 1, later, 2)
    assert result == G.RES_UNDECIDED
    for lane, shp, e, chan, back, at in (
            (4, rest4, 161, 11, 1, 16 * (later + 6) + 2),
            (5, rest5, 173, 12, 0, 16 * (later + 8) + 2)):
        bright = G.prim(case, shp, "linear", glide(x(e), x(e + 3), 20))
        dark = G.prim(case, shp, "linear", glide(x(e), x(e - 3), 20))
        case.lane_cmd(lane, "LANE_ARM", at + 16, issue=at,
                      desc=(bright, dark), arm=(chan, back, G.RES_DARK))
        case.expect_fault(G.FLT_RESULT_LOST, chan, *arm_lost_frames(at))
        done = max(done, case.lane_cmd(lane, "LANE_START", 16 * (later + 20),
                                       issue=at + 16, desc=dark,
                                       start=later + 20))

    # Channel 9 gates on lane 1 and opens windows 1 to 4. Window 3 is open
    # for 40 frames and window 4 waits behind it, so windows 5 and 6 wait
    # in the sequencer's buffer. Arms naming window 1 four back behind
    # window 5, and five back behind windows 5 and 6, find window 1 still
    # in its entry and are lost all the same.
    ch = 9
    base = arm + 20
    case.zones[ch] = G.parked_zone(case, 1, 42, w0=0)
    plan = ((1, base, 4, 16 * base - 100), (2, base + 8, 4, 16 * base + 28),
            (3, base + 20, 40, 16 * (base + 20) - 60),
            (4, base + 21, 1, 16 * (base + 20) - 50),
            (5, base + 80, 1, 16 * (base + 20) - 40),
            (6, base + 82, 1, 16 * (base + 22) + 2))
    for number, frame, length, at in plan:
        case.action(16 * frame, at, "WINDOW", a=ch, imm=length)
        if length == 4:
            for f in (frame + 1, frame + 2, frame + 3):
                case.photon(ch, 16 * f + G.STROBE_TICK + 7)
    opens = {1: base, 2: base + 8, 3: base + 20, 4: base + 60, 5: base + 80,
             6: base + 82}
    for number, frame, length, at in plan:
        result, tick = case.window(ch, number, opens[number], length)
        assert result == (G.RES_BRIGHT if length == 4 else G.RES_UNDECIDED)
    for lane, desc, back, at in ((2, (b2, c2), 4, 16 * (base + 21) + 2),
                                 (3, (b3, c3), 5, 16 * (base + 23) + 2)):
        case.lane_cmd(lane, "LANE_ARM", at + 16, issue=at, desc=desc,
                      arm=(ch, back, G.RES_BRIGHT))
        case.expect_fault(G.FLT_RESULT_LOST, ch, *arm_lost_frames(at))
    done = max(done,
               case.lane_cmd(2, "LANE_START", 16 * (base + 30), desc=c2,
                             issue=16 * (base + 25), start=base + 30),
               case.lane_cmd(3, "LANE_START", 16 * (base + 30), desc=b3,
                             issue=16 * (base + 25) + 8, start=base + 30))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(6)})
    return max(done, base + 90) + 20


def build_arm_lost_wait(case):
    g = case.f0 + 10
    x = G.elec_x
    glide = G.glide
    rest0, r0 = rest_lane(case, 0, 24, 35, 30)
    _, r1 = rest_lane(case, 1, 36, 47, 42)
    _, r2 = rest_lane(case, 2, 12, 23, 17)
    _, r3 = rest_lane(case, 3, 144, 155, 150)
    out0 = G.prim(case, rest0, "linear", glide(x(30), x(33), 60))
    back0 = G.prim(case, rest0, "linear", glide(x(33), x(30), 20))
    again0 = G.prim(case, rest0, "linear", glide(x(30), x(27), 20))
    b0 = glide_lane(case, "right0", 24, 47, 30, 40, 40)
    c0 = glide_lane(case, "left0", 12, 35, 30, 18, 40)
    for lane, desc in ((0, r0), (3, r3)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)
    case.at_tick(16 * g + 2, write(REG_ACQUIRE_TIMEOUT, 8))

    # Lane 0 plays a long move with the next one staged behind it, so the
    # arm issued after them waits in the lane's queue until that one
    # starts. It names window 1 of channel 10 while the window is pending.
    move = g + 10
    turn = case.lane_cmd(0, "LANE_START", 16 * move, desc=out0, start=move)
    after = case.lane_cmd(0, "LANE_START", 16 * turn, issue=16 * move + 18,
                          desc=back0, start=turn)
    arm = 16 * (move + 2) + 2
    case.lane_cmd(0, "LANE_ARM", arm + 16, issue=arm, desc=(b0, c0),
                  arm=(10, 0, G.RES_BRIGHT))
    done = case.lane_cmd(0, "LANE_START", 16 * after, issue=arm + 8,
                         desc=again0, start=after)

    # Window 1 decides BRIGHT, and windows 2 to 5 decide UNDECIDED. Window
    # 5 takes window 1's entry long before the lane takes the arm, so the
    # check finds a newer window and the arm is dropped.
    ch = 10
    case.zones[ch] = G.parked_zone(case, 3, 150, w0=0)
    for number, frame, length in ((1, move + 5, 4), (2, move + 15, 2),
                                  (3, move + 20, 2), (4, move + 25, 2),
                                  (5, move + 30, 2)):
        case.action(16 * frame, 16 * frame - 100, "WINDOW", a=ch, imm=length)
        if number == 1:
            for f in (frame + 1, frame + 2, frame + 3):
                case.photon(ch, 16 * f + G.STROBE_TICK + 7)
        result, _ = case.window(ch, number, frame, length)
        assert result == (G.RES_BRIGHT if number == 1 else G.RES_UNDECIDED)
    case.expect_fault(G.FLT_RESULT_LOST, ch,
                      *arm_lost_frames(arm, take=16 * turn))

    # Lanes 1 and 2 ask for the free electrodes of the arm's union right
    # after the check. Had the arm requested them, its older request would
    # be granted first and theirs would time out. They are granted and
    # start on their stamps, and lane 0 keeps 24-35.
    # They leave the sequencer late enough to ask for the descriptor port
    # after lane 0's next command, which may ask up to 17 ticks after the
    # dropped arm's last word (16 * turn + 8), so the port order is fixed.
    ask = 16 * turn + 24
    for lane, desc in ((1, r1), (2, r2)):
        done = max(done, case.lane_cmd(lane, "LANE_START", 16 * (turn + 4),
                                       issue=ask, desc=desc, start=turn + 4))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(4)})
    return done + 20


# ============================================================================
# Acquire timeout of a split and of a merge
# ============================================================================

def build_acquire_pair(case):
    g = case.f0 + 10
    span = G.span_shape
    x = G.elec_x
    limit = 8
    first_frame, last_frame = G.STAGE_FRAMES
    _, r0 = rest_lane(case, 0, 96, 107, 101)
    _, r2 = rest_lane(case, 2, 108, 119, 113)
    _, r3 = rest_lane(case, 3, 120, 131, 125)
    _, r4 = rest_lane(case, 4, 132, 143, 137)
    _, r5 = rest_lane(case, 5, 144, 155, 150)
    split = span(case, "split0", 96, 119, 96, 119)
    sp = G.prim(case, split, "split", G.glide(x(101), x(104), 40),
                part=(108, 119, x(113)))
    merge = span(case, "merge3", 120, 155, 120, 155)
    mg = G.prim(case, merge, "merge", G.glide(x(125), x(131), 40))
    near0 = span(case, "near0", 96, 107, 96, 107)
    n0 = G.prim(case, near0, "linear", G.glide(x(101), x(99), 30))
    near4 = span(case, "near4", 132, 143, 132, 143)
    n4 = G.prim(case, near4, "linear", G.glide(x(137), x(140), 30))
    _, r1 = rest_lane(case, 1, 168, 179, 173)
    for lane, desc in ((0, r0), (2, r2), (3, r3), (4, r4), (5, r5)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)
    case.at_tick(16 * g + 2, write(REG_ACQUIRE_TIMEOUT, limit))

    # Lane 0's split needs 108-119 under lane 2 and is dropped. Its
    # partner is free again afterwards.
    ask = 16 * (g + 20) + 2
    case.lane_cmd(0, "SPLIT", ask + 160, issue=ask, desc=sp, partner=1)
    case.expect_fault(FLT_ACQUIRE_TIMEOUT, 0,
                      ask // 16 + first_frame + limit - 3,
                      ask // 16 + last_frame + limit + 3)
    case.lane_cmd(1, "LANE_START", 16 * (g + 50), desc=r1, start=g + 50)

    # Lane 3's merge with donor lane 4 needs 144-155 under lane 5 and is
    # dropped. The donor keeps its electrodes and stays in HOLD.
    ask = 16 * (g + 60) + 2
    case.lane_cmd(3, "MERGE", ask + 160, issue=ask, desc=mg, partner=4)
    case.expect_fault(FLT_ACQUIRE_TIMEOUT, 3,
                      ask // 16 + first_frame + limit - 3,
                      ask // 16 + last_frame + limit + 3)
    check = ask // 16 + last_frame + limit + 8
    case.at_tick(16 * check + 2,
                 read(lane_state(3), 0xF, G.LANE_HOLD),
                 read(lane_state(4), 0xF, G.LANE_HOLD))

    # both lanes that were refused move inside their own windows
    go = check + 5
    case.lane_cmd(0, "LANE_START", 16 * go, desc=n0, start=go)
    done = case.lane_cmd(4, "LANE_START", 16 * go, desc=n4, start=go)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(6)})
    return done + 20


# ============================================================================
# Timebase load and the TICK_HI latch across 2^32
# ============================================================================

def build_tick_wrap(case):
    g = case.f0 + 10
    prog = case.prog
    x = G.elec_x
    shp = G.span_shape(case, "line0", 40, 63, 40, 63)
    r0 = G.prim(case, shp, "linear", G.hold(x(45)))
    m0 = G.prim(case, shp, "linear", G.glide(x(45), x(52), 30))
    prog.wait_time(16 * g)
    prog.emit("HALT")

    # The load is the first write of its group, so it lands in the 32-tick
    # block of the group's tick. The block's tick then runs a multiple of
    # 1,024 ahead of the testbench's, and reaches 2^32 at tick cross.
    load = (16 * g + 2047) // 1024 * 1024
    cross = load + 3072
    offset = (1 << 32) - cross
    value = load + offset

    def tick_reads(at, hi_before, hi_after):
        """TICK_HI, then TICK_LO read within 256 ticks of a group at a
        tick 1,024-aligned plus 16 or less, then TICK_HI again."""
        low = (at + offset) & 0xFFFFFF00 & 0xFFFFFFFF
        return [read(REG_TICK_HI, 0xFFFFFFFF, hi_before),
                read(REG_TICK_LO, 0xFFFFFF00, low),
                read(REG_TICK_HI, 0xFFFFFFFF, hi_after)]

    # bits 4:0 of TICK_LOAD_LO are stored but never loaded
    case.at_tick(load - 256,
                 write(REG_TICK_LOAD_LO, (value & 0xFFFFFFFF) | 0x15),
                 write(REG_TICK_LOAD_HI, value >> 32),
                 read(REG_TICK_LOAD_LO, 0xFFFFFFFF,
                      (value & 0xFFFFFFFF) | 0x15))
    case.at_tick(load, write(G.REG_CTRL, CTRL_TICK_LOAD),
                 *tick_reads(load, 0, 0))

    # The restart waits on a time above 2^32, then on one below it that
    # has passed, and starts a lane stamped above 2^32
    part2 = len(prog.code)
    run = load // 16 + 8
    case.at_tick(16 * run + 2, write(G.REG_SEQ_START, part2),
                 write(G.REG_CTRL, G.CTRL_RUN))
    wait = (1 << 32) + 200
    prog.emit("WAIT_TIME", imm=wait)
    prog.emit("TTL", a=40, b=1)
    edge = wait + G.ISSUE_LATENCY - offset
    case.expect.append("ttl 40 1 %d %d" % (edge, edge))
    prog.emit("WAIT_TIME", imm=(1 << 32) - 16)
    prog.emit("TTL", a=41, b=1)
    past = wait + 2 + G.ISSUE_LATENCY - offset
    case.expect.append("ttl 41 1 %d %d" % (past, past))
    start = (wait - offset) // 16 + 20
    prog.emit("DELAY", imm=16 * start - past)
    prog.emit("LANE_START", a=0, b=r0)
    free = case.lane_cmd(0, "LANE_START", 16 * start, issue=16 * start,
                         desc=r0, start=start)
    move = free + 2
    prog.emit("DELAY", imm=16 * (move - start))
    prog.emit("LANE_START", a=0, b=m0)
    done = case.lane_cmd(0, "LANE_START", 16 * move, issue=16 * move,
                         desc=m0, start=move)
    prog.emit("HALT")

    # both starts were emitted above, stamped in the loaded timebase
    case.actions = []

    # a load while the sequencer runs is ignored
    case.at_tick(16 * run + 160, write(REG_TICK_LOAD_LO, 0),
                 write(REG_TICK_LOAD_HI, 0),
                 write(G.REG_CTRL, CTRL_TICK_LOAD))

    # TICK_HI keeps its latched zero until TICK_LO is read past 2^32
    after = cross + 256
    case.at_tick(after, *tick_reads(after, 0, 1))
    last = (16 * done + 1023) // 1024 * 1024
    case.at_tick(last, read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                            STATUS_HALTED), *tick_reads(last, 1, 1))
    case.end_state.update({0: G.LANE_HOLD})
    return last // 16 + 20


# ============================================================================
# Staging time at its bound
# ============================================================================

# Staging time K of section 8.1, in ticks
STAGE_K = {"LANE_START": 22, "SPLIT": 23, "LANE_ARM": 25}


def build_stage_edge(case):
    g = case.f0 + 10
    prog = case.prog
    span = G.span_shape
    x = G.elec_x

    # Lanes 2 and 3 rest where their zones gate, and their windows decide
    # BRIGHT long before the arms
    shp2 = span(case, "arm2", 24, 35, 24, 35)
    shp3 = span(case, "arm3", 48, 59, 48, 59)
    r2 = G.prim(case, shp2, "linear", G.hold(x(30)))
    r3 = G.prim(case, shp3, "linear", G.hold(x(54)))
    case.lane_cmd(2, "LANE_START", 16 * g, desc=r2, start=g)
    case.lane_cmd(3, "LANE_START", 16 * g, desc=r3, start=g)
    arms = []
    for lane, shp, e, ch in ((2, shp2, 30, 8), (3, shp3, 54, 9)):
        bright = G.prim(case, shp, "linear", G.glide(x(e), x(e + 3), 30))
        dark = G.prim(case, shp, "linear", G.glide(x(e), x(e - 3), 30))
        arms.append((lane, (bright, dark), ch))
        case.zones[ch] = G.parked_zone(case, lane, e)
        first = g + 5
        case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=20)
        for f in (first + 1, first + 2, first + 3):
            case.photon(ch, 16 * f + G.STROBE_TICK + 7)
        result, _ = case.window(ch, 1, first, 20)
        assert result == G.RES_BRIGHT
    case.emit_issued()

    r0 = G.prim(case, span(case, "rest0", 0, 11, 0, 11), "linear",
                G.hold(x(5)))
    r1 = G.prim(case, span(case, "rest1", 12, 23, 12, 23), "linear",
                G.hold(x(17)))
    sp4 = G.prim(case, span(case, "split4", 72, 95, 72, 95), "split",
                 G.glide(x(83.5), x(77), 40), part=(84, 95, x(89)))
    sp5 = G.prim(case, span(case, "split5", 120, 143, 120, 143), "split",
                 G.glide(x(131.5), x(125), 40), part=(132, 143, x(137)))

    # Each command directly follows a WAIT_TIME resolving at W, so it
    # leaves the sequencer at L = W + 2, stamped W + 12. The first of each
    # pair has L + K on a sample point and starts there, the second leaves
    # one tick later and starts a frame later.
    plays = [("LANE_START", 0, r0, None, 0), ("LANE_START", 1, r1, None, 1),
             ("LANE_ARM", arms[0][0], arms[0][1], arms[0][2], 0),
             ("LANE_ARM", arms[1][0], arms[1][1], arms[1][2], 1),
             ("SPLIT", 4, sp4, 6, 0), ("SPLIT", 5, sp5, 7, 1)]
    done = g
    settles = {}
    for i, (op, lane, desc, other, late) in enumerate(plays):
        frame = g + 30 + 10 * i
        wait = 16 * frame - STAGE_K[op] - 2 + late
        prog.wait_time(wait)
        if op == "LANE_START":
            prog.emit(op, a=lane, b=desc)
            end = case.lane_cmd(lane, op, wait + G.ISSUE_LATENCY, issue=wait,
                                desc=desc, start=frame + late)
        elif op == "LANE_ARM":
            prog.emit(op, a=lane, b=desc[0], c=desc[1], d=other, e=0)
            end = case.lane_cmd(lane, op, wait + G.ISSUE_LATENCY, issue=wait,
                                desc=desc, arm=(other, 0, G.RES_BRIGHT),
                                start=frame + late)
        else:
            prog.emit(op, a=lane, b=desc, c=other)
            end = case.lane_cmd(lane, op, wait + G.ISSUE_LATENCY, issue=wait,
                                desc=desc, partner=other,
                                start=frame + late)
            settles[other] = (end, case.descs[desc]["part"][2])
        case.actions.pop()
        done = max(done, end)
    prog.emit("HALT")
    for partner, (settle, part_end) in settles.items():
        case.sets.append((partner, settle, part_end))
        case.end_pos[partner] = part_end
    case.end_state.update({lane: G.LANE_HOLD for lane in range(8)})
    return done + 20


# ============================================================================
# Bank swaps next to loads and staging
# ============================================================================

def push_swap():
    return write(G.REG_DMA_PUSH, 1)


def read_bank(bank):
    return read(G.REG_STATUS, 0x20, bank << 5)


def build_swap_after_load(case):
    g = case.f0 + 10
    span = G.span_shape
    x = G.elec_x
    cal_a = case.cal
    cal_p = G.shifted_cal(cal_a, 40)
    cal_b = G.shifted_cal(cal_a, -35)

    # Both banks hold the same descriptors, and P is 0 when the program
    # runs. Bank 1 is later reloaded with calibration B and a changed
    # descriptor.
    case.bank_sets = [dict(bank=1, cal=cal_p, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    shp0 = span(case, "lane0", 24, 47, 24, 47)
    shp1 = span(case, "lane1", 96, 119, 96, 119)
    shp2 = span(case, "lane2", 144, 167, 144, 167)
    m0 = G.prim(case, shp0, "linear", G.glide(x(28), x(44), 120))
    m1 = G.prim(case, shp1, "linear", G.glide(x(100), x(114), 40))
    m1b = G.prim(case, shp1, "linear", G.glide(x(100), x(104), 40))
    m2 = G.prim(case, shp2, "linear", G.glide(x(150), x(162), 40))
    descs_b = list(case.descs)
    descs_b[m1] = case.descs[m1b]

    # lane 0 stages on bank 0 and plays across the swap
    move = g + 10
    settle = case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move,
                           cal=cal_a)

    # The swap is pushed directly behind the loads into bank 1, so it is
    # applied as soon as their last word is written
    push = move + 20
    words = len(G.cal_words(cal_b)) + len(case.desc_words(descs_b))
    case.at_tick(16 * push + 2,
                 dict(table=G.TBL_CAL, bank=1, first=0,
                      data=G.cal_words(cal_b)),
                 dict(table=G.TBL_DESC, bank=1, first=0,
                      data=case.desc_words(descs_b)),
                 push_swap())

    # Lanes 1 and 2 leave the sequencer at the first sample point after
    # the latest tick the loads can take, and play version B
    ready = (16 * push + 2 + 12 * 4 + 3 * words + 15) // 16 + 1
    case.at_tick(16 * ready - 40, read_bank(1))
    done = settle
    for lane, desc in ((1, m1), (2, m2)):
        end = case.lane_cmd(lane, "LANE_START", 16 * ready + 10,
                            issue=16 * ready - 2, desc=desc, start=ready + 2,
                            cal=cal_b)
        case.starts[-1]["desc_dict"] = descs_b[desc]
        done = max(done, end)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD, 2: G.LANE_HOLD})
    return done + 20


def build_swap_same_frame(case, lead=17):
    g = case.f0 + 10
    span = G.span_shape
    x = G.elec_x
    prog = case.prog
    cal_a = case.cal
    cal_p = G.shifted_cal(cal_a, 40)
    cal_b = G.shifted_cal(cal_a, -35)
    case.bank_sets = [dict(bank=1, cal=cal_p, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    shp0 = span(case, "lane0", 24, 47, 24, 47)
    shp1 = span(case, "lane1", 96, 119, 96, 119)
    shp2 = span(case, "lane2", 120, 143, 120, 143)
    shp3 = span(case, "lane3", 144, 167, 144, 167)
    m0 = G.prim(case, shp0, "linear", G.glide(x(28), x(44), 60))
    r1 = G.prim(case, shp1, "linear", G.hold(x(100)))
    m1 = G.prim(case, shp1, "linear", G.glide(x(100), x(114), 40))
    m2 = G.prim(case, shp2, "linear", G.glide(x(125), x(138), 40))
    m3 = G.prim(case, shp3, "linear", G.glide(x(150), x(162), 20))

    # Lane 0 plays bank 0. The first swap makes bank 1 playing, and the
    # second waits until lane 0's settle frame ends at sample point s.
    move = g + 10
    s = case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move,
                      cal=cal_a)
    swaps = move + 10
    case.at_tick(16 * swaps + 2, push_swap(), push_swap())
    case.at_tick(16 * (swaps + 5) + 2, read_bank(1))
    case.at_tick(16 * (s - 3) + 2, read_bank(1))
    case.at_tick(16 * (s + 3) + 2, read_bank(0))

    # Lane 1 starts a hold at s and takes its next start at that same
    # sample point, so the move latches bank 1 from before the swap
    case.lane_cmd(1, "LANE_START", 16 * s, issue=16 * s - 200, desc=r1,
                  start=s, cal=cal_p)
    free = case.lane_cmd(1, "LANE_START", 16 * s, issue=16 * s - 200,
                         desc=m1, start=s + 4, cal=cal_p)
    case.emit_issued()

    # lane 3 leaves the sequencer lead ticks after s and plays bank 0
    wait = 16 * s + lead - 2
    prog.wait_time(wait)
    prog.emit("LANE_START", a=3, b=m3)
    case.lane_cmd(3, "LANE_START", wait + G.ISSUE_LATENCY, issue=wait,
                  desc=m3, start=(wait + 2 + STAGE_K["LANE_START"] + 15) // 16,
                  cal=cal_a)
    case.actions.pop()

    # A load of calibration B into bank 1 waits until lane 1's move
    # settles, and the swap behind it makes B playing for lane 2
    case.at_tick(16 * (s + 5) + 2,
                 dict(table=G.TBL_CAL, bank=1, first=0,
                      data=G.cal_words(cal_b)),
                 push_swap())
    case.at_tick(16 * (free - 3) + 2, read_bank(0))

    # The load starts in the tick after the sample point that follows lane
    # 1's last reference. Lane 2 leaves the sequencer only after the latest
    # sample point of the swap, so it latches B for any host memory within
    # the testbench's bound.
    start = 16 * (free + 1) + 1
    words = len(G.cal_words(cal_b))
    ready = (start + 12 * 4 + 3 * words + 15) // 16 + 2
    later = ready + -(-G.LEAD_TICKS // 16) + 1
    case.at_tick(16 * (later - 5) + 2, read_bank(1))
    done = case.lane_cmd(2, "LANE_START", 16 * later, desc=m2, start=later,
                         cal=cal_b)
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("lane 1 references bank 1 until frame %d" % free)
    case.end_state.update({lane: G.LANE_HOLD for lane in range(4)})
    return done + 20


def build_swap_tick_after(case):
    """As swap_same_frame, with lane 3 leaving the sequencer one tick
    after the swap's sample point."""
    return build_swap_same_frame(case, lead=1)


# ============================================================================
# Clamps again after CTRL.CLAMP_CLEAR, and CLAMP_COUNT saturation
# ============================================================================

def build_clamp_again(case):
    g = case.f0 + 10
    x = G.elec_x

    # 24 electrodes with zero gain clamp to their window in every evaluated
    # frame, while lane 0 rests on them for frames frames
    elecs = range(24, 48)
    for e in elecs:
        case.cal[e].update(f0=32768, f1=0, gain=0,
                           offset=300 if e % 2 else -300, min=-100, max=100,
                           step=4095)
    shp = G.span_shape(case, "lane0", 24, 47, 24, 47)
    words = [0] * 6
    for e in elecs:
        words[e // 32] |= 1 << (e % 32)

    def stay(frames):
        return G.prim(case, shp, "linear",
                      G.Trajectory(x(35), [[0, 0, 0, frames]], x(35)))

    # Every rise of a sticky bit posts one fault. Each clear comes long
    # after the faults of the last rise have left, so the next clamp of
    # every electrode raises its bit again. The second play starts with
    # every bit still set and posts nothing.
    short = g
    free = case.lane_cmd(0, "LANE_START", 16 * short, desc=stay(100),
                         start=short)
    count = len(elecs) * (free - short)
    case.at_tick(16 * (free + 5) + 2,
                 read(G.REG_CLAMP_COUNT, 0xFFFF, count),
                 *[read(G.REG_CLAMP_STICKY + 4 * i, 0xFFFFFFFF, w)
                   for i, w in enumerate(words)])
    second = free + 10
    free = case.lane_cmd(0, "LANE_START", 16 * second, desc=stay(2700),
                         start=second)
    count += len(elecs) * (free - second)
    rises = [short]
    for clear in (short + 20, second + 20, second + 400):
        case.at_tick(16 * clear + 2, write(G.REG_CTRL, G.CTRL_CLAMP_CLEAR))
        rises.append(clear + 1)
    for frame in rises:
        for e in elecs:
            case.expect_fault(G.FLT_WINDOW_CLAMP, e, frame - 1, frame + 4)

    # CLAMP_COUNT counts every clamped code and stops at 65,535
    assert count > 0xFFFF
    case.at_tick(16 * (free + 5) + 2,
                 read(G.REG_CLAMP_COUNT, 0xFFFF, 0xFFFF),
                 *[read(G.REG_CLAMP_STICKY + 4 * i, 0xFFFFFFFF, w)
                   for i, w in enumerate(words)])
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return free + 20


# ============================================================================
# CTRL.CLAMP_CLEAR while clamp faults still wait inside the block
# ============================================================================

def build_clamp_wait(case):
    first = case.f0 + 10
    clear = 16 * (first + 5) + 10 + G.MIX_TICKS
    again = first + 9

    # Every electrode has zero gain and clamps to its window in each frame
    # that a lane evaluates it. Eight lanes rest on 24 electrodes each for
    # two plays of four frames, from first and from again.
    for e in range(G.N_ELEC):
        case.cal[e].update(f0=32768, f1=0, gain=0,
                           offset=300 if e % 2 else -300, min=-100, max=100,
                           step=4095)
    for lane in range(G.N_LANES):
        lo = 24 * lane
        _, rest = rest_lane(case, lane, lo, lo + 23, lo + 11)
        case.lane_cmd(lane, "LANE_START", 16 * first, desc=rest, start=first)
        done = case.lane_cmd(lane, "LANE_START", 16 * again, desc=rest,
                             start=again)
    plays = done - again

    # The 192 faults of frame first leave one a cycle at most, so most
    # still wait when the clear lands, after the last clamp of the first
    # play. Their bits stay set. The testbench reads CLAMP_STICKY before
    # the second play and counts the cleared bits, whose electrodes clamp
    # again and post one fault each.
    faults_end = first + 2 + (G.N_ELEC + 15) // 16
    assert 16 * (first + plays - 1) + G.STROBE_TICK < clear and \
        again < faults_end
    case.at_tick(clear, write(G.REG_CTRL, G.CTRL_CLAMP_CLEAR))
    case.keys["clamp_watch"] = clear + 16
    case.keys["clamp_watch_end"] = 16 * again
    case.keys["clamp_left_max"] = (clear + 12) - (16 * first + 1)
    for e in range(G.N_ELEC):
        case.expect_fault(G.FLT_WINDOW_CLAMP, e, first, faults_end)

    case.at_tick(16 * (done + 5) + 2,
                 read(G.REG_CLAMP_COUNT, 0xFFFF, 2 * plays * G.N_ELEC),
                 *[read(G.REG_CLAMP_STICKY + 4 * i, 0xFFFFFFFF, 0xFFFFFFFF)
                   for i in range(G.N_ELEC // 32)])
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return done + 20


# ============================================================================
# Command buffers of the window and TTL units
# ============================================================================

# A result is posted three ticks after its interval ends, or four when
# both windows of a channel end an interval in one tick
RESULT_POST_TICKS = 3


def held_windows(issue, windows):
    """Open frame and leave ticks of windows issued back to back from tick
    issue, each (channel, stamp, length) and ending undecided in its last
    frame, with no gate delay. A channel holds two windows, each from the tick it leaves the
    sequencer until its result is posted, and the buffer passes windows on
    in issue order, each once its channel has a free place."""
    posts = {}
    last = {}
    lo = hi = issue
    plan = []
    for ch, stamp, length in windows:
        held = [p for p in posts.get(ch, []) if p[1] >= issue]
        lo, hi = lo + 1, hi + 1
        if len(held) == 2:
            post_lo, post_hi = held.pop(0)
            lo, hi = max(lo, post_lo), max(hi, post_hi + 1)

        # the first sample point at or after the stamp, after the leave
        # tick and after the channel's previous window
        first = max(-(-stamp // 16), hi // 16 + 1, last.get(ch, -1) + 1)
        assert first == max(-(-stamp // 16), lo // 16 + 1,
                            last.get(ch, -1) + 1)
        last[ch] = first + length - 1
        end = 16 * last[ch] + G.END_TICK
        posts[ch] = held + [(end + RESULT_POST_TICKS,
                             end + RESULT_POST_TICKS + 1)]
        plan.append((first, lo, hi))
    return plan


def expect_held_windows(case, issue, windows):
    """Plans the results of held_windows and the LATE_CMD of each window
    that leaves after its stamp. Returns the open frames."""
    numbers = {}
    opens = []
    for (ch, stamp, length), (first, lo, hi) in zip(
            windows, held_windows(issue, windows)):
        numbers[ch] = numbers.get(ch, 0) + 1
        result, _ = case.window(ch, numbers[ch], first, length)
        assert result == G.RES_UNDECIDED
        if lo > stamp:
            case.expect_fault(G.FLT_LATE_CMD, 1, lo // 16, hi // 16 + 1)
        opens.append(first)
    return opens


def build_cmd_buffers(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.emit_issued()
    ch = 5
    case.zones[ch] = G.parked_zone(case, 0, 45)

    # Five one-frame windows, each ending UNDECIDED. The first two leave at
    # once, the next two wait in the buffer and the sequencer stalls on the
    # fifth. The last four share a stamp 8 ticks before frame second. Each
    # buffered window leaves when the result of the window two ahead of it
    # is posted, so the fourth and fifth leave late.
    first = g + 30
    second = g + 40
    prog.wait_time(16 * (g + 10))
    issue = prog.exec_tick
    prog.emit("DELAY", imm=16 * first - prog.cursor)
    windows = [prog.emit("WINDOW", a=ch, imm=1)]
    prog.emit("DELAY", imm=16 * (second - first) - 8)
    windows += [prog.emit("WINDOW", a=ch, imm=1) for _ in range(4)]
    plan = [(ch, 16 * first, 1)] + [(ch, 16 * second - 8, 1)] * 4
    opens = expect_held_windows(case, issue, plan)
    assert opens == [first, second, second + 1, second + 5, second + 6]
    case.at_tick(16 * (g + 15) + 2, read(REG_SEQ_PC, 0x3FFF, windows[4]))
    case.at_tick(16 * (second + 10) + 2, read(REG_LATE_COUNT, 0xFFFF, 2))

    # Four TTL events fill channel 9's queue and two more wait in the
    # buffer, so the sequencer stalls on the seventh until the first four
    # apply. Events due at one tick apply together, last level last.
    ttl = 9
    due = 16 * (g + 60)
    prog.wait_time(16 * (g + 40))
    prog.emit("DELAY", imm=due - prog.cursor)
    for level in (0, 1, 0, 1):
        prog.emit("TTL", a=ttl, b=level)
    later = due + 160
    prog.emit("DELAY", imm=later - due)
    events = [prog.emit("TTL", a=ttl, b=level) for level in (0, 1, 0)]
    case.expect.append("ttl %d 1 %d %d" % (ttl, due, due))
    case.expect.append("ttl %d 0 %d %d" % (ttl, later, later))
    case.at_tick(16 * (g + 45) + 2, read(REG_SEQ_PC, 0x3FFF, events[2]))

    # A 20-frame window decides BRIGHT on its third photon. The next
    # window, stamped for the frame after the first one's, opens in the
    # first frame F whose tick 16F + 3 comes at or after that result.
    early = 8
    case.zones[early] = G.parked_zone(case, 0, 45, w0=0, bright=300,
                                      dark=-1000)
    h = g + 75
    prog.wait_time(16 * (g + 72))
    prog.emit("DELAY", imm=16 * h - prog.cursor)
    prog.emit("WINDOW", a=early, imm=20)
    prog.emit("DELAY", imm=16)
    prog.emit("WINDOW", a=early, imm=5)
    prog.emit("HALT")
    for f in (h, h + 1, h + 2):
        case.photon(early, 16 * f + G.STROBE_TICK + 7)
    result, end = case.window(early, 1, h, 20)
    assert (result, end) == (G.RES_BRIGHT, 16 * (h + 2) + G.END_TICK)
    reopen = -(-(end + 4 - 3) // 16)
    assert reopen == -(-(end - 3) // 16) == h + 6
    result, _ = case.window(early, 2, reopen, 5)
    assert result == G.RES_UNDECIDED
    case.end_state.update({0: G.LANE_HOLD})
    return reopen + 20


# ============================================================================
# CTRL.HALT with commands in the buffers
# ============================================================================

def build_halt_buffers(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.emit_issued()

    # Four events fill TTL channel 30's queue until they apply together
    # at due. The next two are stamped 50 ticks after the first four and
    # wait in the buffer, so they leave late, but the channel's delay
    # still lands them on their tick.
    ttl = 30
    case.ttl_delay[ttl] = 100
    stamp = 16 * (g + 30)
    due = stamp + 100
    prog.wait_time(16 * (g + 10))
    issue = prog.exec_tick
    prog.emit("DELAY", imm=stamp - prog.cursor)
    for level in (1, 0, 0, 1):
        prog.emit("TTL", a=ttl, b=level)
    prog.emit("DELAY", imm=50)
    for level in (1, 0):
        prog.emit("TTL", a=ttl, b=level)
    case.expect.append("ttl %d 1 %d %d" % (ttl, due, due))
    case.expect.append("ttl %d 0 %d %d" % (ttl, due + 50, due + 50))

    # Two three-frame windows fill channel 6. The third window and one
    # for the idle channel 7 wait behind it in the buffer, and the
    # sequencer stalls on a fourth window for channel 6. The halt lands
    # while both buffers are full and abandons that window. The buffered
    # windows leave when channel 6's first result is posted, late.
    a = g + 14
    for ch in (6, 7):
        case.zones[ch] = G.parked_zone(case, 0, 45)
    prog.emit("DELAY", imm=16 * a - (stamp + 50))
    windows = [prog.emit("WINDOW", a=ch, imm=3) for ch in (6, 6, 6, 7, 6)]
    plan = [(ch, 16 * a, 3) for ch in (6, 6, 6, 7)]
    opens = expect_held_windows(case, issue, plan)
    assert opens == [a, a + 3, a + 7, a + 7]
    for _ in range(2):
        case.expect_fault(G.FLT_LATE_CMD, 2, due // 16, due // 16 + 1)
    prog.emit("HALT")
    halt = a + 2
    case.at_tick(16 * halt + 2, read(REG_SEQ_PC, 0x3FFF, windows[4]),
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_RUNNING),
                 write(G.REG_CTRL, CTRL_HALT))
    case.at_tick(16 * (halt + 2) + 2,
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_HALTED),
                 read(REG_SEQ_PC, 0x3FFF, windows[4]),
                 read(REG_LATE_COUNT, 0xFFFFFFFF, 0))
    done = due // 16 + 10
    assert a + 7 + 3 < done
    case.at_tick(16 * done + 2, read(REG_LATE_COUNT, 0xFFFFFFFF, 4))
    case.end_state.update({0: G.LANE_HOLD})
    return done + 10


# ============================================================================
# Waits and branches on windows never issued
# ============================================================================

def expect_lost_halt(case, ch, pc, exec_tick, read_frame):
    """RESULT_LOST of a wait or branch executed near exec_tick, and the
    halted sequencer still showing it."""
    case.expect_fault(G.FLT_RESULT_LOST, ch, exec_tick // 16,
                      exec_tick // 16 + 2)
    case.at_tick(16 * read_frame + 2,
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_HALTED),
                 read(REG_SEQ_PC, 0x3FFF, pc))


def restart(case, frame):
    """CTRL.RUN at a frame from the next instruction, which waits five
    frames so that the run starts on a known tick."""
    prog = case.prog
    part = len(prog.code)
    case.at_tick(16 * frame + 2, write(G.REG_SEQ_START, part),
                 write(G.REG_CTRL, G.CTRL_RUN))
    prog.wait_time(16 * (frame + 5))
    return prog.exec_tick


def build_wait_lost(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.emit_issued()
    ch = 8
    case.zones[ch] = G.parked_zone(case, 0, 30)
    case.zones[9] = G.parked_zone(case, 0, 30)
    case.zones[12] = G.parked_zone(case, 0, 30, w0=0)

    # Run 1: window 1 on channel 8 decides BRIGHT. A branch on it
    # resolves and jumps, and a branch one back names a window never
    # issued in this run.
    first = g + 10
    prog.wait_time(16 * first - 20)
    prog.emit("DELAY", imm=16 * first - prog.cursor)
    prog.cursor = 16 * first
    prog.emit("WINDOW", a=ch, imm=20)
    for f in (first + 1, first + 2, first + 3):
        case.photon(ch, 16 * f + G.STROBE_TICK + 7)
    result, tick = case.window(ch, 1, first, 20)
    assert result == G.RES_BRIGHT
    prog.emit_jump("BRANCH", "bright", a=ch, c=0, d=1 << G.RES_BRIGHT)
    skipped(prog, 41)
    prog.emit("HALT")
    prog.label("bright")
    prog.emit("DELAY", imm=40)
    prog.emit("TTL", a=40, b=1)
    case.expect.append("ttl 40 1 %d %d" % (tick + 53, tick + 60))
    lost = len(prog.code)
    prog.emit_jump("BRANCH", "bright", a=ch, c=1, d=0xFF)
    skipped(prog, 42)
    prog.emit("HALT")
    expect_lost_halt(case, ch, lost, tick, tick // 16 + 5)

    # Run 2: CTRL.RUN restarts the count, so channel 8 has no window
    # although window 1's entry still shows BRIGHT
    again = tick // 16 + 10
    at = restart(case, again)
    lost = len(prog.code)
    prog.emit_jump("BRANCH", "taken", a=ch, c=0, d=0xFF)
    skipped(prog, 43)
    prog.emit("HALT")
    prog.label("taken")
    skipped(prog, 44)
    prog.emit("HALT")
    expect_lost_halt(case, ch, lost, at, again + 8)

    # Run 3: a wait one back after the only window of channel 9 is lost
    # at once, while that window still waits for its stamp. The window
    # opens and decides after the halt.
    third = again + 15
    at = restart(case, third)
    opens = third + 10
    prog.emit("DELAY", imm=16 * opens - prog.cursor)
    prog.cursor = 16 * opens
    prog.emit("WINDOW", a=9, imm=20)
    lost = prog.emit("WAIT_RESULT", a=9, c=1)
    skipped(prog, 45)
    prog.emit("HALT")
    for f in (opens + 1, opens + 2, opens + 3):
        case.photon(9, 16 * f + G.STROBE_TICK + 7)
    result, tick = case.window(9, 1, opens, 20)
    assert result == G.RES_BRIGHT
    expect_lost_halt(case, 9, lost, at, third + 8)

    # Run 4: a wait on channel 13, which has never had a window, after a
    # window on channel 12
    fourth = tick // 16 + 10
    at = restart(case, fourth)
    opens = fourth + 7
    prog.emit("DELAY", imm=16 * opens - prog.cursor)
    prog.cursor = 16 * opens
    prog.emit("WINDOW", a=12, imm=2)
    lost = prog.emit("WAIT_RESULT", a=13, c=0)
    skipped(prog, 46)
    prog.emit("HALT")
    result, tick = case.window(12, 1, opens, 2)
    assert result == G.RES_UNDECIDED
    expect_lost_halt(case, 13, lost, at, fourth + 6)
    case.end_state.update({0: G.LANE_HOLD})
    return tick // 16 + 20


# ============================================================================
# Window numbers across CTRL.RUN
# ============================================================================

def build_run_renumber(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    _, r1 = rest_lane(case, 1, 72, 83, 78)
    _, r2 = rest_lane(case, 2, 120, 131, 125)
    b1 = glide_lane(case, "right1", 72, 95, 78, 90, 40)
    c1 = glide_lane(case, "left1", 60, 83, 78, 66, 40)
    b2 = glide_lane(case, "right2", 120, 137, 125, 132, 30)
    c2 = glide_lane(case, "left2", 114, 131, 125, 119, 30)
    for lane, desc in ((0, r0), (1, r1), (2, r2)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)
    held, blocked, late = 8, 10, 9
    case.zones[held] = G.parked_zone(case, 0, 30, w0=1)
    case.zones[blocked] = G.parked_zone(case, 0, 30, w0=0)
    case.zones[late] = G.parked_zone(case, 2, 125)

    # Run 1: window 1 of channel 8 stays open for 40 frames and decides
    # DARK after the halt. Channel 9 issues windows 1 to 4, and window 1
    # decides BRIGHT, so the entry of window 5 still holds it.
    a = g + 10
    case.action(16 * a, 16 * a - 100, "WINDOW", a=held, imm=60)
    result, old_end = case.window(held, 1, a, 60)
    assert result == G.RES_DARK and old_end == 16 * (a + 39) + G.END_TICK
    for number, frame, length in ((1, a + 2, 20), (2, a + 10, 1),
                                  (3, a + 12, 1), (4, a + 15, 1)):
        case.action(16 * frame, 16 * frame - 100, "WINDOW", a=late,
                    imm=length)
        if number == 1:
            for f in (frame + 1, frame + 2, frame + 3):
                case.photon(late, 16 * f + G.STROBE_TICK + 7)
        result, end = case.window(late, number, frame, length)
        assert result == (G.RES_BRIGHT if number == 1 else G.RES_UNDECIDED)
        if number == 2:
            second_post = end + RESULT_POST_TICKS

    # window 4 takes the place of window 2
    assert second_post < 16 * (a + 15)
    case.emit_issued()
    prog.emit("HALT")

    # Run 2: window 2 of channel 8 waits in the channel behind window 1
    # and opens once window 1's DARK is posted. Its own BRIGHT must resolve
    # the arm of lane 1, the wait and the branch.
    r = a + 20
    t0 = r + 6
    restart(case, r)
    issue = 16 * t0
    reopen = -(-(old_end + 4 - 3) // 16)
    assert reopen == -(-(old_end - 3) // 16) == a + 43
    for f in (reopen + 1, reopen + 2, reopen + 3):
        case.photon(held, 16 * f + G.STROBE_TICK + 7)
    result, new_end = case.window(held, 2, reopen, 20)
    assert result == G.RES_BRIGHT

    # Channel 10 holds its windows 1 and 2, so its window 3 waits at the
    # head of the window buffer until window 1's result is posted, and
    # window 5 of channel 9 waits behind it. Lane 2's arm on window 5
    # finds window 1 of run 1 in the entry, which is older, and waits.
    result, full_end = case.window(blocked, 1, t0 + 4, 30)
    assert result == G.RES_UNDECIDED
    result, _ = case.window(blocked, 2, t0 + 34, 2)
    assert result == G.RES_UNDECIDED
    assert full_end + 8 < 16 * (t0 + 40)
    result, _ = case.window(blocked, 3, t0 + 40, 1)
    assert result == G.RES_UNDECIDED
    result, late_end = case.window(late, 5, t0 + 42, 20)
    assert result == G.RES_DARK

    case.action(16 * (t0 + 4), issue, "WINDOW", a=blocked, imm=30)
    case.action(16 * (t0 + 4), issue, "WINDOW", a=blocked, imm=2)
    case.action(16 * (t0 + 5), issue, "WINDOW", a=held, imm=20)
    done = case.lane_cmd(1, "LANE_ARM", 16 * (t0 + 6), issue=issue,
                         desc=(b1, c1), arm=(held, 0, G.RES_BRIGHT),
                         start=G.armed_start(new_end))
    case.action(16 * (t0 + 40), issue, "WINDOW", a=blocked, imm=1)
    case.action(16 * (t0 + 42), issue, "WINDOW", a=late, imm=20)
    done = max(done, case.lane_cmd(2, "LANE_ARM", 16 * (t0 + 42),
                                   issue=issue, desc=(b2, c2),
                                   arm=(late, 0, G.RES_DARK),
                                   start=G.armed_start(late_end)))
    case.emit_issued()
    wait = prog.emit("WAIT_RESULT", a=held, c=0)
    prog.emit_jump("BRANCH", "renumber_bright", a=held, c=0,
                   d=1 << G.RES_BRIGHT)
    skipped(prog, 47)
    prog.emit("HALT")
    prog.label("renumber_bright")
    stop = t0 + 60
    assert late_end < 16 * stop
    prog.wait_time(16 * stop)
    prog.emit("TTL", a=46, b=1)
    prog.emit("HALT")
    edge = 16 * stop + G.ISSUE_LATENCY
    case.expect.append("ttl 46 1 %d %d" % (edge, edge))

    # the wait still blocks after window 1's DARK
    check = old_end // 16 + 3
    assert check < new_end // 16
    case.at_tick(16 * check + 2, read(REG_SEQ_PC, 0x3FFF, wait),
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_RUNNING))
    case.at_tick(16 * (stop + 5) + 2,
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_HALTED))
    case.end_state.update({lane: G.LANE_HOLD for lane in range(3)})
    return max(done, stop + 5) + 20


# ============================================================================
# Eight lanes staging for one sample point
# ============================================================================

def stage_words(op):
    return {"LANE_START": G.H["STAGE_WORDS_START"],
            "MERGE": G.H["STAGE_WORDS_MERGE"],
            "SPLIT": G.H["STAGE_WORDS_SPLIT"],
            "LANE_ARM": G.H["STAGE_WORDS_ARM"]}[op]


def staged_ready(leaves):
    """Ready ticks of commands for idle lanes with empty queues, given as
    (leave tick, opcode) in the order they leave the sequencer. The
    descriptor port serves each lane whole, one word a tick, in that
    order."""
    ready = []
    last = None
    for leave, op in leaves:
        ask = leave + G.H["STAGE_ASK_TICKS"]
        last = (ask if last is None else max(ask, last)) + stage_words(op)
        ready.append(last + G.H["STAGE_READY_TICKS"])
    return ready


def eight_starts(case, frame, order, lag, descs):
    """LANE_STARTs of all eight lanes stamped for one sample point and
    issued back to back in the given lane order. The first leaves the
    sequencer lag ticks after the last tick that still starts all eight
    there. Returns the planned start frame of each lane."""
    prog = case.prog
    lead = staged_ready([(k, "LANE_START") for k in range(8)])[-1]
    first = 16 * frame - lead + lag

    # the DELAY takes one instruction slot between the wait and the starts
    wait = first - 3
    prog.wait_time(wait)
    if prog.cursor > 16 * frame:
        raise ValueError("lag %d leaves no room for the stamp" % lag)
    prog.emit("DELAY", imm=16 * frame - prog.cursor)
    prog.cursor = 16 * frame
    ready = staged_ready([(first + k, "LANE_START") for k in range(8)])
    starts = {}
    for lane, tick in zip(order, ready):
        prog.emit("LANE_START", a=lane, b=descs[lane])
        starts[lane] = max(frame, (tick + 15) // 16)
        case.lane_cmd(lane, "LANE_START", 16 * frame, issue=wait,
                      desc=descs[lane], start=starts[lane])
        case.actions.pop()
    return starts


def build_lanes8_rounds(case, rounds):
    """Two rounds of eight starts for one sample point, each given as
    (lane order, lag). LATE_START_ENABLE is set, so each late start posts
    its fault, and LATE_START is read before and after every round."""
    g = case.f0 + 10
    x = G.elec_x
    late_start = G.H["REG_LATE_START"]
    moves = []
    for lane in range(8):
        lo = 24 * lane
        shp = G.span_shape(case, "lane%d" % lane, lo, lo + 23, lo, lo + 23)
        moves.append((
            G.prim(case, shp, "linear", G.glide(x(lo + 6), x(lo + 16), 30)),
            G.prim(case, shp, "linear", G.glide(x(lo + 16), x(lo + 8), 30))))
    case.at_tick(16 * g + 2,
                 write(G.H["REG_LATE_START_ENABLE"],
                       G.H["LATE_START_ENABLE_FAULT_MASK"]),
                 read(late_start, 0xFFFF, 0))

    frame = g + 20
    late = 0
    faults = []
    for index, (order, lag) in enumerate(rounds):
        descs = [m[index] for m in moves]
        starts = eight_starts(case, frame, order, lag, descs)
        case.at_tick(16 * frame - 60, read(late_start, 0xFFFF, late))
        for lane, start in sorted(starts.items()):
            if start > frame:
                late += 1
                faults.append((start, lane))
        last = max(starts.values())
        case.at_tick(16 * (last + 1) + 2, read(late_start, 0xFFFF, late))
        case.notes.append("round %d stamped for frame %d, starts %s" %
                          (index + 1, frame, [starts[lane]
                                              for lane in range(8)]))
        frame = last + max(G.steps_of(case, d) for d in descs) + 12

    # the late starts of one sample point post their faults in lane order
    for start, lane in sorted(faults):
        case.expect_fault(G.H["FAULT_LATE_START"], lane, start, start + 2)
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(8)})
    return frame + 10


def build_lanes8_lead(case):
    """All eight with the specified lead, first in lane order, then in a
    scrambled order."""
    return build_lanes8_rounds(case, [(list(range(8)), 0),
                                      ([5, 2, 7, 0, 3, 6, 1, 4], 0)])


def build_lanes8_late(case):
    """The same with 12 and 28 ticks too little lead. The last four issued
    of the first round start a frame late. In the second round all eight
    are late, the last four issued by two frames."""
    return build_lanes8_rounds(case, [([5, 2, 7, 0, 3, 6, 1, 4], 12),
                                      (list(range(7, -1, -1)), 28)])


# ============================================================================
# Bank references across an abort
# ============================================================================

def read_swap_flag(value):
    return read(REG_IRQ_STATUS, G.H["IRQ_SWAP_MASK"],
                G.H["IRQ_SWAP_MASK"] if value else 0)


def clear_swap_flag():
    return write(REG_IRQ_STATUS, G.H["IRQ_SWAP_MASK"])


def read_dma_queue(count):
    return read(G.REG_DMA_STATUS, G.H["DMA_STATUS_COUNT_MASK"], count)


def two_bank_cals(case, fast, safe_range, step_range):
    """Bank 0 calibration A and bank 1 calibration P, whose offsets differ.
    Electrodes outside fast ramp slowly to far safe codes, of opposite
    sign in the two banks, so each ramp frame shows which bank is P."""
    rng = case.rng
    cal_a = case.cal
    for e, c in enumerate(cal_a):
        if e in fast:
            c["safe"] = int(rng.integers(-50, 51))
        else:
            c["step"] = int(rng.integers(*step_range))
            c["safe"] = int(rng.choice([-1, 1]) * rng.integers(*safe_range))
    cal_p = G.shifted_cal(cal_a, 40)
    for e, c in enumerate(cal_p):
        if e not in fast:
            c["safe"] = -cal_a[e]["safe"]
    case.bank_sets = [dict(bank=1, cal=cal_p, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    return cal_a, cal_p


def ramp_done(cals, banks, first):
    """First frame in which every slow electrode sits on its safe code,
    for a ramp from code zero starting at frame first. banks(f) gives the
    calibration that is P in frame f."""
    codes = [0] * G.N_ELEC
    f = first
    while True:
        cal = cals[banks(f)]
        for e in range(G.N_ELEC):
            c = cal[e]
            codes[e] = min(codes[e] + c["step"], c["safe"]) \
                if codes[e] < c["safe"] else \
                max(codes[e] - c["step"], c["safe"])
        if all(codes[e] == cal[e]["safe"] for e in range(G.N_ELEC)):
            return f
        f += 1


def setup_loads(case):
    """Loads of the set-up, which DMA_STATUS counts as completed."""
    words = []
    loads = []
    for i, bset in enumerate(case.bank_sets):
        case.table_loads(words, loads, bset["bank"], bset["cal"],
                         bset["descs"], i == 0)
    return len(loads)


def abort_restart(case, done, desc, cal, extra=()):
    """Clears the abort after its ramp and runs a second program part that
    starts lane 1 on desc. Returns the frame after its settle."""
    prog = case.prog
    restart = done + 20
    part2 = len(prog.code)
    prog.wait_time(16 * restart)
    prog.emit("DELAY", imm=16 * (restart + 10) - prog.cursor)
    prog.emit("LANE_START", a=1, b=desc)
    prog.emit("HALT")
    case.lane_cmd(1, "LANE_START", 16 * (restart + 10), issue=16 * restart,
                  desc=desc, start=restart + 10, cal=cal)
    case.actions.pop()
    case.at_tick(16 * (done + 5) + 2,
                 read(G.REG_STATUS, 0x0C, 0x0C),
                 read(lane_state(0), 0xF, LANE_ABORT),
                 write(G.REG_CTRL, G.CTRL_ABORT_CLEAR),
                 *extra,
                 write(G.REG_SEQ_START, part2),
                 write(G.REG_CTRL, G.CTRL_RUN))
    return restart + 10 + G.steps_of(case, desc) + 2


def build_abort_swap(case):
    g = case.f0 + 10
    x = G.elec_x
    span = G.span_shape
    fast = set(range(24, 48)) | set(range(48, 72))
    cal_a, cal_p = two_bank_cals(case, fast, (400, 701), (30, 61))
    m0 = G.prim(case, span(case, "lane0", 24, 47, 24, 47), "linear",
                G.glide(x(28), x(44), 150))
    m1 = G.prim(case, span(case, "lane1", 48, 71, 48, 71), "linear",
                G.glide(x(52), x(66), 40))
    r2 = G.prim(case, span(case, "lane2", 96, 119, 96, 119), "linear",
                G.hold(x(105)))
    arm3 = span(case, "arm3", 144, 167, 144, 167)
    b3 = G.prim(case, arm3, "linear", G.glide(x(150), x(160), 30))
    c3 = G.prim(case, arm3, "linear", G.glide(x(150), x(146), 30))

    # Lane 0 plays bank 0, lane 2 stages a start stamped long after the
    # abort, and lane 3 arms on a window that is still open at the abort.
    # All three latch bank 0 before the first swap makes bank 1 playing.
    move = g + 10
    abort = move + 40
    case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move, cal=cal_a)
    case.lane_cmd(2, "LANE_START", 16 * (abort + 60), issue=16 * (move + 2),
                  desc=r2, start=None)
    ch = 8
    case.zones[ch] = G.parked_zone(case, 3, 150)
    case.action(16 * (move + 4), 16 * (move + 2), "WINDOW", a=ch, imm=200)
    case.lane_cmd(3, "LANE_ARM", 16 * (move + 4), issue=16 * (move + 2) + 4,
                  desc=(b3, c3), arm=(ch, 0, G.RES_BRIGHT))
    case.expect.append("result %d 1 %d %d" % (ch, G.RES_ABORTED, 16 * abort))
    case.emit_issued()
    case.prog.emit("HALT")

    # The second swap waits for the three references to bank 0 until the
    # abort ends them, and the third, pushed during the abort, is applied
    # at the next sample point
    swap3 = abort + 5
    case.at_tick(16 * (move + 10) + 2, push_swap())
    case.at_tick(16 * (move + 15) + 2, read_bank(1), clear_swap_flag(),
                 read_swap_flag(0))
    case.at_tick(16 * (move + 20) + 2, push_swap())
    case.at_tick(16 * (abort - 5) + 2, read_bank(1), read_swap_flag(0),
                 read_dma_queue(1))
    case.at_tick(16 * abort - 12, write(G.REG_CTRL, G.CTRL_ABORT))
    case.at_tick(16 * (abort + 1) + 2, read_bank(0), read_swap_flag(1),
                 read_dma_queue(0), clear_swap_flag(), read_swap_flag(0))
    case.at_tick(16 * (swap3 - 1) + 2, push_swap())
    case.at_tick(16 * (swap3 + 2) + 2, read_bank(1), read_swap_flag(1),
                 read(G.REG_STATUS, 0x0C, 0x04))

    # ramp frames before the third swap head for bank 0's safe codes
    cals = {0: cal_a, 1: cal_p}
    done = ramp_done(cals, lambda f: 0 if f < swap3 else 1, abort)
    if done <= swap3 + 2:
        raise ValueError("ramp ends at frame %d, before the last swap" % done)

    # lane 1 stages after the clear and latches bank 1
    end = abort_restart(case, done, m1, cal_p)
    case.at_tick(16 * (end - 1) + 2, read_bank(1))
    case.abort_frame = abort
    case.aborted = 0
    case.end_pos[0] = case.position(0, abort)[0]
    case.end_state.update({0: G.LANE_IDLE, 1: G.LANE_HOLD, 2: G.LANE_IDLE,
                           3: G.LANE_IDLE})
    case.notes.append("abort at frame %d, swaps applied at frames %d and "
                      "%d, ramp done at frame %d" % (abort, abort, swap3,
                                                     done))
    return end + 20


def abort_load(case, load, checks=()):
    """Lane 0 plays bank 0 across a swap while a load into bank 0 waits
    behind it, and an abort ends lane 0's reference. load(case, cal_a)
    gives the table, first word and data of the load and the calibration
    that lane 1 plays after the restart. checks are more reads for the
    tick after the load completes."""
    g = case.f0 + 10
    x = G.elec_x
    span = G.span_shape
    fast = set(range(24, 48)) | set(range(48, 72))
    cal_a, cal_p = two_bank_cals(case, fast, (600, 701), (10, 21))
    m0 = G.prim(case, span(case, "lane0", 24, 47, 24, 47), "linear",
                G.glide(x(28), x(44), 150))
    m1 = G.prim(case, span(case, "lane1", 48, 71, 48, 71), "linear",
                G.glide(x(52), x(66), 40))
    table, first, data, cal_next = load(case, cal_a)

    # Lane 0 plays bank 0 across the first swap, and the load into bank 0
    # waits at the head of the queue for it
    move = g + 10
    abort = move + 40
    case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move, cal=cal_a)
    case.emit_issued()
    case.prog.emit("HALT")
    case.at_tick(16 * (move + 10) + 2, push_swap())
    case.at_tick(16 * (move + 15) + 2, read_bank(1))
    case.at_tick(16 * (move + 20) + 2,
                 dict(table=table, bank=0, first=first, data=data,
                      hold=16 * (abort + 1) + 1))
    completed = setup_loads(case)
    field = G.H["DMA_STATUS_COMPLETED_SHIFT"]
    mask = G.H["DMA_STATUS_COUNT_MASK"] | G.H["DMA_STATUS_COMPLETED_MASK"]

    def dma_status(count, loads):
        return read(G.REG_DMA_STATUS, mask, count | (loads << field))

    # The abort ends lane 0's reference at its sample point, and the load
    # reads nothing before the tick after the next one, then completes
    # during the ramp while lane 0 is frozen on its electrodes
    case.at_tick(16 * (abort - 5) + 2, dma_status(1, completed))
    case.at_tick(16 * abort - 12, write(G.REG_CTRL, G.CTRL_ABORT))
    case.at_tick(16 * abort + 2, dma_status(1, completed))
    finish = (16 * (abort + 1) + 1 + 12 * 4 + 3 * len(data) + 15) // 16 + 1
    case.at_tick(16 * finish + 2, dma_status(0, completed + 1),
                 read(G.REG_STATUS, 0x0C, 0x04), *checks)
    done = ramp_done({1: cal_p}, lambda f: 1, abort)
    if done <= finish + 1:
        raise ValueError("ramp ends at frame %d, before the load" % done)

    # a swap after the clear makes bank 0 playing, so lane 1 plays the
    # loaded bank
    end = abort_restart(case, done, m1, cal_next, extra=(push_swap(),))
    case.at_tick(16 * (done + 10) + 2, read_bank(0))
    case.abort_frame = abort
    case.aborted = 0
    case.end_pos[0] = case.position(0, abort)[0]
    case.end_state.update({0: G.LANE_IDLE, 1: G.LANE_HOLD})
    case.notes.append("abort at frame %d, load done by frame %d, ramp done "
                      "at frame %d" % (abort, finish, done))
    return end + 20


def build_abort_load(case):
    # calibration B, which lane 1 plays after the restart
    def load(case, cal_a):
        cal_b = G.shifted_cal(cal_a, -35)
        return G.TBL_CAL, 0, G.cal_words(cal_b), cal_b

    case.keys["cal_margin"] = G.CAL_MARGIN
    return abort_load(case, load)


def build_abort_load_coef(case):
    # Pipeline 8 holds rows of electrodes 24 and 40, which lane 0 owns
    # until the clear. The load rewrites its rows with the same values and
    # pads them with zero words past the last row in use, so it spans more
    # than one frame of writes and leaves the played rows unchanged.
    def load(case, cal_a):
        pipe = 8
        rows = G.coef_words(case.pipe_rows(pipe))
        if len(rows) > 32:
            raise ValueError("pipeline %d uses %d words" % (pipe, len(rows)))
        data = rows + [0] * (32 - len(rows))
        return G.TBL_COEF, pipe * G.H["COEF_PIPE_WORDS"], data, cal_a

    return abort_load(case, load,
                      checks=(read(lane_state(0), 0xF, LANE_ABORT),))


def build_load_wait(case):
    g = case.f0 + 10
    span = G.span_shape
    x = G.elec_x
    cal_a = case.cal
    cal_p = G.shifted_cal(cal_a, 40)
    case.bank_sets = [dict(bank=1, cal=cal_p, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    m0 = G.prim(case, span(case, "lane0", 24, 47, 24, 47), "linear",
                G.glide(x(28), x(44), 40))
    m1 = G.prim(case, span(case, "lane1", 96, 119, 96, 119), "linear",
                G.glide(x(100), x(114), 40))

    # Lane 0 plays bank 0 across a swap that makes bank 1 playing
    move = g + 10
    free = case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move,
                         cal=cal_a)
    case.at_tick(16 * (move + 5) + 2, push_swap())
    case.at_tick(16 * (move + 10) + 2, read_bank(1))

    # A one-word load into bank 0, with a swap behind it, waits for lane 0's
    # reference, which ends at the sample point B that ends its last settle
    # frame. The load starts in tick B + 17 at the earliest, so the swap
    # cannot be applied before B + 32. Lane 1 leaves the sequencer at
    # B + 16 and stages on bank 1. Had the load run at B, the swap would
    # be applied there and lane 1 would play bank 0.
    case.at_tick(16 * (free - 5) + 2,
                 dict(table=G.TBL_CAL, bank=0, first=0,
                      data=G.cal_words(cal_a)[:1], hold=16 * (free + 1) + 1),
                 push_swap())
    done = case.lane_cmd(1, "LANE_START", 16 * (free + 3),
                         issue=16 * (free + 1) - 2, desc=m1, start=free + 3,
                         cal=cal_p)
    case.at_tick(16 * (done + 5) + 2, read_bank(0))
    case.keys["cal_margin"] = G.CAL_MARGIN
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD})
    return done + 20


def build_arm_drop_swap(case):
    g = case.f0 + 10
    x = G.elec_x
    span = G.span_shape
    prog = case.prog
    cal_a = case.cal
    cal_p = G.shifted_cal(cal_a, 40)
    case.bank_sets = [dict(bank=1, cal=cal_p, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    rest0, r0 = rest_lane(case, 0, 24, 35, 30)
    b0 = G.prim(case, span(case, "right0", 24, 47, 24, 47), "linear",
                G.glide(x(30), x(40), 40))
    c0 = G.prim(case, span(case, "left0", 12, 35, 12, 35), "linear",
                G.glide(x(30), x(18), 40))
    m3 = G.prim(case, span(case, "lane3", 144, 167, 144, 167), "linear",
                G.glide(x(150), x(162), 30))
    m4 = G.prim(case, span(case, "lane4", 96, 119, 96, 119), "linear",
                G.glide(x(100), x(114), 30))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)

    # Lane 0 arms on bank 0 on a window that ends UNDECIDED. Its gate
    # delay puts the end of the last interval 11 ticks after a sample
    # point, so the decision is broadcast by the next sample point S at the
    # latest.
    ch = 8
    first = g + 15
    gate = (11 - G.STROBE_TICK - G.INTERVAL_TICKS) % 16
    case.zones[ch] = G.parked_zone(case, 0, 30, w0=0, bright=1000,
                                   dark=-1000, gate_delay=gate)
    case.photon(ch, 16 * (first + 2) + G.STROBE_TICK + gate + 7)
    case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=10)
    result, tick = case.window(ch, 1, first, 10)
    assert result == G.RES_UNDECIDED and tick % 16 == 11
    case.lane_cmd(0, "LANE_ARM", 16 * first, issue=16 * first - 100,
                  desc=(b0, c0), arm=(ch, 0, G.RES_BRIGHT))
    drop = (tick + 4 + 1 + 15) // 16
    case.expect_fault(FLT_ARM_NO_DECISION, 0, tick // 16, drop + 2)
    case.emit_issued()

    # The first swap makes bank 1 playing, the second waits for the arm's
    # reference to bank 0 and is applied at S
    case.at_tick(16 * (first + 1) + 2, push_swap())
    case.at_tick(16 * (first + 5) + 2, read_bank(1), clear_swap_flag(),
                 read_swap_flag(0), push_swap())
    case.at_tick(16 * (drop - 6) + 2, read_bank(1), read_swap_flag(0),
                 read_dma_queue(1))
    case.at_tick(16 * (drop + 1) + 2, read_bank(0), read_swap_flag(1),
                 read_dma_queue(0))

    # Lane 4 leaves the sequencer in the tick of S and latches bank 1,
    # lane 3 leaves one tick later and latches bank 0
    wait = 16 * drop - 3
    prog.wait_time(wait)
    prog.emit("DELAY", imm=16 * (drop + 2) - prog.cursor)
    prog.cursor = 16 * (drop + 2)
    ready = staged_ready([(wait + 3, "LANE_START"),
                          (wait + 4, "LANE_START")])
    done = drop
    for lane, desc, cal, at in ((4, m4, cal_p, ready[0]),
                                (3, m3, cal_a, ready[1])):
        prog.emit("LANE_START", a=lane, b=desc)
        start = max(drop + 2, (at + 15) // 16)
        done = max(done, case.lane_cmd(lane, "LANE_START", 16 * (drop + 2),
                                       issue=wait, desc=desc, start=start,
                                       cal=cal))
        case.actions.pop()
    prog.emit("HALT")
    case.notes.append("arm disarmed before frame %d" % drop)
    case.end_state.update({0: G.LANE_HOLD, 3: G.LANE_HOLD, 4: G.LANE_HOLD})
    return done + 20


# ============================================================================
# Decision to strobe through BRANCH and LANE_START
# ============================================================================

BRANCH_TAKEN_TICKS = 3


def branch_strobe(case, rate=1, jump_ticks=0):
    """Windows that each decide through a BRANCH which lane starts at the
    rate, and jump_ticks more staging for the first jump of that rate."""
    g = case.f0 + 10
    prog = case.prog
    x = G.elec_x
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    _, r1 = rest_lane(case, 1, 72, 83, 78)
    _, r2 = rest_lane(case, 2, 120, 131, 125)
    for lane, desc in ((0, r0), (1, r1), (2, r2)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)
    case.emit_issued()

    # Channel c gates on lane 2 with gate delay c, so its first interval
    # ends at phase 14 + c (mod 16) of a frame. One photon in that
    # interval decides BRIGHT and none decides DARK.
    for ch in range(16):
        case.zones[ch] = G.zone(2, x(124), x(126), 1 << 40, w1=400, w0=350,
                                bright=40, dark=-300, gate_delay=ch)

    # Every window is followed by a branch on it and a start of the lane
    # it selects, lane 0 on BRIGHT (taken) and lane 1 on DARK. Both lanes
    # already hold their windows and restart their own hold, which leaves
    # every code as it was, so the start frame can be checked exactly.
    plan = [(ch, result) for ch in range(16)
            for result in (G.RES_BRIGHT, G.RES_DARK)]
    order = case.rng.permutation(len(plan))
    frame = g + 10
    numbers = {}
    stage = STAGE_K["LANE_START"] + jump_ticks
    for i in order:
        ch, want = plan[i]
        numbers[ch] = numbers.get(ch, 0) + 1
        prog.wait_time(16 * frame - 20)
        prog.emit("DELAY", imm=16 * frame - prog.cursor)
        prog.cursor = 16 * frame
        prog.emit("WINDOW", a=ch, imm=3)
        if want == G.RES_BRIGHT:
            case.photon(ch, 16 * frame + G.STROBE_TICK + 4 + ch)
        result, end = case.window(ch, numbers[ch], frame, 3)
        assert result == want and end == 16 * frame + G.END_TICK + ch
        taken = "branch_bright_%d" % i
        after = "branch_after_%d" % i
        prog.emit_jump("BRANCH", taken, a=ch, c=0, d=1 << G.RES_BRIGHT)
        prog.emit("LANE_START", a=1, b=r1, imm=rate - 1)
        prog.emit_jump("JUMP", after)
        prog.label(taken)
        prog.emit("LANE_START", a=0, b=r0, imm=rate - 1)
        prog.label(after)

        # The decision is posted three ticks after the interval and seen by
        # the sequencer two ticks after the post. The start follows the
        # branch, a leave in the next cycle and the staging time. A taken
        # branch costs three cycles.
        lane = 0 if want == G.RES_BRIGHT else 1
        branch = BRANCH_TAKEN_TICKS if lane == 0 else 1
        start = -(-(end + 6 + branch + stage) // 16)
        desc = r0 if lane == 0 else r1
        steps = case.descs[desc]["traj"].play(rate).steps
        case.starts.append(dict(lane=lane, desc=desc, frame=start,
                                steps=steps, op="LANE_START", partner=0,
                                cal=None, rate=rate))
        frame = start + steps + 6
    prog.emit("HALT")
    case.keys["branch_lanes"] = 0x3
    if rate > 1:
        case.keys["branch_rate"] = rate
    case.end_state.update({lane: G.LANE_HOLD for lane in range(3)})
    return frame + 10


def build_branch_strobe(case):
    return branch_strobe(case)


# ============================================================================
# Tick load in the ticks before a sample point
# ============================================================================

# A tick load takes effect seven cycles after its write is performed
LOAD_TICKS = 7


def build_tick_load_edge(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.emit_issued()
    prog.emit("HALT")
    ch = 20
    case.zones[ch] = G.parked_zone(case, 0, 30, w0=0)

    # Each load moves the count 16 frames back or forward, with its load
    # cycle k ticks before a sample point S. Lane 0's start and a window
    # are queued before it with the stamp that S shows in the old count
    # (back) or in the new one (forward), so the old count would start a
    # move back at S and a move forward a frame late. Four TTL events are
    # due from one tick before the load cycle to two after it.
    jump = 256
    offset = 0
    frame = g + 20
    done = g
    for run in range(12):
        k = run // 2
        back = run % 2 == 0
        sample = 16 * frame
        load = sample - k
        new = offset - jump if back else offset + jump

        part = len(prog.code)
        case.at_tick(16 * (frame - 14) + 2, write(G.REG_SEQ_START, part),
                     write(G.REG_CTRL, G.CTRL_RUN))
        prog.wait_time(16 * (frame - 12) + offset)
        stamp = sample + (offset if back else new)
        events = [(stamp, "LANE_START", dict(a=0, b=r0)),
                  (stamp, "WINDOW", dict(a=ch, imm=1))]
        go = frame + jump // 16 if back else frame
        case.starts.append(dict(lane=0, desc=r0, frame=go,
                                steps=G.steps_of(case, r0),
                                op="LANE_START", partner=0, cal=None))
        result, _ = case.window(ch, run + 1, go, 1)
        assert result == G.RES_UNDECIDED

        # The event due one tick before the load cycle in the old count
        # sets its pin there. The others are due from the load cycle on,
        # when the new count is shown.
        for j in (-1, 0, 1, 2):
            ttl = 8 + 4 * run + j + 1
            if back:
                due = load + j + offset
                edge = load + j if j < 0 else load + j + jump
            else:
                due = load + j + new
                edge = max(load + j, load)
            events.append((due, "TTL", dict(a=ttl, b=1)))
            case.expect.append("ttl %d 1 %d %d" % (ttl, edge, edge))

        # The first load also holds TTL events in the sequencer's buffer
        # behind a full queue. They are checked against the new count when
        # they leave, so the first is on time and the second, which waits
        # behind it for an idle channel, is late.
        if run == 0:
            first = load + 20 + offset
            for i, level in enumerate((1, 0, 1, 0, 1)):
                events.append((first + 10 * i, "TTL", dict(a=60, b=level)))
                case.expect.append("ttl 60 %d %d %d" % (
                    level, load + 20 + 10 * i + jump,
                    load + 20 + 10 * i + jump))
            events.append((first - 10, "TTL", dict(a=61, b=1)))
            leave = load + 21 + jump
            case.expect.append("ttl 61 1 %d %d" % (leave, leave + 5))
            case.expect_fault(G.FLT_LATE_CMD, 2, (leave + new) // 16 - 1,
                              (leave + new) // 16 + 2)
            case.expect_fault(G.FLT_LATE_TTL, 61, (leave + new) // 16 - 1,
                              (leave + new) // 16 + 2)

        for at, op, fields in events:
            prog.emit("DELAY", imm=at - prog.cursor)
            prog.cursor = at
            prog.emit(op, **fields)
        prog.emit("HALT")

        value = load + new
        case.at_tick(16 * (frame - 6) + 2,
                     write(REG_TICK_LOAD_LO, value & 0xFFFFFFFF),
                     write(REG_TICK_LOAD_HI, (value >> 32) & 0xFFFFFFFF))
        case.timed.append((load - LOAD_TICKS - 2, [
            write_at(load - LOAD_TICKS, G.REG_CTRL, CTRL_TICK_LOAD)]))
        case.notes.append("load %d: cycle %d, %d ticks before frame %d, "
                          "count %+d" % (run, load, k, frame, new - offset))
        offset = new
        done = go + G.steps_of(case, r0) + 2
        frame += 40
    case.end_state.update({0: G.LANE_HOLD})
    return done + 20


# ============================================================================
# Window numbers past 256
# ============================================================================

def pop_results_every(case, first, last, frames):
    """Script pops of the result queue, so a long case never fills it."""
    for f in range(first, last, frames):
        case.at_tick(16 * f + 2, "Q")


def build_arm_lost_many(case):
    g = case.f0 + 10
    prog = case.prog
    x = G.elec_x
    rest0, r0 = rest_lane(case, 0, 24, 35, 30)
    _, r3 = rest_lane(case, 3, 144, 155, 150)
    b0 = glide_lane(case, "right0", 24, 47, 30, 40, 40)
    c0 = glide_lane(case, "left0", 12, 35, 30, 18, 40)
    for lane, desc in ((0, r0), (3, r3)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)

    # Lane 0 holds for longer than 512 windows take, with its next start
    # staged behind the hold and an arm on window 1 of channel 10 queued
    # behind that
    later = 512
    spacing = 3
    move = g + 10
    hold = G.prim(case, rest0, "linear",
                  G.Trajectory(x(30), [[0, 0, 0, spacing * later + 25]],
                               x(30)))
    turn = case.lane_cmd(0, "LANE_START", 16 * move, desc=hold, start=move)
    after = case.lane_cmd(0, "LANE_START", 16 * turn, issue=16 * move + 18,
                          desc=r0, start=turn)
    case.emit_issued()

    # Window 1 decides DARK in its fourth frame, and the arm names it 0
    # back. Windows 2 to 513 follow three frames apart, each deciding
    # UNDECIDED in its one frame, except window 513, which shares window
    # 1's number and entry and decides BRIGHT.
    ch = 10
    case.zones[ch] = G.parked_zone(case, 3, 150)
    first = move + 8
    assert 16 * first - 100 > prog.exec_tick
    prog.wait_time(16 * first - 100)
    prog.emit("DELAY", imm=16 * first - prog.cursor)
    prog.cursor = 16 * first
    prog.emit("WINDOW", a=ch, imm=5)
    result, _ = case.window(ch, 1, first, 5)
    assert result == G.RES_DARK
    prog.emit("LANE_ARM", a=0, b=b0, c=c0, d=ch, e=0)
    go = after + 3
    prog.emit("DELAY", imm=16 * go - prog.cursor)
    prog.emit("LANE_START", a=0, b=r0)
    case.starts.append(dict(lane=0, desc=r0, frame=go,
                            steps=G.steps_of(case, r0), op="LANE_START",
                            partner=0, cal=None))
    start = first + 7
    prog.emit("DELAY", imm=16 * start - 16 * go - 16 * spacing)
    prog.cursor = 16 * start - 16 * spacing
    prog.emit("LOOP_SET", a=0, imm=later)
    prog.label("windows")
    prog.emit("DELAY", imm=16 * spacing)
    prog.emit("WINDOW", a=ch, imm=1)
    prog.emit_jump("LOOP", "windows", a=0)
    prog.emit("HALT")
    for i in range(later):
        frame = start + spacing * i
        number = i + 2
        if number == later + 1:
            for tick in (1, 8, 15):
                case.photon(ch, 16 * frame + G.STROBE_TICK + tick)
        result, end = case.window(ch, number & 0xFF, frame, 1)
        assert result == (G.RES_BRIGHT if number == later + 1
                          else G.RES_UNDECIDED)
    assert end < 16 * turn

    # The lane takes the arm when the staged start leaves, long after
    # window 5 took the entry, and drops it with RESULT_LOST
    case.expect_fault(G.FLT_RESULT_LOST, ch,
                      *arm_lost_frames(0, take=16 * turn))
    pop_results_every(case, first + 4, turn + 4, 12)
    case.end_state.update({0: G.LANE_HOLD, 3: G.LANE_HOLD})
    return go + G.steps_of(case, r0) + 20


def build_window_drops(case):
    g = case.f0 + 10
    prog = case.prog
    drop, full = 5, 6
    case.zones[drop] = G.parked_zone(case, 0, 30)
    case.zones[full] = G.parked_zone(case, 0, 30, w0=0)

    # Run 1: windows 1 to 4 of channel 5 leave the buffer and time out,
    # with no lane in their zone
    first = g + 10
    prog.wait_time(16 * first - 100)
    for number in range(1, 5):
        frame = first + 4 * (number - 1)
        prog.emit("DELAY", imm=16 * frame - prog.cursor)
        prog.cursor = 16 * frame
        prog.emit("WINDOW", a=drop, imm=1)
        result, _ = case.window(drop, number, frame, 1)
        assert result == G.RES_TIMEOUT
        case.expect_fault(G.FLT_READOUT_TIMEOUT, drop, frame + 3, frame + 5)
    prog.emit("HALT")

    # Each later run fills channel 6, leaves its third window at the head
    # of the window buffer and a window of channel 5 behind it, and
    # aborts, which drops both. Windows 5 to 256 of channel 5 never leave
    # the buffer.
    drops = 252
    loop = len(prog.code)
    for length in (20, 20, 1):
        prog.emit("WINDOW", a=full, imm=length)
    prog.emit("WINDOW", a=drop, imm=1)
    prog.emit("ABORT")
    abort = first + 20
    numbers = 0
    case.at_tick(16 * (first + 2) + 2, write(G.REG_SEQ_START, loop))
    case.at_tick(16 * (abort - 3) + 2, "Q")
    for i in range(drops):
        # The run is written in an exact tick, so that its ABORT executes
        # in the frame before the abort's sample point
        case.timed.append((16 * (abort - 1), [
            write_at(16 * (abort - 1) + 2, G.REG_CTRL, G.CTRL_RUN)]))
        for _ in range(2):
            numbers += 1
            case.expect.append("result %d %d %d %d" % (
                full, numbers & 0xFF, G.RES_ABORTED, 16 * abort))
        numbers += 1
        case.at_tick(16 * (abort + 2) + 8,
                     "P %04x 0000000c 0000000c" % G.REG_STATUS,
                     write(G.REG_CTRL, G.CTRL_ABORT_CLEAR))
        case.at_tick(16 * (abort + 4) + 2, "Q")
        abort += 7
    run = abort

    # Final run: lane 0 rests in both zones. Channel 6 is full again, its
    # third window waits at the head of the buffer, and window 257 of
    # channel 5 waits behind it while a branch names it. Its entry holds
    # window 1, whose number is the same modulo 256, with a TIMEOUT. The
    # branch must wait for window 257's own BRIGHT and take the jump.
    final = len(prog.code)
    case.at_tick(16 * run + 40, write(G.REG_SEQ_START, final),
                 write(G.REG_CTRL, G.CTRL_RUN))
    rest = run + 8
    _, r0 = rest_lane(case, 0, 24, 35, 30)
    prog.wait_time(16 * rest - 40)
    prog.emit("DELAY", imm=16 * rest - prog.cursor)
    prog.cursor = 16 * rest
    prog.emit("LANE_START", a=0, b=r0)
    case.starts.append(dict(lane=0, desc=r0, frame=rest,
                            steps=G.steps_of(case, r0), op="LANE_START",
                            partner=0, cal=None))
    open1 = rest + 10
    prog.wait_time(16 * open1 - 30)
    prog.emit("DELAY", imm=16 * open1 - prog.cursor)
    prog.cursor = 16 * open1
    # the third leaves with the first one's result, in the frame before
    # its own stamp
    third = open1 + 5
    for number, frame in ((numbers + 1, open1), (numbers + 2, open1 + 1),
                          (numbers + 3, third)):
        prog.emit("DELAY", imm=16 * frame - prog.cursor)
        prog.cursor = 16 * frame
        prog.emit("WINDOW", a=full, imm=1)
        result, end = case.window(full, number & 0xFF, frame, 1)
        assert result == G.RES_UNDECIDED
        if frame == open1:
            first_post = end + RESULT_POST_TICKS
    assert 16 * (third - 1) < first_post < 16 * third
    prog.emit("WINDOW", a=drop, imm=1)
    fresh = 5 + drops
    for tick in (1, 8, 15):
        case.photon(drop, 16 * third + G.STROBE_TICK + tick)
    result, tick = case.window(drop, fresh & 0xFF, third, 1)
    assert result == G.RES_BRIGHT
    prog.emit_jump("BRANCH", "fresh_bright", a=drop, c=0,
                   d=1 << G.RES_BRIGHT)
    skipped(prog, 41)
    prog.emit("HALT")
    prog.label("fresh_bright")
    prog.emit("TTL", a=40, b=1)
    prog.emit("HALT")
    case.expect.append("ttl 40 1 %d %d" % (tick + 13, tick + 20))
    case.aborted = 0
    case.notes.append("%d windows of channel %d dropped by aborts" %
                      (drops, drop))
    case.end_state.update({0: G.LANE_HOLD})
    return open1 + 20


# ============================================================================
# Blind intervals after a lowered gate delay
# ============================================================================

def interval_photons(case, ch, first, count, pattern, start=None):
    """One photon per offset of the pattern in each of count intervals
    from frame first, cycling through the pattern frame by frame."""
    if start is None:
        start = G.STROBE_TICK
    for i in range(count):
        for offset in pattern[i % len(pattern)]:
            case.photon(ch, 16 * (first + i) + start + offset)


def build_gate_blind(case):
    g = case.f0 + 10
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)

    # Window A counts with a gate delay of 255 and window B opens in the
    # frame after A's last with 0, committed in between. A's last interval
    # ends at tick edge, so B's first 16 intervals are blind and B counts
    # from edge + 1. The tick edge itself lies in no counting interval.
    a = g + 20
    last = a + 19
    wide = 255
    edge = 16 * last + G.STROBE_TICK + wide + G.INTERVAL_TICKS
    after = last + 17
    chans = (6, 7, 8, 9, 10)
    for ch in chans:
        case.zones[ch] = G.parked_zone(case, 0, 45, w0=50, bright=1100,
                                       dark=-700, gate_delay=wide)
    case.zones[8]["thr_bright"] = 1200
    case.zones[9]["thr_dark"] = -400
    case.at_tick(16 * (a + 2) + 2,
                 *[write(G.REG_ZONE_BASE + 64 * ch + 0x2C, 0)
                   for ch in chans],
                 write(G.REG_CTRL, G.CTRL_COMMIT))
    for ch in chans:
        case.action(16 * a, 16 * a - 100, "WINDOW", a=ch, imm=20)
    for ch in (6, 7, 8, 10):
        case.action(16 * (last + 1), 16 * a - 90, "WINDOW", a=ch, imm=24)

    # A photon a frame on each channel, on the first, last or middle tick
    # of A's intervals
    spread = ((0,), (15,), (8,))
    for ch in (6, 7, 8, 9):
        interval_photons(case, ch, a, 19, spread,
                         start=G.STROBE_TICK + wide)

    # Channel 6 reaches A's threshold on the last tick of A's last
    # interval. Channel 7 sits one photon below it, with a photon on the
    # tick edge. Channel 8 has its B photons from B's first counting tick,
    # and reaches B's threshold only if that one counts.
    case.photon(6, edge - 15)
    case.photon(6, edge - 1)
    case.photon(7, edge - 12)
    case.photon(7, edge)
    case.photon(8, edge - 7)
    interval_photons(case, 6, after, 8, ((7, 15), (6, 14)))
    interval_photons(case, 7, after, 8, ((7, 15), (6, 14)))
    interval_photons(case, 8, after, 8, ((0, 8), (2, 10)))
    plan = {6: (G.RES_BRIGHT, G.RES_BRIGHT), 7: (G.RES_UNDECIDED,
                                                 G.RES_BRIGHT),
            8: (G.RES_UNDECIDED, G.RES_BRIGHT)}
    for ch, (want_a, want_b) in sorted(plan.items()):
        result, tick = case.window(ch, 1, a, 20, gate_delay=wide)
        assert (result, tick) == (want_a, edge), (ch, result, tick)
        result, tick = case.window(ch, 2, last + 1, 24, gate_delay=0)
        assert (result, tick) == (want_b, 16 * (last + 24) + G.END_TICK), \
            (ch, result, tick)

    # On channel 9 a 4-frame window B is blind throughout and ends
    # TIMEOUT. It does not move the channel's previous interval, so window
    # C, which leaves when B's result is posted, is blind up to A's end.
    # B posts one tick after the sample point of frame last + 8, so C is
    # stamped for the frame after it and still ends in frame last + 19.
    case.action(16 * (last + 1), 16 * a - 80, "WINDOW", a=9, imm=4)
    case.action(16 * (last + 9), 16 * a - 70, "WINDOW", a=9, imm=11)
    interval_photons(case, 9, after, 3, ((7, 15), (6, 14)))
    case.photon(9, 16 * (last + 10) + G.STROBE_TICK + 4)
    result, tick = case.window(9, 1, a, 20, gate_delay=wide)
    assert (result, tick) == (G.RES_UNDECIDED, edge), (result, tick)
    result, tick = case.window(9, 2, last + 1, 4, gate_delay=0)
    assert result == G.RES_TIMEOUT and tick == 16 * (last + 4) + G.END_TICK
    case.expect_fault(G.FLT_READOUT_TIMEOUT, 9, tick // 16,
                      (tick + 6) // 16)
    assert tick + RESULT_POST_TICKS < 16 * (last + 9)
    result, tick = case.window(9, 3, last + 9, 11, gate_delay=0)
    assert result == G.RES_UNDECIDED, result

    # Channel 10 sees a bright ion's Poisson photons across both windows
    case.photons(10, [(case.frame_ps(a - 2, wide),
                       case.frame_ps(last + 26), 1.6)], bursts=3)
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("A frames %d..%d, B counts from tick %d" %
                      (a, last, edge + 1))
    case.end_state.update({0: G.LANE_HOLD})
    return last + 60


# ============================================================================
# Early decisions in the last frames of a window
# ============================================================================

def build_early_close(case):
    g = case.f0 + 10
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)

    # Window 1 of each channel runs frames w to last and decides BRIGHT on
    # the interval of frame last - 1 (channel 11) or last - 2 (channel 12).
    # Its result is posted after frame last + 1 begins, yet window 2,
    # stamped for that frame, opens in it, because a window is never open
    # after its last frame. Window 2 then decides on its first interval.
    w = g + 20
    last = w + 9
    for ch, early in ((11, 1), (12, 2)):
        case.zones[ch] = G.parked_zone(case, 0, 45, w0=0, bright=300,
                                       dark=-1000)
        case.action(16 * w, 16 * w - 100, "WINDOW", a=ch, imm=10)
        case.action(16 * (last + 1), 16 * w - 90, "WINDOW", a=ch, imm=6)
        for f in range(last - early - 2, last - early + 1):
            case.photon(ch, 16 * f + G.STROBE_TICK + 7)
        for offset in (0, 7, 14):
            case.photon(ch, 16 * (last + 1) + G.STROBE_TICK + offset)
        result, tick = case.window(ch, 1, w, 10)
        assert (result, tick) == (G.RES_BRIGHT,
                                  16 * (last - early) + G.END_TICK)
        assert tick > 16 * (last + 1)
        result, tick = case.window(ch, 2, last + 1, 6)
        assert (result, tick) == (G.RES_BRIGHT, 16 * (last + 1) + G.END_TICK)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return last + 30


# ============================================================================
# The interval cut short by an early decision
# ============================================================================

def build_cut_short(case):
    g = case.f0 + 10
    _, r0 = rest_lane(case, 0, 40, 51, 45)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)

    # Window 1 decides BRIGHT on the interval of frame last - 1, so the
    # interval of frame last has begun when the result is posted and its
    # nominal end, tick cut, is the channel's previous end. Window 2 opens
    # in frame last + 1. On channels 14 and 15 a commit lowers the gate
    # delay to 0 before it opens, so its first interval begins at or after
    # the decided interval's end but before cut, and is blind. On channel
    # 16 the delay stays, and window 2's first interval begins at cut.
    w = g + 20
    last = w + 9
    plan = ((14, 12, 0, 100), (15, 16, 0, 160), (16, 12, 12, 100))
    case.at_tick(16 * (w + 2) + 2,
                 write(G.REG_ZONE_BASE + 64 * 14 + 0x2C, 0),
                 write(G.REG_ZONE_BASE + 64 * 15 + 0x2C, 0),
                 write(G.REG_CTRL, G.CTRL_COMMIT))
    for ch, before, after, weight in plan:
        z = G.parked_zone(case, 0, 45, w0=10, bright=280, dark=-15,
                          gate_delay=before)
        z["w1"] = weight
        case.zones[ch] = z
        case.action(16 * w, 16 * w - 100, "WINDOW", a=ch, imm=10)
        case.action(16 * (last + 1), 16 * w - 90, "WINDOW", a=ch, imm=6)

        # One photon in frame w, then W0 alone until the interval of frame
        # last - 1 brings the threshold
        case.photon(ch, 16 * w + G.STROBE_TICK + 7 + before)
        level = weight - 10 - 70
        need = -(-(280 - level + 10) // weight)
        for i in range(need):
            case.photon(ch, 16 * (last - 1) + G.STROBE_TICK + 2 + before +
                        6 * i)
        decided = 16 * (last - 1) + G.END_TICK + before
        cut = decided + 16
        start = 16 * (last + 1) + G.STROBE_TICK + after
        assert decided <= start < cut if after == 0 else start == cut

        # Photons in window 2's first interval, after the latest post.
        # Counted, they would reach the threshold there.
        first = max(start, decided + 5)
        for i in range(3):
            if first + 6 * i < start + 16:
                case.photon(ch, first + 6 * i)
        result, tick = case.window(ch, 1, w, 10, gate_delay=before)
        assert (result, tick) == (G.RES_BRIGHT, decided), (ch, result, tick)
        result, tick = case.window(ch, 2, last + 1, 6, gate_delay=after)
        want = (G.RES_DARK, 16 * (last + 3) + G.END_TICK) if after == 0 else \
            (G.RES_BRIGHT, start + 16)
        assert (result, tick) == want, (ch, result, tick)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return last + 30


# ============================================================================
# CTRL.ABORT_CLEAR in the first cycles of an abort
# ============================================================================

STATUS_ABORT = 0x04
STATUS_ABORT_DONE = 0x08


def build_abort_clear_early(case):
    prog = case.prog
    status = (G.REG_STATUS, STATUS_ABORT | STATUS_ABORT_DONE)
    clear = (G.REG_CTRL, G.CTRL_ABORT_CLEAR)
    run = (G.REG_CTRL, G.CTRL_RUN)
    stop = (G.REG_CTRL, G.CTRL_ABORT)

    # Nothing is ever evaluated, so every code rests on its safe code of
    # zero, and each abort's first ramp frame is already done. ABORT_DONE
    # then rises in tick 39 of the abort's frame, and a clear is accepted
    # when performed in tick 38 or later.
    for c in case.cal:
        c["safe"] = 0
    ch = 3
    case.zones[ch] = G.zone(0, G.elec_x(60), G.elec_x(62), 1 << 40)
    case.ttl_safe.update({20: 0, 21: 1})

    # A first run opens a window and moves two TTL channels off their safe
    # levels, and CTRL.ABORT lands before sample point 16 * abort. Every
    # later run opens a window again.
    first = case.f0 + 10
    prog.wait_time(16 * (first + 3))
    stamp = prog.cursor
    prog.emit("WINDOW", a=ch, imm=100)
    prog.emit("TTL", a=20, b=1)
    prog.emit("TTL", a=21, b=0)
    prog.emit("HALT")
    again = len(prog.code)
    prog.emit("WINDOW", a=ch, imm=100)
    prog.emit("HALT")
    abort = first + 8
    case.at_tick(16 * first + 2, write(G.REG_SEQ_START, again))
    case.at_tick(16 * abort - 12, write(*stop))
    case.expect.append("ttl 20 1 %d %d" % (stamp, stamp))
    case.expect.append("ttl 20 0 %d %d" % (16 * abort, 16 * abort + 4))
    case.expect.append("ttl 21 1 %d %d" % (16 * abort, 16 * abort + 4))

    # Each abort is a list of (tick in the abort's frame, operation), and e
    # is the earliest tick of an accepted clear. The first three read
    # STATUS on both sides of e, clear in tick e - 1 and later, and start
    # the next abort four frames on. The fourth is cleared in tick e, reads
    # STATUS after it and keeps its ABORT write off the next sample point.
    # Each of the 20 aborts after it is cleared in tick k, which is
    # ignored, and again in tick e. The next abort then starts at the first
    # sample point after the clear, while the last ramp still shows done,
    # which leaves no room for a read between the clear and the RUN and
    # ABORT writes. The last abort reads STATUS and every LANE_STATE after
    # its clear instead. Operations are spaced by the ticks that each
    # takes.
    e = 33 + G.MIX_TICKS
    lanes = [(lane_state(lane), 0xF) for lane in range(G.N_LANES)]
    plans = [
        [(e - 5, "Y", lanes[0]), (e - 1, "Y", status), (e + 4, "X", clear),
         (e + 6, "Y", status), (e + 10, "Y", lanes[0]), (e + 15, "X", run),
         (e + 18, "X", stop)],
        [(e - 6, "Y", status), (e - 1, "X", clear), (e + 1, "Y", status),
         (e + 6, "X", clear), (e + 8, "Y", status), (e + 12, "Y", lanes[1]),
         (e + 17, "X", run), (e + 20, "X", stop)],
        [(e - 4, "Y", status), (e, "Y", status), (e + 5, "X", clear),
         (e + 7, "Y", status), (e + 11, "Y", lanes[2]), (e + 16, "X", run),
         (e + 19, "X", stop)],
        [(e - 5, "Y", lanes[3]), (e, "X", clear), (e + 2, "Y", status),
         (e + 7, "X", run), (e + 11, "X", stop)]]
    sweep = 20
    for k in range(sweep):
        plan = [(k, "X", clear), (k + 3, "Y", status),
                (k + 7, "Y", lanes[k % G.N_LANES]), (e, "X", clear)]
        if k < sweep - 1:
            plan += [(e + 3, "X", run), (e + 6, "X", stop)]
        else:
            plan += [(e + 2, "Y", status)]
            plan += [(e + 6 + 4 * lane, "Y", lanes[lane])
                     for lane in range(G.N_LANES)]
        plans.append(plan)
    assert (e + 6) // 16 == e // 16 and (e + 6) % 16 <= 12

    ops = []
    for number, plan in enumerate(plans):
        base = 16 * abort
        for tick, kind, (addr, value) in plan:
            if kind == "X":
                ops.append(write_at(base + tick, addr, value))
            else:
                ops.append(read_at(base + tick, addr, value))
        case.expect.append("result %d %d %d %d" % (ch, number + 1,
                                                  G.RES_ABORTED, base))
        if plan[-1][2] == stop:
            abort += plan[-1][0] // 16 + 1
    case.at_tick(16 * (first + 8) + 20, *ops)
    case.aborted = 0
    case.end_state.update({lane: G.LANE_IDLE for lane in range(G.N_LANES)})
    return abort + 20


# ============================================================================
# A command refused for a reserved split partner
# ============================================================================

def build_refuse_reserved(case):
    g = case.f0 + 10
    prog = case.prog
    x = G.elec_x
    shp = G.span_shape(case, "split0", 96, 119, 96, 119)
    part_end = x(113)
    sp = G.prim(case, shp, "split", G.glide(x(107.5), x(101), 60),
                part=(108, 119, part_end))
    _, stray = rest_lane(case, 1, 130, 141, 135)
    _, r2 = rest_lane(case, 2, 150, 161, 155)
    settle = case.lane_cmd(0, "SPLIT", 16 * g, desc=sp, partner=1, start=g)
    case.emit_issued()

    # A WAIT_TIME resolving at W issues a start for lane 1, which lane 0's
    # split still reserves, and one for lane 2 right behind it. Lane 1 is
    # refused as it takes the command and reads no descriptor word, so
    # lane 2 reads its three words from W + 6 and is ready at W + 25, the
    # sample point S. Had lane 1 read its words, lane 2 would start at
    # S + 1 and count as a late start.
    start = g + 30
    wait = 16 * start - 25
    prog.wait_time(wait)
    prog.emit("LANE_START", a=1, b=stray)
    prog.emit("LANE_START", a=2, b=r2)
    case.lane_cmd(1, "LANE_START", wait + G.ISSUE_LATENCY, issue=wait,
                  desc=stray)
    case.actions.pop()
    done = case.lane_cmd(2, "LANE_START", wait + G.ISSUE_LATENCY,
                         issue=wait, desc=r2, start=start)
    case.actions.pop()
    case.expect_fault(G.FLT_ILLEGAL_LANE, 1, start - 2, start)
    assert settle > start + 2
    prog.emit("HALT")

    case.sets.append((1, settle, part_end))
    case.end_pos[1] = part_end
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD, 2: G.LANE_HOLD})
    return max(done, settle) + 20


# ============================================================================
# Commands behind a refusal and at a reservation's boundary
# ============================================================================

def build_refuse_restage(case):
    g = case.f0 + 10
    prog = case.prog
    x = G.elec_x
    shp = G.span_shape(case, "split7", 168, 191, 168, 191)
    stray = G.prim(case, shp, "split", G.glide(x(179.5), x(173), 20),
                   part=(180, 191, x(185)))

    # A start naming a split descriptor is refused, and an arm on a channel
    # without a window is lost, in tick E + 2 of the last word E. The start
    # behind it on the same lane asks for the port in E + 14, reads its last
    # word in E + 17 and is ready at E + 34. A WAIT_TIME resolving at W
    # lets the pair leave the sequencer at W + 2 and W + 3. With a lead of
    # 41 (refused) or 44 (lost) the start is ready exactly at the sample
    # point S, and a lane that asked a tick later would start at S + 16.
    # With a lead of 36 or 39 it is ready at S + 5 and starts at S + 16,
    # where a lane asking right after the drop would start at S.
    plan = ((0, "refused", 41), (1, "lost", 44), (2, "refused", 36),
            (3, "lost", 39))
    frame = g + 10
    done = frame
    for lane, kind, lead in plan:
        lo = 24 * lane + 24
        _, rest = rest_lane(case, lane, lo, lo + 11, lo + 6)
        wait = 16 * frame - lead
        prog.wait_time(wait)
        if kind == "refused":
            prog.emit("LANE_START", a=lane, b=stray)
            case.expect_fault(G.FLT_ILLEGAL_LANE, lane, frame - 3, frame + 1)
        else:
            channel = 8 + lane
            prog.emit("LANE_ARM", a=lane, b=rest, c=rest, d=channel, e=0)
            case.expect_fault(G.FLT_RESULT_LOST, channel, frame - 3,
                              frame + 1)
        prog.emit("LANE_START", a=lane, b=rest)
        start = frame if lead in (41, 44) else frame + 1
        done = case.lane_cmd(lane, "LANE_START", wait + G.ISSUE_LATENCY,
                             issue=wait, desc=rest, start=start)
        case.actions.pop()
        frame += 8
    prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(4)})
    return done + 20


def build_refuse_boundary(case):
    g = case.f0 + 10
    prog = case.prog
    x = G.elec_x
    span = G.span_shape
    sp0 = G.prim(case, span(case, "split0", 24, 47, 24, 47), "split",
                 G.glide(x(35.5), x(29), 60), part=(36, 47, x(41)))
    sp2 = G.prim(case, span(case, "split2", 96, 119, 96, 119), "split",
                 G.glide(x(107.5), x(101), 60), part=(108, 119, x(113)))
    _, r1 = rest_lane(case, 1, 36, 47, 41)
    _, r3 = rest_lane(case, 3, 108, 119, 113)
    settle = case.lane_cmd(0, "SPLIT", 16 * g, desc=sp0, partner=1, start=g)
    other = case.lane_cmd(2, "SPLIT", 16 * g, desc=sp2, partner=3, start=g)
    if settle != other:
        raise ValueError("the two splits end at different boundaries")
    case.emit_issued()

    # Both splits hand over at the sample point B. Lane 1's start leaves
    # the sequencer at B - 1 and is taken in the boundary tick, so it is
    # refused. Lane 3's leaves at B, is taken at B + 1 and starts on its
    # stamp at B + 32, where it already holds its part.
    wait = 16 * settle - 4
    prog.wait_time(wait)
    prog.emit("DELAY", imm=24)
    prog.emit("LANE_START", a=1, b=r1)
    prog.emit("LANE_START", a=3, b=r3)
    stamp = wait + G.ISSUE_LATENCY + 24
    case.lane_cmd(1, "LANE_START", stamp, issue=wait, desc=r1)
    case.actions.pop()
    done = case.lane_cmd(3, "LANE_START", stamp, issue=wait, desc=r3,
                         start=settle + 2)
    case.actions.pop()
    case.expect_fault(G.FLT_ILLEGAL_LANE, 1, settle - 1, settle + 2)
    prog.emit("HALT")

    case.sets.append((1, settle, x(41)))
    case.sets.append((3, settle, x(113)))
    case.end_pos[1] = x(41)
    case.end_state.update({lane: G.LANE_HOLD for lane in range(4)})
    return done + 20


def build_split_refuse_hold(case):
    g = case.f0 + 10
    x = G.elec_x
    span = G.span_shape
    sp0 = G.prim(case, span(case, "split0", 96, 119, 96, 119), "split",
                 G.glide(x(107.5), x(101), 60), part=(108, 119, x(113)))
    sp3 = G.prim(case, span(case, "split3", 168, 191, 168, 191), "split",
                 G.glide(x(179.5), x(173), 60), part=(180, 191, x(185)))
    _, r1 = rest_lane(case, 1, 130, 141, 135)
    _, r2 = rest_lane(case, 2, 150, 161, 155)
    case.lane_cmd(1, "LANE_START", 16 * g, desc=r1, start=g)

    # Lane 1 rests in HOLD with nothing queued, so a split naming it as
    # partner is refused
    first = g + 20
    issue = 16 * first + 4
    case.lane_cmd(0, "SPLIT", issue + 200, issue=issue, desc=sp0, partner=1)
    case.expect_fault(G.FLT_ILLEGAL_LANE, 0, first, first + 2)
    case.at_tick(16 * (first + 4) + 2,
                 read(lane_state(0), 0xF, G.LANE_IDLE),
                 read(lane_state(1), 0xF, G.LANE_HOLD))

    # Lane 2 is IDLE but holds a start staged for a later stamp, so a
    # split naming it as partner is refused as well
    staged = first + 10
    late = staged + 40
    done = case.lane_cmd(2, "LANE_START", 16 * late, issue=16 * staged,
                         desc=r2, start=late)
    second = staged + 10
    issue = 16 * second + 4
    case.lane_cmd(3, "SPLIT", issue + 200, issue=issue, desc=sp3, partner=2)
    case.expect_fault(G.FLT_ILLEGAL_LANE, 3, second, second + 2)
    case.at_tick(16 * (second + 4) + 2,
                 read(lane_state(2), 0xF, G.LANE_IDLE),
                 read(lane_state(3), 0xF, G.LANE_IDLE))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_IDLE, 1: G.LANE_HOLD, 2: G.LANE_HOLD,
                           3: G.LANE_IDLE})
    return done + 20


# ============================================================================
# CTRL.RUN during an instruction load
# ============================================================================

def instr_word(op, **fields):
    prog = G.Program()
    prog.emit(op, **fields)
    return prog.words()[0]


def image_words(instrs):
    """Instruction memory words of a list of instructions, two a word."""
    if len(instrs) % 2:
        instrs = instrs + [0]
    return [instrs[i] | (instrs[i + 1] << G.H["INSTR_BITS"])
            for i in range(0, len(instrs), 2)]


def build_run_load(case):
    g = case.f0 + 10
    prog = case.prog
    _, r0 = rest_lane(case, 0, 40, 51, 45)

    # First run: one TTL edge and a halt
    prog.wait_time(16 * g)
    prog.emit("TTL", a=40, b=1)
    case.expect.append("ttl 40 1 %d %d" % (prog.cursor, prog.cursor))
    halted = prog.emit("HALT")

    # The second program starts at part2. The set-up image holds an edge on
    # TTL 42 there, the long load the same program with TTL 41, and the
    # one-word load that follows it the edge on TTL 43, so the edge shows
    # which image the run took.
    while len(prog.code) < 16:
        prog.emit("NOP")
    part2 = len(prog.code)
    check = 16 * (g + 10) + 2
    filler = 1024
    imem_words = G.IMEM_WORDS
    second = check + 12 * 20 + 3 * (filler + imem_words) + 2000
    start = (second + 12 * 8 + 600) // 16 * 16
    prog.wait_time(start)
    prog.emit("TTL", a=43, b=1)
    case.expect.append("ttl 43 1 %d %d" % (prog.cursor, prog.cursor))
    rest = start // 16 + 20
    prog.emit("DELAY", imm=16 * rest - prog.cursor)
    prog.emit("LANE_START", a=0, b=r0)
    settle = case.lane_cmd(0, "LANE_START", 16 * rest, issue=16 * rest,
                           desc=r0, start=rest)
    case.actions = []
    prog.emit("DELAY", imm=16 * (settle + 2) - 16 * rest)
    prog.emit("TTL", a=43, b=0)
    edge = 16 * (settle + 2)
    case.expect.append("ttl 43 0 %d %d" % (edge, edge))
    halted2 = prog.emit("HALT")

    instrs = prog.words()
    case.imem_patch = {part2: instr_word("TTL", a=42, b=1),
                       part2 + 1: instr_word("HALT")}
    long_image = list(instrs)
    long_image[part2 + 1] = instr_word("TTL", a=41, b=1)
    long_image += [0] * (2 * imem_words - len(long_image))
    fix_word = image_words(instrs[part2:part2 + 2])

    completed = setup_loads(case)
    shift = G.H["DMA_STATUS_COMPLETED_SHIFT"]
    status = STATUS_RUNNING | STATUS_HALTED
    dma_idle = G.H["DMA_STATUS_COUNT_MASK"] | G.H["DMA_STATUS_BUSY_MASK"]
    busy = G.H["DMA_STATUS_BUSY_MASK"]

    def still_halted():
        return [read(G.REG_STATUS, status, STATUS_HALTED),
                read(REG_SEQ_PC, 0x3FFF, halted)]

    # RUN while the long load waits behind a load of table 5 into the fill
    # bank, which writes nothing, then while its words land, then in the
    # tick in which it completes. Each is ignored.
    case.at_tick(check,
                 *still_halted(),
                 write(G.REG_SEQ_START, part2),
                 dict(table=5, bank=0, first=0, data=[0] * filler),
                 dict(table=G.TBL_IMEM, bank=0, first=0,
                      data=image_words(long_image)),
                 write(G.REG_CTRL, G.CTRL_RUN),
                 *still_halted(),
                 "P %04x %08x %08x" % (G.REG_DMA_STATUS,
                                       G.H["DMA_STATUS_COMPLETED_MASK"],
                                       ((completed + 1) & 0xFF) << shift),
                 write(G.REG_CTRL, G.CTRL_RUN),
                 *still_halted(),
                 read(G.REG_DMA_STATUS, busy, busy),
                 "L 0 %04x %08x" % (G.REG_CTRL, G.CTRL_RUN),
                 *still_halted(),
                 read(G.REG_DMA_STATUS,
                      dma_idle | G.H["DMA_STATUS_COMPLETED_MASK"],
                      ((completed + 2) & 0xFF) << shift))

    # RUN in the tick after a one-word load completes starts the program
    # that the load finished
    case.at_tick(second,
                 dict(table=G.TBL_IMEM, bank=0, first=part2 // 2,
                      data=fix_word),
                 "L 1 %04x %08x" % (G.REG_CTRL, G.CTRL_RUN),
                 read(G.REG_STATUS, status, STATUS_RUNNING))
    case.at_tick(edge + 64, read(G.REG_STATUS, status, STATUS_HALTED),
                 read(REG_SEQ_PC, 0x3FFF, halted2))
    case.end_state.update({0: G.LANE_HOLD})
    return edge // 16 + 20


# ============================================================================
# Late faults owed by the sequencer
# ============================================================================

OWED_MAX = 248
TTL_OWED_MAX = 12

# The sequencer offers the lane unit's faults first and wins at least every
# second tick against the TTL unit, while a release issues at most every
# second cycle. The lane unit therefore owes no more than its two buffered
# releases and the one behind them, taken as 8 to cover the offer latency.
LANE_OWED_MAX = 8


def issued_bound(start, at, burst_first):
    """Highest SEQ_PC that a read at tick at can show while pairs of one
    late release and one late TTL event issue from tick start. Each pair
    posts three faults, the arbiter accepts one a tick, the sequencer owes
    at most 248 LATE_CMD faults of TTL commands and LANE_OWED_MAX of lane
    commands, the TTL unit owes 12, and up to two commands of each kind
    wait in the buffers with the faults of their last ticks not yet
    raised."""
    ticks = at + 16 - start
    owed = OWED_MAX + LANE_OWED_MAX + TTL_OWED_MAX
    pairs = (ticks + owed + 4 + 6 + 6) // 3
    return burst_first + 2 * pairs + 4


# Ticks from the burst's first issue to its first accepted fault, and the
# ticks by which the eight lanes can trail their rate of one release a frame
OWED_FIRST_ACCEPT = 6
LANE_LAG = 16


def issued_floor(start, at, burst_first):
    """Lowest SEQ_PC that a read at tick at can show for the same burst.
    Let s be the last tick in which a unit owing OWED_MAX faults held the
    sequencer. By s the burst has issued at least OWED_MAX more late
    commands than the arbiter accepted, and the arbiter accepted one fault
    a tick, at most one a pair of them LATE_TTL. After s the lanes take one
    pair every two ticks. With no such tick the lanes set the rate from
    start, which gives more from tick start + 2 * OWED_MAX on."""
    ticks = at - start
    assert ticks >= 2 * OWED_MAX + 2 * LANE_LAG
    held = 2 * (OWED_MAX + ticks - OWED_FIRST_ACCEPT - 1) // 3
    return burst_first + held - LANE_LAG


def build_late_owed(case):
    g = case.f0 + 10
    prog = case.prog
    channels = list(range(50, 58))

    # One late event a time on each burst channel, 64 ticks apart. Their
    # LATE_CMD and LATE_TTL fill the fault queue in a known order and set
    # every channel, so the burst moves no pin.
    tick = 16 * g + 4
    prefill = channels * 2 + channels[:1]
    for i, ch in enumerate(prefill):
        late_emit(prog, tick, 200, "TTL", a=ch, b=1)
        queued = tick + 3
        case.expect_fault(G.FLT_LATE_CMD, 2, queued // 16, queued // 16 + 1)
        case.expect_fault(G.FLT_LATE_TTL, ch, queued // 16,
                          (queued + G.TTL_LEAD) // 16 + 1)
        if ch not in prefill[:i]:
            case.expect.append("ttl %d 1 %d %d" % (ch, queued,
                                                   queued + G.TTL_LEAD))
        tick += 64

    # The burst alternates a late release of an idle lane with a late TTL
    # event, so every pair posts three faults against one accepted a tick
    pairs = 2400
    burst = (tick + 400) // 16 * 16
    prog.wait_time(burst)
    prog.emit("DELAY", imm=-4000)
    prog.cursor -= 4000
    first = len(prog.code)
    for i in range(pairs):
        prog.emit("LANE_RELEASE", a=i % 8)
        prog.emit("TTL", a=channels[i % 8], b=1)
    after = len(prog.code)
    start = burst + 2

    # Each read must find the sequencer held back by the owed faults, but
    # not before it owes 248 faults of TTL commands. The range worked out
    # for a limit of 496 lies wholly above this one.
    for delta in (2400, 4800):
        at = start + delta
        hi = issued_bound(start, at, first)
        lo = issued_floor(start, at, first)
        assert lo < hi < first + delta and hi < after
        case.at_tick(at, "B %04x %08x %08x %08x" % (REG_SEQ_PC, 0x3FFF, lo,
                                                    hi))
        case.notes.append("SEQ_PC at tick %d in %d..%d" % (at, lo, hi))

    # Every burst fault is dropped by the full queue and only counted
    end = burst + 2 * 3 * pairs + 1000
    for index, count in ((0, pairs), (2, pairs)):
        case.expect.append("faults %d %d %d %d %d" % (
            G.FLT_LATE_CMD, index, count, burst // 16, end // 16 + 1))
    for ch in channels:
        case.expect.append("faults %d %d %d %d %d" % (
            G.FLT_LATE_TTL, ch, pairs // len(channels), burst // 16,
            end // 16 + 1))

    # Once every owed fault is accepted the sequencer runs on time again
    prog.wait_time(end)
    prog.emit("TTL", a=58, b=1)
    case.expect.append("ttl 58 1 %d %d" % (prog.cursor, prog.cursor))
    halted = prog.emit("HALT")
    late_cmds = len(prefill) + 2 * pairs
    late_ttls = len(prefill) + pairs
    faults = 2 * len(prefill) + 3 * pairs
    done = end + 200
    case.at_tick(done,
                 read(REG_LATE_COUNT, 0xFFFFFFFF, (late_ttls << 16) | late_cmds),
                 read(G.H["REG_FAULT_INFO"], 0x00FFFFFF,
                      (G.FAULT_DEPTH << 16) | (faults - G.FAULT_DEPTH)),
                 read(G.REG_STATUS, STATUS_RUNNING | STATUS_HALTED,
                      STATUS_HALTED),
                 read(REG_SEQ_PC, 0x3FFF, halted))
    return done // 16 + 20


# ============================================================================
# Two-pole line filter
# ============================================================================

def pole_pairs(rng, low, high, count=None):
    """Two poles per electrode, each drawn from [low, high)."""
    return [(float(rng.uniform(low, high)), float(rng.uniform(low, high)))
            for _ in range(count or G.N_ELEC)]


def coast(x0, x1, frames):
    """Constant velocity from x0 that stops dead on x1, so the last step
    of the trajectory still moves at full speed."""
    return G.Trajectory(x0, [[(x1 - x0) // frames, 0, 0, frames]], x1)


def planned_codes(case, frames):
    """Codes of every electrode from the generator's own waveforms, with
    the window and step clamps of section 4.5 and the abort ramp. Returns
    the waveforms and the first clamp of each electrode as
    {e: (frame, fault code)}. Codes are carried as the range that a
    waveform error of 0.02 codes allows, and a clamp that this range
    leaves open is refused, so the plan never depends on the arithmetic."""
    wave = case.waveforms(frames)
    first = {}
    for e in range(G.N_ELEC):
        lasts = {0}
        for f in range(frames):
            w = wave[f, e]
            if np.isnan(w):
                if case.abort_frame is not None and f >= case.abort_frame:
                    c = case.cal[e]
                    lasts = set(min(last + c["step"], c["safe"])
                                if last < c["safe"] else
                                max(last - c["step"], c["safe"])
                                for last in lasts)
                continue
            c = cal_of(case, f, e)
            codes = set()
            flags = set()
            for shift in (-0.02, 0.02):
                r = int(np.floor(w + shift + 0.5))
                c1 = min(max(r, c["min"]), c["max"])
                for last in lasts:
                    c2 = min(max(c1, last - c["step"]), last + c["step"])
                    codes.add(c2)
                    flags.add(1 if c1 != r else (2 if c2 != c1 else 0))
            if len(flags) > 1:
                raise ValueError("clamp of electrode %d in frame %d is on "
                                 "an edge (%f)" % (e, f, w))
            flag = flags.pop()
            if flag and e not in first:
                first[e] = (f, G.FLT_WINDOW_CLAMP if flag == 1
                            else G.FLT_STEP_CLAMP)
            lasts = codes
    return wave, first


def cal_of(case, f, e):
    """Calibration record that electrode e plays in frame f."""
    for st in case.starts:
        d = case.start_desc(st)
        end = st["frame"] + st["steps"] + G.SETTLE_FRAMES
        if st["frame"] <= f <= end and e in d["shape"].elecs:
            return (st.get("cal") or case.cal)[e]
    return case.cal[e]


def line_swing(case):
    """Largest change of the planned voltage from one frame to the next.
    The line filter bound holds up to 850 codes."""
    line = case.line
    both = ~np.isnan(line[1:]) & ~np.isnan(line[:-1])
    swing = np.abs(line[1:] - line[:-1])[both].max() if both.any() else 0.0
    if swing > 850:
        raise ValueError("planned voltage moves %.0f codes in a frame" %
                         swing)
    return swing


def expect_clamps(case, first):
    """One clamp fault per electrode, each as a group of one because the
    clamp faults of a frame leave in no specified order."""
    for e, (f, code) in sorted(first.items()):
        case.expect.append("faults %d %d 1 %d %d" % (code, e, f, f + 4))


def two_pole_cal(case):
    """Two-pole calibration drawn from a stream of its own, so the case
    builder draws the same primitives as its single-pole case of the same
    seed."""
    return G.make_cal(np.random.default_rng([case.seed, 2]), poles=2)


def build_accuracy_two_pole(case):
    case.cal = two_pole_cal(case)
    return G.build_accuracy(case)


def build_throughput_two_pole(case):
    case.cal = two_pole_cal(case)
    return G.build_throughput(case)


def build_settle_two_pole(case):
    g = case.f0 + 10
    x = G.elec_x
    rng = case.rng
    case.keys["line_check"] = 1

    # Poles near 0.5 give f2 close to one, and every seventh electrode has
    # a double pole at exactly 0.5 (taps 4, -4 and 1)
    pairs = pole_pairs(rng, 0.42, 0.5)
    for e in range(0, G.N_ELEC, 7):
        pairs[e] = (0.5, 0.5)
    case.cal = G.make_cal(rng, poles=2, pole_list=pairs)

    # Lane 0 rests, then coasts to a dead stop twice. The second stop is
    # followed by a start stamped for the sample point that ends the first
    # settle frame, which can only act a frame later and counts as late.
    lane0 = G.span_shape(case, "lane0", 24, 47, 24, 47)
    r0 = G.prim(case, lane0, "linear", G.hold(x(28)))
    c0 = G.prim(case, lane0, "linear", coast(x(28), x(43), 45))
    c1 = G.prim(case, lane0, "linear", coast(x(43), x(31), 40))
    c2 = G.prim(case, lane0, "linear", coast(x(31), x(38), 30))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    move = g + 10
    rest = case.lane_cmd(0, "LANE_START", 16 * move, desc=c0, start=move)
    again = rest + 40
    free = case.lane_cmd(0, "LANE_START", 16 * again, desc=c1, start=again)
    first_settle_end = free - 1
    done = case.lane_cmd(0, "LANE_START", 16 * first_settle_end, desc=c2,
                         start=free)

    # Lane 2 rests on the whole window, splits off 108-119 to lane 3 on a
    # coast that stops dead, and merges it back on another one. The split
    # evaluates the partner's part in both settle frames before the hand
    # over, and both parts then hold their codes.
    split = G.span_shape(case, "split", 96, 119, 96, 119)
    part_end = x(113)
    r2 = G.prim(case, split, "linear", G.hold(x(110)))
    sp = G.prim(case, split, "split", coast(x(110), x(101), 40),
                part=(108, 119, part_end))
    mg = G.prim(case, split, "merge", coast(x(101), x(108), 35))
    case.lane_cmd(2, "LANE_START", 16 * (g + 2), desc=r2, start=g + 2)
    handover = case.lane_cmd(2, "SPLIT", 16 * (g + 20), desc=sp, partner=3,
                             start=g + 20)
    case.sets.append((3, handover, part_end))
    merge = handover + 40
    done = max(done, case.lane_cmd(2, "MERGE", 16 * merge, desc=mg,
                                   partner=3, start=merge))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_pos.update({3: part_end})
    case.end_state.update({0: G.LANE_HOLD, 2: G.LANE_HOLD, 3: G.LANE_IDLE})
    case.notes.append("lane 0 rests from frame %d, split hands over at "
                      "frame %d" % (rest, handover))
    frames = done + 45
    _, first = planned_codes(case, frames)
    if first:
        raise ValueError("unplanned clamps %s" % first)
    case.notes.append("planned voltage moves up to %.0f codes a frame" %
                      line_swing(case))
    return frames


def rounding_pairs(rng, count):
    """Pole pairs whose taps, each rounded on its own, would not sum to
    one, so the stored f1 differs from its own rounded value."""
    one = G.FIR_ONE
    out = []
    while len(out) < count:
        p1 = float(rng.uniform(0.15, 0.45))
        p2 = float(rng.uniform(0.1, 0.35))
        f0 = one / ((1 - p1) * (1 - p2))
        alone = round(f0) + round(-(p1 + p2) * f0) + round(p1 * p2 * f0)
        if alone != one:
            out.append((p1, p2))
    return out


class FullScale:
    """Electrode values that climb from near zero to about 29,000 to
    29,600 codes of one sign along a long grid, with a small ripple. The
    climb is slow enough for the swing bound and for the step limit, so a
    lane reaches full scale without a clamp."""

    def __init__(self, rng, x_lo_um, span_um, sign):
        self.x_lo_um = x_lo_um
        self.span_um = span_um
        self.top = sign * rng.uniform(29000.0, 29600.0, G.N_ELEC)
        self.ripple = rng.uniform(40.0, 100.0, G.N_ELEC)
        self.phase = rng.uniform(0.0, 2 * np.pi, G.N_ELEC)

    def volts(self, x_um, elecs):
        x = np.asarray(x_um, dtype=float)[:, None]
        e = np.asarray(elecs)
        t = np.clip((x - self.x_lo_um) / self.span_um, 0.0, 1.0)
        rise = t * t * (3 - 2 * t)
        wave = np.sin(2 * np.pi * x / 900.0 + self.phase[e])
        return self.top[e] * rise + self.ripple[e] * wave


def build_full_scale_rest(case):
    g = case.f0 + 10
    rng = case.rng
    case.keys["line_check"] = 1
    pairs = pole_pairs(rng, 0.0, 0.5)
    lanes = ((0, 0, 23, 1), (1, 48, 71, -1), (2, 96, 119, 1),
             (3, 144, 167, -1))
    driven = [e for _, lo, hi, _ in lanes for e in range(lo, hi + 1)]
    for e, pair in zip(driven, rounding_pairs(rng, len(driven))):
        pairs[e] = pair
    case.cal = G.make_cal(rng, poles=2, pole_list=pairs)

    # Each lane climbs a 14 mm grid to full scale, rests there, coasts
    # back 1 mm to a dead stop and rests again. Gains are close to one and
    # offsets of 200 to 600 codes take the resting codes to about 30,000.
    span_um = 14000.0
    saved = case.sol
    done = g
    for lane, lo, hi, sign in lanes:
        x_lo_um = G.elec_um(lo) - 3000.0
        case.sol = FullScale(rng, x_lo_um, span_um, sign)
        shp = G.line_shape(case, "lane%d" % lane, lo, hi, 200.0, x_lo_um,
                           span_um)
        case.sol = saved
        for e in range(lo, hi + 1):
            case.cal[e].update(
                gain=int(round(rng.uniform(0.975, 1.0) * 32768)),
                offset=int(sign * rng.integers(200, 601)))
        low = G.from_um(x_lo_um + 300.0)
        high = G.from_um(x_lo_um + span_um - 200.0)
        near = G.from_um(x_lo_um + span_um - 1200.0)
        r = G.prim(case, shp, "linear", G.hold(low))
        m = G.prim(case, shp, "linear", G.glide(low, high, 320))
        b = G.prim(case, shp, "linear", coast(high, near, 40))
        free = case.lane_cmd(lane, "LANE_START", 16 * (g + lane), desc=r,
                             start=g + lane)
        start = free + 40
        free = case.lane_cmd(lane, "LANE_START", 16 * start, desc=m,
                             start=start)
        start = free + 60
        done = max(done, case.lane_cmd(lane, "LANE_START", 16 * start,
                                       desc=b, start=start))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane, _, _, _ in lanes})
    frames = done + 60
    wave, first = planned_codes(case, frames)
    if first:
        raise ValueError("unplanned clamps %s" % first)
    top = np.nanmax(np.abs(wave))
    if not 29000 < top < 32000:
        raise ValueError("codes reach %.0f, not near full scale" % top)
    case.notes.append("codes up to %.0f, planned voltage moves up to %.0f "
                      "codes a frame" % (top, line_swing(case)))
    return frames


def window_limit(values, after):
    """Window maximum that the codes cross in a frame at or after `after`
    with a clear margin, and stay under before it. Returns (limit, frame)
    or None."""
    below = -np.inf
    for f, v in values:
        if f >= after and v - below >= 8 and v > -30000:
            return int(np.floor((below + v) / 2)), f
        below = max(below, v)
    return None


def step_limit(values, after):
    """Step limit that the codes of an electrode resting near zero first
    exceed in a frame at or after `after`, with a clear margin."""
    largest = 0.0
    last = 0.0
    for f, v in values:
        jump = abs(v - last)
        if f >= after and jump - largest >= 8 and jump >= 16:
            return int(np.floor((largest + jump) / 2)), f
        largest = max(largest, jump)
        last = v
    return None


def build_clamp_two_pole(case):
    g = case.f0 + 10
    x = G.elec_x
    rng = case.rng
    prog = case.prog
    case.cal = G.make_cal(rng, poles=2, pole_list=pole_pairs(rng, 0.4, 0.5))
    lane0 = G.span_shape(case, "lane0", 24, 47, 24, 47)
    lane1 = G.span_shape(case, "lane1", 72, 95, 72, 95)
    r0 = G.prim(case, lane0, "linear", G.hold(x(27)))
    c0 = G.prim(case, lane0, "linear", coast(x(27), x(41), 45))
    c0b = G.prim(case, lane0, "linear", coast(x(41), x(30), 60))
    r1 = G.prim(case, lane1, "linear", G.hold(x(76)))
    c1 = G.prim(case, lane1, "linear", coast(x(76), x(92), 80))
    n0 = G.prim(case, lane0, "linear", coast(x(33), x(44), 40))
    n1 = G.prim(case, lane1, "linear", G.glide(x(90), x(78), 50))

    # Lane 0 clamps in its first coast. Lanes 0 and 1 are both in the
    # middle of a coast when CTRL.ABORT lands.
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.lane_cmd(1, "LANE_START", 16 * (g + 1), desc=r1, start=g + 1)
    move = g + 10
    free = case.lane_cmd(0, "LANE_START", 16 * move, desc=c0, start=move)
    back = free + 5
    case.lane_cmd(0, "LANE_START", 16 * back, desc=c0b, start=back)
    m1 = back - 20
    case.lane_cmd(1, "LANE_START", 16 * m1, desc=c1, start=m1)
    abort = back + 30
    assert abort < m1 + 80
    case.emit_issued()
    prog.emit("HALT")
    case.abort_frame = abort
    case.aborted = 0

    # Clamp limits from the planned waveform of the first coast. Window
    # limits go on even electrodes, step limits on odd ones, whose offsets
    # put their resting code near zero first.
    frames = abort + 20
    wave = case.waveforms(frames)
    end0 = move + G.steps_of(case, c0)
    window = []
    step = []
    for e in range(24, 48):
        values = [(f, wave[f, e]) for f in range(g, end0)
                  if not np.isnan(wave[f, e])]
        if e % 2 == 0 and len(window) < 5:
            found = window_limit(values, move + 1)
            if found:
                case.cal[e]["max"] = found[0]
                window.append(e)
        elif e % 2 == 1 and len(step) < 5:
            rest = values[0][1]
            shift = -int(round(rest))
            shifted = [(f, v + shift) for f, v in values]
            found = step_limit(shifted, move + 1)
            if found and -32768 <= case.cal[e]["offset"] + shift < 32768:
                case.cal[e]["offset"] += shift
                case.cal[e]["step"] = found[0]
                step.append(e)
    if len(window) < 3 or len(step) < 3:
        raise ValueError("too few clamping electrodes %s %s" %
                         (window, step))

    # The ramp takes the step limits too, so the clear waits for the
    # slowest electrode to reach its safe code
    wave = case.waveforms(frames)
    ramp = 0
    for e in range(G.N_ELEC):
        top = np.nanmax(np.abs(wave[:abort, e])) \
            if not np.isnan(wave[:abort, e]).all() else 0.0
        ramp = max(ramp, -(-(int(top) + 2 + abs(case.cal[e]["safe"])) //
                           case.cal[e]["step"]))
    done = abort + ramp + 2

    # After the clear both lanes start again on electrodes whose history
    # the abort emptied
    restart = done + 20
    part2 = len(prog.code)
    prog.wait_time(16 * restart)
    prog.emit("DELAY", imm=16 * (restart + 10) - prog.cursor)
    prog.emit("LANE_START", a=0, b=n0)
    prog.emit("LANE_START", a=1, b=n1)
    prog.emit("HALT")
    end = restart + 10
    for lane, desc in ((0, n0), (1, n1)):
        end = max(end, case.lane_cmd(lane, "LANE_START", 16 * (restart + 10),
                                     issue=16 * restart, desc=desc,
                                     start=restart + 10))
        case.actions.pop()
    case.at_tick(16 * abort - 12, write(G.REG_CTRL, G.CTRL_ABORT))
    case.at_tick(16 * (done + 5) + 2,
                 read(G.REG_STATUS, 0x0C, 0x0C),
                 read(lane_state(0), 0xF, LANE_ABORT),
                 read(lane_state(1), 0xF, LANE_ABORT),
                 write(G.REG_CTRL, G.CTRL_ABORT_CLEAR),
                 write(G.REG_SEQ_START, part2),
                 write(G.REG_CTRL, G.CTRL_RUN))
    frames = end + 30
    _, first = planned_codes(case, frames)
    planned = set(window) | set(step)
    if set(first) != planned:
        raise ValueError("clamps on %s, planned %s" % (sorted(first),
                                                       sorted(planned)))
    for e in window:
        if first[e][1] != G.FLT_WINDOW_CLAMP:
            raise ValueError("electrode %d clamps by step" % e)
    for e in step:
        if first[e][1] != G.FLT_STEP_CLAMP:
            raise ValueError("electrode %d clamps by window" % e)
    expect_clamps(case, first)
    case.at_tick(16 * (abort - 3) + 2, *[
        read(G.REG_CLAMP_STICKY + 4 * word, 0xFFFFFFFF,
             sum(1 << (e - 32 * word) for e in planned
                 if 32 * word <= e < 32 * word + 32))
        for word in range(G.N_ELEC // 32)])
    case.end_state.update({0: G.LANE_HOLD, 1: G.LANE_HOLD})
    case.notes.append("window clamps %s, step clamps %s, abort at frame %d, "
                      "ramp of %d frames" % (window, step, abort, ramp))
    return frames


def build_swap_poles(case):
    g = case.f0 + 10
    x = G.elec_x
    rng = case.rng
    span = G.span_shape

    # Three calibrations with their own poles, gains and offsets. A is in
    # bank 0 and P in bank 1, and P is 0 when the program runs. C is
    # loaded into bank 1 later.
    cal_a = G.make_cal(rng, poles=2, pole_list=pole_pairs(rng, 0.3, 0.5))
    cal_p = G.make_cal(rng, poles=2, pole_list=pole_pairs(rng, 0.05, 0.3))
    cal_c = G.make_cal(rng, poles=2, pole_list=pole_pairs(rng, 0.4, 0.5))
    case.cal = cal_a
    case.bank_sets = [dict(bank=1, cal=cal_p, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    lane0 = span(case, "lane0", 24, 47, 24, 47)
    lane2 = span(case, "lane2", 96, 119, 96, 119)
    lane4 = span(case, "lane4", 144, 167, 144, 167)
    r0 = G.prim(case, lane0, "linear", G.hold(x(28)))
    m0 = G.prim(case, lane0, "linear", coast(x(28), x(44), 50))
    r2 = G.prim(case, lane2, "linear", G.hold(x(100)))
    m2 = G.prim(case, lane2, "linear", coast(x(100), x(114), 40))
    b2 = G.prim(case, lane2, "linear", coast(x(114), x(104), 40))
    m4 = G.prim(case, lane4, "linear", coast(x(150), x(162), 40))

    # Lane 0 latches bank 0 and is still moving when the first swap makes
    # bank 1 playing
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g, cal=cal_a)
    move = g + 10
    case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move,
                  cal=cal_a)
    swap1 = move + 20
    case.at_tick(16 * swap1 + 2, push_swap())
    case.at_tick(16 * (swap1 + 5) + 2, read_bank(1))

    # Lane 2 latches bank 1 after it. The second swap is applied at the
    # sample point between lane 2's two settle frames, so lane 2 computes
    # its last settle frame from bank 1 while bank 0 plays.
    case.lane_cmd(2, "LANE_START", 16 * (swap1 + 10), issue=16 * (swap1 + 2),
                  desc=r2, start=swap1 + 10, cal=cal_p)
    go2 = swap1 + 20
    free2 = case.lane_cmd(2, "LANE_START", 16 * go2, desc=m2, start=go2,
                          cal=cal_p)
    last_settle = free2 - 1
    swap2 = last_settle
    if move + G.steps_of(case, m0) + G.AFTER_STEPS > swap2:
        raise ValueError("lane 0 still references bank 0 at the swap")

    # A load of C into bank 1 behind the swap waits for lane 2's reference
    # and reads nothing before the tick after the sample point that
    # follows its end. The third swap then makes C playing.
    hold = 16 * (last_settle + 2) + 1
    case.at_tick(16 * (swap2 - 1) + 2, push_swap(),
                 dict(table=G.TBL_CAL, bank=1, first=0,
                      data=G.cal_words(cal_c), hold=hold),
                 push_swap())
    case.at_tick(16 * (swap2 + 4) + 2, read_bank(0))
    words = len(G.cal_words(cal_c))
    ready = (hold + 12 * 4 + 3 * words + 15) // 16 + 2
    case.at_tick(16 * ready + 2, read_bank(1))

    # Lane 2 coasts back and lane 4 starts, both on C. Both leave the
    # sequencer after the read that shows C playing, because a lane that
    # takes its command while the load may still run could latch bank 0.
    later = ready + -(-G.LEAD_TICKS // 16) + 1
    done = case.lane_cmd(2, "LANE_START", 16 * later, desc=b2, start=later,
                         cal=cal_c)
    done = max(done, case.lane_cmd(4, "LANE_START", 16 * (later + 3),
                                   desc=m4, start=later + 3, cal=cal_c))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD, 2: G.LANE_HOLD, 4: G.LANE_HOLD})
    case.notes.append("swaps at frames %d and %d, lane 2 settles in frames "
                      "%d and %d" % (swap1 + 1, swap2, swap2 - 1, swap2))
    frames = done + 20
    _, first = planned_codes(case, frames)
    if first:
        raise ValueError("unplanned clamps %s" % first)
    return frames


# ============================================================================
# Registration
# ============================================================================

CASES = {
    "seq_faults": build_seq_faults,
    "ttl_late": build_ttl_late,
    "readout_timeout": build_readout_timeout,
    "arm_undecided": build_arm_undecided,
    "arm_dark_approach": build_arm_dark_approach,
    "acquire_timeout": build_acquire_timeout,
    "outside_grid": build_outside_grid,
    "endpoint_miss": build_endpoint_miss,
    "lane_queue": build_lane_queue,
    "loop_zero": build_loop_zero,
    "halt_blocked": build_halt_blocked,
    "arm_lost": build_arm_lost,
    "arm_lost_back": build_arm_lost_back,
    "arm_lost_wait": build_arm_lost_wait,
    "acquire_pair": build_acquire_pair,
    "tick_wrap": build_tick_wrap,
    "stage_edge": build_stage_edge,
    "swap_after_load": build_swap_after_load,
    "swap_same_frame": build_swap_same_frame,
    "swap_tick_after": build_swap_tick_after,
    "clamp_again": build_clamp_again,
    "clamp_wait": build_clamp_wait,
    "cmd_buffers": build_cmd_buffers,
    "halt_buffers": build_halt_buffers,
    "wait_lost": build_wait_lost,
    "run_renumber": build_run_renumber,
    "lanes8_lead": build_lanes8_lead,
    "lanes8_late": build_lanes8_late,
    "abort_swap": build_abort_swap,
    "abort_load": build_abort_load,
    "abort_load_coef": build_abort_load_coef,
    "arm_drop_swap": build_arm_drop_swap,
    "branch_strobe": build_branch_strobe,
    "tick_load_edge": build_tick_load_edge,
    "arm_lost_many": build_arm_lost_many,
    "window_drops": build_window_drops,
    "gate_blind": build_gate_blind,
    "early_close": build_early_close,
    "cut_short": build_cut_short,
    "abort_clear_early": build_abort_clear_early,
    "run_load": build_run_load,
    "late_owed": build_late_owed,
    "refuse_reserved": build_refuse_reserved,
    "refuse_restage": build_refuse_restage,
    "refuse_boundary": build_refuse_boundary,
    "split_refuse_hold": build_split_refuse_hold,
    "load_wait": build_load_wait,
    "settle_two_pole": build_settle_two_pole,
    "full_scale_rest": build_full_scale_rest,
    "clamp_two_pole": build_clamp_two_pole,
    "swap_poles": build_swap_poles,
}

# Cases built like the random ones, from a later first frame
RANDOM_CASES = {
    "accuracy_two_pole": build_accuracy_two_pole,
    "throughput_two_pole": build_throughput_two_pole,
}
