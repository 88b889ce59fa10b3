// =============================================================================
// ring_hazard.sv : formal wrapper for the window ring hazard rule
// =============================================================================
`include "kme_defs.vh"

module fv_ring_hazard (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    input wire                       wr_valid,
    input wire [`KME_RING_ROW_W-1:0] wr_row,
    input wire [`KME_RING_ROW_W-1:0] wr_count,
    input wire [    `KME_WORD_W-1:0] wr_word,
    input wire [                1:0] wr_en,
    input wire [ `KME_PAIR_BITS-1:0] wr_data,

    input wire                      gd_restart,
    input wire [`KME_CTU_IDX_W-1:0] gd_restart_band,
    input wire [   `KME_WORD_W-1:0] gd_restart_word,
    input wire                      gd_claim,
    input wire                      gd_land,
    input wire                      gd_release,
    input wire [   `KME_WORD_W-1:0] gd_release_word,

    input wire                  rd_valid,
    input wire [ `KME_XE_W-1:0] rd_x,
    input wire [ `KME_YE_W-1:0] rd_y,
    input wire [           1:0] rd_use,
    input wire [`KME_TAG_W-1:0] rd_tag,

    // Ring word whose contents are followed, any of the 16
    input wire [3:0] column
);

  localparam WORD_W = `KME_WORD_W;
  localparam [WORD_W-1:0] STRIPE = `KME_STRIPE_WORDS;
  localparam [WORD_W-1:0] RING = `KME_RING_WORDS;
  localparam [WORD_W-1:0] CLAIM_ROOM = `KME_RING_WORDS - `KME_STRIPE_WORDS;

  // ---------------------------------------------------------------------------
  // Window under proof
  // ---------------------------------------------------------------------------
  wire                      wr_ready;
  wire                      rd_ready;
  wire [`KME_CTU_IDX_W-1:0] gd_band;
  wire [        WORD_W-1:0] gd_lo;
  wire [        WORD_W-1:0] gd_mid;
  wire [        WORD_W-1:0] gd_hi;
  wire                      rs_valid;
  wire [    `KME_TAG_W-1:0] rs_tag;
  wire [`KME_TILE_BITS-1:0] rs_tile;

  kme_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_row         (wr_row),
      .wr_count       (wr_count),
      .wr_word        (wr_word),
      .wr_en          (wr_en),
      .wr_data        (wr_data),
      .gd_restart     (gd_restart),
      .gd_restart_band(gd_restart_band),
      .gd_restart_word(gd_restart_word),
      .gd_claim       (gd_claim),
      .gd_land        (gd_land),
      .gd_release     (gd_release),
      .gd_release_word(gd_release_word),
      .gd_band        (gd_band),
      .gd_lo          (gd_lo),
      .gd_mid         (gd_mid),
      .gd_hi          (gd_hi),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_x           (rd_x),
      .rd_y           (rd_y),
      .rd_use         (rd_use),
      .rd_tag         (rd_tag),
      .rs_valid       (rs_valid),
      .rs_tag         (rs_tag),
      .rs_tile        (rs_tile)
  );

  // Internal window signals
  wire              write_go = u_window.write_go;
  wire [WORD_W-1:0] head_word = u_window.head_word;
  wire [       1:0] head_en = u_window.head_en;
  wire              bank_read = u_window.bank_read_reg;
  wire [       7:0] bank_x = u_window.bank_x_reg;
  wire [       1:0] bank_use = u_window.bank_use_reg;
  wire [       2:0] land_pending = u_window.u_guard.land_cnt_reg;

  // ---------------------------------------------------------------------------
  // Word ranges
  // ---------------------------------------------------------------------------
  // Word indices wrap at 512, so ranges compare distances from their base.
  function automatic [WORD_W-1:0] span(input [WORD_W-1:0] base, input [WORD_W-1:0] limit);
    span = limit - base;
  endfunction

  function automatic word_in(input [WORD_W-1:0] word, input [WORD_W-1:0] base,
                             input [WORD_W-1:0] limit);
    word_in = (word - base) < (limit - base);
  endfunction

  wire              push = wr_valid && wr_ready;
  wire              read_go = rd_valid && rd_ready;
  wire [WORD_W-1:0] write_upper = wr_word + 1'b1;
  wire [WORD_W-1:0] head_upper = head_word + 1'b1;
  wire [WORD_W-1:0] read_word = rd_x[`KME_XE_W-1:4];
  wire [WORD_W-1:0] read_upper = read_word + 1'b1;

  // ---------------------------------------------------------------------------
  // Reset and the fetch engine's view of the guard
  // ---------------------------------------------------------------------------
  reg               armed_reg = 1'b0;
  reg  [WORD_W-1:0] landed_reg;

  always @(posedge clk) begin
    armed_reg <= 1'b1;
  end

  // End of the stripes whose land has been pulsed, held back or not
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      landed_reg <= {WORD_W{1'b0}};
    end else if (gd_restart) begin
      landed_reg <= gd_restart_word;
    end else if (gd_land) begin
      landed_reg <= landed_reg + STRIPE;
    end
  end

  // ---------------------------------------------------------------------------
  // Followed column: last accepted write and last RAM write
  // ---------------------------------------------------------------------------
  reg  [               3:0] column_reg;
  reg                       pushed_reg;
  reg  [        WORD_W-1:0] pushed_word_reg;
  reg                       written_reg = 1'b0;
  reg  [        WORD_W-1:0] written_word_reg;
  reg  [`KME_CTU_IDX_W-1:0] written_band_reg;
  reg  [        WORD_W-1:0] read_word_reg;
  reg  [`KME_CTU_IDX_W-1:0] read_band_reg;

  wire                      push_low = push && wr_en[0] && (wr_word[3:0] == column);
  wire                      push_high = push && wr_en[1] && (write_upper[3:0] == column);
  wire                      ram_low = write_go && head_en[0] && (head_word[3:0] == column);
  wire                      ram_high = write_go && head_en[1] && (head_upper[3:0] == column);

  always @(posedge clk) begin
    if (!rst_n || job_clear || gd_restart) begin
      pushed_reg <= 1'b0;
    end else if (push_low || push_high) begin
      pushed_reg      <= 1'b1;
      pushed_word_reg <= push_low ? wr_word : write_upper;
    end
  end

  // The banks keep their contents through reset and job_clear
  always @(posedge clk) begin
    if (ram_low || ram_high) begin
      written_reg      <= 1'b1;
      written_word_reg <= ram_low ? head_word : head_upper;
      written_band_reg <= gd_band;
    end
  end

  always @(posedge clk) begin
    column_reg <= column;
  end

  always @(posedge clk) begin
    if (read_go) begin
      read_word_reg <= read_word;
      read_band_reg <= gd_band;
    end
  end

  // Word of the landing stripe that falls in the followed column
  wire [3:0]        land_offset = column - landed_reg[3:0];
  wire [WORD_W-1:0] land_word = landed_reg + {{(WORD_W - 4) {1'b0}}, land_offset};
  wire              land_hits = (land_offset < STRIPE[3:0]);
  wire              land_filled = (push_low && wr_word == land_word) || (push_high && write_upper == land_word)
      || (!(push_low || push_high) && pushed_reg && pushed_word_reg == land_word);

  // ---------------------------------------------------------------------------
  // Assumptions: fetch engine and search controller contracts
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!armed_reg) assume (!rst_n);
  end

  // The followed column is chosen freely and then held
  m_column_held: assume property (@(posedge clk) !armed_reg || column == column_reg);

  // Restart alone, after every claimed stripe has landed in the guard
  m_restart_alone: assume property (@(posedge clk)
      !gd_restart || (!gd_claim && !gd_land && landed_reg == gd_hi && gd_mid == gd_hi));

  // Claim only with hi - lo <= 12
  m_claim_room: assume property (@(posedge clk)
      !gd_claim || gd_restart || span(gd_lo, gd_hi) <= CLAIM_ROOM);

  // Land only a claimed stripe, after every word of it was accepted
  m_land_claimed: assume property (@(posedge clk)
      !gd_land || gd_restart || span(landed_reg, gd_hi) >= STRIPE && span(landed_reg, gd_hi) <= RING);

  m_land_filled: assume property (@(posedge clk)
      !gd_land || gd_restart || !land_hits || land_filled);

  // Release to a word in [lo, mid]
  m_release_range: assume property (@(posedge clk)
      !gd_release || gd_restart || span(gd_lo, gd_release_word) <= span(gd_lo, gd_mid));

  // Write entries: even word, at least one row and one word, claimed and not landed
  m_write_fields: assume property (@(posedge clk)
      !wr_valid || (!wr_word[0] && wr_count != 0 && wr_en != 2'b00));

  m_write_low: assume property (@(posedge clk)
      !(wr_valid && wr_en[0]) || word_in(wr_word, landed_reg, gd_hi));

  m_write_high: assume property (@(posedge clk)
      !(wr_valid && wr_en[1]) || word_in(write_upper, landed_reg, gd_hi));

  // Reads ask only for resident words
  m_read_low: assume property (@(posedge clk)
      !(read_go && rd_use[0]) || word_in(read_word, gd_lo, gd_mid));

  m_read_high: assume property (@(posedge clk)
      !(read_go && rd_use[1]) || word_in(read_upper, gd_lo, gd_mid));

  // ---------------------------------------------------------------------------
  // Ring hazard rule
  // ---------------------------------------------------------------------------
  a_guard_span: assert property (@(posedge clk)
      !armed_reg || span(gd_lo, gd_hi) <= RING);

  a_guard_order: assert property (@(posedge clk)
      !armed_reg || span(gd_lo, gd_mid) <= span(gd_lo, gd_hi));

  a_land_room: assert property (@(posedge clk)
      !armed_reg || land_pending <= 3'd4);

  a_ram_low: assert property (@(posedge clk)
      !armed_reg || !(write_go && head_en[0]) || word_in(head_word, gd_mid, gd_hi));

  a_ram_high: assert property (@(posedge clk)
      !armed_reg || !(write_go && head_en[1]) || word_in(head_upper, gd_mid, gd_hi));

  // A bank read finds the word it was granted for, written in its own band
  a_bank_low: assert property (@(posedge clk)
      !armed_reg || !(bank_read && bank_use[0] && bank_x[7:4] == column)
      || (written_reg && written_word_reg == read_word_reg && written_band_reg == read_band_reg));

  a_bank_high: assert property (@(posedge clk)
      !armed_reg || !(bank_read && bank_use[1] && bank_x[7:4] + 4'd1 == column)
      || (written_reg && written_word_reg == read_word_reg + 1'b1 && written_band_reg == read_band_reg));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // First word written to the followed column in a band
  reg               first_reg = 1'b0;
  reg  [WORD_W-1:0] first_word_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear || gd_restart) begin
      first_reg <= 1'b0;
    end else if (!first_reg && (ram_low || ram_high)) begin
      first_reg      <= 1'b1;
      first_word_reg <= ram_low ? head_word : head_upper;
    end
  end

  c_read_column: cover property (@(posedge clk)
      armed_reg && bank_read && bank_use[0] && bank_x[7:4] == column);

  // A read of a column that the ring has reused within one band
  c_read_reused: cover property (@(posedge clk)
      armed_reg && bank_read && bank_use[0] && bank_x[7:4] == column && first_reg
      && read_word_reg != first_word_reg);

  c_land_held: cover property (@(posedge clk)
      armed_reg && land_pending == 3'd2 && u_window.fifo_level_reg != 4'd0);

  c_fifo_full: cover property (@(posedge clk)
      armed_reg && !wr_ready);

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  localparam FIFO_DEPTH = 8;
  localparam LAND_DEPTH = 4;

  wire [       2:0] fifo_rd_ptr = u_window.fifo_rd_ptr_reg;
  wire [       2:0] fifo_wr_ptr = u_window.fifo_wr_ptr_reg;
  wire [       3:0] fifo_level = u_window.fifo_level_reg;

  a_fifo_level: assert property (@(posedge clk)
      !armed_reg || (fifo_level <= 4'd8 && fifo_wr_ptr == fifo_rd_ptr + fifo_level[2:0]));

  a_landed_pending: assert property (@(posedge clk)
      !armed_reg || landed_reg == gd_mid + {land_pending, 2'b00});

  a_landed_order: assert property (@(posedge clk)
      !armed_reg || (span(gd_lo, gd_mid) <= span(gd_lo, landed_reg) && span(gd_lo, landed_reg) <= span(gd_lo, gd_hi)));

  // Pending lands count down in order and never past the FIFO level
  genvar k;
  generate
    for (k = 0; k < LAND_DEPTH; k = k + 1) begin : g_land
      wire [3:0] left = u_window.u_guard.land_left_reg[k];

      a_left_level: assert property (@(posedge clk)
          !armed_reg || k >= land_pending || left <= fifo_level);

      if (k + 1 < LAND_DEPTH) begin : g_next
        wire [3:0] left_next = u_window.u_guard.land_left_reg[k+1];

        a_left_order: assert property (@(posedge clk)
            !armed_reg || k + 1 >= land_pending || left <= left_next);
      end
    end
  endgenerate

  // Every entry lies in [mid, hi) beyond the stripes landed ahead of it
  reg  [           2:0] lands_before[0:FIFO_DEPTH-1];
  wire [FIFO_DEPTH-1:0] entry_hit;
  integer               e;
  integer               j;

  always @(*) begin
    for (e = 0; e < FIFO_DEPTH; e = e + 1) begin
      lands_before[e] = 3'd0;
      for (j = 0; j < LAND_DEPTH; j = j + 1) begin
        if (j < land_pending && u_window.u_guard.land_left_reg[j] <= {1'b0, e[2:0] - fifo_rd_ptr}) begin
          lands_before[e] = lands_before[e] + 3'd1;
        end
      end
    end
  end

  genvar i;
  generate
    for (i = 0; i < FIFO_DEPTH; i = i + 1) begin : g_entry
      wire [       2:0] position = i[2:0] - fifo_rd_ptr;
      wire              held = {1'b0, position} < fifo_level;
      wire [WORD_W-1:0] word = u_window.fifo_word_reg[i];
      wire [WORD_W-1:0] upper = word + 1'b1;
      wire [       1:0] enable = u_window.fifo_en_reg[i];
      wire [WORD_W-1:0] base = gd_mid + {4'd0, lands_before[i], 2'b00};
      wire              hit_low = held && enable[0] && word[3:0] == column;
      wire              hit_high = held && enable[1] && upper[3:0] == column;

      assign entry_hit[i] = hit_low || hit_high;

      a_entry_fields: assert property (@(posedge clk)
          !armed_reg || !held || (!word[0] && enable != 2'b00));

      a_entry_low: assert property (@(posedge clk)
          !armed_reg || !(held && enable[0]) || word_in(word, base, gd_hi));

      a_entry_high: assert property (@(posedge clk)
          !armed_reg || !(held && enable[1]) || word_in(upper, base, gd_hi));

      // An entry in the followed column holds the last word accepted for it
      a_entry_pushed: assert property (@(posedge clk)
          !armed_reg || !(hit_low || hit_high) || (pushed_reg && pushed_word_reg == (hit_low ? word : upper)));
    end
  endgenerate

  wire covered = |entry_hit;

  // The last word accepted for the followed column is waiting or written
  a_pushed_kept: assert property (@(posedge clk)
      !armed_reg || !pushed_reg || covered
      || (written_reg && written_word_reg == pushed_word_reg && written_band_reg == gd_band));

  // Landed and resident words of the followed column
  wire [3:0]        lo_offset = column - gd_lo[3:0];
  wire [WORD_W-1:0] column_word = gd_lo + {{(WORD_W - 4) {1'b0}}, lo_offset};

  a_column_landed: assert property (@(posedge clk)
      !armed_reg || !word_in(column_word, gd_mid, landed_reg)
      || (pushed_reg && pushed_word_reg == column_word));

  a_column_resident: assert property (@(posedge clk)
      !armed_reg || !word_in(column_word, gd_lo, gd_mid)
      || (written_reg && written_word_reg == column_word && written_band_reg == gd_band));

endmodule
