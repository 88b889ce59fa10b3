// =============================================================================
// kme_la_regs.v : lookahead engine registers and job capture
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_regs (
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
    output wire [`KME_LJOB_W-1:0] job_push_data,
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

    // Summary of the job that ends done, held while ev_done is high
    input wire [`KME_LA_SUM_BITS-1:0] ev_summary,

    output wire irq
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam [1:0] LEVEL_FULL = 2'd2;
  localparam [`KME_AXIL_ADDR_W-1:0] RESULT_BASE = `KME_LA_REG_RESULT_BASE;
  localparam [`KME_AXIL_ADDR_W-1:0] RESULT_LAST = `KME_LA_REG_RESULT_LAST;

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
  // Parameter registers and submit check
  // ---------------------------------------------------------------------------
  reg  [      `KME_IRQ_W-1:0] irq_enable_reg;
  reg  [      `KME_IRQ_W-1:0] irq_enable_next;
  wire [`KME_AXIL_DATA_W-1:0] irq_enable_view;
  // verilator lint_off UNUSEDSIGNAL
  wire [`KME_AXIL_DATA_W-1:0] irq_enable_merged;
  // verilator lint_on UNUSEDSIGNAL
  wire [`KME_AXIL_DATA_W-1:0] param_rd_value;
  wire [`KME_AXIL_ADDR_W-1:0] rd_reg_addr;
  wire                        ctrl_write;
  wire                        submit;
  wire                        abort;
  wire                        cfg_ok;
  wire                        queue_full;

  assign irq_enable_view   = {27'd0, irq_enable_reg};
  assign irq_enable_merged = merge(irq_enable_view, wr_data, wr_strb);
  assign rd_reg_addr       = {s_axil_araddr[`KME_AXIL_ADDR_W-1:2], 2'b00};
  assign ctrl_write        = wr_go & (wr_reg_addr == `KME_REG_CTRL) & wr_strb[0];
  assign submit            = ctrl_write & wr_data[`KME_CTRL_SUBMIT];
  assign abort             = ctrl_write & wr_data[`KME_CTRL_ABORT];
  assign queue_full        = queue_level == LEVEL_FULL;

  always @(*) begin
    irq_enable_next = irq_enable_reg;
    if (wr_go & (wr_reg_addr == `KME_REG_IRQ_ENABLE)) begin
      irq_enable_next = irq_enable_merged[`KME_IRQ_W-1:0];
    end
  end

  kme_la_regs_param u_param (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_go      (wr_go),
      .wr_reg_addr(wr_reg_addr),
      .wr_data    (wr_data),
      .wr_strb    (wr_strb),
      .rd_reg_addr(rd_reg_addr),
      .rd_value   (param_rd_value),
      .cfg_ok     (cfg_ok),
      .job_data   (job_push_data)
  );

  // ---------------------------------------------------------------------------
  // Queue push and abort
  // ---------------------------------------------------------------------------
  // The push leaves the cycle after the write that decided it. No parameter
  // can change in between, because the next write waits for the response.
  reg push_reg;
  reg abort_reg;

  assign job_push  = push_reg;
  assign abort_req = abort_reg;

  // ---------------------------------------------------------------------------
  // Interrupt status, error capture, last job and results
  // ---------------------------------------------------------------------------
  reg  [      `KME_IRQ_W-1:0] irq_status_reg;
  reg  [      `KME_IRQ_W-1:0] irq_status_next;
  reg                         irq_reg;
  reg  [ `KME_AXI_ADDR_W-1:0] err_addr_reg;
  reg  [      `KME_SRC_W-1:0] err_src_reg;
  reg  [                 1:0] err_resp_reg;
  reg  [                15:0] err_tag_reg;
  reg  [                15:0] last_tag_reg;
  reg  [   `KME_STATUS_W-1:0] last_status_reg;
  reg                         last_valid_reg;
  reg  [`KME_LA_SUM_BITS-1:0] result_reg;

  wire [      `KME_IRQ_W-1:0] irq_set;
  wire [      `KME_IRQ_W-1:0] irq_clear;
  wire                        irq_clear_write;

  assign irq_clear_write = wr_go & (wr_reg_addr == `KME_REG_IRQ_STATUS) & wr_strb[0];
  assign irq_clear = irq_clear_write ? wr_data[`KME_IRQ_W-1:0] : {`KME_IRQ_W{1'b0}};

  assign irq_set[`KME_IRQ_DONE] = ev_done;
  assign irq_set[`KME_IRQ_ERROR] = ev_error;
  assign irq_set[`KME_IRQ_ABORTED] = ev_aborted;
  assign irq_set[`KME_IRQ_CFG_ERR] = submit & ~cfg_ok;
  assign irq_set[`KME_IRQ_OVERFLOW] = submit & cfg_ok & queue_full;

  // An event wins over a clear of its bit in the same cycle
  always @(*) begin
    irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  reg                         r_valid_reg;
  reg  [`KME_AXIL_DATA_W-1:0] r_data_reg;
  reg  [`KME_AXIL_DATA_W-1:0] rd_value;
  wire                        ar_ready;
  wire                        ar_fire;

  assign ar_ready = rst_n & ~r_valid_reg;
  assign ar_fire  = s_axil_arvalid & ar_ready;

  always @(*) begin
    rd_value = {`KME_AXIL_DATA_W{1'b0}};
    case (rd_reg_addr)
      `KME_REG_ID:          rd_value = `KME_LA_ID_VALUE;
      `KME_REG_VERSION:     rd_value = `KME_LA_VERSION_VALUE;
      `KME_REG_STATUS: begin
        rd_value[`KME_STS_BUSY]     = sts_busy;
        rd_value[`KME_STS_QUEUE]    = queue_level;
        rd_value[`KME_STS_DRAINING] = sts_draining;
      end
      `KME_REG_IRQ_STATUS:  rd_value[`KME_IRQ_W-1:0] = irq_status_reg;
      `KME_REG_IRQ_ENABLE:  rd_value = irq_enable_view;
      `KME_REG_ERR_ADDR_LO: rd_value = err_addr_reg[31:0];
      `KME_REG_ERR_ADDR_HI: rd_value[7:0] = err_addr_reg[39:32];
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
      default: begin
        rd_value = param_rd_value;
        if ((rd_reg_addr >= RESULT_BASE) & (rd_reg_addr <= RESULT_LAST)) begin
          rd_value = result_reg[{rd_reg_addr[4:2], 5'd0}+:32];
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
      irq_status_reg  <= {`KME_IRQ_W{1'b0}};
      irq_enable_reg  <= {`KME_IRQ_W{1'b0}};
      irq_reg         <= 1'b0;
      err_addr_reg    <= {`KME_AXI_ADDR_W{1'b0}};
      err_src_reg     <= {`KME_SRC_W{1'b0}};
      err_resp_reg    <= 2'd0;
      err_tag_reg     <= 16'd0;
      last_tag_reg    <= 16'd0;
      last_status_reg <= `KME_ST_DONE;
      last_valid_reg  <= 1'b0;
      result_reg      <= {`KME_LA_SUM_BITS{1'b0}};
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
        err_tag_reg  <= ev_err_tag;
      end

      if (ev_job_end) begin
        last_tag_reg    <= ev_job_tag;
        last_status_reg <= ev_job_status;
        last_valid_reg  <= 1'b1;
      end

      if (ev_done) begin
        result_reg <= ev_summary;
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
