// =============================================================================
// kme_flop_xcheck.sv : unknown flops at the first read and at trailers
// =============================================================================
module kme_flop_xcheck (
    input wire clk,
    input wire rst_n,
    input wire read_burst,
    input wire trailer
);
  import kme_netsim_pkg::*;

  string  allowed_patterns[$];
  int     checks_done  = 0;
  bit     read_checked = 0;
  int     trailers     = 0;

  // ---------------------------------------------------------------------------
  // Allowed lists
  // ---------------------------------------------------------------------------
  // The plusarg names one list or several separated by commas. The first word
  // of each line is a register pattern, the rest its reason.
  initial begin
    string paths;
    string path;
    string line;
    string pattern;
    int    file;
    int    start;

    if ($value$plusargs("x_allowed=%s", paths)) begin
      start = 0;
      for (int i = 0; i <= paths.len(); i++) begin
        if (i < paths.len() && paths[i] != ",") continue;
        path  = paths.substr(start, i - 1);
        start = i + 1;
        file  = $fopen(path, "r");
        if (file == 0) kme_tb_pkg::fail($sformatf("cannot open the allowed list %s", path));
        while ($fgets(line, file)) begin
          if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
          if ($sscanf(line, "%s", pattern) != 1) continue;
          allowed_patterns.push_back(pattern);
        end
        $fclose(file);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flop checks
  // ---------------------------------------------------------------------------
  // The first check comes with the first read burst after reset, once the
  // first job has started. Registers without a reset are let off there, told
  // by the cell suffix that synthesis gives them ($_DFF_P_, $_DFFE_PP_). The
  // others come with every trailer, when a job has ended, and test every
  // flop. The allowed lists can let off only registers without a reset.
  function automatic bit has_reset(string name);
    for (int i = 0; i + 6 <= name.len(); i++)
      if (name.substr(i, i + 5) == "$_DFF_" || name.substr(i, i + 5) == "$_DFFE") return 0;
    return 1;
  endfunction

  task automatic check_flops(string moment, bit reset_only);
    int    unexpected = 0;
    int    allowed = 0;
    int    unreset = 0;
    int    by_pattern[string];
    int    by_register[string];
    string name;

    x_flops.delete();
    ->flop_check;
    #0.5;
    foreach (x_flops[i]) begin
      bit matched = 0;
      if (reset_only && !has_reset(x_flops[i])) begin
        unreset++;
        continue;
      end
      name = register_name(x_flops[i]);
      if (has_reset(x_flops[i])) begin
        unexpected++;
        by_register[name]++;
        continue;
      end
      foreach (allowed_patterns[j])
        if (glob(allowed_patterns[j], name)) begin
          matched = 1;
          by_pattern[allowed_patterns[j]]++;
          break;
        end
      if (matched) begin
        allowed++;
      end else begin
        unexpected++;
        by_register[name]++;
      end
    end
    $display("[netsim] flop check at %s: %0d flops, %0d unknown, %0d without reset let off, %0d allowed by the list, %0d not allowed",
             moment, flops_scanned, x_flops.size(), unreset, allowed, unexpected);
    foreach (by_pattern[pattern]) $display("[netsim]   allowed %6d  %s", by_pattern[pattern], pattern);
    foreach (by_register[register])
      $display("[netsim]   UNKNOWN %6d  %s", by_register[register], register);
    checks_done++;
    if (flops_scanned == 0) kme_tb_pkg::fail("no flop is scanned");
    if (unexpected != 0) kme_tb_pkg::fail($sformatf("%0d flops unknown at %s", unexpected, moment));
  endtask

  always @(negedge clk) begin
    if (reset_seen && rst_n === 1'b1) begin
      if (!read_checked && read_burst === 1'b1) begin
        read_checked = 1;
        check_flops("the first read burst", 1);
      end else if (trailer === 1'b1) begin
        trailers++;
        check_flops($sformatf("trailer %0d", trailers), 0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  longint beat  = 10_000;

  initial void'($value$plusargs("netsim_beat=%d", beat));

  always @(posedge clk) begin
    cycle++;
    if (beat > 0 && cycle % beat == 0) begin
      $display("[netsim] cycle %0d", cycle);
      $fflush();
    end
  end

  final begin
    $display("[netsim] flop checks done: %0d", checks_done);
    $display("[netsim] %0d cycles", cycle);
  end

endmodule
