/* =============================================================================
 * kme_la_model.c : reference model of the lookahead engine
 * =============================================================================
 */
#include <stdlib.h>
#include <string.h>

#include "kme_la_model.h"
#include "kme_model.h"

/* -----------------------------------------------------------------------------
 * Constants
 * -----------------------------------------------------------------------------
 */
#define BLOCK         8
#define CTU_SIZE      64
#define NEIGHBOR_N    18

/* Integer record fields, as bit positions inside their 32-bit words */
#define REC_REF_BIT        2
#define REC_CAP_BIT        5
#define REC_EDGE_BIT       6
#define REC_EARLY_BIT      7
#define REC_BLOCK_X_MASK   0x00000FFFu
#define REC_BLOCK_Y_SHIFT  12
#define REC_BLOCK_Y_MASK   0x00000FFFu
#define REC_MV_X_SHIFT     24
#define REC_COST_MASK      0x007FFFFFu

/* Entry and summary fields, as msb and lsb */
#define E_REF0_COST     19,   0
#define E_REF0_FLAGS    22,  20
#define E_REF0_MV_X     31,  24
#define E_REF1_COST     51,  32
#define E_REF1_FLAGS    54,  52
#define E_REF0_MV_Y     63,  56
#define E_INTRA_COST    83,  64
#define E_INTRA_MODE    85,  84
#define E_REF1_MV_X     95,  88
#define E_BEST_COST    115,  96
#define E_BEST         117, 116
#define E_REF1_MV_Y    127, 120

#define S_INTRA_SUM     39,   0
#define S_TAG           55,  40
#define S_STATUS        57,  56
#define S_REFS          59,  58
#define S_VALID         63,  63
#define S_REF0_SUM     103,  64
#define S_BLOCKS       127, 104
#define S_REF1_SUM     167, 128
#define S_INTRA_BLOCKS 191, 168
#define S_BEST_SUM     231, 192

/* -----------------------------------------------------------------------------
 * Helpers
 * -----------------------------------------------------------------------------
 */
static int clamp(int value, int low, int high)
{
    return value < low ? low : value > high ? high : value;
}

static int low_width(int width)
{
    return BLOCK * ((width + 15) / 16);
}

static int low_height(int height)
{
    return (height + 1) / 2;
}

int kme_la_model_check(const kme_la_job_t *job)
{
    if (job == NULL)
        return -1;
    if (job->width < 128 || job->width > 4096 || job->width % 8 != 0 ||
        job->height < 128 || job->height > 2304)
        return -1;
    if (job->refs < 0 || job->refs > 2)
        return -1;
    if (job->rx < 8 || job->rx > 64 || job->ry < 8 || job->ry > 32 ||
        job->cap < 1 || job->cap > 32)
        return -1;
    if (job->early < 0 || job->early > 0x7FFFFF)
        return -1;
    return 0;
}

/* -----------------------------------------------------------------------------
 * Reduction
 * -----------------------------------------------------------------------------
 */
static void reduce(const kme_la_job_t *job, const uint16_t *cur,
                   uint16_t *low, int lw, int lh)
{
    unsigned mask = job->ten_bit ? 0x3FFu : 0xFFu;
    int      w = job->width;
    int      h = job->height;
    int      x, y;

    for (y = 0; y < lh; y++) {
        int top = clamp(2 * y, 0, h - 1);
        int bottom = clamp(2 * y + 1, 0, h - 1);

        for (x = 0; x < lw; x++) {
            int      left = clamp(2 * x, 0, w - 1);
            int      right = clamp(2 * x + 1, 0, w - 1);
            unsigned sum = (cur[(size_t)top * w + left] & mask) +
                           (cur[(size_t)top * w + right] & mask) +
                           (cur[(size_t)bottom * w + left] & mask) +
                           (cur[(size_t)bottom * w + right] & mask);

            low[(size_t)y * lw + x] = (uint16_t)((sum + 2) >> 2);
        }
    }
}

/* -----------------------------------------------------------------------------
 * Intra estimate
 * -----------------------------------------------------------------------------
 */

/* Neighbors in substitution order: BL, L[7] down to L[0], A[0] up to A[7],
 * AR. */
enum { N_BL = 0, N_LEFT0 = 8, N_ABOVE0 = 9, N_AR = 17 };

