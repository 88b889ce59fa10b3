// =============================================================================
// kme_netsim_pkg.sv : shared state of the netlist X checkers
// =============================================================================
package kme_netsim_pkg;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  event  flop_check;
  bit    reset_seen    = 0;
  int    flops_scanned = 0;
  string x_flops[$];

  // ---------------------------------------------------------------------------
  // Names
  // ---------------------------------------------------------------------------
  // Turns a flop instance into the register name of the netlist, without the
  // bit index and the cell suffix of synthesis ("u_pred.store_reg[94]").
  function automatic string register_name(string flop);
    string name = flop;
    int    stop;

    for (int i = 0; i + 2 <= name.len(); i++) begin
      if (name.substr(i, i + 1) == "$_") begin
        name = name.substr(0, i - 1);
        break;
      end
    end

    // Bit index
    stop = name.len() - 1;
    if (stop > 0 && name[stop] == "]") begin
      int open = stop - 1;
      while (open > 0 && name[open] >= "0" && name[open] <= "9") open--;
      if (name[open] == "[" && open < stop - 1) name = name.substr(0, open - 1);
    end
    return name;
  endfunction

  // Glob match with '*' only
  function automatic bit glob(string pattern, string text);
    int p = 0;
    int t = 0;
    int star = -1;
    int mark = 0;

    while (t < text.len()) begin
      if (p < pattern.len() && pattern[p] == "*") begin
        star = p++;
        mark = t;
      end else if (p < pattern.len() && pattern[p] == text[t]) begin
        p++;
        t++;
      end else if (star >= 0) begin
        p = star + 1;
        t = ++mark;
      end else begin
        return 0;
      end
    end
    while (p < pattern.len() && pattern[p] == "*") p++;
    return p == pattern.len();
  endfunction

endpackage
