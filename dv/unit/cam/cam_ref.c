/* ============================================================================
 * cam_ref.c : camera record arithmetic for the bcy_cam unit test
 * ============================================================================
 */

#include <stdint.h>
#include <stdio.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
int tb_cam_decide(int correctable, int64_t rec, int64_t x, int gain, int64_t err_max,
                  int64_t trim_max, int64_t trim, int64_t *target);
int64_t tb_cam_step(int64_t trim, int64_t target, int64_t step);
int64_t tb_cam_clamp(int64_t value, int64_t trim_max);
int tb_cam_self_check(void);
#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * Record and outcomes
 * ----------------------------------------------------------------------------
 */

/* Outcome codes of the reference, mapped to the package's by the testbench */
#define REF_APPLIED      0
#define REF_CLAMPED      1
#define REF_REJECT_FOUND 2
#define REF_REJECT_ERROR 3
#define REF_REFUSED      4

#define M_BITS     48
#define M_SHIFT    16
#define FOUND_BIT  59
#define GAIN_FRAC  15

typedef __int128 wide_t;

/* Measured position of a record in the position format. The 48-bit field
 * is sign-extended first, so the shift cannot overflow. */
static int64_t record_pos(int64_t rec)
{
  int64_t m = (int64_t)((uint64_t)rec << (64 - M_BITS)) >> (64 - M_BITS);
  return (int64_t)((uint64_t)m << M_SHIFT);
}

static int record_found(int64_t rec)
{
  return (int)(((uint64_t)rec >> FOUND_BIT) & 1);
}

/* floor(a / 2^n) of a wide value */
static wide_t floor_shift(wide_t a, int n)
{
  wide_t unit = (wide_t)1 << n;
  wide_t q = a / unit;
  if (a % unit != 0 && a < 0) {
    q -= 1;
  }
  return q;
}

/* ----------------------------------------------------------------------------
 * Decision, trim step and software target
 * ----------------------------------------------------------------------------
 */

/* Outcome of a record matching an open window. target returns T* for
 * APPLIED and CLAMPED and T otherwise. */
int tb_cam_decide(int correctable, int64_t rec, int64_t x, int gain, int64_t err_max,
                  int64_t trim_max, int64_t trim, int64_t *target)
{
  wide_t e;
  wide_t e_abs;
  wide_t p;
  wide_t t;

  *target = trim;
  if (!correctable) {
    return REF_REFUSED;
  }
  if (!record_found(rec)) {
    return REF_REJECT_FOUND;
  }

  e = (wide_t)record_pos(rec) - (wide_t)x;
  e_abs = e < 0 ? -e : e;
  if (e_abs > (wide_t)err_max) {
    return REF_REJECT_ERROR;
  }

  p = floor_shift((wide_t)(gain & 0xffff) * e, GAIN_FRAC);
  t = (wide_t)trim - p;
  if (t > (wide_t)trim_max) {
    *target = trim_max;
    return REF_CLAMPED;
  }
  if (t < -(wide_t)trim_max) {
    *target = -trim_max;
    return REF_CLAMPED;
  }
  *target = (int64_t)t;
  return REF_APPLIED;
}

/* T after one correction-play frame */
int64_t tb_cam_step(int64_t trim, int64_t target, int64_t step)
{
  wide_t distance = (wide_t)target - (wide_t)trim;
  if (distance <= (wide_t)step && distance >= -(wide_t)step) {
    return target;
  }
  return distance > 0 ? trim + step : trim - step;
}

int64_t tb_cam_clamp(int64_t value, int64_t trim_max)
{
  if (value > trim_max) {
    return trim_max;
  }
  if (value < -trim_max) {
    return -trim_max;
  }
  return value;
}

/* ----------------------------------------------------------------------------
 * Second implementation for the self-check
 * ----------------------------------------------------------------------------
 */

/* The same rule in 64-bit pieces with no wide type: e as a borrow and a low
 * word, the product as two 16 x 32 halves of the magnitude. Valid for the
 * register range of ERR_MAX (below 2^52), which keeps every piece small. */