static void neighbors(const uint16_t *low, int lw, int lh, int ten_bit,
                      int bx, int by, int value[NEIGHBOR_N])
{
    int available[NEIGHBOR_N];
    int position[NEIGHBOR_N][2];
    int any = 0;
    int k, i, j;

    position[N_BL][0] = bx - 1;
    position[N_BL][1] = by + BLOCK;
    available[N_BL] = bx > 0 && by + BLOCK < lh && (by + BLOCK) % CTU_SIZE != 0;

    for (i = 0; i < BLOCK; i++) {
        k = N_LEFT0 - i;
        position[k][0] = bx - 1;
        position[k][1] = by + i;
        available[k] = bx > 0 && by + i < lh;
    }

    for (j = 0; j < BLOCK; j++) {
        k = N_ABOVE0 + j;
        position[k][0] = bx + j;
        position[k][1] = by - 1;
        available[k] = by > 0;
    }

    position[N_AR][0] = bx + BLOCK;
    position[N_AR][1] = by - 1;
    available[N_AR] = by > 0 && bx + BLOCK < lw &&
                      !((bx + BLOCK) % CTU_SIZE == 0 && by % CTU_SIZE != 0);

    for (k = 0; k < NEIGHBOR_N; k++) {
        if (available[k]) {
            value[k] = low[(size_t)position[k][1] * lw + position[k][0]];
            any = 1;
        }
    }

    /* substitution */
    if (!any) {
        for (k = 0; k < NEIGHBOR_N; k++)
            value[k] = ten_bit ? 512 : 128;
        return;
    }
    if (!available[N_BL]) {
        for (k = 1; !available[k]; k++)
            ;
        value[N_BL] = value[k];
    }
    for (k = 1; k < NEIGHBOR_N; k++) {
        if (!available[k])
            value[k] = value[k - 1];
    }
}

static void mode_sads(const uint16_t *low, int lw, int lh, int ten_bit,
                      int bx, int by, int sad[4])
{
    int value[NEIGHBOR_N];
    int left[BLOCK];
    int above[BLOCK];
    int below_left, above_right;
    int dc = 8;
    int i, j;

    neighbors(low, lw, lh, ten_bit, bx, by, value);
    for (i = 0; i < BLOCK; i++) {
        left[i] = value[N_LEFT0 - i];
        above[i] = value[N_ABOVE0 + i];
        dc += left[i] + above[i];
    }
    dc >>= 4;
    below_left = value[N_BL];
    above_right = value[N_AR];

    memset(sad, 0, 4 * sizeof sad[0]);
    for (i = 0; i < BLOCK && by + i < lh; i++) {
        for (j = 0; j < BLOCK; j++) {
            int sample = low[(size_t)(by + i) * lw + bx + j];
            int planar = ((7 - j) * left[i] + (j + 1) * above_right +
                          (7 - i) * above[j] + (i + 1) * below_left + 8) >> 4;

            sad[KME_LA_MODEL_DC] += abs(sample - dc);
            sad[KME_LA_MODEL_HORIZONTAL] += abs(sample - left[i]);
            sad[KME_LA_MODEL_VERTICAL] += abs(sample - above[j]);
            sad[KME_LA_MODEL_PLANAR] += abs(sample - planar);
        }
    }
}

static int intra_estimate(const uint16_t *low, int lw, int lh, int ten_bit,
                          int bx, int by, int *mode)
{
    int sad[4];
    int best = 0;
    int m;

    mode_sads(low, lw, lh, ten_bit, bx, by, sad);
    for (m = 1; m < 4; m++) {
        if (sad[m] < sad[best])
            best = m;
    }
    *mode = best;
    return sad[best];
}

int kme_la_model_intra_sad(const kme_la_result_t *result, int bx, int by,
                           int mode)
{
    int sad[4];

    if (result == NULL || result->lowres == NULL || mode < 0 || mode > 3 ||
        bx < 0 || bx % BLOCK != 0 || bx >= result->low_width || by < 0 ||
        by % BLOCK != 0 || by >= result->low_height)
        return -1;
    mode_sads(result->lowres, result->low_width, result->low_height,
              result->ten_bit, bx, by, sad);
    return sad[mode];
}

/* -----------------------------------------------------------------------------
 * Best choice
 * -----------------------------------------------------------------------------
 */
static void best_choice(kme_la_entry_t *entry, int refs)
{
    int ref;

    entry->best = KME_LA_MODEL_BEST_INTRA;
    entry->best_cost = entry->intra_cost;
    if (refs == 0)
        return;
    entry->best = KME_LA_MODEL_BEST_REF0;
    entry->best_cost = entry->cost[0];
    for (ref = 1; ref < refs; ref++) {
        if (entry->cost[ref] < entry->best_cost) {
            entry->best = ref;
            entry->best_cost = entry->cost[ref];
        }
    }
    if (entry->intra_cost < entry->best_cost) {
        entry->best = KME_LA_MODEL_BEST_INTRA;
        entry->best_cost = entry->intra_cost;
    }
}

