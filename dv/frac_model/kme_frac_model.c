/* =============================================================================
 * kme_frac_model.c : reference model of the fractional refinement
 * =============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kme_frac_model.h"

/* -----------------------------------------------------------------------------
 * Constants
 * -----------------------------------------------------------------------------
 */
#define SLOT_N        3
#define TABLE_N       64
#define TABLE_MAX     63
#define CTU_SIZE      64
#define TILE          8
#define MAX_WIDTH     4096
#define MAX_HEIGHT    4096
#define REF_N         2

/* Submit check limits */
#define JOB_MIN_SIZE  64
#define JOB_MAX_W     4096
#define JOB_MAX_H     2304
#define JOB_MIN_RANGE 8
#define JOB_MAX_RX    64
#define JOB_MAX_RY    32

/* Beat fields, msb and lsb */
#define F_TYPE        1, 0
#define F_REF         2, 2
#define F_BLOCK       4, 3
#define F_FLAGS       7, 5
#define F_FEDGE       8, 8
#define F_STATUS      9, 8
#define F_PMV_Y      14, 8
#define F_TAG        31, 16
#define F_BLOCK_X    43, 32
#define F_BLOCK_Y    55, 44
#define F_MV_X       63, 56
#define F_MV_Y       71, 64
#define F_COUNT      63, 32
#define F_PMV_X     127, 120
#define F_QMV_X      65, 56
#define F_QMV_Y      74, 66
#define F_SATD       97, 75
#define F_COST      121, 98

#define TYPE_RECORD   1
#define TYPE_TRAILER  2
#define TYPE_BI       3

#define END_OPEN      0
#define END_DONE      1
#define END_FAILED    2
#define END_FLUSHED   3

/* -----------------------------------------------------------------------------
 * State
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int       width;
    int       height;
    int       ten_bit;
    uint16_t *data;
} picture_t;

typedef struct {
    int mvx;
    int mvy;
    int pmvx;
    int pmvy;
    int flags;
} taken_t;

typedef struct {
    uint32_t word[4];
    int      last;
} beat_t;

typedef struct {
    int       valid;
    int       size;
    int       block;
    int       two_ref;
    int       refs;
    int       ten_bit;
    int       rx;
    int       ry;
    int       in_tag;
    int       out_tag;
    int       width;
    int       height;
    unsigned  table[TABLE_N];

    int       blocks;
    int      *block_x;
    int      *block_y;
    int       expected;
    taken_t  *taken;
    int       taken_count;

    int       end;
    int       error_code;
    int       error_index;
    uint32_t  dropped;

    int       finished;
    beat_t   *out;
    int       out_count;
} job_t;

static picture_t pictures[SLOT_N];
static unsigned  cost_table[TABLE_N];
static job_t     job;

static const int taps[4][8] = {
    { 0, 0,   0, 64,  0,   0, 0,  0},
    {-1, 4, -10, 58, 17,  -5, 1,  0},
    {-1, 4, -11, 40, 40, -11, 4, -1},
    { 0, 1,  -5, 17, 58, -10, 4, -1}
};

static const int half_offsets[8][2] = {
    {-2, -2}, { 0, -2}, { 2, -2}, {-2,  0},
    { 2,  0}, {-2,  2}, { 0,  2}, { 2,  2}
};

static const int quarter_offsets[8][2] = {
    {-1, -1}, { 0, -1}, { 1, -1}, {-1,  0},
    { 1,  0}, {-1,  1}, { 0,  1}, { 1,  1}
};

/* -----------------------------------------------------------------------------
 * Helpers
 * -----------------------------------------------------------------------------
 */
static int clamp(int value, int low, int high)
{
    return value < low ? low : value > high ? high : value;
}

/* Arithmetic shift toward minus infinity, whatever the compiler does */
static int64_t shift_down(int64_t value, int amount)
{
    int64_t unit = (int64_t)1 << amount;

    if (value >= 0)
        return value >> amount;
    return -((-value + unit - 1) >> amount);
}

static int floor4(int value)
{
    return (int)shift_down(value, 2);
}

static int sign_extend(unsigned value, int bits)
{
    unsigned sign = 1u << (bits - 1);

    value &= (sign << 1) - 1u;
    return (int)(value ^ sign) - (int)sign;
}

static int block_size(int block)
{
    switch (block) {
    case 0: case 8:  return 8;
    case 1: case 16: return 16;
    case 2: case 32: return 32;
    case 3: case 64: return 64;
    default:         return 0;
    }
}

static int block_code(int size)
{
    return size == 8 ? 0 : size == 16 ? 1 : size == 32 ? 2 : 3;
}

static unsigned get_bits(const uint32_t word[4], int msb, int lsb)
{
    unsigned value = 0;
    int      bit;

    for (bit = msb; bit >= lsb; bit--)
        value = value << 1 | ((word[bit / 32] >> (bit % 32)) & 1u);
    return value;
}

