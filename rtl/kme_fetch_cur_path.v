// =============================================================================
// kme_fetch_cur_path.v : current CTU reads, copied or reduced
// =============================================================================
`include "kme_la_defs.vh"

module kme_fetch_cur_path #(
    parameter FIELD  = 1,
    parameter REDUCE = 0,
    parameter DESC_W = 39
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire start,
    input wire halt,

    // Job parameters
    input wire [`KME_AXI_ADDR_W-1:0] prm_base,
    input wire [               15:0] prm_pitch,
    input wire [   `KME_WIDTH_W-1:0] prm_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_height,
    input wire [   `KME_WIDTH_W-1:0] prm_cur_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_cur_height,
    input wire                       prm_ten_bit,
    input wire                       prm_coloc,
    input wire [`KME_AXI_ADDR_W-1:0] prm_field_base,
    input wire [               15:0] prm_field_pitch,

    // Read requests
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [`KME_AXI_ADDR_W-1:0] req_addr,
    output wire [                1:0] req_len,
    output wire [         DESC_W-1:0] req_desc,

    // Current entries from the read data path
    input  wire                       land_valid,
    output wire                       land_ready,
    input  wire [`KME_RING_ROW_W-1:0] land_count,
    input  wire [    `KME_WORD_W-1:0] land_word,
    input  wire [                1:0] land_en,
    input  wire [ `KME_PAIR_BITS-1:0] land_data,
    input  wire [                1:0] land_slot,
    input  wire [                5:0] land_row,
    input  wire                       land_done,

    // Current CTU buffer
    output wire                      cb_wr_valid,
    input  wire                      cb_wr_ready,
    output wire [               1:0] cb_wr_slot,
    output wire [               5:0] cb_wr_row,
    output wire [               1:0] cb_wr_tcol,
    output wire [               1:0] cb_wr_en,
    output wire [`KME_PAIR_BITS-1:0] cb_wr_data,
    output wire                      cb_fill_done,
    output wire [               1:0] cb_fill_slot,
    input  wire [               3:0] cb_slot_full,

    output wire busy
);

  // Descriptor fields, packed in the layout of kme_fetch_read
  localparam [1:0] DEST_CUR = 2'd2;
  localparam [1:0] DEST_FIELD = 2'd3;

  wire                       req_field;
  wire [                5:0] req_row;
  wire [`KME_RING_ROW_W-1:0] req_count;
  wire [                1:0] req_slot;
  wire [                5:0] req_lim;
  wire [                4:0] req_edge;

  assign req_desc = {
    req_field ? DEST_FIELD : DEST_CUR,
    1'b0,
    req_row,
    req_count,
    {`KME_WORD_W{1'b0}},
    req_slot,
    1'b0,
    req_lim,
    req_edge
  };

  generate
    if (REDUCE == 0) begin : g_copy

      // -----------------------------------------------------------------------
      // Full-resolution CTUs, copied as they land
      // -----------------------------------------------------------------------
      kme_fetch_cur #(
          .FIELD(FIELD)
      ) u_cur (
          .clk            (clk),
          .rst_n          (rst_n),
          .job_clear      (job_clear),
          .start          (start),
          .halt           (halt),
          .prm_base       (prm_base),
          .prm_pitch      (prm_pitch),
          .prm_width      (prm_width),
          .prm_height     (prm_height),
          .prm_ten_bit    (prm_ten_bit),
          .prm_coloc      (prm_coloc),
          .prm_field_base (prm_field_base),
          .prm_field_pitch(prm_field_pitch),
          .slot_full      (cb_slot_full),
          .fill_done      (cb_fill_done),
          .fill_slot      (cb_fill_slot),
          .req_valid      (req_valid),
          .req_ready      (req_ready),
          .req_addr       (req_addr),
          .req_len        (req_len),
          .req_field      (req_field),
          .req_row        (req_row),
          .req_slot       (req_slot),
          .req_lim        (req_lim),
          .done_valid     (land_done),
          .done_slot      (land_slot)
      );

      // verilator lint_off UNUSEDSIGNAL
      (* maybe_unused *)wire [`KME_RING_ROW_W-1:0] count_unused = land_count;
      (* maybe_unused *)wire [    `KME_WORD_W-1:0] word_unused = land_word;
      (* maybe_unused *)wire [   `KME_WIDTH_W-1:0] width_unused = prm_cur_width;
      (* maybe_unused *)wire [  `KME_HEIGHT_W-1:0] height_unused = prm_cur_height;
      // verilator lint_on UNUSEDSIGNAL

      assign req_count   = {{(`KME_RING_ROW_W - 1) {1'b0}}, 1'b1};
      assign req_edge    = 5'd0;
      assign land_ready  = cb_wr_ready;
      assign cb_wr_valid = land_valid;
      assign cb_wr_slot  = land_slot;
      assign cb_wr_row   = land_row;
      assign cb_wr_tcol  = land_word[1:0];
      assign cb_wr_en    = land_en;
      assign cb_wr_data  = land_data;
      assign busy        = 1'b0;

    end else begin : g_reduce

      // -----------------------------------------------------------------------
      // Lowres CTUs, reduced as the full-resolution rows land
      // -----------------------------------------------------------------------
      // The field path is absent, and the copy path's fields of a landed
      // entry are not used
      wire                        al_valid;
      wire [`KME_RED_ENTRY_W-1:0] al_entry;
      wire                        al_take;
      wire [                 5:0] al_row;
      wire                        al_burst;
      wire [                 2:0] al_words;
      wire [`KME_RED_ENTRY_W-1:0] entry;
      wire                        half;
      wire                        done_valid;
      wire [                 1:0] done_slot;
      wire [                 5:0] lim;

      // verilator lint_off UNUSEDSIGNAL
      (* maybe_unused *)wire [ `KME_RING_ROW_W-1:0] count_unused = land_count;
      (* maybe_unused *)wire [     `KME_WORD_W-1:0] word_unused = land_word;
      (* maybe_unused *)wire [                 1:0] en_unused = land_en;
      (* maybe_unused *)wire [                 5:0] row_unused = land_row;
      (* maybe_unused *)wire [                 1:0] slot_unused = land_slot;
      (* maybe_unused *)wire                        done_unused = land_done;
      (* maybe_unused *)wire                        coloc_unused = prm_coloc;
      (* maybe_unused *)wire [ `KME_AXI_ADDR_W-1:0] field_base_unused = prm_field_base;
      (* maybe_unused *)wire [                15:0] field_pitch_unused = prm_field_pitch;
      // verilator lint_on UNUSEDSIGNAL

      kme_fetch_lowcur u_low (
          .clk           (clk),
          .rst_n         (rst_n),
          .job_clear     (job_clear),
          .start         (start),
          .halt          (halt),
          .prm_base      (prm_base),
          .prm_pitch     (prm_pitch),
          .prm_low_width (prm_width),
          .prm_low_height(prm_height),
          .prm_width     (prm_cur_width),
          .prm_height    (prm_cur_height),
          .prm_ten_bit   (prm_ten_bit),
          .slot_full     (cb_slot_full),
          .fill_done     (cb_fill_done),
          .fill_slot     (cb_fill_slot),
          .al_valid      (al_valid),
          .al_entry      (al_entry),
          .al_take       (al_take),
          .al_row        (al_row),
          .al_burst      (al_burst),
          .al_words      (al_words),
          .req_valid     (req_valid),
          .req_ready     (req_ready),
          .req_addr      (req_addr),
          .req_len       (req_len),
          .req_entry     (entry),
          .req_half      (half),
          .req_slot      (req_slot),
          .req_lim       (lim),
          .done_valid    (done_valid),
          .done_slot     (done_slot)
      );

      kme_fetch_reduce u_reduce (
          .clk        (clk),
          .rst_n      (rst_n),
          .job_clear  (job_clear),
          .prm_ten_bit(prm_ten_bit),
          .al_valid   (al_valid),
          .al_entry   (al_entry),
          .al_take    (al_take),
          .al_slot    (req_slot),
          .al_row     (al_row),
          .al_burst   (al_burst),
          .al_words   (al_words),
          .in_valid   (land_valid),
          .in_ready   (land_ready),
          .in_entry   (land_count[`KME_RED_ENTRY_W-1:0]),
          .in_half    (land_count[`KME_RED_ENTRY_W]),
          .in_index   (land_word[1:0]),
          .in_last    (land_word[2]),
          .in_data    (land_data),
          .cb_wr_valid(cb_wr_valid),
          .cb_wr_ready(cb_wr_ready),
          .cb_wr_slot (cb_wr_slot),
          .cb_wr_row  (cb_wr_row),
          .cb_wr_tcol (cb_wr_tcol),
          .cb_wr_data (cb_wr_data),
          .done_valid (done_valid),
          .done_slot  (done_slot),
          .busy       (busy)
      );

      // The entry and row half travel in the count field of the descriptor
      assign req_field = 1'b0;
      assign req_row   = 6'd0;
      assign req_count = {{(`KME_RING_ROW_W - `KME_RED_ENTRY_W - 1) {1'b0}}, half, entry};
      assign req_lim   = lim;
      assign req_edge  = lim[4:0] - 5'd1;
      assign cb_wr_en  = 2'b01;

    end
  endgenerate

endmodule
