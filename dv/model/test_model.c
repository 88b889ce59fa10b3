/* =============================================================================
 * test_model.c : self-test of the reference model
 * =============================================================================
 */
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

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
    printf("%s  %-44s %s\n", ok ? "PASS" : "FAIL", name, detail);
    if (ok)
        passed++;
    else
        failed++;
}

/* -----------------------------------------------------------------------------
 * Test pictures
 * -----------------------------------------------------------------------------
 */
static uint32_t test_state = 12345u;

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

/* Box-filtered noise. The SAD surface of a shift is a cone a few samples
 * wide, so a diamond search started nearby reaches the true vector. */
static uint16_t *smooth_noise(int width, int height, int ten_bit)
{
    int       radius = 3;
    int       maximum = ten_bit ? 1023 : 255;
    int      *white = malloc(sizeof(int) * (size_t)width * height);
    uint16_t *out = malloc(sizeof *out * (size_t)width * height);
    int       x, y, i, j;

    for (i = 0; i < width * height; i++)
        white[i] = (int)(test_random() % 256u);
    for (y = 0; y < height; y++) {
        for (x = 0; x < width; x++) {
            int sum = 0;
            int value;

            for (i = -radius; i <= radius; i++)
                for (j = -radius; j <= radius; j++)
                    sum += white[clip(y + i, 0, height - 1) * width +
                                 clip(x + j, 0, width - 1)];
            value = 128 + (sum / 49 - 128) * 5;
            value = clip(value, 0, 255) * maximum / 255;
            out[y * width + x] = (uint16_t)value;
        }
    }
    free(white);
    return out;
}

/* out(x, y) = in(x + dx, y + dy), edge samples repeated */
static uint16_t *shifted(const uint16_t *in, int width, int height, int dx,
                         int dy)
{
    uint16_t *out = malloc(sizeof *out * (size_t)width * height);
    int       x, y;

    for (y = 0; y < height; y++)
        for (x = 0; x < width; x++)
            out[y * width + x] = in[clip(y + dy, 0, height - 1) * width +
                                    clip(x + dx, 0, width - 1)];
    return out;
}

static uint16_t *constant(int width, int height, int value)
{
    uint16_t *out = malloc(sizeof *out * (size_t)width * height);
    int       i;

    for (i = 0; i < width * height; i++)
        out[i] = (uint16_t)value;
    return out;
}

/* Writes the plane as frame 1 of a two-frame file, frame 0 all ones, and
 * sets bits 15:10 of 10-bit containers to check that they are ignored. */
static int put_picture(int slot, const uint16_t *data, int width, int height,
                       int ten_bit)
{
    char  path[1024];
    FILE *file;
    int   frame, i;

    snprintf(path, sizeof path, "%s/plane_%d.raw", folder, slot);
    file = fopen(path, "wb");
    if (file == NULL)
        return -1;
    for (frame = 0; frame < 2; frame++) {
        for (i = 0; i < width * height; i++) {
            unsigned value = frame == 0 ? 0xFFFFu : data[i];

            if (ten_bit) {
                value |= 0xA400u;
                fputc((int)(value & 0xFF), file);
                fputc((int)(value >> 8), file);
            } else {
                fputc((int)(value & 0xFF), file);
            }
        }
    }
    fclose(file);
    return kme_model_load(slot, path, 1, width, height, ten_bit);
}

static void set_table(int kind)
{
    int i;

    for (i = 0; i < 64; i++) {
        int value = 0;

        if (kind == 1)
            value = i;
        else if (kind == 2)
            value = 4 * i + i * i / 8;
        else if (kind == 3)
            value = (int)(test_random() % 65536u);
        else if (kind == 4)
            value = 1000 - i;
        kme_model_set_cost(i, value);
    }
}

/* -----------------------------------------------------------------------------
 * Record decoding
 * -----------------------------------------------------------------------------
 */
typedef struct {
    int type, ref, block, cap, edge, early, tag;
    int bx, by, mvx, mvy, sad, cost, pmvx, pmvy;
    int spare_zero;
} beat_t;

static unsigned field(const uint32_t word[4], int msb, int lsb)
{
    unsigned value = 0;
    int      bit;

    for (bit = msb; bit >= lsb; bit--)
        value = value << 1 | ((word[bit / 32] >> (bit % 32)) & 1u);
    return value;
}

static int signed8(unsigned value)
{
    return (int)(value ^ 0x80u) - 0x80;
}

static int signed7(unsigned value)
{
    return (int)(value ^ 0x40u) - 0x40;
}

static void decode(int index, beat_t *beat)
{
    static const int used[][2] = {
        {1, 0}, {2, 2}, {4, 3}, {5, 5}, {6, 6}, {7, 7}, {14, 8}, {31, 16},
        {43, 32}, {55, 44}, {63, 56}, {71, 64}, {93, 72}, {118, 96}, {127, 120}
    };
    uint32_t word[4];
    uint32_t spare[4];
    int      w[4];
    int      k, bit;

    kme_model_record(index, &w[0], &w[1], &w[2], &w[3]);
    for (k = 0; k < 4; k++)
        word[k] = spare[k] = (uint32_t)w[k];
    for (k = 0; k < (int)(sizeof used / sizeof used[0]); k++)
        for (bit = used[k][1]; bit <= used[k][0]; bit++)
            spare[bit / 32] &= ~(1u << (bit % 32));

    beat->type = (int)field(word, 1, 0);
    beat->ref = (int)field(word, 2, 2);
    beat->block = (int)field(word, 4, 3);
    beat->cap = (int)field(word, 5, 5);
    beat->edge = (int)field(word, 6, 6);
    beat->early = (int)field(word, 7, 7);
    beat->tag = (int)field(word, 31, 16);
    beat->bx = (int)field(word, 43, 32);
    beat->by = (int)field(word, 55, 44);
    beat->mvx = signed8(field(word, 63, 56));
    beat->mvy = signed8(field(word, 71, 64));
    beat->sad = (int)field(word, 93, 72);
    beat->cost = (int)field(word, 118, 96);
    beat->pmvx = signed8(field(word, 127, 120));
    beat->pmvy = signed7(field(word, 14, 8));
    beat->spare_zero = (spare[0] | spare[1] | spare[2] | spare[3]) == 0;
}

static beat_t *decode_all(int count)
{
    beat_t *beats = malloc(sizeof *beats * (size_t)(count > 0 ? count : 1));
    int     i;

    for (i = 0; i < count; i++)
        decode(i, &beats[i]);
    return beats;
}

/* Expected record positions, walked independently of the model */
static int expected_order(int width, int height, int size, int two_ref,
                          int *bx, int *by, int *ref)
{
    int count = 0;
    int ctu_y, ctu_x, y, x, r;

    for (ctu_y = 0; ctu_y < height; ctu_y += 64)
        for (ctu_x = 0; ctu_x < width; ctu_x += 64)
            for (y = 0; y < 64; y += size)
                for (x = 0; x < 64; x += size)
                    for (r = 0; r <= two_ref; r++) {
                        if (ctu_x + x >= width || ctu_y + y >= height)
                            continue;
                        if (bx != NULL) {
                            bx[count] = ctu_x + x;
                            by[count] = ctu_y + y;
                            ref[count] = r;
                        }
                        count++;
                    }
    return count;
}

static int median(int a, int b, int c)
{
    int low = a < b ? a : b;
    int high = a < b ? b : a;

    return c < low ? low : c > high ? high : c;
}

