/* =============================================================================
 * test_la_model.c : self-test of the lookahead engine model
 * =============================================================================
 */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kme_la_model.h"
#include "kme_la_regs.h"

/* -----------------------------------------------------------------------------
 * Reporting
 * -----------------------------------------------------------------------------
 */
static int passed;
static int failed;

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
 * Random numbers and pictures
 * -----------------------------------------------------------------------------
 */
static uint32_t test_state = 13579u;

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

static int limit(int value, int low, int high)
{
    return value < low ? low : value > high ? high : value;
}

enum { PIC_NOISE, PIC_SMOOTH, PIC_FLAT, PIC_ROWS, PIC_COLUMNS, PIC_RAMP };

/* Full-resolution picture. The pattern kinds repeat each value over a 2x2
 * group, so the lowres picture holds the pattern itself. */
static uint16_t *make_picture(int kind, int width, int height, int ten_bit,
                              int seed)
{
    uint16_t *picture = malloc(sizeof *picture * (size_t)width * height);
    int       maximum = ten_bit ? 1023 : 255;
    int       x, y;

    for (y = 0; y < height; y++) {
        for (x = 0; x < width; x++) {
            int lx = x / 2;
            int ly = y / 2;
            int value;

            switch (kind) {
            case PIC_NOISE:
                value = (int)(test_random() % (uint32_t)(maximum + 1));
                break;
            case PIC_SMOOTH:
                value = (x * 3 + y * 2 + seed) % (2 * maximum);
                value = value > maximum ? 2 * maximum - value : value;
                value = limit(value + test_range(-2, 2), 0, maximum);
                break;
            case PIC_FLAT:
                value = seed;
                break;
            case PIC_ROWS:
                value = (ly * 37 + seed) % (maximum + 1);
                break;
            case PIC_COLUMNS:
                value = (lx * 53 + seed) % (maximum + 1);
                break;
            default:
                value = limit(lx + ly + seed, 0, maximum);
                break;
            }
            picture[(size_t)y * width + x] = (uint16_t)value;
        }
    }
    return picture;
}

/* -----------------------------------------------------------------------------
 * Expected lowres picture: a padded copy of the full picture, then 2x2 means
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int       width;
    int       height;
    int       depth;
    uint16_t *data;
} plane_t;

static plane_t expect_lowres(const uint16_t *full, int width, int height,
                             int ten_bit)
{
    plane_t   low;
    int       padded_width, padded_height;
    uint16_t *padded;
    int       x, y;

    low.width = 8 * ((width + 15) / 16);
    low.height = (height + 1) / 2;
    low.depth = ten_bit ? 10 : 8;
    padded_width = 2 * low.width;
    padded_height = 2 * low.height;
    padded = malloc(sizeof *padded * (size_t)padded_width * padded_height);
    for (y = 0; y < padded_height; y++) {
        for (x = 0; x < padded_width; x++) {
            int source_x = x < width ? x : width - 1;
            int source_y = y < height ? y : height - 1;

            padded[(size_t)y * padded_width + x] =
                full[(size_t)source_y * width + source_x];
        }
    }

    low.data = malloc(sizeof *low.data * (size_t)low.width * low.height);
    for (y = 0; y < low.height; y++) {
        const uint16_t *top = padded + (size_t)(2 * y) * padded_width;
        const uint16_t *bottom = top + padded_width;

        for (x = 0; x < low.width; x++) {
            int sum = top[2 * x] + top[2 * x + 1] + bottom[2 * x] +
                      bottom[2 * x + 1];

            low.data[(size_t)y * low.width + x] = (uint16_t)((sum + 2) / 4);
        }
    }
    free(padded);
    return low;
}

static int low_at(const plane_t *low, int x, int y)
{
    return low->data[(size_t)y * low->width + x];
}

/* -----------------------------------------------------------------------------
 * Expected intra: HEVC's reference sample process over 4N + 1 samples
 * -----------------------------------------------------------------------------
 * A sample is ready when it lies inside the lowres picture, in a CTU row above
 * the block's or in the same CTU row no further right than the block's CTU.
 */
#define NT 8

/* Exceptions that the sensitivity checks switch off */
static int ignore_ctu_rule;

static int sample_ready(const plane_t *low, int x, int y, int bx, int by)
{
    int row, block_row;

    if (x < 0 || y < 0 || x >= low->width || y >= low->height)
        return 0;
    if (ignore_ctu_rule)
        return 1;
    row = y / 64;
    block_row = by / 64;
    if (row != block_row)
        return row < block_row;
    return x / 64 <= bx / 64;
}

/* side[0 .. 2NT] holds p[-1][2NT-1] up to p[-1][-1], then top[] p[0][-1] on */
static void reference_samples(const plane_t *low, int bx, int by,
                              int left[2 * NT + 1], int top[2 * NT])
{
    int value[4 * NT + 1];
    int ready[4 * NT + 1];
    int any = 0;
    int k;

    for (k = 0; k < 4 * NT + 1; k++) {
        int x, y;

        if (k <= 2 * NT) {
            x = bx - 1;
            y = by + 2 * NT - 1 - k;
        } else {
            x = bx + k - 2 * NT - 1;
            y = by - 1;
        }
        ready[k] = sample_ready(low, x, y, bx, by);
        value[k] = ready[k] ? low_at(low, x, y) : 0;
        any |= ready[k];
    }

    if (!any) {
        for (k = 0; k < 4 * NT + 1; k++)
            value[k] = 1 << (low->depth - 1);
    } else {
        if (!ready[0]) {
            int found = 1;

            while (!ready[found])
                found++;
            value[0] = value[found];
        }
        for (k = 1; k < 4 * NT + 1; k++) {
            if (!ready[k])
                value[k] = value[k - 1];
        }
    }

    /* left[y + 1] is p[-1][y] */
    for (k = 0; k <= 2 * NT; k++)
        left[2 * NT - k] = value[k];
    for (k = 0; k < 2 * NT; k++)
        top[k] = value[2 * NT + 1 + k];
}

