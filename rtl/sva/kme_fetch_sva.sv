// =============================================================================
// kme_fetch_sva.sv : fetch engine handshake and hazard assertions
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_sva #(
    parameter FIELD  = 1,
    parameter REDUCE = 0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_clear,
    input logic                        job_stop,
    input logic                        prm_ten_bit,
    input logic [`KME_AXI_LIMIT_W-1:0] prm_rd_limit,

    input logic [  `KME_AXI_ID_W-1:0] m_axi_arid,
    input logic [`KME_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                7:0] m_axi_arlen,
    input logic [                2:0] m_axi_arsize,
    input logic [                1:0] m_axi_arburst,
    input logic                       m_axi_arlock,
    input logic [                3:0] m_axi_arcache,
    input logic [                2:0] m_axi_arprot,
    input logic [                3:0] m_axi_arqos,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [  `KME_AXI_ID_W-1:0] m_axi_rid,
    input logic                       m_axi_rlast,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,

    input logic [  `KME_AXI_ID_W-1:0] m_axi_awid,
    input logic [`KME_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                7:0] m_axi_awlen,
    input logic [                2:0] m_axi_awsize,
    input logic [                1:0] m_axi_awburst,
    input logic                       m_axi_awlock,
    input logic [                3:0] m_axi_awcache,
    input logic [                2:0] m_axi_awprot,
    input logic [                3:0] m_axi_awqos,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [`KME_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`KME_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,

    input logic                       win0_wr_valid,
    input logic                       win0_wr_ready,
    input logic [`KME_RING_ROW_W-1:0] win0_wr_row,
    input logic [`KME_RING_ROW_W-1:0] win0_wr_count,
    input logic [    `KME_WORD_W-1:0] win0_wr_word,
    input logic [                1:0] win0_wr_en,
    input logic [ `KME_PAIR_BITS-1:0] win0_wr_data,
    input logic                       win0_gd_restart,
    input logic                       win0_gd_claim,
    input logic                       win0_gd_land,
    input logic [    `KME_WORD_W-1:0] win0_gd_lo,
    input logic [    `KME_WORD_W-1:0] win0_gd_hi,

    input logic                       win1_wr_valid,
    input logic                       win1_wr_ready,
    input logic [`KME_RING_ROW_W-1:0] win1_wr_row,
    input logic [`KME_RING_ROW_W-1:0] win1_wr_count,
    input logic [    `KME_WORD_W-1:0] win1_wr_word,
    input logic [                1:0] win1_wr_en,
    input logic [ `KME_PAIR_BITS-1:0] win1_wr_data,
    input logic                       win1_gd_restart,
    input logic                       win1_gd_claim,
    input logic                       win1_gd_land,
    input logic [    `KME_WORD_W-1:0] win1_gd_lo,
    input logic [    `KME_WORD_W-1:0] win1_gd_hi,

    input logic                      cb_wr_valid,
    input logic                      cb_wr_ready,
    input logic [               1:0] cb_wr_slot,
    input logic [               5:0] cb_wr_row,
    input logic [               1:0] cb_wr_tcol,
    input logic [               1:0] cb_wr_en,
    input logic [`KME_PAIR_BITS-1:0] cb_wr_data,
    input logic                      cb_fill_done,
    input logic [               1:0] cb_fill_slot,
    input logic [               3:0] cb_slot_full,

    input logic       cl_wr_valid,
    input logic [1:0] cl_wr_slot,
    input logic       fw_valid,
    input logic       fw_ready,

    input logic                        err_valid,
    input logic                        idle,
    input logic [`KME_AXI_LIMIT_W-1:0] reads_allocated,
    input logic                        release_valid,
    input logic [                 2:0] writes_outstanding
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
  // Checker state
  // ---------------------------------------------------------------------------
  // IDs between AR acceptance and the last R beat, and the first error seen.
  // They are updated on the falling edge so that every assertion reads them
  // settled, whichever way a simulator samples checker state.
  logic [`KME_AXI_MAX_RD-1:0] id_busy;
  logic                       err_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      id_busy  <= '0;
      err_seen <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        id_busy[m_axi_arid] <= 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        id_busy[m_axi_rid] <= 1'b0;
      end
      if (err_valid) begin
        err_seen <= 1'b1;
      end
    end
  end

  wire [12:0] ar_end = {1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd32;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid &&
      !m_axi_wvalid && !m_axi_bready && !fw_ready);

  // ---------------------------------------------------------------------------
  // Read address channel
  // ---------------------------------------------------------------------------
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_arvalid |-> m_axi_arsize == `KME_AXI_SIZE_32B && m_axi_arburst == `KME_AXI_BURST_INCR &&
      m_axi_arcache == `KME_AXI_CACHE && m_axi_arprot == `KME_AXI_PROT && !m_axi_arlock &&
      m_axi_arqos == 4'd0);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) m_axi_arvalid |-> m_axi_araddr[4:0] == 5'd0);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) m_axi_arvalid |-> ar_end <= 13'd4096);

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_arvalid |-> m_axi_arlen <= ((prm_ten_bit || REDUCE != 0) ? 8'd3 : 8'd1));

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_arvalid && m_axi_arready |-> !id_busy[m_axi_arid]);

  a_r_id_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_rvalid && m_axi_rready |-> id_busy[m_axi_rid]);

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      reads_allocated <= prm_rd_limit || reads_allocated == '0);

  // The free ID list holds 32 minus the reads allocated, so these bounds keep
  // it from overflowing or running dry
  a_ids_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) reads_allocated <= `KME_AXI_MAX_RD);

  a_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) release_valid |-> reads_allocated != '0);

  // ---------------------------------------------------------------------------
  // Write entries
  // ---------------------------------------------------------------------------
  a_win0_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win0_wr_valid && !win0_wr_ready |=> win0_wr_valid && $stable(
      win0_wr_row
  ) && $stable(
      win0_wr_count
  ) && $stable(
      win0_wr_word
  ) && $stable(
      win0_wr_en
  ) && $stable(
      win0_wr_data
  ));

  a_win1_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win1_wr_valid && !win1_wr_ready |=> win1_wr_valid && $stable(
      win1_wr_row
  ) && $stable(
      win1_wr_count
  ) && $stable(
      win1_wr_word
  ) && $stable(
      win1_wr_en
  ) && $stable(
      win1_wr_data
  ));

  a_cb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_wr_valid && !cb_wr_ready |=> cb_wr_valid && $stable(
      cb_wr_slot
  ) && $stable(
      cb_wr_row
  ) && $stable(
      cb_wr_tcol
  ) && $stable(
      cb_wr_en
  ) && $stable(
      cb_wr_data
  ));

  a_win0_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win0_wr_valid |-> win0_wr_count != '0 && !win0_wr_word[0] && win0_wr_en != 2'b00);

  a_win1_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win1_wr_valid |-> win1_wr_count != '0 && !win1_wr_word[0] && win1_wr_en != 2'b00);

  a_cb_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_wr_valid |-> cb_wr_en[0] && !cb_slot_full[cb_wr_slot] &&
      ((prm_ten_bit || REDUCE != 0) ? cb_wr_en == 2'b01 : !cb_wr_tcol[0]));

  a_cl_slot_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cl_wr_valid |-> !cb_slot_full[cl_wr_slot]);

  // Reduced words leave from a queue of their own, beside window entries
  a_one_dest :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $onehot0(
      {win0_wr_valid, win1_wr_valid, cb_wr_valid && REDUCE == 0, cl_wr_valid}
  ));

  // ---------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ));

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awlen == 8'd0 &&
      m_axi_awsize == `KME_AXI_SIZE_32B && m_axi_awburst == `KME_AXI_BURST_INCR &&
      m_axi_awcache == `KME_AXI_CACHE && m_axi_awprot == `KME_AXI_PROT && !m_axi_awlock &&
      m_axi_awqos == 4'd0 && m_axi_awaddr[4:0] == 5'd0);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) m_axi_wvalid |-> m_axi_wlast);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_bvalid && m_axi_bready |-> writes_outstanding != 3'd0);

  a_writes_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) writes_outstanding <= 3'd4);

  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) FIELD == 0 || m_axi_bready);

  // Without the field path the write channels and field ports stay quiet
  a_no_field_quiet :
  assert property (@(posedge clk) FIELD != 0 || (!m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_bready && !fw_ready && !cl_wr_valid && writes_outstanding == 3'd0));

  // ---------------------------------------------------------------------------
  // Guard and slots
  // ---------------------------------------------------------------------------
  a_win0_claim_span :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win0_gd_claim |-> win0_gd_hi >= win0_gd_lo && win0_gd_hi - win0_gd_lo <= 9'd12);

  a_win1_claim_span :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win1_gd_claim |-> win1_gd_hi >= win1_gd_lo && win1_gd_hi - win1_gd_lo <= 9'd12);

  a_win0_restart_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win0_gd_restart |-> !win0_gd_claim && !win0_gd_land);

  a_win1_restart_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      win1_gd_restart |-> !win1_gd_claim && !win1_gd_land);

  a_fill_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_fill_done |-> !cb_slot_full[cb_fill_slot]);

  // ---------------------------------------------------------------------------
  // Stop and errors
  // ---------------------------------------------------------------------------
  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) err_valid |-> !err_seen);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      job_stop || err_seen |-> !win0_gd_land && !win1_gd_land && !cb_fill_done &&
      !win0_gd_claim && !win1_gd_claim && !win0_gd_restart && !win1_gd_restart);

  a_stop_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      (job_stop || err_seen) && !m_axi_awvalid |=> !m_axi_awvalid);

  a_stop_fw_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      FIELD != 0 && (job_stop || err_seen) && fw_valid |-> fw_ready);

  a_stop_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      (job_stop || err_seen) && (!m_axi_arvalid || m_axi_arready) |=> !m_axi_arvalid);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      idle |-> !m_axi_arvalid && !win0_wr_valid && !win1_wr_valid && !cb_wr_valid &&
      id_busy == '0 && !m_axi_awvalid && !m_axi_wvalid && writes_outstanding == 3'd0);

endmodule

bind kme_fetch kme_fetch_sva #(
    .FIELD (FIELD),
    .REDUCE(REDUCE)
) u_sva (.*);
