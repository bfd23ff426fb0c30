#!/usr/bin/env python3
# ============================================================================
# bcy_gen.py : top-level test case generator
# ============================================================================

import argparse
import os
import re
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
IMEM_WORDS = 8192
FAULT_DEPTH = 32
ONE_UM = 1 << 48
Q_COEF = 256
MAX_SWING = 1024
ISSUE_LATENCY = 12
TTL_LEAD = 5

# Frame timing after the post-processing. The strobe of frame F is at tick
# 16F + STROBE_TICK, and its counting interval starts there plus the gate
# delay and ends INTERVAL_TICKS later, at 16F + END_TICK plus the delay.
MIX_TICKS = 5
STROBE_TICK = 41 + MIX_TICKS
INTERVAL_TICKS = 16
END_TICK = STROBE_TICK + INTERVAL_TICKS

# An armed lane selects its candidate this many ticks after the interval
# that decides ends (three to post the result, two to select)
ARM_SELECT_TICKS = 5
HOST_BASE = 0x0000_0001_2340_0000

BCY_TRIGGER = 32

# ============================================================================
# Encodings from the software register header
# ============================================================================

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                      "include", "bcy_iss_regs.h")


def read_header(path):
    """Integer macros of the header, by name without the BCY_ prefix."""
    define = re.compile(r"#define\s+BCY_(\w+)\s+(0[xX][0-9a-fA-F]+|\d+)"
                        r"[uUlL]*\s*(/\*.*\*/)?\s*$")
    values = {}
    with open(path) as f:
        for line in f:
            m = define.match(line)
            if m:
                values[m.group(1)] = int(m.group(2), 0)
    return values


H = read_header(HEADER)

KIND = {"linear": H["KIND_LINEAR"], "approach": H["KIND_APPROACH"],
        "pass": H["KIND_PASS"], "exit": H["KIND_EXIT"],
        "split": H["KIND_SPLIT"], "merge": H["KIND_MERGE"]}

OP = {name: H["OPCODE_" + name] for name in (
    "NOP", "DELAY", "WAIT_TIME", "WAIT_TRIG", "WAIT_RESULT", "BRANCH", "JUMP",
    "LOOP_SET", "LOOP", "LANE_START", "LANE_ARM", "LANE_RELEASE", "SPLIT",
    "MERGE", "WINDOW", "TTL", "IRQ", "ABORT", "HALT")}

# Correction instructions, at the codes of the interface specification
# (section 14.5) where the header does not list them yet
OP.update({name: H.get("OPCODE_" + name, code) for name, code in (
    ("CAM_WAIT", 0x09), ("CAM_BRANCH", 0x0A), ("CAM_WINDOW", 0x1C))})

RES_BRIGHT = H["RESULT_BRIGHT"]
RES_DARK = H["RESULT_DARK"]
RES_UNDECIDED = H["RESULT_UNDECIDED"]
RES_TIMEOUT = H["RESULT_TIMEOUT"]
RES_ABORTED = H["RESULT_ABORTED"]

FLT_DMA_ERROR = H["FAULT_DMA_ERROR"]
FLT_SWAP_CANCELLED = H["FAULT_SWAP_CANCELLED"]
FLT_LATE_CMD = H["FAULT_LATE_CMD"]
FLT_RESULT_LOST = H["FAULT_RESULT_LOST"]
FLT_ILLEGAL_LANE = H["FAULT_ILLEGAL_LANE"]
FLT_DEADLOCK = H["FAULT_DEADLOCK"]
FLT_WINDOW_CLAMP = H["FAULT_WINDOW_CLAMP"]
FLT_STEP_CLAMP = H["FAULT_STEP_CLAMP"]
FLT_READOUT_TIMEOUT = H["FAULT_READOUT_TIMEOUT"]
FLT_LATE_TTL = H["FAULT_LATE_TTL"]

LANE_IDLE = H["LANE_IDLE"]
LANE_HOLD = H["LANE_HOLD"]

TBL_IMEM = H["TABLE_IMEM"]
TBL_COEF = H["TABLE_COEF"]
TBL_SEG = H["TABLE_SEG"]
TBL_DESC = H["TABLE_DESC"]
TBL_CAL = H["TABLE_CAL"]

REG_CTRL = H["REG_CTRL"]
REG_STATUS = H["REG_STATUS"]
REG_CLAMP_COUNT = H["REG_CLAMP_COUNT"]
REG_CLAMP_STICKY = H["REG_CLAMP_STICKY_BASE"]
REG_SEQ_START = H["REG_SEQ_START"]
REG_DMA_ADDR_LO = H["REG_DMA_ADDR_LO"]
REG_DMA_ADDR_HI = H["REG_DMA_ADDR_HI"]
REG_DMA_LENGTH = H["REG_DMA_LENGTH"]
REG_DMA_DEST = H["REG_DMA_DEST"]
REG_DMA_PUSH = H["REG_DMA_PUSH"]
REG_DMA_STATUS = H["REG_DMA_STATUS"]
REG_ABORT_ENABLE = H["REG_ABORT_ENABLE"]
REG_LANE_STATE = H["REG_LANE_STATE_BASE"]
REG_ZONE_BASE = H["REG_ZONE_BASE"]
REG_TTL_BASE = H["REG_TTL_BASE"]

# Camera registers (interface specification, section 14.9)
REG_CAM_GAIN = H.get("REG_CAM_GAIN", 0x0100)
REG_CAM_ERR_MAX = H.get("REG_CAM_ERR_MAX", 0x0104)
REG_CAM_TRIM_MAX = H.get("REG_CAM_TRIM_MAX", 0x0108)
REG_CAM_TRIM_STEP = H.get("REG_CAM_TRIM_STEP", 0x010C)
REG_CAM_COUNT = H.get("REG_CAM_COUNT", 0x0110)
REG_CAM_LANE = H.get("REG_CAM_LANE_BASE", 0x0140)
REG_CAM_TARGET_SET = H.get("REG_CAM_TARGET_SET_BASE", 0x01C0)
CAM_LIMIT_SHIFT = 20
CAM_GAIN_ONE = 0x8000

CTRL_RUN = H["CTRL_RUN_MASK"]
CTRL_ABORT = H["CTRL_ABORT_MASK"]
CTRL_ABORT_CLEAR = H["CTRL_ABORT_CLEAR_MASK"]
CTRL_COMMIT = H["CTRL_COMMIT_MASK"]
CTRL_CLAMP_CLEAR = H["CTRL_CLAMP_CLEAR_MASK"]

# Issue commands this many ticks ahead of their timestamp, so staging and
# the grant are done before the start
LEAD_TICKS = 200
ELEC_PITCH_UM = 100.0

# A request that can be granted at once is granted within this many frames
# of its command; plans never depend on the exact frame
STAGE_FRAMES = (1, 6)

# Detector pulses, in ps. The testbench clock is 575 MHz rounded to the
# picosecond. The specification does not say which clock edge samples a
# rising edge close to it, so rising edges keep EDGE_MARGIN_PS from every
# clock edge, while falling edges may fall anywhere.
CLOCK_PS = 1739
EDGE_MARGIN_PS = 300
MIN_HIGH_PS = 4000
MIN_LOW_PS = 4000
INTERVAL_PS = 16 * CLOCK_PS

# Settle frames at the endpoint after every primitive, and the first frame
# after a start of S steps at F0 in which the lane's next start can act,
# F0 + S + AFTER_STEPS
SETTLE_FRAMES = 2
AFTER_STEPS = SETTLE_FRAMES + 1

# Ticks from the sample point that ends a lane's bank reference to the last
# calibration read of its last frame, and to the earliest write of a load
# that waited for it: start 17, address 2, beat 1 and table stages 3
LAST_CAL_READ = 19
EARLIEST_CAL_WRITE = 17 + 2 + 1 + 3
CAL_MARGIN = EARLIEST_CAL_WRITE - LAST_CAL_READ

# Line filter check: frames left out from a code at depth below 2 or a
# clamped code, which enters the filter as an unshaped step
LINE_SETTLE_FRAMES = 28

# Playback rates in fine steps per frame
RATE_MIN = H["RATE_MIN"]
RATE_MAX = H["RATE_MAX"]


def mask(v, width):
    return v & ((1 << width) - 1)


def field(word, name):
    """Signed field NAME of a packed word."""
    width = H[name + "_WIDTH"]
    v = mask(word >> H[name + "_SHIFT"], width)
    if name in ("CAL_GAIN", "CAL_STEP"):
        return v
    return v - (1 << width) if v >> (width - 1) else v


def put(name, value, shift=0):
    """Value placed in field NAME of a table word or instruction."""
    width = H[name + "_WIDTH"]
    if not -(1 << (width - 1)) <= value < (1 << width):
        raise ValueError("%s of %d does not fit %d bits" % (name, value, width))
    return mask(value, width) << (H[name + "_SHIFT"] + shift)