static void expect_mode_sads(const plane_t *low, int bx, int by, int sad[4])
{
    int left[2 * NT + 1];
    int top[2 * NT];
    int dc = 0;
    int x, y, k;

    reference_samples(low, bx, by, left, top);
    for (k = 0; k < NT; k++)
        dc += top[k] + left[k + 1];
    dc = (dc + NT) >> 4;

    sad[0] = sad[1] = sad[2] = sad[3] = 0;
    for (y = 0; y < NT; y++) {
        if (by + y >= low->height)
            continue;
        for (x = 0; x < NT; x++) {
            int sample = low_at(low, bx + x, by + y);
            int planar = ((NT - 1 - x) * left[y + 1] + (x + 1) * top[NT] +
                          (NT - 1 - y) * top[x] + (y + 1) * left[NT + 1] +
                          NT) >> 4;

            sad[0] += abs(sample - dc);
            sad[1] += abs(sample - left[y + 1]);
            sad[2] += abs(sample - top[x]);
            sad[3] += abs(sample - planar);
        }
    }
}

static int expect_intra(const plane_t *low, int bx, int by, int *mode)
{
    int sad[4];
    int m;

    expect_mode_sads(low, bx, by, sad);
    *mode = 0;
    for (m = 0; m < 4; m++) {
        if (sad[m] < sad[*mode])
            *mode = m;
    }
    return sad[*mode];
}

/* -----------------------------------------------------------------------------
 * Expected search cost at a given vector, with pmv from the map's neighbors
 * -----------------------------------------------------------------------------
 */
static const kme_la_entry_t *entry_at(const kme_la_result_t *result, int column,
                                      int row)
{
    return &result->entries[(size_t)row * result->columns + column];
}

static int median(int a, int b, int c)
{
    int high = a > b ? a : b;
    int low = a < b ? a : b;

    return c > high ? high : c < low ? low : c;
}

static void expect_pmv(const kme_la_result_t *result, int spatial, int column,
                       int row, int ref, int *pmvx, int *pmvy)
{
    int vx[3] = { 0, 0, 0 };
    int vy[3] = { 0, 0, 0 };
    int bx = 8 * column;
    int by = 8 * row;

    if (spatial && column > 0) {
        vx[0] = entry_at(result, column - 1, row)->mvx[ref];
        vy[0] = entry_at(result, column - 1, row)->mvy[ref];
    }
    if (spatial && row > 0) {
        vx[1] = entry_at(result, column, row - 1)->mvx[ref];
        vy[1] = entry_at(result, column, row - 1)->mvy[ref];
    }
    if (spatial && row > 0 && column + 1 < result->columns &&
        !((bx + 8) % 64 == 0 && by % 64 != 0)) {
        vx[2] = entry_at(result, column + 1, row - 1)->mvx[ref];
        vy[2] = entry_at(result, column + 1, row - 1)->mvy[ref];
    }
    *pmvx = median(vx[0], vx[1], vx[2]);
    *pmvy = median(vy[0], vy[1], vy[2]);
}

static int expect_cost(const plane_t *low, const plane_t *reference,
                       const unsigned table[64], int bx, int by, int vx, int vy,
                       int pmvx, int pmvy)
{
    int sum = 0;
    int x, y;
    int dx = abs(vx - pmvx);
    int dy = abs(vy - pmvy);

    for (y = by; y < by + 8 && y < low->height; y++) {
        for (x = bx; x < bx + 8; x++) {
            int rx = limit(x + vx, 0, reference->width - 1);
            int ry = limit(y + vy, 0, reference->height - 1);

            sum += abs(low_at(low, x, y) - low_at(reference, rx, ry));
        }
    }
    return sum + (int)table[dx > 63 ? 63 : dx] + (int)table[dy > 63 ? 63 : dy];
}

/* -----------------------------------------------------------------------------
 * Job helpers
 * -----------------------------------------------------------------------------
 */
static void job_defaults(kme_la_job_t *job, int width, int height, int ten_bit,
                         int refs)
{
    int k;

    memset(job, 0, sizeof *job);
    job->width = width;
    job->height = height;
    job->ten_bit = ten_bit;
    job->refs = refs;
    job->rx = 64;
    job->ry = 32;
    job->cap = 16;
    job->spatial = 1;
    job->tag = 0x5A00 + refs;
    for (k = 0; k < 64; k++)
        job->table[k] = (unsigned)(2 * k);
}

/* Full check of one job's outputs against the direct computations */
typedef struct {
    int lowres_bad;
    int intra_bad;
    int cost_bad;
    int window_bad;
    int absent_bad;
    int best_bad;
    int flags_bad;
    int bytes_bad;
    int sums_bad;
    int modes[4];
    int best_counts[3];
} audit_t;

static void unpack_words(const unsigned char *bytes, int count,
                         uint32_t *words)
{
    int k;

    for (k = 0; k < count; k++)
        words[k] = (uint32_t)bytes[4 * k] | (uint32_t)bytes[4 * k + 1] << 8 |
                   (uint32_t)bytes[4 * k + 2] << 16 |
                   (uint32_t)bytes[4 * k + 3] << 24;
}

static int entry_bytes_match(const kme_la_entry_t *entry)
{
    unsigned char bytes[16];
    uint32_t      word[4];
    int           ok = 1;

    kme_la_model_entry_bytes(entry, bytes);
    unpack_words(bytes, 4, word);

    ok &= (int)KME_LA_FIELD_GET(word[0], KME_LA_E0_REF0_COST) == entry->cost[0];
    ok &= (int)KME_LA_FIELD_GET(word[1], KME_LA_E1_REF1_COST) == entry->cost[1];
    ok &= (int)KME_LA_FIELD_GET(word[2], KME_LA_E2_INTRA_COST) == entry->intra_cost;
    ok &= (int)KME_LA_FIELD_GET(word[3], KME_LA_E3_BEST_COST) == entry->best_cost;
    ok &= (int)KME_LA_FIELD_GET(word[2], KME_LA_E2_INTRA_MODE) == entry->intra_mode;
    ok &= (int)KME_LA_FIELD_GET(word[3], KME_LA_E3_BEST) == entry->best;
    ok &= KME_LA_MV(word[0], KME_LA_E0_REF0_MV_X) == entry->mvx[0];
    ok &= KME_LA_MV(word[1], KME_LA_E1_REF0_MV_Y) == entry->mvy[0];
    ok &= KME_LA_MV(word[2], KME_LA_E2_REF1_MV_X) == entry->mvx[1];
    ok &= KME_LA_MV(word[3], KME_LA_E3_REF1_MV_Y) == entry->mvy[1];
    ok &= (int)(KME_LA_FIELD_GET(word[0], KME_LA_E0_REF0_CAP) |
                KME_LA_FIELD_GET(word[0], KME_LA_E0_REF0_EDGE) << 1 |
                KME_LA_FIELD_GET(word[0], KME_LA_E0_REF0_EARLY) << 2) ==
          entry->flags[0];
    ok &= (int)(KME_LA_FIELD_GET(word[1], KME_LA_E1_REF1_CAP) |
                KME_LA_FIELD_GET(word[1], KME_LA_E1_REF1_EDGE) << 1 |
                KME_LA_FIELD_GET(word[1], KME_LA_E1_REF1_EARLY) << 2) ==
          entry->flags[1];

    /* reserved bits */
    ok &= (word[0] & 0x00800000u) == 0 && (word[1] & 0x00800000u) == 0;
    ok &= (word[2] & 0x00C00000u) == 0 && (word[3] & 0x00C00000u) == 0;
    return ok;
}

