// =============================================================================
// kme_la_write_sva.sv : writer channel, order, region and FIFO checks
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_write_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         job_clear,
    input logic                         idle,
    input logic                         prm_ten_bit,
    input logic [     `KME_WIDTH_W-1:0] prm_low_width,
    input logic [    `KME_HEIGHT_W-1:0] prm_low_height,
    input logic [  `KME_AXI_ADDR_W-1:0] prm_out_base,
    input logic [  `KME_LA_PITCH_W-1:0] prm_out_pitch,
    input logic [  `KME_AXI_ADDR_W-1:0] prm_map_base,
    input logic [  `KME_LA_PITCH_W-1:0] prm_map_pitch,
    input logic [  `KME_AXI_ADDR_W-1:0] prm_sum_addr,
    input logic [ `KME_AXI_LIMIT_W-1:0] prm_wr_limit,
    input logic                         cb_rd_valid,
    input logic                         cb_rd_ready,
    input logic [                  1:0] cb_rd_slot,
    input logic [                  1:0] cb_rd_trow,
    input logic [                  1:0] cb_rd_tcol,
    input logic [       `KME_TAG_W-1:0] cb_rd_tag,
    input logic                         cb_rs_valid,
    input logic                         cb_release_valid,
    input logic                         mw_valid,
    input logic                         mw_ready,
    input logic [   `KME_CTU_IDX_W-1:0] mw_col,
    input logic [   `KME_CTU_IDX_W-1:0] mw_row,
    input logic [                  2:0] mw_brow,
    input logic [                  2:0] mw_beats,
    input logic [  `KME_AXI_DATA_W-1:0] mw_data,
    input logic [  `KME_AXI_STRB_W-1:0] mw_strb,
    input logic                         mw_last,
    input logic                         sum_valid,
    input logic                         rd_idle,
    input logic [    `KME_AXI_ID_W-1:0] m_axi_awid,
    input logic [  `KME_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                  7:0] m_axi_awlen,
    input logic [                  2:0] m_axi_awsize,
    input logic [                  1:0] m_axi_awburst,
    input logic                         m_axi_awlock,
    input logic [                  3:0] m_axi_awcache,
    input logic [                  2:0] m_axi_awprot,
    input logic [                  3:0] m_axi_awqos,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic [  `KME_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [  `KME_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                         m_axi_wlast,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic [                  1:0] m_axi_bresp,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic                         err_valid,
    input logic                         done,
    input logic [`KME_LA_WR_KIND_W-1:0] aw_kind,
    input logic                         raise,
    input logic [ `KME_AXI_LIMIT_W-1:0] ring_count_reg,
    input logic [ `KME_AXI_LIMIT_W-1:0] w_count_reg,
    input logic [                  1:0] out_count_reg,
    input logic [`KME_LA_WR_KIND_W-1:0] w_kind,
    input logic                         low_beat_valid,
    input logic                         map_beat_valid,
    input logic                         b_fire,
    input logic [`KME_LA_WR_KIND_W-1:0] b_kind,
    input logic [                  3:0] low_reserved,
    input logic [                  3:0] low_written,
    input logic [                  3:0] low_row_count,
    input logic [                  3:0] low_complete,
    input logic [                  4:0] low_flight,
    input logic [                  2:0] map_count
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

  localparam int RING = `KME_LA_WR_RING;
  localparam int LOW_DEPTH = `KME_LA_WR_LOW_DEPTH;
  localparam int MAP_DEPTH = `KME_LA_WR_MAP_DEPTH;
  localparam logic [1:0] OKAY = `KME_RESP_OKAY;
  localparam logic [`KME_LA_WR_KIND_W-1:0] KIND_SUMMARY = `KME_LA_WR_SUMMARY;

  wire             aw_fire = m_axi_awvalid && m_axi_awready;
  wire             w_fire = m_axi_wvalid && m_axi_wready;
  wire             b_take = m_axi_bvalid && m_axi_bready;
  wire             aw_new;

  // ---------------------------------------------------------------------------
  // Burst book-keeping
  // ---------------------------------------------------------------------------
  // Counts run from reset, because every job ends with all its bursts done.
  // A burst is raised in the first cycle of its AWVALID, and its length and
  // address are queued then, because its W beats may come before AWREADY.
  bit              aw_wait;
  int              raised;
  int              aw_count;
  int              w_done;
  int              b_count;
  int              beat;
  int              err_count;
  int              map_taken;
  int              len_q                                    [$];
  longint unsigned addr_q                                   [$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait   <= 1'b0;
      raised    <= 0;
      aw_count  <= 0;
      w_done    <= 0;
      b_count   <= 0;
      beat      <= 0;
      err_count <= 0;
      map_taken <= 0;
      len_q.delete();
      addr_q.delete();
    end else begin
      aw_wait <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        raised <= raised + 1;
        len_q.push_back(int'(m_axi_awlen));
        addr_q.push_back(longint'(m_axi_awaddr));
      end
      if (aw_fire) aw_count <= aw_count + 1;
      if (w_fire) begin
        if (m_axi_wlast) begin
          beat   <= 0;
          w_done <= w_done + 1;
          if (len_q.size() > 0) begin
            void'(len_q.pop_front());
            void'(addr_q.pop_front());
          end
        end else begin
          beat <= beat + 1;
        end
      end
      if (b_take) b_count <= b_count + 1;
      if (job_clear) err_count <= 0;
      else if (err_valid) err_count <= err_count + 1;
      if (job_clear) map_taken <= 0;
      else if (mw_valid && mw_ready) map_taken <= mw_last ? 0 : map_taken + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write sets of the job
  // ---------------------------------------------------------------------------
  function automatic bit in_sets(longint unsigned a);
    longint unsigned off;
    longint unsigned pitch;
    longint unsigned row_bytes;
    longint unsigned map_rows;
    off       = a - longint'(prm_out_base);
    pitch     = longint'(prm_out_pitch);
    row_bytes = longint'(prm_low_width) * (prm_ten_bit ? 2 : 1);
    if (a >= longint'(prm_out_base) && pitch != 0 && off / pitch < longint'(prm_low_height) &&
        off % pitch < row_bytes)
      return 1;
    off      = a - longint'(prm_map_base);
    pitch    = longint'(prm_map_pitch);
    map_rows = (longint'(prm_low_height) + 7) / 8;
    if (a >= longint'(prm_map_base) && pitch != 0 && off / pitch < map_rows &&
        off % pitch < 2 * longint'(prm_low_width))
      return 1;
    if (a >= longint'(prm_sum_addr) && a < longint'(prm_sum_addr) + 32) return 1;
    return 0;
  endfunction

  function automatic bit beat_in_sets(longint unsigned a, logic [`KME_AXI_STRB_W-1:0] strb);
    for (int i = 0; i < `KME_AXI_STRB_W; i++) begin
      if (strb[i] && !in_sets(a + i)) return 0;
    end
    return 1;
  endfunction

  int outstanding;
  assign aw_new      = m_axi_awvalid && !aw_wait;
  assign outstanding = aw_count - b_count;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !cb_rd_valid && !mw_ready &&
      !cb_release_valid);

  // ---------------------------------------------------------------------------
  // Address channel
  // ---------------------------------------------------------------------------
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awid == '0 && m_axi_awsize == `KME_AXI_SIZE_32B && m_axi_awburst == `KME_AXI_BURST_INCR &&
      !m_axi_awlock && m_axi_awcache == `KME_AXI_CACHE && m_axi_awprot == `KME_AXI_PROT &&
      m_axi_awqos == 4'd0)
  else $error("fixed AW attributes wrong");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awaddr[4:0] == 5'd0 && m_axi_awlen <= 8'd3 &&
      int'(m_axi_awaddr[11:0]) + 32 * (int'(m_axi_awlen) + 1) <= 4096)
  else
    $error(
        "burst at %h, length %0d, is unaligned, too long or crosses 4 KB", m_axi_awaddr, m_axi_awlen
    );

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW dropped or changed while stalled");

  a_aw_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= int'(prm_wr_limit))
  else $error("%0d bursts await a response at write limit %0d", outstanding, prm_wr_limit);

  // The limit counts a burst from its AWVALID
  a_raised_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      raised + int'(aw_new) - b_count <= int'(prm_wr_limit))
  else
    $error("%0d bursts raised and unanswered at write limit %0d", raised - b_count, prm_wr_limit);

  // ---------------------------------------------------------------------------
  // Data channel
  // ---------------------------------------------------------------------------
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W dropped or changed while stalled");

  // W beats only of a burst whose AWVALID has been raised
  a_w_after_awvalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> w_done < raised + int'(aw_new))
  else $error("W beat of a burst whose AWVALID was not raised");

  // The burst of a W beat is the oldest queued one, or the one raised in
  // the same cycle when none is queued
  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> m_axi_wlast == (beat == (len_q.size() > 0 ? len_q[0] : int'(m_axi_awlen))))
  else $error("wlast on beat %0d of a burst of %0d beats", beat, m_axi_awlen + 1);

  a_w_in_sets :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> beat_in_sets(
      (addr_q.size() > 0 ? addr_q[0] : longint'(m_axi_awaddr)) + 32 * beat, m_axi_wstrb
  ))
  else $error("W beat %0d writes outside the job's write sets", beat);

  // ---------------------------------------------------------------------------
  // Responses, summary and done
  // ---------------------------------------------------------------------------
  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) m_axi_bready)
  else $error("B not accepted");

  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> w_done > b_count && aw_count > b_count)
  else $error("B response for a burst whose address or W beats are not all sent");

  a_summary_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && aw_kind == `KME_LA_WR_SUMMARY |->
      outstanding == 0 && sum_valid && rd_idle)
  else $error("summary address sent before every earlier write has its response");

  a_summary_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && aw_kind == `KME_LA_WR_SUMMARY |->
      m_axi_awaddr == prm_sum_addr && m_axi_awlen == 8'd0)
  else $error("summary burst at %h", m_axi_awaddr);

  a_done_after_summary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !job_clear && done && !$past(
      done
  ) |-> $past(
      b_fire && b_kind == KIND_SUMMARY && m_axi_bresp == OKAY
  ))
  else $error("done without the summary's OKAY response");

  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_count == 0)
  else $error("second error reported in one job");

  // A drain completes every burst whose AWVALID was raised, so the WLAST
  // count meets the address count
  a_idle_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> raised == aw_count && aw_count == b_count && w_done == aw_count && !m_axi_awvalid &&
      !m_axi_wvalid)
  else $error("idle with a burst unfinished");

  // ---------------------------------------------------------------------------
  // Current buffer reads
  // ---------------------------------------------------------------------------
  a_cb_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      cb_rd_valid && !cb_rd_ready |=> cb_rd_valid && $stable(
      cb_rd_slot
  ) && $stable(
      cb_rd_trow
  ) && $stable(
      cb_rd_tcol
  ) && $stable(
      cb_rd_tag
  ))
  else $error("tile read dropped or changed while stalled");

  a_cb_rs_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cb_rs_valid |-> low_flight != 5'd0)
  else $error("tile returned with no read in flight");

  // ---------------------------------------------------------------------------
  // Map beats from the results unit
  // ---------------------------------------------------------------------------
  a_mw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      mw_valid && !mw_ready |=> mw_valid && $stable(
      mw_col
  ) && $stable(
      mw_row
  ) && $stable(
      mw_brow
  ) && $stable(
      mw_beats
  ) && $stable(
      mw_data
  ) && $stable(
      mw_strb
  ) && $stable(
      mw_last
  ))
  else $error("map beat dropped or changed while stalled");

  a_mw_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      mw_valid |-> mw_beats >= 3'd1 && mw_beats <= 3'd4 && mw_last == (map_taken + 1 == int'(mw_beats)))
  else $error("map row of %0d beats ends on beat %0d", mw_beats, map_taken + 1);

  // ---------------------------------------------------------------------------
  // FIFOs
  // ---------------------------------------------------------------------------
  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_count_reg <= RING && w_count_reg <= ring_count_reg)
  else $error("burst ring past its depth");

  a_ring_push :
  assert property (@(posedge clk) disable iff (!rst_n) raise |-> ring_count_reg < RING)
  else $error("burst pushed into a full ring");

  a_out_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) out_count_reg <= 2'd2)
  else $error("W buffer past its depth");

  a_low_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
      low_reserved <= LOW_DEPTH && low_written <= low_reserved && low_row_count <= low_reserved &&
      low_complete <= low_row_count)
  else $error("lowres beat FIFO or row queue past its depth");

  a_map_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) map_count <= MAP_DEPTH)
  else $error("map beat FIFO past its depth");

  // A raised burst holds its beats, so W never waits on a source
  a_low_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_count_reg != '0 && w_kind == `KME_LA_WR_LOWRES |-> low_beat_valid)
  else $error("lowres burst sent without its beats");

  a_map_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_count_reg != '0 && w_kind == `KME_LA_WR_MAP |-> map_beat_valid)
  else $error("map burst sent without its beats");

endmodule

bind kme_la_write kme_la_write_sva u_sva (
    .*,
    .aw_kind      (ring_kind[tail_reg-1'b1]),
    .low_reserved (u_low.reserved_reg),
    .low_written  (u_low.written_reg),
    .low_row_count(u_low.row_q_count_reg),
    .low_complete (u_low.complete_reg),
    .low_flight   (u_low.flight_reg),
    .map_count    (u_map.count_reg)
);
