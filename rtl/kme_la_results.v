// =============================================================================
// kme_la_results.v : lookahead entries, best choice, sums and map rows
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_results (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    input wire [`KME_LA_REFS_W-1:0] prm_refs,
    input wire [  `KME_WIDTH_W-1:0] prm_low_width,
    input wire [ `KME_HEIGHT_W-1:0] prm_low_height,
    input wire [              15:0] prm_tag,

    // CTU allocation from the search unit
    input  wire ctu_valid,
    output wire ctu_ready,

    // Finished searches, taken without backpressure. The entry index comes
    // from the block position, so the position bits above the CTU and the
    // cost bits above 20 are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                   done_valid,
    input wire                   done_half,
    input wire [           11:0] done_block_x,
    input wire [           11:0] done_block_y,
    input wire                   done_ref,
    input wire [`KME_MV_X_W-1:0] done_mv_x,
    input wire [`KME_MV_Y_W-1:0] done_mv_y,
    input wire [`KME_COST_W-1:0] done_cost,
    input wire [`KME_FLAG_W-1:0] done_flags,
    /* verilator lint_on UNUSEDSIGNAL */

    // The search unit's other outputs to a results unit, which the map does
    // not carry. The CTU's result count follows from the walk and REFS.
    /* verilator lint_off UNUSEDSIGNAL */
    (* maybe_unused *) input wire [  `KME_REC_IDX_W:0] ctu_nrec,
    (* maybe_unused *) input wire [`KME_REC_IDX_W-1:0] done_index,
    (* maybe_unused *) input wire [    `KME_SAD_W-1:0] done_sad,
    (* maybe_unused *) input wire [   `KME_MV_X_W-1:0] done_pmv_x,
    (* maybe_unused *) input wire [   `KME_MV_Y_W-1:0] done_pmv_y,
    /* verilator lint_on UNUSEDSIGNAL */

    // Halves to the intra estimate
    output wire ia_valid,
    input  wire ia_ready,
    output wire ia_half,

    // Intra results
    input  wire                            ir_valid,
    output wire                            ir_ready,
    input  wire                            ir_half,
    input  wire [ `KME_LA_BLOCK_IDX_W-1:0] ir_index,
    input  wire [`KME_LA_INTRA_COST_W-1:0] ir_cost,
    input  wire [`KME_LA_INTRA_MODE_W-1:0] ir_mode,

    // Map beats to the writer
    output wire                       mw_valid,
    input  wire                       mw_ready,
    output wire [ `KME_CTU_IDX_W-1:0] mw_col,
    output wire [ `KME_CTU_IDX_W-1:0] mw_row,
    output wire [                2:0] mw_brow,
    output wire [                2:0] mw_beats,
    output wire [`KME_AXI_DATA_W-1:0] mw_data,
    output wire [`KME_AXI_STRB_W-1:0] mw_strb,
    output wire                       mw_last,

    // Summary
    output wire                        sum_valid,
    output wire [`KME_LA_SUM_BITS-1:0] sum_data,

    output wire idle
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam IDX_W = `KME_LA_BLOCK_IDX_W;
  localparam ADDR_W = IDX_W + 1;
  localparam DEPTH = 1 << ADDR_W;
  localparam COST_W = `KME_LA_ENTRY_COST_W;
  localparam MV_W = 8;
  localparam FLAG_W = `KME_FLAG_W;
  localparam SEARCH_W = 2 * MV_W + FLAG_W + COST_W;
  localparam SEARCH_RAM_W = 64;
  localparam INTRA_W = `KME_LA_INTRA_COST_W + `KME_LA_INTRA_MODE_W;
  localparam ENTRY_W = `KME_LA_ENTRY_BITS;
  localparam BEAT_W = `KME_AXI_DATA_W;
  localparam STRB_W = `KME_AXI_STRB_W;
  localparam SUM_W = `KME_LA_SUM_W;
  localparam COUNT_W = 24;
  localparam CTU_W = `KME_CTU_IDX_W;
  localparam [1:0] BEAT_DEPTH = 2'd2;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  // The tag and REFS are captured at job_clear, so the summary keeps them
  // after job control has loaded the next job's word.
  reg                       stopped_reg;
  reg  [              15:0] tag_reg;
  reg  [`KME_LA_REFS_W-1:0] refs_reg;
  wire                      stop_any;
  wire                      has_ref0;
  wire                      has_ref1;

  always @(posedge clk) begin
    if (!rst_n) begin
      stopped_reg <= 1'b0;
      tag_reg     <= 16'd0;
      refs_reg    <= {`KME_LA_REFS_W{1'b0}};
    end else if (job_clear) begin
      stopped_reg <= 1'b0;
      tag_reg     <= prm_tag;
      refs_reg    <= prm_refs;
    end else if (job_stop) begin
      stopped_reg <= 1'b1;
    end
  end

  assign stop_any = job_stop || stopped_reg;
  assign has_ref0 = refs_reg != 2'd0;
  assign has_ref1 = refs_reg == 2'd2;

  // ---------------------------------------------------------------------------
  // CTU walk
  // ---------------------------------------------------------------------------
  wire             desc_valid;
  wire             desc_ready;
  wire [CTU_W-1:0] desc_col;
  wire [CTU_W-1:0] desc_row;
  // verilator lint_off UNUSEDSIGNAL
  (* maybe_unused *)wire             desc_row_first;
  (* maybe_unused *)wire             desc_row_last;
  // verilator lint_on UNUSEDSIGNAL
  wire             desc_last;

  kme_ctu_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (job_clear),
      .stop          (job_stop),
      .width         (prm_low_width),
      .height        (prm_low_height),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_col      (desc_col),
      .desc_row      (desc_row),
      .desc_row_first(desc_row_first),
      .desc_row_last (desc_row_last),
      .desc_last     (desc_last)
  );

  // ---------------------------------------------------------------------------
  // CTU size at allocation
  // ---------------------------------------------------------------------------
  // WL is a multiple of 8, so the block columns left are WL / 8 - 8 x col.
  // The block rows left round the lowres rows up to whole blocks.
  wire [9:0] cols_left;
  wire [`KME_HEIGHT_W-1:0] rows_left;
  wire [3:0] alloc_cols;
  wire [3:0] alloc_rows;
  wire [6:0] alloc_blocks;
  wire [7:0] alloc_need;

  assign cols_left = prm_low_width[`KME_WIDTH_W-1:3] - {1'b0, desc_col, 3'b000};
  assign rows_left = prm_low_height - {desc_row, 6'b00_0000};
  assign alloc_cols = (cols_left >= 10'd8) ? 4'd8 : cols_left[3:0];
  assign alloc_rows = (rows_left >= 12'd64) ? 4'd8 : {1'b0, rows_left[5:3]} + {3'd0, |rows_left[2:0]};
  assign alloc_blocks = ({7{alloc_rows[0]}} & {3'd0, alloc_cols}) +
                        ({7{alloc_rows[1]}} & {2'd0, alloc_cols, 1'b0}) +
                        ({7{alloc_rows[2]}} & {1'd0, alloc_cols, 2'b00}) +
                        ({7{alloc_rows[3]}} & {alloc_cols, 3'b000});

  // One intra result and REFS search results per block
  assign alloc_need = {1'b0, alloc_blocks} +
                      ({8{has_ref0}} & {1'b0, alloc_blocks}) +
                      ({8{has_ref1}} & {1'b0, alloc_blocks});

  // ---------------------------------------------------------------------------
  // Halves
  // ---------------------------------------------------------------------------
  reg  [      1:0] busy_reg;
  reg  [      1:0] search_open_reg;
  reg  [      1:0] intra_open_reg;
  reg  [      1:0] last_ctu_reg;
  reg  [CTU_W-1:0] col_reg         [0:1];
  reg  [CTU_W-1:0] row_reg         [0:1];
  reg  [      3:0] cols_reg        [0:1];
  reg  [      3:0] rows_reg        [0:1];
  reg  [      7:0] left_reg        [0:1];
  reg              alloc_half_reg;
  reg              ctu_half_reg;
  reg              ia_half_reg;

  wire             alloc_fire;
  wire             ctu_fire;
  wire             ia_fire;
  wire [      1:0] half_complete;

  // While the job stops, a CTU that the search still offers is taken without
  // a half, because the search drains only once its offers are accepted.
  assign desc_ready = !busy_reg[alloc_half_reg] && !stop_any;
  assign alloc_fire = desc_valid && desc_ready;
  assign ctu_ready = (search_open_reg[ctu_half_reg] || stop_any) && rst_n;
  assign ctu_fire = ctu_valid && ctu_ready;
  assign ia_valid = intra_open_reg[ia_half_reg] && rst_n;
  assign ia_half = ia_half_reg;
  assign ia_fire = ia_valid && ia_ready;

  // A CTU is complete once both units have taken it and every result is in.
  assign half_complete[0] = busy_reg[0] && !search_open_reg[0] && !intra_open_reg[0] &&
      left_reg[0] == 8'd0;
  assign half_complete[1] = busy_reg[1] && !search_open_reg[1] && !intra_open_reg[1] &&
      left_reg[1] == 8'd0;

  // ---------------------------------------------------------------------------
  // Result inputs
  // ---------------------------------------------------------------------------
  // A finished search is registered and written in the next cycle, which
  // always owns its reference's RAM. An intra result waits in its register
  // while a map read holds the intra RAM.
  reg                 s_valid_reg;
  reg                 s_ref_reg;
  reg  [  ADDR_W-1:0] s_addr_reg;
  reg  [SEARCH_W-1:0] s_word_reg;
  reg                 i_valid_reg;
  reg  [  ADDR_W-1:0] i_addr_reg;
  reg  [ INTRA_W-1:0] i_word_reg;

  wire                read_fire;
  wire                i_write;

  assign i_write  = i_valid_reg && !read_fire;
  assign ir_ready = (!i_valid_reg || i_write) && rst_n;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s_valid_reg <= 1'b0;
      i_valid_reg <= 1'b0;
    end else begin
      s_valid_reg <= done_valid;
      if (ir_valid && ir_ready) begin
        i_valid_reg <= 1'b1;
      end else if (i_write) begin
        i_valid_reg <= 1'b0;
      end
    end
  end

  // Costs reach at most 196,542, so the low 20 bits hold them. The vertical
  // vector is sign-extended to the entry's 8 bits.
  always @(posedge clk) begin
    if (done_valid) begin
      s_ref_reg <= done_ref;
      s_addr_reg <= {done_half, done_block_y[5:3], done_block_x[5:3]};
      s_word_reg <= {
        done_mv_y[`KME_MV_Y_W-1], done_mv_y, done_mv_x, done_flags, done_cost[COST_W-1:0]
      };
    end
    if (ir_valid && ir_ready) begin
      i_addr_reg <= {ir_half, ir_index};
      i_word_reg <= {ir_mode, ir_cost};
    end
  end

  // ---------------------------------------------------------------------------
  // Half bookkeeping
  // ---------------------------------------------------------------------------
  reg [7:0] left_next[0:1];
  integer h;

  always @(*) begin
    for (h = 0; h < 2; h = h + 1) begin
      left_next[h] = left_reg[h] - {7'd0, s_valid_reg && s_addr_reg[ADDR_W-1] == h[0]} -
          {7'd0, i_write && i_addr_reg[ADDR_W-1] == h[0]};
    end
  end

  wire beat_taken;
  wire beat_frees;
  wire beat_half;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      busy_reg        <= 2'b00;
      search_open_reg <= 2'b00;
      intra_open_reg  <= 2'b00;
      last_ctu_reg    <= 2'b00;
      alloc_half_reg  <= 1'b0;
      ctu_half_reg    <= 1'b0;
      ia_half_reg     <= 1'b0;
      left_reg[0]     <= 8'd0;
      left_reg[1]     <= 8'd0;
    end else begin
      left_reg[0] <= left_next[0];
      left_reg[1] <= left_next[1];
      if (beat_taken && beat_frees) begin
        busy_reg[beat_half] <= 1'b0;
      end
      if (ctu_fire) begin
        search_open_reg[ctu_half_reg] <= 1'b0;
        ctu_half_reg                  <= !ctu_half_reg;
      end
      if (ia_fire) begin
        intra_open_reg[ia_half_reg] <= 1'b0;
        ia_half_reg                 <= !ia_half_reg;
      end
      if (alloc_fire) begin
        busy_reg[alloc_half_reg]        <= 1'b1;
        search_open_reg[alloc_half_reg] <= 1'b1;
        intra_open_reg[alloc_half_reg]  <= 1'b1;
        last_ctu_reg[alloc_half_reg]    <= desc_last;
        left_reg[alloc_half_reg]        <= alloc_need;
        alloc_half_reg                  <= !alloc_half_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_fire) begin
      col_reg[alloc_half_reg]  <= desc_col;
      row_reg[alloc_half_reg]  <= desc_row;
      cols_reg[alloc_half_reg] <= alloc_cols;
      rows_reg[alloc_half_reg] <= alloc_rows;
    end
  end

  // ---------------------------------------------------------------------------
  // Map reads
  // ---------------------------------------------------------------------------
  // Complete CTUs are read in walk order, one entry a cycle in block-row
  // order. The first read of each beat reserves its place in the beat FIFO,
  // and a read yields to a search write, which has no backpressure.
  reg        send_half_reg;
  reg  [2:0] send_brow_reg;
  reg  [2:0] send_bcol_reg;
  reg  [1:0] reserved_reg;

  wire       send_ready;
  wire       send_first;
  wire       send_row_end;
  wire       send_ctu_end;
  wire [3:0] send_cols;
  wire [3:0] send_rows;

  assign send_cols = cols_reg[send_half_reg];
  assign send_rows = rows_reg[send_half_reg];
  assign send_ready = half_complete[send_half_reg] && !stop_any;
  assign send_first = !send_bcol_reg[0];
  assign send_row_end = {1'b0, send_bcol_reg} == send_cols - 4'd1;
  assign send_ctu_end = send_row_end && {1'b0, send_brow_reg} == send_rows - 4'd1;
  assign read_fire = send_ready && !s_valid_reg && (!send_first || reserved_reg < BEAT_DEPTH);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      send_half_reg <= 1'b0;
      send_brow_reg <= 3'd0;
      send_bcol_reg <= 3'd0;
      reserved_reg  <= 2'd0;
    end else begin
      reserved_reg <= reserved_reg + {1'b0, read_fire && send_first} - {1'b0, beat_taken};
      if (read_fire) begin
        if (send_ctu_end) begin
          send_half_reg <= !send_half_reg;
          send_brow_reg <= 3'd0;
          send_bcol_reg <= 3'd0;
        end else if (send_row_end) begin
          send_brow_reg <= send_brow_reg + 3'd1;
          send_bcol_reg <= 3'd0;
        end else begin
          send_bcol_reg <= send_bcol_reg + 3'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry RAMs
  // ---------------------------------------------------------------------------
  // One RAM per reference on the 128x64 macro, and the intra fields in a
  // flop array, so that a search write and an intra write never meet.
  wire [      ADDR_W-1:0] read_addr;
  // The macro is wider than a reference's fields, so its top bits stay zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [SEARCH_RAM_W-1:0] ref0_rdata;
  wire [SEARCH_RAM_W-1:0] ref1_rdata;
  // verilator lint_on UNUSEDSIGNAL
  wire [     INTRA_W-1:0] intra_rdata;
  wire                    ref0_write;
  wire                    ref1_write;

  assign read_addr  = {send_half_reg, send_brow_reg, send_bcol_reg};
  assign ref0_write = s_valid_reg && !s_ref_reg;
  assign ref1_write = s_valid_reg && s_ref_reg;

  kme_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (SEARCH_RAM_W),
      .ADDR_W(ADDR_W)
  ) u_ref0_ram (
      .clk  (clk),
      .ce   (ref0_write || read_fire),
      .we   (ref0_write),
      .addr (ref0_write ? s_addr_reg : read_addr),
      .wdata({{(SEARCH_RAM_W - SEARCH_W) {1'b0}}, s_word_reg}),
      .rdata(ref0_rdata)
  );

  kme_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (SEARCH_RAM_W),
      .ADDR_W(ADDR_W)
  ) u_ref1_ram (
      .clk  (clk),
      .ce   (ref1_write || read_fire),
      .we   (ref1_write),
      .addr (ref1_write ? s_addr_reg : read_addr),
      .wdata({{(SEARCH_RAM_W - SEARCH_W) {1'b0}}, s_word_reg}),
      .rdata(ref1_rdata)
  );

  kme_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (INTRA_W),
      .ADDR_W(ADDR_W)
  ) u_intra_ram (
      .clk  (clk),
      .ce   (i_write || read_fire),
      .we   (i_write),
      .addr (i_write ? i_addr_reg : read_addr),
      .wdata(i_word_reg),
      .rdata(intra_rdata)
  );

  // ---------------------------------------------------------------------------
  // Entry and best choice
  // ---------------------------------------------------------------------------
  reg       d_valid_reg;
  reg       d_half_reg;
  reg [2:0] d_brow_reg;
  reg       d_upper_reg;
  reg       d_row_end_reg;
  reg       d_ctu_end_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= read_fire;
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      d_half_reg    <= send_half_reg;
      d_brow_reg    <= send_brow_reg;
      d_upper_reg   <= send_bcol_reg[0];
      d_row_end_reg <= send_row_end;
      d_ctu_end_reg <= send_ctu_end;
    end
  end

  // A reference that the job lacks reads as all-ones cost with zero flags and
  // vector, which also keeps it from winning against the intra cost.
  wire [SEARCH_W-1:0] ref0_word;
  wire [SEARCH_W-1:0] ref1_word;
  wire [  COST_W-1:0] ref0_cost;
  wire [  COST_W-1:0] ref1_cost;
  wire [  COST_W-1:0] intra_cost;
  wire                pick_ref0;
  wire                pick_ref1;
  reg  [ ENTRY_W-1:0] entry;

  assign ref0_word = has_ref0 ? ref0_rdata[SEARCH_W-1:0] :
      {{(SEARCH_W - COST_W) {1'b0}}, `KME_LA_ENTRY_COST_NONE};
  assign ref1_word = has_ref1 ? ref1_rdata[SEARCH_W-1:0] :
      {{(SEARCH_W - COST_W) {1'b0}}, `KME_LA_ENTRY_COST_NONE};
  assign ref0_cost = ref0_word[COST_W-1:0];
  assign ref1_cost = ref1_word[COST_W-1:0];
  assign intra_cost = {
    {(COST_W - `KME_LA_INTRA_COST_W) {1'b0}}, intra_rdata[`KME_LA_INTRA_COST_W-1:0]
  };

  // Tie order reference 0, reference 1, intra
  assign pick_ref0 = ref0_cost <= ref1_cost && ref0_cost <= intra_cost;
  assign pick_ref1 = !pick_ref0 && ref1_cost <= intra_cost;

  always @(*) begin
    entry = {ENTRY_W{1'b0}};
    entry[`KME_LE_REF0_COST] = ref0_cost;
    entry[`KME_LE_REF0_CAP] = ref0_word[COST_W+`KME_FLAG_CAP];
    entry[`KME_LE_REF0_EDGE] = ref0_word[COST_W+`KME_FLAG_EDGE];
    entry[`KME_LE_REF0_EARLY] = ref0_word[COST_W+`KME_FLAG_EARLY];
    entry[`KME_LE_REF0_MV_X] = ref0_word[COST_W+FLAG_W+:MV_W];
    entry[`KME_LE_REF0_MV_Y] = ref0_word[COST_W+FLAG_W+MV_W+:MV_W];
    entry[`KME_LE_REF1_COST] = ref1_cost;
    entry[`KME_LE_REF1_CAP] = ref1_word[COST_W+`KME_FLAG_CAP];
    entry[`KME_LE_REF1_EDGE] = ref1_word[COST_W+`KME_FLAG_EDGE];
    entry[`KME_LE_REF1_EARLY] = ref1_word[COST_W+`KME_FLAG_EARLY];
    entry[`KME_LE_REF1_MV_X] = ref1_word[COST_W+FLAG_W+:MV_W];
    entry[`KME_LE_REF1_MV_Y] = ref1_word[COST_W+FLAG_W+MV_W+:MV_W];
    entry[`KME_LE_INTRA_COST] = intra_cost;
    entry[`KME_LE_INTRA_MODE] = intra_rdata[INTRA_W-1-:`KME_LA_INTRA_MODE_W];
    entry[`KME_LE_BEST_COST] = pick_ref0 ? ref0_cost : pick_ref1 ? ref1_cost : intra_cost;
    entry[`KME_LE_BEST]         = pick_ref0 ? `KME_LA_BEST_REF0 :
                                  pick_ref1 ? `KME_LA_BEST_REF1 : `KME_LA_BEST_INTRA;
  end

  reg               e_valid_reg;
  reg               e_half_reg;
  reg [        2:0] e_brow_reg;
  reg               e_upper_reg;
  reg               e_row_end_reg;
  reg               e_ctu_end_reg;
  reg [ENTRY_W-1:0] e_entry_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (d_valid_reg) begin
      e_half_reg    <= d_half_reg;
      e_brow_reg    <= d_brow_reg;
      e_upper_reg   <= d_upper_reg;
      e_row_end_reg <= d_row_end_reg;
      e_ctu_end_reg <= d_ctu_end_reg;
      e_entry_reg   <= entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums
  // ---------------------------------------------------------------------------
  reg [  SUM_W-1:0] intra_sum_reg;
  reg [  SUM_W-1:0] ref0_sum_reg;
  reg [  SUM_W-1:0] ref1_sum_reg;
  reg [  SUM_W-1:0] best_sum_reg;
  reg [COUNT_W-1:0] blocks_reg;
  reg [COUNT_W-1:0] intra_blocks_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      intra_sum_reg    <= {SUM_W{1'b0}};
      ref0_sum_reg     <= {SUM_W{1'b0}};
      ref1_sum_reg     <= {SUM_W{1'b0}};
      best_sum_reg     <= {SUM_W{1'b0}};
      blocks_reg       <= {COUNT_W{1'b0}};
      intra_blocks_reg <= {COUNT_W{1'b0}};
    end else if (e_valid_reg) begin
      intra_sum_reg <= intra_sum_reg + {{(SUM_W - COST_W) {1'b0}}, e_entry_reg[`KME_LE_INTRA_COST]};
      if (has_ref0) begin
        ref0_sum_reg <= ref0_sum_reg + {{(SUM_W - COST_W) {1'b0}}, e_entry_reg[`KME_LE_REF0_COST]};
      end
      if (has_ref1) begin
        ref1_sum_reg <= ref1_sum_reg + {{(SUM_W - COST_W) {1'b0}}, e_entry_reg[`KME_LE_REF1_COST]};
      end
      best_sum_reg <= best_sum_reg + {{(SUM_W - COST_W) {1'b0}}, e_entry_reg[`KME_LE_BEST_COST]};
      blocks_reg   <= blocks_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      if (e_entry_reg[`KME_LE_BEST] == `KME_LA_BEST_INTRA) begin
        intra_blocks_reg <= intra_blocks_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  // An even entry waits in the lower half until its odd neighbor arrives,
  // unless it ends a row of an odd number of entries.
  reg  [ENTRY_W-1:0] lower_reg;
  wire               push;
  wire               push_lone;
  wire [ BEAT_W-1:0] push_data;

  assign push      = e_valid_reg && (e_upper_reg || e_row_end_reg);
  assign push_lone = !e_upper_reg;
  assign push_data = e_upper_reg ? {e_entry_reg, lower_reg} : {{ENTRY_W{1'b0}}, e_entry_reg};

  always @(posedge clk) begin
    if (e_valid_reg && !e_upper_reg) begin
      lower_reg <= e_entry_reg;
    end
  end

  reg  [    BEAT_W-1:0] fifo_data_reg  [0:BEAT_DEPTH-1];
  reg  [BEAT_DEPTH-1:0] fifo_lone_reg;
  reg  [BEAT_DEPTH-1:0] fifo_last_reg;
  reg  [BEAT_DEPTH-1:0] fifo_frees_reg;
  reg  [BEAT_DEPTH-1:0] fifo_half_reg;
  reg  [           2:0] fifo_brow_reg  [0:BEAT_DEPTH-1];
  reg                   fifo_wr_reg;
  reg                   fifo_rd_reg;
  reg  [           1:0] fifo_count_reg;
  wire [           3:0] beat_cols;

  assign beat_taken = mw_valid && mw_ready;
  assign beat_frees = fifo_frees_reg[fifo_rd_reg];
  assign beat_half  = fifo_half_reg[fifo_rd_reg];
  assign beat_cols  = cols_reg[beat_half];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fifo_wr_reg    <= 1'b0;
      fifo_rd_reg    <= 1'b0;
      fifo_count_reg <= 2'd0;
    end else begin
      fifo_count_reg <= fifo_count_reg + {1'b0, push} - {1'b0, beat_taken};
      if (push) begin
        fifo_wr_reg <= !fifo_wr_reg;
      end
      if (beat_taken) begin
        fifo_rd_reg <= !fifo_rd_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_data_reg[fifo_wr_reg]  <= push_data;
      fifo_lone_reg[fifo_wr_reg]  <= push_lone;
      fifo_last_reg[fifo_wr_reg]  <= e_row_end_reg;
      fifo_frees_reg[fifo_wr_reg] <= e_ctu_end_reg;
      fifo_half_reg[fifo_wr_reg]  <= e_half_reg;
      fifo_brow_reg[fifo_wr_reg]  <= e_brow_reg;
    end
  end

  // The half of a beat stays held until the CTU's last beat is taken, so its
  // position and size are read from the half.
  assign mw_valid = fifo_count_reg != 2'd0 && rst_n;
  assign mw_col = col_reg[beat_half];
  assign mw_row = row_reg[beat_half];
  assign mw_brow = fifo_brow_reg[fifo_rd_reg];
  assign mw_beats = beat_cols[3:1] + {2'd0, beat_cols[0]};
  assign mw_data = fifo_data_reg[fifo_rd_reg];
  assign mw_strb  = fifo_lone_reg[fifo_rd_reg] ? {{(STRB_W / 2) {1'b0}}, {(STRB_W / 2) {1'b1}}} :
      {STRB_W{1'b1}};
  assign mw_last = fifo_last_reg[fifo_rd_reg];

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  reg                        sum_valid_reg;
  reg [`KME_LA_SUM_BITS-1:0] summary;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      sum_valid_reg <= 1'b0;
    end else if (beat_taken && beat_frees && last_ctu_reg[beat_half]) begin
      sum_valid_reg <= 1'b1;
    end
  end

  always @(*) begin
    summary                       = {`KME_LA_SUM_BITS{1'b0}};
    summary[`KME_LS_INTRA_SUM]    = intra_sum_reg;
    summary[`KME_LS_TAG]          = tag_reg;
    summary[`KME_LS_STATUS]       = `KME_ST_DONE;
    summary[`KME_LS_REFS]         = refs_reg;
    summary[`KME_LS_VALID]        = 1'b1;
    summary[`KME_LS_REF0_SUM]     = ref0_sum_reg;
    summary[`KME_LS_BLOCKS]       = blocks_reg;
    summary[`KME_LS_REF1_SUM]     = ref1_sum_reg;
    summary[`KME_LS_INTRA_BLOCKS] = intra_blocks_reg;
    summary[`KME_LS_BEST_SUM]     = best_sum_reg;
  end

  assign sum_valid = sum_valid_reg;
  assign sum_data = summary;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // A stopped job leaves its halves, its partial beat and its beat FIFO to
  // job_clear, because the writer takes nothing more.
  assign idle = !s_valid_reg && !i_valid_reg && !d_valid_reg && !e_valid_reg &&
      (stop_any || (busy_reg == 2'b00 && !desc_valid));

endmodule
