#!/usr/bin/env python3
# ============================================================================
# bcy_gen.py : top-level test case generator
# ============================================================================

import argparse
import os
import sys
from fractions import Fraction

import numpy as np
from scipy.interpolate import CubicSpline

# ============================================================================
# Sizes and formats
# ============================================================================

N_LANES = 8
N_PIPES = 16
N_ELEC = 192
N_DET = 32
COEF_ROWS = 1024
SEG_DEPTH = 1024
DESC_DEPTH = 256
ONE_UM = 1 << 48
Q_COEF = 256
MAX_SWING = 1024
ISSUE_LATENCY = 12
HOST_BASE = 0x0000_0001_2340_0000

KIND = {"linear": 0, "approach": 1, "pass": 2, "exit": 3, "split": 4,
        "merge": 5}

OP = {"NOP": 0x00, "DELAY": 0x01, "WAIT_TIME": 0x02, "WAIT_TRIG": 0x03,
      "WAIT_RESULT": 0x04, "BRANCH": 0x05, "JUMP": 0x06, "LOOP_SET": 0x07,
      "LOOP": 0x08, "LANE_START": 0x10, "LANE_ARM": 0x11,
      "LANE_RELEASE": 0x12, "SPLIT": 0x13, "MERGE": 0x14, "WINDOW": 0x18,
      "TTL": 0x19, "IRQ": 0x1A, "ABORT": 0x1B, "HALT": 0x1F}

RES_BRIGHT = 2
RES_DARK = 3

TBL_IMEM, TBL_COEF, TBL_SEG, TBL_DESC, TBL_CAL = range(5)

REG_CTRL = 0x0004
REG_STATUS = 0x0008
REG_SEQ_START = 0x0014
REG_DMA_ADDR_LO = 0x0030
REG_DMA_ADDR_HI = 0x0034
REG_DMA_LENGTH = 0x0038
REG_DMA_DEST = 0x003C
REG_DMA_PUSH = 0x0040
REG_DMA_STATUS = 0x0044
REG_ABORT_ENABLE = 0x0060
REG_ZONE_BASE = 0x1000
REG_TTL_BASE = 0x2000

# Issue commands this many ticks ahead of their timestamp, so staging and
# the grant are done before the start
LEAD_TICKS = 200
ELEC_PITCH_UM = 100.0


def mask(v, width):
    return v & ((1 << width) - 1)


def to_um(x):
    return x / ONE_UM


# ============================================================================
# Electrode solutions
# ============================================================================

class Solutions:
    """Voltage of every electrode as a smooth function of ion position."""

    def __init__(self, rng, amp=(1200.0, 2600.0), bias=900.0):
        self.centre = (np.arange(N_ELEC) - 95.5) * ELEC_PITCH_UM
        sign = rng.choice([-1.0, 1.0], N_ELEC)
        self.amp = sign * rng.uniform(amp[0], amp[1], N_ELEC)
        self.sigma = rng.uniform(150.0, 220.0, N_ELEC)
        self.gamma = rng.uniform(220.0, 420.0, N_ELEC)
        self.kappa = rng.uniform(0.2, 0.45, N_ELEC)
        self.bias = rng.uniform(-bias, bias, N_ELEC)

    def volts(self, x_um, elecs):
        x = np.asarray(x_um, dtype=float)[:, None]
        e = np.asarray(elecs)
        dx = x - self.centre[e][None, :]
        gauss = np.exp(-0.5 * (dx / self.sigma[e]) ** 2)
        lorentz = 1.0 / (1.0 + (dx / self.gamma[e]) ** 2)
        return (self.amp[e] * (gauss - self.kappa[e] * lorentz) +
                self.bias[e])


# ============================================================================
# Primitive shapes (grid, window and coefficient rows)
# ============================================================================

class Shape:
    def __init__(self, name, win_lo, win_hi, origin, pitch, segments):
        self.name = name
        self.win_lo = win_lo
        self.win_hi = win_hi
        self.origin = origin
        self.pitch = pitch
        self.segments = segments
        self.length = pitch * segments
        self.shift, self.recip = reciprocal(pitch)
        self.row_base = [0] * N_PIPES
        self.rows = {}
        self.spline = None
        self.scale = None

    @property
    def elecs(self):
        return list(range(self.win_lo, self.win_hi + 1))

    def knots_um(self):
        return np.array([to_um(self.origin + k * self.pitch)
                         for k in range(self.segments + 1)])


def reciprocal(pitch):
    for sh in range(0, 128):
        recip = (1 << sh) // pitch
        if (1 << 31) <= recip < (1 << 32):
            return sh, recip
    raise ValueError("no shift for pitch %d" % pitch)


def quant(v):
    q = int(round(v * Q_COEF))
    if not -(1 << 23) <= q < (1 << 23):
        raise ValueError("coefficient %f out of range" % v)
    return q


