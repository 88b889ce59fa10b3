/* =============================================================================
 * quality_study.c : search quality study on the quality sequences
 * =============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kme_model.h"

/* -----------------------------------------------------------------------------
 * Job parameters of the quality rows
 * -----------------------------------------------------------------------------
 */
#define WIDTH          352
#define HEIGHT         288
#define FRAMES         6
#define JOBS           (FRAMES - 1)
#define BLOCK          16
#define COLUMNS        (WIDTH / BLOCK)
#define ROWS           (HEIGHT / BLOCK)
#define BLOCKS         (COLUMNS * ROWS)
#define CTU_SIZE       64
#define RANGE_X        32
#define RANGE_Y        16
#define CAP            16
#define TABLE_N        64
#define TABLE_MAX      63
#define REF_N          2
#define PAD            (RANGE_X + 16)
#define STRIDE         (WIDTH + 2 * PAD)
#define POINTS         ((2 * RANGE_X + 1) * (2 * RANGE_Y + 1))
#define SEQUENCES      3
#define PAN            0
#define MAX_PREDICTORS 8
#define TARGET         1.05
#define EXTRA_LIMIT    15.0
#define WORST_COUNT    20

/* Noise rule: a sample that differs by more than this from each of its four
 * neighbours */
#define NOISE_STEP     8

static const char *const sequence_names[SEQUENCES] = {
    "pan", "pan_mandelbrot", "zoom"
};

/* Figures of top_quality_pan, top_quality_pan_mandelbrot, top_quality_zoom */
static const double row_figures[SEQUENCES] = { 1.148, 1.030, 1.015 };

/* Cost tables of the five jobs of each quality row. The testbench draws them
 * at random on the row's seed, so they were read back from the model's
 * cost-table calls during a simulator run of the three rows. */
