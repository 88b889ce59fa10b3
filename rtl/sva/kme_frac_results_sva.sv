// =============================================================================
// kme_frac_results_sva.sv : output FIFO, stream and trailer checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_results_sva (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          job_clear,
    input logic                          rec_valid,
    input logic                          rec_free,
    input logic                          trl_valid,
    input logic                          trl_ready,
    input logic [                  15:0] trl_tag,
    input logic [     `KME_STATUS_W-1:0] trl_status,
    input logic                          trl_sent,
    input logic                          m_axis_tvalid,
    input logic                          m_axis_tready,
    input logic [  `KME_AXIS_DATA_W-1:0] m_axis_tdata,
    input logic                          m_axis_tlast,
    input logic                          idle,
    input logic [`KME_FRAC_OUT_ADDR_W:0] level_reg,
    input logic                          pop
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

  localparam logic [`KME_FRAC_OUT_ADDR_W:0] DEPTH = `KME_FRAC_OUT_DEPTH;

  wire beat_taken = m_axis_tvalid && m_axis_tready;
  wire trl_fire = trl_valid && trl_ready;

  // Records held from their push until their beat is taken
  int  held;

  always @(posedge clk) begin
    if (!rst_n || job_clear) held <= 0;
    else held <= held + int'(rec_valid) - int'(beat_taken && !m_axis_tlast);
  end

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) rec_valid |-> level_reg != DEPTH)
  else $error("record pushed into a full FIFO");

  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) level_reg <= DEPTH)
  else $error("FIFO level past its depth");

  a_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) held <= int'(DEPTH))
  else $error("more records held than the sequencer can reserve");

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) pop |-> level_reg != 0)
  else $error("pop of an empty FIFO");

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid && !trl_ready)
  else $error("valid or ready while in reset");

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("stream beat changed before it was taken");

  a_beat_type :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axis_tvalid |-> m_axis_tdata[`KME_B_TYPE] != 2'd0)
  else $error("beat of unknown type");

  a_tlast_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axis_tvalid |-> m_axis_tlast == (m_axis_tdata[`KME_B_TYPE] == `KME_TYPE_TRAILER))
  else $error("tlast not exactly on trailers");

  a_free_per_record :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      beat_taken && !m_axis_tlast |=> rec_free)
  else $error("record left without rec_free");

  a_free_only_record :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) rec_free |-> $past(
      beat_taken && !m_axis_tlast
  ))
  else $error("rec_free without a record leaving");

  // ---------------------------------------------------------------------------
  // Trailers
  // ---------------------------------------------------------------------------
  a_trailer_after_records :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) trl_fire |-> level_reg == 0)
  else $error("trailer accepted while records are queued");

  a_no_record_while_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) trl_fire |-> !rec_valid)
  else $error("record pushed with a trailer command");

  a_trl_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      trl_sent == (beat_taken && m_axis_tlast))
  else $error("trl_sent differs from the trailer handshake");

  a_trl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      trl_valid && !trl_ready |=> trl_valid && $stable(
      trl_tag
  ) && $stable(
      trl_status
  ))
  else $error("trailer command changed before it was accepted");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      idle |-> level_reg == 0 && !m_axis_tvalid && !trl_valid)
  else $error("idle while records or a trailer are pending");

endmodule

bind kme_frac_results kme_frac_results_sva u_sva (.*);
