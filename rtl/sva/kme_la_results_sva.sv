// =============================================================================
// kme_la_results_sva.sv : lookahead results handshake, entry and FIFO checks
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_results_sva (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            job_clear,
    input wire                            job_stop,
    input wire                            ctu_valid,
    input wire                            ctu_ready,
    input wire [        `KME_REC_IDX_W:0] ctu_nrec,
    input wire                            done_valid,
    input wire                            done_half,
    input wire [                    11:0] done_block_x,
    input wire [                    11:0] done_block_y,
    input wire                            done_ref,
    input wire [         `KME_COST_W-1:0] done_cost,
    input wire                            ia_valid,
    input wire                            ia_ready,
    input wire                            ia_half,
    input wire                            ir_valid,
    input wire                            ir_ready,
    input wire                            ir_half,
    input wire [ `KME_LA_BLOCK_IDX_W-1:0] ir_index,
    input wire [`KME_LA_INTRA_COST_W-1:0] ir_cost,
    input wire [`KME_LA_INTRA_MODE_W-1:0] ir_mode,
    input wire                            mw_valid,
    input wire                            mw_ready,
    input wire [      `KME_CTU_IDX_W-1:0] mw_col,
    input wire [      `KME_CTU_IDX_W-1:0] mw_row,
    input wire [                     2:0] mw_brow,
    input wire [                     2:0] mw_beats,
    input wire [     `KME_AXI_DATA_W-1:0] mw_data,
    input wire [     `KME_AXI_STRB_W-1:0] mw_strb,
    input wire                            mw_last,
    input wire                            sum_valid,
    input wire [    `KME_LA_SUM_BITS-1:0] sum_data,
    input wire                            idle,
    input wire                            stop_any,
    input wire                            has_ref0,
    input wire                            has_ref1,
    input wire [                     1:0] busy_reg,
    input wire                            alloc_fire,
    input wire                            alloc_half_reg,
    input wire [                     3:0] alloc_cols,
    input wire [                     3:0] alloc_rows,
    input wire                            s_valid_reg,
    input wire                            i_write,
    input wire                            read_fire,
    input wire [                     6:0] read_addr,
    input wire [                     1:0] reserved_reg,
    input wire                            push,
    input wire [                     1:0] fifo_count_reg,
    input wire                            beat_taken,
    input wire                            beat_frees,
    input wire                            beat_half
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
  // Model of the results held per entry
  // ---------------------------------------------------------------------------
  // Kept from the result ports: each half's flags clear at its allocation,
  // and each result sets its own flag once.
  wire         ir_fire;
  wire [  6:0] done_addr;
  wire [  6:0] ir_addr;
  wire [  2:0] done_col;
  wire [  2:0] done_row;

  reg  [127:0] got_ref0_reg;
  reg  [127:0] got_ref1_reg;
  reg  [127:0] got_intra_reg;
  reg  [  3:0] cols_reg      [0:1];
  reg  [  3:0] rows_reg      [0:1];
  reg  [  6:0] sent_reg      [0:1];
  reg  [  2:0] beat_reg;
  reg  [  2:0] brow_reg;

  assign ir_fire   = ir_valid && ir_ready;
  assign done_col  = done_block_x[5:3];
  assign done_row  = done_block_y[5:3];
  assign done_addr = {done_half, done_row, done_col};
  assign ir_addr   = {ir_half, ir_index};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      got_ref0_reg  <= 128'd0;
      got_ref1_reg  <= 128'd0;
      got_intra_reg <= 128'd0;
      sent_reg[0]   <= 7'd0;
      sent_reg[1]   <= 7'd0;
      beat_reg      <= 3'd0;
      brow_reg      <= 3'd0;
    end else begin
      if (done_valid && !done_ref) got_ref0_reg[done_addr] <= 1'b1;
      if (done_valid && done_ref) got_ref1_reg[done_addr] <= 1'b1;
      if (ir_fire) got_intra_reg[ir_addr] <= 1'b1;
      if (beat_taken) begin
        sent_reg[beat_half] <= sent_reg[beat_half] + (mw_strb[`KME_AXI_STRB_W-1] ? 7'd2 : 7'd1);
        if (mw_last) begin
          beat_reg <= 3'd0;
          brow_reg <= beat_frees ? 3'd0 : brow_reg + 3'd1;
        end else begin
          beat_reg <= beat_reg + 3'd1;
        end
      end
      if (alloc_fire) begin
        for (int i = 0; i < 64; i++) begin
          got_ref0_reg[{alloc_half_reg, i[5:0]}]  <= 1'b0;
          got_ref1_reg[{alloc_half_reg, i[5:0]}]  <= 1'b0;
          got_intra_reg[{alloc_half_reg, i[5:0]}] <= 1'b0;
        end
        sent_reg[alloc_half_reg] <= 7'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_fire) begin
      cols_reg[alloc_half_reg] <= alloc_cols;
      rows_reg[alloc_half_reg] <= alloc_rows;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !mw_valid && !ia_valid && !ctu_ready && !ir_ready)
  else $error("valid or ready output high while in reset");

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_mw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      mw_valid && !mw_ready && !job_clear |=> mw_valid && $stable(
      mw_data
  ) && $stable(
      mw_strb
  ) && $stable(
      mw_last
  ) && $stable(
      mw_col
  ) && $stable(
      mw_row
  ) && $stable(
      mw_brow
  ) && $stable(
      mw_beats
  ))
  else $error("map beat changed before it was taken");

  a_ia_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ia_valid && !ia_ready && !job_clear |=> ia_valid && $stable(
      ia_half
  ))
  else $error("intra half offer changed before it was taken");

  a_ir_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ir_valid && !ir_ready && !job_clear |=> ir_valid && $stable(
      ir_half
  ) && $stable(
      ir_index
  ) && $stable(
      ir_cost
  ) && $stable(
      ir_mode
  ))
  else $error("intra result changed before it was taken");

  a_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ctu_valid && !ctu_ready && !job_clear |=> ctu_valid && $stable(
      ctu_nrec
  ))
  else $error("CTU request changed before it was accepted");

  a_sum_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      sum_valid && !job_clear |=> sum_valid && $stable(
      sum_data
  ))
  else $error("summary dropped or changed before job_clear");

  // ---------------------------------------------------------------------------
  // Exactly one result of each kind per block
  // ---------------------------------------------------------------------------
  a_done_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || stop_any)
      done_valid |-> busy_reg[done_half])
  else $error("search result for a half that is not allocated");

  a_done_in_ctu :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || stop_any)
      done_valid |-> {1'b0, done_col} < cols_reg[done_half] &&
                     {1'b0, done_row} < rows_reg[done_half])
  else $error("search result for a block outside its CTU");

  a_done_ref :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || stop_any)
      done_valid |-> (done_ref ? has_ref1 : has_ref0))
  else $error("search result for a reference that the job lacks");

  // The entry keeps the low 20 bits of the cost.
  a_done_cost :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      done_valid |-> done_cost <= 23'd196542)
  else $error("search cost above the largest that the entry field holds");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || stop_any)
      done_valid |-> !(done_ref ? got_ref1_reg[done_addr] : got_ref0_reg[done_addr]))
  else $error("second search result for one block and reference");

  a_ir_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || stop_any)
      ir_fire |-> busy_reg[ir_half])
  else $error("intra result for a half that is not allocated");

  a_ir_in_ctu :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || stop_any)
      ir_fire |-> {1'b0, ir_index[2:0]} < cols_reg[ir_half] &&
                  {1'b0, ir_index[5:3]} < rows_reg[ir_half])
  else $error("intra result for a block outside its CTU");

  a_ir_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || stop_any)
      ir_fire |-> !got_intra_reg[ir_addr])
  else $error("second intra result for one block");

  // A read finds every result of its block in place, so an entry cannot
  // leave incomplete, and the half cannot be reused before its last beat.
  a_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_fire |-> got_intra_reg[read_addr] && (!has_ref0 || got_ref0_reg[read_addr]) &&
                    (!has_ref1 || got_ref1_reg[read_addr]))
  else $error("entry read before all its results arrived");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      alloc_fire |-> !busy_reg[alloc_half_reg])
  else $error("half allocated while held");

  a_one_entry_per_block :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      beat_taken && beat_frees |->
      sent_reg[beat_half] + (mw_strb[`KME_AXI_STRB_W-1] ? 7'd2 : 7'd1) ==
      {3'd0, cols_reg[beat_half]} * {3'd0, rows_reg[beat_half]})
  else $error("CTU left with a number of entries other than its blocks");

  // ---------------------------------------------------------------------------
  // Map rows
  // ---------------------------------------------------------------------------
  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      mw_valid |-> mw_brow == brow_reg && mw_last == (beat_reg == mw_beats - 3'd1))
  else $error("map beat out of block-row order");

  a_row_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      mw_valid |-> {mw_beats, 1'b0} >= {1'b0, cols_reg[beat_half]} &&
                   {mw_beats, 1'b0} <= {1'b0, cols_reg[beat_half]} + 4'd1)
  else $error("beat count differs from the row's entries");

  a_lone_strobes :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      mw_valid |-> mw_strb == ((mw_last && cols_reg[beat_half][0]) ? 32'h0000_FFFF : 32'hFFFF_FFFF))
  else $error("strobes wrong for the beat's entries");

  a_lone_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      mw_valid && !mw_strb[`KME_AXI_STRB_W-1] |-> mw_data[`KME_AXI_DATA_W-1:`KME_LA_ENTRY_BITS] == '0)
  else $error("lone entry beat with a nonzero upper half");

  // ---------------------------------------------------------------------------
  // Ports of the RAMs and the beat FIFO
  // ---------------------------------------------------------------------------
  a_search_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !(read_fire && s_valid_reg))
  else $error("map read in the cycle of a search write");

  a_intra_port :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !(read_fire && i_write))
  else $error("map read and intra write on one port");

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push |-> fifo_count_reg < 2'd2 || beat_taken)
  else $error("beat pushed into a full FIFO");

  a_fifo_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      mw_valid == (fifo_count_reg != 2'd0))
  else $error("map valid differs from the FIFO level");

  a_fifo_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      reserved_reg <= 2'd2 && fifo_count_reg <= reserved_reg)
  else $error("beat FIFO holds more than it reserved");

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_clear |-> idle)
  else $error("job_clear while the results unit is busy");

endmodule

bind kme_la_results kme_la_results_sva u_sva (.*);
