/* =============================================================================
 * test_frac_model.c : self-test of the fractional refinement model
 * =============================================================================
 */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kme_frac_model.h"
#include "kme_model.h"

/* -----------------------------------------------------------------------------
 * Reporting
 * -----------------------------------------------------------------------------
 */
static int         passed;
static int         failed;
static const char *folder;

static void check(const char *name, int ok, const char *format, ...)
{
    char    detail[256] = "";
    va_list args;

    va_start(args, format);
    vsnprintf(detail, sizeof detail, format, args);
    va_end(args);
    printf("%s  %-52s %s\n", ok ? "PASS" : "FAIL", name, detail);
    if (ok)
        passed++;
    else
        failed++;
}

/* -----------------------------------------------------------------------------
 * Random numbers
 * -----------------------------------------------------------------------------
 */
static uint32_t test_state = 24680u;

static uint32_t test_random(void)
{
    test_state ^= test_state << 13;
    test_state ^= test_state >> 17;
    test_state ^= test_state << 5;
    return test_state;
}

static int test_range(int low, int high)
{
    return low + (int)(test_random() % (uint32_t)(high - low + 1));
}

static int clip(int value, int low, int high)
{
    return value < low ? low : value > high ? high : value;
}

/* -----------------------------------------------------------------------------
 * Test pictures, kept here and loaded into the model through raw files
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int  width;
    int  height;
    int  depth;
    int *data;
} plane_t;

static plane_t planes[3];

static void plane_make(plane_t *plane, int width, int height, int depth)
{
    free(plane->data);
    plane->width = width;
    plane->height = height;
    plane->depth = depth;
    plane->data = calloc((size_t)width * height, sizeof(int));
}

static int plane_at(const plane_t *plane, int x, int y)
{
    if (x < 0)
        x = 0;
    if (x > plane->width - 1)
        x = plane->width - 1;
    if (y < 0)
        y = 0;
    if (y > plane->height - 1)
        y = plane->height - 1;
    return plane->data[y * plane->width + x];
}

static void plane_set(plane_t *plane, int x, int y, int value)
{
    plane->data[y * plane->width + x] = value;
}

static void plane_noise(plane_t *plane, int width, int height, int depth)
{
    int i;

    plane_make(plane, width, height, depth);
    for (i = 0; i < width * height; i++)
        plane->data[i] = (int)(test_random() % (1u << depth));
}

static void plane_fill(plane_t *plane, int width, int height, int depth,
                       int value)
{
    int i;

    plane_make(plane, width, height, depth);
    for (i = 0; i < width * height; i++)
        plane->data[i] = value;
}

/* Box-filtered noise at four times the resolution, decimated with a
 * quarter-sample offset, so that the true motion is fractional */
static void plane_fractional(plane_t *plane, const int *fine, int fine_width,
                             int width, int height, int depth, int ox,
                             int oy)
{
    int x, y;

    plane_make(plane, width, height, depth);
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            plane_set(plane, x, y,
                      fine[(4 * y + oy) * fine_width + 4 * x + ox]);
}

static int *fine_noise(int width, int height, int depth, int radius)
{
    int *white = malloc(sizeof(int) * (size_t)width * height);
    int *out = malloc(sizeof(int) * (size_t)width * height);
    int *rows = malloc(sizeof(int) * (size_t)width * height);
    int  maximum = (1 << depth) - 1;
    int  span = 2 * radius + 1;
    int  x, y, k;

    for (k = 0; k < width * height; k++)
        white[k] = (int)(test_random() % 256u);
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++) {
            int sum = 0;

            for (k = -radius; k <= radius; k++)
                sum += white[y * width + clip(x + k, 0, width - 1)];
            rows[y * width + x] = sum;
        }
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++) {
            int sum = 0;
            int value;

            for (k = -radius; k <= radius; k++)
                sum += rows[clip(y + k, 0, height - 1) * width + x];
            value = 128 + (sum / (span * span) - 128) * 6;
            out[y * width + x] = clip(value, 0, 255) * maximum / 255;
        }
    free(white);
    free(rows);
    return out;
}

static int write_plane(const char *path, const plane_t *plane)
{
    FILE *file = fopen(path, "wb");
    int   frame, i;

    if (file == NULL)
        return -1;
    for (frame = 0; frame < 2; frame++) {
        for (i = 0; i < plane->width * plane->height; i++) {
            unsigned value = frame == 0 ? 0xFFFFu : (unsigned)plane->data[i];

            if (plane->depth == 10) {
                value |= 0x5800u;
                fputc((int)(value & 0xFF), file);
                fputc((int)(value >> 8), file);
            } else {
                fputc((int)(value & 0xFF), file);
            }
        }
    }
    fclose(file);
    return 0;
}

/* Frame 1 of a two-frame file, frame 0 all ones and 10-bit containers with
 * bits 15:10 set, to check that the loader masks them */
static int push(int slot)
{
    char path[1024];

    snprintf(path, sizeof path, "%s/frac_plane_%d.raw", folder, slot);
    if (write_plane(path, &planes[slot]) != 0)
        return -1;
    return kme_frac_model_load(slot, path, 1, planes[slot].width,
                               planes[slot].height, planes[slot].depth == 10);
}

static int push_all(int count)
{
    int slot, bad = 0;

    for (slot = 0; slot < count; slot++)
        bad |= push(slot);
    return bad;
}

/* -----------------------------------------------------------------------------
 * Interpolation written out from the filter taps
 * -----------------------------------------------------------------------------
 */
static int64_t floor_shift(int64_t value, int amount)
{
    int64_t divisor = (int64_t)1 << amount;
    int64_t quotient = value / divisor;

    if (value % divisor != 0 && value < 0)
        quotient -= 1;
    return quotient;
}

static int64_t tap_sum(int phase, const int64_t s[8])
{
    switch (phase) {
    case 1:
        return -s[0] + 4 * s[1] - 10 * s[2] + 58 * s[3] + 17 * s[4] -
               5 * s[5] + s[6];
    case 2:
        return -s[0] + 4 * s[1] - 11 * s[2] + 40 * s[3] + 40 * s[4] -
               11 * s[5] + 4 * s[6] - s[7];
    case 3:
        return s[1] - 5 * s[2] + 17 * s[3] + 58 * s[4] - 10 * s[5] +
               4 * s[6] - s[7];
    default:
        return 0;
    }
}

/* Extremes of A and P seen by expect_pred, per bit depth */
static int64_t a_low[2], a_high[2], p_low[2], p_high[2];

static void seen_reset(void)
{
    int k;

    for (k = 0; k < 2; k++) {
        a_low[k] = p_low[k] = INT64_MAX;
        a_high[k] = p_high[k] = INT64_MIN;
    }
}

static void seen(int64_t *low, int64_t *high, int64_t value)
{
    if (value < *low)
        *low = value;
    if (value > *high)
        *high = value;
}

static int expect_pred(const plane_t *plane, int x, int y, int qx, int qy)
{
    int     depth = plane->depth;
    int     d = depth == 10;
    int     fx = ((qx % 4) + 4) % 4;
    int     fy = ((qy % 4) + 4) % 4;
    int     xi = x + (qx - fx) / 4;
    int     yi = y + (qy - fy) / 4;
    int64_t s[8], column[8], p;
    int     k, n;

    if (fx == 0 && fy == 0) {
        p = (int64_t)plane_at(plane, xi, yi) * (1 << (14 - depth));
    } else if (fy == 0) {
        for (k = 0; k < 8; k++)
            s[k] = plane_at(plane, xi + k - 3, yi);
        p = floor_shift(tap_sum(fx, s), depth - 8);
        seen(&a_low[d], &a_high[d], p);
    } else if (fx == 0) {
        for (k = 0; k < 8; k++)
            s[k] = plane_at(plane, xi, yi + k - 3);
        p = floor_shift(tap_sum(fy, s), depth - 8);
        seen(&a_low[d], &a_high[d], p);
    } else {
        for (n = 0; n < 8; n++) {
            for (k = 0; k < 8; k++)
                s[k] = plane_at(plane, xi + k - 3, yi + n - 3);
            column[n] = floor_shift(tap_sum(fx, s), depth - 8);
            seen(&a_low[d], &a_high[d], column[n]);
        }
        p = floor_shift(tap_sum(fy, column), 6);
    }
    seen(&p_low[d], &p_high[d], p);
    return (int)p;
}

static int expect_uni(int p, int depth)
{
    int64_t value = floor_shift((int64_t)p + (1 << (13 - depth)),
                                14 - depth);

    return (int)(value < 0 ? 0 : value > (1 << depth) - 1 ? (1 << depth) - 1
                                                           : value);
}

static int expect_bi(int p0, int p1, int depth)
{
    int64_t value = floor_shift((int64_t)p0 + p1 + (1 << (14 - depth)),
                                15 - depth);

    return (int)(value < 0 ? 0 : value > (1 << depth) - 1 ? (1 << depth) - 1
                                                           : value);
}

/* -----------------------------------------------------------------------------
 * SATD as the matrix product H d H
 * -----------------------------------------------------------------------------
 */
static int hadamard(int k, int l)
{
    int bits = k & l;
    int ones = 0;

    while (bits != 0) {
        ones += bits & 1;
        bits >>= 1;
    }
    return ones % 2 == 0 ? 1 : -1;
}

