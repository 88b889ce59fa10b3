// =============================================================================
// frac_seq_records_sva.sv : record order checks of the sequencer
// =============================================================================
`include "kme_frac_defs.vh"

module frac_seq_records_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     job_clear,
    input logic                     prm_two_ref,
    input logic                     blk_valid,
    input logic                     blk_ready,
    input logic [             11:0] blk_x,
    input logic [             11:0] blk_y,
    input logic [2*`KME_FLAG_W-1:0] blk_flags,
    input logic [2*`KME_MV_X_W-1:0] blk_mv_x,
    input logic [2*`KME_MV_Y_W-1:0] blk_mv_y,
    input logic                     dec_final,
    input logic [2*`KME_FRAC_OFS_W-1:0] dec_dx,
    input logic [2*`KME_FRAC_OFS_W-1:0] dec_dy,
    input logic                     ln_slot,
    input logic                     ln_final,
    input logic                     ln_last,
    input logic                     bi_valid,
    input logic                     rec_valid,
    input logic                     rec_bi,
    input logic                     rec_ref,
    input logic [             11:0] rec_block_x,
    input logic [             11:0] rec_block_y,
    input logic [      `KME_FLAG_W-1:0] rec_flags,
    input logic [`KME_FRAC_QMV_X_W-1:0] rec_mv_x,
    input logic [`KME_FRAC_QMV_Y_W-1:0] rec_mv_y,
    input logic                     idle
);

  localparam int FW = `KME_FLAG_W;
  localparam int MXW = `KME_MV_X_W;
  localparam int MYW = `KME_MV_Y_W;
  localparam int OW = `KME_FRAC_OFS_W;
  localparam int QXW = `KME_FRAC_QMV_X_W;
  localparam int QYW = `KME_FRAC_QMV_Y_W;

  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

  wire clear = !rst_n || job_clear;
  wire blk_take = blk_valid && blk_ready;
  wire final_end = ln_slot && ln_final && ln_last;

  // ---------------------------------------------------------------------------
  // Blocks taken, records pushed, bi results owed
  // ---------------------------------------------------------------------------
  logic [    11:0] x_of     [8];
  logic [    11:0] y_of     [8];
  logic [2*FW-1:0] flags_of [8];
  logic [2*MXW-1:0] mv_x_of [8];
  logic [2*MYW-1:0] mv_y_of [8];
  logic [2*OW-1:0] dec_dx_held;
  logic [2*OW-1:0] dec_dy_held;
  int taken;
  int out;
  int index;
  int bi_owed;

  wire [1:0] index_last = prm_two_ref ? 2'd2 : 2'd0;

  always @(posedge clk) begin
    if (clear) begin
      taken <= 0;
      out   <= 0;
      index <= 0;
    end else begin
      if (blk_take) begin
        x_of[taken%8]     <= blk_x;
        y_of[taken%8]     <= blk_y;
        flags_of[taken%8] <= blk_flags;
        mv_x_of[taken%8]  <= blk_mv_x;
        mv_y_of[taken%8]  <= blk_mv_y;
        taken             <= taken + 1;
      end
      if (rec_valid) begin
        if (index == int'(index_last)) begin
          index <= 0;
          out   <= out + 1;
        end else begin
          index <= index + 1;
        end
      end
    end
    if (dec_final) begin
      dec_dx_held <= dec_dx;
      dec_dy_held <= dec_dy;
    end
    if (!rst_n) bi_owed <= 0;
    else bi_owed <= bi_owed + int'(final_end) - int'(bi_valid);
  end

  logic [    11:0] out_x;
  logic [    11:0] out_y;
  logic [2*FW-1:0] out_flags;

  assign out_x = x_of[out%8];
  assign out_y = y_of[out%8];
  assign out_flags = flags_of[out%8];

  // 4v plus the lane's quarter decision, per reference
  logic [QXW-1:0] uni_x[2];
  logic [QYW-1:0] uni_y[2];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      uni_x[r] = {mv_x_of[out%8][MXW*r+:MXW], 2'b00} + QXW'(signed'(dec_dx_held[OW*r+:OW]));
      uni_y[r] = {mv_y_of[out%8][MYW*r+:MYW], 2'b00} + QYW'(signed'(dec_dy_held[OW*r+:OW]));
    end
  end

  // ---------------------------------------------------------------------------
  // Each block's records in order: reference 0, reference 1, bi
  // ---------------------------------------------------------------------------
  a_record_block :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      rec_valid |-> out < taken && rec_block_x == out_x && rec_block_y == out_y)
  else $error("record of another block than the oldest one taken");

  a_record_kind :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      rec_valid |-> rec_bi == (index == 2) && rec_ref == (index == 1)
      && (rec_bi || rec_flags == (rec_ref ? out_flags[2*FW-1:FW] : out_flags[FW-1:0])))
  else $error("record out of the order reference 0, reference 1, bi");

  a_record_vector :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      rec_valid |-> rec_bi ? (rec_mv_x == '0 && rec_mv_y == '0)
      : (rec_mv_x == uni_x[rec_ref] && rec_mv_y == uni_y[rec_ref]))
  else $error("uni record's vector differs from 4v plus its lane's quarter decision");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      idle |-> out == taken && index == 0)
  else $error("sequencer idle with records of a taken block still owed");

  // ---------------------------------------------------------------------------
  // Contracts of the proof's environment
  // ---------------------------------------------------------------------------
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_clear |-> idle)
  else $error("frame start while the sequencer is busy");

  a_bi_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      bi_valid |-> bi_owed > 0 && prm_two_ref)
  else $error("bi result without a final pass");

endmodule

bind kme_frac_seq frac_seq_records_sva u_records_sva (.*);
