/* ============================================================================
 * bcy_model_cam.c : camera correction model and camera stream
 * ============================================================================
 */

#include "bcy_model.h"
#include "bcy_model_cam.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

typedef __int128 i128;

/* ============================================================================
 * Formats and registers
 * ============================================================================
 */

#define REG_CAM_GAIN       0x0100
#define REG_CAM_ERR_MAX    0x0104
#define REG_CAM_TRIM_MAX   0x0108
#define REG_CAM_TRIM_STEP  0x010c
#define REG_CAM_COUNT      0x0110
#define REG_CAM_TRIM       0x0140
#define REG_CAM_TARGET_SET 0x01c0

#define GAIN_ONE           0x8000
#define TRIM_MAX_LIMIT     0x80000000u
#define LIMIT_SHIFT        20
#define COUNT_MAX          65535
#define RESULT_ENTRIES     4
#define FIFO_DEPTH         8

/* Ready is assumed back this long after a camera-side reset ends. The
 * specification leaves the recovery open, so records offered inside it are
 * counted as ambiguous. */
#define RECOVER_CAM        8
#define RECOVER_CORE       8

enum { WIN_NONE, WIN_WAIT, WIN_OPEN, WIN_TAKEN, WIN_SETTLE };

enum {
  FATE_PROCESSED, FATE_STRAY, FATE_TAKEN, FATE_DROPPED, FATE_WITHDRAWN,
  FATE_CORE_RESET
};

typedef struct {
  int     lane;
  int     shot;
  int     kind;             /* corruption, 0 none */
  int     value;
  int64_t data;
  int64_t offer_fs;
  int64_t accept_fs;
  int64_t tick;             /* processing tick P, -1 when never processed */
  int     fate;
} cam_rec_t;

typedef struct {
  int     lane;
  double  noise;
} shot_lane_t;

typedef struct {
  int     shot;
  int     lane;
  int     kind;
  int     value;
} corrupt_t;

typedef struct {
  int     lane;
  int64_t x_lo;
  int64_t x_hi;
  double  s;
} stray_t;

typedef struct {
  int64_t assert_fs;
  int64_t release_fs;
} cam_reset_t;

typedef struct {
  int64_t window;
  int     state;
  int64_t tick;             /* posted */
} cam_entry_t;

typedef struct {
  int     state;
  int64_t number;
  int64_t accept;
  int64_t open;             /* S_o */
  int64_t end;              /* S_e */
  int     rec;              /* record taken, -1 none */
  int     code;             /* APPLIED or CLAMPED after the play */
} cam_win_t;

typedef struct {
  int64_t trim;
  int64_t target;
  int     write_valid;
  int64_t write_tick;
  int64_t write_value;
  int64_t win_num;
  int     win_issued;
  int64_t free_tick;        /* first tick a new window can be accepted */
  cam_win_t win;
  cam_entry_t entry[RESULT_ENTRIES];
  int     correcting;
  int64_t last_step;
  int64_t stray_fault;      /* tick of the last CAM_STRAY request */
} cam_lane_t;

typedef struct {
  int64_t made;
  int     lane;
  int64_t window;
  int     code;
} outcome_t;

typedef struct {
  int64_t tick;
  int     lane;
  int64_t trim;
  int64_t target;
} trim_change_t;

typedef struct {
  int64_t tick;             /* counts from this tick */
  int     stray;
  int     dropped;
} count_evt_t;

typedef struct {
  int         active;
  cam_host_t  host;
  int64_t     clock_fs;
  int64_t     period_fs;
  int64_t     phase_fs;
  int         trigger;
  int64_t     latency;
  shot_lane_t *shots[4096];
  int         shot_n[4096];
  corrupt_t   *corrupt;
  int         n_corrupt;
  stray_t     *strays;
  int         n_strays;
  cam_reset_t resets[64];
  int         n_resets;

  cam_rec_t  *recs;
  int         n_recs;
  int         cap_recs;
  int         next_proc;    /* first record not processed yet */
  int         edges_seen;   /* model TTL edges looked at */
  int         shots_fired;
  int64_t     last_accept_fs;
  int64_t     last_tick;

  uint32_t    gain_sh, gain;
  uint32_t    err_sh, err;
  uint32_t    tmax_sh, tmax;
  uint32_t    tstep_sh, tstep;

  cam_lane_t  lane[CAM_LANES];
  int64_t     abort_from;   /* first tick of an abort, -1 outside */
  int64_t     abort_lo[256];/* earlier aborts, first tick to clear */
  int64_t     abort_hi[256];
  int         n_aborts;
  int64_t     split_frame;  /* sample point of the last trim passed on */
  int64_t    *hist;         /* T and T* per frame and lane */
  int64_t     frames;

  outcome_t  *outs;
  int         n_outs;
  int         cap_outs;
  int64_t     post_free;    /* next free posting tick */

  trim_change_t *changes;
  int         n_changes;
  int         cap_changes;
  count_evt_t *counts;
  int         n_counts;
  int         cap_counts;
  int         ambiguous;
} cam_t;

