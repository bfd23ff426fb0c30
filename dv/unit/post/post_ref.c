/* ============================================================================
 * post_ref.c : post-processing formula for the bcy_post unit test
 * ============================================================================
 */

#include <stdint.h>

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif
int tb_post_ref(int64_t h, int64_t hp1, int64_t hp2, int depth,
                int f0, int f1, int f2, int gain, int offset,
                int code_min, int code_max, int last, int step,
                int64_t *r_out, int *clamp);
#ifdef __cplusplus
}
#endif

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

/* One evaluated code from h, the two previous values and the depth, with
 * the record's calibration. The products are exact, since |f| <= 2^20 and
 * |h| <= 2^35 keep the sum of three below 2^57. */
int tb_post_ref(int64_t h, int64_t hp1, int64_t hp2, int depth,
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
    hp1 = h;
    hp2 = h;
  } else if (depth == 1) {
    hp2 = hp1;
  }
  y = floor_shift((int64_t)f0 * h + (int64_t)f1 * hp1 + (int64_t)f2 * hp2, 15);
  z = floor_shift((int64_t)(gain & 0xffff) * y, 15) + (int64_t)offset * 4096;
  r = floor_shift(z + 2048, 12);
  c1 = min64(max64(r, code_min), code_max);
  c2 = min64(max64(c1, (int64_t)last - step), (int64_t)last + step);
  *r_out = r;
  *clamp = (c1 != r) ? 1 : ((c2 != c1) ? 2 : 0);
  return (int)c2;
}