def armed_start(end_tick):
    """Frame in which an armed lane starts the candidate selected by a
    decision on the interval ending at end_tick."""
    return -(-(end_tick + ARM_SELECT_TICKS) // 16)


def to_um(x):
    return x / ONE_UM


def from_um(x_um):
    return int(round(x_um * ONE_UM))


def elec_um(e):
    """Centre of electrode e on the position axis, in micrometers."""
    return (e - 95.5) * ELEC_PITCH_UM


def elec_x(e):
    return from_um(elec_um(e))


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


class Play:
    """Frames of a trajectory played at r fine steps per frame."""

    def __init__(self, traj, r):
        if not RATE_MIN <= r <= RATE_MAX:
            raise ValueError("rate %d outside %d..%d" %
                             (r, RATE_MIN, RATE_MAX))
        self.rate = r
        self.jumps = []
        self.crossings = []
        self.landings = []
        self.short = []
        counts = [s[3] for s in traj.segs]
        last = len(counts) - 1
        seg = 0
        left = counts[0]
        done = 0
        index = [0]

        # Segments read ahead of the one in use. The two staged frames find
        # what they need, later frames gain one a frame up to two.
        ahead = min(last, 1)
        staged = 2
        while done < traj.steps:
            entered = 0

            # rule 1: a spent segment is left without a crossing
            while left == 0 and seg < last:
                seg += 1
                left = counts[seg]
                entered += 1
            taken = min(r, left)
            left -= taken
            crossed = False

            # rule 3: one crossing, rule 4: never past a second segment,
            # and never into a segment not yet read
            if taken < r and left == 0 and seg < last and \
                    (staged or entered < ahead):
                seg += 1
                left = counts[seg]
                more = min(r - taken, left)
                left -= more
                taken += more
                crossed = True
                entered += 1
            ahead = (max(ahead, entered) if staged else ahead) - entered
            if staged < 2:
                ahead = min(ahead + 1, 2)
            staged = max(staged - 1, 0)
            done += taken
            frame = len(self.jumps)
            self.jumps.append(taken)
            if crossed:
                self.crossings.append(frame)
            if left == 0 and taken == r and done < traj.steps:
                self.landings.append(frame)
            if taken < r and done < traj.steps:
                self.short.append(frame)
            index.append(done)
        self.steps = len(self.jumps)
        if r == 1:
            self.pos = traj.pos
            self.vel = traj.vel
        else:
            self.pos = [traj.pos[i] for i in index]
            self.vel = [wrap(b - a) for a, b in zip(self.pos, self.pos[1:])]
            self.vel.append(0)


def wrap(v):
    return mask(v + (1 << 63), 64) - (1 << 63)


class Trajectory:
    def __init__(self, start, segs, endpoint):
        self.start = start
        self.endpoint = endpoint
        self.segs, self.pos, self.vel = land(start, segs, endpoint)
        self.steps = sum(s[3] for s in self.segs)
        self.plays = {}

    def play(self, r=1):
        if r not in self.plays:
            self.plays[r] = Play(self, r)
        return self.plays[r]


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

FIR_ONE = 1 << H["CAL_FIR_FRAC"]

# Share of electrodes with a single pole and with none, in two-pole sets
SINGLE_POLE_SHARE = 0.15
NO_POLE_SHARE = 0.1

# Packed calibration word to the board poles it was made for
CAL_POLES = {}

COUPLE_ONE = 1 << H["CAL_COUPLE_FRAC"]
COUPLE_REACH = 16


def taps_of_poles(p1, p2):
    """Taps that cancel the line filter of poles p1 and p2: f0 and f2
    rounded, f1 set so that the three sum to exactly one."""
    f0 = int(round(FIR_ONE / ((1 - p1) * (1 - p2))))
    f2 = int(round(FIR_ONE * p1 * p2 / ((1 - p1) * (1 - p2))))
    return f0, FIR_ONE - f0 - f2, f2


def poles_of_taps(f0, f1, f2):
    """Real poles whose filter the taps invert, for a record made without
    them. Rounding can leave a double pole slightly complex, which is taken
    as real."""
    if f0 <= 0:
        return 0.0, 0.0
    total = -f1 / f0
    product = f2 / f0
    root = np.sqrt(max(total * total - 4 * product, 0.0))
    return (total + root) / 2, (total - root) / 2


def make_cal(rng, step=4095, pole_max=0.45, window=None, poles=1,
             pole_list=None):
    """Calibration of every electrode. poles=1 draws one pole per electrode
    up to pole_max. poles=2 draws two poles up to 0.5 each, with a few
    single-pole and pole-free electrodes among them. pole_list gives the
    poles instead, one (p1, p2) pair for every electrode or a single pair
    for all. Gains, offsets and safe codes are drawn in every case."""
    if pole_list is not None and len(pole_list) == 2 and \
            np.isscalar(pole_list[0]):
        pole_list = [tuple(pole_list)] * N_ELEC
    cal = []
    for e in range(N_ELEC):
        if pole_list is not None:
            p1, p2 = (float(p) for p in pole_list[e])
        elif poles == 1:
            p1, p2 = rng.uniform(0.0, pole_max), 0.0
        else:
            kind = rng.random()
            p1, p2 = rng.uniform(0.0, 0.5, 2)
            if kind < NO_POLE_SHARE:
                p1, p2 = 0.0, 0.0
            elif kind < NO_POLE_SHARE + SINGLE_POLE_SHARE:
                p2 = 0.0
            p1, p2 = float(p1), float(p2)
        if not (0.0 <= p1 < 1.0 and 0.0 <= p2 < 1.0):
            raise ValueError("poles %f and %f of electrode %d outside [0, 1)"
                             % (p1, p2, e))
        f0, f1, f2 = taps_of_poles(p1, p2)
        gain = int(round(rng.uniform(0.85, 1.0) * 32768))
        offset = int(rng.integers(-250, 251))
        lo, hi = window if window else (-32768, 32767)
        safe = int(rng.integers(-100, 101))
        cal.append(dict(f0=f0, f1=f1, f2=f2, gain=gain, offset=offset,
                        min=lo, max=hi, safe=safe, step=step, p1=p1, p2=p2))
    return cal


def record_poles(c):
    """Board poles of a record: those it was drawn with while its taps still
    follow from them, else the poles its taps invert."""
    taps = (c["f0"], c["f1"], c.get("f2", 0))
    if "p1" in c and taps_of_poles(c["p1"], c.get("p2", 0.0)) == taps:
        return c["p1"], c.get("p2", 0.0)
    return poles_of_taps(*taps)


def cal_word(c):
    v = put("CAL_F0", c["f0"])
    v |= put("CAL_F1", c["f1"])
    v |= put("CAL_F2", c.get("f2", 0))
    v |= put("CAL_GAIN", c["gain"])
    v |= put("CAL_OFFSET", c["offset"])
    v |= put("CAL_MIN", c["min"])
    v |= put("CAL_MAX", c["max"])
    v |= put("CAL_SAFE", c["safe"])
    v |= put("CAL_STEP", c["step"])
    for t, (d, coef) in enumerate(c.get("terms", ())):
        at = H["CAL_TERM_SHIFT"] + H["CAL_TERM_STRIDE"] * t
        v |= put("CAL_TERM_OFFSET", offset_code(d), at)
        v |= put("CAL_TERM_COEF", coef, at)
    v |= put("CAL_REST", c.get("rest", 0))
    CAL_POLES[v] = record_poles(c)
    return v


def offset_code(d):
    """Offset code of a coupling term to the neighbor at e + d."""
    if not 1 <= abs(d) <= COUPLE_REACH:
        raise ValueError("coupling offset %d out of range" % d)
    return d - 1 if d > 0 else d + 32


def coupled(cal):
    return any(coef for c in cal for _, coef in c.get("terms", ()))


def cal_words(cal):
    return [cal_word(c) for c in cal]


def coef_words(rows):
    """Coefficient words of one pipeline from a row number to row map."""
    top = max(rows) // 2 + 1
    data = []
    for w in range(top):
        word = 0
        for half in range(2):
            a, b, c, d = rows.get(2 * w + half, (0, 0, 0, 0))
            row = (put("COEF_A", a) | put("COEF_B", b) |
                   put("COEF_C", c) | put("COEF_D", d))
            word |= row << (H["COEF_ROW_BITS"] * half)
        data.append(word)
    return data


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
            out.append(put("INSTR_OPCODE", op) | put("INSTR_A", a) |
                       put("INSTR_B", b) | put("INSTR_C", c) |
                       put("INSTR_D", d) | put("INSTR_E", e) |
                       put("INSTR_TARGET", target) | put("INSTR_IMM", imm))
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
        self.edges = {}
        self.lane_free = [0] * N_LANES
        self.actions = []
        self.notes = []
        self.expect = []
        self.frames = 0
        self.f0 = 0

        # directed cases
        self.directed = False
        self.timed = []
        self.bank_sets = [dict(bank=1, cal=None, descs=None)]
        self.run_at = None
        self.keys = {}
        self.faults = []
        self.end_pos = {}
        self.end_state = {}
        self.aborted = None
        self.swaps = []
        self.abort_frame = None
        self.sets = []
        self.chan_end = {}
        self.setup_words = 0
        self.setup_ops = 0
        self.imem_patch = {}

        # camera correction
        self.camera = None
        self.cam_regs = []
        self.trim_max = 0
        self.no_margin = set()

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
        v = put("DESC_KIND", d["kind"])
        v |= put("DESC_WIN_LO", shp.win_lo)
        v |= put("DESC_WIN_HI", shp.win_hi)
        v |= put("DESC_JUNCTIONS", d["junctions"])
        v |= put("DESC_SEGMENTS", shp.segments)
        v |= put("DESC_SHIFT", shp.shift)
        v |= put("DESC_RECIP", shp.recip)
        v |= put("DESC_ORIGIN", shp.origin)
        v |= put("DESC_PITCH", shp.pitch)
        v |= put("DESC_LENGTH", shp.length)
        v |= put("DESC_START", t.start)
        v |= put("DESC_ENDPOINT", t.endpoint)
        v |= put("DESC_SEG_FIRST", d["seg_first"])
        v |= put("DESC_SEG_COUNT", d["seg_count"])
        for p in range(N_PIPES):
            v |= put("DESC_ROW_BASE", shp.row_base[p],
                     H["DESC_ROW_BASE_STRIDE"] * p)
        if d["part"]:
            part_lo, part_hi, part_end = d["part"]
            v |= put("DESC_PART_END", part_end)
            v |= put("DESC_PART_LO", part_lo)
            v |= put("DESC_PART_HI", part_hi)
        return v

    # ------------------------------------------------------------------
    # Lane commands
    # ------------------------------------------------------------------

    def start(self, lane, desc, frame, op="LANE_START", partner=0, rate=1):
        """Starts desc on lane at a frame, issued after the lane is free."""
        d = self.descs[desc]
        ts = 16 * frame
        issue = max(ts - LEAD_TICKS, 16 * self.lane_free[lane] + 16)
        if issue > ts - 100:
            raise ValueError("lane %d start at frame %d too early" %
                             (lane, frame))
        if op == "LANE_START":
            self.action(ts, issue, op, a=lane, b=desc, imm=rate - 1)
        else:
            self.action(ts, issue, op, a=lane, b=desc, c=partner,
                        imm=rate - 1)
        steps = d["traj"].play(rate).steps
        self.starts.append(dict(lane=lane, desc=desc, frame=frame,
                                steps=steps, op=op, partner=partner, ts=ts,
                                rate=rate))
        self.lane_free[lane] = frame + steps + AFTER_STEPS
        if op in ("SPLIT", "MERGE"):
            self.lane_free[partner] = max(self.lane_free[partner],
                                          frame + steps + AFTER_STEPS)
        return frame + steps + AFTER_STEPS

    def action(self, ts, issue, op, **fields):
        self.actions.append((ts, len(self.actions), issue, op, fields))

    def emit_actions(self):
        """Emits every timed command in timestamp order."""
        for ts, _, issue, op, fields in sorted(self.actions):
            self.prog.at(ts, issue)
            self.prog.emit(op, **fields)
        self.actions = []

    def emit_issued(self):
        """Emits every timed command in issue order. A WAIT_TIME sets the
        cursor back when a command's timestamp is below it."""
        prog = self.prog
        for ts, _, issue, op, fields in sorted(self.actions,
                                               key=lambda a: (a[2], a[1])):
            if prog.cursor is None or prog.exec_tick < issue or \
                    ts < prog.cursor:
                prog.wait_time(max(issue, prog.exec_tick))
            if ts < prog.cursor:
                raise ValueError("timestamp %d issued at %d" % (ts, issue))
            if ts > prog.cursor:
                prog.emit("DELAY", imm=ts - prog.cursor)
                prog.cursor = ts
            prog.emit(op, **fields)
        self.actions = []

    def lane_cmd(self, lane, op, ts, issue=None, desc=None, start=None,
                 partner=0, arm=None, cal=None, rate=1):
        """Lane command with the frame the plan expects it to start in.

        ts is the timestamp tick and issue the tick the sequencer issues it
        from. start is None for a command that is refused or never starts.
        An arm takes desc as (bright, dark) and arm as (channel, back,
        result), and starts the candidate that the result selects.
        """
        if issue is None:
            issue = ts - LEAD_TICKS
        fields = dict(a=lane)
        chosen = desc
        if op == "LANE_ARM":
            fields.update(b=desc[0], c=desc[1], d=arm[0], e=arm[1])
            chosen = desc[0] if arm[2] == RES_BRIGHT else desc[1]
        elif op in ("SPLIT", "MERGE"):
            fields.update(b=desc, c=partner)
        elif op == "LANE_START":
            fields.update(b=desc)
        if op != "LANE_RELEASE":
            fields.update(imm=rate - 1)
        self.action(ts, issue, op, **fields)
        if start is None:
            return None
        if start < (ts + 15) // 16:
            raise ValueError("lane %d planned to start before its "
                             "timestamp" % lane)
        steps = self.start_desc(dict(desc=chosen))["traj"].play(rate).steps
        self.starts.append(dict(lane=lane, desc=chosen, frame=start,
                                steps=steps, op=op, partner=partner,
                                cal=cal, ts=ts, rate=rate))
        return start + steps + AFTER_STEPS

    def start_desc(self, st):
        return st.get("desc_dict") or self.descs[st["desc"]]

    def played(self, st):
        return self.start_desc(st)["traj"].play(st.get("rate", 1))

    def at_tick(self, tick, *lines):
        """Register operations that the script runs at a tick."""
        self.timed.append((tick, list(lines)))

    def expect_fault(self, code, index, frame_lo, frame_hi):
        self.faults.append((code, index, frame_lo, frame_hi))

    # ------------------------------------------------------------------
    # Photons
    # ------------------------------------------------------------------

    def clear_of_clock(self, rise):
        """Moves a rising edge forward out of the margin around a clock
        edge, by no more than the margin requires."""
        phase = rise % CLOCK_PS
        if phase < EDGE_MARGIN_PS:
            return rise + EDGE_MARGIN_PS - phase
        if phase > CLOCK_PS - EDGE_MARGIN_PS:
            return rise + CLOCK_PS - phase + EDGE_MARGIN_PS
        return rise

    def place(self, channel, rise, width):
        """Adds a pulse unless it breaks the width and gap rules against
        the channel's other pulses, as a detector's dead time would."""
        pulses = self.edges.setdefault(channel, [])
        fall = rise + width
        for r, f in pulses:
            if rise < f + MIN_LOW_PS and r < fall + MIN_LOW_PS:
                return False
        pulses.append((rise, fall))
        return True

    def pulse_width(self):
        if self.rng.random() < 0.3:
            return MIN_HIGH_PS
        return int(self.rng.integers(MIN_HIGH_PS, 15000))

    def burst(self, channel, start, count, end=None):
        """Pulses at the minimum width and gap, from start on, with every
        rising edge before end."""
        rise = self.clear_of_clock(int(start))
        placed = 0
        for _ in range(count):
            if end is not None and rise >= end:
                break
            if self.place(channel, rise, MIN_HIGH_PS):
                placed += 1
            rise = self.clear_of_clock(rise + MIN_HIGH_PS + MIN_LOW_PS)
        return placed

    def photons(self, channel, spans, bursts=0):
        """Poisson photon arrivals at a random phase to the clock. spans
        lists (from_ps, to_ps, rate), rate in photons per counting
        interval. Bursts at the minimum spacing start anywhere in the
        spans and go in first, and an arrival that the detector would
        still be busy with is lost."""
        if "free %d" % channel not in self.expect:
            self.expect.append("free %d" % channel)
        lo = min(a for a, _, _ in spans)
        hi = max(b for _, b, _ in spans)
        for _ in range(bursts):
            self.burst(channel, self.rng.uniform(lo, hi),
                       int(self.rng.integers(2, 7)), hi)
        arrivals = []
        for a, b, rate in spans:
            n = int(self.rng.poisson(rate * (b - a) / INTERVAL_PS))
            arrivals.extend(self.rng.uniform(a, b, n))
        for t in sorted(arrivals):
            rise = self.clear_of_clock(int(t))
            if rise < hi:
                self.place(channel, rise, self.pulse_width())

    def photon_seen(self, channel, tick):
        """One pulse of the minimum width at a random phase, seen at tick:
        its rising edge lies in tick - 3, whose ending clock edge first
        samples it."""
        lo = (tick - 3) * CLOCK_PS + EDGE_MARGIN_PS
        hi = (tick - 2) * CLOCK_PS - EDGE_MARGIN_PS
        rise = int(self.rng.integers(lo, hi + 1))
        if not self.place(channel, rise, MIN_HIGH_PS):
            raise ValueError("pulse seen at %d on channel %d is too close "
                             "to another" % (tick, channel))

    def frame_ps(self, frame, gate_delay=0):
        """Earliest rising edge seen in the counting interval of a frame,
        in ps."""
        return self.seen_ps(16 * frame + STROBE_TICK + gate_delay)

    def seen_ps(self, tick):
        """Earliest rising edge seen at tick or later, in ps."""
        return (tick - 3) * CLOCK_PS

    def pulse_lines(self):
        """Every pulse as (channel, rise_ps, fall_ps). Tick pulses get a
        random phase inside their ticks."""
        out = []
        for ch, rise, fall in self.pulses:
            r = rise * CLOCK_PS + int(self.rng.integers(
                EDGE_MARGIN_PS, CLOCK_PS - EDGE_MARGIN_PS + 1))
            f = fall * CLOCK_PS + int(self.rng.integers(0, CLOCK_PS))
            out.append((ch, r, max(f, r + MIN_HIGH_PS)))
        for ch, pulses in self.edges.items():
            out.extend((ch, r, f) for r, f in pulses)
        out.sort(key=lambda p: (p[0], p[1]))
        for (c0, r0, f0), (c1, r1, f1) in zip(out, out[1:]):
            if c0 == c1 and r1 < f0 + MIN_LOW_PS:
                raise ValueError("pulses on channel %d at %d and %d ps "
                                 "closer than the gap" % (c0, r0, r1))
        for ch, r, f in out:
            if f - r < MIN_HIGH_PS or self.clear_of_clock(r) != r:
                raise ValueError("pulse on channel %d at %d ps breaks the "
                                 "pulse rules" % (ch, r))
        out.sort(key=lambda p: (p[1], p[0]))
        return out

    # ------------------------------------------------------------------
    # Output
    # ------------------------------------------------------------------

    def lane_positions(self):
        """Per lane, frame to (position, velocity, start index)."""
        track = [dict() for _ in range(N_LANES)]
        for i, st in enumerate(self.starts):
            t = self.played(st)
            for j, x in enumerate(t.pos):
                track[st["lane"]][st["frame"] + j] = (x, t.vel[j], i)
            for j in range(SETTLE_FRAMES):
                track[st["lane"]][st["frame"] + len(t.pos) + j] = \
                    (t.pos[-1], 0, i)
        return track

    def position(self, lane, f):
        """Planned position and velocity of a lane in frame f."""
        if self.abort_frame is not None and f > self.abort_frame:
            x, _ = self.position(lane, self.abort_frame)
            return x, 0
        best = None
        for st in self.starts:
            if st["lane"] == lane and st["frame"] <= f and \
                    (best is None or st["frame"] >= best[0]):
                best = (st["frame"], st)
        for set_lane, frame, x in self.sets:
            if set_lane == lane and frame <= f and \
                    (best is None or frame >= best[0]):
                best = (frame, x)
        if best is None:
            return 0, 0
        if not isinstance(best[1], dict):
            return best[1], 0
        t = self.played(best[1])
        j = f - best[0]
        if j >= len(t.pos):
            return t.pos[-1], 0
        return t.pos[j], t.vel[j]

    def gate(self, ch, f):
        z = self.zones[ch]
        x, v = self.position(z["lane"], f)
        return z["x_lo"] <= x <= z["x_hi"] and abs(v) < z["v_max"]

    def window(self, ch, number, first, length, gate_delay=None):
        """Plans one window frame by frame and returns (result, tick).

        An interval that begins before the end of the channel's previous
        one is blind and skipped. The window ends at its decision, and an
        early decision leaves the next interval's end as the channel's.
        The expected result is recorded.
        """
        z = self.zones[ch]
        g = z["gate_delay"] if gate_delay is None else gate_delay
        llr = 0
        opened = False
        result = None
        end = None
        for f in range(first, first + length):
            start = 16 * f + STROBE_TICK + g
            end = start + INTERVAL_TICKS
            if start < self.chan_end.get(ch, 0):
                continue
            self.chan_end[ch] = end
            if not self.gate(ch, f):
                continue
            opened = True
            n = sum(1 for c, rise, _ in self.pulses
                    if c == ch and start <= rise + 3 < end)
            llr = max(min(llr + min(n, 255) * z["w1"] - z["w0"],
                          (1 << 23) - 1), -(1 << 23))
            if llr >= z["thr_bright"]:
                result = RES_BRIGHT
            elif llr <= z["thr_dark"]:
                result = RES_DARK
            if result is not None:
                if f < first + length - 1:
                    self.chan_end[ch] = end + 16
                break
        if result is None:
            result = RES_UNDECIDED if opened else RES_TIMEOUT
        self.expect.append("result %d %d %d %d" % (ch, number, result, end))
        return result, end

    def photon(self, channel, tick):
        """One detector pulse that counts at tick."""
        self.pulses.append((channel, tick - 3, tick))

    def bank_cal(self, f):
        """Calibration of the playing bank in frame f: the last set loaded
        at set-up, then each timed swap from its first frame."""
        cal = self.bank_sets[-1]["cal"] or self.cal
        for frame, swapped in self.swaps:
            if f >= frame:
                cal = swapped
        return cal

    def holds(self, frames):
        """Electrodes that each lane holds without evaluating them, frame by
        frame: from the end of a start's settle frames to the lane's next
        start, a merge that takes it, or the abort. A split leaves its part
        with the partner."""
        held = [set() for _ in range(frames)]
        stop = frames if self.abort_frame is None else \
            min(frames, self.abort_frame)
        events = {}
        for st in self.starts:
            events.setdefault(st["lane"], []).append(st["frame"])
            if st["op"] in ("SPLIT", "MERGE"):
                events.setdefault(st["partner"], []).append(st["frame"])

        def next_event(lane, after):
            later = [f for f in events.get(lane, []) if f > after]
            return min(later + [stop])

        for st in self.starts:
            if self.abort_frame is not None and \
                    st["frame"] >= self.abort_frame:
                continue
            d = self.start_desc(st)
            last = st["frame"] + st["steps"] + SETTLE_FRAMES
            own = set(d["shape"].elecs)
            if st["op"] == "SPLIT":
                lo, hi, _ = d["part"]
                part = {e for e in own if lo <= e <= hi}
                own -= part
                for f in range(last + 1, next_event(st["partner"],
                                                    st["frame"])):
                    held[f] |= part
            for f in range(last + 1, next_event(st["lane"], st["frame"])):
                held[f] |= own
        return held

    def play_position(self, f, first, last, shp, traj):
        """Position in frame f of a start played from frame first to last,
        held inside its shape, or None where it does not play. A start
        that the abort frame cuts short plays no more from that frame."""
        if not first <= f <= last:
            return None
        if self.abort_frame is not None and first < self.abort_frame <= f:
            return None
        x = traj.pos[min(f - first, len(traj.pos) - 1)]
        return min(max(x, shp.origin), shp.origin + shp.length)

    def line_frame(self, line, f, held, settled):
        """Fills frame f of the line plan with the held voltage of every
        electrode settled by then. The plan is empty from the abort on."""
        ready = (settled >= 0) & (f >= settled)
        if self.abort_frame is not None and f >= self.abort_frame:
            ready[:] = False
        line[f, ready] = held[ready]

    def waveforms(self, frames):
        """SciPy codes before rounding at every planned position, and the
        voltage behind the line filter (self.line).

        Each electrode keeps its two previous spline values and their
        depth. The line plan holds gain * h + offset of the latest
        evaluation, and is left out for LINE_SETTLE_FRAMES from every
        evaluation at depth 0 or 1, whose code the taps do not shape."""
        if coupled(self.cal) or any(coupled(st.get("cal") or [])
                                    for st in self.starts) or \
                any(coupled(cal) for _, cal in self.swaps):
            return self.coupled_waveforms(frames)
        wave = np.full((frames, N_ELEC), np.nan)
        line = np.full((frames, N_ELEC), np.nan)
        hp1 = np.zeros(N_ELEC)
        hp2 = np.zeros(N_ELEC)
        depth = np.zeros(N_ELEC, dtype=int)
        held = np.zeros(N_ELEC)
        settled = np.full(N_ELEC, -1)
        plays = []
        for st in self.starts:
            d = self.start_desc(st)
            cal = st.get("cal") or self.cal
            taps = [np.array([c.get(k, 0) for c in cal], float) / FIR_ONE
                    for k in ("f0", "f1", "f2")]
            plays.append((st["frame"], st["frame"] + st["steps"] +
                          SETTLE_FRAMES, d["shape"], self.played(st), taps,
                          np.array([c["gain"] for c in cal], float) / 32768,
                          np.array([c["offset"] for c in cal], float)))
        for f in range(frames):
            if f == self.abort_frame:
                depth[:] = 0
                settled[:] = -1
            for first, last, shp, traj, taps, gain, offset in plays:
                x = self.play_position(f, first, last, shp, traj)
                if x is None:
                    continue
                elecs = np.array(shp.elecs)
                h = shp.spline(to_um(x))
                n = depth[elecs]
                p1 = np.where(n >= 1, hp1[elecs], h)
                p2 = np.where(n >= 2, hp2[elecs], p1)
                f0, f1, f2 = (t[elecs] for t in taps)
                y = f0 * h + f1 * p1 + f2 * p2
                wave[f, elecs] = gain[elecs] * y + offset[elecs]
                hp2[elecs] = hp1[elecs]
                hp1[elecs] = h
                depth[elecs] = np.minimum(n + 1, 2)
                held[elecs] = gain[elecs] * h + offset[elecs]
                shallow = elecs[n < 2]
                settled[shallow] = f + LINE_SETTLE_FRAMES
            self.line_frame(line, f, held, settled)
        self.line = line
        return wave

    def coupled_waveforms(self, frames):
        """waveforms() with the compensation matrix. Every evaluated
        electrode mixes in its neighbors' planned values, and an electrode
        that its lane holds without evaluating it rests: it is mixed and
        filtered again from its last planned value, with the playing bank's
        calibration, while its history is not empty and a coefficient is
        set. A neighbor offers its value of the frame, else its last one,
        else its rest value while its history is empty."""
        wave = np.full((frames, N_ELEC), np.nan)
        line = np.full((frames, N_ELEC), np.nan)
        hp1 = np.zeros(N_ELEC)
        hp2 = np.zeros(N_ELEC)
        last_h = np.zeros(N_ELEC)
        depth = np.zeros(N_ELEC, dtype=int)
        held = np.zeros(N_ELEC)
        settled = np.full(N_ELEC, -1)
        holds = self.holds(frames)
        plays = []
        for st in self.starts:
            plays.append((st["frame"], st["frame"] + st["steps"] +
                          SETTLE_FRAMES, self.start_desc(st)["shape"],
                          self.played(st), st.get("cal") or self.cal))
        for f in range(frames):
            if f == self.abort_frame:
                depth[:] = 0
                settled[:] = -1
            bank = self.bank_cal(f)

            # planned values of the frame
            now = {}
            for first, last, shp, traj, cal in plays:
                x = self.play_position(f, first, last, shp, traj)
                if x is None:
                    continue
                for e, h in zip(shp.elecs, shp.spline(to_um(x))):
                    now[e] = (float(h), cal[e])
            resting = {e: (last_h[e], bank[e]) for e in holds[f]
                       if e not in now and depth[e] > 0 and
                       any(coef for _, coef in bank[e].get("terms", ()))}

            def offered(j):
                if j in now:
                    return now[j][0]
                if depth[j] > 0:
                    return last_h[j]
                return float(bank[j].get("rest", 0))

            # mix, filter and keep the history
            mixed = {}
            for e, (h, c) in list(now.items()) + list(resting.items()):
                w = h
                for d, coef in c.get("terms", ()):
                    if 0 <= e + d < N_ELEC:
                        w += coef / COUPLE_ONE * offered(e + d)
                mixed[e] = w
            for e, w in mixed.items():
                h, c = now.get(e) or resting[e]
                n = depth[e]
                p1 = hp1[e] if n >= 1 else w
                p2 = hp2[e] if n >= 2 else p1
                y = (c["f0"] * w + c["f1"] * p1 + c.get("f2", 0) * p2) / \
                    FIR_ONE
                wave[f, e] = c["gain"] / 32768 * y + c["offset"]
                hp2[e] = hp1[e]
                hp1[e] = w
                depth[e] = min(n + 1, 2)
                if e in now:
                    last_h[e] = h
                    held[e] = c["gain"] / 32768 * h + c["offset"]
                    if n < 2:
                        settled[e] = f + LINE_SETTLE_FRAMES
            self.line_frame(line, f, held, settled)
        self.line = line
        return wave

    def line_plan(self):
        """Planned voltage behind the line filter, for the line check. Its
        tolerance holds for taps that sum to exactly one."""
        for st in self.starts:
            for c in st.get("cal") or self.cal:
                if c["f0"] + c["f1"] + c.get("f2", 0) != FIR_ONE:
                    raise ValueError("taps %d, %d and %d do not sum to one" %
                                     (c["f0"], c["f1"], c.get("f2", 0)))
        return self.line

    def pole_lines(self, words, loads):
        """Board poles of every calibration word in the host image, as
        (host word, p1, p2). Records that the testbench cannot tell apart
        by taps, gain and offset must have the same poles."""
        out = []
        seen = {}
        for table, _, _, offset, length in loads:
            if table != TBL_CAL:
                continue
            for i in range(offset, offset + length):
                w = words[i]
                if w in CAL_POLES:
                    p1, p2 = CAL_POLES[w]
                else:
                    p1, p2 = poles_of_taps(*[
                        field(w, name) for name in ("CAL_F0", "CAL_F1",
                                                    "CAL_F2")])
                key = tuple(field(w, name) for name in (
                    "CAL_F0", "CAL_F1", "CAL_F2", "CAL_GAIN", "CAL_OFFSET"))
                if seen.setdefault(key, (p1, p2)) != (p1, p2):
                    raise ValueError("calibration records %s with two pairs "
                                     "of poles" % (key,))
                out.append((i, p1, p2))
        return out

    def table_loads(self, words, loads, bank, cal, descs, with_imem):
        """Host words and loads of one table set into one bank."""

        def load(table, first, data, bank):
            loads.append((table, bank, first, len(words), len(data)))
            words.extend(data)

        if with_imem:
            imem = self.prog.words()
            for index, word in self.imem_patch.items():
                imem[index] = word
            if len(imem) % 2:
                imem.append(0)
            load(TBL_IMEM, 0, [imem[i] | (imem[i + 1] << H["INSTR_BITS"])
                               for i in range(0, len(imem), 2)], 0)

        for p in range(N_PIPES):
            rows = self.pipe_rows(p)
            if rows:
                load(TBL_COEF, p * H["COEF_PIPE_WORDS"], coef_words(rows),
                     bank)

        seg_words = []
        for d1, d2, d3, n in self.segs:
            seg_words.append(put("SEG_D1", d1) | put("SEG_D2", d2) |
                             put("SEG_D3", d3) | put("SEG_STEPS", n))
        if seg_words:
            load(TBL_SEG, 0, seg_words, bank)

        desc_words = self.desc_words(descs)
        if desc_words:
            load(TBL_DESC, 0, desc_words, bank)

        load(TBL_CAL, 0, cal_words(cal or self.cal), bank)

    def pipe_rows(self, p):
        rows = {}
        for shp in self.shapes:
            for e in shp.elecs:
                if e % N_PIPES != p:
                    continue
                for k, row in enumerate(shp.rows[e]):
                    rows[shape_row(shp, e, k)] = row
        return rows

    def desc_words(self, descs=None):
        out = []
        for d in descs or self.descs:
            bits = self.desc_bits(d)
            for w in range(H["DESC_WORDS_PER_DESC"]):
                out.append(mask(bits >> (H["WORD_BITS"] * w), H["WORD_BITS"]))
        return out

    def host_and_script(self):
        words = []
        loads = []
        script = ["# loads into the fill bank, then swap"]

        def push(table, bank, first, offset, length):
            addr = HOST_BASE + 32 * offset
            return ["W %04x %08x" % (REG_DMA_ADDR_LO, addr & 0xFFFFFFFF),
                    "W %04x %08x" % (REG_DMA_ADDR_HI, addr >> 32),
                    "W %04x %08x" % (REG_DMA_LENGTH, length),
                    "W %04x %08x" % (REG_DMA_DEST,
                                     (table << H["DMA_DEST_TABLE_SHIFT"]) |
                                     (bank << H["DMA_DEST_BANK_SHIFT"]) |
                                     (first << H["DMA_DEST_FIRST_SHIFT"])),
                    "W %04x %08x" % (REG_DMA_PUSH, H["DMA_PUSH_LOAD"])]

        for i, bset in enumerate(self.bank_sets):
            first = len(loads)
            self.table_loads(words, loads, bset["bank"], bset["cal"],
                             bset["descs"], i == 0)
            for ld in loads[first:]:
                script += ["P %04x 00000004 00000000" % REG_DMA_STATUS]
                script += push(*ld)
            if i == len(self.bank_sets) - 1 and self.run_at is not None:
                # the last swap waits for its tick
                script += ["P %04x 00000017 00000000" % REG_DMA_STATUS,
                           "T %d" % self.run_at]
            script += ["P %04x 00000004 00000000" % REG_DMA_STATUS,
                       "W %04x %08x" % (REG_DMA_PUSH, H["DMA_PUSH_SWAP"]),
                       "P %04x 00000017 00000000" % REG_DMA_STATUS,
                       "R %04x 00ff0020 00000000" % REG_DMA_STATUS,
                       "P %04x 00000030 %08x" % (REG_STATUS,
                                                 0x10 | (bset["bank"] << 5))]
        script += ["# zones, TTL delays and commit"]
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
        for addr, value in self.cam_regs:
            script.append("W %04x %08x" % (addr, value))
        script += ["W %04x %08x" % (REG_ABORT_ENABLE, 0),
                   "W %04x %08x" % (REG_CTRL, CTRL_COMMIT),
                   "W %04x %08x" % (REG_SEQ_START, 0),
                   "W %04x %08x" % (REG_CTRL, CTRL_RUN)]
        self.setup_words = len(words)
        self.setup_ops = len(script)
        if self.run_at is not None:
            self.setup_ops = len(script) - script.index("T %d" %
                                                       self.run_at)

        # timed operations, each group at its tick
        holds = []
        for tick, items in sorted(self.timed, key=lambda t: t[0]):
            script.append("T %d" % tick)
            for item in items:
                if isinstance(item, str):
                    script.append(item)
                    continue
                offset = len(words)
                words.extend(item["data"])
                loads.append((item["table"], item["bank"], item["first"],
                              offset, len(item["data"])))
                if item.get("err") is not None:
                    self.keys["dma_err_addr"] = "0x%x" % (
                        HOST_BASE + 32 * (offset + item["err"]))
                if item.get("hold") is not None:
                    holds.append((HOST_BASE + 32 * offset, item["hold"]))
                if item.get("fast"):
                    self.keys["dma_fast_addr"] = "0x%x" % (
                        HOST_BASE + 32 * offset)
                script += push(item["table"], item["bank"], item["first"],
                               offset, len(item["data"]))
        for i, (addr, start) in enumerate(holds):
            self.keys["dma_hold_addr_%d" % i] = "0x%x" % addr
            self.keys["dma_hold_tick_%d" % i] = start
        return words, loads, script

    def setup_ticks(self, n_words, n_ops):
        """Generous bound on the set-up time before CTRL.RUN."""
        if self.directed:
            return 2 * n_words + 20 * n_ops + 1500
        return 3 * n_words + 60 * n_ops + 4000

    def run_by(self):
        """Tick by which the set-up has written CTRL.RUN."""
        self.host_and_script()
        if self.run_at is not None:
            return self.run_at + 20 * self.setup_ops + 1000
        return self.setup_ticks(self.setup_words, self.setup_ops)

    def check_trim_margin(self):
        """Every primitive that a case with trims plays keeps its start,
        endpoint and partner end at least TRIM_MAX inside its grid
        (interface specification, section 14.3). Descriptors listed in
        no_margin are left without it on purpose."""
        if self.trim_max <= 0:
            return
        for st in self.starts:
            if st["desc"] in self.no_margin:
                continue
            d = self.start_desc(st)
            shp = d["shape"]
            ends = [d["traj"].start, d["traj"].endpoint]
            if d["part"]:
                ends.append(d["part"][2])
            for p in ends:
                if p - self.trim_max < shp.origin or \
                        p + self.trim_max > shp.origin + shp.length:
                    raise ValueError("descriptor %d on %s has %s within "
                                     "TRIM_MAX of its grid's end" %
                                     (st["desc"], shp.name, to_um(p)))

    def camera_lines(self):
        """camera.txt: clock, trigger, latency, shots, strays, corrupted
        records and camera-side resets."""
        cam = self.camera
        out = ["clock %d %d" % (cam["period_fs"], cam["phase_fs"]),
               "trigger %d" % cam["trigger"],
               "latency %d" % cam["latency"]]
        for n, lane, noise in cam["shots"]:
            out.append("shot %d %d %r" % (n, lane, float(noise)))
        for lane, x_lo, x_hi, offset in cam["strays"]:
            out.append("stray %d %016x %016x %r" % (
                lane, mask(x_lo, 64), mask(x_hi, 64), float(offset)))
        for item in cam.get("corrupts", []):
            out.append("corrupt " + " ".join(str(v) for v in item))
        for assert_fs, release_fs in cam.get("resets", []):
            out.append("cam_reset %d %d" % (assert_fs, release_fs))
        return out

    def write(self, out, frames):
        os.makedirs(os.path.join(out, "tables"), exist_ok=True)
        self.check_trim_margin()
        if self.camera is not None:
            with open(os.path.join(out, "camera.txt"), "w") as fp:
                fp.write("\n".join(self.camera_lines()) + "\n")
        run_by = self.run_by()
        words, loads, script = self.host_and_script()
        first_wait = self.prog.code[0]
        if first_wait[0] != OP["WAIT_TIME"] or first_wait[7] < run_by + 256:
            raise ValueError("first WAIT_TIME at %d leaves no room for the "
                             "set-up (%d ticks)" % (first_wait[7], run_by))
        self.frames = frames

        with open(os.path.join(out, "case.txt"), "w") as fp:
            fp.write("name %s\nseed %d\nhost_base 0x%x\nrun_ticks %d\n"
                     "frames %d\nrun_by %d\nclock_ps %d\n"
                     "edge_margin_ps %d\n" %
                     (self.name, self.seed, HOST_BASE, 16 * frames + 64,
                      frames, run_by, CLOCK_PS, EDGE_MARGIN_PS))
            for key, value in sorted(self.keys.items()):
                fp.write("%s %s\n" % (key, value))
        with open(os.path.join(out, "host.hex"), "w") as fp:
            for w in words:
                fp.write("%064x\n" % w)
        with open(os.path.join(out, "regs.txt"), "w") as fp:
            fp.write("\n".join(script) + "\n")
        with open(os.path.join(out, "pulses.txt"), "w") as fp:
            for ch, rise, fall in self.pulse_lines():
                fp.write("%d %d %d\n" % (ch, rise, fall))
        with open(os.path.join(out, "plan.txt"), "w") as fp:
            for st in self.starts:
                d = self.start_desc(st)
                t = self.played(st)
                steps = t.steps
                end = d["traj"].endpoint

                # a primitive cut by the abort ends where it froze
                if self.abort_frame is not None and \
                        st["frame"] < self.abort_frame <= st["frame"] + steps:
                    steps = self.abort_frame - st["frame"]
                    end = t.pos[steps]
                fp.write("start lane %d desc %d op %s frame %d steps %d "
                         "settle %d start 0x%016x end 0x%016x shape %s%s\n" %
                         (st["lane"], st["desc"], st["op"], st["frame"],
                          steps, st["frame"] + steps + SETTLE_FRAMES,
                          mask(d["traj"].start, 64), mask(end, 64),
                          d["shape"].name, self.rate_fields(st, steps)))
            for note in self.notes:
                fp.write("note %s\n" % note)
            for line in self.expect:
                fp.write("expect %s\n" % line)
            for code, index, lo, hi in self.faults:
                fp.write("expect fault %d %d %d %d\n" % (code, index, lo, hi))
            for lane, pos in sorted(self.end_pos.items()):
                fp.write("expect end %d 0x%016x\n" % (lane, mask(pos, 64)))
            for lane, state in sorted(self.end_state.items()):
                fp.write("expect state %d %d\n" % (lane, state))
            if self.aborted is not None:
                fp.write("expect aborted %d\n" % self.aborted)
            late = self.late_starts()
            if late is not None:
                fp.write("expect late_starts %d\n" % late)
        self.wave = self.waveforms(frames)
        self.wave.astype("<f8").tofile(os.path.join(out, "wave.bin"))
        if self.keys.get("line_check"):
            self.line_plan().astype("<f8").tofile(
                os.path.join(out, "line.bin"))
        with open(os.path.join(out, "poles.txt"), "w") as fp:
            for word, p1, p2 in self.pole_lines(words, loads):
                fp.write("%d %.17g %.17g\n" % (word, p1, p2))
        self.write_tables(os.path.join(out, "tables"), loads)

    def rate_fields(self, st, steps):
        """Rate and frame kinds of a start played above one step a frame,
        counting the first steps frames, for the testbench's per-rate
        figures and cover points."""
        t = self.played(st)
        if t.rate == 1:
            return ""
        kinds = [sum(1 for f in frames if f < steps)
                 for frames in (t.crossings, t.landings, t.short)]
        return " rate %d crossings %d landings %d short %d" % (
            t.rate, *kinds)

    def late_starts(self):
        """Starts later than the first sample point at or after their
        timestamp, None when a planned start has no timestamp. An arm waits
        for its decision and is never late."""
        late = 0
        for st in self.starts:
            if st["op"] == "LANE_ARM":
                continue
            if st.get("ts") is None:
                return None
            if st["frame"] > -(-st["ts"] // 16):
                late += 1
        return late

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
                fp.write("%d %s\n" % (e, " ".join(
                    "%s=%.6f" % kv if isinstance(kv[1], float) else
                    "terms=%s" % ",".join("%+d:%d" % t for t in kv[1])
                    if kv[0] == "terms" else
                    "%s=%d" % kv for kv in c.items())))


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

    # Bright photons while the ion is in the zone, background elsewhere,
    # over the whole window and a few frames either side. Which interval
    # counts each one is left to the model.
    track = case.lane_positions()[0]
    spans = []
    for f in range(win_frame - 4, win_frame + win_len + 4):
        x = track.get(f, (traj.pos[-1], 0, 0))[0]
        spans.append((case.frame_ps(f, g), case.frame_ps(f + 1, g),
                      1.3 if x_lo <= x <= x_hi else 0.03))
    case.photons(ch, spans, bursts=2)
    case.notes.append("window ch %d frames %d..%d" %
                      (ch, win_frame, win_frame + win_len - 1))

    # The TTL edge before the branch; the branch's edge depends on the
    # model's decision
    ttl_ts = 16 * (win_frame + 2) + 3
    case.expect.append("ttl 5 1 %d %d" % (ttl_ts + 7, ttl_ts + 7))

    # The decision comes 0 to 4 ticks after its interval ends, and the
    # branch's edge 13 (broadcast and issue latency) to 16 ticks after it
    others = sum(1 << r for r in (RES_DARK, RES_UNDECIDED, RES_TIMEOUT,
                                  RES_ABORTED))
    case.expect.append("ttl_if %d 1 %d 6 1 13 20" % (ch, 1 << RES_BRIGHT))
    case.expect.append("ttl_if %d 1 %d 7 1 13 20" % (ch, others))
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
    case.keys["line_check"] = 1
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
    case.keys["line_check"] = 1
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


# ============================================================================
# Directed cases
# ============================================================================

def line_shape(case, name, lo, hi, pitch_um=200.0, x_lo_um=None,
               span_um=None):
    """Shape over electrodes lo to hi, by default with its grid over them."""
    if x_lo_um is None:
        x_lo_um = elec_um(lo) - ELEC_PITCH_UM / 2
    if span_um is None:
        span_um = (hi - lo + 1) * ELEC_PITCH_UM
    segments = int(round(span_um / pitch_um))
    return case.shape(name, lo, hi, segments, pitch_um,
                      origin=from_um(x_lo_um))


def hold(x):
    return Trajectory(x, [[0, 0, 0, 1]], x)


def glide(x0, x1, frames):
    return Trajectory(x0, hermite_path(x0, [(frames, x1, 0)]), x1)


def prim(case, shape, kind, traj, junctions=0, part=None):
    """Descriptor of a trajectory that stays on its shape's grid."""
    if min(traj.pos) < shape.origin or \
            max(traj.pos) > shape.origin + shape.length:
        raise ValueError("trajectory leaves grid %s" % shape.name)
    return case.desc(shape, kind, traj, junctions=junctions, part=part)


def steps_of(case, desc):
    return case.descs[desc]["traj"].steps


def build_junction_tie(case):
    junction = 0x01
    g = case.f0 + 10

    # lane 0 rests at 30 and crosses the junction to 64, lane 1 rests at
    # 125 and approaches the same junction from its own side
    appr0 = line_shape(case, "approach0", 24, 47)
    pass0 = line_shape(case, "pass0", 36, 59)
    exit0 = line_shape(case, "exit0", 48, 71)
    appr1 = line_shape(case, "approach1", 108, 131)
    x0 = elec_x(30)
    x1 = elec_x(125)
    r0 = prim(case, appr0, "linear", hold(x0))
    r1 = prim(case, appr1, "linear", hold(x1))
    a0 = prim(case, appr0, "approach", glide(x0, elec_x(42), 40), junction)
    p0 = prim(case, pass0, "pass", glide(elec_x(42), elec_x(54), 40),
              junction)
    e0 = prim(case, exit0, "exit", glide(elec_x(54), elec_x(64), 40),
              junction)
    a1 = prim(case, appr1, "approach", glide(x1, elec_x(112), 40), junction)

    # Both approaches queue behind a rest on the same window that starts at
    # g, so both lanes stage them from one cycle and request in one frame.
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.lane_cmd(1, "LANE_START", 16 * g, desc=r1, start=g)
    ts = 16 * (g + 10)
    free = case.lane_cmd(0, "LANE_START", ts, issue=16 * g - 190, desc=a0,
                         start=g + 10)
    free = case.lane_cmd(0, "LANE_START", 16 * (free + 13), desc=p0,
                         start=free + 13)
    release = case.lane_cmd(0, "LANE_START", 16 * (free + 13), desc=e0,
                            start=free + 13)

    # lane 1 gets the junction when lane 0's exit settles
    done = case.lane_cmd(1, "LANE_START", ts, issue=16 * g - 190, desc=a1,
                         start=release)

    # Lane 1 is released while it owns the junction. Lane 0's approach back
    # from the east is stamped for the same frame, but a release is decided
    # after that boundary's grants, so the approach starts a frame late.
    back0 = line_shape(case, "back0", 48, 71)
    b0 = prim(case, back0, "approach", glide(elec_x(64), elec_x(56), 40),
              junction)
    freed = done + 4
    case.lane_cmd(1, "LANE_RELEASE", 16 * freed)
    done = case.lane_cmd(0, "LANE_START", 16 * freed, desc=b0,
                         start=freed + 1)
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("junction released at frame %d" % release)
    case.notes.append("lane 1 released at frame %d" % freed)
    case.end_state.update({0: LANE_HOLD, 1: LANE_IDLE})
    return done + 20

def span_shape(case, name, lo, hi, e_from, e_to, pitch_um=200.0):
    """Shape on electrodes lo to hi whose grid covers the positions of
    electrodes e_from to e_to, half a pitch beyond each."""
    x_lo_um = elec_um(e_from) - ELEC_PITCH_UM / 2
    span_um = (e_to - e_from + 1) * ELEC_PITCH_UM
    return line_shape(case, name, lo, hi, pitch_um, x_lo_um, span_um)


def build_junction_cross(case):
    junction = 0x02
    g = case.f0 + 10
    h = g + 20

    # Lane 0 crosses from the west leg (36-59) to the east leg (72-83),
    # lane 1 from the north leg (144-161) to the south leg (168-179). Both
    # pass over the junction electrodes 60-71.
    appr0 = span_shape(case, "approach0", 36, 59, 36, 59)
    pass0 = span_shape(case, "pass0", 60, 71, 54, 71)
    exit0 = span_shape(case, "exit0", 72, 83, 64, 83)
    appr1 = span_shape(case, "approach1", 144, 161, 144, 161)
    pass1 = span_shape(case, "pass1", 60, 71, 155, 167)
    exit1 = span_shape(case, "exit1", 168, 179, 162, 179)
    rest2 = span_shape(case, "rest2", 156, 167, 156, 167)
    hold2 = span_shape(case, "hold2", 162, 167, 156, 167)
    a0 = prim(case, appr0, "approach", glide(elec_x(40), elec_x(56), 40),
              junction)
    p0 = prim(case, pass0, "pass", glide(elec_x(56), elec_x(66), 40),
              junction)
    e0 = prim(case, exit0, "exit", glide(elec_x(66), elec_x(78), 40),
              junction)
    a1 = prim(case, appr1, "approach", glide(elec_x(148), elec_x(158), 40),
              junction)
    p1 = prim(case, pass1, "pass", glide(elec_x(158), elec_x(164), 40),
              junction)
    e1 = prim(case, exit1, "exit", glide(elec_x(164), elec_x(174), 40),
              junction)
    x2 = elec_x(161.5)
    r2 = prim(case, rest2, "linear", hold(x2))
    h2 = prim(case, hold2, "linear", hold(x2))

    # Lane 2 rests on part of lane 1's approach window, so lane 1's request
    # waits from about g + 3. Lane 0 asks for the free junction frames
    # later and must wait behind the older request.
    case.lane_cmd(2, "LANE_START", 16 * g, desc=r2, start=g)
    case.lane_cmd(1, "LANE_START", 16 * (h + 4), issue=16 * g + 16, desc=a1,
                  start=h + 4)
    ts0 = 16 * (g + 12)
    case.lane_cmd(0, "LANE_START", ts0, issue=16 * (g + 8), desc=a0,
                  start=None)
    case.lane_cmd(2, "LANE_START", 16 * h, desc=h2, start=h)
    free = h + 4 + steps_of(case, a1) + 2
    free = case.lane_cmd(1, "LANE_START", 16 * (free + 13), desc=p1,
                         start=free + 13)
    release = case.lane_cmd(1, "LANE_START", 16 * (free + 13), desc=e1,
                            start=free + 13)

    # lane 0's approach starts when lane 1's exit settles
    case.starts.append(dict(lane=0, desc=a0, frame=release,
                            steps=steps_of(case, a0), op="LANE_START",
                            partner=0, cal=None, ts=ts0))
    free = release + steps_of(case, a0) + 2
    free = case.lane_cmd(0, "LANE_START", 16 * (free + 13), desc=p0,
                         start=free + 13)
    done = case.lane_cmd(0, "LANE_START", 16 * (free + 13), desc=e0,
                         start=free + 13)
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("lane 1 owns the junction until frame %d" % release)
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD, 2: LANE_HOLD})
    return done + 20


