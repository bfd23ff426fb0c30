#!/usr/bin/env python3
# ============================================================================
# bcy_budget.py : accuracy budget figures of the code datapath
# ============================================================================
"""Figures of the accuracy budget, interface specification section 4.6."""

import argparse
import sys

import numpy as np
from scipy import signal

import bcy_gen as gen

# ============================================================================
# Formats
# ============================================================================

COEF_FRAC = 8
TAP_FRAC = 15
GAIN_FRAC = 15
TAP_ONE = 1 << TAP_FRAC
GAIN_ONE = 1 << GAIN_FRAC
U_W = 20
RECIP_W = 32
GUARD = 12
STEP = 4095
CODE_MAX = 32767
CODE_MIN = -32768

# Line filter check
LINE_TOLERANCE = 0.55
RESIDUAL_LIMIT = 2.0 ** -25
POLE_MAX = 0.5
CODE_SPAN = 1 << 16


class Widths:
    def __init__(self, u_w=U_W, recip_w=RECIP_W, guard=GUARD):
        self.u_w = u_w
        self.recip_w = recip_w
        self.guard = guard

    def __str__(self):
        return "u %d, reciprocal %d, guard %d bits" % (
            self.u_w, self.recip_w, self.guard)


SPEC = Widths()

# ============================================================================
# Fixed-point path (sections 4.3 to 4.5)
# ============================================================================


def reciprocal(pitch, recip_w):
    for sh in range(0, 160):
        recip = (1 << sh) // pitch
        if (1 << (recip_w - 1)) <= recip < (1 << recip_w):
            return sh, recip
    raise ValueError("no shift for pitch %d" % pitch)


def locate(dx, pitch, segments, sh, recip, u_w):
    """Knot and fraction of one position inside the grid."""
    t = dx * recip
    q = t >> sh
    f = ((t + (1 << (sh - u_w - 1))) >> (sh - u_w)) - (q << u_w)
    if dx >= (q + 1) * pitch:
        k, u = q + 1, 0
    else:
        k, u = q, min(f, (1 << u_w) - 1)
    if k >= segments:
        k, u = segments, 0
    return k, u


def horner(rows, u, w):
    """Horner value in codes with w.guard fraction bits; rows (..., 4)."""
    a, b, c, d = (rows[..., i].astype(np.int64) for i in range(4))
    align = w.guard - COEF_FRAC
    t3 = (d * u) >> (COEF_FRAC + w.u_w - w.guard)
    t2 = ((t3 + (c << align)) * u) >> w.u_w
    t1 = ((t2 + (b << align)) * u) >> w.u_w
    return t1 + (a << align)


def post(h, hp1, hp2, taps, gain, offset, w):
    """Value before rounding (in codes) and rounded code."""
    f0, f1, f2 = taps
    y = (f0 * h + f1 * hp1 + f2 * hp2) >> TAP_FRAC
    z = ((gain * y) >> GAIN_FRAC) + (offset << w.guard)
    r = (z + (1 << (w.guard - 1))) >> w.guard
    return z / float(1 << w.guard), r


def reference(hd, hp1d, hp2d, taps, gain, offset):
    f0, f1, f2 = (np.asarray(t, float) for t in taps)
    y = (f0 * hd + f1 * hp1d + f2 * hp2d) / TAP_ONE
    return np.asarray(gain, float) * y / GAIN_ONE + offset


def spline(rows, t):
    a, b, c, d = (rows[..., i].astype(float) for i in range(4))
    return (a + t * (b + t * (c + t * d))) / (1 << COEF_FRAC)


def history(values, depth):
    """Previous two values of each element at a given depth (0, 1, 2),
    with missing values replaced as section 4.5 says."""
    h, p1, p2 = values
    p1 = np.where(depth == 0, h, p1)
    p2 = np.where(depth == 0, h, np.where(depth == 1, p1, p2))
    return h, p1, p2


