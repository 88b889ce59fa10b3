// =============================================================================
// tb_visited.sv : visited filter unit testbench against a point list model
// =============================================================================
`include "kme_defs.vh"

module tb_visited;

  localparam DEPTH = 16;
  localparam XW = `KME_MV_X_W;
  localparam YW = `KME_MV_Y_W;
  localparam POINTS_N = 24;
  localparam WATCHDOG = 100000;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg           clear;
  reg           push;
  reg  [XW-1:0] push_x;
  reg  [YW-1:0] push_y;
  reg  [XW-1:0] check_x;
  reg  [YW-1:0] check_y;
  wire          hit;

  kme_search_visited #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .push   (push),
      .push_x (push_x),
      .push_y (push_y),
      .check_x(check_x),
      .check_y(check_y),
      .hit    (hit)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // A push joins the list at the edge after the one that samples it, and
  // reset or clear at either edge drops it. The list keeps the newest DEPTH
  // points.
  int          list_x           [       $];
  int          list_y           [       $];
  bit          pending = 1'b0;
  int          pending_x;
  int          pending_y;
  int          point_x          [POINTS_N];
  int          point_y          [POINTS_N];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned hits = 0;
  int unsigned drops = 0;
  int unsigned clear_pushes = 0;
  int unsigned reset_pushes = 0;
  int unsigned late_checks = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic update_model();
    if (!rst_n || clear) begin
      if (push) begin
        if (!rst_n) reset_pushes++;
        else clear_pushes++;
      end
      list_x.delete();
      list_y.delete();
      pending = 1'b0;
      return;
    end
    if (pending) begin
      list_x.push_front(pending_x);
      list_y.push_front(pending_y);
      if (list_x.size() > DEPTH) begin
        void'(list_x.pop_back());
        void'(list_y.pop_back());
        drops++;
      end
    end
    pending   = push;
    pending_x = int'(push_x);
    pending_y = int'(push_y);
  endtask

  task automatic check_hit();
    bit expect_hit = 1'b0;
    if (!rst_n) return;
    foreach (list_x[k]) begin
      if (list_x[k] == int'(check_x) && list_y[k] == int'(check_y)) expect_hit = 1'b1;
    end
    if (pending && pending_x == int'(check_x) && pending_y == int'(check_y) && !expect_hit)
      late_checks++;
    checks++;
    hits += expect_hit;
    if (hit !== expect_hit)
      fail($sformatf("hit %b for (%0d,%0d), expected %b", hit, check_x, check_y, expect_hit));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Points come from a small set, so repeats, drops of the oldest entry and
  // checks of a point pushed one cycle before all occur.
  task automatic drive(input int push_pct, input int clear_pct);
    int p;
    clear   = $urandom_range(0, 99) < clear_pct;
    push    = $urandom_range(0, 99) < push_pct;
    p       = $urandom_range(0, POINTS_N - 1);
    push_x  = XW'(point_x[p]);
    push_y  = YW'(point_y[p]);
    p       = $urandom_range(0, POINTS_N - 1);
    check_x = XW'(point_x[p]);
    check_y = YW'(point_y[p]);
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
    check_hit();
  endtask

  // Short resets are taken with a push held, as a search context in the
  // middle of a round would present it.
  task automatic plan(input int n);
    rst_n = 1'b1;
    if (n < 2000) drive(60, 0);
    else if (n < 4000) drive(90, 2);
    else if (n < 6000) drive(40, 10);
    else if (n < 7000) drive(95, 30);
    else begin
      drive(70, 3);
      if ($urandom_range(0, 99) < 3) begin
        rst_n = 1'b0;
        push  = 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  localparam TOTAL_N = 9000;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int p = 0; p < POINTS_N; p++) begin
      point_x[p] = $urandom_range(0, (1 << XW) - 1);
      point_y[p] = $urandom_range(0, (1 << YW) - 1);
    end
    drive(0, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int n = 0; n < TOTAL_N; n++) begin
      plan(n);
      step();
    end

    if (hits == 0) fail("no check hit");
    if (drops == 0) fail("the list never dropped its oldest point");
    if (clear_pushes == 0) fail("no push in a clear cycle");
    if (reset_pushes == 0) fail("no push in a reset cycle");
    if (late_checks == 0) fail("no point checked in the cycle after its push");

    $display(
        "tb_visited: %0d cycles, %0d checks, %0d hits, %0d drops, %0d pushes with clear, %0d with reset",
        cycle, checks, hits, drops, clear_pushes, reset_pushes);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