static cam_t *C;

static void *grow(void *p, int *cap, int n, size_t size)
{
  if (n < *cap) {
    return p;
  }
  *cap = *cap ? *cap * 2 : 64;
  return realloc(p, (size_t)*cap * size);
}

static int64_t limit_pos(uint32_t v) { return (int64_t)v << LIMIT_SHIFT; }

static int64_t clamp_trim(int64_t v, int64_t limit)
{
  return v > limit ? limit : v < -limit ? -limit : v;
}

static int64_t abs64(int64_t v) { return v < 0 ? -v : v; }

/* ============================================================================
 * Arithmetic
 * ============================================================================
 */

/* Camera record arithmetic of a found record. Returns 0 for REJECTED and
 * otherwise writes T* and returns APPLIED or CLAMPED. */
int bcy_model_cam_calc(int64_t m, int64_t x, int64_t trim, int gain,
                       int64_t err_max, int64_t trim_max, int64_t *target)
{
  i128 m_pos = (i128)(((int64_t)((uint64_t)m << 16)) >> 16) << 16;
  i128 e = m_pos - (i128)x;
  i128 prod;
  i128 p;
  i128 t;
  if ((e < 0 ? -e : e) > (i128)err_max) {
    return 0;
  }
  prod = (i128)gain * e;
  p = prod >= 0 ? prod >> 15 : -((-prod + 32767) >> 15);
  t = (i128)trim - p;
  if (t > (i128)trim_max) {
    *target = trim_max;
    return CAM_CLAMPED;
  }
  if (t < -(i128)trim_max) {
    *target = -trim_max;
    return CAM_CLAMPED;
  }
  *target = (int64_t)t;
  return CAM_APPLIED;
}

/* One step of T toward T* */
int64_t bcy_model_cam_step(int64_t trim, int64_t target, int64_t step)
{
  if (abs64(target - trim) <= step) {
    return target;
  }
  return target > trim ? trim + step : trim - step;
}

/* Measured position m (Q16.32) of an ion at y = p * 2^-48 + a + b um,
 * rounded to nearest with ties up. Doubles are split exactly into
 * mantissa and exponent and summed at 2^-100 um, below which nothing of a
 * double under 16 um and above 2^-47 um is lost. */
static i128 dyadic(double v)
{
  int exp2;
  double mant = frexp(v, &exp2);
  int64_t mi = (int64_t)ldexp(mant, 53);
  int sh = exp2 - 53 + 100;
  if (sh >= 0) {
    return (i128)mi << sh;
  }
  if (sh <= -64) {
    return mi < 0 ? -1 : 0;
  }
  return (i128)mi >> -sh;
}

int64_t bcy_model_cam_measure(int64_t pos, double a, double b)
{
  i128 y = ((i128)pos << 52) + dyadic(a) + dyadic(b);
  i128 half = (i128)1 << 67;
  i128 q = (y + half) >> 68;
  int64_t m = (int64_t)q;
  return m & ((1ll << 48) - 1);
}

/* ============================================================================
 * Case file
 * ============================================================================
 */

