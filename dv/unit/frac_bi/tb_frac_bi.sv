// =============================================================================
// tb_frac_bi.sv : bi-prediction unit testbench against the C model
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_bi;

  import "DPI-C" function void fm_bi_set(
    input int index,
    input int int0,
    input int int1,
    input int cur
  );
  import "DPI-C" function int fm_bi_tile(
    input int ten_bit,
    input int row_mask
  );
  import "DPI-C" function int fm_bi_sample(input int index);

  // ---------------------------------------------------------------------------
  // Latencies and limits
  // ---------------------------------------------------------------------------
  // Registers from the input port: the bi sample register, the SATD unit and
  // the result register.
  localparam SATD_LAT = `KME_FRAC_SATD_LAT;
  localparam OUT_LAT = SATD_LAT + 2;
  localparam PIX_BITS = `KME_FRAC_PIX_BITS;
  localparam INT_BITS = `KME_FRAC_INT_BITS;
  localparam WATCHDOG = 2000000;
  localparam MAX_VCOST = 262140;
  localparam MAX_SATD = 8380416;
  localparam MAX_COST = 8642556;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                           job_clear;
  reg                           prm_ten_bit;
  reg                           in_valid;
  reg                           in_first;
  reg                           in_last;
  reg  [          INT_BITS-1:0] in_int0;
  reg  [          INT_BITS-1:0] in_int1;
  reg  [          PIX_BITS-1:0] in_cur;
  reg  [                   7:0] in_row_mask;
  reg  [`KME_FRAC_BVCOST_W-1:0] in_vcost;
  wire                          out_valid;
  wire [  `KME_FRAC_SATD_W-1:0] out_satd;
  wire [  `KME_FRAC_COST_W-1:0] out_cost;

  kme_frac_bi u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_clear  (job_clear),
      .prm_ten_bit(prm_ten_bit),
      .in_valid   (in_valid),
      .in_first   (in_first),
      .in_last    (in_last),
      .in_int0    (in_int0),
      .in_int1    (in_int1),
      .in_cur     (in_cur),
      .in_row_mask(in_row_mask),
      .in_vcost   (in_vcost),
      .out_valid  (out_valid),
      .out_satd   (out_satd),
      .out_cost   (out_cost)
  );

  // ---------------------------------------------------------------------------
  // Expected outputs
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned cycle;
    int          satd;
    int          cost;
  } result_t;

  typedef struct {
    int unsigned         cycle;
    logic [PIX_BITS-1:0] samples;
  } tile_t;

  result_t     result_queue      [$];
  tile_t       tile_queue        [$];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned tiles_sent = 0;
  int unsigned tiles_checked = 0;
  int unsigned clipped_high = 0;
  int unsigned clipped_low = 0;
  int unsigned max_seen = 0;
  int unsigned size_seen         [int];

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Outputs are sampled at the falling edge, after every update of the
  // rising edge has settled. The bi samples are read inside the unit, at its
  // register in front of the SATD.
  task automatic check_outputs();
    bit due;
    due = result_queue.size() != 0 && result_queue[0].cycle == cycle;
    if (out_valid !== due) begin
      fail($sformatf("out_valid %b, expected %b", out_valid, due));
    end else if (due) begin
      if (out_satd !== 23'(result_queue[0].satd))
        fail($sformatf("out_satd %0d, expected %0d", out_satd, result_queue[0].satd));
      if (out_cost !== 24'(result_queue[0].cost))
        fail($sformatf("out_cost %0d, expected %0d", out_cost, result_queue[0].cost));
      if (result_queue[0].cost == MAX_COST && result_queue[0].satd == MAX_SATD) max_seen++;
      checked++;
    end
    while (result_queue.size() != 0 && result_queue[0].cycle <= cycle)
      void'(result_queue.pop_front());

    if (tile_queue.size() != 0 && tile_queue[0].cycle == cycle) begin
      if (u_dut.bi_reg !== tile_queue[0].samples) fail("bi samples differ from the model");
      tiles_checked++;
      void'(tile_queue.pop_front());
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

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  string scenario;
  bit    ten_bit;
  int    gap_max;

  function automatic int top_sample();
    return ten_bit ? 1023 : 255;
  endfunction

  function automatic int int_low();
    return ten_bit ? -16880 : -16830;
  endfunction

  function automatic int int_high();
    return ten_bit ? 33247 : 33150;
  endfunction

  function automatic int shift3();
    return ten_bit ? 4 : 6;
  endfunction

  function automatic int hadamard_bright(input int k);
    return ($countones((k / 8) & (k % 8)) % 2 == 0) ? 1 : 0;
  endfunction

  task automatic set_job(input bit ten);
    ten_bit = ten;
    prm_ten_bit = ten;
    job_clear = 1'b1;
    step();
    job_clear = 1'b0;
  endtask

  task automatic drive_idle();
    in_valid    = 1'b0;
    in_first    = 1'($urandom_range(0, 1));
    in_last     = 1'($urandom_range(0, 1));
    in_row_mask = 8'($urandom);
    in_vcost    = 18'($urandom);
    for (int w = 0; w < INT_BITS / 32; w++) begin
      in_int0[32*w+:32] = $urandom;
      in_int1[32*w+:32] = $urandom;
    end
    for (int w = 0; w < PIX_BITS / 32; w++) in_cur[32*w+:32] = $urandom;
  endtask

  task automatic idle(input int n);
    repeat (n) begin
      drive_idle();
      step();
    end
  endtask

  // mode 0 uniform over the intermediate range, 1 near the current samples,
  // 2 around the clipping points, 3 a bright line, 4 a dark line, 5 the
  // maximum SATD pattern
  task automatic make_sample(input int mode, input int k, input int row, output int int0,
                             output int int1, output int cur);
    int centre, spread;
    cur = $urandom_range(0, top_sample());
    case (mode)
      1: begin
        spread = 1 << shift3();
        int0   = (cur << shift3()) + $urandom_range(0, 40 * spread) - 20 * spread;
        int1   = (cur << shift3()) + $urandom_range(0, 40 * spread) - 20 * spread;
      end
      2: begin
        centre = ($urandom_range(0, 1) == 0) ? 0 : (top_sample() << shift3());
        int0   = centre + $urandom_range(0, 200) - 100;
        int1   = centre + $urandom_range(0, 200) - 100;
      end
      3, 4: begin
        int0 = $urandom_range(0, int_high() - int_low()) + int_low();
        int1 = $urandom_range(0, int_high() - int_low()) + int_low();
        if (k / 8 == row) begin
          int0 = (mode == 3) ? 20400 : int_low();
          int1 = (mode == 3) ? 20400 : int_low();
        end
      end
      5: begin
        cur  = hadamard_bright(k) ? 1023 : 0;
        int0 = (1023 - cur) << 4;
        int1 = int0;
      end
      default: begin
        if ($urandom_range(0, 7) == 0) begin
          int0 = ($urandom_range(0, 1) == 0) ? int_low() : int_high();
          int1 = ($urandom_range(0, 1) == 0) ? int_low() : int_high();
        end else begin
          int0 = $urandom_range(0, int_high() - int_low()) + int_low();
          int1 = $urandom_range(0, int_high() - int_low()) + int_low();
        end
      end
    endcase
    if (int0 < int_low()) int0 = int_low();
    if (int0 > int_high()) int0 = int_high();
    if (int1 < int_low()) int1 = int_low();
    if (int1 > int_high()) int1 = int_high();
  endtask

  task automatic send_block(input int tiles, input int mode, input int vcost);
    longint satd;
    satd = 0;
    size_seen[tiles]++;
    for (int t = 0; t < tiles; t++) begin
      int mask, row, tile_satd;
      tile_t e;
      if (t != 0 && gap_max != 0 && $urandom_range(0, 3) == 0) idle($urandom_range(1, gap_max));
      mask = (mode != 5 && $urandom_range(0, 5) == 0) ? (1 << $urandom_range(1, 7)) - 1 : 8'hFF;
      row  = $urandom_range(0, 7);
      for (int k = 0; k < 64; k++) begin
        int int0, int1, cur;
        make_sample(mode, k, row, int0, int1, cur);
        in_int0[17*k+:17] = 17'(int0);
        in_int1[17*k+:17] = 17'(int1);
        in_cur[10*k+:10]  = 10'(cur);
        fm_bi_set(k, int0, int1, cur);
      end
      tile_satd = fm_bi_tile(ten_bit, mask);
      satd += tile_satd;
      for (int k = 0; k < 64; k++) begin
        e.samples[10*k+:10] = 10'(fm_bi_sample(k));
        if (fm_bi_sample(k) == top_sample() && ((mode == 3 && k / 8 == row) || mode == 0))
          clipped_high++;
        if (fm_bi_sample(k) == 0 && ((mode == 4 && k / 8 == row) || mode == 0)) clipped_low++;
      end
      if (mode == 3 && fm_bi_sample(8 * row) != top_sample())
        fail("bright line: the model did not clip to the top sample");
      if (mode == 4 && fm_bi_sample(8 * row) != 0) fail("dark line: the model did not clip to 0");
      e.cycle = cycle + 1;
      tile_queue.push_back(e);

      in_valid    = 1'b1;
      in_first    = (t == 0);
      in_last     = (t == tiles - 1);
      in_row_mask = 8'(mask);
      in_vcost    = 18'((t == tiles - 1) ? vcost : $urandom_range(0, MAX_VCOST));
      tiles_sent++;
      if (t == tiles - 1) begin
        result_t r;
        r.cycle = cycle + OUT_LAT;
        r.satd  = int'(satd);
        r.cost  = int'(satd) + vcost;
        result_queue.push_back(r);
      end
      step();
    end
  endtask

  function automatic int pick_size(input int n);
    int sizes[4] = '{1, 4, 16, 64};
    if (n < 4) return sizes[n];
    if ($urandom_range(0, 4) == 0) return $urandom_range(1, 64);
    return sizes[$urandom_range(0, 3)];
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic scenario_random(input int blocks);
    for (int job = 0; job < 2; job++) begin
      set_job(1'(job));
      for (int n = 0; n < blocks; n++) begin
        send_block(pick_size(n), (n < 4) ? 0 : $urandom_range(0, 2), ($urandom_range(0, 5
                   ) == 0) ? MAX_VCOST : $urandom_range(0, MAX_VCOST));
        if (gap_max != 0 && $urandom_range(0, 2) == 0) idle($urandom_range(1, 5));
      end
      idle(OUT_LAT + 2);
    end
  endtask

  task automatic scenario_lines();
    for (int job = 0; job < 2; job++) begin
      set_job(1'(job));
      for (int n = 0; n < 8; n++) begin
        send_block(pick_size(n), 3 + n % 2, $urandom_range(0, MAX_VCOST));
      end
      idle(OUT_LAT + 2);
    end
  endtask

  // 64 tiles at 10 bits with d = 1023 H and the largest vector cost:
  // SATD 8,380,416 and cost 8,642,556
  task automatic scenario_max();
    set_job(1'b1);
    send_block(64, 5, MAX_VCOST);
    send_block(64, 5, MAX_VCOST);
    idle(3);
    send_block(64, 5, MAX_VCOST);
    idle(OUT_LAT + 2);
  endtask

  initial begin
    int seed, blocks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 16;
    void'($urandom(seed));

    job_clear = 1'b0;
    gap_max   = 3;
    drive_idle();
    set_job(1'b0);
    repeat (4) step();
    if (out_valid !== 1'b0) fail("out_valid during reset");
    rst_n = 1'b1;
    idle(3);

    case (scenario)
      "random": scenario_random(blocks);
      "b2b": begin
        gap_max = 0;
        scenario_random(blocks);
      end
      "lines": scenario_lines();
      "max": scenario_max();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    idle(OUT_LAT + 4);

    if (result_queue.size() != 0)
      fail($sformatf("%0d results never came out", result_queue.size()));
    if (scenario == "max" && max_seen != 3) fail("the maximum bi cost was not seen three times");
    if (scenario == "lines" && (clipped_high == 0 || clipped_low == 0))
      fail("the line blocks clipped no sample");
    $display(
        "tb_frac_bi %s: %0d tiles, %0d tile sample sets and %0d results checked (%0d at the maximum), %0d samples clipped high, %0d low",
        scenario, tiles_sent, tiles_checked, checked, max_seen, clipped_high, clipped_low);
    foreach (size_seen[i]) $display("  blocks of %0d tiles: %0d", i, size_seen[i]);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors, %0d results checked", errors, checked);
    end
    $finish;
  end

endmodule