static void put_bits(uint32_t word[4], int msb, int lsb, unsigned value)
{
    int bit;

    for (bit = lsb; bit <= msb; bit++) {
        word[bit / 32] &= ~(1u << (bit % 32));
        word[bit / 32] |= (value & 1u) << (bit % 32);
        value >>= 1;
    }
}

static void split(const uint32_t word[4], int *w0, int *w1, int *w2, int *w3)
{
    *w0 = (int)word[0];
    *w1 = (int)word[1];
    *w2 = (int)word[2];
    *w3 = (int)word[3];
}

/* -----------------------------------------------------------------------------
 * Picture store
 * -----------------------------------------------------------------------------
 */
static int picture_ready(int slot)
{
    return slot >= 0 && slot < SLOT_N && pictures[slot].data != NULL;
}

static int allocate_picture(int slot, int width, int height, int ten_bit)
{
    picture_t *picture;
    uint16_t  *data;

    if (slot < 0 || slot >= SLOT_N || width < 1 || width > MAX_WIDTH ||
        height < 1 || height > MAX_HEIGHT)
        return -1;
    data = (uint16_t *)malloc(sizeof *data * (size_t)width * (size_t)height);
    if (data == NULL)
        return -1;
    picture = &pictures[slot];
    free(picture->data);
    picture->data = data;
    picture->width = width;
    picture->height = height;
    picture->ten_bit = ten_bit != 0;
    return 0;
}

int kme_frac_model_load(int slot, const char *path, int frame, int width,
                        int height, int ten_bit)
{
    size_t         samples = (size_t)width * (size_t)height;
    size_t         bytes;
    unsigned char *buffer;
    FILE          *file;
    size_t         got;
    size_t         i;

    if (path == NULL || frame < 0 || width < 1 || width > MAX_WIDTH ||
        height < 1 || height > MAX_HEIGHT)
        return -1;
    bytes = samples * (ten_bit ? 2 : 1);
    buffer = (unsigned char *)malloc(bytes);
    if (buffer == NULL)
        return -1;
    file = fopen(path, "rb");
    if (file == NULL) {
        free(buffer);
        return -1;
    }
    if (fseek(file, (long)bytes * frame, SEEK_SET) != 0) {
        fclose(file);
        free(buffer);
        return -1;
    }
    got = fread(buffer, 1, bytes, file);
    fclose(file);
    if (got != bytes || allocate_picture(slot, width, height, ten_bit) != 0) {
        free(buffer);
        return -1;
    }

    for (i = 0; i < samples; i++) {
        if (ten_bit)
            pictures[slot].data[i] =
                (uint16_t)((buffer[2 * i] | buffer[2 * i + 1] << 8) & 0x3FF);
        else
            pictures[slot].data[i] = buffer[i];
    }
    free(buffer);
    return 0;
}

static int triangle(int t, int half)
{
    int period = 2 * half;
    int phase = ((t % period) + period) % period;

    return phase <= half ? phase : period - phase;
}

/* Counter-based generator, so a picture is the same on every platform */
static uint32_t noise_next(uint32_t *state)
{
    uint32_t z;

    *state += 0x9E3779B9u;
    z = *state;
    z = (z ^ (z >> 16)) * 0x85EBCA6Bu;
    z = (z ^ (z >> 13)) * 0xC2B2AE35u;
    return z ^ (z >> 16);
}

int kme_frac_model_synth(int slot, int kind, int seed, int width, int height,
                         int ten_bit)
{
    unsigned  mask = ten_bit ? 0x3FFu : 0xFFu;
    uint32_t  state = (uint32_t)seed;
    uint16_t *data;
    int       x, y;

    if (kind != KME_FRAC_SYN_FLAT && kind != KME_FRAC_SYN_NOISE &&
        kind != KME_FRAC_SYN_GRADIENT)
        return -1;
    if (allocate_picture(slot, width, height, ten_bit) != 0)
        return -1;
    data = pictures[slot].data;

    for (y = 0; y < height; y++) {
        for (x = 0; x < width; x++) {
            unsigned value;

            if (kind == KME_FRAC_SYN_FLAT) {
                value = (unsigned)seed & mask;
            } else if (kind == KME_FRAC_SYN_NOISE) {
                value = (noise_next(&state) >> 16) & mask;
            } else {
                value = (unsigned)(triangle(x - seed, 127) +
                                   triangle(y, 64) / 2);
                if (ten_bit)
                    value *= 4;
            }
            data[(size_t)y * width + x] = (uint16_t)value;
        }
    }
    return 0;
}

int kme_frac_model_sample(int slot, int x, int y)
{
    const picture_t *picture;

    if (!picture_ready(slot))
        return -1;
    picture = &pictures[slot];
    if (x < 0 || x >= picture->width || y < 0 || y >= picture->height)
        return -1;
    return picture->data[(size_t)y * picture->width + x];
}