# ============================================================================
# Taps and the line filter
# ============================================================================


def taps_of(p1, p2):
    """Stored taps: f0 and f2 rounded, f1 completes the sum."""
    f0 = 1.0 / ((1.0 - p1) * (1.0 - p2))
    f0_q = int(round(f0 * TAP_ONE))
    f2_q = int(round(p1 * p2 * f0 * TAP_ONE))
    return f0_q, TAP_ONE - f0_q - f2_q, f2_q


def impulse(p1, p2, n):
    k = np.arange(n)
    one = (1 - p1) * p1 ** k
    two = (1 - p2) * p2 ** k
    return np.convolve(one, two)[:n]


def residual(p1, p2, n=200):
    """Share of a step still missing from the filter output, by frame."""
    return 1.0 - np.cumsum(impulse(p1, p2, n))


def skip_frames(p1, p2):
    """Frames left out, counting the one of the step, so that the first
    frame compared is below the residual limit."""
    r = residual(p1, p2)
    return int(np.argmax(r < RESIDUAL_LIMIT))


# ============================================================================
# Bounds
# ============================================================================


def u_error_bound(segments, w):
    """Largest error of u: rounding, plus the reciprocal rounded down
    (below N / 2^(recip_w - 1)), or the largest fraction held in the last
    half ulp of a segment."""
    ulp = 2.0 ** -w.u_w
    rounding = ulp / 2 + segments * 2.0 ** -(w.recip_w - 1)
    return max(rounding, ulp)


def truncation_bound(taps, gain, w):
    """Truncation error in codes: three floors in Horner, weighted by the
    taps and the gain, then the shifts after the taps and the gain."""
    lsb = 2.0 ** -w.guard
    tap_sum = sum(abs(f) for f in taps) / TAP_ONE
    return (3 * tap_sum * gain + gain + 1) * lsb


def fraction_bound(taps, gain, swing, u_error):
    tap_sum = sum(abs(f) for f in taps) / TAP_ONE
    return tap_sum * gain * swing * u_error


def worst_u_error(rng, pitches, segments, count, w):
    """Largest |u - t| seen over random positions, near knots as well."""
    worst = 0.0
    for _ in range(count):
        pitch = int(rng.choice(pitches))
        sh, recip = reciprocal(pitch, w.recip_w)
        k = int(rng.integers(0, segments))
        near = rng.random() < 0.5
        if near:
            rem = pitch - 1 - int(rng.integers(0, max(pitch >> w.u_w, 1)))
        else:
            rem = int(rng.integers(0, pitch))
        dx = k * pitch + rem
        kk, u = locate(dx, pitch, segments, sh, recip, w.u_w)
        exact = dx / pitch - kk
        worst = max(worst, abs(u / float(1 << w.u_w) - exact))
    return worst


# ============================================================================
# Random segments
# ============================================================================


def random_rows(rng, count, swing):
    """Rows of swing |b| + 2|c| + 3|d| equal to swing codes."""
    share = rng.dirichlet([1.0, 1.0, 1.0], count)
    sign = rng.choice([-1, 1], (count, 3))
    b = sign[:, 0] * share[:, 0] * swing
    c = sign[:, 1] * share[:, 1] * swing / 2
    d = sign[:, 2] * share[:, 2] * swing / 3
    a = rng.uniform(-3500.0, 3500.0, count)
    rows = np.stack([a, b, c, d], axis=1) * (1 << COEF_FRAC)
    return np.rint(rows).astype(np.int64)