static int64_t tile_value(int64_t d[8][8])
{
    int64_t left[8][8];
    int64_t sum = 0;
    int     i, j, k;

    for (i = 0; i < 8; i++)
        for (j = 0; j < 8; j++) {
            left[i][j] = 0;
            for (k = 0; k < 8; k++)
                left[i][j] += hadamard(i, k) * d[k][j];
        }
    for (i = 0; i < 8; i++)
        for (j = 0; j < 8; j++) {
            int64_t entry = 0;

            for (k = 0; k < 8; k++)
                entry += left[i][k] * hadamard(k, j);
            sum += entry < 0 ? -entry : entry;
        }
    return (sum + 2) >> 2;
}

/* SATD of the block against final prediction samples, row by row */
static int64_t expect_satd(const plane_t *cur, int bx, int by, int size,
                           const int *prediction)
{
    int64_t total = 0;
    int     ty, tx, i, j;

    for (ty = 0; ty < size / 8; ty++)
        for (tx = 0; tx < size / 8; tx++) {
            int64_t d[8][8];
            int     left = bx + 8 * tx;
            int     top = by + 8 * ty;

            if (!(left < cur->width && top < cur->height))
                continue;
            for (i = 0; i < 8; i++)
                for (j = 0; j < 8; j++) {
                    int x = left + j;
                    int y = top + i;

                    d[i][j] = 0;
                    if (x < cur->width && y < cur->height)
                        d[i][j] = cur->data[y * cur->width + x] -
                                  prediction[(8 * ty + i) * size + 8 * tx + j];
                }
            total += tile_value(d);
        }
    return total;
}

static int *uni_block(const plane_t *ref, int bx, int by, int size, int qx,
                      int qy)
{
    int *out = malloc(sizeof(int) * (size_t)size * size);
    int  i, j;

    for (i = 0; i < size; i++)
        for (j = 0; j < size; j++)
            out[i * size + j] = expect_uni(
                expect_pred(ref, bx + j, by + i, qx, qy), ref->depth);
    return out;
}

static int *bi_block(int bx, int by, int size, int q0x, int q0y, int q1x,
                     int q1y)
{
    int *out = malloc(sizeof(int) * (size_t)size * size);
    int  i, j;

    for (i = 0; i < size; i++)
        for (j = 0; j < size; j++)
            out[i * size + j] = expect_bi(
                expect_pred(&planes[1], bx + j, by + i, q0x, q0y),
                expect_pred(&planes[2], bx + j, by + i, q1x, q1y),
                planes[1].depth);
    return out;
}

static int64_t uni_cost_satd(int ref, int bx, int by, int size, int qx,
                             int qy)
{
    int    *prediction = uni_block(&planes[1 + ref], bx, by, size, qx, qy);
    int64_t satd = expect_satd(&planes[0], bx, by, size, prediction);

    free(prediction);
    return satd;
}

static int64_t bi_cost_satd(int bx, int by, int size, int q0x, int q0y,
                            int q1x, int q1y)
{
    int    *prediction = bi_block(bx, by, size, q0x, q0y, q1x, q1y);
    int64_t satd = expect_satd(&planes[0], bx, by, size, prediction);

    free(prediction);
    return satd;
}

/* -----------------------------------------------------------------------------
 * Window rule, vector cost and the refinement walk
 * -----------------------------------------------------------------------------
 */
static int table[64];

static void set_table(int kind)
{
    int i;

    for (i = 0; i < 64; i++) {
        int value = 0;

        if (kind == 1)
            value = i;
        else if (kind == 2)
            value = 3 * i + i * i / 4;
        else if (kind == 3)
            value = (int)(test_random() % 65536u);
        else if (kind == 4)
            value = test_range(0, 40);
        table[i] = value;
        kme_frac_model_set_cost(i, value);
    }
}

static int64_t expect_vcost(int qx, int qy, int pmvx, int pmvy)
{
    int dx = qx - 4 * pmvx;
    int dy = qy - 4 * pmvy;

    dx = dx < 0 ? -dx : dx;
    dy = dy < 0 ? -dy : dy;
    return (int64_t)table[dx < 63 ? dx : 63] + table[dy < 63 ? dy : 63];
}

static int expect_skip(int bx, int by, int size, int rx, int ry, int qx,
                       int qy)
{
    int x0 = (bx / 64) * 64;
    int y0 = (by / 64) * 64;
    int fx = ((qx % 4) + 4) % 4;
    int fy = ((qy % 4) + 4) % 4;
    int ix = (qx - fx) / 4;
    int iy = (qy - fy) / 4;
    int first_x = bx + ix - (fx != 0 ? 3 : 0);
    int last_x = bx + ix + size - 1 + (fx != 0 ? 4 : 0);
    int first_y = by + iy - (fy != 0 ? 3 : 0);
    int last_y = by + iy + size - 1 + (fy != 0 ? 4 : 0);

    return !(first_x >= x0 - rx && last_x <= x0 + 63 + rx &&
             first_y >= y0 - ry && last_y <= y0 + 63 + ry);
}

typedef struct {
    int     qx;
    int     qy;
    int64_t satd;
    int64_t cost;
    int     fedge;
} pick_t;

static pick_t expect_refine(int ref, int bx, int by, int size, int rx, int ry,
                            int vx, int vy, int pmvx, int pmvy)
{
    static const int rounds[2][8][2] = {
        {{-2, -2}, {0, -2}, {2, -2}, {-2, 0}, {2, 0}, {-2, 2}, {0, 2}, {2, 2}},
        {{-1, -1}, {0, -1}, {1, -1}, {-1, 0}, {1, 0}, {-1, 1}, {0, 1}, {1, 1}}
    };
    pick_t best;
    int    round, k;

    best.qx = 4 * vx;
    best.qy = 4 * vy;
    best.fedge = 0;
    best.satd = uni_cost_satd(ref, bx, by, size, best.qx, best.qy);
    best.cost = best.satd + expect_vcost(best.qx, best.qy, pmvx, pmvy);

    for (round = 0; round < 2; round++) {
        int base_x = round == 0 ? 4 * vx : best.qx;
        int base_y = round == 0 ? 4 * vy : best.qy;

        for (k = 0; k < 8; k++) {
            int     qx = base_x + rounds[round][k][0];
            int     qy = base_y + rounds[round][k][1];
            int64_t satd, cost;

            if (expect_skip(bx, by, size, rx, ry, qx, qy)) {
                best.fedge = 1;
                continue;
            }
            satd = uni_cost_satd(ref, bx, by, size, qx, qy);
            cost = satd + expect_vcost(qx, qy, pmvx, pmvy);
            if (cost < best.cost) {
                best.qx = qx;
                best.qy = qy;
                best.satd = satd;
                best.cost = cost;
            }
        }
    }
    return best;
}

static int64_t expect_exhaustive(int ref, int bx, int by, int size, int rx,
                                 int ry, int vx, int vy, int pmvx, int pmvy,
                                 int *qx, int *qy)
{
    int64_t best = -1;
    int     ex, ey;

    for (ey = -3; ey <= 3; ey++)
        for (ex = -3; ex <= 3; ex++) {
            int     x = 4 * vx + ex;
            int     y = 4 * vy + ey;
            int64_t cost;

            if (expect_skip(bx, by, size, rx, ry, x, y))
                continue;
            cost = uni_cost_satd(ref, bx, by, size, x, y) +
                   expect_vcost(x, y, pmvx, pmvy);
            if (best < 0 || cost < best) {
                best = cost;
                *qx = x;
                *qy = y;
            }
        }
    return best;
}

/* -----------------------------------------------------------------------------
 * Beats
 * -----------------------------------------------------------------------------
 */
typedef struct {
    uint32_t word[4];
    int      last;
} beat_t;

static void set_field(uint32_t word[4], int msb, int lsb, int64_t value)
{
    uint64_t bits = (uint64_t)value;
    int      bit;

    for (bit = lsb; bit <= msb; bit++)
        if ((bits >> (bit - lsb)) & 1u)
            word[bit / 32] |= 1u << (bit % 32);
}

static unsigned field(const uint32_t word[4], int msb, int lsb)
{
    unsigned value = 0;
    int      bit;

    for (bit = msb; bit >= lsb; bit--)
        value = value << 1 | ((word[bit / 32] >> (bit % 32)) & 1u);
    return value;
}

static int signed_field(const uint32_t word[4], int msb, int lsb)
{
    int      width = msb - lsb + 1;
    unsigned value = field(word, msb, lsb);

    return value >= 1u << (width - 1) ? (int)value - (1 << width) : (int)value;
}

static beat_t model_beat(int index)
{
    beat_t beat;
    int    w[4], last, k;

    kme_frac_model_output(index, &w[0], &w[1], &w[2], &w[3], &last);
    for (k = 0; k < 4; k++)
        beat.word[k] = (uint32_t)w[k];
    beat.last = last;
    return beat;
}

static int same_beat(const beat_t *a, const beat_t *b)
{
    return memcmp(a->word, b->word, sizeof a->word) == 0 && a->last == b->last;
}

static int send(const beat_t *beat)
{
    return kme_frac_model_input((int)beat->word[0], (int)beat->word[1],
                                (int)beat->word[2], (int)beat->word[3],
                                beat->last);
}

/* Input record written from the field table, not through the model */
static beat_t input_record(int tag, int block, int bx, int by, int ref,
                           int mvx, int mvy, int pmvx, int pmvy, int flags)
{
    beat_t beat;

    memset(&beat, 0, sizeof beat);
    set_field(beat.word, 1, 0, 1);
    set_field(beat.word, 2, 2, ref);
    set_field(beat.word, 4, 3, block);
    set_field(beat.word, 7, 5, flags);
    set_field(beat.word, 14, 8, pmvy);
    set_field(beat.word, 31, 16, tag);
    set_field(beat.word, 43, 32, bx);
    set_field(beat.word, 55, 44, by);
    set_field(beat.word, 63, 56, mvx);
    set_field(beat.word, 71, 64, mvy);
    set_field(beat.word, 127, 120, pmvx);
    return beat;
}

