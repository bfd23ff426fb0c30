# ============================================================================
# bcy_cases_faults.py : readout and clamp faults under arbiter load
# ============================================================================

# The generator module, set by bcy_gen.py when it loads the cases
G = None

ZONE_GATE_DELAY = 0x2c
ABORT_ON_TIMEOUT = 1 << 16

# Frames from one round's first windows to the next round's
ROUND_FRAMES = 32

# Gate delays of a round's windows in the 32-channel rounds. The first
# window of a channel posts in phase 15 of its frame's fourth frame after,
# the second opens two frames later on a lowered delay, is blind and posts
# two ticks after the first.
FIRST_DELAY = 30
SECOND_DELAY = 0


def write(addr, data):
    return "W %04x %08x" % (addr, data)


def read(addr, mask, value):
    return "R %04x %08x %08x" % (addr, mask, value)


def write_at(tick, addr, data):
    return "X %d %04x %08x" % (tick, addr, data)


def zone_reg(ch, offset):
    return G.REG_ZONE_BASE + 64 * ch + offset


def result_tick(frame, gate_delay):
    """Tick in which the result after the interval of frame is posted."""
    return 16 * frame + G.END_TICK + gate_delay + 3


# ============================================================================
# Shared set-up
# ============================================================================

class Flood:
    """A lane resting at 7 um and every channel gating on a zone that ends
    at 0 um, so no gate opens and every window ends TIMEOUT."""

    def __init__(self, case, gate_delay, lane=True):
        self.case = case
        self.numbers = [0] * G.N_DET
        self.timeouts = [0] * G.N_DET
        self.results = 0
        g = case.f0 + 10
        if lane:
            shp = G.span_shape(case, "rest0", 84, 107, 84, 107)
            rest = G.prim(case, shp, "linear", G.hold(G.from_um(7.0)))
            case.lane_cmd(0, "LANE_START", 16 * g, desc=rest, start=g)
            case.emit_issued()

        # Without the lane a zone speed limit of zero keeps the gate shut
        for ch in range(G.N_DET):
            case.zones[ch] = G.zone(0, G.elec_x(0), 0, 1 << 40 if lane else 0,
                                    gate_delay=gate_delay)
        self.start = g + 10

    def window(self, ch, frame, gate_delay):
        """Plans a one-frame window and returns its post tick."""
        self.numbers[ch] += 1
        result, _ = self.case.window(ch, self.numbers[ch], frame, 1,
                                     gate_delay=gate_delay)
        assert result == G.RES_TIMEOUT
        self.timeouts[ch] += 1
        self.results += 1
        return result_tick(frame, gate_delay)

    def issue(self, tick, stamps):
        """Issues windows from tick, each (channel, stamp) in order."""
        prog = self.case.prog
        prog.wait_time(tick)
        for ch, stamp in stamps:
            if stamp != prog.cursor:
                prog.emit("DELAY", imm=stamp - prog.cursor)
                prog.cursor = stamp
            prog.emit("WINDOW", a=ch, imm=1)

    def prefill(self, frame, gate_delay):
        """One lone window on every channel, two frames apart. Their 32
        faults fill the fault queue in a known order, so every fault of the
        flood is dropped and counted. Returns the first free frame."""
        stamps = []
        for ch in range(G.N_DET):
            f = frame + 2 * ch
            post = self.window(ch, f, gate_delay)
            self.case.expect_fault(G.FLT_READOUT_TIMEOUT, ch, post // 16,
                                   (post + 2) // 16)
            stamps.append((ch, 16 * f))
        self.issue(16 * frame - 100, stamps)
        last = frame + 2 * (G.N_DET - 1)
        self.case.at_tick(result_tick(last + 1, gate_delay) + 2, "Q")
        return last + 24

    def counts(self, first, last):
        for ch in range(G.N_DET):
            flood = self.timeouts[ch] - 1
            if flood:
                self.case.expect.append("faults %d %d %d %d %d" % (
                    G.FLT_READOUT_TIMEOUT, ch, flood, first, last))

    def fault_info(self, extra):
        """FAULT_INFO once every fault of the flood has been accepted."""
        total = sum(self.timeouts) + extra
        return read(G.H["REG_FAULT_INFO"], 0x00FFFFFF,
                    (G.FAULT_DEPTH << 16) | (total - G.FAULT_DEPTH))


# ============================================================================
# 32 channels alone
# ============================================================================

def round_channels(r):
    idle = [(4 * r + i) % G.N_DET for i in range(4)]
    second = [(4 * r + 4 + i) % G.N_DET for i in range(4)]
    first = [ch for ch in range(G.N_DET) if ch not in idle]
    return first, second


def flood_round(flood, r, frame, third=True):
    """Windows on 28 channels in frame, and on 4 of them again two frames
    later on a lowered gate delay, so 32 faults are posted within three
    ticks and the readout source needs 32 ticks to pass them on. At least
    two of the 4 channels then owe two faults, whatever order the source
    takes them in. With third, each of the 4 gets a third window stamped
    after that, which waits in the window buffer for a place."""
    case = flood.case
    first, second = round_channels(r)
    stamps = [(ch, 16 * frame) for ch in first]
    posts = [flood.window(ch, frame, FIRST_DELAY) for ch in first]
    assert 16 * (frame + 5) < min(posts)
    if second:
        stamps += [(ch, 16 * (frame + 2)) for ch in second]
        posts += [flood.window(ch, frame + 2, SECOND_DELAY) for ch in second]
    assert max(posts) - min(posts) <= 2
    busy_end = min(posts) + len(posts) - 1
    later = frame + 9
    assert busy_end < 16 * later
    if third:
        stamps += [(ch, 16 * later) for ch in second]
        for ch in second:
            flood.window(ch, later, FIRST_DELAY)
    flood.issue(16 * (frame - 10), stamps)

    # The second windows latch the lowered delay, and the third ones the
    # first delay again
    if second:
        case.at_tick(16 * (frame - 6) + 2,
                     *[write(zone_reg(ch, ZONE_GATE_DELAY), SECOND_DELAY)
                       for ch in second])
        case.at_tick(16 * frame - 8, write_at(16 * frame + 5, G.REG_CTRL,
                                              G.CTRL_COMMIT))
        case.at_tick(16 * (frame + 3) + 2,
                     *[write(zone_reg(ch, ZONE_GATE_DELAY), FIRST_DELAY)
                       for ch in second],
                     write(G.REG_CTRL, G.CTRL_COMMIT))
    case.at_tick(16 * (frame + 6) + 8, "Q")
    case.at_tick(16 * (frame + 20) + 2, "Q")
    return frame + ROUND_FRAMES


def build_readout_flood(case):
    flood = Flood(case, FIRST_DELAY)
    frame = flood.prefill(flood.start, FIRST_DELAY)
    first = frame
    for r in range(20):
        frame = flood_round(flood, r, frame)
    end = frame
    case.at_tick(16 * end + 2, flood.fault_info(0))
    flood.counts(first, end)
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return end + 10


def build_readout_flood_abort(case):
    """Two rounds, then READOUT_TIMEOUT enabled to abort. The first fault
    of the third round starts the abort while the other 27 still wait in
    the readout source, and a window open on an idle channel ends
    ABORTED."""
    flood = Flood(case, FIRST_DELAY)
    frame = flood.prefill(flood.start, FIRST_DELAY)
    first = frame
    for r in range(2):
        frame = flood_round(flood, r, frame)

    case.at_tick(16 * (frame - 8) + 2,
                 write(G.REG_ABORT_ENABLE, ABORT_ON_TIMEOUT),
                 write(G.REG_CTRL, G.CTRL_COMMIT))
    r = 2
    channels, _ = round_channels(r)
    idle = [ch for ch in range(G.N_DET) if ch not in channels][0]
    flood.numbers[idle] += 1
    flood.results += 1
    posts = [flood.window(ch, frame, FIRST_DELAY) for ch in channels]
    abort = min(posts) // 16 + 1
    assert min(posts) % 16 == 15
    case.expect.append("result %d %d %d %d" % (
        idle, flood.numbers[idle], G.RES_ABORTED, 16 * abort))
    case.prog.wait_time(16 * (frame - 10))
    case.prog.emit("DELAY", imm=16 * (frame - 4) - case.prog.cursor)
    case.prog.cursor = 16 * (frame - 4)
    case.prog.emit("WINDOW", a=idle, imm=40)
    case.prog.emit("DELAY", imm=64)
    case.prog.cursor += 64
    for ch in channels:
        case.prog.emit("WINDOW", a=ch, imm=1)
    case.prog.emit("HALT")

    case.abort_frame = abort
    case.aborted = 0
    status_abort = G.H["STATUS_ABORT_MASK"]
    case.at_tick(16 * (abort + 2) + 2,
                 read(G.REG_STATUS, status_abort, status_abort),
                 "Q")
    case.at_tick(16 * (abort + 20) + 2,
                 write(G.REG_CTRL, G.CTRL_ABORT_CLEAR))
    end = abort + 30
    case.at_tick(16 * end + 2,
                 read(G.REG_STATUS, status_abort, 0),
                 flood.fault_info(0))
    flood.counts(first, end)
    case.end_state.update({0: G.LANE_IDLE})
    return end + 10


# ============================================================================
# 16 channels beside a stream of late TTL commands
# ============================================================================

LATE_TTL_CHANNELS = 20
CLAMP_TTL_CHANNELS = 48
CLAMP_TTL_DELAY = 400
LATE_EVENTS = 4
LATE_BACK = 64
TTL_DELAY = 220


def late_round(flood, r, frame):
    """Windows on 16 channels in frame and frame + 1, with 80 TTL commands
    stamped 64 ticks behind the cursor leaving one a tick around the posts.
    The sequencer then offers LATE_CMD in every tick, so the readout source
    is passed at most every other tick and at least 7 channels owe two
    faults when the second windows post. A third window on each channel
    waits for a place."""
    case = flood.case
    prog = case.prog
    channels = list(range(16))
    posts = []
    for ch in channels:
        posts.append(flood.window(ch, frame, 0))
    for ch in channels:
        posts.append(flood.window(ch, frame + 1, 0))
    later = frame + 16
    for ch in channels:
        flood.window(ch, later, 0)
    first_post = min(posts)

    stamps = [(ch, 16 * frame) for ch in channels]
    stamps += [(ch, 16 * (frame + 1)) for ch in channels]
    flood.issue(16 * (frame - 10), stamps)

    # The burst starts 16 ticks before the first posts and outlasts the
    # readout's 64 ticks
    burst = first_post - 16
    prog.wait_time(burst)
    prog.emit("DELAY", imm=-LATE_BACK)
    prog.cursor -= LATE_BACK
    level = (r + 1) % 2
    for i in range(LATE_EVENTS):
        for ch in range(LATE_TTL_CHANNELS):
            prog.emit("TTL", a=32 + ch, b=level)
    due = prog.cursor + TTL_DELAY
    assert due > burst + LATE_EVENTS * LATE_TTL_CHANNELS + 8
    for ch in range(LATE_TTL_CHANNELS):
        case.expect.append("ttl %d %d %d %d" % (32 + ch, level, due, due))
    prog.emit("DELAY", imm=16 * later - prog.cursor)
    prog.cursor = 16 * later
    for ch in channels:
        prog.emit("WINDOW", a=ch, imm=1)
    case.at_tick(16 * (frame + 6) + 8, "Q")
    case.at_tick(16 * (later + 6) + 2, "Q")
    return frame + ROUND_FRAMES


def build_readout_flood_late(case):
    flood = Flood(case, 0)
    for ch in range(LATE_TTL_CHANNELS):
        case.ttl_delay[32 + ch] = TTL_DELAY
    frame = flood.prefill(flood.start, 0)
    first = frame
    rounds = 20
    for r in range(rounds):
        frame = late_round(flood, r, frame)
    end = frame
    late = rounds * LATE_EVENTS * LATE_TTL_CHANNELS
    case.at_tick(16 * end + 2, flood.fault_info(late))
    case.expect.append("faults %d %d %d %d %d" % (
        G.FLT_LATE_CMD, 2, late, first, end))
    flood.counts(first, end)
    case.prog.emit("HALT")
    case.end_state.update({0: G.LANE_HOLD})
    return end + 10


# ============================================================================
# CTRL.CLAMP_CLEAR while clamp faults wait behind late commands
# ============================================================================

def clamp_clear_case(case, phase):
    """Eight lanes clamp all 192 electrodes in every frame of two plays.
    Late TTL commands keep the sequencer offering LATE_CMD, so the
    post-processing source is passed at most every other tick and most of
    the first play's faults still wait when CTRL.CLAMP_CLEAR is performed
    in the given phase of the third frame after the play. The testbench
    reads the bits back before the second play and counts the cleared ones,
    each of which posts one more fault."""
    flood = Flood(case, 0, lane=False)
    for ch in range(CLAMP_TTL_CHANNELS):
        case.ttl_delay[16 + ch] = CLAMP_TTL_DELAY
    frame = flood.prefill(flood.start, 0)

    first = frame
    for e in range(G.N_ELEC):
        case.cal[e].update(f0=32768, f1=0, gain=0,
                           offset=300 if e % 2 else -300, min=0, max=0,
                           step=4095)
    for lane in range(G.N_LANES):
        lo = 24 * lane
        shp = G.span_shape(case, "clamp%d" % lane, lo, lo + 23, lo, lo + 23)
        rest = G.prim(case, shp, "linear", G.hold(G.elec_x(lo + 11)))
        plays = case.lane_cmd(lane, "LANE_START", 16 * first, desc=rest,
                              start=first) - first
    case.emit_issued()

    # The last frame of the play is post-processed up to tick 16F + 45, so
    # the clear comes a frame after that to keep it clear of every clamp.
    # The stream runs from two frames before the first clamps until after
    # the clear, one late command a tick.
    clear = 16 * (first + plays + 2) + phase
    again = first + 20
    prog = case.prog
    start = 16 * (first - 2)
    events = LATE_EVENTS * CLAMP_TTL_CHANNELS
    assert start + events > clear + 16
    prog.wait_time(start)
    prog.emit("DELAY", imm=-LATE_BACK)
    prog.cursor -= LATE_BACK
    for _ in range(LATE_EVENTS):
        for ch in range(CLAMP_TTL_CHANNELS):
            prog.emit("TTL", a=16 + ch, b=1)
    due = prog.cursor + CLAMP_TTL_DELAY
    assert due > start + events + 8
    for ch in range(CLAMP_TTL_CHANNELS):
        case.expect.append("ttl %d 1 %d %d" % (16 + ch, due, due))

    case.expect.append("faults %d 2 %d %d %d" % (G.FLT_LATE_CMD, events,
                                                 start // 16, again))
    for e in range(G.N_ELEC):
        case.expect.append("faults %d %d 1 %d %d" % (G.FLT_WINDOW_CLAMP, e,
                                                     first, again))

    # The second play is issued behind the stream
    for lane in range(G.N_LANES):
        rest = [d for d in range(len(case.descs))
                if case.descs[d]["shape"].name == "clamp%d" % lane][0]
        case.lane_cmd(lane, "LANE_START", 16 * again,
                      issue=start + events + 20, desc=rest, start=again)
    case.emit_issued()

    # One fault a tick at most could leave from the fan-out of the first
    # clamping frame, and the late commands take every other tick of it.
    # Two ticks of slack allow for a tick in which the sequencer has no
    # fault on offer.
    case.at_tick(clear - 12, write_at(clear, G.REG_CTRL, G.CTRL_CLAMP_CLEAR))
    case.keys["clamp_watch"] = clear + 4
    case.keys["clamp_watch_end"] = 16 * again
    case.keys["clamp_left_max"] = (clear - (16 * first + 1)) // 2 + 2
    assert case.keys["clamp_left_max"] < G.N_ELEC // 2

    end = again + plays + 40
    case.at_tick(16 * end + 2,
                 read(G.REG_CLAMP_COUNT, 0xFFFF, 2 * plays * G.N_ELEC),
                 *[read(G.REG_CLAMP_STICKY + 4 * i, 0xFFFFFFFF, 0xFFFFFFFF)
                   for i in range(G.N_ELEC // 32)])
    prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return end + 10


def build_clamp_clear_p2(case):
    return clamp_clear_case(case, 2)


def build_clamp_clear_p8(case):
    return clamp_clear_case(case, 8)


def build_clamp_clear_p14(case):
    return clamp_clear_case(case, 14)


# ============================================================================
# Registration
# ============================================================================

CASES = {
    "readout_flood": build_readout_flood,
    "readout_flood_late": build_readout_flood_late,
    "readout_flood_abort": build_readout_flood_abort,
    "clamp_clear_p2": build_clamp_clear_p2,
    "clamp_clear_p8": build_clamp_clear_p8,
    "clamp_clear_p14": build_clamp_clear_p14,
}

RANDOM_CASES = {}
