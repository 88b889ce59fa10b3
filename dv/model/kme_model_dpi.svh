// =============================================================================
// kme_model_dpi.svh : DPI imports of the reference model
// =============================================================================
`ifndef KME_MODEL_DPI_SVH
`define KME_MODEL_DPI_SVH

// Picture slots and synthetic kinds
localparam int KME_PIC_CUR      = 0;
localparam int KME_PIC_REF0     = 1;
localparam int KME_PIC_REF1     = 2;
localparam int KME_SYN_FLAT     = 0;
localparam int KME_SYN_NOISE    = 1;
localparam int KME_SYN_GRADIENT = 2;

// Predictor round winners
localparam int KME_WIN_ZERO     = 0;
localparam int KME_WIN_LEFT     = 1;
localparam int KME_WIN_ABOVE    = 2;
localparam int KME_WIN_ARIGHT   = 3;
localparam int KME_WIN_COLOC    = 4;

// Pictures and cost table
import "DPI-C" function int  kme_model_load(input int slot, input string path,
                                            input int frame, input int width,
                                            input int height, input int ten_bit);
import "DPI-C" function int  kme_model_synth(input int slot, input int kind,
                                             input int seed, input int width,
                                             input int height, input int ten_bit);
import "DPI-C" function int  kme_model_sample(input int slot, input int x,
                                              input int y);
import "DPI-C" function int  kme_model_set_sample(input int slot, input int x,
                                                  input int y, input int value);
import "DPI-C" function void kme_model_set_cost(input int index, input int value);

// Input vector field
import "DPI-C" function void kme_model_clear_field();
import "DPI-C" function void kme_model_set_field(input int ux, input int uy,
                                                 input int ref_index,
                                                 input int vx, input int vy);

// Job and records
import "DPI-C" function int  kme_model_run(input int block, input int two_ref,
                                           input int rx, input int ry,
                                           input int cap, input int early,
                                           input int spatial, input int coloc,
                                           input int tag);
import "DPI-C" function void kme_model_record(input int index, output int w0,
                                              output int w1, output int w2,
                                              output int w3);
import "DPI-C" function int  kme_model_predictors(input int index);
import "DPI-C" function int  kme_model_field_out(input int ux, input int uy,
                                                 input int ref_index,
                                                 input int comp);
import "DPI-C" function int  kme_model_trace(input int index, output int winner,
                                             output int round_cost,
                                             output int pmvx, output int pmvy,
                                             output int coloc_x,
                                             output int coloc_y);

// Independent checks
import "DPI-C" function int  kme_model_direct_sad(input int ref_index,
                                                  input int bx, input int by,
                                                  input int size, input int px,
                                                  input int py);
import "DPI-C" function int  kme_model_direct_cost(input int ref_index,
                                                   input int bx, input int by,
                                                   input int size, input int px,
                                                   input int py, input int pmvx,
                                                   input int pmvy);
import "DPI-C" function real kme_model_exhaustive_mean_cost();
import "DPI-C" function int  kme_model_exhaustive_point(input int index,
                                                        output int mvx,
                                                        output int mvy,
                                                        output int cost);

`endif
