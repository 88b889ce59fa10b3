// =============================================================================
// kme_search_ctu.v : CTU tracking, result allocation, dispatch order, release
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
    input wire                     prm_two_ref,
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

    // Searches in record order
    output wire                      dsp_valid,
    input  wire                      dsp_take,
    output wire [              11:0] dsp_block_x,
    output wire [              11:0] dsp_block_y,
    output wire                      dsp_ref,
    output wire [`KME_REC_IDX_W-1:0] dsp_index,
    output wire                      dsp_half,
    output wire [               1:0] dsp_slot,
    output wire [               1:0] dsp_trow,
    output wire [               1:0] dsp_tcol,

    // Searches handed to the results unit
    input wire fin_valid,
    input wire fin_half,

    output wire empty,
    output wire done
);

  localparam CW = `KME_CTU_IDX_W;
  localparam WW = `KME_WORD_W;
  localparam NW = `KME_REC_IDX_W + 1;

  // ---------------------------------------------------------------------------
  // Entry storage, two CTUs in search
  // ---------------------------------------------------------------------------
  reg  [   1:0] count_reg;
  reg  [   1:0] count_next;
  reg           head_reg;
  reg           head_next;
  reg  [   1:0] number_reg;
  reg  [   1:0] number_next;

  reg           alloc_reg                      [0:1];
  reg           alloc_next                     [0:1];
  reg           ready_reg                      [0:1];
  reg           ready_next                     [0:1];
  reg           all_sent_reg                   [0:1];
  reg           all_sent_next                  [0:1];
  reg  [NW-1:0] sent_reg                       [0:1];
  reg  [NW-1:0] sent_next                      [0:1];
  reg  [NW-1:0] finished_reg                   [0:1];
  reg  [NW-1:0] finished_next                  [0:1];

  reg  [CW-1:0] col_reg                        [0:1];
  reg  [CW-1:0] row_reg                        [0:1];
  reg           row_last_reg                   [0:1];
  reg           last_reg                       [0:1];
  reg  [   1:0] slot_reg                       [0:1];
  reg           half_reg                       [0:1];
  reg  [   2:0] cols_reg                       [0:1];
  reg  [   2:0] rows_reg                       [0:1];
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
  wire [           2:0] take_cols = (remain_x[`KME_WIDTH_W-1:6] != 0) ? 3'd4 :
                                    {1'b0, remain_x[5:4]} + {2'd0, remain_x[3:0] != 4'd0};
  wire [           2:0] take_rows = (remain_y[`KME_WIDTH_W-1:6] != 0) ? 3'd4 :
                                    {1'b0, remain_y[5:4]} + {2'd0, remain_y[3:0] != 4'd0};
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
      half_reg[tail]       <= number_reg[0];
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
    for (e = 0; e < 2; e = e + 1) begin
      ready_now[e] = entry_valid[e] && cb_slot_full[slot_reg[e]] &&
                     (win0_gd_band == row_reg[e]) && (win0_gd_mid > ready_word_reg[e]) &&
                     (!prm_two_ref || ((win1_gd_band == row_reg[e]) && (win1_gd_mid > ready_word_reg[e])));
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
  wire          offer_want = (entry_valid[head_reg] && !alloc_reg[head_reg]) ||
                             (entry_valid[other] && !alloc_reg[other]);
  wire [2:0] offer_cols = cols_reg[offer_pick];
  wire [2:0] offer_rows = rows_reg[offer_pick];
  wire [   4:0] offer_blocks = ({5{offer_rows[0]}} & {2'd0, offer_cols}) +
                               ({5{offer_rows[1]}} & {1'd0, offer_cols, 1'b0}) +
                               ({5{offer_rows[2]}} & {offer_cols[2:0], 2'b00});
  wire offer_done = offer_valid_reg && res_ctu_ready;

  // ---------------------------------------------------------------------------
  // Dispatch order
  // ---------------------------------------------------------------------------
  reg [1:0] bi_reg;
  reg [1:0] bi_next;
  reg [1:0] bj_reg;
  reg [1:0] bj_next;
  reg ref_reg;
  reg ref_next;
  reg [`KME_REC_IDX_W-1:0] index_reg;
  reg [`KME_REC_IDX_W-1:0] index_next;

  wire send_pick = all_sent_reg[head_reg] ? other : head_reg;
  wire       send_want = (entry_valid[head_reg] && !all_sent_reg[head_reg]) ||
                         (entry_valid[other] && !all_sent_reg[other]);
  wire send_last_ref = !prm_two_ref || ref_reg;
  wire send_last_col = ({1'b0, bj_reg} == cols_reg[send_pick] - 3'd1);
  wire send_last_row = ({1'b0, bi_reg} == rows_reg[send_pick] - 3'd1);
  wire send_last = send_last_ref && send_last_col && send_last_row;

  wire send_ready = alloc_reg[send_pick] && ready_reg[send_pick];

  assign dsp_valid   = send_want && send_ready && !job_stop;
  assign dsp_block_x = {col_reg[send_pick], bj_reg, 4'd0};
  assign dsp_block_y = {row_reg[send_pick], bi_reg, 4'd0};
  assign dsp_ref     = ref_reg;
  assign dsp_index   = index_reg;
  assign dsp_half    = half_reg[send_pick];
  assign dsp_slot    = slot_reg[send_pick];
  assign dsp_trow    = bi_reg;
  assign dsp_tcol    = bj_reg;

  // ---------------------------------------------------------------------------
  // Completion of the oldest CTU
  // ---------------------------------------------------------------------------
  wire fin_entry = (half_reg[head_reg] == fin_half) ? head_reg : other;
  wire head_quiet = (finished_reg[head_reg] == sent_reg[head_reg]);
  wire head_done = entry_valid[head_reg] && all_sent_reg[head_reg] && head_quiet;
  wire head_drop = entry_valid[head_reg] && job_stop && !all_sent_reg[head_reg] && head_quiet &&
                   !(offer_valid_reg && (offer_entry_reg == head_reg));
  wire pop = head_done || head_drop;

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
    count_next       = count_reg + {1'b0, take} - {1'b0, pop};
    head_next        = head_reg ^ pop;
    number_next      = number_reg + {1'b0, take};
    offer_valid_next = offer_valid_reg;
    offer_entry_next = offer_entry_reg;
    offer_nrec_next  = offer_nrec_reg;
    bi_next          = bi_reg;
    bj_next          = bj_reg;
    ref_next         = ref_reg;
    index_next       = index_reg;
    cb_release_next  = 1'b0;
    cb_slot_next     = cb_slot_reg;
    gd_release_next  = 2'b00;
    gd_word_next     = gd_word_reg;
    row_release_next = 1'b0;
    done_next        = done_reg;

    for (e = 0; e < 2; e = e + 1) begin
      alloc_next[e]    = alloc_reg[e];
      ready_next[e]    = ready_reg[e] || ready_now[e];
      all_sent_next[e] = all_sent_reg[e];
      sent_next[e]     = sent_reg[e];
      finished_next[e] = finished_reg[e];
    end

    // Allocation handshake
    if (offer_done) begin
      offer_valid_next            = 1'b0;
      alloc_next[offer_entry_reg] = 1'b1;
    end else if (!offer_valid_reg && offer_want && !job_stop) begin
      offer_valid_next = 1'b1;
      offer_entry_next = offer_pick;
      offer_nrec_next  = {{(NW - 5) {1'b0}}, offer_blocks} << prm_two_ref;
    end

    // Dispatch
    if (dsp_take) begin
      sent_next[send_pick] = sent_reg[send_pick] + 1'b1;
      index_next           = index_reg + 1'b1;
      if (!send_last_ref) begin
        ref_next = 1'b1;
      end else begin
        ref_next = 1'b0;
        if (!send_last_col) begin
          bj_next = bj_reg + 2'd1;
        end else begin
          bj_next = 2'd0;
          bi_next = bi_reg + 2'd1;
        end
      end
      if (send_last) begin
        all_sent_next[send_pick] = 1'b1;
        bi_next                  = 2'd0;
        index_next               = {`KME_REC_IDX_W{1'b0}};
      end
    end

    if (fin_valid) finished_next[fin_entry] = finished_reg[fin_entry] + 1'b1;

    // Release or drop of the oldest CTU
    if (head_done) begin
      cb_release_next = 1'b1;
      cb_slot_next    = slot_reg[head_reg];
      gd_word_next    = free_word_reg[head_reg];
      if (row_last_reg[head_reg]) row_release_next = 1'b1;
      else gd_release_next = {prm_two_ref, 1'b1};
      if (last_reg[head_reg]) done_next = 1'b1;
    end
    if (head_drop && (send_pick == head_reg)) begin
      bi_next    = 2'd0;
      bj_next    = 2'd0;
      ref_next   = 1'b0;
      index_next = {`KME_REC_IDX_W{1'b0}};
    end

    // A new CTU starts clean
    if (take) begin
      alloc_next[tail]    = 1'b0;
      ready_next[tail]    = 1'b0;
      all_sent_next[tail] = 1'b0;
      sent_next[tail]     = {NW{1'b0}};
      finished_next[tail] = {NW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      count_reg       <= 2'd0;
      head_reg        <= 1'b0;
      number_reg      <= 2'd0;
      offer_valid_reg <= 1'b0;
      offer_entry_reg <= 1'b0;
      offer_nrec_reg  <= {NW{1'b0}};
      bi_reg          <= 2'd0;
      bj_reg          <= 2'd0;
      ref_reg         <= 1'b0;
      index_reg       <= {`KME_REC_IDX_W{1'b0}};
      cb_release_reg  <= 1'b0;
      cb_slot_reg     <= 2'd0;
      gd_release_reg  <= 2'b00;
      gd_word_reg     <= {WW{1'b0}};
      row_release_reg <= 1'b0;
      done_reg        <= 1'b0;
      for (e = 0; e < 2; e = e + 1) begin
        alloc_reg[e]    <= 1'b0;
        ready_reg[e]    <= 1'b0;
        all_sent_reg[e] <= 1'b0;
        sent_reg[e]     <= {NW{1'b0}};
        finished_reg[e] <= {NW{1'b0}};
      end
    end else begin
      count_reg       <= count_next;
      head_reg        <= head_next;
      number_reg      <= number_next;
      offer_valid_reg <= offer_valid_next;
      offer_entry_reg <= offer_entry_next;
      offer_nrec_reg  <= offer_nrec_next;
      bi_reg          <= bi_next;
      bj_reg          <= bj_next;
      ref_reg         <= ref_next;
      index_reg       <= index_next;
      cb_release_reg  <= cb_release_next;
      cb_slot_reg     <= cb_slot_next;
      gd_release_reg  <= gd_release_next;
      gd_word_reg     <= gd_word_next;
      row_release_reg <= row_release_next;
      done_reg        <= done_next;
      for (e = 0; e < 2; e = e + 1) begin
        alloc_reg[e]    <= alloc_next[e];
        ready_reg[e]    <= ready_next[e];
        all_sent_reg[e] <= all_sent_next[e];
        sent_reg[e]     <= sent_next[e];
        finished_reg[e] <= finished_next[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign res_ctu_valid    = offer_valid_reg;
  assign res_ctu_nrec     = offer_nrec_reg;
  assign cb_release_valid = cb_release_reg;
  assign cb_release_slot  = cb_slot_reg;
  assign gd_release       = gd_release_reg;
  assign gd_release_word  = gd_word_reg;
  assign row_release      = row_release_reg;
  assign empty            = (count_reg == 2'd0);
  assign done             = done_reg;

endmodule
