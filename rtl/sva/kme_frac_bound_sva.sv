// =============================================================================
// kme_frac_bound_sva.sv : block completion bound and its assumptions
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_bound_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_clear,
    input logic                        job_stop,
    input logic [     `KME_FJOB_W-1:0] job_active,
    input logic                        blk_valid,
    input logic                        blk_ready,
    input logic [                11:0] blk_x,
    input logic [                11:0] blk_y,
    input logic                        ctu_open,
    input logic                        room_short,
    input logic                        slot_waiting,
    input logic [                 1:0] win_rd_ready,
    input logic                        cb_rd_ready,
    input logic                        ln_slot,
    input logic                        ln_round_end,
    input logic                        ln_final,
    input logic                        ln_last,
    input logic [                 1:0] dec_valid,
    input logic                        bi_valid,
    input logic                        m_axis_tvalid,
    input logic                        m_axis_tready,
    input logic                        m_axis_tlast
);

  // ---------------------------------------------------------------------------
  // Limit of the read grant wait
  // ---------------------------------------------------------------------------
  // The output sink and the memory can hold their streams for any time, so
  // the output and CTU open waits are counted as stalls and never limited.
  localparam int GRANT_WAIT_MAX = 4096;

  // Per-block issue period and the latency of a block on its own
  localparam int PERIOD_ONE = 14;
  localparam int PERIOD_TWO = 27;
  localparam int ALONE_ONE = 31;
  localparam int ALONE_TWO = 46;

  // Lane and bi unit latencies from the slot at the lanes
  localparam int DEC_LAT = 9;
  localparam int BI_LAT = 10;

  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
  end

  wire        two_ref = job_active[`KME_FJ_TWO_REF];
  wire [12:0] width = job_active[`KME_FJ_WIDTH];
  wire [11:0] height = job_active[`KME_FJ_HEIGHT];
  wire [ 1:0] block = job_active[`KME_FJ_BLOCK];

  function automatic int tiles(input int x, input int y);
    int n;
    int span_x;
    int span_y;
    n = 8 << block;
    span_x = (int'(width) - x < n) ? int'(width) - x : n;
    span_y = (int'(height) - y < n) ? int'(height) - y : n;
    return ((span_x + 7) / 8) * ((span_y + 7) / 8);
  endfunction

  // ---------------------------------------------------------------------------
  // Stall cycles that the environment causes
  // ---------------------------------------------------------------------------
  wire out_stall = m_axis_tvalid && !m_axis_tready;
  wire grant_stall = slot_waiting && !(win_rd_ready[0] && (win_rd_ready[1] || !two_ref) && cb_rd_ready);
  wire open_stall = blk_valid && !blk_ready && !ctu_open;
  wire room_stall = blk_valid && !blk_ready && room_short;
  wire stall = out_stall || grant_stall || open_stall || room_stall;

  longint cycle;
  longint stalls;
  int out_wait;
  int grant_wait;
  int open_wait;
  int out_wait_most = 0;
  int open_wait_most = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle      <= 0;
      stalls     <= 0;
      out_wait   <= 0;
      grant_wait <= 0;
      open_wait  <= 0;
    end else begin
      cycle      <= cycle + 1;
      stalls     <= stalls + longint'(stall);
      out_wait   <= out_stall ? out_wait + 1 : 0;
      grant_wait <= grant_stall ? grant_wait + 1 : 0;
      open_wait  <= open_stall ? open_wait + 1 : 0;
      if (out_wait > out_wait_most) out_wait_most <= out_wait;
      if (open_wait > open_wait_most) open_wait_most <= open_wait;
    end
  end

  // The window and current buffer ports wait only on their own write queues,
  // which drain whenever no read is granted
  a_grant_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) grant_wait < GRANT_WAIT_MAX)
  else $error("a read port withheld its grant for %0d cycles", GRANT_WAIT_MAX);

  // ---------------------------------------------------------------------------
  // Contracts that the bound's proof assumes
  // ---------------------------------------------------------------------------
  logic [ DEC_LAT-1:0] dec_pipe;
  logic [  BI_LAT-1:0] bi_pipe;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_pipe <= '0;
      bi_pipe  <= '0;
    end else begin
      dec_pipe <= {dec_pipe[DEC_LAT-2:0], ln_slot && ln_round_end};
      bi_pipe  <= {bi_pipe[BI_LAT-2:0], ln_slot && ln_final && ln_last};
    end
  end

  a_decision_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid == {2{dec_pipe[DEC_LAT-1]}})
  else $error("lane decisions not %0d cycles after the round end", DEC_LAT);

  a_bi_latency :
  assert property (@(posedge clk) disable iff (!rst_n) bi_valid == bi_pipe[BI_LAT-1])
  else $error("bi result not %0d cycles after the final pass's last slot", BI_LAT);

  a_block_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      blk_valid && !blk_ready && !job_clear |=> blk_valid && $stable(blk_x) && $stable(blk_y))
  else $error("offered block withdrawn or changed before it was taken");

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      !job_clear |-> $stable(width) && $stable(height) && $stable(block) && $stable(two_ref))
  else $error("job parameters changed inside a job");

  a_block_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      blk_valid && !job_clear |-> width[2:0] == 3'd0 && blk_x < 13'(width) && blk_y < height &&
      (blk_x & 12'((8 << block) - 1)) == 0 && (blk_y & 12'((8 << block) - 1)) == 0)
  else $error("block offered outside the picture or off its grid");

  // ---------------------------------------------------------------------------
  // Blocks from the cycle they are offered at the sequencer's intake
  // ---------------------------------------------------------------------------
  typedef struct {
    longint start;
    longint start_stalls;
    longint budget;
    longint period;
  } pending_t;

  typedef pending_t pending_queue_t[$];

  // Blocks not yet left, oldest first
  pending_queue_t pending;

  logic           waiting_reg;
  int             out_records;
  longint         owed;

  // Blocks leave in order, so a late block is caught once it is the oldest.
  // A job that stops leaves its FIFO's blocks behind until the next frame
  // start, so the bound rests from job_stop to job_clear. The oldest block's
  // slack is taken before the queue moves, into a register that the
  // assertion reads.
  logic           stopped_reg;
  logic           late_reg;
  longint         used_reg;
  longint         checked = 0;
  longint         least_slack = -1;

  wire            record_out = m_axis_tvalid && m_axis_tready && !m_axis_tlast;
  wire            blk_new = blk_valid && !waiting_reg && !job_clear && !job_stop && !stopped_reg;

  always @(posedge clk) begin
    int     t;
    longint period;
    longint owed_next;
    longint used;
    longint slack;

    // Slack of the oldest block
    late_reg <= 1'b0;
    if (rst_n && !job_clear && !job_stop && !stopped_reg && pending.size() != 0) begin
      used  = (cycle - pending[0].start) - (stalls - pending[0].start_stalls);
      slack = pending[0].budget - used;
      late_reg <= slack < 0;
      used_reg <= used;
      if (least_slack < 0 || slack < least_slack) least_slack <= slack;
    end

    // Queue of blocks
    waiting_reg <= rst_n && !job_clear && blk_valid && !blk_ready;
    if (!rst_n || job_clear) begin
      pending.delete();
      out_records <= 0;
      owed        <= 0;
      stopped_reg <= 1'b0;
    end else begin
      if (job_stop) stopped_reg <= 1'b1;
      owed_next = owed;
      if (record_out && pending.size() != 0) begin
        if (out_records == (two_ref ? 2 : 0)) begin
          owed_next = owed_next - pending[0].period;
          pending.pop_front();
          out_records <= 0;
          if (!job_stop && !stopped_reg) checked <= checked + 1;
        end else begin
          out_records <= out_records + 1;
        end
      end
      if (blk_new) begin
        t = tiles(int'(blk_x), int'(blk_y));
        period = two_ref ? 18 * t + PERIOD_TWO : 17 * t + PERIOD_ONE;
        pending.push_back(
            '{start: cycle, start_stalls: stalls,
            budget: owed_next + (two_ref ? 18 * t + ALONE_TWO : 17 * t + ALONE_ONE),
            period: period});
        owed_next = owed_next + period;
      end
      owed <= owed_next;
    end
  end

  final
    $display(
        "completion bound: %0d blocks checked, least slack %0d cycles, longest output wait %0d, longest CTU open wait %0d",
        checked,
        least_slack,
        out_wait_most,
        open_wait_most
    );

  a_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !late_reg)
  else $error("block's records still owed after %0d cycles without a stall", used_reg);

endmodule

bind kme_frac_top kme_frac_bound_sva u_bound_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_clear    (job_clear),
    .job_stop     (job_stop),
    .job_active   (job_active),
    .blk_valid    (blk_valid),
    .blk_ready    (blk_ready),
    .blk_x        (blk_x),
    .blk_y        (blk_y),
    .ctu_open     (u_seq.ctu_valid_reg && u_seq.ctu_open_reg),
    .room_short   (u_seq.room_reg < u_seq.block_need),
    .slot_waiting (u_seq.u_issue.s_valid_reg),
    .win_rd_ready (win_rd_ready),
    .cb_rd_ready  (cb_rd_ready),
    .ln_slot      (ln_slot),
    .ln_round_end (ln_round_end),
    .ln_final     (ln_final),
    .ln_last      (ln_last),
    .dec_valid    (dec_valid),
    .bi_valid     (bi_valid),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