def convoy_lanes(case, g, width, reach, at0, at1):
    """Lanes 0 and 1 rest side by side on width electrodes each, at at0 and
    at1. Returns the moves that take each lane reach electrodes up, and
    lane 1's hold at the end of its move."""
    top = width + reach - 1
    rest0 = span_shape(case, "rest0", 0, width - 1, 0, width - 1)
    rest1 = span_shape(case, "rest1", width, 2 * width - 1, width,
                       2 * width - 1)
    move0 = span_shape(case, "move0", 0, top, 0, top)
    move1 = span_shape(case, "move1", width, top + width, width, top + width)
    hold1 = span_shape(case, "hold1", top + 1, top + width, top + 1,
                       top + width)
    r0 = prim(case, rest0, "linear", hold(elec_x(at0)))
    r1 = prim(case, rest1, "linear", hold(elec_x(at1)))
    m0 = prim(case, move0, "linear",
              glide(elec_x(at0), elec_x(at0 + reach), 40))
    m1 = prim(case, move1, "linear",
              glide(elec_x(at1), elec_x(at1 + reach), 40))
    h1 = prim(case, hold1, "linear", hold(elec_x(at1 + reach)))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.lane_cmd(1, "LANE_START", 16 * g, desc=r1, start=g)
    return m0, m1, h1