/* Predicted vectors from the records that precede each record */
static void predicted(const beat_t *beats, int count, int width, int height,
                      int size, int spatial, int *pmvx, int *pmvy)
{
    int  columns = (width + size - 1) / size;
    int  rows = (height + size - 1) / size;
    int *seen = calloc((size_t)2 * columns * rows, sizeof(int));
    int *mv = calloc((size_t)4 * columns * rows, sizeof(int));
    int  i, k;

    for (i = 0; i < count; i++) {
        const beat_t *b = &beats[i];
        int           nx[3] = { 0, 0, 0 };
        int           ny[3] = { 0, 0, 0 };
        int           column = b->bx / size;
        int           row = b->by / size;
        int           at;

        for (k = 0; k < 3 && spatial; k++) {
            int c = column + (k == 0 ? -1 : k == 1 ? 0 : 1);
            int r = row + (k == 0 ? 0 : -1);

            if (c < 0 || r < 0 || c >= columns || r >= rows)
                continue;
            at = (b->ref * rows + r) * columns + c;
            if (seen[at]) {
                nx[k] = mv[2 * at];
                ny[k] = mv[2 * at + 1];
            }
        }
        pmvx[i] = median(nx[0], nx[1], nx[2]);
        pmvy[i] = median(ny[0], ny[1], ny[2]);
        at = (b->ref * rows + row) * columns + column;
        seen[at] = 1;
        mv[2 * at] = b->mvx;
        mv[2 * at + 1] = b->mvy;
    }
    free(seen);
    free(mv);
}

/* -----------------------------------------------------------------------------
 * Hand-built cases
 * -----------------------------------------------------------------------------
 */
static void test_pictures(void)
{
    uint16_t *ramp = malloc(sizeof *ramp * 64 * 64);
    int       i, ok, same;

    for (i = 0; i < 64 * 64; i++)
        ramp[i] = (uint16_t)((i * 7) & 0x3FF);
    put_picture(KME_PIC_CUR, ramp, 64, 64, 1);
    ok = 1;
    for (i = 0; i < 64 * 64; i++)
        ok &= kme_model_sample(KME_PIC_CUR, i % 64, i / 64) == ramp[i];
    check("load 10-bit frame 1, bits 15:10 ignored", ok, "");

    for (i = 0; i < 64 * 64; i++)
        ramp[i] &= 0xFF;
    put_picture(KME_PIC_CUR, ramp, 64, 64, 0);
    ok = 1;
    for (i = 0; i < 64 * 64; i++)
        ok &= kme_model_sample(KME_PIC_CUR, i % 64, i / 64) == ramp[i];
    check("load 8-bit frame 1", ok, "");
    check("load of a missing file fails",
          kme_model_load(0, "no/such/plane.raw", 0, 64, 64, 0) == -1, "");
    free(ramp);

    kme_model_synth(KME_PIC_CUR, KME_SYN_FLAT, 300, 64, 64, 0);
    kme_model_synth(KME_PIC_REF0, KME_SYN_FLAT, 1300, 64, 64, 1);
    check("flat masked to bit depth",
          kme_model_sample(KME_PIC_CUR, 5, 9) == 44 &&
          kme_model_sample(KME_PIC_REF0, 63, 63) == 276, "8-bit %d, 10-bit %d",
          kme_model_sample(KME_PIC_CUR, 5, 9),
          kme_model_sample(KME_PIC_REF0, 63, 63));

    kme_model_synth(KME_PIC_CUR, KME_SYN_NOISE, 9, 96, 80, 1);
    kme_model_synth(KME_PIC_REF0, KME_SYN_NOISE, 9, 96, 80, 1);
    kme_model_synth(KME_PIC_REF1, KME_SYN_NOISE, 10, 96, 80, 1);
    ok = 1;
    same = 0;
    for (i = 0; i < 96 * 80; i++) {
        int a = kme_model_sample(KME_PIC_CUR, i % 96, i / 96);

        ok &= a == kme_model_sample(KME_PIC_REF0, i % 96, i / 96) &&
              a >= 0 && a <= 1023;
        same += a == kme_model_sample(KME_PIC_REF1, i % 96, i / 96);
    }
    check("noise repeats per seed, differs across seeds", ok && same < 100,
          "%d equal samples across seeds", same);

    kme_model_synth(KME_PIC_CUR, KME_SYN_GRADIENT, 0, 400, 64, 0);
    kme_model_synth(KME_PIC_REF0, KME_SYN_GRADIENT, 5, 400, 64, 0);
    ok = 1;
    for (i = 0; i < 395 * 64; i++) {
        int x = i % 395;
        int y = i / 395;

        ok &= kme_model_sample(KME_PIC_REF0, x + 5, y) ==
              kme_model_sample(KME_PIC_CUR, x, y);
    }
    for (i = 1; i < 400; i++)
        ok &= abs(kme_model_sample(KME_PIC_CUR, i, 7) -
                  kme_model_sample(KME_PIC_CUR, i - 1, 7)) <= 1;
    check("gradient pans right by seed", ok, "");
    check("sample outside the picture", kme_model_sample(0, 400, 0) == -1, "");
}

static void test_flat(void)
{
    uint16_t *flat = constant(200, 136, 77);
    beat_t   *beats;
    int       count, i, ok = 1;

    put_picture(KME_PIC_CUR, flat, 200, 136, 0);
    put_picture(KME_PIC_REF0, flat, 200, 136, 0);
    set_table(1);
    count = kme_model_run(1, 0, 64, 32, 16, 0, 1, 0, 3);
    beats = decode_all(count);
    for (i = 0; i < count; i++)
        ok &= beats[i].mvx == 0 && beats[i].mvy == 0 && beats[i].sad == 0 &&
              beats[i].cost == 0 && !beats[i].cap && !beats[i].edge &&
              !beats[i].early;
    check("flat picture: zero vector, SAD 0, no flags", ok && count == 117,
          "%d records", count);
    free(beats);
    free(flat);
}

static void test_shift(void)
{
    uint16_t *ref = smooth_noise(256, 192, 0);
    uint16_t *cur = shifted(ref, 256, 192, 3, -2);
    beat_t   *beats;
    int       count, i, ok, bad;

    put_picture(KME_PIC_CUR, cur, 256, 192, 0);
    put_picture(KME_PIC_REF0, ref, 256, 192, 0);
    set_table(2);

    count = kme_model_run(1, 0, 8, 8, 32, 0, 0, 0, 0);
    beats = decode_all(count);
    bad = 0;
    for (i = 0; i < count; i++)
        bad += !(beats[i].mvx == 3 && beats[i].mvy == -2 && beats[i].sad == 0 &&
                 !beats[i].cap && !beats[i].edge && !beats[i].early);
    check("shift (3,-2) found exactly", bad == 0 && count == 192,
          "%d of %d records differ", bad, count);
    free(beats);

    count = kme_model_run(1, 0, 8, 8, 32, 0, 1, 0, 0);
    beats = decode_all(count);
    bad = 0;
    for (i = 0; i < count; i++)
        bad += !(beats[i].mvx == 3 && beats[i].mvy == -2 && beats[i].sad == 0);
    check("shift (3,-2) found with spatial predictors", bad == 0,
          "%d of %d records differ", bad, count);
    free(beats);

    count = kme_model_run(1, 0, 2, 8, 32, 0, 0, 0, 0);
    beats = decode_all(count);
    ok = count == 192;
    bad = 0;
    for (i = 0; i < count; i++) {
        ok &= beats[i].edge && abs(beats[i].mvx) <= 2 && abs(beats[i].mvy) <= 8;
        bad += beats[i].mvx != 2 || beats[i].mvy != -2;
    }
    check("shift with RX 2: edge flag, vector inside", ok,
          "%d records away from (2,-2)", bad);
    free(beats);

    count = kme_model_run(1, 0, 8, 8, 1, 0, 0, 0, 0);
    beats = decode_all(count);
    ok = count == 192;
    for (i = 0; i < count; i++)
        ok &= beats[i].cap && !beats[i].early;
    check("CAP 1: cap flag on every record", ok, "");
    free(beats);

    count = kme_model_run(1, 0, 8, 8, 32, (1 << 23) - 1, 0, 0, 0);
    beats = decode_all(count);
    ok = count == 192;
    for (i = 0; i < count; i++)
        ok &= beats[i].cap && beats[i].early && !beats[i].edge &&
              beats[i].mvx == 0 && beats[i].mvy == 0 &&
              beats[i].sad == kme_model_direct_sad(0, beats[i].bx, beats[i].by,
                                                   16, 0, 0);
    check("EARLY above every cost: exit after predictors", ok, "");
    free(beats);
    free(cur);
    free(ref);
}

