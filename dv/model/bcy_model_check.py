#!/usr/bin/env python3
# ============================================================================
# bcy_model_check.py : reference model checks against independent code
# ============================================================================

import argparse
import ctypes
import os
import random
import shutil
import subprocess
import sys
from fractions import Fraction

import numpy as np
from scipy.signal import lfilter

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
U_ONE = 1 << 20
N_ELEC = 192
RES_BRIGHT = 2
RES_ABORTED = 6
TBL_CAL = 4
REG_STATUS = 0x0008
MASK64 = (1 << 64) - 1
RATES = [1, 3, 16, 37, 64]

# Cases checked again with crosstalk terms added to every calibration word
COUPLE_CASES = ["abort_pass", "abort_swap", "accuracy_two_pole",
                "clamp_two_pole", "lanes8", "settle_two_pole", "split_merge"]
COUPLE_MAX = 4000

# Line filter check of the interface specification, section 4.6
LINE_TOLERANCE = 0.55
LINE_SKIP = 28


class Checks:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= 30:
                print("FAIL: %s" % what)


def build_model(build):
    lib = os.path.join(build, "libbcy_model.so")
    subprocess.check_call(["gcc", "-std=c11", "-O2", "-Wall", "-Wextra",
                           "-Werror", "-shared", "-fPIC",
                           os.path.join(HERE, "bcy_model.c"),
                           os.path.join(HERE, "bcy_model_cam.c"), "-o", lib])
    model = ctypes.CDLL(lib)
    model.bcy_model_value.restype = ctypes.c_double
    model.bcy_model_end_pos.restype = ctypes.c_int64
    model.bcy_model_horner.restype = ctypes.c_int64
    model.bcy_model_horner.argtypes = [ctypes.c_int] * 5
    model.bcy_model_locate.argtypes = [ctypes.c_int64] * 5 + [
        ctypes.c_int, ctypes.c_int, ctypes.POINTER(ctypes.c_int),
        ctypes.POINTER(ctypes.c_int)]
    model.bcy_model_post.argtypes = [ctypes.c_int64] * 3 + \
        [ctypes.c_int] * 10 + [ctypes.POINTER(ctypes.c_int)]
    model.bcy_model_lane_pos.argtypes = [
        ctypes.c_int, ctypes.c_int, ctypes.POINTER(ctypes.c_int64),
        ctypes.POINTER(ctypes.c_int64)]
    model.bcy_model_mix.restype = ctypes.c_int64
    model.bcy_model_mix.argtypes = [
        ctypes.c_int, ctypes.c_int64, ctypes.POINTER(ctypes.c_int64),
        ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)]
    model.bcy_model_term.argtypes = [ctypes.c_int] * 3 + [
        ctypes.POINTER(ctypes.c_int)] * 2
    model.bcy_model_reg_read.argtypes = [
        ctypes.c_int, ctypes.c_int64, ctypes.POINTER(ctypes.c_int)]
    model.bcy_model_traj.restype = ctypes.c_int64
    model.bcy_model_traj.argtypes = [
        ctypes.POINTER(ctypes.c_int64), ctypes.c_int, ctypes.c_int,
        ctypes.c_int64, ctypes.c_int, ctypes.POINTER(ctypes.c_int64),
        ctypes.POINTER(ctypes.c_int)]
    return model


# ============================================================================
# Unit arithmetic
# ============================================================================

def grid(pitch):
    for sh in range(128):
        recip = (1 << sh) // pitch
        if (1 << 31) <= recip < (1 << 32):
            return sh, recip
    raise ValueError(pitch)


def locate_spec(x, x0, pitch, length, recip, sh, n):
    """The specification's locate, written again in Python integers."""
    dx = x - x0
    if dx < 0:
        return 0, 0, 1
    if dx > length:
        return n, 0, 1
    t = dx * recip
    q = t >> sh
    f = ((t + (1 << (sh - 21))) >> (sh - 20)) - q * U_ONE
    if dx >= (q + 1) * pitch:
        k, u = q + 1, 0
    else:
        k, u = q, min(f, U_ONE - 1)
    if k >= n:
        k, u = n, 0
    return k, u, 0