static const unsigned row_tables[SEQUENCES][JOBS][TABLE_N] = {
    /* pan */
    {
        {  5,  8,  8,  9, 10, 11, 12, 14, 15, 18, 21, 22, 25, 26, 27, 30,
          30, 33, 34, 36, 37, 38, 38, 38, 38, 39, 39, 42, 42, 44, 44, 46,
          48, 49, 50, 50, 50, 53, 53, 54, 55, 57, 58, 58, 59, 60, 63, 65,
          65, 66, 69, 71, 74, 74, 77, 77, 78, 80, 83, 83, 85, 88, 90, 92},
        {  2,  2,  2,  3,  4,  7,  9, 11, 12, 14, 16, 18, 19, 20, 20, 20,
          20, 22, 22, 22, 22, 24, 27, 29, 30, 30, 30, 33, 35, 35, 37, 39,
          42, 44, 44, 44, 47, 47, 48, 50, 50, 50, 53, 56, 59, 59, 62, 64,
          65, 68, 68, 69, 69, 69, 69, 71, 74, 74, 75, 75, 75, 75, 75, 78},
        {  7,  7,  9,  9, 10, 12, 13, 13, 14, 17, 17, 18, 20, 23, 24, 24,
          27, 29, 30, 30, 30, 33, 33, 34, 37, 37, 40, 43, 44, 45, 45, 46,
          49, 50, 51, 54, 57, 60, 63, 66, 67, 70, 73, 73, 75, 78, 79, 82,
          85, 85, 88, 88, 88, 88, 90, 92, 92, 93, 94, 97, 98,101,103,103},
        {  6,  7,  8, 10, 13, 16, 16, 16, 16, 19, 21, 22, 23, 23, 23, 24,
          26, 28, 29, 30, 31, 33, 36, 39, 40, 40, 40, 43, 46, 49, 49, 50,
          53, 54, 56, 59, 59, 62, 63, 64, 65, 67, 70, 70, 72, 75, 75, 78,
          79, 79, 82, 83, 84, 85, 88, 88, 91, 94, 96, 97, 97,100,103,104},
        {  4,  5,  7,  9, 10, 11, 13, 13, 13, 16, 16, 18, 20, 22, 23, 23,
          25, 25, 25, 27, 29, 30, 33, 36, 39, 42, 43, 46, 49, 50, 51, 54,
          55, 57, 59, 61, 61, 64, 64, 64, 67, 68, 71, 74, 77, 79, 79, 79,
          79, 81, 81, 81, 83, 86, 86, 87, 90, 90, 93, 95, 96, 99,102,104},
    },
    /* pan_mandelbrot */
    {
        {  7, 10, 13, 14, 17, 18, 20, 21, 24, 24, 25, 26, 28, 28, 29, 32,
          33, 33, 34, 34, 35, 35, 37, 40, 43, 45, 47, 50, 51, 53, 56, 57,
          58, 58, 59, 62, 63, 63, 63, 66, 68, 69, 69, 69, 71, 72, 73, 76,
          76, 76, 76, 79, 80, 83, 83, 83, 83, 83, 83, 83, 86, 88, 88, 91},
        {  7, 10, 11, 12, 13, 15, 16, 18, 20, 23, 25, 28, 29, 30, 30, 33,
          35, 38, 40, 43, 45, 48, 50, 50, 50, 51, 54, 54, 54, 54, 55, 55,
          58, 59, 61, 64, 64, 66, 68, 68, 71, 72, 74, 76, 78, 78, 81, 83,
          84, 85, 86, 89, 92, 93, 95, 95, 98,101,101,104,104,106,106,106},
        {  7,  7,  9, 11, 14, 15, 16, 16, 18, 19, 19, 20, 23, 25, 25, 26,
          26, 28, 29, 31, 34, 35, 38, 40, 40, 41, 43, 43, 43, 46, 48, 50,
          51, 53, 54, 57, 58, 58, 61, 63, 65, 66, 68, 68, 71, 73, 74, 76,
          79, 80, 82, 83, 83, 83, 86, 89, 92, 92, 92, 95, 98,100,101,103},
        {  7,  8,  9,  9, 12, 12, 14, 15, 18, 18, 21, 23, 25, 27, 27, 30,
          33, 36, 37, 40, 41, 44, 46, 48, 51, 51, 53, 53, 55, 56, 59, 62,
          65, 65, 67, 70, 70, 70, 70, 71, 72, 74, 75, 76, 79, 80, 83, 83,
          84, 84, 84, 86, 89, 90, 92, 93, 93, 95, 96, 96, 98, 98,101,103},
        {  2,  5,  7,  9, 12, 14, 17, 19, 22, 23, 23, 24, 24, 25, 27, 30,
          33, 35, 35, 35, 35, 35, 36, 36, 36, 39, 41, 41, 43, 45, 45, 47,
          47, 49, 49, 51, 54, 57, 57, 57, 58, 61, 62, 62, 64, 64, 65, 68,
          70, 72, 72, 75, 76, 77, 77, 78, 79, 79, 82, 82, 84, 85, 86, 89},
    },
    /* zoom */
    {
        {  7,  8, 10, 10, 12, 13, 15, 17, 17, 17, 17, 17, 18, 19, 20, 22,
          24, 24, 24, 26, 29, 32, 35, 37, 39, 42, 44, 45, 47, 50, 53, 56,
          57, 60, 61, 62, 65, 66, 69, 71, 71, 73, 75, 76, 76, 78, 81, 82,
          85, 85, 86, 87, 89, 92, 93, 93, 94, 97, 98, 99,102,103,105,108},
        {  6,  7,  7,  8,  9,  9, 11, 14, 17, 17, 19, 20, 20, 20, 23, 24,
          26, 26, 29, 29, 30, 33, 36, 37, 40, 42, 42, 43, 44, 47, 49, 51,
          52, 55, 55, 55, 58, 61, 63, 63, 64, 67, 67, 70, 73, 74, 76, 79,
          80, 83, 84, 86, 88, 90, 90, 93, 96, 96, 97,100,100,102,105,108},
        {  8,  8, 10, 13, 13, 15, 17, 18, 21, 21, 21, 23, 26, 26, 27, 29,
          31, 32, 34, 36, 39, 39, 40, 40, 41, 41, 41, 41, 43, 43, 45, 45,
          48, 51, 53, 56, 58, 59, 59, 62, 64, 67, 67, 68, 68, 70, 73, 76,
          79, 79, 82, 82, 85, 87, 88, 91, 92, 95, 98,101,103,105,106,108},
        {  3,  5,  8,  8,  8,  8,  9, 10, 11, 13, 16, 17, 20, 21, 23, 25,
          25, 28, 31, 33, 33, 35, 35, 37, 37, 37, 37, 39, 39, 42, 43, 44,
          46, 47, 50, 50, 51, 52, 53, 56, 56, 57, 58, 58, 61, 63, 64, 67,
          69, 69, 72, 74, 75, 77, 79, 79, 82, 82, 85, 88, 88, 89, 90, 90},
        {  5,  7,  9, 11, 11, 12, 13, 14, 17, 19, 19, 21, 24, 25, 27, 30,
          30, 32, 32, 32, 34, 34, 35, 37, 40, 40, 41, 42, 44, 47, 47, 50,
          50, 53, 54, 54, 55, 56, 56, 58, 58, 60, 60, 60, 60, 61, 62, 64,
          66, 67, 67, 69, 70, 72, 74, 76, 76, 77, 77, 79, 81, 83, 84, 87},
    },
};

/* -----------------------------------------------------------------------------
 * Variants
 * -----------------------------------------------------------------------------
 */

/* Every variant keeps the predictor round, the large diamond until the center
 * wins and the small diamond of the specification. The extensions add points
 * to the predictor round or run in a fixed order after the first descent. */
typedef struct {
    const char *name;
    int         oracle;
    int         neighbor_coloc;
    int         second_start;
    int         second_zero;
    int         escape_radius;
    int         extension;
} variant_t;

static const variant_t variants[] = {
    /* name                          oracle  coloc  second  zero  escape  ext */
    { "baseline",                    0,      0,     0,      0,    0,      0 },
    { "oracle",                      1,      0,     0,      0,    0,      0 },
    { "ext1 right, lower co-located",0,      1,     0,      0,    0,      1 },
    { "ext2 second start",           0,      0,     1,      0,    0,      1 },
    { "ext1 + ext2",                 0,      1,     1,      0,    0,      1 },
    { "ext2 with zero as start",     0,      0,     1,      1,    0,      1 },
    { "ext1 + ext2 + escape 8",      0,      1,     1,      0,    8,      1 },
};

#define VARIANTS  ((int)(sizeof variants / sizeof variants[0]))
#define BASELINE  0

/* -----------------------------------------------------------------------------
 * Pictures
 * -----------------------------------------------------------------------------
 */

