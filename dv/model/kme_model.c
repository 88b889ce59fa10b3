/* =============================================================================
 * kme_model.c : reference model of the motion search
 * =============================================================================
 */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kme_model.h"

/* -----------------------------------------------------------------------------
 * Constants
 * -----------------------------------------------------------------------------
 */
#define SLOT_N        3
#define TABLE_N       64
#define TABLE_MAX     63
#define CTU_SIZE      64
#define MAX_WIDTH     4096
#define MAX_HEIGHT    4096
#define MAX_RANGE     127
#define UNIT_SIZE     16
#define UNIT_SHIFT    4
#define MAX_UNITS_X   (MAX_WIDTH / UNIT_SIZE)
#define MAX_UNITS_Y   (MAX_HEIGHT / UNIT_SIZE)
#define REF_N         2

#define FLAG_CAP      1
#define FLAG_EDGE     2
#define FLAG_EARLY    4

/* Stream beat fields, as msb and lsb */
#define B_TYPE_MSB      1
#define B_TYPE_LSB      0
#define B_REF_BIT       2
#define B_BLOCK_MSB     4
#define B_BLOCK_LSB     3
#define B_CAP_BIT       5
#define B_EDGE_BIT      6
#define B_EARLY_BIT     7
#define B_TAG_MSB      31
#define B_TAG_LSB      16
#define B_BLOCK_X_MSB  43
#define B_BLOCK_X_LSB  32
#define B_BLOCK_Y_MSB  55
#define B_BLOCK_Y_LSB  44
#define B_MV_X_MSB     63
#define B_MV_X_LSB     56
#define B_MV_Y_MSB     71
#define B_MV_Y_LSB     64
#define B_SAD_MSB      93
#define B_SAD_LSB      72
#define B_COST_MSB    118
#define B_COST_LSB     96
#define B_PMV_X_MSB   127
#define B_PMV_X_LSB   120
#define B_PMV_Y_MSB    14
#define B_PMV_Y_LSB     8
#define TYPE_RECORD     1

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
    int ref;
    int bx;
    int by;
    int mvx;
    int mvy;
    int sad;
    int cost;
    int flags;
    int pmvx;
    int pmvy;
    int winner;
    int round_cost;
    int coloc_x;
    int coloc_y;
    int predictors;
} record_t;

typedef struct {
    int       valid;
    int       size;
    int       two_ref;
    int       rx;
    int       ry;
    int       tag;
    int       width;
    int       height;
    unsigned  table[TABLE_N];
    int       count;
    record_t *records;
    int       units_x;
    int       units_y;
    int16_t  *field;
} job_t;

static picture_t pictures[SLOT_N];
static unsigned  cost_table[TABLE_N];
static job_t     last_job;

/* Input vector field, x and y per unit and reference */
static int16_t   field_in[REF_N][MAX_UNITS_Y][MAX_UNITS_X][2];

/* -----------------------------------------------------------------------------
 * Helpers
 * -----------------------------------------------------------------------------
 */
static int clamp(int value, int low, int high)
{
    return value < low ? low : value > high ? high : value;
}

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