static int piecewise_decide(int correctable, int64_t rec, int64_t x, int gain,
                            int64_t err_max, int64_t trim_max, int64_t trim,
                            int64_t *target)
{
  uint64_t mp = (uint64_t)record_pos(rec);
  uint64_t ux = (uint64_t)x;
  uint64_t low = mp - ux;
  int high = ((int64_t)mp < 0 ? -1 : 0) - (x < 0 ? -1 : 0) - (mp < ux ? 1 : 0);
  int negative;
  uint64_t magnitude;
  uint64_t k = (uint64_t)(gain & 0xffff);
  uint64_t upper;
  uint64_t lower;
  uint64_t quotient;
  int inexact;
  int64_t p;
  int64_t t;

  *target = trim;
  if (!correctable) {
    return REF_REFUSED;
  }
  if (!record_found(rec)) {
    return REF_REJECT_FOUND;
  }

  /* high is 0 or -1 for a 65-bit difference */
  if (high == 0) {
    negative = 0;
    magnitude = low;
    if ((int64_t)low < 0) {
      return REF_REJECT_ERROR;
    }
  } else {
    negative = 1;
    if (low == 0) {
      return REF_REJECT_ERROR;
    }
    magnitude = (uint64_t)0 - low;
    if ((int64_t)magnitude < 0) {
      return REF_REJECT_ERROR;
    }
  }
  if (magnitude > (uint64_t)err_max) {
    return REF_REJECT_ERROR;
  }

  upper = k * (magnitude >> 32);
  lower = k * (magnitude & 0xffffffffu);
  quotient = (upper << (32 - GAIN_FRAC)) + (lower >> GAIN_FRAC);
  inexact = (lower & ((1u << GAIN_FRAC) - 1)) != 0;
  p = negative ? -(int64_t)quotient - inexact : (int64_t)quotient;

  t = trim - p;
  if (t > trim_max) {
    *target = trim_max;
    return REF_CLAMPED;
  }
  if (t < -trim_max) {
    *target = -trim_max;
    return REF_CLAMPED;
  }
  *target = t;
  return REF_APPLIED;
}

/* ----------------------------------------------------------------------------
 * Self-check
 * ----------------------------------------------------------------------------
 */

#define UM        ((int64_t)1 << 48)
#define REG_SHIFT 20
#define TRIM_SAT  ((int64_t)0x80000000 << REG_SHIFT)
#define ERR_TOP   ((int64_t)0xffffffff << REG_SHIFT)
#define M_TOP     (((int64_t)1 << 47) - 1)
#define M_LOW     (-((int64_t)1 << 47))
#define POS_TOP   INT64_MAX
#define POS_LOW   INT64_MIN
#define FOUND     ((int64_t)1 << FOUND_BIT)

/* Record with found set from a signed Q16.32 value */
#define REC(m)    (FOUND | (int64_t)((uint64_t)(m) & 0xffffffffffffu))

typedef struct {
  const char *name;
  int         correctable;
  int64_t     rec;
  int64_t     x;
  int         gain;
  int64_t     err_max;
  int64_t     trim_max;
  int64_t     trim;
  int         outcome;
  int64_t     target;
} decide_case_t;