int kme_frac_model_set_sample(int slot, int x, int y, int value)
{
    picture_t *picture;
    int        maximum;

    if (!picture_ready(slot))
        return -1;
    picture = &pictures[slot];
    maximum = picture->ten_bit ? 1023 : 255;
    if (x < 0 || x >= picture->width || y < 0 || y >= picture->height ||
        value < 0 || value > maximum)
        return -1;
    picture->data[(size_t)y * picture->width + x] = (uint16_t)value;
    return 0;
}

void kme_frac_model_set_cost(int index, int value)
{
    if (index >= 0 && index < TABLE_N)
        cost_table[index] = (unsigned)value & 0xFFFFu;
}

/* Reference sample with edge replication */
static int ref_sample(const picture_t *picture, int x, int y)
{
    x = clamp(x, 0, picture->width - 1);
    y = clamp(y, 0, picture->height - 1);
    return picture->data[(size_t)y * picture->width + x];
}

/* -----------------------------------------------------------------------------
 * Prediction samples
 * -----------------------------------------------------------------------------
 */
static int bit_depth(const picture_t *picture)
{
    return picture->ten_bit ? 10 : 8;
}

static int intermediate(const picture_t *picture, int x, int y, int qx,
                        int qy)
{
    int depth = bit_depth(picture);
    int shift1 = depth - 8;
    int shift3 = 14 - depth;
    int fx = qx & 3;
    int fy = qy & 3;
    int xi = x + floor4(qx);
    int yi = y + floor4(qy);
    int k, n;

    if (fx == 0 && fy == 0)
        return ref_sample(picture, xi, yi) << shift3;

    if (fy == 0) {
        int64_t sum = 0;

        for (k = 0; k < 8; k++)
            sum += taps[fx][k] * ref_sample(picture, xi + k - 3, yi);
        return (int)shift_down(sum, shift1);
    }

    if (fx == 0) {
        int64_t sum = 0;

        for (k = 0; k < 8; k++)
            sum += taps[fy][k] * ref_sample(picture, xi, yi + k - 3);
        return (int)shift_down(sum, shift1);
    }

    {
        int64_t outer = 0;

        for (n = 0; n < 8; n++) {
            int64_t inner = 0;

            for (k = 0; k < 8; k++)
                inner += taps[fx][k] *
                         ref_sample(picture, xi + k - 3, yi + n - 3);
            outer += taps[fy][n] * shift_down(inner, shift1);
        }
        return (int)shift_down(outer, 6);
    }
}

static int uni_sample(int p, int depth)
{
    int64_t value = shift_down((int64_t)p + (1 << (13 - depth)), 14 - depth);

    return (int)(value < 0 ? 0 : value > (1 << depth) - 1 ? (1 << depth) - 1
                                                           : value);
}

static int bi_sample(int p0, int p1, int depth)
{
    int64_t value = shift_down((int64_t)p0 + p1 + (1 << (14 - depth)),
                               15 - depth);

    return (int)(value < 0 ? 0 : value > (1 << depth) - 1 ? (1 << depth) - 1
                                                           : value);
}

/* -----------------------------------------------------------------------------
 * SATD
 * -----------------------------------------------------------------------------
 */

/* In-place 8-point Walsh-Hadamard butterfly over values a stride apart */
static void butterfly8(int64_t *v, int stride)
{
    int span, start, k;

    for (span = 1; span < 8; span <<= 1) {
        for (start = 0; start < 8; start += 2 * span) {
            for (k = start; k < start + span; k++) {
                int64_t a = v[k * stride];
                int64_t b = v[(k + span) * stride];

                v[k * stride] = a + b;
                v[(k + span) * stride] = a - b;
            }
        }
    }
}

static int64_t tile_satd(const int64_t difference[TILE * TILE])
{
    int64_t v[TILE * TILE];
    int64_t sum = 0;
    int     k;

    memcpy(v, difference, sizeof v);
    for (k = 0; k < TILE; k++)
        butterfly8(&v[k * TILE], 1);
    for (k = 0; k < TILE; k++)
        butterfly8(&v[k], TILE);
    for (k = 0; k < TILE * TILE; k++)
        sum += v[k] < 0 ? -v[k] : v[k];
    return (sum + 2) >> 2;
}

/* SATD of the block against prediction samples held row by row */
static int64_t block_satd(const picture_t *cur, int bx, int by, int size,
                          const int *prediction)
{
    int64_t total = 0;
    int     tx, ty, i, j;

    for (ty = 0; ty < size; ty += TILE) {
        for (tx = 0; tx < size; tx += TILE) {
            int64_t difference[TILE * TILE];

            if (bx + tx >= cur->width || by + ty >= cur->height)
                continue;
            for (i = 0; i < TILE; i++) {
                for (j = 0; j < TILE; j++) {
                    int x = bx + tx + j;
                    int y = by + ty + i;
                    int64_t d = 0;

                    if (x < cur->width && y < cur->height)
                        d = (int64_t)cur->data[(size_t)y * cur->width + x] -
                            prediction[(ty + i) * size + tx + j];
                    difference[i * TILE + j] = d;
                }
            }
            total += tile_satd(difference);
        }
    }
    return total;
}