static beat_t input_trailer(int tag, int status, int count)
{
    beat_t beat;

    memset(&beat, 0, sizeof beat);
    set_field(beat.word, 1, 0, 2);
    set_field(beat.word, 9, 8, status);
    set_field(beat.word, 31, 16, tag);
    set_field(beat.word, 63, 32, count);
    beat.last = 1;
    return beat;
}

static beat_t uni_beat(int tag, int block, int bx, int by, int ref, int flags,
                       const pick_t *pick)
{
    beat_t beat;

    memset(&beat, 0, sizeof beat);
    set_field(beat.word, 1, 0, 1);
    set_field(beat.word, 2, 2, ref);
    set_field(beat.word, 4, 3, block);
    set_field(beat.word, 5, 5, flags & 1);
    set_field(beat.word, 6, 6, (flags >> 1) & 1);
    set_field(beat.word, 7, 7, (flags >> 2) & 1);
    set_field(beat.word, 8, 8, pick->fedge);
    set_field(beat.word, 31, 16, tag);
    set_field(beat.word, 43, 32, bx);
    set_field(beat.word, 55, 44, by);
    set_field(beat.word, 65, 56, pick->qx);
    set_field(beat.word, 74, 66, pick->qy);
    set_field(beat.word, 97, 75, pick->satd);
    set_field(beat.word, 121, 98, pick->cost);
    return beat;
}

static beat_t bi_beat(int tag, int block, int bx, int by, int64_t satd,
                      int64_t cost)
{
    beat_t beat;

    memset(&beat, 0, sizeof beat);
    set_field(beat.word, 1, 0, 3);
    set_field(beat.word, 4, 3, block);
    set_field(beat.word, 31, 16, tag);
    set_field(beat.word, 43, 32, bx);
    set_field(beat.word, 55, 44, by);
    set_field(beat.word, 97, 75, satd);
    set_field(beat.word, 121, 98, cost);
    return beat;
}

/* Block positions in record order: CTU raster, then block raster */
static int expect_blocks(int width, int height, int size, int *xs, int *ys)
{
    int count = 0;
    int ctus_x = (width + 63) / 64;
    int ctus_y = (height + 63) / 64;
    int per_row = 64 / size;
    int ctu, k;

    for (ctu = 0; ctu < ctus_x * ctus_y; ctu++)
        for (k = 0; k < per_row * per_row; k++) {
            int x = (ctu % ctus_x) * 64 + (k % per_row) * size;
            int y = (ctu / ctus_x) * 64 + (k / per_row) * size;

            if (x < width && y < height) {
                if (xs != NULL) {
                    xs[count] = x;
                    ys[count] = y;
                }
                count++;
            }
        }
    return count;
}

/* -----------------------------------------------------------------------------
 * Job driving
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int mvx;
    int mvy;
    int pmvx;
    int pmvy;
    int flags;
} vector_t;

typedef struct {
    int       size;
    int       block;
    int       two_ref;
    int       depth;
    int       rx;
    int       ry;
    int       in_tag;
    int       out_tag;
    int       blocks;
    int      *xs;
    int      *ys;
    vector_t *vectors;
} plan_t;

static void plan_make(plan_t *plan, int size, int two_ref, int rx, int ry,
                      int in_tag, int out_tag)
{
    int count;

    plan->size = size;
    plan->block = size == 8 ? 0 : size == 16 ? 1 : size == 32 ? 2 : 3;
    plan->two_ref = two_ref;
    plan->depth = planes[0].depth;
    plan->rx = rx;
    plan->ry = ry;
    plan->in_tag = in_tag;
    plan->out_tag = out_tag;
    count = expect_blocks(planes[0].width, planes[0].height, size, NULL, NULL);
    plan->blocks = count;
    plan->xs = malloc(sizeof(int) * (size_t)count);
    plan->ys = malloc(sizeof(int) * (size_t)count);
    plan->vectors = calloc((size_t)count * 2, sizeof(vector_t));
    expect_blocks(planes[0].width, planes[0].height, size, plan->xs,
                  plan->ys);
}

static void plan_free(plan_t *plan)
{
    free(plan->xs);
    free(plan->ys);
    free(plan->vectors);
}

static int plan_records(const plan_t *plan)
{
    return plan->blocks * (plan->two_ref ? 2 : 1);
}

static beat_t plan_record(const plan_t *plan, int index)
{
    int             refs = plan->two_ref ? 2 : 1;
    int             b = index / refs;
    int             r = index % refs;
    const vector_t *v = &plan->vectors[b * 2 + r];

    return input_record(plan->in_tag, plan->block, plan->xs[b], plan->ys[b],
                        r, v->mvx, v->mvy, v->pmvx, v->pmvy, v->flags);
}

static int plan_start(const plan_t *plan)
{
    return kme_frac_model_job(plan->block, plan->two_ref, plan->depth == 10,
                              plan->rx, plan->ry, plan->in_tag,
                              plan->out_tag);
}

/* Sends every record and the done trailer. Returns the number of beats that
 * were not answered as expected. */
static int plan_feed(const plan_t *plan)
{
    int    count = plan_records(plan);
    int    bad = 0;
    int    k;
    beat_t trailer = input_trailer(plan->in_tag, 0, count);

    for (k = 0; k < count; k++) {
        beat_t beat = plan_record(plan, k);

        bad += send(&beat) != KME_FRAC_IN_KEPT;
    }
    bad += send(&trailer) != KME_FRAC_IN_DONE;
    return bad;
}

/* Expected output of the first 'blocks' blocks and a trailer of 'status' */
static beat_t *plan_expect(const plan_t *plan, int blocks, int status,
                           int *total)
{
    int     refs = plan->two_ref ? 2 : 1;
    int     per_block = refs + plan->two_ref;
    beat_t *out = calloc((size_t)blocks * per_block + 1, sizeof(beat_t));
    int     count = 0;
    int     b, r;

    for (b = 0; b < blocks; b++) {
        pick_t picks[2];

        for (r = 0; r < refs; r++) {
            const vector_t *v = &plan->vectors[b * 2 + r];

            picks[r] = expect_refine(r, plan->xs[b], plan->ys[b], plan->size,
                                     plan->rx, plan->ry, v->mvx, v->mvy,
                                     v->pmvx, v->pmvy);
            out[count++] = uni_beat(plan->out_tag, plan->block, plan->xs[b],
                                    plan->ys[b], r, v->flags, &picks[r]);
        }
        if (plan->two_ref) {
            const vector_t *v0 = &plan->vectors[b * 2];
            const vector_t *v1 = &plan->vectors[b * 2 + 1];
            int64_t satd = bi_cost_satd(plan->xs[b], plan->ys[b], plan->size,
                                        picks[0].qx, picks[0].qy, picks[1].qx,
                                        picks[1].qy);
            int64_t cost = satd +
                           expect_vcost(picks[0].qx, picks[0].qy, v0->pmvx,
                                        v0->pmvy) +
                           expect_vcost(picks[1].qx, picks[1].qy, v1->pmvx,
                                        v1->pmvy);

            out[count++] = bi_beat(plan->out_tag, plan->block, plan->xs[b],
                                   plan->ys[b], satd, cost);
        }
    }
    memset(&out[count], 0, sizeof out[count]);
    set_field(out[count].word, 1, 0, 2);
    set_field(out[count].word, 9, 8, status);
    set_field(out[count].word, 31, 16, plan->out_tag);
    set_field(out[count].word, 63, 32, count);
    out[count].last = 1;
    *total = count + 1;
    return out;
}

/* Compares the model's output with the expected beats. Returns the index
 * of the first difference, or -1. */
static int compare_output(const beat_t *want, int total, int got_total)
{
    int k;

    if (got_total != total)
        return got_total < total ? got_total : total;
    for (k = 0; k < total; k++) {
        beat_t got = model_beat(k);

        if (!same_beat(&got, &want[k]))
            return k;
    }
    return -1;
}

/* -----------------------------------------------------------------------------
 * 1. Interpolation
 * -----------------------------------------------------------------------------
 */
