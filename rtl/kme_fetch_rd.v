// =============================================================================
// kme_fetch_rd.v : read data landing, edge fill and errors
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_rd (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Read data channel
    input  wire [  `KME_AXI_ID_W-1:0] r_id,
    input  wire [`KME_AXI_DATA_W-1:0] r_data,
    input  wire [                1:0] r_resp,
    input  wire                       r_last,
    input  wire                       r_valid,
    output wire                       r_ready,

    // Descriptor of the beat held in the R register
    output wire [  `KME_AXI_ID_W-1:0] tbl_id,
    input  wire [`KME_AXI_ADDR_W-1:0] tbl_addr,
    input  wire [                1:0] tbl_dest,
    input  wire [`KME_RING_ROW_W-1:0] tbl_row,
    input  wire [`KME_RING_ROW_W-1:0] tbl_count,
    input  wire [    `KME_WORD_W-1:0] tbl_word,
    input  wire [                1:0] tbl_slot,
    input  wire                       tbl_double,
    input  wire [                5:0] tbl_lim0,
    input  wire [                5:0] tbl_lim1,
    input  wire [                4:0] tbl_edge,

    // Completed reads
    output wire                     release_valid,
    output wire [`KME_AXI_ID_W-1:0] release_id,

    // Write entry, one destination at a time
    output wire [                2:0] wr_valid,
    input  wire [                2:0] wr_ready,
    output wire [`KME_RING_ROW_W-1:0] wr_row,
    output wire [`KME_RING_ROW_W-1:0] wr_count,
    output wire [    `KME_WORD_W-1:0] wr_word,
    output wire [                1:0] wr_en,
    output wire [ `KME_PAIR_BITS-1:0] wr_data,
    output wire [                1:0] wr_slot,

    // Last write of a read accepted, per destination
    output wire [2:0] done_valid,
    output wire [1:0] done_slot,

    // Errors
    output wire                       err_valid,
    output wire [`KME_AXI_ADDR_W-1:0] err_addr,
    output wire [     `KME_SRC_W-1:0] err_src,
    output wire [                1:0] err_resp,
    output wire                       err_flag,

    output wire busy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam ID_W = `KME_AXI_ID_W;
  localparam IDS = `KME_AXI_MAX_RD;
  localparam DATA_W = `KME_AXI_DATA_W;
  localparam PAIR_W = `KME_PAIR_BITS;
  localparam CONT_W = `KME_CONT_W;
  localparam BEAT_N = DATA_W / 8;
  localparam [1:0] DEST_WIN0 = 2'd0;
  localparam [1:0] DEST_WIN1 = 2'd1;
  localparam [1:0] DEST_CUR = 2'd2;

  genvar j;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg                        beat_valid_reg;
  reg                        beat_valid_next;
  reg  [           ID_W-1:0] beat_id_reg;
  reg  [           ID_W-1:0] beat_id_next;
  reg  [         DATA_W-1:0] beat_data_reg;
  reg  [         DATA_W-1:0] beat_data_next;
  reg  [                1:0] beat_resp_reg;
  reg  [                1:0] beat_resp_next;
  reg                        beat_last_reg;
  reg                        beat_last_next;
  reg                        phase_reg;
  reg                        phase_next;
  reg  [            IDS-1:0] second_reg;
  reg  [            IDS-1:0] second_next;

  reg                        out_valid_reg;
  reg                        out_valid_next;
  reg  [                1:0] out_dest_reg;
  reg  [                1:0] out_dest_next;
  reg  [`KME_RING_ROW_W-1:0] out_row_reg;
  reg  [`KME_RING_ROW_W-1:0] out_row_next;
  reg  [`KME_RING_ROW_W-1:0] out_count_reg;
  reg  [`KME_RING_ROW_W-1:0] out_count_next;
  reg  [    `KME_WORD_W-1:0] out_word_reg;
  reg  [    `KME_WORD_W-1:0] out_word_next;
  reg  [                1:0] out_en_reg;
  reg  [                1:0] out_en_next;
  reg  [         PAIR_W-1:0] out_data_reg;
  reg  [         PAIR_W-1:0] out_data_next;
  reg  [                1:0] out_slot_reg;
  reg  [                1:0] out_slot_next;
  reg                        out_last_reg;
  reg                        out_last_next;

  reg                        err_flag_reg;
  reg                        err_flag_next;
  reg                        err_valid_reg;
  reg                        err_valid_next;
  reg  [`KME_AXI_ADDR_W-1:0] err_addr_reg;
  reg  [`KME_AXI_ADDR_W-1:0] err_addr_next;
  reg  [     `KME_SRC_W-1:0] err_src_reg;
  reg  [     `KME_SRC_W-1:0] err_src_next;
  reg  [                1:0] err_resp_reg;
  reg  [                1:0] err_resp_next;

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  // The second write of a read is either the second beat or the second pass
  // over a single beat that fills two pairs.
  wire                       second;
  wire [                5:0] lim;
  wire                       last_write;
  wire                       bad;
  wire                       drop;
  wire                       out_ready;
  wire                       out_fire;
  wire                       out_free;
  wire                       write;
  wire                       consume;
  wire [                7:0] edge_byte;
  wire                       to_cur;
  wire [                3:0] ready_ext;

  assign second     = second_reg[beat_id_reg] || phase_reg;
  assign lim        = second ? tbl_lim1 : tbl_lim0;
  assign last_write = !tbl_double || phase_reg;
  assign bad        = beat_resp_reg != `KME_RESP_OKAY;
  assign drop       = bad || err_flag_reg || job_stop;
  assign ready_ext  = {1'b0, wr_ready};
  assign out_ready  = ready_ext[out_dest_reg];
  assign out_fire   = out_valid_reg && out_ready;
  assign out_free   = !out_valid_reg || out_ready;
  assign write      = beat_valid_reg && !drop && out_free;
  assign consume    = beat_valid_reg && (drop || (out_free && last_write));
  assign edge_byte  = beat_data_reg[{tbl_edge, 3'b000}+:8];
  assign to_cur     = tbl_dest == DEST_CUR;

  // Columns at or past lim take the sample of the right or left edge
  wire [PAIR_W-1:0] pair;

  generate
    for (j = 0; j < BEAT_N; j = j + 1) begin : g_sample
      localparam [6:0] COLUMN = j;
      wire       in_picture;
      wire [7:0] sample;

      assign in_picture             = to_cur || (COLUMN < {1'b0, lim});
      assign sample                 = in_picture ? beat_data_reg[8*j+:8] : edge_byte;
      assign pair[CONT_W*j+:CONT_W] = {{(CONT_W - 8) {1'b0}}, sample};
    end
  endgenerate

  always @(*) begin
    beat_valid_next = beat_valid_reg;
    beat_id_next    = beat_id_reg;
    beat_data_next  = beat_data_reg;
    beat_resp_next  = beat_resp_reg;
    beat_last_next  = beat_last_reg;
    phase_next      = phase_reg;
    second_next     = second_reg;
    out_valid_next  = out_valid_reg;
    out_dest_next   = out_dest_reg;
    out_row_next    = out_row_reg;
    out_count_next  = out_count_reg;
    out_word_next   = out_word_reg;
    out_en_next     = out_en_reg;
    out_data_next   = out_data_reg;
    out_slot_next   = out_slot_reg;
    out_last_next   = out_last_reg;
    err_flag_next   = err_flag_reg;
    err_valid_next  = 1'b0;
    err_addr_next   = err_addr_reg;
    err_src_next    = err_src_reg;
    err_resp_next   = err_resp_reg;

    // Write entry
    if (out_fire) begin
      out_valid_next = 1'b0;
    end
    if (write) begin
      out_valid_next = 1'b1;
      out_dest_next  = tbl_dest;
      out_row_next   = tbl_row;
      out_count_next = tbl_count;
      out_slot_next  = tbl_slot;
      out_last_next  = beat_last_reg && last_write;
      out_data_next  = pair;
      if (to_cur) begin
        out_word_next = {{(`KME_WORD_W - 2) {1'b0}}, second, 1'b0};
        out_en_next   = {lim > 6'd16, 1'b1};
      end else begin
        out_word_next = tbl_word | {{(`KME_WORD_W - 2) {1'b0}}, second, 1'b0};
        out_en_next   = 2'b11;
      end
      if (!last_write) begin
        phase_next = 1'b1;
      end
    end

    // Beat register
    if (consume) begin
      beat_valid_next          = 1'b0;
      phase_next               = 1'b0;
      second_next[beat_id_reg] = !beat_last_reg;
    end
    if (r_valid && r_ready) begin
      beat_valid_next = 1'b1;
      beat_id_next    = r_id;
      beat_data_next  = r_data;
      beat_resp_next  = r_resp;
      beat_last_next  = r_last;
    end

    // First error response of the job
    if (beat_valid_reg && bad && !err_flag_reg) begin
      err_flag_next = 1'b1;
      err_valid_next = 1'b1;
      err_addr_next = tbl_addr;
      err_src_next   = (tbl_dest == DEST_WIN0) ? `KME_SRC_REF0 :
                       (tbl_dest == DEST_WIN1) ? `KME_SRC_REF1 : `KME_SRC_CUR;
      err_resp_next = beat_resp_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      beat_valid_reg <= 1'b0;
      beat_id_reg    <= {ID_W{1'b0}};
      beat_resp_reg  <= 2'b00;
      beat_last_reg  <= 1'b0;
      phase_reg      <= 1'b0;
      second_reg     <= {IDS{1'b0}};
      out_valid_reg  <= 1'b0;
      out_dest_reg   <= DEST_WIN0;
      out_slot_reg   <= 2'd0;
      out_last_reg   <= 1'b0;
      err_flag_reg   <= 1'b0;
      err_valid_reg  <= 1'b0;
      err_addr_reg   <= {`KME_AXI_ADDR_W{1'b0}};
      err_src_reg    <= {`KME_SRC_W{1'b0}};
      err_resp_reg   <= 2'b00;
    end else begin
      beat_valid_reg <= beat_valid_next;
      beat_id_reg    <= beat_id_next;
      beat_resp_reg  <= beat_resp_next;
      beat_last_reg  <= beat_last_next;
      phase_reg      <= phase_next;
      second_reg     <= second_next;
      out_valid_reg  <= out_valid_next;
      out_dest_reg   <= out_dest_next;
      out_slot_reg   <= out_slot_next;
      out_last_reg   <= out_last_next;
      err_flag_reg   <= err_flag_next;
      err_valid_reg  <= err_valid_next;
      err_addr_reg   <= err_addr_next;
      err_src_reg    <= err_src_next;
      err_resp_reg   <= err_resp_next;
    end
  end

  // Data and entry payload, qualified by beat_valid and out_valid
  always @(posedge clk) begin
    beat_data_reg <= beat_data_next;
    out_row_reg   <= out_row_next;
    out_count_reg <= out_count_next;
    out_word_reg  <= out_word_next;
    out_en_reg    <= out_en_next;
    out_data_reg  <= out_data_next;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // A held beat leaves once its last write is taken, so R is accepted within
  // a bounded time of the destination's ready.
  assign r_ready       = rst_n && (!beat_valid_reg || consume);
  assign tbl_id        = beat_id_reg;
  assign release_valid = consume && beat_last_reg;
  assign release_id    = beat_id_reg;

  assign wr_valid[0]   = out_valid_reg && (out_dest_reg == DEST_WIN0);
  assign wr_valid[1]   = out_valid_reg && (out_dest_reg == DEST_WIN1);
  assign wr_valid[2]   = out_valid_reg && (out_dest_reg == DEST_CUR);
  assign wr_row        = out_row_reg;
  assign wr_count      = out_count_reg;
  assign wr_word       = out_word_reg;
  assign wr_en         = out_en_reg;
  assign wr_data       = out_data_reg;
  assign wr_slot       = out_slot_reg;

  assign done_valid    = (out_fire && out_last_reg) ? wr_valid : 3'b000;
  assign done_slot     = out_slot_reg;

  assign err_valid     = err_valid_reg;
  assign err_addr      = err_addr_reg;
  assign err_src       = err_src_reg;
  assign err_resp      = err_resp_reg;
  assign err_flag      = err_flag_reg;
  assign busy          = beat_valid_reg || out_valid_reg;

endmodule