static void predict_intermediate(const picture_t *picture, int bx, int by,
                                 int size, int qx, int qy, int *out)
{
    int i, j;

    for (i = 0; i < size; i++)
        for (j = 0; j < size; j++)
            out[i * size + j] = intermediate(picture, bx + j, by + i, qx, qy);
}

static int64_t uni_satd(const picture_t *cur, const picture_t *ref, int bx,
                        int by, int size, int qx, int qy)
{
    int     *samples = (int *)malloc(sizeof(int) * (size_t)size * size);
    int      depth = bit_depth(ref);
    int64_t  satd;
    int      k;

    predict_intermediate(ref, bx, by, size, qx, qy, samples);
    for (k = 0; k < size * size; k++)
        samples[k] = uni_sample(samples[k], depth);
    satd = block_satd(cur, bx, by, size, samples);
    free(samples);
    return satd;
}

static int64_t bi_satd(const picture_t *cur, const picture_t *ref0,
                       const picture_t *ref1, int bx, int by, int size,
                       int q0x, int q0y, int q1x, int q1y)
{
    int     *p0 = (int *)malloc(sizeof(int) * (size_t)size * size);
    int     *p1 = (int *)malloc(sizeof(int) * (size_t)size * size);
    int      depth = bit_depth(ref0);
    int64_t  satd;
    int      k;

    predict_intermediate(ref0, bx, by, size, q0x, q0y, p0);
    predict_intermediate(ref1, bx, by, size, q1x, q1y, p1);
    for (k = 0; k < size * size; k++)
        p0[k] = bi_sample(p0[k], p1[k], depth);
    satd = block_satd(cur, bx, by, size, p0);
    free(p0);
    free(p1);
    return satd;
}

/* -----------------------------------------------------------------------------
 * Window rule and vector cost
 * -----------------------------------------------------------------------------
 */
static int outside_span(int origin, int base, int size, int range, int q)
{
    int whole = floor4(q);
    int low = origin + whole;
    int high = origin + whole + size - 1;
    int start = base - range;
    int end = base + CTU_SIZE - 1 + range;

    if ((q & 3) != 0) {
        low -= 3;
        high += 4;
    }
    return low < start || high > end;
}

static int window_skips(int bx, int by, int size, int rx, int ry, int qx,
                        int qy)
{
    int x0 = bx - bx % CTU_SIZE;
    int y0 = by - by % CTU_SIZE;

    return outside_span(bx, x0, size, rx, qx) ||
           outside_span(by, y0, size, ry, qy);
}

static int64_t vector_cost(const unsigned *table, int qx, int qy, int pmvx,
                           int pmvy)
{
    int dx = abs(qx - 4 * pmvx);
    int dy = abs(qy - 4 * pmvy);

    return (int64_t)table[dx > TABLE_MAX ? TABLE_MAX : dx] +
           table[dy > TABLE_MAX ? TABLE_MAX : dy];
}

/* -----------------------------------------------------------------------------
 * Refinement of one block and reference
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int     qx;
    int     qy;
    int64_t satd;
    int64_t cost;
    int     fedge;
} refined_t;

typedef struct {
    const picture_t *cur;
    const picture_t *ref;
    const unsigned  *table;
    int              bx;
    int              by;
    int              size;
    int              rx;
    int              ry;
    int              pmvx;
    int              pmvy;
} target_t;

/* Candidate q, unless the window rule skips it */
static void try_candidate(const target_t *t, int qx, int qy, refined_t *best)
{
    int64_t satd, cost;

    if (window_skips(t->bx, t->by, t->size, t->rx, t->ry, qx, qy)) {
        best->fedge = 1;
        return;
    }
    satd = uni_satd(t->cur, t->ref, t->bx, t->by, t->size, qx, qy);
    cost = satd + vector_cost(t->table, qx, qy, t->pmvx, t->pmvy);
    if (cost >= best->cost)
        return;
    best->qx = qx;
    best->qy = qy;
    best->satd = satd;
    best->cost = cost;
}

