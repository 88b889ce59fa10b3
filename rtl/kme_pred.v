// =============================================================================
// kme_pred.v : predictors, vector stores and the above-vector line
// =============================================================================
`include "kme_defs.vh"

module kme_pred #(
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
    input wire                     prm_spatial,
    input wire                     prm_coloc,
    input wire                     prm_field_wr,

    // CTU entry
                       input  wire                      ctu_valid,
                       output wire                      ctu_ready,
                       input  wire                      ctu_half,
                       input  wire [`KME_CTU_IDX_W-1:0] ctu_col,
                       input  wire [`KME_CTU_IDX_W-1:0] ctu_row,
    // The slot travels with every query, so the entry copy is not kept
    // verilator lint_off UNUSEDSIGNAL
    (* maybe_unused *) input  wire [               1:0] ctu_slot,
    // verilator lint_on UNUSEDSIGNAL

    // Predictor query
    input  wire        q_valid,
    output wire        q_ready,
    input  wire        q_half,
    input  wire [ 1:0] q_slot,
    input  wire [11:0] q_block_x,
    input  wire [11:0] q_block_y,
    input  wire        q_ref,

    // Predictor answer
    output wire                   a_valid,
    output wire [`KME_PRED_N-1:0] a_avail,
    output wire [`KME_MV_X_W-1:0] a_left_x,
    output wire [`KME_MV_Y_W-1:0] a_left_y,
    output wire [`KME_MV_X_W-1:0] a_above_x,
    output wire [`KME_MV_Y_W-1:0] a_above_y,
    output wire [`KME_MV_X_W-1:0] a_aright_x,
    output wire [`KME_MV_Y_W-1:0] a_aright_y,
    output wire [  `KME_FV_W-1:0] a_coloc_x,
    output wire [  `KME_FV_W-1:0] a_coloc_y,
    output wire [`KME_MV_X_W-1:0] a_pmv_x,
    output wire [`KME_MV_Y_W-1:0] a_pmv_y,

    // Finished searches
                       input wire                   f_valid,
                       input wire                   f_half,
                       input wire [           11:0] f_block_x,
    // Only the unit row of a finished block is stored
    // verilator lint_off UNUSEDSIGNAL
    (* maybe_unused *) input wire [           11:0] f_block_y,
    // verilator lint_on UNUSEDSIGNAL
                       input wire                   f_ref,
                       input wire [`KME_MV_X_W-1:0] f_mv_x,
                       input wire [`KME_MV_Y_W-1:0] f_mv_y,

    // CTU retire
    input  wire rt_valid,
    output wire rt_ready,
    input  wire rt_half,
    input  wire rt_drop,

    // Co-located field rows
    input wire                       cl_wr_valid,
    input wire [                1:0] cl_wr_slot,
    input wire [                1:0] cl_wr_urow,
    input wire [`KME_AXI_DATA_W-1:0] cl_wr_data,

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
  localparam EW = 2 * `KME_FV_W;
  localparam LW = 32;
  localparam LAW = 8;
  localparam LDEPTH = 256;

  // ---------------------------------------------------------------------------
  // Block size
  // ---------------------------------------------------------------------------
  // Vectors are kept on the 8x8 grid of the CTU, and a larger block is kept at
  // its top-left cell. The grid step of a 64x64 block is 8, which is 0 in three
  // bits, so its neighbors inside the CTU fold onto itself and are never used.
  wire [   6:0] block_size = 7'd8 << prm_block;
  wire [   2:0] grid_step = 3'd1 << prm_block;
  wire [   2:0] bottom_row = 3'd0 - grid_step;

  // ---------------------------------------------------------------------------
  // Halves
  // ---------------------------------------------------------------------------
  reg  [   1:0] alloc_reg;
  reg  [   1:0] alloc_next;

  reg  [CW-1:0] half_col_reg                      [0:1];
  reg  [CW-1:0] half_row_reg                      [0:1];

  wire          free_valid;
  wire          free_half;
  wire          ctu_take = ctu_valid && ctu_ready;

  assign ctu_ready = !alloc_reg[ctu_half] && !job_clear;

  always @* begin
    alloc_next = alloc_reg;
    if (free_valid) alloc_next[free_half] = 1'b0;
    if (ctu_take) alloc_next[ctu_half] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) alloc_reg <= 2'b00;
    else alloc_reg <= alloc_next;
  end

  always @(posedge clk) begin
    if (ctu_take) begin
      half_col_reg[ctu_half] <= ctu_col;
      half_row_reg[ctu_half] <= ctu_row;
    end
  end

  // ---------------------------------------------------------------------------
  // In-CTU vectors and left column
  // ---------------------------------------------------------------------------
  // Store index is {half, reference, grid row, grid column}. The left column
  // keeps the right block column of the previous CTU of the row, per
  // reference and grid row. A CTU whose right neighbor lies outside the picture
  // does not write it, because that CTU can still finish after the first CTU
  // of the next row has written its own right column.
  reg  [VW-1:0] store_reg                                                     [0:255];
  reg  [VW-1:0] left_column_reg                                               [ 0:15];

  wire          f_right_edge = ({1'b0, f_block_x[5:0]} + block_size) == 7'd64;
  wire [  13:0] f_next_x = {2'b00, f_block_x} + {7'd0, block_size};
  wire          f_next_inside = f_next_x < {1'b0, prm_width};
  wire          f_left_write = f_valid && f_right_edge && f_next_inside;

  always @(posedge clk) begin
    if (f_valid) store_reg[{f_half, f_ref, f_block_y[5:3], f_block_x[5:3]}] <= {f_mv_y, f_mv_x};
    if (f_left_write) left_column_reg[{f_ref, f_block_y[5:3]}] <= {f_mv_y, f_mv_x};
  end

  // ---------------------------------------------------------------------------
  // Co-located buffer
  // ---------------------------------------------------------------------------
  wire [EW-1:0] coloc_entry;

  generate
    if (COLOC != 0) begin : g_coloc_path
      // One array per unit, entry index {slot, unit row}
      wire [`KME_FIELD_ENTRY_W-1:0] coloc_column[0:`KME_FIELD_UNITS-1];
      wire [3:0] coloc_write_row = {cl_wr_slot, cl_wr_urow};
      wire [1:0] q_unit_x = q_block_x[5:4];
      wire [1:0] q_unit_y = q_block_y[5:4];
      genvar gc;

      for (gc = 0; gc < `KME_FIELD_UNITS; gc = gc + 1) begin : g_coloc
        reg [`KME_FIELD_ENTRY_W-1:0] entry_reg[0:15];
        wire [`KME_FIELD_ENTRY_W-1:0] write_entry = cl_wr_data[`KME_FIELD_ENTRY_W*gc+:`KME_FIELD_ENTRY_W];

        always @(posedge clk) begin
          if (cl_wr_valid) entry_reg[coloc_write_row] <= write_entry;
        end

        assign coloc_column[gc] = entry_reg[{q_slot, q_unit_y}];
      end

      wire [`KME_FIELD_ENTRY_W-1:0] coloc_unit = coloc_column[q_unit_x];

      assign coloc_entry = q_ref ? coloc_unit[2*EW-1:EW] : coloc_unit[EW-1:0];
    end else begin : g_no_coloc
      assign coloc_entry = {EW{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Query decode
  // ---------------------------------------------------------------------------
  wire [2:0] q_grid_x = q_block_x[5:3];
  wire [2:0] q_grid_y = q_block_y[5:3];
  wire lb_write;
  wire q_take = q_valid && q_ready;

  wire [CW-1:0] q_col = q_block_x[11:6];
  wire [CW-1:0] q_row = q_block_y[11:6];
  wire q_first_col = (q_block_x[5:0] == 6'd0);
  wire q_top = (q_block_y[5:0] == 6'd0);
  wire q_right_edge = ({1'b0, q_block_x[5:0]} + block_size) == 7'd64;
  wire [13:0] q_next_x = {2'b00, q_block_x} + {7'd0, block_size};
  wire q_next_inside = q_next_x < {1'b0, prm_width};

  // Availability
  wire avail_left = prm_spatial && (q_block_x != 12'd0);
  wire avail_above = prm_spatial && (q_block_y != 12'd0);
  wire avail_aright = avail_above && q_next_inside && (q_top || !q_right_edge);

  // Neighbors in the CTU row above. That CTU can still sit in the other half
  // when the picture is one or two CTUs wide, and then its vectors are taken
  // from the store, because its line-buffer write has not happened yet.
  wire q_other = ~q_half;
  wire [CW-1:0] q_aright_col = q_col + {{(CW - 1) {1'b0}}, q_right_edge};
  wire [CW-1:0] other_next_row = half_row_reg[q_other] + 1'b1;
  wire other_is_above = alloc_reg[q_other] && (other_next_row == q_row);
  wire above_in_other = other_is_above && (half_col_reg[q_other] == q_col);
  wire aright_in_other = other_is_above && (half_col_reg[q_other] == q_aright_col);
  wire above_in_line = q_top && !above_in_other;
  wire aright_in_line = q_top && !aright_in_other;

  // Store reads
  wire [2:0] left_grid_x = q_grid_x - grid_step;
  wire [2:0] above_grid_y = q_top ? bottom_row : q_grid_y - grid_step;
  wire [2:0] aright_grid_x = q_grid_x + grid_step;
  wire above_half = q_top ? q_other : q_half;
  wire [7:0] left_index = {q_half, q_ref, q_grid_y, left_grid_x};
  wire [7:0] above_index = {above_half, q_ref, above_grid_y, q_grid_x};
  wire [7:0] aright_index = {above_half, q_ref, above_grid_y, aright_grid_x};
  wire [3:0] left_column_index = {q_ref, q_grid_y};

  wire [VW-1:0] left_vector = q_first_col ? left_column_reg[left_column_index] :
                                            store_reg[left_index];
  wire [VW-1:0] above_vector = store_reg[above_index];
  wire [VW-1:0] aright_vector = store_reg[aright_index];

  // ---------------------------------------------------------------------------
  // Above-vector line buffer
  // ---------------------------------------------------------------------------
  // One entry per block column at the job's block size, {ref1 y, ref1 x,
  // ref0 y, ref0 x}. Even columns are in bank 0 and odd ones in bank 1, so
  // above and above-right are read in one cycle.
  wire [8:0] q_column = q_block_x[11:3] >> prm_block;
  wire [LAW-1:0] q_column_pair = q_column[8:1];
  wire [LAW-1:0] q_read_addr0 = q_column_pair + {{(LAW - 1) {1'b0}}, q_column[0]};
  wire line_read = q_take && q_top && avail_above;

  wire [1:0] lb_wr_en;
  wire [LAW-1:0] lb_wr_addr0;
  wire [LAW-1:0] lb_wr_addr1;
  wire [LW-1:0] lb_wr_data0;
  wire [LW-1:0] lb_wr_data1;
  wire [LW-1:0] line_rdata0;
  wire [LW-1:0] line_rdata1;

  kme_ram_sp #(
      .DEPTH (LDEPTH),
      .WIDTH (LW),
      .ADDR_W(LAW)
  ) u_line_even (
      .clk  (clk),
      .ce   (lb_write ? lb_wr_en[0] : line_read),
      .we   (lb_write),
      .addr (lb_write ? lb_wr_addr0 : q_read_addr0),
      .wdata(lb_wr_data0),
      .rdata(line_rdata0)
  );

  kme_ram_sp #(
      .DEPTH (LDEPTH),
      .WIDTH (LW),
      .ADDR_W(LAW)
  ) u_line_odd (
      .clk  (clk),
      .ce   (lb_write ? lb_wr_en[1] : line_read),
      .we   (lb_write),
      .addr (lb_write ? lb_wr_addr1 : q_column_pair),
      .wdata(lb_wr_data1),
      .rdata(line_rdata1)
  );

  // A retire write owns both banks for its cycle
  assign q_ready = !lb_write && !job_clear;

  // ---------------------------------------------------------------------------
  // Stage 1: line data and median
  // ---------------------------------------------------------------------------
  reg                    s1_valid_reg;
  reg  [            3:0] s1_avail_reg;
  reg                    s1_ref_reg;
  reg                    s1_above_line_reg;
  reg                    s1_aright_line_reg;
  reg                    s1_above_bank_reg;
  reg  [         VW-1:0] s1_left_reg;
  reg  [         VW-1:0] s1_above_reg;
  reg  [         VW-1:0] s1_aright_reg;
  reg  [         EW-1:0] s1_coloc_reg;

  wire [`KME_PRED_N-1:0] q_avail;

  assign q_avail[`KME_PRED_LEFT]   = avail_left;
  assign q_avail[`KME_PRED_ABOVE]  = avail_above;
  assign q_avail[`KME_PRED_ARIGHT] = avail_aright;
  assign q_avail[`KME_PRED_COLOC]  = (COLOC != 0) && prm_coloc;

  always @(posedge clk) begin
    if (!rst_n || job_clear) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= q_take;
  end

  always @(posedge clk) begin
    if (q_take) begin
      s1_avail_reg       <= q_avail;
      s1_ref_reg         <= q_ref;
      s1_above_line_reg  <= above_in_line;
      s1_aright_line_reg <= aright_in_line;
      s1_above_bank_reg  <= q_column[0];
      s1_left_reg        <= left_vector;
      s1_above_reg       <= above_vector;
      s1_aright_reg      <= aright_vector;
      s1_coloc_reg       <= coloc_entry;
    end
  end

  // Line entries, above in the bank of the block column
  // The sign bit that pads y to a byte is not read back
  // verilator lint_off UNUSEDSIGNAL
  wire [LW-1:0] line_above_entry = s1_above_bank_reg ? line_rdata1 : line_rdata0;
  wire [LW-1:0] line_aright_entry = s1_above_bank_reg ? line_rdata0 : line_rdata1;
  // verilator lint_on UNUSEDSIGNAL
  wire [VW-1:0] line_above_vector = s1_ref_reg ? line_above_entry[LW/2+VW-1:LW/2] : line_above_entry[VW-1:0];
  wire [VW-1:0] line_aright_vector = s1_ref_reg ? line_aright_entry[LW/2+VW-1:LW/2] : line_aright_entry[VW-1:0];

  // Unavailable predictors count as zero
  wire [VW-1:0] above_pick = s1_above_line_reg ? line_above_vector : s1_above_reg;
  wire [VW-1:0] aright_pick = s1_aright_line_reg ? line_aright_vector : s1_aright_reg;
  wire [VW-1:0] left_final = s1_avail_reg[`KME_PRED_LEFT] ? s1_left_reg : {VW{1'b0}};
  wire [VW-1:0] above_final = s1_avail_reg[`KME_PRED_ABOVE] ? above_pick : {VW{1'b0}};
  wire [VW-1:0] aright_final = s1_avail_reg[`KME_PRED_ARIGHT] ? aright_pick : {VW{1'b0}};
  wire [EW-1:0] coloc_final = s1_avail_reg[`KME_PRED_COLOC] ? s1_coloc_reg : {EW{1'b0}};

  function automatic [XW-1:0] median3;
    input [XW-1:0] a;
    input [XW-1:0] b;
    input [XW-1:0] c;
    reg a_lt_b;
    reg b_lt_c;
    reg a_lt_c;
    begin
      a_lt_b = $signed(a) < $signed(b);
      b_lt_c = $signed(b) < $signed(c);
      a_lt_c = $signed(a) < $signed(c);
      if (a_lt_b == b_lt_c) median3 = b;
      else if (a_lt_b) median3 = a_lt_c ? c : a;
      else median3 = a_lt_c ? a : c;
    end
  endfunction

  // y is sign-extended to the x width for the shared median
  wire [XW-1:0] left_y_wide = {left_final[VW-1], left_final[VW-1:XW]};
  wire [XW-1:0] above_y_wide = {above_final[VW-1], above_final[VW-1:XW]};
  wire [XW-1:0] aright_y_wide = {aright_final[VW-1], aright_final[VW-1:XW]};
  wire [XW-1:0] pmv_x = median3(left_final[XW-1:0], above_final[XW-1:0], aright_final[XW-1:0]);
  // verilator lint_off UNUSEDSIGNAL
  wire [XW-1:0] pmv_y_wide = median3(left_y_wide, above_y_wide, aright_y_wide);
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Stage 2: answer
  // ---------------------------------------------------------------------------
  reg a_valid_reg;
  reg [`KME_PRED_N-1:0] a_avail_reg;
  reg [VW-1:0] a_left_reg;
  reg [VW-1:0] a_above_reg;
  reg [VW-1:0] a_aright_reg;
  reg [EW-1:0] a_coloc_reg;
  reg [XW-1:0] a_pmv_x_reg;
  reg [YW-1:0] a_pmv_y_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) a_valid_reg <= 1'b0;
    else a_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      a_avail_reg  <= s1_avail_reg;
      a_left_reg   <= left_final;
      a_above_reg  <= above_final;
      a_aright_reg <= aright_final;
      a_coloc_reg  <= coloc_final;
      a_pmv_x_reg  <= pmv_x;
      a_pmv_y_reg  <= pmv_y_wide[YW-1:0];
    end
  end

  assign a_valid    = a_valid_reg;
  assign a_avail    = a_avail_reg;
  assign a_left_x   = a_left_reg[XW-1:0];
  assign a_left_y   = a_left_reg[VW-1:XW];
  assign a_above_x  = a_above_reg[XW-1:0];
  assign a_above_y  = a_above_reg[VW-1:XW];
  assign a_aright_x = a_aright_reg[XW-1:0];
  assign a_aright_y = a_aright_reg[VW-1:XW];
  assign a_coloc_x  = a_coloc_reg[`KME_FV_W-1:0];
  assign a_coloc_y  = a_coloc_reg[EW-1:`KME_FV_W];
  assign a_pmv_x    = a_pmv_x_reg;
  assign a_pmv_y    = a_pmv_y_reg;

  // ---------------------------------------------------------------------------
  // Retire: line-buffer write and field beats
  // ---------------------------------------------------------------------------
  wire             row_half;
  wire [      2:0] row_grid;
  wire [16*VW-1:0] row_data;
  genvar gr, gg;

  generate
    for (gr = 0; gr < 2; gr = gr + 1) begin : g_row_ref
      for (gg = 0; gg < 8; gg = gg + 1) begin : g_row_cell
        localparam [0:0] REF = gr;
        localparam [2:0] CELL = gg;
        assign row_data[VW*(8*gr+gg)+:VW] = store_reg[{row_half, REF, row_grid, CELL}];
      end
    end
  endgenerate

  kme_pred_retire #(
      .COLOC(COLOC)
  ) u_retire (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_clear   (job_clear),
      .job_stop    (job_stop),
      .prm_width   (prm_width),
      .prm_height  (prm_height),
      .prm_block   (prm_block),
      .prm_two_ref (prm_two_ref),
      .prm_field_wr(prm_field_wr),
      .rt_valid    (rt_valid),
      .rt_ready    (rt_ready),
      .rt_half     (rt_half),
      .rt_drop     (rt_drop),
      .rt_col      (half_col_reg[rt_half]),
      .rt_row      (half_row_reg[rt_half]),
      .row_half    (row_half),
      .row_grid    (row_grid),
      .row_data    (row_data),
      .lb_write    (lb_write),
      .lb_wr_en    (lb_wr_en),
      .lb_wr_addr0 (lb_wr_addr0),
      .lb_wr_addr1 (lb_wr_addr1),
      .lb_wr_data0 (lb_wr_data0),
      .lb_wr_data1 (lb_wr_data1),
      .free_valid  (free_valid),
      .free_half   (free_half),
      .fw_valid    (fw_valid),
      .fw_ready    (fw_ready),
      .fw_col      (fw_col),
      .fw_row      (fw_row),
      .fw_urow     (fw_urow),
      .fw_strb     (fw_strb),
      .fw_data     (fw_data),
      .idle        (idle)
  );

endmodule
