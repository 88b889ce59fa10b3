// =============================================================================
// kme_results_store_sva.sv : write buffer and bank content checks
// =============================================================================
`include "kme_defs.vh"

module kme_results_store_sva #(
    parameter ENTRY_W = 88,
    parameter ADDR_W  = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                job_clear,
    input wire                wr_valid,
    input wire                wr_bank,
    input wire [  ADDR_W-1:0] wr_addr,
    input wire [ ENTRY_W-1:0] wr_data,
    input wire                rd_valid,
    input wire                rd_ready,
    input wire                rd_bank,
    input wire [  ADDR_W-2:0] rd_addr,
    input wire [ ENTRY_W-1:0] rd_data,
    input wire [         1:0] st_valid,
    input wire [2*ADDR_W-1:0] st_addr,
    input wire                empty
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them. The
  // guard takes two stages, because disable iff reads it after the clock
  // edge has updated it.
  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
  end

  localparam BUF_DEPTH = 2;
  localparam ROW_N = 1 << (ADDR_W - 1);

  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [ENTRY_W-1:0] data;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Model of the buffers and banks
  // ---------------------------------------------------------------------------
  // Kept from the ports alone. Each finish joins its bank's queue and leaves
  // it in order when the bank reports the write. A row is fresh from its write
  // until its read, and job_clear forgets the rows a trailer dropped.
  entry_t               queue        [2] [    $];
  logic   [ENTRY_W-1:0] shadow       [2] [ROW_N];
  bit                   fresh        [2] [ROW_N];
  bit                   order_ok;
  bit                   overwrite;
  bit                   stale_read;
  bit                   read_pending;
  logic                 read_bank;
  logic   [ ADDR_W-2:0] read_row;
  int                   queue_size   [2];

  wire                  rd_fire;

  assign rd_fire = rd_valid && rd_ready;

  always @(posedge clk) begin
    order_ok   <= 1'b1;
    overwrite  <= 1'b0;
    stale_read <= 1'b0;
    if (!rst_n || job_clear) begin
      for (int b = 0; b < 2; b++) begin
        queue[b].delete();
        for (int r = 0; r < ROW_N; r++) fresh[b][r] = 1'b0;
      end
      read_pending <= 1'b0;
    end else begin
      if (wr_valid) queue[wr_bank].push_back('{addr: wr_addr, data: wr_data});
      for (int b = 0; b < 2; b++) begin
        if (st_valid[b]) begin
          entry_t head;
          if (queue[b].size() == 0) begin
            order_ok <= 1'b0;
          end else begin
            head = queue[b].pop_front();
            if (head.addr != st_addr[b*ADDR_W+:ADDR_W]) order_ok <= 1'b0;
            if (fresh[b][head.addr[ADDR_W-1:1]]) overwrite <= 1'b1;
            fresh[b][head.addr[ADDR_W-1:1]]  = 1'b1;
            shadow[b][head.addr[ADDR_W-1:1]] = head.data;
          end
        end
      end
      read_pending <= rd_fire;
      if (rd_fire) begin
        if (!fresh[rd_bank][rd_addr]) stale_read <= 1'b1;
        fresh[rd_bank][rd_addr] = 1'b0;
        read_bank <= rd_bank;
        read_row  <= rd_addr;
      end
    end
    queue_size[0] <= queue[0].size();
    queue_size[1] <= queue[1].size();
  end

  // ---------------------------------------------------------------------------
  // Write buffers
  // ---------------------------------------------------------------------------
  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      queue_size[0] <= BUF_DEPTH && queue_size[1] <= BUF_DEPTH)
  else $error("write buffer holds more than %0d finishes", BUF_DEPTH);

  a_buffer_order :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) order_ok)
  else $error("bank write without a finish, or out of order");

  a_buffer_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      empty == (queue_size[0] == 0 && queue_size[1] == 0))
  else $error("empty differs from the finishes still buffered");

  // Reads of one bank are never in consecutive cycles, so a waiting finish is
  // written within a cycle.
  a_buffer_progress_0 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      queue_size[0] != 0 && !st_valid[0] |=> st_valid[0] || job_clear)
  else $error("finish waited two cycles in the bank 0 buffer");

  a_buffer_progress_1 :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      queue_size[1] != 0 && !st_valid[1] |=> st_valid[1] || job_clear)
  else $error("finish waited two cycles in the bank 1 buffer");

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !overwrite)
  else $error("record written over an unread record");

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) !stale_read)
  else $error("read of a row that holds no unread record");

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      read_pending |-> rd_data == shadow[read_bank][read_row])
  else $error("read data differs from the record written");

endmodule

bind kme_results_store kme_results_store_sva #(
    .ENTRY_W(ENTRY_W),
    .ADDR_W (ADDR_W)
) u_sva (.*);
