// =============================================================================
// tb_fetch_cb.sv : current CTU and co-located field stand-in
// =============================================================================
module tb_fetch_cb
  import tb_fetch_pkg::*;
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
    output logic [3:0] slot_full,

    input logic         cl_valid,
    input logic [  1:0] cl_slot,
    input logic [  1:0] cl_urow,
    input logic [255:0] cl_data
);

  int ready_pct = 85;

  bit full           [4];
  int fills          [4];
  bit written        [4] [64][4];
  bit units          [4] [4];
  int fills_total;
  int units_total;

  function automatic void reset_state();
    foreach (full[s]) full[s] = 0;
    foreach (fills[s]) fills[s] = 0;
    foreach (written[i, r, c]) written[i][r][c] = 0;
    foreach (units[i, u]) units[i][u] = 0;
    fills_total = 0;
    units_total = 0;
  endfunction

  initial reset_state();

  // The n-th fill of slot s holds CTU 4n + s
  function automatic void check_write();
    int s = int'(wr_slot);
    int k = 4 * fills[s] + s;
    int x0 = 64 * (k % ctu_cols);
    int y0 = 64 * (k / ctu_cols);
    if (full[s]) fail($sformatf("current write to full slot %0d", s));
    if (k >= ctu_cols * ctu_rows) begin
      fail($sformatf("current write to slot %0d past the last CTU", s));
      return;
    end
    if (int'(wr_row) >= ctu_nrows(k))
      fail($sformatf("current write to row %0d of CTU %0d", wr_row, k));
    if (!wr_en[0]) fail("current write without its lower word");
    for (int h = 0; h < 2; h++) begin
      int tcol = int'(wr_tcol) + h;
      if (!wr_en[h]) continue;
      if (16 * tcol >= ctu_ncols(k)) begin
        fail($sformatf("current write to tile column %0d of CTU %0d, outside the picture", tcol, k
             ));
        continue;
      end
      for (int j = 0; j < 16; j++) begin
        int x = x0 + 16 * tcol + j;
        int y = y0 + int'(wr_row);
        if (x < width && int'(wr_data[256*h+16*j+:16]) != sample (PIC_CUR, x, y)) begin
          fail($sformatf(
               "current sample x %0d y %0d is %0d, expected %0d",
               x,
               y,
               wr_data[256*h+16*j+:16],
               sample (
                   PIC_CUR, x, y
               )
               ));
        end
      end
      written[s][wr_row][tcol] = 1;
    end
  endfunction

  // Co-located rows of the CTU that the slot is being filled with
  function automatic void check_unit();
    int s = int'(cl_slot);
    int k = 4 * fills[s] + s;
    int u = int'(cl_urow);
    logic [255:0] expected;
    if (!coloc) fail("co-located row in a job without co-located reads");
    if (full[s]) fail($sformatf("co-located row for full slot %0d", s));
    if (k >= ctu_cols * ctu_rows || u >= ctu_units(k)) begin
      fail($sformatf("co-located row %0d of slot %0d is outside the picture", u, s));
      return;
    end
    if (units[s][u]) fail($sformatf("co-located row %0d of CTU %0d delivered twice", u, k));
    for (int i = 0; i < 32; i++) expected[8*i+:8] = field_byte(field_addr(0, k, u) + i);
    if (cl_data != expected) begin
      fail($sformatf("co-located row %0d of CTU %0d is %h, expected %h", u, k, cl_data, expected));
    end
    units[s][u] = 1;
    units_total++;
  endfunction

  function automatic void check_fill();
    int s = int'(fill_slot);
    int k = 4 * fills[s] + s;
    if (full[s]) fail($sformatf("fill_done for full slot %0d", s));
    for (int r = 0; r < ctu_nrows(k); r++) begin
      for (int c = 0; 16 * c < ctu_ncols(k); c++) begin
        if (!written[s][r][c])
          fail($sformatf("CTU %0d filled without row %0d tile column %0d", k, r, c));
      end
    end
    if (coloc) begin
      for (int u = 0; u < ctu_units(k); u++) begin
        if (!units[s][u]) fail($sformatf("CTU %0d filled without co-located row %0d", k, u));
      end
    end
    for (int r = 0; r < 64; r++) begin
      for (int c = 0; c < 4; c++) written[s][r][c] = 0;
    end
    for (int u = 0; u < 4; u++) units[s][u] = 0;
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
      if (wr_valid && wr_ready) check_write();
      if (cl_valid) check_unit();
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
