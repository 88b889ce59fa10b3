// =============================================================================
// tb_reuse.sv : reuse register unit testbench against a model array
// =============================================================================
`include "kme_defs.vh"

module tb_reuse;

  localparam DIM = `KME_NBHD_DIM;
  localparam TILE_DIM = `KME_TILE_DIM;
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam WATCHDOG = 100000;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                             shift_valid;
  reg signed [               2:0] shift_dx;
  reg signed [               2:0] shift_dy;
  reg                             load_valid;
  reg                             load_qx;
  reg                             load_qy;
  reg        [`KME_TILE_BITS-1:0] load_tile;
  reg        [               2:0] sel_x;
  reg        [               2:0] sel_y;
  wire       [`KME_TILE_BITS-1:0] out_tile;

  kme_reuse u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .shift_valid(shift_valid),
      .shift_dx   (shift_dx),
      .shift_dy   (shift_dy),
      .load_valid (load_valid),
      .load_qx    (load_qx),
      .load_qy    (load_qy),
      .load_tile  (load_tile),
      .sel_x      (sel_x),
      .sel_y      (sel_y),
      .out_tile   (out_tile)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  int          model               [     DIM] [     DIM];
  bit          known               [     DIM] [     DIM];
  int          expect_sample       [TILE_DIM] [TILE_DIM];
  bit          expect_known        [TILE_DIM] [TILE_DIM];
  bit          expect_armed = 1'b0;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned compared = 0;
  int unsigned cover_shift         [       5] [       5];
  int unsigned cover_both          [       5] [       5];
  int unsigned cover_load          [       4];
  int unsigned cover_sel           [       5] [       5];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic check_output();
    int got;
    if (!expect_armed) return;
    for (int i = 0; i < TILE_DIM; i++) begin
      for (int j = 0; j < TILE_DIM; j++) begin
        if (expect_known[i][j]) begin
          got = int'(out_tile[SAMPLE_W*(TILE_DIM*i+j)+:SAMPLE_W]);
          compared++;
          if (got != expect_sample[i][j])
            fail($sformatf("out_tile(%0d,%0d) = %0d, expected %0d", i, j, got, expect_sample[i][j]
                 ));
        end
      end
    end
  endtask

  // Captures the selected window before this cycle's shift and load, then
  // applies the shift and the load to the model in that order.
  task automatic update_model();
    int shifted[DIM][DIM];
    bit shifted_known[DIM][DIM];
    for (int i = 0; i < TILE_DIM; i++) begin
      for (int j = 0; j < TILE_DIM; j++) begin
        expect_sample[i][j] = model[int'(sel_y)+i][int'(sel_x)+j];
        expect_known[i][j]  = known[int'(sel_y)+i][int'(sel_x)+j];
      end
    end
    expect_armed = 1'b1;
    cover_sel[sel_y][sel_x]++;

    for (int r = 0; r < DIM; r++) begin
      for (int c = 0; c < DIM; c++) begin
        int sr, sc;
        sr = r + int'(shift_dy);
        sc = c + int'(shift_dx);
        if (shift_valid && sr >= 0 && sr < DIM && sc >= 0 && sc < DIM) begin
          shifted[r][c] = model[sr][sc];
          shifted_known[r][c] = known[sr][sc];
        end else begin
          shifted[r][c] = model[r][c];
          shifted_known[r][c] = known[r][c];
        end
      end
    end
    if (shift_valid) begin
      cover_shift[shift_dy+2][shift_dx+2]++;
      if (load_valid) cover_both[shift_dy+2][shift_dx+2]++;
    end

    if (load_valid) begin
      cover_load[2*load_qy+load_qx]++;
      for (int i = 0; i < TILE_DIM; i++) begin
        for (int j = 0; j < TILE_DIM; j++) begin
          shifted[4*load_qy+i][4*load_qx+j] = int'(load_tile[SAMPLE_W*(TILE_DIM*i+j)+:SAMPLE_W]);
          shifted_known[4*load_qy+i][4*load_qx+j] = 1'b1;
        end
      end
    end
    model = shifted;
    known = shifted_known;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic random_tile();
    for (int w = 0; w < `KME_TILE_BITS / 32; w++) load_tile[32*w+:32] = $urandom;
  endtask

  // Drives one cycle: shift and load with the given percentages
  task automatic drive(input int shift_pct, input int load_pct);
    shift_valid = $urandom_range(0, 99) < shift_pct;
    if (shift_valid) begin
      shift_dx = 3'(int'($urandom_range(0, 4)) - 2);
      shift_dy = 3'(int'($urandom_range(0, 4)) - 2);
    end else begin
      shift_dx = 3'($urandom);
      shift_dy = 3'($urandom);
    end
    load_valid = $urandom_range(0, 99) < load_pct;
    load_qx    = 1'($urandom_range(0, 1));
    load_qy    = 1'($urandom_range(0, 1));
    random_tile();
    sel_x = 3'($urandom_range(0, 4));
    sel_y = 3'($urandom_range(0, 4));
  endtask

  task automatic step();
    update_model();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED");
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
    check_output();
  endtask

  // Inputs of cycle n of the sequence. Directed cases come first: every
  // shift on a full array, each followed by a refill, then every shift
  // together with a load in each position. Random mixes follow.
  localparam DIRECTED_N = 4 + 25 * 5 + 4 * 25;
  localparam TOTAL_N = DIRECTED_N + 6200;

  task automatic plan(input int n);
    int k;
    if (n < 4) begin
      drive(0, 100);
      load_qx = n[0];
      load_qy = n[1];
    end else if (n < 4 + 25 * 5) begin
      k = n - 4;
      if (k % 5 == 0) begin
        drive(100, 0);
        shift_dx = 3'((k / 5) % 5 - 2);
        shift_dy = 3'((k / 25) - 2);
      end else begin
        drive(0, 100);
        load_qx = 1'((k % 5 - 1) & 1);
        load_qy = 1'((k % 5 - 1) >> 1);
      end
    end else if (n < DIRECTED_N) begin
      k = n - 4 - 25 * 5;
      drive(100, 100);
      shift_dx = 3'(k % 5 - 2);
      shift_dy = 3'((k / 5) % 5 - 2);
      load_qx  = 1'((k / 25) & 1);
      load_qy  = 1'((k / 50) & 1);
    end else begin
      k = n - DIRECTED_N;
      if (k < 2000) drive(50, 40);
      else if (k < 3000) drive(90, 5);
      else if (k < 4000) drive(20, 90);
      else if (k < 6000) drive(60, 25);
      else drive(0, 0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int r = 0; r < DIM; r++) for (int c = 0; c < DIM; c++) known[r][c] = 1'b0;
    drive(0, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int n = 0; n < TOTAL_N; n++) begin
      plan(n);
      step();
    end

    missing = 0;
    for (int y = 0; y < 5; y++) begin
      for (int x = 0; x < 5; x++) begin
        if (cover_shift[y][x] == 0 || cover_both[y][x] == 0 || cover_sel[y][x] == 0) missing++;
      end
    end
    for (int q = 0; q < 4; q++) if (cover_load[q] == 0) missing++;
    if (missing != 0) fail($sformatf("%0d shift, load or select cases never driven", missing));

    $display("tb_reuse: %0d cycles, %0d samples compared", cycle, compared);
    if (errors == 0 && compared > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
