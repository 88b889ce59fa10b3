// =============================================================================
// kme_results_sva.sv : results stream, half and trailer checks
// =============================================================================
`include "kme_defs.vh"

module kme_results_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        job_clear,
    input wire                        ctu_valid,
    input wire                        ctu_ready,
    input wire [    `KME_REC_IDX_W:0] ctu_nrec,
    input wire                        done_valid,
    input wire                        done_half,
    input wire [  `KME_REC_IDX_W-1:0] done_index,
    input wire                        trl_valid,
    input wire                        trl_ready,
    input wire [                15:0] trl_tag,
    input wire [   `KME_STATUS_W-1:0] trl_status,
    input wire                        trl_sent,
    input wire                        m_axis_tvalid,
    input wire                        m_axis_tready,
    input wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata,
    input wire                        m_axis_tlast,
    input wire                        idle,
    input wire                        send_fire,
    input wire                        send_bank,
    input wire                        read_valid_reg,
    input wire                        skid_valid_reg,
    input wire                        beat_valid_reg,
    input wire                        skid_from_read,
    input wire                        beat_from_skid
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

  localparam INDEX_W = `KME_REC_IDX_W;
  localparam HALF_DEPTH = 1 << INDEX_W;
  localparam ENTRY_N = 2 * HALF_DEPTH;
  localparam COUNT_W = `KME_REC_COUNT_W;

  // ---------------------------------------------------------------------------
  // Model of halves, entries and counts
  // ---------------------------------------------------------------------------
  // Kept from the ports alone: a half is held from its allocation until the
  // beat of its last record is taken, and a trailer command drops them all.
  wire               ctu_fire;
  wire               trl_fire;
  wire               beat_taken;
  wire               record_taken;
  wire               trailer_taken;
  wire               ctu_waits;
  wire [  INDEX_W:0] done_addr;

  reg  [        1:0] held_reg;
  reg                alloc_half_reg;
  reg                send_half_reg;
  reg  [  INDEX_W:0] nrec_reg       [0:1];
  reg  [  INDEX_W:0] sent_reg;
  reg  [ENTRY_N-1:0] written_reg;
  reg  [COUNT_W-1:0] records_reg;
  reg  [        1:0] pending_reg;

  assign ctu_fire      = ctu_valid && ctu_ready;
  assign trl_fire      = trl_valid && trl_ready;
  assign beat_taken    = m_axis_tvalid && m_axis_tready;
  assign record_taken  = beat_taken && m_axis_tdata[`KME_B_TYPE] == `KME_TYPE_RECORD;
  assign trailer_taken = beat_taken && m_axis_tdata[`KME_B_TYPE] == `KME_TYPE_TRAILER;
  assign ctu_waits     = ctu_valid && !ctu_ready && !job_clear;
  assign done_addr     = {done_half, done_index};

  always @(posedge clk) begin
    if (!rst_n || job_clear || trl_fire) begin
      held_reg       <= 2'b00;
      alloc_half_reg <= 1'b0;
      send_half_reg  <= 1'b0;
      sent_reg       <= {(INDEX_W + 1) {1'b0}};
      written_reg    <= {ENTRY_N{1'b0}};
    end else begin
      if (record_taken) begin
        if (sent_reg + 1'b1 == nrec_reg[send_half_reg]) begin
          held_reg[send_half_reg] <= 1'b0;
          send_half_reg           <= !send_half_reg;
          sent_reg                <= {(INDEX_W + 1) {1'b0}};
        end else begin
          sent_reg <= sent_reg + 1'b1;
        end
      end
      if (ctu_fire) begin
        held_reg[alloc_half_reg] <= 1'b1;
        nrec_reg[alloc_half_reg] <= ctu_nrec;
        alloc_half_reg           <= !alloc_half_reg;
        for (int i = 0; i < HALF_DEPTH; i++) written_reg[{alloc_half_reg, i[INDEX_W-1:0]}] <= 1'b0;
      end
      if (done_valid) begin
        written_reg[done_addr] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      records_reg <= {COUNT_W{1'b0}};
    end else if (record_taken) begin
      records_reg <= records_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 2'd0;
    end else begin
      pending_reg <= pending_reg + {1'b0, trl_fire} - {1'b0, trailer_taken};
    end
  end

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("tvalid while in reset");

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("stream beat changed before it was taken");

  a_beat_type :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axis_tvalid |-> m_axis_tdata[`KME_B_TYPE] == `KME_TYPE_RECORD ||
                        m_axis_tdata[`KME_B_TYPE] == `KME_TYPE_TRAILER)
  else $error("beat of unknown type");

  a_tlast_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axis_tvalid |-> m_axis_tlast == (m_axis_tdata[`KME_B_TYPE] == `KME_TYPE_TRAILER))
  else $error("tlast not exactly on trailers");

  a_trailer_count :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      m_axis_tvalid && m_axis_tlast |->
      m_axis_tdata[`KME_B_COUNT] ==
      ((m_axis_tdata[`KME_B_STATUS] == `KME_ST_FLUSHED) ? {COUNT_W{1'b0}} : records_reg))
  else $error("trailer count differs from the records sent");

  a_record_in_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) record_taken |-> held_reg[send_half_reg])
  else $error("record sent while no half is held");

  // ---------------------------------------------------------------------------
  // Trailers
  // ---------------------------------------------------------------------------
  a_trailer_commanded :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) trailer_taken |-> pending_reg == 2'd1)
  else $error("trailer without a command");

  a_one_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) pending_reg <= 2'd1)
  else $error("command accepted while a trailer is pending");

  a_trl_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) trl_sent == trailer_taken)
  else $error("trl_sent differs from trailer acceptance");

  a_trl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      trl_valid && !trl_ready |=> trl_valid && $stable(
      trl_tag
  ) && $stable(
      trl_status
  ))
  else $error("trailer command changed before it was accepted");

  // ---------------------------------------------------------------------------
  // Allocation and completion
  // ---------------------------------------------------------------------------
  a_ctu_free_half :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ctu_fire |-> !held_reg[alloc_half_reg])
  else $error("CTU allocated while its half is held");

  a_ctu_nrec :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      ctu_fire |-> ctu_nrec != 0 && ctu_nrec <= HALF_DEPTH)
  else $error("CTU record count outside 1..128");

  a_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) rst_n && ctu_waits |=> ctu_valid && $stable(
      ctu_nrec
  ))
  else $error("CTU request changed before it was accepted");

  a_done_held_half :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) done_valid |-> held_reg[done_half])
  else $error("done write to a half that is not allocated");

  a_done_index :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      done_valid |-> {1'b0, done_index} < nrec_reg[done_half])
  else $error("done write past the CTU's record count");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) done_valid |-> !written_reg[done_addr])
  else $error("done write to an entry already written");

  // A write in the cycle of a trailer command could fall behind the drop.
  a_no_done_with_trailer :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) trl_valid |-> !done_valid)
  else $error("done write while a trailer command waits");

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  a_pipe_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      !(read_valid_reg && skid_valid_reg && beat_valid_reg))
  else $error("read issued with no place for its data");

  a_skid_free :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      skid_from_read |-> !skid_valid_reg || beat_from_skid)
  else $error("read data landed on a full skid beat");

  // The write buffers rely on this, because a bank read in one cycle is free
  // for a buffered finish in the next.
  a_banks_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) send_fire && $past(
      send_fire
  ) |-> send_bank != $past(
      send_bank
  ))
  else $error("two reads of one bank in consecutive cycles");

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_clear |-> idle)
  else $error("job_clear while the results unit is busy");

endmodule

bind kme_results kme_results_sva u_sva (.*);