/* Frames are kept padded with the nearest picture sample, so every window
 * point reads without clamping. */
static uint16_t frame_data[FRAMES][(HEIGHT + 2 * PAD) * STRIDE];

static const uint16_t *frame_origin(int frame)
{
    return frame_data[frame] + PAD * STRIDE + PAD;
}

static int clamp(int value, int low, int high)
{
    return value < low ? low : value > high ? high : value;
}

/* Frames go through the model's loader, so the study reads the samples that
 * the model and the testbench read. */
static int load_sequence(const char *path)
{
    int frame, x, y;

    for (frame = 0; frame < FRAMES; frame++) {
        if (kme_model_load(KME_PIC_CUR, path, frame, WIDTH, HEIGHT, 0) != 0) {
            fprintf(stderr, "quality_study: cannot read frame %d of %s\n",
                    frame, path);
            return -1;
        }
        for (y = -PAD; y < HEIGHT + PAD; y++)
            for (x = -PAD; x < WIDTH + PAD; x++)
                frame_data[frame][(y + PAD) * STRIDE + x + PAD] = (uint16_t)
                    kme_model_sample(KME_PIC_CUR, clamp(x, 0, WIDTH - 1),
                                     clamp(y, 0, HEIGHT - 1));
    }
    return 0;
}

/* -----------------------------------------------------------------------------
 * Search
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int x;
    int y;
} vector_t;

typedef struct {
    int      x;
    int      y;
    unsigned cost;
} point_t;

typedef struct {
    const uint16_t *cur;
    const uint16_t *ref;
    const unsigned *table;
    int             bx;
    int             by;
    vector_t        pmv;
    int             evaluated;
    int             distinct;
    unsigned char   visited[POINTS];
} search_t;

static const int large_offsets[8][2] = {
    { 0, -2}, {-1, -1}, { 1, -1}, {-2,  0},
    { 2,  0}, {-1,  1}, { 1,  1}, { 0,  2}
};

static const int small_offsets[4][2] = {
    { 0, -1}, {-1,  0}, { 1,  0}, { 0,  1}
};

static const int escape_offsets[8][2] = {
    { 0, -1}, {-1, -1}, { 1, -1}, {-1,  0},
    { 1,  0}, {-1,  1}, { 1,  1}, { 0,  1}
};

static unsigned vector_cost(const search_t *s, int px, int py)
{
    int dx = abs(px - s->pmv.x);
    int dy = abs(py - s->pmv.y);

    return s->table[dx > TABLE_MAX ? TABLE_MAX : dx] +
           s->table[dy > TABLE_MAX ? TABLE_MAX : dy];
}

/* SAD that stops after the row where the sum reaches limit */
static unsigned block_sad(const search_t *s, int px, int py, unsigned limit)
{
    const uint16_t *cur = s->cur + s->by * STRIDE + s->bx;
    const uint16_t *ref = s->ref + (s->by + py) * STRIDE + s->bx + px;
    unsigned        sum = 0;
    int             i, j;

    for (i = 0; i < BLOCK; i++) {
        for (j = 0; j < BLOCK; j++) {
            int diff = (int)cur[j] - (int)ref[j];
            sum += (unsigned)(diff < 0 ? -diff : diff);
        }
        if (sum >= limit)
            break;
        cur += STRIDE;
        ref += STRIDE;
    }
    return sum;
}

static int in_window(int px, int py)
{
    return abs(px) <= RANGE_X && abs(py) <= RANGE_Y;
}

/* Every evaluation is counted, and so is every point seen for the first time */
static void evaluate(search_t *s, int px, int py, point_t *point)
{
    int index = (py + RANGE_Y) * (2 * RANGE_X + 1) + px + RANGE_X;

    s->evaluated++;
    if (!s->visited[index]) {
        s->visited[index] = 1;
        s->distinct++;
    }
    point->x = px;
    point->y = py;
    point->cost = block_sad(s, px, py, 0xFFFFFFFFu) + vector_cost(s, px, py);
}

/* Large rounds until the center wins, then small rounds, CAP rounds at most */
static void descend(search_t *s, point_t *best)
{
    int iterations = 0;
    int large = 1;
    int k;

    while (iterations < CAP) {
        const int (*offsets)[2] = large ? large_offsets : small_offsets;
        int       offset_count = large ? 8 : 4;
        int       center_x = best->x;
        int       center_y = best->y;
        int       moved = 0;

        for (k = 0; k < offset_count; k++) {
            int     px = center_x + offsets[k][0];
            int     py = center_y + offsets[k][1];
            point_t point;

            if (!in_window(px, py))
                continue;
            evaluate(s, px, py, &point);
            if (point.cost < best->cost) {
                *best = point;
                moved = 1;
            }
        }
        iterations++;

        if (!moved) {
            if (!large)
                return;
            large = 0;
        }
    }
}

/* Minimum cost over the window, the first in raster order on equal cost */
static point_t exhaustive(const search_t *s)
{
    point_t best;
    int     px, py;

    best.x = 0;
    best.y = 0;
    best.cost = 0xFFFFFFFFu;
    for (py = -RANGE_Y; py <= RANGE_Y; py++) {
        for (px = -RANGE_X; px <= RANGE_X; px++) {
            unsigned motion = vector_cost(s, px, py);
            unsigned sad;

            if (motion >= best.cost)
                continue;
            sad = block_sad(s, px, py, best.cost - motion);
            if (sad + motion < best.cost) {
                best.x = px;
                best.y = py;
                best.cost = sad + motion;
            }
        }
    }
    return best;
}

