/* =============================================================================
 * frac_satd_ref.c : SATD of one tile by direct matrix products
 * =============================================================================
 */
#ifdef __cplusplus
extern "C" {
#endif

#define TILE_DIM 8

static int cur[TILE_DIM][TILE_DIM];
static int pred[TILE_DIM][TILE_DIM];
static long long last_sum;

/* H[k][l] = (-1)^popcount(k & l) */
static int hadamard(int k, int l) {
  int bits = k & l;
  int count = 0;
  while (bits) {
    count += bits & 1;
    bits >>= 1;
  }
  return (count & 1) ? -1 : 1;
}

void frac_satd_ref_set(int i, int j, int cur_value, int pred_value) {
  cur[i][j] = cur_value;
  pred[i][j] = pred_value;
}

/* Returns (S + 2) >> 2 for the rows set in row_mask */
int frac_satd_ref_run(int row_mask) {
  long long diff[TILE_DIM][TILE_DIM];
  long long left[TILE_DIM][TILE_DIM];
  long long coef[TILE_DIM][TILE_DIM];

  for (int i = 0; i < TILE_DIM; i++)
    for (int j = 0; j < TILE_DIM; j++)
      diff[i][j] = ((row_mask >> i) & 1) ? (long long)cur[i][j] - pred[i][j] : 0;

  /* H * d */
  for (int k = 0; k < TILE_DIM; k++)
    for (int j = 0; j < TILE_DIM; j++) {
      long long sum = 0;
      for (int i = 0; i < TILE_DIM; i++) sum += hadamard(k, i) * diff[i][j];
      left[k][j] = sum;
    }

  /* (H * d) * H */
  for (int k = 0; k < TILE_DIM; k++)
    for (int l = 0; l < TILE_DIM; l++) {
      long long sum = 0;
      for (int j = 0; j < TILE_DIM; j++) sum += left[k][j] * hadamard(j, l);
      coef[k][l] = sum;
    }

  last_sum = 0;
  for (int k = 0; k < TILE_DIM; k++)
    for (int l = 0; l < TILE_DIM; l++)
      last_sum += coef[k][l] < 0 ? -coef[k][l] : coef[k][l];

  return (int)((last_sum + 2) >> 2);
}

/* S of the last run */
int frac_satd_ref_sum(void) { return (int)last_sum; }

#ifdef __cplusplus
}
#endif
