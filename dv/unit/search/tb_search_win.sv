// =============================================================================
// tb_search_win.sv : reference window stand-in with guard and band fetch
// =============================================================================
`include "kme_defs.vh"

module tb_search_win #(
    parameter int REF = 0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      job_clear,
    input  logic                      active,
    input  logic                      freeze,
    input  logic                      row_release,
    input  logic                      gd_release,
    input  logic [   `KME_WORD_W-1:0] gd_release_word,
    output logic [`KME_CTU_IDX_W-1:0] gd_band,
    output logic [   `KME_WORD_W-1:0] gd_mid,
    input  logic                      rd_valid,
    output logic                      rd_ready,
    input  logic [     `KME_XE_W-1:0] rd_x,
    input  logic [     `KME_YE_W-1:0] rd_y,
    input  logic [               1:0] rd_use,
    input  logic [    `KME_TAG_W-1:0] rd_tag,
    output logic                      rs_valid,
    output logic [    `KME_TAG_W-1:0] rs_tag,
    output logic [`KME_TILE_BITS-1:0] rs_tile
);
  import tb_search_pkg::*;

  int                        band;
  int                        lo;
  int                        mid;
  int                        hi;
  int                        released_rows;
  int                        cycle;
  int                        land_at       [$];
  localparam int RD_LAT = `KME_WIN_RD_LAT;
  logic                      pipe_valid    [RD_LAT-1];
  logic [    `KME_TAG_W-1:0] pipe_tag      [RD_LAT-1];
  logic [`KME_TILE_BITS-1:0] pipe_tile     [RD_LAT-1];

  assign gd_band = band[`KME_CTU_IDX_W-1:0];
  assign gd_mid  = mid[`KME_WORD_W-1:0];

  function automatic int end_word();
    return ((((64 * (cols - 1) + 127 + RX) >> 4) >> 2) + 1) * 4;
  endfunction

  function automatic void win_fail(string text);
    fail($sformatf(
         "window %0d: %s (read x %0d y %0d use %b tag %h)", REF, text, rd_x, rd_y, rd_use, rd_tag));
  endfunction

  // ---------------------------------------------------------------------------
  // Band fetch and guard
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || job_clear) begin
      band          <= 0;
      lo            <= 0;
      mid           <= 0;
      hi            <= 0;
      released_rows <= 0;
      land_at.delete();
    end else begin
      if (row_release) released_rows <= released_rows + 1;

      if (gd_release) begin
        if (!active) win_fail("release on an unused window");
        if (int'(gd_release_word) < lo || int'(gd_release_word) > mid)
          win_fail($sformatf("release word %0d outside lo %0d mid %0d", gd_release_word, lo, mid));
        lo <= gd_release_word;
      end

      if (active && !freeze) begin
        if (mid == end_word() && hi == mid && band < rows - 1 && released_rows >= band + 1) begin
          band <= band + 1;
          lo   <= 0;
          mid  <= 0;
          hi   <= 0;
        end else begin
          if (hi < end_word() && hi - (gd_release ? int'(gd_release_word) : lo) <= 12 && chance(
                  claim_pct
              )) begin
            automatic int when = cycle + 1 + below(land_delay);
            if (land_at.size() > 0 && land_at[$] > when) when = land_at[$];
            land_at.push_back(when);
            hi <= hi + 4;
          end
          if (land_at.size() > 0 && land_at[0] <= cycle) begin
            void'(land_at.pop_front());
            mid <= mid + 4;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile reads
  // ---------------------------------------------------------------------------
  function automatic bit word_used(int word, int w0, int w1, logic [1:0] use_bits);
    return (use_bits[0] && word == w0) || (use_bits[1] && word == w1);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ready   <= 1'b0;
      pipe_valid <= '{default: 1'b0};
      rs_valid   <= 1'b0;
    end else begin
      rd_ready   <= chance(win_ready_pct);
      rs_valid   <= pipe_valid[RD_LAT-2];
      rs_tag     <= pipe_tag[RD_LAT-2];
      rs_tile    <= pipe_tile[RD_LAT-2];
      for (int i = RD_LAT - 2; i > 0; i--) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_tag[i]   <= pipe_tag[i-1];
        pipe_tile[i]  <= pipe_tile[i-1];
      end
      pipe_valid[0] <= 1'b0;

      if (rd_valid && rd_ready) begin
        automatic int ctx = rd_tag[1:0];
        automatic int x = rd_x;
        automatic int y = rd_y;
        automatic int w0 = (x >> 4) & 511;
        automatic int w1 = (w0 + 1) & 511;
        automatic int win_lo = (64 + ctx_bx[ctx] - RX) >> 4;
        automatic int span = (N < 16) ? 16 : N;
        automatic int win_hi = (64 + ctx_bx[ctx] + span - 1 + RX) >> 4;
        automatic int band_top = 64 * band + 64 - RY;
        automatic int band_bottom = 64 * band + 127 + RY;
        automatic logic [`KME_TILE_BITS-1:0] tile;

        win_reads[REF]++;
        if (x >= 8192 - 16) left_reads++;
        if (!active) win_fail("read of an unused window");
        if (rd_use[1] && x[3:0] == 0) win_fail("upper word used by an aligned read");
        if (band != ctx_by[ctx] / 64)
          win_fail($sformatf("read for CTU row %0d while band is %0d", ctx_by[ctx] / 64, band));
        for (int u = 0; u < 2; u++) begin
          automatic int w = u ? w1 : w0;
          if (rd_use[u]) begin
            if (w < lo || w >= mid)
              win_fail($sformatf("word %0d outside resident [%0d, %0d)", w, lo, mid));
            if (w < win_lo || w > win_hi)
              win_fail($sformatf(
                       "word %0d outside search window [%0d, %0d] of block (%0d, %0d)",
                       w,
                       win_lo,
                       win_hi,
                       ctx_bx[ctx],
                       ctx_by[ctx]
                       ));
          end
        end

        // Rows outside the band hold whatever the ring had, so give noise
        for (int i = 0; i < 16; i++) begin
          for (int j = 0; j < 16; j++) begin
            automatic int column = (x + j) & 8191;
            automatic int row = y + i;
            automatic int value = 0;
            if (word_used(column >> 4, w0, w1, rd_use)) begin
              if (row >= band_top && row <= band_bottom) value = ref_at(REF, column - 64, row - 64);
              else value = below(256);
            end
            tile[10*(16*i+j)+:10] = 10'(value);
          end
        end
        pipe_valid[0] <= 1'b1;
        pipe_tag[0]   <= rd_tag;
        pipe_tile[0]  <= tile;
      end
    end
  end

endmodule
