// =============================================================================
// tb_ram_sp.sv : kme_ram_sp macro and flop branches against a model
// =============================================================================
`include "kme_defs.vh"

module ram_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 256,
    parameter int ADDR_W = 6
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   reads
);

  logic              ce = 1'b0;
  logic              we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  wire  [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model      [DEPTH];
  bit                known      [DEPTH];
  logic [ WIDTH-1:0] held;
  logic [WIDTH+31:0] random_word;
  bit                held_known = 1'b0;

  kme_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial begin
    errors = 0;
    reads  = 0;
    foreach (known[k]) known[k] = 1'b0;
  end

  // rdata must show the last read word from the next cycle on
  always @(posedge clk) begin
    if (held_known && rdata !== held) begin
      errors++;
      $display("ERROR: %0dx%0d rdata %h, expected %h", DEPTH, WIDTH, rdata, held);
    end
    if (ce && !we) begin
      held_known = known[addr];
      held       = model[addr];
      reads++;
    end
    if (ce && we) begin
      model[addr] = wdata;
      known[addr] = 1'b1;
    end
    #1;
    ce   = run && ($urandom % 3 != 0);
    we   = ($urandom % 2 == 0);
    addr = ADDR_W'($urandom % DEPTH);
    for (int k = 0; k < WIDTH; k += 32) random_word[k+:32] = $urandom;
    wdata = random_word[WIDTH-1:0];
  end

endmodule

module tb_ram_sp;

  logic clk = 1'b0;
  logic run = 1'b0;
  int   macro_errors;
  int   macro_reads;
  int   flop_errors;
  int   flop_reads;
  int   narrow_errors;
  int   narrow_reads;

  always #5 clk = ~clk;

  ram_check #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_macro (
      .clk   (clk),
      .run   (run),
      .errors(macro_errors),
      .reads (macro_reads)
  );

  ram_check #(
      .DEPTH (16),
      .WIDTH (256),
      .ADDR_W(4)
  ) u_flops (
      .clk   (clk),
      .run   (run),
      .errors(flop_errors),
      .reads (flop_reads)
  );

  ram_check #(
      .DEPTH (8),
      .WIDTH (10),
      .ADDR_W(3)
  ) u_narrow (
      .clk   (clk),
      .run   (run),
      .errors(narrow_errors),
      .reads (narrow_reads)
  );

  initial begin
    repeat (2) @(posedge clk);
    run = 1'b1;
    repeat (20000) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);
    $display("reads: macro %0d, flops %0d, narrow %0d", macro_reads, flop_reads, narrow_reads);
    if (macro_errors + flop_errors + narrow_errors != 0 || macro_reads < 1000 || flop_reads < 1000
        || narrow_reads < 1000) begin
      $display("TEST FAILED");
      $error("tb_ram_sp: errors %0d %0d %0d", macro_errors, flop_errors, narrow_errors);
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
