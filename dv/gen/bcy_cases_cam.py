# ============================================================================
# bcy_cases_cam.py : camera correction cases
# ============================================================================

import math

# The generator module, set by bcy_gen.py when it loads the cases
G = None

FS_PER_PS = 1000
TTL_CHANNEL = 9
TTL_DELAY = 2
LATENCY = 12
ROUND_FRAMES = 64
WINDOW_FRAMES = 16
Q32_ULP = 1 << 16


# ============================================================================
# Settings
# ============================================================================

def q4_28(um):
    """Register value of a limit in unsigned Q4.28 um."""
    return int(round(um * (1 << 28))) & 0xFFFFFFFF


def setup(case, gain=0x8000, err_max=4.0, trim_max=3.0, step=0.25):
    """Gain and limits written before the commit. TRIM_MAX is kept in the
    case for the descriptor margin rule."""
    case.cam_regs = [(G.REG_CAM_GAIN, gain),
                     (G.REG_CAM_ERR_MAX, q4_28(err_max)),
                     (G.REG_CAM_TRIM_MAX, q4_28(trim_max)),
                     (G.REG_CAM_TRIM_STEP, q4_28(step))]
    case.trim_max = q4_28(trim_max) << G.CAM_LIMIT_SHIFT
    case.ttl_delay[TTL_CHANNEL] = TTL_DELAY