static refined_t refine(const target_t *t, int vx, int vy)
{
    refined_t best;
    int       cx = 4 * vx;
    int       cy = 4 * vy;
    int       hx, hy, k;

    /* center */
    best.qx = cx;
    best.qy = cy;
    best.fedge = 0;
    best.satd = uni_satd(t->cur, t->ref, t->bx, t->by, t->size, cx, cy);
    best.cost = best.satd + vector_cost(t->table, cx, cy, t->pmvx, t->pmvy);

    /* half round */
    for (k = 0; k < 8; k++)
        try_candidate(t, cx + half_offsets[k][0], cy + half_offsets[k][1],
                      &best);

    /* quarter round around the half-round winner */
    hx = best.qx;
    hy = best.qy;
    for (k = 0; k < 8; k++)
        try_candidate(t, hx + quarter_offsets[k][0],
                      hy + quarter_offsets[k][1], &best);
    return best;
}

/* -----------------------------------------------------------------------------
 * Expected record walk
 * -----------------------------------------------------------------------------
 */

/* Blocks of a picture in record order. Fills the positions when given and
 * returns the count. */
static int walk_blocks(int width, int height, int size, int *xs, int *ys)
{
    int count = 0;
    int ctu_x, ctu_y, x, y;

    for (ctu_y = 0; ctu_y < height; ctu_y += CTU_SIZE)
        for (ctu_x = 0; ctu_x < width; ctu_x += CTU_SIZE)
            for (y = ctu_y; y < ctu_y + CTU_SIZE; y += size)
                for (x = ctu_x; x < ctu_x + CTU_SIZE; x += size) {
                    if (x >= width || y >= height)
                        continue;
                    if (xs != NULL) {
                        xs[count] = x;
                        ys[count] = y;
                    }
                    count++;
                }
    return count;
}

int kme_frac_model_expected_records(int width, int height, int block,
                                    int two_ref)
{
    int size = block_size(block);

    if (size == 0 || width < 1 || height < 1)
        return -1;
    return walk_blocks(width, height, size, NULL, NULL) * (two_ref ? 2 : 1);
}

/* -----------------------------------------------------------------------------
 * Jobs
 * -----------------------------------------------------------------------------
 */
static void clear_job(void)
{
    free(job.block_x);
    free(job.block_y);
    free(job.taken);
    free(job.out);
    memset(&job, 0, sizeof job);
}

int kme_frac_model_job(int block, int two_ref, int ten_bit, int rx, int ry,
                       int in_tag, int out_tag)
{
    int size = block_size(block);
    int refs = two_ref ? 2 : 1;
    int width, height, slot;

    clear_job();
    if (size == 0 || !picture_ready(KME_FRAC_PIC_CUR))
        return -1;
    width = pictures[KME_FRAC_PIC_CUR].width;
    height = pictures[KME_FRAC_PIC_CUR].height;

    /* submit check */
    if (width < JOB_MIN_SIZE || width > JOB_MAX_W || width % 8 != 0 ||
        height < JOB_MIN_SIZE || height > JOB_MAX_H ||
        rx < JOB_MIN_RANGE || rx > JOB_MAX_RX ||
        ry < JOB_MIN_RANGE || ry > JOB_MAX_RY)
        return -1;
    for (slot = 0; slot <= refs; slot++) {
        if (!picture_ready(slot) || pictures[slot].width != width ||
            pictures[slot].height != height ||
            pictures[slot].ten_bit != (ten_bit != 0))
            return -1;
    }

    job.size = size;
    job.block = block_code(size);
    job.two_ref = two_ref != 0;
    job.refs = refs;
    job.ten_bit = ten_bit != 0;
    job.rx = rx;
    job.ry = ry;
    job.in_tag = in_tag & 0xFFFF;
    job.out_tag = out_tag & 0xFFFF;
    job.width = width;
    job.height = height;
    memcpy(job.table, cost_table, sizeof job.table);

    job.blocks = walk_blocks(width, height, size, NULL, NULL);
    job.block_x = (int *)malloc(sizeof(int) * (size_t)job.blocks);
    job.block_y = (int *)malloc(sizeof(int) * (size_t)job.blocks);
    job.expected = job.blocks * refs;
    job.taken = (taken_t *)calloc((size_t)job.expected, sizeof(taken_t));
    if (job.block_x == NULL || job.block_y == NULL || job.taken == NULL) {
        clear_job();
        return -1;
    }
    walk_blocks(width, height, size, job.block_x, job.block_y);
    job.valid = 1;
    return 0;
}

/* -----------------------------------------------------------------------------
 * Input checks
 * -----------------------------------------------------------------------------
 */
