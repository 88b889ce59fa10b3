/* =============================================================================
 * kme_frac_model.h : fractional refinement model interface, called over DPI
 * =============================================================================
 */
#ifndef KME_FRAC_MODEL_H
#define KME_FRAC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Picture slots */
#define KME_FRAC_PIC_CUR  0
#define KME_FRAC_PIC_REF0 1
#define KME_FRAC_PIC_REF1 2

/* Synthetic picture kinds */
#define KME_FRAC_SYN_FLAT     0 /* every sample equals seed */
#define KME_FRAC_SYN_NOISE    1 /* uniform random samples from seed */
#define KME_FRAC_SYN_GRADIENT 2 /* smooth ramp, shifted by seed samples */

/* Results of kme_frac_model_input */
#define KME_FRAC_IN_CLOSED   -1
#define KME_FRAC_IN_KEPT      0
#define KME_FRAC_IN_DROPPED   1
#define KME_FRAC_IN_FAILED    2
#define KME_FRAC_IN_FLUSHED   3
#define KME_FRAC_IN_DONE      4

/* Trailer status, and the model's own choice in kme_frac_model_finish */
#define KME_FRAC_ST_MODEL    -1
#define KME_FRAC_ST_DONE      0
#define KME_FRAC_ST_ERROR     1
#define KME_FRAC_ST_ABORTED   2
#define KME_FRAC_ST_FLUSHED   3

/* Input check codes */
#define KME_FRAC_CODE_NONE    0
#define KME_FRAC_CODE_FORMAT  1
#define KME_FRAC_CODE_EXTRA   2
#define KME_FRAC_CODE_BLOCK   3
#define KME_FRAC_CODE_POS     4
#define KME_FRAC_CODE_REF     5
#define KME_FRAC_CODE_VECTOR  6
#define KME_FRAC_CODE_PMV     7
#define KME_FRAC_CODE_EARLY   8
#define KME_FRAC_CODE_COUNT   9
#define KME_FRAC_CODE_ERROR   10
#define KME_FRAC_CODE_ABORTED 11

/* Flags of kme_frac_model_make_record, the input record's bits 7:5 */
#define KME_FRAC_FLAG_CAP   1
#define KME_FRAC_FLAG_EDGE  2
#define KME_FRAC_FLAG_EARLY 4

/* -----------------------------------------------------------------------------
 * Pictures and cost table
 * -----------------------------------------------------------------------------
 */

/* Load frame 'frame' of a raw plane file: 8-bit samples are bytes, 10-bit
 * samples are little-endian 16-bit words whose bits 15:10 are ignored.
 * Returns 0, or -1 on failure. */
int kme_frac_model_load(int slot, const char *path, int frame, int width,
                        int height, int ten_bit);

/* Make a synthetic picture in a slot. Returns 0, or -1 on failure. */
int kme_frac_model_synth(int slot, int kind, int seed, int width, int height,
                         int ten_bit);

/* Sample (x, y) of a loaded picture, or -1 outside it. */
int kme_frac_model_sample(int slot, int x, int y);

/* Overwrite one sample. The value must fit the picture's bit depth.
 * Returns 0, or -1 on failure. */
int kme_frac_model_set_sample(int slot, int x, int y, int value);

/* Cost table entry Tq[index], index 0 to 63, low 16 bits kept. A job takes
 * a copy of the table when it starts. */
void kme_frac_model_set_cost(int index, int value);

/* -----------------------------------------------------------------------------
 * Jobs
 * -----------------------------------------------------------------------------
 */

/* Start a job on the loaded pictures, whose size is the current picture's.
 * The block is given as its code (0 to 3) or in samples. Returns -1 when a
 * picture is missing or differs in size or depth, or when a parameter fails
 * the submit check, and 0 otherwise. Clears the outputs of the last job. */
int kme_frac_model_job(int block, int two_ref, int ten_bit, int rx, int ry,
                       int in_tag, int out_tag);

/* One input beat that the job takes, bits 31:0 in w0 up to 127:96 in w3.
 * Returns one of KME_FRAC_IN_*. */
int kme_frac_model_input(int w0, int w1, int w2, int w3, int tlast);

/* End the job and compute its output beats. KME_FRAC_ST_MODEL ends it as
 * its input decided, and fails while the input is still open. ERROR and
 * ABORTED force that status, for a read error or an abort that the testbench
 * injected. The records cover every block whose records were all taken, and
 * the trailer COUNT is their number. For every status other than done the
 * design sends a prefix of these records. Returns the number of output
 * beats, trailer included, or -1. */
int kme_frac_model_finish(int status);

/* Output beat 'index' of the finished job. */
void kme_frac_model_output(int index, int *w0, int *w1, int *w2, int *w3,
                           int *tlast);

/* Input check code of the job (0 if none), the number of beats with the
 * job's tag taken before the failing one, and the dropped beat count. */
int kme_frac_model_error_code(void);
int kme_frac_model_error_index(void);
int kme_frac_model_dropped(void);

/* -----------------------------------------------------------------------------
 * Direct computations, independent of the candidate search
 * -----------------------------------------------------------------------------
 */

/* Intermediate prediction P of picture position (x, y) for quarter vector
 * (qx, qy) in reference 'ref' (0 or 1). */
int kme_frac_model_pred_int(int ref, int x, int y, int qx, int qy);

/* Uni and bi prediction samples of picture position (x, y). */
int kme_frac_model_pred_uni(int ref, int x, int y, int qx, int qy);
int kme_frac_model_pred_bi(int x, int y, int q0x, int q0y, int q1x,
                           int q1y);

/* SATD of the block at one candidate, or a pair for bi-prediction. */
int kme_frac_model_direct_satd(int ref, int bx, int by, int size, int qx,
                               int qy);
int kme_frac_model_direct_bi_satd(int bx, int by, int size, int q0x, int q0y,
                                  int q1x, int q1y);

/* Vector cost of q with the table as set now. */
int kme_frac_model_vcost(int qx, int qy, int pmvx, int pmvy);

/* 1 when the window rule skips candidate q of the block. */
int kme_frac_model_skipped(int bx, int by, int size, int rx, int ry, int qx,
                           int qy);

/* Best cost over the 49 points q = 4v + (ex, ey), ex and ey in -3 to 3, in
 * the order ey then ex, with the window rule and RX, RY of the last job and
 * the table as set now. The earlier point wins on equal cost. Writes the
 * point and returns its cost, or -1 when there is no job. */
int kme_frac_model_exhaustive(int ref, int bx, int by, int size, int vx,
                              int vy, int pmvx, int pmvy, int *qx, int *qy);

/* -----------------------------------------------------------------------------
 * Input stream beats
 * -----------------------------------------------------------------------------
 */

/* Integer engine record beat. Flags are KME_FRAC_FLAG_*. Fields keep
 * their low bits, so out-of-range values can be written. */
void kme_frac_model_make_record(int tag, int block, int bx, int by, int ref,
                                int mvx, int mvy, int pmvx, int pmvy,
                                int flags, int *w0, int *w1, int *w2,
                                int *w3);

/* Integer engine trailer beat. */
void kme_frac_model_make_trailer(int tag, int status, int count, int *w0,
                                 int *w1, int *w2, int *w3);

/* Number of integer engine records of a picture, or -1. */
int kme_frac_model_expected_records(int width, int height, int block,
                                    int two_ref);

#ifdef __cplusplus
}
#endif

#endif
