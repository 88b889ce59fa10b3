// =============================================================================
// tb_sad.sv : SAD array unit testbench against a direct SAD
// =============================================================================
`include "kme_defs.vh"

module tb_sad;

  localparam TILE_N = `KME_TILE_N;
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam LAT = `KME_SAD_LAT;
  localparam MAX_VCOST = 2 * 65535;
  localparam WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                       in_valid;
  reg                       in_first;
  reg                       in_last;
  reg  [`KME_TILE_BITS-1:0] in_cur;
  reg  [`KME_TILE_BITS-1:0] in_ref;
  reg  [   `KME_TILE_N-1:0] in_mask;
  reg                       in_quad_en;
  reg  [               1:0] in_quad;
  reg  [  `KME_VCOST_W-1:0] in_vcost;
  reg  [    `KME_TAG_W-1:0] in_tag;
  wire                      out_valid;
  wire [    `KME_TAG_W-1:0] out_tag;
  wire [    `KME_SAD_W-1:0] out_sad;
  wire [   `KME_COST_W-1:0] out_cost;

  kme_sad_array u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_cur    (in_cur),
      .in_ref    (in_ref),
      .in_mask   (in_mask),
      .in_quad_en(in_quad_en),
      .in_quad   (in_quad),
      .in_vcost  (in_vcost),
      .in_tag    (in_tag),
      .out_valid (out_valid),
      .out_tag   (out_tag),
      .out_sad   (out_sad),
      .out_cost  (out_cost)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned tiles_sent = 0;
  int unsigned quad_checked = 0;
  int unsigned big_checked = 0;

  int unsigned exp_due[$];
  int unsigned exp_tag[$];
  longint unsigned exp_sad[$];
  longint unsigned exp_cost[$];

  // open candidate
  longint unsigned acc;
  int unsigned tiles_left;
  bit quad_mode;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Outputs are sampled at the falling edge, after every update of the
  // rising edge has settled.
  task automatic check_outputs();
    bit due;
    due = exp_due.size() != 0 && exp_due[0] == cycle;
    if (out_valid !== due) begin
      fail($sformatf("out_valid %b, expected %b", out_valid, due));
      if (exp_due.size() != 0 && exp_due[0] <= cycle) begin
        void'(exp_due.pop_front());
        void'(exp_tag.pop_front());
        void'(exp_sad.pop_front());
        void'(exp_cost.pop_front());
      end
    end else if (due) begin
      if (out_tag !== exp_tag[0][7:0])
        fail($sformatf("tag %0d, expected %0d", out_tag, exp_tag[0]));
      if (out_sad !== exp_sad[0][21:0])
        fail($sformatf("sad %0d, expected %0d", out_sad, exp_sad[0]));
      if (out_cost !== exp_cost[0][22:0])
        fail($sformatf("cost %0d, expected %0d", out_cost, exp_cost[0]));
      if (exp_sad[0] >= 64'd1048576) big_checked++;
      checked++;
      void'(exp_due.pop_front());
      void'(exp_tag.pop_front());
      void'(exp_sad.pop_front());
      void'(exp_cost.pop_front());
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned sample (input int mode);
    case (mode)
      0: return $urandom_range(0, 1023);
      1: return ($urandom_range(0, 1) != 0) ? 1023 : 0;
      2: return $urandom_range(0, 255);
      default: return $urandom_range(1000, 1023);
    endcase
  endfunction

  // Random contents on an idle cycle, which the design must ignore
  task automatic drive_idle();
    in_valid   = 1'b0;
    in_first   = 1'($urandom_range(0, 1));
    in_last    = 1'($urandom_range(0, 1));
    in_quad_en = 1'($urandom_range(0, 1));
    in_quad    = 2'($urandom_range(0, 3));
    in_vcost   = 17'($urandom);
    in_tag     = 8'($urandom);
    for (int w = 0; w < `KME_TILE_BITS / 32; w++) begin
      in_cur[32*w+:32] = $urandom;
      in_ref[32*w+:32] = $urandom;
    end
    for (int w = 0; w < TILE_N / 32; w++) in_mask[32*w+:32] = $urandom;
  endtask

  // Fills in_cur, in_ref and in_mask and returns the tile sum and the
  // sum of quadrant quad, computed sample by sample.
  task automatic make_tile(input int mode, input int mask_mode, input int quad,
                           output longint unsigned tile_sum, output longint unsigned quad_sum);
    int unsigned a, b, d, width, height;
    width = $urandom_range(1, 16);
    height = $urandom_range(1, 16);
    tile_sum = 0;
    quad_sum = 0;
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j < 16; j++) begin
        bit m;
        a = sample (mode);
        if (mode == 3) b = $urandom_range(0, 23);
        else if ($urandom_range(0, 3) == 0) b = (a + $urandom_range(0, 8)) & 1023;
        else b = sample (mode);
        if ($urandom_range(0, 1) != 0) begin
          d = a;
          a = b;
          b = d;
        end
        case (mask_mode)
          0: m = 1'b1;
          1: m = 1'($urandom_range(0, 1));
          2: m = (i < height) && (j < width);
          default: m = 1'b0;
        endcase
        in_cur[SAMPLE_W*(16*i+j)+:SAMPLE_W] = a[9:0];
        in_ref[SAMPLE_W*(16*i+j)+:SAMPLE_W] = b[9:0];
        in_mask[16*i+j] = m;
        d = (a > b) ? a - b : b - a;
        if (m) begin
          tile_sum += 64'(d);
          if ((i / 8) * 2 + (j / 8) == quad) quad_sum += 64'(d);
        end
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED");
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
    check_outputs();
  endtask

  // Drives one candidate; bubble_max idle cycles at most between its tiles.
  task automatic send_candidate(input int ntiles, input bit quad_en, input int bubble_max,
                                input int mode, input int mask_mode, input int vcost);
    longint unsigned tile_sum, quad_sum, total;
    int quad, tag;
    quad  = $urandom_range(0, 3);
    tag   = $urandom_range(0, 255);
    total = 0;
    for (int t = 0; t < ntiles; t++) begin
      if (t != 0) begin
        int bubbles;
        bubbles = (bubble_max == 0) ? 0 : $urandom_range(0, bubble_max);
        repeat (bubbles) begin
          drive_idle();
          step();
        end
      end
      make_tile(mode, mask_mode, quad, tile_sum, quad_sum);
      in_valid   = 1'b1;
      in_first   = (t == 0);
      in_last    = (t == ntiles - 1);
      in_quad_en = quad_en;
      in_quad    = quad_en ? quad[1:0] : 2'($urandom_range(0, 3));
      in_vcost   = 17'((t == ntiles - 1) ? vcost : $urandom);
      in_tag     = 8'((t == ntiles - 1) ? tag : $urandom);
      total += quad_en ? quad_sum : tile_sum;
      tiles_sent++;
      if (quad_en) quad_checked++;
      if (t == ntiles - 1) begin
        exp_due.push_back(cycle + LAT);
        exp_tag.push_back(tag);
        exp_sad.push_back(total);
        exp_cost.push_back(total + 64'(vcost));
      end
      step();
    end
  endtask

  task automatic send_idle(input int n);
    repeat (n) begin
      drive_idle();
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed full-scale case
  // ---------------------------------------------------------------------------
  task automatic send_full_scale(input bit swap, input int vcost);
    for (int t = 0; t < 16; t++) begin
      in_cur     = swap ? {`KME_TILE_BITS{1'b0}} : {`KME_TILE_BITS{1'b1}};
      in_ref     = swap ? {`KME_TILE_BITS{1'b1}} : {`KME_TILE_BITS{1'b0}};
      in_mask    = {TILE_N{1'b1}};
      in_valid   = 1'b1;
      in_first   = (t == 0);
      in_last    = (t == 15);
      in_quad_en = 1'b0;
      in_quad    = 2'd0;
      in_vcost   = 17'(vcost);
      in_tag     = 8'hA5;
      tiles_sent++;
      if (t == 15) begin
        exp_due.push_back(cycle + LAT);
        exp_tag.push_back(32'hA5);
        exp_sad.push_back(64'd4190208);
        exp_cost.push_back(64'd4190208 + 64'(vcost));
      end
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int count[4];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    drive_idle();
    repeat (4) step();
    if (out_valid !== 1'b0) fail("out_valid during reset");
    rst_n = 1'b1;
    send_idle(3);

    // full scale over 16 tiles, both signs, smallest and largest vcost
    send_full_scale(1'b0, 0);
    send_full_scale(1'b1, MAX_VCOST);
    send_idle(8);

    // single tiles back to back
    for (int n = 0; n < 300; n++)
    send_candidate(1, 1'b0, 0, n % 4, n % 4, $urandom_range(0, MAX_VCOST));
    send_idle(2);

    // quadrant mode back to back
    for (int n = 0; n < 300; n++)
    send_candidate(1, 1'b1, 0, n % 4, (n / 4) % 4, $urandom_range(0, MAX_VCOST));

    // 4-tile candidates, with and without bubbles
    for (int n = 0; n < 150; n++)
    send_candidate(4, 1'b0, (n % 2 != 0) ? 3 : 0, $urandom_range(0, 3), $urandom_range(0, 2),
                   $urandom_range(0, MAX_VCOST));

    // 16-tile candidates, with and without bubbles
    for (int n = 0; n < 60; n++)
    send_candidate(16, 1'b0, (n % 2 != 0) ? 2 : 0, $urandom_range(0, 3), $urandom_range(0, 2),
                   $urandom_range(0, MAX_VCOST));

    // random mix with random gaps between candidates
    for (int n = 0; n < 600; n++) begin
      int kind;
      kind = $urandom_range(0, 3);
      count[kind]++;
      case (kind)
        0:
        send_candidate(1, 1'b0, 0, $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(
                       0, MAX_VCOST));
        1:
        send_candidate(1, 1'b1, 0, $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(
                       0, MAX_VCOST));
        2:
        send_candidate(4, 1'b0, 2, $urandom_range(0, 3), $urandom_range(0, 2), $urandom_range(
                       0, MAX_VCOST));
        default:
        send_candidate(16, 1'b0, 1, $urandom_range(0, 3), $urandom_range(0, 2), $urandom_range(
                       0, MAX_VCOST));
      endcase
      if ($urandom_range(0, 2) == 0) send_idle($urandom_range(1, 4));
    end

    // full scale again after the random traffic
    send_full_scale(1'b0, MAX_VCOST);
    send_idle(LAT + 4);

    if (exp_due.size() != 0) fail($sformatf("%0d results never came out", exp_due.size()));
    $display("tb_sad: %0d tiles, %0d results checked (%0d quadrant tiles, %0d results above 2^20)",
             tiles_sent, checked, quad_checked, big_checked);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors, %0d results checked", errors, checked);
    end
    $finish;
  end

endmodule
