// =============================================================================
// kme_top.v : motion estimation engine top level
// =============================================================================
`include "kme_defs.vh"

module kme_top (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`KME_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [`KME_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [`KME_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [`KME_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,

    // AXI4 manager, read channels
    output wire [  `KME_AXI_ID_W-1:0] m_axi_arid,
    output wire [`KME_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arlock,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire [                3:0] m_axi_arqos,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `KME_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`KME_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // AXI4 manager, write channels
    output wire [  `KME_AXI_ID_W-1:0] m_axi_awid,
    output wire [`KME_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire [                3:0] m_axi_awqos,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`KME_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`KME_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `KME_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,

    // Result stream
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire                        m_axis_tlast,

    output wire irq
);

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire                       job_push;
  wire [     `KME_JOB_W-1:0] job_push_data;
  wire [                1:0] queue_level;
  wire                       abort_req;
  wire                       sts_busy;
  wire                       sts_draining;
  wire                       ev_done;
  wire                       ev_error;
  wire                       ev_aborted;
  wire                       ev_err_capture;
  wire [`KME_AXI_ADDR_W-1:0] ev_err_addr;
  wire [     `KME_SRC_W-1:0] ev_err_src;
  wire [                1:0] ev_err_resp;
  wire [               15:0] ev_err_tag;
  wire                       ev_job_end;
  wire [               15:0] ev_job_tag;
  wire [  `KME_STATUS_W-1:0] ev_job_status;

  wire                       job_clear;
  wire                       job_stop;
  wire [     `KME_JOB_W-1:0] job_active;

  wire                       search_ctu_valid;
  wire                       search_ctu_ready;
  wire [ `KME_CTU_IDX_W-1:0] search_ctu_col;
  wire [ `KME_CTU_IDX_W-1:0] search_ctu_row;
  wire                       search_ctu_row_first;
  wire                       search_ctu_row_last;
  wire                       search_ctu_last;

  wire                       fetch_idle;
  wire                       fetch_err_valid;
  wire [`KME_AXI_ADDR_W-1:0] fetch_err_addr;
  wire [     `KME_SRC_W-1:0] fetch_err_src;
  wire [                1:0] fetch_err_resp;
  wire                       search_idle;
  wire                       search_done;
  wire                       row_release;

  wire                       trl_valid;
  wire                       trl_ready;
  wire [               15:0] trl_tag;
  wire [  `KME_STATUS_W-1:0] trl_status;
  wire                       trl_sent;
  wire                       results_idle;
  wire                       pred_idle;
  wire                       engine_idle;

  // Window write and guard nets, one set per reference
  wire [                1:0] win_wr_valid;
  wire [                1:0] win_wr_ready;
  wire [`KME_RING_ROW_W-1:0] win_wr_row           [0:1];
  wire [`KME_RING_ROW_W-1:0] win_wr_count         [0:1];
  wire [    `KME_WORD_W-1:0] win_wr_word          [0:1];
  wire [                1:0] win_wr_en            [0:1];
  wire [ `KME_PAIR_BITS-1:0] win_wr_data          [0:1];
  wire [                1:0] win_gd_restart;
  wire [ `KME_CTU_IDX_W-1:0] win_gd_restart_band  [0:1];
  wire [    `KME_WORD_W-1:0] win_gd_restart_word  [0:1];
  wire [                1:0] win_gd_claim;
  wire [                1:0] win_gd_land;
  wire [                1:0] win_gd_release;
  wire [    `KME_WORD_W-1:0] win_gd_release_word  [0:1];
  wire [ `KME_CTU_IDX_W-1:0] win_gd_band          [0:1];
  wire [    `KME_WORD_W-1:0] win_gd_lo            [0:1];
  wire [    `KME_WORD_W-1:0] win_gd_mid           [0:1];
  wire [    `KME_WORD_W-1:0] win_gd_hi            [0:1];
  wire [                1:0] win_rd_valid;
  wire [                1:0] win_rd_ready;
  wire [      `KME_XE_W-1:0] win_rd_x             [0:1];
  wire [      `KME_YE_W-1:0] win_rd_y             [0:1];
  wire [                1:0] win_rd_use           [0:1];
  wire [     `KME_TAG_W-1:0] win_rd_tag           [0:1];
  wire [                1:0] win_rs_valid;
  wire [     `KME_TAG_W-1:0] win_rs_tag           [0:1];
  wire [ `KME_TILE_BITS-1:0] win_rs_tile          [0:1];

  // Current CTU buffer nets
  wire                       cb_wr_valid;
  wire                       cb_wr_ready;
  wire [                1:0] cb_wr_slot;
  wire [                5:0] cb_wr_row;
  wire [                1:0] cb_wr_tcol;
  wire [                1:0] cb_wr_en;
  wire [ `KME_PAIR_BITS-1:0] cb_wr_data;
  wire                       cb_fill_done;
  wire [                1:0] cb_fill_slot;
  wire                       cb_release_valid;
  wire [                1:0] cb_release_slot;
  wire [                3:0] cb_slot_full;
  wire                       cb_rd_valid;
  wire                       cb_rd_ready;
  wire [                1:0] cb_rd_slot;
  wire [                1:0] cb_rd_trow;
  wire [                1:0] cb_rd_tcol;
  wire [     `KME_TAG_W-1:0] cb_rd_tag;
  wire                       cb_rs_valid;
  wire [     `KME_TAG_W-1:0] cb_rs_tag;
  wire [ `KME_TILE_BITS-1:0] cb_rs_tile;

  // Search to results nets
  wire                       res_ctu_valid;
  wire                       res_ctu_ready;
  wire [   `KME_REC_IDX_W:0] res_ctu_nrec;
  wire                       res_done_valid;
  wire                       res_done_half;
  wire [ `KME_REC_IDX_W-1:0] res_done_index;
  wire [               11:0] res_done_block_x;
  wire [               11:0] res_done_block_y;
  wire                       res_done_ref;
  wire [    `KME_MV_X_W-1:0] res_done_mv_x;
  wire [    `KME_MV_Y_W-1:0] res_done_mv_y;
  wire [     `KME_SAD_W-1:0] res_done_sad;
  wire [    `KME_COST_W-1:0] res_done_cost;
  wire [    `KME_FLAG_W-1:0] res_done_flags;
  wire [    `KME_MV_X_W-1:0] res_done_pmv_x;
  wire [    `KME_MV_Y_W-1:0] res_done_pmv_y;

  // Predictor nets
  wire                       pctu_valid;
  wire                       pctu_ready;
  wire                       pctu_half;
  wire [ `KME_CTU_IDX_W-1:0] pctu_col;
  wire [ `KME_CTU_IDX_W-1:0] pctu_row;
  wire [                1:0] pctu_slot;
  wire                       pq_valid;
  wire                       pq_ready;
  wire                       pq_half;
  wire [                1:0] pq_slot;
  wire [               11:0] pq_block_x;
  wire [               11:0] pq_block_y;
  wire                       pq_ref;
  wire                       pa_valid;
  wire [    `KME_PRED_N-1:0] pa_avail;
  wire [    `KME_MV_X_W-1:0] pa_left_x;
  wire [    `KME_MV_Y_W-1:0] pa_left_y;
  wire [    `KME_MV_X_W-1:0] pa_above_x;
  wire [    `KME_MV_Y_W-1:0] pa_above_y;
  wire [    `KME_MV_X_W-1:0] pa_aright_x;
  wire [    `KME_MV_Y_W-1:0] pa_aright_y;
  wire [      `KME_FV_W-1:0] pa_coloc_x;
  wire [      `KME_FV_W-1:0] pa_coloc_y;
  wire [    `KME_MV_X_W-1:0] pa_pmv_x;
  wire [    `KME_MV_Y_W-1:0] pa_pmv_y;
  wire                       prt_valid;
  wire                       prt_ready;
  wire                       prt_half;
  wire                       prt_drop;

  // Vector field nets
  wire                       cl_wr_valid;
  wire [                1:0] cl_wr_slot;
  wire [                1:0] cl_wr_urow;
  wire [`KME_AXI_DATA_W-1:0] cl_wr_data;
  wire                       fw_valid;
  wire                       fw_ready;
  wire [ `KME_CTU_IDX_W-1:0] fw_col;
  wire [ `KME_CTU_IDX_W-1:0] fw_row;
  wire [                1:0] fw_urow;
  wire [`KME_AXI_STRB_W-1:0] fw_strb;
  wire [`KME_AXI_DATA_W-1:0] fw_data;

  // Field beats still held by the predictor unit keep the job from ending
  assign engine_idle = fetch_idle && pred_idle;

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  kme_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .job_push      (job_push),
      .job_push_data (job_push_data),
      .queue_level   (queue_level),
      .abort_req     (abort_req),
      .sts_busy      (sts_busy),
      .sts_draining  (sts_draining),
      .ev_done       (ev_done),
      .ev_error      (ev_error),
      .ev_aborted    (ev_aborted),
      .ev_err_capture(ev_err_capture),
      .ev_err_addr   (ev_err_addr),
      .ev_err_src    (ev_err_src),
      .ev_err_resp   (ev_err_resp),
      .ev_err_tag    (ev_err_tag),
      .ev_job_end    (ev_job_end),
      .ev_job_tag    (ev_job_tag),
      .ev_job_status (ev_job_status),
      .irq           (irq)
  );

  kme_job_ctrl u_job_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_push            (job_push),
      .job_push_data       (job_push_data),
      .queue_level         (queue_level),
      .abort_req           (abort_req),
      .end_flush           (1'b0),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .job_active          (job_active),
      .search_ctu_valid    (search_ctu_valid),
      .search_ctu_ready    (search_ctu_ready),
      .search_ctu_col      (search_ctu_col),
      .search_ctu_row      (search_ctu_row),
      .search_ctu_row_first(search_ctu_row_first),
      .search_ctu_row_last (search_ctu_row_last),
      .search_ctu_last     (search_ctu_last),
      .fetch_idle          (engine_idle),
      .fetch_err_valid     (fetch_err_valid),
      .fetch_err_addr      (fetch_err_addr),
      .fetch_err_src       (fetch_err_src),
      .fetch_err_resp      (fetch_err_resp),
      .search_idle         (search_idle),
      .search_done         (search_done),
      .trl_valid           (trl_valid),
      .trl_ready           (trl_ready),
      .trl_tag             (trl_tag),
      .trl_status          (trl_status),
      .trl_sent            (trl_sent),
      .sts_busy            (sts_busy),
      .sts_draining        (sts_draining),
      .ev_done             (ev_done),
      .ev_error            (ev_error),
      .ev_aborted          (ev_aborted),
      .ev_err_capture      (ev_err_capture),
      .ev_err_addr         (ev_err_addr),
      .ev_err_src          (ev_err_src),
      .ev_err_resp         (ev_err_resp),
      .ev_err_tag          (ev_err_tag),
      .ev_job_end          (ev_job_end),
      .ev_job_tag          (ev_job_tag),
      .ev_job_status       (ev_job_status)
  );

  // ---------------------------------------------------------------------------
  // Fetch engine
  // ---------------------------------------------------------------------------
  kme_fetch u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_cur_base        (job_active[`KME_J_CUR_BASE]),
      .prm_ref0_base       (job_active[`KME_J_REF0_BASE]),
      .prm_ref1_base       (job_active[`KME_J_REF1_BASE]),
      .prm_pitch           (job_active[`KME_J_PITCH]),
      .prm_width           (job_active[`KME_J_WIDTH]),
      .prm_height          (job_active[`KME_J_HEIGHT]),
      .prm_cur_width       (job_active[`KME_J_WIDTH]),
      .prm_cur_height      (job_active[`KME_J_HEIGHT]),
      .prm_ref_pitch       (job_active[`KME_J_PITCH]),
      .prm_no_ref          (1'b0),
      .prm_range_x         (job_active[`KME_J_RX]),
      .prm_range_y         (job_active[`KME_J_RY]),
      .prm_two_ref         (job_active[`KME_J_TWO_REF]),
      .prm_ten_bit         (job_active[`KME_J_TEN_BIT]),
      .prm_rd_limit        (job_active[`KME_J_RD_LIMIT]),
      .prm_frd_base        (job_active[`KME_J_FRD_BASE]),
      .prm_fwr_base        (job_active[`KME_J_FWR_BASE]),
      .prm_field_pitch     (job_active[`KME_J_FIELD_PITCH]),
      .prm_coloc           (job_active[`KME_J_COLOC]),
      .prm_field_wr        (job_active[`KME_J_FIELD_WR]),
      .row_release         (row_release),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arlock        (m_axi_arlock),
      .m_axi_arcache       (m_axi_arcache),
      .m_axi_arprot        (m_axi_arprot),
      .m_axi_arqos         (m_axi_arqos),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awlock        (m_axi_awlock),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awqos         (m_axi_awqos),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .win0_wr_valid       (win_wr_valid[0]),
      .win0_wr_ready       (win_wr_ready[0]),
      .win0_wr_row         (win_wr_row[0]),
      .win0_wr_count       (win_wr_count[0]),
      .win0_wr_word        (win_wr_word[0]),
      .win0_wr_en          (win_wr_en[0]),
      .win0_wr_data        (win_wr_data[0]),
      .win0_gd_restart     (win_gd_restart[0]),
      .win0_gd_restart_band(win_gd_restart_band[0]),
      .win0_gd_restart_word(win_gd_restart_word[0]),
      .win0_gd_claim       (win_gd_claim[0]),
      .win0_gd_land        (win_gd_land[0]),
      .win0_gd_lo          (win_gd_lo[0]),
      .win0_gd_hi          (win_gd_hi[0]),
      .win1_wr_valid       (win_wr_valid[1]),
      .win1_wr_ready       (win_wr_ready[1]),
      .win1_wr_row         (win_wr_row[1]),
      .win1_wr_count       (win_wr_count[1]),
      .win1_wr_word        (win_wr_word[1]),
      .win1_wr_en          (win_wr_en[1]),
      .win1_wr_data        (win_wr_data[1]),
      .win1_gd_restart     (win_gd_restart[1]),
      .win1_gd_restart_band(win_gd_restart_band[1]),
      .win1_gd_restart_word(win_gd_restart_word[1]),
      .win1_gd_claim       (win_gd_claim[1]),
      .win1_gd_land        (win_gd_land[1]),
      .win1_gd_lo          (win_gd_lo[1]),
      .win1_gd_hi          (win_gd_hi[1]),
      .cb_wr_valid         (cb_wr_valid),
      .cb_wr_ready         (cb_wr_ready),
      .cb_wr_slot          (cb_wr_slot),
      .cb_wr_row           (cb_wr_row),
      .cb_wr_tcol          (cb_wr_tcol),
      .cb_wr_en            (cb_wr_en),
      .cb_wr_data          (cb_wr_data),
      .cb_fill_done        (cb_fill_done),
      .cb_fill_slot        (cb_fill_slot),
      .cb_slot_full        (cb_slot_full),
      .cl_wr_valid         (cl_wr_valid),
      .cl_wr_slot          (cl_wr_slot),
      .cl_wr_urow          (cl_wr_urow),
      .cl_wr_data          (cl_wr_data),
      .fw_valid            (fw_valid),
      .fw_ready            (fw_ready),
      .fw_col              (fw_col),
      .fw_row              (fw_row),
      .fw_urow             (fw_urow),
      .fw_strb             (fw_strb),
      .fw_data             (fw_data),
      .err_valid           (fetch_err_valid),
      .err_addr            (fetch_err_addr),
      .err_src             (fetch_err_src),
      .err_resp            (fetch_err_resp),
      .idle                (fetch_idle)
  );

  // ---------------------------------------------------------------------------
  // Window memory, one ring per reference
  // ---------------------------------------------------------------------------
  genvar ref_index;
  generate
    for (ref_index = 0; ref_index < 2; ref_index = ref_index + 1) begin : g_window
      kme_window u_window (
          .clk            (clk),
          .rst_n          (rst_n),
          .job_clear      (job_clear),
          .wr_valid       (win_wr_valid[ref_index]),
          .wr_ready       (win_wr_ready[ref_index]),
          .wr_row         (win_wr_row[ref_index]),
          .wr_count       (win_wr_count[ref_index]),
          .wr_word        (win_wr_word[ref_index]),
          .wr_en          (win_wr_en[ref_index]),
          .wr_data        (win_wr_data[ref_index]),
          .gd_restart     (win_gd_restart[ref_index]),
          .gd_restart_band(win_gd_restart_band[ref_index]),
          .gd_restart_word(win_gd_restart_word[ref_index]),
          .gd_claim       (win_gd_claim[ref_index]),
          .gd_land        (win_gd_land[ref_index]),
          .gd_release     (win_gd_release[ref_index]),
          .gd_release_word(win_gd_release_word[ref_index]),
          .gd_band        (win_gd_band[ref_index]),
          .gd_lo          (win_gd_lo[ref_index]),
          .gd_mid         (win_gd_mid[ref_index]),
          .gd_hi          (win_gd_hi[ref_index]),
          .rd_valid       (win_rd_valid[ref_index]),
          .rd_ready       (win_rd_ready[ref_index]),
          .rd_x           (win_rd_x[ref_index]),
          .rd_y           (win_rd_y[ref_index]),
          .rd_use         (win_rd_use[ref_index]),
          .rd_tag         (win_rd_tag[ref_index]),
          .rs_valid       (win_rs_valid[ref_index]),
          .rs_tag         (win_rs_tag[ref_index]),
          .rs_tile        (win_rs_tile[ref_index])
      );
    end
  endgenerate

  kme_cur_buf u_cur_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .wr_valid     (cb_wr_valid),
      .wr_ready     (cb_wr_ready),
      .wr_slot      (cb_wr_slot),
      .wr_row       (cb_wr_row),
      .wr_tcol      (cb_wr_tcol),
      .wr_en        (cb_wr_en),
      .wr_data      (cb_wr_data),
      .fill_done    (cb_fill_done),
      .fill_slot    (cb_fill_slot),
      .release_valid(cb_release_valid),
      .release_slot (cb_release_slot),
      .slot_full    (cb_slot_full),
      .rd_valid     (cb_rd_valid),
      .rd_ready     (cb_rd_ready),
      .rd_slot      (cb_rd_slot),
      .rd_trow      (cb_rd_trow),
      .rd_tcol      (cb_rd_tcol),
      .rd_tag       (cb_rd_tag),
      .rs_valid     (cb_rs_valid),
      .rs_tag       (cb_rs_tag),
      .rs_tile      (cb_rs_tile)
  );

  // ---------------------------------------------------------------------------
  // Search controller with its contexts, reuse registers and SAD array
  // ---------------------------------------------------------------------------
  kme_search u_search (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_width           (job_active[`KME_J_WIDTH]),
      .prm_height          (job_active[`KME_J_HEIGHT]),
      .prm_block           (job_active[`KME_J_BLOCK]),
      .prm_two_ref         (job_active[`KME_J_TWO_REF]),
      .prm_range_x         (job_active[`KME_J_RX]),
      .prm_range_y         (job_active[`KME_J_RY]),
      .prm_cap             (job_active[`KME_J_CAP]),
      .prm_early           (job_active[`KME_J_EARLY]),
      .prm_cost_table      (job_active[`KME_J_COST]),
      .prm_spatial         (job_active[`KME_J_SPATIAL]),
      .prm_coloc           (job_active[`KME_J_COLOC]),
      .prm_no_ref          (1'b0),
      .ctu_valid           (search_ctu_valid),
      .ctu_ready           (search_ctu_ready),
      .ctu_col             (search_ctu_col),
      .ctu_row             (search_ctu_row),
      .ctu_row_first       (search_ctu_row_first),
      .ctu_row_last        (search_ctu_row_last),
      .ctu_last            (search_ctu_last),
      .cb_slot_full        (cb_slot_full),
      .cb_release_valid    (cb_release_valid),
      .cb_release_slot     (cb_release_slot),
      .cb_rd_valid         (cb_rd_valid),
      .cb_rd_ready         (cb_rd_ready),
      .cb_rd_slot          (cb_rd_slot),
      .cb_rd_trow          (cb_rd_trow),
      .cb_rd_tcol          (cb_rd_tcol),
      .cb_rd_tag           (cb_rd_tag),
      .cb_rs_valid         (cb_rs_valid),
      .cb_rs_tag           (cb_rs_tag),
      .cb_rs_tile          (cb_rs_tile),
      .win0_gd_band        (win_gd_band[0]),
      .win0_gd_mid         (win_gd_mid[0]),
      .win0_gd_release     (win_gd_release[0]),
      .win0_gd_release_word(win_gd_release_word[0]),
      .win0_rd_valid       (win_rd_valid[0]),
      .win0_rd_ready       (win_rd_ready[0]),
      .win0_rd_x           (win_rd_x[0]),
      .win0_rd_y           (win_rd_y[0]),
      .win0_rd_use         (win_rd_use[0]),
      .win0_rd_tag         (win_rd_tag[0]),
      .win0_rs_valid       (win_rs_valid[0]),
      .win0_rs_tag         (win_rs_tag[0]),
      .win0_rs_tile        (win_rs_tile[0]),
      .win1_gd_band        (win_gd_band[1]),
      .win1_gd_mid         (win_gd_mid[1]),
      .win1_gd_release     (win_gd_release[1]),
      .win1_gd_release_word(win_gd_release_word[1]),
      .win1_rd_valid       (win_rd_valid[1]),
      .win1_rd_ready       (win_rd_ready[1]),
      .win1_rd_x           (win_rd_x[1]),
      .win1_rd_y           (win_rd_y[1]),
      .win1_rd_use         (win_rd_use[1]),
      .win1_rd_tag         (win_rd_tag[1]),
      .win1_rs_valid       (win_rs_valid[1]),
      .win1_rs_tag         (win_rs_tag[1]),
      .win1_rs_tile        (win_rs_tile[1]),
      .row_release         (row_release),
      .res_ctu_valid       (res_ctu_valid),
      .res_ctu_ready       (res_ctu_ready),
      .res_ctu_nrec        (res_ctu_nrec),
      .res_done_valid      (res_done_valid),
      .res_done_half       (res_done_half),
      .res_done_index      (res_done_index),
      .res_done_block_x    (res_done_block_x),
      .res_done_block_y    (res_done_block_y),
      .res_done_ref        (res_done_ref),
      .res_done_mv_x       (res_done_mv_x),
      .res_done_mv_y       (res_done_mv_y),
      .res_done_sad        (res_done_sad),
      .res_done_cost       (res_done_cost),
      .res_done_flags      (res_done_flags),
      .res_done_pmv_x      (res_done_pmv_x),
      .res_done_pmv_y      (res_done_pmv_y),
      .pctu_valid          (pctu_valid),
      .pctu_ready          (pctu_ready),
      .pctu_half           (pctu_half),
      .pctu_col            (pctu_col),
      .pctu_row            (pctu_row),
      .pctu_slot           (pctu_slot),
      .pq_valid            (pq_valid),
      .pq_ready            (pq_ready),
      .pq_half             (pq_half),
      .pq_slot             (pq_slot),
      .pq_block_x          (pq_block_x),
      .pq_block_y          (pq_block_y),
      .pq_ref              (pq_ref),
      .pa_valid            (pa_valid),
      .pa_avail            (pa_avail),
      .pa_left_x           (pa_left_x),
      .pa_left_y           (pa_left_y),
      .pa_above_x          (pa_above_x),
      .pa_above_y          (pa_above_y),
      .pa_aright_x         (pa_aright_x),
      .pa_aright_y         (pa_aright_y),
      .pa_coloc_x          (pa_coloc_x),
      .pa_coloc_y          (pa_coloc_y),
      .pa_pmv_x            (pa_pmv_x),
      .pa_pmv_y            (pa_pmv_y),
      .prt_valid           (prt_valid),
      .prt_ready           (prt_ready),
      .prt_half            (prt_half),
      .prt_drop            (prt_drop),
      .idle                (search_idle),
      .done                (search_done)
  );

  // ---------------------------------------------------------------------------
  // Predictors and field write data
  // ---------------------------------------------------------------------------
  kme_pred u_pred (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_clear   (job_clear),
      .job_stop    (job_stop),
      .prm_width   (job_active[`KME_J_WIDTH]),
      .prm_height  (job_active[`KME_J_HEIGHT]),
      .prm_block   (job_active[`KME_J_BLOCK]),
      .prm_two_ref (job_active[`KME_J_TWO_REF]),
      .prm_spatial (job_active[`KME_J_SPATIAL]),
      .prm_coloc   (job_active[`KME_J_COLOC]),
      .prm_field_wr(job_active[`KME_J_FIELD_WR]),
      .ctu_valid   (pctu_valid),
      .ctu_ready   (pctu_ready),
      .ctu_half    (pctu_half),
      .ctu_col     (pctu_col),
      .ctu_row     (pctu_row),
      .ctu_slot    (pctu_slot),
      .q_valid     (pq_valid),
      .q_ready     (pq_ready),
      .q_half      (pq_half),
      .q_slot      (pq_slot),
      .q_block_x   (pq_block_x),
      .q_block_y   (pq_block_y),
      .q_ref       (pq_ref),
      .a_valid     (pa_valid),
      .a_avail     (pa_avail),
      .a_left_x    (pa_left_x),
      .a_left_y    (pa_left_y),
      .a_above_x   (pa_above_x),
      .a_above_y   (pa_above_y),
      .a_aright_x  (pa_aright_x),
      .a_aright_y  (pa_aright_y),
      .a_coloc_x   (pa_coloc_x),
      .a_coloc_y   (pa_coloc_y),
      .a_pmv_x     (pa_pmv_x),
      .a_pmv_y     (pa_pmv_y),
      .f_valid     (res_done_valid),
      .f_half      (res_done_half),
      .f_block_x   (res_done_block_x),
      .f_block_y   (res_done_block_y),
      .f_ref       (res_done_ref),
      .f_mv_x      (res_done_mv_x),
      .f_mv_y      (res_done_mv_y),
      .rt_valid    (prt_valid),
      .rt_ready    (prt_ready),
      .rt_half     (prt_half),
      .rt_drop     (prt_drop),
      .cl_wr_valid (cl_wr_valid),
      .cl_wr_slot  (cl_wr_slot),
      .cl_wr_urow  (cl_wr_urow),
      .cl_wr_data  (cl_wr_data),
      .fw_valid    (fw_valid),
      .fw_ready    (fw_ready),
      .fw_col      (fw_col),
      .fw_row      (fw_row),
      .fw_urow     (fw_urow),
      .fw_strb     (fw_strb),
      .fw_data     (fw_data),
      .idle        (pred_idle)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  kme_results u_results (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .prm_tag      (job_active[`KME_J_TAG]),
      .prm_block    (job_active[`KME_J_BLOCK]),
      .ctu_valid    (res_ctu_valid),
      .ctu_ready    (res_ctu_ready),
      .ctu_nrec     (res_ctu_nrec),
      .done_valid   (res_done_valid),
      .done_half    (res_done_half),
      .done_index   (res_done_index),
      .done_block_x (res_done_block_x),
      .done_block_y (res_done_block_y),
      .done_ref     (res_done_ref),
      .done_mv_x    (res_done_mv_x),
      .done_mv_y    (res_done_mv_y),
      .done_sad     (res_done_sad),
      .done_cost    (res_done_cost),
      .done_flags   (res_done_flags),
      .done_pmv_x   (res_done_pmv_x),
      .done_pmv_y   (res_done_pmv_y),
      .trl_valid    (trl_valid),
      .trl_ready    (trl_ready),
      .trl_tag      (trl_tag),
      .trl_status   (trl_status),
      .trl_sent     (trl_sent),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .idle         (results_idle)
  );

endmodule