def segment_run(rng, count, swing, taps, w, gain=GAIN_ONE):
    """Codes of electrodes at depth 2, the three positions in one segment
    and moving up to a third of it per frame."""
    pitch_um = rng.uniform(24.0, 44.0, count)
    pitches = [int(round(p * gen.ONE_UM)) + int(rng.integers(0, 1 << 24))
               for p in pitch_um]
    segments = rng.integers(28, 61, count)
    rows = random_rows(rng, count, swing)
    k = np.zeros((3, count), np.int64)
    u = np.zeros((3, count), np.int64)
    t = np.zeros((3, count))
    for i in range(count):
        pitch = pitches[i]
        sh, recip = reciprocal(pitch, w.recip_w)
        seg = int(rng.integers(0, segments[i]))
        while True:
            now = rng.random()
            step = rng.uniform(-0.33, 0.33)
            if 0.0 <= now - 2 * step < 1.0:
                break
        for j, frac in enumerate((now, now - step, now - 2 * step)):
            dx = seg * pitch + int(frac * pitch)
            k[j, i], u[j, i] = locate(dx, pitch, int(segments[i]), sh,
                                      recip, w.u_w)
            t[j, i] = dx / pitch - k[j, i]
    same = (k == k[0]).all(axis=0)
    h = horner(rows[None, :, :], u, w)
    hd = spline(rows[None, :, :], t)
    value = reference(hd[0], hd[1], hd[2], taps, gain, 0)
    before, code = post(h[0], h[1], h[2], taps, gain, 0, w)
    return before[same], code[same], value[same]


# ============================================================================
# Accuracy case replayed
# ============================================================================


def accuracy_events(seed, settle):
    """Frame, electrodes, rows, position, shape and unrounded spline of
    every evaluating lane frame of the accuracy case."""
    case = gen.Case("accuracy", seed)
    case.f0 = 400
    case.frames = gen.build_accuracy(case)
    events = []
    for st in case.starts:
        d = case.descs[st["desc"]]
        shp = d["shape"]
        traj = d["traj"]
        elecs = np.array(shp.elecs)
        rows = np.array([shp.rows[e] for e in shp.elecs], np.int64)
        positions = list(traj.pos) + [traj.endpoint] * settle
        for n, x in enumerate(positions):
            x_um = gen.to_um(min(max(x, shp.origin), shp.origin + shp.length))
            exact = shp.spline(x_um)
            events.append((st["frame"] + n, elecs, rows, x, shp, exact))
    return case, events


