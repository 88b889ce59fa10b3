/* =============================================================================
 * kme_la_model.h : lookahead engine reference model interface
 * =============================================================================
 */
#ifndef KME_LA_MODEL_H
#define KME_LA_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define KME_LA_MODEL_TABLE_N   64
#define KME_LA_MODEL_REF_N     2

/* Picture slots of the flat interface */
#define KME_LA_MODEL_CUR         0
#define KME_LA_MODEL_REF0        1
#define KME_LA_MODEL_REF1        2

/* Search flags of an entry */
#define KME_LA_MODEL_FLAG_CAP    1
#define KME_LA_MODEL_FLAG_EDGE   2
#define KME_LA_MODEL_FLAG_EARLY  4

/* Intra mode and best choice codes */
#define KME_LA_MODEL_DC          0
#define KME_LA_MODEL_HORIZONTAL  1
#define KME_LA_MODEL_VERTICAL    2
#define KME_LA_MODEL_PLANAR      3

#define KME_LA_MODEL_BEST_REF0   0
#define KME_LA_MODEL_BEST_REF1   1
#define KME_LA_MODEL_BEST_INTRA  2

/* Cost field of a reference that the job does not have */
#define KME_LA_MODEL_ABSENT      0xFFFFF

/* Job parameters as captured at submit. Sizes are full resolution, the
 * window is in lowres samples. */
typedef struct {
    int      width;
    int      height;
    int      ten_bit;
    int      refs;
    int      rx;
    int      ry;
    int      cap;
    int      early;
    int      spatial;
    int      tag;
    unsigned table[KME_LA_MODEL_TABLE_N];
} kme_la_job_t;

/* One cost-map entry, unpacked */
typedef struct {
    int cost[KME_LA_MODEL_REF_N];
    int flags[KME_LA_MODEL_REF_N];
    int mvx[KME_LA_MODEL_REF_N];
    int mvy[KME_LA_MODEL_REF_N];
    int intra_cost;
    int intra_mode;
    int best;
    int best_cost;
} kme_la_entry_t;

typedef struct {
    int                tag;
    int                refs;
    int                blocks;
    int                intra_blocks;
    unsigned long long intra_sum;
    unsigned long long ref_sum[KME_LA_MODEL_REF_N];
    unsigned long long best_sum;
} kme_la_summary_t;

/* Outputs of one job. The lowres picture is low_width by low_height samples
 * in raster order, and the entries are columns by rows blocks in raster
 * order of blocks. */
typedef struct {
    int               ten_bit;
    int               low_width;
    int               low_height;
    int               columns;
    int               rows;
    uint16_t         *lowres;
    kme_la_entry_t   *entries;
    kme_la_summary_t  summary;
} kme_la_result_t;

/* 0 when the parameters pass the submit check's rules on size, references,
 * window, cap and tag, -1 otherwise. */
int kme_la_model_check(const kme_la_job_t *job);

/* Run one job. cur is the full-resolution picture, width by height samples
 * in raster order. ref0 and ref1 are lowres pictures of the job's lowres
 * size, and only those the job has are read. Samples are masked to the bit
 * depth. The search runs in the integer engine's model, whose picture slots
 * and cost table it overwrites. Returns 0, or -1 on a failed check or a
 * failed allocation, with the result cleared. */
int kme_la_model_run(const kme_la_job_t *job, const uint16_t *cur,
                     const uint16_t *ref0, const uint16_t *ref1,
                     kme_la_result_t *result);

/* Free the outputs of a run and clear the result. */
void kme_la_model_free(kme_la_result_t *result);

/* SAD of one intra mode (KME_LA_MODEL_DC to KME_LA_MODEL_PLANAR) of the
 * block at lowres (bx, by) of a run's lowres picture, or -1. */
int kme_la_model_intra_sad(const kme_la_result_t *result, int bx, int by,
                           int mode);

/* Memory images: the 16 bytes of an entry and the 32 bytes of a summary,
 * byte 0 first. */
void kme_la_model_entry_bytes(const kme_la_entry_t *entry,
                              unsigned char bytes[16]);
void kme_la_model_summary_bytes(const kme_la_summary_t *summary,
                                unsigned char bytes[32]);

/* -----------------------------------------------------------------------------
 * Flat interface for DPI
 * -----------------------------------------------------------------------------
 * The testbench fills three pictures sample by sample, runs a job on them and
 * reads the expected memory words. Words are 32 bits, word 0 at the lowest
 * address. Functions that return a word give 0 when there is no such word.
 */

/* Size a picture and fill it with zero. The current picture is full
 * resolution, the references are lowres. Returns 0, or -1 on failure. */
int kme_la_model_picture(int slot, int width, int height);

/* One sample of a sized picture. Returns 0, or -1 on failure. */
int kme_la_model_set_sample(int slot, int x, int y, int value);

/* Cost table entry T[index], low 16 bits kept, copied by each job. */
void kme_la_model_set_cost(int index, int value);

/* Run a job on the pictures. Returns the number of map entries, or -1 when
 * the parameters fail the check or a picture has the wrong size. */
int kme_la_model_job(int width, int height, int ten_bit, int refs, int rx,
                     int ry, int cap, int early, int spatial, int tag);

/* Lowres sample of the last job, or -1. */
int kme_la_model_lowres(int x, int y);

/* Word 0 to 3 of an entry and word 0 to 7 of the summary of the last job. */
int kme_la_model_entry_word(int column, int row, int word);
int kme_la_model_summary_word(int word);

/* SAD of one intra mode of a block of the last job, or -1. */
int kme_la_model_last_intra_sad(int bx, int by, int mode);

#ifdef __cplusplus
}
#endif

#endif