static int read_camera(const char *dir)
{
  char path[1200];
  char line[512];
  char key[32];
  FILE *fp;
  snprintf(path, sizeof path, "%s/camera.txt", dir);
  fp = fopen(path, "r");
  if (!fp) {
    return 0;
  }
  C->active = 1;
  C->trigger = -1;
  while (fgets(line, sizeof line, fp)) {
    char *hash = strchr(line, '#');
    if (hash) {
      *hash = 0;
    }
    if (sscanf(line, "%31s", key) != 1) {
      continue;
    }
    if (!strcmp(key, "clock")) {
      long long p, ph;
      if (sscanf(line, "%*s %lld %lld", &p, &ph) == 2) {
        C->period_fs = p;
        C->phase_fs = ph;
      }
    } else if (!strcmp(key, "trigger")) {
      sscanf(line, "%*s %d", &C->trigger);
    } else if (!strcmp(key, "latency")) {
      long long v;
      if (sscanf(line, "%*s %lld", &v) == 1) {
        C->latency = v;
      }
    } else if (!strcmp(key, "shot")) {
      int n, lane;
      char nv[64];
      if (sscanf(line, "%*s %d %d %63s", &n, &lane, nv) == 3 && n >= 0 &&
          n < 4096) {
        C->shots[n] = (shot_lane_t *)realloc(
            C->shots[n], (size_t)(C->shot_n[n] + 1) * sizeof(shot_lane_t));
        C->shots[n][C->shot_n[n]].lane = lane & 7;
        C->shots[n][C->shot_n[n]].noise = strtod(nv, NULL);
        C->shot_n[n]++;
      }
    } else if (!strcmp(key, "stray")) {
      int lane;
      char lo[64], hi[64], sv[64];
      if (sscanf(line, "%*s %d %63s %63s %63s", &lane, lo, hi, sv) == 4) {
        stray_t *s;
        C->strays = (stray_t *)realloc(C->strays,
                                       (size_t)(C->n_strays + 1) * sizeof *s);
        s = &C->strays[C->n_strays++];
        s->lane = lane & 7;
        s->x_lo = (int64_t)strtoull(lo, NULL, 16);
        s->x_hi = (int64_t)strtoull(hi, NULL, 16);
        s->s = strtod(sv, NULL);
      }
    } else if (!strcmp(key, "corrupt")) {
      int n, lane, value = 0;
      char kind[32];
      if (sscanf(line, "%*s %d %d %31s %d", &n, &lane, kind, &value) >= 3) {
        corrupt_t *c;
        C->corrupt = (corrupt_t *)realloc(
            C->corrupt, (size_t)(C->n_corrupt + 1) * sizeof *c);
        c = &C->corrupt[C->n_corrupt++];
        c->shot = n;
        c->lane = lane & 7;
        c->value = value;
        c->kind = !strcmp(kind, "lost") ? 1 : !strcmp(kind, "window") ? 2
                : !strcmp(kind, "dup") ? 3 : !strcmp(kind, "drop") ? 4 : 0;
      }
    } else if (!strcmp(key, "cam_reset")) {
      long long a, r;
      if (sscanf(line, "%*s %lld %lld", &a, &r) == 2 && C->n_resets < 64) {
        C->resets[C->n_resets].assert_fs = a;
        C->resets[C->n_resets].release_fs = r;
        C->n_resets++;
      }
    }
  }
  fclose(fp);
  if (C->period_fs <= 0 || C->trigger < 0) {
    fprintf(stderr, "bcy_model: camera.txt needs clock and trigger\n");
    return -1;
  }
  return 0;
}

/* ============================================================================
 * Camera stream
 * ============================================================================
 */

/* First camera edge at or after t */
static int64_t cam_edge(int64_t t)
{
  int64_t k;
  if (t <= C->phase_fs) {
    return C->phase_fs;
  }
  k = (t - C->phase_fs + C->period_fs - 1) / C->period_fs;
  return C->phase_fs + k * C->period_fs;
}

static int64_t reset_assert_edge(const cam_reset_t *r)
{
  return cam_edge(r->assert_fs);
}

static int64_t reset_ready_edge(const cam_reset_t *r)
{
  return cam_edge(cam_edge(r->release_fs) + RECOVER_CAM * C->period_fs +
                  RECOVER_CORE * C->clock_fs);
}

static double stray_offset(int lane, int64_t x)
{
  int i;
  for (i = 0; i < C->n_strays; i++) {
    const stray_t *s = &C->strays[i];
    if (s->lane == lane && x >= s->x_lo && x <= s->x_hi) {
      return s->s;
    }
  }
  return 0.0;
}

static int64_t hist_trim(int64_t frame, int lane)
{
  if (frame < 0 || frame >= C->frames) {
    return 0;
  }
  return C->hist[(frame * CAM_LANES + lane) * 2];
}

/* Places a record on the camera clock and on the core's processing ticks */
static void place(cam_rec_t *r, int64_t ready_fs)
{
  int i;
  int64_t offer = cam_edge(ready_fs);
  int64_t e0;

  if (C->last_accept_fs >= 0 && offer <= C->last_accept_fs) {
    offer = C->last_accept_fs + C->period_fs;
  }
  r->offer_fs = offer;
  r->accept_fs = offer;
  r->tick = -1;
  r->fate = FATE_PROCESSED;

  for (i = 0; i < C->n_resets; i++) {
    const cam_reset_t *c = &C->resets[i];
    int64_t a = reset_assert_edge(c);
    int64_t back = reset_ready_edge(c);
    if (offer >= a && offer < cam_edge(c->release_fs)) {
      r->accept_fs = -1;
      r->fate = FATE_WITHDRAWN;
      return;
    }
    if (offer >= cam_edge(c->release_fs) && offer < back) {
      C->ambiguous++;
    }
  }

  /* FIFO full when eight records wait */
  {
    int waiting = 0;
    for (i = C->n_recs - 1; i >= 0 && i >= C->n_recs - 16; i--) {
      const cam_rec_t *o = &C->recs[i];
      if (o != r && o->tick >= 0 && o->tick * C->clock_fs >= offer) {
        waiting++;
      }
    }
    if (waiting >= FIFO_DEPTH) {
      C->ambiguous++;
    }
  }

  C->last_accept_fs = r->accept_fs;
  e0 = r->accept_fs / C->clock_fs + 1;
  r->tick = e0 + 1;
  if (r->tick <= C->last_tick) {
    r->tick = C->last_tick + 1;
  }
  C->last_tick = r->tick;

  /* a camera-side reset drops what the core has not read */
  for (i = 0; i < C->n_resets; i++) {
    int64_t a = reset_assert_edge(&C->resets[i]);
    int64_t seen = a / C->clock_fs + 2;
    if (r->accept_fs < a && r->tick >= seen) {
      count_evt_t *ce;
      if (r->tick <= seen + 1) {
        C->ambiguous++;
      }
      r->fate = FATE_DROPPED;
      C->counts = (count_evt_t *)grow(C->counts, &C->cap_counts, C->n_counts,
                                      sizeof *ce);
      ce = &C->counts[C->n_counts++];
      ce->tick = seen + 3;
      ce->stray = 0;
      ce->dropped = 1;
      r->tick = -1;
      C->last_tick = seen + 1;
      return;
    }
  }
}

