// =============================================================================
// kme_search_ctu.v : CTU tracking, allocation, retire and release
// =============================================================================
`include "kme_defs.vh"

module kme_search_ctu (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Job parameters
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire                     prm_two_ref,
    input wire                     prm_no_ref,
    input wire [    `KME_RX_W-1:0] prm_range_x,

    // CTU walk
    input  wire                      ctu_valid,
    output wire                      ctu_ready,
    input  wire [`KME_CTU_IDX_W-1:0] ctu_col,
    input  wire [`KME_CTU_IDX_W-1:0] ctu_row,
    input  wire                      ctu_row_last,
    input  wire                      ctu_last,

    // Slot and guard state
    input wire [               3:0] cb_slot_full,
    input wire [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input wire [   `KME_WORD_W-1:0] win0_gd_mid,
    input wire [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input wire [   `KME_WORD_W-1:0] win1_gd_mid,

    // Release of a finished CTU
    output wire                   cb_release_valid,
    output wire [            1:0] cb_release_slot,
    output wire [            1:0] gd_release,
    output wire [`KME_WORD_W-1:0] gd_release_word,
    output wire                   row_release,

    // Result half allocation
    output wire                    res_ctu_valid,
    input  wire                    res_ctu_ready,
    output wire [`KME_REC_IDX_W:0] res_ctu_nrec,

    // CTU entry and retire at the predictor unit
    output wire                      pctu_valid,
    input  wire                      pctu_ready,
    output wire                      pctu_half,
    output wire [`KME_CTU_IDX_W-1:0] pctu_col,
    output wire [`KME_CTU_IDX_W-1:0] pctu_row,
    output wire [               1:0] pctu_slot,
    output wire                      prt_valid,
    input  wire                      prt_ready,
    output wire                      prt_half,
    output wire                      prt_drop,

    // Halves seen by the dispatcher
    output wire [                 1:0] half_start,
    output wire [                 1:0] half_open,
    output wire [                 1:0] half_chain,
    output wire                        half_head,
    output wire [                 7:0] half_cols,
    output wire [                 7:0] half_rows,
    output wire [2*`KME_CTU_IDX_W-1:0] half_col,
    output wire [2*`KME_CTU_IDX_W-1:0] half_row,
    output wire [                 3:0] half_slot,
    input  wire [                 1:0] all_sent,
    input  wire [                 1:0] quiet,

    output wire empty,
    output wire done
);

  localparam CW = `KME_CTU_IDX_W;
  localparam WW = `KME_WORD_W;
  localparam NW = `KME_REC_IDX_W + 1;

  // ---------------------------------------------------------------------------
  // Entry storage, two CTUs in search
  // ---------------------------------------------------------------------------
  // CTU number k is kept in entry k mod 2, which is also its results half.
  reg  [   1:0] count_reg;
  reg  [   1:0] count_next;
  reg           head_reg;
  reg           head_next;
  reg  [   1:0] number_reg;
  reg  [   1:0] number_next;

  reg           alloc_reg                      [0:1];
  reg           alloc_next                     [0:1];
  reg           accepted_reg                   [0:1];
  reg           accepted_next                  [0:1];
  reg           ready_reg                      [0:1];
  reg           ready_next                     [0:1];

  reg  [CW-1:0] col_reg                        [0:1];
  reg  [CW-1:0] row_reg                        [0:1];
  reg           row_last_reg                   [0:1];
  reg           last_reg                       [0:1];
  reg  [   1:0] slot_reg                       [0:1];
  reg  [   3:0] cols_reg                       [0:1];
  reg  [   3:0] rows_reg                       [0:1];
  reg  [WW-1:0] ready_word_reg                 [0:1];
  reg  [WW-1:0] free_word_reg                  [0:1];

  wire          tail = head_reg ^ count_reg[0];
  wire          other = ~head_reg;
  wire [   1:0] entry_valid;

  assign entry_valid[0] = (count_reg == 2'd2) || ((count_reg == 2'd1) && !head_reg);
  assign entry_valid[1] = (count_reg == 2'd2) || ((count_reg == 2'd1) && head_reg);

  // ---------------------------------------------------------------------------
  // Descriptor intake
  // ---------------------------------------------------------------------------
  wire take = ctu_valid && ctu_ready;
  wire [`KME_WIDTH_W-1:0] remain_x = prm_width - {1'b0, ctu_col, 6'd0};
  wire [`KME_WIDTH_W-1:0] remain_y = {1'b0, prm_height} - {1'b0, ctu_row, 6'd0};
  wire remain_x_full = (remain_x[`KME_WIDTH_W-1:6] != 0);
  wire remain_y_full = (remain_y[`KME_WIDTH_W-1:6] != 0);

  // Blocks of a partial CTU, ceil(remain / N) on the low six bits
  function [3:0] part_blocks;
    input [1:0] block;
    input [5:0] remain;
    begin
      case (block)
        `KME_BLK_8:  part_blocks = {1'b0, remain[5:3]} + {3'd0, remain[2:0] != 3'd0};
        `KME_BLK_16: part_blocks = {2'b00, remain[5:4]} + {3'd0, remain[3:0] != 4'd0};
        `KME_BLK_32: part_blocks = {3'b000, remain[5]} + {3'd0, remain[4:0] != 5'd0};
        default:     part_blocks = 4'd1;
      endcase
    end
  endfunction

  reg [3:0] grid_blocks;

  always @* begin
    case (prm_block)
      `KME_BLK_8:  grid_blocks = 4'd8;
      `KME_BLK_16: grid_blocks = 4'd4;
      `KME_BLK_32: grid_blocks = 4'd2;
      default:     grid_blocks = 4'd1;
    endcase
  end

  wire [3:0] take_cols = remain_x_full ? grid_blocks : part_blocks(prm_block, remain_x[5:0]);
  wire [3:0] take_rows = remain_y_full ? grid_blocks : part_blocks(prm_block, remain_y[5:0]);
  wire [`KME_XE_W-1:0] take_x = {1'b0, ctu_col, 6'd0};
  // Only the word index of these two columns is kept
  // verilator lint_off UNUSEDSIGNAL
  wire [`KME_XE_W-1:0] take_ready_x = take_x + 13'd127 + {6'd0, prm_range_x};
  wire [`KME_XE_W-1:0] take_free_x = take_x + 13'd128 - {6'd0, prm_range_x};
  // verilator lint_on UNUSEDSIGNAL

  assign ctu_ready = (count_reg != 2'd2) && !job_stop && !job_clear;

  always @(posedge clk) begin
    if (take) begin
      col_reg[tail]        <= ctu_col;
      row_reg[tail]        <= ctu_row;
      row_last_reg[tail]   <= ctu_row_last;
      last_reg[tail]       <= ctu_last;
      slot_reg[tail]       <= number_reg;
      cols_reg[tail]       <= take_cols;
      rows_reg[tail]       <= take_rows;
      ready_word_reg[tail] <= take_ready_x[`KME_XE_W-1:4];
      free_word_reg[tail]  <= take_free_x[`KME_XE_W-1:4];
    end
  end

  // ---------------------------------------------------------------------------
  // Readiness
  // ---------------------------------------------------------------------------
  // Once set, readiness holds: the guard's mid only grows within a band and
  // the band moves on only after this CTU's row is released.
  reg     [1:0] ready_now;
  integer       e;

  always @* begin
    for (e = 0; e < 2; e = e + 1) begin : readiness
      reg slot_ready;
      reg win0_ready;
      reg win1_ready;
      reg window_ok;
      slot_ready   = cb_slot_full[slot_reg[e]];
      win0_ready   = (win0_gd_band == row_reg[e]) && (win0_gd_mid > ready_word_reg[e]);
      win1_ready   = (win1_gd_band == row_reg[e]) && (win1_gd_mid > ready_word_reg[e]);
      window_ok    = prm_no_ref || (win0_ready && (!prm_two_ref || win1_ready));
      ready_now[e] = entry_valid[e] && slot_ready && window_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // Result half allocation
  // ---------------------------------------------------------------------------
  reg offer_valid_reg;
  reg offer_valid_next;
  reg offer_entry_reg;
  reg offer_entry_next;
  reg [NW-1:0] offer_nrec_reg;
  reg [NW-1:0] offer_nrec_next;

  wire offer_pick = alloc_reg[head_reg] ? other : head_reg;
  wire offer_head = entry_valid[head_reg] && !alloc_reg[head_reg];
  wire offer_other = entry_valid[other] && !alloc_reg[other];
  wire offer_want = offer_head || offer_other;
  wire [3:0] offer_cols = cols_reg[offer_pick];
  wire [3:0] offer_rows = rows_reg[offer_pick];
  wire [6:0] offer_blocks = ({7{offer_rows[0]}} & {3'd0, offer_cols}) +
                            ({7{offer_rows[1]}} & {2'd0, offer_cols, 1'b0}) +
                            ({7{offer_rows[2]}} & {1'd0, offer_cols, 2'b00}) +
                            ({7{offer_rows[3]}} & {offer_cols, 3'b000});
  wire offer_done = offer_valid_reg && res_ctu_ready;

  // ---------------------------------------------------------------------------
  // Entry at the predictor unit
  // ---------------------------------------------------------------------------
  reg pred_valid_reg;
  reg pred_valid_next;
  reg pred_entry_reg;
  reg pred_entry_next;

  wire pred_pick = accepted_reg[head_reg] ? other : head_reg;
  wire pred_head = entry_valid[head_reg] && !accepted_reg[head_reg];
  wire pred_other = entry_valid[other] && !accepted_reg[other];
  wire pred_want = (pred_head || pred_other) && !prm_no_ref;
  wire pred_done = pred_valid_reg && pctu_ready;

  // ---------------------------------------------------------------------------
  // Retire of the oldest CTU
  // ---------------------------------------------------------------------------
  // A retire goes to the predictor unit for every CTU that it accepted. The
  // releases follow the retire transfer, so the next band of the fetch engine
  // cannot start before the predictor unit holds the row's bottom vectors.
  wire head_offers = (offer_valid_reg && (offer_entry_reg == head_reg)) ||
                     (pred_valid_reg && (pred_entry_reg == head_reg));
  wire head_done = entry_valid[head_reg] && all_sent[head_reg] && quiet[head_reg];
  wire head_drop = entry_valid[head_reg] && job_stop && !all_sent[head_reg] && quiet[head_reg] &&
                   !head_offers;

  reg retire_valid_reg;
  reg retire_valid_next;
  reg retire_drop_reg;
  reg retire_drop_next;

  wire retire_done = retire_valid_reg && prt_ready;
  wire retire_start = !prm_no_ref && !retire_valid_reg && (head_done || (head_drop && accepted_reg[head_reg]));
  wire drop_silent = !prm_no_ref && !retire_valid_reg && head_drop && !accepted_reg[head_reg];

  // A job with no reference searches nothing, so the predictor unit never
  // sees its CTUs and each one leaves once its half is allocated and its
  // slot is full. A CTU left under a stop goes without a release.
  wire skip_release = prm_no_ref && entry_valid[head_reg] && alloc_reg[head_reg] && ready_reg[head_reg];
  wire skip_drop = prm_no_ref && entry_valid[head_reg] && job_stop && !head_offers && !skip_release;
  wire pop = retire_done || drop_silent || skip_release || skip_drop;

  reg cb_release_reg;
  reg cb_release_next;
  reg [1:0] cb_slot_reg;
  reg [1:0] cb_slot_next;
  reg [1:0] gd_release_reg;
  reg [1:0] gd_release_next;
  reg [WW-1:0] gd_word_reg;
  reg [WW-1:0] gd_word_next;
  reg row_release_reg;
  reg row_release_next;
  reg done_reg;
  reg done_next;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always @* begin
    count_next        = count_reg + {1'b0, take} - {1'b0, pop};
    head_next         = head_reg ^ pop;
    number_next       = number_reg + {1'b0, take};
    offer_valid_next  = offer_valid_reg;
    offer_entry_next  = offer_entry_reg;
    offer_nrec_next   = offer_nrec_reg;
    pred_valid_next   = pred_valid_reg;
    pred_entry_next   = pred_entry_reg;
    retire_valid_next = retire_valid_reg;
    retire_drop_next  = retire_drop_reg;
    cb_release_next   = 1'b0;
    cb_slot_next      = cb_slot_reg;
    gd_release_next   = 2'b00;
    gd_word_next      = gd_word_reg;
    row_release_next  = 1'b0;
    done_next         = done_reg;

    for (e = 0; e < 2; e = e + 1) begin
      alloc_next[e]    = alloc_reg[e];
      accepted_next[e] = accepted_reg[e];
      ready_next[e]    = ready_reg[e] || ready_now[e];
    end

    // Allocation handshake
    if (offer_done) begin
      offer_valid_next            = 1'b0;
      alloc_next[offer_entry_reg] = 1'b1;
    end else if (!offer_valid_reg && offer_want && !job_stop) begin
      offer_valid_next = 1'b1;
      offer_entry_next = offer_pick;
      offer_nrec_next  = prm_no_ref ? {NW{1'b0}} : {{(NW - 7) {1'b0}}, offer_blocks} << prm_two_ref;
    end

    // Predictor unit handshake
    if (pred_done) begin
      pred_valid_next               = 1'b0;
      accepted_next[pred_entry_reg] = 1'b1;
    end else if (!pred_valid_reg && pred_want && !job_stop) begin
      pred_valid_next = 1'b1;
      pred_entry_next = pred_pick;
    end

    // Retire, then release
    if (retire_start) begin
      retire_valid_next = 1'b1;
      retire_drop_next  = !head_done;
    end
    if (retire_done) begin
      retire_valid_next = 1'b0;
      if (!retire_drop_reg) begin
        cb_release_next = 1'b1;
        cb_slot_next    = slot_reg[head_reg];
        gd_word_next    = free_word_reg[head_reg];
        if (row_last_reg[head_reg]) row_release_next = 1'b1;
        else gd_release_next = {prm_two_ref, 1'b1};
        if (last_reg[head_reg]) done_next = 1'b1;
      end
    end

    // Release without a search
    if (skip_release) begin
      cb_release_next  = 1'b1;
      cb_slot_next     = slot_reg[head_reg];
      row_release_next = row_last_reg[head_reg];
      done_next        = done_reg || last_reg[head_reg];
    end

    // A new CTU starts clean
    if (take) begin
      alloc_next[tail]    = 1'b0;
      accepted_next[tail] = 1'b0;
      ready_next[tail]    = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      count_reg        <= 2'd0;
      head_reg         <= 1'b0;
      number_reg       <= 2'd0;
      offer_valid_reg  <= 1'b0;
      offer_entry_reg  <= 1'b0;
      offer_nrec_reg   <= {NW{1'b0}};
      pred_valid_reg   <= 1'b0;
      pred_entry_reg   <= 1'b0;
      retire_valid_reg <= 1'b0;
      retire_drop_reg  <= 1'b0;
      cb_release_reg   <= 1'b0;
      cb_slot_reg      <= 2'd0;
      gd_release_reg   <= 2'b00;
      gd_word_reg      <= {WW{1'b0}};
      row_release_reg  <= 1'b0;
      done_reg         <= 1'b0;
      for (e = 0; e < 2; e = e + 1) begin
        alloc_reg[e]    <= 1'b0;
        accepted_reg[e] <= 1'b0;
        ready_reg[e]    <= 1'b0;
      end
    end else begin
      count_reg        <= count_next;
      head_reg         <= head_next;
      number_reg       <= number_next;
      offer_valid_reg  <= offer_valid_next;
      offer_entry_reg  <= offer_entry_next;
      offer_nrec_reg   <= offer_nrec_next;
      pred_valid_reg   <= pred_valid_next;
      pred_entry_reg   <= pred_entry_next;
      retire_valid_reg <= retire_valid_next;
      retire_drop_reg  <= retire_drop_next;
      cb_release_reg   <= cb_release_next;
      cb_slot_reg      <= cb_slot_next;
      gd_release_reg   <= gd_release_next;
      gd_word_reg      <= gd_word_next;
      row_release_reg  <= row_release_next;
      done_reg         <= done_next;
      for (e = 0; e < 2; e = e + 1) begin
        alloc_reg[e]    <= alloc_next[e];
        accepted_reg[e] <= accepted_next[e];
        ready_reg[e]    <= ready_next[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign res_ctu_valid    = offer_valid_reg;
  assign res_ctu_nrec     = offer_nrec_reg;
  assign pctu_valid       = pred_valid_reg;
  assign pctu_half        = pred_entry_reg;
  assign pctu_col         = col_reg[pred_entry_reg];
  assign pctu_row         = row_reg[pred_entry_reg];
  assign pctu_slot        = slot_reg[pred_entry_reg];
  assign prt_valid        = retire_valid_reg;
  assign prt_half         = head_reg;
  assign prt_drop         = retire_drop_reg;
  assign cb_release_valid = cb_release_reg;
  assign cb_release_slot  = cb_slot_reg;
  assign gd_release       = gd_release_reg;
  assign gd_release_word  = gd_word_reg;
  assign row_release      = row_release_reg;
  assign empty            = (count_reg == 2'd0);
  assign done             = done_reg;

  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      assign half_start[h]      = take && !prm_no_ref && (tail == h[0]);
      assign half_open[h]       = entry_valid[h] && alloc_reg[h] && accepted_reg[h] && ready_reg[h];
      assign half_chain[h]      = (count_reg == 2'd2) && (head_reg != h[0]) && (col_reg[h] != 0);
      assign half_cols[4*h+:4]  = cols_reg[h];
      assign half_rows[4*h+:4]  = rows_reg[h];
      assign half_col[CW*h+:CW] = col_reg[h];
      assign half_row[CW*h+:CW] = row_reg[h];
      assign half_slot[2*h+:2]  = slot_reg[h];
    end
  endgenerate
  assign half_head = head_reg;

endmodule
