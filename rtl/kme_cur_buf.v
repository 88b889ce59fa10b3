// =============================================================================
// kme_cur_buf.v : current CTU buffer, four slots
// =============================================================================
`include "kme_defs.vh"

module kme_cur_buf #(
    parameter CONSUMERS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // Landing writes from the fetch engine
    input  wire                      wr_valid,
    output wire                      wr_ready,
    input  wire [               1:0] wr_slot,
    input  wire [               5:0] wr_row,
    input  wire [               1:0] wr_tcol,
    input  wire [               1:0] wr_en,
    input  wire [`KME_PAIR_BITS-1:0] wr_data,

    // Slot ownership
    input  wire                   fill_done,
    input  wire [            1:0] fill_slot,
    input  wire [  CONSUMERS-1:0] release_valid,
    input  wire [2*CONSUMERS-1:0] release_slot,
    output wire [4*CONSUMERS-1:0] slot_full,

    // Tile reads of the consumers
    input  wire [           CONSUMERS-1:0] rd_valid,
    output wire [           CONSUMERS-1:0] rd_ready,
    input  wire [         2*CONSUMERS-1:0] rd_slot,
    input  wire [         2*CONSUMERS-1:0] rd_trow,
    input  wire [         2*CONSUMERS-1:0] rd_tcol,
    input  wire [CONSUMERS*`KME_TAG_W-1:0] rd_tag,
    output wire [           CONSUMERS-1:0] rs_valid,
    output wire [          `KME_TAG_W-1:0] rs_tag,
    output wire [      `KME_TILE_BITS-1:0] rs_tile
);

  localparam DIM = `KME_TILE_DIM;
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam CONT_W = `KME_CONT_W;
  localparam WORD_BITS = `KME_WORD_BITS;
  localparam PAIR_BITS = `KME_PAIR_BITS;
  localparam ROW_W = DIM * SAMPLE_W;
  localparam SLOTS = 4;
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
  // address and the read/write choice come from registers.
  reg                   bank_read_reg;
  reg  [RAM_ADDR_W-1:0] bank_addr_reg;
  reg  [`KME_TAG_W-1:0] bank_tag_reg;

  // ---------------------------------------------------------------------------
  // Write FIFO
  // ---------------------------------------------------------------------------
  reg  [           1:0] fifo_slot_reg   [0:FIFO_DEPTH-1];
  reg  [           5:0] fifo_row_reg    [0:FIFO_DEPTH-1];
  reg  [           1:0] fifo_tcol_reg   [0:FIFO_DEPTH-1];
  reg  [           1:0] fifo_en_reg     [0:FIFO_DEPTH-1];
  reg  [ PAIR_BITS-1:0] fifo_data_reg   [0:FIFO_DEPTH-1];
  reg  [FIFO_PTR_W-1:0] fifo_wr_ptr_reg;
  reg  [FIFO_PTR_W-1:0] fifo_rd_ptr_reg;
  reg  [   LEVEL_W-1:0] fifo_level_reg;
  reg                   head_upper_reg;

  wire                  push;
  wire                  pop;
  wire                  read_go;
  wire                  write_go;
  wire [           1:0] head_slot;
  wire [           5:0] head_row;
  wire [           1:0] head_tcol;
  wire [           1:0] head_en;
  wire [ PAIR_BITS-1:0] head_data;
  wire                  write_upper;
  wire                  write_en;
  wire [           1:0] write_tcol;
  wire [ WORD_BITS-1:0] write_data;
  wire [RAM_ADDR_W-1:0] write_addr;
  wire [RAM_ADDR_W-1:0] read_addr;

  assign head_slot   = fifo_slot_reg[fifo_rd_ptr_reg];
  assign head_row    = fifo_row_reg[fifo_rd_ptr_reg];
  assign head_tcol   = fifo_tcol_reg[fifo_rd_ptr_reg];
  assign head_en     = fifo_en_reg[fifo_rd_ptr_reg];
  assign head_data   = fifo_data_reg[fifo_rd_ptr_reg];

  // A full pair writes its lower word first and its upper word next cycle
  assign write_upper = head_upper_reg || !head_en[0];
  assign write_en    = write_upper ? head_en[1] : head_en[0];
  assign write_tcol  = head_tcol + {1'b0, write_upper};
  assign write_data  = write_upper ? head_data[PAIR_BITS-1:WORD_BITS] : head_data[WORD_BITS-1:0];
  assign write_addr  = {head_slot, head_row[5:4], write_tcol};
  assign read_addr   = bank_addr_reg;

  assign wr_ready    = (fifo_level_reg != LEVEL_FULL);
  assign push        = wr_valid && wr_ready;
  assign write_go    = (fifo_level_reg != {LEVEL_W{1'b0}}) && !bank_read_reg;
  assign pop         = write_go && (write_upper || !head_en[1]);

  always @(posedge clk) begin
    if (push) begin
      fifo_slot_reg[fifo_wr_ptr_reg] <= wr_slot;
      fifo_row_reg[fifo_wr_ptr_reg]  <= wr_row;
      fifo_tcol_reg[fifo_wr_ptr_reg] <= wr_tcol;
      fifo_en_reg[fifo_wr_ptr_reg]   <= wr_en;
      fifo_data_reg[fifo_wr_ptr_reg] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fifo_wr_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_rd_ptr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_level_reg  <= {LEVEL_W{1'b0}};
      head_upper_reg  <= 1'b0;
    end else begin
      if (push) begin
        fifo_wr_ptr_reg <= fifo_wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        fifo_rd_ptr_reg <= fifo_rd_ptr_reg + 1'b1;
        head_upper_reg  <= 1'b0;
      end else if (write_go) begin
        head_upper_reg <= 1'b1;
      end
      if (push && !pop) begin
        fifo_level_reg <= fifo_level_reg + 1'b1;
      end else if (pop && !push) begin
        fifo_level_reg <= fifo_level_reg - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queued writes per slot
  // ---------------------------------------------------------------------------
  reg     [LEVEL_W-1:0] slot_queued_reg[0:SLOTS-1];
  wire    [  SLOTS-1:0] slot_busy;

  integer               s;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_queued_reg[s] <= {LEVEL_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if ((push && wr_slot == s[1:0]) && !(pop && head_slot == s[1:0])) begin
          slot_queued_reg[s] <= slot_queued_reg[s] + 1'b1;
        end else if (!(push && wr_slot == s[1:0]) && (pop && head_slot == s[1:0])) begin
          slot_queued_reg[s] <= slot_queued_reg[s] - 1'b1;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_busy
      assign slot_busy[g] = (slot_queued_reg[g] != {LEVEL_W{1'b0}});
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read arbitration
  // ---------------------------------------------------------------------------
  // Requests are ranked from the round-robin pointer, and a request is ready
  // only when no request ranked ahead of it is held. A request to a slot with
  // queued writes keeps its rank and blocks those behind it, so the pointer
  // never moves past a held request and its wait stays bounded.
  localparam PTR_W = (CONSUMERS > 1) ? $clog2(CONSUMERS) : 1;

  reg     [          PTR_W-1:0] rr_ptr_reg;
  wire    [      CONSUMERS-1:0] grant;
  wire                          port_open = (fifo_level_reg <= LEVEL_HALF);
  reg     [                1:0] pick_slot;
  reg     [                1:0] pick_trow;
  reg     [                1:0] pick_tcol;
  reg     [     `KME_TAG_W-1:0] pick_tag;
  reg     [          PTR_W-1:0] pick_next;
  wire    [CONSUMERS*PTR_W-1:0] rank;

  integer                       c;

  genvar k;
  generate
    for (k = 0; k < CONSUMERS; k = k + 1) begin : g_arb
      localparam integer GAP_VALUE = (1 << PTR_W) - CONSUMERS;
      localparam [PTR_W-1:0] INDEX = k;
      localparam [PTR_W-1:0] GAP = GAP_VALUE[PTR_W-1:0];

      wire    [PTR_W-1:0] distance = INDEX - rr_ptr_reg;
      reg                 ahead;
      integer             d;

      // A pointer past this consumer wraps modulo CONSUMERS
      if (GAP_VALUE == 0) begin : g_wrap
        assign rank[k*PTR_W+:PTR_W] = distance;
      end else begin : g_skip
        assign rank[k*PTR_W+:PTR_W] = (rr_ptr_reg > INDEX) ? distance - GAP : distance;
      end

      always @(*) begin
        ahead = 1'b0;
        for (d = 0; d < CONSUMERS; d = d + 1) begin
          if (d != k && rd_valid[d] && rank[d*PTR_W+:PTR_W] < rank[k*PTR_W+:PTR_W]) ahead = 1'b1;
        end
      end

      assign rd_ready[k] = !slot_busy[rd_slot[2*k+:2]] && port_open && !ahead;
    end
  endgenerate

  assign grant   = rd_valid & rd_ready;
  assign read_go = (grant != {CONSUMERS{1'b0}});

  always @(*) begin
    pick_slot = 2'd0;
    pick_trow = 2'd0;
    pick_tcol = 2'd0;
    pick_tag  = {`KME_TAG_W{1'b0}};
    pick_next = {PTR_W{1'b0}};
    for (c = 0; c < CONSUMERS; c = c + 1) begin
      if (grant[c]) begin
        pick_slot = rd_slot[2*c+:2];
        pick_trow = rd_trow[2*c+:2];
        pick_tcol = rd_tcol[2*c+:2];
        pick_tag  = rd_tag[c*`KME_TAG_W+:`KME_TAG_W];
        pick_next = (c == CONSUMERS - 1) ? {PTR_W{1'b0}} : c[PTR_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      rr_ptr_reg <= {PTR_W{1'b0}};
    end else if (read_go) begin
      rr_ptr_reg <= pick_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks, one per row mod 16
  // ---------------------------------------------------------------------------
  // Container bits 15:10 are dropped
  // verilator lint_off UNUSEDSIGNAL
  wire [DIM*WORD_BITS-1:0] bank_rdata;
  // verilator lint_on UNUSEDSIGNAL
  wire [   DIM*ROW_W-1:0] bank_rows;

  genvar b;
  genvar j;
  generate
    for (b = 0; b < DIM; b = b + 1) begin : g_bank
      wire bank_ce;

      assign bank_ce = bank_read_reg || (write_go && write_en && (head_row[3:0] == b));

      kme_ram_sp #(
          .DEPTH (RAM_DEPTH),
          .WIDTH (WORD_BITS),
          .ADDR_W(RAM_ADDR_W)
      ) u_bank (
          .clk  (clk),
          .ce   (bank_ce),
          .we   (write_go),
          .addr (write_go ? write_addr : read_addr),
          .wdata(write_data),
          .rdata(bank_rdata[WORD_BITS*b+:WORD_BITS])
      );

      for (j = 0; j < DIM; j = j + 1) begin : g_sample
        assign bank_rows[ROW_W*b+SAMPLE_W*j+:SAMPLE_W] = bank_rdata[WORD_BITS*b+CONT_W*j+:SAMPLE_W];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  reg                      rd1_valid_reg;
  reg [    `KME_TAG_W-1:0] rd1_tag_reg;
  reg                      rs_valid_reg;
  reg [    `KME_TAG_W-1:0] rs_tag_reg;
  reg [`KME_TILE_BITS-1:0] rs_tile_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_read_reg <= 1'b0;
      bank_addr_reg <= {RAM_ADDR_W{1'b0}};
      bank_tag_reg  <= {`KME_TAG_W{1'b0}};
      rd1_valid_reg <= 1'b0;
      rd1_tag_reg   <= {`KME_TAG_W{1'b0}};
      rs_valid_reg  <= 1'b0;
      rs_tag_reg    <= {`KME_TAG_W{1'b0}};
    end else begin
      bank_read_reg <= read_go;
      if (read_go) begin
        bank_addr_reg <= {pick_slot, pick_trow, pick_tcol};
        bank_tag_reg  <= pick_tag;
      end
      rd1_valid_reg <= bank_read_reg;
      if (bank_read_reg) begin
        rd1_tag_reg <= bank_tag_reg;
      end
      rs_valid_reg <= rd1_valid_reg;
      if (rd1_valid_reg) begin
        rs_tag_reg <= rd1_tag_reg;
      end
    end
  end

  // Tile data needs no reset, rs_valid guards it
  always @(posedge clk) begin
    if (rd1_valid_reg) begin
      rs_tile_reg <= bank_rows;
    end
  end

  assign rs_tag  = rs_tag_reg;
  assign rs_tile = rs_tile_reg;

  // Owner of each read in flight
  generate
    if (CONSUMERS > 1) begin : g_owner
      reg [CONSUMERS-1:0] bank_owner_reg;
      reg [CONSUMERS-1:0] rd1_owner_reg;
      reg [CONSUMERS-1:0] rs_owner_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          bank_owner_reg <= {CONSUMERS{1'b0}};
          rd1_owner_reg  <= {CONSUMERS{1'b0}};
          rs_owner_reg   <= {CONSUMERS{1'b0}};
        end else begin
          if (read_go) begin
            bank_owner_reg <= grant;
          end
          if (bank_read_reg) begin
            rd1_owner_reg <= bank_owner_reg;
          end
          if (rd1_valid_reg) begin
            rs_owner_reg <= rd1_owner_reg;
          end
        end
      end

      assign rs_valid = {CONSUMERS{rs_valid_reg}} & rs_owner_reg;
    end else begin : g_single
      assign rs_valid = rs_valid_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Slot flags, one set per consumer
  // ---------------------------------------------------------------------------
  // A fill sets the slot for every consumer and each release clears it for
  // its own consumer, so the slot is free once every consumer has released it.
  genvar m;
  generate
    for (m = 0; m < CONSUMERS; m = m + 1) begin : g_slot
      reg [SLOTS-1:0] slot_full_reg;
      reg [SLOTS-1:0] slot_full_next;

      always @(*) begin
        slot_full_next = slot_full_reg;
        if (release_valid[m]) begin
          slot_full_next[release_slot[2*m+:2]] = 1'b0;
        end
        if (fill_done) begin
          slot_full_next[fill_slot] = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          slot_full_reg <= {SLOTS{1'b0}};
        end else begin
          slot_full_reg <= slot_full_next;
        end
      end

      assign slot_full[SLOTS*m+:SLOTS] = slot_full_reg;
    end
  endgenerate

endmodule