def check_locate(model, checks, rng, count):
    for i in range(count):
        bits = rng.randint(1, 50)
        pitch = rng.randint(1 << (bits - 1), (1 << bits) - 1) if bits > 1 \
            else rng.randint(1, 3)
        n = rng.choice([1, 1023, rng.randint(2, 1022)])
        while pitch * n > (1 << 60):
            pitch >>= 1
        pitch = max(pitch, 1)
        x0 = rng.randint(-(1 << 61), 1 << 61)
        length = pitch * n
        sh, recip = grid(pitch)
        kind = rng.randint(0, 6)
        kn = rng.randint(0, n)
        x = {0: x0 + kn * pitch, 1: x0 + max(kn, 1) * pitch - 1,
             2: x0, 3: x0 + length, 4: x0 - 1, 5: x0 + length + 1}.get(
                 kind, x0 + rng.randint(0, length))
        k = ctypes.c_int()
        u = ctypes.c_int()
        out = model.bcy_model_locate(x, x0, pitch, length, recip, sh, n,
                                     ctypes.byref(k), ctypes.byref(u))
        want = locate_spec(x, x0, pitch, length, recip, sh, n)
        checks.check((k.value, u.value, out) == want,
                      "locate x=%d x0=%d P=%d N=%d: %s, spec %s" %
                      (x, x0, pitch, n, (k.value, u.value, out), want))

        # against the exact segment and fraction
        dx = x - x0
        if 0 <= dx <= length:
            kk = min(dx // pitch, n)
            frac = Fraction(dx - kk * pitch, pitch) if kk < n else Fraction(0)
            checks.check(k.value == kk and abs(u.value - frac * U_ONE) <= 1,
                         "locate x=%d: k=%d u=%d, exact k=%d u=%.3f" %
                         (x, k.value, u.value, kk, float(frac * U_ONE)))
            if kind == 0:
                checks.check(u.value == 0 and k.value == kn,
                             "on knot %d gives k=%d u=%d" %
                             (kn, k.value, u.value))
            if kind == 1 and pitch > 1 << 21:
                checks.check(k.value == max(kn, 1) - 1 and
                             u.value == U_ONE - 1,
                             "below knot %d gives k=%d u=%d" %
                             (max(kn, 1), k.value, u.value))


def floor_shift(v, sh):
    return v >> sh


def check_horner(model, checks, rng, count):
    lo = -(1 << 23)
    hi = (1 << 23) - 1
    for i in range(count):
        a, b, c, d = [rng.choice([lo, hi, 0, rng.randint(lo, hi)])
                      for _ in range(4)]
        u = rng.choice([0, U_ONE - 1, rng.randint(0, U_ONE - 1)])
        t3 = floor_shift(d * u, 16)
        t2 = floor_shift((t3 + (c << 4)) * u, 20)
        t1 = floor_shift((t2 + (b << 4)) * u, 20)
        h = t1 + (a << 4)
        got = model.bcy_model_horner(a, b, c, d, u)
        checks.check(got == h, "horner %d %d %d %d u=%d: %d, spec %d" %
                     (a, b, c, d, u, got, h))
        tt = Fraction(u, U_ONE)
        exact = (Fraction(a) + tt * (b + tt * (c + tt * d))) / 256
        checks.check(abs(Fraction(got, 4096) - exact) < Fraction(3, 4096),
                     "horner truncation error %f codes" %
                     float(Fraction(got, 4096) - exact))


# ============================================================================
# Trajectory
# ============================================================================

def signed64(v):
    v &= MASK64
    return v - (1 << 64) if v >> 63 else v


def jump(x, d1, d2, d3, k):
    """k fine steps at once, with the binomial form of the specification."""
    c2 = k * (k - 1) // 2
    c3 = k * (k - 1) * (k - 2) // 6
    return ((x + k * d1 + c2 * d2 + c3 * d3) & MASK64,
            (d1 + k * d2 + c2 * d3) & MASK64,
            (d2 + k * d3) & MASK64, d3)


def play_spec(segs, rate, start):
    """Positions and jumps of each frame under the four rules, with a
    crossing only into a segment already read: the first two frames read
    what they need, later ones one segment a frame up to two ahead."""
    x = start & MASK64
    d1 = d2 = d3 = 0
    index = 0
    left = 0
    read = min(len(segs), 2)
    frame = 0
    pos = [x]
    steps = []
    while True:
        while left == 0 and index < len(segs):
            d1, d2, d3, left = segs[index]
            index += 1
        if left == 0:
            return pos, steps
        if frame < 2:
            read = max(read, index)
        a = min(rate, left)
        x, d1, d2, d3 = jump(x, d1, d2, d3, a)
        left -= a
        k = a
        if a < rate and index < len(segs) and (frame < 2 or index < read):
            d1, d2, d3, n = segs[index]
            index += 1
            b = min(rate - a, n)
            x, d1, d2, d3 = jump(x, d1, d2, d3, b)
            left = n - b
            k += b
        if frame < 2:
            read = max(read, index)
        if frame >= 1:
            read = min(read + 1, index + 2)
        frame += 1
        pos.append(x)
        steps.append(k)


def fine_steps(segs, start):
    """Every fine-step position, one step at a time."""
    x = start & MASK64
    out = [x]
    for d1, d2, d3, n in segs:
        for _ in range(n):
            x = (x + d1) & MASK64
            d1 = (d1 + d2) & MASK64
            d2 = (d2 + d3) & MASK64
            out.append(x)
    return out


def random_segments(rng, rate, legal):
    count = rng.randint(1, 6)
    segs = []
    for i in range(count):
        last = i == count - 1
        if legal and not last:
            n = rng.randint(rate, 3 * rate + 2)
        else:
            n = rng.choice([1, max(1, rate - 1), rate, rate + 1,
                            rng.randint(1, 3 * rate + 2)])
        wide = rng.random() < 0.3
        bits = 63 if wide else rng.choice([20, 40, 52])
        d = [rng.randint(-(1 << bits), (1 << bits) - 1) & MASK64
             for _ in range(3)]
        segs.append((d[0], d[1], d[2], n))
    return segs


def check_traj(model, checks, rng, count):
    """The model's frame positions against the jump formula under the
    per-frame rules, and both against single fine steps."""
    shorts = 0
    for i in range(count):
        rate = rng.choice(RATES + [rng.randint(1, 64)])
        legal = rng.random() < 0.6
        segs = random_segments(rng, rate, legal)
        start = rng.randint(-(1 << 62), 1 << 62)
        pos, steps = play_spec(segs, rate, start)
        total = sum(n for _, _, _, n in segs)
        frames = len(steps)
        flat = (ctypes.c_int64 * (4 * len(segs)))(
            *[signed64(v) for seg in segs for v in seg])
        room = frames + 3
        got_pos = (ctypes.c_int64 * room)()
        got_steps = (ctypes.c_int * room)()
        got = model.bcy_model_traj(flat, len(segs), rate, start, room,
                                   got_pos, got_steps)
        want_pos = [signed64(x) for x in pos] + [signed64(pos[-1])] * 2
        want_steps = steps + [0] * 3
        what = "trajectory %d at r=%d, n=%s" % (i, rate,
                                                 [s[3] for s in segs])
        checks.check(got == frames, "%s: model S=%d, spec %d" %
                     (what, got, frames))
        checks.check(list(got_pos) == want_pos and
                     list(got_steps) == want_steps,
                     "%s: model positions or jumps differ, jumps %s, spec %s"
                     % (what, list(got_steps), want_steps))

        # each frame lands on the fine-step position after its steps
        fine = fine_steps(segs, start)
        taken = [0]
        for k in steps:
            taken.append(taken[-1] + k)
        checks.check(taken[-1] == total and
                     all(fine[t] == x for t, x in zip(taken, pos)),
                     "%s: jumps leave the fine-step sequence" % what)

        # legal tables take r steps in every frame but the last
        short = [m for m, k in enumerate(steps[:-1]) if k < rate]
        if legal:
            checks.check(not short and frames == -(-total // rate),
                         "%s: S=%d for T=%d, short frames %s" %
                         (what, frames, total, short))
        shorts += bool(short)
    checks.check(shorts > 0, "trajectory check has no short frame")


def case_trajectories(case_dir):
    """Planned starts with their segments, start position and rate. A
    descriptor number names different words in the two banks of a swap
    case. The descriptor is taken by its number when its start and end
    positions agree with the plan, else by both positions, else by its
    number and start, else by its start alone."""
    tables = os.path.join(case_dir, "tables")
    segs = {}
    with open(os.path.join(tables, "seg.txt")) as fp:
        for line in fp:
            i, d1, d2, d3, n = [int(v) for v in line.split()]
            segs[i] = (d1 & MASK64, d2 & MASK64, d3 & MASK64, n)
    descs = []
    with open(os.path.join(tables, "desc.txt")) as fp:
        for line in fp:
            f = line.split()
            first, count = [int(v) for v in f[f.index("seg") + 1].split("+")]
            descs.append((int(f[0]), int(f[f.index("start") + 1]) & MASK64,
                          int(f[f.index("end") + 1]) & MASK64,
                          [segs[first + i] for i in range(count)]))
    out = []
    with open(os.path.join(case_dir, "plan.txt")) as fp:
        for line in fp:
            f = line.split()
            if f[0] != "start":
                continue
            rate = int(f[f.index("rate") + 1]) if "rate" in f else 1
            start = int(f[f.index("start", 1) + 1], 16)
            end = int(f[f.index("end") + 1], 16)
            same = [d for d in descs if d[1] == start]
            both = [d for d in same if d[2] == end]
            number = [d for d in same if d[0] == int(f[4])]
            found = [d for d in both if d in number] or both or number or \
                same
            out.append(dict(lane=int(f[2]), frame=int(f[8]),
                            steps=int(f[10]), rate=rate, start=start,
                            segs=found[0][3] if found else None))
    return out


def check_positions(model, checks, case_dir, name):
    """Every planned start's frame positions and velocities in the model
    against the four rules played here. A start planned with fewer frames
    than it has is cut by an abort, and keeps its position with zero
    velocity from there."""
    frames = model.bcy_model_frames()
    pos = ctypes.c_int64()
    vel = ctypes.c_int64()
    compared = 0
    for st in case_trajectories(case_dir):
        checks.check(st["segs"] is not None, "%s: lane %d from frame %d "
                     "has no descriptor with its start position" %
                     (name, st["lane"], st["frame"]))
        if st["segs"] is None:
            continue
        want, steps = play_spec(st["segs"], st["rate"], st["start"])
        what = "%s: lane %d from frame %d at r=%d" % (name, st["lane"],
                                                       st["frame"],
                                                       st["rate"])
        cut = st["steps"] if st["steps"] < len(steps) else None
        checks.check(len(steps) == st["steps"] or cut is not None,
                     "%s: S=%d, planned %d" % (what, len(steps),
                                              st["steps"]))
        want += [want[-1]] * 2
        bad = []
        for m, x in enumerate(want):
            f = st["frame"] + m
            if f >= frames:
                break
            model.bcy_model_lane_pos(f, st["lane"], ctypes.byref(pos),
                                     ctypes.byref(vel))
            got_x = pos.value & MASK64
            got_v = vel.value & MASK64
            if cut is not None and m >= cut:
                x = want[cut]
                step = 0
            else:
                step = (want[m + 1] - x) & MASK64 if m < len(steps) else 0
            if cut is not None and m > cut + 2:
                break
            ok = got_x == x and got_v == step
            if not ok:
                bad.append(f)
            compared += 1
        checks.check(not bad, "%s: position or velocity differs in frames "
                     "%s" % (what, bad[:8]))
    return compared


def check_post(model, checks, rng, count):
    """Three taps with the depth rule, against Python integers, with taps
    that sum to one, the format's extremes and taps of any sum."""
    tap_lo = -(1 << 20)
    tap_hi = (1 << 20) - 1
    for i in range(count):
        h = rng.choice([rng.randint(-(1 << 29), 1 << 29),
                        -(1 << 29), 1 << 29])
        hp1 = rng.randint(-(1 << 29), 1 << 29)
        hp2 = rng.randint(-(1 << 29), 1 << 29)
        depth = rng.randint(0, 2)
        kind = rng.randint(0, 3)
        if kind == 0:
            f0 = rng.randint(1 << 15, 1 << 19)
            f2 = rng.randint(0, 9 << 15)
            f1 = (1 << 15) - f0 - f2
        elif kind == 1:
            f0, f1, f2 = rng.choice([(16 << 15, -24 << 15, 9 << 15),
                                     (tap_hi, tap_lo, 0),
                                     (tap_lo, tap_hi, tap_lo)])
        else:
            f0, f1, f2 = [rng.randint(tap_lo, tap_hi) for _ in range(3)]
        if kind == 3:
            f2 = 0
        gain = rng.randint(0, 65535)
        offset = rng.randint(-32768, 32767)
        lo = rng.randint(-32768, 32767)
        hi = rng.randint(lo, 32767)
        last = rng.randint(-32768, 32767)
        step = rng.randint(0, 4095)
        q1 = hp1 if depth >= 1 else h
        q2 = hp2 if depth >= 2 else q1
        y = (f0 * h + f1 * q1 + f2 * q2) >> 15
        z = ((gain * y) >> 15) + (offset << 12)
        r = (z + 2048) >> 12
        c1 = min(max(r, lo), hi)
        c2 = min(max(c1, last - step), last + step)
        flag = 1 if c1 != r else (2 if c2 != c1 else 0)
        clamp = ctypes.c_int()
        got = model.bcy_model_post(h, hp1, hp2, depth, f0, f1, f2, gain,
                                   offset, lo, hi, last, step,
                                   ctypes.byref(clamp))
        checks.check((got, clamp.value) == (c2, flag),
                     "post: %s, spec %s" % ((got, clamp.value), (c2, flag)))


def check_mix(model, checks, rng, count):
    """Four neighbor terms against Python integers: every offset code,
    electrodes at slot edges and at both ends of the array, terms off the
    array, repeated neighbors and the extremes of c and n."""
    n_lo = -(1 << 35)
    n_hi = (1 << 35) - 1
    edges = [0, 1, 15, 16, 17, 95, 96, 175, 176, 190, 191]
    codes_seen = set()
    for i in range(count):
        elec = rng.choice([rng.randint(0, N_ELEC - 1), rng.choice(edges),
                           16 * rng.randint(0, 11) + rng.choice([0, 15])])
        mode = rng.randint(0, 3)
        if mode == 0:
            neighbor = [rng.choice([n_lo, n_hi]) for _ in range(N_ELEC)]
        elif mode == 1:
            neighbor = [rng.randint(-(1 << 16), 1 << 16) << 12
                        for _ in range(N_ELEC)]
        else:
            neighbor = [rng.randint(n_lo, n_hi) for _ in range(N_ELEC)]
        codes = [(4 * i + t) % 32 if i < 64 else rng.randint(0, 31)
                 for t in range(4)]
        if rng.randint(0, 7) == 0:
            codes[1] = codes[0]
        coef = [rng.choice([-32768, 32767, rng.randint(-32768, 32767), 0])
                if mode == 0 else rng.randint(-32768, 32767)
                for _ in range(4)]
        h = rng.choice([n_lo, n_hi, rng.randint(n_lo, n_hi)])
        total = 0
        for k, c in zip(codes, coef):
            d = k + 1 if k < 16 else k - 32
            if 0 <= elec + d < N_ELEC:
                total += c * neighbor[elec + d]
            codes_seen.add(k)
        want = h + (total >> 17)
        got = model.bcy_model_mix(elec, h,
                                  (ctypes.c_int64 * N_ELEC)(*neighbor),
                                  (ctypes.c_int * 4)(*codes),
                                  (ctypes.c_int * 4)(*coef))
        checks.check(got == want and -(1 << 36) <= want < (1 << 36),
                     "mix: electrode %d codes %s coefficients %s h %d: %d, "
                     "spec %d" % (elec, codes, coef, h, got, want))
    checks.check(len(codes_seen) == 32, "mix: every offset code is used")


# ============================================================================
# Cases
# ============================================================================

def plan(case_dir):
    starts = []
    expect = []
    with open(os.path.join(case_dir, "plan.txt")) as fp:
        for line in fp:
            f = line.split()
            if f[0] == "start":
                starts.append(dict(lane=int(f[2]), frame=int(f[8]),
                                   end=int(f[16], 16)))
            elif f[0] == "expect":
                expect.append((f[1], [int(v, 0) for v in f[2:]]))
    return starts, expect


def case_poles(case_dir):
    """Poles of each electrode's records, from poles.txt and the
    calibration loads of tables/loads.txt."""
    listed = {}
    with open(os.path.join(case_dir, "poles.txt")) as fp:
        for line in fp:
            word, p1, p2 = line.split()
            listed[int(word)] = (float(p1), float(p2))
    poles = [set() for _ in range(N_ELEC)]
    with open(os.path.join(case_dir, "tables", "loads.txt")) as fp:
        for line in fp:
            f = line.split()
            table, first, offset, length = (int(f[1]), int(f[5]), int(f[7]),
                                            int(f[9]))
            if table != TBL_CAL:
                continue
            for i in range(length):
                poles[first + i].add(listed[offset + i])
    return poles


def case_coupled(case_dir):
    """Electrodes with a coupling coefficient in any calibration record
    that the case loads."""
    with open(os.path.join(case_dir, "host.hex")) as fp:
        host = [int(line, 16) for line in fp if line.strip()]
    coupled = set()
    with open(os.path.join(case_dir, "tables", "loads.txt")) as fp:
        for line in fp:
            f = line.split()
            first, word, length = int(f[5]), int(f[7]), int(f[9])
            if int(f[1]) != TBL_CAL:
                continue
            for i in range(length):
                if any((host[word + i] >> (161 + 21 * t)) & 0xffff
                       for t in range(4)):
                    coupled.add(first + i)
    return coupled


def check_line(checks, case_dir, name, code, clamp, depth):
    """The model's codes through the board's two-pole line filter against
    the generator's line plan, skipping LINE_SKIP frames from a clamped code
    or a code at depth 0 or 1, as the testbench does. Each electrode's
    filter needs one pair of poles for the whole case. A coupled electrode's
    code is not its planned value alone, so it is left to the testbench's
    board check, as in the testbench's line check."""
    path = os.path.join(case_dir, "line.bin")
    if not os.path.exists(path):
        return
    frames = code.shape[0]
    plan_v = np.fromfile(path, "<f8").reshape(frames, N_ELEC)
    poles = case_poles(case_dir)
    coupled = case_coupled(case_dir)
    elecs = [e for e in range(N_ELEC)
             if len(poles[e]) == 1 and e not in coupled]
    if not elecs and coupled:
        print("%s: line filter left to the board check, %d electrodes "
              "coupled" % (name, len(coupled)))
        return
    checks.check(elecs, "%s: a line filter for some electrode" % name)
    worst = 0.0
    compared = 0
    over = 0
    index = np.arange(frames)
    for e in elecs:
        p1, p2 = next(iter(poles[e]))
        mid = lfilter([1 - p1], [1, -p1], code[:, e].astype(float))
        out = lfilter([1 - p2], [1, -p2], mid)
        marked = (clamp[:, e] != 0) | ((depth[:, e] >= 0) & (depth[:, e] < 2))
        last = np.maximum.accumulate(np.where(marked, index, -LINE_SKIP))
        use = ~np.isnan(plan_v[:, e]) & (index >= last + LINE_SKIP)
        err = np.abs(out[use] - plan_v[use, e])
        compared += int(use.sum())
        if err.size:
            worst = max(worst, float(err.max()))
            over += int((err > LINE_TOLERANCE).sum())
    checks.check(compared > 0 and over == 0,
                 "%s: line filter of %d electrodes, %d samples, %d beyond "
                 "%.2f LSB, worst %.4f LSB" % (name, len(elecs), compared,
                                               over, LINE_TOLERANCE, worst))
    print("%s: line filter of %d electrodes, %d samples, worst %.4f LSB" %
          (name, len(elecs), compared, worst))


def model_list(model, count, get, ints, longs):
    out = []
    for i in range(getattr(model, count)()):
        v = [ctypes.c_int() for _ in range(ints)] + \
            [ctypes.c_int64() for _ in range(longs)]
        getattr(model, get)(i, *[ctypes.byref(x) for x in v])
        out.append([x.value for x in v])
    return out


def check_rested(model, checks, name, value, depth, evaluated, rested):
    """Flags and terms of post-processed electrodes: a resting code is not
    evaluated, has a history and a coupling term, a double value goes with
    every post-processed code only, and an electrode that is not
    post-processed shows no term. Terms are read in every 16th frame and
    wherever an electrode rests."""
    processed = evaluated | rested
    checks.check(not (evaluated & rested).any(),
                 "%s: no code is both evaluated and rested" % name)
    checks.check(((depth[rested] == 1) | (depth[rested] == 2)).all(),
                 "%s: every resting code has a history" % name)
    checks.check((np.isnan(value) == ~processed).all(),
                 "%s: a double value with each post-processed code" % name)
    offset = ctypes.c_int()
    coef = ctypes.c_int()
    bad = []
    frames = value.shape[0]
    for f in range(frames):
        elecs = range(N_ELEC) if f % 16 == 0 else np.flatnonzero(rested[f])
        for e in elecs:
            terms = []
            for t in range(4):
                model.bcy_model_term(f, int(e), t, ctypes.byref(offset),
                                     ctypes.byref(coef))
                terms.append((offset.value, coef.value))
            ok = all(-16 <= d <= 16 and d != 0 and -32768 <= c <= 32767
                     for d, c in terms) if processed[f, e] else \
                all(c == 0 for _, c in terms)
            if rested[f, e]:
                ok = ok and any(c != 0 for _, c in terms)
            if not ok:
                bad.append((f, int(e), terms))
    checks.check(not bad, "%s: terms of post-processed electrodes %s" %
                 (name, bad[:4]))
    print("%s: %d resting codes" % (name, int(rested.sum())))


def check_case(model, checks, case_dir):
    name = os.path.basename(case_dir)
    checks.check(model.bcy_model_open(case_dir.encode()) == 0,
                 "%s: model opens the case" % name)
    sys.stdout.flush()
    model.bcy_model_summary()
    frames = model.bcy_model_frames()
    wave = np.fromfile(os.path.join(case_dir, "wave.bin"),
                       "<f8").reshape(frames, N_ELEC)
    value = np.empty((frames, N_ELEC))
    code = np.empty((frames, N_ELEC), dtype=np.int64)
    clamp = np.empty((frames, N_ELEC), dtype=np.int64)
    depth = np.empty((frames, N_ELEC), dtype=np.int64)
    evaluated = np.empty((frames, N_ELEC), dtype=bool)
    rested = np.empty((frames, N_ELEC), dtype=bool)
    for f in range(frames):
        for e in range(N_ELEC):
            value[f, e] = model.bcy_model_value(f, e)
            code[f, e] = model.bcy_model_code(f, e)
            clamp[f, e] = model.bcy_model_clamped(f, e)
            depth[f, e] = model.bcy_model_depth(f, e)
            evaluated[f, e] = model.bcy_model_evaluated(f, e) != 0
            rested[f, e] = model.bcy_model_rested(f, e) != 0
    processed = evaluated | rested
    planned = ~np.isnan(wave)
    checks.check((planned | ~evaluated).all() and
                 (processed | ~planned).all(),
                 "%s: model evaluates the planned frames and electrodes" %
                 name)
    check_rested(model, checks, name, value, depth, evaluated, rested)
    both = processed & planned
    diff = np.abs(value[both] - wave[both]).max() if both.any() else 0.0
    checks.check(diff < 0.05, "%s: model double path within %.4f codes of "
                 "the SciPy waveform" % (name, diff))
    plain = processed & (clamp == 0)
    err = np.abs(code[plain] - value[plain])
    worst = err.max() if err.size else 0.0
    checks.check(worst <= 1.0, "%s: every code within 1 LSB (worst %.4f)" %
                 (name, worst))
    nearest = np.floor(value[plain] + 0.5)
    share = (nearest == code[plain]).mean() if err.size else 1.0
    checks.check(share >= 0.995, "%s: %.4f%% of codes round to nearest" %
                 (name, 100 * share))
    print("%s: %d codes, worst %.4f LSB, %.3f%% round to nearest, SciPy "
          "difference %.4f codes" % (name, plain.sum(), worst, 100 * share,
                                     diff))

    check_line(checks, case_dir, name, code, clamp, depth)
    compared = check_positions(model, checks, case_dir, name)
    print("%s: %d lane frames against the four rules" % (name, compared))

    starts, expect = plan(case_dir)
    results = model_list(model, "bcy_model_result_count", "bcy_model_result",
                         3, 2)
    edges = model_list(model, "bcy_model_ttl_count", "bcy_model_ttl_edge",
                       2, 2)
    faults = model_list(model, "bcy_model_fault_count", "bcy_model_fault",
                        4, 0)
    want_results = []
    want_edges = []
    want_faults = []
    fault_groups = []
    want_end = {}
    free = set()
    branch_edges = []
    for kind, v in expect:
        if kind == "result":
            ch, window, result, tick = v
            want_results.append([ch, window, result, tick, tick + 4])
        elif kind == "free":
            free.add(v[0])
        elif kind == "ttl":
            want_edges.append(v)
        elif kind == "ttl_if":
            branch_edges.append(v)
        elif kind == "fault":
            want_faults.append(v)
        elif kind == "faults":
            fault_groups.append(v)
        elif kind == "end":
            want_end[v[0]] = v[1]
        elif kind == "state":
            got = model.bcy_model_end_state(v[0])
            checks.check(got == v[1], "%s: lane %d ends in state %d, "
                         "planned %d" % (name, v[0], got, v[1]))
        elif kind == "aborted":
            got = model.bcy_model_aborted()
            checks.check(got == v[0], "%s: model aborted %d, planned %d" %
                         (name, got, v[0]))
        elif kind == "late_starts":
            got = model.bcy_model_late_start_count()
            checks.check(got == v[0], "%s: model counts %d late starts, "
                         "planned %d" % (name, got, v[0]))
        else:
            checks.check(False, "%s: plan line %s %s not understood" %
                         (name, kind, v))

    # Every planned result, with the model's ticks inside the planned ones.
    # A decision on a channel with Poisson photons is not planned, so the
    # model's own is taken there, once per window and with a real result
    # code. Window numbers repeat modulo 256, so a result is named by its
    # tick.
    planned = set((r[0], r[1]) for r in want_results)
    named = set((r[0], r[1], r[3]) for r in want_results)
    checks.check(len(named) == len(want_results),
                 "%s: every planned result names its own channel, window "
                 "number and tick %s" % (name, [r[:2] for r in want_results]))
    def within(got, want):
        return got[:3] == want[:3] and want[3] <= got[3] <= got[4] <= want[4]

    left = [r for r in results if not any(within(r, w) for w in want_results)]
    missing = [w for w in want_results
               if not any(within(r, w) for r in results)]
    unplanned = [r for r in left if r[0] not in free or
                 (r[0], r[1]) in planned]
    keys = [(r[0], r[1], r[3]) for r in results]
    checks.check(not missing and not unplanned and
                 len(keys) == len(set(keys)),
                 "%s: results %s, planned %s, free channels %s" %
                 (name, results, want_results, sorted(free)))
    for r in left:
        if r not in unplanned:
            checks.check(RES_BRIGHT <= r[2] <= RES_ABORTED and r[1] >= 1 and
                         r[3] <= r[4] <= r[3] + 4,
                         "%s: unplanned result %s" % (name, r))

    # Planned edges with the model's ticks inside the planned ones, and each
    # edge that follows a decision inside its planned ticks after the
    # model's decision
    edges_left = list(edges)
    missing = []
    for e in want_edges:
        found = [g for g in edges_left if g[:2] == e[:2] and
                 e[2] <= g[2] <= g[3] <= e[3]]
        if found:
            edges_left.remove(found[0])
        else:
            missing.append(e)
    decided = dict(((r[0], r[1]), r) for r in results)
    for ch, window, mask, ttl, level, lo, hi in branch_edges:
        r = decided.get((ch, window))
        if r is None:
            missing.append(["after window", ch, window])
            continue
        if not (mask >> r[2]) & 1:
            continue
        found = [e for e in edges_left if e[:2] == [ttl, level] and
                 r[3] + lo <= e[2] and e[3] <= r[3] + hi]
        if found:
            edges_left.remove(found[0])
        else:
            missing.append([ttl, level, r[3] + lo, r[3] + hi])
    checks.check(not missing and not edges_left,
                 "%s: TTL edges %s, planned %s %s, missing %s, unplanned %s"
                 % (name, edges, want_edges, branch_edges, missing,
                    edges_left))

    # Faults of a planned group are only counted, and the rest come in
    # order, each model window inside the planned one
    grouped = [0] * len(fault_groups)
    ordered = []
    for got in faults:
        for i, (code, index, _, lo, hi) in enumerate(fault_groups):
            if got[:2] == [code, index] and lo <= got[2] and got[3] <= hi:
                grouped[i] += 1
                break
        else:
            ordered.append(got)
    for (code, index, count, lo, hi), seen in zip(fault_groups, grouped):
        checks.check(seen == count, "%s: %d faults of code %d index %d in "
                     "frames %d to %d, planned %d" % (name, seen, code,
                                                      index, lo, hi, count))
    faults = ordered
    same = len(faults) == len(want_faults)
    for got, want in zip(faults, want_faults):
        same &= got[:2] == want[:2] and want[2] <= got[2] and \
            got[3] <= want[3]
    checks.check(same, "%s: faults %s, planned %s" % (name, faults,
                                                       want_faults))

    last = {}
    for st in starts:
        last[st["lane"]] = st["end"]
    last.update(want_end)
    for lane, end in last.items():
        got = model.bcy_model_end_pos(lane) & ((1 << 64) - 1)
        checks.check(got == end, "%s: lane %d ends at %x, planned %x" %
                     (name, lane, got, end))
    frames_seen = {}
    for lane in range(8):
        frames_seen[lane] = [model.bcy_model_lane_start_frame(lane, i)
                             for i in range(
                                 model.bcy_model_lane_start_count(lane))]
    for lane in range(8):
        want = [st["frame"] for st in starts if st["lane"] == lane]
        checks.check(frames_seen[lane] == want,
                     "%s: lane %d starts %s, planned %s" %
                     (name, lane, frames_seen[lane], want))


# ============================================================================
# Coupled copies
# ============================================================================

def signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


def couple_case(case_dir, out, rng):
    """Copy of a case whose calibration words get four random terms and
    the rest value of their safe code."""
    if os.path.exists(out):
        shutil.rmtree(out)
    shutil.copytree(case_dir, out)
    words = set()
    with open(os.path.join(case_dir, "tables", "loads.txt")) as fp:
        for line in fp:
            f = line.split()
            if int(f[1]) == TBL_CAL:
                words.update(range(int(f[7]), int(f[7]) + int(f[9])))
    with open(os.path.join(case_dir, "host.hex")) as fp:
        host = [int(line, 16) for line in fp if line.strip()]
    for i in sorted(words):
        v = host[i] & ((1 << 156) - 1)
        for t in range(4):
            coef = rng.choice([rng.randint(-COUPLE_MAX, COUPLE_MAX)] * 6 +
                              [0, -32768, 32767])
            v |= (rng.randint(0, 31) | (coef & 0xffff) << 5) << (156 + 21 * t)
        gain = (v >> 64) & 0xffff
        offset = signed(v >> 80, 16)
        safe = signed(v >> 128, 16)
        rest = round((safe - offset) * 32768 / gain) if gain else 0
        host[i] = v | (min(max(rest, -32768), 32767) & 0xffff) << 240
    with open(os.path.join(out, "host.hex"), "w") as fp:
        fp.write("".join("%064x\n" % v for v in host))


def case_cal(case_dir):
    """Calibration record of each bank and electrode, None when a case
    loads one word twice with different records."""
    with open(os.path.join(case_dir, "host.hex")) as fp:
        host = [int(line, 16) for line in fp if line.strip()]
    cal = [{}, {}]
    with open(os.path.join(case_dir, "tables", "loads.txt")) as fp:
        for line in fp:
            f = line.split()
            if int(f[1]) != TBL_CAL:
                continue
            bank, first, word, length = (int(f[3]), int(f[5]), int(f[7]),
                                         int(f[9]))
            for i in range(length):
                v = host[word + i]
                codes = [(v >> (156 + 21 * t)) & 31 for t in range(4)]
                rec = dict(f0=signed(v, 21), f1=signed(v >> 21, 21),
                           f2=signed(v >> 42, 21), gain=(v >> 64) & 0xffff,
                           offset=signed(v >> 80, 16),
                           rest=signed(v >> 240, 16),
                           offset_d=[k + 1 if k < 16 else k - 32
                                     for k in codes],
                           coef=[signed(v >> (161 + 21 * t), 16)
                                 for t in range(4)])
                if cal[bank].get(first + i, rec) != rec:
                    return None
                cal[bank][first + i] = rec
    return cal


def model_frames(model, case_dir):
    opened = model.bcy_model_open(case_dir.encode()) == 0
    frames = model.bcy_model_frames()
    known = ctypes.c_int()
    out = {}
    for key, get in [("value", model.bcy_model_value),
                     ("code", model.bcy_model_code),
                     ("clamp", model.bcy_model_clamped),
                     ("depth", model.bcy_model_depth),
                     ("bank", model.bcy_model_cal_bank),
                     ("evaluated", model.bcy_model_evaluated),
                     ("rested", model.bcy_model_rested)]:
        out[key] = np.array([[get(f, e) for e in range(N_ELEC)]
                             for f in range(frames)])
    out["abort"] = np.array([(model.bcy_model_reg_read(
        REG_STATUS, 16 * f + 8, ctypes.byref(known)) >> 2) & 1
        for f in range(frames)])
    return opened, out


def check_couple(model, checks, case_dir, name, rng):
    """The double path of a coupled copy against a Python version of the
    mixing, resting and pre-emphasis. The exact Horner values come from the
    uncoupled case, whose double values the pre-emphasis inverts. The
    rested flags are taken from the model and checked for their rule, and
    bank P is the bank that an electrode without history shows. The codes
    must be within 1 LSB of the double path, 99.5% of them equal to it
    rounded."""
    out = case_dir + "_couple"
    couple_case(case_dir, out, rng)
    cal = case_cal(out)
    if cal is None or any(r["gain"] == 0 or r["f0"] == 0
                          for bank in cal for r in bank.values()):
        print("%s: no coupled copy, a record cannot be inverted" % name)
        return
    ok_a, a = model_frames(model, case_dir)
    ok_b, b = model_frames(model, out)
    checks.check(ok_a and ok_b, "%s: model opens the coupled copy" % name)
    checks.check((a["evaluated"] == b["evaluated"]).all(),
                 "%s: coupling changes no evaluation" % name)
    frames = a["value"].shape[0]
    horner = np.zeros((N_ELEC, 2))
    hl = np.zeros(N_ELEC)
    hist = np.zeros((N_ELEC, 2))
    depth = np.zeros(N_ELEC, dtype=int)
    bad = []
    compared = 0
    rested = 0
    worst = 0.0
    for f in range(frames):
        if a["abort"][f]:
            depth[:] = 0
            continue
        processed = (b["evaluated"][f] | b["rested"][f]) != 0
        idle = set(int(b["bank"][f, j]) for j in range(N_ELEC)
                   if depth[j] == 0 and not processed[j])
        if len(idle) > 1:
            bad.append((f, "banks %s" % idle))
        bank_p = idle.pop() if idle else int(b["bank"][f, 0])

        # exact Horner values of the uncoupled case
        h = {}
        for e in np.flatnonzero(a["evaluated"][f]):
            r = cal[a["bank"][f, e]][e]
            y = (a["value"][f, e] - r["offset"]) * 32768.0 / r["gain"] * \
                32768.0
            d = a["depth"][f, e]
            if d == 0:
                h[e] = y / (r["f0"] + r["f1"] + r["f2"])
            elif d == 1:
                h[e] = (y - (r["f1"] + r["f2"]) * horner[e, 0]) / r["f0"]
            else:
                h[e] = (y - r["f1"] * horner[e, 0] -
                        r["f2"] * horner[e, 1]) / r["f0"]
            horner[e] = [h[e], horner[e, 0]]

        rest = cal[bank_p]
        n = [h[j] if j in h else hl[j] if depth[j] > 0 else
             float(rest[j]["rest"] if j in rest else 0)
             for j in range(N_ELEC)]
        for e in np.flatnonzero(processed):
            if b["rested"][f, e]:
                rested += 1
                if b["evaluated"][f, e] or depth[e] == 0 or \
                        b["bank"][f, e] != bank_p or \
                        not any(rest.get(e, {"coef": [0]})["coef"]):
                    bad.append((f, e, "rests against its rule"))
                    continue
                value_h = hl[e]
            else:
                value_h = h[e]
            r = cal[b["bank"][f, e]][e]
            w = value_h + sum(c / 131072.0 * n[e + d]
                              for d, c in zip(r["offset_d"], r["coef"])
                              if 0 <= e + d < N_ELEC)
            p1 = hist[e, 0] if depth[e] >= 1 else w
            p2 = hist[e, 1] if depth[e] >= 2 else p1
            y = (r["f0"] * w + r["f1"] * p1 + r["f2"] * p2) / 32768.0
            value = r["gain"] * y / 32768.0 + r["offset"]
            err = abs(value - b["value"][f, e])
            worst = max(worst, err)
            compared += 1
            if not err < 1e-6 or b["depth"][f, e] != depth[e]:
                bad.append((f, int(e), value, b["value"][f, e]))
            hist[e] = [w, hist[e, 0]]
            depth[e] = min(depth[e] + 1, 2)
            if b["evaluated"][f, e]:
                hl[e] = value_h
    checks.check(compared > 0 and rested > 0 and not bad,
                 "%s: coupled copy, %d codes against Python, %d resting, "
                 "worst %.3g codes, first differences %s" %
                 (name, compared, rested, worst, bad[:4]))
    plain = ((b["evaluated"] | b["rested"]) != 0) & (b["clamp"] == 0)
    err = np.abs(b["code"][plain] - b["value"][plain])
    share = (np.floor(b["value"][plain] + 0.5) == b["code"][plain]).mean()
    checks.check(err.max() <= 1.0 and share >= 0.995,
                 "%s: coupled codes within 1 LSB (worst %.4f), %.3f%% "
                 "round to nearest" % (name, err.max(), 100 * share))
    print("%s: coupled copy, %d codes against Python, %d resting, worst "
          "%.3g codes, codes worst %.4f LSB, %.3f%% round to nearest" %
          (name, compared, rested, worst, err.max(), 100 * share))


# ============================================================================
# Camera arithmetic
# ============================================================================

def cam_calc_spec(m, x, trim, gain, err_max, trim_max):
    m_pos = signed(m, 48) * (1 << 16)
    e = m_pos - x
    if abs(e) > err_max:
        return 0, 0
    p = Fraction(gain * e, 1 << 15).__floor__()
    t = trim - p
    if abs(t) > trim_max:
        return 3, max(-trim_max, min(trim_max, t))
    return 2, t


def cam_measure_spec(pos, a, b):
    y = Fraction(pos, 1 << 48) + Fraction(a) + Fraction(b)
    return (y * (1 << 32) + Fraction(1, 2)).__floor__() & ((1 << 48) - 1)


def check_cam(model, checks, rng, count):
    model.bcy_model_cam_calc.argtypes = [ctypes.c_int64] * 3 + [
        ctypes.c_int, ctypes.c_int64, ctypes.c_int64,
        ctypes.POINTER(ctypes.c_int64)]
    model.bcy_model_cam_step.restype = ctypes.c_int64
    model.bcy_model_cam_step.argtypes = [ctypes.c_int64] * 3
    model.bcy_model_cam_measure.restype = ctypes.c_int64
    model.bcy_model_cam_measure.argtypes = [ctypes.c_int64, ctypes.c_double,
                                            ctypes.c_double]
    bad = 0
    for i in range(count):
        x = rng.randrange(-(1 << 62), 1 << 62)
        trim_max = min(rng.randrange(0, 1 << 32), 1 << 31) << 20
        trim = rng.randrange(-trim_max, trim_max + 1)
        err_max = rng.randrange(0, 1 << 32) << 20
        gain = rng.choice([0, 1, 0x4000, 0x7fff, 0x8000,
                           rng.randrange(0, 0x8001)])
        spread = rng.choice([1 << 20, err_max + 2, 1 << 54])
        e = rng.randrange(-spread, spread + 1)
        m = ((x + e) >> 16) & ((1 << 48) - 1)
        if i % 7 == 0:
            m = ((x >> 16) + rng.randrange(-3, 4)) & ((1 << 48) - 1)
        out = ctypes.c_int64(0)
        code = model.bcy_model_cam_calc(m, x, trim, gain, err_max, trim_max,
                                        ctypes.byref(out))
        want_code, want_t = cam_calc_spec(m, x, trim, gain, err_max,
                                          trim_max)
        if code != want_code or (code and out.value != want_t):
            bad += 1
            if bad <= 5:
                print("cam calc m=%x x=%x T=%d K=%d: %d %d, want %d %d" %
                      (m, x & MASK64, trim, gain, code, out.value,
                       want_code, want_t))
    checks.check(bad == 0, "camera record arithmetic, %d of %d" % (bad, count))

    bad = 0
    for i in range(count):
        step = rng.randrange(1, 1 << 32) << 20 if i % 3 else 1
        trim = rng.randrange(-(1 << 51), 1 << 51)
        target = trim + rng.choice([0, 1, -1, step, -step, step + 1,
                                    -step - 1, rng.randrange(-(1 << 52),
                                                             1 << 52)])
        got = model.bcy_model_cam_step(trim, target, step)
        d = target - trim
        want = target if abs(d) <= step else trim + (step if d > 0 else -step)
        bad += got != want
    checks.check(bad == 0, "camera trim step, %d of %d" % (bad, count))

    bad = 0
    for i in range(count):
        pos = rng.randrange(-(1 << 62), 1 << 62)
        a = rng.choice([0.0, rng.uniform(-2.0, 2.0)])
        b = rng.choice([0.0, rng.gauss(0.0, 0.01), rng.uniform(-1e-9, 1e-9)])
        if i % 11 == 0:
            # ties: halfway between two Q16.32 values
            pos = (pos >> 16 << 16) | (1 << 15)
            a = 0.0
            b = 0.0
        got = model.bcy_model_cam_measure(pos, a, b) & ((1 << 48) - 1)
        want = cam_measure_spec(pos, a, b)
        if got != want:
            bad += 1
            if bad <= 5:
                print("cam measure pos=%x a=%r b=%r: %x, want %x" %
                      (pos & MASK64, a, b, got, want))
    checks.check(bad == 0, "camera measured position, %d of %d" %
                 (bad, count))


# Cases checked again with a camera that fires on one of their TTL channels
CAM_CASES = {"smoke": 5, "seq_faults": 10, "abort_pass": 20, "ttl_latency": 40}


def case_clock_fs(case_dir):
    with open(os.path.join(case_dir, "case.txt")) as fp:
        for line in fp:
            f = line.split()
            if len(f) == 2 and f[0] == "clock_ps":
                return int(f[1]) * 1000
    return None


def cam_records_spec(model, cam, clock_fs):
    """Camera records of a camera copy without correction windows: every
    trim is zero and every record carries window 0."""
    period, phase, trigger, latency, shots, stray = cam
    ttl = model_list(model, "bcy_model_ttl_count", "bcy_model_ttl_edge",
                     2, 2)
    rises = sorted(lo for ch, level, lo, hi in ttl
                   if ch == trigger and level == 1)
    out = []
    accept = None
    tick = None
    for n, lo in enumerate(rises):
        for lane, noise in shots.get(n, []):
            pos = ctypes.c_int64()
            vel = ctypes.c_int64()
            model.bcy_model_lane_pos(lo // 16, lane, ctypes.byref(pos),
                                     ctypes.byref(vel))
            m = cam_measure_spec(pos.value, stray.get(lane, 0.0), noise)
            ready = lo * clock_fs + latency * period
            if accept is not None:
                ready = max(ready, accept + 1)
            k = max(0, -(-(ready - phase) // period))
            accept = phase + k * period
            tick = max(accept // clock_fs + 2,
                       tick + 1 if tick is not None else 0)
            out.append(((1 << 59) | (lane << 56) | m, accept, tick, lane))
    return out


def check_cam_case(model, checks, case_dir, name, trigger, rng):
    """A camera copy of a case, with records but no correction window.
    Every record is stray, and every other output equals the case's."""
    out = case_dir + "_camera"
    if os.path.exists(out):
        shutil.rmtree(out)
    shutil.copytree(case_dir, out)
    clock_fs = case_clock_fs(case_dir)
    period = 2 * rng.randint(1200000, 6000000) + 1
    phase = 2 * rng.randint(0, period // 2) + 1
    latency = rng.randint(0, 40)
    shots = {}
    for n in range(8):
        lanes = sorted(rng.sample(range(8), rng.randint(1, 3)))
        shots[n] = [(lane, float(np.float64(rng.gauss(0.0, 0.02))))
                    for lane in lanes]
    stray = {lane: float(np.float64(rng.uniform(-0.5, 0.5)))
             for lane in range(8)}
    with open(os.path.join(out, "camera.txt"), "w") as fp:
        fp.write("clock %d %d\ntrigger %d\nlatency %d\n" %
                 (period, phase, trigger, latency))
        for n in sorted(shots):
            for lane, noise in shots[n]:
                fp.write("shot %d %d %r\n" % (n, lane, noise))
        for lane, s in sorted(stray.items()):
            fp.write("stray %d 8000000000000000 7fffffffffffffff %r\n" %
                     (lane, s))
    ok_a, a = model_frames(model, case_dir)
    base = [model_list(model, "bcy_model_result_count", "bcy_model_result",
                       3, 2),
            model_list(model, "bcy_model_ttl_count", "bcy_model_ttl_edge",
                       2, 2),
            model_list(model, "bcy_model_fault_count", "bcy_model_fault",
                       4, 0)]
    ok_b, b = model_frames(model, out)
    checks.check(ok_a and ok_b, "%s camera: model opens both" % name)
    for key in ("code", "value", "evaluated", "rested"):
        same = np.array_equal(a[key], b[key], equal_nan=key == "value")
        checks.check(same, "%s camera: %s unchanged" % (name, key))
    checks.check(base[0] == model_list(model, "bcy_model_result_count",
                                       "bcy_model_result", 3, 2) and
                 base[1] == model_list(model, "bcy_model_ttl_count",
                                       "bcy_model_ttl_edge", 2, 2),
                 "%s camera: results and TTL edges unchanged" % name)

    want = cam_records_spec(model, (period, phase, trigger, latency, shots,
                                    stray), clock_fs)
    got = []
    for i in range(model.bcy_model_cam_record_count()):
        v = [ctypes.c_int64() for _ in range(4)]
        model.bcy_model_cam_record(i, *[ctypes.byref(x) for x in v])
        got.append((v[0].value & MASK64, v[2].value, v[3].value))
    checks.check(len(want) > 0, "%s camera: the camera fires" % name)
    checks.check(got == [(d, acc, t) for d, acc, t, lane in want],
                 "%s camera: %d records, data, accept and tick" %
                 (name, len(want)))
    faults = model_list(model, "bcy_model_fault_count", "bcy_model_fault",
                        4, 0)
    stray_faults = [f for f in faults if f[0] == 23]
    others = [f for f in faults if f[0] != 23]
    checks.check(others == base[2], "%s camera: other faults unchanged" %
                 name)
    merged = sum(1 for i in range(1, len(want))
                 if want[i][3] == want[i - 1][3] and
                 want[i][2] <= want[i - 1][2] + 1)
    checks.check(len(stray_faults) >= len(want) - 2 * merged and
                 len(stray_faults) <= len(want) and
                 all(0 <= f[1] < 8 for f in stray_faults),
                 "%s camera: %d stray faults for %d records" %
                 (name, len(stray_faults), len(want)))
    checks.check(model.bcy_model_cam_count() == len(want),
                 "%s camera: CAM_COUNT %d" % (name,
                                              model.bcy_model_cam_count()))


def generator_cases():
    """Every case that the generator can write."""
    sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))
    import bcy_gen
    return sorted(bcy_gen.BUILDERS)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "model"))
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--cases", nargs="*", default=generator_cases())
    args = ap.parse_args()
    os.makedirs(args.build, exist_ok=True)
    model = build_model(args.build)
    checks = Checks()
    rng = random.Random(args.seed)
    check_locate(model, checks, rng, 20000)
    check_horner(model, checks, rng, 20000)
    check_post(model, checks, rng, 20000)
    check_mix(model, checks, rng, 20000)
    check_traj(model, checks, rng, 4000)
    check_cam(model, checks, rng, 20000)
    for name in args.cases:
        out = os.path.join(args.build, "cases", name)
        subprocess.check_call([sys.executable,
                               os.path.join(ROOT, "dv", "gen", "bcy_gen.py"),
                               "--case", name, "--out", out,
                               "--seed", str(args.seed)])
        check_case(model, checks, out)
        if name in COUPLE_CASES:
            check_couple(model, checks, out, name, rng)
        if name in CAM_CASES:
            check_cam_case(model, checks, out, name, CAM_CASES[name], rng)
    print("bcy_model_check: %d passed, %d failed" % (checks.passed,
                                                     checks.failed))
    return 1 if checks.failed else 0


if __name__ == "__main__":
    sys.exit(main())