static const decide_case_t decide_cases[] = {
  /* gain */
  {"K 1.0 takes e",              1, REC(1),  0,       0x8000, UM, TRIM_SAT, 0,  REF_APPLIED, -65536},
  {"K 0 keeps T",                1, REC(-7), 12345,   0,      UM, TRIM_SAT, 99, REF_APPLIED, 99},
  {"K 1 ulp, e -1",              1, REC(0),  1,       1,      UM, TRIM_SAT, 0,  REF_APPLIED, 1},
  {"K 1 ulp, e +1",              1, REC(0),  -1,      1,      UM, TRIM_SAT, 0,  REF_APPLIED, 0},
  {"K 1 ulp, e 2^15",            1, REC(0),  -32768,  1,      UM, TRIM_SAT, 0,  REF_APPLIED, -1},
  {"K 1 ulp, e -2^15-1",         1, REC(0),  32769,   1,      UM, TRIM_SAT, 0,  REF_APPLIED, 2},
  {"K 7fff, e 2^15",             1, REC(0),  -32768,  0x7fff, UM, TRIM_SAT, 0,  REF_APPLIED, -32767},
  {"K 7fff, e -1",               1, REC(0),  1,       0x7fff, UM, TRIM_SAT, 0,  REF_APPLIED, 1},
  {"K 7fff, e -2^15",            1, REC(0),  32768,   0x7fff, UM, TRIM_SAT, 0,  REF_APPLIED, 32767},
  {"K 7fff, e +1",               1, REC(0),  -1,      0x7fff, UM, TRIM_SAT, 5,  REF_APPLIED, 5},
  {"K 8000, e -1",               1, REC(0),  1,       0x8000, UM, TRIM_SAT, 5,  REF_APPLIED, 6},

  /* m and x at their ends, where a 64-bit difference would wrap to a small e */
  {"m top, x lowest",            1, REC(M_TOP), POS_LOW, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_REJECT_ERROR, 0},
  {"m lowest, x top",            1, REC(M_LOW), POS_TOP, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_REJECT_ERROR, 0},
  {"m lowest, x lowest",         1, REC(M_LOW), POS_LOW, 0x8000, ERR_TOP, TRIM_SAT, 3, REF_APPLIED, 3},
  {"m top, x on it",             1, REC(M_TOP), POS_TOP - 65535, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_APPLIED, 0},
  {"m top, x one below top",     1, REC(M_TOP), POS_TOP - 65536, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_APPLIED, -1},
  {"m lowest, x at err below",   1, REC(M_LOW), POS_LOW + ERR_TOP, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_CLAMPED, TRIM_SAT},
  {"m lowest, x past err",       1, REC(M_LOW), POS_LOW + ERR_TOP + 1, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_REJECT_ERROR, 0},
  {"m top, x at -err",           1, REC(M_TOP), POS_TOP - 65535 - ERR_TOP, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_CLAMPED, -TRIM_SAT},

  /* ERR_MAX bound */
  {"e at +ERR_MAX",              1, REC(0), -ERR_TOP,     0x8000, ERR_TOP, TRIM_SAT, 0, REF_CLAMPED, -TRIM_SAT},
  {"e one past +ERR_MAX",        1, REC(0), -ERR_TOP - 1, 0x8000, ERR_TOP, TRIM_SAT, 0, REF_REJECT_ERROR, 0},
  {"e at -ERR_MAX",              1, REC(0), ERR_TOP,      0x8000, ERR_TOP, TRIM_SAT, 0, REF_CLAMPED, TRIM_SAT},
  {"e one past -ERR_MAX",        1, REC(0), ERR_TOP + 1,  0x8000, ERR_TOP, TRIM_SAT, 0, REF_REJECT_ERROR, 0},
  {"e at small ERR_MAX",         1, REC(2), 131072 - 3 * UM / 8, 0x4000, 3 * UM / 8, TRIM_SAT, 0, REF_APPLIED, -3 * UM / 16},
  {"ERR_MAX 0, e 0",             1, REC(5), 5 * 65536,     0x8000, 0, TRIM_SAT, 7, REF_APPLIED, 7},
  {"ERR_MAX 0, e +1",            1, REC(5), 5 * 65536 - 1, 0x8000, 0, TRIM_SAT, 7, REF_REJECT_ERROR, 7},
  {"ERR_MAX 0, e -1",            1, REC(5), 5 * 65536 + 1, 0x8000, 0, TRIM_SAT, 7, REF_REJECT_ERROR, 7},

  /* TRIM_MAX bound */
  {"t at +TRIM_MAX",             1, REC(0), 0,  0x8000, UM, TRIM_SAT, TRIM_SAT,  REF_APPLIED, TRIM_SAT},
  {"t one past +TRIM_MAX",       1, REC(0), 1,  0x8000, UM, TRIM_SAT, TRIM_SAT,  REF_CLAMPED, TRIM_SAT},
  {"t at -TRIM_MAX",             1, REC(0), 0,  0x8000, UM, TRIM_SAT, -TRIM_SAT, REF_APPLIED, -TRIM_SAT},
  {"t one past -TRIM_MAX",       1, REC(0), -1, 0x8000, UM, TRIM_SAT, -TRIM_SAT, REF_CLAMPED, -TRIM_SAT},
  {"from -TRIM_MAX to +",        1, REC(0), 2 * UM, 0x8000, 4 * UM, UM, -UM, REF_APPLIED, UM},
  {"from -TRIM_MAX past +",      1, REC(0), 2 * UM + 1, 0x8000, 4 * UM, UM, -UM, REF_CLAMPED, UM},
  {"TRIM_MAX 0",                 1, REC(0), 1,  0x8000, UM, 0, 0, REF_CLAMPED, 0},
  {"TRIM_MAX 0, e 0",            1, REC(0), 0,  0x8000, UM, 0, 0, REF_APPLIED, 0},

  /* precedence */
  {"refused before found",       0, 0,         POS_LOW, 0x8000, UM, TRIM_SAT, 9, REF_REFUSED, 9},
  {"refused before ERR_MAX",     0, REC(M_TOP), POS_LOW, 0x8000, UM, TRIM_SAT, 9, REF_REFUSED, 9},
  {"found before ERR_MAX",       1, M_TOP,      POS_LOW, 0x8000, UM, TRIM_SAT, 9, REF_REJECT_FOUND, 9},
  {"found clear, e 0",           1, 0,          0,       0x8000, UM, TRIM_SAT, 9, REF_REJECT_FOUND, 9},
  {"reserved bits ignored",      1, REC(1) | (int64_t)((uint64_t)0xf << 60), 65536, 0x8000, UM, TRIM_SAT, 4, REF_APPLIED, 4},
};

