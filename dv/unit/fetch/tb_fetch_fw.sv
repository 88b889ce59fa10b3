// =============================================================================
// tb_fetch_fw.sv : field write beat source for fetch
// =============================================================================
module tb_fetch_fw
  import tb_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_clear,

    output logic         fw_valid,
    input  logic         fw_ready,
    output logic [  5:0] fw_col,
    output logic [  5:0] fw_row,
    output logic [  1:0] fw_urow,
    output logic [ 31:0] fw_strb,
    output logic [255:0] fw_data
);

  int gap_max = 30;

  int next_ctu;
  int next_unit;
  int gap;
  int taken;
  bit armed;

  function automatic void reset_state();
    next_ctu  = 0;
    next_unit = 0;
    gap       = 0;
    taken     = 0;
  endfunction

  initial reset_state();

  function automatic int total();
    int n = 0;
    if (field_wr) for (int k = 0; k < ctu_cols * ctu_rows; k++) n += ctu_units(k);
    return n;
  endfunction

  function automatic bit done();
    return taken == total();
  endfunction

  // Strobes cover the units whose left column is inside the picture
  function automatic logic [31:0] unit_strobes(int k);
    logic [31:0] strb = '0;
    for (int u = 0; u < 4; u++) begin
      if (64 * (k % ctu_cols) + 16 * u < width) strb[8*u+:8] = 8'hFF;
    end
    return strb;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      reset_state();
      armed = rst_n;
      fw_valid <= 1'b0;
    end else begin
      if (fw_valid && fw_ready) begin
        fw_valid <= 1'b0;
        taken++;
        next_unit++;
        if (next_unit == ctu_units(next_ctu)) begin
          next_unit = 0;
          next_ctu++;
        end
        gap = rand_range(0, gap_max);
      end else if (!fw_valid && armed && field_wr && next_ctu < ctu_cols * ctu_rows) begin
        if (gap > 0) begin
          gap--;
        end else begin
          fw_valid <= 1'b1;
          fw_col   <= 6'(next_ctu % ctu_cols);
          fw_row   <= 6'(next_ctu / ctu_cols);
          fw_urow  <= 2'(next_unit);
          fw_strb  <= unit_strobes(next_ctu);
          fw_data  <= {rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32(), rand32()};
        end
      end
    end
  end

endmodule
