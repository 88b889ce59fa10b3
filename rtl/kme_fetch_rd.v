// =============================================================================
// kme_fetch_rd.v : read data landing, edge fill and errors
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_rd #(
    parameter REDUCE = 0
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire halt,
    input wire prm_ten_bit,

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
    input  wire                       tbl_fill,
    input  wire [                5:0] tbl_lim,
    input  wire [                4:0] tbl_edge,

    // Completed reads
    output wire                     release_valid,
    output wire [`KME_AXI_ID_W-1:0] release_id,

    // Write entry, one destination at a time
    output wire [                3:0] wr_valid,
    input  wire [                2:0] wr_ready,
    output wire [`KME_RING_ROW_W-1:0] wr_row,
    output wire [`KME_RING_ROW_W-1:0] wr_count,
    output wire [    `KME_WORD_W-1:0] wr_word,
    output wire [                1:0] wr_en,
    output wire [ `KME_PAIR_BITS-1:0] wr_data,
    output wire [                1:0] wr_slot,

    // Last write of a read accepted, per destination
    output wire [3:0] done_valid,
    output wire [1:0] done_slot,

    // Failed beats
    output wire                       bad_valid,
    output wire [`KME_AXI_ADDR_W-1:0] bad_addr,
    output wire [     `KME_SRC_W-1:0] bad_src,
    output wire [                1:0] bad_resp,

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
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam WORD_BITS = `KME_WORD_BITS;
  localparam BYTES = DATA_W / 8;
  localparam CONTS = DATA_W / CONT_W;
  localparam [1:0] DEST_WIN0 = 2'd0;
  localparam [1:0] DEST_WIN1 = 2'd1;
  localparam [1:0] DEST_CUR = 2'd2;
  localparam [1:0] DEST_FIELD = 2'd3;
  localparam [5:0] FULL_8 = 6'd32;
  localparam [5:0] FULL_10 = 6'd16;

  integer i;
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
  reg  [                1:0] index_reg       [0:IDS-1];
  reg  [                1:0] index_next      [0:IDS-1];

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

  // ---------------------------------------------------------------------------
  // Beat decode
  // ---------------------------------------------------------------------------
  // A read whose last beat leaves words of its stripe unwritten takes a
  // second pass over that beat to fill the remaining pair with the edge.
  wire [                1:0] index;
  wire [                5:0] full;
  wire [                5:0] lim;
  wire                       last_write;
  wire                       bad;
  wire                       drop;
  wire [                3:0] ready_ext;
  wire                       out_ready;
  wire                       out_fire;
  wire                       out_free;
  wire                       write;
  wire                       consume;
  wire                       to_cur;
  wire                       to_field;
  wire                       cur_upper;

  assign index      = index_reg[beat_id_reg];
  assign full       = prm_ten_bit ? FULL_10 : FULL_8;
  assign lim        = phase_reg ? 6'd0 : beat_last_reg ? tbl_lim : full;
  assign last_write = !(beat_last_reg && tbl_fill) || phase_reg;
  assign bad        = beat_resp_reg != `KME_RESP_OKAY;
  assign drop       = bad || halt;
  assign ready_ext  = {1'b1, wr_ready};
  assign out_ready  = ready_ext[out_dest_reg];
  assign out_fire   = out_valid_reg && out_ready;
  assign out_free   = !out_valid_reg || out_ready;
  assign write      = beat_valid_reg && !drop && out_free;
  assign consume    = beat_valid_reg && (drop || (out_free && last_write));
  assign to_cur     = tbl_dest == DEST_CUR;
  assign to_field   = tbl_dest == DEST_FIELD;
  assign cur_upper  = lim > 6'd16;

  // Reduced current rows take the edge like stripes, and their entries carry
  // the beat index and last flag to the reduction in place of a slot word
  wire                   cur_copy;
  wire [`KME_WORD_W-1:0] cur_beat;

  assign cur_copy = to_cur && (REDUCE == 0);

  generate
    if (REDUCE != 0) begin : g_reduce_beat
      assign cur_beat = {{(`KME_WORD_W - 3) {1'b0}}, beat_last_reg, index};
    end else begin : g_copy_beat
      assign cur_beat = {{(`KME_WORD_W - 2) {1'b0}}, index[0], 1'b0};
    end
  endgenerate

  // Edge samples of the beat, left or right picture column
  wire [         7:0] edge_byte;
  wire [SAMPLE_W-1:0] edge_cont;

  assign edge_byte = beat_data_reg[{tbl_edge, 3'b000}+:8];
  assign edge_cont = beat_data_reg[{tbl_edge[3:0], 4'b0000}+:SAMPLE_W];

  // 8-bit layout: one beat is one pair of 32 samples
  wire [PAIR_W-1:0] pair_8;

  generate
    for (j = 0; j < BYTES; j = j + 1) begin : g_byte
      localparam [6:0] COLUMN = j;
      wire       in_picture;
      wire [7:0] sample;

      assign in_picture               = cur_copy || (COLUMN < {1'b0, lim});
      assign sample                   = in_picture ? beat_data_reg[8*j+:8] : edge_byte;
      assign pair_8[CONT_W*j+:CONT_W] = {{(CONT_W - 8) {1'b0}}, sample};
    end
  endgenerate

  // 10-bit layout: one beat is one word of 16 containers, upper bits masked
  wire [WORD_BITS-1:0] word_10;
  wire [WORD_BITS-1:0] edge_word;

  generate
    for (j = 0; j < CONTS; j = j + 1) begin : g_cont
      localparam [6:0] COLUMN = j;
      wire                in_picture;
      wire [SAMPLE_W-1:0] sample;

      assign in_picture = cur_copy || (COLUMN < {1'b0, lim});
      assign sample = in_picture ? beat_data_reg[CONT_W*j+:SAMPLE_W] : edge_cont;
      assign word_10[CONT_W*j+:CONT_W] = {{(CONT_W - SAMPLE_W) {1'b0}}, sample};
      assign edge_word[CONT_W*j+:CONT_W] = {{(CONT_W - SAMPLE_W) {1'b0}}, edge_cont};
    end
  endgenerate

  // An even word that ends the read carries the edge in its upper half
  wire [PAIR_W-1:0] pair_10;
  wire              odd_word;

  assign odd_word = index[0] && !phase_reg;
  assign pair_10  = {odd_word ? word_10 : edge_word, word_10};

  // ---------------------------------------------------------------------------
  // Write entry fields
  // ---------------------------------------------------------------------------
  reg [`KME_WORD_W-1:0] entry_word;
  reg [            1:0] entry_en;
  reg [     PAIR_W-1:0] entry_data;

  always @(*) begin
    entry_data = prm_ten_bit ? pair_10 : pair_8;
    if (to_field) begin
      entry_word = {`KME_WORD_W{1'b0}};
      entry_en   = 2'b01;
      entry_data = {{(PAIR_W - DATA_W) {1'b0}}, beat_data_reg};
    end else if (to_cur) begin
      if (prm_ten_bit && (REDUCE == 0)) begin
        entry_word = {{(`KME_WORD_W - 2) {1'b0}}, index};
        entry_en   = 2'b01;
      end else begin
        entry_word = cur_beat;
        entry_en   = {cur_upper, 1'b1};
      end
    end else if (phase_reg) begin
      entry_word = tbl_word | 9'd2;
      entry_en   = 2'b11;
    end else if (prm_ten_bit) begin
      entry_word = tbl_word | {7'd0, index[1], 1'b0};
      entry_en   = index[0] ? 2'b10 : beat_last_reg ? 2'b11 : 2'b01;
    end else begin
      entry_word = tbl_word | {7'd0, index[0], 1'b0};
      entry_en   = 2'b11;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat and entry registers
  // ---------------------------------------------------------------------------
  always @(*) begin
    beat_valid_next = beat_valid_reg;
    beat_id_next    = beat_id_reg;
    beat_data_next  = beat_data_reg;
    beat_resp_next  = beat_resp_reg;
    beat_last_next  = beat_last_reg;
    phase_next      = phase_reg;
    out_valid_next  = out_valid_reg;
    out_dest_next   = out_dest_reg;
    out_row_next    = out_row_reg;
    out_count_next  = out_count_reg;
    out_word_next   = out_word_reg;
    out_en_next     = out_en_reg;
    out_data_next   = out_data_reg;
    out_slot_next   = out_slot_reg;
    out_last_next   = out_last_reg;
    for (i = 0; i < IDS; i = i + 1) begin
      index_next[i] = index_reg[i];
    end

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
      out_word_next  = entry_word;
      out_en_next    = entry_en;
      out_data_next  = entry_data;
      if (!last_write) begin
        phase_next = 1'b1;
      end
    end

    // Beat register
    if (consume) begin
      beat_valid_next         = 1'b0;
      phase_next              = 1'b0;
      index_next[beat_id_reg] = beat_last_reg ? 2'd0 : index + 2'd1;
    end
    if (r_valid && r_ready) begin
      beat_valid_next = 1'b1;
      beat_id_next    = r_id;
      beat_data_next  = r_data;
      beat_resp_next  = r_resp;
      beat_last_next  = r_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      beat_valid_reg <= 1'b0;
      beat_id_reg    <= {ID_W{1'b0}};
      beat_resp_reg  <= 2'b00;
      beat_last_reg  <= 1'b0;
      phase_reg      <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_dest_reg   <= DEST_WIN0;
      out_slot_reg   <= 2'd0;
      out_last_reg   <= 1'b0;
      for (i = 0; i < IDS; i = i + 1) begin
        index_reg[i] <= 2'd0;
      end
    end else begin
      beat_valid_reg <= beat_valid_next;
      beat_id_reg    <= beat_id_next;
      beat_resp_reg  <= beat_resp_next;
      beat_last_reg  <= beat_last_next;
      phase_reg      <= phase_next;
      out_valid_reg  <= out_valid_next;
      out_dest_reg   <= out_dest_next;
      out_slot_reg   <= out_slot_next;
      out_last_reg   <= out_last_next;
      for (i = 0; i < IDS; i = i + 1) begin
        index_reg[i] <= index_next[i];
      end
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
  assign r_ready = rst_n && (!beat_valid_reg || consume);
  assign tbl_id = beat_id_reg;
  assign release_valid = consume && beat_last_reg;
  assign release_id = beat_id_reg;

  assign wr_valid[0] = out_valid_reg && (out_dest_reg == DEST_WIN0);
  assign wr_valid[1] = out_valid_reg && (out_dest_reg == DEST_WIN1);
  assign wr_valid[2] = out_valid_reg && (out_dest_reg == DEST_CUR);
  assign wr_valid[3] = out_valid_reg && (out_dest_reg == DEST_FIELD);
  assign wr_row = out_row_reg;
  assign wr_count = out_count_reg;
  assign wr_word = out_word_reg;
  assign wr_en = out_en_reg;
  assign wr_data = out_data_reg;
  assign wr_slot = out_slot_reg;

  assign done_valid = (out_fire && out_last_reg) ? wr_valid : 4'b0000;
  assign done_slot = out_slot_reg;

  assign bad_valid = beat_valid_reg && bad;
  assign bad_addr = tbl_addr;
  assign bad_resp = beat_resp_reg;
  assign bad_src       = (tbl_dest == DEST_WIN0) ? `KME_SRC_REF0 :
                         (tbl_dest == DEST_WIN1) ? `KME_SRC_REF1 :
                         (tbl_dest == DEST_CUR)  ? `KME_SRC_CUR : `KME_SRC_FIELD_RD;
  assign busy = beat_valid_reg || out_valid_reg;

endmodule
