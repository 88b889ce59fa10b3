// =============================================================================
// frac_records.sv : formal wrapper for the output record FIFO
// =============================================================================
`include "kme_frac_defs.vh"

module fv_frac_records (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    input wire [15:0] prm_tag,
    input wire [ 1:0] prm_block,

    input wire                         rec_valid,
    input wire                         rec_bi,
    input wire                         rec_ref,
    input wire [                 11:0] rec_block_x,
    input wire [                 11:0] rec_block_y,
    input wire [`KME_FRAC_QMV_X_W-1:0] rec_mv_x,
    input wire [`KME_FRAC_QMV_Y_W-1:0] rec_mv_y,
    input wire [ `KME_FRAC_SATD_W-1:0] rec_satd,
    input wire [ `KME_FRAC_COST_W-1:0] rec_cost,
    input wire [      `KME_FLAG_W-1:0] rec_flags,
    input wire                         rec_fedge,

    input wire                     trl_valid,
    input wire [             15:0] trl_tag,
    input wire [`KME_STATUS_W-1:0] trl_status,

    input wire m_axis_tready,

    // Record number whose contents are followed
    input wire [4:0] track
);

  localparam DEPTH = `KME_FRAC_OUT_DEPTH;
  localparam AW = `KME_FRAC_OUT_ADDR_W;
  localparam BEAT_W = `KME_AXIS_DATA_W;
  localparam NW = 5;
  localparam [AW:0] FULL = DEPTH;

  // ---------------------------------------------------------------------------
  // Results unit under proof
  // ---------------------------------------------------------------------------
  wire              rec_free;
  wire              trl_ready;
  wire              trl_sent;
  wire              m_axis_tvalid;
  wire [BEAT_W-1:0] m_axis_tdata;
  wire              m_axis_tlast;
  wire              idle;

  kme_frac_results u_results (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .prm_tag      (prm_tag),
      .prm_block    (prm_block),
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
      .idle         (idle)
  );

  // Internal state of the unit
  wire [AW-1:0] wr_ptr = u_results.wr_ptr_reg;
  wire [AW-1:0] rd_ptr = u_results.rd_ptr_reg;
  wire [  AW:0] level = u_results.level_reg;
  wire          pop = u_results.pop;
  wire          beat_valid = u_results.beat_valid_reg;
  wire          beat_last = u_results.beat_last_reg;
  wire          free_due = u_results.rec_free_reg;

  // ---------------------------------------------------------------------------
  // Record beat of the interface specification
  // ---------------------------------------------------------------------------
  function automatic [BEAT_W-1:0] record_beat(
      input [15:0] tag, input [1:0] block, input bi, input ref_index, input [11:0] x,
      input [11:0] y, input [`KME_FRAC_QMV_X_W-1:0] mv_x, input [`KME_FRAC_QMV_Y_W-1:0] mv_y,
      input [`KME_FRAC_SATD_W-1:0] satd, input [`KME_FRAC_COST_W-1:0] cost,
      input [`KME_FLAG_W-1:0] flags, input fedge);
    record_beat = {BEAT_W{1'b0}};
    record_beat[1:0] = bi ? 2'd3 : 2'd1;
    record_beat[4:3] = block;
    record_beat[31:16] = tag;
    record_beat[43:32] = x;
    record_beat[55:44] = y;
    record_beat[97:75] = satd;
    record_beat[121:98] = cost;
    if (!bi) begin
      record_beat[2] = ref_index;
      record_beat[5] = flags[0];
      record_beat[6] = flags[1];
      record_beat[7] = flags[2];
      record_beat[8] = fedge;
      record_beat[65:56] = mv_x;
      record_beat[74:66] = mv_y;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and counts
  // ---------------------------------------------------------------------------
  reg armed_reg = 1'b0;

  always @(posedge clk) begin
    armed_reg <= 1'b1;
  end

  wire          clear = !rst_n || job_clear;
  wire          record_taken = m_axis_tvalid && m_axis_tready && !m_axis_tlast;
  wire          trl_fire = trl_valid && trl_ready;

  reg  [NW-1:0] pushed_reg;
  reg  [NW-1:0] taken_reg;
  reg  [  AW:0] room_reg;
  reg           free_expect_reg;
  reg  [  15:0] tag_held_reg;
  reg  [   1:0] block_held_reg;
  reg  [  15:0] trl_tag_held_reg;
  reg  [   1:0] trl_status_held_reg;
  reg           trl_wait_reg;
  reg  [NW-1:0] track_held_reg;
  reg           clear_held_reg;

  // Room that the sequencer holds: full at reset and job_clear, one more per rec_free
  always @(posedge clk) begin
    if (clear) begin
      pushed_reg      <= {NW{1'b0}};
      taken_reg       <= {NW{1'b0}};
      room_reg        <= FULL;
      free_expect_reg <= 1'b0;
      trl_wait_reg    <= 1'b0;
    end else begin
      pushed_reg      <= pushed_reg + {{(NW - 1) {1'b0}}, rec_valid};
      taken_reg       <= taken_reg + {{(NW - 1) {1'b0}}, record_taken};
      room_reg        <= room_reg + {{AW{1'b0}}, rec_free} - {{AW{1'b0}}, rec_valid};
      free_expect_reg <= record_taken;
      trl_wait_reg    <= trl_valid && !trl_ready;
    end
    track_held_reg      <= track;
    clear_held_reg      <= clear;
    tag_held_reg        <= prm_tag;
    block_held_reg      <= prm_block;
    trl_tag_held_reg    <= trl_tag;
    trl_status_held_reg <= trl_status;
  end

  wire [NW-1:0] held = pushed_reg - taken_reg;
  wire [NW-1:0] room_full = room_reg + free_due;
  wire [NW-1:0] level_n = level;
  localparam [NW-1:0] FULL_N = DEPTH;

  // ---------------------------------------------------------------------------
  // Assumptions: sequencer and job control contracts
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!armed_reg) assume (!rst_n);
  end

  m_track_held: assume property (@(posedge clk) !armed_reg || track == track_held_reg);

  // Job parameters hold from one job_clear to the next
  m_params_held: assume property (@(posedge clk)
      !armed_reg || clear || clear_held_reg || (prm_tag == tag_held_reg && prm_block == block_held_reg));

  // A record is pushed only into room the sequencer holds
  m_push_room: assume property (@(posedge clk) !rec_valid || clear || room_reg != {(AW + 1) {1'b0}});

  // The trailer command comes once the sequencer is idle and holds until it is taken
  m_trailer_quiet: assume property (@(posedge clk) !trl_valid || !rec_valid);

  m_trailer_held: assume property (@(posedge clk)
      !armed_reg || clear || !trl_wait_reg
      || (trl_valid && trl_tag == trl_tag_held_reg && trl_status == trl_status_held_reg));

  // ---------------------------------------------------------------------------
  // Followed record
  // ---------------------------------------------------------------------------
  // The record whose number matches track is captured at its push, its FIFO
  // entry is known until its pop, and its beat is checked until it is taken.
  localparam [1:0] TR_NONE = 2'd0;
  localparam [1:0] TR_FIFO = 2'd1;
  localparam [1:0] TR_BEAT = 2'd2;

  reg  [       1:0] track_state_reg;
  reg  [    AW-1:0] track_slot_reg;
  reg               track_bi_reg;
  reg               track_ref_reg;
  reg  [      11:0] track_x_reg;
  reg  [      11:0] track_y_reg;
  reg  [`KME_FRAC_QMV_X_W-1:0] track_mv_x_reg;
  reg  [`KME_FRAC_QMV_Y_W-1:0] track_mv_y_reg;
  reg  [ `KME_FRAC_SATD_W-1:0] track_satd_reg;
  reg  [ `KME_FRAC_COST_W-1:0] track_cost_reg;
  reg  [      `KME_FLAG_W-1:0] track_flags_reg;
  reg               track_fedge_reg;

  wire track_push = rec_valid && pushed_reg == track;
  wire track_pop = track_state_reg == TR_FIFO && pop && rd_ptr == track_slot_reg;
  wire track_taken = track_state_reg == TR_BEAT && record_taken;

  wire [BEAT_W-1:0] track_expect = record_beat(prm_tag, prm_block, track_bi_reg, track_ref_reg,
      track_x_reg, track_y_reg, track_mv_x_reg, track_mv_y_reg, track_satd_reg, track_cost_reg,
      track_flags_reg, track_fedge_reg);

  always @(posedge clk) begin
    if (clear) begin
      track_state_reg <= TR_NONE;
    end else if (track_push) begin
      track_state_reg <= TR_FIFO;
    end else if (track_pop) begin
      track_state_reg <= TR_BEAT;
    end else if (track_taken) begin
      track_state_reg <= TR_NONE;
    end
    if (track_push) begin
      track_slot_reg  <= wr_ptr;
      track_bi_reg    <= rec_bi;
      track_ref_reg   <= rec_ref;
      track_x_reg     <= rec_block_x;
      track_y_reg     <= rec_block_y;
      track_mv_x_reg  <= rec_mv_x;
      track_mv_y_reg  <= rec_mv_y;
      track_satd_reg  <= rec_satd;
      track_cost_reg  <= rec_cost;
      track_flags_reg <= rec_flags;
      track_fedge_reg <= rec_fedge;
    end
  end

  wire [NW-1:0] track_offset = track - taken_reg;
  wire [AW-1:0] slot_distance = track_slot_reg - rd_ptr;
  wire [NW-1:0] slot_offset = slot_distance;
  wire          beat_record = beat_valid && !beat_last;

  // FIFO entries, read by constant index
  localparam ENTRY_W = 2 + 24 + `KME_FRAC_QMV_X_W + `KME_FRAC_QMV_Y_W + `KME_FRAC_SATD_W
      + `KME_FRAC_COST_W + `KME_FLAG_W + 1;

  wire [ENTRY_W-1:0] entry[0:DEPTH-1];
  wire [ENTRY_W-1:0] track_entry = {track_bi_reg, track_ref_reg, track_x_reg, track_y_reg,
      track_mv_x_reg, track_mv_y_reg, track_satd_reg, track_cost_reg, track_flags_reg,
      track_fedge_reg};

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      assign entry[i] = u_results.fifo_reg[i];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nothing lost, duplicated or reordered
  // ---------------------------------------------------------------------------
  // Record beat number k carries record number k, as it was pushed
  a_track_order: assert property (@(posedge clk)
      !armed_reg || !record_taken || (taken_reg == track) == (track_state_reg == TR_BEAT));

  a_track_beat: assert property (@(posedge clk)
      !armed_reg || clear || track_state_reg != TR_BEAT
      || (m_axis_tvalid && !m_axis_tlast && m_axis_tdata == track_expect));

  // No record beat without a record held
  a_taken_held: assert property (@(posedge clk) !armed_reg || !record_taken || held != {NW{1'b0}});

  // At most the reserved room is ever held
  a_room: assert property (@(posedge clk)
      !armed_reg || (held + room_full == FULL_N && room_full <= FULL_N && room_reg <= FULL));

  a_no_overflow: assert property (@(posedge clk) !armed_reg || clear || !rec_valid || level != FULL);

  // ---------------------------------------------------------------------------
  // Trailer after the records, rec_free once per record
  // ---------------------------------------------------------------------------
  a_trailer_last: assert property (@(posedge clk)
      !armed_reg || !trl_fire || (held == {NW{1'b0}} || (held == 1 && record_taken)));

  a_trailer_beat: assert property (@(posedge clk)
      !armed_reg || !(m_axis_tvalid && m_axis_tlast) || m_axis_tdata[1:0] == 2'd2);

  // trl_sent can pulse in a reset cycle, where job control is in reset too
  a_trailer_sent: assert property (@(posedge clk)
      !armed_reg || !rst_n || trl_sent == (m_axis_tvalid && m_axis_tready && m_axis_tlast));

  a_free_once: assert property (@(posedge clk) !armed_reg || rec_free == free_expect_reg);

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------

  a_level: assert property (@(posedge clk)
      !armed_reg || (level <= FULL && wr_ptr == rd_ptr + level[AW-1:0]));

  a_held_level: assert property (@(posedge clk)
      !armed_reg || held == level_n + {{(NW - 1) {1'b0}}, beat_record});

  a_track_fifo: assert property (@(posedge clk)
      !armed_reg || track_state_reg != TR_FIFO
      || ({1'b0, slot_distance} < level
          && track_offset == slot_offset + {{(NW - 1) {1'b0}}, beat_record}
          && entry[track_slot_reg] == track_entry));

  a_track_slot: assert property (@(posedge clk)
      !armed_reg || track_state_reg != TR_BEAT || track_offset == {NW{1'b0}});

  a_track_none: assert property (@(posedge clk)
      !armed_reg || track_state_reg != TR_NONE || track_offset >= held);

  a_cleared: assert property (@(posedge clk)
      !armed_reg || !clear_held_reg
      || (track_state_reg == TR_NONE && held == {NW{1'b0}} && level_n == {NW{1'b0}} && !beat_valid));

  a_track_state: assert property (@(posedge clk) !armed_reg || track_state_reg != 2'd3);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_full: cover property (@(posedge clk) armed_reg && rst_n && level == FULL && !m_axis_tready);

  c_track_late: cover property (@(posedge clk)
      armed_reg && track_taken && track == 5'd20 && track_bi_reg);

  c_trailer_after: cover property (@(posedge clk)
      armed_reg && trl_sent && taken_reg == 5'd17);

endmodule
