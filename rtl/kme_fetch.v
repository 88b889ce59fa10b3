// =============================================================================
// kme_fetch.v : AXI4 engine for stripes, current CTUs and fields
// =============================================================================
`include "kme_defs.vh"

module kme_fetch #(
    parameter FIELD  = 1,
    parameter REDUCE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Job parameters
    input wire [ `KME_AXI_ADDR_W-1:0] prm_cur_base,
    input wire [ `KME_AXI_ADDR_W-1:0] prm_ref0_base,
    input wire [ `KME_AXI_ADDR_W-1:0] prm_ref1_base,
    input wire [                15:0] prm_pitch,
    input wire [    `KME_WIDTH_W-1:0] prm_width,
    input wire [   `KME_HEIGHT_W-1:0] prm_height,
    input wire [    `KME_WIDTH_W-1:0] prm_cur_width,
    input wire [   `KME_HEIGHT_W-1:0] prm_cur_height,
    input wire [                15:0] prm_ref_pitch,
    input wire                        prm_no_ref,
    input wire [       `KME_RX_W-1:0] prm_range_x,
    input wire [       `KME_RY_W-1:0] prm_range_y,
    input wire                        prm_two_ref,
    input wire                        prm_ten_bit,
    input wire [`KME_AXI_LIMIT_W-1:0] prm_rd_limit,
    input wire [ `KME_AXI_ADDR_W-1:0] prm_frd_base,
    input wire [ `KME_AXI_ADDR_W-1:0] prm_fwr_base,
    input wire [                15:0] prm_field_pitch,
    input wire                        prm_coloc,
    input wire                        prm_field_wr,

    // Search progress
    input wire row_release,

    // AXI4 read channels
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

    // AXI4 write channels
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
    // B responses carry AWID 0, so the ID is not looked at
    // verilator lint_off UNUSEDSIGNAL
    (* maybe_unused *) input  wire [  `KME_AXI_ID_W-1:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
                       input  wire [                1:0] m_axi_bresp,
                       input  wire                       m_axi_bvalid,
                       output wire                       m_axi_bready,

    // Reference 0 window
    output wire                       win0_wr_valid,
    input  wire                       win0_wr_ready,
    output wire [`KME_RING_ROW_W-1:0] win0_wr_row,
    output wire [`KME_RING_ROW_W-1:0] win0_wr_count,
    output wire [    `KME_WORD_W-1:0] win0_wr_word,
    output wire [                1:0] win0_wr_en,
    output wire [ `KME_PAIR_BITS-1:0] win0_wr_data,
    output wire                       win0_gd_restart,
    output wire [ `KME_CTU_IDX_W-1:0] win0_gd_restart_band,
    output wire [    `KME_WORD_W-1:0] win0_gd_restart_word,
    output wire                       win0_gd_claim,
    output wire                       win0_gd_land,
    input  wire [    `KME_WORD_W-1:0] win0_gd_lo,
    input  wire [    `KME_WORD_W-1:0] win0_gd_hi,

    // Reference 1 window
    output wire                       win1_wr_valid,
    input  wire                       win1_wr_ready,
    output wire [`KME_RING_ROW_W-1:0] win1_wr_row,
    output wire [`KME_RING_ROW_W-1:0] win1_wr_count,
    output wire [    `KME_WORD_W-1:0] win1_wr_word,
    output wire [                1:0] win1_wr_en,
    output wire [ `KME_PAIR_BITS-1:0] win1_wr_data,
    output wire                       win1_gd_restart,
    output wire [ `KME_CTU_IDX_W-1:0] win1_gd_restart_band,
    output wire [    `KME_WORD_W-1:0] win1_gd_restart_word,
    output wire                       win1_gd_claim,
    output wire                       win1_gd_land,
    input  wire [    `KME_WORD_W-1:0] win1_gd_lo,
    input  wire [    `KME_WORD_W-1:0] win1_gd_hi,

    // Current CTU buffer
    output wire                      cb_wr_valid,
    input  wire                      cb_wr_ready,
    output wire [               1:0] cb_wr_slot,
    output wire [               5:0] cb_wr_row,
    output wire [               1:0] cb_wr_tcol,
    output wire [               1:0] cb_wr_en,
    output wire [`KME_PAIR_BITS-1:0] cb_wr_data,
    output wire                      cb_fill_done,
    output wire [               1:0] cb_fill_slot,
    input  wire [               3:0] cb_slot_full,

    // Co-located field rows to the predictors
    output wire                       cl_wr_valid,
    output wire [                1:0] cl_wr_slot,
    output wire [                1:0] cl_wr_urow,
    output wire [`KME_AXI_DATA_W-1:0] cl_wr_data,

    // Field beats from the predictors
    input  wire                       fw_valid,
    output wire                       fw_ready,
    input  wire [ `KME_CTU_IDX_W-1:0] fw_col,
    input  wire [ `KME_CTU_IDX_W-1:0] fw_row,
    input  wire [                1:0] fw_urow,
    input  wire [`KME_AXI_STRB_W-1:0] fw_strb,
    input  wire [`KME_AXI_DATA_W-1:0] fw_data,

    // Status
    output wire                       err_valid,
    output wire [`KME_AXI_ADDR_W-1:0] err_addr,
    output wire [     `KME_SRC_W-1:0] err_src,
    output wire [                1:0] err_resp,
    output wire                       idle
);

  // Descriptors follow the layout of kme_fetch_read
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam DESC_W = 39;
  localparam FIELD_WAIT = 4;
  localparam FIELD_CNT_W = 3;

  // ---------------------------------------------------------------------------
  // Job start, stop and row releases
  // ---------------------------------------------------------------------------
  reg                     start_reg;
  reg                     err_flag_reg;
  wire                    err_any;
  wire                    halt;
  wire [`KME_CTU_IDX_W:0] releases;
  wire [            21:0] ry_pitch;
  wire                    ry_pitch_valid;

  // A failed response stops the engine in the cycle that it is reported
  assign halt = job_stop || err_flag_reg || err_any;

  always @(posedge clk) begin
    if (rst_n && job_clear) begin
      start_reg <= 1'b1;
    end else begin
      start_reg <= 1'b0;
    end
  end

  kme_fetch_span u_span (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .start         (start_reg),
      .prm_pitch     (prm_ref_pitch),
      .prm_range_y   (prm_range_y),
      .row_release   (row_release),
      .releases      (releases),
      .ry_pitch      (ry_pitch),
      .ry_pitch_valid(ry_pitch_valid)
  );

  // ---------------------------------------------------------------------------
  // Request streams
  // ---------------------------------------------------------------------------
  wire [                2:0] req_valid;
  wire [                2:0] req_ready;
  wire [       ADDR_W*3-1:0] req_addr;
  wire [                5:0] req_len;
  wire [       DESC_W*3-1:0] req_desc;

  wire [                3:0] done_valid;
  wire [                1:0] done_slot;
  wire [                3:0] wr_valid;
  wire [                2:0] wr_ready;
  wire [`KME_RING_ROW_W-1:0] wr_row;
  wire [`KME_RING_ROW_W-1:0] wr_count;
  wire [    `KME_WORD_W-1:0] wr_word;
  wire [                1:0] wr_en;
  wire [ `KME_PAIR_BITS-1:0] wr_data;
  wire [                1:0] wr_slot;
  wire                       rd_busy;
  wire                       rd_bad_valid;
  wire [`KME_AXI_ADDR_W-1:0] rd_bad_addr;
  wire [     `KME_SRC_W-1:0] rd_bad_src;
  wire [                1:0] rd_bad_resp;

  wire                       cur_ready;
  wire                       cur_busy;

  wire [`KME_RING_ROW_W-1:0] band_row     [0:1];
  wire [`KME_RING_ROW_W-1:0] band_count   [0:1];
  wire [    `KME_WORD_W-1:0] band_word    [0:1];
  wire [                1:0] band_slot    [0:1];
  wire                       band_fill    [0:1];
  wire [                5:0] band_lim     [0:1];
  wire [                4:0] band_edge    [0:1];

  kme_fetch_cur_path #(
      .FIELD (FIELD),
      .REDUCE(REDUCE),
      .DESC_W(DESC_W)
  ) u_cur_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .start          (start_reg),
      .halt           (halt),
      .prm_base       (prm_cur_base),
      .prm_pitch      (prm_pitch),
      .prm_width      (prm_width),
      .prm_height     (prm_height),
      .prm_cur_width  (prm_cur_width),
      .prm_cur_height (prm_cur_height),
      .prm_ten_bit    (prm_ten_bit),
      .prm_coloc      (prm_coloc),
      .prm_field_base (prm_frd_base),
      .prm_field_pitch(prm_field_pitch),
      .req_valid      (req_valid[0]),
      .req_ready      (req_ready[0]),
      .req_addr       (req_addr[0+:ADDR_W]),
      .req_len        (req_len[1:0]),
      .req_desc       (req_desc[0+:DESC_W]),
      .land_valid     (wr_valid[2]),
      .land_ready     (cur_ready),
      .land_count     (wr_count),
      .land_word      (wr_word),
      .land_en        (wr_en),
      .land_data      (wr_data),
      .land_slot      (wr_slot),
      .land_row       (wr_row[5:0]),
      .land_done      (done_valid[2] || done_valid[3]),
      .cb_wr_valid    (cb_wr_valid),
      .cb_wr_ready    (cb_wr_ready),
      .cb_wr_slot     (cb_wr_slot),
      .cb_wr_row      (cb_wr_row),
      .cb_wr_tcol     (cb_wr_tcol),
      .cb_wr_en       (cb_wr_en),
      .cb_wr_data     (cb_wr_data),
      .cb_fill_done   (cb_fill_done),
      .cb_fill_slot   (cb_fill_slot),
      .cb_slot_full   (cb_slot_full),
      .busy           (cur_busy)
  );

  // A job with no reference reads no stripe
  kme_fetch_band u_band0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .start          (start_reg && !prm_no_ref),
      .halt           (halt),
      .prm_base       (prm_ref0_base),
      .prm_pitch      (prm_ref_pitch),
      .prm_width      (prm_width),
      .prm_height     (prm_height),
      .prm_range_x    (prm_range_x),
      .prm_range_y    (prm_range_y),
      .ry_pitch       (ry_pitch),
      .ry_pitch_valid (ry_pitch_valid),
      .prm_ten_bit    (prm_ten_bit),
      .row_releases   (releases),
      .gd_restart     (win0_gd_restart),
      .gd_restart_band(win0_gd_restart_band),
      .gd_restart_word(win0_gd_restart_word),
      .gd_claim       (win0_gd_claim),
      .gd_land        (win0_gd_land),
      .gd_lo          (win0_gd_lo),
      .gd_hi          (win0_gd_hi),
      .req_valid      (req_valid[1]),
      .req_ready      (req_ready[1]),
      .req_addr       (req_addr[ADDR_W+:ADDR_W]),
      .req_len        (req_len[3:2]),
      .req_row        (band_row[0]),
      .req_count      (band_count[0]),
      .req_word       (band_word[0]),
      .req_slot       (band_slot[0]),
      .req_fill       (band_fill[0]),
      .req_lim        (band_lim[0]),
      .req_edge       (band_edge[0]),
      .done_valid     (done_valid[0]),
      .done_slot      (done_slot)
  );

  // The second reference walks only when the job has two references
  kme_fetch_band u_band1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .start          (start_reg && prm_two_ref),
      .halt           (halt),
      .prm_base       (prm_ref1_base),
      .prm_pitch      (prm_ref_pitch),
      .prm_width      (prm_width),
      .prm_height     (prm_height),
      .prm_range_x    (prm_range_x),
      .prm_range_y    (prm_range_y),
      .ry_pitch       (ry_pitch),
      .ry_pitch_valid (ry_pitch_valid),
      .prm_ten_bit    (prm_ten_bit),
      .row_releases   (releases),
      .gd_restart     (win1_gd_restart),
      .gd_restart_band(win1_gd_restart_band),
      .gd_restart_word(win1_gd_restart_word),
      .gd_claim       (win1_gd_claim),
      .gd_land        (win1_gd_land),
      .gd_lo          (win1_gd_lo),
      .gd_hi          (win1_gd_hi),
      .req_valid      (req_valid[2]),
      .req_ready      (req_ready[2]),
      .req_addr       (req_addr[2*ADDR_W+:ADDR_W]),
      .req_len        (req_len[5:4]),
      .req_row        (band_row[1]),
      .req_count      (band_count[1]),
      .req_word       (band_word[1]),
      .req_slot       (band_slot[1]),
      .req_fill       (band_fill[1]),
      .req_lim        (band_lim[1]),
      .req_edge       (band_edge[1]),
      .done_valid     (done_valid[1]),
      .done_slot      (done_slot)
  );

  // Window destinations are the reference numbers
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_band_desc
      localparam [1:0] DEST = b;
      assign req_desc[(b+1)*DESC_W+:DESC_W] = {
        DEST,
        band_row[b],
        band_count[b],
        band_word[b],
        band_slot[b],
        band_fill[b],
        band_lim[b],
        band_edge[b]
      };
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read channels and write entries
  // ---------------------------------------------------------------------------
  // The checker reads release_valid
  // verilator lint_off UNUSEDSIGNAL
  (* maybe_unused *)wire                        release_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [`KME_AXI_LIMIT_W-1:0] reads_allocated;

  assign wr_ready = {cur_ready, win1_wr_ready, win0_wr_ready};

  kme_fetch_read #(
      .DESC_W(DESC_W),
      .REDUCE(REDUCE)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .halt         (halt),
      .prm_ten_bit  (prm_ten_bit),
      .prm_rd_limit (prm_rd_limit),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_addr     (req_addr),
      .req_len      (req_len),
      .req_desc     (req_desc),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_row       (wr_row),
      .wr_count     (wr_count),
      .wr_word      (wr_word),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .wr_slot      (wr_slot),
      .done_valid   (done_valid),
      .done_slot    (done_slot),
      .bad_valid    (rd_bad_valid),
      .bad_addr     (rd_bad_addr),
      .bad_src      (rd_bad_src),
      .bad_resp     (rd_bad_resp),
      .release_valid(release_valid),
      .allocated    (reads_allocated),
      .busy         (rd_busy)
  );

  assign win0_wr_valid = wr_valid[0];
  assign win0_wr_row   = wr_row;
  assign win0_wr_count = wr_count;
  assign win0_wr_word  = wr_word;
  assign win0_wr_en    = wr_en;
  assign win0_wr_data  = wr_data;

  assign win1_wr_valid = wr_valid[1];
  assign win1_wr_row   = wr_row;
  assign win1_wr_count = wr_count;
  assign win1_wr_word  = wr_word;
  assign win1_wr_en    = wr_en;
  assign win1_wr_data  = wr_data;

  // ---------------------------------------------------------------------------
  // Field write-back and co-located rows
  // ---------------------------------------------------------------------------
  wire                       wr_bad_valid;
  wire [`KME_AXI_ADDR_W-1:0] wr_bad_addr;
  wire [                1:0] wr_bad_resp;
  wire [    FIELD_CNT_W-1:0] writes_outstanding;
  wire                       field_busy;

  generate
    if (FIELD != 0) begin : g_field
      assign cl_wr_valid = wr_valid[3];
      assign cl_wr_slot  = wr_slot;
      assign cl_wr_urow  = wr_row[1:0];
      assign cl_wr_data  = wr_data[`KME_AXI_DATA_W-1:0];

      // Beats of a job without write-back are taken and dropped like beats
      // under a stop
      kme_fetch_field #(
          .DEPTH(FIELD_WAIT),
          .CNT_W(FIELD_CNT_W)
      ) u_field (
          .clk        (clk),
          .rst_n      (rst_n),
          .job_clear  (job_clear),
          .halt       (halt || !prm_field_wr),
          .prm_base   (prm_fwr_base),
          .prm_pitch  (prm_field_pitch),
          .fw_valid   (fw_valid),
          .fw_ready   (fw_ready),
          .fw_col     (fw_col),
          .fw_row     (fw_row),
          .fw_urow    (fw_urow),
          .fw_strb    (fw_strb),
          .fw_data    (fw_data),
          .aw_addr    (m_axi_awaddr),
          .aw_valid   (m_axi_awvalid),
          .aw_ready   (m_axi_awready),
          .w_data     (m_axi_wdata),
          .w_strb     (m_axi_wstrb),
          .w_valid    (m_axi_wvalid),
          .w_ready    (m_axi_wready),
          .b_resp     (m_axi_bresp),
          .b_valid    (m_axi_bvalid),
          .b_ready    (m_axi_bready),
          .bad_valid  (wr_bad_valid),
          .bad_addr   (wr_bad_addr),
          .bad_resp   (wr_bad_resp),
          .outstanding(writes_outstanding),
          .busy       (field_busy)
      );

      assign m_axi_awid    = {`KME_AXI_ID_W{1'b0}};
      assign m_axi_awlen   = 8'd0;
      assign m_axi_awsize  = `KME_AXI_SIZE_32B;
      assign m_axi_awburst = `KME_AXI_BURST_INCR;
      assign m_axi_awlock  = 1'b0;
      assign m_axi_awcache = `KME_AXI_CACHE;
      assign m_axi_awprot  = `KME_AXI_PROT;
      assign m_axi_awqos   = 4'd0;
      assign m_axi_wlast   = 1'b1;
    end else begin : g_no_field
      // fw_ready stays low as in reset, because no field beat source is
      // attached to an engine without the field path
      assign cl_wr_valid        = 1'b0;
      assign cl_wr_slot         = 2'd0;
      assign cl_wr_urow         = 2'd0;
      assign cl_wr_data         = {`KME_AXI_DATA_W{1'b0}};
      assign fw_ready           = 1'b0;
      assign m_axi_awid         = {`KME_AXI_ID_W{1'b0}};
      assign m_axi_awaddr       = {`KME_AXI_ADDR_W{1'b0}};
      assign m_axi_awlen        = 8'd0;
      assign m_axi_awsize       = 3'd0;
      assign m_axi_awburst      = 2'd0;
      assign m_axi_awlock       = 1'b0;
      assign m_axi_awcache      = 4'd0;
      assign m_axi_awprot       = 3'd0;
      assign m_axi_awqos        = 4'd0;
      assign m_axi_awvalid      = 1'b0;
      assign m_axi_wdata        = {`KME_AXI_DATA_W{1'b0}};
      assign m_axi_wstrb        = {`KME_AXI_STRB_W{1'b0}};
      assign m_axi_wlast        = 1'b0;
      assign m_axi_wvalid       = 1'b0;
      assign m_axi_bready       = 1'b0;
      assign wr_bad_valid       = 1'b0;
      assign wr_bad_addr        = {`KME_AXI_ADDR_W{1'b0}};
      assign wr_bad_resp        = 2'd0;
      assign writes_outstanding = {FIELD_CNT_W{1'b0}};
      assign field_busy         = 1'b0;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // First failed response of the job
  // ---------------------------------------------------------------------------
  // A read failure leaves the beat register one cycle after its R handshake,
  // and a field write failure is held here for one cycle after its B
  // handshake, so both reach job control in the same cycle as an abort
  // accepted with them. A read and a write failing in one cycle report the read.
  reg                       wr_err_valid_reg;
  reg [`KME_AXI_ADDR_W-1:0] wr_err_addr_reg;
  reg [                1:0] wr_err_resp_reg;

  assign err_any = rd_bad_valid || wr_err_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      err_flag_reg     <= 1'b0;
      wr_err_valid_reg <= 1'b0;
      wr_err_addr_reg  <= {`KME_AXI_ADDR_W{1'b0}};
      wr_err_resp_reg  <= 2'b00;
    end else begin
      err_flag_reg     <= err_flag_reg || err_any;
      wr_err_valid_reg <= wr_bad_valid;
      if (wr_bad_valid) begin
        wr_err_addr_reg <= wr_bad_addr;
        wr_err_resp_reg <= wr_bad_resp;
      end
    end
  end

  assign err_valid = err_any && !err_flag_reg;
  assign err_addr = rd_bad_valid ? rd_bad_addr : wr_err_addr_reg;
  assign err_src = rd_bad_valid ? rd_bad_src : `KME_SRC_FIELD_WR;
  assign err_resp = rd_bad_valid ? rd_bad_resp : wr_err_resp_reg;

  assign idle      = (reads_allocated == {`KME_AXI_LIMIT_W{1'b0}}) && !rd_busy && !field_busy && !cur_busy &&
                     (writes_outstanding == {FIELD_CNT_W{1'b0}});

endmodule