def fit_shape(shape, sol):
    """Fits the splines of a shape and quantizes its rows."""
    knots = shape.knots_um()
    elecs = shape.elecs
    values = sol.volts(knots, elecs)
    pitch_um = to_um(shape.pitch)
    shape.scale = np.ones(len(elecs))
    for _ in range(8):
        spline = CubicSpline(knots, values * shape.scale[None, :], axis=0)
        c = spline.c
        b = c[2] * pitch_um
        cc = c[1] * pitch_um ** 2
        d = c[0] * pitch_um ** 3
        swing = (np.abs(b) + 2 * np.abs(cc) + 3 * np.abs(d)).max(axis=0)
        over = swing > 0.97 * MAX_SWING
        if not over.any():
            break
        shape.scale[over] *= 0.95 * MAX_SWING / swing[over]
    shape.spline = spline
    rows = {}
    for j, e in enumerate(elecs):
        seg_rows = []
        for k in range(shape.segments):
            row = (quant(c[3, k, j]), quant(b[k, j]), quant(cc[k, j]),
                   quant(d[k, j]))
            s = (abs(row[1]) + 2 * abs(row[2]) + 3 * abs(row[3])) / Q_COEF
            if s > MAX_SWING:
                raise ValueError("swing %.1f above the bound" % s)
            seg_rows.append(row)
        seg_rows.append((quant(float(spline(knots[-1])[j])), 0, 0, 0))
        rows[e] = seg_rows
    shape.rows = rows


class RowAllocator:
    def __init__(self):
        self.next = [0] * N_PIPES

    def place(self, shape):
        stride = shape.segments + 1
        for p in range(N_PIPES):
            count = sum(1 for e in shape.elecs if e % N_PIPES == p)
            shape.row_base[p] = self.next[p] if count else 0
            self.next[p] += count * stride
            if self.next[p] > COEF_ROWS:
                raise ValueError("pipeline %d out of rows" % p)


def shape_row(shape, e, k):
    p = e % N_PIPES
    s = e // N_PIPES
    rank = s - ((shape.win_lo + 15 - p) >> 4)
    return shape.row_base[p] + rank * (shape.segments + 1) + k


# ============================================================================
# Trajectories
# ============================================================================

def hermite_diffs(x0, v0, x1, v1, n):
    """Forward differences of the cubic from (x0, v0) to (x1, v1)."""
    n = Fraction(n)
    a2 = (3 * (Fraction(x1) - x0) - (2 * Fraction(v0) + v1) * n) / n ** 2
    a3 = ((Fraction(v0) + v1) * n - 2 * (Fraction(x1) - x0)) / n ** 3
    d1 = Fraction(v0) + a2 + a3
    d2 = 2 * a2 + 6 * a3
    d3 = 6 * a3
    return [int(round(d1)), int(round(d2)), int(round(d3))]


def run_segments(start, segs):
    """Exact positions of every frame of a trajectory."""
    x = start
    pos = [x]
    vel = []
    for d1, d2, d3, n in segs:
        for _ in range(n):
            vel.append(d1)
            x = mask(x + d1 + (1 << 63), 64) - (1 << 63)
            d1 = mask(d1 + d2 + (1 << 63), 64) - (1 << 63)
            d2 = mask(d2 + d3 + (1 << 63), 64) - (1 << 63)
            pos.append(x)
    vel.append(0)
    return pos, vel


def land(start, segs, endpoint):
    """Splits the last step off so the trajectory ends on endpoint."""
    d1, d2, d3, n = segs[-1]
    body = segs[:-1] + ([[d1, d2, d3, n - 1]] if n > 1 else [])
    pos, _ = run_segments(start, body)
    segs = body + [[endpoint - pos[-1], 0, 0, 1]]
    pos, vel = run_segments(start, segs)
    assert pos[-1] == endpoint
    return segs, pos, vel


def hermite_path(start, points):
    """Trajectory through (frames, position, velocity) way points."""
    segs = []
    x = start
    v = 0
    for n, x1, v1 in points:
        d = hermite_diffs(x, v, x1, v1, n)
        segs.append(d + [n])
        pos, vel = run_segments(start, segs)
        x = pos[-1]
        v = v1
    return segs


class Trajectory:
    def __init__(self, start, segs, endpoint):
        self.start = start
        self.endpoint = endpoint
        self.segs, self.pos, self.vel = land(start, segs, endpoint)
        self.steps = sum(s[3] for s in self.segs)


def random_trajectory(rng, shape, start, frames, reversals=True,
                      margin=0.04, end_range=None):
    """Random way points inside the grid, landing on a random endpoint."""
    lo = shape.origin + int(margin * shape.length)
    hi = shape.origin + int((1 - margin) * shape.length)
    end_lo, end_hi = end_range if end_range else (lo, hi)
    end_lo = max(end_lo, lo)
    end_hi = min(end_hi, hi)
    for _ in range(200):
        points = []
        left = frames
        while left > 0:
            n = int(min(left, rng.integers(60, 240)))
            if left - n < 30:
                n = left
            x1 = int(rng.integers(lo, hi))
            vmax = (hi - lo) / 400.0
            v1 = int(rng.uniform(-vmax, vmax)) if reversals else 0
            if left == n:
                v1 = 0
                x1 = int(rng.integers(end_lo, end_hi))
            points.append((n, x1, v1))
            left -= n
        segs = hermite_path(start, points)
        endpoint = points[-1][1]
        traj = Trajectory(start, segs, endpoint)
        if min(traj.pos) >= shape.origin and \
                max(traj.pos) <= shape.origin + shape.length:
            return traj
    raise ValueError("no trajectory inside shape %s" % shape.name)


