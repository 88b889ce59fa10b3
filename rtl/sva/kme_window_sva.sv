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
    input logic                       gd_claim,
    input logic                       gd_land,
    input logic                       gd_release,
    input logic [    `KME_WORD_W-1:0] gd_release_word,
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
    input logic                       write_go,
    input logic [                3:0] fifo_level_reg,
    input logic [    `KME_WORD_W-1:0] head_word,
    input logic [                1:0] head_en,
    input logic [                2:0] land_pending
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them.
  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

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