/* -----------------------------------------------------------------------------
 * Jobs
 * -----------------------------------------------------------------------------
 */
enum { LEFT, ABOVE, ABOVE_RIGHT };

typedef vector_t field_t[REF_N][ROWS][COLUMNS];

typedef struct {
    int      ref;
    int      bx;
    int      by;
    vector_t mv;
    vector_t exhaustive_mv;
    unsigned cost;
    unsigned exhaustive_cost;
    int      evaluated;
    int      distinct;
} record_t;

typedef struct {
    int             variant;
    int             cur;
    int             ref_count;
    int             refs[REF_N];
    int             coloc;
    const unsigned *table;
    const field_t  *field_in;
    field_t        *field_out;
    int             count;
    record_t        records[BLOCKS * REF_N];
} job_t;

static int median3(int a, int b, int c)
{
    if (a > b) {
        int t = a;
        a = b;
        b = t;
    }
    if (b > c)
        b = c;
    return a > b ? a : b;
}

/* The above-right block that starts a CTU column belongs to the next CTU,
 * except from the top block row of a CTU. */
static int neighbor_available(int which, int bx, int by)
{
    int next_ctu = (bx + BLOCK) % CTU_SIZE == 0 && by % CTU_SIZE != 0;

    switch (which) {
    case LEFT:
        return bx > 0;
    case ABOVE:
        return by > 0;
    default:
        return by > 0 && bx + BLOCK < WIDTH && !next_ctu;
    }
}

/* A predictor equal to zero or to an earlier one is left out. Dropping it
 * against the kept list alone matches the specification's rule, because every
 * predictor dropped earlier equals zero or a kept one. */
static void add_predictor(vector_t *list, int *count, vector_t vector)
{
    int k;

    if (vector.x == 0 && vector.y == 0)
        return;
    for (k = 0; k < *count; k++)
        if (list[k].x == vector.x && list[k].y == vector.y)
            return;
    list[(*count)++] = vector;
}

static void search_record(job_t *job, field_t grid, int bx, int by, int ref)
{
    static const int place[3][2] = { {-1, 0}, {0, -1}, {1, -1} };
    const variant_t *variant = &variants[job->variant];
    search_t        *s = (search_t *)calloc(1, sizeof *s);
    record_t        *record = &job->records[job->count++];
    vector_t         neighbor[3];
    vector_t         predictors[MAX_PREDICTORS];
    point_t          round_points[MAX_PREDICTORS + 1];
    int              predictor_count = 0;
    int              round_count = 0;
    int              ux = bx / BLOCK;
    int              uy = by / BLOCK;
    point_t          best, round_best, reference;
    int              k;

    if (s == NULL) {
        fprintf(stderr, "quality_study: out of memory\n");
        exit(2);
    }

    /* spatial predictors and pmv */
    for (k = LEFT; k <= ABOVE_RIGHT; k++) {
        neighbor[k].x = 0;
        neighbor[k].y = 0;
        if (neighbor_available(k, bx, by)) {
            neighbor[k] = grid[ref][uy + place[k][1]][ux + place[k][0]];
            add_predictor(predictors, &predictor_count, neighbor[k]);
        }
    }
    if (job->coloc)
        add_predictor(predictors, &predictor_count,
                      (*job->field_in)[ref][uy][ux]);

    s->cur = frame_origin(job->cur);
    s->ref = frame_origin(job->refs[ref]);
    s->table = job->table;
    s->bx = bx;
    s->by = by;
    s->pmv.x = median3(neighbor[0].x, neighbor[1].x, neighbor[2].x);
    s->pmv.y = median3(neighbor[0].y, neighbor[1].y, neighbor[2].y);
    reference = exhaustive(s);

    /* extra predictors */
    if (job->coloc && variant->neighbor_coloc) {
        if (ux + 1 < COLUMNS)
            add_predictor(predictors, &predictor_count,
                          (*job->field_in)[ref][uy][ux + 1]);
        if (uy + 1 < ROWS)
            add_predictor(predictors, &predictor_count,
                          (*job->field_in)[ref][uy + 1][ux]);
    }
    if (variant->oracle) {
        vector_t vector;

        vector.x = reference.x;
        vector.y = reference.y;
        add_predictor(predictors, &predictor_count, vector);
    }

    /* predictor round */
    evaluate(s, 0, 0, &best);
    round_points[round_count++] = best;
    for (k = 0; k < predictor_count; k++) {
        point_t point;

        if (!in_window(predictors[k].x, predictors[k].y))
            continue;
        evaluate(s, predictors[k].x, predictors[k].y, &point);
        round_points[round_count++] = point;
        if (point.cost < best.cost)
            best = point;
    }
    round_best = best;

    /* diamond rounds */
    descend(s, &best);

    /* The cheapest round point more than two samples from the round's winner
     * in x or y starts a second descent with a CAP of its own. Zero takes
     * part only where the variant says so. The second end replaces the
     * result only when it costs strictly less. */
    if (variant->second_start) {
        point_t second;
        int     found = 0;

        for (k = variant->second_zero ? 0 : 1; k < round_count; k++) {
            if (abs(round_points[k].x - round_best.x) <= 2 &&
                abs(round_points[k].y - round_best.y) <= 2)
                continue;
            if (!found || round_points[k].cost < second.cost) {
                second = round_points[k];
                found = 1;
            }
        }
        if (found) {
            descend(s, &second);
            if (second.cost < best.cost)
                best = second;
        }
    }

    /* Eight points at the radius around the result, and a new descent from
     * the cheapest when it beats the result */
    if (variant->escape_radius > 0) {
        point_t escape = best;

        for (k = 0; k < 8; k++) {
            int     px = best.x + variant->escape_radius * escape_offsets[k][0];
            int     py = best.y + variant->escape_radius * escape_offsets[k][1];
            point_t point;

            if (!in_window(px, py))
                continue;
            evaluate(s, px, py, &point);
            if (point.cost < escape.cost)
                escape = point;
        }
        if (escape.cost < best.cost) {
            descend(s, &escape);
            best = escape;
        }
    }

    grid[ref][uy][ux].x = best.x;
    grid[ref][uy][ux].y = best.y;
    (*job->field_out)[ref][uy][ux] = grid[ref][uy][ux];

    record->ref = ref;
    record->bx = bx;
    record->by = by;
    record->mv = grid[ref][uy][ux];
    record->cost = best.cost;
    record->exhaustive_mv.x = reference.x;
    record->exhaustive_mv.y = reference.y;
    record->exhaustive_cost = reference.cost;
    record->evaluated = s->evaluated;
    record->distinct = s->distinct;
    free(s);
}

