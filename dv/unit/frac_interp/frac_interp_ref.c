/* =============================================================================
 * frac_interp_ref.c : direct luma interpolation of one tile for the testbench
 * =============================================================================
 */
#ifdef __cplusplus
extern "C" {
#endif

#define REGION_DIM 16
#define TILE_DIM   8
#define TAP_N      8

/* fL[phase][k], phase 0 unused */
static const int taps[4][TAP_N] = {
    {0, 0, 0, 0, 0, 0, 0, 0},
    {-1, 4, -10, 58, 17, -5, 1, 0},
    {-1, 4, -11, 40, 40, -11, 4, -1},
    {0, 1, -5, 17, 58, -10, 4, -1},
};

static int region[REGION_DIM][REGION_DIM];
static int pred_int[TILE_DIM][TILE_DIM];
static int pred_uni[TILE_DIM][TILE_DIM];
static int out_of_region;

/* Arithmetic shift right, rounding toward minus infinity */
static int shift_down(int value, int amount) {
  int divisor = 1 << amount;
  int quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient -= 1;
  return quotient;
}

static int sample(int row, int col) {
  if (row < 0 || row >= REGION_DIM || col < 0 || col >= REGION_DIM) {
    out_of_region = 1;
    return 0;
  }
  return region[row][col];
}

void frac_interp_ref_set(int row, int col, int value) {
  region[row][col] = value;
}

/* Returns 0, or 1 when a sample outside the region was needed */
int frac_interp_ref_run(int sel_x, int sel_y, int frac_x, int frac_y, int ten_bit) {
  int depth = ten_bit ? 10 : 8;
  int shift1 = depth - 8;
  int shift3 = 14 - depth;
  int max_value = (1 << depth) - 1;
  out_of_region = 0;

  for (int i = 0; i < TILE_DIM; i++) {
    for (int j = 0; j < TILE_DIM; j++) {
      int row = sel_y + i;
      int col = sel_x + j;
      int p;

      if (frac_x == 0 && frac_y == 0) {
        p = sample(row, col) * (1 << shift3);
      } else if (frac_y == 0) {
        int sum = 0;
        for (int k = 0; k < TAP_N; k++) sum += taps[frac_x][k] * sample(row, col + k - 3);
        p = shift_down(sum, shift1);
      } else if (frac_x == 0) {
        int sum = 0;
        for (int k = 0; k < TAP_N; k++) sum += taps[frac_y][k] * sample(row + k - 3, col);
        p = shift_down(sum, shift1);
      } else {
        int sum = 0;
        for (int n = 0; n < TAP_N; n++) {
          int inner = 0;
          for (int k = 0; k < TAP_N; k++)
            inner += taps[frac_x][k] * sample(row + n - 3, col + k - 3);
          sum += taps[frac_y][n] * shift_down(inner, shift1);
        }
        p = shift_down(sum, 6);
      }

      int u = shift_down(p + (1 << (13 - depth)), 14 - depth);
      if (u < 0) u = 0;
      if (u > max_value) u = max_value;
      pred_int[i][j] = p;
      pred_uni[i][j] = u;
    }
  }
  return out_of_region;
}

int frac_interp_ref_int(int i, int j) { return pred_int[i][j]; }

int frac_interp_ref_uni(int i, int j) { return pred_uni[i][j]; }

#ifdef __cplusplus
}
#endif
