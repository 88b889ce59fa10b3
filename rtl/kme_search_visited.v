// =============================================================================
// kme_search_visited.v : recently evaluated points of one search
// =============================================================================
`include "kme_defs.vh"

module kme_search_visited #(
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                   push,
    input wire [`KME_MV_X_W-1:0] push_x,
    input wire [`KME_MV_Y_W-1:0] push_y,

    input  wire [`KME_MV_X_W-1:0] check_x,
    input  wire [`KME_MV_Y_W-1:0] check_y,
    output wire                   hit
);

  localparam POINT_W = `KME_MV_X_W + `KME_MV_Y_W;

  // ---------------------------------------------------------------------------
  // Push stage
  // ---------------------------------------------------------------------------
  // A pushed point joins the list one cycle late, so that the issue grant
  // that makes the push does not also reach every list register. A point
  // checked in that cycle may miss, which only costs a repeated evaluation.
  reg               push_reg;
  reg [POINT_W-1:0] push_point_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      push_reg <= 1'b0;
    end else begin
      push_reg <= push;
    end
  end

  always @(posedge clk) begin
    push_point_reg <= {push_x, push_y};
  end

  // ---------------------------------------------------------------------------
  // Point list
  // ---------------------------------------------------------------------------
  // Entry 0 is the newest. A full list drops its oldest point, which only
  // costs a repeated evaluation later.
  reg [        DEPTH-1:0] used_reg;
  reg [DEPTH*POINT_W-1:0] point_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {DEPTH{1'b0}};
    end else if (clear) begin
      used_reg <= {DEPTH{1'b0}};
    end else if (push_reg) begin
      used_reg <= {used_reg[DEPTH-2:0], 1'b1};
    end
  end

  always @(posedge clk) begin
    if (push_reg) begin
      point_reg <= {point_reg[(DEPTH-1)*POINT_W-1:0], push_point_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  wire    [POINT_W-1:0] check_point = {check_x, check_y};
  reg     [  DEPTH-1:0] match;
  integer               entry;

  always @* begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      match[entry] = used_reg[entry] && (point_reg[entry*POINT_W+:POINT_W] == check_point);
    end
  end

  assign hit = |match;

endmodule
