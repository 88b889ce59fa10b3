// =============================================================================
// kme_fetch_field.v : vector field write-back on AW, W and B
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_field #(
    parameter DEPTH = 4,
    parameter CNT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire halt,

    // Job parameters
    input wire [`KME_AXI_ADDR_W-1:0] prm_base,
    input wire [               15:0] prm_pitch,

    // Field beats
    input  wire                       fw_valid,
    output wire                       fw_ready,
    input  wire [ `KME_CTU_IDX_W-1:0] fw_col,
    input  wire [ `KME_CTU_IDX_W-1:0] fw_row,
    input  wire [                1:0] fw_urow,
    input  wire [`KME_AXI_STRB_W-1:0] fw_strb,
    input  wire [`KME_AXI_DATA_W-1:0] fw_data,

    // Write channels
    output wire [`KME_AXI_ADDR_W-1:0] aw_addr,
    output wire                       aw_valid,
    input  wire                       aw_ready,
    output wire [`KME_AXI_DATA_W-1:0] w_data,
    output wire [`KME_AXI_STRB_W-1:0] w_strb,
    output wire                       w_valid,
    input  wire                       w_ready,
    input  wire [                1:0] b_resp,
    input  wire                       b_valid,
    output wire                       b_ready,

    // Failed writes
    output wire                       bad_valid,
    output wire [`KME_AXI_ADDR_W-1:0] bad_addr,
    output wire [                1:0] bad_resp,

    output wire [CNT_W-1:0] outstanding,
    output wire             busy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam IDX_W = `KME_CTU_IDX_W;
  localparam PTR_W = CNT_W - 1;
  localparam PROD_W = 24;
  localparam PART_W = 20;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_SUM = 2'd1;
  localparam [1:0] ST_ADDR = 2'd2;
  localparam [1:0] ST_SEND = 2'd3;

  localparam [CNT_W-1:0] FULL = DEPTH;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg [                1:0] state_reg;
  reg [                1:0] state_next;
  reg [          IDX_W+1:0] unit_row_reg;
  reg [          IDX_W+1:0] unit_row_next;
  reg [          IDX_W-1:0] col_reg;
  reg [          IDX_W-1:0] col_next;
  reg [`KME_AXI_STRB_W-1:0] strb_reg;
  reg [`KME_AXI_STRB_W-1:0] strb_next;
  reg [`KME_AXI_DATA_W-1:0] data_reg;
  reg [`KME_AXI_DATA_W-1:0] data_next;
  reg [               17:0] pitch3_reg;
  reg [         PART_W-1:0] part_lo_reg;
  reg [         PART_W-1:0] part_lo_next;
  reg [         PART_W-1:0] part_hi_reg;
  reg [         PART_W-1:0] part_hi_next;
  reg [         ADDR_W-1:0] col_addr_reg;
  reg [         ADDR_W-1:0] col_addr_next;
  reg [         PROD_W-1:0] offset_reg;
  reg [         PROD_W-1:0] offset_next;
  reg [         ADDR_W-1:0] addr_reg;
  reg [         ADDR_W-1:0] addr_next;
  reg                       aw_valid_reg;
  reg                       aw_valid_next;
  reg                       w_valid_reg;
  reg                       w_valid_next;

  // Addresses of writes waiting for B, in issue order
  reg [         ADDR_W-1:0] wait_addr_reg   [0:DEPTH-1];
  reg [          PTR_W-1:0] wait_head_reg;
  reg [          PTR_W-1:0] wait_head_next;
  reg [          PTR_W-1:0] wait_tail_reg;
  reg [          PTR_W-1:0] wait_tail_next;
  reg [          CNT_W-1:0] wait_count_reg;
  reg [          CNT_W-1:0] wait_count_next;

  // ---------------------------------------------------------------------------
  // Unit row times the field pitch
  // ---------------------------------------------------------------------------
  // The unit row {row, urow} is split into four 2-bit digits, each selecting
  // 0, 1, 2 or 3 times the pitch, so no stage has more than one wide adder.
  function automatic [17:0] digit_product;
    input [1:0] digit;
    input [15:0] pitch;
    input [17:0] pitch3;
    begin
      case (digit)
        2'd0:    digit_product = 18'd0;
        2'd1:    digit_product = {2'd0, pitch};
        2'd2:    digit_product = {1'b0, pitch, 1'b0};
        default: digit_product = pitch3;
      endcase
    end
  endfunction

  wire [17:0] digit0;
  wire [17:0] digit1;
  wire [17:0] digit2;
  wire [17:0] digit3;

  assign digit0 = digit_product(unit_row_reg[1:0], prm_pitch, pitch3_reg);
  assign digit1 = digit_product(unit_row_reg[3:2], prm_pitch, pitch3_reg);
  assign digit2 = digit_product(unit_row_reg[5:4], prm_pitch, pitch3_reg);
  assign digit3 = digit_product(unit_row_reg[7:6], prm_pitch, pitch3_reg);

  // ---------------------------------------------------------------------------
  // Beat sequence
  // ---------------------------------------------------------------------------
  wire accept;
  wire aw_fire;
  wire w_fire;
  wire b_fire;
  wire room;

  assign fw_ready = rst_n && ((state_reg == ST_IDLE) || halt);
  assign accept   = fw_valid && fw_ready && !halt;
  assign aw_fire  = aw_valid_reg && aw_ready;
  assign w_fire   = w_valid_reg && w_ready;
  assign b_fire   = b_valid && b_ready;
  assign room     = wait_count_reg != FULL;

  always @(*) begin
    state_next     = state_reg;
    unit_row_next  = unit_row_reg;
    col_next       = col_reg;
    strb_next      = strb_reg;
    data_next      = data_reg;
    part_lo_next   = part_lo_reg;
    part_hi_next   = part_hi_reg;
    col_addr_next  = col_addr_reg;
    offset_next    = offset_reg;
    addr_next      = addr_reg;
    aw_valid_next  = aw_valid_reg;
    w_valid_next   = w_valid_reg;
    wait_head_next = wait_head_reg;
    wait_tail_next = wait_tail_reg;

    case (state_reg)
      ST_IDLE: begin
        if (accept) begin
          unit_row_next = {fw_row, fw_urow};
          col_next      = fw_col;
          strb_next     = fw_strb;
          data_next     = fw_data;
          state_next    = ST_SUM;
        end
      end

      ST_SUM: begin
        part_lo_next  = {2'd0, digit0} + {digit1, 2'd0};
        part_hi_next  = {2'd0, digit2} + {digit3, 2'd0};
        col_addr_next = prm_base + {{(ADDR_W - IDX_W - 5) {1'b0}}, col_reg, 5'd0};
        state_next    = halt ? ST_IDLE : ST_ADDR;
      end

      ST_ADDR: begin
        offset_next = {4'd0, part_lo_reg} + {part_hi_reg, 4'd0};
        state_next  = halt ? ST_IDLE : ST_SEND;
      end

      // Address and data are raised together once the wait list has room.
      // A raised valid stays until its transfer, even under a stop.
      default: begin
        if (!aw_valid_reg && !w_valid_reg) begin
          if (halt) begin
            state_next = ST_IDLE;
          end else if (room) begin
            addr_next     = col_addr_reg + {{(ADDR_W - PROD_W) {1'b0}}, offset_reg};
            aw_valid_next = 1'b1;
            w_valid_next  = 1'b1;
          end
        end else begin
          if (aw_fire) begin
            aw_valid_next = 1'b0;
          end
          if (w_fire) begin
            w_valid_next = 1'b0;
          end
          if ((aw_fire || !aw_valid_reg) && (w_fire || !w_valid_reg)) begin
            state_next = ST_IDLE;
          end
        end
      end
    endcase

    // Wait list
    if (aw_fire) begin
      wait_tail_next = wait_tail_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
    end
    if (b_fire) begin
      wait_head_next = wait_head_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(*) begin
    wait_count_next = wait_count_reg + {{(CNT_W - 1) {1'b0}}, aw_fire} -
                      {{(CNT_W - 1) {1'b0}}, b_fire};
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      state_reg      <= ST_IDLE;
      aw_valid_reg   <= 1'b0;
      w_valid_reg    <= 1'b0;
      wait_head_reg  <= {PTR_W{1'b0}};
      wait_tail_reg  <= {PTR_W{1'b0}};
      wait_count_reg <= {CNT_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      aw_valid_reg   <= aw_valid_next;
      w_valid_reg    <= w_valid_next;
      wait_head_reg  <= wait_head_next;
      wait_tail_reg  <= wait_tail_next;
      wait_count_reg <= wait_count_next;
    end
  end

  // Payload, qualified by the state, the valids and the wait count
  always @(posedge clk) begin
    unit_row_reg <= unit_row_next;
    col_reg      <= col_next;
    strb_reg     <= strb_next;
    data_reg     <= data_next;
    pitch3_reg   <= {2'd0, prm_pitch} + {1'b0, prm_pitch, 1'b0};
    part_lo_reg  <= part_lo_next;
    part_hi_reg  <= part_hi_next;
    col_addr_reg <= col_addr_next;
    offset_reg   <= offset_next;
    addr_reg     <= addr_next;
    if (aw_fire) begin
      wait_addr_reg[wait_tail_reg] <= addr_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign aw_addr     = addr_reg;
  assign aw_valid    = aw_valid_reg && rst_n;
  assign w_data      = data_reg;
  assign w_strb      = strb_reg;
  assign w_valid     = w_valid_reg && rst_n;
  assign b_ready     = rst_n;

  assign bad_valid   = b_fire && (b_resp != `KME_RESP_OKAY);
  assign bad_addr    = wait_addr_reg[wait_head_reg];
  assign bad_resp    = b_resp;

  assign outstanding = wait_count_reg;
  assign busy        = state_reg != ST_IDLE;

endmodule
