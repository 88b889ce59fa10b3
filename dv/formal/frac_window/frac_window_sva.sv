// =============================================================================
// frac_window_sva.sv : window read and release checks of the sequencer
// =============================================================================
`include "kme_frac_defs.vh"

module frac_window_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_clear,
    input logic [  `KME_WIDTH_W-1:0] prm_width,
    input logic [ `KME_HEIGHT_W-1:0] prm_height,
    input logic [               1:0] prm_block,
    input logic                      prm_two_ref,
    input logic [     `KME_RX_W-1:0] prm_range_x,
    input logic [     `KME_RY_W-1:0] prm_range_y,
    input logic                      ctu_valid,
    input logic                      ctu_ready,
    input logic [`KME_CTU_IDX_W-1:0] ctu_col,
    input logic [`KME_CTU_IDX_W-1:0] ctu_row,
    input logic                      ctu_row_last,
    input logic                      blk_valid,
    input logic                      blk_ready,
    input logic [              11:0] blk_x,
    input logic [              11:0] blk_y,
    input logic [               3:0] cb_slot_full,
    input logic                      cb_release_valid,
    input logic [               1:0] cb_release_slot,
    input logic                      cb_rd_valid,
    input logic [               1:0] cb_rd_slot,
    input logic [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input logic [   `KME_WORD_W-1:0] win0_gd_mid,
    input logic                      win0_gd_release,
    input logic [   `KME_WORD_W-1:0] win0_gd_release_word,
    input logic                      win0_rd_valid,
    input logic [     `KME_XE_W-1:0] win0_rd_x,
    input logic [     `KME_YE_W-1:0] win0_rd_y,
    input logic [               1:0] win0_rd_use,
    input logic [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input logic [   `KME_WORD_W-1:0] win1_gd_mid,
    input logic                      win1_gd_release,
    input logic [   `KME_WORD_W-1:0] win1_gd_release_word,
    input logic                      win1_rd_valid,
    input logic [     `KME_XE_W-1:0] win1_rd_x,
    input logic [     `KME_YE_W-1:0] win1_rd_y,
    input logic [               1:0] win1_rd_use,
    input logic                      row_release
);

  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

  wire clear = !rst_n || job_clear;
  wire ctu_take = ctu_valid && ctu_ready;
  wire blk_take = blk_valid && blk_ready;

  // ---------------------------------------------------------------------------
  // CTUs taken and the reads each one owes
  // ---------------------------------------------------------------------------
  // A block belongs to the CTU taken last, and issues T * (17 + two_ref)
  // reads. A read belongs to the oldest CTU that still owes reads.
  int ctu_col_of  [8];
  int ctu_row_of  [8];
  int ctu_last_of [8];
  int reads_owed  [8];
  int blocks_left [8];
  int taken;
  int released;
  int reading;

  function automatic int tiles(input int x, input int y);
    int n;
    int span_x;
    int span_y;
    n = 8 << prm_block;
    span_x = (int'(prm_width) - x < n) ? int'(prm_width) - x : n;
    span_y = (int'(prm_height) - y < n) ? int'(prm_height) - y : n;
    return ((span_x + 7) / 8) * ((span_y + 7) / 8);
  endfunction

  function automatic int blocks(input int col, input int row);
    int n;
    int span_x;
    int span_y;
    n = 8 << prm_block;
    span_x = (int'(prm_width) - 64 * col < 64) ? int'(prm_width) - 64 * col : 64;
    span_y = (int'(prm_height) - 64 * row < 64) ? int'(prm_height) - 64 * row : 64;
    return ((span_x + n - 1) / n) * ((span_y + n - 1) / n);
  endfunction

  int read_ctu;
  int intake;
  int read_col;
  int read_row;
  int rel_col;

  assign read_ctu = (reads_owed[reading%8] == 0 && blocks_left[reading%8] == 0) ? reading + 1 : reading;
  assign intake = taken - 1;

  always @(posedge clk) begin
    if (clear) begin
      taken    <= 0;
      released <= 0;
      reading  <= 0;
    end else begin
      if (ctu_take) begin
        ctu_col_of[taken%8]  <= int'(ctu_col);
        ctu_row_of[taken%8]  <= int'(ctu_row);
        ctu_last_of[taken%8] <= int'(ctu_row_last);
        reads_owed[taken%8]  <= 0;
        blocks_left[taken%8] <= blocks(int'(ctu_col), int'(ctu_row));
        taken                <= taken + 1;
      end
      if (blk_take) begin
        blocks_left[intake%8] <= blocks_left[intake%8] - 1;
        reads_owed[intake%8] <= reads_owed[intake%8]
            + tiles(int'(blk_x), int'(blk_y)) * (prm_two_ref ? 18 : 17)
            - ((cb_rd_valid && read_ctu == intake) ? 1 : 0);
      end
      if (cb_rd_valid) begin
        reading <= read_ctu;
        if (!(blk_take && read_ctu == intake)) reads_owed[read_ctu%8] <= reads_owed[read_ctu%8] - 1;
      end
      if (cb_release_valid) released <= released + 1;
    end
  end

  a_window_block :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      blk_take |-> taken > 0 && blocks_left[intake%8] > 0)
  else $error("block taken beyond its CTU's blocks");

  assign read_col = ctu_col_of[read_ctu%8];
  assign read_row = ctu_row_of[read_ctu%8];
  assign rel_col = ctu_col_of[released%8];

  // Every value reaches these functions as an argument, so that properties
  // see sampled values and not the ones after the clock edge.
  function automatic bit words_in(input int x, input bit upper, input int col);
    int lo;
    int hi;
    lo = (64 * col + 64 - int'(prm_range_x)) >>> 4;
    hi = (64 * col + 127 + int'(prm_range_x)) >>> 4;
    return (x >>> 4) >= lo && (x >>> 4) + int'(upper) <= hi;
  endfunction

  function automatic bit rows_in(input int y, input int row);
    return y >= 64 * row + 64 - int'(prm_range_y) && y + 15 <= 64 * row + 127 + int'(prm_range_y);
  endfunction

  function automatic bit guard_open(input int band, input int mid, input int col, input int row);
    return band == row && mid > ((64 * col + 127 + int'(prm_range_x)) >>> 4);
  endfunction

  // ---------------------------------------------------------------------------
  // Reads lie inside the window of their CTU
  // ---------------------------------------------------------------------------
  a_window_words0 :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      win0_rd_valid |-> words_in(int'(win0_rd_x), win0_rd_use[1], read_col) && rows_in(int'(win0_rd_y), read_row))
  else $error("reference 0 read outside its CTU's window");

  a_window_words1 :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      win1_rd_valid |-> words_in(int'(win1_rd_x), win1_rd_use[1], read_col) && rows_in(int'(win1_rd_y), read_row))
  else $error("reference 1 read outside its CTU's window");

  a_window_use :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      win0_rd_valid |-> win0_rd_use[0] && win0_rd_use[1] == (win0_rd_x[3:0] != 4'd0)
      && (!win1_rd_valid || (win1_rd_use[0] && win1_rd_use[1] == (win1_rd_x[3:0] != 4'd0))))
  else $error("read uses other words than its origin needs");

  // ---------------------------------------------------------------------------
  // Reads only of an open CTU that has not been released
  // ---------------------------------------------------------------------------
  a_window_open :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      cb_rd_valid |-> read_ctu < taken && read_ctu >= released && reads_owed[read_ctu%8] > 0
      && cb_rd_slot == 2'(read_ctu % 4)
      && cb_slot_full[cb_rd_slot] && guard_open(int'(win0_gd_band), int'(win0_gd_mid), read_col, read_row)
      && (!prm_two_ref || guard_open(int'(win1_gd_band), int'(win1_gd_mid), read_col, read_row)))
  else $error("read of a CTU that is not open or already released");

  // ---------------------------------------------------------------------------
  // Release of a CTU only after its last read
  // ---------------------------------------------------------------------------
  a_window_release :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      cb_release_valid |-> released < taken && blocks_left[released%8] == 0 && reads_owed[released%8] == 0
      && cb_release_slot == 2'(released % 4))
  else $error("CTU released before its last read");

  a_window_release_words :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      cb_release_valid |-> row_release == ctu_last_of[released%8]
      && win0_gd_release == !ctu_last_of[released%8] && win1_gd_release == (win0_gd_release && prm_two_ref)
      && (!win0_gd_release || int'(win0_gd_release_word) == (64 * (rel_col + 1) + 64 - int'(prm_range_x)) >>> 4)
      && (!win1_gd_release || win1_gd_release_word == win0_gd_release_word))
  else $error("guard or row release differs from the CTU's");

  a_window_release_alone :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      !cb_release_valid |-> !row_release && !win0_gd_release && !win1_gd_release)
  else $error("guard or row release without a slot release");

endmodule

bind kme_frac_seq frac_window_sva u_window_sva (.*);
