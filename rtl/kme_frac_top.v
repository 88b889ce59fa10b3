// =============================================================================
// kme_frac_top.v : fractional refinement engine top level
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_top (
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

    // AXI4 manager, read channels only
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

    // Integer engine records in
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,
    input  wire [`KME_AXIS_DATA_W-1:0] s_axis_tdata,
    input  wire                        s_axis_tlast,

    // Refined records out
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire                        m_axis_tlast,

    output wire irq
);
  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire                            job_push;
  wire [         `KME_FJOB_W-1:0] job_push_data;
  wire [                     1:0] queue_level;
  wire                            abort_req;
  wire                            sts_busy;
  wire                            sts_draining;
  wire                            ev_done;
  wire                            ev_error;
  wire                            ev_aborted;
  wire                            ev_err_capture;
  wire [     `KME_AXI_ADDR_W-1:0] ev_err_addr;
  wire [          `KME_SRC_W-1:0] ev_err_src;
  wire [                     1:0] ev_err_resp;
  wire [                    15:0] ev_err_tag;
  wire                            ev_job_end;
  wire [                    15:0] ev_job_tag;
  wire [       `KME_STATUS_W-1:0] ev_job_status;

  wire                            job_clear;
  wire                            job_stop;
  wire [         `KME_FJOB_W-1:0] job_active;

  wire                            ctu_valid;
  wire                            ctu_ready;
  wire [      `KME_CTU_IDX_W-1:0] ctu_col;
  wire [      `KME_CTU_IDX_W-1:0] ctu_row;
  wire                            ctu_row_first;
  wire                            ctu_row_last;
  wire                            ctu_last;

  wire                            fetch_idle;
  wire                            fetch_err_valid;
  wire [     `KME_AXI_ADDR_W-1:0] fetch_err_addr;
  wire [          `KME_SRC_W-1:0] fetch_err_src;
  wire [                     1:0] fetch_err_resp;
  wire                            seq_idle;
  wire                            seq_done;
  wire                            row_release;

  wire                            err_valid;
  wire [     `KME_AXI_ADDR_W-1:0] err_addr;
  wire [          `KME_SRC_W-1:0] err_src;
  wire [                     1:0] err_resp;
  wire                            search_done;

  wire                            trl_valid;
  wire                            trl_ready;
  wire [                    15:0] trl_tag;
  wire [       `KME_STATUS_W-1:0] trl_status;
  wire                            trl_sent;
  wire                            results_idle;

  // Record input nets
  wire                            blk_valid;
  wire                            blk_ready;
  wire [                    11:0] blk_x;
  wire [                    11:0] blk_y;
  wire [       2*`KME_MV_X_W-1:0] blk_mv_x;
  wire [       2*`KME_MV_Y_W-1:0] blk_mv_y;
  wire [       2*`KME_MV_X_W-1:0] blk_pmv_x;
  wire [       2*`KME_MV_Y_W-1:0] blk_pmv_y;
  wire [       2*`KME_FLAG_W-1:0] blk_flags;
  wire                            in_done;
  wire                            in_err_valid;
  wire [    `KME_FRAC_CODE_W-1:0] in_err_code;
  wire [                    31:0] in_err_index;
  wire                            in_flush;
  wire [                    31:0] in_dropped;

  // Window write and guard nets, one set per reference
  wire [                     1:0] win_wr_valid;
  wire [                     1:0] win_wr_ready;
  wire [     `KME_RING_ROW_W-1:0] win_wr_row         [0:1];
  wire [     `KME_RING_ROW_W-1:0] win_wr_count       [0:1];
  wire [         `KME_WORD_W-1:0] win_wr_word        [0:1];
  wire [                     1:0] win_wr_en          [0:1];
  wire [      `KME_PAIR_BITS-1:0] win_wr_data        [0:1];
  wire [                     1:0] win_gd_restart;
  wire [      `KME_CTU_IDX_W-1:0] win_gd_restart_band[0:1];
  wire [         `KME_WORD_W-1:0] win_gd_restart_word[0:1];
  wire [                     1:0] win_gd_claim;
  wire [                     1:0] win_gd_land;
  wire [                     1:0] win_gd_release;
  wire [         `KME_WORD_W-1:0] win_gd_release_word[0:1];
  wire [      `KME_CTU_IDX_W-1:0] win_gd_band        [0:1];
  wire [         `KME_WORD_W-1:0] win_gd_lo          [0:1];
  wire [         `KME_WORD_W-1:0] win_gd_mid         [0:1];
  wire [         `KME_WORD_W-1:0] win_gd_hi          [0:1];
  wire [                     1:0] win_rd_valid;
  wire [                     1:0] win_rd_ready;
  wire [           `KME_XE_W-1:0] win_rd_x           [0:1];
  wire [           `KME_YE_W-1:0] win_rd_y           [0:1];
  wire [                     1:0] win_rd_use         [0:1];
  wire [          `KME_TAG_W-1:0] win_rd_tag         [0:1];
  wire [                     1:0] win_rs_valid;
  wire [          `KME_TAG_W-1:0] win_rs_tag         [0:1];
  wire [      `KME_TILE_BITS-1:0] win_rs_tile        [0:1];

  // Current CTU buffer nets
  wire                            cb_wr_valid;
  wire                            cb_wr_ready;
  wire [                     1:0] cb_wr_slot;
  wire [                     5:0] cb_wr_row;
  wire [                     1:0] cb_wr_tcol;
  wire [                     1:0] cb_wr_en;
  wire [      `KME_PAIR_BITS-1:0] cb_wr_data;
  wire                            cb_fill_done;
  wire [                     1:0] cb_fill_slot;
  wire                            cb_release_valid;
  wire [                     1:0] cb_release_slot;
  wire [                     3:0] cb_slot_full;
  wire                            cb_rd_valid;
  wire                            cb_rd_ready;
  wire [                     1:0] cb_rd_slot;
  wire [                     1:0] cb_rd_trow;
  wire [                     1:0] cb_rd_tcol;
  wire [          `KME_TAG_W-1:0] cb_rd_tag;
  wire                            cb_rs_valid;
  wire [          `KME_TAG_W-1:0] cb_rs_tag;
  wire [      `KME_TILE_BITS-1:0] cb_rs_tile;

  // Slot nets from the sequencer to the lanes
  wire                            ln_slot;
  wire                            ln_first;
  wire                            ln_last;
  wire                            ln_round_end;
  wire                            ln_final;
  wire [    `KME_FRAC_CAND_W-1:0] ln_cand;
  wire [                     1:0] ln_quad;
  wire [                     7:0] ln_row_mask;
  wire [                     1:0] ln_eval;
  wire [   2*`KME_FRAC_OFS_W-1:0] ln_dx;
  wire [   2*`KME_FRAC_OFS_W-1:0] ln_dy;
  wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_x;
  wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_y;
  wire [2*`KME_FRAC_BASE_X_W-1:0] ln_base_x;
  wire [2*`KME_FRAC_BASE_Y_W-1:0] ln_base_y;

  // Decision and final-pass nets
  wire [                     1:0] dec_valid;
  wire [  2*`KME_FRAC_CAND_W-1:0] dec_cand;
  wire [   2*`KME_FRAC_OFS_W-1:0] dec_dx;
  wire [   2*`KME_FRAC_OFS_W-1:0] dec_dy;
  wire [  2*`KME_FRAC_SATD_W-1:0] dec_satd;
  wire [  2*`KME_FRAC_COST_W-1:0] dec_cost;
  wire [ 2*`KME_FRAC_VCOST_W-1:0] dec_vcost;
  wire [                     1:0] fin_valid;
  wire [                     1:0] fin_first;
  wire [                     1:0] fin_last;
  wire [  `KME_FRAC_INT_BITS-1:0] fin_int            [0:1];
  wire [  `KME_FRAC_PIX_BITS-1:0] fin_cur            [0:1];
  wire [                     7:0] fin_row_mask       [0:1];
  wire [  `KME_FRAC_BVCOST_W-1:0] bi_vcost;
  wire                            bi_valid;
  wire [    `KME_FRAC_SATD_W-1:0] bi_satd;
  wire [    `KME_FRAC_COST_W-1:0] bi_cost;

  // Record nets from the sequencer to the results unit
  wire                            rec_valid;
  wire                            rec_bi;
  wire                            rec_ref;
  wire [                    11:0] rec_block_x;
  wire [                    11:0] rec_block_y;
  wire [   `KME_FRAC_QMV_X_W-1:0] rec_mv_x;
  wire [   `KME_FRAC_QMV_Y_W-1:0] rec_mv_y;
  wire [    `KME_FRAC_SATD_W-1:0] rec_satd;
  wire [    `KME_FRAC_COST_W-1:0] rec_cost;
  wire [         `KME_FLAG_W-1:0] rec_flags;
  wire                            rec_fedge;
  wire                            rec_free;

  // ---------------------------------------------------------------------------
  // Job end and errors
  // ---------------------------------------------------------------------------
  // A read error and an input failure in one cycle report the read error.
  assign err_valid = fetch_err_valid | in_err_valid;
  assign err_addr    = fetch_err_valid ? fetch_err_addr : {{(`KME_AXI_ADDR_W - 32) {1'b0}}, in_err_index};
  assign err_src = fetch_err_valid ? fetch_err_src : `KME_SRC_INPUT;
  assign err_resp = fetch_err_valid ? fetch_err_resp : `KME_RESP_OKAY;
  assign search_done = seq_done & in_done;

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  kme_frac_regs u_regs (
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
      .in_err_code   (in_err_code),
      .in_dropped    (in_dropped),
      .irq           (irq)
  );

  kme_job_ctrl #(
      .JOB_W     (`KME_FJOB_W),
      .TAG_LSB   (`KME_FJ_TAG_LSB),
      .WIDTH_LSB (`KME_FJ_WIDTH_LSB),
      .HEIGHT_LSB(`KME_FJ_HEIGHT_LSB)
  ) u_job_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_push            (job_push),
      .job_push_data       (job_push_data),
      .queue_level         (queue_level),
      .abort_req           (abort_req),
      .end_flush           (in_flush),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .job_active          (job_active),
      .search_ctu_valid    (ctu_valid),
      .search_ctu_ready    (ctu_ready),
      .search_ctu_col      (ctu_col),
      .search_ctu_row      (ctu_row),
      .search_ctu_row_first(ctu_row_first),
      .search_ctu_row_last (ctu_row_last),
      .search_ctu_last     (ctu_last),
      .fetch_idle          (fetch_idle),
      .fetch_err_valid     (err_valid),
      .fetch_err_addr      (err_addr),
      .fetch_err_src       (err_src),
      .fetch_err_resp      (err_resp),
      .search_idle         (seq_idle),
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
  // Record input
  // ---------------------------------------------------------------------------
  kme_frac_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .job_stop     (job_stop),
      .prm_in_tag   (job_active[`KME_FJ_IN_TAG]),
      .prm_width    (job_active[`KME_FJ_WIDTH]),
      .prm_height   (job_active[`KME_FJ_HEIGHT]),
      .prm_block    (job_active[`KME_FJ_BLOCK]),
      .prm_two_ref  (job_active[`KME_FJ_TWO_REF]),
      .prm_range_x  (job_active[`KME_FJ_RX]),
      .prm_range_y  (job_active[`KME_FJ_RY]),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .blk_valid    (blk_valid),
      .blk_ready    (blk_ready),
      .blk_x        (blk_x),
      .blk_y        (blk_y),
      .blk_mv_x     (blk_mv_x),
      .blk_mv_y     (blk_mv_y),
      .blk_pmv_x    (blk_pmv_x),
      .blk_pmv_y    (blk_pmv_y),
      .blk_flags    (blk_flags),
      .in_done      (in_done),
      .in_err_valid (in_err_valid),
      .in_err_code  (in_err_code),
      .in_err_index (in_err_index),
      .in_flush     (in_flush),
      .dropped      (in_dropped)
  );

  // ---------------------------------------------------------------------------
  // Fetch engine, read side only
  // ---------------------------------------------------------------------------
  // The field path is removed by FIELD = 0, so its ports are left open.
  kme_fetch #(
      .FIELD(0)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_cur_base        (job_active[`KME_FJ_CUR_BASE]),
      .prm_ref0_base       (job_active[`KME_FJ_REF0_BASE]),
      .prm_ref1_base       (job_active[`KME_FJ_REF1_BASE]),
      .prm_pitch           (job_active[`KME_FJ_PITCH]),
      .prm_width           (job_active[`KME_FJ_WIDTH]),
      .prm_height          (job_active[`KME_FJ_HEIGHT]),
      .prm_cur_width       (job_active[`KME_FJ_WIDTH]),
      .prm_cur_height      (job_active[`KME_FJ_HEIGHT]),
      .prm_ref_pitch       (job_active[`KME_FJ_PITCH]),
      .prm_no_ref          (1'b0),
      .prm_range_x         (job_active[`KME_FJ_RX]),
      .prm_range_y         (job_active[`KME_FJ_RY]),
      .prm_two_ref         (job_active[`KME_FJ_TWO_REF]),
      .prm_ten_bit         (job_active[`KME_FJ_TEN_BIT]),
      .prm_rd_limit        (job_active[`KME_FJ_RD_LIMIT]),
      .prm_frd_base        (),
      .prm_fwr_base        (),
      .prm_field_pitch     (),
      .prm_coloc           (),
      .prm_field_wr        (),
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
      .m_axi_awid          (),
      .m_axi_awaddr        (),
      .m_axi_awlen         (),
      .m_axi_awsize        (),
      .m_axi_awburst       (),
      .m_axi_awlock        (),
      .m_axi_awcache       (),
      .m_axi_awprot        (),
      .m_axi_awqos         (),
      .m_axi_awvalid       (),
      .m_axi_awready       (),
      .m_axi_wdata         (),
      .m_axi_wstrb         (),
      .m_axi_wlast         (),
      .m_axi_wvalid        (),
      .m_axi_wready        (),
      .m_axi_bid           (),
      .m_axi_bresp         (),
      .m_axi_bvalid        (),
      .m_axi_bready        (),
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
      .cl_wr_valid         (),
      .cl_wr_slot          (),
      .cl_wr_urow          (),
      .cl_wr_data          (),
      .fw_valid            (),
      .fw_ready            (),
      .fw_col              (),
      .fw_row              (),
      .fw_urow             (),
      .fw_strb             (),
      .fw_data             (),
      .err_valid           (fetch_err_valid),
      .err_addr            (fetch_err_addr),
      .err_src             (fetch_err_src),
      .err_resp            (fetch_err_resp),
      .idle                (fetch_idle)
  );

  // ---------------------------------------------------------------------------
  // Window memory, one ring per reference, and the current CTU buffer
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
  // Sequencer
  // ---------------------------------------------------------------------------
  kme_frac_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_width           (job_active[`KME_FJ_WIDTH]),
      .prm_height          (job_active[`KME_FJ_HEIGHT]),
      .prm_block           (job_active[`KME_FJ_BLOCK]),
      .prm_two_ref         (job_active[`KME_FJ_TWO_REF]),
      .prm_range_x         (job_active[`KME_FJ_RX]),
      .prm_range_y         (job_active[`KME_FJ_RY]),
      .ctu_valid           (ctu_valid),
      .ctu_ready           (ctu_ready),
      .ctu_col             (ctu_col),
      .ctu_row             (ctu_row),
      .ctu_row_first       (ctu_row_first),
      .ctu_row_last        (ctu_row_last),
      .ctu_last            (ctu_last),
      .blk_valid           (blk_valid),
      .blk_ready           (blk_ready),
      .blk_x               (blk_x),
      .blk_y               (blk_y),
      .blk_mv_x            (blk_mv_x),
      .blk_mv_y            (blk_mv_y),
      .blk_pmv_x           (blk_pmv_x),
      .blk_pmv_y           (blk_pmv_y),
      .blk_flags           (blk_flags),
      .cb_slot_full        (cb_slot_full),
      .cb_release_valid    (cb_release_valid),
      .cb_release_slot     (cb_release_slot),
      .cb_rd_valid         (cb_rd_valid),
      .cb_rd_ready         (cb_rd_ready),
      .cb_rd_slot          (cb_rd_slot),
      .cb_rd_trow          (cb_rd_trow),
      .cb_rd_tcol          (cb_rd_tcol),
      .cb_rd_tag           (cb_rd_tag),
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
      .row_release         (row_release),
      .ln_slot             (ln_slot),
      .ln_first            (ln_first),
      .ln_last             (ln_last),
      .ln_round_end        (ln_round_end),
      .ln_final            (ln_final),
      .ln_cand             (ln_cand),
      .ln_quad             (ln_quad),
      .ln_row_mask         (ln_row_mask),
      .ln_eval             (ln_eval),
      .ln_dx               (ln_dx),
      .ln_dy               (ln_dy),
      .ln_sel_x            (ln_sel_x),
      .ln_sel_y            (ln_sel_y),
      .ln_base_x           (ln_base_x),
      .ln_base_y           (ln_base_y),
      .dec_valid           (dec_valid),
      .dec_cand            (dec_cand),
      .dec_dx              (dec_dx),
      .dec_dy              (dec_dy),
      .dec_satd            (dec_satd),
      .dec_cost            (dec_cost),
      .dec_vcost           (dec_vcost),
      .bi_vcost            (bi_vcost),
      .bi_valid            (bi_valid),
      .bi_satd             (bi_satd),
      .bi_cost             (bi_cost),
      .rec_valid           (rec_valid),
      .rec_bi              (rec_bi),
      .rec_ref             (rec_ref),
      .rec_block_x         (rec_block_x),
      .rec_block_y         (rec_block_y),
      .rec_mv_x            (rec_mv_x),
      .rec_mv_y            (rec_mv_y),
      .rec_satd            (rec_satd),
      .rec_cost            (rec_cost),
      .rec_flags           (rec_flags),
      .rec_fedge           (rec_fedge),
      .rec_free            (rec_free),
      .idle                (seq_idle),
      .done                (seq_done)
  );

  // ---------------------------------------------------------------------------
  // Refinement lanes, one per reference
  // ---------------------------------------------------------------------------
  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < 2; lane_index = lane_index + 1) begin : g_lane
      kme_frac_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .job_clear     (job_clear),
          .prm_ten_bit   (job_active[`KME_FJ_TEN_BIT]),
          .prm_cost_table(job_active[`KME_FJ_COST]),
          .in_slot       (ln_slot),
          .in_eval       (ln_eval[lane_index]),
          .in_first      (ln_first),
          .in_last       (ln_last),
          .in_round_end  (ln_round_end),
          .in_final      (ln_final),
          .in_cand       (ln_cand),
          .in_dx         (ln_dx[lane_index*`KME_FRAC_OFS_W+:`KME_FRAC_OFS_W]),
          .in_dy         (ln_dy[lane_index*`KME_FRAC_OFS_W+:`KME_FRAC_OFS_W]),
          .in_sel_x      (ln_sel_x[lane_index*`KME_FRAC_SEL_W+:`KME_FRAC_SEL_W]),
          .in_sel_y      (ln_sel_y[lane_index*`KME_FRAC_SEL_W+:`KME_FRAC_SEL_W]),
          .in_base_x     (ln_base_x[lane_index*`KME_FRAC_BASE_X_W+:`KME_FRAC_BASE_X_W]),
          .in_base_y     (ln_base_y[lane_index*`KME_FRAC_BASE_Y_W+:`KME_FRAC_BASE_Y_W]),
          .in_quad       (ln_quad),
          .in_row_mask   (ln_row_mask),
          .in_region     (win_rs_tile[lane_index]),
          .in_cur        (cb_rs_tile),
          .dec_valid     (dec_valid[lane_index]),
          .dec_cand      (dec_cand[lane_index*`KME_FRAC_CAND_W+:`KME_FRAC_CAND_W]),
          .dec_dx        (dec_dx[lane_index*`KME_FRAC_OFS_W+:`KME_FRAC_OFS_W]),
          .dec_dy        (dec_dy[lane_index*`KME_FRAC_OFS_W+:`KME_FRAC_OFS_W]),
          .dec_satd      (dec_satd[lane_index*`KME_FRAC_SATD_W+:`KME_FRAC_SATD_W]),
          .dec_cost      (dec_cost[lane_index*`KME_FRAC_COST_W+:`KME_FRAC_COST_W]),
          .dec_vcost     (dec_vcost[lane_index*`KME_FRAC_VCOST_W+:`KME_FRAC_VCOST_W]),
          .fin_valid     (fin_valid[lane_index]),
          .fin_first     (fin_first[lane_index]),
          .fin_last      (fin_last[lane_index]),
          .fin_int       (fin_int[lane_index]),
          .fin_cur       (fin_cur[lane_index]),
          .fin_row_mask  (fin_row_mask[lane_index])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Bi-prediction
  // ---------------------------------------------------------------------------
  kme_frac_bi u_bi (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_clear  (job_clear),
      .prm_ten_bit(job_active[`KME_FJ_TEN_BIT]),
      .in_valid   (fin_valid[0]),
      .in_first   (fin_first[0]),
      .in_last    (fin_last[0]),
      .in_int0    (fin_int[0]),
      .in_int1    (fin_int[1]),
      .in_cur     (fin_cur[0]),
      .in_row_mask(fin_row_mask[0]),
      .in_vcost   (bi_vcost),
      .out_valid  (bi_valid),
      .out_satd   (bi_satd),
      .out_cost   (bi_cost)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  kme_frac_results u_results (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .prm_tag      (job_active[`KME_FJ_TAG]),
      .prm_block    (job_active[`KME_FJ_BLOCK]),
      .rec_valid    (rec_valid),
      .rec_bi       (rec_bi),
      .rec_ref      (rec_ref),
      .rec_block_x  (rec_block_x),
      .rec_block_y  (rec_block_y),
      .rec_mv_x     (rec_mv_x),
      .rec_mv_y     (rec_mv_y),
      .rec_satd     (rec_satd),
      .rec_cost     (rec_cost),
      .rec_flags    (rec_flags),
      .rec_fedge    (rec_fedge),
      .rec_free     (rec_free),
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
