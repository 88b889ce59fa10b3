// =============================================================================
// kme_la_intra.v : lookahead intra estimate, CTU control and neighbors
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_intra (
    input  wire clk,
    input  wire rst_n,
    input  wire job_clear,
    input  wire job_stop,
    output wire idle,

    input wire                     prm_ten_bit,
    input wire [ `KME_WIDTH_W-1:0] prm_low_width,
    input wire [`KME_HEIGHT_W-1:0] prm_low_height,

    // Results half of the next CTU
    input  wire ia_valid,
    output wire ia_ready,
    input  wire ia_half,

    // Current buffer, consumer 1
    input  wire [               3:0] cb_slot_full,
    output wire                      cb_rd_valid,
    input  wire                      cb_rd_ready,
    output wire [               1:0] cb_rd_slot,
    output wire [               1:0] cb_rd_trow,
    output wire [               1:0] cb_rd_tcol,
    output wire [    `KME_TAG_W-1:0] cb_rd_tag,
    input  wire                      cb_rs_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [    `KME_TAG_W-1:0] cb_rs_tag,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`KME_TILE_BITS-1:0] cb_rs_tile,
    output wire                      cb_release_valid,
    output wire [               1:0] cb_release_slot,

    // Intra results
    output wire                            ir_valid,
    input  wire                            ir_ready,
    output wire                            ir_half,
    output wire [ `KME_LA_BLOCK_IDX_W-1:0] ir_index,
    output wire [`KME_LA_INTRA_COST_W-1:0] ir_cost,
    output wire [`KME_LA_INTRA_MODE_W-1:0] ir_mode
);

  localparam SW = `KME_SAMPLE_W;
  localparam DIM = `KME_TILE_DIM;
  localparam TILE_BITS = `KME_TILE_BITS;
  localparam ROW_BITS = 8 * SW;
  localparam CTU_N = 64;
  localparam WIDTH_W = `KME_WIDTH_W;
  localparam HEIGHT_W = `KME_HEIGHT_W;
  localparam IDX_W = `KME_LA_BLOCK_IDX_W;
  localparam COST_W = `KME_LA_INTRA_COST_W;
  localparam MODE_W = `KME_LA_INTRA_MODE_W;
  localparam FIFO_DEPTH = `KME_LA_INTRA_FIFO_DEPTH;
  localparam FIFO_W = 1 + IDX_W + COST_W + MODE_W;
  localparam LB_ADDR_W = `KME_LA_INTRA_LB_ADDR_W;
  localparam LB_BANKS = `KME_LA_INTRA_LB_BANKS;
  localparam LB_BANK_W = `KME_LA_INTRA_LB_BANK_W;
  localparam LB_W = LB_BANKS * LB_BANK_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LB_READ = 3'd1;
  localparam [2:0] ST_LOAD = 3'd2;
  localparam [2:0] ST_ROWS = 3'd3;
  localparam [2:0] ST_TROW_END = 3'd4;
  localparam [2:0] ST_LB_WRITE = 3'd5;

  genvar m;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  wire                      walk_valid;
  wire                      walk_ready;
  wire [`KME_CTU_IDX_W-1:0] walk_col;
  wire [`KME_CTU_IDX_W-1:0] walk_row;
  // The row and last flags are not needed, because each CTU's extent is
  // formed from its position and the lowres size.
  // verilator lint_off UNUSEDSIGNAL
  (* maybe_unused *)wire                      walk_row_first;
  (* maybe_unused *)wire                      walk_row_last;
  (* maybe_unused *)wire                      walk_last;
  // verilator lint_on UNUSEDSIGNAL

  kme_ctu_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (job_clear),
      .stop          (job_stop),
      .width         (prm_low_width),
      .height        (prm_low_height),
      .desc_valid    (walk_valid),
      .desc_ready    (walk_ready),
      .desc_col      (walk_col),
      .desc_row      (walk_row),
      .desc_row_first(walk_row_first),
      .desc_row_last (walk_row_last),
      .desc_last     (walk_last)
  );

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg  [             2:0] state_reg;
  reg  [             2:0] state_next;
  reg  [             1:0] next_slot_reg;
  reg  [             1:0] slot_reg;
  reg                     half_reg;
  reg  [     WIDTH_W-1:0] x0_reg;
  reg  [    HEIGHT_W-1:0] y0_reg;
  reg  [             2:0] k_last_reg;
  reg  [             1:0] t_last_reg;
  reg                     lb_write_reg;
  reg  [             1:0] t_reg;
  reg                     p_reg;
  reg  [             2:0] k_reg;
  reg  [             2:0] i_reg;
  reg  [             3:0] step_reg;
  reg  [             3:0] req_total_reg;
  reg  [             3:0] req_count_reg;
  reg  [             3:0] ret_count_reg;
  reg                     lb_rd_pending_reg;
  reg  [             3:0] lb_rd_word_reg;
  reg  [             2:0] inflight_reg;
  reg                     release_reg;

  // Neighbor stores. The tiles are one vector rather than an array, because
  // they are flops read in parallel and not a RAM.
  reg  [ 4*TILE_BITS-1:0] tile_reg;
  wire [   TILE_BITS-1:0] tiles                                                               [0:3];
  reg  [      DIM*SW-1:0] left_col_reg                                                        [0:3];
  reg  [(CTU_N+1)*SW-1:0] above_reg;
  reg  [    ROW_BITS-1:0] below_reg;

  // ---------------------------------------------------------------------------
  // CTU extent
  // ---------------------------------------------------------------------------
  wire [     WIDTH_W-1:0] walk_x0 = {{(WIDTH_W - `KME_CTU_IDX_W - 6) {1'b0}}, walk_col, 6'd0};
  wire [    HEIGHT_W-1:0] walk_y0 = {walk_row, 6'd0};
  wire [     WIDTH_W-1:0] width_rem = prm_low_width - walk_x0;
  wire [    HEIGHT_W-1:0] height_rem = prm_low_height - walk_y0;
  // Only the tile row of the last sample row is taken
  // verilator lint_off UNUSEDSIGNAL
  wire [    HEIGHT_W-1:0] height_rem_less = height_rem - {{(HEIGHT_W - 1) {1'b0}}, 1'b1};
  // verilator lint_on UNUSEDSIGNAL
  wire [             2:0] k_last_new;
  wire [             1:0] t_last_new;
  wire                    lb_write_new;

  // The lowres width is a multiple of 8, so the remainder holds whole blocks
  assign k_last_new   = (width_rem >= 13'd64) ? 3'd7 : width_rem[5:3] - 3'd1;
  assign t_last_new   = (height_rem > 12'd48) ? 2'd3 : height_rem_less[5:4];
  assign lb_write_new = height_rem > 12'd64;

  // Rows left below the CTU's top, and the block under issue
  wire [HEIGHT_W-1:0] rows_left = prm_low_height - y0_reg;
  wire [HEIGHT_W-1:0] block_top = {{(HEIGHT_W - 6) {1'b0}}, t_reg, p_reg, 3'd0};
  wire [HEIGHT_W-1:0] block_rows = rows_left - block_top;
  wire [WIDTH_W-1:0] block_left = {{(WIDTH_W - 6) {1'b0}}, k_reg, 3'd0};
  wire [WIDTH_W-1:0] block_cols = prm_low_width - x0_reg - block_left;
  wire [HEIGHT_W-1:0] trow_next_top = {{(HEIGHT_W - 6) {1'b0}}, t_reg, 4'd0} + 12'd16;
  wire [HEIGHT_W-1:0] lower_top = {{(HEIGHT_W - 6) {1'b0}}, t_reg, 4'd8};
  wire below_needed = (t_reg != 2'd3) && (rows_left > trow_next_top);
  wire lower_exists = rows_left > lower_top;

  // ---------------------------------------------------------------------------
  // Credits and handshakes
  // ---------------------------------------------------------------------------
  reg [FIFO_W-1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [1:0] fifo_wr_ptr_reg;
  reg [1:0] fifo_rd_ptr_reg;
  reg [2:0] fifo_count_reg;

  wire [3:0] reserved = {1'b0, inflight_reg} + {1'b0, fifo_count_reg};
  wire credit_ok = reserved < 4'd4;

  wire              ctu_go = (state_reg == ST_IDLE) && walk_valid && ia_valid &&
      cb_slot_full[next_slot_reg] && !job_stop && !job_clear;

  assign ia_ready   = rst_n && (state_reg == ST_IDLE) && walk_valid && cb_slot_full[next_slot_reg] &&
      !job_stop && !job_clear;
  assign walk_ready = ctu_go;

  wire rd_fire = cb_rd_valid && cb_rd_ready;
  wire load_done = (state_reg == ST_LOAD) && (req_count_reg == req_total_reg) &&
      (ret_count_reg == req_total_reg);
  wire row_go = (state_reg == ST_ROWS) && (i_reg != 3'd0 || (credit_ok && !job_stop));
  wire block_go = row_go && (i_reg == 3'd0);
  wire block_row_end = (i_reg == 3'd7) && (k_reg == k_last_reg);
  wire lb_read_go = state_reg == ST_LB_READ;
  wire lb_write_go = state_reg == ST_LB_WRITE;

  // Below-left samples from the next tile row, judged as a load starts
  wire [HEIGHT_W-1:0] trow_after_top = {{(HEIGHT_W - 6) {1'b0}}, t_reg, 4'd0} + 12'd32;
  wire below_needed_at_load;

  assign below_needed_at_load = (state_reg == ST_TROW_END) ?
      (t_reg < 2'd2) && (rows_left > trow_after_top) :
      (ctu_go ? (height_rem > 12'd16) : below_needed);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (ctu_go) begin
          state_next = (walk_y0 != {HEIGHT_W{1'b0}}) ? ST_LB_READ : ST_LOAD;
        end
      end
      ST_LB_READ: begin
        if (job_stop) begin
          state_next = ST_IDLE;
        end else if (step_reg == 4'd8) begin
          state_next = ST_LOAD;
        end
      end
      ST_LOAD: begin
        // Requests already made are finished under job_stop, so no tile is
        // left in flight when idle rises
        if (load_done) begin
          state_next = job_stop ? ST_IDLE : ST_ROWS;
        end
      end
      ST_ROWS: begin
        if (job_stop && i_reg == 3'd0) begin
          state_next = ST_IDLE;
        end else if (row_go && block_row_end && (p_reg || !lower_exists)) begin
          state_next = ST_TROW_END;
        end
      end
      ST_TROW_END: begin
        if (job_stop) begin
          state_next = ST_IDLE;
        end else if (t_reg != t_last_reg) begin
          state_next = ST_LOAD;
        end else begin
          state_next = lb_write_reg ? ST_LB_WRITE : ST_IDLE;
        end
      end
      ST_LB_WRITE: begin
        if (job_stop || step_reg == 4'd7) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      state_reg         <= ST_IDLE;
      next_slot_reg     <= 2'd0;
      slot_reg          <= 2'd0;
      half_reg          <= 1'b0;
      x0_reg            <= {WIDTH_W{1'b0}};
      y0_reg            <= {HEIGHT_W{1'b0}};
      k_last_reg        <= 3'd0;
      t_last_reg        <= 2'd0;
      lb_write_reg      <= 1'b0;
      t_reg             <= 2'd0;
      p_reg             <= 1'b0;
      k_reg             <= 3'd0;
      i_reg             <= 3'd0;
      step_reg          <= 4'd0;
      req_total_reg     <= 4'd0;
      req_count_reg     <= 4'd0;
      ret_count_reg     <= 4'd0;
      lb_rd_pending_reg <= 1'b0;
      lb_rd_word_reg    <= 4'd0;
      release_reg       <= 1'b0;
    end else begin
      state_reg         <= state_next;
      lb_rd_pending_reg <= lb_read_go;
      lb_rd_word_reg    <= step_reg;
      release_reg       <= load_done && (t_reg == t_last_reg);

      if (ctu_go) begin
        next_slot_reg <= next_slot_reg + 2'd1;
        slot_reg      <= next_slot_reg;
        half_reg      <= ia_half;
        x0_reg        <= walk_x0;
        y0_reg        <= walk_y0;
        k_last_reg    <= k_last_new;
        t_last_reg    <= t_last_new;
        lb_write_reg  <= lb_write_new;
        t_reg         <= 2'd0;
        step_reg      <= 4'd0;
      end

      // Line buffer steps
      if (lb_read_go || lb_write_go) begin
        step_reg <= step_reg + 4'd1;
      end

      // Tile reads of one tile row, and the next tile row when its first row
      // holds below-left samples
      if (state_next == ST_LOAD && state_reg != ST_LOAD) begin
        req_total_reg <= below_needed_at_load ? 4'd8 : 4'd4;
        req_count_reg <= 4'd0;
        ret_count_reg <= 4'd0;
      end else begin
        if (rd_fire) begin
          req_count_reg <= req_count_reg + 4'd1;
        end
        if (cb_rs_valid) begin
          ret_count_reg <= ret_count_reg + 4'd1;
        end
      end

      // Row issue order: row, block column, block row
      if (load_done) begin
        p_reg <= 1'b0;
        k_reg <= 3'd0;
        i_reg <= 3'd0;
      end else if (row_go) begin
        i_reg <= i_reg + 3'd1;
        if (i_reg == 3'd7) begin
          if (k_reg == k_last_reg) begin
            k_reg <= 3'd0;
            p_reg <= 1'b1;
          end else begin
            k_reg <= k_reg + 3'd1;
          end
        end
      end

      if (state_reg == ST_TROW_END && state_next == ST_LOAD) begin
        t_reg <= t_reg + 2'd1;
      end
      if (state_reg == ST_TROW_END) begin
        step_reg <= 4'd0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile reads and returns
  // ---------------------------------------------------------------------------
  wire [1:0] rs_tcol = cb_rs_tag[`KME_LA_IT_TCOL];
  wire       rs_next = cb_rs_tag[`KME_LA_IT_NEXT];

  assign cb_rd_valid = rst_n && (state_reg == ST_LOAD) && (req_count_reg != req_total_reg);
  assign cb_rd_slot = slot_reg;
  assign cb_rd_trow = req_count_reg[2] ? t_reg + 2'd1 : t_reg;
  assign cb_rd_tcol = req_count_reg[1:0];
  assign cb_rd_tag = {{(`KME_TAG_W - 3) {1'b0}}, req_count_reg[2], req_count_reg[1:0]};

  assign cb_release_valid = rst_n && release_reg;
  assign cb_release_slot = slot_reg;

  // ---------------------------------------------------------------------------
  // Line buffer, the bottom row of the CTU row above
  // ---------------------------------------------------------------------------
  // Eight samples a word. The sample at x = WL is never available, so WL / 8
  // words cover every above and above-right neighbor.
  wire [LB_ADDR_W-1:0] lb_addr = x0_reg[LB_ADDR_W+2:3] + {{(LB_ADDR_W - 4) {1'b0}}, step_reg};
  wire [     LB_W-1:0] lb_wdata;
  // verilator lint_off UNUSEDSIGNAL
  wire [     LB_W-1:0] lb_rdata;
  // verilator lint_on UNUSEDSIGNAL
  wire [   DIM*SW-1:0] lb_row = tiles[step_reg[2:1]][(DIM-1)*DIM*SW+:DIM*SW];

  assign lb_wdata = {
    {(LB_W - ROW_BITS) {1'b0}}, step_reg[0] ? lb_row[ROW_BITS+:ROW_BITS] : lb_row[ROW_BITS-1:0]
  };

  generate
    for (m = 0; m < LB_BANKS; m = m + 1) begin : g_lb
      kme_ram_sp #(
          .DEPTH (`KME_LA_INTRA_LB_WORDS),
          .WIDTH (LB_BANK_W),
          .ADDR_W(LB_ADDR_W)
      ) u_ram (
          .clk  (clk),
          .ce   (lb_read_go || lb_write_go),
          .we   (lb_write_go),
          .addr (lb_addr),
          .wdata(lb_wdata[m*LB_BANK_W+:LB_BANK_W]),
          .rdata(lb_rdata[m*LB_BANK_W+:LB_BANK_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Neighbor store writes
  // ---------------------------------------------------------------------------
  wire    [DIM*SW-1:0] right_col;
  wire    [       6:0] below_base = {4'd0, rs_tcol, 1'b0} * 7'd10;
  wire    [       9:0] lb_word_base = {6'd0, lb_rd_word_reg} * 10'd80;
  integer              c;

  generate
    for (m = 0; m < 4; m = m + 1) begin : g_tiles
      assign tiles[m] = tile_reg[m*TILE_BITS+:TILE_BITS];
    end
    for (m = 0; m < DIM; m = m + 1) begin : g_right_col
      assign right_col[m*SW+:SW] = tiles[3][(m*DIM+DIM-1)*SW+:SW];
    end
  endgenerate

  always @(posedge clk) begin
    if (cb_rs_valid) begin
      if (rs_next) begin
        below_reg[below_base+:SW]       <= cb_rs_tile[7*SW+:SW];
        below_reg[below_base+7'd10+:SW] <= cb_rs_tile[15*SW+:SW];
      end else begin
        case (rs_tcol)
          2'd0: tile_reg[0*TILE_BITS+:TILE_BITS] <= cb_rs_tile;
          2'd1: tile_reg[1*TILE_BITS+:TILE_BITS] <= cb_rs_tile;
          2'd2: tile_reg[2*TILE_BITS+:TILE_BITS] <= cb_rs_tile;
          default: tile_reg[3*TILE_BITS+:TILE_BITS] <= cb_rs_tile;
        endcase
      end
    end

    if (lb_rd_pending_reg) begin
      if (lb_rd_word_reg[3]) begin
        above_reg[CTU_N*SW+:SW] <= lb_rdata[SW-1:0];
      end else begin
        above_reg[lb_word_base+:ROW_BITS] <= lb_rdata[ROW_BITS-1:0];
      end
    end

    // Bottom row of the tile row becomes the above row of the next, and its
    // right column the left column of the next CTU
    if (state_reg == ST_TROW_END) begin
      for (c = 0; c < 4; c = c + 1) begin
        above_reg[c*DIM*SW+:DIM*SW] <= tiles[c][(DIM-1)*DIM*SW+:DIM*SW];
      end
      left_col_reg[t_reg] <= right_col;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbors of the block row under issue
  // ---------------------------------------------------------------------------
  wire [          3:0] row_in_tile = {p_reg, i_reg};
  wire [          2:0] k_before = k_reg - 3'd1;
  wire [          2:0] k_after = k_reg + 3'd1;
  wire [TILE_BITS-1:0] tile_here = tiles[k_reg[2:1]];
  wire [TILE_BITS-1:0] tile_before = tiles[k_before[2:1]];
  wire [   DIM*SW-1:0] left_trow = left_col_reg[t_reg];
  wire [       SW-1:0] left_trow_next = left_col_reg[t_reg+2'd1][SW-1:0];

  // Rows of the tiles and words of the above row, so that every variable
  // select has exactly a power of two entries
  wire [   DIM*SW-1:0] here_rows                                         [0:DIM-1];
  wire [   DIM*SW-1:0] before_rows                                       [0:DIM-1];
  wire [ ROW_BITS-1:0] above_words                                       [    0:7];
  wire [       SW-1:0] below_samples                                     [    0:7];

  generate
    for (m = 0; m < DIM; m = m + 1) begin : g_rows
      assign here_rows[m]   = tile_here[m*DIM*SW+:DIM*SW];
      assign before_rows[m] = tile_before[m*DIM*SW+:DIM*SW];
    end
    for (m = 0; m < 8; m = m + 1) begin : g_words
      assign above_words[m]   = above_reg[m*ROW_BITS+:ROW_BITS];
      assign below_samples[m] = below_reg[m*SW+:SW];
    end
  endgenerate

  wire                has_left = (x0_reg != {WIDTH_W{1'b0}}) || (k_reg != 3'd0);
  wire                has_above = (y0_reg != {HEIGHT_W{1'b0}}) || (t_reg != 2'd0) || p_reg;
  wire                ctu_top_row = (t_reg == 2'd0) && !p_reg;

  wire [ROW_BITS-1:0] cur_row;
  wire [ROW_BITS-1:0] above_row;
  wire [      SW-1:0] above_right;
  wire [ROW_BITS-1:0] left_col;
  wire [      SW-1:0] below_left;

  wire [  DIM*SW-1:0] here_row = here_rows[row_in_tile];
  wire [  DIM*SW-1:0] here_row_7 = here_rows[DIM/2-1];

  assign cur_row = k_reg[0] ? here_row[ROW_BITS+:ROW_BITS] : here_row[ROW_BITS-1:0];
  assign above_row = !p_reg ? above_words[k_reg] :
      k_reg[0] ? here_row_7[ROW_BITS+:ROW_BITS] : here_row_7[ROW_BITS-1:0];

  // Block column 7 has an above-right sample only in the CTU's top block row,
  // where it comes from the line buffer word past the CTU
  wire [       SW-1:0] after_row_7 = k_reg[0] ? tiles[k_after[2:1]][(DIM/2-1)*DIM*SW+:SW] :
      tiles[k_after[2:1]][((DIM/2-1)*DIM+8)*SW+:SW];
  wire [       SW-1:0] above_far = (k_reg == 3'd7) ? above_reg[CTU_N*SW+:SW] :
      above_words[k_after][SW-1:0];

  assign above_right = p_reg ? after_row_7 : above_far;

  generate
    for (m = 0; m < 8; m = m + 1) begin : g_left
      localparam [2:0] ROW = m;
      assign left_col[m*SW+:SW] = (k_reg != 3'd0) ? (k_reg[0] ?
          before_rows[{p_reg, ROW}][7*SW+:SW] : before_rows[{p_reg, ROW}][15*SW+:SW]) :
          p_reg ? left_trow[(8+m)*SW+:SW] : left_trow[m*SW+:SW];
    end
  endgenerate

  // The lower block row of tile row 3 has no below-left sample, so the left
  // column row past the CTU wraps to an unused sample
  wire [       SW-1:0] before_below = k_reg[0] ? before_rows[DIM/2][7*SW+:SW] :
      before_rows[DIM/2][15*SW+:SW];
  wire [SW-1:0] left_below = p_reg ? left_trow_next : left_trow[8*SW+:SW];

  assign below_left = (k_reg == 3'd0) ? left_below : p_reg ? below_samples[k_before] : before_below;

  // Availability
  wire left_avail = has_left;
  wire above_avail = has_above;
  wire above_right_avail = has_above && (block_cols > 13'd8) && ((k_reg != 3'd7) || ctu_top_row);
  wire below_left_avail = has_left && (block_rows > 12'd8) && !(t_reg == 2'd3 && p_reg);
  wire [2:0] left_last = (block_rows >= 12'd8) ? 3'd7 : block_rows[2:0] - 3'd1;
  wire row_inside = block_rows > {{(HEIGHT_W - 3) {1'b0}}, i_reg};

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  reg valid_reg;
  reg first_reg;
  reg last_reg;
  reg inside_reg;
  reg [2:0] row_reg;
  reg res_half_reg;
  reg [IDX_W-1:0] index_reg;
  reg [ROW_BITS-1:0] cur_reg;
  reg [ROW_BITS-1:0] left_reg;
  reg [ROW_BITS-1:0] above_row_reg;
  reg [SW-1:0] above_right_reg;
  reg [SW-1:0] below_left_reg;
  reg left_avail_reg;
  reg above_avail_reg;
  reg above_right_avail_reg;
  reg below_left_avail_reg;
  reg [2:0] left_last_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= row_go;
    end
  end

  always @(posedge clk) begin
    if (row_go) begin
      first_reg             <= i_reg == 3'd0;
      last_reg              <= i_reg == 3'd7;
      inside_reg            <= row_inside;
      row_reg               <= i_reg;
      res_half_reg          <= half_reg;
      index_reg             <= {t_reg, p_reg, k_reg};
      cur_reg               <= cur_row;
      left_reg              <= left_col;
      above_row_reg         <= above_row;
      above_right_reg       <= above_right;
      below_left_reg        <= below_left;
      left_avail_reg        <= left_avail;
      above_avail_reg       <= above_avail;
      above_right_avail_reg <= above_right_avail;
      below_left_avail_reg  <= below_left_avail;
      left_last_reg         <= left_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Predictions, SADs and mode
  // ---------------------------------------------------------------------------
  wire              out_valid;
  wire              out_half;
  wire [ IDX_W-1:0] out_index;
  wire [COST_W-1:0] out_cost;
  wire [MODE_W-1:0] out_mode;

  kme_la_intra_pred u_pred (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .prm_ten_bit   (prm_ten_bit),
      .in_valid      (valid_reg),
      .in_first      (first_reg),
      .in_last       (last_reg),
      .in_inside     (inside_reg),
      .in_row        (row_reg),
      .in_half       (res_half_reg),
      .in_index      (index_reg),
      .in_cur        (cur_reg),
      .in_left       (left_reg),
      .in_above      (above_row_reg),
      .in_above_right(above_right_reg),
      .in_below_left (below_left_reg),
      .in_left_avail (left_avail_reg),
      .in_above_avail(above_avail_reg),
      .in_ar_avail   (above_right_avail_reg),
      .in_bl_avail   (below_left_avail_reg),
      .in_left_last  (left_last_reg),
      .out_valid     (out_valid),
      .out_half      (out_half),
      .out_index     (out_index),
      .out_cost      (out_cost),
      .out_mode      (out_mode)
  );

  // ---------------------------------------------------------------------------
  // Result FIFO
  // ---------------------------------------------------------------------------
  // A block is issued only with a free FIFO entry reserved for it, so the
  // pipeline never stalls. Under job_stop results are dropped, so the drain
  // never waits on ir_ready.
  wire push = out_valid && !job_stop;
  wire pop = ir_valid && ir_ready;
  wire [FIFO_W-1:0] head = fifo_reg[fifo_rd_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fifo_wr_ptr_reg <= 2'd0;
      fifo_rd_ptr_reg <= 2'd0;
      fifo_count_reg  <= 3'd0;
      inflight_reg    <= 3'd0;
    end else begin
      if (job_stop) begin
        fifo_rd_ptr_reg <= fifo_wr_ptr_reg;
        fifo_count_reg  <= 3'd0;
      end else begin
        if (push) begin
          fifo_wr_ptr_reg <= fifo_wr_ptr_reg + 2'd1;
        end
        if (pop) begin
          fifo_rd_ptr_reg <= fifo_rd_ptr_reg + 2'd1;
        end
        fifo_count_reg <= fifo_count_reg + {2'd0, push} - {2'd0, pop};
      end
      inflight_reg <= inflight_reg + {2'd0, block_go} - {2'd0, out_valid};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_reg[fifo_wr_ptr_reg] <= {out_half, out_index, out_cost, out_mode};
    end
  end

  assign ir_valid = rst_n && (fifo_count_reg != 3'd0) && !job_stop;
  assign ir_half = head[FIFO_W-1];
  assign ir_index = head[COST_W+MODE_W+:IDX_W];
  assign ir_cost = head[MODE_W+:COST_W];
  assign ir_mode = head[MODE_W-1:0];

  assign idle = (state_reg == ST_IDLE) && (inflight_reg == 3'd0) && (fifo_count_reg == 3'd0);

endmodule
