// =============================================================================
// frac_input_wait.sv : formal wrapper for the record input latency
// =============================================================================
`include "kme_frac_defs.vh"

module fv_frac_input_wait (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    input wire [             15:0] prm_in_tag,
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire                     prm_two_ref,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,

    input wire                        s_axis_tvalid,
    input wire [`KME_AXIS_DATA_W-1:0] s_axis_tdata,
    input wire                        s_axis_tlast,

    input wire blk_ready
);

  localparam NW = 8;
  localparam DEPTH = `KME_FRAC_IN_DEPTH;
  localparam AW = `KME_FRAC_IN_ADDR_W;
  localparam [NW-1:0] LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Record input under proof, its RAM macro cut to a free read port
  // ---------------------------------------------------------------------------
  wire                        s_axis_tready;
  wire                        blk_valid;
  wire [                11:0] blk_x;
  wire [                11:0] blk_y;
  wire [ 2*`KME_MV_X_W-1:0]   blk_mv_x;
  wire [ 2*`KME_MV_Y_W-1:0]   blk_mv_y;
  wire [ 2*`KME_MV_X_W-1:0]   blk_pmv_x;
  wire [ 2*`KME_MV_Y_W-1:0]   blk_pmv_y;
  wire [ 2*`KME_FLAG_W-1:0]   blk_flags;
  wire                        in_done;
  wire                        in_err_valid;
  wire [`KME_FRAC_CODE_W-1:0] in_err_code;
  wire [                31:0] in_err_index;
  wire                        in_flush;
  wire [                31:0] dropped;

  kme_frac_input u_input (.*);

  wire [  AW:0] ram_count = u_input.ram_count_reg;
  wire [AW-1:0] wr_ptr = u_input.wr_ptr_reg;
  wire [AW-1:0] rd_ptr = u_input.rd_ptr_reg;
  wire [   1:0] wq_count = u_input.wq_count_reg;
  wire [   1:0] pf_count = u_input.pf_count_reg;
  wire          rd_pend = u_input.rd_pend_reg;
  wire          blk_half = u_input.blk_half_reg;
  wire [  AW:0] occ = u_input.occ_reg;

  // ---------------------------------------------------------------------------
  // Reset and job parameters
  // ---------------------------------------------------------------------------
  reg armed_reg = 1'b0;

  wire clear = !rst_n || job_clear;
  wire check = armed_reg && !clear;

  always @(posedge clk) begin
    armed_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!armed_reg) assume (!rst_n);
  end

  reg two_ref_reg;

  always @(posedge clk) begin
    two_ref_reg <= prm_two_ref;
  end

  m_params_held: assume property (@(posedge clk) !armed_reg || clear || prm_two_ref == two_ref_reg);

  // ---------------------------------------------------------------------------
  // Wait of a complete block
  // ---------------------------------------------------------------------------
  // Cycles in a row in which every record of the next block is held and the
  // block register offers none. The sequencer's ready does not enter, because
  // an empty block register loads whatever the sequencer does.
  wire [NW-1:0] block_records = prm_two_ref ? 8'd2 : 8'd1;
  wire [NW-1:0] occ_n = occ;
  wire          waiting = !blk_valid && occ_n >= block_records;

  reg  [NW-1:0] wait_reg;

  always @(posedge clk) begin
    if (clear || !waiting) wait_reg <= {NW{1'b0}};
    else wait_reg <= wait_reg + 8'd1;
  end

  a_latency: assert property (@(posedge clk) !check || !waiting || wait_reg < LATENCY);

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  wire [NW-1:0] blk_count = u_input.blk_valid_reg ? block_records : {7'd0, blk_half};
  wire [NW-1:0] parts = blk_count + pf_count + rd_pend + ram_count + wq_count;

  a_counts: assert property (@(posedge clk)
      !check || (occ_n == parts && ram_count <= DEPTH && pf_count <= 2'd2
          && 8'(pf_count) + 8'(rd_pend) <= 8'd2 && wq_count <= 2'd2
          && wr_ptr == rd_ptr + ram_count[AW-1:0]
          && (prm_two_ref || !blk_half) && !(u_input.blk_valid_reg && blk_half)
          && wait_reg <= LATENCY && occ <= DEPTH
          && (!u_input.tready_reg || (occ < DEPTH && wq_count < 2'd2))));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_longest: cover property (@(posedge clk) check && waiting && wait_reg == LATENCY - 8'd1);

  c_burst_read: cover property (@(posedge clk) check && u_input.ram_re && wq_count == 2'd2);

endmodule