# ============================================================================
# Calibration
# ============================================================================

def make_cal(rng, step=4095, pole_max=0.45, window=None):
    cal = []
    for e in range(N_ELEC):
        pole = rng.uniform(0.0, pole_max)
        f0 = int(round(32768 / (1 - pole)))
        f1 = int(round(-32768 * pole / (1 - pole)))
        assert abs(f0) + abs(f1) <= 3 * 32768
        gain = int(round(rng.uniform(0.85, 1.0) * 32768))
        offset = int(rng.integers(-250, 251))
        lo, hi = window if window else (-32768, 32767)
        safe = int(rng.integers(-100, 101))
        cal.append(dict(f0=f0, f1=f1, gain=gain, offset=offset, min=lo,
                        max=hi, safe=safe, step=step))
    return cal


def cal_word(c):
    v = mask(c["f0"], 18)
    v |= mask(c["f1"], 18) << 18
    v |= mask(c["gain"], 16) << 36
    v |= mask(c["offset"], 16) << 52
    v |= mask(c["min"], 16) << 68
    v |= mask(c["max"], 16) << 84
    v |= mask(c["safe"], 16) << 100
    v |= mask(c["step"], 12) << 116
    return v


# ============================================================================
# Program
# ============================================================================

class Program:
    """Instruction list with labels, tracking the sequencer's cursor."""

    def __init__(self):
        self.code = []
        self.labels = {}
        self.fixups = []
        self.cursor = None
        self.exec_tick = 0

    def emit(self, op, a=0, b=0, c=0, d=0, e=0, target=0, imm=0):
        self.code.append([OP[op], a, b, c, d, e, target, mask(imm, 64)])
        self.exec_tick += 1
        return len(self.code) - 1

    def label(self, name):
        self.labels[name] = len(self.code)

    def emit_jump(self, op, label, **kw):
        index = self.emit(op, **kw)
        self.fixups.append((index, label))

    def wait_time(self, tick):
        self.emit("WAIT_TIME", imm=tick)
        self.cursor = tick + ISSUE_LATENCY
        self.exec_tick = tick + 1

    def at(self, ts, issue_after=None):
        """Moves the cursor to ts, waiting first when issue_after asks."""
        if issue_after is None:
            issue_after = ts - LEAD_TICKS
        if self.cursor is None or self.exec_tick < issue_after:
            self.wait_time(max(issue_after, self.exec_tick))
        if ts < self.cursor:
            raise ValueError("timestamp %d behind the cursor %d" %
                             (ts, self.cursor))
        if ts > self.cursor:
            self.emit("DELAY", imm=ts - self.cursor)
            self.cursor = ts

    def words(self):
        for index, label in self.fixups:
            self.code[index][6] = self.labels[label]
        out = []
        for op, a, b, c, d, e, target, imm in self.code:
            out.append((op << 120) | (a << 112) | (b << 104) | (c << 96) |
                       (d << 88) | (e << 80) | (target << 64) | imm)
        return out


# ============================================================================
# Case
# ============================================================================

