// =============================================================================
// frac_window.sv : formal wrapper for the sequencer's window reads
// =============================================================================
`include "kme_frac_defs.vh"

module fv_frac_window (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire                     prm_two_ref,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,

    input wire                      ctu_valid,
    input wire [`KME_CTU_IDX_W-1:0] ctu_col,
    input wire [`KME_CTU_IDX_W-1:0] ctu_row,
    input wire                      ctu_row_first,
    input wire                      ctu_row_last,
    input wire                      ctu_last,

    input wire                     blk_valid,
    input wire [             11:0] blk_x,
    input wire [             11:0] blk_y,
    input wire [2*`KME_MV_X_W-1:0] blk_mv_x,
    input wire [2*`KME_MV_Y_W-1:0] blk_mv_y,
    input wire [2*`KME_MV_X_W-1:0] blk_pmv_x,
    input wire [2*`KME_MV_Y_W-1:0] blk_pmv_y,
    input wire [2*`KME_FLAG_W-1:0] blk_flags,

    // Fill of the next current slot, taken only when that slot is empty
    input wire cb_fill,
    input wire cb_rd_ready,

    input wire [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input wire [   `KME_WORD_W-1:0] win0_gd_mid,
    input wire                      win0_rd_ready,
    input wire [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input wire [   `KME_WORD_W-1:0] win1_gd_mid,
    input wire                      win1_rd_ready,

    input wire [                    1:0] dec_valid,
    input wire [ 2*`KME_FRAC_CAND_W-1:0] dec_cand,
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dx,
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dy,
    input wire [ 2*`KME_FRAC_SATD_W-1:0] dec_satd,
    input wire [ 2*`KME_FRAC_COST_W-1:0] dec_cost,
    input wire [2*`KME_FRAC_VCOST_W-1:0] dec_vcost,
    input wire                           bi_valid,
    input wire [  `KME_FRAC_SATD_W-1:0]  bi_satd,
    input wire [  `KME_FRAC_COST_W-1:0]  bi_cost,
    input wire                           rec_free
);

  localparam IW = `KME_CTU_IDX_W;
  localparam WW = `KME_WORD_W;
  localparam XW = `KME_XE_W;
  localparam YW = `KME_YE_W;
  localparam SW = 3;

  // ---------------------------------------------------------------------------
  // Sequencer under proof
  // ---------------------------------------------------------------------------
  reg  [               3:0] cb_full_reg;
  wire [               3:0] cb_slot_full = cb_full_reg;

  wire                      ctu_ready;
  wire                      blk_ready;
  wire                      cb_release_valid;
  wire [               1:0] cb_release_slot;
  wire                      cb_rd_valid;
  wire [               1:0] cb_rd_slot;
  wire [               1:0] cb_rd_trow;
  wire [               1:0] cb_rd_tcol;
  wire [    `KME_TAG_W-1:0] cb_rd_tag;
  wire                      win0_gd_release;
  wire [            WW-1:0] win0_gd_release_word;
  wire                      win0_rd_valid;
  wire [            XW-1:0] win0_rd_x;
  wire [            YW-1:0] win0_rd_y;
  wire [               1:0] win0_rd_use;
  wire [    `KME_TAG_W-1:0] win0_rd_tag;
  wire                      win1_gd_release;
  wire [            WW-1:0] win1_gd_release_word;
  wire                      win1_rd_valid;
  wire [            XW-1:0] win1_rd_x;
  wire [            YW-1:0] win1_rd_y;
  wire [               1:0] win1_rd_use;
  wire [    `KME_TAG_W-1:0] win1_rd_tag;
  wire                      row_release;
  wire                      ln_slot;
  wire                      ln_first;
  wire                      ln_last;
  wire                      ln_round_end;
  wire                      ln_final;
  wire [`KME_FRAC_CAND_W-1:0] ln_cand;
  wire [               1:0] ln_quad;
  wire [               7:0] ln_row_mask;
  wire [               1:0] ln_eval;
  wire [2*`KME_FRAC_OFS_W-1:0] ln_dx;
  wire [2*`KME_FRAC_OFS_W-1:0] ln_dy;
  wire [2*`KME_FRAC_SEL_W-1:0] ln_sel_x;
  wire [2*`KME_FRAC_SEL_W-1:0] ln_sel_y;
  wire [2*`KME_FRAC_BASE_X_W-1:0] ln_base_x;
  wire [2*`KME_FRAC_BASE_Y_W-1:0] ln_base_y;
  wire [`KME_FRAC_BVCOST_W-1:0] bi_vcost;
  wire                      rec_valid;
  wire                      rec_bi;
  wire                      rec_ref;
  wire [              11:0] rec_block_x;
  wire [              11:0] rec_block_y;
  wire [`KME_FRAC_QMV_X_W-1:0] rec_mv_x;
  wire [`KME_FRAC_QMV_Y_W-1:0] rec_mv_y;
  wire [ `KME_FRAC_SATD_W-1:0] rec_satd;
  wire [ `KME_FRAC_COST_W-1:0] rec_cost;
  wire [      `KME_FLAG_W-1:0] rec_flags;
  wire                      rec_fedge;
  wire                      idle;
  wire                      done;

  kme_frac_seq u_seq (.*);

  wire stage_take = u_seq.stage_take;
  wire gen_take = u_seq.u_issue.gen_take;

  // ---------------------------------------------------------------------------
  // Window of a CTU, extended coordinates
  // ---------------------------------------------------------------------------
  function automatic [WW-1:0] word_lo(input [IW-1:0] col);
    reg [XW-1:0] x;
    begin
      x = {1'b0, col, 6'd0} + 13'd64 - {6'd0, prm_range_x};
      word_lo = x[XW-1:4];
    end
  endfunction

  function automatic [WW-1:0] word_hi(input [IW-1:0] col);
    reg [XW-1:0] x;
    begin
      x = {1'b0, col, 6'd0} + 13'd127 + {6'd0, prm_range_x};
      word_hi = x[XW-1:4];
    end
  endfunction

  function automatic [WW-1:0] word_free(input [IW-1:0] col);
    reg [XW-1:0] x;
    begin
      x = {1'b0, col, 6'd0} + 13'd128 - {6'd0, prm_range_x};
      word_free = x[XW-1:4];
    end
  endfunction

  function automatic [YW-1:0] row_lo(input [IW-1:0] row);
    row_lo = {1'b0, row, 6'd0} + 13'd64 - {7'd0, prm_range_y};
  endfunction

  function automatic [YW-1:0] row_hi(input [IW-1:0] row);
    row_hi = {1'b0, row, 6'd0} + 13'd127 + {7'd0, prm_range_y};
  endfunction

  // Last block column or row of a CTU: (min(64, size - 64*index) - 1) / N
  function automatic [2:0] grid_last(input [XW-1:0] size, input [IW-1:0] index);
    reg [XW-1:0] remain;
    reg [   6:0] span;
    begin
      remain = size - {1'b0, index, 6'd0};
      span = (remain > 13'd64) ? 7'd64 : remain[6:0];
      grid_last = (span - 7'd1) >> (3 + prm_block);
    end
  endfunction

  wire [IW-1:0] col_last = prm_width[XW-1:6] - {5'd0, prm_width[5:0] == 6'd0};
  wire [IW-1:0] row_last = prm_height[`KME_HEIGHT_W-1:6] - {5'd0, prm_height[5:0] == 6'd0};

  // ---------------------------------------------------------------------------
  // Reset, job parameters
  // ---------------------------------------------------------------------------
  reg armed_reg = 1'b0;
  reg clear_held_reg;

  wire clear = !rst_n || job_clear;
  wire check = armed_reg && !clear;

  always @(posedge clk) begin
    armed_reg      <= 1'b1;
    clear_held_reg <= clear;
  end

  always @(posedge clk) begin
    if (!armed_reg) assume (!rst_n);
  end

  reg [ `KME_WIDTH_W-1:0] width_reg;
  reg [`KME_HEIGHT_W-1:0] height_reg;
  reg [              1:0] block_reg;
  reg                     two_ref_reg;
  reg [    `KME_RX_W-1:0] range_x_reg;
  reg [    `KME_RY_W-1:0] range_y_reg;

  always @(posedge clk) begin
    width_reg   <= prm_width;
    height_reg  <= prm_height;
    block_reg   <= prm_block;
    two_ref_reg <= prm_two_ref;
    range_x_reg <= prm_range_x;
    range_y_reg <= prm_range_y;
  end

  // Parameters pass the submit check and change only with job_clear
  m_params_legal: assume property (@(posedge clk)
      prm_width >= 13'd64 && prm_width <= 13'd4096 && prm_width[2:0] == 3'd0
      && prm_height >= 12'd64 && prm_height <= 12'd2304
      && prm_range_x >= 7'd8 && prm_range_x <= 7'd64
      && prm_range_y >= 6'd8 && prm_range_y <= 6'd32);

  m_params_held: assume property (@(posedge clk)
      !armed_reg || clear
      || (prm_width == width_reg && prm_height == height_reg && prm_block == block_reg
          && prm_two_ref == two_ref_reg && prm_range_x == range_x_reg && prm_range_y == range_y_reg));

  // ---------------------------------------------------------------------------
  // CTU walk of job control
  // ---------------------------------------------------------------------------
  wire ctu_take = ctu_valid && ctu_ready;
  wire blk_take = blk_valid && blk_ready;

  reg  [IW-1:0] walk_col_reg;
  reg  [IW-1:0] walk_row_reg;
  reg           walk_done_reg;

  always @(posedge clk) begin
    if (clear) begin
      walk_col_reg  <= {IW{1'b0}};
      walk_row_reg  <= {IW{1'b0}};
      walk_done_reg <= 1'b0;
    end else if (ctu_take) begin
      walk_col_reg <= (walk_col_reg == col_last) ? {IW{1'b0}} : walk_col_reg + 1'b1;
      if (walk_col_reg == col_last) walk_row_reg <= walk_row_reg + 1'b1;
      if (walk_col_reg == col_last && walk_row_reg == row_last) walk_done_reg <= 1'b1;
    end
  end

  m_walk_order: assume property (@(posedge clk)
      !ctu_valid || (!walk_done_reg && ctu_col == walk_col_reg && ctu_row == walk_row_reg
          && ctu_row_last == (walk_col_reg == col_last)
          && ctu_last == (walk_col_reg == col_last && walk_row_reg == row_last)));

  // ---------------------------------------------------------------------------
  // Blocks from the record input, in record order
  // ---------------------------------------------------------------------------
  reg  [IW-1:0] bwalk_col_reg;
  reg  [IW-1:0] bwalk_row_reg;
  reg  [   2:0] bwalk_bcol_reg;
  reg  [   2:0] bwalk_brow_reg;
  reg  [SW-1:0] bwalk_seq_reg;

  wire [   2:0] bwalk_bcol_last = grid_last(prm_width, bwalk_col_reg);
  wire [   2:0] bwalk_brow_last = grid_last({1'b0, prm_height}, bwalk_row_reg);
  wire          bwalk_ctu_end = bwalk_bcol_reg == bwalk_bcol_last && bwalk_brow_reg == bwalk_brow_last;
  wire [  11:0] bwalk_x = {bwalk_col_reg, 6'd0} + ({9'd0, bwalk_bcol_reg} << (3 + prm_block));
  wire [  11:0] bwalk_y = {bwalk_row_reg, 6'd0} + ({9'd0, bwalk_brow_reg} << (3 + prm_block));

  always @(posedge clk) begin
    if (clear) begin
      bwalk_col_reg  <= {IW{1'b0}};
      bwalk_row_reg  <= {IW{1'b0}};
      bwalk_bcol_reg <= 3'd0;
      bwalk_brow_reg <= 3'd0;
      bwalk_seq_reg  <= {SW{1'b0}};
    end else if (blk_take) begin
      if (bwalk_bcol_reg != bwalk_bcol_last) begin
        bwalk_bcol_reg <= bwalk_bcol_reg + 3'd1;
      end else begin
        bwalk_bcol_reg <= 3'd0;
        bwalk_brow_reg <= bwalk_brow_reg + 3'd1;
      end
      if (bwalk_ctu_end) begin
        bwalk_bcol_reg <= 3'd0;
        bwalk_brow_reg <= 3'd0;
        bwalk_seq_reg  <= bwalk_seq_reg + 1'b1;
        bwalk_col_reg  <= (bwalk_col_reg == col_last) ? {IW{1'b0}} : bwalk_col_reg + 1'b1;
        if (bwalk_col_reg == col_last) bwalk_row_reg <= bwalk_row_reg + 1'b1;
      end
    end
  end

  m_block_order: assume property (@(posedge clk)
      !blk_valid || (blk_x == bwalk_x && blk_y == bwalk_y));

  // ---------------------------------------------------------------------------
  // Current CTU buffer: slot k mod 4 filled in CTU order once empty
  // ---------------------------------------------------------------------------
  reg  [SW-1:0] fill_seq_reg;
  reg  [SW-1:0] filled_seq_reg[0:3];

  wire [   1:0] fill_slot = fill_seq_reg[1:0];
  wire          fill_go = cb_fill && !cb_full_reg[fill_slot];

  always @(posedge clk) begin
    if (clear) begin
      cb_full_reg  <= 4'd0;
      fill_seq_reg <= {SW{1'b0}};
    end else begin
      if (cb_release_valid) cb_full_reg[cb_release_slot] <= 1'b0;
      if (fill_go) begin
        cb_full_reg[fill_slot] <= 1'b1;
        fill_seq_reg           <= fill_seq_reg + 1'b1;
      end
    end
    if (fill_go) filled_seq_reg[fill_slot] <= fill_seq_reg;
  end

  // ---------------------------------------------------------------------------
  // Guards: mid only grows within a band, the band moves only after row_release
  // ---------------------------------------------------------------------------
  reg [IW-1:0] band0_reg;
  reg [IW-1:0] band1_reg;
  reg [WW-1:0] mid0_reg;
  reg [WW-1:0] mid1_reg;
  reg          row_free_reg;

  always @(posedge clk) begin
    band0_reg <= win0_gd_band;
    band1_reg <= win1_gd_band;
    mid0_reg  <= win0_gd_mid;
    mid1_reg  <= win1_gd_mid;
    if (clear) row_free_reg <= 1'b0;
    else if (row_release) row_free_reg <= 1'b1;
    else if (win0_gd_band != band0_reg || win1_gd_band != band1_reg) row_free_reg <= 1'b0;
  end

  m_band0: assume property (@(posedge clk)
      !armed_reg || clear || clear_held_reg || win0_gd_band == band0_reg || row_free_reg);
  m_band1: assume property (@(posedge clk)
      !armed_reg || clear || clear_held_reg || win1_gd_band == band1_reg || row_free_reg);
  m_mid0: assume property (@(posedge clk)
      !armed_reg || clear || clear_held_reg || win0_gd_band != band0_reg || win0_gd_mid >= mid0_reg);
  m_mid1: assume property (@(posedge clk)
      !armed_reg || clear || clear_held_reg || win1_gd_band != band1_reg || win1_gd_mid >= mid1_reg);

  // ---------------------------------------------------------------------------
  // Shadow of the CTU of each block: intake, stage, issue, slot register
  // ---------------------------------------------------------------------------
  // A block belongs to the CTU taken last. Its CTU number then moves with the
  // sequencer's own stage handshakes, so every read is tied to a CTU that was
  // recorded at the ports.
  reg  [SW-1:0] taken_seq_reg;
  reg  [SW-1:0] released_seq_reg;
  reg  [IW-1:0] col_of_reg[0:7];
  reg  [IW-1:0] row_of_reg[0:7];

  reg           intake_reg;
  reg  [SW-1:0] intake_seq_reg;
  reg           stage_reg;
  reg  [SW-1:0] stage_seq_reg;
  reg           stage_end_reg;
  reg           issue_reg;
  reg  [SW-1:0] issue_seq_reg;
  reg           issue_end_reg;
  reg           slot_reg;
  reg  [SW-1:0] slot_seq_reg;

  always @(posedge clk) begin
    if (clear) begin
      taken_seq_reg    <= {SW{1'b0}};
      released_seq_reg <= {SW{1'b0}};
      intake_reg       <= 1'b0;
      stage_reg        <= 1'b0;
      issue_reg        <= 1'b0;
      slot_reg         <= 1'b0;
    end else begin
      if (ctu_take) taken_seq_reg <= taken_seq_reg + 1'b1;
      if (cb_release_valid) released_seq_reg <= released_seq_reg + 1'b1;
      if (ctu_take) intake_reg <= 1'b1;
      else if (blk_take && bwalk_ctu_end) intake_reg <= 1'b0;
      if (blk_take) stage_reg <= 1'b1;
      else if (stage_take) stage_reg <= 1'b0;
      if (stage_take) issue_reg <= 1'b1;
      else if (u_seq.u_issue.retire_now) issue_reg <= 1'b0;
      if (gen_take) slot_reg <= 1'b1;
      else if (cb_rd_valid) slot_reg <= 1'b0;
    end
    if (ctu_take) begin
      intake_seq_reg             <= taken_seq_reg;
      col_of_reg[taken_seq_reg]  <= ctu_col;
      row_of_reg[taken_seq_reg]  <= ctu_row;
    end
    if (blk_take) begin
      stage_seq_reg <= bwalk_seq_reg;
      stage_end_reg <= bwalk_ctu_end;
    end
    if (stage_take) begin
      issue_seq_reg <= stage_seq_reg;
      issue_end_reg <= stage_end_reg;
    end
    if (gen_take) slot_seq_reg <= issue_seq_reg;
  end

  wire [IW-1:0] read_col = col_of_reg[slot_seq_reg];
  wire [IW-1:0] read_row = row_of_reg[slot_seq_reg];
  wire [SW-1:0] release_seq = released_seq_reg;
  wire [IW-1:0] release_col = col_of_reg[release_seq];
  wire [SW-1:0] read_fill_seq = filled_seq_reg[cb_rd_slot];
  wire [SW-1:0] open_seq = released_seq_reg + {{(SW - 1) {1'b0}}, cb_release_valid};

  // ---------------------------------------------------------------------------
  // Reads lie inside the window of their CTU
  // ---------------------------------------------------------------------------
  wire [WW-1:0] read0_word = win0_rd_x[XW-1:4];
  wire [WW-1:0] read1_word = win1_rd_x[XW-1:4];

  a_read_ports: assert property (@(posedge clk)
      !check
      || (win0_rd_valid == cb_rd_valid && win1_rd_valid == (cb_rd_valid && prm_two_ref)));

  a_read_use0: assert property (@(posedge clk)
      !check || !win0_rd_valid || (win0_rd_use[0] && win0_rd_use[1] == (win0_rd_x[3:0] != 4'd0)));

  a_read_use1: assert property (@(posedge clk)
      !check || !win1_rd_valid || (win1_rd_use[0] && win1_rd_use[1] == (win1_rd_x[3:0] != 4'd0)));

  a_read_words0: assert property (@(posedge clk)
      !check || !win0_rd_valid
      || (read0_word >= word_lo(read_col) && read0_word + win0_rd_use[1] <= word_hi(read_col)));

  a_read_words1: assert property (@(posedge clk)
      !check || !win1_rd_valid
      || (read1_word >= word_lo(read_col) && read1_word + win1_rd_use[1] <= word_hi(read_col)));

  a_read_rows0: assert property (@(posedge clk)
      !check || !win0_rd_valid
      || (win0_rd_y >= row_lo(read_row) && win0_rd_y + 13'd15 <= row_hi(read_row)));

  a_read_rows1: assert property (@(posedge clk)
      !check || !win1_rd_valid
      || (win1_rd_y >= row_lo(read_row) && win1_rd_y + 13'd15 <= row_hi(read_row)));

  // ---------------------------------------------------------------------------
  // Reads only of an open CTU that has not been released
  // ---------------------------------------------------------------------------
  a_read_order: assert property (@(posedge clk)
      !check || !cb_rd_valid || (slot_reg && slot_seq_reg == open_seq));

  a_read_slot: assert property (@(posedge clk)
      !check || !cb_rd_valid
      || (cb_rd_slot == slot_seq_reg[1:0] && cb_full_reg[cb_rd_slot]
          && read_fill_seq == slot_seq_reg));

  a_read_open0: assert property (@(posedge clk)
      !check || !cb_rd_valid
      || (win0_gd_band == read_row && win0_gd_mid > word_hi(read_col)));

  a_read_open1: assert property (@(posedge clk)
      !check || !win1_rd_valid
      || (win1_gd_band == read_row && win1_gd_mid > word_hi(read_col)));

  // ---------------------------------------------------------------------------
  // Release of a CTU only after its last read
  // ---------------------------------------------------------------------------
  a_release_done: assert property (@(posedge clk)
      !check || !cb_release_valid
      || (taken_seq_reg != release_seq && !(intake_reg && intake_seq_reg == release_seq)
          && !(stage_reg && stage_seq_reg == release_seq)
          && !(issue_reg && issue_seq_reg == release_seq)
          && !(slot_reg && slot_seq_reg == release_seq)));

  a_release_slot: assert property (@(posedge clk)
      !check || !cb_release_valid || cb_release_slot == release_seq[1:0]);

  a_release_words: assert property (@(posedge clk)
      !check || !rst_n
      || (win0_gd_release == (cb_release_valid && release_col != col_last)
          && win1_gd_release == (win0_gd_release && prm_two_ref)
          && row_release == (cb_release_valid && release_col == col_last)
          && (!win0_gd_release || win0_gd_release_word == word_free(release_col))
          && (!win1_gd_release || win1_gd_release_word == word_free(release_col))));


  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  function automatic [IW-1:0] next_col(input [IW-1:0] col);
    next_col = (col == col_last) ? {IW{1'b0}} : col + 1'b1;
  endfunction

  function automatic [IW-1:0] next_row(input [IW-1:0] col, input [IW-1:0] row);
    next_row = (col == col_last) ? row + 1'b1 : row;
  endfunction

  wire [SW-1:0] in_flight = taken_seq_reg - released_seq_reg;
  wire [SW-1:0] newest_seq = taken_seq_reg - 1'b1;
  wire [IW-1:0] newest_col = col_of_reg[newest_seq];
  wire [IW-1:0] newest_row = row_of_reg[newest_seq];

  // Walk position of each CTU in flight follows the one before it
  genvar j;
  generate
    for (j = 0; j < 3; j = j + 1) begin : g_chain
      wire [SW-1:0] older = released_seq_reg + j;
      wire [SW-1:0] newer = released_seq_reg + j + 1;
      wire [IW-1:0] older_col = col_of_reg[older];
      wire [IW-1:0] older_row = row_of_reg[older];
      wire [IW-1:0] newer_col = col_of_reg[newer];
      wire [IW-1:0] newer_row = row_of_reg[newer];

      a_chain: assert property (@(posedge clk)
          !check || in_flight <= j + 1
          || (newer_col == next_col(older_col) && newer_row == next_row(older_col, older_row)
              && !(older_col == col_last && older_row == row_last)));
    end
  endgenerate

  generate
    for (j = 0; j < 4; j = j + 1) begin : g_range
      wire [SW-1:0] seq = released_seq_reg + j;
      wire [IW-1:0] col = col_of_reg[seq];
      wire [IW-1:0] row = row_of_reg[seq];

      a_range: assert property (@(posedge clk)
          !check || in_flight <= j || (col <= col_last && row <= row_last));
    end
  endgenerate

  a_in_flight: assert property (@(posedge clk) !check || in_flight <= 3'd4);

  a_walk_next: assert property (@(posedge clk)
      !check || in_flight == {SW{1'b0}}
      || (walk_done_reg ? (newest_col == col_last && newest_row == row_last)
          : (walk_col_reg == next_col(newest_col) && walk_row_reg == next_row(newest_col, newest_row))));

  a_walk_range: assert property (@(posedge clk)
      !check || walk_done_reg || (walk_col_reg <= col_last && walk_row_reg <= row_last));

  // Expected seq along the pipeline, oldest first
  wire          slot_end = u_seq.u_issue.s_release_reg;
  wire [SW-1:0] expect_slot = open_seq;
  wire [SW-1:0] expect_issue = expect_slot + {{(SW - 1) {1'b0}}, slot_reg && slot_end};
  wire [SW-1:0] expect_stage = expect_issue + {{(SW - 1) {1'b0}}, issue_reg && issue_end_reg};
  wire [SW-1:0] expect_intake = expect_stage + {{(SW - 1) {1'b0}}, stage_reg && stage_end_reg};

  a_flags: assert property (@(posedge clk)
      !check || (u_seq.ctu_valid_reg == intake_reg && u_seq.stage_valid_reg == stage_reg
          && u_seq.u_issue.blk_valid_reg == issue_reg && u_seq.u_issue.s_valid_reg == slot_reg));

  a_seq_slot: assert property (@(posedge clk) !check || !slot_reg || slot_seq_reg == expect_slot);
  a_seq_issue: assert property (@(posedge clk) !check || !issue_reg || issue_seq_reg == expect_issue);
  a_seq_stage: assert property (@(posedge clk) !check || !stage_reg || stage_seq_reg == expect_stage);
  a_seq_intake: assert property (@(posedge clk)
      !check || (intake_reg ? (intake_seq_reg == expect_intake && taken_seq_reg == expect_intake + 1'b1)
                                : taken_seq_reg == expect_intake));

  // A block loaded behind a CTU's last slot has issued nothing yet
  a_end_fresh: assert property (@(posedge clk)
      !check || !(slot_reg && slot_end && issue_reg)
      || (u_seq.u_issue.phase_reg == 3'd0 && u_seq.u_issue.cand_reg == 5'd0
          && u_seq.u_issue.tcol_reg == 3'd0 && u_seq.u_issue.trow_reg == 3'd0));

  a_release_gap: assert property (@(posedge clk)
      !check || !cb_release_valid || !(slot_reg && slot_end));

  a_end_stage: assert property (@(posedge clk)
      !check || !stage_reg || (u_seq.stage_ctu_end_reg == stage_end_reg && (intake_reg || stage_end_reg)));
  a_end_issue: assert property (@(posedge clk)
      !check || !issue_reg || (u_seq.u_issue.ctu_end_reg == issue_end_reg
          && (intake_reg || stage_reg || issue_end_reg)));
  a_end_slot: assert property (@(posedge clk)
      !check || !slot_reg || (intake_reg || stage_reg || issue_reg || slot_end));
  a_end_slot_issue: assert property (@(posedge clk)
      !check || !(slot_reg && slot_end) || !issue_reg || issue_seq_reg != slot_seq_reg);

  // Block walk and intake registers
  wire [IW-1:0] intake_col = col_of_reg[intake_seq_reg];
  wire [IW-1:0] intake_row = row_of_reg[intake_seq_reg];

  a_bwalk: assert property (@(posedge clk)
      !check || (intake_reg
          ? (bwalk_seq_reg == intake_seq_reg && bwalk_col_reg == intake_col && bwalk_row_reg == intake_row
             && u_seq.ctu_bcol_reg == bwalk_bcol_reg && u_seq.ctu_brow_reg == bwalk_brow_reg
             && bwalk_bcol_reg <= bwalk_bcol_last && bwalk_brow_reg <= bwalk_brow_last)
          : (bwalk_seq_reg == taken_seq_reg && bwalk_bcol_reg == 3'd0 && bwalk_brow_reg == 3'd0
             && (walk_done_reg || (bwalk_col_reg == walk_col_reg && bwalk_row_reg == walk_row_reg)))));

  a_intake_regs: assert property (@(posedge clk)
      !check || !intake_reg
      || (u_seq.ctu_col_reg == intake_col && u_seq.ctu_row_reg == intake_row
          && u_seq.ctu_slot_reg == intake_seq_reg[1:0]
          && u_seq.ctu_cols_last_reg == grid_last(prm_width, intake_col)
          && u_seq.ctu_rows_last_reg == grid_last({1'b0, prm_height}, intake_row)
          && u_seq.ctu_ready_word_reg == word_hi(intake_col)
          && u_seq.ctu_free_word_reg == word_free(intake_col)
          && u_seq.ctu_row_last_reg == (intake_col == col_last)
          && u_seq.ctu_last_reg == (intake_col == col_last && intake_row == row_last)));

  a_intake_number: assert property (@(posedge clk) !check || u_seq.ctu_number_reg == taken_seq_reg[1:0]);

  // Stage, issue and slot registers
  wire [IW-1:0] stage_col = col_of_reg[stage_seq_reg];
  wire [IW-1:0] stage_row = row_of_reg[stage_seq_reg];
  wire [IW-1:0] issue_col = col_of_reg[issue_seq_reg];
  wire [IW-1:0] issue_row = row_of_reg[issue_seq_reg];

  a_stage_regs: assert property (@(posedge clk)
      !check || !stage_reg
      || (u_seq.stage_col_reg == stage_col && u_seq.stage_row_reg == stage_row
          && u_seq.stage_slot_reg == stage_seq_reg[1:0]
          && u_seq.stage_free_word_reg == word_free(stage_col)
          && u_seq.stage_row_last_reg == (stage_col == col_last)
          && u_seq.stage_last_reg == (stage_col == col_last && stage_row == row_last)));

  a_issue_regs: assert property (@(posedge clk)
      !check || !issue_reg
      || (u_seq.u_issue.slot_reg == issue_seq_reg[1:0]
          && u_seq.u_issue.x_lo_reg == {1'b0, issue_col, 6'd0} + 13'd64 - {6'd0, prm_range_x}
          && u_seq.u_issue.x_hi_reg == {1'b0, issue_col, 6'd0} + 13'd112 + {6'd0, prm_range_x}
          && u_seq.u_issue.y_lo_reg == {1'b0, issue_row, 6'd0} + 13'd64 - {7'd0, prm_range_y}
          && u_seq.u_issue.y_hi_reg == {1'b0, issue_row, 6'd0} + 13'd112 + {7'd0, prm_range_y}
          && u_seq.u_issue.free_word_reg == word_free(issue_col)
          && u_seq.u_issue.ctu_row_last_reg == (issue_col == col_last)
          && u_seq.u_issue.ctu_last_reg == (issue_col == col_last && issue_row == row_last)));

  wire [XW-1:0] slot_x0 = u_seq.u_issue.s_x_reg[XW-1:0];
  wire [XW-1:0] slot_x1 = u_seq.u_issue.s_x_reg[2*XW-1:XW];
  wire [YW-1:0] slot_y0 = u_seq.u_issue.s_y_reg[YW-1:0];
  wire [YW-1:0] slot_y1 = u_seq.u_issue.s_y_reg[2*YW-1:YW];

  a_slot_regs: assert property (@(posedge clk)
      !check || !slot_reg
      || (u_seq.u_issue.s_slot_reg == slot_seq_reg[1:0]
          && u_seq.u_issue.s_free_word_reg == word_free(read_col)
          && u_seq.u_issue.s_row_last_reg == (read_col == col_last)
          && u_seq.u_issue.s_ctu_last_reg == (read_col == col_last && read_row == row_last)
          && slot_x0 >= {1'b0, read_col, 6'd0} + 13'd64 - {6'd0, prm_range_x}
          && slot_x0 <= {1'b0, read_col, 6'd0} + 13'd112 + {6'd0, prm_range_x}
          && slot_x1 >= {1'b0, read_col, 6'd0} + 13'd64 - {6'd0, prm_range_x}
          && slot_x1 <= {1'b0, read_col, 6'd0} + 13'd112 + {6'd0, prm_range_x}
          && slot_y0 >= row_lo(read_row) && slot_y0 <= {1'b0, read_row, 6'd0} + 13'd112 + {7'd0, prm_range_y}
          && slot_y1 >= row_lo(read_row) && slot_y1 <= {1'b0, read_row, 6'd0} + 13'd112 + {7'd0, prm_range_y}));

  // Releases in flight
  a_release_regs: assert property (@(posedge clk)
      !check || !cb_release_valid
      || (u_seq.u_issue.cb_slot_reg == release_seq[1:0] && u_seq.u_issue.gd_word_reg == word_free(release_col)
          && u_seq.u_issue.row_release_reg == (release_col == col_last)
          && u_seq.u_issue.gd_release_reg == ({2{release_col != col_last}} & {prm_two_ref, 1'b1})));

  a_release_quiet: assert property (@(posedge clk)
      !check || cb_release_valid
      || (u_seq.u_issue.row_release_reg == 1'b0 && u_seq.u_issue.gd_release_reg == 2'b00));

  // CTUs in flight that are open still show open
  function automatic shows(input [SW-1:0] seq);
    reg [IW-1:0] col;
    reg [IW-1:0] row;
    begin
      col = col_of_reg[seq];
      row = row_of_reg[seq];
      shows = cb_full_reg[seq[1:0]] && filled_seq_reg[seq[1:0]] == seq
          && win0_gd_band == row && win0_gd_mid > word_hi(col)
          && (!prm_two_ref || (win1_gd_band == row && win1_gd_mid > word_hi(col)));
    end
  endfunction

  wire shows_intake = shows(intake_seq_reg);
  wire shows_stage = shows(stage_seq_reg);
  wire shows_issue = shows(issue_seq_reg);
  wire shows_slot = shows(slot_seq_reg);

  a_open_intake: assert property (@(posedge clk)
      !check || !u_seq.ctu_open_reg || (intake_reg && shows_intake));
  a_open_stage: assert property (@(posedge clk) !check || !stage_reg || shows_stage);
  a_open_issue: assert property (@(posedge clk) !check || !issue_reg || shows_issue);
  a_open_slot: assert property (@(posedge clk) !check || !slot_reg || shows_slot);

  a_row_free: assert property (@(posedge clk)
      !check || !row_free_reg
      || (!u_seq.ctu_open_reg && !stage_reg && !issue_reg && !slot_reg
          && (!intake_reg || intake_row > band0_reg)
          && (intake_reg || walk_done_reg || walk_row_reg > band0_reg)));

  // Current slots hold the CTUs filled and not yet released
  wire [SW-1:0] fill_ahead = fill_seq_reg - released_seq_reg;

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_fill
      wire [SW-1:0] seq = released_seq_reg + k;
      wire [SW-1:0] filled = filled_seq_reg[seq[1:0]];

      a_fill: assert property (@(posedge clk)
          !check || (k < fill_ahead ? (cb_full_reg[seq[1:0]] && filled == seq) : !cb_full_reg[seq[1:0]]));
    end
  endgenerate

  a_fill_ahead: assert property (@(posedge clk) !check || fill_ahead <= 3'd4);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_read: cover property (@(posedge clk) check && cb_rd_valid && prm_two_ref && win1_rd_use[1]);

  c_second_block: cover property (@(posedge clk) check && cb_rd_valid && slot_reg && stage_reg && issue_reg);

  c_row_above: cover property (@(posedge clk) check && cb_rd_valid && win0_rd_y == row_lo(read_row));

  c_release: cover property (@(posedge clk) check && cb_release_valid && win1_gd_release);

  c_row_release: cover property (@(posedge clk) check && row_release);

  c_next_read: cover property (@(posedge clk) check && cb_rd_valid && released_seq_reg != 3'd0);

endmodule
