/* ============================================================================
 * traj_ref.c : trajectory frame rule for the bcy_traj unit test
 * ============================================================================
 */

#include <stdint.h>
#include <string.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
void tb_traj_seg_write(int bank, int addr, int64_t d1, int64_t d2, int64_t d3, int steps);
int tb_traj_plan(int slot, int bank, int64_t start, int seg_first, int seg_count, int rate);
int64_t tb_traj_pos(int slot, int frame);
int tb_traj_taken(int slot, int frame);
int tb_traj_first_short(int slot);
int tb_traj_change(int slot, int frame);
int tb_traj_jump(int k, int64_t x, int64_t d1, int64_t d2, int64_t d3,
                 int64_t *x_out, int64_t *d1_out, int64_t *d2_out);
int tb_traj_errors(void);
#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * Tables and plans
 * ----------------------------------------------------------------------------
 */

#define BANKS      2
#define SEG_DEPTH  1024
#define SLOTS      64
#define MAX_FRAMES 8192

typedef struct {
  uint64_t d1;
  uint64_t d2;
  uint64_t d3;
  uint32_t steps;
} seg_t;

typedef struct {
  int      frames;
  int      first_short;
  uint64_t pos[MAX_FRAMES + 1];
  int      taken[MAX_FRAMES];
  int      change[MAX_FRAMES];
} plan_t;

static seg_t  seg_table[BANKS][SEG_DEPTH];
static plan_t plans[SLOTS];
static int    errors;

void tb_traj_seg_write(int bank, int addr, int64_t d1, int64_t d2, int64_t d3, int steps)
{
  seg_t *seg = &seg_table[bank & 1][addr & (SEG_DEPTH - 1)];
  seg->d1    = (uint64_t)d1;
  seg->d2    = (uint64_t)d2;
  seg->d3    = (uint64_t)d3;
  seg->steps = (uint32_t)steps;
}

/* ----------------------------------------------------------------------------
 * Arithmetic
 * ----------------------------------------------------------------------------
 */

typedef struct {
  uint64_t x;
  uint64_t d1;
  uint64_t d2;
  uint64_t d3;
} state_t;

static void fine_step(state_t *s)
{
  s->x  += s->d1;
  s->d1 += s->d2;
  s->d2 += s->d3;
}

/* Closed form of k fine steps, with unsigned wrap-around */
static state_t closed_jump(state_t s, uint64_t k)
{
  uint64_t c2 = k * (k - 1) / 2;
  uint64_t c3 = k < 2 ? 0 : k * (k - 1) * (k - 2) / 6;
  state_t  out;
  out.x  = s.x + k * s.d1 + c2 * s.d2 + c3 * s.d3;
  out.d1 = s.d1 + k * s.d2 + c2 * s.d3;
  out.d2 = s.d2 + k * s.d3;
  out.d3 = s.d3;
  return out;
}

/* Takes k fine steps one at a time and checks the closed form against them */
static void take_steps(state_t *s, int k)
{
  state_t jumped = closed_jump(*s, (uint64_t)k);
  for (int i = 0; i < k; i++) {
    fine_step(s);
  }
  if (jumped.x != s->x || jumped.d1 != s->d1 || jumped.d2 != s->d2) {
    errors++;
  }
}

int tb_traj_jump(int k, int64_t x, int64_t d1, int64_t d2, int64_t d3,
                 int64_t *x_out, int64_t *d1_out, int64_t *d2_out)
{
  state_t s = {(uint64_t)x, (uint64_t)d1, (uint64_t)d2, (uint64_t)d3};
  take_steps(&s, k);
  *x_out  = (int64_t)s.x;
  *d1_out = (int64_t)s.d1;
  *d2_out = (int64_t)s.d2;
  return errors;
}

int tb_traj_errors(void)
{
  return errors;
}

/* ----------------------------------------------------------------------------
 * Frame rule
 * ----------------------------------------------------------------------------
 */

static void load_segment(state_t *s, const seg_t *seg)
{
  s->d1 = seg->d1;
  s->d2 = seg->d2;
  s->d3 = seg->d3;
}

/* Plans a whole trajectory into slot. Returns the number of frames that take
 * steps, or -1 when the trajectory is longer than MAX_FRAMES. */
int tb_traj_plan(int slot, int bank, int64_t start, int seg_first, int seg_count, int rate)
{
  plan_t      *plan  = &plans[slot & (SLOTS - 1)];
  const seg_t *table = seg_table[bank & 1];
  state_t      s;
  int          index = 0;
  int64_t      left;
  int          frame = 0;
  int          read  = seg_count < 2 ? seg_count : 2;

  memset(&s, 0, sizeof(s));
  s.x               = (uint64_t)start;
  plan->pos[0]      = s.x;
  plan->first_short = -1;
  plan->frames      = 0;
  if (seg_count == 0) {
    return 0;
  }
  load_segment(&s, &table[seg_first & (SEG_DEPTH - 1)]);
  left = table[seg_first & (SEG_DEPTH - 1)].steps;

  for (;;) {
    int a;
    int b = 0;
    int complete;

    if (frame >= MAX_FRAMES) {
      return -1;
    }
    plan->change[frame] = -1;

    /* rule 1, leave an empty segment that is not the last */
    if (left == 0 && index < seg_count - 1) {
      plan->change[frame] = 0;
      index++;
      load_segment(&s, &table[(seg_first + index) & (SEG_DEPTH - 1)]);
      left = table[(seg_first + index) & (SEG_DEPTH - 1)].steps;
    }

    /* rule 2 */
    a = (int)(left < rate ? left : rate);
    take_steps(&s, a);
    left -= a;

    /* The first two frames are staged and find every segment they need.
     * Later ones read one segment a frame, at most two ahead. */
    if (frame < 2 && read < index + 1) {
      read = index + 1;
    }

    /* rules 3 and 4, one crossing at most, into a segment already read */
    complete = 0;
    if (a < rate) {
      if (index == seg_count - 1) {
        complete = 1;
      } else if (frame < 2 || index + 1 < read) {
        const seg_t *next;
        plan->change[frame] = a;
        index++;
        next = &table[(seg_first + index) & (SEG_DEPTH - 1)];
        load_segment(&s, next);
        left = next->steps;
        b    = (int)(left < rate - a ? left : rate - a);
        take_steps(&s, b);
        left -= b;
      }
    }
    if (left == 0 && index == seg_count - 1) {
      complete = 1;
    }
    if (frame < 2 && read < index + 1) {
      read = index + 1;
    }
    if (frame >= 1) {
      read = read + 1 < index + 3 ? read + 1 : index + 3;
    }

    plan->taken[frame]   = a + b;
    plan->pos[frame + 1] = s.x;
    if (a + b < rate && !complete && plan->first_short < 0) {
      plan->first_short = frame;
    }
    frame++;
    if (complete) {
      break;
    }
  }
  plan->frames = frame;
  return frame;
}

int64_t tb_traj_pos(int slot, int frame)
{
  return (int64_t)plans[slot & (SLOTS - 1)].pos[frame];
}

int tb_traj_taken(int slot, int frame)
{
  return plans[slot & (SLOTS - 1)].taken[frame];
}

int tb_traj_first_short(int slot)
{
  return plans[slot & (SLOTS - 1)].first_short;
}

/* Steps taken in a frame before it changed segment, or -1 */
int tb_traj_change(int slot, int frame)
{
  return plans[slot & (SLOTS - 1)].change[frame];
}