/* CTUs, blocks and references in record order */
static void run_job(job_t *job)
{
    static field_t grid;
    int            ctu_x, ctu_y, bx, by, ref;

    memset(grid, 0, sizeof grid);
    memset(job->field_out, 0, sizeof *job->field_out);
    job->count = 0;
    for (ctu_y = 0; ctu_y < HEIGHT; ctu_y += CTU_SIZE)
    for (ctu_x = 0; ctu_x < WIDTH; ctu_x += CTU_SIZE)
    for (by = ctu_y; by < ctu_y + CTU_SIZE && by < HEIGHT; by += BLOCK)
    for (bx = ctu_x; bx < ctu_x + CTU_SIZE && bx < WIDTH; bx += BLOCK)
    for (ref = 0; ref < job->ref_count; ref++)
        search_record(job, grid, bx, by, ref);
}

/* -----------------------------------------------------------------------------
 * Chains of jobs
 * -----------------------------------------------------------------------------
 */
static field_t fields[2];

/* The quality rows search frame f against frame f - 1 for f from 1 to 5,
 * with the co-located predictor from the previous job's field from the
 * second job on. The two-reference chain adds frame f - 2 as reference 1,
 * for f from 2 to 5. */
static int run_chain(job_t *jobs, int variant, int sequence, int two_ref)
{
    int first = two_ref ? 2 : 1;
    int count = 0;
    int frame;

    for (frame = first; frame < FRAMES; frame++, count++) {
        job_t *job = &jobs[count];

        job->variant = variant;
        job->cur = frame;
        job->ref_count = two_ref ? 2 : 1;
        job->refs[0] = frame - 1;
        job->refs[1] = two_ref ? frame - 2 : frame - 1;
        job->coloc = frame > first;
        job->table = row_tables[sequence][frame - 1];
        job->field_in = &fields[(count + 1) % 2];
        job->field_out = &fields[count % 2];
        run_job(job);
    }
    return count;
}

typedef struct {
    double figure;
    double evaluated;
    double distinct;
} result_t;

static result_t chain_result(const job_t *jobs, int count)
{
    result_t result;
    double   cost = 0.0, best = 0.0, evaluated = 0.0, distinct = 0.0;
    int      records = 0;
    int      j, i;

    for (j = 0; j < count; j++) {
        for (i = 0; i < jobs[j].count; i++) {
            cost += jobs[j].records[i].cost;
            best += jobs[j].records[i].exhaustive_cost;
            evaluated += jobs[j].records[i].evaluated;
            distinct += jobs[j].records[i].distinct;
            records++;
        }
    }
    result.figure = cost / best;
    result.evaluated = evaluated / records;
    result.distinct = distinct / records;
    return result;
}

/* -----------------------------------------------------------------------------
 * Check against the model
 * -----------------------------------------------------------------------------
 */

/* The model runs the same jobs on its own field chain. Returns the number of
 * records whose vector or cost differs plus the number of jobs whose
 * exhaustive mean differs, or -1 when the model refuses a job. */
