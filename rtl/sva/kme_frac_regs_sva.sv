// =============================================================================
// kme_frac_regs_sva.sv : refinement register port and submit checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_regs_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_axil_awvalid,
    input wire                        s_axil_awready,
    input wire [`KME_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                        s_axil_wvalid,
    input wire                        s_axil_wready,
    input wire [`KME_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [                 3:0] s_axil_wstrb,
    input wire                        s_axil_bvalid,
    input wire                        s_axil_bready,
    input wire [                 1:0] s_axil_bresp,
    input wire                        s_axil_arvalid,
    input wire                        s_axil_arready,
    input wire [`KME_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                        s_axil_rvalid,
    input wire                        s_axil_rready,
    input wire [`KME_AXIL_DATA_W-1:0] s_axil_rdata,
    input wire [                 1:0] s_axil_rresp,
    input wire                        job_push,
    input wire [                 1:0] queue_level,
    input wire                        abort_req,
    input wire                        ev_err_capture,
    input wire [      `KME_SRC_W-1:0] ev_err_src,
    input wire [`KME_FRAC_CODE_W-1:0] in_err_code,
    input wire                        ev_job_end,
    input wire [   `KME_STATUS_W-1:0] ev_job_status,
    input wire                        irq,
    input wire [ `KME_FRAC_IRQ_W-1:0] irq_status_reg,
    input wire [ `KME_FRAC_IRQ_W-1:0] irq_enable_reg,
    input wire [`KME_FRAC_CODE_W-1:0] err_code_reg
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
  // Transfer counts
  // ---------------------------------------------------------------------------
  logic [7:0] aw_count;
  logic [7:0] w_count;
  logic [7:0] b_count;
  logic [7:0] ar_count;
  logic [7:0] r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 8'd0;
      w_count  <= 8'd0;
      b_count  <= 8'd0;
      ar_count <= 8'd0;
      r_count  <= 8'd0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_count <= aw_count + 8'd1;
      if (s_axil_wvalid && s_axil_wready) w_count <= w_count + 8'd1;
      if (s_axil_bvalid && s_axil_bready) b_count <= b_count + 8'd1;
      if (s_axil_arvalid && s_axil_arready) ar_count <= ar_count + 8'd1;
      if (s_axil_rvalid && s_axil_rready) r_count <= r_count + 8'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // ---------------------------------------------------------------------------
  // Manager side, held until accepted
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == `KME_RESP_OKAY);

  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == `KME_RESP_OKAY);

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      s_axil_bvalid |-> aw_count != b_count && w_count != b_count);

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) s_axil_rvalid |-> ar_count != r_count);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      (aw_count - b_count) <= 8'd1 && (w_count - b_count) <= 8'd1);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (ar_count - r_count) <= 8'd1);

  // ---------------------------------------------------------------------------
  // Queue, interrupt and error capture
  // ---------------------------------------------------------------------------
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_push |-> $past(
      queue_level
  ) != 2'd2);

  a_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_push |=> !job_push);

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) abort_req |=> !abort_req);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) irq == |(irq_status_reg & irq_enable_reg));

  a_flushed_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_job_end && ev_job_status == `KME_ST_FLUSHED |=> irq_status_reg[`KME_IRQ_FLUSHED]);

  a_code_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_err_capture && ev_err_src == `KME_SRC_INPUT |=> err_code_reg == $past(
      in_err_code
  ));

  a_code_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_err_capture && ev_err_src != `KME_SRC_INPUT |=> err_code_reg == `KME_FRAC_CODE_NONE);

endmodule

bind kme_frac_regs kme_frac_regs_sva u_sva (.*);