static int summary_bytes_match(const kme_la_summary_t *summary, int tag,
                               int refs)
{
    unsigned char      bytes[32];
    uint32_t           word32[8];
    unsigned long long word[4];
    int                k;
    int                ok = 1;

    kme_la_model_summary_bytes(summary, bytes);
    unpack_words(bytes, 8, word32);
    for (k = 0; k < 4; k++)
        word[k] = (unsigned long long)word32[2 * k] |
                  (unsigned long long)word32[2 * k + 1] << 32;

    ok &= KME_LA_FIELD_GET64(word[0], KME_LA_S0_INTRA_SUM) == summary->intra_sum;
    ok &= KME_LA_FIELD_GET64(word[0], KME_LA_S0_TAG) == (unsigned)(tag & 0xFFFF);
    ok &= KME_LA_FIELD_GET64(word[0], KME_LA_S0_STATUS) == KME_LA_ST_DONE;
    ok &= KME_LA_FIELD_GET64(word[0], KME_LA_S0_REFS) == (unsigned)refs;
    ok &= KME_LA_FIELD_GET64(word[0], KME_LA_S0_VALID) == 1u;
    ok &= KME_LA_FIELD_GET64(word[1], KME_LA_S1_REF0_SUM) == summary->ref_sum[0];
    ok &= KME_LA_FIELD_GET64(word[1], KME_LA_S1_BLOCKS) == (unsigned)summary->blocks;
    ok &= KME_LA_FIELD_GET64(word[2], KME_LA_S2_REF1_SUM) == summary->ref_sum[1];
    ok &= KME_LA_FIELD_GET64(word[2], KME_LA_S2_INTRA_BLOCKS) ==
          (unsigned)summary->intra_blocks;
    ok &= KME_LA_FIELD_GET64(word[3], KME_LA_S3_BEST_SUM) == summary->best_sum;
    ok &= (word[0] & 0x7000000000000000ull) == 0;
    ok &= (word[3] >> 40) == 0;
    return ok;
}

static void audit(const kme_la_job_t *job, const uint16_t *full,
                  const plane_t *refs, const kme_la_result_t *result,
                  audit_t *out)
{
    plane_t            low = expect_lowres(full, job->width, job->height,
                                           job->ten_bit);
    unsigned long long intra_sum = 0, best_sum = 0, ref_sum[2] = { 0, 0 };
    int                intra_blocks = 0;
    int                column, row, ref, k;

    memset(out, 0, sizeof *out);
    if (result->low_width != low.width || result->low_height != low.height) {
        out->lowres_bad = -1;
        free(low.data);
        return;
    }
    for (k = 0; k < low.width * low.height; k++)
        out->lowres_bad += result->lowres[k] != low.data[k];

    for (row = 0; row < result->rows; row++) {
        for (column = 0; column < result->columns; column++) {
            const kme_la_entry_t *entry = entry_at(result, column, row);
            int                   mode;
            int                   intra = expect_intra(&low, 8 * column,
                                                       8 * row, &mode);
            int                   costs[3];
            int                   best = 2;

            out->intra_bad += entry->intra_cost != intra ||
                              entry->intra_mode != mode;
            out->modes[entry->intra_mode & 3]++;

            for (ref = 0; ref < 2; ref++) {
                if (ref >= job->refs) {
                    out->absent_bad += entry->cost[ref] != 0xFFFFF ||
                                       entry->flags[ref] != 0 ||
                                       entry->mvx[ref] != 0 ||
                                       entry->mvy[ref] != 0;
                    costs[ref] = -1;
                    continue;
                }
                {
                    int pmvx, pmvy;

                    expect_pmv(result, job->spatial, column, row, ref, &pmvx,
                               &pmvy);
                    costs[ref] = expect_cost(&low, &refs[ref], job->table,
                                             8 * column, 8 * row,
                                             entry->mvx[ref], entry->mvy[ref],
                                             pmvx, pmvy);
                }
                out->cost_bad += entry->cost[ref] != costs[ref];
                out->window_bad += abs(entry->mvx[ref]) > job->rx ||
                                   abs(entry->mvy[ref]) > job->ry;
                out->flags_bad += (entry->flags[ref] & KME_LA_MODEL_FLAG_EARLY) &&
                                  !(entry->flags[ref] & KME_LA_MODEL_FLAG_CAP);
                out->flags_bad += (entry->flags[ref] & KME_LA_MODEL_FLAG_EARLY) &&
                                  job->early == 0;
            }

            /* best, from the highest priority down */
            costs[2] = intra;
            for (k = 1; k >= 0; k--) {
                if (costs[k] >= 0 && costs[k] <= costs[best])
                    best = k;
            }
            out->best_bad += entry->best != best ||
                             entry->best_cost != costs[best];
            out->best_counts[entry->best % 3]++;
            out->bytes_bad += !entry_bytes_match(entry);

            intra_sum += (unsigned long long)intra;
            best_sum += (unsigned long long)costs[best];
            intra_blocks += best == 2;
            for (ref = 0; ref < job->refs; ref++)
                ref_sum[ref] += (unsigned long long)costs[ref];
        }
    }

    out->sums_bad = result->summary.intra_sum != intra_sum ||
                    result->summary.best_sum != best_sum ||
                    result->summary.ref_sum[0] != ref_sum[0] ||
                    result->summary.ref_sum[1] != ref_sum[1] ||
                    result->summary.intra_blocks != intra_blocks ||
                    result->summary.blocks !=
                        (int)(KME_LA_BLOCK_COLUMNS(job->width) *
                              KME_LA_BLOCK_ROWS(job->height)) ||
                    result->summary.tag != (job->tag & 0xFFFF) ||
                    result->summary.refs != job->refs ||
                    !summary_bytes_match(&result->summary, job->tag, job->refs);
    free(low.data);
}

