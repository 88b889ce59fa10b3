// =============================================================================
// kme_pred_sva.sv : predictor handshake, latency and half checks
// =============================================================================
`include "kme_defs.vh"

module kme_pred_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_clear,
    input logic                       job_stop,
    input logic [                1:0] alloc_reg,
    input logic                       ctu_valid,
    input logic                       ctu_ready,
    input logic                       ctu_half,
    input logic [ `KME_CTU_IDX_W-1:0] ctu_col,
    input logic [ `KME_CTU_IDX_W-1:0] ctu_row,
    input logic [                1:0] ctu_slot,
    input logic                       q_valid,
    input logic                       q_ready,
    input logic                       q_half,
    input logic [                1:0] q_slot,
    input logic [               11:0] q_block_x,
    input logic [               11:0] q_block_y,
    input logic                       q_ref,
    input logic                       a_valid,
    input logic                       f_valid,
    input logic                       f_half,
    input logic                       rt_valid,
    input logic                       rt_ready,
    input logic                       rt_half,
    input logic                       rt_drop,
    input logic                       lb_write,
    input logic                       free_valid,
    input logic                       free_half,
    input logic                       fw_valid,
    input logic                       fw_ready,
    input logic [ `KME_CTU_IDX_W-1:0] fw_col,
    input logic [ `KME_CTU_IDX_W-1:0] fw_row,
    input logic [                1:0] fw_urow,
    input logic [`KME_AXI_STRB_W-1:0] fw_strb,
    input logic [`KME_AXI_DATA_W-1:0] fw_data,
    input logic                       idle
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
  a_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    ctu_valid && !ctu_ready |=> ctu_valid && $stable(
      {ctu_half, ctu_col, ctu_row, ctu_slot}
  ));

  a_query_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    q_valid && !q_ready |=> q_valid && $stable(
      {q_half, q_slot, q_block_x, q_block_y, q_ref}
  ));

  a_retire_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    rt_valid && !rt_ready |=> rt_valid && $stable(
      {rt_half, rt_drop}
  ));

  a_field_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    fw_valid && !fw_ready |=> fw_valid && $stable(
      {fw_col, fw_row, fw_urow, fw_strb, fw_data}
  ));

  // ---------------------------------------------------------------------------
  // Halves
  // ---------------------------------------------------------------------------
  a_ctu_free_half :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
    ctu_valid && ctu_ready |-> !alloc_reg[ctu_half]);

  a_query_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
    q_valid && q_ready |-> alloc_reg[q_half]);

  a_finish_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear) f_valid |-> alloc_reg[f_half]);

  a_retire_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
    rt_valid && rt_ready |-> alloc_reg[rt_half]);

  a_free_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear) free_valid |-> alloc_reg[free_half]);

  // ---------------------------------------------------------------------------
  // Answer latency and line-buffer port
  // ---------------------------------------------------------------------------
  logic [`KME_PRED_LAT-1:0] taken_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) taken_reg <= '0;
    else taken_reg <= {taken_reg[`KME_PRED_LAT-2:0], q_valid && q_ready};
  end

  a_answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    a_valid == taken_reg[`KME_PRED_LAT-1]);

  a_query_not_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) lb_write |-> !q_ready);

  // One retire writes at most eight block columns, two per cycle
  localparam int LineWriteMax = 4;
  logic [2:0] write_run_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) write_run_reg <= '0;
    else if (!lb_write) write_run_reg <= '0;
    else if (write_run_reg != 3'd7) write_run_reg <= write_run_reg + 3'd1;
  end

  a_line_write_length :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear) write_run_reg <= LineWriteMax);

  // ---------------------------------------------------------------------------
  // Field beats
  // ---------------------------------------------------------------------------
  // The CTU's first unit is always inside the picture
  a_field_first_unit :
  assert property (@(posedge clk) disable iff (!rst_n) fw_valid |-> fw_strb[7:0] == 8'hFF);

  a_field_whole_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    fw_valid |-> fw_strb == {{8{fw_strb[24]}}, {8{fw_strb[16]}}, {8{fw_strb[8]}}, {8{fw_strb[0]}}});

  a_no_beat_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    job_stop && !fw_valid |=> !fw_valid);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !fw_valid);

endmodule

bind kme_pred kme_pred_sva u_sva (.*);
