// =============================================================================
// kme_frac_input.v : integer record input, tag rule, checks and FIFO
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_input (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Job parameters
    input wire [             15:0] prm_in_tag,
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire                     prm_two_ref,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,

    // Input stream
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    // SAD and COST of the integer record are not used
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`KME_AXIS_DATA_W-1:0] s_axis_tdata,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                        s_axis_tlast,

    // Blocks to the sequencer, both references at once
    output wire                     blk_valid,
    input  wire                     blk_ready,
    output wire [             11:0] blk_x,
    output wire [             11:0] blk_y,
    output wire [2*`KME_MV_X_W-1:0] blk_mv_x,
    output wire [2*`KME_MV_Y_W-1:0] blk_mv_y,
    output wire [2*`KME_MV_X_W-1:0] blk_pmv_x,
    output wire [2*`KME_MV_Y_W-1:0] blk_pmv_y,
    output wire [2*`KME_FLAG_W-1:0] blk_flags,

    // Outcome of the job's input
    output wire                        in_done,
    output wire                        in_err_valid,
    output wire [`KME_FRAC_CODE_W-1:0] in_err_code,
    output wire [                31:0] in_err_index,
    output wire                        in_flush,
    output wire [                31:0] dropped
);

  // ---------------------------------------------------------------------------
  // Sizes and entry layout
  // ---------------------------------------------------------------------------
  localparam DEPTH = `KME_FRAC_IN_DEPTH;
  localparam ADDR_W = `KME_FRAC_IN_ADDR_W;
  localparam LEVEL_W = ADDR_W + 1;
  localparam PF_DEPTH = 2;
  localparam TAKEN_W = 19;
  localparam POS_W = 9;
  localparam RAM_W = 64;

  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH;
  localparam [1:0] PF_FULL = PF_DEPTH;

  // Block position in 8-sample units, then the record's own fields
  localparam E_X = 0;
  localparam E_Y = E_X + POS_W;
  localparam E_MV_X = E_Y + POS_W;
  localparam E_MV_Y = E_MV_X + `KME_MV_X_W;
  localparam E_PMV_X = E_MV_Y + `KME_MV_Y_W;
  localparam E_PMV_Y = E_PMV_X + `KME_MV_X_W;
  localparam E_FLAGS = E_PMV_Y + `KME_MV_Y_W;
  localparam ENTRY_W = E_FLAGS + `KME_FLAG_W;

  // ---------------------------------------------------------------------------
  // Beat fields
  // ---------------------------------------------------------------------------
  wire [ 1:0] beat_type;
  wire [15:0] beat_tag;
  wire [ 1:0] beat_status;
  wire [11:0] beat_x;
  wire [11:0] beat_y;
  wire [ 7:0] beat_mv_x;
  wire [ 7:0] beat_mv_y;
  wire [ 7:0] beat_pmv_x;
  wire [ 6:0] beat_pmv_y;
  wire [31:0] beat_count;

  assign beat_type   = s_axis_tdata[`KME_B_TYPE];
  assign beat_tag    = s_axis_tdata[`KME_B_TAG];
  assign beat_status = s_axis_tdata[`KME_B_STATUS];
  assign beat_x      = s_axis_tdata[`KME_B_BLOCK_X];
  assign beat_y      = s_axis_tdata[`KME_B_BLOCK_Y];
  assign beat_mv_x   = s_axis_tdata[`KME_B_MV_X];
  assign beat_mv_y   = s_axis_tdata[`KME_B_MV_Y];
  assign beat_pmv_x  = s_axis_tdata[`KME_B_PMV_X];
  assign beat_pmv_y  = s_axis_tdata[`KME_B_PMV_Y];
  assign beat_count  = s_axis_tdata[`KME_B_COUNT];

  // ---------------------------------------------------------------------------
  // Expected record walk
  // ---------------------------------------------------------------------------
  reg  [              11:0] exp_x_reg;
  reg  [              11:0] exp_y_reg;
  reg                       exp_ref_reg;
  reg  [`KME_CTU_IDX_W-1:0] ctu_col_reg;
  reg  [`KME_CTU_IDX_W-1:0] ctu_row_reg;
  reg                       walk_done_reg;
  reg  [       TAKEN_W-1:0] taken_reg;

  reg  [              11:0] walk_x;
  reg  [              11:0] walk_y;
  reg  [`KME_CTU_IDX_W-1:0] walk_col;
  reg  [`KME_CTU_IDX_W-1:0] walk_row;
  reg                       walk_done;

  wire [              12:0] block_size;
  wire [              12:0] x_step;
  wire [              12:0] y_step;
  wire [  `KME_CTU_IDX_W:0] col_step;
  wire [  `KME_CTU_IDX_W:0] row_step;
  wire [              12:0] next_ctu_x;
  wire [              12:0] next_ctu_y;
  wire                      stay_in_row;
  wire                      stay_in_ctu;
  wire                      next_col_inside;
  wire                      next_row_inside;
  wire                      last_ref;

  assign block_size = 13'd8 << prm_block;
  assign x_step = {1'b0, exp_x_reg} + block_size;
  assign y_step = {1'b0, exp_y_reg} + block_size;
  assign col_step = {1'b0, ctu_col_reg} + 1'b1;
  assign row_step = {1'b0, ctu_row_reg} + 1'b1;
  assign next_ctu_x = {col_step, 6'd0};
  assign next_ctu_y = {row_step, 6'd0};

  // A block lies in the CTU while the step leaves bits 5:0 nonzero
  assign stay_in_row = (x_step[5:0] != 6'd0) & (x_step < prm_width);
  assign stay_in_ctu = (y_step[5:0] != 6'd0) & (y_step < {1'b0, prm_height});
  assign next_col_inside = next_ctu_x < prm_width;
  assign next_row_inside = next_ctu_y < {1'b0, prm_height};
  assign last_ref = ~prm_two_ref | exp_ref_reg;

  // Position after the last reference of the expected block
  always @(*) begin
    walk_x    = exp_x_reg;
    walk_y    = exp_y_reg;
    walk_col  = ctu_col_reg;
    walk_row  = ctu_row_reg;
    walk_done = 1'b0;
    if (stay_in_row) begin
      walk_x = x_step[11:0];
    end else if (stay_in_ctu) begin
      walk_x = {ctu_col_reg, 6'd0};
      walk_y = y_step[11:0];
    end else if (next_col_inside) begin
      walk_col = col_step[`KME_CTU_IDX_W-1:0];
      walk_x   = next_ctu_x[11:0];
      walk_y   = {ctu_row_reg, 6'd0};
    end else if (next_row_inside) begin
      walk_col = {`KME_CTU_IDX_W{1'b0}};
      walk_row = row_step[`KME_CTU_IDX_W-1:0];
      walk_x   = 12'd0;
      walk_y   = next_ctu_y[11:0];
    end else begin
      walk_done = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  wire                               take;
  wire                               tag_match;
  wire                               is_record;
  wire                               is_trailer;
  wire                               format_bad;
  wire                               block_bad;
  wire                               pos_bad;
  wire                               ref_bad;
  wire                               vector_bad;
  wire                               pmv_bad;
  wire                               count_bad;
  wire signed [                 8:0] range_x_pos;
  wire signed [                 8:0] range_x_neg;
  wire signed [                 8:0] range_y_pos;
  wire signed [                 8:0] range_y_neg;
  wire signed [                 8:0] mv_x_value;
  wire signed [                 8:0] mv_y_value;
  wire signed [                 8:0] pmv_x_value;
  wire signed [                 8:0] pmv_y_value;
  reg         [`KME_FRAC_CODE_W-1:0] code;

  assign take = s_axis_tvalid & s_axis_tready;
  assign tag_match = beat_tag == prm_in_tag;
  assign is_record = beat_type == `KME_TYPE_RECORD;
  assign is_trailer = beat_type == `KME_TYPE_TRAILER;
  assign format_bad = ~((is_record & ~s_axis_tlast) | (is_trailer & s_axis_tlast));
  assign block_bad = s_axis_tdata[`KME_B_BLOCK] != prm_block;
  assign pos_bad = (beat_x != exp_x_reg) | (beat_y != exp_y_reg);
  assign ref_bad = s_axis_tdata[`KME_B_REF] != exp_ref_reg;

  // Range limits compared as signed values, so no absolute value is formed
  assign range_x_pos = $signed({2'b00, prm_range_x});
  assign range_x_neg = -range_x_pos;
  assign range_y_pos = $signed({3'b000, prm_range_y});
  assign range_y_neg = -range_y_pos;
  assign mv_x_value = $signed({beat_mv_x[7], beat_mv_x});
  assign mv_y_value = $signed({beat_mv_y[7], beat_mv_y});
  assign pmv_x_value = $signed({beat_pmv_x[7], beat_pmv_x});
  assign pmv_y_value = $signed({{2{beat_pmv_y[6]}}, beat_pmv_y});

  assign vector_bad = (mv_x_value > range_x_pos) | (mv_x_value < range_x_neg) |
      (mv_y_value > range_y_pos) | (mv_y_value < range_y_neg);
  assign pmv_bad = (pmv_x_value > range_x_pos) | (pmv_x_value < range_x_neg) |
      (pmv_y_value > range_y_pos) | (pmv_y_value < range_y_neg);
  assign count_bad = beat_count != {{(32 - TAKEN_W) {1'b0}}, taken_reg};

  // Lowest failing code of the beat
  always @(*) begin
    code = `KME_FRAC_CODE_NONE;
    if (format_bad) begin
      code = `KME_FRAC_CODE_FORMAT;
    end else if (is_record) begin
      if (walk_done_reg) begin
        code = `KME_FRAC_CODE_EXTRA;
      end else if (block_bad) begin
        code = `KME_FRAC_CODE_BLOCK;
      end else if (pos_bad) begin
        code = `KME_FRAC_CODE_POS;
      end else if (ref_bad) begin
        code = `KME_FRAC_CODE_REF;
      end else if (vector_bad) begin
        code = `KME_FRAC_CODE_VECTOR;
      end else if (pmv_bad) begin
        code = `KME_FRAC_CODE_PMV;
      end
    end else begin
      case (beat_status)
        `KME_ST_DONE: begin
          if (~walk_done_reg) begin
            code = `KME_FRAC_CODE_EARLY;
          end else if (count_bad) begin
            code = `KME_FRAC_CODE_COUNT;
          end
        end
        `KME_ST_ERROR:   code = `KME_FRAC_CODE_ERROR;
        `KME_ST_ABORTED: code = `KME_FRAC_CODE_ABORTED;
        default:         code = `KME_FRAC_CODE_NONE;
      endcase
    end
  end

  wire checked;
  wire fail;
  wire push;
  wire close;
  wire drop;
  wire trailer_done;
  wire trailer_flush;

  assign checked = take & tag_match;
  assign fail = checked & (code != `KME_FRAC_CODE_NONE);
  assign push = checked & is_record & (code == `KME_FRAC_CODE_NONE);
  assign close = checked & (is_trailer | fail);
  assign drop = take & ~tag_match;
  assign trailer_done  = checked & is_trailer & (beat_status == `KME_ST_DONE) &
      (code == `KME_FRAC_CODE_NONE);
  assign trailer_flush = checked & is_trailer & (beat_status == `KME_ST_FLUSHED) &
      (code == `KME_FRAC_CODE_NONE);

  // ---------------------------------------------------------------------------
  // Input state and outcome
  // ---------------------------------------------------------------------------
  reg                         open_reg;
  reg                         tready_reg;
  reg                         done_reg;
  reg                         err_valid_reg;
  reg  [`KME_FRAC_CODE_W-1:0] err_code_reg;
  reg  [         TAKEN_W-1:0] err_index_reg;
  reg                         flush_reg;
  reg  [                31:0] dropped_reg;

  wire                        open_next;
  wire                        room_next;
  wire                        wq_room_next;
  wire                        tready_next;

  assign open_next   = ~job_stop & (job_clear | (open_reg & ~close));
  assign tready_next = open_next & room_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      tready_reg    <= 1'b0;
      done_reg      <= 1'b0;
      err_valid_reg <= 1'b0;
      err_code_reg  <= `KME_FRAC_CODE_NONE;
      err_index_reg <= {TAKEN_W{1'b0}};
      flush_reg     <= 1'b0;
      dropped_reg   <= 32'd0;
      exp_x_reg     <= 12'd0;
      exp_y_reg     <= 12'd0;
      exp_ref_reg   <= 1'b0;
      ctu_col_reg   <= {`KME_CTU_IDX_W{1'b0}};
      ctu_row_reg   <= {`KME_CTU_IDX_W{1'b0}};
      walk_done_reg <= 1'b0;
      taken_reg     <= {TAKEN_W{1'b0}};
    end else begin
      open_reg      <= open_next;
      tready_reg    <= tready_next & wq_room_next;
      err_valid_reg <= fail;
      flush_reg     <= trailer_flush;

      if (job_clear) begin
        done_reg      <= 1'b0;
        err_code_reg  <= `KME_FRAC_CODE_NONE;
        err_index_reg <= {TAKEN_W{1'b0}};
        dropped_reg   <= 32'd0;
        exp_x_reg     <= 12'd0;
        exp_y_reg     <= 12'd0;
        exp_ref_reg   <= 1'b0;
        ctu_col_reg   <= {`KME_CTU_IDX_W{1'b0}};
        ctu_row_reg   <= {`KME_CTU_IDX_W{1'b0}};
        walk_done_reg <= 1'b0;
        taken_reg     <= {TAKEN_W{1'b0}};
      end else begin
        if (trailer_done) begin
          done_reg <= 1'b1;
        end
        if (fail) begin
          err_code_reg  <= code;
          err_index_reg <= taken_reg;
        end
        if (drop) begin
          dropped_reg <= dropped_reg + 32'd1;
        end
        if (push) begin
          taken_reg <= taken_reg + 1'b1;
          if (last_ref) begin
            exp_x_reg     <= walk_x;
            exp_y_reg     <= walk_y;
            exp_ref_reg   <= 1'b0;
            ctu_col_reg   <= walk_col;
            ctu_row_reg   <= walk_row;
            walk_done_reg <= walk_done;
          end else begin
            exp_ref_reg <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // Two entries, because a beat can be taken in a cycle in which the memory is
  // read, and ready only drops in the cycle after.
  reg  [        1:0] wq_count_reg;
  reg                wq_head_reg;
  reg  [ENTRY_W-1:0] wq_entry0_reg;
  reg  [ENTRY_W-1:0] wq_entry1_reg;
  reg  [        1:0] wq_count_next;

  wire [ENTRY_W-1:0] beat_entry;
  wire               wq_valid;
  wire               wq_pop;
  wire               wq_tail;
  wire [ENTRY_W-1:0] wq_head_entry;

  assign beat_entry[E_X+:POS_W]           = beat_x[11:3];
  assign beat_entry[E_Y+:POS_W]           = beat_y[11:3];
  assign beat_entry[E_MV_X+:`KME_MV_X_W]  = beat_mv_x;
  assign beat_entry[E_MV_Y+:`KME_MV_Y_W]  = beat_mv_y[`KME_MV_Y_W-1:0];
  assign beat_entry[E_PMV_X+:`KME_MV_X_W] = beat_pmv_x;
  assign beat_entry[E_PMV_Y+:`KME_MV_Y_W] = beat_pmv_y;
  assign beat_entry[E_FLAGS+:`KME_FLAG_W] = s_axis_tdata[`KME_B_EARLY:`KME_B_CAP];

  always @(*) begin
    wq_count_next = wq_count_reg;
    if (push & ~wq_pop) begin
      wq_count_next = wq_count_reg + 1'b1;
    end else if (wq_pop & ~push) begin
      wq_count_next = wq_count_reg - 1'b1;
    end
    if (job_clear) begin
      wq_count_next = 2'd0;
    end
  end

  assign wq_valid      = wq_count_reg != 2'd0;
  assign wq_tail       = wq_head_reg ^ wq_count_reg[0];
  assign wq_head_entry = wq_head_reg ? wq_entry1_reg : wq_entry0_reg;
  assign wq_room_next  = wq_count_next != 2'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_count_reg <= 2'd0;
      wq_head_reg  <= 1'b0;
    end else begin
      wq_count_reg <= wq_count_next;
      if (job_clear) begin
        wq_head_reg <= 1'b0;
      end else if (wq_pop) begin
        wq_head_reg <= ~wq_head_reg;
      end
    end
  end

  // Write entries are guarded by the count, so they have no reset.
  always @(posedge clk) begin
    if (push & ~wq_tail) begin
      wq_entry0_reg <= beat_entry;
    end
    if (push & wq_tail) begin
      wq_entry1_reg <= beat_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO memory
  // ---------------------------------------------------------------------------
  // Reads come first whenever the prefetch stage has room, so the sequencer is
  // never held up behind a burst. Writes take the other cycles, and an entry
  // that finds the memory empty goes straight to the prefetch stage.
  reg  [LEVEL_W-1:0] ram_count_reg;
  reg  [ ADDR_W-1:0] wr_ptr_reg;
  reg  [ ADDR_W-1:0] rd_ptr_reg;
  reg                rd_pend_reg;
  reg  [        1:0] pf_count_reg;
  reg                pf_head_reg;
  reg  [ENTRY_W-1:0] pf_entry0_reg;
  reg  [ENTRY_W-1:0] pf_entry1_reg;

  wire               bypass;
  wire               ram_we;
  wire               ram_re;
  // The macro word is wider than an entry, and its top bits are not used
  // verilator lint_off UNUSEDSIGNAL
  wire [  RAM_W-1:0] ram_word;
  // verilator lint_on UNUSEDSIGNAL
  wire               pf_push;
  wire               pf_pop;
  wire [ENTRY_W-1:0] pf_in;
  wire [ENTRY_W-1:0] pf_head_entry;
  wire               pf_tail;
  wire [        2:0] pf_claimed;

  assign pf_claimed = {1'b0, pf_count_reg} + {2'b00, rd_pend_reg};
  assign ram_re = (ram_count_reg != {LEVEL_W{1'b0}}) & (pf_claimed < {1'b0, PF_FULL}) & ~job_clear;
  assign bypass = wq_valid & (ram_count_reg == {LEVEL_W{1'b0}}) & ~rd_pend_reg &
      (pf_count_reg != PF_FULL);
  assign ram_we = wq_valid & ~bypass & ~ram_re & ~job_clear;
  assign wq_pop = (bypass | ram_we) & ~job_clear;

  kme_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (RAM_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_we | ram_re),
      .we   (ram_we),
      .addr (ram_we ? wr_ptr_reg : rd_ptr_reg),
      .wdata({{(RAM_W - ENTRY_W) {1'b0}}, wq_head_entry}),
      .rdata(ram_word)
  );

  // Prefetch stage of two entries
  assign pf_push       = (bypass | rd_pend_reg) & ~job_clear;
  assign pf_in         = rd_pend_reg ? ram_word[ENTRY_W-1:0] : wq_head_entry;
  assign pf_tail       = pf_head_reg ^ pf_count_reg[0];
  assign pf_head_entry = pf_head_reg ? pf_entry1_reg : pf_entry0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_count_reg <= {LEVEL_W{1'b0}};
      wr_ptr_reg    <= {ADDR_W{1'b0}};
      rd_ptr_reg    <= {ADDR_W{1'b0}};
      rd_pend_reg   <= 1'b0;
      pf_count_reg  <= 2'd0;
      pf_head_reg   <= 1'b0;
    end else if (job_clear) begin
      ram_count_reg <= {LEVEL_W{1'b0}};
      wr_ptr_reg    <= {ADDR_W{1'b0}};
      rd_ptr_reg    <= {ADDR_W{1'b0}};
      rd_pend_reg   <= 1'b0;
      pf_count_reg  <= 2'd0;
      pf_head_reg   <= 1'b0;
    end else begin
      rd_pend_reg <= ram_re;
      if (ram_we) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (ram_we & ~ram_re) begin
        ram_count_reg <= ram_count_reg + 1'b1;
      end else if (ram_re & ~ram_we) begin
        ram_count_reg <= ram_count_reg - 1'b1;
      end
      if (pf_push & ~pf_pop) begin
        pf_count_reg <= pf_count_reg + 1'b1;
      end else if (pf_pop & ~pf_push) begin
        pf_count_reg <= pf_count_reg - 1'b1;
      end
      if (pf_pop) begin
        pf_head_reg <= ~pf_head_reg;
      end
    end
  end

  // Prefetch entries are guarded by the count, so they have no reset.
  always @(posedge clk) begin
    if (pf_push & ~pf_tail) begin
      pf_entry0_reg <= pf_in;
    end
    if (pf_push & pf_tail) begin
      pf_entry1_reg <= pf_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Block register
  // ---------------------------------------------------------------------------
  // Records of a block arrive one per cycle, reference 0 into the low half.
  reg                      blk_valid_reg;
  reg                      blk_half_reg;
  reg  [        POS_W-1:0] blk_x_reg;
  reg  [        POS_W-1:0] blk_y_reg;
  reg  [2*`KME_MV_X_W-1:0] blk_mv_x_reg;
  reg  [2*`KME_MV_Y_W-1:0] blk_mv_y_reg;
  reg  [2*`KME_MV_X_W-1:0] blk_pmv_x_reg;
  reg  [2*`KME_MV_Y_W-1:0] blk_pmv_y_reg;
  reg  [2*`KME_FLAG_W-1:0] blk_flags_reg;

  wire                     blk_take;
  wire                     blk_load;
  wire                     load_low;
  wire                     load_high;
  wire                     clear_high;

  assign blk_take   = blk_valid_reg & blk_ready;
  assign pf_pop     = (~blk_valid_reg | blk_ready) & (pf_count_reg != 2'd0) & ~job_clear;
  assign blk_load   = pf_pop;
  assign load_low   = blk_load & ~blk_half_reg;
  assign load_high  = blk_load & blk_half_reg;
  assign clear_high = blk_load & ~prm_two_ref;

  always @(posedge clk) begin
    if (!rst_n) begin
      blk_valid_reg <= 1'b0;
      blk_half_reg  <= 1'b0;
    end else if (job_clear) begin
      blk_valid_reg <= 1'b0;
      blk_half_reg  <= 1'b0;
    end else if (blk_load) begin
      blk_valid_reg <= ~prm_two_ref | blk_half_reg;
      blk_half_reg  <= prm_two_ref & ~blk_half_reg;
    end else if (blk_take) begin
      blk_valid_reg <= 1'b0;
    end
  end

  // The payload is guarded by blk_valid, so it has no reset.
  always @(posedge clk) begin
    if (load_low) begin
      blk_x_reg                     <= pf_head_entry[E_X+:POS_W];
      blk_y_reg                     <= pf_head_entry[E_Y+:POS_W];
      blk_mv_x_reg[0+:`KME_MV_X_W]  <= pf_head_entry[E_MV_X+:`KME_MV_X_W];
      blk_mv_y_reg[0+:`KME_MV_Y_W]  <= pf_head_entry[E_MV_Y+:`KME_MV_Y_W];
      blk_pmv_x_reg[0+:`KME_MV_X_W] <= pf_head_entry[E_PMV_X+:`KME_MV_X_W];
      blk_pmv_y_reg[0+:`KME_MV_Y_W] <= pf_head_entry[E_PMV_Y+:`KME_MV_Y_W];
      blk_flags_reg[0+:`KME_FLAG_W] <= pf_head_entry[E_FLAGS+:`KME_FLAG_W];
    end
    if (load_high) begin
      blk_mv_x_reg[`KME_MV_X_W+:`KME_MV_X_W]  <= pf_head_entry[E_MV_X+:`KME_MV_X_W];
      blk_mv_y_reg[`KME_MV_Y_W+:`KME_MV_Y_W]  <= pf_head_entry[E_MV_Y+:`KME_MV_Y_W];
      blk_pmv_x_reg[`KME_MV_X_W+:`KME_MV_X_W] <= pf_head_entry[E_PMV_X+:`KME_MV_X_W];
      blk_pmv_y_reg[`KME_MV_Y_W+:`KME_MV_Y_W] <= pf_head_entry[E_PMV_Y+:`KME_MV_Y_W];
      blk_flags_reg[`KME_FLAG_W+:`KME_FLAG_W] <= pf_head_entry[E_FLAGS+:`KME_FLAG_W];
    end
    if (clear_high) begin
      blk_mv_x_reg[`KME_MV_X_W+:`KME_MV_X_W]  <= {`KME_MV_X_W{1'b0}};
      blk_mv_y_reg[`KME_MV_Y_W+:`KME_MV_Y_W]  <= {`KME_MV_Y_W{1'b0}};
      blk_pmv_x_reg[`KME_MV_X_W+:`KME_MV_X_W] <= {`KME_MV_X_W{1'b0}};
      blk_pmv_y_reg[`KME_MV_Y_W+:`KME_MV_Y_W] <= {`KME_MV_Y_W{1'b0}};
      blk_flags_reg[`KME_FLAG_W+:`KME_FLAG_W] <= {`KME_FLAG_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  // Every record taken and not yet handed on counts, the block register
  // included, so the input holds exactly DEPTH records when it stalls.
  reg  [LEVEL_W-1:0] occ_reg;
  reg  [LEVEL_W-1:0] occ_next;
  wire [LEVEL_W-1:0] blk_records;

  assign blk_records = prm_two_ref ? {{(LEVEL_W - 2) {1'b0}}, 2'd2} : {{(LEVEL_W - 1) {1'b0}}, 1'b1};

  always @(*) begin
    occ_next = occ_reg;
    if (blk_take) begin
      occ_next = occ_next - blk_records;
    end
    if (push) begin
      occ_next = occ_next + 1'b1;
    end
    if (job_clear) begin
      occ_next = {LEVEL_W{1'b0}};
    end
  end

  assign room_next = occ_next != LEVEL_FULL;

  always @(posedge clk) begin
    if (!rst_n) begin
      occ_reg <= {LEVEL_W{1'b0}};
    end else begin
      occ_reg <= occ_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // A beat offered in the job_clear cycle is left on the stream, because the
  // clear would drop it. The new job takes it in the next cycle.
  assign s_axis_tready = rst_n & tready_reg & ~job_stop & ~job_clear;

  assign blk_valid     = blk_valid_reg;
  assign blk_x         = {blk_x_reg, 3'd0};
  assign blk_y         = {blk_y_reg, 3'd0};
  assign blk_mv_x      = blk_mv_x_reg;
  assign blk_mv_y      = blk_mv_y_reg;
  assign blk_pmv_x     = blk_pmv_x_reg;
  assign blk_pmv_y     = blk_pmv_y_reg;
  assign blk_flags     = blk_flags_reg;

  assign in_done       = done_reg;
  assign in_err_valid  = err_valid_reg;
  assign in_err_code   = err_code_reg;
  assign in_err_index  = {{(32 - TAKEN_W) {1'b0}}, err_index_reg};
  assign in_flush      = flush_reg;
  assign dropped       = dropped_reg;

endmodule
