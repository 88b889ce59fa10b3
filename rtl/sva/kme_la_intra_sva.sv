// =============================================================================
// kme_la_intra_sva.sv : intra estimate handshake, FIFO and result checks
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_intra_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            job_clear,
    input logic                            job_stop,
    input logic                            idle,
    input logic                            prm_ten_bit,
    input logic [        `KME_WIDTH_W-1:0] prm_low_width,
    input logic [       `KME_HEIGHT_W-1:0] prm_low_height,
    input logic                            ia_valid,
    input logic                            ia_ready,
    input logic                            ia_half,
    input logic [                     3:0] cb_slot_full,
    input logic                            cb_rd_valid,
    input logic                            cb_rd_ready,
    input logic [                     1:0] cb_rd_slot,
    input logic [                     1:0] cb_rd_trow,
    input logic [                     1:0] cb_rd_tcol,
    input logic [          `KME_TAG_W-1:0] cb_rd_tag,
    input logic                            cb_rs_valid,
    input logic                            cb_release_valid,
    input logic [                     1:0] cb_release_slot,
    input logic                            ir_valid,
    input logic                            ir_ready,
    input logic                            ir_half,
    input logic [ `KME_LA_BLOCK_IDX_W-1:0] ir_index,
    input logic [`KME_LA_INTRA_COST_W-1:0] ir_cost,
    input logic [`KME_LA_INTRA_MODE_W-1:0] ir_mode,
    input logic                            push,
    input logic                            pop,
    input logic [                     2:0] fifo_count_reg,
    input logic [                     2:0] inflight_reg,
    input logic                            block_go,
    input logic                            ctu_go,
    input logic [        `KME_WIDTH_W-1:0] walk_x0,
    input logic [       `KME_HEIGHT_W-1:0] walk_y0,
    input logic [       `KME_HEIGHT_W-1:0] y0_reg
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

  localparam int FIFO_DEPTH = `KME_LA_INTRA_FIFO_DEPTH;
  localparam logic [31:0] MAX_COST_10 = 32'd65472;
  localparam logic [31:0] MAX_COST_8 = 32'd16320;

  // Blocks of a CTU whose top-left sample lies inside the picture
  function automatic logic [63:0] blocks_inside(
      input logic [`KME_WIDTH_W-1:0] x0, input logic [`KME_HEIGHT_W-1:0] y0,
      input logic [`KME_WIDTH_W-1:0] width, input logic [`KME_HEIGHT_W-1:0] height);
    logic [63:0] mask;
    mask = '0;
    for (int b = 0; b < 64; b++) begin
      if (32'(x0) + 32'(8 * (b % 8)) < 32'(width) && 32'(y0) + 32'(8 * (b / 8)) < 32'(height))
        mask[b] = 1'b1;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Results of each half
  // ---------------------------------------------------------------------------
  logic        open_reg    [2];
  logic [63:0] expect_reg  [2];
  logic [63:0] got_reg     [2];
  logic        stopped_reg;
  logic        ir_fire;
  logic        ia_fire;

  assign ir_fire = ir_valid && ir_ready;
  assign ia_fire = ia_valid && ia_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      open_reg[0] <= 1'b0;
      open_reg[1] <= 1'b0;
      got_reg[0]  <= '0;
      got_reg[1]  <= '0;
      stopped_reg <= 1'b0;
    end else begin
      if (job_stop) stopped_reg <= 1'b1;
      if (ir_fire) got_reg[ir_half][ir_index] <= 1'b1;
      if (ia_fire) begin
        open_reg[ia_half]   <= 1'b1;
        expect_reg[ia_half] <= blocks_inside(walk_x0, walk_y0, prm_low_width, prm_low_height);
        got_reg[ia_half]    <= '0;
      end
    end
  end

  a_result_half_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !job_clear && ir_valid |-> open_reg[ir_half])
  else $error("intra result for a half that holds no CTU");

  a_result_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !job_clear && ir_valid && open_reg[ir_half] |-> expect_reg[ir_half][ir_index])
  else $error("intra result for a block outside the picture");

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !job_clear && ir_fire |-> !got_reg[ir_half][ir_index])
  else $error("second intra result for one block");

  // A half comes back only after the results unit has every entry of its CTU
  a_results_complete_at_reuse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !job_clear && ia_fire && open_reg[ia_half] && !stopped_reg |-> got_reg[ia_half] == expect_reg[ia_half])
  else $error("half taken again before its CTU had every intra result");

  a_results_complete_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      job_clear && !stopped_reg |-> (!open_reg[0] || got_reg[0] == expect_reg[0]) &&
      (!open_reg[1] || got_reg[1] == expect_reg[1]))
  else $error("job ended with an intra result missing");

  a_cost_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ir_valid |-> 32'(ir_cost) <= (prm_ten_bit ? MAX_COST_10 : MAX_COST_8))
  else $error("intra cost above 64 times the largest sample");

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_ir_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !job_clear && ir_valid && !ir_ready |=> job_stop || (ir_valid && $stable(
      {ir_half, ir_index, ir_cost, ir_mode}
  )))
  else $error("intra result changed while stalled");

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !job_clear && cb_rd_valid && !cb_rd_ready |=> cb_rd_valid && $stable(
      {cb_rd_slot, cb_rd_trow, cb_rd_tcol, cb_rd_tag}
  ))
  else $error("tile read changed while stalled");

  a_ia_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      !job_clear && ia_valid && !ia_ready && !job_stop |=> job_clear || job_stop || (ia_valid && $stable(
      ia_half
  )))
  else $error("results half offer changed while stalled");

  a_no_ctu_under_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_stop |-> !ia_ready)
  else $error("CTU taken under job_stop");

  a_no_result_under_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_stop |-> !ir_valid)
  else $error("intra result offered under job_stop");

  a_ctu_with_half :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ctu_go |-> ia_fire)
  else $error("CTU started without its results half");

  a_read_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rd_valid |-> cb_slot_full[cb_rd_slot])
  else $error("tile read of a slot that is not full");

  a_release_full_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_release_valid |-> cb_slot_full[cb_release_slot])
  else $error("release of a slot that is not full");

  // ---------------------------------------------------------------------------
  // Tile reads in flight
  // ---------------------------------------------------------------------------
  logic [3:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 4'd0;
    end else begin
      outstanding <= outstanding + 4'(cb_rd_valid && cb_rd_ready) - 4'(cb_rs_valid);
    end
  end

  a_return_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rs_valid |-> outstanding != 4'd0)
  else $error("tile returned with no read in flight");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) outstanding <= 4'd8)
  else $error("more than eight tile reads in flight");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      idle |-> outstanding == 4'd0 && !cb_rd_valid && !ir_valid)
  else $error("idle with a read in flight or a result waiting");

  // A tile row wholly below the picture holds no sample that a block or a
  // below-left neighbor uses, so reading it only costs port cycles.
  a_read_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rd_valid |-> 32'(y0_reg) + 32'(cb_rd_trow) * 32'd16 < 32'(prm_low_height))
  else $error("tile row read below the picture");

  a_release_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_release_valid |-> outstanding == 4'd0 && !cb_rd_valid)
  else $error("slot released with a read in flight");

  // ---------------------------------------------------------------------------
  // Result FIFO and credits
  // ---------------------------------------------------------------------------
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      push && !pop |-> 32'(fifo_count_reg) < FIFO_DEPTH)
  else $error("intra result FIFO overflow");

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      pop |-> fifo_count_reg != 3'd0)
  else $error("intra result FIFO underflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      32'(fifo_count_reg) + 32'(inflight_reg) <= FIFO_DEPTH)
  else $error("more blocks in flight than free FIFO entries");

  a_block_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      block_go |-> 32'(fifo_count_reg) + 32'(inflight_reg) < FIFO_DEPTH)
  else $error("block issued without a free FIFO entry");

endmodule

bind kme_la_intra kme_la_intra_sva u_sva (.*);
