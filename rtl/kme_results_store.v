// =============================================================================
// kme_results_store.v : banked record store with write buffers
// =============================================================================
`include "kme_defs.vh"

module kme_results_store #(
    parameter ENTRY_W = 88,
    parameter ADDR_W  = 8
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // Finished searches, one per cycle at most
    input wire               wr_valid,
    input wire               wr_bank,
    input wire [ ADDR_W-1:0] wr_addr,
    input wire [ENTRY_W-1:0] wr_data,

    // Record reads, data one cycle after the transfer
    input  wire               rd_valid,
    output wire               rd_ready,
    input  wire               rd_bank,
    input  wire [ ADDR_W-2:0] rd_addr,
    output wire [ENTRY_W-1:0] rd_data,

    // Records that reached a bank, one per bank and cycle
    output wire [         1:0] st_valid,
    output wire [2*ADDR_W-1:0] st_addr,

    output wire empty
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam BANK_N = 2;
  localparam BANK_ADDR_W = ADDR_W - 1;
  localparam BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam MACRO_W = 64;
  localparam SLICE_N = (ENTRY_W + MACRO_W - 1) / MACRO_W;
  localparam ROW_W = SLICE_N * MACRO_W;
  localparam BUF_W = ADDR_W + ENTRY_W;
  localparam [1:0] BUF_EMPTY = 2'd0;
  localparam [1:0] BUF_ONE = 2'd1;
  localparam [1:0] BUF_FULL = 2'd2;

  // ---------------------------------------------------------------------------
  // Read arbitration
  // ---------------------------------------------------------------------------
  // A read gives way only when its bank's buffer is full and a finish for the
  // same bank arrives, because the buffer would overflow otherwise.
  wire [BANK_N-1:0] buf_full;
  wire [BANK_N-1:0] buf_busy;
  wire              rd_fire;
  wire              wr_meets_full;
  reg               rd_bank_reg;

  assign wr_meets_full = wr_valid && wr_bank == rd_bank && buf_full[rd_bank];
  assign rd_ready      = !wr_meets_full;
  assign rd_fire       = rd_valid && rd_ready;

  always @(posedge clk) begin
    if (rd_fire) begin
      rd_bank_reg <= rd_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  wire [BANK_N*ROW_W-1:0] bank_rdata;

  genvar b;
  genvar s;

  generate
    for (b = 0; b < BANK_N; b = b + 1) begin : g_bank
      reg  [            1:0] count_reg;
      reg  [            1:0] count_next;
      reg  [      BUF_W-1:0] slot0_reg;
      reg  [      BUF_W-1:0] slot1_reg;
      wire                   read_here;
      wire                   write_in;
      wire                   pop;
      wire                   pass;
      wire                   push;
      wire [            1:0] kept;
      wire [      BUF_W-1:0] incoming;
      wire [      BUF_W-1:0] write_entry;
      wire                   bank_we;
      wire                   bank_ce;
      wire [BANK_ADDR_W-1:0] bank_addr;
      wire [      ROW_W-1:0] bank_wdata;

      // Buffer, head in slot 0
      assign read_here = rd_fire && rd_bank == b;
      assign write_in  = wr_valid && wr_bank == b;
      assign incoming  = {wr_addr, wr_data};
      assign pop       = !read_here && count_reg != BUF_EMPTY;
      assign pass      = !read_here && count_reg == BUF_EMPTY && write_in;
      assign push      = write_in && !pass;
      assign kept      = count_reg - {1'b0, pop};

      always @(*) begin
        count_next = kept + {1'b0, push};
      end

      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          count_reg <= BUF_EMPTY;
        end else begin
          count_reg <= count_next;
        end
      end

      // Entries are guarded by the count, so they have no reset.
      always @(posedge clk) begin
        if (pop && count_reg == BUF_FULL) begin
          slot0_reg <= slot1_reg;
        end else if (push && kept == BUF_EMPTY) begin
          slot0_reg <= incoming;
        end
        if (push && kept == BUF_ONE) begin
          slot1_reg <= incoming;
        end
      end

      assign buf_full[b] = count_reg == BUF_FULL;
      assign buf_busy[b] = count_reg != BUF_EMPTY;

      // Macro port
      assign write_entry = pop ? slot0_reg : incoming;
      assign bank_we = pop || pass;
      assign bank_ce = bank_we || read_here;
      assign bank_addr = bank_we ? write_entry[BUF_W-1:ENTRY_W+1] : rd_addr;
      assign bank_wdata = {{(ROW_W - ENTRY_W) {1'b0}}, write_entry[ENTRY_W-1:0]};

      assign st_valid[b] = bank_we;
      assign st_addr[b*ADDR_W+:ADDR_W] = write_entry[BUF_W-1:ENTRY_W];

      for (s = 0; s < SLICE_N; s = s + 1) begin : g_slice
        kme_ram_sp #(
            .DEPTH (BANK_DEPTH),
            .WIDTH (MACRO_W),
            .ADDR_W(BANK_ADDR_W)
        ) u_ram (
            .clk  (clk),
            .ce   (bank_ce),
            .we   (bank_we),
            .addr (bank_addr),
            .wdata(bank_wdata[s*MACRO_W+:MACRO_W]),
            .rdata(bank_rdata[b*ROW_W+s*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The pad bits of the top slice are written as zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROW_W-1:0] rd_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_row  = rd_bank_reg ? bank_rdata[ROW_W+:ROW_W] : bank_rdata[0+:ROW_W];
  assign rd_data = rd_row[ENTRY_W-1:0];
  assign empty   = !(|buf_busy);

endmodule