static int record_code(const uint32_t word[4], int tlast)
{
    int index = job.taken_count;
    int block_index, ref;

    if (tlast)
        return KME_FRAC_CODE_FORMAT;
    if (index >= job.expected)
        return KME_FRAC_CODE_EXTRA;
    if ((int)get_bits(word, F_BLOCK) != job.block)
        return KME_FRAC_CODE_BLOCK;

    block_index = index / job.refs;
    ref = index % job.refs;
    if ((int)get_bits(word, F_BLOCK_X) != job.block_x[block_index] ||
        (int)get_bits(word, F_BLOCK_Y) != job.block_y[block_index])
        return KME_FRAC_CODE_POS;
    if ((int)get_bits(word, F_REF) != ref)
        return KME_FRAC_CODE_REF;
    if (abs(sign_extend(get_bits(word, F_MV_X), 8)) > job.rx ||
        abs(sign_extend(get_bits(word, F_MV_Y), 8)) > job.ry)
        return KME_FRAC_CODE_VECTOR;
    if (abs(sign_extend(get_bits(word, F_PMV_X), 8)) > job.rx ||
        abs(sign_extend(get_bits(word, F_PMV_Y), 7)) > job.ry)
        return KME_FRAC_CODE_PMV;
    return KME_FRAC_CODE_NONE;
}

static int trailer_code(const uint32_t word[4], int tlast)
{
    int status = (int)get_bits(word, F_STATUS);

    if (!tlast)
        return KME_FRAC_CODE_FORMAT;
    if (status == KME_FRAC_ST_DONE) {
        if (job.taken_count < job.expected)
            return KME_FRAC_CODE_EARLY;
        if (get_bits(word, F_COUNT) != (unsigned)job.taken_count)
            return KME_FRAC_CODE_COUNT;
    }
    if (status == KME_FRAC_ST_ERROR)
        return KME_FRAC_CODE_ERROR;
    if (status == KME_FRAC_ST_ABORTED)
        return KME_FRAC_CODE_ABORTED;
    return KME_FRAC_CODE_NONE;
}

static int fail(int code)
{
    job.end = END_FAILED;
    job.error_code = code;
    job.error_index = job.taken_count;
    return KME_FRAC_IN_FAILED;
}

int kme_frac_model_input(int w0, int w1, int w2, int w3, int tlast)
{
    uint32_t word[4];
    int      type, code;
    taken_t *record;

    if (!job.valid || job.finished || job.end != END_OPEN)
        return KME_FRAC_IN_CLOSED;
    word[0] = (uint32_t)w0;
    word[1] = (uint32_t)w1;
    word[2] = (uint32_t)w2;
    word[3] = (uint32_t)w3;

    /* tag rule */
    if ((int)get_bits(word, F_TAG) != job.in_tag) {
        job.dropped++;
        return KME_FRAC_IN_DROPPED;
    }

    type = (int)get_bits(word, F_TYPE);
    if (type != TYPE_RECORD && type != TYPE_TRAILER)
        return fail(KME_FRAC_CODE_FORMAT);

    if (type == TYPE_TRAILER) {
        code = trailer_code(word, tlast);
        if (code != KME_FRAC_CODE_NONE)
            return fail(code);
        if (get_bits(word, F_STATUS) == KME_FRAC_ST_FLUSHED) {
            job.end = END_FLUSHED;
            return KME_FRAC_IN_FLUSHED;
        }
        job.end = END_DONE;
        return KME_FRAC_IN_DONE;
    }

    code = record_code(word, tlast);
    if (code != KME_FRAC_CODE_NONE)
        return fail(code);
    record = &job.taken[job.taken_count++];
    record->mvx = sign_extend(get_bits(word, F_MV_X), 8);
    record->mvy = sign_extend(get_bits(word, F_MV_Y), 8);
    record->pmvx = sign_extend(get_bits(word, F_PMV_X), 8);
    record->pmvy = sign_extend(get_bits(word, F_PMV_Y), 7);
    record->flags = (int)get_bits(word, F_FLAGS);
    return KME_FRAC_IN_KEPT;
}

int kme_frac_model_error_code(void)
{
    return job.error_code;
}

int kme_frac_model_error_index(void)
{
    return job.error_index;
}

int kme_frac_model_dropped(void)
{
    return (int)job.dropped;
}

/* -----------------------------------------------------------------------------
 * Output beats
 * -----------------------------------------------------------------------------
 */
static void pack_uni(beat_t *beat, int ref, int bx, int by, int flags,
                     const refined_t *best)
{
    memset(beat, 0, sizeof *beat);
    put_bits(beat->word, F_TYPE, TYPE_RECORD);
    put_bits(beat->word, F_REF, (unsigned)ref);
    put_bits(beat->word, F_BLOCK, (unsigned)job.block);
    put_bits(beat->word, F_FLAGS, (unsigned)flags);
    put_bits(beat->word, F_FEDGE, (unsigned)best->fedge);
    put_bits(beat->word, F_TAG, (unsigned)job.out_tag);
    put_bits(beat->word, F_BLOCK_X, (unsigned)bx);
    put_bits(beat->word, F_BLOCK_Y, (unsigned)by);
    put_bits(beat->word, F_QMV_X, (unsigned)best->qx);
    put_bits(beat->word, F_QMV_Y, (unsigned)best->qy);
    put_bits(beat->word, F_SATD, (unsigned)best->satd);
    put_bits(beat->word, F_COST, (unsigned)best->cost);
}