static void report_audit(const char *name, const audit_t *a)
{
    char label[96];

    snprintf(label, sizeof label, "%s lowres", name);
    check(label, a->lowres_bad == 0, "%d samples differ", a->lowres_bad);
    snprintf(label, sizeof label, "%s intra", name);
    check(label, a->intra_bad == 0, "%d entries differ, modes %d %d %d %d",
          a->intra_bad, a->modes[0], a->modes[1], a->modes[2], a->modes[3]);
    snprintf(label, sizeof label, "%s search costs", name);
    check(label, a->cost_bad == 0 && a->window_bad == 0 && a->flags_bad == 0,
          "%d costs, %d vectors, %d flags wrong", a->cost_bad, a->window_bad,
          a->flags_bad);
    snprintf(label, sizeof label, "%s absent references", name);
    check(label, a->absent_bad == 0, "%d entries wrong", a->absent_bad);
    snprintf(label, sizeof label, "%s best choice", name);
    check(label, a->best_bad == 0, "%d wrong, ref0 %d ref1 %d intra %d",
          a->best_bad, a->best_counts[0], a->best_counts[1],
          a->best_counts[2]);
    snprintf(label, sizeof label, "%s entry and summary bytes", name);
    check(label, a->bytes_bad == 0 && a->sums_bad == 0,
          "%d entries, sums %s", a->bytes_bad, a->sums_bad ? "wrong" : "ok");
}

/* Lowres reference from a full picture, through the test's own reduction */
static plane_t reference_of(const uint16_t *full, int width, int height,
                            int ten_bit)
{
    return expect_lowres(full, width, height, ten_bit);
}

/* Run a job on a current picture and the lowres of up to two earlier
 * pictures, then audit it. Returns the model's result for further checks. */
static int run_and_audit(const char *name, const kme_la_job_t *job,
                         const uint16_t *full, const uint16_t *earlier0,
                         const uint16_t *earlier1, kme_la_result_t *result)
{
    plane_t refs[2] = { { 0, 0, 0, NULL }, { 0, 0, 0, NULL } };
    audit_t a;
    int     status;

    if (job->refs >= 1)
        refs[0] = reference_of(earlier0, job->width, job->height, job->ten_bit);
    if (job->refs == 2)
        refs[1] = reference_of(earlier1, job->width, job->height, job->ten_bit);
    status = kme_la_model_run(job, full, refs[0].data, refs[1].data, result);
    check(name, status == 0, "run returned %d", status);
    if (status == 0) {
        audit(job, full, refs, result, &a);
        report_audit(name, &a);
    }
    free(refs[0].data);
    free(refs[1].data);
    return status;
}

/* -----------------------------------------------------------------------------
 * Tests
 * -----------------------------------------------------------------------------
 */
static void test_check_rules(void)
{
    static const struct {
        const char *name;
        int         width, height, refs, rx, ry, cap;
        int         expect;
    } cases[] = {
        { "check accepts 128x128",         128,  128, 1, 64, 32, 16,  0 },
        { "check accepts 4096x2304",      4096, 2304, 2,  8,  8,  1,  0 },
        { "check accepts odd height",     1928,  131, 0, 64, 32, 32,  0 },
        { "check rejects width 120",       120,  128, 1, 64, 32, 16, -1 },
        { "check rejects width 4104",     4104,  128, 1, 64, 32, 16, -1 },
        { "check rejects width 132",       132,  128, 1, 64, 32, 16, -1 },
        { "check rejects height 127",      128,  127, 1, 64, 32, 16, -1 },
        { "check rejects height 2305",     128, 2305, 1, 64, 32, 16, -1 },
        { "check rejects three references", 128, 128, 3, 64, 32, 16, -1 },
        { "check rejects RX 7",            128,  128, 1,  7, 32, 16, -1 },
        { "check rejects RX 65",           128,  128, 1, 65, 32, 16, -1 },
        { "check rejects RY 33",           128,  128, 1, 64, 33, 16, -1 },
        { "check rejects RY 7",            128,  128, 1, 64,  7, 16, -1 },
        { "check rejects CAP 0",           128,  128, 1, 64, 32,  0, -1 },
        { "check rejects CAP 33",          128,  128, 1, 64, 32, 33, -1 },
    };
    size_t k;

    for (k = 0; k < sizeof cases / sizeof cases[0]; k++) {
        kme_la_job_t job;
        int          result;

        job_defaults(&job, cases[k].width, cases[k].height, 0, cases[k].refs);
        job.rx = cases[k].rx;
        job.ry = cases[k].ry;
        job.cap = cases[k].cap;
        result = kme_la_model_check(&job);
        check(cases[k].name, result == cases[k].expect, "got %d", result);
    }

    /* header limits and sizes */
    check("header lowres size of 1928x131",
          KME_LA_LOW_WIDTH(1928) == 968 && KME_LA_LOW_HEIGHT(131) == 66 &&
          KME_LA_BLOCK_COLUMNS(1928) == 121 && KME_LA_BLOCK_ROWS(131) == 9,
          "%u x %u", KME_LA_LOW_WIDTH(1928), KME_LA_LOW_HEIGHT(131));
    check("header lowres size of 4096x2304",
          KME_LA_BLOCK_COLUMNS(4096) * KME_LA_BLOCK_ROWS(2304) == 36864u,
          "%u blocks", KME_LA_BLOCK_COLUMNS(4096) * KME_LA_BLOCK_ROWS(2304));
}