def camera(case, period_ns, latency=LATENCY):
    """Camera clock of about period_ns. The period is a whole number of
    2 fs and the phase odd, so every camera edge lies at an odd fs and
    never on a core edge."""
    period = 2 * int(round(period_ns * 1e6 / 2)) + 2 * int(
        case.rng.integers(0, 500))
    phase = 2 * int(case.rng.integers(0, period // 2)) + 1
    case.camera = dict(period_fs=period, phase_fs=phase,
                       trigger=TTL_CHANNEL, latency=latency, shots=[],
                       strays=[], corrupts=[], resets=[], count=0)
    return case.camera


def cam_ion_keys(case, offsets, tolerance, frame=None, first_tolerance=None):
    """Stray offsets (in 2^-48 um) for the testbench's ion position check,
    which puts every lane's ion x + T + s within the tolerance of x."""
    for lane, offset in offsets.items():
        case.keys["cam_stray_%d" % lane] = offset
    case.keys["cam_ion_tol"] = tolerance
    if frame is not None:
        case.keys["cam_ion_frame"] = frame
        case.keys["cam_ion_first_tol"] = first_tolerance


def stray(case, lane, shp, offset_q):
    """Hidden offset of the lane's ion over the whole grid of shp, exactly
    representable as a double."""
    case.camera["strays"].append((lane, shp.origin,
                                  shp.origin + shp.length,
                                  offset_q / G.ONE_UM))


def random_offset(case, limit_um):
    """Offset in 2^-48 um, at most limit_um and at least a tenth of it."""
    size = case.rng.uniform(0.1 * limit_um, limit_um)
    sign = 1 if case.rng.random() < 0.5 else -1
    return sign * int(round(size * (1 << 20))) << 28


# ============================================================================
# Program steps
# ============================================================================

def cam_window(case, lane, frame, length=WINDOW_FRAMES):
    """A window runs when the sequencer executes it, so it is issued late
    enough to open at the frame's sample point."""
    case.action(16 * frame, 16 * frame - 24, "CAM_WINDOW", a=lane,
                imm=length)


def shot(case, frame, lanes, noise=None, tick=3):
    """One camera exposure: the trigger rises in a tick of frame and falls
    four frames later. Every lane of lanes is imaged, with noise in um."""
    cam = case.camera
    ts = 16 * frame + tick
    case.action(ts, ts - 100, "TTL", a=TTL_CHANNEL, b=1)
    case.action(ts + 64, ts - 36, "TTL", a=TTL_CHANNEL, b=0)
    number = cam["count"]
    for lane in lanes:
        v = 0.0 if noise is None else noise.get(lane, 0.0)
        cam["shots"].append((number, lane, v))
    cam["count"] += 1
    return number


def corrupt(case, number, lane, kind, value=None):
    item = [number, lane, kind] + ([] if value is None else [value])
    case.camera["corrupts"].append(tuple(item))


def target_line(lane, um, tick=None):
    """Software write of T* as signed Q4.28 um, performed in tick when
    given."""
    value = int(round(um * (1 << 28))) & 0xFFFFFFFF
    if tick is not None:
        return "X %d %04x %08x" % (tick, G.REG_CAM_TARGET_SET + 4 * lane,
                                   value)
    return "W %04x %08x" % (G.REG_CAM_TARGET_SET + 4 * lane, value)


def target_set(case, tick, lane, um):
    case.at_tick(tick, target_line(lane, um))


def read_trims(case, tick, lanes):
    """Trim and target reads accepted 8 ticks apart from tick on, each
    compared with the model's value in its tick. Returns the tick after
    the last."""
    lines = []
    for lane in lanes:
        base = G.REG_CAM_LANE + 16 * lane
        for addr in (base, base + 4, base + 8, base + 12):
            lines.append("Y %d %04x ffffffff" % (tick, addr))
            tick += 8
    case.at_tick(lines and int(lines[0].split()[1]) - 20, *lines)
    return tick


def play_frames(delta_q, step_q):
    return int(math.ceil(abs(delta_q) / step_q)) + 2 if delta_q else 0


# ============================================================================
# Lanes at rest
# ============================================================================

def rest_lanes(case, lanes, frames=40, first=None):
    """Each lane of lanes glides on its own grid from 30 % to 60 % of it
    and rests there. Returns the shapes, the endpoints and the first frame
    at which every lane rests."""
    shapes = G.disjoint_shapes(case, 56, 40.0)
    first = case.f0 if first is None else first
    ends = {}
    rest = 0
    for lane in lanes:
        shp = shapes[lane]
        a = shp.origin + shp.length * 3 // 10
        b = shp.origin + shp.length * 6 // 10 + int(
            case.rng.integers(0, 1 << 40))
        d = G.prim(case, shp, "linear", G.glide(a, b, frames))
        rest = max(rest, case.start(lane, d, first + lane))
        ends[lane] = b
    return shapes, ends, rest


# ============================================================================
# Cases
# ============================================================================

def build_cam_converge(case):
    """Eight lanes with different stray offsets. At K = 1 without noise
    one record each puts every ion within one ulp of m of its planned
    position. At K = 0.5 with noise, six more records each keep the error
    within the convergence bound."""
    trim_max, err_max, step = 3.0, 4.0, 0.25
    setup(case, gain=G.CAM_GAIN_ONE, err_max=err_max, trim_max=trim_max,
          step=step)
    camera(case, 4.0 + case.rng.uniform(0.0, 1.0))
    lanes = list(range(G.N_LANES))
    shapes, _, rest = rest_lanes(case, lanes)

    offsets = {}
    for lane in lanes:
        offsets[lane] = random_offset(case, 2.0)
        stray(case, lane, shapes[lane], offsets[lane])

    # One correction at K = 1
    first = rest + 8
    for lane in lanes:
        cam_window(case, lane, first)
    shot(case, first + 2, lanes)
    settled = first + ROUND_FRAMES
    done = read_trims(case, 16 * settled + 5, lanes)

    # K = 0.5 with noise of at most V. The results are popped after every
    # round, because the 56 outcomes would overflow the result queue.
    noise_max = 0.02
    half = 0x4000
    case.at_tick(done + 20,
                 "W %04x %08x" % (G.REG_CAM_GAIN, half),
                 "W %04x %08x" % (G.REG_CTRL, G.CTRL_COMMIT))
    rounds = 6
    frame = done // 16 + 8
    for _ in range(rounds):
        for lane in lanes:
            cam_window(case, lane, frame)
        noise = {lane: float(case.rng.uniform(-noise_max, noise_max))
                 for lane in lanes}
        shot(case, frame + 2, lanes, noise)
        case.at_tick(16 * (frame + 40) + 2, "Q")
        frame += ROUND_FRAMES

    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in lanes})

    # Bounds of the interface specification, section 14.12, in 2^-48 um.
    # The first record leaves at most half an ulp of m; the rest add the
    # noise and the floor at K = 0.5.
    first_tol = Q32_ULP
    tol = int(math.ceil((0.5 ** rounds) * Q32_ULP +
                        noise_max * G.ONE_UM + 2.0))
    cam_ion_keys(case, offsets, tol, frame=settled, first_tolerance=first_tol)
    case.notes.append("K = 1 record at frame %d, K = 0.5 from frame %d" %
                      (first + 2, done // 16 + 10))
    return frame + 20


def build_cam_outcomes(case):
    """Every correction outcome and every kind of stray record."""
    both_banks(case)
    trim_max, err_max, step = 1.0, 3.0, 0.05
    setup(case, gain=G.CAM_GAIN_ONE, err_max=err_max, trim_max=trim_max,
          step=step)
    camera(case, 4.0 + case.rng.uniform(0.0, 2.0))
    lanes = list(range(G.N_LANES))
    shapes, ends, rest = rest_lanes(case, lanes)

    # Lane 0 applied, lane 1 clamped beyond TRIM_MAX, lane 3 beyond ERR_MAX
    offsets = {0: 0.4, 1: 1.5, 2: 0.3, 3: 3.5, 4: 0.2, 5: 0.2, 6: 0.2,
               7: 0.2}
    for lane, um in offsets.items():
        stray(case, lane, shapes[lane], int(round(um * (1 << 20))) << 28)

    # Round 0
    r0 = rest + 8
    for lane in (0, 1, 2, 3, 5, 6):
        cam_window(case, lane, r0)

    # Lane 5 has a start queued for later, lane 6 plays a written target
    shp = shapes[5]
    later = G.prim(case, shp, "linear",
                   G.glide(ends[5], shp.origin + shp.length * 4 // 10, 20))
    case.lane_cmd(5, "LANE_START", 16 * (r0 + 12), issue=16 * r0 + 20,
                  desc=later, start=r0 + 12)
    target_set(case, 16 * (r0 - 6) + 4, 6, 0.8)

    # Lane 2's record has its found flag clear, and lane 7 has no window
    n0 = shot(case, r0 + 4, (0, 1, 2, 3, 5, 6, 7))
    corrupt(case, n0, 2, "lost")

    # Lane 4 starts moving back before its window opens
    shp = shapes[4]
    back = G.prim(case, shp, "linear",
                  G.glide(ends[4], shp.origin + shp.length * 4 // 10, 30))
    case.start(4, back, r0 + 1)
    cam_window(case, 4, r0 + 6)
    shot(case, r0 + 10, (4,))

    # Round 1: a wrong number, a second record, a timeout and an IDLE lane
    r1 = r0 + ROUND_FRAMES
    case.lane_cmd(3, "LANE_RELEASE", 16 * (r1 - 8), issue=16 * (r1 - 10))
    for lane in (0, 1, 2, 3):
        cam_window(case, lane, r1)
    n1 = shot(case, r1 + 4, (0, 1, 3))
    corrupt(case, n1, 0, "window", 77)
    corrupt(case, n1, 1, "dup")

    # Round 2: lane 2 splits with the IDLE lane 3 as partner, which has no
    # primitive of its own yet
    r2 = r1 + ROUND_FRAMES
    shp = shapes[2]
    part_end = G.elec_x(67)
    split = G.prim(case, shp, "split", G.glide(ends[2], G.elec_x(52), 30),
                   part=(62, 71, part_end))
    settle = case.lane_cmd(2, "SPLIT", 16 * (r1 + 24), desc=split,
                           partner=3, start=r1 + 24)
    case.sets.append((3, settle, part_end))
    cam_window(case, 3, r2)
    shot(case, r2 + 4, (3,))

    # Round 3: a swap clears every bank-current bit before lane 7's record
    r3 = r2 + ROUND_FRAMES
    case.at_tick(16 * (r3 - 10) + 2,
                 "W %04x %08x" % (G.REG_DMA_PUSH, G.H["DMA_PUSH_SWAP"]))
    cam_window(case, 7, r3)
    shot(case, r3 + 4, (7,))

    # Round 4: an abort ends lane 0's window, and a record that arrives
    # during the abort is stray
    r4 = r3 + ROUND_FRAMES
    cam_window(case, 0, r4)
    case.at_tick(16 * (r4 + 3) - 12, "W %04x %08x" % (G.REG_CTRL,
                                                      G.CTRL_ABORT))
    shot(case, r4 + 2, (1,), tick=8)
    case.aborted = 1

    case.emit_actions()
    case.prog.emit("HALT")
    case.notes.append("rounds at frames %d, %d, %d, %d and %d" %
                      (r0, r1, r2, r3, r4))
    return r4 + ROUND_FRAMES


def latency_case(case, period_ns):
    """One lane corrected over and over, with the trigger moved one tick
    further into the frame each round, so that the records meet every
    phase of the frame. Between rounds software sets T* back to zero, so
    every record moves the trim."""
    setup(case, gain=G.CAM_GAIN_ONE, err_max=4.0, trim_max=3.0, step=0.5)
    camera(case, period_ns, latency=6)
    shapes, _, rest = rest_lanes(case, [2])
    stray(case, 2, shapes[2], random_offset(case, 1.5))

    frame = rest + 8
    rounds = 2 * 16
    for k in range(rounds):
        cam_window(case, 2, frame)
        shot(case, frame + 2, (2,), tick=k % 16)
        target_set(case, 16 * (frame + 20) + 4, 2, 0.0)
        frame += 32
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state[2] = G.LANE_HOLD
    return frame + 20


def build_cam_latency(case):
    return latency_case(case, 4.0)


def build_cam_latency_slow(case):
    return latency_case(case, 13.3)


def both_banks(case):
    """Loads the tables into bank 1 and then bank 0, so that the lanes play
    bank 0 and a swap never shows a bank that was not written."""
    case.bank_sets = [dict(bank=1, cal=None, descs=None),
                      dict(bank=0, cal=None, descs=None)]


def swap_case(case, swaps):
    """Lane 0 rests on bank 0. With swaps, software swaps to bank 1, loads
    a new calibration into bank 0 and swaps back before the record, which
    must then be REFUSED with the codes held."""
    both_banks(case)
    setup(case, gain=G.CAM_GAIN_ONE, err_max=4.0, trim_max=3.0, step=0.25)
    camera(case, 5.0)
    shapes, _, rest = rest_lanes(case, [0])
    stray(case, 0, shapes[0], random_offset(case, 1.5))
    record = rest + 60
    if swaps:
        swap = "W %04x %08x" % (G.REG_DMA_PUSH, G.H["DMA_PUSH_SWAP"])
        case.at_tick(16 * (rest + 4) + 2, swap)
        new_cal = G.make_cal(case.rng)
        case.at_tick(16 * (rest + 12) + 2,
                     dict(table=G.TBL_CAL, bank=0, first=0,
                          data=G.cal_words(new_cal)))
        case.at_tick(16 * (rest + 40) + 2, swap)
    cam_window(case, 0, record)
    shot(case, record + 2, (0,))
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state[0] = G.LANE_HOLD
    return record + ROUND_FRAMES


def build_cam_swap_twice(case):
    return swap_case(case, True)


def build_cam_no_swap(case):
    return swap_case(case, False)


def build_cam_reset_cam(case):
    """Records on four lanes, with a camera-side reset while some are in
    the FIFO and one is offered. The records not yet read are dropped and
    counted, the windows time out and T and T* are kept."""
    setup(case, gain=G.CAM_GAIN_ONE, err_max=4.0, trim_max=3.0, step=0.25)
    cam = camera(case, 4.0 + case.rng.uniform(0.0, 1.0), latency=4)
    lanes = [0, 1, 2, 3]
    shapes, _, rest = rest_lanes(case, lanes)
    for lane in lanes:
        stray(case, lane, shapes[lane], random_offset(case, 1.5))

    # A correction first, so the kept trims are not zero
    r0 = rest + 8
    for lane in lanes:
        cam_window(case, lane, r0)
    shot(case, r0 + 2, lanes)

    # The reset starts two camera edges after the second offer
    r1 = r0 + ROUND_FRAMES
    for lane in lanes:
        cam_window(case, lane, r1)
    shot(case, r1 + 2, lanes)
    ttl_fs = (16 * (r1 + 2) + 3 + TTL_DELAY) * G.CLOCK_PS * FS_PER_PS
    offer = ttl_fs + cam["latency"] * cam["period_fs"]
    cam["resets"].append((offer + 2 * cam["period_fs"],
                          offer + 10 * cam["period_fs"]))

    # Records after the reset are taken again
    r2 = r1 + ROUND_FRAMES
    for lane in lanes:
        cam_window(case, lane, r2)
    shot(case, r2 + 2, lanes)
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in lanes})
    return r2 + ROUND_FRAMES


def build_cam_trim_chain(case):
    """Lane 4 is trimmed by -3 um and then plays four primitives in a row,
    each with its grid TRIM_MAX beyond its start and end, with no
    OUTSIDE_GRID fault."""
    setup(case, gain=G.CAM_GAIN_ONE, err_max=4.0, trim_max=3.5, step=0.5)
    camera(case, 5.0)
    shapes, ends, rest = rest_lanes(case, [4])
    shp = shapes[4]
    stray(case, 4, shp, int(round(3.0 * (1 << 20))) << 28)
    frame = rest + 8
    cam_window(case, 4, frame)
    shot(case, frame + 2, (4,))
    frame += ROUND_FRAMES

    x = ends[4]
    for k in range(4):
        y = shp.origin + shp.length * (4 + (k % 2) * 3) // 10
        d = G.prim(case, shp, "linear", G.glide(x, y, 30))
        frame = case.start(4, d, frame) + 12
        x = y
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state[4] = G.LANE_HOLD
    return frame + 20


def build_cam_no_margin(case):
    """As cam_trim_chain, with one primitive that starts at its grid's
    first position. The trimmed start is clamped and faults OUTSIDE_GRID
    as the model gives."""
    setup(case, gain=G.CAM_GAIN_ONE, err_max=4.0, trim_max=3.5, step=0.5)
    camera(case, 5.0)
    shapes, ends, rest = rest_lanes(case, [4])
    shp = shapes[4]
    stray(case, 4, shp, int(round(3.0 * (1 << 20))) << 28)
    frame = rest + 8
    cam_window(case, 4, frame)
    shot(case, frame + 2, (4,))
    frame += ROUND_FRAMES

    # A grid of its own that begins at the rest position
    edge = case.shape("edge4", 96, 119, 20, 40.0, origin=ends[4])
    d = G.prim(case, edge, "linear",
               G.glide(ends[4], edge.origin + edge.length // 2, 30))
    case.no_margin.add(d)
    frame = case.start(4, d, frame) + 12
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state[4] = G.LANE_HOLD
    return frame + 20


def build_cam_target_transport(case):
    """Software writes T* = 0.5 um during a 400-frame transport of lane 1,
    with the next command staged. T stays at zero until the lane rests
    after the next primitive, and the correction then plays."""
    setup(case, gain=G.CAM_GAIN_ONE, err_max=4.0, trim_max=3.0,
          step=1.0 / 64)
    camera(case, 5.0)
    shapes = G.disjoint_shapes(case, 56, 40.0)
    shp = shapes[1]
    a = shp.origin + shp.length * 3 // 10
    b = shp.origin + shp.length * 6 // 10
    c = shp.origin + shp.length * 4 // 10
    first = case.f0
    long_move = G.prim(case, shp, "linear", G.glide(a, b, 400))
    end = case.start(1, long_move, first)
    target_set(case, 16 * (first + 20) + 4, 1, 0.5)
    nxt = G.prim(case, shp, "linear", G.glide(b, c, 40))
    case.lane_cmd(1, "LANE_START", 16 * end, issue=16 * (first + 30),
                  desc=nxt, start=end)
    read_trims(case, 16 * (end - 2) + 5, [1])
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state[1] = G.LANE_HOLD
    return end + 40 + 3 + play_frames(1, 1) + 64 + 40


def decision(case, frame):
    """Trigger tick in frame, and the decision sample point, for a single
    record that finds the FIFO empty. The tick is chosen so that
    processing in E0 + 1 or E0 + 2, one tick either way, is decided at the
    same sample point."""
    cam = case.camera
    core_fs = G.CLOCK_PS * FS_PER_PS
    for tick in range(3, 14):
        ttl_fs = (16 * frame + tick + TTL_DELAY) * core_fs
        due = ttl_fs + cam["latency"] * cam["period_fs"]
        k = -(-(due - cam["phase_fs"]) // cam["period_fs"])
        offer = cam["phase_fs"] + k * cam["period_fs"]
        e0 = offer // core_fs + 1
        early = -(-e0 // 16) * 16
        late = -(-(e0 + 3) // 16) * 16
        if early == late:
            return tick, early
    raise ValueError("no trigger tick in frame %d gives one decision" % frame)


def build_cam_merge_donor(case):
    """Lane 2 splits with partner lane 3, which then plays a primitive of
    its own and rests. Lane 3's record starts a 128-frame correction play,
    and a merge naming lane 3 as donor is issued during it. The merge
    waits for the play and its settle frames, so the window's result is
    posted first and the sequencer's wait on it resolves."""
    step = 1.0 / 256
    setup(case, gain=G.CAM_GAIN_ONE, err_max=4.0, trim_max=3.0, step=step)
    camera(case, 5.0)
    g = case.f0 + 10
    shp = G.span_shape(case, "split", 96, 119, 96, 119)
    part = G.span_shape(case, "part", 108, 119, 108, 119)
    part_end = G.elec_x(113)
    sp = G.prim(case, shp, "split",
                G.glide(G.elec_x(107.5), G.elec_x(101), 60),
                part=(108, 119, part_end))
    mg = G.prim(case, shp, "merge",
                G.glide(G.elec_x(101), G.elec_x(107.5), 60))
    settle = case.lane_cmd(2, "SPLIT", 16 * g, desc=sp, partner=3, start=g)
    case.sets.append((3, settle, part_end))

    # Lane 3's own primitive ends on the Q16.32 grid, so an offset of
    # 0.5 um gives e = 0.5 um exactly and a play of 128 step frames
    end3 = (part_end + G.from_um(20.0)) >> 16 << 16
    own = G.prim(case, part, "linear", G.glide(part_end, end3, 20))
    rest = case.lane_cmd(3, "LANE_START", 16 * (settle + 14),
                         issue=16 * (settle + 2), desc=own,
                         start=settle + 14)
    offset = 1 << 47
    stray(case, 3, part, offset)

    frame = rest + 4
    cam_window(case, 3, frame)
    tick, decided = decision(case, frame + 2)
    shot(case, frame + 2, (3,), tick=tick)
    n = play_frames(offset, G.ONE_UM >> 8) - 2
    play_end = decided // 16 + 1 + n + 2 + 2
    merge_issue = decided // 16 + 30
    done = case.lane_cmd(2, "MERGE", 16 * (merge_issue + 10),
                         issue=16 * merge_issue, desc=mg, partner=3,
                         start=play_end)
    case.emit_issued()
    case.prog.emit("CAM_WAIT", a=3, c=0)
    case.prog.emit("TTL", a=7, b=1)
    case.prog.emit("HALT")
    case.ttl_delay[7] = 0
    case.end_pos.update({3: end3})
    case.end_state.update({2: G.LANE_HOLD, 3: G.LANE_IDLE})
    case.notes.append("record decided at tick %d, play ends at frame %d"
                      % (decided, play_end))
    return done + 40


def build_cam_accuracy(case):
    """Every lane moves in three random transports on a coupled two-pole
    calibration, and a record after each transport trims it, so that the
    later transports run with T nonzero. The codes are compared with the
    model's double path at x + T."""
    import bcy_cases_couple as couple
    case.cal = couple.coupled_two_pole(case)
    setup(case, gain=G.CAM_GAIN_ONE, err_max=2.0, trim_max=0.5, step=0.05)
    camera(case, 4.0 + case.rng.uniform(0.0, 3.0))
    rng = case.rng
    lanes = list(range(G.N_LANES))
    shapes = []
    place = {}
    for lane in lanes:
        shp = case.shape("lane%d" % lane, 24 * lane, 24 * lane + 23,
                         int(rng.integers(36, 60)),
                         float(rng.uniform(24.0, 38.0)))
        shapes.append(shp)
        place[lane] = shp.origin + shp.length // 2
        stray(case, lane, shp, random_offset(case, 0.4))

    frame = case.f0
    for _ in range(3):
        end = frame
        for lane in lanes:
            traj = G.random_trajectory(rng, shapes[lane], place[lane],
                                       int(rng.integers(300, 400)))
            end = max(end, case.start(lane, case.desc(shapes[lane],
                                                      "linear", traj),
                                      frame + lane))
            place[lane] = traj.endpoint
        for lane in lanes:
            cam_window(case, lane, end + 2)
        shot(case, end + 4, lanes)
        frame = end + 2 + ROUND_FRAMES
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in lanes})
    return frame + 20


def build_cam_throughput(case):
    """Every lane rests, takes a software target of its own, plays it and
    then moves for 10,000 frames with the trim on, with no underrun."""
    setup(case, gain=G.CAM_GAIN_ONE, err_max=2.0, trim_max=1.0, step=0.1)
    camera(case, 4.0 + case.rng.uniform(0.0, 3.0))
    rng = case.rng
    shapes = G.disjoint_shapes(case, 56, 40.0)
    first = case.f0
    start_at = first + 60
    last = 0
    writes = []
    for lane, shp in enumerate(shapes):
        a = shp.origin + int(rng.uniform(0.3, 0.7) * shp.length)
        b = shp.origin + int(rng.uniform(0.3, 0.7) * shp.length)
        d = G.prim(case, shp, "linear", G.glide(a, b, 20))
        case.start(lane, d, first + lane)
        writes.append(target_line(lane, float(rng.uniform(-0.9, 0.9)),
                                  16 * (first + 30) + 2 + 8 * lane))
        traj = G.random_trajectory(rng, shp, b, 10000)
        d = case.desc(shp, "linear", traj)
        last = max(last, case.start(lane, d, start_at))
    case.at_tick(16 * (first + 30) - 18, *writes)
    case.emit_actions()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    case.notes.append("all lanes move frames %d..%d with T nonzero" %
                      (start_at, start_at + 9999))
    return last + 40


def build_cam_arm_phases(case):
    """The armed starts of arm_phases over all 16 decision phases, with
    lane 0 trimmed by 0.3 um before the first arm, so that every armed
    start locates a trimmed position. The first arm comes 20 frames later
    than in arm_phases, because a queued arm holds off the correction."""
    import bcy_cases_couple as couple
    setup(case, gain=G.CAM_GAIN_ONE, err_max=2.0, trim_max=0.5, step=0.5)
    camera(case, 5.0)
    g = case.f0 + 10
    target_set(case, 16 * (g + 3) + 4, 0, 0.3)
    return couple.build_arm_phases(case, first_arm=30)


CASES = {
    "cam_converge": build_cam_converge,
    "cam_outcomes": build_cam_outcomes,
    "cam_latency": build_cam_latency,
    "cam_latency_slow": build_cam_latency_slow,
    "cam_swap_twice": build_cam_swap_twice,
    "cam_no_swap": build_cam_no_swap,
    "cam_reset_cam": build_cam_reset_cam,
    "cam_trim_chain": build_cam_trim_chain,
    "cam_no_margin": build_cam_no_margin,
    "cam_target_transport": build_cam_target_transport,
    "cam_merge_donor": build_cam_merge_donor,
    "cam_accuracy": build_cam_accuracy,
    "cam_throughput": build_cam_throughput,
    "cam_arm_phases": build_cam_arm_phases,
}

RANDOM_CASES = {}