static void pack_bi(beat_t *beat, int bx, int by, int64_t satd, int64_t cost)
{
    memset(beat, 0, sizeof *beat);
    put_bits(beat->word, F_TYPE, TYPE_BI);
    put_bits(beat->word, F_BLOCK, (unsigned)job.block);
    put_bits(beat->word, F_TAG, (unsigned)job.out_tag);
    put_bits(beat->word, F_BLOCK_X, (unsigned)bx);
    put_bits(beat->word, F_BLOCK_Y, (unsigned)by);
    put_bits(beat->word, F_SATD, (unsigned)satd);
    put_bits(beat->word, F_COST, (unsigned)cost);
}

static void pack_trailer(beat_t *beat, int tag, int status, unsigned count)
{
    memset(beat, 0, sizeof *beat);
    put_bits(beat->word, F_TYPE, TYPE_TRAILER);
    put_bits(beat->word, F_STATUS, (unsigned)status);
    put_bits(beat->word, F_TAG, (unsigned)tag);
    put_bits(beat->word, F_COUNT, count);
    beat->last = 1;
}

int kme_frac_model_finish(int status)
{
    int complete, per_block, b, r, count;

    if (!job.valid || job.finished)
        return -1;
    if (status == KME_FRAC_ST_MODEL) {
        if (job.end == END_DONE)
            status = KME_FRAC_ST_DONE;
        else if (job.end == END_FAILED)
            status = KME_FRAC_ST_ERROR;
        else if (job.end == END_FLUSHED)
            status = KME_FRAC_ST_FLUSHED;
        else
            return -1;
    } else if (status != KME_FRAC_ST_ERROR && status != KME_FRAC_ST_ABORTED) {
        return -1;
    }

    complete = job.taken_count / job.refs;
    per_block = job.refs + (job.two_ref ? 1 : 0);
    job.out = (beat_t *)calloc((size_t)complete * per_block + 1,
                               sizeof(beat_t));
    if (job.out == NULL)
        return -1;

    count = 0;
    for (b = 0; b < complete; b++) {
        refined_t best[REF_N];
        int       bx = job.block_x[b];
        int       by = job.block_y[b];

        for (r = 0; r < job.refs; r++) {
            const taken_t *in = &job.taken[b * job.refs + r];
            target_t       t;

            t.cur = &pictures[KME_FRAC_PIC_CUR];
            t.ref = &pictures[KME_FRAC_PIC_REF0 + r];
            t.table = job.table;
            t.bx = bx;
            t.by = by;
            t.size = job.size;
            t.rx = job.rx;
            t.ry = job.ry;
            t.pmvx = in->pmvx;
            t.pmvy = in->pmvy;
            best[r] = refine(&t, in->mvx, in->mvy);
            pack_uni(&job.out[count++], r, bx, by, in->flags, &best[r]);
        }

        if (job.two_ref) {
            const taken_t *in0 = &job.taken[b * 2];
            const taken_t *in1 = &job.taken[b * 2 + 1];
            int64_t satd = bi_satd(&pictures[KME_FRAC_PIC_CUR],
                                   &pictures[KME_FRAC_PIC_REF0],
                                   &pictures[KME_FRAC_PIC_REF1], bx, by,
                                   job.size, best[0].qx, best[0].qy,
                                   best[1].qx, best[1].qy);
            int64_t cost = satd +
                vector_cost(job.table, best[0].qx, best[0].qy, in0->pmvx,
                            in0->pmvy) +
                vector_cost(job.table, best[1].qx, best[1].qy, in1->pmvx,
                            in1->pmvy);

            pack_bi(&job.out[count++], bx, by, satd, cost);
        }
    }

    pack_trailer(&job.out[count], job.out_tag, status, (unsigned)count);
    job.out_count = count + 1;
    job.finished = 1;
    return job.out_count;
}

void kme_frac_model_output(int index, int *w0, int *w1, int *w2, int *w3,
                           int *tlast)
{
    static const uint32_t zero[4] = {0, 0, 0, 0};
    const uint32_t       *word = zero;
    int                   last = 0;

    if (job.finished && index >= 0 && index < job.out_count) {
        word = job.out[index].word;
        last = job.out[index].last;
    }
    split(word, w0, w1, w2, w3);
    *tlast = last;
}

/* -----------------------------------------------------------------------------
 * Direct computations
 * -----------------------------------------------------------------------------
 */
static const picture_t *reference(int ref)
{
    if (ref < 0 || ref >= REF_N || !picture_ready(KME_FRAC_PIC_REF0 + ref))
        return NULL;
    return &pictures[KME_FRAC_PIC_REF0 + ref];
}

