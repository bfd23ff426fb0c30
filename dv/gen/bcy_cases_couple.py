# ============================================================================
# bcy_cases_couple.py : crosstalk compensation cases
# ============================================================================

import numpy as np

import bcy_cases_more as more

# The generator module, set by bcy_gen.py when it loads the cases
G = None

# Coupling terms drawn for a realistic board: the nearest neighbors, the
# next ones, and electrodes 12 and 16 away across the trap
COUPLE_OFFSETS = (1, -1, 2, -2, 12, -12, 16, -16)
COUPLE_MAX = 6554
ROW_MAX = 26214

# Terms that name electrodes outside 0..191
OUTSIDE_TERMS = {0: (-1, -16), 1: (-2, -12), 190: (2, 16), 191: (1, 12)}


# ============================================================================
# Calibration
# ============================================================================

def rest_code(c):
    """Planned value, in whole codes, that the safe code stands for."""
    if c["gain"] == 0:
        return 0
    return int(round((c["safe"] - c["offset"]) * 32768 / c["gain"]))


def draw_terms(rng, e, offsets):
    """Four terms of electrode e, with the slot-edge and out-of-range
    terms in the first places."""
    picks = [int(d) for d in rng.choice(offsets, 4)]
    forced = list(OUTSIDE_TERMS.get(e, ()))
    if e % G.N_PIPES == G.N_PIPES - 1:
        forced.append(1)
    elif e % G.N_PIPES == 0:
        forced.append(-1)
    picks[:len(forced)] = forced[:4]
    coefs = [int(c) for c in rng.integers(-COUPLE_MAX, COUPLE_MAX + 1, 4)]
    total = sum(abs(c) for c in coefs)
    if total > ROW_MAX:
        coefs = [int(c * ROW_MAX / total) for c in coefs]
    return list(zip(picks, coefs))


def couple(cal, rng, offsets=COUPLE_OFFSETS):
    """A copy of cal with four coupling terms on every electrode and the
    rest value of each safe code."""
    out = []
    for e, c in enumerate(cal):
        c = dict(c)
        c["terms"] = draw_terms(rng, e, offsets)
        c["rest"] = rest_code(c)
        out.append(c)
    return out


def couple_rng(case, stream=3):
    """A stream of its own, so the coupling leaves the case's draws alone."""
    return np.random.default_rng([case.seed, stream])


def coupled_two_pole(case):
    return couple(more.two_pole_cal(case), couple_rng(case))


def coupled_cal(case):
    return couple(case.cal, couple_rng(case))


def uncoupled(cal):
    out = []
    for c in cal:
        c = dict(c)
        c["terms"] = [(d, 0) for d, _ in c["terms"]]
        out.append(c)
    return out


# ============================================================================
# Random motion
# ============================================================================

def build_accuracy_couple(case):
    case.keys["line_check"] = 1
    case.cal = coupled_two_pole(case)
    rng = case.rng
    last = 0
    for lane in range(G.N_LANES):
        shp = case.shape("lane%d" % lane, 24 * lane, 24 * lane + 23,
                         int(rng.integers(36, 60)),
                         float(rng.uniform(24.0, 38.0)))
        x = shp.origin + shp.length // 2
        frame = case.f0 + lane
        for _ in range(3):
            traj = G.random_trajectory(rng, shp, x,
                                       int(rng.integers(300, 500)))
            frame = case.start(lane, case.desc(shp, "linear", traj),
                               frame) + 16
            x = traj.endpoint
        last = max(last, frame)
    case.emit_actions()
    case.prog.emit("HALT")
    return last + 40


def build_throughput_couple(case):
    case.cal = coupled_two_pole(case)
    return G.build_throughput(case)


def build_reset_couple(case):
    case.cal = coupled_cal(case)
    return G.build_smoke(case)


# ============================================================================
# Resting lanes
# ============================================================================

def rest_all(case, g, skip=()):
    """Every lane not in skip holds its own 24 electrodes from frame g."""
    for lane in range(G.N_LANES):
        if lane in skip:
            continue
        lo = 24 * lane
        _, rest = more.rest_lane(case, lane, lo, lo + 23, lo + 11)
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=rest, start=g)