static void add_record(int lane, int shot, int64_t data, int64_t ready_fs,
                       int kind, int value)
{
  cam_rec_t *r;
  C->recs = (cam_rec_t *)grow(C->recs, &C->cap_recs, C->n_recs, sizeof *r);
  r = &C->recs[C->n_recs++];
  memset(r, 0, sizeof *r);
  r->lane = lane;
  r->shot = shot;
  r->data = data;
  r->kind = kind;
  r->value = value;
  place(r, ready_fs);
}

/* Records of every trigger edge before tick limit */
static void fire_shots(int64_t limit)
{
  int n = C->host.ttl_count();
  while (C->edges_seen < n) {
    int ch, level, i;
    int64_t lo, hi, ttl_fs, frame;
    C->host.ttl_edge(C->edges_seen, &ch, &level, &lo, &hi);
    if (lo >= limit) {
      return;
    }
    C->edges_seen++;
    if (ch != C->trigger || !level) {
      continue;
    }
    if (hi != lo) {
      C->ambiguous++;
    }
    ttl_fs = lo * C->clock_fs;
    frame = lo / 16;
    if (C->shots_fired < 4096) {
      int shot = C->shots_fired;
      for (i = 0; i < C->shot_n[shot]; i++) {
        int lane = C->shots[shot][i].lane;
        int64_t x = 0;
        int64_t pos, m, data;
        int window = (int)(C->lane[lane].win_num & 0xff);
        int found = 1;
        int kind = 0, value = 0, k, copies = 1;
        C->host.lane_pos((int)frame, lane, &x);
        pos = x + hist_trim(frame - 1, lane);
        m = bcy_model_cam_measure(pos, stray_offset(lane, x),
                                  C->shots[shot][i].noise);
        for (k = 0; k < C->n_corrupt; k++) {
          const corrupt_t *c = &C->corrupt[k];
          if (c->shot != shot || c->lane != lane) {
            continue;
          }
          kind = c->kind;
          value = c->value;
          if (kind == 1) {
            found = 0;
          } else if (kind == 2) {
            window = value & 0xff;
          } else if (kind == 3) {
            copies = 2;
          } else if (kind == 4) {
            copies = 0;
          }
        }
        data = (int64_t)(((uint64_t)found << 59) | ((uint64_t)lane << 56) |
                         ((uint64_t)window << 48) | (uint64_t)m);
        for (k = 0; k < copies; k++) {
          add_record(lane, shot, data, ttl_fs + C->latency * C->period_fs,
                     kind, value);
        }
      }
    }
    C->shots_fired++;
  }
}

/* ============================================================================
 * Outcomes, faults and counts
 * ============================================================================
 */

static void outcome(int lane, int64_t made, int code)
{
  cam_lane_t *ln = &C->lane[lane];
  outcome_t *o;
  C->outs = (outcome_t *)grow(C->outs, &C->cap_outs, C->n_outs, sizeof *o);
  o = &C->outs[C->n_outs++];
  o->made = made;
  o->lane = lane;
  o->window = ln->win.number;
  o->code = code;
  ln->win.state = WIN_NONE;
  ln->win.rec = -1;
  ln->free_tick = INT64_MAX;
}

static void fault(int code, int lane, int64_t tick)
{
  int64_t f = (tick + 2) / 16;
  C->host.post_fault(code, lane, f, f + 2);
}

static void count_stray(int lane, int64_t tick)
{
  cam_lane_t *ln = &C->lane[lane];
  count_evt_t *ce;
  C->counts = (count_evt_t *)grow(C->counts, &C->cap_counts, C->n_counts,
                                  sizeof *ce);
  ce = &C->counts[C->n_counts++];
  ce->tick = tick + 1;
  ce->stray = 1;
  ce->dropped = 0;

  /* a request while the lane's fault still waits merges into it */
  if (ln->stray_fault >= 0 && tick <= ln->stray_fault + 1) {
    return;
  }
  if (ln->stray_fault >= 0 && tick <= ln->stray_fault + 3) {
    C->ambiguous++;
  }
  ln->stray_fault = tick;
  fault(FLT_CAM_STRAY, lane, tick);
}