def replay(case, events, taps_of_elec, w):
    """Codes and double values of every evaluated electrode in order."""
    cal = case.cal
    frames = []
    elecs = []
    h_all = []
    hd_all = []
    exact_all = []
    positions = []
    located = {}
    for frame, es, rows, x, shp, exact in events:
        key = (id(shp), x)
        if key not in located:
            sh, recip = reciprocal(shp.pitch, w.recip_w)
            dx = x - shp.origin
            k, u = locate(dx, shp.pitch, shp.segments, sh, recip, w.u_w)
            exact_k = min(dx // shp.pitch, shp.segments)
            t = 0.0 if exact_k >= shp.segments else \
                (dx - exact_k * shp.pitch) / shp.pitch
            if k != exact_k:
                raise ValueError("locate gives knot %d, exact %d" %
                                 (k, exact_k))
            located[key] = (k, u, t)
        k, u, t = located[key]
        row = rows[:, k, :]
        frames.append(np.full(len(es), frame))
        elecs.append(es)
        h_all.append(horner(row, np.int64(u), w))
        hd_all.append(spline(row, t))
        exact_all.append(exact)
        positions.append(np.full(len(es), x))
    frames = np.concatenate(frames)
    elecs = np.concatenate(elecs)
    h = np.concatenate(h_all)
    hd = np.concatenate(hd_all)
    exact = np.concatenate(exact_all)
    pos = np.concatenate(positions)
    order = np.lexsort((frames, elecs))
    frames, elecs, h, hd, exact, pos = (v[order] for v in
                                        (frames, elecs, h, hd, exact, pos))

    # history along each electrode's own sequence
    first = np.r_[True, elecs[1:] != elecs[:-1]]
    index = np.arange(len(elecs))
    start = np.maximum.accumulate(np.where(first, index, 0))
    depth = np.minimum(index - start, 2)

    def back(v, n):
        out = np.roll(v, n)
        out[:n] = v[:n]
        return out

    hh = history((h, back(h, 1), back(h, 2)), depth)
    hdd = history((hd, back(hd, 1), back(hd, 2)), depth)
    taps = np.array([taps_of_elec[e] for e in range(gen.N_ELEC)],
                    np.int64)[elecs].T
    gain = np.array([c["gain"] for c in cal], np.int64)[elecs]
    offset = np.array([c["offset"] for c in cal], np.int64)[elecs]
    before, code = post(*hh, taps, gain, offset, w)
    value = reference(*hdd, taps, gain, offset)

    # step and window clamps against the previous code of the electrode
    previous = back(code, 1)
    clamped = (code > CODE_MAX) | (code < CODE_MIN) | \
        (~first & (np.abs(code - previous) > STEP))
    steps = np.where(first, 0, np.abs(hd - back(hd, 1)))
    moved = ~first & (pos != back(pos, 1))
    gain_f = gain / GAIN_ONE
    return dict(before=before, code=code, value=value, clamped=clamped,
                depth=depth, moved=moved, step=steps * gain_f, frame=frames,
                elec=elecs, planned=gain_f * exact + offset)


def line_filter(r, poles, skip, frames):
    """Codes through each electrode's board filter against the planned
    voltage, leaving out skip frames from a clamped code or a code at depth
    below 2. Returns the samples compared and the worst error in LSB."""
    compared = 0
    worst = 0.0
    for e in np.unique(r["elec"]):
        mine = r["elec"] == e
        f = r["frame"][mine]
        code = np.zeros(frames)
        plan = np.full(frames, np.nan)
        quiet = np.zeros(frames, bool)
        held = np.searchsorted(f, np.arange(frames), side="right") - 1
        seen = held >= 0
        code[seen] = r["code"][mine][held[seen]]
        plan[seen] = r["planned"][mine][held[seen]]
        for n in f[(r["depth"][mine] < 2) | r["clamped"][mine]]:
            quiet[n:n + skip] = True
        p1, p2 = poles[e]
        out = signal.lfilter([(1 - p1) * (1 - p2)], [1, -(p1 + p2), p1 * p2],
                             code)
        keep = ~np.isnan(plan) & ~quiet
        compared += int(keep.sum())
        if keep.any():
            worst = max(worst, float(np.max(np.abs(out - plan)[keep])))
    return compared, worst


# ============================================================================
# Report
# ============================================================================


def shares(before, code, value):
    nearest = np.floor(value + 0.5)
    error = before - value
    return dict(count=len(code),
                equal=float(np.mean(code == nearest)),
                worst=float(np.max(np.abs(code - value))),
                mean_error=float(np.mean(np.abs(error))),
                worst_error=float(np.max(np.abs(error))))


def line(label, s):
    print("  %-34s %8d codes, %.3f%% round to nearest, worst %.4f LSB, "
          "error before rounding mean %.5f, worst %.5f" %
          (label, s["count"], 100 * s["equal"], s["worst"],
           s["mean_error"], s["worst_error"]))


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--seed", type=int, default=1,
                    help="seed of the accuracy case")
    ap.add_argument("--samples", type=int, default=60000,
                    help="random positions per swing")
    ap.add_argument("--widths", action="store_true",
                    help="also try a finer u and more guard bits")
    args = ap.parse_args()
    rng = np.random.default_rng(2)
    ok = True

    def expect(cond, text):
        nonlocal ok
        if not cond:
            ok = False
            print("FAIL: " + text)

    # ------------------------------------------------------------------
    # Error of u
    # ------------------------------------------------------------------
    print("Fraction u")
    pitches = [int(round(p * gen.ONE_UM)) + int(rng.integers(0, 1 << 24))
               for p in rng.uniform(24.0, 44.0, 64)]
    for segments in (60, 1023):
        seen = worst_u_error(rng, pitches, segments, 20000, SPEC)
        bound = u_error_bound(segments, SPEC)
        print("  N = %4d: worst |u - t| seen %.3f * 2^-21, bound %.3f * 2^-21"
              % (segments, seen * 2 ** 21, bound * 2 ** 21))
        expect(seen <= bound, "u error above its bound")
        expect(seen > 2.0 ** -21, "no u error above 2^-21 seen")

    # ------------------------------------------------------------------
    # Settle frames of the line filter check
    # ------------------------------------------------------------------
    print("Line filter residual of a step")
    for p1, p2 in ((0.5, 0.0), (0.5, 0.5)):
        n = skip_frames(p1, p2)
        r = residual(p1, p2)
        print("  poles %.2f %.2f: %d frames left out, residual %.3g "
              "(2^%.2f) at the first frame compared, %.4f LSB of a "
              "full-scale step; one frame less leaves 2^%.2f" %
              (p1, p2, n, r[n], np.log2(r[n]), r[n] * CODE_SPAN,
               np.log2(r[n - 1])))
    expect(skip_frames(0.5, 0.5) == 28, "two poles need 28 frames")
    expect(skip_frames(0.5, 0.0) == 25 and residual(0.5, 0.0)[24] <=
           RESIDUAL_LIMIT, "one pole at 0.5 needs 24 frames at 2^-25")
    grid = np.linspace(0.0, POLE_MAX, 11)
    worst = max(skip_frames(a, b) for a in grid for b in grid)
    expect(worst == 28, "a pole pair up to 0.5 needs more than 28 frames")
    impulse_min = min(impulse(a, b, 200).min() for a in grid for b in grid)
    expect(impulse_min >= 0.0, "negative impulse response")

    # ------------------------------------------------------------------
    # Taps
    # ------------------------------------------------------------------
    print("Taps")
    for p1, p2 in ((0.5, 0.5), (0.3, 0.2), (0.35, 0.3), (0.45, 0.2),
                   (0.75, 0.75)):
        f = taps_of(p1, p2)
        sep = [round(v * TAP_ONE) for v in
               (1 / ((1 - p1) * (1 - p2)),
                -(p1 + p2) / ((1 - p1) * (1 - p2)),
                p1 * p2 / ((1 - p1) * (1 - p2)))]
        print("  poles %.2f %.2f: taps %s, sum of |taps| %.4f; rounded one "
              "by one they sum to 1 %+d * 2^-15" %
              (p1, p2, f, sum(abs(v) for v in f) / TAP_ONE,
               sum(sep) - TAP_ONE))
        expect(all(abs(v) < 1 << 20 for v in f), "taps out of Q6.15")

    # ------------------------------------------------------------------
    # Bounds
    # ------------------------------------------------------------------
    print("Bounds before rounding, gain 1, poles 0.5 and 0.5")
    taps = taps_of(0.5, 0.5)
    for swing in (256, 512, 1024):
        frac = fraction_bound(taps, 1.0, swing, u_error_bound(60, SPEC))
        frac_max = fraction_bound(taps, 1.0, swing, u_error_bound(1023, SPEC))
        trunc = truncation_bound(taps, 1.0, SPEC)
        print("  s = %4d: fraction %.5f (N <= 60), %.5f (N <= 1023), "
              "truncation %.5f, total below %.5f codes" %
              (swing, frac, frac_max, trunc, frac_max + trunc))

    # ------------------------------------------------------------------
    # Random segments
    # ------------------------------------------------------------------
    print("Random segments, depth 2, gain 1")
    results = {}
    for poles in ((0.5, 0.0), (0.5, 0.5)):
        taps = taps_of(*poles)
        for swing in (256, 512, 1024):
            before, code, value = segment_run(rng, args.samples, swing,
                                              taps, SPEC)
            s = shares(before, code, value)
            results[(poles, swing)] = s
            line("poles %.1f %.1f, s = %d" % (poles + (swing,)), s)
            bound = fraction_bound(taps, 1.0, swing,
                                   u_error_bound(60, SPEC)) + \
                truncation_bound(taps, 1.0, SPEC)
            expect(s["worst_error"] <= bound, "error above its bound")
            expect(s["worst"] <= 1.0, "code beyond 1 LSB")

    # ------------------------------------------------------------------
    # Accuracy case
    # ------------------------------------------------------------------
    print("Accuracy case, seed %d" % args.seed)
    case, events1 = accuracy_events(args.seed, 1)
    single = {e: (c["f0"], c["f1"], 0) for e, c in enumerate(case.cal)}
    r = replay(case, events1, single, SPEC)
    keep = ~r["clamped"]
    line("single pole as drawn, one settle",
         shares(r["before"][keep], r["code"][keep], r["value"][keep]))
    _, events2 = accuracy_events(args.seed, 2)
    double = {e: taps_of(0.5, 0.5) for e in range(gen.N_ELEC)}
    r = replay(case, events2, double, SPEC)
    keep = ~r["clamped"]
    s = shares(r["before"][keep], r["code"][keep], r["value"][keep])
    line("poles 0.5 0.5, two settle", s)
    line("  of them moving, depth 2",
         shares(*(v[keep & r["moved"] & (r["depth"] == 2)]
                  for v in (r["before"], r["code"], r["value"]))))
    print("  clamped %d, largest change of gain * h in a frame %.1f codes"
          % (int(r["clamped"].sum()), float(r["step"].max())))
    expect(s["worst"] <= 1.0, "accuracy case code beyond 1 LSB")
    expect(s["equal"] >= 0.995, "accuracy case below 99.5%")

    # ------------------------------------------------------------------
    # Line filter over the accuracy case
    # ------------------------------------------------------------------
    print("Line filter, accuracy case")
    r = replay(case, events1, single, SPEC)
    poles = {e: (-c["f1"] / c["f0"], 0.0) for e, c in enumerate(case.cal)}
    compared, worst = line_filter(r, poles, 24, case.frames)
    print("  single pole -f1 / f0, 24 frames left out: %d samples, worst "
          "%.4f LSB" % (compared, worst))
    expect(worst <= LINE_TOLERANCE, "single-pole line filter beyond bound")
    drawn = rng.uniform(0.0, POLE_MAX, (gen.N_ELEC, 2))
    sets = (("0.5 and 0.5", {e: (0.5, 0.5) for e in range(gen.N_ELEC)}),
            ("0.35 and 0.3", {e: (0.35, 0.3) for e in range(gen.N_ELEC)}),
            ("drawn in [0, 0.5]", {e: tuple(drawn[e])
                                   for e in range(gen.N_ELEC)}))
    for label, poles in sets:
        taps = {e: taps_of(*poles[e]) for e in range(gen.N_ELEC)}
        r = replay(case, events2, taps, SPEC)
        compared, worst = line_filter(r, poles, 28, case.frames)
        print("  poles %s, 28 frames left out: %d samples, worst %.4f LSB"
              % (label, compared, worst))
        expect(worst <= LINE_TOLERANCE, "line filter beyond bound")

    # ------------------------------------------------------------------
    # Finer u and guard bits
    # ------------------------------------------------------------------
    if args.widths:
        print("Random segments, poles 0.5 0.5, s = 1024, other widths")
        taps = taps_of(0.5, 0.5)
        for w in (Widths(20, 32, 12), Widths(22, 32, 12), Widths(20, 32, 14),
                  Widths(22, 32, 14), Widths(24, 34, 16)):
            before, code, value = segment_run(rng, args.samples, 1024,
                                              taps, w)
            line(str(w), shares(before, code, value))

    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