static int check_model(const char *path, const job_t *jobs, int count,
                       double *model_figure)
{
    double model_cost = 0.0, model_best = 0.0;
    int    mismatches = 0;
    int    j, i, ux, uy, ref;

    for (j = 0; j < count; j++) {
        const job_t *job = &jobs[j];
        double       study_mean = 0.0;
        double       model_mean;
        int          records;

        if (kme_model_load(KME_PIC_CUR, path, job->cur, WIDTH, HEIGHT, 0) ||
            kme_model_load(KME_PIC_REF0, path, job->refs[0], WIDTH, HEIGHT,
                           0) ||
            kme_model_load(KME_PIC_REF1, path, job->refs[1], WIDTH, HEIGHT,
                           0))
            return -1;
        for (i = 0; i < TABLE_N; i++)
            kme_model_set_cost(i, (int)job->table[i]);

        /* field of the model's previous job */
        if (job->coloc) {
            static int previous[REF_N][ROWS][COLUMNS][2];

            for (uy = 0; uy < ROWS; uy++)
                for (ux = 0; ux < COLUMNS; ux++)
                    for (ref = 0; ref < REF_N; ref++) {
                        previous[ref][uy][ux][0] =
                            kme_model_field_out(ux, uy, ref, 0);
                        previous[ref][uy][ux][1] =
                            kme_model_field_out(ux, uy, ref, 1);
                    }
            kme_model_clear_field();
            for (uy = 0; uy < ROWS; uy++)
                for (ux = 0; ux < COLUMNS; ux++)
                    for (ref = 0; ref < REF_N; ref++)
                        kme_model_set_field(ux, uy, ref,
                                            previous[ref][uy][ux][0],
                                            previous[ref][uy][ux][1]);
        }

        records = kme_model_run(BLOCK, job->ref_count == 2, RANGE_X, RANGE_Y,
                                CAP, 0, 1, job->coloc, 0);
        if (records != job->count)
            return -1;

        /* vector and cost of every record */
        for (i = 0; i < records; i++) {
            const record_t *record = &job->records[i];
            int             w0, w1, w2, w3;
            int             mvx, mvy;
            unsigned        cost;

            kme_model_record(i, &w0, &w1, &w2, &w3);
            mvx = (int)(int8_t)(uint8_t)((unsigned)w1 >> 24);
            mvy = (int)(int8_t)(uint8_t)((unsigned)w2 & 0xFFu);
            cost = (unsigned)w3 & 0x7FFFFFu;
            mismatches += mvx != record->mv.x || mvy != record->mv.y ||
                          cost != record->cost;
            model_cost += cost;
            study_mean += record->exhaustive_cost;
        }

        /* exhaustive mean of the job */
        model_mean = kme_model_exhaustive_mean_cost();
        study_mean /= records;
        mismatches += model_mean < study_mean - 1e-9 ||
                      model_mean > study_mean + 1e-9;
        model_best += model_mean * records;
    }
    *model_figure = model_cost / model_best;
    return mismatches;
}

/* -----------------------------------------------------------------------------
 * Block classes of the testsrc2 pan
 * -----------------------------------------------------------------------------
 */
enum { CLASS_PAN, CLASS_ANIMATION, CLASS_NOISE, CLASSES };

static const char *const class_names[CLASSES] = {
    "moves with the pan", "source animation", "noise tiles"
};

/* The crop moves 4 samples right and 3 down a frame, and its row offset is
 * rounded down to even, so the pan vector of frame f is (4, 2) or (4, 4). */
static vector_t pan_vector(int frame)
{
    vector_t vector;

    vector.x = 4;
    vector.y = (3 * frame) / 2 * 2 - (3 * (frame - 1)) / 2 * 2;
    return vector;
}

static int noise_block(int frame, int bx, int by)
{
    const uint16_t *cur = frame_origin(frame);
    int             x, y;

    for (y = by; y < by + BLOCK; y++) {
        for (x = bx; x < bx + BLOCK; x++) {
            int value = cur[y * STRIDE + x];

            if (abs(value - cur[y * STRIDE + x - 1]) > NOISE_STEP &&
                abs(value - cur[y * STRIDE + x + 1]) > NOISE_STEP &&
                abs(value - cur[(y - 1) * STRIDE + x]) > NOISE_STEP &&
                abs(value - cur[(y + 1) * STRIDE + x]) > NOISE_STEP)
                return 1;
        }
    }
    return 0;
}

static int block_class(const job_t *job, const record_t *record)
{
    search_t s;
    vector_t pan = pan_vector(job->cur);

    if (noise_block(job->cur, record->bx, record->by))
        return CLASS_NOISE;
    memset(&s, 0, sizeof s);
    s.cur = frame_origin(job->cur);
    s.ref = frame_origin(job->refs[0]);
    s.bx = record->bx;
    s.by = record->by;
    return block_sad(&s, pan.x, pan.y, 0xFFFFFFFFu) == 0 ? CLASS_PAN :
           CLASS_ANIMATION;
}

typedef struct {
    int    records[CLASSES];
    int    missed[CLASSES];
    double excess[CLASSES];
    double exhaustive[CLASSES];
    double chance;
    int    chance_records;
    double total;
} split_t;

/* A noise block whose exhaustive vector is not the pan vector counts as a
 * chance match. */
static split_t class_split(const job_t *jobs, int count)
{
    split_t split;
    int     j, i;

    memset(&split, 0, sizeof split);
    for (j = 0; j < count; j++) {
        vector_t pan = pan_vector(jobs[j].cur);

        for (i = 0; i < jobs[j].count; i++) {
            const record_t *record = &jobs[j].records[i];
            int             kind = block_class(&jobs[j], record);
            double          excess = (double)record->cost -
                                     (double)record->exhaustive_cost;

            split.records[kind]++;
            split.missed[kind] += excess > 0.0;
            split.excess[kind] += excess;
            split.exhaustive[kind] += record->exhaustive_cost;
            split.total += excess;
            if (kind == CLASS_NOISE && (record->exhaustive_mv.x != pan.x ||
                                        record->exhaustive_mv.y != pan.y)) {
                split.chance += excess;
                split.chance_records++;
            }
        }
    }
    return split;
}