/* Posts every outcome made before limit, one a tick, lowest lane first */
static void post_outcomes(int64_t limit)
{
  for (;;) {
    int i, best = -1;
    int64_t earliest = -1;
    for (i = 0; i < C->n_outs; i++) {
      if (earliest < 0 || C->outs[i].made < earliest) {
        earliest = C->outs[i].made;
      }
    }
    if (earliest < 0 || earliest >= limit) {
      break;
    }
    {
      int64_t t = earliest + 1 > C->post_free ? earliest + 1 : C->post_free;
      for (i = 0; i < C->n_outs; i++) {
        if (C->outs[i].made < t &&
            (best < 0 || C->outs[i].lane < C->outs[best].lane)) {
          best = i;
        }
      }
      {
        outcome_t o = C->outs[best];
        cam_lane_t *ln = &C->lane[o.lane];
        cam_entry_t *e = &ln->entry[o.window & 3];
        C->host.post_result(o.lane, o.window, o.code, t, t);
        if (e->window == o.window) {
          e->state = o.code;
          e->tick = t;
        }
        if (ln->win.state == WIN_NONE) {
          ln->free_tick = t + 1;
        }
        C->outs[best] = C->outs[--C->n_outs];
        C->post_free = t + 1;
      }
    }
  }
}

static void log_trim(int lane, int64_t tick)
{
  trim_change_t *c;
  C->changes = (trim_change_t *)grow(C->changes, &C->cap_changes,
                                     C->n_changes, sizeof *c);
  c = &C->changes[C->n_changes++];
  c->tick = tick;
  c->lane = lane;
  c->trim = C->lane[lane].trim;
  c->target = C->lane[lane].target;
}

/* ============================================================================
 * Entry points of the main model
 * ============================================================================
 */

int cam_open(const char *dir, int64_t clock_ps, const cam_host_t *host)
{
  int l;
  cam_close();
  C = (cam_t *)calloc(1, sizeof *C);
  if (!C) {
    return -1;
  }
  C->host = *host;
  C->clock_fs = clock_ps * 1000;
  C->tstep_sh = C->tstep = 1;
  C->abort_from = -1;
  C->split_frame = -1;
  C->last_accept_fs = -1;
  C->last_tick = -1;
  for (l = 0; l < CAM_LANES; l++) {
    C->lane[l].win.rec = -1;
    C->lane[l].stray_fault = -1;
    C->lane[l].free_tick = 0;
  }
  return read_camera(dir);
}

void cam_close(void)
{
  int i;
  if (!C) {
    return;
  }
  for (i = 0; i < 4096; i++) {
    free(C->shots[i]);
  }
  free(C->corrupt);
  free(C->strays);
  free(C->recs);
  free(C->hist);
  free(C->outs);
  free(C->changes);
  free(C->counts);
  free(C);
  C = NULL;
}

int cam_active(void) { return C && C->active; }
int cam_ambiguous(void) { return C ? C->ambiguous : 0; }

void cam_frames(int64_t frames)
{
  C->frames = frames;
  C->hist = (int64_t *)calloc((size_t)(frames * CAM_LANES * 2),
                              sizeof(int64_t));
}

int cam_reg_write(int addr, uint32_t v, int64_t tick)
{
  if (!C) {
    return 0;
  }
  switch (addr) {
    case REG_CAM_GAIN:
      C->gain_sh = (v & 0xffff) > GAIN_ONE ? GAIN_ONE : (v & 0xffff);
      return 1;
    case REG_CAM_ERR_MAX:
      C->err_sh = v;
      return 1;
    case REG_CAM_TRIM_MAX:
      C->tmax_sh = v > TRIM_MAX_LIMIT ? TRIM_MAX_LIMIT : v;
      return 1;
    case REG_CAM_TRIM_STEP:
      C->tstep_sh = v ? v : 1;
      return 1;
    default:
      break;
  }
  if (addr >= REG_CAM_TARGET_SET && addr < REG_CAM_TARGET_SET + 4 * CAM_LANES) {
    cam_lane_t *ln = &C->lane[(addr - REG_CAM_TARGET_SET) / 4];
    ln->write_valid = 1;
    ln->write_tick = tick;
    ln->write_value = (int64_t)(int32_t)v * ((int64_t)1 << LIMIT_SHIFT);
    return 1;
  }
  return addr == REG_CAM_COUNT ||
         (addr >= REG_CAM_TRIM && addr < REG_CAM_TRIM + 16 * CAM_LANES);
}

int cam_target_write(int addr)
{
  return addr >= REG_CAM_TARGET_SET && addr < REG_CAM_TARGET_SET + 4 * CAM_LANES;
}

