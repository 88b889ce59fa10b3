// =============================================================================
// kme_frac_port_xcheck.sv : unknown values at the refinement engine's ports
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_port_xcheck (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_axil_awready,
    input wire                        s_axil_wready,
    input wire                        s_axil_bvalid,
    input wire [                 1:0] s_axil_bresp,
    input wire                        s_axil_arready,
    input wire                        s_axil_rvalid,
    input wire [`KME_AXIL_DATA_W-1:0] s_axil_rdata,
    input wire [                 1:0] s_axil_rresp,
    input wire [   `KME_AXI_ID_W-1:0] m_axi_arid,
    input wire [ `KME_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                 7:0] m_axi_arlen,
    input wire [                 2:0] m_axi_arsize,
    input wire [                 1:0] m_axi_arburst,
    input wire                        m_axi_arlock,
    input wire [                 3:0] m_axi_arcache,
    input wire [                 2:0] m_axi_arprot,
    input wire [                 3:0] m_axi_arqos,
    input wire                        m_axi_arvalid,
    input wire                        m_axi_arready,
    input wire                        m_axi_rready,
    input wire                        s_axis_tready,
    input wire                        m_axis_tvalid,
    input wire                        m_axis_tready,
    input wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata,
    input wire                        m_axis_tlast,
    input wire                        irq
);
  import kme_netsim_pkg::*;

  // ---------------------------------------------------------------------------
  // Port checks
  // ---------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, away from the flops' own edge.
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  always @(negedge clk) begin
    if (reset_seen) begin
      if ($isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
                      m_axi_arvalid, m_axi_rready, s_axis_tready, m_axis_tvalid, irq}))
        kme_tb_pkg::fail($sformatf(
                         "valid, ready or irq unknown (awready wready bvalid arready rvalid arvalid rready s_tready m_tvalid irq): %b %b %b %b %b %b %b %b %b %b",
                         s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                         s_axil_rvalid, m_axi_arvalid, m_axi_rready, s_axis_tready,
                         m_axis_tvalid, irq));
      if (s_axil_bvalid && $isunknown(s_axil_bresp))
        kme_tb_pkg::fail($sformatf("bresp unknown: %b", s_axil_bresp));
      if (s_axil_rvalid && $isunknown({s_axil_rresp, s_axil_rdata}))
        kme_tb_pkg::fail($sformatf("read response unknown: %b %h", s_axil_rresp, s_axil_rdata));
      if (m_axi_arvalid && $isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                       m_axi_arburst, m_axi_arlock, m_axi_arcache, m_axi_arprot,
                                       m_axi_arqos}))
        kme_tb_pkg::fail($sformatf("read address unknown: id %h addr %h len %h", m_axi_arid,
                                   m_axi_araddr, m_axi_arlen));
      if (m_axis_tvalid && $isunknown({m_axis_tlast, m_axis_tdata}))
        kme_tb_pkg::fail($sformatf("stream beat unknown: last %b data %h", m_axis_tlast,
                                   m_axis_tdata));
    end
  end

  // ---------------------------------------------------------------------------
  // Flop checks
  // ---------------------------------------------------------------------------
  kme_flop_xcheck u_flops (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_burst(m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1),
      .trailer   (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && m_axis_tlast === 1'b1)
  );

endmodule