def build_rest_couple(case):
    g = case.f0 + 10
    x = G.elec_x
    case.keys["line_check"] = 1
    cal_a = coupled_two_pole(case)
    cal_b = couple(cal_a, couple_rng(case, 4))
    case.cal = cal_a

    # Both banks hold every table, bank 0 with the coupling of A last, so
    # P is 0 when the program runs
    case.bank_sets = [dict(bank=1, cal=cal_b, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    rest_all(case, g)
    lane3 = G.span_shape(case, "move3", 72, 95, 72, 95)
    out3 = G.prim(case, lane3, "linear", G.glide(x(83), x(91), 60))
    back3 = G.prim(case, lane3, "linear", G.glide(x(91), x(76), 80))
    again3 = G.prim(case, lane3, "linear", G.glide(x(76), x(84), 60))

    # Lane 3 moves beside lane 4, which rests on 96-119
    move = g + 10
    free = case.lane_cmd(3, "LANE_START", 16 * move, desc=out3, start=move)
    free = case.lane_cmd(3, "LANE_START", 16 * (free + 4), desc=back3,
                         start=free + 4)

    # Every lane rests when the swap is pushed, so it is applied at the
    # next sample point and the resting electrodes take B from that frame
    swap = free + 10
    case.at_tick(16 * swap + 2, more.push_swap())
    case.swaps.append((swap + 1, cal_b))
    case.at_tick(16 * (swap + 5) + 2, more.read_bank(1))

    # lane 3 moves again on B
    again = swap + 20
    done = case.lane_cmd(3, "LANE_START", 16 * again, desc=again3,
                         start=again, cal=cal_b)
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("bank B from frame %d" % (swap + 1))
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return done + 40


def build_restart_couple(case):
    g = case.f0 + 10
    x = G.elec_x
    case.keys["line_check"] = 1
    case.cal = coupled_two_pole(case)
    rest_all(case, g)
    lane3 = G.span_shape(case, "move3", 72, 95, 72, 95)
    lane4 = G.span_shape(case, "move4", 96, 119, 96, 119)
    long3 = G.prim(case, lane3, "linear", G.glide(x(83), x(76), 240))
    out4 = G.prim(case, lane4, "linear", G.glide(x(107), x(114), 40))
    back4 = G.prim(case, lane4, "linear", G.glide(x(114), x(101), 50))

    # Lane 4 ends a move and rests for eight frames while lane 3 moves
    # beside it, then starts again on the same electrodes
    move = g + 10
    done = case.lane_cmd(3, "LANE_START", 16 * move, desc=long3, start=move)
    free = case.lane_cmd(4, "LANE_START", 16 * (move + 20), desc=out4,
                         start=move + 20)
    again = free + 8
    end4 = case.lane_cmd(4, "LANE_START", 16 * again, desc=back4,
                         start=again)
    assert end4 < done
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return done + 40


def build_offsets_couple(case):
    g = case.f0 + 10
    x = G.elec_x
    case.keys["line_check"] = 1
    case.cal = couple(more.two_pole_cal(case), couple_rng(case),
                      offsets=(12, -12, 16, -16))
    rest_all(case, g, skip=(0, 7))

    # Lanes 0 and 7 move over the ends of the electrode range
    lane0 = G.span_shape(case, "move0", 0, 23, 0, 23)
    lane7 = G.span_shape(case, "move7", 168, 191, 168, 191)
    rest0 = G.prim(case, lane0, "linear", G.hold(x(4)))
    rest7 = G.prim(case, lane7, "linear", G.hold(x(187)))
    out0 = G.prim(case, lane0, "linear", G.glide(x(4), x(17), 80))
    back0 = G.prim(case, lane0, "linear", G.glide(x(17), x(2), 90))
    out7 = G.prim(case, lane7, "linear", G.glide(x(187), x(174), 70))
    back7 = G.prim(case, lane7, "linear", G.glide(x(174), x(189), 90))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=rest0, start=g)
    case.lane_cmd(7, "LANE_START", 16 * g, desc=rest7, start=g)
    move = g + 10
    done = 0
    for lane, first, second in ((0, out0, back0), (7, out7, back7)):
        free = case.lane_cmd(lane, "LANE_START", 16 * move, desc=first,
                             start=move)
        done = max(done, case.lane_cmd(lane, "LANE_START", 16 * free,
                                       desc=second, start=free))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return done + 40


# ============================================================================
# Split and merge, clamps from the compensation
# ============================================================================

def clamp_limits(case, frames, lanes, after, moving):
    """Window and step limits that the codes of two electrodes reach only
    through their coupling terms: the limit lies halfway between the
    uncoupled and the coupled extreme, at least 1.5 codes from each. The
    window limit is crossed first in frame moving or later."""
    wave = case.waveforms(frames)
    coupled = case.cal
    case.cal = uncoupled(coupled)
    plain = case.waveforms(frames)
    case.cal = coupled
    steps = []
    tops = []
    for e in lanes:
        w = wave[after:, e]
        p = plain[after:, e]
        if np.isnan(w).all():
            continue
        top_w, top_p = np.nanmax(w), np.nanmax(p)
        limit = int(np.floor((top_w + top_p) / 2))
        if np.nanmax(wave[after:moving, e]) < limit - 1:
            tops.append((top_w - top_p, e, limit))
        dw = np.nanmax(np.abs(np.diff(w, prepend=0.0)))
        dp = np.nanmax(np.abs(np.diff(p, prepend=0.0)))
        steps.append((dw - dp, e, int(np.floor((dw + dp) / 2))))
    step = max(steps)
    window = max((t for t in tops if t[1] != step[1]), default=(0, 0, 0))
    if step[0] < 3 or window[0] < 3:
        raise ValueError("no electrode clamps through its coupling alone")
    return window[1:], step[1:]


def build_split_merge_couple(case):
    g = case.f0 + 10
    x = G.elec_x
    case.cal = coupled_two_pole(case)
    rest_all(case, g, skip=(2, 3, 4))
    _, rest4 = more.rest_lane(case, 4, 72, 95, 83)
    late = g + 6
    shp = G.span_shape(case, "split", 96, 119, 96, 119)
    part_end = x(113)
    sp = G.prim(case, shp, "split", G.glide(x(107.5), x(101), 60),
                part=(108, 119, part_end))
    mg = G.prim(case, shp, "merge", G.glide(x(101), x(107.5), 60))
    hold = G.prim(case, shp, "linear", G.hold(x(107.5)))

    # Lane 2 holds 96-119 and splits with lane 3, which takes 108-119 at
    # the partner end and holds it beside the coupled electrodes of lane
    # 2. Lane 2 then merges it back. Lane 4 starts on 72-95 while lane 2
    # rests, so its electrodes leave their rest values in one frame.
    case.lane_cmd(4, "LANE_START", 16 * late, desc=rest4, start=late)
    case.lane_cmd(2, "LANE_START", 16 * g, desc=hold, start=g)
    move = g + 10
    settle = case.lane_cmd(2, "SPLIT", 16 * move, desc=sp, partner=3,
                           start=move)
    case.sets.append((3, settle, part_end))
    merge = settle + 20
    done = case.lane_cmd(2, "MERGE", 16 * merge, desc=mg, partner=3,
                         start=merge)
    case.emit_issued()
    case.prog.emit("HALT")
    frames = done + 40

    # A window limit and a step limit that only the compensation crosses.
    # The step electrode's offset first puts its resting code near zero,
    # so the step from the reset code stays under the limit.
    wave = case.waveforms(frames)
    for e in range(96, 120):
        c = case.cal[e]
        c["offset"] -= int(round(wave[g, e]))
        c["rest"] = rest_code(c)
    (window_e, window_max), (step_e, step_max) = clamp_limits(
        case, frames, range(96, 120), g, move)
    case.cal[window_e]["max"] = window_max
    case.cal[step_e]["step"] = step_max
    _, first = more.planned_codes(case, frames)
    want = {window_e: G.FLT_WINDOW_CLAMP, step_e: G.FLT_STEP_CLAMP}
    if {e: code for e, (_, code) in first.items()} != want:
        raise ValueError("clamps %s, planned %s" % (first, want))
    coupled = case.cal
    case.cal = uncoupled(coupled)
    _, plain = more.planned_codes(case, frames)
    case.cal = coupled
    if plain:
        raise ValueError("clamps %s without the coupling" % plain)
    more.expect_clamps(case, first)
    case.notes.append("window clamp on %d, step clamp on %d" %
                      (window_e, step_e))
    case.end_pos.update({3: part_end})
    case.end_state.update({2: G.LANE_HOLD, 3: G.LANE_IDLE, 4: G.LANE_HOLD})
    return frames


# ============================================================================
# Abort with coupling
# ============================================================================

def build_abort_couple(case):
    case.cal = coupled_cal(case)
    frames = G.build_abort_pass(case)

    # the pass case draws new safe codes, and the rest values follow them
    for c in case.cal:
        c["rest"] = rest_code(c)
    return frames


# ============================================================================
# Armed starts at every phase of the decision
# ============================================================================

ARM_RATES = (1, 64)


def build_arm_phases(case, first_arm=10):
    g = case.f0 + 10
    x = G.elec_x
    prog = case.prog
    shp = G.span_shape(case, "arm0", 24, 35, 24, 35)
    bright = G.prim(case, shp, "linear", G.hold(x(30)))
    dark = G.prim(case, shp, "linear", G.hold(x(30)))
    _, r2 = more.rest_lane(case, 2, 120, 131, 125)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=bright, start=g)
    case.lane_cmd(2, "LANE_START", 16 * g, desc=r2, start=g)

    # Channel p gates on the resting lane 2 with the gate delay that ends
    # its first interval at phase p. One photon in that interval decides
    # BRIGHT and none decides DARK, and either starts a hold of lane 0.
    for phase in range(16):
        case.zones[phase] = G.zone(2, x(124), x(126), 1 << 40, w1=400,
                                   w0=350, bright=40, dark=-300,
                                   gate_delay=(phase - G.END_TICK) % 16)
    frame = g + first_arm
    numbers = {}
    for rate in ARM_RATES:
        order = case.rng.permutation(16)
        for i, phase in enumerate(order):
            phase = int(phase)
            want = G.RES_BRIGHT if i % 2 else G.RES_DARK
            gate = case.zones[phase]["gate_delay"]
            numbers[phase] = numbers.get(phase, 0) + 1
            case.action(16 * frame, 16 * frame - 100, "WINDOW", a=phase,
                        imm=3)
            if want == G.RES_BRIGHT:
                case.photon(phase, 16 * frame + G.STROBE_TICK + gate + 4)
            result, end = case.window(phase, numbers[phase], frame, 3)
            assert result == want and end % 16 == phase
            free = case.lane_cmd(0, "LANE_ARM", 16 * frame,
                                 issue=16 * frame - 100,
                                 desc=(bright, dark),
                                 arm=(phase, 0, want),
                                 start=G.armed_start(end), rate=rate)
            frame = free + 6
    case.emit_issued()
    prog.emit("HALT")
    case.keys["latency_lane"] = 0
    case.end_state.update({0: G.LANE_HOLD, 2: G.LANE_HOLD})
    return frame + 10