def convoy_end(case, m0, ts0, h1, free):
    """Lane 1 moves on to its hold, which releases what lane 0 waits for."""
    moved = case.lane_cmd(1, "LANE_START", 16 * (free + 13), desc=h1,
                          start=free + 13)

    # lane 1's hold releases lane 0's electrodes, granted a frame later
    start0 = free + 14
    case.starts.append(dict(lane=0, desc=m0, frame=start0,
                            steps=steps_of(case, m0), op="LANE_START",
                            partner=0, cal=None, ts=ts0))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD})
    return max(moved, start0 + steps_of(case, m0) + 2) + 20


def build_convoy(case):
    g = case.f0 + 10

    # lane 0 rests on 0-3 at 1.5, lane 1 on 4-7 at 5.5
    m0, m1, h1 = convoy_lanes(case, g, 4, 8, 1.5, 5.5)

    # Lane 0 asks for 0-11 first and waits on lane 1's 4-7. Lane 1 asks
    # for 4-15 two frames later, which lane 0's claim on the free 8-11 must
    # not block, because lane 0 waits for lane 1.
    case.lane_cmd(0, "LANE_START", 16 * (g + 12), issue=16 * (g + 8),
                  desc=m0, start=None)
    free = case.lane_cmd(1, "LANE_START", 16 * (g + 24),
                         issue=16 * (g + 10), desc=m1, start=g + 24)
    return convoy_end(case, m0, 16 * (g + 12), h1, free)