static double share(double part, double whole)
{
    return whole > 0.0 ? part / whole : 0.0;
}

/* -----------------------------------------------------------------------------
 * Report
 * -----------------------------------------------------------------------------
 */
static job_t    jobs[JOBS];
static job_t    baseline_pan[JOBS];
static result_t one_ref[VARIANTS][SEQUENCES];
static result_t two_ref[VARIANTS][SEQUENCES];
static split_t  splits[VARIANTS];
static int      mismatches[SEQUENCES][2];
static double   model_figures[SEQUENCES][2];
static double   job_cost[SEQUENCES][JOBS];
static double   job_exhaustive[SEQUENCES][JOBS];

static void print_baseline(void)
{
    int sequence, j;

    printf("1. Baseline against the model and the quality rows\n\n");
    printf("   %-15s %-8s %10s %10s %8s\n", "sequence", "frame", "mean cost",
           "exhaustive", "ratio");
    for (sequence = 0; sequence < SEQUENCES; sequence++)
        for (j = 0; j < JOBS; j++)
            printf("   %-15s %-8d %10.1f %10.1f %8.3f\n",
                   sequence_names[sequence], j + 1, job_cost[sequence][j],
                   job_exhaustive[sequence][j],
                   job_cost[sequence][j] / job_exhaustive[sequence][j]);
    printf("\n   %-15s %8s %8s %8s %12s %12s\n", "sequence", "study",
           "model", "row", "mismatches", "two-ref mism");
    for (sequence = 0; sequence < SEQUENCES; sequence++)
        printf("   %-15s %8.4f %8.4f %8.3f %12d %12d\n",
               sequence_names[sequence], one_ref[BASELINE][sequence].figure,
               model_figures[sequence][0], row_figures[sequence],
               mismatches[sequence][0], mismatches[sequence][1]);
    printf("\n");
}

static void print_results(const char *title, result_t results[][SEQUENCES])
{
    int variant, sequence;

    printf("%s\n\n", title);
    printf("   %-30s", "variant");
    for (sequence = 0; sequence < SEQUENCES; sequence++)
        printf(sequence + 1 < SEQUENCES ? " %-22s" : " %s",
               sequence_names[sequence]);
    printf("\n   %-30s", "");
    for (sequence = 0; sequence < SEQUENCES; sequence++)
        printf(" %7s %6s %7s", "figure", "evals", "points");
    printf("\n");
    for (variant = 0; variant < VARIANTS; variant++) {
        printf("   %-30s", variants[variant].name);
        for (sequence = 0; sequence < SEQUENCES; sequence++)
            printf(" %7.4f %6.2f %7.2f", results[variant][sequence].figure,
                   results[variant][sequence].evaluated,
                   results[variant][sequence].distinct);
        printf("\n");
    }
    printf("\n");
}

static void print_split(void)
{
    const split_t *base = &splits[BASELINE];
    double         exhaustive = 0.0;
    int            kind, variant;

    printf("4. Excess over the exhaustive search by block class, pan, one "
           "reference\n\n");
    printf("   Baseline, %d records of frames 1 to 5, total excess %.0f. The "
           "figure column\n   is the class's own ratio, and the without "
           "column the pan's figure with\n   that class at the exhaustive "
           "cost.\n\n", JOBS * BLOCKS, base->total);
    for (kind = 0; kind < CLASSES; kind++)
        exhaustive += base->exhaustive[kind];
    printf("   %-22s %8s %8s %10s %8s %8s %8s\n", "class", "records",
           "missed", "excess", "share", "figure", "without");
    for (kind = 0; kind < CLASSES; kind++)
        printf("   %-22s %8d %8d %10.0f %8.3f %8.4f %8.4f\n",
               class_names[kind], base->records[kind], base->missed[kind],
               base->excess[kind], share(base->excess[kind], base->total),
               (base->exhaustive[kind] + base->excess[kind]) /
               base->exhaustive[kind],
               (exhaustive + base->total - base->excess[kind]) / exhaustive);
    printf("   %-22s %8d %8s %10.0f %8.3f %8s %8.4f\n",
           "chance match in noise", base->chance_records, "", base->chance,
           share(base->chance, base->total), "",
           (exhaustive + base->total - base->chance) / exhaustive);

    printf("\n   Excess by class and variant\n\n");
    printf("   %-30s %10s %10s %10s %10s %10s\n", "variant", "pan",
           "animation", "noise", "chance", "total");
    for (variant = 0; variant < VARIANTS; variant++)
        printf("   %-30s %10.0f %10.0f %10.0f %10.0f %10.0f\n",
               variants[variant].name, splits[variant].excess[CLASS_PAN],
               splits[variant].excess[CLASS_ANIMATION],
               splits[variant].excess[CLASS_NOISE], splits[variant].chance,
               splits[variant].total);
    printf("\n");
}

