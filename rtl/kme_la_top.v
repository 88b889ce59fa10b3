// =============================================================================
// kme_la_top.v : lookahead engine top level
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_top (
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

    output wire irq
);
  localparam N = `KME_LA_CONSUMERS;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire                            job_push;
  wire [         `KME_LJOB_W-1:0] job_push_data;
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
  wire [         `KME_LJOB_W-1:0] job_active;

  wire                            search_ctu_valid;
  wire                            search_ctu_ready;
  wire [      `KME_CTU_IDX_W-1:0] search_ctu_col;
  wire [      `KME_CTU_IDX_W-1:0] search_ctu_row;
  wire                            search_ctu_row_first;
  wire                            search_ctu_row_last;
  wire                            search_ctu_last;

  wire                            fetch_idle;
  wire                            fetch_err_valid;
  wire [     `KME_AXI_ADDR_W-1:0] fetch_err_addr;
  wire [          `KME_SRC_W-1:0] fetch_err_src;
  wire [                     1:0] fetch_err_resp;
  wire                            write_idle;
  wire                            write_done;
  wire                            write_err_valid;
  wire [     `KME_AXI_ADDR_W-1:0] write_err_addr;
  wire [          `KME_SRC_W-1:0] write_err_src;
  wire [                     1:0] write_err_resp;
  wire                            search_idle;
  wire                            pred_idle;
  wire                            intra_idle;
  wire                            results_idle;
  wire                            row_release;

  wire                            memory_idle;
  wire                            compute_idle;
  wire                            err_valid;
  wire [     `KME_AXI_ADDR_W-1:0] err_addr;
  wire [          `KME_SRC_W-1:0] err_src;
  wire [                     1:0] err_resp;
  wire                            trl_valid;

  // Job parameters that the units take in another form
  wire                            prm_no_ref;
  wire                            prm_two_ref;

  // Window write and guard nets, one set per reference
  wire [                     1:0] win_wr_valid;
  wire [                     1:0] win_wr_ready;
  wire [     `KME_RING_ROW_W-1:0] win_wr_row           [0:1];
  wire [     `KME_RING_ROW_W-1:0] win_wr_count         [0:1];
  wire [         `KME_WORD_W-1:0] win_wr_word          [0:1];
  wire [                     1:0] win_wr_en            [0:1];
  wire [      `KME_PAIR_BITS-1:0] win_wr_data          [0:1];
  wire [                     1:0] win_gd_restart;
  wire [      `KME_CTU_IDX_W-1:0] win_gd_restart_band  [0:1];
  wire [         `KME_WORD_W-1:0] win_gd_restart_word  [0:1];
  wire [                     1:0] win_gd_claim;
  wire [                     1:0] win_gd_land;
  wire [                     1:0] win_gd_release;
  wire [         `KME_WORD_W-1:0] win_gd_release_word  [0:1];
  wire [      `KME_CTU_IDX_W-1:0] win_gd_band          [0:1];
  wire [         `KME_WORD_W-1:0] win_gd_lo            [0:1];
  wire [         `KME_WORD_W-1:0] win_gd_mid           [0:1];
  wire [         `KME_WORD_W-1:0] win_gd_hi            [0:1];
  wire [                     1:0] win_rd_valid;
  wire [                     1:0] win_rd_ready;
  wire [           `KME_XE_W-1:0] win_rd_x             [0:1];
  wire [           `KME_YE_W-1:0] win_rd_y             [0:1];
  wire [                     1:0] win_rd_use           [0:1];
  wire [          `KME_TAG_W-1:0] win_rd_tag           [0:1];
  wire [                     1:0] win_rs_valid;
  wire [          `KME_TAG_W-1:0] win_rs_tag           [0:1];
  wire [      `KME_TILE_BITS-1:0] win_rs_tile          [0:1];

  // Current CTU buffer nets, consumer k in the k-th field of each vector
  wire                            cb_wr_valid;
  wire                            cb_wr_ready;
  wire [                     1:0] cb_wr_slot;
  wire [                     5:0] cb_wr_row;
  wire [                     1:0] cb_wr_tcol;
  wire [                     1:0] cb_wr_en;
  wire [      `KME_PAIR_BITS-1:0] cb_wr_data;
  wire                            cb_fill_done;
  wire [                     1:0] cb_fill_slot;
  wire [                     3:0] cb_slot_held;
  wire [                   N-1:0] cb_release_valid;
  wire [                 2*N-1:0] cb_release_slot;
  wire [                 4*N-1:0] cb_slot_full;
  wire [                   N-1:0] cb_rd_valid;
  wire [                   N-1:0] cb_rd_ready;
  wire [                 2*N-1:0] cb_rd_slot;
  wire [                 2*N-1:0] cb_rd_trow;
  wire [                 2*N-1:0] cb_rd_tcol;
  wire [        N*`KME_TAG_W-1:0] cb_rd_tag;
  wire [                   N-1:0] cb_rs_valid;
  wire [          `KME_TAG_W-1:0] cb_rs_tag;
  wire [      `KME_TILE_BITS-1:0] cb_rs_tile;

  // Search to results nets
  wire                            res_ctu_valid;
  wire                            res_ctu_ready;
  wire [        `KME_REC_IDX_W:0] res_ctu_nrec;
  wire                            res_done_valid;
  wire                            res_done_half;
  wire [      `KME_REC_IDX_W-1:0] res_done_index;
  wire [                    11:0] res_done_block_x;
  wire [                    11:0] res_done_block_y;
  wire                            res_done_ref;
  wire [         `KME_MV_X_W-1:0] res_done_mv_x;
  wire [         `KME_MV_Y_W-1:0] res_done_mv_y;
  wire [          `KME_SAD_W-1:0] res_done_sad;
  wire [         `KME_COST_W-1:0] res_done_cost;
  wire [         `KME_FLAG_W-1:0] res_done_flags;
  wire [         `KME_MV_X_W-1:0] res_done_pmv_x;
  wire [         `KME_MV_Y_W-1:0] res_done_pmv_y;

  // Predictor nets
  wire                            pctu_valid;
  wire                            pctu_ready;
  wire                            pctu_half;
  wire [      `KME_CTU_IDX_W-1:0] pctu_col;
  wire [      `KME_CTU_IDX_W-1:0] pctu_row;
  wire [                     1:0] pctu_slot;
  wire                            pq_valid;
  wire                            pq_ready;
  wire                            pq_half;
  wire [                     1:0] pq_slot;
  wire [                    11:0] pq_block_x;
  wire [                    11:0] pq_block_y;
  wire                            pq_ref;
  wire                            pa_valid;
  wire [         `KME_PRED_N-1:0] pa_avail;
  wire [         `KME_MV_X_W-1:0] pa_left_x;
  wire [         `KME_MV_Y_W-1:0] pa_left_y;
  wire [         `KME_MV_X_W-1:0] pa_above_x;
  wire [         `KME_MV_Y_W-1:0] pa_above_y;
  wire [         `KME_MV_X_W-1:0] pa_aright_x;
  wire [         `KME_MV_Y_W-1:0] pa_aright_y;
  wire [           `KME_FV_W-1:0] pa_coloc_x;
  wire [           `KME_FV_W-1:0] pa_coloc_y;
  wire [         `KME_MV_X_W-1:0] pa_pmv_x;
  wire [         `KME_MV_Y_W-1:0] pa_pmv_y;
  wire                            prt_valid;
  wire                            prt_ready;
  wire                            prt_half;
  wire                            prt_drop;

  // Field nets between the fetch engine and the predictor unit, both of whose
  // field paths are removed by their parameters
  wire                            cl_wr_valid;
  wire [                     1:0] cl_wr_slot;
  wire [                     1:0] cl_wr_urow;
  wire [     `KME_AXI_DATA_W-1:0] cl_wr_data;
  wire                            fw_valid;
  wire                            fw_ready;
  wire [      `KME_CTU_IDX_W-1:0] fw_col;
  wire [      `KME_CTU_IDX_W-1:0] fw_row;
  wire [                     1:0] fw_urow;
  wire [     `KME_AXI_STRB_W-1:0] fw_strb;
  wire [     `KME_AXI_DATA_W-1:0] fw_data;

  // Intra estimate and results nets
  wire                            ia_valid;
  wire                            ia_ready;
  wire                            ia_half;
  wire                            ir_valid;
  wire                            ir_ready;
  wire                            ir_half;
  wire [ `KME_LA_BLOCK_IDX_W-1:0] ir_index;
  wire [`KME_LA_INTRA_COST_W-1:0] ir_cost;
  wire [`KME_LA_INTRA_MODE_W-1:0] ir_mode;

  // Map beats and summary
  wire                            mw_valid;
  wire                            mw_ready;
  wire [      `KME_CTU_IDX_W-1:0] mw_col;
  wire [      `KME_CTU_IDX_W-1:0] mw_row;
  wire [                     2:0] mw_brow;
  wire [                     2:0] mw_beats;
  wire [     `KME_AXI_DATA_W-1:0] mw_data;
  wire [     `KME_AXI_STRB_W-1:0] mw_strb;
  wire                            mw_last;
  wire                            sum_valid;
  wire [    `KME_LA_SUM_BITS-1:0] sum_data;

  // ---------------------------------------------------------------------------
  // Job end and errors
  // ---------------------------------------------------------------------------
  assign prm_no_ref   = (job_active[`KME_LJ_REFS] == 2'd0);
  assign prm_two_ref  = (job_active[`KME_LJ_REFS] == 2'd2);

  // A read error and a write error in one cycle report the read error.
  assign err_valid    = fetch_err_valid | write_err_valid;
  assign err_addr     = fetch_err_valid ? fetch_err_addr : write_err_addr;
  assign err_src      = fetch_err_valid ? fetch_err_src : write_err_src;
  assign err_resp     = fetch_err_valid ? fetch_err_resp : write_err_resp;

  assign memory_idle  = fetch_idle & write_idle;
  assign compute_idle = search_idle & pred_idle & intra_idle & results_idle;

  // A slot is free for the fetch engine once every consumer has released it
  assign cb_slot_held = cb_slot_full[3:0] | cb_slot_full[7:4] | cb_slot_full[11:8];

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  kme_la_regs u_regs (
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
      .ev_summary    (sum_data),
      .irq           (irq)
  );

  // The block has no stream, so each job's end is recorded in the cycle after
  // job control raises it.
  kme_job_ctrl #(
      .JOB_W     (`KME_LJOB_W),
      .TAG_LSB   (`KME_LJ_JOB_TAG_LSB),
      .WIDTH_LSB (`KME_LJ_LOW_WIDTH_LSB),
      .HEIGHT_LSB(`KME_LJ_LOW_HEIGHT_LSB)
  ) u_job_ctrl (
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
      .fetch_idle          (memory_idle),
      .fetch_err_valid     (err_valid),
      .fetch_err_addr      (err_addr),
      .fetch_err_src       (err_src),
      .fetch_err_resp      (err_resp),
      .search_idle         (compute_idle),
      .search_done         (write_done),
      .trl_valid           (trl_valid),
      .trl_ready           (1'b1),
      .trl_tag             (),
      .trl_status          (),
      .trl_sent            (trl_valid),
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
  // Fetch engine, reducing current path and read channels
  // ---------------------------------------------------------------------------
  // FIELD = 0 removes the field reads and writes, so the field parameters are
  // tied low, the write channel inputs are tied idle and their outputs are
  // left open. The writer owns the block's write channels.
  kme_fetch #(
      .FIELD (0),
      .REDUCE(1)
  ) u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_cur_base        (job_active[`KME_LJ_CUR_BASE]),
      .prm_ref0_base       (job_active[`KME_LJ_REF0_BASE]),
      .prm_ref1_base       (job_active[`KME_LJ_REF1_BASE]),
      .prm_pitch           (job_active[`KME_LJ_PIC_PITCH]),
      .prm_width           (job_active[`KME_LJ_LOW_WIDTH]),
      .prm_height          (job_active[`KME_LJ_LOW_HEIGHT]),
      .prm_cur_width       (job_active[`KME_LJ_WIDTH]),
      .prm_cur_height      (job_active[`KME_LJ_HEIGHT]),
      .prm_ref_pitch       (job_active[`KME_LJ_REF_PITCH]),
      .prm_no_ref          (prm_no_ref),
      .prm_range_x         (job_active[`KME_LJ_RX]),
      .prm_range_y         (job_active[`KME_LJ_RY]),
      .prm_two_ref         (prm_two_ref),
      .prm_ten_bit         (job_active[`KME_LJ_TEN_BIT]),
      .prm_rd_limit        (job_active[`KME_LJ_RD_LIMIT]),
      .prm_frd_base        ({`KME_AXI_ADDR_W{1'b0}}),
      .prm_fwr_base        ({`KME_AXI_ADDR_W{1'b0}}),
      .prm_field_pitch     (16'd0),
      .prm_coloc           (1'b0),
      .prm_field_wr        (1'b0),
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
      .m_axi_awready       (1'b0),
      .m_axi_wdata         (),
      .m_axi_wstrb         (),
      .m_axi_wlast         (),
      .m_axi_wvalid        (),
      .m_axi_wready        (1'b0),
      .m_axi_bid           ({`KME_AXI_ID_W{1'b0}}),
      .m_axi_bresp         (2'd0),
      .m_axi_bvalid        (1'b0),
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
      .cb_slot_full        (cb_slot_held),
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
  // Window memory, one lowres ring per reference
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

  // ---------------------------------------------------------------------------
  // Current CTU buffer: search, intra estimate and writer
  // ---------------------------------------------------------------------------
  kme_cur_buf #(
      .CONSUMERS(N)
  ) u_cur_buf (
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
  // Search controller, 8x8 blocks on the lowres pictures
  // ---------------------------------------------------------------------------
  kme_search u_search (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_width           (job_active[`KME_LJ_LOW_WIDTH]),
      .prm_height          (job_active[`KME_LJ_LOW_HEIGHT]),
      .prm_block           (`KME_BLK_8),
      .prm_two_ref         (prm_two_ref),
      .prm_no_ref          (prm_no_ref),
      .prm_spatial         (job_active[`KME_LJ_SPATIAL]),
      .prm_coloc           (1'b0),
      .prm_range_x         (job_active[`KME_LJ_RX]),
      .prm_range_y         (job_active[`KME_LJ_RY]),
      .prm_cap             (job_active[`KME_LJ_CAP]),
      .prm_early           (job_active[`KME_LJ_EARLY]),
      .prm_cost_table      (job_active[`KME_LJ_COST]),
      .ctu_valid           (search_ctu_valid),
      .ctu_ready           (search_ctu_ready),
      .ctu_col             (search_ctu_col),
      .ctu_row             (search_ctu_row),
      .ctu_row_first       (search_ctu_row_first),
      .ctu_row_last        (search_ctu_row_last),
      .ctu_last            (search_ctu_last),
      .cb_slot_full        (cb_slot_full[4*`KME_LA_CB_SEARCH+:4]),
      .cb_release_valid    (cb_release_valid[`KME_LA_CB_SEARCH]),
      .cb_release_slot     (cb_release_slot[2*`KME_LA_CB_SEARCH+:2]),
      .cb_rd_valid         (cb_rd_valid[`KME_LA_CB_SEARCH]),
      .cb_rd_ready         (cb_rd_ready[`KME_LA_CB_SEARCH]),
      .cb_rd_slot          (cb_rd_slot[2*`KME_LA_CB_SEARCH+:2]),
      .cb_rd_trow          (cb_rd_trow[2*`KME_LA_CB_SEARCH+:2]),
      .cb_rd_tcol          (cb_rd_tcol[2*`KME_LA_CB_SEARCH+:2]),
      .cb_rd_tag           (cb_rd_tag[`KME_TAG_W*`KME_LA_CB_SEARCH+:`KME_TAG_W]),
      .cb_rs_valid         (cb_rs_valid[`KME_LA_CB_SEARCH]),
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
      .done                ()
  );

  // ---------------------------------------------------------------------------
  // Predictors, without the co-located path
  // ---------------------------------------------------------------------------
  kme_pred #(
      .COLOC(0)
  ) u_pred (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_clear   (job_clear),
      .job_stop    (job_stop),
      .prm_width   (job_active[`KME_LJ_LOW_WIDTH]),
      .prm_height  (job_active[`KME_LJ_LOW_HEIGHT]),
      .prm_block   (`KME_BLK_8),
      .prm_two_ref (prm_two_ref),
      .prm_spatial (job_active[`KME_LJ_SPATIAL]),
      .prm_coloc   (1'b0),
      .prm_field_wr(1'b0),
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
  // Intra estimate
  // ---------------------------------------------------------------------------
  kme_la_intra u_intra (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .job_stop        (job_stop),
      .idle            (intra_idle),
      .prm_ten_bit     (job_active[`KME_LJ_TEN_BIT]),
      .prm_low_width   (job_active[`KME_LJ_LOW_WIDTH]),
      .prm_low_height  (job_active[`KME_LJ_LOW_HEIGHT]),
      .ia_valid        (ia_valid),
      .ia_ready        (ia_ready),
      .ia_half         (ia_half),
      .cb_slot_full    (cb_slot_full[4*`KME_LA_CB_INTRA+:4]),
      .cb_rd_valid     (cb_rd_valid[`KME_LA_CB_INTRA]),
      .cb_rd_ready     (cb_rd_ready[`KME_LA_CB_INTRA]),
      .cb_rd_slot      (cb_rd_slot[2*`KME_LA_CB_INTRA+:2]),
      .cb_rd_trow      (cb_rd_trow[2*`KME_LA_CB_INTRA+:2]),
      .cb_rd_tcol      (cb_rd_tcol[2*`KME_LA_CB_INTRA+:2]),
      .cb_rd_tag       (cb_rd_tag[`KME_TAG_W*`KME_LA_CB_INTRA+:`KME_TAG_W]),
      .cb_rs_valid     (cb_rs_valid[`KME_LA_CB_INTRA]),
      .cb_rs_tag       (cb_rs_tag),
      .cb_rs_tile      (cb_rs_tile),
      .cb_release_valid(cb_release_valid[`KME_LA_CB_INTRA]),
      .cb_release_slot (cb_release_slot[2*`KME_LA_CB_INTRA+:2]),
      .ir_valid        (ir_valid),
      .ir_ready        (ir_ready),
      .ir_half         (ir_half),
      .ir_index        (ir_index),
      .ir_cost         (ir_cost),
      .ir_mode         (ir_mode)
  );

  // ---------------------------------------------------------------------------
  // Results: entries, best choice, sums and map beats
  // ---------------------------------------------------------------------------
  kme_la_results u_results (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .job_stop      (job_stop),
      .prm_refs      (job_active[`KME_LJ_REFS]),
      .prm_low_width (job_active[`KME_LJ_LOW_WIDTH]),
      .prm_low_height(job_active[`KME_LJ_LOW_HEIGHT]),
      .prm_tag       (job_active[`KME_LJ_JOB_TAG]),
      .ctu_valid     (res_ctu_valid),
      .ctu_ready     (res_ctu_ready),
      .ctu_nrec      (res_ctu_nrec),
      .done_valid    (res_done_valid),
      .done_half     (res_done_half),
      .done_index    (res_done_index),
      .done_block_x  (res_done_block_x),
      .done_block_y  (res_done_block_y),
      .done_ref      (res_done_ref),
      .done_mv_x     (res_done_mv_x),
      .done_mv_y     (res_done_mv_y),
      .done_sad      (res_done_sad),
      .done_cost     (res_done_cost),
      .done_flags    (res_done_flags),
      .done_pmv_x    (res_done_pmv_x),
      .done_pmv_y    (res_done_pmv_y),
      .ia_valid      (ia_valid),
      .ia_ready      (ia_ready),
      .ia_half       (ia_half),
      .ir_valid      (ir_valid),
      .ir_ready      (ir_ready),
      .ir_half       (ir_half),
      .ir_index      (ir_index),
      .ir_cost       (ir_cost),
      .ir_mode       (ir_mode),
      .mw_valid      (mw_valid),
      .mw_ready      (mw_ready),
      .mw_col        (mw_col),
      .mw_row        (mw_row),
      .mw_brow       (mw_brow),
      .mw_beats      (mw_beats),
      .mw_data       (mw_data),
      .mw_strb       (mw_strb),
      .mw_last       (mw_last),
      .sum_valid     (sum_valid),
      .sum_data      (sum_data),
      .idle          (results_idle)
  );

  // ---------------------------------------------------------------------------
  // Writer: lowres rows, map rows, summary and the write channels
  // ---------------------------------------------------------------------------
  kme_la_write u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .job_stop        (job_stop),
      .idle            (write_idle),
      .prm_ten_bit     (job_active[`KME_LJ_TEN_BIT]),
      .prm_low_width   (job_active[`KME_LJ_LOW_WIDTH]),
      .prm_low_height  (job_active[`KME_LJ_LOW_HEIGHT]),
      .prm_out_base    (job_active[`KME_LJ_OUT_BASE]),
      .prm_out_pitch   (job_active[`KME_LJ_OUT_PITCH]),
      .prm_map_base    (job_active[`KME_LJ_MAP_BASE]),
      .prm_map_pitch   (job_active[`KME_LJ_MAP_PITCH]),
      .prm_sum_addr    (job_active[`KME_LJ_SUM_ADDR]),
      .prm_wr_limit    (job_active[`KME_LJ_WR_LIMIT]),
      .cb_slot_full    (cb_slot_full[4*`KME_LA_CB_WRITE+:4]),
      .cb_rd_valid     (cb_rd_valid[`KME_LA_CB_WRITE]),
      .cb_rd_ready     (cb_rd_ready[`KME_LA_CB_WRITE]),
      .cb_rd_slot      (cb_rd_slot[2*`KME_LA_CB_WRITE+:2]),
      .cb_rd_trow      (cb_rd_trow[2*`KME_LA_CB_WRITE+:2]),
      .cb_rd_tcol      (cb_rd_tcol[2*`KME_LA_CB_WRITE+:2]),
      .cb_rd_tag       (cb_rd_tag[`KME_TAG_W*`KME_LA_CB_WRITE+:`KME_TAG_W]),
      .cb_rs_valid     (cb_rs_valid[`KME_LA_CB_WRITE]),
      .cb_rs_tag       (cb_rs_tag),
      .cb_rs_tile      (cb_rs_tile),
      .cb_release_valid(cb_release_valid[`KME_LA_CB_WRITE]),
      .cb_release_slot (cb_release_slot[2*`KME_LA_CB_WRITE+:2]),
      .mw_valid        (mw_valid),
      .mw_ready        (mw_ready),
      .mw_col          (mw_col),
      .mw_row          (mw_row),
      .mw_brow         (mw_brow),
      .mw_beats        (mw_beats),
      .mw_data         (mw_data),
      .mw_strb         (mw_strb),
      .mw_last         (mw_last),
      .sum_valid       (sum_valid),
      .sum_data        (sum_data),
      .rd_idle         (fetch_idle),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .err_valid       (write_err_valid),
      .err_addr        (write_err_addr),
      .err_src         (write_err_src),
      .err_resp        (write_err_resp),
      .done            (write_done)
  );

endmodule