def build_convoy_same(case):
    g = case.f0 + 10

    # lane 0 holds 0-23 and lane 1 holds 24-47, both at rest
    m0, m1, h1 = convoy_lanes(case, g, 24, 12, 12, 36)

    # Both ask in consecutive cycles, long after their rests settled.
    # Lane 1 holds what it asks for of lane 0's window and is granted,
    # lane 0 waits on lane 1's 24-35 until lane 1 moves on.
    ask = 16 * (g + 20) + 2
    case.lane_cmd(0, "LANE_START", ask + 160, issue=ask, desc=m0,
                  start=None)
    free = case.lane_cmd(1, "LANE_START", ask + 160, issue=ask, desc=m1,
                         start=(ask + 160 + 15) // 16)
    return convoy_end(case, m0, ask + 160, h1, free)


def build_collision(case):
    g = case.f0 + 10

    # lane 0 rests on 0-11, lane 1 on 12-23, and each asks for electrodes
    # under the other
    rest0 = span_shape(case, "rest0", 0, 11, 0, 11)
    rest1 = span_shape(case, "rest1", 12, 23, 12, 23)
    move0 = span_shape(case, "move0", 0, 17, 0, 17)
    move1 = span_shape(case, "move1", 6, 23, 6, 23)
    x0 = elec_x(5.5)
    x1 = elec_x(17.5)
    r0 = prim(case, rest0, "linear", hold(x0))
    r1 = prim(case, rest1, "linear", hold(x1))
    m0 = prim(case, move0, "linear", glide(x0, elec_x(11), 40))
    m1 = prim(case, move1, "linear", glide(x1, elec_x(12), 40))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.lane_cmd(1, "LANE_START", 16 * g, desc=r1, start=g)
    ask = 16 * (g + 20) + 2
    case.lane_cmd(0, "LANE_START", ask + 160, issue=ask, desc=m0)
    case.lane_cmd(1, "LANE_START", ask + 160, issue=ask, desc=m1)
    case.emit_issued()
    case.prog.emit("HALT")
    first, last = STAGE_FRAMES
    case.expect_fault(FLT_DEADLOCK, 0x03, ask // 16 + first - 1,
                      ask // 16 + last + 1)

    # software aborts, waits for the ramp and clears
    abort = g + 40
    case.at_tick(16 * abort - 12, "W %04x %08x" % (REG_CTRL, CTRL_ABORT))
    case.at_tick(16 * (abort + 10) + 2,
                 "P %04x 00000008 00000008" % REG_STATUS,
                 "W %04x %08x" % (REG_CTRL, CTRL_ABORT_CLEAR))
    case.at_tick(16 * (abort + 20) + 2,
                 "R %04x 0000000c 00000000" % REG_STATUS,
                 "R %04x 0000000f 00000000" % REG_LANE_STATE,
                 "R %04x 0000000f 00000000" % (REG_LANE_STATE + 4))
    case.abort_frame = abort
    case.aborted = 0
    case.end_pos.update({0: x0, 1: x1})
    case.end_state.update({0: LANE_IDLE, 1: LANE_IDLE})
    return abort + 30


def gate_move(case):
    """Lane 0 rests, then glides across a zone. Returns the move's start
    frame, its positions and the frames f_in and f_out whose exact positions
    are the zone's ends."""
    g = case.f0 + 10
    move = g + 10
    shp = span_shape(case, "move0", 40, 63, 40, 63)
    x0 = elec_x(43)
    r0 = prim(case, shp, "linear", hold(x0))
    m0 = prim(case, shp, "linear", glide(x0, elec_x(60), 60))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move)
    pos = case.descs[m0]["traj"].pos
    return move, pos, move + 20, move + 35


def build_gate_close(case):
    # The zone's ends are the exact positions of two frames of the move, so
    # the gate is open from f_in to f_out, both ends inclusive.
    move, pos, f_in, f_out = gate_move(case)
    m = f_out - f_in + 1
    first = f_in - 6
    length = f_out - first + 13
    w0 = 1

    # Channel 4 sits one below its threshold when the gate closes, and
    # photons before and after the open frames must not count. Channel 5
    # reaches its threshold exactly in the last open frame.
    for ch, bright in ((4, 201 - m), (5, 300 - m)):
        case.zones[ch] = zone(0, pos[f_in - move], pos[f_out - move],
                              1 << 62, w1=100, w0=w0, bright=bright,
                              dark=-10000)
        case.action(16 * first, 16 * first - 100, "WINDOW", a=ch,
                    imm=length)
    for f in (f_in - 3, f_in + 4, f_out, f_out + 2, f_out + 5, f_out + 8):
        case.photon(4, 16 * f + STROBE_TICK + 8)
    for f in (f_in - 2, f_in + 2, f_in + 9, f_out, f_out + 3):
        case.photon(5, 16 * f + STROBE_TICK + 6)
    case.emit_issued()
    case.prog.emit("HALT")
    r4 = case.window(4, 1, first, length)
    r5 = case.window(5, 1, first, length)
    assert r4 == (RES_UNDECIDED,
                  16 * (first + length - 1) + END_TICK), r4
    assert r5 == (RES_BRIGHT, 16 * f_out + END_TICK), r5
    case.notes.append("gate open frames %d..%d" % (f_in, f_out))
    case.end_state.update({0: LANE_HOLD})
    return first + length + 20


def build_gate_delay(case):
    g = case.f0 + 10
    shp = span_shape(case, "rest0", 40, 51, 40, 51)
    x0 = elec_x(45)
    r0 = prim(case, shp, "linear", hold(x0))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    ch = 6
    case.zones[ch] = zone(0, elec_x(44), elec_x(46), 1 << 40, w1=100, w0=0,
                          bright=300, dark=-1, gate_delay=12)

    # Window 1 counts with a gate delay of 12, window 2 opens right after
    # it with 0, committed in between. Window 2's first interval begins
    # before window 1's last one ends, so it is blind, and the two photons
    # 2 and 8 ticks after the strobe of frame f1 + 6 count once, in window 1.
    f1 = g + 20
    case.action(16 * f1, 16 * f1 - 100, "WINDOW", a=ch, imm=6)
    case.action(16 * (f1 + 6), 16 * (f1 + 1), "WINDOW", a=ch, imm=6)
    case.at_tick(16 * (f1 + 2) + 2,
                 "W %04x %08x" % (REG_ZONE_BASE + 64 * ch + 0x2c, 0),
                 "W %04x %08x" % (REG_CTRL, CTRL_COMMIT))
    case.photon(ch, 16 * (f1 + 1) + STROBE_TICK + 19)
    case.photon(ch, 16 * (f1 + 6) + STROBE_TICK + 2)
    case.photon(ch, 16 * (f1 + 6) + STROBE_TICK + 8)
    case.photon(ch, 16 * (f1 + 8) + STROBE_TICK + 7)
    case.photon(ch, 16 * (f1 + 9) + STROBE_TICK + 7)
    case.emit_issued()
    case.prog.emit("HALT")
    r1 = case.window(ch, 1, f1, 6, gate_delay=12)
    r2 = case.window(ch, 2, f1 + 6, 6, gate_delay=0)
    assert r1 == (RES_BRIGHT, 16 * (f1 + 6) + STROBE_TICK + 12), r1
    assert r2 == (RES_UNDECIDED, 16 * (f1 + 11) + END_TICK), r2
    case.end_state.update({0: LANE_HOLD})
    return f1 + 30


def shifted_cal(cal, offset):
    out = []
    for c in cal:
        c = dict(c)
        c["offset"] = max(min(c["offset"] + offset, 32767), -32768)
        out.append(c)
    return out


def build_swap_mid(case):
    g = case.f0 + 10
    cal_a = case.cal
    cal_p = shifted_cal(cal_a, 40)
    cal_b = shifted_cal(cal_a, -35)

    # Bank 1 is loaded first with calibration A', bank 0 second with A,
    # so both hold the same descriptors and P is 0 when the program runs.
    case.bank_sets = [dict(bank=1, cal=cal_p, descs=None),
                      dict(bank=0, cal=cal_a, descs=None)]
    shp0 = span_shape(case, "lane0", 24, 47, 24, 47)
    shp1 = span_shape(case, "lane1", 144, 167, 144, 167)
    shp2 = span_shape(case, "lane2", 96, 119, 96, 119)
    m0 = prim(case, shp0, "linear", glide(elec_x(28), elec_x(44), 120))
    m1 = prim(case, shp1, "linear", glide(elec_x(150), elec_x(162), 50))
    m1b = prim(case, shp1, "linear", glide(elec_x(150), elec_x(147), 50))
    m2 = prim(case, shp2, "linear", glide(elec_x(100), elec_x(114), 50))
    descs_b = list(case.descs)
    descs_b[m1] = case.descs[m1b]

    # lane 0 stages on bank 0 and is still moving when P goes to 1
    move = g + 10
    settle = case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move,
                           cal=cal_a)
    swap1 = move + 30
    case.at_tick(16 * swap1 + 2, "W %04x %08x" % (REG_DMA_PUSH, 1))
    case.at_tick(16 * (swap1 + 10) + 2,
                 "R %04x 00000020 00000020" % REG_STATUS)

    # lane 2 stages between the swaps, on bank 1
    case.lane_cmd(2, "LANE_START", 16 * (move + 60), issue=16 * (move + 45),
                  desc=m2, start=move + 60, cal=cal_p)

    # Loads into bank 0 and a swap, queued while lane 0 still plays bank 0.
    # The loads wait until lane 0's settle frame ends, the swap after them.
    case.at_tick(16 * (move + 70) + 2,
                 dict(table=TBL_CAL, bank=0, first=0, data=cal_words(cal_b),
                      hold=16 * (settle + 1) + 1),
                 dict(table=TBL_DESC, bank=0, first=0,
                      data=case.desc_words(descs_b)),
                 "W %04x %08x" % (REG_DMA_PUSH, 1))
    case.at_tick(16 * (settle - 3) + 2,
                 "R %04x 00000020 00000020" % REG_STATUS)
    case.at_tick(16 * (settle + 40) + 2,
                 "R %04x 00000020 00000000" % REG_STATUS)

    # lane 1 stages after the second swap and plays version B
    start1 = settle + 57
    done = case.lane_cmd(1, "LANE_START", 16 * start1,
                         issue=16 * (settle + 45), desc=m1, start=start1,
                         cal=cal_b)
    case.starts[-1]["desc_dict"] = descs_b[m1]
    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("lane 0 references bank 0 until frame %d" % settle)
    case.keys["cal_margin"] = CAL_MARGIN
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD, 2: LANE_HOLD})
    return done + 20


