// =============================================================================
// kme_la_model_dpi.svh : DPI imports of the lookahead engine model
// =============================================================================
`ifndef KME_LA_MODEL_DPI_SVH
`define KME_LA_MODEL_DPI_SVH

// Picture slots
localparam int KME_LA_MODEL_CUR  = 0;
localparam int KME_LA_MODEL_REF0 = 1;
localparam int KME_LA_MODEL_REF1 = 2;

// Intra modes and best choices
localparam int KME_LA_MODEL_DC         = 0;
localparam int KME_LA_MODEL_HORIZONTAL = 1;
localparam int KME_LA_MODEL_VERTICAL   = 2;
localparam int KME_LA_MODEL_PLANAR     = 3;

// Pictures and cost table
import "DPI-C" function int kme_la_model_picture(input int slot, input int width,
                                                 input int height);
import "DPI-C" function int kme_la_model_set_sample(input int slot, input int x,
                                                    input int y, input int value);
import "DPI-C" function void kme_la_model_set_cost(input int index, input int value);

// Jobs
import "DPI-C" function int kme_la_model_job(input int width, input int height,
                                             input int ten_bit, input int refs,
                                             input int rx, input int ry,
                                             input int cap, input int early,
                                             input int spatial, input int tag);

// Expected memory
import "DPI-C" function int kme_la_model_lowres(input int x, input int y);
import "DPI-C" function int kme_la_model_entry_word(input int column, input int row,
                                                    input int word);
import "DPI-C" function int kme_la_model_summary_word(input int word);
import "DPI-C" function int kme_la_model_last_intra_sad(input int bx, input int by,
                                                        input int mode);

`endif
