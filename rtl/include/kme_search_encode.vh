// =============================================================================
// kme_search_encode.vh : number of the one-hot bit set
// =============================================================================
// Include this file inside a module body that defines N and CW. It has no
// include guard, because every module that uses the function needs its own
// copy of it.

function [CW-1:0] encode;
  input [N-1:0] onehot;
  integer c;
  begin
    encode = {CW{1'b0}};
    for (c = 0; c < N; c = c + 1) if (onehot[c]) encode = encode | c[CW-1:0];
  end
endfunction
