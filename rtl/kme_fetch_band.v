// =============================================================================
// kme_fetch_band.v : reference band walk, stripe claims and landing
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_band (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire start,
    input wire halt,

    // Job parameters
    input wire [`KME_AXI_ADDR_W-1:0] prm_base,
    input wire [               15:0] prm_pitch,
    input wire [   `KME_WIDTH_W-1:0] prm_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_height,
    input wire [      `KME_RX_W-1:0] prm_range_x,
    input wire [      `KME_RY_W-1:0] prm_range_y,
    input wire [               21:0] ry_pitch,
    input wire                       ry_pitch_valid,
    input wire                       prm_ten_bit,
    input wire [   `KME_CTU_IDX_W:0] row_releases,

    // Guard
    output wire                      gd_restart,
    output wire [`KME_CTU_IDX_W-1:0] gd_restart_band,
    output wire [   `KME_WORD_W-1:0] gd_restart_word,
    output wire                      gd_claim,
    output wire                      gd_land,
    input  wire [   `KME_WORD_W-1:0] gd_lo,
    input  wire [   `KME_WORD_W-1:0] gd_hi,

    // Read requests
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [`KME_AXI_ADDR_W-1:0] req_addr,
    output wire [                1:0] req_len,
    output wire [`KME_RING_ROW_W-1:0] req_row,
    output wire [`KME_RING_ROW_W-1:0] req_count,
    output wire [    `KME_WORD_W-1:0] req_word,
    output wire [                1:0] req_slot,
    output wire                       req_fill,
    output wire [                5:0] req_lim,
    output wire [                4:0] req_edge,

    // Reads whose last write was accepted
    input wire       done_valid,
    input wire [1:0] done_slot
);

  // ---------------------------------------------------------------------------
  // States and constants
  // ---------------------------------------------------------------------------
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_WAIT = 4'd1;
  localparam [3:0] ST_BAND0 = 4'd2;
  localparam [3:0] ST_BAND1 = 4'd3;
  localparam [3:0] ST_BAND2 = 4'd4;
  localparam [3:0] ST_RESTART = 4'd5;
  localparam [3:0] ST_HOLD = 4'd6;
  localparam [3:0] ST_CLAIM = 4'd7;
  localparam [3:0] ST_STRIPE0 = 4'd8;
  localparam [3:0] ST_STRIPE1 = 4'd9;
  localparam [3:0] ST_ROWS = 4'd10;
  localparam [3:0] ST_NEXT = 4'd11;
  localparam [3:0] ST_DONE = 4'd12;
  localparam [3:0] ST_STRIPE2 = 4'd13;

  localparam BAND_W = `KME_CTU_IDX_W;
  localparam STRIPE_W = 8;
  localparam ROWS_W = 8;
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam RING_W = `KME_RING_ROW_W;
  localparam WORD_W = `KME_WORD_W;
  localparam [WORD_W-1:0] CLAIM_SPAN = 9'd12;

  integer                i;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg     [         3:0] state_reg;
  reg     [         3:0] state_next;
  reg     [  BAND_W-1:0] band_reg;
  reg     [  BAND_W-1:0] band_next;
  reg     [    BAND_W:0] nbands_reg;
  reg     [    BAND_W:0] nbands_next;
  reg     [STRIPE_W-1:0] stripe_reg;
  reg     [STRIPE_W-1:0] stripe_next;
  reg     [STRIPE_W-1:0] last_stripe_reg;
  reg     [STRIPE_W-1:0] last_stripe_next;
  reg     [        11:0] hmax_reg;
  reg     [        11:0] hmax_next;
  reg     [        12:0] wmax_reg;
  reg     [        12:0] wmax_next;
  reg     [  ADDR_W-1:0] anchor_reg;
  reg     [  ADDR_W-1:0] anchor_next;
  reg     [  ADDR_W-1:0] cand_addr_reg;
  reg     [  ADDR_W-1:0] cand_addr_next;
  reg     [  ADDR_W-1:0] first_addr_reg;
  reg     [  ADDR_W-1:0] first_addr_next;
  reg     [        13:0] top_reg;
  reg     [        13:0] top_next;
  reg     [        13:0] bot_reg;
  reg     [        13:0] bot_next;
  reg     [        11:0] first_src_reg;
  reg     [        11:0] first_src_next;
  reg     [        11:0] last_src_reg;
  reg     [        11:0] last_src_next;
  reg     [  RING_W-1:0] top_extra_reg;
  reg     [  RING_W-1:0] top_extra_next;
  reg     [  RING_W-1:0] bot_extra_reg;
  reg     [  RING_W-1:0] bot_extra_next;
  reg     [  RING_W-1:0] top_ring_reg;
  reg     [  RING_W-1:0] top_ring_next;
  reg     [  RING_W-1:0] second_ring_reg;
  reg     [  RING_W-1:0] second_ring_next;
  reg     [  ROWS_W-1:0] nsrc_reg;
  reg     [  ROWS_W-1:0] nsrc_next;
  reg     [  ROWS_W-1:0] rows_left_reg;
  reg     [  ROWS_W-1:0] rows_left_next;
  reg     [  RING_W-1:0] next_ring_reg;
  reg     [  RING_W-1:0] next_ring_next;
  reg     [  WORD_W-1:0] my_hi_reg;
  reg     [  WORD_W-1:0] my_hi_next;

  // Stripe shape
  reg                    left_reg;
  reg                    left_next;
  reg                    right_reg;
  reg                    right_next;
  reg     [         5:0] span_reg;
  reg     [         5:0] span_next;
  reg     [        12:0] col_x_reg;
  reg     [        12:0] col_x_next;

  // Request
  reg                    req_valid_reg;
  reg                    req_valid_next;
  reg     [  ADDR_W-1:0] req_addr_reg;
  reg     [  ADDR_W-1:0] req_addr_next;
  reg     [  ADDR_W-1:0] step_addr_reg;
  reg     [  ADDR_W-1:0] step_addr_next;
  reg     [         1:0] req_len_reg;
  reg     [         1:0] req_len_next;
  reg     [  RING_W-1:0] req_row_reg;
  reg     [  RING_W-1:0] req_row_next;
  reg     [  RING_W-1:0] req_count_reg;
  reg     [  RING_W-1:0] req_count_next;
  reg                    req_fill_reg;
  reg                    req_fill_next;
  reg     [         5:0] req_lim_reg;
  reg     [         5:0] req_lim_next;
  reg     [         4:0] req_edge_reg;
  reg     [         4:0] req_edge_next;

  // Landing
  reg     [         3:0] slot_busy_reg;
  reg     [         3:0] slot_busy_next;
  reg     [  ROWS_W-1:0] slot_cnt_reg     [0:3];
  reg     [  ROWS_W-1:0] slot_cnt_next    [0:3];
  reg     [         1:0] land_ptr_reg;
  reg     [         1:0] land_ptr_next;

  // Guard pulses
  reg                    restart_reg;
  reg                    restart_next;
  reg                    claim_reg;
  reg                    claim_next;
  reg                    land_reg;
  reg                    land_next;

  // ---------------------------------------------------------------------------
  // Derived values
  // ---------------------------------------------------------------------------
  // Only the upper bits of the rounded sizes are used
  // verilator lint_off UNUSEDSIGNAL
  wire    [        13:0] width_up;
  wire    [        13:0] right_x;
  wire    [        12:0] height_up;

  assign width_up  = {1'b0, prm_width} + 14'd63;
  assign right_x   = {width_up[13:6], 6'd0} + 14'd63 + {7'd0, prm_range_x};
  assign height_up = {1'b0, prm_height} + 13'd63;
  // verilator lint_on UNUSEDSIGNAL

  wire [13:0] band_y;
  wire [13:0] band_top;
  wire [13:0] band_bot;
  wire [13:0] bot_over;
  wire        bot_clamp;
  wire        top_clamp;

  assign band_y    = {2'b00, band_reg, 6'd0};
  assign band_top  = band_y - {8'd0, prm_range_y};
  assign band_bot  = band_y + 14'd63 + {8'd0, prm_range_y};
  assign bot_over  = bot_reg - {2'b00, hmax_reg};
  assign bot_clamp = !bot_over[13] && (bot_over != 14'd0);
  assign top_clamp = top_reg[13];
  // verilator lint_off UNUSEDSIGNAL
  wire [11:0] nsrc_full;

  assign nsrc_full = last_src_reg - first_src_reg + 12'd1;
  // verilator lint_on UNUSEDSIGNAL

  wire [STRIPE_W-1:0] stripe_prev;
  wire [        13:0] stripe_x;
  wire [        13:0] stripe_n;
  wire                stripe_out;
  wire                stripe_wide;
  wire                normal;
  wire [        13:0] col_byte;
  wire [        13:0] right_byte;
  wire [        13:0] normal_byte;

  assign stripe_prev = stripe_reg - {{(STRIPE_W - 1) {1'b0}}, 1'b1};
  assign stripe_x    = {stripe_prev, 6'd0};
  assign stripe_n    = {1'b0, prm_width} - stripe_x;
  assign stripe_out  = stripe_n[13] || (stripe_n == 14'd0);
  assign stripe_wide = !stripe_n[13] && (stripe_n >= 14'd64);
  assign normal      = !left_reg && !right_reg;
  assign right_byte  = prm_ten_bit ? {wmax_reg[12:4], 5'd0} : {1'b0, wmax_reg[12:5], 5'd0};
  assign normal_byte = prm_ten_bit ? {col_x_reg, 1'b0} : {1'b0, col_x_reg};
  assign col_byte    = left_reg ? 14'd0 : right_reg ? right_byte : normal_byte;

  wire [WORD_W-1:0] claim_span;
  wire              claim_room;
  wire              claim_ok;
  wire              release_ok;
  wire              land_ok;
  wire              fire;
  wire [ADDR_W-1:0] pitch_rows;
  wire [ADDR_W-1:0] pitch_wide;

  assign claim_span = my_hi_reg - gd_lo;
  assign claim_room = (gd_lo <= my_hi_reg) && (claim_span <= CLAIM_SPAN);
  assign claim_ok   = (gd_hi == my_hi_reg) && claim_room && !slot_busy_reg[stripe_reg[1:0]];
  assign release_ok = ({1'b0, row_releases} >= {2'b00, band_reg});
  assign land_ok    = slot_busy_reg[land_ptr_reg] && (slot_cnt_reg[land_ptr_reg] == {ROWS_W{1'b0}});
  assign fire       = req_valid_reg && req_ready;
  assign pitch_rows = {{(ADDR_W - 22) {1'b0}}, prm_pitch, 6'd0};
  assign pitch_wide = {{(ADDR_W - 16) {1'b0}}, prm_pitch};

  // Next row address, kept one row ahead of the request so that a grant
  // only selects between registers
  wire [ADDR_W-1:0] step_base;
  wire [ADDR_W-1:0] step_sum;

  assign step_base = (state_reg == ST_ROWS) ? step_addr_reg : req_addr_reg;
  assign step_sum  = step_base + pitch_wide;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  always @(*) begin
    state_next       = state_reg;
    band_next        = band_reg;
    nbands_next      = nbands_reg;
    stripe_next      = stripe_reg;
    last_stripe_next = last_stripe_reg;
    hmax_next        = hmax_reg;
    wmax_next        = wmax_reg;
    anchor_next      = anchor_reg;
    cand_addr_next   = cand_addr_reg;
    first_addr_next  = first_addr_reg;
    top_next         = top_reg;
    bot_next         = bot_reg;
    first_src_next   = first_src_reg;
    last_src_next    = last_src_reg;
    top_extra_next   = top_extra_reg;
    bot_extra_next   = bot_extra_reg;
    top_ring_next    = top_ring_reg;
    second_ring_next = second_ring_reg;
    nsrc_next        = nsrc_reg;
    rows_left_next   = rows_left_reg;
    next_ring_next   = next_ring_reg;
    my_hi_next       = my_hi_reg;
    left_next        = left_reg;
    right_next       = right_reg;
    span_next        = span_reg;
    col_x_next       = col_x_reg;
    req_valid_next   = req_valid_reg;
    req_addr_next    = req_addr_reg;
    step_addr_next   = step_addr_reg;
    req_len_next     = req_len_reg;
    req_row_next     = req_row_reg;
    req_count_next   = req_count_reg;
    req_fill_next    = req_fill_reg;
    req_lim_next     = req_lim_reg;
    req_edge_next    = req_edge_reg;
    slot_busy_next   = slot_busy_reg;
    land_ptr_next    = land_ptr_reg;
    restart_next     = 1'b0;
    claim_next       = 1'b0;
    land_next        = 1'b0;
    for (i = 0; i < 4; i = i + 1) begin
      slot_cnt_next[i] = slot_cnt_reg[i];
    end

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next       = ST_WAIT;
          band_next        = {BAND_W{1'b0}};
          nbands_next      = height_up[12:6];
          last_stripe_next = right_x[13:6];
          hmax_next        = prm_height - 12'd1;
          wmax_next        = prm_width - 13'd1;
          anchor_next      = prm_base;
        end
      end

      // Band r starts after r row releases, once every stripe of the
      // previous band has landed.
      ST_WAIT: begin
        if (!halt && release_ok && ry_pitch_valid && (slot_busy_reg == 4'd0) && !land_reg) begin
          state_next = ST_BAND0;
        end
      end

      ST_BAND0: begin
        top_next       = band_top;
        bot_next       = band_bot;
        cand_addr_next = anchor_reg - {{(ADDR_W - 22) {1'b0}}, ry_pitch};
        state_next     = ST_BAND1;
      end

      ST_BAND1: begin
        first_src_next  = top_clamp ? 12'd0 : top_reg[11:0];
        top_extra_next  = top_clamp ? (~top_reg[RING_W-1:0] + 7'd1) : {RING_W{1'b0}};
        last_src_next   = bot_clamp ? hmax_reg : bot_reg[11:0];
        bot_extra_next  = bot_clamp ? bot_over[RING_W-1:0] : {RING_W{1'b0}};
        first_addr_next = (band_reg == {BAND_W{1'b0}}) ? prm_base : cand_addr_reg;
        top_ring_next   = top_reg[RING_W-1:0] ^ 7'h40;
        state_next      = ST_BAND2;
      end

      ST_BAND2: begin
        nsrc_next        = nsrc_full[ROWS_W-1:0];
        second_ring_next = first_src_reg[RING_W-1:0] + 7'd65;
        state_next       = ST_RESTART;
      end

      ST_RESTART: begin
        if (!halt) begin
          restart_next  = 1'b1;
          my_hi_next    = {WORD_W{1'b0}};
          stripe_next   = {STRIPE_W{1'b0}};
          land_ptr_next = 2'd0;
          state_next    = ST_HOLD;
        end
      end

      // The window shows the restarted guard one cycle after the pulse.
      ST_HOLD: begin
        state_next = ST_CLAIM;
      end

      ST_CLAIM: begin
        if (!halt && claim_ok) begin
          claim_next                      = 1'b1;
          my_hi_next                      = my_hi_reg + 9'd4;
          slot_busy_next[stripe_reg[1:0]] = 1'b1;
          slot_cnt_next[stripe_reg[1:0]]  = nsrc_reg;
          state_next                      = ST_STRIPE0;
        end
      end

      ST_STRIPE0: begin
        left_next  = stripe_reg == {STRIPE_W{1'b0}};
        right_next = (stripe_reg != {STRIPE_W{1'b0}}) && stripe_out;
        span_next  = stripe_wide ? 6'd63 : stripe_n[5:0] - 6'd1;
        col_x_next = stripe_x[12:0];
        state_next = ST_STRIPE1;
      end

      ST_STRIPE1: begin
        req_addr_next = first_addr_reg + {{(ADDR_W - 14) {1'b0}}, col_byte};
        req_len_next = !normal ? 2'd0 : prm_ten_bit ? span_reg[5:4] : {1'b0, span_reg[5]};
        req_fill_next = !normal || !span_reg[5];
        req_lim_next    = !normal ? 6'd0 : prm_ten_bit ? {2'd0, span_reg[3:0]} + 6'd1 :
                                                         {1'b0, span_reg[4:0]} + 6'd1;
        req_edge_next = left_reg ? 5'd0 : prm_ten_bit ? {1'b0, wmax_reg[3:0]} : wmax_reg[4:0];
        req_row_next = top_ring_reg;
        req_count_next = top_extra_reg + 7'd1;
        next_ring_next = second_ring_reg;
        rows_left_next = nsrc_reg;
        state_next = ST_STRIPE2;
      end

      ST_STRIPE2: begin
        req_valid_next = 1'b1;
        step_addr_next = step_sum;
        state_next     = ST_ROWS;
      end

      // One read per source row. Rows above the picture share the first
      // entry and rows below it share the last.
      ST_ROWS: begin
        if (fire) begin
          if (rows_left_reg == {{(ROWS_W - 1) {1'b0}}, 1'b1}) begin
            req_valid_next = 1'b0;
            state_next     = ST_NEXT;
          end else begin
            req_addr_next  = step_addr_reg;
            step_addr_next = step_sum;
            req_row_next   = next_ring_reg;
            next_ring_next = next_ring_reg + 7'd1;
            req_count_next = (rows_left_reg == 8'd2) ? bot_extra_reg + 7'd1 : 7'd1;
            rows_left_next = rows_left_reg - 8'd1;
          end
        end
      end

      ST_NEXT: begin
        if (stripe_reg == last_stripe_reg) begin
          anchor_next = anchor_reg + pitch_rows;
          band_next   = band_reg + {{(BAND_W - 1) {1'b0}}, 1'b1};
          if ({1'b0, band_reg} + 7'd1 == nbands_reg) begin
            state_next = ST_DONE;
          end else begin
            state_next = ST_WAIT;
          end
        end else begin
          stripe_next = stripe_reg + {{(STRIPE_W - 1) {1'b0}}, 1'b1};
          state_next  = ST_CLAIM;
        end
      end

      ST_DONE: begin
        state_next = ST_DONE;
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // Landing in stripe order
    if (done_valid) begin
      slot_cnt_next[done_slot] = slot_cnt_reg[done_slot] - {{(ROWS_W - 1) {1'b0}}, 1'b1};
    end
    if (land_ok && !halt) begin
      land_next                    = 1'b1;
      slot_busy_next[land_ptr_reg] = 1'b0;
      land_ptr_next                = land_ptr_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      state_reg       <= ST_IDLE;
      band_reg        <= {BAND_W{1'b0}};
      nbands_reg      <= {(BAND_W + 1) {1'b0}};
      stripe_reg      <= {STRIPE_W{1'b0}};
      last_stripe_reg <= {STRIPE_W{1'b0}};
      hmax_reg        <= 12'd0;
      wmax_reg        <= 13'd0;
      anchor_reg      <= {ADDR_W{1'b0}};
      first_src_reg   <= 12'd0;
      last_src_reg    <= 12'd0;
      top_extra_reg   <= {RING_W{1'b0}};
      bot_extra_reg   <= {RING_W{1'b0}};
      top_ring_reg    <= {RING_W{1'b0}};
      second_ring_reg <= {RING_W{1'b0}};
      nsrc_reg        <= {ROWS_W{1'b0}};
      rows_left_reg   <= {ROWS_W{1'b0}};
      next_ring_reg   <= {RING_W{1'b0}};
      my_hi_reg       <= {WORD_W{1'b0}};
      req_valid_reg   <= 1'b0;
      slot_busy_reg   <= 4'd0;
      land_ptr_reg    <= 2'd0;
      restart_reg     <= 1'b0;
      claim_reg       <= 1'b0;
      land_reg        <= 1'b0;
      for (i = 0; i < 4; i = i + 1) begin
        slot_cnt_reg[i] <= {ROWS_W{1'b0}};
      end
    end else begin
      state_reg       <= state_next;
      band_reg        <= band_next;
      nbands_reg      <= nbands_next;
      stripe_reg      <= stripe_next;
      last_stripe_reg <= last_stripe_next;
      hmax_reg        <= hmax_next;
      wmax_reg        <= wmax_next;
      anchor_reg      <= anchor_next;
      first_src_reg   <= first_src_next;
      last_src_reg    <= last_src_next;
      top_extra_reg   <= top_extra_next;
      bot_extra_reg   <= bot_extra_next;
      top_ring_reg    <= top_ring_next;
      second_ring_reg <= second_ring_next;
      nsrc_reg        <= nsrc_next;
      rows_left_reg   <= rows_left_next;
      next_ring_reg   <= next_ring_next;
      my_hi_reg       <= my_hi_next;
      req_valid_reg   <= req_valid_next;
      slot_busy_reg   <= slot_busy_next;
      land_ptr_reg    <= land_ptr_next;
      restart_reg     <= restart_next;
      claim_reg       <= claim_next;
      land_reg        <= land_next;
      for (i = 0; i < 4; i = i + 1) begin
        slot_cnt_reg[i] <= slot_cnt_next[i];
      end
    end
  end

  // Datapath registers, qualified by the state and request valid
  always @(posedge clk) begin
    cand_addr_reg  <= cand_addr_next;
    first_addr_reg <= first_addr_next;
    top_reg        <= top_next;
    bot_reg        <= bot_next;
    left_reg       <= left_next;
    right_reg      <= right_next;
    span_reg       <= span_next;
    col_x_reg      <= col_x_next;
    req_addr_reg   <= req_addr_next;
    step_addr_reg  <= step_addr_next;
    req_len_reg    <= req_len_next;
    req_row_reg    <= req_row_next;
    req_count_reg  <= req_count_next;
    req_fill_reg   <= req_fill_next;
    req_lim_reg    <= req_lim_next;
    req_edge_reg   <= req_edge_next;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign gd_restart      = restart_reg && !halt;
  assign gd_restart_band = band_reg;
  assign gd_restart_word = {WORD_W{1'b0}};
  assign gd_claim        = claim_reg && !halt;
  assign gd_land         = land_reg && !halt;

  assign req_valid       = req_valid_reg;
  assign req_addr        = req_addr_reg;
  assign req_len         = req_len_reg;
  assign req_row         = req_row_reg;
  assign req_count       = req_count_reg;
  assign req_word        = {stripe_reg[WORD_W-3:0], 2'b00};
  assign req_slot        = stripe_reg[1:0];
  assign req_fill        = req_fill_reg;
  assign req_lim         = req_lim_reg;
  assign req_edge        = req_edge_reg;

endmodule
