// =============================================================================
// kme_frac_input_sva.sv : record input handshake, FIFO and outcome checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_input_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        job_clear,
    input wire                        job_stop,
    input wire [                15:0] prm_in_tag,
    input wire                        prm_two_ref,
    input wire                        s_axis_tvalid,
    input wire                        s_axis_tready,
    // The checker reads the type and tag of a beat only
    // verilator lint_off UNUSEDSIGNAL
    input wire [`KME_AXIS_DATA_W-1:0] s_axis_tdata,
    // verilator lint_on UNUSEDSIGNAL
    input wire                        blk_valid,
    input wire                        blk_ready,
    input wire [                11:0] blk_x,
    input wire [                11:0] blk_y,
    input wire [   2*`KME_MV_X_W-1:0] blk_mv_x,
    input wire [   2*`KME_MV_Y_W-1:0] blk_mv_y,
    input wire [   2*`KME_MV_X_W-1:0] blk_pmv_x,
    input wire [   2*`KME_MV_Y_W-1:0] blk_pmv_y,
    input wire [   2*`KME_FLAG_W-1:0] blk_flags,
    input wire                        in_done,
    input wire                        in_err_valid,
    input wire [`KME_FRAC_CODE_W-1:0] in_err_code,
    input wire [                31:0] in_err_index,
    input wire                        in_flush,
    input wire [                31:0] dropped,
    input wire                        tready_reg,
    input wire                        open_reg,
    input wire [                 7:0] occ_reg,
    input wire [                 7:0] ram_count_reg,
    input wire                        ram_we,
    input wire                        ram_re,
    input wire                        rd_pend_reg,
    input wire [                 1:0] wq_count_reg,
    input wire [                 1:0] pf_count_reg,
    input wire                        pf_push,
    input wire                        pf_pop,
    input wire                        blk_half_reg
);

  localparam logic [7:0] DEPTH = `KME_FRAC_IN_DEPTH;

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
  // Job state seen from the ports
  // ---------------------------------------------------------------------------
  logic take;
  logic take_own;
  logic own_trailer;
  logic running;
  logic ended;
  logic err_seen;
  logic flush_seen;
  logic [8:0] held;

  assign take = s_axis_tvalid && s_axis_tready;
  assign take_own = take && s_axis_tdata[`KME_B_TAG] == prm_in_tag;
  assign own_trailer = take_own && s_axis_tdata[`KME_B_TYPE] == `KME_TYPE_TRAILER;
  assign held        = 9'(wq_count_reg) + 9'(ram_count_reg) + 9'(rd_pend_reg) + 9'(pf_count_reg) +
      (blk_valid ? (prm_two_ref ? 9'd2 : 9'd1) : 9'(blk_half_reg));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      ended      <= 1'b0;
      err_seen   <= 1'b0;
      flush_seen <= 1'b0;
    end else if (job_clear) begin
      running    <= 1'b1;
      ended      <= 1'b0;
      err_seen   <= 1'b0;
      flush_seen <= 1'b0;
    end else begin
      if (job_stop) running <= 1'b0;
      if (own_trailer || in_err_valid) ended <= 1'b1;
      if (in_err_valid) err_seen <= 1'b1;
      if (in_flush) flush_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Input handshake
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  // Ready comes from a flop and the stop and clear levels alone, never from
  // this cycle's TVALID or TDATA.
  a_tready_registered :
  assert property (@(posedge clk) s_axis_tready == (rst_n && tready_reg && !job_stop && !job_clear));

  a_tready_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axis_tready |-> running && !job_stop && !job_clear && open_reg);

  a_no_take_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) s_axis_tready |-> !ended);

  a_closed_after_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) own_trailer |=> !s_axis_tready);

  a_closed_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_err_valid |-> !s_axis_tready
      && $past(
      take_own
  ));

  a_tready_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) s_axis_tready |-> occ_reg < DEPTH);

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  a_occ_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) occ_reg <= DEPTH);

  // Job parameters change in the job_clear cycle, while the block register
  // still holds a block of the last job.
  a_occ_parts :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !job_clear |-> 9'(occ_reg) == held);

  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ram_we |-> ram_count_reg < DEPTH);

  a_ram_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ram_re |-> ram_count_reg != 0);

  a_ram_one_port :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !(ram_we && ram_re));

  a_wq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) wq_count_reg <= 2'd2);

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axis_tready |-> wq_count_reg < 2'd2);

  // Reads come before writes, so the prefetch stage refills during a burst
  a_read_first :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ram_count_reg != 0 && 2'(pf_count_reg + 2'(rd_pend_reg)) < 2'd2 && !job_clear |-> ram_re);

  a_pf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      pf_push && !pf_pop |-> pf_count_reg < 2'd2);

  a_pf_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) pf_pop |-> pf_count_reg != 0);

  a_empty_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_clear |=> occ_reg == 0 && !blk_valid);

  // ---------------------------------------------------------------------------
  // Block register
  // ---------------------------------------------------------------------------
  a_blk_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      blk_valid && !blk_ready && !job_clear |=> blk_valid && $stable(
      blk_x
  ) && $stable(
      blk_y
  ) && $stable(
      blk_mv_x
  ) && $stable(
      blk_mv_y
  ) && $stable(
      blk_pmv_x
  ) && $stable(
      blk_pmv_y
  ) && $stable(
      blk_flags
  ));

  a_blk_one_ref :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      blk_valid && !prm_two_ref && !job_clear |-> blk_mv_x[2*`KME_MV_X_W-1:`KME_MV_X_W] == 0 &&
      blk_mv_y[2*`KME_MV_Y_W-1:`KME_MV_Y_W] == 0 && blk_pmv_x[2*`KME_MV_X_W-1:`KME_MV_X_W] == 0 &&
      blk_pmv_y[2*`KME_MV_Y_W-1:`KME_MV_Y_W] == 0 && blk_flags[2*`KME_FLAG_W-1:`KME_FLAG_W] == 0);

  a_blk_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      blk_valid |-> blk_x[2:0] == 3'd0 && blk_y[2:0] == 3'd0);

  // ---------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------
  a_err_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_err_valid |-> !err_seen);

  a_flush_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_flush |-> !flush_seen);

  a_err_code_set :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_err_valid |-> in_err_code != `KME_FRAC_CODE_NONE);

  a_err_code_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !$past(
      job_clear
  ) && !in_err_valid |-> $stable(
      in_err_code
  ) && $stable(
      in_err_index
  ));

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      !(in_done && (err_seen || in_err_valid || flush_seen || in_flush)));

  a_dropped_step :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !$past(
      job_clear
  ) |-> dropped == $past(
      dropped
  ) + 32'($past(
      take && !take_own
  )));

endmodule

bind kme_frac_input kme_frac_input_sva u_sva (.*);