int kme_frac_model_pred_int(int ref, int x, int y, int qx, int qy)
{
    const picture_t *picture = reference(ref);

    return picture == NULL ? 0 : intermediate(picture, x, y, qx, qy);
}

int kme_frac_model_pred_uni(int ref, int x, int y, int qx, int qy)
{
    const picture_t *picture = reference(ref);

    if (picture == NULL)
        return -1;
    return uni_sample(intermediate(picture, x, y, qx, qy),
                      bit_depth(picture));
}

int kme_frac_model_pred_bi(int x, int y, int q0x, int q0y, int q1x, int q1y)
{
    const picture_t *ref0 = reference(0);
    const picture_t *ref1 = reference(1);

    if (ref0 == NULL || ref1 == NULL)
        return -1;
    return bi_sample(intermediate(ref0, x, y, q0x, q0y),
                     intermediate(ref1, x, y, q1x, q1y), bit_depth(ref0));
}

int kme_frac_model_direct_satd(int ref, int bx, int by, int size, int qx,
                               int qy)
{
    const picture_t *picture = reference(ref);

    size = block_size(size);
    if (picture == NULL || size == 0 || !picture_ready(KME_FRAC_PIC_CUR))
        return -1;
    return (int)uni_satd(&pictures[KME_FRAC_PIC_CUR], picture, bx, by, size,
                         qx, qy);
}

int kme_frac_model_direct_bi_satd(int bx, int by, int size, int q0x, int q0y,
                                  int q1x, int q1y)
{
    size = block_size(size);
    if (reference(0) == NULL || reference(1) == NULL || size == 0 ||
        !picture_ready(KME_FRAC_PIC_CUR))
        return -1;
    return (int)bi_satd(&pictures[KME_FRAC_PIC_CUR], reference(0),
                        reference(1), bx, by, size, q0x, q0y, q1x, q1y);
}

int kme_frac_model_vcost(int qx, int qy, int pmvx, int pmvy)
{
    return (int)vector_cost(cost_table, qx, qy, pmvx, pmvy);
}

int kme_frac_model_skipped(int bx, int by, int size, int rx, int ry, int qx,
                           int qy)
{
    size = block_size(size);
    if (size == 0)
        return -1;
    return window_skips(bx, by, size, rx, ry, qx, qy);
}

int kme_frac_model_exhaustive(int ref, int bx, int by, int size, int vx,
                              int vy, int pmvx, int pmvy, int *qx, int *qy)
{
    const picture_t *picture = reference(ref);
    int64_t          best = -1;
    int              ex, ey;

    size = block_size(size);
    if (!job.valid || picture == NULL || size == 0)
        return -1;
    *qx = 4 * vx;
    *qy = 4 * vy;
    for (ey = -3; ey <= 3; ey++) {
        for (ex = -3; ex <= 3; ex++) {
            int     x = 4 * vx + ex;
            int     y = 4 * vy + ey;
            int64_t cost;

            if (window_skips(bx, by, size, job.rx, job.ry, x, y))
                continue;
            cost = uni_satd(&pictures[KME_FRAC_PIC_CUR], picture, bx, by,
                            size, x, y) +
                   vector_cost(cost_table, x, y, pmvx, pmvy);
            if (best < 0 || cost < best) {
                best = cost;
                *qx = x;
                *qy = y;
            }
        }
    }
    return (int)best;
}

/* -----------------------------------------------------------------------------
 * Input stream beats
 * -----------------------------------------------------------------------------
 */
void kme_frac_model_make_record(int tag, int block, int bx, int by, int ref,
                                int mvx, int mvy, int pmvx, int pmvy,
                                int flags, int *w0, int *w1, int *w2,
                                int *w3)
{
    uint32_t word[4] = {0, 0, 0, 0};
    int      size = block_size(block);
    unsigned code = size != 0 && block > 3 ? (unsigned)block_code(size)
                                           : (unsigned)block;

    put_bits(word, F_TYPE, TYPE_RECORD);
    put_bits(word, F_REF, (unsigned)ref);
    put_bits(word, F_BLOCK, code);
    put_bits(word, F_FLAGS, (unsigned)flags);
    put_bits(word, F_PMV_Y, (unsigned)pmvy);
    put_bits(word, F_TAG, (unsigned)tag);
    put_bits(word, F_BLOCK_X, (unsigned)bx);
    put_bits(word, F_BLOCK_Y, (unsigned)by);
    put_bits(word, F_MV_X, (unsigned)mvx);
    put_bits(word, F_MV_Y, (unsigned)mvy);
    put_bits(word, F_PMV_X, (unsigned)pmvx);
    split(word, w0, w1, w2, w3);
}

void kme_frac_model_make_trailer(int tag, int status, int count, int *w0,
                                 int *w1, int *w2, int *w3)
{
    beat_t beat;

    pack_trailer(&beat, tag, status, (unsigned)count);
    split(beat.word, w0, w1, w2, w3);
}