/* With flat pictures and the table 1000 - i, the cost is
 * 2000 - |px - pmvx| - |py - pmvy|, so the path of the search is known by
 * hand. */
static void test_traced(void)
{
    static const struct {
        int cap, early, mvx, mvy, cap_flag, edge_flag, early_flag;
    } cases[] = {
        { 32,    0, -8, -8, 0, 1, 0 },
        { 10,    0, -8, -8, 0, 1, 0 },
        {  9,    0, -8, -8, 1, 1, 0 },
        {  5,    0, -2, -8, 1, 1, 0 },
        {  4,    0,  0, -8, 1, 0, 0 },
        { 32, 1990, -4, -8, 1, 1, 1 },
        { 32, 1999,  0, -2, 1, 0, 1 },
    };
    uint16_t *flat = constant(64, 64, 9);
    beat_t    b;
    int       k, count;

    put_picture(KME_PIC_CUR, flat, 64, 64, 0);
    put_picture(KME_PIC_REF0, flat, 64, 64, 0);
    set_table(4);
    for (k = 0; k < (int)(sizeof cases / sizeof cases[0]); k++) {
        char name[64];

        count = kme_model_run(3, 0, 8, 8, cases[k].cap, cases[k].early, 0, 0, 0);
        decode(0, &b);
        snprintf(name, sizeof name, "traced path, CAP %d EARLY %d",
                 cases[k].cap, cases[k].early);
        check(name, count == 1 && b.mvx == cases[k].mvx &&
              b.mvy == cases[k].mvy && b.cap == cases[k].cap_flag &&
              b.edge == cases[k].edge_flag && b.early == cases[k].early_flag &&
              b.sad == 0 &&
              b.cost == 2000 - abs(cases[k].mvx) - abs(cases[k].mvy),
              "got (%d,%d) cap %d edge %d early %d cost %d", b.mvx, b.mvy,
              b.cap, b.edge, b.early, b.cost);
    }
    free(flat);

    /* 16x16: the left predictor carries (-8,-8) along the top row, and
     * the median (-8,-8) of row 1 drives the search to (8,8). */
    flat = constant(64, 64, 9);
    put_picture(KME_PIC_CUR, flat, 64, 64, 0);
    put_picture(KME_PIC_REF0, flat, 64, 64, 0);
    count = kme_model_run(1, 0, 8, 8, 32, 0, 1, 0, 0);
    {
        beat_t first, second, below;

        decode(0, &first);
        decode(1, &second);
        decode(4, &below);
        check("traced spatial predictors and median",
              count == 16 && first.mvx == -8 && first.mvy == -8 &&
              second.mvx == -8 && second.mvy == -8 && second.cost == 1984 &&
              below.bx == 0 && below.by == 16 && below.mvx == 8 &&
              below.mvy == 8 && below.cost == 1968,
              "(%d,%d) (%d,%d) (%d,%d) cost %d", first.mvx, first.mvy,
              second.mvx, second.mvy, below.mvx, below.mvy, below.cost);
    }
    free(flat);
}

static void test_partial(void)
{
    uint16_t *cur = constant(1928, 128, 10);
    uint16_t *ref = constant(1928, 128, 0);
    beat_t   *beats;
    int       count, i, ok = 1, found = 0, outside = 0;

    put_picture(KME_PIC_CUR, cur, 1928, 128, 0);
    put_picture(KME_PIC_REF0, ref, 1928, 128, 0);
    set_table(0);
    count = kme_model_run(1, 0, 64, 32, 16, 0, 0, 0, 0);
    beats = decode_all(count);
    for (i = 0; i < count; i++) {
        outside += beats[i].bx >= 1928 || beats[i].by >= 128;
        if (beats[i].bx == 1920) {
            found++;
            ok &= beats[i].sad == 8 * 16 * 10 && beats[i].cost == 1280;
        } else {
            ok &= beats[i].sad == 16 * 16 * 10;
        }
    }
    check("1928x128: partial blocks SAD 8x16x10", ok && found == 8,
          "%d partial records", found);
    check("1928x128: top-left inside only", count == 968 && outside == 0,
          "%d records", count);
    free(beats);
    free(cur);
    free(ref);

    cur = constant(1928, 72, 10);
    ref = constant(1928, 72, 0);
    put_picture(KME_PIC_CUR, cur, 1928, 72, 0);
    put_picture(KME_PIC_REF0, ref, 1928, 72, 0);
    count = kme_model_run(3, 0, 64, 32, 16, 0, 0, 0, 0);
    beats = decode_all(count);
    check("1928x72 64x64: corner block SAD 8x8x10",
          count == 62 && beats[61].bx == 1920 && beats[61].by == 64 &&
          beats[61].sad == 640 && beats[31].bx == 0 && beats[31].by == 64 &&
          beats[31].sad == 5120,
          "%d records, corner SAD %d", count, count == 62 ? beats[61].sad : -1);
    free(beats);
    free(cur);
    free(ref);
}

static void test_ten_bit(void)
{
    uint16_t *cur = constant(128, 128, 1023);
    uint16_t *ref = constant(128, 128, 0);
    beat_t   *beats;
    int       count, i, ok = 1;

    put_picture(KME_PIC_CUR, cur, 128, 128, 1);
    put_picture(KME_PIC_REF0, ref, 128, 128, 1);
    set_table(0);
    count = kme_model_run(3, 0, 64, 32, 16, 0, 0, 0, 0);
    beats = decode_all(count);
    for (i = 0; i < count; i++)
        ok &= beats[i].sad == 4190208 && beats[i].cost == 4190208 &&
              beats[i].mvx == 0 && beats[i].mvy == 0 && beats[i].block == 3 &&
              !beats[i].cap && !beats[i].edge;
    check("10-bit 1023 against 0, 64x64: SAD 4190208", ok && count == 4,
          "%d records", count);
    free(beats);

    for (i = 0; i < 64; i++)
        kme_model_set_cost(i, 65535);
    count = kme_model_run(3, 0, 64, 32, 16, 0, 0, 0, 0);
    beats = decode_all(count);
    check("largest cost 4321278 is not saturated",
          count == 4 && beats[0].cost == 4190208 + 2 * 65535, "cost %d",
          count == 4 ? beats[0].cost : -1);
    free(beats);
    free(cur);
    free(ref);
}