# ============================================================================
# Calibration loads at the edge of their timing
# ============================================================================

EDGE_ROUNDS = 4
EDGE_MOVE_STEPS = 60
EDGE_FIRST = 168


def redrawn(base, rng):
    """base with new coupling and new safe codes, so every rest value moves
    as well."""
    out = []
    for c in couple(base, rng):
        c["safe"] = int(rng.integers(-100, 101))
        c["rest"] = rest_code(c)
        out.append(c)
    return out


def build_cal_edge_couple(case):
    g = case.f0 + 10
    x = G.elec_x
    rng = case.rng
    case.keys["line_check"] = 1
    base = more.two_pole_cal(case)
    cals = [redrawn(base, couple_rng(case, 10 + k))
            for k in range(EDGE_ROUNDS + 2)]
    content = {0: cals[0], 1: cals[1]}
    case.cal = cals[0]
    case.bank_sets = [dict(bank=1, cal=cals[1], descs=None),
                      dict(bank=0, cal=cals[0], descs=None)]

    # Lanes 0, 2 and 4 rest from g, lanes 1, 3 and 5 move all along, lane 7
    # moves once in each round and rests in between. Nothing owns 144-167,
    # so their neighbors see the rest values of bank P.
    for lane in (0, 2, 4, 7):
        lo = 24 * lane
        _, rest = more.rest_lane(case, lane, lo, lo + 23, lo + 11)
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=rest, start=g,
                      cal=cals[0])
    edge = G.span_shape(case, "edge7", 168, 191, 168, 191)
    edge_moves = (G.prim(case, edge, "linear",
                         G.glide(x(179), x(186), EDGE_MOVE_STEPS)),
                  G.prim(case, edge, "linear",
                         G.glide(x(186), x(179), EDGE_MOVE_STEPS)))

    # Round schedule. Lane 7 latches the playing bank before each swap and
    # plays across it, so the next load into that bank waits at the head
    # of the queue for its last settle frame F and starts in tick
    # 16(F + 2) + 1, before the strobe of frame F. Its first descriptor
    # rewrites lane 7's own electrodes, so its first words land close
    # behind the last reads of frame F.
    swaps = [g + 30]
    case.at_tick(16 * (swaps[0] - 1) + 2, more.push_swap())
    case.swaps.append((swaps[0], content[1]))
    playing = 1
    lane7 = []
    loads = []
    for k in range(EDGE_ROUNDS + 1):
        s = swaps[-1]
        fill = playing ^ 1
        case.at_tick(16 * (s + 2) + 2, more.read_bank(playing))

        # the last move plays the words loaded last
        if k == EDGE_ROUNDS:
            start = s + 16
            lane7.append(case.lane_cmd(7, "LANE_START", 16 * start,
                                       desc=edge_moves[k % 2], start=start,
                                       cal=content[playing]))
            break
        start = s - 4
        free = case.lane_cmd(7, "LANE_START", 16 * start,
                             desc=edge_moves[k % 2], start=start,
                             cal=content[fill])
        lane7.append(free)

        # Every round but the last reloads the whole bank. The last loads
        # lane 7's electrodes only and is swapped in after a tighter bound,
        # two ticks a word.
        new = cals[k + 2]
        words = G.cal_words(new)
        parts = [(EDGE_FIRST, words[EDGE_FIRST:])]
        if k < EDGE_ROUNDS - 1:
            parts.append((0, words[:EDGE_FIRST]))
            merged = list(new)
        else:
            merged = list(content[fill][:EDGE_FIRST]) + new[EDGE_FIRST:]
        begin = 16 * (free + 1) + 1
        items = [dict(table=G.TBL_CAL, bank=fill, first=first, data=data)
                 for first, data in parts]
        items[0]["hold"] = begin
        case.at_tick(16 * (s + 4) + 2, *items)
        n_words = sum(len(data) for _, data in parts)
        if k < EDGE_ROUNDS - 1:
            bound = begin + 2 + 12 * 4 + 3 * n_words
        else:
            bound = begin + 14 + 2 * n_words

        # The queue is checked empty a frame before the swap is pushed, so
        # a load still running fails here and not in the codes
        check = -(-(bound - 2) // 16)
        case.at_tick(16 * check + 2,
                     more.read(G.REG_DMA_STATUS,
                               G.H["DMA_STATUS_COUNT_MASK"], 0))
        case.at_tick(16 * (check + 1) + 2, more.push_swap())
        content[fill] = merged
        swaps.append(check + 2)
        case.swaps.append((check + 2, merged))
        loads.append((begin, fill, s, free))
        playing = fill
    last = swaps[-1] + 70

    # Lanes 1, 3 and 5 glide back and forth. No command is taken within
    # three frames of a swap, so the bank it latches is never in doubt.
    def playing_at(tick):
        bank, cal = 0, cals[0]
        for s, swapped in case.swaps:
            if tick > 16 * s + 1:
                bank, cal = bank ^ 1, swapped
        return bank, cal

    def near_swap(tick):
        return any(abs(tick - 16 * s) < 48 for s, _ in case.swaps)

    done = max(lane7)
    for lane in (1, 3, 5):
        lo = 24 * lane
        shp = G.span_shape(case, "move%d" % lane, lo, lo + 23, lo, lo + 23)
        steps = [int(rng.integers(18, 35)) for _ in range(2)]
        moves = (G.prim(case, shp, "linear",
                        G.glide(x(lo + 5), x(lo + 18), steps[0])),
                 G.prim(case, shp, "linear",
                        G.glide(x(lo + 18), x(lo + 5), steps[1])))
        _, hold = more.rest_lane(case, lane, lo, lo + 23, lo + 5)
        frame = max(g + 4 + lane,
                    case.lane_cmd(lane, "LANE_START", 16 * g, desc=hold,
                                  start=g, cal=cals[0]))
        i = 0
        while frame < last - 40:
            take = 16 * frame - G.LEAD_TICKS + 3
            if near_swap(take):
                frame += 2
                continue
            bank, cal = playing_at(take)
            free = case.lane_cmd(lane, "LANE_START", 16 * frame,
                                 desc=moves[i % 2], start=frame, cal=cal)

            # its reference must end no later than lane 7's
            for begin, into, since, free7 in loads:
                if bank == into and take < 16 * since and free > free7:
                    raise ValueError("lane %d holds the load at tick %d" %
                                     (lane, begin))
            done = max(done, free)
            frame = free
            i += 1
    case.emit_issued()
    case.prog.emit("HALT")
    for (begin, _, _, _), swap in zip(loads, swaps[1:]):
        case.notes.append("load starts in tick %d, swap at frame %d" %
                          (begin, swap))
    case.keys["cal_margin"] = G.CAL_MARGIN
    case.end_state.update({lane: G.LANE_HOLD for lane in (0, 1, 2, 3, 4, 5,
                                                          7)})
    return done + 30


# ============================================================================
# Calibration load ends placed by the testbench
# ============================================================================

def cal_placed(case, first, fast):
    """Lane 7 plays bank 0 across a swap, and a load of electrodes first to
    191 into bank 0 waits for its last settle frame, with a swap pushed
    behind it. The testbench accepts the load's last beat 6 ticks before
    the first sample point that the host memory's bound allows, the latest
    beat for a swap there. With fast, the first burst is answered at once,
    so the first word is written at the earliest tick after the reference
    ends."""
    g = case.f0 + 10
    x = G.elec_x
    case.keys["line_check"] = 1
    case.keys["cal_margin"] = G.CAL_MARGIN
    base = more.two_pole_cal(case)
    cals = [redrawn(base, couple_rng(case, 30 + k)) for k in range(3)]
    case.cal = cals[0]
    case.bank_sets = [dict(bank=1, cal=cals[1], descs=None),
                      dict(bank=0, cal=cals[0], descs=None)]

    for lane in (0, 2, 4, 7):
        lo = 24 * lane
        _, rest = more.rest_lane(case, lane, lo, lo + 23, lo + 11)
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=rest, start=g,
                      cal=cals[0])
    edge = G.span_shape(case, "edge7", 168, 191, 168, 191)
    moves = (G.prim(case, edge, "linear",
                    G.glide(x(179), x(186), EDGE_MOVE_STEPS)),
             G.prim(case, edge, "linear",
                    G.glide(x(186), x(179), EDGE_MOVE_STEPS)))

    # Bank 1 plays from the first swap, and lane 7 takes its move on bank 0
    # before it
    first_swap = g + 30
    case.at_tick(16 * (first_swap - 1) + 2, more.push_swap())
    case.swaps.append((first_swap, cals[1]))
    free = case.lane_cmd(7, "LANE_START", 16 * (first_swap - 4),
                         desc=moves[0], start=first_swap - 4, cal=cals[0])

    # The load starts in the tick after the sample point that follows the
    # one ending lane 7's reference
    words = G.cal_words(cals[2])[first:]
    begin = 16 * (free + 1) + 1
    before = begin + 2 + 48 + 3 * (len(words) - 1)
    swap = -(-(before + 1 + 6) // 16)
    beat = 16 * swap - 6
    merged = list(cals[0][:first]) + list(cals[2][first:])
    case.at_tick(16 * (first_swap + 4) + 2,
                 dict(table=G.TBL_CAL, bank=0, first=first, data=words,
                      hold=begin, fast=fast),
                 more.push_swap())
    case.at_tick(16 * (swap - 2) + 2, more.read_bank(1), "D %d" % beat)
    case.swaps.append((swap, merged))
    case.at_tick(16 * (swap + 1) + 2, more.read_bank(0))
    case.notes.append("load starts in tick %d, last beat in tick %d, swap "
                      "at frame %d" % (begin, beat, swap))

    # lane 7 rests on the new words through the swap and then moves on them
    done = case.lane_cmd(7, "LANE_START", 16 * (swap + 16), desc=moves[1],
                         start=swap + 16, cal=merged)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in (0, 2, 4, 7)})
    return done + 30


