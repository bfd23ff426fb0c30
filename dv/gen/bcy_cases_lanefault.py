# ============================================================================
# bcy_cases_lanefault.py : lane faults while the fault arbiter is busy
# ============================================================================

import copy

import bcy_cases_faults as faults

# The generator module, set by bcy_gen.py when it loads the cases
G = None

# Seven sources offer during the flood (sequencer, lane control,
# trajectories, locators, post-processing, readout and TTL), so a fault
# that its source offers is accepted within 7 ticks. The paced sources
# below rely on that.

# Readout rounds, one late window on every channel, each posting LATE_CMD
# and READOUT_TIMEOUT. A round's 32 timeouts are accepted within 224 ticks
# of its first, so no channel ever needs its second place twice over, and
# the sequencer's 32 late commands of a round leave in the same time. The
# windows of a round go in one run of instructions RUN_LEAD ticks ahead of
# the round's frame and open over three frames. Their results are popped
# after the last post, about 200 ticks before the next round posts.
ROUND_FRAMES = 15
RUN_LEAD = 76
WINDOW_BACK = 40

# One late TTL event every TTL_GAP ticks on one channel, stamped two ticks
# after it leaves the sequencer, so it posts LATE_TTL but not LATE_CMD.
# Each is accepted before the next is posted, which keeps the TTL unit
# from ever holding back an event.
TTL_CHANNEL = 63
TTL_GAP = 7
TTL_SLACK = 2

# Commands for a reserved split partner, one in every stream group and
# every PARTNER_GAP ticks inside a readout run. Lane control takes the
# partner's refusal within 8 ticks of the one before, so the partner's
# queue never fills and the lane buffer never waits for it.
PARTNER_GAP = 8

# Instructions after the wait of a piece that fills a gap of the stream
PIECE = 3

# Sequencer backlog: TTL commands stamped BACKLOG_BACK ticks behind the
# cursor, each posting LATE_CMD only, because its channel adds
# BACKLOG_DELAY. They fill the gaps left from the flood's start, so the
# sequencer offers late commands in every tick for the first thousand
# ticks or so. The sequencer never owes more than BACKLOG of them, well
# below its limit of 248, and each channel holds at most two events.
BACKLOG = 200
BACKLOG_CHANNELS = 60
BACKLOG_BACK = 64
BACKLOG_DELAY = 300

# Sticky clears, every sixth readout round between two pops, in a tick
# that records no clamp. The 192 clamp faults of a burst leave within 7
# ticks each, so the clear finds none waiting.
CLEAR_ROUNDS = 6
CLEAR_AFTER = 190
CLEAR_PHASE = 7

# Frames after the flood for the sources to drain
TAIL_FRAMES = 60

# Refused stream: pairs of a partner start and a TTL event in the inner
# loop, the split's steps, and the cursor set back STREAM_BACK ticks
# STREAM_AFTER ticks after the split
STREAM_PAIRS = 12
SPLIT_STEPS = 250
STREAM_AFTER = 120
STREAM_BACK = 400


# ============================================================================
# Program timeline
# ============================================================================

class Timeline:
    """Instruction groups, each opened by a WAIT_TIME at its tick. A
    group's instructions execute one a tick after the wait, and the next
    group's wait must come after its last, so that every wait resolves at
    its own tick and sets the cursor from there."""

    def __init__(self, first, last):
        self.first = first
        self.busy = bytearray(last - first + 1)
        self.groups = []

    def free(self, tick, length):
        lo = tick - self.first
        return lo >= 0 and lo + length <= len(self.busy) and \
            not any(self.busy[lo:lo + length])

    def add(self, tick, ops, stamp=None):
        """Adds a group at tick. ops are (name, fields) pairs; stamp, when
        given, is the cursor that a DELAY sets before them. Returns the
        tick of the last instruction."""
        length = 1 + (stamp is not None) + len(ops)
        if not self.free(tick, length):
            raise ValueError("instruction group at tick %d overlaps" % tick)
        lo = tick - self.first
        self.busy[lo:lo + length] = b"\x01" * length
        self.groups.append((tick, stamp, ops))
        return tick + length - 1

    def place(self, lo, hi, ops, back=None):
        """Adds a group at the first free tick from lo to hi, its cursor
        back ticks behind the one its wait leaves when back is given.
        Returns the tick."""
        length = 1 + (back is not None) + len(ops)
        for tick in range(lo, hi + 1):
            if self.free(tick, length):
                stamp = None
                if back is not None:
                    stamp = tick + G.ISSUE_LATENCY - back
                self.add(tick, ops, stamp)
                return tick
        raise ValueError("no room for %d instructions from tick %d to %d" %
                         (length, lo, hi))

    def emit(self, prog):
        for tick, stamp, ops in sorted(self.groups, key=lambda g: g[0]):
            prog.wait_time(tick)
            if stamp is not None and stamp != prog.cursor:
                prog.emit("DELAY", imm=stamp - prog.cursor)
                prog.cursor = stamp
            for name, fields in ops:
                if name == "DELAY":
                    prog.cursor += fields["imm"]
                prog.emit(name, **fields)