def build_dma_error(case):
    g = case.f0 + 10
    shp0 = span_shape(case, "lane0", 24, 47, 24, 47)
    shp1 = span_shape(case, "lane1", 144, 167, 144, 167)
    m0 = prim(case, shp0, "linear", glide(elec_x(28), elec_x(44), 100))
    m1 = prim(case, shp1, "linear", glide(elec_x(150), elec_x(162), 50))
    move = g + 10
    case.lane_cmd(0, "LANE_START", 16 * move, desc=m0, start=move)

    # A coefficient load into the fill bank answers an error on its 17th
    # beat, with a descriptor load and a swap queued behind it
    fail = move + 20
    pipe = 8
    words = coef_words(case.pipe_rows(pipe))
    data = (words * (32 // len(words) + 1))[:32]
    case.at_tick(16 * fail + 2,
                 dict(table=TBL_COEF, bank=0, first=pipe * 512, data=data,
                      err=16),
                 dict(table=TBL_DESC, bank=0, first=0,
                      data=case.desc_words()),
                 "W %04x %08x" % (REG_DMA_PUSH, 1))
    case.expect_fault(FLT_DMA_ERROR, TBL_COEF, fail, fail + 12)
    case.expect_fault(FLT_SWAP_CANCELLED, 0, fail, fail + 12)
    case.at_tick(16 * (fail + 20) + 2,
                 "R %04x 00000020 00000020" % REG_STATUS,
                 "R %04x 00000037 00000000" % REG_DMA_STATUS)

    # lane 1 stages afterwards, still on bank 1
    start1 = fail + 40
    done = case.lane_cmd(1, "LANE_START", 16 * start1, desc=m1,
                         start=start1)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD})
    return done + 20


def build_abort_pass(case):
    junction = 0x04
    g = case.f0 + 10
    appr0 = span_shape(case, "approach0", 48, 71, 48, 71)
    pass0 = span_shape(case, "pass0", 60, 83, 58, 83)
    appr1 = span_shape(case, "approach1", 120, 143, 120, 143)
    a0 = prim(case, appr0, "approach", glide(elec_x(52), elec_x(64), 40),
              junction)
    p0 = prim(case, pass0, "pass", glide(elec_x(64), elec_x(80), 80),
              junction)
    a1 = prim(case, appr1, "approach", glide(elec_x(124), elec_x(136), 40),
              junction)
    move2 = span_shape(case, "move2", 150, 173, 150, 173)
    m2 = prim(case, move2, "linear", glide(elec_x(154), elec_x(170), 80))

    # Electrodes no lane drives ramp slowly to far safe codes, so the ramp
    # takes several frames. Driven electrodes ramp in one step.
    lanes = set(range(48, 84)) | set(range(120, 144)) | set(range(150, 174))
    ramp = 0
    for e, c in enumerate(case.cal):
        if e in lanes:
            c["safe"] = int(case.rng.integers(-50, 51))
        else:
            c["step"] = int(case.rng.integers(60, 121))
            c["safe"] = int(case.rng.choice([-1, 1]) *
                            case.rng.integers(150, 701))
            ramp = max(ramp, -(-abs(c["safe"]) // c["step"]))

    free = case.lane_cmd(0, "LANE_START", 16 * g, desc=a0, start=g)
    passing = free + 13
    case.lane_cmd(0, "LANE_START", 16 * passing, desc=p0, start=passing)
    abort = passing + 30
    done = abort + ramp - 1

    # lane 2 moves on its own and freezes as well
    case.lane_cmd(2, "LANE_START", 16 * (passing + 5), desc=m2,
                  start=passing + 5)

    # a window open and one waiting at the abort, on the pass's zone
    ch = 10
    case.zones[ch] = zone(0, elec_x(66), elec_x(78), 1 << 62, w1=100, w0=5,
                          bright=100000, dark=-100000)
    case.action(16 * (passing + 10), 16 * (passing + 10) - 100, "WINDOW",
                a=ch, imm=200)
    case.action(16 * (abort + 100), 16 * (passing + 12), "WINDOW", a=ch,
                imm=10)
    case.expect.append("result %d 1 %d %d" % (ch, RES_ABORTED, 16 * abort))
    case.expect.append("result %d 2 %d %d" % (ch, RES_ABORTED, 16 * abort))

    # TTL 20 is high and goes to its safe level 0, TTL 21 goes to its safe
    # level 1, and TTL 22's event is still queued and is dropped
    case.ttl_safe.update({20: 0, 21: 1, 22: 0})
    case.action(16 * (passing + 5), 16 * (passing + 5) - 100, "TTL", a=20,
                b=1)
    case.action(16 * (abort + 50), 16 * (passing + 14), "TTL", a=22, b=1)
    case.expect.append("ttl 20 1 %d %d" % (16 * (passing + 5),
                                           16 * (passing + 5)))
    case.expect.append("ttl 20 0 %d %d" % (16 * abort, 16 * abort + 4))
    case.expect.append("ttl 21 1 %d %d" % (16 * abort, 16 * abort + 4))
    case.emit_issued()
    case.prog.emit("HALT")

    # After the clear the program restarts at part 2 and lane 1 takes the
    # junction that lane 0 held
    restart = done + 20
    case.prog.label("part2")
    part2 = len(case.prog.code)
    case.prog.wait_time(16 * restart)
    case.prog.emit("DELAY", imm=16 * (restart + 10) - case.prog.cursor)
    case.prog.emit("LANE_START", a=1, b=a1)
    case.prog.emit("HALT")
    case.starts.append(dict(lane=1, desc=a1, frame=restart + 10,
                            steps=steps_of(case, a1), op="LANE_START",
                            partner=0, cal=None, ts=16 * (restart + 10)))

    case.at_tick(16 * abort - 12, "W %04x %08x" % (REG_CTRL, CTRL_ABORT))
    if ramp > 2:
        case.at_tick(16 * (abort + 1) + 8,
                     "R %04x 0000000c 00000004" % REG_STATUS)
    case.at_tick(16 * (done + 5) + 2,
                 "R %04x 0000000c 0000000c" % REG_STATUS,
                 "R %04x 0000000f %08x" % (REG_LANE_STATE, 8),
                 "W %04x %08x" % (REG_CTRL, CTRL_ABORT_CLEAR),
                 "W %04x %08x" % (REG_SEQ_START, part2),
                 "W %04x %08x" % (REG_CTRL, CTRL_RUN))
    case.abort_frame = abort
    case.aborted = 0
    case.end_pos.update({0: case.position(0, abort)[0],
                         2: case.position(2, abort)[0]})
    case.end_state.update({0: LANE_IDLE, 1: LANE_HOLD, 2: LANE_IDLE})
    case.notes.append("abort at frame %d, ramp of %d frames" % (abort, ramp))
    return restart + 10 + steps_of(case, a1) + 20


def parked_zone(case, lane, e, w0=10, bright=250, dark=-40, gate_delay=0):
    """Zone around electrode e for a lane parked there."""
    return zone(lane, elec_x(e - 1), elec_x(e + 1), 1 << 40, w1=100, w0=w0,
                bright=bright, dark=dark, gate_delay=gate_delay)


def build_arm(case):
    g = case.f0 + 10
    rest0 = span_shape(case, "rest0", 24, 35, 24, 35)
    right0 = span_shape(case, "right0", 24, 47, 24, 47)
    left0 = span_shape(case, "left0", 12, 35, 12, 35)
    rest1 = span_shape(case, "rest1", 72, 83, 72, 83)
    right1 = span_shape(case, "right1", 72, 95, 72, 95)
    left1 = span_shape(case, "left1", 60, 83, 60, 83)
    rest2 = span_shape(case, "rest2", 90, 101, 90, 101)
    hold2 = span_shape(case, "hold2", 96, 101, 90, 101)
    x0 = elec_x(30)
    x1 = elec_x(78)
    x2 = elec_x(96)
    r0 = prim(case, rest0, "linear", hold(x0))
    b0 = prim(case, right0, "linear", glide(x0, elec_x(40), 40))
    c0 = prim(case, left0, "linear", glide(x0, elec_x(18), 40))
    r1 = prim(case, rest1, "linear", hold(x1))
    b1 = prim(case, right1, "linear", glide(x1, elec_x(90), 40))
    c1 = prim(case, left1, "linear", glide(x1, elec_x(66), 40))
    r2 = prim(case, rest2, "linear", hold(x2))
    h2 = prim(case, hold2, "linear", hold(x2))
    for lane, desc in ((0, r0), (1, r1), (2, r2)):
        case.lane_cmd(lane, "LANE_START", 16 * g, desc=desc, start=g)

    # Lane 0 is armed on channel 8 and holds its grant before the window
    # decides BRIGHT at the end of frame f8 + 3. It starts the bright
    # candidate at the first sample point after the decision.
    ch0, ch1 = 8, 9
    case.zones[ch0] = parked_zone(case, 0, 30)
    case.zones[ch1] = parked_zone(case, 1, 78)
    f8 = g + 15
    case.action(16 * f8, 16 * f8 - 100, "WINDOW", a=ch0, imm=20)
    for f in (f8 + 1, f8 + 2, f8 + 3):
        case.photon(ch0, 16 * f + STROBE_TICK + 7)
    result, tick = case.window(ch0, 1, f8, 20)
    assert result == RES_BRIGHT
    go0 = armed_start(tick)
    case.lane_cmd(0, "LANE_ARM", 16 * f8, issue=16 * f8 - 100,
                  desc=(b0, c0), arm=(ch0, 0, RES_BRIGHT), start=go0)

    # Lane 1's candidates need electrodes 90-95 under lane 2, so its window
    # decides DARK before the grant. Lane 2's hold releases them at h and
    # lane 1 starts the dark candidate a frame later.
    f9 = f8 + 20
    h = f9 + 10
    case.action(16 * f9, 16 * f9 - 100, "WINDOW", a=ch1, imm=20)
    result, tick = case.window(ch1, 1, f9, 20)
    assert result == RES_DARK and tick < 16 * h
    done = case.lane_cmd(1, "LANE_ARM", 16 * f9, issue=16 * f9 - 100,
                         desc=(b1, c1), arm=(ch1, 0, RES_DARK), start=h + 1)
    case.lane_cmd(2, "LANE_START", 16 * h, desc=h2, start=h)
    case.emit_issued()
    case.prog.emit("HALT")
    case.keys["latency_lane"] = 0
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD, 2: LANE_HOLD})
    return done + 20


