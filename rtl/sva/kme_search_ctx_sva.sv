// =============================================================================
// kme_search_ctx_sva.sv : search context invariants
// =============================================================================
`include "kme_defs.vh"

module kme_search_ctx_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       job_clear,
    input logic [1:0] prm_block,
    input logic [5:0] prm_cap,
    input logic [2:0] st_reg,
    input logic [1:0] kind_reg,
    input logic [2:0] k_reg,
    input logic [2:0] k_last,
    input logic       scan_done_reg,
    input logic [5:0] iter_reg,
    input logic       round_end,
    input logic       p_win_reg,
    input logic       dsp_valid,
    input logic       cbq_valid,
    input logic       cbq_grant,
    input logic       cur_arrive,
    input logic       pa_valid,
    input logic       answer_wait_reg,
    input logic       loading,
    input logic       p_valid_reg,
    input logic       pt_grant,
    input logic [3:0] out_reg,
    input logic       sr_valid,
    input logic       ld_valid,
    input logic       ld_grant,
    input logic       ld_ret,
    input logic [2:0] ld_out_reg,
    input logic       sh_valid_reg,
    input logic       best_valid_reg,
    input logic       fin_valid,
    input logic       fin_grant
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

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_CUR = 3'd1;
  localparam logic [2:0] ST_ROUND = 3'd2;
  localparam logic [2:0] ST_DECIDE = 3'd3;
  localparam logic [1:0] KIND_PRED = 2'd0;
  localparam int RESULT_LAT = `KME_WIN_RD_LAT + 1 + `KME_SAD_LAT;

  // ---------------------------------------------------------------------------
  // Requests only when offered
  // ---------------------------------------------------------------------------
  a_dispatch_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) dsp_valid |-> st_reg == ST_IDLE);

  a_cb_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) cbq_grant |-> cbq_valid);

  a_tile_in_cur :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) cur_arrive |-> st_reg == ST_CUR);

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    pa_valid |-> st_reg == ST_CUR && answer_wait_reg);

  a_point_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) pt_grant |-> p_valid_reg);

  a_load_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ld_grant |-> ld_valid);

  a_finish_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) fin_grant |-> fin_valid);

  // ---------------------------------------------------------------------------
  // No issue while the current tile or the neighborhood loads
  // ---------------------------------------------------------------------------
  a_point_in_round :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) p_valid_reg |-> st_reg == ST_ROUND && !loading);

  a_shift_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    sh_valid_reg |-> out_reg == 4'd0 && !p_valid_reg && ld_out_reg == 3'd0);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  a_points_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) out_reg <= 4'd8);

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) sr_valid |-> out_reg != 4'd0);

  a_loads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ld_out_reg <= 3'd4);

  a_tile_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) ld_ret |-> ld_out_reg != 3'd0);

  // Large blocks stream every point from the window
  a_stream_no_reuse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    prm_block[1] |-> !ld_valid && !sh_valid_reg);

  // ---------------------------------------------------------------------------
  // Progress of the rounds
  // ---------------------------------------------------------------------------
  a_rounds_capped :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    st_reg != ST_IDLE |-> iter_reg <= prm_cap && (kind_reg == KIND_PRED) == (iter_reg == '0));

  a_scan_in_round :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    st_reg != ST_IDLE |-> kind_reg != 2'd3 && k_reg <= k_last && (!scan_done_reg || k_reg == k_last));

  a_decide_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    st_reg == ST_DECIDE |=> st_reg != ST_DECIDE);

  // A point from the reuse registers needs no port, so it waits only for the
  // other three contexts
  a_reuse_point_share :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    p_valid_reg && !p_win_reg && !prm_block[1] |-> ##[0:3] pt_grant);

  a_round_drains :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    st_reg == ST_ROUND && scan_done_reg && !p_valid_reg |-> ##[0:RESULT_LAT] round_end);

  a_decide_with_best :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) st_reg == ST_DECIDE |-> best_valid_reg);

endmodule

bind kme_search_ctx kme_search_ctx_sva u_sva (.*);
