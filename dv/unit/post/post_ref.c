/* ============================================================================
 * post_ref.c : post-processing formula for the bcy_post unit test
 * ============================================================================
 */

#include <stdint.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
void tb_mix_neighbor(int j, int eval, int64_t h, int depth, int64_t hl,
                     int rest, int *kind);
int64_t tb_mix_ref(int e, int64_t h, int n_elec,
                   int k0, int c0, int k1, int c1,
                   int k2, int c2, int k3, int c3, int *outside);
int tb_post_ref(int64_t w, int64_t wp1, int64_t wp2, int depth,
                int f0, int f1, int f2, int gain, int offset,
                int code_min, int code_max, int last, int step,
                int64_t *r_out, int *clamp);
#ifdef __cplusplus
}
#endif

/* ----------------------------------------------------------------------------
 * Helpers
 * ----------------------------------------------------------------------------
 */

#define MAX_ELEC    256
#define GUARD_BITS  12
#define COUPLE_FRAC 17

/* Neighbor kinds, as the testbench counts them */
#define KIND_HORNER 0
#define KIND_LAST   1
#define KIND_REST   2

static int64_t neighbor[MAX_ELEC];

/* Arithmetic shift right, a floor for negative values too */
static int64_t floor_shift(int64_t x, int n)
{
  return x >= 0 ? x >> n : -((-x + ((int64_t)1 << n) - 1) >> n);
}

static int64_t min64(int64_t a, int64_t b)
{
  return a < b ? a : b;
}

static int64_t max64(int64_t a, int64_t b)
{
  return a > b ? a : b;
}

/* Codes 0 to 15 name +1 to +16, and 16 to 31 name -16 to -1 */
static int term_offset(int k)
{
  k &= 31;
  return k < 16 ? k + 1 : k - 32;
}

/* ----------------------------------------------------------------------------
 * Crosstalk mixing
 * ----------------------------------------------------------------------------
 */

/* Value that electrode j offers its neighbors in this frame. The rest value
 * is a whole code, so it moves up by the guard bits. */
void tb_mix_neighbor(int j, int eval, int64_t h, int depth, int64_t hl,
                     int rest, int *kind)
{
  if (j < 0 || j >= MAX_ELEC) {
    return;
  }
  if (eval) {
    neighbor[j] = h;
    *kind = KIND_HORNER;
  } else if (depth > 0) {
    neighbor[j] = hl;
    *kind = KIND_LAST;
  } else {
    neighbor[j] = (int64_t)rest * ((int64_t)1 << GUARD_BITS);
    *kind = KIND_REST;
  }
}

/* w of electrode e from the neighbor values of the frame. Each product is
 * below 2^51 in magnitude and the sum of four below 2^53, so S is exact.
 * outside returns one bit per term that points past either end. */
int64_t tb_mix_ref(int e, int64_t h, int n_elec,
                   int k0, int c0, int k1, int c1,
                   int k2, int c2, int k3, int c3, int *outside)
{
  int k[4];
  int c[4];
  int64_t sum = 0;
  int t;

  k[0] = k0;
  k[1] = k1;
  k[2] = k2;
  k[3] = k3;
  c[0] = c0;
  c[1] = c1;
  c[2] = c2;
  c[3] = c3;
  *outside = 0;
  for (t = 0; t < 4; t++) {
    int j = e + term_offset(k[t]);
    if (j < 0 || j >= n_elec || j >= MAX_ELEC) {
      *outside |= 1 << t;
      continue;
    }
    sum += (int64_t)c[t] * neighbor[j];
  }
  return h + floor_shift(sum, COUPLE_FRAC);
}

/* ----------------------------------------------------------------------------
 * Pre-emphasis, gain, rounding and clamps
 * ----------------------------------------------------------------------------
 */

/* One code from w, the two previous w values and the depth, with the
 * record's calibration. The products are exact, since |f| <= 2^20 and
 * |w| <= 2^36 keep the sum of three below 2^58. */
int tb_post_ref(int64_t w, int64_t wp1, int64_t wp2, int depth,
                int f0, int f1, int f2, int gain, int offset,
                int code_min, int code_max, int last, int step,
                int64_t *r_out, int *clamp)
{
  int64_t y;
  int64_t z;
  int64_t r;
  int64_t c1;
  int64_t c2;

  if (depth == 0) {
    wp1 = w;
    wp2 = w;
  } else if (depth == 1) {
    wp2 = wp1;
  }
  y = floor_shift((int64_t)f0 * w + (int64_t)f1 * wp1 + (int64_t)f2 * wp2, 15);
  z = floor_shift((int64_t)(gain & 0xffff) * y, 15) + (int64_t)offset * 4096;
  r = floor_shift(z + 2048, 12);
  c1 = min64(max64(r, code_min), code_max);
  c2 = min64(max64(c1, (int64_t)last - step), (int64_t)last + step);
  *r_out = r;
  *clamp = (c1 != r) ? 1 : ((c2 != c1) ? 2 : 0);
  return (int)c2;
}
