// =============================================================================
// tb_frac_interp.sv : interpolation unit testbench against a direct filter
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_interp;

  import "DPI-C" function void frac_interp_ref_set(
    input int row,
    input int col,
    input int value
  );
  import "DPI-C" function int frac_interp_ref_run(
    input int sel_x,
    input int sel_y,
    input int frac_x,
    input int frac_y,
    input int ten_bit
  );
  import "DPI-C" function int frac_interp_ref_int(
    input int i,
    input int j
  );
  import "DPI-C" function int frac_interp_ref_uni(
    input int i,
    input int j
  );

  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam INT_W = `KME_FRAC_INT_W;
  localparam LAT = `KME_FRAC_INTERP_LAT;
  localparam WATCHDOG = 400000;

  // Region fill kinds
  localparam int FILL_RANDOM = 0;
  localparam int FILL_EXTREME = 1;
  localparam int FILL_MAX = 2;
  localparam int FILL_ZERO = 3;
  localparam int FILL_SMOOTH = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                           prm_ten_bit;
  reg                           in_valid;
  reg  [    `KME_TILE_BITS-1:0] in_region;
  reg  [   `KME_FRAC_SEL_W-1:0] in_sel_x;
  reg  [   `KME_FRAC_SEL_W-1:0] in_sel_y;
  reg  [                   1:0] in_frac_x;
  reg  [                   1:0] in_frac_y;
  wire                          out_valid;
  wire [`KME_FRAC_INT_BITS-1:0] out_int;
  wire [`KME_FRAC_PIX_BITS-1:0] out_uni;

  kme_frac_interp u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .prm_ten_bit(prm_ten_bit),
      .in_valid   (in_valid),
      .in_region  (in_region),
      .in_sel_x   (in_sel_x),
      .in_sel_y   (in_sel_y),
      .in_frac_x  (in_frac_x),
      .in_frac_y  (in_frac_y),
      .out_valid  (out_valid),
      .out_int    (out_int),
      .out_uni    (out_uni)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned phase_seen[4][4];
  int unsigned bright_peaks = 0;
  int unsigned dark_peaks = 0;
  int unsigned clamped_low = 0;
  int unsigned clamped_high = 0;

  int unsigned exp_due[$];
  logic [`KME_FRAC_INT_BITS-1:0] exp_int[$];
  logic [`KME_FRAC_PIX_BITS-1:0] exp_uni[$];
  string exp_name[$];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic pop_expected();
    void'(exp_due.pop_front());
    void'(exp_int.pop_front());
    void'(exp_uni.pop_front());
    void'(exp_name.pop_front());
  endtask

  // Outputs are sampled at the falling edge, after the rising edge settled
  task automatic check_outputs();
    bit due;
    due = exp_due.size() != 0 && exp_due[0] == cycle;
    if (out_valid !== due) begin
      fail($sformatf("out_valid %b, expected %b", out_valid, due));
      if (exp_due.size() != 0 && exp_due[0] <= cycle) pop_expected();
    end else if (due) begin
      for (int n = 0; n < 64; n++) begin
        if (out_int[INT_W*n+:INT_W] !== exp_int[0][INT_W*n+:INT_W]) begin
          fail($sformatf(
               "%s: int (%0d, %0d) is %0d, expected %0d",
               exp_name[0],
               n / 8,
               n % 8,
               $signed(
                   out_int[INT_W*n+:INT_W]
               ),
               $signed(
                   exp_int[0][INT_W*n+:INT_W]
               )
               ));
          break;
        end
        if (out_uni[SAMPLE_W*n+:SAMPLE_W] !== exp_uni[0][SAMPLE_W*n+:SAMPLE_W]) begin
          fail($sformatf(
               "%s: uni (%0d, %0d) is %0d, expected %0d",
               exp_name[0],
               n / 8,
               n % 8,
               out_uni[SAMPLE_W*n+:SAMPLE_W],
               exp_uni[0][SAMPLE_W*n+:SAMPLE_W]
               ));
          break;
        end
      end
      checked++;
      pop_expected();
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
  function automatic int legal_sel(input int frac);
    return (frac == 0) ? $urandom_range(0, 8) : $urandom_range(3, 4);
  endfunction

  function automatic int fill_value(input int kind, input int max_value, input int row,
                                    input int col);
    case (kind)
      FILL_RANDOM: return $urandom_range(0, max_value);
      FILL_EXTREME: return ($urandom_range(0, 1) != 0) ? max_value : 0;
      FILL_MAX: return max_value;
      FILL_ZERO: return 0;
      default: return (max_value * (row + col)) / 30;
    endcase
  endfunction

  task automatic set_sample(input int row, input int col, input int value);
    in_region[SAMPLE_W*(16*row+col)+:SAMPLE_W] = value[SAMPLE_W-1:0];
    frac_interp_ref_set(row, col, value);
  endtask

  task automatic fill_region(input int kind, input bit ten_bit);
    int max_value;
    max_value = ten_bit ? 1023 : 255;
    for (int row = 0; row < 16; row++)
      for (int col = 0; col < 16; col++)
        set_sample(row, col, fill_value(kind, max_value, row, col));
  endtask

  // Two-sample line at index line_at, across rows or down columns
  task automatic fill_line(input bit bright, input bit across_rows, input int line_at,
                           input int level);
    for (int row = 0; row < 16; row++)
      for (int col = 0; col < 16; col++) begin
        int at;
        bit on;
        at = across_rows ? row : col;
        on = (at == line_at) || (at == line_at + 1);
        set_sample(row, col, (on == bright) ? level : 0);
      end
  endtask

  // Random contents on an idle cycle, which the design must ignore
  task automatic drive_idle();
    in_valid = 1'b0;
    for (int w = 0; w < `KME_TILE_BITS / 32; w++) in_region[32*w+:32] = $urandom;
    in_sel_x  = 4'($urandom);
    in_sel_y  = 4'($urandom);
    in_frac_x = 2'($urandom);
    in_frac_y = 2'($urandom);
  endtask

  // Drives the region already set, with the expected result of the model
  task automatic send_tile(input int sel_x, input int sel_y, input int frac_x, input int frac_y,
                           input bit ten_bit, input string name);
    logic [`KME_FRAC_INT_BITS-1:0] want_int;
    logic [`KME_FRAC_PIX_BITS-1:0] want_uni;
    int max_value;
    max_value = ten_bit ? 1023 : 255;
    if (frac_interp_ref_run(sel_x, sel_y, frac_x, frac_y, int'(ten_bit)) != 0)
      fail($sformatf("%s: select (%0d, %0d) reads outside the region", name, sel_x, sel_y));
    for (int n = 0; n < 64; n++) begin
      int p, u;
      p = frac_interp_ref_int(n / 8, n % 8);
      u = frac_interp_ref_uni(n / 8, n % 8);
      want_int[INT_W*n+:INT_W] = p[INT_W-1:0];
      want_uni[SAMPLE_W*n+:SAMPLE_W] = u[SAMPLE_W-1:0];
      if (p == 20400) bright_peaks++;
      if (p == -4080) dark_peaks++;
      if (u == 0 && p < 0) clamped_low++;
      if (u == max_value && p > (max_value << (14 - (ten_bit ? 10 : 8)))) clamped_high++;
    end
    in_valid    = 1'b1;
    in_sel_x    = sel_x[3:0];
    in_sel_y    = sel_y[3:0];
    in_frac_x   = frac_x[1:0];
    in_frac_y   = frac_y[1:0];
    prm_ten_bit = ten_bit;
    phase_seen[frac_x][frac_y]++;
    exp_due.push_back(cycle + LAT);
    exp_int.push_back(want_int);
    exp_uni.push_back(want_uni);
    exp_name.push_back($sformatf(
                       "%s fx %0d fy %0d sel (%0d, %0d) %0d-bit",
                       name,
                       frac_x,
                       frac_y,
                       sel_x,
                       sel_y,
                       ten_bit ? 10 : 8
                       ));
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
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    prm_ten_bit = 1'b0;
    drive_idle();
    repeat (4) step();
    if (out_valid !== 1'b0) fail("out_valid during reset");
    rst_n = 1'b1;
    send_idle(3);

    // every phase pair and every legal select, random regions, back to back
    for (int depth = 0; depth < 2; depth++)
    for (int fx = 0; fx < 4; fx++)
    for (int fy = 0; fy < 4; fy++)
    for (int sx = 0; sx <= 8; sx++)
    for (int sy = 0; sy <= 8; sy++) begin
      if ((fx != 0 && (sx < 3 || sx > 4)) || (fy != 0 && (sy < 3 || sy > 4))) continue;
      fill_region((sx + sy) % 2 == 0 ? FILL_RANDOM : FILL_EXTREME, depth != 0);
      send_tile(sx, sy, fx, fy, depth != 0, "select sweep");
    end
    send_idle(2);

    // flat regions at full scale and at zero
    for (int depth = 0; depth < 2; depth++)
    for (int kind = FILL_MAX; kind <= FILL_SMOOTH; kind++)
    for (int fx = 0; fx < 4; fx++)
    for (int fy = 0; fy < 4; fy++) begin
      fill_region(kind, depth != 0);
      send_tile(legal_sel(fx), legal_sel(fy), fx, fy, depth != 0, "flat");
    end
    send_idle(2);

    // bright and dark lines across rows and down columns, every position
    for (int level = 0; level < 3; level++)
    for (int bright = 0; bright < 2; bright++)
    for (int across = 0; across < 2; across++)
    for (int fx = 0; fx < 4; fx++)
    for (int fy = 0; fy < 4; fy++)
    for (int at = 0; at < 15; at++) begin
      bit ten_bit;
      ten_bit = (level != 0);
      fill_line(bright != 0, across != 0, at, (level == 2) ? 1023 : 255);
      send_tile(legal_sel(fx), legal_sel(fy), fx, fy, ten_bit,
                bright != 0 ? "bright line" : "dark line");
    end
    send_idle(LAT + 2);

    // random mix with random gaps
    for (int n = 0; n < 3000; n++) begin
      int fx, fy;
      bit ten_bit;
      fx = $urandom_range(0, 3);
      fy = $urandom_range(0, 3);
      ten_bit = 1'($urandom_range(0, 1));
      fill_region($urandom_range(FILL_RANDOM, FILL_SMOOTH), ten_bit);
      send_tile(legal_sel(fx), legal_sel(fy), fx, fy, ten_bit, "random");
      if ($urandom_range(0, 3) == 0) send_idle($urandom_range(1, 3));
    end
    send_idle(LAT + 4);

    if (exp_due.size() != 0) fail($sformatf("%0d results never came out", exp_due.size()));
    for (int fx = 0; fx < 4; fx++)
    for (int fy = 0; fy < 4; fy++)
    if (phase_seen[fx][fy] == 0) fail($sformatf("phase pair (%0d, %0d) never sent", fx, fy));
    if (bright_peaks == 0) fail("the bright line never reached 20400");
    if (dark_peaks == 0) fail("the dark line never reached -4080");
    $display(
        "tb_frac_interp: %0d tiles checked, %0d bright peaks, %0d dark peaks, %0d low and %0d high clamps",
        checked, bright_peaks, dark_peaks, clamped_low, clamped_high);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors, %0d tiles checked", errors, checked);
    end
    $finish;
  end

endmodule