/* -----------------------------------------------------------------------------
 * Search adapter
 * -----------------------------------------------------------------------------
 * The lowres pictures go into the integer model's slots, which then runs an
 * 8x8 job without the co-located predictor.
 */
static int load_slot(int slot, const uint16_t *data, int lw, int lh,
                     int ten_bit)
{
    unsigned mask = ten_bit ? 0x3FFu : 0xFFu;
    int      x, y;

    if (kme_model_synth(slot, KME_SYN_FLAT, 0, lw, lh, ten_bit) != 0)
        return -1;
    for (y = 0; y < lh; y++) {
        for (x = 0; x < lw; x++) {
            if (kme_model_set_sample(slot, x, y,
                                     (int)(data[(size_t)y * lw + x] & mask)) != 0)
                return -1;
        }
    }
    return 0;
}

static int search(const kme_la_job_t *job, const uint16_t *low,
                  const uint16_t *ref0, const uint16_t *ref1,
                  kme_la_result_t *result)
{
    int count, index, k;

    if (load_slot(KME_PIC_CUR, low, result->low_width, result->low_height,
                  job->ten_bit) != 0 ||
        load_slot(KME_PIC_REF0, ref0, result->low_width, result->low_height,
                  job->ten_bit) != 0)
        return -1;
    if (job->refs == 2 &&
        load_slot(KME_PIC_REF1, ref1, result->low_width, result->low_height,
                  job->ten_bit) != 0)
        return -1;
    for (k = 0; k < KME_LA_MODEL_TABLE_N; k++)
        kme_model_set_cost(k, (int)job->table[k]);

    count = kme_model_run(BLOCK, job->refs == 2, job->rx, job->ry, job->cap,
                          job->early, job->spatial, 0, job->tag);
    if (count != result->columns * result->rows * job->refs)
        return -1;

    for (index = 0; index < count; index++) {
        kme_la_entry_t *entry;
        unsigned        w0, w1, w2, w3;
        int             words[4];
        int             ref, bx, by;

        kme_model_record(index, &words[0], &words[1], &words[2], &words[3]);
        w0 = (unsigned)words[0];
        w1 = (unsigned)words[1];
        w2 = (unsigned)words[2];
        w3 = (unsigned)words[3];
        ref = (int)((w0 >> REC_REF_BIT) & 1u);
        bx = (int)(w1 & REC_BLOCK_X_MASK);
        by = (int)((w1 >> REC_BLOCK_Y_SHIFT) & REC_BLOCK_Y_MASK);
        entry = &result->entries[(by / BLOCK) * result->columns + bx / BLOCK];

        entry->mvx[ref] = (int)(signed char)(unsigned char)(w1 >> REC_MV_X_SHIFT);
        entry->mvy[ref] = (int)(signed char)(unsigned char)(w2 & 0xFFu);
        entry->cost[ref] = (int)(w3 & REC_COST_MASK);
        entry->flags[ref] =
            (((w0 >> REC_CAP_BIT) & 1u) ? KME_LA_MODEL_FLAG_CAP : 0) |
            (((w0 >> REC_EDGE_BIT) & 1u) ? KME_LA_MODEL_FLAG_EDGE : 0) |
            (((w0 >> REC_EARLY_BIT) & 1u) ? KME_LA_MODEL_FLAG_EARLY : 0);
    }
    return 0;
}

/* -----------------------------------------------------------------------------
 * Job
 * -----------------------------------------------------------------------------
 */
void kme_la_model_free(kme_la_result_t *result)
{
    if (result == NULL)
        return;
    free(result->lowres);
    free(result->entries);
    memset(result, 0, sizeof *result);
}

