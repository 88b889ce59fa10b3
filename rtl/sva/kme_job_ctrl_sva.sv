// =============================================================================
// kme_job_ctrl_sva.sv : job queue, frame start and trailer checks
// =============================================================================
`include "kme_defs.vh"

module kme_job_ctrl_sva #(
    parameter JOB_W = `KME_JOB_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      job_push,
    input wire [               1:0] queue_level,
    input wire                      abort_req,
    input wire                      end_flush,
    input wire                      job_clear,
    input wire                      job_stop,
    input wire [         JOB_W-1:0] job_active,
    input wire                      search_ctu_valid,
    input wire                      search_ctu_ready,
    input wire [`KME_CTU_IDX_W-1:0] search_ctu_col,
    input wire [`KME_CTU_IDX_W-1:0] search_ctu_row,
    input wire                      search_ctu_row_first,
    input wire                      search_ctu_row_last,
    input wire                      search_ctu_last,
    input wire                      fetch_err_valid,
    input wire                      trl_valid,
    input wire                      trl_ready,
    input wire [              15:0] trl_tag,
    input wire [ `KME_STATUS_W-1:0] trl_status,
    input wire                      trl_sent,
    input wire                      sts_busy,
    input wire                      sts_draining,
    input wire                      ev_done,
    input wire                      ev_error,
    input wire                      ev_job_end,
    input wire [               1:0] flush_left_reg,
    input wire                      drain_error_reg,
    input wire                      drain_flush_reg,
    input wire                      abort_pend_reg,
    input wire [               1:0] abort_scope_reg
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
  // Trailer in flight
  // ---------------------------------------------------------------------------
  logic trl_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trl_outstanding <= 1'b0;
    end else if (trl_sent) begin
      trl_outstanding <= 1'b0;
    end else if (trl_valid && trl_ready) begin
      trl_outstanding <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  a_level_max :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) queue_level <= 2'd2);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_push |-> queue_level != 2'd2);

  a_flush_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) flush_left_reg <= queue_level);

  // A held abort owns only queued jobs behind those of the drain under way.
  a_held_scope :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      abort_pend_reg |-> {1'b0, abort_scope_reg} + {1'b0, flush_left_reg} <= {1'b0, queue_level})
  else $error("held abort owns more jobs than are queued");

  a_scope_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      !abort_pend_reg |-> abort_scope_reg == 2'd0)
  else $error("abort scope left over without a held abort");

  // While an abort is held the queue head never starts.
  a_no_start_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      abort_pend_reg && queue_level != 2'd0 && abort_scope_reg != 2'd0 |=> !job_clear)
  else $error("job started while a held abort owns queued jobs");

  // ---------------------------------------------------------------------------
  // Running job
  // ---------------------------------------------------------------------------
  a_clear_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_clear |-> $past(
      !sts_busy
  ) && sts_busy);

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_clear |=> !job_clear);

  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $past(
      rst_n
  ) && !job_clear |-> $stable(
      job_active
  ));

  a_stop_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $rose(
      job_stop
  ) |-> $past(
      abort_req || fetch_err_valid || end_flush
  ));

  a_stop_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $fell(
      job_stop
  ) |-> job_clear);

  // A flushed end owns no queued job and raises no DONE, ERROR or ABORTED
  a_flush_no_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      drain_flush_reg |-> flush_left_reg == 2'd0 && !drain_error_reg)
  else $error("flushed end owns queued jobs");

  a_flush_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $rose(
      trl_valid
  ) && sts_draining && drain_flush_reg |-> trl_status == `KME_ST_FLUSHED)
  else $error("trailer of a flushed end without status flushed");

  a_flush_no_error :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ev_error |-> !drain_flush_reg);

  a_draining_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) sts_draining |-> sts_busy);

  // ---------------------------------------------------------------------------
  // CTU descriptors
  // ---------------------------------------------------------------------------
  a_ctu_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      search_ctu_valid && !search_ctu_ready && !job_stop && !job_clear |=>
      search_ctu_valid && $stable(
      search_ctu_col
  ) && $stable(
      search_ctu_row
  ) && $stable(
      search_ctu_row_first
  ) && $stable(
      search_ctu_row_last
  ) && $stable(
      search_ctu_last
  ));

  a_ctu_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      search_ctu_valid |-> search_ctu_row_first == (search_ctu_col == '0) &&
      (!search_ctu_last || search_ctu_row_last));

  // ---------------------------------------------------------------------------
  // Trailers
  // ---------------------------------------------------------------------------
  a_trl_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      trl_valid && !trl_ready |=> trl_valid && $stable(
      trl_tag
  ) && $stable(
      trl_status
  ));

  a_trl_one :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) trl_valid |-> !trl_outstanding);

  a_trl_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) trl_valid |-> sts_busy);

  a_sent_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      trl_sent |-> trl_outstanding || (trl_valid && trl_ready));

  a_end_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (ev_done || ev_error) |-> ev_job_end);

endmodule

bind kme_job_ctrl kme_job_ctrl_sva #(.JOB_W(JOB_W)) u_sva (.*);
