// =============================================================================
// kme_frac_regs.v : refinement engine registers and submit check
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_regs (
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
    output wire                   job_push,
    output wire [`KME_FJOB_W-1:0] job_push_data,
    input  wire [            1:0] queue_level,
    output wire                   abort_req,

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

    // From the record input
    input wire [`KME_FRAC_CODE_W-1:0] in_err_code,
    input wire [                31:0] in_dropped,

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
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_MIN = 6'd1;
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_MAX = 6'd32;
  localparam [1:0] LEVEL_FULL = 2'd2;

  localparam [`KME_FMODE_W-1:0] MODE_RESET = 4'h1;
  localparam [`KME_RX_W-1:0] RX_RESET = 7'd64;
  localparam [`KME_RY_W-1:0] RY_RESET = 6'd32;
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
  // Write address and data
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
  // verilator lint_off UNUSEDSIGNAL
  wire [`KME_AXIL_ADDR_W-1:0] wr_addr;
  // verilator lint_on UNUSEDSIGNAL
  wire [`KME_AXIL_ADDR_W-1:0] wr_reg_addr;
  wire [`KME_AXIL_DATA_W-1:0] wr_data;
  wire [                 3:0] wr_strb;

  // A write is accepted only with no response pending, so one is in flight.
  assign aw_ready    = rst_n & ~aw_held_reg & ~b_valid_reg;
  assign w_ready     = rst_n & ~w_held_reg & ~b_valid_reg;
  assign aw_fire     = s_axil_awvalid & aw_ready;
  assign w_fire      = s_axil_wvalid & w_ready;
  assign wr_go       = (aw_held_reg | aw_fire) & (w_held_reg | w_fire);

  assign wr_addr     = aw_held_reg ? aw_addr_reg : s_axil_awaddr;
  assign wr_data     = w_held_reg ? w_data_reg : s_axil_wdata;
  assign wr_strb     = w_held_reg ? w_strb_reg : s_axil_wstrb;
  assign wr_reg_addr = {wr_addr[`KME_AXIL_ADDR_W-1:2], 2'b00};

  always @(*) begin
    aw_held_next = aw_held_reg;
    aw_addr_next = aw_addr_reg;
    w_held_next  = w_held_reg;
    w_data_next  = w_data_reg;
    w_strb_next  = w_strb_reg;
    b_valid_next = b_valid_reg & ~s_axil_bready;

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
  // Parameter registers
  // ---------------------------------------------------------------------------
  reg  [ `KME_AXI_ADDR_W-1:0] cur_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] cur_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] ref0_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] ref0_base_next;
  reg  [ `KME_AXI_ADDR_W-1:0] ref1_base_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] ref1_base_next;
  reg  [                15:0] pitch_reg;
  reg  [                15:0] pitch_next;
  reg  [    `KME_WIDTH_W-1:0] width_reg;
  reg  [    `KME_WIDTH_W-1:0] width_next;
  reg  [   `KME_HEIGHT_W-1:0] height_reg;
  reg  [   `KME_HEIGHT_W-1:0] height_next;
  reg  [    `KME_FMODE_W-1:0] mode_reg;
  reg  [    `KME_FMODE_W-1:0] mode_next;
  reg  [       `KME_RX_W-1:0] range_x_reg;
  reg  [       `KME_RX_W-1:0] range_x_next;
  reg  [       `KME_RY_W-1:0] range_y_reg;
  reg  [       `KME_RY_W-1:0] range_y_next;
  reg  [                15:0] in_tag_reg;
  reg  [                15:0] in_tag_next;
  reg  [                15:0] tag_reg;
  reg  [                15:0] tag_next;
  reg  [`KME_AXI_LIMIT_W-1:0] rd_limit_reg;
  reg  [`KME_AXI_LIMIT_W-1:0] rd_limit_next;
  reg  [ `KME_TABLE_BITS-1:0] cost_reg;
  reg  [ `KME_TABLE_BITS-1:0] cost_next;
  reg  [                 5:0] irq_enable_reg;
  reg  [                 5:0] irq_enable_next;

  // Current values as read, unused bits zero
  wire [`KME_AXIL_DATA_W-1:0] cur_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] cur_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] ref0_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] ref0_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] ref1_lo_view;
  wire [`KME_AXIL_DATA_W-1:0] ref1_hi_view;
  wire [`KME_AXIL_DATA_W-1:0] pitch_view;
  wire [`KME_AXIL_DATA_W-1:0] size_view;
  wire [`KME_AXIL_DATA_W-1:0] mode_view;
  wire [`KME_AXIL_DATA_W-1:0] range_view;
  wire [`KME_AXIL_DATA_W-1:0] in_tag_view;
  wire [`KME_AXIL_DATA_W-1:0] tag_view;
  wire [`KME_AXIL_DATA_W-1:0] axi_cfg_view;
  wire [`KME_AXIL_DATA_W-1:0] irq_enable_view;

  assign cur_lo_view     = cur_base_reg[31:0];
  assign cur_hi_view     = {24'd0, cur_base_reg[39:32]};
  assign ref0_lo_view    = ref0_base_reg[31:0];
  assign ref0_hi_view    = {24'd0, ref0_base_reg[39:32]};
  assign ref1_lo_view    = ref1_base_reg[31:0];
  assign ref1_hi_view    = {24'd0, ref1_base_reg[39:32]};
  assign pitch_view      = {16'd0, pitch_reg};
  assign size_view       = {4'd0, height_reg, 3'd0, width_reg};
  assign mode_view       = {28'd0, mode_reg};
  assign range_view      = {18'd0, range_y_reg, 1'b0, range_x_reg};
  assign in_tag_view     = {16'd0, in_tag_reg};
  assign tag_view        = {16'd0, tag_reg};
  assign axi_cfg_view    = {26'd0, rd_limit_reg};
  assign irq_enable_view = {26'd0, irq_enable_reg};

  // verilator lint_off UNUSEDSIGNAL
  reg     [`KME_AXIL_DATA_W-1:0] merged;
  // verilator lint_on UNUSEDSIGNAL
  integer                        word;

  always @(*) begin
    cur_base_next   = cur_base_reg;
    ref0_base_next  = ref0_base_reg;
    ref1_base_next  = ref1_base_reg;
    pitch_next      = pitch_reg;
    width_next      = width_reg;
    height_next     = height_reg;
    mode_next       = mode_reg;
    range_x_next    = range_x_reg;
    range_y_next    = range_y_reg;
    in_tag_next     = in_tag_reg;
    tag_next        = tag_reg;
    rd_limit_next   = rd_limit_reg;
    cost_next       = cost_reg;
    irq_enable_next = irq_enable_reg;
    merged          = {`KME_AXIL_DATA_W{1'b0}};

    if (wr_go) begin
      case (wr_reg_addr)
        `KME_REG_IRQ_ENABLE: begin
          merged          = merge(irq_enable_view, wr_data, wr_strb);
          irq_enable_next = merged[`KME_FRAC_IRQ_W-1:0];
        end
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
        `KME_REG_PIC_PITCH: begin
          merged     = merge(pitch_view, wr_data, wr_strb);
          pitch_next = merged[15:0];
        end
        `KME_REG_PIC_SIZE: begin
          merged      = merge(size_view, wr_data, wr_strb);
          width_next  = merged[`KME_PS_WIDTH];
          height_next = merged[`KME_PS_HEIGHT];
        end
        `KME_REG_MODE: begin
          merged    = merge(mode_view, wr_data, wr_strb);
          mode_next = merged[`KME_FMODE_W-1:0];
        end
        `KME_REG_RANGE: begin
          merged       = merge(range_view, wr_data, wr_strb);
          range_x_next = merged[`KME_RANGE_RX];
          range_y_next = merged[`KME_RANGE_RY];
        end
        `KME_FREG_IN_TAG: begin
          merged      = merge(in_tag_view, wr_data, wr_strb);
          in_tag_next = merged[15:0];
        end
        `KME_REG_TAG: begin
          merged   = merge(tag_view, wr_data, wr_strb);
          tag_next = merged[15:0];
        end
        `KME_REG_AXI_CFG: begin
          merged        = merge(axi_cfg_view, wr_data, wr_strb);
          rd_limit_next = merged[`KME_AXI_CFG_LIMIT];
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
  wire        ctrl_write;
  wire        submit;
  wire        abort;
  wire        two_ref;
  wire        ten_bit;
  wire [13:0] width_bytes;
  wire        size_ok;
  wire        range_ok;
  wire        align_ok;
  wire        pitch_ok;
  wire        cfg_ok;
  wire        queue_full;

  assign ctrl_write = wr_go & (wr_reg_addr == `KME_REG_CTRL) & wr_strb[0];
  assign submit = ctrl_write & wr_data[`KME_CTRL_SUBMIT];
  assign abort = ctrl_write & wr_data[`KME_CTRL_ABORT];

  assign two_ref = mode_reg[`KME_MODE_TWO_REF];
  assign ten_bit = mode_reg[`KME_MODE_TEN_BIT];
  assign width_bytes = ten_bit ? {width_reg, 1'b0} : {1'b0, width_reg};

  assign size_ok = (width_reg >= WIDTH_MIN) & (width_reg <= WIDTH_MAX) &
      (width_reg[2:0] == 3'd0) & (height_reg >= HEIGHT_MIN) & (height_reg <= HEIGHT_MAX);

  assign range_ok = (range_x_reg >= RX_MIN) & (range_x_reg <= RX_MAX) &
      (range_y_reg >= RY_MIN) & (range_y_reg <= RY_MAX) & (rd_limit_reg >= LIMIT_MIN) &
      (rd_limit_reg <= LIMIT_MAX);

  assign align_ok = (cur_base_reg[6:0] == 7'd0) & (ref0_base_reg[6:0] == 7'd0) &
      (~two_ref | (ref1_base_reg[6:0] == 7'd0)) & (pitch_reg[6:0] == 7'd0);

  assign pitch_ok = pitch_reg >= {2'd0, width_bytes};
  assign cfg_ok = size_ok & range_ok & align_ok & pitch_ok;
  assign queue_full = queue_level == LEVEL_FULL;

  // ---------------------------------------------------------------------------
  // Queue push and abort
  // ---------------------------------------------------------------------------
  // The push leaves the cycle after the write that decided it. No parameter
  // can change in between, because the next write waits for the response.
  reg push_reg;
  reg abort_reg;

  assign job_push                         = push_reg;
  assign abort_req                        = abort_reg;

  assign job_push_data[`KME_FJ_CUR_BASE]  = cur_base_reg;
  assign job_push_data[`KME_FJ_REF0_BASE] = ref0_base_reg;
  assign job_push_data[`KME_FJ_REF1_BASE] = ref1_base_reg;
  assign job_push_data[`KME_FJ_PITCH]     = pitch_reg;
  assign job_push_data[`KME_FJ_WIDTH]     = width_reg;
  assign job_push_data[`KME_FJ_HEIGHT]    = height_reg;
  assign job_push_data[`KME_FJ_BLOCK]     = mode_reg[`KME_MODE_BLOCK];
  assign job_push_data[`KME_FJ_TWO_REF]   = two_ref;
  assign job_push_data[`KME_FJ_TEN_BIT]   = ten_bit;
  assign job_push_data[`KME_FJ_RX]        = range_x_reg;
  assign job_push_data[`KME_FJ_RY]        = range_y_reg;
  assign job_push_data[`KME_FJ_IN_TAG]    = in_tag_reg;
  assign job_push_data[`KME_FJ_TAG]       = tag_reg;
  assign job_push_data[`KME_FJ_RD_LIMIT]  = rd_limit_reg;
  assign job_push_data[`KME_FJ_COST]      = cost_reg;

  // ---------------------------------------------------------------------------
  // Interrupt status, error capture and last job
  // ---------------------------------------------------------------------------
  reg  [ `KME_FRAC_IRQ_W-1:0] irq_status_reg;
  reg  [ `KME_FRAC_IRQ_W-1:0] irq_status_next;
  reg                         irq_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] err_addr_reg;
  reg  [      `KME_SRC_W-1:0] err_src_reg;
  reg  [                 1:0] err_resp_reg;
  reg  [`KME_FRAC_CODE_W-1:0] err_code_reg;
  reg  [                15:0] err_tag_reg;
  reg  [                15:0] last_tag_reg;
  reg  [   `KME_STATUS_W-1:0] last_status_reg;
  reg                         last_valid_reg;

  wire [ `KME_FRAC_IRQ_W-1:0] irq_set;
  wire [ `KME_FRAC_IRQ_W-1:0] irq_clear;
  wire                        irq_clear_write;
  wire [`KME_FRAC_CODE_W-1:0] err_code;

  assign irq_clear_write = wr_go & (wr_reg_addr == `KME_REG_IRQ_STATUS) & wr_strb[0];
  assign irq_clear = irq_clear_write ? wr_data[`KME_FRAC_IRQ_W-1:0] : {`KME_FRAC_IRQ_W{1'b0}};

  assign irq_set[`KME_IRQ_DONE] = ev_done;
  assign irq_set[`KME_IRQ_ERROR] = ev_error;
  assign irq_set[`KME_IRQ_ABORTED] = ev_aborted;
  assign irq_set[`KME_IRQ_CFG_ERR] = submit & ~cfg_ok;
  assign irq_set[`KME_IRQ_OVERFLOW] = submit & cfg_ok & queue_full;
  assign irq_set[`KME_IRQ_FLUSHED] = ev_job_end & (ev_job_status == `KME_ST_FLUSHED);

  // An event wins over a clear of its bit in the same cycle
  always @(*) begin
    irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
  end

  assign err_code = (ev_err_src == `KME_SRC_INPUT) ? in_err_code : `KME_FRAC_CODE_NONE;

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  reg                         r_valid_reg;
  reg  [`KME_AXIL_DATA_W-1:0] r_data_reg;
  reg  [`KME_AXIL_DATA_W-1:0] rd_value;
  wire                        ar_ready;
  wire                        ar_fire;
  wire [`KME_AXIL_ADDR_W-1:0] rd_reg_addr;

  assign ar_ready    = rst_n & ~r_valid_reg;
  assign ar_fire     = s_axil_arvalid & ar_ready;
  assign rd_reg_addr = {s_axil_araddr[`KME_AXIL_ADDR_W-1:2], 2'b00};

  always @(*) begin
    rd_value = {`KME_AXIL_DATA_W{1'b0}};
    case (rd_reg_addr)
      `KME_REG_ID:           rd_value = `KME_FRAC_ID_VALUE;
      `KME_REG_VERSION:      rd_value = `KME_FRAC_VERSION_VALUE;
      `KME_REG_STATUS: begin
        rd_value[`KME_STS_BUSY]     = sts_busy;
        rd_value[`KME_STS_QUEUE]    = queue_level;
        rd_value[`KME_STS_DRAINING] = sts_draining;
      end
      `KME_REG_IRQ_STATUS:   rd_value[`KME_FRAC_IRQ_W-1:0] = irq_status_reg;
      `KME_REG_IRQ_ENABLE:   rd_value = irq_enable_view;
      `KME_REG_ERR_ADDR_LO:  rd_value = err_addr_reg[31:0];
      `KME_REG_ERR_ADDR_HI:  rd_value[7:0] = err_addr_reg[39:32];
      `KME_REG_ERR_INFO: begin
        rd_value[`KME_EI_SRC]  = err_src_reg;
        rd_value[`KME_EI_RESP] = err_resp_reg;
        rd_value[`KME_EI_CODE] = err_code_reg;
        rd_value[`KME_EI_TAG]  = err_tag_reg;
      end
      `KME_REG_LAST_JOB: begin
        rd_value[`KME_LJ_TAG]    = last_tag_reg;
        rd_value[`KME_LJ_STATUS] = last_status_reg;
        rd_value[`KME_LJ_VALID]  = last_valid_reg;
      end
      `KME_FREG_DROPPED:     rd_value = in_dropped;
      `KME_REG_CUR_BASE_LO:  rd_value = cur_lo_view;
      `KME_REG_CUR_BASE_HI:  rd_value = cur_hi_view;
      `KME_REG_REF0_BASE_LO: rd_value = ref0_lo_view;
      `KME_REG_REF0_BASE_HI: rd_value = ref0_hi_view;
      `KME_REG_REF1_BASE_LO: rd_value = ref1_lo_view;
      `KME_REG_REF1_BASE_HI: rd_value = ref1_hi_view;
      `KME_REG_PIC_PITCH:    rd_value = pitch_view;
      `KME_REG_PIC_SIZE:     rd_value = size_view;
      `KME_REG_MODE:         rd_value = mode_view;
      `KME_REG_RANGE:        rd_value = range_view;
      `KME_FREG_IN_TAG:      rd_value = in_tag_view;
      `KME_REG_TAG:          rd_value = tag_view;
      `KME_REG_AXI_CFG:      rd_value = axi_cfg_view;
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
      irq_status_reg  <= {`KME_FRAC_IRQ_W{1'b0}};
      irq_enable_reg  <= {`KME_FRAC_IRQ_W{1'b0}};
      irq_reg         <= 1'b0;
      err_addr_reg    <= {`KME_AXI_ADDR_W{1'b0}};
      err_src_reg     <= {`KME_SRC_W{1'b0}};
      err_resp_reg    <= 2'd0;
      err_code_reg    <= `KME_FRAC_CODE_NONE;
      err_tag_reg     <= 16'd0;
      last_tag_reg    <= 16'd0;
      last_status_reg <= `KME_ST_DONE;
      last_valid_reg  <= 1'b0;
      cur_base_reg    <= {`KME_AXI_ADDR_W{1'b0}};
      ref0_base_reg   <= {`KME_AXI_ADDR_W{1'b0}};
      ref1_base_reg   <= {`KME_AXI_ADDR_W{1'b0}};
      pitch_reg       <= 16'd0;
      width_reg       <= {`KME_WIDTH_W{1'b0}};
      height_reg      <= {`KME_HEIGHT_W{1'b0}};
      mode_reg        <= MODE_RESET;
      range_x_reg     <= RX_RESET;
      range_y_reg     <= RY_RESET;
      in_tag_reg      <= 16'd0;
      tag_reg         <= 16'd0;
      rd_limit_reg    <= LIMIT_RESET;
      cost_reg        <= {`KME_TABLE_BITS{1'b0}};
    end else begin
      aw_held_reg    <= aw_held_next;
      aw_addr_reg    <= aw_addr_next;
      w_held_reg     <= w_held_next;
      w_data_reg     <= w_data_next;
      w_strb_reg     <= w_strb_next;
      b_valid_reg    <= b_valid_next;
      push_reg       <= submit & cfg_ok & ~queue_full;
      abort_reg      <= abort;
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
      cur_base_reg   <= cur_base_next;
      ref0_base_reg  <= ref0_base_next;
      ref1_base_reg  <= ref1_base_next;
      pitch_reg      <= pitch_next;
      width_reg      <= width_next;
      height_reg     <= height_next;
      mode_reg       <= mode_next;
      range_x_reg    <= range_x_next;
      range_y_reg    <= range_y_next;
      in_tag_reg     <= in_tag_next;
      tag_reg        <= tag_next;
      rd_limit_reg   <= rd_limit_next;
      cost_reg       <= cost_next;

      // Read response, held until accepted
      if (ar_fire) begin
        r_valid_reg <= 1'b1;
        r_data_reg  <= rd_value;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end

      if (ev_err_capture) begin
        err_addr_reg <= ev_err_addr;
        err_src_reg  <= ev_err_src;
        err_resp_reg <= ev_err_resp;
        err_code_reg <= err_code;
        err_tag_reg  <= ev_err_tag;
      end

      if (ev_job_end) begin
        last_tag_reg    <= ev_job_tag;
        last_status_reg <= ev_job_status;
        last_valid_reg  <= 1'b1;
      end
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