int kme_la_model_run(const kme_la_job_t *job, const uint16_t *cur,
                     const uint16_t *ref0, const uint16_t *ref1,
                     kme_la_result_t *result)
{
    kme_la_summary_t *summary;
    size_t            blocks;
    int               column, row, ref;

    if (result == NULL)
        return -1;
    memset(result, 0, sizeof *result);
    if (kme_la_model_check(job) != 0 || cur == NULL ||
        (job->refs >= 1 && ref0 == NULL) || (job->refs == 2 && ref1 == NULL))
        return -1;

    result->ten_bit = job->ten_bit != 0;
    result->low_width = low_width(job->width);
    result->low_height = low_height(job->height);
    result->columns = result->low_width / BLOCK;
    result->rows = (result->low_height + BLOCK - 1) / BLOCK;
    blocks = (size_t)result->columns * (size_t)result->rows;
    result->lowres = (uint16_t *)malloc(sizeof *result->lowres *
                                        (size_t)result->low_width *
                                        (size_t)result->low_height);
    result->entries = (kme_la_entry_t *)calloc(blocks, sizeof *result->entries);
    if (result->lowres == NULL || result->entries == NULL) {
        kme_la_model_free(result);
        return -1;
    }

    reduce(job, cur, result->lowres, result->low_width, result->low_height);

    for (ref = 0; ref < KME_LA_MODEL_REF_N; ref++) {
        size_t index;

        if (ref < job->refs)
            continue;
        for (index = 0; index < blocks; index++)
            result->entries[index].cost[ref] = KME_LA_MODEL_ABSENT;
    }
    if (job->refs > 0 &&
        search(job, result->lowres, ref0, ref1, result) != 0) {
        kme_la_model_free(result);
        return -1;
    }

    /* intra, best choice and sums */
    summary = &result->summary;
    summary->tag = job->tag & 0xFFFF;
    summary->refs = job->refs;
    summary->blocks = (int)blocks;
    for (row = 0; row < result->rows; row++) {
        for (column = 0; column < result->columns; column++) {
            kme_la_entry_t *entry = &result->entries[row * result->columns +
                                                     column];

            entry->intra_cost = intra_estimate(result->lowres,
                                               result->low_width,
                                               result->low_height,
                                               job->ten_bit, BLOCK * column,
                                               BLOCK * row,
                                               &entry->intra_mode);
            best_choice(entry, job->refs);

            summary->intra_sum += (unsigned long long)entry->intra_cost;
            for (ref = 0; ref < job->refs; ref++)
                summary->ref_sum[ref] += (unsigned long long)entry->cost[ref];
            summary->best_sum += (unsigned long long)entry->best_cost;
            summary->intra_blocks += entry->best == KME_LA_MODEL_BEST_INTRA;
        }
    }
    return 0;
}

/* -----------------------------------------------------------------------------
 * Memory images
 * -----------------------------------------------------------------------------
 */
static void put_bits(unsigned char *bytes, int msb, int lsb,
                     unsigned long long value)
{
    int bit;

    for (bit = lsb; bit <= msb; bit++) {
        if ((value >> (bit - lsb)) & 1ull)
            bytes[bit / 8] |= (unsigned char)(1u << (bit % 8));
    }
}

/* The field names expand to their msb and lsb only inside this macro. */
#define PUT(bytes, field, value) put_bits(bytes, field, value)

void kme_la_model_entry_bytes(const kme_la_entry_t *entry,
                              unsigned char bytes[16])
{
    memset(bytes, 0, 16);
    PUT(bytes, E_REF0_COST, (unsigned)entry->cost[0]);
    PUT(bytes, E_REF0_FLAGS, (unsigned)entry->flags[0]);
    PUT(bytes, E_REF0_MV_X, (unsigned)entry->mvx[0] & 0xFFu);
    PUT(bytes, E_REF1_COST, (unsigned)entry->cost[1]);
    PUT(bytes, E_REF1_FLAGS, (unsigned)entry->flags[1]);
    PUT(bytes, E_REF0_MV_Y, (unsigned)entry->mvy[0] & 0xFFu);
    PUT(bytes, E_INTRA_COST, (unsigned)entry->intra_cost);
    PUT(bytes, E_INTRA_MODE, (unsigned)entry->intra_mode);
    PUT(bytes, E_REF1_MV_X, (unsigned)entry->mvx[1] & 0xFFu);
    PUT(bytes, E_BEST_COST, (unsigned)entry->best_cost);
    PUT(bytes, E_BEST, (unsigned)entry->best);
    PUT(bytes, E_REF1_MV_Y, (unsigned)entry->mvy[1] & 0xFFu);
}

void kme_la_model_summary_bytes(const kme_la_summary_t *summary,
                                unsigned char bytes[32])
{
    memset(bytes, 0, 32);
    PUT(bytes, S_INTRA_SUM, summary->intra_sum);
    PUT(bytes, S_TAG, (unsigned)summary->tag);
    PUT(bytes, S_STATUS, 0u);
    PUT(bytes, S_REFS, (unsigned)summary->refs);
    PUT(bytes, S_VALID, 1u);
    PUT(bytes, S_REF0_SUM, summary->ref_sum[0]);
    PUT(bytes, S_BLOCKS, (unsigned)summary->blocks);
    PUT(bytes, S_REF1_SUM, summary->ref_sum[1]);
    PUT(bytes, S_INTRA_BLOCKS, (unsigned)summary->intra_blocks);
    PUT(bytes, S_BEST_SUM, summary->best_sum);
}

