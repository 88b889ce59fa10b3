// =============================================================================
// kme_window.v : reference window ring with column guard
// =============================================================================
`include "kme_defs.vh"

module kme_window (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // Landing writes from the fetch engine
    input  wire                       wr_valid,
    output wire                       wr_ready,
    input  wire [`KME_RING_ROW_W-1:0] wr_row,
    input  wire [`KME_RING_ROW_W-1:0] wr_count,
    input  wire [    `KME_WORD_W-1:0] wr_word,
    input  wire [                1:0] wr_en,
    input  wire [ `KME_PAIR_BITS-1:0] wr_data,

    // Guard commands
    input wire                      gd_restart,
    input wire [`KME_CTU_IDX_W-1:0] gd_restart_band,
    input wire [   `KME_WORD_W-1:0] gd_restart_word,
    input wire                      gd_claim,
    input wire                      gd_land,
    input wire                      gd_release,
    input wire [   `KME_WORD_W-1:0] gd_release_word,

    // Guard state
    output wire [`KME_CTU_IDX_W-1:0] gd_band,
    output wire [   `KME_WORD_W-1:0] gd_lo,
    output wire [   `KME_WORD_W-1:0] gd_mid,
    output wire [   `KME_WORD_W-1:0] gd_hi,

    // Tile reads from the search controller
    input  wire                      rd_valid,
    output wire                      rd_ready,
    // Only the ring bits of the origin address the banks
    // verilator lint_off UNUSEDSIGNAL
    input  wire [     `KME_XE_W-1:0] rd_x,
    input  wire [     `KME_YE_W-1:0] rd_y,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [               1:0] rd_use,
    input  wire [    `KME_TAG_W-1:0] rd_tag,
    output wire                      rs_valid,
    output wire [    `KME_TAG_W-1:0] rs_tag,
    output wire [`KME_TILE_BITS-1:0] rs_tile
);

  localparam ROW_BANKS = `KME_TILE_DIM;
  localparam WORD_BITS = `KME_WORD_BITS;
  localparam PAIR_BITS = `KME_PAIR_BITS;
  localparam ROW_W = `KME_RING_ROW_W;
  localparam WORD_W = `KME_WORD_W;
  localparam RAM_DEPTH = 64;
  localparam RAM_ADDR_W = 6;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_PTR_W = 3;
  localparam LEVEL_W = 4;
  localparam FIFO_HALF = 4;

  localparam [LEVEL_W-1:0] LEVEL_FULL = FIFO_DEPTH;
  localparam [LEVEL_W-1:0] LEVEL_HALF = FIFO_HALF;

  // ---------------------------------------------------------------------------
  // Read request register
  // ---------------------------------------------------------------------------
  // A read accepted in one cycle takes the banks in the next, so the bank
  // addresses and the read/write choice come from registers.
  reg                   bank_read_reg;
  reg  [           7:0] bank_x_reg;
  reg  [           6:0] bank_y_reg;
  reg  [           1:0] bank_use_reg;
  reg  [`KME_TAG_W-1:0] bank_tag_reg;

  // ---------------------------------------------------------------------------
  // Landing FIFO
  // ---------------------------------------------------------------------------
  reg  [     ROW_W-1:0] fifo_row_reg    [0:FIFO_DEPTH-1];
  reg  [     ROW_W-1:0] fifo_count_reg  [0:FIFO_DEPTH-1];
  reg  [    WORD_W-1:0] fifo_word_reg   [0:FIFO_DEPTH-1];
  reg  [           1:0] fifo_en_reg     [0:FIFO_DEPTH-1];
  reg  [ PAIR_BITS-1:0] fifo_data_reg   [0:FIFO_DEPTH-1];
  reg  [FIFO_PTR_W-1:0] fifo_wr_ptr_reg;
  reg  [FIFO_PTR_W-1:0] fifo_rd_ptr_reg;
  reg  [   LEVEL_W-1:0] fifo_level_reg;
  reg  [   LEVEL_W-1:0] fifo_level_next;
  reg  [     ROW_W-1:0] head_step_reg;

  wire                  push;
  wire                  pop;
  wire                  read_go;
  wire                  write_go;
  wire [     ROW_W-1:0] head_row;
  wire [     ROW_W-1:0] head_count;
  // The full word index is kept for the checker
  // verilator lint_off UNUSEDSIGNAL
  wire [    WORD_W-1:0] head_word;
  // verilator lint_on UNUSEDSIGNAL
  wire [           1:0] head_en;
  wire [ PAIR_BITS-1:0] head_data;
  wire                  head_last;
  wire [     ROW_W-1:0] write_ring_row;

  assign wr_ready       = (fifo_level_reg != LEVEL_FULL);
  assign rd_ready       = (fifo_level_reg <= LEVEL_HALF);
  assign push           = wr_valid && wr_ready;
  assign read_go        = rd_valid && rd_ready;
  assign write_go       = (fifo_level_reg != {LEVEL_W{1'b0}}) && !bank_read_reg;

  assign head_row       = fifo_row_reg[fifo_rd_ptr_reg];
  assign head_count     = fifo_count_reg[fifo_rd_ptr_reg];
  assign head_word      = fifo_word_reg[fifo_rd_ptr_reg];
  assign head_en        = fifo_en_reg[fifo_rd_ptr_reg];
  assign head_data      = fifo_data_reg[fifo_rd_ptr_reg];
  assign head_last      = (head_step_reg + 1'b1 == head_count);
  assign pop            = write_go && head_last;
  assign write_ring_row = head_row + head_step_reg;

  always @(*) begin
    fifo_level_next = fifo_level_reg;
    if (push && !pop) begin
      fifo_level_next = fifo_level_reg + 1'b1;
    end else if (pop && !push) begin
      fifo_level_next = fifo_level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      fifo_row_reg[fifo_wr_ptr_reg]   <= wr_row;
      fifo_count_reg[fifo_wr_ptr_reg] <= wr_count;
      fifo_word_reg[fifo_wr_ptr_reg]  <= wr_word;
      fifo_en_reg[fifo_wr_ptr_reg]    <= wr_en;
      fifo_data_reg[fifo_wr_ptr_reg]  <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fifo_wr_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_rd_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_level_reg  <= {LEVEL_W{1'b0}};
      head_step_reg   <= {ROW_W{1'b0}};
    end else begin
      if (push) begin
        fifo_wr_ptr_reg <= fifo_wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        fifo_rd_ptr_reg <= fifo_rd_ptr_reg + 1'b1;
        head_step_reg   <= {ROW_W{1'b0}};
      end else if (write_go) begin
        head_step_reg <= head_step_reg + 1'b1;
      end
      fifo_level_reg <= fifo_level_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Column guard
  // ---------------------------------------------------------------------------
  kme_window_guard #(
      .LEVEL_W(LEVEL_W)
  ) u_guard (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .gd_restart     (gd_restart),
      .gd_restart_band(gd_restart_band),
      .gd_restart_word(gd_restart_word),
      .gd_claim       (gd_claim),
      .gd_land        (gd_land),
      .gd_release     (gd_release),
      .gd_release_word(gd_release_word),
      .fifo_pop       (pop),
      .fifo_level_next(fifo_level_next),
      .gd_band        (gd_band),
      .gd_lo          (gd_lo),
      .gd_mid         (gd_mid),
      .gd_hi          (gd_hi)
  );

  // ---------------------------------------------------------------------------
  // Bank addresses and enables
  // ---------------------------------------------------------------------------
  // The even bank holds the even one of words w and w + 1, so for odd w it
  // reads the next ring pair.
  wire [           2:0] read_pair_even;
  wire [           2:0] read_pair_odd;
  wire                  read_use_even;
  wire                  read_use_odd;
  wire [RAM_ADDR_W-1:0] write_addr;
  wire [ ROW_BANKS-1:0] read_wrap;

  assign read_pair_even = bank_x_reg[7:5] + {2'b00, bank_x_reg[4]};
  assign read_pair_odd  = bank_x_reg[7:5];
  assign read_use_even  = bank_x_reg[4] ? bank_use_reg[1] : bank_use_reg[0];
  assign read_use_odd   = bank_x_reg[4] ? bank_use_reg[0] : bank_use_reg[1];
  assign write_addr     = {write_ring_row[6:4], head_word[3:1]};

  // Row banks below the origin row mod 16 read the next block of 16 ring rows
  assign read_wrap      = ~({ROW_BANKS{1'b1}} << bank_y_reg[3:0]);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire [ROW_BANKS*WORD_BITS-1:0] even_rdata;
  wire [ROW_BANKS*WORD_BITS-1:0] odd_rdata;

  genvar b;
  generate
    for (b = 0; b < ROW_BANKS; b = b + 1) begin : g_bank
      wire [           2:0] read_block;
      wire                  write_here;
      wire                  even_ce;
      wire                  odd_ce;
      wire [RAM_ADDR_W-1:0] even_addr;
      wire [RAM_ADDR_W-1:0] odd_addr;

      // Ring row of this bank within the 16 rows from the origin
      assign read_block = bank_y_reg[6:4] + {2'b00, read_wrap[b]};
      assign write_here = write_go && (write_ring_row[3:0] == b);
      assign even_ce    = (bank_read_reg && read_use_even) || (write_here && head_en[0]);
      assign odd_ce     = (bank_read_reg && read_use_odd) || (write_here && head_en[1]);
      assign even_addr  = write_go ? write_addr : {read_block, read_pair_even};
      assign odd_addr   = write_go ? write_addr : {read_block, read_pair_odd};

      kme_ram_sp #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (WORD_BITS),
          .ADDR_W(RAM_ADDR_W)
      ) u_even (
          .clk  (clk),
          .ce   (even_ce),
          .we   (write_go),
          .addr (even_addr),
          .wdata(head_data[WORD_BITS-1:0]),
          .rdata(even_rdata[WORD_BITS*b+:WORD_BITS])
      );

      kme_ram_sp #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (WORD_BITS),
          .ADDR_W(RAM_ADDR_W)
      ) u_odd (
          .clk  (clk),
          .ce   (odd_ce),
          .we   (write_go),
          .addr (odd_addr),
          .wdata(head_data[PAIR_BITS-1:WORD_BITS]),
          .rdata(odd_rdata[WORD_BITS*b+:WORD_BITS])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  reg                       rd1_valid_reg;
  reg  [    `KME_TAG_W-1:0] rd1_tag_reg;
  reg                       rd1_odd_reg;
  reg  [               1:0] rd1_use_reg;
  reg  [               3:0] rd1_shift_reg;
  reg  [               3:0] rd1_rotate_reg;
  reg                       rs_valid_reg;
  reg  [    `KME_TAG_W-1:0] rs_tag_reg;
  reg  [`KME_TILE_BITS-1:0] rs_tile_reg;
  wire [`KME_TILE_BITS-1:0] aligned_tile;

  // Reads accepted before job_clear still return their tiles
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_read_reg  <= 1'b0;
      bank_x_reg     <= 8'd0;
      bank_y_reg     <= 7'd0;
      bank_use_reg   <= 2'b00;
      bank_tag_reg   <= {`KME_TAG_W{1'b0}};
      rd1_valid_reg  <= 1'b0;
      rd1_tag_reg    <= {`KME_TAG_W{1'b0}};
      rd1_odd_reg    <= 1'b0;
      rd1_use_reg    <= 2'b00;
      rd1_shift_reg  <= 4'd0;
      rd1_rotate_reg <= 4'd0;
      rs_valid_reg   <= 1'b0;
      rs_tag_reg     <= {`KME_TAG_W{1'b0}};
    end else begin
      bank_read_reg <= read_go;
      if (read_go) begin
        bank_x_reg   <= rd_x[7:0];
        bank_y_reg   <= rd_y[6:0];
        bank_use_reg <= rd_use;
        bank_tag_reg <= rd_tag;
      end
      rd1_valid_reg <= bank_read_reg;
      if (bank_read_reg) begin
        rd1_tag_reg    <= bank_tag_reg;
        rd1_odd_reg    <= bank_x_reg[4];
        rd1_use_reg    <= bank_use_reg;
        rd1_shift_reg  <= bank_x_reg[3:0];
        rd1_rotate_reg <= bank_y_reg[3:0];
      end
      rs_valid_reg <= rd1_valid_reg;
      if (rd1_valid_reg) begin
        rs_tag_reg <= rd1_tag_reg;
      end
    end
  end

  kme_window_align u_align (
      .even_data (even_rdata),
      .odd_data  (odd_rdata),
      .word_odd  (rd1_odd_reg),
      .word_use  (rd1_use_reg),
      .lane_shift(rd1_shift_reg),
      .row_rotate(rd1_rotate_reg),
      .tile      (aligned_tile)
  );

  // Tile data needs no reset, rs_valid guards it
  always @(posedge clk) begin
    if (rd1_valid_reg) begin
      rs_tile_reg <= aligned_tile;
    end
  end

  assign rs_valid = rs_valid_reg;
  assign rs_tag   = rs_tag_reg;
  assign rs_tile  = rs_tile_reg;

endmodule
