// =============================================================================
// kme_search_finish.v : finished searches to the results unit
// =============================================================================
`include "kme_defs.vh"

module kme_search_finish (
    input wire       clk,
    input wire       rst_n,
    input wire       job_clear,
    input wire [1:0] block,

    // Finished searches of the contexts
    input  wire [               `KME_CTX_N-1:0] fin_valid,
    output wire [               `KME_CTX_N-1:0] fin_grant,
    input  wire [               `KME_CTX_N-1:0] fin_half,
    input  wire [`KME_CTX_N*`KME_REC_IDX_W-1:0] fin_index,
    input  wire [            `KME_CTX_N*12-1:0] fin_block_x,
    input  wire [            `KME_CTX_N*12-1:0] fin_block_y,
    input  wire [               `KME_CTX_N-1:0] fin_ref,
    input  wire [   `KME_CTX_N*`KME_MV_X_W-1:0] fin_mv_x,
    input  wire [   `KME_CTX_N*`KME_MV_Y_W-1:0] fin_mv_y,
    input  wire [    `KME_CTX_N*`KME_SAD_W-1:0] fin_sad,
    input  wire [   `KME_CTX_N*`KME_COST_W-1:0] fin_cost,
    input  wire [   `KME_CTX_N*`KME_FLAG_W-1:0] fin_flags,
    input  wire [   `KME_CTX_N*`KME_MV_X_W-1:0] fin_pmv_x,
    input  wire [   `KME_CTX_N*`KME_MV_Y_W-1:0] fin_pmv_y,

    // Report to the results unit
    output wire                      res_done_valid,
    output wire                      res_done_half,
    output wire [`KME_REC_IDX_W-1:0] res_done_index,
    output wire [              11:0] res_done_block_x,
    output wire [              11:0] res_done_block_y,
    output wire                      res_done_ref,
    output wire [   `KME_MV_X_W-1:0] res_done_mv_x,
    output wire [   `KME_MV_Y_W-1:0] res_done_mv_y,
    output wire [    `KME_SAD_W-1:0] res_done_sad,
    output wire [   `KME_COST_W-1:0] res_done_cost,
    output wire [   `KME_FLAG_W-1:0] res_done_flags,
    output wire [   `KME_MV_X_W-1:0] res_done_pmv_x,
    output wire [   `KME_MV_Y_W-1:0] res_done_pmv_y,

    // Block row and column of the report for dispatch
    output reg [2:0] done_brow,
    output reg [2:0] done_bcol
);

  localparam N = `KME_CTX_N;
  localparam CW = `KME_CTX_W;

  `include "kme_search_rr_pick.vh"
  `include "kme_search_encode.vh"

  wire [`KME_REC_IDX_W-1:0] fin_index_of  [0:N-1];
  wire [              11:0] fin_block_x_of[0:N-1];
  wire [              11:0] fin_block_y_of[0:N-1];
  wire [   `KME_MV_X_W-1:0] fin_mv_x_of   [0:N-1];
  wire [   `KME_MV_Y_W-1:0] fin_mv_y_of   [0:N-1];
  wire [    `KME_SAD_W-1:0] fin_sad_of    [0:N-1];
  wire [   `KME_COST_W-1:0] fin_cost_of   [0:N-1];
  wire [   `KME_FLAG_W-1:0] fin_flags_of  [0:N-1];
  wire [   `KME_MV_X_W-1:0] fin_pmv_x_of  [0:N-1];
  wire [   `KME_MV_Y_W-1:0] fin_pmv_y_of  [0:N-1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_ctx
      assign fin_index_of[g]   = fin_index[g*`KME_REC_IDX_W+:`KME_REC_IDX_W];
      assign fin_block_x_of[g] = fin_block_x[g*12+:12];
      assign fin_block_y_of[g] = fin_block_y[g*12+:12];
      assign fin_mv_x_of[g]    = fin_mv_x[g*`KME_MV_X_W+:`KME_MV_X_W];
      assign fin_mv_y_of[g]    = fin_mv_y[g*`KME_MV_Y_W+:`KME_MV_Y_W];
      assign fin_sad_of[g]     = fin_sad[g*`KME_SAD_W+:`KME_SAD_W];
      assign fin_cost_of[g]    = fin_cost[g*`KME_COST_W+:`KME_COST_W];
      assign fin_flags_of[g]   = fin_flags[g*`KME_FLAG_W+:`KME_FLAG_W];
      assign fin_pmv_x_of[g]   = fin_pmv_x[g*`KME_MV_X_W+:`KME_MV_X_W];
      assign fin_pmv_y_of[g]   = fin_pmv_y[g*`KME_MV_Y_W+:`KME_MV_Y_W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Round-robin pick and done registers
  // ---------------------------------------------------------------------------
  // A finished context holds its result until it is picked, so searches that
  // end in the same cycle leave one per cycle in round-robin order.
  reg                       done_valid_reg;
  reg                       done_half_reg;
  reg  [              11:0] done_block_x_reg;
  reg  [              11:0] done_block_y_reg;
  reg                       done_ref_reg;
  reg  [            CW-1:0] fin_first_reg;
  reg  [`KME_REC_IDX_W-1:0] done_index_reg;
  reg  [   `KME_MV_X_W-1:0] done_mv_x_reg;
  reg  [   `KME_MV_Y_W-1:0] done_mv_y_reg;
  reg  [    `KME_SAD_W-1:0] done_sad_reg;
  reg  [   `KME_COST_W-1:0] done_cost_reg;
  reg  [   `KME_FLAG_W-1:0] done_flags_reg;
  reg  [   `KME_MV_X_W-1:0] done_pmv_x_reg;
  reg  [   `KME_MV_Y_W-1:0] done_pmv_y_reg;

  wire [             N-1:0] fin_pick = rr_pick(fin_valid, fin_first_reg);
  wire [            CW-1:0] fin_ctx = encode(fin_pick);

  wire                      fin_take = (fin_valid != {N{1'b0}});

  assign fin_grant = fin_pick;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fin_first_reg  <= {CW{1'b0}};
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= fin_take;
      if (fin_take) fin_first_reg <= fin_ctx + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fin_take) begin
      done_half_reg    <= fin_half[fin_ctx];
      done_index_reg   <= fin_index_of[fin_ctx];
      done_block_x_reg <= fin_block_x_of[fin_ctx];
      done_block_y_reg <= fin_block_y_of[fin_ctx];
      done_ref_reg     <= fin_ref[fin_ctx];
      done_mv_x_reg    <= fin_mv_x_of[fin_ctx];
      done_mv_y_reg    <= fin_mv_y_of[fin_ctx];
      done_sad_reg     <= fin_sad_of[fin_ctx];
      done_cost_reg    <= fin_cost_of[fin_ctx];
      done_flags_reg   <= fin_flags_of[fin_ctx];
      done_pmv_x_reg   <= fin_pmv_x_of[fin_ctx];
      done_pmv_y_reg   <= fin_pmv_y_of[fin_ctx];
    end
  end

  assign res_done_valid   = done_valid_reg;
  assign res_done_half    = done_half_reg;
  assign res_done_index   = done_index_reg;
  assign res_done_block_x = done_block_x_reg;
  assign res_done_block_y = done_block_y_reg;
  assign res_done_ref     = done_ref_reg;
  assign res_done_mv_x    = done_mv_x_reg;
  assign res_done_mv_y    = done_mv_y_reg;
  assign res_done_sad     = done_sad_reg;
  assign res_done_cost    = done_cost_reg;
  assign res_done_flags   = done_flags_reg;
  assign res_done_pmv_x   = done_pmv_x_reg;
  assign res_done_pmv_y   = done_pmv_y_reg;

  // ---------------------------------------------------------------------------
  // Block row and column for dispatch
  // ---------------------------------------------------------------------------
  always @* begin
    case (block)
      `KME_BLK_8: begin
        done_brow = done_block_y_reg[5:3];
        done_bcol = done_block_x_reg[5:3];
      end
      `KME_BLK_16: begin
        done_brow = {1'b0, done_block_y_reg[5:4]};
        done_bcol = {1'b0, done_block_x_reg[5:4]};
      end
      `KME_BLK_32: begin
        done_brow = {2'b00, done_block_y_reg[5]};
        done_bcol = {2'b00, done_block_x_reg[5]};
      end
      default: begin
        done_brow = 3'd0;
        done_bcol = 3'd0;
      end
    endcase
  end

endmodule