static void test_interpolation(void)
{
    int depth;

    seen_reset();
    for (depth = 8; depth <= 10; depth += 2) {
        int fx, fy, k, bad, edge_bad = 0;

        plane_noise(&planes[0], 64, 64, depth);
        plane_noise(&planes[1], 72, 64, depth);
        plane_noise(&planes[2], 72, 64, depth);
        check("pictures load from raw files", push_all(3) == 0,
              "%d bits, 72x64", depth);

        for (fy = 0; fy < 4; fy++)
            for (fx = 0; fx < 4; fx++) {
                char name[96];

                bad = 0;
                for (k = 0; k < 600; k++) {
                    int ref = k & 1;
                    int x = test_range(-12, 84);
                    int y = test_range(-12, 76);
                    int qx = 4 * test_range(-20, 20) + fx;
                    int qy = 4 * test_range(-20, 20) + fy;
                    int want = expect_pred(&planes[1 + ref], x, y, qx, qy);

                    if (kme_frac_model_pred_int(ref, x, y, qx, qy) != want)
                        bad++;
                }
                snprintf(name, sizeof name,
                         "interpolation %d bits phase (%d,%d)", depth, fx, fy);
                check(name, bad == 0, "600 samples, %d wrong", bad);
            }

        /* Far outside the picture every tap reads a corner sample */
        for (k = 0; k < 4; k++) {
            int x = k & 1 ? 72 + 40 : -40;
            int y = k & 2 ? 64 + 40 : -40;
            int corner = plane_at(&planes[1], x, y);
            int q;

            for (q = 0; q < 16; q++) {
                int p = kme_frac_model_pred_int(0, x, y, q & 3, q >> 2);

                if (p != corner << (14 - depth))
                    edge_bad++;
            }
        }
        check("edge replication at the four corners", edge_bad == 0,
              "%d bits, 64 predictions, %d wrong", depth, edge_bad);

        bad = 0;
        for (k = 0; k < 2000; k++) {
            int x = test_range(-8, 80);
            int y = test_range(-8, 72);
            int q0x = test_range(-40, 40), q0y = test_range(-40, 40);
            int q1x = test_range(-40, 40), q1y = test_range(-40, 40);
            int p0 = expect_pred(&planes[1], x, y, q0x, q0y);
            int p1 = expect_pred(&planes[2], x, y, q1x, q1y);

            bad += kme_frac_model_pred_uni(0, x, y, q0x, q0y) !=
                   expect_uni(p0, depth);
            bad += kme_frac_model_pred_uni(1, x, y, q1x, q1y) !=
                   expect_uni(p1, depth);
            bad += kme_frac_model_pred_bi(x, y, q0x, q0y, q1x, q1y) !=
                   expect_bi(p0, p1, depth);
        }
        check("uni and bi prediction samples", bad == 0,
              "%d bits, 6000 samples, %d wrong", depth, bad);
    }

    check("A of random pictures within range, 8 bits",
          a_low[0] >= -6120 && a_high[0] <= 22440, "[%lld, %lld]",
          (long long)a_low[0], (long long)a_high[0]);
    check("A of random pictures within range, 10 bits",
          a_low[1] >= -6138 && a_high[1] <= 22506, "[%lld, %lld]",
          (long long)a_low[1], (long long)a_high[1]);
    check("P of random pictures within range, 8 bits",
          p_low[0] >= -16830 && p_high[0] <= 33150, "[%lld, %lld]",
          (long long)p_low[0], (long long)p_high[0]);
    check("P of random pictures within range, 10 bits",
          p_low[1] >= -16880 && p_high[1] <= 33247, "[%lld, %lld]",
          (long long)p_low[1], (long long)p_high[1]);
}

/* -----------------------------------------------------------------------------
 * 2. SATD
 * -----------------------------------------------------------------------------
 */
static void test_satd(void)
{
    int depth;

    for (depth = 8; depth <= 10; depth += 2) {
        static const int sizes[4] = {8, 16, 32, 64};
        int  bad_uni = 0, bad_bi = 0, trials = 0, partial = 0;
        int  s, k;
        char name[96];

        /* 76 rows, so the last tile row is half inside the picture */
        plane_noise(&planes[0], 136, 76, depth);
        plane_noise(&planes[1], 136, 76, depth);
        plane_noise(&planes[2], 136, 76, depth);
        push_all(3);

        for (s = 0; s < 4; s++) {
            int size = sizes[s];

            for (k = 0; k < 6; k++) {
                int bx = size * test_range(0, (136 - 1) / size);
                int by = size * test_range(0, (76 - 1) / size);
                int q0x = test_range(-30, 30), q0y = test_range(-30, 30);
                int q1x = test_range(-30, 30), q1y = test_range(-30, 30);
                int64_t want;

                if (k == 0) {
                    bx = ((136 - 1) / size) * size;
                    by = ((76 - 1) / size) * size;
                }
                partial += bx + size > 136 || by + size > 76;
                want = uni_cost_satd(0, bx, by, size, q0x, q0y);
                bad_uni += kme_frac_model_direct_satd(0, bx, by, s, q0x,
                                                      q0y) != want;
                want = uni_cost_satd(1, bx, by, size, q1x, q1y);
                bad_uni += kme_frac_model_direct_satd(1, bx, by, size, q1x,
                                                      q1y) != want;
                want = bi_cost_satd(bx, by, size, q0x, q0y, q1x, q1y);
                bad_bi += kme_frac_model_direct_bi_satd(bx, by, size, q0x,
                                                        q0y, q1x, q1y) != want;
                trials++;
            }
        }
        snprintf(name, sizeof name, "uni SATD against H d H, %d bits", depth);
        check(name, bad_uni == 0, "%d blocks, %d past the edge, %d wrong",
              2 * trials, partial, bad_uni);
        snprintf(name, sizeof name, "bi SATD against H d H, %d bits", depth);
        check(name, bad_bi == 0, "%d blocks, %d wrong", trials, bad_bi);
    }

    /* Outside-picture rule with a flat difference of 100. A full tile has
     * only the DC term 64 * 100. A tile with its upper four rows inside
     * has the terms (0,0) and (4,0), each 4 * 8 * 100. */
    {
        int64_t full = (64 * 100 + 2) >> 2;
        int64_t half = (2 * 4 * 8 * 100 + 2) >> 2;
        int     got;

        plane_fill(&planes[0], 136, 76, 8, 150);
        plane_fill(&planes[1], 136, 76, 8, 50);
        plane_fill(&planes[2], 136, 76, 8, 50);
        push_all(3);
        got = kme_frac_model_direct_satd(0, 96, 64, 64, 2, 2);
        check("64x64 block past the right and bottom edges",
              got == 5 * full + 5 * half, "%d, want %lld", got,
              (long long)(5 * full + 5 * half));
        got = kme_frac_model_direct_satd(0, 128, 72, 8, 0, 0);
        check("8x8 tile with four rows inside", got == half,
              "%d, want %lld", got, (long long)half);
    }
}

/* -----------------------------------------------------------------------------
 * 3. Bright and dark lines
 * -----------------------------------------------------------------------------
 */

/* Line two samples wide, a pair of columns or with 'rows' set a pair of
 * rows, at 'at' and 'at' + 1 */
static void line_picture(int depth, int rows, int at, int bright)
{
    int maximum = (1 << depth) - 1;
    int x, y, slot;

    for (slot = 0; slot < 3; slot++) {
        plane_make(&planes[slot], 64, 64, depth);
        for (y = 0; y < 64; y++)
            for (x = 0; x < 64; x++) {
                int position = rows ? y : x;
                int on = position == at || position == at + 1;

                plane_set(&planes[slot], x, y, on == bright ? maximum : 0);
            }
    }
    push_all(3);
}

static void test_lines(void)
{
    int depth, bright;

    for (depth = 8; depth <= 10; depth += 2)
        for (bright = 1; bright >= 0; bright--) {
            int  maximum = (1 << depth) - 1;
            int  phase, bad = 0, range_bad = 0, half_p = 0, half_u = 0;
            int  half_b = 0;
            char name[96];

            for (phase = 1; phase < 16; phase++) {
                int fx = phase & 3;
                int fy = phase >> 2;
                int at = 30;
                int x = at, y = at;
                int p, want, u, b;

                /* The filtered direction crosses the line, whose samples
                 * sit at taps 3 and 4 */
                line_picture(depth, fx == 0, at, bright);
                if (fx != 0)
                    y = test_range(0, 63);
                else
                    x = test_range(0, 63);
                want = expect_pred(&planes[1], x, y, fx, fy);
                p = kme_frac_model_pred_int(0, x, y, fx, fy);
                u = kme_frac_model_pred_uni(1, x, y, fx, fy);
                b = kme_frac_model_pred_bi(x, y, fx, fy, fx, fy);
                bad += p != want || kme_frac_model_pred_int(1, x, y, fx, fy) !=
                       want;
                bad += u != expect_uni(want, depth);
                bad += b != expect_bi(want, want, depth);
                if (depth == 8)
                    range_bad += p < -16830 || p > 33150;
                else
                    range_bad += p < -16880 || p > 33247;
                if (phase == 2 || phase == 8 || phase == 10) {
                    half_p += p;
                    half_u += u;
                    half_b += b;
                }
            }
            snprintf(name, sizeof name, "%s line, %d bits, 15 phases",
                     bright ? "bright" : "dark", depth);
            check(name, bad == 0 && range_bad == 0,
                  "%d wrong, %d out of range", bad, range_bad);

            /* Half-sample phases (2,0), (0,2) and (2,2), by hand */
            {
                int line = bright ? 80 * maximum : -16 * maximum;
                int p_want = (int)floor_shift(line, depth - 8);
                int s_want = bright ? maximum : 0;

                snprintf(name, sizeof name,
                         "%s line half phases, %d bits, P %d", bright ?
                         "bright" : "dark", depth, p_want);
                check(name, half_p == 3 * p_want && half_u == 3 * s_want &&
                      half_b == 3 * s_want, "sum of P %d, U %d, B %d",
                      half_p, half_u, half_b);
            }
        }

    /* At 8 bits the bi sum before clipping is (40800 + 64) >> 7 = 319 */
    check("bright line bi sample before clipping is 319",
          floor_shift(2 * 20400 + 64, 7) == 319 &&
          expect_bi(20400, 20400, 8) == 255, "319 clipped to 255");

    /* Sign patterns of the phase 2 taps reach the ends of the ranges */
    for (depth = 8; depth <= 10; depth += 2) {
        static const int sign[8] = {-1, 1, -1, 1, 1, -1, 1, -1};
        int  maximum = (1 << depth) - 1;
        int  top = depth == 8 ? 33150 : 33247;
        int  bottom = depth == 8 ? -16830 : -16880;
        int  high, low, one_high, one_low, x, y, slot;
        char name[96];

        for (slot = 0; slot < 3; slot++) {
            plane_make(&planes[slot], 64, 64, depth);
            for (y = 0; y < 64; y++)
                for (x = 0; x < 64; x++) {
                    int same = sign[(x + 7) & 7] == sign[(y + 7) & 7];

                    plane_set(&planes[slot], x, y,
                              (slot == 1 ? same : !same) ? maximum : 0);
                }
        }
        push_all(3);

        /* Sample (20, 20) reads taps from 17 to 24, sign[k] at k */
        high = kme_frac_model_pred_int(0, 20, 20, 2, 2);
        low = kme_frac_model_pred_int(1, 20, 20, 2, 2);
        one_high = kme_frac_model_pred_int(0, 20, 4, 2, 0);
        one_low = kme_frac_model_pred_int(0, 20, 3, 2, 0);
        snprintf(name, sizeof name, "extreme P reaches the range, %d bits",
                 depth);
        check(name, high == top && low == bottom, "[%d, %d], want [%d, %d]",
              low, high, bottom, top);
        snprintf(name, sizeof name, "extreme A reaches the range, %d bits",
                 depth);
        check(name, one_high == (depth == 8 ? 22440 : 22506) &&
              one_low == (depth == 8 ? -6120 : -6138), "[%d, %d]", one_low,
              one_high);
    }
}