class Case:
    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.sol = Solutions(self.rng)
        self.alloc = RowAllocator()
        self.shapes = []
        self.descs = []
        self.segs = []
        self.cal = make_cal(self.rng)
        self.prog = Program()
        self.starts = []
        self.zones = {}
        self.ttl_delay = {}
        self.ttl_safe = {}
        self.pulses = []
        self.lane_free = [0] * N_LANES
        self.actions = []
        self.notes = []
        self.expect = []
        self.frames = 0
        self.f0 = 0

    # ------------------------------------------------------------------
    # Tables
    # ------------------------------------------------------------------

    def shape(self, name, win_lo, win_hi, segments, pitch_um, origin=None):
        pitch = int(round(pitch_um * ONE_UM)) + int(self.rng.integers(0, 1 << 24))
        if origin is None:
            centre = (win_lo - 95.5) * ELEC_PITCH_UM
            origin = int(round((centre - 50.0) * ONE_UM)) + \
                int(self.rng.integers(0, 1 << 30))
        shp = Shape(name, win_lo, win_hi, origin, pitch, segments)
        fit_shape(shp, self.sol)
        self.alloc.place(shp)
        self.shapes.append(shp)
        return shp

    def desc(self, shape, kind, traj, junctions=0, part=None):
        seg_first = len(self.segs)
        self.segs.extend(traj.segs)
        if len(self.segs) > SEG_DEPTH:
            raise ValueError("segment table full")
        d = dict(shape=shape, kind=KIND[kind], traj=traj,
                 junctions=junctions, seg_first=seg_first,
                 seg_count=len(traj.segs), part=part)
        self.descs.append(d)
        if len(self.descs) > DESC_DEPTH:
            raise ValueError("descriptor table full")
        return len(self.descs) - 1

    def desc_bits(self, d):
        shp = d["shape"]
        t = d["traj"]
        v = d["kind"]
        v |= shp.win_lo << 8
        v |= shp.win_hi << 16
        v |= d["junctions"] << 24
        v |= shp.segments << 32
        v |= shp.shift << 48
        v |= shp.recip << 64
        v |= mask(shp.origin, 64) << 128
        v |= mask(shp.pitch, 64) << 192
        v |= mask(shp.length, 64) << 256
        v |= mask(t.start, 64) << 320
        v |= mask(t.endpoint, 64) << 384
        v |= d["seg_first"] << 448
        v |= d["seg_count"] << 464
        for p in range(N_PIPES):
            v |= shp.row_base[p] << (512 + 16 * p)
        if d["part"]:
            part_lo, part_hi, part_end = d["part"]
            v |= mask(part_end, 64) << 768
            v |= part_lo << 832
            v |= part_hi << 840
        return v

    # ------------------------------------------------------------------
    # Lane commands
    # ------------------------------------------------------------------

    def start(self, lane, desc, frame, op="LANE_START", partner=0):
        """Starts desc on lane at a frame, issued after the lane is free."""
        d = self.descs[desc]
        ts = 16 * frame
        issue = max(ts - LEAD_TICKS, 16 * self.lane_free[lane] + 16)
        if issue > ts - 100:
            raise ValueError("lane %d start at frame %d too early" %
                             (lane, frame))
        if op == "LANE_START":
            self.action(ts, issue, op, a=lane, b=desc)
        else:
            self.action(ts, issue, op, a=lane, b=desc, c=partner)
        steps = d["traj"].steps
        self.starts.append(dict(lane=lane, desc=desc, frame=frame,
                                steps=steps, op=op, partner=partner))
        self.lane_free[lane] = frame + steps + 2
        if op in ("SPLIT", "MERGE"):
            self.lane_free[partner] = max(self.lane_free[partner],
                                          frame + steps + 2)
        return frame + steps + 2

    def action(self, ts, issue, op, **fields):
        self.actions.append((ts, len(self.actions), issue, op, fields))

    def emit_actions(self):
        """Emits every timed command in timestamp order."""
        for ts, _, issue, op, fields in sorted(self.actions):
            self.prog.at(ts, issue)
            self.prog.emit(op, **fields)
        self.actions = []

    # ------------------------------------------------------------------
    # Photons
    # ------------------------------------------------------------------

    def photons(self, channel, frames, gate_delay, rate):
        """Poisson photons per counting interval, clear of its edges."""
        for f, lam in zip(frames, rate):
            s = 16 * f + 41 + gate_delay
            n = min(int(self.rng.poisson(lam)), 2)
            if n == 1:
                ticks = [int(self.rng.integers(s + 2, s + 13))]
            elif n == 2:
                c1 = int(self.rng.integers(s + 2, s + 7))
                ticks = [c1, int(self.rng.integers(c1 + 6, s + 13))]
            else:
                ticks = []
            for c in ticks:
                self.pulses.append((channel, c - 3, c))

    def sprt(self, ch, number, first, length):
        """Decision of one window from the planned positions."""
        z = self.zones[ch]
        track = self.lane_positions()[z["lane"]]
        g = z["gate_delay"]
        llr = 0
        opened = False
        for f in range(first, first + length):
            before = [ff for ff in track if ff <= f]
            if not before:
                x, v = 0, 0
            elif f in track:
                x, v = track[f][:2]
            else:
                x, v = track[max(before)][0], 0
            start = 16 * f + 41 + g
            end = start + 16
            if z["x_lo"] <= x <= z["x_hi"] and abs(v) < z["v_max"]:
                opened = True
                n = sum(1 for c, rise, _ in self.pulses
                        if c == ch and start <= rise + 3 < end)
                llr = max(min(llr + min(n, 255) * z["w1"] - z["w0"],
                              (1 << 23) - 1), -(1 << 23))
                if llr >= z["thr_bright"]:
                    result = RES_BRIGHT
                elif llr <= z["thr_dark"]:
                    result = RES_DARK
                else:
                    continue
                self.expect.append("result %d %d %d %d" %
                                   (ch, number, result, end))
                return result, end
        result = 4 if opened else 5
        self.expect.append("result %d %d %d %d" % (ch, number, result, end))
        return result, end

    # ------------------------------------------------------------------
    # Output
    # ------------------------------------------------------------------

    def lane_positions(self):
        """Per lane, frame to (position, velocity, start index)."""
        track = [dict() for _ in range(N_LANES)]
        for i, st in enumerate(self.starts):
            t = self.descs[st["desc"]]["traj"]
            for j, x in enumerate(t.pos):
                track[st["lane"]][st["frame"] + j] = (x, t.vel[j], i)
            track[st["lane"]][st["frame"] + len(t.pos)] = (t.pos[-1], 0, i)
        return track

    def waveforms(self, frames):
        """SciPy codes before rounding at every planned position."""
        wave = np.full((frames, N_ELEC), np.nan)
        hist = np.full(N_ELEC, np.nan)
        f0 = np.array([c["f0"] for c in self.cal], dtype=float) / 32768
        f1 = np.array([c["f1"] for c in self.cal], dtype=float) / 32768
        gain = np.array([c["gain"] for c in self.cal], dtype=float) / 32768
        offset = np.array([c["offset"] for c in self.cal], dtype=float)
        plays = []
        for st in self.starts:
            d = self.descs[st["desc"]]
            plays.append((st["frame"], st["frame"] + st["steps"] + 1,
                          d["shape"], d["traj"]))
        for f in range(frames):
            for first, last, shp, traj in plays:
                if not first <= f <= last:
                    continue
                x = traj.pos[min(f - first, len(traj.pos) - 1)]
                x = min(max(x, shp.origin), shp.origin + shp.length)
                elecs = np.array(shp.elecs)
                h = shp.spline(to_um(x))
                hp = np.where(np.isnan(hist[elecs]), h, hist[elecs])
                y = f0[elecs] * h + f1[elecs] * hp
                wave[f, elecs] = gain[elecs] * y + offset[elecs]
                hist[elecs] = h
        return wave

    def host_and_script(self):
        words = []
        loads = []

        def load(table, first, data, bank):
            loads.append((table, bank, first, len(words), len(data)))
            words.extend(data)

        imem = self.prog.words()
        if len(imem) % 2:
            imem.append(0)
        load(TBL_IMEM, 0, [imem[i] | (imem[i + 1] << 128)
                           for i in range(0, len(imem), 2)], 0)

        for p in range(N_PIPES):
            rows = {}
            for shp in self.shapes:
                for e in shp.elecs:
                    if e % N_PIPES != p:
                        continue
                    for k, row in enumerate(shp.rows[e]):
                        rows[shape_row(shp, e, k)] = row
            if not rows:
                continue
            top = max(rows) // 2 + 1
            data = []
            for w in range(top):
                word = 0
                for half in range(2):
                    a, b, c, d = rows.get(2 * w + half, (0, 0, 0, 0))
                    row = (mask(a, 24) | (mask(b, 24) << 24) |
                           (mask(c, 24) << 48) | (mask(d, 24) << 72))
                    word |= row << (96 * half)
                data.append(word)
            load(TBL_COEF, p * 512, data, 1)

        seg_words = []
        for d1, d2, d3, n in self.segs:
            seg_words.append(mask(d1, 64) | (mask(d2, 64) << 64) |
                             (mask(d3, 64) << 128) | (n << 192))
        if seg_words:
            load(TBL_SEG, 0, seg_words, 1)

        desc_words = []
        for d in self.descs:
            bits = self.desc_bits(d)
            for w in range(4):
                desc_words.append(mask(bits >> (256 * w), 256))
        if desc_words:
            load(TBL_DESC, 0, desc_words, 1)

        load(TBL_CAL, 0, [cal_word(self.cal[2 * w]) |
                          (cal_word(self.cal[2 * w + 1]) << 128)
                          for w in range(N_ELEC // 2)], 1)

        script = ["# loads into the fill bank, then swap"]
        for table, bank, first, offset, length in loads:
            addr = HOST_BASE + 32 * offset
            script += ["P %04x 00000004 00000000" % REG_DMA_STATUS,
                       "W %04x %08x" % (REG_DMA_ADDR_LO, addr & 0xFFFFFFFF),
                       "W %04x %08x" % (REG_DMA_ADDR_HI, addr >> 32),
                       "W %04x %08x" % (REG_DMA_LENGTH, length),
                       "W %04x %08x" % (REG_DMA_DEST,
                                        table | (bank << 4) | (first << 16)),
                       "W %04x %08x" % (REG_DMA_PUSH, 0)]
        script += ["P %04x 00000004 00000000" % REG_DMA_STATUS,
                   "W %04x %08x" % (REG_DMA_PUSH, 1),
                   "P %04x 00000017 00000000" % REG_DMA_STATUS,
                   "R %04x 00ff0020 00000000" % REG_DMA_STATUS,
                   "P %04x 00000030 00000030" % REG_STATUS,
                   "# zones, TTL delays and commit"]
        for ch, z in sorted(self.zones.items()):
            base = REG_ZONE_BASE + 64 * ch
            vals = [z["lane"], mask(z["x_lo"], 32), mask(z["x_lo"], 64) >> 32,
                    mask(z["x_hi"], 32), mask(z["x_hi"], 64) >> 32,
                    mask(z["v_max"], 32), mask(z["v_max"], 64) >> 32,
                    z["w1"], z["w0"], mask(z["thr_bright"], 24),
                    mask(z["thr_dark"], 24), z["gate_delay"]]
            for i, v in enumerate(vals):
                script.append("W %04x %08x" % (base + 4 * i, v))
        for ch in sorted(set(self.ttl_delay) | set(self.ttl_safe)):
            script.append("W %04x %08x" % (REG_TTL_BASE + 8 * ch,
                                           self.ttl_delay.get(ch, 0)))
            script.append("W %04x %08x" % (REG_TTL_BASE + 8 * ch + 4,
                                           self.ttl_safe.get(ch, 0)))
        script += ["W %04x %08x" % (REG_ABORT_ENABLE, 0),
                   "W %04x %08x" % (REG_CTRL, 0x10),
                   "W %04x %08x" % (REG_SEQ_START, 0),
                   "W %04x %08x" % (REG_CTRL, 0x01)]
        return words, loads, script

    def setup_ticks(self, n_words, n_ops):
        """Generous bound on the set-up time before CTRL.RUN."""
        return 3 * n_words + 60 * n_ops + 4000

    def write(self, out, frames):
        os.makedirs(os.path.join(out, "tables"), exist_ok=True)
        words, loads, script = self.host_and_script()
        run_by = self.setup_ticks(len(words), len(script))
        first_wait = self.prog.code[0]
        if first_wait[0] != OP["WAIT_TIME"] or first_wait[7] < run_by + 256:
            raise ValueError("first WAIT_TIME at %d leaves no room for the "
                             "set-up (%d ticks)" % (first_wait[7], run_by))
        self.frames = frames

        with open(os.path.join(out, "case.txt"), "w") as fp:
            fp.write("name %s\nseed %d\nhost_base 0x%x\nrun_ticks %d\n"
                     "frames %d\nrun_by %d\n" %
                     (self.name, self.seed, HOST_BASE, 16 * frames + 64,
                      frames, run_by))
        with open(os.path.join(out, "host.hex"), "w") as fp:
            for w in words:
                fp.write("%064x\n" % w)
        with open(os.path.join(out, "regs.txt"), "w") as fp:
            fp.write("\n".join(script) + "\n")
        with open(os.path.join(out, "pulses.txt"), "w") as fp:
            for ch, rise, fall in sorted(self.pulses, key=lambda p: p[1]):
                fp.write("%d %d %d\n" % (ch, rise, fall))
        with open(os.path.join(out, "plan.txt"), "w") as fp:
            for st in self.starts:
                d = self.descs[st["desc"]]
                t = d["traj"]
                fp.write("start lane %d desc %d op %s frame %d steps %d "
                         "settle %d start 0x%016x end 0x%016x shape %s\n" %
                         (st["lane"], st["desc"], st["op"], st["frame"],
                          t.steps, st["frame"] + t.steps + 1,
                          mask(t.start, 64), mask(t.endpoint, 64),
                          d["shape"].name))
            for note in self.notes:
                fp.write("note %s\n" % note)
            for line in self.expect:
                fp.write("expect %s\n" % line)
        self.wave = self.waveforms(frames)
        self.wave.astype("<f8").tofile(os.path.join(out, "wave.bin"))
        self.write_tables(os.path.join(out, "tables"), loads)

    def write_tables(self, out, loads):
        with open(os.path.join(out, "desc.txt"), "w") as fp:
            for i, d in enumerate(self.descs):
                shp = d["shape"]
                t = d["traj"]
                fp.write("%d kind %d win %d..%d junc %02x N %d pitch %d "
                         "origin %d sh %d recip %d seg %d+%d start %d "
                         "end %d rows %s\n" %
                         (i, d["kind"], shp.win_lo, shp.win_hi,
                          d["junctions"], shp.segments, shp.pitch,
                          shp.origin, shp.shift, shp.recip, d["seg_first"],
                          d["seg_count"], t.start, t.endpoint,
                          ",".join(str(r) for r in shp.row_base)))
        with open(os.path.join(out, "seg.txt"), "w") as fp:
            for i, (d1, d2, d3, n) in enumerate(self.segs):
                fp.write("%d %d %d %d %d\n" % (i, d1, d2, d3, n))
        with open(os.path.join(out, "program.txt"), "w") as fp:
            names = {v: k for k, v in OP.items()}
            for i, (op, a, b, c, d, e, target, imm) in \
                    enumerate(self.prog.code):
                fp.write("%4d %-12s a=%d b=%d c=%d d=%d e=%d target=%d "
                         "imm=%d\n" % (i, names[op], a, b, c, d, e, target,
                                       imm))
        with open(os.path.join(out, "loads.txt"), "w") as fp:
            for table, bank, first, offset, length in loads:
                fp.write("table %d bank %d first %d host_word %d length %d\n"
                         % (table, bank, first, offset, length))
        with open(os.path.join(out, "cal.txt"), "w") as fp:
            for e, c in enumerate(self.cal):
                fp.write("%d %s\n" % (e, " ".join("%s=%d" % kv
                                                  for kv in c.items())))


# ============================================================================
# Case builders
# ============================================================================

def zone(lane, x_lo, x_hi, v_max, w1=100, w0=30, bright=300, dark=-300,
         gate_delay=0):
    return dict(lane=lane, x_lo=x_lo, x_hi=x_hi, v_max=v_max, w1=w1, w0=w0,
                thr_bright=bright, thr_dark=dark, gate_delay=gate_delay)


def build_smoke(case):
    f0 = case.f0
    shp = case.shape("linear0", 40, 63, 48, 45.0)
    a = shp.origin + shp.length // 10
    b = shp.origin + shp.length * 7 // 10
    traj = Trajectory(a, hermite_path(a, [(120, b, 0), (60, (a + b) // 2, 0)]),
                      (a + b) // 2)
    end = case.start(0, case.desc(shp, "linear", traj), f0)

    # one window on detector 3, with its zone around the turning point
    ch = 3
    g = 0
    x_lo = shp.origin + shp.length * 6 // 10
    x_hi = shp.origin + shp.length * 8 // 10
    case.zones[ch] = zone(0, x_lo, x_hi, v_max=1 << 62, gate_delay=g)
    win_frame = f0 + 60
    win_len = 80
    case.action(16 * win_frame, 16 * win_frame - 100, "WINDOW", a=ch,
                imm=win_len)

    # a timed TTL edge, then a branch on the window
    case.ttl_delay[5] = 7
    case.action(16 * (win_frame + 2) + 3, 16 * (win_frame + 2) - 100, "TTL",
                a=5, b=1)
    case.emit_actions()
    case.prog.emit_jump("BRANCH", "bright", a=ch, c=0, d=1 << RES_BRIGHT)
    case.prog.emit("TTL", a=7, b=1)
    case.prog.emit("HALT")
    case.prog.label("bright")
    case.prog.emit("TTL", a=6, b=1)
    case.prog.emit("HALT")

    track = case.lane_positions()[0]
    frames = list(range(win_frame, win_frame + win_len))
    rate = []
    for f in frames:
        x = track.get(f, (traj.pos[-1], 0, 0))[0]
        rate.append(1.3 if x_lo <= x <= x_hi else 0.03)
    case.photons(ch, frames, g, rate)
    case.notes.append("window ch %d frames %d..%d" %
                      (ch, win_frame, win_frame + win_len - 1))

    # expected decision and the TTL edges around it
    result, tick = case.sprt(ch, 1, win_frame, win_len)
    ttl_ts = 16 * (win_frame + 2) + 3
    case.expect.append("ttl 5 1 %d %d" % (ttl_ts + 7, ttl_ts + 7))
    if result == RES_BRIGHT:
        case.expect.append("ttl 6 1 %d %d" % (tick + 13, tick + 20))
    else:
        case.expect.append("ttl 7 1 %d %d" % (tick + 13, tick + 20))
    return end + 40


def disjoint_shapes(case, segments, pitch_um):
    shapes = []
    for lane in range(N_LANES):
        shapes.append(case.shape("lane%d" % lane, 24 * lane, 24 * lane + 23,
                                 segments, pitch_um))
    return shapes


def build_lanes8(case):
    shapes = disjoint_shapes(case, 56, 40.0)
    last = 0
    for lane, shp in enumerate(shapes):
        start = shp.origin + int(case.rng.uniform(0.2, 0.8) * shp.length)
        traj = random_trajectory(case.rng, shp, start,
                                 int(case.rng.integers(250, 400)))
        d = case.desc(shp, "linear", traj)
        last = max(last, case.start(lane, d, case.f0 + lane))
    case.emit_actions()
    case.prog.emit("HALT")
    return last + 40


def build_throughput(case):
    shapes = disjoint_shapes(case, 56, 40.0)
    last = 0
    for lane, shp in enumerate(shapes):
        start = shp.origin + int(case.rng.uniform(0.2, 0.8) * shp.length)
        traj = random_trajectory(case.rng, shp, start, 10000)
        d = case.desc(shp, "linear", traj)
        last = max(last, case.start(lane, d, case.f0))
    case.emit_actions()
    case.prog.emit("HALT")
    case.notes.append("all lanes move frames %d..%d" %
                      (case.f0, case.f0 + 9999))
    return last + 40


def build_accuracy(case):
    rng = case.rng
    f0 = case.f0
    last = 0

    def seg_n():
        return int(rng.integers(36, 60))

    def pitch():
        return float(rng.uniform(24.0, 38.0))

    # linear primitives on lane 0, back to back
    shp = case.shape("linear", 0, 23, seg_n(), pitch())
    x = shp.origin + shp.length // 2
    frame = f0
    for _ in range(3):
        traj = random_trajectory(rng, shp, x, int(rng.integers(300, 500)))
        frame = case.start(0, case.desc(shp, "linear", traj), frame) + 16
        x = traj.endpoint
    last = max(last, frame)

    # approach, junction pass and exit on lane 1, on one axis
    n = seg_n()
    p = pitch()
    approach = case.shape("approach", 24, 47, n, p)
    origin = approach.origin + approach.length // 3
    passing = case.shape("pass", 36, 59, n, to_um(approach.pitch),
                         origin=origin)
    leave = case.shape("exit", 48, 71, n, to_um(approach.pitch),
                       origin=origin + approach.length // 3)
    x = approach.origin + approach.length * 2 // 3
    frame = f0 + 3
    chain = ((approach, "approach", passing), (passing, "pass", leave),
             (leave, "exit", leave))
    for shp, kind, after in chain:
        if not shp.origin <= x <= shp.origin + shp.length:
            raise ValueError("lane 1 starts outside grid %s" % shp.name)
        ends = (after.origin + after.length // 10,
                after.origin + after.length * 9 // 10)
        traj = random_trajectory(rng, shp, x, int(rng.integers(300, 450)),
                                 end_range=ends)
        d = case.desc(shp, kind, traj, junctions=0x01)
        frame = case.start(1, d, frame) + 16
        x = traj.endpoint
    last = max(last, frame)

    # split on lane 2 with partner lane 3, then merge back
    split = case.shape("split", 96, 119, seg_n(), pitch())
    x = split.origin + split.length // 2
    traj = random_trajectory(rng, split, x, int(rng.integers(300, 450)))
    part_end = split.origin + split.length * 3 // 4
    d = case.desc(split, "split", traj, part=(108, 119, part_end))
    frame = case.start(2, d, f0 + 5, op="SPLIT", partner=3) + 16
    traj = random_trajectory(rng, split, traj.endpoint,
                             int(rng.integers(300, 450)))
    d = case.desc(split, "merge", traj)
    frame = case.start(2, d, frame, op="MERGE", partner=3) + 16
    last = max(last, frame)

    # more linear motion on lane 4 with a coarse pitch
    shp = case.shape("linear4", 150, 173, int(rng.integers(28, 40)),
                     float(rng.uniform(40.0, 44.0)))
    x = shp.origin + shp.length // 2
    frame = f0 + 7
    for _ in range(2):
        traj = random_trajectory(rng, shp, x, int(rng.integers(400, 600)))
        frame = case.start(4, case.desc(shp, "linear", traj), frame) + 16
        x = traj.endpoint
    last = max(last, frame)

    case.emit_actions()
    case.prog.emit("HALT")
    return last + 40


def build_knots(case):
    f0 = case.f0
    shp = case.shape("knots", 48, 71, 40, 30.0)
    x0 = shp.origin
    pitch = shp.pitch
    n = shp.segments
    full = shp.origin + shp.length
    trajs = []

    # every frame on a knot, ending on the last knot
    trajs.append(Trajectory(x0, [[pitch, 0, 0, n]], full))
    # every frame one ulp below a knot, ending on the first knot
    trajs.append(Trajectory(full - 1, [[-pitch, 0, 0, n - 1],
                                       [-(pitch - 1), 0, 0, 1]], x0))
    # reversals inside both segments, ending on the last knot
    trajs.append(Trajectory(x0, hermite_path(x0, [
        (70, x0 + 30 * pitch, -pitch // 25), (70, full, 0)]), full))
    # starting on the last knot and moving back
    trajs.append(Trajectory(full, hermite_path(full, [
        (90, x0 + 20 * pitch - 1, 0)]), x0 + 20 * pitch - 1))
    frame = f0
    for t in trajs:
        if min(t.pos) < x0 or max(t.pos) > full:
            raise ValueError("knots trajectory leaves the grid")
        frame = case.start(0, case.desc(shp, "linear", t), frame) + 16

    # a second lane on an odd pitch, reversing inside a cubic segment
    shp2 = case.shape("knots2", 120, 143, 33, 37.0)
    p2 = shp2.pitch
    start = shp2.origin + 3 * p2
    t = Trajectory(start, hermite_path(start, [
        (70, shp2.origin + 25 * p2, -9 * p2 // 70),
        (80, shp2.origin + 8 * p2 + 1, 0)]), shp2.origin + 8 * p2 + 1)
    if min(t.pos) < shp2.origin or max(t.pos) > shp2.origin + shp2.length:
        raise ValueError("knots2 trajectory leaves the grid")
    frame = max(frame, case.start(1, case.desc(shp2, "linear", t), f0 + 2))
    case.emit_actions()
    case.prog.emit("HALT")
    return frame + 40


BUILDERS = {
    "smoke": build_smoke,
    "lanes8": build_lanes8,
    "accuracy": build_accuracy,
    "knots": build_knots,
    "throughput": build_throughput,
}


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--case", required=True, choices=sorted(BUILDERS))
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()

    # Rebuild with a later first frame until the set-up fits before it;
    # the same seed gives the same draws every time
    f0 = 400
    while True:
        case = Case(args.case, args.seed)
        case.f0 = f0
        frames = BUILDERS[args.case](case)
        words, _, script = case.host_and_script()
        need = case.setup_ticks(len(words), len(script)) + 512
        if case.prog.code[0][7] >= need:
            break
        f0 += (need - case.prog.code[0][7]) // 16 + 16
    case.write(args.out, frames)
    print("bcy_gen: %s seed %d: %d frames, %d starts, %d descriptors, "
          "%d segments, %d pulses" %
          (args.case, args.seed, frames, len(case.starts), len(case.descs),
           len(case.segs), len(case.pulses)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