def build_cal_late_couple(case):
    return cal_placed(case, EDGE_FIRST, False)


def build_cal_early_couple(case):
    return cal_placed(case, 176, True)


# ============================================================================
# Swaps queued directly behind calibration loads
# ============================================================================

BEHIND_WORDS = (24, 96, 192)
BEHIND_RESTERS = (0, 2, 4, 6)
BEHIND_MOVERS = (1, 3, 5, 7)
BEHIND_PUSH_OPS = 6


def behind_window(push, words):
    """Earliest and latest frame from which a swap pushed directly behind a
    load of words words in a group at tick push can be playing. At best the
    push is performed at push + 2, the first address leaves two ticks later,
    the first beat comes a tick after it and one a tick follows, and the
    swap waits 6 ticks after the last. The latest allows 12 ticks a register
    operation, 48 ticks for the bursts in flight and 3 ticks a word."""
    early = push + 2 + 2 + 1 + (words - 1) + 6
    late = push + 2 + 12 * BEHIND_PUSH_OPS + 2 + 48 + 3 * words + 6
    return -(-early // 16), -(-late // 16) + 1


def build_swap_behind_load_couple(case):
    g = case.f0 + 10
    x = G.elec_x
    case.keys["line_check"] = 1
    base = more.two_pole_cal(case)
    cals = [redrawn(base, couple_rng(case, 20 + k))
            for k in range(len(BEHIND_WORDS) + 2)]
    content = {0: cals[0], 1: cals[1]}
    case.cal = cals[0]
    case.bank_sets = [dict(bank=1, cal=cals[1], descs=None),
                      dict(bank=0, cal=cals[0], descs=None)]

    # every lane holds its own 24 electrodes first, so every electrode has
    # history before the first load
    shapes = {}
    spot = {}
    for lane in range(G.N_LANES):
        lo = 24 * lane
        shapes[lane] = G.span_shape(case, "behind%d" % lane, lo, lo + 23,
                                    lo, lo + 23)
        spot[lane] = 11
        rest = G.prim(case, shapes[lane], "linear", G.hold(x(lo + 11)))
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=rest, start=g,
                      cal=cals[0])

    def glide(lane, frame, until, cal):
        """A move of lane from frame that is evaluated through frame
        until, ending on the other of its two spots."""
        lo = 24 * lane
        steps = until + 1 - frame - G.SETTLE_FRAMES
        there = 17 if spot[lane] == 11 else 11
        desc = G.prim(case, shapes[lane], "linear",
                      G.glide(x(lo + spot[lane]), x(lo + there), steps))
        spot[lane] = there
        return case.lane_cmd(lane, "LANE_START", 16 * frame, desc=desc,
                             start=frame, cal=cal)

    # Each round pushes a load of the fill bank and a swap behind it. The
    # resting lanes hold up to the earliest frame in which the swap can
    # show, so their electrodes rest on the playing bank's record until
    # then, and every lane is evaluated on the bank it latched before the
    # push until the latest such frame. All of them rest on the new bank
    # afterwards. Every command is taken outside the swap's window.
    playing = 0
    push = g + 24
    done = g
    for k, words in enumerate(BEHIND_WORDS):
        fill = playing ^ 1
        new = cals[k + 2]
        merged = list(new[:words]) + list(content[fill][words:])
        tick = 16 * push + 2
        first, last = behind_window(tick, words)
        ends = []
        for lane in BEHIND_MOVERS:
            ends.append(glide(lane, push - 3, last + 1, content[playing]))
        for lane in BEHIND_RESTERS:
            ends.append(glide(lane, first, last + 1, content[playing]))
        case.at_tick(tick,
                     dict(table=G.TBL_CAL, bank=fill, first=0,
                          data=G.cal_words(new)[:words]),
                     more.push_swap())
        case.at_tick(16 * (first - 1) + 2, more.read_bank(playing))
        case.at_tick(16 * (last + 2) + 2, more.read_bank(fill))
        case.swaps.append((first, merged))
        case.notes.append("%d words pushed at frame %d, swap from frame %d "
                          "to %d" % (words, push, first, last))
        content[fill] = merged
        playing = fill
        done = max(ends)

        # the next round's commands leave the sequencer LEAD_TICKS ahead
        # of their start, after this swap's window
        push = max(done + 8, last + 4 + -(-G.LEAD_TICKS // 16) + 3)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({lane: G.LANE_HOLD for lane in range(G.N_LANES)})
    return done + 40


CASES = {
    "rest_couple": build_rest_couple,
    "restart_couple": build_restart_couple,
    "abort_couple": build_abort_couple,
    "offsets_couple": build_offsets_couple,
    "split_merge_couple": build_split_merge_couple,
    "arm_phases": build_arm_phases,
    "cal_edge_couple": build_cal_edge_couple,
    "swap_behind_load_couple": build_swap_behind_load_couple,
    "cal_late_couple": build_cal_late_couple,
    "cal_early_couple": build_cal_early_couple,
}

RANDOM_CASES = {
    "accuracy_couple": build_accuracy_couple,
    "throughput_couple": build_throughput_couple,
    "reset_couple": build_reset_couple,
}
