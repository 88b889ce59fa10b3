/* =============================================================================
 * frac_model.c : tile prediction, SATD and decision for the unit benches
 * =============================================================================
 */
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------
 * Sizes
 * ---------------------------------------------------------------------------
 */
#define REGION_DIM 16
#define REGION_N (REGION_DIM * REGION_DIM)
#define TILE_DIM 8
#define TILE_N (TILE_DIM * TILE_DIM)
#define TILES_MAX 64
#define TABLE_N 64
#define TAPS 8

/* fL[phase] for phases 1 to 3, row phase - 1 */
static const int taps[3][TAPS] = {
    {-1, 4, -10, 58, 17, -5, 1, 0},
    {-1, 4, -11, 40, 40, -11, 4, -1},
    {0, 1, -5, 17, 58, -10, 4, -1},
};

static int table_q[TABLE_N];
static int region[TILES_MAX][REGION_N];
static int cur16[TILES_MAX][REGION_N];

/* Last tile evaluated */
static int pred_int[TILE_N];
static int pred_uni[TILE_N];
static int cur8[TILE_N];
static int bi_int0[TILE_N];
static int bi_int1[TILE_N];
static int bi_cur[TILE_N];
static int bi_sample[TILE_N];

/* Open candidate and best point */
static long long cand_satd;
static int best_valid;
static int best_cand;
static int best_dx;
static int best_dy;
static long long best_satd;
static long long best_cost;
static int best_vcost;

/* ---------------------------------------------------------------------------
 * Arithmetic
 * ---------------------------------------------------------------------------
 */
/* Shift right rounding toward minus infinity, whatever the C compiler does */
static long long shift_floor(long long value, int shift) {
  long long unit = 1LL << shift;
  if (value >= 0) return value / unit;
  return -((-value + unit - 1) / unit);
}

static int clip(long long value, int top) {
  if (value < 0) return 0;
  if (value > top) return top;
  return (int)value;
}

static int hadamard(int k, int l) {
  int bits = k & l;
  int parity = 0;
  while (bits) {
    parity ^= bits & 1;
    bits >>= 1;
  }
  return parity ? -1 : 1;
}

/* (S + 2) >> 2 of H d H with d = cur - pred on the rows of row_mask */
static long long tile_satd(const int *cur, const int *pred, int row_mask) {
  long long diff[TILE_DIM][TILE_DIM];
  long long left[TILE_DIM][TILE_DIM];
  long long sum = 0;
  int i, j, k;
  for (i = 0; i < TILE_DIM; i++)
    for (j = 0; j < TILE_DIM; j++)
      diff[i][j] = ((row_mask >> i) & 1) ? cur[TILE_DIM * i + j] - pred[TILE_DIM * i + j] : 0;
  for (i = 0; i < TILE_DIM; i++)
    for (j = 0; j < TILE_DIM; j++) {
      left[i][j] = 0;
      for (k = 0; k < TILE_DIM; k++) left[i][j] += hadamard(i, k) * diff[k][j];
    }
  for (i = 0; i < TILE_DIM; i++)
    for (j = 0; j < TILE_DIM; j++) {
      long long value = 0;
      for (k = 0; k < TILE_DIM; k++) value += left[i][k] * hadamard(k, j);
      sum += value < 0 ? -value : value;
    }
  return (sum + 2) >> 2;
}

/* ---------------------------------------------------------------------------
 * Loading
 * ---------------------------------------------------------------------------
 */
void fm_set_table(int index, int value) { table_q[index] = value & 0xFFFF; }

void fm_set_region(int tile, int index, int value) { region[tile][index] = value; }

void fm_set_cur(int tile, int index, int value) { cur16[tile][index] = value; }

/* ---------------------------------------------------------------------------
 * Prediction of one tile
 * ---------------------------------------------------------------------------
 */
static int sample_at(int tile, int x, int y) {
  if (x < 0 || x >= REGION_DIM || y < 0 || y >= REGION_DIM) return -100000;
  return region[tile][REGION_DIM * y + x];
}

/* Fills pred_int, pred_uni and cur8. Returns 0, or -1 when a tap falls outside
 * the region. */