static void test_reduction(void)
{
    static const struct {
        int width, height, ten_bit;
    } sizes[] = {
        { 128, 128, 0 }, { 1928, 131, 1 }, { 136, 129, 0 }, { 264, 200, 1 },
    };
    size_t k;

    for (k = 0; k < sizeof sizes / sizeof sizes[0]; k++) {
        kme_la_job_t    job;
        kme_la_result_t result;
        uint16_t       *full = make_picture(PIC_NOISE, sizes[k].width,
                                            sizes[k].height, sizes[k].ten_bit,
                                            0);
        char            name[96];
        int             status, x, y, bad = 0, lw, lh;

        job_defaults(&job, sizes[k].width, sizes[k].height, sizes[k].ten_bit, 0);
        status = kme_la_model_run(&job, full, NULL, NULL, &result);
        lw = 8 * ((sizes[k].width + 15) / 16);
        lh = (sizes[k].height + 1) / 2;
        snprintf(name, sizeof name, "reduction %dx%d at %d bits", sizes[k].width,
                 sizes[k].height, sizes[k].ten_bit ? 10 : 8);
        if (status == 0 && result.low_width == lw && result.low_height == lh) {
            /* each sample straight from the formula, with clamped reads */
            for (y = 0; y < lh; y++) {
                for (x = 0; x < lw; x++) {
                    int sum = 0, dx, dy;

                    for (dy = 0; dy < 2; dy++)
                        for (dx = 0; dx < 2; dx++)
                            sum += full[(size_t)limit(2 * y + dy, 0,
                                                      sizes[k].height - 1) *
                                            sizes[k].width +
                                        limit(2 * x + dx, 0,
                                              sizes[k].width - 1)];
                    bad += result.lowres[(size_t)y * lw + x] != (sum + 2) >> 2;
                }
            }
        } else {
            bad = -1;
        }
        check(name, bad == 0, "%dx%d, %d samples differ", result.low_width,
              result.low_height, bad);

        if (sizes[k].width == 1928 && bad == 0) {
            /* columns 964 to 967 come from column 1927 alone */
            int rows_bad = 0;

            for (y = 0; y < lh; y++) {
                int a = full[(size_t)(2 * y) * 1928 + 1927];
                int b = full[(size_t)limit(2 * y + 1, 0, sizes[k].height - 1) *
                             1928 + 1927];

                for (x = 964; x < 968; x++)
                    rows_bad += result.lowres[(size_t)y * lw + x] !=
                                (2 * a + 2 * b + 2) >> 2;
            }
            check("reduction replicates column 1927 into 964 to 967",
                  rows_bad == 0, "%d samples differ", rows_bad);
        }
        kme_la_model_free(&result);
        free(full);
    }
}

/* Per-mode SADs of chosen blocks, against the HEVC process. Each case names
 * a block and a rule, and shows that switching the rule off changes a mode's
 * SAD on this picture, so the case is exercised. */
static void test_intra_cases(void)
{
    static const struct {
        const char *name;
        int         bx, by;
        int         rule;
    } cases[] = {
        { "intra block (0,0), no neighbors",               0,   0, 0 },
        { "intra top picture row",                        24,   0, 0 },
        { "intra left picture column",                     0,  40, 0 },
        { "intra CTU bottom row, no below-left",          16,  56, 1 },
        { "intra CTU right column, no above-right",       56,  16, 1 },
        { "intra CTU right column top row, line buffer",  56,  64, 0 },
        { "intra CTU top row above from line buffer",     72,  64, 0 },
        { "intra CTU left column, left from previous CTU", 64, 24, 0 },
        { "intra CTU left column bottom row",             64,  56, 1 },
        { "intra last block column, no above-right",     120,  40, 0 },
        { "intra partial bottom block row",               40, 128, 0 },
        { "intra last CTU corner block",                 120, 128, 0 },
    };
    kme_la_job_t    job;
    kme_la_result_t result;
    plane_t         low;
    uint16_t       *full;
    size_t          k;

    /* 256x261: lowres 128x131, two CTU rows and a partial third */
    job_defaults(&job, 256, 261, 1, 0);
    full = make_picture(PIC_NOISE, 256, 261, 1, 0);
    if (kme_la_model_run(&job, full, NULL, NULL, &result) != 0) {
        check("intra cases run", 0, "run failed");
        free(full);
        return;
    }
    low = expect_lowres(full, 256, 261, 1);

    for (k = 0; k < sizeof cases / sizeof cases[0]; k++) {
        int expect[4], relaxed[4], model[4];
        int m, same = 1, sensitive = 0;

        expect_mode_sads(&low, cases[k].bx, cases[k].by, expect);
        ignore_ctu_rule = 1;
        expect_mode_sads(&low, cases[k].bx, cases[k].by, relaxed);
        ignore_ctu_rule = 0;
        for (m = 0; m < 4; m++) {
            model[m] = kme_la_model_intra_sad(&result, cases[k].bx,
                                              cases[k].by, m);
            same &= model[m] == expect[m];
            sensitive |= relaxed[m] != expect[m];
        }
        check(cases[k].name, same && (!cases[k].rule || sensitive),
              "DC %d H %d V %d P %d, expected %d %d %d %d%s", model[0],
              model[1], model[2], model[3], expect[0], expect[1], expect[2],
              expect[3], cases[k].rule && !sensitive ? ", rule not exercised" : "");
    }

    /* the no-neighbor value is half the range */
    {
        int sad = kme_la_model_intra_sad(&result, 0, 0, KME_LA_MODEL_DC);
        int direct = 0, y, x;

        for (y = 0; y < 8; y++)
            for (x = 0; x < 8; x++)
                direct += abs(low_at(&low, x, y) - 512);
        check("intra block (0,0) predicts 512 at 10 bits", sad == direct,
              "%d, expected %d", sad, direct);
    }

    /* every block of the picture */
    {
        int bad = 0, bx, by, m;

        for (by = 0; by < low.height; by += 8) {
            for (bx = 0; bx < low.width; bx += 8) {
                int expect[4];

                expect_mode_sads(&low, bx, by, expect);
                for (m = 0; m < 4; m++)
                    bad += kme_la_model_intra_sad(&result, bx, by, m) !=
                           expect[m];
            }
        }
        check("intra every mode of every block, 256x261 noise", bad == 0,
              "%d SADs differ", bad);
    }
    free(low.data);
    free(full);
    kme_la_model_free(&result);
}