static void test_fields(void)
{
    uint16_t *cur = smooth_noise(200, 136, 0);
    uint16_t *ref0 = shifted(cur, 200, 136, -5, 4);
    uint16_t *ref1 = shifted(cur, 200, 136, 7, -3);
    int       bx[256], by[256], ref[256];
    beat_t   *beats;
    int       count, expected, i, ok = 1, spare = 1, sign = 0;

    put_picture(KME_PIC_CUR, cur, 200, 136, 0);
    put_picture(KME_PIC_REF0, ref0, 200, 136, 0);
    put_picture(KME_PIC_REF1, ref1, 200, 136, 0);
    set_table(1);
    count = kme_model_run(2, 1, 16, 16, 32, 0, 1, 0, 0x1BEEF);
    expected = expected_order(200, 136, 32, 1, bx, by, ref);
    beats = decode_all(count);
    for (i = 0; i < count && i < expected; i++) {
        ok &= beats[i].type == 1 && beats[i].block == 2 &&
              beats[i].tag == 0xBEEF && beats[i].bx == bx[i] &&
              beats[i].by == by[i] && beats[i].ref == ref[i];
        spare &= beats[i].spare_zero;
        sign += beats[i].mvx < 0 || beats[i].mvy < 0;
    }
    check("record order, two references, 32x32", ok && count == expected,
          "%d records, %d expected", count, expected);
    check("unlisted record bits zero", spare, "");
    check("vector signs decode back", sign > 0 && beats[0].mvx == 5 &&
          beats[0].mvy == -4 && beats[1].mvx == -7 && beats[1].mvy == 3,
          "first (%d,%d) (%d,%d)", beats[0].mvx, beats[0].mvy, beats[1].mvx,
          beats[1].mvy);
    free(beats);
    free(cur);
    free(ref0);
    free(ref1);

    count = kme_model_run(1, 1, 64, 32, 16, 0, 1, 0, 0);
    beats = decode_all(count);
    kme_model_clear_field();
    ok = kme_model_run(1, 1, 64, 32, 16, 0, 1, 1, 0) == count && count > 0;
    for (i = 0; i < count && ok; i++) {
        beat_t b;

        decode(i, &b);
        ok = memcmp(&b, &beats[i], sizeof b) == 0;
    }
    check("co-located zero field equals COLOC clear", ok, "%d records",
          count);
    free(beats);

    kme_model_synth(KME_PIC_REF1, KME_SYN_FLAT, 0, 64, 64, 0);
    check("reference 1 of another size refused",
          kme_model_run(1, 1, 64, 32, 16, 0, 0, 0, 0) == -1 &&
          kme_model_run(1, 0, 64, 32, 16, 0, 0, 0, 0) == 117, "");
}

/* -----------------------------------------------------------------------------
 * Predictor round by hand
 * -----------------------------------------------------------------------------
 */

/* Every case below runs on flat pictures with EARLY above any cost, so SAD is
 * zero, the search stops after the predictor round, and the result is the
 * cheapest predictor by the vector cost alone. */
#define EARLY_ALL 0x7FFFFF

typedef struct {
    int mvx, mvy, cost, edge;
} want_t;

typedef struct {
    int ux, uy, ref, vx, vy;
} unit_t;

static void flat_pair(int width, int height, int ten_bit)
{
    uint16_t *flat = constant(width, height, ten_bit ? 700 : 50);

    put_picture(KME_PIC_CUR, flat, width, height, ten_bit);
    put_picture(KME_PIC_REF0, flat, width, height, ten_bit);
    put_picture(KME_PIC_REF1, flat, width, height, ten_bit);
    free(flat);
}

static void set_units(const unit_t *units, int count)
{
    int k;

    kme_model_clear_field();
    for (k = 0; k < count; k++)
        kme_model_set_field(units[k].ux, units[k].uy, units[k].ref,
                            units[k].vx, units[k].vy);
}

/* Compares records first..first+count-1 with the wanted results, and expects
 * SAD 0 with the cap and early flags from the predictor-round exit. */
static void check_records(const char *name, int first, const want_t *want,
                          int count, int total, int total_want)
{
    char detail[160] = "";
    int  bad = total != total_want;
    int  i;

    if (bad)
        snprintf(detail, sizeof detail, "%d records, %d expected", total,
                 total_want);
    for (i = 0; i < count && !bad; i++) {
        beat_t b;

        decode(first + i, &b);
        if (b.mvx != want[i].mvx || b.mvy != want[i].mvy ||
            b.cost != want[i].cost || b.edge != want[i].edge || b.sad != 0 ||
            !b.cap || !b.early) {
            bad = 1;
            snprintf(detail, sizeof detail,
                     "record %d: (%d,%d) cost %d edge %d, want (%d,%d) "
                     "cost %d edge %d", first + i, b.mvx, b.mvy, b.cost,
                     b.edge, want[i].mvx, want[i].mvy, want[i].cost,
                     want[i].edge);
        }
    }
    check(name, !bad, "%s", detail);
}

/* Left, above, above-right and co-located from bit 0 up, two bits each:
 * 0 evaluated, 1 unavailable, 2 outside the window, 3 zero or repeat. Bits
 * 9:8 count the available spatial neighbors. */
static const int states_used[6] = {0x015, 0x114, 0x201, 0x210, 0x114, 0x290};
static const int states_zero[6] = {0x0D5, 0x1D7, 0x2FD, 0x2DF, 0x1D7, 0x2DF};

static void check_states(const char *name, const int *want, int count)
{
    char detail[80] = "";
    int  bad = count != 6 || kme_model_predictors(6) != -1;
    int  k;

    for (k = 0; k < 6 && !bad; k++) {
        bad = kme_model_predictors(k) != want[k];
        if (bad)
            snprintf(detail, sizeof detail, "record %d: %03x, want %03x", k,
                     kme_model_predictors(k), want[k]);
    }
    check(name, !bad, "%s", detail);
}

/* 96x64 in 32x32 blocks: B0 (0,0), B1 (32,0), B2 (0,32), B3 (32,32) in the
 * first CTU, then B4 (64,0) and B5 (64,32). With T[i] = 1000 - i the cost is
 * 2000 minus the distance from pmv, so the farthest predictor wins. */
