// =============================================================================
// tb_fetch_win.sv : reference window stand-in with guard checks
// =============================================================================
module tb_fetch_win
  import tb_fetch_pkg::*;
#(
    parameter int PIC = PIC_REF0
) (
    input logic clk,
    input logic rst_n,
    input logic job_clear,

    input  logic         wr_valid,
    output logic         wr_ready,
    input  logic [  6:0] wr_row,
    input  logic [  6:0] wr_count,
    input  logic [  8:0] wr_word,
    input  logic [  1:0] wr_en,
    input  logic [511:0] wr_data,

    input logic       gd_restart,
    input logic [5:0] gd_restart_band,
    input logic [8:0] gd_restart_word,
    input logic       gd_claim,
    input logic       gd_land,
    input logic       gd_release,
    input logic [8:0] gd_release_word,

    output logic [5:0] gd_band,
    output logic [8:0] gd_lo,
    output logic [8:0] gd_mid,
    output logic [8:0] gd_hi
);

  int     ready_pct = 85;

  // Guard state as the window keeps it
  int     band;
  int     lo;
  int     mid;
  int     hi;

  // Ring positions written since their word was claimed
  bit     written        [128][16];

  // Job statistics
  int     restarts;
  int     lands_in_band;
  int     lands;
  int     writes;
  longint row_writes;

  function automatic void reset_state();
    band          = 0;
    lo            = 0;
    mid           = 0;
    hi            = 0;
    restarts      = 0;
    lands_in_band = 0;
    lands         = 0;
    writes        = 0;
    row_writes    = 0;
    foreach (written[r, w]) written[r][w] = 0;
  endfunction

  initial reset_state();

  // Extended row held by a ring row in the current band
  function automatic int band_row(int ring);
    int top = 64 * band - range_y + 64;
    return top + ((ring - top) & 127);
  endfunction

  function automatic void check_write();
    for (int k = 0; k < 2; k++) begin
      int w = int'(wr_word) + k;
      if (!wr_en[k]) continue;
      if (w < mid || w >= hi) begin
        fail($sformatf("window %0d write to word %0d outside [%0d, %0d)", PIC - 1, w, mid, hi));
      end
    end
    if (wr_word[0]) fail($sformatf("window %0d odd write word %0d", PIC - 1, wr_word));
    if (wr_count == 0) fail("window write with zero count");
    for (int i = 0; i < int'(wr_count); i++) begin
      int ring = (int'(wr_row) + i) & 127;
      int ye = band_row(ring);
      if (ye > 64 * band + 63 + range_y + 64) begin
        fail($sformatf("window %0d ring row %0d is outside band %0d", PIC - 1, ring, band));
        continue;
      end
      for (int k = 0; k < 2; k++) begin
        int w = int'(wr_word) + k;
        if (!wr_en[k]) continue;
        for (int j = 0; j < 16; j++) begin
          int exp_value = ref_sample(PIC, 16 * w + j - 64, ye - 64);
          int got = int'(wr_data[256*k+16*j+:16]);
          if (got != exp_value) begin
            fail($sformatf(
                 "window %0d sample x %0d y %0d is %0d, expected %0d",
                 PIC - 1,
                 16 * w + j - 64,
                 ye - 64,
                 got,
                 exp_value
                 ));
          end
        end
        written[ring][w&15] = 1;
      end
      row_writes++;
    end
    writes++;
  endfunction

  function automatic void check_land();
    int top = 64 * band - range_y + 64;
    if (mid + 4 > hi) fail($sformatf("window %0d land past hi (mid %0d hi %0d)", PIC - 1, mid, hi));
    for (int ye = top; ye <= 64 * band + 63 + range_y + 64; ye++) begin
      for (int w = mid; w < mid + 4; w++) begin
        if (!written[ye&127][w&15]) begin
          fail($sformatf(
               "window %0d landed word %0d without row %0d of band %0d", PIC - 1, w, ye - 64, band
               ));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      reset_state();
      wr_ready <= 1'b0;
      gd_band  <= '0;
      gd_lo    <= '0;
      gd_mid   <= '0;
      gd_hi    <= '0;
    end else begin
      // Writes land before this cycle's guard commands
      if (wr_valid && wr_ready) check_write();

      if (gd_restart) begin
        if (restarts > 0 && lands_in_band != last_stripe + 1) begin
          fail($sformatf(
               "window %0d band %0d restarted after %0d lands", PIC - 1, band, lands_in_band));
        end
        if (int'(gd_restart_band) != restarts) begin
          fail($sformatf(
               "window %0d restart of band %0d, expected %0d", PIC - 1, gd_restart_band, restarts));
        end
        band          = int'(gd_restart_band);
        lo            = int'(gd_restart_word);
        mid           = lo;
        hi            = lo;
        lands_in_band = 0;
        restarts++;
      end
      if (gd_claim) begin
        for (int w = hi; w < hi + 4; w++) begin
          for (int r = 0; r < 128; r++) written[r][w&15] = 0;
        end
        hi += 4;
        if (hi - lo > 16)
          fail($sformatf("window %0d claim to hi %0d with lo %0d", PIC - 1, hi, lo));
      end
      if (gd_land) begin
        check_land();
        mid += 4;
        lands_in_band++;
        lands++;
      end
      if (gd_release) begin
        if (int'(gd_release_word) < lo || int'(gd_release_word) > mid) begin
          fail($sformatf(
               "window %0d release to %0d outside [%0d, %0d]", PIC - 1, gd_release_word, lo, mid));
        end
        lo = int'(gd_release_word);
      end

      wr_ready <= rand_pct(ready_pct);
      gd_band  <= 6'(band);
      gd_lo    <= 9'(lo);
      gd_mid   <= 9'(mid);
      gd_hi    <= 9'(hi);
    end
  end

endmodule