int cam_reg_read(int addr, int64_t tick, uint32_t *value)
{
  int i;
  if (!C) {
    return 0;
  }
  if (addr == REG_CAM_COUNT) {
    int stray = 0, dropped = 0;
    for (i = 0; i < C->n_counts; i++) {
      if (C->counts[i].tick <= tick) {
        stray += C->counts[i].stray;
        dropped += C->counts[i].dropped;
      }
    }
    stray = stray > COUNT_MAX ? COUNT_MAX : stray;
    dropped = dropped > COUNT_MAX ? COUNT_MAX : dropped;
    *value = (uint32_t)stray | (uint32_t)dropped << 16;
    return 1;
  }
  if (addr >= REG_CAM_TRIM && addr < REG_CAM_TRIM + 16 * CAM_LANES) {
    int lane = (addr - REG_CAM_TRIM) / 16;
    int off = (addr - REG_CAM_TRIM) % 16;
    int64_t trim = 0, target = 0, v;
    for (i = 0; i < C->n_changes; i++) {
      if (C->changes[i].lane == lane && C->changes[i].tick <= tick) {
        trim = C->changes[i].trim;
        target = C->changes[i].target;
      }
    }
    v = off < 8 ? trim : target;
    *value = (off & 4) ? (uint32_t)((uint64_t)v >> 32) : (uint32_t)v;
    return 1;
  }
  return 0;
}

void cam_commit(void)
{
  if (!C) {
    return;
  }
  C->gain = C->gain_sh;
  C->err = C->err_sh;
  C->tmax = C->tmax_sh;
  C->tstep = C->tstep_sh;
}

void cam_run(void)
{
  int l;
  if (!C) {
    return;
  }
  for (l = 0; l < CAM_LANES; l++) {
    C->lane[l].win_issued = 0;
  }
}

int64_t cam_window_free(int lane)
{
  cam_lane_t *ln = &C->lane[lane & 7];
  return ln->win.state != WIN_NONE ? INT64_MAX : ln->free_tick;
}

/* Window accepted by bcy_cam in tick */
void cam_window(int lane, int length, int64_t tick)
{
  cam_lane_t *ln = &C->lane[lane & 7];
  cam_entry_t *e;
  ln->win_num++;
  if (ln->win_issued < RESULT_ENTRIES) {
    ln->win_issued++;
  }
  e = &ln->entry[ln->win_num & 3];
  e->window = ln->win_num;
  e->state = 1;
  e->tick = 0;
  ln->win.number = ln->win_num;
  ln->win.accept = tick;
  ln->win.open = (tick / 16 + 1) * 16;
  ln->win.end = ln->win.open + 16 * (length > 0 ? length : 1);
  ln->win.rec = -1;
  ln->win.state = WIN_WAIT;
  if (C->abort_from >= 0 && tick >= C->abort_from) {
    outcome(lane & 7, tick, CAM_ABORTED);
  }
}

int cam_named_result(int lane, int back, int64_t at, int *result,
                     int64_t *lo, int64_t *hi)
{
  cam_lane_t *ln = &C->lane[lane & 7];
  int64_t window = ln->win_num - back;
  cam_entry_t *e = &ln->entry[window & 3];
  if (back >= RESULT_ENTRIES || back >= ln->win_issued) {
    return -1;
  }
  if (e->window != window) {
    return -1;
  }
  if (e->state < 2 || e->tick > at) {
    return 0;
  }
  *result = e->state;
  *lo = e->tick;
  *hi = e->tick;
  return 1;
}

static int in_abort(int64_t tick)
{
  int i;
  if (C->abort_from >= 0 && tick >= C->abort_from) {
    return 1;
  }
  for (i = 0; i < C->n_aborts; i++) {
    if (tick >= C->abort_lo[i] && tick < C->abort_hi[i]) {
      return 1;
    }
  }
  return 0;
}

static int64_t gain_calc(int lane, const cam_rec_t *r, int64_t x,
                         int64_t *target)
{
  int64_t m = r->data & ((1ll << 48) - 1);
  return bcy_model_cam_calc(m, x, C->lane[lane].trim, (int)C->gain,
                            limit_pos(C->err), limit_pos(C->tmax), target);
}

/* Records processed up to tick limit */
static void take_records(int64_t limit)
{
  if (C->active) {
    fire_shots(limit);
  }
  while (C->next_proc < C->n_recs) {
    cam_rec_t *r = &C->recs[C->next_proc];
    cam_lane_t *ln;
    int window;
    if (r->tick < 0) {
      C->next_proc++;
      continue;
    }
    if (r->tick > limit) {
      break;
    }
    C->next_proc++;
    ln = &C->lane[r->lane];
    window = (int)((r->data >> 48) & 0xff);
    if (in_abort(r->tick) ||
        ln->win.state != WIN_OPEN || ln->win.rec >= 0 ||
        window != (int)(ln->win.number & 0xff) ||
        r->tick < ln->win.open + 1 || r->tick > ln->win.end) {
      r->fate = FATE_STRAY;
      count_stray(r->lane, r->tick);
      continue;
    }
    r->fate = FATE_TAKEN;
    ln->win.rec = C->next_proc - 1;
    ln->win.state = WIN_TAKEN;
  }
}