static void print_worst(void)
{
    int used[JOBS][BLOCKS];
    int n, j, i;

    memset(used, 0, sizeof used);
    printf("5. The %d baseline searches of the pan that miss the exhaustive "
           "cost the most\n\n", WORST_COUNT);
    printf("   %-5s %5s %5s  %-18s %10s %10s %10s %10s\n", "frame", "x", "y",
           "class", "vector", "exhaustive", "cost", "excess");
    for (n = 0; n < WORST_COUNT; n++) {
        const record_t *worst = NULL;
        int             worst_job = 0, worst_index = 0;
        char            found[16], best[16];

        for (j = 0; j < JOBS; j++) {
            for (i = 0; i < baseline_pan[j].count; i++) {
                const record_t *record = &baseline_pan[j].records[i];

                if (used[j][i])
                    continue;
                if (worst == NULL ||
                    record->cost - record->exhaustive_cost >
                    worst->cost - worst->exhaustive_cost) {
                    worst = record;
                    worst_job = j;
                    worst_index = i;
                }
            }
        }
        used[worst_job][worst_index] = 1;
        snprintf(found, sizeof found, "(%d, %d)", worst->mv.x, worst->mv.y);
        snprintf(best, sizeof best, "(%d, %d)", worst->exhaustive_mv.x,
                 worst->exhaustive_mv.y);
        printf("   %-5d %5d %5d  %-18s %10s %10s %10u %10u\n",
               baseline_pan[worst_job].cur, worst->bx, worst->by,
               class_names[block_class(&baseline_pan[worst_job], worst)],
               found, best, worst->cost,
               worst->cost - worst->exhaustive_cost);
    }
    printf("\n");
}

/* Extra evaluations are taken from the two-reference chain, each sequence on
 * its own, against the baseline. */
static void print_verdict(void)
{
    int variant, sequence;

    printf("6. Extensions against the target (%.2f on every sequence) and the "
           "limit\n   (%.0f extra evaluations a search, 16x16, two "
           "references)\n\n", TARGET, EXTRA_LIMIT);
    printf("   %-30s %10s %10s %8s %8s\n", "variant", "worst fig",
           "max extra", "target", "limit");
    for (variant = 0; variant < VARIANTS; variant++) {
        double worst = 0.0, extra = 0.0;

        if (!variants[variant].extension)
            continue;
        for (sequence = 0; sequence < SEQUENCES; sequence++) {
            double more = two_ref[variant][sequence].evaluated -
                          two_ref[BASELINE][sequence].evaluated;

            if (one_ref[variant][sequence].figure > worst)
                worst = one_ref[variant][sequence].figure;
            if (more > extra)
                extra = more;
        }
        printf("   %-30s %10.4f %10.2f %8s %8s\n", variants[variant].name,
               worst, extra, worst <= TARGET ? "met" : "missed",
               extra <= EXTRA_LIMIT ? "within" : "over");
    }
    printf("\n");
}

/* -----------------------------------------------------------------------------
 * Main
 * -----------------------------------------------------------------------------
 */
int main(int argc, char **argv)
{
    char path[1024];
    int  sequence, variant, count, j, i;
    int  failed = 0;

    if (argc != 2) {
        fprintf(stderr, "usage: quality_study INPUT_DIR\n");
        return 2;
    }

    for (sequence = 0; sequence < SEQUENCES; sequence++) {
        snprintf(path, sizeof path, "%s/%s_352x288_8.raw", argv[1],
                 sequence_names[sequence]);
        if (load_sequence(path) != 0)
            return 2;

        /* one reference, as in the quality rows */
        for (variant = 0; variant < VARIANTS; variant++) {
            count = run_chain(jobs, variant, sequence, 0);
            one_ref[variant][sequence] = chain_result(jobs, count);
            if (sequence == PAN)
                splits[variant] = class_split(jobs, count);
            if (variant != BASELINE)
                continue;
            mismatches[sequence][0] = check_model(path, jobs, count,
                                                  &model_figures[sequence][0]);
            for (j = 0; j < count; j++) {
                job_cost[sequence][j] = 0.0;
                job_exhaustive[sequence][j] = 0.0;
                for (i = 0; i < jobs[j].count; i++) {
                    job_cost[sequence][j] += jobs[j].records[i].cost;
                    job_exhaustive[sequence][j] +=
                        jobs[j].records[i].exhaustive_cost;
                }
                job_cost[sequence][j] /= jobs[j].count;
                job_exhaustive[sequence][j] /= jobs[j].count;
            }
            if (sequence == PAN)
                memcpy(baseline_pan, jobs, sizeof jobs);
        }

        /* two references */
        for (variant = 0; variant < VARIANTS; variant++) {
            count = run_chain(jobs, variant, sequence, 1);
            two_ref[variant][sequence] = chain_result(jobs, count);
            if (variant == BASELINE)
                mismatches[sequence][1] =
                    check_model(path, jobs, count,
                                &model_figures[sequence][1]);
        }

        failed |= mismatches[sequence][0] != 0 ||
                  mismatches[sequence][1] != 0;
        failed |= one_ref[BASELINE][sequence].figure <
                  row_figures[sequence] - 0.0005 ||
                  one_ref[BASELINE][sequence].figure >
                  row_figures[sequence] + 0.0005;
    }

    /* The pan's classes need its frames, which the last sequence replaced */
    snprintf(path, sizeof path, "%s/%s_352x288_8.raw", argv[1],
             sequence_names[PAN]);
    if (load_sequence(path) != 0)
        return 2;

    print_baseline();
    print_results("2. Figures and evaluations a search, one reference as in "
                  "the quality rows", one_ref);
    print_results("3. Figures and evaluations a search, two references "
                  "(frames f - 1 and f - 2)", two_ref);
    print_split();
    print_worst();
    print_verdict();

    if (failed)
        printf("The baseline does not reproduce the model or the rows' "
               "figures.\n");
    return failed;
}