typedef struct {
  int64_t trim;
  int64_t target;
  int64_t step;
  int64_t next;
} step_case_t;

static const step_case_t step_cases[] = {
  {0,         100,       0,               0},
  {0,         100,       99,              99},
  {0,         100,       100,             100},
  {0,         100,       101,             100},
  {0,         -100,      99,              -99},
  {0,         -100,      ERR_TOP,         -100},
  {5,         5,         0,               5},
  {TRIM_SAT,  -TRIM_SAT, ERR_TOP,         -TRIM_SAT + (1 << REG_SHIFT)},
  {TRIM_SAT,  -TRIM_SAT, 2 * TRIM_SAT,    -TRIM_SAT},
  {TRIM_SAT,  -TRIM_SAT, TRIM_SAT,        0},
  {-TRIM_SAT, TRIM_SAT,  TRIM_SAT - 1,    -1},
  {-TRIM_SAT, TRIM_SAT,  2 * TRIM_SAT,    TRIM_SAT},
  {-TRIM_SAT, TRIM_SAT,  0,               -TRIM_SAT},
};

typedef struct {
  int64_t value;
  int64_t trim_max;
  int64_t clamped;
} clamp_case_t;

static const clamp_case_t clamp_cases[] = {
  {POS_TOP,       TRIM_SAT, TRIM_SAT},
  {POS_LOW,       TRIM_SAT, -TRIM_SAT},
  {TRIM_SAT,      TRIM_SAT, TRIM_SAT},
  {-TRIM_SAT - 1, TRIM_SAT, -TRIM_SAT},
  {-1,            0,        0},
  {12345,         UM,       12345},
};

static uint64_t rng_state = 0x9e3779b97f4a7c15u;

