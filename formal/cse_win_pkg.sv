// Stand-in FP32 add of the window sum proofs

package cse_win_pkg;

  // Mix both operands and the rounding mode with none of the symmetries of an addition
  // Order, grouping and rounding mode of every add then show in the result.
  function automatic logic [31:0] mix(input logic [31:0] a, input logic [31:0] b, input logic up);
    mix = ({a[26:0], a[31:27]} + (b ^ 32'h9E37_79B9)) ^ {up, 31'd0};
  endfunction

endpackage