/* -----------------------------------------------------------------------------
 * 4. Maximum cost
 * -----------------------------------------------------------------------------
 */
static void test_maximum_cost(void)
{
    plan_t plan;
    int    x, y, k, total, skipped = 0, found = 0, count, dx, dy, qx, qy;
    int    slot, satd;

    /* Current tiles of 1023 H at (64, 64), their complement in both
     * references at (0, 32) */
    for (slot = 0; slot < 3; slot++)
        plane_noise(&planes[slot], 192, 192, 10);
    for (y = 0; y < 64; y++)
        for (x = 0; x < 64; x++) {
            int positive = hadamard(y & 7, x & 7) > 0;

            plane_set(&planes[0], 64 + x, 64 + y, positive ? 1023 : 0);
            plane_set(&planes[1], x, 32 + y, positive ? 0 : 1023);
            plane_set(&planes[2], x, 32 + y, positive ? 0 : 1023);
        }
    push_all(3);
    set_table(0);
    table[63] = 65535;
    kme_frac_model_set_cost(63, 65535);

    for (dy = -3; dy <= 3; dy++)
        for (dx = -3; dx <= 3; dx++)
            if (dx != 0 || dy != 0)
                skipped += kme_frac_model_skipped(64, 64, 3, 64, 32,
                                                  -256 + dx, -128 + dy);
    check("every fractional candidate of (-64,-32) skipped", skipped == 48,
          "%d of 48", skipped);
    satd = kme_frac_model_direct_satd(0, 64, 64, 64, -256, -128);
    check("block SATD at (-64,-32) is 8,380,416", satd == 8380416, "%d",
          satd);
    check("tile of 1023 H contributes 130,944",
          uni_cost_satd(0, 64, 64, 8, -256, -128) == 130944, "one tile");

    plan_make(&plan, 64, 1, 64, 32, 0x1234, 0xBEEF);
    for (k = 0; k < plan.blocks; k++)
        if (plan.xs[k] == 64 && plan.ys[k] == 64) {
            vector_t v = {-64, -32, 64, 32, KME_FRAC_FLAG_EDGE};

            plan.vectors[2 * k] = v;
            plan.vectors[2 * k + 1] = v;
        }
    check("maximum cost job starts", plan_start(&plan) == 0, "192x192");
    check("maximum cost job input", plan_feed(&plan) == 0, "18 records");
    total = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    check("maximum cost job output count", total == 28, "%d beats", total);

    count = 0;
    for (k = 0; k < total; k++) {
        beat_t got = model_beat(k);
        int    type = (int)field(got.word, 1, 0);

        if (field(got.word, 43, 32) != 64 || field(got.word, 55, 44) != 64 ||
            type == 2)
            continue;
        found++;
        if (type == 1)
            count += field(got.word, 8, 8) == 1 &&
                     signed_field(got.word, 65, 56) == -256 &&
                     signed_field(got.word, 74, 66) == -128 &&
                     field(got.word, 97, 75) == 8380416 &&
                     field(got.word, 121, 98) == 8511486 &&
                     field(got.word, 6, 6) == 1;
        else
            count += field(got.word, 97, 75) == 8380416 &&
                     field(got.word, 121, 98) == 8642556;
    }
    check("uni SATD 8,380,416 cost 8,511,486, bi cost 8,642,556",
          found == 3 && count == 3, "%d of %d records right", count, found);
    k = kme_frac_model_exhaustive(1, 64, 64, 64, -64, -32, 64, 32, &qx, &qy);
    check("exhaustive search keeps the center",
          k == 8511486 && qx == -256 && qy == -128, "(%d, %d) cost %d", qx,
          qy, k);
    plan_free(&plan);
}

/* -----------------------------------------------------------------------------
 * 5. Tag rule and input checks
 * -----------------------------------------------------------------------------
 */
static plan_t check_plan;

/* Small two-reference job on flat pictures: 64x64, 32x32 blocks */
static void check_job_setup(void)
{
    int k;

    plane_fill(&planes[0], 64, 64, 8, 90);
    plane_fill(&planes[1], 64, 64, 8, 80);
    plane_fill(&planes[2], 64, 64, 8, 70);
    push_all(3);
    set_table(1);
    plan_make(&check_plan, 32, 1, 12, 10, 0x00A5, 0x005A);
    for (k = 0; k < 8; k++) {
        vector_t v = {k - 4, 3 - k, 2, -1, k & 7};

        check_plan.vectors[k] = v;
    }
}

/* Sends 'taken' good records, then the crafted beat. Checks the answer,
 * the code, the index, that the input is closed and the error trailer. */
static void crafted(const char *name, int taken, beat_t bad, int code)
{
    int    k, answer, after, total, first;
    int    blocks = taken / 2;
    beat_t *want;
    beat_t  next = plan_record(&check_plan, 0);

    plan_start(&check_plan);
    for (k = 0; k < taken; k++) {
        beat_t beat = plan_record(&check_plan, k);

        send(&beat);
    }
    answer = send(&bad);
    after = send(&next);
    total = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    want = plan_expect(&check_plan, blocks, 1, &k);
    first = compare_output(want, k, total);
    check(name, answer == KME_FRAC_IN_FAILED &&
          kme_frac_model_error_code() == code &&
          kme_frac_model_error_index() == taken &&
          after == KME_FRAC_IN_CLOSED && first < 0,
          "answer %d code %d index %d, want code %d index %d", answer,
          kme_frac_model_error_code(), kme_frac_model_error_index(), code,
          taken);
    free(want);
}

