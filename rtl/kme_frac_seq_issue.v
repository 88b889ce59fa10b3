// =============================================================================
// kme_frac_seq_issue.v : rounds, slot issue, region reads and releases
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_seq_issue (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire prm_two_ref,

    // Staged block, its geometry and its CTU
    input  wire                            stage_valid,
    output wire                            stage_take,
    input  wire [                     7:0] geo_ok,
    input  wire [         2*`KME_XE_W+1:0] geo_ux,
    input  wire [         2*`KME_YE_W-1:0] geo_uy,
    input  wire [           `KME_XE_W-1:0] geo_x_lo,
    input  wire [           `KME_XE_W-1:0] geo_x_hi,
    input  wire [           `KME_YE_W-1:0] geo_y_lo,
    input  wire [           `KME_YE_W-1:0] geo_y_hi,
    input  wire [                     2:0] geo_rel_x,
    input  wire [                     2:0] geo_rel_y,
    input  wire [                     2:0] geo_col_last,
    input  wire [                     2:0] geo_row_last,
    input  wire [                     7:0] geo_mask_last,
    input  wire [2*`KME_FRAC_BASE_X_W-1:0] geo_base_x,
    input  wire [2*`KME_FRAC_BASE_Y_W-1:0] geo_base_y,
    input  wire [                     1:0] stage_slot,
    input  wire                            stage_ctu_end,
    input  wire                            stage_row_last,
    input  wire                            stage_last,
    input  wire [         `KME_WORD_W-1:0] stage_free_word,

    // Record side
    input  wire       tail_busy,
    output wire       retire,
    output wire [1:0] retire_fedge,
    output wire [1:0] block_fedge,
    output wire       dec_final,

    // Reads
    output wire                   cb_rd_valid,
    input  wire                   cb_rd_ready,
    output wire [            1:0] cb_rd_slot,
    output wire [            1:0] cb_rd_trow,
    output wire [            1:0] cb_rd_tcol,
    output wire [ `KME_TAG_W-1:0] cb_rd_tag,
    output wire [            1:0] win_rd_valid,
    input  wire [            1:0] win_rd_ready,
    output wire [2*`KME_XE_W-1:0] win_rd_x,
    output wire [2*`KME_YE_W-1:0] win_rd_y,
    output wire [            3:0] win_rd_use,
    output wire [ `KME_TAG_W-1:0] win_rd_tag,

    // Releases
    output wire                   cb_release_valid,
    output wire [            1:0] cb_release_slot,
    output wire [            1:0] gd_release,
    output wire [`KME_WORD_W-1:0] gd_release_word,
    output wire                   row_release,
    output wire                   last_release,

    // Slot to the lanes
    output wire                            ln_slot,
    output wire                            ln_first,
    output wire                            ln_last,
    output wire                            ln_round_end,
    output wire                            ln_final,
    output wire [    `KME_FRAC_CAND_W-1:0] ln_cand,
    output wire [                     1:0] ln_quad,
    output wire [                     7:0] ln_row_mask,
    output wire [                     1:0] ln_eval,
    output wire [   2*`KME_FRAC_OFS_W-1:0] ln_dx,
    output wire [   2*`KME_FRAC_OFS_W-1:0] ln_dy,
    output wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_x,
    output wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_y,
    output wire [2*`KME_FRAC_BASE_X_W-1:0] ln_base_x,
    output wire [2*`KME_FRAC_BASE_Y_W-1:0] ln_base_y,

    // Decisions
    input wire [                  1:0] dec_valid,
    input wire [2*`KME_FRAC_OFS_W-1:0] dec_dx,
    input wire [2*`KME_FRAC_OFS_W-1:0] dec_dy,

    output wire busy
);

  localparam XW = `KME_XE_W;
  localparam YW = `KME_YE_W;
  localparam OW = `KME_FRAC_OFS_W;
  localparam SW = `KME_FRAC_SEL_W;
  localparam CW = `KME_FRAC_CAND_W;
  localparam BXW = `KME_FRAC_BASE_X_W;
  localparam BYW = `KME_FRAC_BASE_Y_W;
  localparam WW = `KME_WORD_W;
  localparam TW = `KME_TAG_W;
  localparam HW = `KME_FRAC_SEL_W;
  localparam LAT = `KME_FRAC_RD_LAT;

  localparam [2:0] PH_HALF = 3'd0;
  localparam [2:0] PH_WAIT_HALF = 3'd1;
  localparam [2:0] PH_QUART = 3'd2;
  localparam [2:0] PH_WAIT_QUART = 3'd3;
  localparam [2:0] PH_FINAL = 3'd4;

  localparam [CW-1:0] CAND_HALF_END = 5'd8;
  localparam [CW-1:0] CAND_QUART_END = 5'd16;

  // ---------------------------------------------------------------------------
  // Block under issue
  // ---------------------------------------------------------------------------
  reg blk_valid_reg;
  reg [2:0] phase_reg;
  reg [CW-1:0] cand_reg;
  reg [2:0] tcol_reg;
  reg [2:0] trow_reg;
  reg [7:0] ok_reg;
  reg [2*XW+1:0] ux_reg;
  reg [2*YW-1:0] uy_reg;
  reg [XW-1:0] x_lo_reg;
  reg [XW-1:0] x_hi_reg;
  reg [YW-1:0] y_lo_reg;
  reg [YW-1:0] y_hi_reg;
  reg [2:0] rel_x_reg;
  reg [2:0] rel_y_reg;
  reg [2:0] col_last_reg;
  reg [2:0] row_last_reg;
  reg [7:0] mask_last_reg;
  reg [2*BXW-1:0] base_x_reg;
  reg [2*BYW-1:0] base_y_reg;
  reg [1:0] slot_reg;
  reg ctu_end_reg;
  reg ctu_row_last_reg;
  reg ctu_last_reg;
  reg [WW-1:0] free_word_reg;
  reg [2*OW-1:0] half_dx_reg;
  reg [2*OW-1:0] half_dy_reg;
  reg half_known_reg;
  reg [2*OW-1:0] best_dx_reg;
  reg [2*OW-1:0] best_dy_reg;
  reg [1:0] fedge_reg;

  // Round decisions awaited, the older one first
  reg pend_half_reg;
  reg pend_quart_reg;

  // ---------------------------------------------------------------------------
  // Slot register, the reads waiting for their ports
  // ---------------------------------------------------------------------------
  reg s_valid_reg;
  reg s_first_reg;
  reg s_last_reg;
  reg s_round_end_reg;
  reg s_final_reg;
  reg [CW-1:0] s_cand_reg;
  reg [1:0] s_quad_reg;
  reg [7:0] s_mask_reg;
  reg [1:0] s_eval_reg;
  reg [2*OW-1:0] s_dx_reg;
  reg [2*OW-1:0] s_dy_reg;
  reg [2*HW-1:0] s_shift_x_reg;
  reg [2*HW-1:0] s_shift_y_reg;
  reg [2*BXW-1:0] s_base_x_reg;
  reg [2*BYW-1:0] s_base_y_reg;
  reg [2*XW-1:0] s_x_reg;
  reg [2*YW-1:0] s_y_reg;
  reg [1:0] s_slot_reg;
  reg [1:0] s_trow_reg;
  reg [1:0] s_tcol_reg;
  reg s_release_reg;
  reg s_row_last_reg;
  reg s_ctu_last_reg;
  reg [WW-1:0] s_free_word_reg;
  reg [TW-1:0] tag_reg;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  wire ports_ready = win_rd_ready[0] && (win_rd_ready[1] || !prm_two_ref) && cb_rd_ready;
  wire fire = s_valid_reg && ports_ready;
  wire              gen_valid = blk_valid_reg &&
      ((phase_reg == PH_HALF) || (phase_reg == PH_QUART) || (phase_reg == PH_FINAL));
  wire gen_take = gen_valid && (!s_valid_reg || fire);

  wire dec_seen = dec_valid[0] && (dec_valid[1] || !prm_two_ref);
  wire dec_quart = dec_seen && pend_quart_reg;
  wire dec_half = dec_seen && !pend_quart_reg && pend_half_reg;

  // ---------------------------------------------------------------------------
  // Candidate of the generated slot
  // ---------------------------------------------------------------------------
  // Unit step of neighbor k in candidate order, -1, 0 or +1 per axis
  function [3:0] step;
    input [2:0] index;
    begin
      case (index)
        3'd0:    step = {2'b11, 2'b11};
        3'd1:    step = {2'b11, 2'b00};
        3'd2:    step = {2'b11, 2'b01};
        3'd3:    step = {2'b00, 2'b11};
        3'd4:    step = {2'b00, 2'b01};
        3'd5:    step = {2'b01, 2'b11};
        3'd6:    step = {2'b01, 2'b00};
        default: step = {2'b01, 2'b01};
      endcase
    end
  endfunction

  function pass_axis;
    input [OW-1:0] ofs;
    input neg_ok;
    input pos_ok;
    begin
      pass_axis = (ofs == 3'd0) || (ofs[OW-1] ? neg_ok : pos_ok);
    end
  endfunction

  wire    [     2:0] cand_k = cand_reg[2:0] - 3'd1;
  wire    [     3:0] cand_step = step(cand_k);
  wire    [  OW-1:0] unit_x = {cand_step[1], cand_step[1:0]};
  wire    [  OW-1:0] unit_y = {cand_step[3], cand_step[3:2]};
  wire               at_center = (cand_reg == `KME_FRAC_CAND_CENTER);
  wire    [     1:0] lane_used = {prm_two_ref, 1'b1};

  reg     [2*OW-1:0] gen_dx;
  reg     [2*OW-1:0] gen_dy;
  reg     [     1:0] gen_eval;
  integer            n;

  always @* begin
    for (n = 0; n < 2; n = n + 1) begin : offsets
      reg [OW-1:0] ofs_x;
      reg [OW-1:0] ofs_y;
      case (phase_reg)
        PH_QUART: begin
          ofs_x = half_dx_reg[OW*n+:OW] + unit_x;
          ofs_y = half_dy_reg[OW*n+:OW] + unit_y;
        end
        PH_FINAL: begin
          ofs_x = best_dx_reg[OW*n+:OW];
          ofs_y = best_dy_reg[OW*n+:OW];
        end
        default: begin
          ofs_x = at_center ? 3'd0 : {unit_x[1:0], 1'b0};
          ofs_y = at_center ? 3'd0 : {unit_y[1:0], 1'b0};
        end
      endcase
      gen_dx[OW*n+:OW] = ofs_x;
      gen_dy[OW*n+:OW] = ofs_y;
      gen_eval[n] = lane_used[n] && pass_axis(ofs_x, ok_reg[4*n+0], ok_reg[4*n+1]) &&
          pass_axis(ofs_y, ok_reg[4*n+2], ok_reg[4*n+3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Tile of the generated slot
  // ---------------------------------------------------------------------------
  wire tile_first = (tcol_reg == 3'd0) && (trow_reg == 3'd0);
  wire tile_row_end = (tcol_reg == col_last_reg);
  wire tile_last = tile_row_end && (trow_reg == row_last_reg);
  wire [2:0] tile_x = rel_x_reg + tcol_reg;
  wire [2:0] tile_y = rel_y_reg + trow_reg;
  wire round_end = tile_last && ((cand_reg == CAND_HALF_END) || (cand_reg == CAND_QUART_END));
  wire quart_end = tile_last && (cand_reg == CAND_QUART_END);
  wire       block_end = tile_last && (prm_two_ref ? (phase_reg == PH_FINAL) : (cand_reg == CAND_QUART_END));
  wire [7:0] gen_mask = (trow_reg == row_last_reg) ? mask_last_reg : 8'hFF;

  // Region origin clamped into the CTU's window, and how far the clamp moved it
  reg [2*XW-1:0] gen_x;
  reg [2*YW-1:0] gen_y;
  reg [2*HW-1:0] gen_shift_x;
  reg [2*HW-1:0] gen_shift_y;

  always @* begin
    for (n = 0; n < 2; n = n + 1) begin : regions
      reg [  XW:0] want_x;
      reg [YW-1:0] want_y;
      reg [XW-1:0] org_x;
      reg [YW-1:0] org_y;
      want_x = ux_reg[(XW+1)*n+:XW+1] + {8'd0, tcol_reg, 3'd0};
      want_y = uy_reg[YW*n+:YW] + {7'd0, trow_reg, 3'd0};
      if (want_x[XW] || want_x[XW-1:0] < x_lo_reg) org_x = x_lo_reg;
      else if (want_x[XW-1:0] > x_hi_reg) org_x = x_hi_reg;
      else org_x = want_x[XW-1:0];
      if (want_y < y_lo_reg) org_y = y_lo_reg;
      else if (want_y > y_hi_reg) org_y = y_hi_reg;
      else org_y = want_y;
      gen_x[XW*n+:XW] = org_x;
      gen_y[YW*n+:YW] = org_y;
      gen_shift_x[HW*n+:HW] = want_x[HW-1:0] - org_x[HW-1:0];
      gen_shift_y[HW*n+:HW] = want_y[HW-1:0] - org_y[HW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Rounds
  // ---------------------------------------------------------------------------
  wire retire_now = gen_take && block_end;
  wire load_block = stage_valid && (!blk_valid_reg || retire_now);

  assign stage_take = load_block;
  assign retire = retire_now;
  assign retire_fedge = fedge_reg | (~gen_eval & lane_used);
  assign block_fedge = fedge_reg;
  assign dec_final = dec_quart;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      blk_valid_reg  <= 1'b0;
      phase_reg      <= PH_HALF;
      cand_reg       <= `KME_FRAC_CAND_CENTER;
      tcol_reg       <= 3'd0;
      trow_reg       <= 3'd0;
      half_known_reg <= 1'b0;
      fedge_reg      <= 2'b00;
      pend_half_reg  <= 1'b0;
      pend_quart_reg <= 1'b0;
    end else begin
      if (fire && s_round_end_reg) begin
        if (s_cand_reg == CAND_QUART_END) pend_quart_reg <= 1'b1;
        else pend_half_reg <= 1'b1;
      end
      if (dec_quart) pend_quart_reg <= 1'b0;
      if (dec_half) pend_half_reg <= 1'b0;

      if (dec_half) half_known_reg <= 1'b1;
      if (gen_take) fedge_reg <= fedge_reg | (~gen_eval & lane_used);

      // Tile, candidate and round order
      if (gen_take) begin
        if (!tile_row_end) begin
          tcol_reg <= tcol_reg + 3'd1;
        end else begin
          tcol_reg <= 3'd0;
          trow_reg <= tile_last ? 3'd0 : trow_reg + 3'd1;
          if (tile_last) cand_reg <= cand_reg + 5'd1;
          if (tile_last && cand_reg == CAND_HALF_END) phase_reg <= PH_WAIT_HALF;
          if (quart_end) phase_reg <= PH_WAIT_QUART;
        end
      end
      if (phase_reg == PH_WAIT_HALF && half_known_reg && !tail_busy) phase_reg <= PH_QUART;
      if (phase_reg == PH_WAIT_QUART && dec_quart) phase_reg <= PH_FINAL;

      // The next block follows the last slot of this one at once
      if (load_block) begin
        blk_valid_reg  <= 1'b1;
        phase_reg      <= PH_HALF;
        cand_reg       <= `KME_FRAC_CAND_CENTER;
        tcol_reg       <= 3'd0;
        trow_reg       <= 3'd0;
        half_known_reg <= 1'b0;
        fedge_reg      <= 2'b00;
      end else if (retire_now) begin
        blk_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_block) begin
      ok_reg           <= geo_ok;
      ux_reg           <= geo_ux;
      uy_reg           <= geo_uy;
      x_lo_reg         <= geo_x_lo;
      x_hi_reg         <= geo_x_hi;
      y_lo_reg         <= geo_y_lo;
      y_hi_reg         <= geo_y_hi;
      rel_x_reg        <= geo_rel_x;
      rel_y_reg        <= geo_rel_y;
      col_last_reg     <= geo_col_last;
      row_last_reg     <= geo_row_last;
      mask_last_reg    <= geo_mask_last;
      base_x_reg       <= geo_base_x;
      base_y_reg       <= geo_base_y;
      slot_reg         <= stage_slot;
      ctu_end_reg      <= stage_ctu_end;
      ctu_row_last_reg <= stage_row_last;
      ctu_last_reg     <= stage_last;
      free_word_reg    <= stage_free_word;
    end
    if (dec_half) begin
      half_dx_reg <= {dec_dx[2*OW-1:OW] & {OW{prm_two_ref}}, dec_dx[OW-1:0]};
      half_dy_reg <= {dec_dy[2*OW-1:OW] & {OW{prm_two_ref}}, dec_dy[OW-1:0]};
    end
    if (dec_quart) begin
      best_dx_reg <= dec_dx;
      best_dy_reg <= dec_dy;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot register
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s_valid_reg <= 1'b0;
      tag_reg     <= {TW{1'b0}};
    end else begin
      if (gen_take) s_valid_reg <= 1'b1;
      else if (fire) s_valid_reg <= 1'b0;
      if (fire) tag_reg <= tag_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (gen_take) begin
      s_first_reg     <= tile_first;
      s_last_reg      <= tile_last;
      s_round_end_reg <= round_end;
      s_final_reg     <= (phase_reg == PH_FINAL);
      s_cand_reg      <= cand_reg;
      s_quad_reg      <= {tile_y[0], tile_x[0]};
      s_mask_reg      <= gen_mask;
      s_eval_reg      <= gen_eval;
      s_dx_reg        <= gen_dx;
      s_dy_reg        <= gen_dy;
      s_shift_x_reg   <= gen_shift_x;
      s_shift_y_reg   <= gen_shift_y;
      s_base_x_reg    <= base_x_reg;
      s_base_y_reg    <= base_y_reg;
      s_x_reg         <= gen_x;
      s_y_reg         <= gen_y;
      s_slot_reg      <= slot_reg;
      s_trow_reg      <= tile_y[2:1];
      s_tcol_reg      <= tile_x[2:1];
      s_release_reg   <= block_end && ctu_end_reg;
      s_row_last_reg  <= ctu_row_last_reg;
      s_ctu_last_reg  <= ctu_last_reg;
      s_free_word_reg <= free_word_reg;
    end
  end

  assign cb_rd_valid  = fire;
  assign cb_rd_slot   = s_slot_reg;
  assign cb_rd_trow   = s_trow_reg;
  assign cb_rd_tcol   = s_tcol_reg;
  assign cb_rd_tag    = tag_reg;
  assign win_rd_valid = {fire && prm_two_ref, fire};
  assign win_rd_x     = s_x_reg;
  assign win_rd_y     = s_y_reg;
  assign win_rd_use   = {s_x_reg[XW+3:XW] != 4'd0, 1'b1, s_x_reg[3:0] != 4'd0, 1'b1};
  assign win_rd_tag   = tag_reg;

  // ---------------------------------------------------------------------------
  // Releases, the cycle after the CTU's last read
  // ---------------------------------------------------------------------------
  reg          cb_release_reg;
  reg [   1:0] cb_slot_reg;
  reg [   1:0] gd_release_reg;
  reg [WW-1:0] gd_word_reg;
  reg          row_release_reg;
  reg          last_release_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cb_release_reg   <= 1'b0;
      gd_release_reg   <= 2'b00;
      row_release_reg  <= 1'b0;
      last_release_reg <= 1'b0;
    end else begin
      cb_release_reg   <= fire && s_release_reg;
      gd_release_reg   <= {2{fire && s_release_reg && !s_row_last_reg}} & lane_used;
      row_release_reg  <= fire && s_release_reg && s_row_last_reg;
      last_release_reg <= fire && s_release_reg && s_ctu_last_reg;
    end
  end

  always @(posedge clk) begin
    if (fire && s_release_reg) begin
      cb_slot_reg <= s_slot_reg;
      gd_word_reg <= s_free_word_reg;
    end
  end

  assign cb_release_valid = cb_release_reg;
  assign cb_release_slot  = cb_slot_reg;
  assign gd_release       = gd_release_reg;
  assign gd_release_word  = gd_word_reg;
  assign row_release      = row_release_reg;
  assign last_release     = last_release_reg;

  // ---------------------------------------------------------------------------
  // Descriptor delay, aligned with the read data
  // ---------------------------------------------------------------------------
  // The region column of the anchor is 4 + (d >> 2) plus the clamp's move,
  // taken on four bits because an evaluated slot lands in 0 to 8. It is
  // formed in the first delay stage and is zero where the lane skips.
  localparam DW = 4 + CW + 2 + 8 + 2 + 4 * OW + 2 * BXW + 2 * BYW;

  reg [LAT-1:0] d_valid_reg;
  reg [DW-1:0] d_desc_reg[0:LAT-1];
  reg [2*HW-1:0] d_shift_x_reg;
  reg [2*HW-1:0] d_shift_y_reg;
  reg [2*SW-1:0] d_sel_x_reg[1:LAT-1];
  reg [2*SW-1:0] d_sel_y_reg[1:LAT-1];

  wire [DW-1:0] s_desc = {
    s_first_reg,
    s_last_reg,
    s_round_end_reg,
    s_final_reg,
    s_cand_reg,
    s_quad_reg,
    s_mask_reg,
    s_eval_reg,
    s_dx_reg,
    s_dy_reg,
    s_base_x_reg,
    s_base_y_reg
  };

  // Fields of the first delay stage
  wire [1:0] d0_eval = d_desc_reg[0][4*OW+2*BXW+2*BYW+:2];
  wire [2*OW-1:0] d0_dx = d_desc_reg[0][2*OW+2*BXW+2*BYW+:2*OW];
  wire [2*OW-1:0] d0_dy = d_desc_reg[0][2*BXW+2*BYW+:2*OW];

  reg [2*SW-1:0] sel_x;
  reg [2*SW-1:0] sel_y;

  always @* begin
    for (n = 0; n < 2; n = n + 1) begin : selects
      reg [SW-1:0] anchor_x;
      reg [SW-1:0] anchor_y;
      anchor_x = 4'd4 + {4{d0_dx[OW*n+OW-1]}} + d_shift_x_reg[HW*n+:HW];
      anchor_y = 4'd4 + {4{d0_dy[OW*n+OW-1]}} + d_shift_y_reg[HW*n+:HW];
      sel_x[SW*n+:SW] = d0_eval[n] ? anchor_x : 4'd0;
      sel_y[SW*n+:SW] = d0_eval[n] ? anchor_y : 4'd0;
    end
  end

  integer k;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      d_valid_reg <= {LAT{1'b0}};
    end else begin
      d_valid_reg <= {d_valid_reg[LAT-2:0], fire};
    end
  end

  always @(posedge clk) begin
    d_desc_reg[0]  <= s_desc;
    d_shift_x_reg  <= s_shift_x_reg;
    d_shift_y_reg  <= s_shift_y_reg;
    d_sel_x_reg[1] <= sel_x;
    d_sel_y_reg[1] <= sel_y;
    for (k = 1; k < LAT; k = k + 1) d_desc_reg[k] <= d_desc_reg[k-1];
    for (k = 2; k < LAT; k = k + 1) begin
      d_sel_x_reg[k] <= d_sel_x_reg[k-1];
      d_sel_y_reg[k] <= d_sel_y_reg[k-1];
    end
  end

  wire [DW-1:0] out_desc = d_desc_reg[LAT-1];

  assign ln_slot = d_valid_reg[LAT-1];
  assign {ln_first, ln_last, ln_round_end, ln_final, ln_cand, ln_quad, ln_row_mask, ln_eval,
          ln_dx, ln_dy, ln_base_x, ln_base_y} = out_desc;
  assign ln_sel_x = d_sel_x_reg[LAT-1];
  assign ln_sel_y = d_sel_y_reg[LAT-1];

  assign busy = blk_valid_reg || s_valid_reg || (d_valid_reg != {LAT{1'b0}}) || pend_half_reg ||
      pend_quart_reg;

endmodule
