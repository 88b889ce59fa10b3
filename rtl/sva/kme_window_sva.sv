// =============================================================================
// kme_window_sva.sv : window hazard, FIFO and handshake checker
// =============================================================================
`include "kme_defs.vh"

module kme_window_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_clear,
    input logic                       wr_valid,
    input logic                       wr_ready,
    input logic [`KME_RING_ROW_W-1:0] wr_row,
    input logic [`KME_RING_ROW_W-1:0] wr_count,
    input logic [    `KME_WORD_W-1:0] wr_word,
    input logic [                1:0] wr_en,
    input logic [ `KME_PAIR_BITS-1:0] wr_data,
    input logic                       gd_restart,
    input logic [    `KME_WORD_W-1:0] gd_restart_word,
    input logic                       gd_claim,
    input logic                       gd_land,
    input logic                       gd_release,
    input logic [    `KME_WORD_W-1:0] gd_release_word,
    input logic [ `KME_CTU_IDX_W-1:0] gd_band,
    input logic [    `KME_WORD_W-1:0] gd_lo,
    input logic [    `KME_WORD_W-1:0] gd_mid,
    input logic [    `KME_WORD_W-1:0] gd_hi,
    input logic                       rd_valid,
    input logic                       rd_ready,
    input logic [      `KME_XE_W-1:0] rd_x,
    input logic [      `KME_YE_W-1:0] rd_y,
    input logic [                1:0] rd_use,
    input logic [     `KME_TAG_W-1:0] rd_tag,
    input logic                       rs_valid,
    input logic [     `KME_TAG_W-1:0] rs_tag,
    input logic                       push,
    input logic                       pop,
    input logic                       read_go,
    input logic                       bank_read_reg,
    input logic [                7:0] bank_x_reg,
    input logic [                1:0] bank_use_reg,
    input logic                       write_go,
    input logic [                3:0] fifo_level_reg,
    input logic [    `KME_WORD_W-1:0] head_word,
    input logic [                1:0] head_en,
    input logic [                2:0] land_pending
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them. The
  // guard takes two stages, because disable iff reads it after the clock
  // edge has updated it.
  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
  end

  typedef logic [`KME_WORD_W-1:0] word_t;

  localparam logic [3:0] FIFO_DEPTH  = 4'd8;
  localparam logic [3:0] FIFO_HALF   = 4'd4;
  localparam int         RD_LAT      = `KME_WIN_RD_LAT;
  localparam word_t      RING_WORDS  = `KME_RING_WORDS;
  localparam word_t      CLAIM_ROOM  = `KME_RING_WORDS - `KME_STRIPE_WORDS;

  // Word ranges wrap with the word index, so compare distances from the base
  function automatic bit word_in(input word_t word, input word_t base, input word_t limit);
    word_t offset;
    word_t span;
    offset = word - base;
    span   = limit - base;
    return offset < span;
  endfunction

  function automatic word_t span(input word_t base, input word_t limit);
    return limit - base;
  endfunction

  word_t read_word;
  word_t read_next;
  word_t write_next;
  word_t head_next;

  assign read_word  = rd_x[`KME_XE_W-1:4];
  assign read_next  = read_word + 1'b1;
  assign write_next = wr_word + 1'b1;
  assign head_next  = head_word + 1'b1;

  // The negative test reads an unresident word on purpose and counts the
  // hazard reports here instead of failing.
  int  hazard_fires;
  bit  expect_hazard;

  initial begin
    hazard_fires  = 0;
    expect_hazard = $test$plusargs("expect_hazard");
  end

  // ---------------------------------------------------------------------------
  // Guard invariants
  // ---------------------------------------------------------------------------
  a_guard_order: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      span(gd_lo, gd_mid) <= span(gd_lo, gd_hi))
    else $error("guard order lo <= mid <= hi broken: lo %0d mid %0d hi %0d", gd_lo, gd_mid, gd_hi);

  a_guard_span: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      span(gd_lo, gd_hi) <= RING_WORDS)
    else $error("guard span over 16 words: lo %0d hi %0d", gd_lo, gd_hi);

  a_claim_room: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      gd_claim && !gd_restart |-> span(gd_lo, gd_hi) <= CLAIM_ROOM)
    else $error("claim with hi - lo over 12");

  a_release_range: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      gd_release && !gd_restart |-> span(gd_lo, gd_release_word) <= span(gd_lo, gd_mid))
    else $error("release word %0d outside [lo %0d, mid %0d]", gd_release_word, gd_lo, gd_mid);

  a_restart_alone: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      gd_restart |-> !gd_claim && !gd_land && land_pending == 0)
    else $error("restart with a claim or land pending");

  // Every claimed stripe has landed, so no write entry of the old band waits
  a_restart_landed: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      gd_restart |-> gd_mid == gd_hi && fifo_level_reg == 4'd0)
    else $error("restart with claimed stripes not landed: mid %0d hi %0d", gd_mid, gd_hi);

  // ---------------------------------------------------------------------------
  // Lands: a claimed stripe, every word of it accepted
  // ---------------------------------------------------------------------------
  // landed_end is the end of the stripes landed since the restart, held back
  // or not. accepted marks the ring columns written since their stripe's claim.
  word_t       landed_end;
  logic [15:0] accepted;
  logic [15:0] push_columns;
  logic [15:0] stripe_columns;
  logic [15:0] accepted_now;

  always_comb begin
    push_columns = '0;
    if (push === 1'b1) begin
      if (wr_en[0]) push_columns[wr_word[3:0]] = 1'b1;
      if (wr_en[1]) push_columns[write_next[3:0]] = 1'b1;
    end
    stripe_columns = '0;
    for (int w = 0; w < `KME_STRIPE_WORDS; w++) begin
      stripe_columns[4'(landed_end[3:0] + w)] = 1'b1;
    end
    accepted_now = accepted | push_columns;
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      landed_end <= '0;
      accepted   <= '0;
    end else if (gd_restart) begin
      landed_end <= gd_restart_word;
      accepted   <= '0;
    end else if (gd_land) begin
      landed_end <= landed_end + `KME_STRIPE_WORDS;
      accepted   <= accepted_now & ~stripe_columns;
    end else begin
      accepted <= accepted_now;
    end
  end

  a_land_claimed: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      gd_land && !gd_restart |-> span(landed_end, gd_hi) >= `KME_STRIPE_WORDS
          && span(landed_end, gd_hi) <= RING_WORDS)
    else $error("land of stripe at word %0d beyond hi %0d", landed_end, gd_hi);

  a_land_filled: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      gd_land && !gd_restart |-> (accepted_now & stripe_columns) == stripe_columns)
    else $error("land of stripe at word %0d with words not written, columns %h", landed_end, accepted_now);

  a_accept_open_low: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push && wr_en[0] && !gd_restart |-> word_in(wr_word, landed_end, gd_hi))
    else $error("write of word %0d outside the stripes not landed [%0d, %0d)", wr_word, landed_end, gd_hi);

  a_accept_open_high: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push && wr_en[1] && !gd_restart |-> word_in(write_next, landed_end, gd_hi))
    else $error("write of word %0d outside the stripes not landed [%0d, %0d)", write_next, landed_end, gd_hi);

  a_land_room: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      land_pending <= 3'd4)
    else $error("more than four lands pending");

  // ---------------------------------------------------------------------------
  // Hazard rule: reads in [lo, mid), writes in [mid, hi)
  // ---------------------------------------------------------------------------
  a_read_low: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_go && rd_use[0] |-> word_in(read_word, gd_lo, gd_mid))
    else begin
      hazard_fires++;
      if (!expect_hazard) $error("read of word %0d outside [%0d, %0d)", read_word, gd_lo, gd_mid);
      else $display("expected hazard: read of word %0d outside [%0d, %0d)", read_word, gd_lo, gd_mid);
    end

  a_read_high: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_go && rd_use[1] |-> word_in(read_next, gd_lo, gd_mid))
    else begin
      hazard_fires++;
      if (!expect_hazard) $error("read of word %0d outside [%0d, %0d)", read_next, gd_lo, gd_mid);
      else $display("expected hazard: read of word %0d outside [%0d, %0d)", read_next, gd_lo, gd_mid);
    end

  // ---------------------------------------------------------------------------
  // Hazard rule at the banks: a read finds the word it was granted for
  // ---------------------------------------------------------------------------
  // Each ring column keeps the word and band of its last RAM write. The banks
  // keep their contents through reset and job_clear, and so do these.
  typedef logic [`KME_CTU_IDX_W-1:0] band_t;

  word_t column_word   [16];
  band_t column_band   [16];
  bit    column_written[16];
  word_t bank_word;
  band_t bank_band;
  word_t bank_next;

  initial begin
    foreach (column_written[c]) column_written[c] = 1'b0;
  end

  always @(posedge clk) begin
    if (write_go === 1'b1) begin
      if (head_en[0]) begin
        column_word[head_word[3:0]]    <= head_word;
        column_band[head_word[3:0]]    <= gd_band;
        column_written[head_word[3:0]] <= 1'b1;
      end
      if (head_en[1]) begin
        column_word[head_next[3:0]]    <= head_next;
        column_band[head_next[3:0]]    <= gd_band;
        column_written[head_next[3:0]] <= 1'b1;
      end
    end
    if (read_go === 1'b1) begin
      bank_word <= read_word;
      bank_band <= gd_band;
    end
  end

  assign bank_next = bank_word + 1'b1;

  a_bank_low: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      bank_read_reg && bank_use_reg[0] |-> column_written[bank_x_reg[7:4]]
          && column_word[bank_x_reg[7:4]] == bank_word && column_band[bank_x_reg[7:4]] == bank_band)
    else begin
      hazard_fires++;
      if (!expect_hazard) $error("bank read of word %0d found word %0d", bank_word, column_word[bank_x_reg[7:4]]);
      else $display("expected hazard: bank read of word %0d found word %0d", bank_word, column_word[bank_x_reg[7:4]]);
    end

  a_bank_high: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      bank_read_reg && bank_use_reg[1] |-> column_written[bank_next[3:0]]
          && column_word[bank_next[3:0]] == bank_next && column_band[bank_next[3:0]] == bank_band)
    else begin
      hazard_fires++;
      if (!expect_hazard) $error("bank read of word %0d found word %0d", bank_next, column_word[bank_next[3:0]]);
      else $display("expected hazard: bank read of word %0d found word %0d", bank_next, column_word[bank_next[3:0]]);
    end

  a_read_use: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rd_valid && rd_x[3:0] == 4'd0 |-> !rd_use[1])
    else $error("aligned read uses the next word");

  a_accept_low: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push && wr_en[0] |-> word_in(wr_word, gd_mid, gd_hi))
    else $error("write of word %0d outside [%0d, %0d)", wr_word, gd_mid, gd_hi);

  a_accept_high: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push && wr_en[1] |-> word_in(write_next, gd_mid, gd_hi))
    else $error("write of word %0d outside [%0d, %0d)", write_next, gd_mid, gd_hi);

  a_ram_low: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      write_go && head_en[0] |-> word_in(head_word, gd_mid, gd_hi))
    else $error("RAM write of word %0d outside [%0d, %0d)", head_word, gd_mid, gd_hi);

  a_ram_high: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      write_go && head_en[1] |-> word_in(head_next, gd_mid, gd_hi))
    else $error("RAM write of word %0d outside [%0d, %0d)", head_next, gd_mid, gd_hi);

  a_write_fields: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      wr_valid |-> !wr_word[0] && wr_count != 0 && wr_en != 2'b00)
    else $error("write entry with odd word, zero count or no word");

  // ---------------------------------------------------------------------------
  // Landing FIFO and arbitration
  // ---------------------------------------------------------------------------
  a_fifo_bound: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fifo_level_reg <= FIFO_DEPTH)
    else $error("landing FIFO over its depth");

  a_fifo_overflow: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push |-> fifo_level_reg < FIFO_DEPTH)
    else $error("landing FIFO overflow");

  a_fifo_underflow: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      write_go || pop |-> fifo_level_reg != 4'd0)
    else $error("landing FIFO underflow");

  a_read_exclusive: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      bank_read_reg |-> !write_go)
    else $error("read won a write cycle");

  a_write_when_full: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fifo_level_reg > FIFO_HALF |-> !rd_ready && (write_go || bank_read_reg))
    else $error("no write in a cycle with the FIFO over half");

  a_write_when_idle: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fifo_level_reg != 4'd0 && !bank_read_reg |-> write_go)
    else $error("write held back with no read");

  // ---------------------------------------------------------------------------
  // Handshakes and response timing
  // ---------------------------------------------------------------------------
  a_wr_hold: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      wr_valid && !wr_ready |=> wr_valid && $stable(wr_row) && $stable(wr_count)
          && $stable(wr_word) && $stable(wr_en) && $stable(wr_data))
    else $error("write request dropped or changed before ready");

  a_rd_hold: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      rd_valid && !rd_ready |=> rd_valid && $stable(rd_x) && $stable(rd_y)
          && $stable(rd_use) && $stable(rd_tag))
    else $error("read request dropped or changed before ready");

  a_rs_after: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_go |-> ##RD_LAT rs_valid && rs_tag == $past(rd_tag, RD_LAT))
    else $error("read response missing %0d cycles after the transfer", RD_LAT);

  a_rs_only: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rs_valid |-> $past(read_go, RD_LAT))
    else $error("read response without a transfer");

endmodule

// The pending land count lives in the guard submodule
bind kme_window kme_window_sva u_sva (
    .*,
    .land_pending(u_guard.land_cnt_reg)
);