static void test_tags(void)
{
    plan_t *plan = &check_plan;
    int     count, k, answer, dropped, total, first;
    int     other = 0, answers_bad = 0;
    beat_t  beat, *want;

    check_job_setup();
    count = plan_records(plan);
    check("expected records of the small job",
          count == 8 &&
          kme_frac_model_expected_records(64, 64, 2, 1) == 8, "%d", count);

    /* Other tags before, among and after the records */
    plan_start(plan);
    for (k = 0; k < 3; k++) {
        beat = input_record(plan->in_tag ^ (1 << k), 2, 0, 0, 0, 0, 0, 0, 0,
                            0);
        answers_bad += send(&beat) != KME_FRAC_IN_DROPPED;
        other++;
    }
    beat = input_trailer(0x7777, 0, 5);
    answers_bad += send(&beat) != KME_FRAC_IN_DROPPED;
    other++;
    memset(&beat, 0, sizeof beat);
    set_field(beat.word, 31, 16, 0x1111);
    answers_bad += send(&beat) != KME_FRAC_IN_DROPPED;
    other++;
    for (k = 0; k < count; k++) {
        beat_t mine = plan_record(plan, k);
        beat_t stray = input_record(0xA500, 1, 999, 999, 1, 120, 120, 0, 0,
                                    7);

        answers_bad += send(&mine) != KME_FRAC_IN_KEPT;
        answers_bad += send(&stray) != KME_FRAC_IN_DROPPED;
        other++;
    }
    beat = input_trailer(plan->in_tag + 1, 1, 0);
    answers_bad += send(&beat) != KME_FRAC_IN_DROPPED;
    other++;
    dropped = kme_frac_model_dropped();
    beat = input_trailer(plan->in_tag, 0, count);
    answer = send(&beat);
    beat = input_record(plan->in_tag + 2, 2, 0, 0, 0, 0, 0, 0, 0, 0);
    k = send(&beat);
    check("other tags dropped and counted", answers_bad == 0 &&
          dropped == other && kme_frac_model_dropped() == other,
          "%d dropped of %d, %d wrong answers", dropped, other, answers_bad);
    check("done trailer accepted, input closed after it",
          answer == KME_FRAC_IN_DONE && k == KME_FRAC_IN_CLOSED &&
          kme_frac_model_error_code() == 0, "answers %d then %d", answer, k);
    total = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    want = plan_expect(plan, plan->blocks, 0, &k);
    first = compare_output(want, k, total);
    check("done job output after dropped beats", first < 0,
          "%d beats, first difference %d", total, first);
    free(want);

    /* Each code from a crafted stream */
    beat = plan_record(plan, 0);
    set_field(beat.word, 1, 0, 3);
    {
        beat_t zero_type = plan_record(plan, 2);

        zero_type.word[0] &= ~3u;
        crafted("code 1 FORMAT, TYPE 0", 2, zero_type, 1);
    }
    crafted("code 1 FORMAT, TYPE 3", 0, beat, 1);
    beat = plan_record(plan, 3);
    beat.last = 1;
    crafted("code 1 FORMAT, tlast on a record", 3, beat, 1);
    beat = input_trailer(plan->in_tag, 0, count);
    beat.last = 0;
    crafted("code 1 FORMAT, tlast clear on a trailer", count, beat, 1);
    beat = input_trailer(plan->in_tag, 3, 2);
    beat.last = 0;
    crafted("code 1 FORMAT, flushed trailer without tlast", 2, beat, 1);

    beat = plan_record(plan, count - 1);
    crafted("code 2 EXTRA", count, beat, 2);
    beat = plan_record(plan, 4);
    set_field(beat.word, 4, 3, 3);
    crafted("code 3 BLOCK", 4, beat, 3);
    beat = plan_record(plan, 2);
    beat.word[1] ^= 32u;
    crafted("code 4 POS, BLOCK_X", 2, beat, 4);
    beat = plan_record(plan, 2);
    beat.word[1] ^= 32u << 12;
    crafted("code 4 POS, BLOCK_Y", 2, beat, 4);
    beat = plan_record(plan, 5);
    beat.word[0] ^= 4u;
    crafted("code 5 REF", 5, beat, 5);
    beat = input_record(plan->in_tag, 2, 0, 0, 0, 13, 0, 0, 0, 0);
    crafted("code 6 VECTOR, MV_X 13 with RX 12", 0, beat, 6);
    beat = input_record(plan->in_tag, 2, 0, 0, 0, -12, -11, 0, 0, 0);
    crafted("code 6 VECTOR, MV_Y -11 with RY 10", 0, beat, 6);
    beat = input_record(plan->in_tag, 2, 0, 0, 0, 12, -10, -13, 0, 0);
    crafted("code 7 PMV, PMV_X -13", 0, beat, 7);
    beat = input_record(plan->in_tag, 2, 0, 0, 0, 0, 0, 12, 11, 0);
    crafted("code 7 PMV, PMV_Y 11", 0, beat, 7);
    beat = input_trailer(plan->in_tag, 0, 3);
    crafted("code 8 EARLY", 3, beat, 8);
    beat = input_trailer(plan->in_tag, 0, count - 1);
    crafted("code 8 EARLY, one record short", count - 1, beat, 8);
    beat = input_trailer(plan->in_tag, 0, count + 1);
    crafted("code 9 COUNT", count, beat, 9);
    beat = input_trailer(plan->in_tag, 1, 4);
    crafted("code 10 ERROR", 4, beat, 10);
    beat = input_trailer(plan->in_tag, 2, 4);
    crafted("code 11 ABORTED", 4, beat, 11);
    beat = input_trailer(plan->in_tag, 1, count);
    crafted("code 10 ERROR after every record", count, beat, 10);

    /* ERR_ADDR counts only the beats with the job's tag */
    plan_start(plan);
    for (k = 0; k < 3; k++) {
        beat_t mine = plan_record(plan, k);
        beat_t stray = input_trailer(plan->in_tag ^ 0x100, 0, 0);

        send(&stray);
        send(&mine);
    }
    beat = plan_record(plan, 3);
    set_field(beat.word, 4, 3, 1);
    answer = send(&beat);
    check("failure index leaves out dropped beats",
          answer == KME_FRAC_IN_FAILED && kme_frac_model_error_index() == 3 &&
          kme_frac_model_dropped() == 3 && kme_frac_model_error_code() == 3,
          "index %d, dropped %d", kme_frac_model_error_index(),
          kme_frac_model_dropped());
    kme_frac_model_finish(KME_FRAC_ST_MODEL);

    /* Vectors and predicted vectors exactly at the range are kept */
    {
        plan_t edge;
        int    bad = 0;

        plan_make(&edge, 16, 1, 12, 10, 0x0042, 0x0043);
        for (k = 0; k < 2 * edge.blocks; k++) {
            vector_t v = {k & 1 ? 12 : -12, k & 2 ? 10 : -10,
                          k & 4 ? 12 : -12, k & 8 ? 10 : -10, 0};

            edge.vectors[k] = v;
        }
        plan_start(&edge);
        bad = plan_feed(&edge);
        check("vectors and pmv at RX and RY are kept", bad == 0 &&
              kme_frac_model_error_code() == 0, "%d beats refused", bad);
        kme_frac_model_finish(KME_FRAC_ST_MODEL);
        plan_free(&edge);
    }

    /* Lowest code of several */
    beat = input_record(plan->in_tag, 3, 32, 0, 1, 99, 99, 99, 99, 0);
    beat.last = 1;
    crafted("lowest code: FORMAT over BLOCK, POS, REF", 0, beat, 1);
    beat = input_record(plan->in_tag, 0, 0, 0, 0, 0, 0, 0, 0, 0);
    crafted("lowest code: EXTRA over BLOCK", count, beat, 2);
    beat = input_record(plan->in_tag, 0, 32, 32, 0, 50, 0, 0, 0, 0);
    crafted("lowest code: BLOCK over POS, REF, VECTOR", 1, beat, 3);
    beat = input_record(plan->in_tag, 2, 32, 32, 0, 50, 0, 0, 0, 0);
    crafted("lowest code: POS over REF, VECTOR", 1, beat, 4);
    beat = input_record(plan->in_tag, 2, 0, 0, 0, 50, 0, 40, 0, 0);
    crafted("lowest code: REF over VECTOR, PMV", 1, beat, 5);
    beat = input_record(plan->in_tag, 2, 0, 0, 0, 0, 20, 0, 20, 0);
    crafted("lowest code: VECTOR over PMV", 0, beat, 6);
    beat = input_trailer(plan->in_tag, 0, 7);
    crafted("lowest code: EARLY over COUNT", 2, beat, 8);
    beat = input_trailer(plan->in_tag, 1, 0);
    beat.last = 0;
    crafted("lowest code: FORMAT over ERROR", 0, beat, 1);

    /* Flushed trailer ends the job as flushed */
    plan_start(plan);
    for (k = 0; k < 5; k++) {
        beat = plan_record(plan, k);
        send(&beat);
    }
    beat = input_trailer(plan->in_tag, 3, 1234);
    answer = send(&beat);
    k = send(&beat);
    total = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    want = plan_expect(plan, 2, 3, &count);
    first = compare_output(want, count, total);
    check("flushed trailer ends the job flushed",
          answer == KME_FRAC_IN_FLUSHED && k == KME_FRAC_IN_CLOSED &&
          kme_frac_model_error_code() == 0 && first < 0,
          "answer %d, %d beats, first difference %d", answer, total, first);
    free(want);

    /* Forced stops return the records of every complete block */
    plan_start(plan);
    for (k = 0; k < 7; k++) {
        beat = plan_record(plan, k);
        send(&beat);
    }
    answer = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    total = kme_frac_model_finish(KME_FRAC_ST_ABORTED);
    want = plan_expect(plan, 3, 2, &count);
    first = compare_output(want, count, total);
    check("open input cannot end by itself, abort forced",
          answer == -1 && first < 0, "%d beats, first difference %d", total,
          first);
    free(want);
    plan_start(plan);
    total = kme_frac_model_finish(KME_FRAC_ST_ERROR);
    want = plan_expect(plan, 0, 1, &count);
    first = compare_output(want, count, total);
    check("read error forced before any record", first < 0 && total == 1,
          "%d beats", total);
    free(want);

    /* Job parameters that the submit check refuses */
    k = 0;
    k += kme_frac_model_job(2, 1, 0, 7, 10, 0, 0) == -1;
    k += kme_frac_model_job(2, 1, 0, 65, 10, 0, 0) == -1;
    k += kme_frac_model_job(2, 1, 0, 12, 33, 0, 0) == -1;
    k += kme_frac_model_job(2, 1, 1, 12, 10, 0, 0) == -1;
    k += kme_frac_model_job(5, 1, 0, 12, 10, 0, 0) == -1;
    k += kme_frac_model_input(0, 0, 0, 0, 0) == KME_FRAC_IN_CLOSED;
    check("refused job parameters", k == 6, "%d of 6", k);
}

/* -----------------------------------------------------------------------------
 * 6. Record order, layout and candidate order
 * -----------------------------------------------------------------------------
 */
static void random_pictures(int width, int height, int depth)
{
    int *fine = fine_noise(4 * width + 64, 4 * height + 64, depth, 5);
    int  fine_width = 4 * width + 64;

    plane_fractional(&planes[0], fine, fine_width, width, height, depth, 32,
                     32);
    plane_fractional(&planes[1], fine, fine_width, width, height, depth,
                     32 + test_range(-20, 20), 32 + test_range(-20, 20));
    plane_fractional(&planes[2], fine, fine_width, width, height, depth,
                     32 + test_range(-20, 20), 32 + test_range(-20, 20));
    free(fine);
    push_all(3);
}

