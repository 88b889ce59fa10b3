// =============================================================================
// kme_fetch.v : AXI4 read engine for stripes and current CTUs
// =============================================================================
`include "kme_defs.vh"

module kme_fetch (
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
                       input wire [       `KME_RX_W-1:0] prm_range_x,
                       input wire [       `KME_RY_W-1:0] prm_range_y,
                       input wire                        prm_two_ref,
    // The 10-bit layout is refused at submit, so only the 8-bit one is built
    // verilator lint_off UNUSEDSIGNAL
    (* maybe_unused *) input wire                        prm_ten_bit,
    // verilator lint_on UNUSEDSIGNAL
                       input wire [`KME_AXI_LIMIT_W-1:0] prm_rd_limit,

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

    // Status
    output wire                       err_valid,
    output wire [`KME_AXI_ADDR_W-1:0] err_addr,
    output wire [     `KME_SRC_W-1:0] err_src,
    output wire [                1:0] err_resp,
    output wire                       idle
);

  // ---------------------------------------------------------------------------
  // Descriptor layout
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam DESC_W = 45;
  localparam D_EDGE = 0;
  localparam D_LIM1 = 5;
  localparam D_LIM0 = 11;
  localparam D_DOUBLE = 17;
  localparam D_SLOT = 18;
  localparam D_WORD = 20;
  localparam D_COUNT = 29;
  localparam D_ROW = 36;
  localparam D_DEST = 43;
  localparam [1:0] DEST_WIN0 = 2'd0;
  localparam [1:0] DEST_WIN1 = 2'd1;
  localparam [1:0] DEST_CUR = 2'd2;

  // ---------------------------------------------------------------------------
  // Job start, stop and row releases
  // ---------------------------------------------------------------------------
  reg                     start_reg;
  reg  [`KME_CTU_IDX_W:0] releases_reg;
  reg  [`KME_CTU_IDX_W:0] releases_next;
  reg  [            21:0] rp_acc_reg;
  reg  [            21:0] rp_acc_next;
  reg  [            21:0] rp_mcand_reg;
  reg  [            21:0] rp_mcand_next;
  reg  [   `KME_RY_W-1:0] rp_mplier_reg;
  reg  [   `KME_RY_W-1:0] rp_mplier_next;
  reg                     rp_run_reg;
  reg                     rp_run_next;
  reg                     rp_valid_reg;
  reg                     rp_valid_next;

  wire                    err_flag;
  wire                    halt;

  assign halt = job_stop || err_flag;

  // RY times the pitch, by shift and add over the bits of RY. Band 0 does
  // not need it, so the few cycles it takes are hidden.
  always @(*) begin
    releases_next  = releases_reg;
    rp_acc_next    = rp_acc_reg;
    rp_mcand_next  = rp_mcand_reg;
    rp_mplier_next = rp_mplier_reg;
    rp_run_next    = rp_run_reg;
    rp_valid_next  = rp_valid_reg;

    if (row_release && (releases_reg != {(`KME_CTU_IDX_W + 1) {1'b1}})) begin
      releases_next = releases_reg + {{`KME_CTU_IDX_W{1'b0}}, 1'b1};
    end

    if (start_reg) begin
      rp_acc_next    = 22'd0;
      rp_mcand_next  = {6'd0, prm_pitch};
      rp_mplier_next = prm_range_y;
      rp_run_next    = 1'b1;
    end else if (rp_run_reg) begin
      if (rp_mplier_reg == {`KME_RY_W{1'b0}}) begin
        rp_run_next   = 1'b0;
        rp_valid_next = 1'b1;
      end else begin
        if (rp_mplier_reg[0]) begin
          rp_acc_next = rp_acc_reg + rp_mcand_reg;
        end
        rp_mcand_next  = {rp_mcand_reg[20:0], 1'b0};
        rp_mplier_next = {1'b0, rp_mplier_reg[`KME_RY_W-1:1]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      start_reg     <= job_clear && rst_n;
      releases_reg  <= {(`KME_CTU_IDX_W + 1) {1'b0}};
      rp_acc_reg    <= 22'd0;
      rp_mcand_reg  <= 22'd0;
      rp_mplier_reg <= {`KME_RY_W{1'b0}};
      rp_run_reg    <= 1'b0;
      rp_valid_reg  <= 1'b0;
    end else begin
      start_reg     <= 1'b0;
      releases_reg  <= releases_next;
      rp_acc_reg    <= rp_acc_next;
      rp_mcand_reg  <= rp_mcand_next;
      rp_mplier_reg <= rp_mplier_next;
      rp_run_reg    <= rp_run_next;
      rp_valid_reg  <= rp_valid_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Request streams
  // ---------------------------------------------------------------------------
  wire [                2:0] req_valid;
  wire [                2:0] req_ready;
  wire [       ADDR_W*3-1:0] req_addr;
  wire [                2:0] req_len;
  wire [       DESC_W*3-1:0] req_desc;

  wire [                2:0] done_valid;
  wire [                1:0] done_slot;

  wire [                5:0] cur_row;
  wire [                1:0] cur_slot;
  wire [                5:0] cur_lim0;
  wire [                5:0] cur_lim1;

  wire [`KME_RING_ROW_W-1:0] band_row   [0:1];
  wire [`KME_RING_ROW_W-1:0] band_count [0:1];
  wire [    `KME_WORD_W-1:0] band_word  [0:1];
  wire [                1:0] band_slot  [0:1];
  wire                       band_double[0:1];
  wire [                5:0] band_lim0  [0:1];
  wire [                5:0] band_lim1  [0:1];
  wire [                4:0] band_edge  [0:1];

  kme_fetch_cur u_cur (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_clear (job_clear),
      .start     (start_reg),
      .halt      (halt),
      .prm_base  (prm_cur_base),
      .prm_pitch (prm_pitch),
      .prm_width (prm_width),
      .prm_height(prm_height),
      .slot_full (cb_slot_full),
      .fill_done (cb_fill_done),
      .fill_slot (cb_fill_slot),
      .req_valid (req_valid[0]),
      .req_ready (req_ready[0]),
      .req_addr  (req_addr[0+:ADDR_W]),
      .req_len   (req_len[0]),
      .req_row   (cur_row),
      .req_slot  (cur_slot),
      .req_lim0  (cur_lim0),
      .req_lim1  (cur_lim1),
      .done_valid(done_valid[2]),
      .done_slot (done_slot)
  );

  kme_fetch_band u_band0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .start          (start_reg),
      .halt           (halt),
      .prm_base       (prm_ref0_base),
      .prm_pitch      (prm_pitch),
      .prm_width      (prm_width),
      .prm_height     (prm_height),
      .prm_range_x    (prm_range_x),
      .prm_range_y    (prm_range_y),
      .ry_pitch       (rp_acc_reg),
      .ry_pitch_valid (rp_valid_reg),
      .row_releases   (releases_reg),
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
      .req_len        (req_len[1]),
      .req_row        (band_row[0]),
      .req_count      (band_count[0]),
      .req_word       (band_word[0]),
      .req_slot       (band_slot[0]),
      .req_double     (band_double[0]),
      .req_lim0       (band_lim0[0]),
      .req_lim1       (band_lim1[0]),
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
      .prm_pitch      (prm_pitch),
      .prm_width      (prm_width),
      .prm_height     (prm_height),
      .prm_range_x    (prm_range_x),
      .prm_range_y    (prm_range_y),
      .ry_pitch       (rp_acc_reg),
      .ry_pitch_valid (rp_valid_reg),
      .row_releases   (releases_reg),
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
      .req_len        (req_len[2]),
      .req_row        (band_row[1]),
      .req_count      (band_count[1]),
      .req_word       (band_word[1]),
      .req_slot       (band_slot[1]),
      .req_double     (band_double[1]),
      .req_lim0       (band_lim0[1]),
      .req_lim1       (band_lim1[1]),
      .req_edge       (band_edge[1]),
      .done_valid     (done_valid[1]),
      .done_slot      (done_slot)
  );

  assign req_desc[0+:DESC_W] = {
    DEST_CUR, 1'b0, cur_row, 7'd1, {`KME_WORD_W{1'b0}}, cur_slot, 1'b0, cur_lim0, cur_lim1, 5'd0
  };
  assign req_desc[DESC_W+:DESC_W] = {
    DEST_WIN0,
    band_row[0],
    band_count[0],
    band_word[0],
    band_slot[0],
    band_double[0],
    band_lim0[0],
    band_lim1[0],
    band_edge[0]
  };
  assign req_desc[2*DESC_W+:DESC_W] = {
    DEST_WIN1,
    band_row[1],
    band_count[1],
    band_word[1],
    band_slot[1],
    band_double[1],
    band_lim0[1],
    band_lim1[1],
    band_edge[1]
  };

  // ---------------------------------------------------------------------------
  // Read address issue
  // ---------------------------------------------------------------------------
  wire [   `KME_AXI_ID_W-1:0] tbl_id;
  wire [          ADDR_W-1:0] tbl_addr;
  wire [          DESC_W-1:0] tbl_desc;
  wire                        release_valid;
  wire [   `KME_AXI_ID_W-1:0] release_id;
  wire [`KME_AXI_LIMIT_W-1:0] reads_allocated;

  kme_fetch_ar #(
      .DESC_W(DESC_W)
  ) u_ar (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .halt         (halt),
      .rd_limit     (prm_rd_limit),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_addr     (req_addr),
      .req_len      (req_len),
      .req_desc     (req_desc),
      .ar_id        (m_axi_arid),
      .ar_addr      (m_axi_araddr),
      .ar_len       (m_axi_arlen),
      .ar_valid     (m_axi_arvalid),
      .ar_ready     (m_axi_arready),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_desc     (tbl_desc),
      .release_valid(release_valid),
      .release_id   (release_id),
      .allocated    (reads_allocated)
  );

  assign m_axi_arsize  = `KME_AXI_SIZE_32B;
  assign m_axi_arburst = `KME_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = `KME_AXI_CACHE;
  assign m_axi_arprot  = `KME_AXI_PROT;
  assign m_axi_arqos   = 4'd0;

  // ---------------------------------------------------------------------------
  // Read data and write entries
  // ---------------------------------------------------------------------------
  wire [2:0] wr_valid;
  wire [2:0] wr_ready;

  assign wr_ready = {cb_wr_ready, win1_wr_ready, win0_wr_ready};
  wire [`KME_RING_ROW_W-1:0] wr_row;
  wire [`KME_RING_ROW_W-1:0] wr_count;
  wire [    `KME_WORD_W-1:0] wr_word;
  wire [                1:0] wr_en;
  wire [ `KME_PAIR_BITS-1:0] wr_data;
  wire [                1:0] wr_slot;
  wire                       rd_busy;

  kme_fetch_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .job_stop     (job_stop),
      .r_id         (m_axi_rid),
      .r_data       (m_axi_rdata),
      .r_resp       (m_axi_rresp),
      .r_last       (m_axi_rlast),
      .r_valid      (m_axi_rvalid),
      .r_ready      (m_axi_rready),
      .tbl_id       (tbl_id),
      .tbl_addr     (tbl_addr),
      .tbl_dest     (tbl_desc[D_DEST+:2]),
      .tbl_row      (tbl_desc[D_ROW+:`KME_RING_ROW_W]),
      .tbl_count    (tbl_desc[D_COUNT+:`KME_RING_ROW_W]),
      .tbl_word     (tbl_desc[D_WORD+:`KME_WORD_W]),
      .tbl_slot     (tbl_desc[D_SLOT+:2]),
      .tbl_double   (tbl_desc[D_DOUBLE]),
      .tbl_lim0     (tbl_desc[D_LIM0+:6]),
      .tbl_lim1     (tbl_desc[D_LIM1+:6]),
      .tbl_edge     (tbl_desc[D_EDGE+:5]),
      .release_valid(release_valid),
      .release_id   (release_id),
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
      .err_valid    (err_valid),
      .err_addr     (err_addr),
      .err_src      (err_src),
      .err_resp     (err_resp),
      .err_flag     (err_flag),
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

  assign cb_wr_valid   = wr_valid[2];
  assign cb_wr_slot    = wr_slot;
  assign cb_wr_row     = wr_row[5:0];
  assign cb_wr_tcol    = wr_word[1:0];
  assign cb_wr_en      = wr_en;
  assign cb_wr_data    = wr_data;

  assign idle          = (reads_allocated == {`KME_AXI_LIMIT_W{1'b0}}) && !rd_busy;

endmodule
