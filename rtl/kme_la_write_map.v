// =============================================================================
// kme_la_write_map.v : cost-map rows held whole before their burst
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_write_map (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire halt,

    // Job parameters
    input wire [   `KME_WIDTH_W-1:0] prm_low_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_low_height,
    input wire [`KME_AXI_ADDR_W-1:0] prm_map_base,
    input wire [`KME_LA_PITCH_W-1:0] prm_map_pitch,

    // Map beats from the results unit
    input  wire                       mw_valid,
    output wire                       mw_ready,
    input  wire [ `KME_CTU_IDX_W-1:0] mw_col,
    input  wire [ `KME_CTU_IDX_W-1:0] mw_row,
    input  wire [                2:0] mw_brow,
    input  wire [                2:0] mw_beats,
    input  wire [`KME_AXI_DATA_W-1:0] mw_data,
    input  wire [`KME_AXI_STRB_W-1:0] mw_strb,
    input  wire                       mw_last,

    // Row burst
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [`KME_AXI_ADDR_W-1:0] req_addr,
    output wire [                1:0] req_len,

    // Beats of the row
    output wire                       beat_valid,
    input  wire                       beat_ready,
    output wire [`KME_AXI_DATA_W-1:0] beat_data,
    output wire [`KME_AXI_STRB_W-1:0] beat_strb,

    output wire finished
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam DATA_W = `KME_AXI_DATA_W;
  localparam STRB_W = `KME_AXI_STRB_W;
  localparam IDX_W = `KME_CTU_IDX_W;
  localparam PITCH_W = `KME_LA_PITCH_W;
  localparam BROW_W = IDX_W + 3;
  localparam PROD_W = BROW_W + PITCH_W;
  localparam DEPTH = `KME_LA_WR_MAP_DEPTH;
  localparam PTR_W = 2;
  localparam CNT_W = 3;

  localparam [2:0] ST_FILL = 3'd0;
  localparam [2:0] ST_MUL = 3'd1;
  localparam [2:0] ST_ADD = 3'd2;
  localparam [2:0] ST_REQ = 3'd3;
  localparam [2:0] ST_SEND = 3'd4;

  // ---------------------------------------------------------------------------
  // Last map row of the job
  // ---------------------------------------------------------------------------
  // verilator lint_off UNUSEDSIGNAL
  wire [ `KME_WIDTH_W-1:0] width_last;
  wire [`KME_HEIGHT_W-1:0] height_last;
  // verilator lint_on UNUSEDSIGNAL
  wire                     row_is_last;
  // A row has 1 to 4 beats, so the top bit of the count less one is clear
  // verilator lint_off UNUSEDSIGNAL
  wire [              2:0] beats_m1;
  // verilator lint_on UNUSEDSIGNAL

  assign beats_m1 = mw_beats - 3'd1;

  assign width_last = prm_low_width - {{(`KME_WIDTH_W - 1) {1'b0}}, 1'b1};
  assign height_last = prm_low_height - {{(`KME_HEIGHT_W - 1) {1'b0}}, 1'b1};
  assign row_is_last = (mw_col == width_last[6+:IDX_W]) && (mw_row == height_last[6+:IDX_W]) &&
                       (mw_brow == height_last[5:3]);

  // ---------------------------------------------------------------------------
  // Row state
  // ---------------------------------------------------------------------------
  reg  [       2:0] state_reg;
  reg  [       2:0] state_next;
  reg               first_reg;
  reg               first_next;
  reg  [BROW_W-1:0] brow_reg;
  reg  [ IDX_W-1:0] col_reg;
  reg  [       1:0] len_reg;
  reg               last_reg;
  reg  [PROD_W-1:0] product_reg;
  reg  [ADDR_W-1:0] col_offset_reg;
  reg  [ADDR_W-1:0] addr_reg;
  reg               finished_reg;
  reg               finished_next;

  reg  [DATA_W-1:0] data_mem       [0:DEPTH-1];
  reg  [STRB_W-1:0] strb_mem       [0:DEPTH-1];
  reg  [ PTR_W-1:0] wr_ptr_reg;
  reg  [ PTR_W-1:0] rd_ptr_reg;
  reg  [ CNT_W-1:0] count_reg;

  wire              take;
  wire              push;
  wire              pop;
  wire              req_fire;

  // Under a stop the beats are taken and dropped, so the results unit can
  // drain, and a row already raised still leaves from the FIFO.
  assign mw_ready = rst_n && (halt || (state_reg == ST_FILL));
  assign take = mw_valid && mw_ready;
  assign push = take && !halt;
  assign pop = beat_ready && (count_reg != {CNT_W{1'b0}});
  assign req_fire = req_ready && (state_reg == ST_REQ);

  always @(*) begin
    state_next    = state_reg;
    first_next    = first_reg;
    finished_next = finished_reg;

    case (state_reg)
      ST_FILL: begin
        if (push) begin
          first_next = mw_last;
          if (mw_last) begin
            state_next = ST_MUL;
          end
        end
      end

      ST_MUL: begin
        state_next = ST_ADD;
      end

      ST_ADD: begin
        state_next = ST_REQ;
      end

      ST_REQ: begin
        if (req_fire) begin
          state_next    = ST_SEND;
          finished_next = finished_reg || last_reg;
        end
      end

      default: begin
        if ((count_reg == {CNT_W{1'b0}}) || (pop && (count_reg == {{(CNT_W - 1) {1'b0}}, 1'b1}))) begin
          state_next = ST_FILL;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      state_reg    <= ST_FILL;
      first_reg    <= 1'b1;
      finished_reg <= 1'b0;
      wr_ptr_reg   <= {PTR_W{1'b0}};
      rd_ptr_reg   <= {PTR_W{1'b0}};
      count_reg    <= {CNT_W{1'b0}};
    end else begin
      state_reg    <= state_next;
      first_reg    <= first_next;
      finished_reg <= finished_next;
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      count_reg <= count_reg + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  // ---------------------------------------------------------------------------
  // Beats and address
  // ---------------------------------------------------------------------------
  // The address is MAP_BASE + (8 row + brow) x MAP_PITCH + 128 col, with the
  // product and the sum in stages of their own.
  always @(posedge clk) begin
    if (push) begin
      data_mem[wr_ptr_reg] <= mw_data;
      strb_mem[wr_ptr_reg] <= mw_strb;
    end
    if (push && first_reg) begin
      brow_reg <= {mw_row, mw_brow};
      col_reg  <= mw_col;
      len_reg  <= beats_m1[1:0];
      last_reg <= row_is_last;
    end
    if (state_reg == ST_MUL) begin
      product_reg    <= {{PITCH_W{1'b0}}, brow_reg} * {{BROW_W{1'b0}}, prm_map_pitch};
      col_offset_reg <= {{(ADDR_W - IDX_W - 7) {1'b0}}, col_reg, 7'd0};
    end
    if (state_reg == ST_ADD) begin
      addr_reg <= prm_map_base + {{(ADDR_W - PROD_W) {1'b0}}, product_reg} + col_offset_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign req_valid  = state_reg == ST_REQ;
  assign req_addr   = addr_reg;
  assign req_len    = len_reg;

  assign beat_valid = count_reg != {CNT_W{1'b0}};
  assign beat_data  = data_mem[rd_ptr_reg];
  assign beat_strb  = strb_mem[rd_ptr_reg];

  assign finished   = finished_reg;

endmodule
