// =============================================================================
// kme_la_write_low.v : lowres row beats from the current slots
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_write_low (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire halt,

    // Job parameters
    input wire                       prm_ten_bit,
    input wire [   `KME_WIDTH_W-1:0] prm_low_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_low_height,
    input wire [`KME_AXI_ADDR_W-1:0] prm_out_base,
    input wire [`KME_LA_PITCH_W-1:0] prm_out_pitch,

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

    // Row bursts whose beats are all held
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [`KME_AXI_ADDR_W-1:0] req_addr,
    output wire [                1:0] req_len,

    // Beats in row order
    output wire                       beat_valid,
    input  wire                       beat_ready,
    output wire [`KME_AXI_DATA_W-1:0] beat_data,
    output wire [`KME_AXI_STRB_W-1:0] beat_strb,

    output wire finished,
    output wire reads_idle
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam DATA_W = `KME_AXI_DATA_W;
  localparam STRB_W = `KME_AXI_STRB_W;
  localparam IDX_W = `KME_CTU_IDX_W;
  localparam DIM = `KME_TILE_DIM;
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam SLICE_W = DIM * SAMPLE_W;
  localparam HALF_W = DATA_W / 2;
  localparam DEPTH = `KME_LA_WR_LOW_DEPTH;
  localparam PTR_W = 3;
  localparam CNT_W = 4;
  localparam FLIGHT_W = 5;

  localparam [CNT_W-1:0] FULL = DEPTH;

  localparam [1:0] ST_TAKE = 2'd0;
  localparam [1:0] ST_SLOT = 2'd1;
  localparam [1:0] ST_ROWS = 2'd2;

  // ---------------------------------------------------------------------------
  // CTU walk
  // ---------------------------------------------------------------------------
  wire             desc_valid;
  wire             desc_ready;
  wire [IDX_W-1:0] desc_col;
  wire [IDX_W-1:0] desc_row;
  wire             desc_row_last;
  wire             desc_last;

  wire             desc_row_first;

  kme_ctu_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (job_clear),
      .stop          (halt),
      .width         (prm_low_width),
      .height        (prm_low_height),
      .desc_valid    (desc_valid),
      .desc_ready    (desc_ready),
      .desc_col      (desc_col),
      .desc_row      (desc_row),
      .desc_row_first(desc_row_first),
      .desc_row_last (desc_row_last),
      .desc_last     (desc_last)
  );

  // ---------------------------------------------------------------------------
  // CTU geometry at take
  // ---------------------------------------------------------------------------
  // Only the last CTU of a row can be narrow, and it holds 8 to 64 samples.
  // Rows left are at most 1152, so only their low bits matter once they are
  // known to be under 64. The counts less one are under 64.
  // verilator lint_off UNUSEDSIGNAL
  wire [ `KME_WIDTH_W-1:0] cols_left;
  wire [`KME_HEIGHT_W-1:0] rows_left;
  wire [              6:0] take_samples_m1;
  wire [              6:0] take_rows_m1;
  // verilator lint_on UNUSEDSIGNAL
  wire [              6:0] take_samples;
  wire [              6:0] take_rows;
  wire [              1:0] take_beats_m1;
  wire [       ADDR_W-1:0] take_col_offset;
  wire [       ADDR_W-1:0] take_row_base;

  assign cols_left = prm_low_width - {1'b0, desc_col, 6'd0};
  assign rows_left = prm_low_height - {desc_row, 6'd0};
  assign take_samples = desc_row_last ? cols_left[6:0] : 7'd64;
  assign take_rows = (rows_left >= 12'd64) ? 7'd64 : rows_left[6:0];
  assign take_samples_m1 = take_samples - 7'd1;
  assign take_rows_m1 = take_rows - 7'd1;
  assign take_beats_m1 = prm_ten_bit ? take_samples_m1[5:4] : {1'b0, take_samples_m1[5]};
  assign take_col_offset = prm_ten_bit ? {{(ADDR_W - IDX_W - 7) {1'b0}}, desc_col, 7'd0} :
                                         {{(ADDR_W - IDX_W - 6) {1'b0}}, desc_col, 6'd0};

  // ---------------------------------------------------------------------------
  // Row sequencer
  // ---------------------------------------------------------------------------
  reg  [           1:0] state_reg;
  reg  [           1:0] state_next;
  reg  [           1:0] slot_reg;
  reg  [           1:0] slot_next;
  reg  [           1:0] next_slot_reg;
  reg  [           1:0] next_slot_next;
  reg  [           5:0] rows_m1_reg;
  reg  [           5:0] rows_m1_next;
  reg  [           1:0] tiles_m1_reg;
  reg  [           1:0] tiles_m1_next;
  reg  [           1:0] beats_m1_reg;
  reg  [           1:0] beats_m1_next;
  reg                   short_reg;
  reg                   short_next;
  reg                   last_ctu_reg;
  reg                   last_ctu_next;
  reg  [           5:0] row_reg;
  reg  [           5:0] row_next;
  reg  [           1:0] tile_reg;
  reg  [           1:0] tile_next;
  reg  [    ADDR_W-1:0] row_addr_reg;
  reg  [    ADDR_W-1:0] row_addr_next;
  reg  [    ADDR_W-1:0] base_reg;
  reg  [    ADDR_W-1:0] base_next;
  reg                   issued_reg;
  reg                   issued_next;

  reg                   rd_valid_reg;
  reg                   rd_valid_next;
  reg  [           1:0] rd_slot_reg;
  reg  [           1:0] rd_trow_reg;
  reg  [           1:0] rd_tcol_reg;
  reg  [`KME_TAG_W-1:0] rd_tag_reg;

  reg  [           3:0] wait_empty_reg;
  reg  [     CNT_W-1:0] reserved_reg;
  reg  [     CNT_W-1:0] written_reg;

  wire                  take;
  wire                  slot_ok;
  wire                  rd_free;
  wire                  rd_fire;
  wire                  row_first;
  wire                  row_end;
  wire                  ctu_end;
  wire                  room;
  wire                  issue;
  wire                  row_open;
  wire [     CNT_W-1:0] row_beats;
  wire [`KME_TAG_W-1:0] issue_tag;

  // Each CTU row after the first starts 64 output rows further on
  assign take_row_base = base_reg + {{(ADDR_W - `KME_LA_PITCH_W - 6) {1'b0}}, prm_out_pitch, 6'd0};

  assign take = (state_reg == ST_TAKE) && desc_valid && !halt;
  assign desc_ready = take;
  assign slot_ok = cb_slot_full[slot_reg] && !wait_empty_reg[slot_reg];
  assign rd_fire = rd_valid_reg && cb_rd_ready;
  assign rd_free = !rd_valid_reg || cb_rd_ready;
  assign row_first = tile_reg == 2'd0;
  assign row_end = tile_reg == tiles_m1_reg;
  assign ctu_end = row_end && (row_reg == rows_m1_reg);
  assign row_beats = {{(CNT_W - 2) {1'b0}}, beats_m1_reg} + {{(CNT_W - 1) {1'b0}}, 1'b1};
  assign room = (reserved_reg + row_beats) <= FULL;
  assign issue = (state_reg == ST_ROWS) && rd_free && !halt && (!row_first || room);
  assign row_open = issue && row_first;

  assign issue_tag[`KME_LA_WT_ROW] = row_reg[3:0];
  assign issue_tag[`KME_LA_WT_HALF] = tile_reg[0];
  assign issue_tag[`KME_LA_WT_ROW_END] = row_end;
  assign issue_tag[`KME_LA_WT_SHORT] = row_end && short_reg;
  assign issue_tag[`KME_LA_WT_CTU_END] = ctu_end;

  always @(*) begin
    state_next     = state_reg;
    slot_next      = slot_reg;
    next_slot_next = next_slot_reg;
    rows_m1_next   = rows_m1_reg;
    tiles_m1_next  = tiles_m1_reg;
    beats_m1_next  = beats_m1_reg;
    short_next     = short_reg;
    last_ctu_next  = last_ctu_reg;
    row_next       = row_reg;
    tile_next      = tile_reg;
    row_addr_next  = row_addr_reg;
    base_next      = base_reg;
    issued_next    = issued_reg;
    rd_valid_next  = rd_valid_reg;

    if (rd_fire) begin
      rd_valid_next = 1'b0;
    end

    case (state_reg)
      ST_TAKE: begin
        if (take) begin
          state_next     = ST_SLOT;
          slot_next      = next_slot_reg;
          next_slot_next = next_slot_reg + 2'd1;
          rows_m1_next   = take_rows_m1[5:0];
          tiles_m1_next  = take_samples_m1[5:4];
          beats_m1_next  = take_beats_m1;
          short_next     = take_samples[3];
          last_ctu_next  = desc_last;
          row_next       = 6'd0;
          tile_next      = 2'd0;
          if (desc_row_first && (desc_row != {IDX_W{1'b0}})) begin
            base_next     = take_row_base;
            row_addr_next = take_row_base;
          end else begin
            row_addr_next = base_reg + take_col_offset;
          end
        end
      end

      ST_SLOT: begin
        if (slot_ok) begin
          state_next = ST_ROWS;
        end
      end

      default: begin
        if (issue) begin
          rd_valid_next = 1'b1;
          if (row_end) begin
            tile_next     = 2'd0;
            row_next      = row_reg + 6'd1;
            row_addr_next = row_addr_reg + {{(ADDR_W - `KME_LA_PITCH_W) {1'b0}}, prm_out_pitch};
            if (ctu_end) begin
              state_next  = ST_TAKE;
              issued_next = last_ctu_reg;
            end
          end else begin
            tile_next = tile_reg + 2'd1;
          end
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      state_reg     <= ST_TAKE;
      next_slot_reg <= 2'd0;
      issued_reg    <= 1'b0;
      rd_valid_reg  <= 1'b0;
    end else begin
      state_reg     <= state_next;
      next_slot_reg <= next_slot_next;
      issued_reg    <= issued_next;
      rd_valid_reg  <= rd_valid_next;
    end
  end

  // The CTU row base starts at the output base of each job
  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= {ADDR_W{1'b0}};
    end else if (job_clear) begin
      base_reg <= prm_out_base;
    end else begin
      base_reg <= base_next;
    end
  end

  // Payload, qualified by the state and the read valid
  always @(posedge clk) begin
    slot_reg     <= slot_next;
    rows_m1_reg  <= rows_m1_next;
    tiles_m1_reg <= tiles_m1_next;
    beats_m1_reg <= beats_m1_next;
    short_reg    <= short_next;
    last_ctu_reg <= last_ctu_next;
    row_reg      <= row_next;
    tile_reg     <= tile_next;
    row_addr_reg <= row_addr_next;
    if (issue) begin
      rd_slot_reg <= slot_reg;
      rd_trow_reg <= row_reg[5:4];
      rd_tcol_reg <= tile_reg;
      rd_tag_reg  <= issue_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Returning tiles
  // ---------------------------------------------------------------------------
  wire [ SLICE_W-1:0] tile_rows         [0:DIM-1];
  wire [ SLICE_W-1:0] slice;
  wire [  DATA_W-1:0] word_ten;
  wire [  HALF_W-1:0] half_eight;
  wire [  STRB_W-1:0] strb_ten;
  wire [STRB_W/2-1:0] strb_eight;
  wire                rs_half;
  wire                rs_row_end;
  wire                rs_ctu_end;
  wire                advance;
  reg  [   PTR_W-1:0] wr_ptr_reg;
  reg  [   PTR_W-1:0] rd_ptr_reg;
  reg  [FLIGHT_W-1:0] flight_reg;
  reg                 release_valid_reg;
  reg  [         1:0] release_slot_reg;
  reg  [         1:0] release_count_reg;

  assign slice = tile_rows[cb_rs_tag[`KME_LA_WT_ROW]];
  assign rs_half = cb_rs_tag[`KME_LA_WT_HALF];
  assign rs_row_end = cb_rs_tag[`KME_LA_WT_ROW_END];
  assign rs_ctu_end = cb_rs_tag[`KME_LA_WT_CTU_END];
  assign strb_ten = cb_rs_tag[`KME_LA_WT_SHORT] ? {{(STRB_W / 2) {1'b0}}, {(STRB_W / 2) {1'b1}}} :
                                                  {STRB_W{1'b1}};
  assign strb_eight = cb_rs_tag[`KME_LA_WT_SHORT] ? {{(STRB_W / 4) {1'b0}}, {(STRB_W / 4) {1'b1}}} :
                                                    {(STRB_W / 2) {1'b1}};

  // 10-bit samples go out in 16-bit containers, 8-bit samples as bytes
  genvar g;
  generate
    for (g = 0; g < DIM; g = g + 1) begin : g_row
      assign tile_rows[g] = cb_rs_tile[SLICE_W*g+:SLICE_W];
    end
    for (g = 0; g < DIM; g = g + 1) begin : g_sample
      assign word_ten[16*g+:16] = {6'd0, slice[SAMPLE_W*g+:SAMPLE_W]};
      assign half_eight[8*g+:8] = slice[SAMPLE_W*g+:8];
    end
  endgenerate

  // An 8-bit beat is complete after its upper half, or after a lone lower half
  assign advance = cb_rs_valid && (prm_ten_bit || rs_half || rs_row_end);

  reg [DATA_W-1:0] data_mem[0:DEPTH-1];
  reg [STRB_W-1:0] strb_mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (cb_rs_valid) begin
      if (prm_ten_bit) begin
        data_mem[wr_ptr_reg] <= word_ten;
        strb_mem[wr_ptr_reg] <= strb_ten;
      end else if (!rs_half) begin
        data_mem[wr_ptr_reg] <= {{HALF_W{1'b0}}, half_eight};
        strb_mem[wr_ptr_reg] <= {{(STRB_W / 2) {1'b0}}, strb_eight};
      end else begin
        data_mem[wr_ptr_reg][DATA_W-1:HALF_W]   <= half_eight;
        strb_mem[wr_ptr_reg][STRB_W-1:STRB_W/2] <= strb_eight;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO counts and slot release
  // ---------------------------------------------------------------------------
  wire pop;

  assign pop = beat_ready && (written_reg != {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      wr_ptr_reg        <= {PTR_W{1'b0}};
      rd_ptr_reg        <= {PTR_W{1'b0}};
      reserved_reg      <= {CNT_W{1'b0}};
      written_reg       <= {CNT_W{1'b0}};
      flight_reg        <= {FLIGHT_W{1'b0}};
      release_valid_reg <= 1'b0;
      release_count_reg <= 2'd0;
      wait_empty_reg    <= 4'd0;
    end else begin
      if (advance) begin
        wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      reserved_reg <= reserved_reg + (row_open ? row_beats : {CNT_W{1'b0}}) -
                      {{(CNT_W - 1) {1'b0}}, pop};
      written_reg <= written_reg + {{(CNT_W - 1) {1'b0}}, advance} - {{(CNT_W - 1) {1'b0}}, pop};
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, rd_fire} -
                    {{(FLIGHT_W - 1) {1'b0}}, cb_rs_valid};

      release_valid_reg <= cb_rs_valid && rs_ctu_end;
      if (cb_rs_valid && rs_ctu_end) begin
        release_count_reg <= release_count_reg + 2'd1;
      end

      // A released slot stays full until every consumer has released it, so
      // it is not taken again before it has been seen empty.
      begin : b_wait_empty
        integer s;
        for (s = 0; s < 4; s = s + 1) begin
          if (cb_rs_valid && rs_ctu_end && (release_count_reg == s[1:0])) begin
            wait_empty_reg[s] <= 1'b1;
          end else if (!cb_slot_full[s]) begin
            wait_empty_reg[s] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cb_rs_valid && rs_ctu_end) begin
      release_slot_reg <= release_count_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Row bursts
  // ---------------------------------------------------------------------------
  // A row is queued when its first read is issued and may be raised once its
  // last tile has landed. Every queued row holds a reserved beat, so the
  // queue cannot outgrow the beat FIFO.
  reg  [ADDR_W-1:0] row_q_addr      [0:DEPTH-1];
  reg  [       1:0] row_q_len       [0:DEPTH-1];
  reg  [ PTR_W-1:0] row_q_wr_reg;
  reg  [ PTR_W-1:0] row_q_rd_reg;
  reg  [ CNT_W-1:0] row_q_count_reg;
  reg  [ CNT_W-1:0] complete_reg;
  wire              req_fire;

  assign req_fire = req_ready && (complete_reg != {CNT_W{1'b0}});

  always @(posedge clk) begin
    if (row_open) begin
      row_q_addr[row_q_wr_reg] <= row_addr_reg;
      row_q_len[row_q_wr_reg]  <= beats_m1_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      row_q_wr_reg    <= {PTR_W{1'b0}};
      row_q_rd_reg    <= {PTR_W{1'b0}};
      row_q_count_reg <= {CNT_W{1'b0}};
      complete_reg    <= {CNT_W{1'b0}};
    end else begin
      if (row_open) begin
        row_q_wr_reg <= row_q_wr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      if (req_fire) begin
        row_q_rd_reg <= row_q_rd_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
      end
      row_q_count_reg <= row_q_count_reg + {{(CNT_W - 1) {1'b0}}, row_open} -
                         {{(CNT_W - 1) {1'b0}}, req_fire};
      complete_reg <= complete_reg + {{(CNT_W - 1) {1'b0}}, cb_rs_valid && rs_row_end} -
                      {{(CNT_W - 1) {1'b0}}, req_fire};
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cb_rd_valid      = rd_valid_reg && rst_n;
  assign cb_rd_slot       = rd_slot_reg;
  assign cb_rd_trow       = rd_trow_reg;
  assign cb_rd_tcol       = rd_tcol_reg;
  assign cb_rd_tag        = rd_tag_reg;
  assign cb_release_valid = release_valid_reg && rst_n;
  assign cb_release_slot  = release_slot_reg;

  assign req_valid        = complete_reg != {CNT_W{1'b0}};
  assign req_addr         = row_q_addr[row_q_rd_reg];
  assign req_len          = row_q_len[row_q_rd_reg];

  assign beat_valid       = written_reg != {CNT_W{1'b0}};
  assign beat_data        = data_mem[rd_ptr_reg];
  assign beat_strb        = strb_mem[rd_ptr_reg];

  assign finished         = issued_reg && (row_q_count_reg == {CNT_W{1'b0}});
  assign reads_idle       = !rd_valid_reg && (flight_reg == {FLIGHT_W{1'b0}});

endmodule
