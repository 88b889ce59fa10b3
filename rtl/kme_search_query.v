// =============================================================================
// kme_search_query.v : context reservation and predictor query
// =============================================================================
`include "kme_defs.vh"

module kme_search_query (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire prm_spatial,
    input wire prm_coloc,

    // Dispatch and contexts
    input  wire [`KME_CTX_N-1:0] ctx_busy,
    output wire [`KME_CTX_N-1:0] ctx_dispatch,
    input  wire                  dsp_valid,
    output wire                  dsp_take,
    input  wire [          11:0] dsp_block_x,
    input  wire [          11:0] dsp_block_y,
    input  wire                  dsp_ref,
    input  wire                  dsp_half,
    input  wire [           1:0] dsp_slot,

    // Query to the predictor unit
    output wire        pq_valid,
    input  wire        pq_ready,
    output wire        pq_half,
    output wire [ 1:0] pq_slot,
    output wire [11:0] pq_block_x,
    output wire [11:0] pq_block_y,
    output wire        pq_ref,

    // Answer to the reserved context
    input  wire                   pa_valid,
    input  wire [`KME_PRED_N-1:0] pa_avail,
    output wire                   answer_valid,
    output wire [ `KME_CTX_W-1:0] answer_ctx,
    output wire [`KME_PRED_N-1:0] answer_avail
);

  localparam N = `KME_CTX_N;
  localparam CW = `KME_CTX_W;
  localparam PL = `KME_PRED_LAT;

  `include "kme_search_encode.vh"

  // ---------------------------------------------------------------------------
  // Reservation
  // ---------------------------------------------------------------------------
  // The lowest free context is reserved at dispatch and reads its current
  // tile while the query is out. The answer returns KME_PRED_LAT cycles after
  // the query transfer and is routed by the context number carried along.
  wire [    N-1:0] ctx_free = ~ctx_busy;
  wire [    N-1:0] free_pick = ctx_free & ~(ctx_free - 1'b1);
  wire [   CW-1:0] free_ctx = encode(free_pick);

  reg              query_valid_reg;
  reg              query_half_reg;
  reg  [      1:0] query_slot_reg;
  reg  [     11:0] query_block_x_reg;
  reg  [     11:0] query_block_y_reg;
  reg              query_ref_reg;
  reg  [   CW-1:0] query_ctx_reg;
  reg  [   PL-1:0] answer_due_reg;
  reg  [PL*CW-1:0] answer_ctx_reg;

  wire             query_done = query_valid_reg && pq_ready;
  wire             query_free = !query_valid_reg || pq_ready;

  assign dsp_take     = dsp_valid && (ctx_free != {N{1'b0}}) && query_free;
  assign ctx_dispatch = dsp_take ? free_pick : {N{1'b0}};

  // ---------------------------------------------------------------------------
  // Query registers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      query_valid_reg <= 1'b0;
      answer_due_reg  <= {PL{1'b0}};
    end else begin
      if (dsp_take) query_valid_reg <= 1'b1;
      else if (pq_ready) query_valid_reg <= 1'b0;
      answer_due_reg <= {answer_due_reg[PL-2:0], query_done};
    end
  end

  always @(posedge clk) begin
    if (dsp_take) begin
      query_half_reg    <= dsp_half;
      query_slot_reg    <= dsp_slot;
      query_block_x_reg <= dsp_block_x;
      query_block_y_reg <= dsp_block_y;
      query_ref_reg     <= dsp_ref;
      query_ctx_reg     <= free_ctx;
    end
    answer_ctx_reg <= {answer_ctx_reg[(PL-1)*CW-1:0], query_ctx_reg};
  end

  assign pq_valid     = query_valid_reg;
  assign pq_half      = query_half_reg;
  assign pq_slot      = query_slot_reg;
  assign pq_block_x   = query_block_x_reg;
  assign pq_block_y   = query_block_y_reg;
  assign pq_ref       = query_ref_reg;

  // ---------------------------------------------------------------------------
  // Answer routing
  // ---------------------------------------------------------------------------
  assign answer_ctx   = answer_ctx_reg[(PL-1)*CW+:CW];
  assign answer_valid = pa_valid && answer_due_reg[PL-1];

  // Predictors that the job leaves off are masked here as well
  wire [`KME_PRED_N-1:0] avail_mask;

  assign avail_mask[`KME_PRED_LEFT] = prm_spatial;
  assign avail_mask[`KME_PRED_ABOVE] = prm_spatial;
  assign avail_mask[`KME_PRED_ARIGHT] = prm_spatial;
  assign avail_mask[`KME_PRED_COLOC] = prm_coloc;

  assign answer_avail = pa_avail & avail_mask;

endmodule