/* Sample point 16F, after the main model's starts, releases and staging */
void cam_sample(int64_t frame, const cam_lane_status_t *st, int aborted)
{
  int64_t s = 16 * frame;
  int l;

  if (!C) {
    return;
  }
  take_records(s);

  if (aborted) {
    for (l = 0; l < CAM_LANES; l++) {
      C->hist[(frame * CAM_LANES + l) * 2] = C->lane[l].trim;
      C->hist[(frame * CAM_LANES + l) * 2 + 1] = C->lane[l].target;
    }
    post_outcomes(s + 16);
    return;
  }

  for (l = 0; l < CAM_LANES; l++) {
    cam_lane_t *ln = &C->lane[l];
    int64_t old_target = ln->target;
    int changed = 0;

    /* trim steps and play starts */
    int was_correcting = ln->correcting;
    if (ln->correcting) {
      if (ln->trim != ln->target) {
        ln->trim = bcy_model_cam_step(ln->trim, ln->target,
                                      limit_pos(C->tstep));
        ln->last_step = s;
        changed = 1;
      }
    } else if (st[l].correctable && !st[l].leave &&
               ln->trim != ln->target) {
      /* Whether a record decided here sees the play that starts here is
         open, so it is decided against the status from before. */
      if (ln->win.state == WIN_TAKEN) {
        C->ambiguous++;
      }
      ln->correcting = 1;
      ln->trim = bcy_model_cam_step(ln->trim, ln->target,
                                    limit_pos(C->tstep));
      ln->last_step = s;
      changed = 1;
    }

    /* software target */
    if (ln->write_valid && ln->write_tick < s) {
      ln->write_valid = 0;
      ln->target = clamp_trim(ln->write_value, limit_pos(C->tmax));
      changed |= ln->target != old_target;
    }

    if (st[l].idle && (ln->trim || ln->target)) {
      ln->trim = 0;
      ln->target = 0;
      changed = 1;
    }
    if (changed) {
      log_trim(l, s + 1);
    }

    /* window endings */
    switch (ln->win.state) {
      case WIN_WAIT:
      case WIN_OPEN:
      case WIN_SETTLE:
        if (st[l].leave) {
          outcome(l, s + 1 + l, CAM_REFUSED);
          fault(FLT_CAM_REFUSED, l, s + 1 + l);
        } else if (ln->win.state == WIN_WAIT && ln->win.open == s) {
          ln->win.state = WIN_OPEN;
        } else if (ln->win.state == WIN_OPEN && ln->win.end == s) {
          outcome(l, s + 1 + l, CAM_TIMEOUT);
          fault(FLT_CAM_TIMEOUT, l, s + 1 + l);
        }
        break;
      case WIN_TAKEN: {
        cam_rec_t *r = &C->recs[ln->win.rec];
        int64_t target = 0;
        int code;
        if (!st[l].correctable || st[l].leave || was_correcting) {
          outcome(l, s + 2 + l, CAM_REFUSED);
          fault(FLT_CAM_REFUSED, l, s + 2 + l);
          break;
        }
        if (!((r->data >> 59) & 1) ||
            !(code = (int)gain_calc(l, r, st[l].x, &target))) {
          outcome(l, s + 2 + l, CAM_REJECTED);
          fault(FLT_CAM_REJECTED, l, s + 2 + l);
          break;
        }
        ln->target = target;
        log_trim(l, s + 6 + l);
        if (target == ln->trim) {
          outcome(l, s + 5 + l, code);
        } else {
          ln->win.state = WIN_SETTLE;
          ln->win.code = code;
        }
        break;
      }
      default:
        break;
    }
  }

  for (l = 0; l < CAM_LANES; l++) {
    C->hist[(frame * CAM_LANES + l) * 2] = C->lane[l].trim;
    C->hist[(frame * CAM_LANES + l) * 2 + 1] = C->lane[l].target;
  }
  post_outcomes(s + 16);
}

/* Play ends at sample point 16F, ahead of its swaps. Returns a lane mask. */
int cam_settle(int64_t frame)
{
  int64_t s = 16 * frame;
  int ended = 0;
  int l;
  if (!C) {
    return 0;
  }
  for (l = 0; l < CAM_LANES; l++) {
    cam_lane_t *ln = &C->lane[l];
    if (ln->correcting && ln->trim == ln->target && s >= ln->last_step + 48) {
      ln->correcting = 0;
      ended |= 1 << l;
      if (ln->win.state == WIN_SETTLE) {
        outcome(l, s + 1 + l, ln->win.code);
      }
    }
  }
  return ended;
}

/* An abort that takes effect at sample point 16F */
void cam_abort(int64_t frame)
{
  int l;
  if (!C) {
    return;
  }
  take_records(16 * frame);
  C->abort_from = 16 * frame + 1;
  for (l = 0; l < CAM_LANES; l++) {
    cam_lane_t *ln = &C->lane[l];
    if (ln->win.state != WIN_NONE) {
      outcome(l, 16 * frame + 1, CAM_ABORTED);
    }
    ln->write_valid = 0;
    ln->correcting = 0;
  }
}