/* -----------------------------------------------------------------------------
 * Flat interface for DPI
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int       width;
    int       height;
    uint16_t *data;
} plane_t;

static plane_t         planes[3];
static unsigned        flat_table[KME_LA_MODEL_TABLE_N];
static kme_la_result_t flat_result;
static int             flat_valid;

int kme_la_model_picture(int slot, int width, int height)
{
    plane_t  *plane;
    uint16_t *data;

    if (slot < KME_LA_MODEL_CUR || slot > KME_LA_MODEL_REF1 || width < 1 ||
        width > 4096 || height < 1 || height > 4096)
        return -1;
    data = (uint16_t *)calloc((size_t)width * (size_t)height, sizeof *data);
    if (data == NULL)
        return -1;
    plane = &planes[slot];
    free(plane->data);
    plane->data = data;
    plane->width = width;
    plane->height = height;
    return 0;
}

int kme_la_model_set_sample(int slot, int x, int y, int value)
{
    plane_t *plane;

    if (slot < KME_LA_MODEL_CUR || slot > KME_LA_MODEL_REF1)
        return -1;
    plane = &planes[slot];
    if (plane->data == NULL || x < 0 || x >= plane->width || y < 0 ||
        y >= plane->height || value < 0 || value > 0xFFFF)
        return -1;
    plane->data[(size_t)y * plane->width + x] = (uint16_t)value;
    return 0;
}

void kme_la_model_set_cost(int index, int value)
{
    if (index >= 0 && index < KME_LA_MODEL_TABLE_N)
        flat_table[index] = (unsigned)value & 0xFFFFu;
}

int kme_la_model_job(int width, int height, int ten_bit, int refs, int rx,
                     int ry, int cap, int early, int spatial, int tag)
{
    kme_la_job_t job;
    int          ref;

    kme_la_model_free(&flat_result);
    flat_valid = 0;
    job.width = width;
    job.height = height;
    job.ten_bit = ten_bit != 0;
    job.refs = refs;
    job.rx = rx;
    job.ry = ry;
    job.cap = cap;
    job.early = early;
    job.spatial = spatial != 0;
    job.tag = tag;
    memcpy(job.table, flat_table, sizeof job.table);
    if (kme_la_model_check(&job) != 0 ||
        planes[KME_LA_MODEL_CUR].width != width ||
        planes[KME_LA_MODEL_CUR].height != height)
        return -1;
    for (ref = 0; ref < refs; ref++) {
        if (planes[KME_LA_MODEL_REF0 + ref].width != low_width(width) ||
            planes[KME_LA_MODEL_REF0 + ref].height != low_height(height))
            return -1;
    }
    if (kme_la_model_run(&job, planes[KME_LA_MODEL_CUR].data,
                         planes[KME_LA_MODEL_REF0].data,
                         planes[KME_LA_MODEL_REF1].data, &flat_result) != 0)
        return -1;
    flat_valid = 1;
    return flat_result.columns * flat_result.rows;
}

int kme_la_model_lowres(int x, int y)
{
    if (!flat_valid || x < 0 || x >= flat_result.low_width || y < 0 ||
        y >= flat_result.low_height)
        return -1;
    return flat_result.lowres[(size_t)y * flat_result.low_width + x];
}

static int word_of(const unsigned char *bytes, int word)
{
    return (int)((uint32_t)bytes[4 * word] | (uint32_t)bytes[4 * word + 1] << 8 |
                 (uint32_t)bytes[4 * word + 2] << 16 |
                 (uint32_t)bytes[4 * word + 3] << 24);
}

int kme_la_model_entry_word(int column, int row, int word)
{
    unsigned char bytes[16];

    if (!flat_valid || column < 0 || column >= flat_result.columns ||
        row < 0 || row >= flat_result.rows || word < 0 || word > 3)
        return 0;
    kme_la_model_entry_bytes(&flat_result.entries[(size_t)row *
                                                  flat_result.columns + column],
                             bytes);
    return word_of(bytes, word);
}

int kme_la_model_summary_word(int word)
{
    unsigned char bytes[32];

    if (!flat_valid || word < 0 || word > 7)
        return 0;
    kme_la_model_summary_bytes(&flat_result.summary, bytes);
    return word_of(bytes, word);
}

int kme_la_model_last_intra_sad(int bx, int by, int mode)
{
    if (!flat_valid)
        return -1;
    return kme_la_model_intra_sad(&flat_result, bx, by, mode);
}
