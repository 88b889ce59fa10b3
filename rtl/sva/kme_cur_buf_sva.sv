// =============================================================================
// kme_cur_buf_sva.sv : current CTU buffer handshake and slot checker
// =============================================================================
`include "kme_defs.vh"

module kme_cur_buf_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_clear,
    input logic                      wr_valid,
    input logic                      wr_ready,
    input logic [               1:0] wr_slot,
    input logic [               5:0] wr_row,
    input logic [               1:0] wr_tcol,
    input logic [               1:0] wr_en,
    input logic [`KME_PAIR_BITS-1:0] wr_data,
    input logic                      fill_done,
    input logic [               1:0] fill_slot,
    input logic                      release_valid,
    input logic [               1:0] release_slot,
    input logic [               3:0] slot_full,
    input logic                      rd_valid,
    input logic                      rd_ready,
    input logic [               1:0] rd_slot,
    input logic [               1:0] rd_trow,
    input logic [               1:0] rd_tcol,
    input logic [    `KME_TAG_W-1:0] rd_tag,
    input logic                      rs_valid,
    input logic [    `KME_TAG_W-1:0] rs_tag,
    input logic                      push,
    input logic                      pop,
    input logic                      read_go,
    input logic                      bank_read_reg,
    input logic                      write_go,
    input logic [               1:0] head_slot,
    input logic [               3:0] fifo_level_reg,
    input logic [               3:0] slot_busy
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

  localparam logic [3:0] FIFO_DEPTH = 4'd8;
  localparam logic [3:0] FIFO_HALF  = 4'd4;
  localparam int         SLOTS      = 4;
  localparam int         RD_LAT     = `KME_CB_RD_LAT;

  // ---------------------------------------------------------------------------
  // Own count of queued writes per slot
  // ---------------------------------------------------------------------------
  int queued[SLOTS];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (int s = 0; s < SLOTS; s++) queued[s] <= 0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        queued[s] <= queued[s] + ((push && int'(wr_slot) == s) ? 1 : 0) - ((pop && int'(head_slot) == s) ? 1 : 0);
      end
    end
  end

  logic [SLOTS-1:0] queued_any;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) queued_any[s] = (queued[s] != 0);
  end

  // ---------------------------------------------------------------------------
  // Write FIFO
  // ---------------------------------------------------------------------------
  a_fifo_bound: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fifo_level_reg <= FIFO_DEPTH)
    else $error("write FIFO over its depth");

  a_fifo_overflow: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push |-> fifo_level_reg < FIFO_DEPTH)
    else $error("write FIFO overflow");

  a_fifo_underflow: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      write_go || pop |-> fifo_level_reg != 4'd0)
    else $error("write FIFO underflow");

  a_queued_match: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      slot_busy == queued_any)
    else $error("queued write flags %b, expected %b", slot_busy, queued_any);

  a_write_fields: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      wr_valid |-> wr_en != 2'b00 && !(wr_en[1] && wr_tcol == 2'd3))
    else $error("write entry with no word or an upper word past column 3");

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  a_read_queued: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_go |-> queued[rd_slot] == 0)
    else $error("read of slot %0d with writes queued", rd_slot);

  a_read_exclusive: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      bank_read_reg |-> !write_go)
    else $error("read won a write cycle");

  a_write_when_full: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fifo_level_reg > FIFO_HALF |-> !rd_ready && (write_go || bank_read_reg))
    else $error("no write in a cycle with the FIFO over half");

  a_rs_after: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_go |-> ##RD_LAT rs_valid && rs_tag == $past(rd_tag, RD_LAT))
    else $error("read response missing %0d cycles after the transfer", RD_LAT);

  a_rs_only: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      rs_valid |-> $past(read_go, RD_LAT))
    else $error("read response without a transfer");

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_wr_hold: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      wr_valid && !wr_ready |=> wr_valid && $stable(wr_slot) && $stable(wr_row)
          && $stable(wr_tcol) && $stable(wr_en) && $stable(wr_data))
    else $error("write request dropped or changed before ready");

  a_rd_hold: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      rd_valid && !rd_ready |=> rd_valid && $stable(rd_slot) && $stable(rd_trow)
          && $stable(rd_tcol) && $stable(rd_tag))
    else $error("read request dropped or changed before ready");

  // ---------------------------------------------------------------------------
  // Slot ownership
  // ---------------------------------------------------------------------------
  a_fill_empty: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fill_done |-> !slot_full[fill_slot])
    else $error("fill_done for full slot %0d", fill_slot);

  a_release_full: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      release_valid |-> slot_full[release_slot])
    else $error("release of empty slot %0d", release_slot);

  a_fill_rises: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      fill_done && !job_clear |=> slot_full[$past(fill_slot)])
    else $error("slot_full did not rise after fill_done");

  a_release_falls: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      release_valid |=> !slot_full[$past(release_slot)])
    else $error("slot_full did not fall after release");

  a_clear_empties: assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      job_clear |=> slot_full == 4'b0000)
    else $error("slot flags left set by job_clear");

endmodule

bind kme_cur_buf kme_cur_buf_sva u_sva (.*);
