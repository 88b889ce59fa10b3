// =============================================================================
// kme_frac_interp_sva.sv : interpolation latency, select and range checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_interp_sva (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            prm_ten_bit,
    input wire                            in_valid,
    input wire [     `KME_FRAC_SEL_W-1:0] in_sel_x,
    input wire [     `KME_FRAC_SEL_W-1:0] in_sel_y,
    input wire [                     1:0] in_frac_x,
    input wire [                     1:0] in_frac_y,
    input wire                            out_valid,
    input wire [  `KME_FRAC_INT_BITS-1:0] out_int,
    input wire [  `KME_FRAC_PIX_BITS-1:0] out_uni,
    input wire [`KME_FRAC_INTERP_LAT-1:0] valid_pipe_reg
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

  localparam LAT = `KME_FRAC_INTERP_LAT;
  localparam INT_W = `KME_FRAC_INT_W;
  localparam SAMPLE_W = `KME_SAMPLE_W;

  // Range of P for the tile's depth
  function automatic bit int_in_range(input logic [`KME_FRAC_INT_BITS-1:0] tile,
                                      input logic ten_bit);
    int low;
    int high;
    low  = ten_bit ? -16880 : -16830;
    high = ten_bit ? 33247 : 33150;
    for (int n = 0; n < `KME_FRAC_TILE_N; n++) begin
      int value;
      value = int'($signed(tile[INT_W*n+:INT_W]));
      if (value < low || value > high) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit uni_in_range(input logic [`KME_FRAC_PIX_BITS-1:0] tile,
                                      input logic ten_bit);
    for (int n = 0; n < `KME_FRAC_TILE_N; n++) begin
      if (!ten_bit && tile[SAMPLE_W*n+:SAMPLE_W] > 10'd255) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Depth of the tile now at the output
  logic [LAT-1:0] depth_pipe;
  always @(posedge clk) depth_pipe <= {depth_pipe[LAT-2:0], prm_ten_bit};

  // ---------------------------------------------------------------------------
  // Phase and select
  // ---------------------------------------------------------------------------
  a_sel_x_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_frac_x == 2'd0) ? (in_sel_x <= 4'd8) : (in_sel_x inside {4'd3, 4'd4}))
  else $error("column select %0d out of range for phase %0d", in_sel_x, in_frac_x);

  a_sel_y_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_frac_y == 2'd0) ? (in_sel_y <= 4'd8) : (in_sel_y inside {4'd3, 4'd4}))
  else $error("row select %0d out of range for phase %0d", in_sel_y, in_frac_y);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_sel_x, in_sel_y, in_frac_x, in_frac_y, prm_ten_bit}
  ))
  else $error("unknown phase, select or depth on a valid tile");

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  a_in_to_out :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid |-> ##LAT out_valid)
  else $error("out_valid missing %0d cycles after in_valid", LAT);

  a_out_from_in :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) out_valid |-> $past(
      in_valid, LAT
  ))
  else $error("out_valid without in_valid %0d cycles before", LAT);

  // ---------------------------------------------------------------------------
  // Output ranges
  // ---------------------------------------------------------------------------
  a_int_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> int_in_range(
      out_int, depth_pipe[LAT-1]
  ))
  else $error("intermediate sample outside the range of its depth");

  a_uni_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> uni_in_range(
      out_uni, depth_pipe[LAT-1]
  ))
  else $error("uni sample above 2^BD - 1");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_int, out_uni}
  ))
  else $error("unknown bits in a valid prediction");

  // ---------------------------------------------------------------------------
  // Reset state
  // ---------------------------------------------------------------------------
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  a_pipe_empty_after_reset :
  assert property (@(posedge clk) armed && $past(!rst_n) |-> valid_pipe_reg == '0)
  else $error("valid bits left in the pipeline by reset");

endmodule

bind kme_frac_interp kme_frac_interp_sva u_sva (.*);