/* Pictures that make each mode the intra choice */
static void test_intra_modes(void)
{
    static const struct {
        const char *name;
        int         kind, seed, mode;
    } cases[] = {
        { "intra flat picture chooses DC on ties", PIC_FLAT,    77, 0 },
        { "intra row stripes choose horizontal",   PIC_ROWS,     5, 1 },
        { "intra column stripes choose vertical",  PIC_COLUMNS,  9, 2 },
        { "intra ramp chooses planar",             PIC_RAMP,     0, 3 },
    };
    size_t k;

    for (k = 0; k < sizeof cases / sizeof cases[0]; k++) {
        kme_la_job_t    job;
        kme_la_result_t result;
        uint16_t       *full = make_picture(cases[k].kind, 256, 256, 0,
                                            cases[k].seed);
        int             chosen = 0, blocks = 0, agree = 0, row, column;
        plane_t         low = expect_lowres(full, 256, 256, 0);

        job_defaults(&job, 256, 256, 0, 0);
        if (kme_la_model_run(&job, full, NULL, NULL, &result) == 0) {
            /* interior blocks, where the pattern fills every neighbor */
            for (row = 1; row < result.rows; row++) {
                for (column = 1; column < result.columns - 1; column++) {
                    const kme_la_entry_t *entry = entry_at(&result, column, row);
                    int                   mode;
                    int                   cost = expect_intra(&low, 8 * column,
                                                              8 * row, &mode);

                    blocks++;
                    chosen += entry->intra_mode == cases[k].mode;
                    agree += entry->intra_mode == mode &&
                             entry->intra_cost == cost;
                }
            }
        }
        check(cases[k].name, blocks > 0 && agree == blocks &&
                                 chosen * 10 >= blocks * 9,
              "%d of %d interior blocks, %d agree", chosen, blocks, agree);
        kme_la_model_free(&result);
        free(low.data);
        free(full);
    }
}

static void test_jobs(void)
{
    kme_la_job_t    job;
    kme_la_result_t result;
    uint16_t       *pictures[3];
    int             k;

    /* a chain of three pictures of a moving smooth pattern with noise */
    for (k = 0; k < 3; k++)
        pictures[k] = make_picture(PIC_SMOOTH, 528, 300, 1, 12 * k);

    job_defaults(&job, 528, 300, 1, 0);
    if (run_and_audit("job no reference 528x300 10 bits", &job, pictures[0],
                      NULL, NULL, &result) == 0)
        check("job no reference chooses intra everywhere",
              result.summary.intra_blocks == result.summary.blocks &&
              result.summary.ref_sum[0] == 0 && result.summary.ref_sum[1] == 0,
              "%d of %d", result.summary.intra_blocks, result.summary.blocks);
    kme_la_model_free(&result);

    job_defaults(&job, 528, 300, 1, 1);
    run_and_audit("job one reference", &job, pictures[1], pictures[0], NULL,
                  &result);
    kme_la_model_free(&result);

    job_defaults(&job, 528, 300, 1, 2);
    run_and_audit("job two references", &job, pictures[2], pictures[1],
                  pictures[0], &result);
    kme_la_model_free(&result);

    job_defaults(&job, 528, 300, 1, 2);
    job.spatial = 0;
    job.rx = 8;
    job.ry = 8;
    job.cap = 2;
    job.early = 900;
    run_and_audit("job spatial off, small window, cap 2, early", &job,
                  pictures[2], pictures[1], pictures[0], &result);
    {
        int caps = 0, edges = 0, early = 0, index;

        for (index = 0; index < result.columns * result.rows; index++) {
            caps += (result.entries[index].flags[0] & KME_LA_MODEL_FLAG_CAP) != 0;
            edges += (result.entries[index].flags[0] & KME_LA_MODEL_FLAG_EDGE) != 0;
            early += (result.entries[index].flags[0] & KME_LA_MODEL_FLAG_EARLY) != 0;
        }
        check("job flags CAP and EARLY of reference 0 occur",
              caps > 0 && early > 0 && caps >= early, "cap %d edge %d early %d",
              caps, edges, early);
    }
    kme_la_model_free(&result);

    for (k = 0; k < 3; k++)
        free(pictures[k]);

    /* 8-bit odd size, noise */
    for (k = 0; k < 3; k++)
        pictures[k] = make_picture(PIC_NOISE, 1928, 131, 0, 0);
    job_defaults(&job, 1928, 131, 0, 2);
    run_and_audit("job 1928x131 8 bits noise", &job, pictures[2], pictures[1],
                  pictures[0], &result);
    kme_la_model_free(&result);
    for (k = 0; k < 3; k++)
        free(pictures[k]);

    /* minimum picture */
    pictures[0] = make_picture(PIC_SMOOTH, 128, 128, 0, 0);
    pictures[1] = make_picture(PIC_SMOOTH, 128, 128, 0, 6);
    job_defaults(&job, 128, 128, 0, 1);
    if (run_and_audit("job minimum 128x128", &job, pictures[1], pictures[0],
                      NULL, &result) == 0)
        check("job minimum has one CTU of 64 blocks",
              result.summary.blocks == 64 && result.low_width == 64 &&
              result.low_height == 64, "%d blocks", result.summary.blocks);
    kme_la_model_free(&result);
    free(pictures[0]);
    free(pictures[1]);
}

/* A known motion: the reference is the lowres of a picture shifted by an
 * even number of full samples, so the lowres vector is exact. */
