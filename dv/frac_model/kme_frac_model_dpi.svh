// =============================================================================
// kme_frac_model_dpi.svh : DPI imports of the fractional refinement model
// =============================================================================
`ifndef KME_FRAC_MODEL_DPI_SVH
`define KME_FRAC_MODEL_DPI_SVH

// Picture slots and synthetic kinds
localparam int KME_FRAC_PIC_CUR      = 0;
localparam int KME_FRAC_PIC_REF0     = 1;
localparam int KME_FRAC_PIC_REF1     = 2;
localparam int KME_FRAC_SYN_FLAT     = 0;
localparam int KME_FRAC_SYN_NOISE    = 1;
localparam int KME_FRAC_SYN_GRADIENT = 2;

// Results of kme_frac_model_input
localparam int KME_FRAC_IN_CLOSED    = -1;
localparam int KME_FRAC_IN_KEPT      = 0;
localparam int KME_FRAC_IN_DROPPED   = 1;
localparam int KME_FRAC_IN_FAILED    = 2;
localparam int KME_FRAC_IN_FLUSHED   = 3;
localparam int KME_FRAC_IN_DONE      = 4;

// Status given to kme_frac_model_finish
localparam int KME_FRAC_ST_MODEL     = -1;
localparam int KME_FRAC_ST_DONE      = 0;
localparam int KME_FRAC_ST_ERROR     = 1;
localparam int KME_FRAC_ST_ABORTED   = 2;
localparam int KME_FRAC_ST_FLUSHED   = 3;

// Record flags for kme_frac_model_make_record
localparam int KME_FRAC_FLAG_CAP     = 1;
localparam int KME_FRAC_FLAG_EDGE    = 2;
localparam int KME_FRAC_FLAG_EARLY   = 4;

// Pictures and cost table
import "DPI-C" function int  kme_frac_model_load(input int slot, input string path,
                                                 input int frame, input int width,
                                                 input int height, input int ten_bit);
import "DPI-C" function int  kme_frac_model_synth(input int slot, input int kind,
                                                  input int seed, input int width,
                                                  input int height, input int ten_bit);
import "DPI-C" function int  kme_frac_model_sample(input int slot, input int x,
                                                   input int y);
import "DPI-C" function int  kme_frac_model_set_sample(input int slot, input int x,
                                                       input int y, input int value);
import "DPI-C" function void kme_frac_model_set_cost(input int index, input int value);

// Job, input beats and output beats
import "DPI-C" function int  kme_frac_model_job(input int block, input int two_ref,
                                                input int ten_bit, input int rx,
                                                input int ry, input int in_tag,
                                                input int out_tag);
import "DPI-C" function int  kme_frac_model_input(input int w0, input int w1,
                                                  input int w2, input int w3,
                                                  input int tlast);
import "DPI-C" function int  kme_frac_model_finish(input int status);
import "DPI-C" function void kme_frac_model_output(input int index, output int w0,
                                                   output int w1, output int w2,
                                                   output int w3, output int tlast);
import "DPI-C" function int  kme_frac_model_error_code();
import "DPI-C" function int  kme_frac_model_error_index();
import "DPI-C" function int  kme_frac_model_dropped();

// Independent checks
import "DPI-C" function int  kme_frac_model_pred_int(input int ref_index, input int x,
                                                     input int y, input int qx,
                                                     input int qy);
import "DPI-C" function int  kme_frac_model_pred_uni(input int ref_index, input int x,
                                                     input int y, input int qx,
                                                     input int qy);
import "DPI-C" function int  kme_frac_model_pred_bi(input int x, input int y,
                                                    input int q0x, input int q0y,
                                                    input int q1x, input int q1y);
import "DPI-C" function int  kme_frac_model_direct_satd(input int ref_index,
                                                        input int bx, input int by,
                                                        input int size, input int qx,
                                                        input int qy);
import "DPI-C" function int  kme_frac_model_direct_bi_satd(input int bx, input int by,
                                                           input int size,
                                                           input int q0x, input int q0y,
                                                           input int q1x, input int q1y);
import "DPI-C" function int  kme_frac_model_vcost(input int qx, input int qy,
                                                  input int pmvx, input int pmvy);
import "DPI-C" function int  kme_frac_model_skipped(input int bx, input int by,
                                                    input int size, input int rx,
                                                    input int ry, input int qx,
                                                    input int qy);
import "DPI-C" function int  kme_frac_model_exhaustive(input int ref_index,
                                                       input int bx, input int by,
                                                       input int size, input int vx,
                                                       input int vy, input int pmvx,
                                                       input int pmvy, output int qx,
                                                       output int qy);

// Input stream beats
import "DPI-C" function void kme_frac_model_make_record(input int tag, input int block,
                                                        input int bx, input int by,
                                                        input int ref_index,
                                                        input int mvx, input int mvy,
                                                        input int pmvx, input int pmvy,
                                                        input int flags,
                                                        output int w0, output int w1,
                                                        output int w2, output int w3);
import "DPI-C" function void kme_frac_model_make_trailer(input int tag, input int status,
                                                         input int count,
                                                         output int w0, output int w1,
                                                         output int w2, output int w3);
import "DPI-C" function int  kme_frac_model_expected_records(input int width,
                                                             input int height,
                                                             input int block,
                                                             input int two_ref);

`endif