/* Low 16 bits as a two's complement value */
static int signed16(int value)
{
    return (int)(int16_t)(uint16_t)((unsigned)value & 0xFFFFu);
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

static unsigned vector_cost(const unsigned *table, int px, int py, int pmvx,
                            int pmvy)
{
    int dx = abs(px - pmvx);
    int dy = abs(py - pmvy);
    return table[dx > TABLE_MAX ? TABLE_MAX : dx] +
           table[dy > TABLE_MAX ? TABLE_MAX : dy];
}

static int picture_ready(int slot)
{
    return slot >= 0 && slot < SLOT_N && pictures[slot].data != NULL;
}

static int same_format(int a, int b)
{
    return pictures[a].width == pictures[b].width &&
           pictures[a].height == pictures[b].height &&
           pictures[a].ten_bit == pictures[b].ten_bit;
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

/* -----------------------------------------------------------------------------
 * Picture loading and synthesis
 * -----------------------------------------------------------------------------
 */
int kme_model_load(int slot, const char *path, int frame, int width,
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

/* Triangle wave of slope 1 between 0 and half */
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

int kme_model_synth(int slot, int kind, int seed, int width, int height,
                    int ten_bit)
{
    unsigned  mask = ten_bit ? 0x3FFu : 0xFFu;
    uint32_t  state = (uint32_t)seed;
    uint16_t *data;
    int       x, y;

    if (kind != KME_SYN_FLAT && kind != KME_SYN_NOISE &&
        kind != KME_SYN_GRADIENT)
        return -1;
    if (allocate_picture(slot, width, height, ten_bit) != 0)
        return -1;
    data = pictures[slot].data;

    for (y = 0; y < height; y++) {
        for (x = 0; x < width; x++) {
            unsigned value;

            if (kind == KME_SYN_FLAT) {
                value = (unsigned)seed & mask;
            } else if (kind == KME_SYN_NOISE) {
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

int kme_model_sample(int slot, int x, int y)
{
    const picture_t *picture;

    if (!picture_ready(slot))
        return -1;
    picture = &pictures[slot];
    if (x < 0 || x >= picture->width || y < 0 || y >= picture->height)
        return -1;
    return picture->data[(size_t)y * picture->width + x];
}

int kme_model_set_sample(int slot, int x, int y, int value)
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

void kme_model_set_cost(int index, int value)
{
    if (index >= 0 && index < TABLE_N)
        cost_table[index] = (unsigned)value & 0xFFFFu;
}

/* -----------------------------------------------------------------------------
 * Input vector field
 * -----------------------------------------------------------------------------
 */
void kme_model_clear_field(void)
{
    memset(field_in, 0, sizeof field_in);
}

void kme_model_set_field(int ux, int uy, int ref, int vx, int vy)
{
    if (ux < 0 || ux >= MAX_UNITS_X || uy < 0 || uy >= MAX_UNITS_Y ||
        ref < 0 || ref >= REF_N)
        return;
    field_in[ref][uy][ux][0] = (int16_t)signed16(vx);
    field_in[ref][uy][ux][1] = (int16_t)signed16(vy);
}

/* -----------------------------------------------------------------------------
 * Search
 * -----------------------------------------------------------------------------
 */

/* The search reads a copy of the reference padded by the window range on
 * every side, so clamping costs nothing in the inner loop. The direct
 * functions clamp each sample instead and stay independent of this path. */
typedef struct {
    const uint16_t *cur;
    const uint16_t *ref;
    int             width;
    int             height;
    int             stride;
    int             pad;
    const unsigned *table;
    int             bx;
    int             by;
    int             cols;
    int             rows;
    int             rx;
    int             ry;
    int             pmvx;
    int             pmvy;
} search_t;

typedef struct {
    int      x;
    int      y;
    unsigned sad;
    unsigned cost;
} point_t;

static const int large_offsets[8][2] = {
    { 0, -2}, {-1, -1}, { 1, -1}, {-2,  0},
    { 2,  0}, {-1,  1}, { 1,  1}, { 0,  2}
};

static const int small_offsets[4][2] = {
    { 0, -1}, {-1,  0}, { 1,  0}, { 0,  1}
};

static uint16_t *pad_reference(const picture_t *picture, int pad, int *stride)
{
    int       width = picture->width + 2 * pad;
    int       height = picture->height + 2 * pad;
    uint16_t *out = (uint16_t *)malloc(sizeof *out * (size_t)width *
                                       (size_t)height);
    int       x, y;

    if (out == NULL)
        return NULL;
    for (y = 0; y < height; y++) {
        const uint16_t *source = picture->data +
            (size_t)clamp(y - pad, 0, picture->height - 1) * picture->width;
        uint16_t       *row = out + (size_t)y * width;

        for (x = 0; x < width; x++)
            row[x] = source[clamp(x - pad, 0, picture->width - 1)];
    }
    *stride = width;
    return out;
}

/* Bounded SAD, which stops after the row where the sum reaches limit */
static unsigned search_sad(const search_t *s, int px, int py, unsigned limit)
{
    const uint16_t *cur = s->cur + (size_t)s->by * s->width + s->bx;
    const uint16_t *ref = s->ref + (size_t)(s->by + py + s->pad) * s->stride +
                          (s->bx + px + s->pad);
    unsigned        sum = 0;
    int             i, j;

    for (i = 0; i < s->rows; i++) {
        for (j = 0; j < s->cols; j++) {
            int diff = (int)cur[j] - (int)ref[j];
            sum += (unsigned)(diff < 0 ? -diff : diff);
        }
        if (sum >= limit)
            break;
        cur += s->width;
        ref += s->stride;
    }
    return sum;
}

static void evaluate(const search_t *s, int px, int py, point_t *point)
{
    point->x = px;
    point->y = py;
    point->sad = search_sad(s, px, py, 0xFFFFFFFFu);
    point->cost = point->sad + vector_cost(s->table, px, py, s->pmvx, s->pmvy);
}

static int in_window(const search_t *s, int px, int py)
{
    return abs(px) <= s->rx && abs(py) <= s->ry;
}

static void search_block(const search_t *s, const int predictors[][2],
                         const int sources[], int predictor_count, int cap,
                         unsigned early, point_t *best, int *flags,
                         int *winner, unsigned *round_cost)
{
    point_t point;
    int     iterations = 0;
    int     large = 1;
    int     k;

    *flags = 0;

    /* predictor round */
    evaluate(s, 0, 0, best);
    *winner = KME_WIN_ZERO;
    for (k = 0; k < predictor_count; k++) {
        if (!in_window(s, predictors[k][0], predictors[k][1])) {
            *flags |= FLAG_EDGE;
            continue;
        }
        evaluate(s, predictors[k][0], predictors[k][1], &point);
        if (point.cost < best->cost) {
            *best = point;
            *winner = sources[k];
        }
    }
    *round_cost = best->cost;
    if (early != 0 && best->cost < early) {
        *flags |= FLAG_CAP | FLAG_EARLY;
        return;
    }

    /* diamond rounds */
    for (;;) {
        const int (*offsets)[2] = large ? large_offsets : small_offsets;
        int       offset_count = large ? 8 : 4;
        int       center_x = best->x;
        int       center_y = best->y;
        int       moved = 0;

        if (iterations >= cap) {
            *flags |= FLAG_CAP;
            return;
        }
        for (k = 0; k < offset_count; k++) {
            int px = center_x + offsets[k][0];
            int py = center_y + offsets[k][1];

            if (!in_window(s, px, py)) {
                *flags |= FLAG_EDGE;
                continue;
            }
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
        if (early != 0 && best->cost < early) {
            *flags |= FLAG_CAP | FLAG_EARLY;
            return;
        }
    }
}

/* -----------------------------------------------------------------------------
 * Job
 * -----------------------------------------------------------------------------
 */
enum { PRED_LEFT, PRED_ABOVE, PRED_ARIGHT, PRED_COLOC, PRED_N };

/* Predictor states of a record, two bits each from left up */
enum { PRED_USED, PRED_UNAVAILABLE, PRED_OUTSIDE, PRED_REPEAT };
#define PRED_NEIGHBOR_SHIFT 8

/* Final vectors of one reference, one entry per block */
typedef struct {
    int *mv;
    int  columns;
} grid_t;

/* An above-right block that starts a CTU column is searched later, except
 * from the top block row of a CTU, where it lies in the CTU row above. */
static int neighbor_available(int which, int bx, int by, int size, int width)
{
    int next_ctu = (bx + size) % CTU_SIZE == 0 && by % CTU_SIZE != 0;

    switch (which) {
    case PRED_LEFT:
        return bx > 0;
    case PRED_ABOVE:
        return by > 0;
    default:
        return by > 0 && bx + size < width && !next_ctu;
    }
}

static void grid_get(const grid_t *grid, int size, int bx, int by, int *mvx,
                     int *mvy)
{
    int index = (by / size) * grid->columns + bx / size;

    *mvx = grid->mv[2 * index];
    *mvy = grid->mv[2 * index + 1];
}

static void grid_put(grid_t *grid, int size, int bx, int by, int mvx, int mvy)
{
    int index = (by / size) * grid->columns + bx / size;

    grid->mv[2 * index] = mvx;
    grid->mv[2 * index + 1] = mvy;
}

/* Output field entries of one record. An 8x8 block writes only when it is
 * the top-left block of its unit, and a larger block writes every unit it
 * covers whose top-left sample lies inside the picture. */
static void field_put(const record_t *record)
{
    int span = last_job.size < UNIT_SIZE ? 1 : last_job.size / UNIT_SIZE;
    int ux_first = record->bx >> UNIT_SHIFT;
    int uy_first = record->by >> UNIT_SHIFT;
    int ux, uy;

    if (record->bx % UNIT_SIZE != 0 || record->by % UNIT_SIZE != 0)
        return;
    for (uy = uy_first; uy < uy_first + span && uy < last_job.units_y; uy++) {
        for (ux = ux_first; ux < ux_first + span && ux < last_job.units_x;
             ux++) {
            int16_t *entry = last_job.field +
                             (((size_t)uy * last_job.units_x + ux) * REF_N +
                              record->ref) * 2;

            entry[0] = (int16_t)record->mvx;
            entry[1] = (int16_t)record->mvy;
        }
    }
}

static void release_job(void)
{
    free(last_job.records);
    free(last_job.field);
    memset(&last_job, 0, sizeof last_job);
}

int kme_model_run(int block, int two_ref, int rx, int ry, int cap, int early,
                  int spatial, int coloc, int tag)
{
    int        size = block_size(block);
    int        ref_count = two_ref ? 2 : 1;
    uint16_t  *padded[2] = { NULL, NULL };
    int        stride = 0;
    grid_t     grids[2];
    int        pad;
    int        width, height, columns, rows;
    int        ctu_x, ctu_y, bx, by, ref, index;
    int        failed = 0;

    release_job();
    if (size == 0 || rx < 0 || rx > MAX_RANGE || ry < 0 || ry > MAX_RANGE ||
        cap < 0 || early < 0)
        return -1;
    if (!picture_ready(KME_PIC_CUR) || !picture_ready(KME_PIC_REF0) ||
        !same_format(KME_PIC_CUR, KME_PIC_REF0))
        return -1;
    if (two_ref && (!picture_ready(KME_PIC_REF1) ||
                    !same_format(KME_PIC_CUR, KME_PIC_REF1)))
        return -1;

    width = pictures[KME_PIC_CUR].width;
    height = pictures[KME_PIC_CUR].height;
    columns = (width + size - 1) / size;
    rows = (height + size - 1) / size;
    pad = rx > ry ? rx : ry;

    memset(grids, 0, sizeof grids);
    last_job.records = (record_t *)malloc(sizeof *last_job.records *
                                          (size_t)columns * (size_t)rows *
                                          (size_t)ref_count);
    failed = last_job.records == NULL;
    for (ref = 0; ref < ref_count && !failed; ref++) {
        padded[ref] = pad_reference(&pictures[KME_PIC_REF0 + ref], pad, &stride);
        grids[ref].columns = columns;
        grids[ref].mv = (int *)calloc(2 * (size_t)columns * (size_t)rows,
                                      sizeof(int));
        failed = padded[ref] == NULL || grids[ref].mv == NULL;
    }

    /* CTUs, blocks, references in record order */
    for (ctu_y = 0; ctu_y < height && !failed; ctu_y += CTU_SIZE)
    for (ctu_x = 0; ctu_x < width; ctu_x += CTU_SIZE)
    for (by = ctu_y; by < ctu_y + CTU_SIZE && by < height; by += size)
    for (bx = ctu_x; bx < ctu_x + CTU_SIZE && bx < width; bx += size)
    for (ref = 0; ref < ref_count; ref++) {
        static const int place[3][2] = { {-1, 0}, {0, -1}, {1, -1} };
        search_t  s;
        int       candidate[PRED_N][2];
        int       usable[PRED_N];
        int       predictors[PRED_N][2];
        int       sources[PRED_N];
        int       predictor_count = 0;
        int       neighbor[3][2] = { {0, 0}, {0, 0}, {0, 0} };
        int       states = 0;
        int       k, j;
        point_t   best;
        int       flags;
        int       winner;
        unsigned  round_cost;
        record_t *record = &last_job.records[last_job.count++];

        /* left, above, above-right */
        for (k = PRED_LEFT; k <= PRED_ARIGHT; k++) {
            usable[k] = spatial &&
                        neighbor_available(k, bx, by, size, width);
            if (usable[k])
                grid_get(&grids[ref], size, bx + place[k][0] * size,
                         by + place[k][1] * size, &neighbor[k][0],
                         &neighbor[k][1]);
            candidate[k][0] = neighbor[k][0];
            candidate[k][1] = neighbor[k][1];
        }

        /* co-located */
        usable[PRED_COLOC] = coloc != 0;
        candidate[PRED_COLOC][0] =
            field_in[ref][by >> UNIT_SHIFT][bx >> UNIT_SHIFT][0];
        candidate[PRED_COLOC][1] =
            field_in[ref][by >> UNIT_SHIFT][bx >> UNIT_SHIFT][1];

        /* drop zero and repeats */
        for (k = 0; k < PRED_N; k++) {
            int repeat = candidate[k][0] == 0 && candidate[k][1] == 0;

            for (j = 0; j < k; j++)
                repeat |= usable[j] && candidate[j][0] == candidate[k][0] &&
                          candidate[j][1] == candidate[k][1];
            states |= (!usable[k] ? PRED_UNAVAILABLE :
                       repeat ? PRED_REPEAT :
                       abs(candidate[k][0]) > rx || abs(candidate[k][1]) > ry ?
                       PRED_OUTSIDE : PRED_USED) << (2 * k);
            if (!usable[k] || repeat)
                continue;
            predictors[predictor_count][0] = candidate[k][0];
            predictors[predictor_count][1] = candidate[k][1];
            sources[predictor_count] = KME_WIN_LEFT + k;
            predictor_count++;
        }

        s.cur = pictures[KME_PIC_CUR].data;
        s.ref = padded[ref];
        s.width = width;
        s.height = height;
        s.stride = stride;
        s.pad = pad;
        s.table = cost_table;
        s.bx = bx;
        s.by = by;
        s.cols = width - bx < size ? width - bx : size;
        s.rows = height - by < size ? height - by : size;
        s.rx = rx;
        s.ry = ry;
        s.pmvx = median3(neighbor[0][0], neighbor[1][0], neighbor[2][0]);
        s.pmvy = median3(neighbor[0][1], neighbor[1][1], neighbor[2][1]);

        search_block(&s, (const int (*)[2])predictors, sources,
                     predictor_count, cap, (unsigned)early, &best, &flags,
                     &winner, &round_cost);
        grid_put(&grids[ref], size, bx, by, best.x, best.y);

        record->ref = ref;
        record->bx = bx;
        record->by = by;
        record->mvx = best.x;
        record->mvy = best.y;
        record->sad = (int)best.sad;
        record->cost = (int)best.cost;
        record->flags = flags;
        record->pmvx = s.pmvx;
        record->pmvy = s.pmvy;
        record->winner = winner;
        record->round_cost = (int)round_cost;
        record->coloc_x = usable[PRED_COLOC] ? candidate[PRED_COLOC][0] : 0;
        record->coloc_y = usable[PRED_COLOC] ? candidate[PRED_COLOC][1] : 0;
        record->predictors = states | (usable[PRED_LEFT] + usable[PRED_ABOVE] +
                                       usable[PRED_ARIGHT]) << PRED_NEIGHBOR_SHIFT;
    }

    for (ref = 0; ref < 2; ref++) {
        free(padded[ref]);
        free(grids[ref].mv);
    }

    /* output field, zero for a reference the job does not search */
    last_job.size = size;
    last_job.units_x = (width + UNIT_SIZE - 1) / UNIT_SIZE;
    last_job.units_y = (height + UNIT_SIZE - 1) / UNIT_SIZE;
    if (!failed) {
        last_job.field = (int16_t *)calloc((size_t)last_job.units_x *
                                           (size_t)last_job.units_y *
                                           REF_N * 2, sizeof(int16_t));
        failed = last_job.field == NULL;
    }
    for (index = 0; index < last_job.count && !failed; index++)
        field_put(&last_job.records[index]);

    if (failed) {
        release_job();
        return -1;
    }

    last_job.valid = 1;
    last_job.two_ref = two_ref != 0;
    last_job.rx = rx;
    last_job.ry = ry;
    last_job.tag = tag & 0xFFFF;
    last_job.width = width;
    last_job.height = height;
    memcpy(last_job.table, cost_table, sizeof cost_table);
    return last_job.count;
}

int kme_model_field_out(int ux, int uy, int ref, int comp)
{
    if (!last_job.valid || ux < 0 || ux >= last_job.units_x || uy < 0 ||
        uy >= last_job.units_y || ref < 0 || ref >= REF_N || comp < 0 ||
        comp > 1)
        return 0;
    return last_job.field[(((size_t)uy * last_job.units_x + ux) * REF_N + ref) *
                          2 + comp];
}

int kme_model_trace(int index, int *winner, int *round_cost, int *pmvx,
                    int *pmvy, int *coloc_x, int *coloc_y)
{
    const record_t *record;

    if (!last_job.valid || index < 0 || index >= last_job.count) {
        *winner = *round_cost = *pmvx = *pmvy = *coloc_x = *coloc_y = -1;
        return -1;
    }
    record = &last_job.records[index];
    *winner = record->winner;
    *round_cost = record->round_cost;
    *pmvx = record->pmvx;
    *pmvy = record->pmvy;
    *coloc_x = record->coloc_x;
    *coloc_y = record->coloc_y;
    return 0;
}

/* -----------------------------------------------------------------------------
 * Records
 * -----------------------------------------------------------------------------
 */
static void put_field(uint32_t beat[4], int msb, int lsb, uint32_t value)
{
    int bit;

    for (bit = lsb; bit <= msb; bit++) {
        if ((value >> (bit - lsb)) & 1u)
            beat[bit / 32] |= 1u << (bit % 32);
    }
}

void kme_model_record(int index, int *w0, int *w1, int *w2, int *w3)
{
    uint32_t        beat[4] = { 0, 0, 0, 0 };
    const record_t *record;

    if (last_job.valid && index >= 0 && index < last_job.count) {
        record = &last_job.records[index];
        put_field(beat, B_TYPE_MSB, B_TYPE_LSB, TYPE_RECORD);
        put_field(beat, B_REF_BIT, B_REF_BIT, (uint32_t)record->ref);
        put_field(beat, B_BLOCK_MSB, B_BLOCK_LSB,
                  (uint32_t)block_code(last_job.size));
        put_field(beat, B_CAP_BIT, B_CAP_BIT, (record->flags & FLAG_CAP) != 0);
        put_field(beat, B_EDGE_BIT, B_EDGE_BIT, (record->flags & FLAG_EDGE) != 0);
        put_field(beat, B_EARLY_BIT, B_EARLY_BIT,
                  (record->flags & FLAG_EARLY) != 0);
        put_field(beat, B_TAG_MSB, B_TAG_LSB, (uint32_t)last_job.tag);
        put_field(beat, B_BLOCK_X_MSB, B_BLOCK_X_LSB, (uint32_t)record->bx);
        put_field(beat, B_BLOCK_Y_MSB, B_BLOCK_Y_LSB, (uint32_t)record->by);
        put_field(beat, B_MV_X_MSB, B_MV_X_LSB, (uint32_t)record->mvx & 0xFFu);
        put_field(beat, B_MV_Y_MSB, B_MV_Y_LSB, (uint32_t)record->mvy & 0xFFu);
        put_field(beat, B_SAD_MSB, B_SAD_LSB, (uint32_t)record->sad);
        put_field(beat, B_COST_MSB, B_COST_LSB, (uint32_t)record->cost);
        put_field(beat, B_PMV_X_MSB, B_PMV_X_LSB, (uint32_t)record->pmvx & 0xFFu);
        put_field(beat, B_PMV_Y_MSB, B_PMV_Y_LSB, (uint32_t)record->pmvy & 0x7Fu);
    }

    *w0 = (int)(int32_t)beat[0];
    *w1 = (int)(int32_t)beat[1];
    *w2 = (int)(int32_t)beat[2];
    *w3 = (int)(int32_t)beat[3];
}

int kme_model_predictors(int index)
{
    if (!last_job.valid || index < 0 || index >= last_job.count)
        return -1;
    return last_job.records[index].predictors;
}

/* -----------------------------------------------------------------------------
 * Direct computations
 * -----------------------------------------------------------------------------
 */
int kme_model_direct_sad(int ref, int bx, int by, int size, int px, int py)
{
    const picture_t *cur = &pictures[KME_PIC_CUR];
    const picture_t *reference;
    int              n = block_size(size);
    int              sum = 0;
    int              i, j;

    if (ref < 0 || ref > 1 || n == 0 || !picture_ready(KME_PIC_CUR) ||
        !picture_ready(KME_PIC_REF0 + ref) ||
        !same_format(KME_PIC_CUR, KME_PIC_REF0 + ref))
        return -1;
    reference = &pictures[KME_PIC_REF0 + ref];
    if (bx < 0 || bx >= cur->width || by < 0 || by >= cur->height)
        return -1;

    for (i = 0; i < n; i++) {
        for (j = 0; j < n; j++) {
            int x = bx + j;
            int y = by + i;
            int rx, ry;

            if (x >= cur->width || y >= cur->height)
                continue;
            rx = clamp(x + px, 0, reference->width - 1);
            ry = clamp(y + py, 0, reference->height - 1);
            sum += abs((int)cur->data[(size_t)y * cur->width + x] -
                       (int)reference->data[(size_t)ry * reference->width + rx]);
        }
    }
    return sum;
}

int kme_model_direct_cost(int ref, int bx, int by, int size, int px, int py,
                          int pmvx, int pmvy)
{
    int sad = kme_model_direct_sad(ref, bx, by, size, px, py);

    if (sad < 0)
        return -1;
    return sad + (int)vector_cost(cost_table, px, py, pmvx, pmvy);
}

/* -----------------------------------------------------------------------------
 * Exhaustive search for the quality comparison
 * -----------------------------------------------------------------------------
 */

/* Each record starts from the search's own point, and skips a point once its
 * vector cost or a partial SAD already reaches the best. The minimum is
 * exact, and on equal cost the search's own point is kept, then the first
 * in raster order of the window. */
static unsigned exhaustive_record(const record_t *record, const uint16_t *padded,
                                  int stride, int pad, int *mvx, int *mvy)
{
    search_t s;
    unsigned best = (unsigned)record->cost;
    int      px, py;

    s.cur = pictures[KME_PIC_CUR].data;
    s.ref = padded;
    s.width = last_job.width;
    s.height = last_job.height;
    s.stride = stride;
    s.pad = pad;
    s.table = last_job.table;
    s.bx = record->bx;
    s.by = record->by;
    s.cols = s.width - s.bx < last_job.size ? s.width - s.bx : last_job.size;
    s.rows = s.height - s.by < last_job.size ? s.height - s.by : last_job.size;
    s.rx = last_job.rx;
    s.ry = last_job.ry;
    s.pmvx = record->pmvx;
    s.pmvy = record->pmvy;
    *mvx = record->mvx;
    *mvy = record->mvy;

    for (py = -s.ry; py <= s.ry; py++) {
        for (px = -s.rx; px <= s.rx; px++) {
            unsigned motion = vector_cost(s.table, px, py, s.pmvx, s.pmvy);
            unsigned sad;

            if (motion >= best)
                continue;
            sad = search_sad(&s, px, py, best - motion);
            if (sad + motion < best) {
                best = sad + motion;
                *mvx = px;
                *mvy = py;
            }
        }
    }
    return best;
}

static int exhaustive_ready(void)
{
    int ref;

    if (!last_job.valid || last_job.count == 0)
        return 0;
    for (ref = 0; ref <= last_job.two_ref; ref++) {
        if (!picture_ready(KME_PIC_CUR) || !picture_ready(KME_PIC_REF0 + ref) ||
            !same_format(KME_PIC_CUR, KME_PIC_REF0 + ref) ||
            pictures[KME_PIC_CUR].width != last_job.width ||
            pictures[KME_PIC_CUR].height != last_job.height)
            return 0;
    }
    return 1;
}

double kme_model_exhaustive_mean_cost(void)
{
    uint16_t *padded[2] = { NULL, NULL };
    int       stride = 0;
    int       pad;
    int       ref, index;
    int       mvx, mvy;
    double    total = 0.0;
    int       failed = 0;

    if (!exhaustive_ready())
        return -1.0;

    pad = last_job.rx > last_job.ry ? last_job.rx : last_job.ry;
    for (ref = 0; ref <= last_job.two_ref && !failed; ref++) {
        padded[ref] = pad_reference(&pictures[KME_PIC_REF0 + ref], pad, &stride);
        failed = padded[ref] == NULL;
    }

    for (index = 0; index < last_job.count && !failed; index++) {
        const record_t *record = &last_job.records[index];

        total += exhaustive_record(record, padded[record->ref], stride, pad,
                                   &mvx, &mvy);
    }

    free(padded[0]);
    free(padded[1]);
    if (failed)
        return -1.0;
    return total / last_job.count;
}

int kme_model_exhaustive_point(int index, int *mvx, int *mvy, int *cost)
{
    const record_t *record;
    uint16_t       *padded;
    int             stride = 0;
    int             pad;

    *mvx = 0;
    *mvy = 0;
    *cost = -1;
    if (!exhaustive_ready() || index < 0 || index >= last_job.count)
        return -1;
    record = &last_job.records[index];
    pad = last_job.rx > last_job.ry ? last_job.rx : last_job.ry;
    padded = pad_reference(&pictures[KME_PIC_REF0 + record->ref], pad, &stride);
    if (padded == NULL)
        return -1;
    *cost = (int)exhaustive_record(record, padded, stride, pad, mvx, mvy);
    free(padded);
    return 0;
}