static void test_motion(void)
{
    const int       width = 512, height = 256, shift_x = 6, shift_y = -4;
    kme_la_job_t    job;
    kme_la_result_t result;
    uint16_t       *current = malloc(sizeof *current * width * height);
    uint16_t       *earlier = malloc(sizeof *earlier * width * height);
    plane_t         reference;
    int             x, y, found = 0, blocks = 0, row, column;

    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            current[y * width + x] = (uint16_t)(128 + 60 * ((x / 24 + y / 16) % 2) +
                                                (x % 24) * 2 + (y % 16));

    /* the earlier picture, as a shift of the current one */
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            earlier[y * width + x] =
                current[limit(y - 2 * shift_y, 0, height - 1) * width +
                        limit(x - 2 * shift_x, 0, width - 1)];

    job_defaults(&job, width, height, 0, 1);
    for (x = 0; x < 64; x++)
        job.table[x] = 0;
    reference = reference_of(earlier, width, height, 0);
    if (kme_la_model_run(&job, current, reference.data, NULL, &result) == 0) {
        for (row = 2; row < result.rows - 2; row++) {
            for (column = 2; column < result.columns - 2; column++) {
                const kme_la_entry_t *entry = entry_at(&result, column, row);

                blocks++;
                found += entry->mvx[0] == shift_x && entry->mvy[0] == shift_y &&
                         entry->cost[0] == 0;
            }
        }
    }
    check("motion of (6,-4) lowres samples found", blocks > 0 &&
                                                   found * 10 >= blocks * 9,
          "%d of %d interior blocks", found, blocks);
    kme_la_model_free(&result);

    /* a motion of 12 lowres samples against RX 8 */
    job.rx = 8;
    job.ry = 8;
    job.spatial = 0;
    free(reference.data);
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            earlier[y * width + x] =
                current[limit(y, 0, height - 1) * width +
                        limit(x - 2 * 12, 0, width - 1)];
    reference.data = NULL;
    if (run_and_audit("motion of (12,0) beyond RX 8", &job, current, earlier,
                      NULL, &result) == 0) {
        int edges = 0, index;

        for (index = 0; index < result.columns * result.rows; index++)
            edges += (result.entries[index].flags[0] &
                      KME_LA_MODEL_FLAG_EDGE) != 0;
        check("motion beyond RX 8 sets EDGE", edges * 2 > result.columns *
                                                           result.rows,
              "%d of %d blocks", edges, result.columns * result.rows);
    }
    kme_la_model_free(&result);
    free(reference.data);
    free(current);
    free(earlier);
}

/* Ties of the best choice on flat pictures at the no-neighbor value, so
 * that block (0,0) ties too */
static void test_ties(void)
{
    static const struct {
        const char *name;
        int         cur, ref0, ref1, t0, best;
    } cases[] = {
        { "tie of all three chooses reference 0",  512, 512, 512, 0, 0 },
        { "tie of reference 1 and intra chooses 1", 512, 513, 512, 0, 1 },
        { "intra wins when both references cost",  512, 513, 511, 0, 2 },
        { "table T[0] makes intra win a flat tie", 512, 512, 512, 1, 2 },
    };
    size_t k;

    for (k = 0; k < sizeof cases / sizeof cases[0]; k++) {
        kme_la_job_t    job;
        kme_la_result_t result;
        uint16_t       *full = make_picture(PIC_FLAT, 256, 136, 1, cases[k].cur);
        uint16_t       *ref0 = malloc(sizeof *ref0 * 128 * 68);
        uint16_t       *ref1 = malloc(sizeof *ref1 * 128 * 68);
        int             index, right = 0, blocks = 0;

        for (index = 0; index < 128 * 68; index++) {
            ref0[index] = (uint16_t)cases[k].ref0;
            ref1[index] = (uint16_t)cases[k].ref1;
        }
        job_defaults(&job, 256, 136, 1, 2);
        job.table[0] = (unsigned)cases[k].t0;
        if (kme_la_model_run(&job, full, ref0, ref1, &result) == 0) {
            for (index = 0; index < result.columns * result.rows; index++) {
                blocks++;
                right += result.entries[index].best == cases[k].best;
            }
        }
        check(cases[k].name, blocks == 16 * 9 && right == blocks,
              "%d of %d blocks", right, blocks);
        kme_la_model_free(&result);
        free(full);
        free(ref0);
        free(ref1);
    }
}

/* Every sample at 1023, then the largest picture with sums past 32 bits */
static void test_limits(void)
{
    kme_la_job_t    job;
    kme_la_result_t result;
    uint16_t       *pictures[3];
    int             k;

    pictures[0] = make_picture(PIC_FLAT, 256, 256, 1, 1023);
    job_defaults(&job, 256, 256, 1, 1);
    if (run_and_audit("job all samples 1023", &job, pictures[0], pictures[0],
                      NULL, &result) == 0) {
        int bad = 0, index;

        for (index = 0; index < 128 * 128; index++)
            bad += result.lowres[index] != 1023;
        check("job all samples 1023, intra cost only at (0,0)",
              bad == 0 && result.summary.intra_sum == 64 * 511 &&
              result.entries[0].intra_cost == 64 * 511,
              "%d samples differ, intra sum %llu", bad,
              result.summary.intra_sum);
    }
    kme_la_model_free(&result);
    free(pictures[0]);

    for (k = 0; k < 3; k++)
        pictures[k] = make_picture(PIC_NOISE, 4096, 2304, 1, 0);
    job_defaults(&job, 4096, 2304, 1, 2);
    for (k = 0; k < 64; k++)
        job.table[k] = 0xFFFFu;
    job.cap = 4;
    if (run_and_audit("job 4096x2304 10 bits, table at 65535", &job,
                      pictures[2], pictures[1], pictures[0], &result) == 0)
        check("job largest sums pass 32 bits",
              result.summary.blocks == 36864 &&
              result.summary.ref_sum[0] > 0xFFFFFFFFull &&
              result.summary.ref_sum[1] > 0xFFFFFFFFull,
              "blocks %d, ref0 sum %llu, ref1 sum %llu", result.summary.blocks,
              result.summary.ref_sum[0], result.summary.ref_sum[1]);
    kme_la_model_free(&result);
    for (k = 0; k < 3; k++)
        free(pictures[k]);
}