static void test_random_jobs(void)
{
    int trial, exhaustive_bad = 0, exhaustive_count = 0;

    for (trial = 0; trial < 10; trial++) {
        int    size = 8 << (trial % 4);
        int    depth = trial % 3 == 1 ? 10 : 8;
        int    two_ref = trial % 5 != 2;
        int    width = 8 * test_range(9, 20);
        int    height = test_range(64, 140);
        int    rx = test_range(8, 64);
        int    ry = test_range(8, 32);
        plan_t plan;
        beat_t *want;
        int    k, total, count, first, fedge = 0, moved = 0;
        char   name[128];

        random_pictures(width, height, depth);
        set_table(trial % 2 == 0 ? 4 : 2);
        plan_make(&plan, size, two_ref, rx, ry, test_range(0, 65535),
                  test_range(0, 65535));
        for (k = 0; k < 2 * plan.blocks; k++) {
            vector_t *v = &plan.vectors[k];
            int       edge = test_random() % 4u == 0;

            v->mvx = edge ? (test_random() & 1u ? rx : -rx) :
                            test_range(-6, 6);
            v->mvy = edge ? (test_random() & 1u ? ry : -ry) :
                            test_range(-6, 6);
            v->pmvx = test_range(-rx, rx);
            v->pmvy = test_range(-ry, ry);
            v->flags = test_range(0, 7);
        }

        plan_start(&plan);
        count = plan_feed(&plan);
        total = kme_frac_model_finish(KME_FRAC_ST_MODEL);
        want = plan_expect(&plan, plan.blocks, 0, &k);
        first = compare_output(want, k, total);
        for (k = 0; k + 1 < total; k++) {
            beat_t got = model_beat(k);

            if (field(got.word, 1, 0) == 1) {
                fedge += (int)field(got.word, 8, 8);
                moved += (signed_field(got.word, 65, 56) & 3) != 0 ||
                         (signed_field(got.word, 74, 66) & 3) != 0;
            }
        }
        snprintf(name, sizeof name, "random job %d: %dx%d N%d %s %d bits",
                 trial, width, height, size, two_ref ? "two refs" : "one ref",
                 depth);
        check(name, count == 0 && first < 0,
              "%d beats, FEDGE %d, fractional %d, first difference %d",
              total, fedge, moved, first);
        free(want);

        /* Exhaustive search of a few blocks, at or below the refinement */
        for (k = 0; k < 4; k++) {
            int             b = test_range(0, plan.blocks - 1);
            int             r = two_ref ? test_range(0, 1) : 0;
            const vector_t *v = &plan.vectors[2 * b + r];
            int             qx = 0, qy = 0, mx = 0, my = 0, got;
            pick_t          pick;
            int64_t         cost;

            cost = expect_exhaustive(r, plan.xs[b], plan.ys[b], size, rx, ry,
                                     v->mvx, v->mvy, v->pmvx, v->pmvy, &qx,
                                     &qy);
            got = kme_frac_model_exhaustive(r, plan.xs[b], plan.ys[b], size,
                                            v->mvx, v->mvy, v->pmvx, v->pmvy,
                                            &mx, &my);
            pick = expect_refine(r, plan.xs[b], plan.ys[b], size, rx, ry,
                                 v->mvx, v->mvy, v->pmvx, v->pmvy);
            exhaustive_bad += got != cost || mx != qx || my != qy ||
                              cost > pick.cost;
            exhaustive_count++;
        }
        plan_free(&plan);
    }
    check("exhaustive search against the written-out one",
          exhaustive_bad == 0, "%d blocks, %d wrong", exhaustive_count,
          exhaustive_bad);
}

static void flat_pictures(int depth)
{
    plane_fill(&planes[0], 64, 64, depth, 77);
    plane_fill(&planes[1], 64, 64, depth, 77);
    plane_fill(&planes[2], 64, 64, depth, 77);
    push_all(3);
}

/* One 16x16 block in a one-reference job with RX and RY 16, the others at
 * zero. Gives the refined vector and FEDGE of that block. */
static void single_block(int bx, int by, int vx, int vy, int pmvx, int pmvy,
                         int *qx, int *qy, int *fedge)
{
    plan_t plan;
    int    k, total;

    plan_make(&plan, 16, 0, 16, 16, 3, 4);
    for (k = 0; k < plan.blocks; k++)
        if (plan.xs[k] == bx && plan.ys[k] == by) {
            vector_t v = {vx, vy, pmvx, pmvy, 0};

            plan.vectors[2 * k] = v;
        }
    plan_start(&plan);
    plan_feed(&plan);
    total = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    *qx = *qy = 9999;
    for (k = 0; k + 1 < total; k++) {
        beat_t got = model_beat(k);

        if ((int)field(got.word, 43, 32) == bx &&
            (int)field(got.word, 55, 44) == by) {
            *qx = signed_field(got.word, 65, 56);
            *qy = signed_field(got.word, 74, 66);
            *fedge = (int)field(got.word, 8, 8);
        }
    }
    plan_free(&plan);
}

static void test_candidate_order(void)
{
    int qx, qy, fedge, ex, ey, k, bad;

    flat_pictures(8);

    /* Every cost ties, so the center stays */
    set_table(0);
    single_block(16, 16, 3, -2, 0, 0, &qx, &qy, &fedge);
    check("flat picture with zero table keeps the center",
          qx == 12 && qy == -8 && fedge == 0, "(%d, %d)", qx, qy);
    for (k = 0; k < 64; k++)
        kme_frac_model_set_cost(k, table[k] = 500);
    single_block(16, 16, -1, 2, 5, 5, &qx, &qy, &fedge);
    check("flat picture with constant table keeps the center",
          qx == -4 && qy == 8, "(%d, %d)", qx, qy);

    /* pmv one sample up and right: the quarter round around the half-round
     * winner (2,-2) reaches (3,-3), out of reach of the center */
    set_table(1);
    single_block(16, 16, 2, 1, 3, 0, &qx, &qy, &fedge);
    check("quarter round around the half-round winner",
          qx == 8 + 3 && qy == 4 - 3, "(%d, %d), want (11, 1)", qx, qy);

    /* Four half-round points tie at cost 0, and the first of them wins */
    for (k = 0; k < 64; k++)
        kme_frac_model_set_cost(k, table[k] = k == 0 ? 100 : k == 2 ? 0 :
                                              1000);
    single_block(16, 16, 1, 1, 1, 1, &qx, &qy, &fedge);
    check("earlier half-round point wins a tie", qx == 2 && qy == 2,
          "(%d, %d), want (2, 2)", qx, qy);

    /* A minimum that the pattern cannot reach: the refinement keeps the
     * center and the exhaustive search finds (-3,-3) */
    for (k = 0; k < 64; k++)
        kme_frac_model_set_cost(k, table[k] = k == 3 ? 0 : k == 0 ? 500 :
                                              1000);
    single_block(16, 16, 0, 0, 0, 0, &qx, &qy, &fedge);
    k = kme_frac_model_exhaustive(0, 16, 16, 16, 0, 0, 0, 0, &ex, &ey);
    check("center kept where only the exhaustive search improves",
          qx == 0 && qy == 0 && k == 0 && ex == -3 && ey == -3,
          "refined (%d, %d), exhaustive (%d, %d) cost %d", qx, qy, ex, ey,
          k);

    /* Window rule at the left edge of the first CTU with RX 16. A half
     * step left of v reads from column v - 4, so v = -13 still skips and
     * v = -12 is the first vector that skips nothing. */
    set_table(1);
    single_block(0, 16, -16, 0, 0, 0, &qx, &qy, &fedge);
    check("vector at -RX sets FEDGE and keeps the center", fedge == 1 &&
          qx == -64 && qy == 0, "FEDGE %d, (%d, %d)", fedge, qx, qy);
    single_block(0, 16, -13, 0, 0, 0, &qx, &qy, &fedge);
    check("vector at -RX + 3 sets FEDGE", fedge == 1, "FEDGE %d", fedge);
    single_block(0, 16, -12, 0, 0, 0, &qx, &qy, &fedge);
    check("vector at -RX + 4 skips none", fedge == 0, "FEDGE %d", fedge);
    single_block(48, 16, 16, 0, 0, 0, &qx, &qy, &fedge);
    check("vector at +RX sets FEDGE", fedge == 1, "FEDGE %d", fedge);
    single_block(48, 16, 13, 0, 0, 0, &qx, &qy, &fedge);
    check("vector at +RX - 3 sets FEDGE", fedge == 1, "FEDGE %d", fedge);
    single_block(48, 16, 12, 0, 0, 0, &qx, &qy, &fedge);
    check("vector at +RX - 4 skips none", fedge == 0, "FEDGE %d", fedge);

    /* Skip rule against the written-out ranges */
    bad = 0;
    for (k = 0; k < 20000; k++) {
        int size = 8 << test_range(0, 3);
        int bx = size * test_range(0, 300 / size);
        int by = size * test_range(0, 200 / size);
        int rx = test_range(8, 64);
        int ry = test_range(8, 32);
        int x = test_range(-4 * rx - 16, 4 * rx + 16);
        int y = test_range(-4 * ry - 16, 4 * ry + 16);

        bad += kme_frac_model_skipped(bx, by, size, rx, ry, x, y) !=
               expect_skip(bx, by, size, rx, ry, x, y);
    }
    check("window rule on random candidates", bad == 0, "20000, %d wrong",
          bad);

    /* Vector cost */
    set_table(3);
    bad = 0;
    for (k = 0; k < 5000; k++) {
        int x = test_range(-300, 300), y = test_range(-150, 150);
        int px = test_range(-64, 64), py = test_range(-32, 32);

        bad += kme_frac_model_vcost(x, y, px, py) !=
               expect_vcost(x, y, px, py);
    }
    check("vector cost on random points", bad == 0, "5000, %d wrong", bad);

    /* Input beats made by the model match the field table */
    bad = 0;
    for (k = 0; k < 2000; k++) {
        int    w[4], i;
        int    tag = test_range(0, 65535), block = test_range(0, 3);
        int    bx = test_range(0, 4095), by = test_range(0, 4095);
        int    ref = test_range(0, 1), flags = test_range(0, 7);
        int    mx = test_range(-128, 127), my = test_range(-128, 127);
        int    px = test_range(-128, 127), py = test_range(-64, 63);
        beat_t want = input_record(tag, block, bx, by, ref, mx, my, px, py,
                                   flags);

        kme_frac_model_make_record(tag, block, bx, by, ref, mx, my, px, py,
                                   flags, &w[0], &w[1], &w[2], &w[3]);
        for (i = 0; i < 4; i++)
            bad += (uint32_t)w[i] != want.word[i];
        want = input_trailer(tag, flags & 3, (int)test_random());
        kme_frac_model_make_trailer(tag, flags & 3,
                                    (int)field(want.word, 63, 32), &w[0],
                                    &w[1], &w[2], &w[3]);
        for (i = 0; i < 4; i++)
            bad += (uint32_t)w[i] != want.word[i];
    }
    check("record and trailer beats match the field table", bad == 0,
          "2000 each, %d words wrong", bad);

    /* Synthetic pictures */
    bad = 0;
    for (k = 0; k < 3; k++) {
        int depth = 8 + 2 * (k & 1);
        int kind, x, y;

        for (kind = 0; kind < 3; kind++) {
            int seed = 100 + k;

            bad += kme_frac_model_synth(1, kind, seed, 96, 70,
                                        depth == 10) != 0;
            for (y = 0; y < 70; y++)
                for (x = 0; x < 96; x++) {
                    int value = kme_frac_model_sample(1, x, y);

                    bad += value < 0 || value >= 1 << depth ||
                           (kind == 0 && value != seed);
                }
        }
    }
    bad += kme_frac_model_synth(1, 3, 0, 96, 70, 0) != -1;
    bad += kme_frac_model_sample(1, 96, 0) != -1;
    bad += kme_frac_model_set_sample(1, 0, 0, 256) != -1;
    bad += kme_frac_model_set_sample(1, 5, 6, 255) != 0 ||
           kme_frac_model_sample(1, 5, 6) != 255;
    check("synthetic pictures and sample access", bad == 0, "%d wrong", bad);

    /* Record counts of a picture */
    bad = 0;
    for (k = 0; k < 200; k++) {
        int width = 8 * test_range(8, 512);
        int height = test_range(64, 2304);
        int block = test_range(0, 3);
        int two_ref = test_range(0, 1);
        int want = expect_blocks(width, height, 8 << block, NULL, NULL) *
                   (1 + two_ref);

        bad += kme_frac_model_expected_records(width, height, block,
                                               two_ref) != want;
    }
    check("expected record counts", bad == 0, "200 pictures, %d wrong", bad);
}

