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
  reg                   issue_ok_reg;
  reg                   issue_ok_next;

  // Skid entry behind a waiting AR
  reg                   skid_valid_reg;
  reg                   skid_valid_next;
  reg     [   ID_W-1:0] skid_id_reg;
  reg     [   ID_W-1:0] skid_id_next;
  reg     [ ADDR_W-1:0] skid_addr_reg;
  reg     [ ADDR_W-1:0] skid_addr_next;
  reg     [        1:0] skid_len_reg;
  reg     [        1:0] skid_len_next;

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

  // Only registered state and halt decide a load, so the grant never waits
  // for ar_ready. Halt stays combinational here to stop a load in the cycle
  // that it rises.
  wire            load;
  wire            out_free;
  wire            skid_drop;
  wire [ID_W-1:0] new_id;

  assign load      = (|req_valid) && issue_ok_reg && !skid_valid_reg && !halt;
  assign out_free  = !ar_valid_reg || ar_ready;
  assign skid_drop = skid_valid_reg && halt;
  assign new_id    = free_mem_reg[free_head_reg];

  assign req_ready = load ? (3'b001 << pick) : 3'b000;

  // Limit and free IDs for the next cycle, with and without this load
  wire [CNT_W-1:0] allocated_kept;
  wire [CNT_W-1:0] allocated_grown;
  wire [CNT_W-1:0] free_kept;
  wire [CNT_W-1:0] free_shrunk;
  wire             ok_kept;
  wire             ok_grown;

  assign allocated_kept  = allocated_reg - {{(CNT_W - 1) {1'b0}}, release_valid};
  assign allocated_grown = allocated_reg + {{(CNT_W - 1) {1'b0}}, !release_valid};
  assign free_kept       = free_count_reg + {{(CNT_W - 1) {1'b0}}, release_valid};
  assign free_shrunk     = free_count_reg - {{(CNT_W - 1) {1'b0}}, !release_valid};
  assign ok_kept         = (allocated_kept < rd_limit) && (free_kept != {CNT_W{1'b0}});
  assign ok_grown        = (allocated_grown < rd_limit) && (free_shrunk != {CNT_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Issue and release
  // ---------------------------------------------------------------------------
  // A skid entry is on no port yet, so a halt drops it with its count. Its ID
  // stays out of the free list until job_clear rebuilds the list.
  always @(*) begin
    ar_valid_next   = ar_valid_reg;
    ar_id_next      = ar_id_reg;
    ar_addr_next    = ar_addr_reg;
    ar_len_next     = ar_len_reg;
    skid_valid_next = skid_valid_reg;
    skid_id_next    = skid_id_reg;
    skid_addr_next  = skid_addr_reg;
    skid_len_next   = skid_len_reg;
    last_grant_next = last_grant_reg;
    free_head_next  = free_head_reg;
    free_tail_next  = free_tail_reg;

    if (out_free) begin
      ar_valid_next = 1'b0;
      if (skid_valid_reg && !halt) begin
        ar_valid_next   = 1'b1;
        ar_id_next      = skid_id_reg;
        ar_addr_next    = skid_addr_reg;
        ar_len_next     = skid_len_reg;
        skid_valid_next = 1'b0;
      end else if (load) begin
        ar_valid_next = 1'b1;
        ar_id_next    = new_id;
        ar_addr_next  = pick_addr;
        ar_len_next   = pick_len;
      end
    end else if (load) begin
      skid_valid_next = 1'b1;
      skid_id_next    = new_id;
      skid_addr_next  = pick_addr;
      skid_len_next   = pick_len;
    end

    if (skid_drop) begin
      skid_valid_next = 1'b0;
    end

    if (load) begin
      last_grant_next = pick;
      free_head_next  = free_head_reg + {{(ID_W - 1) {1'b0}}, 1'b1};
    end

    if (release_valid) begin
      free_tail_next = free_tail_reg + {{(ID_W - 1) {1'b0}}, 1'b1};
    end

    allocated_next  = (load ? allocated_grown : allocated_kept) - {{(CNT_W - 1) {1'b0}}, skid_drop};
    free_count_next = load ? free_shrunk : free_kept;
    issue_ok_next   = load ? ok_grown : ok_kept;
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ar_valid_reg   <= 1'b0;
      ar_id_reg      <= {ID_W{1'b0}};
      skid_valid_reg <= 1'b0;
      last_grant_reg <= 2'd2;
      allocated_reg  <= {CNT_W{1'b0}};
      issue_ok_reg   <= 1'b0;
      free_head_reg  <= {ID_W{1'b0}};
      free_tail_reg  <= {ID_W{1'b0}};
      free_count_reg <= ID_COUNT;
      for (i = 0; i < IDS; i = i + 1) begin
        free_mem_reg[i] <= i[ID_W-1:0];
      end
    end else begin
      ar_valid_reg   <= ar_valid_next;
      ar_id_reg      <= ar_id_next;
      skid_valid_reg <= skid_valid_next;
      last_grant_reg <= last_grant_next;
      allocated_reg  <= allocated_next;
      issue_ok_reg   <= issue_ok_next;
      free_head_reg  <= free_head_next;
      free_tail_reg  <= free_tail_next;
      free_count_reg <= free_count_next;
      if (release_valid) begin
        free_mem_reg[free_tail_reg] <= release_id;
      end
    end
  end

  // Payloads and table, qualified by their valid bits and the free list
  always @(posedge clk) begin
    ar_addr_reg   <= ar_addr_next;
    ar_len_reg    <= ar_len_next;
    skid_id_reg   <= skid_id_next;
    skid_addr_reg <= skid_addr_next;
    skid_len_reg  <= skid_len_next;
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
