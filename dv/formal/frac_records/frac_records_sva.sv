// =============================================================================
// frac_records_sva.sv : record order and room checks of the results unit
// =============================================================================
`include "kme_frac_defs.vh"

module frac_records_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         job_clear,
    input logic [                 15:0] prm_tag,
    input logic [                  1:0] prm_block,
    input logic                         rec_valid,
    input logic                         rec_bi,
    input logic                         rec_ref,
    input logic [                 11:0] rec_block_x,
    input logic [                 11:0] rec_block_y,
    input logic [`KME_FRAC_QMV_X_W-1:0] rec_mv_x,
    input logic [`KME_FRAC_QMV_Y_W-1:0] rec_mv_y,
    input logic [ `KME_FRAC_SATD_W-1:0] rec_satd,
    input logic [ `KME_FRAC_COST_W-1:0] rec_cost,
    input logic [      `KME_FLAG_W-1:0] rec_flags,
    input logic                         rec_fedge,
    input logic                         rec_free,
    input logic                         trl_valid,
    input logic                         trl_ready,
    input logic                         trl_sent,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tready,
    input logic [ `KME_AXIS_DATA_W-1:0] m_axis_tdata,
    input logic                         m_axis_tlast
);

  localparam int DEPTH = `KME_FRAC_OUT_DEPTH;
  localparam int SHADOW = 32;
  localparam int BEAT_W = `KME_AXIS_DATA_W;

  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

  wire clear = !rst_n || job_clear;
  wire record_taken = m_axis_tvalid && m_axis_tready && !m_axis_tlast;
  wire trl_fire = trl_valid && trl_ready;

  // ---------------------------------------------------------------------------
  // Shadow of the pushed records
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] shadow[SHADOW];
  int pushed;
  int taken;

  function automatic logic [BEAT_W-1:0] record_beat();
    record_beat = '0;
    record_beat[1:0] = rec_bi ? 2'd3 : 2'd1;
    record_beat[43:32] = rec_block_x;
    record_beat[55:44] = rec_block_y;
    record_beat[97:75] = rec_satd;
    record_beat[121:98] = rec_cost;
    if (!rec_bi) begin
      record_beat[2] = rec_ref;
      record_beat[7:5] = rec_flags;
      record_beat[8] = rec_fedge;
      record_beat[65:56] = rec_mv_x;
      record_beat[74:66] = rec_mv_y;
    end
  endfunction

  always @(posedge clk) begin
    if (clear) begin
      pushed <= 0;
      taken  <= 0;
    end else begin
      if (rec_valid) begin
        shadow[pushed%SHADOW] <= record_beat();
        pushed <= pushed + 1;
      end
      if (record_taken) taken <= taken + 1;
    end
  end

  wire [BEAT_W-1:0] expected = shadow[taken%SHADOW];
  wire              fields_match = m_axis_tdata[121:32] == expected[121:32] && m_axis_tdata[8:5] == expected[8:5]
      && m_axis_tdata[2:0] == expected[2:0];
  wire              job_fields = m_axis_tdata[31:16] == prm_tag && m_axis_tdata[4:3] == prm_block;

  // ---------------------------------------------------------------------------
  // Nothing lost, duplicated or reordered
  // ---------------------------------------------------------------------------
  a_record_order :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      record_taken |-> taken < pushed && fields_match && job_fields)
  else $error("record beat differs from the next pushed record");

  a_record_room :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n) pushed - taken <= DEPTH)
  else $error("more records held than the output FIFO has room for");

  // ---------------------------------------------------------------------------
  // Trailer after the records, rec_free once per record
  // ---------------------------------------------------------------------------
  a_trailer_last :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      trl_fire |-> pushed == taken || (pushed == taken + 1 && record_taken))
  else $error("trailer accepted while records are held");

  a_trailer_sent :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      trl_sent == (m_axis_tvalid && m_axis_tready && m_axis_tlast))
  else $error("trl_sent differs from the trailer handshake");

  a_free_once :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      record_taken |=> rec_free)
  else $error("record left without rec_free");

  a_free_only :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      !record_taken |=> !rec_free)
  else $error("rec_free without a record leaving");

endmodule

bind kme_frac_results frac_records_sva u_records_sva (.*);
