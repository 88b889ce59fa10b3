// =============================================================================
// kme_results.v : record store, ordering and stream output
// =============================================================================
`include "kme_defs.vh"

module kme_results (
    input wire        clk,
    input wire        rst_n,
    input wire        job_clear,
    input wire [15:0] prm_tag,
    input wire [ 1:0] prm_block,

    // CTU allocation from the search controller
    input  wire                    ctu_valid,
    output wire                    ctu_ready,
    // The last index is nrec - 1 in seven bits, so bit 7 of 128 is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KME_REC_IDX_W:0] ctu_nrec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Finished searches
    input wire                      done_valid,
    input wire                      done_half,
    input wire [`KME_REC_IDX_W-1:0] done_index,
    input wire [              11:0] done_block_x,
    input wire [              11:0] done_block_y,
    input wire                      done_ref,
    input wire [   `KME_MV_X_W-1:0] done_mv_x,
    input wire [   `KME_MV_Y_W-1:0] done_mv_y,
    input wire [    `KME_SAD_W-1:0] done_sad,
    input wire [   `KME_COST_W-1:0] done_cost,
    input wire [   `KME_FLAG_W-1:0] done_flags,
    input wire [   `KME_MV_X_W-1:0] done_pmv_x,
    input wire [   `KME_MV_Y_W-1:0] done_pmv_y,

    // Trailer commands from job control
    input  wire                     trl_valid,
    output wire                     trl_ready,
    input  wire [             15:0] trl_tag,
    input  wire [`KME_STATUS_W-1:0] trl_status,
    output wire                     trl_sent,

    // Result stream
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire                        m_axis_tlast,

    output wire idle
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam INDEX_W = `KME_REC_IDX_W;
  localparam HALF_N = 2;
  localparam HALF_DEPTH = 1 << INDEX_W;
  localparam ENTRY_N = HALF_N * HALF_DEPTH;
  localparam ADDR_W = INDEX_W + 1;
  localparam COORD_W = 12;
  localparam BEAT_W = `KME_AXIS_DATA_W;
  localparam COUNT_W = `KME_REC_COUNT_W;
  localparam MV_X_W = `KME_MV_X_W;
  localparam MV_Y_W = `KME_MV_Y_W;
  localparam SAD_W = `KME_SAD_W;
  localparam COST_W = `KME_COST_W;
  localparam FLAG_W = `KME_FLAG_W;
  localparam ENTRY_W = 2 * (MV_X_W + MV_Y_W) + SAD_W + COST_W + FLAG_W + 2 * COORD_W + 1;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg                alloc_half_reg;
  reg                alloc_parity_reg;
  reg  [ HALF_N-1:0] half_busy_reg;
  reg  [ HALF_N-1:0] half_parity_reg;
  reg  [INDEX_W-1:0] last_index_reg   [0:HALF_N-1];
  reg                send_half_reg;
  reg  [INDEX_W-1:0] send_index_reg;
  reg  [ENTRY_N-1:0] entry_valid_reg;
  reg                closed_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                read_valid_reg;
  reg                read_frees_reg;
  reg                read_half_reg;
  reg                skid_valid_reg;
  reg  [ BEAT_W-1:0] skid_data_reg;
  reg                skid_frees_reg;
  reg                skid_half_reg;
  reg                beat_valid_reg;
  reg  [ BEAT_W-1:0] beat_data_reg;
  reg                beat_last_reg;
  reg                beat_frees_reg;
  reg                beat_half_reg;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  // Allocation stops while a trailer command waits and after a trailer until
  // job_clear, so no half can be taken for a job that has ended.
  wire               ctu_fire;
  wire [ ADDR_W-1:0] send_addr;
  wire               send_bank;
  wire               next_ready;
  wire [        1:0] pipe_count;
  wire               pipe_room;
  wire               pipe_empty;
  wire               beat_open;
  wire               beat_taken;
  wire               send_request;
  wire               send_fire;
  wire               send_end;
  wire               store_ready;
  wire               store_empty;
  wire               trl_fire;

  assign ctu_ready = !closed_reg && !trl_valid && !half_busy_reg[alloc_half_reg];
  assign ctu_fire = ctu_valid && ctu_ready;

  // Records of one job alternate between the banks in send order, so the
  // first record of each half takes the parity that follows the last one of
  // the half before it.
  assign send_addr = {send_half_reg, send_index_reg};
  assign send_bank = send_index_reg[0] ^ half_parity_reg[send_half_reg];
  assign next_ready = half_busy_reg[send_half_reg] && entry_valid_reg[send_addr];
  assign send_end = send_index_reg == last_index_reg[send_half_reg];

  // Read pipeline: one read in flight, a skid beat and the output beat. A read
  // is issued only when its data has a place to land without a stall.
  assign beat_open = !beat_valid_reg || m_axis_tready;
  assign beat_taken = beat_valid_reg && m_axis_tready;
  assign pipe_count = {1'b0, read_valid_reg} + {1'b0, skid_valid_reg} + {1'b0, beat_valid_reg};
  assign pipe_room = pipe_count < 2'd2 || (pipe_count == 2'd2 && beat_taken);
  assign pipe_empty = !read_valid_reg && !skid_valid_reg;
  assign send_request = next_ready && pipe_room;
  assign send_fire = send_request && store_ready;

  assign trl_ready = !next_ready && store_empty && pipe_empty && beat_open;
  assign trl_fire = trl_valid && trl_ready;
  assign trl_sent = beat_taken && beat_last_reg;

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  wire [  ADDR_W-1:0] done_addr;
  wire                done_bank;
  wire [ ENTRY_W-1:0] done_entry;
  wire [ ENTRY_W-1:0] send_entry;
  wire [         1:0] stored_valid;
  wire [2*ADDR_W-1:0] stored_addr;

  wire [  MV_X_W-1:0] send_mv_x;
  wire [  MV_Y_W-1:0] send_mv_y;
  wire [   SAD_W-1:0] send_sad;
  wire [  COST_W-1:0] send_cost;
  wire [  FLAG_W-1:0] send_flags;
  wire [  MV_X_W-1:0] send_pmv_x;
  wire [  MV_Y_W-1:0] send_pmv_y;
  wire [ COORD_W-1:0] send_block_x;
  wire [ COORD_W-1:0] send_block_y;
  wire                send_ref;

  assign done_addr = {done_half, done_index};
  assign done_bank = done_index[0] ^ half_parity_reg[done_half];
  assign done_entry = {
    done_pmv_x,
    done_pmv_y,
    done_mv_x,
    done_mv_y,
    done_sad,
    done_cost,
    done_flags,
    done_block_x,
    done_block_y,
    done_ref
  };

  kme_results_store #(
      .ENTRY_W(ENTRY_W),
      .ADDR_W (ADDR_W)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_clear(job_clear),
      .wr_valid (done_valid),
      .wr_bank  (done_bank),
      .wr_addr  (done_addr),
      .wr_data  (done_entry),
      .rd_valid (send_request),
      .rd_ready (store_ready),
      .rd_bank  (send_bank),
      .rd_addr  (send_addr[ADDR_W-1:1]),
      .rd_data  (send_entry),
      .st_valid (stored_valid),
      .st_addr  (stored_addr),
      .empty    (store_empty)
  );

  assign {
    send_pmv_x,
    send_pmv_y,
    send_mv_x,
    send_mv_y,
    send_sad,
    send_cost,
    send_flags,
    send_block_x,
    send_block_y,
    send_ref
  } = send_entry;

  // ---------------------------------------------------------------------------
  // Beat formats
  // ---------------------------------------------------------------------------
  reg [BEAT_W-1:0] record_beat;
  reg [BEAT_W-1:0] trailer_beat;

  always @(*) begin
    record_beat                 = {BEAT_W{1'b0}};
    record_beat[`KME_B_TYPE]    = `KME_TYPE_RECORD;
    record_beat[`KME_B_REF]     = send_ref;
    record_beat[`KME_B_BLOCK]   = prm_block;
    record_beat[`KME_B_CAP]     = send_flags[`KME_FLAG_CAP];
    record_beat[`KME_B_EDGE]    = send_flags[`KME_FLAG_EDGE];
    record_beat[`KME_B_EARLY]   = send_flags[`KME_FLAG_EARLY];
    record_beat[`KME_B_TAG]     = prm_tag;
    record_beat[`KME_B_BLOCK_X] = send_block_x;
    record_beat[`KME_B_BLOCK_Y] = send_block_y;
    record_beat[`KME_B_MV_X]    = send_mv_x;
    record_beat[`KME_B_MV_Y]    = {send_mv_y[MV_Y_W-1], send_mv_y};
    record_beat[`KME_B_SAD]     = send_sad;
    record_beat[`KME_B_COST]    = send_cost;
    record_beat[`KME_B_PMV_X]   = send_pmv_x;
    record_beat[`KME_B_PMV_Y]   = send_pmv_y;
  end

  always @(*) begin
    trailer_beat                = {BEAT_W{1'b0}};
    trailer_beat[`KME_B_TYPE]   = `KME_TYPE_TRAILER;
    trailer_beat[`KME_B_STATUS] = trl_status;
    trailer_beat[`KME_B_TAG]    = trl_tag;
    trailer_beat[`KME_B_COUNT]  = (trl_status == `KME_ST_FLUSHED) ? {COUNT_W{1'b0}} : count_reg;
  end

  // ---------------------------------------------------------------------------
  // Read pipeline and output beat
  // ---------------------------------------------------------------------------
  // The output beat loads from the skid beat first, then from the read in
  // flight, then from a trailer. Read data that finds the output beat held
  // waits in the skid beat.
  wire beat_from_skid;
  wire beat_from_read;
  wire skid_from_read;

  assign beat_from_skid = beat_open && skid_valid_reg;
  assign beat_from_read = beat_open && !skid_valid_reg && read_valid_reg;
  assign skid_from_read = read_valid_reg && !beat_from_read;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      read_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
      beat_frees_reg <= 1'b0;
    end else begin
      read_valid_reg <= send_fire;
      if (skid_from_read) begin
        skid_valid_reg <= 1'b1;
      end else if (beat_from_skid) begin
        skid_valid_reg <= 1'b0;
      end
      if (beat_from_skid) begin
        beat_valid_reg <= 1'b1;
        beat_last_reg  <= 1'b0;
        beat_frees_reg <= skid_frees_reg;
      end else if (beat_from_read) begin
        beat_valid_reg <= 1'b1;
        beat_last_reg  <= 1'b0;
        beat_frees_reg <= read_frees_reg;
      end else if (trl_fire) begin
        beat_valid_reg <= 1'b1;
        beat_last_reg  <= 1'b1;
        beat_frees_reg <= 1'b0;
      end else if (beat_taken) begin
        beat_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (send_fire) begin
      read_frees_reg <= send_end;
      read_half_reg  <= send_half_reg;
    end
    if (skid_from_read) begin
      skid_data_reg  <= record_beat;
      skid_frees_reg <= read_frees_reg;
      skid_half_reg  <= read_half_reg;
    end
    if (beat_from_skid) begin
      beat_data_reg <= skid_data_reg;
      beat_half_reg <= skid_half_reg;
    end else if (beat_from_read) begin
      beat_data_reg <= record_beat;
      beat_half_reg <= read_half_reg;
    end else if (trl_fire) begin
      beat_data_reg <= trailer_beat;
    end
  end

  assign m_axis_tvalid = beat_valid_reg && rst_n;
  assign m_axis_tdata  = beat_data_reg;
  assign m_axis_tlast  = beat_last_reg;

  // ---------------------------------------------------------------------------
  // Halves
  // ---------------------------------------------------------------------------
  // A half is freed when the beat of its last record is taken. A trailer drops
  // every half, and both pointers return to half 0 as at job_clear.
  reg [HALF_N-1:0] half_busy_next;

  always @(*) begin
    half_busy_next = half_busy_reg;
    if (beat_taken && beat_frees_reg) begin
      half_busy_next[beat_half_reg] = 1'b0;
    end
    if (ctu_fire) begin
      half_busy_next[alloc_half_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || trl_fire) begin
      half_busy_reg    <= {HALF_N{1'b0}};
      half_parity_reg  <= {HALF_N{1'b0}};
      alloc_half_reg   <= 1'b0;
      alloc_parity_reg <= 1'b0;
      send_half_reg    <= 1'b0;
      send_index_reg   <= {INDEX_W{1'b0}};
    end else begin
      half_busy_reg <= half_busy_next;
      if (ctu_fire) begin
        half_parity_reg[alloc_half_reg] <= alloc_parity_reg;
        alloc_half_reg                  <= !alloc_half_reg;
        alloc_parity_reg                <= alloc_parity_reg ^ ctu_nrec[0];
      end
      if (send_fire) begin
        send_half_reg  <= send_end ? !send_half_reg : send_half_reg;
        send_index_reg <= send_end ? {INDEX_W{1'b0}} : send_index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ctu_fire) begin
      last_index_reg[alloc_half_reg] <= ctu_nrec[INDEX_W-1:0] - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry valid bits
  // ---------------------------------------------------------------------------
  // An entry is valid from its write into a bank until its read is issued.
  reg [ENTRY_N-1:0] entry_valid_next;

  always @(*) begin
    entry_valid_next = entry_valid_reg;
    if (stored_valid[0]) begin
      entry_valid_next[stored_addr[0+:ADDR_W]] = 1'b1;
    end
    if (stored_valid[1]) begin
      entry_valid_next[stored_addr[ADDR_W+:ADDR_W]] = 1'b1;
    end
    if (send_fire) begin
      entry_valid_next[send_addr] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear || trl_fire) begin
      entry_valid_reg <= {ENTRY_N{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Record count and job end
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      count_reg  <= {COUNT_W{1'b0}};
      closed_reg <= 1'b0;
    end else begin
      if (send_fire) begin
        count_reg <= count_reg + 1'b1;
      end
      if (trl_fire) begin
        closed_reg <= 1'b1;
      end
    end
  end

  assign idle = !(|half_busy_reg) && !(|entry_valid_reg) && store_empty && pipe_empty &&
      !beat_valid_reg;

endmodule
