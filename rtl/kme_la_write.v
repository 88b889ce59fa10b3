// =============================================================================
// kme_la_write.v : lookahead writer on AW, W and B
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_write (
    input  wire clk,
    input  wire rst_n,
    input  wire job_clear,
    input  wire job_stop,
    output wire idle,

    // Job parameters
    input wire                        prm_ten_bit,
    input wire [    `KME_WIDTH_W-1:0] prm_low_width,
    input wire [   `KME_HEIGHT_W-1:0] prm_low_height,
    input wire [ `KME_AXI_ADDR_W-1:0] prm_out_base,
    input wire [ `KME_LA_PITCH_W-1:0] prm_out_pitch,
    input wire [ `KME_AXI_ADDR_W-1:0] prm_map_base,
    input wire [ `KME_LA_PITCH_W-1:0] prm_map_pitch,
    input wire [ `KME_AXI_ADDR_W-1:0] prm_sum_addr,
    input wire [`KME_AXI_LIMIT_W-1:0] prm_wr_limit,

    // Current buffer, consumer 2
    input  wire [               3:0] cb_slot_full,
    output wire                      cb_rd_valid,
    input  wire                      cb_rd_ready,
    output wire [               1:0] cb_rd_slot,
    output wire [               1:0] cb_rd_trow,
    output wire [               1:0] cb_rd_tcol,
    output wire [    `KME_TAG_W-1:0] cb_rd_tag,
    input  wire                      cb_rs_valid,
    input  wire [    `KME_TAG_W-1:0] cb_rs_tag,
    input  wire [`KME_TILE_BITS-1:0] cb_rs_tile,
    output wire                      cb_release_valid,
    output wire [               1:0] cb_release_slot,

    // Map beats from the results unit
    input  wire                       mw_valid,
    output wire                       mw_ready,
    input  wire [ `KME_CTU_IDX_W-1:0] mw_col,
    input  wire [ `KME_CTU_IDX_W-1:0] mw_row,
    input  wire [                2:0] mw_brow,
    input  wire [                2:0] mw_beats,
    input  wire [`KME_AXI_DATA_W-1:0] mw_data,
    input  wire [`KME_AXI_STRB_W-1:0] mw_strb,
    input  wire                       mw_last,

    // Summary
    input wire                        sum_valid,
    input wire [`KME_LA_SUM_BITS-1:0] sum_data,
    input wire                        rd_idle,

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

    // Status
    output wire                       err_valid,
    output wire [`KME_AXI_ADDR_W-1:0] err_addr,
    output wire [     `KME_SRC_W-1:0] err_src,
    output wire [                1:0] err_resp,
    output wire                       done
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam DATA_W = `KME_AXI_DATA_W;
  localparam STRB_W = `KME_AXI_STRB_W;
  localparam KIND_W = `KME_LA_WR_KIND_W;
  localparam RING = `KME_LA_WR_RING;
  localparam RING_W = `KME_LA_WR_RING_W;
  localparam COUNT_W = `KME_AXI_LIMIT_W;

  localparam [COUNT_W-1:0] RING_FULL = RING;

  localparam [KIND_W-1:0] KIND_LOWRES = `KME_LA_WR_LOWRES;
  localparam [KIND_W-1:0] KIND_MAP = `KME_LA_WR_MAP;
  localparam [KIND_W-1:0] KIND_SUMMARY = `KME_LA_WR_SUMMARY;

  // ---------------------------------------------------------------------------
  // Stop
  // ---------------------------------------------------------------------------
  reg  err_flag_reg;
  wire halt;

  assign halt = job_stop || err_flag_reg;

  // ---------------------------------------------------------------------------
  // Lowres rows and map rows
  // ---------------------------------------------------------------------------
  wire              low_req_valid;
  wire              low_req_ready;
  wire [ADDR_W-1:0] low_req_addr;
  wire [       1:0] low_req_len;
  wire              low_beat_valid;
  wire              low_beat_ready;
  wire [DATA_W-1:0] low_beat_data;
  wire [STRB_W-1:0] low_beat_strb;
  wire              low_finished;
  wire              low_reads_idle;

  kme_la_write_low u_low (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .halt            (halt),
      .prm_ten_bit     (prm_ten_bit),
      .prm_low_width   (prm_low_width),
      .prm_low_height  (prm_low_height),
      .prm_out_base    (prm_out_base),
      .prm_out_pitch   (prm_out_pitch),
      .cb_slot_full    (cb_slot_full),
      .cb_rd_valid     (cb_rd_valid),
      .cb_rd_ready     (cb_rd_ready),
      .cb_rd_slot      (cb_rd_slot),
      .cb_rd_trow      (cb_rd_trow),
      .cb_rd_tcol      (cb_rd_tcol),
      .cb_rd_tag       (cb_rd_tag),
      .cb_rs_valid     (cb_rs_valid),
      .cb_rs_tag       (cb_rs_tag),
      .cb_rs_tile      (cb_rs_tile),
      .cb_release_valid(cb_release_valid),
      .cb_release_slot (cb_release_slot),
      .req_valid       (low_req_valid),
      .req_ready       (low_req_ready),
      .req_addr        (low_req_addr),
      .req_len         (low_req_len),
      .beat_valid      (low_beat_valid),
      .beat_ready      (low_beat_ready),
      .beat_data       (low_beat_data),
      .beat_strb       (low_beat_strb),
      .finished        (low_finished),
      .reads_idle      (low_reads_idle)
  );

  wire              map_req_valid;
  wire              map_req_ready;
  wire [ADDR_W-1:0] map_req_addr;
  wire [       1:0] map_req_len;
  wire              map_beat_valid;
  wire              map_beat_ready;
  wire [DATA_W-1:0] map_beat_data;
  wire [STRB_W-1:0] map_beat_strb;
  wire              map_finished;

  kme_la_write_map u_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .halt          (halt),
      .prm_low_width (prm_low_width),
      .prm_low_height(prm_low_height),
      .prm_map_base  (prm_map_base),
      .prm_map_pitch (prm_map_pitch),
      .mw_valid      (mw_valid),
      .mw_ready      (mw_ready),
      .mw_col        (mw_col),
      .mw_row        (mw_row),
      .mw_brow       (mw_brow),
      .mw_beats      (mw_beats),
      .mw_data       (mw_data),
      .mw_strb       (mw_strb),
      .mw_last       (mw_last),
      .req_valid     (map_req_valid),
      .req_ready     (map_req_ready),
      .req_addr      (map_req_addr),
      .req_len       (map_req_len),
      .beat_valid    (map_beat_valid),
      .beat_ready    (map_beat_ready),
      .beat_data     (map_beat_data),
      .beat_strb     (map_beat_strb),
      .finished      (map_finished)
  );

  // ---------------------------------------------------------------------------
  // Bursts in flight
  // ---------------------------------------------------------------------------
  // A burst enters the ring when its AWVALID is raised and leaves at its
  // response. Its W beats may leave before its AW handshake, which AXI
  // allows, because a subordinate can wait for WVALID before AWREADY.
  reg  [ ADDR_W-1:0] ring_addr      [0:RING-1];
  reg  [ KIND_W-1:0] ring_kind      [0:RING-1];
  reg  [        1:0] ring_len       [0:RING-1];
  reg  [ RING_W-1:0] tail_reg;
  reg  [ RING_W-1:0] w_ptr_reg;
  reg  [ RING_W-1:0] b_ptr_reg;
  reg  [COUNT_W-1:0] ring_count_reg;
  reg  [COUNT_W-1:0] w_count_reg;

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------
  reg                aw_valid_reg;
  reg  [ ADDR_W-1:0] aw_addr_reg;
  reg  [        1:0] aw_len_reg;
  reg                prefer_map_reg;
  reg                sum_sent_reg;

  wire               aw_fire;
  wire               may_raise;
  wire               sum_due;
  wire               raise_sum;
  wire               raise_low;
  wire               raise_map;
  wire               raise;
  wire [ ADDR_W-1:0] raise_addr;
  wire [        1:0] raise_len;
  wire [ KIND_W-1:0] raise_kind;

  assign aw_fire = aw_valid_reg && m_axi_awready;

  // The ring count takes a burst from its AWVALID to its response, so it also
  // bounds the bursts sent and awaiting a response. The submit check keeps the
  // write limit within the ring.
  assign may_raise = !aw_valid_reg && !halt && (ring_count_reg < prm_wr_limit) &&
                     (ring_count_reg != RING_FULL);

  assign sum_due = sum_valid && rd_idle && low_finished && map_finished && !sum_sent_reg &&
                   (ring_count_reg == {COUNT_W{1'b0}});

  assign raise_sum = may_raise && sum_due;
  assign raise_low = may_raise && !sum_due && low_req_valid && (!map_req_valid || !prefer_map_reg);
  assign raise_map = may_raise && !sum_due && map_req_valid && (!low_req_valid || prefer_map_reg);
  assign raise = raise_sum || raise_low || raise_map;

  assign raise_addr = raise_sum ? prm_sum_addr : raise_low ? low_req_addr : map_req_addr;
  assign raise_len = raise_sum ? 2'd0 : raise_low ? low_req_len : map_req_len;
  assign raise_kind = raise_sum ? KIND_SUMMARY : raise_low ? KIND_LOWRES : KIND_MAP;

  assign low_req_ready = raise_low;
  assign map_req_ready = raise_map;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      aw_valid_reg   <= 1'b0;
      prefer_map_reg <= 1'b0;
      sum_sent_reg   <= 1'b0;
    end else begin
      if (raise) begin
        aw_valid_reg <= 1'b1;
      end else if (aw_fire) begin
        aw_valid_reg <= 1'b0;
      end
      if (raise_low) begin
        prefer_map_reg <= 1'b1;
      end else if (raise_map) begin
        prefer_map_reg <= 1'b0;
      end
      if (raise_sum) begin
        sum_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (raise) begin
      aw_addr_reg         <= raise_addr;
      aw_len_reg          <= raise_len;
      ring_addr[tail_reg] <= raise_addr;
      ring_kind[tail_reg] <= raise_kind;
      ring_len[tail_reg]  <= raise_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Data channel
  // ---------------------------------------------------------------------------
  // Beats pass through a two-entry buffer, so wready reaches no source.
  reg  [DATA_W-1:0] out_data       [0:1];
  reg  [STRB_W-1:0] out_strb       [0:1];
  reg               out_last       [0:1];
  reg               out_wr_reg;
  reg               out_rd_reg;
  reg  [       1:0] out_count_reg;
  reg  [       1:0] beat_reg;

  wire [KIND_W-1:0] w_kind;
  wire [       1:0] w_len;
  wire              w_source_valid;
  wire              w_load;
  wire              w_end;
  wire              w_fire;
  wire [DATA_W-1:0] w_data;
  wire [STRB_W-1:0] w_strb;

  assign w_kind = ring_kind[w_ptr_reg];
  assign w_len = ring_len[w_ptr_reg];
  assign w_source_valid = (w_kind == KIND_LOWRES) ? low_beat_valid :
                          (w_kind == KIND_MAP) ? map_beat_valid : 1'b1;
  assign w_load = (w_count_reg != {COUNT_W{1'b0}}) && (out_count_reg != 2'd2) && w_source_valid;
  assign w_end = w_load && (beat_reg == w_len);
  assign w_fire = m_axi_wvalid && m_axi_wready;

  assign low_beat_ready = w_load && (w_kind == KIND_LOWRES);
  assign map_beat_ready = w_load && (w_kind == KIND_MAP);

  assign w_data = (w_kind == KIND_LOWRES) ? low_beat_data :
                  (w_kind == KIND_MAP) ? map_beat_data : sum_data;
  assign w_strb = (w_kind == KIND_LOWRES) ? low_beat_strb :
                  (w_kind == KIND_MAP) ? map_beat_strb : {STRB_W{1'b1}};

  always @(posedge clk) begin
    if (w_load) begin
      out_data[out_wr_reg] <= w_data;
      out_strb[out_wr_reg] <= w_strb;
      out_last[out_wr_reg] <= w_end;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      out_wr_reg    <= 1'b0;
      out_rd_reg    <= 1'b0;
      out_count_reg <= 2'd0;
      beat_reg      <= 2'd0;
    end else begin
      if (w_load) begin
        out_wr_reg <= !out_wr_reg;
        beat_reg   <= w_end ? 2'd0 : beat_reg + 2'd1;
      end
      if (w_fire) begin
        out_rd_reg <= !out_rd_reg;
      end
      out_count_reg <= out_count_reg + {1'b0, w_load} - {1'b0, w_fire};
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  reg                   err_valid_reg;
  reg  [    ADDR_W-1:0] err_addr_reg;
  reg  [`KME_SRC_W-1:0] err_src_reg;
  reg  [           1:0] err_resp_reg;
  reg                   done_reg;

  wire                  b_fire;
  wire                  b_bad;
  wire [    KIND_W-1:0] b_kind;
  wire [`KME_SRC_W-1:0] b_src;

  assign b_fire = m_axi_bvalid && m_axi_bready && (ring_count_reg != {COUNT_W{1'b0}});
  assign b_bad = b_fire && (m_axi_bresp != `KME_RESP_OKAY);
  assign b_kind = ring_kind[b_ptr_reg];
  assign b_src = (b_kind == KIND_LOWRES) ? `KME_LA_SRC_LOWRES :
                 (b_kind == KIND_MAP) ? `KME_LA_SRC_MAP : `KME_LA_SRC_SUMMARY;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      tail_reg       <= {RING_W{1'b0}};
      w_ptr_reg      <= {RING_W{1'b0}};
      b_ptr_reg      <= {RING_W{1'b0}};
      ring_count_reg <= {COUNT_W{1'b0}};
      w_count_reg    <= {COUNT_W{1'b0}};
      err_flag_reg   <= 1'b0;
      err_valid_reg  <= 1'b0;
      err_addr_reg   <= {ADDR_W{1'b0}};
      err_src_reg    <= {`KME_SRC_W{1'b0}};
      err_resp_reg   <= 2'd0;
      done_reg       <= 1'b0;
    end else begin
      if (raise) begin
        tail_reg <= tail_reg + {{(RING_W - 1) {1'b0}}, 1'b1};
      end
      if (w_end) begin
        w_ptr_reg <= w_ptr_reg + {{(RING_W - 1) {1'b0}}, 1'b1};
      end
      if (b_fire) begin
        b_ptr_reg <= b_ptr_reg + {{(RING_W - 1) {1'b0}}, 1'b1};
      end
      ring_count_reg <= ring_count_reg + {{(COUNT_W - 1) {1'b0}}, raise} -
                        {{(COUNT_W - 1) {1'b0}}, b_fire};
      w_count_reg <= w_count_reg + {{(COUNT_W - 1) {1'b0}}, raise} -
                     {{(COUNT_W - 1) {1'b0}}, w_end};

      // First failed response of the job
      err_valid_reg <= 1'b0;
      if (b_bad && !err_flag_reg) begin
        err_flag_reg  <= 1'b1;
        err_valid_reg <= 1'b1;
        err_addr_reg  <= ring_addr[b_ptr_reg];
        err_src_reg   <= b_src;
        err_resp_reg  <= m_axi_bresp;
      end

      if (b_fire && !b_bad && (b_kind == KIND_SUMMARY)) begin
        done_reg <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign m_axi_awid = {`KME_AXI_ID_W{1'b0}};
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = {6'd0, aw_len_reg};
  assign m_axi_awsize = `KME_AXI_SIZE_32B;
  assign m_axi_awburst = `KME_AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = `KME_AXI_CACHE;
  assign m_axi_awprot = `KME_AXI_PROT;
  assign m_axi_awqos = 4'd0;
  assign m_axi_awvalid = aw_valid_reg && rst_n;

  assign m_axi_wdata = out_data[out_rd_reg];
  assign m_axi_wstrb = out_strb[out_rd_reg];
  assign m_axi_wlast = out_last[out_rd_reg];
  assign m_axi_wvalid = (out_count_reg != 2'd0) && rst_n;

  assign m_axi_bready = rst_n;

  assign err_valid = err_valid_reg;
  assign err_addr = err_addr_reg;
  assign err_src = err_src_reg;
  assign err_resp = err_resp_reg;
  assign done = done_reg;

  assign idle          = !aw_valid_reg && (ring_count_reg == {COUNT_W{1'b0}}) &&
                         (out_count_reg == 2'd0) && low_reads_idle;

endmodule
