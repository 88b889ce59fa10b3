// =============================================================================
// kme_frac_results.v : output records, trailers and stream
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_results (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // Job parameters
    input wire [15:0] prm_tag,
    input wire [ 1:0] prm_block,

    // Records from the sequencer, room reserved beforehand
    input  wire                         rec_valid,
    input  wire                         rec_bi,
    input  wire                         rec_ref,
    input  wire [                 11:0] rec_block_x,
    input  wire [                 11:0] rec_block_y,
    input  wire [`KME_FRAC_QMV_X_W-1:0] rec_mv_x,
    input  wire [`KME_FRAC_QMV_Y_W-1:0] rec_mv_y,
    input  wire [ `KME_FRAC_SATD_W-1:0] rec_satd,
    input  wire [ `KME_FRAC_COST_W-1:0] rec_cost,
    input  wire [      `KME_FLAG_W-1:0] rec_flags,
    input  wire                         rec_fedge,
    output wire                         rec_free,

    // Trailer command from job control
    input  wire                     trl_valid,
    output wire                     trl_ready,
    input  wire [             15:0] trl_tag,
    input  wire [`KME_STATUS_W-1:0] trl_status,
    output wire                     trl_sent,

    // Output stream
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire                        m_axis_tlast,

    output wire idle
);

  localparam DEPTH = `KME_FRAC_OUT_DEPTH;
  localparam AW = `KME_FRAC_OUT_ADDR_W;
  localparam BEAT_W = `KME_AXIS_DATA_W;
  localparam COUNT_W = `KME_REC_COUNT_W;
  localparam QXW = `KME_FRAC_QMV_X_W;
  localparam QYW = `KME_FRAC_QMV_Y_W;
  localparam SAW = `KME_FRAC_SATD_W;
  localparam COW = `KME_FRAC_COST_W;
  localparam FW = `KME_FLAG_W;
  localparam ENTRY_W = 2 + 24 + QXW + QYW + SAW + COW + FW + 1;

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  reg [ENTRY_W-1:0] fifo_reg[0:DEPTH-1];
  reg [AW-1:0] wr_ptr_reg;
  reg [AW-1:0] rd_ptr_reg;
  reg [AW:0] level_reg;

  reg beat_valid_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg beat_last_reg;
  reg rec_free_reg;
  reg [COUNT_W-1:0] count_reg;

  wire beat_taken = beat_valid_reg && m_axis_tready;
  wire beat_open = !beat_valid_reg || m_axis_tready;
  wire fifo_empty = (level_reg == {(AW + 1) {1'b0}});
  wire pop = beat_open && !fifo_empty;
  wire trl_fire = trl_valid && trl_ready;

  wire [ENTRY_W-1:0] push_entry = {
    rec_bi,
    rec_ref,
    rec_block_x,
    rec_block_y,
    rec_mv_x,
    rec_mv_y,
    rec_satd,
    rec_cost,
    rec_flags,
    rec_fedge
  };

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      level_reg  <= {(AW + 1) {1'b0}};
    end else begin
      if (rec_valid) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      level_reg <= level_reg + {{AW{1'b0}}, rec_valid} - {{AW{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (rec_valid) fifo_reg[wr_ptr_reg] <= push_entry;
  end

  // ---------------------------------------------------------------------------
  // Beat formats
  // ---------------------------------------------------------------------------
  wire           head_bi;
  wire           head_ref;
  wire [   11:0] head_x;
  wire [   11:0] head_y;
  wire [QXW-1:0] head_mv_x;
  wire [QYW-1:0] head_mv_y;
  wire [SAW-1:0] head_satd;
  wire [COW-1:0] head_cost;
  wire [ FW-1:0] head_flags;
  wire           head_fedge;

  assign {
    head_bi,
    head_ref,
    head_x,
    head_y,
    head_mv_x,
    head_mv_y,
    head_satd,
    head_cost,
    head_flags,
    head_fedge
  } = fifo_reg[rd_ptr_reg];

  reg [BEAT_W-1:0] record_beat;
  reg [BEAT_W-1:0] trailer_beat;

  always @* begin
    record_beat                 = {BEAT_W{1'b0}};
    record_beat[`KME_B_TYPE]    = head_bi ? `KME_TYPE_BI : `KME_TYPE_RECORD;
    record_beat[`KME_B_BLOCK]   = prm_block;
    record_beat[`KME_B_TAG]     = prm_tag;
    record_beat[`KME_B_BLOCK_X] = head_x;
    record_beat[`KME_B_BLOCK_Y] = head_y;
    record_beat[`KME_FB_SATD]   = head_satd;
    record_beat[`KME_FB_COST]   = head_cost;
    if (!head_bi) begin
      record_beat[`KME_B_REF]    = head_ref;
      record_beat[`KME_B_CAP]    = head_flags[`KME_FLAG_CAP];
      record_beat[`KME_B_EDGE]   = head_flags[`KME_FLAG_EDGE];
      record_beat[`KME_B_EARLY]  = head_flags[`KME_FLAG_EARLY];
      record_beat[`KME_FB_FEDGE] = head_fedge;
      record_beat[`KME_FB_MV_X]  = head_mv_x;
      record_beat[`KME_FB_MV_Y]  = head_mv_y;
    end
  end

  always @* begin
    trailer_beat                = {BEAT_W{1'b0}};
    trailer_beat[`KME_B_TYPE]   = `KME_TYPE_TRAILER;
    trailer_beat[`KME_B_STATUS] = trl_status;
    trailer_beat[`KME_B_TAG]    = trl_tag;
    trailer_beat[`KME_B_COUNT]  = count_reg;
  end

  // ---------------------------------------------------------------------------
  // Output beat
  // ---------------------------------------------------------------------------
  // A trailer waits until every record of the job has left the FIFO. Its
  // count is cleared once the trailer is taken, so the flushed trailers
  // that follow a running job's trailer count no records.
  assign trl_ready = rst_n && fifo_empty && beat_open && !job_clear;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
      rec_free_reg   <= 1'b0;
      count_reg      <= {COUNT_W{1'b0}};
    end else begin
      rec_free_reg <= beat_taken && !beat_last_reg;
      if (pop) begin
        beat_valid_reg <= 1'b1;
        beat_last_reg  <= 1'b0;
        count_reg      <= count_reg + 1'b1;
      end else if (trl_fire) begin
        beat_valid_reg <= 1'b1;
        beat_last_reg  <= 1'b1;
        count_reg      <= {COUNT_W{1'b0}};
      end else if (beat_taken) begin
        beat_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pop) beat_data_reg <= record_beat;
    else if (trl_fire) beat_data_reg <= trailer_beat;
  end

  assign m_axis_tvalid = beat_valid_reg && rst_n;
  assign m_axis_tdata  = beat_data_reg;
  assign m_axis_tlast  = beat_last_reg;
  assign trl_sent      = rst_n && beat_taken && beat_last_reg;
  assign rec_free      = rec_free_reg;
  assign idle          = fifo_empty && !beat_valid_reg && !trl_valid;

endmodule
