// =============================================================================
// kme_search_cur.v : current tile reads of the contexts
// =============================================================================
`include "kme_defs.vh"

module kme_search_cur (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire mode_stream,

    // Context requests
    input  wire [  `KME_CTX_N-1:0] cbq_valid,
    output wire [  `KME_CTX_N-1:0] cbq_grant,
    input  wire [`KME_CTX_N*2-1:0] cbq_slot,
    input  wire [`KME_CTX_N*2-1:0] cbq_trow,
    input  wire [`KME_CTX_N*2-1:0] cbq_tcol,

    // Stream reads of the issue stage
    input wire                  cbs_valid,
    input wire [           1:0] cbs_slot,
    input wire [           1:0] cbs_trow,
    input wire [           1:0] cbs_tcol,
    input wire [`KME_TAG_W-1:0] cbs_tag,

    // Current CTU buffer read port
    output wire                  cb_rd_valid,
    input  wire                  cb_rd_ready,
    output wire [           1:0] cb_rd_slot,
    output wire [           1:0] cb_rd_trow,
    output wire [           1:0] cb_rd_tcol,
    output wire [`KME_TAG_W-1:0] cb_rd_tag
);

  localparam N = `KME_CTX_N;
  localparam CW = `KME_CTX_W;
  localparam TW = `KME_TAG_W;

  `include "kme_search_rr_pick.vh"
  `include "kme_search_encode.vh"

  wire [1:0] cbq_slot_of[0:N-1];
  wire [1:0] cbq_trow_of[0:N-1];
  wire [1:0] cbq_tcol_of[0:N-1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_ctx
      assign cbq_slot_of[g] = cbq_slot[g*2+:2];
      assign cbq_trow_of[g] = cbq_trow[g*2+:2];
      assign cbq_tcol_of[g] = cbq_tcol[g*2+:2];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Round-robin read of the contexts
  // ---------------------------------------------------------------------------
  // Blocks up to 16x16 read one current tile per search, and the contexts
  // keep it. Larger blocks read the current tiles with every point, in the
  // issue stage, and the read port follows the job's block size.
  reg           cb_valid_reg;
  reg  [   1:0] cb_slot_reg;
  reg  [   1:0] cb_trow_reg;
  reg  [   1:0] cb_tcol_reg;
  reg  [CW-1:0] cb_ctx_reg;
  reg  [CW-1:0] cb_first_reg;

  wire          cb_load = (!cb_valid_reg || cb_rd_ready) && (cbq_valid != {N{1'b0}});
  wire [ N-1:0] cb_pick = rr_pick(cbq_valid, cb_first_reg);
  wire [CW-1:0] cb_pick_ctx = encode(cb_pick);

  assign cbq_grant = cb_load ? cb_pick : {N{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cb_valid_reg <= 1'b0;
      cb_first_reg <= {CW{1'b0}};
    end else if (cb_load) begin
      cb_valid_reg <= 1'b1;
      cb_first_reg <= cb_pick_ctx + 1'b1;
    end else if (cb_rd_ready) begin
      cb_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cb_load) begin
      cb_slot_reg <= cbq_slot_of[cb_pick_ctx];
      cb_trow_reg <= cbq_trow_of[cb_pick_ctx];
      cb_tcol_reg <= cbq_tcol_of[cb_pick_ctx];
      cb_ctx_reg  <= cb_pick_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port select
  // ---------------------------------------------------------------------------
  assign cb_rd_valid = mode_stream ? cbs_valid : cb_valid_reg;
  assign cb_rd_slot  = mode_stream ? cbs_slot : cb_slot_reg;
  assign cb_rd_trow  = mode_stream ? cbs_trow : cb_trow_reg;
  assign cb_rd_tcol  = mode_stream ? cbs_tcol : cb_tcol_reg;
  assign cb_rd_tag   = mode_stream ? cbs_tag : {{(TW - CW) {1'b0}}, cb_ctx_reg};

endmodule
