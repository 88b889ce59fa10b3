// =============================================================================
// kme_search_rr_pick.vh : round-robin pick of one request
// =============================================================================
// Include this file inside a module body that defines N and CW. It has no
// include guard, because every module that uses the function needs its own
// copy of it.

function [N-1:0] rr_pick;
  input [N-1:0] request;
  input [CW-1:0] first;
  integer          step;
  reg     [CW-1:0] index;
  reg              found;
  begin
    rr_pick = {N{1'b0}};
    found   = 1'b0;
    for (step = 0; step < N; step = step + 1) begin
      index = first + step[CW-1:0];
      if (!found && request[index]) begin
        rr_pick[index] = 1'b1;
        found          = 1'b1;
      end
    end
  end
endfunction
