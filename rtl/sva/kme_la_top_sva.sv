// =============================================================================
// kme_la_top_sva.sv : lookahead port, slot and error checks
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_top_sva (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       job_clear,
    input wire                       s_axil_awready,
    input wire                       s_axil_wready,
    input wire                       s_axil_bvalid,
    input wire                       s_axil_arready,
    input wire                       s_axil_rvalid,
    input wire [  `KME_AXI_ID_W-1:0] m_axi_arid,
    input wire [`KME_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                7:0] m_axi_arlen,
    input wire                       m_axi_arvalid,
    input wire                       m_axi_arready,
    input wire                       m_axi_rready,
    input wire [  `KME_AXI_ID_W-1:0] m_axi_awid,
    input wire [`KME_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                7:0] m_axi_awlen,
    input wire                       m_axi_awvalid,
    input wire                       m_axi_awready,
    input wire [`KME_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`KME_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire                       m_axi_wlast,
    input wire                       m_axi_wvalid,
    input wire                       m_axi_wready,
    input wire                       m_axi_bready,
    input wire                       irq,
    input wire                       cb_fill_done,
    input wire [                1:0] cb_fill_slot,
    input wire [                3:0] cb_slot_held,
    input wire [                2:0] cb_rs_valid,
    input wire                       fetch_err_valid,
    input wire                       write_err_valid,
    input wire [     `KME_SRC_W-1:0] err_src,
    input wire [     `KME_SRC_W-1:0] fetch_err_src
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them. The
  // guard takes two stages, because disable iff reads it after the clock
  // edge has updated it.
  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  bit reset_seen = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
    reset_seen <= !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Quiet ports in reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid ||
      s_axil_arready || s_axil_rvalid || m_axi_arvalid || m_axi_rready || m_axi_awvalid ||
      m_axi_wvalid || m_axi_bready))
  else $error("valid or ready high during reset");

  // The interrupt is registered, so it is low from the edge that samples the
  // reset rather than from the reset's first cycle.
  a_reset_irq :
  assert property (@(posedge clk) (!rst_n && reset_seen) |-> !irq)
  else $error("irq high after a reset edge");

  // ---------------------------------------------------------------------------
  // Manager handshakes
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      (m_axi_arvalid && !m_axi_arready) |=>
      (m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  )))
  else $error("read address changed or withdrawn while stalled");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      (m_axi_awvalid && !m_axi_awready) |=>
      (m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  )))
  else $error("write address changed or withdrawn while stalled");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      (m_axi_wvalid && !m_axi_wready) |=>
      (m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  )))
  else $error("write data changed or withdrawn while stalled");

  a_awid_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> (m_axi_awid == '0))
  else $error("write issued with an ID other than 0");

  // ---------------------------------------------------------------------------
  // Current buffer consumers
  // ---------------------------------------------------------------------------
  a_tile_one_consumer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cb_rs_valid))
  else $error("one tile returned to several consumers");

  a_fill_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
      cb_fill_done |-> !cb_slot_held[cb_fill_slot])
  else $error("slot filled while a consumer still holds it");

  // ---------------------------------------------------------------------------
  // Error priority
  // ---------------------------------------------------------------------------
  a_read_error_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fetch_err_valid && write_err_valid) |-> (err_src == fetch_err_src))
  else $error("write error reported over a read error in the same cycle");

endmodule

bind kme_la_top kme_la_top_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_clear      (job_clear),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_rready   (m_axi_rready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_bready   (m_axi_bready),
    .irq            (irq),
    .cb_fill_done   (cb_fill_done),
    .cb_fill_slot   (cb_fill_slot),
    .cb_slot_held   (cb_slot_held),
    .cb_rs_valid    (cb_rs_valid),
    .fetch_err_valid(fetch_err_valid),
    .write_err_valid(write_err_valid),
    .err_src        (err_src),
    .fetch_err_src  (fetch_err_src)
);
