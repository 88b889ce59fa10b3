// =============================================================================
// kme_regs.v : AXI4-Lite register block and submit check
// =============================================================================
`include "kme_defs.vh"

module kme_regs (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
                       input  wire                        s_axil_awvalid,
                       output wire                        s_axil_awready,
                       input  wire [`KME_AXIL_ADDR_W-1:0] s_axil_awaddr,
    // Protection bits are not decoded
    // verilator lint_off UNUSEDSIGNAL
    (* maybe_unused *) input  wire [                 2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
                       input  wire                        s_axil_wvalid,
                       output wire                        s_axil_wready,
                       input  wire [`KME_AXIL_DATA_W-1:0] s_axil_wdata,
                       input  wire [                 3:0] s_axil_wstrb,
                       output wire                        s_axil_bvalid,
                       input  wire                        s_axil_bready,
                       output wire [                 1:0] s_axil_bresp,
                       input  wire                        s_axil_arvalid,
                       output wire                        s_axil_arready,
    // verilator lint_off UNUSEDSIGNAL
                       input  wire [`KME_AXIL_ADDR_W-1:0] s_axil_araddr,
    (* maybe_unused *) input  wire [                 2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
                       output wire                        s_axil_rvalid,
                       input  wire                        s_axil_rready,
                       output wire [`KME_AXIL_DATA_W-1:0] s_axil_rdata,
                       output wire [                 1:0] s_axil_rresp,

    // Job queue
    output wire                  job_push,
    output wire [`KME_JOB_W-1:0] job_push_data,
    input  wire [           1:0] queue_level,
    output wire                  abort_req,

    // Status from job control
    input wire                       sts_busy,
    input wire                       sts_draining,
    input wire                       ev_done,
    input wire                       ev_error,
    input wire                       ev_aborted,
    input wire                       ev_err_capture,
    input wire [`KME_AXI_ADDR_W-1:0] ev_err_addr,
    input wire [     `KME_SRC_W-1:0] ev_err_src,
    input wire [                1:0] ev_err_resp,
    input wire [               15:0] ev_err_tag,
    input wire                       ev_job_end,
    input wire [               15:0] ev_job_tag,
    input wire [  `KME_STATUS_W-1:0] ev_job_status,

    output wire irq
);

  // ---------------------------------------------------------------------------
  // Limits and reset values
  // ---------------------------------------------------------------------------
  localparam [`KME_WIDTH_W-1:0] WIDTH_MIN = 13'd64;
  localparam [`KME_WIDTH_W-1:0] WIDTH_MAX = 13'd4096;
  localparam [`KME_HEIGHT_W-1:0] HEIGHT_MIN = 12'd64;
  localparam [`KME_HEIGHT_W-1:0] HEIGHT_MAX = 12'd2304;
  localparam [`KME_RX_W-1:0] RX_MIN = 7'd8;
  localparam [`KME_RX_W-1:0] RX_MAX = 7'd64;
  localparam [`KME_RY_W-1:0] RY_MIN = 6'd8;
  localparam [`KME_RY_W-1:0] RY_MAX = 6'd32;
  localparam [`KME_CAP_W-1:0] CAP_MIN = 6'd1;
  localparam [`KME_CAP_W-1:0] CAP_MAX = 6'd32;
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_MIN = 6'd1;
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_MAX = 6'd32;
  localparam [1:0] LEVEL_FULL = 2'd2;

  localparam [6:0] MODE_RESET = 7'h01;
  localparam [`KME_RX_W-1:0] RX_RESET = 7'd64;
  localparam [`KME_RY_W-1:0] RY_RESET = 6'd32;
  localparam [`KME_CAP_W-1:0] CAP_RESET = 6'd16;
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_RESET = 6'd32;

  localparam [`KME_AXIL_ADDR_W-1:0] COST_BASE = `KME_REG_COST_BASE;
  localparam [`KME_AXIL_ADDR_W-1:0] COST_LAST = `KME_REG_COST_LAST;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  reg  [      `KME_IRQ_W-1:0] irq_status_reg;
  reg  [      `KME_IRQ_W-1:0] irq_status_next;
  reg  [      `KME_IRQ_W-1:0] irq_enable_reg;
  reg  [      `KME_IRQ_W-1:0] irq_enable_next;
  reg                         irq_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] err_addr_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] err_addr_next;
  reg  [      `KME_SRC_W-1:0] err_src_reg;
  reg  [      `KME_SRC_W-1:0] err_src_next;
  reg  [                 1:0] err_resp_reg;
  reg  [                 1:0] err_resp_next;
  reg  [                15:0] err_tag_reg;
  reg  [                15:0] err_tag_next;
  reg  [                15:0] last_tag_reg;
  reg  [                15:0] last_tag_next;
  reg  [   `KME_STATUS_W-1:0] last_status_reg;
  reg  [   `KME_STATUS_W-1:0] last_status_next;
  reg                         last_valid_reg;
  reg                         last_valid_next;

  reg  [ `KME_AXI_ADDR_W-1:0] cur_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] cur_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] ref0_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] ref0_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] ref1_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] ref1_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] frd_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] frd_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] fwr_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] fwr_base_next;
  reg  [                15:0] pitch_reg;
  reg  [                15:0] pitch_next;
  reg  [                15:0] field_pitch_reg;
  reg  [                15:0] field_pitch_next;
  reg  [    `KME_WIDTH_W-1:0] width_reg;
  reg  [    `KME_WIDTH_W-1:0] width_next;
  reg  [   `KME_HEIGHT_W-1:0] height_reg;
  reg  [   `KME_HEIGHT_W-1:0] height_next;
  reg  [                 6:0] mode_reg;
  reg  [                 6:0] mode_next;
  reg  [       `KME_RX_W-1:0] range_x_reg;
  reg  [       `KME_RX_W-1:0] range_x_next;
  reg  [       `KME_RY_W-1:0] range_y_reg;
  reg  [       `KME_RY_W-1:0] range_y_next;
  reg  [      `KME_CAP_W-1:0] cap_reg;
  reg  [      `KME_CAP_W-1:0] cap_next;
  reg  [     `KME_COST_W-1:0] early_reg;
  reg  [     `KME_COST_W-1:0] early_next;
  reg  [                15:0] tag_reg;
  reg  [                15:0] tag_next;
  reg  [`KME_AXI_LIMIT_W-1:0] rd_limit_reg;
  reg  [`KME_AXI_LIMIT_W-1:0] rd_limit_next;
  reg  [ `KME_TABLE_BITS-1:0] cost_reg;
  reg  [ `KME_TABLE_BITS-1:0] cost_next;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  reg                         aw_held_reg;
  reg                         aw_held_next;
  reg  [`KME_AXIL_ADDR_W-1:0] aw_addr_reg;
  reg  [`KME_AXIL_ADDR_W-1:0] aw_addr_next;
  reg                         w_held_reg;
  reg                         w_held_next;
  reg  [`KME_AXIL_DATA_W-1:0] w_data_reg;
  reg  [`KME_AXIL_DATA_W-1:0] w_data_next;
  reg  [                 3:0] w_strb_reg;
  reg  [                 3:0] w_strb_next;
  reg                         b_valid_reg;
  reg                         b_valid_next;

  wire                        aw_ready;
  wire                        w_ready;
  wire                        aw_fire;
  wire                        w_fire;
  wire                        wr_go;
  // Byte offset bits of the address are not decoded
  // verilator lint_off UNUSEDSIGNAL
  wire [`KME_AXIL_ADDR_W-1:0] wr_addr;
  // verilator lint_on UNUSEDSIGNAL
  wire [`KME_AXIL_DATA_W-1:0] wr_data;
  wire [                 3:0] wr_strb;
  wire [`KME_AXIL_ADDR_W-1:0] wr_reg_addr;
  wire [`KME_AXIL_DATA_W-1:0] wr_mask;
  wire                        wr_cost;
  wire [                 4:0] wr_cost_index;

  // Only one write is in flight, so both channels stall while B is pending.
  assign aw_ready = rst_n & ~aw_held_reg & ~b_valid_reg;
  assign w_ready  = rst_n & ~w_held_reg & ~b_valid_reg;
  assign aw_fire  = s_axil_awvalid & aw_ready;
  assign w_fire   = s_axil_wvalid & w_ready;
  assign wr_go    = (aw_fire | aw_held_reg) & (w_fire | w_held_reg);

  assign wr_addr = aw_held_reg ? aw_addr_reg : s_axil_awaddr;
  assign wr_data = w_held_reg ? w_data_reg : s_axil_wdata;
  assign wr_strb = w_held_reg ? w_strb_reg : s_axil_wstrb;

  assign wr_reg_addr = {wr_addr[`KME_AXIL_ADDR_W-1:2], 2'b00};
  assign wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign wr_cost = (wr_reg_addr >= COST_BASE) & (wr_reg_addr <= COST_LAST);
  assign wr_cost_index = wr_addr[6:2];

  always @(*) begin
    aw_held_next = aw_held_reg;
    aw_addr_next = aw_addr_reg;
    w_held_next  = w_held_reg;
    w_data_next  = w_data_reg;
    w_strb_next  = w_strb_reg;
    b_valid_next = b_valid_reg;

    if (b_valid_reg & s_axil_bready) begin
      b_valid_next = 1'b0;
    end

    if (wr_go) begin
      aw_held_next = 1'b0;
      w_held_next  = 1'b0;
      b_valid_next = 1'b1;
    end else begin
      if (aw_fire) begin
        aw_held_next = 1'b1;
        aw_addr_next = s_axil_awaddr;
      end
      if (w_fire) begin
        w_held_next = 1'b1;
        w_data_next = s_axil_wdata;
        w_strb_next = s_axil_wstrb;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control writes
  // ---------------------------------------------------------------------------
  wire ctrl_write;
  wire submit;
  wire abort;
  wire irq_clear_write;

  assign ctrl_write      = wr_go & (wr_reg_addr == `KME_REG_CTRL) & wr_strb[0];
  assign submit          = ctrl_write & wr_data[`KME_CTRL_SUBMIT];
  assign abort           = ctrl_write & wr_data[`KME_CTRL_ABORT];
  assign irq_clear_write = wr_go & (wr_reg_addr == `KME_REG_IRQ_STATUS) & wr_strb[0];

  // ---------------------------------------------------------------------------
  // Submit check
  // ---------------------------------------------------------------------------
  wire        ten_bit;
  wire        two_ref;
  wire        coloc;
  wire        field_wr;
  wire [13:0] width_bytes;
  wire [13:0] field_units_sum;
  wire [13:0] field_units_half;
  wire [15:0] field_pitch_min;
  wire        size_ok;
  wire        range_ok;
  wire        align_ok;
  wire        pitch_ok;
  wire        field_ok;
  wire        cfg_ok;
  wire        queue_full;

  assign ten_bit = mode_reg[`KME_MODE_TEN_BIT];
  assign two_ref = mode_reg[`KME_MODE_TWO_REF];
  assign coloc = mode_reg[`KME_MODE_COLOC];
  assign field_wr = mode_reg[`KME_MODE_FIELD_WR];

  assign width_bytes = ten_bit ? {width_reg, 1'b0} : {1'b0, width_reg};
  assign field_units_sum = {1'b0, width_reg} + 14'd15;
  assign field_units_half = field_units_sum >> 1;
  assign field_pitch_min = {2'd0, field_units_half & 14'h3FF8};

  assign size_ok = (width_reg >= WIDTH_MIN) & (width_reg <= WIDTH_MAX) &
      (width_reg[2:0] == 3'd0) & (height_reg >= HEIGHT_MIN) & (height_reg <= HEIGHT_MAX);

  assign range_ok = (range_x_reg >= RX_MIN) & (range_x_reg <= RX_MAX) &
      (range_y_reg >= RY_MIN) & (range_y_reg <= RY_MAX) & (cap_reg >= CAP_MIN) &
      (cap_reg <= CAP_MAX) & (rd_limit_reg >= LIMIT_MIN) & (rd_limit_reg <= LIMIT_MAX);

  assign align_ok = (cur_base_reg[6:0] == 7'd0) & (ref0_base_reg[6:0] == 7'd0) &
      (~two_ref | (ref1_base_reg[6:0] == 7'd0)) & (pitch_reg[6:0] == 7'd0);

  assign pitch_ok = pitch_reg >= {2'd0, width_bytes};

  assign field_ok = ~(coloc | field_wr) | (
      (~coloc | (frd_base_reg[4:0] == 5'd0)) & (~field_wr | (fwr_base_reg[4:0] == 5'd0)) &
      (field_pitch_reg[4:0] == 5'd0) & (field_pitch_reg >= field_pitch_min));

  assign cfg_ok = size_ok & range_ok & align_ok & pitch_ok & field_ok;
  assign queue_full = queue_level == LEVEL_FULL;

  // ---------------------------------------------------------------------------
  // Queue push and abort
  // ---------------------------------------------------------------------------
  // The push leaves one cycle after the submit is decided on the queue level
  // of the write cycle. The parameter registers cannot change in that cycle
  // because the next write waits for the B response.
  reg  push_reg;
  wire push_next;
  reg  abort_reg;
  wire abort_next;

  assign push_next                         = submit & cfg_ok & ~queue_full;
  assign abort_next                        = abort;

  assign job_push                          = push_reg;
  assign abort_req                         = abort_reg;

  assign job_push_data[`KME_J_CUR_BASE]    = cur_base_reg;
  assign job_push_data[`KME_J_REF0_BASE]   = ref0_base_reg;
  assign job_push_data[`KME_J_REF1_BASE]   = ref1_base_reg;
  assign job_push_data[`KME_J_FRD_BASE]    = frd_base_reg;
  assign job_push_data[`KME_J_FWR_BASE]    = fwr_base_reg;
  assign job_push_data[`KME_J_PITCH]       = pitch_reg;
  assign job_push_data[`KME_J_FIELD_PITCH] = field_pitch_reg;
  assign job_push_data[`KME_J_WIDTH]       = width_reg;
  assign job_push_data[`KME_J_HEIGHT]      = height_reg;
  assign job_push_data[`KME_J_BLOCK]       = mode_reg[`KME_MODE_BLOCK];
  assign job_push_data[`KME_J_TWO_REF]     = two_ref;
  assign job_push_data[`KME_J_TEN_BIT]     = ten_bit;
  assign job_push_data[`KME_J_SPATIAL]     = mode_reg[`KME_MODE_SPATIAL];
  assign job_push_data[`KME_J_COLOC]       = coloc;
  assign job_push_data[`KME_J_FIELD_WR]    = field_wr;
  assign job_push_data[`KME_J_RX]          = range_x_reg;
  assign job_push_data[`KME_J_RY]          = range_y_reg;
  assign job_push_data[`KME_J_CAP]         = cap_reg;
  assign job_push_data[`KME_J_EARLY]       = early_reg;
  assign job_push_data[`KME_J_TAG]         = tag_reg;
  assign job_push_data[`KME_J_RD_LIMIT]    = rd_limit_reg;
  assign job_push_data[`KME_J_COST]        = cost_reg;

  // ---------------------------------------------------------------------------
  // Register updates
  // ---------------------------------------------------------------------------
  wire    [`KME_IRQ_W-1:0] irq_set;
  wire    [`KME_IRQ_W-1:0] irq_clear;
  // verilator lint_off UNUSEDSIGNAL
  reg     [          31:0] merged;
  // verilator lint_on UNUSEDSIGNAL
  integer                  word;

  assign irq_set[`KME_IRQ_DONE] = ev_done;
  assign irq_set[`KME_IRQ_ERROR] = ev_error;
  assign irq_set[`KME_IRQ_ABORTED] = ev_aborted;
  assign irq_set[`KME_IRQ_CFG_ERR] = submit & ~cfg_ok;
  assign irq_set[`KME_IRQ_OVERFLOW] = submit & cfg_ok & queue_full;
  assign irq_clear = irq_clear_write ? wr_data[`KME_IRQ_W-1:0] : {`KME_IRQ_W{1'b0}};

  always @(*) begin
    irq_enable_next  = irq_enable_reg;
    cur_base_next    = cur_base_reg;
    ref0_base_next   = ref0_base_reg;
    ref1_base_next   = ref1_base_reg;
    frd_base_next    = frd_base_reg;
    fwr_base_next    = fwr_base_reg;
    pitch_next       = pitch_reg;
    field_pitch_next = field_pitch_reg;
    width_next       = width_reg;
    height_next      = height_reg;
    mode_next        = mode_reg;
    range_x_next     = range_x_reg;
    range_y_next     = range_y_reg;
    cap_next         = cap_reg;
    early_next       = early_reg;
    tag_next         = tag_reg;
    rd_limit_next    = rd_limit_reg;
    cost_next        = cost_reg;
    merged           = 32'd0;

    // Parameter writes
    if (wr_go) begin
      case (wr_reg_addr)
        `KME_REG_IRQ_ENABLE: begin
          merged          = ({27'd0, irq_enable_reg} & ~wr_mask) | (wr_data & wr_mask);
          irq_enable_next = merged[`KME_IRQ_W-1:0];
        end
        `KME_REG_CUR_BASE_LO: begin
          cur_base_next[31:0] = (cur_base_reg[31:0] & ~wr_mask) | (wr_data & wr_mask);
        end
        `KME_REG_CUR_BASE_HI: begin
          merged               = ({24'd0, cur_base_reg[39:32]} & ~wr_mask) | (wr_data & wr_mask);
          cur_base_next[39:32] = merged[7:0];
        end
        `KME_REG_REF0_BASE_LO: begin
          ref0_base_next[31:0] = (ref0_base_reg[31:0] & ~wr_mask) | (wr_data & wr_mask);
        end
        `KME_REG_REF0_BASE_HI: begin
          merged                = ({24'd0, ref0_base_reg[39:32]} & ~wr_mask) | (wr_data & wr_mask);
          ref0_base_next[39:32] = merged[7:0];
        end
        `KME_REG_REF1_BASE_LO: begin
          ref1_base_next[31:0] = (ref1_base_reg[31:0] & ~wr_mask) | (wr_data & wr_mask);
        end
        `KME_REG_REF1_BASE_HI: begin
          merged                = ({24'd0, ref1_base_reg[39:32]} & ~wr_mask) | (wr_data & wr_mask);
          ref1_base_next[39:32] = merged[7:0];
        end
        `KME_REG_FRD_BASE_LO: begin
          frd_base_next[31:0] = (frd_base_reg[31:0] & ~wr_mask) | (wr_data & wr_mask);
        end
        `KME_REG_FRD_BASE_HI: begin
          merged               = ({24'd0, frd_base_reg[39:32]} & ~wr_mask) | (wr_data & wr_mask);
          frd_base_next[39:32] = merged[7:0];
        end
        `KME_REG_FWR_BASE_LO: begin
          fwr_base_next[31:0] = (fwr_base_reg[31:0] & ~wr_mask) | (wr_data & wr_mask);
        end
        `KME_REG_FWR_BASE_HI: begin
          merged               = ({24'd0, fwr_base_reg[39:32]} & ~wr_mask) | (wr_data & wr_mask);
          fwr_base_next[39:32] = merged[7:0];
        end
        `KME_REG_PIC_PITCH: begin
          merged     = ({16'd0, pitch_reg} & ~wr_mask) | (wr_data & wr_mask);
          pitch_next = merged[15:0];
        end
        `KME_REG_FIELD_PITCH: begin
          merged           = ({16'd0, field_pitch_reg} & ~wr_mask) | (wr_data & wr_mask);
          field_pitch_next = merged[15:0];
        end
        `KME_REG_PIC_SIZE: begin
          merged = ({4'd0, height_reg, 3'd0, width_reg} & ~wr_mask) | (wr_data & wr_mask);
          width_next = merged[`KME_PS_WIDTH];
          height_next = merged[`KME_PS_HEIGHT];
        end
        `KME_REG_MODE: begin
          merged    = ({25'd0, mode_reg} & ~wr_mask) | (wr_data & wr_mask);
          mode_next = merged[6:0];
        end
        `KME_REG_RANGE: begin
          merged = ({18'd0, range_y_reg, 1'b0, range_x_reg} & ~wr_mask) | (wr_data & wr_mask);
          range_x_next = merged[`KME_RANGE_RX];
          range_y_next = merged[`KME_RANGE_RY];
        end
        `KME_REG_SEARCH: begin
          merged   = ({26'd0, cap_reg} & ~wr_mask) | (wr_data & wr_mask);
          cap_next = merged[`KME_SEARCH_CAP];
        end
        `KME_REG_EARLY: begin
          merged     = ({9'd0, early_reg} & ~wr_mask) | (wr_data & wr_mask);
          early_next = merged[`KME_COST_W-1:0];
        end
        `KME_REG_TAG: begin
          merged   = ({16'd0, tag_reg} & ~wr_mask) | (wr_data & wr_mask);
          tag_next = merged[15:0];
        end
        `KME_REG_AXI_CFG: begin
          merged        = ({26'd0, rd_limit_reg} & ~wr_mask) | (wr_data & wr_mask);
          rd_limit_next = merged[`KME_AXI_CFG_LIMIT];
        end
        default: begin
          if (wr_cost) begin
            for (word = 0; word < `KME_TABLE_BITS / 32; word = word + 1) begin
              if (wr_cost_index == word[4:0]) begin
                cost_next[32*word+:32] = (cost_reg[32*word+:32] & ~wr_mask) | (wr_data & wr_mask);
              end
            end
          end
        end
      endcase
    end
  end

  // Events and interrupt
  always @(*) begin
    irq_status_next  = (irq_status_reg & ~irq_clear) | irq_set;
    err_addr_next    = err_addr_reg;
    err_src_next     = err_src_reg;
    err_resp_next    = err_resp_reg;
    err_tag_next     = err_tag_reg;
    last_tag_next    = last_tag_reg;
    last_status_next = last_status_reg;
    last_valid_next  = last_valid_reg;

    if (ev_err_capture) begin
      err_addr_next = ev_err_addr;
      err_src_next  = ev_err_src;
      err_resp_next = ev_err_resp;
      err_tag_next  = ev_err_tag;
    end

    if (ev_job_end) begin
      last_tag_next    = ev_job_tag;
      last_status_next = ev_job_status;
      last_valid_next  = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  reg                         r_valid_reg;
  reg                         r_valid_next;
  reg  [`KME_AXIL_DATA_W-1:0] r_data_reg;
  reg  [`KME_AXIL_DATA_W-1:0] r_data_next;
  reg  [`KME_AXIL_DATA_W-1:0] rd_value;
  wire                        ar_ready;
  wire                        ar_fire;
  wire [`KME_AXIL_ADDR_W-1:0] rd_reg_addr;
  wire                        rd_cost;
  wire [                 4:0] rd_cost_index;

  assign ar_ready      = rst_n & ~r_valid_reg;
  assign ar_fire       = s_axil_arvalid & ar_ready;
  assign rd_reg_addr   = {s_axil_araddr[`KME_AXIL_ADDR_W-1:2], 2'b00};
  assign rd_cost       = (rd_reg_addr >= COST_BASE) & (rd_reg_addr <= COST_LAST);
  assign rd_cost_index = s_axil_araddr[6:2];

  // Register views
  always @(*) begin
    rd_value = 32'd0;
    case (rd_reg_addr)
      `KME_REG_ID:           rd_value = `KME_ID_VALUE;
      `KME_REG_VERSION:      rd_value = `KME_VERSION_VALUE;
      `KME_REG_STATUS: begin
        rd_value[`KME_STS_BUSY]     = sts_busy;
        rd_value[`KME_STS_QUEUE]    = queue_level;
        rd_value[`KME_STS_DRAINING] = sts_draining;
      end
      `KME_REG_IRQ_STATUS:   rd_value[`KME_IRQ_W-1:0] = irq_status_reg;
      `KME_REG_IRQ_ENABLE:   rd_value[`KME_IRQ_W-1:0] = irq_enable_reg;
      `KME_REG_ERR_ADDR_LO:  rd_value = err_addr_reg[31:0];
      `KME_REG_ERR_ADDR_HI:  rd_value[7:0] = err_addr_reg[39:32];
      `KME_REG_ERR_INFO: begin
        rd_value[`KME_EI_SRC]  = err_src_reg;
        rd_value[`KME_EI_RESP] = err_resp_reg;
        rd_value[`KME_EI_TAG]  = err_tag_reg;
      end
      `KME_REG_LAST_JOB: begin
        rd_value[`KME_LJ_TAG]    = last_tag_reg;
        rd_value[`KME_LJ_STATUS] = last_status_reg;
        rd_value[`KME_LJ_VALID]  = last_valid_reg;
      end
      `KME_REG_CUR_BASE_LO:  rd_value = cur_base_reg[31:0];
      `KME_REG_CUR_BASE_HI:  rd_value[7:0] = cur_base_reg[39:32];
      `KME_REG_REF0_BASE_LO: rd_value = ref0_base_reg[31:0];
      `KME_REG_REF0_BASE_HI: rd_value[7:0] = ref0_base_reg[39:32];
      `KME_REG_REF1_BASE_LO: rd_value = ref1_base_reg[31:0];
      `KME_REG_REF1_BASE_HI: rd_value[7:0] = ref1_base_reg[39:32];
      `KME_REG_FRD_BASE_LO:  rd_value = frd_base_reg[31:0];
      `KME_REG_FRD_BASE_HI:  rd_value[7:0] = frd_base_reg[39:32];
      `KME_REG_FWR_BASE_LO:  rd_value = fwr_base_reg[31:0];
      `KME_REG_FWR_BASE_HI:  rd_value[7:0] = fwr_base_reg[39:32];
      `KME_REG_PIC_PITCH:    rd_value[15:0] = pitch_reg;
      `KME_REG_FIELD_PITCH:  rd_value[15:0] = field_pitch_reg;
      `KME_REG_PIC_SIZE: begin
        rd_value[`KME_PS_WIDTH]  = width_reg;
        rd_value[`KME_PS_HEIGHT] = height_reg;
      end
      `KME_REG_MODE:         rd_value[6:0] = mode_reg;
      `KME_REG_RANGE: begin
        rd_value[`KME_RANGE_RX] = range_x_reg;
        rd_value[`KME_RANGE_RY] = range_y_reg;
      end
      `KME_REG_SEARCH:       rd_value[`KME_SEARCH_CAP] = cap_reg;
      `KME_REG_EARLY:        rd_value[`KME_COST_W-1:0] = early_reg;
      `KME_REG_TAG:          rd_value[15:0] = tag_reg;
      `KME_REG_AXI_CFG:      rd_value[`KME_AXI_CFG_LIMIT] = rd_limit_reg;
      default: begin
        if (rd_cost) begin
          rd_value = cost_reg[{rd_cost_index, 5'd0}+:32];
        end
      end
    endcase
  end

  always @(*) begin
    r_valid_next = r_valid_reg;
    r_data_next  = r_data_reg;
    if (r_valid_reg & s_axil_rready) begin
      r_valid_next = 1'b0;
    end
    if (ar_fire) begin
      r_valid_next = 1'b1;
      r_data_next  = rd_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg     <= 1'b0;
      aw_addr_reg     <= {`KME_AXIL_ADDR_W{1'b0}};
      w_held_reg      <= 1'b0;
      w_data_reg      <= {`KME_AXIL_DATA_W{1'b0}};
      w_strb_reg      <= 4'd0;
      b_valid_reg     <= 1'b0;
      r_valid_reg     <= 1'b0;
      r_data_reg      <= {`KME_AXIL_DATA_W{1'b0}};
      push_reg        <= 1'b0;
      abort_reg       <= 1'b0;
      irq_status_reg  <= {`KME_IRQ_W{1'b0}};
      irq_enable_reg  <= {`KME_IRQ_W{1'b0}};
      irq_reg         <= 1'b0;
      err_addr_reg    <= {`KME_AXI_ADDR_W{1'b0}};
      err_src_reg     <= {`KME_SRC_W{1'b0}};
      err_resp_reg    <= 2'd0;
      err_tag_reg     <= 16'd0;
      last_tag_reg    <= 16'd0;
      last_status_reg <= {`KME_STATUS_W{1'b0}};
      last_valid_reg  <= 1'b0;
      cur_base_reg    <= {`KME_AXI_ADDR_W{1'b0}};
      ref0_base_reg   <= {`KME_AXI_ADDR_W{1'b0}};
      ref1_base_reg   <= {`KME_AXI_ADDR_W{1'b0}};
      frd_base_reg    <= {`KME_AXI_ADDR_W{1'b0}};
      fwr_base_reg    <= {`KME_AXI_ADDR_W{1'b0}};
      pitch_reg       <= 16'd0;
      field_pitch_reg <= 16'd0;
      width_reg       <= {`KME_WIDTH_W{1'b0}};
      height_reg      <= {`KME_HEIGHT_W{1'b0}};
      mode_reg        <= MODE_RESET;
      range_x_reg     <= RX_RESET;
      range_y_reg     <= RY_RESET;
      cap_reg         <= CAP_RESET;
      early_reg       <= {`KME_COST_W{1'b0}};
      tag_reg         <= 16'd0;
      rd_limit_reg    <= LIMIT_RESET;
      cost_reg        <= {`KME_TABLE_BITS{1'b0}};
    end else begin
      aw_held_reg     <= aw_held_next;
      aw_addr_reg     <= aw_addr_next;
      w_held_reg      <= w_held_next;
      w_data_reg      <= w_data_next;
      w_strb_reg      <= w_strb_next;
      b_valid_reg     <= b_valid_next;
      r_valid_reg     <= r_valid_next;
      r_data_reg      <= r_data_next;
      push_reg        <= push_next;
      abort_reg       <= abort_next;
      irq_status_reg  <= irq_status_next;
      irq_enable_reg  <= irq_enable_next;
      irq_reg         <= |(irq_status_next & irq_enable_next);
      err_addr_reg    <= err_addr_next;
      err_src_reg     <= err_src_next;
      err_resp_reg    <= err_resp_next;
      err_tag_reg     <= err_tag_next;
      last_tag_reg    <= last_tag_next;
      last_status_reg <= last_status_next;
      last_valid_reg  <= last_valid_next;
      cur_base_reg    <= cur_base_next;
      ref0_base_reg   <= ref0_base_next;
      ref1_base_reg   <= ref1_base_next;
      frd_base_reg    <= frd_base_next;
      fwr_base_reg    <= fwr_base_next;
      pitch_reg       <= pitch_next;
      field_pitch_reg <= field_pitch_next;
      width_reg       <= width_next;
      height_reg      <= height_next;
      mode_reg        <= mode_next;
      range_x_reg     <= range_x_next;
      range_y_reg     <= range_y_next;
      cap_reg         <= cap_next;
      early_reg       <= early_next;
      tag_reg         <= tag_next;
      rd_limit_reg    <= rd_limit_next;
      cost_reg        <= cost_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign s_axil_awready = aw_ready;
  assign s_axil_wready  = w_ready;
  assign s_axil_bvalid  = rst_n & b_valid_reg;
  assign s_axil_bresp   = `KME_RESP_OKAY;
  assign s_axil_arready = ar_ready;
  assign s_axil_rvalid  = rst_n & r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = `KME_RESP_OKAY;
  assign irq            = irq_reg;

endmodule
