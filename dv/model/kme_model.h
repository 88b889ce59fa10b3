/* =============================================================================
 * kme_model.h : reference model interface, called over DPI
 * =============================================================================
 */
#ifndef KME_MODEL_H
#define KME_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Picture slots */
#define KME_PIC_CUR  0
#define KME_PIC_REF0 1
#define KME_PIC_REF1 2

/* Predictor that won the predictor round, as kme_model_trace gives it */
#define KME_WIN_ZERO   0
#define KME_WIN_LEFT   1
#define KME_WIN_ABOVE  2
#define KME_WIN_ARIGHT 3
#define KME_WIN_COLOC  4

/* Synthetic picture kinds */
#define KME_SYN_FLAT     0 /* every sample equals seed */
#define KME_SYN_NOISE    1 /* uniform random samples from seed */
#define KME_SYN_GRADIENT 2 /* smooth ramp, shifted by seed samples */

/* Load frame 'frame' of a raw plane file: 8-bit samples are bytes, 10-bit
 * samples are little-endian 16-bit words. Returns 0, or -1 on failure. */
int kme_model_load(int slot, const char *path, int frame, int width,
                   int height, int ten_bit);

/* Make a synthetic picture in a slot. Returns 0, or -1 on failure. */
int kme_model_synth(int slot, int kind, int seed, int width, int height,
                    int ten_bit);

/* Sample (x, y) of a loaded picture, for filling the memory model. */
int kme_model_sample(int slot, int x, int y);

/* Overwrite one sample of a loaded picture, for corner cases. The value must
 * fit the picture's bit depth. Returns 0, or -1 on failure. */
int kme_model_set_sample(int slot, int x, int y, int value);

/* Cost table entry T[index], index 0 to 63. */
void kme_model_set_cost(int index, int value);

/* Input vector field for the co-located predictor, one entry per 16x16
 * unit and reference. Components keep their low 16 bits as a signed value,
 * so raw field halfwords can be passed. The field holds until changed. */
void kme_model_clear_field(void);
void kme_model_set_field(int ux, int uy, int ref, int vx, int vy);

/* Run the job on the loaded pictures. Returns the number of records, or -1
 * when a picture is missing or a parameter is out of range. With coloc set
 * the input field supplies the co-located predictor. The block size can be
 * given as its code (0 to 3) or in samples (8 to 64), here and in the direct
 * computations. */
int kme_model_run(int block, int two_ref, int rx, int ry, int cap, int early,
                  int spatial, int coloc, int tag);

/* Output field entry of unit (ux, uy) after the last run, component 0 for x
 * and 1 for y. Units outside the picture, and a failed run, give 0. */
int kme_model_field_out(int ux, int uy, int ref, int comp);

/* Search trace of record 'index' of the last run: the predictor that won the
 * predictor round (KME_WIN_*), the best cost after that round, the predicted
 * vector, and the co-located vector used, which is (0, 0) when COLOC is
 * clear. Returns 0, or -1 when there is no such record. */
int kme_model_trace(int index, int *winner, int *round_cost, int *pmvx,
                    int *pmvy, int *coloc_x, int *coloc_y);

/* Expected stream beat of record 'index', bits 31:0 in w0 up to 127:96 in w3. */
void kme_model_record(int index, int *w0, int *w1, int *w2, int *w3);

/* Predictor round of record 'index' as the model saw it. Bits 1:0, 3:2,
 * 5:4 and 7:6 give left, above, above-right and co-located as 0 evaluated,
 * 1 unavailable, 2 outside the window or 3 left out as zero or a repeat.
 * Bits 9:8 count the available spatial neighbors behind pmv. Returns -1
 * when there is no such record. */
int kme_model_predictors(int index);

/* Direct computations at one point, independent of the search. */
int kme_model_direct_sad(int ref, int bx, int by, int size, int px, int py);
int kme_model_direct_cost(int ref, int bx, int by, int size, int px, int py,
                          int pmvx, int pmvy);

/* Mean best cost of an exhaustive search over the same window, for the
 * quality comparison. Uses the job parameters, cost table and predicted
 * vectors of the last run, and -1.0 when there is none. */
double kme_model_exhaustive_mean_cost(void);

/* Best point of an exhaustive search for record 'index' of the last run,
 * with the record's predicted vector. On equal cost the search's own vector
 * is kept. Returns 0, or -1 when there is no such record. */
int kme_model_exhaustive_point(int index, int *mvx, int *mvy, int *cost);

#ifdef __cplusplus
}
#endif

#endif