int fm_predict(int tile, int ten_bit, int sel_x, int sel_y, int frac_x, int frac_y, int quad) {
  int depth = ten_bit ? 10 : 8;
  int shift1 = depth - 8;
  int shift3 = 14 - depth;
  int top = (1 << depth) - 1;
  int i, j, k, n;
  for (i = 0; i < TILE_DIM; i++)
    for (j = 0; j < TILE_DIM; j++) {
      int x = sel_x + j;
      int y = sel_y + i;
      long long p = 0;
      if (frac_x == 0 && frac_y == 0) {
        int r = sample_at(tile, x, y);
        if (r < 0) return -1;
        p = (long long)r << shift3;
      } else if (frac_y == 0) {
        for (k = 0; k < TAPS; k++) {
          int r = sample_at(tile, x + k - 3, y);
          if (taps[frac_x - 1][k] == 0) continue;
          if (r < 0) return -1;
          p += (long long)taps[frac_x - 1][k] * r;
        }
        p = shift_floor(p, shift1);
      } else if (frac_x == 0) {
        for (k = 0; k < TAPS; k++) {
          int r = sample_at(tile, x, y + k - 3);
          if (taps[frac_y - 1][k] == 0) continue;
          if (r < 0) return -1;
          p += (long long)taps[frac_y - 1][k] * r;
        }
        p = shift_floor(p, shift1);
      } else {
        for (n = 0; n < TAPS; n++) {
          long long a = 0;
          for (k = 0; k < TAPS; k++) {
            int r = sample_at(tile, x + k - 3, y + n - 3);
            if (taps[frac_x - 1][k] == 0 || taps[frac_y - 1][n] == 0) continue;
            if (r < 0) return -1;
            a += (long long)taps[frac_x - 1][k] * r;
          }
          a = shift_floor(a, shift1);
          p += (long long)taps[frac_y - 1][n] * a;
        }
        p = shift_floor(p, 6);
      }
      pred_int[TILE_DIM * i + j] = (int)p;
      pred_uni[TILE_DIM * i + j] = clip(shift_floor(p + (1 << (13 - depth)), 14 - depth), top);
      cur8[TILE_DIM * i + j] =
          cur16[tile][REGION_DIM * (i + TILE_DIM * ((quad >> 1) & 1)) + j + TILE_DIM * (quad & 1)];
    }
  return 0;
}

int fm_pred_int(int index) { return pred_int[index]; }

int fm_pred_uni(int index) { return pred_uni[index]; }

int fm_cur8(int index) { return cur8[index]; }

/* SATD contribution of the tile last predicted */
int fm_uni_satd(int row_mask) { return (int)tile_satd(cur8, pred_uni, row_mask); }

/* ---------------------------------------------------------------------------
 * Costs and decision
 * ---------------------------------------------------------------------------
 */
int fm_vcost(int base_x, int base_y, int dx, int dy) {
  int mx = abs(base_x + dx);
  int my = abs(base_y + dy);
  if (mx > TABLE_N - 1) mx = TABLE_N - 1;
  if (my > TABLE_N - 1) my = TABLE_N - 1;
  return table_q[mx] + table_q[my];
}

void fm_block_start(void) { best_valid = 0; }

void fm_cand_start(void) { cand_satd = 0; }

void fm_cand_tile(int satd) { cand_satd += satd; }

/* Offers the open candidate. The first offer of a block sets the best point,
 * and a later one replaces it only on a strictly lower cost. Returns 1 when it
 * replaced the best. */
int fm_cand_end(int cand, int dx, int dy, int base_x, int base_y) {
  int vcost = fm_vcost(base_x, base_y, dx, dy);
  long long cost = cand_satd + vcost;
  if (best_valid && cost >= best_cost) return 0;
  best_valid = 1;
  best_cand = cand;
  best_dx = dx;
  best_dy = dy;
  best_satd = cand_satd;
  best_cost = cost;
  best_vcost = vcost;
  return 1;
}

int fm_best_valid(void) { return best_valid; }
int fm_best_cand(void) { return best_cand; }
int fm_best_dx(void) { return best_dx; }
int fm_best_dy(void) { return best_dy; }
int fm_best_satd(void) { return (int)best_satd; }
int fm_best_cost(void) { return (int)best_cost; }
int fm_best_vcost(void) { return best_vcost; }

/* ---------------------------------------------------------------------------
 * Bi-prediction of one tile
 * ---------------------------------------------------------------------------
 */
void fm_bi_set(int index, int int0, int int1, int cur) {
  bi_int0[index] = int0;
  bi_int1[index] = int1;
  bi_cur[index] = cur;
}

/* Forms the bi samples and returns the SATD contribution of the tile */
int fm_bi_tile(int ten_bit, int row_mask) {
  int depth = ten_bit ? 10 : 8;
  int top = (1 << depth) - 1;
  int k;
  for (k = 0; k < TILE_N; k++) {
    long long sum = (long long)bi_int0[k] + bi_int1[k] + (1 << (14 - depth));
    bi_sample[k] = clip(shift_floor(sum, 15 - depth), top);
  }
  return (int)tile_satd(bi_cur, bi_sample, row_mask);
}

int fm_bi_sample(int index) { return bi_sample[index]; }

#ifdef __cplusplus
}
#endif
