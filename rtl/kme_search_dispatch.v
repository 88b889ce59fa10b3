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
    input wire prm_two_ref,
    input wire prm_spatial,

    // CTUs held in the two halves
    input wire [                 1:0] ctu_start,
    input wire [                 1:0] ctu_open,
    input wire [                 1:0] ctu_chain,
    input wire                        ctu_head,
    input wire [                 5:0] ctu_cols,
    input wire [                 5:0] ctu_rows,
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
    output wire [               1:0] dsp_trow,
    output wire [               1:0] dsp_tcol,

    // Search reported to the results unit
    input wire       fin_valid,
    input wire       fin_half,
    input wire [1:0] fin_trow,
    input wire [1:0] fin_tcol,
    input wire       fin_ref,

    // Progress of each half
    output wire [1:0] all_sent,
    output wire [1:0] quiet
);

  // A search sits at position {trow, tcol, ref} of its half, so record order
  // inside a CTU is position order with the positions outside the picture
  // and those of an unused reference left out.
  localparam P = 32;
  localparam PW = 5;
  localparam CI = `KME_CTU_IDX_W;

  function [PW-1:0] position;
    input [1:0] trow;
    input [1:0] tcol;
    input ref_index;
    begin
      position = {trow, tcol, ref_index};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sent and finished vectors
  // ---------------------------------------------------------------------------
  reg  [ P-1:0] sent_reg    [0:1];
  reg  [ P-1:0] finished_reg[0:1];
  wire [ P-1:0] member      [0:1];
  wire [ P-1:0] ready       [0:1];

  wire [   2:0] cols_of     [0:1];
  wire [   2:0] rows_of     [0:1];
  wire [CI-1:0] col_of      [0:1];
  wire [CI-1:0] row_of      [0:1];
  wire [   1:0] slot_of     [0:1];

  assign cols_of[0] = ctu_cols[2:0];
  assign cols_of[1] = ctu_cols[5:3];
  assign rows_of[0] = ctu_rows[2:0];
  assign rows_of[1] = ctu_rows[5:3];
  assign col_of[0]  = ctu_col[0+:CI];
  assign col_of[1]  = ctu_col[CI+:CI];
  assign row_of[0]  = ctu_row[0+:CI];
  assign row_of[1]  = ctu_row[CI+:CI];
  assign slot_of[0] = ctu_slot[1:0];
  assign slot_of[1] = ctu_slot[3:2];

  // ---------------------------------------------------------------------------
  // Readiness of every position
  // ---------------------------------------------------------------------------
  // Left of block column 0 is the previous CTU of the row, which is the other
  // half only while it is still in search (ctu_chain). The row above has
  // finished before the band of this row was fetched, and above-right across
  // a CTU boundary belongs to the next CTU, so neither is a dependency.
  genvar h;
  genvar p;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      for (p = 0; p < P; p = p + 1) begin : g_pos
        localparam [1:0] TROW = p[4:3];
        localparam [1:0] TCOL = p[2:1];
        localparam REF = p[0];

        wire inside_col = ({1'b0, TCOL} < cols_of[h]);
        wire inside_row = ({1'b0, TROW} < rows_of[h]);
        wire ref_used = (REF == 0) || prm_two_ref;

        wire left_done;
        wire above_done;
        wire aright_done;

        if (TCOL != 0) begin : g_left_in
          localparam [PW-1:0] LEFT = position(TROW, TCOL - 2'd1, REF);
          assign left_done = finished_reg[h][LEFT];
        end else begin : g_left_prev
          localparam [PW-1:0] LEFT = position(TROW, 2'd3, REF);
          assign left_done = !ctu_chain[h] || finished_reg[1-h][LEFT];
        end

        if (TROW != 0) begin : g_above_in
          localparam [PW-1:0] ABOVE = position(TROW - 2'd1, TCOL, REF);
          assign above_done = finished_reg[h][ABOVE];
        end else begin : g_above_row
          assign above_done = 1'b1;
        end

        if (TROW != 0 && TCOL != 3) begin : g_aright_in
          localparam [PW-1:0] ARIGHT = position(TROW - 2'd1, TCOL + 2'd1, REF);
          wire aright_inside = ({1'b0, TCOL} + 3'd1 < cols_of[h]);
          assign aright_done = !aright_inside || finished_reg[h][ARIGHT];
        end else begin : g_aright_none
          assign aright_done = 1'b1;
        end

        wire neighbors_done = left_done && above_done && aright_done;

        assign member[h][p] = inside_col && inside_row && ref_used;
        assign ready[h][p] = ctu_open[h] && member[h][p] && !sent_reg[h][p] &&
            (!prm_spatial || neighbors_done);
      end

      assign all_sent[h] = ((sent_reg[h] | ~member[h]) == {P{1'b1}});
      assign quiet[h]    = (finished_reg[h] == sent_reg[h]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Earliest ready search, older CTU first
  // ---------------------------------------------------------------------------
  // The 64 candidates are searched as eight groups of eight, so the pick is a
  // tree of small priority encoders rather than one 64-bit borrow chain.
  function [2:0] lowest8;
    input [7:0] request;
    integer n;
    begin
      lowest8 = 3'd0;
      for (n = 7; n >= 0; n = n - 1) if (request[n]) lowest8 = n[2:0];
    end
  endfunction

  wire [2*P-1:0] ready_ordered = ctu_head ? {ready[0], ready[1]} : {ready[1], ready[0]};
  wire [    7:0] group_any;

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_group
      assign group_any[g] = (ready_ordered[8*g+:8] != 8'd0);
    end
  endgenerate

  wire [2:0] pick_group = lowest8(group_any);
  wire [7:0] group_ready = ready_ordered[{pick_group, 3'b000}+:8];
  wire [PW:0] pick_ordered = {pick_group, lowest8(group_ready)};

  wire pick_half = pick_ordered[PW] ^ ctu_head;
  wire [1:0] pick_trow = pick_ordered[4:3];
  wire [1:0] pick_tcol = pick_ordered[2:1];
  wire pick_ref = pick_ordered[0];

  // Record index ((trow * cols) + tcol) * references + ref
  wire [2:0] pick_cols = cols_of[pick_half];
  wire [   3:0] row_start = ({4{pick_trow[0]}} & {1'b0, pick_cols}) +
                            ({4{pick_trow[1]}} & {pick_cols, 1'b0});
  wire [3:0] block_index = row_start + {2'b00, pick_tcol};
  wire [PW-1:0] record_index = prm_two_ref ? {block_index, pick_ref} : {1'b0, block_index};

  assign dsp_valid   = (group_any != 8'd0) && !job_stop;
  assign dsp_block_x = {col_of[pick_half], pick_tcol, 4'd0};
  assign dsp_block_y = {row_of[pick_half], pick_trow, 4'd0};
  assign dsp_ref     = pick_ref;
  assign dsp_index   = {{(`KME_REC_IDX_W - PW) {1'b0}}, record_index};
  assign dsp_half    = pick_half;
  assign dsp_slot    = slot_of[pick_half];
  assign dsp_trow    = pick_trow;
  assign dsp_tcol    = pick_tcol;

  // ---------------------------------------------------------------------------
  // Vector updates
  // ---------------------------------------------------------------------------
  wire [PW-1:0] pick_position = position(pick_trow, pick_tcol, pick_ref);
  wire [PW-1:0] fin_position = position(fin_trow, fin_tcol, fin_ref);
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
          if (dsp_take && (pick_half == e[0])) sent_reg[e][pick_position] <= 1'b1;
          if (fin_valid && (fin_half == e[0])) finished_reg[e][fin_position] <= 1'b1;
        end
      end
    end
  end

endmodule
