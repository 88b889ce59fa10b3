// =============================================================================
// frac_seq_records.sv : formal wrapper for the sequencer's record pushes
// =============================================================================
`include "kme_frac_defs.vh"

module fv_frac_seq_records (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire                     prm_two_ref,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,

    input wire                      ctu_valid,
    input wire [`KME_CTU_IDX_W-1:0] ctu_col,
    input wire [`KME_CTU_IDX_W-1:0] ctu_row,
    input wire                      ctu_row_first,
    input wire                      ctu_row_last,
    input wire                      ctu_last,

    input wire                     blk_valid,
    input wire [             11:0] blk_x,
    input wire [             11:0] blk_y,
    input wire [2*`KME_MV_X_W-1:0] blk_mv_x,
    input wire [2*`KME_MV_Y_W-1:0] blk_mv_y,
    input wire [2*`KME_MV_X_W-1:0] blk_pmv_x,
    input wire [2*`KME_MV_Y_W-1:0] blk_pmv_y,
    input wire [2*`KME_FLAG_W-1:0] blk_flags,

    input wire [3:0] cb_slot_full,
    input wire       cb_rd_ready,

    input wire [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input wire [   `KME_WORD_W-1:0] win0_gd_mid,
    input wire                      win0_rd_ready,
    input wire [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input wire [   `KME_WORD_W-1:0] win1_gd_mid,
    input wire                      win1_rd_ready,

    input wire [                    1:0] dec_valid,
    input wire [ 2*`KME_FRAC_CAND_W-1:0] dec_cand,
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dx,
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dy,
    input wire [ 2*`KME_FRAC_SATD_W-1:0] dec_satd,
    input wire [ 2*`KME_FRAC_COST_W-1:0] dec_cost,
    input wire [2*`KME_FRAC_VCOST_W-1:0] dec_vcost,
    input wire                           bi_valid,
    input wire [  `KME_FRAC_SATD_W-1:0]  bi_satd,
    input wire [  `KME_FRAC_COST_W-1:0]  bi_cost,
    input wire                           rec_free
);

  localparam FW = `KME_FLAG_W;
  localparam MXW = `KME_MV_X_W;
  localparam MYW = `KME_MV_Y_W;
  localparam OW = `KME_FRAC_OFS_W;
  localparam QXW = `KME_FRAC_QMV_X_W;
  localparam QYW = `KME_FRAC_QMV_Y_W;
  localparam NW = 3;

  // ---------------------------------------------------------------------------
  // Sequencer under proof
  // ---------------------------------------------------------------------------
  wire                            ctu_ready;
  wire                            blk_ready;
  wire                            cb_release_valid;
  wire [                     1:0] cb_release_slot;
  wire                            cb_rd_valid;
  wire [                     1:0] cb_rd_slot;
  wire [                     1:0] cb_rd_trow;
  wire [                     1:0] cb_rd_tcol;
  wire [          `KME_TAG_W-1:0] cb_rd_tag;
  wire                            win0_gd_release;
  wire [         `KME_WORD_W-1:0] win0_gd_release_word;
  wire                            win0_rd_valid;
  wire [           `KME_XE_W-1:0] win0_rd_x;
  wire [           `KME_YE_W-1:0] win0_rd_y;
  wire [                     1:0] win0_rd_use;
  wire [          `KME_TAG_W-1:0] win0_rd_tag;
  wire                            win1_gd_release;
  wire [         `KME_WORD_W-1:0] win1_gd_release_word;
  wire                            win1_rd_valid;
  wire [           `KME_XE_W-1:0] win1_rd_x;
  wire [           `KME_YE_W-1:0] win1_rd_y;
  wire [                     1:0] win1_rd_use;
  wire [          `KME_TAG_W-1:0] win1_rd_tag;
  wire                            row_release;
  wire                            ln_slot;
  wire                            ln_first;
  wire                            ln_last;
  wire                            ln_round_end;
  wire                            ln_final;
  wire [    `KME_FRAC_CAND_W-1:0] ln_cand;
  wire [                     1:0] ln_quad;
  wire [                     7:0] ln_row_mask;
  wire [                     1:0] ln_eval;
  wire [   2*`KME_FRAC_OFS_W-1:0] ln_dx;
  wire [   2*`KME_FRAC_OFS_W-1:0] ln_dy;
  wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_x;
  wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_y;
  wire [2*`KME_FRAC_BASE_X_W-1:0] ln_base_x;
  wire [2*`KME_FRAC_BASE_Y_W-1:0] ln_base_y;
  wire [  `KME_FRAC_BVCOST_W-1:0] bi_vcost;
  wire                            rec_valid;
  wire                            rec_bi;
  wire                            rec_ref;
  wire [                    11:0] rec_block_x;
  wire [                    11:0] rec_block_y;
  wire [   `KME_FRAC_QMV_X_W-1:0] rec_mv_x;
  wire [   `KME_FRAC_QMV_Y_W-1:0] rec_mv_y;
  wire [    `KME_FRAC_SATD_W-1:0] rec_satd;
  wire [    `KME_FRAC_COST_W-1:0] rec_cost;
  wire [         `KME_FLAG_W-1:0] rec_flags;
  wire                            rec_fedge;
  wire                            idle;
  wire                            done;

  kme_frac_seq u_seq (.*);

  // ---------------------------------------------------------------------------
  // Reset and job parameters
  // ---------------------------------------------------------------------------
  reg armed_reg = 1'b0;

  wire clear = !rst_n || job_clear;
  wire check = armed_reg && !clear;

  always @(posedge clk) begin
    armed_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!armed_reg) assume (!rst_n);
  end

  reg two_ref_reg;

  always @(posedge clk) begin
    two_ref_reg <= prm_two_ref;
  end

  m_params_held: assume property (@(posedge clk) !armed_reg || clear || prm_two_ref == two_ref_reg);

  // Job control starts a frame only once the sequencer is idle
  m_clear_idle: assume property (@(posedge clk) !armed_reg || !rst_n || !job_clear || idle);

  // ---------------------------------------------------------------------------
  // Bi unit: one result for each final pass, after its last slot
  // ---------------------------------------------------------------------------
  reg [1:0] bi_owed_reg;

  wire final_end = ln_slot && ln_final && ln_last;

  always @(posedge clk) begin
    if (clear) bi_owed_reg <= 2'd0;
    else bi_owed_reg <= bi_owed_reg + {1'b0, final_end} - {1'b0, bi_valid};
  end

  m_bi_owed: assume property (@(posedge clk) !bi_valid || (bi_owed_reg != 2'd0 && prm_two_ref));

  // ---------------------------------------------------------------------------
  // Blocks taken and records pushed
  // ---------------------------------------------------------------------------
  wire blk_take = blk_valid && blk_ready;

  reg  [      NW-1:0] taken_reg;
  reg  [      NW-1:0] out_reg;
  reg  [         1:0] index_reg;
  reg  [        11:0] x_of_reg     [0:7];
  reg  [        11:0] y_of_reg     [0:7];
  reg  [    2*FW-1:0] flags_of_reg [0:7];
  reg  [   2*MXW-1:0] mv_x_of_reg  [0:7];
  reg  [   2*MYW-1:0] mv_y_of_reg  [0:7];

  wire [         1:0] index_last = prm_two_ref ? 2'd2 : 2'd0;
  wire                block_out = rec_valid && index_reg == index_last;

  always @(posedge clk) begin
    if (clear) begin
      taken_reg <= {NW{1'b0}};
      out_reg   <= {NW{1'b0}};
      index_reg <= 2'd0;
    end else begin
      if (blk_take) taken_reg <= taken_reg + 1'b1;
      if (block_out) out_reg <= out_reg + 1'b1;
      if (rec_valid) index_reg <= block_out ? 2'd0 : index_reg + 2'd1;
    end
    if (blk_take) begin
      x_of_reg[taken_reg]     <= blk_x;
      y_of_reg[taken_reg]     <= blk_y;
      flags_of_reg[taken_reg] <= blk_flags;
      mv_x_of_reg[taken_reg]  <= blk_mv_x;
      mv_y_of_reg[taken_reg]  <= blk_mv_y;
    end
  end

  wire [NW-1:0] in_flight = taken_reg - out_reg;
  wire [    11:0] out_x = x_of_reg[out_reg];
  wire [    11:0] out_y = y_of_reg[out_reg];
  wire [2*FW-1:0] out_flags = flags_of_reg[out_reg];
  wire [2*MXW-1:0] out_mv_x = mv_x_of_reg[out_reg];
  wire [2*MYW-1:0] out_mv_y = mv_y_of_reg[out_reg];

  // Offsets of the quarter decision that pushed the block's uni records
  reg [2*OW-1:0] dec_dx_reg;
  reg [2*OW-1:0] dec_dy_reg;

  always @(posedge clk) begin
    if (u_seq.dec_final) begin
      dec_dx_reg <= dec_dx;
      dec_dy_reg <= dec_dy;
    end
  end

  function automatic [QXW-1:0] refined_x(input [MXW-1:0] mv, input [OW-1:0] ofs);
    refined_x = {mv, 2'b00} + {{(QXW - OW) {ofs[OW-1]}}, ofs};
  endfunction

  function automatic [QYW-1:0] refined_y(input [MYW-1:0] mv, input [OW-1:0] ofs);
    refined_y = {mv, 2'b00} + {{(QYW - OW) {ofs[OW-1]}}, ofs};
  endfunction

  wire [QXW-1:0] uni_x0 = refined_x(out_mv_x[MXW-1:0], dec_dx_reg[OW-1:0]);
  wire [QYW-1:0] uni_y0 = refined_y(out_mv_y[MYW-1:0], dec_dy_reg[OW-1:0]);
  wire [QXW-1:0] uni_x1 = refined_x(out_mv_x[2*MXW-1:MXW], dec_dx_reg[2*OW-1:OW]);
  wire [QYW-1:0] uni_y1 = refined_y(out_mv_y[2*MYW-1:MYW], dec_dy_reg[2*OW-1:OW]);

  // ---------------------------------------------------------------------------
  // Each block's records in order: reference 0, reference 1, bi
  // ---------------------------------------------------------------------------
  a_record_block: assert property (@(posedge clk)
      !check || !rec_valid
      || (in_flight != {NW{1'b0}} && rec_block_x == out_x && rec_block_y == out_y));

  a_record_kind: assert property (@(posedge clk)
      !check || !rec_valid
      || (rec_bi == (index_reg == 2'd2) && rec_ref == (index_reg == 2'd1)
          && (rec_bi || rec_flags == (rec_ref ? out_flags[2*FW-1:FW] : out_flags[FW-1:0]))));

  // Uni records carry 4v plus the lane's quarter decision, the bi record none
  a_record_vector: assert property (@(posedge clk)
      !check || !rec_valid
      || (rec_bi ? (rec_mv_x == {QXW{1'b0}} && rec_mv_y == {QYW{1'b0}})
          : rec_ref ? (rec_mv_x == uni_x1 && rec_mv_y == uni_y1)
          : (rec_mv_x == uni_x0 && rec_mv_y == uni_y0)));

  a_record_index: assert property (@(posedge clk) !check || index_reg <= index_last);

  // Idle only once every block taken has pushed all of its records
  a_idle_empty: assert property (@(posedge clk)
      !check || !idle || (in_flight == {NW{1'b0}} && index_reg == 2'd0));

  a_in_flight: assert property (@(posedge clk) !check || in_flight <= 3'd4);

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  localparam LAT = `KME_FRAC_RD_LAT;

  localparam [2:0] PH_HALF = 3'd0;
  localparam [2:0] PH_WAIT_HALF = 3'd1;
  localparam [2:0] PH_QUART = 3'd2;
  localparam [2:0] PH_WAIT_QUART = 3'd3;
  localparam [2:0] PH_FINAL = 3'd4;

  wire       staged = u_seq.stage_valid_reg;
  wire       issuing = u_seq.u_issue.blk_valid_reg;
  wire [2:0] phase = u_seq.u_issue.phase_reg;
  wire       tail = u_seq.tail_busy_reg;
  wire       hold = u_seq.hold_valid_reg;
  wire       bi_pend = u_seq.bi_pend_reg;
  wire       pend_quart = u_seq.u_issue.pend_quart_reg;
  wire       slot_valid = u_seq.u_issue.s_valid_reg;
  wire       slot_quart_end = slot_valid && u_seq.u_issue.s_round_end_reg && u_seq.u_issue.s_cand_reg == 5'd16;
  wire       slot_final_end = slot_valid && u_seq.u_issue.s_final_reg && u_seq.u_issue.s_last_reg;

  // Last final slots that have left for the lanes, one entry per delay stage
  reg [LAT-1:0] final_pipe_reg;

  always @(posedge clk) begin
    if (clear) final_pipe_reg <= {LAT{1'b0}};
    else final_pipe_reg <= {final_pipe_reg[LAT-2:0], cb_rd_valid && u_seq.u_issue.s_final_reg && u_seq.u_issue.s_last_reg};
  end

  a_final_pipe: assert property (@(posedge clk) !check || final_end == final_pipe_reg[LAT-1]);

  wire [2:0] final_due = {2'd0, slot_final_end} + {2'd0, final_pipe_reg[0]} + {2'd0, final_pipe_reg[1]}
      + {2'd0, final_pipe_reg[2]} + {1'd0, bi_owed_reg} + {2'd0, bi_pend};

  // Blocks in the stage, issue and tail registers, newest first
  wire [NW-1:0] stage_no = taken_reg - 1'b1;
  wire [NW-1:0] issue_no = stage_no - {{(NW - 1) {1'b0}}, staged};
  wire [NW-1:0] tail_no = issue_no - {{(NW - 1) {1'b0}}, issuing};
  wire          bi_out = rec_valid && index_reg == 2'd2;
  wire [NW-1:0] port_n = prm_two_ref ? {{(NW - 1) {1'b0}}, bi_out} : {{(NW - 1) {1'b0}}, rec_valid};

  wire [  11:0] stage_x = x_of_reg[stage_no];
  wire [  11:0] stage_y = y_of_reg[stage_no];
  wire [2*FW-1:0] stage_flags = flags_of_reg[stage_no];
  wire [  11:0] issue_x = x_of_reg[issue_no];
  wire [  11:0] issue_y = y_of_reg[issue_no];
  wire [2*FW-1:0] issue_flags = flags_of_reg[issue_no];
  wire [  11:0] tail_x = x_of_reg[tail_no];
  wire [  11:0] tail_y = y_of_reg[tail_no];
  wire [2*FW-1:0] tail_flags = flags_of_reg[tail_no];

  a_flight: assert property (@(posedge clk)
      !check || in_flight == {{(NW - 1) {1'b0}}, staged} + {{(NW - 1) {1'b0}}, issuing}
          + {{(NW - 1) {1'b0}}, tail} + port_n);

  a_stage_block: assert property (@(posedge clk)
      !check || !staged
      || (u_seq.stage_x_reg == stage_x && u_seq.stage_y_reg == stage_y && u_seq.stage_flags_reg == stage_flags));

  a_issue_block: assert property (@(posedge clk)
      !check || !issuing
      || (u_seq.issue_x_reg == issue_x && u_seq.issue_y_reg == issue_y && u_seq.issue_flags_reg == issue_flags));

  a_tail_block: assert property (@(posedge clk)
      !check || !tail
      || (u_seq.tail_x_reg == tail_x && u_seq.tail_y_reg == tail_y && u_seq.tail_flags_reg == tail_flags));

  a_hold_block: assert property (@(posedge clk)
      !check || !hold
      || (u_seq.hold_x_reg == out_x && u_seq.hold_y_reg == out_y
          && u_seq.hold_flags_reg == out_flags[2*FW-1:FW]
          && u_seq.hold_mv_x_reg == uni_x1 && u_seq.hold_mv_y_reg == uni_y1));

  wire [2*MXW-1:0] stage_mv_x = mv_x_of_reg[stage_no];
  wire [2*MYW-1:0] stage_mv_y = mv_y_of_reg[stage_no];
  wire [2*MXW-1:0] issue_mv_x = mv_x_of_reg[issue_no];
  wire [2*MYW-1:0] issue_mv_y = mv_y_of_reg[issue_no];
  wire [2*MXW-1:0] tail_mv_x = mv_x_of_reg[tail_no];
  wire [2*MYW-1:0] tail_mv_y = mv_y_of_reg[tail_no];

  a_block_vectors: assert property (@(posedge clk)
      !check
      || ((!staged || (u_seq.stage_mv_x_reg == stage_mv_x && u_seq.stage_mv_y_reg == stage_mv_y))
          && (!issuing || (u_seq.issue_mv_x_reg == issue_mv_x && u_seq.issue_mv_y_reg == issue_mv_y))
          && (!tail || (u_seq.tail_mv_x_reg == tail_mv_x && u_seq.tail_mv_y_reg == tail_mv_y))));

  // Rounds follow the candidate order of the block under issue
  wire [4:0] cand = u_seq.u_issue.cand_reg;

  a_rounds: assert property (@(posedge clk)
      !check || !issuing
      || ((phase == PH_HALF && cand <= 5'd8) || (phase == PH_WAIT_HALF && cand == 5'd9)
          || (phase == PH_QUART && cand >= 5'd9 && cand <= 5'd16)
          || ((phase == PH_WAIT_QUART || phase == PH_FINAL) && cand == 5'd17)));

  a_tiles: assert property (@(posedge clk)
      !check || !issuing
      || (u_seq.u_issue.tcol_reg <= u_seq.u_issue.col_last_reg
          && u_seq.u_issue.trow_reg <= u_seq.u_issue.row_last_reg));

  // One reference: the tail block waits for its quarter decision
  a_one_ref: assert property (@(posedge clk)
      !check || prm_two_ref
      || (!hold && !bi_pend && bi_owed_reg == 2'd0 && final_due == 3'd0
          && (!issuing || phase == PH_HALF || phase == PH_WAIT_HALF || phase == PH_QUART)
          && (!issuing || phase != PH_QUART || !tail)
          && (!pend_quart || (tail && !rec_valid)) && (!slot_quart_end || (tail && !pend_quart))
          && (!tail || !rec_valid)));

  // Two references: uni records at the quarter decision, bi record from the tail
  wire quarter = issuing && (phase == PH_QUART || phase == PH_WAIT_QUART);
  wire final_pass = issuing && phase == PH_FINAL;
  wire uni_sent = (index_reg == 2'd1 && rec_valid) || (index_reg == 2'd2 && !rec_valid);

  wire two = check && prm_two_ref;

  a_two_hold: assert property (@(posedge clk) !two || hold == (rec_valid && index_reg == 2'd0));

  a_two_quarter: assert property (@(posedge clk)
      !two || !quarter || (!tail && index_reg == 2'd0 && !rec_valid && !bi_pend));

  a_two_pend: assert property (@(posedge clk)
      !two || !pend_quart || (issuing && phase == PH_WAIT_QUART && !tail && index_reg == 2'd0 && !rec_valid));

  a_two_quart_end: assert property (@(posedge clk)
      !two || !slot_quart_end || (issuing && phase == PH_WAIT_QUART && !pend_quart));

  a_two_final: assert property (@(posedge clk)
      !two || !final_pass || (!tail && (uni_sent || (index_reg == 2'd0 && rec_valid))));

  a_two_tail: assert property (@(posedge clk)
      !two || ((!tail || uni_sent) && (tail || final_pass || index_reg == 2'd0 || bi_out)));

  a_two_due: assert property (@(posedge clk)
      !two || (final_due == {2'd0, tail} && bi_owed_reg <= 2'd1
          && (final_due == {2'd0, slot_final_end} || (index_reg == 2'd2 && !rec_valid))));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_bi_record: cover property (@(posedge clk) check && rec_valid && rec_bi);

  c_tail_overlap: cover property (@(posedge clk) check && prm_two_ref && tail && issuing && cb_rd_valid);

  c_one_ref: cover property (@(posedge clk) check && rec_valid && !prm_two_ref);

endmodule
