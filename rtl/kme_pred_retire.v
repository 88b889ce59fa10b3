// =============================================================================
// kme_pred_retire.v : CTU retire, line-buffer write and field beats
// =============================================================================
`include "kme_defs.vh"

module kme_pred_retire #(
    parameter COLOC = 1
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Job parameters
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire                     prm_two_ref,
    input wire                     prm_field_wr,

    // Retire of a CTU and its position
    input  wire                      rt_valid,
    output wire                      rt_ready,
    input  wire                      rt_half,
    input  wire                      rt_drop,
    input  wire [`KME_CTU_IDX_W-1:0] rt_col,
    input  wire [`KME_CTU_IDX_W-1:0] rt_row,

    // One grid row of the store, both references
    output wire                                    row_half,
    output wire [                             2:0] row_grid,
    input  wire [16*(`KME_MV_X_W+`KME_MV_Y_W)-1:0] row_data,

    // Line-buffer write, both banks
    output wire        lb_write,
    output wire [ 1:0] lb_wr_en,
    output wire [ 7:0] lb_wr_addr0,
    output wire [ 7:0] lb_wr_addr1,
    output wire [31:0] lb_wr_data0,
    output wire [31:0] lb_wr_data1,

    // Half freed
    output wire free_valid,
    output wire free_half,

    // Field write beats
    output wire                       fw_valid,
    input  wire                       fw_ready,
    output wire [ `KME_CTU_IDX_W-1:0] fw_col,
    output wire [ `KME_CTU_IDX_W-1:0] fw_row,
    output wire [                1:0] fw_urow,
    output wire [`KME_AXI_STRB_W-1:0] fw_strb,
    output wire [`KME_AXI_DATA_W-1:0] fw_data,

    output wire idle
);

  localparam CW = `KME_CTU_IDX_W;
  localparam XW = `KME_MV_X_W;
  localparam YW = `KME_MV_Y_W;
  localparam VW = `KME_MV_X_W + `KME_MV_Y_W;
  localparam FV = `KME_FV_W;
  localparam UNITS = `KME_FIELD_UNITS;
  localparam ENTRY_W = `KME_FIELD_ENTRY_W;

  // ---------------------------------------------------------------------------
  // Block size
  // ---------------------------------------------------------------------------
  // Grid cells of 8x8 samples. The mask keeps the top-left cell of a block.
  wire [2:0] grid_step = 3'd1 << prm_block;
  wire [2:0] bottom_row = 3'd0 - grid_step;
  wire [2:0] grid_mask = ~(grid_step - 3'd1);
  wire       block_64 = (prm_block == `KME_BLK_64);

  // Two block columns per write step
  reg  [2:0] write_steps;

  always @* begin
    case (prm_block)
      `KME_BLK_8:  write_steps = 3'd4;
      `KME_BLK_16: write_steps = 3'd2;
      default:     write_steps = 3'd1;
    endcase
  end

  // Store row as {reference, grid column}
  wire [VW-1:0] row_vector[0:15];
  genvar gv;

  generate
    for (gv = 0; gv < 16; gv = gv + 1) begin : g_row_vector
      assign row_vector[gv] = row_data[VW*gv+:VW];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Retire state
  // ---------------------------------------------------------------------------
  reg           busy_reg;
  reg           busy_next;
  reg           half_reg;
  reg  [CW-1:0] col_reg;
  reg  [CW-1:0] row_reg;
  reg  [   2:0] write_left_reg;
  reg  [   2:0] write_left_next;
  reg  [   1:0] step_reg;
  reg  [   1:0] step_next;
  reg  [   1:0] urow_reg;
  reg  [   1:0] urow_next;
  reg           beat_more_reg;
  reg           beat_more_next;

  wire          rt_take = rt_valid && rt_ready;
  wire          writing = busy_reg && (write_left_reg != 3'd0);
  wire          fw_free;
  wire          beat_load = busy_reg && !writing && beat_more_reg && !job_stop && fw_free;
  wire          retire_end = busy_reg && !writing && (!beat_more_reg || job_stop) && fw_free;

  assign rt_ready   = !busy_reg && !job_clear;
  assign free_valid = retire_end;
  assign free_half  = half_reg;
  assign row_half   = half_reg;
  assign row_grid   = writing ? bottom_row : ({urow_reg, 1'b0} & grid_mask);

  // Unit rows inside the picture
  wire [1:0] urow_after = urow_reg + 2'd1;
  wire [`KME_HEIGHT_W-1:0] urow_after_y = {row_reg, urow_after, 4'd0};
  wire urow_after_inside = (urow_reg != 2'd3) && (urow_after_y < prm_height);

  always @* begin
    busy_next       = busy_reg;
    write_left_next = write_left_reg;
    step_next       = step_reg;
    urow_next       = urow_reg;
    beat_more_next  = beat_more_reg;

    if (rt_take) begin
      busy_next       = 1'b1;
      write_left_next = rt_drop ? 3'd0 : write_steps;
      step_next       = 2'd0;
      urow_next       = 2'd0;
      beat_more_next  = (COLOC != 0) && !rt_drop && prm_field_wr && !job_stop;
    end

    if (writing) begin
      write_left_next = write_left_reg - 3'd1;
      step_next       = step_reg + 2'd1;
    end

    if (beat_load) begin
      urow_next      = urow_after;
      beat_more_next = urow_after_inside;
    end

    if (retire_end) busy_next = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      busy_reg       <= 1'b0;
      write_left_reg <= 3'd0;
      step_reg       <= 2'd0;
      urow_reg       <= 2'd0;
      beat_more_reg  <= 1'b0;
    end else begin
      busy_reg       <= busy_next;
      write_left_reg <= write_left_next;
      step_reg       <= step_next;
      urow_reg       <= urow_next;
      beat_more_reg  <= beat_more_next;
    end
  end

  always @(posedge clk) begin
    if (rt_take) begin
      half_reg <= rt_half;
      col_reg  <= rt_col;
      row_reg  <= rt_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Line-buffer write of the bottom block row
  // ---------------------------------------------------------------------------
  // Block column c goes to bank c mod 2 at address c / 2. A 64x64 block fills
  // one bank only. Entries of blocks outside the picture are written too,
  // because no query ever reads them.
  wire    [   8:0] column_base = {col_reg, 3'd0} >> prm_block;

  reg              lb_write_reg;
  reg     [   1:0] lb_en_reg;
  reg     [   7:0] lb_addr_reg                                [0:1];
  reg     [  31:0] lb_data_reg                                [0:1];

  reg     [   1:0] lb_en_next;
  reg     [   7:0] lb_addr_next                               [0:1];
  reg     [  31:0] lb_data_next                               [0:1];
  reg     [   2:0] block_index;
  reg     [   2:0] block_cell;
  reg     [VW-1:0] vector0;
  reg     [VW-1:0] vector1;
  integer          b;

  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      block_index     = block_64 ? 3'd0 : {step_reg, b[0]};
      block_cell      = block_index << prm_block;
      vector0         = row_vector[{1'b0, block_cell}];
      vector1         = row_vector[{1'b1, block_cell}];
      lb_en_next[b]   = block_64 ? (column_base[0] == b[0]) : 1'b1;
      lb_addr_next[b] = column_base[8:1] + {6'd0, block_index[2:1]};
      lb_data_next[b] = {vector1[VW-1], vector1, vector0[VW-1], vector0};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) lb_write_reg <= 1'b0;
    else lb_write_reg <= writing;
  end

  always @(posedge clk) begin
    if (writing) begin
      lb_en_reg      <= lb_en_next;
      lb_addr_reg[0] <= lb_addr_next[0];
      lb_addr_reg[1] <= lb_addr_next[1];
      lb_data_reg[0] <= lb_data_next[0];
      lb_data_reg[1] <= lb_data_next[1];
    end
  end

  assign lb_write    = lb_write_reg;
  assign lb_wr_en    = lb_en_reg;
  assign lb_wr_addr0 = lb_addr_reg[0];
  assign lb_wr_addr1 = lb_addr_reg[1];
  assign lb_wr_data0 = lb_data_reg[0];
  assign lb_wr_data1 = lb_data_reg[1];

  // ---------------------------------------------------------------------------
  // Field beats
  // ---------------------------------------------------------------------------
  // A unit takes the vector of the block that holds its top-left sample, which
  // in 8x8 mode is the top-left block of the unit. Units past the right edge
  // get no strobe and zero data.
  wire fw_busy;

  generate
    if (COLOC != 0) begin : g_field
      reg                           fw_valid_reg;
      reg     [                1:0] fw_urow_reg;
      reg     [`KME_AXI_STRB_W-1:0] fw_strb_reg;
      reg     [`KME_AXI_DATA_W-1:0] fw_data_reg;

      reg     [`KME_AXI_STRB_W-1:0] beat_strb;
      reg     [`KME_AXI_DATA_W-1:0] beat_data;
      reg     [                2:0] source_cell;
      reg                           unit_inside;
      reg     [             VW-1:0] unit_vector0;
      reg     [             VW-1:0] unit_vector1;
      reg     [             FV-1:0] ref1_x;
      reg     [             FV-1:0] ref1_y;
      integer                       u;

      assign fw_free = !fw_valid_reg || fw_ready;

      always @* begin
        beat_strb = {`KME_AXI_STRB_W{1'b0}};
        beat_data = {`KME_AXI_DATA_W{1'b0}};
        for (u = 0; u < UNITS; u = u + 1) begin
          source_cell = {u[1:0], 1'b0} & grid_mask;
          unit_inside = {1'b0, col_reg, u[1:0], 4'd0} < prm_width;
          unit_vector0 = row_vector[{1'b0, source_cell}];
          unit_vector1 = row_vector[{1'b1, source_cell}];
          ref1_x = prm_two_ref ? {{(FV - XW) {unit_vector1[XW-1]}}, unit_vector1[XW-1:0]} : {FV{1'b0}};
          ref1_y = prm_two_ref ? {{(FV - YW) {unit_vector1[VW-1]}}, unit_vector1[VW-1:XW]} : {FV{1'b0}};
          beat_strb[8*u+:8] = {8{unit_inside}};
          if (unit_inside) begin
            beat_data[ENTRY_W*u+:ENTRY_W] = {
              ref1_y,
              ref1_x,
              {{(FV - YW) {unit_vector0[VW-1]}}, unit_vector0[VW-1:XW]},
              {{(FV - XW) {unit_vector0[XW-1]}}, unit_vector0[XW-1:0]}
            };
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || job_clear) fw_valid_reg <= 1'b0;
        else if (beat_load) fw_valid_reg <= 1'b1;
        else if (fw_ready) fw_valid_reg <= 1'b0;
      end

      always @(posedge clk) begin
        if (beat_load) begin
          fw_urow_reg <= urow_reg;
          fw_strb_reg <= beat_strb;
          fw_data_reg <= beat_data;
        end
      end

      assign fw_valid = fw_valid_reg;
      assign fw_col   = col_reg;
      assign fw_row   = row_reg;
      assign fw_urow  = fw_urow_reg;
      assign fw_strb  = fw_strb_reg;
      assign fw_data  = fw_data_reg;

      assign fw_busy  = fw_valid_reg;
    end else begin : g_no_field
      // No beat is ever offered, so fw_ready is not read
      assign fw_free  = 1'b1;
      assign fw_busy  = 1'b0;
      assign fw_valid = 1'b0;
      assign fw_col   = {`KME_CTU_IDX_W{1'b0}};
      assign fw_row   = {`KME_CTU_IDX_W{1'b0}};
      assign fw_urow  = 2'd0;
      assign fw_strb  = {`KME_AXI_STRB_W{1'b0}};
      assign fw_data  = {`KME_AXI_DATA_W{1'b0}};
    end
  endgenerate

  assign idle = !busy_reg && !fw_busy;

endmodule