/* Release or the clear of an abort, both zero from tick + 1 */
void cam_clear(int lane, int64_t tick)
{
  cam_lane_t *ln;
  if (!C) {
    return;
  }
  if (lane < 0) {
    int l;
    if (C->abort_from >= 0 && C->n_aborts < 256) {
      C->abort_lo[C->n_aborts] = C->abort_from;
      C->abort_hi[C->n_aborts++] = tick + 1;
    }
    C->abort_from = -1;
    for (l = 0; l < CAM_LANES; l++) {
      cam_clear(l, tick);
    }
    return;
  }
  ln = &C->lane[lane];
  ln->correcting = 0;
  ln->write_valid = 0;
  if (ln->trim || ln->target) {
    ln->trim = 0;
    ln->target = 0;
    log_trim(lane, tick + 1);
  }
}

/* Split boundary at sample point 16F. Only the lowest splitting lane of a
 * sample point passes its trim on. */
void cam_split(int from, int to, int64_t frame)
{
  if (!C || frame == C->split_frame) {
    return;
  }
  C->split_frame = frame;
  C->lane[to].trim = C->lane[from].trim;
  C->lane[to].target = C->lane[from].trim;
  log_trim(to, 16 * frame + 1);
}

/* A correctable lane at sample point 16F would start a play or decide a
 * record there */
int cam_would_correct(int lane, int64_t frame)
{
  cam_lane_t *ln;
  if (!C) {
    return 0;
  }
  take_records(16 * frame);
  ln = &C->lane[lane];
  return !ln->correcting &&
         (ln->trim != ln->target || ln->win.state == WIN_TAKEN);
}

int cam_correcting(int lane, int64_t frame)
{
  (void)frame;
  return C && C->lane[lane].correcting;
}

/* Tick from which the lane takes commands again */
int64_t cam_busy_until(int lane)
{
  cam_lane_t *ln;
  if (!C || !C->lane[lane].correcting) {
    return 0;
  }
  ln = &C->lane[lane];
  return ln->trim == ln->target ? ln->last_step + 48 + 1 : INT64_MAX;
}

/* The locator takes T in phase 3 of the frame before the one it locates
 * for, so frame F is evaluated at the T held after sample point 16(F - 1). */
int64_t cam_trim_located(int lane, int64_t frame)
{
  return C ? hist_trim(frame - 1, lane) : 0;
}

/* ============================================================================
 * DPI-C
 * ============================================================================
 */

int bcy_model_cam_active(void) { return cam_active(); }

int bcy_model_cam_clock(int64_t *period_fs, int64_t *phase_fs)
{
  if (!cam_active()) {
    return -1;
  }
  *period_fs = C->period_fs;
  *phase_fs = C->phase_fs;
  return 0;
}

int bcy_model_cam_record_count(void) { return C ? C->n_recs : 0; }

int bcy_model_cam_record(int index, int64_t *data, int64_t *offer_fs,
                         int64_t *accept_fs, int64_t *tick)
{
  const cam_rec_t *r;
  if (!C || index < 0 || index >= C->n_recs) {
    return -1;
  }
  r = &C->recs[index];
  *data = r->data;
  *offer_fs = r->offer_fs;
  *accept_fs = r->accept_fs;
  *tick = r->tick;
  return 0;
}

int bcy_model_cam_record_info(int index, int *lane, int *shot, int *fate)
{
  const cam_rec_t *r;
  if (!C || index < 0 || index >= C->n_recs) {
    return -1;
  }
  r = &C->recs[index];
  *lane = r->lane;
  *shot = r->shot;
  *fate = r->fate;
  return 0;
}

int bcy_model_cam_reset_count(void) { return C ? C->n_resets : 0; }

int bcy_model_cam_reset(int index, int64_t *assert_fs, int64_t *release_fs)
{
  if (!C || index < 0 || index >= C->n_resets) {
    return -1;
  }
  *assert_fs = C->resets[index].assert_fs;
  *release_fs = C->resets[index].release_fs;
  return 0;
}

int bcy_model_cam_trim(int lane, int frame, int64_t *trim, int64_t *target)
{
  if (!C || lane < 0 || lane >= CAM_LANES || frame < 0 || frame >= C->frames ||
      !C->hist) {
    return -1;
  }
  *trim = C->hist[((int64_t)frame * CAM_LANES + lane) * 2];
  *target = C->hist[((int64_t)frame * CAM_LANES + lane) * 2 + 1];
  return 0;
}

int bcy_model_cam_count(void)
{
  uint32_t v = 0;
  if (!C) {
    return 0;
  }
  cam_reg_read(REG_CAM_COUNT, INT64_MAX, &v);
  return (int)v;
}
