// =============================================================================
// kme_search_ctu_sva.sv : CTU tracking, retire and release checks
// =============================================================================
`include "kme_defs.vh"

module kme_search_ctu_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_clear,
    input logic                      job_stop,
    input logic                      prm_no_ref,
    input logic [               1:0] count_reg,
    input logic                      ctu_valid,
    input logic                      ctu_ready,
    input logic                      res_ctu_valid,
    input logic                      res_ctu_ready,
    input logic [  `KME_REC_IDX_W:0] res_ctu_nrec,
    input logic                      pctu_valid,
    input logic                      pctu_ready,
    input logic                      pctu_half,
    input logic [`KME_CTU_IDX_W-1:0] pctu_col,
    input logic [`KME_CTU_IDX_W-1:0] pctu_row,
    input logic [               1:0] pctu_slot,
    input logic                      prt_valid,
    input logic                      prt_ready,
    input logic                      prt_half,
    input logic                      prt_drop,
    input logic                      head_done,
    input logic                      head_drop,
    input logic                      retire_done,
    input logic                      drop_silent,
    input logic                      skip_release,
    input logic                      skip_drop,
    input logic [               1:0] half_open,
    input logic                      cb_release_valid,
    input logic                      row_release,
    input logic [               1:0] gd_release,
    input logic                      done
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
  // Handshakes
  // ---------------------------------------------------------------------------
  a_two_in_search :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) count_reg <= 2'd2);

  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    ctu_valid && ctu_ready |-> count_reg != 2'd2 && !job_stop);

  a_res_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    res_ctu_valid && !res_ctu_ready |=> res_ctu_valid && $stable(
      res_ctu_nrec
  ));

  a_res_ctu_records :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    res_ctu_valid |-> (prm_no_ref ? res_ctu_nrec == '0 : res_ctu_nrec != '0 && res_ctu_nrec <= 128));

  a_pctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    pctu_valid && !pctu_ready |=> pctu_valid && $stable(
      {pctu_half, pctu_col, pctu_row, pctu_slot}
  ));

  a_prt_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    prt_valid && !prt_ready |=> prt_valid && $stable(
      {prt_half, prt_drop}
  ));

  // ---------------------------------------------------------------------------
  // Retire and release
  // ---------------------------------------------------------------------------
  a_open_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (half_open != 2'b00) |-> count_reg != 2'd0);

  a_release_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !(head_done && head_drop));

  a_retire_one_way :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !(retire_done && drop_silent));

  a_drop_only_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) prt_valid && prt_drop |-> job_stop);

  a_release_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    retire_done && !prt_drop |=> cb_release_valid);

  a_release_only_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    cb_release_valid || row_release || (gd_release != 2'b00) |-> $past(
      (retire_done && !prt_drop) || skip_release
  ));

  a_no_retire_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) done |-> !prt_valid);

  // ---------------------------------------------------------------------------
  // Jobs with no reference
  // ---------------------------------------------------------------------------
  a_no_ref_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    prm_no_ref |-> !pctu_valid && !prt_valid && half_open == 2'b00 && gd_release == 2'b00);

  a_no_ref_release :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    skip_release |=> cb_release_valid);

  a_no_ref_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) skip_drop |-> job_stop && !skip_release);

endmodule

bind kme_search_ctu kme_search_ctu_sva u_sva (.*);