static uint64_t rng_next(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

/* A value near one of a few edges or anywhere, for the random sweep */
static int64_t edge_value(int64_t low, int64_t high)
{
  int64_t offset = (int64_t)(rng_next() % 5) - 2;
  switch (rng_next() % 4) {
  case 0:
    return low + (offset < 0 ? -offset : offset);
  case 1:
    return high - (offset < 0 ? -offset : offset);
  case 2:
    return offset;
  default:
    return (int64_t)rng_next();
  }
}

int tb_cam_self_check(void)
{
  int errors = 0;
  int checks = 0;
  unsigned i;
  int64_t target;
  int64_t other;
  int outcome;
  int second;

  /* hand cases */
  for (i = 0; i < sizeof(decide_cases) / sizeof(decide_cases[0]); i++) {
    const decide_case_t *c = &decide_cases[i];
    outcome = tb_cam_decide(c->correctable, c->rec, c->x, c->gain, c->err_max, c->trim_max,
                            c->trim, &target);
    second = piecewise_decide(c->correctable, c->rec, c->x, c->gain, c->err_max, c->trim_max,
                              c->trim, &other);
    checks++;
    if (outcome != c->outcome || target != c->target || second != outcome || other != target) {
      errors++;
      printf("cam_ref: %s: outcome %d target %lld, second %d %lld, expected %d %lld\n",
             c->name, outcome, (long long)target, second, (long long)other, c->outcome,
             (long long)c->target);
    }
  }
  for (i = 0; i < sizeof(step_cases) / sizeof(step_cases[0]); i++) {
    const step_case_t *c = &step_cases[i];
    int64_t next = tb_cam_step(c->trim, c->target, c->step);
    checks++;
    if (next != c->next) {
      errors++;
      printf("cam_ref: step from %lld to %lld by %lld gave %lld, expected %lld\n",
             (long long)c->trim, (long long)c->target, (long long)c->step, (long long)next,
             (long long)c->next);
    }
  }
  for (i = 0; i < sizeof(clamp_cases) / sizeof(clamp_cases[0]); i++) {
    const clamp_case_t *c = &clamp_cases[i];
    int64_t clamped = tb_cam_clamp(c->value, c->trim_max);
    checks++;
    if (clamped != c->clamped) {
      errors++;
      printf("cam_ref: clamp of %lld to %lld gave %lld\n", (long long)c->value,
             (long long)c->trim_max, (long long)clamped);
    }
  }

  /* random sweep against the piecewise rule */
  for (i = 0; i < 200000; i++) {
    int64_t err_max = (int64_t)(rng_next() & 0xffffffffu) << REG_SHIFT;
    int64_t trim_max = (int64_t)(rng_next() & 0xffffffffu) << REG_SHIFT;
    int64_t m = edge_value(M_LOW, M_TOP);
    int64_t rec = REC(m) ^ ((int64_t)(rng_next() & 1) << FOUND_BIT);
    int64_t x;
    int64_t trim;
    int gain = (int)(rng_next() % 4 == 0 ? (rng_next() % 2) * 0x8000 : rng_next() % 0x8001);
    if (trim_max > TRIM_SAT) {
      trim_max = TRIM_SAT;
    }
    if (rng_next() % 2 == 0) {
      err_max = ERR_TOP;
    }
    x = (int64_t)((uint64_t)record_pos(rec) - rng_next() % (uint64_t)(2 * err_max + 3) +
                  (uint64_t)err_max + 1);
    if (rng_next() % 8 == 0) {
      x = edge_value(POS_LOW, POS_TOP);
    }
    trim = (int64_t)(rng_next() % (uint64_t)(2 * trim_max + 1)) - trim_max;
    outcome = tb_cam_decide(1, rec, x, gain, err_max, trim_max, trim, &target);
    second = piecewise_decide(1, rec, x, gain, err_max, trim_max, trim, &other);
    checks++;
    if (outcome != second || target != other) {
      errors++;
      if (errors < 20) {
        printf("cam_ref: sweep rec %016llx x %016llx K %04x ERR_MAX %llx TRIM_MAX %llx T %lld: "
               "%d %lld against %d %lld\n",
               (unsigned long long)rec, (unsigned long long)x, gain, (long long)err_max,
               (long long)trim_max, (long long)trim, outcome, (long long)target, second,
               (long long)other);
      }
    }
  }

  printf("cam_ref: self-check %d of %d cases differ\n", errors, checks);
  return errors;
}
