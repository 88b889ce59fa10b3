// =============================================================================
// kme_fetch_read.v : read address issue and read data landing
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_read #(
    parameter DESC_W = 39,
    parameter REDUCE = 0
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        job_clear,
    input wire                        halt,
    input wire                        prm_ten_bit,
    input wire [`KME_AXI_LIMIT_W-1:0] prm_rd_limit,

    // Requests: 0 current CTUs, 1 reference 0, 2 reference 1
    input  wire [                  2:0] req_valid,
    output wire [                  2:0] req_ready,
    input  wire [`KME_AXI_ADDR_W*3-1:0] req_addr,
    input  wire [                  5:0] req_len,
    input  wire [         DESC_W*3-1:0] req_desc,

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

    // Write entries, one destination at a time
    output wire [                3:0] wr_valid,
    input  wire [                2:0] wr_ready,
    output wire [`KME_RING_ROW_W-1:0] wr_row,
    output wire [`KME_RING_ROW_W-1:0] wr_count,
    output wire [    `KME_WORD_W-1:0] wr_word,
    output wire [                1:0] wr_en,
    output wire [ `KME_PAIR_BITS-1:0] wr_data,
    output wire [                1:0] wr_slot,
    output wire [                3:0] done_valid,
    output wire [                1:0] done_slot,

    // Failed beats and read state
    output wire                        bad_valid,
    output wire [ `KME_AXI_ADDR_W-1:0] bad_addr,
    output wire [      `KME_SRC_W-1:0] bad_src,
    output wire [                 1:0] bad_resp,
    output wire                        release_valid,
    output wire [`KME_AXI_LIMIT_W-1:0] allocated,
    output wire                        busy
);

  // ---------------------------------------------------------------------------
  // Descriptor layout
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam D_EDGE = 0;
  localparam D_LIM = 5;
  localparam D_FILL = 11;
  localparam D_SLOT = 12;
  localparam D_WORD = 14;
  localparam D_COUNT = 23;
  localparam D_ROW = 30;
  localparam D_DEST = 37;

  // ---------------------------------------------------------------------------
  // Read address issue
  // ---------------------------------------------------------------------------
  wire [`KME_AXI_ID_W-1:0] tbl_id;
  wire [       ADDR_W-1:0] tbl_addr;
  wire [       DESC_W-1:0] tbl_desc;
  wire [`KME_AXI_ID_W-1:0] release_id;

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
      .allocated    (allocated)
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
  kme_fetch_rd #(
      .REDUCE(REDUCE)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .halt         (halt),
      .prm_ten_bit  (prm_ten_bit),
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
      .tbl_fill     (tbl_desc[D_FILL]),
      .tbl_lim      (tbl_desc[D_LIM+:6]),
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
      .bad_valid    (bad_valid),
      .bad_addr     (bad_addr),
      .bad_src      (bad_src),
      .bad_resp     (bad_resp),
      .busy         (busy)
  );

endmodule
