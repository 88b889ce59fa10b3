// =============================================================================
// kme_fetch_ar.v : read address arbitration, IDs and descriptors
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_ar #(
    parameter DESC_W = 45
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        job_clear,
    input wire                        halt,
    input wire [`KME_AXI_LIMIT_W-1:0] rd_limit,

    // Requests: 0 current CTUs, 1 reference 0, 2 reference 1
    input  wire [                  2:0] req_valid,
    output wire [                  2:0] req_ready,
    input  wire [`KME_AXI_ADDR_W*3-1:0] req_addr,
    input  wire [                  5:0] req_len,
    input  wire [         DESC_W*3-1:0] req_desc,

    // Read address channel
    output wire [  `KME_AXI_ID_W-1:0] ar_id,
    output wire [`KME_AXI_ADDR_W-1:0] ar_addr,
    output wire [                7:0] ar_len,
    output wire                       ar_valid,
    input  wire                       ar_ready,

    // Descriptor lookup
    input  wire [  `KME_AXI_ID_W-1:0] tbl_id,
    output wire [`KME_AXI_ADDR_W-1:0] tbl_addr,
    output wire [         DESC_W-1:0] tbl_desc,

    // Completed reads
    input wire                     release_valid,
    input wire [`KME_AXI_ID_W-1:0] release_id,

    output wire [`KME_AXI_LIMIT_W-1:0] allocated
);

  localparam ID_W = `KME_AXI_ID_W;
  localparam ADDR_W = `KME_AXI_ADDR_W;
  localparam IDS = `KME_AXI_MAX_RD;
  localparam CNT_W = `KME_AXI_LIMIT_W;
  localparam ENTRY_W = DESC_W + ADDR_W;

  localparam [CNT_W-1:0] ID_COUNT = IDS;

  integer               i;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg                   ar_valid_reg;
  reg                   ar_valid_next;
  reg     [   ID_W-1:0] ar_id_reg;
  reg     [   ID_W-1:0] ar_id_next;
  reg     [ ADDR_W-1:0] ar_addr_reg;
  reg     [ ADDR_W-1:0] ar_addr_next;
  reg     [        1:0] ar_len_reg;
  reg     [        1:0] ar_len_next;
  reg     [        1:0] last_grant_reg;
  reg     [        1:0] last_grant_next;
  reg     [  CNT_W-1:0] allocated_reg;
  reg     [  CNT_W-1:0] allocated_next;

  // Free ID list
  reg     [   ID_W-1:0] free_mem_reg    [0:IDS-1];
  reg     [   ID_W-1:0] free_head_reg;
  reg     [   ID_W-1:0] free_head_next;
  reg     [   ID_W-1:0] free_tail_reg;
  reg     [   ID_W-1:0] free_tail_next;
  reg     [  CNT_W-1:0] free_count_reg;
  reg     [  CNT_W-1:0] free_count_next;

  // Descriptor table, written at issue and read by the R path
  reg     [ENTRY_W-1:0] table_reg       [0:IDS-1];

  // ---------------------------------------------------------------------------
  // Round-robin arbitration
  // ---------------------------------------------------------------------------
  reg     [        1:0] pick;
  reg     [        1:0] pick_len;
  reg     [ ADDR_W-1:0] pick_addr;
  reg     [ DESC_W-1:0] pick_desc;

  always @(*) begin
    case (last_grant_reg)
      2'd0:    pick = req_valid[1] ? 2'd1 : req_valid[2] ? 2'd2 : 2'd0;
      2'd1:    pick = req_valid[2] ? 2'd2 : req_valid[0] ? 2'd0 : 2'd1;
      default: pick = req_valid[0] ? 2'd0 : req_valid[1] ? 2'd1 : 2'd2;
    endcase
    case (pick)
      2'd0: begin
        pick_addr = req_addr[0+:ADDR_W];
        pick_len  = req_len[1:0];
        pick_desc = req_desc[0+:DESC_W];
      end
      2'd1: begin
        pick_addr = req_addr[ADDR_W+:ADDR_W];
        pick_len  = req_len[3:2];
        pick_desc = req_desc[DESC_W+:DESC_W];
      end
      default: begin
        pick_addr = req_addr[2*ADDR_W+:ADDR_W];
        pick_len  = req_len[5:4];
        pick_desc = req_desc[2*DESC_W+:DESC_W];
      end
    endcase
  end

  wire            can_issue;
  wire            load;
  wire [ID_W-1:0] new_id;

  assign can_issue = !halt && (allocated_reg < rd_limit) && (free_count_reg != {CNT_W{1'b0}});
  assign load      = (|req_valid) && can_issue && (!ar_valid_reg || ar_ready);
  assign new_id    = free_mem_reg[free_head_reg];

  assign req_ready = load ? (3'b001 << pick) : 3'b000;

  // ---------------------------------------------------------------------------
  // Issue and release
  // ---------------------------------------------------------------------------
  always @(*) begin
    ar_valid_next   = ar_valid_reg;
    ar_id_next      = ar_id_reg;
    ar_addr_next    = ar_addr_reg;
    ar_len_next     = ar_len_reg;
    last_grant_next = last_grant_reg;
    free_head_next  = free_head_reg;
    free_tail_next  = free_tail_reg;

    if (load) begin
      ar_valid_next   = 1'b1;
      ar_id_next      = new_id;
      ar_addr_next    = pick_addr;
      ar_len_next     = pick_len;
      last_grant_next = pick;
      free_head_next  = free_head_reg + {{(ID_W - 1) {1'b0}}, 1'b1};
    end else if (ar_ready) begin
      ar_valid_next = 1'b0;
    end

    if (release_valid) begin
      free_tail_next = free_tail_reg + {{(ID_W - 1) {1'b0}}, 1'b1};
    end

    allocated_next  = allocated_reg + {{(CNT_W - 1) {1'b0}}, load} -
                      {{(CNT_W - 1) {1'b0}}, release_valid};
    free_count_next = free_count_reg - {{(CNT_W - 1) {1'b0}}, load} +
                      {{(CNT_W - 1) {1'b0}}, release_valid};
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ar_valid_reg   <= 1'b0;
      ar_id_reg      <= {ID_W{1'b0}};
      last_grant_reg <= 2'd2;
      allocated_reg  <= {CNT_W{1'b0}};
      free_head_reg  <= {ID_W{1'b0}};
      free_tail_reg  <= {ID_W{1'b0}};
      free_count_reg <= ID_COUNT;
      for (i = 0; i < IDS; i = i + 1) begin
        free_mem_reg[i] <= i[ID_W-1:0];
      end
    end else begin
      ar_valid_reg   <= ar_valid_next;
      ar_id_reg      <= ar_id_next;
      last_grant_reg <= last_grant_next;
      allocated_reg  <= allocated_next;
      free_head_reg  <= free_head_next;
      free_tail_reg  <= free_tail_next;
      free_count_reg <= free_count_next;
      if (release_valid) begin
        free_mem_reg[free_tail_reg] <= release_id;
      end
    end
  end

  // Address payload and table, qualified by ar_valid and the free list
  always @(posedge clk) begin
    ar_addr_reg <= ar_addr_next;
    ar_len_reg  <= ar_len_next;
    if (load) begin
      table_reg[new_id] <= {pick_desc, pick_addr};
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ar_id     = ar_id_reg;
  assign ar_addr   = ar_addr_reg;
  assign ar_len    = {6'd0, ar_len_reg};
  assign ar_valid  = ar_valid_reg && rst_n;
  assign tbl_addr  = table_reg[tbl_id][ADDR_W-1:0];
  assign tbl_desc  = table_reg[tbl_id][ENTRY_W-1:ADDR_W];
  assign allocated = allocated_reg;

endmodule
