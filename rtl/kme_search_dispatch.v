// =============================================================================
// kme_search_dispatch.v : earliest ready search of the CTUs in search
// =============================================================================
`include "kme_defs.vh"

module kme_search_dispatch (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Job parameters
    input wire [1:0] prm_block,
    input wire       prm_two_ref,
    input wire       prm_spatial,

    // CTUs held in the two halves
    input wire [                 1:0] ctu_start,
    input wire [                 1:0] ctu_open,
    input wire [                 1:0] ctu_chain,
    input wire                        ctu_head,
    input wire [                 7:0] ctu_cols,
    input wire [                 7:0] ctu_rows,
    input wire [2*`KME_CTU_IDX_W-1:0] ctu_col,
    input wire [2*`KME_CTU_IDX_W-1:0] ctu_row,
    input wire [                 3:0] ctu_slot,

    // Search handed to a context
    output wire                      dsp_valid,
    input  wire                      dsp_take,
    output wire [              11:0] dsp_block_x,
    output wire [              11:0] dsp_block_y,
    output wire                      dsp_ref,
    output wire [`KME_REC_IDX_W-1:0] dsp_index,
    output wire                      dsp_half,
    output wire [               1:0] dsp_slot,

    // Search reported to the results unit
    input wire       fin_valid,
    input wire       fin_half,
    input wire [2:0] fin_brow,
    input wire [2:0] fin_bcol,
    input wire       fin_ref,

    // Progress of each half
    output wire [1:0] all_sent,
    output wire [1:0] quiet
);

  // A search sits at position {brow, bcol, ref} of its half, so record order
  // inside a CTU is position order with the positions outside the picture
  // and those of an unused reference left out. Block sizes above 8x8 use
  // the low rows and columns of the same grid.
  localparam P = 128;
  localparam PW = 7;
  localparam GROUP_N = 2 * P / 8;
  localparam GW = 5;
  localparam CI = `KME_CTU_IDX_W;

  function [PW-1:0] position;
    input [2:0] brow;
    input [2:0] bcol;
    input ref_index;
    begin
      position = {brow, bcol, ref_index};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block grid of the job
  // ---------------------------------------------------------------------------
  reg [2:0] last_col;

  always @* begin
    case (prm_block)
      `KME_BLK_8:  last_col = 3'd7;
      `KME_BLK_16: last_col = 3'd3;
      `KME_BLK_32: last_col = 3'd1;
      default:     last_col = 3'd0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Sent and finished vectors
  // ---------------------------------------------------------------------------
  reg  [ P-1:0] sent_reg    [0:1];
  reg  [ P-1:0] finished_reg[0:1];
  wire [ P-1:0] member      [0:1];
  wire [ P-1:0] ready       [0:1];

  wire [   3:0] cols_of     [0:1];
  wire [   3:0] rows_of     [0:1];
  wire [CI-1:0] col_of      [0:1];
  wire [CI-1:0] row_of      [0:1];
  wire [   1:0] slot_of     [0:1];

  assign cols_of[0] = ctu_cols[3:0];
  assign cols_of[1] = ctu_cols[7:4];
  assign rows_of[0] = ctu_rows[3:0];
  assign rows_of[1] = ctu_rows[7:4];
  assign col_of[0]  = ctu_col[0+:CI];
  assign col_of[1]  = ctu_col[CI+:CI];
  assign row_of[0]  = ctu_row[0+:CI];
  assign row_of[1]  = ctu_row[CI+:CI];
  assign slot_of[0] = ctu_slot[1:0];
  assign slot_of[1] = ctu_slot[3:2];

  // Pick waiting for its transfer
  reg          pick_valid_reg;
  reg          pick_half_reg;
  reg [PW-1:0] pick_pos_reg;

  // ---------------------------------------------------------------------------
  // Readiness of every position
  // ---------------------------------------------------------------------------
  // Left of block column 0 is the last column of the previous CTU of the row,
  // which is the other half only while it is still in search (ctu_chain).
  // The row above has finished before the band of this row was fetched, and
  // above-right across a CTU boundary belongs to the next CTU, so neither is
  // a dependency. Above-right inside the CTU needs column bcol + 1 inside the
  // picture, which also keeps it inside the block grid.
  genvar h;
  genvar p;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      for (p = 0; p < P; p = p + 1) begin : g_pos
        localparam [2:0] BROW = p[6:4];
        localparam [2:0] BCOL = p[3:1];
        localparam REF = p[0];

        wire inside_col = ({1'b0, BCOL} < cols_of[h]);
        wire inside_row = ({1'b0, BROW} < rows_of[h]);
        wire ref_used = (REF == 0) || prm_two_ref;
        wire pending = pick_valid_reg && (pick_half_reg == h[0]) && (pick_pos_reg == p[PW-1:0]);

        wire left_done;
        wire above_done;
        wire aright_done;

        if (BCOL != 0) begin : g_left_in
          localparam [PW-1:0] LEFT = position(BROW, BCOL - 3'd1, REF);
          assign left_done = finished_reg[h][LEFT];
        end else begin : g_left_prev
          wire [PW-1:0] left = position(BROW, last_col, REF);
          assign left_done = !ctu_chain[h] || finished_reg[1-h][left];
        end

        if (BROW != 0) begin : g_above_in
          localparam [PW-1:0] ABOVE = position(BROW - 3'd1, BCOL, REF);
          assign above_done = finished_reg[h][ABOVE];
        end else begin : g_above_row
          assign above_done = 1'b1;
        end

        if (BROW != 0 && BCOL != 7) begin : g_aright_in
          localparam [PW-1:0] ARIGHT = position(BROW - 3'd1, BCOL + 3'd1, REF);
          wire aright_inside = ({1'b0, BCOL} + 4'd1 < cols_of[h]);
          assign aright_done = !aright_inside || finished_reg[h][ARIGHT];
        end else begin : g_aright_none
          assign aright_done = 1'b1;
        end

        wire neighbors_done = left_done && above_done && aright_done;

        assign member[h][p] = inside_col && inside_row && ref_used;
        assign ready[h][p] = ctu_open[h] && member[h][p] && !sent_reg[h][p] && !pending &&
            (!prm_spatial || neighbors_done);
      end

      assign all_sent[h] = ((sent_reg[h] | ~member[h]) == {P{1'b1}});
      assign quiet[h]    = (finished_reg[h] == sent_reg[h]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Registered pick, older CTU first
  // ---------------------------------------------------------------------------
  // The ready vector is registered in age order, and the pick register loads
  // only while it is empty. A search taken from the pick register is masked
  // in the ready vector of that cycle as pending, so the one-cycle-old
  // vector never offers it again. At most one search leaves every two cycles.
  function [2:0] lowest8;
    input [7:0] request;
    integer n;
    begin
      lowest8 = 3'd0;
      for (n = 7; n >= 0; n = n - 1) if (request[n]) lowest8 = n[2:0];
    end
  endfunction

  function [GW-1:0] lowest32;
    input [GROUP_N-1:0] request;
    integer n;
    begin
      lowest32 = {GW{1'b0}};
      for (n = GROUP_N - 1; n >= 0; n = n - 1) if (request[n]) lowest32 = n[GW-1:0];
    end
  endfunction

  reg  [    2*P-1:0] ready_reg;
  reg  [GROUP_N-1:0] group_any_reg;
  reg                order_head_reg;

  wire [    2*P-1:0] ready_ordered = ctu_head ? {ready[0], ready[1]} : {ready[1], ready[0]};
  wire [GROUP_N-1:0] group_any;

  genvar g;
  generate
    for (g = 0; g < GROUP_N; g = g + 1) begin : g_group
      assign group_any[g] = (ready_ordered[8*g+:8] != 8'd0);
    end
  endgenerate

  wire [GW-1:0] pick_group = lowest32(group_any_reg);
  wire [   7:0] group_ready = ready_reg[{pick_group, 3'b000}+:8];
  wire [PW:0] pick_ordered = {pick_group, lowest8(group_ready)};
  wire pick_any = (group_any_reg != {GROUP_N{1'b0}});
  wire pick_load = !pick_valid_reg && pick_any;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ready_reg      <= {(2 * P) {1'b0}};
      group_any_reg  <= {GROUP_N{1'b0}};
      order_head_reg <= 1'b0;
      pick_valid_reg <= 1'b0;
    end else begin
      ready_reg      <= ready_ordered;
      group_any_reg  <= group_any;
      order_head_reg <= ctu_head;
      if (pick_valid_reg) pick_valid_reg <= !dsp_take;
      else pick_valid_reg <= pick_any;
    end
  end

  always @(posedge clk) begin
    if (pick_load) begin
      pick_half_reg <= pick_ordered[PW] ^ order_head_reg;
      pick_pos_reg  <= pick_ordered[PW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Offered search
  // ---------------------------------------------------------------------------
  wire [2:0] pick_brow = pick_pos_reg[6:4];
  wire [2:0] pick_bcol = pick_pos_reg[3:1];
  wire pick_ref = pick_pos_reg[0];
  wire [CI-1:0] pick_col = col_of[pick_half_reg];
  wire [CI-1:0] pick_row = row_of[pick_half_reg];
  reg [5:0] offset_x;
  reg [5:0] offset_y;

  always @* begin
    case (prm_block)
      `KME_BLK_8: begin
        offset_x = {pick_bcol, 3'd0};
        offset_y = {pick_brow, 3'd0};
      end
      `KME_BLK_16: begin
        offset_x = {pick_bcol[1:0], 4'd0};
        offset_y = {pick_brow[1:0], 4'd0};
      end
      `KME_BLK_32: begin
        offset_x = {pick_bcol[0], 5'd0};
        offset_y = {pick_brow[0], 5'd0};
      end
      default: begin
        offset_x = 6'd0;
        offset_y = 6'd0;
      end
    endcase
  end

  // Record index ((brow * cols) + bcol) * references + ref
  wire [3:0] pick_cols = cols_of[pick_half_reg];
  wire [5:0] row_start = ({6{pick_brow[0]}} & {2'b00, pick_cols}) +
                         ({6{pick_brow[1]}} & {1'b0, pick_cols, 1'b0}) +
                         ({6{pick_brow[2]}} & {pick_cols, 2'b00});
  wire [5:0] block_index = row_start + {3'b000, pick_bcol};
  wire [PW-1:0] record_index = prm_two_ref ? {block_index, pick_ref} : {1'b0, block_index};

  // A pick of a CTU dropped under job_stop stays in the register until
  // job_clear, so the offer is cut in that cycle as well.
  assign dsp_valid   = pick_valid_reg && !job_stop && !job_clear;
  assign dsp_block_x = {pick_col, offset_x};
  assign dsp_block_y = {pick_row, offset_y};
  assign dsp_ref     = pick_ref;
  assign dsp_index   = record_index;
  assign dsp_half    = pick_half_reg;
  assign dsp_slot    = slot_of[pick_half_reg];

  // ---------------------------------------------------------------------------
  // Vector updates
  // ---------------------------------------------------------------------------
  wire [PW-1:0] fin_position = position(fin_brow, fin_bcol, fin_ref);
  integer e;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (e = 0; e < 2; e = e + 1) begin
        sent_reg[e]     <= {P{1'b0}};
        finished_reg[e] <= {P{1'b0}};
      end
    end else begin
      for (e = 0; e < 2; e = e + 1) begin
        if (ctu_start[e]) begin
          sent_reg[e]     <= {P{1'b0}};
          finished_reg[e] <= {P{1'b0}};
        end else begin
          if (dsp_take && (pick_half_reg == e[0])) sent_reg[e][pick_pos_reg] <= 1'b1;
          if (fin_valid && (fin_half == e[0])) finished_reg[e][fin_position] <= 1'b1;
        end
      end
    end
  end

endmodule