/* Entry bytes of chosen values, against bit positions written out here */
static void test_layouts(void)
{
    kme_la_entry_t   entry;
    kme_la_summary_t summary;
    unsigned char    bytes[32];
    static const unsigned char entry_image[16] = {
        0x45, 0x23, 0x11, 0xC0, 0xFF, 0xFF, 0x6F, 0x20,
        0x0C, 0x00, 0x30, 0x40, 0x34, 0x12, 0x10, 0xE0
    };
    static const unsigned char summary_image[32] = {
        0x01, 0x02, 0x03, 0x04, 0x05, 0xCD, 0xAB, 0x88,
        0x11, 0x00, 0x00, 0x00, 0x00, 0x00, 0x90, 0x00,
        0x22, 0x00, 0x00, 0x00, 0x00, 0x00, 0x03, 0x00,
        0xFF, 0xFF, 0xFF, 0xFF, 0xFF, 0x00, 0x00, 0x00
    };

    memset(&entry, 0, sizeof entry);
    entry.cost[0] = 0x12345;
    entry.flags[0] = KME_LA_MODEL_FLAG_CAP;
    entry.mvx[0] = -64;
    entry.cost[1] = 0xFFFFF;
    entry.flags[1] = KME_LA_MODEL_FLAG_EDGE | KME_LA_MODEL_FLAG_EARLY;
    entry.mvy[0] = 32;
    entry.intra_cost = 12;
    entry.intra_mode = KME_LA_MODEL_PLANAR;
    entry.mvx[1] = 64;
    entry.best_cost = 0x01234;
    entry.best = KME_LA_MODEL_BEST_REF1;
    entry.mvy[1] = -32;
    kme_la_model_entry_bytes(&entry, bytes);
    check("layout of an entry, byte for byte",
          memcmp(bytes, entry_image, 16) == 0, "%02X %02X %02X %02X ...",
          bytes[0], bytes[1], bytes[2], bytes[3]);

    memset(&summary, 0, sizeof summary);
    summary.intra_sum = 0x0504030201ull;
    summary.tag = 0xABCD;
    summary.refs = 2;
    summary.ref_sum[0] = 0x11;
    summary.blocks = 0x9000;
    summary.ref_sum[1] = 0x22;
    summary.intra_blocks = 0x300;
    summary.best_sum = 0xFFFFFFFFFFull;
    kme_la_model_summary_bytes(&summary, bytes);
    check("layout of a summary, byte for byte",
          memcmp(bytes, summary_image, 32) == 0, "%02X %02X ... %02X",
          bytes[0], bytes[1], bytes[7]);
}

/* The flat interface gives the same words as the struct interface */
static void test_flat(void)
{
    const int       width = 264, height = 141;
    kme_la_job_t    job;
    kme_la_result_t result;
    uint16_t       *full = make_picture(PIC_SMOOTH, width, height, 1, 3);
    uint16_t       *earlier = make_picture(PIC_SMOOTH, width, height, 1, 9);
    plane_t         reference = reference_of(earlier, width, height, 1);
    uint16_t       *mirror = malloc(sizeof *mirror * (size_t)reference.width *
                                    reference.height);
    int             x, y, k, count, bad = 0;

    /* reference 1 is reference 0 mirrored left to right */
    for (y = 0; y < reference.height; y++)
        for (x = 0; x < reference.width; x++)
            mirror[(size_t)y * reference.width + x] =
                (uint16_t)low_at(&reference, reference.width - 1 - x, y);

    job_defaults(&job, width, height, 1, 2);
    kme_la_model_picture(KME_LA_MODEL_CUR, width, height);
    kme_la_model_picture(KME_LA_MODEL_REF0, reference.width, reference.height);
    kme_la_model_picture(KME_LA_MODEL_REF1, reference.width, reference.height);
    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            kme_la_model_set_sample(KME_LA_MODEL_CUR, x, y,
                                    full[(size_t)y * width + x]);
    for (y = 0; y < reference.height; y++) {
        for (x = 0; x < reference.width; x++) {
            kme_la_model_set_sample(KME_LA_MODEL_REF0, x, y,
                                    low_at(&reference, x, y));
            kme_la_model_set_sample(KME_LA_MODEL_REF1, x, y,
                                    mirror[(size_t)y * reference.width + x]);
        }
    }
    for (k = 0; k < 64; k++)
        kme_la_model_set_cost(k, (int)job.table[k]);
    count = kme_la_model_job(width, height, 1, 2, job.rx, job.ry, job.cap,
                             job.early, job.spatial, job.tag);

    /* the same job through the struct interface */
    kme_la_model_run(&job, full, reference.data, mirror, &result);

    if (count == result.columns * result.rows) {
        int column, row, word;

        for (row = 0; row < result.rows; row++) {
            for (column = 0; column < result.columns; column++) {
                unsigned char bytes[16];

                kme_la_model_entry_bytes(entry_at(&result, column, row), bytes);
                for (word = 0; word < 4; word++) {
                    uint32_t expect;

                    unpack_words(bytes + 4 * word, 1, &expect);
                    bad += (uint32_t)kme_la_model_entry_word(column, row, word) !=
                           expect;
                }
                for (k = 0; k < 4; k++)
                    bad += kme_la_model_last_intra_sad(8 * column, 8 * row, k) !=
                           kme_la_model_intra_sad(&result, 8 * column, 8 * row, k);
            }
        }
        {
            unsigned char bytes[32];

            kme_la_model_summary_bytes(&result.summary, bytes);
            for (word = 0; word < 8; word++) {
                uint32_t expect;

                unpack_words(bytes + 4 * word, 1, &expect);
                bad += (uint32_t)kme_la_model_summary_word(word) != expect;
            }
        }
        for (y = 0; y < result.low_height; y++)
            for (x = 0; x < result.low_width; x++)
                bad += kme_la_model_lowres(x, y) !=
                       result.lowres[(size_t)y * result.low_width + x];
    } else {
        bad = -1;
    }
    check("flat interface matches the struct interface", bad == 0,
          "%d entries, %d words differ", count, bad);

    kme_la_model_picture(KME_LA_MODEL_REF1, reference.width + 8,
                         reference.height);
    count = kme_la_model_job(width, height, 1, 2, job.rx, job.ry, job.cap,
                             job.early, job.spatial, job.tag);
    check("flat interface refuses a reference of the wrong size",
          count == -1 && kme_la_model_entry_word(0, 0, 0) == 0 &&
          kme_la_model_summary_word(0) == 0,
          "returned %d", count);

    kme_la_model_free(&result);
    free(reference.data);
    free(mirror);
    free(full);
    free(earlier);
}

int main(void)
{
    test_check_rules();
    test_layouts();
    test_reduction();
    test_intra_cases();
    test_intra_modes();
    test_ties();
    test_motion();
    test_jobs();
    test_limits();
    test_flat();

    printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
}