# ============================================================================
# Prefill
# ============================================================================

def lone_window(case, numbers, ch, frame):
    """Plans a one-frame window and returns its post tick"""
    numbers[ch] += 1
    result, _ = case.window(ch, numbers[ch], frame, 1, gate_delay=0)
    assert result == G.RES_TIMEOUT
    return faults.result_tick(frame, 0)


def fill_queue(case, timeline, numbers, first):
    """One window on every channel, two frames apart from frame first and
    issued at once. Their READOUT_TIMEOUT faults fill the fault queue in
    a known order."""
    ops = []
    for ch in range(G.N_DET):
        frame = first + 2 * ch
        post = lone_window(case, numbers, ch, frame)
        case.expect_fault(G.FLT_READOUT_TIMEOUT, ch, post // 16,
                          (post + 2) // 16)
        if ch:
            ops.append(("DELAY", dict(imm=32)))
        ops.append(("WINDOW", dict(a=ch, imm=1)))
    timeline.add(16 * first - 100, ops, 16 * first)
    case.at_tick(faults.result_tick(first + 2 * G.N_DET, 0), "Q")


# ============================================================================
# Flood
# ============================================================================

class LaneFlood:
    """Lanes that post their own faults as fast as their primitives allow,
    while the readout, the sequencer, the TTL unit and the post-processing
    keep the fault arbiter busy.

    Every primitive starts outside its grid (OUTSIDE_GRID), lands one ulp
    off its stored endpoint (ENDPOINT) and, from the second on, is issued
    long before it can start (LATE_START). At rate 2 it also plays a short
    frame (SHORT_SEGMENT). A lane starts its next primitive at the sample
    point that ends the last settle frame of the one before.

    The late TTL events go in on a fixed grid, and everything else is
    issued in pieces between them. The 32 faults of a prefill fill the
    fault queue before the flood, so every later fault is dropped and
    counted, and FAULT_INFO gives the total that the arbiter took."""

    def __init__(self, case, lanes, rate, primitives):
        self.case = case
        self.lanes = lanes
        self.rate = rate
        self.primitives = primitives
        self.tally = {}
        self.numbers = [0] * G.N_DET
        self.clears = []
        self.late_ttls = 0
        self.late_cmds = 0
        self.ttl_level = [0] * G.H["N_TTL"]
        self.partner_ticks = []

        # Gates stay shut, so every window ends TIMEOUT
        for ch in range(G.N_DET):
            case.zones[ch] = G.zone(0, G.elec_x(0), 0, 0)

        # Every evaluated code clamps, and each rise of a sticky bit posts
        # one clamp fault
        for e in range(G.N_ELEC):
            case.cal[e].update(f0=32768, f1=0, gain=0,
                               offset=300 if e % 2 else -300, min=0, max=0,
                               step=4095)

        self.descs = {lane: self.lane_desc(lane) for lane in lanes}
        steps = self.descs[lanes[0]][1].play(rate).steps
        self.period = steps + G.AFTER_STEPS
        if rate > 1:
            # The next command is taken in the tick after a start, and the
            # eighth lane's last descriptor word is read 26 ticks after it,
            # so it is ready 107 ticks after the start
            self.period = max(self.period, 7)

        self.prefill = case.f0 + 10
        self.start = self.prefill + 2 * (G.N_DET - 1) + 12
        self.end = self.start + self.period * primitives
        self.timeline = Timeline(16 * self.prefill - 200,
                                 16 * (self.end + TAIL_FRAMES))

    def count(self, code, index, n=1):
        self.tally[(code, index)] = self.tally.get((code, index), 0) + n

    def lane_desc(self, lane):
        """Descriptor and trajectory of a lane's primitive, below its grid
        from start to end. At rate 2 the third segment, one step long,
        gives the third frame a single step."""
        case = self.case
        lo = 24 * lane
        shp = G.span_shape(case, "flood%d" % lane, lo, lo + 23, lo, lo + 23)
        start = shp.origin - G.from_um(20.0)
        step = G.ONE_UM
        if self.rate == 1:
            segs = [[step, 0, 0, 1]]
        else:
            segs = [[step, 0, 0, 2], [step, 0, 0, 2], [step, 0, 0, 2]]
        real = G.Trajectory(start, segs, start + step * sum(
            s[3] for s in segs))
        assert real.pos[-1] < shp.origin
        stored = copy.copy(real)
        stored.endpoint = real.pos[-1] + 1
        return case.desc(shp, "linear", stored), real

    # ------------------------------------------------------------------
    # Windows
    # ------------------------------------------------------------------

    def window(self, ch, frame):
        """Plans a one-frame window and returns its post tick"""
        return lone_window(self.case, self.numbers, ch, frame)

    def fill(self):
        fill_queue(self.case, self.timeline, self.numbers, self.prefill)

    def rounds(self, partner=None, desc=None):
        """A late window on every channel each ROUND_FRAMES, in one run
        that takes a command for the partner every PARTNER_GAP ticks when
        there is one. A window opens at the first sample point after it
        leaves the sequencer. The results are popped after the round's last
        post, and the sticky bits cleared every CLEAR_ROUNDS rounds after
        the pop."""
        case = self.case
        frame = self.start + 4
        index = 0
        while frame + 8 <= self.end:
            ops = []
            posts = []
            tick = 16 * frame - RUN_LEAD
            for ch in range(G.N_DET):
                if partner is not None and ch and ch % (PARTNER_GAP - 1) == 0:
                    self.partner_ticks.append(tick + 2 + len(ops))
                    ops.append(("LANE_START", dict(a=partner, b=desc)))
                    self.count(G.FLT_ILLEGAL_LANE, partner)
                    self.count(G.FLT_LATE_CMD, 0)
                    self.late_cmds += 1
                leave = tick + 3 + len(ops)
                ops.append(("WINDOW", dict(a=ch, imm=1)))
                posts.append(self.window(ch, leave // 16 + 1))
                self.count(G.FLT_READOUT_TIMEOUT, ch)
                self.count(G.FLT_LATE_CMD, 1)
                self.late_cmds += 1
            last = self.timeline.add(tick, ops, tick + G.ISSUE_LATENCY -
                                     WINDOW_BACK)
            assert last < 16 * frame
            pop = max(posts) + 7
            case.at_tick(pop, "Q")
            if index % CLEAR_ROUNDS == CLEAR_ROUNDS - 1:
                clear = 16 * ((pop + CLEAR_AFTER) // 16) + CLEAR_PHASE
                case.at_tick(clear - 12, faults.write_at(
                    clear, G.REG_CTRL, G.CTRL_CLAMP_CLEAR))
                self.clears.append(clear)
            frame += ROUND_FRAMES
            index += 1

    # ------------------------------------------------------------------
    # Lanes
    # ------------------------------------------------------------------

    def plan_start(self, lane, frame, ts, late=True):
        case = self.case
        desc, real = self.descs[lane]
        case.starts.append(dict(
            lane=lane, desc=desc, frame=frame,
            steps=real.play(self.rate).steps, op="LANE_START", partner=0,
            cal=None, ts=ts, rate=self.rate,
            desc_dict=dict(case.descs[desc], traj=real)))
        assert (frame > -(-ts // 16)) == late
        self.count(G.H["FAULT_OUTSIDE_GRID"], lane)
        self.count(G.H["FAULT_ENDPOINT"], lane)
        if late:
            self.count(G.H["FAULT_LATE_START"], lane)
        if real.play(self.rate).short:
            self.count(G.H["FAULT_SHORT_SEGMENT"], lane)

    def starts(self):
        """Each lane's first two primitives together, stamped for the first
        one's frame. Every later command goes in while its lane stages the
        primitive before it, so it waits in the lane's queue and leaves the
        sequencer at once. Its stamp is the cursor of its own wait, at or
        after the tick it leaves, so it is never a late command, and it
        starts at least a period after it."""
        imm = self.rate - 1
        lead = 128 if self.rate > 1 else 64
        ops = []
        for n in range(2):
            for lane in self.lanes:
                ops.append(("LANE_START", dict(a=lane, b=self.descs[lane][0],
                                               imm=imm)))
                self.plan_start(lane, self.start + self.period * n,
                                16 * self.start, late=n > 0)
        self.timeline.add(16 * self.start - lead, ops, 16 * self.start)

        # A command can go in once its lane has taken the one two ahead of
        # it into staging, and must be queued before the lane takes the
        # one before it
        issued = 16 * self.start - lead
        for n in range(2, self.primitives):
            tick = max(issued + 1,
                       16 * (self.start + self.period * (n - 3)) + 2)
            last = 16 * (self.start + self.period * (n - 1)) - 12
            for lo in range(0, len(self.lanes), PIECE):
                lanes = self.lanes[lo:lo + PIECE]
                ops = [("LANE_START", dict(a=lane, b=self.descs[lane][0],
                                           imm=imm)) for lane in lanes]
                issued = self.timeline.place(tick, last, ops)
                for lane in lanes:
                    self.plan_start(lane, self.start + self.period * n,
                                    issued + G.ISSUE_LATENCY)
                tick = issued + 1

    # ------------------------------------------------------------------
    # Stream
    # ------------------------------------------------------------------

    def stream(self, partner=None, desc=None):
        """Late TTL events from the flood's start to its end, TTL_GAP ticks
        apart or more, each with a command for the partner ahead of it when
        one is given. The partner refuses each in the tick it takes it."""
        case = self.case
        gap = PARTNER_GAP if partner is not None else TTL_GAP
        inside = sorted(self.partner_ticks)
        last = -gap
        tick = 16 * self.start
        while tick < 16 * self.end:
            ops = []
            if partner is not None:
                ops.append(("LANE_START", dict(a=partner, b=desc)))

            # The TTL leaves in the tick after its own, the last of the
            # group, and the wait leaves the cursor 12 ticks on
            leave = tick + len(ops) + 3
            ops.append(("DELAY", dict(imm=leave + TTL_SLACK - tick -
                                      G.ISSUE_LATENCY)))
            ops.append(("TTL", dict(a=TTL_CHANNEL,
                                    b=self.ttl_level[TTL_CHANNEL] ^ 1)))
            near = [t for t in inside if abs(t - (tick + 1)) < gap]
            if tick < last + gap or near or \
                    not self.timeline.free(tick, len(ops) + 1):
                tick += 1
                continue
            self.timeline.add(tick, ops)
            self.ttl_level[TTL_CHANNEL] ^= 1
            if partner is not None:
                self.count(G.FLT_ILLEGAL_LANE, partner)
            case.expect.append("ttl %d %d %d %d" % (
                TTL_CHANNEL, self.ttl_level[TTL_CHANNEL], leave,
                leave + G.TTL_LEAD))
            self.count(G.FLT_LATE_TTL, TTL_CHANNEL)
            self.late_ttls += 1
            last = tick
            tick += gap

    def backlog(self):
        """BACKLOG late commands, two at a time in the first free gaps"""
        case = self.case
        tick = 16 * self.start
        channel = 0
        for _ in range(BACKLOG // 2):
            ops = []
            for _ in range(2):
                self.ttl_level[channel] ^= 1
                ops.append(("TTL", dict(a=channel,
                                        b=self.ttl_level[channel])))
                channel = (channel + 1) % BACKLOG_CHANNELS
            at = self.timeline.place(tick, 16 * self.end, ops,
                                     back=BACKLOG_BACK)
            due = at + G.ISSUE_LATENCY - BACKLOG_BACK + BACKLOG_DELAY
            for _, fields in ops:
                case.expect.append("ttl %d %d %d %d" % (
                    fields["a"], fields["b"], due, due))
            self.count(G.FLT_LATE_CMD, 2, len(ops))
            self.late_cmds += len(ops)
            tick = at + 1

    # ------------------------------------------------------------------
    # Case
    # ------------------------------------------------------------------

    def build(self, partner=None, partner_desc=None):
        case = self.case
        self.fill()
        case.at_tick(16 * self.start - 300,
                     faults.write(G.H["REG_LATE_START_ENABLE"],
                                  G.H["LATE_START_ENABLE_FAULT_MASK"]))
        for ch in range(BACKLOG_CHANNELS):
            case.ttl_delay[ch] = BACKLOG_DELAY
        self.rounds(partner, partner_desc)
        self.stream(partner, partner_desc)
        self.starts()
        self.backlog()
        self.timeline.emit(case.prog)
        case.prog.emit("HALT")

        # Clamp faults: every electrode once per burst, the first burst
        # from the first evaluated frame and one after each clear
        bursts = 1 + len(self.clears)
        for e in range(G.N_ELEC):
            self.count(G.FLT_WINDOW_CLAMP, e, bursts)

        # The prefill's faults come first and in order, the flood's are
        # only counted
        done = self.end + TAIL_FRAMES
        for (code, index), n in sorted(self.tally.items()):
            case.expect.append("faults %d %d %d %d %d" % (
                code, index, n, self.start - 4, done))
        total = sum(self.tally.values()) + G.N_DET
        late_starts = sum(n for (code, _), n in self.tally.items()
                          if code == G.H["FAULT_LATE_START"])
        case.at_tick(16 * done + 2,
                     faults.read(G.H["REG_FAULT_INFO"], 0x00FFFFFF,
                                 (G.FAULT_DEPTH << 16) |
                                 (total - G.FAULT_DEPTH)),
                     faults.read(G.H["REG_LATE_COUNT"], 0xFFFFFFFF,
                                 (self.late_ttls << 16) | self.late_cmds),
                     faults.read(G.H["REG_LATE_START"], 0xFFFF, late_starts))
        case.notes.append("flood from frame %d to %d, %d primitives a lane "
                          "every %d frames at rate %d" % (
                              self.start, self.end, self.primitives,
                              self.period, self.rate))
        case.notes.append("%d faults planned after the prefill" %
                          sum(self.tally.values()))
        case.end_state.update({lane: G.LANE_HOLD for lane in self.lanes})
        return done + 10


# ============================================================================
# Cases
# ============================================================================

def build_lane_fault_flood(case):
    """All eight lanes start a one-step primitive every fourth frame, each
    posting OUTSIDE_GRID, ENDPOINT and LATE_START"""
    flood = LaneFlood(case, list(range(G.N_LANES)), 1, 48)
    return flood.build()


def build_lane_fault_short(case):
    """All eight lanes start a four-frame primitive at rate 2 every seventh
    frame, each posting SHORT_SEGMENT as well"""
    flood = LaneFlood(case, list(range(G.N_LANES)), 2, 28)
    return flood.build()


def build_late_start_flood(case):
    """Lanes 0 to 5 flood as in lane_fault_flood, while lane 7 plays one
    long split with lane 6 as its partner. Lane 6 refuses a command every
    PARTNER_GAP ticks, and lane control loads each of those ILLEGAL_LANE
    faults ahead of the waiting LATE_START faults."""
    split, partner = 7, 6
    flood = LaneFlood(case, list(range(6)), 1, 48)
    lo = 24 * partner
    shp = G.span_shape(case, "split", lo, lo + 47, lo, lo + 47)
    part_end = G.elec_x(lo + 36)
    frames = flood.end - flood.start + 16
    home = G.elec_x(lo + 12)
    traj = G.Trajectory(home, [[0, 0, 0, frames]], home)
    sp = G.prim(case, shp, "split", traj, part=(lo + 24, lo + 47, part_end))
    rest = G.prim(case, G.span_shape(case, "rest", lo + 24, lo + 47,
                                     lo + 24, lo + 47),
                  "linear", G.hold(part_end))

    # The split starts on its stamp two frames ahead of the flood and
    # reserves the partner until its last settle frame ends
    go = flood.start - 2
    flood.timeline.add(16 * go - 100,
                       [("SPLIT", dict(a=split, b=sp, c=partner))], 16 * go)
    case.starts.append(dict(lane=split, desc=sp, frame=go, steps=frames,
                            op="SPLIT", partner=partner, cal=None,
                            ts=16 * go, rate=1))
    boundary = go + frames + G.AFTER_STEPS
    assert 16 * flood.end + 40 < 16 * boundary
    case.sets.append((partner, boundary, part_end))
    case.end_pos[partner] = part_end
    done = flood.build(partner, rest)
    case.notes.append("lane %d splits at frame %d, lane %d reserved until "
                      "frame %d" % (split, go, partner, boundary))
    case.end_state.update({split: G.LANE_HOLD, partner: G.LANE_HOLD})
    return max(done, boundary + 20)


# ============================================================================
# Late starts behind a refusing partner
# ============================================================================

class RefusedStream:
    """Lane 7 splits with lane 6 as its partner, and the program then sets
    its cursor back and runs nested loops of starts for lane 6 and TTL
    events, with one start for lanes 0 and 1 after each inner loop. Every
    command is late, lane 6 refuses each of its starts, and the two lanes
    start late every outer pass.

    Lane 6 takes its next start when lane control first offers the fault
    of the one before, so while the arbiter is busy a new ILLEGAL_LANE is
    waiting each time lane control loads a fault, and the LATE_START
    faults of lanes 0 and 1 pile up behind them. The TTL events set their
    channels to the level they already have, so the stream moves no pin.

    How fast lane 6 refuses depends on the fault arbiter, so the plan
    times no start of lanes 0 and 1 and gives no LATE_START count. The
    counts are read at the end instead."""

    def __init__(self, case):
        self.case = case
        self.numbers = [0] * G.N_DET
        rng = case.rng
        self.outer = int(rng.integers(10, 15))
        self.inner = int(rng.integers(3, 6))
        self.channels = [int(ch) for ch in rng.integers(0, G.H["N_TTL"],
                                                         STREAM_PAIRS)]
        for ch in range(G.N_DET):
            case.zones[ch] = G.zone(0, G.elec_x(0), 0, 0)

        self.prefill = case.f0 + 10
        self.go = self.prefill + 2 * G.N_DET + 12
        self.timeline = Timeline(16 * self.prefill - 200, 16 * self.go)

    def lane_desc(self, lane):
        """One step of one micrometer from the middle of the lane's window"""
        lo = 24 * lane
        shp = G.span_shape(self.case, "late%d" % lane, lo, lo + 23, lo,
                           lo + 23)
        home = G.elec_x(lo + 11)
        return G.prim(self.case, shp, "linear",
                      G.Trajectory(home, [[G.ONE_UM, 0, 0, 1]],
                                   home + G.ONE_UM))

    def build(self, abort=False):
        case = self.case
        prog = case.prog
        split, partner = 7, 6
        lo = 24 * partner
        shp = G.span_shape(case, "split", lo, lo + 47, lo, lo + 47)
        part_end = G.elec_x(lo + 36)
        home = G.elec_x(lo + 12)
        sp = G.prim(case, shp, "split",
                    G.Trajectory(home, [[0, 0, 0, SPLIT_STEPS]], home),
                    part=(lo + 24, lo + 47, part_end))
        rest = G.prim(case, G.span_shape(case, "rest", lo + 24, lo + 47,
                                         lo + 24, lo + 47),
                      "linear", G.hold(part_end))
        starts = {lane: self.lane_desc(lane) for lane in (0, 1)}

        # Queue filled, then the split on its stamp
        fill_queue(case, self.timeline, self.numbers, self.prefill)
        self.timeline.add(16 * self.go - 100,
                          [("SPLIT", dict(a=split, b=sp, c=partner))],
                          16 * self.go)
        self.timeline.emit(prog)
        case.starts.append(dict(lane=split, desc=sp, frame=self.go,
                                steps=SPLIT_STEPS, op="SPLIT",
                                partner=partner, cal=None, ts=None, rate=1))
        boundary = self.go + SPLIT_STEPS + G.AFTER_STEPS
        case.sets.append((partner, boundary, part_end))
        self.part_end = part_end

        late_enable = G.H["LATE_START_ENABLE_FAULT_MASK"]
        case.at_tick(16 * self.prefill - 300,
                     faults.write(G.H["REG_LATE_START_ENABLE"], late_enable))
        if abort:
            case.at_tick(16 * self.prefill - 280,
                         faults.write(G.REG_ABORT_ENABLE,
                                      1 << G.H["FAULT_LATE_START"]),
                         faults.write(G.REG_CTRL, G.CTRL_COMMIT))

        # Stream
        prog.wait_time(prog.exec_tick - 1 + STREAM_AFTER)
        back = prog.exec_tick - STREAM_BACK
        prog.emit("DELAY", imm=back - prog.cursor)
        prog.cursor = back
        prog.emit("LOOP_SET", a=0, imm=self.outer)
        prog.label("outer")
        prog.emit("LOOP_SET", a=1, imm=self.inner)
        prog.label("inner")
        for ch in self.channels:
            prog.emit("LANE_START", a=partner, b=rest)
            prog.emit("TTL", a=ch, b=0)
        prog.emit_jump("LOOP", "inner", a=1)
        for lane in (0, 1):
            prog.emit("LANE_START", a=lane, b=starts[lane])
        prog.emit_jump("LOOP", "outer", a=0)
        prog.emit("HALT")

        # Every command is late, every partner start refused and every
        # start of lanes 0 and 1 late
        pairs = self.outer * self.inner * STREAM_PAIRS
        tally = {(G.FLT_LATE_CMD, 0): pairs + 2 * self.outer,
                 (G.FLT_LATE_CMD, 2): pairs,
                 (G.FLT_ILLEGAL_LANE, partner): pairs}
        for lane in (0, 1):
            tally[(G.H["FAULT_LATE_START"], lane)] = self.outer
        for ch in self.channels:
            key = (G.FLT_LATE_TTL, ch)
            tally[key] = tally.get(key, 0) + self.outer * self.inner
        self.tally = tally
        self.late_cmds = 2 * pairs + 2 * self.outer
        self.late_ttls = pairs
        self.late_starts = 2 * self.outer

        case.notes.append("split at frame %d, lane %d reserved until frame "
                          "%d" % (self.go, partner, boundary))
        case.notes.append("%d outer passes of %d inner passes, %d partner "
                          "starts" % (self.outer, self.inner, pairs))
        return boundary

    def counts(self, done):
        """Fault groups and the counts read at frame done"""
        case = self.case
        for (code, index), n in sorted(self.tally.items()):
            case.expect.append("faults %d %d %d %d %d" % (
                code, index, n, self.go, done))
        total = sum(self.tally.values()) + G.N_DET
        case.at_tick(16 * done + 2,
                     faults.read(G.H["REG_FAULT_INFO"], 0x00FFFFFF,
                                 (G.FAULT_DEPTH << 16) |
                                 (total - G.FAULT_DEPTH)),
                     faults.read(G.H["REG_LATE_COUNT"], 0xFFFFFFFF,
                                 (self.late_ttls << 16) | self.late_cmds),
                     faults.read(G.H["REG_LATE_START"], 0xFFFF,
                                 self.late_starts))


def build_late_start_refused(case):
    """Late starts of lanes 0 and 1 behind a stream of starts that a
    reserved split partner refuses"""
    stream = RefusedStream(case)
    boundary = stream.build()
    stream.counts(boundary + 10)
    case.end_pos[6] = stream.part_end
    case.end_state.update({lane: G.LANE_HOLD for lane in (0, 1, 6, 7)})
    return boundary + 20


def build_late_start_abort(case):
    """late_start_refused with LATE_START enabled to abort. The first
    LATE_START that the arbiter accepts starts the abort, which halts the
    stream, and the abort is cleared once the waiting faults have left."""
    stream = RefusedStream(case)
    boundary = stream.build(abort=True)
    status_abort = G.H["STATUS_ABORT_MASK"]
    case.at_tick(16 * boundary + 2,
                 faults.read(G.REG_STATUS, status_abort, status_abort),
                 faults.write(G.REG_CTRL, G.CTRL_ABORT_CLEAR))
    case.at_tick(16 * (boundary + 10) + 2,
                 faults.read(G.REG_STATUS, status_abort, 0))
    case.aborted = 0
    case.end_state.update({lane: G.LANE_IDLE for lane in range(G.N_LANES)})
    return boundary + 20


# ============================================================================
# Registration
# ============================================================================

CASES = {
    "lane_fault_flood": build_lane_fault_flood,
    "lane_fault_short": build_lane_fault_short,
    "late_start_flood": build_late_start_flood,
    "late_start_refused": build_late_start_refused,
    "late_start_abort": build_late_start_abort,
}

RANDOM_CASES = {}
