// =============================================================================
// kme_la_regs_param.v : lookahead parameter registers and job word
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_regs_param (
    input wire clk,
    input wire rst_n,

    // Register write, address bits 1:0 cleared
    input wire                        wr_go,
    input wire [`KME_AXIL_ADDR_W-1:0] wr_reg_addr,
    input wire [`KME_AXIL_DATA_W-1:0] wr_data,
    input wire [                 3:0] wr_strb,

    // Register read, zero outside the parameter registers
    input  wire [`KME_AXIL_ADDR_W-1:0] rd_reg_addr,
    output reg  [`KME_AXIL_DATA_W-1:0] rd_value,

    // Submit check and job word of the registers as they stand
    output wire                   cfg_ok,
    output wire [`KME_LJOB_W-1:0] job_data
);

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam [`KME_RX_W-1:0] RX_RESET = 7'd64;
  localparam [`KME_RY_W-1:0] RY_RESET = 6'd32;
  localparam [`KME_CAP_W-1:0] CAP_RESET = 6'd16;
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_RESET = 6'd32;

  localparam [`KME_AXIL_ADDR_W-1:0] COST_BASE = `KME_REG_COST_BASE;
  localparam [`KME_AXIL_ADDR_W-1:0] COST_LAST = `KME_REG_COST_LAST;
  localparam COST_WORDS = `KME_TABLE_BITS / `KME_AXIL_DATA_W;

  // Byte lanes of a write merged into the old value
  function [`KME_AXIL_DATA_W-1:0] merge;
    input [`KME_AXIL_DATA_W-1:0] old_value;
    input [`KME_AXIL_DATA_W-1:0] data;
    input [3:0] strobe;
    integer lane;
    begin
      merge = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (strobe[lane]) begin
          merge[8*lane+:8] = data[8*lane+:8];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Parameter registers
  // ---------------------------------------------------------------------------
  reg  [ `KME_AXI_ADDR_W-1:0] cur_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] cur_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] ref0_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] ref0_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] ref1_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] ref1_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] out_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] out_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] map_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] map_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] sum_addr_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] sum_addr_next;
  reg  [ `KME_LA_PITCH_W-1:0] pic_pitch_reg;
  reg  [ `KME_LA_PITCH_W-1:0] pic_pitch_next;
  reg  [ `KME_LA_PITCH_W-1:0] ref_pitch_reg;
  reg  [ `KME_LA_PITCH_W-1:0] ref_pitch_next;
  reg  [ `KME_LA_PITCH_W-1:0] out_pitch_reg;
  reg  [ `KME_LA_PITCH_W-1:0] out_pitch_next;
  reg  [ `KME_LA_PITCH_W-1:0] map_pitch_reg;
  reg  [ `KME_LA_PITCH_W-1:0] map_pitch_next;
  reg  [    `KME_WIDTH_W-1:0] width_reg;
  reg  [    `KME_WIDTH_W-1:0] width_next;
  reg  [   `KME_HEIGHT_W-1:0] height_reg;
  reg  [   `KME_HEIGHT_W-1:0] height_next;
  reg                         ten_bit_reg;
  reg                         ten_bit_next;
  reg                         spatial_reg;
  reg                         spatial_next;
  reg  [  `KME_LA_REFS_W-1:0] refs_reg;
  reg  [  `KME_LA_REFS_W-1:0] refs_next;
  reg  [       `KME_RX_W-1:0] range_x_reg;
  reg  [       `KME_RX_W-1:0] range_x_next;
  reg  [       `KME_RY_W-1:0] range_y_reg;
  reg  [       `KME_RY_W-1:0] range_y_next;
  reg  [      `KME_CAP_W-1:0] cap_reg;
  reg  [      `KME_CAP_W-1:0] cap_next;
  reg  [ `KME_LA_EARLY_W-1:0] early_reg;
  reg  [ `KME_LA_EARLY_W-1:0] early_next;
  reg  [                15:0] tag_reg;
  reg  [                15:0] tag_next;
  reg  [`KME_AXI_LIMIT_W-1:0] rd_limit_reg;
  reg  [`KME_AXI_LIMIT_W-1:0] rd_limit_next;
  reg  [`KME_AXI_LIMIT_W-1:0] wr_limit_reg;
  reg  [`KME_AXI_LIMIT_W-1:0] wr_limit_next;
  reg  [ `KME_TABLE_BITS-1:0] cost_reg;
  reg  [ `KME_TABLE_BITS-1:0] cost_next;

  // Current values as read, unused bits zero
  wire [`KME_AXIL_DATA_W-1:0] cur_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] cur_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] ref0_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] ref0_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] ref1_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] ref1_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] out_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] out_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] map_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] map_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] sum_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] sum_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] pic_pitch_view;
  wire [`KME_AXIL_DATA_W-1:0] ref_pitch_view;
  wire [`KME_AXIL_DATA_W-1:0] out_pitch_view;
  wire [`KME_AXIL_DATA_W-1:0] map_pitch_view;
  wire [`KME_AXIL_DATA_W-1:0] size_view;
  wire [`KME_AXIL_DATA_W-1:0] mode_view;
  wire [`KME_AXIL_DATA_W-1:0] range_view;
  wire [`KME_AXIL_DATA_W-1:0] search_view;
  wire [`KME_AXIL_DATA_W-1:0] early_view;
  wire [`KME_AXIL_DATA_W-1:0] tag_view;
  wire [`KME_AXIL_DATA_W-1:0] axi_cfg_view;

  assign cur_lo_view    = cur_base_reg[31:0];
  assign cur_hi_view    = {24'd0, cur_base_reg[39:32]};
  assign ref0_lo_view   = ref0_base_reg[31:0];
  assign ref0_hi_view   = {24'd0, ref0_base_reg[39:32]};
  assign ref1_lo_view   = ref1_base_reg[31:0];
  assign ref1_hi_view   = {24'd0, ref1_base_reg[39:32]};
  assign out_lo_view    = out_base_reg[31:0];
  assign out_hi_view    = {24'd0, out_base_reg[39:32]};
  assign map_lo_view    = map_base_reg[31:0];
  assign map_hi_view    = {24'd0, map_base_reg[39:32]};
  assign sum_lo_view    = sum_addr_reg[31:0];
  assign sum_hi_view    = {24'd0, sum_addr_reg[39:32]};
  assign pic_pitch_view = {16'd0, pic_pitch_reg};
  assign ref_pitch_view = {16'd0, ref_pitch_reg};
  assign out_pitch_view = {16'd0, out_pitch_reg};
  assign map_pitch_view = {16'd0, map_pitch_reg};
  assign size_view      = {4'd0, height_reg, 3'd0, width_reg};
  assign mode_view      = {22'd0, refs_reg, 3'd0, spatial_reg, ten_bit_reg, 3'd0};
  assign range_view     = {18'd0, range_y_reg, 1'b0, range_x_reg};
  assign search_view    = {26'd0, cap_reg};
  assign early_view     = {9'd0, early_reg};
  assign tag_view       = {16'd0, tag_reg};
  assign axi_cfg_view   = {18'd0, wr_limit_reg, 2'd0, rd_limit_reg};

  // verilator lint_off UNUSEDSIGNAL
  reg     [`KME_AXIL_DATA_W-1:0] merged;
  // verilator lint_on UNUSEDSIGNAL
  integer                        word;

  always @(*) begin
    cur_base_next  = cur_base_reg;
    ref0_base_next = ref0_base_reg;
    ref1_base_next = ref1_base_reg;
    out_base_next  = out_base_reg;
    map_base_next  = map_base_reg;
    sum_addr_next  = sum_addr_reg;
    pic_pitch_next = pic_pitch_reg;
    ref_pitch_next = ref_pitch_reg;
    out_pitch_next = out_pitch_reg;
    map_pitch_next = map_pitch_reg;
    width_next     = width_reg;
    height_next    = height_reg;
    ten_bit_next   = ten_bit_reg;
    spatial_next   = spatial_reg;
    refs_next      = refs_reg;
    range_x_next   = range_x_reg;
    range_y_next   = range_y_reg;
    cap_next       = cap_reg;
    early_next     = early_reg;
    tag_next       = tag_reg;
    rd_limit_next  = rd_limit_reg;
    wr_limit_next  = wr_limit_reg;
    cost_next      = cost_reg;
    merged         = {`KME_AXIL_DATA_W{1'b0}};

    if (wr_go) begin
      case (wr_reg_addr)
        // Bases
        `KME_REG_CUR_BASE_LO: begin
          merged              = merge(cur_lo_view, wr_data, wr_strb);
          cur_base_next[31:0] = merged;
        end
        `KME_REG_CUR_BASE_HI: begin
          merged               = merge(cur_hi_view, wr_data, wr_strb);
          cur_base_next[39:32] = merged[7:0];
        end
        `KME_REG_REF0_BASE_LO: begin
          merged               = merge(ref0_lo_view, wr_data, wr_strb);
          ref0_base_next[31:0] = merged;
        end
        `KME_REG_REF0_BASE_HI: begin
          merged                = merge(ref0_hi_view, wr_data, wr_strb);
          ref0_base_next[39:32] = merged[7:0];
        end
        `KME_REG_REF1_BASE_LO: begin
          merged               = merge(ref1_lo_view, wr_data, wr_strb);
          ref1_base_next[31:0] = merged;
        end
        `KME_REG_REF1_BASE_HI: begin
          merged                = merge(ref1_hi_view, wr_data, wr_strb);
          ref1_base_next[39:32] = merged[7:0];
        end
        `KME_LA_REG_OUT_BASE_LO: begin
          merged              = merge(out_lo_view, wr_data, wr_strb);
          out_base_next[31:0] = merged;
        end
        `KME_LA_REG_OUT_BASE_HI: begin
          merged               = merge(out_hi_view, wr_data, wr_strb);
          out_base_next[39:32] = merged[7:0];
        end
        `KME_LA_REG_MAP_BASE_LO: begin
          merged              = merge(map_lo_view, wr_data, wr_strb);
          map_base_next[31:0] = merged;
        end
        `KME_LA_REG_MAP_BASE_HI: begin
          merged               = merge(map_hi_view, wr_data, wr_strb);
          map_base_next[39:32] = merged[7:0];
        end
        `KME_LA_REG_SUM_ADDR_LO: begin
          merged              = merge(sum_lo_view, wr_data, wr_strb);
          sum_addr_next[31:0] = merged;
        end
        `KME_LA_REG_SUM_ADDR_HI: begin
          merged               = merge(sum_hi_view, wr_data, wr_strb);
          sum_addr_next[39:32] = merged[7:0];
        end

        // Pitches
        `KME_REG_PIC_PITCH: begin
          merged         = merge(pic_pitch_view, wr_data, wr_strb);
          pic_pitch_next = merged[15:0];
        end
        `KME_LA_REG_REF_PITCH: begin
          merged         = merge(ref_pitch_view, wr_data, wr_strb);
          ref_pitch_next = merged[15:0];
        end
        `KME_LA_REG_OUT_PITCH: begin
          merged         = merge(out_pitch_view, wr_data, wr_strb);
          out_pitch_next = merged[15:0];
        end
        `KME_LA_REG_MAP_PITCH: begin
          merged         = merge(map_pitch_view, wr_data, wr_strb);
          map_pitch_next = merged[15:0];
        end

        // Picture and search
        `KME_REG_PIC_SIZE: begin
          merged      = merge(size_view, wr_data, wr_strb);
          width_next  = merged[`KME_PS_WIDTH];
          height_next = merged[`KME_PS_HEIGHT];
        end
        `KME_REG_MODE: begin
          merged       = merge(mode_view, wr_data, wr_strb);
          ten_bit_next = merged[`KME_MODE_TEN_BIT];
          spatial_next = merged[`KME_MODE_SPATIAL];
          refs_next    = merged[`KME_LA_MODE_REFS];
        end
        `KME_REG_RANGE: begin
          merged       = merge(range_view, wr_data, wr_strb);
          range_x_next = merged[`KME_RANGE_RX];
          range_y_next = merged[`KME_RANGE_RY];
        end
        `KME_REG_SEARCH: begin
          merged   = merge(search_view, wr_data, wr_strb);
          cap_next = merged[`KME_SEARCH_CAP];
        end
        `KME_REG_EARLY: begin
          merged     = merge(early_view, wr_data, wr_strb);
          early_next = merged[`KME_LA_EARLY_W-1:0];
        end
        `KME_REG_TAG: begin
          merged   = merge(tag_view, wr_data, wr_strb);
          tag_next = merged[15:0];
        end
        `KME_REG_AXI_CFG: begin
          merged        = merge(axi_cfg_view, wr_data, wr_strb);
          rd_limit_next = merged[`KME_LA_AXI_CFG_RD_LIMIT];
          wr_limit_next = merged[`KME_LA_AXI_CFG_WR_LIMIT];
        end
        default: begin
          if ((wr_reg_addr >= COST_BASE) & (wr_reg_addr <= COST_LAST)) begin
            for (word = 0; word < COST_WORDS; word = word + 1) begin
              if (wr_reg_addr[6:2] == word[4:0]) begin
                cost_next[32*word+:32] = merge(cost_reg[32*word+:32], wr_data, wr_strb);
              end
            end
          end
        end
      endcase
    end
  end


  // ---------------------------------------------------------------------------
  // Submit check
  // ---------------------------------------------------------------------------
  wire [ `KME_WIDTH_W-1:0] low_width;
  wire [`KME_HEIGHT_W-1:0] low_height;

  kme_la_regs_check u_check (
      .width         (width_reg),
      .height        (height_reg),
      .ten_bit       (ten_bit_reg),
      .refs          (refs_reg),
      .range_x       (range_x_reg),
      .range_y       (range_y_reg),
      .cap           (cap_reg),
      .rd_limit      (rd_limit_reg),
      .wr_limit      (wr_limit_reg),
      .cur_base_lsbs (cur_base_reg[6:0]),
      .ref0_base_lsbs(ref0_base_reg[6:0]),
      .ref1_base_lsbs(ref1_base_reg[6:0]),
      .out_base_lsbs (out_base_reg[6:0]),
      .map_base_lsbs (map_base_reg[6:0]),
      .sum_addr_lsbs (sum_addr_reg[4:0]),
      .pic_pitch     (pic_pitch_reg),
      .ref_pitch     (ref_pitch_reg),
      .out_pitch     (out_pitch_reg),
      .map_pitch     (map_pitch_reg),
      .cfg_ok        (cfg_ok),
      .low_width     (low_width),
      .low_height    (low_height)
  );

  // ---------------------------------------------------------------------------
  // Job word
  // ---------------------------------------------------------------------------
  assign job_data[`KME_LJ_CUR_BASE]   = cur_base_reg;
  assign job_data[`KME_LJ_REF0_BASE]  = ref0_base_reg;
  assign job_data[`KME_LJ_REF1_BASE]  = ref1_base_reg;
  assign job_data[`KME_LJ_OUT_BASE]   = out_base_reg;
  assign job_data[`KME_LJ_MAP_BASE]   = map_base_reg;
  assign job_data[`KME_LJ_SUM_ADDR]   = sum_addr_reg;
  assign job_data[`KME_LJ_PIC_PITCH]  = pic_pitch_reg;
  assign job_data[`KME_LJ_REF_PITCH]  = ref_pitch_reg;
  assign job_data[`KME_LJ_OUT_PITCH]  = out_pitch_reg;
  assign job_data[`KME_LJ_MAP_PITCH]  = map_pitch_reg;
  assign job_data[`KME_LJ_WIDTH]      = width_reg;
  assign job_data[`KME_LJ_HEIGHT]     = height_reg;
  assign job_data[`KME_LJ_LOW_WIDTH]  = low_width;
  assign job_data[`KME_LJ_LOW_HEIGHT] = low_height;
  assign job_data[`KME_LJ_TEN_BIT]    = ten_bit_reg;
  assign job_data[`KME_LJ_SPATIAL]    = spatial_reg;
  assign job_data[`KME_LJ_REFS]       = refs_reg;
  assign job_data[`KME_LJ_RX]         = range_x_reg;
  assign job_data[`KME_LJ_RY]         = range_y_reg;
  assign job_data[`KME_LJ_CAP]        = cap_reg;
  assign job_data[`KME_LJ_EARLY]      = early_reg;
  assign job_data[`KME_LJ_JOB_TAG]    = tag_reg;
  assign job_data[`KME_LJ_RD_LIMIT]   = rd_limit_reg;
  assign job_data[`KME_LJ_WR_LIMIT]   = wr_limit_reg;
  assign job_data[`KME_LJ_COST]       = cost_reg;

  // ---------------------------------------------------------------------------
  // Read values
  // ---------------------------------------------------------------------------
  always @(*) begin
    rd_value = {`KME_AXIL_DATA_W{1'b0}};
    case (rd_reg_addr)
      `KME_REG_CUR_BASE_LO:    rd_value = cur_lo_view;
      `KME_REG_CUR_BASE_HI:    rd_value = cur_hi_view;
      `KME_REG_REF0_BASE_LO:   rd_value = ref0_lo_view;
      `KME_REG_REF0_BASE_HI:   rd_value = ref0_hi_view;
      `KME_REG_REF1_BASE_LO:   rd_value = ref1_lo_view;
      `KME_REG_REF1_BASE_HI:   rd_value = ref1_hi_view;
      `KME_REG_PIC_PITCH:      rd_value = pic_pitch_view;
      `KME_REG_PIC_SIZE:       rd_value = size_view;
      `KME_REG_MODE:           rd_value = mode_view;
      `KME_REG_RANGE:          rd_value = range_view;
      `KME_REG_SEARCH:         rd_value = search_view;
      `KME_REG_EARLY:          rd_value = early_view;
      `KME_REG_TAG:            rd_value = tag_view;
      `KME_REG_AXI_CFG:        rd_value = axi_cfg_view;
      `KME_LA_REG_REF_PITCH:   rd_value = ref_pitch_view;
      `KME_LA_REG_OUT_BASE_LO: rd_value = out_lo_view;
      `KME_LA_REG_OUT_BASE_HI: rd_value = out_hi_view;
      `KME_LA_REG_MAP_BASE_LO: rd_value = map_lo_view;
      `KME_LA_REG_MAP_BASE_HI: rd_value = map_hi_view;
      `KME_LA_REG_SUM_ADDR_LO: rd_value = sum_lo_view;
      `KME_LA_REG_SUM_ADDR_HI: rd_value = sum_hi_view;
      `KME_LA_REG_OUT_PITCH:   rd_value = out_pitch_view;
      `KME_LA_REG_MAP_PITCH:   rd_value = map_pitch_view;
      default: begin
        if ((rd_reg_addr >= COST_BASE) & (rd_reg_addr <= COST_LAST)) begin
          rd_value = cost_reg[{rd_reg_addr[6:2], 5'd0}+:32];
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_base_reg  <= {`KME_AXI_ADDR_W{1'b0}};
      ref0_base_reg <= {`KME_AXI_ADDR_W{1'b0}};
      ref1_base_reg <= {`KME_AXI_ADDR_W{1'b0}};
      out_base_reg  <= {`KME_AXI_ADDR_W{1'b0}};
      map_base_reg  <= {`KME_AXI_ADDR_W{1'b0}};
      sum_addr_reg  <= {`KME_AXI_ADDR_W{1'b0}};
      pic_pitch_reg <= {`KME_LA_PITCH_W{1'b0}};
      ref_pitch_reg <= {`KME_LA_PITCH_W{1'b0}};
      out_pitch_reg <= {`KME_LA_PITCH_W{1'b0}};
      map_pitch_reg <= {`KME_LA_PITCH_W{1'b0}};
      width_reg     <= {`KME_WIDTH_W{1'b0}};
      height_reg    <= {`KME_HEIGHT_W{1'b0}};
      ten_bit_reg   <= 1'b0;
      spatial_reg   <= 1'b0;
      refs_reg      <= {`KME_LA_REFS_W{1'b0}};
      range_x_reg   <= RX_RESET;
      range_y_reg   <= RY_RESET;
      cap_reg       <= CAP_RESET;
      early_reg     <= {`KME_LA_EARLY_W{1'b0}};
      tag_reg       <= 16'd0;
      rd_limit_reg  <= LIMIT_RESET;
      wr_limit_reg  <= LIMIT_RESET;
      cost_reg      <= {`KME_TABLE_BITS{1'b0}};
    end else begin
      cur_base_reg  <= cur_base_next;
      ref0_base_reg <= ref0_base_next;
      ref1_base_reg <= ref1_base_next;
      out_base_reg  <= out_base_next;
      map_base_reg  <= map_base_next;
      sum_addr_reg  <= sum_addr_next;
      pic_pitch_reg <= pic_pitch_next;
      ref_pitch_reg <= ref_pitch_next;
      out_pitch_reg <= out_pitch_next;
      map_pitch_reg <= map_pitch_next;
      width_reg     <= width_next;
      height_reg    <= height_next;
      ten_bit_reg   <= ten_bit_next;
      spatial_reg   <= spatial_next;
      refs_reg      <= refs_next;
      range_x_reg   <= range_x_next;
      range_y_reg   <= range_y_next;
      cap_reg       <= cap_next;
      early_reg     <= early_next;
      tag_reg       <= tag_next;
      rd_limit_reg  <= rd_limit_next;
      wr_limit_reg  <= wr_limit_next;
      cost_reg      <= cost_next;
    end
  end

endmodule
