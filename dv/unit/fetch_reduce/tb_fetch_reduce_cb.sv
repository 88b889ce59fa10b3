// =============================================================================
// tb_fetch_reduce_cb.sv : current buffer stand-in checking lowres slots
// =============================================================================
module tb_fetch_reduce_cb
  import tb_fetch_pkg::*;
  import tb_fetch_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_clear,

    input  logic         wr_valid,
    output logic         wr_ready,
    input  logic [  1:0] wr_slot,
    input  logic [  5:0] wr_row,
    input  logic [  1:0] wr_tcol,
    input  logic [  1:0] wr_en,
    input  logic [511:0] wr_data,

    input  logic       fill_done,
    input  logic [1:0] fill_slot,
    input  logic       release_valid,
    input  logic [1:0] release_slot,
    output logic [3:0] slot_full
);

  int ready_pct = 85;

  bit full            [4];
  int fills           [4];
  int image           [4] [64][64];
  int writes          [4] [64][ 4];
  int fills_total;
  int words_total;
  int samples_checked;

  function automatic void clear_slot(int s);
    for (int r = 0; r < 64; r++) begin
      for (int c = 0; c < 64; c++) image[s][r][c] = -1;
      for (int t = 0; t < 4; t++) writes[s][r][t] = 0;
    end
  endfunction

  function automatic void reset_state();
    foreach (full[s]) full[s] = 0;
    foreach (fills[s]) fills[s] = 0;
    for (int s = 0; s < 4; s++) clear_slot(s);
    fills_total     = 0;
    words_total     = 0;
    samples_checked = 0;
  endfunction

  initial reset_state();

  // The n-th fill of slot s holds CTU 4n + s
  function automatic void take_write();
    int s = int'(wr_slot);
    int k = 4 * fills[s] + s;
    if (full[s]) fail($sformatf("current write to full slot %0d", s));
    if (k >= ctu_cols * ctu_rows) begin
      fail($sformatf("current write to slot %0d past the last CTU", s));
      return;
    end
    if (wr_en != 2'b01) fail($sformatf("current write with enables %b", wr_en));
    if (int'(wr_row) >= ctu_nrows(k))
      fail($sformatf("current write to row %0d of CTU %0d", wr_row, k));
    if (wr_data[511:256] != '0) fail("current write with an upper word");
    for (int j = 0; j < 16; j++) begin
      if (wr_data[16*j+10+:6] != 6'd0) fail("current container with bits 15:10 set");
      image[s][wr_row][16*int'(wr_tcol)+j] = int'(wr_data[16*j+:10]);
    end
    writes[s][wr_row][wr_tcol]++;
    words_total++;
  endfunction

  // Every lowres sample of the CTU inside the picture, from the definition
  function automatic void check_fill();
    int s = int'(fill_slot);
    int k = 4 * fills[s] + s;
    int x0 = 64 * (k % ctu_cols);
    int y0 = 64 * (k / ctu_cols);
    int bad = 0;
    if (full[s]) fail($sformatf("fill_done for full slot %0d", s));
    for (int r = 0; r < ctu_nrows(k); r++) begin
      for (int t = 0; 16 * t < ctu_ncols(k); t++) begin
        if (writes[s][r][t] != 1) begin
          fail($sformatf(
               "CTU %0d row %0d tile column %0d written %0d times", k, r, t, writes[s][r][t]));
        end
      end
      for (int c = 0; c < ctu_ncols(k); c++) begin
        int expected = low_expected(x0 + c, y0 + r);
        samples_checked++;
        if (image[s][r][c] != expected) begin
          bad++;
          if (bad <= 4) begin
            fail($sformatf(
                 "CTU %0d lowres sample x %0d y %0d is %0d, expected %0d",
                 k,
                 x0 + c,
                 y0 + r,
                 image[s][r][c],
                 expected
                 ));
          end
        end
      end
    end
    if (bad > 4) fail($sformatf("CTU %0d has %0d wrong lowres samples", k, bad));
    clear_slot(s);
    full[s] = 1;
    fills[s]++;
    fills_total++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      reset_state();
      wr_ready  <= 1'b0;
      slot_full <= 4'd0;
    end else begin
      if (wr_valid && wr_ready) take_write();
      if (fill_done) check_fill();
      if (release_valid) begin
        if (!full[release_slot]) fail($sformatf("release of empty slot %0d", release_slot));
        full[release_slot] = 0;
      end
      wr_ready <= rand_pct(ready_pct);
      for (int s = 0; s < 4; s++) slot_full[s] <= full[s];
    end
  end

endmodule
