// =============================================================================
// kme_search_issue.v : point issue, window port arbitration, SAD operands
// =============================================================================
`include "kme_defs.vh"

module kme_search_issue (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       job_clear,
    input wire                       mode_stream,
    input wire                       mode_quad,
    input wire [`KME_TABLE_BITS-1:0] prm_cost_table,

    // Context points
    input  wire [          `KME_CTX_N-1:0] ctx_ref,
    input  wire [          `KME_CTX_N-1:0] pt_valid,
    input  wire [          `KME_CTX_N-1:0] pt_win,
    input  wire [`KME_CTX_N*`KME_XE_W-1:0] pt_x,
    input  wire [`KME_CTX_N*`KME_YE_W-1:0] pt_y,
    input  wire [        `KME_CTX_N*2-1:0] pt_use,
    input  wire [        `KME_CTX_N*6-1:0] pt_abs_x,
    input  wire [        `KME_CTX_N*6-1:0] pt_abs_y,
    input  wire [        `KME_CTX_N*3-1:0] pt_k,
    input  wire [        `KME_CTX_N*4-1:0] pt_tiles,
    input  wire [        `KME_CTX_N*2-1:0] pt_quad,
    input  wire [        `KME_CTX_N*2-1:0] pt_slot,
    input  wire [        `KME_CTX_N*2-1:0] pt_trow,
    input  wire [        `KME_CTX_N*2-1:0] pt_tcol,
    output wire [          `KME_CTX_N-1:0] pt_grant,

    // Context neighborhood reads
    input  wire [          `KME_CTX_N-1:0] ld_valid,
    input  wire [`KME_CTX_N*`KME_XE_W-1:0] ld_x,
    input  wire [`KME_CTX_N*`KME_YE_W-1:0] ld_y,
    input  wire [        `KME_CTX_N*2-1:0] ld_use,
    input  wire [          `KME_CTX_N-1:0] ld_qx,
    input  wire [          `KME_CTX_N-1:0] ld_qy,
    output wire [          `KME_CTX_N-1:0] ld_grant,

    // Window read ports, reference 0 in the low half
    input  wire [                 1:0] win_rd_ready,
    output wire [                 1:0] win_rd_valid,
    output wire [     2*`KME_XE_W-1:0] win_rd_x,
    output wire [     2*`KME_YE_W-1:0] win_rd_y,
    output wire [                 3:0] win_rd_use,
    output wire [    2*`KME_TAG_W-1:0] win_rd_tag,
    input  wire [2*`KME_TILE_BITS-1:0] win_rs_tile,

    // Current CTU buffer reads of a tile stream
    output wire                      cb_valid,
    input  wire                      cb_ready,
    output wire [               1:0] cb_slot,
    output wire [               1:0] cb_trow,
    output wire [               1:0] cb_tcol,
    output wire [    `KME_TAG_W-1:0] cb_tag,
    input  wire [`KME_TILE_BITS-1:0] cb_rs_tile,

    // Operand sources
    input wire [`KME_CTX_N*`KME_TILE_BITS-1:0] cur_tile,
    input wire [`KME_CTX_N*`KME_TILE_BITS-1:0] reuse_tile,
    input wire [            `KME_CTX_N*16-1:0] col_valid,
    input wire [            `KME_CTX_N*16-1:0] row_valid,

    // SAD array operands
    output wire                      sad_valid,
    output wire                      sad_first,
    output wire                      sad_last,
    output wire                      sad_quad_en,
    output wire [               1:0] sad_quad,
    output wire [`KME_TILE_BITS-1:0] sad_cur,
    output wire [`KME_TILE_BITS-1:0] sad_ref,
    output wire [   `KME_TILE_N-1:0] sad_mask,
    output wire [  `KME_VCOST_W-1:0] sad_vcost,
    output wire [    `KME_TAG_W-1:0] sad_tag
);

  localparam N = `KME_CTX_N;
  localparam CW = `KME_CTX_W;
  localparam XW = `KME_XE_W;
  localparam YW = `KME_YE_W;
  localparam TW = `KME_TAG_W;
  localparam TB = `KME_TILE_BITS;

  // ---------------------------------------------------------------------------
  // Round-robin pick
  // ---------------------------------------------------------------------------
  function [N-1:0] rr_pick;
    input [N-1:0] request;
    input [CW-1:0] first;
    integer          step;
    reg     [CW-1:0] index;
    reg              found;
    begin
      rr_pick = {N{1'b0}};
      found   = 1'b0;
      for (step = 0; step < N; step = step + 1) begin
        index = first + step[CW-1:0];
        if (!found && request[index]) begin
          rr_pick[index] = 1'b1;
          found          = 1'b1;
        end
      end
    end
  endfunction

  function [CW-1:0] encode;
    input [N-1:0] onehot;
    integer index;
    begin
      encode = {CW{1'b0}};
      for (index = 0; index < N; index = index + 1) begin
        if (onehot[index]) encode = encode | index[CW-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-context views of the flat buses
  // ---------------------------------------------------------------------------
  wire [XW-1:0] pt_x_of    [0:N-1];
  wire [YW-1:0] pt_y_of    [0:N-1];
  wire [   1:0] pt_use_of  [0:N-1];
  wire [   5:0] pt_abs_x_of[0:N-1];
  wire [   5:0] pt_abs_y_of[0:N-1];
  wire [   2:0] pt_k_of    [0:N-1];
  wire [   1:0] tiles_x_of [0:N-1];
  wire [   1:0] tiles_y_of [0:N-1];
  wire [   1:0] quad_of    [0:N-1];
  wire [   1:0] slot_of    [0:N-1];
  wire [   1:0] trow_of    [0:N-1];
  wire [   1:0] tcol_of    [0:N-1];
  wire [XW-1:0] ld_x_of    [0:N-1];
  wire [YW-1:0] ld_y_of    [0:N-1];
  wire [   1:0] ld_use_of  [0:N-1];
  wire [TB-1:0] cur_of     [0:N-1];
  wire [TB-1:0] reuse_of   [0:N-1];
  wire [  15:0] cols_of    [0:N-1];
  wire [  15:0] rows_of    [0:N-1];
  wire [TB-1:0] win_tile_of[  0:1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_view
      assign pt_x_of[g]     = pt_x[g*XW+:XW];
      assign pt_y_of[g]     = pt_y[g*YW+:YW];
      assign pt_use_of[g]   = pt_use[g*2+:2];
      assign pt_abs_x_of[g] = pt_abs_x[g*6+:6];
      assign pt_abs_y_of[g] = pt_abs_y[g*6+:6];
      assign pt_k_of[g]     = pt_k[g*3+:3];
      assign tiles_x_of[g]  = pt_tiles[g*4+:2];
      assign tiles_y_of[g]  = pt_tiles[g*4+2+:2];
      assign quad_of[g]     = pt_quad[g*2+:2];
      assign slot_of[g]     = pt_slot[g*2+:2];
      assign trow_of[g]     = pt_trow[g*2+:2];
      assign tcol_of[g]     = pt_tcol[g*2+:2];
      assign ld_x_of[g]     = ld_x[g*XW+:XW];
      assign ld_y_of[g]     = ld_y[g*YW+:YW];
      assign ld_use_of[g]   = ld_use[g*2+:2];
      assign cur_of[g]      = cur_tile[g*TB+:TB];
      assign reuse_of[g]    = reuse_tile[g*TB+:TB];
      assign cols_of[g]     = col_valid[g*16+:16];
      assign rows_of[g]     = row_valid[g*16+:16];
    end
  endgenerate

  assign win_tile_of[0] = win_rs_tile[0+:TB];
  assign win_tile_of[1] = win_rs_tile[TB+:TB];

  // ---------------------------------------------------------------------------
  // Issue grant
  // ---------------------------------------------------------------------------
  // A window-sourced point goes only in a cycle where its port is ready, so
  // the read transfers in the issue cycle. After a point has taken a port
  // while a neighborhood read of the same reference waited, the port belongs
  // to the reads until one of them is granted, so loads and points alternate.
  wire               stream = mode_stream;

  reg     [  CW-1:0] issue_first_reg;
  reg     [2*CW-1:0] load_first_reg;
  reg     [     1:0] load_turn_reg;
  reg     [   N-1:0] issue_request;
  reg     [   N-1:0] load_request         [0:1];
  reg     [   N-1:0] load_grant           [0:1];
  reg     [     1:0] load_pending;
  reg     [     1:0] issue_port;
  integer            c;
  integer            r;
  integer            o;

  always @* begin
    for (c = 0; c < N; c = c + 1) begin
      issue_request[c] = !stream && pt_valid[c] &&
                         (!pt_win[c] || (win_rd_ready[ctx_ref[c]] && !load_turn_reg[ctx_ref[c]]));
    end
  end

  // Points go oldest first. A context becomes the youngest when its point is
  // granted or while it has none, so a point held back by its port or turn
  // keeps its place and waits for at most the three points older than it.
  reg [N*N-1:0] older_reg;
  reg [  N-1:0] point_grant;
  reg [  N-1:0] point_young;

  always @* begin
    for (c = 0; c < N; c = c + 1) begin
      point_grant[c] = issue_request[c];
      for (o = 0; o < N; o = o + 1) begin
        if (o != c && issue_request[o] && !older_reg[c*N+o]) point_grant[c] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (c = 0; c < N; c = c + 1) begin
        for (o = 0; o < N; o = o + 1) older_reg[c*N+o] <= (c < o);
      end
    end else begin
      for (c = 0; c < N; c = c + 1) begin
        for (o = 0; o < N; o = o + 1) begin
          if (point_young[c] && !point_young[o]) older_reg[c*N+o] <= 1'b0;
          else if (point_young[o] && !point_young[c]) older_reg[c*N+o] <= 1'b1;
          else if (point_young[c] && point_young[o]) older_reg[c*N+o] <= (c < o);
        end
      end
    end
  end

  always @* begin
    for (c = 0; c < N; c = c + 1) point_young[c] = !pt_valid[c] || point_grant[c];
  end

  wire [CW-1:0] point_ctx = encode(point_grant);
  wire point_valid = (point_grant != {N{1'b0}});

  // ---------------------------------------------------------------------------
  // Tile streams of large blocks
  // ---------------------------------------------------------------------------
  // One context owns the stream until the last tile of its point has gone,
  // so tiles of two points never meet in the accumulator. Bubbles come only
  // from a window port or the current CTU buffer that is not ready. The
  // owner is chosen a cycle ahead, because the buffer's ready depends on the
  // slot that the read names.
  reg owner_valid_reg;
  reg [CW-1:0] owner_reg;
  reg [1:0] tile_x_reg;
  reg [1:0] tile_y_reg;

  wire owner_ref = ctx_ref[owner_reg];
  wire tile_last_x = (tile_x_reg == tiles_x_of[owner_reg]);
  wire tile_last_y = (tile_y_reg == tiles_y_of[owner_reg]);
  wire          stream_go = stream && owner_valid_reg && pt_valid[owner_reg] &&
                            win_rd_ready[owner_ref] && cb_ready;
  wire stream_end = stream_go && tile_last_x && tile_last_y;
  wire [N-1:0] owner_onehot = {{(N - 1) {1'b0}}, 1'b1} << owner_reg;
  wire [N-1:0] owner_grant = stream_end ? owner_onehot : {N{1'b0}};
  wire owner_free = !owner_valid_reg || stream_end;
  wire [N-1:0] owner_request = pt_valid & ~owner_grant;
  wire [N-1:0] owner_pick = rr_pick(owner_request, issue_first_reg);
  wire owner_take = stream && owner_free && (owner_request != {N{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      owner_valid_reg <= 1'b0;
      owner_reg       <= {CW{1'b0}};
      tile_x_reg      <= 2'd0;
      tile_y_reg      <= 2'd0;
    end else begin
      if (owner_free) owner_valid_reg <= owner_take;
      if (owner_take) owner_reg <= encode(owner_pick);
      if (stream_go) begin
        tile_x_reg <= tile_last_x ? 2'd0 : tile_x_reg + 2'd1;
        if (tile_last_x) tile_y_reg <= tile_last_y ? 2'd0 : tile_y_reg + 2'd1;
      end
    end
  end

  wire [ N-1:0] issue_grant = stream ? owner_grant : point_grant;
  wire [CW-1:0] issue_ctx = stream ? owner_reg : point_ctx;
  wire          issue_valid = stream ? stream_go : point_valid;
  wire          issue_first = !stream || (tile_x_reg == 2'd0 && tile_y_reg == 2'd0);
  wire          issue_last_x = !stream || tile_last_x;
  wire          issue_last_y = !stream || tile_last_y;

  // Stream reads are formed from registers alone and take the window ports
  // through the last select, so single-tile points keep their read path.
  wire [XW-1:0] stream_x = pt_x_of[owner_reg] + {{(XW - 6) {1'b0}}, tile_x_reg, 4'd0};
  wire [YW-1:0] stream_y = pt_y_of[owner_reg] + {{(YW - 6) {1'b0}}, tile_y_reg, 4'd0};
  wire [   1:0] stream_use = {stream_x[3:0] != 4'd0, 1'b1};
  wire [   1:0] stream_port = {stream_go && owner_ref, stream_go && !owner_ref};
  wire [TW-1:0] stream_tag = {{(TW - CW) {1'b0}}, owner_reg};

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      issue_port[r]   = point_valid && pt_win[point_ctx] && (ctx_ref[point_ctx] == r[0]);
      load_pending[r] = 1'b0;
      for (c = 0; c < N; c = c + 1) begin
        load_pending[r] = load_pending[r] || (ld_valid[c] && (ctx_ref[c] == r[0]));
        load_request[r][c] = ld_valid[c] && (ctx_ref[c] == r[0]) && win_rd_ready[r] && !issue_port[r];
      end
      load_grant[r] = rr_pick(load_request[r], load_first_reg[r*CW+:CW]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      issue_first_reg <= {CW{1'b0}};
      load_first_reg  <= {2 * CW{1'b0}};
      load_turn_reg   <= 2'b00;
    end else begin
      if (owner_take) issue_first_reg <= encode(owner_pick) + 1'b1;
      for (r = 0; r < 2; r = r + 1) begin
        if (|load_grant[r]) begin
          load_first_reg[r*CW+:CW] <= encode(load_grant[r]) + 1'b1;
          load_turn_reg[r] <= 1'b0;
        end else if (issue_port[r] && load_pending[r]) begin
          load_turn_reg[r] <= 1'b1;
        end
      end
    end
  end

  assign pt_grant = issue_grant;
  assign ld_grant = load_grant[0] | load_grant[1];

  assign cb_valid = stream_go;
  assign cb_slot  = slot_of[owner_reg];
  assign cb_trow  = trow_of[owner_reg] + tile_y_reg;
  assign cb_tcol  = tcol_of[owner_reg] + tile_x_reg;
  assign cb_tag   = stream_tag;

  // ---------------------------------------------------------------------------
  // Window read ports
  // ---------------------------------------------------------------------------
  wire [CW-1:0] load_ctx_0 = encode(load_grant[0]);
  wire [CW-1:0] load_ctx_1 = encode(load_grant[1]);
  wire [TW-1:0] issue_tag = {{(TW - CW) {1'b0}}, point_ctx};
  wire [TW-1:0] load_tag_0 = {
    {(TW - CW - 3) {1'b0}}, ld_qy[load_ctx_0], ld_qx[load_ctx_0], 1'b1, load_ctx_0
  };
  wire [TW-1:0] load_tag_1 = {
    {(TW - CW - 3) {1'b0}}, ld_qy[load_ctx_1], ld_qx[load_ctx_1], 1'b1, load_ctx_1
  };

  wire [1:0] point_rd_valid = {
    issue_port[1] || (|load_grant[1]), issue_port[0] || (|load_grant[0])
  };
  wire [2*XW-1:0] point_rd_x;
  wire [2*YW-1:0] point_rd_y;
  wire [3:0] point_rd_use;
  wire [2*TW-1:0] point_rd_tag;

  assign point_rd_x[0+:XW]    = issue_port[0] ? pt_x_of[point_ctx] : ld_x_of[load_ctx_0];
  assign point_rd_x[XW+:XW]   = issue_port[1] ? pt_x_of[point_ctx] : ld_x_of[load_ctx_1];
  assign point_rd_y[0+:YW]    = issue_port[0] ? pt_y_of[point_ctx] : ld_y_of[load_ctx_0];
  assign point_rd_y[YW+:YW]   = issue_port[1] ? pt_y_of[point_ctx] : ld_y_of[load_ctx_1];
  assign point_rd_use[1:0]    = issue_port[0] ? pt_use_of[point_ctx] : ld_use_of[load_ctx_0];
  assign point_rd_use[3:2]    = issue_port[1] ? pt_use_of[point_ctx] : ld_use_of[load_ctx_1];
  assign point_rd_tag[0+:TW]  = issue_port[0] ? issue_tag : load_tag_0;
  assign point_rd_tag[TW+:TW] = issue_port[1] ? issue_tag : load_tag_1;

  assign win_rd_valid         = stream ? stream_port : point_rd_valid;
  assign win_rd_x             = stream ? {stream_x, stream_x} : point_rd_x;
  assign win_rd_y             = stream ? {stream_y, stream_y} : point_rd_y;
  assign win_rd_use           = stream ? {stream_use, stream_use} : point_rd_use;
  assign win_rd_tag           = stream ? {stream_tag, stream_tag} : point_rd_tag;

  // ---------------------------------------------------------------------------
  // Operand pipeline
  // ---------------------------------------------------------------------------
  // The window and current CTU buffer tiles return in stage 3, and the reuse
  // registers see their select in stage 2 so that their tile arrives with
  // them. Stage 3 selects the operands into registers, so the SAD array's
  // difference stage starts from flops. The cost table is read in stage 3.
  reg                    s1_valid_reg;
  reg  [         CW-1:0] s1_ctx_reg;
  reg                    s1_win_reg;
  reg                    s1_ref_reg;
  reg  [            5:0] s1_abs_x_reg;
  reg  [            5:0] s1_abs_y_reg;
  reg  [            2:0] s1_k_reg;
  reg                    s1_first_reg;
  reg                    s1_last_x_reg;
  reg                    s1_last_y_reg;
  reg  [            1:0] s1_quad_reg;
  reg                    s2_valid_reg;
  reg  [         CW-1:0] s2_ctx_reg;
  reg                    s2_win_reg;
  reg                    s2_ref_reg;
  reg  [            5:0] s2_abs_x_reg;
  reg  [            5:0] s2_abs_y_reg;
  reg  [            2:0] s2_k_reg;
  reg                    s2_first_reg;
  reg                    s2_last_reg;
  reg  [            1:0] s2_quad_reg;
  reg  [`KME_TILE_N-1:0] s2_mask_reg;
  reg                    s3_valid_reg;
  reg  [         CW-1:0] s3_ctx_reg;
  reg                    s3_win_reg;
  reg                    s3_ref_reg;
  reg  [            5:0] s3_abs_x_reg;
  reg  [            5:0] s3_abs_y_reg;
  reg  [            2:0] s3_k_reg;
  reg                    s3_first_reg;
  reg                    s3_last_reg;
  reg  [            1:0] s3_quad_reg;
  reg  [`KME_TILE_N-1:0] s3_mask_reg;
  reg                    s4_valid_reg;
  reg  [         CW-1:0] s4_ctx_reg;
  reg  [            2:0] s4_k_reg;
  reg                    s4_first_reg;
  reg                    s4_last_reg;
  reg  [            1:0] s4_quad_reg;
  reg  [`KME_TILE_N-1:0] s4_mask_reg;
  reg  [         TB-1:0] s4_cur_reg;
  reg  [         TB-1:0] s4_ref_reg;
  wire [`KME_TILE_N-1:0] s1_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  // Only the last tile column and row of a block can reach past the picture
  wire [15:0] s1_cols = s1_last_x_reg ? cols_of[s1_ctx_reg] : 16'hFFFF;
  wire [15:0] s1_rows = s1_last_y_reg ? rows_of[s1_ctx_reg] : 16'hFFFF;

  generate
    for (g = 0; g < `KME_TILE_N; g = g + 1) begin : g_mask
      assign s1_mask[g] = s1_rows[g/`KME_TILE_DIM] && s1_cols[g%`KME_TILE_DIM];
    end
  endgenerate

  always @(posedge clk) begin
    s1_ctx_reg    <= issue_ctx;
    s1_win_reg    <= pt_win[issue_ctx];
    s1_ref_reg    <= ctx_ref[issue_ctx];
    s1_abs_x_reg  <= pt_abs_x_of[issue_ctx];
    s1_abs_y_reg  <= pt_abs_y_of[issue_ctx];
    s1_k_reg      <= pt_k_of[issue_ctx];
    s1_first_reg  <= issue_first;
    s1_last_x_reg <= issue_last_x;
    s1_last_y_reg <= issue_last_y;
    s1_quad_reg   <= quad_of[issue_ctx];
    s2_ctx_reg    <= s1_ctx_reg;
    s2_win_reg    <= s1_win_reg;
    s2_ref_reg    <= s1_ref_reg;
    s2_abs_x_reg  <= s1_abs_x_reg;
    s2_abs_y_reg  <= s1_abs_y_reg;
    s2_k_reg      <= s1_k_reg;
    s2_first_reg  <= s1_first_reg;
    s2_last_reg   <= s1_last_x_reg && s1_last_y_reg;
    s2_quad_reg   <= s1_quad_reg;
    s2_mask_reg   <= s1_mask;
    s3_ctx_reg    <= s2_ctx_reg;
    s3_win_reg    <= s2_win_reg;
    s3_ref_reg    <= s2_ref_reg;
    s3_abs_x_reg  <= s2_abs_x_reg;
    s3_abs_y_reg  <= s2_abs_y_reg;
    s3_k_reg      <= s2_k_reg;
    s3_first_reg  <= s2_first_reg;
    s3_last_reg   <= s2_last_reg;
    s3_quad_reg   <= s2_quad_reg;
    s3_mask_reg   <= s2_mask_reg;
    s4_ctx_reg    <= s3_ctx_reg;
    s4_k_reg      <= s3_k_reg;
    s4_first_reg  <= s3_first_reg;
    s4_last_reg   <= s3_last_reg;
    s4_quad_reg   <= s3_quad_reg;
    s4_mask_reg   <= s3_mask_reg;
  end

  // Operand select
  wire [TB-1:0] s3_cur = stream ? cb_rs_tile : cur_of[s3_ctx_reg];
  wire [TB-1:0] s3_ref = s3_win_reg ? win_tile_of[s3_ref_reg] : reuse_of[s3_ctx_reg];

  // The operand registers load every cycle, because an enable would fan out
  // to all 5,120 of them. The SAD array takes them only with sad_valid.
  always @(posedge clk) begin
    s4_cur_reg <= s3_cur;
    s4_ref_reg <= s3_ref;
  end

  kme_search_vcost u_vcost (
      .clk           (clk),
      .prm_cost_table(prm_cost_table),
      .in_abs_x      (s3_abs_x_reg),
      .in_abs_y      (s3_abs_y_reg),
      .out_vcost     (sad_vcost)
  );

  assign sad_valid   = s4_valid_reg;
  assign sad_first   = s4_first_reg;
  assign sad_last    = s4_last_reg;
  assign sad_quad_en = mode_quad;
  assign sad_quad    = s4_quad_reg;
  assign sad_cur     = s4_cur_reg;
  assign sad_ref     = s4_ref_reg;
  assign sad_mask    = s4_mask_reg;
  assign sad_tag     = {{(TW - CW - 3) {1'b0}}, s4_k_reg, s4_ctx_reg};

endmodule
