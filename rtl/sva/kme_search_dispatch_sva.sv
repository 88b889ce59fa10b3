// =============================================================================
// kme_search_dispatch_sva.sv : dependency, single and complete dispatch checks
// =============================================================================
`include "kme_defs.vh"

module kme_search_dispatch_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        job_clear,
    input logic        job_stop,
    input logic [ 1:0] prm_block,
    input logic        prm_two_ref,
    input logic        prm_spatial,
    input logic [ 1:0] ctu_start,
    input logic [ 1:0] ctu_open,
    input logic [ 1:0] ctu_chain,
    input logic [ 7:0] ctu_cols,
    input logic [ 7:0] ctu_rows,
    input logic        dsp_valid,
    input logic        dsp_take,
    input logic        dsp_half,
    input logic [11:0] dsp_block_x,
    input logic [11:0] dsp_block_y,
    input logic        dsp_ref,
    input logic        fin_valid,
    input logic        fin_half,
    input logic [ 2:0] fin_brow,
    input logic [ 2:0] fin_bcol,
    input logic        fin_ref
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
  // Shadow of dispatched and reported searches, by block and reference
  // ---------------------------------------------------------------------------
  bit         sent              [2] [8][8][2];
  bit         reported          [2] [8][8][2];
  bit         used              [2];
  bit         two_ref           [2];
  bit         starting          [2];
  int         cols_kept         [2];
  int         rows_kept         [2];
  bit         stop_seen;

  // Checks on the shadow are evaluated outside the properties, so that they
  // read it like every other process does
  logic [1:0] complete;
  logic [1:0] settled;
  logic       take_neighbors_ok;
  logic       take_first;
  logic       take_inside;
  logic       report_expected;
  int         block_shift;
  int         last_col;
  int         dsp_brow;
  int         dsp_bcol;

  function automatic int cols_of(int h);
    return (h != 0) ? int'(ctu_cols[7:4]) : int'(ctu_cols[3:0]);
  endfunction

  function automatic int rows_of(int h);
    return (h != 0) ? int'(ctu_rows[7:4]) : int'(ctu_rows[3:0]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      sent      <= '{default: 1'b0};
      reported  <= '{default: 1'b0};
      used      <= '{default: 1'b0};
      starting  <= '{default: 1'b0};
      stop_seen <= 1'b0;
    end else begin
      if (job_stop) stop_seen <= 1'b1;
      for (int h = 0; h < 2; h++) begin
        // The geometry of a new CTU is taken the cycle after its start
        starting[h] <= ctu_start[h];
        if (starting[h]) begin
          cols_kept[h] <= cols_of(h);
          rows_kept[h] <= rows_of(h);
        end
        if (ctu_start[h]) begin
          sent[h]     <= '{default: 1'b0};
          reported[h] <= '{default: 1'b0};
          used[h]     <= 1'b1;
          two_ref[h]  <= prm_two_ref;
        end
      end
      if (dsp_take) sent[dsp_half][dsp_brow][dsp_bcol][dsp_ref] <= 1'b1;
      if (fin_valid) reported[fin_half][fin_brow][fin_bcol][fin_ref] <= 1'b1;
    end
  end

  // Left, above and above-right of the block, where they are searches of a
  // CTU still in search; a neighbor of the row above or of the next CTU is
  // never one.
  function automatic bit neighbors_reported(int h, int trow, int tcol, int r);
    bit ok = 1'b1;
    if (tcol > 0) ok &= reported[h][trow][tcol-1][r];
    else if (ctu_chain[h]) ok &= reported[1-h][trow][last_col][r];
    if (trow > 0) ok &= reported[h][trow-1][tcol][r];
    if (trow > 0 && tcol < last_col && tcol + 1 < cols_of(h)) ok &= reported[h][trow-1][tcol+1][r];
    return ok;
  endfunction

  function automatic bit all_reported(int h);
    bit ok = 1'b1;
    for (int i = 0; i < 8; i++)
    for (int j = 0; j < 8; j++)
    for (int r = 0; r < 2; r++) ok &= !sent[h][i][j][r] || reported[h][i][j][r];
    return ok;
  endfunction

  function automatic bit all_dispatched(int h);
    bit ok = 1'b1;
    for (int i = 0; i < rows_kept[h]; i++)
    for (int j = 0; j < cols_kept[h]; j++)
    for (int r = 0; r <= int'(two_ref[h]); r++) ok &= sent[h][i][j][r];
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) dsp_take |-> dsp_valid && !job_stop);

  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) dsp_take |-> ctu_open[dsp_half]);

  a_take_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) dsp_take |-> take_inside);

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) dsp_take |-> take_first);

  a_take_after_predictors :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    dsp_take && prm_spatial |-> take_neighbors_ok);

  a_report_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    fin_valid |-> report_expected);

  always_comb begin
    block_shift = 3 + int'(prm_block);
    last_col = (64 >> block_shift) - 1;
    dsp_brow = int'(dsp_block_y[5:0]) >> block_shift;
    dsp_bcol = int'(dsp_block_x[5:0]) >> block_shift;
    for (int h = 0; h < 2; h++) begin
      complete[h] = all_dispatched(h);
      settled[h]  = all_reported(h);
    end
    take_neighbors_ok = neighbors_reported(dsp_half, dsp_brow, dsp_bcol, dsp_ref);
    take_first = !sent[dsp_half][dsp_brow][dsp_bcol][dsp_ref];
    take_inside = dsp_bcol < cols_of(dsp_half) && dsp_brow < rows_of(dsp_half) &&
        (prm_two_ref || !dsp_ref);
    report_expected = sent[fin_half][fin_brow][fin_bcol][fin_ref] &&
        !reported[fin_half][fin_brow][fin_bcol][fin_ref];
  end

  // An offer once made is held with its payload until the transfer
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    dsp_valid && !dsp_take |=> job_stop || (dsp_valid && $stable(
      {dsp_half, dsp_block_x, dsp_block_y, dsp_ref}
  )));

  for (genvar h = 0; h < 2; h++) begin : g_half
    a_none_lost :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ctu_start[h] && used[h] && !stop_seen && !job_stop |-> complete[h]);

    // Every search handed out was reported once before its half is reused
    a_all_reported :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ctu_start[h] && used[h] |-> settled[h]);

    a_all_reported_at_end :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      job_clear && used[h] |-> settled[h]);

    a_none_lost_at_end :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      job_clear && used[h] && !stop_seen |-> complete[h]);
  end

endmodule

bind kme_search_dispatch kme_search_dispatch_sva u_sva (.*);
