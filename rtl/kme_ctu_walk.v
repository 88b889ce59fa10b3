// =============================================================================
// kme_ctu_walk.v : raster walk over the CTUs of a picture
// =============================================================================
`include "kme_defs.vh"

module kme_ctu_walk (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     start,
    input wire                     stop,
    input wire [ `KME_WIDTH_W-1:0] width,
    input wire [`KME_HEIGHT_W-1:0] height,

    output wire                      desc_valid,
    input  wire                      desc_ready,
    output wire [`KME_CTU_IDX_W-1:0] desc_col,
    output wire [`KME_CTU_IDX_W-1:0] desc_row,
    output wire                      desc_row_first,
    output wire                      desc_row_last,
    output wire                      desc_last
);

  localparam CTU_SHIFT = 6;

  reg                       active_reg;
  reg                       active_next;
  reg  [`KME_CTU_IDX_W-1:0] col_reg;
  reg  [`KME_CTU_IDX_W-1:0] col_next;
  reg  [`KME_CTU_IDX_W-1:0] row_reg;
  reg  [`KME_CTU_IDX_W-1:0] row_next;
  reg  [`KME_CTU_IDX_W-1:0] last_col_reg;
  reg  [`KME_CTU_IDX_W-1:0] last_col_next;
  reg  [`KME_CTU_IDX_W-1:0] last_row_reg;
  reg  [`KME_CTU_IDX_W-1:0] last_row_next;

  // Sizes past 4096 by 4096 fail the submit check, so the top bit and the
  // offset inside a CTU are not used.
  // verilator lint_off UNUSEDSIGNAL
  wire [  `KME_WIDTH_W-1:0] width_last;
  wire [ `KME_HEIGHT_W-1:0] height_last;
  // verilator lint_on UNUSEDSIGNAL
  wire                      at_row_end;
  wire                      at_last_row;
  wire                      fire;

  // Last CTU index is (size - 1) >> 6, so no divide is needed.
  assign width_last  = width - {{(`KME_WIDTH_W - 1) {1'b0}}, 1'b1};
  assign height_last = height - {{(`KME_HEIGHT_W - 1) {1'b0}}, 1'b1};

  assign at_row_end  = col_reg == last_col_reg;
  assign at_last_row = row_reg == last_row_reg;
  assign fire        = active_reg & desc_ready;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  always @(*) begin
    active_next   = active_reg;
    col_next      = col_reg;
    row_next      = row_reg;
    last_col_next = last_col_reg;
    last_row_next = last_row_reg;

    if (start) begin
      active_next   = 1'b1;
      col_next      = {`KME_CTU_IDX_W{1'b0}};
      row_next      = {`KME_CTU_IDX_W{1'b0}};
      last_col_next = width_last[CTU_SHIFT+:`KME_CTU_IDX_W];
      last_row_next = height_last[CTU_SHIFT+:`KME_CTU_IDX_W];
    end else if (stop) begin
      active_next = 1'b0;
    end else if (fire) begin
      if (at_row_end) begin
        col_next = {`KME_CTU_IDX_W{1'b0}};
        if (at_last_row) begin
          active_next = 1'b0;
        end else begin
          row_next = row_reg + {{(`KME_CTU_IDX_W - 1) {1'b0}}, 1'b1};
        end
      end else begin
        col_next = col_reg + {{(`KME_CTU_IDX_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg   <= 1'b0;
      col_reg      <= {`KME_CTU_IDX_W{1'b0}};
      row_reg      <= {`KME_CTU_IDX_W{1'b0}};
      last_col_reg <= {`KME_CTU_IDX_W{1'b0}};
      last_row_reg <= {`KME_CTU_IDX_W{1'b0}};
    end else begin
      active_reg   <= active_next;
      col_reg      <= col_next;
      row_reg      <= row_next;
      last_col_reg <= last_col_next;
      last_row_reg <= last_row_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  assign desc_valid     = active_reg;
  assign desc_col       = col_reg;
  assign desc_row       = row_reg;
  assign desc_row_first = col_reg == {`KME_CTU_IDX_W{1'b0}};
  assign desc_row_last  = at_row_end;
  assign desc_last      = at_row_end & at_last_row;

endmodule
