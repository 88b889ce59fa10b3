// =============================================================================
// frac_input_fifo.sv : formal wrapper for the record input FIFO
// =============================================================================
`include "kme_frac_defs.vh"

module fv_frac_input_fifo (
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

    input wire blk_ready,

    // Record number whose contents are followed
    input wire [7:0] track
);

  localparam MXW = `KME_MV_X_W;
  localparam MYW = `KME_MV_Y_W;
  localparam FW = `KME_FLAG_W;
  localparam NW = 8;
  localparam DEPTH = `KME_FRAC_IN_DEPTH;
  localparam AW = `KME_FRAC_IN_ADDR_W;
  localparam POS_W = 9;
  localparam ENTRY_W = 2 * POS_W + 2 * MXW + 2 * MYW + FW;
  localparam [NW-1:0] FULL = DEPTH;

  // ---------------------------------------------------------------------------
  // Record input under proof, its RAM macro cut to a free read port
  // ---------------------------------------------------------------------------
  wire                        s_axis_tready;
  wire                        blk_valid;
  wire [                11:0] blk_x;
  wire [                11:0] blk_y;
  wire [           2*MXW-1:0] blk_mv_x;
  wire [           2*MYW-1:0] blk_mv_y;
  wire [           2*MXW-1:0] blk_pmv_x;
  wire [           2*MYW-1:0] blk_pmv_y;
  wire [            2*FW-1:0] blk_flags;
  wire                        in_done;
  wire                        in_err_valid;
  wire [`KME_FRAC_CODE_W-1:0] in_err_code;
  wire [                31:0] in_err_index;
  wire                        in_flush;
  wire [                31:0] dropped;

  kme_frac_input u_input (.*);

  wire              push = u_input.push;
  wire              ram_ce = u_input.ram_we | u_input.ram_re;
  wire              ram_we = u_input.ram_we;
  wire              ram_re = u_input.ram_re;
  wire [    AW-1:0] ram_addr = u_input.ram_we ? u_input.wr_ptr_reg : u_input.rd_ptr_reg;
  wire [ENTRY_W-1:0] ram_wdata = u_input.wq_head_entry;
  wire [ENTRY_W-1:0] ram_rdata = u_input.ram_word[ENTRY_W-1:0];

  wire [       1:0] wq_count = u_input.wq_count_reg;
  wire              wq_head = u_input.wq_head_reg;
  wire [    AW:0]   ram_count = u_input.ram_count_reg;
  wire [    AW-1:0] wr_ptr = u_input.wr_ptr_reg;
  wire [    AW-1:0] rd_ptr = u_input.rd_ptr_reg;
  wire              rd_pend = u_input.rd_pend_reg;
  wire [       1:0] pf_count = u_input.pf_count_reg;
  wire              pf_head = u_input.pf_head_reg;
  wire              blk_half = u_input.blk_half_reg;
  wire [    AW:0]   occ = u_input.occ_reg;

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

  reg [NW-1:0] track_reg;
  reg          two_ref_reg;
  reg [   1:0] block_reg;

  always @(posedge clk) begin
    track_reg   <= track;
    two_ref_reg <= prm_two_ref;
    block_reg   <= prm_block;
  end

  m_track_held: assume property (@(posedge clk) !armed_reg || track == track_reg);

  // TWO_REF and BLOCK hold for the job, as the other parameters do
  m_params_held: assume property (@(posedge clk)
      !armed_reg || clear || (prm_two_ref == two_ref_reg && prm_block == block_reg));

  reg  [NW-1:0] pushed_reg;
  reg  [NW-1:0] out_reg;

  wire          track_push = push && pushed_reg == track;

  // ---------------------------------------------------------------------------
  // Counts and the followed record
  // ---------------------------------------------------------------------------
  wire          blk_take = blk_valid && blk_ready;
  wire [NW-1:0] block_records = prm_two_ref ? 8'd2 : 8'd1;

  always @(posedge clk) begin
    if (clear) begin
      pushed_reg <= {NW{1'b0}};
      out_reg    <= {NW{1'b0}};
    end else begin
      pushed_reg <= pushed_reg + {{(NW - 1) {1'b0}}, push};
      out_reg    <= out_reg + (blk_take ? block_records : {NW{1'b0}});
    end
  end

  reg [      11:0] track_x_reg;
  reg [      11:0] track_y_reg;
  reg [   MXW-1:0] track_mv_x_reg;
  reg [   MYW-1:0] track_mv_y_reg;
  reg [   MXW-1:0] track_pmv_x_reg;
  reg [   MYW-1:0] track_pmv_y_reg;
  reg [    FW-1:0] track_flags_reg;

  always @(posedge clk) begin
    if (track_push) begin
      track_x_reg     <= s_axis_tdata[43:32];
      track_y_reg     <= s_axis_tdata[55:44];
      track_mv_x_reg  <= s_axis_tdata[63:56];
      track_mv_y_reg  <= s_axis_tdata[70:64];
      track_pmv_x_reg <= s_axis_tdata[127:120];
      track_pmv_y_reg <= s_axis_tdata[14:8];
      track_flags_reg <= s_axis_tdata[7:5];
    end
  end

  wire [NW-1:0] held = pushed_reg - out_reg;
  wire [NW-1:0] track_offset = track - out_reg;
  wire          track_held = track_offset < held;

  // ---------------------------------------------------------------------------
  // Records reach blk_* in order, none lost or duplicated
  // ---------------------------------------------------------------------------
  wire track_low = blk_take && track_held && track_offset == 8'd0;
  wire track_high = blk_take && track_held && track_offset == 8'd1 && prm_two_ref;

  a_track_low: assert property (@(posedge clk)
      !check || !track_low
      || (blk_x == track_x_reg && blk_y == track_y_reg && blk_mv_x[MXW-1:0] == track_mv_x_reg
          && blk_mv_y[MYW-1:0] == track_mv_y_reg && blk_pmv_x[MXW-1:0] == track_pmv_x_reg
          && blk_pmv_y[MYW-1:0] == track_pmv_y_reg && blk_flags[FW-1:0] == track_flags_reg));

  // The block position comes from the reference 0 record. The POS check makes
  // the reference 1 record's position equal to it.
  a_track_high: assert property (@(posedge clk)
      !check || !track_high
      || (blk_mv_x[2*MXW-1:MXW] == track_mv_x_reg
          && blk_mv_y[2*MYW-1:MYW] == track_mv_y_reg && blk_pmv_x[2*MXW-1:MXW] == track_pmv_x_reg
          && blk_pmv_y[2*MYW-1:MYW] == track_pmv_y_reg && blk_flags[2*FW-1:FW] == track_flags_reg));

  a_upper_zero: assert property (@(posedge clk)
      !check || !blk_valid || prm_two_ref
      || (blk_mv_x[2*MXW-1:MXW] == 0 && blk_mv_y[2*MYW-1:MYW] == 0 && blk_pmv_x[2*MXW-1:MXW] == 0
          && blk_pmv_y[2*MYW-1:MYW] == 0 && blk_flags[2*FW-1:FW] == 0));

  // With two references a block pairs record 2k (reference 0) with 2k + 1
  a_track_ref: assert property (@(posedge clk)
      !check || !prm_two_ref || (out_reg[0] == 1'b0 && u_input.exp_ref_reg == pushed_reg[0]));

  // A block leaves only with every one of its records held
  a_block_held: assert property (@(posedge clk) !check || !blk_take || held >= block_records);

  // ---------------------------------------------------------------------------
  // FIFO never overflows
  // ---------------------------------------------------------------------------
  a_held_depth: assert property (@(posedge clk) !check || held <= FULL);

  a_push_room: assert property (@(posedge clk) !check || !push || held < FULL || blk_take);

  a_ram_room: assert property (@(posedge clk) !check || !ram_we || ram_count < DEPTH);

  // ---------------------------------------------------------------------------
  // s_axis_tready only in a running job that is still open
  // ---------------------------------------------------------------------------
  reg running_reg;

  wire input_close = s_axis_tvalid && s_axis_tready && s_axis_tdata[31:16] == prm_in_tag
      && (s_axis_tdata[1:0] == 2'd2 || u_input.fail);

  always @(posedge clk) begin
    if (!rst_n) running_reg <= 1'b0;
    else if (job_clear) running_reg <= !job_stop;
    else if (job_stop || input_close) running_reg <= 1'b0;
  end

  // Frame start comes only after the previous job has stopped or taken its trailer
  m_clear_idle: assume property (@(posedge clk) !job_clear || !running_reg);

  a_tready_job: assert property (@(posedge clk)
      !armed_reg || !s_axis_tready || (rst_n && !job_clear && !job_stop && running_reg));

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  wire [NW-1:0] blk_count = u_input.blk_valid_reg ? block_records : {7'd0, blk_half};
  wire [NW-1:0] pf_n = pf_count;
  wire [NW-1:0] rd_n = rd_pend;
  wire [NW-1:0] ram_n = ram_count;
  wire [NW-1:0] wq_n = wq_count;
  wire [NW-1:0] occ_n = occ;

  a_counts: assert property (@(posedge clk)
      !check || (held == occ_n && held == blk_count + pf_n + rd_n + ram_n + wq_n
          && ram_count <= DEPTH && pf_count <= 2'd2 && pf_n + rd_n <= 8'd2 && wq_count <= 2'd2
          && wr_ptr == rd_ptr + ram_count[AW-1:0]
          && (prm_two_ref || !blk_half) && !(u_input.blk_valid_reg && blk_half)));

  wire [ENTRY_W-1:0] track_entry;

  assign track_entry[0+:POS_W] = track_x_reg[11:3];
  assign track_entry[POS_W+:POS_W] = track_y_reg[11:3];
  assign track_entry[2*POS_W+:MXW] = track_mv_x_reg;
  assign track_entry[2*POS_W+MXW+:MYW] = track_mv_y_reg;
  assign track_entry[2*POS_W+MXW+MYW+:MXW] = track_pmv_x_reg;
  assign track_entry[2*POS_W+2*MXW+MYW+:MYW] = track_pmv_y_reg;
  assign track_entry[2*POS_W+2*MXW+2*MYW+:FW] = track_flags_reg;

  // Where the followed record waits, oldest stage first
  wire [NW-1:0] pf_offset = track_offset - blk_count;
  wire [NW-1:0] rd_offset = pf_offset - pf_n;
  wire [NW-1:0] ram_offset = rd_offset - rd_n;
  wire [NW-1:0] wq_offset = ram_offset - ram_n;
  wire          in_blk = track_held && track_offset < blk_count;
  wire          in_pf = track_held && !in_blk && pf_offset < pf_n;
  wire          in_rd = track_held && !in_blk && !in_pf && rd_offset < rd_n;
  wire          in_ram = track_held && !in_blk && !in_pf && !in_rd && ram_offset < ram_n;
  wire          in_wq = track_held && !in_blk && !in_pf && !in_rd && !in_ram;
  wire          pf_slot = pf_head ^ pf_offset[0];
  wire [ENTRY_W-1:0] pf_entry = pf_slot ? u_input.pf_entry1_reg : u_input.pf_entry0_reg;
  wire [    AW-1:0] ram_slot = rd_ptr + ram_offset[AW-1:0];
  wire              wq_slot = wq_head ^ wq_offset[0];
  wire [ENTRY_W-1:0] wq_entry = wq_slot ? u_input.wq_entry1_reg : u_input.wq_entry0_reg;
  wire              track_write = in_wq && wq_offset == 8'd0 && ram_we;

  wire block_low_match = {u_input.blk_x_reg, u_input.blk_y_reg} == {track_x_reg[11:3], track_y_reg[11:3]}
      && u_input.blk_mv_x_reg[MXW-1:0] == track_mv_x_reg && u_input.blk_mv_y_reg[MYW-1:0] == track_mv_y_reg
      && u_input.blk_pmv_x_reg[MXW-1:0] == track_pmv_x_reg && u_input.blk_pmv_y_reg[MYW-1:0] == track_pmv_y_reg
      && u_input.blk_flags_reg[FW-1:0] == track_flags_reg
      && track_x_reg[2:0] == 3'd0 && track_y_reg[2:0] == 3'd0;
  wire block_high_match = u_input.blk_mv_x_reg[2*MXW-1:MXW] == track_mv_x_reg
      && u_input.blk_mv_y_reg[2*MYW-1:MYW] == track_mv_y_reg
      && u_input.blk_pmv_x_reg[2*MXW-1:MXW] == track_pmv_x_reg
      && u_input.blk_pmv_y_reg[2*MYW-1:MYW] == track_pmv_y_reg
      && u_input.blk_flags_reg[2*FW-1:FW] == track_flags_reg;

  // ---------------------------------------------------------------------------
  // Shadow of the RAM word that holds the followed record
  // ---------------------------------------------------------------------------
  reg               shadow_valid_reg;
  reg  [    AW-1:0] shadow_addr_reg;
  reg  [ENTRY_W-1:0] shadow_data_reg;
  reg               read_hit_reg;

  always @(posedge clk) begin
    if (!clear && track_write) begin
      shadow_valid_reg <= 1'b1;
      shadow_addr_reg  <= ram_addr;
      shadow_data_reg  <= ram_wdata;
    end else if (ram_ce && ram_we && ram_addr == shadow_addr_reg) begin
      shadow_valid_reg <= 1'b0;
    end
    read_hit_reg <= ram_ce && !ram_we && shadow_valid_reg && ram_addr == shadow_addr_reg;
  end

  // The word read back is the word written, one cycle after the read
  m_ram_read: assume property (@(posedge clk) !read_hit_reg || ram_rdata == shadow_data_reg);

  a_track_block: assert property (@(posedge clk)
      !check || !in_blk || (track_offset == 8'd0 ? block_low_match : block_high_match));

  a_track_prefetch: assert property (@(posedge clk) !check || !in_pf || pf_entry == track_entry);

  a_track_read: assert property (@(posedge clk)
      !check || !in_rd || (read_hit_reg && shadow_data_reg == track_entry));

  a_track_ram: assert property (@(posedge clk)
      !check || !in_ram || (shadow_valid_reg && shadow_addr_reg == ram_slot && shadow_data_reg == track_entry));

  a_track_write: assert property (@(posedge clk)
      !check || !in_wq || (wq_offset < wq_n && wq_entry == track_entry));

  a_open_running: assert property (@(posedge clk)
      !armed_reg || ((!u_input.open_reg || running_reg) && (!u_input.tready_reg || u_input.open_reg)));

  // Expected positions stay on the 8-sample grid that the entries keep
  a_walk_grid: assert property (@(posedge clk)
      !armed_reg || (u_input.exp_x_reg[2:0] == 3'd0 && u_input.exp_y_reg[2:0] == 3'd0));

  a_track_grid: assert property (@(posedge clk)
      !check || !track_held || (track_x_reg[2:0] == 3'd0 && track_y_reg[2:0] == 3'd0));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_ram_path: cover property (@(posedge clk) check && track_high && track == 8'd5 && rd_pend);

  c_ram_read: cover property (@(posedge clk) check && in_rd && ram_count == 8'd2);

  c_tready: cover property (@(posedge clk) check && s_axis_tready && held == 8'd4);

endmodule