/* -----------------------------------------------------------------------------
 * Quality figure
 * -----------------------------------------------------------------------------
 */

/* Runs the integer engine's model on a picture pair, refines its records
 * and compares the refined costs with the exhaustive search of the 49
 * quarter points around each integer vector. Returns 0, or -1. */
static int quality(const char *cur_path, const char *ref_path, int width,
                   int height, int ten_bit, int frame_cur, int frame_ref,
                   int block, int rx, int ry, double *refined,
                   double *exhaustive, int *records)
{
    int    count, k, total;
    double sum_refined = 0.0, sum_exhaustive = 0.0;

    if (kme_model_load(KME_PIC_CUR, cur_path, frame_cur, width, height,
                       ten_bit) != 0 ||
        kme_model_load(KME_PIC_REF0, ref_path, frame_ref, width, height,
                       ten_bit) != 0 ||
        kme_frac_model_load(KME_FRAC_PIC_CUR, cur_path, frame_cur, width,
                            height, ten_bit) != 0 ||
        kme_frac_model_load(KME_FRAC_PIC_REF0, ref_path, frame_ref, width,
                            height, ten_bit) != 0)
        return -1;
    for (k = 0; k < 64; k++) {
        kme_model_set_cost(k, k);
        kme_frac_model_set_cost(k, k);
    }
    count = kme_model_run(block, 0, rx, ry, 16, 0, 1, 0, 7);
    if (count <= 0 ||
        kme_frac_model_job(block, 0, ten_bit, rx, ry, 7, 8) != 0)
        return -1;

    for (k = 0; k < count; k++) {
        uint32_t word[4];
        int      w[4], i, winner, round_cost, pmvx, pmvy, cx, cy;

        kme_model_record(k, &w[0], &w[1], &w[2], &w[3]);
        kme_model_trace(k, &winner, &round_cost, &pmvx, &pmvy, &cx, &cy);
        for (i = 0; i < 4; i++)
            word[i] = (uint32_t)w[i];
        kme_frac_model_make_record(7, block, (int)field(word, 43, 32),
                                   (int)field(word, 55, 44), 0,
                                   signed_field(word, 63, 56),
                                   signed_field(word, 71, 64), pmvx, pmvy,
                                   (int)field(word, 7, 5), &w[0], &w[1],
                                   &w[2], &w[3]);
        if (kme_frac_model_input(w[0], w[1], w[2], w[3], 0) != 0)
            return -1;

        {
            int qx, qy;
            int cost = kme_frac_model_exhaustive(
                0, (int)field(word, 43, 32), (int)field(word, 55, 44), block,
                signed_field(word, 63, 56), signed_field(word, 71, 64), pmvx,
                pmvy, &qx, &qy);

            sum_exhaustive += cost;
        }
    }
    {
        int w[4];

        kme_frac_model_make_trailer(7, 0, count, &w[0], &w[1], &w[2], &w[3]);
        if (kme_frac_model_input(w[0], w[1], w[2], w[3], 1) !=
            KME_FRAC_IN_DONE)
            return -1;
    }
    total = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    for (k = 0; k + 1 < total; k++) {
        beat_t got = model_beat(k);

        sum_refined += field(got.word, 121, 98);
    }
    *refined = sum_refined / count;
    *exhaustive = sum_exhaustive / count;
    *records = count;
    return 0;
}

static void test_quality(void)
{
    static const int shifts[3][2] = {{5, -2}, {-7, 3}, {2, 9}};
    int k;

    for (k = 0; k < 3; k++) {
        int    width = 192, height = 128, count = 0, status;
        int   *fine = fine_noise(4 * width + 128, 4 * height + 128, 8, 6);
        char   cur_path[1024], ref_path[1024], name[96];
        double refined = 0.0, exhaustive = 0.0;

        plane_fractional(&planes[0], fine, 4 * width + 128, width, height, 8,
                         64, 64);
        plane_fractional(&planes[1], fine, 4 * width + 128, width, height, 8,
                         64 + shifts[k][0], 64 + shifts[k][1]);
        free(fine);
        snprintf(cur_path, sizeof cur_path, "%s/frac_quality_cur.raw", folder);
        snprintf(ref_path, sizeof ref_path, "%s/frac_quality_ref.raw", folder);
        write_plane(cur_path, &planes[0]);
        write_plane(ref_path, &planes[1]);
        status = quality(cur_path, ref_path, width, height, 0, 1, 1, 1, 16,
                         16, &refined, &exhaustive, &count);
        snprintf(name, sizeof name,
                 "quality, shift (%d,%d)/4, refined within 2%%",
                 -shifts[k][0], -shifts[k][1]);
        check(name, status == 0 && refined <= 1.02 * exhaustive,
              "%d records, refined %.1f, exhaustive %.1f", count, refined,
              exhaustive);
    }
}

/* -----------------------------------------------------------------------------
 * Main
 * -----------------------------------------------------------------------------
 */
static int quality_command(int argc, char **argv)
{
    double refined, exhaustive;
    int    count;

    if (argc != 12) {
        fprintf(stderr, "usage: test_frac_model quality CUR REF WIDTH HEIGHT "
                        "TEN_BIT FRAME_CUR FRAME_REF BLOCK RX RY\n");
        return 2;
    }
    if (quality(argv[2], argv[3], atoi(argv[4]), atoi(argv[5]),
                atoi(argv[6]), atoi(argv[7]), atoi(argv[8]), atoi(argv[9]),
                atoi(argv[10]), atoi(argv[11]), &refined, &exhaustive,
                &count) != 0) {
        fprintf(stderr, "quality run failed\n");
        return 1;
    }
    printf("records %d  refined %.2f  exhaustive %.2f  ratio %.4f\n", count,
           refined, exhaustive, exhaustive > 0.0 ? refined / exhaustive : 0.0);
    return refined <= 1.02 * exhaustive ? 0 : 1;
}

int main(int argc, char **argv)
{
    if (argc >= 2 && strcmp(argv[1], "quality") == 0)
        return quality_command(argc, argv);
    if (argc != 2) {
        fprintf(stderr, "usage: test_frac_model build-folder\n");
        return 2;
    }
    folder = argv[1];

    test_interpolation();
    test_satd();
    test_lines();
    test_maximum_cost();
    test_tags();
    test_random_jobs();
    test_candidate_order();
    test_quality();

    printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 && passed > 0 ? 0 : 1;
}
