/* ============================================================================
 * tb_board.c : board coupling matrix and its inverse
 * ============================================================================
 */

#include <math.h>
#include <string.h>

/* Compiled as C++ by Verilator, so the exports keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif
void tb_board_clear(void);
void tb_board_term(int row, int column, double coef);
int tb_board_invert(void);
void tb_board_sample(int column, double value, double gain, int settled);
int tb_board_row_settled(int row);
double tb_board_row_offset(int row);
double tb_board_row_weight(int row);
#ifdef __cplusplus
}
#endif

/* ============================================================================
 * State
 * ============================================================================
 */

#define BOARD_N 192

/* Entries of M at or below this size do not count as a coupling path */
#define BOARD_REACH 1e-9

static double coupling[BOARD_N][BOARD_N];
static double inverse[BOARD_N][BOARD_N];

/* Off-diagonal entries of each row of M that are not exactly zero */
static int reach_count[BOARD_N];
static short reach_column[BOARD_N][BOARD_N];

static double unit_value[BOARD_N];
static double gain[BOARD_N];
static int settled[BOARD_N];

/* ============================================================================
 * Matrix
 * ============================================================================
 */

void tb_board_clear(void)
{
  memset(coupling, 0, sizeof(coupling));
}

/* Two terms may name the same neighbor, and both apply */
void tb_board_term(int row, int column, double coef)
{
  if (row < 0 || row >= BOARD_N || column < 0 || column >= BOARD_N) return;
  coupling[row][column] += coef;
}

/* M = (I + C)^-1 by Gauss-Jordan elimination with partial pivoting. A row
 * without coupling and with no column coupled into it stays an exact unit
 * row, so an uncoupled board gives the identity without rounding. */
int tb_board_invert(void)
{
  static double work[BOARD_N][2 * BOARD_N];
  int i, j, k;

  for (i = 0; i < BOARD_N; i++) {
    for (j = 0; j < BOARD_N; j++) {
      work[i][j] = coupling[i][j] + (i == j ? 1.0 : 0.0);
      work[i][BOARD_N + j] = i == j ? 1.0 : 0.0;
    }
  }

  for (k = 0; k < BOARD_N; k++) {
    int pivot = k;
    double scale;
    for (i = k + 1; i < BOARD_N; i++) {
      if (fabs(work[i][k]) > fabs(work[pivot][k])) pivot = i;
    }
    if (fabs(work[pivot][k]) < 1e-12) return -1;
    if (pivot != k) {
      for (j = 0; j < 2 * BOARD_N; j++) {
        double swap = work[k][j];
        work[k][j] = work[pivot][j];
        work[pivot][j] = swap;
      }
    }
    scale = work[k][k];
    if (scale != 1.0) {
      for (j = 0; j < 2 * BOARD_N; j++) work[k][j] /= scale;
    }
    for (i = 0; i < BOARD_N; i++) {
      double factor = work[i][k];
      if (i == k || factor == 0.0) continue;
      for (j = 0; j < 2 * BOARD_N; j++) work[i][j] -= factor * work[k][j];
    }
  }

  for (i = 0; i < BOARD_N; i++) {
    reach_count[i] = 0;
    for (j = 0; j < BOARD_N; j++) {
      inverse[i][j] = work[i][BOARD_N + j];
      if (j != i && inverse[i][j] != 0.0) {
        reach_column[i][reach_count[i]++] = (short)j;
      }
    }
  }
  return 0;
}

/* ============================================================================
 * Samples of one frame
 * ============================================================================
 */

/* Filtered output of one electrode in planned units, its gain, and whether
 * the line check's own skip rule lets it be compared */
void tb_board_sample(int column, double value, double column_gain, int is_settled)
{
  if (column < 0 || column >= BOARD_N) return;
  unit_value[column] = value;
  gain[column] = column_gain;
  settled[column] = is_settled;
}

int tb_board_row_settled(int row)
{
  int k;
  if (!settled[row]) return 0;
  for (k = 0; k < reach_count[row]; k++) {
    int j = reach_column[row][k];
    if (fabs(inverse[row][j]) > BOARD_REACH && !settled[j]) return 0;
  }
  return 1;
}

/* sum over j of (M_ij - delta_ij) u_j, zero for an uncoupled row */
double tb_board_row_offset(int row)
{
  double sum = (inverse[row][row] - 1.0) * unit_value[row];
  int k;
  for (k = 0; k < reach_count[row]; k++) {
    int j = reach_column[row][k];
    sum += inverse[row][j] * unit_value[j];
  }
  return sum;
}

/* |M_ii| + gain_i * sum over j != i of |M_ij| / gain_j, one for an
 * uncoupled row */
double tb_board_row_weight(int row)
{
  double sum = 0.0;
  int k;
  for (k = 0; k < reach_count[row]; k++) {
    int j = reach_column[row][k];
    sum += fabs(inverse[row][j]) / gain[j];
  }
  return fabs(inverse[row][row]) + gain[row] * sum;
}
