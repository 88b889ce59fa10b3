// =============================================================================
// kme_fetch_reduce_sva.sv : partial-sum entry and word queue checks
// =============================================================================
`include "kme_la_defs.vh"

module kme_fetch_reduce_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_clear,
    input logic                        prm_ten_bit,
    input logic                        al_valid,
    input logic                        al_take,
    input logic [                 2:0] al_words,
    input logic                        in_valid,
    input logic                        in_ready,
    input logic [`KME_RED_ENTRY_W-1:0] in_entry,
    input logic [                 1:0] in_index,
    input logic [  `KME_PAIR_BITS-1:0] in_data,
    input logic                        cb_wr_valid,
    input logic                        cb_wr_ready,
    input logic [`KME_RED_ENTRIES-1:0] free_reg,
    input logic                        s1_valid_reg,
    input logic [`KME_RED_ENTRY_W-1:0] s1_entry_reg,
    input logic                        s1_second,
    input logic                        s2_valid_reg,
    input logic [                 2:0] out_level_reg,
    input logic [                 2:0] pending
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

  // ---------------------------------------------------------------------------
  // Checker state
  // ---------------------------------------------------------------------------
  // Cycles that a beat has waited with the word queue draining
  int unsigned in_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || !in_valid || in_ready) begin
      in_wait <= 0;
    end else if (cb_wr_ready) begin
      in_wait <= in_wait + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) al_take |-> al_valid);

  a_take_words :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      al_take |-> al_words >= 3'd1 && al_words <= (prm_ten_bit ? 3'd2 : 3'd4));

  a_beat_taken_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_valid |-> !free_reg[in_entry]);

  a_stage_taken_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s1_valid_reg |-> !free_reg[s1_entry_reg]);

  // ---------------------------------------------------------------------------
  // Beats and word queue
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_entry
  ) && $stable(
      in_index
  ) && $stable(
      in_data
  ));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      out_level_reg <= 3'd4 && pending <= 3'd4);

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_wr_valid == (out_level_reg != 3'd0));

  // Each word in the queue leaves in one cycle of cb_wr_ready, so a waiting
  // beat is taken after at most four of them
  a_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_wait <= 4);

  a_second_stage :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) s2_valid_reg |-> $past(
      s1_valid_reg && s1_second
  ));

endmodule

bind kme_fetch_reduce kme_fetch_reduce_sva u_sva (.*);
