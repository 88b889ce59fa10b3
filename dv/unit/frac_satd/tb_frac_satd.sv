// =============================================================================
// tb_frac_satd.sv : SATD unit testbench against direct matrix products
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_satd;

  import "DPI-C" function void frac_satd_ref_set(
    input int i,
    input int j,
    input int cur_value,
    input int pred_value
  );
  import "DPI-C" function int frac_satd_ref_run(input int row_mask);
  import "DPI-C" function int frac_satd_ref_sum();

  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam TSATD_W = `KME_FRAC_TSATD_W;
  localparam LAT = `KME_FRAC_SATD_LAT;
  localparam MAX_SUM = 523776;
  localparam MAX_SATD = 130944;
  localparam WATCHDOG = 400000;

  // Tile fill kinds
  localparam int FILL_RANDOM = 0;
  localparam int FILL_EXTREME = 1;
  localparam int FILL_NEAR = 2;
  localparam int FILL_EIGHT_BIT = 3;
  localparam int FILL_EQUAL = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                           in_valid;
  reg  [`KME_FRAC_PIX_BITS-1:0] in_cur;
  reg  [`KME_FRAC_PIX_BITS-1:0] in_pred;
  reg  [                   7:0] in_row_mask;
  wire                          out_valid;
  wire [ `KME_FRAC_TSATD_W-1:0] out_satd;

  kme_frac_satd u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_cur     (in_cur),
      .in_pred    (in_pred),
      .in_row_mask(in_row_mask),
      .out_valid  (out_valid),
      .out_satd   (out_satd)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned max_seen = 0;
  bit mask_seen[256];

  int unsigned exp_due[$];
  int unsigned exp_satd[$];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Outputs are sampled at the falling edge, after the rising edge settled
  task automatic check_outputs();
    bit due;
    due = exp_due.size() != 0 && exp_due[0] == cycle;
    if (out_valid !== due) begin
      fail($sformatf("out_valid %b, expected %b", out_valid, due));
      if (exp_due.size() != 0 && exp_due[0] <= cycle) begin
        void'(exp_due.pop_front());
        void'(exp_satd.pop_front());
      end
    end else if (due) begin
      if (out_satd !== exp_satd[0][TSATD_W-1:0])
        fail($sformatf("satd %0d, expected %0d", out_satd, exp_satd[0]));
      checked++;
      void'(exp_due.pop_front());
      void'(exp_satd.pop_front());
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
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic set_pair(input int i, input int j, input int cur_value, input int pred_value);
    in_cur[SAMPLE_W*(8*i+j)+:SAMPLE_W]  = cur_value[SAMPLE_W-1:0];
    in_pred[SAMPLE_W*(8*i+j)+:SAMPLE_W] = pred_value[SAMPLE_W-1:0];
    frac_satd_ref_set(i, j, cur_value, pred_value);
  endtask

  task automatic fill_tile(input int kind);
    for (int i = 0; i < 8; i++)
      for (int j = 0; j < 8; j++) begin
        int a, b;
        case (kind)
          FILL_RANDOM: begin
            a = $urandom_range(0, 1023);
            b = $urandom_range(0, 1023);
          end
          FILL_EXTREME: begin
            a = ($urandom_range(0, 1) != 0) ? 1023 : 0;
            b = ($urandom_range(0, 1) != 0) ? 1023 : 0;
          end
          FILL_NEAR: begin
            a = $urandom_range(0, 1023);
            b = a + $urandom_range(0, 16) - 8;
            if (b < 0) b = 0;
            if (b > 1023) b = 1023;
          end
          FILL_EIGHT_BIT: begin
            a = $urandom_range(0, 255);
            b = $urandom_range(0, 255);
          end
          default: begin
            a = $urandom_range(0, 1023);
            b = a;
          end
        endcase
        set_pair(i, j, a, b);
      end
  endtask

  // Current 1023 where H is +1 and 0 elsewhere, prediction the complement,
  // so d = 1023 H and every coefficient is 8184 in magnitude
  task automatic fill_maximum(input bit swap);
    for (int i = 0; i < 8; i++)
      for (int j = 0; j < 8; j++) begin
        bit plus;
        plus = ($countones(i & j) % 2) == 0;
        if (plus != swap) set_pair(i, j, 1023, 0);
        else set_pair(i, j, 0, 1023);
      end
  endtask

  task automatic drive_idle();
    in_valid = 1'b0;
    for (int w = 0; w < `KME_FRAC_PIX_BITS / 32; w++) begin
      in_cur[32*w+:32]  = $urandom;
      in_pred[32*w+:32] = $urandom;
    end
    in_row_mask = 8'($urandom);
  endtask

  // Drives the tile already set, with the expected result of the model
  task automatic send_tile(input int row_mask);
    int want;
    want = frac_satd_ref_run(row_mask);
    if (frac_satd_ref_sum() == MAX_SUM) max_seen++;
    in_valid = 1'b1;
    in_row_mask = row_mask[7:0];
    mask_seen[row_mask] = 1'b1;
    exp_due.push_back(cycle + LAT);
    exp_satd.push_back(want);
    step();
  endtask

  task automatic send_idle(input int n);
    repeat (n) begin
      drive_idle();
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int want;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    drive_idle();
    repeat (4) step();
    if (out_valid !== 1'b0) fail("out_valid during reset");
    rst_n = 1'b1;
    send_idle(3);

    // the largest tile, both signs, checked against the figures of the spec
    for (int swap = 0; swap < 2; swap++) begin
      fill_maximum(swap != 0);
      want = frac_satd_ref_run(255);
      if (frac_satd_ref_sum() != MAX_SUM || want != MAX_SATD)
        fail($sformatf("model gives S %0d and %0d for the largest tile", frac_satd_ref_sum(), want
             ));
      send_tile(255);
    end
    send_idle(2);

    // every row mask, back to back
    for (int mask = 0; mask < 256; mask++) begin
      fill_tile(mask % 5);
      send_tile(mask);
    end
    for (int mask = 0; mask < 256; mask++) begin
      fill_maximum(mask % 2 != 0);
      send_tile(mask);
    end
    send_idle(2);

    // random tiles with random gaps
    for (int n = 0; n < 5000; n++) begin
      int mask;
      mask = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 255) : 255;
      fill_tile($urandom_range(FILL_RANDOM, FILL_EQUAL));
      send_tile(mask);
      if ($urandom_range(0, 3) == 0) send_idle($urandom_range(1, 3));
    end

    // the largest tile again after random traffic
    fill_maximum(1'b0);
    send_tile(255);
    send_idle(LAT + 4);

    if (exp_due.size() != 0) fail($sformatf("%0d results never came out", exp_due.size()));
    for (int mask = 0; mask < 256; mask++)
    if (!mask_seen[mask]) fail($sformatf("row mask %0d never sent", mask));
    if (max_seen < 3) fail("the largest tile was not sent");
    $display("tb_frac_satd: %0d tiles checked, %0d at S = %0d", checked, max_seen, MAX_SUM);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors, %0d tiles checked", errors, checked);
    end
    $finish;
  end

endmodule