def build_window_overlap(case):
    g = case.f0 + 10
    shp = span_shape(case, "rest0", 40, 51, 40, 51)
    r0 = prim(case, shp, "linear", hold(elec_x(45)))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.emit_issued()
    ch = 12
    case.zones[ch] = parked_zone(case, 0, 45, dark=-50)
    prog = case.prog

    def window_at(frame, length):
        prog.wait_time(16 * frame - 20)
        prog.emit("DELAY", imm=16 * frame - prog.cursor)
        prog.emit("WINDOW", a=ch, imm=length)

    # Window 1 decides BRIGHT while the program waits for the trigger
    f1 = g + 20
    window_at(f1, 20)
    for f in (f1 + 1, f1 + 2, f1 + 3):
        case.photon(ch, 16 * f + STROBE_TICK + 7)
    rise = 16 * (f1 + 8) + 5
    case.pulses.append((BCY_TRIGGER, rise, rise + 5))
    prog.emit("WAIT_TRIG")

    # window 2 opens on the same channel before the branch on window 1
    prog.emit("WINDOW", a=ch, imm=5)
    prog.emit_jump("BRANCH", "bright", a=ch, c=1, d=1 << RES_BRIGHT)
    prog.emit("TTL", a=31, b=1)
    prog.emit_jump("JUMP", "more")
    prog.label("bright")
    prog.emit("TTL", a=30, b=1)

    # windows 3 to 5 overwrite window 1's entry, so naming it is lost
    prog.label("more")
    f2 = (rise + 5 + 12) // 16 + 1
    case.window(ch, 1, f1, 20)
    case.window(ch, 2, f2, 5)
    for number, frame in ((3, f2 + 10), (4, f2 + 13), (5, f2 + 16)):
        window_at(frame, 1)
        case.window(ch, number, frame, 1)
    lost = prog.exec_tick
    prog.emit_jump("BRANCH", "bright", a=ch, c=4, d=0xFF)
    prog.emit("TTL", a=32, b=1)
    prog.emit("HALT")
    case.expect.append("ttl 30 1 %d %d" % (rise + 16, rise + 19))
    case.expect_fault(FLT_RESULT_LOST, ch, lost // 16, lost // 16 + 2)
    case.end_state.update({0: LANE_HOLD})
    return f2 + 30


def build_split_merge(case):
    g = case.f0 + 10
    shp = span_shape(case, "split", 96, 119, 96, 119)
    other = span_shape(case, "other", 130, 141, 130, 141)
    part_end = elec_x(113)
    sp = prim(case, shp, "split", glide(elec_x(107.5), elec_x(101), 60),
              part=(108, 119, part_end))
    mg = prim(case, shp, "merge", glide(elec_x(101), elec_x(107.5), 60))
    stray = prim(case, other, "linear", hold(elec_x(135)))

    # Lane 2 splits with partner lane 3, which is reserved until the
    # split's settle frame ends and refuses a start meanwhile
    settle = case.lane_cmd(2, "SPLIT", 16 * g, desc=sp, partner=3, start=g)
    bad = 16 * (g + 20) + 4
    case.lane_cmd(3, "LANE_START", bad + 200, issue=bad, desc=stray)
    case.expect_fault(FLT_ILLEGAL_LANE, 3, bad // 16, bad // 16 + 2)

    # Lane 3 then holds 108-119 at the partner end position and gates
    # channel 14's zone
    case.sets.append((3, settle, part_end))
    ch = 14
    case.zones[ch] = parked_zone(case, 3, 113)
    first = settle + 3
    case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=20)
    for f in (first + 1, first + 2, first + 3):
        case.photon(ch, 16 * f + STROBE_TICK + 7)
    result, _ = case.window(ch, 1, first, 20)
    assert result == RES_BRIGHT

    # lane 2 merges lane 3 back and lane 3 becomes idle
    merge = settle + 30
    done = case.lane_cmd(2, "MERGE", 16 * merge, desc=mg, partner=3,
                         start=merge)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_pos.update({3: part_end})
    case.end_state.update({2: LANE_HOLD, 3: LANE_IDLE})
    return done + 20


def build_pass_refused(case):
    g = case.f0 + 10
    junction = 0x08
    rest0 = span_shape(case, "rest0", 24, 35, 24, 35)
    pass0 = span_shape(case, "pass0", 36, 47, 28, 47)
    rest1 = span_shape(case, "rest1", 40, 51, 40, 51)
    x0 = elec_x(30)
    r0 = prim(case, rest0, "linear", hold(x0))
    p0 = prim(case, pass0, "pass", glide(x0, elec_x(40), 30), junction)
    e0 = prim(case, pass0, "exit", glide(x0, elec_x(40), 30), junction)
    m0 = prim(case, rest0, "linear", glide(x0, elec_x(26), 30))
    r1 = prim(case, rest1, "linear", hold(elec_x(46)))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)

    # a pass without the junction and an exit without a pass are refused
    for frame, desc in ((g + 10, p0), (g + 20, e0)):
        issue = 16 * frame + 4
        case.lane_cmd(0, "LANE_START", issue + 200, issue=issue, desc=desc)
        case.expect_fault(FLT_ILLEGAL_LANE, 0, frame, frame + 2)
    case.at_tick(16 * (g + 25) + 2,
                 "R %04x 0000000f %08x" % (REG_LANE_STATE, LANE_HOLD))

    # electrodes 40-47 are still free, and lane 0 still moves
    case.lane_cmd(1, "LANE_START", 16 * (g + 30), desc=r1, start=g + 30)
    done = case.lane_cmd(0, "LANE_START", 16 * (g + 40), desc=m0,
                         start=g + 40)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD})
    return done + 20


def build_early_backpressure(case):
    g = case.f0 + 10
    shp = span_shape(case, "lane0", 40, 63, 40, 63)
    x0 = elec_x(44)
    r0 = prim(case, shp, "linear", hold(x0))
    m0 = prim(case, shp, "linear", glide(x0, elec_x(58), 60))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    done = case.lane_cmd(0, "LANE_START", 16 * (g + 10), desc=m0,
                         start=g + 10)
    ch = 2
    case.zones[ch] = parked_zone(case, 0, 58)
    first = done - 1
    case.action(16 * first, 16 * first - 100, "WINDOW", a=ch, imm=10)
    for f in (first + 2, first + 3, first + 4):
        case.photon(ch, 16 * f + STROBE_TICK + 7)
    case.window(ch, 1, first, 10)
    case.emit_issued()
    case.prog.emit("HALT")

    # Every DAC holds ready low until the tables are loaded. The swap that
    # brings calibration into play waits for a tick after that.
    case.host_and_script()
    ready = case.setup_ticks(case.setup_words, case.setup_ops)
    case.run_at = ready + 320
    case.keys["dac_ready_tick"] = ready
    case.end_state.update({0: LANE_HOLD})
    return first + 30


def build_ttl_latency(case):
    g = case.f0 + 10
    shp = span_shape(case, "rest0", 40, 51, 40, 51)
    r0 = prim(case, shp, "linear", hold(elec_x(45)))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.emit_issued()
    ch = 16
    ttl = 40
    case.zones[ch] = parked_zone(case, 0, 45)
    case.ttl_delay[ttl] = 0
    prog = case.prog

    def window_at(frame, number, photons):
        prog.wait_time(16 * frame - 20)
        prog.emit("DELAY", imm=16 * frame - prog.cursor)
        prog.emit("WINDOW", a=ch, imm=20)
        for f in photons:
            case.photon(ch, 16 * (frame + f) + STROBE_TICK + 7)
        return case.window(ch, number, frame, 20)

    # Each decision is waited on and followed by a TTL event with no
    # delay. The wait resolves 1 to 8 ticks after the interval ends and the
    # edge follows 12 ticks later, inside the 16-cycle budget.
    f1 = g + 20
    edges = []
    for number, (frame, photons, level) in enumerate(
            ((f1, (1, 2, 3), 1), (f1 + 30, (), 0)), 1):
        _, tick = window_at(frame, number, photons)
        prog.emit("WAIT_RESULT", a=ch)
        prog.emit("TTL", a=ttl, b=level)
        edges.append((level, tick))
    _, tick = window_at(f1 + 60, 3, (1, 2, 3))
    prog.emit_jump("BRANCH", "bright", a=ch, d=1 << RES_BRIGHT)
    prog.emit("HALT")
    prog.label("bright")
    prog.emit("TTL", a=ttl, b=1)
    prog.emit("HALT")
    edges.append((1, tick))
    for level, tick in edges:
        case.expect.append("ttl %d %d %d %d" % (ttl, level, tick + 13,
                                                tick + 20))
    case.keys["latency_ttl"] = ttl
    case.end_state.update({0: LANE_HOLD})
    return f1 + 90


def build_ttl_exact(case):
    g = case.f0 + 10
    prog = case.prog

    def after_wait(tick, lead=20):
        prog.wait_time(tick - lead)
        prog.emit("DELAY", imm=tick - prog.cursor)
        prog.cursor = tick

    # Events issued after a WAIT_TIME carry an exact timestamp, so each
    # edge is expected on one tick
    delays = (0, 1, 4, 5, 16, 255, 4097, 40000)
    tick = 16 * g
    last = tick
    for i, d in enumerate(delays):
        ch = i
        case.ttl_delay[ch] = d
        tick += 16 * 3 + (5 * i) % 16
        after_wait(tick)
        prog.emit("TTL", a=ch, b=1)
        prog.emit("DELAY", imm=3 + i)
        prog.emit("TTL", a=ch, b=0)
        prog.cursor += 3 + i
        case.expect.append("ttl %d 1 %d %d" % (ch, tick + d, tick + d))
        case.expect.append("ttl %d 0 %d %d" % (ch, tick + 3 + i + d,
                                               tick + 3 + i + d))
        last = max(last, tick + 3 + i + d)

    # Two events due at one tick apply in issue order, so only the second
    # level shows
    ch = 8
    case.ttl_delay[ch] = 2
    tick += 16 * 3
    after_wait(tick)
    prog.emit("TTL", a=ch, b=1)
    prog.emit("TTL", a=ch, b=0)
    prog.emit("DELAY", imm=7)
    prog.emit("TTL", a=ch, b=1)
    prog.cursor += 7
    case.expect.append("ttl %d 1 %d %d" % (ch, tick + 9, tick + 9))

    # Timestamps swept back from the cursor across both late bounds. The
    # TTL instruction runs two ticks after the wait and its event is queued
    # a tick later, at q. It lands on its tick from q + 5 on, and the
    # command itself is late below q.
    for k in range(12):
        ch = 32 + k
        tick += 16 * 3
        prog.wait_time(tick)
        prog.emit("DELAY", imm=-k)
        prog.emit("TTL", a=ch, b=1)
        prog.cursor -= k
        ts = tick + ISSUE_LATENCY - k
        queued = tick + 3
        if ts < queued:
            case.expect_fault(FLT_LATE_CMD, 2, queued // 16, queued // 16 + 1)
        if ts >= queued + TTL_LEAD:
            case.expect.append("ttl %d 1 %d %d" % (ch, ts, ts))
        else:
            case.expect.append("ttl %d 1 %d %d" % (ch, queued,
                                                   queued + TTL_LEAD))
            case.expect_fault(FLT_LATE_TTL, ch, queued // 16,
                              (queued + TTL_LEAD) // 16 + 1)
    prog.emit("HALT")
    return max(last, tick) // 16 + 40


def build_zone_edge(case):
    g = case.f0 + 10
    shp = span_shape(case, "rest0", 40, 51, 40, 51)

    # The lane rests off the micrometer grid, so the position and one ulp
    # either side share their high 32 bits
    x0 = elec_x(45) + 0x1234_5678
    assert (x0 - 1) >> 32 == (x0 + 1) >> 32
    r0 = prim(case, shp, "linear", hold(x0))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    wide = 1 << 32
    far_lo = elec_x(43)
    far_hi = elec_x(47)

    # Ends on the resting position or one ulp beside it, ends a high word
    # away, and speed limits of 1 and 0 for a lane at rest
    zones = ((20, x0 + 1, far_hi, 1 << 40),
             (21, x0, far_hi, 1 << 40),
             (22, far_lo, x0, 1 << 40),
             (23, far_lo, x0 - 1, 1 << 40),
             (24, x0 + wide, x0 + 2 * wide, 1 << 40),
             (25, x0 - 2 * wide, x0 - wide, 1 << 40),
             (26, x0 - wide, x0 + wide, 1 << 40),
             (27, x0, x0, 1),
             (28, far_lo, far_hi, 0))
    first = g + 20
    for i, (ch, x_lo, x_hi, v_max) in enumerate(zones):
        case.zones[ch] = zone(0, x_lo, x_hi, v_max, w1=100, w0=10,
                              bright=250, dark=-1000)
        frame = first + 4 * i
        case.action(16 * frame, 16 * frame - 100, "WINDOW", a=ch, imm=8)
        for f in (1, 2, 3):
            case.photon(ch, 16 * (frame + f) + STROBE_TICK + 7)
        result, tick = case.window(ch, 1, frame, 8)
        if result == RES_TIMEOUT:
            case.expect_fault(FLT_READOUT_TIMEOUT, ch, tick // 16,
                              (tick + 6) // 16)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: LANE_HOLD})
    return first + 4 * len(zones) + 30


def fixed_codes(c, frames, last=0):
    """Codes and clamp flags of an electrode with zero gain, whose value is
    its offset in every frame."""
    out = []
    for _ in range(frames):
        r = c["offset"]
        c1 = min(max(r, c["min"]), c["max"])
        c2 = min(max(c1, last - c["step"]), last + c["step"])
        out.append((c2, 1 if c1 != r else (2 if c2 != c1 else 0)))
        last = c2
    return out


def build_clamp(case):
    g = case.f0 + 10

    # Electrodes with zero gain send their offset, so every clamp is known
    # exactly. (offset, min, max, step) per electrode.
    fixed = {0: (400, -100, 100, 4095), 1: (-400, -100, 100, 4095),
             2: (300, -32768, 32767, 16), 3: (-300, -32768, 32767, 16),
             4: (600, -1000, 200, 32), 5: (-500, -400, 400, 50)}
    for e in range(24, 72):
        fixed[e] = (int(case.rng.integers(200, 900)) * (1 if e % 2 else -1),
                    -150, 150, 4095)
    for e, (offset, lo, hi, step) in fixed.items():
        case.cal[e].update(f0=32768, f1=0, gain=0, offset=offset, min=lo,
                           max=hi, step=step)

    shp0 = span_shape(case, "lane0", 0, 11, 0, 11)
    shp1 = span_shape(case, "lane1", 24, 47, 24, 47)
    shp2 = span_shape(case, "lane2", 48, 71, 48, 71)
    there = prim(case, shp0, "linear", glide(elec_x(3), elec_x(8), 40))
    back = prim(case, shp0, "linear", glide(elec_x(8), elec_x(3), 40))
    r1 = prim(case, shp1, "linear", hold(elec_x(35)))
    r2 = prim(case, shp2, "linear", hold(elec_x(60)))

    # Starts not yet counted: first frame, settle frame and electrodes
    plays = []

    def play(lane, desc, frame):
        end = case.lane_cmd(lane, "LANE_START", 16 * frame, desc=desc,
                            start=frame)
        plays.append((frame, end - 1, case.descs[desc]["shape"].elecs))
        return end

    sticky = set()
    count = 0
    last = {e: 0 for e in fixed}

    def clamps(upto):
        """Faults and clamp count of the plays before frame upto."""
        nonlocal count
        events = []
        for first, settle, elecs in plays:
            if first >= upto:
                continue
            for e in elecs:
                if e not in fixed:
                    continue
                offset, lo, hi, step = fixed[e]
                c = dict(offset=offset, min=lo, max=hi, step=step)
                for j, (code, flag) in enumerate(
                        fixed_codes(c, settle - first + 1, last[e])):
                    if flag:
                        count += 1
                        events.append((first + j, e, flag))
                    last[e] = code
        for frame, e, flag in sorted(events):
            if e not in sticky:
                sticky.add(e)
                case.expect_fault(FLT_WINDOW_CLAMP if flag == 1
                                  else FLT_STEP_CLAMP, e, frame, frame + 4)
        plays.clear()

    def sticky_reads():
        out = []
        for word in range(N_ELEC // 32):
            bits = sum(1 << (e - 32 * word) for e in sticky
                       if 32 * word <= e < 32 * word + 32)
            out.append("R %04x ffffffff %08x" % (REG_CLAMP_STICKY + 4 * word,
                                                 bits))
        return out

    # Six electrodes clamp in the lane's first frame: window, step, and
    # both, where the window clamp is the one posted
    settle = play(0, there, g)
    clamps(settle)
    read = settle + 10
    case.at_tick(16 * read + 2, *sticky_reads(),
                 "R %04x 0000ffff %08x" % (REG_CLAMP_COUNT, count))

    # A clear while nothing clamps re-arms the persistent window clamps
    clear = read + 5
    case.at_tick(16 * clear + 2, "W %04x %08x" % (REG_CTRL, CTRL_CLAMP_CLEAR))
    sticky.clear()
    case.at_tick(16 * (clear + 5) + 2, *sticky_reads())
    settle = play(0, back, clear + 15)
    clamps(settle)

    # Two lanes start on 24 clamping electrodes each, which overflows the
    # fault queue
    flood = settle + 10
    play(1, r1, flood)
    done = play(2, r2, flood + 4)
    clamps(done)
    case.at_tick(16 * (done + 5) + 2, *sticky_reads(),
                 "R %04x 0000ffff %08x" % (REG_CLAMP_COUNT, count))
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD, 2: LANE_HOLD})
    return done + 20


def build_lane_refuse(case):
    g = case.f0 + 10
    rest0 = span_shape(case, "rest0", 24, 35, 24, 35)
    move0 = span_shape(case, "move0", 24, 47, 24, 47)
    rest1 = span_shape(case, "rest1", 72, 83, 72, 83)
    split = span_shape(case, "split", 96, 119, 96, 119)
    x0 = elec_x(30)
    r0 = prim(case, rest0, "linear", hold(x0))
    m0 = prim(case, move0, "linear", glide(x0, elec_x(40), 30))
    r1 = prim(case, rest1, "linear", hold(elec_x(78)))
    sp = prim(case, split, "split", glide(elec_x(107.5), elec_x(101), 30),
              part=(108, 119, elec_x(113)))
    mg = prim(case, split, "merge", glide(elec_x(101), elec_x(107.5), 30))
    case.lane_cmd(0, "LANE_START", 16 * g, desc=r0, start=g)
    case.lane_cmd(1, "LANE_START", 16 * g, desc=r1, start=g)

    # Each command names a descriptor of the wrong kind or the lane itself
    # as partner. Lane 1 rests in HOLD, so it is a valid donor otherwise.
    refused = (("LANE_START", sp, 0), ("LANE_START", mg, 0),
               ("LANE_ARM", (m0, sp), 0), ("LANE_ARM", (sp, m0), 0),
               ("LANE_ARM", (m0, mg), 0), ("SPLIT", m0, 3),
               ("SPLIT", mg, 3), ("MERGE", sp, 1), ("MERGE", m0, 1),
               ("SPLIT", sp, 0), ("MERGE", mg, 0))
    frame = g + 10
    for op, desc, partner in refused:
        issue = 16 * frame + 4
        case.lane_cmd(0, op, issue + 200, issue=issue, desc=desc,
                      partner=partner, arm=(0, 0, RES_BRIGHT))
        case.expect_fault(FLT_ILLEGAL_LANE, 0, frame, frame + 2)
        frame += 10
    case.at_tick(16 * frame + 2,
                 "R %04x 0000000f %08x" % (REG_LANE_STATE, LANE_HOLD),
                 "R %04x 0000000f %08x" % (REG_LANE_STATE + 4, LANE_HOLD),
                 "R %04x 0000000f %08x" % (REG_LANE_STATE + 12, LANE_IDLE))

    # the lane still takes a good command afterwards
    done = case.lane_cmd(0, "LANE_START", 16 * (frame + 10), desc=m0,
                         start=frame + 10)
    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: LANE_HOLD, 1: LANE_HOLD, 3: LANE_IDLE})
    return done + 20