static void test_availability(void)
{
    static const unit_t units[] = {
        {0, 0, 0, 6, 4}, {2, 0, 0, -8, 10}, {0, 2, 0, 20, 4},
        {2, 2, 0, -4, -20}, {4, 0, 0, 30, -2}, {4, 2, 0, 40, 0},
        {1, 0, 0, -25, 25}, {1, 1, 0, -25, 25}, {3, 1, 0, -25, 25},
        {3, 3, 0, -25, 25}, {5, 3, 0, -25, 25}, {0, 0, 1, 9, 9},
        {2, 2, 1, 9, 9}
    };
    static const want_t spatial[] = {
        {  6,   4, 1990, 0 },   /* coloc, pmv 0 */
        { -8,  10, 1982, 0 },   /* coloc, pmv median(B0, 0, 0) = 0 */
        { 20,   4, 1980, 0 },   /* pmv (0,4) from above B0, above-right B1 */
        { -4, -20, 1972, 0 },   /* pmv (0,4), above-right in the next CTU */
        { 30,  -2, 1968, 0 },   /* left B1 across the CTU edge, pmv 0 */
        { 30,  -2, 1970, 1 },   /* pmv (0,-2), coloc (40,0) past RX 32 */
    };
    static const want_t alone[] = {
        {  6,   4, 1990, 0 }, { -8,  10, 1982, 0 }, { 20,   4, 1976, 0 },
        { -4, -20, 1976, 0 }, { 30,  -2, 1968, 0 }, {  0,   0, 2000, 1 },
    };
    static const int coverage[][5] = {
        {1, 1, 6, 4, 0}, {3, 0, -8, 10, 0}, {0, 3, 20, 4, 0},
        {3, 3, -4, -20, 0}, {4, 1, 30, -2, 0}, {5, 2, 30, -2, 0},
        {6, 0, 0, 0, 0}, {0, 4, 0, 0, 0}
    };
    int count, k, bad = 0, ref1 = 0;

    flat_pair(96, 64, 0);
    set_table(4);
    set_units(units, (int)(sizeof units / sizeof units[0]));

    count = kme_model_run(2, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_records("predictors: availability, 32x32 in 96x64", 0, spatial, 6,
                  count, 6);

    for (k = 0; k < (int)(sizeof coverage / sizeof coverage[0]); k++) {
        int ux = coverage[k][0];
        int uy = coverage[k][1];

        bad += kme_model_field_out(ux, uy, 0, 0) != coverage[k][2] ||
               kme_model_field_out(ux, uy, 0, 1) != coverage[k][3];
    }
    for (k = 0; k < 24; k++)
        ref1 += kme_model_field_out(k % 6, k / 6, 1, 0) != 0 ||
                kme_model_field_out(k % 6, k / 6, 1, 1) != 0;
    check("field out: 32x32 block in every unit", bad == 0,
          "%d wrong", bad);
    check("field out: one-reference job, ref 1 zero", ref1 == 0,
          "%d nonzero", ref1);

    count = kme_model_run(2, 0, 32, 32, 16, EARLY_ALL, 0, 1, 0);
    check_records("predictors: co-located alone, SPATIAL clear", 0, alone, 6,
                  count, 6);

    /* Predictor states, traced by hand from the rules of the search */
    count = kme_model_run(2, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_states("predictor states: availability and window", states_used,
                 count);
    kme_model_clear_field();
    count = kme_model_run(2, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_states("predictor states: zero field, all repeats", states_zero,
                 count);
}

/* Equal costs go to the earlier predictor of the round. */
static void test_order(void)
{
    static const unit_t tie_units[] = {
        {0, 0, 0, 6, 4}, {2, 0, 0, -10, 0}, {0, 2, 0, 16, 4},
        {2, 2, 0, 4, -6}, {4, 0, 0, 0, -10}, {4, 2, 0, -3, -7}
    };
    static const want_t tie[] = {
        {  6,  4, 1990, 0 },    /* coloc */
        {  6,  4, 1990, 0 },    /* left ties coloc */
        {  0,  0, 1990, 0 },    /* zero ties coloc, pmv (6,4) */
        {  6,  4, 1990, 0 },    /* above ties coloc */
        {  6,  4, 1990, 0 },    /* left ties coloc */
        { -3, -7, 1980, 0 },    /* coloc, pmv (6,4) */
    };
    static const unit_t all_units[] = {
        {0, 0, 0, 0, 8}, {1, 0, 0, -9, 0}, {2, 0, 0, 0, -11},
        {0, 1, 0, 10, -1}, {1, 1, 0, 0, 9}
    };
    static const want_t all[] = {
        {  0,   8, 1992, 0 }, { -9,   0, 1991, 0 }, {  0, -11, 1989, 0 },
        {  0, -11, 1989, 0 },
        { 10,  -1, 1989, 0 },   /* pmv (0,0) */
        { 10,  -1, 1990, 0 },   /* left, above, above-right, coloc all tie */
    };
    static const unit_t pair_units[] = {
        {0, 0, 0, 5, 0}, {1, 0, 0, 2, 6}, {0, 1, 0, 2, -6}
    };
    static const want_t above_first[] = {
        { 5, 0, 120, 0 }, { 2, 6, 60, 0 }
    };
    static const want_t above_wins = { 5, 0, 110, 0 };
    static const want_t aright_wins = { 2, 6, 110, 0 };
    int count, i;

    flat_pair(96, 64, 0);
    set_table(4);
    set_units(tie_units, (int)(sizeof tie_units / sizeof tie_units[0]));
    count = kme_model_run(2, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_records("predictors: zero, left, above before coloc", 0, tie, 6,
                  count, 6);

    flat_pair(64, 64, 0);
    set_units(all_units, (int)(sizeof all_units / sizeof all_units[0]));
    count = kme_model_run(1, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_records("predictors: left first of a four-way tie", 0, all, 6,
                  count, 16);

    /* Block (0,16) sees above (5,0), above-right (2,6), pmv (2,0). The table
     * is not monotonic, so above and above-right can tie at cost 110. */
    for (i = 0; i < 64; i++)
        kme_model_set_cost(i, 1000);
    kme_model_set_cost(0, 100);
    kme_model_set_cost(2, 50);
    kme_model_set_cost(3, 10);
    kme_model_set_cost(5, 20);
    kme_model_set_cost(6, 10);
    set_units(pair_units, (int)(sizeof pair_units / sizeof pair_units[0]));
    count = kme_model_run(1, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_records("predictors: row 0 feeding the pair", 0, above_first, 2,
                  count, 16);
    check_records("predictors: above before above-right, coloc", 4,
                  &above_wins, 1, count, 16);

    kme_model_set_cost(3, 12);
    count = kme_model_run(1, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_records("predictors: above-right before coloc", 4, &aright_wins, 1,
                  count, 16);
}

/* 128x64 in 8x8 blocks with only unit (0,0) set to (5,3). Row 0 carries
 * (5,3) to the right, rows 1 and 2 fall back to zero wherever pmv is (5,3),
 * and block (56,8) keeps (5,3) because its above-right lies in the next CTU. */
static void test_small_blocks(void)
{
    static const unit_t units[] = { {0, 0, 0, 5, 3} };
    static const want_t row0 = { 5, 3, 1992, 0 };
    static const want_t row1[] = {
        {0, 0, 1992, 0}, {0, 0, 1992, 0}, {0, 0, 1992, 0}, {0, 0, 1992, 0},
        {0, 0, 1992, 0}, {0, 0, 1992, 0}, {0, 0, 1992, 0}, {5, 3, 1992, 0}
    };
    static const want_t row2[] = {
        {0, 0, 2000, 0}, {0, 0, 2000, 0}, {0, 0, 2000, 0}, {0, 0, 2000, 0},
        {0, 0, 2000, 0}, {0, 0, 2000, 0}, {5, 3, 1992, 0}, {0, 0, 1992, 0}
    };
    static const int coverage[][4] = {
        {0, 0, 5, 3}, {3, 0, 5, 3}, {0, 1, 0, 0}, {2, 1, 0, 0}, {3, 1, 5, 3},
        {8, 0, 0, 0}
    };
    want_t first_row[8];
    int    count, k, bad = 0;

    for (k = 0; k < 8; k++)
        first_row[k] = row0;
    flat_pair(128, 64, 0);
    set_table(4);
    set_units(units, 1);
    count = kme_model_run(0, 0, 32, 32, 16, EARLY_ALL, 1, 1, 0);
    check_records("8x8: row 0 takes the left predictor", 0, first_row, 8,
                  count, 128);
    check_records("8x8: above-right in the next CTU unused", 8, row1, 8,
                  count, 128);
    check_records("8x8: row 2 medians", 16, row2, 8, count, 128);

    for (k = 0; k < (int)(sizeof coverage / sizeof coverage[0]); k++)
        bad += kme_model_field_out(coverage[k][0], coverage[k][1], 0, 0) !=
               coverage[k][2] ||
               kme_model_field_out(coverage[k][0], coverage[k][1], 0, 1) !=
               coverage[k][3];
    check("field out: 8x8 unit holds its top-left block", bad == 0,
          "%d wrong", bad);
}

/* 72x64 in 64x64 blocks with two references. The second block is partial
 * and covers unit column 4 only. */
static void test_coloc_field(void)
{
    static const unit_t units[] = {
        {0, 0, 0, 0xFFF9, 0x10002}, {0, 0, 1, 3, -32768}, {1, 0, 1, 4, 4},
        {4, 0, 0, -12, 7}, {4, 0, 1, -6, -6}
    };
    static const want_t two[] = {
        {  -7,  2, 1991, 0 },   /* 16-bit components of 0xFFF9, 0x10002 */
        {   0,  0, 2000, 1 },   /* ref 1 coloc (3,-32768) past RY */
        { -12,  7, 1981, 0 },
        {  -6, -6, 1988, 0 },
    };
    static const int coverage[][6] = {
        {0, 0, -7, 2, 0, 0}, {3, 3, -7, 2, 0, 0}, {4, 0, -12, 7, -6, -6},
        {4, 3, -12, 7, -6, -6}, {5, 0, 0, 0, 0, 0}, {0, 4, 0, 0, 0, 0}
    };
    int count, k, bad = 0;

    flat_pair(72, 64, 0);
    set_table(4);
    set_units(units, (int)(sizeof units / sizeof units[0]));
    count = kme_model_run(3, 1, 32, 32, 16, EARLY_ALL, 0, 1, 0);
    check_records("coloc: per reference, 16-bit, edge", 0, two, 4, count, 4);

    for (k = 0; k < (int)(sizeof coverage / sizeof coverage[0]); k++) {
        int ux = coverage[k][0];
        int uy = coverage[k][1];

        bad += kme_model_field_out(ux, uy, 0, 0) != coverage[k][2] ||
               kme_model_field_out(ux, uy, 0, 1) != coverage[k][3] ||
               kme_model_field_out(ux, uy, 1, 0) != coverage[k][4] ||
               kme_model_field_out(ux, uy, 1, 1) != coverage[k][5];
    }
    check("field out: 64x64 partial, two references", bad == 0,
          "%d wrong", bad);

    kme_model_clear_field();
    count = kme_model_run(3, 1, 32, 32, 16, EARLY_ALL, 0, 1, 0);
    check("coloc: cleared field gives zero", count == 4 &&
          kme_model_field_out(4, 0, 0, 0) == 0 &&
          kme_model_field_out(4, 0, 1, 1) == 0, "");
}

/* -----------------------------------------------------------------------------
 * 10-bit layout
 * -----------------------------------------------------------------------------
 */
static void test_ten_bit_layout(void)
{
    char  path[1024];
    FILE *file;
    int   i, status, ok;

    /* containers 0xFFFF, 0x8005, then 0xFC00 everywhere */
    snprintf(path, sizeof path, "%s/masked.raw", folder);
    file = fopen(path, "wb");
    for (i = 0; file != NULL && i < 64 * 64; i++) {
        unsigned value = i == 0 ? 0xFFFFu : i == 1 ? 0x8005u : 0xFC00u;

        fputc((int)(value & 0xFF), file);
        fputc((int)(value >> 8), file);
    }
    if (file != NULL)
        fclose(file);
    status = kme_model_load(KME_PIC_CUR, path, 0, 64, 64, 1);
    kme_model_synth(KME_PIC_REF0, KME_SYN_FLAT, 0, 64, 64, 1);
    check("10-bit: bits 15:10 masked on load",
          status == 0 && kme_model_sample(KME_PIC_CUR, 0, 0) == 1023 &&
          kme_model_sample(KME_PIC_CUR, 1, 0) == 5 &&
          kme_model_sample(KME_PIC_CUR, 2, 0) == 0 &&
          kme_model_direct_sad(0, 0, 0, 16, 0, 0) == 1028,
          "SAD %d", kme_model_direct_sad(0, 0, 0, 16, 0, 0));

    /* 1023 against 0 with one corner sample raised. The clamped reference
     * repeats it over 2x2 samples at (-1,-1) and 6x10 at (-5,-9). */
    kme_model_synth(KME_PIC_CUR, KME_SYN_FLAT, 1023, 64, 64, 1);
    status = kme_model_set_sample(KME_PIC_REF0, 0, 0, 1023);
    check("10-bit: set_sample and clamped corner",
          status == 0 && kme_model_sample(KME_PIC_REF0, 0, 0) == 1023 &&
          kme_model_sample(KME_PIC_CUR, 63, 63) == 1023 &&
          kme_model_direct_sad(0, 0, 0, 16, 0, 0) == 255 * 1023 &&
          kme_model_direct_sad(0, 0, 0, 16, -1, -1) == 252 * 1023 &&
          kme_model_direct_sad(0, 0, 0, 16, -5, -9) == 196 * 1023,
          "SAD %d and %d", kme_model_direct_sad(0, 0, 0, 16, 0, 0),
          kme_model_direct_sad(0, 0, 0, 16, -1, -1));

    kme_model_synth(KME_PIC_REF1, KME_SYN_FLAT, 0, 64, 64, 0);
    ok = kme_model_set_sample(KME_PIC_REF0, 0, 0, 1024) == -1 &&
         kme_model_set_sample(KME_PIC_REF0, 0, 0, -1) == -1 &&
         kme_model_set_sample(KME_PIC_REF0, 64, 0, 1) == -1 &&
         kme_model_set_sample(KME_PIC_REF1, 0, 0, 256) == -1 &&
         kme_model_set_sample(KME_PIC_REF1, 0, 63, 255) == 0 &&
         kme_model_sample(KME_PIC_REF1, 0, 63) == 255 &&
         kme_model_sample(KME_PIC_REF0, 0, 0) == 1023;
    check("set_sample refuses values past the bit depth", ok, "");
}

/* -----------------------------------------------------------------------------
 * Random predictor rounds
 * -----------------------------------------------------------------------------
 */

/* A second evaluation of the predictor round on flat pictures. A neighbor is
 * available here when its record came earlier, and no predictor is dropped
 * as a repeat, since a repeated point cannot cost strictly less. */
static void test_random_rounds(void)
{
    int  trials = 60;
    int  trial;
    long records = 0, bad = 0, edges = 0, ties = 0;

    for (trial = 0; trial < trials; trial++) {
        int   width = 8 * test_range(8, 40);
        int   height = test_range(64, 200);
        int   size = 8 << test_range(0, 3);
        int   two_ref = (int)(test_random() & 1u);
        int   spatial = (int)(test_random() % 4u != 0);
        int   coloc = (int)(test_random() % 4u != 0);
        int   rx = test_range(8, 64);
        int   ry = test_range(8, 32);
        int   columns = (width + size - 1) / size;
        int   rows = (height + size - 1) / size;
        int   units_x = (width + 15) / 16;
        int   units_y = (height + 15) / 16;
        int  *field = malloc(sizeof(int) * 4 * (size_t)units_x * units_y);
        int  *seen = calloc((size_t)2 * columns * rows, sizeof(int));
        int  *mv = calloc((size_t)4 * columns * rows, sizeof(int));
        int  *bx, *by, *ref;
        int   table[64];
        int   count, expected, i, k;

        for (i = 0; i < 64; i++) {
            table[i] = test_range(0, 7);
            kme_model_set_cost(i, table[i]);
        }
        kme_model_clear_field();
        for (i = 0; i < 4 * units_x * units_y; i++) {
            int value = test_range(-12, 12);

            if (test_random() % 8u == 0)
                value = test_range(-32768, 32767);
            else if (test_random() % 8u == 0)
                value = 0;
            field[i] = value;
        }
        for (i = 0; i < units_x * units_y; i++)
            for (k = 0; k < 2; k++)
                kme_model_set_field(i % units_x, i / units_x, k,
                                    field[4 * i + 2 * k],
                                    field[4 * i + 2 * k + 1]);
        flat_pair(width, height, (int)(test_random() & 1u));

        count = kme_model_run(size, two_ref, rx, ry, 16, EARLY_ALL, spatial,
                              coloc, trial);
        expected = expected_order(width, height, size, two_ref, NULL, NULL,
                                  NULL);
        bx = malloc(sizeof(int) * (size_t)expected);
        by = malloc(sizeof(int) * (size_t)expected);
        ref = malloc(sizeof(int) * (size_t)expected);
        expected_order(width, height, size, two_ref, bx, by, ref);
        bad += count != expected;

        for (i = 0; i < count && i < expected; i++) {
            int    column = bx[i] / size;
            int    row = by[i] / size;
            int    cand[5][2] = { {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0} };
            int    use[5] = { 1, 0, 0, 0, 0 };
            int    pmvx, pmvy, best = -1, best_cost = 0, edge = 0, at;
            beat_t b;

            for (k = 1; k <= 3 && spatial; k++) {
                int c = column + (k == 1 ? -1 : k == 2 ? 0 : 1);
                int r = row + (k == 1 ? 0 : -1);

                if (c < 0 || r < 0 || c >= columns || r >= rows)
                    continue;
                at = (ref[i] * rows + r) * columns + c;
                if (seen[at]) {
                    use[k] = 1;
                    cand[k][0] = mv[2 * at];
                    cand[k][1] = mv[2 * at + 1];
                }
            }
            pmvx = median(cand[1][0], cand[2][0], cand[3][0]);
            pmvy = median(cand[1][1], cand[2][1], cand[3][1]);
            if (coloc) {
                at = (by[i] / 16) * units_x + bx[i] / 16;
                use[4] = 1;
                cand[4][0] = (int16_t)field[4 * at + 2 * ref[i]];
                cand[4][1] = (int16_t)field[4 * at + 2 * ref[i] + 1];
            }

            for (k = 0; k < 5; k++) {
                int cost;

                if (!use[k])
                    continue;
                if (abs(cand[k][0]) > rx || abs(cand[k][1]) > ry) {
                    edge = 1;
                    continue;
                }
                cost = table[clip(abs(cand[k][0] - pmvx), 0, 63)] +
                       table[clip(abs(cand[k][1] - pmvy), 0, 63)];
                ties += best >= 0 && cost == best_cost &&
                        (cand[k][0] != cand[best][0] ||
                         cand[k][1] != cand[best][1]);
                if (best < 0 || cost < best_cost) {
                    best = k;
                    best_cost = cost;
                }
            }

            decode(i, &b);
            records++;
            edges += edge;
            bad += b.bx != bx[i] || b.by != by[i] || b.ref != ref[i] ||
                   b.mvx != cand[best][0] || b.mvy != cand[best][1] ||
                   b.cost != best_cost || b.sad != 0 || b.edge != edge ||
                   !b.cap || !b.early;

            at = (ref[i] * rows + row) * columns + column;
            seen[at] = 1;
            mv[2 * at] = cand[best][0];
            mv[2 * at + 1] = cand[best][1];
        }

        free(bx);
        free(by);
        free(ref);
        free(field);
        free(seen);
        free(mv);
    }
    kme_model_clear_field();
    check("random predictor rounds, second evaluation", bad == 0,
          "%ld records, %ld with edge, %ld ties, %ld bad", records, edges,
          ties, bad);
}

/* -----------------------------------------------------------------------------
 * Random jobs
 * -----------------------------------------------------------------------------
 */
static void test_random_jobs(void)
{
    int    trials = 40;
    int    trial;
    long   records = 0, sad_bad = 0, cost_bad = 0, window_bad = 0;
    long   diamond_bad = 0, early_bad = 0, order_bad = 0, quality_bad = 0;
    long   repeat_bad = 0, cap_bad = 0, converged = 0, field_bad = 0;
    long   trace_bad = 0, point_bad = 0, points = 0, pmv_bad = 0;
    double worst_gap = 0.0;

    for (trial = 0; trial < trials; trial++) {
        int       width = 8 * test_range(8, 40);
        int       height = test_range(64, 260);
        int       ten_bit = (int)(test_random() & 1u);
        int       size = 8 << test_range(0, 3);
        int       two_ref = (int)(test_random() & 1u);
        int       rx = test_range(8, 64);
        int       ry = test_range(8, 32);
        int       cap = test_range(1, 32);
        int       spatial = (int)(test_random() & 1u);
        int       coloc = (int)(test_random() & 1u);
        int       units_x = (width + 15) / 16;
        int       units_y = (height + 15) / 16;
        int       early = 0;
        uint16_t *cur = smooth_noise(width, height, ten_bit);
        uint16_t *ref0 = shifted(cur, width, height, test_range(-12, 12),
                                 test_range(-12, 12));
        uint16_t *ref1 = smooth_noise(width, height, ten_bit);
        int      *bx, *by, *ref, *pmvx, *pmvy;
        int      *field_set;
        beat_t   *beats;
        int       count, expected, i, k;
        double    mean = 0.0, exhaustive;

        for (i = 0; i < width * height; i += test_range(1, 5))
            ref0[i] = (uint16_t)(ref0[i] ^ (test_random() & 7u));
        if (test_random() & 1u)
            early = size * size * test_range(1, 20) * (ten_bit ? 4 : 1);
        set_table(test_range(0, 3));
        kme_model_clear_field();
        field_set = malloc(sizeof(int) * 4 * (size_t)(units_x * units_y));
        for (i = 0; i < units_x * units_y; i++)
            for (k = 0; k < 2; k++) {
                int *entry = &field_set[4 * i + 2 * k];

                entry[0] = test_range(-16, 16);
                entry[1] = test_range(-16, 16);
                kme_model_set_field(i % units_x, i / units_x, k, entry[0],
                                    entry[1]);
            }
        put_picture(KME_PIC_CUR, cur, width, height, ten_bit);
        put_picture(KME_PIC_REF0, ref0, width, height, ten_bit);
        put_picture(KME_PIC_REF1, ref1, width, height, ten_bit);

        count = kme_model_run(size, two_ref, rx, ry, cap, early, spatial,
                              coloc, trial);
        expected = expected_order(width, height, size, two_ref, NULL, NULL,
                                  NULL);
        bx = malloc(sizeof(int) * (size_t)(expected + 1));
        by = malloc(sizeof(int) * (size_t)(expected + 1));
        ref = malloc(sizeof(int) * (size_t)(expected + 1));
        pmvx = malloc(sizeof(int) * (size_t)(count + 1));
        pmvy = malloc(sizeof(int) * (size_t)(count + 1));
        expected_order(width, height, size, two_ref, bx, by, ref);
        beats = decode_all(count);
        predicted(beats, count, width, height, size, spatial, pmvx, pmvy);
        order_bad += count != expected;

        for (i = 0; i < count && i < expected; i++) {
            const beat_t *b = &beats[i];

            records++;
            mean += b->cost;
            order_bad += b->bx != bx[i] || b->by != by[i] || b->ref != ref[i];
            sad_bad += b->sad != kme_model_direct_sad(b->ref, b->bx, b->by,
                                                      size, b->mvx, b->mvy);
            cost_bad += b->cost != kme_model_direct_cost(b->ref, b->bx, b->by,
                                                         size, b->mvx, b->mvy,
                                                         pmvx[i], pmvy[i]);
            window_bad += abs(b->mvx) > rx || abs(b->mvy) > ry;
            if (early != 0)
                early_bad += b->early != (b->cost < early) ||
                             (b->early && !b->cap);
            else
                early_bad += b->early;

            if (!b->cap && !b->edge) {
                static const int step[4][2] = { {0,-1}, {-1,0}, {1,0}, {0,1} };

                converged++;
                for (k = 0; k < 4; k++) {
                    int px = b->mvx + step[k][0];
                    int py = b->mvy + step[k][1];

                    if (abs(px) > rx || abs(py) > ry)
                        continue;
                    diamond_bad += kme_model_direct_cost(b->ref, b->bx, b->by,
                                                         size, px, py, pmvx[i],
                                                         pmvy[i]) < b->cost;
                }
            }
        }

        /* trace and exhaustive point of each record */
        for (i = 0; i < count; i++) {
            const beat_t *b = &beats[i];
            const int    *entry = &field_set[4 * ((b->by >> 4) * units_x +
                                                  (b->bx >> 4)) + 2 * b->ref];
            int winner, round_cost, tpmvx, tpmvy, coloc_x, coloc_y;
            int mvx, mvy, best;

            trace_bad += kme_model_trace(i, &winner, &round_cost, &tpmvx,
                                         &tpmvy, &coloc_x, &coloc_y) != 0 ||
                         winner < KME_WIN_ZERO || winner > KME_WIN_COLOC ||
                         (!spatial && winner >= KME_WIN_LEFT &&
                          winner <= KME_WIN_ARIGHT) ||
                         (!coloc && winner == KME_WIN_COLOC) ||
                         round_cost < b->cost || tpmvx != pmvx[i] ||
                         tpmvy != pmvy[i] ||
                         coloc_x != (coloc ? entry[0] : 0) ||
                         coloc_y != (coloc ? entry[1] : 0);
            pmv_bad += b->pmvx != pmvx[i] || b->pmvy != pmvy[i];
            if (i % 16 != 0)
                continue;
            points++;
            point_bad += kme_model_exhaustive_point(i, &mvx, &mvy, &best) != 0 ||
                         abs(mvx) > rx || abs(mvy) > ry || best > b->cost ||
                         best != kme_model_direct_cost(b->ref, b->bx, b->by,
                                                       size, mvx, mvy, pmvx[i],
                                                       pmvy[i]) ||
                         (best == b->cost && (mvx != b->mvx || mvy != b->mvy));
        }
        trace_bad += kme_model_trace(count, &i, &i, &i, &i, &i, &i) != -1;
        free(field_set);

        /* output field from the record of the block holding sample (16u, 16v) */
        {
            int  columns = (width + size - 1) / size;
            int  rows = (height + size - 1) / size;
            int *source = malloc(sizeof(int) * 2 * (size_t)columns * rows);

            for (i = 0; i < 2 * columns * rows; i++)
                source[i] = -1;
            for (i = 0; i < count; i++)
                source[(beats[i].ref * rows + beats[i].by / size) * columns +
                       beats[i].bx / size] = i;
            for (i = 0; i < 2 * units_x * units_y; i++) {
                int u = i % units_x;
                int v = i / units_x % units_y;
                int r = i / (units_x * units_y);
                int at = source[(r * rows + 16 * v / size) * columns +
                                16 * u / size];
                int want_x = at < 0 ? 0 : beats[at].mvx;
                int want_y = at < 0 ? 0 : beats[at].mvy;

                field_bad += (r > two_ref ? at >= 0 : at < 0) ||
                             kme_model_field_out(u, v, r, 0) != want_x ||
                             kme_model_field_out(u, v, r, 1) != want_y;
            }
            field_bad += kme_model_field_out(units_x, 0, 0, 0) != 0 ||
                         kme_model_field_out(0, units_y, 0, 1) != 0;
            free(source);
        }

        mean = count > 0 ? mean / count : 0.0;
        exhaustive = kme_model_exhaustive_mean_cost();
        quality_bad += !(exhaustive >= 0.0 && exhaustive <= mean);
        if (mean > 0.0 && (mean - exhaustive) / mean > worst_gap)
            worst_gap = (mean - exhaustive) / mean;

        /* same job again, and the same job with CAP 32 */
        {
            int again = kme_model_run(size, two_ref, rx, ry, cap, early,
                                      spatial, coloc, trial);

            repeat_bad += again != count;
            for (i = 0; i < count && again == count; i++) {
                beat_t b;

                decode(i, &b);
                repeat_bad += memcmp(&b, &beats[i], sizeof b) != 0;
            }
        }
        if (!spatial && early == 0) {
            int full = kme_model_run(size, two_ref, rx, ry, 32, 0, 0, coloc,
                                     trial);

            for (i = 0; i < count && full == count; i++) {
                beat_t b;

                decode(i, &b);
                if (!beats[i].cap)
                    cap_bad += b.mvx != beats[i].mvx || b.mvy != beats[i].mvy ||
                               b.cost != beats[i].cost || b.cap;
            }
            cap_bad += full != count;
        }

        free(beats);
        free(bx);
        free(by);
        free(ref);
        free(pmvx);
        free(pmvy);
        free(cur);
        free(ref0);
        free(ref1);
    }

    check("random jobs: record order", order_bad == 0, "%ld records, %ld bad",
          records, order_bad);
    check("random jobs: direct SAD equals record SAD", sad_bad == 0,
          "%ld bad", sad_bad);
    check("random jobs: direct cost with own pmv", cost_bad == 0, "%ld bad",
          cost_bad);
    check("random jobs: vector inside the window", window_bad == 0, "%ld bad",
          window_bad);
    check("random jobs: small-diamond minimum", diamond_bad == 0,
          "%ld converged records, %ld better neighbors", converged,
          diamond_bad);
    check("random jobs: early flag iff cost below EARLY", early_bad == 0,
          "%ld bad", early_bad);
    check("random jobs: exhaustive mean <= search mean", quality_bad == 0,
          "worst gap %.1f%%", 100.0 * worst_gap);
    check("random jobs: repeat run identical", repeat_bad == 0, "%ld bad",
          repeat_bad);
    check("random jobs: output field from records", field_bad == 0,
          "%ld bad", field_bad);
    check("random jobs: uncapped results hold at CAP 32", cap_bad == 0,
          "%ld bad", cap_bad);
    check("random jobs: trace of winner, pmv and co-located", trace_bad == 0,
          "%ld bad", trace_bad);
    check("random jobs: record pmv from the preceding records", pmv_bad == 0,
          "%ld bad", pmv_bad);
    check("random jobs: exhaustive point at or below the search",
          point_bad == 0, "%ld points, %ld bad", points, point_bad);
}

static void test_speed(void)
{
    clock_t start;
    double  seconds;
    int     count;

    kme_model_synth(KME_PIC_CUR, KME_SYN_NOISE, 1, 1280, 720, 0);
    kme_model_synth(KME_PIC_REF0, KME_SYN_NOISE, 2, 1280, 720, 0);
    set_table(2);
    start = clock();
    count = kme_model_run(1, 0, 64, 32, 16, 0, 0, 0, 0);
    seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
    check("1280x720 job under 20 s", count == 3600 && seconds < 20.0,
          "%.3f s, %d records", seconds, count);
}

int main(int argc, char **argv)
{
    if (argc != 2) {
        fprintf(stderr, "usage: test_model build-folder\n");
        return 2;
    }
    folder = argv[1];

    test_pictures();
    test_flat();
    test_shift();
    test_traced();
    test_partial();
    test_ten_bit();
    test_fields();
    test_availability();
    test_order();
    test_small_blocks();
    test_coloc_field();
    test_ten_bit_layout();
    test_random_rounds();
    test_random_jobs();
    test_speed();

    printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 && passed > 0 ? 0 : 1;
}