# ============================================================================
# Photon cases
# ============================================================================

def photon_window(case, ch, frame, length):
    case.action(16 * frame, 16 * frame - 100, "WINDOW", a=ch, imm=length)


def build_photons(case):
    g = case.f0 + 10
    shp = span_shape(case, "rest0", 40, 51, 40, 51)
    case.lane_cmd(0, "LANE_START", 16 * g, desc=prim(case, shp, "linear",
                                                     hold(elec_x(45))),
                  start=g)
    first = g + 20
    rng = case.rng

    # SPRT windows on an ion that is bright or dark in each, with photons
    # over the whole slot and a frame either side
    bright, dark = 1.2, 0.08
    for ch, gate_delay in ((0, 0), (1, 5), (2, 13)):
        case.zones[ch] = parked_zone(case, 0, 45, w0=30, bright=300,
                                     dark=-300, gate_delay=gate_delay)
        for k in range(3):
            frame = first + 44 * k
            photon_window(case, ch, frame, 40)
            rate = bright if rng.random() < 0.5 else dark
            case.photons(ch, [(case.frame_ps(frame - 1, gate_delay),
                               case.frame_ps(frame + 41, gate_delay),
                               rate)], bursts=1)
            case.notes.append("photons ch %d window %d frames %d..%d rate "
                              "%.2f" % (ch, k + 1, frame, frame + 39, rate))

    # Windows that end at their first or second counted photon, back to
    # back, so each decision places a photon in its interval, and one
    # photon counted twice ends a window early
    for ch, gate_delay, count, rate in ((3, 0, 1, 0.12), (4, 7, 2, 0.25)):
        case.zones[ch] = zone(0, elec_x(44), elec_x(46), 1 << 40, w1=1,
                              w0=0, bright=count, dark=-1,
                              gate_delay=gate_delay)
        for k in range(6):
            photon_window(case, ch, first + 12 * k, 12)
        case.photons(ch, [(case.frame_ps(first - 2, gate_delay),
                           case.frame_ps(first + 74, gate_delay), rate)],
                     bursts=4)

    # Windows that decide on a running count, so every count before the
    # decision moves it
    case.zones[5] = zone(0, elec_x(44), elec_x(46), 1 << 40, w1=1, w0=0,
                         bright=12, dark=-1, gate_delay=2)
    photon_window(case, 5, first, 60)
    case.photons(5, [(case.frame_ps(first - 2, 2),
                      case.frame_ps(first + 62, 2), 0.3)], bursts=3)

    # Windows that drift to DARK, where every counted photon delays the
    # decision by three frames, so a photon counted twice or missed moves it
    case.zones[6] = zone(0, elec_x(44), elec_x(46), 1 << 40, w1=3, w0=1,
                         bright=(1 << 23) - 1, dark=-6, gate_delay=11)
    for k in range(3):
        photon_window(case, 6, first + 40 * k, 40)
    case.photons(6, [(case.frame_ps(first - 2, 11),
                      case.frame_ps(first + 122, 11), 0.15)], bursts=1)

    case.emit_issued()
    case.prog.emit("HALT")
    case.end_state.update({0: LANE_HOLD})
    return first + 160


def build_photon_gate(case):
    # The zone's ends are the exact positions of two frames of the move, so
    # the gate opens at f_in and closes after f_out, mid-window
    move, pos, f_in, f_out = gate_move(case)
    first = f_in - 6
    length = f_out - first + 13
    last = first + length

    def gate_zone(ch, w1, w0, bright, gate_delay):
        case.zones[ch] = zone(0, pos[f_in - move], pos[f_out - move],
                              1 << 62, w1=w1, w0=w0, bright=bright,
                              dark=-(1 << 20), gate_delay=gate_delay)
        photon_window(case, ch, first, length)

    def closed_before(ch, gate_delay, end_tick):
        """Photons and bursts in the closed frames before the gate opens,
        each seen before end_tick. The directed photons go in first, and
        these give way to them as the detector's dead time would."""
        case.photons(ch, [(case.frame_ps(first - 2, gate_delay),
                           case.seen_ps(end_tick), 1.5)], bursts=3)

    def closed_after(ch, gate_delay, start_tick):
        """Photons and bursts from start_tick to past the window's end."""
        case.photons(ch, [(case.seen_ps(start_tick),
                           case.frame_ps(last + 3, gate_delay), 1.5)],
                     bursts=4)

    # Channel 10 counts one photon seen in the last tick of the last open
    # interval; channel 11 counts one earlier in that interval and must not
    # count one seen in the first tick after it. Both see a stream of
    # photons and bursts from the closing edge on.
    end = 16 * f_out + END_TICK
    gate_zone(10, 1, 0, 1, 0)
    case.photon_seen(10, end - 1)
    closed_before(10, 0, 16 * f_in + STROBE_TICK)
    closed_after(10, 0, end)
    gate_zone(11, 1, 0, 2, 0)
    case.photon_seen(11, end - 7)
    case.photon_seen(11, end)
    closed_before(11, 0, 16 * f_in + STROBE_TICK)
    closed_after(11, 0, end)

    # Channel 12 must not count one seen in the last tick before the gate
    # opens, and channel 13 counts one in the first tick after it
    g12, g13 = 9, 3
    gate_zone(12, 1, 0, 2, g12)
    opens = 16 * f_in + STROBE_TICK + g12
    case.photon_seen(12, opens - 1)
    case.photon_seen(12, opens + 7)
    case.photon_seen(12, opens + 32)
    closed_before(12, g12, opens - 1)
    closed_after(12, g12, 16 * f_out + END_TICK + g12)
    gate_zone(13, 1, 0, 1, g13)
    opens = 16 * f_in + STROBE_TICK + g13
    case.photon_seen(13, opens)
    closed_before(13, g13, opens)

    # Channel 14 sees a bright ion over the whole window, with a threshold
    # that the open frames alone are not meant to reach
    gate_zone(14, 100, 20, 2200, 6)
    case.photons(14, [(case.frame_ps(first - 2, 6),
                       case.frame_ps(last + 3, 6), 1.3)], bursts=4)

    case.emit_issued()
    case.prog.emit("HALT")
    case.notes.append("gate open frames %d..%d" % (f_in, f_out))
    case.end_state.update({0: LANE_HOLD})
    return last + 20


DIRECTED = {"junction_tie", "junction_cross", "convoy", "convoy_same",
            "collision", "gate_close", "gate_delay",
            "swap_mid", "dma_error", "abort_pass",
            "arm", "window_overlap", "split_merge", "pass_refused",
            "early_backpressure", "ttl_latency", "ttl_exact", "zone_edge",
            "clamp", "lane_refuse", "photons", "photon_gate"}

BUILDERS = {
    "junction_tie": build_junction_tie,
    "junction_cross": build_junction_cross,
    "convoy": build_convoy,
    "convoy_same": build_convoy_same,
    "collision": build_collision,
    "gate_close": build_gate_close,
    "gate_delay": build_gate_delay,
    "swap_mid": build_swap_mid,
    "dma_error": build_dma_error,
    "abort_pass": build_abort_pass,
    "arm": build_arm,
    "window_overlap": build_window_overlap,
    "split_merge": build_split_merge,
    "pass_refused": build_pass_refused,
    "early_backpressure": build_early_backpressure,
    "ttl_latency": build_ttl_latency,
    "ttl_exact": build_ttl_exact,
    "zone_edge": build_zone_edge,
    "clamp": build_clamp,
    "lane_refuse": build_lane_refuse,
    "smoke": build_smoke,
    "lanes8": build_lanes8,
    "accuracy": build_accuracy,
    "knots": build_knots,
    "throughput": build_throughput,
    "photons": build_photons,
    "photon_gate": build_photon_gate,
}

import bcy_cases_more  # noqa: E402
import bcy_cases_rate  # noqa: E402
import bcy_cases_couple  # noqa: E402
import bcy_cases_cam  # noqa: E402
import bcy_cases_arbiter  # noqa: E402
import bcy_cases_faults  # noqa: E402
import bcy_cases_lanefault  # noqa: E402
import bcy_cases_srcwait  # noqa: E402
for module in (bcy_cases_more, bcy_cases_rate, bcy_cases_couple,
               bcy_cases_cam, bcy_cases_arbiter, bcy_cases_faults,
               bcy_cases_lanefault, bcy_cases_srcwait):
    module.G = sys.modules[__name__]
    BUILDERS.update(module.CASES)
    BUILDERS.update(module.RANDOM_CASES)
    DIRECTED.update(module.CASES)


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--case", required=True, choices=sorted(BUILDERS))
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()

    # Rebuild with a later first frame until the set-up fits before it;
    # the same seed gives the same draws every time
    f0 = 100 if args.case in DIRECTED else 400
    while True:
        case = Case(args.case, args.seed)
        case.directed = args.case in DIRECTED
        case.f0 = f0
        frames = BUILDERS[args.case](case)
        need = case.run_by() + 512
        if case.prog.code[0][7] >= need:
            break
        f0 += (need - case.prog.code[0][7]) // 16 + 16
    case.write(args.out, frames)
    print("bcy_gen: %s seed %d: %d frames, %d starts, %d descriptors, "
          "%d segments, %d pulses" %
          (args.case, args.seed, frames, len(case.starts), len(case.descs),
           len(case.segs), len(case.pulse_lines())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
